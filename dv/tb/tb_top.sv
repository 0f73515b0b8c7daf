// Top-level testbench of gtm_top.
`timescale 1ps / 1ps
module tb_top;
  import gtm_pkg::*;
  import gtm_tb_pkg::*;
  import gtm_model_pkg::*;

  localparam int CLK_HALF_PS = 1250;

  // REGISTER MAP
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_LOCAL_RATE = 16'h0004;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_CNT_CLEAR = 16'h0018;
  localparam logic [15:0] REG_PORT_BASE[2] = '{16'h0100, 16'h0200};
  localparam logic [15:0] PORT_PCP_MAP = 16'h0000;
  localparam logic [15:0] PORT_CTRL = 16'h0004;
  localparam logic [15:0] PORT_PAUSE_TIME = 16'h0008;
  localparam logic [15:0] PORT_SRC_MAC_LO = 16'h000C;
  localparam logic [15:0] PORT_SRC_MAC_HI = 16'h0010;
  localparam logic [15:0] PORT_STRICT = 16'h0014;
  localparam logic [15:0] REG_ADM_BASE[2] = '{16'h0300, 16'h0400};
  localparam logic [15:0] ADM_LOSSLESS = 16'h0000;
  localparam logic [15:0] ADM_ALPHA = 16'h0004;
  localparam logic [15:0] ADM_POOL_LIMIT = 16'h0008;
  localparam logic [15:0] ADM_HEADROOM = 16'h000C;
  localparam logic [15:0] ADM_SPAN_KM = 16'h0010;
  localparam logic [15:0] ADM_HDRM_EXTRA = 16'h0014;
  localparam logic [15:0] ADM_XON_DELTA = 16'h0018;
  localparam logic [15:0] REG_SPILL_CTRL = 16'h0500;
  localparam logic [15:0] REG_PAUSE = 16'h0600;
  localparam logic [15:0] REG_XOFF = 16'h0604;
  localparam logic [15:0] REG_SPILL_MODE = 16'h0608;
  localparam logic [15:0] REG_POOL_A_FREE = 16'h0610;
  localparam logic [15:0] REG_POOL_B_FREE = 16'h0614;
  localparam logic [15:0] REG_L2S_TOTAL = 16'h0618;
  localparam logic [15:0] REG_L2S_USE = 16'h0640;
  // counters, per class at +8c, per port at +0x400
  localparam logic [15:0] CNT_PORT_BASE[2] = '{16'h1000, 16'h1400};
  localparam logic [15:0] CNT_RX_FRAMES = 16'h0000;
  localparam logic [15:0] CNT_TX_FRAMES = 16'h0080;
  localparam logic [15:0] CNT_TX_BYTES = 16'h00C0;
  localparam logic [15:0] CNT_RX_ERR = 16'h0100;
  localparam logic [15:0] CNT_RUNT = 16'h0140;
  localparam logic [15:0] CNT_GIANT = 16'h0180;
  localparam logic [15:0] CNT_MAC_CTRL = 16'h01C0;
  localparam logic [15:0] CNT_PFC_RX = 16'h0200;
  localparam logic [15:0] CNT_PFC_TX = 16'h0240;
  localparam logic [15:0] CNT_ADM_BASE[2] = '{16'h1800, 16'h1C00};
  localparam logic [15:0] CNT_LOSSY_DROP = 16'h0080;
  localparam logic [15:0] CNT_OVERRUN_DROP = 16'h00C0;
  localparam logic [31:0] ID_VALUE = 32'h47544D01;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLK_HALF_PS) clk = ~clk;

  always @(posedge clk) now <= now + 1;

  // DUT SIGNALS
  logic                  lrx_tvalid;
  logic                  lrx_tready;
  logic [DATA_W-1:0]     lrx_tdata;
  logic [KEEP_W-1:0]     lrx_tkeep;
  logic                  lrx_tlast;
  logic                  lrx_tuser;
  logic                  ltx_tvalid;
  logic                  ltx_tready;
  logic [DATA_W-1:0]     ltx_tdata;
  logic [KEEP_W-1:0]     ltx_tkeep;
  logic                  ltx_tlast;
  logic                  ltx_tuser;
  logic                  srx_tvalid;
  logic                  srx_tready;
  logic [DATA_W-1:0]     srx_tdata;
  logic [KEEP_W-1:0]     srx_tkeep;
  logic                  srx_tlast;
  logic                  srx_tuser;
  logic                  stx_tvalid;
  logic                  stx_tready;
  logic [DATA_W-1:0]     stx_tdata;
  logic [KEEP_W-1:0]     stx_tkeep;
  logic                  stx_tlast;
  logic                  stx_tuser;
  logic                  hbm_awvalid;
  logic                  hbm_awready;
  logic [HBM_ID_W-1:0]   hbm_awid;
  logic [HBM_ADDR_W-1:0] hbm_awaddr;
  logic [7:0]            hbm_awlen;
  logic [2:0]            hbm_awsize;
  logic [1:0]            hbm_awburst;
  logic                  hbm_wvalid;
  logic                  hbm_wready;
  logic [DATA_W-1:0]     hbm_wdata;
  logic [KEEP_W-1:0]     hbm_wstrb;
  logic                  hbm_wlast;
  logic                  hbm_bvalid;
  logic                  hbm_bready;
  logic [HBM_ID_W-1:0]   hbm_bid;
  logic [1:0]            hbm_bresp;
  logic                  hbm_arvalid;
  logic                  hbm_arready;
  logic [HBM_ID_W-1:0]   hbm_arid;
  logic [HBM_ADDR_W-1:0] hbm_araddr;
  logic [7:0]            hbm_arlen;
  logic [2:0]            hbm_arsize;
  logic [1:0]            hbm_arburst;
  logic                  hbm_rvalid;
  logic                  hbm_rready;
  logic [HBM_ID_W-1:0]   hbm_rid;
  logic [DATA_W-1:0]     hbm_rdata;
  logic [1:0]            hbm_rresp;
  logic                  hbm_rlast;
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0]            apb_pstrb;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic                  irq;

  gtm_top dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_lrx_tvalid  (lrx_tvalid),
    .o_lrx_tready  (lrx_tready),
    .i_lrx_tdata   (lrx_tdata),
    .i_lrx_tkeep   (lrx_tkeep),
    .i_lrx_tlast   (lrx_tlast),
    .i_lrx_tuser   (lrx_tuser),
    .o_ltx_tvalid  (ltx_tvalid),
    .i_ltx_tready  (ltx_tready),
    .o_ltx_tdata   (ltx_tdata),
    .o_ltx_tkeep   (ltx_tkeep),
    .o_ltx_tlast   (ltx_tlast),
    .o_ltx_tuser   (ltx_tuser),
    .i_srx_tvalid  (srx_tvalid),
    .o_srx_tready  (srx_tready),
    .i_srx_tdata   (srx_tdata),
    .i_srx_tkeep   (srx_tkeep),
    .i_srx_tlast   (srx_tlast),
    .i_srx_tuser   (srx_tuser),
    .o_stx_tvalid  (stx_tvalid),
    .i_stx_tready  (stx_tready),
    .o_stx_tdata   (stx_tdata),
    .o_stx_tkeep   (stx_tkeep),
    .o_stx_tlast   (stx_tlast),
    .o_stx_tuser   (stx_tuser),
    .o_hbm_awvalid (hbm_awvalid),
    .i_hbm_awready (hbm_awready),
    .o_hbm_awid    (hbm_awid),
    .o_hbm_awaddr  (hbm_awaddr),
    .o_hbm_awlen   (hbm_awlen),
    .o_hbm_awsize  (hbm_awsize),
    .o_hbm_awburst (hbm_awburst),
    .o_hbm_wvalid  (hbm_wvalid),
    .i_hbm_wready  (hbm_wready),
    .o_hbm_wdata   (hbm_wdata),
    .o_hbm_wstrb   (hbm_wstrb),
    .o_hbm_wlast   (hbm_wlast),
    .i_hbm_bvalid  (hbm_bvalid),
    .o_hbm_bready  (hbm_bready),
    .i_hbm_bid     (hbm_bid),
    .i_hbm_bresp   (hbm_bresp),
    .o_hbm_arvalid (hbm_arvalid),
    .i_hbm_arready (hbm_arready),
    .o_hbm_arid    (hbm_arid),
    .o_hbm_araddr  (hbm_araddr),
    .o_hbm_arlen   (hbm_arlen),
    .o_hbm_arsize  (hbm_arsize),
    .o_hbm_arburst (hbm_arburst),
    .i_hbm_rvalid  (hbm_rvalid),
    .o_hbm_rready  (hbm_rready),
    .i_hbm_rid     (hbm_rid),
    .i_hbm_rdata   (hbm_rdata),
    .i_hbm_rresp   (hbm_rresp),
    .i_hbm_rlast   (hbm_rlast),
    .i_apb_psel    (apb_psel),
    .i_apb_penable (apb_penable),
    .i_apb_pwrite  (apb_pwrite),
    .i_apb_paddr   (apb_paddr),
    .i_apb_pwdata  (apb_pwdata),
    .i_apb_pstrb   (apb_pstrb),
    .o_apb_prdata  (apb_prdata),
    .o_apb_pready  (apb_pready),
    .o_apb_pslverr (apb_pslverr),
    .o_irq         (irq)
  );

  // LINK PARTNERS
  gtm_link_partner #(
    .NAME ("local_switch")
  ) u_local (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .o_tvalid (lrx_tvalid),
    .i_tready (lrx_tready),
    .o_tdata  (lrx_tdata),
    .o_tkeep  (lrx_tkeep),
    .o_tlast  (lrx_tlast),
    .o_tuser  (lrx_tuser),
    .i_tvalid (ltx_tvalid),
    .o_tready (ltx_tready),
    .i_tdata  (ltx_tdata),
    .i_tkeep  (ltx_tkeep),
    .i_tlast  (ltx_tlast),
    .i_tuser  (ltx_tuser)
  );

  gtm_link_partner #(
    .NAME ("far_extender")
  ) u_span (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .o_tvalid (srx_tvalid),
    .i_tready (srx_tready),
    .o_tdata  (srx_tdata),
    .o_tkeep  (srx_tkeep),
    .o_tlast  (srx_tlast),
    .o_tuser  (srx_tuser),
    .i_tvalid (stx_tvalid),
    .o_tready (stx_tready),
    .i_tdata  (stx_tdata),
    .i_tkeep  (stx_tkeep),
    .i_tlast  (stx_tlast),
    .i_tuser  (stx_tuser)
  );

  gtm_apb_bfm u_apb (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_psel    (apb_psel),
    .o_penable (apb_penable),
    .o_pwrite  (apb_pwrite),
    .o_paddr   (apb_paddr),
    .o_pwdata  (apb_pwdata),
    .o_pstrb   (apb_pstrb),
    .i_prdata  (apb_prdata),
    .i_pready  (apb_pready),
    .i_pslverr (apb_pslverr)
  );

  // HBM
  `include "tb_hbm.svh"

  // MODEL AND SCOREBOARD
  gtm_model model = new();

  initial begin
    model.tx_time[PORT_LOCAL] = u_local.u_sink.timeline;
    model.tx_time[PORT_SPAN]  = u_span.u_sink.timeline;
  end

