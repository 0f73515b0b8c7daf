[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -DFORMAL gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv gtm_fifo.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell.sv fv_cell.sv --top fv_cell
prep -top fv_cell
memory_map
opt -fast
opt_clean

[files]
../../../rtl/common/gtm_pkg.sv
gtm_ram_sp.sv
../../../rtl/common/gtm_rf_1r1w.sv
../../../rtl/common/gtm_fifo.sv
../../../rtl/cell/gtm_cell_alloc.sv
../../../rtl/cell/gtm_cell_scrap.sv
../../../rtl/cell/gtm_cell_bank.sv
../../../rtl/cell/gtm_cell_reader.sv
../../../rtl/cell/gtm_cell.sv
fv_cell.sv
