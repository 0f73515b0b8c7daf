  // RECORD HEADERS IN BAD BLOCKS WHOSE RECORDS RUN INTO LATER BLOCKS

  localparam int STALE_HDR_LEAD_FRAMES = 8;
  localparam int STALE_HDR_LEAD_BYTES = 4096;   // eight frames fill the reset SPILL_CELLS of 512
  localparam int STALE_HDR_FIRST_FRAMES = 3;
  localparam int STALE_HDR_OLD_TAIL = 20;
  localparam int STALE_HDR_NEW_TAIL = 60;
  localparam int STALE_HDR_NEW_TAIL_MAX = 1500;
  localparam int STALE_HDR_EXACT_TAIL = 30;
  localparam int STALE_HDR_TEN_BLOCKS = 2467;   // a record of exactly 310 lanes, ten whole blocks
  localparam int STALE_HDR_TARGET_BLOCK = 10;
  localparam logic [1:0] STALE_HDR_SLVERR = 2'b10;
  localparam logic [1:0] STALE_HDR_DECERR = 2'b11;

  string stale_hdr_tests[$] = '{"deep_stale_hdr_longer", "deep_stale_hdr_longer_seed2", "deep_stale_hdr_shorter",
                                "deep_stale_hdr_shorter_seed2", "deep_slverr_hdr_exact"};

  initial foreach (stale_hdr_tests[i]) known_tests.push_back(stale_hdr_tests[i]);

  // Local TX data frames in order, with tuser as their error flag
  bit           stale_hdr_watch = 1'b0;
  byte unsigned stale_hdr_beats[$];
  gtm_frame     stale_hdr_out[$];

  always @(negedge clk) begin
    if (!rst_n) stale_hdr_beats.delete();
    else if (stale_hdr_watch && ltx_tvalid && ltx_tready) begin
      for (int b = 0; b < KEEP_W; b++) if (ltx_tkeep[b]) stale_hdr_beats.push_back(ltx_tdata[8*b+:8]);
      if (ltx_tlast) begin
        gtm_frame f;
        f = new();
        f.data = stale_hdr_beats;
        f.err = ltx_tuser;
        stale_hdr_beats.delete();
        if (!is_mac_control(f)) stale_hdr_out.push_back(f);
      end
    end
  end

  // HELPERS
  function automatic string stale_hdr_name(gtm_frame f);
    int          dir;
    int unsigned seq;
    string       flag = "";
    if (f.err) flag = " flagged";
    if (decode_data_frame(f, dir, seq)) return $sformatf("%0d bytes%s naming seq %0d", f.len(), flag, seq);
    return $sformatf("%0d bytes%s naming no frame", f.len(), flag);
  endfunction

  // Record start that follows a record of len bytes starting at block, lane
  function automatic void stale_hdr_next(int block, int lane, int len, output int next_block, output int next_lane);
    next_block = block;
    next_lane = lane + 1 + (len + 7) / 8;
    while (next_lane >= RING_BLOCK_LANES) begin
      next_lane -= RING_BLOCK_LANES - 1;
      next_block++;
    end
  endfunction

  function automatic ring_addr_t stale_hdr_block(int block);
    return ring_addr_t'(block * RING_BLOCK_BYTES);
  endfunction

  // Block header of ring block `block` of class cls in segment 0, with its first field
  function automatic bit stale_hdr_block_ok(int block, int cls, int first, logic [30:0] previous, bit check_previous);
    logic [63:0] head = u_hbm.peek_lane(stale_hdr_block(block), 0);
    if (!u_hbm.block_header_ok(head) || int'(head[2:0]) != cls || int'(head[10:3]) != block % 256
        || int'(head[15:11]) != first || (check_previous && head[46:16] != previous)) begin
      tb_error($sformatf("ring block %0d header %h, expected class %0d, sequence %0d, first lane %0d%s", block, head,
                         cls, block % 256, first, check_previous ? $sformatf(", previous map %h", previous) : ""));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit stale_hdr_record_ok(int block, int lane, int cls, gtm_frame frame);
    logic [63:0] head = u_hbm.peek_lane(stale_hdr_block(block), lane);
    int unsigned seq;
    if (!u_hbm.record_header_ok(head, cls) || int'(head[13:0]) != frame.len()) begin
      tb_error($sformatf("ring block %0d lane %0d: record header %h, expected class %0d and %0d bytes", block, lane,
                         head, cls, frame.len()));
      return 1'b0;
    end
    if (!ring_seq(stale_hdr_block(block), lane, frame.len(), seq) || seq != frame.seq) begin
      tb_error($sformatf("ring block %0d lane %0d: the record does not hold frame seq %0d", block, lane, frame.seq));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Pauses the class on local TX, sends the frames from span RX and waits
  // until every record has been written and committed
  task automatic stale_hdr_fill(int cls, int lengths[$], ref gtm_frame sent[$]);
    u_local.send_pfc(8'(1 << cls), one_time(cls, 65535));
    wait_cycles(300);
    foreach (lengths[i]) begin
      gtm_frame f = new_frame(DIR_S2L, lengths[i], cls);
      sent.push_back(f.copy());
      u_span.queue_frame(f);
    end
    while (u_span.pending() > 0) wait_cycles(100);
    wait_cycles(3000);
  endtask

  function automatic void stale_hdr_lengths(int first_len, int first_count, int tail_count, int tail_max,
                                            ref int lengths[$]);
    lengths.delete();
    for (int i = 0; i < STALE_HDR_LEAD_FRAMES; i++) lengths.push_back(STALE_HDR_LEAD_BYTES);
    for (int i = 0; i < first_count; i++) lengths.push_back(first_len);
    for (int i = 0; i < tail_count; i++) lengths.push_back($urandom_range(MIN_FRAME_BYTES, tail_max));
  endfunction

  // The frames at local TX against those sent: the frame at flag_index
  // leaves flagged with flag_len bytes, every other one once, in order and
  // clean
  function automatic void stale_hdr_compare(gtm_frame sent[$], int flag_index, int flag_len);
    int          flagged = 0;
    int          clean_before = -1;
    int          clean = 0;
    int          missing = 0;
    int unsigned first_missing = 0;
    int          order_errors = 0;
    int          next = 0;
    string       missing_text = "";
    bit          seen[int unsigned];
    gtm_frame    expected[$];
    foreach (sent[i]) if (i != flag_index) expected.push_back(sent[i]);

    foreach (stale_hdr_out[i]) begin
      gtm_frame    f = stale_hdr_out[i];
      int          dir;
      int unsigned seq;
      if (f.err) begin
        flagged++;
        $display("%s: flagged frame at local TX after %0d clean frames: %s", test_name, clean, stale_hdr_name(f));
        if (flagged == 1) clean_before = clean;
        if (f.len() != flag_len)
          tb_error($sformatf("flagged frame of %0d bytes at local TX, expected %0d (frame seq %0d of %0d bytes)",
                             f.len(), flag_len, sent[flag_index].seq, sent[flag_index].len()));
        continue;
      end
      if (!decode_data_frame(f, dir, seq)) begin
        tb_error($sformatf("clean frame of %0d bytes at local TX names no frame", f.len()));
        continue;
      end
      seen[seq] = 1'b1;
      while (next < expected.size() && expected[next].seq != seq) next++;
      if (next == expected.size()) order_errors++;
      else next++;
      clean++;
    end

    foreach (expected[i]) begin
      if (seen.exists(expected[i].seq)) continue;
      if (missing == 0) first_missing = expected[i].seq;
      missing++;
      if (missing <= 12) missing_text = {missing_text, $sformatf(" %0d (%0d bytes)", expected[i].seq, expected[i].len())};
    end
    $display("%s: %0d data frames at local TX, %0d clean and %0d flagged, %0d of %0d expected clean frames missing%s",
             test_name, stale_hdr_out.size(), clean, flagged, missing, expected.size(),
             (missing > 0) ? {":", missing_text} : "");
    if (flagged != 1)
      tb_error($sformatf("%0d flagged frames at local TX, expected one of %0d bytes", flagged, flag_len));
    else if (clean_before != flag_index)
      tb_error($sformatf("the flagged frame left after %0d clean frames, expected after %0d", clean_before,
                         flag_index));
    if (missing > 0)
      tb_error($sformatf("%0d good frames never left local TX clean, the first seq %0d", missing, first_missing));
    if (order_errors > 0) tb_error($sformatf("%0d clean frames left out of order or twice", order_errors));
  endfunction

  // Deep-path counters and interrupt causes after the run
  task automatic stale_hdr_counts(int cls, int wr_errors, int rd_errors, int spill_expected);
    longint err_frames;
    longint err_class;
    longint lost_runs;
    longint rd_count;
    longint wr_count;
    longint spilled;
    longint refilled;
    counter_total(CNT_HBM_ERR_FRAMES, err_frames);
    read_class_counter(CNT_HBM_ERR_FRAMES, cls, err_class);
    counter_total(CNT_HBM_LOST_FRAMES, lost_runs);
    read_counter(CNT_HBM_RD_RESP_ERR, rd_count);
    read_counter(CNT_HBM_WR_RESP_ERR, wr_count);
    read_class_counter(CNT_SPILL_FRAMES, cls, spilled);
    read_class_counter(CNT_REFILL_FRAMES, cls, refilled);
    $display("%s: HBM_ERR_FRAMES %0d (class %0d: %0d), HBM_LOST_FRAMES %0d, HBM_WR_RESP_ERR %0d, HBM_RD_RESP_ERR %0d, spilled %0d, refilled %0d; model: %0d frames missing, %0d flagged naming none of this run",
             test_name, err_frames, cls, err_class, lost_runs, wr_count, rd_count, spilled, refilled,
             model.hbm_gap_frames, model.hbm_err_undecoded);
    if (err_frames != 1 || err_class != 1)
      tb_error($sformatf("HBM_ERR_FRAMES is %0d (class %0d: %0d), expected 1", err_frames, cls, err_class));
    if (lost_runs != 0) tb_error($sformatf("HBM_LOST_FRAMES is %0d, expected 0", lost_runs));
    if (wr_count != longint'(wr_errors))
      tb_error($sformatf("HBM_WR_RESP_ERR is %0d, expected %0d", wr_count, wr_errors));
    if (rd_count != longint'(rd_errors))
      tb_error($sformatf("HBM_RD_RESP_ERR is %0d, expected %0d", rd_count, rd_errors));
    if (spilled != longint'(spill_expected))
      tb_error($sformatf("S2L_SPILL_FRAMES[%0d] is %0d, expected %0d", cls, spilled, spill_expected));
    if (refilled != spilled)
      tb_error($sformatf("%0d frames spilled and %0d refilled", spilled, refilled));
    expect_no_seg_drop();
    expect_irq(IRQ_HBM_WR_ERR, wr_errors > 0);
    expect_irq(IRQ_HBM_RD_ERR, 1'b1);
    expect_irq(IRQ_FRAMES_LOST, 1'b0);
    expect_irq(IRQ_SEG_DROP, 1'b0);
    if (irq !== 1'b1) tb_error("o_irq low with every cause enabled and hbm_rd_err set");
  endtask

  task automatic stale_hdr_idle();
    logic [31:0] value;
    for (int i = 0; i < 20; i++) begin
      reg_read(REG_SPILL_MODE, value);
      if (value[8:0] == 0) break;
      wait_cycles(100);
    end
    if (value[8:0] != 0) tb_error($sformatf("SPILL_MODE reads %03h after the drain", value[8:0]));
    check_hbm_quiet(test_name);
    print_hbm(test_name);
    check_counters();
    check_idle();
  endtask

  // A failed write of the class's block 0 over an old ring whose first
  // record header there, well formed and of the same class, has another
  // length than the new first record
  task automatic test_deep_stale_hdr(int cls, int old_len, int new_len, logic [1:0] resp);
    gtm_frame          old_sent[$];
    gtm_frame          sent[$];
    int                lengths[$];
    logic [DATA_W-1:0] old_block[4];
    int                reset_cycles = $urandom_range(16, 25);
    int                end_block;
    int                end_lane;
    int unsigned       bursts_at_reset;
    int                flag_len = (new_len + 7) / 8 * 8;
    longint            count;
    bit                kept = 1'b1;
    deep_setup();
    lane_watch_start(cls);
    u_hbm.set_latency(HBM_LATENCY_100NS, HBM_LATENCY_500NS);
    u_hbm.set_bresp_backpressure(20);
    $display("%s: class %0d, old first record %0d bytes, new %0d bytes, block 0 write answered %s, reset of %0d cycles",
             test_name, cls, old_len, new_len, (resp == STALE_HDR_DECERR) ? "DECERR" : "SLVERR", reset_cycles);

    // First run, every response OKAY
    stale_hdr_lengths(old_len, STALE_HDR_FIRST_FRAMES, STALE_HDR_OLD_TAIL, MAX_FRAME_BYTES, lengths);
    stale_hdr_fill(cls, lengths, old_sent);
    void'(stale_hdr_block_ok(0, cls, 1, '0, 1'b1));
    void'(stale_hdr_record_ok(0, 1, cls, old_sent[STALE_HDR_LEAD_FRAMES]));
    u_local.send_pfc(8'(1 << cls), one_time(cls, 0));
    drain(200_000);
    counter_total(CNT_HBM_ERR_FRAMES, count);
    if (count != 0) tb_error($sformatf("HBM_ERR_FRAMES is %0d after the first run", count));
    check_counters();
    for (int beat = 0; beat < 4; beat++) old_block[beat] = u_hbm.peek(stale_hdr_block(0) + ring_addr_t'(64 * beat));

    // Reset, HBM keeps its contents
    stale_reset(reset_cycles);
    bursts_at_reset = u_hbm.write_bursts;
    set_span_km(0);
    reg_write(REG_IRQ_ENABLE, 32'h3F);
    apb_sync();
    model.expect_hbm_err = 1'b1;
    model.hbm_err_loose = 1'b1;
    u_hbm.fail_next_write_at(stale_hdr_block(0), resp);
    stale_hdr_out.delete();
    stale_hdr_watch = 1'b1;

    // Second run over the old ring
    stale_hdr_lengths(new_len, STALE_HDR_FIRST_FRAMES, STALE_HDR_NEW_TAIL, STALE_HDR_NEW_TAIL_MAX, lengths);
    stale_hdr_fill(cls, lengths, sent);
    if (u_hbm.block_wr_hits != 1 || u_hbm.block_wr_burst != bursts_at_reset + 1)
      tb_error($sformatf("the write of block 0 failed %0d times, as write %0d after the reset, expected once as the first",
                         u_hbm.block_wr_hits, u_hbm.block_wr_burst - bursts_at_reset));
    for (int beat = 0; beat < 4; beat++)
      if (u_hbm.peek(stale_hdr_block(0) + ring_addr_t'(64 * beat)) !== old_block[beat]) kept = 1'b0;
    if (!kept) tb_error("block 0 no longer holds the first run's data");
    stale_hdr_next(0, 1, new_len, end_block, end_lane);
    void'(stale_hdr_block_ok(1, cls, 0, 31'h1, 1'b1));
    void'(stale_hdr_block_ok(end_block, cls, end_lane, '0, 1'b0));
    $display("%s: the new first record runs from block 0 lane 1 to block %0d, whose first field is lane %0d; the stale header at block 0 lane 1 names %0d bytes",
             test_name, end_block, end_lane, int'(u_hbm.peek_lane(stale_hdr_block(0), 1) & 64'h3FFF));
    u_local.send_pfc(8'(1 << cls), one_time(cls, 0));
    drain(300_000);
    stale_hdr_watch = 1'b0;

    // Expected outcome
    stale_hdr_compare(sent, STALE_HDR_LEAD_FRAMES, flag_len);
    foreach (stale_hdr_out[i])
      if (stale_hdr_out[i].err && stale_hdr_out[i].len() > 240) begin
        string verdict = "equal";
        for (int k = 240; k < stale_hdr_out[i].len() && k < new_len; k++)
          if (stale_hdr_out[i].data[k] != sent[STALE_HDR_LEAD_FRAMES].data[k]) verdict = "differ from";
        $display("%s: bytes 240 on of the flagged frame %s those of frame seq %0d", test_name, verdict,
                 sent[STALE_HDR_LEAD_FRAMES].seq);
      end
    stale_hdr_counts(cls, 1, 0, sent.size() - STALE_HDR_LEAD_FRAMES);
    lane_watch_final();
    stale_hdr_idle();
  endtask

  // A block read with SLVERR and intact data whose only record header starts
  // at lane 1 and runs to the first field of a later good block
  task automatic test_deep_slverr_hdr_exact(int cls, int target_len);
    gtm_frame sent[$];
    int       lengths[$];
    int       end_block;
    int       end_lane;
    int       target = STALE_HDR_LEAD_FRAMES + 1;
    deep_setup();
    lane_watch_start(cls);
    u_hbm.set_latency(HBM_LATENCY_100NS, HBM_LATENCY_500NS);
    u_hbm.set_bresp_backpressure(20);
    reg_write(REG_IRQ_ENABLE, 32'h3F);
    apb_sync();
    model.expect_hbm_err = 1'b1;
    stale_hdr_out.delete();
    stale_hdr_watch = 1'b1;

    stale_hdr_lengths(STALE_HDR_TEN_BLOCKS, 1, 0, 0, lengths);
    lengths.push_back(target_len);
    for (int i = 0; i < STALE_HDR_EXACT_TAIL; i++) lengths.push_back($urandom_range(MIN_FRAME_BYTES, STALE_HDR_NEW_TAIL_MAX));
    stale_hdr_fill(cls, lengths, sent);
    stale_hdr_next(STALE_HDR_TARGET_BLOCK, 1, target_len, end_block, end_lane);
    $display("%s: class %0d, frame seq %0d of %0d bytes from block %0d lane 1 to block %0d, whose first field is lane %0d",
             test_name, cls, sent[target].seq, target_len, STALE_HDR_TARGET_BLOCK, end_block, end_lane);
    void'(stale_hdr_record_ok(0, 1, cls, sent[STALE_HDR_LEAD_FRAMES]));
    void'(stale_hdr_block_ok(STALE_HDR_TARGET_BLOCK, cls, 1, '0, 1'b0));
    void'(stale_hdr_record_ok(STALE_HDR_TARGET_BLOCK, 1, cls, sent[target]));
    void'(stale_hdr_block_ok(end_block, cls, end_lane, '0, 1'b0));
    u_hbm.fail_reads_at(stale_hdr_block(STALE_HDR_TARGET_BLOCK), STALE_HDR_SLVERR);
    u_local.send_pfc(8'(1 << cls), one_time(cls, 0));
    drain(300_000);
    stale_hdr_watch = 1'b0;
    u_hbm.clear_block_faults();

    stale_hdr_compare(sent, target, target_len);
    if (u_hbm.block_rd_hits == 0) tb_error("block 10 was never read");
    stale_hdr_counts(cls, 0, u_hbm.block_rd_hits, sent.size() - STALE_HDR_LEAD_FRAMES);
    lane_watch_final();
    stale_hdr_idle();
  endtask

  initial begin
    bit         listed = 1'b0;
    logic [1:0] resp;
    wait (test_started);
    foreach (stale_hdr_tests[i]) if (stale_hdr_tests[i] == test_name) listed = 1'b1;
    if (listed) begin
      resp = ($urandom_range(1) == 0) ? STALE_HDR_SLVERR : STALE_HDR_DECERR;
      case (test_name)
        "deep_stale_hdr_longer": test_deep_stale_hdr(3, 7603, 2690, STALE_HDR_SLVERR);
        "deep_stale_hdr_shorter": test_deep_stale_hdr(3, 319, 7239, STALE_HDR_DECERR);
        "deep_stale_hdr_longer_seed2":
          test_deep_stale_hdr($urandom_range(NUM_CLASSES - 1), $urandom_range(4947, 9028), $urandom_range(561, 2833),
                              resp);
        "deep_stale_hdr_shorter_seed2":
          test_deep_stale_hdr($urandom_range(NUM_CLASSES - 1), $urandom_range(561, 2833), $urandom_range(4947, 9028),
                              resp);
        default: test_deep_slverr_hdr_exact(5, 2 * $urandom_range(500, 4605) + 1);
      endcase
      report();
    end
  end
