// Cell pool with per-class linked lists, free lists and one read port.
module gtm_cell
  import gtm_pkg::*;
#(
  parameter int NUM_CELLS = POOL_CELLS,
  parameter int NUM_WRITERS = 1  // 1: pool A, 2: pool B (ingress and unpacker)
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // WRITER 0, INGRESS (never waits, an errored frame is released)
  input  logic                                   i_wr0_valid,
  input  gtm_beat_t                              i_wr0_beat,

  // WRITER 1, UNPACKER (an errored frame is kept and read with its flag)
  input  logic                                   i_wr1_valid,
  output logic                                   o_wr1_ready,
  input  gtm_beat_t                              i_wr1_beat,
  output gtm_frame_evt_t                         o_wr1_append,

  // READER
  input  logic                                   i_deq_valid,
  input  logic [CLASS_W-1:0]                     i_deq_class,
  output logic                                   o_deq_ready,
  input  logic                                   i_rd_en,
  output logic                                   o_rd_valid,
  output gtm_beat_t                              o_rd_beat,

  // OCCUPANCY
  output logic [NUM_CLASSES-1:0]                 o_class_ready,  // a complete frame queued
  output logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_class_cells,
  output logic [CELL_CNT_W-1:0]                  o_free_cells,
  input  logic [CELL_CNT_W-1:0]                  i_ext_resv,     // refill reservation
  output logic signed [AVAIL_W-1:0]              o_avail_cells
);

endmodule
