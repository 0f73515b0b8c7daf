  // POOL B RESERVATIONS AND THE PER-CLASS REFILL GUARANTEE

  localparam int REFILL_GUARANTEE_CELLS = 152;
  localparam int RESERVE_CELLS_DEFAULT = 432;
  localparam int HANDOVER_CELLS_DOC = 512;  // raised entry level and hand-over room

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

  // SP2: at the reset values local TX pauses classes 0 to 6, which hold pool
  // B. Classes 0 to 5 spill on their own count, classes 6 and 7 because pool
  // B runs low. Class 7 is not paused and must keep flowing, while paused
  // class 6 may refill only inside its guarantee and drains nothing through,
  // so its pool B cells never pass the larger of what it held when it
  // spilled and GUARANTEE_CAP.
  localparam int SP2_WINDOW = 60_000;

  task automatic test_deep_sp2_paused();
    int unsigned seqs7[$];
    int unsigned seqs6[$];
    logic [7:0]  mode;
    int          entry6 = -1;
    int          avail6 = 0;
    int          entry7 = -1;
    int          avail7 = 0;
    int          most6 = 0;
    int          bound6;
    int          writer1_frames6 = 0;
    int          delivered = 0;
    int          frames = 150;
    longint      sent_before;
    longint      start;
    longint      last_refresh;
    longint      done_at = -1;
    void'($value$plusargs("FRAMES=%d", frames));
    deep_setup();
    gtm_pool_probe_pkg::clear();
    gtm_pool_probe_pkg::collect = 1'b1;

    // Classes 0 to 5 fill pool B past SPILL_CELLS and spill on their own count
    pause_classes(8'h7F, 65535);
    last_refresh = now;
    wait_cycles(300);
    for (int c = 0; c < 6; c++) for (int i = 0; i < 10; i++) u_span.queue_frame(new_frame(DIR_S2L, 4000, c));
    while (u_span.pending() > 0) wait_cycles(100);
    wait_cycles(2000);
    read_spill_mode(mode);
    for (int c = 0; c < 6; c++)
      if (!mode[c] || int'(dut.pb_class_cells[c]) < 512)
        tb_error($sformatf("class %0d holds %0d cells with spill bit %0b, expected it spilling on its own count", c,
                           dut.pb_class_cells[c], mode[c]));

    // Class 6 until pool B runs low
    for (int i = 0; i < 40 && !dut.spill_mode[6]; i++) begin
      u_span.queue_frame(new_frame(DIR_S2L, 4000, 6));
      while (u_span.pending() > 0 && !dut.spill_mode[6]) @(posedge clk);
    end
    entry6 = int'(dut.pb_class_cells[6]);
    avail6 = gtm_pool_probe_pkg::avail_now;
    while (u_span.pending() > 0) wait_cycles(10);
    wait_cycles(500);
    bound6 = (entry6 > REFILL_GUARANTEE_CELLS) ? entry6 : REFILL_GUARANTEE_CELLS;
    $display("deep sp2 paused: class 6 spilled holding %0d cells with o_avail_cells %0d against RESERVE_CELLS %0d",
             entry6, avail6, RESERVE_CELLS_DEFAULT);
    if (!dut.spill_mode[6] || entry6 >= 512) tb_error("class 6 did not spill by the pool-low rule");

    // Classes 6 and 7 at line rate while classes 0 to 6 stay paused
    sent_before = model.tx_data[PORT_LOCAL];
    for (int i = 0; i < frames; i++) begin
      seqs7.push_back(seq_next[DIR_S2L]);
      u_span.queue_frame(new_frame(DIR_S2L, random_length(60, MAX_FRAME_BYTES), 7));
      seqs6.push_back(seq_next[DIR_S2L]);
      u_span.queue_frame(new_frame(DIR_S2L, random_length(60, MAX_FRAME_BYTES), 6));
    end
    start = now;
    while (now - start < SP2_WINDOW) begin
      @(negedge clk);
      if (entry7 < 0 && dut.spill_mode[7]) begin
        entry7 = int'(dut.pb_class_cells[7]);
        avail7 = gtm_pool_probe_pkg::avail_now;
      end
      if (int'(dut.pb_class_cells[6]) > most6) most6 = int'(dut.pb_class_cells[6]);
      if (dut.pb_wr1_valid && dut.pb_wr1_ready && dut.pb_wr1_beat.sof && dut.pb_wr1_beat.cls == 6) writer1_frames6++;
      if (now - last_refresh > PAUSE_REFRESH_CYCLES) begin
        pause_classes(8'h7F, 65535);
        last_refresh = now;
      end
      if (done_at < 0 && (now - start) % 500 == 0) begin
        delivered = 0;
        foreach (seqs7[i]) if (deep_clean_seq.exists(seqs7[i])) delivered++;
        if (delivered == seqs7.size()) done_at = now;
      end
    end
    delivered = 0;
    foreach (seqs7[i]) if (deep_clean_seq.exists(seqs7[i])) delivered++;
    $display("deep sp2 paused: case reached: classes 0 to 5 spilled on their count, class 6 by the pool-low rule at %0d cells (o_avail_cells %0d), class 7 by the pool-low rule at %0d cells (o_avail_cells %0d)",
             entry6, avail6, entry7, avail7);
    $display("deep sp2 paused: %0d of %0d class 7 frames delivered while classes 0 to 6 were paused (all by cycle %0d of %0d); class 6 held at most %0d cells against a bound of %0d, %0d class 6 frames on writer 1; least o_avail_cells %0d",
             delivered, seqs7.size(), (done_at < 0) ? -1 : done_at - start, SP2_WINDOW, most6, bound6,
             writer1_frames6, gtm_pool_probe_pkg::least_avail);
    if (entry7 < 0) tb_error("class 7 never spilled");
    else if (entry7 >= 512) tb_error("class 7 spilled on its own count, not by the pool-low rule");
    if (done_at < 0) tb_error("class 7 stopped while classes 0 to 6 were paused");
    if (most6 > bound6) tb_error($sformatf("paused class 6 reached %0d cells, beyond its guarantee", most6));
    if (entry6 >= REFILL_GUARANTEE_CELLS - 8 && writer1_frames6 != 0)
      tb_error($sformatf("paused class 6 wrote %0d frames through writer 1 with no room inside its guarantee",
                         writer1_frames6));
    if (model.tx_data[PORT_LOCAL] - sent_before != longint'(delivered))
      tb_error("frames of a paused class left local TX");
    if (gtm_pool_probe_pkg::below_zero != 0) tb_error("pool B free cells fell below its reservations");
    gtm_pool_probe_pkg::collect = 1'b0;

    pause_classes(8'h7F, 0);
    drain(500_000);
    print_hbm("deep sp2 paused");
    expect_no_seg_drop();
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  // SP1: one-beat frames and a maximum frame from admission in the window of
  // a ring's first data and a drain-through frame near the floor. A hand-over
  // SOF needs RESERVE_CELLS + HANDOVER_CELLS + 1 cells, so near the floor the
  // one-beat frames are plain frames of a class that does not spill.
  task automatic test_deep_sp1_window();
    int attempts = 80;
    int windows;
    int separating;
    void'($value$plusargs("ATTEMPTS=%d", attempts));
    $display("deep sp1 window: a hand-over needs %0d cells in admission's view, above the floor window of %0d",
             RESERVE_CELLS_LEAST + HANDOVER_CELLS_DOC + 1, RESERVE_CELLS_LEAST + MAX_FRAME_CELLS);
    claims_at_floor("deep sp1 window", 1'b1, attempts, windows, separating);
  endtask

  initial begin
    known_tests.push_back("deep_sp1_window");
    known_tests.push_back("deep_sp2_paused");
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_sp1_window") begin
      test_deep_sp1_window();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_sp2_paused") begin
      test_deep_sp2_paused();
      report();
    end
  end
