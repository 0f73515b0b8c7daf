// Spill and refill engine between pool B and the HBM rings.
module gtm_spill
  import gtm_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  gtm_spill_cfg_t                         i_cfg,
  input  logic [NUM_CLASSES-1:0]                 i_spill_mode,

  // FROM ADMISSION (never waits)
  input  logic                                   i_in_valid,
  input  gtm_beat_t                              i_in_beat,
  output logic                                   o_room,
  output gtm_charge_ret_t                        o_ret,

  // POOL B, WRITER 1
  output logic                                   o_pb_valid,
  input  logic                                   i_pb_ready,
  output gtm_beat_t                              o_pb_beat,
  input  gtm_frame_evt_t                         i_pb_append,
  input  logic signed [AVAIL_W-1:0]              i_pb_avail,
  input  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] i_pb_class_cells,
  output logic [CELL_CNT_W-1:0]                  o_pb_resv,

  // AXI4 MASTER TOWARD HBM
  output logic                                   o_hbm_awvalid,
  input  logic                                   i_hbm_awready,
  output logic [HBM_ID_W-1:0]                    o_hbm_awid,
  output logic [HBM_ADDR_W-1:0]                  o_hbm_awaddr,
  output logic [7:0]                             o_hbm_awlen,
  output logic [2:0]                             o_hbm_awsize,
  output logic [1:0]                             o_hbm_awburst,
  output logic                                   o_hbm_wvalid,
  input  logic                                   i_hbm_wready,
  output logic [DATA_W-1:0]                      o_hbm_wdata,
  output logic [KEEP_W-1:0]                      o_hbm_wstrb,
  output logic                                   o_hbm_wlast,
  input  logic                                   i_hbm_bvalid,
  output logic                                   o_hbm_bready,
  input  logic [HBM_ID_W-1:0]                    i_hbm_bid,
  input  logic [1:0]                             i_hbm_bresp,
  output logic                                   o_hbm_arvalid,
  input  logic                                   i_hbm_arready,
  output logic [HBM_ID_W-1:0]                    o_hbm_arid,
  output logic [HBM_ADDR_W-1:0]                  o_hbm_araddr,
  output logic [7:0]                             o_hbm_arlen,
  output logic [2:0]                             o_hbm_arsize,
  output logic [1:0]                             o_hbm_arburst,
  input  logic                                   i_hbm_rvalid,
  output logic                                   o_hbm_rready,
  input  logic [HBM_ID_W-1:0]                    i_hbm_rid,
  input  logic [DATA_W-1:0]                      i_hbm_rdata,
  input  logic [1:0]                             i_hbm_rresp,
  input  logic                                   i_hbm_rlast,

  // STATUS AND EVENTS
  output logic [SEG_CNT_W-1:0]                   o_seg_used,
  output logic                                   o_clk_en,
  output gtm_spill_evt_t                         o_evt
);

endmodule
