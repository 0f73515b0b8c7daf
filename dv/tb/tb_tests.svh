  // TESTS

  // Sends random PFC frames from a partner until stopped. Times come from the
  // scapy case file, so they are limited to its set.
  bit random_pauses_on = 1'b0;
  int pause_times[5] = '{100, 200, 500, 1000, 2000};

  task automatic random_pauses(int port, int min_gap, int max_gap, logic [7:0] prio_mask);
    while (random_pauses_on) begin
      int prio;
      wait_cycles($urandom_range(min_gap, max_gap));
      if (!random_pauses_on) break;
      do prio = $urandom_range(NUM_PRIOS - 1); while (!prio_mask[prio]);
      if (port == PORT_LOCAL) u_local.send_pfc(8'(1 << prio), one_time(prio, pause_times[$urandom_range(4)]));
      else u_span.send_pfc(8'(1 << prio), one_time(prio, pause_times[$urandom_range(4)]));
    end
  endtask

  task automatic test_smoke();
    start_test();
    shallow_s2l();
    apb_sync();
    send_frames(PORT_LOCAL, 24, 60, 1500, 8'hFF, 10);
    send_frames(PORT_SPAN, 24, 60, 1500, 8'hFF, 10);
    drain(100_000);
    check_counters();
    check_idle();
  endtask

  task automatic test_registers();
    logic [31:0] value;
    start_test();
    expect_reg("ID", REG_ID, 32'hFFFF_FFFF, ID_VALUE);
    expect_reg("S2L_HEADROOM", 16'h0620, 32'hFFFF_FFFF, 32'd12_284_816);
    check_idle();
    u_apb.read(16'h0ffc, value, 1'b1);
    u_apb.write(REG_ID, 32'h0, 1'b1);
    u_apb.write(REG_PORT_BASE[PORT_LOCAL] + PORT_PAUSE_TIME, 32'd511, 1'b1);
    expect_reg("LOCAL_PAUSE_TIME", REG_PORT_BASE[PORT_LOCAL] + PORT_PAUSE_TIME, 32'hFFFF, 32'hFFFF);
    u_apb.write(REG_LOCAL_RATE, 32'd3, 1'b1);
    expect_reg("LOCAL_RATE", REG_LOCAL_RATE, 32'h3, 32'h2);
    set_pause_time(PORT_SPAN, 512);
    apb_sync();
    expect_reg("SPAN_PAUSE_TIME", REG_PORT_BASE[PORT_SPAN] + PORT_PAUSE_TIME, 32'hFFFF, 32'd512);
    set_span_km(10);
    apb_sync();
    wait_cycles(16);
    expect_reg("S2L_HEADROOM", 16'h0620, 32'hFFFF_FFFF, 32'(10 * KM_RTT_BYTES + HDRM_FRAMES_BYTES + 16384));
  endtask

  // Back-to-back APB transfers, with no idle cycle between them
  task automatic test_apb_back_to_back();
    logic [31:0] value;
    start_test();
    u_apb.idle_cycles = 0;
    set_pause_time(PORT_LOCAL, 1024);
    set_pause_time(PORT_SPAN, 2048);
    set_span_km(7);
    apb_sync();
    expect_reg("LOCAL_PAUSE_TIME", REG_PORT_BASE[PORT_LOCAL] + PORT_PAUSE_TIME, 32'hFFFF, 32'd1024);
    expect_reg("SPAN_PAUSE_TIME", REG_PORT_BASE[PORT_SPAN] + PORT_PAUSE_TIME, 32'hFFFF, 32'd2048);
    expect_reg("S2L_SPAN_KM", REG_ADM_BASE[DIR_S2L] + ADM_SPAN_KM, 32'hFF, 32'd7);
    expect_reg("ID", REG_ID, 32'hFFFF_FFFF, ID_VALUE);
  endtask

  // Line rate both ways, all sizes, random pauses from both partners
  task automatic test_line_rate();
    int frames = 400;
    void'($value$plusargs("FRAMES=%d", frames));
    start_test();
    shallow_s2l();
    apb_sync();
    send_frames(PORT_LOCAL, frames, 60, MAX_FRAME_BYTES, 8'hFF, 10);
    send_frames(PORT_SPAN, frames, 60, MAX_FRAME_BYTES, 8'hFF, 10);
    // Longer pauses than the other tests, so the pools reach XOFF
    pause_times = '{500, 1000, 2000, 5000, 20000};
    random_pauses_on = 1'b1;
    fork
      random_pauses(PORT_LOCAL, 1000, 6000, 8'hFF);
      random_pauses(PORT_SPAN, 1000, 6000, 8'hFF);
    join_none
    while (u_local.pending() + u_span.pending() > 0 && now < watchdog_cycles - 60_000) wait_cycles(100);
    random_pauses_on = 1'b0;
    wait_cycles(10);
    u_local.send_pfc(8'hFF, all_times(0));
    u_span.send_pfc(8'hFF, all_times(0));
    print_throughput("line rate");
    $display("line rate: PFC sent %0d on local TX and %0d on span TX, highest use %0d cells and %0d bytes",
             model.tx_pfc[PORT_LOCAL], model.tx_pfc[PORT_SPAN], model.max_l2s_total, model.max_s2l_total);
    drain(200_000);
    check_counters();
    check_idle();
  endtask

  // Span pause fills pool A, the local switch gets XOFF, refreshes, then XON
  task automatic test_span_pause_xoff();
    start_test();
    shallow_s2l();
    set_pause_time(PORT_LOCAL, 2048);
    apb_sync();
    u_span.send_pfc(8'h04, one_time(2, 65535));
    wait_cycles(200);
    send_frames(PORT_LOCAL, 400, 1000, 1000, 8'h04);
    wait_cycles(25_000);
    if (u_local.xoff_frames[2] < 5)
      tb_error($sformatf("local switch saw %0d XOFF frames for priority 2, expected 5 or more",
                         u_local.xoff_frames[2]));
    if (u_local.xon_frames[2] != 0) tb_error("XON sent while pool A was held");
    u_span.send_pfc(8'h04, one_time(2, 0));
    drain(100_000);
    if (u_local.xon_frames[2] != 1)
      tb_error($sformatf("local switch saw %0d XON frames for priority 2, expected 1", u_local.xon_frames[2]));
    if (model.pfc_scapy_matches[PORT_LOCAL] != model.tx_pfc[PORT_LOCAL])
      tb_error($sformatf("%0d of %0d PFC frames matched scapy", model.pfc_scapy_matches[PORT_LOCAL],
                         model.tx_pfc[PORT_LOCAL]));
    check_counters();
    check_idle();
  endtask

  // Lossy flood next to lossless traffic (R14)
  task automatic test_lossy_flood();
    start_test();
    shallow_s2l();
    set_lossless(DIR_L2S, 8'h3F);
    set_lossless(DIR_S2L, 8'h3F);
    apb_sync();
    // Lossy frames dropped inside the block are unknown to the model until
    // later, so its use counts are too high for the XOFF prediction here.
    model.check_xoff_prediction = 1'b0;
    // A beat is 64 bytes against 31.25 bytes a cycle, so tready must be low
    // in three cycles of four to bring the port to about half its rate.
    u_span.u_sink.stall_percent = 75;
    u_local.u_sink.stall_percent = 75;
    send_frames(PORT_LOCAL, 300, 60, 1500, 8'h3F);
    send_frames(PORT_LOCAL, 900, 60, 1500, 8'hC0);
    send_frames(PORT_SPAN, 300, 60, 1500, 8'h3F);
    send_frames(PORT_SPAN, 900, 60, 1500, 8'hC0);
    while (u_local.pending() + u_span.pending() > 0 && now < watchdog_cycles - 60_000) wait_cycles(100);
    u_span.u_sink.stall_percent = 0;
    u_local.u_sink.stall_percent = 0;
    drain(100_000);
    if (model.total_lossy_drops(DIR_L2S) == 0 || model.total_lossy_drops(DIR_S2L) == 0)
      tb_error("the flood caused no lossy drop");
    check_counters();
    check_idle();
  endtask

  // Errored, runt and giant frames and MAC control frames on both ports
  task automatic test_bad_frames();
    start_test();
    shallow_s2l();
    apb_sync();
    for (int port = 0; port < 2; port++) begin
      int dir = (port == PORT_LOCAL) ? DIR_L2S : DIR_S2L;
      for (int i = 0; i < 60; i++) begin
        gtm_frame f;
        int kind = $urandom_range(7);
        case (kind)
          0: f = new_frame(dir, $urandom_range(14, 59), -1);
          1: f = new_frame(dir, (i % 2) ? 9213 : $urandom_range(9214, 12000), -1);
          2: begin
            f = new_frame(dir, random_length(60, 9212), -1);
            f.err = 1'b1;
          end
          3: f = ctl_ref[(port == PORT_LOCAL) ? $urandom_range(2) : 3 + $urandom_range(2)].copy();
          4: begin
            logic [47:0] src = (port == PORT_LOCAL) ? 48'h02_00_00_00_00_0A : 48'h02_00_00_00_00_0B;
            f = pfc_ref[pfc_key(src, 8'h01, one_time(0, 100))].copy();
            f.err = 1'b1;
          end
          5: f = new_frame(dir, (i % 2) ? 9212 : 60, -1);
          default: f = new_frame(dir, random_length(60, 9212), -1);
        endcase
        if (port == PORT_LOCAL) u_local.queue_frame(f);
        else u_span.queue_frame(f);
      end
    end
    drain(200_000);
    if (model.runts[0] == 0 || model.giants[0] == 0 || model.rx_errs[0] == 0 || model.mac_ctrl[0] == 0)
      tb_error("the local stream lacked a kind of bad frame");
    check_counters();
    check_idle();
  endtask

  // The tests below read the block's pause status, which the netlist does not
  // keep, so the netlist build leaves them out.
`ifndef GTM_NETLIST
  // Pause reaction and timer accuracy at one local rate
  task automatic pause_once(int prio, int quanta, int cls);
    gtm_frame f;
    longint   expected;
    longint   fall;
    real      q = quantum_cycles(model.cfg.local_rate);
    f = pfc_ref[pfc_key(48'h02_00_00_00_00_0A, 8'(1 << prio), one_time(prio, quanta))].copy();
    u_local.queue_raw(f);
    while (f.eof_cycle == 0) @(posedge clk);
    while (!dut.status.local_pause[cls] && now < f.eof_cycle + 16) @(posedge clk);
    if (!dut.status.local_pause[cls]) begin
      tb_error($sformatf("class %0d not paused 16 cycles after the PFC", cls));
      return;
    end
    while (dut.status.local_pause[cls]) @(posedge clk);
    fall = now;
    expected = f.eof_cycle + longint'(real'(quanta) * q);
    $display("pause of %0d quanta: released %0d cycles after tlast, %0d expected", quanta,
             fall - f.eof_cycle, expected - f.eof_cycle);
    if (real'(fall) < real'(expected) - q - 4.0 || real'(fall) > real'(expected) + q + 4.0)
      tb_error($sformatf("pause of %0d quanta released at %0d, expected %0d within one quantum", quanta,
                         fall - f.eof_cycle, expected - f.eof_cycle));
  endtask

  task automatic test_pause_react(gtm_rate_e rate);
    start_test();
    shallow_s2l();
    set_local_rate(rate);
    apb_sync();
    send_frames(PORT_SPAN, 3000, 60, 300, 8'h0F);
    send_frames(PORT_LOCAL, 600, 60, 1500, 8'hFF);
    wait_cycles(3000);
    for (int i = 0; i < 8; i++) begin
      wait_cycles($urandom_range(200, 2000));
      pause_once(1, pause_times[$urandom_range(4)], 1);
    end
    drain(300_000);
    check_counters();
  endtask

  // Local rate falls from 100 to 25 Gb/s during a pause
  task automatic test_rate_drop();
    gtm_frame f;
    longint   fall;
    real      expected;
    start_test();
    shallow_s2l();
    apb_sync();
    send_frames(PORT_SPAN, 400, 60, 300, 8'h03);
    wait_cycles(1000);
    f = pfc_ref[pfc_key(48'h02_00_00_00_00_0A, 8'h02, one_time(1, 20000))].copy();
    u_local.queue_raw(f);
    while (f.eof_cycle == 0) @(posedge clk);
    wait_cycles(10_000);
    set_local_rate(RATE_25G);
    apb_sync();
    while (dut.status.local_pause[1] && now < f.eof_cycle + 100_000) @(posedge clk);
    fall = now;
    expected = real'(f.eof_cycle) + 20000.0 * quantum_cycles(RATE_100G);
    $display("rate drop: released %0d cycles after tlast, %0.1f expected", fall - f.eof_cycle,
             expected - real'(f.eof_cycle));
    if (real'(fall) < expected - quantum_cycles(RATE_100G) - 4.0
        || real'(fall) > expected + quantum_cycles(RATE_25G) + quantum_cycles(RATE_100G) + 4.0)
      tb_error($sformatf("pause across the rate change released at %0d, expected %0.1f",
                         fall - f.eof_cycle, expected - real'(f.eof_cycle)));
    drain(300_000);
    check_counters();
  endtask

  // PCP maps that are not the identity
  task automatic test_pcp_map();
    int          local_map[NUM_PRIOS] = '{0, 1, 2, 5, 4, 5, 6, 7};
    int          span_map[NUM_PRIOS] = '{1, 0, 2, 6, 4, 5, 3, 7};
    logic [31:0] value;
    start_test();
    shallow_s2l();
    set_pcp_map(PORT_LOCAL, local_map);
    set_pcp_map(PORT_SPAN, span_map);
    set_port_ctrl(PORT_LOCAL, 2, 1'b1, 1'b1);
    set_port_ctrl(PORT_SPAN, 4, 1'b1, 1'b1);
    u_local.untagged_prio = 2;  // local map: priority 2 is the default class 2
    u_span.untagged_prio  = 4;  // span map: priority 4 is the default class 4
    apb_sync();

    // Priority 3 from the far end pauses class 5 on span TX
    send_pfc_wait(PORT_SPAN, 8'h08, one_time(3, 65535));
    wait_cycles(8);
    if (dut.status.span_pause != 8'h20) tb_error($sformatf("span pause %b, expected class 5", dut.status.span_pause));
    reg_read(REG_PAUSE, value);
    if (value[15:8] != 8'h20) tb_error($sformatf("PAUSE register %h, expected span class 5", value));

    // Class 5 fills through PCP 3 and 5 until XOFF names both priorities
    send_frames(PORT_LOCAL, 400, 800, 1200, 8'h28);
    send_frames(PORT_LOCAL, 100, 60, 1500, 8'hD7, 10);
    send_frames(PORT_SPAN, 200, 60, 1500, 8'hFF, 10);
    wait_cycles(20_000);
    if (u_local.xoff_frames[3] == 0 || u_local.xoff_frames[5] == 0)
      tb_error("XOFF for class 5 did not name priorities 3 and 5");
    for (int p = 0; p < NUM_PRIOS; p++)
      if (p != 3 && p != 5 && u_local.xoff_frames[p] != 0) tb_error($sformatf("XOFF named priority %0d", p));

    // Priority 6 from the local switch pauses class 3 on local TX
    send_pfc_wait(PORT_LOCAL, 8'h40, one_time(6, 1000));
    wait_cycles(8);
    if (dut.status.local_pause != 8'h08)
      tb_error($sformatf("local pause %b, expected class 3", dut.status.local_pause));

    u_span.send_pfc(8'h08, one_time(3, 0));
    drain(200_000);
    if (u_local.xon_frames[3] == 0 || u_local.xon_frames[5] == 0)
      tb_error("XON for class 5 did not name priorities 3 and 5");
    check_counters();
    check_idle();
  endtask
`endif

  // Reset with traffic running, then a frame on each port and an APB access in
  // the first cycle after reset
  task automatic reset_with_launch();
    gtm_frame    first_local = new_frame(DIR_L2S, 100, 3);
    gtm_frame    first_span = new_frame(DIR_S2L, 100, 4);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (16) @(posedge clk);
    u_local.flush();
    u_span.flush();
    u_local.rx_q.delete();
    u_span.rx_q.delete();
    u_local.u_src.sent_q.delete();
    u_span.u_src.sent_q.delete();
    model.clear();
    cfg_defaults();
    u_local.set_rate(RATE_100G);
    u_local.u_src.q.push_back(first_local);
    u_span.u_src.q.push_back(first_span);
    u_local.u_src.launch_at_reset = 1'b1;
    u_span.u_src.launch_at_reset = 1'b1;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        logic [31:0] id;
        reg_read(REG_ID, id);
        if (id != ID_VALUE) tb_error($sformatf("ID read in the first cycle after reset gave %h", id));
      end
    join_none
    @(posedge clk);
    if (!lrx_tready || !srx_tready || !lrx_tvalid || !srx_tvalid)
      tb_error("a receive port did not take a beat in the first cycle after reset");
    u_local.u_src.launch_at_reset = 1'b0;
    u_span.u_src.launch_at_reset = 1'b0;
    wait_cycles(4);
  endtask

  task automatic test_first_cycle();
    start_test();
    reset_with_launch();
    wait_cycles(20);
    begin
      longint value;
      read_counter(CNT_PORT_BASE[PORT_LOCAL] + CNT_TX_FRAMES + 16'd24, value);
      if (value != 0) tb_error("counter not zero after reset");
    end
    drain(50_000);
    check_counters();
    check_idle();
  endtask

  task automatic test_reset_mid();
    start_test();
    shallow_s2l();
    apb_sync();
    send_frames(PORT_LOCAL, 300, 60, 9212, 8'hFF, 10);
    send_frames(PORT_SPAN, 300, 60, 9212, 8'hFF, 10);
    wait_cycles($urandom_range(3000, 9000));
    reset_with_launch();
    shallow_s2l();
    apb_sync();
    send_frames(PORT_LOCAL, 100, 60, 9212, 8'hFF, 10);
    send_frames(PORT_SPAN, 100, 60, 9212, 8'hFF, 10);
    drain(200_000);
    check_counters();
    check_idle();
  endtask

  // R2: a class held at its threshold sends one XOFF and no XON
  task automatic test_r2_hold();
    start_test();
    shallow_s2l();
    set_pause_time(PORT_LOCAL, 2048);
    apb_sync();
    u_span.send_pfc(8'h04, one_time(2, 65535));
    wait_cycles(100);
    send_frames(PORT_LOCAL, 300, 1000, 1500, 8'h04);
    wait_cycles(8000);
    send_frames(PORT_LOCAL, 800, 60, 1500, 8'h10);
    wait_cycles(30_000);
    if (model.xoff_rises[PORT_LOCAL][2] != 1)
      tb_error($sformatf("class 2 went XOFF %0d times while held", model.xoff_rises[PORT_LOCAL][2]));
    if (model.xon_sent[PORT_LOCAL][2] != 0) tb_error("XON for class 2 while held at its threshold");
    u_span.send_pfc(8'h04, one_time(2, 0));
    drain(100_000);
    if (model.xon_sent[PORT_LOCAL][2] != 1)
      tb_error($sformatf("%0d XON for class 2 after release, expected 1", model.xon_sent[PORT_LOCAL][2]));
    check_counters();
    check_idle();
  endtask

  // R3: alternating one-cell frames of two classes, one paused until XOFF
  task automatic test_r3_alternate();
    start_test();
    shallow_s2l();
    apb_sync();
    u_local.random_order = 1'b0;
    u_span.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(100);
    for (int i = 0; i < 6000; i++) u_local.queue_frame(new_frame(DIR_L2S, $urandom_range(60, 64), i % 2));
    while (u_local.xoff_frames[0] == 0 && now < 60_000) wait_cycles(100);
    if (u_local.xoff_frames[0] == 0) tb_error("class 0 never went XOFF");
    wait_cycles(5000);
    u_span.send_pfc(8'h01, one_time(0, 0));
    drain(200_000);
    check_counters();
    check_idle();
  endtask

  // R4: a class 0 backlog of 65-byte frames drains while class 1 jumbo frames arrive
  task automatic test_r4_drain();
    real rate;
    start_test();
    shallow_s2l();
    apb_sync();
    u_span.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(100);
    for (int i = 0; i < 600; i++) u_local.queue_frame(new_frame(DIR_L2S, 65, 0));
    while (u_local.pending() > 0) wait_cycles(100);
    wait_cycles(500);
    for (int i = 0; i < 60; i++) u_local.queue_frame(new_frame(DIR_L2S, 9212, 1));
    wait_cycles(300);
    u_span.u_sink.clear_counts();
    u_span.send_pfc(8'h01, one_time(0, 0));
    wait_cycles(4000);
    rate = u_span.u_sink.gbps();
    $display("span TX while draining: %0.2f Gb/s", rate);
    if (rate < 97.0) tb_error($sformatf("span TX at %0.2f Gb/s while draining, expected line rate", rate));
    drain(100_000);
    check_counters();
    check_idle();
  endtask

  // R11: a long XOFF with a jumbo frame in flight at every refresh, on both ports
  task automatic test_r11_refresh(gtm_rate_e rate);
    longint hold = 60_000;
    void'($value$plusargs("HOLD=%d", hold));
    start_test();
    shallow_s2l();
    set_local_rate(rate);
    apb_sync();
    if (hold < 1_000_000) begin
      set_pause_time(PORT_LOCAL, 512);
      set_pause_time(PORT_SPAN, 512);
      apb_sync();
    end
    // XOFF on local TX: span TX paused for class 0, local switch fills it
    u_span.send_pfc(8'h01, one_time(0, 65535));
    // XOFF on span TX: local TX paused for class 1, far end fills it
    u_local.send_pfc(8'h02, one_time(1, 65535));
    wait_cycles(200);
    send_frames(PORT_LOCAL, 400, 1500, 1500, 8'h01);
    send_frames(PORT_SPAN, 400, 1500, 1500, 8'h02);
    while ((model.xoff_rises[PORT_LOCAL][0] == 0 || model.xoff_rises[PORT_SPAN][1] == 0) && now < 200_000)
      wait_cycles(100);
    // Jumbo frames keep both transmit ports busy. Both streams cross the local
    // port, so both are sized by its rate.
    send_frames(PORT_LOCAL, int'(real'(hold) / wire_cycles(9212, rate)) + 10, 9212, 9212, 8'h08);
    send_frames(PORT_SPAN, int'(real'(hold) / wire_cycles(9212, rate)) + 10, 9212, 9212, 8'h04);
    for (longint t = 0; t < hold; t += 20_000) begin
      wait_cycles(20_000);
      u_span.send_pfc(8'h01, one_time(0, 65535));
      u_local.send_pfc(8'h02, one_time(1, 65535));
    end
    if (model.xoff_rises[PORT_LOCAL][0] == 0 || model.xoff_rises[PORT_SPAN][1] == 0)
      tb_error("the held classes never went XOFF");
    $display("refresh hold: %0d PFC frames on local TX, %0d on span TX, lapses %0d and %0d",
             model.tx_pfc[PORT_LOCAL], model.tx_pfc[PORT_SPAN], u_local.lapses, u_span.lapses);
    // Jumbo fillers not yet sent are dropped: at 25 Gb/s the held classes keep
    // the span-to-local direction XOFF, so most of them never left the far end
    u_local.gen_q[3].delete();
    u_span.gen_q[2].delete();
    u_span.send_pfc(8'h01, one_time(0, 0));
    u_local.send_pfc(8'h02, one_time(1, 0));
    drain(400_000);
    check_counters();
  endtask

  // R12: pause reaction with small frames queued and our own PFC frames inserted
  task automatic test_r12_react(gtm_rate_e rate);
    start_test();
    shallow_s2l();
    set_local_rate(rate);
    set_pause_time(PORT_LOCAL, 512);
    reg_write(REG_ADM_BASE[DIR_L2S] + ADM_ALPHA, 32'h6606_6666);
    model.cfg.l2s.alpha[5] = 4'd0;
    apb_sync();
    send_frames(PORT_SPAN, 4000, 60, 128, 8'h01);
    send_frames(PORT_LOCAL, 2000, 60, 600, 8'h20);
    for (int i = 0; i < 20; i++) begin
      // toggle class 5 of pool A so PFC frames of our own go out on local TX
      u_span.send_pfc(8'h20, one_time(5, (i % 2) ? 0 : 65535));
      wait_cycles($urandom_range(300, 3000));
      u_local.send_pfc(8'h01, one_time(0, pause_times[$urandom_range(4)]));
      wait_cycles($urandom_range(300, 3000));
    end
    u_span.send_pfc(8'h20, one_time(5, 0));
    drain(400_000);
    if (model.tx_pfc[PORT_LOCAL] == 0) tb_error("no PFC frame of our own was inserted on local TX");
    check_counters();
  endtask

  // R13: 65-byte frames at line rate both ways
  task automatic test_r13_small();
    start_test();
    shallow_s2l();
    apb_sync();
    for (int i = 0; i < 3000; i++) begin
      u_local.queue_frame(new_frame(DIR_L2S, 65, $urandom_range(7)));
      u_span.queue_frame(new_frame(DIR_S2L, 65, $urandom_range(7)));
    end
    while (u_local.pending() + u_span.pending() > 0 && now < watchdog_cycles - 40_000) wait_cycles(100);
    drain(100_000);
    print_throughput("65-byte frames");
    if (u_local.u_sink.gbps() < 97.0 || u_span.u_sink.gbps() < 97.0)
      tb_error("65-byte frames did not leave at line rate");
    check_counters();
    check_idle();
  endtask

  // DEEP PATH
  // A local pause pushes class 0 into HBM, then the backlog drains in order
  task automatic test_deep_spill();
    longint value;
    start_test();
    set_span_km(0);
    apb_sync();
    u_hbm.set_latency(200, 200);
    u_hbm.set_backpressure(20);
    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(300);
    send_frames(PORT_SPAN, 800, 60, MAX_FRAME_BYTES, 8'h01);
    send_frames(PORT_SPAN, 300, 60, 1500, 8'h06);
    while (u_span.pending() > 0 && now < 300_000) wait_cycles(100);
    wait_cycles(2000);
    $display("deep spill: %0d bytes written to HBM in %0d bursts (%0d full)", u_hbm.bytes_written,
             u_hbm.write_bursts, u_hbm.full_write_bursts);
    if (u_hbm.bytes_written == 0) tb_error("the paused class never reached HBM");
    u_local.send_pfc(8'h01, one_time(0, 0));
    drain(400_000);
    read_counter(16'h1D00, value);
    if (value == 0) tb_error("S2L_SPILL_FRAMES of class 0 is zero");
    check_counters();
    check_idle();
  endtask

  // Line rate through HBM with 500 ns reads and 20% backpressure
  task automatic test_deep_line_rate();
    start_test();
    set_span_km(0);
    for (int c = 0; c < NUM_CLASSES; c++) set_spill_cells(c, 500, 448);
    apb_sync();
    u_hbm.set_latency(200, 200);
    u_hbm.set_backpressure(20);
    u_local.send_pfc(8'hFF, all_times(2000));
    send_frames(PORT_SPAN, 1200, 60, MAX_FRAME_BYTES, 8'hFF);
    wait_cycles(4000);
    u_local.u_sink.clear_counts();
    while (u_span.pending() > 0 && now < 500_000) wait_cycles(100);
    print_throughput("deep line rate");
    $display("deep line rate: %0d bytes written to HBM, %0d read bursts, %0d most outstanding",
             u_hbm.bytes_written, u_hbm.read_bursts, u_hbm.max_outstanding_reads);
    if (u_local.u_sink.gbps() < 97.0) tb_error("local TX below line rate through HBM");
    drain(400_000);
    check_counters();
  endtask

`ifndef GTM_NETLIST
  // 60% load without pauses writes nothing to HBM
  task automatic test_deep_load60();
    longint gated = 0;
    longint cycles = 0;
    start_test();
    set_span_km(0);
    apb_sync();
    u_span.load_percent = 60;
    u_local.load_percent = 60;
    send_frames(PORT_SPAN, 2000, 60, MAX_FRAME_BYTES, 8'hFF);
    send_frames(PORT_LOCAL, 2000, 60, MAX_FRAME_BYTES, 8'hFF);
    while (u_span.pending() > 0 && now < 400_000) begin
      @(posedge clk);
      cycles++;
      if (dut.spill_clk_en) gated++;
    end
    print_throughput("60% load");
    $display("60%% load: spill clock enabled in %0d of %0d cycles, %0d bytes written to HBM", gated, cycles,
             u_hbm.bytes_written);
    if (u_hbm.bytes_written != 0) tb_error("bytes written to HBM at 60% load");
    if (gated * 100 >= cycles) tb_error("spill clock enabled in 1% of cycles or more at 60% load");
    drain(200_000);
    check_counters();
  endtask
`endif

  // Local rate from a test name ending in 25, 50 or 100
  function automatic gtm_rate_e rate_from_name(string name);
    case (name.substr(name.len() - 2, name.len() - 1))
      "25": return RATE_25G;
      "50": return RATE_50G;
      default: return RATE_100G;
    endcase
  endfunction

  // One process per test task keeps each generated coroutine small.
  bit   test_started = 1'b0;
  string known_tests[$] = '{"deep_pause_refill", "deep_exit_inflight", "deep_jumbo_segment", "deep_slverr_intact", "deep_slverr_garbage", "deep_wr_err", "deep_r1_eight", "deep_r1_eight_100km", "deep_r5_reserve", "deep_s2_guarantee", "deep_s2_hold", "deep_r5_full", "deep_r5_race", "deep_r5_reserve_seed101", "deep_r5_race_seed201", "deep_line_rate_small", "deep_spill", "deep_line_rate", "deep_load60", "apb_back_to_back", "smoke", "registers", "line_rate", "span_pause_xoff", "lossy_flood", "bad_frames", "pause_react_25", "pause_react_50", "pause_react_100", "rate_drop", "pcp_map", "first_cycle", "reset_mid", "r2_hold", "r3_alternate", "r4_drain", "r11_refresh_25", "r11_refresh_50", "r11_refresh_100", "r12_react_25", "r12_react_50", "r12_react_100", "r13_small"};

  initial begin
    wait (test_started);
    if (test_name == "apb_back_to_back") begin
      test_apb_back_to_back();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_spill") begin
      test_deep_spill();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_line_rate") begin
      test_deep_line_rate();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_load60") begin
`ifdef GTM_NETLIST
      tb_error("the test reads internal status that the netlist does not keep");
`else
      test_deep_load60();
`endif
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "smoke") begin
      test_smoke();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "registers") begin
      test_registers();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "line_rate") begin
      test_line_rate();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "span_pause_xoff") begin
      test_span_pause_xoff();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "lossy_flood") begin
      test_lossy_flood();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "bad_frames") begin
      test_bad_frames();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name inside {"pause_react_25", "pause_react_50", "pause_react_100"}) begin
`ifdef GTM_NETLIST
      tb_error("the test reads internal status that the netlist does not keep");
`else
      test_pause_react(rate_from_name(test_name));
`endif
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "rate_drop") begin
`ifdef GTM_NETLIST
      tb_error("the test reads internal status that the netlist does not keep");
`else
      test_rate_drop();
`endif
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "pcp_map") begin
`ifdef GTM_NETLIST
      tb_error("the test reads internal status that the netlist does not keep");
`else
      test_pcp_map();
`endif
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "first_cycle") begin
      test_first_cycle();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "reset_mid") begin
      test_reset_mid();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "r2_hold") begin
      test_r2_hold();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "r3_alternate") begin
      test_r3_alternate();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "r4_drain") begin
      test_r4_drain();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name inside {"r11_refresh_25", "r11_refresh_50", "r11_refresh_100"}) begin
      test_r11_refresh(rate_from_name(test_name));
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name inside {"r12_react_25", "r12_react_50", "r12_react_100"}) begin
      test_r12_react(rate_from_name(test_name));
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "r13_small") begin
      test_r13_small();
      report();
    end
  end
