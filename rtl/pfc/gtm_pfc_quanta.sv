// Quantum tick generator and rate-change rescale control for one port.
module gtm_pfc_quanta
  import gtm_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic      [QUANTA_STEP_W-1:0] i_step,         // 1/1024 quanta a cycle at 100 Gb/s
    input  gtm_rate_e                     i_rate,
    output logic      [              1:0] o_ticks,        // quanta elapsed this cycle
    output logic                          o_rescale,      // rescale running timers this cycle
    output logic                          o_rescale_up,   // new rate faster: shift left
    output logic      [              1:0] o_rescale_bits
);

  localparam int ACC_W = QUANTA_FRAC_W + 2;

  logic [              1:0] shift;
  logic [              1:0] shift_r;
  logic [QUANTA_STEP_W-1:0] step_scaled;
  logic [QUANTA_FRAC_W-1:0] frac_r;
  logic [QUANTA_FRAC_W-1:0] frac_nxt;
  logic [        ACC_W-1:0] sum;
  logic [              1:0] ticks_r;
  logic [              1:0] ticks_nxt;
  logic                     rescale_r;
  logic                     rescale_up_r;
  logic [              1:0] rescale_bits_r;

  // RATE SHIFT
  always_comb begin
    case (i_rate)
      RATE_25G: shift = 2'd2;
      RATE_50G: shift = 2'd1;
      default:  shift = 2'd0;
    endcase
  end

  assign step_scaled = i_step >> shift;

  // PHASE ACCUMULATOR
  // No tick is counted in the cycle that rescales, so a timer is never
  // decremented and shifted at once.
  always_comb begin
    sum       = ACC_W'(frac_r) + ACC_W'(step_scaled);
    frac_nxt  = sum[QUANTA_FRAC_W-1:0];
    ticks_nxt = sum[ACC_W-1:QUANTA_FRAC_W];
    if (shift != shift_r) begin
      ticks_nxt = 2'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_r         <= '0;
      ticks_r        <= '0;
      shift_r        <= 2'd0;
      rescale_r      <= 1'b0;
      rescale_up_r   <= 1'b0;
      rescale_bits_r <= '0;
    end else begin
      frac_r         <= frac_nxt;
      ticks_r        <= ticks_nxt;
      shift_r        <= shift;
      rescale_r      <= (shift != shift_r);
      rescale_up_r   <= (shift < shift_r);
      rescale_bits_r <= (shift < shift_r) ? (shift_r - shift) : (shift - shift_r);
    end
  end

  assign o_ticks        = ticks_r;
  assign o_rescale      = rescale_r;
  assign o_rescale_up   = rescale_up_r;
  assign o_rescale_bits = rescale_bits_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_tick_on_rescale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rescale |-> (o_ticks == 2'd0));

  a_rescale_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rescale |-> (o_rescale_bits inside {2'd1, 2'd2}));

  a_ticks_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ticks != 2'd3);
`endif

endmodule
