// Spill refill engine that issues ring reads and reserves pool B cells.
module gtm_spill_rd
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic [ HBM_ADDR_W-1:0]                 i_hbm_base,
    input logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] i_refill_cells,
    input logic [ CELL_CNT_W-1:0]                 i_reserve_cells,
    input logic [NUM_CLASSES-1:0]                 i_tx_paused,      // local TX pauses the class

    // RING STATE
    input  gtm_spill_pos_t [NUM_CLASSES-1:0] i_commit,
    input  logic                             i_first_valid,  // class takes its first segment
    input  logic           [    CLASS_W-1:0] i_first_cls,
    input  logic           [  SEG_IDX_W-1:0] i_first_seg,
    output gtm_spill_pos_t [NUM_CLASSES-1:0] o_rpos,
    output logic           [NUM_CLASSES-1:0] o_outstanding,
    input  logic           [NUM_CLASSES-1:0] i_active,       // ring holds unread data

    // SUCCESSOR LOOKUP
    output logic                 o_look_valid,
    output logic [SEG_IDX_W-1:0] o_look_seg,
    input  logic                 i_look_done,
    input  logic [SEG_IDX_W-1:0] i_look_next,
    output logic                 o_passed_valid,  // reads moved past a segment
    output logic [  CLASS_W-1:0] o_passed_cls,
    output logic [SEG_IDX_W-1:0] o_passed_seg,

    // TAGS
    input  logic                          i_tag_valid,
    input  logic           [HBM_ID_W-1:0] i_tag,
    output logic                          o_issue,
    output gtm_spill_tag_t                o_issue_info,
    input  logic                          i_tag_done,
    input  logic           [ CLASS_W-1:0] i_tag_done_cls,
    input  logic           [         3:0] i_tag_done_cells,

    // AXI4 READ ADDRESS
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [  HBM_ID_W-1:0] o_arid,
    output logic [HBM_ADDR_W-1:0] o_araddr,

    // POOL B
    input logic signed [AVAIL_W-1:0] i_pb_avail,
    input logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] i_pb_class_cells,
    input logic i_drain_resv_valid,
    input logic [CLASS_W-1:0] i_drain_resv_cls,
    input logic [7:0] i_drain_resv_cells,
    input logic i_cell_written,  // writer 1 took a cell
    input logic [CLASS_W-1:0] i_cell_written_cls,
    output logic [CELL_CNT_W-1:0] o_pb_resv,
    output logic [NUM_CLASSES-1:0][AVAIL_W-1:0] o_class_room,
    output logic [NUM_CLASSES-1:0] o_refill_held,  // pool B share nearly full
    output logic signed [AVAIL_W-1:0] o_avail,  // less the unit's own recent claims

    output logic o_busy
);

  localparam int OUT_W = 7;
  localparam int COOL = 4;

  // PER-CLASS READ STATE
  gtm_spill_pos_t [NUM_CLASSES-1:0] rpos_r;
  logic [NUM_CLASSES-1:0][SEG_IDX_W-1:0] rseg_r;
  logic [NUM_CLASSES-1:0] rseg_ok_r;
  logic [NUM_CLASSES-1:0][OUT_W-1:0] out_r;
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] resv_r;
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] late_r;  // change of last cycle not yet in resv_r

  // ELIGIBILITY
  // A class paused on local TX reads only inside its guarantee and drains
  // nothing through, because its cells would sit in pool B for the whole pause.
  // The class conditions are a cycle old at the pick. Only the class's own
  // reads change them (drain-through needs a caught-up ring), and the
  // cool-down lets a read reach the registers before the next pick. The pool B
  // rule is taken as it arrives, because COOL equals the reservation's delay.
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] limit_r;
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] used;
  logic [NUM_CLASSES-1:0] has_data;
  logic [NUM_CLASSES-1:0] need_look;
  logic [NUM_CLASSES-1:0] data_r;  // unread data and its segment known
  logic [NUM_CLASSES-1:0] below_r;  // below the class's refill limit
  logic [NUM_CLASSES-1:0] inside_r;  // inside the class's guarantee
  logic [NUM_CLASSES-1:0] paused_r;
  logic [NUM_CLASSES-1:0] room_ok;
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] resv_now;
  logic [NUM_CLASSES-1:0] eligible;
  logic pool_ok;
  logic signed [AVAIL_W-1:0] avail;

  assign pool_ok = (avail >= $signed(AVAIL_W'(BLOCK_CELLS + AVAIL_SLACK)));

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      limit_r[c] <= (i_refill_cells[c] < CELL_CNT_W'(GUARANTEE_CELLS))
                    ? AVAIL_W'(GUARANTEE_CELLS) : AVAIL_W'(i_refill_cells[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      resv_now[c]      = resv_r[c] + late_r[c];
      used[c]          = AVAIL_W'(i_pb_class_cells[c]) + resv_now[c];
      has_data[c]      = (rpos_r[c] != i_commit[c]);
      need_look[c]     = has_data[c] && !rseg_ok_r[c];
      room_ok[c]       = below_r[c] && (inside_r[c] || (pool_ok && !paused_r[c]));
      eligible[c]      = data_r[c] && room_ok[c];
      o_class_room[c]  = (limit_r[c] - resv_now[c]) - AVAIL_W'(i_pb_class_cells[c]);
      o_refill_held[c] = (AVAIL_W'(i_pb_class_cells[c]) + AVAIL_W'(BLOCK_CELLS) >= limit_r[c]);
      if (paused_r[c]) begin
        o_class_room[c] = '0;
      end
    end
  end

  // GUARANTEE OF EACH CLASS
  // A class's guarantee is fixed when its ring first takes data, at the
  // cells it then uses plus the free cells it may claim, up to 152 in all.
  // A class already past 152 keeps all 152, because its own cells free them.
  // Only cells beyond RESERVE_CELLS and CLAIM_MARGIN are claimed, because
  // admission and the unit's own reads and drain-through frames can still
  // claim those before they see the guarantee. One class claims a cycle, and
  // the unit's own window takes the claim off avail from the next cycle on,
  // as it does for a read.
  logic [NUM_CLASSES-1:0] granted_r;  // guarantee fixed while the ring is active
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] cap_r;  // cells + resv the guarantee covers
  logic [CLASS_W-1:0] claim_cls;
  logic claim_any;
  logic signed [AVAIL_W:0] claim_room;
  logic [AVAIL_W-1:0] claim_want;
  logic [AVAIL_W-1:0] claim_cells;

  always_comb begin
    claim_cls = '0;
    claim_any = 1'b0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (i_active[c] && !granted_r[c]) begin
        claim_cls = CLASS_W'(c);
        claim_any = 1'b1;
      end
    end
    claim_room = (AVAIL_W + 1)'(avail) - (AVAIL_W + 1)'(i_reserve_cells)
               - (AVAIL_W + 1)'(CLAIM_MARGIN);
    claim_want  = (used[claim_cls] < AVAIL_W'(GUARANTEE_CELLS))
                  ? AVAIL_W'(GUARANTEE_CELLS) - used[claim_cls] : '0;
    claim_cells = '0;
    if (claim_any && !claim_room[AVAIL_W]) begin
      claim_cells = (claim_room[AVAIL_W-1:0] < claim_want) ? claim_room[AVAIL_W-1:0] : claim_want;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= '0;
      cap_r     <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        granted_r[c] <= i_active[c] && (granted_r[c] || (claim_any && claim_cls == CLASS_W'(c)));
      end
      if (claim_any) begin
        cap_r[claim_cls] <= (claim_want == '0) ? AVAIL_W'(GUARANTEE_CELLS) : used[claim_cls] + claim_cells;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r   <= '0;
      below_r  <= '0;
      inside_r <= '0;
      paused_r <= '0;
    end else begin
      paused_r <= i_tx_paused;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        data_r[c]   <= has_data[c] && rseg_ok_r[c];
        below_r[c]  <= (used[c] < limit_r[c]);
        inside_r[c] <= granted_r[c] && (used[c] + AVAIL_W'(BLOCK_CELLS) <= cap_r[c]);
      end
    end
  end

  // ROUND ROBIN
  logic [CLASS_W-1:0] rr_r;
  logic [CLASS_W-1:0] pick;
  logic               pick_valid;
  logic [        2:0] cool_r;
  logic               issue;
  logic               ar_push_ready;
  // Unused fill level, the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int k = NUM_CLASSES - 1; k >= 0; k--) begin
      if (eligible[CLASS_W'(rr_r+CLASS_W'(k))]) begin
        pick       = CLASS_W'(rr_r + CLASS_W'(k));
        pick_valid = 1'b1;
      end
    end
  end

  assign issue = pick_valid && i_tag_valid && ar_push_ready && (cool_r == '0);

  // NEXT READ OF EACH CLASS
  // Worked out for every class from registers, so the pick only selects.
  logic           [NUM_CLASSES-1:0][LANE_W:0] stop;
  gtm_spill_pos_t [NUM_CLASSES-1:0]           next_pos;
  logic           [NUM_CLASSES-1:0]           at_commit;
  logic           [NUM_CLASSES-1:0]           seg_end;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      stop[c]      = (i_commit[c].blk == rpos_r[c].blk) ? {1'b0, i_commit[c].lane}
                                                         : (LANE_W + 1)'(LANES);
      next_pos[c] = (stop[c] == (LANE_W + 1)'(LANES)) ?
      '{blk: rpos_r[c].blk + 1'b1, lane: LANE_W'(1)}
      :
      '{blk: rpos_r[c].blk, lane: stop[c][LANE_W-1:0]};
      at_commit[c] = (next_pos[c] == i_commit[c]);
      seg_end[c] = (next_pos[c].blk[BLK_IN_SEG_W-1:0] == '0) && (stop[c] == (LANE_W + 1)'(LANES));
    end
  end

  // ISSUE STAGE
  // The read is handed to the tracker and the address queue a cycle after the
  // pick. The tracker keeps offering the same tag until then, and the
  // cool-down keeps the stage free for the next pick.
  logic                            issue_r;
  gtm_spill_tag_t                  issue_info_r;
  logic           [  HBM_ID_W-1:0] issue_tag_r;
  logic           [HBM_ADDR_W-1:0] addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
    end else begin
      issue_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      issue_tag_r            <= i_tag;
      issue_info_r           <= '0;
      issue_info_r.cls       <= pick;
      issue_info_r.seg       <= rseg_r[pick];
      issue_info_r.blk       <= rpos_r[pick].blk;
      issue_info_r.start     <= rpos_r[pick].lane;
      issue_info_r.stop      <= stop[pick];
      issue_info_r.at_commit <= at_commit[pick];
    end
  end

  assign o_issue = issue_r;

  // POOL B AVAIL SEEN BY THE UNIT
  // i_pb_avail shows the unit's own reservations only AVAIL_LAT + 2 cycles
  // after they are made, so those of the last cycles are taken off here.
  localparam int OWN_WIN = AVAIL_LAT + 2;

  logic        [OWN_WIN-1:0][8:0] own_resv_r;
  logic signed [AVAIL_W+1:0]      avail_wide;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_resv_r <= '0;
    end else begin
      own_resv_r <= {
        own_resv_r[OWN_WIN-2:0],
        (issue_r ? 9'(BLOCK_CELLS) : 9'd0)
                     + (i_drain_resv_valid ? {1'b0, i_drain_resv_cells} : 9'd0)
                     + {1'b0, 8'(claim_cells)}
      };
    end
  end

  always_comb begin
    avail_wide = (AVAIL_W + 2)'(i_pb_avail);
    for (int i = 0; i < OWN_WIN; i++) begin
      avail_wide = avail_wide - (AVAIL_W + 2)'(own_resv_r[i]);
    end
    if (avail_wide < -(2 ** (AVAIL_W - 1))) begin
      avail = AVAIL_W'(-(2 ** (AVAIL_W - 1)));
    end else begin
      avail = AVAIL_W'(avail_wide);
    end
  end

  assign o_avail = avail;
  assign o_issue_info = issue_info_r;
  assign addr         = i_hbm_base + {{(HBM_ADDR_W-SEG_IDX_W-16){1'b0}}, issue_info_r.seg,
                                      issue_info_r.blk[BLK_IN_SEG_W-1:0], 8'd0};

  gtm_fifo #(
      .WIDTH(HBM_ID_W + HBM_ADDR_W),
      .DEPTH(2)
  ) u_ar (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue_r),
      .o_push_ready(ar_push_ready),
      .i_push_data ({issue_tag_r, addr}),
      .o_pop_valid (o_arvalid),
      .i_pop_ready (i_arready),
      .o_pop_data  ({o_arid, o_araddr}),
      .o_count     (ar_count)
  );

  // SUCCESSOR LOOKUP, ONE CLASS AT A TIME
  logic               look_busy_r;
  logic [CLASS_W-1:0] look_cls_r;
  logic [CLASS_W-1:0] look_pick;
  logic               look_start;

  always_comb begin
    look_pick = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (need_look[c]) begin
        look_pick = CLASS_W'(c);
      end
    end
  end

  assign look_start = !look_busy_r && (|need_look);
  assign o_look_valid = look_busy_r;
  assign o_look_seg = rseg_r[look_cls_r];
  assign o_passed_valid = look_busy_r && i_look_done;
  assign o_passed_cls = look_cls_r;
  assign o_passed_seg = rseg_r[look_cls_r];

  // STATE UPDATES
  // Drain reservations and finished bursts arrive late in the cycle, from the
  // packer's dispatch and the unpacker's step. They are registered in late_r
  // and added in resv_now, so every user sees the reservation of the cycle.
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] resv_delta;
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] late_delta;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      resv_delta[c] = '0;
      late_delta[c] = '0;
      if (issue && pick == CLASS_W'(c)) begin
        resv_delta[c] = resv_delta[c] + AVAIL_W'(BLOCK_CELLS);
      end
      if (i_cell_written && i_cell_written_cls == CLASS_W'(c)) begin
        resv_delta[c] = resv_delta[c] - AVAIL_W'(1);
      end
      if (i_drain_resv_valid && i_drain_resv_cls == CLASS_W'(c)) begin
        late_delta[c] = late_delta[c] + AVAIL_W'(i_drain_resv_cells);
      end
      if (i_tag_done && i_tag_done_cls == CLASS_W'(c)) begin
        late_delta[c] = late_delta[c] - AVAIL_W'(BLOCK_CELLS) + AVAIL_W'(i_tag_done_cells);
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
      late_r      <= '0;
      rr_r        <= '0;
      cool_r      <= '0;
      look_busy_r <= 1'b0;
      look_cls_r  <= '0;
    end else begin
      cool_r <= issue ? 3'(COOL - 1) : ((cool_r != '0) ? cool_r - 3'd1 : cool_r);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        resv_r[c] <= resv_now[c] + resv_delta[c];
        late_r[c] <= late_delta[c];
        out_r[c]  <= out_r[c] + OUT_W'(issue && pick == CLASS_W'(c))
                     - OUT_W'(i_tag_done && i_tag_done_cls == CLASS_W'(c));
      end
      if (issue) begin
        rr_r         <= pick + 1'b1;
        rpos_r[pick] <= next_pos[pick];
        if (seg_end[pick]) begin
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
        look_busy_r           <= 1'b0;
        rseg_r[look_cls_r]    <= i_look_next;
        rseg_ok_r[look_cls_r] <= 1'b1;
      end
    end
  end

  // RESERVATION TOTAL
  // The sum is registered in two steps, so o_pb_resv trails events by two
  // cycles, which AVAIL_SLACK covers.
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] held_r;
  logic [NUM_CLASSES-1:0][AVAIL_W-1:0] resv_copy_r;
  logic [    AVAIL_W+3:0]              total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= '0;
      resv_copy_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        held_r[c] <= (granted_r[c] && i_active[c] && (used[c] < cap_r[c])) ? cap_r[c] - used[c] : '0;
        resv_copy_r[c] <= resv_now[c];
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
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_arid
  ) && $stable(
      o_araddr
  ));

  a_issue_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> i_tag_valid);

  a_issue_same_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_r |-> i_tag_valid && i_tag == issue_tag_r)
  else $error("gtm_spill_rd: tracker offered another tag before the issue");

  a_issue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_r |-> ar_push_ready);

  a_issue_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> has_data[pick] && rseg_ok_r[pick])
  else $error("gtm_spill_rd: read issued on a stale class condition");

  a_no_read_past_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> (i_commit[pick].blk != rpos_r[pick].blk) || (i_commit[pick].lane > rpos_r[pick].lane))
  else $error("gtm_spill_rd: read past the committed pointer");

  a_resv_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !resv_now[0][AVAIL_W-1] && !resv_now[NUM_CLASSES-1][AVAIL_W-1])
  else $error("gtm_spill_rd: negative reservation");

  a_out_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tag_done |-> out_r[i_tag_done_cls] != '0);
`endif

endmodule
