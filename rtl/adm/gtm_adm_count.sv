// Per-class and total use counters of one admission unit.
module gtm_adm_count
  import gtm_pkg::*;
#(
    parameter int CHARGE_W = LEN_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // CHARGE AND CREDITS, ONE OF EACH A CYCLE
    input logic                  i_charge_valid,
    input logic [   CLASS_W-1:0] i_charge_class,
    input logic [  CHARGE_W-1:0] i_charge,
    input logic                  i_deq_valid,
    input logic [   CLASS_W-1:0] i_deq_class,
    input logic [  CHARGE_W-1:0] i_deq_charge,
    input logic                  i_drop_valid,
    input logic [   CLASS_W-1:0] i_drop_class,
    input logic [BYTE_CNT_W-1:0] i_drop_charge,

    output logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] o_use,
    output logic [ BYTE_CNT_W-1:0]                 o_total
);

  // Deltas carry a sign bit and one guard bit above the count width
  localparam int DELTA_W = BYTE_CNT_W + 2;

  logic [NUM_CLASSES-1:0][   DELTA_W-1:0] delta_nxt;
  logic [NUM_CLASSES-1:0][   DELTA_W-1:0] delta_r;
  logic [    DELTA_W-1:0]                 total_delta_nxt;
  logic [    DELTA_W-1:0]                 total_delta_r;
  logic [NUM_CLASSES-1:0][   DELTA_W-1:0] use_sum;
  logic [    DELTA_W-1:0]                 total_sum;
  logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] use_r;
  logic [ BYTE_CNT_W-1:0]                 total_r;
  logic [NUM_CLASSES-1:0]                 use_under;
  logic                                   total_under;

  // DELTA STAGE
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      delta_nxt[c] = '0;
      if (i_charge_valid && (i_charge_class == CLASS_W'(c))) begin
        delta_nxt[c] = delta_nxt[c] + DELTA_W'(i_charge);
      end
      if (i_deq_valid && (i_deq_class == CLASS_W'(c))) begin
        delta_nxt[c] = delta_nxt[c] - DELTA_W'(i_deq_charge);
      end
      if (i_drop_valid && (i_drop_class == CLASS_W'(c))) begin
        delta_nxt[c] = delta_nxt[c] - DELTA_W'(i_drop_charge);
      end
    end
    total_delta_nxt = '0;
    if (i_charge_valid) begin
      total_delta_nxt = total_delta_nxt + DELTA_W'(i_charge);
    end
    if (i_deq_valid) begin
      total_delta_nxt = total_delta_nxt - DELTA_W'(i_deq_charge);
    end
    if (i_drop_valid) begin
      total_delta_nxt = total_delta_nxt - DELTA_W'(i_drop_charge);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_r       <= '0;
      total_delta_r <= '0;
    end else begin
      delta_r       <= delta_nxt;
      total_delta_r <= total_delta_nxt;
    end
  end

  // COUNT STAGE
  // A sum below zero is a credit the sender never charged. The count stops at
  // zero, so the error shows in the assertions and not as a wrapped count.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      use_sum[c]   = DELTA_W'(use_r[c]) + delta_r[c];
      use_under[c] = use_sum[c][DELTA_W-1];
    end
    total_sum   = DELTA_W'(total_r) + total_delta_r;
    total_under = total_sum[DELTA_W-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_r   <= '0;
      total_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (use_under[c]) begin
          use_r[c] <= '0;
        end else if (use_sum[c][BYTE_CNT_W]) begin
          use_r[c] <= '1;
        end else begin
          use_r[c] <= use_sum[c][BYTE_CNT_W-1:0];
        end
      end
      if (total_under) begin
        total_r <= '0;
      end else if (total_sum[BYTE_CNT_W]) begin
        total_r <= '1;
      end else begin
        total_r <= total_sum[BYTE_CNT_W-1:0];
      end
    end
  end

  assign o_use   = use_r;
  assign o_total = total_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_use_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) use_under == '0)
  else $error("gtm_adm_count: class use credited below zero");

  a_total_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !total_under)
  else $error("gtm_adm_count: total use credited below zero");

  a_total_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !total_under |-> !total_sum[BYTE_CNT_W])
  else $error("gtm_adm_count: total use above the counter range");

  // The total equals the sum of the classes until a count has been clamped
  logic                  clamped_r;
  logic [BYTE_CNT_W+3:0] use_sum_all;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clamped_r <= 1'b0;
    end else if ((use_under != '0) || total_under) begin
      clamped_r <= 1'b1;
    end
  end

  always_comb begin
    use_sum_all = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      use_sum_all = use_sum_all + (BYTE_CNT_W + 4)'(use_r[c]);
    end
  end

  a_total_is_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !clamped_r |-> use_sum_all == (BYTE_CNT_W + 4)'(total_r))
  else $error("gtm_adm_count: total differs from the sum of the classes");
`endif

endmodule
