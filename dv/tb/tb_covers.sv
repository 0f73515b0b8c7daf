// Cover points of the top-level test plan, bound into gtm_top.
module tb_covers
  import gtm_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_lrx_tvalid,
  input logic                  o_lrx_tready,
  input logic                  i_lrx_tlast,
  input logic                  i_srx_tvalid,
  input logic                  o_srx_tready,
  input logic                  i_srx_tlast,
  input logic                  o_hbm_awvalid,
  input logic                  i_hbm_awready,
  input logic [HBM_ADDR_W-1:0] o_hbm_awaddr,
  input logic                  o_hbm_wvalid,
  input logic                  i_hbm_wready,
  input logic                  i_hbm_bvalid,
  input logic                  o_hbm_bready,
  input logic [1:0]            i_hbm_bresp,
  input logic                  o_hbm_arvalid,
  input logic                  i_hbm_arready,
  input logic                  i_hbm_rvalid,
  input logic                  o_hbm_rready,
  input logic [1:0]            i_hbm_rresp,
  input logic                  i_hbm_rlast,
  input logic                  i_apb_psel,
  input logic                  i_apb_penable,
  input logic                  o_apb_pready,
  input logic                  o_apb_pslverr,
  input gtm_cfg_t              cfg,
  input gtm_status_t           status,
  input gtm_pfc_port_evt_t     local_evt,
  input gtm_pfc_port_evt_t     span_evt,
  input gtm_adm_evt_t          l2s_evt,
  input gtm_adm_evt_t          s2l_evt,
  input gtm_spill_evt_t        spill_evt
);

  localparam int OUT_W = 8;

  logic [OUT_W-1:0]       reads_out;   // HBM reads without their last beat
  logic [OUT_W-1:0]       writes_out;  // HBM writes without a response
  logic [NUM_CLASSES-1:0] local_pause_q;
  logic [NUM_CLASSES-1:0] span_pause_q;
  logic [NUM_CLASSES-1:0] spill_mode_q;
  gtm_rate_e              local_rate_q;
  logic                   rst_q;
  logic                   lrx_open;
  logic                   srx_open;

  // HISTORY
  always_ff @(posedge i_clk) begin
    rst_q         <= i_rst_n;
    local_pause_q <= status.local_pause;
    span_pause_q  <= status.span_pause;
    spill_mode_q  <= status.spill_mode;
    local_rate_q  <= cfg.local_rate;
    if (!i_rst_n) begin
      reads_out  <= '0;
      writes_out <= '0;
      lrx_open   <= 1'b0;
      srx_open   <= 1'b0;
    end else begin
      reads_out  <= reads_out + OUT_W'(o_hbm_arvalid && i_hbm_arready)
                  - OUT_W'(i_hbm_rvalid && o_hbm_rready && i_hbm_rlast);
      writes_out <= writes_out + OUT_W'(o_hbm_awvalid && i_hbm_awready)
                  - OUT_W'(i_hbm_bvalid && o_hbm_bready);
      if (i_lrx_tvalid && o_lrx_tready) lrx_open <= !i_lrx_tlast;
      if (i_srx_tvalid && o_srx_tready) srx_open <= !i_srx_tlast;
    end
  end

  // CORNER CASES OF THE DEEP PATH
  cp_span_pause_refill: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ((status.span_pause & ~span_pause_q) != '0) && (reads_out != '0));
  cp_local_pause_refill: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ((status.local_pause & ~local_pause_q & status.spill_mode) != '0) && (reads_out != '0));
  cp_spill_exit_inflight: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ((spill_mode_q & ~status.spill_mode) != '0) && ((reads_out != '0) || (writes_out != '0)));
  cp_seg_last_block: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hbm_awvalid && i_hbm_awready && (o_hbm_awaddr[15:8] == 8'hFF));
  cp_rd_slverr: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hbm_rvalid && o_hbm_rready && i_hbm_rresp[1]);
  cp_wr_slverr: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hbm_bvalid && o_hbm_bready && i_hbm_bresp[1]);
  cp_reads_max: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reads_out == OUT_W'(HBM_TAGS));
  cp_ar_stall: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hbm_arvalid && !i_hbm_arready);
  cp_w_stall: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hbm_wvalid && !i_hbm_wready);
  cp_all_spill: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status.spill_mode == '1);
  cp_pool_b_short: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (status.spill_mode != '0) && (status.pool_b_free < CELL_CNT_W'(300)));
  cp_seg_drop: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    spill_evt.seg_drop.valid);
  cp_hbm_err_frame: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    spill_evt.hbm_err.valid);
  cp_hbm_lost: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    spill_evt.lost.valid);

  // PAUSE AND RATE
  cp_rate_drop_pause: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (cfg.local_rate != local_rate_q) && (status.local_pause != '0));
  cp_local_pause_all: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status.local_pause == '1);
  cp_span_pause_all: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status.span_pause == '1);
  cp_pfc_rx_local: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    local_evt.pfc_valid);
  cp_pfc_rx_span: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    span_evt.pfc_valid);
  cp_pfc_tx_local: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    local_evt.tx_pfc_valid);
  cp_pfc_tx_span: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    span_evt.tx_pfc_valid);

  // ADMISSION
  cp_l2s_xoff: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status.l2s_xoff != '0);
  cp_s2l_xoff: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status.s2l_xoff != '0);
  cp_l2s_lossy_drop: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    l2s_evt.lossy_drop.valid);
  cp_s2l_lossy_drop: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    s2l_evt.lossy_drop.valid);

  // RECEIVE CLASSIFICATION
  cp_runt: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    local_evt.runt.valid || span_evt.runt.valid);
  cp_giant: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    local_evt.giant.valid || span_evt.giant.valid);
  cp_mac_ctrl: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    local_evt.mac_ctrl.valid || span_evt.mac_ctrl.valid);
  cp_rx_err: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    local_evt.rx_err.valid || span_evt.rx_err.valid);

  // RESET AND REGISTERS
  cp_reset_mid_frame: cover property (@(posedge i_clk)
    !i_rst_n && rst_q && (lrx_open || srx_open));
  cp_first_cycle_rx: cover property (@(posedge i_clk)
    i_rst_n && !rst_q && i_lrx_tvalid && i_srx_tvalid);
  cp_apb_slverr: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable && o_apb_pready && o_apb_pslverr);

endmodule

bind gtm_top tb_covers u_covers (.*);
