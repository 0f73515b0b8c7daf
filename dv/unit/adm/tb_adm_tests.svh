// Directed and random tests, included in tb_adm_env so they run on either variant.

  // COMMON STEPS
  task automatic wait_cycles(int n);
    repeat (n) tick();
  endtask

  task automatic wait_idle(int limit = 200000);
    int n;
    n = 0;
    while (!idle() && n < limit) begin
      tick();
      n++;
    end
    if (n >= limit) fail("frame driver never went idle");
    wait_cycles(8);
  endtask

  // Let every queued frame leave and every return come back, then expect empty counts
  task automatic drain(int limit = 400000);
    int n;
    bit busy;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deq_en[c] = 1'b1;
      ret_hold[c] = 1'b0;
      while (held_q[c].size() != 0) ret_q.push_back(held_q[c].pop_front());
    end
    if (deq_pct < 20) deq_pct = 50;
    wait_idle();
    // the last beats reach the staging model two cycles after the input
    wait_cycles(4);
    n = 0;
    busy = 1'b1;
    while (busy && n < limit) begin
      busy = (pending_returns() != 0);
      for (int c = 0; c < NUM_CLASSES; c++) busy |= (pool_q[c].size() != 0);
      tick();
      n++;
    end
    if (n >= limit) fail("frames or returns never drained");
    wait_cycles(12);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (use_cnt[c] != 0) fail($sformatf("use[%0d] is %0d after draining", c, use_cnt[c]));
    end
    if (total != 0) fail($sformatf("total is %0d after draining", total));
    if (spill_mode != '0) fail($sformatf("spill bits %b left after draining", spill_mode));
  endtask

  // Limits used by most tests: l2s in cells, s2l in bytes
  task automatic base_cfg(longint shared_target);
    cfg = '0;
    cfg.lossless = 8'h7F;
    for (int c = 0; c < NUM_CLASSES; c++) cfg.alpha[c] = ALPHA_W'(6);
    if (DEEP) begin
      cfg.span_km = '0;
      cfg.hdrm_extra = 32'd1568;  // H = 20,000 bytes
      cfg.pool_limit = BYTE_CNT_W'(shared_target + 20000);
    end else begin
      cfg.headroom = 32'd200;
      cfg.pool_limit = BYTE_CNT_W'(shared_target + 200);
    end
    cfg.xon_delta = DEEP ? 32'd640 : 32'd10;
    scfg = '0;
    for (int c = 0; c < NUM_CLASSES; c++) scfg.spill_cells[c] = '1;
    cfg_changed();
  endtask

  // Let new limits settle, then count XOFF edges from here
  task automatic settle_cfg();
    wait_cycles(20);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      n_xoff_rise[c] = 0;
      n_xoff_fall[c] = 0;
    end
  endtask

  task automatic reset_dut();
    force_reset = 1'b1;
    wait_cycles(10);
    force_reset = 1'b0;
    wait_cycles(2);
  endtask

  // Smallest frame of one cell and its charge
  function automatic int unit_len();
    return 60;
  endfunction

  // CHARGE AND CREDIT
  task automatic t_charge();
    int     lens[10] = '{60, 61, 64, 65, 127, 128, 129, 1500, 9212, 200};
    longint l2s_exp[10] = '{1, 1, 1, 2, 2, 2, 3, 24, 144, 4};
    longint s2l_exp[10] = '{72, 72, 72, 80, 136, 136, 144, 1512, 9224, 208};
    longint expect_use[NUM_CLASSES];
    longint expect_total;
    base_cfg(1000000);
    cfg.lossless = 8'hFF;
    for (int c = 0; c < NUM_CLASSES; c++) deq_en[c] = 1'b0;
    settle_cfg();
    expect_total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) expect_use[c] = 0;
    for (int i = 0; i < 10; i++) begin
      send(i % NUM_CLASSES, lens[i], 1'b0, i % 3);
      expect_use[i % NUM_CLASSES] += DEEP ? s2l_exp[i] : l2s_exp[i];
      expect_total += DEEP ? s2l_exp[i] : l2s_exp[i];
      // an errored frame of the same size is never charged
      send((i + 3) % NUM_CLASSES, lens[i], 1'b1, 1);
    end
    wait_idle();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (longint'(use_cnt[c]) != expect_use[c])
        fail($sformatf("charge: use[%0d] %0d, expected %0d", c, use_cnt[c], expect_use[c]));
    end
    if (longint'(total) != expect_total)
      fail($sformatf("charge: total %0d, expected %0d", total, expect_total));
    drain();
  endtask

  // THRESHOLDS FOR SEVERAL ALPHA CODES
  // One class fills alone with one-frame steps, so XOFF must rise at the first
  // use u with u >= (S - u) x alpha.
  task automatic t_alpha();
    int     codes[8] = '{0, 2, 4, 6, 7, 8, 9, 12};
    longint s;
    longint step;
    longint u;
    longint threshold;
    longint seen;
    s = DEEP ? 40000 : 800;
    step = DEEP ? 72 : 1;
    base_cfg(s);
    cfg.lossless = 8'hFF;
    cfg.xon_delta = '0;
    for (int c = 0; c < NUM_CLASSES; c++) cfg.alpha[c] = ALPHA_W'(codes[c]);
    settle_cfg();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deq_en[c] = 1'b0;
      // expected use at the XOFF edge, from the threshold formula
      u = 0;
      forever begin
        int code;
        code = (codes[c] > 9) ? 9 : codes[c];
        threshold = (code < 6) ? ((s - u) >> (6 - code)) : ((s - u) << (code - 6));
        if (u >= threshold) break;
        u += step;
      end
      seen = -1;
      while (!xoff[c] && idle_frames_ok(c)) begin
        send(c, unit_len(), 1'b0, 9);
        wait_idle();
      end
      seen = longint'(use_cnt[c]);
      if (seen != u)
        fail($sformatf("alpha code %0d: XOFF at use %0d, expected %0d", codes[c], seen, u));
      else
        $display("alpha code %0d: XOFF at use %0d of S %0d", codes[c], seen, s);
      drain();
    end
  endtask

  function automatic bit idle_frames_ok(int c);
    return longint'(use_cnt[c]) < 2000000;
  endfunction

  // HYSTERESIS HELD AT THE THRESHOLD
  task automatic t_hysteresis();
    longint s;
    longint delta;
    int     rise0;
    int     fall0;
    s = DEEP ? 40000 : 800;
    delta = DEEP ? 640 : 10;
    base_cfg(s);
    cfg.lossless = 8'h01;
    cfg.xon_delta = BYTE_CNT_W'(delta);
    settle_cfg();
    deq_en[0] = 1'b0;
    while (!xoff[0]) begin
      send(0, unit_len(), 1'b0, 9);
      wait_idle();
    end
    rise0 = n_xoff_rise[0];
    fall0 = n_xoff_fall[0];
    // one frame out, one frame in, for a long time
    deq_pct = 100;
    for (int i = 0; i < 400; i++) begin
      int queued;
      queued = queued_frames(0);
      deq_en[0] = 1'b1;
      while (queued_frames(0) == queued) tick();
      deq_en[0] = 1'b0;
      wait_cycles(10);
      send(0, unit_len(), 1'b0, 0);
      wait_idle();
    end
    if (n_xoff_rise[0] != 1 || n_xoff_fall[0] != 0 || rise0 != 1)
      fail($sformatf("hysteresis: %0d XOFF and %0d XON while held at the threshold",
                     n_xoff_rise[0] - rise0, n_xoff_fall[0] - fall0));
    // drain slowly: XON only below the XON level
    deq_pct = 100;
    while (xoff[0] && queued_frames(0) != 0) begin
      deq_en[0] = 1'b1;
      tick();
      deq_en[0] = 1'b0;
      wait_cycles(10);
      // only class 0 holds use, so its threshold is S - U[0]
      if (xoff[0] && longint'(use_cnt[0]) < s - longint'(use_cnt[0]) - delta)
        fail($sformatf("hysteresis: still XOFF at use %0d below the XON level", use_cnt[0]));
      if (!xoff[0] && longint'(use_cnt[0]) >= s - longint'(use_cnt[0]) - delta)
        fail($sformatf("hysteresis: XON at use %0d above the XON level", use_cnt[0]));
    end
    if (n_xoff_fall[0] != 1) fail("hysteresis: no single XON after draining");
    $display("hysteresis: %0d XOFF, %0d XON over the test", n_xoff_rise[0], n_xoff_fall[0]);
    drain();
  endtask

  // GLOBAL LIMIT TURNS EVERY LOSSLESS CLASS XOFF AT ONCE
  task automatic t_global();
    longint s;
    s = DEEP ? 40000 : 800;
    base_cfg(s);
    cfg.lossless = 8'h1F;
    for (int c = 0; c < NUM_CLASSES; c++) cfg.alpha[c] = ALPHA_W'(9);
    settle_cfg();
    for (int c = 0; c < NUM_CLASSES; c++) deq_en[c] = 1'b0;
    // a quarter of S in classes 0 to 3, then jumbo frames of class 4
    for (int c = 0; c < 4; c++) begin
      for (int i = 0; i < 4; i++) send(c, 1500, 1'b0, 0);
    end
    wait_idle();
    if (xoff != '0) fail($sformatf("global: XOFF %b before the shared pool filled", xoff));
    while (xoff == '0) begin
      send(4, 9212, 1'b0, 0);
      wait_idle();
    end
    if (xoff != 8'h1F) fail($sformatf("global: XOFF %b, expected every lossless class", xoff));
    if (n_xoff_rise[0] != 1 || n_xoff_rise[3] != 1 || n_xoff_rise[4] != 1)
      fail("global: lossless classes did not go XOFF together");
    if (total < s) fail("global: XOFF before the total reached S");
    drain();
  endtask

  // LOSSY TAIL DROP NEXT TO LOSSLESS TRAFFIC
  task automatic t_lossy();
    longint s;
    int     overruns;
    s = DEEP ? 120000 : 1600;
    base_cfg(s);
    cfg.lossless = 8'h03;
    settle_cfg();
    deq_en[7] = 1'b0;
    deq_en[6] = 1'b0;
    deq_pct = 60;
    for (int i = 0; i < 3000; i++) begin
      case ($urandom_range(3))
        0: send(0, 60 + $urandom_range(1400), 1'b0, $urandom_range(3));
        1: send(1, 60 + $urandom_range(200), 1'b0, $urandom_range(3));
        2: send(7, 60 + $urandom_range(9152), 1'b0, $urandom_range(3));
        default: send(6, 60 + $urandom_range(300), 1'b0, 0);
      endcase
    end
    wait_idle();
    overruns = 0;
    for (int c = 0; c < NUM_CLASSES; c++) overruns += n_overrun[c];
    if (n_lossy[7] == 0 || n_lossy[6] == 0) fail("lossy: no lossy drop under a lossy flood");
    if (overruns != 0) fail("lossy: lossless frames dropped");
    if (n_lossy[0] != 0 || n_lossy[1] != 0) fail("lossy: lossless class counted as lossy drop");
    if (use_cnt[7] == 0) fail("lossy: lossy use not counted");
    $display("lossy: drops class 6 %0d class 7 %0d, accepted lossless %0d %0d", n_lossy[6],
             n_lossy[7], n_accept[0], n_accept[1]);
    drain();
  endtask

  // OVERRUN WHEN NO BUFFER CAN TAKE A LOSSLESS FRAME
  task automatic t_overrun();
    base_cfg(DEEP ? 10000000 : 100000);
    cfg.lossless = 8'h0F;
    pool_size = 600;
    settle_cfg();
    reset_dut();
    for (int c = 0; c < NUM_CLASSES; c++) deq_en[c] = 1'b0;
    for (int i = 0; i < 200; i++) send(i % 6, 60 + $urandom_range(9152), 1'b0, $urandom_range(2));
    wait_idle();
    if (n_overrun[0] + n_overrun[1] + n_overrun[2] + n_overrun[3] == 0)
      fail("overrun: no overrun with the pool full");
    if (n_lossy[4] + n_lossy[5] == 0) fail("overrun: no lossy drop with the pool full");
    $display("overrun: %0d %0d %0d %0d lossless drops", n_overrun[0], n_overrun[1], n_overrun[2],
             n_overrun[3]);
    drain();
    pool_size = POOL_CELLS - NUM_CLASSES;
  endtask

  // HEADROOM FORMULA AND A CHANGE UNDER TRAFFIC
  task automatic t_headroom();
    int     spans[5] = '{0, 10, 100, 120, 255};
    longint expected;
    base_cfg(DEEP ? 5000000 : 1000);
    settle_cfg();
    for (int i = 0; i < 5; i++) begin
      if (DEEP) begin
        cfg.span_km = SPAN_KM_W'(spans[i]);
        cfg.hdrm_extra = 32'd4096;
        // round trip of each km at 100 Gb/s, two jumbo frames and the extra
        expected = longint'(spans[i]) * 122500 + 18432 + 4096;
      end else begin
        cfg.headroom = BYTE_CNT_W'(spans[i] * 7 + 3);
        expected = longint'(spans[i]) * 7 + 3;
      end
      cfg.pool_limit = BYTE_CNT_W'(expected + (DEEP ? 200000 : 800));
      cfg_changed();
      settle_cfg();
      if (longint'(headroom) != expected)
        fail($sformatf("headroom %0d for %0d km, expected %0d", headroom, spans[i], expected));
      else
        $display("headroom: %0d for setting %0d", headroom, spans[i]);
    end
    if (DEEP) begin
      cfg.hdrm_extra = 32'hFFFF_F000;
      cfg_changed();
      settle_cfg();
      if (headroom != 32'hFFFF_FFFF) fail("headroom does not saturate");
    end
    // span change while frames and credits run
    cfg.hdrm_extra = 32'd4096;
    cfg.span_km = 8'd100;
    cfg.headroom = 32'd300;
    cfg.pool_limit = DEEP ? 32'd12_500_000 : 32'd1100;
    cfg.lossless = 8'hFF;
    cfg_changed();
    deq_pct = 45;
    for (int i = 0; i < 6; i++) begin
      for (int k = 0; k < 150; k++) send($urandom_range(7), 60 + $urandom_range(9152), 1'b0, 0);
      wait_cycles(2000);
      cfg.span_km = SPAN_KM_W'((i % 2) ? 100 : 99);
      cfg.headroom = (i % 2) ? 32'd300 : 32'd600;
      cfg_changed();
    end
    drain();
  endtask

  // SPILL BIT SET AT SOF AND LEFT WHEN THE RING DRAINS
  task automatic t_spill_set();
    base_cfg(50000000);
    cfg.lossless = 8'hFF;
    scfg.enable = 1'b1;
    scfg.spill_cells[2] = 13'd10;
    ret_min = 50;
    ret_max = 300;
    settle_cfg();
    deq_en[2] = 1'b0;
    ret_hold[2] = 1'b1;
    for (int i = 0; i < 40; i++) begin
      send(2, 100, 1'b0, 3);
      send(5, 100, 1'b0, 3);
    end
    wait_idle();
    if (n_spilled[2] == 0) fail("spill: class over its share never spilled");
    if (n_spilled[5] != 0) fail("spill: class under its share spilled");
    if (!spill_mode[2]) fail("spill: bit cleared with frames in the ring");
    $display("spill: %0d of 40 frames spilled", n_spilled[2]);
    // pool below its reserve spills every class
    scfg.reserve_cells = 13'd8000;
    wait_cycles(2);
    send(6, 200, 1'b0, 0);
    wait_idle();
    if (n_spilled[6] != 1) fail("spill: low pool did not spill a new class");
    scfg.reserve_cells = '0;
    scfg.spill_cells[2] = '1;
    drain();
  endtask

  // SPILL EXIT RACING A SOF OF THE SAME CLASS
  // The last return arrives d cycles before the SOF. The bit is still set for
  // a SOF up to two cycles after the return.
  task automatic t_spill_exit();
    base_cfg(50000000);
    cfg.lossless = 8'hFF;
    scfg.enable = 1'b1;
    ret_min = 5;
    ret_max = 20;
    settle_cfg();
    for (int d = -3; d <= 5; d++) begin
      int spilled0;
      bit expect_spill;
      // enter spill mode with one frame and hold its return
      ret_hold[3] = 1'b1;
      scfg.spill_cells[3] = '0;
      wait_cycles(2);
      send(3, 300, 1'b0, 0);
      wait_idle();
      scfg.spill_cells[3] = '1;
      wait_cycles(5);
      if (!spill_mode[3]) fail("spill exit: class not spilling");
      spilled0 = n_spilled[3];
      if (d == 0) begin
        ret_on_sof[3] = 1'b1;
        send(3, 200, 1'b0, 0);
      end else if (d > 0) begin
        release_ret(3);
        wait_cycles(d);
        send(3, 200, 1'b0, 0);
      end else begin
        send(3, 200, 1'b0, 0);
        wait_cycles(-d - 1);
        release_ret(3);
      end
      wait_idle();
      expect_spill = (d <= 2);
      if ((n_spilled[3] != spilled0 + 1) != !expect_spill)
        fail($sformatf("spill exit: SOF %0d cycles after the last return, frame %s", d,
                       (n_spilled[3] != spilled0) ? "spilled" : "kept on chip"));
      else
        $display("spill exit: SOF %0d cycles after the last return, frame %s", d,
                 expect_spill ? "spilled" : "on chip");
      ret_hold[3] = 1'b0;
      drain();
    end
  endtask

  // HAND-OVER
  task automatic t_handover();
    base_cfg(50000000);
    cfg.lossless = 8'hFF;
    scfg.enable = 1'b1;
    settle_cfg();
    ret_hold[3] = 1'b1;

    // enter spill mode, ring not caught up
    scfg.spill_cells[3] = '0;
    wait_cycles(2);
    send(3, 300, 1'b0, 0);
    wait_idle();
    scfg.spill_cells[3] = '1;
    wait_cycles(5);
    if (!spill_mode[3]) fail("hand-over: class not spilling");
    send(3, 200, 1'b0, 0);
    wait_idle();
    if (n_hand[3] != 0) fail("hand-over: taken before the ring caught up");

    // caught up: the next SOF hands the class over with the new epoch
    caught_drv[3] = 1'b1;
    wait_cycles(3);
    send(3, 700, 1'b0, 0);
    wait_idle();
    if (n_hand[3] != 1 || spill_mode[3] || !spill_epoch[3])
      fail($sformatf("hand-over: %0d hand-overs, spill %0b, epoch %0b", n_hand[3], spill_mode[3],
                     spill_epoch[3]));

    // re-entry before the join, then no second hand-over until the pool joins.
    // The class's entry level is raised now, so a low pool makes it spill.
    scfg.reserve_cells = 13'd8000;
    wait_cycles(2);
    send(3, 100, 1'b0, 0);
    wait_idle();
    scfg.reserve_cells = '0;
    wait_cycles(5);
    send(3, 100, 1'b0, 0);
    send(3, 1500, 1'b0, 2);
    wait_idle();
    if (n_hand[3] != 1 || !spill_mode[3])
      fail("hand-over: second hand-over before the previous join");
    join_lag = 3;
    wait_cycles(6);
    send(3, 64, 1'b0, 0);
    send(3, 64, 1'b0, 0);
    wait_idle();
    if (n_hand[3] != 2 || spill_mode[3] || spill_epoch[3])
      fail($sformatf("hand-over: %0d hand-overs after the join, spill %0b, epoch %0b", n_hand[3],
                     spill_mode[3], spill_epoch[3]));

    // no hand-over while the pool cannot take the frame and its join cell
    scfg.reserve_cells = 13'd8000;
    wait_cycles(2);
    send(3, 100, 1'b0, 0);
    wait_idle();
    scfg.reserve_cells = '0;
    while (pool_q[3].size() != 0) tick();
    wait_cycles(8);
    ext_resv = pool_free - (MAX_FRAME_CELLS + 1);
    wait_cycles(8);
    send(3, 100, 1'b0, 0);
    wait_idle();
    if (n_hand[3] != 2) fail("hand-over: taken without room for the join cell");
    ext_resv = 0;
    wait_cycles(8);
    send(3, 100, 1'b0, 0);
    wait_idle();
    if (n_hand[3] != 3) fail("hand-over: not taken with room");
    $display("hand-over: %0d hand-overs of class 3", n_hand[3]);

    caught_drv[3] = 1'b0;
    join_lag = -1;
    ret_hold[3] = 1'b0;
    for (int i = 0; i < 8; i++) release_ret(3);
    drain();
  endtask

  task automatic release_ret(int c);
    tick();
    ret_release = c;
  endtask

  // EVALUATION LATENCY
  task automatic t_latency();
    longint s;
    longint t0;
    s = DEEP ? 40000 : 800;
    base_cfg(s);
    cfg.lossless = 8'h01;
    cfg.xon_delta = '0;
    settle_cfg();
    deq_en[0] = 1'b0;
    while (!xoff[0]) begin
      send(0, unit_len(), 1'b0, 12);
      wait_idle();
    end
    // the frame that crossed the threshold ended at last_eof_cycle
    $display("latency: EOF to XOFF %0d cycles", xoff_rise_cycle[0] - last_eof_cycle);
    if (xoff_rise_cycle[0] - last_eof_cycle != 6) fail("latency: EOF to XOFF is not 6 cycles");
    deq_pct = 100;
    deq_en[0] = 1'b1;
    while (xoff[0]) begin
      tick();
      deq_en[0] = 1'b0;
      wait_cycles(12);
      deq_en[0] = 1'b1;
    end
    deq_en[0] = 1'b0;
    $display("latency: credit to XON %0d cycles", xoff_fall_cycle[0] - last_deq_cycle);
    if (xoff_fall_cycle[0] - last_deq_cycle != 6) fail("latency: credit to XON is not 6 cycles");
    // a pool limit change, sampled by the DUT in cycle t0
    t0 = cycle + 1;
    cfg.pool_limit = cfg.pool_limit - BYTE_CNT_W'(s);
    cfg_changed(40);
    wait_cycles(30);
    $display("latency: pool limit write to XOFF %0d cycles", xoff_rise_cycle[0] - t0);
    if (DEEP) begin
      cfg.pool_limit = cfg.pool_limit + BYTE_CNT_W'(s);
      cfg_changed(40);
      wait_cycles(30);
      t0 = cycle + 1;
      cfg.span_km = 8'd1;
      cfg_changed(40);
      wait_cycles(30);
      $display("latency: span write to XOFF %0d cycles", xoff_rise_cycle[0] - t0);
    end
    cfg_changed(2);
    drain();
  endtask

  // RESET IN MID-TRAFFIC
  task automatic t_reset();
    base_cfg(DEEP ? 300000 : 2000);
    cfg.lossless = 8'h0F;
    scfg.enable = DEEP;
    for (int c = 0; c < NUM_CLASSES; c++) scfg.spill_cells[c] = 13'd40;
    settle_cfg();
    for (int r = 0; r < 4; r++) begin
      for (int i = 0; i < 60; i++) send($urandom_range(7), 60 + $urandom_range(3000), 1'b0, 0);
      wait_cycles(200 + $urandom_range(400));
      reset_dut_keep_queue();
    end
    drain();
  endtask

  // Reset with frames still queued, so one starts in the first cycle after it
  task automatic reset_dut_keep_queue();
    force_reset = 1'b1;
    wait_cycles(9);
    send($urandom_range(7), 60 + $urandom_range(500), 1'b0, 0);
    wait_cycles(1);
    force_reset = 1'b0;
    wait_cycles(1);
    if (!in_valid || !in_beat.sof) fail("reset: no SOF in the first cycle after reset");
  endtask

  // RANDOM TRAFFIC, CONFIGURATION AND SPILL
  task automatic t_random(int frames);
    longint s;
    s = DEEP ? 50000 + $urandom_range(400000) : 300 + $urandom_range(3000);
    base_cfg(s);
    cfg.lossless = 8'($urandom());
    for (int c = 0; c < NUM_CLASSES; c++) cfg.alpha[c] = ALPHA_W'($urandom_range(15));
    cfg.xon_delta = DEEP ? BYTE_CNT_W'($urandom_range(5000)) : BYTE_CNT_W'($urandom_range(60));
    if ($urandom_range(3) == 0) pool_size = 300 + $urandom_range(1500);
    if (DEEP) begin
      scfg.enable = ($urandom_range(4) != 0);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        scfg.spill_cells[c] = CELL_CNT_W'($urandom_range(400));
        scfg.refill_cells[c] = CELL_CNT_W'($urandom_range(300));
      end
      scfg.reserve_cells = CELL_CNT_W'($urandom_range(300));
      ret_min = 1;
      ret_max = 1 + $urandom_range(600);
      drop_pct = $urandom_range(15);
      stage_drain_pct = 20 + $urandom_range(80);
    end
    settle_cfg();
    reset_dut();
    for (int i = 0; i < frames; i++) begin
      int len;
      case ($urandom_range(4))
        0: len = 60 + $urandom_range(8);
        1: len = 60 + $urandom_range(200);
        2: len = 1400 + $urandom_range(200);
        3: len = 9100 + $urandom_range(112);
        default: len = 60 + $urandom_range(9152);
      endcase
      send($urandom_range(7), len, ($urandom_range(99) < 3), ($urandom_range(3) == 0) ? $urandom_range(20) : 0);
      if (DEEP && $urandom_range(7) == 0) caught_drv[$urandom_range(7)] = ($urandom_range(2) != 0);
      if (DEEP && $urandom_range(200) == 0) join_lag = ($urandom_range(3) == 0) ? -1 : 2 + $urandom_range(20);
      if ($urandom_range(50) == 0) begin
        wait_idle();
        for (int c = 0; c < NUM_CLASSES; c++) deq_en[c] = ($urandom_range(2) != 0);
        deq_pct = $urandom_range(100);
        if (DEEP && $urandom_range(5) == 0) room_force = ($urandom_range(1) != 0) ? -1 : 0;
      end
    end
    wait_idle();
    room_force = -1;
    for (int c = 0; c < NUM_CLASSES; c++) caught_drv[c] = 1'b0;
    join_lag = -1;
    drain();
    pool_size = POOL_CELLS - NUM_CLASSES;
    begin
      int sum[5];
      sum = '{0, 0, 0, 0, 0};
      for (int c = 0; c < NUM_CLASSES; c++) begin
        sum[0] += n_accept[c];
        sum[1] += n_lossy[c];
        sum[2] += n_overrun[c];
        sum[3] += n_spilled[c];
        sum[4] += n_xoff_rise[c];
      end
      $display("random: accepted %0d, lossy drops %0d, overruns %0d, spilled %0d, XOFF edges %0d",
               sum[0], sum[1], sum[2], sum[3], sum[4]);
      if (DEEP)
        $display("random: %0d spill exits, %0d exits held by a SOF in the same cycle, %0d hand-overs, %0d entries at the raised level, %0d re-arms",
                 n_spill_exit, n_exit_blocked, n_hand.sum(), n_raised_spill.sum(), n_rearm.sum());
    end
  endtask
