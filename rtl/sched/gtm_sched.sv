// Egress scheduler for one transmit port.
module gtm_sched
  import gtm_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  gtm_port_cfg_t          i_port_cfg,
  input  gtm_rate_e              i_rate,
  input  logic [NUM_CLASSES-1:0] i_pause,

  // CELL POOL READER
  input  logic [NUM_CLASSES-1:0] i_class_ready,
  output logic                   o_deq_valid,
  output logic [CLASS_W-1:0]     o_deq_class,
  input  logic                   i_deq_ready,
  output logic                   o_rd_en,
  input  logic                   i_rd_valid,
  input  gtm_beat_t              i_rd_beat,

  // CREDIT TO ADMISSION
  output gtm_frame_evt_t         o_charge,

  // TRANSMIT STREAM TOWARD PFC INSERTION
  output logic                   o_tx_valid,
  input  logic                   i_tx_ready,
  output gtm_beat_t              o_tx_beat
);

endmodule
