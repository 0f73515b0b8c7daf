[tasks]
conserve
count
writer
progress

[options]
conserve: mode bmc
conserve: depth 7
count: mode bmc
count: depth 8
writer: mode prove
writer: depth 1
progress: mode prove
progress: depth 1

[engines]
conserve: smtbmc bitwuzla
count: smtbmc bitwuzla
writer: smtbmc bitwuzla
progress: smtbmc bitwuzla

[script]
conserve: read_slang --no-synthesis-define -DFORMAL -DFV_CONSERVE gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv fv_fifo_rtl.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_cell.sv --top fv_cell
count: read_slang -DFORMAL -DFV_COUNT gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv gtm_fifo.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_cell.sv --top fv_cell
writer: read_slang -DFORMAL -DFV_WRITER gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv gtm_fifo.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_cell.sv --top fv_cell
progress: read_slang -DFORMAL -DFV_PROGRESS gtm_pkg.sv gtm_ram_sp.sv gtm_rf_1r1w.sv gtm_fifo.sv gtm_cell_alloc.sv gtm_cell_scrap.sv gtm_cell_bank.sv gtm_cell_reader.sv gtm_cell_write.sv gtm_cell_join.sv gtm_cell_shadow.sv gtm_cell.sv fv_cell.sv --top fv_cell
prep -top fv_cell
writer: chformal -assert -remove a:src=gtm_*
writer: cutpoint w:u_dut.pend_done w:u_dut.wr1_room w:u_dut.avail_r w:u_dut.u_reader.head_valid_r
progress: chformal -assert -remove a:src=gtm_*
progress: cutpoint w:u_dut.wr_cell w:u_dut.wr1_room w:u_dut.u_reader.read_cell w:u_dut.u_reader.mid_frame w:u_dut.u_reader.cmd_valid w:u_dut.avail_r w:u_dut.u_reader.head_valid_r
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
fv_cell.sv
