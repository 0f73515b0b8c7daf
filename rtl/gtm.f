rtl/common/gtm_pkg.sv
rtl/regs/gtm_regs_pkg.sv
rtl/pfc/gtm_pfc_pkg.sv
rtl/spill/gtm_spill_pkg.sv
rtl/common/gtm_ram_sp_asap7.sv
rtl/common/gtm_ram_rf_asap7.sv
rtl/common/gtm_ram_sp.sv
rtl/common/gtm_rf_1r1w.sv
rtl/common/gtm_fifo.sv
rtl/common/gtm_clk_gate.sv
rtl/pfc/gtm_pfc_quanta.sv
rtl/pfc/gtm_pfc_rx.sv
rtl/pfc/gtm_pfc_timers.sv
rtl/pfc/gtm_pfc_tx.sv
rtl/pfc/gtm_pfc.sv
rtl/adm/gtm_adm_hdrm.sv
rtl/adm/gtm_adm_count.sv
rtl/adm/gtm_adm_eval.sv
rtl/adm/gtm_adm.sv
rtl/cell/gtm_cell_alloc.sv
rtl/cell/gtm_cell_scrap.sv
rtl/cell/gtm_cell_bank.sv
rtl/cell/gtm_cell_reader.sv
rtl/cell/gtm_cell_write.sv
rtl/cell/gtm_cell_join.sv
rtl/cell/gtm_cell_shadow.sv
rtl/cell/gtm_cell.sv
rtl/sched/gtm_sched_arb.sv
rtl/sched/gtm_sched.sv
rtl/spill/gtm_spill_stage.sv
rtl/spill/gtm_spill_pack.sv
rtl/spill/gtm_spill_seg.sv
rtl/spill/gtm_spill_wr.sv
rtl/spill/gtm_spill_rd.sv
rtl/spill/gtm_spill_trk.sv
rtl/spill/gtm_spill_unpack_check.sv
rtl/spill/gtm_spill_unpack.sv
rtl/spill/gtm_spill_hand.sv
rtl/spill/gtm_spill_w1.sv
rtl/spill/gtm_spill_ret.sv
rtl/spill/gtm_spill.sv
rtl/regs/gtm_regs_cnt.sv
rtl/regs/gtm_regs_cfg.sv
rtl/regs/gtm_regs.sv
rtl/top/gtm_top.sv
