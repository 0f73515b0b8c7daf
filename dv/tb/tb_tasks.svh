  // CONFIGURATION
  // The model keeps a mirror of every register the tests write, starting from
  // the reset values of the register map.
  function automatic void cfg_defaults();
    gtm_cfg_t cfg = '0;
    cfg.local_rate  = RATE_100G;
    cfg.quanta_step = QUANTA_STEP_W'(QUANTA_STEP_DEFAULT);
    for (int p = 0; p < NUM_PRIOS; p++) begin
      cfg.local_port.pcp_map[p] = CLASS_W'(p);
      cfg.span_port.pcp_map[p]  = CLASS_W'(p);
      cfg.local_port.drr_quantum[p] = 16'd9216;
      cfg.span_port.drr_quantum[p]  = 16'd9216;
    end
    cfg.local_port.pfc_rx_en  = 1'b1;
    cfg.local_port.pfc_tx_en  = 1'b1;
    cfg.local_port.pause_time = 16'hFFFF;
    cfg.local_port.src_mac    = 48'h02_00_00_00_00_01;
    cfg.span_port.pfc_rx_en   = 1'b1;
    cfg.span_port.pfc_tx_en   = 1'b1;
    cfg.span_port.pause_time  = 16'hFFFF;
    cfg.span_port.src_mac     = 48'h02_00_00_00_00_02;
    cfg.l2s.lossless   = 8'hFF;
    cfg.s2l.lossless   = 8'hFF;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.l2s.alpha[c] = 4'd6;
      cfg.s2l.alpha[c] = 4'd6;
    end
    cfg.l2s.pool_limit = 3840;
    cfg.l2s.headroom   = 1280;
    cfg.l2s.xon_delta  = 16;
    cfg.s2l.pool_limit = 62_000_000;
    cfg.s2l.span_km    = 100;
    cfg.s2l.hdrm_extra = 16384;
    cfg.s2l.xon_delta  = 65536;
    cfg.spill.enable   = 1'b1;
    model.cfg = cfg;
  endfunction

  // Configuration writes are posted. A test calls apb_sync() before it relies on them.
  function automatic void reg_write(logic [15:0] addr, logic [31:0] data);
    u_apb.post_write(addr, data);
  endfunction

  task automatic apb_sync();
    u_apb.sync();
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    u_apb.read(addr, data);
  endtask

  function automatic void set_local_rate(gtm_rate_e rate);
    reg_write(REG_LOCAL_RATE, 32'(rate));
    model.cfg.local_rate = rate;
    u_local.set_rate(rate);
  endfunction

  function automatic void set_pcp_map(int port, int map[NUM_PRIOS]);
    logic [31:0] value = '0;
    for (int p = 0; p < NUM_PRIOS; p++) value[4*p+:3] = 3'(map[p]);
    reg_write(REG_PORT_BASE[port] + PORT_PCP_MAP, value);
    for (int p = 0; p < NUM_PRIOS; p++) begin
      if (port == PORT_LOCAL) model.cfg.local_port.pcp_map[p] = CLASS_W'(map[p]);
      else model.cfg.span_port.pcp_map[p] = CLASS_W'(map[p]);
    end
  endfunction

  function automatic void set_port_ctrl(int port, int default_class, bit rx_en, bit tx_en);
    reg_write(REG_PORT_BASE[port] + PORT_CTRL, {22'b0, tx_en, rx_en, 5'b0, 3'(default_class)});
    if (port == PORT_LOCAL) begin
      model.cfg.local_port.default_class = CLASS_W'(default_class);
      model.cfg.local_port.pfc_rx_en = rx_en;
      model.cfg.local_port.pfc_tx_en = tx_en;
    end else begin
      model.cfg.span_port.default_class = CLASS_W'(default_class);
      model.cfg.span_port.pfc_rx_en = rx_en;
      model.cfg.span_port.pfc_tx_en = tx_en;
    end
  endfunction

  function automatic void set_pause_time(int port, int quanta);
    reg_write(REG_PORT_BASE[port] + PORT_PAUSE_TIME, 32'(quanta));
    if (port == PORT_LOCAL) model.cfg.local_port.pause_time = 16'(quanta);
    else model.cfg.span_port.pause_time = 16'(quanta);
  endfunction

  function automatic void set_strict(int port, logic [7:0] mask);
    reg_write(REG_PORT_BASE[port] + PORT_STRICT, 32'(mask));
    if (port == PORT_LOCAL) model.cfg.local_port.strict = mask;
    else model.cfg.span_port.strict = mask;
  endfunction

  function automatic void set_lossless(int dir, logic [7:0] mask);
    reg_write(REG_ADM_BASE[dir] + ADM_LOSSLESS, 32'(mask));
    if (dir == DIR_L2S) model.cfg.l2s.lossless = mask;
    else model.cfg.s2l.lossless = mask;
  endfunction

  function automatic void set_pool_limit(int dir, int unsigned limit);
    reg_write(REG_ADM_BASE[dir] + ADM_POOL_LIMIT, limit);
    if (dir == DIR_L2S) model.cfg.l2s.pool_limit = limit;
    else model.cfg.s2l.pool_limit = limit;
  endfunction

  function automatic void set_span_km(int km);
    reg_write(REG_ADM_BASE[DIR_S2L] + ADM_SPAN_KM, 32'(km));
    model.cfg.s2l.span_km = SPAN_KM_W'(km);
    u_span.delay_cycles = longint'(real'(km) * KM_CYCLES);
  endfunction

  function automatic void set_spill_enable(bit enable);
    reg_write(REG_SPILL_CTRL, 32'(enable));
    model.cfg.spill.enable = enable;
  endfunction

  function automatic void set_spill_cells(int cls, int spill, int refill);
    reg_write(16'h0520 + 16'(4 * cls), 32'(spill));
    reg_write(16'h0540 + 16'(4 * cls), 32'(refill));
    model.cfg.spill.spill_cells[cls] = CELL_CNT_W'(spill);
    model.cfg.spill.refill_cells[cls] = CELL_CNT_W'(refill);
  endfunction

  // Pool B alone holds the span-to-local backlog: no spill, no span delay, and a
  // pool limit that 4,088 cells can hold at 40 bytes of charge a cell (65-byte frames).
  function automatic void shallow_s2l();
    set_spill_enable(1'b0);
    set_span_km(0);
    set_pool_limit(DIR_S2L, 150_000);
  endfunction

  // RESET
  task automatic reset_dut(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Common start: reset, reset values in the mirror, partners at their defaults
  task automatic start_test();
    cfg_defaults();
    model.clear();
    u_local.flush();
    u_span.flush();
    u_local.src_mac = 48'h02_00_00_00_00_0A;
    u_span.src_mac  = 48'h02_00_00_00_00_0B;
    u_local.set_rate(RATE_100G);
    u_span.set_rate(RATE_100G);
    u_local.delay_cycles = 196;  // 100 m of cable
    u_span.delay_cycles  = longint'(100.0 * KM_CYCLES);
    reset_dut(16);
    repeat (4) @(posedge clk);
  endtask

  // TRAFFIC
  function automatic int random_length(int min_len, int max_len);
    int pick = $urandom_range(99);
    if (pick < 20 && min_len <= 65 && max_len >= 65) return 65;
    if (pick < 28) return min_len;
    if (pick < 34) return max_len;
    if (pick < 70) return $urandom_range(min_len, (max_len < 600) ? max_len : 600);
    return $urandom_range(min_len, max_len);
  endfunction

  function automatic gtm_frame new_frame(int dir, int len, int prio);
    gtm_frame f = make_data_frame(dir, seq_next[dir], len, prio);
    seq_next[dir]++;
    return f;
  endfunction

  // Queue n frames on a partner: port PORT_LOCAL sends local to span
  function automatic void send_frames(int port, int count, int min_len, int max_len,
                                      logic [7:0] prio_mask, int untagged_percent = 0);
    int dir = (port == PORT_LOCAL) ? DIR_L2S : DIR_S2L;
    int prios[$];
    for (int p = 0; p < NUM_PRIOS; p++) if (prio_mask[p]) prios.push_back(p);
    for (int i = 0; i < count; i++) begin
      int prio = prios[$urandom_range(prios.size() - 1)];
      if ($urandom_range(99) < untagged_percent) prio = -1;
      if (port == PORT_LOCAL) u_local.queue_frame(new_frame(dir, random_length(min_len, max_len), prio));
      else u_span.queue_frame(new_frame(dir, random_length(min_len, max_len), prio));
    end
  endfunction

  function automatic logic [7:0][15:0] one_time(int prio, int quanta);
    logic [7:0][15:0] times = '0;
    times[prio] = 16'(quanta);
    return times;
  endfunction

  function automatic logic [7:0][15:0] all_times(int quanta);
    logic [7:0][15:0] times;
    for (int p = 0; p < NUM_PRIOS; p++) times[p] = 16'(quanta);
    return times;
  endfunction

  // Sends a scapy PFC frame from a partner and returns after its tlast
  task automatic send_pfc_wait(int port, logic [7:0] enable, logic [7:0][15:0] times);
    gtm_frame    f;
    logic [47:0] src = (port == PORT_LOCAL) ? u_local.src_mac : u_span.src_mac;
    string       key = pfc_key(src, enable, times);
    if (!pfc_ref.exists(key)) begin
      tb_error($sformatf("no generated PFC frame for %s", key));
      return;
    end
    f = pfc_ref[key].copy();
    if (port == PORT_LOCAL) u_local.queue_raw(f);
    else u_span.queue_raw(f);
    while (f.eof_cycle == 0) @(posedge clk);
  endtask

  task automatic wait_cycles(longint cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Waits until every queued frame has left or nothing has moved for a while,
  // then checks that every lossless frame was delivered.
  task automatic drain(longint max_cycles);
    longint start = now;
    longint last_progress = now;
    longint last_count = -1;
    forever begin
      longint count;
      @(posedge clk);
      count = model.tx_data[0] + model.tx_data[1] + model.rx_data[0] + model.rx_data[1];
      if (count != last_count) begin
        last_count = count;
        last_progress = now;
      end
      if (u_local.pending() == 0 && u_span.pending() == 0 && model.pending(DIR_L2S) == 0
          && model.pending(DIR_S2L) == 0)
        break;
      if (now - last_progress > 30_000) break;
      if (now - start > max_cycles) break;
    end
    wait_cycles(200);
    if (u_local.pending() != 0 || u_span.pending() != 0)
      tb_error($sformatf("partners still hold %0d and %0d frames after the drain",
                         u_local.pending(), u_span.pending()));
    model.final_check();
  endtask

  // COUNTERS AND STATUS
  task automatic read_counter(logic [15:0] addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(addr, low);
    reg_read(addr + 16'd4, high);
    value = longint'({high, low});
  endtask

  task automatic sum_counter(logic [15:0] base, output longint total, output longint per_class[NUM_CLASSES]);
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      read_counter(base + 16'(8 * c), per_class[c]);
      total += per_class[c];
    end
  endtask

  task automatic expect_counter(string name, logic [15:0] base, longint expected);
    longint total;
    longint per_class[NUM_CLASSES];
    sum_counter(base, total, per_class);
    if (total != expected) tb_error($sformatf("counter %s is %0d, expected %0d", name, total, expected));
  endtask

  task automatic expect_reg(string name, logic [15:0] addr, logic [31:0] mask, logic [31:0] expected);
    logic [31:0] value;
    reg_read(addr, value);
    if ((value & mask) !== expected)
      tb_error($sformatf("register %s reads %h, expected %h", name, value & mask, expected));
  endtask

  // The counter and idle checks each run in one process, so their long bodies
  // are built once and not at every call.
  int counters_request = 0;
  int counters_done = 0;
  int idle_request = 0;
  int idle_done = 0;

  task automatic check_counters();
    counters_request++;
    while (counters_done != counters_request) @(posedge clk);
  endtask

  task automatic check_idle();
    idle_request++;
    while (idle_done != idle_request) @(posedge clk);
  endtask

  initial forever begin
    @(posedge clk);
    if (counters_done != counters_request) begin
      counters_body();
      counters_done = counters_request;
    end
    if (idle_done != idle_request) begin
      idle_body();
      idle_done = idle_request;
    end
  end

  // Counters and status after a drain, against the model
  task automatic counters_body();
    for (int port = 0; port < 2; port++) begin
      string  side = (port == PORT_LOCAL) ? "LOCAL" : "SPAN";
      longint total;
      longint per_class[NUM_CLASSES];
      expect_counter({side, "_RX_FRAMES"}, CNT_PORT_BASE[port] + CNT_RX_FRAMES, model.rx_data[port]);
      expect_counter({side, "_TX_FRAMES"}, CNT_PORT_BASE[port] + CNT_TX_FRAMES, model.tx_data[port]);
      expect_counter({side, "_TX_BYTES"}, CNT_PORT_BASE[port] + CNT_TX_BYTES, model.tx_bytes[port]);
      expect_counter({side, "_RX_ERR"}, CNT_PORT_BASE[port] + CNT_RX_ERR, model.rx_errs[port]);
      expect_counter({side, "_RUNT"}, CNT_PORT_BASE[port] + CNT_RUNT, model.runts[port]);
      expect_counter({side, "_GIANT"}, CNT_PORT_BASE[port] + CNT_GIANT, model.giants[port]);
      expect_counter({side, "_MAC_CTRL"}, CNT_PORT_BASE[port] + CNT_MAC_CTRL, model.mac_ctrl[port]);
      sum_counter(CNT_PORT_BASE[port] + CNT_PFC_RX, total, per_class);
      for (int c = 0; c < NUM_CLASSES; c++)
        if (per_class[c] != model.pfc_rx_class[port][c])
          tb_error($sformatf("%s_PFC_RX[%0d] is %0d, expected %0d", side, c, per_class[c],
                             model.pfc_rx_class[port][c]));
      sum_counter(CNT_PORT_BASE[port] + CNT_PFC_TX, total, per_class);
      for (int c = 0; c < NUM_CLASSES; c++)
        if (per_class[c] != model.pfc_tx_class[port][c])
          tb_error($sformatf("%s_PFC_TX[%0d] is %0d, expected %0d", side, c, per_class[c],
                             model.pfc_tx_class[port][c]));
    end
    for (int dir = 0; dir < 2; dir++) begin
      string side = (dir == DIR_L2S) ? "L2S" : "S2L";
      expect_counter({side, "_LOSSY_DROP"}, CNT_ADM_BASE[dir] + CNT_LOSSY_DROP, model.total_lossy_drops(dir));
      expect_counter({side, "_OVERRUN_DROP"}, CNT_ADM_BASE[dir] + CNT_OVERRUN_DROP, 0);
    end
    expect_reg("IRQ_STATUS overrun", REG_IRQ_STATUS, 32'h3, 32'h0);
  endtask

  // An idle block holds nothing but the pre-allocated tails
  task automatic idle_body();
    expect_reg("POOL_A_FREE", REG_POOL_A_FREE, 32'h1FFF, 32'(POOL_CELLS - NUM_CLASSES));
    expect_reg("POOL_B_FREE", REG_POOL_B_FREE, 32'h1FFF, 32'(POOL_CELLS - 2 * NUM_CLASSES));
    expect_reg("L2S_TOTAL", REG_L2S_TOTAL, 32'hFFFF_FFFF, 32'h0);
    expect_reg("S2L_TOTAL", REG_L2S_TOTAL + 16'd4, 32'hFFFF_FFFF, 32'h0);
    expect_reg("XOFF", REG_XOFF, 32'hFFFF, 32'h0);
    expect_reg("SPILL_MODE", REG_SPILL_MODE, 32'hFF, 32'h0);
  endtask

  // The SystemVerilog PFC builder must agree with every scapy frame
  function automatic void check_pfc_builder();
    foreach (pfc_ref[key]) begin
      pfc_fields_t fields = decode_pfc(pfc_ref[key]);
      gtm_frame    built = make_pfc(fields.src, fields.enable, fields.times);
      if (!same_bytes(built, pfc_ref[key])) tb_error($sformatf("PFC builder differs from scapy for %s", key));
    end
  endfunction

  function automatic void print_throughput(string label);
    $display("%s: local TX %0.2f Gb/s (%0d frames), span TX %0.2f Gb/s (%0d frames)", label,
             u_local.u_sink.gbps(), u_local.u_sink.frames, u_span.u_sink.gbps(), u_span.u_sink.frames);
    $display("%s: local RX %0.2f Gb/s offered, span RX %0.2f Gb/s offered", label,
             u_local.u_src.gbps(), u_span.u_src.gbps());
  endfunction

  // The far extender's pauses behind the longest XOFF that the local switch
  // received. A pause is taken to reach span RX one fiber delay after it was
  // queued, and pauses of the class that overlap are merged into one run.
  function automatic void print_xoff_cause();
    int     prio;
    longint start;
    longint length = u_local.longest_xoff_now();
    longint run_start = -1;
    longint run_end = -1;
    int     run_frames = 0;
    int     run_quanta = 0;
    longint best_length = 0;
    int     best_frames = 0;
    int     best_quanta = 0;
    real    quantum = quantum_cycles(u_span.rate);
    u_local.longest_xoff_at(prio, start);
    if (length == 0 || prio < 0) begin
      $display("longest XOFF to the local switch: none");
      return;
    end
    foreach (u_span.pfc_sent[i]) begin
      pfc_sent_t sent = u_span.pfc_sent[i];
      longint    arrive = sent.cycle + u_span.delay_cycles;
      longint    pause_end;
      if (!sent.enable[prio]) continue;
      pause_end = arrive + longint'(real'(sent.times[prio]) * quantum);
      if (run_start >= 0 && arrive <= run_end) begin
        run_end = (sent.times[prio] == 0) ? arrive : ((pause_end > run_end) ? pause_end : run_end);
        if (sent.times[prio] != 0) run_frames++;
        if (int'(sent.times[prio]) > run_quanta) run_quanta = int'(sent.times[prio]);
      end else if (sent.times[prio] != 0) begin
        run_start  = arrive;
        run_end    = pause_end;
        run_frames = 1;
        run_quanta = int'(sent.times[prio]);
      end
      if (run_start >= 0 && run_start <= start + length && run_end >= start && run_end - run_start > best_length) begin
        best_length = run_end - run_start;
        best_frames = run_frames;
        best_quanta = run_quanta;
      end
    end
    $display("longest XOFF to the local switch: class %0d, %0d cycles from cycle %0d; far extender pause of the class over it: %0d cycles at span RX, %0d PFC frames of up to %0d quanta",
             prio, length, start, best_length, best_frames, best_quanta);
  endfunction

  task automatic report();
    if (error_count == 0 && model.tx_data[0] + model.tx_data[1] + model.tx_pfc[0]
        + model.tx_pfc[1] == 0 && test_name != "registers" && test_name != "apb_back_to_back")
      tb_error("no frame left the block");
    $display("frames: local rx %0d tx %0d, span rx %0d tx %0d, PFC sent %0d/%0d, lossy drops %0d/%0d",
             model.rx_data[0], model.tx_data[0], model.rx_data[1], model.tx_data[1],
             model.tx_pfc[0], model.tx_pfc[1], model.total_lossy_drops(0),
             model.total_lossy_drops(1));
    $display("longest XOFF received: local switch %0d cycles, far extender %0d cycles", u_local.longest_xoff_now(),
             u_span.longest_xoff_now());
    print_xoff_cause();
    for (int port = 0; port < 2; port++) begin
      if (model.stalled_starts[port] != 0)
        $display("port %0d: %0d frames of paused classes started over %0d cycles after the PFC behind MAC stalls, up to %0d cycles, at most %0.1f at line rate",
                 port, model.stalled_starts[port], PAUSE_REACT_CYCLES, model.stalled_latest[port],
                 model.stalled_worst[port]);
    end
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, error_count);
    $finish;
  endtask
