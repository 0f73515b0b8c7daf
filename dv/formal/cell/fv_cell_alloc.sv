// Proof harness of one bank allocator: no free cell is lost or handed out twice.
module fv_cell_alloc #(
  parameter int BANK_CELLS = 16,
  parameter int RESERVED = 8,
  parameter int READY_DEPTH = 4,
  localparam int ADDR_W = $clog2(BANK_CELLS),
  localparam int CNT_W = $clog2(BANK_CELLS + 1)
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_take,
  input logic              i_rel_a_valid,
  input logic [ADDR_W-1:0] i_rel_a_addr,
  input logic              i_rel_b_valid,
  input logic [ADDR_W-1:0] i_rel_b_addr
);

  logic              ready_valid;
  logic [ADDR_W-1:0] ready_addr;
  logic [CNT_W-1:0]  free_cells;

  gtm_cell_alloc #(
    .BANK_CELLS  (BANK_CELLS),
    .RESERVED    (RESERVED),
    .READY_DEPTH (READY_DEPTH)
  ) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .o_ready_valid (ready_valid),
    .o_ready_addr  (ready_addr),
    .i_take        (i_take),
    .i_rel_a_valid (i_rel_a_valid),
    .i_rel_a_addr  (i_rel_a_addr),
    .i_rel_b_valid (i_rel_b_valid),
    .i_rel_b_addr  (i_rel_b_addr),
    .o_free_cells  (free_cells)
  );

  // Cells held outside the allocator: the tails at reset, then every cell
  // taken and not yet released.
  logic                  init_r = 1'b1;
  logic [BANK_CELLS-1:0] held_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      for (int i = 0; i < BANK_CELLS; i++) begin
        held_r[i] <= (i < RESERVED - READY_DEPTH);
      end
    end else begin
      for (int i = 0; i < BANK_CELLS; i++) begin
        if (i_take && ready_addr == ADDR_W'(i)) begin
          held_r[i] <= 1'b1;
        end
        if ((i_rel_a_valid && i_rel_a_addr == ADDR_W'(i))
            || (i_rel_b_valid && i_rel_b_addr == ADDR_W'(i))) begin
          held_r[i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_take || ready_valid);
      assume (!i_rel_a_valid || held_r[i_rel_a_addr]);
      assume (!i_rel_b_valid || held_r[i_rel_b_addr]);
      assume (!(i_rel_a_valid && i_rel_b_valid) || i_rel_a_addr != i_rel_b_addr);
      assume (!i_take || !i_rel_a_valid || i_rel_a_addr != ready_addr);
      assume (!i_take || !i_rel_b_valid || i_rel_b_addr != ready_addr);
    end
  end

  // Every cell is in exactly one place: held outside, free in the bitmap or
  // once in the ready queue. These also make the proof inductive.
  localparam int RQ_PTR_W = $clog2(READY_DEPTH);

  logic [BANK_CELLS-1:0][2:0] copies;
  logic [RQ_PTR_W-1:0]        rq_offset;

  always_comb begin
    rq_offset = '0;
    for (int i = 0; i < BANK_CELLS; i++) begin
      copies[i] = 3'(held_r[i]) + 3'(u_dut.bitmap_r[i / 4][i % 4]);
      for (int e = 0; e < READY_DEPTH; e++) begin
        rq_offset = RQ_PTR_W'(e) - u_dut.rq_rd_ptr_r;
        if ({1'b0, rq_offset} < u_dut.rq_count_r
            && u_dut.rq_mem_r[e] == ADDR_W'(i)) begin
          copies[i] = copies[i] + 3'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (!ready_valid || !held_r[ready_addr]);
      assert (int'(free_cells) == BANK_CELLS - $countones(held_r));
      assert (int'(u_dut.rq_count_r) + int'(u_dut.s1_valid_r) <= READY_DEPTH);
      assert (u_dut.rq_wr_ptr_r == RQ_PTR_W'(u_dut.rq_rd_ptr_r + u_dut.rq_count_r));
      for (int i = 0; i < BANK_CELLS; i++) begin
        assert (copies[i] == 3'd1);
      end
    end
  end

endmodule
