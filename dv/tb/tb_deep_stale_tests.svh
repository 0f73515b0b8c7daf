  // FAILED WRITES OVER A RING LEFT BY AN EARLIER RUN

  localparam int STALE_CLASS = 2;
  localparam int STALE_FIRST_FRAMES = 300;
  localparam int STALE_GROUPS = 40;
  localparam int STALE_ROUNDS = 2;
  localparam int HBM_LATENCY_100NS = 40;
  localparam int STALE_FLAGGED_BYTES = (MAX_FRAME_BYTES + 7) / 8 * 8;

  initial begin
    known_tests.push_back("deep_wr_err_stale");
    known_tests.push_back("deep_wr_err_stale_seed2");
    known_tests.push_back("deep_wr_err_stale_chase");
    known_tests.push_back("deep_wr_err_stale_chase_seed2");
  end

  // Local TX frame shapes, sampled at the falling edge like the deep observer
  bit           stale_watch = 1'b0;
  int           stale_len[int unsigned];  // length of every frame sent, by sequence number
  byte unsigned stale_head[$];
  int           stale_beats = 0;
  int           stale_bytes = 0;
  longint       stale_flagged = 0;
  longint       stale_flagged_named = 0;
  longint       stale_flagged_cut = 0;
  longint       stale_clean = 0;
  int           stale_longest = 0;
  int           stale_most_beats = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      stale_head.delete();
      stale_beats = 0;
      stale_bytes = 0;
    end else if (stale_watch && ltx_tvalid && ltx_tready) begin
      stale_beats++;
      if (stale_beats == MAX_FRAME_CELLS + 1)
        tb_error($sformatf("local TX frame longer than %0d beats at cycle %0d", MAX_FRAME_CELLS, now));
      for (int b = 0; b < KEEP_W; b++) begin
        if (!ltx_tkeep[b]) continue;
        if (stale_beats == 1) stale_head.push_back(ltx_tdata[8*b+:8]);
        stale_bytes++;
      end
      if (ltx_tlast) begin
        stale_frame_end(ltx_tuser);
        stale_head.delete();
        stale_beats = 0;
        stale_bytes = 0;
      end
    end
  end

  // A flagged frame is its own length, that length rounded up to 8, or cut
  // short at a bad block of unknown starts, so a frame that names one of ours
  // and runs past its own record's lanes has taken in the records after it.
  function automatic void stale_frame_end(bit flagged);
    gtm_frame    head = new();
    int          dir;
    int unsigned seq;
    head.data = stale_head;
    if (is_mac_control(head)) return;
    if (stale_bytes > stale_longest) stale_longest = stale_bytes;
    if (stale_beats > stale_most_beats) stale_most_beats = stale_beats;
    if (!flagged) begin
      stale_clean++;
      if (stale_bytes > MAX_FRAME_BYTES)
        tb_error($sformatf("local TX frame of %0d bytes without the error flag", stale_bytes));
      return;
    end
    stale_flagged++;
    if (stale_bytes > STALE_FLAGGED_BYTES)
      tb_error($sformatf("flagged local TX frame of %0d bytes at cycle %0d", stale_bytes, now));
    if (!decode_data_frame(head, dir, seq) || dir != DIR_S2L || seq < model.stale_seq_limit
        || !stale_len.exists(seq))
      return;
    stale_flagged_named++;
    if ((stale_bytes + 7) / 8 < (stale_len[seq] + 7) / 8) stale_flagged_cut++;
    if ((stale_bytes + 7) / 8 > (stale_len[seq] + 7) / 8)
      tb_error($sformatf("frame seq %0d of %0d bytes left flagged with %0d bytes", seq, stale_len[seq],
                         stale_bytes));
  endfunction

  function automatic void stale_send(int count);
    for (int i = 0; i < count; i++) begin
      int       len = random_length(MIN_FRAME_BYTES, MAX_FRAME_BYTES);
      gtm_frame f = new_frame(DIR_S2L, len, STALE_CLASS);
      stale_len[f.seq] = len;
      u_span.queue_frame(f);
    end
  endfunction

  // Reset of the block, the partners and the HBM controller's queues. HBM
  // keeps its contents.
  task automatic stale_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles - 2) @(posedge clk);
    u_local.flush();
    u_span.flush();
    u_local.rx_q.delete();
    u_span.rx_q.delete();
    u_local.u_sink.rcv_q.delete();
    u_span.u_sink.rcv_q.delete();
    u_local.u_src.sent_q.delete();
    u_span.u_src.sent_q.delete();
    model.clear();
    cfg_defaults();
    model.stale_seq_limit = seq_next[DIR_S2L];
    lane_watch_new_run();
    stale_flagged = 0;
    stale_flagged_named = 0;
    stale_flagged_cut = 0;
    stale_clean = 0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Waits for the class's frames to leave local TX, or for 10,000 cycles
  // without one
  task automatic stale_settle(longint max_cycles);
    longint start = now;
    longint last_progress = now;
    longint last_count = model.tx_data[PORT_LOCAL];
    while (model.pending(DIR_S2L) > 0 || u_span.pending() > 0) begin
      wait_cycles(100);
      if (model.tx_data[PORT_LOCAL] != last_count) begin
        last_count = model.tx_data[PORT_LOCAL];
        last_progress = now;
      end
      if (now - last_progress > 10_000 || now - start > max_cycles) break;
    end
  endtask

  // The first run's ring is read back when the block is reset
  task automatic stale_reset_over_ring(string name);
    logic [7:0] mode;
    int         reset_cycles;
    int         reset_delay;
    int         reads_at_reset;
    while (u_span.pending() > 0) wait_cycles(100);
    wait_cycles(3000);
    read_spill_mode(mode);
    if (!mode[STALE_CLASS]) tb_error("class 2 is not in spill mode under the local pause");
    print_hbm($sformatf("%s, first run", name));

    reset_delay = $urandom_range(100, 2000);
    reset_cycles = $urandom_range(16, 25);
    send_pfc_wait(PORT_LOCAL, 8'(1 << STALE_CLASS), one_time(STALE_CLASS, 0));
    wait_cycles(reset_delay);
    reads_at_reset = u_hbm.outstanding_reads;
    $display("%s: reset of %0d cycles %0d cycles after the release, %0d reads outstanding, %0d frames delivered",
             name, reset_cycles, reset_delay, reads_at_reset, model.tx_data[PORT_LOCAL]);
    if (reads_at_reset == 0 && model.pending(DIR_S2L) == 0) tb_error("the ring was not being read back at the reset");
    stale_reset(reset_cycles);
  endtask

  // Second run over the old ring, with failed writes that keep old blocks
  task automatic stale_second_run(int fail_percent, int decerr_percent, output int flush_cycles);
    set_span_km(0);
    flush_cycles = $urandom_range(1, 64);
    reg_write(REG_IRQ_ENABLE, 32'h3F);
    reg_write(REG_FLUSH_CYCLES, 32'(flush_cycles));
    apb_sync();
    model.expect_hbm_err = 1'b1;
    model.hbm_err_loose = 1'b1;
    model.tail_loss_ok = 1'b1;
    u_hbm.clear_write_failures();
    u_hbm.set_write_failures(fail_percent, decerr_percent);
  endtask

  // Counts of the errors table, the lane watch's verdicts and the idle block
  task automatic stale_final_checks(string name, int flush_cycles);
    logic [31:0] value;
    longint      err_frames;
    longint      lost_runs;
    longint      wr_count;
    longint      rd_count;
    longint      spilled;
    longint      refilled;
    longint      dropped;
    counter_total(CNT_HBM_ERR_FRAMES, err_frames);
    counter_total(CNT_HBM_LOST_FRAMES, lost_runs);
    read_counter(CNT_HBM_WR_RESP_ERR, wr_count);
    read_counter(CNT_HBM_RD_RESP_ERR, rd_count);
    read_class_counter(CNT_SPILL_FRAMES, STALE_CLASS, spilled);
    read_class_counter(CNT_REFILL_FRAMES, STALE_CLASS, refilled);
    dropped = model.hbm_gap_frames - model.hbm_err_undecoded;
    $display("%s: FLUSH_CYCLES %0d, %0d write failures (%0d SLVERR, %0d DECERR) in %0d bursts, %0d over blocks of the first run, %0d of those above a failed block",
             name, flush_cycles, u_hbm.error_responses, u_hbm.write_fail_slverr, u_hbm.write_fail_decerr,
             u_hbm.write_bursts, u_hbm.write_fail_stale, u_hbm.write_fail_stale_next);
    $display("%s: %0d frames clean and %0d flagged at local TX since the reset, %0d flagged naming a frame (%0d cut short), %0d naming none of this run, %0d missing",
             name, stale_clean, stale_flagged, stale_flagged_named, stale_flagged_cut, model.hbm_err_undecoded,
             model.hbm_gap_frames);
    $display("%s: longest local TX frame %0d bytes, %0d beats; HBM_ERR_FRAMES %0d, HBM_LOST_FRAMES %0d, spilled %0d, refilled %0d",
             name, stale_longest, stale_most_beats, err_frames, lost_runs, spilled, refilled);
    if (wr_count != longint'(u_hbm.error_responses))
      tb_error($sformatf("HBM_WR_RESP_ERR is %0d, %0d error responses were given", wr_count, u_hbm.error_responses));
    if (rd_count != 0) tb_error($sformatf("HBM_RD_RESP_ERR is %0d with every read OKAY", rd_count));
    if (err_frames != stale_flagged)
      tb_error($sformatf("HBM_ERR_FRAMES is %0d, %0d flagged frames left local TX", err_frames, stale_flagged));
    if (dropped < 0)
      tb_error($sformatf("%0d flagged frames name no frame of this run but only %0d frames are missing",
                         model.hbm_err_undecoded, model.hbm_gap_frames));
    if (spilled - refilled != dropped)
      tb_error($sformatf("%0d frames spilled and %0d refilled, but %0d frames never left local TX", spilled, refilled,
                         dropped));
    if (dropped > 0 && lost_runs == 0) tb_error($sformatf("%0d frames dropped and HBM_LOST_FRAMES is zero", dropped));
    // A run of skipped lanes also follows every frame cut short, and a flagged
    // frame that names none of ours may be one
    if (lost_runs > dropped + stale_flagged_cut + model.hbm_err_undecoded)
      tb_error($sformatf("HBM_LOST_FRAMES is %0d with %0d frames missing and %0d flagged frames that may be cut",
                         lost_runs, dropped, stale_flagged_cut + model.hbm_err_undecoded));
    expect_irq(IRQ_HBM_WR_ERR, 1'b1);
    expect_irq(IRQ_HBM_RD_ERR, stale_flagged > 0);
    expect_irq(IRQ_FRAMES_LOST, lost_runs > 0);
    expect_irq(IRQ_SEG_DROP, 1'b0);
    if (irq !== 1'b1) tb_error("o_irq low with every cause enabled and hbm_wr_err set");
    expect_no_seg_drop();

    // The unit stops its clock once the ring has drained
    for (int i = 0; i < 20; i++) begin
      reg_read(REG_SPILL_MODE, value);
      if (value[8:0] == 0) break;
      wait_cycles(100);
    end
    if (value[8:0] != 0) tb_error($sformatf("SPILL_MODE reads %03h after the drain", value[8:0]));
    print_hbm(name);
    lane_watch_final();
    check_counters();
    check_idle();
  endtask

  task automatic test_deep_wr_err_stale();
    int          fail_percent = 15;
    int          decerr_percent = 50;
    int          flush_cycles;
    logic [7:0]  mode;
    longint      settle_start;
    void'($value$plusargs("FAIL_PERCENT=%d", fail_percent));
    void'($value$plusargs("DECERR_PERCENT=%d", decerr_percent));
    deep_setup();
    u_hbm.set_latency(HBM_LATENCY_100NS, HBM_LATENCY_500NS);
    u_hbm.set_bresp_backpressure(20);
    stale_watch = 1'b1;
    lane_watch_start(STALE_CLASS);

    // First run: the class fills its ring from segment 0 under a local pause
    u_local.send_pfc(8'(1 << STALE_CLASS), one_time(STALE_CLASS, 65535));
    wait_cycles(300);
    stale_send(STALE_FIRST_FRAMES);
    stale_reset_over_ring("deep wr err stale");

    // Paused rounds
    stale_second_run(fail_percent, decerr_percent, flush_cycles);
    for (int round = 0; round < STALE_ROUNDS; round++) begin
      u_local.send_pfc(8'(1 << STALE_CLASS), one_time(STALE_CLASS, 65535));
      wait_cycles(300);
      for (int group = 0; group < STALE_GROUPS; group++) begin
        stale_send($urandom_range(1, 8));
        while (u_span.pending() > 0) wait_cycles(10);
        wait_cycles($urandom_range(50, 400));
      end
      read_spill_mode(mode);
      if (!mode[STALE_CLASS]) tb_error($sformatf("class 2 is not in spill mode in round %0d", round));
      u_local.send_pfc(8'(1 << STALE_CLASS), one_time(STALE_CLASS, 0));
      settle_start = now;
      stale_settle(150_000);
      $display("deep wr err stale: round %0d settled in %0d cycles, %0d write failures so far",
               round, now - settle_start, u_hbm.write_fail_slverr + u_hbm.write_fail_decerr);
    end
    u_hbm.set_write_failures(0, 0);
    drain(300_000);

    stale_final_checks("deep wr err stale", flush_cycles);
    if (u_hbm.write_fail_stale_next == 0)
      tb_error("no failed write left a block of the first run above another failed block");
  endtask

  // REFILL CHASING THE WRITES OVER AN OLD RING
  // A frame of 31 x m - 1 lanes makes a record of exactly m blocks, so every
  // record of both runs starts at lane 1 of a block. A new record header in a
  // failed-write block then often lies over an old header of the class with
  // another length that runs past the block.
  localparam int CHASE_FIRST_FRAMES = 3500;
  localparam int CHASE_FRAMES = 6000;

  function automatic void chase_send(int count, int min_blocks, int max_blocks);
    for (int i = 0; i < count; i++) begin
      int       blocks = $urandom_range(min_blocks, max_blocks);
      int       len = $urandom_range(248 * blocks - 15, 248 * blocks - 8);
      gtm_frame f = new_frame(DIR_S2L, len, STALE_CLASS);
      stale_len[f.seq] = len;
      u_span.queue_frame(f);
    end
  endfunction

  task automatic test_deep_wr_err_stale_chase();
    int     fail_percent = 4;
    int     decerr_percent = 50;
    int     flush_cycles;
    int     pauses = 0;
    bit     sending = 1'b1;
    void'($value$plusargs("FAIL_PERCENT=%d", fail_percent));
    void'($value$plusargs("DECERR_PERCENT=%d", decerr_percent));
    deep_setup();
    u_hbm.set_latency(HBM_LATENCY_100NS, HBM_LATENCY_500NS);
    u_hbm.set_bresp_backpressure(20);
    stale_watch = 1'b1;
    lane_watch_start(STALE_CLASS);

    // First run of records of 2 to 4 blocks under a local pause
    u_local.send_pfc(8'(1 << STALE_CLASS), one_time(STALE_CLASS, 65535));
    wait_cycles(300);
    chase_send(CHASE_FIRST_FRAMES, 2, 4);
    stale_reset_over_ring("deep wr err stale chase");

    // Records of 1 to 4 blocks at about 50% load, with local pauses of 2,000
    // quanta that push the class into spill mode. The ring then drains with
    // refill reads close behind the writes, and the failed-write list fills
    // far less often than under a long pause.
    stale_second_run(fail_percent, decerr_percent, flush_cycles);
    fork
      begin
        for (int sent = 0; sent < CHASE_FRAMES;) begin
          int count = $urandom_range(1, 8);
          chase_send(count, 1, 4);
          sent += count;
          while (u_span.pending() > 0) wait_cycles(10);
          wait_cycles($urandom_range(50, 130));
        end
        sending = 1'b0;
      end
      begin
        while (sending) begin
          wait_cycles($urandom_range(8000, 12_000));
          if (!sending) break;
          u_local.send_pfc(8'(1 << STALE_CLASS), one_time(STALE_CLASS, 2000));
          pauses++;
        end
      end
    join
    $display("deep wr err stale chase: %0d frames sent with %0d brief pauses, %0d write failures",
             CHASE_FRAMES, pauses, u_hbm.error_responses);
    u_hbm.set_write_failures(0, 0);
    drain(300_000);

    stale_final_checks("deep wr err stale chase", flush_cycles);
    $display("deep wr err stale chase: %0d flagged frames with the record header in a failed-write block over a good stale header of the class that runs past the block, %0d of them with a stale length of other lanes",
             lane_stale_over, lane_stale_over_other);
    if (lane_stale_over_other == 0)
      tb_error("no flagged frame had its record header over a stale header of another length running past its block");
  endtask

  initial begin
    wait (test_started);
    if (test_name inside {"deep_wr_err_stale", "deep_wr_err_stale_seed2"}) begin
      test_deep_wr_err_stale();
      report();
    end
    if (test_name inside {"deep_wr_err_stale_chase", "deep_wr_err_stale_chase_seed2"}) begin
      test_deep_wr_err_stale_chase();
      report();
    end
  end
