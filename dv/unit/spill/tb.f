+incdir+dv/unit/spill
rtl/common/gtm_pkg.sv
rtl/common/gtm_ram_sp.sv
rtl/common/gtm_rf_1r1w.sv
rtl/common/gtm_fifo.sv
rtl/common/gtm_clk_gate.sv
rtl/spill/gtm_spill_pkg.sv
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
dv/bfm/gtm_hbm_slave.sv
dv/unit/spill/tb_spill_pool.sv
dv/unit/spill/tb_spill.sv
