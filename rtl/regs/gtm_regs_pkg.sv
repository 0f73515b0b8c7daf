// Register addresses, interrupt causes and write limits of gtm_regs.
package gtm_regs_pkg;

  import gtm_pkg::*;

  typedef logic [APB_ADDR_W-1:0] gtm_addr_t;
  typedef logic [APB_DATA_W-1:0] gtm_word_t;

  // GLOBAL AND INTERRUPT
  localparam gtm_addr_t ADDR_ID = 16'h0000;
  localparam gtm_addr_t ADDR_LOCAL_RATE = 16'h0004;
  localparam gtm_addr_t ADDR_QUANTA_STEP = 16'h0008;
  localparam gtm_addr_t ADDR_IRQ_STATUS = 16'h0010;
  localparam gtm_addr_t ADDR_IRQ_ENABLE = 16'h0014;
  localparam gtm_addr_t ADDR_CNT_CLEAR = 16'h0018;
  localparam logic [31:0] ID_VALUE = 32'h4754_4D01;

  // PORTS
  localparam gtm_addr_t ADDR_LOCAL_PCP_MAP = 16'h0100;
  localparam gtm_addr_t ADDR_LOCAL_PORT_CTRL = 16'h0104;
  localparam gtm_addr_t ADDR_LOCAL_PAUSE_TIME = 16'h0108;
  localparam gtm_addr_t ADDR_LOCAL_SRC_MAC_LO = 16'h010C;
  localparam gtm_addr_t ADDR_LOCAL_SRC_MAC_HI = 16'h0110;
  localparam gtm_addr_t ADDR_LOCAL_STRICT = 16'h0114;
  localparam gtm_addr_t ADDR_LOCAL_DRR_QUANTUM = 16'h0120;
  localparam gtm_addr_t ADDR_SPAN_PCP_MAP = 16'h0200;
  localparam gtm_addr_t ADDR_SPAN_PORT_CTRL = 16'h0204;
  localparam gtm_addr_t ADDR_SPAN_PAUSE_TIME = 16'h0208;
  localparam gtm_addr_t ADDR_SPAN_SRC_MAC_LO = 16'h020C;
  localparam gtm_addr_t ADDR_SPAN_SRC_MAC_HI = 16'h0210;
  localparam gtm_addr_t ADDR_SPAN_STRICT = 16'h0214;
  localparam gtm_addr_t ADDR_SPAN_DRR_QUANTUM = 16'h0220;

  // ADMISSION
  localparam gtm_addr_t ADDR_L2S_LOSSLESS = 16'h0300;
  localparam gtm_addr_t ADDR_L2S_ALPHA = 16'h0304;
  localparam gtm_addr_t ADDR_L2S_POOL_LIMIT = 16'h0308;
  localparam gtm_addr_t ADDR_L2S_HEADROOM = 16'h030C;
  localparam gtm_addr_t ADDR_L2S_XON_DELTA = 16'h0318;
  localparam gtm_addr_t ADDR_S2L_LOSSLESS = 16'h0400;
  localparam gtm_addr_t ADDR_S2L_ALPHA = 16'h0404;
  localparam gtm_addr_t ADDR_S2L_POOL_LIMIT = 16'h0408;
  localparam gtm_addr_t ADDR_S2L_SPAN_KM = 16'h0410;
  localparam gtm_addr_t ADDR_S2L_HDRM_EXTRA = 16'h0414;
  localparam gtm_addr_t ADDR_S2L_XON_DELTA = 16'h0418;

  // DEEP PATH
  localparam gtm_addr_t ADDR_SPILL_CTRL = 16'h0500;
  localparam gtm_addr_t ADDR_RESERVE_CELLS = 16'h0504;
  localparam gtm_addr_t ADDR_FLUSH_CYCLES = 16'h0508;
  localparam gtm_addr_t ADDR_HBM_BASE_LO = 16'h050C;
  localparam gtm_addr_t ADDR_HBM_BASE_HI = 16'h0510;
  localparam gtm_addr_t ADDR_SEG_COUNT = 16'h0514;
  localparam gtm_addr_t ADDR_SPILL_CELLS = 16'h0520;
  localparam gtm_addr_t ADDR_REFILL_CELLS = 16'h0540;

  // STATUS
  localparam gtm_addr_t ADDR_PAUSE = 16'h0600;
  localparam gtm_addr_t ADDR_XOFF = 16'h0604;
  localparam gtm_addr_t ADDR_SPILL_MODE = 16'h0608;
  localparam gtm_addr_t ADDR_SEG_USED = 16'h060C;
  localparam gtm_addr_t ADDR_POOL_A_FREE = 16'h0610;
  localparam gtm_addr_t ADDR_POOL_B_FREE = 16'h0614;
  localparam gtm_addr_t ADDR_L2S_TOTAL = 16'h0618;
  localparam gtm_addr_t ADDR_S2L_TOTAL = 16'h061C;
  localparam gtm_addr_t ADDR_S2L_HEADROOM = 16'h0620;
  localparam gtm_addr_t ADDR_L2S_USE = 16'h0640;
  localparam gtm_addr_t ADDR_S2L_USE = 16'h0660;

  // COUNTERS
  // A counter address is {group, block, kind, class, high word, 2'b00}.
  // Group 1 holds the local, span, l2s and s2l blocks and group 2 the deep
  // path. Every counter has a slot {kind index, class} in the counter RAM.
  localparam int CNT_KIND_W = 4;
  localparam int CNT_KEY_LSB = 6;
  localparam int CNT_CLASS_LSB = 3;
  localparam int CNT_HIGH_BIT = 2;
  localparam logic [3:0] CNT_GROUP_PORTS = 4'h1;
  localparam logic [3:0] CNT_GROUP_DEEP = 4'h2;
  localparam int CNT_KINDS = 36;
  localparam int CNT_KIND_INDEX_W = $clog2(CNT_KINDS);
  localparam int CNT_SLOTS = CNT_KINDS * NUM_CLASSES;
  localparam int CNT_SLOT_W = CNT_KIND_INDEX_W + CLASS_W;
  localparam int CNT_COUNT_W = 64;
  localparam int CNT_READ_LAT = 3;  // request to count in the counter store
  localparam int CNT_READ_WAITS = CNT_READ_LAT + 1;  // PREADY low cycles of a counter read

  // Kinds within a port block, an admission block and the deep block
  localparam int KIND_RX_FRAMES = 0;
  localparam int KIND_RX_BYTES = 1;
  localparam int KIND_TX_FRAMES = 2;
  localparam int KIND_TX_BYTES = 3;
  localparam int KIND_RX_ERR = 4;
  localparam int KIND_RUNT = 5;
  localparam int KIND_GIANT = 6;
  localparam int KIND_MAC_CTRL = 7;
  localparam int KIND_PFC_RX = 8;
  localparam int KIND_PFC_TX = 9;
  localparam int PORT_KINDS = 10;
  localparam int KIND_ACCEPT_FRAMES = 0;
  localparam int KIND_ACCEPT_BYTES = 1;
  localparam int KIND_LOSSY_DROP = 2;
  localparam int KIND_OVERRUN_DROP = 3;
  localparam int KIND_SPILL_FRAMES = 4;
  localparam int KIND_SPILL_BYTES = 5;
  localparam int L2S_KINDS = 4;
  localparam int S2L_KINDS = 6;
  localparam int KIND_REFILL_FRAMES = 0;
  localparam int KIND_REFILL_BYTES = 1;
  localparam int KIND_HBM_ERR = 2;
  localparam int KIND_HBM_LOST = 3;
  localparam int KIND_SEG_DROP = 4;
  localparam int DEEP_KINDS = 5;
  localparam int KIND_HBM_RESP = 5;  // class 0 counts write errors, class 1 read errors
  localparam int HBM_RESP_CLASSES = 2;

  // First kind index of each block in the counter RAM
  localparam int BASE_LOCAL = 0;
  localparam int BASE_SPAN = BASE_LOCAL + PORT_KINDS;
  localparam int BASE_L2S = BASE_SPAN + PORT_KINDS;
  localparam int BASE_S2L = BASE_L2S + L2S_KINDS;
  localparam int BASE_DEEP = BASE_S2L + S2L_KINDS;
  localparam int BASE_HBM_RESP = BASE_DEEP + DEEP_KINDS;

  // Kind indexes whose counters add client bytes rather than one
  localparam logic [CNT_KINDS-1:0] CNT_BYTE_KINDS =
      (CNT_KINDS'(1) << (BASE_LOCAL + KIND_RX_BYTES))
    | (CNT_KINDS'(1) << (BASE_LOCAL + KIND_TX_BYTES))
    | (CNT_KINDS'(1) << (BASE_SPAN + KIND_RX_BYTES))
    | (CNT_KINDS'(1) << (BASE_SPAN + KIND_TX_BYTES))
    | (CNT_KINDS'(1) << (BASE_L2S + KIND_ACCEPT_BYTES))
    | (CNT_KINDS'(1) << (BASE_S2L + KIND_ACCEPT_BYTES))
    | (CNT_KINDS'(1) << (BASE_S2L + KIND_SPILL_BYTES))
    | (CNT_KINDS'(1) << (BASE_DEEP + KIND_REFILL_BYTES));

  // Kind indexes whose source can report several classes in one cycle
  localparam logic [CNT_KINDS-1:0] CNT_MULTI_KINDS =
      (CNT_KINDS'(1) << (BASE_LOCAL + KIND_PFC_RX))
    | (CNT_KINDS'(1) << (BASE_LOCAL + KIND_PFC_TX))
    | (CNT_KINDS'(1) << (BASE_SPAN + KIND_PFC_RX))
    | (CNT_KINDS'(1) << (BASE_SPAN + KIND_PFC_TX))
    | (CNT_KINDS'(1) << BASE_HBM_RESP);

  typedef struct packed {
    logic [3:0]            group;
    logic [1:0]            block;
    logic [CNT_KIND_W-1:0] kind;
  } cnt_key_t;

  typedef struct packed {
    logic                  hit;
    logic [CNT_SLOT_W-1:0] slot;
  } cnt_decode_t;

  localparam gtm_addr_t ADDR_LOCAL_RX_FRAMES = 16'h1000;
  localparam gtm_addr_t ADDR_LOCAL_RX_BYTES = 16'h1040;
  localparam gtm_addr_t ADDR_LOCAL_TX_FRAMES = 16'h1080;
  localparam gtm_addr_t ADDR_LOCAL_TX_BYTES = 16'h10C0;
  localparam gtm_addr_t ADDR_LOCAL_RX_ERR = 16'h1100;
  localparam gtm_addr_t ADDR_LOCAL_RUNT = 16'h1140;
  localparam gtm_addr_t ADDR_LOCAL_GIANT = 16'h1180;
  localparam gtm_addr_t ADDR_LOCAL_MAC_CTRL = 16'h11C0;
  localparam gtm_addr_t ADDR_LOCAL_PFC_RX = 16'h1200;
  localparam gtm_addr_t ADDR_LOCAL_PFC_TX = 16'h1240;
  localparam gtm_addr_t ADDR_SPAN_RX_FRAMES = 16'h1400;
  localparam gtm_addr_t ADDR_SPAN_RX_BYTES = 16'h1440;
  localparam gtm_addr_t ADDR_SPAN_TX_FRAMES = 16'h1480;
  localparam gtm_addr_t ADDR_SPAN_TX_BYTES = 16'h14C0;
  localparam gtm_addr_t ADDR_SPAN_RX_ERR = 16'h1500;
  localparam gtm_addr_t ADDR_SPAN_RUNT = 16'h1540;
  localparam gtm_addr_t ADDR_SPAN_GIANT = 16'h1580;
  localparam gtm_addr_t ADDR_SPAN_MAC_CTRL = 16'h15C0;
  localparam gtm_addr_t ADDR_SPAN_PFC_RX = 16'h1600;
  localparam gtm_addr_t ADDR_SPAN_PFC_TX = 16'h1640;
  localparam gtm_addr_t ADDR_L2S_ACCEPT_FRAMES = 16'h1800;
  localparam gtm_addr_t ADDR_L2S_ACCEPT_BYTES = 16'h1840;
  localparam gtm_addr_t ADDR_L2S_LOSSY_DROP = 16'h1880;
  localparam gtm_addr_t ADDR_L2S_OVERRUN_DROP = 16'h18C0;
  localparam gtm_addr_t ADDR_S2L_ACCEPT_FRAMES = 16'h1C00;
  localparam gtm_addr_t ADDR_S2L_ACCEPT_BYTES = 16'h1C40;
  localparam gtm_addr_t ADDR_S2L_LOSSY_DROP = 16'h1C80;
  localparam gtm_addr_t ADDR_S2L_OVERRUN_DROP = 16'h1CC0;
  localparam gtm_addr_t ADDR_S2L_SPILL_FRAMES = 16'h1D00;
  localparam gtm_addr_t ADDR_S2L_SPILL_BYTES = 16'h1D40;
  localparam gtm_addr_t ADDR_REFILL_FRAMES = 16'h2000;
  localparam gtm_addr_t ADDR_REFILL_BYTES = 16'h2040;
  localparam gtm_addr_t ADDR_HBM_ERR_FRAMES = 16'h2080;
  localparam gtm_addr_t ADDR_HBM_LOST_FRAMES = 16'h20C0;
  localparam gtm_addr_t ADDR_SEG_DROP_FRAMES = 16'h2100;
  localparam gtm_addr_t ADDR_HBM_WR_RESP_ERR = 16'h2140;
  localparam gtm_addr_t ADDR_HBM_RD_RESP_ERR = 16'h2148;

  // INTERRUPT CAUSES
  localparam int IRQ_CAUSES = 6;
  localparam int IRQ_L2S_OVERRUN = 0;
  localparam int IRQ_S2L_OVERRUN = 1;
  localparam int IRQ_HBM_WR_ERR = 2;
  localparam int IRQ_HBM_RD_ERR = 3;
  localparam int IRQ_SEG_DROP = 4;
  localparam int IRQ_FRAMES_LOST = 5;

  // FIELD POSITIONS
  localparam int PFC_RX_EN_BIT = 8;
  localparam int PFC_TX_EN_BIT = 9;
  localparam int SEG_SHIFT = $clog2(SEG_BYTES);  // hbm_base is segment aligned

  // WRITE LIMITS
  localparam int QUANTA_STEP_MIN = 4;  // 25 Gb/s shifts the step right by two, which must leave 1
  localparam int DRR_QUANTUM_MIN = 1;  // a negative deficit must grow back
  localparam int PAUSE_TIME_MIN = 512;
  localparam int REFILL_CELLS_MIN = 448;  // one class refilling alone at line rate, 500 ns reads
  localparam int RESERVE_CELLS_MIN = 317;  // admission and spill claims on one stale pool B count
  localparam int ALPHA_CODE_MAX = 9;
  localparam int SEG_COUNT_MIN = 9;  // one segment per class and one to move on
  localparam int SEG_COUNT_MAX = 1024;

  // RESET CONFIGURATION
  localparam logic [47:0] LOCAL_SRC_MAC_RESET = 48'h02_00_00_00_00_01;
  localparam logic [47:0] SPAN_SRC_MAC_RESET = 48'h02_00_00_00_00_02;
  localparam int DRR_QUANTUM_RESET = 9216;
  localparam int ALPHA_RESET = 6;  // alpha 1
  localparam int L2S_POOL_LIMIT_RESET = 3840;
  localparam int L2S_HEADROOM_RESET = 1280;
  localparam int L2S_XON_DELTA_RESET = 16;
  localparam int S2L_POOL_LIMIT_RESET = 62_000_000;
  localparam int S2L_SPAN_KM_RESET = 100;
  localparam int S2L_HDRM_EXTRA_RESET = 16_384;
  localparam int S2L_XON_DELTA_RESET = 65_536;
  localparam int SEG_COUNT_RESET = 1024;
  localparam int SPILL_CELLS_RESET = 512;
  localparam int REFILL_CELLS_RESET = 480;
  localparam int RESERVE_CELLS_RESET = 432;
  localparam int FLUSH_CYCLES_RESET = 256;

  function automatic gtm_port_cfg_t port_cfg_reset(input logic [47:0] src_mac);
    gtm_port_cfg_t cfg;
    cfg = '0;
    for (int pcp = 0; pcp < NUM_CLASSES; pcp++) begin
      cfg.pcp_map[pcp] = CLASS_W'(pcp);
      cfg.drr_quantum[pcp] = QUANTUM_W'(DRR_QUANTUM_RESET);
    end
    cfg.default_class = '0;
    cfg.pfc_rx_en = 1'b1;
    cfg.pfc_tx_en = 1'b1;
    cfg.pause_time = '1;
    cfg.src_mac = src_mac;
    cfg.strict = '0;
    return cfg;
  endfunction

  function automatic gtm_cfg_t cfg_reset();
    gtm_cfg_t cfg;
    cfg = '0;
    cfg.local_rate = RATE_100G;
    cfg.quanta_step = QUANTA_STEP_W'(QUANTA_STEP_DEFAULT);
    cfg.local_port = port_cfg_reset(LOCAL_SRC_MAC_RESET);
    cfg.span_port = port_cfg_reset(SPAN_SRC_MAC_RESET);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.l2s.alpha[c] = ALPHA_W'(ALPHA_RESET);
      cfg.s2l.alpha[c] = ALPHA_W'(ALPHA_RESET);
      cfg.spill.spill_cells[c] = CELL_CNT_W'(SPILL_CELLS_RESET);
      cfg.spill.refill_cells[c] = CELL_CNT_W'(REFILL_CELLS_RESET);
    end
    cfg.l2s.lossless = '1;
    cfg.l2s.pool_limit = BYTE_CNT_W'(L2S_POOL_LIMIT_RESET);
    cfg.l2s.headroom = BYTE_CNT_W'(L2S_HEADROOM_RESET);
    cfg.l2s.xon_delta = BYTE_CNT_W'(L2S_XON_DELTA_RESET);
    cfg.s2l.lossless = '1;
    cfg.s2l.pool_limit = BYTE_CNT_W'(S2L_POOL_LIMIT_RESET);
    cfg.s2l.span_km = SPAN_KM_W'(S2L_SPAN_KM_RESET);
    cfg.s2l.hdrm_extra = BYTE_CNT_W'(S2L_HDRM_EXTRA_RESET);
    cfg.s2l.xon_delta = BYTE_CNT_W'(S2L_XON_DELTA_RESET);
    cfg.spill.enable = 1'b1;
    cfg.spill.reserve_cells = CELL_CNT_W'(RESERVE_CELLS_RESET);
    cfg.spill.flush_cycles = FLUSH_W'(FLUSH_CYCLES_RESET);
    cfg.spill.hbm_base = '0;
    cfg.spill.seg_count = SEG_CNT_W'(SEG_COUNT_RESET);
    return cfg;
  endfunction

  // Counter slot of an address above the high-word bit, with hit clear where no counter is mapped
  function automatic cnt_decode_t cnt_decode(input logic [APB_ADDR_W-1:CNT_CLASS_LSB] word_addr);
    cnt_key_t                        key;
    logic     [         CLASS_W-1:0] cls;
    logic     [CNT_KIND_INDEX_W-1:0] base;
    logic                            hit;
    key  = word_addr[APB_ADDR_W-1:CNT_KEY_LSB];
    cls  = word_addr[CNT_CLASS_LSB+:CLASS_W];
    base = '0;
    hit  = 1'b0;
    if (key.group == CNT_GROUP_PORTS) begin
      unique case (key.block)
        2'd0: begin
          hit  = int'(key.kind) < PORT_KINDS;
          base = CNT_KIND_INDEX_W'(BASE_LOCAL);
        end
        2'd1: begin
          hit  = int'(key.kind) < PORT_KINDS;
          base = CNT_KIND_INDEX_W'(BASE_SPAN);
        end
        2'd2: begin
          hit  = int'(key.kind) < L2S_KINDS;
          base = CNT_KIND_INDEX_W'(BASE_L2S);
        end
        default: begin
          hit  = int'(key.kind) < S2L_KINDS;
          base = CNT_KIND_INDEX_W'(BASE_S2L);
        end
      endcase
    end else if (key.group == CNT_GROUP_DEEP && key.block == 2'd0) begin
      hit  = (int'(key.kind) < DEEP_KINDS)
             || (int'(key.kind) == KIND_HBM_RESP && int'(cls) < HBM_RESP_CLASSES);
      base = CNT_KIND_INDEX_W'(BASE_DEEP);
    end
    return '{hit: hit, slot: {base + CNT_KIND_INDEX_W'(key.kind), cls}};
  endfunction

  // Write data merged into a register under the byte strobes
  function automatic gtm_word_t merge_strobe(input gtm_word_t old_value, input gtm_word_t wdata,
                                             input logic [3:0] strb);
    gtm_word_t merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strb[lane] ? wdata[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

endpackage
