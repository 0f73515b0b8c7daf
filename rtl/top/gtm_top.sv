// One Garlic-TM instance: local port, span port, HBM master and APB.
module gtm_top
  import gtm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // LOCAL RX
    input  logic              i_lrx_tvalid,
    output logic              o_lrx_tready,
    input  logic [DATA_W-1:0] i_lrx_tdata,
    input  logic [KEEP_W-1:0] i_lrx_tkeep,
    input  logic              i_lrx_tlast,
    input  logic              i_lrx_tuser,

    // LOCAL TX
    output logic              o_ltx_tvalid,
    input  logic              i_ltx_tready,
    output logic [DATA_W-1:0] o_ltx_tdata,
    output logic [KEEP_W-1:0] o_ltx_tkeep,
    output logic              o_ltx_tlast,
    output logic              o_ltx_tuser,

    // SPAN RX
    input  logic              i_srx_tvalid,
    output logic              o_srx_tready,
    input  logic [DATA_W-1:0] i_srx_tdata,
    input  logic [KEEP_W-1:0] i_srx_tkeep,
    input  logic              i_srx_tlast,
    input  logic              i_srx_tuser,

    // SPAN TX
    output logic              o_stx_tvalid,
    input  logic              i_stx_tready,
    output logic [DATA_W-1:0] o_stx_tdata,
    output logic [KEEP_W-1:0] o_stx_tkeep,
    output logic              o_stx_tlast,
    output logic              o_stx_tuser,

    // HBM AXI4 MASTER
    output logic                  o_hbm_awvalid,
    input  logic                  i_hbm_awready,
    output logic [  HBM_ID_W-1:0] o_hbm_awid,
    output logic [HBM_ADDR_W-1:0] o_hbm_awaddr,
    output logic [           7:0] o_hbm_awlen,
    output logic [           2:0] o_hbm_awsize,
    output logic [           1:0] o_hbm_awburst,
    output logic                  o_hbm_wvalid,
    input  logic                  i_hbm_wready,
    output logic [    DATA_W-1:0] o_hbm_wdata,
    output logic [    KEEP_W-1:0] o_hbm_wstrb,
    output logic                  o_hbm_wlast,
    input  logic                  i_hbm_bvalid,
    output logic                  o_hbm_bready,
    input  logic [  HBM_ID_W-1:0] i_hbm_bid,
    input  logic [           1:0] i_hbm_bresp,
    output logic                  o_hbm_arvalid,
    input  logic                  i_hbm_arready,
    output logic [  HBM_ID_W-1:0] o_hbm_arid,
    output logic [HBM_ADDR_W-1:0] o_hbm_araddr,
    output logic [           7:0] o_hbm_arlen,
    output logic [           2:0] o_hbm_arsize,
    output logic [           1:0] o_hbm_arburst,
    input  logic                  i_hbm_rvalid,
    output logic                  o_hbm_rready,
    input  logic [  HBM_ID_W-1:0] i_hbm_rid,
    input  logic [    DATA_W-1:0] i_hbm_rdata,
    input  logic [           1:0] i_hbm_rresp,
    input  logic                  i_hbm_rlast,

    // APB
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  gtm_cfg_t                                            cfg;
  gtm_status_t                                         status;

  // RECEIVE SIDE
  logic                                                l2s_in_valid;
  gtm_beat_t                                           l2s_in_beat;
  logic                                                s2l_in_valid;
  gtm_beat_t                                           s2l_in_beat;
  logic              [NUM_CLASSES-1:0]                 local_pause;
  logic              [NUM_CLASSES-1:0]                 span_pause;
  gtm_pfc_port_evt_t                                   local_evt;
  gtm_pfc_port_evt_t                                   span_evt;

  // ADMISSION
  logic              [NUM_CLASSES-1:0]                 l2s_xoff;
  logic              [NUM_CLASSES-1:0]                 s2l_xoff;
  logic              [NUM_CLASSES-1:0]                 spill_mode;
  logic              [NUM_CLASSES-1:0]                 spill_epoch;
  logic              [NUM_CLASSES-1:0]                 spill_caught;
  logic              [NUM_CLASSES-1:0]                 pb_epoch;
  logic              [NUM_CLASSES-1:0]                 pb_join;
  logic              [NUM_CLASSES-1:0]                 l2s_spill_epoch_unused;
  logic              [NUM_CLASSES-1:0]                 l2s_spill_mode_unused;
  logic                                                l2s_spill_valid_unused;
  gtm_beat_t                                           l2s_spill_beat_unused;
  logic                                                pa_wr_valid;
  gtm_beat_t                                           pa_wr_beat;
  logic                                                pb_wr0_valid;
  gtm_beat_t                                           pb_wr0_beat;
  logic                                                spill_in_valid;
  gtm_beat_t                                           spill_in_beat;
  gtm_adm_evt_t                                        l2s_evt;
  gtm_adm_evt_t                                        s2l_evt;

  // POOLS
  logic              [NUM_CLASSES-1:0]                 pa_class_ready;
  logic              [NUM_CLASSES-1:0][     LEN_W-1:0] pa_head_bytes;
  logic              [NUM_CLASSES-1:0][CELL_CNT_W-1:0] pa_class_cells;
  logic              [ CELL_CNT_W-1:0]                 pa_free;
  logic signed       [    AVAIL_W-1:0]                 pa_avail;
  logic                                                pa_deq_valid;
  logic              [    CLASS_W-1:0]                 pa_deq_class;
  logic                                                pa_deq_ready;
  logic                                                pa_rd_en;
  logic                                                pa_rd_valid;
  gtm_beat_t                                           pa_rd_beat;
  logic                                                pa_wr1_ready_unused;
  logic              [NUM_CLASSES-1:0]                 pa_epoch_unused;
  logic              [NUM_CLASSES-1:0][CELL_CNT_W-1:0] pa_main_cells_unused;
  gtm_frame_evt_t                                      pa_wr1_append_unused;
  logic              [NUM_CLASSES-1:0]                 pb_class_ready;
  logic              [NUM_CLASSES-1:0][     LEN_W-1:0] pb_head_bytes;
  logic              [NUM_CLASSES-1:0][CELL_CNT_W-1:0] pb_class_cells;
  logic              [NUM_CLASSES-1:0][CELL_CNT_W-1:0] pb_main_cells;
  logic              [ CELL_CNT_W-1:0]                 pb_free;
  logic signed       [    AVAIL_W-1:0]                 pb_avail;
  logic                                                pb_deq_valid;
  logic              [    CLASS_W-1:0]                 pb_deq_class;
  logic                                                pb_deq_ready;
  logic                                                pb_rd_en;
  logic                                                pb_rd_valid;
  gtm_beat_t                                           pb_rd_beat;
  logic                                                pb_wr1_valid;
  logic                                                pb_wr1_ready;
  gtm_beat_t                                           pb_wr1_beat;
  gtm_frame_evt_t                                      pb_wr1_append;
  logic              [ CELL_CNT_W-1:0]                 pb_refill_resv;

  // SPILL
  logic                                                spill_room;
  gtm_charge_ret_t                                     spill_ret;
  gtm_spill_evt_t                                      spill_evt;
  logic              [  SEG_CNT_W-1:0]                 seg_used;
  logic              [  SEG_CNT_W-1:0]                 seg_high;
  logic                                                spill_clk_en;

  // SCHEDULERS
  gtm_frame_evt_t                                      ltx_charge;
  gtm_frame_evt_t                                      stx_charge;
  logic                                                lsched_valid;
  logic                                                lsched_ready;
  gtm_beat_t                                           lsched_beat;
  logic                                                ssched_valid;
  logic                                                ssched_ready;
  gtm_beat_t                                           ssched_beat;

  // STATUS
  logic              [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] l2s_use;
  logic              [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] s2l_use;
  logic              [ BYTE_CNT_W-1:0]                 l2s_total;
  logic              [ BYTE_CNT_W-1:0]                 s2l_total;
  logic              [ BYTE_CNT_W-1:0]                 l2s_headroom_unused;
  logic              [ BYTE_CNT_W-1:0]                 s2l_headroom;

  // REGISTERS
  gtm_regs u_regs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_psel     (i_apb_psel),
      .i_penable  (i_apb_penable),
      .i_pwrite   (i_apb_pwrite),
      .i_paddr    (i_apb_paddr),
      .i_pwdata   (i_apb_pwdata),
      .i_pstrb    (i_apb_pstrb),
      .o_prdata   (o_apb_prdata),
      .o_pready   (o_apb_pready),
      .o_pslverr  (o_apb_pslverr),
      .o_cfg      (cfg),
      .i_status   (status),
      .i_local_evt(local_evt),
      .i_span_evt (span_evt),
      .i_l2s_evt  (l2s_evt),
      .i_s2l_evt  (s2l_evt),
      .i_ltx_evt  (ltx_charge),
      .i_stx_evt  (stx_charge),
      .i_spill_evt(spill_evt),
      .o_irq      (o_irq)
  );

  always_comb begin
    status              = '0;
    status.local_pause  = local_pause;
    status.span_pause   = span_pause;
    status.l2s_xoff     = l2s_xoff;
    status.s2l_xoff     = s2l_xoff;
    status.spill_mode   = spill_mode;
    status.spill_clk_en = spill_clk_en;
    status.l2s_use      = l2s_use;
    status.s2l_use      = s2l_use;
    status.l2s_total    = l2s_total;
    status.s2l_total    = s2l_total;
    status.s2l_headroom = s2l_headroom;
    status.pool_a_free  = pa_free;
    status.pool_b_free  = pb_free;
    status.seg_used     = seg_used;
    status.seg_high     = seg_high;
  end

  // PFC, BOTH PORTS
  gtm_pfc u_pfc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_lrx_tvalid  (i_lrx_tvalid),
      .o_lrx_tready  (o_lrx_tready),
      .i_lrx_tdata   (i_lrx_tdata),
      .i_lrx_tkeep   (i_lrx_tkeep),
      .i_lrx_tlast   (i_lrx_tlast),
      .i_lrx_tuser   (i_lrx_tuser),
      .i_srx_tvalid  (i_srx_tvalid),
      .o_srx_tready  (o_srx_tready),
      .i_srx_tdata   (i_srx_tdata),
      .i_srx_tkeep   (i_srx_tkeep),
      .i_srx_tlast   (i_srx_tlast),
      .i_srx_tuser   (i_srx_tuser),
      .o_l2s_valid   (l2s_in_valid),
      .o_l2s_beat    (l2s_in_beat),
      .o_s2l_valid   (s2l_in_valid),
      .o_s2l_beat    (s2l_in_beat),
      .o_local_pause (local_pause),
      .o_span_pause  (span_pause),
      .i_l2s_xoff    (l2s_xoff),
      .i_s2l_xoff    (s2l_xoff),
      .i_lsched_valid(lsched_valid),
      .o_lsched_ready(lsched_ready),
      .i_lsched_beat (lsched_beat),
      .i_ssched_valid(ssched_valid),
      .o_ssched_ready(ssched_ready),
      .i_ssched_beat (ssched_beat),
      .o_ltx_tvalid  (o_ltx_tvalid),
      .i_ltx_tready  (i_ltx_tready),
      .o_ltx_tdata   (o_ltx_tdata),
      .o_ltx_tkeep   (o_ltx_tkeep),
      .o_ltx_tlast   (o_ltx_tlast),
      .o_ltx_tuser   (o_ltx_tuser),
      .o_stx_tvalid  (o_stx_tvalid),
      .i_stx_tready  (i_stx_tready),
      .o_stx_tdata   (o_stx_tdata),
      .o_stx_tkeep   (o_stx_tkeep),
      .o_stx_tlast   (o_stx_tlast),
      .o_stx_tuser   (o_stx_tuser),
      .o_local_evt   (local_evt),
      .o_span_evt    (span_evt)
  );

  // LOCAL TO SPAN
  gtm_adm #(
      .DEEP(1'b0)
  ) u_adm_l2s (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg.l2s),
      .i_spill_cfg       (cfg.spill),
      .i_in_valid        (l2s_in_valid),
      .i_in_beat         (l2s_in_beat),
      .o_pool_valid      (pa_wr_valid),
      .o_pool_beat       (pa_wr_beat),
      .i_pool_avail      (pa_avail),
      .i_pool_class_cells(pa_class_cells),
      .o_spill_valid     (l2s_spill_valid_unused),
      .o_spill_beat      (l2s_spill_beat_unused),
      .i_spill_room      (1'b0),
      .i_spill_ret       ('0),
      .o_spill_mode      (l2s_spill_mode_unused),
      .o_spill_epoch     (l2s_spill_epoch_unused),
      .i_spill_caught    ('0),
      .i_pool_epoch      ('0),
      .i_deq             (stx_charge),
      .o_xoff            (l2s_xoff),
      .o_use             (l2s_use),
      .o_total           (l2s_total),
      .o_headroom        (l2s_headroom_unused),
      .o_evt             (l2s_evt)
  );

  gtm_cell #(
      .NUM_CELLS  (POOL_CELLS),
      .NUM_WRITERS(1)
  ) u_pool_a (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr0_valid  (pa_wr_valid),
      .i_wr0_beat   (pa_wr_beat),
      .i_wr1_valid  (1'b0),
      .o_wr1_ready  (pa_wr1_ready_unused),
      .i_wr1_beat   ('0),
      .o_wr1_append (pa_wr1_append_unused),
      .i_join       ('0),
      .o_epoch      (pa_epoch_unused),
      .i_deq_valid  (pa_deq_valid),
      .i_deq_class  (pa_deq_class),
      .o_deq_ready  (pa_deq_ready),
      .i_rd_en      (pa_rd_en),
      .o_rd_valid   (pa_rd_valid),
      .o_rd_beat    (pa_rd_beat),
      .o_class_ready(pa_class_ready),
      .o_head_bytes (pa_head_bytes),
      .o_class_cells(pa_class_cells),
      .o_main_cells (pa_main_cells_unused),
      .o_free_cells (pa_free),
      .i_ext_resv   ('0),
      .o_avail_cells(pa_avail)
  );

  gtm_sched u_sched_span (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_port_cfg   (cfg.span_port),
      .i_rate       (RATE_100G),
      .i_pause      (span_pause),
      .i_pfc_sent   (span_evt.tx_pfc_valid),
      .i_class_ready(pa_class_ready),
      .i_head_bytes (pa_head_bytes),
      .o_deq_valid  (pa_deq_valid),
      .o_deq_class  (pa_deq_class),
      .i_deq_ready  (pa_deq_ready),
      .o_rd_en      (pa_rd_en),
      .i_rd_valid   (pa_rd_valid),
      .i_rd_beat    (pa_rd_beat),
      .o_charge     (stx_charge),
      .o_tx_valid   (ssched_valid),
      .i_tx_ready   (ssched_ready),
      .o_tx_beat    (ssched_beat)
  );

  // SPAN TO LOCAL
  gtm_adm #(
      .DEEP(1'b1)
  ) u_adm_s2l (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg.s2l),
      .i_spill_cfg       (cfg.spill),
      .i_in_valid        (s2l_in_valid),
      .i_in_beat         (s2l_in_beat),
      .o_pool_valid      (pb_wr0_valid),
      .o_pool_beat       (pb_wr0_beat),
      .i_pool_avail      (pb_avail),
      .i_pool_class_cells(pb_class_cells),
      .o_spill_valid     (spill_in_valid),
      .o_spill_beat      (spill_in_beat),
      .i_spill_room      (spill_room),
      .i_spill_ret       (spill_ret),
      .o_spill_mode      (spill_mode),
      .o_spill_epoch     (spill_epoch),
      .i_spill_caught    (spill_caught),
      .i_pool_epoch      (pb_epoch),
      .i_deq             (ltx_charge),
      .o_xoff            (s2l_xoff),
      .o_use             (s2l_use),
      .o_total           (s2l_total),
      .o_headroom        (s2l_headroom),
      .o_evt             (s2l_evt)
  );

  gtm_cell #(
      .NUM_CELLS  (POOL_CELLS),
      .NUM_WRITERS(2)
  ) u_pool_b (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr0_valid  (pb_wr0_valid),
      .i_wr0_beat   (pb_wr0_beat),
      .i_wr1_valid  (pb_wr1_valid),
      .o_wr1_ready  (pb_wr1_ready),
      .i_wr1_beat   (pb_wr1_beat),
      .o_wr1_append (pb_wr1_append),
      .i_join       (pb_join),
      .o_epoch      (pb_epoch),
      .i_deq_valid  (pb_deq_valid),
      .i_deq_class  (pb_deq_class),
      .o_deq_ready  (pb_deq_ready),
      .i_rd_en      (pb_rd_en),
      .o_rd_valid   (pb_rd_valid),
      .o_rd_beat    (pb_rd_beat),
      .o_class_ready(pb_class_ready),
      .o_head_bytes (pb_head_bytes),
      .o_class_cells(pb_class_cells),
      .o_main_cells (pb_main_cells),
      .o_free_cells (pb_free),
      .i_ext_resv   (pb_refill_resv),
      .o_avail_cells(pb_avail)
  );

  gtm_spill u_spill (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg.spill),
      .i_spill_mode   (spill_mode),
      .i_in_valid     (spill_in_valid),
      .i_in_beat      (spill_in_beat),
      .o_room         (spill_room),
      .o_ret          (spill_ret),
      .o_pb_valid     (pb_wr1_valid),
      .i_pb_ready     (pb_wr1_ready),
      .o_pb_beat      (pb_wr1_beat),
      .i_pb_append    (pb_wr1_append),
      .i_pb_avail     (pb_avail),
      .i_pb_main_cells(pb_main_cells),
      .i_tx_paused    (local_pause),
      .o_pb_resv      (pb_refill_resv),
      .o_caught_up    (spill_caught),
      .i_adm_epoch    (spill_epoch),
      .i_pb_epoch     (pb_epoch),
      .o_pb_join      (pb_join),
      .o_hbm_awvalid  (o_hbm_awvalid),
      .i_hbm_awready  (i_hbm_awready),
      .o_hbm_awid     (o_hbm_awid),
      .o_hbm_awaddr   (o_hbm_awaddr),
      .o_hbm_awlen    (o_hbm_awlen),
      .o_hbm_awsize   (o_hbm_awsize),
      .o_hbm_awburst  (o_hbm_awburst),
      .o_hbm_wvalid   (o_hbm_wvalid),
      .i_hbm_wready   (i_hbm_wready),
      .o_hbm_wdata    (o_hbm_wdata),
      .o_hbm_wstrb    (o_hbm_wstrb),
      .o_hbm_wlast    (o_hbm_wlast),
      .i_hbm_bvalid   (i_hbm_bvalid),
      .o_hbm_bready   (o_hbm_bready),
      .i_hbm_bid      (i_hbm_bid),
      .i_hbm_bresp    (i_hbm_bresp),
      .o_hbm_arvalid  (o_hbm_arvalid),
      .i_hbm_arready  (i_hbm_arready),
      .o_hbm_arid     (o_hbm_arid),
      .o_hbm_araddr   (o_hbm_araddr),
      .o_hbm_arlen    (o_hbm_arlen),
      .o_hbm_arsize   (o_hbm_arsize),
      .o_hbm_arburst  (o_hbm_arburst),
      .i_hbm_rvalid   (i_hbm_rvalid),
      .o_hbm_rready   (o_hbm_rready),
      .i_hbm_rid      (i_hbm_rid),
      .i_hbm_rdata    (i_hbm_rdata),
      .i_hbm_rresp    (i_hbm_rresp),
      .i_hbm_rlast    (i_hbm_rlast),
      .o_seg_used     (seg_used),
      .o_seg_high     (seg_high),
      .o_clk_en       (spill_clk_en),
      .o_evt          (spill_evt)
  );

  gtm_sched u_sched_local (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_port_cfg   (cfg.local_port),
      .i_rate       (cfg.local_rate),
      .i_pause      (local_pause),
      .i_pfc_sent   (local_evt.tx_pfc_valid),
      .i_class_ready(pb_class_ready),
      .i_head_bytes (pb_head_bytes),
      .o_deq_valid  (pb_deq_valid),
      .o_deq_class  (pb_deq_class),
      .i_deq_ready  (pb_deq_ready),
      .o_rd_en      (pb_rd_en),
      .i_rd_valid   (pb_rd_valid),
      .i_rd_beat    (pb_rd_beat),
      .o_charge     (ltx_charge),
      .o_tx_valid   (lsched_valid),
      .i_tx_ready   (lsched_ready),
      .o_tx_beat    (lsched_beat)
  );

  // ASSERTIONS
  // Pool B's free cells less every reservation never fall below zero. The
  // rule rests on admission and the spill unit together, so it is checked
  // here rather than in pool B, whose own testbench drives reservations freely.
`ifndef SYNTHESIS
  a_pool_b_avail_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pb_avail >= 0)
  else $error("gtm_top: pool B free cells less reservations fell to %0d", pb_avail);
`endif

endmodule
