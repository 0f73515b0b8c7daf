// Spill charge returns to admission and the unit's event outputs.
module gtm_spill_ret
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
    input logic i_clk,
    input logic i_gclk,
    input logic i_rst_n,

    // DROPS
    input  gtm_frame_evt_t               i_seg_drop,
    output logic                         o_seg_drop_ready,
    input  logic                         i_skip_valid,
    input  logic           [CLASS_W-1:0] i_skip_cls,
    input  logic           [   LANE_W:0] i_skip_lanes,

    // APPENDS AND ERRORS
    input gtm_frame_evt_t i_pb_append,
    input gtm_frame_evt_t i_hbm_err,
    input gtm_frame_evt_t i_lost,
    input logic           i_wr_err,
    input logic           i_rd_err,

    output gtm_charge_ret_t o_ret,
    output gtm_spill_evt_t  o_evt,
    output logic            o_busy
);

  // DROP RETURNS
  logic                     seg_ret_valid;
  logic [CLASS_W+LEN_W-1:0] seg_ret_data;
  logic                     seg_ret_pop;
  // Unused fill level, the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic [              2:0] seg_ret_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     skip_ret_valid;
  logic [ CLASS_W+LANE_W:0] skip_ret_data;
  logic                     skip_ret_pop;
  logic                     skip_ret_ready;
  // Unused fill level, the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic [              2:0] skip_ret_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gtm_fifo #(
      .WIDTH(CLASS_W + LEN_W),
      .DEPTH(4)
  ) u_seg_ret (
      .i_clk       (i_gclk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_seg_drop.valid),
      .o_push_ready(o_seg_drop_ready),
      .i_push_data ({i_seg_drop.cls, i_seg_drop.bytes}),
      .o_pop_valid (seg_ret_valid),
      .i_pop_ready (seg_ret_pop),
      .o_pop_data  (seg_ret_data),
      .o_count     (seg_ret_count)
  );

  gtm_fifo #(
      .WIDTH     (CLASS_W + LANE_W + 1),
      .DEPTH     (4),
      .NEVER_FULL(1'b1)
  ) u_skip_ret (
      .i_clk       (i_gclk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_skip_valid),
      .o_push_ready(skip_ret_ready),
      .i_push_data ({i_skip_cls, i_skip_lanes}),
      .o_pop_valid (skip_ret_valid),
      .i_pop_ready (skip_ret_pop),
      .o_pop_data  (skip_ret_data),
      .o_count     (skip_ret_count)
  );

  assign o_busy = seg_ret_valid || skip_ret_valid;

  // CHARGE RETURN (UNGATED)
  // Appends go first. A queued drop is popped only in a cycle without an
  // append, and the queue keeps the gated clock running until it is empty.
  assign seg_ret_pop = !i_pb_append.valid && seg_ret_valid;
  assign skip_ret_pop = !i_pb_append.valid && !seg_ret_valid && skip_ret_valid;

  gtm_charge_ret_t ret_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_r <= '0;
    end else begin
      ret_r <= '0;
      if (i_pb_append.valid) begin
        ret_r.valid  <= 1'b1;
        ret_r.cls    <= i_pb_append.cls;
        ret_r.charge <= BYTE_CNT_W'(record_bytes(i_pb_append.bytes));
      end else if (seg_ret_valid) begin
        ret_r.valid  <= 1'b1;
        ret_r.cls    <= seg_ret_data[LEN_W+:CLASS_W];
        ret_r.charge <= BYTE_CNT_W'(record_bytes(seg_ret_data[LEN_W-1:0]));
        ret_r.drop   <= 1'b1;
      end else if (skip_ret_valid) begin
        ret_r.valid  <= 1'b1;
        ret_r.cls    <= skip_ret_data[LANE_W+1+:CLASS_W];
        ret_r.charge <= BYTE_CNT_W'(skip_ret_data[LANE_W:0]) << 3;
        ret_r.drop   <= 1'b1;
      end
    end
  end

  // Forced to its reset value for the whole reset, including its first cycle
  assign o_ret = i_rst_n ? ret_r : '0;

  // EVENTS (UNGATED)
  gtm_spill_evt_t evt;

  always_comb begin
    evt          = '0;
    evt.refilled = i_pb_append;
    evt.hbm_err  = i_hbm_err;
    evt.lost     = i_lost;
    evt.seg_drop = i_seg_drop;
    evt.wr_err   = i_wr_err;
    evt.rd_err   = i_rd_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt <= '0;
    end else begin
      o_evt <= evt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_skip_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_skip_valid |-> skip_ret_ready);
`endif

endmodule
