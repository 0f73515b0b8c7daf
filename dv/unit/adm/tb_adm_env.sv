// One admission unit with its frame driver, pool, scheduler and spill models and checker.
module tb_adm_env
  import gtm_pkg::*;
#(
  parameter bit DEEP = 1'b0
) (
  input logic i_clk,
  input logic i_rst_n
);

  localparam int HIST = 64;
  localparam int USE_LAT = 3;          // event to o_use
  localparam int XOFF_LAT = 3;         // o_use snapshot to o_xoff
  localparam int OUT_LAT = 2;          // i_in to o_pool / o_spill
  localparam int STAGE_BEATS = 2 * MAX_FRAME_CELLS + 8;
  localparam int REFILL_FLAG = 1 << 20;  // added to the length of a refilled frame in pool_q
  localparam int HANDOVER_CELLS = 512;  // entry level added after a hand-over

  // Frame targets of the admission model
  localparam int TO_NONE = 0;
  localparam int TO_POOL = 1;
  localparam int TO_SPILL = 2;
  localparam int TO_LOSSY = 3;
  localparam int TO_OVERRUN = 4;

  typedef struct {
    int cls;
    int len;
    bit err;
    int gap;  // idle cycles before the frame
  } frame_t;

  typedef struct {
    longint due;
    int     cls;
    longint charge;
    bit     drop;
    int     len;
  } ret_t;

  typedef struct packed {
    logic      pool;
    logic      spill;
    gtm_beat_t beat;
  } out_t;

  typedef struct packed {
    logic [3:0]         valid;  // accept, lossy, overrun, spilled
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   bytes;
  } evt_t;

  // DUT PORTS
  // Tests write cfg, scfg and force_reset between clock edges. The DUT copies
  // are driven at the falling edge, together with every other input.
  gtm_adm_cfg_t                           cfg;
  gtm_spill_cfg_t                         scfg;
  gtm_adm_cfg_t                           cfg_dut;
  gtm_spill_cfg_t                         scfg_dut;
  logic                                   rst_n;
  bit                                     force_reset = 1'b0;
  logic                                   in_valid;
  gtm_beat_t                              in_beat;
  logic                                   pool_valid;
  gtm_beat_t                              pool_beat;
  logic signed [AVAIL_W-1:0]              pool_avail;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] pool_class_cells;
  logic                                   spill_valid;
  gtm_beat_t                              spill_beat;
  logic                                   spill_room;
  gtm_charge_ret_t                        spill_ret;
  logic [NUM_CLASSES-1:0]                 spill_mode;
  logic [NUM_CLASSES-1:0]                 spill_epoch;
  logic [NUM_CLASSES-1:0]                 spill_caught;
  logic [NUM_CLASSES-1:0]                 pool_epoch;
  gtm_frame_evt_t                         deq;
  logic [NUM_CLASSES-1:0]                 xoff;
  logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] use_cnt;
  logic [BYTE_CNT_W-1:0]                  total;
  logic [BYTE_CNT_W-1:0]                  headroom;
  gtm_adm_evt_t                           evt;

  gtm_adm #(
    .DEEP (DEEP)
  ) u_dut (
    .i_clk              (i_clk),
    .i_rst_n            (rst_n),
    .i_cfg              (cfg_dut),
    .i_spill_cfg        (scfg_dut),
    .i_in_valid         (in_valid),
    .i_in_beat          (in_beat),
    .o_pool_valid       (pool_valid),
    .o_pool_beat        (pool_beat),
    .i_pool_avail       (pool_avail),
    .i_pool_class_cells (pool_class_cells),
    .o_spill_valid      (spill_valid),
    .o_spill_beat       (spill_beat),
    .i_spill_room       (spill_room),
    .i_spill_ret        (spill_ret),
    .o_spill_mode       (spill_mode),
    .o_spill_epoch      (spill_epoch),
    .i_spill_caught     (spill_caught),
    .i_pool_epoch       (pool_epoch),
    .i_deq              (deq),
    .o_xoff             (xoff),
    .o_use              (use_cnt),
    .o_total            (total),
    .o_headroom         (headroom),
    .o_evt              (evt)
  );

  // TEST KNOBS
  int     pool_size = POOL_CELLS - NUM_CLASSES;
  int     ext_resv = 0;                 // cells taken from avail by others
  bit     deq_en[NUM_CLASSES];
  int     deq_pct = 30;
  int     ret_min = 20;
  int     ret_max = 200;
  int     drop_pct = 0;
  int     stage_drain_pct = 100;        // staging beats leaving a cycle, percent
  bit     ret_hold[NUM_CLASSES];        // hold returns of the class
  bit     ret_on_sof[NUM_CLASSES];      // release one held return with the next SOF
  int     ret_release = -1;             // release one held return of this class now
  int     room_force = -1;              // -1: from the staging model
  bit     caught_drv[NUM_CLASSES];      // ring caught up, as the spill unit shows it
  int     join_lag = -1;                // pool epoch follows ours this many cycles late, -1: held
  bit     check_en = 1'b1;
  bit     resv_check = 1'b0;            // free cells less reservations must stay at or above zero
  bit     verbose = 1'b0;
  int     errors = 0;
  longint cycle = 0;
  int     settle = 0;                   // cycles left without XOFF comparison

  // Counts seen by the checker (model side, matched against the DUT every cycle)
  int     n_accept[NUM_CLASSES];
  int     n_lossy[NUM_CLASSES];
  int     n_overrun[NUM_CLASSES];
  int     n_spilled[NUM_CLASSES];
  int     n_frames_sent = 0;
  int     n_spill_exit = 0;
  int     n_exit_blocked = 0;               // exit held by a SOF in the same cycle
  int     n_hand[NUM_CLASSES];
  int     n_raised_spill[NUM_CLASSES];  // entries at the raised level
  int     n_rearm[NUM_CLASSES];         // raised levels cleared after a join
  int     n_xoff_rise[NUM_CLASSES];
  int     n_xoff_fall[NUM_CLASSES];
  longint xoff_rise_cycle[NUM_CLASSES];
  longint xoff_fall_cycle[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] xoff_prev = '0;
  longint last_eof_cycle = 0;
  longint last_deq_cycle = 0;

  // FRAME DRIVER STATE
  frame_t tx_q[$];
  frame_t cur;
  bit     cur_active = 1'b0;
  int     cur_beat = 0;
  int     gap_left = 0;
  int     frame_id = 0;

  // MODEL STATE
  longint use_m[NUM_CLASSES];
  longint total_m;
  longint hist_use[HIST][NUM_CLASSES];
  longint hist_total[HIST];
  bit     xoff_m[NUM_CLASSES];
  bit     over_m[NUM_CLASSES];
  bit     spill_m[NUM_CLASSES];
  bit     raised_m[NUM_CLASSES];        // entry level raised after a hand-over
  bit     ep_m[NUM_CLASSES];
  bit     m_ep;                         // epoch of the open frame
  bit     ep_hist[HIST][NUM_CLASSES];
  bit     pool_ep_hist[HIST][NUM_CLASSES];
  bit     caught_hist[HIST][NUM_CLASSES];
  bit     hand_hist[HIST];
  longint ring_m[NUM_CLASSES];
  bit     m_open;                       // model frame state before this beat
  int     m_cls;
  int     m_target;                     // TO_* of the open frame
  int     m_beats;
  bit     spill_chg_v[2];
  int     spill_chg_c[2];
  longint spill_chg[2];
  bit     ret_v[2];
  int     ret_c[2];
  longint ret_chg[2];
  out_t   pred_out[OUT_LAT];
  evt_t   pred_evt;
  bit     hold_m[NUM_CLASSES];
  int     avail_hist[HIST];
  int     avail_drv[HIST];
  bit     room_hist[HIST];
  bit     full_hist[HIST][NUM_CLASSES];
  bit     over_hist[HIST][NUM_CLASSES];  // at the raised entry level
  bit     low_hist[HIST][NUM_CLASSES];   // below the refill level
  bit     pool_beat_hist[HIST];
  int     reserve_hist[HIST];
  bit     spill_beat_prev;              // a beat went to the staging in the last cycle
  int     spill_beat_prev_cls;

  // Pool, scheduler and staging models
  int     pool_free;
  int     class_cells[NUM_CLASSES];
  bit     pool_open;
  int     pool_written;
  int     pool_q[NUM_CLASSES][$];       // frame lengths, in order
  int     stage_beats;
  int     stage_len;
  int     stage_cls;
  ret_t   ret_q[$];
  ret_t   held_q[NUM_CLASSES][$];
  int     deq_rr = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0t] %s env: %s", $time, DEEP ? "s2l" : "l2s", msg);
  endfunction

  // REFERENCE FORMULAS
  function automatic longint charge_of(int len);
    if (DEEP) return 8 + ((len + 7) / 8) * 8;
    return (len + 63) / 64;
  endfunction

  function automatic longint headroom_of();
    longint h;
    if (!DEEP) return longint'(cfg.headroom);
    h = longint'(cfg.span_km) * 122500 + 2 * 9216 + longint'(cfg.hdrm_extra);
    if (h > 64'hFFFF_FFFF) h = 64'hFFFF_FFFF;
    return h;
  endfunction

  function automatic longint shared_of();
    longint s;
    s = longint'(cfg.pool_limit) - headroom_of();
    return (s < 0) ? 0 : s;
  endfunction

  function automatic longint thr_of(longint free_space, int code);
    if (code > 9) code = 9;
    if (code < 6) return free_space / (longint'(1) << (6 - code));
    return free_space * (longint'(1) << (code - 6));
  endfunction

  // Over-threshold and XOFF from the count snapshot of o_use three cycles back
  function automatic void eval_model(longint now);
    longint snap[NUM_CLASSES];
    longint snap_total;
    longint s;
    longint s_xon;
    longint free_space;
    longint thr;
    longint thr_xon;
    bit     full;
    bit     below;
    int     idx;
    idx = int'((now - USE_LAT - XOFF_LAT) % HIST);
    for (int c = 0; c < NUM_CLASSES; c++) snap[c] = hist_use[idx][c];
    snap_total = hist_total[idx];
    s = shared_of();
    s_xon = s - longint'(cfg.xon_delta);
    if (s_xon < 0) s_xon = 0;
    free_space = s - snap_total;
    if (free_space < 0) free_space = 0;
    full = (snap_total >= s);
    below = (snap_total < s_xon);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      thr = thr_of(free_space, int'(cfg.alpha[c]));
      thr_xon = thr - longint'(cfg.xon_delta);
      if (thr_xon < 0) thr_xon = 0;
      over_m[c] = (snap[c] >= thr);
      hold_m[c] = cfg.lossless[c] && !over_m[c] && !full && !((snap[c] < thr_xon) && below);
      if (!cfg.lossless[c]) xoff_m[c] = 1'b0;
      else if (over_m[c] || full) xoff_m[c] = 1'b1;
      else if ((snap[c] < thr_xon) && below) xoff_m[c] = 1'b0;
    end
  endfunction

  // RESET OF THE MODELS
  task automatic model_reset();
    total_m = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      use_m[c] = 0;
      xoff_m[c] = 1'b0;
      spill_m[c] = 1'b0;
      raised_m[c] = 1'b0;
      ep_m[c] = 1'b0;
      ring_m[c] = 0;
      class_cells[c] = 0;
      pool_q[c].delete();
      held_q[c].delete();
    end
    for (int i = 0; i < HIST; i++) begin
      hist_total[i] = 0;
      pool_beat_hist[i] = 1'b0;
      hand_hist[i] = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        hist_use[i][c] = 0;
        ep_hist[i][c] = 1'b0;
        pool_ep_hist[i][c] = 1'b0;
      end
    end
    for (int i = 0; i < 2; i++) begin
      spill_chg_v[i] = 1'b0;
      ret_v[i] = 1'b0;
    end
    pred_evt = '0;
    for (int i = 0; i < OUT_LAT; i++) pred_out[i] = '0;
    m_open = 1'b0;
    spill_beat_prev = 1'b0;
    m_target = TO_NONE;
    m_beats = 0;
    pool_free = pool_size;
    pool_open = 1'b0;
    pool_written = 0;
    stage_beats = 0;
    stage_len = 0;
    ret_q.delete();
    cur_active = 1'b0;
    gap_left = 0;
  endtask

  initial begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deq_en[c] = 1'b1;
      ret_hold[c] = 1'b0;
      ret_on_sof[c] = 1'b0;
      n_accept[c] = 0;
      n_lossy[c] = 0;
      n_overrun[c] = 0;
      n_spilled[c] = 0;
      n_xoff_rise[c] = 0;
      n_xoff_fall[c] = 0;
      n_hand[c] = 0;
      n_raised_spill[c] = 0;
      n_rearm[c] = 0;
      caught_drv[c] = 1'b0;
    end
    for (int i = 0; i < HIST; i++) begin
      avail_hist[i] = 0;
      avail_drv[i] = 0;
      room_hist[i] = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        full_hist[i][c] = 1'b0;
        over_hist[i][c] = 1'b0;
        low_hist[i][c] = 1'b0;
      end
    end
    cfg = '0;
    scfg = '0;
    cfg_dut = '0;
    scfg_dut = '0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    pool_avail = '0;
    pool_class_cells = '0;
    spill_room = 1'b0;
    spill_ret = '0;
    deq = '0;
    model_reset();
  end

  // TEST STEPS
  task automatic send(int cls, int len, bit err = 1'b0, int gap = 0);
    frame_t f;
    f.cls = cls;
    f.len = len;
    f.err = err;
    f.gap = gap;
    tx_q.push_back(f);
  endtask

  // A frame counting down its gap has left tx_q but not yet started
  function automatic bit idle();
    return (tx_q.size() == 0) && !cur_active && (gap_left == 0);
  endfunction

  function automatic int queued_frames(int cls);
    return pool_q[cls].size();
  endfunction

  function automatic int pending_returns();
    int n;
    n = ret_q.size();
    for (int c = 0; c < NUM_CLASSES; c++) n += held_q[c].size();
    return n;
  endfunction

  // Configuration changes give the pipelines time to settle before XOFF is compared
  task automatic cfg_changed(int cycles = 16);
    settle = cycles;
  endtask

  // ONE CYCLE OF STIMULUS, MODEL AND CHECKS
  // Runs at the falling edge: DUT outputs of the coming cycle are stable, and
  // the inputs driven here are sampled at the next rising edge.
  always @(negedge i_clk) begin
    cycle++;
    rst_n <= i_rst_n && !force_reset;
    cfg_dut <= cfg;
    scfg_dut <= scfg;
    if (!(i_rst_n && !force_reset)) begin
      xoff_prev = '0;
      model_reset();
      in_valid <= 1'b0;
      in_beat <= '0;
      deq <= '0;
      spill_ret <= '0;
      pool_avail <= AVAIL_W'(pool_size - ext_resv);
      avail_hist[cycle % HIST] = pool_size - ext_resv;
      avail_drv[cycle % HIST] = pool_size - ext_resv;
      pool_class_cells <= '0;
      pool_epoch <= '0;
      spill_room <= (room_force < 0) ? 1'b1 : room_force[0];
      room_hist[cycle % HIST] = (room_force < 0) ? 1'b1 : room_force[0];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        full_hist[cycle % HIST][c] = 1'b0;
        over_hist[cycle % HIST][c] = 1'b0;
        low_hist[cycle % HIST][c] = (0 < int'(scfg.refill_cells[c]));
      end
      reserve_hist[cycle % HIST] = int'(scfg.reserve_cells);
      pool_beat_hist[cycle % HIST] = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int i = 0; i < HIST; i++) hist_use[i][c] = 0;
      end
    end else begin
      step();
    end
  end

  task automatic step();
    gtm_beat_t      beat;
    logic           beat_valid;
    gtm_frame_evt_t dequeue;
    gtm_charge_ret_t ret;
    out_t           out_expected;
    evt_t           evt_expected;
    int             idx;
    bit             sof_cls_hit[NUM_CLASSES];

    idx = int'(cycle % HIST);

    // OUTPUT CHECKS FOR THIS CYCLE
    out_expected = pred_out[OUT_LAT-1];
    if (check_en) begin
      if (pool_valid !== out_expected.pool || spill_valid !== out_expected.spill) begin
        fail($sformatf("target pool %0b spill %0b, expected %0b %0b", pool_valid, spill_valid,
                       out_expected.pool, out_expected.spill));
      end else if (out_expected.pool && pool_beat !== out_expected.beat) begin
        fail("pool beat differs from the input beat");
      end else if (out_expected.spill && spill_beat !== out_expected.beat) begin
        fail("staging beat differs from the input beat");
      end
      evt_expected = pred_evt;
      if ({evt.accept.valid, evt.lossy_drop.valid, evt.overrun_drop.valid, evt.spilled.valid}
          !== evt_expected.valid) begin
        fail($sformatf("events %b, expected %b", {evt.accept.valid, evt.lossy_drop.valid,
                       evt.overrun_drop.valid, evt.spilled.valid}, evt_expected.valid));
      end
      if (evt_expected.valid[3]
          && (evt.accept.cls !== evt_expected.cls || evt.accept.bytes !== evt_expected.bytes))
        fail("accept event class or bytes");
      if (evt_expected.valid[2]
          && (evt.lossy_drop.cls !== evt_expected.cls || evt.lossy_drop.bytes !== evt_expected.bytes))
        fail("lossy drop event class or bytes");
      if (evt_expected.valid[1]
          && (evt.overrun_drop.cls !== evt_expected.cls || evt.overrun_drop.bytes !== evt_expected.bytes))
        fail("overrun event class or bytes");
      if (evt_expected.valid[0]
          && (evt.spilled.cls !== evt_expected.cls || evt.spilled.bytes !== evt_expected.bytes))
        fail("spilled event class or bytes");
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (longint'(use_cnt[c]) != hist_use[int'((cycle - USE_LAT) % HIST)][c])
          fail($sformatf("use[%0d] %0d, expected %0d", c, use_cnt[c],
                         hist_use[int'((cycle - USE_LAT) % HIST)][c]));
      end
      if (longint'(total) != hist_total[int'((cycle - USE_LAT) % HIST)])
        fail($sformatf("total %0d, expected %0d", total,
                       hist_total[int'((cycle - USE_LAT) % HIST)]));
      if (DEEP && spill_mode !== {spill_m[7], spill_m[6], spill_m[5], spill_m[4], spill_m[3],
                                  spill_m[2], spill_m[1], spill_m[0]})
        fail($sformatf("spill mode %b differs from the model %b%b%b%b%b%b%b%b ring %0d", spill_mode,
                       spill_m[7], spill_m[6], spill_m[5], spill_m[4], spill_m[3], spill_m[2],
                       spill_m[1], spill_m[0], ring_m[2]));
      if (!DEEP && (spill_mode !== '0 || spill_valid !== 1'b0 || spill_epoch !== '0))
        fail("spill path active in the shallow unit");
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (DEEP && spill_epoch[c] !== ep_hist[int'((cycle - 1) % HIST)][c])
          fail($sformatf("epoch of class %0d is %0b, expected %0b", c, spill_epoch[c],
                         ep_hist[int'((cycle - 1) % HIST)][c]));
      end
    end

    // XOFF edges at the port
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (xoff[c] && !xoff_prev[c]) begin
        n_xoff_rise[c]++;
        xoff_rise_cycle[c] = cycle;
        if (verbose) $display("[%0d] xoff[%0d] rises, use %0d total %0d", cycle, c, use_cnt[c], total);
      end
      if (!xoff[c] && xoff_prev[c]) begin
        n_xoff_fall[c]++;
        xoff_fall_cycle[c] = cycle;
        if (verbose) $display("[%0d] xoff[%0d] falls, use %0d total %0d", cycle, c, use_cnt[c], total);
      end
    end
    xoff_prev = xoff;

    // XOFF model for this cycle
    eval_model(cycle);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (settle > 0) begin
        // While the limits settle only a class in its hold band may differ
        if (settle == 1 && xoff[c] !== xoff_m[c]) begin
          if (!hold_m[c]) begin
            fail($sformatf("xoff[%0d] %0b after settling, expected %0b", c, xoff[c], xoff_m[c]));
          end else begin
            xoff_m[c] = xoff[c];
          end
        end
      end else if (check_en && xoff[c] !== xoff_m[c]) begin
        fail($sformatf("xoff[%0d] %0b, expected %0b (use %0d total %0d)", c, xoff[c], xoff_m[c],
                       hist_use[int'((cycle - USE_LAT - XOFF_LAT) % HIST)][c],
                       hist_total[int'((cycle - USE_LAT - XOFF_LAT) % HIST)]));
      end
    end
    if (settle > 0) settle--;
    if (settle == 0 && check_en && longint'(headroom) != headroom_of())
      fail($sformatf("headroom %0d, expected %0d", headroom, headroom_of()));

    // Shift the prediction lines
    for (int i = OUT_LAT - 1; i > 0; i--) pred_out[i] = pred_out[i-1];
    pred_out[0] = '0;
    pred_evt = '0;

    // POOL MODEL: writes seen on the pool port
    if (pool_valid) begin
      if (pool_beat.sof) begin
        pool_open = 1'b1;
        pool_written = 0;
      end
      pool_written++;
      pool_free--;
      class_cells[pool_beat.cls]++;
      if (pool_free < 0) fail("pool overcommitted by admitted frames");
      if (pool_beat.eof) begin
        pool_open = 1'b0;
        if (pool_beat.err) begin
          pool_free += pool_written;
          class_cells[pool_beat.cls] -= pool_written;
        end else begin
          pool_q[pool_beat.cls].push_back((pool_written - 1) * 64 + int'(pool_beat.nbytes) + 1);
        end
      end
    end

    // STAGING MODEL
    if (spill_valid) begin
      stage_beats++;
      if (stage_beats > STAGE_BEATS) fail("staging overrun");
      if (spill_beat.sof) stage_len = 0;
      stage_len += int'(spill_beat.nbytes) + 1;
      if (spill_beat.eof && !spill_beat.err) begin
        ret_t entry;
        entry.due = cycle + ret_min + longint'($urandom_range(ret_max - ret_min));
        entry.cls = int'(spill_beat.cls);
        entry.charge = charge_of(stage_len);
        entry.drop = ($urandom_range(99) < drop_pct);
        entry.len = stage_len;
        if (ret_hold[entry.cls]) held_q[entry.cls].push_back(entry);
        else ret_q.push_back(entry);
      end
    end
    if (stage_beats > 0 && ($urandom_range(99) < stage_drain_pct)) stage_beats--;

    // DRIVE: frame beat
    beat = '0;
    beat_valid = 1'b0;
    if (!cur_active && gap_left == 0 && tx_q.size() != 0) begin
      cur = tx_q.pop_front();
      gap_left = cur.gap;
      cur_active = (gap_left == 0);
      cur_beat = 0;
      frame_id++;
    end else if (!cur_active && gap_left > 0) begin
      gap_left--;
      cur_active = (gap_left == 0);
    end
    if (cur_active) begin
      int nbeats;
      nbeats = (cur.len + 63) / 64;
      beat_valid = 1'b1;
      beat.sof = (cur_beat == 0);
      beat.eof = (cur_beat == nbeats - 1);
      beat.cls = CLASS_W'(cur.cls);
      beat.nbytes = beat.eof ? NBYTES_W'((cur.len - 1) % 64) : NBYTES_W'(63);
      beat.err = beat.eof && cur.err;
      beat.epoch = 1'b0;
      beat.data = {$urandom(), $urandom(), $urandom(), $urandom(), 384'(frame_id), 32'(cur_beat)};
      cur_beat++;
      if (beat.eof) begin
        cur_active = 1'b0;
        n_frames_sent++;
        last_eof_cycle = cycle;
      end
    end

    // DRIVE: scheduler credit
    dequeue = '0;
    if ($urandom_range(99) < deq_pct) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        int c;
        c = (deq_rr + k) % NUM_CLASSES;
        if (!dequeue.valid && deq_en[c] && pool_q[c].size() != 0) begin
          int len;
          bit refilled;
          len = pool_q[c].pop_front();
          refilled = (len >= REFILL_FLAG);
          len = len % REFILL_FLAG;
          dequeue.valid = 1'b1;
          dequeue.cls = CLASS_W'(c);
          dequeue.bytes = LEN_W'(len);
          if (!refilled) pool_free += (len + 63) / 64;
          class_cells[c] -= (len + 63) / 64;
          deq_rr = c + 1;
          last_deq_cycle = cycle;
        end
      end
    end

    // DRIVE: spill returns
    ret = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      sof_cls_hit[c] = beat_valid && beat.sof && (int'(beat.cls) == c);
    end
    if (ret_release >= 0 && held_q[ret_release].size() != 0) begin
      ret_t entry;
      entry = held_q[ret_release].pop_front();
      ret.valid = 1'b1;
      ret.cls = CLASS_W'(entry.cls);
      ret.charge = BYTE_CNT_W'(entry.charge);
      ret.drop = entry.drop;
      if (!entry.drop) append_refill(entry.cls, entry.len);
    end
    ret_release = -1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!ret.valid && ret_on_sof[c] && sof_cls_hit[c] && held_q[c].size() != 0) begin
        ret_t entry;
        entry = held_q[c].pop_front();
        ret.valid = 1'b1;
        ret.cls = CLASS_W'(entry.cls);
        ret.charge = BYTE_CNT_W'(entry.charge);
        ret.drop = entry.drop;
        ret_on_sof[c] = 1'b0;
        if (!entry.drop) append_refill(c, entry.len);
      end
    end
    if (!ret.valid && ret_q.size() != 0 && ret_q[0].due <= cycle) begin
      ret_t entry;
      entry = ret_q.pop_front();
      ret.valid = 1'b1;
      ret.cls = CLASS_W'(entry.cls);
      ret.charge = BYTE_CNT_W'(entry.charge);
      ret.drop = entry.drop;
      if (!entry.drop) append_refill(entry.cls, entry.len);
    end

    // DRIVE: pool and staging state (avail shows events two cycles old)
    in_valid <= beat_valid;
    in_beat <= beat;
    deq <= dequeue;
    spill_ret <= DEEP ? ret : '0;
    begin
      int avail;
      avail = pool_free - ext_resv - (pool_open ? (MAX_FRAME_CELLS - pool_written) : 0);
      if (resv_check && avail < 0) fail($sformatf("pool free cells below reservations by %0d", -avail));
      if (avail > 8191) avail = 8191;
      if (avail < -8192) avail = -8192;
      avail_hist[idx] = avail;
    end
    avail_drv[idx] = avail_hist[int'((cycle - AVAIL_LAT) % HIST)];
    pool_avail <= AVAIL_W'(avail_drv[idx]);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pool_class_cells[c] <= CELL_CNT_W'(class_cells[c]);
      full_hist[idx][c] = (class_cells[c] >= int'(scfg.spill_cells[c]));
      over_hist[idx][c] = (class_cells[c] >= int'(scfg.spill_cells[c]) + HANDOVER_CELLS);
      low_hist[idx][c] = (class_cells[c] < int'(scfg.refill_cells[c]));
    end
    reserve_hist[idx] = int'(scfg.reserve_cells);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      bit pool_epoch_now;
      // The pool epoch only ever moves to ours, join_lag cycles after the
      // hand-over, so a change of join_lag never undoes a join
      pool_epoch_now = pool_ep_hist[int'((cycle - 1) % HIST)][c];
      if (join_lag >= 0 && pool_epoch_now != ep_m[c]
          && ep_hist[int'((cycle - join_lag) % HIST)][c] == ep_m[c])
        pool_epoch_now = ep_m[c];
      pool_ep_hist[idx][c] = pool_epoch_now;
      caught_hist[idx][c] = caught_drv[c];
      spill_caught[c] <= caught_drv[c];
      pool_epoch[c] <= pool_epoch_now;
    end
    begin
      bit room_now;
      room_now = (room_force < 0) ? ((STAGE_BEATS - stage_beats) >= MAX_FRAME_CELLS + 4)
                            : room_force[0];
      spill_room <= room_now;
      room_hist[idx] = room_now;
    end

    // MODEL: admission of the beat driven now
    begin
      int  target;
      bit  to_spill;
      bit  room;
      bit  pool_room;
      bit  pool_low;
      bit  set_fires;
      bit  hand_ok;
      bit  hand_now;
      bit  live;
      int  avail_effective;
      int  recent;
      int  c;
      // ring charge as the steering stage sees it in this cycle
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (spill_chg_v[1] && spill_chg_c[1] == k) ring_m[k] += spill_chg[1];
        if (ret_v[1] && ret_c[1] == k) ring_m[k] -= ret_chg[1];
        if (ring_m[k] < 0) fail("model ring charge below zero");
      end
      recent = 0;
      for (int k = 2; k <= 5; k++) begin
        recent += int'(pool_beat_hist[int'((cycle - k) % HIST)]);
        recent += int'(hand_hist[int'((cycle - k) % HIST)]);
      end
      // avail driven in cycle t-2 is the value registered at the pool port then
      avail_effective = avail_drv[int'((cycle - 2) % HIST)] - recent - 1;
      pool_room = (avail_effective >= MAX_FRAME_CELLS);
      pool_low = (avail_effective < MAX_FRAME_CELLS)
                 || (avail_effective < reserve_hist[int'((cycle - 1) % HIST)]);
      // a class spilling or not yet joined keeps the reserve for the spill unit
      live = 1'b0;
      for (int k = 0; k < NUM_CLASSES; k++)
        live |= spill_m[k] || (ep_m[k] != pool_ep_hist[int'((cycle - 1) % HIST)][k]);
      if (DEEP && live && pool_low) pool_room = 1'b0;
      target = TO_NONE;
      c = int'(beat.cls);
      hand_now = 1'b0;
      if (beat_valid && beat.sof) begin
        set_fires = scfg.enable && ((raised_m[c] ? over_hist[int'((cycle - 1) % HIST)][c]
                                                 : full_hist[int'((cycle - 1) % HIST)][c]) || pool_low);
        hand_ok = spill_m[c] && caught_hist[int'((cycle - 1) % HIST)][c] && !set_fires
                  && !pool_low && (avail_effective >= MAX_FRAME_CELLS + 1)
                  && (avail_effective >= reserve_hist[int'((cycle - 1) % HIST)] + HANDOVER_CELLS + 1);
        // one hand-over at a time: every class joined
        for (int k = 0; k < NUM_CLASSES; k++)
          if (pool_ep_hist[int'((cycle - 1) % HIST)][k] != ep_m[k]) hand_ok = 1'b0;
        to_spill = DEEP && ((spill_m[c] && !hand_ok) || set_fires);
        room = to_spill ? room_hist[int'((cycle - 1) % HIST)] : pool_room;
        if (!cfg.lossless[c] && (over_m[c] || !room)) target = TO_LOSSY;
        else if (cfg.lossless[c] && !room) target = TO_OVERRUN;
        else if (to_spill) target = TO_SPILL;
        else target = TO_POOL;
        hand_now = DEEP && hand_ok && (target == TO_POOL);
      end else if (beat_valid && m_open) begin
        target = m_target;
        c = m_cls;
      end
      // spill bits
      for (int k = 0; k < NUM_CLASSES; k++) begin
        bit open_k;
        bit pend_k;
        bit sof_k;
        open_k = m_open && (m_target == TO_SPILL) && (m_cls == k);
        pend_k = spill_beat_prev && (spill_beat_prev_cls == k);
        sof_k = beat_valid && beat.sof && (target == TO_SPILL) && (int'(beat.cls) == k);
        // raised level, from the state before this cycle's updates
        if (DEEP) begin
          if (hand_now && int'(beat.cls) == k) begin
            raised_m[k] = 1'b1;
          end else if (raised_m[k] && sof_k && !spill_m[k]) begin
            raised_m[k] = 1'b0;
            n_raised_spill[k]++;
          end else if (raised_m[k] && low_hist[int'((cycle - 1) % HIST)][k]
                       && pool_ep_hist[int'((cycle - 1) % HIST)][k] == ep_m[k]) begin
            raised_m[k] = 1'b0;
            n_rearm[k]++;
          end
        end
        if (DEEP) begin
          if (sof_k && spill_m[k] && ring_m[k] == 0 && !open_k && !pend_k) n_exit_blocked++;
          if (sof_k) begin
            spill_m[k] = 1'b1;
          end else if (hand_now && int'(beat.cls) == k) begin
            spill_m[k] = 1'b0;
            ep_m[k] = !ep_m[k];
            n_hand[k]++;
          end else if (spill_m[k] && ring_m[k] == 0 && !open_k && !pend_k) begin
            spill_m[k] = 1'b0;
            n_spill_exit++;
          end
        end
      end
      // delay lines of ring events
      spill_chg_v[1] = spill_chg_v[0];
      spill_chg_c[1] = spill_chg_c[0];
      spill_chg[1] = spill_chg[0];
      ret_v[1] = ret_v[0];
      ret_c[1] = ret_c[0];
      ret_chg[1] = ret_chg[0];
      spill_chg_v[0] = 1'b0;
      ret_v[0] = ret.valid;
      ret_c[0] = int'(ret.cls);
      ret_chg[0] = longint'(ret.charge);
      // frame state and output prediction
      pool_beat_hist[idx] = (target == TO_POOL);
      hand_hist[idx] = hand_now;
      for (int k = 0; k < NUM_CLASSES; k++) ep_hist[idx][k] = ep_m[k];
      spill_beat_prev = beat_valid && (target == TO_SPILL);
      spill_beat_prev_cls = c;
      if (beat_valid && target != TO_NONE) begin
        int beats_before;
        beats_before = beat.sof ? 0 : m_beats;
        if (beat.sof) m_ep = DEEP && ep_m[c];
        if (target == TO_POOL || target == TO_SPILL) begin
          pred_out[0].pool = (target == TO_POOL);
          pred_out[0].spill = (target == TO_SPILL);
          pred_out[0].beat = beat;
          pred_out[0].beat.epoch = m_ep;
        end
        m_open = !beat.eof;
        m_beats = beats_before + 1;
        if (beat.sof) begin
          m_cls = c;
          m_target = target;
        end
        if (beat.eof) begin
          int len;
          len = beats_before * 64 + int'(beat.nbytes) + 1;
          pred_evt.cls = CLASS_W'(c);
          pred_evt.bytes = LEN_W'(len);
          if ((target == TO_POOL || target == TO_SPILL) && !beat.err) begin
            pred_evt.valid[3] = 1'b1;
            n_accept[c]++;
            use_m[c] += charge_of(len);
            total_m += charge_of(len);
            if (target == TO_SPILL) begin
              pred_evt.valid[0] = 1'b1;
              n_spilled[c]++;
              spill_chg_v[0] = 1'b1;
              spill_chg_c[0] = c;
              spill_chg[0] = charge_of(len);
            end
          end
          if (target == TO_LOSSY) begin
            pred_evt.valid[2] = 1'b1;
            n_lossy[c]++;
          end
          if (target == TO_OVERRUN) begin
            pred_evt.valid[1] = 1'b1;
            n_overrun[c]++;
          end
        end
      end
    end

    // MODEL: credits of this cycle
    if (dequeue.valid) begin
      use_m[dequeue.cls] -= charge_of(int'(dequeue.bytes));
      total_m -= charge_of(int'(dequeue.bytes));
    end
    if (ret.valid && ret.drop) begin
      use_m[ret.cls] -= longint'(ret.charge);
      total_m -= longint'(ret.charge);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (use_m[c] < 0) fail("model use below zero");
      hist_use[idx][c] = use_m[c];
    end
    hist_total[idx] = total_m;
  endtask

  // A frame returned without drop is appended to the pool by the unpacker. Its
  // cells come from the refill reservation, which this pool model leaves out of
  // the free count, so only the admission writes are checked against the pool.
  function automatic void append_refill(int cls, int len);
    pool_q[cls].push_back(len + REFILL_FLAG);
    class_cells[cls] += (len + 63) / 64;
  endfunction

  task automatic tick();
    @(posedge i_clk);
    #1;
  endtask

  `include "tb_adm_tests.svh"
  `include "tb_adm_tests_edges.svh"

endmodule
