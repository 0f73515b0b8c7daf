  // HAND-OVER ORDERING CASES
  // Ordering finding 5 (an older frame on the staging input as the class is
  // handed over) and finding 6 (a join while a writer-1 frame of the class has
  // ended and is not yet appended). Class 2 alone, one frame size range, spill
  // and refill targets at their reset values.
  //
  // Each round slows local TX hard (the sink drops tready in FILL_STALL
  // percent of cycles) under FILL_LOAD until the class is 40 cells below its
  // spill threshold, then eases it to HOVER_STALL, close to the arrival rate,
  // until the class spills and for a random time after. Local TX then runs at
  // line rate under DRAIN_LOAD until the class has left spill mode, every
  // hand-over has joined and it holds at most 64 cells of pool B. The next
  // round starts from an empty ring and crosses the threshold slowly. After
  // the rounds the class carries a steady 60% load for the window from its
  // last join.
  //
  // Finding 5 needs the hand-over SOF in the cycle after the entry SOF, so the
  // far end hands PAIR_PERCENT of its frames to its MAC in pairs. Two short
  // frames then start in consecutive cycles, within the limit of two beats in
  // any three cycles.
  //
  // The case of finding 6 cannot arise, because the join waits for the
  // append of the last older frame. The monitor flags a join of any class
  // while a writer-1 frame of that class has had its EOF beat and not its
  // append, in every hand-over test, so this test only needs the joins.
  localparam int CASE_MIN_JOINS = 40;

  task automatic test_handover_directed(bit after_entry);
    string  label = after_entry ? "handover after entry" : "handover join before append";
    int     cls = 2;
    int     frames = 12_000;
    int     fill_load = 90;
    int     fill_stall = 85;
    int     hover_stall = 70;
    int     drain_load = 50;
    int     hold_max = after_entry ? 1000 : 3000;
    int     pair_percent = after_entry ? 50 : 0;
    int     window = HANDOVER_WINDOW;
    int     max_len = after_entry ? 64 : 130;
    int     rounds = 0;
    int     near_cells;
    longint entries0;
    longint exits0;
    longint short0;
    longint handed0;
    longint joined0;
    longint start;
    bit     joined;
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("FILL_LOAD=%d", fill_load));
    void'($value$plusargs("FILL_STALL=%d", fill_stall));
    void'($value$plusargs("HOVER_STALL=%d", hover_stall));
    void'($value$plusargs("DRAIN_LOAD=%d", drain_load));
    void'($value$plusargs("HOLD_MAX=%d", hold_max));
    void'($value$plusargs("PAIR_PERCENT=%d", pair_percent));
    void'($value$plusargs("WINDOW=%d", window));
    handover_start(1'b1);
    set_targets(cls, 512, 480);
    apb_sync();
    near_cells = 512 - 40;
    entries0 = spill_entries[cls];
    exits0 = spill_exits[cls];
    short0 = short_episodes;
    handed0 = handovers[cls];
    joined0 = joins[cls];
    u_span.pair_percent = pair_percent;
    for (int i = 0; i < frames; i++)
      u_span.queue_frame(new_frame(DIR_S2L, $urandom_range(60, max_len), cls));

    while (u_span.pending() > 0 && now < watchdog_cycles - window - 500_000) begin
      // Fill
      u_span.load_percent = fill_load;
      u_local.u_sink.stall_percent = fill_stall;
      start = now;
      while (int'(dut.pb_class_cells[cls]) < near_cells && !dut.spill_mode[cls] && u_span.pending() > 0
             && now - start < 100_000)
        @(posedge clk);
      u_local.u_sink.stall_percent = hover_stall;
      while (!dut.spill_mode[cls] && u_span.pending() > 0 && now - start < 100_000) @(posedge clk);
      wait_cycles($urandom_range(hold_max));

      // Drain
      u_local.u_sink.stall_percent = 0;
      u_span.load_percent = drain_load;
      start = now;
      while ((dut.spill_mode[cls] || dut.pb_epoch[cls] != dut.spill_epoch[cls]
              || int'(dut.pb_class_cells[cls]) > 64) && u_span.pending() > 0 && now - start < 100_000)
        @(posedge clk);
      rounds++;
    end
    u_local.u_sink.stall_percent = 0;
    u_span.pair_percent = 0;

    // Steady load from the last join
    stop_offered_load();
    u_span.load_percent = 60;
    queue_steady(frames_for(window + 200_000, real'(60 + max_len) / 2.0, 60), 60, max_len, 8'(1 << cls));
    wait_joined(label, 8'(1 << cls), 200_000, joined);
    if (joined) begin
      $display("%s: class %0d out of spill mode and joined at cycle %0d, last join at %0d", label, cls, now,
               join_cycle[cls]);
      hold_window(label, window);
    end
    stop_offered_load();
    drain(300_000);

    print_hbm(label);
    $display("%s: %0d rounds, %0d entries, %0d exits, %0d hand-overs, %0d joins, %0d episodes of %0d cycles or less",
             label, rounds, spill_entries[cls] - entries0, spill_exits[cls] - exits0, handovers[cls] - handed0,
             joins[cls] - joined0, short_episodes - short0, SHORT_EPISODE_CYCLES);
    $display("%s: %0d older SOFs at staging after their hand-over, %0d frames decoded from HBM", label, older_sof_late,
             hbm_frames.size());
    $display("%s: %0d entries while the entry level was raised, %0d of them below it", label, raised_entries,
             low_entries);
    $display("%s: %0d joins while a writer-1 frame of the class waited for its append; %0d joins within %0d cycles of a writer-1 EOF of the class, least %0d cycles from that EOF and %0d from the last append",
             label, join_before_append, joins_near_eof, JOIN_NEAR_CYCLES, least_eof_to_join, least_append_to_join);
    if (spill_exits[cls] - exits0 < 10) tb_error($sformatf("only %0d exits of class %0d", spill_exits[cls] - exits0, cls));
    if (handovers[cls] - handed0 != joins[cls] - joined0)
      tb_error($sformatf("%0d hand-overs against %0d joins at the end", handovers[cls] - handed0, joins[cls] - joined0));
    if (after_entry) begin
      if (short_episodes == short0) tb_error("no hand-over at the SOF after an entry");
      if (older_sof_late == 0) tb_error("no older frame reached staging after its class was handed over");
    end else begin
      if (joins[cls] - joined0 < CASE_MIN_JOINS)
        tb_error($sformatf("only %0d joins of class %0d, %0d needed", joins[cls] - joined0, cls, CASE_MIN_JOINS));
      if (joins_near_eof == 0) tb_error("no join came within a few cycles of a writer-1 EOF of its class");
    end
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  initial begin
    wait (test_started);
    if (test_name inside {"handover_after_entry", "handover_join_before_append"}) begin
      test_handover_directed(test_name == "handover_after_entry");
      report();
    end
  end

  string handover_case_tests[$] = '{"handover_after_entry", "handover_join_before_append"};
