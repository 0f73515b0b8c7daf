// Spill write engine that sends packed blocks as AXI write bursts.
module gtm_spill_wr
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [HBM_ADDR_W-1:0] i_hbm_base,

    // BLOCKS FROM THE PACKER
    input  logic                          i_emit_valid,
    input  gtm_spill_emit_t               i_emit,
    output logic                          o_emit_ready,
    output logic                          o_row_read_valid,
    output logic            [CLASS_W-1:0] o_row_read_cls,
    output logic            [        1:0] o_row_read_row,
    output logic                          o_bs_re,
    output logic            [CLASS_W+1:0] o_bs_raddr,
    input  logic            [ DATA_W-1:0] i_bs_rdata,

    // AXI4 WRITE CHANNELS
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [HBM_ADDR_W-1:0] o_awaddr,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [    DATA_W-1:0] o_wdata,
    output logic                  o_wlast,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    input  logic [           1:0] i_bresp,

    // COMMIT AND FAILED WRITES
    output gtm_spill_pos_t [NUM_CLASSES-1:0] o_commit,
    output logic [NUM_CLASSES-1:0] o_inflight,
    output logic [FAIL_ENTRIES-1:0] o_fail_valid,
    output logic [FAIL_ENTRIES-1:0][CLASS_W-1:0] o_fail_cls,
    output logic [FAIL_ENTRIES-1:0][BLK_W-1:0] o_fail_blk,
    output logic [FAIL_ENTRIES-1:0][LANE_W:0] o_fail_end,  // lanes filled by the failed write
    input logic [FAIL_ENTRIES-1:0] i_fail_clear,
    output logic [NUM_CLASSES-1:0] o_range_valid,  // failures past the list
    output logic [NUM_CLASSES-1:0][BLK_W-1:0] o_range_lo,
    output logic [NUM_CLASSES-1:0][BLK_W-1:0] o_range_hi,
    output logic [NUM_CLASSES-1:0][LANE_W:0] o_range_end,
    input logic [NUM_CLASSES-1:0] i_range_clear,
    output logic o_wr_err,
    output logic o_busy
);

  localparam int REQ_DEPTH = 4;
  localparam int W_DEPTH = 8;
  localparam int B_DEPTH = 32;
  localparam int EMIT_W = $bits(gtm_spill_emit_t);
  localparam int PEND_W = 6;

  // REQUEST QUEUE
  logic                  req_valid;
  gtm_spill_emit_t       req;
  logic                  req_pop;
  // Unused fill level, the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [2:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gtm_fifo #(
      .WIDTH(EMIT_W),
      .DEPTH(REQ_DEPTH)
  ) u_req (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_emit_valid),
      .o_push_ready(o_emit_ready),
      .i_push_data (i_emit),
      .o_pop_valid (req_valid),
      .i_pop_ready (req_pop),
      .o_pop_data  (req),
      .o_count     (req_count)
  );

  // BLOCK READ
  // A block is read only when its four beats fit the W queue, so its rows are
  // read on four consecutive cycles and the packer can never overtake them.
  logic                                reading_r;
  logic               [           1:0] row_r;
  logic               [   CLASS_W-1:0] cur_cls_r;
  logic                                rd_valid_r;
  logic               [           1:0] rd_row_r;
  gtm_spill_blk_hdr_t                  rd_header_r;
  logic               [           3:0] w_count;
  logic                                w_push_ready;
  logic                                aw_push_ready;
  logic                                b_push_ready;
  logic                                start;
  // Unused fill level, the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [           1:0] aw_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // Unused fill level, the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [           5:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [HBM_ADDR_W-1:0] req_addr;

  assign start   = req_valid && !reading_r && (32'(w_count) + 32'(rd_valid_r) <= W_DEPTH - 4)
                   && aw_push_ready && b_push_ready;
  assign req_pop = start;

  assign req_addr = i_hbm_base + {{(HBM_ADDR_W-SEG_IDX_W-16){1'b0}}, req.seg, req.blk[BLK_IN_SEG_W-1:0], 8'd0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r  <= 1'b0;
      row_r      <= '0;
      rd_valid_r <= 1'b0;
      rd_row_r   <= '0;
    end else begin
      rd_valid_r <= o_bs_re;
      rd_row_r   <= o_bs_raddr[1:0];
      if (start) begin
        reading_r <= 1'b1;
        row_r     <= 2'd1;
      end else if (reading_r) begin
        row_r <= row_r + 2'd1;
        if (row_r == 2'd3) begin
          reading_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      cur_cls_r   <= req.cls;
      rd_header_r <= blk_header(req.cls, req.blk[7:0], req.first, req.prev_map);
    end
  end

  assign o_bs_re          = start || reading_r;
  assign o_bs_raddr       = start ? {req.cls, 2'd0} : {cur_cls_r, row_r};
  assign o_row_read_valid = o_bs_re;
  assign o_row_read_cls   = start ? req.cls : cur_cls_r;
  assign o_row_read_row   = start ? 2'd0 : row_r;

  // W QUEUE
  logic [DATA_W-1:0] w_data_in;
  logic              w_valid;
  logic              w_pop;
  logic [       1:0] w_beat_r;

  assign w_data_in = (rd_row_r == 2'd0) ? {i_bs_rdata[DATA_W-1:$bits(
      gtm_spill_blk_hdr_t
  )], rd_header_r} : i_bs_rdata;

  gtm_fifo #(
      .WIDTH     (DATA_W),
      .DEPTH     (W_DEPTH),
      .NEVER_FULL(1'b1)
  ) u_w (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rd_valid_r),
      .o_push_ready(w_push_ready),
      .i_push_data (w_data_in),
      .o_pop_valid (w_valid),
      .i_pop_ready (w_pop),
      .o_pop_data  (o_wdata),
      .o_count     (w_count)
  );

  assign o_wvalid = w_valid;
  assign w_pop    = w_valid && i_wready;
  assign o_wlast  = (w_beat_r == 2'd3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (w_pop) begin
      w_beat_r <= w_beat_r + 2'd1;
    end
  end

  // AW QUEUE
  logic aw_pop;

  gtm_fifo #(
      .WIDTH(HBM_ADDR_W),
      .DEPTH(2)
  ) u_aw (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(start),
      .o_push_ready(aw_push_ready),
      .i_push_data (req_addr),
      .o_pop_valid (o_awvalid),
      .i_pop_ready (aw_pop),
      .o_pop_data  (o_awaddr),
      .o_count     (aw_count)
  );

  assign aw_pop = o_awvalid && i_awready;

  // RESPONSES IN ORDER
  localparam int B_W = CLASS_W + BLK_W + $bits(gtm_spill_pos_t) + 1;

  logic                         b_valid;
  logic           [    B_W-1:0] b_data;
  logic           [CLASS_W-1:0] b_cls;
  logic           [  BLK_W-1:0] b_blk;
  gtm_spill_pos_t               b_commit;
  logic                         b_full;
  logic           [   LANE_W:0] b_fill;
  logic                         b_done;
  logic                         b_err;
  logic                         fail_full;

  gtm_fifo #(
      .WIDTH(B_W),
      .DEPTH(B_DEPTH)
  ) u_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(start),
      .o_push_ready(b_push_ready),
      .i_push_data ({req.cls, req.blk, req.commit, req.full}),
      .o_pop_valid (b_valid),
      .i_pop_ready (b_done),
      .o_pop_data  (b_data),
      .o_count     (b_count)
  );

  assign {b_cls, b_blk, b_commit, b_full} = b_data;
  assign o_bready = 1'b1;
  assign b_done = i_bvalid && o_bready;
  assign b_err = b_done && (i_bresp == 2'b10 || i_bresp == 2'b11);  // SLVERR, DECERR

  // A failed write is bad up to the lanes it filled, not the lanes it
  // committed. A full block's commit can stop at a record that runs on into
  // the next block, and its lanes past the commit are read by a later burst.
  // A flush fills its block up to its commit.
  assign b_fill = b_full ? (LANE_W + 1)'(LANES) : {1'b0, b_commit.lane};

  // COMMIT
  gtm_spill_pos_t [NUM_CLASSES-1:0]    commit_r;
  logic [NUM_CLASSES-1:0][PEND_W-1:0]  pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        commit_r[c] <= POS_START;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pend_r[c] <= pend_r[c]
                     + PEND_W'(i_emit_valid && o_emit_ready && i_emit.cls == CLASS_W'(c))
                     - PEND_W'(b_done && b_cls == CLASS_W'(c));
      end
      if (b_done) begin
        commit_r[b_cls] <= b_commit;
      end
    end
  end

  assign o_commit = commit_r;
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_inflight[c] = (pend_r[c] != '0);
    end
  end

  // FAILED-WRITE LIST
  logic [FAIL_ENTRIES-1:0]              fail_valid_r;
  logic [FAIL_ENTRIES-1:0][CLASS_W-1:0] fail_cls_r;
  logic [FAIL_ENTRIES-1:0][  BLK_W-1:0] fail_blk_r;
  logic [FAIL_ENTRIES-1:0][   LANE_W:0] fail_end_r;
  logic [FAIL_ENTRIES-1:0]              fail_free;
  logic [FAIL_ENTRIES-1:0]              fail_pick;

  assign fail_full = &fail_valid_r;
  assign fail_free = ~fail_valid_r;
  assign fail_pick = fail_free & (~fail_free + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_valid_r <= '0;
    end else begin
      fail_valid_r <= (fail_valid_r & ~i_fail_clear) | (b_err ? fail_pick : '0);
    end
  end

  // Failures that find the list full widen a per-class block range instead.
  // Stalling the responses could deadlock, because an entry retires only when
  // a later commit lets refill read past its block.
  logic [NUM_CLASSES-1:0]            range_valid_r;
  logic [NUM_CLASSES-1:0][BLK_W-1:0] range_lo_r;
  logic [NUM_CLASSES-1:0][BLK_W-1:0] range_hi_r;
  logic [NUM_CLASSES-1:0][ LANE_W:0] range_end_r;
  logic                              range_add;

  assign range_add = b_err && fail_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_valid_r <= '0;
    end else begin
      range_valid_r <= range_valid_r & ~i_range_clear;
      if (range_add) begin
        range_valid_r[b_cls] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (range_add) begin
      if (!range_valid_r[b_cls] || i_range_clear[b_cls]) begin
        range_lo_r[b_cls] <= b_blk;
      end
      range_hi_r[b_cls]  <= b_blk;
      range_end_r[b_cls] <= b_fill;
    end
  end

  assign o_range_valid = range_valid_r;
  assign o_range_lo    = range_lo_r;
  assign o_range_hi    = range_hi_r;
  assign o_range_end   = range_end_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      if (b_err && fail_pick[e]) begin
        fail_cls_r[e] <= b_cls;
        fail_blk_r[e] <= b_blk;
        fail_end_r[e] <= b_fill;
      end
    end
  end

  assign o_fail_valid = fail_valid_r;
  assign o_fail_cls   = fail_cls_r;
  assign o_fail_blk   = fail_blk_r;
  assign o_fail_end   = fail_end_r;
  assign o_wr_err     = b_err;
  assign o_busy       = req_valid || reading_r || rd_valid_r || w_valid || o_awvalid || b_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_w_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> w_push_ready);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> b_valid)
  else $error("gtm_spill_wr: write response without a write");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ));

  a_flush_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && !req.full |-> req.commit.blk == req.blk)
  else $error("gtm_spill_wr: flush of block %0d commits outside it", req.blk);

  // Failed write held
  // A failure is kept exactly, in the list or as the top of its class's
  // range, from the cycle after its response until a burst retires it. A
  // range retired in the cycle of a new failure restarts at that failure.
  logic               err_r;
  logic [CLASS_W-1:0] err_cls_r;
  logic [  BLK_W-1:0] err_blk_r;
  logic [   LANE_W:0] err_fill_r;
  logic               err_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
    end else begin
      err_r <= b_err;
    end
    err_cls_r  <= b_cls;
    err_blk_r  <= b_blk;
    err_fill_r <= b_fill;
  end

  always_comb begin
    err_held = range_valid_r[err_cls_r] && (range_hi_r[err_cls_r] == err_blk_r)
               && (range_end_r[err_cls_r] == err_fill_r);
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      err_held |= fail_valid_r[e] && (fail_cls_r[e] == err_cls_r) && (fail_blk_r[e] == err_blk_r)
                  && (fail_end_r[e] == err_fill_r);
    end
  end

  a_fail_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_r |-> err_held)
  else
    $error("gtm_spill_wr: failed write of class %0d block %0d not recorded", err_cls_r, err_blk_r);

  for (genvar e = 0; e < FAIL_ENTRIES; e++) begin : g_fail_kept
    a_fail_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_valid_r[e] && !i_fail_clear[e]
      |=> fail_valid_r[e] && $stable(
        fail_cls_r[e]
    ) && $stable(
        fail_blk_r[e]
    ) && $stable(
        fail_end_r[e]
    ))
    else $error("gtm_spill_wr: failed-write entry %0d changed without a retiring burst", e);
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_range_kept
    a_range_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      range_valid_r[c] && !i_range_clear[c]
      |=> range_valid_r[c] && $stable(
        range_lo_r[c]
    ) && (BLK_W'(range_hi_r[c] - range_lo_r[c]) >= $past(
        BLK_W'(range_hi_r[c] - range_lo_r[c])
    )) && (!$stable(
        range_hi_r[c]
    ) || (range_end_r[c] >= $past(
        range_end_r[c]
    ))))
    else $error("gtm_spill_wr: range of class %0d shrank without a retiring burst", c);
  end
`endif

endmodule
