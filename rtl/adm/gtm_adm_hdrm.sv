// Headroom and shared-pool limits of one admission unit.
module gtm_adm_hdrm
  import gtm_pkg::*;
#(
    parameter bit DEEP = 1'b0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Each variant reads only its own headroom fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  gtm_adm_cfg_t                  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [BYTE_CNT_W-1:0] o_headroom,   // H
    output logic         [BYTE_CNT_W-1:0] o_shared,     // S = P - H, floored at zero
    output logic         [BYTE_CNT_W-1:0] o_shared_xon  // S - XON_DELTA, floored at zero
);

  localparam int SUM_W = BYTE_CNT_W + 1;

  logic [BYTE_CNT_W-1:0] headroom_r;
  logic [BYTE_CNT_W-1:0] shared_r;
  logic [BYTE_CNT_W-1:0] shared_xon_r;
  logic [     SUM_W-1:0] shared_diff;
  logic [     SUM_W-1:0] shared_xon_diff;

  // HEADROOM
  // The limit registers are data, not control state. They are loaded in every
  // reset cycle, so they are valid when a reset of at least 10 cycles ends.
  if (DEEP) begin : g_deep
    localparam int STAGES = 3;

    logic [ SPAN_KM_W-1:0] span_km_r;
    logic [BYTE_CNT_W-1:0] extra_r;
    logic                  changed;
    logic [    STAGES-1:0] busy_r;
    logic [     SUM_W-1:0] high_r;  // km x (2^17 - 2^13)
    logic [     SUM_W-1:0] mid_r;  // km x (2^8 + 2^7)
    logic [     SUM_W-1:0] low_r;  // km x 2^2 plus two maximum frames
    logic [     SUM_W-1:0] extra_d_r;
    logic [     SUM_W-1:0] product_r;  // km x 122,500
    logic [     SUM_W-1:0] fixed_r;  // low part plus HDRM_EXTRA
    logic [       SUM_W:0] total;

    // 122,500 = 2^17 - 2^13 - 2^8 - 2^7 + 2^2, two adders a stage
    localparam int KM_TERMS = (1 << 17) - (1 << 13) - (1 << 8) - (1 << 7) + (1 << 2);
    if (KM_TERMS != KM_RTT_BYTES) begin : g_km_check
      $error("gtm_adm_hdrm: shift-and-add terms differ from KM_RTT_BYTES");
    end

    assign changed = (i_cfg.span_km != span_km_r) || (i_cfg.hdrm_extra != extra_r);

    always_ff @(posedge i_clk) begin
      if (changed || !i_rst_n) begin
        span_km_r <= i_cfg.span_km;
        extra_r   <= i_cfg.hdrm_extra;
      end
    end

    // Stage enables, so an idle multiply holds its flops
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r <= '1;
      end else begin
        busy_r <= {busy_r[STAGES-2:0], changed};
      end
    end

    always_ff @(posedge i_clk) begin
      if (busy_r[0] || !i_rst_n) begin
        high_r    <= (SUM_W'(span_km_r) << 17) - (SUM_W'(span_km_r) << 13);
        mid_r     <= (SUM_W'(span_km_r) << 8) + (SUM_W'(span_km_r) << 7);
        low_r     <= (SUM_W'(span_km_r) << 2) + SUM_W'(HDRM_FRAMES_BYTES);
        extra_d_r <= SUM_W'(extra_r);
      end
      if (busy_r[1] || !i_rst_n) begin
        product_r <= high_r - mid_r;
        fixed_r   <= low_r + extra_d_r;
      end
    end

    assign total = (SUM_W + 1)'(product_r) + (SUM_W + 1)'(fixed_r);

    always_ff @(posedge i_clk) begin
      if (busy_r[2] || !i_rst_n) begin
        headroom_r <= (total[SUM_W:BYTE_CNT_W] != '0) ? '1 : total[BYTE_CNT_W-1:0];
      end
    end
  end else begin : g_shallow
    always_ff @(posedge i_clk) begin
      headroom_r <= i_cfg.headroom;
    end
  end

  // SHARED LIMITS
  assign shared_diff     = SUM_W'(i_cfg.pool_limit) - SUM_W'(headroom_r);
  assign shared_xon_diff = SUM_W'(shared_r) - SUM_W'(i_cfg.xon_delta);

  always_ff @(posedge i_clk) begin
    shared_r     <= shared_diff[SUM_W-1] ? '0 : shared_diff[BYTE_CNT_W-1:0];
    shared_xon_r <= shared_xon_diff[SUM_W-1] ? '0 : shared_xon_diff[BYTE_CNT_W-1:0];
  end

  assign o_headroom   = headroom_r;
  assign o_shared     = shared_r;
  assign o_shared_xon = shared_xon_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_shared_le_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_r <= $past(i_cfg.pool_limit))
  else $error("gtm_adm_hdrm: shared pool above the pool limit");
`endif

endmodule
