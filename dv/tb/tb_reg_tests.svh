  // REGISTER MAP TESTS

  import "DPI-C" function int gtm_header_reg(input string name, output int addr0, output int addr1,
                                             output int reset, output int mask);
  import "DPI-C" function int gtm_header_count();
  import "DPI-C" function int gtm_header_const(input string name);

  localparam int APB_WAIT_STATES = 1;  // every transfer but a counter read, APB timing section
  localparam int APB_COUNTER_READ_WAIT_STATES = 4;
  bit check_waits = 1'b0;
  localparam int EVENT_READ_CYCLES = 4;  // events this old are in a counter read
  localparam int RX_EVENT_LAG = 8;  // receive tlast to its counter event, at most

  typedef enum int {ACC_RO, ACC_RW, ACC_W1C, ACC_WO, ACC_CNT} reg_access_e;
  typedef enum int {
    CHK_NONE, CHK_RATE, CHK_QUANTA_STEP, CHK_PAUSE, CHK_QUANTUM, CHK_ALPHA, CHK_SEG_COUNT, CHK_REFILL, CHK_RESERVE
  } reg_check_e;

  typedef struct {
    string       name;
    int          cls;  // -1 for a register that is not per class
    logic [15:0] addr;
    reg_access_e access;
    logic [31:0] mask;
    logic [31:0] reset;
    reg_check_e  check;
  } reg_entry_t;

  reg_entry_t reg_table[$];

  // The register map, as the tables give it
  function automatic void add_reg(string name, logic [15:0] addr, reg_access_e access, logic [31:0] mask,
                                  logic [31:0] reset, reg_check_e check = CHK_NONE, int cls = -1);
    reg_entry_t entry;
    entry.name   = name;
    entry.cls    = cls;
    entry.addr   = addr;
    entry.access = access;
    entry.mask   = mask;
    entry.reset  = reset;
    entry.check  = check;
    reg_table.push_back(entry);
  endfunction

  function automatic void add_class_regs(string name, logic [15:0] base, int stride, reg_access_e access,
                                         logic [31:0] mask, logic [31:0] reset,
                                         reg_check_e check = CHK_NONE);
    for (int c = 0; c < NUM_CLASSES; c++) add_reg(name, base + 16'(stride * c), access, mask, reset, check, c);
  endfunction

  function automatic void build_reg_table();
    string side[2] = '{"LOCAL", "SPAN"};
    string cnt_names[$];
    logic [15:0] cnt_bases[$];
    if (reg_table.size() > 0) return;
    add_reg("ID", 16'h0000, ACC_RO, 32'hFFFF_FFFF, ID_VALUE);
    add_reg("LOCAL_RATE", 16'h0004, ACC_RW, 32'h3, 32'd2, CHK_RATE);
    add_reg("QUANTA_STEP", 16'h0008, ACC_RW, 32'h7FF, 32'd500, CHK_QUANTA_STEP);
    add_reg("IRQ_STATUS", 16'h0010, ACC_W1C, 32'h3F, 32'h0);
    add_reg("IRQ_ENABLE", 16'h0014, ACC_RW, 32'h3F, 32'h0);
    add_reg("CNT_CLEAR", 16'h0018, ACC_WO, 32'h1, 32'h0);
    for (int port = 0; port < 2; port++) begin
      logic [15:0] base = REG_PORT_BASE[port];
      add_reg({side[port], "_PCP_MAP"}, base + 16'h00, ACC_RW, 32'h7777_7777, 32'h7654_3210);
      add_reg({side[port], "_PORT_CTRL"}, base + 16'h04, ACC_RW, 32'h307, 32'h300);
      add_reg({side[port], "_PAUSE_TIME"}, base + 16'h08, ACC_RW, 32'hFFFF, 32'hFFFF, CHK_PAUSE);
      add_reg({side[port], "_SRC_MAC_LO"}, base + 16'h0C, ACC_RW, 32'hFFFF_FFFF, 32'(port + 1));
      add_reg({side[port], "_SRC_MAC_HI"}, base + 16'h10, ACC_RW, 32'hFFFF, 32'h0200);
      add_reg({side[port], "_STRICT"}, base + 16'h14, ACC_RW, 32'hFF, 32'h0);
      add_class_regs({side[port], "_DRR_QUANTUM"}, base + 16'h20, 4, ACC_RW, 32'hFFFF, 32'd9216, CHK_QUANTUM);
    end
    add_reg("L2S_LOSSLESS", 16'h0300, ACC_RW, 32'hFF, 32'hFF);
    add_reg("L2S_ALPHA", 16'h0304, ACC_RW, 32'hFFFF_FFFF, 32'h6666_6666, CHK_ALPHA);
    add_reg("L2S_POOL_LIMIT", 16'h0308, ACC_RW, 32'hFFFF_FFFF, 32'd3840);
    add_reg("L2S_HEADROOM", 16'h030C, ACC_RW, 32'hFFFF_FFFF, 32'd1280);
    add_reg("L2S_XON_DELTA", 16'h0318, ACC_RW, 32'hFFFF_FFFF, 32'd16);
    add_reg("S2L_LOSSLESS", 16'h0400, ACC_RW, 32'hFF, 32'hFF);
    add_reg("S2L_ALPHA", 16'h0404, ACC_RW, 32'hFFFF_FFFF, 32'h6666_6666, CHK_ALPHA);
    add_reg("S2L_POOL_LIMIT", 16'h0408, ACC_RW, 32'hFFFF_FFFF, 32'd62_000_000);
    add_reg("S2L_SPAN_KM", 16'h0410, ACC_RW, 32'hFF, 32'd100);
    add_reg("S2L_HDRM_EXTRA", 16'h0414, ACC_RW, 32'hFFFF_FFFF, 32'd16384);
    add_reg("S2L_XON_DELTA", 16'h0418, ACC_RW, 32'hFFFF_FFFF, 32'd65536);
    add_reg("SPILL_CTRL", 16'h0500, ACC_RW, 32'h1, 32'h1);
    add_reg("RESERVE_CELLS", 16'h0504, ACC_RW, 32'h1FFF, 32'd432, CHK_RESERVE);
    add_reg("FLUSH_CYCLES", 16'h0508, ACC_RW, 32'hFFFF, 32'd256);
    add_reg("HBM_BASE_LO", 16'h050C, ACC_RW, 32'hFFFF_0000, 32'h0);
    add_reg("HBM_BASE_HI", 16'h0510, ACC_RW, 32'hFF, 32'h0);
    add_reg("SEG_COUNT", 16'h0514, ACC_RW, 32'h7FF, 32'd1024, CHK_SEG_COUNT);
    add_class_regs("SPILL_CELLS", 16'h0520, 4, ACC_RW, 32'h1FFF, 32'd512);
    add_class_regs("REFILL_CELLS", 16'h0540, 4, ACC_RW, 32'h1FFF, 32'd480, CHK_REFILL);
    add_reg("PAUSE", 16'h0600, ACC_RO, 32'hFFFF, 32'h0);
    add_reg("XOFF", 16'h0604, ACC_RO, 32'hFFFF, 32'h0);
    add_reg("SPILL_MODE", 16'h0608, ACC_RO, 32'h1FF, 32'h0);
    add_reg("SEG_USED", 16'h060C, ACC_RO, 32'h7FF, 32'h0);
    add_reg("POOL_A_FREE", 16'h0610, ACC_RO, 32'h1FFF, 32'd4088);
    add_reg("POOL_B_FREE", 16'h0614, ACC_RO, 32'h1FFF, 32'd4080);
    add_reg("L2S_TOTAL", 16'h0618, ACC_RO, 32'hFFFF_FFFF, 32'h0);
    add_reg("S2L_TOTAL", 16'h061C, ACC_RO, 32'hFFFF_FFFF, 32'h0);
    add_reg("S2L_HEADROOM", 16'h0620, ACC_RO, 32'hFFFF_FFFF, 32'd12_284_816);
    add_class_regs("L2S_USE", 16'h0640, 4, ACC_RO, 32'hFFFF_FFFF, 32'h0);
    add_class_regs("S2L_USE", 16'h0660, 4, ACC_RO, 32'hFFFF_FFFF, 32'h0);

    cnt_names = '{"LOCAL_RX_FRAMES", "LOCAL_RX_BYTES", "LOCAL_TX_FRAMES", "LOCAL_TX_BYTES", "LOCAL_RX_ERR",
                  "LOCAL_RUNT", "LOCAL_GIANT", "LOCAL_MAC_CTRL", "LOCAL_PFC_RX", "LOCAL_PFC_TX",
                  "SPAN_RX_FRAMES", "SPAN_RX_BYTES", "SPAN_TX_FRAMES", "SPAN_TX_BYTES", "SPAN_RX_ERR",
                  "SPAN_RUNT", "SPAN_GIANT", "SPAN_MAC_CTRL", "SPAN_PFC_RX", "SPAN_PFC_TX",
                  "L2S_ACCEPT_FRAMES", "L2S_ACCEPT_BYTES", "L2S_LOSSY_DROP", "L2S_OVERRUN_DROP",
                  "S2L_ACCEPT_FRAMES", "S2L_ACCEPT_BYTES", "S2L_LOSSY_DROP", "S2L_OVERRUN_DROP",
                  "S2L_SPILL_FRAMES", "S2L_SPILL_BYTES", "REFILL_FRAMES", "REFILL_BYTES",
                  "HBM_ERR_FRAMES", "HBM_LOST_FRAMES", "SEG_DROP_FRAMES"};
    cnt_bases = '{16'h1000, 16'h1040, 16'h1080, 16'h10C0, 16'h1100, 16'h1140, 16'h1180, 16'h11C0, 16'h1200,
                  16'h1240, 16'h1400, 16'h1440, 16'h1480, 16'h14C0, 16'h1500, 16'h1540, 16'h1580, 16'h15C0,
                  16'h1600, 16'h1640, 16'h1800, 16'h1840, 16'h1880, 16'h18C0, 16'h1C00, 16'h1C40, 16'h1C80,
                  16'h1CC0, 16'h1D00, 16'h1D40, 16'h2000, 16'h2040, 16'h2080, 16'h20C0, 16'h2100};
    foreach (cnt_names[i]) add_class_regs(cnt_names[i], cnt_bases[i], 8, ACC_CNT, 32'hFFFF_FFFF, 32'h0);
    add_reg("HBM_WR_RESP_ERR", 16'h2140, ACC_CNT, 32'hFFFF_FFFF, 32'h0);
    add_reg("HBM_RD_RESP_ERR", 16'h2148, ACC_CNT, 32'hFFFF_FFFF, 32'h0);
  endfunction

  // Addresses in no table: gaps inside every block, past the last counter and
  // outside the blocks. The high word of a counter is mapped, so none is here.
  logic [15:0] unmapped_addrs[$] = '{
    16'h000C, 16'h001C, 16'h0020, 16'h00FC, 16'h0118, 16'h011C, 16'h0140, 16'h01FC, 16'h0218, 16'h021C,
    16'h0240, 16'h0310, 16'h0314, 16'h031C, 16'h0320, 16'h040C, 16'h041C, 16'h0420, 16'h0518, 16'h051C,
    16'h0560, 16'h05FC, 16'h0624, 16'h063C, 16'h0680, 16'h06FC, 16'h0700, 16'h0800, 16'h0FFC, 16'h1280,
    16'h13FC, 16'h1680, 16'h17FC, 16'h1900, 16'h1BFC, 16'h1D80, 16'h1FFC, 16'h2150, 16'h2200, 16'h3000,
    16'h8000, 16'hFFFC};

  function automatic bit reg_legal(reg_check_e check, logic [31:0] value);
    case (check)
      CHK_RATE: return value[1:0] != 2'd3;
      CHK_QUANTA_STEP: return value[10:0] >= 11'd4;
      CHK_PAUSE: return value[15:0] >= 16'd512;
      CHK_QUANTUM: return value[15:0] != 16'd0;
      CHK_ALPHA: begin
        for (int c = 0; c < NUM_CLASSES; c++) if (value[4*c+:4] > 4'd9) return 1'b0;
        return 1'b1;
      end
      CHK_SEG_COUNT: return value[10:0] >= 11'd9 && value[10:0] <= 11'd1024;
      CHK_REFILL: return value[12:0] >= 13'd448;
      CHK_RESERVE: return value[12:0] >= 13'd317;
      default: return 1'b1;
    endcase
  endfunction

  function automatic string reg_label(reg_entry_t entry);
    if (entry.cls < 0) return entry.name;
    return $sformatf("%s[%0d]", entry.name, entry.cls);
  endfunction

  task automatic apb_expect(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            input bit expect_err, output logic [31:0] rdata, input logic [3:0] strb = 4'hF);
    logic slverr;
    u_apb.access(write, addr, wdata, rdata, slverr, strb);
    if (slverr !== expect_err)
      tb_error($sformatf("apb: %s of %h (data %h strobe %b) gave PSLVERR %b, expected %b",
                         write ? "write" : "read", addr, wdata, strb, slverr, expect_err));
    if (!write && $isunknown(rdata)) tb_error($sformatf("apb: read of %h returned X", addr));
    if (check_waits) begin
      int expected = APB_WAIT_STATES;
      foreach (reg_table[i]) begin
        if (!write && reg_table[i].access == ACC_CNT && (addr == reg_table[i].addr || addr == reg_table[i].addr + 16'd4))
          expected = APB_COUNTER_READ_WAIT_STATES;
      end
      if (u_apb.last_waits != expected)
        tb_error($sformatf("apb: %s of %h took %0d wait states, expected %0d", write ? "write" : "read", addr,
                           u_apb.last_waits, expected));
    end
  endtask

  task automatic expect_value(string name, logic [15:0] addr, logic [31:0] expected);
    logic [31:0] value;
    apb_expect(1'b0, addr, '0, 1'b0, value);
    if (value !== expected) tb_error($sformatf("%s at %h reads %h, expected %h", name, addr, value, expected));
  endtask

  // Every register reads its reset value, and both words of every counter read zero
  task automatic check_reset_values(string label, bit skip_counters = 1'b0);
    logic [31:0] value;
    foreach (reg_table[i]) begin
      if (skip_counters && reg_table[i].access == ACC_CNT) continue;
      apb_expect(1'b0, reg_table[i].addr, '0, 1'b0, value);
      if (reg_table[i].access == ACC_CNT) begin
        logic [31:0] high;
        apb_expect(1'b0, reg_table[i].addr + 16'd4, '0, 1'b0, high);
        if (value != 0 || high != 0)
          tb_error($sformatf("%s: counter %s reads %h%h, expected zero", label, reg_label(reg_table[i]), high,
                             value));
      end else if (value !== reg_table[i].reset)
        tb_error($sformatf("%s: %s reads %h, reset value %h", label, reg_label(reg_table[i]), value,
                           reg_table[i].reset));
    end
  endtask

  // Access types, reserved bits and refused values of one register
  task automatic sweep_register(reg_entry_t entry);
    logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
    logic [31:0] value;
    logic [31:0] current;
    logic [31:0] dummy;
    string       label = reg_label(entry);
    case (entry.access)
      ACC_RW: begin
        current = entry.reset;
        foreach (patterns[i]) begin
          bit legal = reg_legal(entry.check, patterns[i] & entry.mask);
          apb_expect(1'b1, entry.addr, patterns[i], !legal, dummy);
          if (legal) current = patterns[i] & entry.mask;
          apb_expect(1'b0, entry.addr, '0, 1'b0, value);
          if (value !== current)
            tb_error($sformatf("%s: wrote %h (%s), reads %h, expected %h", label, patterns[i],
                               legal ? "legal" : "refused", value, current));
        end
        apb_expect(1'b1, entry.addr, entry.reset, 1'b0, dummy);
      end
      ACC_RO: begin
        apb_expect(1'b1, entry.addr, ~entry.reset, 1'b1, dummy);
        apb_expect(1'b0, entry.addr, '0, 1'b0, value);
        if (value !== entry.reset) tb_error($sformatf("%s: read-only register changed by a write to %h", label, value));
      end
      ACC_W1C: begin
        apb_expect(1'b1, entry.addr, 32'hFFFF_FFFF, 1'b0, dummy);
        apb_expect(1'b0, entry.addr, '0, 1'b0, value);
        if (value !== 32'h0) tb_error($sformatf("%s: reads %h after a write of ones with no cause", label, value));
      end
      ACC_WO: begin
        apb_expect(1'b1, entry.addr, 32'hFFFF_FFFF, 1'b0, dummy);
        apb_expect(1'b0, entry.addr, '0, 1'b0, value);
        if (value !== 32'h0) tb_error($sformatf("%s: write-only register reads %h", label, value));
      end
      ACC_CNT: begin
        apb_expect(1'b1, entry.addr + 16'd4, 32'hFFFF_FFFF, 1'b0, dummy);
        apb_expect(1'b1, entry.addr, 32'h1234_5678, 1'b0, dummy);
        apb_expect(1'b0, entry.addr, '0, 1'b0, value);
        apb_expect(1'b0, entry.addr + 16'd4, '0, 1'b0, current);
        if (value !== 32'h0 || current !== 32'h0)
          tb_error($sformatf("%s: counter reads %h%h after writes, expected zero", label, current, value));
      end
      default: ;
    endcase
  endtask

  // PSTRB merges bytes, and a checked field is judged on the merged word
  task automatic check_strobes();
    logic [31:0] dummy;
    logic [15:0] mac_lo = REG_PORT_BASE[PORT_LOCAL] + PORT_SRC_MAC_LO;
    logic [15:0] pause = REG_PORT_BASE[PORT_LOCAL] + PORT_PAUSE_TIME;
    logic [15:0] alpha = REG_ADM_BASE[DIR_L2S] + ADM_ALPHA;
    logic [15:0] step = 16'h0008;
    logic [15:0] quantum = REG_PORT_BASE[PORT_SPAN] + 16'h2C;
    apb_expect(1'b1, mac_lo, 32'hAABB_CCDD, 1'b0, dummy, 4'b0101);
    expect_value("LOCAL_SRC_MAC_LO after strobe 0101", mac_lo, 32'h00BB_00DD);
    apb_expect(1'b1, mac_lo, 32'h1122_3344, 1'b0, dummy, 4'b1000);
    expect_value("LOCAL_SRC_MAC_LO after strobe 1000", mac_lo, 32'h11BB_00DD);
    apb_expect(1'b1, mac_lo, 32'hFFFF_FFFF, 1'b0, dummy, 4'b0000);
    expect_value("LOCAL_SRC_MAC_LO after strobe 0000", mac_lo, 32'h11BB_00DD);
    apb_expect(1'b1, mac_lo, 32'h0000_0001, 1'b0, dummy);
    // 0xFFFF with byte 1 written as 0x01 is 511, below the limit
    apb_expect(1'b1, pause, 32'h0000_0100, 1'b1, dummy, 4'b0010);
    expect_value("LOCAL_PAUSE_TIME after a refused merged write", pause, 32'hFFFF);
    apb_expect(1'b1, pause, 32'h0000_0000, 1'b0, dummy, 4'b0001);
    expect_value("LOCAL_PAUSE_TIME after strobe 0001", pause, 32'hFF00);
    apb_expect(1'b1, pause, 32'h0000_0002, 1'b1, dummy, 4'b0011);
    expect_value("LOCAL_PAUSE_TIME after a refused write of 2", pause, 32'hFF00);
    apb_expect(1'b1, pause, 32'h0000_FFFF, 1'b0, dummy);
    apb_expect(1'b1, alpha, 32'h0000_000A, 1'b1, dummy, 4'b0001);
    expect_value("L2S_ALPHA after a refused code 10", alpha, 32'h6666_6666);
    apb_expect(1'b1, alpha, 32'h0000_0009, 1'b0, dummy, 4'b0001);
    expect_value("L2S_ALPHA after code 9 in byte 0", alpha, 32'h6666_6609);
    apb_expect(1'b1, alpha, 32'h6666_6666, 1'b0, dummy);
    // 0x103 with byte 1 written as 0 is a step of 3, which stops the 25 Gb/s timers
    apb_expect(1'b1, step, 32'h0000_0103, 1'b0, dummy);
    apb_expect(1'b1, step, 32'h0000_0000, 1'b1, dummy, 4'b0010);
    expect_value("QUANTA_STEP after a refused merged write of 3", step, 32'h103);
    apb_expect(1'b1, step, 32'h0000_0004, 1'b0, dummy, 4'b0011);
    expect_value("QUANTA_STEP after a write of 4", step, 32'h4);
    apb_expect(1'b1, step, 32'h0000_0800, 1'b1, dummy);
    expect_value("QUANTA_STEP after a refused write of bit 11 only", step, 32'h4);
    apb_expect(1'b1, step, 32'd500, 1'b0, dummy);
    // 0x2400 with byte 1 written as 0 is a quantum of 0
    apb_expect(1'b1, quantum, 32'hFFFF_0000, 1'b1, dummy, 4'b0010);
    expect_value("SPAN_DRR_QUANTUM[3] after a refused merged write of 0", quantum, 32'd9216);
    apb_expect(1'b1, quantum, 32'h0000_0001, 1'b0, dummy);
    apb_expect(1'b1, quantum, 32'h0000_0000, 1'b1, dummy, 4'b0001);
    expect_value("SPAN_DRR_QUANTUM[3] after a refused merged write of 0", quantum, 32'd1);
    apb_expect(1'b1, quantum, 32'd9216, 1'b0, dummy);
    // A read-only register refuses a write whatever its strobes
    apb_expect(1'b1, REG_ID, 32'h0, 1'b1, dummy, 4'b0000);
  endtask

  task automatic test_reg_map();
    logic [31:0] value;
    logic [31:0] dummy;
    int          counters = 0;
    start_test();
    build_reg_table();
    u_apb.min_waits = 1 << 30;
    u_apb.max_waits = 0;
    check_waits     = 1'b1;
    if (irq !== 1'b0) tb_error("o_irq is not low after reset");
    check_reset_values("after reset");
    foreach (reg_table[i]) begin
      sweep_register(reg_table[i]);
      if (reg_table[i].access == ACC_CNT) counters++;
    end
    foreach (unmapped_addrs[i]) begin
      apb_expect(1'b0, unmapped_addrs[i], '0, 1'b1, value);
      if (value !== 32'h0) tb_error($sformatf("unmapped address %h reads %h", unmapped_addrs[i], value));
      apb_expect(1'b1, unmapped_addrs[i], 32'hFFFF_FFFF, 1'b1, dummy);
    end
    check_strobes();
    // Nothing written above may have stuck, whatever address it aliased to
    check_reset_values("after the sweep");
    check_waits = 1'b0;
    if (u_apb.min_waits != APB_WAIT_STATES || u_apb.max_waits != APB_COUNTER_READ_WAIT_STATES)
      tb_error($sformatf("APB wait states from %0d to %0d, the map gives %0d and %0d for counter reads",
                         u_apb.min_waits, u_apb.max_waits, APB_WAIT_STATES, APB_COUNTER_READ_WAIT_STATES));
    $display("reg map: %0d registers and counter words, %0d counters, %0d unmapped addresses, %0d APB transfers, wait states %0d to %0d",
             reg_table.size(), counters, unmapped_addrs.size(), u_apb.accesses, u_apb.min_waits,
             u_apb.max_waits);
    if (irq !== 1'b0) tb_error("o_irq rose during the sweep");
    // PFC frames of the sweep's transient XOFF were counted and then cleared
    model.clear();
    smoke_traffic();
  endtask

  // A few frames each way on the reset configuration, counted per class
  task automatic smoke_traffic();
    set_span_km(0);
    apb_sync();
    send_frames(PORT_LOCAL, 24, 60, 1500, 8'hFF);
    send_frames(PORT_SPAN, 24, 60, 1500, 8'hFF);
    drain(200_000);
    check_class_counters(1'b1);
    check_idle();
  endtask

  // The C header against the map tables and against the block itself
  task automatic test_reg_header();
    int          addr0;
    int          addr1;
    int          reset;
    int          mask;
    int          matched = 0;
    string       seen[string];
    logic [31:0] value;
    start_test();
    build_reg_table();
    foreach (reg_table[i]) begin
      reg_entry_t entry = reg_table[i];
      logic [31:0] expected_addr;
      if (entry.cls > 0 || seen.exists(entry.name)) continue;
      seen[entry.name] = 1'b1;
      if (!gtm_header_reg(entry.name, addr0, addr1, reset, mask)) begin
        tb_error($sformatf("header lacks %s", entry.name));
        continue;
      end
      matched++;
      if (addr0 != int'(entry.addr))
        tb_error($sformatf("header puts %s at %h, the map at %h", entry.name, addr0, entry.addr));
      if (entry.cls == 0) begin
        int stride = (entry.access == ACC_CNT) ? 8 : 4;
        if (addr1 - addr0 != stride)
          tb_error($sformatf("header steps %s by %0d bytes a class, the map by %0d", entry.name, addr1 - addr0,
                             stride));
      end
      if (entry.access != ACC_CNT) begin
        if (32'(reset) != entry.reset)
          tb_error($sformatf("header reset of %s is %h, the map gives %h", entry.name, reset, entry.reset));
        if (32'(mask) != entry.mask)
          tb_error($sformatf("header fields of %s cover %h, the map %h", entry.name, mask, entry.mask));
      end

      // The block at the header's address: reset value, and every field bit writable
      apb_expect(1'b0, 16'(addr0), '0, 1'b0, value);
      if (entry.access != ACC_CNT && value !== 32'(reset))
        tb_error($sformatf("block reads %h at the header's %s (%h), header reset %h", value, entry.name, addr0,
                           reset));
      if (entry.access == ACC_RW && reg_legal(entry.check, 32'(mask))) begin
        logic [31:0] dummy;
        apb_expect(1'b1, 16'(addr0), 32'(mask), 1'b0, dummy);
        apb_expect(1'b0, 16'(addr0), '0, 1'b0, value);
        if (value !== 32'(mask))
          tb_error($sformatf("block keeps %h of the header's field bits %h of %s", value, mask, entry.name));
        apb_expect(1'b1, 16'(addr0), 32'(reset), 1'b0, dummy);
      end
      if (entry.cls == 0) apb_expect(1'b0, 16'(addr1), '0, 1'b0, value);
    end
    if (matched != gtm_header_count())
      tb_error($sformatf("header lists %0d registers, the map %0d", gtm_header_count(), matched));

    // Cause bits and write limits
    foreach (irq_names[i])
      if (gtm_header_const(irq_names[i]) != (1 << i))
        tb_error($sformatf("header %s is %h, cause bit %0d", irq_names[i], gtm_header_const(irq_names[i]), i));
    if (gtm_header_const("QUANTA_STEP_MIN") != 4) tb_error("header QUANTA_STEP_MIN is not 4");
    if (gtm_header_const("PAUSE_TIME_MIN") != 512) tb_error("header PAUSE_TIME_MIN is not 512");
    if (gtm_header_const("DRR_QUANTUM_MIN") != 1) tb_error("header DRR_QUANTUM_MIN is not 1");
    if (gtm_header_const("REFILL_CELLS_MIN") != 448) tb_error("header REFILL_CELLS_MIN is not 448");
    if (gtm_header_const("RESERVE_CELLS_MIN") != 317) tb_error("header RESERVE_CELLS_MIN is not 317");
    if (gtm_header_const("SEG_COUNT_MIN") != 9) tb_error("header SEG_COUNT_MIN is not 9");
    if (gtm_header_const("ALPHA_CODE_MAX") != 9) tb_error("header ALPHA_CODE_MAX is not 9");
    if (gtm_header_const("SEG_COUNT_MAX") != 1024) tb_error("header SEG_COUNT_MAX is not 1024");
    if (gtm_header_const("CNT_HI") != 4) tb_error("header CNT_HI is not 4");
    $display("reg header: %0d registers and counters compared with the map and the block", matched);
    smoke_traffic();
  endtask

  string irq_names[6] = '{"IRQ_L2S_OVERRUN", "IRQ_S2L_OVERRUN", "IRQ_HBM_WR_ERR", "IRQ_HBM_RD_ERR", "IRQ_SEG_DROP",
                          "IRQ_FRAMES_LOST"};

  // PER-CLASS COUNTERS AGAINST THE MODEL
  task automatic expect_class_counter(string name, logic [15:0] base, int cls, longint expected);
    longint value;
    read_counter(base + 16'(8 * cls), value);
    if (value != expected) tb_error($sformatf("%s[%0d] is %0d, expected %0d", name, cls, value, expected));
  endtask

  // Every per-class counter after a drain. With deep_clean no HBM error or
  // segment drop happened, so every spilled frame was refilled exactly once.
  task automatic check_class_counters(bit deep_clean);
    string side[2] = '{"LOCAL", "SPAN"};
    string dname[2] = '{"L2S", "S2L"};
    for (int port = 0; port < 2; port++) begin
      logic [15:0] base = CNT_PORT_BASE[port];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        expect_class_counter({side[port], "_RX_FRAMES"}, base + 16'h000, c, model.rx_data_c[port][c]);
        expect_class_counter({side[port], "_RX_BYTES"}, base + 16'h040, c, model.rx_bytes_c[port][c]);
        expect_class_counter({side[port], "_TX_FRAMES"}, base + 16'h080, c, model.tx_data_c[port][c]);
        expect_class_counter({side[port], "_TX_BYTES"}, base + 16'h0C0, c, model.tx_bytes_c[port][c]);
        expect_class_counter({side[port], "_RX_ERR"}, base + 16'h100, c, model.rx_err_c[port][c]);
        expect_class_counter({side[port], "_RUNT"}, base + 16'h140, c, model.runt_c[port][c]);
        expect_class_counter({side[port], "_GIANT"}, base + 16'h180, c, model.giant_c[port][c]);
        expect_class_counter({side[port], "_MAC_CTRL"}, base + 16'h1C0, c, model.mac_ctrl_c[port][c]);
        expect_class_counter({side[port], "_PFC_RX"}, base + 16'h200, c, model.pfc_rx_class[port][c]);
        expect_class_counter({side[port], "_PFC_TX"}, base + 16'h240, c, model.pfc_tx_class[port][c]);
      end
    end
    for (int dir = 0; dir < 2; dir++) begin
      int          port = (dir == DIR_L2S) ? PORT_LOCAL : PORT_SPAN;
      logic [15:0] base = CNT_ADM_BASE[dir];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        longint frames = model.rx_data_c[port][c] - model.lossy_drops[dir][c] - model.overrun_drops[dir][c];
        longint bytes = model.rx_bytes_c[port][c] - model.lossy_drop_bytes[dir][c]
                        - model.overrun_drop_bytes[dir][c];
        expect_class_counter({dname[dir], "_ACCEPT_FRAMES"}, base + 16'h000, c, frames);
        expect_class_counter({dname[dir], "_ACCEPT_BYTES"}, base + 16'h040, c, bytes);
        expect_class_counter({dname[dir], "_LOSSY_DROP"}, base + 16'h080, c, model.lossy_drops[dir][c]);
        expect_class_counter({dname[dir], "_OVERRUN_DROP"}, base + 16'h0C0, c, model.overrun_drops[dir][c]);
      end
    end
    if (deep_clean) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        longint spilled;
        longint spilled_bytes;
        longint refilled;
        longint refilled_bytes;
        read_counter(16'h1D00 + 16'(8 * c), spilled);
        read_counter(16'h1D40 + 16'(8 * c), spilled_bytes);
        read_counter(16'h2000 + 16'(8 * c), refilled);
        read_counter(16'h2040 + 16'(8 * c), refilled_bytes);
        if (spilled != refilled || spilled_bytes != refilled_bytes)
          tb_error($sformatf("class %0d: %0d frames (%0d bytes) spilled, %0d (%0d bytes) refilled", c, spilled,
                             spilled_bytes, refilled, refilled_bytes));
        expect_class_counter("HBM_ERR_FRAMES", 16'h2080, c, 0);
        expect_class_counter("HBM_LOST_FRAMES", 16'h20C0, c, 0);
        expect_class_counter("SEG_DROP_FRAMES", 16'h2100, c, 0);
      end
      begin
        longint value;
        read_counter(16'h2140, value);
        if (value != 0) tb_error($sformatf("HBM_WR_RESP_ERR is %0d", value));
        read_counter(16'h2148, value);
        if (value != 0) tb_error($sformatf("HBM_RD_RESP_ERR is %0d", value));
      end
    end
  endtask

  // Mixed traffic with drops and errors on both ports, lossy classes and a
  // spilled class, then every counter; CNT_CLEAR and a one-counter clear, then again
  // Good PFC frames only in a round at line rate, because the pause reaction
  // bound holds only while the MAC takes beats at its line rate
  task automatic mixed_round(int frames, bit with_pfc);
    for (int port = 0; port < 2; port++) begin
      int dir = (port == PORT_LOCAL) ? DIR_L2S : DIR_S2L;
      logic [47:0] src = (port == PORT_LOCAL) ? 48'h02_00_00_00_00_0A : 48'h02_00_00_00_00_0B;
      for (int i = 0; i < frames; i++) begin
        gtm_frame f;
        int kind = $urandom_range(19);
        int prio = $urandom_range(NUM_PRIOS - 1);
        case (kind)
          0: f = new_frame(dir, $urandom_range(20, 59), prio);
          1: f = new_frame(dir, $urandom_range(9213, 9600), prio);
          2: begin
            f = new_frame(dir, random_length(60, 9212), prio);
            f.err = 1'b1;
          end
          3: f = ctl_ref[(port == PORT_LOCAL) ? $urandom_range(2) : 3 + $urandom_range(2)].copy();
          4: begin
            f = pfc_ref[pfc_key(src, 8'h01, one_time(0, 100))].copy();
            f.err = 1'b1;
          end
          5: begin
            if (with_pfc) f = pfc_ref[pfc_key(src, 8'(1 << prio), one_time(prio, 50))].copy();
            else f = new_frame(dir, random_length(60, 4000), prio);
          end
          6, 7: f = new_frame(dir, random_length(60, 1500), -1);
          default: f = new_frame(dir, random_length(60, 4000), prio);
        endcase
        if (port == PORT_LOCAL) u_local.queue_frame(f);
        else u_span.queue_frame(f);
      end
    end
  endtask

  task automatic test_counters_mixed();
    longint value;
    start_test();
    set_span_km(0);
    // Lossy classes 6 and 7 in both directions, a pool B limit low enough for
    // span-to-local lossy drops, and the default class 3 on local RX and 5 on span RX
    set_lossless(DIR_L2S, 8'h3F);
    set_lossless(DIR_S2L, 8'h3F);
    set_pool_limit(DIR_S2L, 34_816 + 200_000);
    set_port_ctrl(PORT_LOCAL, 3, 1'b1, 1'b1);
    set_port_ctrl(PORT_SPAN, 5, 1'b1, 1'b1);
    u_local.untagged_prio = 3;
    u_span.untagged_prio = 5;
    apb_sync();
    u_hbm.set_seed(int'(seed));
    u_hbm.set_latency(200, 200);
    u_hbm.set_backpressure(20);
    model.check_xoff_prediction = 1'b0;
    model.refresh_slack_cycles = 64.0;

    // Round 1: class 1 of span-to-local paused, so it spills, and both
    // transmit ports slowed so the lossy classes drop
    u_local.send_pfc(8'h02, one_time(1, 65535));
    wait_cycles(300);
    u_span.u_sink.stall_percent = 75;
    u_local.u_sink.stall_percent = 75;
    mixed_round(300, 1'b0);
    send_frames(PORT_LOCAL, 900, 60, 1500, 8'hC0);
    send_frames(PORT_SPAN, 900, 60, 1500, 8'hC0);
    send_frames(PORT_SPAN, 200, 60, 3000, 8'h02);
    while (u_local.pending() + u_span.pending() > 0 && now < watchdog_cycles - 200_000) wait_cycles(100);
    u_span.u_sink.stall_percent = 0;
    u_local.u_sink.stall_percent = 0;
    u_local.send_pfc(8'h02, one_time(1, 0));
    drain(200_000);
    read_counter(16'h1D00 + 16'd8, value);
    $display("counters mixed: class 1 spilled %0d frames, lossy drops %0d and %0d", value,
             model.total_lossy_drops(DIR_L2S), model.total_lossy_drops(DIR_S2L));
    if (value == 0) tb_error("class 1 never spilled");
    if (model.total_lossy_drops(DIR_L2S) == 0 || model.total_lossy_drops(DIR_S2L) == 0)
      tb_error("no lossy drop in one of the directions");
    check_class_counters(1'b1);
    check_counters();
    check_idle();

    // Clear every counter, then one counter through its high word with no strobe
    reg_write(REG_CNT_CLEAR, 32'h1);
    apb_sync();
    model.clear();
    build_reg_table();
    foreach (reg_table[i])
      if (reg_table[i].access == ACC_CNT) begin
        read_counter(reg_table[i].addr, value);
        if (value != 0) tb_error($sformatf("%s is %0d after CNT_CLEAR", reg_label(reg_table[i]), value));
      end

    // Round 2 on the same configuration, then a one-counter clear
    mixed_round(150, 1'b1);
    drain(200_000);
    check_class_counters(1'b1);
    begin
      logic [31:0] dummy;
      apb_expect(1'b1, CNT_PORT_BASE[PORT_LOCAL] + CNT_RX_FRAMES + 16'd12, 32'h0, 1'b0, dummy, 4'b0000);
      expect_class_counter("LOCAL_RX_FRAMES after its clear", CNT_PORT_BASE[PORT_LOCAL] + CNT_RX_FRAMES, 1, 0);
      expect_class_counter("LOCAL_RX_BYTES", CNT_PORT_BASE[PORT_LOCAL] + 16'h040, 1, model.rx_bytes_c[PORT_LOCAL][1]);
      expect_class_counter("LOCAL_RX_FRAMES", CNT_PORT_BASE[PORT_LOCAL] + CNT_RX_FRAMES, 2, model.rx_data_c[PORT_LOCAL][2]);
    end
  endtask

  // A counter read and a counter clear meeting receive events. An event
  // reaches the counter between 0 and RX_EVENT_LAG cycles after its tlast.
  longint rx_eof_cycles[$];

  always @(posedge clk) begin
    if (rst_n && lrx_tvalid && lrx_tready && lrx_tlast) rx_eof_cycles.push_back(now);
  end

  function automatic longint count_eofs(longint upto);
    longint count = 0;
    foreach (rx_eof_cycles[i]) if (rx_eof_cycles[i] <= upto) count++;
    return count;
  endfunction

  task automatic test_counter_race();
    logic [31:0] value;
    logic [31:0] dummy;
    longint      access;
    longint      clear_at = -1;
    longint      low;
    longint      high;
    int          reads = 0;
    int          in_window = 0;
    logic [15:0] addr = CNT_PORT_BASE[PORT_LOCAL] + CNT_RX_FRAMES + 16'd24;
    start_test();
    shallow_s2l();
    apb_sync();
    u_apb.idle_cycles = 0;
    rx_eof_cycles.delete();
    for (int i = 0; i < 3000; i++) u_local.queue_frame(new_frame(DIR_L2S, 60, 3));
    wait_cycles(200);
    while (u_local.pending() > 0 && reads < 1500) begin
      apb_expect(1'b0, addr, '0, 1'b0, value);
      access = u_apb.last_access_cycle;
      if (clear_at < 0) begin
        low  = count_eofs(access - EVENT_READ_CYCLES - RX_EVENT_LAG);
        high = count_eofs(access);
      end else begin
        low  = count_eofs(access - EVENT_READ_CYCLES - RX_EVENT_LAG) - count_eofs(clear_at - 1);
        high = count_eofs(access) - count_eofs(clear_at - RX_EVENT_LAG - 1);
      end
      reads++;
      if (low != high) in_window++;
      if (longint'(value) < low || longint'(value) > high)
        tb_error($sformatf("counter read in cycle %0d gave %0d, %0d to %0d frames expected", access, value, low,
                           high));
      if (reads == 700) begin
        apb_expect(1'b1, addr, 32'h0, 1'b0, dummy);
        clear_at = u_apb.last_access_cycle;
      end
    end
    if (reads < 1000) tb_error($sformatf("only %0d reads while frames arrived", reads));
    drain(100_000);
    begin
      longint final_value;
      longint kept_low = count_eofs(now) - count_eofs(clear_at - 1);
      longint kept_high = count_eofs(now) - count_eofs(clear_at - RX_EVENT_LAG - 1);
      read_counter(addr, final_value);
      $display("counter race: %0d reads, %0d with events in flight; after the clear %0d frames counted, %0d to %0d expected",
               reads, in_window, final_value, kept_low, kept_high);
      if (final_value < kept_low || final_value > kept_high)
        tb_error($sformatf("counter holds %0d frames after a clear in mid-traffic, %0d to %0d expected",
                           final_value, kept_low, kept_high));
    end
  endtask

  // INTERRUPTS
  task automatic read_irq(output logic [5:0] status);
    logic [31:0] value;
    reg_read(REG_IRQ_STATUS, value);
    status = value[5:0];
  endtask

  task automatic wait_irq_cause(int cause, longint max_cycles);
    logic [5:0] status = '0;
    longint     start = now;
    while (!status[cause] && now - start < max_cycles) begin
      wait_cycles(200);
      read_irq(status);
    end
    if (!status[cause]) tb_error($sformatf("IRQ_STATUS bit %0d not set after %0d cycles", cause, max_cycles));
  endtask

  // Cycle in which o_irq was last seen to change
  logic   irq_sampled = 1'b0;
  longint irq_change_cycle = -1;

  always @(posedge clk) begin
    if (irq !== irq_sampled) irq_change_cycle = now;
    irq_sampled = irq;
  end

  // Writes IRQ_ENABLE or IRQ_STATUS. When o_irq must change, it changes in the
  // cycle after PREADY.
  task automatic irq_write(logic [15:0] addr, logic [31:0] data, bit expected);
    logic [31:0] dummy;
    bit          irq_before = irq;
    apb_expect(1'b1, addr, data, 1'b0, dummy);
    wait_cycles(2);
    if (irq !== expected)
      tb_error($sformatf("o_irq is %b after a write of %h to %h, expected %b", irq, data, addr, expected));
    else if (irq_before !== expected && irq_change_cycle != u_apb.last_ready_cycle + 1)
      tb_error($sformatf("o_irq changed %0d cycles after PREADY of a write to %h, expected 1",
                         irq_change_cycle - u_apb.last_ready_cycle, addr));
  endtask

  // Overruns in both directions: each partner ignores our XOFF while its
  // class is paused at the other end
  task automatic test_irq_overrun();
    logic [5:0] status;
    start_test();
    shallow_s2l();
    apb_sync();
    model.expect_overrun = 1'b1;
    read_irq(status);
    if (status != 0 || irq !== 1'b0) tb_error("interrupt state not clear after reset");

    // Local to span: span TX paused for class 2, the local switch keeps sending
    u_local.honour_pfc = 1'b0;
    u_span.send_pfc(8'h04, one_time(2, 65535));
    wait_cycles(200);
    send_frames(PORT_LOCAL, 500, 1000, 1500, 8'h04);
    wait_irq_cause(0, 200_000);
    read_irq(status);
    if (status != 6'b000001) tb_error($sformatf("IRQ_STATUS %b, expected only l2s_overrun", status));
    if (irq !== 1'b0) tb_error("o_irq high with IRQ_ENABLE zero");
    irq_write(REG_IRQ_ENABLE, 32'h3E, 1'b0);
    irq_write(REG_IRQ_ENABLE, 32'h01, 1'b1);
    // The cause is still active, so a clear leaves the bit set or sets it again
    while (u_local.pending() > 0) wait_cycles(200);
    u_span.send_pfc(8'h04, one_time(2, 0));
    drain(200_000);
    u_local.honour_pfc = 1'b1;
    irq_write(REG_IRQ_STATUS, 32'h3E, 1'b1);
    irq_write(REG_IRQ_STATUS, 32'h01, 1'b0);
    read_irq(status);
    if (status != 0) tb_error($sformatf("IRQ_STATUS %b after write one to clear", status));

    // Span to local: local TX paused for class 4, the far extender keeps sending
    u_span.honour_pfc = 1'b0;
    u_local.send_pfc(8'h10, one_time(4, 65535));
    wait_cycles(200);
    send_frames(PORT_SPAN, 400, 1000, 1500, 8'h10);
    wait_irq_cause(1, 200_000);
    read_irq(status);
    if (status != 6'b000010) tb_error($sformatf("IRQ_STATUS %b, expected only s2l_overrun", status));
    if (irq !== 1'b0) tb_error("o_irq high for s2l_overrun with only bit 0 enabled");
    irq_write(REG_IRQ_ENABLE, 32'h02, 1'b1);
    irq_write(REG_IRQ_ENABLE, 32'h00, 1'b0);
    irq_write(REG_IRQ_ENABLE, 32'h3F, 1'b1);
    while (u_span.pending() > 0) wait_cycles(200);
    u_local.send_pfc(8'h10, one_time(4, 0));
    drain(200_000);
    u_span.honour_pfc = 1'b1;
    irq_write(REG_IRQ_STATUS, 32'h02, 1'b0);
    read_irq(status);
    if (status != 0) tb_error($sformatf("IRQ_STATUS %b after write one to clear", status));
    $display("irq overrun: %0d and %0d overrun events, model counts %0d and %0d frames missing",
             model.overrun_events[DIR_L2S], model.overrun_events[DIR_S2L], model.overrun_drops[DIR_L2S][2],
             model.overrun_drops[DIR_S2L][4]);
    if (model.overrun_drops[DIR_L2S][2] == 0 || model.overrun_drops[DIR_S2L][4] == 0)
      tb_error("an overrun was signalled but no frame is missing");
    check_class_counters(1'b1);
  endtask

  // The smallest segment pool: a paused class spills more than nine
  // segments hold, so it runs out and drops
  task automatic test_irq_seg_drop();
    logic [5:0] status;
    longint     drops;
    longint     spilled;
    longint     refilled;
    deep_setup();
    reg_write(REG_SEG_COUNT, 32'd9);
    apb_sync();
    model.expect_hbm_err = 1'b1;
    model.hbm_err_loose = 1'b1;
    model.tail_loss_ok = 1'b1;
    u_local.send_pfc(8'h02, one_time(1, 65535));
    wait_cycles(300);
    send_frames(PORT_SPAN, 500, 1400, 1500, 8'h02);
    while (u_span.pending() > 0) wait_cycles(200);
    wait_irq_cause(IRQ_SEG_DROP, 50_000);
    irq_write(REG_IRQ_ENABLE, 32'(1 << IRQ_SEG_DROP), 1'b1);
    u_local.send_pfc(8'h02, one_time(1, 0));
    drain(300_000);
    read_class_counter(CNT_SEG_DROP_FRAMES, 1, drops);
    read_class_counter(CNT_SPILL_FRAMES, 1, spilled);
    read_class_counter(CNT_REFILL_FRAMES, 1, refilled);
    $display("irq seg drop: %0d spilled, %0d refilled, %0d dropped for want of a segment, %0d frames missing",
             spilled, refilled, drops, model.hbm_gap_frames);
    if (drops == 0) tb_error("no segment drop counted");
    if (drops != model.hbm_gap_frames)
      tb_error($sformatf("SEG_DROP_FRAMES[1] is %0d, %0d frames missing", drops, model.hbm_gap_frames));
    if (refilled != spilled - drops)
      tb_error($sformatf("%0d refilled, expected %0d spilled less %0d dropped", refilled, spilled, drops));
    read_irq(status);
    if (status != 6'(1 << IRQ_SEG_DROP)) tb_error($sformatf("IRQ_STATUS %b, expected only seg_drop", status));
    irq_write(REG_IRQ_STATUS, 32'(1 << IRQ_SEG_DROP), 1'b0);
  endtask

  // HBM_BASE and SEG_COUNT are refused while a class spills
  task automatic test_reg_spill_refuse();
    logic [7:0]  mode;
    logic [31:0] dummy;
    longint      start;
    deep_setup();
    u_local.send_pfc(8'h20, one_time(5, 65535));
    wait_cycles(300);
    send_frames(PORT_SPAN, 200, 1000, 1500, 8'h20);
    start = now;
    mode = '0;
    while (!mode[5] && now - start < 100_000) begin
      wait_cycles(100);
      read_spill_mode(mode);
    end
    if (!mode[5]) tb_error("class 5 never spilled");
    apb_expect(1'b1, 16'h050C, 32'h0001_0000, 1'b1, dummy);
    apb_expect(1'b1, 16'h0510, 32'h0000_0001, 1'b1, dummy);
    apb_expect(1'b1, 16'h0514, 32'd512, 1'b1, dummy);
    apb_expect(1'b1, 16'h0514, 32'd1024, 1'b1, dummy);
    apb_expect(1'b1, 16'h0514, 32'h0000_0200, 1'b1, dummy, 4'b0010);
    expect_value("HBM_BASE_LO", 16'h050C, 32'h0);
    expect_value("HBM_BASE_HI", 16'h0510, 32'h0);
    expect_value("SEG_COUNT", 16'h0514, 32'd1024);
    // The other deep path settings stay writable
    apb_expect(1'b1, REG_FLUSH_CYCLES, 32'd300, 1'b0, dummy);
    expect_value("FLUSH_CYCLES", REG_FLUSH_CYCLES, 32'd300);
    u_local.send_pfc(8'h20, one_time(5, 0));
    drain(300_000);
    read_spill_mode(mode);
    if (mode != 0) tb_error($sformatf("SPILL_MODE %h after the drain", mode));
    apb_expect(1'b1, 16'h050C, 32'h0001_0000, 1'b0, dummy);
    apb_expect(1'b1, 16'h0510, 32'h0000_0001, 1'b0, dummy);
    apb_expect(1'b1, 16'h0514, 32'd512, 1'b0, dummy);
    expect_value("HBM_BASE_LO", 16'h050C, 32'h0001_0000);
    expect_value("HBM_BASE_HI", 16'h0510, 32'h1);
    expect_value("SEG_COUNT", 16'h0514, 32'd512);
    check_class_counters(1'b1);
    check_idle();
  endtask

  // After a hand-over the ring area stays locked until the join drops clk_en
  task automatic test_reg_hbm_clk_en();
    logic [31:0] mode;
    logic [31:0] after;
    logic [31:0] dummy;
    logic        slverr;
    longint      start;
    longint      seen_at = 0;
    longint      spilled;
    int          polls = 0;
    bit          window = 1'b0;
    bit          done = 1'b0;
    deep_setup();

    // Class 5 spills behind a local pause
    u_local.send_pfc(8'h20, one_time(5, 65535));
    wait_cycles(300);
    send_frames(PORT_SPAN, 200, 1000, 1500, 8'h20);
    start = now;
    mode = '0;
    while (!mode[5] && now - start < 100_000) begin
      wait_cycles(100);
      reg_read(REG_SPILL_MODE, mode);
    end
    if (!mode[5]) tb_error("class 5 never spilled");
    while (u_span.pending() > 0) wait_cycles(100);

    // Release with a trickle of class 5 frames, so that a SOF finds the ring
    // near and hands over while ring data is left
    u_local.send_pfc(8'h20, one_time(5, 0));
    start = now;
    fork
      while (!window && !done && now - start < 200_000) begin
        if (u_span.pending() == 0) send_frames(PORT_SPAN, 1, 1000, 1500, 8'h20);
        wait_cycles(300);
      end
      while (!window && !done && now - start < 200_000) begin
        reg_read(REG_SPILL_MODE, mode);
        polls++;
        if (mode[7:0] == 0 && mode[8]) window = 1'b1;
        else if (mode[8:0] == 0) done = 1'b1;
      end
    join

    // Refused while clk_en is set. The join can fall between the read and the
    // write, so SPILL_MODE is read again to judge a write that was taken.
    if (!window) begin
      tb_error($sformatf("SPILL_MODE never read clk_en with every spill bit clear (%0d reads, last %h)", polls,
                         mode));
    end else begin
      seen_at = now - start;
      u_apb.access(1'b1, 16'h050C, 32'h0001_0000, dummy, slverr, 4'hF);
      reg_read(REG_SPILL_MODE, after);
      $display("reg hbm clk_en: SPILL_MODE %h after %0d reads, %0d cycles after the release, PSLVERR %b, then SPILL_MODE %h",
               mode, polls, seen_at, slverr, after);
      if (!slverr && after[8])
        tb_error($sformatf("HBM_BASE_LO write taken while SPILL_MODE reads %h", after));
      else if (!slverr)
        tb_error("clk_en fell between the SPILL_MODE read and the HBM_BASE_LO write, so the case was not reached");
      else expect_value("HBM_BASE_LO", 16'h050C, 32'h0);
    end

    // Taken once everything has drained and spilling is off
    drain(300_000);
    set_spill_enable(1'b0);
    apb_sync();
    start = now;
    reg_read(REG_SPILL_MODE, mode);
    while (mode[8:0] != 0 && now - start < 50_000) begin
      wait_cycles(100);
      reg_read(REG_SPILL_MODE, mode);
    end
    if (mode[8:0] != 0) tb_error($sformatf("SPILL_MODE %h after the drain with spilling off", mode));
    apb_expect(1'b1, 16'h050C, 32'h0002_0000, 1'b0, dummy);
    expect_value("HBM_BASE_LO", 16'h050C, 32'h0002_0000);
    read_class_counter(CNT_SPILL_FRAMES, 5, spilled);
    $display("reg hbm clk_en: %0d class 5 frames spilled", spilled);
    if (spilled == 0) tb_error("no class 5 frame spilled");
    check_class_counters(1'b1);
    check_idle();
  endtask

  // Highest ring segment written since reset, from the AXI write addresses
  // with HBM_BASE at its reset value of 0
  int seg_written_top = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_written_top <= -1;
    end else if (hbm_awvalid && hbm_awready && int'(hbm_awaddr >> 16) > seg_written_top) begin
      seg_written_top <= int'(hbm_awaddr >> 16);
    end
  end

  // With every class idle, class 5 still holds its newest segment and the
  // segment manager holds the next one ready, so SEG_COUNT may not drop
  // below either
  task automatic test_reg_seg_held();
    logic [31:0] mode;
    logic [31:0] dummy;
    longint      start;
    int          newest;
    deep_setup();
    u_local.send_pfc(8'h20, one_time(5, 65535));
    wait_cycles(300);
    send_frames(PORT_SPAN, 720, 1000, 1500, 8'h20);
    start = now;
    mode = '0;
    while (!mode[5] && now - start < 100_000) begin
      wait_cycles(100);
      reg_read(REG_SPILL_MODE, mode);
    end
    if (!mode[5]) tb_error("class 5 never spilled");
    while (u_span.pending() > 0) wait_cycles(100);
    u_local.send_pfc(8'h20, one_time(5, 0));
    drain(600_000);
    set_spill_enable(1'b0);
    apb_sync();
    start = now;
    reg_read(REG_SPILL_MODE, mode);
    while (mode[8:0] != 0 && now - start < 50_000) begin
      wait_cycles(100);
      reg_read(REG_SPILL_MODE, mode);
    end
    if (mode[8:0] != 0) tb_error($sformatf("SPILL_MODE %h after the drain with spilling off", mode));

    newest = seg_written_top;
    $display("reg seg held: segments 0 to %0d written, SPILL_MODE %h", newest, mode);
    // Past the SEG_COUNT floor of 9, so both refusals come from the held segments
    if (newest < 9) tb_error($sformatf("only segments 0 to %0d written, ten or more expected", newest));
    expect_value("SEG_USED", 16'h060C, 32'd1);
    apb_expect(1'b1, 16'h0514, 32'(newest), 1'b1, dummy);
    apb_expect(1'b1, 16'h0514, 32'(newest + 1), 1'b1, dummy);
    expect_value("SEG_COUNT", 16'h0514, 32'd1024);
    apb_expect(1'b1, 16'h0514, 32'(newest + 2), 1'b0, dummy);
    expect_value("SEG_COUNT", 16'h0514, 32'(newest + 2));
    apb_expect(1'b1, 16'h0514, 32'd1024, 1'b0, dummy);
    expect_value("SEG_COUNT", 16'h0514, 32'd1024);
    check_class_counters(1'b1);
    check_idle();
  endtask

  // Registers written away from reset, traffic, a reset in mid-traffic, then
  // every register at reset and every counter at the model's count
  task automatic test_reg_reset_mid();
    logic [31:0] dummy;
    start_test();
    build_reg_table();
    shallow_s2l();
    apb_sync();
    foreach (reg_table[i]) begin
      reg_entry_t entry = reg_table[i];
      if (entry.access != ACC_RW) continue;
      // Settings that would stop the traffic keep their value
      if (entry.name inside {"LOCAL_PCP_MAP", "SPAN_PCP_MAP", "LOCAL_PORT_CTRL", "SPAN_PORT_CTRL",
                             "LOCAL_RATE", "QUANTA_STEP", "L2S_LOSSLESS", "S2L_LOSSLESS", "SPILL_CTRL",
                             "S2L_SPAN_KM", "S2L_POOL_LIMIT", "L2S_POOL_LIMIT", "L2S_HEADROOM",
                             "S2L_HDRM_EXTRA", "L2S_ALPHA", "S2L_ALPHA", "LOCAL_SRC_MAC_LO", "LOCAL_SRC_MAC_HI",
                             "SPAN_SRC_MAC_LO", "SPAN_SRC_MAC_HI", "LOCAL_PAUSE_TIME", "SPAN_PAUSE_TIME"})
        continue;
      if (entry.name inside {"L2S_XON_DELTA", "S2L_XON_DELTA"}) continue;
      if (!reg_legal(entry.check, 32'h5A5A_5A5A & entry.mask)) continue;
      apb_expect(1'b1, entry.addr, 32'h5A5A_5A5A, 1'b0, dummy);
      if (entry.name == "LOCAL_STRICT") model.cfg.local_port.strict = 8'h5A;
      if (entry.name == "SPAN_STRICT") model.cfg.span_port.strict = 8'h5A;
    end
    reg_write(REG_IRQ_ENABLE, 32'h3F);
    apb_sync();
    send_frames(PORT_LOCAL, 300, 60, 9212, 8'hFF, 10);
    send_frames(PORT_SPAN, 300, 60, 9212, 8'hFF, 10);
    wait_cycles($urandom_range(4000, 8000));
    reset_with_launch();
    if (irq !== 1'b0) tb_error("o_irq high after reset");
    drain(100_000);
    check_reset_values("after a reset in mid-traffic", 1'b1);
    check_class_counters(1'b1);
    check_idle();
  endtask

  initial begin
    wait (test_started);
    if (test_name == "reg_map") begin
      test_reg_map();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "reg_header") begin
      test_reg_header();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "counters_mixed") begin
      test_counters_mixed();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "counter_race") begin
      test_counter_race();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "irq_overrun") begin
      test_irq_overrun();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "irq_seg_drop") begin
      test_irq_seg_drop();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "reg_spill_refuse") begin
      test_reg_spill_refuse();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "reg_reset_mid") begin
      test_reg_reset_mid();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "reg_hbm_clk_en") begin
      test_reg_hbm_clk_en();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "reg_seg_held") begin
      test_reg_seg_held();
      report();
    end
  end

  string reg_test_names[$] = '{"reg_map", "reg_header", "counters_mixed", "counter_race", "irq_overrun",
                               "irq_seg_drop", "reg_spill_refuse", "reg_reset_mid",
                               "reg_hbm_clk_en", "reg_seg_held"};
