// APB registers, counters and interrupt.
module gtm_regs
  import gtm_pkg::*;
  import gtm_regs_pkg::*;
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

  localparam int COUNT_W = 64;
  localparam int BANKS = 23;
  localparam int BANK_FIELDS = 2;  // frames and bytes
  localparam int PFC_GROUPS = 4;  // local RX, local TX, span RX, span TX
  localparam int FLOP_COUNTERS = PFC_GROUPS * NUM_CLASSES + 2;
  localparam int WR_RESP_IDX = PFC_GROUPS * NUM_CLASSES;
  localparam int RD_RESP_IDX = WR_RESP_IDX + 1;
  localparam logic [CNT_ID_W-1:0] NO_ID = '1;  // block 7 does not exist

  typedef logic [CNT_ID_W-1:0] cnt_id_t;

  // BANK TABLE
  // Bank b counts the event bank_evt[b]: frames at BANK_FRAMES_ID[b] and,
  // for two-field banks, client bytes at BANK_BYTES_ID[b].
  localparam cnt_id_t BANK_FRAMES_ID[BANKS] = '{
    cnt_id(ADDR_LOCAL_RX_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_LOCAL_TX_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_LOCAL_RX_ERR[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_LOCAL_RUNT[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_LOCAL_GIANT[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_LOCAL_MAC_CTRL[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_SPAN_RX_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_SPAN_TX_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_SPAN_RX_ERR[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_SPAN_RUNT[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_SPAN_GIANT[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_SPAN_MAC_CTRL[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_L2S_ACCEPT_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_L2S_LOSSY_DROP[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_L2S_OVERRUN_DROP[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_S2L_ACCEPT_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_S2L_LOSSY_DROP[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_S2L_OVERRUN_DROP[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_S2L_SPILL_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_REFILL_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_HBM_ERR_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_HBM_LOST_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_SEG_DROP_FRAMES[APB_ADDR_W-1:CNT_KEY_LSB])
  };

  localparam cnt_id_t BANK_BYTES_ID[BANKS] = '{
    cnt_id(ADDR_LOCAL_RX_BYTES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_LOCAL_TX_BYTES[APB_ADDR_W-1:CNT_KEY_LSB]),
    NO_ID,
    NO_ID,
    NO_ID,
    NO_ID,
    cnt_id(ADDR_SPAN_RX_BYTES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_SPAN_TX_BYTES[APB_ADDR_W-1:CNT_KEY_LSB]),
    NO_ID,
    NO_ID,
    NO_ID,
    NO_ID,
    cnt_id(ADDR_L2S_ACCEPT_BYTES[APB_ADDR_W-1:CNT_KEY_LSB]),
    NO_ID,
    NO_ID,
    cnt_id(ADDR_S2L_ACCEPT_BYTES[APB_ADDR_W-1:CNT_KEY_LSB]),
    NO_ID,
    NO_ID,
    cnt_id(ADDR_S2L_SPILL_BYTES[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_REFILL_BYTES[APB_ADDR_W-1:CNT_KEY_LSB]),
    NO_ID,
    NO_ID,
    NO_ID
  };

  localparam cnt_id_t PFC_ID[PFC_GROUPS] = '{
    cnt_id(ADDR_LOCAL_PFC_RX[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_LOCAL_PFC_TX[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_SPAN_PFC_RX[APB_ADDR_W-1:CNT_KEY_LSB]),
    cnt_id(ADDR_SPAN_PFC_TX[APB_ADDR_W-1:CNT_KEY_LSB])
  };

  // APB
  logic                                  access;
  logic                                  first;
  logic                                  wr_en;
  logic                                  rd_en;
  logic                                  pready_r;
  logic [APB_DATA_W-1:0]                 prdata_r;
  logic [APB_DATA_W-1:0]                 prdata_nxt;
  logic                                  pslverr_r;
  logic                                  pslverr_nxt;
  logic                                  hit;
  logic                                  wr_error;
  gtm_word_t                             rd_value;

  // CONFIGURATION
  logic                                  cfg_hit;
  logic                                  cfg_wr_error;
  gtm_word_t                             cfg_rd_data;

  // GLOBAL REGISTERS
  logic                                  glob_hit;
  gtm_word_t                             glob_rd_data;
  logic [IRQ_CAUSES-1:0]                 irq_status_r;
  logic [IRQ_CAUSES-1:0]                 irq_status_nxt;
  logic [IRQ_CAUSES-1:0]                 irq_enable_r;
  logic [IRQ_CAUSES-1:0]                 irq_enable_nxt;
  logic [IRQ_CAUSES-1:0]                 irq_set;
  logic [IRQ_CAUSES-1:0]                 irq_clear;
  logic                                  irq_r;
  logic                                  clear_all;

  // COUNTER DECODE
  logic                                  cnt_space;
  cnt_key_t                              cnt_key;
  cnt_id_t                               cnt_addr_id;
  logic [CLASS_W-1:0]                    cnt_class;
  logic                                  cnt_high;
  logic                                  cnt_hit;
  logic                                  cnt_match;
  logic [COUNT_W-1:0]                    cnt_value;
  logic                                  cnt_write;

  // COUNTER BANKS
  gtm_frame_evt_t [BANKS-1:0]                                       bank_evt;
  logic [BANKS-1:0][NUM_CLASSES-1:0][BANK_FIELDS-1:0]               bank_clear;
  logic [BANKS-1:0]                                                 bank_rd_en;
  logic [BANKS-1:0][BANK_FIELDS-1:0][COUNT_W-1:0]                   bank_count;

  // FLOP COUNTERS
  logic [FLOP_COUNTERS-1:0][COUNT_W-1:0] flop_count_r;
  logic [FLOP_COUNTERS-1:0][COUNT_W-1:0] flop_count_nxt;
  logic [FLOP_COUNTERS-1:0]              flop_inc;
  logic [FLOP_COUNTERS-1:0]              flop_clear;

  // HIGH WORD LATCH
  logic [COUNT_W-APB_DATA_W-1:0]         hold_r;
  logic [APB_ADDR_W-1:CNT_CLASS_LSB]     hold_addr_r;
  logic                                  hold_valid_r;

  // Never counted: l2s admission has no spill path.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  l2s_spilled_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB HANDSHAKE
  // One wait state: the first access cycle decodes and performs the
  // transfer, and the second completes it from flops.
  assign access = i_psel && i_penable;
  assign first  = access && !pready_r && i_rst_n;
  assign wr_en  = first && i_pwrite;
  assign rd_en  = first && !i_pwrite;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r  <= first;
      prdata_r  <= prdata_nxt;
      pslverr_r <= pslverr_nxt;
    end
  end

  assign hit         = cfg_hit || glob_hit || cnt_hit;
  assign wr_error    = (cfg_hit && cfg_wr_error);
  assign rd_value    = cfg_hit ? cfg_rd_data
                       : (glob_hit ? glob_rd_data : cnt_value[APB_DATA_W-1:0]);
  assign prdata_nxt  = (rd_en && hit) ? rd_value : '0;
  assign pslverr_nxt = first && (!hit || (i_pwrite && wr_error));

  // Gated so that PREADY is low from the first cycle of reset.
  assign o_pready  = pready_r && i_rst_n;
  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;

  // CONFIGURATION AND STATUS
  gtm_regs_cfg u_cfg (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_wr_en    (wr_en),
    .i_addr     (i_paddr),
    .i_wdata    (i_pwdata),
    .i_strb     (i_pstrb),
    .o_hit      (cfg_hit),
    .o_wr_error (cfg_wr_error),
    .o_rd_data  (cfg_rd_data),
    .o_cfg      (o_cfg),
    .i_status   (i_status)
  );

  // GLOBAL REGISTERS
  always_comb begin
    glob_hit       = 1'b1;
    glob_rd_data   = '0;
    irq_clear      = '0;
    irq_enable_nxt = irq_enable_r;
    clear_all      = 1'b0;
    unique case (i_paddr)
      ADDR_IRQ_STATUS: begin
        glob_rd_data = 32'(irq_status_r);
        if (wr_en && i_pstrb[0]) begin
          irq_clear = i_pwdata[IRQ_CAUSES-1:0];
        end
      end
      ADDR_IRQ_ENABLE: begin
        glob_rd_data = 32'(irq_enable_r);
        if (wr_en && i_pstrb[0]) begin
          irq_enable_nxt = i_pwdata[IRQ_CAUSES-1:0];
        end
      end
      ADDR_CNT_CLEAR: begin
        clear_all = wr_en && i_pstrb[0] && i_pwdata[0];
      end
      default: begin
        glob_hit = 1'b0;
      end
    endcase
  end

  // INTERRUPT
  assign irq_set[IRQ_L2S_OVERRUN] = i_l2s_evt.overrun_drop.valid;
  assign irq_set[IRQ_S2L_OVERRUN] = i_s2l_evt.overrun_drop.valid;
  assign irq_set[IRQ_HBM_WR_ERR]  = i_spill_evt.wr_err;
  assign irq_set[IRQ_HBM_RD_ERR]  = i_spill_evt.rd_err || i_spill_evt.hbm_err.valid;
  assign irq_set[IRQ_SEG_DROP]    = i_spill_evt.seg_drop.valid;
  assign irq_set[IRQ_FRAMES_LOST] = i_spill_evt.lost.valid;

  // A cause in the cycle of its clear keeps the bit set.
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // COUNTER DECODE
  assign cnt_key     = i_paddr[APB_ADDR_W-1:CNT_KEY_LSB];
  assign cnt_space   = (i_paddr[1:0] == 2'b00)
                       && ((cnt_key.group == CNT_GROUP_PORTS)
                           || ((cnt_key.group == CNT_GROUP_DEEP) && (cnt_key.block == '0)));
  assign cnt_addr_id = cnt_id(cnt_key);
  assign cnt_class   = i_paddr[CNT_CLASS_LSB+:CLASS_W];
  assign cnt_high    = i_paddr[CNT_HIGH_BIT];
  assign cnt_write   = wr_en && cnt_hit;

  // Every bank reads whenever APB selects one of its counters, so the word
  // is ready in the first access cycle, one cycle after the setup phase. At
  // most one counter matches, so the read data is an OR of the matches.
  always_comb begin
    cnt_hit    = 1'b0;
    cnt_value  = '0;
    bank_rd_en = '0;
    bank_clear = '0;
    flop_clear = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int field = 0; field < BANK_FIELDS; field++) begin
        cnt_match = cnt_space
                    && (cnt_addr_id == ((field == 0) ? BANK_FRAMES_ID[bank] : BANK_BYTES_ID[bank]));
        cnt_hit   |= cnt_match;
        cnt_value |= cnt_match ? bank_count[bank][field] : '0;
        bank_rd_en[bank] |= cnt_match && i_psel;
        bank_clear[bank][cnt_class][field] = cnt_match && wr_en;
      end
    end
    for (int group = 0; group < PFC_GROUPS; group++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cnt_match = cnt_space && (cnt_addr_id == PFC_ID[group]) && (cnt_class == CLASS_W'(c));
        cnt_hit   |= cnt_match;
        cnt_value |= cnt_match ? flop_count_r[group*NUM_CLASSES+c] : '0;
        flop_clear[group*NUM_CLASSES+c] = cnt_match && wr_en;
      end
    end
    cnt_match = cnt_space && (cnt_addr_id == cnt_id(ADDR_HBM_WR_RESP_ERR[APB_ADDR_W-1:CNT_KEY_LSB]))
                && (cnt_class == ADDR_HBM_WR_RESP_ERR[CNT_CLASS_LSB+:CLASS_W]);
    cnt_hit   |= cnt_match;
    cnt_value |= cnt_match ? flop_count_r[WR_RESP_IDX] : '0;
    flop_clear[WR_RESP_IDX] = cnt_match && wr_en;
    cnt_match = cnt_space && (cnt_addr_id == cnt_id(ADDR_HBM_RD_RESP_ERR[APB_ADDR_W-1:CNT_KEY_LSB]))
                && (cnt_class == ADDR_HBM_RD_RESP_ERR[CNT_CLASS_LSB+:CLASS_W]);
    cnt_hit   |= cnt_match;
    cnt_value |= cnt_match ? flop_count_r[RD_RESP_IDX] : '0;
    flop_clear[RD_RESP_IDX] = cnt_match && wr_en;
    if (clear_all) begin
      bank_clear = '1;
      flop_clear = '1;
    end
    if (cnt_high) begin
      if (hold_valid_r && (hold_addr_r == i_paddr[APB_ADDR_W-1:CNT_CLASS_LSB])) begin
        cnt_value[APB_DATA_W-1:0] = hold_r;
      end else begin
        cnt_value[APB_DATA_W-1:0] = cnt_value[COUNT_W-1:APB_DATA_W];
      end
    end
  end

  // HIGH WORD LATCH
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else if (clear_all || cnt_write) begin
      hold_valid_r <= 1'b0;
    end else if (rd_en && cnt_hit && !cnt_high) begin
      hold_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en && cnt_hit && !cnt_high) begin
      hold_r      <= cnt_value[COUNT_W-1:APB_DATA_W];
      hold_addr_r <= i_paddr[APB_ADDR_W-1:CNT_CLASS_LSB];
    end
  end

  // COUNTER BANKS
  assign bank_evt[0]  = i_local_evt.rx_frame;
  assign bank_evt[1]  = i_ltx_evt;
  assign bank_evt[2]  = i_local_evt.rx_err;
  assign bank_evt[3]  = i_local_evt.runt;
  assign bank_evt[4]  = i_local_evt.giant;
  assign bank_evt[5]  = i_local_evt.mac_ctrl;
  assign bank_evt[6]  = i_span_evt.rx_frame;
  assign bank_evt[7]  = i_stx_evt;
  assign bank_evt[8]  = i_span_evt.rx_err;
  assign bank_evt[9]  = i_span_evt.runt;
  assign bank_evt[10] = i_span_evt.giant;
  assign bank_evt[11] = i_span_evt.mac_ctrl;
  assign bank_evt[12] = i_l2s_evt.accept;
  assign bank_evt[13] = i_l2s_evt.lossy_drop;
  assign bank_evt[14] = i_l2s_evt.overrun_drop;
  assign bank_evt[15] = i_s2l_evt.accept;
  assign bank_evt[16] = i_s2l_evt.lossy_drop;
  assign bank_evt[17] = i_s2l_evt.overrun_drop;
  assign bank_evt[18] = i_s2l_evt.spilled;
  assign bank_evt[19] = i_spill_evt.refilled;
  assign bank_evt[20] = i_spill_evt.hbm_err;
  assign bank_evt[21] = i_spill_evt.lost;
  assign bank_evt[22] = i_spill_evt.seg_drop;
  assign l2s_spilled_unused = |i_l2s_evt.spilled;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    if (BANK_BYTES_ID[bank] != NO_ID) begin : g_frames_bytes
      gtm_regs_cnt #(
        .ENTRIES (NUM_CLASSES),
        .FIELDS  (2),
        .INC_W   (LEN_W)
      ) u_cnt (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_evt_valid (bank_evt[bank].valid),
        .i_evt_entry (bank_evt[bank].cls),
        .i_evt_inc   ({bank_evt[bank].bytes, LEN_W'(1)}),
        .i_clear     (bank_clear[bank]),
        .i_rd_en     (bank_rd_en[bank]),
        .i_rd_entry  (cnt_class),
        .o_rd_count  (bank_count[bank])
      );
    end else begin : g_frames
      logic [NUM_CLASSES-1:0][0:0] frames_clear;
      logic [COUNT_W-1:0]          frames_count;

      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_clear
        assign frames_clear[c] = bank_clear[bank][c][0];
      end

      gtm_regs_cnt #(
        .ENTRIES (NUM_CLASSES),
        .FIELDS  (1),
        .INC_W   (1)
      ) u_cnt (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_evt_valid (bank_evt[bank].valid),
        .i_evt_entry (bank_evt[bank].cls),
        .i_evt_inc   (1'b1),
        .i_clear     (frames_clear),
        .i_rd_en     (bank_rd_en[bank]),
        .i_rd_entry  (cnt_class),
        .o_rd_count  (frames_count)
      );

      assign bank_count[bank][0] = frames_count;
      assign bank_count[bank][1] = '0;
    end
  end

  // FLOP COUNTERS
  // PFC counters take up to eight events from one frame in a cycle, so they
  // are flops rather than a bank.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      flop_inc[0*NUM_CLASSES+c] = i_local_evt.pfc_valid && i_local_evt.pfc_class[c];
      flop_inc[1*NUM_CLASSES+c] = i_local_evt.tx_pfc_valid && i_local_evt.tx_pfc_class[c];
      flop_inc[2*NUM_CLASSES+c] = i_span_evt.pfc_valid && i_span_evt.pfc_class[c];
      flop_inc[3*NUM_CLASSES+c] = i_span_evt.tx_pfc_valid && i_span_evt.tx_pfc_class[c];
    end
    flop_inc[WR_RESP_IDX] = i_spill_evt.wr_err;
    flop_inc[RD_RESP_IDX] = i_spill_evt.rd_err;
    for (int idx = 0; idx < FLOP_COUNTERS; idx++) begin
      flop_count_nxt[idx] = (flop_clear[idx] ? '0 : flop_count_r[idx]) + COUNT_W'(flop_inc[idx]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flop_count_r <= '0;
    end else begin
      for (int idx = 0; idx < FLOP_COUNTERS; idx++) begin
        if (flop_inc[idx] || flop_clear[idx]) begin
          flop_count_r[idx] <= flop_count_nxt[idx];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  property p_no_ready_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_pready;
  endproperty
  a_no_ready_in_reset: assert property (p_no_ready_in_reset);

  property p_ready_only_in_access;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_pready |-> access;
  endproperty
  a_ready_only_in_access: assert property (p_ready_only_in_access);

  property p_one_wait_state;
    @(posedge i_clk) disable iff (!i_rst_n)
      access && !o_pready |=> o_pready;
  endproperty
  a_one_wait_state: assert property (p_one_wait_state);

  property p_error_with_ready;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_pslverr |-> o_pready;
  endproperty
  a_error_with_ready: assert property (p_error_with_ready);

  property p_master_setup_first;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable;
  endproperty
  a_master_setup_first: assert property (p_master_setup_first);

  // An enable without a select is ignored here, so flag it at the source
  property p_master_enable_selected;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_penable |-> i_psel;
  endproperty
  a_master_enable_selected: assert property (p_master_enable_selected);

  property p_master_enable_drops;
    @(posedge i_clk) disable iff (!i_rst_n)
      access && o_pready |=> !i_penable;
  endproperty
  a_master_enable_drops: assert property (p_master_enable_drops);

  property p_master_holds_access;
    @(posedge i_clk) disable iff (!i_rst_n)
      access && !o_pready |=> access && $stable(i_paddr) && $stable(i_pwrite)
                              && $stable(i_pwdata) && $stable(i_pstrb);
  endproperty
  a_master_holds_access: assert property (p_master_holds_access);

  property p_read_error_returns_zero;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_pslverr |-> o_prdata == '0;
  endproperty
  a_read_error_returns_zero: assert property (p_read_error_returns_zero);

  property p_irq_follows_status;
    @(posedge i_clk) disable iff (!i_rst_n)
      ##1 o_irq == $past(|(irq_status_r & irq_enable_r));
  endproperty
  a_irq_follows_status: assert property (p_irq_follows_status);

  property p_cause_sets_status;
    @(posedge i_clk) disable iff (!i_rst_n)
      |irq_set |=> (irq_status_r & $past(irq_set)) == $past(irq_set);
  endproperty
  a_cause_sets_status: assert property (p_cause_sets_status);

  property p_one_decode;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_psel |-> $onehot0({cfg_hit, glob_hit, cnt_hit});
  endproperty
  a_one_decode: assert property (p_one_decode);
`endif

endmodule
