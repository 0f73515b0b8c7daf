// AXI4 slave model of the HBM controller with random latency and errors.
module gtm_hbm_slave #(
  parameter int ADDR_W = 40,
  parameter int DATA_W = 512,
  parameter int ID_W = 6
) (
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_awvalid,
  output logic                o_awready,
  input  logic [ID_W-1:0]     i_awid,
  input  logic [ADDR_W-1:0]   i_awaddr,
  input  logic [7:0]          i_awlen,
  input  logic [2:0]          i_awsize,
  input  logic [1:0]          i_awburst,
  input  logic                i_wvalid,
  output logic                o_wready,
  input  logic [DATA_W-1:0]   i_wdata,
  input  logic [DATA_W/8-1:0] i_wstrb,
  input  logic                i_wlast,
  output logic                o_bvalid,
  input  logic                i_bready,
  output logic [ID_W-1:0]     o_bid,
  output logic [1:0]          o_bresp,
  input  logic                i_arvalid,
  output logic                o_arready,
  input  logic [ID_W-1:0]     i_arid,
  input  logic [ADDR_W-1:0]   i_araddr,
  input  logic [7:0]          i_arlen,
  input  logic [2:0]          i_arsize,
  input  logic [1:0]          i_arburst,
  output logic                o_rvalid,
  input  logic                i_rready,
  output logic [ID_W-1:0]     o_rid,
  output logic [DATA_W-1:0]   o_rdata,
  output logic [1:0]          o_rresp,
  output logic                o_rlast
);

  localparam int STRB_W = DATA_W / 8;
  localparam int BURST_BEATS = 4;
  localparam int BURST_LEN = BURST_BEATS - 1;
  localparam int BEAT_SIZE = $clog2(STRB_W);
  localparam int BURST_BYTES = BURST_BEATS * STRB_W;
  localparam int PAGE_BYTES = 4096;
  localparam int MAX_READS = 64;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    longint          due;
    logic [1:0]      resp;
    bit              garbage;
  } read_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
  } aw_t;

  typedef struct packed {
    logic [BURST_BEATS-1:0][DATA_W-1:0] data;
    logic [BURST_BEATS-1:0][STRB_W-1:0] strb;
  } wburst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    longint          due;
    logic [1:0]      resp;
  } bresp_t;

  // SETTINGS (written by the tasks only)
  int          lat_min = 40;
  int          lat_max = 200;
  int          bp_percent = 0;
  int unsigned seed_value = 1;
  int          seed_gen = 0;
  int          rd_err_req = 0;
  logic [1:0]  rd_err_resp = RESP_SLVERR;
  bit          rd_err_garbage = 1'b0;
  int          wr_err_req = 0;

  // COUNTERS (read by the tests)
  longint unsigned bytes_written = 0;
  int unsigned     write_bursts = 0;
  int unsigned     full_write_bursts = 0;
  int unsigned     write_errors = 0;
  int unsigned     read_bursts = 0;
  int unsigned     read_errors = 0;
  int unsigned     outstanding_reads = 0;
  int unsigned     max_outstanding_reads = 0;

  // STATE
  data_t       mem[addr_t];  // by beat address
  int unsigned rng = 1;
  int          seed_seen = 0;
  int          rd_err_used = 0;
  int          wr_err_used = 0;
  longint      cycle = 0;
  longint      last_b_due = 0;
  aw_t         aw_q[$];
  wburst_t     w_q[$];
  wburst_t     w_cur;
  int          w_beat = 0;
  bresp_t      b_q[$];
  read_t       rd_q[$];
  bit          r_active = 1'b0;
  read_t       r_cur;
  data_t       r_data[BURST_BEATS];
  int          r_beat = 0;

  // TEST CONTROL
  task automatic set_latency(input int min_cycles, input int max_cycles);
    lat_min = min_cycles;
    lat_max = (max_cycles < min_cycles) ? min_cycles : max_cycles;
  endtask

  task automatic set_backpressure(input int percent);
    bp_percent = percent;
  endtask

  task automatic set_seed(input int seed);
    seed_value = int'(seed);
    seed_gen++;
  endtask

  task automatic inject_read_error(input int count, input logic [1:0] resp, input bit garbage);
    rd_err_req += count;
    rd_err_resp = resp;
    rd_err_garbage = garbage;
  endtask

  task automatic inject_write_error(input int count);
    wr_err_req += count;
  endtask

  task automatic preload(input addr_t addr, input data_t data);
    mem[beat_addr(addr)] = data;
  endtask

  function automatic data_t peek(input addr_t addr);
    return mem.exists(beat_addr(addr)) ? mem[beat_addr(addr)] : fill(beat_addr(addr));
  endfunction

  function automatic bit is_written(input addr_t addr);
    return mem.exists(beat_addr(addr));
  endfunction

  // RANDOM WRITE FAILURES AND WRITE RESPONSE BACKPRESSURE
  // A failed write leaves memory as it was. Each block keeps the reset count
  // of its last good write, so a failure over data of an earlier run shows.
  localparam logic [1:0] RESP_DECERR = 2'b11;

  int          wr_fail_percent = 0;
  int          wr_fail_decerr_percent = 0;
  int          b_bp_percent = 0;
  logic [1:0]  wr_fail_code = RESP_SLVERR;
  int unsigned write_fail_slverr = 0;
  int unsigned write_fail_decerr = 0;
  int unsigned write_fail_stale = 0;       // failed writes over data of an earlier run
  int unsigned write_fail_stale_next = 0;  // of them, next to an earlier failed block below
  int unsigned error_responses = 0;        // SLVERR or DECERR handshakes on B
  int unsigned resets_seen = 0;
  int unsigned written_run[addr_t];        // reset count of the last good write of a block
  bit          failed_blocks[addr_t];      // failed block addresses since the last clear

  task automatic set_write_failures(input int percent, input int decerr_percent);
    wr_fail_percent = percent;
    wr_fail_decerr_percent = decerr_percent;
  endtask

  task automatic set_bresp_backpressure(input int percent);
    b_bp_percent = percent;
  endtask

  task automatic clear_write_failures();
    write_fail_slverr = 0;
    write_fail_decerr = 0;
    write_fail_stale = 0;
    write_fail_stale_next = 0;
    error_responses = 0;
    failed_blocks.delete();
  endtask

  function automatic bit stale_block(input addr_t addr);
    addr_t block = addr & ~addr_t'(BURST_BYTES - 1);
    return written_run.exists(block) && written_run[block] != resets_seen;
  endfunction

  // Draws no random number while the mode is off, so other tests keep their stimulus
  function automatic bit random_write_fail(input addr_t addr);
    addr_t block = addr & ~addr_t'(BURST_BYTES - 1);
    if (wr_fail_percent == 0 || int'(next_random() % 100) >= wr_fail_percent) begin
      written_run[block] = resets_seen;
      return 1'b0;
    end
    if (int'(next_random() % 100) < wr_fail_decerr_percent) begin
      wr_fail_code = RESP_DECERR;
      write_fail_decerr++;
    end else begin
      wr_fail_code = RESP_SLVERR;
      write_fail_slverr++;
    end
    if (stale_block(block)) begin
      write_fail_stale++;
      if (failed_blocks.exists(block - addr_t'(BURST_BYTES))) write_fail_stale_next++;
    end
    failed_blocks[block] = 1'b1;
    write_errors++;
    return 1'b1;
  endfunction

  // FAULTS AT ONE BLOCK ADDRESS
  // An armed write fails once, at the next write of its block, and leaves
  // memory as it was. An armed read error stays on its block until cleared,
  // so a block read in two parts fails in both, and its data is returned
  // intact.
  bit          block_wr_armed = 1'b0;
  addr_t       block_wr_addr = '0;
  logic [1:0]  block_wr_resp = RESP_SLVERR;
  int unsigned block_wr_hits = 0;
  int unsigned block_wr_burst = 0;         // write_bursts count of the failed write, from 1
  bit          block_rd_armed = 1'b0;
  addr_t       block_rd_addr = '0;
  logic [1:0]  block_rd_resp = RESP_SLVERR;
  int unsigned block_rd_hits = 0;

  task automatic fail_next_write_at(input addr_t block, input logic [1:0] resp);
    block_wr_armed = 1'b1;
    block_wr_addr = block & ~addr_t'(BURST_BYTES - 1);
    block_wr_resp = resp;
    block_wr_hits = 0;
    block_wr_burst = 0;
  endtask

  task automatic fail_reads_at(input addr_t block, input logic [1:0] resp);
    block_rd_armed = 1'b1;
    block_rd_addr = block & ~addr_t'(BURST_BYTES - 1);
    block_rd_resp = resp;
    block_rd_hits = 0;
  endtask

  task automatic clear_block_faults();
    block_wr_armed = 1'b0;
    block_rd_armed = 1'b0;
  endtask

  function automatic bit block_write_fail(input addr_t addr);
    if (!block_wr_armed || (addr & ~addr_t'(BURST_BYTES - 1)) != block_wr_addr) return 1'b0;
    block_wr_armed = 1'b0;
    block_wr_hits++;
    block_wr_burst = write_bursts + 1;
    write_errors++;
    return 1'b1;
  endfunction

  // A response already offered stays until it is taken
  function automatic bit b_stall();
    if (b_bp_percent == 0 || (o_bvalid && !i_bready)) return 1'b0;
    return (next_random() % 100) < b_bp_percent;
  endfunction

  logic rst_n_last = 1'b1;

  always @(posedge i_clk) begin
    if (i_rst_n && o_bvalid && i_bready && o_bresp[1]) error_responses++;
    if (!i_rst_n && rst_n_last) resets_seen++;
    rst_n_last <= i_rst_n;
  end

  // HELPERS
  function automatic addr_t beat_addr(input addr_t addr);
    return addr & ~addr_t'(STRB_W - 1);
  endfunction

  // Unwritten memory reads as an address pattern, not zeros
  function automatic data_t fill(input addr_t addr);
    data_t value;
    for (int i = 0; i < DATA_W / 64; i++) begin
      value[i*64+:64] = {32'hDEAD_0000 | 32'(i), 32'(addr >> BEAT_SIZE)};
    end
    return value;
  endfunction

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit stall();
    return (next_random() % 100) < int'(bp_percent);
  endfunction

  function automatic longint latency();
    return longint'(lat_min) + longint'(next_random() % int'(lat_max - lat_min + 1));
  endfunction

  function automatic data_t garble(input data_t data);
    data_t noise;
    for (int i = 0; i < DATA_W / 32; i++) begin
      noise[i*32+:32] = next_random();
    end
    return data ^ noise;
  endfunction

  // Random pick among due reads at the head of their ID
  function automatic int pick_read();
    int          ready_idx[$];
    bit [(1<<ID_W)-1:0] seen;
    seen = '0;
    for (int i = 0; i < rd_q.size(); i++) begin
      if (!seen[rd_q[i].id]) begin
        seen[rd_q[i].id] = 1'b1;
        if (rd_q[i].due <= cycle) begin
          ready_idx.push_back(i);
        end
      end
    end
    if (ready_idx.size() == 0) begin
      return -1;
    end
    return ready_idx[next_random() % ready_idx.size()];
  endfunction

  task automatic perform_write();
    aw_t     aw;
    wburst_t burst;
    bresp_t  resp;
    bit      fail;
    bit      random_fail;
    bit      block_fail;
    int      bytes;
    aw = aw_q.pop_front();
    burst = w_q.pop_front();
    fail = (wr_err_used < wr_err_req);
    if (fail) begin
      wr_err_used++;
      write_errors++;
    end
    block_fail = !fail && block_write_fail(aw.addr);
    random_fail = !fail && !block_fail && random_write_fail(aw.addr);
    fail = fail || block_fail || random_fail;
    bytes = 0;
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      addr_t a;
      data_t word;
      a = beat_addr(aw.addr) + addr_t'(beat * STRB_W);
      word = mem.exists(a) ? mem[a] : fill(a);
      for (int b = 0; b < STRB_W; b++) begin
        if (burst.strb[beat][b]) begin
          word[b*8+:8] = burst.data[beat][b*8+:8];
          bytes++;
        end
      end
      if (!fail) begin
        mem[a] = word;
      end
    end
    write_bursts++;
    bytes_written += longint'(bytes);
    if (bytes == BURST_BYTES) begin
      full_write_bursts++;
    end
    resp.id = aw.id;
    resp.resp = !fail ? RESP_OKAY : random_fail ? wr_fail_code : block_fail ? block_wr_resp : RESP_SLVERR;
    resp.due = cycle + latency();
    if (resp.due < last_b_due) begin
      resp.due = last_b_due;
    end
    last_b_due = resp.due;
    b_q.push_back(resp);
  endtask

  task automatic start_read(input int idx);
    r_cur = rd_q[idx];
    rd_q.delete(idx);
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      addr_t a;
      a = beat_addr(r_cur.addr) + addr_t'(beat * STRB_W);
      r_data[beat] = mem.exists(a) ? mem[a] : fill(a);
      if (r_cur.garbage) begin
        r_data[beat] = garble(r_data[beat]);
      end
    end
    r_beat = 0;
    r_active = 1'b1;
    fault_read();
  endtask

  // RECORD FAULTS
  // A fault is aimed by the block header of the data being returned: the
  // header must pass its check and name fault_class, and the first fault_skip
  // such reads are passed over. The last block of a segment is never aimed
  // at, so a test can follow the record into the next block at the next
  // address. A header fault stays on its block address for every later read,
  // so a block read in two parts still shows it when its first lane is
  // parsed.
  localparam int LANE_BITS = 64;
  localparam int BEAT_LANES = DATA_W / LANE_BITS;
  localparam int BLOCK_LANES = BURST_BYTES / 8;
  localparam int SEG_BLOCKS = 256;
  localparam int RECORD_LEN_MIN = 60;
  localparam int RECORD_LEN_MAX = 9212;
  localparam int FAULT_NONE = 0;
  localparam int FAULT_FIRST_FLIP = 1;   // bits flipped in the record header at the first lane
  localparam int FAULT_FIRST_CLASS = 2;  // a well-formed header of the next class at that lane
  localparam int FAULT_LAST_SLVERR = 3;  // SLVERR on the last beat, data intact

  int          fault_kind = FAULT_NONE;
  int          fault_class = 0;
  int          fault_skip = 0;
  int          fault_first = 0;          // first lane the block must have, 0 for any
  logic [63:0] fault_mask = '0;
  int          fault_len_max = 0;        // longest frame of a lane 31 header for SLVERR

  int unsigned fault_seen = 0;           // reads of good blocks of the class
  int unsigned fault_hits = 0;           // reads altered
  addr_t       fault_addr = '0;          // block aimed at
  int          fault_lane = 0;           // lane of the record header aimed at
  logic [63:0] fault_header = '0;        // that header as written
  bit          fault_last_beat = 1'b0;   // the burst being returned ends with SLVERR

  task automatic aim_first_header(input int kind, input int cls, input int skip, input int first,
                                  input logic [63:0] mask);
    fault_kind = kind;
    fault_class = cls;
    fault_skip = skip;
    fault_first = first;
    fault_mask = mask;
    fault_seen = 0;
    fault_hits = 0;
  endtask

  task automatic aim_last_beat_error(input int cls, input int skip, input int len_max);
    fault_kind = FAULT_LAST_SLVERR;
    fault_class = cls;
    fault_skip = skip;
    fault_len_max = len_max;
    fault_seen = 0;
    fault_hits = 0;
  endtask

  function automatic logic [63:0] peek_lane(input addr_t block, input int lane);
    data_t beat;
    beat = peek(block + addr_t'((lane / BEAT_LANES) * STRB_W));
    return beat[(lane % BEAT_LANES)*LANE_BITS+:LANE_BITS];
  endfunction

  function automatic bit block_header_ok(input logic [63:0] head);
    return head[63:47] == (head[16:0] ^ head[33:17] ^ {4'b0, head[46:34]} ^ 17'h15A5A);
  endfunction

  function automatic logic [15:0] record_check(input logic [63:0] head);
    return head[15:0] ^ head[31:16] ^ head[47:32] ^ 16'hA5C3;
  endfunction

  function automatic bit record_header_ok(input logic [63:0] head, input int cls);
    return head[63:48] == record_check(head) && int'(head[16:14]) == cls
           && int'(head[13:0]) >= RECORD_LEN_MIN && int'(head[13:0]) <= RECORD_LEN_MAX;
  endfunction

  function automatic logic [63:0] record_header(input int len, input int cls);
    logic [63:0] head;
    head = '0;
    head[13:0] = 14'(len);
    head[16:14] = 3'(cls);
    head[63:48] = record_check(head);
    return head;
  endfunction

  function automatic logic [63:0] read_lane(input int lane);
    return r_data[lane/BEAT_LANES][(lane%BEAT_LANES)*LANE_BITS+:LANE_BITS];
  endfunction

  function automatic void write_lane(input int lane, input logic [63:0] value);
    r_data[lane/BEAT_LANES][(lane%BEAT_LANES)*LANE_BITS+:LANE_BITS] = value;
  endfunction

  function automatic void alter_first(input int first);
    logic [63:0] head;
    head = read_lane(first);
    if (fault_kind == FAULT_FIRST_FLIP) write_lane(first, head ^ fault_mask);
    else write_lane(first, record_header(int'(head[13:0]), (fault_class + 1) % 8));
    fault_hits++;
  endfunction

  // Lane 31 holds a record header when the chain of headers from the first
  // lane reaches it
  function automatic bit header_at_last_lane(input int first, output logic [63:0] head);
    int lane;
    lane = first;
    head = '0;
    while (lane > 0 && lane < BLOCK_LANES) begin
      head = read_lane(lane);
      if (!record_header_ok(head, fault_class)) return 1'b0;
      if (lane == BLOCK_LANES - 1) return 1'b1;
      lane += 1 + (int'(head[13:0]) + 7) / 8;
    end
    return 1'b0;
  endfunction

  function automatic void fault_read();
    logic [63:0] block_head;
    logic [63:0] head;
    int          first;
    fault_last_beat = 1'b0;
    if (fault_kind == FAULT_NONE) return;
    block_head = read_lane(0);
    if (!block_header_ok(block_head) || int'(block_head[2:0]) != fault_class) return;
    first = int'(block_head[15:11]);
    if (fault_hits > 0) begin
      if (fault_kind != FAULT_LAST_SLVERR && beat_addr(r_cur.addr) == fault_addr && first != 0)
        alter_first(first);
      return;
    end
    fault_seen++;
    if (fault_seen <= fault_skip) return;
    if ((r_cur.addr / BURST_BYTES) % SEG_BLOCKS == SEG_BLOCKS - 1) return;
    if (fault_kind == FAULT_LAST_SLVERR) begin
      if (!header_at_last_lane(first, head) || int'(head[13:0]) > fault_len_max) return;
      fault_addr = beat_addr(r_cur.addr);
      fault_lane = BLOCK_LANES - 1;
      fault_header = head;
      fault_last_beat = 1'b1;
      fault_hits++;
      read_errors++;
    end else if (first != 0 && (fault_first == 0 || first == fault_first)) begin
      fault_addr = beat_addr(r_cur.addr);
      fault_lane = first;
      fault_header = read_lane(first);
      alter_first(first);
    end
  endfunction

  // CHANNEL PROCESS
  always @(posedge i_clk) begin
    cycle++;
    if (seed_gen != seed_seen) begin
      seed_seen = seed_gen;
      rng = (seed_value == 0) ? 32'h1234_5678 : seed_value;
    end

    if (!i_rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      rd_q.delete();
      w_beat = 0;
      r_active = 1'b0;
      r_beat = 0;
      outstanding_reads = 0;
      last_b_due = 0;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
      o_rvalid <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
      o_rlast <= 1'b0;
    end else begin
      // ACCEPTED TRANSFERS
      if (i_awvalid && o_awready) begin
        aw_q.push_back('{id: i_awid, addr: i_awaddr});
      end

      if (i_wvalid && o_wready) begin
        if (w_beat < BURST_BEATS) begin
          w_cur.data[w_beat] = i_wdata;
          w_cur.strb[w_beat] = i_wstrb;
        end
        w_beat++;
        if (i_wlast) begin
          w_q.push_back(w_cur);
          w_cur = '0;
          w_beat = 0;
        end
      end

      if (o_bvalid && i_bready) begin
        void'(b_q.pop_front());
      end

      if (i_arvalid && o_arready) begin
        read_t rd;
        rd.id = i_arid;
        rd.addr = i_araddr;
        rd.due = cycle + latency();
        rd.resp = RESP_OKAY;
        rd.garbage = 1'b0;
        if (rd_err_used < rd_err_req) begin
          rd_err_used++;
          read_errors++;
          rd.resp = rd_err_resp;
          rd.garbage = rd_err_garbage;
        end else if (block_rd_armed && (i_araddr & ~addr_t'(BURST_BYTES - 1)) == block_rd_addr) begin
          block_rd_hits++;
          read_errors++;
          rd.resp = block_rd_resp;
        end
        rd_q.push_back(rd);
        read_bursts++;
        outstanding_reads++;
        if (outstanding_reads > max_outstanding_reads) begin
          max_outstanding_reads = outstanding_reads;
        end
      end

      if (o_rvalid && i_rready) begin
        r_beat++;
        if (r_beat == BURST_BEATS) begin
          r_active = 1'b0;
          outstanding_reads--;
        end
      end

      // WRITES TAKE EFFECT ONCE ADDRESS AND DATA ARE BOTH IN
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        perform_write();
      end

      // READY OUTPUTS
      o_awready <= !stall();
      o_wready <= !stall();
      o_arready <= !stall();

      // WRITE RESPONSES
      if (b_q.size() > 0 && b_q[0].due <= cycle && !b_stall()) begin
        o_bvalid <= 1'b1;
        o_bid <= b_q[0].id;
        o_bresp <= b_q[0].resp;
      end else begin
        o_bvalid <= 1'b0;
      end

      // READ DATA
      if (!r_active) begin
        int idx;
        idx = pick_read();
        if (idx >= 0) begin
          start_read(idx);
        end
      end
      if (o_rvalid && !i_rready) begin
        o_rvalid <= 1'b1;
      end else if (r_active && !stall()) begin
        o_rvalid <= 1'b1;
        o_rid <= r_cur.id;
        o_rdata <= r_data[r_beat];
        o_rresp <= (fault_last_beat && r_beat == BURST_BEATS - 1) ? RESP_SLVERR : r_cur.resp;
        o_rlast <= (r_beat == BURST_BEATS - 1);
      end else begin
        o_rvalid <= 1'b0;
      end
    end
  end

  // AXI RULES
`ifndef SYNTHESIS
  function automatic bit crosses_page(input addr_t addr, input logic [7:0] len, input logic [2:0] size);
    return (int'(addr % PAGE_BYTES) + (int'(len) + 1) * (1 << size)) > PAGE_BYTES;
  endfunction

  a_aw_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid)
    else $error("AXI: AWVALID dropped before AWREADY");
  a_aw_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> $stable({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}))
    else $error("AXI: AW payload changed while waiting");
  a_aw_shape: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> i_awlen == 8'(BURST_LEN) && i_awsize == 3'(BEAT_SIZE) && i_awburst == BURST_INCR)
    else $error("AXI: AW burst is not %0d beats of %0d bytes INCR", BURST_BEATS, STRB_W);
  a_aw_page: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> !crosses_page(i_awaddr, i_awlen, i_awsize))
    else $error("AXI: write burst crosses a 4 KiB boundary at %h", i_awaddr);

  a_w_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid)
    else $error("AXI: WVALID dropped before WREADY");
  a_w_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> $stable({i_wdata, i_wstrb, i_wlast}))
    else $error("AXI: W payload changed while waiting");
  a_w_last: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid |-> i_wlast == (w_beat == BURST_BEATS - 1))
    else $error("AXI: WLAST not on beat %0d of the burst", BURST_BEATS);

  a_ar_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid)
    else $error("AXI: ARVALID dropped before ARREADY");
  a_ar_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> $stable({i_arid, i_araddr, i_arlen, i_arsize, i_arburst}))
    else $error("AXI: AR payload changed while waiting");
  a_ar_shape: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> i_arlen == 8'(BURST_LEN) && i_arsize == 3'(BEAT_SIZE) && i_arburst == BURST_INCR)
    else $error("AXI: AR burst is not %0d beats of %0d bytes INCR", BURST_BEATS, STRB_W);
  a_ar_page: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> !crosses_page(i_araddr, i_arlen, i_arsize))
    else $error("AXI: read burst crosses a 4 KiB boundary at %h", i_araddr);
  a_ar_limit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_reads <= MAX_READS)
    else $error("AXI: %0d reads outstanding, more than %0d", outstanding_reads, MAX_READS);

  a_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({i_awvalid, i_wvalid, i_bready, i_arvalid, i_rready}))
    else $error("AXI: unknown valid or ready from the master");
`endif

endmodule
