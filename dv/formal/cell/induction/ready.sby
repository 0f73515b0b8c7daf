[tasks]
lag
no_lag

[options]
mode bmc
lag: depth 18
no_lag: depth 18

[engines]
abc bmc3

[script]
lag: read_slang -DFORMAL -DFV_ALLOC gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv gtm_fifo.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_cell.sv --top fv_cell
no_lag: read_slang -DFORMAL -DFV_ALLOC -DFV_NO_LAG gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv gtm_fifo.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_cell.sv --top fv_cell
prep -top fv_cell
memory_map
opt -fast
splitcells
opt -fast
opt_clean

[files]
../../../../rtl/common/gtm_pkg.sv
../gtm_ram_sp.sv
../../../../rtl/common/gtm_rf_1r1w.sv
../../../../rtl/common/gtm_fifo.sv
../../../../rtl/cell/gtm_cell_alloc.sv
../../../../rtl/cell/gtm_cell_scrap.sv
../../../../rtl/cell/gtm_cell_bank.sv
../../../../rtl/cell/gtm_cell_reader.sv
../../../../rtl/cell/gtm_cell_write.sv
../../../../rtl/cell/gtm_cell_join.sv
../../../../rtl/cell/gtm_cell_shadow.sv
../../../../rtl/cell/gtm_cell.sv
../fv_cell.sv
