  // POOL B RESERVATIONS AND THE PER-CLASS REFILL GUARANTEE

  localparam int REFILL_GUARANTEE_CELLS = 152;

  task automatic pause_classes(logic [7:0] mask, int quanta);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (mask[c]) u_local.send_pfc(8'(1 << c), one_time(c, quanta));
    end
  endtask

  task automatic least_pool_b_free(inout int least);
    if (int'(dut.status.pool_b_free) < least) least = int'(dut.status.pool_b_free);
  endtask

  // S2: seven paused spilling classes hold pool B while class 7 refills
  task automatic test_deep_s2_guarantee();
    int unsigned seqs7[$];
    logic [7:0]  mode;
    longint      sent_before;
    longint      release_at;
    longint      last_refresh;
    longint      done_at = -1;
    int          least_free = POOL_CELLS;
    int          delivered;
    int          stall = 90;
    int          hold = 20_000;
    void'($value$plusargs("S2_STALL=%d", stall));
    void'($value$plusargs("S2_HOLD=%d", hold));
    deep_setup();
    // Refill targets far above pool B, so pool B binds the paused classes
    for (int c = 0; c < 7; c++) set_spill_cells(c, 1200, 1100);
    apb_sync();

    // Class 7 spills first, while pool B is empty, and holds a ring
    pause_classes(8'h80, 65535);
    wait_cycles(300);
    send_class(150, 1000, 4000, 7, seqs7);
    while (u_span.pending() > 0) wait_cycles(100);
    wait_cycles(2000);
    read_spill_mode(mode);
    if (!mode[7]) tb_error("class 7 is not spilling under its pause");

    // Classes 0 to 6 are paused and fill pool B through their refill
    pause_classes(8'h7F, 65535);
    last_refresh = now;
    wait_cycles(300);
    send_frames(PORT_SPAN, 300, 1000, MAX_FRAME_BYTES, 8'h7F);
    while (u_span.pending() > 0) begin
      wait_cycles(100);
      if (now - last_refresh > PAUSE_REFRESH_CYCLES) begin
        pause_classes(8'hFF, 65535);
        last_refresh = now;
      end
    end
    wait_cycles(5000);

    // A paused class refills only up to its guarantee, so classes 0 to 6
    // drain into a slow local TX until their refill holds pool B, and are
    // paused again with what they hold
    u_local.u_sink.stall_percent = stall;
    pause_classes(8'h7F, 0);
    wait_cycles(hold);
    pause_classes(8'h7F, 65535);
    last_refresh = now;
    wait_cycles(5000);
    u_local.u_sink.stall_percent = 0;
    read_spill_mode(mode);
    $display("deep s2 guarantee: spill mode %02h, pool B free %0d cells before class 7 is released", mode,
             dut.status.pool_b_free);
    if (mode != 8'hFF) tb_error($sformatf("spill mode %02h, expected every class spilling", mode));

    // Class 7 alone is released and must drain its ring through the guarantee
    sent_before = model.tx_data[PORT_LOCAL];
    pause_classes(8'h7F, 65535);
    last_refresh = now;
    u_local.send_pfc(8'h80, one_time(7, 0));
    release_at = now;
    while (now - release_at < 150_000) begin
      @(posedge clk);
      least_pool_b_free(least_free);
      if (now - last_refresh > PAUSE_REFRESH_CYCLES) begin
        pause_classes(8'h7F, 65535);
        last_refresh = now;
      end
      if ((now - release_at) % 1000 == 0) begin
        delivered = 0;
        foreach (seqs7[i]) if (deep_clean_seq.exists(seqs7[i])) delivered++;
        if (delivered == seqs7.size()) begin
          done_at = now;
          break;
        end
      end
    end
    delivered = 0;
    foreach (seqs7[i]) if (deep_clean_seq.exists(seqs7[i])) delivered++;
    $display("deep s2 guarantee: %0d of %0d class 7 frames delivered %0d cycles after its release, least pool B free %0d cells, %0d frames of other classes left",
             delivered, seqs7.size(), now - release_at, least_free,
             model.tx_data[PORT_LOCAL] - sent_before - delivered);
    if (done_at < 0) tb_error("class 7 did not drain its ring while classes 0 to 6 were paused");
    if (least_free > 2 * REFILL_GUARANTEE_CELLS)
      tb_error($sformatf("pool B kept %0d cells free, so the paused classes never held it", least_free));
    if (model.tx_data[PORT_LOCAL] - sent_before != longint'(delivered))
      tb_error("frames of a paused class left local TX");

    // The seeded runs exist for a frame committed just before its pause that
    // waits behind the stalled local TX
    if (test_name != "deep_s2_guarantee" && test_name != "deep_s2_hold" && model.stalled_starts[PORT_LOCAL] == 0)
      tb_error("no frame of a paused class started late behind the stalled local TX, so the case was not reached");

    pause_classes(8'h7F, 0);
    print_hbm("deep s2 guarantee");
    drain(500_000);
    expect_no_seg_drop();
    check_counters();
    check_idle();
  endtask

  initial begin
    known_tests.push_back("deep_s2_guarantee_seed3");
    known_tests.push_back("deep_s2_guarantee_seed11");
    known_tests.push_back("deep_s2_guarantee_seed31");
  end

  initial begin
    wait (test_started);
    if (test_name inside {"deep_s2_guarantee", "deep_s2_hold", "deep_s2_guarantee_seed3",
                          "deep_s2_guarantee_seed11", "deep_s2_guarantee_seed31"}) begin
      test_deep_s2_guarantee();
      report();
    end
  end
