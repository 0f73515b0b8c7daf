  // DEEP PATH CORNER CASES

  localparam logic [15:0] REG_RESERVE_CELLS = 16'h0504;
  localparam logic [15:0] REG_FLUSH_CYCLES = 16'h0508;
  localparam logic [15:0] REG_SEG_COUNT = 16'h0514;
  localparam logic [15:0] REG_SEG_USED = 16'h060C;
  localparam int SEG_COUNT_LEAST = 9;
  localparam int RESERVE_CELLS_LEAST = 317;
  localparam logic [15:0] CNT_SPILL_FRAMES = 16'h1D00;
  localparam logic [15:0] CNT_REFILL_FRAMES = 16'h2000;
  localparam logic [15:0] CNT_HBM_ERR_FRAMES = 16'h2080;
  localparam logic [15:0] CNT_HBM_LOST_FRAMES = 16'h20C0;
  localparam logic [15:0] CNT_SEG_DROP_FRAMES = 16'h2100;
  localparam logic [15:0] CNT_HBM_WR_RESP_ERR = 16'h2140;
  localparam logic [15:0] CNT_HBM_RD_RESP_ERR = 16'h2148;
  localparam int IRQ_HBM_WR_ERR = 2;
  localparam int IRQ_HBM_RD_ERR = 3;
  localparam int IRQ_SEG_DROP = 4;
  localparam int IRQ_FRAMES_LOST = 5;
  localparam int HBM_LATENCY_500NS = 200;
  localparam int PAUSE_REFRESH_CYCLES = 60_000;  // under half of 65,535 quanta at 100 Gb/s
  localparam int RECORD_65_BYTES = 80;  // 8-byte header and 65 bytes padded to 72
  localparam real BLOCK_RECORD_BYTES = 248.0;

  // Local TX observer: which span-to-local frames left clean and which flagged.
  // It samples at the falling edge and never changes what the model sees.
  byte unsigned deep_beats[$];
  bit           deep_clean_seq[int unsigned];
  bit           deep_flagged_seq[int unsigned];
  longint       deep_flagged = 0;

  always @(negedge clk) begin
    if (rst_n && ltx_tvalid && ltx_tready) begin
      for (int b = 0; b < KEEP_W; b++) if (ltx_tkeep[b]) deep_beats.push_back(ltx_tdata[8*b+:8]);
      if (ltx_tlast) begin
        gtm_frame    f = new();
        int          dir;
        int unsigned seq;
        f.data = deep_beats;
        deep_beats.delete();
        if (!is_mac_control(f)) begin
          if (ltx_tuser) deep_flagged++;
          if (decode_data_frame(f, dir, seq)) begin
            if (ltx_tuser) deep_flagged_seq[seq] = 1'b1;
            else deep_clean_seq[seq] = 1'b1;
          end
        end
      end
    end
  end

  // HELPERS
  task automatic deep_setup();
    start_test();
    set_span_km(0);
    apb_sync();
    u_hbm.set_seed(int'(seed));
    u_hbm.set_latency(HBM_LATENCY_500NS, HBM_LATENCY_500NS);
    u_hbm.set_backpressure(20);
  endtask

  task automatic read_class_counter(logic [15:0] base, int cls, output longint value);
    read_counter(base + 16'(8 * cls), value);
  endtask

  task automatic counter_total(logic [15:0] base, output longint total);
    longint per_class[NUM_CLASSES];
    sum_counter(base, total, per_class);
  endtask

  task automatic read_spill_mode(output logic [7:0] mode);
    logic [31:0] value;
    reg_read(REG_SPILL_MODE, value);
    mode = value[7:0];
  endtask

  task automatic expect_irq(int cause, bit expected);
    logic [31:0] value;
    reg_read(REG_IRQ_STATUS, value);
    if (value[cause] !== expected)
      tb_error($sformatf("IRQ_STATUS bit %0d is %0b, expected %0b", cause, value[cause], expected));
  endtask

  // Waits until the class has written to HBM, or fails after max_cycles
  task automatic wait_hbm_writes(int unsigned bursts, longint max_cycles);
    longint start = now;
    while (u_hbm.write_bursts < bursts && now - start < max_cycles) wait_cycles(50);
    if (u_hbm.write_bursts < bursts)
      tb_error($sformatf("%0d HBM write bursts after %0d cycles, expected %0d", u_hbm.write_bursts,
                         max_cycles, bursts));
  endtask

  task automatic wait_reads_outstanding(longint max_cycles, output bit seen);
    longint start = now;
    seen = 1'b0;
    while (now - start < max_cycles) begin
      @(posedge clk);
      if (u_hbm.outstanding_reads > 0) begin
        seen = 1'b1;
        break;
      end
    end
  endtask

  function automatic void send_class(int count, int min_len, int max_len, int prio,
                                     ref int unsigned seqs[$]);
    for (int i = 0; i < count; i++) begin
      seqs.push_back(seq_next[DIR_S2L]);
      u_span.queue_frame(new_frame(DIR_S2L, random_length(min_len, max_len), prio));
    end
  endfunction

  function automatic void print_hbm(string label);
    $display("%s: HBM %0d bytes written in %0d bursts (%0d full), %0d read bursts, %0d most outstanding",
             label, u_hbm.bytes_written, u_hbm.write_bursts, u_hbm.full_write_bursts, u_hbm.read_bursts,
             u_hbm.max_outstanding_reads);
  endfunction

  // Counters and interrupt causes of a run with HBM response errors. Every
  // frame the model gave up on is a flagged frame that names no testbench
  // frame or a frame the block dropped and counted as lost.
  task automatic check_hbm_errors(string label, int rd_errors, int wr_errors);
    longint err_frames;
    longint lost_runs;
    longint rd_count;
    longint wr_count;
    longint dropped;
    counter_total(CNT_HBM_ERR_FRAMES, err_frames);
    counter_total(CNT_HBM_LOST_FRAMES, lost_runs);
    read_counter(CNT_HBM_RD_RESP_ERR, rd_count);
    read_counter(CNT_HBM_WR_RESP_ERR, wr_count);
    dropped = model.hbm_gap_frames - model.hbm_err_undecoded;
    $display("%s: %0d frames flagged at local TX (%0d undecodable), %0d frames missing, HBM_ERR_FRAMES %0d, HBM_LOST_FRAMES %0d, read errors %0d, write errors %0d",
             label, deep_flagged, model.hbm_err_undecoded, model.hbm_gap_frames, err_frames, lost_runs,
             rd_count, wr_count);
    if (rd_count != longint'(rd_errors))
      tb_error($sformatf("HBM_RD_RESP_ERR is %0d, expected %0d", rd_count, rd_errors));
    if (wr_count != longint'(wr_errors))
      tb_error($sformatf("HBM_WR_RESP_ERR is %0d, expected %0d", wr_count, wr_errors));
    if (err_frames != deep_flagged)
      tb_error($sformatf("HBM_ERR_FRAMES is %0d, %0d flagged frames left local TX", err_frames, deep_flagged));
    if (dropped < 0)
      tb_error($sformatf("%0d undecodable flagged frames but only %0d frames missing", model.hbm_err_undecoded,
                         model.hbm_gap_frames));
    if (dropped > 0 && lost_runs == 0) tb_error($sformatf("%0d frames dropped and HBM_LOST_FRAMES is zero", dropped));
    if (lost_runs > dropped)
      tb_error($sformatf("HBM_LOST_FRAMES is %0d, only %0d frames are missing", lost_runs, dropped));
    if (rd_errors > 0 || deep_flagged > 0) expect_irq(IRQ_HBM_RD_ERR, 1'b1);
    expect_irq(IRQ_HBM_WR_ERR, wr_errors > 0);
    expect_irq(IRQ_FRAMES_LOST, lost_runs > 0);
    expect_irq(IRQ_SEG_DROP, 1'b0);
  endtask

  task automatic expect_no_seg_drop();
    longint drops;
    counter_total(CNT_SEG_DROP_FRAMES, drops);
    if (drops != 0) tb_error($sformatf("SEG_DROP_FRAMES is %0d", drops));
  endtask

  // Span pause while refill reads are outstanding, then a local pause of the
  // refilling class while its refill is in flight
  task automatic test_deep_pause_refill();
    int unsigned seqs[$];
    bit          seen;
    longint      refill_before;
    longint      refill_after;
    longint      span_before;
    int unsigned reads_at_pause;
    deep_setup();
    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(300);
    send_class(500, 60, 4000, 0, seqs);
    while (u_span.pending() > 0 && now < 200_000) wait_cycles(100);
    wait_hbm_writes(20, 10_000);

    // Span pause with refill reads outstanding
    send_frames(PORT_LOCAL, 600, 60, 1500, 8'hFF);
    u_local.send_pfc(8'h01, one_time(0, 0));
    wait_reads_outstanding(20_000, seen);
    if (!seen) tb_error("no refill read outstanding after the local XON");
    u_span.send_pfc(8'hFF, all_times(65535));
    $display("deep pause refill: span pause sent with %0d reads outstanding", u_hbm.outstanding_reads);
    wait_cycles(3000);
    span_before = model.tx_data[PORT_SPAN];
    wait_cycles(8000);
    if (model.tx_data[PORT_SPAN] != span_before)
      tb_error($sformatf("%0d data frames left span TX under a span pause", model.tx_data[PORT_SPAN] - span_before));

    // Local pause of class 0 with its refill in flight
    wait_reads_outstanding(20_000, seen);
    if (!seen) tb_error("no refill read outstanding before the second local pause");
    reads_at_pause = u_hbm.outstanding_reads;
    read_class_counter(CNT_REFILL_FRAMES, 0, refill_before);
    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(3000);
    read_class_counter(CNT_REFILL_FRAMES, 0, refill_after);
    $display("deep pause refill: local pause of class 0 sent with %0d reads outstanding, %0d frames refilled in the next 3,000 cycles",
             reads_at_pause, refill_after - refill_before);
    refill_before = refill_after;
    wait_cycles(20_000);
    read_class_counter(CNT_REFILL_FRAMES, 0, refill_after);
    $display("deep pause refill: %0d frames of class 0 refilled in the 20,000 cycles after that",
             refill_after - refill_before);

    u_span.send_pfc(8'hFF, all_times(0));
    u_local.send_pfc(8'h01, one_time(0, 0));
    print_hbm("deep pause refill");
    drain(300_000);
    print_throughput("deep pause refill");
    check_counters();
    check_idle();
  endtask

  // A class leaves spill mode after a traffic gap with its last burst in flight
  task automatic test_deep_exit_inflight();
    int unsigned seqs[$];
    logic [7:0]  mode;
    longint      spilled_at_exit;
    longint      spilled_end;
    longint      written_at_exit;
    longint      gap_start;
    int          probes;
    deep_setup();
    u_local.send_pfc(8'h04, one_time(2, 65535));
    wait_cycles(300);
    send_class(300, 60, 3000, 2, seqs);
    while (u_span.pending() > 0 && now < 150_000) wait_cycles(100);
    read_spill_mode(mode);
    if (!mode[2]) tb_error("class 2 is not in spill mode under the local pause");
    wait_hbm_writes(10, 10_000);

    // Release, then keep the ring busy so its last bursts are in flight
    u_local.send_pfc(8'h04, one_time(2, 0));
    send_class(60, 60, 1500, 2, seqs);
    while (u_span.pending() > 0) wait_cycles(10);

    // Probe frames at growing gaps until one finds the class caught up
    gap_start = now;
    probes = 0;
    mode[2] = 1'b1;
    while (mode[2] && probes < 60) begin
      wait_cycles(500);
      send_class(1, 60, 200, 2, seqs);
      while (u_span.pending() > 0) @(posedge clk);
      wait_cycles(20);
      read_spill_mode(mode);
      probes++;
    end
    if (mode[2]) tb_error($sformatf("class 2 still spilling after %0d cycles of probes", now - gap_start));
    $display("deep exit inflight: spill bit clear %0d cycles after the last burst of traffic, %0d probes, %0d reads outstanding",
             now - gap_start, probes, u_hbm.outstanding_reads);

    // New frames of the class stay on chip
    read_class_counter(CNT_SPILL_FRAMES, 2, spilled_at_exit);
    written_at_exit = u_hbm.bytes_written;
    u_span.load_percent = 50;
    send_class(200, 60, 1500, 2, seqs);
    while (u_span.pending() > 0) wait_cycles(100);
    drain(200_000);
    read_class_counter(CNT_SPILL_FRAMES, 2, spilled_end);
    if (spilled_end != spilled_at_exit)
      tb_error($sformatf("%0d frames of class 2 spilled after the exit", spilled_end - spilled_at_exit));
    if (u_hbm.bytes_written != written_at_exit)
      tb_error($sformatf("%0d bytes written to HBM after the exit", u_hbm.bytes_written - written_at_exit));
    print_hbm("deep exit inflight");
    check_counters();
    check_idle();
  endtask

  // Jumbo records across 64 KiB segment boundaries in the smallest ring area
  task automatic test_deep_jumbo_segment();
    int unsigned seqs[$];
    logic [31:0] used;
    int          most_used = 0;
    deep_setup();
    reg_write(REG_SEG_COUNT, 32'(SEG_COUNT_LEAST));
    apb_sync();
    expect_reg("SEG_COUNT", REG_SEG_COUNT, 32'h7FF, 32'(SEG_COUNT_LEAST));
    for (int round = 0; round < 3; round++) begin
      u_local.send_pfc(8'h08, one_time(3, 65535));
      wait_cycles(300);
      for (int i = 0; i < 16; i++) begin
        seqs.push_back(seq_next[DIR_S2L]);
        u_span.queue_frame(new_frame(DIR_S2L, MAX_FRAME_BYTES, 3));
      end
      send_class(6, 60, 200, 3, seqs);
      while (u_span.pending() > 0) begin
        wait_cycles(200);
        reg_read(REG_SEG_USED, used);
        if (int'(used[10:0]) > most_used) most_used = int'(used[10:0]);
      end
      wait_cycles(2000);
      reg_read(REG_SEG_USED, used);
      if (int'(used[10:0]) > most_used) most_used = int'(used[10:0]);
      u_local.send_pfc(8'h08, one_time(3, 0));
      drain(200_000);
    end
    $display("deep jumbo segment: at most %0d of %0d segments in use", most_used, SEG_COUNT_LEAST);
    if (most_used < 2) tb_error("the ring never crossed a segment boundary");
    print_hbm("deep jumbo segment");
    expect_no_seg_drop();
    check_counters();
    check_idle();
  endtask

  // SLVERR on one refill read, with the data intact or garbled
  task automatic test_deep_slverr(bit garbage);
    int unsigned seqs[$];
    int unsigned late[$];
    int          clean_late = 0;
    deep_setup();
    model.expect_hbm_err = 1'b1;
    model.hbm_err_loose = garbage;
    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(300);
    send_class(300, 60, 1500, 0, seqs);
    send_frames(PORT_SPAN, 100, 60, 1500, 8'h06);
    while (u_span.pending() > 0 && now < 150_000) wait_cycles(100);
    wait_hbm_writes(10, 10_000);

    // The first refill read after the release returns an error
    u_hbm.inject_read_error(1, 2'b10, garbage);
    u_local.send_pfc(8'h01, one_time(0, 0));
    wait_cycles(2000);
    send_class(40, 60, 1500, 0, late);
    drain(300_000);
    foreach (late[i]) if (deep_clean_seq.exists(late[i])) clean_late++;
    $display("deep slverr: %0d of %0d frames sent after the error left clean", clean_late, late.size());
    if (clean_late == 0) tb_error("no frame of the ring left clean after the read error");
    if (!garbage && deep_flagged == 0) tb_error("no frame flagged after an intact SLVERR");
    if (!garbage && deep_flagged > 8) tb_error($sformatf("%0d frames flagged for one 256-byte burst", deep_flagged));
    check_hbm_errors(garbage ? "deep slverr garbage" : "deep slverr intact", 1, 0);
    print_hbm("deep slverr");
    check_counters();
    check_idle();
  endtask

  // Write response errors: a failed rewrite of a flushed block, whose memory
  // keeps the earlier flush, and a failed write of a new block
  task automatic test_deep_wr_err();
    int unsigned seqs[$];
    int unsigned hit[$];
    int unsigned bursts;
    deep_setup();
    model.expect_hbm_err = 1'b1;
    model.hbm_err_loose = 1'b1;
    u_local.send_pfc(8'h02, one_time(1, 65535));
    wait_cycles(300);
    send_class(60, 1400, 1500, 1, seqs);
    while (u_span.pending() > 0) wait_cycles(100);

    // Flushed partial block, then a failed rewrite of it
    send_class(2, 100, 100, 1, seqs);
    while (u_span.pending() > 0) wait_cycles(10);
    bursts = u_hbm.write_bursts;
    wait_hbm_writes(bursts + 1, 5000);
    wait_cycles(1000);
    u_hbm.inject_write_error(1);
    send_class(2, 100, 100, 1, hit);
    while (u_span.pending() > 0) wait_cycles(10);
    wait_hbm_writes(u_hbm.write_bursts + 1, 5000);
    wait_cycles(1000);
    if (u_hbm.write_errors != 1) tb_error("no HBM write followed the first injected error");

    // A new block whose write fails leaves never-written memory
    u_hbm.inject_write_error(1);
    send_class(6, 1500, 1500, 1, hit);
    send_class(20, 60, 1500, 1, seqs);
    while (u_span.pending() > 0) wait_cycles(10);
    wait_cycles(3000);

    u_local.send_pfc(8'h02, one_time(1, 0));
    wait_cycles(2000);
    send_class(20, 60, 1500, 1, seqs);
    drain(300_000);
    foreach (hit[i])
      if (deep_clean_seq.exists(hit[i]) && i < 2)
        tb_error($sformatf("frame seq %0d of the failed rewrite left clean", hit[i]));
    check_hbm_errors("deep wr err", 0, 2);
    print_hbm("deep wr err");
    check_counters();
    check_idle();
  endtask

  // R1: every class lossless and spilled under a long local pause, then random pauses
  task automatic test_deep_r1_eight();
    int          km = 10;
    logic [7:0]  mode;
    logic [7:0]  seen_mode = '0;
    longint      spilled;
    longint      last_pause;
    void'($value$plusargs("SPAN_KM=%d", km));
    start_test();
    set_span_km(km);
    apb_sync();
    u_hbm.set_seed(int'(seed));
    u_hbm.set_latency(40, HBM_LATENCY_500NS);
    u_hbm.set_backpressure(20);
    u_local.send_pfc(8'hFF, all_times(65535));
    wait_cycles(300);
    send_frames(PORT_SPAN, 700, 60, MAX_FRAME_BYTES, 8'hFF);
    send_frames(PORT_LOCAL, 300, 60, 1500, 8'hFF);
    // The pause is refreshed, because frames take 4.9 us a km to arrive
    last_pause = now;
    while (u_span.pending() > 0 && now < watchdog_cycles / 2) begin
      wait_cycles(500);
      read_spill_mode(mode);
      seen_mode |= mode;
      if (now - last_pause > PAUSE_REFRESH_CYCLES) begin
        u_local.send_pfc(8'hFF, all_times(65535));
        last_pause = now;
      end
    end
    wait_cycles(2000);
    read_spill_mode(mode);
    seen_mode |= mode;
    $display("deep r1 eight: span %0d km, spill mode seen %02h, highest s2l use %0d bytes", km, seen_mode,
             model.max_s2l_total);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      read_class_counter(CNT_SPILL_FRAMES, c, spilled);
      if (spilled == 0) tb_error($sformatf("class %0d never spilled", c));
    end

    // Release, with random local pauses during the drain
    u_local.send_pfc(8'hFF, all_times(0));
    pause_times = '{500, 1000, 2000, 5000, 20000};
    random_pauses_on = 1'b1;
    fork
      random_pauses(PORT_LOCAL, 2000, 8000, 8'hFF);
    join_none
    send_frames(PORT_SPAN, 300, 60, MAX_FRAME_BYTES, 8'hFF);
    while (u_span.pending() > 0) wait_cycles(200);
    random_pauses_on = 1'b0;
    wait_cycles(10);
    u_local.send_pfc(8'hFF, all_times(0));
    drain(400_000);
    print_hbm("deep r1 eight");
    print_throughput("deep r1 eight");
    expect_no_seg_drop();
    check_counters();
    check_idle();
  endtask

  // R5: four paused spilling classes refill while class 5, not spilling,
  // starts jumbo frames. RESERVE_CELLS is set to its floor of 314, so class 5
  // stays on chip with pool B short, and the refill targets of classes 0 to 3
  // leave less than the floor and one maximum frame beside them. Short local
  // releases of classes 0 to 3 keep their refill reads in flight.
  // With full set, the refill targets of classes 0 to 3 exceed pool B, so
  // class 5 enters spill mode with pool B held by them and its refill
  // guarantee has no free cells behind it. With race set, the targets leave
  // class 5 starting with o_avail_cells close to RESERVE_CELLS, so refill
  // reads issued in the cycles before its reservation shows can overlap it.
  // In race mode the refill targets leave pool B just above the floor once
  // the four classes sit at them, and class 5 frames are sent only while
  // o_avail_cells lies in a narrow band over RESERVE_CELLS with refill reads
  // outstanding, so that most of them start within R5_RACE_MARGIN of the floor.
  localparam int R5_RESERVE = RESERVE_CELLS_LEAST;
  localparam int R5_RACE_MARGIN = 16;  // two refill reads
  localparam int R5_RACE_LEAST = 5;    // close starts a race run must reach
  localparam int R5_RACE_CYCLES = 300_000;
  localparam int R5_STEER_CYCLES = 2000;   // out of the band this long before class 4 steers
  localparam int R5_STEER_RELEASE = 100;

  task automatic test_deep_r5_reserve(bit full, bit race);
    int     starts = 0;
    int     starts_refilling = 0;
    int     starts_short = 0;
    int     starts_close = 0;
    int     least_short = POOL_CELLS;
    int     refill = 887;
    int     spill;
    longint clean_below = 0;
    longint spilled5;
    int     entries5 = 0;
    bit     spilling5 = 1'b0;
    int     jumbos = 60;
    int     release_max = 300;
    int     hold_max = 3000;
    int     stall = 0;
    int     band_low = R5_RESERVE + 5;
    int     band_high = R5_RESERVE + 14;
    longint last_refresh;
    spill = 917;
    if (full) begin
      refill = 1000;
      spill  = 1040;
    end
    if (race) begin
      refill      = 945;
      spill       = 969;
      release_max = 600;
    end
    void'($value$plusargs("R5_BAND_LOW=%d", band_low));
    void'($value$plusargs("R5_BAND_HIGH=%d", band_high));
    void'($value$plusargs("R5_REFILL=%d", refill));
    void'($value$plusargs("R5_SPILL=%d", spill));
    void'($value$plusargs("R5_JUMBOS=%d", jumbos));
    void'($value$plusargs("R5_RELEASE=%d", release_max));
    void'($value$plusargs("R5_HOLD=%d", hold_max));
    void'($value$plusargs("R5_STALL=%d", stall));
    deep_setup();
    reg_write(REG_RESERVE_CELLS, 32'(R5_RESERVE));
    model.cfg.spill.reserve_cells = CELL_CNT_W'(R5_RESERVE);
    for (int c = 0; c < 4; c++) set_spill_cells(c, spill, refill);
    apb_sync();

    // Classes 0 to 3 fill pool B and spill, then drain a little so that
    // their refill targets and not pool B hold them
    pause_classes(8'h0F, 65535);
    last_refresh = now;
    wait_cycles(300);
    send_frames(PORT_SPAN, 300, 1000, 4000, 8'h0F);
    while (u_span.pending() > 0) wait_cycles(100);
    wait_cycles(2000);
    pause_classes(8'h0F, 0);
    wait_cycles(1500);
    pause_classes(8'h0F, 65535);
    wait_cycles(3000);

    // Class 5 jumbo frames among theirs, with pool-B SOFs of class 5 seen
    // at the pool's writer 0
    for (int i = 0; i < jumbos && !race; i++) begin
      u_span.queue_frame(new_frame(DIR_S2L, MAX_FRAME_BYTES, 5));
      send_frames(PORT_SPAN, 3, 1000, 4000, 8'h0F);
    end
    gtm_pool_probe_pkg::clear();
    gtm_pool_probe_pkg::collect = 1'b1;
    if (race) r5_race_starts(jumbos, release_max, hold_max, band_low, band_high, starts, starts_refilling,
                             starts_short, starts_close, least_short, clean_below, entries5, spilling5);

    // With R5_STALL set, classes 0 to 3 are released into a slow local TX
    // instead. A paused class refills only up to its guarantee, so only
    // classes that still drain keep their refill reads going.
    if (stall > 0) begin
      u_local.u_sink.stall_percent = stall;
      pause_classes(8'h0F, 0);
    end
    while (u_span.pending() > 0 && stall > 0) begin
      @(posedge clk);
      r5_sample(starts, starts_refilling, starts_short, starts_close, least_short, clean_below, entries5,
                spilling5);
    end
    while (u_span.pending() > 0) begin
      int c = $urandom_range(3);
      u_local.send_pfc(8'(1 << c), one_time(c, 0));
      repeat ($urandom_range(release_max / 3, release_max)) begin
        @(posedge clk);
        r5_sample(starts, starts_refilling, starts_short, starts_close, least_short, clean_below, entries5,
                  spilling5);
      end
      u_local.send_pfc(8'(1 << c), one_time(c, 65535));
      repeat ($urandom_range(hold_max / 3, hold_max)) begin
        @(posedge clk);
        r5_sample(starts, starts_refilling, starts_short, starts_close, least_short, clean_below, entries5,
                  spilling5);
      end
      if (now - last_refresh > PAUSE_REFRESH_CYCLES) begin
        pause_classes(8'h0F, 65535);
        last_refresh = now;
      end
    end
    repeat (4000) begin
      @(posedge clk);
      r5_sample(starts, starts_refilling, starts_short, starts_close, least_short, clean_below, entries5,
                spilling5);
    end
    gtm_pool_probe_pkg::collect = 1'b0;
    r5_sofs(starts, starts_refilling, starts_short, starts_close, least_short);
    $display("deep r5 reserve: RESERVE_CELLS %0d, SPILL_CELLS %0d and REFILL_CELLS %0d for classes 0 to 3",
             R5_RESERVE, spill, refill);
    $display("deep r5 reserve: %0d class 5 starts in pool B, %0d with refill reads outstanding, %0d of those with o_avail_cells under RESERVE_CELLS and one maximum frame, %0d within %0d cells of RESERVE_CELLS (least %0d)",
             starts, starts_refilling, starts_short, starts_close, R5_RACE_MARGIN, least_short);
    read_class_counter(CNT_SPILL_FRAMES, 5, spilled5);
    $display("deep r5 reserve: least pool B o_avail_cells %0d, least free %0d, %0d cycles with o_avail_cells below zero, %0d of them with only classes 0 to 3 spilling, %0d class 5 frames spilled, %0d class 5 spill entries with classes 0 to 3 spilling",
             gtm_pool_probe_pkg::least_avail, gtm_pool_probe_pkg::least_free, gtm_pool_probe_pkg::below_zero,
             clean_below, spilled5, entries5);
    if (!full && starts_short == 0)
      tb_error("no class 5 frame started in pool B with refill reads outstanding and pool B short");
    if (race && starts_close < R5_RACE_LEAST)
      tb_error($sformatf("%0d class 5 frames started in pool B with refill reads outstanding and o_avail_cells within %0d cells of RESERVE_CELLS, expected at least %0d",
                         starts_close, R5_RACE_MARGIN, R5_RACE_LEAST));
    if (race) $display("deep r5 reserve: race case reached %0d times", starts_close);
    if (full && (spilled5 == 0 || entries5 == 0))
      tb_error("class 5 never entered spill mode while classes 0 to 3 were spilling");
    if (gtm_pool_probe_pkg::below_zero != 0) tb_error("pool B free cells fell below its reservations");
    u_local.u_sink.stall_percent = 0;
    pause_classes(8'h0F, 0);
    drain(300_000);
    print_hbm("deep r5 reserve");
    expect_no_seg_drop();
    check_counters();
    check_idle();
  endtask

  // Race mode: classes 0 to 3 are released one at a time into local TX, and
  // a class 5 maximum frame, followed by two frames of classes 0 to 3 that
  // keep their rings filled, is queued whenever the far extender is idle,
  // class 5 is not spilling, refill reads are outstanding and o_avail_cells
  // lies in the band. Classes 0 to 3 hold what they had when pool B ran low
  // while they are paused, so class 4, paused, takes up the rest: a class 4
  // frame of the excess when o_avail_cells has stayed over the band, and a
  // short release of class 4 when it has stayed under it.
  task automatic r5_race_starts(int attempts, int release_max, int hold_max, int band_low, int band_high,
                                inout int starts, inout int refilling, inout int short_starts,
                                inout int close_starts, inout int least, inout longint clean_below,
                                inout int entries5, inout bit spilling5);
    int     sent = 0;
    int     cls = 0;
    bit     released = 1'b0;
    longint phase_end = now;
    longint last_refresh = now;
    longint start = now;
    longint last_in_band = now;
    longint class4_release_end = 0;
    int     fillers = 0;
    u_local.send_pfc(8'h10, one_time(4, 65535));
    while (sent < attempts && now - start < R5_RACE_CYCLES) begin
      @(posedge clk);
      r5_sample(starts, refilling, short_starts, close_starts, least, clean_below, entries5, spilling5);
      if (gtm_pool_probe_pkg::avail_now >= band_low && gtm_pool_probe_pkg::avail_now <= band_high)
        last_in_band = now;
      if (class4_release_end != 0 && now >= class4_release_end) begin
        u_local.send_pfc(8'h10, one_time(4, 65535));
        class4_release_end = 0;
      end
      if (now - last_in_band > R5_STEER_CYCLES && u_span.pending() == 0 && class4_release_end == 0) begin
        int excess = gtm_pool_probe_pkg::avail_now - (band_low + band_high) / 2;
        if (excess > 0) begin
          if (excess > MAX_FRAME_CELLS - 1) excess = MAX_FRAME_CELLS - 1;
          u_span.queue_frame(new_frame(DIR_S2L, (excess * BEAT_BYTES > 60) ? excess * BEAT_BYTES - 4 : 60, 4));
          fillers++;
        end else if (dut.pb_class_cells[4] != 0) begin
          u_local.send_pfc(8'h10, one_time(4, 0));
          class4_release_end = now + R5_STEER_RELEASE;
        end
        send_frames(PORT_SPAN, 2, 1000, 4000, 8'h0F);
        last_in_band = now;
      end
      if (now >= phase_end) begin
        if (released) begin
          u_local.send_pfc(8'(1 << cls), one_time(cls, 65535));
          phase_end = now + longint'($urandom_range(hold_max / 3, hold_max));
        end else begin
          cls = $urandom_range(3);
          u_local.send_pfc(8'(1 << cls), one_time(cls, 0));
          phase_end = now + longint'($urandom_range(release_max / 3, release_max));
        end
        released = !released;
      end
      if (now - last_refresh > PAUSE_REFRESH_CYCLES) begin
        for (int c = 0; c < 4; c++) if (!released || c != cls) u_local.send_pfc(8'(1 << c), one_time(c, 65535));
        if (class4_release_end == 0) u_local.send_pfc(8'h10, one_time(4, 65535));
        last_refresh = now;
      end
      if (u_span.pending() == 0 && u_hbm.outstanding_reads > 0 && !dut.status.spill_mode[5]
          && gtm_pool_probe_pkg::avail_now >= band_low && gtm_pool_probe_pkg::avail_now <= band_high) begin
        u_span.queue_frame(new_frame(DIR_S2L, MAX_FRAME_BYTES, 5));
        send_frames(PORT_SPAN, 2, 1000, 4000, 8'h0F);
        sent++;
      end
    end
    if (released) u_local.send_pfc(8'(1 << cls), one_time(cls, 65535));
    u_local.send_pfc(8'h10, one_time(4, 0));
    $display("deep r5 reserve: %0d class 5 frames sent in the band %0d to %0d in %0d cycles, %0d class 4 frames to steer the level",
             sent, band_low, band_high, now - start, fillers);
  endtask

  // One cycle of the R5 bookkeeping
  function automatic void r5_sample(inout int starts, inout int refilling, inout int short_starts,
                                    inout int close_starts, inout int least, inout longint clean_below,
                                    inout int entries5, inout bit spilling5);
    r5_sofs(starts, refilling, short_starts, close_starts, least);
    if (gtm_pool_probe_pkg::avail_now < 0 && dut.status.spill_mode[7:4] == 0) clean_below++;
    if (dut.status.spill_mode[5] && !spilling5 && dut.status.spill_mode[3:0] == 4'hF) entries5++;
    spilling5 = dut.status.spill_mode[5];
  endfunction

  // Class 5 SOFs at pool B's writer 0. Refill reads are outstanding when the
  // HBM slave holds any. The SOF's o_avail_cells does not yet hold its own
  // claim, so pool B is short when it is under RESERVE_CELLS and one maximum
  // frame, and the start is close when it is within two refill reads of
  // RESERVE_CELLS.
  function automatic void r5_sofs(inout int starts, inout int refilling, inout int short_starts,
                                  inout int close_starts, inout int least);
    while (gtm_pool_probe_pkg::sofs.size() != 0) begin
      gtm_pool_probe_pkg::sof_t sof = gtm_pool_probe_pkg::sofs.pop_front();
      if (sof.cls != 5) continue;
      starts++;
      if (u_hbm.outstanding_reads == 0) continue;
      refilling++;
      if (sof.avail < R5_RESERVE + MAX_FRAME_CELLS) short_starts++;
      if (sof.avail < R5_RESERVE + R5_RACE_MARGIN) close_starts++;
      if (sof.avail < least) least = sof.avail;
    end
  endfunction

  // Line rate through HBM with 65-byte client frames on every class
  task automatic test_deep_line_rate_small();
    int     frames = 10000;
    real    full;
    longint spilled_total = 0;
    void'($value$plusargs("FRAMES=%d", frames));
    deep_setup();
    for (int c = 0; c < NUM_CLASSES; c++) set_spill_cells(c, 500, 448);
    apb_sync();
    u_local.send_pfc(8'hFF, all_times(5000));
    for (int i = 0; i < frames; i++) u_span.queue_frame(new_frame(DIR_S2L, 65, i % NUM_PRIOS));
    wait_cycles(6000);
    u_local.u_sink.clear_counts();
    while (u_span.pending() > 0 && now < watchdog_cycles - 200_000) wait_cycles(100);
    print_throughput("deep line rate small");
    print_hbm("deep line rate small");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      longint spilled;
      read_class_counter(CNT_SPILL_FRAMES, c, spilled);
      if (spilled == 0) tb_error($sformatf("class %0d never spilled", c));
      spilled_total += spilled;
    end

    // The slave sees every strobe set, so a burst's fill is taken from the
    // record bytes instead: each spilled 65-byte frame is an 80-byte record,
    // and a full burst carries 31 lanes of 8 bytes.
    full = (u_hbm.write_bursts == 0) ? 0.0
           : 100.0 * real'(spilled_total * RECORD_65_BYTES) / (real'(u_hbm.write_bursts) * BLOCK_RECORD_BYTES);
    $display("deep line rate small: %0d frames spilled, %0d write bursts, record bytes fill %0.1f%% of the bursts (%0d of %0d bursts with every strobe set)",
             spilled_total, u_hbm.write_bursts, full, u_hbm.full_write_bursts, u_hbm.write_bursts);
    if (u_local.u_sink.gbps() < 97.0) tb_error("local TX below line rate through HBM with 65-byte frames");
    if (full < 95.0) tb_error("fewer than 95% of write bursts full while spilling");
    drain(400_000);
    check_counters();
  endtask

  initial begin
    wait (test_started);
    if (test_name == "deep_pause_refill") begin
      test_deep_pause_refill();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_exit_inflight") begin
      test_deep_exit_inflight();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_jumbo_segment") begin
      test_deep_jumbo_segment();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name inside {"deep_slverr_intact", "deep_slverr_garbage"}) begin
      test_deep_slverr(test_name == "deep_slverr_garbage");
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_wr_err") begin
      test_deep_wr_err();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name inside {"deep_r1_eight", "deep_r1_eight_100km"}) begin
      test_deep_r1_eight();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name inside {"deep_r5_reserve", "deep_r5_full", "deep_r5_race", "deep_r5_reserve_seed101",
                          "deep_r5_race_seed201"}) begin
      test_deep_r5_reserve(test_name == "deep_r5_full", test_name inside {"deep_r5_race", "deep_r5_race_seed201"});
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "deep_line_rate_small") begin
      test_deep_line_rate_small();
      report();
    end
  end

  // Class 0 fills its ring under a local pause with a low refill target, which
  // is then raised by 700 cells at once. The reads that the new room allows
  // are issued one every four cycles, and at 1.3 us none has returned when
  // the 64th tag goes out (cover point cp_reads_max). The load stays under
  // what 32 writes awaiting a response carry at that latency.
  localparam int HBM_LATENCY_1300NS = 520;

  task automatic test_deep_reads_max();
    int unsigned seqs[$];
    int          frames = 200;
    int          load = 40;
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("LOAD=%d", load));
    deep_setup();
    u_hbm.set_latency(HBM_LATENCY_1300NS, HBM_LATENCY_1300NS);
    set_spill_cells(0, 560, 448);
    apb_sync();
    u_span.load_percent = load;
    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(300);
    send_class(frames, 1500, MAX_FRAME_BYTES, 0, seqs);
    wait_cycles(40_000);
    if (!dut.spill_mode[0]) tb_error("class 0 did not enter spill mode during the pause");

    // Spill threshold first, so it stays above the refill target
    set_spill_cells(0, 1100, 1000);
    apb_sync();
    wait_cycles(4000);
    $display("deep reads max: %0d reads outstanding at most while paused", u_hbm.max_outstanding_reads);

    u_local.send_pfc(8'h01, one_time(0, 0));
    u_local.u_sink.clear_counts();
    while (u_span.pending() > 0 && now < watchdog_cycles - 200_000) wait_cycles(100);
    print_throughput("deep reads max");
    drain(400_000);
    print_hbm("deep reads max");
    if (u_hbm.max_outstanding_reads != HBM_TAGS)
      tb_error($sformatf("at most %0d reads outstanding, expected %0d", u_hbm.max_outstanding_reads, HBM_TAGS));
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  initial known_tests.push_back("deep_reads_max");

  initial begin
    wait (test_started);
    if (test_name == "deep_reads_max") begin
      test_deep_reads_max();
      report();
    end
  end
