// Test bodies of the spill bench, included in tb_spill.

  // COMMON STEPS
  task automatic start();
    reset_dut(RESET_CYCLES);
    wait_cycles(4);
  endtask

  // Keep the class's frames in its ring: egress stopped and the class above its refill limit
  task automatic hold_ring(input int cls);
    u_pool.pause_class(cls, 1'b1);
    u_pool.add_backlog(cls, refill_limit(cls) + 16);
  endtask

  task automatic release_ring(input int cls);
    u_pool.pause_class(cls, 1'b0);
  endtask

  function automatic int random_len(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic push_random(input int count, input int classes, input int low, input int high);
    for (int i = 0; i < count; i++) begin
      push_frame(int'($urandom % classes), random_len(low, high));
    end
  endtask

  task automatic wait_sent(input int limit = 400_000);
    int waited;
    waited = 0;
    while (tx_q.size() > 0 || adm_busy) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("ingress frames not sent in time");
      end
    end
  endtask

  // The flush follows the last write of the class, so wait for the write channel to go quiet
  task automatic wait_for_flush();
    int quiet;
    int waited;
    quiet = 0;
    waited = 0;
    while (quiet < int'(cfg.flush_cycles) + 600) begin
      @(posedge clk);
      quiet = (awvalid || wvalid || u_hbm.b_q.size() != 0) ? 0 : quiet + 1;
      waited++;
      if (waited > 200_000) begin
        fail("ring writes did not settle");
      end
    end
  endtask

  function automatic real gbps(input longint bytes, input longint cycles);
    return (cycles == 0) ? 0.0 : real'(bytes) * 8.0 / (real'(cycles) * 2.5);
  endfunction

  // TESTS ON THE HBM PATH
  task automatic test_smoke();
    start();
    entry_mode[0] = 1;
    push_random(40, 1, 60, 1500);
    finish_test();
  endtask

  task automatic test_order_mixed();
    start();
    for (int c = 0; c < 4; c++) begin
      entry_mode[c] = 2;
    end
    rate_gbps = 100;
    u_pool.set_egress(45);
    push_random(400, 4, 60, 3000);
    for (int phase = 0; phase < 8 && tx_q.size() > 0; phase++) begin
      u_pool.pause_class(phase % 4, 1'b1);
      wait_cycles(2500);
      u_pool.pause_class(phase % 4, 1'b0);
    end
    u_pool.set_egress(100);
    finish_test();
  endtask

  task automatic test_full_bursts();
    int writes_start;
    int rewrites_start;
    int writes;
    int partial;
    real fraction;
    start();
    entry_mode[0] = 1;
    entry_mode[1] = 1;
    rate_gbps = 100;
    hold_ring(0);
    hold_ring(1);
    writes_start = write_bursts;
    rewrites_start = rewrites;
    push_random(600, 2, 60, 9212);
    wait_sent();
    writes = write_bursts - writes_start;
    partial = (rewrites - rewrites_start) + 2;
    fraction = (writes == 0) ? 0.0 : 1.0 - real'(partial) / real'(writes);
    $display("while spilling: %0d write bursts, at most %0d partly filled, %.2f%% full", writes, partial,
             100.0 * fraction);
    if (fraction < 0.95) begin
      fail($sformatf("%.2f%% of write bursts full while spilling, below 95%%", 100.0 * fraction));
    end
    release_ring(0);
    release_ring(1);
    finish_test();
  endtask

  task automatic test_refill_limit();
    int limit;
    start();
    cfg.refill_cells[0] <= CELL_CNT_W'(200);
    wait_cycles(1);
    limit = refill_limit(0);
    entry_mode[0] = 1;
    u_pool.pause_class(0, 1'b1);
    for (int i = 0; i < 80; i++) begin
      push_frame(0, 512);
    end
    wait_sent();
    wait_cycles(3000);
    $display("class 0 held %0d cells at most against a refill limit of %0d", max_class_cells[0], limit);
    if (max_class_cells[0] > limit + BLOCK_CELLS) begin
      fail($sformatf("class 0 reached %0d cells, refill limit %0d plus a block", max_class_cells[0], limit));
    end
    if (max_class_cells[0] < limit - BLOCK_CELLS - MAX_FRAME_CELLS) begin
      fail($sformatf("class 0 refill stopped at %0d cells, well below its limit %0d",
                     max_class_cells[0], limit));
    end
    if (class_q[0].size() == 0) begin
      fail("every frame reached pool B with egress stopped");
    end
    release_ring(0);
    finish_test();
  endtask

  task automatic test_refill_pool_rule();
    int reads_before;
    start();
    cfg.refill_cells[0] <= CELL_CNT_W'(1000);
    entry_mode[0] = 1;
    u_pool.pause_class(0, 1'b1);
    u_pool.add_backlog(0, 200);
    u_pool.force_avail(1'b1, 4);
    push_random(60, 1, 200, 1500);
    wait_sent();
    wait_cycles(16);
    reads_before = ar_count;
    wait_cycles(3000);
    if (ar_count != reads_before) begin
      fail($sformatf("%0d refill reads issued with i_pb_avail at 4 and the class past its guarantee",
                     ar_count - reads_before));
    end
    u_pool.force_avail(1'b0, 0);
    release_ring(0);
    finish_test();
  endtask

  // Class 0 starts spilling while class 1 holds all of pool B but about 100
  // cells. i_pb_avail is held at 4 at first, so its frames cannot drain
  // through and its ring takes data with no cells to claim. Its guarantee
  // then covers no cells, so once i_pb_avail is released pool B's free cells
  // never fall below the reservations, and class 0 still drains through the
  // pool rule. Class 1 is released at the end.
  task automatic test_guarantee_cap();
    int least;
    int least_free;
    start();
    entry_mode[0] = 1;
    u_pool.pause_class(1, 1'b1);
    u_pool.add_backlog(1, u_pool.free_cells() - 100);
    u_pool.force_avail(1'b1, 4);
    wait_cycles(8);
    least = POOL_CELLS;
    least_free = POOL_CELLS;
    push_random(60, 1, 200, 1500);
    while (tx_q.size() > 0 || adm_busy || class_q[0].size() > 0) begin
      @(posedge clk);
      if (u_pool.avail_forced && write_bursts >= 4) u_pool.force_avail(1'b0, 0);
      if (u_pool.free_cells() - int'(pb_resv) < least) least = u_pool.free_cells() - int'(pb_resv);
      if (u_pool.free_cells() < least_free) least_free = u_pool.free_cells();
      if (cycle > 300_000) fail("class 0 did not drain with pool B held by class 1");
    end
    $display("pool B with class 1 holding it: least free cells %0d, least free less reservations %0d, o_pb_resv %0d at most, %0d blocks read",
             least_free, least, max_pb_resv, u_hbm.read_bursts);
    if (u_hbm.read_bursts == 0) begin
      fail("class 0 never refilled from its ring");
    end
    if (least < 0) begin
      fail($sformatf("pool B free cells fell %0d below the reservations", -least));
    end
    release_ring(1);
    finish_test();
  endtask

  task automatic test_line_rate(input int low, input int high, input int count);
    longint in_start;
    longint out_start;
    longint cycle_start;
    longint in_bytes;
    longint out_bytes;
    longint phase_cycles;
    longint written_start;
    longint written;
    start();
    u_hbm.set_latency(200, 200);
    u_hbm.set_backpressure(20);
    for (int c = 0; c < 4; c++) begin
      entry_mode[c] = 1;
    end
    rate_gbps = 100;
    u_pool.pause_all(1'b1);
    push_random(count, 4, low, high);
    wait_cycles(20000);
    u_pool.pause_all(1'b0);
    in_start = sent_bytes();
    out_start = w1_bytes;
    cycle_start = cycle;
    written_start = u_hbm.bytes_written;
    wait_cycles(16000);
    phase_cycles = cycle - cycle_start;
    in_bytes = sent_bytes() - in_start;
    out_bytes = w1_bytes - out_start;
    written = u_hbm.bytes_written - written_start;
    $display("ingress %.1f Gb/s, refill %.1f Gb/s, HBM writes %.1f Gb/s over %0d cycles with 500 ns latency and 20%% backpressure, %0d room stalls",
             gbps(in_bytes, phase_cycles), gbps(out_bytes, phase_cycles), gbps(written, phase_cycles), phase_cycles,
             room_stalls);
    if (tx_q.size() == 0) begin
      fail("the offered load ended inside the measurement window");
    end
    if (written < in_bytes) begin
      fail("ingress bypassed the ring during the measurement window, so it measured no HBM path");
    end
    if (room_stalls != 0) begin
      fail($sformatf("ingress waited %0d cycles for o_room at line rate", room_stalls));
    end
    if (out_bytes <= in_bytes) begin
      fail($sformatf("refill %.1f Gb/s did not exceed ingress %.1f Gb/s with a backlog",
                     gbps(out_bytes, phase_cycles), gbps(in_bytes, phase_cycles)));
    end
    finish_test(400_000);
  endtask

  function automatic longint sent_bytes();
    longint total;
    total = 0;
    foreach (frames[id]) begin
      if (frames[id].spilled) begin
        total += longint'(frames[id].len);
      end
    end
    return total;
  endfunction

  task automatic test_jumbo_segment();
    start();
    entry_mode[0] = 1;
    track_packing = 1'b1;
    hold_ring(0);
    for (int i = 0; i < 9; i++) begin
      push_frame(0, MAX_FRAME_BYTES);
    end
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    if (seg_of_class[0].size() < 2) begin
      fail($sformatf("nine jumbo records written to %0d segment(s)", seg_of_class[0].size()));
    end
    release_ring(0);
    finish_test();
  endtask

  task automatic test_flush_rewrite();
    int writes;
    longint idle_start;
    start();
    entry_mode[0] = 1;
    track_packing = 1'b1;
    hold_ring(0);
    for (int i = 0; i < 3; i++) begin
      push_frame(0, 100);
    end
    wait_sent();
    idle_start = cycle;
    wait_for_flush();
    writes = write_bursts;
    if (writes == 0) begin
      fail($sformatf("no flush %0d cycles after the class went idle", cycle - idle_start));
    end
    for (int i = 0; i < 2; i++) begin
      push_frame(0, 100);
    end
    wait_sent();
    wait_for_flush();
    if (rewrites == 0) begin
      fail("the flushed block was not written again");
    end
    check_block_headers(0);
    release_ring(0);
    finish_test();
  endtask

  task automatic test_exit_in_flight();
    int limit;
    start();
    u_hbm.set_latency(200, 200);
    entry_mode[0] = 2;
    hold_ring(0);
    u_pool.pause_class(0, 1'b1);
    for (int i = 0; i < 30; i++) begin
      push_frame(0, 1000);
    end
    wait_sent();
    wait_for_flush();
    release_ring(0);
    limit = 0;
    while (spill_mode[0]) begin
      @(posedge clk);
      limit++;
      if (limit > 100_000) begin
        fail("class 0 never left spill mode");
      end
    end
    entry_mode[0] = 0;
    for (int i = 0; i < 6; i++) begin
      push_frame(0, 300);
    end
    finish_test();
  endtask

  task automatic test_drain_behind_write();
    start();
    entry_mode[0] = 1;
    u_hbm.set_latency(400, 400);
    hold_ring(0);
    push_frame(0, 240);
    wait_sent();
    wait_cycles(40);
    u_pool.pause_class(0, 1'b0);
    wait_cycles(260);
    push_frame(0, 60);
    push_frame(0, 60);
    finish_test();
  endtask

  // HAND-OVER
  // After a pause of egress the class leaves spill mode by a hand-over under
  // steady 60% load: its later frames go to pool B in a side run, the spill
  // unit requests the join once its older frames are written, and nothing is
  // written to HBM afterwards.
  task automatic start_handover_load(input int low, input int high, input int count);
    start();
    // One class refills 60% of line rate only with a refill target well above
    // the 152-cell floor, so the targets are the registers' reset values
    cfg.spill_cells[0] <= CELL_CNT_W'(512);
    cfg.refill_cells[0] <= CELL_CNT_W'(480);
    entry_mode[0] = 2;
    rate_gbps = 60;
    handover_en = 1'b1;
    u_pool.pause_class(0, 1'b1);
    push_random(count, 1, low, high);
    wait_cycles(3000);
    if (entries[0] == 0) fail("class 0 never entered spill mode during the egress pause");
    u_pool.pause_class(0, 1'b0);
  endtask

  // The class must be out of spill mode, with nothing written to HBM, while the load goes on
  task automatic check_handover_end();
    longint written_mid;
    wait_cycles(20000);
    written_mid = u_hbm.bytes_written;
    wait_cycles(8000);
    $display("class 0: %0d entries (%0d before a join), %0d hand-overs, %0d joins, %0d side-run frames, %0d bytes to HBM in the last 8000 cycles of load",
             entries[0], entries_before_join[0], handovers[0], u_pool.joins, u_pool.side_frames,
             u_hbm.bytes_written - written_mid);
    if (tx_q.size() == 0) fail("the offered load ended inside the measurement window");
    if (handovers[0] == 0 || u_pool.joins == 0) fail("class 0 never left spill mode by a hand-over");
    if (u_pool.joins != handovers[0] && u_pool.joins + 1 != handovers[0])
      fail($sformatf("%0d hand-overs but %0d joins", handovers[0], u_pool.joins));
    if (spill_mode[0]) fail("class 0 in spill mode at the end of 60% load");
    if (u_hbm.bytes_written != written_mid)
      fail($sformatf("%0d bytes written to HBM in the last 8000 cycles of 60%% load",
                     u_hbm.bytes_written - written_mid));
  endtask

  task automatic test_handover(input int low, input int high, input int count);
    start_handover_load(low, high, count);
    check_handover_end();
    finish_test();
  endtask

  // Egress stops in the cycle after each hand-over. Refill of the older frames
  // then halts at the refill target while the side run grows, so the class
  // reaches its spill threshold and spills again before the join. The newer
  // frames wait in the ring behind the epoch boundary until egress resumes.
  task automatic test_handover_reentry(input int rounds);
    int reached;
    int waited;
    int seen;
    int entries_seen;
    int joins_at_entry;
    int held;
    start_handover_load(60, 1500, 2000);
    reached = 0;
    held = 0;
    for (int round = 0; round < rounds; round++) begin
      seen = handovers[0];
      waited = 0;
      while (handovers[0] == seen) begin
        @(posedge clk);
        waited++;
        if (waited > 100_000) fail($sformatf("round %0d: no hand-over in 100000 cycles", round));
      end
      u_pool.pause_class(0, 1'b1);

      // re-entry before the join
      entries_seen = entries_before_join[0];
      waited = 0;
      while (entries_before_join[0] == entries_seen && u_pool.joins != handovers[0] && waited < 20_000) begin
        @(posedge clk);
        waited++;
      end
      if (entries_before_join[0] != entries_seen) begin
        reached++;
        joins_at_entry = u_pool.joins;
        wait_cycles(1500);
        if (u_pool.joins == joins_at_entry) held++;
      end

      // a missed round still leaves the class spilling for the next one
      waited = 0;
      while (!spill_mode[0]) begin
        @(posedge clk);
        waited++;
        if (waited > 20_000) fail($sformatf("round %0d: class 0 did not spill again with egress paused",
                                            round));
      end
      u_pool.pause_class(0, 1'b0);

      // the join follows the older frames
      waited = 0;
      while (u_pool.joins != handovers[0]) begin
        @(posedge clk);
        waited++;
        if (waited > 100_000) fail($sformatf("round %0d: no join in 100000 cycles after egress resumed",
                                             round));
      end
      if (tx_q.size() < 800) push_random(1200, 1, 60, 1500);
    end
    $display("class 0: re-entry before the join in %0d of %0d rounds, join after egress resumed in %0d, %0d frames spilled before a join",
             reached, rounds, held, spilled_before_join[0]);
    if (reached != rounds) fail($sformatf("re-entry before the join reached in %0d of %0d rounds",
                                          reached, rounds));
    if (spilled_before_join[0] < reached) fail("a re-entry spilled no frame before its join");
    if (held == 0) fail("no round kept newer frames behind the epoch boundary until egress resumed");
    check_handover_end();
    finish_test();
  endtask

  task automatic test_seg_exhaust();
    start();
    cfg.seg_count <= SEG_CNT_W'(2);
    allow_loss = 1'b1;
    entry_mode[0] = 1;
    entry_mode[1] = 1;
    hold_ring(0);
    hold_ring(1);
    push_random(200, 2, 1000, 1000);
    wait_sent();
    wait_for_flush();
    if (ev_seg_drop == 0) begin
      fail("no seg_drop with two segments and 200 KB spilled");
    end
    release_ring(0);
    release_ring(1);
    wait_quiet(200_000);
    settle_losses();
    if (lost_frames != ev_seg_drop) begin
      fail($sformatf("%0d frames lost for %0d seg_drop events", lost_frames, ev_seg_drop));
    end
    finish_test();
  endtask

  // Class 0 fills its first segment to the last lane of block 255, and its
  // next record takes a segment a while later. Class 1 holds segment 0, so
  // the successor link of class 0 must come from segment 1.
  task automatic test_seg_exact_fit();
    start();
    entry_mode[0] = 1;
    entry_mode[1] = 1;
    hold_ring(0);
    hold_ring(1);
    push_frame(1, 1000);
    wait_sent();
    wait_cycles(200);

    // 6 x 1,153 + 1,018 = 7,936 record lanes
    for (int i = 0; i < 6; i++) begin
      push_frame(0, MAX_FRAME_BYTES);
    end
    push_frame(0, 8136);
    wait_sent();
    wait_cycles(2000);
    if (seg_of_class[0].size() != 1) begin
      fail($sformatf("7,936 record lanes of class 0 written to %0d segments", seg_of_class[0].size()));
    end

    push_frame(0, 1000);
    push_frame(0, 1000);
    push_frame(1, 1000);
    wait_sent();
    wait_for_flush();
    release_ring(0);
    release_ring(1);
    finish_test();
  endtask

  // ERROR TESTS
  task automatic expect_error_outcome(input int flagged, input int lost, input longint lost_bytes,
                                      input int rd_errors);
    if (ev_rd_err != rd_errors) begin
      fail($sformatf("%0d rd_err events, %0d expected", ev_rd_err, rd_errors));
    end
    if (flagged_frames != flagged) begin
      fail($sformatf("%0d frames flagged, %0d expected", flagged_frames, flagged));
    end
    if (lost_frames != lost || ev_lost != (lost > 0 ? 1 : 0) || ev_lost_bytes != lost_bytes) begin
      fail($sformatf("%0d frames lost with %0d lost events of %0d bytes, expected %0d frames in one run of %0d bytes",
                     lost_frames, ev_lost, ev_lost_bytes, lost, lost_bytes));
    end
    if (drop_charge[0] != lost_bytes) begin
      fail($sformatf("drop returns of %0d bytes, %0d expected", drop_charge[0], lost_bytes));
    end
  endtask

  function automatic int frames_touching_bad_blocks(input int cls);
    int n;
    n = 0;
    foreach (pack_ids[cls][i]) begin
      n += touches_bad_block(pack_ids[cls][i]) ? 1 : 0;
    end
    return n;
  endfunction

  // One class held in its ring, flushed, with its block headers checked
  task automatic fill_held_ring(input int count, input int low, input int high);
    start();
    entry_mode[0] = 1;
    allow_flag = 1'b1;
    allow_loss = 1'b1;
    track_packing = 1'b1;
    hold_ring(0);
    push_random(count, 1, low, high);
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
  endtask

  task automatic test_rd_slverr_intact();
    fill_held_ring(12, MAX_FRAME_BYTES, MAX_FRAME_BYTES);
    u_hbm.inject_read_error(1, 2'b10, 1'b0);
    release_ring(0);
    wait_quiet(200_000);
    settle_losses();
    expect_error_outcome(frames_touching_bad_blocks(0), 0, 0, 1);
    finish_test();
  endtask

  // Records whose headers lie in the garbage block are delimited by the next block's map
  task automatic test_rd_slverr_garbage();
    fill_held_ring(150, 60, 200);
    u_hbm.inject_read_error(1, 2'b10, 1'b1);
    release_ring(0);
    wait_quiet(200_000);
    settle_losses();
    $display("bad blocks %0d, frames with a byte in them %0d", bad_block.size(), frames_touching_bad_blocks(0));
    expect_error_outcome(frames_touching_bad_blocks(0), 0, 0, 1);
    finish_test();
  endtask

  // Garbage in the class's newest block, whose starts the packer still holds
  task automatic test_rd_slverr_newest();
    fill_held_ring(0, 60, 60);
    push_frame(0, 100);
    push_frame(0, 100);
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    u_hbm.inject_read_error(1, 2'b10, 1'b1);
    release_ring(0);
    wait_quiet(50_000);
    settle_losses();
    expect_error_outcome(2, 0, 0, 1);
    finish_test(50_000);
  endtask

  // Read errors on the last block read before an epoch boundary. The class
  // hands over and spills again while its older frames are held in the ring,
  // so the join waits for them and the records past the boundary can be read
  // only after it. The older records whose headers lie in the bad block are
  // delimited by the starts the packer keeps for it. Records are 10 lanes.
  // After 40 older records the boundary is lane 29 of block 12, which is read
  // twice, to the boundary and after the join from it, both times with
  // garbage. After 31 the boundary is lane 1 of block 10, so the kept starts
  // are those of block 9.
  task automatic test_rd_err_boundary(input int old_frames, input int bad_reads);
    int len;
    int boundary;
    int kept_block;
    len = 69;
    start();
    entry_mode[0] = 1;
    allow_flag = 1'b1;
    allow_loss = 1'b1;
    track_packing = 1'b1;
    hold_ring(0);
    repeat (old_frames) push_frame(0, len);
    wait_sent();

    // hand-over at the next SOF, then spill again in the new epoch
    entry_mode[0] = 0;
    handover_en = 1'b1;
    push_frame(0, len);
    wait_sent();
    handover_en = 1'b0;
    if (handovers[0] != 1 || spill_mode[0]) begin
      fail($sformatf("%0d hand-overs of class 0, spill mode %b", handovers[0], spill_mode[0]));
    end
    entry_mode[0] = 1;
    repeat (12) push_frame(0, len);
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    if (entries[0] != 2 || pack_ids[0].size() != old_frames + 12) begin
      fail($sformatf("%0d entries and %0d packed frames, 2 and %0d expected", entries[0], pack_ids[0].size(),
                     old_frames + 12));
    end

    boundary = frames[pack_ids[0][old_frames]].rec_start;
    kept_block = boundary / RECORD_LANES;
    if (boundary % RECORD_LANES == 0) begin
      kept_block--;
    end
    $display("epoch boundary at block %0d lane %0d, kept starts of block %0d", boundary / RECORD_LANES,
             boundary % RECORD_LANES + 1, kept_block);
    if ((boundary % RECORD_LANES == 0) != (bad_reads == 1)) begin
      fail("the boundary is not where this case puts it");
    end

    // reads go in block order from the release, one a block up to the boundary
    release_ring(0);
    while (ar_count < kept_block) begin
      @(posedge clk);
    end
    u_hbm.inject_read_error(bad_reads, 2'b10, 1'b1);
    while (ev_rd_err == 0) begin
      @(posedge clk);
    end
    if (u_pool.joins != 0 || !bad_block.exists(kept_block)) begin
      fail($sformatf("first read error after %0d joins, block %0d bad %b", u_pool.joins, kept_block,
                     bad_block.exists(kept_block)));
    end
    wait_quiet(100_000);
    settle_losses();
    if (u_pool.joins != 1) begin
      fail($sformatf("%0d joins, 1 expected", u_pool.joins));
    end
    $display("bad blocks %0d, frames with a byte in them %0d", bad_block.size(), frames_touching_bad_blocks(0));
    expect_error_outcome(frames_touching_bad_blocks(0), 0, 0, bad_reads);
    finish_test(50_000);
  endtask

  // A record header that fails in a good newest block: the skip ends at the committed
  // pointer and returns the charge of the skipped lanes
  task automatic test_skip_at_ring_end();
    logic [HBM_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]     beat;
    int                    lane;
    fill_held_ring(0, 60, 60);
    push_frame(0, 100);
    push_frame(0, 100);
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    lane = frames[pack_ids[0][1]].rec_start + 1;
    addr = cfg.hbm_base + HBM_ADDR_W'((lane / 8) * BEAT_BYTES);
    beat = u_hbm.peek(addr);
    if (beat[(lane % 8)*64+:64] != record_header(0, 100)) begin
      fail($sformatf("record header at lane %0d is %h, %h expected", lane, beat[(lane % 8)*64+:64],
                     record_header(0, 100)));
    end
    beat[(lane % 8)*64+48] = ~beat[(lane % 8)*64+48];
    u_hbm.preload(addr, beat);
    release_ring(0);
    wait_quiet(50_000);
    settle_losses();
    if (frames[pack_ids[0][0]].state != F_APPENDED || frames[pack_ids[0][0]].flagged) begin
      fail("the record ahead of the failed header was not delivered clean");
    end
    expect_error_outcome(0, 1, 8 * record_lanes(100), 0);
    finish_test(50_000);
  endtask

  task automatic test_wr_err_stale();
    start();
    cfg.seg_count <= SEG_CNT_W'(4);
    entry_mode[0] = 1;
    allow_flag = 1'b1;
    allow_loss = 1'b1;
    rate_gbps = 100;
    for (int lap = 0; lap < 4; lap++) begin
      hold_ring(0);
      if (lap == 3) begin
        u_hbm.inject_write_error(1);
      end
      push_random(300, 1, 60, 500);
      wait_sent();
      release_ring(0);
      wait_quiet(200_000);
    end
    settle_losses();
    if (ev_wr_err != 1) begin
      fail($sformatf("%0d wr_err events for one failed write", ev_wr_err));
    end
    if (flagged_frames + lost_frames == 0) begin
      fail("a failed write over a stale block left every frame clean");
    end
    finish_test();
  endtask

  task automatic test_wr_err_list_full();
    start();
    entry_mode[0] = 1;
    allow_flag = 1'b1;
    allow_loss = 1'b1;
    hold_ring(0);
    u_hbm.inject_write_error(4);
    for (int i = 0; i < 6; i++) begin
      push_frame(0, MAX_FRAME_BYTES);
    end
    wait_sent();
    wait_for_flush();
    release_ring(0);
    finish_test(100_000);
  endtask

  // RESET AND POWER
  task automatic test_reset_mid();
    int waited;
    int writes_before;
    start();
    for (int c = 0; c < 3; c++) begin
      entry_mode[c] = 1;
    end
    rate_gbps = 100;
    u_hbm.set_backpressure(20);
    u_pool.pause_all(1'b1);
    push_random(300, 3, 60, 4000);
    wait_cycles(5000);
    u_pool.pause_all(1'b0);
    waited = 0;
    while (tags_busy == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) begin
        fail("no refill read outstanding to reset under");
      end
    end
    wait_cycles(int'($urandom % 50));
    $display("reset at cycle %0d with %0d reads outstanding and %0d frames undelivered", cycle, tags_busy,
             frames_open());
    rst_n <= 1'b0;
    wait_cycles(RESET_CYCLES);
    foreach (frames[id]) begin
      if (frames[id].state == F_SENT) begin
        frames[id].state = F_RESET;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_q[c].delete();
    end
    app_seen = u_pool.appended.size();
    rst_n <= 1'b1;
    waited = 0;
    @(posedge clk);
    while (!room) begin
      @(posedge clk);
      waited++;
      if (waited > 4) begin
        fail("o_room low four cycles after reset");
      end
    end

    // the rings restart over blocks that still hold the old run's records
    writes_before = write_bursts;
    u_pool.pause_all(1'b1);
    push_random(200, 3, 60, 4000);
    wait_cycles(5000);
    u_pool.pause_all(1'b0);
    if (write_bursts == writes_before) begin
      fail("no ring write after the reset");
    end
    finish_test();
  endtask

  task automatic test_power_idle();
    longint on_start;
    longint run_start;
    real duty;
    int waited;
    start();
    rate_gbps = 60;
    on_start = clk_en_cycles;
    run_start = run_cycles;
    push_random(400, 4, 60, 1500);
    wait_sent();
    wait_cycles(100);
    duty = real'(clk_en_cycles - on_start) / real'(run_cycles - run_start);
    $display("o_clk_en high in %.3f%% of %0d cycles at 60%% load without spilling", 100.0 * duty,
             run_cycles - run_start);
    if (duty >= 0.01) begin
      fail($sformatf("o_clk_en high in %.3f%% of cycles without spilling", 100.0 * duty));
    end
    entry_mode[0] = 1;
    push_random(20, 1, 60, 1500);
    wait_quiet(100_000);
    entry_mode[0] = 0;
    waited = 0;
    while (clk_en) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        fail("o_clk_en still high 2000 cycles after the ring drained");
      end
    end
    repeat (500) begin
      @(posedge clk);
      if (clk_en) begin
        fail("o_clk_en rose while idle");
      end
    end
    rst_n <= 1'b0;
    wait_cycles(RESET_CYCLES);
    rst_n <= 1'b1;
    wait_cycles(4);
    finish_test();
  endtask

  task automatic test_random();
    start();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      entry_mode[c] = ($urandom % 2 == 0) ? 1 : 2;
    end
    rate_gbps = 100;
    gap_percent = 10;
    u_hbm.set_latency(40, 200);
    u_hbm.set_backpressure(20);
    u_pool.set_ready(70);
    u_pool.set_egress(60);
    push_random(500, NUM_CLASSES, 60, 9212);
    while (tx_q.size() > 0) begin
      u_pool.pause_class(int'($urandom % NUM_CLASSES), 1'b1);
      wait_cycles(1500);
      u_pool.pause_all(1'b0);
      wait_cycles(500);
    end
    u_pool.set_egress(100);
    finish_test(400_000);
  endtask

  // HBM SLAVE SELF-CHECK
  task automatic test_bfm_selfcheck();
    start();
    bfm_check();
    pass();
  endtask
