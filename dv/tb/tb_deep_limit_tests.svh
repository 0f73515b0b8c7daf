  // POOL B CLAIMS AT THE RESERVE FLOOR

  localparam int CLAIM_WINDOW = 8;     // staleness of o_avail_cells, cycles
  localparam int CLAIM_MATCH = 16;     // o_pb_resv rise to the writer-1 SOF of its drain-through frame
  localparam int CLAIM_LEAST_CELLS = 9;  // one refill read reserves 8

  typedef struct {
    longint cycle;
    int     cls;
    int     cells;
    int     avail_before;  // o_avail_cells in the cycle before the claim
    bit     matched;
  } claim_t;

  bit     claims_on = 1'b0;
  longint claims_start = 0;
  int     claim_resv_prev = 0;
  int     claim_avail_prev = 0;
  int     avail_log[$];       // o_avail_cells of every cycle from claims_start
  claim_t resv_rises[$];      // o_pb_resv rises not yet classified
  claim_t admission_claims[$];
  claim_t drain_claims[$];
  claim_t guarantee_claims[$];
  int     least_free_less_resv = 1 << 30;
  longint free_below_resv = 0;
  int     drain_delay_most = 0;

  // Client length from the testbench header in the first beat of a frame
  function automatic int beat_frame_len(logic [DATA_W-1:0] data);
    int offset = 12;
    if ({data[8*offset+:8], data[8*(offset+1)+:8]} == ETYPE_VLAN) offset += 4;
    return int'({data[8*(offset+10)+:8], data[8*(offset+11)+:8]});
  endfunction

  function automatic void clear_claims();
    avail_log.delete();
    resv_rises.delete();
    admission_claims.delete();
    drain_claims.delete();
    guarantee_claims.delete();
    least_free_less_resv = 1 << 30;
    free_below_resv = 0;
    drain_delay_most = 0;
    claims_start = now;
    claim_resv_prev = gtm_pool_probe_pkg::resv_now;
    claim_avail_prev = gtm_pool_probe_pkg::avail_now;
  endfunction

  // A rise of o_pb_resv is a drain-through claim when a writer-1 frame of that
  // many cells starts within CLAIM_MATCH cycles, and otherwise a guarantee
  // claim. A refill frame starts against its read's reservation and brings no
  // rise, and a read alone brings 8 cells.
  function automatic void classify_rises(bit flush);
    while (resv_rises.size() > 0 && (flush || now - resv_rises[0].cycle > CLAIM_MATCH)) begin
      claim_t rise = resv_rises.pop_front();
      if (rise.matched) drain_claims.push_back(rise);
      else guarantee_claims.push_back(rise);
    end
  endfunction

  // Sampled at the falling edge, after the probe has taken the rising edge
  always @(negedge clk) begin
    if (rst_n && claims_on) begin
      int avail = gtm_pool_probe_pkg::avail_now;
      int resv = gtm_pool_probe_pkg::resv_now;
      int free_less = gtm_pool_probe_pkg::free_now - resv;
      avail_log.push_back(avail);
      if (free_less < least_free_less_resv) least_free_less_resv = free_less;
      if (free_less < 0) free_below_resv++;

      // Admission claim: a writer-0 SOF reserves a maximum frame
      if (dut.pb_wr0_valid && dut.pb_wr0_beat.sof)
        admission_claims.push_back('{now, int'(dut.pb_wr0_beat.cls), MAX_FRAME_CELLS, claim_avail_prev, 1'b0});

      // Spill unit claims
      if (resv - claim_resv_prev >= CLAIM_LEAST_CELLS)
        resv_rises.push_back('{now, -1, resv - claim_resv_prev, claim_avail_prev, 1'b0});
      if (dut.pb_wr1_valid && dut.pb_wr1_ready && dut.pb_wr1_beat.sof) begin
        claim_t start;
        start = '{now, int'(dut.pb_wr1_beat.cls), cells_of(beat_frame_len(dut.pb_wr1_beat.data)), 0, 1'b0};
        foreach (resv_rises[i]) begin
          if (!resv_rises[i].matched && resv_rises[i].cells >= start.cells - CLAIM_LEAST_CELLS
              && resv_rises[i].cells <= start.cells + CLAIM_LEAST_CELLS) begin
            resv_rises[i].matched = 1'b1;
            resv_rises[i].cls = start.cls;
            if (int'(now - resv_rises[i].cycle) > drain_delay_most) drain_delay_most = int'(now - resv_rises[i].cycle);
            break;
          end
        end
      end
      classify_rises(1'b0);
      claim_resv_prev = resv;
      claim_avail_prev = avail;
    end
  end

  function automatic int logged_avail(longint cycle);
    longint index = cycle - claims_start - 1;
    if (index < 0 || index >= avail_log.size()) return 1 << 30;
    return avail_log[index];
  endfunction

  // Windows with a guarantee claim, a drain-through claim and an admission
  // start within CLAIM_WINDOW cycles, with pool B below one maximum frame over
  // RESERVE_CELLS just before the first of them. Returns the number found and
  // prints the first one, or the closest approach when there is none.
  function automatic int report_windows(string label);
    int     found = 0;
    int     best_spread = 1 << 30;
    string  best = "none";
    int     next_drain = 0;
    int     next_admission = 0;
    foreach (guarantee_claims[g]) begin
      claim_t guarantee = guarantee_claims[g];
      while (next_drain < drain_claims.size()
             && drain_claims[next_drain].cycle < guarantee.cycle - 4 * CLAIM_WINDOW) next_drain++;
      while (next_admission < admission_claims.size()
             && admission_claims[next_admission].cycle < guarantee.cycle - 4 * CLAIM_WINDOW) next_admission++;
      for (int d = next_drain; d < drain_claims.size()
           && drain_claims[d].cycle <= guarantee.cycle + 4 * CLAIM_WINDOW; d++) begin
        for (int a = next_admission; a < admission_claims.size()
             && admission_claims[a].cycle <= guarantee.cycle + 4 * CLAIM_WINDOW; a++) begin
          claim_t drain = drain_claims[d];
          claim_t admission = admission_claims[a];
          longint window_start = guarantee.cycle;
          longint window_end = guarantee.cycle;
          int     avail_start;
          int     least = 1 << 30;
          int     spread;
          string  text;
          if (drain.cycle < window_start) window_start = drain.cycle;
          if (admission.cycle < window_start) window_start = admission.cycle;
          if (drain.cycle > window_end) window_end = drain.cycle;
          if (admission.cycle > window_end) window_end = admission.cycle;
          spread = int'(window_end - window_start);
          avail_start = logged_avail(window_start);
          for (longint t = window_start; t <= window_end + CLAIM_WINDOW; t++)
            if (logged_avail(t + 1) < least) least = logged_avail(t + 1);
          text = $sformatf("guarantee claim of %0d cells at cycle %0d, drain-through claim of %0d cells (class %0d) at cycle %0d, admission start of class %0d at cycle %0d, o_avail_cells %0d before it and least %0d after",
                           guarantee.cells, guarantee.cycle, drain.cells, drain.cls, drain.cycle, admission.cls,
                           admission.cycle, avail_start, least);
          if (spread <= CLAIM_WINDOW && avail_start < RESERVE_CELLS_LEAST + MAX_FRAME_CELLS) begin
            if (found == 0) $display("%s: first window: %s", label, text);
            found++;
          end else if (spread < best_spread && avail_start < RESERVE_CELLS_LEAST + MAX_FRAME_CELLS) begin
            best_spread = spread;
            best = $sformatf("%0d cycles apart: %s", spread, text);
          end
        end
      end
    end
    if (found == 0) $display("%s: no window; closest near the floor %s", label, best);
    report_claim_gaps(label);
    return found;
  endfunction

  // The spill unit decides staged frames one after another, so the least
  // gaps between its two kinds of large claim bound how close they can fall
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

  // M4: pool B is held near RESERVE_CELLS by a paused class whose frames
  // stay in pool B, raised step by step, while classes 1, 2 and 5 arrive at
  // line rate and drain. A SOF that finds pool B short spills its class.
  // Class 1 sends jumbo frames with the smallest refill target, so a spilled
  // one usually fails the drain test and its ring takes data with a large
  // guarantee. Spilled frames of classes 2 and 5 usually drain through, and
  // every SOF that does not spill starts in pool B.
  task automatic test_deep_m4_window();
    int     rounds = 10;
    int     frames = 120;
    int     hold_step = 20;
    int     hold_first = 3300;
    int     windows;
    longint last_refresh;
    longint spilled[NUM_CLASSES];
    void'($value$plusargs("ROUNDS=%d", rounds));
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("HOLD_FIRST=%d", hold_first));
    void'($value$plusargs("HOLD_STEP=%d", hold_step));
    deep_setup();
    reg_write(REG_RESERVE_CELLS, 32'(RESERVE_CELLS_LEAST));
    model.cfg.spill.reserve_cells = CELL_CNT_W'(RESERVE_CELLS_LEAST);
    set_spill_cells(0, 4000, REFILL_CELLS_LEAST);
    set_spill_cells(1, REFILL_CELLS_LEAST + 32, REFILL_CELLS_LEAST);
    apb_sync();
    gtm_pool_probe_pkg::clear();
    gtm_pool_probe_pkg::collect = 1'b1;
    @(negedge clk);
    clear_claims();
    claims_on = 1'b1;

    // Class 0 fills pool B under a pause
    u_local.send_pfc(8'h01, one_time(0, 65535));
    last_refresh = now;
    wait_cycles(300);
    while (int'(dut.pb_class_cells[0]) < hold_first && !dut.spill_mode[0]) begin
      u_span.queue_frame(new_frame(DIR_S2L, 4000, 0));
      while (u_span.pending() > 0) wait_cycles(20);
      wait_cycles(20);
    end
    wait_cycles(1000);

    // Class 0 held a step higher every round, under line-rate traffic of classes 1, 2 and 5
    for (int round = 0; round < rounds; round++) begin
      int hold = hold_first + round * hold_step;
      while (int'(dut.pb_class_cells[0]) < hold && !dut.spill_mode[0]) begin
        u_span.queue_frame(new_frame(DIR_S2L, 64 * hold_step - 10, 0));
        while (u_span.pending() > 0) wait_cycles(20);
        wait_cycles(20);
      end
      for (int i = 0; i < frames; i++) begin
        case ($urandom_range(2))
          0: u_span.queue_frame(new_frame(DIR_S2L, MAX_FRAME_BYTES, 1));
          1: u_span.queue_frame(new_frame(DIR_S2L, $urandom_range(2000, MAX_FRAME_BYTES), 2));
          default: u_span.queue_frame(new_frame(DIR_S2L, random_length(60, MAX_FRAME_BYTES), 5));
        endcase
      end
      while (u_span.pending() > 0) begin
        wait_cycles(100);
        if (now - last_refresh > PAUSE_REFRESH_CYCLES) begin
          u_local.send_pfc(8'h01, one_time(0, 65535));
          last_refresh = now;
        end
      end
      $display("deep m4 window: class 0 holds %0d cells (spilling %0b), pool B least o_avail_cells %0d so far",
               dut.pb_class_cells[0], dut.spill_mode[0], gtm_pool_probe_pkg::least_avail);
    end
    wait_cycles(2000);
    claims_on = 1'b0;
    classify_rises(1'b1);

    $display("deep m4 window: RESERVE_CELLS %0d, class 1 REFILL_CELLS %0d, %0d guarantee claims, %0d drain-through claims (SOF at most %0d cycles after the claim), %0d admission starts",
             RESERVE_CELLS_LEAST, REFILL_CELLS_LEAST, guarantee_claims.size(), drain_claims.size(), drain_delay_most,
             admission_claims.size());
    windows = report_windows("deep m4 window");
    $display("deep m4 window: %0d windows within %0d cycles near the floor; least o_avail_cells %0d, %0d cycles below zero; least free cells less o_pb_resv %0d, %0d cycles below zero",
             windows, CLAIM_WINDOW, gtm_pool_probe_pkg::least_avail, gtm_pool_probe_pkg::below_zero,
             least_free_less_resv, free_below_resv);
    for (int c = 0; c < NUM_CLASSES; c++) read_class_counter(CNT_SPILL_FRAMES, c, spilled[c]);
    $display("deep m4 window: frames spilled per class %0d %0d %0d %0d %0d %0d %0d %0d", spilled[0], spilled[1],
             spilled[2], spilled[3], spilled[4], spilled[5], spilled[6], spilled[7]);
    if (windows == 0) tb_error("the M4 window was not reached");
    if (guarantee_claims.size() == 0) tb_error("no guarantee claim seen");
    if (gtm_pool_probe_pkg::below_zero != 0) tb_error("pool B free cells fell below its reservations");
    if (free_below_resv != 0) tb_error("pool B free cells fell below the spill unit's reservation");
    gtm_pool_probe_pkg::collect = 1'b0;

    u_local.send_pfc(8'h01, one_time(0, 0));
    drain(400_000);
    print_hbm("deep m4 window");
    expect_no_seg_drop();
    check_class_counters(1'b1);
    check_counters();
    check_idle();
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
