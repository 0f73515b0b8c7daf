// Counter store of 64-bit counts in one register file, folded from narrow deltas.
module gtm_regs_cnt
  import gtm_pkg::*;
  import gtm_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // EVENTS
    input logic [CNT_KINDS-1:0][NUM_CLASSES-1:0] i_evt_hit,
    input logic [CNT_KINDS-1:0][      LEN_W-1:0] i_evt_bytes, // byte kinds only

    // REGISTER ACCESS, in the first access cycle
    input logic                  i_req_valid,
    input logic                  i_req_clear,  // else a read
    input logic [CNT_SLOT_W-1:0] i_req_slot,
    input logic                  i_clear_all,

    // READ RESULT, CNT_READ_LAT cycles after the request
    output logic                   o_rd_valid,
    output logic [CNT_COUNT_W-1:0] o_rd_count
);

  // The sweep visits every slot once in CNT_SLOTS cycles that register
  // accesses leave free. An access takes at most one cycle in three, so a
  // delta never collects more than SWEEP_CYCLES cycles of events. Every byte
  // source reports frames that passed it at one beat a cycle, so a byte delta
  // holds at most a beat a cycle plus one maximum frame.
  localparam int SWEEP_CYCLES = (CNT_SLOTS * 3 + 1) / 2;
  localparam int FRAMES_DELTA_W = $clog2(SWEEP_CYCLES + 1);
  localparam int BYTES_DELTA_W = $clog2(SWEEP_CYCLES * BEAT_BYTES + MAX_FRAME_BYTES + 1);
  localparam int DELTA_W = BYTES_DELTA_W;

  typedef logic [CNT_SLOT_W-1:0] slot_t;
  typedef logic [CNT_COUNT_W-1:0] count_t;
  typedef logic [DELTA_W-1:0] delta_t;

  // ISSUE
  slot_t                    take_slot;
  logic                     take_en;
  delta_t                   take_delta;
  logic                     sweep_issue;
  logic                     issue_valid;
  logic                     issue_read_ram;
  slot_t                    sweep_r;
  logic   [  CNT_KINDS-1:0] take_kind;
  logic   [NUM_CLASSES-1:0] take_class;
  delta_t [  CNT_SLOTS-1:0] delta;

  // F1: RAM read in flight
  logic                     f1_valid_r;
  logic                     f1_apb_r;
  logic                     f1_zero_r;
  slot_t                    f1_slot_r;
  delta_t                   f1_delta_r;
  logic                     f1_live_r;
  count_t                   ram_rdata;

  // F2: add
  logic                     f2_valid_r;
  logic                     f2_apb_r;
  logic                     f2_zero_r;
  slot_t                    f2_slot_r;
  delta_t                   f2_delta_r;
  logic                     f2_live_r;
  count_t                   f2_word_r;
  logic                     f2_from_f3_r;  // newest count is the one being written
  logic                     f2_from_w1_r;  // written last cycle
  logic                     f2_from_w2_r;  // written in the cycle of the RAM read
  count_t                   f2_base;
  count_t                   f3_sum_nxt;

  // F3: write back, and the two words written before it
  logic                     f3_valid_r;
  logic                     f3_apb_r;
  slot_t                    f3_slot_r;
  count_t                   f3_sum_r;
  logic                     w1_valid_r;
  slot_t                    w1_slot_r;
  count_t                   w1_sum_r;
  count_t                   w2_sum_r;

  // A slot whose bit is clear reads as zero whatever its RAM word holds.
  logic   [  CNT_SLOTS-1:0] live_r;
  logic   [  CNT_SLOTS-1:0] live_nxt;

  // ISSUE SLOT
  // A register access wins the slot. A clear of every counter takes no slot,
  // so that no delta from before the clear enters the pipeline. A sweep slot
  // with a zero delta is passed over and its delta clock stays off.
  assign take_slot      = i_req_valid ? i_req_slot : sweep_r;
  assign take_delta     = delta[take_slot];
  assign sweep_issue    = !i_req_valid && !i_clear_all && (take_delta != '0);
  assign issue_valid    = i_req_valid || sweep_issue;
  assign take_en        = issue_valid;
  assign issue_read_ram = sweep_issue || (i_req_valid && !i_req_clear);

  always_comb begin
    take_kind                                  = '0;
    take_class                                 = '0;
    take_kind[take_slot[CNT_SLOT_W-1:CLASS_W]] = take_en;
    take_class[take_slot[CLASS_W-1:0]]         = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else if (!i_req_valid && !i_clear_all) begin
      sweep_r <= (sweep_r == slot_t'(CNT_SLOTS - 1)) ? '0 : sweep_r + 1'b1;
    end
  end

  // DELTAS
  // Every delta runs on its own gated clock, enabled in a cycle with an event,
  // a take or a clear of its slot, and in reset, which restarts it. A kind
  // other than PFC and the HBM responses reports one class a cycle, so its
  // classes share one adder. Taking a slot restarts its delta from the events
  // of that cycle, which the taken count does not include.
  for (genvar kind = 0; kind < CNT_KINDS; kind++) begin : g_kind
    localparam int CLASSES = (kind == BASE_HBM_RESP) ? HBM_RESP_CLASSES : NUM_CLASSES;
    localparam int WIDTH = CNT_BYTE_KINDS[kind] ? BYTES_DELTA_W : FRAMES_DELTA_W;
    localparam bit SHARED = !CNT_MULTI_KINDS[kind];

    logic               restart_all;
    logic [CLASSES-1:0] hit;
    logic [  WIDTH-1:0] amount;

    assign restart_all = !i_rst_n || i_clear_all;
    assign hit         = i_rst_n ? i_evt_hit[kind][CLASSES-1:0] : '0;
    assign amount      = CNT_BYTE_KINDS[kind] ? WIDTH'(i_evt_bytes[kind]) : WIDTH'(1);

    if (SHARED) begin : g_sum
      logic [WIDTH-1:0] hit_delta;
      logic [WIDTH-1:0] shared_sum;

      always_comb begin
        hit_delta = '0;
        for (int cls = 0; cls < CLASSES; cls++) begin
          hit_delta |= hit[cls] ? WIDTH'(delta[kind*NUM_CLASSES+cls]) : '0;
        end
      end

      assign shared_sum = hit_delta + amount;
    end

    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
      if (cls < CLASSES) begin : g_delta
        logic             slot_clk;
        logic             restart;
        logic [WIDTH-1:0] delta_r;
        logic [WIDTH-1:0] inc;
        logic [WIDTH-1:0] delta_nxt;

        assign restart = restart_all || (take_kind[kind] && take_class[cls]);
        assign inc     = hit[cls] ? amount : '0;

        if (SHARED) begin : g_shared
          assign delta_nxt = restart ? inc : g_sum.shared_sum;
        end else begin : g_own
          assign delta_nxt = restart ? inc : delta_r + inc;
        end

        gtm_clk_gate u_clk_gate (
            .i_clk    (i_clk),
            .i_en     (restart || hit[cls]),
            .i_test_en(1'b0),
            .o_clk    (slot_clk)
        );

        always_ff @(posedge slot_clk) begin
          delta_r <= delta_nxt;
        end

        assign delta[kind*NUM_CLASSES+cls] = DELTA_W'(delta_r);
      end else begin : g_none
        assign delta[kind*NUM_CLASSES+cls] = '0;
      end
    end
  end

  // COUNTER RAM
  gtm_rf_1r1w #(
      .DEPTH(CNT_SLOTS),
      .WIDTH(CNT_COUNT_W)
  ) u_rf (
      .i_clk  (i_clk),
      .i_we   (f3_valid_r),
      .i_waddr(f3_slot_r),
      .i_wdata(f3_sum_r),
      .i_re   (issue_read_ram),
      .i_raddr(take_slot),
      .o_rdata(ram_rdata)
  );

  // F1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_valid) begin
      f1_apb_r   <= i_req_valid && !i_req_clear;
      f1_zero_r  <= i_req_valid && i_req_clear;
      f1_slot_r  <= take_slot;
      f1_delta_r <= take_delta;
      f1_live_r  <= live_r[take_slot];
    end
  end

  // F2
  // The RAM read in F0 misses the three words written from that cycle on, so
  // a match with any of them is found here, a cycle ahead of the add.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f2_valid_r <= 1'b0;
    end else begin
      f2_valid_r <= f1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f1_valid_r) begin
      f2_apb_r     <= f1_apb_r;
      f2_zero_r    <= f1_zero_r || i_clear_all;
      f2_slot_r    <= f1_slot_r;
      f2_delta_r   <= f1_delta_r;
      f2_live_r    <= f1_live_r;
      f2_word_r    <= ram_rdata;
      f2_from_f3_r <= f2_valid_r && (f2_slot_r == f1_slot_r);
      f2_from_w1_r <= f3_valid_r && (f3_slot_r == f1_slot_r);
      f2_from_w2_r <= w1_valid_r && (w1_slot_r == f1_slot_r);
    end
  end

  always_comb begin
    if (f2_from_f3_r) begin
      f2_base = f3_sum_r;
    end else if (f2_from_w1_r) begin
      f2_base = w1_sum_r;
    end else if (f2_from_w2_r) begin
      f2_base = w2_sum_r;
    end else if (f2_live_r) begin
      f2_base = f2_word_r;
    end else begin
      f2_base = '0;
    end
    f3_sum_nxt = (f2_zero_r || i_clear_all) ? '0 : f2_base + CNT_COUNT_W'(f2_delta_r);
  end

  // F3 AND WRITTEN WORDS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f3_valid_r <= 1'b0;
      w1_valid_r <= 1'b0;
    end else begin
      f3_valid_r <= f2_valid_r;
      w1_valid_r <= f3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f2_valid_r) begin
      f3_apb_r  <= f2_apb_r;
      f3_slot_r <= f2_slot_r;
      f3_sum_r  <= f3_sum_nxt;
    end
    if (f3_valid_r) begin
      w1_slot_r <= f3_slot_r;
      w1_sum_r  <= f3_sum_r;
    end
    if (w1_valid_r) begin
      w2_sum_r <= w1_sum_r;
    end
  end

  assign o_rd_valid = f3_valid_r && f3_apb_r;
  assign o_rd_count = f3_sum_r;

  // LIVE BITS
  // A write in the cycle of a clear of every counter still carries an old
  // count, so the clear wins. The bits are clocked only when one can change,
  // and in reset, because their clear is synchronous.
  logic live_clk;

  gtm_clk_gate u_live_clk_gate (
      .i_clk    (i_clk),
      .i_en     (!i_rst_n || f3_valid_r || i_clear_all),
      .i_test_en(1'b0),
      .o_clk    (live_clk)
  );

  always_comb begin
    live_nxt = live_r;
    if (f3_valid_r) begin
      live_nxt[f3_slot_r] = 1'b1;
    end
    if (i_clear_all) begin
      live_nxt = '0;
    end
  end

  always_ff @(posedge live_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live_nxt;
    end
  end

`ifndef SYNTHESIS
  // REFERENCE COUNTS
  // model_r counts every event directly. Each operation carries the model's
  // count from its issue cycle and must write exactly that.
  count_t model_r[CNT_SLOTS];
  count_t f1_expect_r;
  count_t f2_expect_r;
  count_t f3_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < CNT_SLOTS; slot++) begin
        model_r[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < CNT_SLOTS; slot++) begin
        automatic int     kind = slot / NUM_CLASSES;
        automatic count_t inc = '0;
        if (i_evt_hit[kind][slot%NUM_CLASSES]) begin
          inc = CNT_BYTE_KINDS[kind] ? CNT_COUNT_W'(i_evt_bytes[kind]) : CNT_COUNT_W'(1);
        end
        if (i_clear_all || (i_req_valid && i_req_clear && (i_req_slot == slot_t'(slot)))) begin
          model_r[slot] <= inc;
        end else begin
          model_r[slot] <= model_r[slot] + inc;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_valid) begin
      f1_expect_r <= (i_req_valid && i_req_clear) ? '0 : model_r[take_slot];
    end
    if (f1_valid_r) begin
      f2_expect_r <= i_clear_all ? '0 : f1_expect_r;
    end
    if (f2_valid_r) begin
      f3_expect_r <= i_clear_all ? '0 : f2_expect_r;
    end
  end

  // ASSERTIONS
  property p_write_matches_model;
    @(posedge i_clk) disable iff (!i_rst_n) f3_valid_r |-> f3_sum_r == f3_expect_r;
  endproperty
  a_write_matches_model :
  assert property (p_write_matches_model);

  property p_event_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        i_evt_hit
    );
  endproperty
  a_event_known :
  assert property (p_event_known);

  property p_request_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_req_valid, i_clear_all}
    ) && (!i_req_valid || !$isunknown(
        {i_req_clear, i_req_slot}
    ));
  endproperty
  a_request_known :
  assert property (p_request_known);

  property p_request_mapped;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> (i_req_slot < slot_t'(CNT_SLOTS)) && !i_clear_all;
  endproperty
  a_request_mapped :
  assert property (p_request_mapped);

  // Register accesses must leave the sweep two cycles in three.
  property p_request_spacing;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid || i_clear_all |=> !i_req_valid && !i_clear_all ##1 !i_req_valid && !i_clear_all;
  endproperty
  a_request_spacing :
  assert property (p_request_spacing);

  property p_read_latency;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && !i_req_clear |-> ##CNT_READ_LAT o_rd_valid;
  endproperty
  a_read_latency :
  assert property (p_read_latency);

  for (genvar kind = 0; kind < CNT_KINDS; kind++) begin : g_kind_check
    if (!CNT_MULTI_KINDS[kind]) begin : g_one_class
      property p_one_class;
        @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
            i_evt_hit[kind]
        );
      endproperty
      a_one_class :
      assert property (p_one_class);
    end
  end

  for (genvar slot = 0; slot < CNT_SLOTS; slot++) begin : g_check
    localparam int KIND = slot / NUM_CLASSES;
    localparam int WIDTH = CNT_BYTE_KINDS[KIND] ? BYTES_DELTA_W : FRAMES_DELTA_W;

    // A delta never wraps between two folds of its slot
    property p_delta_no_wrap;
      @(posedge i_clk) disable iff (!i_rst_n)
        !(take_kind[KIND] && take_class[slot%NUM_CLASSES]) && !i_clear_all
        && i_evt_hit[KIND][slot%NUM_CLASSES]
        |-> (DELTA_W + 1)'(delta[slot])
            + (CNT_BYTE_KINDS[KIND] ? (DELTA_W + 1)'(i_evt_bytes[KIND]) : (DELTA_W + 1)'(1))
            < (DELTA_W + 1)'(1) << WIDTH;
    endproperty
    a_delta_no_wrap :
    assert property (p_delta_no_wrap);
  end
`endif

endmodule
