// Proof harness of gtm_fifo: occupancy, handshakes and data order.
module fv_fifo #(
  parameter int DEPTH = 4,
  parameter int WIDTH = 4,
  localparam int CNT_W = $clog2(DEPTH + 1)
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_push_valid,
  input logic [WIDTH-1:0] i_push_data,
  input logic             i_pop_ready,
  input logic             i_watch  // pick the word pushed in this cycle
);

  logic             push_ready;
  logic             pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;

  gtm_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_push_valid (i_push_valid),
    .o_push_ready (push_ready),
    .i_push_data  (i_push_data),
    .o_pop_valid  (pop_valid),
    .i_pop_ready  (i_pop_ready),
    .o_pop_data   (pop_data),
    .o_count      (count)
  );

  // SHADOW STATE
  // Checks start after the first reset cycle, because nothing is defined
  // before it.
  logic             reset_seen_r = 1'b0;
  logic [CNT_W:0]   shadow_count_r;
  logic             watch_active_r;
  logic [WIDTH-1:0] watch_data_r;
  logic [CNT_W:0]   watch_ahead_r;  // words to pop before the watched one
  logic             push;
  logic             pop;

  assign push = i_push_valid && push_ready;
  assign pop  = pop_valid && i_pop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r   <= 1'b1;
      shadow_count_r <= '0;
      watch_active_r <= 1'b0;
      watch_ahead_r  <= '0;
    end else begin
      shadow_count_r <= shadow_count_r + (CNT_W + 1)'(push) - (CNT_W + 1)'(pop);
      if (watch_active_r && pop) begin
        if (watch_ahead_r == '0) begin
          watch_active_r <= 1'b0;
        end else begin
          watch_ahead_r <= watch_ahead_r - 1'b1;
        end
      end else if (!watch_active_r && push && i_watch) begin
        watch_active_r <= 1'b1;
        watch_data_r   <= i_push_data;
        watch_ahead_r  <= shadow_count_r - (CNT_W + 1)'(pop);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      a_count: assert ((CNT_W + 1)'(count) == shadow_count_r);
      a_no_overflow: assert (shadow_count_r <= (CNT_W + 1)'(DEPTH));
      a_ready_when_room: assert (push_ready == (shadow_count_r != (CNT_W + 1)'(DEPTH)));
      a_valid_when_data: assert (pop_valid == (shadow_count_r != '0));
      a_watch_inside: assert (!watch_active_r || (watch_ahead_r < shadow_count_r));
      if (watch_active_r && pop && (watch_ahead_r == '0)) begin
        a_order: assert (pop_data == watch_data_r);
      end

      // Invariants for induction: the pointers span the count, and the
      // watched word sits its number of pops past the read pointer.
      a_pointers: assert (int'(u_dut.wr_ptr_r) == (int'(u_dut.rd_ptr_r) + int'(count)) % DEPTH);
      a_watch_stored: assert (!watch_active_r
                              || u_dut.mem_r[(int'(u_dut.rd_ptr_r) + int'(watch_ahead_r)) % DEPTH]
                                 == watch_data_r);
    end
  end

endmodule
