// Tests of record headers in bad blocks whose records run past their block, included in tb_spill.

  // FAILED WRITES BY BLOCK
  // Every address in fail_at fails its next write, which leaves memory as it
  // was. The error is requested at the falling edge once the address heads
  // the model's write queue, or is on AW with that queue empty, so no earlier
  // write can take it. The second case is needed because a write whose data
  // is already in is performed at the edge its AW is accepted. With
  // fail_decerr set, the model's SLVERR write responses are turned into
  // DECERR while they wait in its queue.
  bit                    fail_at[logic [HBM_ADDR_W-1:0]];
  bit                    fail_decerr = 1'b0;
  int                    decerr_seen = 0;
  logic [DATA_W-1:0]     old_copy[int];  // beats of the old ring, by block * 4 + beat

  always @(negedge clk) begin
    if (rst_n && u_hbm.wr_err_used == u_hbm.wr_err_req) begin
      if (u_hbm.aw_q.size() > 0) begin
        if (fail_at.exists(u_hbm.aw_q[0].addr)) begin
          u_hbm.inject_write_error(1);
          fail_at.delete(u_hbm.aw_q[0].addr);
        end
      end else if (awvalid && fail_at.exists(awaddr)) begin
        u_hbm.inject_write_error(1);
        fail_at.delete(awaddr);
      end
    end
    if (fail_decerr) begin
      foreach (u_hbm.b_q[i]) begin
        if (u_hbm.b_q[i].resp == 2'b10) begin
          u_hbm.b_q[i].resp = 2'b11;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && bvalid && bready && bresp == 2'b11) begin
      decerr_seen++;
    end
  end

  function automatic logic [63:0] hbm_lane(input int stream_lane);
    return u_hbm.peek(lane_addr(stream_lane))[(block_lane(stream_lane) % 8)*64+:64];
  endfunction

  function automatic string lane_name(input int stream_lane);
    return $sformatf("block %0d lane %0d", stream_lane / RECORD_LANES, block_lane(stream_lane));
  endfunction

  // Start of the ring record INDEX, which must be at STREAM_LANE
  task automatic expect_start(input int index, input int stream_lane);
    int start;
    start = frames[pack_ids[0][index]].rec_start;
    if (start != stream_lane) begin
      fail($sformatf("record %0d of the ring at %s, %s expected", index, lane_name(start),
                     lane_name(stream_lane)));
    end
  endtask

  // Block headers of the written blocks whose writes succeeded
  task automatic check_good_headers(input int failed[$]);
    int blocks;
    blocks = (pack_lanes[0] + RECORD_LANES - 1) / RECORD_LANES;
    for (int n = 0; n < blocks; n++) begin
      logic [63:0] want;
      logic [63:0] seen;
      bit skip;
      skip = 1'b0;
      foreach (failed[i]) begin
        skip |= (failed[i] == n);
      end
      if (skip) begin
        continue;
      end
      want = block_header(0, n, first_lane(start_map(0, n)), (n == 0) ? '0 : start_map(0, n - 1));
      seen = u_hbm.peek(block_addr(n))[63:0];
      if (seen != want) begin
        fail($sformatf("block %0d header %h, packing model gives %h", n, seen, want));
      end
    end
  endtask

  // OLD RING LEFT IN HBM
  // A first run packs OLD_LEN at lane 1 of block 0 and frames of 60 to 1,500
  // bytes after it, and drains its ring cleanly. The blocks in KEEP are
  // saved, and the unit alone is reset, so the next ring starts over them.
  task automatic run_old_ring(input int old_len, input int keep[$]);
    int reset_cycles;
    hold_tracked_ring();
    u_hbm.set_latency(40, 200);
    u_hbm.set_backpressure(20);
    push_frame(0, old_len);
    repeat (12) push_frame(0, random_len(60, 1500));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    if (hbm_lane(0) != record_header(0, old_len)) begin
      fail($sformatf("old ring's record header at block 0 lane 1 is %h, %h expected", hbm_lane(0),
                     record_header(0, old_len)));
    end
    foreach (keep[i]) begin
      for (int beat = 0; beat < HBM_BURST_BEATS; beat++) begin
        old_copy[keep[i] * HBM_BURST_BEATS + beat] =
            u_hbm.peek(block_addr(keep[i]) + HBM_ADDR_W'(beat * BEAT_BYTES));
      end
      if (keep[i] * RECORD_LANES >= pack_lanes[0]) begin
        fail($sformatf("the old ring does not reach block %0d", keep[i]));
      end
    end
    release_ring(0);
    wait_quiet(200_000);
    if (flagged_frames != 0 || lost_frames != 0 || ev_wr_err != 0 || ev_rd_err != 0) begin
      fail($sformatf("old ring: %0d flagged, %0d lost, %0d wr_err and %0d rd_err without an error injected",
                     flagged_frames, lost_frames, ev_wr_err, ev_rd_err));
    end

    reset_cycles = RESET_CYCLES + int'($urandom % 10);
    rst_n <= 1'b0;
    wait_cycles(reset_cycles);
    app_seen = u_pool.appended.size();
    pack_lanes[0] = 0;
    pack_ids[0].delete();
    bad_block.delete();
    bad_lane.delete();
    rst_n <= 1'b1;
    wait_cycles(4);
    $display("old ring of %0d records drained, reset for %0d cycles", next_id - 1, reset_cycles);
  endtask

  // NEW RING OVER THE OLD ONE
  // The writes of the blocks in FAILED fail and leave the old copies, which
  // the test checks before the ring is released.
  task automatic fill_new_ring(input int lens[$], input int tail, input int failed[$]);
    hold_ring(0);
    foreach (failed[i]) begin
      fail_at[block_addr(failed[i])] = 1'b1;
    end
    foreach (lens[i]) begin
      push_frame(0, lens[i]);
    end
    repeat (tail) push_frame(0, random_len(60, 1500));
    wait_sent();
    wait_for_flush();
    check_good_headers(failed);
    if (fail_at.size() != 0 || ev_wr_err != failed.size()) begin
      fail($sformatf("%0d failed writes still to come, %0d wr_err events for %0d blocks", fail_at.size(),
                     ev_wr_err, failed.size()));
    end
    foreach (failed[i]) begin
      for (int beat = 0; beat < HBM_BURST_BEATS; beat++) begin
        if (u_hbm.peek(block_addr(failed[i]) + HBM_ADDR_W'(beat * BEAT_BYTES))
            != old_copy[failed[i] * HBM_BURST_BEATS + beat]) begin
          fail($sformatf("block %0d beat %0d is not the old copy after its failed write", failed[i], beat));
        end
      end
      bad_block[failed[i]] = 1'b1;
    end
  endtask

  // The old lane at a new record start of a failed block must not pass as a header
  task automatic expect_no_header(input int stream_lane);
    if (record_header_ok(hbm_lane(stream_lane), 0)) begin
      fail($sformatf("old data at %s passes as a record header, not the case of this test",
                     lane_name(stream_lane)));
    end
  endtask

  // A frame that the case loses is taken off its class queue before the
  // release. The bench finds a lost frame only from a later clean one, and
  // here the next frame leaves flagged with old data in its first bytes.
  task automatic expect_lost(input int id);
    int c;
    c = frames[id].cls;
    for (int i = 0; i < class_q[c].size(); i++) begin
      if (class_q[c][i] == id) begin
        class_q[c].delete(i);
        break;
      end
    end
    frames[id].state = F_LOST;
    lost_frames++;
  endtask

  // STALE HEADER OVER THE FIRST RECORD
  // After the old ring and a reset, record A of NEW_LEN starts the new ring
  // at lane 1 of block 0 and ends in a later block, whose first field names
  // the next record. Only the write of block 0 fails, so block 0 keeps the
  // old ring's block header, which equals the new one, and the old record
  // header of OLD_LEN at lane 1. Block 0's starts come from block 1's map.
  // A leaves flagged with the header's length only when that length has
  // A's lanes, and otherwise with 8 x (lanes - 1) bytes, or 9,212 for 1,153
  // lanes. Every later frame leaves clean and none is lost. With RING_END, A
  // is the only record, and it ends where the read of its last block stops at
  // the committed pointer.
  task automatic test_stale_hdr(input int old_len, input int new_len, input bit decerr, input bit ring_end);
    int    lanes;
    int    want_len;
    int    id;
    string how;
    run_old_ring(old_len, '{0});
    fail_decerr = decerr;
    fill_new_ring('{new_len}, ring_end ? 0 : 60, '{0});
    lanes = record_lanes(new_len);
    id = pack_ids[0][0];
    expect_start(0, 0);
    if (ring_end) begin
      if (pack_ids[0].size() != 1) begin
        fail($sformatf("%0d records in the new ring, 1 expected", pack_ids[0].size()));
      end
    end else begin
      expect_start(1, lanes);
    end
    if (decerr && decerr_seen != 1) begin
      fail($sformatf("%0d DECERR write responses, 1 expected", decerr_seen));
    end

    if (record_lanes(old_len) == lanes) begin
      want_len = old_len;
    end else begin
      want_len = 8 * (lanes - 1);
      if (want_len > MAX_FRAME_BYTES) begin
        want_len = MAX_FRAME_BYTES;
      end
    end
    cut_len[id] = want_len;
    how = "its first field";
    if (ring_end) begin
      how = "the committed end";
    end
    $display("%s", $sformatf({"block 0 answered %s and holds the old %0d-byte header over a %0d-byte record",
                              " of %0d lanes ending at %s (%s), so %0d bytes flagged expected"},
                             decerr ? "DECERR" : "SLVERR", old_len, new_len, lanes, lane_name(lanes), how,
                             want_len));

    release_ring(0);
    wait_quiet(200_000);
    settle_losses();
    expect_error_outcome(1, 0, 0, 0);
    if (!frames[id].flagged) begin
      fail("record A left without the error flag");
    end
    if (!ring_end) begin
      expect_delivered_clean(1);
    end
    finish_test(100_000);
  endtask

  // NEXT START IN THE MAP OF A LATER BAD BLOCK
  // Records A and B of 2,690 bytes (338 lanes) start at lane 1 of block 0 and
  // lane 29 of block 10. The writes of blocks 0 and 10 fail over the old ring
  // of a 7,603-byte record, so both keep old block headers that pass, and
  // block 10's first field there says it holds no start. Its starts come from
  // block 11's map, so A ends at lane 29 of block 10. B's header lane holds
  // old data, and B runs to the first field of block 21. Both leave flagged
  // with 2,696 bytes.
  task automatic test_stale_hdr_next_bad();
    run_old_ring(7603, '{0, 10});
    fill_new_ring('{2690, 2690}, 60, '{0, 10});
    expect_start(0, 0);
    expect_start(1, 10 * RECORD_LANES + 28);
    expect_start(2, 21 * RECORD_LANES + 25);
    expect_no_header(10 * RECORD_LANES + 28);
    if (first_lane(start_map(0, 10)) != 29 || u_hbm.peek(block_addr(10))[15:11] != 5'd0) begin
      fail("block 10 does not hold an old header without a start over the new start at lane 29");
    end
    cut_len[pack_ids[0][0]] = 2696;
    cut_len[pack_ids[0][1]] = 2696;

    release_ring(0);
    wait_quiet(200_000);
    settle_losses();
    expect_error_outcome(2, 0, 0, 0);
    if (!frames[pack_ids[0][0]].flagged || !frames[pack_ids[0][1]].flagged) begin
      fail("record A or B left without the error flag");
    end
    expect_delivered_clean(2);
    finish_test(100_000);
  endtask

  // CUT AT A LATER BAD BLOCK WITH UNKNOWN STARTS
  // A (2,690 bytes) starts at lane 1 of block 0, B (100 bytes, 14 lanes) at
  // lane 29 of block 10 and C (2,690 bytes) at lane 12 of block 11. The
  // writes of blocks 0, 10 and 11 fail over the old ring. Block 10's starts
  // are unknown, because block 11 is a failed write, so A is cut at the first
  // lane of block 10 with the 310 lanes it has taken (2,472 bytes), never with
  // its header's length. The skip of A's last 28 lanes and B (42 lanes, 336
  // bytes) ends at C, a start from block 12's map. C's header lane holds old
  // data, and C leaves flagged with 2,696 bytes.
  task automatic test_stale_hdr_cut();
    run_old_ring(7603, '{0, 10, 11});
    fill_new_ring('{2690, 100, 2690}, 60, '{0, 10, 11});
    expect_start(0, 0);
    expect_start(1, 10 * RECORD_LANES + 28);
    expect_start(2, 11 * RECORD_LANES + 11);
    expect_start(3, 22 * RECORD_LANES + 8);
    expect_no_header(10 * RECORD_LANES + 28);
    expect_no_header(11 * RECORD_LANES + 11);
    cut_len[pack_ids[0][0]] = 8 * (10 * RECORD_LANES - 1);
    cut_len[pack_ids[0][2]] = 2696;
    cut_charge[0] = 8 * 28;
    expect_lost(pack_ids[0][1]);

    release_ring(0);
    wait_quiet(200_000);
    settle_losses();
    expect_error_outcome(2, 1, longint'(8 * 42), 0);
    if (!frames[pack_ids[0][0]].flagged || frames[pack_ids[0][1]].state != F_LOST
        || !frames[pack_ids[0][2]].flagged) begin
      fail("A and C not flagged, or B not lost");
    end
    expect_delivered_clean(3);
    finish_test(100_000);
  endtask

  // EXACT HEADER IN A BLOCK READ WITH SLVERR
  // Blocks 0 and 1 hold one 240-byte record each, and record A of LEN bytes
  // starts at lane 1 of block 2, which is read with SLVERR and intact data.
  // A's header ends exactly at the next known start, the first field of a
  // later good block, so A leaves flagged with its own length and nothing
  // else is touched.
  task automatic test_slverr_hdr_exact(input int len);
    int ar_before;
    int id;
    int next;
    hold_tracked_ring();
    u_hbm.set_latency(40, 200);
    u_hbm.set_backpressure(20);
    repeat (2) push_frame(0, 240);
    push_frame(0, len);
    repeat (20) push_frame(0, random_len(60, 1500));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    id = pack_ids[0][2];
    next = 2 * RECORD_LANES + record_lanes(len);
    expect_start(2, 2 * RECORD_LANES);
    expect_start(3, next);
    $display("%0d-byte record from block 2 lane 1 ends at %s", len, lane_name(next));

    ar_before = ar_count;
    release_ring(0);
    while (ar_count < ar_before + 2) begin
      @(posedge clk);
    end
    u_hbm.inject_read_error(1, 2'b10, 1'b0);
    wait_quiet(200_000);
    settle_losses();
    if (bad_block.size() != 1 || !bad_block.exists(2)) begin
      fail($sformatf("the read error did not fall on block 2 alone (%0d bad blocks)", bad_block.size()));
    end
    if (bad_lane[2 * LANES + 1] != record_header(0, len)) begin
      fail("the data of block 2 did not come back intact with the SLVERR");
    end
    expect_error_outcome(1, 0, 0, 1);
    if (!frames[id].flagged) begin
      fail("record A left without the error flag");
    end
    expect_delivered_clean(1);
    expect_delivered_clean(3);
    finish_test(100_000);
  endtask
