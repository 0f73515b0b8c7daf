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
        $display("TEST FAILED: unknown test %s", test);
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
