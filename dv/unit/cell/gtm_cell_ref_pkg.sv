// Transaction-level reference model of one cell pool, as the unit interfaces describe it.
package gtm_cell_ref_pkg;
  import gtm_pkg::*;

  // Cycles within which a frame must be visible after its EOF. The unit
  // interfaces give no figure, so this is the bench's own bound.
  localparam int APPEND_BOUND = 32;
  // Cycles after an errored writer-0 EOF before its cells must start to return
  localparam int SCRAP_START = 8;

  typedef struct {
    int id;
    int cls;
    int cells;
    int last_nbytes;  // bytes in the last beat minus one
    bit err;
    int writer;
  } frame_t;

  typedef struct {
    frame_t frame;
    int     eof_cycle;
    bit     appended;  // o_wr1_append seen (writer 1) or visible (writer 0)
    int     shown_bytes;  // o_head_bytes when it was dequeued
  } entry_t;

  function automatic int frame_bytes(frame_t frame);
    return (frame.cells - 1) * BEAT_BYTES + frame.last_nbytes + 1;
  endfunction

  // Beat contents follow from the frame id and the beat index alone.
  function automatic logic [DATA_W-1:0] beat_data(int id, int index);
    logic [DATA_W-1:0] data;
    logic [31:0] word;
    word = 32'(id) * 32'h9E37_79B9 ^ 32'(index) * 32'h85EB_CA6B;
    for (int w = 0; w < DATA_W / 32; w++) begin
      word = word ^ (word << 13);
      word = word ^ (word >> 17);
      word = word ^ (word << 5);
      data[w*32+:32] = word ^ 32'(w);
    end
    return data;
  endfunction

  function automatic gtm_beat_t make_beat(frame_t frame, int index);
    gtm_beat_t beat;
    beat.sof    = (index == 0);
    beat.eof    = (index == frame.cells - 1);
    beat.cls    = CLASS_W'(frame.cls);
    beat.nbytes = beat.eof ? NBYTES_W'(frame.last_nbytes) : NBYTES_W'(BEAT_BYTES - 1);
    beat.err    = beat.eof && frame.err;
    beat.data   = beat_data(frame.id, index);
    return beat;
  endfunction

  class cell_ref;
    int num_cells;
    int frame_cells;
    int tail_cells;  // pre-allocated empty tails, never free

    // Frames after EOF in EOF order, per class, until dequeued
    entry_t queue[NUM_CLASSES][$];
    // Writer-1 frames after EOF and before o_wr1_append, in EOF order
    int     wr1_pending[$];
    int     wr1_pending_eof[$];
    // Dequeued frames in command order, and the beat index reached in the head
    entry_t reading[$];
    int     read_index;

    // Cell accounting with every release applied at once
    int free;
    int held[NUM_CLASSES];  // o_class_cells: list and frames being written
    int wr0_written;  // cells of the open writer-0 frame, 0 when none is open
    bit wr0_open;
    int wr0_class;
    bit wr1_open[NUM_CLASSES];
    int wr1_written[NUM_CLASSES];

    // Cells of errored writer-0 frames, as a release at one a cycle starting
    // SCRAP_START cycles after the EOF, the slowest the bench accepts
    int scrap_slow;
    int scrap_start[$];
    int scrap_cells[$];

    // Running totals of the events that move the occupancy outputs, so the
    // bench can bound an output whose events show with different delays
    longint alloc_total;  // cells allocated by either writer
    longint read_total;  // cells read
    longint read_class[NUM_CLASSES];
    longint scrap_fast_total;  // errored cells, released at their EOF
    longint scrap_slow_total;  // errored cells, released at the slowest rate
    longint held_added[NUM_CLASSES];  // cells written
    longint held_scrapped[NUM_CLASSES];  // errored cells dropped from the class at EOF

    // Counts for the log and the tests
    int frames_written;
    int frames_scrapped;
    int frames_read;
    int cells_read;
    int wr1_appended;
    int wr1_err_read;
    int wr1_append_latency;  // most cycles from a writer-1 EOF to its o_wr1_append

    function new(int cells, int frame, int tails);
      num_cells   = cells;
      frame_cells = frame;
      tail_cells  = tails;
      reset();
    endfunction

    function void reset();
      foreach (queue[c]) queue[c].delete();
      wr1_pending.delete();
      wr1_pending_eof.delete();
      reading.delete();
      scrap_start.delete();
      scrap_cells.delete();
      read_index  = 0;
      free        = num_cells - tail_cells;
      held        = '{default: 0};
      wr0_written = 0;
      wr0_open    = 1'b0;
      wr0_class   = -1;
      wr1_open    = '{default: 0};
      wr1_written = '{default: 0};
      scrap_slow  = 0;
      alloc_total      = 0;
      read_total       = 0;
      read_class       = '{default: 0};
      scrap_fast_total = 0;
      scrap_slow_total = 0;
      held_added       = '{default: 0};
      held_scrapped    = '{default: 0};
    endfunction

    // ACCEPTED BEATS
    function string write(int writer, frame_t frame, int index, int cycle);
      int c = frame.cls;
      if (writer == 0) begin
        if (index == 0 && wr0_open) return "writer-0 SOF inside an open frame";
        if (index != 0 && (!wr0_open || wr0_class != c)) return "writer-0 beat outside its frame";
        wr0_open    = 1'b1;
        wr0_class   = c;
        wr0_written = index + 1;
      end else begin
        if (index == 0 && wr1_open[c]) return $sformatf("writer-1 SOF of class %0d inside an open frame", c);
        if (index != 0 && (!wr1_open[c] || wr1_written[c] != index)) begin
          return $sformatf("writer-1 beat %0d of class %0d out of order", index, c);
        end
        wr1_open[c]    = 1'b1;
        wr1_written[c] = index + 1;
      end
      free--;
      held[c]++;
      alloc_total++;
      held_added[c]++;
      if (free < 0) return "more cells written than the pool holds";
      if (index != frame.cells - 1) return "";

      // EOF
      if (writer == 0) begin
        wr0_open    = 1'b0;
        wr0_written = 0;
      end else begin
        wr1_open[c]    = 1'b0;
        wr1_written[c] = 0;
      end
      if (writer == 0 && frame.err) begin
        free    += frame.cells;
        held[c] -= frame.cells;
        scrap_start.push_back(cycle + SCRAP_START);
        scrap_cells.push_back(frame.cells);
        scrap_slow += frame.cells;
        scrap_fast_total += frame.cells;
        held_scrapped[c] += frame.cells;
        frames_scrapped++;
      end else begin
        entry_t entry;
        entry.frame       = frame;
        entry.eof_cycle   = cycle;
        entry.appended    = (writer == 0);
        entry.shown_bytes = -1;
        queue[c].push_back(entry);
        if (writer == 1) begin
          wr1_pending.push_back(frame.id);
          wr1_pending_eof.push_back(cycle);
        end
        frames_written++;
      end
      return "";
    endfunction

    // One cycle of the slow scrap release
    function void tick(int cycle);
      if (scrap_start.size() != 0 && scrap_start[0] <= cycle) begin
        scrap_cells[0]--;
        scrap_slow--;
        scrap_slow_total++;
        if (scrap_cells[0] == 0) begin
          void'(scrap_cells.pop_front());
          void'(scrap_start.pop_front());
        end
      end
    endfunction

    // WRITER-1 APPEND EVENT
    function string wr1_append(int cls, int bytes, int cycle);
      int id;
      if (wr1_pending.size() == 0) begin
        return $sformatf("o_wr1_append class %0d with no writer-1 frame ended", cls);
      end
      id = wr1_pending.pop_front();
      if (cycle - wr1_pending_eof[0] > wr1_append_latency) wr1_append_latency = cycle - wr1_pending_eof[0];
      void'(wr1_pending_eof.pop_front());
      foreach (queue[cls][i]) begin
        if (queue[cls][i].frame.id == id) begin
          if (frame_bytes(queue[cls][i].frame) != bytes) begin
            return $sformatf("o_wr1_append class %0d bytes %0d, expected %0d", cls, bytes,
                             frame_bytes(queue[cls][i].frame));
          end
          queue[cls][i].appended = 1'b1;
          wr1_appended++;
          return "";
        end
      end
      return $sformatf("o_wr1_append class %0d, expected the frame %0d of another class (EOF order)",
                       cls, id);
    endfunction

    // DEQUEUE
    function string command(int cls, int shown_bytes);
      entry_t entry;
      if (queue[cls].size() == 0) return $sformatf("dequeue of class %0d accepted with no frame", cls);
      entry = queue[cls].pop_front();
      if (!entry.appended) return $sformatf("dequeue of class %0d accepted before its append", cls);
      entry.shown_bytes = shown_bytes;
      reading.push_back(entry);
      return "";
    endfunction

    // READ BEAT
    function string read(gtm_beat_t beat);
      entry_t    entry;
      gtm_beat_t want;
      int        valid_bytes;
      if (reading.size() == 0) return "o_rd_valid with no frame dequeued";
      entry = reading[0];
      want  = make_beat(entry.frame, read_index);
      if (beat.sof != want.sof || beat.eof != want.eof || beat.cls != want.cls
          || beat.nbytes != want.nbytes) begin
        return $sformatf({"read beat %0d of frame %0d (class %0d, %0d cells):",
                          " sof %0d eof %0d cls %0d nbytes %0d, expected %0d %0d %0d %0d"},
                         read_index, entry.frame.id, entry.frame.cls, entry.frame.cells, beat.sof, beat.eof,
                         beat.cls, beat.nbytes, want.sof, want.eof, want.cls, want.nbytes);
      end
      if (beat.eof && beat.err != want.err) begin
        return $sformatf("frame %0d read with err %0d, expected %0d", entry.frame.id, beat.err, want.err);
      end
      valid_bytes = int'(want.nbytes) + 1;
      for (int b = 0; b < valid_bytes; b++) begin
        if (beat.data[b*8+:8] != want.data[b*8+:8]) begin
          return $sformatf("frame %0d beat %0d byte %0d is %02h, expected %02h", entry.frame.id,
                           read_index, b, beat.data[b*8+:8], want.data[b*8+:8]);
        end
      end
      free++;
      held[entry.frame.cls]--;
      read_total++;
      read_class[entry.frame.cls]++;
      cells_read++;
      read_index++;
      if (read_index == entry.frame.cells) begin
        if (entry.shown_bytes != frame_bytes(entry.frame)) begin
          return $sformatf("frame %0d of class %0d: o_head_bytes showed %0d at its dequeue, frame has %0d",
                           entry.frame.id, entry.frame.cls, entry.shown_bytes, frame_bytes(entry.frame));
        end
        if (entry.frame.err) wr1_err_read++;
        void'(reading.pop_front());
        read_index = 0;
        frames_read++;
      end
      return "";
    endfunction

    // QUERIES
    function int frames_waiting(int cls);
      return queue[cls].size();
    endfunction

    // A frame the pool must show: ended, appended if from writer 1
    function bit head_ready(int cls);
      return queue[cls].size() != 0 && queue[cls][0].appended;
    endfunction

    function int head_bytes(int cls);
      return frame_bytes(queue[cls][0].frame);
    endfunction

    function int head_eof_cycle(int cls);
      return queue[cls][0].eof_cycle;
    endfunction

    // EOF cycle of the oldest writer-1 frame not yet appended, -1 if none
    function int wr1_oldest_eof();
      return (wr1_pending_eof.size() != 0) ? wr1_pending_eof[0] : -1;
    endfunction

    function int pending_frames();
      int n = reading.size();
      foreach (queue[c]) n += queue[c].size();
      return n;
    endfunction

    function int wr1_open_count();
      int n = 0;
      foreach (wr1_open[c]) n += int'(wr1_open[c]);
      return n;
    endfunction

    function int wr0_resv();
      return wr0_open ? frame_cells - wr0_written : 0;
    endfunction

    function int held_total();
      int n = 0;
      foreach (held[c]) n += held[c];
      return n;
    endfunction

    // Cells the pool holds in neither the free count nor a class: errored
    // frames not yet released (slowest case) and cells in the read pipeline
    function int transit_max();
      return scrap_slow + POOL_RD_LAT + 1;
    endfunction
  endclass

endpackage
