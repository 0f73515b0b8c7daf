// HBM segment free list, per-class successor table and segment release.
module gtm_spill_seg
  import gtm_pkg::*;
#(
    parameter int SEGS = SEG_MAX
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [SEG_CNT_W-1:0] i_seg_count,

    // ALLOCATION
    output logic                 o_valid,
    output logic [SEG_IDX_W-1:0] o_idx,
    output logic                 o_none,
    input  logic                 i_take,

    // CHAIN LINKS
    input  logic                 i_link_valid,
    input  logic [SEG_IDX_W-1:0] i_link_from,
    input  logic [SEG_IDX_W-1:0] i_link_to,
    input  logic                 i_look_valid,
    input  logic [SEG_IDX_W-1:0] i_look_seg,
    output logic                 o_look_done,
    output logic [SEG_IDX_W-1:0] o_look_next,

    // RELEASE
    input logic                 i_consumed_valid,  // last block of a segment unpacked
    input logic [  CLASS_W-1:0] i_consumed_cls,
    input logic [SEG_IDX_W-1:0] i_consumed_seg,
    input logic                 i_passed_valid,    // reads moved past a segment
    input logic [  CLASS_W-1:0] i_passed_cls,
    input logic [SEG_IDX_W-1:0] i_passed_seg,

    output logic [SEG_CNT_W-1:0] o_used,
    output logic [SEG_CNT_W-1:0] o_high,  // segments below it may be in use
    output logic                 o_busy
);

  localparam int ADDR_W = $clog2(SEGS);

  // FREE LIST
  // Segments never used come from a counter, so reset needs no RAM walk.
  logic [SEG_CNT_W-1:0] fresh_r;
  logic                 ready_valid_r;
  logic [SEG_IDX_W-1:0] ready_idx_r;
  logic [SEG_CNT_W-1:0] head_r;
  logic [SEG_CNT_W-1:0] tail_r;
  logic [SEG_CNT_W-1:0] stored;
  logic                 list_rd;
  logic                 list_rd_pending_r;
  logic                 list_wr;
  logic [SEG_IDX_W-1:0] list_rdata;
  logic                 fresh_left;
  logic                 refill;

  logic                 free_valid;
  logic [SEG_IDX_W-1:0] free_seg;
  logic                 rel_valid;
  logic [SEG_IDX_W-1:0] rel_seg;
  logic                 rel_ready;
  // Unused fill level, the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          2:0] rel_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gtm_fifo #(
      .WIDTH     (SEG_IDX_W),
      .DEPTH     (4),
      .NEVER_FULL(1'b1)
  ) u_release (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(free_valid),
      .o_push_ready(rel_ready),
      .i_push_data (free_seg),
      .o_pop_valid (rel_valid),
      .i_pop_ready (list_wr),
      .o_pop_data  (rel_seg),
      .o_count     (rel_count)
  );

  assign stored     = tail_r - head_r;
  assign fresh_left = (fresh_r < i_seg_count);
  assign refill     = (!ready_valid_r || i_take) && !list_rd_pending_r;
  assign list_rd    = refill && !fresh_left && (stored != '0);
  assign list_wr    = rel_valid && !list_rd;

  gtm_ram_sp #(
      .DEPTH(SEGS),
      .WIDTH(SEG_IDX_W)
  ) u_free_list (
      .i_clk  (i_clk),
      .i_en   (list_rd || list_wr),
      .i_we   (list_wr),
      .i_addr (list_wr ? tail_r[ADDR_W-1:0] : head_r[ADDR_W-1:0]),
      .i_wdata(rel_seg),
      .o_rdata(list_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r           <= '0;
      ready_valid_r     <= 1'b0;
      ready_idx_r       <= '0;
      head_r            <= '0;
      tail_r            <= '0;
      list_rd_pending_r <= 1'b0;
    end else begin
      list_rd_pending_r <= list_rd;
      if (i_take) begin
        ready_valid_r <= 1'b0;
      end
      if (refill && fresh_left) begin
        ready_valid_r <= 1'b1;
        ready_idx_r   <= SEG_IDX_W'(fresh_r);
        fresh_r       <= fresh_r + 1'b1;
      end
      if (list_rd_pending_r) begin
        ready_valid_r <= 1'b1;
        ready_idx_r   <= list_rdata;
      end
      if (list_rd) begin
        head_r <= head_r + 1'b1;
      end
      if (list_wr) begin
        tail_r <= tail_r + 1'b1;
      end
    end
  end

  assign o_valid = ready_valid_r;
  assign o_high = fresh_r;
  assign o_idx = ready_idx_r;
  assign o_none  = !ready_valid_r && !fresh_left && (stored == '0) && !list_rd_pending_r
                   && !rel_valid;

  // SUCCESSOR TABLE
  logic                   link_valid;
  logic [2*SEG_IDX_W-1:0] link_data;
  logic                   link_ready;
  logic                   look_go;
  // Unused fill level, the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic [            1:0] link_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gtm_fifo #(
      .WIDTH     (2 * SEG_IDX_W),
      .DEPTH     (2),
      .NEVER_FULL(1'b1)
  ) u_links (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_link_valid),
      .o_push_ready(link_ready),
      .i_push_data ({i_link_from, i_link_to}),
      .o_pop_valid (link_valid),
      .i_pop_ready (1'b1),
      .o_pop_data  (link_data),
      .o_count     (link_count)
  );

  assign look_go = i_look_valid && !link_valid && !o_look_done;

  gtm_ram_sp #(
      .DEPTH(SEGS),
      .WIDTH(SEG_IDX_W)
  ) u_successor (
      .i_clk  (i_clk),
      .i_en   (link_valid || look_go),
      .i_we   (link_valid),
      .i_addr (link_valid ? link_data[SEG_IDX_W+:SEG_IDX_W] : i_look_seg),
      .i_wdata(link_data[SEG_IDX_W-1:0]),
      .o_rdata(o_look_next)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_look_done <= 1'b0;
    end else begin
      o_look_done <= look_go;
    end
  end

  // SEGMENT RELEASE
  // A segment is freed once its last block is unpacked and the reads have
  // looked up its successor. Until then the class may still write its
  // successor link, which must not land in a segment another class owns.
  logic [NUM_CLASSES-1:0]                consumed_r;
  logic [NUM_CLASSES-1:0]                passed_r;
  logic [NUM_CLASSES-1:0][SEG_IDX_W-1:0] release_seg_r;
  logic [NUM_CLASSES-1:0]                release_r;
  logic [NUM_CLASSES-1:0]                consumed_nxt;
  logic [NUM_CLASSES-1:0]                passed_nxt;
  logic [    CLASS_W-1:0]                release_pick;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      consumed_nxt[c] = consumed_r[c] || (i_consumed_valid && i_consumed_cls == CLASS_W'(c));
      passed_nxt[c]   = passed_r[c] || (i_passed_valid && i_passed_cls == CLASS_W'(c));
    end
    release_pick = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (release_r[c]) begin
        release_pick = CLASS_W'(c);
      end
    end
  end

  assign free_valid = |release_r;
  assign free_seg   = release_seg_r[release_pick];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      consumed_r <= '0;
      passed_r   <= '0;
      release_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (consumed_nxt[c] && passed_nxt[c]) begin
          consumed_r[c] <= 1'b0;
          passed_r[c]   <= 1'b0;
          release_r[c]  <= 1'b1;
        end else begin
          consumed_r[c] <= consumed_nxt[c];
          passed_r[c]   <= passed_nxt[c];
          if (free_valid && release_pick == CLASS_W'(c)) begin
            release_r[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_consumed_valid && i_consumed_cls == CLASS_W'(c)) begin
        release_seg_r[c] <= i_consumed_seg;
      end else if (i_passed_valid && i_passed_cls == CLASS_W'(c)) begin
        release_seg_r[c] <= i_passed_seg;
      end
    end
  end

  // SEGMENTS IN USE
  logic [SEG_CNT_W-1:0] used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_r + SEG_CNT_W'(i_take) - SEG_CNT_W'(free_valid);
    end
  end

  assign o_used = used_r;
  // A consumed segment can wait for good, as the newest of a class with no
  // later record, so it leaves the clock free. That record runs the clock
  // until its successor lookup has released the segment.
  assign o_busy = rel_valid || link_valid || list_rd_pending_r || o_look_done || (|passed_r)
                  || (|release_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> ready_valid_r);

  a_release_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_valid |-> rel_ready);

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_consumed_valid && i_passed_valid && i_passed_cls == i_consumed_cls |-> i_consumed_seg == i_passed_seg);

  a_link_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_valid |-> link_ready);

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= SEG_CNT_W'(SEGS));

  a_list_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored <= SEG_CNT_W'(SEGS));

  a_high_in_area :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fresh_r <= i_seg_count)
  else $error("gtm_spill_seg: a segment in use lies outside the ring area");
`endif

endmodule
