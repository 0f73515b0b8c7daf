// Admission, accounting, thresholds and XOFF for one direction.
module gtm_adm
  import gtm_pkg::*;
#(
    parameter bit DEEP = 1'b0  // 0: local to span (cells), 1: span to local (bytes, spill)
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input gtm_adm_cfg_t   i_cfg,
    // The spill settings are shared with the spill unit, which reads the rest
    /* verilator lint_off UNUSEDSIGNAL */
    input gtm_spill_cfg_t i_spill_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // FRAMES FROM PFC RECEIVE
    input logic      i_in_valid,
    input gtm_beat_t i_in_beat,

    // TO THE CELL POOL, WRITER 0 (never waits)
    output logic                                          o_pool_valid,
    output gtm_beat_t                                     o_pool_beat,
    input  logic signed [    AVAIL_W-1:0]                 i_pool_avail,
    input  logic        [NUM_CLASSES-1:0][CELL_CNT_W-1:0] i_pool_class_cells,

    // TO THE SPILL STAGING (DEEP only, never waits)
    output logic                              o_spill_valid,
    output gtm_beat_t                         o_spill_beat,
    input  logic                              i_spill_room,
    input  gtm_charge_ret_t                   i_spill_ret,
    output logic            [NUM_CLASSES-1:0] o_spill_mode,

    // SPILL EXIT BY HAND-OVER (DEEP only)
    output logic [NUM_CLASSES-1:0] o_spill_epoch,
    input  logic [NUM_CLASSES-1:0] i_spill_caught,
    input  logic [NUM_CLASSES-1:0] i_pool_epoch,

    // CREDIT FROM THE SCHEDULER
    input gtm_frame_evt_t i_deq,

    // FLOW CONTROL AND STATUS
    output logic         [NUM_CLASSES-1:0]                 o_xoff,
    output logic         [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] o_use,
    output logic         [ BYTE_CNT_W-1:0]                 o_total,
    output logic         [ BYTE_CNT_W-1:0]                 o_headroom,
    output gtm_adm_evt_t                                   o_evt
);

  localparam int CHARGE_W = LEN_W + 1;
  localparam int BEAT_CNT_W = LEN_W - NBYTES_W;
  // Writes not yet in i_pool_avail
  localparam int AVAIL_WIN = AVAIL_LAT + 2;
  localparam int WIN_CNT_W = $clog2(2 * AVAIL_WIN + 1);
  localparam int ROOM_W = AVAIL_W + 1;
  // Entry level added after a hand-over, the most cells a near ring (64
  // blocks of at most 8 cells each) can still add to pool B
  localparam int HANDOVER_CELLS = 512;
  localparam int LEVEL_W = CELL_CNT_W + 1;

  typedef enum logic [2:0] {
    TGT_NONE    = 3'd0,
    TGT_POOL    = 3'd1,
    TGT_SPILL   = 3'd2,
    TGT_LOSSY   = 3'd3,
    TGT_OVERRUN = 3'd4
  } target_e;

  // SAMPLED POOL AND STAGING STATE
  logic signed [    AVAIL_W-1:0] avail_r;
  logic        [  AVAIL_WIN-1:0] pool_hist_r;  // pool beats steered 1 to AVAIL_WIN cycles ago
  logic        [  AVAIL_WIN-1:0] hand_hist_r;  // hand-overs in the same cycles
  logic        [  WIN_CNT_W-1:0] pool_recent;
  logic signed [     ROOM_W-1:0] avail_eff;
  logic                          pool_room_r;
  logic                          hand_room_r;
  logic                          rise_room_r;  // room for a hand-over's rise above the reserve
  logic        [NUM_CLASSES-1:0] caught_r;
  logic        [NUM_CLASSES-1:0] pool_epoch_r;
  logic                          pool_low_r;
  logic                          spill_room_r;
  logic        [NUM_CLASSES-1:0] class_full_r;
  logic        [NUM_CLASSES-1:0] class_over_r;  // at the raised entry level
  logic        [NUM_CLASSES-1:0] class_low_r;  // below the refill level

  // These samples run in reset too, so they are valid when reset ends
  always_ff @(posedge i_clk) begin
    avail_r      <= i_pool_avail;
    spill_room_r <= i_spill_room;
    caught_r     <= i_spill_caught;
    pool_epoch_r <= i_pool_epoch;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_full_r[c] <= (i_pool_class_cells[c] >= i_spill_cfg.spill_cells[c]);
      class_over_r[c] <= (LEVEL_W'(i_pool_class_cells[c])
                          >= LEVEL_W'(i_spill_cfg.spill_cells[c]) + LEVEL_W'(HANDOVER_CELLS));
      class_low_r[c] <= (i_pool_class_cells[c] < i_spill_cfg.refill_cells[c]);
    end
  end

  // Every beat steered to the pool in the window counts against the sampled
  // avail, and one more is assumed for the beat now being steered. A
  // hand-over counts once more for the cell its join will take.
  always_comb begin
    pool_recent = '0;
    for (int i = 0; i < AVAIL_WIN; i++) begin
      pool_recent = pool_recent + WIN_CNT_W'(pool_hist_r[i]) + WIN_CNT_W'(hand_hist_r[i]);
    end
    avail_eff = ROOM_W'(avail_r) - ROOM_W'(pool_recent) - ROOM_W'(1);
  end

  always_ff @(posedge i_clk) begin
    pool_room_r <= (avail_eff >= ROOM_W'(MAX_FRAME_CELLS));
    hand_room_r <= (avail_eff >= ROOM_W'(MAX_FRAME_CELLS + 1));
    rise_room_r <= (avail_eff >= $signed(
        ROOM_W'(i_spill_cfg.reserve_cells) + ROOM_W'(HANDOVER_CELLS + 1)
    ));
    pool_low_r <= (avail_eff < ROOM_W'(MAX_FRAME_CELLS)) || (avail_eff < $signed(
        ROOM_W'(i_spill_cfg.reserve_cells)
    ));
  end

  // STEERING STAGE
  logic      [NUM_CLASSES-1:0] over;
  logic      [NUM_CLASSES-1:0] spill_r;
  logic      [NUM_CLASSES-1:0] spill_nxt;
  logic      [NUM_CLASSES-1:0] ring_zero;
  logic      [NUM_CLASSES-1:0] spill_open;
  logic      [NUM_CLASSES-1:0] spill_pend;
  logic      [NUM_CLASSES-1:0] spill_sof;
  logic      [NUM_CLASSES-1:0] spill_set;
  logic      [NUM_CLASSES-1:0] spill_clear;
  logic      [NUM_CLASSES-1:0] epoch_r;
  logic      [NUM_CLASSES-1:0] epoch_nxt;
  logic      [NUM_CLASSES-1:0] hand;
  logic      [NUM_CLASSES-1:0] raised_r;  // entry level raised after a hand-over
  logic      [NUM_CLASSES-1:0] raised_nxt;
  logic      [NUM_CLASSES-1:0] rearm;
  logic      [NUM_CLASSES-1:0] class_entry;
  logic                        hand_ok;
  logic                        set_fires;
  logic                        spill_live;
  logic                        pool_short;
  logic                        frame_epoch_r;
  logic                        in_epoch;

  logic                        s1_pool_r;
  logic                        s1_spill_r;
  gtm_beat_t                   s1_beat_r;
  logic                        s2_pool_r;
  logic                        s2_spill_r;
  gtm_beat_t                   s2_beat_r;

  logic                        frame_open_r;
  logic      [    CLASS_W-1:0] frame_class_r;
  target_e                     frame_target_r;
  logic      [ BEAT_CNT_W-1:0] frame_beats_r;
  logic                        in_sof;
  logic                        in_eof;
  logic      [    CLASS_W-1:0] in_class;
  logic                        to_spill;
  logic                        room;
  target_e                     sof_target;
  target_e                     target;
  logic      [ BEAT_CNT_W-1:0] beats_before;
  logic      [      LEN_W-1:0] frame_bytes;
  logic      [   CHARGE_W-1:0] frame_charge;
  logic      [   NBYTES_W+1:0] tail_bytes;  // last beat rounded up to 8 bytes

  assign in_sof   = i_in_valid && i_in_beat.sof;
  assign in_class = i_in_beat.cls;
  assign in_eof   = i_in_valid && i_in_beat.eof && (in_sof || frame_open_r);

  // Path and drop decision at SOF
  // A hand-over needs every earlier hand-over joined (pool epochs equal to
  // ours), room for the frame and its join cell, and room above the reserve
  // for the older frames it lets into pool B. One hand-over at a time keeps
  // two rises from sharing the same free cells.
  // While a class spills or waits for its join, the spill unit still claims
  // pool B cells, so pool frames keep the reserve even with enable clear.
  always_comb begin
    to_spill   = 1'b0;
    set_fires  = 1'b0;
    hand_ok    = 1'b0;
    spill_live = 1'b0;
    if (DEEP) begin
      spill_live = (spill_r | (epoch_r ^ pool_epoch_r)) != '0;
      set_fires = i_spill_cfg.enable && (class_entry[in_class] || pool_low_r);
      hand_ok    = spill_r[in_class] && caught_r[in_class] && !set_fires && !pool_low_r
                && hand_room_r && rise_room_r && (pool_epoch_r == epoch_r);
      to_spill = (spill_r[in_class] && !hand_ok) || set_fires;
    end
    pool_short = spill_live && pool_low_r;
    room = to_spill ? spill_room_r : (pool_room_r && !pool_short);
    if (!i_cfg.lossless[in_class] && (over[in_class] || !room)) begin
      sof_target = TGT_LOSSY;
    end else if (i_cfg.lossless[in_class] && !room) begin
      sof_target = TGT_OVERRUN;
    end else if (to_spill) begin
      sof_target = TGT_SPILL;
    end else begin
      sof_target = TGT_POOL;
    end
  end

  // Beats with no open frame (after reset in mid-frame) are discarded
  always_comb begin
    if (!i_in_valid) begin
      target = TGT_NONE;
    end else if (i_in_beat.sof) begin
      target = sof_target;
    end else if (frame_open_r) begin
      target = frame_target_r;
    end else begin
      target = TGT_NONE;
    end
  end

  // Frame length and charge at EOF
  always_comb begin
    beats_before = in_sof ? '0 : frame_beats_r;
    tail_bytes   = ((NBYTES_W + 2)'(i_in_beat.nbytes) + (NBYTES_W + 2)'(8)) & ~(NBYTES_W + 2)'(7);
    frame_bytes  = LEN_W'({beats_before, NBYTES_W'(0)}) + LEN_W'(i_in_beat.nbytes) + LEN_W'(1);
    if (DEEP) begin
      frame_charge = CHARGE_W'({beats_before, NBYTES_W'(0)}) + CHARGE_W'(tail_bytes)
                   + CHARGE_W'(RECORD_HDR_BYTES);
    end else begin
      frame_charge = CHARGE_W'(beats_before) + CHARGE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r   <= 1'b0;
      frame_class_r  <= '0;
      frame_target_r <= TGT_NONE;
      frame_beats_r  <= '0;
      frame_epoch_r  <= 1'b0;
    end else if (i_in_valid && (target != TGT_NONE)) begin
      frame_open_r  <= !i_in_beat.eof;
      frame_beats_r <= beats_before + BEAT_CNT_W'(1);
      if (i_in_beat.sof) begin
        frame_class_r  <= in_class;
        frame_target_r <= sof_target;
        frame_epoch_r  <= in_epoch;
      end
    end
  end

  // SPILL BITS
  // The exit test shares this stage with the SOF decision, so a SOF of the
  // class in the same cycle sees the bit still set and keeps it. A beat one
  // stage further on also holds the bit, errored frames included, so the
  // staging sees the bit with every beat of the class.
  logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] ring_r;  // charge sent to the ring, not yet returned
  logic                                   ret_valid_r;
  logic [    CLASS_W-1:0]                 ret_class_r;
  logic [ BYTE_CNT_W-1:0]                 ret_charge_r;
  logic                                   ret_drop_r;
  logic                                   chg_valid_r;
  logic                                   chg_spill_r;
  logic [    CLASS_W-1:0]                 chg_class_r;
  logic [   CHARGE_W-1:0]                 chg_r;
  logic [NUM_CLASSES-1:0]                 ring_under;

  // A class handed over keeps the raised entry level until it has joined and
  // fallen below its refill level, or until it spills again
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_entry[c] = raised_r[c] ? class_over_r[c] : class_full_r[c];
      rearm[c] = class_low_r[c] && (pool_epoch_r[c] == epoch_r[c]);
      raised_nxt[c] = DEEP && (hand[c] || (raised_r[c] && !spill_set[c] && !rearm[c]));
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      ring_zero[c] = (ring_r[c] == '0);
      spill_open[c]  = frame_open_r && (frame_target_r == TGT_SPILL)
                    && (frame_class_r == CLASS_W'(c));
      spill_pend[c] = s1_spill_r && (s1_beat_r.cls == CLASS_W'(c));
      spill_sof[c] = in_sof && (sof_target == TGT_SPILL) && (in_class == CLASS_W'(c));
      spill_set[c] = spill_sof[c] && !spill_r[c];
      spill_clear[c] = spill_r[c] && ring_zero[c] && !spill_open[c] && !spill_pend[c]
                    && !spill_sof[c];
      hand[c] = DEEP && in_sof && hand_ok && (sof_target == TGT_POOL) && (in_class == CLASS_W'(c));
    end
    spill_nxt = DEEP ? (spill_set | (spill_r & ~spill_clear & ~hand)) : '0;
    epoch_nxt = epoch_r ^ hand;
  end

  // A frame carries its class's epoch after any toggle at its own SOF
  assign in_epoch = DEEP && (in_sof ? epoch_nxt[in_class] : frame_epoch_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_r     <= '0;
      epoch_r     <= '0;
      raised_r    <= '0;
      ret_valid_r <= 1'b0;
    end else begin
      spill_r     <= spill_nxt;
      epoch_r     <= epoch_nxt;
      raised_r    <= raised_nxt;
      ret_valid_r <= DEEP && i_spill_ret.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_class_r  <= '0;
      ret_charge_r <= '0;
      ret_drop_r   <= 1'b0;
    end else if (i_spill_ret.valid) begin
      ret_class_r  <= i_spill_ret.cls;
      ret_charge_r <= i_spill_ret.charge;
      ret_drop_r   <= i_spill_ret.drop;
    end
  end

  // Outstanding ring charge per class
  if (DEEP) begin : g_ring
    localparam int RING_W = BYTE_CNT_W + 2;
    logic [NUM_CLASSES-1:0][RING_W-1:0] ring_sum;

    always_comb begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ring_sum[c] = RING_W'(ring_r[c]);
        if (chg_spill_r && (chg_class_r == CLASS_W'(c))) begin
          ring_sum[c] = ring_sum[c] + RING_W'(chg_r);
        end
        if (ret_valid_r && (ret_class_r == CLASS_W'(c))) begin
          ring_sum[c] = ring_sum[c] - RING_W'(ret_charge_r);
        end
        ring_under[c] = ring_sum[c][RING_W-1];
      end
    end

    // Hold at zero on a return above the charge sent, a spill-unit error
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ring_r <= '0;
      end else begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          ring_r[c] <= ring_under[c] ? '0 : ring_sum[c][BYTE_CNT_W-1:0];
        end
      end
    end
  end else begin : g_no_ring
    assign ring_r     = '0;
    assign ring_under = '0;
  end

  // OUTPUT PIPELINE
  logic fwd;

  assign fwd = (target == TGT_POOL) || (target == TGT_SPILL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_pool_r   <= 1'b0;
      s1_spill_r  <= 1'b0;
      s2_pool_r   <= 1'b0;
      s2_spill_r  <= 1'b0;
      pool_hist_r <= '0;
      hand_hist_r <= '0;
    end else begin
      s1_pool_r   <= (target == TGT_POOL);
      s1_spill_r  <= (target == TGT_SPILL);
      s2_pool_r   <= s1_pool_r;
      s2_spill_r  <= s1_spill_r;
      pool_hist_r <= {pool_hist_r[AVAIL_WIN-2:0], target == TGT_POOL};
      hand_hist_r <= {hand_hist_r[AVAIL_WIN-2:0], hand != '0};
    end
  end

  // Beat data moves only with a valid beat
  always_ff @(posedge i_clk) begin
    if (fwd) begin
      s1_beat_r       <= i_in_beat;
      s1_beat_r.epoch <= in_epoch;
    end
    if (s1_pool_r || s1_spill_r) begin
      s2_beat_r <= s1_beat_r;
    end
  end

  assign o_pool_valid  = s2_pool_r;
  assign o_pool_beat   = s2_beat_r;
  assign o_spill_valid = s2_spill_r;
  assign o_spill_beat  = s2_beat_r;
  assign o_spill_mode  = spill_r;
  assign o_spill_epoch = epoch_r;

  // FRAME EVENTS AND CHARGE
  logic               evt_accept_r;
  logic               evt_lossy_r;
  logic               evt_overrun_r;
  logic [CLASS_W-1:0] evt_class_r;
  logic [  LEN_W-1:0] evt_bytes_r;
  logic               charge_ok;

  assign charge_ok = in_eof && fwd && !i_in_beat.err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_accept_r  <= 1'b0;
      evt_lossy_r   <= 1'b0;
      evt_overrun_r <= 1'b0;
      chg_valid_r   <= 1'b0;
      chg_spill_r   <= 1'b0;
    end else begin
      evt_accept_r  <= charge_ok;
      evt_lossy_r   <= in_eof && (target == TGT_LOSSY);
      evt_overrun_r <= in_eof && (target == TGT_OVERRUN);
      chg_valid_r   <= charge_ok;
      chg_spill_r   <= charge_ok && (target == TGT_SPILL);
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_eof) begin
      evt_class_r <= in_sof ? in_class : frame_class_r;
      evt_bytes_r <= frame_bytes;
    end
  end

  // The charge feeds the use adders, so it is reset to keep them known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chg_class_r <= '0;
      chg_r       <= '0;
    end else if (in_eof) begin
      chg_class_r <= in_sof ? in_class : frame_class_r;
      chg_r       <= frame_charge;
    end
  end

  always_comb begin
    o_evt                    = '0;
    o_evt.accept.valid       = evt_accept_r;
    o_evt.accept.cls         = evt_class_r;
    o_evt.accept.bytes       = evt_bytes_r;
    o_evt.lossy_drop.valid   = evt_lossy_r;
    o_evt.lossy_drop.cls     = evt_class_r;
    o_evt.lossy_drop.bytes   = evt_bytes_r;
    o_evt.overrun_drop.valid = evt_overrun_r;
    o_evt.overrun_drop.cls   = evt_class_r;
    o_evt.overrun_drop.bytes = evt_bytes_r;
    o_evt.spilled.valid      = chg_spill_r;
    o_evt.spilled.cls        = evt_class_r;
    o_evt.spilled.bytes      = evt_bytes_r;
  end

  // Scheduler credit in charge units
  logic                deq_valid_r;
  logic [ CLASS_W-1:0] deq_class_r;
  logic [CHARGE_W-1:0] deq_charge_r;
  logic [CHARGE_W-1:0] deq_cells;

  assign deq_cells = (CHARGE_W'(i_deq.bytes) + CHARGE_W'(BEAT_BYTES - 1)) >> NBYTES_W;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_valid_r <= 1'b0;
    end else begin
      deq_valid_r <= i_deq.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_class_r  <= '0;
      deq_charge_r <= '0;
    end else if (i_deq.valid) begin
      deq_class_r <= i_deq.cls;
      if (DEEP) begin
        deq_charge_r <= CHARGE_W'(record_bytes(i_deq.bytes));
      end else begin
        deq_charge_r <= deq_cells;
      end
    end
  end

  // COUNTS, LIMITS AND THRESHOLDS
  logic [BYTE_CNT_W-1:0] shared;
  logic [BYTE_CNT_W-1:0] shared_xon;

  gtm_adm_count #(
      .CHARGE_W(CHARGE_W)
  ) u_count (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_charge_valid(chg_valid_r),
      .i_charge_class(chg_class_r),
      .i_charge      (chg_r),
      .i_deq_valid   (deq_valid_r),
      .i_deq_class   (deq_class_r),
      .i_deq_charge  (deq_charge_r),
      .i_drop_valid  (ret_valid_r && ret_drop_r),
      .i_drop_class  (ret_class_r),
      .i_drop_charge (ret_charge_r),
      .o_use         (o_use),
      .o_total       (o_total)
  );

  gtm_adm_hdrm #(
      .DEEP(DEEP)
  ) u_hdrm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .o_headroom  (o_headroom),
      .o_shared    (shared),
      .o_shared_xon(shared_xon)
  );

  gtm_adm_eval u_eval (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lossless  (i_cfg.lossless),
      .i_alpha     (i_cfg.alpha),
      .i_xon_delta (i_cfg.xon_delta),
      .i_shared    (shared),
      .i_shared_xon(shared_xon),
      .i_use       (o_use),
      .i_total     (o_total),
      .o_xoff      (o_xoff),
      .o_over      (over)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic pool_sof_d;
  logic pool_sof_dd;
  logic spill_sof_d;
  logic spill_sof_dd;

  always_ff @(posedge i_clk) begin
    pool_sof_d   <= in_sof && (target == TGT_POOL);
    pool_sof_dd  <= pool_sof_d;
    spill_sof_d  <= in_sof && (target == TGT_SPILL);
    spill_sof_dd <= spill_sof_d;
  end

  a_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pool_valid && o_spill_valid))
  else $error("gtm_adm: beat sent to the pool and the staging");

  a_no_sof_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_sof |-> !frame_open_r)
  else $error("gtm_adm: SOF inside an open frame");

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) |-> (o_pool_valid && o_pool_beat.sof) == pool_sof_dd &&
      (o_spill_valid && o_spill_beat.sof) == spill_sof_dd)
  else $error("gtm_adm: frame start not forwarded at the fixed latency");

  a_lossy_admit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_sof && !i_cfg.lossless[in_class] && fwd |-> !over[in_class])
  else $error("gtm_adm: lossy frame admitted above its threshold");

  a_pool_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pool_valid |-> !$isunknown(
      o_pool_beat.cls
  ) && !$isunknown(
      o_pool_beat.eof
  ))
  else $error("gtm_adm: unknown pool beat control");

  a_beat_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pool_valid || o_spill_valid |-> !$isunknown(
      s2_beat_r.epoch
  ))
  else $error("gtm_adm: unknown beat epoch");

  if (!DEEP) begin : g_shallow_assert
    a_shallow_no_spill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_spill_valid && (o_spill_mode == '0) && (o_spill_epoch == '0)
      && !(o_pool_valid && o_pool_beat.epoch))
    else $error("gtm_adm: spill path used in the shallow unit");
  end

  if (DEEP) begin : g_deep_assert
    a_one_handover_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(epoch_r ^ pool_epoch_r))
    else $error("gtm_adm: two hand-overs waiting for their joins");

    a_pool_reserve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_sof && (target == TGT_POOL) && (i_spill_cfg.enable || spill_live) |-> !pool_low_r)
    else
      $error("gtm_adm: frame sent to pool B below its reserve while the spill unit claims cells");
  end

  // Use above S + H needs a sender that ignores XOFF, so it is covered here and
  // checked against the sender model at the top level
  c_headroom_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    33'(o_total) > 33'(shared) + 33'(o_headroom));

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_assert
    a_spill_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !spill_r[c] && spill_nxt[c] |-> spill_sof[c])
    else $error("gtm_adm: spill bit %0d set without a SOF", c);

    a_spill_fall :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spill_r[c] && !spill_nxt[c]
      |-> hand[c] || (ring_zero[c] && !spill_open[c] && !spill_pend[c]))
    else $error("gtm_adm: spill bit %0d cleared with ring charge or a frame open", c);

    a_epoch_by_hand :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      epoch_nxt[c] != epoch_r[c] |-> hand[c] && spill_r[c] && caught_r[c]
                                   && (pool_epoch_r[c] == epoch_r[c]))
    else $error("gtm_adm: epoch of class %0d toggled without a hand-over", c);

    a_hand_to_pool :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hand[c] |-> target == TGT_POOL && !spill_nxt[c])
    else $error("gtm_adm: hand-over of class %0d did not send its frame to the pool", c);

    c_hand_over :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) hand[c]);

    a_spill_no_pool :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_sof && (in_class == CLASS_W'(c)) && spill_r[c] |-> target != TGT_POOL || hand[c])
    else $error("gtm_adm: frame of spilling class %0d sent to the pool", c);

    a_mode_before_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spill_valid && o_spill_beat.sof && (o_spill_beat.cls == CLASS_W'(c))
      |-> $past(
        o_spill_mode[c]
    ))
    else $error("gtm_adm: spill bit %0d not shown before its first beat", c);

    a_mode_with_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spill_valid && (o_spill_beat.cls == CLASS_W'(c)) |-> o_spill_mode[c] || $past(
        o_spill_mode[c]
    ))
    else $error("gtm_adm: spill bit %0d low with a beat at the staging", c);

    a_ring_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !ring_under[c])
    else $error("gtm_adm: ring charge of class %0d returned twice", c);

    a_raised_not_spilling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) raised_r[c] |-> !spill_r[c])
    else $error("gtm_adm: class %0d spilling with its entry level raised", c);

    c_raised_entry :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) raised_r[c] && spill_set[c]);

    c_raised_rearm :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      raised_r[c] && !raised_nxt[c] && !spill_set[c]);

    c_exit_blocked_by_sof :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      spill_r[c] && ring_zero[c] && !spill_open[c] && !spill_pend[c] && spill_sof[c]);
  end
`endif

endmodule
