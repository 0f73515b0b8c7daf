// Unit testbench of gtm_spill with the adm_s2l spill side, pool B and HBM models.
module tb_spill;
  import gtm_pkg::*;

  localparam int BLOCK_BYTES = HBM_BURST_BEATS * BEAT_BYTES;
  localparam int SEG_BLOCKS = SEG_BYTES / BLOCK_BYTES;
  localparam int LANES = BLOCK_BYTES / 8;
  localparam int BLOCK_CELLS = 8;
  localparam int GUARANTEE_CELLS = 152;
  localparam int RECORD_LANES = LANES - 1;
  localparam int RESET_CYCLES = 16;
  localparam int WIRE_CYCLES_X1000 = 3200;  // cycles a byte takes at 1 Gb/s, times 1000

  typedef enum int {
    F_SENT,
    F_APPENDED,
    F_LOST,
    F_DISCARDED,
    F_RESET
  } fstate_e;

  typedef struct {
    int      cls;
    int      len;
    bit      err;
    bit      spilled;
    bit      flagged;
    fstate_e state;
    int      rec_start;  // stream lane of the record header, -1 if not modelled
  } ref_t;

  typedef struct {
    int cls;
    int len;
    bit err;
  } tx_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  gtm_spill_cfg_t                         cfg;
  logic [NUM_CLASSES-1:0]                 spill_mode = '0;
  logic                                   in_valid = 1'b0;
  gtm_beat_t                              in_beat = '0;
  logic                                   room;
  gtm_charge_ret_t                        ret;
  logic                                   pb_valid;
  logic                                   pb_ready;
  gtm_beat_t                              pb_beat;
  gtm_frame_evt_t                         pb_append;
  logic signed [AVAIL_W-1:0]              pb_avail;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] pb_class_cells;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] pb_main_cells;
  logic [NUM_CLASSES-1:0]                 caught_up;
  logic [NUM_CLASSES-1:0]                 adm_epoch = '0;
  logic [NUM_CLASSES-1:0]                 pb_epoch;
  logic [NUM_CLASSES-1:0]                 pb_join;
  logic [CELL_CNT_W-1:0]                  pb_resv;
  logic [NUM_CLASSES-1:0]                 tx_paused = '0;  // egress pauses of the pool model
  logic                                   w0_valid = 1'b0;
  gtm_beat_t                              w0_beat = '0;
  logic [SEG_CNT_W-1:0]                   seg_used;
  logic [SEG_CNT_W-1:0]                   seg_high;
  logic                                   clk_en;
  gtm_spill_evt_t                         evt;

  logic                    awvalid;
  logic                    awready;
  logic [HBM_ID_W-1:0]     awid;
  logic [HBM_ADDR_W-1:0]   awaddr;
  logic [7:0]              awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic                    wvalid;
  logic                    wready;
  logic [DATA_W-1:0]       wdata;
  logic [KEEP_W-1:0]       wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic [HBM_ID_W-1:0]     bid;
  logic [1:0]              bresp;
  logic                    arvalid;
  logic                    arready;
  logic [HBM_ID_W-1:0]     arid;
  logic [HBM_ADDR_W-1:0]   araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic                    rvalid;
  logic                    rready;
  logic [HBM_ID_W-1:0]     rid;
  logic [DATA_W-1:0]       rdata;
  logic [1:0]              rresp;
  logic                    rlast;

  // DUT
  gtm_spill u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_cfg            (cfg),
    .i_spill_mode     (spill_mode),
    .i_in_valid       (in_valid),
    .i_in_beat        (in_beat),
    .o_room           (room),
    .o_ret            (ret),
    .o_pb_valid       (pb_valid),
    .i_pb_ready       (pb_ready),
    .o_pb_beat        (pb_beat),
    .i_pb_append      (pb_append),
    .i_pb_avail       (pb_avail),
    .i_pb_main_cells  (pb_main_cells),
    .i_tx_paused      (tx_paused),
    .o_pb_resv        (pb_resv),
    .o_caught_up      (caught_up),
    .i_adm_epoch      (adm_epoch),
    .i_pb_epoch       (pb_epoch),
    .o_pb_join        (pb_join),
    .o_hbm_awvalid    (awvalid),
    .i_hbm_awready    (awready),
    .o_hbm_awid       (awid),
    .o_hbm_awaddr     (awaddr),
    .o_hbm_awlen      (awlen),
    .o_hbm_awsize     (awsize),
    .o_hbm_awburst    (awburst),
    .o_hbm_wvalid     (wvalid),
    .i_hbm_wready     (wready),
    .o_hbm_wdata      (wdata),
    .o_hbm_wstrb      (wstrb),
    .o_hbm_wlast      (wlast),
    .i_hbm_bvalid     (bvalid),
    .o_hbm_bready     (bready),
    .i_hbm_bid        (bid),
    .i_hbm_bresp      (bresp),
    .o_hbm_arvalid    (arvalid),
    .i_hbm_arready    (arready),
    .o_hbm_arid       (arid),
    .o_hbm_araddr     (araddr),
    .o_hbm_arlen      (arlen),
    .o_hbm_arsize     (arsize),
    .o_hbm_arburst    (arburst),
    .i_hbm_rvalid     (rvalid),
    .o_hbm_rready     (rready),
    .i_hbm_rid        (rid),
    .i_hbm_rdata      (rdata),
    .i_hbm_rresp      (rresp),
    .i_hbm_rlast      (rlast),
    .o_seg_used       (seg_used),
    .o_seg_high       (seg_high),
    .o_clk_en         (clk_en),
    .o_evt            (evt)
  );

  gtm_hbm_slave #(
    .ADDR_W (HBM_ADDR_W),
    .DATA_W (DATA_W),
    .ID_W   (HBM_ID_W)
  ) u_hbm (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_awvalid (awvalid),
    .o_awready (awready),
    .i_awid    (awid),
    .i_awaddr  (awaddr),
    .i_awlen   (awlen),
    .i_awsize  (awsize),
    .i_awburst (awburst),
    .i_wvalid  (wvalid),
    .o_wready  (wready),
    .i_wdata   (wdata),
    .i_wstrb   (wstrb),
    .i_wlast   (wlast),
    .o_bvalid  (bvalid),
    .i_bready  (bready),
    .o_bid     (bid),
    .o_bresp   (bresp),
    .i_arvalid (arvalid),
    .o_arready (arready),
    .i_arid    (arid),
    .i_araddr  (araddr),
    .i_arlen   (arlen),
    .i_arsize  (arsize),
    .i_arburst (arburst),
    .o_rvalid  (rvalid),
    .i_rready  (rready),
    .o_rid     (rid),
    .o_rdata   (rdata),
    .o_rresp   (rresp),
    .o_rlast   (rlast)
  );

  tb_spill_pool u_pool (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_w0_valid    (w0_valid),
    .i_w0_beat     (w0_beat),
    .i_w1_valid    (pb_valid),
    .o_w1_ready    (pb_ready),
    .i_w1_beat     (pb_beat),
    .o_append      (pb_append),
    .i_resv        (pb_resv),
    .o_avail       (pb_avail),
    .o_class_cells (pb_class_cells),
    .o_main_cells  (pb_main_cells),
    .i_join        (pb_join),
    .o_epoch       (pb_epoch)
  );

  // BENCH STATE
  string     test_name = "";
  int        max_cycles = 400_000;
  bit        verbose = 1'b0;
  longint    cycle = 0;
  bit        done = 1'b0;

  ref_t      frames[int];
  int        class_q[NUM_CLASSES][$];   // good frames of a class not yet final, arrival order
  int        next_id = 1;
  tx_t       tx_q[$];
  int        rate_gbps = 0;                // ingress pacing, 0 for back to back
  int        gap_percent = 0;              // idle beats inside a frame
  int        entry_mode[NUM_CLASSES];      // 0 never, 1 every frame, 2 by pool B occupancy

  // adm_s2l model
  longint    sent_charge[NUM_CLASSES];
  longint    ret_charge[NUM_CLASSES];
  longint    drop_charge[NUM_CLASSES];
  bit        ring_open[NUM_CLASSES];
  int        room_stalls = 0;
  int        exits[NUM_CLASSES];
  int        entries[NUM_CLASSES];
  int        entries_before_join[NUM_CLASSES];  // entries while a hand-over waits for its join
  int        spilled_before_join[NUM_CLASSES];  // frames spilled meanwhile, in the newer epoch
  longint    spill_cycles[NUM_CLASSES];

  bit     adm_busy = 1'b0;
  int     cur_id = 0;
  int     cur_beat = 0;
  int     cur_beats = 0;
  bit     cur_spill = 1'b0;
  bit     cur_epoch = 1'b0;
  bit     handover_en = 1'b0;               // admission hands a caught-up class over at its SOF
  logic [NUM_CLASSES-1:0] ep_m = '0;        // admission's epochs
  logic [NUM_CLASSES-1:0] caught_q = '1;    // i_spill_caught and i_pool_epoch as admission samples them
  logic [NUM_CLASSES-1:0] pb_epoch_q = '0;
  int     handovers[NUM_CLASSES];
  bit     sof_wait = 1'b0;
  int     null_fill = -1;               // value of the bytes past tkeep on a tlast beat, -1 for the pattern
  longint next_sof_cycle = 0;
  longint pace_x1000 = 0;

  // checks allowed by the test
  bit        allow_loss = 1'b0;
  bit        allow_flag = 1'b0;

  // Ring packing model, kept by tests in which every spilled frame of a class is packed
  bit        track_packing = 1'b0;
  int        pack_lanes[NUM_CLASSES];
  int        pack_ids[NUM_CLASSES][$];
  bit        bad_block[int];                 // single-class tests: block number from the address
  logic [63:0] bad_lane[int];                // lanes read with an error response, by block * 32 + lane
  logic [HBM_ADDR_W-1:0] tag_addr[HBM_TAGS];
  int        r_beats[HBM_TAGS];
  bit        r_error[HBM_TAGS];
  logic [DATA_W-1:0] r_data[HBM_TAGS][4];
  longint    ev_lost_bytes = 0;
  int        cut_len[int];                   // flagged length a test works out itself, by frame
  longint    cut_charge[NUM_CLASSES];        // charge of lanes skipped after a record cut short
  longint    ev_seg_drop_charge = 0;
  bit        wrote_class[NUM_CLASSES];       // class has written a block since reset
  bit        seg_written[int];               // segments written since reset

  // counts
  int        w1_frames = 0;
  longint    w1_bytes = 0;
  int        flagged_frames = 0;
  int        lost_frames = 0;
  int        ev_refilled = 0;
  int        ev_hbm_err = 0;
  int        ev_lost = 0;
  int        ev_seg_drop = 0;
  int        ev_wr_err = 0;
  int        ev_rd_err = 0;
  longint    clk_en_cycles = 0;
  longint    run_cycles = 0;
  int        max_class_cells[NUM_CLASSES];
  int        ar_count = 0;
  int        max_pb_resv = 0;
  longint    last_ar_cycle = 0;

  // HBM monitor
  bit [HBM_TAGS-1:0] tags_out = '0;
  int        tags_busy = 0;
  logic [HBM_ADDR_W-1:0] aw_q[$];
  logic [DATA_W-1:0] w_first_q[$];
  int        w_beat = 0;
  int        writes_at[logic [HBM_ADDR_W-1:0]];
  int        seg_of_class[NUM_CLASSES][int];
  int        write_bursts = 0;
  int        rewrites = 0;
  int        app_seen = 0;
  gtm_frame_evt_t append_prev = '0;
  int        reset_edges = 0;

  // REPORTING
  function automatic void fail(input string reason);
    if (!done) begin
      done = 1'b1;
      $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
      $finish;
    end
  endfunction

  function automatic void pass();
    if (!done) begin
      done = 1'b1;
      $display("TEST PASSED");
      $finish;
    end
  endfunction

  // FRAME CONTENT
  function automatic logic [DATA_W-1:0] beat_data(input int id, input int len, input int beat);
    logic [DATA_W-1:0] data;
    for (int w = 0; w < DATA_W / 32; w++) begin
      data[w*32+:32] = (32'(id) * 32'h9E37_79B1) ^ (32'((beat << 4) | w) * 32'h85EB_CA6B) ^ 32'h5A5A_0F0F;
    end
    if (beat == 0) begin
      data[31:0] = 32'(id);
      data[63:32] = {16'hA55A, 16'(len)};
    end
    return data;
  endfunction

  function automatic int cells_of(input int len);
    return (len + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int charge_of(input int len);
    return 8 + ((len + 7) / 8) * 8;
  endfunction

  function automatic int round8(input int len);
    return ((len + 7) / 8) * 8;
  endfunction

  function automatic int record_lanes(input int len);
    return 1 + round8(len) / 8;
  endfunction

  function automatic logic [63:0] record_header(input int cls, input int len);
    logic [63:0] header;
    header = '0;
    header[13:0] = 14'(len);
    header[16:14] = 3'(cls);
    header[63:48] = header[15:0] ^ header[31:16] ^ header[47:32] ^ 16'hA5C3;
    return header;
  endfunction

  function automatic bit record_header_ok(input logic [63:0] header, input int cls);
    logic [15:0] check;
    check = header[15:0] ^ header[31:16] ^ header[47:32] ^ 16'hA5C3;
    return header[63:48] == check && int'(header[16:14]) == cls
           && int'(header[13:0]) >= MIN_FRAME_BYTES && int'(header[13:0]) <= MAX_FRAME_BYTES;
  endfunction

  function automatic logic [63:0] block_header(input int cls, input int block, input int first,
                                               input logic [30:0] previous);
    logic [63:0] header;
    header = '0;
    header[2:0] = 3'(cls);
    header[10:3] = 8'(block % 256);
    header[15:11] = 5'(first);
    header[46:16] = previous;
    header[63:47] = header[16:0] ^ header[33:17] ^ {4'b0, header[46:34]} ^ 17'h15A5A;
    return header;
  endfunction

  // Bits of the lanes in which a record header starts, lane i at bit i - 1
  function automatic logic [30:0] start_map(input int cls, input int block);
    logic [30:0] map;
    map = '0;
    foreach (pack_ids[cls][i]) begin
      int start;
      start = frames[pack_ids[cls][i]].rec_start;
      if (start / RECORD_LANES == block) begin
        map[start % RECORD_LANES] = 1'b1;
      end
    end
    return map;
  endfunction

  function automatic int first_lane(input logic [30:0] map);
    for (int i = 0; i < RECORD_LANES; i++) begin
      if (map[i]) begin
        return i + 1;
      end
    end
    return 0;
  endfunction

  // Compares every block header of a class written so far with the packing model
  task automatic check_block_headers(input int cls);
    int blocks;
    blocks = (pack_lanes[cls] + RECORD_LANES - 1) / RECORD_LANES;
    for (int n = 0; n < blocks; n++) begin
      logic [HBM_ADDR_W-1:0] addr;
      logic [63:0]           want;
      logic [63:0]           seen;
      logic [30:0]           previous;
      addr = cfg.hbm_base + HBM_ADDR_W'(n) * HBM_ADDR_W'(BLOCK_BYTES);
      previous = (n == 0) ? '0 : start_map(cls, n - 1);
      want = block_header(cls, n, first_lane(start_map(cls, n)), previous);
      seen = u_hbm.peek(addr)[63:0];
      if (seen != want) begin
        fail($sformatf({"class %0d block %0d header %h, packing model gives %h",
                        " (first %0d, previous map %h)"},
                       cls, n, seen, want, first_lane(start_map(cls, n)), previous));
      end
    end
    $display("class %0d: %0d block headers match the packing model", cls, blocks);
  endtask

  // Length a flagged frame must have: its own, unless its header lies in a bad block and
  // fails there, in which case the record starts delimit it
  function automatic int flagged_len(input int id);
    int start;
    int block;
    int lane;
    start = frames[id].rec_start;
    if (start < 0) begin
      return -1;
    end
    if (cut_len.exists(id)) begin
      return cut_len[id];
    end
    block = start / RECORD_LANES;
    lane = start % RECORD_LANES + 1;
    if (!bad_block.exists(block)) begin
      return frames[id].len;
    end
    if (bad_lane.exists(block * LANES + lane)) begin
      logic [63:0] header;
      header = bad_lane[block * LANES + lane];
      if (record_header_ok(header, frames[id].cls) && int'(header[13:0]) == frames[id].len) begin
        return frames[id].len;
      end
    end
    return (round8(frames[id].len) > MAX_FRAME_BYTES) ? MAX_FRAME_BYTES : round8(frames[id].len);
  endfunction

  function automatic bit touches_bad_block(input int id);
    int start;
    int last;
    start = frames[id].rec_start;
    last = start + record_lanes(frames[id].len) - 1;
    for (int b = start / RECORD_LANES; b <= last / RECORD_LANES; b++) begin
      if (bad_block.exists(b)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int refill_limit(input int cls);
    return (int'(cfg.refill_cells[cls]) > GUARANTEE_CELLS) ? int'(cfg.refill_cells[cls]) : GUARANTEE_CELLS;
  endfunction

  // BLOCK AND RECORD HEADERS
  function automatic bit block_header_ok(input logic [63:0] header);
    logic [16:0] check;
    check = header[16:0] ^ header[33:17] ^ {4'b0, header[46:34]} ^ 17'h15A5A;
    return header[63:47] == check;
  endfunction

  // CONFIGURATION
  // Spill thresholds lie above the refill floor of 152 cells, as the guarantee requires
  task automatic default_config();
    gtm_spill_cfg_t value;
    value = '0;
    value.enable = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      value.spill_cells[c] = CELL_CNT_W'(GUARANTEE_CELLS + 48);
      value.refill_cells[c] = CELL_CNT_W'(GUARANTEE_CELLS);
      entry_mode[c] = 0;
    end
    value.reserve_cells = CELL_CNT_W'(300);
    value.flush_cycles = FLUSH_W'(256);
    value.hbm_base = HBM_ADDR_W'(40'h00_4000_0000);
    value.seg_count = SEG_CNT_W'(64);
    cfg <= value;
  endtask

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Frames from the test go out through the adm_s2l model below
  task automatic push_frame(input int cls, input int len, input bit err = 1'b0);
    tx_q.push_back('{cls: cls, len: len, err: err});
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int frames_open();
    int n;
    n = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      n += class_q[c].size();
    end
    return n;
  endfunction

  function automatic bit pool_w1_open();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (u_pool.w1_is_open[c]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // With losses allowed, a spilled frame still outstanding once every class has left spill
  // mode (all charge returned) and pool B is idle was dropped.
  function automatic bit ring_quiet();
    if (tx_q.size() != 0 || adm_busy || spill_mode != '0) begin
      return 1'b0;
    end
    if (frames_open() == 0) begin
      return 1'b1;
    end
    if (!allow_loss || u_pool.pending.size() != 0 || pool_w1_open() || pb_valid) begin
      return 1'b0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      foreach (class_q[c][i]) begin
        if (!frames[class_q[c][i]].spilled) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Waits until every frame is final and every class has left spill mode
  task automatic wait_quiet(input int limit);
    int waited;
    waited = 0;
    while (!ring_quiet()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        string text;
        text = $sformatf("not quiet after %0d cycles: %0d frames to send, %0d undelivered, spill mode %b",
                         limit, tx_q.size(), frames_open(), spill_mode);
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (class_q[c].size() > 0) begin
            text = {text, $sformatf(", class %0d waits for frame %0d", c, class_q[c][0])};
          end
        end
        fail(text);
      end
    end
  endtask

  // Undelivered frames are lost only where the test allows it
  task automatic settle_losses();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      while (class_q[c].size() > 0) begin
        int id;
        id = class_q[c].pop_front();
        if (!allow_loss || !frames[id].spilled) begin
          fail($sformatf("frame %0d of class %0d never delivered", id, c));
        end
        frames[id].state = F_LOST;
        lost_frames++;
      end
    end
  endtask

  task automatic final_checks();
    longint lost_charge[NUM_CLASSES];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      lost_charge[c] = cut_charge[c];
    end
    foreach (frames[id]) begin
      if (frames[id].state == F_LOST) begin
        lost_charge[frames[id].cls] += charge_of(frames[id].len);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (sent_charge[c] != ret_charge[c]) begin
        fail($sformatf("class %0d: charge sent %0d, returned %0d", c, sent_charge[c], ret_charge[c]));
      end
      if (drop_charge[c] != lost_charge[c]) begin
        fail($sformatf("class %0d: charge returned as dropped %0d, lost frames' charge %0d",
                       c, drop_charge[c], lost_charge[c]));
      end
    end
    begin
      longint drops;
      drops = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        drops += drop_charge[c];
      end
      if (drops != ev_lost_bytes + ev_seg_drop_charge) begin
        fail($sformatf("drop returns of %0d bytes against %0d bytes in lost events and %0d in seg_drop events",
                       drops, ev_lost_bytes, ev_seg_drop_charge));
      end
    end
    if (ev_hbm_err != flagged_frames) begin
      fail($sformatf("%0d hbm_err events for %0d flagged frames", ev_hbm_err, flagged_frames));
    end
    if (lost_frames > 0 && ev_lost + ev_seg_drop == 0) begin
      fail($sformatf("%0d frames lost and no lost or seg_drop event", lost_frames));
    end
    // every skipped run starts at a record header, so it loses at least one frame
    if (ev_lost + ev_seg_drop > lost_frames) begin
      fail($sformatf("%0d lost and %0d seg_drop events for %0d lost frames", ev_lost, ev_seg_drop,
                     lost_frames));
    end
    if (lost_frames == 0 && ev_lost + ev_seg_drop != 0) begin
      fail($sformatf("no frame lost but %0d lost and %0d seg_drop events", ev_lost, ev_seg_drop));
    end
    if (u_hbm.full_write_bursts != u_hbm.write_bursts) begin
      fail($sformatf("%0d of %0d write bursts without all strobes",
                     u_hbm.write_bursts - u_hbm.full_write_bursts, u_hbm.write_bursts));
    end
  endtask

  task automatic report_counts();
    $display("frames %0d, writer 1 frames %0d (%0d bytes), flagged %0d, lost %0d, events: refilled %0d hbm_err %0d lost %0d seg_drop %0d wr_err %0d rd_err %0d",
             next_id - 1, w1_frames, w1_bytes, flagged_frames, lost_frames, ev_refilled, ev_hbm_err, ev_lost,
             ev_seg_drop, ev_wr_err, ev_rd_err);
    $display("HBM: %0d write bursts (%0d rewrites), %0d read bursts, %0d reads outstanding at most, %0d bytes written, o_pb_resv %0d at most",
             u_hbm.write_bursts, rewrites, u_hbm.read_bursts, u_hbm.max_outstanding_reads, u_hbm.bytes_written,
             max_pb_resv);
  endtask

  // Every class that has written a ring block keeps its newest segment, and nothing else is held
  task automatic quiet_checks();
    int expect_segments;
    expect_segments = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      expect_segments += wrote_class[c] ? 1 : 0;
    end
    if (int'(seg_used) != expect_segments) begin
      fail($sformatf("o_seg_used %0d when quiet, %0d classes hold their newest segment", seg_used,
                     expect_segments));
    end

    // Fresh segments go first, and one more is held ready while the area has one
    if (seg_written.size() > 0) begin
      int expect_high;
      expect_high = seg_written.size() + 1;
      if (expect_high > int'(cfg.seg_count)) expect_high = int'(cfg.seg_count);
      if (int'(seg_high) != expect_high) begin
        fail($sformatf("o_seg_high %0d when quiet, %0d segments written and %0d in the area", seg_high,
                       seg_written.size(), cfg.seg_count));
      end
    end
    if (pb_resv != '0) begin
      fail($sformatf("o_pb_resv %0d when quiet", pb_resv));
    end
  endtask

  task automatic finish_test(input int quiet_limit = 200_000);
    wait_quiet(quiet_limit);
    wait_cycles(500);
    settle_losses();
    wait_cycles(16);
    final_checks();
    quiet_checks();
    report_counts();
    pass();
  endtask

  // ADM_S2L SPILL SIDE
  // Frames start only with o_room. The spill bit rises a cycle before the SOF
  // beat, and the exit test runs every cycle alongside the SOF steering.

  function automatic bit want_entry(input int cls);
    case (entry_mode[cls])
      1: return 1'b1;
      2: return (int'(pb_class_cells[cls]) >= int'(cfg.spill_cells[cls])) ||
                (int'(pb_avail) < int'(cfg.reserve_cells)) || (int'(pb_avail) < MAX_FRAME_CELLS);
      default: return 1'b0;
    endcase
  endfunction

  // Egress pauses of the pool model are the unit's local TX pauses
  always @(posedge clk) begin
    tx_paused <= u_pool.egress_paused;
  end

  always @(posedge clk) begin
    gtm_beat_t beat;
    bit        drive;
    bit        sof_spill_class[NUM_CLASSES];
    logic [NUM_CLASSES-1:0] mode_nxt;

    cycle++;
    mode_nxt = spill_mode;
    drive = 1'b0;
    beat = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      sof_spill_class[c] = 1'b0;
    end

    if (!rst_n) begin
      adm_busy = 1'b0;
      sof_wait = 1'b0;
      tx_q.delete();
      mode_nxt = '0;
      ep_m = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        sent_charge[c] = 0;
        ret_charge[c] = 0;
        drop_charge[c] = 0;
        ring_open[c] = 1'b0;
      end
    end else begin
      // charge returned by the spill unit
      if (ret.valid) begin
        ret_charge[ret.cls] += longint'(ret.charge);
        if (ret.drop) begin
          drop_charge[ret.cls] += longint'(ret.charge);
        end
        if (ret_charge[ret.cls] > sent_charge[ret.cls]) begin
          fail($sformatf("class %0d: returned charge %0d passes sent charge %0d", ret.cls,
                         ret_charge[ret.cls], sent_charge[ret.cls]));
        end
      end

      // start of a frame
      if (!adm_busy && tx_q.size() > 0 && cycle >= next_sof_cycle) begin
        int c;
        c = tx_q[0].cls;
        if (sof_wait) begin
          adm_busy = 1'b1;
          sof_wait = 1'b0;
        end else if (handover_en && spill_mode[c] && !want_entry(c) && caught_q[c]
                     && (pb_epoch_q[c] == ep_m[c]) && (int'(pb_avail) >= MAX_FRAME_CELLS + 1)) begin
          // hand-over: this frame and the later ones go to pool B in the new epoch
          mode_nxt[c] = 1'b0;
          ep_m[c] = !ep_m[c];
          handovers[c]++;
          adm_busy = 1'b1;
          if (verbose) $display("cycle %0d: class %0d handed over, epoch %0d", cycle, c, ep_m[c]);
        end else if (spill_mode[c] || want_entry(c)) begin
          if (!room) begin
            room_stalls++;
          end else if (!spill_mode[c]) begin
            mode_nxt[c] = 1'b1;
            entries[c]++;
            if (pb_epoch_q[c] != ep_m[c]) begin
              entries_before_join[c]++;
            end
            if (verbose) begin
              $display("cycle %0d: class %0d enters spill mode, %0d cells, %0d available", cycle, c,
                       pb_class_cells[c], pb_avail);
            end
            sof_wait = 1'b1;
            sof_spill_class[c] = 1'b1;
          end else begin
            adm_busy = 1'b1;
          end
        end else begin
          adm_busy = 1'b1;
        end
        if (adm_busy) begin
          tx_t next_frame;
          next_frame = tx_q.pop_front();
          cur_id = next_id++;
          cur_spill = mode_nxt[c];
          cur_epoch = ep_m[c];
          cur_beat = 0;
          cur_beats = cells_of(next_frame.len);
          frames[cur_id] = '{cls: next_frame.cls, len: next_frame.len, err: next_frame.err, spilled: cur_spill,
                             flagged: 1'b0, state: F_SENT, rec_start: -1};
          if (!next_frame.err) begin
            class_q[next_frame.cls].push_back(cur_id);
          end else begin
            frames[cur_id].state = F_DISCARDED;
          end
          if (cur_spill) begin
            ring_open[c] = 1'b1;
            sof_spill_class[c] = 1'b1;
            if (pb_epoch_q[c] != ep_m[c]) begin
              spilled_before_join[c]++;
            end
          end
          if (rate_gbps > 0) begin
            pace_x1000 += longint'((next_frame.len + WIRE_OVERHEAD_BYTES) * WIRE_CYCLES_X1000 / rate_gbps);
            next_sof_cycle = cycle + pace_x1000 / 1000;
            pace_x1000 = pace_x1000 % 1000;
          end
        end
      end

      // beats of the frame in progress
      if (adm_busy && !(cur_beat > 0 && (($urandom % 100) < gap_percent))) begin
        ref_t f;
        int   last_bytes;
        f = frames[cur_id];
        beat.sof = (cur_beat == 0);
        beat.eof = (cur_beat == cur_beats - 1);
        beat.cls = CLASS_W'(f.cls);
        last_bytes = f.len - (cur_beats - 1) * BEAT_BYTES;
        beat.nbytes = beat.eof ? NBYTES_W'(last_bytes - 1) : NBYTES_W'(BEAT_BYTES - 1);
        beat.err = beat.eof && f.err;
        beat.epoch = cur_epoch;
        beat.data = beat_data(cur_id, f.len, cur_beat);
        if (beat.eof && null_fill >= 0) begin
          for (int k = last_bytes; k < BEAT_BYTES; k++) begin
            beat.data[k*8+:8] = 8'(null_fill);
          end
        end
        drive = 1'b1;
        cur_beat++;
        if (beat.eof) begin
          adm_busy = 1'b0;
          if (cur_spill) begin
            ring_open[f.cls] = 1'b0;
            if (!f.err) begin
              sent_charge[f.cls] += charge_of(f.len);
              if (track_packing) begin
                frames[cur_id].rec_start = pack_lanes[f.cls];
                pack_lanes[f.cls] += record_lanes(f.len);
                pack_ids[f.cls].push_back(cur_id);
              end
            end
          end
        end
      end

      // exit test in the SOF stage
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bit sof_waiting;
        sof_waiting = sof_wait && tx_q.size() > 0 && tx_q[0].cls == c;
        if (spill_mode[c] && !ring_open[c] && !sof_spill_class[c] && !sof_waiting
            && sent_charge[c] == ret_charge[c]) begin
          mode_nxt[c] = 1'b0;
          exits[c]++;
          if (verbose) begin
            $display("cycle %0d: class %0d leaves spill mode", cycle, c);
          end
        end
      end
    end

    spill_mode <= mode_nxt;
    adm_epoch <= ep_m;
    caught_q <= caught_up;
    pb_epoch_q <= pb_epoch;
    in_valid <= drive && cur_spill;
    in_beat <= beat;
    w0_valid <= drive && !cur_spill;
    w0_beat <= beat;
  end

  // CHECKS ON WRITER 1 APPENDS AND CHARGE RETURNS
  task automatic check_appended(input int index);
    int c;
    int got;
    int expect_id;
    bit from_w1;
    bit flag;
    int len;
    c = u_pool.appended[index].cls;
    got = u_pool.appended[index].id;
    from_w1 = u_pool.appended[index].writer1;
    flag = u_pool.appended[index].err;
    len = u_pool.appended[index].len;
    if (class_q[c].size() == 0) begin
      fail($sformatf("class %0d frame (first word %0d) appended with nothing outstanding", c, got));
    end
    expect_id = class_q[c][0];

    // a later frame of the class means the ones before it were lost
    if (got != expect_id && from_w1 && !flag) begin
      int pos;
      pos = -1;
      for (int i = 1; i < class_q[c].size(); i++) begin
        if (class_q[c][i] == got) begin
          pos = i;
        end
      end
      if (pos < 0 || !allow_loss) begin
        fail($sformatf("class %0d: frame %0d appended, frame %0d expected", c, got, expect_id));
      end
      for (int i = 0; i < pos; i++) begin
        int lost;
        lost = class_q[c].pop_front();
        if (!frames[lost].spilled) begin
          fail($sformatf("class %0d: pool frame %0d overtaken by frame %0d", c, lost, got));
        end
        frames[lost].state = F_LOST;
        lost_frames++;
      end
      expect_id = got;
    end

    if (frames[expect_id].spilled != from_w1) begin
      fail($sformatf("class %0d: frame %0d appended by writer %0d", c, expect_id, from_w1 ? 1 : 0));
    end
    if (flag && frames[expect_id].rec_start >= 0) begin
      if (len != flagged_len(expect_id)) begin
        fail($sformatf("class %0d: flagged frame %0d appended with %0d bytes, sent with %0d, %0d expected", c,
                       expect_id, len, frames[expect_id].len, flagged_len(expect_id)));
      end
      if (!touches_bad_block(expect_id)) begin
        fail($sformatf("class %0d: frame %0d flagged without a byte in a bad block", c, expect_id));
      end
    end else if (flag) begin
      // without the packing model either length is allowed
      if (len != frames[expect_id].len && len != round8(frames[expect_id].len)
          && !(round8(frames[expect_id].len) > MAX_FRAME_BYTES && len == MAX_FRAME_BYTES)) begin
        fail($sformatf("class %0d: flagged frame %0d appended with %0d bytes, sent with %0d", c, expect_id,
                       len, frames[expect_id].len));
      end
    end else if (len != frames[expect_id].len) begin
      fail($sformatf("class %0d: frame %0d appended with %0d bytes, sent with %0d", c, expect_id, len,
                     frames[expect_id].len));
    end
    if (!flag && from_w1 && frames[expect_id].rec_start >= 0 && touches_bad_block(expect_id)) begin
      fail($sformatf("class %0d: frame %0d with a byte in a bad block delivered without the error flag", c,
                     expect_id));
    end
    if (flag) begin
      if (!allow_flag) begin
        fail($sformatf("class %0d: frame %0d delivered with the error flag", c, expect_id));
      end
      frames[expect_id].flagged = 1'b1;
      flagged_frames++;
    end else if (from_w1) begin
      for (int b = 0; b < cells_of(len); b++) begin
        logic [DATA_W-1:0] want;
        logic [DATA_W-1:0] mask;
        int                valid_bytes;
        want = beat_data(expect_id, len, b);
        valid_bytes = (b == cells_of(len) - 1) ? len - b * BEAT_BYTES : BEAT_BYTES;
        mask = '0;
        for (int k = 0; k < valid_bytes; k++) begin
          mask[k*8+:8] = 8'hFF;
        end
        if (((u_pool.appended[index].beats[b] ^ want) & mask) != '0) begin
          fail($sformatf("class %0d: frame %0d beat %0d data differs", c, expect_id, b));
        end
      end
    end
    void'(class_q[c].pop_front());
    frames[expect_id].state = F_APPENDED;
    if (from_w1) begin
      w1_frames++;
      w1_bytes += longint'(len);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      run_cycles++;
      if (clk_en) begin
        clk_en_cycles++;
      end
      while (app_seen < u_pool.appended.size()) begin
        check_appended(app_seen);
        app_seen++;
      end

      // o_ret one cycle after each append, appends ahead of drops
      if (append_prev.valid) begin
        if (!ret.valid || ret.drop || ret.cls != append_prev.cls ||
            ret.charge != BYTE_CNT_W'(charge_of(int'(append_prev.bytes)))) begin
          fail($sformatf("no return of %0d for the class %0d append of the last cycle",
                         charge_of(int'(append_prev.bytes)), append_prev.cls));
        end
      end else if (ret.valid && !ret.drop) begin
        fail($sformatf("return of %0d for class %0d without an append", ret.charge, ret.cls));
      end
      if (ret.valid && ret.drop && !allow_loss) begin
        fail($sformatf("drop return of %0d for class %0d", ret.charge, ret.cls));
      end
      append_prev <= pb_append;

      if (evt.refilled.valid) ev_refilled++;
      if (evt.hbm_err.valid) ev_hbm_err++;
      if (evt.lost.valid) begin
        ev_lost++;
        ev_lost_bytes += longint'(evt.lost.bytes);
      end
      if (evt.seg_drop.valid) begin
        ev_seg_drop++;
        ev_seg_drop_charge += longint'(charge_of(int'(evt.seg_drop.bytes)));
      end
      if (evt.wr_err) ev_wr_err++;
      if (evt.rd_err) ev_rd_err++;

      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (spill_mode[c]) begin
          spill_cycles[c]++;
        end
        if (int'(pb_class_cells[c]) > max_class_cells[c]) begin
          max_class_cells[c] = int'(pb_class_cells[c]);
        end
      end

      if ((spill_mode != '0 || in_valid) && !clk_en) begin
        fail("o_clk_en low while a class spills or a beat arrives");
      end
      if ($isunknown(pb_resv) || int'(pb_resv) > POOL_CELLS) begin
        fail($sformatf("o_pb_resv %0d is unknown or above the pool, a negative count", pb_resv));
      end
      if (int'(pb_resv) > max_pb_resv) begin
        max_pb_resv = int'(pb_resv);
      end
      if (int'(seg_used) > int'(cfg.seg_count)) begin
        fail($sformatf("o_seg_used %0d above seg_count %0d", seg_used, cfg.seg_count));
      end
      if (u_pool.errors != 0) begin
        fail(u_pool.first_error);
      end
    end else begin
      append_prev <= '0;
      if (!clk_en) begin
        fail("o_clk_en low in reset");
      end
      // the synchronous reset takes effect at the first edge
      if (reset_edges > 0 && (room !== 1'b0 || ret !== '0 || pb_valid || awvalid || wvalid || arvalid
                              || bready || rready)) begin
        fail($sformatf({"outputs not at reset values in reset: room %b ret %h pb_valid %b awvalid %b",
                        " wvalid %b arvalid %b bready %b rready %b"},
                       room, ret, pb_valid, awvalid, wvalid, arvalid, bready, rready));
      end
    end
    reset_edges = rst_n ? 0 : reset_edges + 1;
    if (cycle > longint'(max_cycles)) begin
      fail($sformatf("watchdog after %0d cycles", max_cycles));
    end
  end

  // HBM MONITOR
  function automatic bit in_window(input logic [HBM_ADDR_W-1:0] addr);
    logic [HBM_ADDR_W-1:0] top;
    top = cfg.hbm_base + HBM_ADDR_W'(cfg.seg_count) * HBM_ADDR_W'(SEG_BYTES);
    return addr >= cfg.hbm_base && addr < top && addr[7:0] == 8'h00;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tags_out = '0;
      tags_busy = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wrote_class[c] = 1'b0;
      end
      for (int t = 0; t < HBM_TAGS; t++) begin
        r_beats[t] = 0;
        r_error[t] = 1'b0;
      end
      aw_q.delete();
      w_first_q.delete();
      w_beat = 0;
      seg_written.delete();
    end else begin
      if (awvalid && awready) begin
        if (!in_window(awaddr)) begin
          fail($sformatf("write address %h outside the ring window or not block aligned", awaddr));
        end
        if (awid != '0) begin
          fail($sformatf("AWID %0d", awid));
        end
        aw_q.push_back(awaddr);
        seg_written[int'((awaddr - cfg.hbm_base) >> 16)] = 1'b1;
      end
      if (wvalid && wready) begin
        if (w_beat == 0) begin
          w_first_q.push_back(wdata);
        end
        w_beat = wlast ? 0 : w_beat + 1;
      end
      while (aw_q.size() > 0 && w_first_q.size() > 0) begin
        logic [HBM_ADDR_W-1:0] addr;
        logic [63:0]           hdr;
        int                    seg;
        logic [DATA_W-1:0] first;
        addr = aw_q.pop_front();
        first = w_first_q.pop_front();
        hdr = first[63:0];
        seg = int'((addr - cfg.hbm_base) >> 16);
        write_bursts++;
        if (verbose) begin
          $display("cycle %0d: class %0d writes block %0d at %h, first lane %0d", cycle, hdr[2:0],
                   (addr - cfg.hbm_base) >> 8, addr, hdr[15:11]);
        end
        if (writes_at.exists(addr)) begin
          writes_at[addr]++;
          rewrites++;
        end else begin
          writes_at[addr] = 1;
        end
        if (!block_header_ok(hdr)) begin
          fail($sformatf("block header %h at %h fails its check", hdr, addr));
        end
        if (hdr[10:3] != addr[15:8]) begin
          fail($sformatf("block header sequence %0d at block %0d of its segment", hdr[10:3], addr[15:8]));
        end
        if (hdr[15:11] > 5'd31) begin
          fail("block header first-record lane above 31");
        end
        seg_of_class[int'(hdr[2:0])][seg] = 1;
        wrote_class[int'(hdr[2:0])] = 1'b1;
      end

      if (arvalid && arready) begin
        if (!in_window(araddr)) begin
          fail($sformatf("read address %h outside the ring window or not block aligned", araddr));
        end
        if (tags_out[arid]) begin
          fail($sformatf("ARID %0d reused while outstanding", arid));
        end
        tags_out[arid] = 1'b1;
        tag_addr[arid] = araddr;
        tags_busy++;
        ar_count++;
        last_ar_cycle = cycle;
      end
      if (rvalid && rready) begin
        if (r_beats[rid] < 4) begin
          r_data[rid][r_beats[rid]] = rdata;
        end
        r_beats[rid]++;
        if (rresp != 2'b00) begin
          r_error[rid] = 1'b1;
        end
        if (rlast) begin
          if (r_error[rid]) begin
            int block;
            block = int'((tag_addr[rid] - cfg.hbm_base) >> 8);
            bad_block[block] = 1'b1;
            for (int l = 0; l < LANES; l++) begin
              bad_lane[block * LANES + l] = r_data[rid][l / 8][(l % 8)*64+:64];
            end
          end
          r_beats[rid] = 0;
          r_error[rid] = 1'b0;
        end
      end
      if (rvalid && rready && rlast) begin
        if (!tags_out[rid]) begin
          fail($sformatf("read data for tag %0d that is not outstanding", rid));
        end
        tags_out[rid] = 1'b0;
        tags_busy--;
      end
    end
  end


  // HBM SLAVE SELF-CHECK MASTER
  logic                  c_awvalid = 1'b0;
  logic                  c_awready;
  logic [HBM_ID_W-1:0]   c_awid = '0;
  logic [HBM_ADDR_W-1:0] c_awaddr = '0;
  logic                  c_wvalid = 1'b0;
  logic                  c_wready;
  logic [DATA_W-1:0]     c_wdata = '0;
  logic [KEEP_W-1:0]     c_wstrb = '0;
  logic                  c_wlast = 1'b0;
  logic                  c_bvalid;
  logic [HBM_ID_W-1:0]   c_bid;
  logic [1:0]            c_bresp;
  logic                  c_arvalid = 1'b0;
  logic                  c_arready;
  logic [HBM_ID_W-1:0]   c_arid = '0;
  logic [HBM_ADDR_W-1:0] c_araddr = '0;
  logic                  c_rvalid;
  logic [HBM_ID_W-1:0]   c_rid;
  logic [DATA_W-1:0]     c_rdata;
  logic [1:0]            c_rresp;
  logic                  c_rlast;

  gtm_hbm_slave #(
    .ADDR_W (HBM_ADDR_W),
    .DATA_W (DATA_W),
    .ID_W   (HBM_ID_W)
  ) u_hbm_check (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_awvalid (c_awvalid),
    .o_awready (c_awready),
    .i_awid    (c_awid),
    .i_awaddr  (c_awaddr),
    .i_awlen   (8'd3),
    .i_awsize  (3'd6),
    .i_awburst (2'b01),
    .i_wvalid  (c_wvalid),
    .o_wready  (c_wready),
    .i_wdata   (c_wdata),
    .i_wstrb   (c_wstrb),
    .i_wlast   (c_wlast),
    .o_bvalid  (c_bvalid),
    .i_bready  (1'b1),
    .o_bid     (c_bid),
    .o_bresp   (c_bresp),
    .i_arvalid (c_arvalid),
    .o_arready (c_arready),
    .i_arid    (c_arid),
    .i_araddr  (c_araddr),
    .i_arlen   (8'd3),
    .i_arsize  (3'd6),
    .i_arburst (2'b01),
    .o_rvalid  (c_rvalid),
    .i_rready  (1'b1),
    .o_rid     (c_rid),
    .o_rdata   (c_rdata),
    .o_rresp   (c_rresp),
    .o_rlast   (c_rlast)
  );

  logic [1:0]        c_bresps[$];
  longint            c_issued[int];
  int                c_done_ids[$];
  longint            c_done_first[$];
  logic [1:0]        c_done_resp[$];
  logic [DATA_W-1:0] c_done_data[$];  // four beats a burst
  logic [DATA_W-1:0] c_beats[4];
  int                c_rbeat = 0;
  longint            c_first_cycle = 0;
  logic [1:0]        c_worst_resp = 2'b00;
  int                c_aw_stalls = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (c_bvalid) begin
        c_bresps.push_back(c_bresp);
      end
      if (c_awvalid && !c_awready) begin
        c_aw_stalls++;
      end
      if (c_rvalid) begin
        if (c_rbeat == 0) begin
          c_first_cycle = cycle;
          c_worst_resp = 2'b00;
        end
        if (c_rresp != 2'b00) begin
          c_worst_resp = c_rresp;
        end
        c_beats[c_rbeat] = c_rdata;
        c_rbeat++;
        if (c_rlast) begin
          if (c_rbeat != 4) begin
            fail($sformatf("BFM returned %0d beats for one burst", c_rbeat));
          end
          c_done_ids.push_back(int'(c_rid));
          c_done_first.push_back(c_first_cycle);
          c_done_resp.push_back(c_worst_resp);
          for (int b = 0; b < 4; b++) begin
            c_done_data.push_back(c_beats[b]);
          end
          c_rbeat = 0;
        end
      end
    end
  end

  function automatic logic [DATA_W-1:0] check_pattern(input int seed, input int beat);
    logic [DATA_W-1:0] data;
    for (int w = 0; w < DATA_W / 32; w++) begin
      data[w*32+:32] = 32'(seed) * 32'h0101_0F0F + 32'(beat * 97 + w);
    end
    return data;
  endfunction

  task automatic c_write(input logic [HBM_ADDR_W-1:0] addr, input int seed, input logic [KEEP_W-1:0] strb);
    c_awvalid <= 1'b1;
    c_awaddr <= addr;
    do @(posedge clk); while (!c_awready);
    c_awvalid <= 1'b0;
    for (int b = 0; b < 4; b++) begin
      c_wvalid <= 1'b1;
      c_wdata <= check_pattern(seed, b);
      c_wstrb <= strb;
      c_wlast <= (b == 3);
      do @(posedge clk); while (!c_wready);
    end
    c_wvalid <= 1'b0;
    c_wlast <= 1'b0;
  endtask

  task automatic c_read(input int id, input logic [HBM_ADDR_W-1:0] addr);
    c_arvalid <= 1'b1;
    c_arid <= HBM_ID_W'(id);
    c_araddr <= addr;
    do @(posedge clk); while (!c_arready);
    c_issued[id] = cycle;
  endtask

  // ARVALID stays high between back-to-back reads and drops here
  task automatic c_read_end();
    c_arvalid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic c_wait_reads(input int count);
    int waited;
    waited = 0;
    while (c_done_ids.size() < count) begin
      @(posedge clk);
      waited++;
      if (waited > 20_000) begin
        fail($sformatf({"BFM returned %0d of %0d reads",
                        " (%0d queued, burst active %0b at beat %0d, %0d outstanding)"},
                       c_done_ids.size(), count, u_hbm_check.rd_q.size(), u_hbm_check.r_active,
                       u_hbm_check.r_beat, u_hbm_check.outstanding_reads));
      end
    end
  endtask

  function automatic logic [HBM_ADDR_W-1:0] c_addr(input int block);
    return HBM_ADDR_W'(40'h01_0000_0000) + HBM_ADDR_W'(block * BLOCK_BYTES);
  endfunction

  task automatic bfm_check();
    int     order_changed;
    int     reads;
    longint lat_min;
    longint lat_max;
    logic [KEEP_W-1:0] half;

    // writes, responses in order, memory contents
    u_hbm_check.set_latency(10, 30);
    for (int b = 0; b < 4; b++) begin
      c_write(c_addr(b), b + 1, '1);
    end
    wait_cycles(200);
    if (c_bresps.size() != 4) begin
      fail($sformatf("BFM gave %0d write responses for 4 bursts", c_bresps.size()));
    end
    foreach (c_bresps[i]) begin
      if (c_bresps[i] != 2'b00) begin
        fail("BFM write response not OKAY");
      end
    end
    for (int b = 0; b < 4; b++) begin
      for (int beat = 0; beat < 4; beat++) begin
        if (u_hbm_check.peek(c_addr(b) + HBM_ADDR_W'(beat * 64)) != check_pattern(b + 1, beat)) begin
          fail($sformatf("BFM memory differs at block %0d beat %0d", b, beat));
        end
      end
    end

    // a failed write leaves memory unchanged, a partial write is not full
    u_hbm_check.inject_write_error(1);
    c_write(c_addr(0), 99, '1);
    half = {(KEEP_W / 2){2'b01}};
    c_write(c_addr(4), 5, half);
    wait_cycles(200);
    if (c_bresps.size() != 6 || c_bresps[4] != 2'b10 || c_bresps[5] != 2'b00) begin
      fail("BFM write error injection gave the wrong responses");
    end
    if (u_hbm_check.peek(c_addr(0)) != check_pattern(1, 0)) begin
      fail("BFM failed write changed memory");
    end
    if (u_hbm_check.write_bursts != 6 || u_hbm_check.full_write_bursts != 5 ||
        u_hbm_check.bytes_written != longint'(5 * 256 + 128)) begin
      fail($sformatf("BFM write counters %0d bursts, %0d full, %0d bytes", u_hbm_check.write_bursts,
                     u_hbm_check.full_write_bursts, u_hbm_check.bytes_written));
    end

    // reads with distinct IDs: latency window and reordering
    u_hbm_check.set_latency(40, 200);
    for (int id = 0; id < 16; id++) begin
      c_read(id, c_addr(1 + id % 3));
    end
    c_read_end();
    c_wait_reads(16);
    order_changed = 0;
    lat_min = 1_000_000;
    lat_max = 0;
    for (int i = 0; i < 16; i++) begin
      int     id;
      longint latency;
      id = c_done_ids[i];
      latency = c_done_first[i] - c_issued[id];
      lat_min = (latency < lat_min) ? latency : lat_min;
      lat_max = (latency > lat_max) ? latency : lat_max;
      if (id != i) begin
        order_changed++;
      end
      for (int beat = 0; beat < 4; beat++) begin
        if (c_done_data[i * 4 + beat] != check_pattern(2 + id % 3, beat)) begin
          fail($sformatf("BFM read data of ID %0d beat %0d differs", id, beat));
        end
      end
    end
    $display("BFM reads: latency %0d to %0d cycles, %0d of 16 returned out of issue order", lat_min, lat_max,
             order_changed);
    if (lat_min < 40 || lat_max > 200 + 16 * 4 + 4) begin
      fail("BFM read latency outside 40 to 200 cycles plus queueing");
    end
    if (order_changed == 0) begin
      fail("BFM returned 16 reads with random latency in issue order");
    end

    // one ID returns in order
    c_done_ids.delete();
    c_done_first.delete();
    c_done_resp.delete();
    c_done_data.delete();
    for (int i = 0; i < 6; i++) begin
      c_read(7, c_addr(1 + i % 3));
    end
    c_read_end();
    c_wait_reads(6);
    for (int i = 0; i < 6; i++) begin
      if (c_done_data[i * 4] != check_pattern(2 + i % 3, 0)) begin
        fail("BFM reads of one ID returned out of order");
      end
    end

    // read errors, intact and corrupted
    c_done_ids.delete();
    c_done_resp.delete();
    c_done_data.delete();
    c_done_first.delete();
    u_hbm_check.inject_read_error(1, 2'b10, 1'b0);
    c_read(20, c_addr(2));
    c_read_end();
    c_wait_reads(1);
    u_hbm_check.inject_read_error(1, 2'b11, 1'b1);
    c_read(21, c_addr(2));
    c_read_end();
    c_wait_reads(2);
    c_read(22, c_addr(2));
    c_read_end();
    c_wait_reads(3);
    if (c_done_resp[0] != 2'b10 || c_done_data[0] != check_pattern(3, 0)) begin
      fail("BFM SLVERR read without garbage is wrong");
    end
    if (c_done_resp[1] != 2'b11 || c_done_data[4] == check_pattern(3, 0)) begin
      fail("BFM DECERR read with garbage is wrong");
    end
    if (c_done_resp[2] != 2'b00 || c_done_data[8] != check_pattern(3, 0)) begin
      fail("BFM read after the injected errors is wrong");
    end
    reads = 16 + 6 + 3;
    if (u_hbm_check.read_bursts != reads || u_hbm_check.max_outstanding_reads < 8) begin
      fail($sformatf("BFM read counters %0d bursts, %0d outstanding at most", u_hbm_check.read_bursts,
                     u_hbm_check.max_outstanding_reads));
    end

    // backpressure
    u_hbm_check.set_backpressure(50);
    for (int b = 0; b < 8; b++) begin
      c_write(c_addr(8 + b), b, '1);
    end
    if (c_aw_stalls == 0) begin
      fail("BFM never held AWREADY low at 50% backpressure");
    end
    $display("BFM: %0d write bursts, %0d full, %0d read bursts, %0d outstanding at most",
             u_hbm_check.write_bursts, u_hbm_check.full_write_bursts, u_hbm_check.read_bursts,
             u_hbm_check.max_outstanding_reads);
  endtask

  // TESTS
  `include "tb_spill_tests.svh"
  `include "tb_spill_tests_faults.svh"
  `include "tb_spill_limit_tests.svh"
  `include "tb_spill_tests_stage.svh"
  `include "tb_spill_tests_wr.svh"
  `include "tb_spill_tests_unpack.svh"
  `include "tb_spill_tests_stale.svh"
  `include "tb_spill_tests_cand.svh"

  // TEST DISPATCH
  // Every test runs in its own process, as in the top bench, so Verilator
  // writes each into its own C++ function rather than one function holding
  // every test body. A test is added with one line naming it and its call.
  bit test_started = 1'b0;
  bit test_claimed = 1'b0;

`define SPILL_TEST(NAMES, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name inside NAMES) begin \
      test_claimed = 1'b1; \
      CALL; \
      fail($sformatf("test %s returned without a verdict", test_name)); \
    end \
  end

  `SPILL_TEST({"bfm_selfcheck"},                    test_bfm_selfcheck())
  `SPILL_TEST({"smoke"},                            test_smoke())
  `SPILL_TEST({"order_mixed"},                      test_order_mixed())
  `SPILL_TEST({"full_bursts"},                      test_full_bursts())
  `SPILL_TEST({"refill_limit"},                     test_refill_limit())
  `SPILL_TEST({"refill_pool_rule"},                 test_refill_pool_rule())
  `SPILL_TEST({"guarantee_cap"},                    test_guarantee_cap())
  `SPILL_TEST({"line_rate"},                        test_line_rate(60, 9212, 700))
  `SPILL_TEST({"line_rate_small"},                  test_line_rate(65, 65, 40000))
  `SPILL_TEST({"jumbo_segment"},                    test_jumbo_segment())
  `SPILL_TEST({"flush_rewrite"},                    test_flush_rewrite())
  `SPILL_TEST({"exit_in_flight"},                   test_exit_in_flight())
  `SPILL_TEST({"drain_behind_write"},               test_drain_behind_write())
  `SPILL_TEST({"handover"},                         test_handover(60, 1500, 3000))
  `SPILL_TEST({"handover_60"},                      test_handover(60, 60, 9000))
  `SPILL_TEST({"handover_9212"},                    test_handover(9212, 9212, 300))
  `SPILL_TEST({"handover_reentry"},                 test_handover_reentry(4))
  `SPILL_TEST({"seg_exhaust"},                      test_seg_exhaust())
  `SPILL_TEST({"seg_exact_fit"},                    test_seg_exact_fit())
  `SPILL_TEST({"rd_slverr_intact"},                 test_rd_slverr_intact())
  `SPILL_TEST({"rd_slverr_garbage"},                test_rd_slverr_garbage())
  `SPILL_TEST({"wr_err_stale"},                     test_wr_err_stale())
  `SPILL_TEST({"wr_err_list_full"},                 test_wr_err_list_full())
  `SPILL_TEST({"wr_err_rewrite"},                   test_wr_err_rewrite())
  `SPILL_TEST({"skip_at_ring_end"},                 test_skip_at_ring_end())
  `SPILL_TEST({"rd_slverr_newest"},                 test_rd_slverr_newest())
  `SPILL_TEST({"rd_err_boundary"},                  test_rd_err_boundary(40, 2))
  `SPILL_TEST({"rd_err_boundary_lane1"},            test_rd_err_boundary(31, 1))
  `SPILL_TEST({"reset_mid"},                        test_reset_mid())
  `SPILL_TEST({"power_idle"},                       test_power_idle())
  `SPILL_TEST({"random_1", "random_2", "random_3"}, test_random())
  `SPILL_TEST({"refill_alone_9212"},                test_refill_alone(9212, 9212, 300, 50))
  `SPILL_TEST({"refill_alone_mix"},                 test_refill_alone(60, 9212, 700, 100))
  `SPILL_TEST({"guarantee_reserve_part"},           test_guarantee_reserve(40))
  `SPILL_TEST({"guarantee_reserve_none"},           test_guarantee_reserve(-20))
  `SPILL_TEST({"guarantee_reserve_full"},           test_guarantee_reserve(400))
  `SPILL_TEST({"seg_min_eight"},                    test_seg_min_eight())
  `SPILL_TEST({"drain_resv"},                       test_drain_resv())
  `SPILL_TEST({"null_padding"},                     test_null_padding())
  `SPILL_TEST({"seg_release_idle"},                 test_seg_release_idle())
  `SPILL_TEST({"wr_err_split_read"},                test_wr_err_split_read(1'b0))
  `SPILL_TEST({"wr_err_split_read_range"},          test_wr_err_split_read(1'b1))
  `SPILL_TEST({"first_hdr_check"},                  test_first_hdr_fail(1'b0, 1'b0))
  `SPILL_TEST({"first_hdr_class"},                  test_first_hdr_fail(1'b0, 1'b1))
  `SPILL_TEST({"first_hdr_lane31_check"},           test_first_hdr_fail(1'b1, 1'b0))
  `SPILL_TEST({"first_hdr_lane31_class"},           test_first_hdr_fail(1'b1, 1'b1))
  `SPILL_TEST({"hdr_lane31_slverr"},                test_hdr_lane31_slverr())
  `SPILL_TEST({"stale_successor"},                  test_stale_successor())
  `SPILL_TEST({"cut_at_unknown"},                   test_cut_at_unknown())
  `SPILL_TEST({"blind_max_record"},                 test_blind_max_record())
  `SPILL_TEST({"rd_err_chasing"},                   test_rd_err_chasing(1'b0))
  `SPILL_TEST({"rd_err_chasing_garbage"},           test_rd_err_chasing(1'b1))
  `SPILL_TEST({"stale_hdr_longer"},                 test_stale_hdr(7603, 2690, 1'b0, 1'b0))
  `SPILL_TEST({"stale_hdr_shorter"},                test_stale_hdr(319, 7239, 1'b1, 1'b0))
  `SPILL_TEST({"stale_hdr_burst_end"},              test_stale_hdr(7603, 1728, 1'b0, 1'b0))
  `SPILL_TEST({"stale_hdr_ring_end"},               test_stale_hdr(7603, 2690, 1'b0, 1'b1))
  `SPILL_TEST({"stale_hdr_same_lanes"},             test_stale_hdr(2693, 2690, 1'b0, 1'b0))
  `SPILL_TEST({"stale_hdr_max"},                    test_stale_hdr(4947, 9210, 1'b1, 1'b0))
  `SPILL_TEST({"stale_hdr_next_bad"},               test_stale_hdr_next_bad())
  `SPILL_TEST({"stale_hdr_cut"},                    test_stale_hdr_cut())
  `SPILL_TEST({"slverr_hdr_later_exact"},           test_slverr_hdr_exact(700))
  `SPILL_TEST({"slverr_hdr_burst_end"},             test_slverr_hdr_exact(1728))
  `SPILL_TEST({"slverr_hdr_max"},                   test_slverr_hdr_exact(9210))
  `SPILL_TEST({"cand_commit_end"},                  test_cand_read_end(2, 1'b0))
  `SPILL_TEST({"cand_boundary_end"},                test_cand_read_end(2, 1'b1))
  `SPILL_TEST({"cand_segment_end"},                 test_cand_segment_end())
  `SPILL_TEST({"cand_held_cell"},                   test_cand_held(1'b0, 1'b0))
  `SPILL_TEST({"cand_held_cell_bad"},               test_cand_held(1'b1, 1'b0))
  `SPILL_TEST({"cand_held_stale"},                  test_cand_held(1'b0, 1'b1))
  `SPILL_TEST({"cand_stale_lane31"},                test_cand_stale_lane31())
  `SPILL_TEST({"cand_max_9212_cut"},                test_cand_max(9212, 1'b1))
  `SPILL_TEST({"cand_max_9210_cut"},                test_cand_max(9210, 1'b1))
  `SPILL_TEST({"cand_max_9210_held"},               test_cand_max(9210, 1'b0))
  `SPILL_TEST({"cand_cut_unknown"},                 test_cand_cut_unknown())
  `SPILL_TEST({"cand_end_at_cand"},                 test_cand_end_at_cand(1'b0))
  `SPILL_TEST({"cand_end_at_cand_stale"},           test_cand_end_at_cand(1'b1))

`undef SPILL_TEST

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("SEED=%d", seed));
    verbose = $test$plusargs("VERBOSE");
    void'($urandom(seed));
    u_hbm.set_seed(seed * 7 + 1);
    u_pool.set_seed(32'(seed) * 32'd2654435761 + 32'd1);
    default_config();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      sent_charge[c] = 0;
      ret_charge[c] = 0;
      drop_charge[c] = 0;
      ring_open[c] = 1'b0;
      exits[c] = 0;
      entries[c] = 0;
      entries_before_join[c] = 0;
      spilled_before_join[c] = 0;
      spill_cycles[c] = 0;
      max_class_cells[c] = 0;
      pack_lanes[c] = 0;
      cut_charge[c] = 0;
      wrote_class[c] = 1'b0;
    end
    test_started = 1'b1;

    // Every dispatch process has woken by the first edge
    @(posedge clk);
    if (!test_claimed) begin
      fail($sformatf("unknown test '%s'", test_name));
    end
  end

endmodule
