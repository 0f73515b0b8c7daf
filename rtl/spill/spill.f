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
