// Cells of the open ingress frame, released one a cycle if it ends in error.
module gtm_cell_scrap #(
    parameter int DEPTH = 144,  // cells in the longest frame
    parameter int IDX_W = 12,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // CELLS TAKEN BY WRITER 0
    input logic             i_take,
    input logic [IDX_W-1:0] i_take_cell,
    input logic             i_eof,
    input logic             i_err,

    // RELEASES
    output logic             o_rel_valid,
    output logic [IDX_W-1:0] o_rel_cell,
    output logic [CNT_W-1:0] o_held        // cells waiting for release
);

  // The buffer holds the release region (rd_ptr_r to start_ptr_r) followed by
  // the cells of the open frame (start_ptr_r to wr_ptr_r). While the release
  // region is not empty one cell leaves it every cycle and at most one enters
  // the frame region, so the total never grows past one frame and DEPTH cells
  // are enough.
  logic [IDX_W-1:0] mem_r       [DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] start_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_inc;
  logic [CNT_W-1:0] rel_cnt_r;
  logic [CNT_W-1:0] frame_cnt_r;
  logic             pop;
  logic             keep;
  logic             rel_valid_r;
  logic [IDX_W-1:0] rel_cell_r;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign pop        = (rel_cnt_r != '0);
  assign keep       = i_take && i_eof && !i_err;  // the cells went to the class list
  assign wr_ptr_inc = ptr_inc(wr_ptr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r    <= '0;
      start_ptr_r <= '0;
      wr_ptr_r    <= '0;
      rel_cnt_r   <= '0;
      frame_cnt_r <= '0;
      rel_valid_r <= 1'b0;
    end else begin
      rel_valid_r <= pop;
      if (pop) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end

      if (keep) begin
        wr_ptr_r    <= start_ptr_r;
        frame_cnt_r <= '0;
        rel_cnt_r   <= rel_cnt_r - CNT_W'(pop);
      end else if (i_take && i_eof) begin
        wr_ptr_r    <= wr_ptr_inc;
        start_ptr_r <= wr_ptr_inc;
        frame_cnt_r <= '0;
        rel_cnt_r   <= rel_cnt_r + frame_cnt_r + 1'b1 - CNT_W'(pop);
      end else begin
        if (i_take) begin
          wr_ptr_r    <= wr_ptr_inc;
          frame_cnt_r <= frame_cnt_r + 1'b1;
        end
        rel_cnt_r <= rel_cnt_r - CNT_W'(pop);
      end
    end
  end

  // No reset, an entry is read only after it is written
  always_ff @(posedge i_clk) begin
    if (i_take && !keep) begin
      mem_r[wr_ptr_r] <= i_take_cell;
    end
    if (pop) begin
      rel_cell_r <= mem_r[rd_ptr_r];
    end
  end

  assign o_rel_valid = rel_valid_r;
  assign o_rel_cell  = rel_cell_r;
  assign o_held      = rel_cnt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(rel_cnt_r) + int'(frame_cnt_r) <= DEPTH);
  a_frame_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take && !i_eof |-> int'(frame_cnt_r) < DEPTH - 1);
`else
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (int'(rel_cnt_r) + int'(frame_cnt_r) <= DEPTH);
    end
  end
`endif
`endif

endmodule
