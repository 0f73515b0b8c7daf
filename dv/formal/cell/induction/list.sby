[tasks]
list
assumed

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
list: read_slang --no-synthesis-define -DFORMAL -DFV_CONSERVE -DFV_LIST gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv fv_fifo_rtl.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_cell.sv --top fv_cell
assumed: read_slang --no-synthesis-define -DFORMAL -DFV_CONSERVE -DFV_LIST -DFV_ALLOC_ASSUMED gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv fv_fifo_rtl.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_cell.sv --top fv_cell
prep -top fv_cell
assumed: chformal -assert2assume a:src=gtm_cell.sv:707.* a:src=gtm_cell_alloc.sv:227.*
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
