// Spill ordering checks of adm_s2l at its own ports, bound into gtm_adm.
module gtm_adm_order_sva
  import gtm_pkg::*;
#(
  parameter bit DEEP = 1'b0,
  parameter int QUIET_CYCLES = 2
) (
  input logic                                   i_clk,
  input logic                                   i_rst_n,
  input logic                                   i_in_valid,
  input gtm_beat_t                              i_in_beat,
  input logic                                   o_pool_valid,
  input gtm_beat_t                              o_pool_beat,
  input logic                                   o_spill_valid,
  input gtm_beat_t                              o_spill_beat,
  // The ring checks exist only in the deep instance
  /* verilator lint_off UNUSEDSIGNAL */
  input gtm_charge_ret_t                        i_spill_ret,
  input logic [NUM_CLASSES-1:0]                 o_spill_mode,
  input logic [NUM_CLASSES-1:0]                 i_pool_epoch,
  input logic [NUM_CLASSES-1:0]                 o_spill_epoch,
  input logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] ring_r
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int OUT_LAT = 2;

  // INGRESS FRAMES AT THE OUTPUT
  // Beats are expected two cycles after they arrive, or not at all when the
  // whole frame was dropped. The path is fixed at SOF.
  logic [OUT_LAT:1]    exp_valid_r;
  gtm_beat_t           exp_beat_r[OUT_LAT+1];
  logic                in_open_r;
  logic [CLASS_W-1:0]  in_class_r;
  logic                out_fwd_r;
  logic                out_spill_r;
  logic                out_valid;
  gtm_beat_t           out_beat;
  gtm_beat_t           exp_beat;
  logic                exp_valid;
  logic                frame_in;

  assign frame_in  = i_in_valid && (i_in_beat.sof || in_open_r);
  assign out_valid = o_pool_valid || o_spill_valid;
  assign out_beat  = o_spill_valid ? o_spill_beat : o_pool_beat;
  assign exp_valid = exp_valid_r[OUT_LAT];
  assign exp_beat  = exp_beat_r[OUT_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_valid_r <= '0;
      in_open_r   <= 1'b0;
      out_fwd_r   <= 1'b0;
      out_spill_r <= 1'b0;
    end else begin
      exp_valid_r <= {exp_valid_r[OUT_LAT-1:1], frame_in};
      if (frame_in) begin
        in_open_r  <= !i_in_beat.eof;
        in_class_r <= i_in_beat.sof ? i_in_beat.cls : in_class_r;
      end
      if (exp_valid && exp_beat.sof) begin
        out_fwd_r   <= out_valid;
        out_spill_r <= o_spill_valid;
      end
    end
    exp_beat_r[1] <= i_in_beat;
    for (int i = 2; i <= OUT_LAT; i++) begin
      exp_beat_r[i] <= exp_beat_r[i-1];
    end
  end

  // RING ACCOUNT
  // Charge of every good frame sent to the staging less every return, from
  // the beats seen here. The unit's own count lags it by the pipeline.
  logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] ring_sent_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] ret_last_r;
  logic                                   pool_append;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BYTE_CNT_W-1:0]                  out_beats_r;
  logic [BYTE_CNT_W-1:0]                  out_charge;
  logic                                   ring_push;

  assign out_charge  = BYTE_CNT_W'(RECORD_HDR_BYTES) + (out_beats_r << NBYTES_W)
                     + ((BYTE_CNT_W'(out_beat.nbytes) + BYTE_CNT_W'(8)) & ~BYTE_CNT_W'(7));
  assign pool_append = o_pool_valid && o_pool_beat.eof && !o_pool_beat.err;

  // A frame whose epoch is not that of the pool B class list at its SOF goes
  // to the class's side run after a hand-over, and may pass ring frames of
  // the older epoch here. The pool keeps it behind them. After the join the
  // last older frames may still wait for their append, so a class that has
  // handed over is not checked until its ring charge is zero again.
  logic side_r;
  logic side;
  logic [NUM_CLASSES-1:0] epoch_r;
  logic [NUM_CLASSES-1:0] handed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r  <= '0;
      handed_r <= '0;
    end else begin
      epoch_r <= o_spill_epoch;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (o_spill_epoch[c] != epoch_r[c]) begin
          handed_r[c] <= 1'b1;
        end else if (ring_sent_r[c] == '0) begin
          handed_r[c] <= 1'b0;
        end
      end
    end
  end

  assign side = DEEP && (o_pool_beat.sof ? (o_pool_beat.epoch != i_pool_epoch[o_pool_beat.cls]) : side_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_r <= 1'b0;
    end else if (o_pool_valid) begin
      side_r <= side;
    end
  end
  assign ring_push   = o_spill_valid && o_spill_beat.eof && !o_spill_beat.err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_beats_r <= '0;
      ring_sent_r <= '0;
      ret_last_r  <= '0;
    end else begin
      if (out_valid) begin
        out_beats_r <= out_beat.eof ? '0 : out_beats_r + 1'b1;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [BYTE_CNT_W-1:0] sent;
        sent = ring_sent_r[c];
        if (ring_push && (o_spill_beat.cls == CLASS_W'(c))) begin
          sent = sent + out_charge;
        end
        if (i_spill_ret.valid && (i_spill_ret.cls == CLASS_W'(c))) begin
          sent = sent - i_spill_ret.charge;
        end
        ring_sent_r[c] <= sent;
        ret_last_r[c]  <= (i_spill_ret.valid && (i_spill_ret.cls == CLASS_W'(c)))
                        ? i_spill_ret.charge : '0;
      end
    end
  end

  // EXIT PROGRESS
  logic [NUM_CLASSES-1:0][$clog2(QUIET_CYCLES + 2)-1:0] quiet_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic busy;
      busy = (i_in_valid && (i_in_beat.cls == CLASS_W'(c)))
          || (in_open_r && (in_class_r == CLASS_W'(c)))
          || (exp_valid_r[1] && (exp_beat_r[1].cls == CLASS_W'(c)))
          || (exp_valid && (exp_beat.cls == CLASS_W'(c)))
          || (ring_sent_r[c] != '0);
      if (!i_rst_n || busy) begin
        quiet_r[c] <= '0;
      end else if (int'(quiet_r[c]) != QUIET_CYCLES) begin
        quiet_r[c] <= quiet_r[c] + 1'b1;
      end
    end
  end

  // PROPERTIES
  p_one_path: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_pool_valid && o_spill_valid))
  else $error("gtm_adm_order_sva: beat on both paths");
  p_beat_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid |-> exp_valid && out_beat.sof == exp_beat.sof && out_beat.eof == exp_beat.eof
               && out_beat.cls == exp_beat.cls && out_beat.data == exp_beat.data)
  else $error("gtm_adm_order_sva: beat not the one that arrived two cycles earlier");
  p_beat_end: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid && out_beat.eof |-> out_beat.nbytes == exp_beat.nbytes
                                && out_beat.err == exp_beat.err)
  else $error("gtm_adm_order_sva: last beat changed");
  p_frame_whole: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exp_valid && !exp_beat.sof |-> out_valid == out_fwd_r
                                   && (!out_valid || (o_spill_valid == out_spill_r)))
  else $error("gtm_adm_order_sva: frame split or switched path");

  if (DEEP) begin : g_deep
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      p_ring_empty_on_append: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pool_append && !side && !handed_r[c] && (o_pool_beat.cls == CLASS_W'(c)) |-> ring_sent_r[c] == '0)
      else $error("gtm_adm_order_sva: class %0d frame appended from ingress with ring frames outstanding", c);
      p_return_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_spill_ret.valid && (i_spill_ret.cls == CLASS_W'(c))
        |-> i_spill_ret.charge <= ring_sent_r[c])
      else $error("gtm_adm_order_sva: class %0d return above the charge in the ring", c);
      p_mode_with_beat: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_spill_valid && (o_spill_beat.cls == CLASS_W'(c)) |-> o_spill_mode[c] || $past(o_spill_mode[c]))
      else $error("gtm_adm_order_sva: class %0d beat to the staging out of spill mode", c);
      p_ring_charge: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ring_r[c] == ring_sent_r[c]
                   + ((ring_push && (o_spill_beat.cls == CLASS_W'(c))) ? out_charge : '0)
                   + ret_last_r[c])
      else $error("gtm_adm_order_sva: class %0d ring charge %0d differs from the frames sent", c,
                  ring_r[c]);
      p_exit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(quiet_r[c]) == QUIET_CYCLES |-> !o_spill_mode[c])
      else $error("gtm_adm_order_sva: class %0d still spilling with nothing outstanding", c);
    end
  end

endmodule
