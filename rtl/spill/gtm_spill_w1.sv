// Pool B writer 1 port shared by drain-through frames and refilled cells.
module gtm_spill_w1
  import gtm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SOURCES
    input  logic      i_drain_valid,
    input  gtm_beat_t i_drain_beat,
    output logic      o_drain_ready,
    input  logic      i_cell_valid,
    input  gtm_beat_t i_cell,
    output logic      o_cell_ready,

    input logic [NUM_CLASSES-1:0] i_own_epoch,

    // WRITER 1
    output logic      o_pb_valid,
    input  logic      i_pb_ready,
    output gtm_beat_t o_pb_beat,
    output logic      o_written
);

  // SOURCE SELECT
  // A source offered and not yet taken stays selected, so the beat is stable.
  logic offer_hold_r;
  logic offer_drain_r;
  logic prefer_drain_r;
  logic sel_drain;

  always_comb begin
    if (offer_hold_r) begin
      sel_drain = offer_drain_r;
    end else if (i_cell_valid && i_drain_valid) begin
      sel_drain = prefer_drain_r;
    end else begin
      sel_drain = i_drain_valid;
    end
  end

  // Refill bursts are read only in the epoch of their class list, which is
  // then the unit's own epoch.
  always_comb begin
    o_pb_beat = sel_drain ? i_drain_beat : i_cell;
    if (!sel_drain) begin
      o_pb_beat.epoch = i_own_epoch[i_cell.cls];
    end
  end

  assign o_pb_valid    = (sel_drain ? i_drain_valid : i_cell_valid) && i_rst_n;
  assign o_cell_ready  = !sel_drain && i_pb_ready;
  assign o_drain_ready = sel_drain && i_pb_ready;
  assign o_written     = o_pb_valid && i_pb_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_hold_r   <= 1'b0;
      offer_drain_r  <= 1'b0;
      prefer_drain_r <= 1'b0;
    end else begin
      offer_hold_r  <= o_pb_valid && !i_pb_ready;
      offer_drain_r <= sel_drain;
      if (o_written) begin
        prefer_drain_r <= !sel_drain;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pb_valid && !i_pb_ready |=> o_pb_valid && $stable(
      o_pb_beat
  ))
  else $error("gtm_spill: writer 1 beat changed while waiting");
`endif

endmodule
