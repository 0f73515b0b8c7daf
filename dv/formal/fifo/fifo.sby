[tasks]
depth4
depth3
depth32

[options]
mode prove
depth32: depth 1

[engines]
depth4: abc pdr
depth3: abc pdr
depth32: smtbmc bitwuzla

[script]
depth4: read_slang -DFORMAL -G DEPTH=4 gtm_pkg.sv gtm_fifo.sv fv_fifo.sv --top fv_fifo
depth3: read_slang -DFORMAL -G DEPTH=3 gtm_pkg.sv gtm_fifo.sv fv_fifo.sv --top fv_fifo
depth32: read_slang -DFORMAL -G DEPTH=32 gtm_pkg.sv gtm_fifo.sv fv_fifo.sv --top fv_fifo
prep -top fv_fifo
memory_map
opt -fast

[files]
../../../rtl/common/gtm_pkg.sv
../../../rtl/common/gtm_fifo.sv
fv_fifo.sv
