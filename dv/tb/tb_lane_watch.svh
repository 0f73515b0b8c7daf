  // LANE WATCH OF ONE CLASS THROUGH ITS HBM RING
  // Frames of the watched class carry lane tags (gtm_tb_pkg). The watch
  // follows the class's HBM writes and its frames at local TX and judges every
  // flagged frame and every frame that never arrives by the deep path rules.
  // It must start before the first HBM write of the test, the class must be
  // lossless, and no other class may spill while it runs.
  //
  // A record is an 8-byte record header followed by the frame's bytes, so lane
  // k of a frame lies k lanes past its record header in the ring, across block
  // headers. Known record starts are true starts of this run, because they
  // come from the packer or from good blocks, which hold data of this run. A
  // flagged frame therefore starts at its own record and is one of:
  //
  // - its length, or a length with the same lanes (a header that passes and
  //   ends exactly at the next known start, which a stale header does only
  //   when it holds that length);
  // - 8 x its lanes, or 9,212 for 1,152 lanes (delimited by the starts);
  // - fewer lanes, cut at lane 1 of a later bad block.
  //
  // It never holds lanes past its own record. Each of its lanes is the frame's
  // own lane, unless a failed write carried that lane, and then the lane holds
  // what HBM held there before (a value of an earlier good write or unwritten
  // memory), which includes lanes of frames before the reset. A frame that
  // never arrives had its record header in a bad block (one with a failed
  // write, or one between two of them, which is all the range can add).

  localparam int RING_LANES = 31;  // record lanes of a block

  typedef logic [HBM_ADDR_W-1:0] lane_addr_t;
  typedef logic [3:0][DATA_W-1:0] lane_burst_t;

  typedef struct {
    lane_addr_t  addr;
    lane_burst_t data;
  } lane_write_t;

  bit           lane_watch = 1'b0;
  int           lane_watch_class = 0;

  // Frames of this run, those not yet delivered, and their ring places
  gtm_frame     lane_frames[int unsigned];
  int unsigned  lane_pending[$];
  longint       lane_base[int unsigned];  // ring lane of frame lane 0
  gtm_frame     lane_unknown[$];          // flagged frames that name no frame

  // Writes seen at the HBM port
  lane_addr_t   lane_aw_q[$];
  lane_burst_t  lane_w_q[$];
  lane_burst_t  lane_w_cur;
  int           lane_w_beat = 0;
  lane_write_t  lane_wr_q[$];

  // Ring blocks of this run, and what HBM took over every run
  int           lane_block_of[lane_addr_t];
  lane_addr_t   lane_addr_of[int];
  int           lane_blocks = 0;
  bit           lane_block_failed[int];
  logic [63:0]  lane_failed_value[longint][$];  // by ring lane
  logic [63:0]  lane_history[longint][$];       // by lane address

  // Counts of this run
  longint       lane_sent = 0;
  longint       lane_clean = 0;
  longint       lane_flagged = 0;
  longint       lane_exact = 0;
  longint       lane_rounded = 0;
  longint       lane_stale_length = 0;
  longint       lane_cut = 0;
  longint       lane_resolved = 0;
  longint       lane_lost = 0;
  longint       lane_lost_failed = 0;
  longint       lane_lost_range = 0;
  longint       lane_old_lanes = 0;
  longint       lane_copies = 0;      // tagged lanes written again past a block's records
  longint       lane_bad_frames = 0;
  longint       lane_stale_over = 0;        // flagged frames over a stale header that runs past its block
  longint       lane_stale_over_other = 0;  // of them, with a stale length of other lanes
  int           lane_cases = 0;

  task automatic lane_watch_start(int cls);
    if (!model.cfg.s2l.lossless[cls]) tb_error($sformatf("lane watch: class %0d is not lossless", cls));
    lane_watch_class = cls;
    lane_tags = 1'b1;
    lane_tag_run = 0;
    lane_watch = 1'b1;
  endtask

  // A reset of the block starts a new run. HBM keeps its contents.
  function automatic void lane_watch_new_run();
    lane_watch_summary();
    lane_tag_run++;
    lane_frames.delete();
    lane_pending.delete();
    lane_base.delete();
    lane_unknown.delete();
    lane_block_of.delete();
    lane_addr_of.delete();
    lane_blocks = 0;
    lane_block_failed.delete();
    lane_failed_value.delete();
    lane_sent = 0;
    lane_clean = 0;
    lane_flagged = 0;
    lane_exact = 0;
    lane_rounded = 0;
    lane_stale_length = 0;
    lane_cut = 0;
    lane_resolved = 0;
    lane_lost = 0;
    lane_lost_failed = 0;
    lane_lost_range = 0;
    lane_old_lanes = 0;
    lane_copies = 0;
    lane_bad_frames = 0;
    lane_stale_over = 0;
    lane_stale_over_other = 0;
  endfunction

  // Frames still pending at the end never arrived
  function automatic void lane_watch_final();
    int unsigned rest[$] = lane_pending;
    lane_pending.delete();
    lane_settle(rest);
    if (lane_sent == 0) tb_error("lane watch: no frame of the class was sent");
    lane_watch_summary();
  endfunction

  function automatic void lane_watch_summary();
    if (!lane_watch) return;
    $display("%s", $sformatf({"lane watch run %0d: %0d frames sent, %0d clean, %0d flagged (%0d own length, %0d rounded, ",
              "%0d stale header length, %0d cut, %0d naming none), %0d never arrived (%0d with the record ",
              "header in a failed block, %0d between failed blocks), %0d lanes of older data, %0d frames against the rules, ",
              "%0d tagged lanes written again past a block's records"},
             lane_tag_run, lane_sent, lane_clean, lane_flagged, lane_exact, lane_rounded, lane_stale_length,
             lane_cut, lane_resolved, lane_lost, lane_lost_failed, lane_lost_range, lane_old_lanes,
             lane_bad_frames, lane_copies));
  endfunction

  // SENT FRAMES
  function automatic void lane_watch_sent(gtm_frame f);
    if (!lane_watch || f.dir != DIR_S2L || f.cls != lane_watch_class || f.err) return;
    if (f.len() < MIN_FRAME_BYTES || f.len() > MAX_FRAME_BYTES || is_mac_control(f)) return;
    lane_frames[f.seq] = f;
    lane_pending.push_back(f.seq);
    lane_sent++;
  endfunction

  // HBM WRITES
  function automatic void lane_keep(longint key, logic [63:0] value);
    if (lane_history.exists(key)) foreach (lane_history[key][i]) if (lane_history[key][i] == value) return;
    lane_history[key].push_back(value);
  endfunction

  function automatic void lane_write_done(lane_write_t w, bit ok);
    logic [63:0] head = w.data[0][63:0];
    int          block;
    for (int j = 0; j < 32; j++)
      if (ok) lane_keep(longint'(w.addr >> 3) + j, w.data[j/8][64*(j%8)+:64]);
    if (int'(head[2:0]) != lane_watch_class) return;
    if (!lane_block_of.exists(w.addr)) begin
      lane_block_of[w.addr] = lane_blocks;
      lane_addr_of[lane_blocks] = w.addr;
      lane_blocks++;
    end
    block = lane_block_of[w.addr];
    if (head[10:3] != 8'(block))
      tb_error($sformatf("lane watch: block at %010h has number %0d, ring block %0d expected", w.addr,
                         head[10:3], block));
    if (!ok) lane_block_failed[block] = 1'b1;
    for (int j = 1; j < 32; j++) begin
      logic [63:0] value = w.data[j/8][64*(j%8)+:64];
      longint      ring = longint'(block) * RING_LANES + (j - 1);
      int unsigned run;
      int unsigned seq;
      int          lane;
      if (!ok) lane_failed_value[ring].push_back(value);
      if (!lane_tag_decode(value, run, seq, lane) || run != (lane_tag_run & 8'hFF) || !lane_frames.exists(seq))
        continue;
      // Lanes of a block past its records are unspecified, and they can hold
      // a copy of an earlier block. A frame's first place is its own.
      if (!lane_base.exists(seq)) lane_base[seq] = ring - lane;
      else if (lane_base[seq] != ring - lane) lane_copies++;
    end
  endfunction

  // Writes taken by HBM but not answered before a reset are read back from it
  function automatic void lane_hbm_reset();
    foreach (lane_wr_q[i])
      for (int beat = 0; beat < 4; beat++) begin
        logic [DATA_W-1:0] word = u_hbm.peek(lane_wr_q[i].addr + lane_addr_t'(64 * beat));
        for (int j = 0; j < 8; j++) lane_keep(longint'(lane_wr_q[i].addr >> 3) + 8 * beat + j, word[64*j+:64]);
      end
    lane_aw_q.delete();
    lane_w_q.delete();
    lane_wr_q.delete();
    lane_w_beat = 0;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) lane_hbm_reset();
    else if (lane_watch) begin
      if (hbm_awvalid && hbm_awready) lane_aw_q.push_back(hbm_awaddr);
      if (hbm_wvalid && hbm_wready) begin
        lane_w_cur[lane_w_beat] = hbm_wdata;
        lane_w_beat++;
        if (hbm_wlast) begin
          lane_w_q.push_back(lane_w_cur);
          lane_w_beat = 0;
        end
      end
      while (lane_aw_q.size() > 0 && lane_w_q.size() > 0)
        lane_wr_q.push_back('{addr: lane_aw_q.pop_front(), data: lane_w_q.pop_front()});
      if (hbm_bvalid && hbm_bready) begin
        if (lane_wr_q.size() == 0) tb_error("lane watch: write response without a write");
        else lane_write_done(lane_wr_q.pop_front(), !hbm_bresp[1]);
      end
    end
  end

  // LANES
  function automatic logic [63:0] lane_value(gtm_frame f, int k);
    logic [63:0] value = '0;
    for (int i = 0; i < 8 && 8 * k + i < f.len(); i++) value[8*i+:8] = f.data[8*k+i];
    return value;
  endfunction

  function automatic bit lane_same(logic [63:0] a, logic [63:0] b, int bytes);
    for (int i = 0; i < bytes; i++) if (a[8*i+:8] != b[8*i+:8]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [63:0] lane_record_header(gtm_frame f);
    logic [63:0] head = '0;
    head[13:0]  = 14'(f.len());
    head[16:14] = 3'(lane_watch_class);
    head[63:48] = head[15:0] ^ head[31:16] ^ head[47:32] ^ 16'hA5C3;
    return head;
  endfunction

  function automatic bit lane_header_good(logic [63:0] head, int len);
    return head[63:48] == (head[15:0] ^ head[31:16] ^ head[47:32] ^ 16'hA5C3)
           && int'(head[16:14]) == lane_watch_class && int'(head[13:0]) == len;
  endfunction

  function automatic bit lane_ring_known(longint ring);
    return ring >= 0 && lane_addr_of.exists(int'(ring / RING_LANES));
  endfunction

  function automatic longint lane_key(longint ring);
    lane_addr_t addr = lane_addr_of[int'(ring / RING_LANES)];
    return longint'(addr >> 3) + ring % RING_LANES + 1;
  endfunction

  // A failed write carried this value at this ring lane
  function automatic bit lane_failed_with(longint ring, logic [63:0] value);
    if (!lane_failed_value.exists(ring)) return 1'b0;
    foreach (lane_failed_value[ring][i]) if (lane_failed_value[ring][i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // HBM held this value at this ring lane at some time
  function automatic bit lane_held(longint ring, logic [63:0] value, int bytes);
    longint            key = lane_key(ring);
    logic [DATA_W-1:0] blank;
    if (!lane_history.exists(key)) begin
      blank = u_hbm.fill(lane_addr_t'(key << 3) & ~lane_addr_t'(63));
      return lane_same(value, blank[64*(key%8)+:64], bytes);
    end
    foreach (lane_history[key][i]) if (lane_same(value, lane_history[key][i], bytes)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit lane_bad_block(int block);
    int first;
    int last;
    if (lane_block_failed.exists(block)) return 1'b1;
    if (!lane_block_failed.first(first) || !lane_block_failed.last(last)) return 1'b0;
    return first < block && last > block;
  endfunction

  // What the lanes of a frame hold, for the case lines, as pieces of lanes
  // that are own, older, untagged, or consecutive lanes of one frame
  function automatic string lane_describe(gtm_frame got, gtm_frame own);
    string       text = "";
    int          lanes = (got.len() + 7) / 8;
    int          from = 0;
    int          kind = -1;
    int unsigned piece_seq = 0;
    int          piece_lane = 0;
    int          prev_lane = 0;
    for (int k = 0; k <= lanes; k++) begin
      int          this_kind = -1;
      int unsigned run;
      int unsigned seq = 0;
      int          lane = 0;
      if (k < lanes) begin
        int          bytes = (got.len() - 8 * k < 8) ? got.len() - 8 * k : 8;
        logic [63:0] value = lane_value(got, k);
        if (own != null && k < (own.len() + 7) / 8 && lane_same(value, lane_value(own, k), bytes)) this_kind = 0;
        else if (bytes == 8 && lane_tag_decode(value, run, seq, lane))
          this_kind = (run != (lane_tag_run & 8'hFF)) ? 1 : 3;
        else this_kind = 2;
      end
      if (k > 0 && !(this_kind == kind && (kind != 3 || (seq == piece_seq && lane == prev_lane + 1)))) begin
        string label;
        case (kind)
          0: label = "own";
          1: label = "before the reset";
          2: label = "untagged";
          default: label = $sformatf("seq %0d lanes %0d-%0d", piece_seq, piece_lane, prev_lane);
        endcase
        text = {text, (text == "") ? "" : ", ", $sformatf("%0d-%0d %s", from, k - 1, label)};
        from = k;
        piece_seq = seq;
        piece_lane = lane;
      end
      if (k == 0) begin
        piece_seq = seq;
        piece_lane = lane;
      end
      kind = this_kind;
      prev_lane = lane;
    end
    return text;
  endfunction

  // JUDGING ONE FLAGGED FRAME AGAINST ONE FRAME
  // Returns the rule it breaks, or an empty string
  function automatic string lane_judge(gtm_frame got, int unsigned seq, output int kind);
    gtm_frame own = lane_frames[seq];
    int       len = own.len();
    int       lanes = (len + 7) / 8;
    int       n = got.len();
    int       got_lanes = (n + 7) / 8;
    longint   base;
    string    broken = "";
    kind = -1;
    if (!lane_base.exists(seq)) return "never written to HBM";
    base = lane_base[seq];

    // Length
    if (got_lanes == lanes && (n == len || n == 8 * lanes || (n == MAX_FRAME_BYTES && 8 * lanes > n)))
      kind = (n == len) ? 0 : 1;
    else if (got_lanes == lanes && n >= MIN_FRAME_BYTES && lane_ring_known(base - 1)
             && lane_failed_with(base - 1, lane_record_header(own))) begin
      logic [63:0] held[$];
      if (lane_history.exists(lane_key(base - 1))) held = lane_history[lane_key(base - 1)];
      foreach (held[i]) if (lane_header_good(held[i], n)) kind = 2;
      if (kind < 0) broken = "its length is no header that HBM held at its record header";
    end else if (n % 8 == 0 && got_lanes < lanes && (base + got_lanes) % RING_LANES == 0
             && (base + got_lanes) / RING_LANES > (base - 1) / RING_LANES
             && lane_bad_block(int'((base + got_lanes) / RING_LANES)))
      kind = 3;
    else if (got_lanes > lanes) broken = "longer than its own record";
    else if (got_lanes < lanes) broken = "shorter than its own record and not cut at a bad block";
    else broken = "a length of its lanes that no header gives";

    // Lanes
    for (int k = 0; k < got_lanes && k < lanes; k++) begin
      int          bytes = (n - 8 * k < 8) ? n - 8 * k : 8;
      logic [63:0] value = lane_value(got, k);
      logic [63:0] expected = lane_value(own, k);
      if (lane_same(value, expected, bytes)) continue;
      if (!lane_ring_known(base + k)) begin
        if (broken == "") broken = $sformatf("lane %0d lies past the ring written", k);
        continue;
      end
      if (!lane_failed_with(base + k, expected)) begin
        if (broken == "")
          broken = $sformatf("lane %0d differs at ring block %0d lane %0d, which no failed write carried", k,
                             (base + k) / RING_LANES, (base + k) % RING_LANES + 1);
      end else if (!lane_held(base + k, value, bytes)) begin
        if (broken == "")
          broken = $sformatf("lane %0d holds a value HBM never held at ring block %0d lane %0d", k,
                             (base + k) / RING_LANES, (base + k) % RING_LANES + 1);
      end
    end
    return broken;
  endfunction

  function automatic void lane_case(gtm_frame got, int unsigned seq, bit named, string broken);
    gtm_frame own = named ? lane_frames[seq] : null;
    lane_bad_frames++;
    tb_error($sformatf("lane watch: flagged frame of %0d bytes %s: %s", got.len(),
                       named ? $sformatf("of seq %0d (%0d bytes)", seq, own.len()) : "naming no frame", broken));
    if (lane_cases++ >= 40) return;
    if (named) lane_show("case", got, seq, broken);
    else
      $display("%s", $sformatf("lane watch case: flagged frame of %0d bytes at cycle %0d naming no frame: %s; lanes held: %s",
                               got.len(), now, broken, lane_describe(got, null)));
  endfunction

  function automatic void lane_show(string what, gtm_frame got, int unsigned seq, string verdict);
    gtm_frame own = lane_frames[seq];
    $display("%s", $sformatf({"lane watch %s: flagged frame of %0d bytes at cycle %0d for seq %0d of %0d bytes ",
                              "(record lanes %0d, header at ring block %0d lane %0d): %s; lanes held: %s"},
                             what, got.len(), now, seq, own.len(), (own.len() + 7) / 8 + 1,
                             lane_base.exists(seq) ? (lane_base[seq] - 1) / RING_LANES : -1,
                             lane_base.exists(seq) ? (lane_base[seq] - 1) % RING_LANES + 1 : -1, verdict,
                             lane_describe(got, own)));
  endfunction

  function automatic string lane_kind_name(int kind);
    case (kind)
      0: return "own length";
      1: return "rounded";
      2: return "stale header length";
      3: return "cut at a bad block";
      default: return "no rule";
    endcase
  endfunction

  // A flagged frame whose record header lies in a failed-write block that
  // still holds a good header of the class there, of another frame and
  // running past the block. A block whose last record runs past it is not
  // written again in the run, so HBM holds now what the refill read found.
  function automatic void lane_stale_note(int unsigned seq);
    gtm_frame    own = lane_frames[seq];
    longint      ring;
    int          block;
    int          lane;
    int          len;
    logic [63:0] held;
    if (!lane_base.exists(seq) || lane_base[seq] < 1) return;
    ring = lane_base[seq] - 1;
    block = int'(ring / RING_LANES);
    lane = int'(ring % RING_LANES) + 1;
    if (!lane_block_failed.exists(block) || !lane_addr_of.exists(block)) return;
    held = u_hbm.peek_lane(lane_addr_of[block], lane);
    len = int'(held[13:0]);
    if (held == lane_record_header(own) || !u_hbm.record_header_ok(held, lane_watch_class)) return;
    if (lane + (len + 7) / 8 <= RING_LANES) return;
    lane_stale_over++;
    if ((len + 7) / 8 != (own.len() + 7) / 8) lane_stale_over_other++;
  endfunction

  // FRAMES AT LOCAL TX
  function automatic bit lane_tagged(gtm_frame got);
    for (int k = LANE_TAG_FIRST; 8 * k + 8 <= got.len(); k++) begin
      int unsigned run;
      int unsigned seq;
      int          lane;
      if (lane_tag_decode(lane_value(got, k), run, seq, lane)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A flagged frame names the frame whose own lanes it holds most often
  function automatic bit lane_identify(gtm_frame got, output int unsigned seq);
    int          votes[int unsigned];
    int unsigned header_seq;
    int          dir;
    int          best = 0;
    for (int k = LANE_TAG_FIRST; 8 * k + 8 <= got.len(); k++) begin
      int unsigned run;
      int unsigned tag_seq;
      int          lane;
      if (lane_tag_decode(lane_value(got, k), run, tag_seq, lane) && run == (lane_tag_run & 8'hFF)
          && lane == k && lane_frames.exists(tag_seq))
        votes[tag_seq] = votes.exists(tag_seq) ? votes[tag_seq] + 1 : 1;
    end
    if (decode_data_frame(got, dir, header_seq) && lane_frames.exists(header_seq)) begin
      bit same = 1'b1;
      for (int k = 0; k < LANE_TAG_FIRST; k++)
        if (lane_value(got, k) != lane_value(lane_frames[header_seq], k)) same = 1'b0;
      if (same) votes[header_seq] = votes.exists(header_seq) ? votes[header_seq] + 1 : 1;
    end
    seq = 0;
    foreach (votes[s])
      if (votes[s] > best) begin
        best = votes[s];
        seq = s;
      end
    return best > 0;
  endfunction

  function automatic void lane_count_old(gtm_frame got, int unsigned seq);
    gtm_frame own = lane_frames[seq];
    for (int k = 0; k < (got.len() + 7) / 8 && k < (own.len() + 7) / 8; k++) begin
      int bytes = (got.len() - 8 * k < 8) ? got.len() - 8 * k : 8;
      if (!lane_same(lane_value(got, k), lane_value(own, k), bytes)) lane_old_lanes++;
    end
  endfunction

  function automatic void lane_count_kind(int kind);
    case (kind)
      0: lane_exact++;
      1: lane_rounded++;
      2: lane_stale_length++;
      3: lane_cut++;
      default: ;
    endcase
  endfunction

  // A frame that never arrived needs its record header in a bad block
  function automatic void lane_missing(int unsigned seq);
    int block;
    lane_lost++;
    if (!lane_base.exists(seq)) begin
      tb_error($sformatf("lane watch: frame seq %0d of %0d bytes never arrived and was never written to HBM", seq,
                         lane_frames[seq].len()));
      return;
    end
    block = int'((lane_base[seq] - 1) / RING_LANES);
    if (lane_block_failed.exists(block)) lane_lost_failed++;
    else if (lane_bad_block(block)) lane_lost_range++;
    else
      tb_error($sformatf("lane watch: frame seq %0d of %0d bytes never arrived, its record header at ring block %0d lane %0d, and no failed write at or around that block",
                         seq, lane_frames[seq].len(), block, (lane_base[seq] - 1) % RING_LANES + 1));
  endfunction

  // Flagged frames that named no frame are matched, in order, to the frames
  // that went missing before the next frame that arrived
  function automatic void lane_settle(int unsigned skipped[$]);
    bit matched[int];
    int next = 0;
    foreach (lane_unknown[u]) begin
      bit found = 1'b0;
      for (int i = next; i < skipped.size() && !found; i++) begin
        int kind;
        if (lane_judge(lane_unknown[u], skipped[i], kind) == "") begin
          found = 1'b1;
          matched[i] = 1'b1;
          next = i + 1;
          lane_resolved++;
          lane_count_kind(kind);
          lane_stale_note(skipped[i]);
          lane_count_old(lane_unknown[u], skipped[i]);
          lane_show("frame", lane_unknown[u], skipped[i], {lane_kind_name(kind), ", named by its place"});
        end
      end
      if (!found)
        lane_case(lane_unknown[u], 0, 1'b0,
                  $sformatf("it fits none of the %0d frames missing before the next frame", skipped.size()));
    end
    lane_unknown.delete();
    foreach (skipped[i]) if (!matched.exists(i)) lane_missing(skipped[i]);
  endfunction

  function automatic void lane_arrived(int unsigned seq);
    int unsigned skipped[$];
    int          at = -1;
    foreach (lane_pending[i]) if (lane_pending[i] == seq) begin
      at = i;
      break;
    end
    if (at < 0) begin
      tb_error($sformatf("lane watch: frame seq %0d arrived twice or out of order", seq));
      return;
    end
    for (int i = 0; i < at; i++) skipped.push_back(lane_pending.pop_front());
    void'(lane_pending.pop_front());
    lane_settle(skipped);
  endfunction

  function automatic void lane_frame_end(gtm_frame got, bit flagged);
    int unsigned seq;
    int          dir;
    int          kind;
    string       broken;
    if (is_mac_control(got)) return;
    // The model checks the bytes of a clean frame. One that names no frame
    // of the class but holds its lanes is shown here.
    if (!flagged) begin
      if (decode_data_frame(got, dir, seq) && dir == DIR_S2L && lane_frames.exists(seq)) begin
        lane_clean++;
        lane_arrived(seq);
      end else if (lane_tagged(got)) begin
        string head = "";
        for (int i = 0; i < 32 && i < got.len(); i++) head = {head, $sformatf("%02x", got.data[i])};
        lane_bad_frames++;
        tb_error($sformatf("lane watch: clean frame of %0d bytes names no frame of this run", got.len()));
        $display("%s", $sformatf("lane watch case: clean frame of %0d bytes at cycle %0d, first bytes %s; lanes held: %s",
                                 got.len(), now, head, lane_describe(got, null)));
      end
      return;
    end
    lane_flagged++;
    if (!lane_identify(got, seq)) begin
      lane_unknown.push_back(got);
      return;
    end
    lane_arrived(seq);
    broken = lane_judge(got, seq, kind);
    lane_count_kind(kind);
    lane_stale_note(seq);
    lane_count_old(got, seq);
    if (broken != "") lane_case(got, seq, 1'b1, broken);
    else lane_show("frame", got, seq, lane_kind_name(kind));
  endfunction

  gtm_frame lane_rx = new();

  always @(negedge clk) begin
    if (!rst_n) lane_rx.data.delete();
    else if (lane_watch && ltx_tvalid && ltx_tready) begin
      for (int b = 0; b < KEEP_W; b++) if (ltx_tkeep[b]) lane_rx.data.push_back(ltx_tdata[8*b+:8]);
      if (ltx_tlast) begin
        lane_frame_end(lane_rx, ltx_tuser);
        lane_rx = new();
      end
    end
  end
