  // COUNTER WRAP AND TEAR-FREE READS

  string counter_test_names[$] = '{"counter_wrap", "counter_tear", "counter_clear_cases"};

  localparam logic [15:0] CNT_RX_BYTES = 16'h0040;
  localparam longint TWO_32 = 64'h1_0000_0000;

  function automatic logic [15:0] class_counter(logic [15:0] base, int cls);
    return base + 16'(8 * cls);
  endfunction

  // Slot 8k + c of a counter in the counter store, kinds in address order
  function automatic int counter_slot(logic [15:0] addr);
    int offset;
    int kind;
    if (addr >= 16'h2140) return 35 * NUM_CLASSES + ((addr == 16'h2148) ? 1 : 0);
    if (addr >= 16'h2000) begin
      offset = int'(addr - 16'h2000);
      kind = 30;
    end else if (addr >= 16'h1C00) begin
      offset = int'(addr - 16'h1C00);
      kind = 24;
    end else if (addr >= 16'h1800) begin
      offset = int'(addr - 16'h1800);
      kind = 20;
    end else if (addr >= 16'h1400) begin
      offset = int'(addr - 16'h1400);
      kind = 10;
    end else begin
      offset = int'(addr - 16'h1000);
      kind = 0;
    end
    return (kind + offset / 64) * NUM_CLASSES + (offset % 64) / 8;
  endfunction

  task automatic expect_counter_value(string name, logic [15:0] addr, longint expected);
    longint value;
    read_counter(addr, value);
    if (value != expected) tb_error($sformatf("%s at %h reads %h, expected %h", name, addr, value, expected));
  endtask

  // Sets a counter word through the simulation model of the counter register
  // file, because APB can only clear a counter. The counter store's own
  // checking copy of the slot is set too, or its write check fails at the next
  // fold. The slot must be quiet, with no event and no fold in flight.
  task automatic poke_counter(logic [15:0] addr, longint value);
    @(posedge clk);
    dut.u_regs.u_cnt.u_rf.mem[counter_slot(addr)] = 64'(value);
    dut.u_regs.u_cnt.model_r[counter_slot(addr)] = 64'(value);
  endtask

  // Clear first, which sets the live bit with a zero word, and replace the
  // word once the clear has left the fold pipeline and its write history.
  task automatic preset_counter(string name, logic [15:0] addr, longint value, bit check = 1'b1);
    logic [31:0] unused;
    apb_expect(1'b1, addr, 32'h0, 1'b0, unused);
    wait_cycles(12);
    poke_counter(addr, value);
    wait_cycles(2);
    if (check) expect_counter_value({name, " after its preset"}, addr, value);
  endtask

  // BYTE AND FRAME COUNTERS THROUGH 2^32 AND 2^64
  task automatic test_counter_wrap();
    string       names[$];
    logic [15:0] addrs[$];
    longint      presets[$];
    longint      counts[$];
    longint      distance;
    start_test();
    set_span_km(0);
    apb_sync();

    // Class 1 local to span, class 2 span to local, each near a wrap
    names = '{"LOCAL_RX_BYTES[1]", "LOCAL_RX_FRAMES[1]", "SPAN_TX_BYTES[1]", "SPAN_TX_FRAMES[1]",
              "L2S_ACCEPT_BYTES[1]", "L2S_ACCEPT_FRAMES[1]", "SPAN_RX_BYTES[2]", "SPAN_RX_FRAMES[2]",
              "LOCAL_TX_BYTES[2]", "LOCAL_TX_FRAMES[2]", "S2L_ACCEPT_BYTES[2]", "S2L_ACCEPT_FRAMES[2]"};
    addrs = '{class_counter(16'h1040, 1), class_counter(16'h1000, 1), class_counter(16'h14C0, 1),
              class_counter(16'h1480, 1), class_counter(16'h1840, 1), class_counter(16'h1800, 1),
              class_counter(16'h1440, 2), class_counter(16'h1400, 2), class_counter(16'h10C0, 2),
              class_counter(16'h1080, 2), class_counter(16'h1C40, 2), class_counter(16'h1C00, 2)};
    presets = '{TWO_32 - 5000, TWO_32 - 3, -64'sd5000, -64'sd3, 64'h7_FFFF_F000, 64'hFF_FFFF_FFFE,
                -64'sd4000, TWO_32 - 2, TWO_32 - 4000, -64'sd2, 64'h7FFF_FFFF_FFFF_F800, 64'h1_FFFF_FFFF};
    foreach (addrs[i]) preset_counter(names[i], addrs[i], presets[i]);

    for (int i = 0; i < 12; i++) u_local.queue_frame(new_frame(DIR_L2S, 1000, 1));
    for (int i = 0; i < 12; i++) u_span.queue_frame(new_frame(DIR_S2L, 1000, 2));
    drain(100_000);

    counts = '{model.rx_bytes_c[PORT_LOCAL][1], model.rx_data_c[PORT_LOCAL][1], model.tx_bytes_c[PORT_SPAN][1],
               model.tx_data_c[PORT_SPAN][1], model.rx_bytes_c[PORT_LOCAL][1], model.rx_data_c[PORT_LOCAL][1],
               model.rx_bytes_c[PORT_SPAN][2], model.rx_data_c[PORT_SPAN][2], model.tx_bytes_c[PORT_LOCAL][2],
               model.tx_data_c[PORT_LOCAL][2], model.rx_bytes_c[PORT_SPAN][2], model.rx_data_c[PORT_SPAN][2]};
    foreach (addrs[i]) begin
      // a wrap of the low word or of the whole counter must have happened
      distance = ((presets[i] >>> 32) == -1) ? -presets[i] : TWO_32 - (presets[i] & 64'hFFFF_FFFF);
      if (counts[i] < distance)
        tb_error($sformatf("%s: %0d events do not reach the wrap %0d away", names[i], counts[i], distance));
      expect_counter_value(names[i], addrs[i], presets[i] + counts[i]);
    end
    $display("counter wrap: %0d counters preset below 2^32 or 2^64 wrapped with %0d and %0d frames of 1,000 bytes",
             addrs.size(), model.rx_data_c[PORT_LOCAL][1], model.rx_data_c[PORT_SPAN][2]);

    // Neighbours of the preset slots still follow the model
    expect_counter_value("LOCAL_RX_BYTES[0]", class_counter(16'h1040, 0), model.rx_bytes_c[PORT_LOCAL][0]);
    expect_counter_value("LOCAL_RX_BYTES[2]", class_counter(16'h1040, 2), model.rx_bytes_c[PORT_LOCAL][2]);
    expect_counter_value("SPAN_RX_BYTES[1]", class_counter(16'h1440, 1), model.rx_bytes_c[PORT_SPAN][1]);
    expect_counter_value("SPAN_RX_BYTES[3]", class_counter(16'h1440, 3), model.rx_bytes_c[PORT_SPAN][3]);
    check_idle();
  endtask

  // LOW WORD WRAPPING BETWEEN THE TWO READS OF A PAIR
  int     tear_class = 5;
  bit     tear_watch = 1'b0;
  longint tear_cycles[$];
  longint tear_bytes[$];

  always @(posedge clk) begin
    if (tear_watch && (tear_bytes.size() == 0 || tear_bytes[$] != model.rx_bytes_c[PORT_LOCAL][tear_class])) begin
      tear_cycles.push_back(now);
      tear_bytes.push_back(model.rx_bytes_c[PORT_LOCAL][tear_class]);
    end
  end

  // Bytes of the class seen by the model at or before a cycle
  function automatic longint tear_bytes_at(longint cycle);
    longint bytes = tear_bytes[0];
    foreach (tear_cycles[i]) if (tear_cycles[i] <= cycle) bytes = tear_bytes[i];
    return bytes;
  endfunction

  task automatic test_counter_tear();
    logic [15:0] addr = class_counter(16'h1040, 3);
    logic [31:0] low;
    logic [31:0] high;
    longint      base;
    longint      preset;
    int          pairs = 0;
    int          straddles = 0;
    start_test();
    set_span_km(0);
    apb_sync();

    // Directed: the low word wraps after the low-word read, with another
    // counter cleared before the high-word read
    preset = 64'h1_FFFF_F000;
    preset_counter("LOCAL_RX_BYTES[3]", addr, preset);
    for (int i = 0; i < 2; i++) u_local.queue_frame(new_frame(DIR_L2S, 1000, 3));
    drain(50_000);
    expect_word("LOCAL_RX_BYTES[3] low", addr, 32'(preset + model.rx_bytes_c[PORT_LOCAL][3]));
    for (int i = 0; i < 4; i++) u_local.queue_frame(new_frame(DIR_L2S, 1000, 3));
    drain(50_000);
    if (((preset + model.rx_bytes_c[PORT_LOCAL][3]) >>> 32) != 2) tb_error("the low word did not wrap");
    apb_expect(1'b1, class_counter(16'h1040, 4), 32'h0, 1'b0, low);
    expect_word("LOCAL_RX_BYTES[3] high after a wrap and another clear", addr + 16'd4, 32'h1);
    expect_word("LOCAL_RX_BYTES[3] high read again", addr + 16'd4, 32'h1);
    expect_counter_value("LOCAL_RX_BYTES[3]", addr, preset + model.rx_bytes_c[PORT_LOCAL][3]);

    // Under traffic: pairs read with a random gap while the low word wraps,
    // one wrap a round at 2^32 times the round
    addr = class_counter(16'h1040, tear_class);
    for (int round = 1; round <= 12; round++) begin
      longint boundary = longint'(round) * TWO_32;
      longint crossed = -1;
      bit     straddled = 1'b0;
      preset = boundary - 15_300;
      preset_counter("LOCAL_RX_BYTES[5]", addr, preset);
      base = model.rx_bytes_c[PORT_LOCAL][tear_class];
      tear_cycles = '{now};
      tear_bytes = '{base};
      tear_watch = 1'b1;
      for (int i = 0; i < 32; i++) u_local.queue_frame(new_frame(DIR_L2S, 1000, tear_class));
      while (u_local.pending() > 0) begin
        longint low_access;
        longint high_access;
        longint least;
        longint most;
        longint value;
        apb_expect(1'b0, addr, '0, 1'b0, low);
        low_access = u_apb.last_access_cycle;
        wait_cycles($urandom_range(20, 80));
        apb_expect(1'b0, addr + 16'd4, '0, 1'b0, high);
        high_access = u_apb.last_access_cycle;
        value = longint'({high, low});
        least = preset + tear_bytes_at(low_access - EVENT_READ_CYCLES - RX_EVENT_LAG) - base;
        most = preset + tear_bytes_at(low_access) - base;
        pairs++;
        if (value < least || value > most)
          tb_error($sformatf("pair read from cycle %0d gave %h, %h to %h expected", low_access, value, least, most));
        // the model sees a frame in its tlast cycle or the next, and the
        // counter event follows within RX_EVENT_LAG cycles
        foreach (tear_cycles[i])
          if (crossed < 0 && preset + tear_bytes[i] - base >= boundary) crossed = tear_cycles[i];
        if (!straddled && crossed > low_access && crossed + RX_EVENT_LAG < high_access) begin
          straddled = 1'b1;
          straddles++;
        end
      end
      drain(50_000);
      tear_watch = 1'b0;
      expect_counter_value("LOCAL_RX_BYTES[5] after the round", addr, preset + tear_bytes[$] - base);
    end
    $display("counter tear: %0d pair reads under traffic, %0d with the low word wrapping between the two reads",
             pairs, straddles);
    if (straddles == 0) tb_error("no pair read had the low word wrap between its two reads");
    check_idle();
  endtask

  // CLEAR AND LATCH CASES OF THE REGISTER MAP
  task automatic test_counter_clear_cases();
    logic [15:0] first = class_counter(16'h1000, 6);
    logic [15:0] second = class_counter(16'h1000, 7);
    logic [15:0] third = class_counter(16'h14C0, 0);
    logic [31:0] unused;
    longint      frames_before;
    start_test();
    set_span_km(0);
    apb_sync();

    // No low-word read since reset: the high word is the current one
    preset_counter("LOCAL_RX_FRAMES[6]", first, 64'h7_0000_0010, 1'b0);
    expect_word("LOCAL_RX_FRAMES[6] high, first read after reset", first + 16'd4, 32'h7);
    expect_word("LOCAL_RX_FRAMES[6] low", first, 32'h10);

    // Last low-word read of another counter
    preset_counter("LOCAL_RX_FRAMES[7]", second, 64'h9_0000_0001, 1'b0);
    expect_word("LOCAL_RX_FRAMES[6] low", first, 32'h10);
    expect_word("LOCAL_RX_FRAMES[7] high after a low read of another counter", second + 16'd4, 32'h9);

    // Clear of another counter: the latched bits stay, even with the word changed
    expect_word("LOCAL_RX_FRAMES[6] low", first, 32'h10);
    wait_cycles(12);
    poke_counter(first, 64'hB_0000_0020);
    apb_expect(1'b1, second, 32'h0, 1'b0, unused);
    expect_word("LOCAL_RX_FRAMES[6] high after another clear", first + 16'd4, 32'h7);
    expect_word("LOCAL_RX_FRAMES[6] high read again", first + 16'd4, 32'h7);
    expect_counter_value("LOCAL_RX_FRAMES[7] after its clear", second, 0);
    expect_counter_value("LOCAL_RX_FRAMES[6] after a new low read", first, 64'hB_0000_0020);

    // The counter cleared through its high word since the low read
    expect_word("LOCAL_RX_FRAMES[6] low", first, 32'h20);
    apb_expect(1'b1, first + 16'd4, 32'h1234_5678, 1'b0, unused);
    expect_word("LOCAL_RX_FRAMES[6] high after its own clear", first + 16'd4, 32'h0);
    expect_word("LOCAL_RX_FRAMES[6] low after its own clear", first, 32'h0);

    // Cleared through its low word with no strobe
    preset_counter("LOCAL_RX_FRAMES[6]", first, 64'h5_0000_0005);
    expect_word("LOCAL_RX_FRAMES[6] low", first, 32'h5);
    apb_expect(1'b1, first, 32'h0, 1'b0, unused, 4'b0000);
    expect_word("LOCAL_RX_FRAMES[6] high after a clear with no strobe", first + 16'd4, 32'h0);
    expect_counter_value("LOCAL_RX_FRAMES[6]", first, 0);

    // Any written value clears
    preset_counter("LOCAL_RX_FRAMES[7]", second, 64'h4_0000_0004);
    apb_expect(1'b1, second, 32'hFFFF_FFFF, 1'b0, unused, 4'b0001);
    expect_counter_value("LOCAL_RX_FRAMES[7] after a write of all ones", second, 0);

    // CNT_CLEAR.all between a low and a high read, and on every other counter
    preset_counter("LOCAL_RX_FRAMES[6]", first, 64'h3_0000_0003);
    preset_counter("LOCAL_RX_FRAMES[7]", second, 64'h4_0000_0004);
    preset_counter("SPAN_TX_BYTES[0]", third, -64'sd100);
    expect_word("LOCAL_RX_FRAMES[6] low", first, 32'h3);
    apb_expect(1'b1, REG_CNT_CLEAR, 32'h1, 1'b0, unused);
    expect_word("LOCAL_RX_FRAMES[6] high after CNT_CLEAR", first + 16'd4, 32'h0);
    expect_counter_value("LOCAL_RX_FRAMES[6] after CNT_CLEAR", first, 0);
    expect_counter_value("LOCAL_RX_FRAMES[7] after CNT_CLEAR", second, 0);
    expect_counter_value("SPAN_TX_BYTES[0] after CNT_CLEAR", third, 0);

    // Counting resumes from zero after the clear
    frames_before = model.rx_data_c[PORT_LOCAL][6];
    for (int i = 0; i < 5; i++) u_local.queue_frame(new_frame(DIR_L2S, 200, 6));
    drain(50_000);
    expect_counter_value("LOCAL_RX_FRAMES[6] after traffic", first, model.rx_data_c[PORT_LOCAL][6] - frames_before);
    if (model.rx_data_c[PORT_LOCAL][6] - frames_before != 5) tb_error("the five class 6 frames were not seen");
    check_idle();
  endtask

  initial begin
    wait (test_started);
    if (test_name == "counter_wrap") begin
      test_counter_wrap();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "counter_tear") begin
      test_counter_tear();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "counter_clear_cases") begin
      test_counter_clear_cases();
      report();
    end
  end
