// APB registers, counters and interrupt.
module gtm_regs
  import gtm_pkg::*;
  import gtm_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // CONFIGURATION AND STATUS
    output gtm_cfg_t    o_cfg,
    input  gtm_status_t i_status,

    // EVENTS
    input gtm_pfc_port_evt_t i_local_evt,
    input gtm_pfc_port_evt_t i_span_evt,
    input gtm_adm_evt_t      i_l2s_evt,
    input gtm_adm_evt_t      i_s2l_evt,
    input gtm_frame_evt_t    i_ltx_evt,
    input gtm_frame_evt_t    i_stx_evt,
    input gtm_spill_evt_t    i_spill_evt,

    output logic o_irq
);

  // APB
  logic access;
  logic first;
  logic wr_en;
  logic rd_en;
  logic pready_r;
  logic [APB_DATA_W-1:0] prdata_r;
  logic [APB_DATA_W-1:0] prdata_nxt;
  logic pslverr_r;
  logic pslverr_nxt;
  logic hit;
  logic wr_error;
  gtm_word_t rd_value;
  logic plain_read;  // register read outside the counter store

  // CONFIGURATION
  logic cfg_hit;
  logic cfg_wr_error;
  gtm_word_t cfg_rd_data;

  // GLOBAL REGISTERS
  logic glob_hit;
  gtm_word_t glob_rd_data;
  logic [IRQ_CAUSES-1:0] irq_status_r;
  logic [IRQ_CAUSES-1:0] irq_status_nxt;
  logic [IRQ_CAUSES-1:0] irq_enable_r;
  logic [IRQ_CAUSES-1:0] irq_enable_nxt;
  logic [IRQ_CAUSES-1:0] irq_set;
  logic [IRQ_CAUSES-1:0] irq_clear;
  logic irq_r;
  logic clear_all;

  // COUNTERS
  cnt_decode_t cnt_dec;
  logic cnt_hit;
  logic cnt_high;
  logic cnt_read;
  logic cnt_write;
  logic cnt_rd_valid;
  logic [CNT_COUNT_W-1:0] cnt_rd_count;
  gtm_word_t cnt_rd_word;
  logic [CNT_KINDS-1:0][NUM_CLASSES-1:0] evt_hit;
  logic [CNT_KINDS-1:0][LEN_W-1:0] evt_bytes;
  logic active_r;  // a transfer is past its first access cycle

  // HIGH WORD LATCH
  logic [CNT_COUNT_W-APB_DATA_W-1:0] hold_r;
  logic [APB_ADDR_W-1:CNT_CLASS_LSB] hold_addr_r;
  logic hold_valid_r;
  logic hold_hit;
  logic hold_clear;

  // Never counted, l2s admission has no spill path
  /* verilator lint_off UNUSEDSIGNAL */
  logic l2s_spilled_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB HANDSHAKE
  // The first access cycle decodes and performs the transfer. A counter read
  // completes when the counter store returns its count, every other transfer
  // in the next cycle, and PRDATA and PSLVERR come from flops.
  assign access = i_psel && i_penable;
  assign first  = access && !active_r && i_rst_n;
  assign wr_en  = first && i_pwrite;
  assign rd_en  = first && !i_pwrite;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= 1'b0;
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      active_r  <= first || (active_r && !pready_r);
      pready_r  <= (first && !cnt_read) || cnt_rd_valid;
      prdata_r  <= prdata_nxt;
      pslverr_r <= pslverr_nxt;
    end
  end

  assign hit         = cfg_hit || glob_hit || cnt_hit;
  assign wr_error    = (cfg_hit && cfg_wr_error);
  assign rd_value    = cfg_hit ? cfg_rd_data : glob_rd_data;
  assign plain_read  = rd_en && hit && !cnt_hit;
  assign prdata_nxt  = cnt_rd_valid ? cnt_rd_word : (plain_read ? rd_value : '0);
  assign pslverr_nxt = first && (!hit || (i_pwrite && wr_error));

  // Gated so that PREADY is low from the first cycle of reset
  assign o_pready    = pready_r && i_rst_n;
  assign o_prdata    = prdata_r;
  assign o_pslverr   = pslverr_r;

  // CONFIGURATION AND STATUS
  gtm_regs_cfg u_cfg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_en   (wr_en),
      .i_addr    (i_paddr),
      .i_wdata   (i_pwdata),
      .i_strb    (i_pstrb),
      .o_hit     (cfg_hit),
      .o_wr_error(cfg_wr_error),
      .o_rd_data (cfg_rd_data),
      .o_cfg     (o_cfg),
      .i_status  (i_status)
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
  assign cnt_dec = cnt_decode(i_paddr[APB_ADDR_W-1:CNT_CLASS_LSB]);
  assign cnt_hit = cnt_dec.hit && (i_paddr[1:0] == 2'b00);
  assign cnt_high = i_paddr[CNT_HIGH_BIT];
  assign cnt_read = rd_en && cnt_hit;
  assign cnt_write = wr_en && cnt_hit;

  // COUNTER READ DATA
  // The address is still held by the master when the count returns.
  assign hold_hit = hold_valid_r && (hold_addr_r == i_paddr[APB_ADDR_W-1:CNT_CLASS_LSB]);
  assign cnt_rd_word = !cnt_high ? cnt_rd_count[APB_DATA_W-1:0]
                       : (hold_hit ? hold_r : cnt_rd_count[CNT_COUNT_W-1:APB_DATA_W]);

  // HIGH WORD LATCH
  // Only a clear of the latched counter itself releases the latch. A clear of
  // another counter leaves it, so the pair read around it still does not tear.
  assign hold_clear = clear_all || (cnt_write && hold_hit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else if (hold_clear) begin
      hold_valid_r <= 1'b0;
    end else if (cnt_rd_valid && !cnt_high) begin
      hold_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cnt_rd_valid && !cnt_high) begin
      hold_r      <= cnt_rd_count[CNT_COUNT_W-1:APB_DATA_W];
      hold_addr_r <= i_paddr[APB_ADDR_W-1:CNT_CLASS_LSB];
    end
  end

  // COUNTER EVENTS
  function automatic logic [NUM_CLASSES-1:0] class_hit(input logic valid,
                                                       input logic [CLASS_W-1:0] cls);
    return valid ? (NUM_CLASSES'(1) << cls) : '0;
  endfunction

  always_comb begin
    evt_hit = '0;
    evt_bytes = '0;

    // port blocks
    evt_hit[BASE_LOCAL+KIND_RX_FRAMES] =
        class_hit(i_local_evt.rx_frame.valid, i_local_evt.rx_frame.cls);
    evt_hit[BASE_LOCAL+KIND_RX_BYTES] =
        class_hit(i_local_evt.rx_frame.valid, i_local_evt.rx_frame.cls);
    evt_hit[BASE_LOCAL+KIND_TX_FRAMES] = class_hit(i_ltx_evt.valid, i_ltx_evt.cls);
    evt_hit[BASE_LOCAL+KIND_TX_BYTES] = class_hit(i_ltx_evt.valid, i_ltx_evt.cls);
    evt_hit[BASE_LOCAL+KIND_RX_ERR] = class_hit(i_local_evt.rx_err.valid, i_local_evt.rx_err.cls);
    evt_hit[BASE_LOCAL+KIND_RUNT] = class_hit(i_local_evt.runt.valid, i_local_evt.runt.cls);
    evt_hit[BASE_LOCAL+KIND_GIANT] = class_hit(i_local_evt.giant.valid, i_local_evt.giant.cls);
    evt_hit[BASE_LOCAL+KIND_MAC_CTRL] =
        class_hit(i_local_evt.mac_ctrl.valid, i_local_evt.mac_ctrl.cls);
    evt_hit[BASE_LOCAL+KIND_PFC_RX] = i_local_evt.pfc_valid ? i_local_evt.pfc_class : '0;
    evt_hit[BASE_LOCAL+KIND_PFC_TX] = i_local_evt.tx_pfc_valid ? i_local_evt.tx_pfc_class : '0;
    evt_bytes[BASE_LOCAL+KIND_RX_BYTES] = i_local_evt.rx_frame.bytes;
    evt_bytes[BASE_LOCAL+KIND_TX_BYTES] = i_ltx_evt.bytes;

    evt_hit[BASE_SPAN+KIND_RX_FRAMES] =
        class_hit(i_span_evt.rx_frame.valid, i_span_evt.rx_frame.cls);
    evt_hit[BASE_SPAN+KIND_RX_BYTES] =
        class_hit(i_span_evt.rx_frame.valid, i_span_evt.rx_frame.cls);
    evt_hit[BASE_SPAN+KIND_TX_FRAMES] = class_hit(i_stx_evt.valid, i_stx_evt.cls);
    evt_hit[BASE_SPAN+KIND_TX_BYTES] = class_hit(i_stx_evt.valid, i_stx_evt.cls);
    evt_hit[BASE_SPAN+KIND_RX_ERR] = class_hit(i_span_evt.rx_err.valid, i_span_evt.rx_err.cls);
    evt_hit[BASE_SPAN+KIND_RUNT] = class_hit(i_span_evt.runt.valid, i_span_evt.runt.cls);
    evt_hit[BASE_SPAN+KIND_GIANT] = class_hit(i_span_evt.giant.valid, i_span_evt.giant.cls);
    evt_hit[BASE_SPAN+KIND_MAC_CTRL] =
        class_hit(i_span_evt.mac_ctrl.valid, i_span_evt.mac_ctrl.cls);
    evt_hit[BASE_SPAN+KIND_PFC_RX] = i_span_evt.pfc_valid ? i_span_evt.pfc_class : '0;
    evt_hit[BASE_SPAN+KIND_PFC_TX] = i_span_evt.tx_pfc_valid ? i_span_evt.tx_pfc_class : '0;
    evt_bytes[BASE_SPAN+KIND_RX_BYTES] = i_span_evt.rx_frame.bytes;
    evt_bytes[BASE_SPAN+KIND_TX_BYTES] = i_stx_evt.bytes;

    // admission blocks
    evt_hit[BASE_L2S+KIND_ACCEPT_FRAMES] = class_hit(i_l2s_evt.accept.valid, i_l2s_evt.accept.cls);
    evt_hit[BASE_L2S+KIND_ACCEPT_BYTES] = class_hit(i_l2s_evt.accept.valid, i_l2s_evt.accept.cls);
    evt_hit[BASE_L2S+KIND_LOSSY_DROP] =
        class_hit(i_l2s_evt.lossy_drop.valid, i_l2s_evt.lossy_drop.cls);
    evt_hit[BASE_L2S+KIND_OVERRUN_DROP] =
        class_hit(i_l2s_evt.overrun_drop.valid, i_l2s_evt.overrun_drop.cls);
    evt_bytes[BASE_L2S+KIND_ACCEPT_BYTES] = i_l2s_evt.accept.bytes;

    evt_hit[BASE_S2L+KIND_ACCEPT_FRAMES] = class_hit(i_s2l_evt.accept.valid, i_s2l_evt.accept.cls);
    evt_hit[BASE_S2L+KIND_ACCEPT_BYTES] = class_hit(i_s2l_evt.accept.valid, i_s2l_evt.accept.cls);
    evt_hit[BASE_S2L+KIND_LOSSY_DROP] =
        class_hit(i_s2l_evt.lossy_drop.valid, i_s2l_evt.lossy_drop.cls);
    evt_hit[BASE_S2L+KIND_OVERRUN_DROP] =
        class_hit(i_s2l_evt.overrun_drop.valid, i_s2l_evt.overrun_drop.cls);
    evt_hit[BASE_S2L+KIND_SPILL_FRAMES] = class_hit(i_s2l_evt.spilled.valid, i_s2l_evt.spilled.cls);
    evt_hit[BASE_S2L+KIND_SPILL_BYTES] = class_hit(i_s2l_evt.spilled.valid, i_s2l_evt.spilled.cls);
    evt_bytes[BASE_S2L+KIND_ACCEPT_BYTES] = i_s2l_evt.accept.bytes;
    evt_bytes[BASE_S2L+KIND_SPILL_BYTES] = i_s2l_evt.spilled.bytes;

    // deep path
    evt_hit[BASE_DEEP+KIND_REFILL_FRAMES] =
        class_hit(i_spill_evt.refilled.valid, i_spill_evt.refilled.cls);
    evt_hit[BASE_DEEP+KIND_REFILL_BYTES] =
        class_hit(i_spill_evt.refilled.valid, i_spill_evt.refilled.cls);
    evt_hit[BASE_DEEP+KIND_HBM_ERR] = class_hit(i_spill_evt.hbm_err.valid, i_spill_evt.hbm_err.cls);
    evt_hit[BASE_DEEP+KIND_HBM_LOST] = class_hit(i_spill_evt.lost.valid, i_spill_evt.lost.cls);
    evt_hit[BASE_DEEP+KIND_SEG_DROP] =
        class_hit(i_spill_evt.seg_drop.valid, i_spill_evt.seg_drop.cls);
    evt_hit[BASE_HBM_RESP][0] = i_spill_evt.wr_err;
    evt_hit[BASE_HBM_RESP][1] = i_spill_evt.rd_err;
    evt_bytes[BASE_DEEP+KIND_REFILL_BYTES] = i_spill_evt.refilled.bytes;
  end

  assign l2s_spilled_unused = |i_l2s_evt.spilled;

  // COUNTER MAP CHECK
  // Every counter address of the map must decode to its own slot.
  localparam int MAP_COUNTERS = 37;
  localparam gtm_addr_t MAP_ADDR[MAP_COUNTERS] = '{
      ADDR_LOCAL_RX_FRAMES,
      ADDR_LOCAL_RX_BYTES,
      ADDR_LOCAL_TX_FRAMES,
      ADDR_LOCAL_TX_BYTES,
      ADDR_LOCAL_RX_ERR,
      ADDR_LOCAL_RUNT,
      ADDR_LOCAL_GIANT,
      ADDR_LOCAL_MAC_CTRL,
      ADDR_LOCAL_PFC_RX,
      ADDR_LOCAL_PFC_TX,
      ADDR_SPAN_RX_FRAMES,
      ADDR_SPAN_RX_BYTES,
      ADDR_SPAN_TX_FRAMES,
      ADDR_SPAN_TX_BYTES,
      ADDR_SPAN_RX_ERR,
      ADDR_SPAN_RUNT,
      ADDR_SPAN_GIANT,
      ADDR_SPAN_MAC_CTRL,
      ADDR_SPAN_PFC_RX,
      ADDR_SPAN_PFC_TX,
      ADDR_L2S_ACCEPT_FRAMES,
      ADDR_L2S_ACCEPT_BYTES,
      ADDR_L2S_LOSSY_DROP,
      ADDR_L2S_OVERRUN_DROP,
      ADDR_S2L_ACCEPT_FRAMES,
      ADDR_S2L_ACCEPT_BYTES,
      ADDR_S2L_LOSSY_DROP,
      ADDR_S2L_OVERRUN_DROP,
      ADDR_S2L_SPILL_FRAMES,
      ADDR_S2L_SPILL_BYTES,
      ADDR_REFILL_FRAMES,
      ADDR_REFILL_BYTES,
      ADDR_HBM_ERR_FRAMES,
      ADDR_HBM_LOST_FRAMES,
      ADDR_SEG_DROP_FRAMES,
      ADDR_HBM_WR_RESP_ERR,
      ADDR_HBM_RD_RESP_ERR
  };
  localparam int MAP_SLOT[MAP_COUNTERS] = '{
      8 * (BASE_LOCAL + KIND_RX_FRAMES),
      8 * (BASE_LOCAL + KIND_RX_BYTES),
      8 * (BASE_LOCAL + KIND_TX_FRAMES),
      8 * (BASE_LOCAL + KIND_TX_BYTES),
      8 * (BASE_LOCAL + KIND_RX_ERR),
      8 * (BASE_LOCAL + KIND_RUNT),
      8 * (BASE_LOCAL + KIND_GIANT),
      8 * (BASE_LOCAL + KIND_MAC_CTRL),
      8 * (BASE_LOCAL + KIND_PFC_RX),
      8 * (BASE_LOCAL + KIND_PFC_TX),
      8 * (BASE_SPAN + KIND_RX_FRAMES),
      8 * (BASE_SPAN + KIND_RX_BYTES),
      8 * (BASE_SPAN + KIND_TX_FRAMES),
      8 * (BASE_SPAN + KIND_TX_BYTES),
      8 * (BASE_SPAN + KIND_RX_ERR),
      8 * (BASE_SPAN + KIND_RUNT),
      8 * (BASE_SPAN + KIND_GIANT),
      8 * (BASE_SPAN + KIND_MAC_CTRL),
      8 * (BASE_SPAN + KIND_PFC_RX),
      8 * (BASE_SPAN + KIND_PFC_TX),
      8 * (BASE_L2S + KIND_ACCEPT_FRAMES),
      8 * (BASE_L2S + KIND_ACCEPT_BYTES),
      8 * (BASE_L2S + KIND_LOSSY_DROP),
      8 * (BASE_L2S + KIND_OVERRUN_DROP),
      8 * (BASE_S2L + KIND_ACCEPT_FRAMES),
      8 * (BASE_S2L + KIND_ACCEPT_BYTES),
      8 * (BASE_S2L + KIND_LOSSY_DROP),
      8 * (BASE_S2L + KIND_OVERRUN_DROP),
      8 * (BASE_S2L + KIND_SPILL_FRAMES),
      8 * (BASE_S2L + KIND_SPILL_BYTES),
      8 * (BASE_DEEP + KIND_REFILL_FRAMES),
      8 * (BASE_DEEP + KIND_REFILL_BYTES),
      8 * (BASE_DEEP + KIND_HBM_ERR),
      8 * (BASE_DEEP + KIND_HBM_LOST),
      8 * (BASE_DEEP + KIND_SEG_DROP),
      8 * BASE_HBM_RESP,
      8 * BASE_HBM_RESP + 1
  };

  for (genvar i = 0; i < MAP_COUNTERS; i++) begin : g_map_check
    localparam cnt_decode_t DECODED = cnt_decode(MAP_ADDR[i][APB_ADDR_W-1:CNT_CLASS_LSB]);
    if (!DECODED.hit || int'(DECODED.slot) != MAP_SLOT[i]) begin : g_error
      $error("counter at %h decodes to slot %0d", MAP_ADDR[i], DECODED.slot);
    end
  end

  // COUNTER STORE
  gtm_regs_cnt u_cnt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_evt_hit  (evt_hit),
      .i_evt_bytes(evt_bytes),
      .i_req_valid(cnt_read || cnt_write),
      .i_req_clear(i_pwrite),
      .i_req_slot (cnt_dec.slot),
      .i_clear_all(clear_all),
      .o_rd_valid (cnt_rd_valid),
      .o_rd_count (cnt_rd_count)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  property p_no_ready_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_pready;
  endproperty
  a_no_ready_in_reset :
  assert property (p_no_ready_in_reset);

  property p_ready_only_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_pready |-> access;
  endproperty
  a_ready_only_in_access :
  assert property (p_ready_only_in_access);

  property p_one_wait_state;
    @(posedge i_clk) disable iff (!i_rst_n) first && !cnt_read |=> o_pready;
  endproperty
  a_one_wait_state :
  assert property (p_one_wait_state);

  property p_counter_read_waits;
    @(posedge i_clk) disable iff (!i_rst_n) cnt_read |=> !o_pready ##(CNT_READ_WAITS-1) o_pready;
  endproperty
  a_counter_read_waits :
  assert property (p_counter_read_waits);

  property p_count_only_for_read;
    @(posedge i_clk) disable iff (!i_rst_n) cnt_rd_valid |-> access && !i_pwrite && cnt_hit;
  endproperty
  a_count_only_for_read :
  assert property (p_count_only_for_read);

  property p_error_with_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready;
  endproperty
  a_error_with_ready :
  assert property (p_error_with_ready);

  property p_master_setup_first;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> i_psel && i_penable;
  endproperty
  a_master_setup_first :
  assert property (p_master_setup_first);

  // An enable without a select is ignored here, so flag it at the source
  property p_master_enable_selected;
    @(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel;
  endproperty
  a_master_enable_selected :
  assert property (p_master_enable_selected);

  property p_master_enable_drops;
    @(posedge i_clk) disable iff (!i_rst_n) access && o_pready |=> !i_penable;
  endproperty
  a_master_enable_drops :
  assert property (p_master_enable_drops);

  property p_master_holds_access;
    @(posedge i_clk) disable iff (!i_rst_n) access && !o_pready |=> access && $stable(
        i_paddr
    ) && $stable(
        i_pwrite
    ) && $stable(
        i_pwdata
    ) && $stable(
        i_pstrb
    );
  endproperty
  a_master_holds_access :
  assert property (p_master_holds_access);

  property p_read_error_returns_zero;
    @(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_prdata == '0;
  endproperty
  a_read_error_returns_zero :
  assert property (p_read_error_returns_zero);

  property p_irq_follows_status;
    @(posedge i_clk) disable iff (!i_rst_n) ##1 o_irq == $past(
        |(irq_status_r & irq_enable_r)
    );
  endproperty
  a_irq_follows_status :
  assert property (p_irq_follows_status);

  property p_cause_sets_status;
    @(posedge i_clk) disable iff (!i_rst_n) |irq_set |=> (irq_status_r & $past(
        irq_set
    )) == $past(
        irq_set
    );
  endproperty
  a_cause_sets_status :
  assert property (p_cause_sets_status);

  property p_counter_ready_once;
    @(posedge i_clk) disable iff (!i_rst_n) cnt_read |=> !o_pready ##1 !o_pready;
  endproperty
  a_counter_ready_once :
  assert property (p_counter_ready_once);

  property p_one_decode;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel |-> $onehot0(
        {cfg_hit, glob_hit, cnt_hit}
    );
  endproperty
  a_one_decode :
  assert property (p_one_decode);
`endif

endmodule
