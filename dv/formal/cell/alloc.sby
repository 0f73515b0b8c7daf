[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL gtm_cell_alloc.sv fv_cell_alloc.sv --top fv_cell_alloc
prep -top fv_cell_alloc
memory_map
opt -fast

[files]
../../../rtl/cell/gtm_cell_alloc.sv
fv_cell_alloc.sv
