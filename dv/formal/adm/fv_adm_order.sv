// Proof harness of the spill ordering rule in adm_s2l, with an abstract ring.
module fv_adm_order
  import gtm_pkg::*;
#(
  parameter int RING_DEPTH = 4,   // frames per class in the ring model
  parameter int MAX_BEATS = 3,    // longest frame driven
  parameter int QUIET_CYCLES = 2  // idle cycles after which a class must have left spill mode
) (
  input logic                                   i_clk,
  input logic                                   i_rst_n,

  // INGRESS FRAMES
  input logic                                   i_in_valid,
  input logic                                   i_in_last,
  input logic                                   i_in_cls,
  input logic [NBYTES_W-1:0]                    i_in_nbytes,
  input logic                                   i_in_err,
  input logic                                   i_watch_x,
  input logic                                   i_watch_y,

  // POOL B AND SPILL SETTINGS
  input logic signed [AVAIL_W-1:0]              i_pool_avail,
  input logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] i_pool_class_cells,
  input logic                                   i_spill_enable,
  input logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] i_spill_cells,
  input logic [CELL_CNT_W-1:0]                  i_reserve_cells,
  input logic                                   i_stage_room,

  // RING MODEL CHOICES
  input logic                                   i_ret_go,
  input logic                                   i_ret_cls,
  input logic                                   i_ret_drop,
  input logic                                   i_ret_pair  // one drop return for two frames
);

  localparam int MODEL_CLASSES = 2;
  localparam int CHG_W = $clog2(RECORD_HDR_BYTES + MAX_BEATS * BEAT_BYTES + 1);  // record charge
  localparam int SUM_W = CHG_W + $clog2(RING_DEPTH + 1);
  localparam int BEATS_W = $clog2(MAX_BEATS + 1);
  localparam int FRAMES_W = $clog2(2 * RING_DEPTH + 8);
  localparam int QUIET_W = $clog2(QUIET_CYCLES + 2);
  localparam int TAG_X = 0;  // payload bit marking the watched frame X
  localparam int TAG_Y = 1;  // payload bit marking the watched frame Y

  // Checks start after the first reset cycle, because nothing is defined
  // before it.
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  // FRAME SOURCE
  // Frames of one or two classes, one to MAX_BEATS beats, never interleaved.
  // X is any frame, Y any later frame of the same class.
  logic                 in_open_r;
  logic [BEATS_W-1:0]   in_beats_r;
  logic                 in_cls_r;
  logic                 in_x_r;
  logic                 in_y_r;
  logic                 x_chosen_r;
  logic                 x_cls_r;
  logic                 y_chosen_r;
  logic                 in_sof;
  logic                 in_eof;
  logic                 in_cls;
  logic                 in_x;
  logic                 in_y;
  gtm_beat_t            in_beat;

  always_comb begin
    in_sof = i_in_valid && !in_open_r;
    in_eof = i_in_last || (in_beats_r == BEATS_W'(MAX_BEATS - 1));
    in_cls = in_open_r ? in_cls_r : i_in_cls;
    in_x   = in_open_r ? in_x_r : (i_watch_x && !x_chosen_r);
    in_y   = in_open_r ? in_y_r
                       : (i_watch_y && x_chosen_r && !y_chosen_r && (i_in_cls == x_cls_r));

    in_beat        = '0;
    in_beat.sof    = !in_open_r;
    in_beat.eof    = in_eof;
    in_beat.cls    = CLASS_W'(in_cls);
    in_beat.nbytes = in_eof ? i_in_nbytes : NBYTES_W'(BEAT_BYTES - 1);
    in_beat.err    = in_eof && i_in_err;
    in_beat.data[TAG_X] = in_x;
    in_beat.data[TAG_Y] = in_y;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_open_r  <= 1'b0;
      in_beats_r <= '0;
      in_cls_r   <= 1'b0;
      in_x_r     <= 1'b0;
      in_y_r     <= 1'b0;
      x_chosen_r <= 1'b0;
      x_cls_r    <= 1'b0;
      y_chosen_r <= 1'b0;
    end else if (i_in_valid) begin
      in_open_r  <= !in_eof;
      in_beats_r <= in_eof ? '0 : in_beats_r + 1'b1;
      in_cls_r   <= in_cls;
      in_x_r     <= in_x;
      in_y_r     <= in_y;
      if (in_sof && in_x) begin
        x_chosen_r <= 1'b1;
        x_cls_r    <= in_cls;
      end
      if (in_sof && in_y) begin
        y_chosen_r <= 1'b1;
      end
    end
  end

  // DUT
  gtm_adm_cfg_t                           cfg;
  gtm_spill_cfg_t                         spill_cfg;
  gtm_charge_ret_t                        spill_ret;
  logic                                   pool_valid;
  gtm_beat_t                              pool_beat;
  logic                                   spill_valid;
  gtm_beat_t                              spill_beat;
  logic [NUM_CLASSES-1:0]                 spill_mode;
  logic [NUM_CLASSES-1:0]                 xoff;
  logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] use_bytes;
  logic [BYTE_CNT_W-1:0]                  total;
  logic [BYTE_CNT_W-1:0]                  headroom;
  gtm_adm_evt_t                           evt;
  logic                                   spill_room;

  // Every class is lossless. A lossy drop at SOF takes the same path through
  // the steering stage as a drop for lack of room, which the room inputs
  // already choose freely.
  always_comb begin
    cfg                     = '0;
    cfg.lossless            = '1;
    spill_cfg               = '0;
    spill_cfg.enable        = i_spill_enable;
    spill_cfg.spill_cells   = i_spill_cells;
    spill_cfg.reserve_cells = i_reserve_cells;
  end

  gtm_adm #(
    .DEEP (1'b1)
  ) u_adm (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cfg              (cfg),
    .i_spill_cfg        (spill_cfg),
    .i_in_valid         (i_in_valid),
    .i_in_beat          (in_beat),
    .o_pool_valid       (pool_valid),
    .o_pool_beat        (pool_beat),
    .i_pool_avail       (i_pool_avail),
    .i_pool_class_cells (i_pool_class_cells),
    .o_spill_valid      (spill_valid),
    .o_spill_beat       (spill_beat),
    .i_spill_room       (spill_room),
    .i_spill_ret        (spill_ret),
    .o_spill_mode       (spill_mode),
    .o_spill_epoch      (),
    .i_spill_caught     ('0),
    .i_pool_epoch       ('0),
    .i_deq              ('0),
    .o_xoff             (xoff),
    .o_use              (use_bytes),
    .o_total            (total),
    .o_headroom         (headroom),
    .o_evt              (evt)
  );

  // EXPECTED OUTPUT BEATS
  // Every beat leaves two cycles after it arrived, or its whole frame is
  // dropped. The path is chosen at SOF and kept to EOF.
  typedef struct packed {
    logic                valid;
    logic                sof;
    logic                eof;
    logic                cls;
    logic [NBYTES_W-1:0] nbytes;
    logic                err;
    logic                x;
    logic                y;
  } exp_beat_t;

  exp_beat_t exp1_r;
  exp_beat_t exp2_r;
  logic      out_fwd_r;    // frame at the output was forwarded
  logic      out_spill_r;  // and went to the staging
  logic      out_valid;
  gtm_beat_t out_beat;
  logic      out_fwd;
  logic      out_spill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp1_r <= '0;
      exp2_r <= '0;
    end else begin
      exp1_r <= '{valid: i_in_valid, sof: in_beat.sof, eof: in_beat.eof, cls: in_cls,
                  nbytes: in_beat.nbytes, err: in_beat.err, x: in_x, y: in_y};
      exp2_r <= exp1_r;
    end
  end

  assign out_valid = pool_valid || spill_valid;
  assign out_beat  = spill_valid ? spill_beat : pool_beat;
  assign out_fwd   = exp2_r.sof ? out_valid : out_fwd_r;
  assign out_spill = exp2_r.sof ? spill_valid : out_spill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_fwd_r   <= 1'b0;
      out_spill_r <= 1'b0;
    end else if (exp2_r.valid) begin
      out_fwd_r   <= out_fwd;
      out_spill_r <= out_spill;
    end
  end

  // Record charge of the frame at the output, computed here from its beats
  logic [BEATS_W-1:0] out_beats_r;
  logic [CHG_W-1:0]   out_charge;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_beats_r <= '0;
    end else if (out_valid) begin
      out_beats_r <= out_beat.eof ? '0 : out_beats_r + 1'b1;
    end
  end

  assign out_charge = CHG_W'(RECORD_HDR_BYTES) + CHG_W'(out_beats_r) * CHG_W'(BEAT_BYTES)
                    + ((CHG_W'(out_beat.nbytes) + CHG_W'(8)) & ~CHG_W'(7));

  // Appends to pool B from the ingress path, and frames into the ring
  logic out_cls;
  logic out_x;
  logic out_y;
  logic pool_append;
  logic ring_push;

  assign out_cls     = out_beat.cls[0];
  assign out_x       = out_beat.data[TAG_X];
  assign out_y       = out_beat.data[TAG_Y];
  assign pool_append = pool_valid && pool_beat.eof && !pool_beat.err;
  assign ring_push   = spill_valid && spill_beat.eof && !spill_beat.err;

  // RING MODEL
  // One FIFO of frames per class, head at entry 0. A frame leaves after any
  // delay, appended to pool B or dropped, and its charge is returned then. A
  // drop return may cover the two oldest frames, as a skipped run does.
  logic [MODEL_CLASSES-1:0][RING_DEPTH-1:0][CHG_W-1:0] ring_charge_r;
  logic [MODEL_CLASSES-1:0][RING_DEPTH-1:0]            ring_x_r;
  logic [MODEL_CLASSES-1:0][RING_DEPTH-1:0]            ring_y_r;
  logic [MODEL_CLASSES-1:0][FRAMES_W-1:0]              ring_count_r;
  logic [FRAMES_W-1:0]                                 frames_open_r;  // entered, EOF not yet out
  logic                                                ret_valid;
  logic                                                ret_pair;
  logic [SUM_W-1:0]                                    ret_charge;
  logic [MODEL_CLASSES-1:0][1:0]                       ret_pop;
  logic                                                ret_x;
  logic                                                ret_y;

  always_comb begin
    ret_valid  = i_ret_go && (ring_count_r[i_ret_cls] != '0);
    ret_pair   = i_ret_drop && i_ret_pair && (ring_count_r[i_ret_cls] > FRAMES_W'(1));
    ret_charge = SUM_W'(ring_charge_r[i_ret_cls][0]);
    ret_x      = ring_x_r[i_ret_cls][0];
    ret_y      = ring_y_r[i_ret_cls][0];
    if (ret_pair) begin
      ret_charge = ret_charge + SUM_W'(ring_charge_r[i_ret_cls][1]);
      ret_x      = ret_x || ring_x_r[i_ret_cls][1];
      ret_y      = ret_y || ring_y_r[i_ret_cls][1];
    end
    for (int c = 0; c < MODEL_CLASSES; c++) begin
      ret_pop[c] = (ret_valid && (i_ret_cls == 1'(c))) ? (ret_pair ? 2'd2 : 2'd1) : 2'd0;
    end

    spill_ret        = '0;
    spill_ret.valid  = ret_valid;
    spill_ret.cls    = CLASS_W'(i_ret_cls);
    spill_ret.charge = BYTE_CNT_W'(ret_charge);
    spill_ret.drop   = i_ret_drop;
  end

  // Staging room counts every frame that may still reach the ring
  assign spill_room = i_stage_room
                   && (FRAMES_W'(ring_count_r[0]) + FRAMES_W'(ring_count_r[1]) + frames_open_r
                       + FRAMES_W'(2) <= FRAMES_W'(RING_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_count_r  <= '0;
      frames_open_r <= '0;
    end else begin
      frames_open_r <= frames_open_r + FRAMES_W'(in_sof)
                     - FRAMES_W'(exp2_r.valid && exp2_r.eof);
      for (int c = 0; c < MODEL_CLASSES; c++) begin
        logic [FRAMES_W-1:0] kept;
        kept = ring_count_r[c] - FRAMES_W'(ret_pop[c]);
        for (int i = 0; i < RING_DEPTH; i++) begin
          if (32'(i) + 32'(ret_pop[c]) < RING_DEPTH) begin
            ring_charge_r[c][i] <= ring_charge_r[c][i+32'(ret_pop[c])];
            ring_x_r[c][i]      <= ring_x_r[c][i+32'(ret_pop[c])];
            ring_y_r[c][i]      <= ring_y_r[c][i+32'(ret_pop[c])];
          end
          if (ring_push && (out_cls == 1'(c)) && (FRAMES_W'(i) == kept)) begin
            ring_charge_r[c][i] <= out_charge;
            ring_x_r[c][i]      <= out_x;
            ring_y_r[c][i]      <= out_y;
          end
        end
        ring_count_r[c] <= kept + FRAMES_W'(ring_push && (out_cls == 1'(c)));
      end
    end
  end

  // STATE OF THE WATCHED FRAMES
  // X is done once it can no longer be appended: appended, dropped by the
  // ring, or at its EOF errored or dropped at SOF.
  logic x_done_r;
  logic x_appended_r;
  logic y_appended_r;
  logic x_append;
  logic y_append;
  logic x_gone;

  assign x_append = (pool_append && out_x) || (ret_valid && !i_ret_drop && ret_x);
  assign y_append = (pool_append && out_y) || (ret_valid && !i_ret_drop && ret_y);
  assign x_gone   = x_append || (ret_valid && ret_x)
                 || (exp2_r.valid && exp2_r.x && exp2_r.eof && (exp2_r.err || !out_fwd));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_done_r     <= 1'b0;
      x_appended_r <= 1'b0;
      y_appended_r <= 1'b0;
    end else begin
      x_done_r     <= x_done_r || x_gone;
      x_appended_r <= x_appended_r || x_append;
      y_appended_r <= y_appended_r || y_append;
    end
  end

  // EXIT PROGRESS
  // A class with no frame at the ingress, in the unit or in the ring, and no
  // return for QUIET_CYCLES cycles must have left spill mode.
  logic [MODEL_CLASSES-1:0][QUIET_W-1:0] quiet_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < MODEL_CLASSES; c++) begin
      logic busy;
      busy = (i_in_valid && (in_cls == 1'(c)))
          || (in_open_r && (in_cls_r == 1'(c)))
          || (exp1_r.valid && (exp1_r.cls == 1'(c)))
          || (exp2_r.valid && (exp2_r.cls == 1'(c)))
          || (ring_count_r[c] != '0);
      if (!i_rst_n || busy) begin
        quiet_r[c] <= '0;
      end else if (quiet_r[c] != QUIET_W'(QUIET_CYCLES)) begin
        quiet_r[c] <= quiet_r[c] + 1'b1;
      end
    end
  end

  // Charge the unit holds for the ring: frames in the model, the frame being
  // pushed (charged a cycle earlier), and the return of the last cycle, which
  // the unit has not yet subtracted.
  logic [MODEL_CLASSES-1:0][SUM_W-1:0] ret_last_r;
  logic [MODEL_CLASSES-1:0][SUM_W+1:0] ring_expect;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < MODEL_CLASSES; c++) begin
      ret_last_r[c] <= (i_rst_n && ret_valid && (i_ret_cls == 1'(c))) ? ret_charge : '0;
    end
  end

  always_comb begin
    for (int c = 0; c < MODEL_CLASSES; c++) begin
      ring_expect[c] = (SUM_W + 2)'(ret_last_r[c]);
      if (ring_push && (out_cls == 1'(c))) begin
        ring_expect[c] = ring_expect[c] + (SUM_W + 2)'(out_charge);
      end
      for (int i = 0; i < RING_DEPTH; i++) begin
        if (FRAMES_W'(i) < ring_count_r[c]) begin
          ring_expect[c] = ring_expect[c] + (SUM_W + 2)'(ring_charge_r[c][i]);
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      // Frames pass whole, on one path, at the fixed latency
      a_one_path: assert (!(pool_valid && spill_valid));
      a_beat_expected: assert (!out_valid || exp2_r.valid);
      if (exp2_r.valid) begin
        a_beat_forwarded: assert (exp2_r.sof || (out_valid == out_fwd_r));
        a_beat_path: assert (!out_valid || (spill_valid == out_spill));
        if (out_valid) begin
          a_beat_sof: assert (out_beat.sof == exp2_r.sof);
          a_beat_eof: assert (out_beat.eof == exp2_r.eof);
          a_beat_class: assert (out_beat.cls == CLASS_W'(exp2_r.cls));
          a_beat_tag: assert ((out_x == exp2_r.x) && (out_y == exp2_r.y));
          a_beat_err: assert (!exp2_r.eof || (out_beat.err == exp2_r.err));
          a_beat_nbytes: assert (!exp2_r.eof || (out_beat.nbytes == exp2_r.nbytes));
        end
      end

      // Ordering rule: Y is never appended ahead of X
      a_order: assert (!y_append || x_done_r);

      // Every frame is appended at most once
      a_x_once: assert (!(x_append && x_appended_r));
      a_y_once: assert (!(y_append && y_appended_r));
      a_x_not_after_done: assert (!(x_gone && x_done_r));

      // No ingress frame is appended while its class has a frame in the ring
      a_ring_empty_on_append: assert (!pool_append || (ring_count_r[out_cls] == '0));

      // The spill bit is set with every beat sent to the staging
      a_mode_with_beat: assert (!spill_valid || spill_mode[spill_beat.cls]);

    end
  end

  // REACHABILITY
  // The ordering case the rule exists for: X leaves through the ring, the
  // class leaves spill mode, and the later frame Y is appended from ingress.
  logic x_via_ring_r;
  logic mode_fell;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_via_ring_r <= 1'b0;
    end else if (ret_valid && !i_ret_drop && ret_x) begin
      x_via_ring_r <= 1'b1;
    end
  end

  assign mode_fell = u_adm.spill_r[0] && !u_adm.spill_nxt[0];

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      c_exit: cover (mode_fell);
      c_exit_with_frame: cover (mode_fell && in_open_r);
      c_ring_then_pool: cover (x_via_ring_r && pool_append && out_y);
      c_pair_drop: cover (ret_valid && ret_pair);
    end
  end

  for (genvar c = 0; c < MODEL_CLASSES; c++) begin : g_class
    always_comb begin
      if (reset_seen_r && i_rst_n) begin
        a_ring_model_room: assert (!(ring_push && (out_cls == 1'(c)))
                                   || (ring_count_r[c] - FRAMES_W'(ret_pop[c])
                                       < FRAMES_W'(RING_DEPTH)));
        a_exit: assert ((quiet_r[c] != QUIET_W'(QUIET_CYCLES)) || !spill_mode[c]);
        a_ring_charge: assert (u_adm.ring_r[c] == BYTE_CNT_W'(ring_expect[c]));
      end
    end
  end

  // INDUCTIVE INVARIANTS
  // These hold the long-lived state together so that k-induction closes:
  // a frame can stay open at the ingress for any number of idle cycles, and
  // a frame can stay in the ring for ever.
  localparam logic [2:0] TARGET_POOL = 3'd1;
  localparam logic [2:0] TARGET_SPILL = 3'd2;

  logic in_sof_in_pipe;
  logic in_target_fwd;
  logic in_target_spill;
  logic x_in_flight;
  logic y_in_flight;
  logic [MODEL_CLASSES-1:0][FRAMES_W-1:0] y_entries;
  logic [MODEL_CLASSES-1:0] y_in_ring;
  logic [FRAMES_W-1:0] frames_in_flight;
  logic [FRAMES_W-1:0] spill_in_flight;
  logic [FRAMES_W-1:0] ring_frames;
  logic [MODEL_CLASSES-1:0][FRAMES_W-1:0] x_entries;
  logic [MODEL_CLASSES-1:0] x_in_ring;

  always_comb begin
    in_sof_in_pipe  = (exp1_r.valid && exp1_r.sof) || (exp2_r.valid && exp2_r.sof);
    in_target_fwd   = (u_adm.frame_target_r == TARGET_POOL)
                   || (u_adm.frame_target_r == TARGET_SPILL);
    in_target_spill = (u_adm.frame_target_r == TARGET_SPILL);
    x_in_flight     = (in_open_r && in_x_r) || (exp1_r.valid && exp1_r.x)
                   || (exp2_r.valid && exp2_r.x);
    y_in_flight     = (in_open_r && in_y_r) || (exp1_r.valid && exp1_r.y)
                   || (exp2_r.valid && exp2_r.y);
    spill_in_flight = FRAMES_W'(in_open_r && in_target_spill)
                    + FRAMES_W'(u_adm.s1_spill_r && u_adm.s1_beat_r.eof)
                    + FRAMES_W'(spill_valid && spill_beat.eof);
    ring_frames = ring_count_r[0] + ring_count_r[1];
    frames_in_flight = FRAMES_W'(in_open_r) + FRAMES_W'(exp1_r.valid && exp1_r.eof)
                     + FRAMES_W'(exp2_r.valid && exp2_r.eof);
    for (int c = 0; c < MODEL_CLASSES; c++) begin
      x_entries[c] = '0;
      for (int i = 0; i < RING_DEPTH; i++) begin
        if ((FRAMES_W'(i) < ring_count_r[c]) && ring_x_r[c][i]) begin
          x_entries[c] = x_entries[c] + 1'b1;
        end
      end
      x_in_ring[c] = (x_entries[c] != '0);
      y_entries[c] = '0;
      for (int i = 0; i < RING_DEPTH; i++) begin
        if ((FRAMES_W'(i) < ring_count_r[c]) && ring_y_r[c][i]) begin
          y_entries[c] = y_entries[c] + 1'b1;
        end
      end
      y_in_ring[c] = (y_entries[c] != '0);
    end
  end

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      a_inv_frame_open: assert (u_adm.frame_open_r == in_open_r);
      a_inv_in_beats: assert (in_open_r ? ((in_beats_r != '0) && (in_beats_r < BEATS_W'(MAX_BEATS)))
                                        : (in_beats_r == '0));
      if (in_open_r) begin
        a_inv_frame_class: assert (u_adm.frame_class_r == CLASS_W'(in_cls_r));
        a_inv_frame_beats: assert (u_adm.frame_beats_r == (LEN_W - NBYTES_W)'(in_beats_r));
        a_inv_frame_target: assert (u_adm.frame_target_r != '0);
        if (!in_sof_in_pipe) begin
          a_inv_out_fwd: assert (out_fwd_r == in_target_fwd);
          a_inv_out_spill: assert (out_spill_r == in_target_spill);
        end
        if (u_adm.frame_target_r == TARGET_POOL) begin
          a_inv_pool_open: assert (!u_adm.spill_r[in_cls_r] && (ring_count_r[in_cls_r] == '0));
        end
        if (u_adm.frame_target_r == TARGET_SPILL) begin
          a_inv_spill_open: assert (u_adm.spill_r[in_cls_r]);
        end
      end
      a_inv_out_max: assert ((out_beats_r < BEATS_W'(MAX_BEATS))
                             && (!(exp2_r.valid && exp2_r.sof) || (out_beats_r == '0)));
      if (!in_open_r && !exp1_r.valid && !exp2_r.valid) begin
        a_inv_out_idle: assert (out_beats_r == '0);
      end
      if (in_open_r && !in_sof_in_pipe) begin
        a_inv_out_beats: assert (out_beats_r == (in_target_fwd
            ? in_beats_r - BEATS_W'(exp1_r.valid) - BEATS_W'(exp2_r.valid) : '0));
      end
      if (u_adm.ret_valid_r) begin
        a_inv_ret: assert ((u_adm.ret_class_r < CLASS_W'(MODEL_CLASSES))
                           && (u_adm.ret_charge_r == BYTE_CNT_W'(ret_last_r[u_adm.ret_class_r[0]]))
                           && (ret_last_r[!u_adm.ret_class_r[0]] == '0));
      end else begin
        a_inv_no_ret: assert (ret_last_r == '0);
      end
      a_inv_room: assert (!u_adm.spill_room_r
                          || (ring_frames + frames_open_r + FRAMES_W'(1) <= FRAMES_W'(RING_DEPTH)));
      a_inv_ring_space: assert (ring_frames + spill_in_flight <= FRAMES_W'(RING_DEPTH));
      a_inv_frames_open: assert (frames_open_r == frames_in_flight);
      a_inv_x_once: assert (x_entries[0] + x_entries[1] <= FRAMES_W'(1));
      a_inv_x_in_ring: assert (!(x_in_ring[0] || x_in_ring[1])
                               || (x_chosen_r && !x_done_r && !x_appended_r
                                   && x_in_ring[x_cls_r]));
      a_inv_x_where: assert (!x_chosen_r || x_done_r || x_in_flight || x_in_ring[x_cls_r]);
      a_inv_one_place: assert (!((x_in_ring[0] || x_in_ring[1]) && x_in_flight)
                               && !((y_in_ring[0] || y_in_ring[1]) && y_in_flight));
      a_inv_x_done: assert (!x_done_r || !x_in_flight);
      a_inv_y_done: assert (!y_appended_r || !y_in_flight);
      a_inv_x_class: assert (!(in_open_r && in_x_r && (in_cls_r != x_cls_r))
                             && !(exp1_r.valid && exp1_r.x && (exp1_r.cls != x_cls_r))
                             && !(exp2_r.valid && exp2_r.x && (exp2_r.cls != x_cls_r)));
      a_inv_y_once: assert (y_entries[0] + y_entries[1] <= FRAMES_W'(1));
      a_inv_y_class: assert (!y_in_ring[!x_cls_r]
                             && !(in_open_r && in_y_r && (in_cls_r != x_cls_r))
                             && !(exp1_r.valid && exp1_r.y && (exp1_r.cls != x_cls_r))
                             && !(exp2_r.valid && exp2_r.y && (exp2_r.cls != x_cls_r)));
      a_inv_y_after_x: assert (!y_chosen_r || !(in_open_r && in_x_r));
      a_inv_y_chosen: assert (!y_chosen_r || x_chosen_r);
      a_inv_x_flags: assert ((!x_done_r || x_chosen_r) && (!x_appended_r || x_done_r)
                             && (!y_appended_r || y_chosen_r) && (!x_in_flight || x_chosen_r)
                             && (!y_in_flight || y_chosen_r));
      a_inv_y_ring: assert (!(y_in_ring[0] || y_in_ring[1]) || (y_chosen_r && !y_appended_r));
    end
  end

  for (genvar c = 0; c < MODEL_CLASSES; c++) begin : g_class_inv
    always_comb begin
      if (reset_seen_r && i_rst_n) begin
        a_inv_ring_bound: assert (ring_count_r[c] <= FRAMES_W'(RING_DEPTH));
        if (!u_adm.spill_r[c]) begin
          a_inv_idle_ring: assert ((ring_count_r[c] == '0) && (ret_last_r[c] == '0)
                                   && (u_adm.ring_r[c] == '0));
        end
        if ((pool_valid && (pool_beat.cls == CLASS_W'(c)))
            || (u_adm.s1_pool_r && (u_adm.s1_beat_r.cls == CLASS_W'(c)))) begin
          a_inv_pool_flight: assert (ring_count_r[c] == '0);
        end
      end
    end

    for (genvar i = 0; i < RING_DEPTH; i++) begin : g_entry
      always_comb begin
        if (reset_seen_r && i_rst_n && (FRAMES_W'(i) < ring_count_r[c])) begin
          a_inv_charge: assert ((ring_charge_r[c][i] >= CHG_W'(16))
                                && (ring_charge_r[c][i][2:0] == '0));
          if (ring_y_r[c][i] && !x_done_r) begin
            a_inv_y_behind_x: assert ((ring_x_r[c] & ((RING_DEPTH)'(1) << i) - 1'b1) != '0);
          end
        end
      end
    end
  end

  for (genvar c = MODEL_CLASSES; c < NUM_CLASSES; c++) begin : g_unused
    always_comb begin
      if (reset_seen_r && i_rst_n) begin
        a_unused_class: assert (!spill_mode[c] && (u_adm.ring_r[c] == '0));
      end
    end
  end

endmodule
