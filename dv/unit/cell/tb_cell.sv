// Unit testbench of the cell pool, checked cycle by cycle against the reference model.
module tb_cell;
  import gtm_pkg::*;
  import gtm_cell_ref_pkg::*;

  localparam int NUM_POOLS = 3;  // pools A and B at full size, and a small pool B
  localparam int POOL_A = 0;
  localparam int POOL_B = 1;
  localparam int POOL_S = 2;
  localparam int SMALL_CELLS = 64;  // pool B keeps a main and a side tail per class
  localparam int SMALL_FRAME_CELLS = 6;
  localparam int HIST = 16;  // cycles of output and model history kept for the window checks

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // STIMULUS
  logic                  wr0_valid;
  gtm_beat_t             wr0_beat;
  logic                  wr1_valid;
  gtm_beat_t             wr1_beat;
  logic                  deq_valid;
  logic [CLASS_W-1:0]    deq_class;
  logic                  rd_en;
  logic [CELL_CNT_W-1:0] ext_resv;
  int                    pool;

  // POOL OUTPUTS
  logic                                   wr1_ready_p[NUM_POOLS];
  gtm_frame_evt_t                         wr1_append_p[NUM_POOLS];
  logic                                   deq_ready_p[NUM_POOLS];
  logic                                   rd_valid_p[NUM_POOLS];
  gtm_beat_t                              rd_beat_p[NUM_POOLS];
  logic [NUM_CLASSES-1:0]                 class_ready_p[NUM_POOLS];
  logic [NUM_CLASSES-1:0][LEN_W-1:0]      head_bytes_p[NUM_POOLS];
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_cells_p[NUM_POOLS];
  logic [CELL_CNT_W-1:0]                  free_cells_p[NUM_POOLS];
  logic signed [AVAIL_W-1:0]              avail_p[NUM_POOLS];

  for (genvar k = 0; k < NUM_POOLS; k++) begin : g_pool
    localparam int CELLS = (k == POOL_S) ? SMALL_CELLS : POOL_CELLS;
    localparam int WRITERS = (k == POOL_A) ? 1 : 2;
    localparam int FRAME = (k == POOL_S) ? SMALL_FRAME_CELLS : MAX_FRAME_CELLS;

    gtm_cell #(
      .NUM_CELLS   (CELLS),
      .NUM_WRITERS (WRITERS),
      .FRAME_CELLS (FRAME)
    ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wr0_valid   (wr0_valid && pool == k),
      .i_wr0_beat    (wr0_beat),
      .i_wr1_valid   (wr1_valid && pool == k),
      .o_wr1_ready   (wr1_ready_p[k]),
      .i_wr1_beat    (wr1_beat),
      .o_wr1_append  (wr1_append_p[k]),
      .i_join        ('0),
      .o_epoch       (),
      .i_deq_valid   (deq_valid && pool == k),
      .i_deq_class   (deq_class),
      .o_deq_ready   (deq_ready_p[k]),
      .i_rd_en       (rd_en && pool == k),
      .o_rd_valid    (rd_valid_p[k]),
      .o_rd_beat     (rd_beat_p[k]),
      .o_class_ready (class_ready_p[k]),
      .o_head_bytes  (head_bytes_p[k]),
      .o_class_cells (class_cells_p[k]),
      .o_main_cells  (),
      .o_free_cells  (free_cells_p[k]),
      .i_ext_resv    (ext_resv),
      .o_avail_cells (avail_p[k])
    );
  end

  logic                                   wr1_ready;
  gtm_frame_evt_t                         wr1_append;
  logic                                   deq_ready;
  logic                                   rd_valid;
  gtm_beat_t                              rd_beat;
  logic [NUM_CLASSES-1:0]                 class_ready;
  logic [NUM_CLASSES-1:0][LEN_W-1:0]      head_bytes;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_cells;
  logic [CELL_CNT_W-1:0]                  free_cells;
  logic signed [AVAIL_W-1:0]              avail;

  assign wr1_ready   = wr1_ready_p[pool];
  assign wr1_append  = wr1_append_p[pool];
  assign deq_ready   = deq_ready_p[pool];
  assign rd_valid    = rd_valid_p[pool];
  assign rd_beat     = rd_beat_p[pool];
  assign class_ready = class_ready_p[pool];
  assign head_bytes  = head_bytes_p[pool];
  assign class_cells = class_cells_p[pool];
  assign free_cells  = free_cells_p[pool];
  assign avail       = avail_p[pool];

  // TEST STATE
  cell_ref model;
  string   test_name;
  int      num_cells;
  int      frame_cells;
  int      cycle;
  int      max_cycles;
  int      next_id;

  // Writer settings and state, index 0 ingress, 1 unpacker
  bit     wr_on[2];
  int     wr_frames_left[2];
  int     wr_min_cells[2];
  int     wr_max_cells[2];
  int     wr_err_pct[2];
  int     wr_gap_pct[2];  // idle cycles between beats
  int     wr_idle_pct[2];  // idle cycles between frames
  bit [NUM_CLASSES-1:0] wr_class_mask[2];
  int     wr_fixed_class[2];  // -1: random
  int     wr_fixed_nbytes;  // -1: random
  bit     wr_busy[2];
  frame_t wr_frame[2];
  int     wr_index[2];
  int     wr_started_at[2];
  int     wr1_lock[NUM_CLASSES];  // writer-1 frames from SOF to o_wr1_append
  int     wr1_lock_waits;

  // Writer 1 with frames of several classes open at once, as the unpacker
  // writes them
  bit     wr1_mix;
  int     wr1_switch_pct;  // chance of choosing the class again at a beat boundary
  int     wr1_cur;  // class of the beat offered last, -1: none
  bit     wr1_open[NUM_CLASSES];
  frame_t wr1_frame[NUM_CLASSES];
  int     wr1_index[NUM_CLASSES];
  int     wr1_start_cycle[$];  // starts not yet visible on o_avail_cells
  int     wr1_start_cells[$];
  int     wr1_switches;  // beats of one class between beats of an open frame of another
  int     wr1_most_open;
  int     ext_resv_extra;  // reservation of other readers, on top of writer 1's

  // Reader settings and state
  bit [NUM_CLASSES-1:0] rd_class_mask;
  int     rd_en_pct;
  int     rd_cmd_pct;  // chance of offering a command in a cycle
  int     beats_seen;
  int     first_beat_cycle;
  int     last_beat_cycle;
  int     last_progress;
  int     rd_en_cycles[$];  // cycles with i_rd_en high not yet matched to a beat

  // WINDOW CHECK HISTORY
  // Model running totals after the events of each edge, and the pool outputs
  // sampled in each cycle. Reservation changes of writer 0 and i_ext_resv are
  // kept as running totals of rises and falls.
  longint hist_alloc[HIST];
  longint hist_read[HIST];
  longint hist_read_class[HIST][NUM_CLASSES];
  longint hist_scrap_fast[HIST];
  longint hist_scrap_slow[HIST];
  longint hist_added[HIST][NUM_CLASSES];
  longint hist_scrapped[HIST][NUM_CLASSES];
  longint hist_resv_up[HIST];
  longint hist_resv_down[HIST];
  int     hist_transit[HIST];
  longint resv_up;  // rises of writer 0's reservation and of i_ext_resv, summed apart
  longint resv_down;
  int     wr0_resv_last;
  int     ext_last;
  int     ext_at_edge;  // i_ext_resv as the last edge sampled it
  int     out_free[HIST];
  int     out_avail[HIST];
  int     out_held[HIST][NUM_CLASSES];
  int     check_from;  // first cycle whose outputs are checked against the window
  int     window_checks;
  int     widest_gap;  // most cells seen neither free nor in a class
  int     ready_latency;  // most cycles from a head frame's EOF to o_class_ready
  bit [NUM_CLASSES-1:0] ready_last;

  // HELPERS
  bit running;
  bit trace;
  bit failed;

  function automatic void fail(string reason);
    if (!failed) $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    failed  = 1'b1;
    running = 1'b0;
    $finish;
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic int pick_class(bit [NUM_CLASSES-1:0] mask);
    int options[$];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (mask[c]) options.push_back(c);
    end
    if (options.size() == 0) return -1;
    return options[$urandom_range(options.size() - 1)];
  endfunction

  function automatic frame_t new_frame(int writer, int cls);
    frame_t frame;
    frame.id          = next_id++;
    frame.cls         = cls;
    frame.cells       = urange(wr_min_cells[writer], wr_max_cells[writer]);
    frame.last_nbytes = (wr_fixed_nbytes >= 0) ? wr_fixed_nbytes : urange(0, BEAT_BYTES - 1);
    frame.err         = chance(wr_err_pct[writer]);
    frame.writer      = writer;
    return frame;
  endfunction

  // Admission as the units in front of the pool apply it: a frame starts only
  // while o_avail_cells covers it, with room for a frame the other writer
  // started too recently to show.
  function automatic bit admit(int writer, int cells);
    int need = cells;
    int other = 1 - writer;
    if (cycle - wr_started_at[other] <= AVAIL_LAT) begin
      need += (other == 0) ? frame_cells : wr_frame[other].cells;
    end
    while (wr1_start_cycle.size() != 0 && cycle - wr1_start_cycle[0] > AVAIL_LAT) begin
      void'(wr1_start_cycle.pop_front());
      void'(wr1_start_cells.pop_front());
    end
    foreach (wr1_start_cells[i]) need += wr1_start_cells[i];
    return int'(avail) >= need;
  endfunction

  function automatic void clear_state();
    wr_busy         = '{0, 0};
    wr_index        = '{0, 0};
    wr_started_at   = '{-100, -100};
    wr1_lock        = '{default: 0};
    wr1_open        = '{default: 0};
    wr1_index       = '{default: 0};
    wr1_cur         = -1;
    wr1_start_cycle.delete();
    wr1_start_cells.delete();
    rd_en_cycles.delete();
    wr0_valid       = 1'b0;
    wr1_valid       = 1'b0;
    deq_valid       = 1'b0;
    ext_resv        = '0;
    ext_resv_extra  = 0;
    check_from      = cycle + HIST;
    resv_up         = 0;
    resv_down       = 0;
    wr0_resv_last   = 0;
    ext_last        = 0;
    ext_at_edge     = 0;
  endfunction

  // ONE CYCLE
  // Registered outputs are sampled first, then the inputs for the cycle are
  // driven, then the handshakes that complete at the next edge are resolved.
  bit wr1_taken;
  bit deq_taken;

  always begin
    @(negedge clk);
    if (running) begin
      cycle_begin();
      #1;
      cycle_end();
    end
  end

  // Settings change just after the edge, so no input moves at the edge itself.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  function automatic void cycle_begin();
    int cls;
    cycle++;
    if (cycle > max_cycles) fail("watchdog: cycle limit reached");
    if (model.pending_frames() != 0 && cycle - last_progress > 20000) begin
      fail("watchdog: no beat read for 20000 cycles with frames pending");
    end
    if (wr1_taken) wr1_valid = 1'b0;
    if (deq_taken) deq_valid = 1'b0;
    wr1_taken = 1'b0;
    deq_taken = 1'b0;
    if (rst_n) check_outputs();

    // WRITER 0
    wr0_valid = 1'b0;
    if (wr_on[0] && !wr_busy[0] && wr_frames_left[0] > 0 && !chance(wr_idle_pct[0])) begin
      bit [NUM_CLASSES-1:0] mask = wr_class_mask[0];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (wr1_lock[c] != 0 || wr1_open[c] || (!wr1_mix && wr_busy[1] && wr_frame[1].cls == c)) begin
          mask[c] = 1'b0;
        end
      end
      cls = (wr_fixed_class[0] >= 0) ? wr_fixed_class[0] : pick_class(mask);
      if (cls >= 0 && mask[cls] && admit(0, frame_cells)) begin
        wr_frame[0]      = new_frame(0, cls);
        wr_index[0]      = 0;
        wr_busy[0]       = 1;
        wr_started_at[0] = cycle;
        wr_frames_left[0]--;
      end
    end
    if (wr_busy[0] && (wr_index[0] == 0 || !chance(wr_gap_pct[0]))) begin
      wr0_valid = 1'b1;
      wr0_beat  = make_beat(wr_frame[0], wr_index[0]);
    end

    // WRITER 1
    if (wr1_mix) begin
      wr1_mix_offer();
    end else if (wr_on[1] && !wr_busy[1] && wr_frames_left[1] > 0 && !chance(wr_idle_pct[1])) begin
      cls = (wr_fixed_class[1] >= 0) ? wr_fixed_class[1] : pick_class(wr_class_mask[1]);
      if (cls >= 0) begin
        frame_t frame = new_frame(1, cls);
        if (admit(1, frame.cells)) begin
          wr_frame[1]      = frame;
          wr_index[1]      = 0;
          wr_busy[1]       = 1;
          wr_started_at[1] = cycle;
          wr_frames_left[1]--;
          ext_resv         = CELL_CNT_W'(frame.cells + ext_resv_extra);
        end else begin
          next_id--;
        end
      end
    end
    // Writer 1 never starts a frame of a class whose tail writer 0 holds
    if (!wr1_mix && !wr1_valid && wr_busy[1] && !chance(wr_gap_pct[1])) begin
      if (wr_index[1] == 0 && wr_busy[0] && wr_frame[0].cls == wr_frame[1].cls) begin
        wr1_lock_waits++;
      end else begin
        wr1_valid = 1'b1;
        wr1_beat  = make_beat(wr_frame[1], wr_index[1]);
      end
    end

    // READER
    if (!deq_valid && chance(rd_cmd_pct)) begin
      cls = pick_class(class_ready & rd_class_mask);
      if (cls >= 0) begin
        deq_valid = 1'b1;
        deq_class = CLASS_W'(cls);
      end
    end
    rd_en = chance(rd_en_pct);
  endfunction

  // OUTPUT CHECKS
  // Events of a cycle are applied to the model when its edge is resolved, so
  // outputs sampled in cycle t can show the model up to the events of t - 1.
  function automatic void check_outputs();
    string msg;
    int    slot = cycle % HIST;
    int    deficit;
    int    transit;
    int    class_total;

    // read beats, each from a cycle with i_rd_en high at most POOL_RD_LAT edges before
    if (rd_valid) begin
      while (rd_en_cycles.size() != 0 && rd_en_cycles[0] < cycle - 1 - POOL_RD_LAT) begin
        void'(rd_en_cycles.pop_front());
      end
      if (rd_en_cycles.size() == 0) fail("read beat with no cycle of i_rd_en high in the last POOL_RD_LAT");
      void'(rd_en_cycles.pop_front());
      msg = model.read(rd_beat);
      if (msg != "") fail(msg);
      beats_seen++;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      last_progress   = cycle;
    end

    // writer-1 appends in EOF order, each within APPEND_BOUND of its EOF
    if (wr1_append.valid) begin
      msg = model.wr1_append(int'(wr1_append.cls), int'(wr1_append.bytes), cycle);
      if (msg != "") fail(msg);
      wr1_lock[wr1_append.cls]--;
    end
    if (model.wr1_oldest_eof() >= 0 && cycle - model.wr1_oldest_eof() > APPEND_BOUND) begin
      fail($sformatf("writer-1 frame ended in cycle %0d not appended", model.wr1_oldest_eof()));
    end

    // The model now holds every event of the last edge, read beats included
    snapshot(cycle - 1);

    // class ready and head length against the model's head frame
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_ready[c] && !ready_last[c] && cycle - model.head_eof_cycle(c) > ready_latency) begin
        ready_latency = cycle - model.head_eof_cycle(c);
      end
      ready_last[c] = class_ready[c];
      if (class_ready[c] && !model.head_ready(c)) begin
        fail($sformatf("o_class_ready[%0d] with no appended frame (%0d ended)", c,
                       model.frames_waiting(c)));
      end
      if (class_ready[c] && int'(head_bytes[c]) != model.head_bytes(c)) begin
        fail($sformatf("o_head_bytes[%0d] %0d, expected %0d", c, head_bytes[c], model.head_bytes(c)));
      end
      if (!class_ready[c] && model.frames_waiting(c) != 0
          && cycle - model.head_eof_cycle(c) > APPEND_BOUND) begin
        fail($sformatf("o_class_ready[%0d] low %0d cycles after the head frame's EOF", c,
                       cycle - model.head_eof_cycle(c)));
      end
    end

    if (trace) begin
      $display("%0d out: free %0d avail %0d ready %b rd_valid %0d sof %0d eof %0d cls %0d append %0d | model free %0d scrap %0d resv %0d held %0d",
               cycle, free_cells, avail, class_ready, rd_valid, rd_beat.sof, rd_beat.eof, rd_beat.cls,
               wr1_append.valid, model.free, model.scrap_slow, model.wr0_resv(), model.held_total());
    end

    // occupancy, POOL_RD_LAT cycles late against a window of model states
    out_free[slot]  = int'(free_cells);
    out_avail[slot] = int'(avail);
    for (int c = 0; c < NUM_CLASSES; c++) out_held[slot][c] = int'(class_cells[c]);
    if (cycle - POOL_RD_LAT >= check_from) check_window(cycle - POOL_RD_LAT);

    // conservation at the ports
    class_total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) class_total += int'(class_cells[c]);
    deficit = num_cells - model.tail_cells - int'(free_cells) - class_total;
    transit = 0;
    for (int k = 1; k <= AVAIL_LAT + 1; k++) begin
      if (hist_transit[(cycle - k) % HIST] > transit) transit = hist_transit[(cycle - k) % HIST];
    end
    if (cycle >= check_from && deficit > widest_gap) widest_gap = deficit;
    if (cycle >= check_from && (deficit < 0 || deficit > transit)) begin
      fail($sformatf({"free %0d plus class cells %0d plus tails %0d is %0d cells from the pool of %0d",
                      " (at most %0d in transit)"},
                     free_cells, class_total, model.tail_cells, -deficit, num_cells, transit));
    end
  endfunction

  // Bounds for the outputs sampled in cycle t, which show the edges up to
  // t - 1. An event at edge k must show from sample k + 1 + AVAIL_LAT and can
  // show from k + 1, and a read may show up to POOL_RD_LAT edges before its
  // beat, because a cell may be released when its read is issued.
  function automatic void check_window(int t);
    int slot  = t % HIST;
    int now_s = (t - 1) % HIST;
    int old_s = (t - 1 - AVAIL_LAT) % HIST;
    int new_s = (t - 1 + POOL_RD_LAT) % HIST;
    int base  = num_cells - model.tail_cells;
    longint lo, hi;
    window_checks++;

    hi = base - hist_alloc[old_s] + hist_read[new_s] + hist_scrap_fast[now_s];
    lo = base - hist_alloc[now_s] + hist_read[old_s] + hist_scrap_slow[old_s];
    if (out_free[slot] < lo || out_free[slot] > hi) begin
      fail($sformatf("o_free_cells %0d in cycle %0d, model %0d to %0d", out_free[slot], t, lo, hi));
    end

    hi = base + hist_read[new_s] + hist_scrap_fast[now_s] + hist_resv_down[now_s]
         - hist_alloc[old_s] - hist_resv_up[old_s];
    lo = base + hist_read[old_s] + hist_scrap_slow[old_s] + hist_resv_down[old_s]
         - hist_alloc[now_s] - hist_resv_up[now_s];
    if (out_avail[slot] < lo || out_avail[slot] > hi) begin
      fail($sformatf("o_avail_cells %0d in cycle %0d, model %0d to %0d", out_avail[slot], t, lo, hi));
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      hi = hist_added[now_s][c] - hist_read_class[old_s][c] - hist_scrapped[old_s][c];
      lo = hist_added[old_s][c] - hist_read_class[new_s][c] - hist_scrapped[now_s][c];
      if (out_held[slot][c] < lo || out_held[slot][c] > hi) begin
        fail($sformatf("o_class_cells[%0d] %0d in cycle %0d, model %0d to %0d", c, out_held[slot][c], t,
                       lo, hi));
      end
    end
  endfunction

  // Model totals after the events of edge t
  function automatic void snapshot(int t);
    int slot = t % HIST;
    int wr0_resv = model.wr0_resv();
    if (wr0_resv > wr0_resv_last) resv_up += wr0_resv - wr0_resv_last;
    else resv_down += wr0_resv_last - wr0_resv;
    if (ext_at_edge > ext_last) resv_up += ext_at_edge - ext_last;
    else resv_down += ext_last - ext_at_edge;
    wr0_resv_last = wr0_resv;
    ext_last      = ext_at_edge;
    hist_alloc[slot]      = model.alloc_total;
    hist_read[slot]       = model.read_total;
    hist_scrap_fast[slot] = model.scrap_fast_total;
    hist_scrap_slow[slot] = model.scrap_slow_total;
    hist_resv_up[slot]    = resv_up;
    hist_resv_down[slot]  = resv_down;
    hist_transit[slot]    = model.transit_max();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      hist_read_class[slot][c] = model.read_class[c];
      hist_added[slot][c]      = model.held_added[c];
      hist_scrapped[slot][c]   = model.held_scrapped[c];
    end
  endfunction

  // Writer 1 in mixed mode. A beat not yet taken stays on the port. At a
  // beat boundary the class is kept, or with wr1_switch_pct chosen afresh
  // among the open frames and one new frame.
  function automatic void wr1_mix_offer();
    int     options[$];
    int     cls;
    int     fresh = -1;
    int     open_count = 0;
    frame_t frame;
    if (wr1_valid || chance(wr_gap_pct[1])) return;
    if (wr1_cur >= 0 && wr1_open[wr1_cur] && !chance(wr1_switch_pct)) begin
      cls = wr1_cur;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (wr1_open[c]) options.push_back(c);
      end
      if (wr_on[1] && wr_frames_left[1] > 0 && !chance(wr_idle_pct[1])) begin
        bit [NUM_CLASSES-1:0] mask = wr_class_mask[1];
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (wr1_open[c] || (wr_busy[0] && wr_frame[0].cls == c)) mask[c] = 1'b0;
        end
        fresh = pick_class(mask);
        if (fresh >= 0) begin
          frame = new_frame(1, fresh);
          if (admit(1, frame.cells)) begin
            options.push_back(fresh);
          end else begin
            next_id--;
            fresh = -1;
          end
        end
      end
      if (options.size() == 0) return;
      cls = options[$urandom_range(options.size() - 1)];
      if (fresh >= 0 && cls != fresh) begin
        next_id--;
      end else if (cls == fresh) begin
        wr1_frame[cls] = frame;
        wr1_index[cls] = 0;
        wr1_open[cls]  = 1'b1;
        wr_busy[1]     = 1'b1;
        wr_frames_left[1]--;
        ext_resv = ext_resv + CELL_CNT_W'(frame.cells);
        wr1_start_cycle.push_back(cycle);
        wr1_start_cells.push_back(frame.cells);
        foreach (wr1_open[c]) open_count += int'(wr1_open[c]);
        if (open_count > wr1_most_open) wr1_most_open = open_count;
      end
    end
    if (wr1_cur >= 0 && cls != wr1_cur && wr1_open[wr1_cur] && wr1_index[wr1_cur] != 0) begin
      wr1_switches++;
    end
    wr1_cur   = cls;
    wr1_valid = 1'b1;
    wr1_beat  = make_beat(wr1_frame[cls], wr1_index[cls]);
  endfunction

  function automatic void wr1_accept(frame_t frame, int index);
    string msg;
    if (wr1_beat.sof && model.wr0_open && model.wr0_class == frame.cls) begin
      fail($sformatf("writer 1 took class %0d while writer 0 holds it", frame.cls));
    end
    msg = model.write(1, frame, index, cycle);
    if (msg != "") fail(msg);
    if (index == 0) wr1_lock[frame.cls]++;
    ext_resv  = ext_resv - 1'b1;
    wr1_taken = 1'b1;
  endfunction

  function automatic void cycle_end();
    string msg;
    if (trace) begin
      $display("%0d in: wr0 %0d wr1 %0d/%0d deq %0d/%0d cls %0d rd_en %0d ext %0d", cycle, wr0_valid, wr1_valid,
               wr1_ready, deq_valid, deq_ready, deq_class, rd_en, ext_resv);
    end
    if (trace && wr0_valid) begin
      $display("%0d wr0 id %0d cls %0d sof %0d eof %0d err %0d idx %0d free %0d avail %0d",
               cycle, wr_frame[0].id, wr0_beat.cls, wr0_beat.sof, wr0_beat.eof, wr0_beat.err,
               wr_index[0], free_cells, avail);
    end

    // writer 0 never waits
    if (wr0_valid) begin
      msg = model.write(0, wr_frame[0], wr_index[0], cycle);
      if (msg != "") fail(msg);
      wr_index[0]++;
      if (wr_index[0] == wr_frame[0].cells) wr_busy[0] = 0;
    end

    if (wr1_valid && wr1_ready && wr1_mix) begin
      int c = wr1_cur;
      wr1_accept(wr1_frame[c], wr1_index[c]);
      wr1_index[c]++;
      if (wr1_index[c] == wr1_frame[c].cells) begin
        wr1_open[c] = 1'b0;
        wr_busy[1]  = 1'b0;
        foreach (wr1_open[k]) begin
          if (wr1_open[k]) wr_busy[1] = 1'b1;
        end
      end
    end else if (wr1_valid && wr1_ready) begin
      wr1_accept(wr_frame[1], wr_index[1]);
      wr_index[1]++;
      if (wr_index[1] == wr_frame[1].cells) begin
        wr_busy[1] = 0;
        ext_resv   = CELL_CNT_W'(ext_resv_extra);
      end
    end

    if (deq_valid && deq_ready) begin
      msg = model.command(int'(deq_class), int'(head_bytes[deq_class]));
      if (msg != "") fail(msg);
      deq_taken = 1'b1;
    end
    if (rd_en && rst_n) rd_en_cycles.push_back(cycle);

    model.tick(cycle);
    ext_at_edge = int'(ext_resv);
  endfunction

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic run_until_written(int limit);
    int start = cycle;
    while ((wr_on[0] && (wr_frames_left[0] > 0 || wr_busy[0]))
           || (wr_on[1] && (wr_frames_left[1] > 0 || wr_busy[1]))) begin
      step();
      if (cycle - start > limit) fail("writers did not finish");
    end
  endtask

  // Read everything and check the pool is back to its idle state
  task automatic drain_and_check();
    int start = cycle;
    run_until_written(2_000_000);
    set_extra(0);
    rd_class_mask = '1;
    rd_en_pct     = 100;
    rd_cmd_pct    = 100;
    while (model.pending_frames() != 0 || wr1_lock.sum() != 0) begin
      step();
      if (cycle - start > 2_000_000) fail("drain did not finish");
    end
    // errored frames come back at a cell a cycle
    run(frame_cells + 40);
    check_idle();
  endtask

  task automatic check_idle();
    int want_avail = model.free - model.wr0_resv() - int'(ext_resv);
    if (int'(free_cells) != model.free) begin
      fail($sformatf("o_free_cells %0d, expected %0d", free_cells, model.free));
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (int'(class_cells[c]) != model.held[c]) begin
        fail($sformatf("o_class_cells[%0d] %0d, expected %0d", c, class_cells[c], model.held[c]));
      end
      if (class_ready[c] != (model.frames_waiting(c) != 0)) begin
        fail($sformatf("o_class_ready[%0d] %0d, expected %0d", c, class_ready[c],
                       model.frames_waiting(c) != 0));
      end
    end
    if (int'(avail) != want_avail) begin
      fail($sformatf("o_avail_cells %0d, expected %0d", avail, want_avail));
    end
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    clear_state();
    repeat (cycles) step();
    model.reset();
    clear_state();
    // Every model frame still queued was lost with the reset.
    rst_n = 1'b1;
  endtask

  function automatic void set_writer(int writer, int frames, int min_cells, int max_cells,
                                     int err_pct, int gap_pct, int idle_pct);
    wr_on[writer]          = (frames > 0);
    wr_frames_left[writer] = frames;
    wr_min_cells[writer]   = min_cells;
    wr_max_cells[writer]   = max_cells;
    wr_err_pct[writer]     = err_pct;
    wr_gap_pct[writer]     = gap_pct;
    wr_idle_pct[writer]    = idle_pct;
  endfunction

  // An outside reservation on i_ext_resv, next to writer 1's own
  function automatic void set_extra(int cells);
    ext_resv       = ext_resv - CELL_CNT_W'(ext_resv_extra) + CELL_CNT_W'(cells);
    ext_resv_extra = cells;
  endfunction

  function automatic real read_rate();
    return real'(beats_seen) / real'(last_beat_cycle - first_beat_cycle + 1);
  endfunction

  function automatic void reset_rate();
    beats_seen       = 0;
    first_beat_cycle = -1;
    last_beat_cycle  = -1;
  endfunction

  // TESTS
  task automatic test_basic();
    // One frame per class with sizes 1, 2, 3 and the longest, then read back
    // The small pool is read while it is written.
    int sizes[4] = '{1, 2, 3, frame_cells};
    foreach (sizes[s]) begin
      rd_class_mask = (num_cells == SMALL_CELLS) ? '1 : '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wr_fixed_class[0] = c;
        set_writer(0, 1, sizes[s], sizes[s], 0, 0, 0);
        run_until_written(1000);
      end
      run(40);
      check_idle();
      if (num_cells == SMALL_CELLS || s == 3) drain_and_check();
    end
  endtask

  task automatic test_random();
    int frames = (num_cells > SMALL_CELLS) ? 600 : 400;
    set_writer(0, frames, 1, frame_cells, 0, 20, 30);
    rd_en_pct = 70;
    run(300);
    rd_class_mask = '0;  // let the pool fill for a while
    run(500);
    rd_class_mask = '1;
    drain_and_check();
  endtask

  task automatic test_errors();
    int frames = (num_cells > SMALL_CELLS) ? 500 : 400;
    set_writer(0, frames, 1, frame_cells, 35, 10, 20);
    rd_en_pct = 80;
    run_until_written(2_000_000);
    // longest frames back to back, all errored, while the reader runs
    set_writer(0, 6, frame_cells, frame_cells, 100, 0, 0);
    run_until_written(100_000);
    set_writer(0, 30, 1, 2, 100, 0, 0);
    run_until_written(100_000);
    if (model.frames_scrapped == 0) fail("no errored frame was written");
    drain_and_check();
  endtask

  task automatic test_two_writers();
    int frames = (num_cells > SMALL_CELLS) ? 500 : 300;
    set_writer(0, frames, 1, frame_cells, 15, 30, 40);
    set_writer(1, frames, 1, frame_cells, 20, 20, 30);
    rd_en_pct = 80;
    drain_and_check();
    if (model.wr1_appended == 0) fail("no writer-1 frame appended");
  endtask

  task automatic test_lock();
    // Writer 0 holds class 3 through a slow frame while writer 1 offers class 3
    for (int n = 0; n < 20; n++) begin
      wr_fixed_class[0] = 3;
      wr_fixed_class[1] = (n % 2) ? 3 : 4;
      set_writer(0, 1, frame_cells, frame_cells, 0, 60, 0);
      step();
      set_writer(1, 2, 1, frame_cells, 20, 0, 0);
      run_until_written(100_000);
    end
    if (wr1_lock_waits == 0) fail("writer 1 never met a class held by writer 0");
    $display("writer-1 SOFs held back while writer 0 held the class: %0d", wr1_lock_waits);
    drain_and_check();
  endtask

  task automatic test_alternate();
    // One-cell frames alternate between class 0 (never read) and class 1
    // (read at once) until admission stops, then everything is read.
    int stuck = 0;
    int stored;
    wr_fixed_class[0] = 0;
    rd_class_mask     = 8'b0000_0010;
    rd_en_pct         = 100;
    rd_cmd_pct        = 100;
    while (stuck < 200) begin
      wr_fixed_class[0] = (wr_fixed_class[0] == 0) ? 1 : 0;
      set_writer(0, 1, 1, 1, 0, 0, 0);
      stuck = 0;
      while (wr_frames_left[0] > 0 && stuck < 200) begin
        step();
        stuck++;
      end
      while (wr_busy[0]) step();
    end
    stored = model.held[0];
    $display("class 0 cells stored when admission stopped: %0d of %0d", stored, num_cells);
    if (stored < num_cells - model.tail_cells - 2 * frame_cells) begin
      fail($sformatf("pool stopped at %0d class-0 cells", stored));
    end
    set_writer(0, 0, 1, 1, 0, 0, 0);
    drain_and_check();
  endtask

  task automatic test_drain_rate();
    // Small frames of class 0 are read back while class 1 jumbo frames arrive
    // one beat a cycle. The read rate over the drain is measured.
    int  frames = (num_cells > SMALL_CELLS) ? 900 : 8;
    real rate;
    wr_fixed_class[0] = 0;
    wr_fixed_nbytes   = 0;
    rd_class_mask     = '0;
    set_writer(0, frames, 2, 2, 0, 0, 0);
    run_until_written(100_000);
    run(40);
    wr_fixed_class[0] = 1;
    set_writer(0, 12, frame_cells, frame_cells, 0, 0, 0);
    // +WR1: writer 1 competes for the write port with longest frames of class 2
    if ($test$plusargs("WR1")) begin
      wr_fixed_class[1] = 2;
      set_writer(1, 12, frame_cells, frame_cells, 0, 0, 0);
    end
    rd_class_mask = 8'b0000_0001;
    rd_en_pct     = 100;
    rd_cmd_pct    = 100;
    reset_rate();
    while (model.frames_waiting(0) != 0 || model.reading.size() != 0) begin
      step();
    end
    rate = read_rate();
    $display("drain read rate with writes at one cell a cycle: %0.4f cells a cycle (%0d beats)",
             rate, beats_seen);
    if (rate < 1.0) fail($sformatf("read rate %0.4f below one cell a cycle", rate));
    drain_and_check();
  endtask

  task automatic test_b2b();
    // Back-to-back 2-cell frames on every class, written and read at once
    real rate;
    int  frames = (num_cells > SMALL_CELLS) ? 3000 : 600;
    wr_fixed_nbytes = 0;
    set_writer(0, frames, 2, 2, 0, 0, 0);
    rd_en_pct  = 100;
    rd_cmd_pct = 100;
    run(200);
    reset_rate();
    run_until_written(100_000);
    rate = read_rate();
    $display("read rate with back-to-back 2-cell frames: %0.4f cells a cycle", rate);
    if (rate < 0.702) fail($sformatf("read rate %0.4f below 0.702", rate));
    drain_and_check();
  endtask

  task automatic test_one_class();
    // A backlog of one class is read with a command offered every cycle:
    // 2-cell frames must come at one cell a cycle, and so must 1-cell frames,
    // which need a new head length every cycle.
    int  frames = (num_cells > SMALL_CELLS) ? 1500 : 8;
    real rate;
    int  sizes[2] = '{2, 1};
    wr_fixed_nbytes = -1;
    foreach (sizes[s]) begin
      wr_fixed_class[0] = urange(0, NUM_CLASSES - 1);
      rd_class_mask     = '0;
      set_writer(0, frames, sizes[s], sizes[s], 0, 0, 0);
      run_until_written(100_000);
      run(40);
      rd_class_mask = '1;
      rd_en_pct     = 100;
      rd_cmd_pct    = 100;
      reset_rate();
      while (model.pending_frames() != 0) step();
      rate = read_rate();
      $display("one class, %0d-cell frames from a backlog: %0.4f cells a cycle (%0d beats)",
               sizes[s], rate, beats_seen);
      if (rate < 1.0) fail($sformatf("read rate %0.4f below one cell a cycle", rate));
      drain_and_check();
    end
    // written and read at once, one class at a time and then mixed
    wr_fixed_class[0] = 5;
    set_writer(0, 1500, 2, 2, 0, 0, 0);
    run(100);
    reset_rate();
    run_until_written(100_000);
    rate = read_rate();
    $display("one class, 2-cell frames written and read at once: %0.4f cells a cycle", rate);
    if (rate < 0.99) fail($sformatf("read rate %0.4f below one cell a cycle", rate));
    wr_fixed_class[0] = -1;
    set_writer(0, frames, 1, 3, 10, 0, 10);
    drain_and_check();
  endtask

  task automatic test_pressure();
    // Short frames from both writers back to back while the reader runs
    // flat out, so bank collisions and write-queue waits are frequent.
    int frames = (num_cells > SMALL_CELLS) ? 4000 : 2000;
    set_writer(0, frames, 1, 2, 10, 0, 0);
    if (pool != POOL_A) set_writer(1, frames, 1, 3, 10, 0, 0);
    rd_en_pct  = 100;
    rd_cmd_pct = 100;
    drain_and_check();
  endtask

  task automatic test_reset();
    frame_t first;
    // +MIX: writer 1 has frames of several classes open when reset comes
    wr1_mix        = $test$plusargs("MIX");
    wr1_switch_pct = 50;
    set_writer(0, 100000, 1, frame_cells, 10, 10, 10);
    if (pool != POOL_A) set_writer(1, 100000, 1, frame_cells, 10, 10, 10);
    rd_en_pct = 70;
    run(urange(500, 1500));
    if (wr1_mix) begin
      int open_count = 0;
      foreach (wr1_open[c]) open_count += int'(wr1_open[c]);
      $display("writer-1 frames open at reset %0d, most open before %0d", open_count, wr1_most_open);
      if (wr1_most_open < 2) fail("writer 1 never had two frames open before the reset");
    end
    set_writer(0, 0, 1, 1, 0, 0, 0);
    set_writer(1, 0, 1, 1, 0, 0, 0);
    do_reset(3);
    // a frame on writer 0 in the first cycle after reset
    if (int'(free_cells) != num_cells - model.tail_cells) fail("free cells after reset");
    wr_fixed_class[0] = urange(0, NUM_CLASSES - 1);
    set_writer(0, 1, frame_cells, frame_cells, 0, 0, 0);
    rd_class_mask = '0;
    run_until_written(1000);
    run(20);
    check_idle();
    wr_fixed_class[0] = -1;
    set_writer(0, 200, 1, frame_cells, 10, 10, 10);
    if (pool != POOL_A) set_writer(1, 200, 1, frame_cells, 10, 10, 10);
    rd_class_mask = '1;
    drain_and_check();
  endtask

  task automatic test_resv();
    // o_avail_cells follows writer events AVAIL_LAT cycles late, and exactly
    // once the pool is quiet
    rd_class_mask = '0;
    run(5);
    for (int n = 0; n < 40; n++) begin
      ext_resv = CELL_CNT_W'(urange(0, num_cells / 4));
      run(4);
    end
    ext_resv = '0;
    set_writer(0, (num_cells == SMALL_CELLS) ? 2 : 30, 1, frame_cells, 0, 70, 50);
    run_until_written(100_000);
    run(4);
    check_idle();
    // mid-frame pause
    wr_fixed_class[0] = 2;
    set_writer(0, 1, frame_cells, frame_cells, 0, 0, 0);
    repeat (frame_cells / 2) step();
    wr_gap_pct[0] = 100;
    run(6);
    check_idle();
    wr_gap_pct[0] = 0;
    run_until_written(1000);
    rd_class_mask = '1;
    drain_and_check();
  endtask

  task automatic test_interleave();
    // Writer 1 changes class at random beat boundaries, with frames of one
    // cell to the longest. +WR0 adds ingress frames on the other classes and
    // +SHARED lets both writers use every class.
    bit with_wr0 = $test$plusargs("WR0");
    bit shared   = $test$plusargs("SHARED");
    int frames   = (num_cells > SMALL_CELLS) ? 250 : 400;
    wr1_mix          = 1'b1;
    wr1_switch_pct   = 30;
    wr_class_mask[1] = (with_wr0 && !shared) ? 8'b0110_1011 : '1;
    wr_class_mask[0] = shared ? '1 : ~wr_class_mask[1];
    set_writer(1, frames, 1, frame_cells, 10, 10, 10);
    if (with_wr0) set_writer(0, frames, 1, frame_cells, 10, 30, 30);
    rd_en_pct = 80;
    run(2000);
    // the pool fills, so admission holds new frames back while open ones finish
    rd_class_mask = '0;
    run(3000);
    rd_class_mask = '1;
    run_until_written(2_000_000);
    // a new class at nearly every beat
    wr1_switch_pct = 90;
    set_writer(1, frames, 1, frame_cells, 10, 0, 0);
    if (with_wr0) set_writer(0, frames / 2, 1, frame_cells, 10, 30, 30);
    drain_and_check();
    $display("writer-1 class changes inside a frame %0d, most frames open at once %0d, frames appended %0d",
             wr1_switches, wr1_most_open, model.wr1_appended);
    if (model.wr1_appended != 2 * frames) begin
      fail($sformatf("%0d writer-1 frames appended, %0d written", model.wr1_appended, 2 * frames));
    end
    if (wr1_switches < frames / 8) fail($sformatf("only %0d class changes inside a frame", wr1_switches));
    if (wr1_most_open < 3) fail($sformatf("at most %0d writer-1 frames open at once", wr1_most_open));
    if (with_wr0 && model.frames_written + model.frames_scrapped <= model.wr1_appended) begin
      fail("no writer-0 frame was written");
    end
  endtask

  task automatic test_mixed();
    // Both writers with errored frames, writer 1 switching class inside
    // frames, the reader paused and restricted at random, and an outside
    // reservation that moves.
    int frames = (num_cells > SMALL_CELLS) ? 500 : 300;
    int phases = 0;
    wr1_mix        = 1'b1;
    wr1_switch_pct = 40;
    set_writer(0, frames, 1, frame_cells, 15, 20, 30);
    set_writer(1, frames, 1, frame_cells, 15, 20, 30);
    while (wr_frames_left[0] > 0 || wr_frames_left[1] > 0) begin
      int pick = urange(0, 3);
      rd_en_pct     = (pick == 0) ? 0 : ((pick == 1) ? 30 : ((pick == 2) ? 70 : 100));
      rd_cmd_pct    = urange(5, 100);
      rd_class_mask = chance(30) ? '1 : NUM_CLASSES'($urandom);
      set_extra(chance(50) ? 0 : urange(0, num_cells / 8));
      run(urange(100, 1200));
      phases++;
    end
    drain_and_check();
    $display("mixed: %0d phases, writer-1 frames appended %0d, flagged frames read %0d, errored writer-0 frames %0d",
             phases, model.wr1_appended, model.wr1_err_read, model.frames_scrapped);
    if (model.wr1_err_read == 0) fail("no flagged writer-1 frame was read");
    if (model.frames_scrapped == 0) fail("no errored writer-0 frame was written");
    if (model.wr1_appended == 0) fail("no writer-1 frame was appended");
  endtask

  // MAIN
  initial begin
    string pool_name;
    int    seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic_a";
    if (!$value$plusargs("POOL=%s", pool_name)) pool_name = "A";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400_000;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    pool        = (pool_name == "B") ? POOL_B : ((pool_name == "S") ? POOL_S : POOL_A);
    num_cells   = (pool == POOL_S) ? SMALL_CELLS : POOL_CELLS;
    frame_cells = (pool == POOL_S) ? SMALL_FRAME_CELLS : MAX_FRAME_CELLS;
    model       = new(num_cells, frame_cells, (pool == POOL_A) ? NUM_CLASSES : 2 * NUM_CLASSES);
    $display("test %s pool %s seed %0d", test_name, pool_name, seed);

    cycle            = 0;
    next_id          = 1;
    wr_on            = '{0, 0};
    wr_frames_left   = '{0, 0};
    wr_fixed_class   = '{-1, -1};
    wr_fixed_nbytes  = -1;
    wr_class_mask    = '{'1, '1};
    rd_class_mask    = '1;
    rd_en_pct        = 100;
    rd_cmd_pct       = 50;
    window_checks    = 0;
    ready_latency    = 0;
    ready_last       = '0;
    widest_gap       = 0;
    wr1_lock_waits   = 0;
    wr1_mix          = 1'b0;
    wr1_switch_pct   = 0;
    wr1_switches     = 0;
    wr1_most_open    = 0;
    last_progress    = 0;
    rd_en            = 1'b0;
    wr0_beat         = '0;
    wr1_beat         = '0;
    deq_class        = '0;
    reset_rate();
    clear_state();

    wr1_taken        = 1'b0;
    deq_taken        = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    if (test_name.substr(0, 4) == "basic") test_basic();
    else if (test_name.substr(0, 5) == "random") test_random();
    else if (test_name.substr(0, 5) == "errors") test_errors();
    else if (test_name.substr(0, 10) == "two_writers") test_two_writers();
    else if (test_name.substr(0, 3) == "lock") test_lock();
    else if (test_name.substr(0, 8) == "alternate") test_alternate();
    else if (test_name.substr(0, 9) == "drain_rate") test_drain_rate();
    else if (test_name.substr(0, 2) == "b2b") test_b2b();
    else if (test_name.substr(0, 7) == "pressure") test_pressure();
    else if (test_name.substr(0, 8) == "one_class") test_one_class();
    else if (test_name.substr(0, 4) == "reset") test_reset();
    else if (test_name.substr(0, 3) == "resv") test_resv();
    else if (test_name.substr(0, 9) == "interleave") test_interleave();
    else if (test_name.substr(0, 4) == "mixed") test_mixed();
    else fail({"unknown test ", test_name});

    $display("frames written %0d, errored and released %0d, read %0d, cells read %0d, window checks %0d, widest conservation gap %0d",
             model.frames_written, model.frames_scrapped, model.frames_read, model.cells_read,
             window_checks, widest_gap);
    $display("most cycles from EOF to o_class_ready %0d, to o_wr1_append %0d", ready_latency,
             model.wr1_append_latency);
    if (window_checks == 0) fail("no occupancy output was checked");
    if (model.frames_read == 0) fail("no frame was read");
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
