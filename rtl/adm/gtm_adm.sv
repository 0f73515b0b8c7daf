// Admission, accounting, thresholds and XOFF for one direction.
module gtm_adm
  import gtm_pkg::*;
#(
  parameter bit DEEP = 1'b0  // 0: local to span (cells), 1: span to local (bytes, spill)
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  gtm_adm_cfg_t                           i_cfg,
  input  gtm_spill_cfg_t                         i_spill_cfg,

  // FRAMES FROM PFC RECEIVE
  input  logic                                   i_in_valid,
  input  gtm_beat_t                              i_in_beat,

  // TO THE CELL POOL, WRITER 0 (never waits)
  output logic                                   o_pool_valid,
  output gtm_beat_t                              o_pool_beat,
  input  logic signed [AVAIL_W-1:0]              i_pool_avail,
  input  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] i_pool_class_cells,

  // TO THE SPILL STAGING (DEEP only, never waits)
  output logic                                   o_spill_valid,
  output gtm_beat_t                              o_spill_beat,
  input  logic                                   i_spill_room,
  input  gtm_charge_ret_t                        i_spill_ret,
  output logic [NUM_CLASSES-1:0]                 o_spill_mode,

  // CREDIT FROM THE SCHEDULER
  input  gtm_frame_evt_t                         i_deq,

  // FLOW CONTROL AND STATUS
  output logic [NUM_CLASSES-1:0]                 o_xoff,
  output logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] o_use,
  output logic [BYTE_CNT_W-1:0]                  o_total,
  output logic [BYTE_CNT_W-1:0]                  o_headroom,
  output gtm_adm_evt_t                           o_evt
);

endmodule
