  // SPILL EXIT BY HAND-OVER

  string handover_case_tests[$] = '{"handover_exit_60", "handover_exit_65", "handover_exit_300",
                                    "handover_exit_1500", "handover_exit_9212"};

  localparam int HANDOVER_PAUSE_CYCLES = 20_000;
  localparam int HANDOVER_WINDOW_CYCLES = 200_000;
  localparam int HANDOVER_EXIT_LIMIT = 300_000;

  // After one local pause of class 0 under a steady 60% load of frames of one
  // size, the class must leave spill mode, and over the next 200,000 cycles
  // write nothing to HBM with the spill clock enabled in under 1% of cycles.
  // The pause ends when its XON is queued at the local partner.
  task automatic test_handover_exit(int len);
    int unsigned seqs[$];
    longint      frames;
    longint      released;
    longint      exit_at;
    longint      hbm_before;
    longint      enabled;
    int          entries;
    logic        mode_prev;

    deep_setup();
    u_span.load_percent = 60;
    frames = longint'(real'(HANDOVER_PAUSE_CYCLES + HANDOVER_EXIT_LIMIT / 4 + HANDOVER_WINDOW_CYCLES)
                      * 31.25 * 0.6 / real'(len + 24)) + 50;
    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(300);
    send_class(int'(frames), len, len, 0, seqs);
    wait_cycles(HANDOVER_PAUSE_CYCLES);
    if (!dut.spill_mode[0]) tb_error("class 0 did not enter spill mode during the pause");
    u_local.send_pfc(8'h01, one_time(0, 0));
    released = now;

    exit_at = -1;
    while (exit_at < 0 && now < released + HANDOVER_EXIT_LIMIT) begin
      @(posedge clk);
      if (!dut.spill_mode[0]) exit_at = now;
    end
    if (exit_at < 0) begin
      tb_error($sformatf("class 0 still in spill mode %0d cycles after the pause", HANDOVER_EXIT_LIMIT));
    end else begin
      hbm_before = u_hbm.bytes_written;
      enabled = 0;
      entries = 0;
      mode_prev = 1'b0;
      repeat (HANDOVER_WINDOW_CYCLES) begin
        @(posedge clk);
        if (dut.spill_clk_en) enabled++;
        if (dut.spill_mode[0] && !mode_prev) entries++;
        mode_prev = dut.spill_mode[0];
      end
      if (u_span.pending() == 0) tb_error("the offered load ended inside the measurement window");
      $display("hand-over exit %0d bytes: left spill mode %0d cycles after the pause, then in %0d cycles %0d bytes to HBM, %0d spill entries, spill clock enabled in %0d cycles (%0.3f%%)",
               len, exit_at - released, HANDOVER_WINDOW_CYCLES, u_hbm.bytes_written - hbm_before, entries,
               enabled, 100.0 * real'(enabled) / real'(HANDOVER_WINDOW_CYCLES));
      if (u_hbm.bytes_written != hbm_before)
        tb_error($sformatf("%0d bytes written to HBM at 60%% load after the exit", u_hbm.bytes_written - hbm_before));
      if (enabled * 100 >= HANDOVER_WINDOW_CYCLES)
        tb_error("spill clock enabled in 1% of cycles or more at 60% load after the exit");
    end
    // frames not yet launched are dropped, none on the fiber or the port
    for (int p = 0; p <= NUM_PRIOS; p++) u_span.gen_q[p].delete();
    print_hbm("hand-over exit");
    drain(400_000);
    check_counters();
    check_idle();
  endtask

  initial begin
    wait (test_started);
    if (test_name.substr(0, 13) == "handover_exit_") begin
      test_handover_exit(test_name.substr(14, test_name.len() - 1).atoi());
      report();
    end
  end
