// Register block against its own model of the register map, APB timing, counters and interrupts.
module tb_regs;

  timeunit 1ns;
  timeprecision 100ps;

  import gtm_pkg::*;

  typedef logic [63:0] count_t;
  typedef logic [15:0] addr_t;
  typedef logic [31:0] word_t;

  localparam int CLASSES = 8;
  localparam int KINDS = 36;
  localparam int SLOTS = KINDS * CLASSES;

  // Kind index of each counter, from the counter implementation table
  localparam int K_LOCAL = 0;
  localparam int K_SPAN = 10;
  localparam int K_L2S = 20;
  localparam int K_S2L = 24;
  localparam int K_DEEP = 30;
  localparam int K_HBM_RESP = 35;
  localparam int P_RX_FRAMES = 0;
  localparam int P_RX_BYTES = 1;
  localparam int P_TX_FRAMES = 2;
  localparam int P_TX_BYTES = 3;
  localparam int P_RX_ERR = 4;
  localparam int P_RUNT = 5;
  localparam int P_GIANT = 6;
  localparam int P_MAC_CTRL = 7;
  localparam int P_PFC_RX = 8;
  localparam int P_PFC_TX = 9;
  localparam int A_ACCEPT_FRAMES = 0;
  localparam int A_ACCEPT_BYTES = 1;
  localparam int A_LOSSY_DROP = 2;
  localparam int A_OVERRUN_DROP = 3;
  localparam int A_SPILL_FRAMES = 4;
  localparam int A_SPILL_BYTES = 5;
  localparam int D_REFILL_FRAMES = 0;
  localparam int D_REFILL_BYTES = 1;
  localparam int D_HBM_ERR = 2;
  localparam int D_HBM_LOST = 3;
  localparam int D_SEG_DROP = 4;

  // Register addresses
  localparam addr_t A_ID = 16'h0000;
  localparam addr_t A_LOCAL_RATE = 16'h0004;
  localparam addr_t A_QUANTA_STEP = 16'h0008;
  localparam addr_t A_IRQ_STATUS = 16'h0010;
  localparam addr_t A_IRQ_ENABLE = 16'h0014;
  localparam addr_t A_CNT_CLEAR = 16'h0018;
  localparam addr_t A_LOCAL_PORT = 16'h0100;
  localparam addr_t A_SPAN_PORT = 16'h0200;
  localparam addr_t A_L2S = 16'h0300;
  localparam addr_t A_S2L = 16'h0400;
  localparam addr_t A_SPILL_CTRL = 16'h0500;
  localparam addr_t A_RESERVE_CELLS = 16'h0504;
  localparam addr_t A_FLUSH_CYCLES = 16'h0508;
  localparam addr_t A_HBM_BASE_LO = 16'h050C;
  localparam addr_t A_HBM_BASE_HI = 16'h0510;
  localparam addr_t A_SEG_COUNT = 16'h0514;
  localparam addr_t A_SPILL_CELLS = 16'h0520;
  localparam addr_t A_REFILL_CELLS = 16'h0540;
  localparam addr_t A_STATUS = 16'h0600;
  localparam addr_t A_LOCAL_RX_FRAMES = 16'h1000;
  localparam addr_t A_LOCAL_RX_BYTES = 16'h1040;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  logic              psel = 1'b0;
  logic              penable = 1'b0;
  logic              pwrite = 1'b0;
  addr_t             paddr = '0;
  word_t             pwdata = '0;
  logic [3:0]        pstrb = 4'hF;
  word_t             prdata;
  logic              pready;
  logic              pslverr;
  gtm_cfg_t          cfg;
  gtm_status_t       status = '0;
  gtm_pfc_port_evt_t local_evt = '0;
  gtm_pfc_port_evt_t span_evt = '0;
  gtm_adm_evt_t      l2s_evt = '0;
  gtm_adm_evt_t      s2l_evt = '0;
  gtm_frame_evt_t    ltx_evt = '0;
  gtm_frame_evt_t    stx_evt = '0;
  gtm_spill_evt_t    spill_evt = '0;
  logic              irq;

  gtm_regs u_regs (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_psel      (psel),
    .i_penable   (penable),
    .i_pwrite    (pwrite),
    .i_paddr     (paddr),
    .i_pwdata    (pwdata),
    .i_pstrb     (pstrb),
    .o_prdata    (prdata),
    .o_pready    (pready),
    .o_pslverr   (pslverr),
    .o_cfg       (cfg),
    .i_status    (status),
    .i_local_evt (local_evt),
    .i_span_evt  (span_evt),
    .i_l2s_evt   (l2s_evt),
    .i_s2l_evt   (s2l_evt),
    .i_ltx_evt   (ltx_evt),
    .i_stx_evt   (stx_evt),
    .i_spill_evt (spill_evt),
    .o_irq       (irq)
  );

  // RESULTS
  int errors = 0;
  int checks = 0;
  int reads_checked = 0;
  int nonzero_reads = 0;
  int refused = 0;
  int cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, message);
  endtask

  // REGISTER MAP OF THE MODEL
  typedef enum {
    ACC_NONE,
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO,
    ACC_STATUS,
    ACC_COUNTER
  } access_e;

  typedef enum {
    LIMIT_NONE,
    LIMIT_RATE,
    LIMIT_QUANTA_STEP,
    LIMIT_PAUSE,
    LIMIT_QUANTUM,
    LIMIT_ALPHA,
    LIMIT_RESERVE,
    LIMIT_REFILL,
    LIMIT_SEG_COUNT
  } limit_e;

  typedef struct {
    access_e access;
    word_t   mask;
    word_t   reset;
    limit_e  limit;
    bit      ring;     // refused while the spill unit holds ring data
  } reg_info_t;

  function automatic reg_info_t info(input access_e access, input word_t mask, input word_t reset,
                                     input limit_e limit = LIMIT_NONE, input bit ring = 1'b0);
    reg_info_t result;
    result.access = access;
    result.mask   = mask;
    result.reset  = reset;
    result.limit  = limit;
    result.ring   = ring;
    return result;
  endfunction

  function automatic reg_info_t port_info(input int offset, input word_t mac_lo);
    if (offset >= 16'h20 && offset < 16'h40) return info(ACC_RW, 32'hFFFF, 9216, LIMIT_QUANTUM);
    case (offset)
      16'h00:  return info(ACC_RW, 32'h7777_7777, 32'h7654_3210);
      16'h04:  return info(ACC_RW, 32'h0307, 32'h0300);
      16'h08:  return info(ACC_RW, 32'hFFFF, 32'hFFFF, LIMIT_PAUSE);
      16'h0C:  return info(ACC_RW, 32'hFFFF_FFFF, mac_lo);
      16'h10:  return info(ACC_RW, 32'hFFFF, 32'h0200);
      16'h14:  return info(ACC_RW, 32'hFF, 0);
      default: return info(ACC_NONE, 0, 0);
    endcase
  endfunction

  // Counter slot of an aligned counter address, or -1
  function automatic int counter_slot(input addr_t addr);
    int word;
    int kind;
    if (addr[1:0] != 0) return -1;
    word = int'(addr) & ~4;
    if (word == 16'h2140) return K_HBM_RESP * CLASSES;
    if (word == 16'h2148) return K_HBM_RESP * CLASSES + 1;
    if (word >= 16'h1000 && word < 16'h1280) kind = K_LOCAL + (word - 16'h1000) / 64;
    else if (word >= 16'h1400 && word < 16'h1680) kind = K_SPAN + (word - 16'h1400) / 64;
    else if (word >= 16'h1800 && word < 16'h1900) kind = K_L2S + (word - 16'h1800) / 64;
    else if (word >= 16'h1C00 && word < 16'h1D80) kind = K_S2L + (word - 16'h1C00) / 64;
    else if (word >= 16'h2000 && word < 16'h2140) kind = K_DEEP + (word - 16'h2000) / 64;
    else return -1;
    return kind * CLASSES + (word % 64) / 8;
  endfunction

  function automatic addr_t counter_addr(input int slot);
    int kind = slot / CLASSES;
    int cls = slot % CLASSES;
    if (kind == K_HBM_RESP) return addr_t'(16'h2140 + 8 * cls);
    if (kind >= K_DEEP) return addr_t'(16'h2000 + 64 * (kind - K_DEEP) + 8 * cls);
    if (kind >= K_S2L) return addr_t'(16'h1C00 + 64 * (kind - K_S2L) + 8 * cls);
    if (kind >= K_L2S) return addr_t'(16'h1800 + 64 * (kind - K_L2S) + 8 * cls);
    if (kind >= K_SPAN) return addr_t'(16'h1400 + 64 * (kind - K_SPAN) + 8 * cls);
    return addr_t'(16'h1000 + 64 * kind + 8 * cls);
  endfunction

  function automatic bit slot_mapped(input int slot);
    return slot / CLASSES != K_HBM_RESP || slot % CLASSES < 2;
  endfunction

  function automatic reg_info_t reg_info(input addr_t addr);
    int offset;
    if (addr[1:0] != 0) return info(ACC_NONE, 0, 0);
    if (counter_slot(addr) >= 0) return info(ACC_COUNTER, '1, 0);
    if (addr >= A_LOCAL_PORT && addr < A_LOCAL_PORT + 16'h40)
      return port_info(int'(addr - A_LOCAL_PORT), 32'h1);
    if (addr >= A_SPAN_PORT && addr < A_SPAN_PORT + 16'h40)
      return port_info(int'(addr - A_SPAN_PORT), 32'h2);
    if (addr >= A_SPILL_CELLS && addr < A_SPILL_CELLS + 16'h20)
      return info(ACC_RW, 32'h1FFF, 512);
    if (addr >= A_REFILL_CELLS && addr < A_REFILL_CELLS + 16'h20)
      return info(ACC_RW, 32'h1FFF, 480, LIMIT_REFILL);
    if (addr >= 16'h0640 && addr < 16'h0680) return info(ACC_STATUS, '1, 0);
    case (addr)
      A_ID:            return info(ACC_RO, '1, 32'h4754_4D01);
      A_LOCAL_RATE:    return info(ACC_RW, 32'h3, 2, LIMIT_RATE);
      A_QUANTA_STEP:   return info(ACC_RW, 32'h7FF, 500, LIMIT_QUANTA_STEP);
      A_IRQ_STATUS:    return info(ACC_W1C, 32'h3F, 0);
      A_IRQ_ENABLE:    return info(ACC_RW, 32'h3F, 0);
      A_CNT_CLEAR:     return info(ACC_WO, 32'h1, 0);
      16'h0300:        return info(ACC_RW, 32'hFF, 32'hFF);
      16'h0304:        return info(ACC_RW, '1, 32'h6666_6666, LIMIT_ALPHA);
      16'h0308:        return info(ACC_RW, '1, 3840);
      16'h030C:        return info(ACC_RW, '1, 1280);
      16'h0318:        return info(ACC_RW, '1, 16);
      16'h0400:        return info(ACC_RW, 32'hFF, 32'hFF);
      16'h0404:        return info(ACC_RW, '1, 32'h6666_6666, LIMIT_ALPHA);
      16'h0408:        return info(ACC_RW, '1, 62_000_000);
      16'h0410:        return info(ACC_RW, 32'hFF, 100);
      16'h0414:        return info(ACC_RW, '1, 16_384);
      16'h0418:        return info(ACC_RW, '1, 65_536);
      A_SPILL_CTRL:    return info(ACC_RW, 32'h1, 1);
      A_RESERVE_CELLS: return info(ACC_RW, 32'h1FFF, 432, LIMIT_RESERVE);
      A_FLUSH_CYCLES:  return info(ACC_RW, 32'hFFFF, 256);
      A_HBM_BASE_LO:   return info(ACC_RW, 32'hFFFF_0000, 0, LIMIT_NONE, 1'b1);
      A_HBM_BASE_HI:   return info(ACC_RW, 32'hFF, 0, LIMIT_NONE, 1'b1);
      A_SEG_COUNT:     return info(ACC_RW, 32'h7FF, 1024, LIMIT_SEG_COUNT, 1'b1);
      16'h0600, 16'h0604, 16'h0608, 16'h060C, 16'h0610, 16'h0614, 16'h0618, 16'h061C,
      16'h0620:        return info(ACC_STATUS, '1, 0);
      default:         return info(ACC_NONE, 0, 0);
    endcase
  endfunction

  function automatic bit within_limit(input limit_e limit, input word_t value);
    case (limit)
      LIMIT_RATE:  return value[1:0] != 2'd3;
      LIMIT_QUANTA_STEP: return value[10:0] >= 4;
      LIMIT_PAUSE: return value[15:0] >= 512;
      LIMIT_QUANTUM: return value[15:0] != 0;
      LIMIT_ALPHA: begin
        for (int c = 0; c < CLASSES; c++) if (value[4*c+:4] > 9) return 1'b0;
        return 1'b1;
      end
      LIMIT_RESERVE:   return value[12:0] >= 317;
      LIMIT_REFILL:    return value[12:0] >= 448;
      LIMIT_SEG_COUNT: return value[10:0] >= 9 && value[10:0] <= 1024;
      default:         return 1'b1;
    endcase
  endfunction

  function automatic word_t status_word(input gtm_status_t state, input addr_t addr);
    if (addr >= 16'h0640 && addr < 16'h0660) return state.l2s_use[(addr-16'h0640)/4];
    if (addr >= 16'h0660 && addr < 16'h0680) return state.s2l_use[(addr-16'h0660)/4];
    case (addr)
      16'h0600: return {16'h0, state.span_pause, state.local_pause};
      16'h0604: return {16'h0, state.s2l_xoff, state.l2s_xoff};
      16'h0608: return {23'h0, state.spill_clk_en, state.spill_mode};
      16'h060C: return 32'(state.seg_used);
      16'h0610: return 32'(state.pool_a_free);
      16'h0614: return 32'(state.pool_b_free);
      16'h0618: return state.l2s_total;
      16'h061C: return state.s2l_total;
      default:  return state.s2l_headroom;
    endcase
  endfunction

  // MODEL STATE
  word_t  regs[addr_t];
  count_t counts[SLOTS];
  bit     latch_valid;
  int     latch_slot;
  word_t  latch_bits;
  logic   irq_model;

  task automatic model_reset();
    regs.delete();
    for (int a = 0; a < 16'h0700; a += 4) begin
      reg_info_t entry = reg_info(addr_t'(a));
      if (entry.access inside {ACC_RO, ACC_RW, ACC_W1C, ACC_WO}) regs[addr_t'(a)] = entry.reset;
    end
    foreach (counts[slot]) counts[slot] = '0;
    latch_valid = 1'b0;
    irq_model = 1'b0;
  endtask

  function automatic gtm_port_cfg_t port_cfg(input addr_t base);
    gtm_port_cfg_t port;
    for (int p = 0; p < CLASSES; p++) begin
      port.pcp_map[p] = regs[base][4*p+:3];
      port.drr_quantum[p] = regs[base+16'h20+addr_t'(4*p)][15:0];
    end
    port.default_class = regs[base+16'h04][2:0];
    port.pfc_rx_en = regs[base+16'h04][8];
    port.pfc_tx_en = regs[base+16'h04][9];
    port.pause_time = regs[base+16'h08][15:0];
    port.src_mac = {regs[base+16'h10][15:0], regs[base+16'h0C]};
    port.strict = regs[base+16'h14][7:0];
    return port;
  endfunction

  function automatic gtm_cfg_t expected_cfg();
    gtm_cfg_t result;
    result.local_rate = gtm_rate_e'(regs[A_LOCAL_RATE][1:0]);
    result.quanta_step = regs[A_QUANTA_STEP][10:0];
    result.local_port = port_cfg(A_LOCAL_PORT);
    result.span_port = port_cfg(A_SPAN_PORT);
    result.l2s.lossless = regs[16'h0300][7:0];
    result.s2l.lossless = regs[16'h0400][7:0];
    for (int c = 0; c < CLASSES; c++) begin
      result.l2s.alpha[c] = regs[16'h0304][4*c+:4];
      result.s2l.alpha[c] = regs[16'h0404][4*c+:4];
      result.spill.spill_cells[c] = regs[A_SPILL_CELLS+addr_t'(4*c)][12:0];
      result.spill.refill_cells[c] = regs[A_REFILL_CELLS+addr_t'(4*c)][12:0];
    end
    result.l2s.pool_limit = regs[16'h0308];
    result.l2s.headroom = regs[16'h030C];
    result.l2s.span_km = '0;
    result.l2s.hdrm_extra = '0;
    result.l2s.xon_delta = regs[16'h0318];
    result.s2l.pool_limit = regs[16'h0408];
    result.s2l.headroom = '0;
    result.s2l.span_km = regs[16'h0410][7:0];
    result.s2l.hdrm_extra = regs[16'h0414];
    result.s2l.xon_delta = regs[16'h0418];
    result.spill.enable = regs[A_SPILL_CTRL][0];
    result.spill.reserve_cells = regs[A_RESERVE_CELLS][12:0];
    result.spill.flush_cycles = regs[A_FLUSH_CYCLES][15:0];
    result.spill.hbm_base = {regs[A_HBM_BASE_HI][7:0], regs[A_HBM_BASE_LO][31:16], 16'h0};
    result.spill.seg_count = regs[A_SEG_COUNT][10:0];
    return result;
  endfunction

  // Counter increments of the events presented in this cycle
  count_t     add[SLOTS];
  int         clear_slot[$];
  bit         clear_all;
  logic [5:0] w1c;

  function automatic void port_events(input gtm_pfc_port_evt_t port, input gtm_frame_evt_t tx,
                                      input int base);
    if (port.rx_frame.valid) begin
      add[(base+P_RX_FRAMES)*CLASSES+port.rx_frame.cls] += 1;
      add[(base+P_RX_BYTES)*CLASSES+port.rx_frame.cls] += port.rx_frame.bytes;
    end
    if (tx.valid) begin
      add[(base+P_TX_FRAMES)*CLASSES+tx.cls] += 1;
      add[(base+P_TX_BYTES)*CLASSES+tx.cls] += tx.bytes;
    end
    if (port.rx_err.valid) add[(base+P_RX_ERR)*CLASSES+port.rx_err.cls] += 1;
    if (port.runt.valid) add[(base+P_RUNT)*CLASSES+port.runt.cls] += 1;
    if (port.giant.valid) add[(base+P_GIANT)*CLASSES+port.giant.cls] += 1;
    if (port.mac_ctrl.valid) add[(base+P_MAC_CTRL)*CLASSES+port.mac_ctrl.cls] += 1;
    for (int c = 0; c < CLASSES; c++) begin
      if (port.pfc_valid && port.pfc_class[c]) add[(base+P_PFC_RX)*CLASSES+c] += 1;
      if (port.tx_pfc_valid && port.tx_pfc_class[c]) add[(base+P_PFC_TX)*CLASSES+c] += 1;
    end
  endfunction

  function automatic void adm_events(input gtm_adm_evt_t adm, input int base, input bit deep);
    if (adm.accept.valid) begin
      add[(base+A_ACCEPT_FRAMES)*CLASSES+adm.accept.cls] += 1;
      add[(base+A_ACCEPT_BYTES)*CLASSES+adm.accept.cls] += adm.accept.bytes;
    end
    if (adm.lossy_drop.valid) add[(base+A_LOSSY_DROP)*CLASSES+adm.lossy_drop.cls] += 1;
    if (adm.overrun_drop.valid) add[(base+A_OVERRUN_DROP)*CLASSES+adm.overrun_drop.cls] += 1;
    if (deep && adm.spilled.valid) begin
      add[(base+A_SPILL_FRAMES)*CLASSES+adm.spilled.cls] += 1;
      add[(base+A_SPILL_BYTES)*CLASSES+adm.spilled.cls] += adm.spilled.bytes;
    end
  endfunction

  function automatic void deep_events(input gtm_spill_evt_t deep);
    if (deep.refilled.valid) begin
      add[(K_DEEP+D_REFILL_FRAMES)*CLASSES+deep.refilled.cls] += 1;
      add[(K_DEEP+D_REFILL_BYTES)*CLASSES+deep.refilled.cls] += deep.refilled.bytes;
    end
    if (deep.hbm_err.valid) add[(K_DEEP+D_HBM_ERR)*CLASSES+deep.hbm_err.cls] += 1;
    if (deep.lost.valid) add[(K_DEEP+D_HBM_LOST)*CLASSES+deep.lost.cls] += 1;
    if (deep.seg_drop.valid) add[(K_DEEP+D_SEG_DROP)*CLASSES+deep.seg_drop.cls] += 1;
    if (deep.wr_err) add[K_HBM_RESP*CLASSES] += 1;
    if (deep.rd_err) add[K_HBM_RESP*CLASSES+1] += 1;
  endfunction

  function automatic logic [5:0] irq_causes();
    logic [5:0] cause;
    cause[0] = l2s_evt.overrun_drop.valid;
    cause[1] = s2l_evt.overrun_drop.valid;
    cause[2] = spill_evt.wr_err;
    cause[3] = spill_evt.rd_err || spill_evt.hbm_err.valid;
    cause[4] = spill_evt.seg_drop.valid;
    cause[5] = spill_evt.lost.valid;
    return cause;
  endfunction

  // APB MONITOR AND MODEL UPDATE
  // At each edge the model first compares what the block shows in the
  // closing cycle, then applies that cycle's access, clears and events.
  int     access_cycles = 0;
  bit     rst_seen = 1'b0;
  bit     rst_held = 1'b0;
  bit     expect_valid = 1'b0;
  word_t  expect_rdata;
  bit     expect_err;
  int     expect_waits;
  bit     expect_write;
  addr_t  expect_addr;
  bit     last_err;
  word_t  last_rdata;
  int     last_waits;
  int     transfers = 0;

  function automatic void predict_access();
    reg_info_t entry = reg_info(paddr);
    word_t     merged;
    int        slot;
    expect_valid = 1'b1;
    expect_write = pwrite;
    expect_addr  = paddr;
    expect_rdata = '0;
    expect_err   = 1'b0;
    expect_waits = (entry.access == ACC_COUNTER && !pwrite) ? 4 : 1;
    slot = counter_slot(paddr);
    if (!pwrite) begin
      case (entry.access)
        ACC_NONE:   expect_err = 1'b1;
        ACC_RO, ACC_RW, ACC_W1C: expect_rdata = regs[paddr] & entry.mask;
        ACC_STATUS: expect_rdata = status_word(status, paddr);
        ACC_COUNTER: begin
          if (!paddr[2]) begin
            expect_rdata = counts[slot][31:0];
            latch_valid  = 1'b1;
            latch_slot   = slot;
            latch_bits   = counts[slot][63:32];
          end else if (latch_valid && latch_slot == slot) begin
            expect_rdata = latch_bits;
          end else begin
            expect_rdata = counts[slot][63:32];
          end
        end
        default: ;
      endcase
      return;
    end
    case (entry.access)
      ACC_NONE, ACC_RO, ACC_STATUS: expect_err = 1'b1;
      ACC_COUNTER: clear_slot.push_back(slot);
      ACC_W1C: w1c = 6'(merge(32'h0, pwdata, pstrb) & entry.mask);
      ACC_WO: clear_all = (merge(32'h0, pwdata, pstrb) & entry.mask) != 0;
      ACC_RW: begin
        merged = merge(regs[paddr], pwdata, pstrb) & entry.mask;
        if (!within_limit(entry.limit, merged)) expect_err = 1'b1;
        else if (entry.ring && (status.spill_mode != 0 || status.spill_clk_en)) expect_err = 1'b1;
        else regs[paddr] = merged;
      end
      default: ;
    endcase
  endfunction

  function automatic word_t merge(input word_t old_value, input word_t data, input logic [3:0] strb);
    word_t result = old_value;
    for (int lane = 0; lane < 4; lane++) if (strb[lane]) result[8*lane+:8] = data[8*lane+:8];
    return result;
  endfunction

  always @(posedge clk) begin
    logic [5:0] irq_next;
    gtm_cfg_t   want;
    cycle++;

    if (!rst_n) begin
      if (pready !== 1'b0 && (rst_held || (psel && penable))) fail("PREADY high in reset");
      model_reset();
      rst_seen = 1'b1;
      rst_held = 1'b1;
      access_cycles = 0;
      expect_valid = 1'b0;
    end else if (rst_seen) begin
      rst_held = 1'b0;

      // OUTPUTS OF THE CLOSING CYCLE
      want = expected_cfg();
      checks++;
      if (cfg !== want) fail($sformatf("o_cfg %h, expected %h", cfg, want));
      if (irq !== irq_model) fail($sformatf("o_irq %b, expected %b", irq, irq_model));

      // APB ACCESS
      clear_all = 1'b0;
      w1c = '0;
      clear_slot.delete();
      irq_next = 6'(regs[A_IRQ_STATUS] & regs[A_IRQ_ENABLE]);
      if (psel && penable) begin
        if (access_cycles == 0) predict_access();
        access_cycles++;
        if (pready) begin
          transfers++;
          checks++;
          last_err = pslverr;
          last_rdata = prdata;
          last_waits = access_cycles - 1;
          if (last_waits != expect_waits)
            fail($sformatf("%s %h took %0d wait states, expected %0d", expect_write ? "write" : "read",
                           expect_addr, last_waits, expect_waits));
          if (pslverr !== expect_err)
            fail($sformatf("%s %h PSLVERR %b, expected %b", expect_write ? "write" : "read",
                           expect_addr, pslverr, expect_err));
          if (expect_err) refused++;
          if (!expect_write) begin
            reads_checked++;
            if (expect_rdata != 0) nonzero_reads++;
            if (prdata !== expect_rdata)
              fail($sformatf("read %h returned %h, expected %h", expect_addr, prdata, expect_rdata));
          end
          access_cycles = 0;
          expect_valid = 1'b0;
        end else if (access_cycles > 8) begin
          fail($sformatf("transfer at %h never ends", paddr));
          access_cycles = 0;
        end
      end else if (penable) begin
        access_cycles = 0;
      end

      // CLEARS, THEN THE EVENTS OF THE CYCLE
      foreach (add[slot]) add[slot] = '0;
      port_events(local_evt, ltx_evt, K_LOCAL);
      port_events(span_evt, stx_evt, K_SPAN);
      adm_events(l2s_evt, K_L2S, 1'b0);
      adm_events(s2l_evt, K_S2L, 1'b1);
      deep_events(spill_evt);
      if (clear_all) begin
        foreach (counts[slot]) counts[slot] = '0;
        latch_valid = 1'b0;
      end
      foreach (clear_slot[i]) begin
        counts[clear_slot[i]] = '0;
        if (latch_slot == clear_slot[i]) latch_valid = 1'b0;
      end
      foreach (counts[slot]) counts[slot] += add[slot];

      // INTERRUPT
      regs[A_IRQ_STATUS] = (regs[A_IRQ_STATUS] & ~32'(w1c)) | 32'(irq_causes());
      irq_model = |irq_next;
    end
  end

  // APB MASTER
  // Tasks start and end just after an edge. The cycle in which a transfer is
  // called is its setup phase, so transfers called in a row follow each other
  // with PSEL held high and no idle cycle.
  task automatic next_cycle();
    @(posedge clk);
    #0.1;
  endtask

  task automatic apb(input bit write, input addr_t addr, input word_t data = '0,
                     input logic [3:0] strb = 4'hF);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    next_cycle();
    penable = 1'b1;
    for (int wait_count = 0; wait_count < 12 && !pready; wait_count++) next_cycle();
    next_cycle();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input addr_t addr);
    apb(1'b0, addr);
  endtask

  task automatic apb_write(input addr_t addr, input word_t data, input logic [3:0] strb = 4'hF);
    apb(1'b1, addr, data, strb);
  endtask

  // Low word then high word of a counter, with the model checking both
  task automatic read_counter(input addr_t addr);
    apb_read(addr);
    apb_read(addr + 16'h4);
  endtask

  task automatic expect_refused(input string what, input bit refusal);
    checks++;
    if (last_err !== refusal) fail($sformatf("%s: PSLVERR %b, the case needs %b", what, last_err, refusal));
  endtask

  // The model must predict a count the case can name, or the case does not
  // reach its point.
  task automatic expect_model(input string what, input addr_t addr, input count_t value);
    int slot = counter_slot(addr);
    checks++;
    if (counts[slot] !== value) fail($sformatf("%s: model holds %h, the case needs %h", what, counts[slot], value));
  endtask

  // Counter preset. APB can only clear a counter, so the word is replaced in
  // the simulation model of the counter register file (slot 8k + c) and in
  // the store's own checking copy. The clear first sets the live bit and must
  // have left the fold pipeline, and the slot must be quiet meanwhile.
  task automatic preset_counter(input addr_t addr, input count_t value);
    int slot = counter_slot(addr);
    apb_write(addr, '0);
    repeat (12) next_cycle();
    @(posedge clk);
    u_regs.u_cnt.u_rf.mem[slot] = value;
    u_regs.u_cnt.model_r[slot] = value;
    counts[slot] = value;
    #0.1;
    next_cycle();
  endtask

  // EVENT SOURCES
  // Each source reports at most one event a cycle. A byte source carries one
  // beat a cycle, so after a frame of B bytes its next frame comes
  // ceil(B / 64) cycles later at the earliest.
  localparam int SOURCES = 12;
  int  beats_left[SOURCES];
  int  event_percent = 30;
  int  max_bytes = MAX_FRAME_BYTES;
  bit  one_class = 1'b0;
  bit  random_events = 1'b0;

  function automatic gtm_frame_evt_t frame_event(input int source, input bit byte_source);
    gtm_frame_evt_t frame;
    frame = '0;
    if (beats_left[source] > 1) begin
      beats_left[source]--;
      return frame;
    end
    if ($urandom_range(99) >= event_percent) return frame;
    frame.valid = 1'b1;
    frame.cls = one_class ? CLASS_W'(source) : CLASS_W'($urandom_range(CLASSES - 1));
    frame.bytes = one_class ? LEN_W'(max_bytes) : LEN_W'($urandom_range(max_bytes, 1));
    if (byte_source) beats_left[source] = (int'(frame.bytes) + BEAT_BYTES - 1) / BEAT_BYTES;
    return frame;
  endfunction

  function automatic gtm_frame_evt_t any_event();
    gtm_frame_evt_t frame;
    frame = '0;
    if ($urandom_range(99) >= event_percent) return frame;
    frame.valid = 1'b1;
    frame.cls = one_class ? CLASS_W'(7) : CLASS_W'($urandom_range(CLASSES - 1));
    frame.bytes = LEN_W'($urandom_range(MAX_FRAME_BYTES, 1));
    return frame;
  endfunction

  function automatic gtm_pfc_port_evt_t port_event(input int first_source);
    gtm_pfc_port_evt_t port;
    port.rx_frame = frame_event(first_source, 1'b1);
    port.rx_err = any_event();
    port.runt = any_event();
    port.giant = any_event();
    port.mac_ctrl = any_event();
    port.pfc_valid = $urandom_range(99) < event_percent;
    port.pfc_class = port.pfc_valid ? (one_class ? '1 : CLASSES'($urandom)) : '0;
    port.tx_pfc_valid = $urandom_range(99) < event_percent;
    port.tx_pfc_class = port.tx_pfc_valid ? (one_class ? '1 : CLASSES'($urandom)) : '0;
    return port;
  endfunction

  function automatic gtm_adm_evt_t adm_event(input int first_source);
    gtm_adm_evt_t adm;
    adm.accept = frame_event(first_source, 1'b1);
    adm.lossy_drop = any_event();
    adm.overrun_drop = $urandom_range(99) < 10 ? any_event() : '0;
    adm.spilled = frame_event(first_source + 1, 1'b1);
    return adm;
  endfunction

  task automatic drive_random_events();
    local_evt = port_event(0);
    span_evt = port_event(1);
    ltx_evt = frame_event(2, 1'b1);
    stx_evt = frame_event(3, 1'b1);
    l2s_evt = adm_event(4);
    s2l_evt = adm_event(6);
    spill_evt.refilled = frame_event(8, 1'b1);
    spill_evt.hbm_err = $urandom_range(99) < 20 ? any_event() : '0;
    spill_evt.lost = $urandom_range(99) < 20 ? any_event() : '0;
    spill_evt.seg_drop = $urandom_range(99) < 20 ? any_event() : '0;
    spill_evt.wr_err = $urandom_range(99) < event_percent / 4;
    spill_evt.rd_err = $urandom_range(99) < event_percent / 4;
  endtask

  task automatic quiet_events();
    local_evt = '0;
    span_evt = '0;
    ltx_evt = '0;
    stx_evt = '0;
    l2s_evt = '0;
    s2l_evt = '0;
    spill_evt = '0;
  endtask

  // Status moves under the transfers, in any access cycle
  always @(posedge clk) begin
    #0.05;
    if (random_events) begin
      drive_random_events();
      random_status();
    end
  end

  // One frame on local RX in the current cycle, removed after the next edge
  task automatic local_rx(input int cls, input int bytes);
    local_evt.rx_frame.valid = 1'b1;
    local_evt.rx_frame.cls   = CLASS_W'(cls);
    local_evt.rx_frame.bytes = LEN_W'(bytes);
    next_cycle();
    local_evt.rx_frame.valid = 1'b0;
  endtask

  task automatic local_rx_frames(input int frames, input int first_class, input int classes);
    for (int frame = 0; frame < frames; frame++) begin
      local_rx((first_class + frame % classes) % CLASSES, BEAT_BYTES);
    end
  endtask

  // SETTINGS
  string test;
  int    seed = 1;
  int    cycles = 20000;
  int    hot_slots = 0;        // transfers use only this many counters, 0 for all
  int    clear_percent = 15;
  int    clear_all_percent = 2;
  int    config_percent = 15;
  int    idle_max = 3;

  // RANDOM TRANSFERS
  function automatic int pick_slot();
    int slot;
    do begin
      slot = (hot_slots > 0) ? ($urandom_range(hot_slots - 1) * 37) % SLOTS : $urandom_range(SLOTS - 1);
    end while (!slot_mapped(slot));
    return slot;
  endfunction

  function automatic addr_t pick_register();
    addr_t addr;
    reg_info_t entry;
    do begin
      addr = addr_t'($urandom_range(16'h067C / 4) * 4);
      entry = reg_info(addr);
    end while (entry.access == ACC_NONE && $urandom_range(9) != 0);
    return addr;
  endfunction

  // Values near the limits, so that refused and accepted writes both come up
  function automatic word_t pick_value(input addr_t addr);
    reg_info_t entry = reg_info(addr);
    case (entry.limit)
      LIMIT_QUANTA_STEP: return $urandom_range(1) ? 32'($urandom_range(6, 0)) : $urandom;
      LIMIT_PAUSE:     return 32'($urandom_range(600, 450));
      LIMIT_QUANTUM:   return $urandom_range(1) ? 32'($urandom_range(2, 0)) : $urandom;
      LIMIT_RESERVE:   return 32'($urandom_range(340, 290));
      LIMIT_REFILL:    return 32'($urandom_range(470, 430));
      LIMIT_SEG_COUNT: return $urandom_range(3) == 0 ? 32'($urandom_range(12, 0)) : 32'($urandom_range(1030, 1000));
      LIMIT_ALPHA: begin
        word_t value;
        for (int c = 0; c < CLASSES; c++) value[4*c+:4] = 4'($urandom_range(9 + ($urandom_range(7) == 0)));
        return value;
      end
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [3:0] pick_strobe();
    return $urandom_range(2) == 0 ? 4'($urandom) : 4'hF;
  endfunction

  task automatic random_transfer();
    int choice = $urandom_range(99);
    int slot = pick_slot();
    addr_t addr = counter_addr(slot);
    if (choice < clear_all_percent) begin
      apb_write(A_CNT_CLEAR, $urandom_range(3) == 0 ? $urandom : 32'h1, pick_strobe());
    end else if (choice < clear_all_percent + clear_percent) begin
      apb_write(addr + ($urandom_range(1) ? 16'h4 : 16'h0), $urandom, 4'($urandom));
    end else if (choice < clear_all_percent + clear_percent + config_percent) begin
      addr = pick_register();
      if (addr == A_CNT_CLEAR) addr = A_IRQ_STATUS;
      if ($urandom_range(1)) apb_write(addr, pick_value(addr), pick_strobe());
      else apb_read(addr);
    end else if (choice < 60) begin
      read_counter(addr);
    end else if (choice < 75) begin
      apb_read(addr + 16'h4);
    end else begin
      apb_read(addr);
    end
  endtask

  function automatic void random_status();
    if ($urandom_range(7) == 0) new_status();
  endfunction

  function automatic void new_status();
    status = '0;
    status.local_pause = CLASSES'($urandom);
    status.span_pause = CLASSES'($urandom);
    status.l2s_xoff = CLASSES'($urandom);
    status.s2l_xoff = CLASSES'($urandom);
    status.spill_mode = $urandom_range(1) ? CLASSES'($urandom) : '0;
    status.spill_clk_en = $urandom_range(1);
    for (int c = 0; c < CLASSES; c++) begin
      status.l2s_use[c] = $urandom;
      status.s2l_use[c] = $urandom;
    end
    status.l2s_total = $urandom;
    status.s2l_total = $urandom;
    status.s2l_headroom = $urandom;
    status.pool_a_free = CELL_CNT_W'($urandom);
    status.pool_b_free = CELL_CNT_W'($urandom);
    status.seg_used = SEG_CNT_W'($urandom);
  endfunction

  task automatic run_traffic();
    int start = cycle;
    random_events = 1'b1;
    while (cycle - start < cycles) begin
      random_transfer();
      repeat ($urandom_range(idle_max)) next_cycle();
    end
    random_events = 1'b0;
    next_cycle();
    quiet_events();
  endtask

  task automatic read_all_counters();
    repeat (4) next_cycle();
    for (int slot = 0; slot < SLOTS; slot++) if (slot_mapped(slot)) read_counter(counter_addr(slot));
  endtask

  // Reset for 16 cycles with a transfer held in its access phase, which must
  // not complete, then a transfer whose setup phase is the first cycle after.
  task automatic reset_block();
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b1;
    pwrite  = 1'b1;
    paddr   = A_IRQ_ENABLE;
    pwdata  = '1;
    repeat (16) next_cycle();
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;
  endtask

  // DIRECTED CASES OF THE COUNTER STORE
  // Cycle names follow the counter store's design review: c1 is a setup
  // phase and c2 the first access cycle (F0). The sweep position is read from
  // the store only to place the case, never for an expected value.
  task automatic wait_sweep();
    repeat (SLOTS * 2) next_cycle();
  endtask

  task automatic wait_sweep_at(input int slot);
    while (int'(u_regs.u_cnt.sweep_r) != slot) next_cycle();
  endtask

  task automatic expect_sweep_at(input string what, input int slot);
    checks++;
    if (int'(u_regs.u_cnt.sweep_r) != slot)
      fail($sformatf("%s: sweep offers slot %0d, the case needs %0d", what, u_regs.u_cnt.sweep_r, slot));
  endtask

  task automatic case_c1_clear_read();
    local_rx_frames(100, 0, 1);
    wait_sweep();
    expect_model("C1 before the clear", A_LOCAL_RX_FRAMES, 100);
    apb_read(A_LOCAL_RX_FRAMES);
    apb_write(A_LOCAL_RX_FRAMES, '0);
    read_counter(A_LOCAL_RX_FRAMES);
  endtask

  task automatic case_c1_clear_sweep();
    local_rx_frames(100, 0, 1);
    wait_sweep();
    wait_sweep_at(SLOTS - 2);
    fork
      apb_write(A_LOCAL_RX_FRAMES, '0);
      begin
        next_cycle();
        next_cycle();
        expect_sweep_at("C1 sweep waits in c2", SLOTS - 1);
        local_rx(0, BEAT_BYTES);
        expect_sweep_at("C1 sweep offers the cleared slot in c4", 0);
      end
    join
    repeat (8) next_cycle();
    expect_model("C1 the event after the clear", A_LOCAL_RX_FRAMES, 1);
    read_counter(A_LOCAL_RX_FRAMES);
    wait_sweep();
    read_counter(A_LOCAL_RX_FRAMES);
  endtask

  task automatic case_c2_clear_all_fold();
    local_rx_frames(2000, 0, 2);
    wait_sweep();
    wait_sweep_at(16);
    local_rx_frames(14, 0, 2);
    wait_sweep_at(0);
    next_cycle();
    fork
      apb_write(A_CNT_CLEAR, 32'h1);
      begin
        next_cycle();
        checks++;
        if (!(u_regs.u_cnt.f1_valid_r && u_regs.u_cnt.f1_slot_r == 1
              && u_regs.u_cnt.f2_valid_r && u_regs.u_cnt.f2_slot_r == 0))
          fail("C2 folds of slots 0 and 1 are not in F2 and F1 at the clear");
        next_cycle();
        local_rx(0, BEAT_BYTES);
        local_rx(1, BEAT_BYTES);
        local_rx(0, BEAT_BYTES);
      end
    join
    repeat (8) next_cycle();
    expect_model("C2 slot 0 after the clear", A_LOCAL_RX_FRAMES, 2);
    read_counter(A_LOCAL_RX_FRAMES);
    read_counter(A_LOCAL_RX_FRAMES + 16'h8);
    wait_sweep();
    read_counter(A_LOCAL_RX_FRAMES);
    read_counter(A_LOCAL_RX_FRAMES + 16'h8);
  endtask

  task automatic case_c3_clear_event();
    local_rx_frames(5, 0, 1);
    fork
      apb_write(A_CNT_CLEAR, 32'h1);
      begin
        next_cycle();
        local_rx(0, 100);
      end
    join
    expect_model("C3 event in the clear cycle", A_LOCAL_RX_FRAMES, 1);
    read_counter(A_LOCAL_RX_FRAMES);
    read_counter(A_LOCAL_RX_BYTES);
    local_rx_frames(5, 1, 1);
    fork
      apb_write(A_LOCAL_RX_FRAMES + 16'h8, '0);
      begin
        next_cycle();
        local_rx(1, 200);
      end
    join
    read_counter(A_LOCAL_RX_FRAMES + 16'h8);
    read_counter(A_LOCAL_RX_BYTES + 16'h8);
  endtask

  task automatic case_c4_reset_live();
    local_rx_frames(5, 0, 1);
    wait_sweep();
    expect_model("C4 five frames before reset", A_LOCAL_RX_FRAMES, 5);
    checks++;
    if (!u_regs.u_cnt.live_r[0] || u_regs.u_cnt.delta[0] != 0)
      fail("C4 the sweep has not folded the five frames before reset");
    reset_block();
    read_counter(A_LOCAL_RX_FRAMES);
    read_counter(A_LOCAL_RX_BYTES);
    wait_sweep();
    read_counter(A_LOCAL_RX_FRAMES);
  endtask

  task automatic case_c5_high_latch();
    preset_counter(A_LOCAL_RX_FRAMES, 64'h0000_0000_FFFF_FFFF);
    apb_read(A_LOCAL_RX_FRAMES);
    local_rx(0, BEAT_BYTES);
    apb_read(A_LOCAL_RX_FRAMES + 16'h4);
    read_counter(A_LOCAL_RX_FRAMES);
    expect_model("C5 carry into the high word", A_LOCAL_RX_FRAMES, 64'h1_0000_0000);
  endtask

  task automatic case_c6_other_clear();
    preset_counter(A_LOCAL_RX_BYTES, 64'h0000_0000_FFFF_FFF0);
    apb_read(A_LOCAL_RX_BYTES);
    local_rx(0, 100);
    apb_write(16'h1518, '0);
    apb_read(A_LOCAL_RX_BYTES + 16'h4);
    apb_read(A_LOCAL_RX_BYTES);

    // clear of the latched counter through its high word
    apb_write(A_LOCAL_RX_BYTES + 16'h4, '0);
    apb_read(A_LOCAL_RX_BYTES + 16'h4);
    apb_read(A_LOCAL_RX_BYTES);

    preset_counter(A_LOCAL_RX_BYTES, 64'h0000_0002_FFFF_FFF0);
    apb_read(A_LOCAL_RX_BYTES);
    apb_write(A_CNT_CLEAR, 32'h1);
    apb_read(A_LOCAL_RX_BYTES + 16'h4);

    // no low-word read since reset
    reset_block();
    preset_counter(A_LOCAL_RX_BYTES, 64'h0000_0005_0000_0000);
    apb_read(A_LOCAL_RX_BYTES + 16'h4);
    apb_read(A_LOCAL_RX_FRAMES);
    apb_read(A_LOCAL_RX_BYTES + 16'h4);
    expect_model("C6 preset high word", A_LOCAL_RX_BYTES, 64'h5_0000_0000);
  endtask

  task automatic case_c7_deep_events();
    spill_evt.lost.valid     = 1'b1;
    spill_evt.lost.cls       = CLASS_W'(2);
    spill_evt.lost.bytes     = LEN_W'(2 * 1512);
    next_cycle();
    spill_evt.lost.valid     = 1'b0;
    spill_evt.refilled.valid = 1'b1;
    spill_evt.refilled.cls   = CLASS_W'(3);
    spill_evt.refilled.bytes = LEN_W'(1500);
    next_cycle();
    spill_evt.refilled.valid = 1'b0;
    read_counter(16'h20D0);
    apb_read(A_IRQ_STATUS);
    read_counter(16'h2018);
    read_counter(16'h2058);
    expect_model("C7 one lost run", 16'h20D0, 1);
  endtask

  // REGISTER MAP CASES
  // Every word from 0x0000 to 0x21FC at reset, and again after the map has
  // been written with all ones
  task automatic test_map_reset();
    for (int a = 0; a < 16'h2200; a += 4) apb_read(addr_t'(a));
    for (int a = 0; a < 16'h0700; a += 4) apb_write(addr_t'(a), '1);
    for (int a = 0; a < 16'h0700; a += 4) apb_read(addr_t'(a));
    reset_block();
    for (int a = 0; a < 16'h0700; a += 4) apb_read(addr_t'(a));
  endtask

  // Patterns, strobes and the limits of every checked field, each judged on
  // the merged word
  task automatic test_map_access();
    word_t patterns[4] = '{32'h0, 32'hFFFF_FFFF, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
    for (int a = 0; a < 16'h0700; a += 4) begin
      reg_info_t entry = reg_info(addr_t'(a));
      if (entry.access == ACC_NONE && (a % 64) != 60) continue;
      foreach (patterns[i]) begin
        apb_write(addr_t'(a), patterns[i]);
        apb_read(addr_t'(a));
      end
      for (int lane = 0; lane < 4; lane++) begin
        apb_write(addr_t'(a), $urandom, 4'(1 << lane));
        apb_read(addr_t'(a));
      end
      apb_write(addr_t'(a), $urandom, 4'h0);
      apb_read(addr_t'(a));
    end
  endtask

  task automatic test_map_limits();
    apb_write(A_LOCAL_RATE, 3);
    expect_refused("LOCAL_RATE 3", 1'b1);
    apb_write(A_LOCAL_RATE, 32'h4);
    expect_refused("LOCAL_RATE bit 2 only", 1'b0);
    apb_write(A_LOCAL_RATE, 32'h1);
    apb_write(A_LOCAL_RATE, 32'hFFFF_FF02, 4'h1);
    expect_refused("LOCAL_RATE merged 2", 1'b0);
    apb_read(A_LOCAL_RATE);
    apb_write(A_QUANTA_STEP, 0);
    expect_refused("QUANTA_STEP 0", 1'b1);
    apb_write(A_QUANTA_STEP, 3);
    expect_refused("QUANTA_STEP 3", 1'b1);
    apb_write(A_QUANTA_STEP, 4);
    expect_refused("QUANTA_STEP 4", 1'b0);
    apb_write(A_QUANTA_STEP, 32'h800);
    expect_refused("QUANTA_STEP bit 11 only", 1'b1);
    apb_write(A_QUANTA_STEP, 32'h0000_0100, 4'h2);
    expect_refused("QUANTA_STEP merged 0x104", 1'b0);
    apb_write(A_QUANTA_STEP, 32'hFFFF_FF00, 4'h1);
    expect_refused("QUANTA_STEP merged 0x100", 1'b0);
    apb_write(A_QUANTA_STEP, 32'h0000_F800, 4'h2);
    expect_refused("QUANTA_STEP merged 0", 1'b1);
    apb_write(A_QUANTA_STEP, 32'h0000_0103, 4'h3);
    apb_write(A_QUANTA_STEP, 32'h0000_0000, 4'h2);
    expect_refused("QUANTA_STEP merged 3", 1'b1);
    apb_read(A_QUANTA_STEP);
    for (int port = 0; port < 2; port++) begin
      addr_t base = port ? A_SPAN_PORT : A_LOCAL_PORT;
      for (int c = 0; c < CLASSES; c++) begin
        addr_t quantum = base + 16'h20 + addr_t'(4 * c);
        apb_write(quantum, 0);
        expect_refused("DRR_QUANTUM 0", 1'b1);
        apb_write(quantum, 32'h0001_0000);
        expect_refused("DRR_QUANTUM bit 16 only", 1'b1);
        apb_write(quantum, 32'h0000_0000, 4'h2);
        expect_refused("DRR_QUANTUM merged 0", 1'b1);
        apb_write(quantum, 1);
        expect_refused("DRR_QUANTUM 1", 1'b0);
        apb_write(quantum, 32'h0000_0000, 4'h1);
        expect_refused("DRR_QUANTUM merged 0 from 1", 1'b1);
        apb_write(quantum, 32'h0000_0000, 4'h2);
        expect_refused("DRR_QUANTUM merged 1", 1'b0);
        apb_read(quantum);
      end
      apb_write(base + 16'h08, 511);
      expect_refused("PAUSE_TIME 511", 1'b1);
      apb_write(base + 16'h08, 512);
      expect_refused("PAUSE_TIME 512", 1'b0);
      apb_write(base + 16'h08, 32'h0001_0000);
      expect_refused("PAUSE_TIME bit 16 only", 1'b1);
      apb_write(base + 16'h08, 32'h0000_01FF, 4'h1);
      expect_refused("PAUSE_TIME merged 0x2FF", 1'b0);
      apb_write(base + 16'h08, 32'h0000_0000, 4'h2);
      expect_refused("PAUSE_TIME merged 0xFF", 1'b1);
      apb_read(base + 16'h08);
    end
    for (int block = 0; block < 2; block++) begin
      addr_t addr = block ? 16'h0404 : 16'h0304;
      for (int c = 0; c < CLASSES; c++) begin
        apb_write(addr, 32'h6666_6666 & ~(32'hF << 4 * c) | (32'hA << 4 * c));
        expect_refused("alpha code 10", 1'b1);
        apb_write(addr, 32'h6666_6666 & ~(32'hF << 4 * c) | (32'h9 << 4 * c));
        expect_refused("alpha code 9", 1'b0);
      end
      apb_write(addr, 32'h0000_00F0, 4'h1);
      expect_refused("alpha merged code 15", 1'b1);
      apb_read(addr);
    end
    apb_write(A_RESERVE_CELLS, 314);
    expect_refused("RESERVE_CELLS 314", 1'b1);
    apb_write(A_RESERVE_CELLS, 316);
    expect_refused("RESERVE_CELLS 316", 1'b1);
    apb_write(A_RESERVE_CELLS, 317);
    expect_refused("RESERVE_CELLS 317", 1'b0);
    apb_write(A_RESERVE_CELLS, 32'h2000);
    expect_refused("RESERVE_CELLS bit 13 only", 1'b1);
    apb_read(A_RESERVE_CELLS);
    for (int c = 0; c < CLASSES; c++) begin
      apb_write(A_REFILL_CELLS + addr_t'(4 * c), 152);
      expect_refused("REFILL_CELLS 152", 1'b1);
      apb_write(A_REFILL_CELLS + addr_t'(4 * c), 447);
      expect_refused("REFILL_CELLS 447", 1'b1);
      apb_write(A_REFILL_CELLS + addr_t'(4 * c), 448);
      expect_refused("REFILL_CELLS 448", 1'b0);
      apb_write(A_REFILL_CELLS + addr_t'(4 * c), 32'h0000_0000, 4'h2);
      expect_refused("REFILL_CELLS merged 0xC0", 1'b1);
      apb_read(A_REFILL_CELLS + addr_t'(4 * c));
    end
    apb_write(A_SEG_COUNT, 0);
    expect_refused("SEG_COUNT 0", 1'b1);
    apb_write(A_SEG_COUNT, 1025);
    expect_refused("SEG_COUNT 1025", 1'b1);
    apb_write(A_SEG_COUNT, 32'h800);
    expect_refused("SEG_COUNT bit 11 only", 1'b1);
    apb_write(A_SEG_COUNT, 1);
    expect_refused("SEG_COUNT 1", 1'b1);
    apb_write(A_SEG_COUNT, 8);
    expect_refused("SEG_COUNT 8", 1'b1);
    apb_write(A_SEG_COUNT, 9);
    expect_refused("SEG_COUNT 9", 1'b0);
    apb_write(A_SEG_COUNT, 32'h0000_0500, 4'h1);
    expect_refused("SEG_COUNT merged 0", 1'b1);
    apb_write(A_SEG_COUNT, 32'h0000_0108, 4'h2);
    expect_refused("SEG_COUNT merged 265", 1'b0);
    apb_write(A_SEG_COUNT, 32'h0000_0008, 4'h1);
    expect_refused("SEG_COUNT merged 264", 1'b0);
    apb_write(A_SEG_COUNT, 1024);
    expect_refused("SEG_COUNT 1024", 1'b0);
    apb_write(A_SEG_COUNT, 32'h0000_0500, 4'h2);
    expect_refused("SEG_COUNT merged 1280", 1'b1);
    apb_read(A_SEG_COUNT);
  endtask

  // The ring area is locked by each spill bit and by clk_en, in the write
  // cycle, and the other deep path registers are not
  task automatic test_spill_lock();
    addr_t ring[3] = '{A_HBM_BASE_LO, A_HBM_BASE_HI, A_SEG_COUNT};
    for (int state = 0; state < 10; state++) begin
      status.spill_mode = (state < 8) ? CLASSES'(1 << state) : '0;
      status.spill_clk_en = state == 8;
      foreach (ring[i]) begin
        apb_write(ring[i], 32'h0003_0000 | 32'(state + 1));
        expect_refused("ring area while the spill unit holds data", state < 9);
        apb_read(ring[i]);
      end
      apb_write(A_FLUSH_CYCLES, 32'(100 + state));
      expect_refused("FLUSH_CYCLES while spilling", 1'b0);
      apb_write(A_SPILL_CTRL, 32'(state & 1));
      expect_refused("SPILL_CTRL while spilling", 1'b0);
    end

    // SPILL_MODE changing in the write's first access cycle
    apb_write(A_SEG_COUNT, 32'h10);
    fork
      apb_write(A_HBM_BASE_LO, 32'h0005_0000);
      begin
        next_cycle();
        next_cycle();
        status.spill_mode = 8'h4;
      end
    join
    expect_refused("ring write as a class enters spill mode", 1'b0);
    status.spill_mode = '0;
    fork
      apb_write(A_HBM_BASE_HI, 32'h77);
      begin
        next_cycle();
        status.spill_clk_en = 1'b1;
        next_cycle();
        status.spill_clk_en = 1'b0;
      end
    join
    expect_refused("ring write with clk_en in its access cycle", 1'b1);
    apb_read(A_HBM_BASE_LO);
    apb_read(A_HBM_BASE_HI);
  endtask

  // Transfers back to back, with PSEL held high across them
  task automatic test_apb_back_to_back();
    for (int round = 0; round < 200; round++) begin
      addr_t addr = (round % 3 == 0) ? counter_addr(pick_slot()) : pick_register();
      if (addr == A_CNT_CLEAR) addr = A_QUANTA_STEP;
      if ($urandom_range(1)) apb_write(addr, pick_value(addr), pick_strobe());
      else apb_read(addr);
      if (round % 5 == 0) local_rx($urandom_range(7), $urandom_range(64, 1));
    end
    checks++;
    if (transfers < 200) fail("fewer transfers than issued");
  endtask

  // Each cause, the enable mask and o_irq one cycle after either register
  task automatic pulse_cause(input int cause);
    case (cause)
      0: l2s_evt.overrun_drop.valid = 1'b1;
      1: s2l_evt.overrun_drop.valid = 1'b1;
      2: spill_evt.wr_err = 1'b1;
      3: spill_evt.rd_err = 1'b1;
      4: spill_evt.seg_drop.valid = 1'b1;
      default: spill_evt.lost.valid = 1'b1;
    endcase
    next_cycle();
    quiet_events();
  endtask

  task automatic test_irq_causes();
    for (int cause = 0; cause < 6; cause++) begin
      pulse_cause(cause);
      repeat (3) next_cycle();
      apb_read(A_IRQ_STATUS);
      apb_write(A_IRQ_ENABLE, 32'(1 << cause));
      repeat (3) next_cycle();
      apb_write(A_IRQ_STATUS, 32'(~(1 << cause)));
      apb_read(A_IRQ_STATUS);
      apb_write(A_IRQ_STATUS, 32'(1 << cause), 4'h0);
      apb_read(A_IRQ_STATUS);
      apb_write(A_IRQ_STATUS, 32'(1 << cause));
      repeat (3) next_cycle();
      apb_read(A_IRQ_STATUS);
      pulse_cause(cause);
      apb_write(A_IRQ_ENABLE, 32'(~(1 << cause)));
      repeat (3) next_cycle();
      apb_write(A_IRQ_STATUS, '1);
    end

    // a frame delivered with the HBM error flag sets cause 3
    spill_evt.hbm_err.valid = 1'b1;
    spill_evt.hbm_err.cls = 3'd6;
    next_cycle();
    quiet_events();
    apb_read(A_IRQ_STATUS);

    // cause and its clear in one cycle
    apb_write(A_IRQ_ENABLE, '1);
    for (int cause = 0; cause < 6; cause++) begin
      pulse_cause(cause);
      fork
        apb_write(A_IRQ_STATUS, 32'(1 << cause));
        begin
          next_cycle();
          pulse_cause(cause);
        end
      join
      apb_read(A_IRQ_STATUS);
      apb_write(A_IRQ_STATUS, '1);
      apb_read(A_IRQ_STATUS);
    end

    // every cause in one cycle, several sources of cause 3 among them
    l2s_evt.overrun_drop.valid = 1'b1;
    s2l_evt.overrun_drop.valid = 1'b1;
    spill_evt.wr_err = 1'b1;
    spill_evt.rd_err = 1'b1;
    spill_evt.hbm_err.valid = 1'b1;
    spill_evt.seg_drop.valid = 1'b1;
    spill_evt.lost.valid = 1'b1;
    next_cycle();
    quiet_events();
    apb_read(A_IRQ_STATUS);
    apb_write(A_IRQ_ENABLE, 0);
    repeat (3) next_cycle();
    apb_write(A_IRQ_ENABLE, 32'h20);
    apb_write(A_IRQ_STATUS, 32'h1F);
    apb_read(A_IRQ_STATUS);
    for (int c = 0; c < CLASSES; c++) read_counter(16'h18C0 + addr_t'(8 * c));
    read_counter(16'h2140);
    read_counter(16'h2148);
    checks++;
    if (regs[A_IRQ_STATUS] != 32'h20) fail("the model did not keep cause 5 alone");
  endtask

  // Each event field alone, on every class, then every counter is read
  task automatic test_event_map();
    for (int field = 0; field < 40; field++) begin
      for (int c = 0; c < CLASSES; c++) begin
        gtm_frame_evt_t frame;
        frame.valid = 1'b1;
        frame.cls = CLASS_W'(c);
        frame.bytes = LEN_W'(60 + 97 * field + c);
        case (field)
          0: local_evt.rx_frame = frame;
          1: local_evt.rx_err = frame;
          2: local_evt.runt = frame;
          3: local_evt.giant = frame;
          4: local_evt.mac_ctrl = frame;
          5: {local_evt.pfc_valid, local_evt.pfc_class} = {1'b1, CLASSES'(1 << c)};
          6: {local_evt.tx_pfc_valid, local_evt.tx_pfc_class} = {1'b1, CLASSES'(1 << c)};
          7: ltx_evt = frame;
          8: span_evt.rx_frame = frame;
          9: span_evt.rx_err = frame;
          10: span_evt.runt = frame;
          11: span_evt.giant = frame;
          12: span_evt.mac_ctrl = frame;
          13: {span_evt.pfc_valid, span_evt.pfc_class} = {1'b1, CLASSES'(1 << c)};
          14: {span_evt.tx_pfc_valid, span_evt.tx_pfc_class} = {1'b1, CLASSES'(1 << c)};
          15: stx_evt = frame;
          16: l2s_evt.accept = frame;
          17: l2s_evt.lossy_drop = frame;
          18: l2s_evt.overrun_drop = frame;
          19: l2s_evt.spilled = frame;
          20: s2l_evt.accept = frame;
          21: s2l_evt.lossy_drop = frame;
          22: s2l_evt.overrun_drop = frame;
          23: s2l_evt.spilled = frame;
          24: spill_evt.refilled = frame;
          25: spill_evt.hbm_err = frame;
          26: spill_evt.lost = frame;
          27: spill_evt.seg_drop = frame;
          28: spill_evt.wr_err = c < 2;
          29: spill_evt.rd_err = c < 2;
          30: {local_evt.pfc_valid, local_evt.pfc_class} = {1'b1, 8'hFF};
          31: {span_evt.tx_pfc_valid, span_evt.tx_pfc_class} = {1'b1, CLASSES'(8'hA5 >> c)};
          32: {local_evt.pfc_valid, local_evt.pfc_class} = {1'b0, 8'hFF};
          33: {span_evt.tx_pfc_valid, span_evt.tx_pfc_class} = {1'b0, 8'hFF};
          34: begin
            local_evt.rx_frame = frame;
            local_evt.rx_err = frame;
          end
          default: ;
        endcase
        next_cycle();
        quiet_events();
        repeat (BEAT_BYTES * 2) next_cycle();
      end
    end
    read_all_counters();
  endtask

  // Wrap of the low word into the high word and of the whole counter at 2^64
  task automatic test_counter_wrap();
    addr_t addr = A_LOCAL_RX_BYTES + 16'h18;
    preset_counter(addr, 64'hFFFF_FFFF_FFFF_F000);
    preset_counter(A_LOCAL_RX_FRAMES + 16'h18, 64'hFFFF_FFFF_FFFF_FFFE);
    preset_counter(16'h1C40, 64'h0000_0001_FFFF_FF00);
    read_counter(addr);
    for (int frame = 0; frame < 6; frame++) begin
      local_rx(3, 1000);
      repeat (16) next_cycle();
      s2l_evt.accept = '{valid: 1'b1, cls: 3'd0, bytes: LEN_W'(100)};
      next_cycle();
      s2l_evt = '0;
      read_counter(addr);
      read_counter(A_LOCAL_RX_FRAMES + 16'h18);
      read_counter(16'h1C40);
    end
    expect_model("byte counter wrapped at 2^64", addr, 64'd1_904);
    expect_model("frame counter wrapped at 2^64", A_LOCAL_RX_FRAMES + 16'h18, 64'd4);
    expect_model("low word carried", 16'h1C40, 64'h2_0000_0158);
  endtask

  // Latched high word under events and clears of other counters
  task automatic test_counter_latch();
    preset_counter(A_LOCAL_RX_BYTES, 64'h0000_0003_FFFF_FC00);
    apb_read(A_LOCAL_RX_BYTES);
    for (int frame = 0; frame < 4; frame++) begin
      local_rx(0, 600);
      repeat (10) next_cycle();
    end
    apb_write(A_LOCAL_RX_BYTES + 16'h8, '0);
    apb_write(16'h2148, '0);
    apb_read(A_LOCAL_RX_BYTES + 16'h4);
    apb_read(A_LOCAL_RX_BYTES + 16'h4);
    expect_model("the latched word is stale", A_LOCAL_RX_BYTES, 64'h4_0000_0560);
    read_counter(A_LOCAL_RX_BYTES);

    // the high word of a cleared counter, cleared with no strobe
    apb_read(A_LOCAL_RX_BYTES);
    apb_write(A_LOCAL_RX_BYTES, '1, 4'h0);
    local_rx(0, 64);
    apb_read(A_LOCAL_RX_BYTES + 16'h4);
    apb_read(A_LOCAL_RX_BYTES);

    // CNT_CLEAR honours its byte strobe and its data bit
    local_rx_frames(5, 2, 1);
    apb_write(A_CNT_CLEAR, 32'h1, 4'hE);
    read_counter(A_LOCAL_RX_FRAMES + 16'h10);
    apb_write(A_CNT_CLEAR, 32'hFFFF_FFFE);
    read_counter(A_LOCAL_RX_FRAMES + 16'h10);
    apb_write(A_CNT_CLEAR, 32'h1, 4'h1);
    read_counter(A_LOCAL_RX_FRAMES + 16'h10);
    apb_read(A_CNT_CLEAR);
  endtask

  // Proposed rule: an address with bit 1 or 0 set is not in the map, so it
  // returns PSLVERR, reads 0 and a write changes nothing.
  task automatic test_unaligned();
    addr_t targets[6] = '{A_ID, A_IRQ_ENABLE, A_CNT_CLEAR, A_LOCAL_PORT + 16'h08, 16'h0604, A_LOCAL_RX_FRAMES};
    local_rx_frames(3, 0, 1);
    foreach (targets[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        apb_read(targets[i] + addr_t'(offset));
        apb_write(targets[i] + addr_t'(offset), '1);
        apb_read(targets[i]);
      end
    end
    read_counter(A_LOCAL_RX_FRAMES);
  endtask

  // Status changing in the first and in the second access cycle of a read
  task automatic test_status_timing();
    for (int a = 16'h0600; a < 16'h0680; a += 4) begin
      if (reg_info(addr_t'(a)).access != ACC_STATUS) continue;
      for (int when = 1; when <= 2; when++) begin
        random_events = 1'b0;
        fork
          apb_read(addr_t'(a));
          begin
            repeat (when) next_cycle();
            new_status();
          end
        join
        apb_read(addr_t'(a));
      end
    end
  endtask

  // Reset in each cycle of a counter read, a counter clear, a configuration
  // write and CNT_CLEAR, with events running, then a read in the first cycle
  // after it
  task automatic test_reset_mid_transfer();
    addr_t targets[4] = '{A_LOCAL_RX_BYTES + 16'h10, A_LOCAL_RX_BYTES + 16'h10, A_FLUSH_CYCLES, A_CNT_CLEAR};
    for (int round = 0; round < 24; round++) begin
      int target = round % 4;
      int cut = (round / 4) % (target == 0 ? 5 : 2);
      random_events = 1'b1;
      apb_write(A_FLUSH_CYCLES, 32'(1000 + round));
      repeat (200) next_cycle();
      read_counter(A_LOCAL_RX_BYTES + 16'h10);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = target != 0;
      paddr   = targets[target];
      pwdata  = 32'h1;
      pstrb   = pwrite ? 4'hF : 4'h0;
      next_cycle();
      penable = 1'b1;
      repeat (cut) next_cycle();
      rst_n = 1'b0;
      repeat (16) next_cycle();
      psel    = 1'b0;
      penable = 1'b0;
      rst_n   = 1'b1;
      read_counter(A_LOCAL_RX_BYTES + 16'h10);
      apb_read(A_FLUSH_CYCLES);
      random_events = 1'b0;
      next_cycle();
      quiet_events();
      read_counter(A_LOCAL_RX_BYTES + 16'h10);
    end
  endtask

  // TEST DISPATCH
  // Every directed test runs in its own process, so Verilator writes each into
  // its own C++ function rather than one function holding every test body.
  bit test_started = 1'b0;
  bit test_claimed = 1'b0;
  bit test_done = 1'b0;

`define REGS_TEST(NAMES, CALL) \
  initial begin \
    wait (test_started); \
    if (test inside NAMES) begin \
      test_claimed = 1'b1; \
      CALL; \
      test_done = 1'b1; \
    end \
  end

  `REGS_TEST({"c1_clear_read"},      case_c1_clear_read())
  `REGS_TEST({"c1_clear_sweep"},     case_c1_clear_sweep())
  `REGS_TEST({"c2_clear_all_fold"},  case_c2_clear_all_fold())
  `REGS_TEST({"c3_clear_event"},     case_c3_clear_event())
  `REGS_TEST({"c4_reset_live"},      case_c4_reset_live())
  `REGS_TEST({"c5_high_latch"},      case_c5_high_latch())
  `REGS_TEST({"c6_other_clear"},     case_c6_other_clear())
  `REGS_TEST({"c7_deep_events"},     case_c7_deep_events())
  `REGS_TEST({"map_reset"},          test_map_reset())
  `REGS_TEST({"map_access"},         test_map_access())
  `REGS_TEST({"map_limits"},         test_map_limits())
  `REGS_TEST({"spill_lock"},         test_spill_lock())
  `REGS_TEST({"apb_back_to_back"},   test_apb_back_to_back())
  `REGS_TEST({"irq_causes"},         test_irq_causes())
  `REGS_TEST({"event_map"},          test_event_map())
  `REGS_TEST({"counter_wrap"},       test_counter_wrap())
  `REGS_TEST({"counter_latch"},      test_counter_latch())
  `REGS_TEST({"unaligned"},          test_unaligned())
  `REGS_TEST({"status_timing"},      test_status_timing())
  `REGS_TEST({"reset_mid_transfer"}, test_reset_mid_transfer())

`undef REGS_TEST

  // RUN
  initial begin
    int min_nonzero = 1;
    foreach (beats_left[source]) beats_left[source] = 0;
    if (!$value$plusargs("MODE=%s", test)) test = "random";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($urandom(seed));

    repeat (16) next_cycle();
    rst_n = 1'b1;

    // The random modes stay in this process. Their events are drawn in the
    // same time step as the transfers (#0.05 rounds to the 100 ps precision),
    // and from another process the two would draw random values in another
    // order.
    case (test)
      "random", "dense", "hot", "clears", "reset": begin
        case (test)
          "dense": begin
            // every source fires on one class as often as it may, with
            // maximum frames, and transfers follow at the shortest spacing
            event_percent = 100;
            one_class = 1'b1;
            clear_percent = 0;
            clear_all_percent = 0;
            config_percent = 0;
            idle_max = 0;
          end
          "hot": begin
            hot_slots = 3;
            event_percent = 60;
            idle_max = 0;
          end
          "clears": begin
            clear_percent = 45;
            clear_all_percent = 10;
            hot_slots = 4;
            event_percent = 80;
            idle_max = 1;
          end
          default: ;
        endcase
        run_traffic();
        if (test == "reset") begin
          random_events = 1'b1;
          reset_block();
          random_events = 1'b0;
          run_traffic();
        end
        read_all_counters();
        min_nonzero = SLOTS / 4;
      end
      default: begin
        test_started = 1'b1;

        // Every dispatch process has woken by the next edge
        @(posedge clk);
        if (!test_claimed) begin
          fail($sformatf("unknown test %s", test));
          test_done = 1'b1;
        end
        wait (test_done);
        if (test == "c4_reset_live") min_nonzero = 0;
      end
    endcase
    repeat (4) next_cycle();

    if (errors != 0) $display("TEST FAILED: %0d errors in %0d checks and %0d reads", errors, checks, reads_checked);
    else if (reads_checked == 0 || nonzero_reads < min_nonzero)
      $display("TEST FAILED: only %0d of %0d reads returned a nonzero value", nonzero_reads, reads_checked);
    else $display("TEST PASSED: %0d reads (%0d nonzero, %0d refused transfers), %0d checks", reads_checked,
                  nonzero_reads, refused, checks);
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit = 400_000;
    void'($value$plusargs("CYCLES=%d", limit));
    limit = 4 * limit + 200_000;
    wait (cycle > limit);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
