// Counter store against a direct count of every event, with reads and clears meeting events.
module tb_regs;

  timeunit 1ns;
  timeprecision 100ps;

  import gtm_pkg::*;
  import gtm_regs_pkg::*;

  typedef logic [CNT_COUNT_W-1:0] count_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  logic [CNT_KINDS-1:0][NUM_CLASSES-1:0] evt_hit = '0;
  logic [CNT_KINDS-1:0][LEN_W-1:0]       evt_bytes = '0;
  logic                                  req_valid = 1'b0;
  logic                                  req_clear = 1'b0;
  logic [CNT_SLOT_W-1:0]                 req_slot = '0;
  logic                                  clear_all = 1'b0;
  logic                                  rd_valid;
  count_t                                rd_count;

  gtm_regs_cnt u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_evt_hit   (evt_hit),
    .i_evt_bytes (evt_bytes),
    .i_req_valid (req_valid),
    .i_req_clear (req_clear),
    .i_req_slot  (req_slot),
    .i_clear_all (clear_all),
    .o_rd_valid  (rd_valid),
    .o_rd_count  (rd_count)
  );

  // REGISTER BLOCK
  // The directed tests run through the APB port of the whole register block,
  // placed cycle by cycle as the register map states.
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  gtm_cfg_t              cfg;
  gtm_status_t           status = '0;
  gtm_pfc_port_evt_t     local_evt = '0;
  gtm_pfc_port_evt_t     span_evt = '0;
  gtm_adm_evt_t          l2s_evt = '0;
  gtm_adm_evt_t          s2l_evt = '0;
  gtm_frame_evt_t        ltx_evt = '0;
  gtm_frame_evt_t        stx_evt = '0;
  gtm_spill_evt_t        spill_evt = '0;
  logic                  irq;

  gtm_regs u_regs (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_psel      (psel),
    .i_penable   (penable),
    .i_pwrite    (pwrite),
    .i_paddr     (paddr),
    .i_pwdata    (pwdata),
    .i_pstrb     (4'hF),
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

  // Cycles since the bench started, counted at each edge
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // APB MASTER
  // Every task starts and ends just after a clock edge. The cycle in which a
  // transfer is called is its setup phase, and a transfer called right after
  // another follows it with no idle cycle.
  task automatic next_cycle();
    @(posedge clk);
    #0.1;
  endtask

  task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                              input logic [APB_DATA_W-1:0] data,
                              output logic [APB_DATA_W-1:0] rdata, input bit expect_err = 1'b0);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    next_cycle();
    penable = 1'b1;
    while (!pready) next_cycle();
    rdata = prdata;
    if (pslverr !== expect_err) begin
      errors++;
      $display("ERROR: PSLVERR %b on %h, expected %b", pslverr, addr, expect_err);
    end
    next_cycle();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    apb_transfer(1'b1, addr, data, unused);
  endtask

  task automatic apb_check(input string what, input logic [APB_ADDR_W-1:0] addr,
                           input logic [APB_DATA_W-1:0] expected);
    logic [APB_DATA_W-1:0] rdata;
    apb_transfer(1'b0, addr, '0, rdata);
    reads_checked++;
    if (expected != 0) nonzero_reads++;
    if (rdata !== expected) begin
      errors++;
      $display("ERROR: %s: read %h returned %h, expected %h", what, addr, rdata, expected);
    end
  endtask

  // EVENTS OF THE REGISTER BLOCK
  // One frame on local RX in the current cycle, removed after the next edge
  task automatic local_rx(input int cls, input int bytes);
    local_evt.rx_frame.valid = 1'b1;
    local_evt.rx_frame.cls   = CLASS_W'(cls);
    local_evt.rx_frame.bytes = LEN_W'(bytes);
    next_cycle();
    local_evt.rx_frame.valid = 1'b0;
  endtask

  // Frames on local RX in consecutive cycles, one class each, in turn
  task automatic local_rx_frames(input int frames, input int first_class, input int classes);
    for (int frame = 0; frame < frames; frame++) begin
      local_rx((first_class + frame % classes) % NUM_CLASSES, BEAT_BYTES);
    end
  endtask

  // Past one sweep period every delta has been folded into its word.
  task automatic wait_sweep();
    repeat (CNT_SLOTS * 2) next_cycle();
  endtask

  // Waits until the sweep offers the given slot in the current cycle.
  task automatic wait_sweep_at(input int slot);
    while (int'(u_regs.u_cnt.sweep_r) != slot) next_cycle();
  endtask

  task automatic expect_sweep_at(input string what, input int slot);
    if (int'(u_regs.u_cnt.sweep_r) != slot) begin
      errors++;
      $display("ERROR: %s: sweep offers slot %0d in cycle %0d, the case needs %0d", what,
               u_regs.u_cnt.sweep_r, cycle, slot);
    end
  endtask

  // A count near 2^32 takes far too many events to reach, so the word is
  // preset by forcing the fold sum of a high-word read, with no events
  // anywhere so that no other fold passes F2 meanwhile. A high-word read
  // leaves the latch alone. The store's own reference count of the slot is
  // forced to the same value, or its write check would fire. Only the slots
  // of LOCAL_RX_FRAMES[0] and LOCAL_RX_BYTES[0] are preset.
  task automatic preset_counter(input logic [APB_ADDR_W-1:0] addr, input count_t value);
    logic [APB_DATA_W-1:0] unused;
    force u_regs.u_cnt.f3_sum_nxt = value;
    if (addr == 16'h1000) force u_regs.u_cnt.model_r[0] = value;
    else force u_regs.u_cnt.model_r[8] = value;
    apb_transfer(1'b0, addr + 16'h4, '0, unused);
    release u_regs.u_cnt.f3_sum_nxt;
    if (addr == 16'h1000) release u_regs.u_cnt.model_r[0];
    else release u_regs.u_cnt.model_r[8];
  endtask

  // SETTINGS
  string test;              // stimulus mode
  int    seed = 1;
  int    cycles = 20000;
  int    event_percent = 30;  // chance of an event on each kind in a cycle
  int    max_bytes = MAX_FRAME_BYTES;
  int    hot_slots = 0;       // requests use only this many slots, 0 for all
  int    clear_percent = 20;
  int    clear_all_percent = 2;
  int    idle_max = 3;        // extra cycles between requests
  bit    one_class = 1'b0;    // every event of a kind on one class, all classes of PFC

  // REFERENCE
  // The count of every slot, changed at the clock edge exactly as the
  // specification states: a clear first, then the events of the same cycle.
  count_t model[CNT_SLOTS];
  int     errors = 0;
  int     reads_checked = 0;
  int     nonzero_reads = 0;

  function automatic bit mapped(int slot);
    return !((slot / NUM_CLASSES == BASE_HBM_RESP) && (slot % NUM_CLASSES >= HBM_RESP_CLASSES));
  endfunction

  function automatic count_t increment(int slot);
    int kind = slot / NUM_CLASSES;
    if (!evt_hit[kind][slot%NUM_CLASSES]) return '0;
    return CNT_BYTE_KINDS[kind] ? count_t'(evt_bytes[kind]) : count_t'(1);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model[slot]) model[slot] = '0;
    end else begin
      for (int slot = 0; slot < CNT_SLOTS; slot++) begin
        if (clear_all || (req_valid && req_clear && req_slot == CNT_SLOT_W'(slot))) model[slot] = '0;
        model[slot] += increment(slot);
      end
    end
  end

  // STIMULUS
  // Events are driven after each edge. Only mapped kinds and classes fire. A
  // byte source carries one beat a cycle, so after a frame of B bytes its next
  // frame ends ceil(B / 64) cycles later at the earliest.
  int beats_left[CNT_KINDS];

  task automatic drive_events();
    for (int kind = 0; kind < CNT_KINDS; kind++) begin
      evt_bytes[kind] = one_class ? LEN_W'(max_bytes)
                                  : LEN_W'($urandom_range(max_bytes, MIN_FRAME_BYTES));
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        evt_hit[kind][cls] = 1'b0;
      end
      if (beats_left[kind] > 1) begin
        beats_left[kind]--;
      end else if ($urandom_range(99) < event_percent) begin
        if (CNT_BYTE_KINDS[kind]) beats_left[kind] = (int'(evt_bytes[kind]) + BEAT_BYTES - 1) / BEAT_BYTES;
        if (kind == BASE_LOCAL + KIND_PFC_RX || kind == BASE_LOCAL + KIND_PFC_TX
            || kind == BASE_SPAN + KIND_PFC_RX || kind == BASE_SPAN + KIND_PFC_TX) begin
          evt_hit[kind] = one_class ? '1 : NUM_CLASSES'($urandom);
        end else if (kind == BASE_HBM_RESP) begin
          if (one_class) evt_hit[kind][HBM_RESP_CLASSES-1:0] = '1;
          else evt_hit[kind][$urandom_range(HBM_RESP_CLASSES - 1)] = 1'b1;
        end else begin
          evt_hit[kind][one_class ? kind % NUM_CLASSES : $urandom_range(NUM_CLASSES - 1)] = 1'b1;
        end
      end
    end
  endtask

  function automatic int pick_slot();
    int slot;
    do begin
      slot = (hot_slots > 0) ? ($urandom_range(hot_slots - 1) * 37) % CNT_SLOTS
                             : $urandom_range(CNT_SLOTS - 1);
      if (!mapped(slot)) slot = BASE_HBM_RESP * NUM_CLASSES;
    end while (!mapped(slot));
    return slot;
  endfunction

  // A read's count is the model's count as the request is presented, before
  // the events of that cycle.
  count_t expect_q[$];
  int     slot_q[$];

  always @(posedge clk) begin
    if (rst_n && rd_valid) begin
      if (expect_q.size() == 0) begin
        errors++;
        $display("ERROR: count returned with no read pending");
      end else begin
        automatic count_t expected = expect_q.pop_front();
        automatic int     slot = slot_q.pop_front();
        reads_checked++;
        if (expected != 0) nonzero_reads++;
        if (rd_count !== expected) begin
          errors++;
          if (errors < 10) $display("ERROR: slot %0d read %0d, expected %0d", slot, rd_count, expected);
        end
      end
    end
  end

  task automatic run_traffic();
    int wait_cycles = 0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      #0.1;
      drive_events();
      req_valid = 1'b0;
      clear_all = 1'b0;
      if (wait_cycles > 0) begin
        wait_cycles--;
      end else begin
        int choice = $urandom_range(99);
        if (choice < clear_all_percent) begin
          clear_all = 1'b1;
        end else begin
          req_valid = 1'b1;
          req_slot  = CNT_SLOT_W'(pick_slot());
          req_clear = choice < clear_all_percent + clear_percent;
          if (!req_clear) begin
            expect_q.push_back(model[req_slot]);
            slot_q.push_back(int'(req_slot));
          end
        end
        // An APB transfer lasts three cycles at least
        wait_cycles = 2 + $urandom_range(idle_max);
      end
    end
    @(posedge clk);
    #0.1;
    evt_hit   = '0;
    req_valid = 1'b0;
    clear_all = 1'b0;
  endtask

  // Every mapped counter is read once at the end, with no events.
  task automatic read_all();
    repeat (2) @(posedge clk);
    for (int slot = 0; slot < CNT_SLOTS; slot++) begin
      if (!mapped(slot)) continue;
      @(posedge clk);
      #0.1;
      req_valid = 1'b1;
      req_clear = 1'b0;
      req_slot  = CNT_SLOT_W'(slot);
      expect_q.push_back(model[slot]);
      slot_q.push_back(slot);
      @(posedge clk);
      #0.1;
      req_valid = 1'b0;
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
  endtask

  // DIRECTED CASES
  // Each case is one of the design review's failing cases for the counter
  // store, with the outcome the register map gives for it. Cycle names follow
  // the review: c1 is a setup phase and c2 the first access cycle (F0).
  task automatic case_c1_clear_read();
    local_rx_frames(100, 0, 1);
    wait_sweep();
    apb_check("C1 word before the clear", 16'h1000, 100);
    apb_write(16'h1000, '0);
    apb_check("C1 read three cycles after its clear", 16'h1000, 0);
    apb_check("C1 high word", 16'h1004, 0);
  endtask

  task automatic case_c1_clear_sweep();
    local_rx_frames(100, 0, 1);
    wait_sweep();
    wait_sweep_at(CNT_SLOTS - 2);
    fork
      apb_write(16'h1000, '0);
      begin
        next_cycle();
        next_cycle();
        expect_sweep_at("C1 sweep waits in c2", CNT_SLOTS - 1);
        local_rx(0, BEAT_BYTES);
        expect_sweep_at("C1 sweep offers the cleared slot in c4", 0);
      end
    join
    repeat (8) next_cycle();
    apb_check("C1 sweep fold two cycles after a clear", 16'h1000, 1);
    wait_sweep();
    apb_check("C1 after a further sweep", 16'h1000, 1);
  endtask

  task automatic case_c2_clear_all_fold();
    local_rx_frames(2000, 0, 2);
    wait_sweep();
    wait_sweep_at(16);
    local_rx_frames(14, 0, 2);
    wait_sweep_at(0);
    next_cycle();
    fork
      apb_write(16'h0018, 32'h1);
      begin
        next_cycle();
        if (!(u_regs.u_cnt.f1_valid_r && u_regs.u_cnt.f1_slot_r == 1
              && u_regs.u_cnt.f2_valid_r && u_regs.u_cnt.f2_slot_r == 0)) begin
          errors++;
          $display("ERROR: C2 folds of slots 0 and 1 are not in F2 and F1 at the clear");
        end
        next_cycle();
        local_rx(0, BEAT_BYTES);
        local_rx(1, BEAT_BYTES);
        local_rx(0, BEAT_BYTES);
      end
    join
    repeat (8) next_cycle();
    apb_check("C2 fold in F2 at the clear", 16'h1000, 2);
    apb_check("C2 fold in F2 at the clear, high word", 16'h1004, 0);
    apb_check("C2 fold in F1 at the clear", 16'h1008, 1);
    apb_check("C2 fold in F1 at the clear, high word", 16'h100C, 0);
    wait_sweep();
    apb_check("C2 after a further sweep", 16'h1000, 2);
    apb_check("C2 after a further sweep", 16'h1008, 1);
  endtask

  task automatic case_c3_clear_event();
    local_rx_frames(5, 0, 1);
    fork
      apb_write(16'h0018, 32'h1);
      begin
        next_cycle();
        local_rx(0, 100);
      end
    join
    apb_check("C3 event in the first cycle of a clear of every counter", 16'h1000, 1);
    apb_check("C3 its bytes", 16'h1040, 100);
    local_rx_frames(5, 1, 1);
    fork
      apb_write(16'h1008, '0);
      begin
        next_cycle();
        local_rx(1, 200);
      end
    join
    apb_check("C3 event in the first cycle of a counter write", 16'h1008, 1);
    apb_check("C3 bytes of the class not cleared", 16'h1048, 5 * BEAT_BYTES + 200);
  endtask

  task automatic case_c4_reset_live();
    local_rx_frames(5, 0, 1);
    wait_sweep();
    if (!u_regs.u_cnt.live_r[0] || u_regs.u_cnt.delta[0] != 0) begin
      errors++;
      $display("ERROR: C4 the sweep has not folded the five frames before reset");
    end
    rst_n = 1'b0;
    repeat (16) next_cycle();
    rst_n = 1'b1;
    apb_check("C4 first cycle after reset", 16'h1000, 0);
    apb_check("C4 high word", 16'h1004, 0);
    apb_check("C4 bytes", 16'h1040, 0);
    wait_sweep();
    apb_check("C4 after a sweep", 16'h1000, 0);
  endtask

  task automatic case_c5_high_latch();
    preset_counter(16'h1000, 64'h0000_0000_FFFF_FFFF);
    apb_check("C5 low word", 16'h1000, 32'hFFFF_FFFF);
    local_rx(0, BEAT_BYTES);
    apb_check("C5 high word latched by the low word", 16'h1004, 0);
    apb_check("C5 low word after the event", 16'h1000, 0);
    apb_check("C5 high word after the event", 16'h1004, 1);
  endtask

  task automatic case_c6_other_clear();
    preset_counter(16'h1040, 64'h0000_0000_FFFF_FFF0);
    apb_check("C6 low word", 16'h1040, 32'hFFFF_FFF0);
    local_rx(0, 100);
    apb_write(16'h1518, '0);
    apb_check("C6 high word after a clear of another counter", 16'h1044, 0);
    apb_check("C6 low word", 16'h1040, 32'h54);

    // A clear of the latched counter, by its high-word address
    apb_write(16'h1044, '0);
    apb_check("C6 high word after its own clear", 16'h1044, 0);
    apb_check("C6 low word after its own clear", 16'h1040, 0);

    preset_counter(16'h1040, 64'h0000_0002_FFFF_FFF0);
    apb_check("C6 low word", 16'h1040, 32'hFFFF_FFF0);
    apb_write(16'h0018, 32'h1);
    apb_check("C6 high word after a clear of every counter", 16'h1044, 0);

    // No low-word read since reset
    rst_n = 1'b0;
    repeat (4) next_cycle();
    rst_n = 1'b1;
    preset_counter(16'h1040, 64'h0000_0005_0000_0000);
    apb_check("C6 high word with no low-word read since reset", 16'h1044, 5);
    apb_check("C6 low word of another counter", 16'h1000, 0);
    apb_check("C6 high word after a low-word read of another counter", 16'h1044, 5);
  endtask

  // The store counts what the spill unit reports: one lost run, and one frame
  // appended by its refill writer, which includes a drain-through frame.
  task automatic case_c7_deep_events();
    spill_evt.lost.valid   = 1'b1;
    spill_evt.lost.cls     = CLASS_W'(2);
    spill_evt.lost.bytes   = LEN_W'(2 * 1512);
    next_cycle();
    spill_evt.lost.valid   = 1'b0;
    spill_evt.refilled.valid = 1'b1;
    spill_evt.refilled.cls   = CLASS_W'(3);
    spill_evt.refilled.bytes = LEN_W'(1500);
    next_cycle();
    spill_evt.refilled.valid = 1'b0;
    apb_check("C7 one lost run", 16'h20D0, 1);
    apb_check("C7 lost cause", 16'h0010, 32'h20);
    apb_check("C7 one refilled frame", 16'h2018, 1);
    apb_check("C7 its bytes", 16'h2058, 1500);
  endtask

  // SEG_COUNT may not drop below the segments the spill unit has handed out
  task automatic case_c8_seg_held();
    logic [APB_DATA_W-1:0] unused;
    status.seg_high = SEG_CNT_W'(6);
    apb_transfer(1'b1, 16'h0514, 32'd5, unused, 1'b1);
    apb_transfer(1'b1, 16'h0514, 32'd1, unused, 1'b1);
    apb_check("C8 SEG_COUNT after refused writes", 16'h0514, 32'd1024);
    if (cfg.spill.seg_count != SEG_CNT_W'(1024)) begin
      errors++;
      $display("ERROR: C8 seg_count %0d after refused writes", cfg.spill.seg_count);
    end
    apb_write(16'h0514, 32'd6);
    apb_check("C8 SEG_COUNT at the segments handed out", 16'h0514, 32'd6);
    status.seg_high = SEG_CNT_W'(0);
    apb_write(16'h0514, 32'd1);
    apb_check("C8 SEG_COUNT with no segment handed out", 16'h0514, 32'd1);
  endtask

  task automatic run_directed(string name);
    case (name)
      "c1_clear_read":      case_c1_clear_read();
      "c1_clear_sweep":     case_c1_clear_sweep();
      "c2_clear_all_fold":  case_c2_clear_all_fold();
      "c3_clear_event":     case_c3_clear_event();
      "c4_reset_live":      case_c4_reset_live();
      "c5_high_latch":      case_c5_high_latch();
      "c6_other_clear":     case_c6_other_clear();
      "c7_deep_events":     case_c7_deep_events();
      "c8_seg_held":        case_c8_seg_held();
      default: begin
        errors++;
        $display("ERROR: unknown directed test %s", name);
      end
    endcase
  endtask

  initial begin
    foreach (beats_left[kind]) beats_left[kind] = 0;
    if (!$value$plusargs("MODE=%s", test)) test = "random";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($urandom(seed));
    case (test)
      "random": ;
      "dense": begin
        // every kind fires on one class as often as its source allows, with
        // maximum frames, and requests come at the shortest APB spacing, so
        // deltas reach their largest values
        event_percent = 100;
        one_class = 1'b1;
        max_bytes = MAX_FRAME_BYTES;
        clear_percent = 0;
        clear_all_percent = 0;
        idle_max = 0;
      end
      "hot": begin
        // requests keep meeting sweep folds and each other on a few slots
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
      "reset": ;
      default: begin
        repeat (4) @(posedge clk);
        #0.1;
        rst_n = 1'b1;
        run_directed(test);
        repeat (4) next_cycle();
        if (errors != 0 || reads_checked == 0) begin
          $display("TEST FAILED: %0d mismatches in %0d reads", errors, reads_checked);
        end else begin
          $display("TEST PASSED: %0d reads checked", reads_checked);
        end
        $finish;
      end
    endcase

    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    run_traffic();
    if (test == "reset") begin
      // a reset in mid-traffic must leave every counter at zero
      @(posedge clk);
      #0.1;
      rst_n = 1'b0;
      expect_q.delete();
      slot_q.delete();
      repeat (4) @(posedge clk);
      #0.1;
      rst_n = 1'b1;
      run_traffic();
    end
    read_all();

    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches in %0d reads", errors, reads_checked);
    end else if (expect_q.size() != 0) begin
      $display("TEST FAILED: %0d reads never returned", expect_q.size());
    end else if (nonzero_reads < CNT_SLOTS / 4) begin
      $display("TEST FAILED: only %0d reads returned a nonzero count", nonzero_reads);
    end else begin
      $display("TEST PASSED: %0d reads checked, %0d nonzero", reads_checked, nonzero_reads);
    end
    $finish;
  end

  initial begin
    #(4 * (cycles * 2 + 10 * CNT_SLOTS) + 10000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
