// Cell conservation, one writer per class and append progress of gtm_cell, bound into every instance.
module gtm_cell_sva
  import gtm_pkg::*;
#(
  parameter int NUM_CELLS = POOL_CELLS,
  parameter int FRAME_CELLS = MAX_FRAME_CELLS,
  parameter int APPEND_BOUND = 24,  // QUEUE_DEPTH * (AGE_LIMIT + 1) of gtm_cell
  localparam int SCRAP_CNT_W = $clog2(FRAME_CELLS + 1)
) (
  input logic                                   i_clk,
  input logic                                   i_rst_n,
  input logic                                   i_wr0_valid,
  input gtm_beat_t                              i_wr0_beat,
  input logic                                   i_wr1_valid,
  input logic                                   o_wr1_ready,
  input gtm_beat_t                              i_wr1_beat,
  input gtm_frame_evt_t                         o_wr1_append,
  input logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_class_cells,
  input logic [CELL_CNT_W-1:0]                  o_free_cells,
  input logic [SCRAP_CNT_W-1:0]                 scrap_held,
  input logic                                   rd_rel_valid,
  input logic                                   scrap_rel_valid,
  input logic                                   append,
  input logic [CLASS_W-1:0]                     append_cls,
  input logic                                   append_writer
);

  localparam int HOLD_W = 8;

  logic wr1_take;
  logic wr_eof;

  assign wr1_take = i_wr1_valid && o_wr1_ready;
  assign wr_eof   = (i_wr0_valid && i_wr0_beat.eof) || (wr1_take && i_wr1_beat.eof);

  // CELL COUNT
  // Free, waiting for release, and in a class (list, open frame and the
  // one unwritten tail cell each class holds).
  int cells_total;

  always_comb begin
    cells_total = int'(o_free_cells) + int'(scrap_held) + int'(rd_rel_valid)
                + int'(scrap_rel_valid);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cells_total += int'(o_class_cells[c]) + 1;
    end
  end

  // FRAMES FROM SOF TO APPEND
  logic [NUM_CLASSES-1:0][HOLD_W-1:0] hold0_r;
  logic [NUM_CLASSES-1:0][HOLD_W-1:0] hold1_r;
  logic [NUM_CLASSES-1:0]             wr1_open_r;
  logic                               wr0_open_r;
  logic [CLASS_W-1:0]                 wr0_cls_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold0_r    <= '0;
      hold1_r    <= '0;
      wr1_open_r <= '0;
      wr0_open_r <= 1'b0;
      wr0_cls_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        hold0_r[c] <= hold0_r[c]
                    + HOLD_W'(i_wr0_valid && i_wr0_beat.sof && i_wr0_beat.cls == CLASS_W'(c))
                    - HOLD_W'(append && !append_writer && append_cls == CLASS_W'(c));
        hold1_r[c] <= hold1_r[c]
                    + HOLD_W'(wr1_take && i_wr1_beat.sof && i_wr1_beat.cls == CLASS_W'(c))
                    - HOLD_W'(append && append_writer && append_cls == CLASS_W'(c));
      end
      if (i_wr0_valid) begin
        wr0_open_r <= !i_wr0_beat.eof;
        wr0_cls_r  <= i_wr0_beat.cls;
      end
      if (wr1_take) begin
        wr1_open_r[i_wr1_beat.cls] <= !i_wr1_beat.eof;
      end
    end
  end

  // APPEND AGES
  // Frames are appended in the order of their EOF beats, so the oldest
  // waiting EOF is the next one appended.
  longint unsigned cycle_r;
  longint unsigned eof_cycle_q[$];
  logic            eof_waiting;
  longint unsigned eof_oldest;

  always_comb begin
    eof_waiting = (eof_cycle_q.size() != 0);
    eof_oldest  = eof_waiting ? eof_cycle_q[0] : cycle_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
      eof_cycle_q.delete();
    end else begin
      cycle_r <= cycle_r + 1;
      if (append && eof_waiting) begin
        void'(eof_cycle_q.pop_front());
      end
      if (wr_eof) begin
        eof_cycle_q.push_back(cycle_r);
      end
    end
  end

  // PROPERTIES
  p_conservation: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cells_total == NUM_CELLS)
  else $error("gtm_cell_sva: %0d cells accounted in a pool of %0d", cells_total, NUM_CELLS);
  p_free_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(o_free_cells) <= NUM_CELLS - NUM_CLASSES)
  else $error("gtm_cell_sva: %0d free cells", o_free_cells);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    p_one_writer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold0_r[c] == '0 || hold1_r[c] == '0)
    else $error("gtm_cell_sva: class %0d held by both writers", c);
    p_open_one_writer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wr0_open_r && wr0_cls_r == CLASS_W'(c) && wr1_open_r[c]))
    else $error("gtm_cell_sva: class %0d open on both writers", c);
  end

  p_wr1_not_on_wr0: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr1_take |-> hold0_r[i_wr1_beat.cls] == '0)
  else $error("gtm_cell_sva: writer-1 beat of class %0d while writer 0 holds it", i_wr1_beat.cls);
  p_append_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    append |-> eof_waiting)
  else $error("gtm_cell_sva: append without a waiting EOF");
  p_append_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eof_waiting |-> cycle_r - eof_oldest <= longint'(APPEND_BOUND))
  else $error("gtm_cell_sva: frame not appended %0d cycles after its EOF", APPEND_BOUND);
  p_wr1_append_follows: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    append && append_writer |=> o_wr1_append.valid && o_wr1_append.cls == $past(append_cls))
  else $error("gtm_cell_sva: writer-1 append not reported");

endmodule
