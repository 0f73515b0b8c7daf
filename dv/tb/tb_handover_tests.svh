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

  // Many entries and exits: random local pauses of classes 1 to 3, random
  // sizes at 80% load, 500 ns reads and 20% backpressure, order and
  // exactly-once on every frame through the model
  task automatic test_handover_churn();
    int     frames = 6000;
    longint entries = 0;
    longint exits = 0;
    void'($value$plusargs("FRAMES=%d", frames));
    deep_setup();
    for (int c = 0; c < NUM_CLASSES; c++) set_spill_cells(c, 300, 200);
    apb_sync();
    // Three classes share the load, so each sees steady traffic and leaves
    // spill mode by hand-over rather than after a gap
    u_span.load_percent = 80;
    send_frames(PORT_SPAN, frames, 60, MAX_FRAME_BYTES, 8'h0E);
    send_frames(PORT_LOCAL, frames / 4, 60, 1500, 8'hFF);
    pause_times = '{1000, 2000, 5000, 20000, 20000};
    random_pauses_on = 1'b1;
    fork
      random_pauses(PORT_LOCAL, 2000, 12000, 8'h0E);
    join_none
    while (u_span.pending() > 0 && now < watchdog_cycles - 400_000) wait_cycles(500);
    random_pauses_on = 1'b0;
    wait_cycles(10);
    u_local.send_pfc(8'hFF, all_times(0));
    drain(400_000);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      entries += spill_entries[c];
      exits += spill_exits[c];
    end
    print_hbm("handover churn");
    $display("handover churn: %0d spill entries and %0d exits over %0d classes", entries, exits, NUM_CLASSES);
    if (exits < 16) tb_error($sformatf("only %0d exits from spill mode", exits));
    if (entries != exits) tb_error($sformatf("%0d entries against %0d exits at the end", entries, exits));
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  // Spill episodes that end within a few cycles of their entry: the class
  // entered at one SOF and was handed over at the next
  localparam int SHORT_EPISODE_CYCLES = 8;
  longint spill_entry_cycle[NUM_CLASSES];
  longint short_episodes = 0;
  longint busy_exits = 0;  // exits with the next SOF of the class close behind

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (dut.status.spill_mode[c] && !spill_mode_seen[c]) spill_entry_cycle[c] = now;
        if (!dut.status.spill_mode[c] && spill_mode_seen[c] && now - spill_entry_cycle[c] <= SHORT_EPISODE_CYCLES)
          short_episodes++;
      end
    end
  end

  // Ingress runs at 90% and local TX moves between line rate and half to
  // three quarters of it, so pool B use of the class rises and falls around
  // its spill threshold. A beat is twice the bytes a cycle of line rate, so
  // tready must be low in 62 to 75% of cycles to cost that much.
  bit hover_on = 1'b0;

  task automatic hover_egress();
    while (hover_on) begin
      u_local.u_sink.stall_percent = ($urandom_range(1) == 0) ? 0 : $urandom_range(62, 75);
      wait_cycles($urandom_range(500, 4000));
    end
    u_local.u_sink.stall_percent = 0;
  endtask

  // Ordering finding 5 (join request and a frame on the staging input) and
  // finding 6 (join before the append of the last older frame). Class 2 alone
  // at line rate, spill and refill targets of 200 and 160 cells, small frames.
  // Entries, hand-overs and re-entries follow each other at frame boundaries.
  // The cycle of each case is not observable at the ports, so the tests count
  // the spill episodes and leave the check to the model and the assertions.
  task automatic test_handover_directed(bit after_entry);
    int     frames = 12_000;
    longint entries0;
    longint exits0;
    longint short0;
    void'($value$plusargs("FRAMES=%d", frames));
    deep_setup();
    set_spill_cells(2, 200, 160);
    apb_sync();
    entries0 = spill_entries[2];
    exits0 = spill_exits[2];
    short0 = short_episodes;
    if (!after_entry) begin
      // One pause first, so the class starts with a ring to drain
      u_local.send_pfc(8'h04, one_time(2, 2000));
    end
    u_span.load_percent = 90;
    for (int i = 0; i < frames; i++)
      u_span.queue_frame(new_frame(DIR_S2L, after_entry ? $urandom_range(60, 64) : $urandom_range(60, 130), 2));
    // The pause reaction bound needs local TX at line rate, so the stalls
    // start after the pause has run out
    if (!after_entry) wait_cycles(6000);
    hover_on = 1'b1;
    fork
      hover_egress();
    join_none
    while (u_span.pending() > 0 && now < watchdog_cycles - 200_000) wait_cycles(500);
    hover_on = 1'b0;
    drain(300_000);
    print_hbm(after_entry ? "handover after entry" : "handover join before append");
    $display("%s: %0d entries, %0d exits, %0d episodes of %0d cycles or less",
             after_entry ? "handover after entry" : "handover join before append", spill_entries[2] - entries0,
             spill_exits[2] - exits0, short_episodes - short0, SHORT_EPISODE_CYCLES);
    if (spill_exits[2] - exits0 < 10) tb_error($sformatf("only %0d exits of class 2", spill_exits[2] - exits0));
    if (after_entry && short_episodes == short0) tb_error("no hand-over at the SOF after an entry");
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
