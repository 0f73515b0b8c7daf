// Gate-level testbench of the synthesized gtm_top, started from unknown state.
`timescale 1ps / 1ps
module tb_gate;

  localparam int DATA_W = 512;
  localparam int KEEP_W = DATA_W / 8;
  localparam int HBM_ID_W = 6;
  localparam int HBM_ADDR_W = 40;
  localparam int RESET_CYCLES = 16;
  localparam int TIMEOUT_CYCLES = 2_000;  // the passing run ends near cycle 250
  localparam int MAX_ERRORS = 20;
  localparam int NUM_FRAMES = 4;  // each way
  localparam int MAX_BYTES = 1600;
  localparam logic [31:0] ID_VALUE = 32'h47544D01;

  // FRAME LENGTHS AND PRIORITIES
  // Lengths cross one, two and many beats, and the last is one byte past a beat.
  int frame_len[NUM_FRAMES] = '{64, 129, 1500, 193};
  int frame_prio[NUM_FRAMES] = '{0, 3, 5, 7};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1250 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT SIGNALS
  logic                  lrx_tvalid = 1'b0;
  logic                  lrx_tready;
  logic [DATA_W-1:0]     lrx_tdata = '0;
  logic [KEEP_W-1:0]     lrx_tkeep = '0;
  logic                  lrx_tlast = 1'b0;
  logic                  ltx_tvalid;
  logic [DATA_W-1:0]     ltx_tdata;
  logic [KEEP_W-1:0]     ltx_tkeep;
  logic                  ltx_tlast;
  logic                  ltx_tuser;
  logic                  srx_tvalid = 1'b0;
  logic                  srx_tready;
  logic [DATA_W-1:0]     srx_tdata = '0;
  logic [KEEP_W-1:0]     srx_tkeep = '0;
  logic                  srx_tlast = 1'b0;
  logic                  stx_tvalid;
  logic [DATA_W-1:0]     stx_tdata;
  logic [KEEP_W-1:0]     stx_tkeep;
  logic                  stx_tlast;
  logic                  stx_tuser;
  logic                  hbm_awvalid;
  logic                  hbm_wvalid;
  logic                  hbm_bready;
  logic                  hbm_arvalid;
  logic                  hbm_rready;
  logic                  apb_psel = 1'b0;
  logic                  apb_penable = 1'b0;
  logic                  apb_pwrite = 1'b0;
  logic [15:0]           apb_paddr = '0;
  logic [31:0]           apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic                  irq;

  /* verilator lint_off PINCONNECTEMPTY */
  gtm_top u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_lrx_tvalid   (lrx_tvalid),
    .o_lrx_tready   (lrx_tready),
    .i_lrx_tdata    (lrx_tdata),
    .i_lrx_tkeep    (lrx_tkeep),
    .i_lrx_tlast    (lrx_tlast),
    .i_lrx_tuser    (1'b0),
    .o_ltx_tvalid   (ltx_tvalid),
    .i_ltx_tready   (1'b1),
    .o_ltx_tdata    (ltx_tdata),
    .o_ltx_tkeep    (ltx_tkeep),
    .o_ltx_tlast    (ltx_tlast),
    .o_ltx_tuser    (ltx_tuser),
    .i_srx_tvalid   (srx_tvalid),
    .o_srx_tready   (srx_tready),
    .i_srx_tdata    (srx_tdata),
    .i_srx_tkeep    (srx_tkeep),
    .i_srx_tlast    (srx_tlast),
    .i_srx_tuser    (1'b0),
    .o_stx_tvalid   (stx_tvalid),
    .i_stx_tready   (1'b1),
    .o_stx_tdata    (stx_tdata),
    .o_stx_tkeep    (stx_tkeep),
    .o_stx_tlast    (stx_tlast),
    .o_stx_tuser    (stx_tuser),
    .o_hbm_awvalid  (hbm_awvalid),
    .i_hbm_awready  (1'b1),
    .o_hbm_awid     (),
    .o_hbm_awaddr   (),
    .o_hbm_awlen    (),
    .o_hbm_awsize   (),
    .o_hbm_awburst  (),
    .o_hbm_wvalid   (hbm_wvalid),
    .i_hbm_wready   (1'b1),
    .o_hbm_wdata    (),
    .o_hbm_wstrb    (),
    .o_hbm_wlast    (),
    .i_hbm_bvalid   (1'b0),
    .o_hbm_bready   (hbm_bready),
    .i_hbm_bid      ({HBM_ID_W{1'b0}}),
    .i_hbm_bresp    (2'b00),
    .o_hbm_arvalid  (hbm_arvalid),
    .i_hbm_arready  (1'b1),
    .o_hbm_arid     (),
    .o_hbm_araddr   (),
    .o_hbm_arlen    (),
    .o_hbm_arsize   (),
    .o_hbm_arburst  (),
    .i_hbm_rvalid   (1'b0),
    .o_hbm_rready   (hbm_rready),
    .i_hbm_rid      ({HBM_ID_W{1'b0}}),
    .i_hbm_rdata    ({DATA_W{1'b0}}),
    .i_hbm_rresp    (2'b00),
    .i_hbm_rlast    (1'b0),
    .i_apb_psel     (apb_psel),
    .i_apb_penable  (apb_penable),
    .i_apb_pwrite   (apb_pwrite),
    .i_apb_paddr    (apb_paddr),
    .i_apb_pwdata   (32'h0),
    .i_apb_pstrb    (4'h0),
    .o_apb_prdata   (apb_prdata),
    .o_apb_pready   (apb_pready),
    .o_apb_pslverr  (apb_pslverr),
    .o_irq          (irq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CONTROL OUTPUTS
  wire [11:0] control = {lrx_tready, srx_tready, ltx_tvalid, stx_tvalid, hbm_awvalid,
                         hbm_wvalid, hbm_bready, hbm_arvalid, hbm_rready, apb_pready,
                         apb_pslverr, irq};
  wire [3:0]  tx_flags = {ltx_tlast, ltx_tuser, stx_tlast, stx_tuser};

  // The testbench drives and samples on the falling edge, so zero-delay cells
  // never race it. Control outputs are checked from the second reset cycle on,
  // once every control flop has seen a reset edge.
  always @(negedge clk) begin
    if (cycle >= 2 && ^control === 1'bx) begin
      $display("ERROR cycle %0d: control output unknown %b", cycle, control);
      errors = errors + 1;
    end
    if (!rst_n && cycle >= 2 && (lrx_tready !== 1'b0 || srx_tready !== 1'b0)) begin
      $display("ERROR cycle %0d: a receive port is ready in reset", cycle);
      errors = errors + 1;
    end
    if (rst_n && ((ltx_tvalid && ^{ltx_tlast, ltx_tuser, ltx_tkeep} === 1'bx)
               || (stx_tvalid && ^{stx_tlast, stx_tuser, stx_tkeep} === 1'bx))) begin
      $display("ERROR cycle %0d: transmit beat flags unknown %b", cycle, tx_flags);
      errors = errors + 1;
    end
    if (rst_n && (hbm_awvalid || hbm_wvalid || hbm_arvalid)) begin
      $display("ERROR cycle %0d: HBM request without spilling", cycle);
      errors = errors + 1;
    end
  end

  // FRAME CONTENT
  // Destination, source, 802.1Q tag, an ethertype of local use, then bytes
  // made from the port, frame number and offset.
  function automatic logic [7:0] frame_byte(int port, int index, int offset);
    logic [15:0] tci;
    tci = {3'(frame_prio[index]), 13'h00A};
    case (offset)
      0, 1, 2, 3, 4:    frame_byte = (offset == 0) ? 8'h02 : 8'h00;
      5:                frame_byte = 8'(8'h20 + port);
      6:                frame_byte = 8'h02;
      7, 8, 9, 10:      frame_byte = 8'h00;
      11:               frame_byte = 8'(8'h10 + port);
      12:               frame_byte = 8'h81;
      13:               frame_byte = 8'h00;
      14:               frame_byte = tci[15:8];
      15:               frame_byte = tci[7:0];
      16:               frame_byte = 8'h88;
      17:               frame_byte = 8'hB5;
      default:          frame_byte = 8'(port * 101 + index * 37 + offset * 13);
    endcase
  endfunction

  // SOURCES
  task automatic send_frame(input int port, input int index);
    int offset;
    offset = 0;
    while (offset < frame_len[index]) begin
      logic [DATA_W-1:0] data;
      logic [KEEP_W-1:0] keep;
      data = '0;
      keep = '0;
      for (int i = 0; i < KEEP_W; i++) begin
        if (offset + i < frame_len[index]) begin
          data[i*8+:8] = frame_byte(port, index, offset + i);
          keep[i]      = 1'b1;
        end
      end
      @(negedge clk);
      if (port == 0) begin
        lrx_tvalid = 1'b1;
        lrx_tdata  = data;
        lrx_tkeep  = keep;
        lrx_tlast  = (offset + KEEP_W >= frame_len[index]);
        #1;
        while (lrx_tready !== 1'b1) begin
          @(negedge clk);
          #1;
        end
      end else begin
        srx_tvalid = 1'b1;
        srx_tdata  = data;
        srx_tkeep  = keep;
        srx_tlast  = (offset + KEEP_W >= frame_len[index]);
        #1;
        while (srx_tready !== 1'b1) begin
          @(negedge clk);
          #1;
        end
      end
      offset += KEEP_W;
    end
    @(negedge clk);
    if (port == 0) begin
      lrx_tvalid = 1'b0;
    end else begin
      srx_tvalid = 1'b0;
    end
  endtask

  // SINKS
  // A frame received on port P leaves on the other port. MAC control frames
  // of the block's own are skipped.
  int          got[2] = '{0, 0};
  int          rx_len[2] = '{0, 0};
  logic [7:0]  rx_buf[2][MAX_BYTES];

  task automatic check_frame(input int port);
    int index;
    index = got[port];
    if (rx_len[port] >= 14 && rx_buf[port][12] == 8'h88 && rx_buf[port][13] == 8'h08) begin
      return;
    end
    if (index >= NUM_FRAMES) begin
      $display("ERROR: extra frame of %0d bytes from port %0d", rx_len[port], port);
      errors = errors + 1;
      return;
    end
    if (rx_len[port] != frame_len[index]) begin
      $display("ERROR: frame %0d from port %0d has %0d bytes, expected %0d", index, port,
               rx_len[port], frame_len[index]);
      errors = errors + 1;
    end else begin
      for (int i = 0; i < frame_len[index]; i++) begin
        if (rx_buf[port][i] !== frame_byte(port, index, i)) begin
          $display("ERROR: frame %0d from port %0d byte %0d is %h, expected %h", index, port,
                   i, rx_buf[port][i], frame_byte(port, index, i));
          errors = errors + 1;
          break;
        end
      end
    end
    got[port] = index + 1;
  endtask

  task automatic collect(input int port, input logic [DATA_W-1:0] data,
                         input logic [KEEP_W-1:0] keep, input logic last, input logic user);
    for (int i = 0; i < KEEP_W; i++) begin
      if (keep[i] === 1'b1 && rx_len[port] < MAX_BYTES) begin
        rx_buf[port][rx_len[port]] = data[i*8+:8];
        rx_len[port] = rx_len[port] + 1;
      end
    end
    if (last) begin
      if (user !== 1'b0) begin
        $display("ERROR: frame from port %0d delivered with the error flag", port);
        errors = errors + 1;
      end
      check_frame(port);
      rx_len[port] = 0;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && stx_tvalid === 1'b1) begin
      collect(0, stx_tdata, stx_tkeep, stx_tlast, stx_tuser);
    end
    if (rst_n && ltx_tvalid === 1'b1) begin
      collect(1, ltx_tdata, ltx_tkeep, ltx_tlast, ltx_tuser);
    end
  end

  // APB READ
  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    apb_psel   = 1'b1;
    apb_paddr  = addr;
    apb_pwrite = 1'b0;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    while (apb_pready !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    data = apb_prdata;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // WATCHDOG
  // The APB and stream handshakes wait without limit, so a stuck port or a
  // netlist that has gone unknown ends the run here. A cycle takes about half
  // a second on the whole block, so the run also stops after a few errors.
  always @(negedge clk) begin
    if (cycle >= TIMEOUT_CYCLES || errors >= MAX_ERRORS) begin
      if (cycle >= TIMEOUT_CYCLES) begin
        $display("ERROR: timeout at cycle %0d with %0d and %0d of %0d frames delivered", cycle,
                 got[0], got[1], NUM_FRAMES);
      end
      $display("FAIL gate: %0d errors by cycle %0d", errors, cycle);
      $finish;
    end
  end

  // WAVEFORM
  // +dump_from=N writes the whole netlist to the +vcd file from cycle N on.
  // The reset cycles alone take about 170 MB, so start a few cycles before
  // the unknown value appears.
  int    dump_from = -1;
  string vcd_file = "gate.vcd";

  initial begin
    void'($value$plusargs("vcd=%s", vcd_file));
    if ($value$plusargs("dump_from=%d", dump_from)) begin
      $dumpfile(vcd_file);
      $dumpvars(0, u_dut);
      $dumpoff;
      wait (cycle == dump_from);
      $dumpon;
    end
  end

  // SEQUENCE
  initial begin
    logic [31:0] id;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    apb_read(16'h0000, id);
    if (id !== ID_VALUE) begin
      $display("ERROR: ID register reads %h, expected %h", id, ID_VALUE);
      errors = errors + 1;
    end

    fork
      for (int f = 0; f < NUM_FRAMES; f++) send_frame(0, f);
      for (int f = 0; f < NUM_FRAMES; f++) send_frame(1, f);
    join

    while (got[0] < NUM_FRAMES || got[1] < NUM_FRAMES) begin
      @(negedge clk);
    end
    repeat (64) @(negedge clk);

    if (errors == 0) begin
      $display("PASS gate: %0d frames each way at cycle %0d, control outputs known from reset",
               NUM_FRAMES, cycle);
    end else begin
      $display("FAIL gate: %0d errors", errors);
    end
    $finish;
  end

endmodule
