// Shadow state of every pool cell, read only by the read-after-write and side-run checks.
module gtm_cell_shadow
  import gtm_pkg::*;
#(
    parameter int NUM_CELLS = POOL_CELLS,
    localparam int IDX_W = $clog2(NUM_CELLS),
    localparam int BANK_ADDR_W = IDX_W - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // BANK PUSHES AND WRITES
    input logic                              i_push_go,
    input logic [IDX_W-1:0]                  i_push_cell,
    input logic [IDX_W-1:0]                  i_alloc_cell,
    input logic [      1:0]                  i_bank_write,
    input logic [      1:0][BANK_ADDR_W-1:0] i_bank_addr,

    // BEATS AND JOINS
    input logic               i_wr_go,
    input logic [  IDX_W-1:0] i_wr_cell,
    input logic               i_wr_side,
    input logic [CLASS_W-1:0] i_wr_class,
    input logic               i_join_go,
    input logic [CLASS_W-1:0] i_join_class,

    // READS
    input logic             i_rd_issue,
    input logic [IDX_W-1:0] i_rd_issue_cell
);

`ifndef SYNTHESIS
  // READ AFTER WRITE
  // A read must find its cell written and no newer write still queued
  logic [NUM_CELLS-1:0]            written_r;
  int                              queued_r   [NUM_CELLS];
  logic [          1:0][IDX_W-1:0] write_cell;

  function automatic int queued_delta(input logic [IDX_W-1:0] which);
    queued_delta = (i_push_go && i_push_cell == which) ? 1 : 0;
    for (int b = 0; b < 2; b++) begin
      if (i_bank_write[b] && write_cell[b] == which) begin
        queued_delta -= 1;
      end
    end
  endfunction

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      write_cell[b] = {i_bank_addr[b], b[0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      for (int i = 0; i < NUM_CELLS; i++) begin
        queued_r[i] <= 0;
      end
    end else begin
      if (i_push_go) begin
        written_r[i_alloc_cell] <= 1'b0;
        queued_r[i_push_cell]   <= queued_r[i_push_cell] + queued_delta(i_push_cell);
      end
      for (int b = 0; b < 2; b++) begin
        if (i_bank_write[b]) begin
          written_r[write_cell[b]] <= 1'b1;
          queued_r[write_cell[b]]  <= queued_r[write_cell[b]] + queued_delta(write_cell[b]);
        end
      end
    end
  end

  // SIDE RUNS
  // A side-run cell is never read before its run joins the class list
  typedef struct packed {
    logic               side;
    logic [CLASS_W-1:0] cls;
    int                 gen;
  } side_mark_t;

  side_mark_t side_mark_r[  NUM_CELLS];
  int         joins_r    [NUM_CLASSES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_CELLS; i++) begin
        side_mark_r[i] <= '0;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        joins_r[c] <= 0;
      end
    end else begin
      if (i_wr_go) begin
        side_mark_r[i_wr_cell] <= '{side: i_wr_side, cls: i_wr_class, gen: joins_r[i_wr_class]};
      end
      if (i_join_go) begin
        joins_r[i_join_class] <= joins_r[i_join_class] + 1;
      end
    end
  end

  a_side_hidden :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_issue && side_mark_r[i_rd_issue_cell].side
    |-> joins_r[side_mark_r[i_rd_issue_cell].cls] > side_mark_r[i_rd_issue_cell].gen)
  else $error("gtm_cell: side-run cell %0d read before its join", i_rd_issue_cell);

  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_issue |-> written_r[i_rd_issue_cell] && queued_r[i_rd_issue_cell] == 0)
  else $error("gtm_cell: read of cell %0d before its write", i_rd_issue_cell);
`endif

endmodule
