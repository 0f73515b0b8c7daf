[tasks]
list

[options]
list: mode prove
list: depth 2

[engines]
list: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL -DFV_CONSERVE -DFV_LIST gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv fv_fifo_rtl.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_cell.sv --top fv_cell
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
../../common/fv_fifo_rtl.sv
../../../../rtl/cell/gtm_cell_alloc.sv
../../../../rtl/cell/gtm_cell_scrap.sv
../../../../rtl/cell/gtm_cell_bank.sv
../../../../rtl/cell/gtm_cell_reader.sv
../../../../rtl/cell/gtm_cell_write.sv
../../../../rtl/cell/gtm_cell_join.sv
../../../../rtl/cell/gtm_cell_shadow.sv
../../../../rtl/cell/gtm_cell.sv
../fv_cell.sv
