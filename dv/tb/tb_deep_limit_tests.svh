  // POOL B CLAIMS AT THE RESERVE FLOOR

  localparam int CLAIM_WINDOW = 8;       // staleness of o_avail_cells, cycles
  localparam int CLAIM_MATCH = 400;      // o_pb_resv rise to the writer-1 SOF of its drain-through frame
  localparam int CLAIM_LEAST_CELLS = 9;  // one refill read reserves 8
  localparam int CLAIM_LAG = 3;          // writer-1 SOF of an idle writer to its o_pb_resv rise
  localparam int GUARANTEE_CAP = 152;
  localparam int ADMISSION_CLAIM = MAX_FRAME_CELLS + 1;  // a maximum frame and a join cell
  localparam int DRAIN_ROOM = 13;        // cells a drain-through frame leaves in the spill unit's view
  localparam int JUMBO_CELLS = 128;      // admission starts counted as maximum frames

  typedef struct {
    longint cycle;
    int     cls;
    int     cells;
    int     drain_cells;  // part of an o_pb_resv rise taken by a drain-through frame
    bit     matched;
  } claim_t;

  bit     claims_on = 1'b0;
  longint claims_start = 0;
  int     claim_resv_prev = 0;
  int     avail_log[$];       // o_avail_cells of every cycle from claims_start
  claim_t resv_rises[$];      // o_pb_resv rises not yet classified
  claim_t writer1_starts[$];  // writer-1 SOFs waiting for their rise
  claim_t admission_claims[$];
  claim_t drain_claims[$];
  claim_t guarantee_claims[$];
  int     least_free_less_resv = 1 << 30;
  longint free_below_resv = 0;
  int     drain_delay_most = 0;
  int     appended[NUM_CLASSES];  // writer-1 appends per class since clear_claims
  bit     claims_trace = 1'b0;

  // Client length from the testbench header in the first beat of a frame
  function automatic int beat_frame_len(logic [DATA_W-1:0] data);
    int offset = 12;
    if ({data[8*offset+:8], data[8*(offset+1)+:8]} == ETYPE_VLAN) offset += 4;
    return int'({data[8*(offset+10)+:8], data[8*(offset+11)+:8]});
  endfunction

  function automatic void clear_claims();
    avail_log.delete();
    resv_rises.delete();
    writer1_starts.delete();
    admission_claims.delete();
    drain_claims.delete();
    guarantee_claims.delete();
    least_free_less_resv = 1 << 30;
    free_below_resv = 0;
    drain_delay_most = 0;
    claims_start = now;
    claim_resv_prev = gtm_pool_probe_pkg::resv_now;
    foreach (appended[c]) appended[c] = 0;
  endfunction

  // A rise of o_pb_resv is a drain-through claim when a writer-1 frame of at
  // least that many cells less one read starts within CLAIM_MATCH cycles, and
  // otherwise a guarantee claim. A frame takes the unmatched rise closest to
  // its size up to CLAIM_LAG cycles after its SOF, because an idle writer 1
  // starts the frame before the rise shows and a busy one starts it long
  // after. What a matched rise holds beyond its frame is a guarantee claim
  // made in the same cycle. A refill frame starts against
  // its read's reservation and brings no rise, and a read alone brings 8 cells.
  function automatic void classify_rises(bit flush);
    while (resv_rises.size() > 0 && (flush || now - resv_rises[0].cycle > CLAIM_MATCH)) begin
      claim_t rise = resv_rises.pop_front();
      claim_t part = rise;
      if (rise.matched) begin
        part.cells = rise.drain_cells;
        drain_claims.push_back(part);
      end
      if (rise.cells - rise.drain_cells >= CLAIM_LEAST_CELLS) begin
        part.cells = rise.cells - rise.drain_cells;
        part.cls = -1;
        guarantee_claims.push_back(part);
      end
    end
  endfunction

  // Sampled at the falling edge, after the probe has taken the rising edge.
  // The locals are assigned, not initialized, because an initializer in a
  // static block runs once at time zero.
  always @(negedge clk) begin
    int     avail;
    int     resv;
    int     free_less;
    int     best;
    claim_t start;
    if (rst_n && dut.pb_wr1_append.valid) appended[dut.pb_wr1_append.cls]++;
    if (rst_n && claims_on) begin
      avail = gtm_pool_probe_pkg::avail_now;
      resv = gtm_pool_probe_pkg::resv_now;
      free_less = gtm_pool_probe_pkg::free_now - resv;
      avail_log.push_back(avail);
      if (free_less < least_free_less_resv) least_free_less_resv = free_less;
      if (free_less < 0) free_below_resv++;

      // Admission claim: a writer-0 SOF reserves a maximum frame
      if (dut.pb_wr0_valid && dut.pb_wr0_beat.sof)
        admission_claims.push_back('{now, int'(dut.pb_wr0_beat.cls), cells_of(beat_frame_len(dut.pb_wr0_beat.data)),
                                     0, 1'b0});

      // Spill unit claims
      if (resv - claim_resv_prev >= CLAIM_LEAST_CELLS)
        resv_rises.push_back('{now, -1, resv - claim_resv_prev, 0, 1'b0});
      if (claims_trace && resv != claim_resv_prev)
        $display("[%0d] o_pb_resv %0d to %0d, o_avail_cells %0d", now, claim_resv_prev, resv, avail);
      if (claims_trace && dut.pb_wr0_valid && dut.pb_wr0_beat.sof)
        $display("[%0d] writer 0 SOF class %0d, %0d bytes", now, dut.pb_wr0_beat.cls,
                 beat_frame_len(dut.pb_wr0_beat.data));
      if (dut.pb_wr1_valid && dut.pb_wr1_ready && dut.pb_wr1_beat.sof) begin
        start = '{now, int'(dut.pb_wr1_beat.cls), cells_of(beat_frame_len(dut.pb_wr1_beat.data)), 0, 1'b0};
        if (claims_trace)
          $display("[%0d] writer 1 SOF class %0d, %0d bytes", now, start.cls, beat_frame_len(dut.pb_wr1_beat.data));
        if (start.cells >= CLAIM_LEAST_CELLS) writer1_starts.push_back(start);
      end

      // Writer-1 starts take their rise once it can show
      while (writer1_starts.size() > 0 && now - writer1_starts[0].cycle > CLAIM_LAG) begin
        start = writer1_starts.pop_front();
        best = -1;
        foreach (resv_rises[i]) begin
          if (!resv_rises[i].matched && resv_rises[i].cells >= start.cells - CLAIM_LEAST_CELLS
              && resv_rises[i].cycle <= start.cycle + CLAIM_LAG
              && (best < 0 || distance(resv_rises[i].cells, start.cells) < distance(resv_rises[best].cells, start.cells)))
            best = i;
        end
        if (best >= 0) begin
          resv_rises[best].matched = 1'b1;
          resv_rises[best].cls = start.cls;
          resv_rises[best].drain_cells = (start.cells < resv_rises[best].cells) ? start.cells : resv_rises[best].cells;
          if (int'(start.cycle - resv_rises[best].cycle) > drain_delay_most)
            drain_delay_most = int'(start.cycle - resv_rises[best].cycle);
        end
      end
      classify_rises(1'b0);
      claim_resv_prev = resv;
    end
  end

  function automatic int distance(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic int logged_avail(longint cycle);
    longint index = cycle - claims_start - 1;
    if (index < 0 || index >= avail_log.size()) return 1 << 30;
    return avail_log[index];
  endfunction

  // Windows with a guarantee claim, a drain-through claim and an admission
  // start within CLAIM_WINDOW cycles, with o_avail_cells under RESERVE_CELLS
  // and one maximum frame just before the first of them. With one_beat set a
  // window also needs a one-beat admission start and a maximum-frame start in
  // the same span. A window separates the guarantee rules when a guarantee of
  // GUARANTEE_CAP cells, with the drain-through frame still fitting, would
  // leave less than zero after the other claims. Returns the number of windows.
  function automatic int report_windows(string label, bit one_beat, output int separating);
    int    found = 0;
    int    best_spread = 1 << 30;
    int    least_after = 1 << 30;
    string best = "none";
    separating = 0;
    foreach (guarantee_claims[g]) begin
      claim_t guarantee = guarantee_claims[g];
      foreach (drain_claims[d]) begin
        claim_t drain = drain_claims[d];
        longint window_start;
        longint window_end;
        int     avail_start;
        int     least = 1 << 30;
        int     spread;
        int     jumbos = 0;
        int     one_beats = 0;
        int     admissions = 0;
        int     first_admission = -1;
        string  text;
        if (drain.cycle < guarantee.cycle - CLAIM_WINDOW || drain.cycle > guarantee.cycle + CLAIM_WINDOW) continue;
        window_start = (drain.cycle < guarantee.cycle) ? drain.cycle : guarantee.cycle;
        window_end = (drain.cycle > guarantee.cycle) ? drain.cycle : guarantee.cycle;
        foreach (admission_claims[a]) begin
          if (admission_claims[a].cycle < window_end - CLAIM_WINDOW) continue;
          if (admission_claims[a].cycle > window_start + CLAIM_WINDOW) break;
          admissions++;
          if (first_admission < 0) first_admission = a;
          if (admission_claims[a].cells == 1) one_beats++;
          if (admission_claims[a].cells >= JUMBO_CELLS) jumbos++;
          if (admission_claims[a].cycle < window_start) window_start = admission_claims[a].cycle;
          if (admission_claims[a].cycle > window_end) window_end = admission_claims[a].cycle;
        end
        if (admissions == 0) continue;
        spread = int'(window_end - window_start);
        avail_start = logged_avail(window_start);
        for (longint t = window_start; t <= window_end + CLAIM_WINDOW; t++)
          if (logged_avail(t + 1) < least) least = logged_avail(t + 1);
        text = $sformatf("guarantee claim of %0d cells at cycle %0d, drain-through claim of %0d cells (class %0d) at cycle %0d, %0d admission starts from cycle %0d (class %0d, %0d one-beat, %0d maximum), o_avail_cells %0d before the first and least %0d after",
                         guarantee.cells, guarantee.cycle, drain.cells, drain.cls, drain.cycle, admissions,
                         admission_claims[first_admission].cycle, admission_claims[first_admission].cls,
                         one_beats, jumbos, avail_start, least);
        if (avail_start >= RESERVE_CELLS_LEAST + MAX_FRAME_CELLS) continue;
        if (spread <= CLAIM_WINDOW && (!one_beat || (one_beats > 0 && jumbos > 0))) begin
          if (found == 0) $display("%s: first window: %s", label, text);
          found++;
          if (least < least_after) least_after = least;
          if (avail_start - GUARANTEE_CAP >= drain.cells + DRAIN_ROOM
              && avail_start - GUARANTEE_CAP - drain.cells - ADMISSION_CLAIM < 0)
            separating++;
        end else if (spread < best_spread) begin
          best_spread = spread;
          best = $sformatf("%0d cycles apart: %s", spread, text);
        end
      end
    end
    if (found == 0) $display("%s: no window; closest near the floor %s", label, best);
    else
      $display("%s: %0d windows, least o_avail_cells %0d in them; in %0d of them a guarantee of %0d cells would have left o_avail_cells below zero",
               label, found, least_after, separating, GUARANTEE_CAP);
    report_claim_gaps(label);
    return found;
  endfunction

  function automatic void report_claim_gaps(string label);
    longint after_guarantee = 1 << 30;
    longint after_drain = 1 << 30;
    int     guarantee_cells = 0;
    int     drain_cells = 0;
    int     d = 0;
    foreach (guarantee_claims[g]) begin
      while (d < drain_claims.size() && drain_claims[d].cycle < guarantee_claims[g].cycle) begin
        if (guarantee_claims[g].cycle - drain_claims[d].cycle < after_drain) begin
          after_drain = guarantee_claims[g].cycle - drain_claims[d].cycle;
          drain_cells = drain_claims[d].cells;
        end
        d++;
      end
      if (d < drain_claims.size() && drain_claims[d].cycle - guarantee_claims[g].cycle < after_guarantee) begin
        after_guarantee = drain_claims[d].cycle - guarantee_claims[g].cycle;
        guarantee_cells = guarantee_claims[g].cells;
      end
    end
    $display("%s: least gap from a guarantee claim (%0d cells) to the next drain-through claim %0d cycles, from a drain-through claim (%0d cells) to the next guarantee claim %0d cycles",
             label, guarantee_cells, after_guarantee, drain_cells, after_drain);
  endfunction

  // Queues frames on the far extender one after another, in this order
  task automatic queue_in_order(gtm_frame frames[$]);
    foreach (frames[i]) begin
      u_span.queue_frame(frames[i]);
      while (u_span.gen_q[frames[i].prio].size() > 0) @(posedge clk);
    end
  endtask

  // CLAIMS AT THE FLOOR
  // Pool B is held near RESERVE_CELLS by class 0, paused, whose level is
  // steered before every attempt. An attempt sends, back to back, a class 2
  // maximum frame, a 60-byte frame of a paused claimant class, a class 2 frame
  // of 4,400 to 5,000 bytes and a class 5 maximum frame (with one_beat set,
  // one or two one-beat class 5 frames ahead of it). Classes 2 and the claimants
  // spill every frame (SPILL_CELLS 0). Class 2's ring stays caught up, so its
  // frames drain through, and the claimant's ring is empty, so the claimant
  // frame, which may not drain through while its class is paused, is the
  // ring's first data. Staging keeps the claimant frame until the first class
  // 2 frame has left for writer 1, about 150 cycles, and the second class 2
  // frame is sized so that its EOF, and the class 5 start behind it, arrive
  // at about that time.
  localparam int FLOOR_TARGET = 350;  // o_avail_cells wanted at the class 5 start
  localparam int FLOOR_CLAIMANTS[4] = '{1, 3, 4, 6};
  localparam int FLOOR_HOLD_FIRST = 3300;

  int floor_sent[NUM_CLASSES];

  task automatic floor_pause(int cls, int quanta);
    u_local.send_pfc(8'(1 << cls), one_time(cls, quanta));
  endtask

  // Class 0 filler frames raise the level, short releases lower it
  task automatic floor_steer(int error);
    if (error > 12) begin
      while (error > 0) begin
        int cells = (error > MAX_FRAME_CELLS - 1) ? MAX_FRAME_CELLS - 1 : error;
        u_span.queue_frame(new_frame(DIR_S2L, (cells * BEAT_BYTES > 60) ? cells * BEAT_BYTES - 4 : 60, 0));
        error -= cells;
      end
      while (u_span.pending() > 0) wait_cycles(10);
      wait_cycles(100);
    end else if (error < -12) begin
      int target = int'(dut.pb_class_cells[0]) + error;
      longint start = now;
      floor_pause(0, 0);
      while (int'(dut.pb_class_cells[0]) > target && now - start < 2000) @(posedge clk);
      floor_pause(0, 65535);
      wait_cycles(300);
    end
  endtask

  task automatic claims_at_floor(string label, bit one_beat, int attempts, output int windows,
                                 output int separating);
    longint last_refresh;
    int     target = FLOOR_TARGET;
    int     drain_least = 4400;
    int     drain_most = 5000;
    int     one_beat_most = 2;
    int     offset = -150;  // class 5 start level less the idle level, learned
    int     spilled5 = 0;
    int     hits = 0;
    bit     trace = $test$plusargs("FLOOR_TRACE");
    claims_trace = $test$plusargs("CLAIMS_TRACE");
    void'($value$plusargs("FLOOR_TARGET=%d", target));
    void'($value$plusargs("DRAIN_LEAST=%d", drain_least));
    void'($value$plusargs("DRAIN_MOST=%d", drain_most));
    void'($value$plusargs("ONE_BEAT_MOST=%d", one_beat_most));
    deep_setup();
    reg_write(REG_RESERVE_CELLS, 32'(RESERVE_CELLS_LEAST));
    model.cfg.spill.reserve_cells = CELL_CNT_W'(RESERVE_CELLS_LEAST);
    set_spill_cells(0, 4000, REFILL_CELLS_LEAST);
    set_spill_cells(2, 0, REFILL_CELLS_LEAST);
    set_spill_cells(5, 4000, REFILL_CELLS_LEAST);
    foreach (FLOOR_CLAIMANTS[i]) set_spill_cells(FLOOR_CLAIMANTS[i], 0, REFILL_CELLS_LEAST);
    apb_sync();
    foreach (floor_sent[c]) floor_sent[c] = 0;

    // Class 0 and the claimants paused, class 0 fills pool B
    floor_pause(0, 65535);
    foreach (FLOOR_CLAIMANTS[i]) floor_pause(FLOOR_CLAIMANTS[i], 65535);
    last_refresh = now;
    wait_cycles(300);
    while (int'(dut.pb_class_cells[0]) < FLOOR_HOLD_FIRST) begin
      u_span.queue_frame(new_frame(DIR_S2L, 4000, 0));
      while (u_span.pending() > 0) wait_cycles(20);
      wait_cycles(20);
    end
    wait_cycles(1000);
    gtm_pool_probe_pkg::clear();
    gtm_pool_probe_pkg::collect = 1'b1;
    wait_cycles(2);
    @(negedge clk);
    clear_claims();
    claims_on = 1'b1;

    for (int attempt = 0; attempt < attempts; attempt++) begin
      int       claimant = FLOOR_CLAIMANTS[attempt % 4];
      int       idle;
      int       level = -1;
      int       drain_len = $urandom_range(drain_least, drain_most);
      int       first_admission;
      gtm_frame frames[$];

      if (now - last_refresh > PAUSE_REFRESH_CYCLES) begin
        floor_pause(0, 65535);
        foreach (FLOOR_CLAIMANTS[i]) floor_pause(FLOOR_CLAIMANTS[i], 65535);
        last_refresh = now;
        wait_cycles(100);
      end

      // The claimant's ring must hold nothing, so a short release lets it drain
      if (appended[claimant] != floor_sent[claimant]) begin
        longint start = now;
        floor_pause(claimant, 0);
        while (appended[claimant] != floor_sent[claimant] && now - start < 20_000) @(posedge clk);
        floor_pause(claimant, 65535);
        wait_cycles(200);
      end

      idle = gtm_pool_probe_pkg::avail_now;
      floor_steer(idle - (target - offset));
      idle = gtm_pool_probe_pkg::avail_now;

      first_admission = admission_claims.size();
      frames.push_back(new_frame(DIR_S2L, MAX_FRAME_BYTES, 2));
      frames.push_back(new_frame(DIR_S2L, 60, claimant));
      frames.push_back(new_frame(DIR_S2L, drain_len, 2));
      if (one_beat)
        for (int i = $urandom_range(1, one_beat_most); i > 0; i--) frames.push_back(new_frame(DIR_S2L, 60, 5));
      frames.push_back(new_frame(DIR_S2L, MAX_FRAME_BYTES, 5));
      queue_in_order(frames);
      floor_sent[claimant]++;
      while (u_span.pending() > 0) wait_cycles(10);
      wait_cycles(400);

      // Level at the class 5 maximum frame, or none when it spilled
      for (int i = first_admission; i < admission_claims.size(); i++)
        if (admission_claims[i].cls == 5 && admission_claims[i].cells >= JUMBO_CELLS)
          level = logged_avail(admission_claims[i].cycle);
      if (level < 0) begin
        spilled5++;
        offset -= 40;
      end else begin
        offset += (level - idle - offset) / 2;
        if (level < RESERVE_CELLS_LEAST + MAX_FRAME_CELLS) hits++;
      end
      if (trace)
        $display("%s: attempt %0d claimant %0d, drain-through frame %0d bytes, idle o_avail_cells %0d, class 5 start at %0d, offset %0d, %0d guarantee and %0d drain-through claims so far",
                 label, attempt, claimant, drain_len, idle, level, offset, guarantee_claims.size(), drain_claims.size());
    end
    wait_cycles(100);
    claims_on = 1'b0;
    classify_rises(1'b1);

    $display("%s: RESERVE_CELLS %0d, %0d attempts, class 5 started in pool B under RESERVE_CELLS and one maximum frame in %0d and spilled in %0d; %0d guarantee claims, %0d drain-through claims (SOF at most %0d cycles after the claim), %0d admission starts",
             label, RESERVE_CELLS_LEAST, attempts, hits, spilled5, guarantee_claims.size(), drain_claims.size(),
             drain_delay_most, admission_claims.size());
    windows = report_windows(label, one_beat, separating);
    $display("%s: window reached %0d times within %0d cycles near the floor; least o_avail_cells %0d, %0d cycles below zero; least free cells less o_pb_resv %0d, %0d cycles below zero",
             label, windows, CLAIM_WINDOW, gtm_pool_probe_pkg::least_avail, gtm_pool_probe_pkg::below_zero,
             least_free_less_resv, free_below_resv);
    if (windows == 0) tb_error("the window was not reached");
    if (gtm_pool_probe_pkg::below_zero != 0) tb_error("pool B free cells fell below its reservations");
    if (free_below_resv != 0) tb_error("pool B free cells fell below the spill unit's reservation");
    gtm_pool_probe_pkg::collect = 1'b0;

    floor_pause(0, 0);
    foreach (FLOOR_CLAIMANTS[i]) floor_pause(FLOOR_CLAIMANTS[i], 0);
    drain(400_000);
    print_hbm(label);
    expect_no_seg_drop();
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  // M4: a ring's first data, an admission start and a drain-through frame in
  // one window near the floor
  task automatic test_deep_m4_window();
    int attempts = 80;
    int windows;
    int separating;
    void'($value$plusargs("ATTEMPTS=%d", attempts));
    claims_at_floor("deep m4 window", 1'b0, attempts, windows, separating);
  endtask

  // LINE RATE AT 100 KM
  // Line rate both ways over 100 km with random pauses from both partners.
  // Every LONG_PAUSE_EVERY cycles the local switch pauses every class for
  // 65,535 quanta, so the far end's frames fill the deep buffer past XOFF.
  // The pool limit is cut to the headroom plus 1 MB so that the run reaches
  // it, as in the lossless tests.
  localparam int LONG_PAUSE_EVERY = 200_000;
  localparam int LONG_PAUSE_QUANTA = 65535;

  bit long_pauses_on = 1'b0;

  // The first long pause waits for the far end's first frames to cross the
  // fiber, or it runs out before anything arrives
  task automatic local_long_pauses();
    longint last_long;
    wait_cycles(u_span.delay_cycles);
    u_local.send_pfc(8'hFF, all_times(LONG_PAUSE_QUANTA));
    last_long = now;
    while (long_pauses_on) begin
      wait_cycles($urandom_range(1000, 6000));
      if (!long_pauses_on) break;
      if (now - last_long >= LONG_PAUSE_EVERY) begin
        u_local.send_pfc(8'hFF, all_times(LONG_PAUSE_QUANTA));
        last_long = now;
      end else if (now - last_long > longint'(real'(LONG_PAUSE_QUANTA) * quantum_cycles(RATE_100G))) begin
        int prio = $urandom_range(NUM_PRIOS - 1);
        u_local.send_pfc(8'(1 << prio), one_time(prio, pause_times[$urandom_range(4)]));
      end
    end
  endtask

  task automatic test_line_rate_100km();
    int     frames = 3000;
    longint h;
    longint s;
    longint xoffs = 0;
    void'($value$plusargs("FRAMES=%d", frames));
    start_test();
    h = model.headroom(DIR_S2L);
    set_pool_limit(DIR_S2L, 32'(h + 1_000_000));
    apb_sync();
    s = model.shared_pool(DIR_S2L);
    u_hbm.set_seed(int'(seed));
    u_hbm.set_latency(HBM_LATENCY_500NS, HBM_LATENCY_500NS);
    u_hbm.set_backpressure(20);
    send_frames(PORT_LOCAL, frames, 60, MAX_FRAME_BYTES, 8'hFF, 10);
    send_frames(PORT_SPAN, frames, 60, MAX_FRAME_BYTES, 8'hFF, 10);
    pause_times = '{500, 1000, 2000, 5000, 20000};
    random_pauses_on = 1'b1;
    long_pauses_on = 1'b1;
    fork
      local_long_pauses();
      random_pauses(PORT_SPAN, 1000, 6000, 8'hFF);
    join_none
    // The random pauses keep the partners' queues busy, so only data frames
    // are waited for, and the far end's last PFC frames are given time to
    // cross the fiber
    while (data_pending() > 0 && now < watchdog_cycles - 600_000) wait_cycles(100);
    random_pauses_on = 1'b0;
    long_pauses_on = 1'b0;
    wait_cycles(10);
    u_local.send_pfc(8'hFF, all_times(0));
    u_span.send_pfc(8'hFF, all_times(0));
    wait_cycles(u_span.delay_cycles + 2000);
    print_throughput("line rate 100km");
    for (int c = 0; c < NUM_CLASSES; c++) xoffs += model.xoff_rises[PORT_SPAN][c];
    $display("line rate 100km: PFC sent %0d on local TX and %0d on span TX, %0d XOFF rises on span TX, highest use %0d cells and %0d bytes against S %0d and P %0d",
             model.tx_pfc[PORT_LOCAL], model.tx_pfc[PORT_SPAN], xoffs, model.max_l2s_total, model.max_s2l_total, s,
             h + 1_000_000);
    if (xoffs == 0) tb_error("the deep buffer never reached XOFF");
    if (model.max_s2l_total < s) tb_error("the deep buffer never reached its shared pool");
    drain(600_000);
    print_hbm("line rate 100km");
    expect_no_seg_drop();
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  // SMALLEST SEGMENT COUNT
  localparam int SEG_POOL_EXTRA = 600_000;  // shared pool over the headroom, bytes

  // Writes below the smallest SEG_COUNT are refused and leave the register
  // as it was. Then every class spills into a ring area of that many
  // segments. An area that small drops a spilled frame when no segment is
  // free, so every frame must either leave local TX once and in order or be
  // counted in SEG_DROP_FRAMES, and every ring must drain once traffic stops.
  // The pool limit keeps the rings short, so drops stay rare.
  task automatic test_deep_seg_least();
    logic [31:0] dummy;
    logic [31:0] mode;
    logic [7:0]  seen_mode = '0;
    longint      last_pause;
    longint      start;
    longint      drops = 0;
    longint      spilled_total = 0;
    longint      refilled_total = 0;
    deep_setup();
    apb_expect(1'b1, REG_SEG_COUNT, 32'(SEG_COUNT_LEAST - 1), 1'b1, dummy);
    expect_value("SEG_COUNT", REG_SEG_COUNT, 32'd1024);
    apb_expect(1'b1, REG_SEG_COUNT, 32'd1, 1'b1, dummy);
    expect_value("SEG_COUNT", REG_SEG_COUNT, 32'd1024);
    apb_expect(1'b1, REG_SEG_COUNT, 32'h0000_0000, 1'b1, dummy, 4'b0010);
    expect_value("SEG_COUNT", REG_SEG_COUNT, 32'd1024);
    apb_expect(1'b1, REG_SEG_COUNT, 32'(SEG_COUNT_LEAST), 1'b0, dummy);
    expect_value("SEG_COUNT", REG_SEG_COUNT, 32'(SEG_COUNT_LEAST));
    set_pool_limit(DIR_S2L, 32'(model.headroom(DIR_S2L) + SEG_POOL_EXTRA));
    apb_sync();
    model.expect_hbm_err = 1'b1;
    model.hbm_err_loose = 1'b1;
    model.tail_loss_ok = 1'b1;

    // Every class spills under a long local pause
    u_local.send_pfc(8'hFF, all_times(65535));
    last_pause = now;
    wait_cycles(300);
    send_frames(PORT_SPAN, 1500, 60, MAX_FRAME_BYTES, 8'hFF);
    send_frames(PORT_LOCAL, 200, 60, 1500, 8'hFF);
    start = now;
    while (seen_mode != 8'hFF && now - start < 300_000) begin
      wait_cycles(200);
      seen_mode |= dut.status.spill_mode;
      if (now - last_pause > PAUSE_REFRESH_CYCLES) begin
        u_local.send_pfc(8'hFF, all_times(65535));
        last_pause = now;
      end
    end
    $display("deep seg least: SEG_COUNT %0d, spill mode seen %02h after %0d cycles, %0d segments in use", SEG_COUNT_LEAST,
             seen_mode, now - start, dut.status.seg_used);
    if (seen_mode != 8'hFF) tb_error($sformatf("spill mode %02h, expected every class spilling", seen_mode));

    // Release with random local pauses while the rings drain
    u_local.send_pfc(8'hFF, all_times(0));
    pause_times = '{500, 1000, 2000, 5000, 20000};
    random_pauses_on = 1'b1;
    fork
      random_pauses(PORT_LOCAL, 2000, 8000, 8'hFF);
    join_none
    while (u_span.pending() > 0 && now < watchdog_cycles - 400_000) wait_cycles(500);
    random_pauses_on = 1'b0;
    wait_cycles(10);
    u_local.send_pfc(8'hFF, all_times(0));
    drain(400_000);

    // Every ring drains and the spill clock stops
    start = now;
    reg_read(REG_SPILL_MODE, mode);
    while (mode[8:0] != 0 && now - start < 50_000) begin
      wait_cycles(100);
      reg_read(REG_SPILL_MODE, mode);
    end
    if (mode[8:0] != 0) tb_error($sformatf("SPILL_MODE %h after the drain", mode));

    for (int c = 0; c < NUM_CLASSES; c++) begin
      longint spilled;
      longint refilled;
      longint dropped;
      read_class_counter(CNT_SPILL_FRAMES, c, spilled);
      read_class_counter(CNT_REFILL_FRAMES, c, refilled);
      read_class_counter(CNT_SEG_DROP_FRAMES, c, dropped);
      if (spilled == 0) tb_error($sformatf("class %0d never spilled", c));
      if (refilled != spilled - dropped)
        tb_error($sformatf("class %0d: %0d refilled, expected %0d spilled less %0d dropped", c, refilled, spilled,
                           dropped));
      spilled_total += spilled;
      refilled_total += refilled;
      drops += dropped;
    end
    print_hbm("deep seg least");
    print_throughput("deep seg least");
    $display("deep seg least: %0d frames spilled, %0d refilled, %0d dropped for want of a segment, %0d frames missing at local TX, %0d flagged",
             spilled_total, refilled_total, drops, model.hbm_gap_frames, model.hbm_err_seen);
    if (drops != model.hbm_gap_frames)
      tb_error($sformatf("SEG_DROP_FRAMES is %0d, %0d frames missing", drops, model.hbm_gap_frames));
    if (model.hbm_err_seen != 0) tb_error($sformatf("%0d frames left with the error flag", model.hbm_err_seen));
    expect_irq(IRQ_SEG_DROP, drops > 0);
    expect_irq(IRQ_HBM_RD_ERR, 1'b0);
    expect_irq(IRQ_FRAMES_LOST, 1'b0);
    check_idle();
  endtask

  // SMALLEST REFILL TARGET
  localparam int REFILL_CELLS_LEAST = 448;
  localparam int REFILL_WINDOW = 100_000;
  localparam int REFILL_BACKLOG_FRAMES = 400;

  // One class at the smallest accepted refill target, 500 ns reads and 20%
  // backpressure. A pause builds a ring backlog, then the class arrives at
  // line rate in a random mix and must leave local TX at line rate while it
  // stays in spill mode for the whole window.
  task automatic test_deep_refill_least();
    logic [31:0] dummy;
    longint      start;
    longint      reads_before;
    longint      spilling = 0;
    int          frames;
    real         rate;
    deep_setup();
    u_hbm.set_latency(HBM_LATENCY_500NS, HBM_LATENCY_500NS);
    apb_expect(1'b1, 16'h0540, 32'(REFILL_CELLS_LEAST - 1), 1'b1, dummy);
    expect_value("REFILL_CELLS[0]", 16'h0540, 32'd480);
    set_spill_cells(0, 512, REFILL_CELLS_LEAST);
    apb_sync();
    expect_value("REFILL_CELLS[0]", 16'h0540, 32'(REFILL_CELLS_LEAST));

    // Backlog in the ring
    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(300);
    for (int i = 0; i < REFILL_BACKLOG_FRAMES; i++)
      u_span.queue_frame(new_frame(DIR_S2L, random_length(60, MAX_FRAME_BYTES), 0));
    while (u_span.pending() > 0) wait_cycles(100);
    wait_cycles(2000);
    if (!dut.status.spill_mode[0]) tb_error("class 0 did not spill under its pause");

    // Line-rate arrivals for the window and some margin
    frames = int'(real'(REFILL_WINDOW + 40_000) / wire_cycles(2100, RATE_100G));
    for (int i = 0; i < frames; i++) u_span.queue_frame(new_frame(DIR_S2L, random_length(60, MAX_FRAME_BYTES), 0));
    u_local.send_pfc(8'h01, one_time(0, 0));
    wait_cycles(10_000);
    u_local.u_sink.clear_counts();
    reads_before = u_hbm.read_bursts;
    start = now;
    while (now - start < REFILL_WINDOW) begin
      @(posedge clk);
      if (dut.status.spill_mode[0]) spilling++;
    end
    rate = u_local.u_sink.gbps();
    $display("deep refill least: REFILL_CELLS %0d, local TX %0.2f Gb/s over %0d cycles, class 0 spilling in %0d of them, %0d read bursts, %0d most outstanding, span RX %0d frames left",
             REFILL_CELLS_LEAST, rate, REFILL_WINDOW, spilling, u_hbm.read_bursts - reads_before,
             u_hbm.max_outstanding_reads, u_span.pending());
    if (spilling != REFILL_WINDOW) tb_error("class 0 left spill mode inside the window");
    if (u_span.pending() == 0) tb_error("the arrivals ended inside the window");
    if (rate < 97.0) tb_error($sformatf("local TX at %0.2f Gb/s through HBM, expected line rate", rate));
    drain(600_000);
    print_hbm("deep refill least");
    expect_no_seg_drop();
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  initial begin
    known_tests.push_back("deep_m4_window");
    known_tests.push_back("line_rate_100km");
    known_tests.push_back("deep_seg_least");
    known_tests.push_back("deep_refill_least");
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_seg_least") begin
      test_deep_seg_least();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_refill_least") begin
      test_deep_refill_least();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_m4_window") begin
      test_deep_m4_window();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "line_rate_100km") begin
      test_line_rate_100km();
      report();
    end
  end
