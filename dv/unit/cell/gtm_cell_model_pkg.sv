// Transaction-level model of one cell pool: per-class frame queues and cell accounting.
package gtm_cell_model_pkg;
  import gtm_pkg::*;

  typedef struct {
    int id;
    int cls;
    int cells;
    int last_nbytes;  // bytes in the last cell minus one
    bit err;
    int writer;
  } frame_t;

  // Payload of one beat, a function of the frame and the beat index only
  function automatic logic [DATA_W-1:0] beat_data(int id, int index);
    logic [DATA_W-1:0] data;
    int unsigned       x;
    for (int w = 0; w < DATA_W / 32; w++) begin
      x = (id * 32'h9E37_79B1) ^ (index * 32'h85EB_CA77) ^ (w * 32'hC2B2_AE3D);
      x = x ^ (x >> 15);
      x = x * 32'h2C1B_3C6D;
      x = x ^ (x >> 12);
      data[w*32+:32] = x;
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
    beat.epoch  = 1'b0;
    beat.data   = beat_data(frame.id, index);
    return beat;
  endfunction

  function automatic int frame_bytes(frame_t frame);
    return (frame.cells - 1) * BEAT_BYTES + frame.last_nbytes + 1;
  endfunction

  class cell_model;
    int num_cells;
    int frame_cells;

    frame_t queue[NUM_CLASSES][$];  // appended frames not yet commanded
    frame_t commanded[$];           // commanded frames in read order
    frame_t wr1_appends[NUM_CLASSES][$];  // writer-1 frames awaiting o_wr1_append
    int     held[NUM_CLASSES];      // cells written and not read or released
    int     open_cells[2];          // cells of each writer's open frame
    bit     open[2];
    int     open_cls[2];
    bit     wr1_open[NUM_CLASSES];  // writer 1 keeps one open frame per class
    int     wr1_next_index[NUM_CLASSES];

    // reader state
    bit     reading;
    frame_t cur;
    int     cur_index;

    // statistics
    int frames_written;
    int frames_scrapped;
    int frames_read;
    int cells_read;
    int wr1_appended;

    int tails;  // pre-allocated tail cells, side tails included in pool B

    function new(int num_cells, int frame_cells, int tails = NUM_CLASSES);
      this.num_cells   = num_cells;
      this.frame_cells = frame_cells;
      this.tails       = tails;
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue[c].delete();
        wr1_appends[c].delete();
        held[c]           = 0;
        wr1_open[c]       = 0;
        wr1_next_index[c] = 0;
      end
      commanded.delete();
      open       = '{0, 0};
      open_cells = '{0, 0};
      open_cls   = '{0, 0};
      reading    = 0;
      cur_index  = 0;
    endfunction

    // WRITES
    // Called for every beat the pool accepts. Returns an error text or "".
    function string write(int writer, frame_t frame, int index);
      if (writer == 1) begin
        if (index == 0 && wr1_open[frame.cls]) begin
          return $sformatf("writer 1 SOF of class %0d inside a frame of that class", frame.cls);
        end
        if (index != 0 && (!wr1_open[frame.cls] || wr1_next_index[frame.cls] != index)) begin
          return $sformatf("writer 1 beat %0d of class %0d out of order", index, frame.cls);
        end
        wr1_open[frame.cls]       = (index != frame.cells - 1);
        wr1_next_index[frame.cls] = index + 1;
        held[frame.cls]++;
        if (index == frame.cells - 1) begin
          queue[frame.cls].push_back(frame);
          wr1_appends[frame.cls].push_back(frame);
          frames_written++;
        end
        return "";
      end
      if (index == 0) begin
        if (open[writer]) return $sformatf("writer %0d SOF inside a frame", writer);
        open[writer]       = 1;
        open_cls[writer]   = frame.cls;
        open_cells[writer] = 0;
      end
      open_cells[writer]++;
      held[frame.cls]++;
      if (index == frame.cells - 1) begin
        open[writer]       = 0;
        open_cells[writer] = 0;
        if (writer == 0 && frame.err) begin
          held[frame.cls] -= frame.cells;
          frames_scrapped++;
        end else begin
          queue[frame.cls].push_back(frame);
          frames_written++;
        end
      end
      return "";
    endfunction

    function string wr1_append(int cls, int bytes);
      frame_t exp;
      if (wr1_appends[cls].size() == 0) return $sformatf("unexpected o_wr1_append of class %0d", cls);
      exp = wr1_appends[cls].pop_front();
      wr1_appended++;
      if (exp.cls != cls || frame_bytes(exp) != bytes) begin
        return $sformatf("o_wr1_append class %0d bytes %0d, expected class %0d bytes %0d",
                         cls, bytes, exp.cls, frame_bytes(exp));
      end
      return "";
    endfunction

    // Frames of a class that have been written and not yet commanded
    function int frames_waiting(int cls);
      return queue[cls].size();
    endfunction

    // Client bytes of the oldest frame of a class not yet commanded
    function int head_bytes(int cls);
      if (queue[cls].size() == 0) return -1;
      return frame_bytes(queue[cls][0]);
    endfunction

    // READS
    function string command(int cls);
      if (queue[cls].size() == 0) return $sformatf("command for class %0d with no frame", cls);
      commanded.push_back(queue[cls].pop_front());
      return "";
    endfunction

    function string read(gtm_beat_t beat);
      gtm_beat_t exp;
      if (!reading) begin
        if (commanded.size() == 0) return "beat with no commanded frame";
        cur       = commanded.pop_front();
        cur_index = 0;
        reading   = 1;
      end
      exp = make_beat(cur, cur_index);
      if (beat.sof !== exp.sof || beat.eof !== exp.eof || beat.cls !== exp.cls
          || beat.nbytes !== exp.nbytes || (beat.eof && beat.err !== exp.err)
          || beat.data !== exp.data) begin
        return $sformatf("frame %0d class %0d beat %0d: got sof %0d eof %0d cls %0d nbytes %0d err %0d data %h..., expected sof %0d eof %0d cls %0d nbytes %0d err %0d data %h...",
                         cur.id, cur.cls, cur_index, beat.sof, beat.eof, beat.cls, beat.nbytes,
                         beat.err, beat.data[31:0], exp.sof, exp.eof, exp.cls, exp.nbytes,
                         exp.err, exp.data[31:0]);
      end
      held[cur.cls]--;
      cells_read++;
      cur_index++;
      if (cur_index == cur.cells) begin
        reading = 0;
        frames_read++;
      end
      return "";
    endfunction

    // OCCUPANCY
    // Exact once the pool is idle and every release has landed
    function int free_cells();
      int total = 0;
      foreach (held[c]) total += held[c];
      return num_cells - tails - total;
    endfunction

    function int ingress_resv();
      return open[0] ? frame_cells - open_cells[0] : 0;
    endfunction

    function int avail(int ext_resv);
      return free_cells() - ingress_resv() - ext_resv;
    endfunction

    function int pending_frames();
      int total = commanded.size() + (reading ? 1 : 0);
      foreach (queue[c]) total += queue[c].size();
      return total;
    endfunction
  endclass

endpackage
