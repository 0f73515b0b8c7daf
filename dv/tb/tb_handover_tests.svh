  // SPILL HAND-OVER MONITORS
  // Every monitor samples at the falling edge, so each net holds its value for
  // the cycle. A frame's admission is dated by its SOF cycle at span RX:
  // admission keeps the port order of a class at a fixed latency, so a frame
  // was admitted before the hand-over exactly when its port SOF is earlier
  // than that of the hand-over frame.

  localparam int HANDOVER_CLASS = 3;
  localparam int HANDOVER_PAUSE_CYCLES = 20_000;  // least pause before the XON
  localparam int HANDOVER_EXIT_LIMIT = 150_000;   // pause end to spill-bit fall
  localparam int HANDOVER_JOIN_LIMIT = 100_000;   // spill-bit fall to join
  localparam int HANDOVER_WINDOW = 200_000;
  localparam int SHORT_EPISODE_CYCLES = 8;
  localparam int JOIN_NEAR_CYCLES = 32;
  localparam int HANDOVER_CELLS = 512;  // entry level raise after a hand-over
  localparam int RAISED_SLACK = 4;

  typedef struct {
    int          cls;
    int unsigned seq;
    longint      admitted;  // SOF cycle at span RX
    longint      written;   // cycle of the burst that first held the frame
  } hbm_frame_t;

  bit                     handover_checks = 1'b0;  // set by the hand-over tests
  longint                 port_sof[int unsigned];  // span RX SOF cycle by sequence
  bit                     srx_open = 1'b0;

  // Spill episodes of a class, as port SOF cycles of the frame that set the
  // spill bit and of the first frame of the class that reached pool B after
  // the bit fell (-1 while open)
  longint                 episode_start[NUM_CLASSES][$];
  longint                 episode_end[NUM_CLASSES][$];
  bit                     await_entry[NUM_CLASSES];
  bit                     await_exit[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] mode_q = '0;
  longint                 spill_entries[NUM_CLASSES];
  longint                 spill_exits[NUM_CLASSES];
  longint                 entry_cycle[NUM_CLASSES];
  longint                 fall_cycle[NUM_CLASSES];
  longint                 handover_port[NUM_CLASSES];  // port SOF of the first pool B frame after the fall
  longint                 short_episodes = 0;          // entry and exit within SHORT_EPISODE_CYCLES

  // Hand-overs toggle admission's epoch of the class, joins pool B's
  logic [NUM_CLASSES-1:0] adm_epoch_q = '0;
  logic [NUM_CLASSES-1:0] pb_epoch_q = '0;
  longint                 handovers[NUM_CLASSES];
  longint                 joins[NUM_CLASSES];
  longint                 join_cycle[NUM_CLASSES];
  int                     wr1_unappended[NUM_CLASSES];  // writer-1 frames past EOF, not yet appended
  longint                 wr1_eof_cycle[NUM_CLASSES];
  longint                 wr1_append_cycle[NUM_CLASSES];
  longint                 older_sof_late = 0;        // older-epoch SOF at staging after the hand-over
  longint                 join_before_append = 0;    // joins while a writer-1 frame waits for its append
  longint                 joins_near_eof = 0;        // joins within JOIN_NEAR_CYCLES of a writer-1 EOF
  longint                 least_eof_to_join = -1;
  longint                 least_append_to_join = -1;

  // Raised entry level after a hand-over as the bench sees it. The bit is set
  // by a hand-over and cleared once the class has joined with its cells below
  // REFILL_CELLS, or by a new entry. An entry counts as low only when the bit
  // has been set for RAISED_SLACK cycles and the class's cells stayed below the
  // raised level over that time, so the bench never runs ahead of admission.
  int                     target_spill[NUM_CLASSES];
  int                     target_refill[NUM_CLASSES];
  bit                     raised[NUM_CLASSES];
  int                     raised_age[NUM_CLASSES];
  int                     cells_seen[NUM_CLASSES][RAISED_SLACK];
  bit                     raised_strict = 1'b0;  // only the class under test can fill pool B
  longint                 raised_entries = 0;
  longint                 low_entries = 0;

  // HBM write channel and the frames decoded from the ring records
  longint                 spill_clock_cycles = 0;
  longint                 hbm_w_bytes = 0;
  logic [DATA_W-1:0]      hbm_block[HBM_BURST_BEATS];
  int                     hbm_beat = 0;
  logic [63:0]            ring_last[NUM_CLASSES][32];  // last block written per class
  int                     ring_last_number[NUM_CLASSES];
  bit                     hbm_seen[int unsigned];
  hbm_frame_t             hbm_frames[$];

  // Sequence number of a testbench span-to-local frame from its first 32 bytes
  function automatic bit frame_seq(logic [DATA_W-1:0] data, output int unsigned seq);
    gtm_frame f = new();
    int       dir;
    for (int b = 0; b < 32; b++) f.data.push_back(data[8*b+:8]);
    return decode_data_frame(f, dir, seq) && dir == DIR_S2L;
  endfunction

  function automatic longint admitted_at(int unsigned seq);
    return port_sof.exists(seq) ? port_sof[seq] : -1;
  endfunction

  function automatic bit in_episode(int cls, longint admitted);
    for (int i = episode_start[cls].size() - 1; i >= 0; i--)
      if (admitted >= episode_start[cls][i] && (episode_end[cls][i] < 0 || admitted < episode_end[cls][i]))
        return 1'b1;
    return 1'b0;
  endfunction

  // One 256-byte block as written. Record headers are looked for on every
  // lane, together with the lanes of the class's previous block, so a frame
  // whose first 32 bytes cross the block boundary is found too. Lanes past the
  // last record of a flushed block can repeat older records, which only finds
  // frames that were written before.
  function automatic void hbm_block_written();
    logic [63:0] lanes[32];
    logic [63:0] stream[$];
    logic [63:0] head;
    int          cls;
    int          number;
    for (int l = 0; l < 32; l++) lanes[l] = hbm_block[l/8][64*(l%8)+:64];
    head = lanes[0];
    if (head[63:47] != (head[16:0] ^ head[33:17] ^ {4'b0, head[46:34]} ^ 17'h15A5A)) begin
      tb_error($sformatf("HBM block header %h fails its check", head));
      return;
    end
    cls = int'(head[2:0]);
    number = int'(head[10:3]);
    if (ring_last_number[cls] == (number + 255) % 256)
      for (int l = 1; l < 32; l++) stream.push_back(ring_last[cls][l]);
    for (int l = 1; l < 32; l++) stream.push_back(lanes[l]);

    for (int p = 0; p + 4 < stream.size(); p++) begin
      logic [63:0]       rec = stream[p];
      logic [DATA_W-1:0] start = '0;
      int unsigned       seq;
      hbm_frame_t        frame;
      if (rec[63:48] != (rec[15:0] ^ rec[31:16] ^ rec[47:32] ^ 16'hA5C3)) continue;
      if (int'(rec[16:14]) != cls || rec[17] || rec[47:18] != '0) continue;
      if (rec[13:0] < 14'(MIN_FRAME_BYTES) || rec[13:0] > 14'(MAX_FRAME_BYTES)) continue;
      for (int l = 0; l < 4; l++) start[64*l+:64] = stream[p+1+l];
      if (!frame_seq(start, seq) || hbm_seen.exists(seq)) continue;
      hbm_seen[seq] = 1'b1;
      frame.cls = cls;
      frame.seq = seq;
      frame.admitted = admitted_at(seq);
      frame.written = now;
      hbm_frames.push_back(frame);
      if (frame.admitted < 0)
        tb_error($sformatf("HBM holds frame %0d of class %0d, which never arrived on span RX", seq, cls));
      else if (!in_episode(cls, frame.admitted))
        tb_error($sformatf("frame %0d of class %0d went to HBM at cycle %0d, admitted at %0d outside every spill episode of the class",
                           seq, cls, now, frame.admitted));
    end
    ring_last[cls] = lanes;
    ring_last_number[cls] = number;
  endfunction

  function automatic void handover_monitor_reset();
    port_sof.delete();
    hbm_seen.delete();
    hbm_frames.delete();
    srx_open = 1'b0;
    hbm_beat = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      episode_start[c].delete();
      episode_end[c].delete();
      await_entry[c] = 1'b0;
      await_exit[c] = 1'b0;
      wr1_unappended[c] = 0;
      ring_last_number[c] = -1;
      raised[c] = 1'b0;
      raised_age[c] = 0;
      foreach (cells_seen[c][i]) cells_seen[c][i] = 0;
    end
  endfunction

  initial for (int c = 0; c < NUM_CLASSES; c++) begin
    spill_entries[c] = 0;
    spill_exits[c] = 0;
    entry_cycle[c] = -1;
    fall_cycle[c] = -1;
    handover_port[c] = -1;
    handovers[c] = 0;
    joins[c] = 0;
    join_cycle[c] = -1;
    wr1_eof_cycle[c] = -1;
    wr1_append_cycle[c] = -1;
    ring_last_number[c] = -1;
    target_spill[c] = 512;
    target_refill[c] = 480;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      handover_monitor_reset();
      mode_q = '0;
    end else if (handover_checks) begin
      // Spill bit edges
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int i = RAISED_SLACK - 1; i > 0; i--) cells_seen[c][i] = cells_seen[c][i-1];
        cells_seen[c][0] = int'(dut.pb_class_cells[c]);
        if (dut.spill_mode[c] && !mode_q[c]) begin
          int peak;
          peak = 0;
          foreach (cells_seen[c][i]) if (cells_seen[c][i] > peak) peak = cells_seen[c][i];
          if (raised[c]) raised_entries++;
          if (raised[c] && raised_age[c] >= RAISED_SLACK && peak < target_spill[c] + HANDOVER_CELLS) begin
            low_entries++;
            if (raised_strict)
              tb_error($sformatf("class %0d entered spill mode after a hand-over with %0d cells, below the raised level of %0d",
                                 c, peak, target_spill[c] + HANDOVER_CELLS));
          end
          raised[c] = 1'b0;
          spill_entries[c]++;
          entry_cycle[c] = now;
          // A re-entry before any frame reached pool B continues the episode
          if (await_exit[c]) await_exit[c] = 1'b0;
          else await_entry[c] = 1'b1;
        end
        if (!dut.spill_mode[c] && mode_q[c]) begin
          spill_exits[c]++;
          fall_cycle[c] = now;
          await_exit[c] = 1'b1;
          if (now - entry_cycle[c] <= SHORT_EPISODE_CYCLES) short_episodes++;
        end
      end
      mode_q = dut.spill_mode;

      // Span RX SOFs
      if (srx_tvalid && srx_tready) begin
        int unsigned seq;
        if (!srx_open && frame_seq(srx_tdata, seq)) port_sof[seq] = now;
        srx_open = !srx_tlast;
      end

      // Staging input: the frame that set the spill bit opens the episode
      if (dut.spill_in_valid && dut.spill_in_beat.sof) begin
        int          c;
        int unsigned seq;
        c = int'(dut.spill_in_beat.cls);
        if (dut.spill_in_beat.epoch != dut.spill_epoch[c]) older_sof_late++;
        if (await_entry[c]) begin
          if (frame_seq(dut.spill_in_beat.data, seq) && port_sof.exists(seq)) begin
            episode_start[c].push_back(port_sof[seq]);
            episode_end[c].push_back(-1);
          end else
            tb_error($sformatf("the frame that set the spill bit of class %0d names no frame from span RX", c));
          await_entry[c] = 1'b0;
        end
      end

      // Pool B writer 0: the first frame after the fall closes the episode
      if (dut.pb_wr0_valid && dut.pb_wr0_beat.sof) begin
        int          c;
        int unsigned seq;
        c = int'(dut.pb_wr0_beat.cls);
        if (await_exit[c] && !await_entry[c]) begin
          if (frame_seq(dut.pb_wr0_beat.data, seq) && port_sof.exists(seq)) begin
            handover_port[c] = port_sof[seq];
            if (episode_end[c].size() > 0) episode_end[c][$] = port_sof[seq];
          end else
            tb_error($sformatf("the first pool B frame of class %0d after its exit names no frame from span RX", c));
          await_exit[c] = 1'b0;
        end
      end

      // Hand-overs, joins and writer-1 appends. The append of every writer-1
      // frame that ended before a join must show at least one cycle before
      // pool B's epoch shows the join, so an append in that cycle is too late.
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (dut.spill_epoch[c] != adm_epoch_q[c]) begin
          handovers[c]++;
          raised[c] = 1'b1;
          raised_age[c] = 0;
        end else if (raised[c] && dut.pb_epoch[c] == dut.spill_epoch[c]
                     && int'(dut.pb_class_cells[c]) < target_refill[c]) begin
          raised[c] = 1'b0;
        end else if (raised[c]) begin
          raised_age[c]++;
        end
        if (dut.pb_epoch[c] != pb_epoch_q[c]) begin
          joins[c]++;
          join_cycle[c] = now;
          if (wr1_eof_cycle[c] >= 0) begin
            if (least_eof_to_join < 0 || now - wr1_eof_cycle[c] < least_eof_to_join)
              least_eof_to_join = now - wr1_eof_cycle[c];
            if (now - wr1_eof_cycle[c] <= JOIN_NEAR_CYCLES) joins_near_eof++;
          end
          if (wr1_append_cycle[c] >= 0
              && (least_append_to_join < 0 || now - wr1_append_cycle[c] < least_append_to_join))
            least_append_to_join = now - wr1_append_cycle[c];
          if (wr1_unappended[c] > 0) begin
            join_before_append++;
            tb_error($sformatf("join of class %0d while %0d writer-1 frames of the class have ended and are not yet appended",
                               c, wr1_unappended[c]));
          end
        end
      end
      if (dut.pb_wr1_append.valid) begin
        int c;
        c = int'(dut.pb_wr1_append.cls);
        if (wr1_unappended[c] > 0) wr1_unappended[c]--;
        else tb_error($sformatf("writer-1 append of class %0d with no ended frame of the class", c));
        wr1_append_cycle[c] = now;
      end
      if (dut.pb_wr1_valid && dut.pb_wr1_ready && dut.pb_wr1_beat.eof) begin
        int c;
        c = int'(dut.pb_wr1_beat.cls);
        wr1_unappended[c]++;
        wr1_eof_cycle[c] = now;
      end

      // Spill clock and HBM writes
      if (dut.spill_clk_en) spill_clock_cycles++;
      if (hbm_wvalid && hbm_wready) begin
        hbm_w_bytes += longint'($countones(hbm_wstrb));
        if (hbm_beat < HBM_BURST_BEATS) hbm_block[hbm_beat] = hbm_wdata;
        hbm_beat++;
        if (hbm_wlast) begin
          if (hbm_beat == HBM_BURST_BEATS) hbm_block_written();
          else tb_error($sformatf("HBM write burst of %0d beats", hbm_beat));
          hbm_beat = 0;
        end
      end
    end
    adm_epoch_q = dut.spill_epoch;
    pb_epoch_q = dut.pb_epoch;
  end

  // HELPERS
  task automatic handover_start(bit strict);
    handover_checks = 1'b1;
    raised_strict = strict;
    deep_setup();
  endtask

  function automatic void set_targets(int cls, int spill, int refill);
    set_spill_cells(cls, spill, refill);
    target_spill[cls] = spill;
    target_refill[cls] = refill;
  endfunction

  function automatic void queue_steady(int count, int min_len, int max_len, logic [7:0] mask);
    int prios[$];
    for (int p = 0; p < NUM_PRIOS; p++) if (mask[p]) prios.push_back(p);
    for (int i = 0; i < count; i++) begin
      int len = (min_len == max_len) ? min_len : random_length(min_len, max_len);
      u_span.queue_frame(new_frame(DIR_S2L, len, prios[$urandom_range(prios.size() - 1)]));
    end
  endfunction

  // Frames of the far end for the given cycles at the load, sized by the mean length
  function automatic int frames_for(longint cycles, real mean_len, int load);
    return int'(real'(cycles) * real'(load) / 100.0 / wire_cycles(int'(mean_len), RATE_100G)) + 1;
  endfunction

  // Waits until every class of the mask is out of spill mode with its
  // hand-over joined
  task automatic wait_joined(string label, logic [7:0] mask, longint limit, output bit joined);
    longint start = now;
    while (((dut.spill_mode & mask) != '0 || ((dut.pb_epoch ^ dut.spill_epoch) & mask) != '0)
           && now - start < limit)
      @(posedge clk);
    joined = ((dut.spill_mode & mask) == '0 && ((dut.pb_epoch ^ dut.spill_epoch) & mask) == '0);
    if (!joined)
      tb_error($sformatf("%s: classes %b still spilling or not joined %0d cycles on", label,
                         (dut.spill_mode | (dut.pb_epoch ^ dut.spill_epoch)) & mask, limit));
  endtask

  // The offered load goes on for the window. Nothing may reach HBM, the spill
  // clock may be enabled in under 1% of cycles and no class may spill again.
  task automatic hold_window(string label, int window);
    longint bytes0 = hbm_w_bytes;
    longint clock0 = spill_clock_cycles;
    longint entries0 = 0;
    longint entries = 0;
    longint bytes;
    longint clock;
    for (int c = 0; c < NUM_CLASSES; c++) entries0 += spill_entries[c];
    wait_cycles(window);
    for (int c = 0; c < NUM_CLASSES; c++) entries += spill_entries[c];
    entries -= entries0;
    bytes = hbm_w_bytes - bytes0;
    clock = spill_clock_cycles - clock0;
    $display("%s: over %0d cycles from the join, %0d bytes to HBM, spill clock enabled in %0d cycles (%0.3f%%), %0d spill entries",
             label, window, bytes, clock, 100.0 * real'(clock) / real'(window), entries);
    if (bytes != 0) tb_error($sformatf("%s: %0d bytes written to HBM in the window from the join", label, bytes));
    if (clock * 100 >= window)
      tb_error($sformatf("%s: spill clock enabled in %0d of the %0d cycles from the join", label, clock, window));
    if (entries != 0)
      tb_error($sformatf("%s: %0d spill entries in the window under the steady load", label, entries));
    if (u_span.pending() == 0) tb_error($sformatf("%s: the offered load ended inside the window", label));
  endtask

  // Frames of the class first written to HBM from the cycle on. With
  // handover_port set, every one must have been admitted before the hand-over.
  function automatic void check_hbm_after(string label, int cls, longint from, longint handover);
    int     count = 0;
    int     late = 0;
    longint newest = -1;
    foreach (hbm_frames[i]) begin
      if (hbm_frames[i].cls != cls || hbm_frames[i].written < from) continue;
      count++;
      if (hbm_frames[i].admitted > newest) newest = hbm_frames[i].admitted;
      if (hbm_frames[i].admitted >= handover) begin
        late++;
        if (late <= 3)
          tb_error($sformatf("%s: frame %0d went to HBM at cycle %0d, admitted at %0d, after the hand-over at %0d",
                             label, hbm_frames[i].seq, hbm_frames[i].written, hbm_frames[i].admitted, handover));
      end
    end
    $display("%s: %0d frames of class %0d written to HBM from the spill-bit fall on, %0d admitted after the hand-over (newest admitted at %0d, hand-over frame at %0d)",
             label, count, cls, late, newest, handover);
  endfunction

  // Frames of a class decoded from the HBM writes before the cycle
  function automatic int hbm_frames_before(int cls, longint earlier_than);
    int count = 0;
    foreach (hbm_frames[i]) if (hbm_frames[i].cls == cls && hbm_frames[i].written < earlier_than) count++;
    return count;
  endfunction

  // Frames not yet handed to the port are dropped from the partner's queues
  function automatic void stop_offered_load();
    for (int p = 0; p <= NUM_PRIOS; p++) u_span.gen_q[p].delete();
  endfunction

  function automatic void print_handovers(string label, logic [7:0] mask);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!mask[c]) continue;
      $display("%s: class %0d: %0d entries, %0d exits, %0d hand-overs, %0d joins", label, c, spill_entries[c],
               spill_exits[c], handovers[c], joins[c]);
    end
  endfunction

  // ONE PAUSE UNDER STEADY LOAD
  // A local pause spills class 3 under a steady 60% load of one frame size (0
  // for the random mix). After the XON the class must leave spill mode and
  // join while the load goes on. From the join nothing may go to HBM, and
  // every frame written to HBM from the spill-bit fall on must have been
  // admitted before the hand-over.
  task automatic test_handover_steady(int len);
    int         cls = HANDOVER_CLASS;
    int         window = HANDOVER_WINDOW;
    int         frames;
    longint     pause_start;
    longint     pause_end;
    longint     start;
    longint     fall_at;
    longint     join_at;
    longint     handed0;
    longint     entries_at_fall;
    bit         joined;
    gtm_frame   xon;
    string      label = (len > 0) ? $sformatf("handover %0d-byte", len) : "handover mixed";
    void'($value$plusargs("WINDOW=%d", window));
    handover_start(1'b1);
    u_span.load_percent = 60;

    // Enough frames for the pause, the catch-up, the join and the window
    frames = frames_for(window + 250_000, (len > 0) ? real'(len) : 2100.0, 60);
    u_local.send_pfc(8'(1 << cls), one_time(cls, 65535));
    pause_start = now;
    wait_cycles(300);
    queue_steady(frames, (len > 0) ? len : MIN_FRAME_BYTES, (len > 0) ? len : MAX_FRAME_BYTES, 8'(1 << cls));
    start = now;
    while (!dut.spill_mode[cls] && now - start < 100_000) @(posedge clk);
    if (!dut.spill_mode[cls]) begin
      tb_error($sformatf("%s: class %0d never spilled under the pause", label, cls));
      return;
    end
    wait_hbm_writes(u_hbm.write_bursts + 4, 20_000);
    while (now - pause_start < HANDOVER_PAUSE_CYCLES) @(posedge clk);

    // The pause ends at the tlast of the XON
    xon = pfc_ref[pfc_key(u_local.src_mac, 8'(1 << cls), one_time(cls, 0))].copy();
    u_local.queue_raw(xon);
    while (xon.eof_cycle == 0) @(posedge clk);
    pause_end = xon.eof_cycle;
    handed0 = handovers[cls];
    while (dut.spill_mode[cls] && now - pause_end < HANDOVER_EXIT_LIMIT) @(posedge clk);
    if (dut.spill_mode[cls]) begin
      tb_error($sformatf("%s: class %0d still spilling %0d cycles after the pause ended", label, cls,
                         HANDOVER_EXIT_LIMIT));
      return;
    end
    fall_at = fall_cycle[cls];
    entries_at_fall = spill_entries[cls];
    wait_joined(label, 8'(1 << cls), HANDOVER_JOIN_LIMIT, joined);
    if (spill_entries[cls] != entries_at_fall)
      tb_error($sformatf("%s: class %0d spilled again %0d times between its exit and the join", label, cls,
                         spill_entries[cls] - entries_at_fall));
    if (!joined) return;
    join_at = (handovers[cls] > handed0) ? join_cycle[cls] : fall_at;
    $display("%s: pause end to spill-bit fall %0d cycles (%0.1f us), pause end to join %0d cycles (%0.1f us), %0d hand-over(s)",
             label, fall_at - pause_end, real'(fall_at - pause_end) * CYCLE_NS / 1000.0, join_at - pause_end,
             real'(join_at - pause_end) * CYCLE_NS / 1000.0, handovers[cls] - handed0);
    if (handovers[cls] == handed0) $display("%s: the spill bit fell without a hand-over, so the window starts at the fall", label);
    if (hbm_frames_before(cls, fall_at) == 0)
      tb_error($sformatf("%s: no frame of class %0d decoded from the HBM writes before the exit", label, cls));

    hold_window(label, window);

    stop_offered_load();
    drain(300_000);
    check_hbm_after(label, cls, fall_at, handover_port[cls]);
    print_hbm(label);
    print_handovers(label, 8'(1 << cls));
    $display("%s: %0d entries while the entry level was raised, %0d of them below it", label, raised_entries,
             low_entries);
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  // MANY ENTRIES AND EXITS
  // Random local pauses on classes 0 to 3 while each carries a quarter of a
  // 70% load of random sizes, with 500 ns reads and 20% backpressure. Pauses
  // of at most 5,000 quanta leave every class time to catch up between them,
  // so most exits are hand-overs under traffic. Then the pauses stop and the
  // classes carry 60% between them for the window from the last join.
  task automatic test_handover_churn();
    string  label = "handover churn";
    int     frames = 3000;
    int     load = 70;
    int     gap_max = 8000;
    int     window = HANDOVER_WINDOW;
    longint entries = 0;
    longint exits = 0;
    longint handed = 0;
    longint joined_count = 0;
    longint last_join = -1;
    bit     joined;
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("LOAD=%d", load));
    void'($value$plusargs("GAP_MAX=%d", gap_max));
    void'($value$plusargs("WINDOW=%d", window));
    handover_start(1'b0);
    for (int c = 0; c < NUM_CLASSES; c++) set_targets(c, 520, 448);
    apb_sync();
    u_span.load_percent = load;
    send_frames(PORT_SPAN, frames, 60, MAX_FRAME_BYTES, 8'h0F);
    send_frames(PORT_LOCAL, frames / 4, 60, 1500, 8'hFF);
    pause_times = '{500, 1000, 2000, 2000, 5000};
    random_pauses_on = 1'b1;
    fork
      random_pauses(PORT_LOCAL, 2000, gap_max, 8'h0F);
    join_none
    while (u_span.pending() > 0 && now < watchdog_cycles - window - 600_000) wait_cycles(500);
    random_pauses_on = 1'b0;
    wait_cycles(10);
    u_local.send_pfc(8'hFF, all_times(0));

    // Steady load from the last join
    u_span.load_percent = 60;
    queue_steady(frames_for(window + 300_000, 2100.0, 60), MIN_FRAME_BYTES, MAX_FRAME_BYTES, 8'h0F);
    wait_joined(label, 8'h0F, 300_000, joined);
    if (joined) begin
      for (int c = 0; c < 4; c++) if (join_cycle[c] > last_join) last_join = join_cycle[c];
      $display("%s: every class out of spill mode and joined at cycle %0d, last join at %0d", label, now, last_join);
      hold_window(label, window);
    end
    stop_offered_load();
    drain(400_000);

    for (int c = 0; c < NUM_CLASSES; c++) begin
      entries += spill_entries[c];
      exits += spill_exits[c];
      handed += handovers[c];
      joined_count += joins[c];
    end
    print_hbm(label);
    print_handovers(label, 8'h0F);
    $display("%s: %0d entries while the entry level was raised, %0d of them below it (pool B may have run low)", label,
             raised_entries, low_entries);
    $display("%s: %0d spill entries, %0d exits, %0d hand-overs and %0d joins over %0d classes, %0d frames decoded from HBM",
             label, entries, exits, handed, joined_count, NUM_CLASSES, hbm_frames.size());
    if (exits < 16) tb_error($sformatf("only %0d exits from spill mode", exits));
    if (entries != exits) tb_error($sformatf("%0d entries against %0d exits at the end", entries, exits));
    if (handed != joined_count) tb_error($sformatf("%0d hand-overs against %0d joins at the end", handed, joined_count));
    if (hbm_frames.size() == 0) tb_error("no frame decoded from the HBM writes");
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  initial begin
    wait (test_started);
    if (test_name inside {"handover_60", "handover_65", "handover_300", "handover_1500", "handover_9212", "handover_mix"}) begin
      test_handover_steady(test_name == "handover_mix" ? 0 : test_name.substr(9, test_name.len() - 1).atoi());
      report();
    end
    if (test_name == "handover_churn") begin
      test_handover_churn();
      report();
    end
  end

  string handover_test_names[$] = '{"handover_60", "handover_65", "handover_300", "handover_1500", "handover_9212",
                                    "handover_mix", "handover_churn"};
