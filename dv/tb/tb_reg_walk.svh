// Register map walk: reset values, read-back, refused writes, interrupts and counter clears.

  typedef struct {
    string       name;
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
    logic [31:0] first;   // two legal values written and read back
    logic [31:0] second;
  } reg_spec_t;

  // Values are kept legal for the checked fields and keep S = P - H positive,
  // so no class goes XOFF while the block is idle.
  function automatic void reg_specs(ref reg_spec_t specs[$]);
    specs = '{
      '{"LOCAL_RATE", 16'h0004, 32'h3, 32'd2, 32'd1, 32'd0},
      '{"QUANTA_STEP", 16'h0008, 32'h7FF, 32'd500, 32'h5A5, 32'h25A},
      '{"IRQ_ENABLE", 16'h0014, 32'h3F, 32'd0, 32'h25, 32'h1A},
      '{"L2S_LOSSLESS", 16'h0300, 32'hFF, 32'hFF, 32'hA5, 32'h5A},
      '{"L2S_ALPHA", 16'h0304, 32'hFFFF_FFFF, 32'h6666_6666, 32'h0123_4567, 32'h9876_5432},
      '{"L2S_POOL_LIMIT", 16'h0308, 32'hFFFF_FFFF, 32'd3840, 32'hA5A5_A5A5, 32'h5A5A_5A5A},
      '{"L2S_HEADROOM", 16'h030C, 32'hFFFF_FFFF, 32'd1280, 32'h0000_0A5A, 32'h0000_05A5},
      '{"L2S_XON_DELTA", 16'h0318, 32'hFFFF_FFFF, 32'd16, 32'hA5A5_A5A5, 32'h5A5A_5A5A},
      '{"S2L_LOSSLESS", 16'h0400, 32'hFF, 32'hFF, 32'hA5, 32'h5A},
      '{"S2L_ALPHA", 16'h0404, 32'hFFFF_FFFF, 32'h6666_6666, 32'h9876_5432, 32'h0123_4567},
      '{"S2L_POOL_LIMIT", 16'h0408, 32'hFFFF_FFFF, 32'd62_000_000, 32'hA5A5_A5A5, 32'h5A5A_5A5A},
      '{"S2L_SPAN_KM", 16'h0410, 32'hFF, 32'd100, 32'hA5, 32'h5A},
      '{"S2L_HDRM_EXTRA", 16'h0414, 32'hFFFF_FFFF, 32'd16384, 32'h0000_A5A5, 32'h0000_5A5A},
      '{"S2L_XON_DELTA", 16'h0418, 32'hFFFF_FFFF, 32'd65536, 32'hA5A5_A5A5, 32'h5A5A_5A5A},
      '{"SPILL_CTRL", 16'h0500, 32'h1, 32'd1, 32'd0, 32'd1},
      '{"RESERVE_CELLS", 16'h0504, 32'h1FFF, 32'd432, 32'h05A5, 32'h1A5A},
      '{"FLUSH_CYCLES", 16'h0508, 32'hFFFF, 32'd256, 32'hA5A5, 32'h5A5A},
      '{"HBM_BASE_LO", 16'h050C, 32'hFFFF_FFFF, 32'd0, 32'hA5A5_0000, 32'h5A5A_0000},
      '{"HBM_BASE_HI", 16'h0510, 32'hFF, 32'd0, 32'hA5, 32'h5A},
      '{"SEG_COUNT", 16'h0514, 32'h7FF, 32'd1024, 32'h155, 32'h2AA}
    };
    for (int port = 0; port < 2; port++) begin
      string side = (port == PORT_LOCAL) ? "LOCAL" : "SPAN";
      logic [15:0] base = REG_PORT_BASE[port];
      specs.push_back('{{side, "_PCP_MAP"}, base + 16'h00, 32'h7777_7777, 32'h7654_3210, 32'h0123_4567,
                        32'h5555_2222});
      specs.push_back('{{side, "_PORT_CTRL"}, base + 16'h04, 32'h307, 32'h300, 32'h105, 32'h202});
      specs.push_back('{{side, "_PAUSE_TIME"}, base + 16'h08, 32'hFFFF, 32'hFFFF, 32'hA5A5, 32'h5A5A});
      specs.push_back('{{side, "_SRC_MAC_LO"}, base + 16'h0C, 32'hFFFF_FFFF, 32'(port + 1), 32'hA5A5_A5A5,
                        32'h5A5A_5A5A});
      specs.push_back('{{side, "_SRC_MAC_HI"}, base + 16'h10, 32'hFFFF, 32'h0200, 32'hA5A5, 32'h5A5A});
      specs.push_back('{{side, "_STRICT"}, base + 16'h14, 32'hFF, 32'h0, 32'hA5, 32'h5A});
      for (int c = 0; c < NUM_CLASSES; c++)
        specs.push_back('{$sformatf("%s_DRR_QUANTUM[%0d]", side, c), base + 16'h20 + 16'(4 * c), 32'hFFFF,
                          32'd9216, 32'hA5A5 ^ 32'(c), 32'h5A5A ^ 32'(c)});
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      specs.push_back('{$sformatf("SPILL_CELLS[%0d]", c), 16'h0520 + 16'(4 * c), 32'h1FFF, 32'd512,
                        32'h05A5 ^ 32'(c), 32'h1A5A ^ 32'(c)});
      specs.push_back('{$sformatf("REFILL_CELLS[%0d]", c), 16'h0540 + 16'(4 * c), 32'h1FFF, 32'd480,
                        32'h05A5 ^ 32'(c), 32'h1A5A ^ 32'(c)});
    end
  endfunction

  // A read of the whole word: bits outside the field read as zero
  task automatic expect_word(string name, logic [15:0] addr, logic [31:0] expected);
    expect_reg(name, addr, 32'hFFFF_FFFF, expected);
  endtask

  task automatic test_reg_walk();
    reg_spec_t   specs[$];
    logic [31:0] value;
    start_test();
    reg_specs(specs);

    // Reset values, then each register on its own
    foreach (specs[i]) expect_word(specs[i].name, specs[i].addr, specs[i].reset);
    expect_word("IRQ_STATUS", REG_IRQ_STATUS, 32'h0);
    expect_word("CNT_CLEAR", REG_CNT_CLEAR, 32'h0);
    expect_word("PAUSE", REG_PAUSE, 32'h0);
    expect_word("XOFF", REG_XOFF, 32'h0);
    expect_word("SPILL_MODE", REG_SPILL_MODE, 32'h0);
    expect_word("SEG_USED", 16'h060C, 32'h0);
    expect_word("POOL_A_FREE", REG_POOL_A_FREE, 32'd4088);
    expect_word("POOL_B_FREE", REG_POOL_B_FREE, 32'd4080);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expect_word($sformatf("L2S_USE[%0d]", c), REG_L2S_USE + 16'(4 * c), 32'h0);
      expect_word($sformatf("S2L_USE[%0d]", c), 16'h0660 + 16'(4 * c), 32'h0);
    end

    // Read-back of two values over the field, then the reset value again
    foreach (specs[i]) begin
      u_apb.write(specs[i].addr, specs[i].first);
      expect_word(specs[i].name, specs[i].addr, specs[i].first & specs[i].mask);
      u_apb.write(specs[i].addr, specs[i].second | ~specs[i].mask);
      expect_word(specs[i].name, specs[i].addr, specs[i].second & specs[i].mask);
      u_apb.write(specs[i].addr, specs[i].reset);
      expect_word(specs[i].name, specs[i].addr, specs[i].reset);
    end

    // Refused writes leave the register unchanged
    u_apb.write(16'h0548, 32'd447, 1'b1);
    expect_word("REFILL_CELLS[2]", 16'h0548, 32'd480);
    u_apb.write(16'h0548, 32'd448);
    expect_word("REFILL_CELLS[2]", 16'h0548, 32'd448);
    u_apb.write(16'h0548, 32'd480);
    u_apb.write(16'h0504, 32'd316, 1'b1);
    u_apb.write(16'h0504, 32'd0, 1'b1);
    expect_word("RESERVE_CELLS", 16'h0504, 32'd432);
    u_apb.write(16'h0504, 32'd317);
    expect_word("RESERVE_CELLS", 16'h0504, 32'd317);
    u_apb.write(16'h0504, 32'd432);
    u_apb.write(16'h0304, 32'h666A_6666, 1'b1);
    expect_word("L2S_ALPHA", 16'h0304, 32'h6666_6666);
    u_apb.write(16'h0404, 32'hF666_6666, 1'b1);
    expect_word("S2L_ALPHA", 16'h0404, 32'h6666_6666);
    u_apb.write(16'h0514, 32'd0, 1'b1);
    u_apb.write(16'h0514, 32'd1025, 1'b1);
    expect_word("SEG_COUNT", 16'h0514, 32'd1024);
    u_apb.write(16'h0514, 32'd8, 1'b1);
    expect_word("SEG_COUNT", 16'h0514, 32'd1024);
    u_apb.write(16'h0514, 32'd9);
    expect_word("SEG_COUNT", 16'h0514, 32'd9);
    u_apb.write(16'h0514, 32'd1024);
    u_apb.write(REG_PORT_BASE[PORT_SPAN] + 16'h08, 32'd511, 1'b1);
    expect_word("SPAN_PAUSE_TIME", REG_PORT_BASE[PORT_SPAN] + 16'h08, 32'hFFFF);
    u_apb.write(16'h0008, 32'd0, 1'b1);
    u_apb.write(16'h0008, 32'd3, 1'b1);
    expect_word("QUANTA_STEP", 16'h0008, 32'd500);
    u_apb.write(16'h0008, 32'h0000_0000, 1'b0, 4'b0001);
    expect_word("QUANTA_STEP", 16'h0008, 32'h100);
    u_apb.write(16'h0008, 32'h0000_F800, 1'b1, 4'b0010);
    expect_word("QUANTA_STEP", 16'h0008, 32'h100);
    u_apb.write(16'h0008, 32'd4);
    expect_word("QUANTA_STEP", 16'h0008, 32'd4);
    u_apb.write(16'h0008, 32'd500);
    for (int port = 0; port < 2; port++) begin
      logic [15:0] addr = REG_PORT_BASE[port] + 16'h20 + 16'(4 * (port + 5));
      string name = $sformatf("%s_DRR_QUANTUM[%0d]", port == PORT_LOCAL ? "LOCAL" : "SPAN", port + 5);
      u_apb.write(addr, 32'd0, 1'b1);
      u_apb.write(addr, 32'h0001_0000, 1'b1);
      expect_word(name, addr, 32'd9216);
      u_apb.write(addr, 32'd1);
      expect_word(name, addr, 32'd1);
      u_apb.write(addr, 32'h0000_0000, 1'b1, 4'b0001);
      expect_word(name, addr, 32'd1);
      u_apb.write(addr, 32'd9216);
    end
    u_apb.write(REG_PAUSE, 32'hFFFF_FFFF, 1'b1);
    u_apb.write(REG_POOL_A_FREE, 32'h0, 1'b1);
    expect_word("POOL_A_FREE", REG_POOL_A_FREE, 32'd4088);

    // Interrupts: no cause is set, so a write of ones to IRQ_STATUS changes nothing
    u_apb.write(REG_IRQ_ENABLE, 32'h3F);
    u_apb.write(REG_IRQ_STATUS, 32'h3F);
    expect_word("IRQ_STATUS", REG_IRQ_STATUS, 32'h0);
    wait_cycles(2);
    if (irq !== 1'b0) tb_error("o_irq high with no cause set");
    u_apb.write(REG_IRQ_ENABLE, 32'h0);

    // Counters: traffic, then a clear by a write to the high word and by CNT_CLEAR
    shallow_s2l();
    apb_sync();
    send_frames(PORT_LOCAL, 12, 60, 1500, 8'h01);
    send_frames(PORT_SPAN, 12, 60, 1500, 8'h01);
    drain(100_000);
    check_counters();
    reg_read(16'h1004, value);
    if (value !== 32'h0) tb_error($sformatf("LOCAL_RX_FRAMES[0] high word %h", value));
    reg_read(16'h1000, value);
    if (value !== 32'd12) tb_error($sformatf("LOCAL_RX_FRAMES[0] reads %0d, 12 expected", value));
    reg_read(16'h1004, value);
    if (value !== 32'h0) tb_error($sformatf("LOCAL_RX_FRAMES[0] latched high word %h", value));
    u_apb.write(16'h1004, 32'h0);
    expect_word("LOCAL_RX_FRAMES[0]", 16'h1000, 32'h0);
    reg_read(16'h1040, value);
    if (value == 32'h0) tb_error("LOCAL_RX_BYTES[0] reads 0 after traffic");
    u_apb.write(REG_CNT_CLEAR, 32'h1);
    expect_word("LOCAL_RX_BYTES[0]", 16'h1040, 32'h0);
    expect_word("LOCAL_RX_BYTES[0] high", 16'h1044, 32'h0);
    expect_word("SPAN_RX_FRAMES[0]", CNT_PORT_BASE[PORT_SPAN], 32'h0);
    expect_word("HBM_WR_RESP_ERR", 16'h2140, 32'h0);
    u_apb.write(16'h2148, 32'h0);
    expect_word("HBM_RD_RESP_ERR", 16'h2148, 32'h0);
    check_idle();
  endtask

  initial known_tests.push_back("reg_walk");

  initial begin
    wait (test_started);
    if (test_name == "reg_walk") begin
      test_reg_walk();
      report();
    end
  end
