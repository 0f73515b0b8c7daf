// PFC termination and insertion on the local and span ports.
module gtm_pfc
  import gtm_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    // The configuration carries every unit's fields, this unit reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input gtm_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // LOCAL RX PORT
    input  logic              i_lrx_tvalid,
    output logic              o_lrx_tready,
    input  logic [DATA_W-1:0] i_lrx_tdata,
    input  logic [KEEP_W-1:0] i_lrx_tkeep,
    input  logic              i_lrx_tlast,
    input  logic              i_lrx_tuser,

    // SPAN RX PORT
    input  logic              i_srx_tvalid,
    output logic              o_srx_tready,
    input  logic [DATA_W-1:0] i_srx_tdata,
    input  logic [KEEP_W-1:0] i_srx_tkeep,
    input  logic              i_srx_tlast,
    input  logic              i_srx_tuser,

    // CLASSIFIED DATA FRAMES TOWARD ADMISSION
    output logic      o_l2s_valid,
    output gtm_beat_t o_l2s_beat,
    output logic      o_s2l_valid,
    output gtm_beat_t o_s2l_beat,

    // PAUSE STATE TOWARD THE SCHEDULERS, IN CLASS TERMS
    output logic [NUM_CLASSES-1:0] o_local_pause,  // local TX, from local RX PFC
    output logic [NUM_CLASSES-1:0] o_span_pause,   // span TX, from span RX PFC

    // XOFF FROM ADMISSION, IN CLASS TERMS
    input logic [NUM_CLASSES-1:0] i_l2s_xoff,  // sent on local TX
    input logic [NUM_CLASSES-1:0] i_s2l_xoff,  // sent on span TX

    // SCHEDULER STREAMS
    input  logic      i_lsched_valid,
    output logic      o_lsched_ready,
    input  gtm_beat_t i_lsched_beat,
    input  logic      i_ssched_valid,
    output logic      o_ssched_ready,
    input  gtm_beat_t i_ssched_beat,

    // LOCAL TX PORT
    output logic              o_ltx_tvalid,
    input  logic              i_ltx_tready,
    output logic [DATA_W-1:0] o_ltx_tdata,
    output logic [KEEP_W-1:0] o_ltx_tkeep,
    output logic              o_ltx_tlast,
    output logic              o_ltx_tuser,

    // SPAN TX PORT
    output logic              o_stx_tvalid,
    input  logic              i_stx_tready,
    output logic [DATA_W-1:0] o_stx_tdata,
    output logic [KEEP_W-1:0] o_stx_tkeep,
    output logic              o_stx_tlast,
    output logic              o_stx_tuser,

    // EVENTS
    output gtm_pfc_port_evt_t o_local_evt,
    output gtm_pfc_port_evt_t o_span_evt
);

  // QUANTA
  logic           [            1:0]                   local_ticks;
  logic                                               local_rescale;
  logic                                               local_rescale_up;
  logic           [            1:0]                   local_rescale_bits;
  logic           [            1:0]                   span_ticks;
  logic                                               span_rescale;
  logic                                               span_rescale_up;
  logic           [            1:0]                   span_rescale_bits;

  // RECEIVED PFC
  logic                                               lrx_pfc_valid;
  logic           [NUM_CLASSES-1:0]                   lrx_pfc_enable;
  logic           [NUM_CLASSES-1:0]                   lrx_pfc_nonzero;
  logic           [NUM_CLASSES-1:0][PAUSE_TIME_W-1:0] lrx_pfc_time;
  logic                                               srx_pfc_valid;
  logic           [NUM_CLASSES-1:0]                   srx_pfc_enable;
  logic           [NUM_CLASSES-1:0]                   srx_pfc_nonzero;
  logic           [NUM_CLASSES-1:0][PAUSE_TIME_W-1:0] srx_pfc_time;

  // EVENTS
  gtm_frame_evt_t                                     lrx_frame;
  gtm_frame_evt_t                                     lrx_err;
  gtm_frame_evt_t                                     lrx_runt;
  gtm_frame_evt_t                                     lrx_giant;
  gtm_frame_evt_t                                     lrx_mac_ctrl;
  gtm_frame_evt_t                                     srx_frame;
  gtm_frame_evt_t                                     srx_err;
  gtm_frame_evt_t                                     srx_runt;
  gtm_frame_evt_t                                     srx_giant;
  gtm_frame_evt_t                                     srx_mac_ctrl;
  logic                                               local_pfc_evt;
  logic           [NUM_CLASSES-1:0]                   local_pfc_class;
  logic                                               span_pfc_evt;
  logic           [NUM_CLASSES-1:0]                   span_pfc_class;
  logic                                               ltx_pfc_evt;
  logic           [NUM_CLASSES-1:0]                   ltx_pfc_class;
  logic                                               stx_pfc_evt;
  logic           [NUM_CLASSES-1:0]                   stx_pfc_class;

  // QUANTUM TICKS
  gtm_pfc_quanta u_quanta_local (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_step        (i_cfg.quanta_step),
      .i_rate        (i_cfg.local_rate),
      .o_ticks       (local_ticks),
      .o_rescale     (local_rescale),
      .o_rescale_up  (local_rescale_up),
      .o_rescale_bits(local_rescale_bits)
  );

  gtm_pfc_quanta u_quanta_span (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_step        (i_cfg.quanta_step),
      .i_rate        (RATE_100G),
      .o_ticks       (span_ticks),
      .o_rescale     (span_rescale),
      .o_rescale_up  (span_rescale_up),
      .o_rescale_bits(span_rescale_bits)
  );

  // LOCAL RECEIVE
  gtm_pfc_rx u_rx_local (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pcp_map      (i_cfg.local_port.pcp_map),
      .i_default_class(i_cfg.local_port.default_class),
      .i_tvalid       (i_lrx_tvalid),
      .o_tready       (o_lrx_tready),
      .i_tdata        (i_lrx_tdata),
      .i_tkeep        (i_lrx_tkeep),
      .i_tlast        (i_lrx_tlast),
      .i_tuser        (i_lrx_tuser),
      .o_valid        (o_l2s_valid),
      .o_beat         (o_l2s_beat),
      .o_pfc_valid    (lrx_pfc_valid),
      .o_pfc_enable   (lrx_pfc_enable),
      .o_pfc_nonzero  (lrx_pfc_nonzero),
      .o_pfc_time     (lrx_pfc_time),
      .o_rx_frame     (lrx_frame),
      .o_rx_err       (lrx_err),
      .o_runt         (lrx_runt),
      .o_giant        (lrx_giant),
      .o_mac_ctrl     (lrx_mac_ctrl)
  );

  // Local TX carries span-to-local frames, classified by the span map
  gtm_pfc_timers u_timers_local (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pfc_rx_en   (i_cfg.local_port.pfc_rx_en),
      .i_pcp_map     (i_cfg.span_port.pcp_map),
      .i_lossless    (i_cfg.s2l.lossless),
      .i_pfc_valid   (lrx_pfc_valid),
      .i_pfc_enable  (lrx_pfc_enable),
      .i_pfc_nonzero (lrx_pfc_nonzero),
      .i_pfc_time    (lrx_pfc_time),
      .i_ticks       (local_ticks),
      .i_rescale     (local_rescale),
      .i_rescale_up  (local_rescale_up),
      .i_rescale_bits(local_rescale_bits),
      .o_pause       (o_local_pause),
      .o_evt_valid   (local_pfc_evt),
      .o_evt_class   (local_pfc_class)
  );

  // SPAN RECEIVE
  gtm_pfc_rx u_rx_span (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pcp_map      (i_cfg.span_port.pcp_map),
      .i_default_class(i_cfg.span_port.default_class),
      .i_tvalid       (i_srx_tvalid),
      .o_tready       (o_srx_tready),
      .i_tdata        (i_srx_tdata),
      .i_tkeep        (i_srx_tkeep),
      .i_tlast        (i_srx_tlast),
      .i_tuser        (i_srx_tuser),
      .o_valid        (o_s2l_valid),
      .o_beat         (o_s2l_beat),
      .o_pfc_valid    (srx_pfc_valid),
      .o_pfc_enable   (srx_pfc_enable),
      .o_pfc_nonzero  (srx_pfc_nonzero),
      .o_pfc_time     (srx_pfc_time),
      .o_rx_frame     (srx_frame),
      .o_rx_err       (srx_err),
      .o_runt         (srx_runt),
      .o_giant        (srx_giant),
      .o_mac_ctrl     (srx_mac_ctrl)
  );

  // Span TX carries local-to-span frames, classified by the local map
  gtm_pfc_timers u_timers_span (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pfc_rx_en   (i_cfg.span_port.pfc_rx_en),
      .i_pcp_map     (i_cfg.local_port.pcp_map),
      .i_lossless    (i_cfg.l2s.lossless),
      .i_pfc_valid   (srx_pfc_valid),
      .i_pfc_enable  (srx_pfc_enable),
      .i_pfc_nonzero (srx_pfc_nonzero),
      .i_pfc_time    (srx_pfc_time),
      .i_ticks       (span_ticks),
      .i_rescale     (span_rescale),
      .i_rescale_up  (span_rescale_up),
      .i_rescale_bits(span_rescale_bits),
      .o_pause       (o_span_pause),
      .o_evt_valid   (span_pfc_evt),
      .o_evt_class   (span_pfc_class)
  );

  // LOCAL TRANSMIT
  // XOFF of pool A goes to the local switch, named by the local map
  gtm_pfc_tx u_tx_local (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pfc_tx_en   (i_cfg.local_port.pfc_tx_en),
      .i_pause_time  (i_cfg.local_port.pause_time),
      .i_src_mac     (i_cfg.local_port.src_mac),
      .i_pcp_map     (i_cfg.local_port.pcp_map),
      .i_xoff        (i_l2s_xoff),
      .i_rate        (i_cfg.local_rate),
      .i_ticks       (local_ticks),
      .i_rescale     (local_rescale),
      .i_rescale_up  (local_rescale_up),
      .i_rescale_bits(local_rescale_bits),
      .i_sched_valid (i_lsched_valid),
      .o_sched_ready (o_lsched_ready),
      .i_sched_beat  (i_lsched_beat),
      .o_tvalid      (o_ltx_tvalid),
      .i_tready      (i_ltx_tready),
      .o_tdata       (o_ltx_tdata),
      .o_tkeep       (o_ltx_tkeep),
      .o_tlast       (o_ltx_tlast),
      .o_tuser       (o_ltx_tuser),
      .o_evt_valid   (ltx_pfc_evt),
      .o_evt_class   (ltx_pfc_class)
  );

  // SPAN TRANSMIT
  gtm_pfc_tx u_tx_span (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pfc_tx_en   (i_cfg.span_port.pfc_tx_en),
      .i_pause_time  (i_cfg.span_port.pause_time),
      .i_src_mac     (i_cfg.span_port.src_mac),
      .i_pcp_map     (i_cfg.span_port.pcp_map),
      .i_xoff        (i_s2l_xoff),
      .i_rate        (RATE_100G),
      .i_ticks       (span_ticks),
      .i_rescale     (span_rescale),
      .i_rescale_up  (span_rescale_up),
      .i_rescale_bits(span_rescale_bits),
      .i_sched_valid (i_ssched_valid),
      .o_sched_ready (o_ssched_ready),
      .i_sched_beat  (i_ssched_beat),
      .o_tvalid      (o_stx_tvalid),
      .i_tready      (i_stx_tready),
      .o_tdata       (o_stx_tdata),
      .o_tkeep       (o_stx_tkeep),
      .o_tlast       (o_stx_tlast),
      .o_tuser       (o_stx_tuser),
      .o_evt_valid   (stx_pfc_evt),
      .o_evt_class   (stx_pfc_class)
  );

  // PORT EVENTS
  always_comb begin
    o_local_evt.rx_frame     = lrx_frame;
    o_local_evt.rx_err       = lrx_err;
    o_local_evt.runt         = lrx_runt;
    o_local_evt.giant        = lrx_giant;
    o_local_evt.mac_ctrl     = lrx_mac_ctrl;
    o_local_evt.pfc_valid    = local_pfc_evt;
    o_local_evt.pfc_class    = local_pfc_class;
    o_local_evt.tx_pfc_valid = ltx_pfc_evt;
    o_local_evt.tx_pfc_class = ltx_pfc_class;

    o_span_evt.rx_frame      = srx_frame;
    o_span_evt.rx_err        = srx_err;
    o_span_evt.runt          = srx_runt;
    o_span_evt.giant         = srx_giant;
    o_span_evt.mac_ctrl      = srx_mac_ctrl;
    o_span_evt.pfc_valid     = span_pfc_evt;
    o_span_evt.pfc_class     = span_pfc_class;
    o_span_evt.tx_pfc_valid  = stx_pfc_evt;
    o_span_evt.tx_pfc_class  = stx_pfc_class;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_span_never_rescales :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !span_rescale);
`endif

endmodule
