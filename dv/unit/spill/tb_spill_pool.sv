// Pool B model of the spill bench with both writers, occupancy and egress.
module tb_spill_pool
  import gtm_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // WRITER 0 (frames the bench steers to pool B)
  input  logic                                   i_w0_valid,
  input  gtm_beat_t                              i_w0_beat,

  // WRITER 1 (the spill unit)
  input  logic                                   i_w1_valid,
  output logic                                   o_w1_ready,
  input  gtm_beat_t                              i_w1_beat,
  output gtm_frame_evt_t                         o_append,

  // OCCUPANCY
  input  logic [CELL_CNT_W-1:0]                  i_resv,
  output logic signed [AVAIL_W-1:0]              o_avail,
  output logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_class_cells,
  output logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_main_cells,

  // SIDE RUNS AND THE JOIN
  input  logic [NUM_CLASSES-1:0]                 i_join,
  output logic [NUM_CLASSES-1:0]                 o_epoch
);

  localparam int TAIL_CELLS = NUM_CLASSES;

  typedef struct {
    int        id;         // from the first word of the frame, -1 if unknown
    int        cls;
    int        len;
    bit        err;
    bit        writer1;
    bit        side;       // writer-0 frame of the newer epoch, kept out of the list
    bit        marker;     // join marker, appends the class's side run
    int        cells;
    longint    due;
    logic [DATA_W-1:0] beats[$];
  } frame_t;

  // SETTINGS (written by the tasks only)
  int ready_percent = 100;
  int egress_percent = 100;
  bit [NUM_CLASSES-1:0] egress_paused = '0;
  int backlog_add[NUM_CLASSES];
  int backlog_gen = 0;
  bit avail_forced = 1'b0;
  int avail_value = 0;
  int unsigned seed = 32'h5EED_0001;

  // STATE
  int unsigned rng;
  int unsigned seed_seen;
  int        backlog_seen = 0;
  longint    cycle = 0;
  frame_t    w1_open[NUM_CLASSES];
  bit        w1_is_open[NUM_CLASSES];
  frame_t    w0_cur;
  bit        w0_is_open = 1'b0;
  frame_t    pending[$];           // complete frames waiting for their append, in EOF order
  int        backlog[NUM_CLASSES];
  int        listed[NUM_CLASSES];
  int        open_cells[NUM_CLASSES];
  int        w1_holds[NUM_CLASSES]; // writer 1 frames of the class from SOF to EOF
  int        w0_holds[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] epoch_r;
  logic [NUM_CLASSES-1:0] epoch_q;
  frame_t    side_q[NUM_CLASSES][$];
  int        side_cells[NUM_CLASSES];
  int        join_wait[NUM_CLASSES];  // cycles to the join, -1 none requested
  int        joins = 0;
  int        side_frames = 0;
  int        main_cells_q[NUM_CLASSES];
  int        egress_next = 0;
  logic      ready_draw;
  logic signed [AVAIL_W-1:0] avail_pipe[AVAIL_LAT];

  // Registered copies of the state the spill unit sees, so its inputs change only at the edge
  int        w0_holds_q[NUM_CLASSES];
  int        class_cells_q[NUM_CLASSES];
  logic      avail_forced_q = 1'b0;
  logic signed [AVAIL_W-1:0] avail_value_q = '0;

  // Appended frames for the checker, in append order
  frame_t    appended[$];
  int        errors = 0;
  string     first_error = "";

  task automatic set_ready(input int percent);
    ready_percent = percent;
  endtask

  task automatic set_egress(input int percent);
    egress_percent = percent;
  endtask

  task automatic pause_class(input int cls, input bit paused);
    egress_paused[cls] = paused;
  endtask

  task automatic pause_all(input bit paused);
    egress_paused = {NUM_CLASSES{paused}};
  endtask

  // Cells already queued for the class ahead of anything the bench sends
  task automatic add_backlog(input int cls, input int cells);
    backlog_add[cls] += cells;
    backlog_gen++;
  endtask

  task automatic force_avail(input bit enable, input int value);
    avail_forced = enable;
    avail_value = value;
  endtask

  task automatic set_seed(input int unsigned value);
    seed = value;
  endtask

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic void fail(input string text);
    if (errors == 0) begin
      first_error = text;
    end
    errors++;
  endfunction

  function automatic int class_cells(input int cls);
    return backlog[cls] + listed[cls] + open_cells[cls] + side_cells[cls];
  endfunction

  function automatic int main_cells(input int cls);
    int open_side;
    open_side = (w0_is_open && w0_cur.side && w0_cur.cls == cls) ? w0_cur.cells : 0;
    return backlog[cls] + listed[cls] + open_cells[cls] - open_side;
  endfunction

  function automatic int free_cells();
    int used;
    used = TAIL_CELLS;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      used += class_cells(c);
    end
    return POOL_CELLS - used;
  endfunction

  // Writer 1 waits at a SOF while writer 0 holds the class
  always_comb begin
    o_w1_ready = i_rst_n && ready_draw;
    if (i_w1_valid && i_w1_beat.sof && w0_holds_q[i_w1_beat.cls] != 0) begin
      o_w1_ready = 1'b0;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_class_cells[c] = CELL_CNT_W'(class_cells_q[c]);
      o_main_cells[c]  = CELL_CNT_W'(main_cells_q[c]);
    end
    o_epoch = epoch_q;
    o_avail = avail_forced_q ? avail_value_q : avail_pipe[AVAIL_LAT-1];
  end

  function automatic int beat_len(input gtm_beat_t beat);
    return beat.eof ? int'(beat.nbytes) + 1 : BEAT_BYTES;
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (seed != seed_seen) begin
      seed_seen = seed;
      rng = seed;
    end
    if (backlog_gen != backlog_seen) begin
      backlog_seen = backlog_gen;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        backlog[c] += backlog_add[c];
        backlog_add[c] = 0;
      end
    end

    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        w1_is_open[c] = 1'b0;
        w1_holds[c] = 0;
        w0_holds[c] = 0;
        backlog[c] = 0;
        listed[c] = 0;
        open_cells[c] = 0;
        side_q[c].delete();
        side_cells[c] = 0;
        join_wait[c] = -1;
      end
      epoch_r = '0;
      w0_is_open = 1'b0;
      pending.delete();
      ready_draw <= 1'b0;
      o_append <= '0;
      for (int i = 0; i < AVAIL_LAT; i++) begin
        avail_pipe[i] <= AVAIL_W'(POOL_CELLS - TAIL_CELLS);
      end
    end else begin
      // WRITER 1 BEATS
      if (i_w1_valid && o_w1_ready) begin
        int c;
        c = int'(i_w1_beat.cls);
        if (i_w1_beat.sof) begin
          if (w1_is_open[c]) begin
            fail($sformatf("writer 1 SOF of class %0d inside an open frame", c));
          end
          w1_open[c].id = int'(i_w1_beat.data[31:0]);
          w1_open[c].cls = c;
          w1_open[c].len = 0;
          w1_open[c].err = 1'b0;
          w1_open[c].writer1 = 1'b1;
          w1_open[c].side = 1'b0;
          w1_open[c].marker = 1'b0;
          w1_open[c].cells = 0;
          if (i_w1_beat.epoch != epoch_r[c]) begin
            fail($sformatf("writer-1 frame of class %0d outside the epoch of the class list", c));
          end
          w1_open[c].beats.delete();
          w1_is_open[c] = 1'b1;
          w1_holds[c]++;
        end
        if (!w1_is_open[c]) begin
          fail($sformatf("writer 1 beat of class %0d outside a frame", c));
        end else begin
          if (!i_w1_beat.eof && i_w1_beat.nbytes != NBYTES_W'(BEAT_BYTES - 1)) begin
            fail("writer 1 beat before EOF is not full");
          end
          w1_open[c].beats.push_back(i_w1_beat.data);
          w1_open[c].len += beat_len(i_w1_beat);
          w1_open[c].cells++;
          open_cells[c]++;
          if (w1_open[c].cells > MAX_FRAME_CELLS) begin
            fail($sformatf("writer 1 frame of class %0d longer than %0d beats", c, MAX_FRAME_CELLS));
          end
          if (i_w1_beat.eof) begin
            w1_open[c].err = i_w1_beat.err;
            w1_open[c].due = cycle + 2 + longint'(next_random() % 4);
            pending.push_back(w1_open[c]);
            w1_is_open[c] = 1'b0;
            w1_holds[c]--;
          end
        end
      end

      // WRITER 0 BEATS
      if (i_w0_valid) begin
        int c;
        c = int'(i_w0_beat.cls);
        if (i_w0_beat.sof) begin
          w0_cur.side = (i_w0_beat.epoch != epoch_r[c]);
          if (w1_holds[c] != 0 && !w0_cur.side) begin
            fail($sformatf("writer 0 finds class %0d held by writer 1", c));
          end
          w0_cur.id = int'(i_w0_beat.data[31:0]);
          w0_cur.cls = c;
          w0_cur.len = 0;
          w0_cur.err = 1'b0;
          w0_cur.writer1 = 1'b0;
          w0_cur.marker = 1'b0;
          w0_cur.cells = 0;
          w0_cur.beats.delete();
          w0_is_open = 1'b1;
          if (!w0_cur.side) w0_holds[c]++;
        end
        if (w0_is_open) begin
          w0_cur.len += beat_len(i_w0_beat);
          w0_cur.cells++;
          open_cells[c]++;
          if (i_w0_beat.eof) begin
            w0_cur.err = i_w0_beat.err;
            w0_cur.due = cycle + 2 + longint'(next_random() % 3);
            w0_is_open = 1'b0;
            if (!w0_cur.side) w0_holds[c]--;
            if (i_w0_beat.err) begin
              open_cells[c] -= w0_cur.cells;
            end else begin
              pending.push_back(w0_cur);
            end
          end
        end
      end

      // JOIN, A FEW CYCLES AFTER THE REQUEST
      // The side tail becomes the main tail, so an open side frame goes on as
      // a main frame, and a marker behind every EOF so far appends the run.
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_join[c]) begin
          if (join_wait[c] >= 0) fail($sformatf("join of class %0d requested twice", c));
          join_wait[c] = 1 + int'(next_random() % 3);
        end else if (join_wait[c] > 0) begin
          join_wait[c]--;
        end else if (join_wait[c] == 0) begin
          frame_t marker_frame;
          join_wait[c] = -1;
          epoch_r[c] = !epoch_r[c];
          joins++;
          if (w0_is_open && w0_cur.cls == c && w0_cur.side) begin
            w0_cur.side = 1'b0;
            w0_holds[c]++;
          end
          marker_frame.id = -1;
          marker_frame.cls = c;
          marker_frame.marker = 1'b1;
          marker_frame.side = 1'b0;
          marker_frame.writer1 = 1'b0;
          marker_frame.cells = 0;
          marker_frame.len = 0;
          marker_frame.due = cycle + 2;
          pending.push_back(marker_frame);
        end
      end

      // APPEND, ONE A CYCLE IN EOF ORDER
      o_append <= '0;
      if (pending.size() > 0 && pending[0].due <= cycle) begin
        frame_t entry;
        entry = pending.pop_front();
        if (entry.marker) begin
          while (side_q[entry.cls].size() > 0) begin
            frame_t side_frame;
            side_frame = side_q[entry.cls].pop_front();
            side_cells[entry.cls] -= side_frame.cells;
            listed[entry.cls] += side_frame.cells;
            appended.push_back(side_frame);
          end
        end else if (entry.side) begin
          open_cells[entry.cls] -= entry.cells;
          side_cells[entry.cls] += entry.cells;
          side_q[entry.cls].push_back(entry);
          side_frames++;
        end else begin
          open_cells[entry.cls] -= entry.cells;
          listed[entry.cls] += entry.cells;
          if (entry.writer1) begin
            o_append <= '{valid: 1'b1, cls: CLASS_W'(entry.cls), bytes: LEN_W'(entry.len)};
          end
          appended.push_back(entry);
        end
      end

      // EGRESS, ONE CELL A CYCLE AT MOST
      if ((next_random() % 100) < egress_percent) begin
        for (int k = 0; k < NUM_CLASSES; k++) begin
          int c;
          c = (egress_next + k) % NUM_CLASSES;
          if (!egress_paused[c] && backlog[c] + listed[c] > 0) begin
            if (backlog[c] > 0) begin
              backlog[c]--;
            end else begin
              listed[c]--;
            end
            egress_next = (c + 1) % NUM_CLASSES;
            break;
          end
        end
      end

      // AVAILABLE CELLS, AVAIL_LAT CYCLES LATE
      begin
        int avail;
        avail = free_cells() - int'(i_resv);
        if (w0_is_open) begin
          avail -= MAX_FRAME_CELLS - w0_cur.cells;
        end
        avail_pipe[0] <= AVAIL_W'(avail);
        for (int i = 1; i < AVAIL_LAT; i++) begin
          avail_pipe[i] <= avail_pipe[i-1];
        end
      end

      ready_draw <= (next_random() % 100) < ready_percent;
    end

    // OUTPUT REGISTERS
    for (int c = 0; c < NUM_CLASSES; c++) begin
      w0_holds_q[c] <= w0_holds[c];
      class_cells_q[c] <= class_cells(c);
      main_cells_q[c] <= main_cells(c);
    end
    epoch_q <= epoch_r;
    avail_forced_q <= avail_forced;
    avail_value_q <= AVAIL_W'(avail_value);
  end

endmodule
