// Dynamic thresholds and XOFF/XON hysteresis for every class.
module gtm_adm_eval
  import gtm_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic [NUM_CLASSES-1:0]                 i_lossless,
    input  logic [NUM_CLASSES-1:0][   ALPHA_W-1:0] i_alpha,
    input  logic [ BYTE_CNT_W-1:0]                 i_xon_delta,
    input  logic [ BYTE_CNT_W-1:0]                 i_shared,      // S
    input  logic [ BYTE_CNT_W-1:0]                 i_shared_xon,  // S - XON_DELTA
    input  logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] i_use,
    input  logic [ BYTE_CNT_W-1:0]                 i_total,
    output logic [NUM_CLASSES-1:0]                 o_xoff,
    output logic [NUM_CLASSES-1:0]                 o_over         // U[c] >= T[c]
);

  // Alpha is at most 8, so a threshold needs three bits above the count
  localparam int ALPHA_SHIFT_MAX = 3;
  localparam int ALPHA_ONE = 6;  // code of alpha = 1
  localparam int ALPHA_TOP = 9;
  localparam int THR_W = BYTE_CNT_W + ALPHA_SHIFT_MAX;
  localparam int DIFF_W = BYTE_CNT_W + 1;

  // STAGE 1: FREE SHARED SPACE
  logic [     DIFF_W-1:0]                 free_diff;
  logic [ BYTE_CNT_W-1:0]                 free_r;
  logic                                   full_r;  // U >= S
  logic                                   below_r;  // U < S - XON_DELTA
  logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] use_d1_r;

  assign free_diff = DIFF_W'(i_shared) - DIFF_W'(i_total);

  // The threshold stages are data and run in reset too, so they hold the
  // reset counts when a reset of at least 10 cycles ends. Resetting them to
  // zero instead would raise XOFF on an empty pool.
  always_ff @(posedge i_clk) begin
    free_r   <= free_diff[DIFF_W-1] ? '0 : free_diff[BYTE_CNT_W-1:0];
    full_r   <= (i_total >= i_shared);
    below_r  <= (i_total < i_shared_xon);
    use_d1_r <= i_use;
  end

  // STAGE 2: THRESHOLDS
  logic [NUM_CLASSES-1:0][     THR_W-1:0] thr;
  logic [NUM_CLASSES-1:0][       THR_W:0] thr_xon_diff;
  logic [NUM_CLASSES-1:0][     THR_W-1:0] thr_r;
  logic [NUM_CLASSES-1:0][     THR_W-1:0] thr_xon_r;
  logic                                   full_d_r;
  logic                                   below_d_r;
  logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] use_d2_r;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [ALPHA_W-1:0] code;
      code = (i_alpha[c] > ALPHA_W'(ALPHA_TOP)) ? ALPHA_W'(ALPHA_TOP) : i_alpha[c];
      if (code < ALPHA_W'(ALPHA_ONE)) begin
        thr[c] = THR_W'(free_r) >> (ALPHA_W'(ALPHA_ONE) - code);
      end else begin
        thr[c] = THR_W'(free_r) << (code - ALPHA_W'(ALPHA_ONE));
      end
      thr_xon_diff[c] = (THR_W + 1)'(thr[c]) - (THR_W + 1)'(i_xon_delta);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      thr_r[c]     <= thr[c];
      thr_xon_r[c] <= thr_xon_diff[c][THR_W] ? '0 : thr_xon_diff[c][THR_W-1:0];
    end
    full_d_r  <= full_r;
    below_d_r <= below_r;
    use_d2_r  <= use_d1_r;
  end

  // STAGE 3: COMPARE AND HYSTERESIS
  logic [NUM_CLASSES-1:0] over;
  logic [NUM_CLASSES-1:0] under;
  logic [NUM_CLASSES-1:0] xoff_nxt;
  logic [NUM_CLASSES-1:0] xoff_r;
  logic [NUM_CLASSES-1:0] over_r;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      over[c]  = (THR_W'(use_d2_r[c]) >= thr_r[c]);
      under[c] = (THR_W'(use_d2_r[c]) < thr_xon_r[c]);
      if (!i_lossless[c]) begin
        xoff_nxt[c] = 1'b0;
      end else if (over[c] || full_d_r) begin
        xoff_nxt[c] = 1'b1;
      end else if (under[c] && below_d_r) begin
        xoff_nxt[c] = 1'b0;
      end else begin
        xoff_nxt[c] = xoff_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_r <= '0;
      over_r <= '0;
    end else begin
      xoff_r <= xoff_nxt;
      over_r <= over;
    end
  end

  assign o_xoff = xoff_r;
  assign o_over = over_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_assert
    a_full_xoff :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      full_d_r && i_lossless[c] |-> xoff_nxt[c])
    else $error("gtm_adm_eval: shared pool full but class %0d stays XON", c);

    a_over_xoff :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      over[c] && i_lossless[c] |-> xoff_nxt[c])
    else $error("gtm_adm_eval: class %0d at its threshold stays XON", c);

    a_xon_below :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xoff_r[c] && !xoff_nxt[c] && i_lossless[c] |-> under[c] && below_d_r)
    else $error("gtm_adm_eval: class %0d XON above the XON level", c);

    a_lossy_xon :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_lossless[c] |=> !xoff_r[c])
    else $error("gtm_adm_eval: XOFF on lossy class %0d", c);
  end
`endif

endmodule
