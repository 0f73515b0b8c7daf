  // LIMITS OF THE REGISTER MAP
  localparam int REFILL_TARGET_MIN = 448;  // smallest REFILL_CELLS accepted
  localparam int GUARANTEE_MARGIN = 10;  // cells above RESERVE_CELLS no guarantee takes
  localparam int SEG_AREA_MIN = 9;  // smallest SEG_COUNT accepted
  localparam int SEG_RECORD_BYTES = 256 * 248;  // record bytes in one segment

  // Appends and segment drops of each class
  int limit_appends[NUM_CLASSES];
  int limit_drops[NUM_CLASSES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        limit_appends[c] = 0;
        limit_drops[c]   = 0;
      end
    end else begin
      if (evt.refilled.valid) limit_appends[evt.refilled.cls]++;
      if (evt.seg_drop.valid) limit_drops[evt.seg_drop.cls]++;
    end
  end

  // REFILL TARGET
  // One class refills alone at the smallest target while ingress of the same
  // class runs at line rate, with 500 ns reads and 20% backpressure.
  task automatic test_refill_alone(input int low, input int high, input int count, input int egress);
    longint in_start;
    longint out_start;
    longint cycle_start;
    longint in_bytes;
    longint out_bytes;
    longint phase_cycles;
    start();
    cfg.spill_cells[2] <= CELL_CNT_W'(REFILL_TARGET_MIN + 48);
    cfg.refill_cells[2] <= CELL_CNT_W'(REFILL_TARGET_MIN);
    u_pool.set_egress(egress);
    u_hbm.set_latency(200, 200);
    u_hbm.set_backpressure(20);
    entry_mode[2] = 1;
    rate_gbps = 100;
    u_pool.pause_all(1'b1);
    for (int i = 0; i < count; i++) begin
      push_frame(2, random_len(low, high));
    end
    wait_cycles(20000);
    u_pool.pause_all(1'b0);
    in_start = sent_bytes();
    out_start = w1_bytes;
    cycle_start = cycle;
    wait_cycles(16000);
    phase_cycles = cycle - cycle_start;
    in_bytes = sent_bytes() - in_start;
    out_bytes = w1_bytes - out_start;
    $display("class 2 alone at REFILL_CELLS %0d: ingress %.1f Gb/s, refill %.1f Gb/s over %0d cycles, %0d reads outstanding at most",
             REFILL_TARGET_MIN, gbps(in_bytes, phase_cycles), gbps(out_bytes, phase_cycles), phase_cycles,
             u_hbm.max_outstanding_reads);
    if (tx_q.size() == 0) begin
      fail("the offered load ended inside the measurement window");
    end
    if (room_stalls != 0) begin
      fail($sformatf("ingress waited %0d cycles for o_room at line rate", room_stalls));
    end
    if (out_bytes <= in_bytes) begin
      fail($sformatf("refill %.1f Gb/s did not exceed ingress %.1f Gb/s with a backlog",
                     gbps(out_bytes, phase_cycles), gbps(in_bytes, phase_cycles)));
    end
    finish_test(400_000);
  endtask

  // GUARANTEE AGAINST THE RESERVE
  // Pool B shows RESERVE_CELLS and 10 cells plus some room, and class 0 holds
  // no cells. Its ring's first data must claim only that room, at most 152
  // cells. The class is paused, so its frame cannot drain through, and write
  // responses are held back, so no read turns the guarantee into a
  // reservation while o_pb_resv is watched.
  task automatic test_guarantee_reserve(input int room);
    int forced;
    int expected;
    int seen;
    start();
    forced = int'(cfg.reserve_cells) + GUARANTEE_MARGIN + room;
    expected = (room <= 0) ? 0 : ((room < GUARANTEE_CELLS) ? room : GUARANTEE_CELLS);
    entry_mode[0] = 1;
    u_pool.pause_class(0, 1'b1);
    u_hbm.set_latency(3000, 3000);
    u_pool.force_avail(1'b1, forced);
    wait_cycles(8);
    push_frame(0, 1000);
    wait_sent();
    seen = 0;
    repeat (1500) begin
      @(posedge clk);
      if (u_hbm.read_bursts != 0 || arvalid) begin
        fail("a refill read was issued before the first write response");
      end
      if (int'(pb_resv) > seen) seen = int'(pb_resv);
    end
    $display("i_pb_avail %0d with RESERVE_CELLS %0d: guarantee of class 0 %0d cells, expected %0d", forced,
             cfg.reserve_cells, seen, expected);
    if (seen != expected) begin
      fail($sformatf("o_pb_resv reached %0d with only the guarantee of class 0, expected %0d",
                     seen, expected));
    end
    u_pool.force_avail(1'b0, 0);
    u_hbm.set_latency(40, 200);
    release_ring(0);
    finish_test();
  endtask

  // SMALLEST RING AREA
  // Every class spills into an area of nine segments. The first round holds
  // the rings until segments run out, then drains them, so each class keeps
  // one segment. In the second round pool B shows too little room for
  // drain-through, so every frame goes through the ring while refill runs,
  // and each class must get through more than one segment's records, which
  // a hang on the area cannot do.
  task automatic test_seg_min_eight();
    int appends_before[NUM_CLASSES];
    int drops_before[NUM_CLASSES];
    int round_frames;
    int need;
    start();
    cfg.seg_count <= SEG_CNT_W'(SEG_AREA_MIN);
    allow_loss = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      entry_mode[c] = 1;
      hold_ring(c);
    end
    push_random(8 * 96, NUM_CLASSES, 1000, 1000);
    wait_sent();
    wait_for_flush();
    if (ev_seg_drop == 0) begin
      fail("no seg_drop with nine segments and 768 KB held in the rings");
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      release_ring(c);
    end
    wait_quiet(400_000);
    settle_losses();
    $display("round 1: %0d frames dropped for want of a segment, %0d segments in use", ev_seg_drop, seg_used);

    round_frames = 80;
    need = SEG_RECORD_BYTES / charge_of(1500) + 1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      appends_before[c] = limit_appends[c];
      drops_before[c]   = limit_drops[c];
    end
    rate_gbps = 100;
    u_pool.force_avail(1'b1, 20);
    for (int i = 0; i < NUM_CLASSES * round_frames; i++) begin
      push_frame(i % NUM_CLASSES, 1500);
    end
    wait_sent();
    wait_quiet(400_000);
    u_pool.force_avail(1'b0, 0);
    settle_losses();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int delivered;
      delivered = limit_appends[c] - appends_before[c];
      $display("round 2, class %0d: %0d of %0d frames delivered, %0d dropped", c, delivered, round_frames,
               limit_drops[c] - drops_before[c]);
      if (delivered < need) begin
        fail($sformatf("class %0d delivered %0d frames in round 2, fewer than one segment holds (%0d)", c,
                       delivered, need));
      end
    end
    if (lost_frames != ev_seg_drop) begin
      fail($sformatf("%0d frames lost for %0d seg_drop events", lost_frames, ev_seg_drop));
    end
    finish_test();
  endtask

  // DRAIN-THROUGH RESERVATION
  // Class 1 spills every frame while its ring stays caught up, so every frame
  // drains through. From the fourth cycle after a frame's SOF on writer 1,
  // o_pb_resv must cover the frame's cells that writer 1 has not yet taken,
  // because o_pb_resv trails the unit's reservations by two cycles and the
  // frame was reserved before its SOF.
  int dt_frames = 0;
  int dt_short = 0;
  int dt_worst = 0;
  bit dt_open = 1'b0;
  int dt_written;
  int dt_resv_q[$];
  int dt_done_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dt_open = 1'b0;
    end else begin
      if (dt_open) begin
        dt_resv_q.push_back(int'(pb_resv));
        dt_done_q.push_back(dt_written);
      end
      if (pb_valid && pb_ready) begin
        if (pb_beat.sof) begin
          dt_open = 1'b1;
          dt_written = 0;
          dt_resv_q.delete();
          dt_done_q.delete();
        end
        dt_written++;
        if (pb_beat.eof && dt_open) begin
          dt_open = 1'b0;
          dt_frames++;
          for (int i = 4; i < dt_resv_q.size(); i++) begin
            if (dt_resv_q[i] < dt_written - dt_done_q[i]) begin
              dt_short++;
              if (dt_written - dt_done_q[i] - dt_resv_q[i] > dt_worst) begin
                dt_worst = dt_written - dt_done_q[i] - dt_resv_q[i];
              end
            end
          end
        end
      end
    end
  end

  task automatic test_drain_resv();
    start();
    entry_mode[1] = 1;
    rate_gbps = 100;
    for (int i = 0; i < 40; i++) begin
      push_frame(1, random_len(2000, 9212));
    end
    wait_sent();
    wait_quiet(200_000);
    $display("%0d frames on writer 1, %0d HBM write bursts, %0d cycles with o_pb_resv short of the unwritten cells, by %0d at most",
             dt_frames, u_hbm.write_bursts, dt_short, dt_worst);
    if (entries[1] == 0) fail("class 1 never entered spill mode");
    if (u_hbm.write_bursts != 0) fail("frames went through the ring, not all drained through");
    if (dt_frames != 40) fail($sformatf("%0d of 40 frames reached writer 1", dt_frames));
    if (dt_short != 0) begin
      fail($sformatf("o_pb_resv fell short of a drain-through frame's unwritten cells in %0d cycles, by %0d cells at most",
                     dt_short, dt_worst));
    end
    finish_test();
  endtask

