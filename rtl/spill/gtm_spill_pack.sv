// Spill packer that packs frames as records into per-class ring blocks.
module gtm_spill_pack
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [FLUSH_W-1:0] i_flush_cycles,

    // STAGING
    input  logic                   i_head_valid,
    input  logic [    CLASS_W-1:0] i_head_cls,
    input  logic [      LEN_W-1:0] i_head_len,
    input  logic                   i_head_epoch,
    output logic                   o_head_pop,
    input  logic                   i_beat_valid,
    input  logic [     DATA_W-1:0] i_beat_data,
    output logic                   o_beat_ready,
    input  logic [NUM_CLASSES-1:0] i_class_waiting,

    // RING STATE OF EACH CLASS
    input logic [NUM_CLASSES-1:0] i_caught_up,
    input logic [NUM_CLASSES-1:0] i_own_epoch,  // epoch the unit may hand to writer 1
    input logic [NUM_CLASSES-1:0] i_pb_epoch,  // epoch of the pool B class list
    input logic [NUM_CLASSES-1:0] i_read_caught,  // every committed lane read
    input logic [NUM_CLASSES-1:0][AVAIL_W-1:0] i_class_room,  // signed
    input logic signed [AVAIL_W-1:0] i_pb_avail,
    output gtm_spill_pos_t [NUM_CLASSES-1:0] o_pend,
    output logic [NUM_CLASSES-1:0] o_dirty,
    output logic [NUM_CLASSES-1:0][BLK_W-1:0] o_wblk,
    output logic [NUM_CLASSES-1:0][MAP_W-1:0] o_map,  // record starts of the current block
    output logic [NUM_CLASSES-1:0][MAP_W-1:0] o_prev_map,
    output logic [NUM_CLASSES-1:0] o_bnd_valid,  // epoch boundary of the class
    output gtm_spill_pos_t [NUM_CLASSES-1:0] o_bnd_pos,
    output logic [NUM_CLASSES-1:0] o_bnd_epoch,  // epoch of the records past it
    output logic [NUM_CLASSES-1:0][BLK_W-1:0] o_bnd_blk,  // last block read before the join
    output logic [NUM_CLASSES-1:0][MAP_W-1:0] o_bnd_map,  // its record starts below the boundary
    output logic [NUM_CLASSES-1:0] o_holds,  // a frame of the class is in hand

    // SEGMENTS
    input  logic                 i_seg_valid,
    input  logic [SEG_IDX_W-1:0] i_seg_idx,
    input  logic                 i_seg_none,
    output logic                 o_seg_take,
    output logic                 o_link_valid,
    output logic [SEG_IDX_W-1:0] o_link_from,
    output logic [SEG_IDX_W-1:0] o_link_to,
    output logic                 o_first_valid,
    output logic [  CLASS_W-1:0] o_first_cls,

    // BLOCKS TO THE WRITE ENGINE
    output logic                          o_emit_valid,
    output gtm_spill_emit_t               o_emit,
    input  logic                          i_emit_ready,
    input  logic                          i_row_read_valid,
    input  logic            [CLASS_W-1:0] i_row_read_cls,
    input  logic            [        1:0] i_row_read_row,
    input  logic                          i_bs_re,
    input  logic            [CLASS_W+1:0] i_bs_raddr,
    output logic            [ DATA_W-1:0] o_bs_rdata,

    // DRAIN-THROUGH AND DROPS
    output logic                         o_drain_valid,
    output gtm_beat_t                    o_drain_beat,
    input  logic                         i_drain_ready,
    output logic                         o_drain_resv_valid,
    output logic           [CLASS_W-1:0] o_drain_resv_cls,
    output logic           [        7:0] o_drain_resv_cells,
    output gtm_frame_evt_t               o_drop,
    input  logic                         i_drop_ready,

    output logic o_busy
);

  localparam int LANE_BITS = 64;

  typedef enum logic [1:0] {
    ACT_PACK  = 2'd0,
    ACT_DRAIN = 2'd1,
    ACT_DROP  = 2'd2
  } act_e;

  // PER-CLASS STATE
  logic [NUM_CLASSES-1:0][BLK_W-1:0] wblk_r;
  logic [NUM_CLASSES-1:0][1:0] row_r;
  logic [NUM_CLASSES-1:0][2:0] lane_r;
  logic [DATA_W-1:0] part_row_r[NUM_CLASSES];
  logic [NUM_CLASSES-1:0][LANE_W-1:0] first_r;
  logic [NUM_CLASSES-1:0][MAP_W-1:0] map_r;
  logic [NUM_CLASSES-1:0][MAP_W-1:0] prev_map_r;
  gtm_spill_pos_t [NUM_CLASSES-1:0] end_r;
  logic [NUM_CLASSES-1:0] dirty_r;
  logic [NUM_CLASSES-1:0] full_r;  // the partial row is complete, not yet stored
  logic [NUM_CLASSES-1:0][FLUSH_W-1:0] idle_r;
  logic [NUM_CLASSES-1:0][SEG_LEFT_W-1:0] segleft_r;
  logic [NUM_CLASSES-1:0][SEG_IDX_W-1:0] wseg_r;
  logic [NUM_CLASSES-1:0][SEG_IDX_W-1:0] nseg_r;
  logic [NUM_CLASSES-1:0] cur_seg_r;
  logic [NUM_CLASSES-1:0] nseg_valid_r;
  logic [NUM_CLASSES-1:0] any_seg_r;
  logic [NUM_CLASSES-1:0] emit_busy_r;
  logic [NUM_CLASSES-1:0][2:0] rows_read_r;

  // CURRENT FRAME
  logic ctx_valid_r;
  act_e ctx_act_r;
  logic [CLASS_W-1:0] ctx_cls_r;
  logic [LEN_W-1:0] ctx_len_r;
  logic [7:0] ctx_beats_r;
  logic [7:0] ctx_idx_r;  // group or beat index
  logic [REC_LANES_W-1:0] ctx_left_r;  // lanes of the record not yet placed
  logic [LANE_BITS-1:0] carry_r;  // lane 7 of the previous beat, or the record header
  logic ctx_epoch_r;

  // EPOCH BOUNDARIES
  logic [NUM_CLASSES-1:0] bnd_valid_r;
  gtm_spill_pos_t [NUM_CLASSES-1:0] bnd_pos_r;
  logic [NUM_CLASSES-1:0] bnd_epoch_r;
  logic [NUM_CLASSES-1:0][BLK_W-1:0] bnd_blk_r;
  logic [NUM_CLASSES-1:0][MAP_W-1:0] bnd_map_r;

  // DISPATCH DECISION
  logic [REC_LANES_W-1:0] head_lanes;
  logic [7:0] head_beats;
  logic head_active;  // the class is being packed right now
  logic drain_ok;
  logic class_room_ok;
  logic pool_room_ok;
  logic need_seg;
  logic slot_free;
  logic dispatch;
  act_e dispatch_act;
  logic stream_done;
  logic flush_now;
  logic flush_want_any;

  assign head_lanes  = rec_lanes(i_head_len);
  assign head_beats  = len_beats(i_head_len);
  assign head_active = ctx_valid_r && (ctx_act_r == ACT_PACK) && (ctx_cls_r == i_head_cls);

  // A frame drains through only in the epoch of the pool B class list. The
  // avail test also leaves room for a refill read issued in the same cycle,
  // which it cannot see.
  always_comb begin
    class_room_ok = ($signed(i_class_room[i_head_cls]) >= $signed({6'd0, head_beats}));
    pool_room_ok = (i_pb_avail >=
                    $signed(AVAIL_W'(head_beats) + AVAIL_W'(AVAIL_SLACK + BLOCK_CELLS)));
    drain_ok = i_caught_up[i_head_cls] && !head_active && !dirty_r[i_head_cls]
               && !emit_busy_r[i_head_cls] && (i_head_epoch == i_pb_epoch[i_head_cls])
               && class_room_ok && pool_room_ok;
    need_seg = !cur_seg_r[i_head_cls] || (SEG_LEFT_W'(head_lanes) > segleft_r[i_head_cls]);
    dispatch_act = ACT_PACK;
    if (drain_ok) begin
      dispatch_act = ACT_DRAIN;
    end else if (need_seg && !i_seg_valid && i_seg_none) begin
      dispatch_act = ACT_DROP;
    end
  end

  assign slot_free = !ctx_valid_r || (stream_done && !flush_want_any);
  assign dispatch  = i_head_valid && slot_free && !flush_now
                     && !((dispatch_act == ACT_PACK) && need_seg && !i_seg_valid)
                     && !((dispatch_act == ACT_DROP) && !i_drop_ready);
  assign o_head_pop = dispatch;
  assign o_seg_take = dispatch && (dispatch_act == ACT_PACK) && need_seg;

  // Segment bookkeeping at dispatch
  assign o_link_valid = o_seg_take && any_seg_r[i_head_cls];
  assign o_link_from = nseg_valid_r[i_head_cls] ? nseg_r[i_head_cls] : wseg_r[i_head_cls];
  assign o_link_to = i_seg_idx;
  assign o_first_valid = o_seg_take && !any_seg_r[i_head_cls];
  assign o_first_cls = i_head_cls;

  // Drain reservation and drops at dispatch
  assign o_drain_resv_valid = dispatch && (dispatch_act == ACT_DRAIN);
  assign o_drain_resv_cls = i_head_cls;
  assign o_drain_resv_cells = head_beats;

  always_comb begin
    o_drop       = '0;
    o_drop.valid = dispatch && (dispatch_act == ACT_DROP);
    o_drop.cls   = i_head_cls;
    o_drop.bytes = i_head_len;
  end

  // PLACEMENT OF ONE GROUP OF EIGHT LANES
  logic           [  CLASS_W-1:0]                cls;
  logic           [          2:0]                at_lane;
  logic           [          1:0]                at_row;
  logic           [          3:0]                group_lanes;
  logic                                          need_beat;
  logic                                          last_group;
  logic           [ROW_LANES-1:0][LANE_BITS-1:0] group;
  logic           [ 2*DATA_W-1:0]                window;
  logic           [         15:0]                window_mask;
  logic           [   DATA_W-1:0]                row_data;
  logic           [   DATA_W-1:0]                upper;
  logic           [   DATA_W-1:0]                upper_shift;
  logic           [          4:0]                fill;
  logic                                          complete;
  logic                                          crosses;
  logic                                          new_blk;
  logic                                          row_hazard;
  logic                                          pack_stall;
  logic                                          pack_go;
  logic           [   LANE_W-1:0]                start_lane;
  logic           [   LANE_W-1:0]                first_incl;
  logic           [    MAP_W-1:0]                map_incl;
  logic           [          3:0]                next_lane_raw;
  logic                                          fills_row;
  logic                                          write_out;
  logic           [          2:0]                next_lane;
  logic           [          1:0]                next_row;
  logic           [    BLK_W-1:0]                blk_next;
  gtm_spill_pos_t                                pos_next;

  assign cls         = ctx_cls_r;
  assign at_lane     = lane_r[cls];
  assign at_row      = row_r[cls];
  assign group_lanes = (ctx_left_r >= REC_LANES_W'(ROW_LANES)) ? 4'd8 : 4'(ctx_left_r);
  assign need_beat   = (ctx_idx_r < ctx_beats_r);
  assign last_group  = (ctx_left_r <= REC_LANES_W'(ROW_LANES));

  always_comb begin
    group[0] = carry_r;
    for (int k = 1; k < ROW_LANES; k++) begin
      group[k] = i_beat_data[(k-1)*LANE_BITS+:LANE_BITS];
    end
    for (int k = 0; k < ROW_LANES; k++) begin
      if (4'(k) >= group_lanes) begin
        group[k] = '0;
      end
    end
  end

  assign window      = {{DATA_W{1'b0}}, group} << (LANE_BITS * at_lane);
  assign window_mask = 16'({8'd0, 8'hFF >> (4'd8 - group_lanes)} << at_lane);
  assign fill        = 5'(at_lane) + 5'(group_lanes);
  assign complete    = (fill >= 5'd8);
  assign crosses     = (fill > 5'd8);
  assign new_blk     = complete && (at_row == 2'd3);
  assign upper       = window[DATA_W+:DATA_W];
  assign upper_shift = {upper[DATA_W-LANE_BITS-1:0], {LANE_BITS{1'b0}}};

  always_comb begin
    for (int k = 0; k < ROW_LANES; k++) begin
      row_data[k*LANE_BITS+:LANE_BITS] = window_mask[k] ? window[k*LANE_BITS+:LANE_BITS]
                                                        : part_row_r[cls][k*LANE_BITS+:LANE_BITS];
    end
  end

  assign start_lane = {at_row, at_lane};
  always_comb begin
    first_incl = first_r[cls];
    map_incl   = map_r[cls];
    if (ctx_idx_r == '0) begin
      map_incl[start_lane-1'b1] = 1'b1;
      if (first_r[cls] == '0) begin
        first_incl = start_lane;
      end
    end
  end

  // A group of eight lanes from lane 7 of row 3 also fills row 0 of the next
  // block, because lane 0 is skipped. That row is stored in a write-out cycle.
  always_comb begin
    next_lane_raw = complete ? 4'(fill - 5'd8 + 5'(new_blk)) : 4'(fill);
    fills_row     = (next_lane_raw == 4'd8);
    next_lane     = fills_row ? 3'd0 : 3'(next_lane_raw);
    next_row      = complete ? at_row + 2'd1 : at_row;
    blk_next      = new_blk ? wblk_r[cls] + 1'b1 : wblk_r[cls];
    pos_next      = '{blk: blk_next, lane: fills_row ? LANE_W'(ROW_LANES) : {next_row, next_lane}};
  end

  assign row_hazard = (complete || full_r[cls]) && emit_busy_r[cls]
                      && (rows_read_r[cls] <= {1'b0, at_row});
  assign pack_stall = (need_beat && !i_beat_valid) || row_hazard || full_r[cls]
                      || (new_blk && (emit_busy_r[cls] || !i_emit_ready));
  assign pack_go = ctx_valid_r && (ctx_act_r == ACT_PACK) && !pack_stall;
  assign write_out = ctx_valid_r && (ctx_act_r == ACT_PACK) && full_r[cls] && !row_hazard;

  // DRAIN AND DROP STREAMS
  logic drain_go;
  logic drop_go;
  logic last_beat;

  assign last_beat = (ctx_idx_r == ctx_beats_r - 8'd1);
  assign drain_go = ctx_valid_r && (ctx_act_r == ACT_DRAIN) && i_beat_valid && i_drain_ready;
  assign drop_go = ctx_valid_r && (ctx_act_r == ACT_DROP) && i_beat_valid;

  assign o_drain_valid = ctx_valid_r && (ctx_act_r == ACT_DRAIN) && i_beat_valid;
  always_comb begin
    o_drain_beat        = '0;
    o_drain_beat.sof    = (ctx_idx_r == '0);
    o_drain_beat.eof    = last_beat;
    o_drain_beat.cls    = ctx_cls_r;
    o_drain_beat.nbytes = last_beat ? NBYTES_W'(ctx_len_r - LEN_W'(1)) : '1;
    o_drain_beat.epoch  = ctx_epoch_r;
    o_drain_beat.data   = i_beat_data;
  end

  assign o_beat_ready = drain_go || drop_go || (pack_go && need_beat);
  assign stream_done  = (pack_go && last_group) || ((drain_go || drop_go) && last_beat);

  // FLUSH
  logic [NUM_CLASSES-1:0] flush_want;
  logic [    CLASS_W-1:0] flush_cls;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      flush_want[c] = dirty_r[c] && !emit_busy_r[c]
                      && !(ctx_valid_r && ctx_cls_r == CLASS_W'(c))
                      && ((idle_r[c] >= i_flush_cycles)
                          || (i_read_caught[c] && !i_class_waiting[c]));
    end
    flush_cls = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (flush_want[c]) begin
        flush_cls = CLASS_W'(c);
      end
    end
  end

  assign flush_want_any = |flush_want;
  assign flush_now      = !ctx_valid_r && flush_want_any && i_emit_ready;

  // BLOCK STORE
  logic               bs_we;
  logic [CLASS_W+1:0] bs_waddr;
  logic [ DATA_W-1:0] bs_wdata;

  always_comb begin
    bs_we    = 1'b0;
    bs_waddr = {cls, at_row};
    bs_wdata = row_data;
    if (flush_now) begin
      bs_we    = 1'b1;
      bs_waddr = {flush_cls, row_r[flush_cls]};
      bs_wdata = part_row_r[flush_cls];
    end else if (pack_go && complete) begin
      bs_we = 1'b1;
    end else if (write_out) begin
      bs_we    = 1'b1;
      bs_wdata = part_row_r[cls];
    end
  end

  gtm_rf_1r1w #(
      .DEPTH(NUM_CLASSES * ROWS),
      .WIDTH(DATA_W)
  ) u_block_store (
      .i_clk  (i_clk),
      .i_we   (bs_we),
      .i_waddr(bs_waddr),
      .i_wdata(bs_wdata),
      .i_re   (i_bs_re),
      .i_raddr(i_bs_raddr),
      .o_rdata(o_bs_rdata)
  );

  // EMISSION
  always_comb begin
    o_emit_valid = 1'b0;
    o_emit       = '0;
    if (flush_now) begin
      o_emit_valid    = 1'b1;
      o_emit.cls      = flush_cls;
      o_emit.seg      = wseg_r[flush_cls];
      o_emit.blk      = wblk_r[flush_cls];
      o_emit.first    = first_r[flush_cls];
      o_emit.prev_map = prev_map_r[flush_cls];
      o_emit.commit   = end_r[flush_cls];
    end else if (pack_go && new_blk) begin
      o_emit_valid    = 1'b1;
      o_emit.cls      = cls;
      o_emit.seg      = wseg_r[cls];
      o_emit.blk      = wblk_r[cls];
      o_emit.first    = first_incl;
      o_emit.prev_map = prev_map_r[cls];
      o_emit.commit   = (last_group && !crosses) ? pos_next : end_r[cls];
      o_emit.full     = 1'b1;
    end
  end

  // FRAME CONTEXT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= 1'b0;
      ctx_act_r   <= ACT_PACK;
      ctx_cls_r   <= '0;
      ctx_len_r   <= '0;
      ctx_beats_r <= '0;
      ctx_idx_r   <= '0;
      ctx_left_r  <= '0;
      ctx_epoch_r <= 1'b0;
    end else begin
      if (dispatch) begin
        ctx_valid_r <= 1'b1;
        ctx_act_r   <= dispatch_act;
        ctx_cls_r   <= i_head_cls;
        ctx_epoch_r <= i_head_epoch;
        ctx_len_r   <= i_head_len;
        ctx_beats_r <= head_beats;
        ctx_idx_r   <= '0;
        ctx_left_r  <= head_lanes;
      end else if (stream_done) begin
        ctx_valid_r <= 1'b0;
      end else if (pack_go) begin
        ctx_idx_r  <= ctx_idx_r + 8'd1;
        ctx_left_r <= ctx_left_r - REC_LANES_W'(ROW_LANES);
      end else if (drain_go || drop_go) begin
        ctx_idx_r <= ctx_idx_r + 8'd1;
      end
    end
  end

  // EPOCH BOUNDARY
  // Set where the first record whose epoch differs from the unit's own epoch
  // of the class starts, and retired once the pool B list is in that epoch.
  // A record carries no epoch, so this is the only place the ring keeps it.
  // The record starts of the last block read before the join are kept with
  // it, because the header that repeats them lies past the boundary. That
  // block is the one before the boundary when the boundary is lane 1.
  always_ff @(posedge i_clk) begin
    if (pack_go && (ctx_idx_r == '0) && !bnd_valid_r[cls] && (ctx_epoch_r != i_own_epoch[cls])) begin
      if (start_lane == LANE_W'(1)) begin
        bnd_blk_r[cls] <= wblk_r[cls] - 1'b1;
        bnd_map_r[cls] <= prev_map_r[cls];
      end else begin
        bnd_blk_r[cls] <= wblk_r[cls];
        bnd_map_r[cls] <= map_r[cls];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bnd_valid_r <= '0;
      bnd_epoch_r <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bnd_pos_r[c] <= POS_START;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (bnd_valid_r[c] && (i_pb_epoch[c] == bnd_epoch_r[c])) begin
          bnd_valid_r[c] <= 1'b0;
        end
      end
      if (pack_go && (ctx_idx_r == '0) && !bnd_valid_r[cls] && (ctx_epoch_r != i_own_epoch[cls])) begin
        bnd_valid_r[cls] <= 1'b1;
        bnd_pos_r[cls]   <= o_pend[cls];
        bnd_epoch_r[cls] <= ctx_epoch_r;
      end
    end
  end

  assign o_bnd_valid = bnd_valid_r;
  assign o_bnd_pos   = bnd_pos_r;
  assign o_bnd_epoch = bnd_epoch_r;
  assign o_bnd_blk   = bnd_blk_r;
  assign o_bnd_map   = bnd_map_r;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_holds[c] = ctx_valid_r && (ctx_cls_r == CLASS_W'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (dispatch) begin
      carry_r <= rec_header(i_head_len, i_head_cls);
    end else if (pack_go && need_beat) begin
      carry_r <= i_beat_data[DATA_W-LANE_BITS+:LANE_BITS];
    end
  end

  // CLASS STATE UPDATES
  // A group can move its class into the next segment in the cycle that the
  // class's next frame is dispatched, so a segment taken then sees the change.
  logic seg_change;
  logic cur_seg_after;

  assign seg_change = pack_go && new_blk && (blk_next[BLK_IN_SEG_W-1:0] == '0);
  assign cur_seg_after = (seg_change && cls == i_head_cls) ? nseg_valid_r[i_head_cls]
                                                           : cur_seg_r[i_head_cls];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wblk_r       <= '0;
      row_r        <= '0;
      lane_r       <= '{default: 3'd1};
      first_r      <= '0;
      map_r        <= '0;
      prev_map_r   <= '0;
      dirty_r      <= '0;
      full_r       <= '0;
      idle_r       <= '0;
      segleft_r    <= '0;
      wseg_r       <= '0;
      nseg_r       <= '0;
      cur_seg_r    <= '0;
      nseg_valid_r <= '0;
      any_seg_r    <= '0;
      emit_busy_r  <= '0;
      rows_read_r  <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        end_r[c] <= POS_START;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (idle_r[c] != '1) begin
          idle_r[c] <= idle_r[c] + 1'b1;
        end
      end


      // Row stored after a group that filled two rows
      if (write_out) begin
        full_r[cls] <= 1'b0;
        row_r[cls]  <= at_row + 2'd1;
      end

      // Group placed
      if (pack_go) begin
        idle_r[cls] <= '0;
        lane_r[cls] <= next_lane;
        row_r[cls]  <= next_row;
        full_r[cls] <= fills_row;
        if (last_group) begin
          end_r[cls] <= pos_next;
        end
        if (new_blk) begin
          wblk_r[cls]     <= blk_next;
          first_r[cls]    <= '0;
          map_r[cls]      <= '0;
          prev_map_r[cls] <= map_incl;
          dirty_r[cls]    <= crosses;
          // A record that ends on the last lane of a segment leaves no next
          // segment. The finished one is kept in wseg_r then, because the
          // next segment taken is linked from it.
          if (blk_next[BLK_IN_SEG_W-1:0] == '0) begin
            if (nseg_valid_r[cls]) begin
              wseg_r[cls] <= nseg_r[cls];
            end
            cur_seg_r[cls]    <= nseg_valid_r[cls];
            nseg_valid_r[cls] <= 1'b0;
          end
        end else begin
          first_r[cls] <= first_incl;
          map_r[cls]   <= map_incl;
          dirty_r[cls] <= 1'b1;
        end
      end

      // Segment taken at dispatch, after a segment change in the same cycle
      if (o_seg_take) begin
        any_seg_r[i_head_cls] <= 1'b1;
        segleft_r[i_head_cls] <= segleft_r[i_head_cls] + SEG_LEFT_W'(SEG_LANES)
                                 - SEG_LEFT_W'(head_lanes);
        if (!cur_seg_after) begin
          wseg_r[i_head_cls]    <= i_seg_idx;
          cur_seg_r[i_head_cls] <= 1'b1;
        end else begin
          nseg_r[i_head_cls]       <= i_seg_idx;
          nseg_valid_r[i_head_cls] <= 1'b1;
        end
      end else if (dispatch && dispatch_act == ACT_PACK) begin
        segleft_r[i_head_cls] <= segleft_r[i_head_cls] - SEG_LEFT_W'(head_lanes);
      end

      // Emission bookkeeping
      if (i_row_read_valid) begin
        rows_read_r[i_row_read_cls] <= {1'b0, i_row_read_row} + 3'd1;
        if (i_row_read_row == 2'd3) begin
          emit_busy_r[i_row_read_cls] <= 1'b0;
        end
      end
      if (o_emit_valid) begin
        emit_busy_r[o_emit.cls] <= 1'b1;
        rows_read_r[o_emit.cls] <= '0;
      end
      if (flush_now) begin
        dirty_r[flush_cls] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pack_go) begin
      part_row_r[cls] <= !complete ? row_data : (new_blk ? upper_shift : upper);
    end
  end

  // STATUS
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_pend[c] = '{blk: wblk_r[c], lane: full_r[c] ? LANE_W'(ROW_LANES) : {row_r[c], lane_r[c]}};
    end
  end

  assign o_dirty    = dirty_r;
  assign o_wblk     = wblk_r;
  assign o_map      = map_r;
  assign o_prev_map = prev_map_r;
  assign o_busy     = ctx_valid_r || (|dirty_r) || (|emit_busy_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lane_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctx_valid_r && ctx_act_r == ACT_PACK && !full_r[cls] |-> {at_row, at_lane} != '0)
  else $error("gtm_spill_pack: block header lane used for records");

  a_seg_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pack_go |-> cur_seg_r[cls])
  else $error("gtm_spill_pack: packing without a segment");

  a_emit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_emit_valid |-> i_emit_ready);

  a_one_emit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_emit_valid |-> !emit_busy_r[o_emit.cls]);

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seg_take |-> i_seg_valid);

  a_drain_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_valid && o_drain_beat.sof |-> ctx_epoch_r == i_pb_epoch[ctx_cls_r])
  else $error("gtm_spill_pack: drain-through frame outside the epoch of its class list");

  a_bnd_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pack_go && (ctx_idx_r == '0) && bnd_valid_r[cls] |-> ctx_epoch_r == bnd_epoch_r[cls])
  else $error("gtm_spill_pack: a third epoch behind the boundary of class %0d", cls);

  a_segleft :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dispatch && dispatch_act == ACT_PACK && !need_seg
    |-> segleft_r[i_head_cls] >= SEG_LEFT_W'(head_lanes));
`endif

endmodule
