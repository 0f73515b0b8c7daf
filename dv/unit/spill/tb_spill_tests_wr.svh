// Tests of the failed-write list and range against stale ring copies, included in tb_spill.

  // FAILED WRITES BY ADDRESS
  // While armed, every write to the block at STALE_ADDR, and every write
  // inside the held class's segment, is answered with SLVERR. The error is
  // requested at the falling edge once the address heads the model's write
  // queue, so no earlier write can take it.
  bit                    stale_armed = 1'b0;
  logic [HBM_ADDR_W-1:0] stale_addr = '0;
  bit                    held_armed = 1'b0;
  logic [HBM_ADDR_W-1:0] held_base = '0;
  int                    stale_writes = 0;
  int                    held_writes = 0;
  int                    stale_reads = 0;
  int                    range_cycles = 0;

  always @(negedge clk) begin
    if (rst_n && u_hbm.aw_q.size() > 0 && u_hbm.wr_err_used == u_hbm.wr_err_req) begin
      if (stale_armed && u_hbm.aw_q[0].addr == stale_addr) begin
        u_hbm.inject_write_error(1);
        stale_writes++;
      end else if (held_armed && u_hbm.aw_q[0].addr >= held_base
                   && u_hbm.aw_q[0].addr < held_base + HBM_ADDR_W'(SEG_BYTES)) begin
        u_hbm.inject_write_error(1);
        held_writes++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && stale_armed) begin
      if (arvalid && arready && araddr == stale_addr) begin
        stale_reads++;
      end
      if (u_dut.u_wr.o_range_valid[0]) begin
        range_cycles++;
      end
    end
  end

  // RING PLAN
  // The first record, in a block from FROM on, that starts inside its block
  // past lane 1 and runs into the next block. The block's commit lies at that
  // record's start, so a read that chases the commit stops there.
  function automatic int crossing_record(input int lens[$], input int from);
    int start;
    start = 0;
    foreach (lens[k]) begin
      int block;
      block = start / RECORD_LANES;
      if (block >= from && start % RECORD_LANES != 0
          && start + record_lanes(lens[k]) > (block + 1) * RECORD_LANES) begin
        return k;
      end
      start += record_lanes(lens[k]);
    end
    return -1;
  endfunction

  function automatic int record_start(input int lens[$], input int index);
    int start;
    start = 0;
    for (int k = 0; k < index; k++) begin
      start += record_lanes(lens[k]);
    end
    return start;
  endfunction

  // ONE RUN OF THE SAME TRAFFIC
  // Class 0 is held for its first blocks, so that none of its frames drains
  // through, and is then released while ingress runs at half line rate.
  // Refill then chases the commit pointer. With FILL_LIST, class 1 first
  // writes four blocks and stays held until class 0 has left spill mode,
  // which keeps the list full once those writes fail.
  task automatic split_read_run(input int lens[$], input bit fill_list);
    int waited;
    if (fill_list) begin
      track_packing = 1'b0;
      hold_ring(1);
      for (int i = 0; i < 3; i++) begin
        push_frame(1, 300);
      end
      wait_sent();
      wait_for_flush();
    end
    track_packing = 1'b1;
    hold_ring(0);
    foreach (lens[i]) begin
      push_frame(0, lens[i]);
    end
    wait_cycles(150);
    release_ring(0);
    wait_sent();
    waited = 0;
    while (spill_mode[0]) begin
      @(posedge clk);
      waited++;
      if (waited > 200_000) begin
        fail("class 0 still spilling 200,000 cycles after its last frame");
      end
    end
    if (fill_list) begin
      release_ring(1);
    end
    wait_quiet(200_000);
  endtask

  // FULL BLOCK FAILED WITH THE COMMIT INSIDE IT
  // The same traffic runs twice with a reset of the unit between, so HBM
  // still holds the first run's ring, whose block headers and record headers
  // equal the second run's. In the second run every write of one full block
  // fails, and that block's commit lies at the start of a record that runs
  // into the next block. Refill reads the block in two bursts, up to the
  // commit and then the rest. Every frame with a byte in the block must be
  // flagged or lost, the crossing one included, because the rest of the block
  // still holds the first run's bytes. With FILL_LIST the failure finds the
  // list full and goes to the class's range.
  task automatic test_wr_err_split_read(input bit fill_list);
    int                    lens[$];
    int                    crossing;
    int                    start_lane;
    int                    target;
    int                    segment;
    int                    first_id;
    int                    touching;
    logic [63:0]           stale_header;
    logic [63:0]           want_header;
    start();
    entry_mode[0] = 1;
    entry_mode[1] = 1;
    rate_gbps = 50;
    allow_flag = 1'b1;
    allow_loss = 1'b1;
    u_hbm.set_latency(120, 120);
    for (int i = 0; i < 150; i++) begin
      lens.push_back(random_len(60, 500));
    end
    crossing = crossing_record(lens, 100);
    if (crossing < 0) begin
      fail("no record past block 100 starts inside a block and crosses into the next");
    end
    start_lane = record_start(lens, crossing);
    target = start_lane / RECORD_LANES;

    // first run, every write good
    split_read_run(lens, fill_list);
    if (seg_of_class[0].size() != 1 || !seg_of_class[0].first(segment)) begin
      fail($sformatf("class 0 wrote %0d segments in the first run, one expected", seg_of_class[0].size()));
    end
    if (fill_list) begin
      int held_segment;
      if (seg_of_class[1].size() != 1 || !seg_of_class[1].first(held_segment)) begin
        fail($sformatf("class 1 wrote %0d segments in the first run, one expected", seg_of_class[1].size()));
      end
      held_base = cfg.hbm_base + HBM_ADDR_W'(held_segment) * HBM_ADDR_W'(SEG_BYTES);
    end
    stale_addr = cfg.hbm_base + HBM_ADDR_W'(segment) * HBM_ADDR_W'(SEG_BYTES)
                 + HBM_ADDR_W'(target) * HBM_ADDR_W'(BLOCK_BYTES);
    stale_header = u_hbm.peek(stale_addr)[63:0];
    want_header = block_header(0, target, first_lane(start_map(0, target)), start_map(0, target - 1));
    if (stale_header != want_header) begin
      fail($sformatf("first run left header %h at block %0d, packing model gives %h", stale_header, target,
                     want_header));
    end
    if (lost_frames != 0 || flagged_frames != 0) begin
      fail($sformatf("first run: %0d frames lost and %0d flagged without an error", lost_frames,
                     flagged_frames));
    end

    // reset of the unit alone, HBM keeps the first ring
    reset_dut(RESET_CYCLES);
    pack_lanes[0] = 0;
    pack_ids[0].delete();
    bad_block[target] = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      bad_lane[target * LANES + l] =
          u_hbm.peek(stale_addr + HBM_ADDR_W'((l / 8) * BEAT_BYTES))[(l % 8)*64+:64];
    end
    first_id = next_id + (fill_list ? 3 : 0);
    $display("second run: block %0d fails, commit lane %0d, crossing frame %0d (%0d in the first run)", target,
             start_lane % RECORD_LANES + 1, first_id + crossing, first_id + crossing - (next_id - 1));
    stale_armed = 1'b1;
    held_armed = fill_list;

    // second run with the block's writes failing
    split_read_run(lens, fill_list);
    stale_armed = 1'b0;
    held_armed = 1'b0;
    settle_losses();
    $display("%s", $sformatf({"block %0d of class 0 (address %h): %0d writes failed, %0d reads,",
                              " crossing frame %0d flagged %0b, state %0d"},
                             target, stale_addr, stale_writes, stale_reads, first_id + crossing,
                             frames[first_id + crossing].flagged, frames[first_id + crossing].state));

    // the case was reached
    if (stale_writes == 0) begin
      fail("no write of the chosen block was answered with an error");
    end
    if (stale_reads < 2) begin
      fail($sformatf("the failed block was read in %0d burst(s), two expected", stale_reads));
    end
    if (fill_list && (held_writes < 4 || range_cycles == 0)) begin
      fail($sformatf("%0d failed writes of class 1 and no range of class 0, a full list expected",
                     held_writes));
    end
    if (!fill_list && range_cycles != 0) begin
      fail("class 0 had a range with the failed-write list free");
    end
    if (ev_wr_err != stale_writes + held_writes) begin
      fail($sformatf("%0d wr_err events for %0d failed writes", ev_wr_err, stale_writes + held_writes));
    end

    // outcome of every second-run frame of class 0
    touching = 0;
    foreach (frames[id]) begin
      if (id >= first_id && frames[id].cls == 0) begin
        if (touches_bad_block(id)) begin
          touching++;
          if (!frames[id].flagged && frames[id].state != F_LOST) begin
            fail($sformatf("frame %0d with a byte in the failed block delivered clean", id));
          end
        end else if (frames[id].state == F_LOST) begin
          fail($sformatf("frame %0d lost without a byte in the failed block", id));
        end
      end
    end
    if (!frames[first_id + crossing].flagged && frames[first_id + crossing].state != F_LOST) begin
      fail($sformatf("crossing frame %0d delivered clean", first_id + crossing));
    end
    $display("%0d frames touch the failed block, %0d flagged and %0d lost in all", touching, flagged_frames,
             lost_frames);
    finish_test(50_000);
  endtask
