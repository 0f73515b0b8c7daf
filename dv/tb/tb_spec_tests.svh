  // PORT AND REGISTER RULES OF THE INTERFACE SPECIFICATION

  localparam logic [15:0] REG_QUANTA_STEP = 16'h0008;
  localparam logic [15:0] PORT_DRR_QUANTUM = 16'h0020;

  initial begin
    known_tests.push_back("spec_pfc_rx_off");
    known_tests.push_back("spec_pfc_tx_off");
    known_tests.push_back("spec_pause_map_move");
    known_tests.push_back("spec_strict_drr");
    known_tests.push_back("spec_rx_kinds");
    known_tests.push_back("spec_quanta_zero");
    known_tests.push_back("spec_pause_time_change");
    known_tests.push_back("spec_apb_strobe");
    known_tests.push_back("spec_spill_cells_exokay");
    known_tests.push_back("spec_xoff_map_move");
    known_tests.push_back("spec_reset_apb_setup");
    known_tests.push_back("spec_counter_delay");
    known_tests.push_back("spec_ring_base_write");
    known_tests.push_back("spec_spill_enable_again");
    known_tests.push_back("spec_flush_cycles");
  end

  // TRANSMIT PORT MONITOR
  // Every frame start on local TX and span TX, with the cycle in which its
  // first beat was first offered, its PCP (-1 untagged) and, for a PFC frame,
  // the enable vector and times of that beat.
  typedef struct {
    longint           offer;
    bit               pfc;
    int               pcp;
    logic [7:0]       enable;
    logic [7:0][15:0] times;
  } spec_start_t;

  spec_start_t spec_starts[2][$];
  bit          spec_in_frame[2] = '{1'b0, 1'b0};
  longint      spec_offer[2] = '{-1, -1};

  function automatic spec_start_t spec_decode(longint offer, logic [DATA_W-1:0] data);
    spec_start_t s;
    logic [15:0] etype = {data[12*8+:8], data[13*8+:8]};
    s.offer  = offer;
    s.pfc    = (etype == ETYPE_MAC_CONTROL);
    s.pcp    = (etype == ETYPE_VLAN) ? int'(data[14*8+5+:3]) : -1;
    s.enable = data[17*8+:8];
    for (int p = 0; p < NUM_PRIOS; p++) s.times[p] = {data[(18+2*p)*8+:8], data[(19+2*p)*8+:8]};
    return s;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      spec_in_frame = '{1'b0, 1'b0};
      spec_offer = '{-1, -1};
    end else begin
      if (ltx_tvalid && !spec_in_frame[PORT_LOCAL] && spec_offer[PORT_LOCAL] < 0) spec_offer[PORT_LOCAL] = now;
      if (ltx_tvalid && ltx_tready) begin
        if (!spec_in_frame[PORT_LOCAL]) spec_starts[PORT_LOCAL].push_back(spec_decode(spec_offer[PORT_LOCAL], ltx_tdata));
        spec_in_frame[PORT_LOCAL] = !ltx_tlast;
        spec_offer[PORT_LOCAL] = -1;
      end
      if (stx_tvalid && !spec_in_frame[PORT_SPAN] && spec_offer[PORT_SPAN] < 0) spec_offer[PORT_SPAN] = now;
      if (stx_tvalid && stx_tready) begin
        if (!spec_in_frame[PORT_SPAN]) spec_starts[PORT_SPAN].push_back(spec_decode(spec_offer[PORT_SPAN], stx_tdata));
        spec_in_frame[PORT_SPAN] = !stx_tlast;
        spec_offer[PORT_SPAN] = -1;
      end
    end
  end

  // IDLE TRANSMIT OUTPUTS AND THE FIRST CYCLE AFTER RESET
  // In the spec tests only: transmit payload outputs are zero while tvalid is
  // low (not in the first cycle of a reset), tuser is low on every beat but
  // the last, and no transmit or HBM valid is high in the first cycle after
  // reset.
  bit spec_rst_seen = 1'b1;

  always @(posedge clk) begin
    if (test_started && test_name.substr(0, 4) == "spec_") begin
      if (rst_n || !spec_rst_seen) begin
        if (!ltx_tvalid && (ltx_tdata != '0 || ltx_tkeep != '0 || ltx_tlast || ltx_tuser))
          tb_error("local TX payload outputs not zero while tvalid is low");
        if (!stx_tvalid && (stx_tdata != '0 || stx_tkeep != '0 || stx_tlast || stx_tuser))
          tb_error("span TX payload outputs not zero while tvalid is low");
      end
      if (ltx_tvalid && !ltx_tlast && ltx_tuser) tb_error("local TX tuser set on a beat other than the last");
      if (stx_tvalid && !stx_tlast && stx_tuser) tb_error("span TX tuser set on a beat other than the last");
      if (rst_n && !spec_rst_seen && (ltx_tvalid || stx_tvalid || hbm_awvalid || hbm_wvalid || hbm_arvalid))
        tb_error("a transmit or HBM valid output is high in the first cycle after reset");
    end
    spec_rst_seen = rst_n;
  end

  // Data frames of one PCP started on a port after one cycle and before another, if given
  function automatic int spec_data_starts(int port, int pcp, longint from_cycle, longint to_cycle = -1);
    int count = 0;
    foreach (spec_starts[port][i]) begin
      spec_start_t s = spec_starts[port][i];
      if (s.pfc || s.pcp != pcp || s.offer <= from_cycle) continue;
      if (to_cycle >= 0 && s.offer >= to_cycle) continue;
      count++;
    end
    return count;
  endfunction

  function automatic int spec_pfc_count(int port);
    int count = 0;
    foreach (spec_starts[port][i]) if (spec_starts[port][i].pfc) count++;
    return count;
  endfunction

  // PFC frame starts of a port after a cycle, oldest first
  function automatic void spec_pfc_after(int port, longint from_cycle, output spec_start_t found[$]);
    found.delete();
    foreach (spec_starts[port][i]) if (spec_starts[port][i].pfc && spec_starts[port][i].offer > from_cycle)
      found.push_back(spec_starts[port][i]);
  endfunction

  // Reads PAUSE and compares one port's byte with the expected classes
  task automatic spec_expect_pause(string label, int port, logic [7:0] expected);
    logic [31:0] value;
    reg_read(REG_PAUSE, value);
    if (value[8*port+:8] !== expected)
      tb_error($sformatf("%s: PAUSE %s byte %b, expected %b", label, (port == PORT_LOCAL) ? "local" : "span",
                         value[8*port+:8], expected));
  endtask

  task automatic spec_wait_xoff(int dir, int cls, bit level, longint max_cycles, output bit seen);
    logic [31:0] value;
    longint      start = now;
    seen = 1'b0;
    while (now - start < max_cycles) begin
      reg_read(REG_XOFF, value);
      if (value[8*dir+cls] == level) begin
        seen = 1'b1;
        break;
      end
      wait_cycles(100);
    end
  endtask

  task automatic spec_expect_count(string name, logic [15:0] addr, longint expected);
    longint value;
    read_counter(addr, value);
    if (value != expected) tb_error($sformatf("%s is %0d, expected %0d", name, value, expected));
  endtask

  // PFC RECEIVE DISABLED AND LOSSY CLASSES
  // With pfc_rx_en clear a good PFC frame loads nothing and counts nowhere,
  // and a running timer runs out as it would. A priority of a class that is
  // lossy in the paused direction is never loaded.
  task automatic test_spec_pfc_rx_off();
    longint loaded;
    start_test();
    shallow_s2l();
    set_lossless(DIR_S2L, 8'hFB);
    apb_sync();
    send_frames(PORT_SPAN, 4000, 60, 300, 8'h06);
    wait_cycles(2000);

    // Ignored pause
    set_port_ctrl(PORT_LOCAL, 0, 1'b0, 1'b1);
    apb_sync();
    send_pfc_wait(PORT_LOCAL, 8'h02, one_time(1, 20000));
    loaded = u_local.u_src.last_eof;
    wait_cycles(100);
    spec_expect_pause("pfc_rx_en clear", PORT_LOCAL, 8'h00);
    wait_cycles(3000);
    if (spec_data_starts(PORT_LOCAL, 1, loaded + 40, loaded + 3000) == 0)
      tb_error("class 1 stopped on local TX after a PFC frame with pfc_rx_en clear");

    // Running timer kept across the clear, XON ignored
    set_port_ctrl(PORT_LOCAL, 0, 1'b1, 1'b1);
    apb_sync();
    send_pfc_wait(PORT_LOCAL, 8'h02, one_time(1, 2000));
    loaded = u_local.u_src.last_eof;
    wait_cycles(20);
    spec_expect_pause("2,000-quanta pause", PORT_LOCAL, 8'h02);
    set_port_ctrl(PORT_LOCAL, 0, 1'b0, 1'b1);
    apb_sync();
    send_pfc_wait(PORT_LOCAL, 8'h02, one_time(1, 0));
    while (now < loaded + 3900) @(posedge clk);
    spec_expect_pause("XON with pfc_rx_en clear", PORT_LOCAL, 8'h02);
    if (spec_data_starts(PORT_LOCAL, 1, loaded + 40, loaded + 3900) != 0)
      tb_error("class 1 left local TX inside its pause after an XON with pfc_rx_en clear");
    while (now < loaded + 4300) @(posedge clk);
    spec_expect_pause("2,000-quanta pause run out", PORT_LOCAL, 8'h00);

    // Lossy class in the paused direction
    set_port_ctrl(PORT_LOCAL, 0, 1'b1, 1'b1);
    apb_sync();
    send_pfc_wait(PORT_LOCAL, 8'h04, one_time(2, 20000));
    loaded = u_local.u_src.last_eof;
    wait_cycles(100);
    spec_expect_pause("PFC for a lossy class", PORT_LOCAL, 8'h00);
    wait_cycles(2000);
    if (spec_data_starts(PORT_LOCAL, 2, loaded + 40, loaded + 2000) == 0)
      tb_error("lossy class 2 stopped on local TX after a PFC frame");

    drain(200_000);
    spec_expect_count("LOCAL_PFC_RX[1]", 16'h1208, 1);
    spec_expect_count("LOCAL_PFC_RX[2]", 16'h1210, 0);
    expect_counter("LOCAL_MAC_CTRL", CNT_PORT_BASE[PORT_LOCAL] + CNT_MAC_CTRL, 0);
    check_counters();
    check_idle();
  endtask

  // PFC TRANSMIT DISABLED
  // With pfc_tx_en clear nothing is sent, XOFF still shows the state, and
  // setting the bit during XOFF sends an XOFF at once. Cleared again, the XON
  // is not sent either.
  task automatic test_spec_pfc_tx_off();
    bit          seen;
    longint      ready;
    spec_start_t found[$];
    start_test();
    shallow_s2l();
    set_pause_time(PORT_LOCAL, 1024);
    set_port_ctrl(PORT_LOCAL, 0, 1'b1, 1'b0);
    apb_sync();
    u_local.check_lapse = 1'b0;

    // Pool A fills behind a far-end pause of priority 2
    send_pfc_wait(PORT_SPAN, 8'h04, one_time(2, 65535));
    for (int i = 0; i < 110; i++) u_local.queue_frame(new_frame(DIR_L2S, 1000, 2));
    spec_wait_xoff(DIR_L2S, 2, 1'b1, 30_000, seen);
    if (!seen) tb_error("no l2s XOFF of class 2 with 1,760 cells queued");
    wait_cycles(2000);
    if (spec_pfc_count(PORT_LOCAL) != 0)
      tb_error($sformatf("%0d PFC frames on local TX with pfc_tx_en clear", spec_pfc_count(PORT_LOCAL)));

    // Enabled during XOFF
    set_port_ctrl(PORT_LOCAL, 0, 1'b1, 1'b1);
    apb_sync();
    ready = u_apb.last_ready_cycle;
    wait_cycles(100);
    spec_pfc_after(PORT_LOCAL, ready - 1, found);
    if (found.size() != 1) tb_error($sformatf("%0d PFC frames in the 100 cycles after pfc_tx_en was set", found.size()));
    else begin
      if (found[0].offer > ready + 10)
        tb_error($sformatf("XOFF offered %0d cycles after the PREADY that set pfc_tx_en", found[0].offer - ready));
      if (found[0].enable != 8'h04 || found[0].times[2] != 16'd1024)
        tb_error($sformatf("XOFF after pfc_tx_en names %b with time %0d", found[0].enable, found[0].times[2]));
    end

    // Disabled again before the XON
    set_port_ctrl(PORT_LOCAL, 0, 1'b1, 1'b0);
    apb_sync();
    ready = u_apb.last_ready_cycle;
    u_span.send_pfc(8'h04, one_time(2, 0));
    spec_wait_xoff(DIR_L2S, 2, 1'b0, 60_000, seen);
    if (!seen) tb_error("l2s XOFF of class 2 did not fall after the far end released it");
    wait_cycles(3000);
    spec_pfc_after(PORT_LOCAL, ready, found);
    if (found.size() != 0) tb_error($sformatf("%0d PFC frames on local TX after pfc_tx_en was cleared", found.size()));

    drain(200_000);
    spec_expect_count("LOCAL_PFC_TX[2]", 16'h1250, 1);
    check_counters();
    check_idle();
  endtask

  // A PCP MAP WRITE MOVES A RUNNING PAUSE
  // The pause of priority 1 follows the priority from class 1 to class 4.
  task automatic test_spec_pause_map_move();
    int          span_map[NUM_PRIOS] = '{0, 4, 2, 3, 4, 5, 6, 7};
    longint      loaded;
    longint      ready;
    real         quantum = quantum_cycles(RATE_100G);
    start_test();
    shallow_s2l();
    apb_sync();

    send_pfc_wait(PORT_LOCAL, 8'h02, one_time(1, 20000));
    loaded = u_local.u_src.last_eof;
    for (int i = 0; i < 100; i++) u_span.queue_frame(new_frame(DIR_S2L, $urandom_range(60, 600), 1));
    wait_cycles(4000);
    spec_expect_pause("priority 1 pause", PORT_LOCAL, 8'h02);
    if (spec_data_starts(PORT_LOCAL, 1, loaded + 40) != 0) tb_error("class 1 left local TX during its pause");

    set_pcp_map(PORT_SPAN, span_map);
    apb_sync();
    ready = u_apb.last_ready_cycle;
    spec_expect_pause("after the map write", PORT_LOCAL, 8'h10);
    for (int i = 0; i < 50; i++) u_span.queue_frame(new_frame(DIR_S2L, $urandom_range(60, 600), 4));
    wait_cycles(6000);
    if (spec_data_starts(PORT_LOCAL, 1, ready) != 100)
      tb_error($sformatf("%0d of the 100 class 1 frames left local TX after the map write",
                         spec_data_starts(PORT_LOCAL, 1, ready)));
    while (real'(now) < real'(loaded) + 19990.0 * quantum) @(posedge clk);
    if (spec_data_starts(PORT_LOCAL, 4, ready) != 0)
      tb_error($sformatf("%0d class 4 frames left local TX inside the pause that moved to class 4",
                         spec_data_starts(PORT_LOCAL, 4, ready)));
    drain(200_000);
    if (spec_data_starts(PORT_LOCAL, 4, ready) != 50) tb_error("the class 4 frames did not all leave after the pause");
    spec_expect_count("LOCAL_PFC_RX[1]", 16'h1208, 1);
    check_counters();
    check_idle();
  endtask

  // STRICT PRIORITY AND DEFICIT ROUND ROBIN ON SPAN TX
  // Classes 6 and 7 strict, classes 0 to 2 with quanta in the ratio 1:2:3,
  // all backlogged behind a far-end pause and released in one XON.
  task automatic test_spec_strict_drr();
    int          counts[NUM_CLASSES];
    int          backlog[NUM_CLASSES] = '{30, 60, 90, 0, 0, 0, 5, 5};
    int          expected[3] = '{15, 30, 45};
    int          order[$];
    longint      released;
    start_test();
    shallow_s2l();
    set_strict(PORT_SPAN, 8'hC0);
    for (int c = 0; c < 3; c++) reg_write(REG_PORT_BASE[PORT_SPAN] + PORT_DRR_QUANTUM + 16'(4 * c), 32'(1500 * (c + 1)));
    apb_sync();

    send_pfc_wait(PORT_SPAN, 8'hFF, all_times(65535));
    for (int c = 0; c < NUM_CLASSES; c++)
      for (int i = 0; i < backlog[c]; i++) u_local.queue_frame(new_frame(DIR_L2S, 500, c));
    while (u_local.pending() != 0) @(posedge clk);
    wait_cycles(500);
    if (spec_data_starts(PORT_SPAN, 0, 0) + spec_data_starts(PORT_SPAN, 7, 0) != 0)
      tb_error("a frame left span TX during the far-end pause");

    send_pfc_wait(PORT_SPAN, 8'hFF, all_times(0));
    released = u_span.u_src.last_eof;
    wait_cycles(20_000);
    foreach (spec_starts[PORT_SPAN][i])
      if (!spec_starts[PORT_SPAN][i].pfc && spec_starts[PORT_SPAN][i].offer > released)
        order.push_back(spec_starts[PORT_SPAN][i].pcp);
    if (order.size() != 190) tb_error($sformatf("%0d of 190 frames left span TX after the release", order.size()));
    else begin
      for (int i = 0; i < 10; i++)
        if (order[i] != ((i < 5) ? 7 : 6))
          tb_error($sformatf("frame %0d after the release is class %0d, expected %0d", i, order[i], (i < 5) ? 7 : 6));
      foreach (counts[c]) counts[c] = 0;
      for (int i = 10; i < 100; i++) counts[order[i]]++;
      $display("first 90 round-robin frames: class 0 %0d, class 1 %0d, class 2 %0d", counts[0], counts[1], counts[2]);
      for (int c = 0; c < 3; c++)
        if (counts[c] < expected[c] - 4 || counts[c] > expected[c] + 4)
          tb_error($sformatf("class %0d sent %0d of the first 90 round-robin frames, expected %0d within 4", c,
                             counts[c], expected[c]));
    end
    drain(100_000);
    check_counters();
    check_idle();
  endtask

  // OVERLAPPING RECEIVE KINDS
  // The first matching row of the receive table decides: a runt before
  // anything, MAC control before giant, giant before receive error.
  task automatic test_spec_rx_kinds();
    logic [47:0] src[2] = '{48'h02_00_00_00_00_0A, 48'h02_00_00_00_00_0B};
    start_test();
    shallow_s2l();
    apb_sync();
    for (int port = 0; port < 2; port++) begin
      int       dir = (port == PORT_LOCAL) ? DIR_L2S : DIR_S2L;
      gtm_frame f;
      gtm_frame kinds[$];

      // Tagged runt with tuser, PFC runt, giant MAC control, giant with tuser
      f = new_frame(dir, 40, 5);
      f.err = 1'b1;
      kinds.push_back(f);
      f = pfc_ref[pfc_key(src[port], 8'h02, one_time(1, 1000))].copy();
      while (f.len() > 40) void'(f.data.pop_back());
      kinds.push_back(f);
      f = ctl_ref[(port == PORT_LOCAL) ? 0 : 3].copy();
      while (f.len() < 10_000) f.data.push_back(8'h00);
      kinds.push_back(f);
      f = new_frame(dir, 9500, 2);
      f.err = 1'b1;
      kinds.push_back(f);
      f = make_pfc(src[port], 8'h00, one_time(6, 1000));
      kinds.push_back(f);
      foreach (kinds[i]) begin
        if (port == PORT_LOCAL) u_local.queue_raw(kinds[i]);
        else u_span.queue_raw(kinds[i]);
      end
      while (kinds[kinds.size() - 1].eof_cycle == 0) @(posedge clk);
      wait_cycles(20);
      spec_expect_pause("after the runt PFC and the PFC with no enable bit", port, 8'h00);

      // Long PFC frame and a PFC frame with byte 16 set
      f = pfc_ref[pfc_key(src[port], 8'h08, one_time(3, 20000))].copy();
      while (f.len() < 200) f.data.push_back(8'h00);
      if (port == PORT_LOCAL) u_local.queue_raw(f);
      else u_span.queue_raw(f);
      while (f.eof_cycle == 0) @(posedge clk);
      wait_cycles(8);
      spec_expect_pause("after a 200-byte PFC frame", port, 8'h08);
      f = make_pfc(src[port], 8'h10, one_time(4, 20000));
      f.data[16] = 8'hFF;
      if (port == PORT_LOCAL) u_local.queue_raw(f);
      else u_span.queue_raw(f);
      while (f.eof_cycle == 0) @(posedge clk);
      wait_cycles(8);
      spec_expect_pause("after a PFC frame with byte 16 set", port, 8'h18);
      send_pfc_wait(port, 8'h08, one_time(3, 0));
      send_pfc_wait(port, 8'h10, one_time(4, 0));
      wait_cycles(8);
      spec_expect_pause("after the XON frames", port, 8'h00);
    end
    send_frames(PORT_LOCAL, 20, 60, 1500, 8'hFF);
    send_frames(PORT_SPAN, 20, 60, 1500, 8'hFF);
    drain(100_000);
    for (int port = 0; port < 2; port++) begin
      logic [15:0] base = CNT_PORT_BASE[port];
      spec_expect_count("RUNT[5]", base + CNT_RUNT + 16'd40, 1);
      spec_expect_count("RUNT[0]", base + CNT_RUNT, 1);
      spec_expect_count("MAC_CTRL[0]", base + CNT_MAC_CTRL, 1);
      spec_expect_count("GIANT[2]", base + CNT_GIANT + 16'd16, 1);
      expect_counter("RX_ERR", base + CNT_RX_ERR, 0);
      spec_expect_count("PFC_RX[3]", base + CNT_PFC_RX + 16'd24, 2);
      spec_expect_count("PFC_RX[4]", base + CNT_PFC_RX + 16'd32, 2);
      spec_expect_count("PFC_RX[6]", base + CNT_PFC_RX + 16'd48, 0);
    end
    check_class_counters(1'b0);
    check_counters();
    check_idle();
  endtask

  // QUANTA_STEP BELOW 4
  // Steps of 0 and 3 are refused and leave 500, so a received pause still
  // runs for its time. A step of 4 is taken.
  task automatic test_spec_quanta_zero();
    logic [31:0] value;
    longint      loaded;
    real         quantum = quantum_cycles(RATE_100G);
    start_test();
    shallow_s2l();
    apb_sync();
    send_frames(PORT_SPAN, 3000, 60, 300, 8'h03);
    wait_cycles(1000);

    u_apb.write(REG_QUANTA_STEP, 32'd0, 1'b1);
    u_apb.write(REG_QUANTA_STEP, 32'd3, 1'b1);
    reg_read(REG_QUANTA_STEP, value);
    if (value != 32'd500) tb_error($sformatf("QUANTA_STEP reads %0d after refused writes of 0 and 3", value));
    send_pfc_wait(PORT_LOCAL, 8'h02, one_time(1, 100));
    loaded = u_local.u_src.last_eof;
    while (real'(now) < real'(loaded) + 96.0 * quantum) @(posedge clk);
    spec_expect_pause("100-quanta pause before its time", PORT_LOCAL, 8'h02);
    while (real'(now) < real'(loaded) + 103.0 * quantum + 4.0) @(posedge clk);
    spec_expect_pause("100-quanta pause after its time", PORT_LOCAL, 8'h00);

    u_apb.write(REG_QUANTA_STEP, 32'd4);
    reg_read(REG_QUANTA_STEP, value);
    if (value != 32'd4) tb_error($sformatf("QUANTA_STEP reads %0d after a write of 4", value));
    u_apb.write(REG_QUANTA_STEP, 32'd500);
    drain(200_000);
    check_counters();
    check_idle();
  endtask

  // PAUSE_TIME WRITTEN DURING XOFF
  // The running refresh period keeps its length, the next frame carries the
  // new time and starts a period of the new half time.
  task automatic test_spec_pause_time_change();
    bit          seen;
    spec_start_t found[$];
    real         quantum = quantum_cycles(RATE_100G);
    longint      first;
    real         gap;
    start_test();
    shallow_s2l();
    set_pause_time(PORT_LOCAL, 4096);
    apb_sync();

    send_pfc_wait(PORT_SPAN, 8'h04, one_time(2, 65535));
    for (int i = 0; i < 110; i++) u_local.queue_frame(new_frame(DIR_L2S, 1000, 2));
    spec_wait_xoff(DIR_L2S, 2, 1'b1, 30_000, seen);
    if (!seen) tb_error("no l2s XOFF of class 2 with 1,760 cells queued");
    wait_cycles(200);
    spec_pfc_after(PORT_LOCAL, 0, found);
    if (found.size() == 0) begin
      tb_error("no XOFF frame on local TX");
      return;
    end
    first = found[found.size() - 1].offer;
    if (real'(now - first) > 1000.0) begin
      tb_error("the XOFF frame was not the latest change");
      return;
    end
    while (now < first + 1000) @(posedge clk);
    set_pause_time(PORT_LOCAL, 1024);
    apb_sync();
    while (real'(now) < real'(first) + 2048.0 * quantum + 1200.0) @(posedge clk);
    spec_pfc_after(PORT_LOCAL, first, found);
    if (found.size() < 2) tb_error($sformatf("%0d PFC frames in the two refresh periods after the write", found.size()));
    else begin
      gap = real'(found[0].offer - first);
      $display("refresh after the write %0.0f cycles (%0.1f expected), next %0d cycles (%0.1f expected), times %0d and %0d",
               gap, 2048.0 * quantum, found[1].offer - found[0].offer, 512.0 * quantum, found[0].times[2],
               found[1].times[2]);
      if (gap < 2048.0 * quantum - 6.0 || gap > 2048.0 * quantum + 6.0)
        tb_error($sformatf("refresh %0.0f cycles after the XOFF, expected the old half time of %0.1f", gap,
                           2048.0 * quantum));
      gap = real'(found[1].offer - found[0].offer);
      if (gap < 512.0 * quantum - 6.0 || gap > 512.0 * quantum + 6.0)
        tb_error($sformatf("second refresh after %0.0f cycles, expected the new half time of %0.1f", gap,
                           512.0 * quantum));
      if (found[0].enable != 8'h04 || found[0].times[2] != 16'd1024 || found[1].times[2] != 16'd1024)
        tb_error("a refresh after the write does not carry the new pause time");
    end
    u_span.send_pfc(8'h04, one_time(2, 0));
    drain(200_000);
    check_counters();
    check_idle();
  endtask

  // APB CORNERS OF THE REGISTER MAP
  // Writes with no byte strobe, read data of writes and errors, bits above a
  // checked field, and one wait state on unmapped counter-block addresses.
  task automatic spec_access(string label, logic write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                             bit expect_err, int expect_waits, output logic [31:0] rdata);
    logic slverr;
    u_apb.access(write, addr, wdata, rdata, slverr, strb);
    if (slverr !== expect_err) tb_error($sformatf("%s: PSLVERR %b, expected %b", label, slverr, expect_err));
    if ((write || expect_err) && rdata !== 32'h0) tb_error($sformatf("%s: PRDATA %h, expected 0", label, rdata));
    if (u_apb.last_waits != expect_waits)
      tb_error($sformatf("%s: %0d wait states, expected %0d", label, u_apb.last_waits, expect_waits));
  endtask

  task automatic test_spec_apb_strobe();
    logic [31:0] value;
    logic [15:0] gaps[6] = '{16'h1280, 16'h13FC, 16'h1D80, 16'h1FFC, 16'h2150, 16'h3000};
    start_test();
    shallow_s2l();
    apb_sync();

    spec_access("pause time, no strobe", 1'b1, REG_PORT_BASE[PORT_LOCAL] + PORT_PAUSE_TIME, 32'h100, 4'h0, 1'b0, 1, value);
    spec_access("pause time read", 1'b0, REG_PORT_BASE[PORT_LOCAL] + PORT_PAUSE_TIME, '0, 4'h0, 1'b0, 1, value);
    if (value !== 32'hFFFF) tb_error($sformatf("LOCAL_PAUSE_TIME %h after a write with no strobe", value));
    spec_access("pause time write", 1'b1, REG_PORT_BASE[PORT_LOCAL] + PORT_PAUSE_TIME, 32'h1000, 4'hF, 1'b0, 1, value);
    spec_access("ID, no strobe", 1'b1, REG_ID, 32'h0, 4'h0, 1'b1, 1, value);
    spec_access("unmapped, no strobe", 1'b1, 16'h0700, 32'h0, 4'h0, 1'b1, 1, value);
    spec_access("IRQ_ENABLE, no strobe", 1'b1, REG_IRQ_ENABLE, 32'h3F, 4'h0, 1'b0, 1, value);
    spec_access("IRQ_ENABLE read", 1'b0, REG_IRQ_ENABLE, '0, 4'h0, 1'b0, 1, value);
    if (value !== 32'h0) tb_error($sformatf("IRQ_ENABLE %h after a write with no strobe", value));
    spec_access("CNT_CLEAR read", 1'b0, REG_CNT_CLEAR, '0, 4'h0, 1'b0, 1, value);
    if (value !== 32'h0) tb_error($sformatf("CNT_CLEAR reads %h", value));
    spec_access("counter write", 1'b1, 16'h1000, 32'hFFFF_FFFF, 4'h0, 1'b0, 1, value);

    // LOCAL_RATE judged on bits 1:0
    spec_access("rate with high bits", 1'b1, REG_LOCAL_RATE, 32'hFFFF_FFF5, 4'hF, 1'b0, 1, value);
    spec_access("rate read", 1'b0, REG_LOCAL_RATE, '0, 4'h0, 1'b0, 1, value);
    if (value !== 32'h1) tb_error($sformatf("LOCAL_RATE %h after 0xFFFFFFF5, expected 1", value));
    spec_access("rate 3 with high bits", 1'b1, REG_LOCAL_RATE, 32'h0000_0107, 4'hF, 1'b1, 1, value);
    spec_access("rate read", 1'b0, REG_LOCAL_RATE, '0, 4'h0, 1'b0, 1, value);
    if (value !== 32'h1) tb_error($sformatf("LOCAL_RATE %h after a refused write, expected 1", value));
    spec_access("rate restore", 1'b1, REG_LOCAL_RATE, 32'h2, 4'hF, 1'b0, 1, value);

    // Counter-block gaps
    foreach (gaps[i]) begin
      spec_access($sformatf("read of %h", gaps[i]), 1'b0, gaps[i], '0, 4'h0, 1'b1, 1, value);
      spec_access($sformatf("write of %h", gaps[i]), 1'b1, gaps[i], 32'h1, 4'hF, 1'b1, 1, value);
    end
    spec_access("counter read", 1'b0, 16'h1000, '0, 4'h0, 1'b0, 4, value);
    spec_access("counter high word", 1'b0, 16'h1004, '0, 4'h0, 1'b0, 4, value);

    model.cfg.local_port.pause_time = 16'h1000;
    send_frames(PORT_LOCAL, 10, 60, 1500, 8'hFF);
    send_frames(PORT_SPAN, 10, 60, 1500, 8'hFF);
    drain(50_000);
    check_counters();
    check_idle();
  endtask

  // SPILL_CELLS LOWERED UNDER A CLASS, EXOKAY ON REFILL READS
  // A SPILL_CELLS below the class's cells spills it at its next SOF and not
  // before. EXOKAY read responses are not errors.
  task automatic test_spec_spill_cells_exokay();
    logic [31:0] value;
    longint      count;
    start_test();
    set_span_km(0);
    set_spill_cells(0, 2000, 1900);
    apb_sync();
    u_hbm.set_latency(200, 200);

    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(300);
    for (int i = 0; i < 40; i++) u_span.queue_frame(new_frame(DIR_S2L, 1500, 0));
    while (u_span.pending() > 0) @(posedge clk);
    wait_cycles(500);
    reg_read(REG_SPILL_MODE, value);
    if (value[0]) tb_error("class 0 spilled below its SPILL_CELLS of 2,000");

    set_spill_cells(0, 600, 500);
    apb_sync();
    wait_cycles(500);
    reg_read(REG_SPILL_MODE, value);
    if (value[0]) tb_error("class 0 spilled after SPILL_CELLS was lowered, before its next SOF");
    u_span.queue_frame(new_frame(DIR_S2L, 1500, 0));
    while (u_span.pending() > 0) @(posedge clk);
    wait_cycles(20);
    reg_read(REG_SPILL_MODE, value);
    if (!value[0]) tb_error("class 0 not spilling after a SOF above its lowered SPILL_CELLS");
    for (int i = 0; i < 60; i++) u_span.queue_frame(new_frame(DIR_S2L, 1500, 0));
    while (u_span.pending() > 0) @(posedge clk);
    wait_cycles(2000);
    if (u_hbm.bytes_written == 0) tb_error("nothing was written to HBM");

    u_hbm.inject_read_error(4, 2'b01, 1'b0);
    u_local.send_pfc(8'h01, one_time(0, 0));
    drain(300_000);
    if (u_hbm.rd_err_used != 4) tb_error($sformatf("%0d of 4 EXOKAY reads were issued", u_hbm.rd_err_used));
    read_counter(16'h2148, count);
    if (count != 0) tb_error($sformatf("HBM_RD_RESP_ERR is %0d after EXOKAY reads", count));
    reg_read(REG_IRQ_STATUS, value);
    if (value[5:0] != 6'h0) tb_error($sformatf("IRQ_STATUS %h after EXOKAY reads", value[5:0]));
    read_counter(16'h1D00, count);
    if (count == 0) tb_error("S2L_SPILL_FRAMES of class 0 is zero");
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  // A PCP MAP WRITE DURING XOFF
  // Priority 2 leaves the XOFF class 2 and priority 6 joins it: the next PFC
  // frame names priority 6 with the pause time and priority 2 with zero.
  task automatic test_spec_xoff_map_move();
    int          local_map[NUM_PRIOS] = '{0, 1, 3, 3, 4, 5, 2, 7};
    bit          seen;
    longint      ready;
    spec_start_t found[$];
    start_test();
    shallow_s2l();
    apb_sync();

    send_pfc_wait(PORT_SPAN, 8'h04, one_time(2, 65535));
    for (int i = 0; i < 90; i++) u_local.queue_frame(new_frame(DIR_L2S, 1000, 2));
    spec_wait_xoff(DIR_L2S, 2, 1'b1, 30_000, seen);
    if (!seen) tb_error("no l2s XOFF of class 2");
    wait_cycles(1000);

    set_pcp_map(PORT_LOCAL, local_map);
    apb_sync();
    ready = u_apb.last_ready_cycle;
    wait_cycles(200);
    spec_pfc_after(PORT_LOCAL, ready, found);
    if (found.size() != 1) tb_error($sformatf("%0d PFC frames in the 200 cycles after the map write", found.size()));
    else if (found[0].enable != 8'h44 || found[0].times[6] != 16'hFFFF || found[0].times[2] != 16'h0)
      tb_error($sformatf("PFC frame after the map write names %b with times %0d (priority 2) and %0d (priority 6)",
                         found[0].enable, found[0].times[2], found[0].times[6]));

    u_span.send_pfc(8'h04, one_time(2, 0));
    spec_wait_xoff(DIR_L2S, 2, 1'b0, 60_000, seen);
    if (!seen) tb_error("l2s XOFF of class 2 did not fall");
    wait_cycles(200);
    spec_pfc_after(PORT_LOCAL, ready + 200, found);
    if (found.size() == 0) tb_error("no XON after the far end released class 2");
    else if (found[found.size() - 1].enable != 8'h40 || found[found.size() - 1].times[6] != 16'h0)
      tb_error($sformatf("the XON names %b with time %0d on priority 6", found[found.size() - 1].enable,
                         found[found.size() - 1].times[6]));
    drain(200_000);
    check_counters();
    check_idle();
  endtask

  // APB SETUP PHASE IN THE LAST CYCLE OF RESET
  // A read of ID whose setup phase is the last reset cycle and whose access
  // phase is the first cycle after it is handled normally.
  task automatic test_spec_reset_apb_setup();
    logic [31:0] value;
    logic        slverr;
    start_test();
    shallow_s2l();
    send_frames(PORT_LOCAL, 10, 60, 1500, 8'hFF);
    send_frames(PORT_SPAN, 10, 60, 1500, 8'hFF);
    drain(50_000);

    @(posedge clk);
    rst_n <= 1'b0;
    repeat (16) @(posedge clk);
    fork
      u_apb.access(1'b0, REG_ID, '0, value, slverr);
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    if (u_apb.last_waits != 1)
      tb_error($sformatf("ID read across the reset edge took %0d wait states", u_apb.last_waits));
    if (slverr !== 1'b0 || value !== ID_VALUE)
      tb_error($sformatf("ID read across the reset edge returned %h with PSLVERR %b", value, slverr));

    // The model restarts from the reset values, as the block does
    cfg_defaults();
    model.clear();
    shallow_s2l();
    apb_sync();
    send_frames(PORT_LOCAL, 10, 60, 1500, 8'hFF);
    send_frames(PORT_SPAN, 10, 60, 1500, 8'hFF);
    drain(50_000);
    check_counters();
    check_idle();
  endtask

  // COUNTER EVENT DELAYS
  // RX_FRAMES presents a frame 2 cycles after its tlast and PFC_RX 3 cycles
  // after, and a read holds exactly the events presented before its first
  // access cycle. Back-to-back reads of both counters run while one-beat
  // data frames and XON frames arrive on local RX.
  longint spec_rx_eofs[$];
  longint spec_pfc_eofs[$];

  always @(posedge clk) begin
    if (rst_n && lrx_tvalid && lrx_tready && lrx_tlast) begin
      if ({lrx_tdata[12*8+:8], lrx_tdata[13*8+:8]} == ETYPE_MAC_CONTROL) spec_pfc_eofs.push_back(now);
      else spec_rx_eofs.push_back(now);
    end
  end

  function automatic longint spec_presented(longint eofs[$], int delay, longint access);
    longint count = 0;
    foreach (eofs[i]) if (eofs[i] + delay < access) count++;
    return count;
  endfunction

  task automatic test_spec_counter_delay();
    logic [31:0] value;
    logic        slverr;
    longint      access;
    longint      expected;
    int          edges[2] = '{0, 0};
    int          reads = 0;
    logic [15:0] addr[2] = '{16'h1018, 16'h1208};
    int          delay[2] = '{2, 3};
    start_test();
    shallow_s2l();
    apb_sync();
    u_apb.idle_cycles = 0;
    spec_rx_eofs.delete();
    spec_pfc_eofs.delete();
    for (int i = 0; i < 600; i++) u_local.queue_frame(new_frame(DIR_L2S, 60, 3));
    fork
      for (int i = 0; i < 30; i++) begin
        wait_cycles($urandom_range(30, 70));
        u_local.queue_raw(pfc_ref[pfc_key(u_local.src_mac, 8'h02, one_time(1, 0))].copy());
      end
    join_none
    while (u_local.pending() > 0 || reads < 400) begin
      int k = reads % 2;
      u_apb.access(1'b0, addr[k], '0, value, slverr);
      access = u_apb.last_access_cycle;
      expected = (k == 0) ? spec_presented(spec_rx_eofs, delay[k], access)
                          : spec_presented(spec_pfc_eofs, delay[k], access);
      if ((k == 0) ? (spec_presented(spec_rx_eofs, delay[k] + 1, access) != spec_presented(spec_rx_eofs, delay[k] - 1, access))
                   : (spec_presented(spec_pfc_eofs, delay[k] + 1, access) != spec_presented(spec_pfc_eofs, delay[k] - 1, access)))
        edges[k]++;
      if (slverr || longint'(value) != expected)
        tb_error($sformatf("%s read with first access cycle %0d gave %0d, expected %0d", (k == 0) ? "LOCAL_RX_FRAMES[3]" : "LOCAL_PFC_RX[1]",
                           access, value, expected));
      reads++;
      if (reads > 5000) break;
    end
    $display("counter delay: %0d reads, %0d and %0d with an event within one cycle of the boundary", reads, edges[0], edges[1]);
    if (edges[0] == 0 || edges[1] == 0) tb_error("no read met an event at the presentation boundary");
    u_apb.idle_cycles = 1;
    drain(100_000);
    check_counters();
    check_idle();
  endtask

  // RING AREA WRITTEN WHILE SPILLING IS ENABLED AND IDLE
  // HBM_BASE_HI, HBM_BASE_LO and SEG_COUNT are taken while SPILL_CTRL.enable
  // is set and SPILL_MODE reads zero, and every HBM address afterwards lies
  // in the new area.
  longint spec_hbm_low = -1;
  longint spec_hbm_high = -1;
  int     spec_hbm_writes = 0;
  longint spec_aw_cycles[$];

  always @(posedge clk) begin
    if (rst_n && hbm_awvalid && hbm_awready) begin
      spec_hbm_writes++;
      spec_aw_cycles.push_back(now);
      if (spec_hbm_low < 0 || longint'(hbm_awaddr) < spec_hbm_low) spec_hbm_low = longint'(hbm_awaddr);
      if (longint'(hbm_awaddr) > spec_hbm_high) spec_hbm_high = longint'(hbm_awaddr);
    end
    if (rst_n && hbm_arvalid && hbm_arready) begin
      if (spec_hbm_low < 0 || longint'(hbm_araddr) < spec_hbm_low) spec_hbm_low = longint'(hbm_araddr);
      if (longint'(hbm_araddr) > spec_hbm_high) spec_hbm_high = longint'(hbm_araddr);
    end
  end

  task automatic test_spec_ring_base_write();
    logic [31:0] value;
    longint      base = 64'h12_3450_0000;
    longint      area = 64 * 65536;
    start_test();
    set_span_km(0);
    apb_sync();
    reg_read(REG_SPILL_MODE, value);
    if (value[8:0] != 9'h0) tb_error($sformatf("SPILL_MODE %h after reset", value[8:0]));
    u_apb.write(16'h0510, 32'h12);
    u_apb.write(16'h050C, 32'h3450_0000);
    u_apb.write(16'h0514, 32'd64);
    reg_read(16'h050C, value);
    if (value != 32'h3450_0000) tb_error($sformatf("HBM_BASE_LO reads %h", value));
    reg_read(16'h0514, value);
    if (value != 32'd64) tb_error($sformatf("SEG_COUNT reads %0d", value));
    spec_hbm_low = -1;
    spec_hbm_high = -1;
    spec_hbm_writes = 0;

    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(300);
    for (int i = 0; i < 60; i++) u_span.queue_frame(new_frame(DIR_S2L, 1500, 0));
    send_frames(PORT_SPAN, 40, 60, 1500, 8'h06);
    while (u_span.pending() > 0) @(posedge clk);
    wait_cycles(2000);
    u_local.send_pfc(8'h01, one_time(0, 0));
    drain(300_000);
    $display("ring area: %0d write bursts, addresses %h to %h", spec_hbm_writes, spec_hbm_low, spec_hbm_high);
    if (spec_hbm_writes == 0) tb_error("nothing was written to HBM");
    else if (spec_hbm_low < base || spec_hbm_high + 256 > base + area)
      tb_error($sformatf("HBM addresses %h to %h outside the area %h to %h", spec_hbm_low, spec_hbm_high, base,
                         base + area));
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  // SPILL_CTRL.enable SET AGAIN
  // A class above its SPILL_CELLS with spilling disabled enters spill mode at
  // its next SOF once enable is set, and not before.
  task automatic test_spec_spill_enable_again();
    logic [31:0] value;
    start_test();
    set_span_km(0);
    set_spill_enable(1'b0);
    apb_sync();

    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(300);
    for (int i = 0; i < 30; i++) u_span.queue_frame(new_frame(DIR_S2L, 1500, 0));
    while (u_span.pending() > 0) @(posedge clk);
    wait_cycles(500);
    reg_read(REG_SPILL_MODE, value);
    if (value[0]) tb_error("class 0 spilled with SPILL_CTRL.enable clear");

    set_spill_enable(1'b1);
    apb_sync();
    wait_cycles(500);
    reg_read(REG_SPILL_MODE, value);
    if (value[0]) tb_error("class 0 spilled after enable was set, before its next SOF");
    u_span.queue_frame(new_frame(DIR_S2L, 1500, 0));
    while (u_span.pending() > 0) @(posedge clk);
    wait_cycles(20);
    reg_read(REG_SPILL_MODE, value);
    if (!value[0]) tb_error("class 0 not spilling after its first SOF with enable set");
    for (int i = 0; i < 20; i++) u_span.queue_frame(new_frame(DIR_S2L, 1500, 0));
    while (u_span.pending() > 0) @(posedge clk);
    wait_cycles(2000);
    u_local.send_pfc(8'h01, one_time(0, 0));
    drain(300_000);
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  // FLUSH_CYCLES
  // A partial block of a spilling class is written flush_cycles after the
  // packer last placed a record of the class: not before 1,000 cycles with
  // 1,000, and at once with 0. A record usually completes the block left
  // partial by the one before, which is written at once, so the flush is the
  // last HBM write after each frame.
  task automatic spec_flush_round(int flush, int frames, output longint least, output longint most);
    least = -1;
    most = -1;
    reg_write(16'h0508, 32'(flush));
    apb_sync();
    for (int i = 0; i < frames; i++) begin
      gtm_frame f = new_frame(DIR_S2L, 200, 0);
      longint   last_aw = -1;
      u_span.queue_frame(f);
      while (f.eof_cycle == 0) @(posedge clk);
      wait_cycles(3000);
      foreach (spec_aw_cycles[j]) if (spec_aw_cycles[j] > f.eof_cycle) last_aw = spec_aw_cycles[j];
      if (last_aw < 0) begin
        tb_error($sformatf("no HBM write in the 3,000 cycles after a frame, FLUSH_CYCLES %0d", flush));
        continue;
      end
      if (least < 0 || last_aw - f.eof_cycle < least) least = last_aw - f.eof_cycle;
      if (last_aw - f.eof_cycle > most) most = last_aw - f.eof_cycle;
    end
  endtask

  task automatic test_spec_flush_cycles();
    logic [31:0] value;
    longint      least;
    longint      most;
    start_test();
    set_span_km(0);
    apb_sync();
    u_hbm.set_latency(200, 200);

    u_local.send_pfc(8'h01, one_time(0, 65535));
    wait_cycles(300);
    for (int i = 0; i < 30; i++) u_span.queue_frame(new_frame(DIR_S2L, 1500, 0));
    while (u_span.pending() > 0) @(posedge clk);
    wait_cycles(2000);
    reg_read(REG_SPILL_MODE, value);
    if (!value[0]) tb_error("class 0 is not spilling");

    spec_flush_round(1000, 4, least, most);
    $display("FLUSH_CYCLES 1000: last HBM write %0d to %0d cycles after the frame's tlast", least, most);
    if (least >= 0 && least < 1000) tb_error($sformatf("a partial block was written %0d cycles after its record with FLUSH_CYCLES 1,000", least));
    if (most > 1300) tb_error($sformatf("a partial block waited %0d cycles with FLUSH_CYCLES 1,000", most));
    spec_flush_round(0, 4, least, most);
    $display("FLUSH_CYCLES 0: last HBM write %0d to %0d cycles after the frame's tlast", least, most);
    if (most > 300) tb_error($sformatf("a partial block waited %0d cycles with FLUSH_CYCLES 0", most));

    u_local.send_pfc(8'h01, one_time(0, 0));
    drain(300_000);
    check_class_counters(1'b1);
    check_counters();
    check_idle();
  endtask

  // TEST SELECTION
  // One process per test keeps each generated coroutine small enough to compile quickly
  initial begin
    wait (test_started);
    if (test_name == "spec_pfc_rx_off") begin
      test_spec_pfc_rx_off();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_pfc_tx_off") begin
      test_spec_pfc_tx_off();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_pause_map_move") begin
      test_spec_pause_map_move();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_strict_drr") begin
      test_spec_strict_drr();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_rx_kinds") begin
      test_spec_rx_kinds();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_quanta_zero") begin
      test_spec_quanta_zero();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_pause_time_change") begin
      test_spec_pause_time_change();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_apb_strobe") begin
      test_spec_apb_strobe();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_spill_cells_exokay") begin
      test_spec_spill_cells_exokay();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_xoff_map_move") begin
      test_spec_xoff_map_move();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_reset_apb_setup") begin
      test_spec_reset_apb_setup();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_counter_delay") begin
      test_spec_counter_delay();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_ring_base_write") begin
      test_spec_ring_base_write();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_spill_enable_again") begin
      test_spec_spill_enable_again();
      report();
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "spec_flush_cycles") begin
      test_spec_flush_cycles();
      report();
    end
  end
