// Spill refill engine: read issue per class and pool B reservations.
module gtm_spill_rd
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic [HBM_ADDR_W-1:0]                  i_hbm_base,
  input  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] i_refill_cells,

  // RING STATE
  input  gtm_spill_pos_t [NUM_CLASSES-1:0]       i_commit,
  input  logic                                   i_first_valid,  // class takes its first segment
  input  logic [CLASS_W-1:0]                     i_first_cls,
  input  logic [SEG_IDX_W-1:0]                   i_first_seg,
  output gtm_spill_pos_t [NUM_CLASSES-1:0]       o_rpos,
  output logic [NUM_CLASSES-1:0]                 o_outstanding,
  input  logic [NUM_CLASSES-1:0]                 i_active,       // ring holds unread data

  // SUCCESSOR LOOKUP
  output logic                                   o_look_valid,
  output logic [SEG_IDX_W-1:0]                   o_look_seg,
  input  logic                                   i_look_done,
  input  logic [SEG_IDX_W-1:0]                   i_look_next,
  output logic                                   o_passed_valid,  // reads moved past a segment
  output logic [CLASS_W-1:0]                     o_passed_cls,
  output logic [SEG_IDX_W-1:0]                   o_passed_seg,

  // TAGS
  input  logic                                   i_tag_valid,
  input  logic [HBM_ID_W-1:0]                    i_tag,
  output logic                                   o_issue,
  output gtm_spill_tag_t                         o_issue_info,
  input  logic                                   i_tag_done,
  input  logic [CLASS_W-1:0]                     i_tag_done_cls,
  input  logic [3:0]                             i_tag_done_cells,

  // AXI4 READ ADDRESS
  output logic                                   o_arvalid,
  input  logic                                   i_arready,
  output logic [HBM_ID_W-1:0]                    o_arid,
  output logic [HBM_ADDR_W-1:0]                  o_araddr,

  // POOL B
  input  logic signed [AVAIL_W-1:0]              i_pb_avail,
  input  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] i_pb_class_cells,
  input  logic                                   i_drain_resv_valid,
  input  logic [CLASS_W-1:0]                     i_drain_resv_cls,
  input  logic [7:0]                             i_drain_resv_cells,
  input  logic                                   i_cell_written,  // writer 1 took a cell
  input  logic [CLASS_W-1:0]                     i_cell_written_cls,
  output logic [CELL_CNT_W-1:0]                  o_pb_resv,
  output logic [NUM_CLASSES-1:0][AVAIL_W-1:0]    o_class_room,
  output logic [NUM_CLASSES-1:0]                 o_refill_held,  // pool B share nearly full

  output logic                                   o_busy
);

  localparam int OUT_W = 7;
  localparam int COOL = 4;

  // PER-CLASS READ STATE
  gtm_spill_pos_t [NUM_CLASSES-1:0]       rpos_r;
  logic [NUM_CLASSES-1:0][SEG_IDX_W-1:0]  rseg_r;
  logic [NUM_CLASSES-1:0]                 rseg_ok_r;
  logic [NUM_CLASSES-1:0][OUT_W-1:0]      out_r;
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0]    resv_r;

  // ELIGIBILITY
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0]    limit;
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0]    used;
  logic [NUM_CLASSES-1:0]                 has_data;
  logic [NUM_CLASSES-1:0]                 room_ok;
  logic [NUM_CLASSES-1:0]                 eligible;
  logic [NUM_CLASSES-1:0]                 need_look;
  logic                                   pool_ok;

  assign pool_ok = (i_pb_avail >= $signed(AVAIL_W'(BLOCK_CELLS + AVAIL_SLACK)));

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      limit[c] = (i_refill_cells[c] < CELL_CNT_W'(GUARANTEE_CELLS))
                 ? AVAIL_W'(GUARANTEE_CELLS) : AVAIL_W'(i_refill_cells[c]);
      used[c]  = AVAIL_W'(i_pb_class_cells[c]) + resv_r[c];
      has_data[c]  = (rpos_r[c] != i_commit[c]);
      room_ok[c]   = (used[c] < limit[c])
                     && ((used[c] + AVAIL_W'(BLOCK_CELLS) <= AVAIL_W'(GUARANTEE_CELLS))
                         || pool_ok);
      need_look[c] = has_data[c] && !rseg_ok_r[c];
      eligible[c]  = has_data[c] && rseg_ok_r[c] && room_ok[c];
      o_class_room[c]  = limit[c] - used[c];
      o_refill_held[c] = (AVAIL_W'(i_pb_class_cells[c]) + AVAIL_W'(BLOCK_CELLS) >= limit[c]);
    end
  end

  // ROUND ROBIN
  logic [CLASS_W-1:0]  rr_r;
  logic [CLASS_W-1:0]  pick;
  logic                pick_valid;
  logic [2:0]          cool_r;
  logic                ar_push_ready;
  // Fill level of a FIFO sized so that it is never needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0]          ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int k = NUM_CLASSES - 1; k >= 0; k--) begin
      if (eligible[CLASS_W'(rr_r + CLASS_W'(k))]) begin
        pick       = CLASS_W'(rr_r + CLASS_W'(k));
        pick_valid = 1'b1;
      end
    end
  end

  assign o_issue = pick_valid && i_tag_valid && ar_push_ready && (cool_r == '0);

  // Read of one block
  gtm_spill_pos_t        cur;
  gtm_spill_pos_t        commit_cur;
  logic [LANE_W:0]       stop;
  gtm_spill_pos_t        next_pos;
  logic [HBM_ADDR_W-1:0] addr;

  always_comb begin
    cur        = rpos_r[pick];
    commit_cur = i_commit[pick];
    stop       = (commit_cur.blk == cur.blk) ? {1'b0, commit_cur.lane} : (LANE_W + 1)'(LANES);
    next_pos   = (stop == (LANE_W + 1)'(LANES)) ? '{blk: cur.blk + 1'b1, lane: LANE_W'(1)}
                                                : '{blk: cur.blk, lane: stop[LANE_W-1:0]};
    addr       = i_hbm_base
                 + {{(HBM_ADDR_W-SEG_IDX_W-16){1'b0}}, rseg_r[pick], cur.blk[BLK_IN_SEG_W-1:0], 8'd0};
    o_issue_info       = '0;
    o_issue_info.cls   = pick;
    o_issue_info.seg   = rseg_r[pick];
    o_issue_info.blk   = cur.blk;
    o_issue_info.start = cur.lane;
    o_issue_info.stop  = stop;
    o_issue_info.at_commit = (next_pos == commit_cur);
  end

  gtm_fifo #(
    .WIDTH (HBM_ID_W + HBM_ADDR_W),
    .DEPTH (2)
  ) u_ar (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_push_valid (o_issue),
    .o_push_ready (ar_push_ready),
    .i_push_data  ({i_tag, addr}),
    .o_pop_valid  (o_arvalid),
    .i_pop_ready  (i_arready),
    .o_pop_data   ({o_arid, o_araddr}),
    .o_count      (ar_count)
  );

  // SUCCESSOR LOOKUP, ONE CLASS AT A TIME
  logic                look_busy_r;
  logic [CLASS_W-1:0]  look_cls_r;
  logic [CLASS_W-1:0]  look_pick;
  logic                look_start;

  always_comb begin
    look_pick = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (need_look[c]) begin
        look_pick = CLASS_W'(c);
      end
    end
  end

  assign look_start   = !look_busy_r && (|need_look);
  assign o_look_valid = look_busy_r;
  assign o_look_seg   = rseg_r[look_cls_r];
  assign o_passed_valid = look_busy_r && i_look_done;
  assign o_passed_cls   = look_cls_r;
  assign o_passed_seg   = rseg_r[look_cls_r];

  // STATE UPDATES
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] resv_delta;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      resv_delta[c] = '0;
      if (o_issue && pick == CLASS_W'(c)) begin
        resv_delta[c] = resv_delta[c] + AVAIL_W'(BLOCK_CELLS);
      end
      if (i_drain_resv_valid && i_drain_resv_cls == CLASS_W'(c)) begin
        resv_delta[c] = resv_delta[c] + AVAIL_W'(i_drain_resv_cells);
      end
      if (i_cell_written && i_cell_written_cls == CLASS_W'(c)) begin
        resv_delta[c] = resv_delta[c] - AVAIL_W'(1);
      end
      if (i_tag_done && i_tag_done_cls == CLASS_W'(c)) begin
        resv_delta[c] = resv_delta[c] - AVAIL_W'(BLOCK_CELLS) + AVAIL_W'(i_tag_done_cells);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        rpos_r[c] <= POS_START;
      end
      rseg_r      <= '0;
      rseg_ok_r   <= '0;
      out_r       <= '0;
      resv_r      <= '0;
      rr_r        <= '0;
      cool_r      <= '0;
      look_busy_r <= 1'b0;
      look_cls_r  <= '0;
    end else begin
      cool_r <= o_issue ? 3'(COOL - 1) : ((cool_r != '0) ? cool_r - 3'd1 : cool_r);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        resv_r[c] <= resv_r[c] + resv_delta[c];
        out_r[c]  <= out_r[c] + OUT_W'(o_issue && pick == CLASS_W'(c))
                     - OUT_W'(i_tag_done && i_tag_done_cls == CLASS_W'(c));
      end
      if (o_issue) begin
        rr_r         <= pick + 1'b1;
        rpos_r[pick] <= next_pos;
        if (next_pos.blk[BLK_IN_SEG_W-1:0] == '0 && stop == (LANE_W + 1)'(LANES)) begin
          rseg_ok_r[pick] <= 1'b0;
        end
      end
      if (i_first_valid) begin
        rseg_r[i_first_cls]    <= i_first_seg;
        rseg_ok_r[i_first_cls] <= 1'b1;
      end
      if (look_start) begin
        look_busy_r <= 1'b1;
        look_cls_r  <= look_pick;
      end else if (i_look_done) begin
        look_busy_r            <= 1'b0;
        rseg_r[look_cls_r]     <= i_look_next;
        rseg_ok_r[look_cls_r]  <= 1'b1;
      end
    end
  end

  // RESERVATION TOTAL
  // The sum is registered in two steps, so o_pb_resv trails events by two
  // cycles; AVAIL_SLACK covers it.
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] held_r;
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] resv_copy_r;
  logic [AVAIL_W+3:0]                  total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= '0;
      resv_copy_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        held_r[c] <= (i_active[c] && (used[c] < AVAIL_W'(GUARANTEE_CELLS)))
                     ? AVAIL_W'(GUARANTEE_CELLS) - used[c] : '0;
        resv_copy_r[c] <= resv_r[c];
      end
    end
  end

  always_comb begin
    total = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      total = total + (AVAIL_W + 4)'(held_r[c]) + (AVAIL_W + 4)'(resv_copy_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pb_resv <= '0;
    end else begin
      o_pb_resv <= (total >= (AVAIL_W + 4)'(POOL_CELLS)) ? CELL_CNT_W'(POOL_CELLS)
                                                         : CELL_CNT_W'(total);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_rpos[c]        = rpos_r[c];
      o_outstanding[c] = (out_r[c] != '0);
    end
  end

  assign o_busy = (|o_outstanding) || o_arvalid || look_busy_r || (o_pb_resv != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ar_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(o_arid) && $stable(o_araddr));
  a_issue_tag: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue |-> i_tag_valid);
  a_no_read_past_commit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue |-> (commit_cur.blk != cur.blk) || (commit_cur.lane > cur.lane))
  else $error("gtm_spill_rd: read past the committed pointer");
  a_resv_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !resv_r[0][AVAIL_W-1] && !resv_r[NUM_CLASSES-1][AVAIL_W-1])
  else $error("gtm_spill_rd: negative reservation");
  a_out_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tag_done |-> out_r[i_tag_done_cls] != '0);
`endif

endmodule
