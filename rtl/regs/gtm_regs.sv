// APB registers, counters and interrupt.
module gtm_regs
  import gtm_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // APB
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [3:0]            i_pstrb,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,

  // CONFIGURATION AND STATUS
  output gtm_cfg_t              o_cfg,
  input  gtm_status_t           i_status,

  // EVENTS
  input  gtm_pfc_port_evt_t     i_local_evt,
  input  gtm_pfc_port_evt_t     i_span_evt,
  input  gtm_adm_evt_t          i_l2s_evt,
  input  gtm_adm_evt_t          i_s2l_evt,
  input  gtm_frame_evt_t        i_ltx_evt,
  input  gtm_frame_evt_t        i_stx_evt,
  input  gtm_spill_evt_t        i_spill_evt,

  output logic                  o_irq
);

endmodule
