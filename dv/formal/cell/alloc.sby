[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL gtm_cell_alloc.sv fv_cell_alloc.sv --top fv_cell_alloc
prep -top fv_cell_alloc
memory_map
opt -fast

[files]
../../../rtl/cell/gtm_cell_alloc.sv
fv_cell_alloc.sv
