  // DEEP PATH RECORD FAULTS

  localparam int FAULT_RING_CLASS = 4;
  localparam int FAULT_AFTER_READS = 20;
  localparam int FAULT_CHECK_BIT = 62;
  localparam int FAULT_LAST_LANE = 31;
  localparam int LANE31_FRAME_MAX = 240;
  localparam int RING_BLOCK_BYTES = 256;
  localparam int RING_BLOCK_LANES = 32;
  localparam int PAD_FRAME_BYTES = 61;
  localparam int PAD_FRAMES = 16;
  localparam int QUIET_CYCLES = 2000;

  typedef logic [HBM_ADDR_W-1:0] ring_addr_t;

  string deep_fault_test_names[$] = '{"deep_first_hdr_bad", "deep_first_hdr_other", "deep_first_hdr_lane31",
                                      "deep_err_hdr_lane31", "deep_pad_zero"};

  // Frame bytes and padding of the record whose header is at `lane` of
  // `block`. A record goes on at lane 1 of the next block of its segment.
  // Returns 0 when it would leave the segment, whose successor is not
  // followed here.
  function automatic bit ring_record(ring_addr_t block, int lane, int len, output gtm_frame frame,
                                     output byte unsigned pad[$]);
    int padded = (len + 7) / 8 * 8;
    frame = new();
    pad.delete();
    for (int k = 0; k < padded; k++) begin
      int          at = lane + 1 + k / 8;
      ring_addr_t  where = block;
      logic [63:0] word;
      while (at >= RING_BLOCK_LANES) begin
        at -= RING_BLOCK_LANES - 1;
        where += RING_BLOCK_BYTES;
        if (where % SEG_BYTES == 0) return 1'b0;
      end
      word = u_hbm.peek_lane(where, at);
      if (k < len) frame.data.push_back(word[8*(k%8)+:8]);
      else pad.push_back(word[8*(k%8)+:8]);
    end
    return 1'b1;
  endfunction

  function automatic bit ring_seq(ring_addr_t block, int lane, int len, output int unsigned seq);
    gtm_frame     frame;
    byte unsigned pad[$];
    int           dir;
    seq = 0;
    if (!ring_record(block, lane, len, frame, pad)) return 1'b0;
    return decode_data_frame(frame, dir, seq);
  endfunction

  function automatic void print_fault(string label);
    $display("%s: %0d reads of good class %0d blocks, %0d reads altered, block %h lane %0d, record header %h (%0d bytes)",
             label, u_hbm.fault_seen, FAULT_RING_CLASS, u_hbm.fault_hits, u_hbm.fault_addr, u_hbm.fault_lane,
             u_hbm.fault_header, int'(u_hbm.fault_header[13:0]));
  endfunction

  // The frames of the class that never left local TX must be one run in the
  // order of the class, starting with the frame whose header was damaged
  function automatic void check_lost_run(string label, int unsigned seqs[$], int unsigned target);
    int first = -1;
    int last = -1;
    int missing = 0;
    foreach (seqs[i]) begin
      if (deep_clean_seq.exists(seqs[i]) || deep_flagged_seq.exists(seqs[i])) continue;
      missing++;
      if (first < 0) first = i;
      last = i;
    end
    $display("%s: %0d of %0d frames of the class missing at local TX, from frame %0d to frame %0d of the class",
             label, missing, seqs.size(), first, last);
    if (missing == 0) begin
      tb_error("every frame of the class left local TX, the damaged one included");
      return;
    end
    if (last - first + 1 != missing)
      tb_error($sformatf("the %0d missing frames are not one run (frames %0d to %0d of the class)", missing, first,
                         last));
    if (seqs[first] != target)
      tb_error($sformatf("the missing run starts at frame seq %0d, the damaged record holds seq %0d", seqs[first],
                         target));
  endfunction

  task automatic check_hbm_quiet(string label);
    int unsigned reads = u_hbm.read_bursts;
    int unsigned writes = u_hbm.write_bursts;
    wait_cycles(QUIET_CYCLES);
    if (u_hbm.read_bursts != reads || u_hbm.write_bursts != writes || u_hbm.outstanding_reads != 0)
      tb_error($sformatf("%s: HBM port not quiet, %0d reads and %0d writes in %0d idle cycles, %0d reads outstanding",
                         label, u_hbm.read_bursts - reads, u_hbm.write_bursts - writes, QUIET_CYCLES,
                         u_hbm.outstanding_reads));
  endtask

  task automatic fill_ring(int frames, int tail_frames, int tail_bytes, ref int unsigned seqs[$]);
    u_local.send_pfc(8'(1 << FAULT_RING_CLASS), one_time(FAULT_RING_CLASS, 65535));
    wait_cycles(300);
    send_class(frames, 60, MAX_FRAME_BYTES, FAULT_RING_CLASS, seqs);
    // Records of one size that is no multiple of 31 lanes put a record start
    // at every lane of the block stream within 31 records, lane 31 included
    if (tail_frames > 0) send_class(tail_frames, tail_bytes, tail_bytes, FAULT_RING_CLASS, seqs);
    while (u_span.pending() > 0 && now < 100_000) wait_cycles(100);
    wait_cycles(2000);
    u_local.send_pfc(8'(1 << FAULT_RING_CLASS), one_time(FAULT_RING_CLASS, 0));
  endtask

  // A good block whose record header at its first lane fails: a check bit
  // flipped, or a well-formed header of another class
  task automatic test_deep_first_hdr(int kind, int first_lane);
    int unsigned seqs[$];
    int unsigned target;
    longint      lost;
    deep_setup();
    model.hbm_err_loose = 1'b1;
    u_hbm.aim_first_header(kind, FAULT_RING_CLASS, FAULT_AFTER_READS, first_lane, 64'(1) << FAULT_CHECK_BIT);
    fill_ring(180, (first_lane == FAULT_LAST_LANE) ? 31 : 0, 300, seqs);
    drain(150_000);
    print_fault(test_name);
    if (u_hbm.fault_hits == 0)
      tb_error($sformatf("no block of class %0d with a first lane of %0d was read after %0d reads", FAULT_RING_CLASS,
                         first_lane, FAULT_AFTER_READS));
    else if (!ring_seq(u_hbm.fault_addr, u_hbm.fault_lane, int'(u_hbm.fault_header[13:0]), target))
      tb_error("the record under the damaged header names no testbench frame");
    else check_lost_run(test_name, seqs, target);
    check_hbm_errors(test_name, 0, 0);
    read_class_counter(CNT_HBM_LOST_FRAMES, FAULT_RING_CLASS, lost);
    if (lost != 1) tb_error($sformatf("HBM_LOST_FRAMES[%0d] is %0d, expected 1", FAULT_RING_CLASS, lost));
    check_hbm_quiet(test_name);
    print_hbm(test_name);
    check_counters();
    check_idle();
  endtask

  // SLVERR on the last beat of a block whose lane 31 holds the record header
  // of a short frame, all of whose bytes lie in the next block
  task automatic test_deep_err_hdr_lane31();
    int unsigned seqs[$];
    int unsigned target;
    deep_setup();
    model.expect_hbm_err = 1'b1;
    u_hbm.aim_last_beat_error(FAULT_RING_CLASS, FAULT_AFTER_READS, LANE31_FRAME_MAX);
    fill_ring(250, 31, 200, seqs);
    drain(150_000);
    print_fault(test_name);
    if (u_hbm.fault_hits != 1)
      tb_error($sformatf("no block of class %0d with the header of a frame of %0d bytes or less in lane 31 was read after %0d reads",
                         FAULT_RING_CLASS, LANE31_FRAME_MAX, FAULT_AFTER_READS));
    else if (!ring_seq(u_hbm.fault_addr, FAULT_LAST_LANE, int'(u_hbm.fault_header[13:0]), target))
      tb_error("the record whose header is in lane 31 names no testbench frame");
    else begin
      $display("%s: frame seq %0d of %0d bytes has its header in lane 31, %0d frames flagged at local TX", test_name,
               target, int'(u_hbm.fault_header[13:0]), deep_flagged);
      if (deep_clean_seq.exists(target))
        tb_error($sformatf("frame seq %0d, with its record header in the block read with SLVERR, left local TX with tuser 0",
                           target));
      else if (!deep_flagged_seq.exists(target))
        tb_error($sformatf("frame seq %0d, with its record header in the block read with SLVERR, never left local TX",
                           target));
    end
    check_hbm_errors(test_name, 1, 0);
    check_hbm_quiet(test_name);
    print_hbm(test_name);
    check_counters();
    check_idle();
  endtask

  // Walks the ring of the class from its first record (block 0 of segment 0,
  // lane 1) and checks each record, its padding and the block headers
  task automatic check_ring_records(gtm_frame sent[int unsigned], int records, output int found_short);
    ring_addr_t  block = '0;
    int          lane = 1;
    int          block_no = 0;
    logic [30:0] starts[int];
    longint      last_seq = -1;
    found_short = 0;
    starts[0] = '0;
    for (int r = 0; r < records; r++) begin
      logic [63:0]  head = u_hbm.peek_lane(block, lane);
      int           len = int'(head[13:0]);
      gtm_frame     frame;
      byte unsigned pad[$];
      int           dir;
      int unsigned  seq;
      string        pad_text = "";
      if (!u_hbm.record_header_ok(head, FAULT_RING_CLASS) || head[47:17] != '0) begin
        tb_error($sformatf("record %0d at block %h lane %0d: header %h is not a good record header of class %0d", r,
                           block, lane, head, FAULT_RING_CLASS));
        return;
      end
      if (!ring_record(block, lane, len, frame, pad)) begin
        tb_error($sformatf("record %0d at block %h lane %0d runs past segment 0", r, block, lane));
        return;
      end
      if (!decode_data_frame(frame, dir, seq) || !sent.exists(seq)) begin
        tb_error($sformatf("record %0d at block %h lane %0d names no frame of the test", r, block, lane));
        return;
      end
      if (longint'(seq) <= last_seq)
        tb_error($sformatf("record %0d holds frame seq %0d after seq %0d", r, seq, last_seq));
      last_seq = longint'(seq);
      if (!same_bytes(frame, sent[seq]) || len != sent[seq].len())
        tb_error($sformatf("record %0d: bytes of frame seq %0d differ from the frame sent", r, seq));
      foreach (pad[i]) pad_text = {pad_text, $sformatf("%02x", pad[i])};
      foreach (pad[i])
        if (pad[i] != 8'h00) begin
          tb_error($sformatf("record %0d of frame seq %0d (%0d bytes) at block %h lane %0d: padding bytes %s, expected zero",
                             r, seq, len, block, lane, pad_text));
          break;
        end
      if (len == PAD_FRAME_BYTES) found_short++;
      starts[block_no][lane-1] = 1'b1;
      lane += 1 + (len + 7) / 8;
      while (lane >= RING_BLOCK_LANES) begin
        lane -= RING_BLOCK_LANES - 1;
        block += RING_BLOCK_BYTES;
        block_no++;
        starts[block_no] = '0;
      end
    end

    // Block headers of every block the records touch
    for (int n = 0; n <= block_no; n++) begin
      logic [63:0] head = u_hbm.peek_lane(ring_addr_t'(n * RING_BLOCK_BYTES), 0);
      logic [30:0] previous = (n == 0) ? '0 : starts[n-1];
      int          first = 0;
      if (n == block_no && lane == 1) break;
      for (int i = 30; i >= 0; i--) if (starts[n][i]) first = i + 1;
      if (!u_hbm.block_header_ok(head) || int'(head[2:0]) != FAULT_RING_CLASS || int'(head[10:3]) != n % 256
          || int'(head[15:11]) != first || head[46:16] != previous)
        tb_error($sformatf("block %0d header %h, expected class %0d, sequence %0d, first lane %0d, previous map %h",
                           n, head, FAULT_RING_CLASS, n % 256, first, previous));
    end
  endtask

  // Bytes past tkeep on the tlast beat of spilled frames never reach the
  // record padding
  task automatic test_deep_pad_zero();
    gtm_frame    sent[int unsigned];
    int          lengths[4] = '{67, 125, 1501, 3001};
    longint      spilled;
    int          found_short;
    deep_setup();
    u_span.u_src.null_byte = 8'hA5;
    u_local.send_pfc(8'(1 << FAULT_RING_CLASS), one_time(FAULT_RING_CLASS, 65535));
    wait_cycles(300);

    // 1,500-byte frames take the class past SPILL_CELLS, then the frames under test
    for (int i = 0; i < 30 + PAD_FRAMES + 4; i++) begin
      int       len = (i < 30) ? 1500 : ((i - 30) % 5 == 4) ? lengths[(i - 30) / 5] : PAD_FRAME_BYTES;
      gtm_frame f = new_frame(DIR_S2L, len, FAULT_RING_CLASS);
      sent[f.seq] = f;
      u_span.queue_frame(f);
    end
    while (u_span.pending() > 0 && now < 100_000) wait_cycles(100);
    wait_cycles(2000);
    u_local.send_pfc(8'(1 << FAULT_RING_CLASS), one_time(FAULT_RING_CLASS, 0));
    drain(100_000);

    read_class_counter(CNT_SPILL_FRAMES, FAULT_RING_CLASS, spilled);
    check_ring_records(sent, int'(spilled), found_short);
    $display("%s: %0d frames spilled, %0d records of %0d bytes found in the ring", test_name, spilled, found_short,
             PAD_FRAME_BYTES);
    if (found_short != PAD_FRAMES)
      tb_error($sformatf("%0d records of %0d-byte frames in the ring, expected %0d", found_short, PAD_FRAME_BYTES,
                         PAD_FRAMES));
    print_hbm(test_name);
    check_counters();
    check_idle();
  endtask

  initial begin
    wait (test_started);
    if (test_name inside {"deep_first_hdr_bad", "deep_first_hdr_other", "deep_first_hdr_lane31"}) begin
      test_deep_first_hdr((test_name == "deep_first_hdr_other") ? u_hbm.FAULT_FIRST_CLASS : u_hbm.FAULT_FIRST_FLIP,
                          (test_name == "deep_first_hdr_lane31") ? FAULT_LAST_LANE : 0);
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_err_hdr_lane31") begin
      test_deep_err_hdr_lane31();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_pad_zero") begin
      test_deep_pad_zero();
      report();
    end
  end
