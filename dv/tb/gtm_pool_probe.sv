// Port-level probe of the two-writer cell pool, bound into the block for the deep-path tests.
package gtm_pool_probe_pkg;
  import gtm_pkg::*;

  typedef struct {
    longint cycle;
    int     cls;
    int     avail;     // o_avail_cells in the SOF cycle
    int     free;      // o_free_cells in the SOF cycle
    int     ext_resv;  // i_ext_resv in the SOF cycle
  } sof_t;

  bit     collect = 1'b0;
  sof_t   sofs[$];  // writer-0 SOFs while collecting
  int     least_avail = 1 << 30;
  int     least_free = 1 << 30;
  longint below_zero = 0;  // cycles with o_avail_cells below zero
  int     avail_now = 0;  // o_avail_cells at the last edge
  int     free_now = 0;   // o_free_cells at the last edge
  int     resv_now = 0;   // i_ext_resv at the last edge
  longint cycles = 0;

  function automatic void clear();
    sofs.delete();
    least_avail = 1 << 30;
    least_free  = 1 << 30;
    below_zero  = 0;
    cycles      = 0;
  endfunction
endpackage

module gtm_pool_probe
  import gtm_pkg::*;
#(
  parameter int NUM_WRITERS = 1
) (
  input logic                     i_clk,
  input logic                     i_rst_n,
  input logic                     i_wr0_valid,
  input gtm_beat_t                i_wr0_beat,
  input logic [CELL_CNT_W-1:0]    o_free_cells,
  input logic [CELL_CNT_W-1:0]    i_ext_resv,
  input logic signed [AVAIL_W-1:0] o_avail_cells
);
  import gtm_pool_probe_pkg::*;

  if (NUM_WRITERS == 2) begin : g_pool_b
    always @(posedge i_clk) begin
      if (i_rst_n && collect) begin
        cycles++;
        avail_now = int'(o_avail_cells);
        free_now  = int'(o_free_cells);
        resv_now  = int'(i_ext_resv);
        if (int'(o_avail_cells) < least_avail) least_avail = int'(o_avail_cells);
        if (int'(o_free_cells) < least_free) least_free = int'(o_free_cells);
        if (o_avail_cells < 0) below_zero++;
        if (i_wr0_valid && i_wr0_beat.sof) begin
          sof_t sof;
          sof.cycle    = cycles;
          sof.cls      = int'(i_wr0_beat.cls);
          sof.avail    = int'(o_avail_cells);
          sof.free     = int'(o_free_cells);
          sof.ext_resv = int'(i_ext_resv);
          sofs.push_back(sof);
        end
      end
    end
  end
endmodule

bind gtm_cell gtm_pool_probe #(
  .NUM_WRITERS (NUM_WRITERS)
) u_pool_probe (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_wr0_valid   (i_wr0_valid),
  .i_wr0_beat    (i_wr0_beat),
  .o_free_cells  (o_free_cells),
  .i_ext_resv    (i_ext_resv),
  .o_avail_cells (o_avail_cells)
);
