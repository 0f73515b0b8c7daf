// Unpacker tests of record headers in bad blocks whose fit a later burst decides, included in tb_spill.

  // READ ERRORS ON CHOSEN BLOCKS
  // The first read of each listed block returns its data intact and SLVERR on
  // its last beat. The response is changed once the third beat is on the bus.
  bit intact_err_block[int];

  always @(negedge clk) begin
    if (rst_n && u_hbm.r_active && u_hbm.r_beat == 2 && u_hbm.o_rvalid) begin
      int block;
      block = int'((u_hbm.r_cur.addr - cfg.hbm_base) >> 8);
      if (intact_err_block.exists(block)) begin
        u_hbm.r_cur.resp = 2'b10;
        intact_err_block.delete(block);
      end
    end
  end

  // RING LAYOUT
  // Class 0 is held in its ring with the packing model on. Frames of 240
  // bytes take one block each, so the blocks before the case hold one record
  // apiece.
  task automatic push_blocks(input int blocks);
    repeat (blocks) push_frame(0, 240);
  endtask

  task automatic expect_start_at(input int index, input int block, input int lane);
    int start;
    start = frames[pack_ids[0][index]].rec_start;
    if (start / RECORD_LANES != block || block_lane(start) != lane) begin
      fail($sformatf("record %0d of the ring at block %0d lane %0d, block %0d lane %0d expected", index,
                     start / RECORD_LANES, block_lane(start), block, lane));
    end
  endtask

  task automatic release_with_errors(input int blocks[$]);
    foreach (blocks[i]) begin
      intact_err_block[blocks[i]] = 1'b1;
    end
    release_ring(0);
  endtask

  task automatic expect_errors_taken(input int blocks[$]);
    if (intact_err_block.size() != 0 || bad_block.size() != blocks.size()) begin
      fail($sformatf("%0d chosen read errors not returned, %0d bad blocks for %0d chosen",
                     intact_err_block.size(), bad_block.size(), blocks.size()));
    end
    foreach (blocks[i]) begin
      if (!bad_block.exists(blocks[i])) begin
        fail($sformatf("block %0d was not read with an error", blocks[i]));
      end
    end
  endtask

  // Bytes with which a record of the ring was appended, from the pool's
  // appends of class 0, which follow the class's delivered frames in order
  function automatic int delivered_len(input int index);
    int id;
    int k;
    id = pack_ids[0][index];
    k = 0;
    foreach (frames[f]) begin
      if (frames[f].cls == 0 && frames[f].state == F_APPENDED) begin
        while (k < u_pool.appended.size() && u_pool.appended[k].cls != 0) begin
          k++;
        end
        if (k >= u_pool.appended.size()) begin
          return -1;
        end
        if (f == id) begin
          return u_pool.appended[k].len;
        end
        k++;
      end
    end
    return -1;
  endfunction

  task automatic expect_flagged_len(input int index, input int len);
    int id;
    id = pack_ids[0][index];
    if (frames[id].state != F_APPENDED || !frames[id].flagged) begin
      fail($sformatf("record %0d of the ring (frame %0d) not delivered flagged", index, id));
    end
    if (delivered_len(index) != len) begin
      fail($sformatf("record %0d of the ring (frame %0d, sent with %0d bytes) delivered with %0d bytes, %0d expected",
                     index, id, frames[id].len, delivered_len(index), len));
    end
  endtask

  task automatic expect_clean_from(input int index);
    for (int i = index; i < pack_ids[0].size(); i++) begin
      expect_delivered_clean(i);
    end
  endtask

  // Replaces a record header lane of the ring in HBM
  task automatic poke_lane(input int block, input int lane, input logic [63:0] value);
    logic [HBM_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]     beat;
    addr = block_addr(block) + HBM_ADDR_W'((lane / 8) * BEAT_BYTES);
    beat = u_hbm.peek(addr);
    beat[(lane%8)*64+:64] = value;
    u_hbm.preload(addr, beat);
  endtask

  // The unit's clock enable falls once the ring is caught up and nothing is live
  task automatic expect_caught_up(input int limit);
    int waited;
    waited = 0;
    while (clk_en) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("o_clk_en still high %0d cycles after the ring was drained", limit));
      end
    end
  endtask

  // RECORD ENDING AT THE END OF A READ THAT STOPS AT THE COMMIT OR BOUNDARY
  // Blocks before BASE hold 240-byte records. A 180-byte record takes lanes 1
  // to 24 of block BASE, and a 290-byte record R of 38 lanes starts at lane
  // 25 and ends at lane 31 of block BASE + 1, whose first field is 0. Block
  // BASE is read with SLVERR and intact data, so R's header is checked
  // against the next known start, which lies past the end of block BASE + 1.
  // With COMMIT, R is the last frame, so the read of BASE + 1 stops at the
  // committed pointer at its end and the class then has no traffic. With
  // BOUNDARY, the class hands over after R and spills again, so the first
  // record of the newer epoch, at lane 1 of block BASE + 2, is the boundary.
  // R leaves flagged with its 290 bytes in both cases, and its append
  // returns 304.
  task automatic test_cand_read_end(input int base, input bit boundary);
    int first_new;
    hold_tracked_ring();
    push_blocks(base);
    push_frame(0, 180);
    push_frame(0, 290);
    wait_sent();
    if (boundary) begin
      entry_mode[0] = 0;
      handover_en = 1'b1;
      push_frame(0, 300);
      wait_sent();
      handover_en = 1'b0;
      if (handovers[0] != 1 || spill_mode[0]) begin
        fail($sformatf("%0d hand-overs of class 0, spill mode %b", handovers[0], spill_mode[0]));
      end
      entry_mode[0] = 1;
      repeat (12) push_frame(0, random_len(60, 600));
      wait_sent();
    end
    wait_for_flush();
    check_block_headers(0);
    expect_start_at(base, base, 1);
    expect_start_at(base + 1, base, 25);
    if (first_lane(start_map(0, base + 1)) != 0) begin
      fail("block after R's header holds a record start");
    end
    if (boundary) begin
      first_new = base + 2;
      expect_start_at(first_new, base + 2, 1);
      if (entries[0] != 2 || pack_ids[0].size() != base + 14) begin
        fail($sformatf("%0d entries and %0d packed frames, not the layout of this case", entries[0],
                       pack_ids[0].size()));
      end
    end else if (pack_ids[0].size() != base + 2) begin
      fail("frames packed after R");
    end

    release_with_errors({base});
    wait_quiet(200_000);
    settle_losses();
    expect_errors_taken({base});
    expect_error_outcome(2, 0, 0, 1);
    expect_flagged_len(base, 180);
    expect_flagged_len(base + 1, 290);
    expect_delivered_clean(base - 1);
    if (boundary) begin
      if (u_pool.joins != 1) begin
        fail($sformatf("%0d joins, 1 expected", u_pool.joins));
      end
      expect_clean_from(first_new);
    end
    expect_caught_up(2_000);
    finish_test(50_000);
  endtask

  // HELD CELL ENDED BY THE NEXT BURST
  // A 156-byte record takes lanes 1 to 21 of block 2, and a 317-byte record
  // R of 41 lanes starts at lane 22 and ends at lane 31 of block 3, with its
  // 40 payload lanes filling its last cell at the end of block 3. The next
  // record starts at lane 1 of block 4, and more follow, so the read of block
  // 3 stops at the block's end alone. Block 2 is read with SLVERR and intact
  // data. The end of R is known only from block 4's burst, which finds a
  // start at lane 1 (block 4's first field, or with NEXT_BAD block 4's map
  // when block 4 is read with SLVERR too). R leaves flagged with 317 bytes,
  // or with STALE, when R's header in HBM holds a well-formed length of
  // 1,000 bytes, with 320 bytes (8 x 40). With NEXT_BAD the 240-byte record
  // at lane 1 of block 4 ends at lane 31 and keeps its length, because block
  // 5's first field is lane 1.
  task automatic test_cand_held(input bit next_bad, input bit stale);
    int bad[$];
    hold_tracked_ring();
    push_blocks(2);
    push_frame(0, 156);
    push_frame(0, 317);
    push_frame(0, 240);
    repeat (10) push_frame(0, random_len(60, 600));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    expect_start_at(3, 2, 22);
    expect_start_at(4, 4, 1);
    if (stale) begin
      poke_lane(2, 22, record_header(0, 1000));
    end
    bad = {2};
    if (next_bad) begin
      bad.push_back(4);
    end
    release_with_errors(bad);
    wait_quiet(100_000);
    settle_losses();
    expect_errors_taken(bad);
    expect_error_outcome(next_bad ? 3 : 2, 0, 0, bad.size());
    expect_flagged_len(2, 156);
    expect_flagged_len(3, stale ? 320 : 317);
    if (next_bad) begin
      expect_flagged_len(4, 240);
    end
    expect_clean_from(next_bad ? 5 : 4);
    finish_test(50_000);
  endtask

  // STALE HEADER ENDING AT LANE 31 OF A FAILED-WRITE BLOCK
  // A 140-byte record Q takes lanes 1 to 19 of block 2, and a 1,000-byte
  // record R of 126 lanes runs from lane 20 of block 2 to lane 21 of block 6.
  // Blocks 3 to 5 have first field 0, and the next record starts at lane 22
  // of block 6. The write of block 2 fails and leaves an older copy of the
  // block in HBM, well formed, whose lane 20 holds a good header of 88 bytes
  // (12 lanes, ending at lane 31) and whose lane 1 a good header of 100
  // bytes. R's payload bytes 88 to 95, at lane 1 of block 3, hold a
  // well-formed header of a 600-byte record. The next known start after R's
  // header is lane 22 of block 6, so R leaves flagged with 1,000 bytes, Q
  // flagged with 144, nothing is lost and every later record leaves clean.
  task automatic test_cand_stale_lane31();
    logic [63:0] stale_lane[32];
    hold_tracked_ring();
    cfg.flush_cycles <= FLUSH_W'(4000);
    push_blocks(2);
    push_frame(0, 140);
    wait_sent();
    while (write_bursts < 2 || awvalid || wvalid || u_hbm.b_q.size() != 0) begin
      @(posedge clk);
    end

    // older copy of block 2, then its write fails
    for (int lane = 0; lane < LANES; lane++) begin
      stale_lane[lane] = u_hbm.peek_lane(block_addr(2), lane);
    end
    stale_lane[0] = block_header(0, 2, 20, 31'h155);
    stale_lane[1] = record_header(0, 100);
    stale_lane[20] = record_header(0, 88);
    for (int lane = 0; lane < LANES; lane++) begin
      poke_lane(2, lane, stale_lane[lane]);
    end
    u_hbm.inject_write_error(1);
    push_frame(0, 1000);
    repeat (12) push_frame(0, random_len(60, 600));
    wait_sent();
    wait_for_flush();
    expect_start_at(2, 2, 1);
    expect_start_at(3, 2, 20);
    expect_start_at(4, 6, 22);
    for (int b = 3; b <= 5; b++) begin
      if (first_lane(start_map(0, b)) != 0) begin
        fail($sformatf("block %0d holds a record start", b));
      end
    end
    if (ev_wr_err != 1) begin
      fail($sformatf("%0d wr_err events, 1 expected", ev_wr_err));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (u_hbm.peek_lane(block_addr(2), lane) != stale_lane[lane]) begin
        fail($sformatf("block 2 lane %0d changed by its failed write", lane));
      end
    end
    bad_block[2] = 1'b1;
    poke_lane(3, 1, record_header(0, 600));

    release_ring(0);
    wait_quiet(100_000);
    settle_losses();
    expect_error_outcome(2, 0, 0, 0);
    expect_flagged_len(2, 144);
    expect_flagged_len(3, 1000);
    expect_delivered_clean(1);
    expect_clean_from(4);
    finish_test(50_000);
  endtask

  // MAXIMUM RECORD ENDING AT THE END OF A BURST
  // A 190-byte record takes lanes 1 to 25 of block 2, and R of 1,153 lanes
  // (LEN of 9,209 to 9,212 bytes) starts at lane 26 and ends at lane 31 of
  // block 39. A 600-byte record S of 76 lanes runs from lane 1 of block 40
  // to lane 14 of block 42. Block 2 is read with SLVERR and intact data. With
  // NEXT_BAD blocks 40 and 41 are read with SLVERR too, so block 40's starts
  // are unknown. R then reaches lane 1 of block 40 after 1,153 lanes and is
  // cut there with 9,212 bytes, and S is skipped to block 42's first field
  // as one lost run of 608 bytes. Otherwise R ends at block 40's first field
  // with exactly its header's lanes and keeps its LEN bytes.
  task automatic test_cand_max(input int len, input bit next_bad);
    int bad[$];
    hold_tracked_ring();
    push_blocks(2);
    push_frame(0, 190);
    push_frame(0, len);
    push_frame(0, 600);
    repeat (8) push_frame(0, random_len(60, 600));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    expect_start_at(3, 2, 26);
    expect_start_at(4, 40, 1);
    expect_start_at(5, 42, 15);
    bad = {2};
    if (next_bad) begin
      bad.push_back(40);
      bad.push_back(41);
      cut_len[pack_ids[0][3]] = MAX_FRAME_BYTES;
    end
    release_with_errors(bad);
    wait_quiet(200_000);
    settle_losses();
    expect_errors_taken(bad);
    if (next_bad) begin
      expect_error_outcome(2, 1, 608, 3);
      if (frames[pack_ids[0][4]].state != F_LOST) begin
        fail("S was not the record lost");
      end
      expect_clean_from(5);
    end else begin
      expect_error_outcome(2, 0, 0, 1);
      expect_clean_from(4);
    end
    expect_flagged_len(2, 190);
    expect_flagged_len(3, next_bad ? MAX_FRAME_BYTES : len);
    finish_test(100_000);
  endtask

  // RECORD CUT AT A BLOCK WITH UNKNOWN STARTS
  // A 140-byte record takes lanes 1 to 19 of block 2, and a 500-byte record R
  // of 64 lanes runs from lane 20 of block 2 to lane 21 of block 4. A
  // 400-byte record S of 51 lanes follows to lane 10 of block 6. Blocks 2, 4
  // and 5 are read with SLVERR and intact data, so block 4's starts are
  // unknown. R's header passes, but its end lies in block 4, where no start
  // is known, so R is cut at lane 1 of block 4 with 43 lanes (336 bytes), and
  // its last 21 lanes and S are skipped to block 6's first field, one lost
  // run of 576 bytes.
  task automatic test_cand_cut_unknown();
    hold_tracked_ring();
    push_blocks(2);
    push_frame(0, 140);
    push_frame(0, 500);
    push_frame(0, 400);
    repeat (8) push_frame(0, random_len(60, 600));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    expect_start_at(3, 2, 20);
    expect_start_at(4, 4, 22);
    expect_start_at(5, 6, 11);
    cut_len[pack_ids[0][3]] = 336;
    cut_charge[0] = 8 * 21;
    release_with_errors({2, 4, 5});
    wait_quiet(100_000);
    settle_losses();
    expect_errors_taken({2, 4, 5});
    expect_error_outcome(2, 1, 576, 3);
    if (frames[pack_ids[0][4]].state != F_LOST) begin
      fail("S was not the record lost");
    end
    expect_flagged_len(2, 140);
    expect_flagged_len(3, 336);
    expect_clean_from(5);
    finish_test(50_000);
  endtask

  // RECORD ENDING AT A START THAT IS ITSELF A CANDIDATE
  // A 180-byte record takes lanes 1 to 24 of block 2. A 365-byte record A of
  // 47 lanes runs from lane 25 of block 2 to lane 9 of block 4, and a
  // 245-byte record B of 32 lanes from lane 10 of block 4 to lane 10 of
  // block 5. Blocks 2 and 4 are read with SLVERR and intact data, and block
  // 3 has first field 0. A ends at block 4's known start at lane 10, whose
  // header is B's, and B's end lies past block 4 too, so A's check and B's
  // start fall on the same lane. A keeps 365 bytes, or with STALE, when A's
  // header in HBM holds a well-formed length of 600 bytes, leaves with 368
  // (8 x 46). B keeps 245 bytes.
  task automatic test_cand_end_at_cand(input bit stale);
    hold_tracked_ring();
    push_blocks(2);
    push_frame(0, 180);
    push_frame(0, 365);
    push_frame(0, 245);
    repeat (10) push_frame(0, random_len(60, 600));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    expect_start_at(3, 2, 25);
    expect_start_at(4, 4, 10);
    expect_start_at(5, 5, 11);
    if (first_lane(start_map(0, 3)) != 0) begin
      fail("block 3 holds a record start");
    end
    if (stale) begin
      poke_lane(2, 25, record_header(0, 600));
    end
    release_with_errors({2, 4});
    wait_quiet(100_000);
    settle_losses();
    expect_errors_taken({2, 4});
    expect_error_outcome(3, 0, 0, 2);
    expect_flagged_len(2, 180);
    expect_flagged_len(3, stale ? 368 : 365);
    expect_flagged_len(4, 245);
    expect_clean_from(5);
    finish_test(50_000);
  endtask

  // RECORD ENDING AT THE END OF A SEGMENT
  // As the commit case, with R ending at lane 31 of block 255, the last block
  // of the class's first segment, and the class idle after it. The read of
  // block 255 stops at the committed pointer, which is lane 1 of the next
  // segment's first block, not yet taken.
  task automatic test_cand_segment_end();
    hold_tracked_ring();
    push_blocks(254);
    push_frame(0, 180);
    push_frame(0, 290);
    wait_sent();
    wait_for_flush();
    expect_start_at(254, 254, 1);
    expect_start_at(255, 254, 25);
    if (pack_lanes[0] != SEG_BLOCKS * RECORD_LANES) begin
      fail($sformatf("ring ends at stream lane %0d, the segment's end is %0d", pack_lanes[0],
                     SEG_BLOCKS * RECORD_LANES));
    end
    release_with_errors({254});
    wait_quiet(200_000);
    settle_losses();
    expect_errors_taken({254});
    expect_error_outcome(2, 0, 0, 1);
    expect_flagged_len(254, 180);
    expect_flagged_len(255, 290);
    expect_delivered_clean(253);
    expect_caught_up(2_000);
    finish_test(50_000);
  endtask
