// Spill unpacker that parses ring records into cells for pool B writer 1.
module gtm_spill_unpack
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // BURSTS FROM THE TRACKER
    input  logic           [NUM_CLASSES-1:0]            i_head_ready,
    input  logic           [NUM_CLASSES-1:0]            i_head_bad,
    input  logic           [NUM_CLASSES-1:0][BLK_W-1:0] i_head_blk,
    input  logic           [NUM_CLASSES-1:0]            i_has_next,
    input  logic           [NUM_CLASSES-1:0]            i_next_wait,
    input  logic           [NUM_CLASSES-1:0]            i_next_map_valid,
    input  logic           [NUM_CLASSES-1:0][MAP_W-1:0] i_next_map,
    input  logic           [NUM_CLASSES-1:0]            i_second_ok,
    output logic                                        o_load,
    output logic           [    CLASS_W-1:0]            o_load_cls,
    output logic                                        o_load_second,
    input  logic                                        i_burst_valid,
    input  logic           [ROWS*DATA_W-1:0]            i_burst,
    input  gtm_spill_tag_t                              i_burst_info,
    input  logic                                        i_burst_rerr,
    output logic                                        o_done,
    output logic           [    CLASS_W-1:0]            o_done_cls,
    output logic           [            3:0]            o_done_cells,

    // RECORD STARTS KEPT BY THE PACKER
    input logic [NUM_CLASSES-1:0][BLK_W-1:0] i_wblk,
    input logic [NUM_CLASSES-1:0][MAP_W-1:0] i_map,
    input logic [NUM_CLASSES-1:0][MAP_W-1:0] i_prev_map,
    input logic [NUM_CLASSES-1:0]            i_bnd_live,  // reads stop at the epoch boundary
    input logic [NUM_CLASSES-1:0][BLK_W-1:0] i_bnd_blk,
    input logic [NUM_CLASSES-1:0][MAP_W-1:0] i_bnd_map,

    // FAILED WRITES
    input  logic [FAIL_ENTRIES-1:0]              i_fail_valid,
    input  logic [FAIL_ENTRIES-1:0][CLASS_W-1:0] i_fail_cls,
    input  logic [FAIL_ENTRIES-1:0][  BLK_W-1:0] i_fail_blk,
    input  logic [FAIL_ENTRIES-1:0][   LANE_W:0] i_fail_end,
    output logic [FAIL_ENTRIES-1:0]              o_fail_clear,
    input  logic [ NUM_CLASSES-1:0]              i_range_valid,
    input  logic [ NUM_CLASSES-1:0][  BLK_W-1:0] i_range_lo,
    input  logic [ NUM_CLASSES-1:0][  BLK_W-1:0] i_range_hi,
    input  logic [ NUM_CLASSES-1:0][   LANE_W:0] i_range_end,
    output logic [ NUM_CLASSES-1:0]              o_range_clear,

    // CELLS TO POOL B WRITER 1
    output logic      o_cell_valid,
    output gtm_beat_t o_cell,
    input  logic      i_cell_ready,

    // EVENTS
    output logic                             o_seg_free,
    output logic           [  SEG_IDX_W-1:0] o_seg_free_idx,
    output logic                             o_skip_valid,    // lanes skipped, charge to return
    output logic           [    CLASS_W-1:0] o_skip_cls,
    output logic           [       LANE_W:0] o_skip_lanes,
    output gtm_frame_evt_t                   o_hbm_err,
    output gtm_frame_evt_t                   o_lost,          // one per run of skipped lanes
    output logic           [NUM_CLASSES-1:0] o_open,
    output logic                             o_busy
);

  localparam int LANE_BITS = 64;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // BURST SELECTION
  // A bad block whose record starts are not yet known waits while the next
  // block of its class, which repeats them in its header, is still coming.
  // The starts of the last block before an epoch boundary come from the
  // packer, so such a block never waits for a read that follows the join.
  logic [NUM_CLASSES-1:0] map_kept;
  logic [NUM_CLASSES-1:0] map_local;
  logic [NUM_CLASSES-1:0] map_known;
  logic [NUM_CLASSES-1:0] can_wait;
  logic [NUM_CLASSES-1:0] eligible;
  logic                   loading_r;
  logic                   active_r;
  logic [    CLASS_W-1:0] rr_r;
  logic [    CLASS_W-1:0] pick;
  logic                   pick_valid;

  // While a burst is unpacked the next one is loaded. For the class being
  // unpacked that is the burst after its head, taken only when it is good.
  logic                   pending_r;
  logic [    CLASS_W-1:0] cls;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      map_kept[c] = i_bnd_live[c] && (i_bnd_blk[c] == i_head_blk[c]);
      map_local[c] = (i_wblk[c] == i_head_blk[c]) || (i_wblk[c] == i_head_blk[c] + 1'b1)
                     || map_kept[c];
      map_known[c] = map_local[c] || i_next_map_valid[c];
      can_wait[c] = i_has_next[c] ? i_next_wait[c] : ((i_wblk[c] - i_head_blk[c]) >= BLK_W'(2));
      eligible[c] = i_head_ready[c] && !(i_head_bad[c] && !map_known[c] && can_wait[c]);
      if (active_r && cls == CLASS_W'(c)) begin
        eligible[c] = i_second_ok[c];
      end
    end
    pick       = '0;
    pick_valid = 1'b0;
    for (int k = NUM_CLASSES - 1; k >= 0; k--) begin
      if (eligible[CLASS_W'(rr_r+CLASS_W'(k))]) begin
        pick       = CLASS_W'(rr_r + CLASS_W'(k));
        pick_valid = 1'b1;
      end
    end
  end

  assign o_load        = !loading_r && !pending_r && !i_burst_valid && pick_valid;
  assign o_load_cls    = pick;
  assign o_load_second = active_r && (pick == cls);

  // BURST START
  // A loaded burst starts when the unpacker is idle, one cycle after the
  // previous burst, so the tracker's head has moved to it.
  logic                             start;
  gtm_spill_tag_t                   new_info;
  logic           [    CLASS_W-1:0] new_cls;
  logic           [ROWS*DATA_W-1:0] burst_r;
  logic                             load_map_valid;
  logic           [      MAP_W-1:0] load_map;

  assign start    = (i_burst_valid || pending_r) && !active_r;
  assign new_info = i_burst_info;
  assign new_cls  = new_info.cls;

  // Record starts of this block, from the next block's header or from the
  // packer. The packer's copy is taken when the load is requested, because
  // the packer may move two blocks on before the burst starts.
  logic             cap_valid_r;
  logic [MAP_W-1:0] cap_map_r;

  always_ff @(posedge i_clk) begin
    if (o_load) begin
      cap_valid_r <= !o_load_second && map_local[pick];
      if (map_kept[pick]) begin
        cap_map_r <= i_bnd_map[pick];
      end else if (i_wblk[pick] == i_head_blk[pick]) begin
        cap_map_r <= i_map[pick];
      end else begin
        cap_map_r <= i_prev_map[pick];
      end
    end
  end

  always_comb begin
    load_map_valid = 1'b1;
    load_map       = i_next_map[new_cls];
    if (!i_next_map_valid[new_cls]) begin
      load_map       = cap_map_r;
      load_map_valid = cap_valid_r;
    end
  end

  // HEADER CHECKS
  logic                                         start_bad;
  logic           [LANE_W-1:0]                  start_first;
  logic           [ LANES-1:0]                  lane_good;
  logic           [ LANES-1:0][REC_LANES_W-1:0] lane_pay;
  logic           [ LANES-1:0]                  lane_fits;
  logic           [ LANES-1:0]                  lane_cand;
  logic           [ LANES-1:0]                  lane_err;
  logic                                         burst_done;
  gtm_spill_tag_t                               info;

  gtm_spill_unpack_check u_check (
      .i_clk        (i_clk),
      .i_start      (start),
      .i_burst      (i_burst),
      .i_burst_info (new_info),
      .i_burst_rerr (i_burst_rerr),
      .i_map_valid  (load_map_valid),
      .i_map        (load_map),
      .o_bad        (start_bad),
      .o_first      (start_first),
      .o_lane_good  (lane_good),
      .o_lane_pay   (lane_pay),
      .o_lane_fits  (lane_fits),
      .o_lane_cand  (lane_cand),
      .o_lane_err   (lane_err),
      .i_fail_valid (i_fail_valid),
      .i_fail_cls   (i_fail_cls),
      .i_fail_blk   (i_fail_blk),
      .i_fail_end   (i_fail_end),
      .o_fail_clear (o_fail_clear),
      .i_range_valid(i_range_valid),
      .i_range_lo   (i_range_lo),
      .i_range_hi   (i_range_hi),
      .i_range_end  (i_range_end),
      .o_range_clear(o_range_clear),
      .i_done       (burst_done),
      .i_info       (info)
  );

  gtm_spill_tag_t info_r;
  logic bad_r;
  logic map_valid_r;
  logic [MAP_W-1:0] map_r;
  logic [LANE_W:0] lane_r;
  logic [LANE_W-1:0] first_r;
  logic [3:0] cells_r;
  logic [LANE_W:0] skip_r;

  // PER-CLASS PARSE STATE
  logic [NUM_CLASSES-1:0][REC_LANES_W-1:0] rem_r;  // payload lanes left in the record
  logic [NUM_CLASSES-1:0][LEN_W-1:0] left_r;  // frame bytes not yet in a cell
  logic [NUM_CLASSES-1:0][LEN_W-1:0] len_r;
  logic [NUM_CLASSES-1:0][2:0] fill_r;
  logic [NUM_CLASSES-1:0] sof_r;
  logic [NUM_CLASSES-1:0] err_r;
  logic [NUM_CLASSES-1:0] lost_r;  // skipping to a known record start
  logic [NUM_CLASSES-1:0] blind_r;  // record without a trusted header
  logic [NUM_CLASSES-1:0] held_r;  // full cell of a blind record kept back
  logic [NUM_CLASSES-1:0] cand_r;  // blind record whose header length is still on trial
  logic [NUM_CLASSES-1:0][LEN_W-1:0] cand_len_r;
  logic [DATA_W-1:0] cell_r[NUM_CLASSES];

  assign info = info_r;
  assign cls  = info.cls;

  // KNOWN RECORD STARTS
  // A good block names only its first record start. A bad block with a map
  // names all of them. Lane i of the mask is lane i of the block.
  logic [ LANES:0] starts;
  logic [LANE_W:0] lane_start;  // first known start at or after lane_r
  logic            lane_start_found;
  logic            cut_blind;  // blind record reaches a block with unknown starts

  // A record delimited by starts alone ends where such a block begins, and the
  // lanes after it are skipped, so it never takes in the records there.
  assign cut_blind = bad_r && !map_valid_r && blind_r[cls] && !lost_r[cls];

  always_comb begin
    starts = '0;
    if (!bad_r) begin
      if (first_r != '0) begin
        starts[{1'b0, first_r}] = 1'b1;
      end
    end else if (map_valid_r) begin
      starts[LANES-1:1] = map_r;
    end
    lane_start       = cut_blind ? lane_r : info.stop;
    lane_start_found = cut_blind;
    for (int i = LANES - 1; i >= 1; i--) begin
      if (starts[i] && ((LANE_W + 1)'(i) >= lane_r) && ((LANE_W + 1)'(i) < info.stop)) begin
        lane_start       = (LANE_W + 1)'(i);
        lane_start_found = 1'b1;
      end
    end
  end

  // ONE STEP OF THE CURRENT BURST
  // Only the length is taken in a step, the rest was checked at the start
  /* verilator lint_off UNUSEDSIGNAL */
  gtm_spill_rec_hdr_t rec_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEN_W-1:0] rec_len;
  logic rec_good;
  logic expect_hdr;
  logic take_hdr;
  logic take_blind;
  logic lose;
  logic blind_eff;
  logic [LANE_W:0] body_lane;
  logic [LANE_W:0] body_end;  // first known start after the header lane
  logic body_end_found;
  logic [REC_LANES_W-1:0] rem_eff;
  logic [LEN_W-1:0] left_eff;
  logic err_eff;
  logic [LANE_W:0] limit;
  logic [3:0] take_lanes;
  logic [3:0] fill_end;
  logic cell_fills;
  logic [ROW_LANES-1:0][LANE_BITS-1:0] lanes;
  logic [DATA_W-1:0] cell_new;
  logic emit;
  logic eof;
  logic out_ready;
  logic step;
  logic [LANE_W:0] lane_nxt;
  logic [LANE_W:0] skip_now;

  logic [LANE_W-1:0] cur_lane;
  logic at_start;  // lane_r is a known record start

  assign cur_lane = lane_r[LANE_W-1:0];
  assign rec_hdr  = burst_r[cur_lane*LANE_BITS+:LANE_BITS];
  assign rec_len  = rec_hdr.len;
  assign rec_good = lane_good[cur_lane];
  assign at_start = starts[{1'b0, cur_lane}];

  // Next known start after the current lane
  logic [LANE_W:0] next_start;
  logic            next_start_found;

  always_comb begin
    next_start       = info.stop;
    next_start_found = 1'b0;
    for (int i = LANES - 1; i >= 1; i--) begin
      if (starts[i] && ((LANE_W + 1)'(i) > lane_r) && ((LANE_W + 1)'(i) < info.stop)) begin
        next_start       = (LANE_W + 1)'(i);
        next_start_found = 1'b1;
      end
    end
  end

  // A header in a bad block is used only when its length lands on the next
  // known start. Otherwise the record is delimited by the start map alone.
  assign expect_hdr = !lost_r[cls] && !blind_r[cls] && (rem_r[cls] == '0);
  assign take_hdr   = expect_hdr && rec_good
                      && (!bad_r || (map_valid_r && at_start && lane_fits[cur_lane]));
  assign take_blind = expect_hdr && !take_hdr && bad_r && map_valid_r && at_start;
  assign lose = expect_hdr && !take_hdr && !take_blind;
  assign blind_eff = blind_r[cls] || take_blind;

  // A blind record ends at the next known start after its header lane
  assign body_end = (take_hdr || take_blind) ? next_start : lane_start;
  assign body_end_found = (take_hdr || take_blind) ? next_start_found : lane_start_found;

  // A blind record is cut at a maximum record and delivered with the maximum
  // length, which keeps its charge. The lanes after the cut are skipped.
  localparam int CAP_LANES = (MAX_FRAME_BYTES + 7) / 8;

  logic [REC_LANES_W-1:0] cap_left;  // payload lanes left before a maximum record
  logic                   cap_hit;

  assign cap_left = REC_LANES_W'(CAP_LANES) - REC_LANES_W'(len_r[cls][LEN_W-1:3]);
  assign cap_hit  = blind_r[cls] && (take_lanes != '0) && (REC_LANES_W'(take_lanes) == cap_left);

  always_comb begin
    body_lane  = (take_hdr || take_blind) ? lane_r + 1'b1 : lane_r;
    rem_eff    = take_hdr ? lane_pay[cur_lane] : rem_r[cls];
    left_eff   = take_hdr ? rec_len : left_r[cls];
    err_eff    = take_hdr ? lane_err[cur_lane] : (err_r[cls] || take_blind);
    limit      = blind_eff ? body_end - body_lane : info.stop - body_lane;
    take_lanes = 4'd8 - 4'(fill_r[cls]);
    if (blind_r[cls] && (cap_left < REC_LANES_W'(take_lanes))) begin
      take_lanes = 4'(cap_left);
    end
    if (!blind_eff && ({1'b0, rem_eff} < 12'(take_lanes))) begin
      take_lanes = 4'(rem_eff);
    end
    if (limit < (LANE_W + 1)'(take_lanes)) begin
      take_lanes = 4'(limit);
    end
    if (lost_r[cls] || lose) begin
      take_lanes = '0;
    end
  end

  assign fill_end   = 4'(fill_r[cls]) + take_lanes;
  assign cell_fills = (fill_end == 4'd8);

  // Lanes are rotated from registers, one lane further when a header is
  // taken. The rotation is a log shifter, of which only the lanes used are kept.
  logic [LANE_W-1:0]                rotate;
  logic [ LANES-1:0][LANE_BITS-1:0] rotated;
  logic [ LANES-1:0][LANE_BITS-1:0] rotated_prev;

  always_comb begin
    rotate  = cur_lane - LANE_W'(fill_r[cls]);
    rotated = burst_r;
    for (int b = LANE_W - 1; b >= 0; b--) begin
      rotated_prev = rotated;
      for (int k = 0; k < LANES; k++) begin
        if (rotate[b]) begin
          rotated[k] = rotated_prev[(k+(1<<b))%LANES];
        end
      end
    end
    for (int k = 0; k < ROW_LANES; k++) begin
      lanes[k] = (take_hdr || take_blind) ? rotated[k+1] : rotated[k];
      cell_new[k*LANE_BITS+:LANE_BITS] =
          ((4'(k) >= 4'(fill_r[cls])) && (4'(k) < 4'(fill_r[cls]) + take_lanes))
          ? lanes[k] : cell_r[cls][k*LANE_BITS+:LANE_BITS];
    end
  end

  // CANDIDATE HEADERS
  // A header in a bad block whose record reaches the end of its block is
  // read as a record delimited by the starts, with its length kept beside it.
  // Where the record ends at a known start with exactly the header's lanes,
  // the frame takes the header's length. A cut never does.
  logic [REC_LANES_W-1:0] cand_pay;
  logic [REC_LANES_W-1:0] cand_left;  // header's payload lanes not yet taken
  logic                   cand_load;
  logic                   body_stop;  // the step takes the burst's last lane
  logic                   end_known;  // the step ends the record at a known start
  logic                   cand_match;
  logic                   cap_wait;

  assign cand_pay = REC_LANES_W'((cand_len_r[cls] + LEN_W'(7)) >> 3);
  assign cand_left = cand_pay - REC_LANES_W'(len_r[cls][LEN_W-1:3]);
  assign cand_load = take_blind && rec_good && lane_cand[cur_lane];
  assign body_stop = (body_lane + (LANE_W + 1)'(take_lanes) == info.stop);
  assign end_known = !cut_blind && (body_lane + (LANE_W + 1)'(take_lanes) == body_end)
                     && (body_end_found || info.at_commit);
  assign cand_match = cand_r[cls] && end_known && (cand_left == REC_LANES_W'(take_lanes));

  // A maximum candidate capped at the end of a burst ends at a known start
  // only if the next burst of the class starts with one, so its full last
  // cell is held like that of any record whose end the next burst decides.
  // The cap lane comes from registers, which keeps the test off the path
  // through the lanes taken.
  logic cap_at_stop;

  assign cap_at_stop = ((REC_LANES_W + 1)'(lane_r) + (REC_LANES_W + 1)'(cap_left)
                        == (REC_LANES_W + 1)'(info.stop));
  assign cap_wait = cap_hit && cand_r[cls] && (cand_pay == REC_LANES_W'(CAP_LANES)) && cap_at_stop
                    && !info.at_commit;

  always_comb begin
    if (blind_eff) begin
      eof = (((body_lane + (LANE_W + 1)'(take_lanes) == body_end)
              && (body_end_found || info.at_commit)) || (cap_hit && !cap_wait))
            && !lost_r[cls] && (fill_end != 4'd0);
    end else begin
      eof = (take_lanes != '0) && (rem_eff == REC_LANES_W'(take_lanes));
    end
  end

  // A blind record whose cell fills exactly at the end of a burst may end
  // right there, which only the next burst of the class can tell. That cell is
  // kept back and sent, with or without eof, before the next burst is parsed.
  // No lane is taken in the step that sends a held cell where the record ends
  // there, so the candidate test of that step compares the lanes already
  // taken.
  logic held_emit;
  logic held_eof;
  logic held_cap;  // held cell ends a maximum record
  logic cap_end;
  logic defer;

  assign held_emit = held_r[cls] && !lost_r[cls];
  assign held_cap  = held_emit && (cap_left == '0);
  assign held_eof  = held_emit && (at_start || (bad_r && !map_valid_r) || held_cap);
  assign cap_end   = cap_hit || held_cap;
  assign defer     = blind_eff && !eof && cell_fills && body_stop;
  assign emit      = held_emit || (!defer && (eof || ((take_lanes != '0) && cell_fills)));
  assign step      = active_r && (!emit || out_ready);

  always_comb begin
    skip_now = '0;
    lane_nxt = body_lane + (LANE_W + 1)'(take_lanes);
    if (held_emit) begin
      lane_nxt = lane_r;
    end else if (lost_r[cls]) begin
      skip_now = lane_start - lane_r;
      lane_nxt = lane_start;
    end else if (lose) begin
      lane_nxt = lane_r;
    end
  end

  assign burst_done = step && (lane_nxt == info.stop);

  // Cell to writer 1
  gtm_beat_t                out_beat;
  logic      [NBYTES_W-1:0] blind_nbytes;  // last cell of a delimited record

  always_comb begin
    if (cand_match) begin
      blind_nbytes = NBYTES_W'(cand_len_r[cls] - LEN_W'(1));
    end else if (cap_end) begin
      blind_nbytes = NBYTES_W'((MAX_FRAME_BYTES - 1) % BEAT_BYTES);
    end else if (held_emit) begin
      blind_nbytes = '1;
    end else begin
      blind_nbytes = NBYTES_W'({fill_end, 3'b000} - 7'd1);
    end
  end

  always_comb begin
    out_beat = '0;
    out_beat.sof = take_hdr || take_blind || sof_r[cls];
    out_beat.eof = eof;
    out_beat.cls = cls;
    out_beat.nbytes = blind_eff ? blind_nbytes : (eof ? NBYTES_W'(left_eff - LEN_W'(1)) : '1);
    out_beat.err = eof && (err_eff || bad_r);
    out_beat.data = cell_new;
    if (!eof) begin
      out_beat.nbytes = '1;
    end
    if (held_emit) begin
      out_beat.sof    = sof_r[cls];
      out_beat.eof    = held_eof;
      out_beat.nbytes = held_eof ? blind_nbytes : '1;
      out_beat.err    = held_eof;
      out_beat.data   = cell_r[cls];
    end
  end

  // STATE UPDATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r   <= 1'b0;
      pending_r   <= 1'b0;
      active_r    <= 1'b0;
      bad_r       <= 1'b0;
      map_valid_r <= 1'b0;
      lane_r      <= '0;
      first_r     <= '0;
      cells_r     <= '0;
      skip_r      <= '0;
      rr_r        <= '0;
      rem_r       <= '0;
      left_r      <= '0;
      len_r       <= '0;
      fill_r      <= '0;
      sof_r       <= '0;
      err_r       <= '0;
      lost_r      <= '0;
      blind_r     <= '0;
      held_r      <= '0;
      cand_r      <= '0;
      cand_len_r  <= '0;
    end else begin
      if (o_load) begin
        loading_r <= 1'b1;
        rr_r      <= pick + 1'b1;
      end
      if (i_burst_valid) begin
        loading_r <= 1'b0;
        pending_r <= 1'b1;
      end
      if (start) begin
        pending_r   <= 1'b0;
        active_r    <= 1'b1;
        bad_r       <= start_bad;
        map_valid_r <= load_map_valid;
        first_r     <= start_first;
        lane_r      <= {1'b0, new_info.start};
        cells_r     <= '0;
        skip_r      <= '0;
      end
      // A header that fails at the first field's lane takes that lane out of
      // the known starts, so the skip that follows moves past it.
      if (step && lose && at_start) begin
        first_r <= '0;
      end
      if (step) begin
        lane_r  <= lane_nxt;
        skip_r  <= skip_r + skip_now;
        cells_r <= cells_r + 4'(emit);
        if (burst_done) begin
          active_r <= 1'b0;
        end
        if (held_emit) begin
          held_r[cls] <= 1'b0;
          sof_r[cls]  <= 1'b0;
          if (held_eof) begin
            blind_r[cls] <= 1'b0;
            cand_r[cls]  <= 1'b0;
          end
        end else if (lost_r[cls]) begin
          if (lane_start_found || info.at_commit) begin
            lost_r[cls] <= 1'b0;
          end
        end else if (lose) begin
          lost_r[cls] <= 1'b1;
        end else begin
          rem_r[cls]   <= blind_eff ? '0 : rem_eff - REC_LANES_W'(take_lanes);
          blind_r[cls] <= blind_eff && !eof;
          if (take_hdr || take_blind) begin
            sof_r[cls] <= 1'b1;
            len_r[cls] <= take_hdr ? rec_len : '0;
          end
          if (take_blind) begin
            cand_r[cls]     <= cand_load;
            cand_len_r[cls] <= rec_len;
          end
          if (eof) begin
            cand_r[cls] <= 1'b0;
          end
          if (blind_eff) begin
            len_r[cls] <= (take_blind ? '0 : len_r[cls]) + LEN_W'({take_lanes, 3'b000});
          end
          err_r[cls]  <= err_eff || (bad_r && (take_hdr || take_lanes != '0));
          left_r[cls] <= left_eff;
          fill_r[cls] <= fill_r[cls] + 3'(take_lanes);
          if (emit) begin
            sof_r[cls]  <= 1'b0;
            left_r[cls] <= left_eff - LEN_W'(BEAT_BYTES);
            fill_r[cls] <= '0;
          end
          if (defer) begin
            held_r[cls] <= 1'b1;
            fill_r[cls] <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      map_r   <= load_map;
      info_r  <= new_info;
      burst_r <= i_burst;
    end
    if (step && !lost_r[cls] && !lose && !held_emit) begin
      cell_r[cls] <= cell_new;
    end
  end

  // Burst completion
  assign o_done = burst_done;
  assign o_done_cls = cls;
  assign o_done_cells = cells_r + 4'(emit);
  assign o_seg_free     = burst_done && (info.stop == (LANE_W + 1)'(LANES))
                          && (info.blk[BLK_IN_SEG_W-1:0] == '1);
  assign o_seg_free_idx = info.seg;
  // Lost records are counted once per run of skipped lanes, when it ends
  logic [NUM_CLASSES-1:0][LEN_W-1:0] run_bytes_r;
  logic [        LEN_W:0]            run_bytes;
  logic                              run_end;

  assign run_bytes = {1'b0, run_bytes_r[cls]} + (LEN_W + 1)'({skip_now, 3'b000});
  assign run_end   = step && lost_r[cls] && (lane_start_found || info.at_commit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_bytes_r <= '0;
    end else if (step && lost_r[cls]) begin
      if (run_end) begin
        run_bytes_r[cls] <= '0;
      end else begin
        run_bytes_r[cls] <= run_bytes[LEN_W] ? '1 : run_bytes[LEN_W-1:0];
      end
    end
  end

  always_comb begin
    o_lost       = '0;
    o_lost.valid = run_end;
    o_lost.cls   = cls;
    o_lost.bytes = run_bytes[LEN_W] ? '1 : run_bytes[LEN_W-1:0];
  end

  assign o_skip_valid = burst_done && (skip_r + skip_now != '0);
  assign o_skip_cls   = cls;
  assign o_skip_lanes = skip_r + skip_now;

  // Bytes of a delimited record by the lanes it has taken
  logic [LEN_W-1:0] lane_bytes;

  assign lane_bytes = len_r[cls] + LEN_W'({take_lanes, 3'b000});

  always_comb begin
    o_hbm_err = '0;
    o_hbm_err.valid = step && emit && out_beat.eof && out_beat.err;
    o_hbm_err.cls = cls;
    o_hbm_err.bytes = take_hdr ? rec_len : len_r[cls];
    if (blind_eff) begin
      if (cand_match) begin
        o_hbm_err.bytes = cand_len_r[cls];
      end else if (cap_end) begin
        o_hbm_err.bytes = LEN_W'(MAX_FRAME_BYTES);
      end else begin
        o_hbm_err.bytes = lane_bytes;
      end
    end
  end

  // OUTPUT QUEUE
  logic                                  out_push_ready;
  // Unused fill level, the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  OUT_CNT_W-1:0]                out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CLASSES-1:0][OUT_CNT_W-1:0] queued_r;
  logic                                  out_pop;

  assign out_ready = out_push_ready;

  gtm_fifo #(
      .WIDTH($bits(gtm_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(step && emit),
      .o_push_ready(out_push_ready),
      .i_push_data (out_beat),
      .o_pop_valid (o_cell_valid),
      .i_pop_ready (i_cell_ready),
      .o_pop_data  (o_cell),
      .o_count     (out_count)
  );

  assign out_pop = o_cell_valid && i_cell_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queued_r[c] <= queued_r[c] + OUT_CNT_W'(step && emit && cls == CLASS_W'(c))
                       - OUT_CNT_W'(out_pop && o_cell.cls == CLASS_W'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_open[c] = (rem_r[c] != '0) || (fill_r[c] != '0) || (queued_r[c] != '0) || blind_r[c] || held_r[c];
    end
  end

  assign o_busy = loading_r || pending_r || active_r || o_cell_valid || (|o_open);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cells_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> o_done_cells <= 4'(BLOCK_CELLS))
  else $error("gtm_spill_unpack: block completed more cells than reserved");

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> (lane_r >= {1'b0, info.start}) && (lane_r < info.stop));

  a_blind_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    blind_r[cls] |-> len_r[cls] <= LEN_W'(MAX_FRAME_BYTES + 7))
  else $error("gtm_spill_unpack: record without header runs past a maximum frame");

  a_blind_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && blind_r[cls] && !lost_r[cls] && !held_r[cls] |-> (body_end != body_lane) || (fill_r[cls] != '0))
  else $error("gtm_spill_unpack: empty record between two known starts");
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_wait_check
    logic [BLK_W-1:0] to_bnd;
    assign to_bnd = i_bnd_blk[c] - i_head_blk[c];

    a_wait_before_bnd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_ready[c] && i_head_bad[c] && !map_known[c] && can_wait[c] && i_bnd_live[c]
      |-> (to_bnd != '0) && !to_bnd[BLK_W-1])
    else $error("gtm_spill_unpack: class %0d bad block waits for a read after the join", c);
  end

  a_skip_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step && lose |=> active_r && lost_r[cls] && (lane_start != lane_r))
  else $error("gtm_spill_unpack: skip ends on the lane whose record header failed");

  a_header_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step && take_hdr && bad_r |=> err_r[$past(
      cls
  )])
  else $error("gtm_spill_unpack: record header taken in a bad block without the error flag");

  a_cell_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cell_valid && !i_cell_ready |=> o_cell_valid && $stable(
      o_cell
  ));

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cand_check
    a_cand_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_r[c] |-> blind_r[c])
    else $error("gtm_spill_unpack: class %0d header length kept with no delimited record open", c);
  end

  a_cand_not_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r |-> (lane_fits & lane_cand) == '0)
  else $error("gtm_spill_unpack: a lane both fits and waits for a later start");

  a_cand_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hbm_err.valid && blind_eff && (o_hbm_err.bytes != lane_bytes)
    && (o_hbm_err.bytes != LEN_W'(MAX_FRAME_BYTES))
    |-> cand_r[cls] && (held_emit ? at_start : end_known)
        && (((o_hbm_err.bytes + LEN_W'(7)) >> 3) == (lane_bytes >> 3)))
  else $error("gtm_spill_unpack: header length used away from a known start or with other lanes");

  a_cand_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hbm_err.valid && (cut_blind || (held_emit && bad_r && !map_valid_r))
    |-> (o_hbm_err.bytes == lane_bytes) || cap_end)
  else $error("gtm_spill_unpack: record cut short delivered with its header's length");
`endif

endmodule
