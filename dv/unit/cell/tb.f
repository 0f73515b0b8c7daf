rtl/common/gtm_pkg.sv
rtl/common/gtm_ram_sp.sv
rtl/common/gtm_rf_1r1w.sv
rtl/common/gtm_fifo.sv
rtl/cell/gtm_cell_alloc.sv
rtl/cell/gtm_cell_scrap.sv
rtl/cell/gtm_cell_bank.sv
rtl/cell/gtm_cell_reader.sv
rtl/cell/gtm_cell_write.sv
rtl/cell/gtm_cell_join.sv
rtl/cell/gtm_cell_shadow.sv
rtl/cell/gtm_cell.sv
dv/unit/cell/gtm_cell_ref_pkg.sv
dv/unit/cell/tb_cell.sv
