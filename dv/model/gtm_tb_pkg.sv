// Testbench types, frame builders and PFC helpers shared by the BFMs and the model.
package gtm_tb_pkg;
  import gtm_pkg::*;

  // PORTS AND DIRECTIONS
  localparam int PORT_LOCAL = 0;
  localparam int PORT_SPAN = 1;
  localparam int DIR_L2S = 0;  // received on local, sent on span
  localparam int DIR_S2L = 1;
  localparam int NUM_PRIOS = 8;
  localparam int UNTAGGED = 8;  // generator queue of untagged frames

  // TIME
  localparam real CYCLE_NS = 2.5;
  localparam real KM_CYCLES = 1960.0;  // 4.9 us of fiber at 2.5 ns
  localparam int PAUSE_REACT_CYCLES = 32;
  localparam logic [15:0] ETYPE_TB = 16'h88B5;
  localparam int TB_HDR_BYTES = 10;

  function automatic real rate_gbps(gtm_rate_e rate);
    case (rate)
      RATE_25G: return 25.0;
      RATE_50G: return 50.0;
      default:  return 100.0;
    endcase
  endfunction

  // Bytes a port moves per core cycle
  function automatic real bytes_per_cycle(gtm_rate_e rate);
    return rate_gbps(rate) * CYCLE_NS / 8.0;
  endfunction

  // 512 bit times in core cycles
  function automatic real quantum_cycles(gtm_rate_e rate);
    return 512.0 / rate_gbps(rate) / CYCLE_NS;
  endfunction

  function automatic real wire_cycles(int len, gtm_rate_e rate);
    return real'(len + WIRE_OVERHEAD_BYTES) / bytes_per_cycle(rate);
  endfunction

  function automatic int cells_of(int len);
    return (len + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int record_of(int len);
    return RECORD_HDR_BYTES + ((len + 7) / 8) * 8;
  endfunction

  // ERRORS
  int    error_count = 0;
  string first_error = "";
  longint now = 0;  // core cycles since time zero, advanced by tb_top

  int    kinds_seen[string];  // errors shown per kind, keyed by the start of the message

  // Shows the first few errors of every kind, so a flood of one kind hides no other
  function automatic void tb_error(string message);
    string kind = "";
    // The kind is the message's start with its digits left out, so one check
    // with changing numbers counts as one kind
    for (int i = 0; i < message.len() && kind.len() < 24; i++)
      if (!(message[i] inside {["0":"9"]})) kind = {kind, message.substr(i, i)};
    if (error_count == 0) first_error = message;
    error_count++;
    if (!kinds_seen.exists(kind)) kinds_seen[kind] = 0;
    if (kinds_seen[kind] < 3 && kinds_seen.num() <= 40) begin
      kinds_seen[kind]++;
      $display("[%0d] ERROR %s", now, message);
    end
  endfunction

  // FRAME
  class gtm_frame;
    byte unsigned data[$];
    bit           err;
    int           prio = -1;  // wire PCP, -1 untagged
    int           cls = -1;   // class the model assigns
    int           dir = -1;
    int unsigned  seq;
    longint       not_before;
    longint       sof_cycle;
    longint       eof_cycle;

    function int len();
      return data.size();
    endfunction

    function gtm_frame copy();
      gtm_frame f = new();
      f.data       = data;
      f.err        = err;
      f.prio       = prio;
      f.cls        = cls;
      f.dir        = dir;
      f.seq        = seq;
      f.not_before = not_before;
      f.sof_cycle  = sof_cycle;
      f.eof_cycle  = eof_cycle;
      return f;
    endfunction

    function logic [15:0] get16(int offset);
      if (offset + 1 >= data.size()) return 16'hxxxx;
      return {data[offset], data[offset+1]};
    endfunction

    function logic [47:0] get48(int offset);
      logic [47:0] value = '0;
      for (int i = 0; i < 6; i++) value = {value[39:0], data[offset+i]};
      return value;
    endfunction

    function string hex();
      string s = "";
      foreach (data[i]) s = {s, $sformatf("%02x", data[i])};
      return s;
    endfunction
  endclass

  // TRANSMIT PORT TIMELINE
  // Running counts of one transmit port for the last HISTORY cycles: cycles
  // without a beat offered, cycles with one, and wire bytes taken. The pause
  // reaction is measured on them at line rate, so cycles the MAC spends
  // below its line rate are not counted against the block.
  class gtm_port_timeline;
    localparam int HISTORY = 1 << 16;
    longint cycle_at[HISTORY];
    longint idle_sum[HISTORY];
    longint offer_sum[HISTORY];
    longint wire_sum[HISTORY];
    longint idle = 0;
    longint offered = 0;
    longint taken = 0;

    function new();
      foreach (cycle_at[i]) cycle_at[i] = -1;
    endfunction

    function void sample(longint cycle, bit valid, int taken_bytes);
      int slot = int'(cycle % HISTORY);
      if (valid) offered++;
      else idle++;
      taken += taken_bytes;
      cycle_at[slot]  = cycle;
      idle_sum[slot]  = idle;
      offer_sum[slot] = offered;
      wire_sum[slot]  = taken;
    endfunction

    // Line-rate cycles from the end of cycle t0 to cycle t1, t1 counted in
    // full: idle cycles count one each, offering cycles only as the wire
    // time of the bytes taken in them. A window outside the history counts
    // every cycle.
    function real line_cycles(longint t0, longint t1, gtm_rate_e rate);
      int  first = int'(t0 % HISTORY);
      int  last = int'((t1 - 1) % HISTORY);
      real idle_cycles;
      real offer_cycles;
      real taken_cycles;
      if (t1 <= t0 + 1) return real'(t1 - t0);
      if (t0 < 0 || cycle_at[first] != t0 || cycle_at[last] != t1 - 1) return real'(t1 - t0);
      idle_cycles  = real'(idle_sum[last] - idle_sum[first]);
      offer_cycles = real'(offer_sum[last] - offer_sum[first]);
      taken_cycles = real'(wire_sum[last] - wire_sum[first]) / bytes_per_cycle(rate);
      return 1.0 + idle_cycles + ((taken_cycles < offer_cycles) ? taken_cycles : offer_cycles);
    endfunction
  endclass

  function automatic bit same_bytes(gtm_frame a, gtm_frame b);
    if (a.data.size() != b.data.size()) return 1'b0;
    foreach (a.data[i]) if (a.data[i] != b.data[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void put48(gtm_frame f, logic [47:0] value);
    for (int i = 5; i >= 0; i--) f.data.push_back(value[i*8+:8]);
  endfunction

  function automatic void put16(gtm_frame f, logic [15:0] value);
    f.data.push_back(value[15:8]);
    f.data.push_back(value[7:0]);
  endfunction

  // LANE TAGS
  // With lane_tags set, every 8-byte lane of a data frame from lane 4 on (past
  // the testbench header) names its frame and its own offset, so a frame read
  // back from HBM shows which frames' lanes it holds.
  localparam int LANE_TAG_FIRST = 4;
  localparam logic [7:0] LANE_TAG_MARK = 8'hA7;

  bit          lane_tags = 1'b0;
  int unsigned lane_tag_run = 0;  // changed at each reset of a test, so older lanes show

  function automatic logic [63:0] lane_tag(int unsigned run, int unsigned seq, int lane);
    logic [63:0] tag;
    tag[7:0]   = LANE_TAG_MARK;
    tag[15:8]  = 8'(run);
    tag[39:16] = 24'(seq);
    tag[55:40] = 16'(lane);
    tag[63:56] = tag[7:0] ^ tag[15:8] ^ tag[23:16] ^ tag[31:24] ^ tag[39:32] ^ tag[47:40]
                 ^ tag[55:48] ^ 8'h5D;
    return tag;
  endfunction

  function automatic bit lane_tag_decode(logic [63:0] value, output int unsigned run,
                                         output int unsigned seq, output int lane);
    run  = int'(value[15:8]);
    seq  = int'(value[39:16]);
    lane = int'(value[55:40]);
    return value == lane_tag(run, seq, lane);
  endfunction

  // DATA FRAMES
  // A data frame carries a testbench header after the EtherType: magic, direction,
  // priority, sequence and length, so every transmitted frame names its origin.
  function automatic gtm_frame make_data_frame(int dir, int unsigned seq, int len, int prio);
    gtm_frame f = new();
    f.dir  = dir;
    f.seq  = seq;
    f.prio = prio;
    put48(f, {40'h02_00_00_00_00, 8'(8'h10 + dir)});
    put48(f, {40'h02_00_00_00_00, 8'(8'h20 + dir)});
    if (prio >= 0) begin
      put16(f, ETYPE_VLAN);
      put16(f, {3'(prio), 1'b0, 12'h00A});
    end
    put16(f, ETYPE_TB);
    f.data.push_back(8'h47);
    f.data.push_back(8'h54);
    f.data.push_back(8'(dir));
    f.data.push_back(8'(prio));
    for (int i = 3; i >= 0; i--) f.data.push_back(seq[i*8+:8]);
    put16(f, 16'(len));
    while (f.data.size() < len) begin
      int          offset = f.data.size();
      logic [63:0] tag = lane_tag(lane_tag_run, seq, offset / 8);
      if (lane_tags && offset >= 8 * LANE_TAG_FIRST) f.data.push_back(tag[8*(offset%8)+:8]);
      else f.data.push_back(8'(seq * 7 + offset * 13));
    end
    while (f.data.size() > len) void'(f.data.pop_back());
    return f;
  endfunction

  // Returns 1 and the origin of a testbench data frame
  function automatic bit decode_data_frame(gtm_frame f, output int dir, output int unsigned seq);
    int offset = 12;
    dir = -1;
    seq = 0;
    if (f.len() < 32) return 1'b0;
    if (f.get16(offset) == ETYPE_VLAN) offset += 4;
    if (f.get16(offset) != ETYPE_TB) return 1'b0;
    offset += 2;
    if (f.data[offset] != 8'h47 || f.data[offset+1] != 8'h54) return 1'b0;
    dir = int'(f.data[offset+2]);
    seq = {f.data[offset+4], f.data[offset+5], f.data[offset+6], f.data[offset+7]};
    return 1'b1;
  endfunction

  function automatic bit is_mac_control(gtm_frame f);
    return f.len() >= 14 && f.get16(12) == ETYPE_MAC_CONTROL;
  endfunction

  // PFC FRAMES
  typedef struct {
    logic [47:0]      dst;
    logic [47:0]      src;
    logic [15:0]      opcode;
    logic [7:0]       enable;
    logic [7:0][15:0] times;
    bit               pad_zero;
    bit               reserved_zero;
  } pfc_fields_t;

  typedef struct {
    longint           cycle;
    logic [7:0]       enable;
    logic [7:0][15:0] times;
  } pfc_sent_t;

  function automatic gtm_frame make_pfc(logic [47:0] src, logic [7:0] enable,
                                        logic [7:0][15:0] times);
    gtm_frame f = new();
    put48(f, PFC_DST_MAC);
    put48(f, src);
    put16(f, ETYPE_MAC_CONTROL);
    put16(f, OPCODE_PFC);
    put16(f, {8'h00, enable});
    for (int p = 0; p < NUM_PRIOS; p++) put16(f, times[p]);
    while (f.data.size() < MIN_FRAME_BYTES) f.data.push_back(8'h00);
    return f;
  endfunction

  function automatic pfc_fields_t decode_pfc(gtm_frame f);
    pfc_fields_t fields;
    fields.dst           = f.get48(0);
    fields.src           = f.get48(6);
    fields.opcode        = f.get16(14);
    fields.reserved_zero = (f.len() > 16) && (f.data[16] == 8'h00);
    fields.enable        = (f.len() > 17) ? f.data[17] : 8'h00;
    fields.pad_zero      = 1'b1;
    for (int p = 0; p < NUM_PRIOS; p++) fields.times[p] = f.get16(18 + 2 * p);
    for (int i = 34; i < f.len(); i++) if (f.data[i] != 8'h00) fields.pad_zero = 1'b0;
    return fields;
  endfunction

  function automatic string pfc_key(logic [47:0] src, logic [7:0] enable,
                                    logic [7:0][15:0] times);
    string key = $sformatf("%012x_%02x", src, enable);
    for (int p = 0; p < NUM_PRIOS; p++) key = {key, $sformatf("_%04x", times[p])};
    return key;
  endfunction

  // SCAPY REFERENCE FRAMES
  // Frames from the generated case file, keyed by source, enable vector and times.
  gtm_frame pfc_ref[string];
  gtm_frame ctl_ref[$];  // other MAC control frames of the file, in file order

  function automatic gtm_frame frame_from_hex(string line);
    gtm_frame f = new();
    for (int i = 0; i + 1 < line.len(); i += 2) begin
      string two = line.substr(i, i + 1);
      f.data.push_back(8'(two.atohex()));
    end
    return f;
  endfunction

  // Returns the number of frames read, or -1 when the file cannot be opened
  function automatic int load_pfc_cases(string path);
    int    fd;
    int    count = 0;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while (!$feof(fd)) begin
      gtm_frame    f;
      pfc_fields_t fields;
      line = "";
      void'($fgets(line, fd));
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r"
                                || line[line.len()-1] == " "))
        line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      f = frame_from_hex(line);
      count++;
      fields = decode_pfc(f);
      if (is_mac_control(f) && fields.opcode == OPCODE_PFC && fields.dst == PFC_DST_MAC)
        pfc_ref[pfc_key(fields.src, fields.enable, fields.times)] = f;
      else
        ctl_ref.push_back(f);
    end
    $fclose(fd);
    return count;
  endfunction

endpackage
