  // HEADROOM AT DISTANCE

  localparam logic [15:0] REG_S2L_HEADROOM = 16'h0620;
  localparam logic [15:0] REG_S2L_USE = 16'h0660;
  localparam int FRAME_1500_RECORD = 1512;

  function automatic longint headroom_of(int km, longint extra);
    return longint'(km) * KM_RTT_BYTES + HDRM_FRAMES_BYTES + extra;
  endfunction

  // Writes SPAN_KM without moving the fiber, so the headroom changes while the
  // far end keeps answering at once
  task automatic write_span_km(int km);
    reg_write(REG_ADM_BASE[DIR_S2L] + ADM_SPAN_KM, 32'(km));
    model.cfg.s2l.span_km = SPAN_KM_W'(km);
    apb_sync();
  endtask

  // Data frames not yet delivered, queued at a partner or inside the block
  function automatic longint data_pending();
    longint count = model.pending(DIR_L2S) + model.pending(DIR_S2L);
    for (int p = 0; p <= NUM_PRIOS; p++) count += u_local.gen_q[p].size() + u_span.gen_q[p].size();
    return count;
  endfunction

  // State of the deep path when a test finds it stuck
  task automatic print_deep_state(string label);
    $display("%s: local pause %b, s2l xoff %b, spill mode %b, clock enable %b, pool B free %0d, s2l use %0d of class 1, total %0d, %0d reads outstanding, local TX %0d frames",
             label, dut.status.local_pause, dut.status.s2l_xoff, dut.status.spill_mode, dut.status.spill_clk_en,
             dut.status.pool_b_free, dut.status.s2l_use[1], dut.status.s2l_total, u_hbm.outstanding_reads,
             u_local.u_sink.frames);
  endtask

  task automatic expect_headroom(int km);
    logic [31:0] value;
    // The headroom settles 9 cycles after the write
    wait_cycles(12);
    reg_read(REG_S2L_HEADROOM, value);
    if (longint'(value) != headroom_of(km, longint'(model.cfg.s2l.hdrm_extra)))
      tb_error($sformatf("S2L_HEADROOM at %0d km is %0d, expected %0d", km, value,
                         headroom_of(km, longint'(model.cfg.s2l.hdrm_extra))));
  endtask

  task automatic read_s2l_use(int cls, output longint class_use);
    logic [31:0] value;
    reg_read(REG_S2L_USE + 16'(4 * cls), value);
    class_use = longint'(value);
  endtask

  // Waits for an XOFF or XON of a class on span TX
  task automatic wait_span_pfc(int cls, bit xoff, longint max_cycles, output bit seen);
    longint start = now;
    longint start_count = xoff ? model.xoff_rises[PORT_SPAN][cls] : model.xon_sent[PORT_SPAN][cls];
    seen = 1'b0;
    while (now - start < max_cycles) begin
      @(posedge clk);
      if ((xoff ? model.xoff_rises[PORT_SPAN][cls] : model.xon_sent[PORT_SPAN][cls]) != start_count) begin
        seen = 1'b1;
        break;
      end
    end
  endtask

  // Span length 0, 10, 100 and 120 km: the headroom follows the formula and
  // the XOFF threshold of a filling class moves with it
  task automatic test_span_km_sweep();
    int          kms[4] = '{0, 10, 100, 120};
    bit          seen;
    longint      class_use;
    longint      s;
    bit          filling = 1'b1;
    start_test();
    set_span_km(0);
    set_pool_limit(DIR_S2L, 15_000_000);
    apb_sync();
    u_hbm.set_seed(int'(seed));
    u_hbm.set_latency(40, 200);
    model.check_xon_level = 1'b1;
    foreach (kms[i]) begin
      write_span_km(kms[i]);
      expect_headroom(kms[i]);
    end
    reg_write(REG_ADM_BASE[DIR_S2L] + ADM_HDRM_EXTRA, 32'd100_000);
    model.cfg.s2l.hdrm_extra = 100_000;
    apb_sync();
    expect_headroom(120);

    // Class 1 paused on local TX, steady 1,500-byte frames of it from the far end
    u_local.send_pfc(8'h02, one_time(1, 65535));
    fork
      begin
        longint last = now;
        while (filling) begin
          @(posedge clk);
          if (filling && now - last > PAUSE_REFRESH_CYCLES) begin
            u_local.send_pfc(8'h02, one_time(1, 65535));
            last = now;
          end
        end
      end
    join_none
    for (int i = 0; i < 1200; i++) u_span.queue_frame(new_frame(DIR_S2L, 1500, 1));

    // 120 km: XOFF when the class holds half the shared pool
    s = model.shared_pool(DIR_S2L);
    wait_span_pfc(1, 1'b1, 100_000, seen);
    read_s2l_use(1, class_use);
    $display("span km sweep: 120 km, S %0d, XOFF with class 1 at %0d bytes, %0d predicted", s, class_use, s / 2);
    if (!seen) tb_error("no XOFF at 120 km");
    if (class_use < s / 2 - FRAME_1500_RECORD || class_use > s / 2 + 8 * FRAME_1500_RECORD)
      tb_error($sformatf("XOFF at 120 km with %0d bytes, threshold %0d", class_use, s / 2));

    // 100 km: the shared pool grows, XON, and the class fills to the new threshold
    write_span_km(100);
    wait_span_pfc(1, 1'b0, 2000, seen);
    if (!seen) tb_error("no XON after the span shrank to 100 km");
    s = model.shared_pool(DIR_S2L);
    wait_span_pfc(1, 1'b1, 300_000, seen);
    read_s2l_use(1, class_use);
    $display("span km sweep: 100 km, S %0d, XOFF with class 1 at %0d bytes, %0d predicted", s, class_use, s / 2);
    if (!seen) tb_error("no XOFF at 100 km");
    if (class_use < s / 2 - FRAME_1500_RECORD || class_use > s / 2 + 8 * FRAME_1500_RECORD)
      tb_error($sformatf("XOFF at 100 km with %0d bytes, threshold %0d", class_use, s / 2));

    // 120 km again: the use is above the new shared pool, so XOFF holds
    write_span_km(120);
    wait_cycles(5000);
    if (model.xon_sent[PORT_SPAN][1] != 1) tb_error("XON while the class is above the 120 km shared pool");

    // Release: XON only below the XON level of 120 km
    filling = 1'b0;
    u_local.send_pfc(8'h02, one_time(1, 0));
    wait_span_pfc(1, 1'b0, 400_000, seen);
    if (!seen) begin
      tb_error("no XON while the class drained at 120 km");
      print_deep_state("span km sweep");
    end
    print_hbm("span km sweep");
    drain(400_000);
    write_span_km(0);
    expect_headroom(0);
    $display("span km sweep: %0d XON frames checked against their level", model.xon_level_checked);
    check_class_counters(1'b1);
    check_idle();
  endtask

  // Two lossless classes with alpha 1/4 and 1 fill one after the other: each
  // stops at the share the dynamic threshold gives it, and XON keeps its hysteresis
  task automatic test_alpha_shares();
    longint s;
    longint use2;
    longint use5;
    longint predicted2;
    longint predicted5;
    bit     seen;
    start_test();
    shallow_s2l();
    set_pool_limit(DIR_S2L, 34_816 + 200_000);
    reg_write(REG_ADM_BASE[DIR_S2L] + ADM_ALPHA, 32'h6666_6466);
    model.cfg.s2l.alpha[2] = 4'd4;
    reg_write(REG_ADM_BASE[DIR_S2L] + ADM_XON_DELTA, 32'd8000);
    model.cfg.s2l.xon_delta = 8000;
    apb_sync();
    model.check_xon_level = 1'b1;
    s = model.shared_pool(DIR_S2L);
    u_local.send_pfc(8'h04, one_time(2, 65535));
    u_local.send_pfc(8'h20, one_time(5, 65535));

    // Class 2 alone: U2 = S/4 x (S - U2), so U2 = S/5
    for (int i = 0; i < 200; i++) u_span.queue_frame(new_frame(DIR_S2L, 1500, 2));
    wait_span_pfc(2, 1'b1, 100_000, seen);
    if (!seen) tb_error("class 2 never went XOFF");
    wait_cycles(2000);
    read_s2l_use(2, use2);
    predicted2 = s / 5;

    // Then class 5 alone: U5 = S - U2 - U5, so U5 = (S - U2) / 2
    for (int i = 0; i < 200; i++) u_span.queue_frame(new_frame(DIR_S2L, 1500, 5));
    wait_span_pfc(5, 1'b1, 100_000, seen);
    if (!seen) tb_error("class 5 never went XOFF");
    wait_cycles(2000);
    read_s2l_use(5, use5);
    predicted5 = (s - use2) / 2;
    $display("alpha shares: S %0d, class 2 (alpha 1/4) holds %0d bytes, %0d predicted; class 5 (alpha 1) holds %0d, %0d predicted",
             s, use2, predicted2, use5, predicted5);
    if (use2 < predicted2 - FRAME_1500_RECORD || use2 > predicted2 + 8 * FRAME_1500_RECORD)
      tb_error($sformatf("class 2 holds %0d bytes, its share is %0d", use2, predicted2));
    if (use5 < predicted5 - FRAME_1500_RECORD || use5 > predicted5 + 8 * FRAME_1500_RECORD)
      tb_error($sformatf("class 5 holds %0d bytes, its share is %0d", use5, predicted5));

    // Held in the band between the XON level and the threshold: no PFC change
    wait_cycles(20_000);
    if (model.xoff_rises[PORT_SPAN][2] != 1 || model.xoff_rises[PORT_SPAN][5] != 1
        || model.xon_sent[PORT_SPAN][2] != 0 || model.xon_sent[PORT_SPAN][5] != 0)
      tb_error($sformatf("classes held at their shares sent %0d/%0d XOFF and %0d/%0d XON",
                         model.xoff_rises[PORT_SPAN][2], model.xoff_rises[PORT_SPAN][5],
                         model.xon_sent[PORT_SPAN][2], model.xon_sent[PORT_SPAN][5]));

    // Class 2 drains, its XON comes only below its own level
    fork
      xon_level_probe(2, 4);
    join_none
    u_local.send_pfc(8'h04, one_time(2, 0));
    wait_span_pfc(2, 1'b0, 100_000, seen);
    if (!seen) tb_error("class 2 never went XON");
    wait_cycles(100);
    u_local.send_pfc(8'h20, one_time(5, 0));
    drain(200_000);
    $display("alpha shares: %0d XON frames checked against their level", model.xon_level_checked);
    check_class_counters(1'b1);
    check_idle();
  endtask

  // An XON of a class must follow a cycle in which the status use and total
  // passed the XON test. The frame is built when it is offered, after at most
  // the 48-cycle PFC spacing and one frame on span TX, so the test must have
  // held in the XON_WINDOW cycles before its first beat.
  localparam int XON_WINDOW = 400;

  task automatic xon_level_probe(int cls, int code);
    longint start_count = model.xon_sent[PORT_SPAN][cls];
    longint s = model.shared_pool(DIR_S2L);
    longint delta = longint'(model.cfg.s2l.xon_delta);
    longint passes[$];  // cycles in which the XON test held, the last 2,000 cycles
    longint offer;
    bit     found = 1'b0;
    while (model.xon_sent[PORT_SPAN][cls] == start_count) begin
      longint class_use = longint'(dut.status.s2l_use[cls]);
      longint total = longint'(dut.status.s2l_total);
      longint free_part = (s - total < 0) ? 0 : s - total;
      longint level = ((code >= 6) ? (free_part <<< (code - 6)) : (free_part >>> (6 - code))) - delta;
      if (class_use < level && total < s - delta) passes.push_back(now);
      while (passes.size() > 0 && now - passes[0] > 2000) void'(passes.pop_front());
      @(posedge clk);
    end
    offer = model.last_pfc_tx[PORT_SPAN];
    foreach (passes[i]) if (passes[i] <= offer && offer - passes[i] <= XON_WINDOW) found = 1'b1;
    $display("alpha shares: XON of class %0d offered at %0d, XON test held in %0d of the last 2,000 cycles",
             cls, offer, passes.size());
    if (!found)
      tb_error($sformatf("XON of class %0d offered at %0d without its XON test holding in the %0d cycles before",
                         cls, offer, XON_WINDOW));
  endtask

  // The lossless target at 100 km: line rate each way, all frame sizes, random
  // pauses from both partners and long local pauses that fill the deep buffer
  // into its headroom. The pool limit is cut to the headroom plus 1 MB so that a
  // run of a few milliseconds reaches it.
  task automatic test_lossless_100km(logic [7:0] lossless);
    int     frames = 8000;
    longint fill_end;
    longint last_pause;
    longint h;
    void'($value$plusargs("FRAMES=%d", frames));
    start_test();
    set_lossless(DIR_L2S, lossless);
    set_lossless(DIR_S2L, lossless);
    h = model.headroom(DIR_S2L);
    set_pool_limit(DIR_S2L, 32'(h + 1_000_000));
    apb_sync();
    u_hbm.set_seed(int'(seed));
    u_hbm.set_latency(40, HBM_LATENCY_500NS);
    u_hbm.set_backpressure(20);
    if (lossless != 8'hFF) model.check_xoff_prediction = 1'b0;
    u_local.random_order = 1'b1;
    u_span.random_order = 1'b1;

    // Long local pause of every class while the far end sends at line rate
    u_local.send_pfc(8'hFF, all_times(65535));
    send_frames(PORT_SPAN, frames, 60, MAX_FRAME_BYTES, 8'hFF);
    send_frames(PORT_LOCAL, frames / 2, 60, MAX_FRAME_BYTES, 8'hFF);
    pause_times = '{1000, 5000, 20000, 20000, 65535};
    random_pauses_on = 1'b1;
    fork
      random_pauses(PORT_SPAN, 5000, 30000, 8'hFF);
    join_none
    last_pause = now;
    fill_end = now + 900_000;
    while (now < fill_end && u_span.pending() > 0) begin
      wait_cycles(1000);
      if (now - last_pause > PAUSE_REFRESH_CYCLES) begin
        u_local.send_pfc(8'hFF, all_times(65535));
        last_pause = now;
      end
    end
    $display("lossless 100km: after the long pause s2l use peaked at %0d bytes, S %0d, P %0d, headroom %0d",
             model.max_s2l_total, model.shared_pool(DIR_S2L), h + 1_000_000, h);

    // Release, with random local pauses while the buffer drains
    u_local.send_pfc(8'hFF, all_times(0));
    fork
      random_pauses(PORT_LOCAL, 5000, 30000, 8'hFF);
    join_none
    while (data_pending() > 0 && now < watchdog_cycles - 800_000) wait_cycles(1000);
    random_pauses_on = 1'b0;
    wait_cycles(10);
    u_local.send_pfc(8'hFF, all_times(0));
    u_span.send_pfc(8'hFF, all_times(0));
    // The far end's last PFC frames are still in the fiber
    wait_cycles(u_span.delay_cycles + 2000);
    drain(800_000);
    print_hbm("lossless 100km");
    print_throughput("lossless 100km");
    $display("lossless 100km: highest use %0d cells and %0d bytes, headroom used %0d of %0d bytes",
             model.max_l2s_total, model.max_s2l_total, model.max_s2l_total - model.shared_pool(DIR_S2L), h);
    $display("lossless 100km: longest XOFF received by the local switch %0d cycles, by the far extender %0d cycles (remote pauses up to 65,535 quanta, local pause 65,535 quanta refreshed for 900,000 cycles)",
             u_local.longest_xoff_now(), u_span.longest_xoff_now());
    if (model.max_s2l_total <= model.shared_pool(DIR_S2L))
      tb_error("the deep buffer never reached its headroom");
    expect_no_seg_drop();
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  initial begin
    wait (test_started);
    if (test_name == "span_km_sweep") begin
      test_span_km_sweep();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "alpha_shares") begin
      test_alpha_shares();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name inside {"lossless_100km", "lossless_mix_100km"}) begin
      test_lossless_100km(test_name == "lossless_100km" ? 8'hFF : 8'h3F);
      report();
    end
  end

  string span_test_names[$] = '{"span_km_sweep", "alpha_shares", "lossless_100km", "lossless_mix_100km"};