`ifdef GTM_NETLIST
  // The netlist keeps no internal status or event, so only the checks on the
  // model's own counts run against it.
  always @(posedge clk) if (rst_n) model.count_check();
`else
  always @(posedge clk) if (rst_n) model.cycle_check(dut.status, dut.l2s_evt, dut.s2l_evt);
`endif

  // Observed frames go to the model every cycle
  always @(posedge clk) begin
    while (u_local.u_src.sent_q.size() > 0) model.rx_frame(PORT_LOCAL, u_local.u_src.sent_q.pop_front());
    while (u_span.u_src.sent_q.size() > 0) begin
      gtm_frame f;
      f = u_span.u_src.sent_q.pop_front();
      model.rx_frame(PORT_SPAN, f);
      lane_watch_sent(f);
    end
    while (u_local.rx_q.size() > 0) model.tx_frame(PORT_LOCAL, u_local.rx_q.pop_front());
    while (u_span.rx_q.size() > 0) model.tx_frame(PORT_SPAN, u_span.rx_q.pop_front());
  end

  // Ready and valid outputs are low in reset
  always @(posedge clk) begin
    if (!rst_n && (lrx_tready || srx_tready || ltx_tvalid || stx_tvalid || apb_pready
                   || hbm_awvalid || hbm_wvalid || hbm_arvalid || hbm_bready || hbm_rready))
      tb_error("a ready or valid output is high in reset");
  end

  // TEST CONTROL
  string       test_name;
  int unsigned seed = 1;
  longint      watchdog_cycles = 200_000;
  int unsigned seq_next[2] = '{0, 0};

  `include "tb_tasks.svh"
  `include "tb_lane_watch.svh"
  `include "tb_tests.svh"
