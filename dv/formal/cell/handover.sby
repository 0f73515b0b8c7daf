[tasks]
writer
order
cover
conserve

[options]
writer: mode prove
writer: depth 2
order: mode bmc
order: depth 10
cover: mode cover
cover: depth 10
conserve: mode bmc
conserve: depth 8

[engines]
writer: smtbmc bitwuzla
order: smtbmc bitwuzla
cover: smtbmc bitwuzla
conserve: smtbmc bitwuzla

[script]
writer: read_slang -DFORMAL -DFV_HO_WRITER gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv gtm_fifo.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_handover.sv --top fv_handover
order: read_slang -DFORMAL -DFV_ORDER -DFV_ONE_CLASS gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv gtm_fifo.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_handover.sv --top fv_handover
cover: read_slang -DFORMAL -DFV_ORDER -DFV_ONE_CLASS gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv gtm_fifo.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_handover.sv --top fv_handover
conserve: read_slang --no-synthesis-define -DFORMAL -DFV_ONE_CLASS gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv fv_fifo_rtl.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_handover.sv --top fv_handover
prep -top fv_handover
writer: chformal -assert -remove a:src=gtm_*
writer: cutpoint w:u_dut.pend_done w:u_dut.wr1_room w:u_dut.avail_r w:u_dut.u_reader.head_valid_r
memory_map
opt -fast
splitcells
opt -fast
opt_clean

[files]
../../../rtl/common/gtm_pkg.sv
gtm_ram_sp.sv
../../../rtl/common/gtm_rf_1r1w.sv
../../../rtl/common/gtm_fifo.sv
../common/fv_fifo_rtl.sv
../../../rtl/cell/gtm_cell_alloc.sv
../../../rtl/cell/gtm_cell_scrap.sv
../../../rtl/cell/gtm_cell_bank.sv
../../../rtl/cell/gtm_cell_reader.sv
../../../rtl/cell/gtm_cell_write.sv
../../../rtl/cell/gtm_cell_join.sv
../../../rtl/cell/gtm_cell_shadow.sv
../../../rtl/cell/gtm_cell.sv
fv_handover.sv
