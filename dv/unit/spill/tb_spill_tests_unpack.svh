// Unpacker tests of failed record headers and bad blocks, included in tb_spill.

  // SLVERR ON THE LAST BEAT OF ONE READ
  // The model answers a whole burst with one response, so the bench changes
  // the response of the last beat once the third beat is on the bus.
  logic [HBM_ADDR_W-1:0] last_beat_err_addr = '0;
  bit                    last_beat_err_armed = 1'b0;

  always @(negedge clk) begin
    if (last_beat_err_armed && u_hbm.r_active && u_hbm.r_cur.addr == last_beat_err_addr
        && u_hbm.r_beat == 2 && u_hbm.o_rvalid) begin
      u_hbm.r_cur.resp = 2'b10;
      last_beat_err_armed = 1'b0;
    end
  end

  function automatic logic [HBM_ADDR_W-1:0] block_addr(input int block);
    return cfg.hbm_base + HBM_ADDR_W'(block) * HBM_ADDR_W'(BLOCK_BYTES);
  endfunction

  function automatic logic [HBM_ADDR_W-1:0] lane_addr(input int stream_lane);
    int lane;
    lane = stream_lane % RECORD_LANES + 1;
    return block_addr(stream_lane / RECORD_LANES) + HBM_ADDR_W'((lane / 8) * BEAT_BYTES);
  endfunction

  function automatic int block_lane(input int stream_lane);
    return stream_lane % RECORD_LANES + 1;
  endfunction

  // Holds class 0 in its ring with the packing model on
  task automatic hold_tracked_ring();
    start();
    entry_mode[0] = 1;
    allow_flag = 1'b1;
    allow_loss = 1'b1;
    track_packing = 1'b1;
    hold_ring(0);
  endtask

  task automatic expect_delivered_clean(input int index);
    int id;
    id = pack_ids[0][index];
    if (frames[id].state != F_APPENDED || frames[id].flagged) begin
      fail($sformatf("frame %0d (record %0d of the ring) not delivered clean", id, index));
    end
  endtask

  // FIRST RECORD HEADER OF A GOOD BLOCK FAILS
  // Blocks 0 to 2 hold one 240-byte record each. The next record runs into
  // block 4 up to lane 2 (or 30), so the record after it starts block 4's
  // records at lane 3 (or 31), the lane named by its first field. Its header
  // is then broken in HBM, by a check bit or by a good header of class 1. The
  // record is skipped to the first field of block 5, which is the start of
  // the following record, and nothing else is lost.
  task automatic test_first_hdr_fail(input bit at_lane31, input bit other_class);
    int                    id;
    int                    start_lane;
    int                    next_lane;
    int                    want_lane;
    logic [HBM_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]     beat;
    logic [63:0]           header;
    string                 how;
    hold_tracked_ring();
    repeat (3) push_frame(0, 240);
    push_frame(0, at_lane31 ? 480 : 250);
    push_frame(0, at_lane31 ? 100 : 300);
    repeat (20) push_frame(0, random_len(60, 1500));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);

    id = pack_ids[0][4];
    start_lane = frames[id].rec_start;
    next_lane = frames[pack_ids[0][5]].rec_start;
    want_lane = at_lane31 ? 31 : 3;
    if (start_lane / RECORD_LANES != 4 || block_lane(start_lane) != want_lane
        || first_lane(start_map(0, 4)) != want_lane || next_lane / RECORD_LANES != 5) begin
      fail($sformatf("record header at block %0d lane %0d, next at block %0d, block 4 lane %0d expected",
                     start_lane / RECORD_LANES, block_lane(start_lane), next_lane / RECORD_LANES, want_lane));
    end

    addr = lane_addr(start_lane);
    beat = u_hbm.peek(addr);
    header = beat[(block_lane(start_lane) % 8)*64+:64];
    if (header != record_header(0, frames[id].len)) begin
      fail($sformatf("record header %h in HBM, %h expected", header, record_header(0, frames[id].len)));
    end
    if (other_class) begin
      header = record_header(1, frames[id].len);
    end else begin
      header[62] = ~header[62];
    end
    if (record_header_ok(header, 0)) begin
      fail("the broken record header still passes for class 0");
    end
    beat[(block_lane(start_lane) % 8)*64+:64] = header;
    u_hbm.preload(addr, beat);
    how = other_class ? "class 1 header" : "check bit 62";
    $display("record header at block 4 lane %0d broken (%s), next record at block 5 lane %0d", want_lane, how,
             block_lane(next_lane));

    release_ring(0);
    wait_quiet(100_000);
    settle_losses();
    expect_error_outcome(0, 1, 8 * (next_lane - start_lane), 0);
    if (frames[id].state != F_LOST) begin
      fail($sformatf("frame %0d with the broken header was not the one lost", id));
    end
    expect_delivered_clean(3);
    expect_delivered_clean(5);
    finish_test(100_000);
  endtask

  // RECORD HEADER IN LANE 31 OF A BAD BLOCK
  // Block 3 holds a 232-byte record in lanes 1 to 30 and the header of a
  // 64-byte record in lane 31, whose bytes lie in lanes 1 to 8 of block 4.
  // The read of block 3 returns SLVERR on its last beat with the data intact.
  // Both records leave flagged with their own lengths.
  task automatic test_hdr_lane31_slverr();
    int id;
    hold_tracked_ring();
    repeat (3) push_frame(0, 240);
    push_frame(0, 232);
    push_frame(0, 64);
    repeat (10) push_frame(0, random_len(60, 600));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    id = pack_ids[0][4];
    if (frames[id].rec_start != 3 * RECORD_LANES + 30) begin
      fail($sformatf("64-byte record at block %0d lane %0d, block 3 lane 31 expected",
                     frames[id].rec_start / RECORD_LANES, block_lane(frames[id].rec_start)));
    end
    last_beat_err_addr = block_addr(3);
    last_beat_err_armed = 1'b1;
    release_ring(0);
    wait_quiet(100_000);
    settle_losses();
    if (last_beat_err_armed || bad_block.size() != 1 || !bad_block.exists(3)) begin
      fail($sformatf("SLVERR not on the read of block 3 alone (%0d bad blocks)", bad_block.size()));
    end
    expect_error_outcome(2, 0, 0, 1);
    if (!frames[pack_ids[0][3]].flagged || !frames[id].flagged) begin
      fail("a record of block 3 left without the error flag");
    end
    expect_delivered_clean(2);
    expect_delivered_clean(5);
    finish_test(100_000);
  endtask

  // STALE SUCCESSOR OF A BAD BLOCK
  // An earlier ring of 200-byte records is drained and the unit reset, so HBM
  // keeps its blocks. Their headers are good, and block 3's previous map names
  // lane 17 of block 2. The new ring holds 240-byte records in blocks 0 and 1,
  // a 104-byte record at lane 1 of block 2, and a 376-byte record from lane
  // 15 of block 2 to the end of block 3. The writes of blocks 2 and 3 fail and
  // leave the earlier copies, and the read of block 2 returns SLVERR, so that
  // block 2 waits for block 3. Block 2's starts must not come from block 3's
  // stale header, so both records are lost in one run that ends at the first
  // field of block 4, and the 240-byte record there leaves clean.
  task automatic test_stale_successor();
    logic [63:0] stale[2];
    int          writes_before;
    int          ar_before;
    hold_tracked_ring();

    // earlier ring, drained
    repeat (12) push_frame(0, 200);
    wait_sent();
    wait_for_flush();
    release_ring(0);
    wait_quiet(100_000);
    for (int b = 0; b < 2; b++) begin
      stale[b] = u_hbm.peek(block_addr(2 + b))[63:0];
    end
    if (stale[1] != block_header(0, 3, 12, 31'(1) << 16)) begin
      fail($sformatf("earlier ring's block 3 header %h, %h expected", stale[1],
                     block_header(0, 3, 12, 31'(1) << 16)));
    end

    rst_n <= 1'b0;
    wait_cycles(RESET_CYCLES);
    app_seen = u_pool.appended.size();
    pack_lanes[0] = 0;
    pack_ids[0].delete();
    bad_block.delete();
    bad_lane.delete();
    rst_n <= 1'b1;
    wait_cycles(4);

    // blocks 0 and 1 are written before the failing writes
    writes_before = write_bursts;
    hold_ring(0);
    repeat (2) push_frame(0, 240);
    wait_sent();
    while (write_bursts < writes_before + 2 || u_hbm.b_q.size() != 0 || awvalid || wvalid) begin
      @(posedge clk);
    end
    u_hbm.inject_write_error(2);
    push_frame(0, 104);
    push_frame(0, 376);
    repeat (2) push_frame(0, 240);
    repeat (8) push_frame(0, random_len(60, 600));
    wait_sent();
    wait_for_flush();
    if (start_map(0, 2) != ((31'(1) << 14) | 31'(1)) || start_map(0, 3) != '0
        || frames[pack_ids[0][4]].rec_start != 4 * RECORD_LANES || ev_wr_err != 2) begin
      fail($sformatf("block 2 starts %h, block 3 starts %h, %0d wr_err events, not the layout of this case",
                     start_map(0, 2), start_map(0, 3), ev_wr_err));
    end
    for (int b = 0; b < 2; b++) begin
      if (u_hbm.peek(block_addr(2 + b))[63:0] != stale[b]) begin
        fail($sformatf("block %0d does not hold the earlier copy after its failed write", 2 + b));
      end
      bad_block[2+b] = 1'b1;
    end

    ar_before = ar_count;
    release_ring(0);
    while (ar_count < ar_before + 2) begin
      @(posedge clk);
    end
    u_hbm.inject_read_error(1, 2'b10, 1'b0);
    wait_quiet(100_000);
    settle_losses();
    expect_error_outcome(0, 2, longint'(charge_of(104) + charge_of(376)), 1);
    if (frames[pack_ids[0][2]].state != F_LOST || frames[pack_ids[0][3]].state != F_LOST) begin
      fail("the records of block 2 were not the ones lost");
    end
    expect_delivered_clean(1);
    expect_delivered_clean(4);
    finish_test(100_000);
  endtask

  // RECORDS DELIMITED BY THE STARTS ALONE
  // Blocks 0 and 1 hold one 240-byte record each. An 816-byte record A starts
  // at lane 1 of block 2 and ends at lane 10 of block 5, B (80 bytes) and C
  // (320 bytes) follow, and C ends with block 6. The writes of blocks 5 and 6
  // fail over never-written memory, and block 2 is read with garbage, so A's
  // header fails and A is delimited by block 3's map. Block 5's starts are
  // unknown, because block 6 is a failed write, so A is cut at the start of
  // block 5 with the 92 lanes it has taken, and the skip runs to the first
  // field of block 7. B and C are lost in that run, together with A's last
  // 10 lanes.
  task automatic test_cut_at_unknown();
    int ar_before;
    int id;
    hold_tracked_ring();
    cfg.flush_cycles <= FLUSH_W'(4000);
    repeat (2) push_frame(0, 240);
    push_frame(0, 816);
    wait_sent();
    while (write_bursts < 5 || awvalid || wvalid) begin
      @(posedge clk);
    end
    u_hbm.inject_write_error(2);
    push_frame(0, 80);
    push_frame(0, 320);
    repeat (8) push_frame(0, random_len(60, 600));
    wait_sent();
    wait_for_flush();
    id = pack_ids[0][2];
    if (frames[id].rec_start != 2 * RECORD_LANES || frames[pack_ids[0][3]].rec_start != 5 * RECORD_LANES + 10
        || frames[pack_ids[0][5]].rec_start != 7 * RECORD_LANES || ev_wr_err != 2) begin
      fail($sformatf("record starts %0d, %0d, %0d with %0d wr_err events, not the layout of this case",
                     frames[id].rec_start, frames[pack_ids[0][3]].rec_start, frames[pack_ids[0][5]].rec_start,
                     ev_wr_err));
    end
    bad_block[5] = 1'b1;
    bad_block[6] = 1'b1;
    cut_len[id] = 8 * (3 * RECORD_LANES - 1);
    cut_charge[0] = 8 * 10;

    ar_before = ar_count;
    release_ring(0);
    while (ar_count < ar_before + 2) begin
      @(posedge clk);
    end
    u_hbm.inject_read_error(1, 2'b10, 1'b1);
    wait_quiet(100_000);
    settle_losses();
    if (!bad_block.exists(2)) begin
      fail("the read error did not fall on block 2");
    end
    expect_error_outcome(1, 2, longint'(8 * 2 * RECORD_LANES), 1);
    if (!frames[id].flagged || frames[pack_ids[0][3]].state != F_LOST || frames[pack_ids[0][4]].state != F_LOST)
    begin
      fail("record A not flagged, or B and C not lost");
    end
    expect_delivered_clean(1);
    expect_delivered_clean(5);
    finish_test(100_000);
  endtask

  // A 9,212-byte record of 1,153 lanes starts at lane 1 of block 2, which is
  // read with garbage. It is delimited by block 3's map and block 39's first
  // field and leaves flagged with 9,212 bytes, not 9,216.
  task automatic test_blind_max_record();
    int ar_before;
    int id;
    hold_tracked_ring();
    repeat (2) push_frame(0, 240);
    push_frame(0, MAX_FRAME_BYTES);
    repeat (8) push_frame(0, random_len(60, 600));
    wait_sent();
    wait_for_flush();
    check_block_headers(0);
    id = pack_ids[0][2];
    if (frames[id].rec_start != 2 * RECORD_LANES
        || frames[pack_ids[0][3]].rec_start != 2 * RECORD_LANES + record_lanes(MAX_FRAME_BYTES)) begin
      fail("the maximum record does not start at lane 1 of block 2");
    end
    ar_before = ar_count;
    release_ring(0);
    while (ar_count < ar_before + 2) begin
      @(posedge clk);
    end
    u_hbm.inject_read_error(1, 2'b10, 1'b1);
    wait_quiet(100_000);
    settle_losses();
    if (bad_block.size() != 1 || !bad_block.exists(2)) begin
      fail("the read error did not fall on block 2 alone");
    end
    expect_error_outcome(1, 0, 0, 1);
    if (!frames[id].flagged) begin
      fail("the maximum record left without the error flag");
    end
    expect_delivered_clean(3);
    finish_test(100_000);
  endtask

  // READ ERRORS WHILE REFILL CHASES THE COMMITTED POINTER
  // One class spills at 50 Gb/s with writes and reads taking 120 to 240
  // cycles. Its ring is held for 150 cycles, and refill then catches up and
  // reads up to the committed pointer, so blocks are read in two or more
  // bursts. One read in every 300 cycles returns SLVERR. A bad burst whose
  // block is read again in a later burst must not stop its class, and the
  // flagged and lost frames must account for every frame.
  int err_rereads = 0;  // reads of a block after a read of it returned an error
  int err_overlaps = 0;  // erroring reads that end while a later read of their block is out

  always @(posedge clk) begin
    if (rst_n && arvalid && arready && bad_block.exists(int'((araddr - cfg.hbm_base) >> 8))) begin
      err_rereads++;
    end
    if (rst_n && rvalid && rready && rlast && rresp != 2'b00) begin
      for (int t = 0; t < HBM_TAGS; t++) begin
        if (tags_out[t] && t != int'(rid) && tag_addr[t] == tag_addr[rid]) begin
          err_overlaps++;
        end
      end
    end
  end

  task automatic test_rd_err_chasing(input bit garbage);
    start();
    entry_mode[0] = 1;
    allow_flag = 1'b1;
    allow_loss = 1'b1;
    rate_gbps = 50;
    u_hbm.set_latency(120, 240);
    u_hbm.set_backpressure(20);
    hold_ring(0);
    push_random(600, 1, 60, 500);
    wait_cycles(150);
    release_ring(0);
    while (tx_q.size() > 0 || adm_busy) begin
      wait_cycles(300);
      u_hbm.inject_read_error(1, 2'b10, garbage);
    end
    wait_quiet(200_000);
    $display("%0d read errors, %0d reads of a block issued after an error on it, %0d outstanding when it ended, %0d rewrites",
             ev_rd_err, err_rereads, err_overlaps, rewrites);
    if (err_rereads + err_overlaps == 0) begin
      fail("no block was read again after a read error, so the case was not reached");
    end
    finish_test(200_000);
  endtask
