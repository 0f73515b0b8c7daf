// One pool bank, with data and link RAMs and writes posted through a queue.
module gtm_cell_bank
  import gtm_pkg::*;
#(
    parameter int BANK_CELLS = 2048,
    parameter int IDX_W = 12,  // pool cell index
    parameter int QUEUE_DEPTH = 8,
    parameter int AGE_LIMIT = 2,
    parameter int SEQ_W = 8,
    localparam int ADDR_W = $clog2(BANK_CELLS),
    localparam int QCNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // WRITE QUEUE
    input  logic                i_push,
    input  logic [  ADDR_W-1:0] i_push_addr,
    input  logic [  DATA_W-1:0] i_push_data,
    input  logic [   IDX_W-1:0] i_push_next,
    input  logic [NBYTES_W-1:0] i_push_nbytes,
    input  logic                i_push_eof,
    input  logic                i_push_err,
    input  logic                i_push_hop,
    output logic [  QCNT_W-1:0] o_queue_count,
    output logic [   SEQ_W-1:0] o_push_seq,     // pushes so far, modulo
    output logic [   SEQ_W-1:0] o_write_seq,    // RAM writes so far, modulo

    // READ
    output logic                o_read_block,   // the queue takes the bank this cycle
    input  logic                i_read,
    input  logic [  ADDR_W-1:0] i_read_addr,
    output logic [  DATA_W-1:0] o_read_data,
    output logic [   IDX_W-1:0] o_read_next,
    output logic [NBYTES_W-1:0] o_read_nbytes,
    output logic                o_read_eof,
    output logic                o_read_err,
    output logic                o_read_hop,

    // RAM WRITE, FOR CHECKS
    output logic              o_write,
    output logic [ADDR_W-1:0] o_write_addr
);

  localparam int LINK_W = IDX_W + NBYTES_W + 3;
  localparam int ENTRY_W = ADDR_W + DATA_W + LINK_W;
  localparam int AGE_W = $clog2(AGE_LIMIT + 1);

  typedef struct packed {
    logic [IDX_W-1:0]    next;
    logic [NBYTES_W-1:0] nbytes;
    logic                eof;
    logic                err;
    logic                hop;     // join cell, no data
  } link_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
    link_t             link;
  } entry_t;

  entry_t               push_entry;
  entry_t               head;
  logic   [ENTRY_W-1:0] head_bits;
  logic                 head_valid;
  logic                 write;
  logic                 push_ready;
  logic   [ QCNT_W-1:0] count;
  logic   [  AGE_W-1:0] age_r;
  logic   [  SEQ_W-1:0] push_seq_r;
  logic   [  SEQ_W-1:0] write_seq_r;
  link_t                read_link;
  logic   [ LINK_W-1:0] read_link_bits;
  logic                 ram_en;
  logic   [ ADDR_W-1:0] ram_addr;

  // WRITE QUEUE
  // Class chains alternate banks, so with one read and one write a cycle a
  // bank queue grows by at most NUM_CLASSES cells before its bank is free
  // again, and eight entries are enough. A chain that falls back to its own
  // bank breaks the alternation, so a queue one short of full, or a head that
  // has waited AGE_LIMIT cycles, takes the bank from the read for a cycle
  // (o_read_block). The age limit also bounds the wait before an append.
  assign push_entry = '{
          addr: i_push_addr,
          data: i_push_data,
          link: '{
              next: i_push_next,
              nbytes: i_push_nbytes,
              eof: i_push_eof,
              err: i_push_err,
              hop: i_push_hop
          }
      };

  gtm_fifo #(
      .WIDTH     (ENTRY_W),
      .DEPTH     (QUEUE_DEPTH),
      .NEVER_FULL(1'b1)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push),
      .o_push_ready(push_ready),
      .i_push_data (push_entry),
      .o_pop_valid (head_valid),
      .i_pop_ready (write),
      .o_pop_data  (head_bits),
      .o_count     (count)
  );

  assign head          = entry_t'(head_bits);
  assign o_queue_count = count;
  assign o_read_block  = (count >= QCNT_W'(QUEUE_DEPTH - 1)) || (age_r == AGE_W'(AGE_LIMIT));
  assign write         = head_valid && !i_read;
  assign o_push_seq    = push_seq_r;
  assign o_write_seq   = write_seq_r;
  assign o_write       = write;
  assign o_write_addr  = head.addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r       <= '0;
      push_seq_r  <= '0;
      write_seq_r <= '0;
    end else begin
      age_r       <= (head_valid && !write) ? age_r + 1'b1 : '0;
      push_seq_r  <= push_seq_r + SEQ_W'(i_push);
      write_seq_r <= write_seq_r + SEQ_W'(write);
    end
  end

  // RAMS
  assign ram_en   = i_read || write;
  assign ram_addr = i_read ? i_read_addr : head.addr;

  gtm_ram_sp #(
      .DEPTH(BANK_CELLS),
      .WIDTH(DATA_W)
  ) u_data (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (write),
      .i_addr (ram_addr),
      .i_wdata(head.data),
      .o_rdata(o_read_data)
  );

  gtm_ram_sp #(
      .DEPTH(BANK_CELLS),
      .WIDTH(LINK_W)
  ) u_link (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (write),
      .i_addr (ram_addr),
      .i_wdata(head.link),
      .o_rdata(read_link_bits)
  );

  assign read_link     = link_t'(read_link_bits);
  assign o_read_next   = read_link.next;
  assign o_read_nbytes = read_link.nbytes;
  assign o_read_eof    = read_link.eof;
  assign o_read_err    = read_link.err;
  assign o_read_hop    = read_link.hop;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  a_read_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> !o_read_block);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count == QCNT_W'(QUEUE_DEPTH - 1) && i_push |-> write);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> push_ready);
  a_head_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r <= AGE_W'(AGE_LIMIT));
`else
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!i_read || !o_read_block);
      assert (!i_push || push_ready);
    end
  end
`endif
`endif

endmodule
