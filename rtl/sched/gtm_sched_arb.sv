// Class selection by strict priority over deficit round robin, one choice a cycle.
module gtm_sched_arb
  import gtm_pkg::*;
#(
    parameter int DEFICIT_W = 20
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic [NUM_CLASSES-1:0]                i_strict,
    input logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] i_quantum,
    input logic [NUM_CLASSES-1:0]                i_ready,    // complete frame queued
    input logic [NUM_CLASSES-1:0]                i_eligible, // ready and not paused

    // CHARGE OF A FRAME THAT HAS BEEN READ
    input logic               i_charge_valid,
    input logic [CLASS_W-1:0] i_charge_class,
    input logic [  LEN_W-1:0] i_charge_bytes,

    // REGISTERED CHOICE
    output logic               o_sel_valid,
    output logic [CLASS_W-1:0] o_sel_class
);

  logic signed [DEFICIT_W-1:0] deficit_r[NUM_CLASSES];
  logic signed [DEFICIT_W-1:0] deficit_nxt[NUM_CLASSES];
  logic signed [DEFICIT_W-1:0] deficit_base[NUM_CLASSES];
  logic signed [DEFICIT_W-1:0] deficit_plain[NUM_CLASSES];
  logic signed [DEFICIT_W-1:0] deficit_credit[NUM_CLASSES];
  logic signed [DEFICIT_W-1:0] charge[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] strict_elig;
  logic [NUM_CLASSES-1:0] drr_elig;
  logic [NUM_CLASSES-1:0] drr_credit;  // eligible with a deficit that is not negative
  logic [NUM_CLASSES-1:0] rotated;
  logic [CLASS_W-1:0] turn_r;
  logic [CLASS_W-1:0] turn_nxt;
  logic replenish;
  logic sel_valid_nxt;
  logic [CLASS_W-1:0] sel_class_nxt;
  logic sel_valid_r;
  logic [CLASS_W-1:0] sel_class_r;
  logic [CLASS_W-1:0] rotate_class;  // unsigned, so the sum wraps within the classes
  logic [CLASS_W-1:0] offset;
  logic found;

  // ELIGIBILITY
  always_comb begin
    strict_elig = i_eligible & i_strict;
    drr_elig    = i_eligible & ~i_strict;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      drr_credit[c] = drr_elig[c] && !deficit_r[c][DEFICIT_W-1];
    end
  end

  // Credit vector rotated so bit 0 is the class after the current turn
  always_comb begin
    for (int i = 0; i < NUM_CLASSES; i++) begin
      rotate_class = turn_r + CLASS_W'(i + 1);
      rotated[i]   = drr_credit[rotate_class];
    end
    offset = '0;
    found  = 1'b0;
    for (int i = NUM_CLASSES - 1; i >= 0; i--) begin
      if (rotated[i]) begin
        offset = CLASS_W'(i);
        found  = 1'b1;
      end
    end
  end

  // SELECTION
  always_comb begin
    sel_valid_nxt = 1'b0;
    sel_class_nxt = sel_class_r;
    turn_nxt      = turn_r;
    replenish     = 1'b0;
    if (strict_elig != '0) begin
      sel_valid_nxt = 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (strict_elig[c]) begin
          sel_class_nxt = CLASS_W'(c);
        end
      end
    end else if (drr_credit[turn_r]) begin
      sel_valid_nxt = 1'b1;
      sel_class_nxt = turn_r;
    end else if (found) begin
      sel_valid_nxt = 1'b1;
      sel_class_nxt = turn_r + offset + 1'b1;
      turn_nxt      = sel_class_nxt;
    end else if (drr_elig != '0) begin
      replenish = 1'b1;
    end
  end

  // DEFICITS
  // A class with no queued frame loses its unused credit but keeps a debt.
  // Both sums are formed before the late round decision picks one
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deficit_base[c] = deficit_r[c];
      if (!i_ready[c] && !deficit_r[c][DEFICIT_W-1]) begin
        deficit_base[c] = '0;
      end
      charge[c] = '0;
      // Strict classes never receive a quantum, so they are never charged
      if (i_charge_valid && (i_charge_class == CLASS_W'(c)) && !i_strict[c]) begin
        charge[c] = DEFICIT_W'(i_charge_bytes);
      end
      deficit_plain[c]  = deficit_base[c] - charge[c];
      deficit_credit[c] = deficit_base[c] + DEFICIT_W'(i_quantum[c]) - charge[c];
      deficit_nxt[c]    = (replenish && drr_elig[c]) ? deficit_credit[c] : deficit_plain[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        deficit_r[c] <= '0;
      end
      turn_r      <= '0;
      sel_valid_r <= 1'b0;
      sel_class_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        deficit_r[c] <= deficit_nxt[c];
      end
      turn_r      <= turn_nxt;
      sel_valid_r <= sel_valid_nxt;
      sel_class_r <= sel_class_nxt;
    end
  end

  assign o_sel_valid = sel_valid_r;
  assign o_sel_class = sel_class_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int DEFICIT_LIMIT = 1 << (DEFICIT_W - 2);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_assert
    a_deficit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (deficit_r[c] < DEFICIT_W'(DEFICIT_LIMIT)) && (deficit_r[c] > -DEFICIT_W'(DEFICIT_LIMIT)));

    a_replenish_only_in_debt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replenish && drr_elig[c] |-> deficit_r[c][DEFICIT_W-1]);
  end

  a_sel_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_valid_nxt |-> i_eligible[sel_class_nxt]);

  a_strict_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_valid_nxt && !i_strict[sel_class_nxt] |-> (strict_elig == '0));
`endif

endmodule
