// Configuration and status registers of gtm_regs.
module gtm_regs_cfg
  import gtm_pkg::*;
  import gtm_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER ACCESS
    input  logic            i_wr_en,     // first access cycle of a write
    input  gtm_addr_t       i_addr,
    input  gtm_word_t       i_wdata,
    input  logic      [3:0] i_strb,
    output logic            o_hit,       // address is a register of this block
    output logic            o_wr_error,  // write refused, valid with o_hit
    output gtm_word_t       o_rd_data,

    // UNITS
    output gtm_cfg_t    o_cfg,
    input  gtm_status_t i_status
);

  localparam int PORTS = 2;
  localparam int WORD_BYTES = APB_DATA_W / 8;
  localparam int CLASS_IDX_LSB = $clog2(WORD_BYTES);
  localparam int BLOCK_LSB = 8;  // register blocks are 256 bytes apart
  localparam int PCP_SLOT_W = 4;
  localparam int RATE_W = $bits(gtm_rate_e);
  localparam gtm_addr_t ARRAY_LAST = gtm_addr_t'(WORD_BYTES * (NUM_CLASSES - 1));

  gtm_cfg_t                    cfg_r;
  gtm_cfg_t                    cfg_nxt;
  gtm_port_cfg_t [  PORTS-1:0] port_cfg;
  gtm_port_cfg_t [  PORTS-1:0] port_cfg_nxt;
  logic                        hit;
  logic                        read_only;
  logic                        refused;
  gtm_word_t                   current;
  gtm_word_t                   merged;
  logic          [CLASS_W-1:0] index;
  logic                        spilling;
  logic                        port;  // 0 local, 1 span
  logic                        aligned;

  assign port_cfg[0] = cfg_r.local_port;
  assign port_cfg[1] = cfg_r.span_port;
  assign index = i_addr[CLASS_IDX_LSB+:CLASS_W];
  // A class that has handed over still has ring data while its spill bit is
  // clear, and the spill clock enable stays high until that data is gone.
  assign spilling = (|i_status.spill_mode) || i_status.spill_clk_en;
  assign aligned = (i_addr[CLASS_IDX_LSB-1:0] == '0);
  assign port = (i_addr[APB_ADDR_W-1:BLOCK_LSB] == ADDR_SPAN_PCP_MAP[APB_ADDR_W-1:BLOCK_LSB]);

  // DECODE, READ AND WRITE
  // current is the register as read. merged is the write under the strobes,
  // and a branch sets refused when merged fails the register's check. An
  // unaligned address inside an array range is dropped after the case.
  always_comb begin
    cfg_nxt      = cfg_r;
    port_cfg_nxt = port_cfg;
    hit          = 1'b1;
    read_only    = 1'b0;
    refused      = 1'b0;
    current      = '0;
    merged       = '0;

    unique case (i_addr) inside
      // GLOBAL
      ADDR_ID: begin
        read_only = 1'b1;
        current   = ID_VALUE;
      end
      ADDR_LOCAL_RATE: begin
        current = 32'(cfg_r.local_rate);
        merged  = merge_strobe(current, i_wdata, i_strb);
        refused = (merged[RATE_W-1:0] > RATE_W'(RATE_100G));
        if (i_wr_en && !refused) begin
          cfg_nxt.local_rate = gtm_rate_e'(merged[RATE_W-1:0]);
        end
      end
      ADDR_QUANTA_STEP: begin
        current = 32'(cfg_r.quanta_step);
        merged  = merge_strobe(current, i_wdata, i_strb);
        refused = (merged[QUANTA_STEP_W-1:0] < QUANTA_STEP_W'(QUANTA_STEP_MIN));
        if (i_wr_en && !refused) begin
          cfg_nxt.quanta_step = merged[QUANTA_STEP_W-1:0];
        end
      end

      // ADMISSION
      ADDR_L2S_LOSSLESS: begin
        current = 32'(cfg_r.l2s.lossless);
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.l2s.lossless = merged[NUM_CLASSES-1:0];
        end
      end
      ADDR_L2S_ALPHA: begin
        current = 32'(cfg_r.l2s.alpha);
        merged  = merge_strobe(current, i_wdata, i_strb);
        refused = !alpha_ok(merged);
        if (i_wr_en && !refused) begin
          cfg_nxt.l2s.alpha = merged;
        end
      end
      ADDR_L2S_POOL_LIMIT: begin
        current = cfg_r.l2s.pool_limit;
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.l2s.pool_limit = merged;
        end
      end
      ADDR_L2S_HEADROOM: begin
        current = cfg_r.l2s.headroom;
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.l2s.headroom = merged;
        end
      end
      ADDR_L2S_XON_DELTA: begin
        current = cfg_r.l2s.xon_delta;
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.l2s.xon_delta = merged;
        end
      end
      ADDR_S2L_LOSSLESS: begin
        current = 32'(cfg_r.s2l.lossless);
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.s2l.lossless = merged[NUM_CLASSES-1:0];
        end
      end
      ADDR_S2L_ALPHA: begin
        current = 32'(cfg_r.s2l.alpha);
        merged  = merge_strobe(current, i_wdata, i_strb);
        refused = !alpha_ok(merged);
        if (i_wr_en && !refused) begin
          cfg_nxt.s2l.alpha = merged;
        end
      end
      ADDR_S2L_POOL_LIMIT: begin
        current = cfg_r.s2l.pool_limit;
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.s2l.pool_limit = merged;
        end
      end
      ADDR_S2L_SPAN_KM: begin
        current = 32'(cfg_r.s2l.span_km);
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.s2l.span_km = merged[SPAN_KM_W-1:0];
        end
      end
      ADDR_S2L_HDRM_EXTRA: begin
        current = cfg_r.s2l.hdrm_extra;
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.s2l.hdrm_extra = merged;
        end
      end
      ADDR_S2L_XON_DELTA: begin
        current = cfg_r.s2l.xon_delta;
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.s2l.xon_delta = merged;
        end
      end

      // DEEP PATH
      ADDR_SPILL_CTRL: begin
        current = 32'(cfg_r.spill.enable);
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.spill.enable = merged[0];
        end
      end
      ADDR_RESERVE_CELLS: begin
        current = 32'(cfg_r.spill.reserve_cells);
        merged  = merge_strobe(current, i_wdata, i_strb);
        refused = (merged[CELL_CNT_W-1:0] < CELL_CNT_W'(RESERVE_CELLS_MIN));
        if (i_wr_en && !refused) begin
          cfg_nxt.spill.reserve_cells = merged[CELL_CNT_W-1:0];
        end
      end
      ADDR_FLUSH_CYCLES: begin
        current = 32'(cfg_r.spill.flush_cycles);
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.spill.flush_cycles = merged[FLUSH_W-1:0];
        end
      end
      ADDR_HBM_BASE_LO: begin
        current = {cfg_r.spill.hbm_base[APB_DATA_W-1:SEG_SHIFT], SEG_SHIFT'(0)};
        merged  = merge_strobe(current, i_wdata, i_strb);
        refused = spilling;
        if (i_wr_en && !refused) begin
          cfg_nxt.spill.hbm_base[APB_DATA_W-1:SEG_SHIFT] = merged[APB_DATA_W-1:SEG_SHIFT];
        end
      end
      ADDR_HBM_BASE_HI: begin
        current = 32'(cfg_r.spill.hbm_base[HBM_ADDR_W-1:APB_DATA_W]);
        merged  = merge_strobe(current, i_wdata, i_strb);
        refused = spilling;
        if (i_wr_en && !refused) begin
          cfg_nxt.spill.hbm_base[HBM_ADDR_W-1:APB_DATA_W] = merged[HBM_ADDR_W-APB_DATA_W-1:0];
        end
      end
      ADDR_SEG_COUNT: begin
        current = 32'(cfg_r.spill.seg_count);
        merged = merge_strobe(current, i_wdata, i_strb);
        refused = spilling || (merged[SEG_CNT_W-1:0] < SEG_CNT_W'(SEG_COUNT_MIN))
                  || (merged[SEG_CNT_W-1:0] > SEG_CNT_W'(SEG_COUNT_MAX))
                  || (merged[SEG_CNT_W-1:0] < i_status.seg_high);
        if (i_wr_en && !refused) begin
          cfg_nxt.spill.seg_count = merged[SEG_CNT_W-1:0];
        end
      end
      [ADDR_SPILL_CELLS : ADDR_SPILL_CELLS + ARRAY_LAST]: begin
        current = 32'(cfg_r.spill.spill_cells[index]);
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          cfg_nxt.spill.spill_cells[index] = merged[CELL_CNT_W-1:0];
        end
      end
      [ADDR_REFILL_CELLS : ADDR_REFILL_CELLS + ARRAY_LAST]: begin
        current = 32'(cfg_r.spill.refill_cells[index]);
        merged  = merge_strobe(current, i_wdata, i_strb);
        refused = (merged[CELL_CNT_W-1:0] < CELL_CNT_W'(REFILL_CELLS_MIN));
        if (i_wr_en && !refused) begin
          cfg_nxt.spill.refill_cells[index] = merged[CELL_CNT_W-1:0];
        end
      end

      // STATUS
      ADDR_PAUSE: begin
        read_only = 1'b1;
        current   = 32'({i_status.span_pause, i_status.local_pause});
      end
      ADDR_XOFF: begin
        read_only = 1'b1;
        current   = 32'({i_status.s2l_xoff, i_status.l2s_xoff});
      end
      ADDR_SPILL_MODE: begin
        read_only = 1'b1;
        current   = 32'({i_status.spill_clk_en, i_status.spill_mode});
      end
      ADDR_SEG_USED: begin
        read_only = 1'b1;
        current   = 32'(i_status.seg_used);
      end
      ADDR_POOL_A_FREE: begin
        read_only = 1'b1;
        current   = 32'(i_status.pool_a_free);
      end
      ADDR_POOL_B_FREE: begin
        read_only = 1'b1;
        current   = 32'(i_status.pool_b_free);
      end
      ADDR_L2S_TOTAL: begin
        read_only = 1'b1;
        current   = i_status.l2s_total;
      end
      ADDR_S2L_TOTAL: begin
        read_only = 1'b1;
        current   = i_status.s2l_total;
      end
      ADDR_S2L_HEADROOM: begin
        read_only = 1'b1;
        current   = i_status.s2l_headroom;
      end
      [ADDR_L2S_USE : ADDR_L2S_USE + ARRAY_LAST]: begin
        read_only = 1'b1;
        current   = i_status.l2s_use[index];
      end
      [ADDR_S2L_USE : ADDR_S2L_USE + ARRAY_LAST]: begin
        read_only = 1'b1;
        current   = i_status.s2l_use[index];
      end
      // PORTS
      ADDR_LOCAL_PCP_MAP, ADDR_SPAN_PCP_MAP: begin
        current = pcp_map_word(port_cfg[port].pcp_map);
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          for (int pcp = 0; pcp < NUM_CLASSES; pcp++) begin
            port_cfg_nxt[port].pcp_map[pcp] = merged[PCP_SLOT_W*pcp+:CLASS_W];
          end
        end
      end
      ADDR_LOCAL_PORT_CTRL, ADDR_SPAN_PORT_CTRL: begin
        current                = '0;
        current[CLASS_W-1:0]   = port_cfg[port].default_class;
        current[PFC_RX_EN_BIT] = port_cfg[port].pfc_rx_en;
        current[PFC_TX_EN_BIT] = port_cfg[port].pfc_tx_en;
        merged                 = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          port_cfg_nxt[port].default_class = merged[CLASS_W-1:0];
          port_cfg_nxt[port].pfc_rx_en     = merged[PFC_RX_EN_BIT];
          port_cfg_nxt[port].pfc_tx_en     = merged[PFC_TX_EN_BIT];
        end
      end
      ADDR_LOCAL_PAUSE_TIME, ADDR_SPAN_PAUSE_TIME: begin
        current = 32'(port_cfg[port].pause_time);
        merged  = merge_strobe(current, i_wdata, i_strb);
        refused = (merged[PAUSE_TIME_W-1:0] < PAUSE_TIME_W'(PAUSE_TIME_MIN));
        if (i_wr_en && !refused) begin
          port_cfg_nxt[port].pause_time = merged[PAUSE_TIME_W-1:0];
        end
      end
      ADDR_LOCAL_SRC_MAC_LO, ADDR_SPAN_SRC_MAC_LO: begin
        current = port_cfg[port].src_mac[APB_DATA_W-1:0];
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          port_cfg_nxt[port].src_mac[APB_DATA_W-1:0] = merged;
        end
      end
      ADDR_LOCAL_SRC_MAC_HI, ADDR_SPAN_SRC_MAC_HI: begin
        current = 32'(port_cfg[port].src_mac[47:APB_DATA_W]);
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          port_cfg_nxt[port].src_mac[47:APB_DATA_W] = merged[47-APB_DATA_W:0];
        end
      end
      ADDR_LOCAL_STRICT, ADDR_SPAN_STRICT: begin
        current = 32'(port_cfg[port].strict);
        merged  = merge_strobe(current, i_wdata, i_strb);
        if (i_wr_en) begin
          port_cfg_nxt[port].strict = merged[NUM_CLASSES-1:0];
        end
      end
      [ADDR_LOCAL_DRR_QUANTUM:ADDR_LOCAL_DRR_QUANTUM+ARRAY_LAST],
      [ADDR_SPAN_DRR_QUANTUM:ADDR_SPAN_DRR_QUANTUM+ARRAY_LAST]: begin
        current = 32'(port_cfg[port].drr_quantum[index]);
        merged  = merge_strobe(current, i_wdata, i_strb);
        refused = (merged[QUANTUM_W-1:0] < QUANTUM_W'(DRR_QUANTUM_MIN));
        if (i_wr_en && !refused) begin
          port_cfg_nxt[port].drr_quantum[index] = merged[QUANTUM_W-1:0];
        end
      end

      default: begin
        hit = 1'b0;
      end
    endcase

    hit = hit && aligned;

    cfg_nxt.local_port = port_cfg_nxt[0];
    cfg_nxt.span_port = port_cfg_nxt[1];
  end

  function automatic gtm_word_t pcp_map_word(input logic [NUM_CLASSES-1:0][CLASS_W-1:0] map);
    gtm_word_t word;
    word = '0;
    for (int pcp = 0; pcp < NUM_CLASSES; pcp++) begin
      word[PCP_SLOT_W*pcp+:CLASS_W] = map[pcp];
    end
    return word;
  endfunction

  function automatic logic alpha_ok(input gtm_word_t word);
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (word[ALPHA_W*c+:ALPHA_W] > ALPHA_W'(ALPHA_CODE_MAX)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic refill_ok(input logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] cells);
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (cells[c] < CELL_CNT_W'(REFILL_CELLS_MIN)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic quantum_ok(input logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] quantum);
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (quantum[c] < QUANTUM_W'(DRR_QUANTUM_MIN)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // REGISTERS
  // Fields without a register (l2s span_km and hdrm_extra, s2l headroom, the
  // hbm_base bits below a segment) keep their zero reset value because no
  // branch writes them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= cfg_reset();
    end else if (i_wr_en && hit && !read_only && !refused) begin
      cfg_r <= cfg_nxt;
    end
  end

  assign o_cfg      = cfg_r;
  assign o_hit      = hit;
  assign o_wr_error = read_only || refused;
  assign o_rd_data  = current;

`ifndef SYNTHESIS
  // ASSERTIONS
  property p_unused_fields_zero;
    @(posedge i_clk) disable iff (!i_rst_n)
      (cfg_r.l2s.span_km == '0) && (cfg_r.l2s.hdrm_extra == '0) && (cfg_r.s2l.headroom == '0)
      && (cfg_r.spill.hbm_base[SEG_SHIFT-1:0] == '0);
  endproperty
  a_unused_fields_zero :
  assert property (p_unused_fields_zero);

  property p_checked_fields_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (cfg_r.local_rate <= RATE_100G)
      && (cfg_r.quanta_step >= QUANTA_STEP_W'(QUANTA_STEP_MIN))
      && (cfg_r.local_port.pause_time >= PAUSE_TIME_W'(PAUSE_TIME_MIN))
      && (cfg_r.span_port.pause_time >= PAUSE_TIME_W'(PAUSE_TIME_MIN))
      && (cfg_r.spill.seg_count >= SEG_CNT_W'(SEG_COUNT_MIN))
      && (cfg_r.spill.seg_count <= SEG_CNT_W'(SEG_COUNT_MAX))
      && (cfg_r.spill.reserve_cells >= CELL_CNT_W'(RESERVE_CELLS_MIN))
      && refill_ok(
        cfg_r.spill.refill_cells
    ) && quantum_ok(
        cfg_r.local_port.drr_quantum
    ) && quantum_ok(
        cfg_r.span_port.drr_quantum
    ) && alpha_ok(
        cfg_r.l2s.alpha
    ) && alpha_ok(
        cfg_r.s2l.alpha
    );
  endproperty
  a_checked_fields_in_range :
  assert property (p_checked_fields_in_range);

  property p_ring_area_held_while_spilling;
    @(posedge i_clk) disable iff (!i_rst_n) spilling |=> $stable(
        cfg_r.spill.hbm_base
    ) && $stable(
        cfg_r.spill.seg_count
    );
  endproperty
  a_ring_area_held_while_spilling :
  assert property (p_ring_area_held_while_spilling);

  property p_no_change_without_write;
    @(posedge i_clk) disable iff (!i_rst_n) !i_wr_en |=> $stable(
        cfg_r
    );
  endproperty
  a_no_change_without_write :
  assert property (p_no_change_without_write);
`endif

endmodule
