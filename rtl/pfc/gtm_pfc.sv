// PFC termination and insertion on the local and span ports.
module gtm_pfc
  import gtm_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  gtm_cfg_t               i_cfg,

  // LOCAL RX PORT
  input  logic                   i_lrx_tvalid,
  output logic                   o_lrx_tready,
  input  logic [DATA_W-1:0]      i_lrx_tdata,
  input  logic [KEEP_W-1:0]      i_lrx_tkeep,
  input  logic                   i_lrx_tlast,
  input  logic                   i_lrx_tuser,

  // SPAN RX PORT
  input  logic                   i_srx_tvalid,
  output logic                   o_srx_tready,
  input  logic [DATA_W-1:0]      i_srx_tdata,
  input  logic [KEEP_W-1:0]      i_srx_tkeep,
  input  logic                   i_srx_tlast,
  input  logic                   i_srx_tuser,

  // CLASSIFIED DATA FRAMES TOWARD ADMISSION
  output logic                   o_l2s_valid,
  output gtm_beat_t              o_l2s_beat,
  output logic                   o_s2l_valid,
  output gtm_beat_t              o_s2l_beat,

  // PAUSE STATE TOWARD THE SCHEDULERS, IN CLASS TERMS
  output logic [NUM_CLASSES-1:0] o_local_pause,  // local TX, from local RX PFC
  output logic [NUM_CLASSES-1:0] o_span_pause,   // span TX, from span RX PFC

  // XOFF FROM ADMISSION, IN CLASS TERMS
  input  logic [NUM_CLASSES-1:0] i_l2s_xoff,  // sent on local TX
  input  logic [NUM_CLASSES-1:0] i_s2l_xoff,  // sent on span TX

  // SCHEDULER STREAMS
  input  logic                   i_lsched_valid,
  output logic                   o_lsched_ready,
  input  gtm_beat_t              i_lsched_beat,
  input  logic                   i_ssched_valid,
  output logic                   o_ssched_ready,
  input  gtm_beat_t              i_ssched_beat,

  // LOCAL TX PORT
  output logic                   o_ltx_tvalid,
  input  logic                   i_ltx_tready,
  output logic [DATA_W-1:0]      o_ltx_tdata,
  output logic [KEEP_W-1:0]      o_ltx_tkeep,
  output logic                   o_ltx_tlast,
  output logic                   o_ltx_tuser,

  // SPAN TX PORT
  output logic                   o_stx_tvalid,
  input  logic                   i_stx_tready,
  output logic [DATA_W-1:0]      o_stx_tdata,
  output logic [KEEP_W-1:0]      o_stx_tkeep,
  output logic                   o_stx_tlast,
  output logic                   o_stx_tuser,

  // EVENTS
  output gtm_pfc_port_evt_t      o_local_evt,
  output gtm_pfc_port_evt_t      o_span_evt
);

endmodule
