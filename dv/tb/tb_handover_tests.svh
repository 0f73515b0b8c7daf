  // SPILL HAND-OVER UNDER STEADY TRAFFIC

  // Spill bit edges per class, from the status every cycle
  logic [NUM_CLASSES-1:0] spill_mode_seen = '0;
  longint                 spill_entries[NUM_CLASSES];
  longint                 spill_exits[NUM_CLASSES];
  longint                 spill_exit_cycle[NUM_CLASSES];

  initial foreach (spill_entries[c]) begin
    spill_entries[c] = 0;
    spill_exits[c] = 0;
    spill_exit_cycle[c] = -1;
  end

  always @(posedge clk) begin
    if (!rst_n) spill_mode_seen <= '0;
    else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (dut.status.spill_mode[c] && !spill_mode_seen[c]) spill_entries[c]++;
        if (!dut.status.spill_mode[c] && spill_mode_seen[c]) begin
          spill_exits[c]++;
          spill_exit_cycle[c] = now;
        end
      end
      spill_mode_seen <= dut.status.spill_mode;
    end
  end

  function automatic void queue_steady(int count, int len, int prio);
    for (int i = 0; i < count; i++) begin
      int size = (len > 0) ? len : random_length(60, MAX_FRAME_BYTES);
      u_span.queue_frame(new_frame(DIR_S2L, size, prio));
    end
  endfunction

  // One local pause spills class 3 under steady 60% load of one frame size
  // (0 for a random mix). The class must leave spill mode once its ring has
  // drained, then write nothing to HBM with the spill clock almost always off.
  task automatic test_handover_steady(int len);
    int         window = 50_000;
    int         cls = 3;
    longint     pause_end;
    longint     start;
    longint     written;
    longint     gated = 0;
    longint     spilled_at_exit;
    longint     spilled_end;
    real        per_frame;
    int         frames;
    gtm_frame   xon;
    string      label = (len > 0) ? $sformatf("%0d-byte", len) : "mixed";
    void'($value$plusargs("WINDOW=%d", window));
    deep_setup();
    u_span.load_percent = 60;

    // Enough frames at 60% load for the pause, the catch-up and the window
    per_frame = wire_cycles((len > 0) ? len : 2100, RATE_100G) / 0.6;
    frames = int'(real'(window + 160_000) / per_frame);
    u_local.send_pfc(8'(1 << cls), one_time(cls, 65535));
    wait_cycles(300);
    queue_steady(frames, len, cls);
    start = now;
    while (!dut.status.spill_mode[cls] && now - start < 100_000) @(posedge clk);
    if (!dut.status.spill_mode[cls]) begin
      tb_error("class 3 never spilled under the pause");
      return;
    end
    wait_hbm_writes(u_hbm.write_bursts + 4, 20_000);
    wait_cycles(2000);

    // Pause ends at the tlast of the XON, traffic keeps coming
    xon = pfc_ref[pfc_key(u_local.src_mac, 8'(1 << cls), one_time(cls, 0))].copy();
    u_local.queue_raw(xon);
    while (xon.eof_cycle == 0) @(posedge clk);
    pause_end = xon.eof_cycle;
    while (dut.status.spill_mode[cls] && now - pause_end < 150_000) @(posedge clk);
    if (dut.status.spill_mode[cls]) begin
      tb_error($sformatf("class 3 (%s frames) still spilling %0d cycles after the pause ended", label,
                         now - pause_end));
    end else
      $display("handover %s: spill bit clear %0d cycles (%0.1f us) after the pause ended", label, now - pause_end,
               real'(now - pause_end) * CYCLE_NS / 1000.0);

    // Window of steady traffic after the exit
    read_class_counter(CNT_SPILL_FRAMES, cls, spilled_at_exit);
    written = u_hbm.bytes_written;
    start = now;
    while (now - start < window) begin
      @(posedge clk);
      if (dut.spill_clk_en) gated++;
    end
    read_class_counter(CNT_SPILL_FRAMES, cls, spilled_end);
    $display("handover %s: over %0d cycles after the exit, %0d bytes to HBM, %0d frames spilled, spill clock on in %0d cycles (%0.2f%%), %0d entries and %0d exits",
             label, window, u_hbm.bytes_written - written, spilled_end - spilled_at_exit, gated,
             100.0 * real'(gated) / real'(window), spill_entries[cls], spill_exits[cls]);
    if (u_hbm.bytes_written != written)
      tb_error($sformatf("%0d bytes written to HBM after the exit", u_hbm.bytes_written - written));
    if (gated * 100 >= longint'(window))
      tb_error($sformatf("spill clock on in %0d of %0d cycles after the exit", gated, window));
    if (u_span.pending() == 0) tb_error("the steady traffic ended inside the window");

    // Frames not yet handed to the port are dropped from the partner's queues
    for (int p = 0; p <= NUM_PRIOS; p++) u_span.gen_q[p].delete();
    drain(300_000);
    print_hbm({"handover ", label});
    check_class_counters(1'b1);
    check_idle();
  endtask

  // HAND-OVER EVENTS AT THE UNIT BOUNDARIES
  // A hand-over toggles admission's epoch of the class and its join toggles
  // pool B's. Sampled at the falling edge, so every net holds its value for
  // the cycle.
  longint                 handovers[NUM_CLASSES];
  longint                 joins[NUM_CLASSES];
  int                     wr1_unappended[NUM_CLASSES];  // writer-1 frames past EOF, not yet appended
  logic [NUM_CLASSES-1:0] append_wait = '0;
  logic [NUM_CLASSES-1:0] adm_epoch_q = '0;
  logic [NUM_CLASSES-1:0] pb_epoch_q = '0;
  longint                 older_sof_late = 0;      // older-epoch SOF at staging after the hand-over
  longint                 join_before_append = 0;  // join ahead of the append of an ended writer-1 frame
  longint                 wr0_before_append = 0;   // writer-0 SOF of the class inside that gap

  initial foreach (handovers[c]) begin
    handovers[c] = 0;
    joins[c] = 0;
    wr1_unappended[c] = 0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      append_wait = '0;
      foreach (wr1_unappended[c]) wr1_unappended[c] = 0;
    end else begin
      if (dut.pb_wr1_append.valid) begin
        int c;
        c = int'(dut.pb_wr1_append.cls);
        if (wr1_unappended[c] > 0) wr1_unappended[c]--;
        if (wr1_unappended[c] == 0) append_wait[c] = 1'b0;
      end

      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (dut.spill_epoch[c] != adm_epoch_q[c]) handovers[c]++;
        if (dut.pb_epoch[c] != pb_epoch_q[c]) begin
          joins[c]++;
          if (wr1_unappended[c] > 0) begin
            join_before_append++;
            append_wait[c] = 1'b1;
          end
        end
      end

      if (dut.spill_in_valid && dut.spill_in_beat.sof
          && dut.spill_in_beat.epoch != dut.spill_epoch[dut.spill_in_beat.cls])
        older_sof_late++;
      if (dut.pb_wr0_valid && dut.pb_wr0_beat.sof && append_wait[dut.pb_wr0_beat.cls]) begin
        wr0_before_append++;
        append_wait[dut.pb_wr0_beat.cls] = 1'b0;
      end
      if (dut.pb_wr1_valid && dut.pb_wr1_ready && dut.pb_wr1_beat.eof) wr1_unappended[dut.pb_wr1_beat.cls]++;
    end
    adm_epoch_q = dut.spill_epoch;
    pb_epoch_q = dut.pb_epoch;
  end

  function automatic void print_handovers(string label, logic [7:0] mask);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!mask[c]) continue;
      $display("%s: class %0d: %0d entries, %0d exits, %0d hand-overs, %0d joins", label, c, spill_entries[c],
               spill_exits[c], handovers[c], joins[c]);
    end
  endfunction

  // Many entries and exits: random local pauses on classes 0 to 3 while each
  // carries a quarter of a 70% load of random sizes, with 500 ns reads and 20%
  // backpressure, order and exactly-once on every frame through the model.
  // Pauses of at most 5,000 quanta leave every class time to catch up
  // between them, so most exits are hand-overs under traffic.
  task automatic test_handover_churn();
    int     frames = 3000;
    int     load = 70;
    int     gap_max = 8000;
    longint entries = 0;
    longint exits = 0;
    longint handed = 0;
    longint joined = 0;
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("LOAD=%d", load));
    void'($value$plusargs("GAP_MAX=%d", gap_max));
    deep_setup();
    for (int c = 0; c < NUM_CLASSES; c++) set_spill_cells(c, 300, 200);
    apb_sync();
    u_span.load_percent = load;
    send_frames(PORT_SPAN, frames, 60, MAX_FRAME_BYTES, 8'h0F);
    send_frames(PORT_LOCAL, frames / 4, 60, 1500, 8'hFF);
    pause_times = '{500, 1000, 2000, 2000, 5000};
    random_pauses_on = 1'b1;
    fork
      random_pauses(PORT_LOCAL, 2000, gap_max, 8'h0F);
    join_none
    while (u_span.pending() > 0 && now < watchdog_cycles - 400_000) wait_cycles(500);
    random_pauses_on = 1'b0;
    wait_cycles(10);
    u_local.send_pfc(8'hFF, all_times(0));
    drain(400_000);

    for (int c = 0; c < NUM_CLASSES; c++) begin
      entries += spill_entries[c];
      exits += spill_exits[c];
      handed += handovers[c];
      joined += joins[c];
    end
    print_hbm("handover churn");
    print_handovers("handover churn", 8'h0F);
    $display("handover churn: %0d spill entries, %0d exits, %0d hand-overs and %0d joins over %0d classes", entries,
             exits, handed, joined, NUM_CLASSES);
    if (exits < 16) tb_error($sformatf("only %0d exits from spill mode", exits));
    if (entries != exits) tb_error($sformatf("%0d entries against %0d exits at the end", entries, exits));
    if (handed != joined) tb_error($sformatf("%0d hand-overs against %0d joins at the end", handed, joined));
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  // Spill episodes that end within a few cycles of their entry: the class
  // entered at one SOF and was handed over at the next
  localparam int SHORT_EPISODE_CYCLES = 8;
  longint spill_entry_cycle[NUM_CLASSES];
  longint short_episodes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (dut.status.spill_mode[c] && !spill_mode_seen[c]) spill_entry_cycle[c] = now;
        if (!dut.status.spill_mode[c] && spill_mode_seen[c] && now - spill_entry_cycle[c] <= SHORT_EPISODE_CYCLES)
          short_episodes++;
      end
    end
  end

  // Ordering finding 5 (an older frame on the staging input as the class is
  // handed over) and finding 6 (a join ahead of the append of the last older
  // frame, with a writer-0 frame of the class in between). Class 2 alone, one
  // frame size range, spill and refill targets at their reset values.
  //
  // Each round slows local TX hard (the sink drops tready in FILL_STALL
  // percent of cycles) under FILL_LOAD until the class is 40 cells below its
  // spill threshold, then eases it to HOVER_STALL, close to the arrival rate,
  // until the class spills and for a random time after. Local TX then runs at
  // line rate under DRAIN_LOAD until the class has left spill mode, every
  // hand-over has joined and it holds at most 64 cells of pool B. The next
  // round starts from an empty ring and crosses the threshold slowly.
  //
  // Finding 5 needs the hand-over SOF in the cycle after the entry SOF, so the
  // far end hands PAIR_PERCENT of its frames to its MAC in pairs. Two short
  // frames then start in consecutive cycles, within the limit of two beats in
  // any three cycles.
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
    int     rounds = 0;
    int     near_cells;
    longint entries0;
    longint exits0;
    longint short0;
    longint handed0;
    longint joined0;
    longint start;
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("FILL_LOAD=%d", fill_load));
    void'($value$plusargs("FILL_STALL=%d", fill_stall));
    void'($value$plusargs("HOVER_STALL=%d", hover_stall));
    void'($value$plusargs("DRAIN_LOAD=%d", drain_load));
    void'($value$plusargs("HOLD_MAX=%d", hold_max));
    void'($value$plusargs("PAIR_PERCENT=%d", pair_percent));
    deep_setup();
    set_spill_cells(cls, 512, 480);
    apb_sync();
    near_cells = 512 - 40;
    entries0 = spill_entries[cls];
    exits0 = spill_exits[cls];
    short0 = short_episodes;
    handed0 = handovers[cls];
    joined0 = joins[cls];
    u_span.pair_percent = pair_percent;
    for (int i = 0; i < frames; i++)
      u_span.queue_frame(new_frame(DIR_S2L, after_entry ? $urandom_range(60, 64) : $urandom_range(60, 130), cls));

    while (u_span.pending() > 0 && now < watchdog_cycles - 200_000) begin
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
    drain(300_000);

    print_hbm(label);
    $display("%s: %0d rounds, %0d entries, %0d exits, %0d hand-overs, %0d joins, %0d episodes of %0d cycles or less",
             label, rounds, spill_entries[cls] - entries0, spill_exits[cls] - exits0, handovers[cls] - handed0,
             joins[cls] - joined0, short_episodes - short0, SHORT_EPISODE_CYCLES);
    $display("%s: %0d older SOFs at staging after their hand-over, %0d joins ahead of an append, %0d of them with a writer-0 SOF of the class before that append",
             label, older_sof_late, join_before_append, wr0_before_append);
    if (spill_exits[cls] - exits0 < 10) tb_error($sformatf("only %0d exits of class %0d", spill_exits[cls] - exits0, cls));
    if (handovers[cls] - handed0 != joins[cls] - joined0)
      tb_error($sformatf("%0d hand-overs against %0d joins at the end", handovers[cls] - handed0, joins[cls] - joined0));
    if (after_entry) begin
      if (short_episodes == short0) tb_error("no hand-over at the SOF after an entry");
      if (older_sof_late == 0) tb_error("no older frame reached staging after its class was handed over");
    end else if (wr0_before_append == 0) begin
      tb_error("no writer-0 frame started between a join and the append of the last older frame");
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

  initial begin
    wait (test_started);
    if (test_name inside {"handover_60", "handover_65", "handover_300", "handover_1500", "handover_9212", "handover_mix"}) begin
      test_handover_steady(test_name == "handover_mix" ? 0 : test_name.substr(9, test_name.len() - 1).atoi());
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "handover_churn") begin
      test_handover_churn();
      report();
    end
  end

  string handover_test_names[$] = '{"handover_60", "handover_65", "handover_300", "handover_1500", "handover_9212",
                                    "handover_mix", "handover_churn", "handover_after_entry",
                                    "handover_join_before_append"};