`ifndef GTM_NETLIST
  `include "tb_deep_tests.svh"
  `include "tb_deep_limit_tests.svh"
  `include "tb_pool_tests.svh"
  `include "tb_reg_tests.svh"
  `include "tb_reg_walk.svh"
  `include "tb_span_tests.svh"
  `include "tb_handover_tests.svh"
  `include "tb_handover_cases.svh"
  `include "tb_counter_tests.svh"
  `include "tb_spec_tests.svh"
  `include "tb_misc_fault_tests.svh"
  `include "tb_deep_fault_tests.svh"
  `include "tb_deep_stale_tests.svh"
  `include "tb_deep_stale_hdr_tests.svh"
`endif

  // Cycle watchdog
  always @(posedge clk) begin
    if (now > watchdog_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", now);
      $finish;
    end
  end

  initial begin
    int loaded;
    bit known;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($urandom(seed));
    loaded = load_pfc_cases("dv/tests/cases/pfc_frames.hex");
    if (loaded <= 0) begin
      $display("TEST FAILED: cannot read dv/tests/cases/pfc_frames.hex");
      $finish;
    end
    $display("test %s seed %0d, %0d reference frames", test_name, seed, loaded);
    check_pfc_builder();
    known = 1'b0;
    foreach (known_tests[i]) if (known_tests[i] == test_name) known = 1'b1;
`ifndef GTM_NETLIST
    foreach (reg_test_names[i]) if (reg_test_names[i] == test_name) known = 1'b1;
    foreach (span_test_names[i]) if (span_test_names[i] == test_name) known = 1'b1;
    foreach (handover_test_names[i]) if (handover_test_names[i] == test_name) known = 1'b1;
    foreach (handover_case_tests[i]) if (handover_case_tests[i] == test_name) known = 1'b1;
    foreach (counter_test_names[i]) if (counter_test_names[i] == test_name) known = 1'b1;
    foreach (deep_fault_test_names[i]) if (deep_fault_test_names[i] == test_name) known = 1'b1;
`endif
    if (!known) begin
      $display("TEST FAILED: unknown test %s", test_name);
      $finish;
    end
    test_started = 1'b1;
  end

endmodule
