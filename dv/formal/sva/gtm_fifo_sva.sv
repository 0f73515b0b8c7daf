// Occupancy, handshake and data-order checks of gtm_fifo, bound into every instance.
module gtm_fifo_sva #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  localparam int CNT_W = $clog2(DEPTH + 1)
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_push_valid,
  input logic             o_push_ready,
  input logic [WIDTH-1:0] i_push_data,
  input logic             o_pop_valid,
  input logic             i_pop_ready,
  input logic [WIDTH-1:0] o_pop_data,
  input logic [CNT_W-1:0] o_count
);

  // SHADOW FIFO
  logic [WIDTH-1:0] shadow_r[DEPTH];
  int               head_r;
  int               count_r;
  logic             push;
  logic             pop;

  assign push = i_push_valid && o_push_ready;
  assign pop  = o_pop_valid && i_pop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= 0;
      count_r <= 0;
    end else begin
      if (push) begin
        shadow_r[(head_r + count_r) % DEPTH] <= i_push_data;
      end
      if (pop) begin
        head_r <= (head_r + 1) % DEPTH;
      end
      count_r <= count_r + int'(push) - int'(pop);
    end
  end

  // PROPERTIES
  p_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(o_count) == count_r)
  else $error("gtm_fifo_sva: count %0d, expected %0d", o_count, count_r);
  p_no_overflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= DEPTH && (o_push_ready == (count_r < DEPTH)))
  else $error("gtm_fifo_sva: ready high while full or low with room");
  p_no_underflow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid == (count_r > 0))
  else $error("gtm_fifo_sva: valid high while empty or low with data");
  p_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop |-> o_pop_data == shadow_r[head_r])
  else $error("gtm_fifo_sva: word popped out of order");

endmodule
