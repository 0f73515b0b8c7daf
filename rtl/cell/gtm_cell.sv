// Cell pool with per-class linked lists, free lists and one read port.
module gtm_cell
  import gtm_pkg::*;
#(
    parameter int NUM_CELLS = POOL_CELLS,
    parameter int NUM_WRITERS = 1,  // 1: pool A, 2: pool B (ingress and unpacker)
    parameter int FRAME_CELLS = MAX_FRAME_CELLS  // longest frame, smaller only in reduced pools
) (
    input logic i_clk,
    input logic i_rst_n,

    // WRITER 0, INGRESS (never waits, an errored frame is released)
    input logic      i_wr0_valid,
    input gtm_beat_t i_wr0_beat,

    // WRITER 1, UNPACKER (an errored frame is kept and read with its flag)
    input  logic           i_wr1_valid,
    output logic           o_wr1_ready,
    input  gtm_beat_t      i_wr1_beat,
    output gtm_frame_evt_t o_wr1_append,

    // SIDE RUNS AND THE JOIN (pool B)
    input  logic [NUM_CLASSES-1:0] i_join,
    output logic [NUM_CLASSES-1:0] o_epoch,

    // READER
    input  logic                    i_deq_valid,
    input  logic      [CLASS_W-1:0] i_deq_class,
    output logic                    o_deq_ready,
    input  logic                    i_rd_en,
    output logic                    o_rd_valid,
    output gtm_beat_t               o_rd_beat,

    // OCCUPANCY
    output logic        [NUM_CLASSES-1:0]                 o_class_ready,  // a complete frame queued
    output logic        [NUM_CLASSES-1:0][     LEN_W-1:0] o_head_bytes,   // length of that frame
    output logic        [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_class_cells,
    output logic        [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_main_cells,   // without the side run
    output logic        [ CELL_CNT_W-1:0]                 o_free_cells,
    input  logic        [ CELL_CNT_W-1:0]                 i_ext_resv,     // refill reservation
    output logic signed [    AVAIL_W-1:0]                 o_avail_cells
);

  localparam int IDX_W = $clog2(NUM_CELLS);
  localparam int BANK_CELLS = NUM_CELLS / 2;
  localparam int BANK_ADDR_W = IDX_W - 1;
  localparam int BANK_CNT_W = $clog2(BANK_CELLS + 1);
  localparam int READY_DEPTH = 4;
  localparam int TAILS = NUM_CLASSES * NUM_WRITERS;  // main tails, then side tails
  localparam int RESERVED = TAILS / 2 + READY_DEPTH;  // tails, then ready cells
  localparam int QUEUE_DEPTH = 8;
  localparam int QCNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int AGE_LIMIT = 2;
  localparam int SEQ_W = 8;
  localparam int PEND_DEPTH = 32;
  localparam int SCRAP_CNT_W = $clog2(FRAME_CELLS + 1);
  localparam bit HAS_WR1 = (NUM_WRITERS > 1);

  // APPEND FIFO ENTRY
  // A frame is appended at most QUEUE_DEPTH * (AGE_LIMIT + 1) cycles after its
  // EOF and EOFs are at least a cycle apart, so 32 entries are enough. A join
  // entry carries its first two frames, so the reader can fill both free slots
  // in one step.
  typedef struct packed {
    logic [CLASS_W-1:0]    cls;
    logic                  writer;
    logic                  scrapped;    // errored ingress frame, released instead
    logic                  side;        // side-run frame, appended with its join
    logic                  join_entry;
    logic [CELL_CNT_W-1:0] count;       // join: frames in the run
    logic [LEN_W-1:0]      bytes;
    logic [IDX_W-1:0]      succ;        // first cell of the class's next frame
    logic [LEN_W-1:0]      bytes2;
    logic [IDX_W-1:0]      succ2;
    logic [SEQ_W-1:0]      seq0;        // bank pushes up to and including the frame
    logic [SEQ_W-1:0]      seq1;
  } pend_t;

  localparam int PEND_W = $bits(pend_t);

  // CLASS STATE
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wtail_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] frames_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] cells_r;

  // HARNESS PROBES
  // Submodule state that only the checks and the formal harnesses read. The
  // harnesses reach it by name at this level, so it is kept here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] side_cells_r;
  logic [NUM_CLASSES-1:0] side_started_r;
  logic [NUM_CLASSES-1:0] join_pend_r;
  logic wr1_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // SIDE RUNS AND JOIN
  logic [NUM_CLASSES-1:0] epoch_r;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] stail_r;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] rhead_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] run_frames_r;
  logic [NUM_CLASSES-1:0] hop_pend_r;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] hop_cell_r;
  logic [CLASS_W-1:0] join_class;
  logic join_go;
  logic join_hop;
  logic [IDX_W-1:0] join_tail;
  logic join_table;
  logic [1:0][LEN_W-1:0] join_bytes;
  logic [1:0][IDX_W-1:0] join_succ;

  // WRITER STATE
  logic [IDX_W-1:0] wr0_next_r;
  logic wr0_open_r;
  logic [CLASS_W-1:0] wr0_class_r;
  logic wr0_side_r;
  logic wr0_side;
  logic [NUM_CLASSES-1:0] wr1_open_r;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wr1_next_r;

  // WRITE STAGE
  logic wr_go;
  logic wr_sel;
  // Epoch unused, taken from writer 0 before the select
  /* verilator lint_off UNUSEDSIGNAL */
  gtm_beat_t wr_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IDX_W-1:0] wr_cell;
  logic [IDX_W-1:0] push_cell;
  logic push_go;
  logic main_eof;
  logic alloc_bank;
  logic [IDX_W-1:0] alloc_cell;
  logic wr_eof;
  logic scrapped;
  logic [LEN_W-1:0] frame_bytes;
  logic [1:0] push;
  logic [1:0] take;

  // BANKS AND ALLOCATORS
  logic [1:0] ready_valid;
  logic [1:0][BANK_ADDR_W-1:0] ready_addr;
  logic [1:0][BANK_CNT_W-1:0] bank_free;
  logic [1:0] rel_a_valid;
  logic [1:0] rel_b_valid;
  logic [1:0][QCNT_W-1:0] queue_count;
  logic [1:0][SEQ_W-1:0] push_seq;
  logic [1:0][SEQ_W-1:0] write_seq;
  logic [1:0] bank_block;
  logic [1:0] bank_read;
  logic [BANK_ADDR_W-1:0] bank_addr;
  logic [1:0][DATA_W-1:0] bank_data;
  logic [1:0][IDX_W-1:0] bank_next;
  logic [1:0][NBYTES_W-1:0] bank_nbytes;
  logic [1:0] bank_eof;
  logic [1:0] bank_err;
  logic [1:0] bank_hop;
  logic [1:0] bank_write;
  logic [1:0][BANK_ADDR_W-1:0] bank_write_addr;

  // RELEASE PATHS
  logic rd_rel_valid;
  logic [IDX_W-1:0] rd_rel_cell;
  logic scrap_rel_valid;
  logic [IDX_W-1:0] scrap_rel_cell;
  logic [SCRAP_CNT_W-1:0] scrap_held;

  // READER
  logic rd_issue;
  logic [IDX_W-1:0] rd_issue_cell;
  logic [CLASS_W-1:0] rd_issue_class;
  logic deq_take;

  // FRAME TABLE WRITE
  logic frame_we_r;
  logic [IDX_W-1:0] frame_first_r;
  logic [LEN_W-1:0] frame_bytes_r;
  logic [IDX_W-1:0] frame_succ_r;

  // APPEND
  pend_t pend_in;
  pend_t pend_head;
  logic [PEND_W-1:0] pend_head_bits;
  logic pend_valid;
  logic pend_room;
  logic [$clog2(PEND_DEPTH+1)-1:0] pend_count;
  logic [1:0][SEQ_W-1:0] seq_diff;  // negative while cells of the head frame are queued
  logic pend_done;
  logic append;
  logic append_list;
  logic [CELL_CNT_W-1:0] append_frames;
  gtm_frame_evt_t wr1_append_r;

  // COUNTS
  logic [CELL_CNT_W-1:0] free_r;
  logic signed [AVAIL_W-1:0] avail_r;

  // SIDE RUNS AND THE JOIN
  gtm_cell_join #(
      .IDX_W      (IDX_W),
      .NUM_WRITERS(NUM_WRITERS),
      .PEND_DEPTH (PEND_DEPTH)
  ) u_join (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_join         (i_join),
      .i_wr0_valid    (i_wr0_valid),
      .i_ready_valid  (ready_valid),
      .i_wr_sel       (wr_sel),
      .i_wr_eof       (wr_eof),
      .i_wr_class     (wr_beat.cls),
      .i_scrapped     (scrapped),
      .i_main_eof     (main_eof),
      .i_wr0_side     (wr0_side),
      .i_frame_bytes  (frame_bytes),
      .i_alloc_cell   (alloc_cell),
      .i_wtail        (wtail_r),
      .i_wr0_open     (wr0_open_r),
      .i_wr0_side_open(wr0_side_r),
      .i_wr0_class    (wr0_class_r),
      .i_append_wr1   (append && pend_head.writer),
      .i_append_class (pend_head.cls),
      .o_epoch        (epoch_r),
      .o_stail        (stail_r),
      .o_rhead        (rhead_r),
      .o_run_frames   (run_frames_r),
      .o_hop_pend     (hop_pend_r),
      .o_hop_cell     (hop_cell_r),
      .o_join_pend    (join_pend_r),
      .o_join_go      (join_go),
      .o_join_class   (join_class),
      .o_join_hop     (join_hop),
      .o_join_tail    (join_tail),
      .o_join_table   (join_table),
      .o_join_bytes   (join_bytes),
      .o_join_succ    (join_succ)
  );

  assign o_epoch = epoch_r;

  // WRITE PORT
  gtm_cell_write #(
      .NUM_CELLS  (NUM_CELLS),
      .NUM_WRITERS(NUM_WRITERS),
      .FRAME_CELLS(FRAME_CELLS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_write (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr0_valid      (i_wr0_valid),
      .i_wr0_beat       (i_wr0_beat),
      .i_wr1_valid      (i_wr1_valid),
      .o_wr1_ready      (o_wr1_ready),
      .o_wr1_room       (wr1_room),
      .i_wr1_beat       (i_wr1_beat),
      .i_epoch          (epoch_r),
      .i_stail          (stail_r),
      .i_hop_pend       (hop_pend_r),
      .i_hop_cell       (hop_cell_r),
      .i_join_go        (join_go),
      .i_join_class     (join_class),
      .i_join_hop       (join_hop),
      .i_join_tail      (join_tail),
      .i_join_table     (join_table),
      .i_join_bytes     (join_bytes[0]),
      .i_join_succ      (join_succ[0]),
      .i_ready_valid    (ready_valid),
      .i_ready_addr     (ready_addr),
      .i_queue_count    (queue_count),
      .o_wr_go          (wr_go),
      .o_wr_sel         (wr_sel),
      .o_wr_beat        (wr_beat),
      .o_wr_cell        (wr_cell),
      .o_wr_eof         (wr_eof),
      .o_scrapped       (scrapped),
      .o_main_eof       (main_eof),
      .o_wr0_side       (wr0_side),
      .o_frame_bytes    (frame_bytes),
      .o_push_go        (push_go),
      .o_push_cell      (push_cell),
      .o_push           (push),
      .o_take           (take),
      .o_alloc_bank     (alloc_bank),
      .o_alloc_cell     (alloc_cell),
      .o_wtail          (wtail_r),
      .o_wr0_open       (wr0_open_r),
      .o_wr0_class      (wr0_class_r),
      .o_wr0_side_open  (wr0_side_r),
      .o_wr0_next       (wr0_next_r),
      .o_wr1_open       (wr1_open_r),
      .o_wr1_next       (wr1_next_r),
      .o_table_we       (frame_we_r),
      .o_table_first    (frame_first_r),
      .o_table_bytes    (frame_bytes_r),
      .o_table_succ     (frame_succ_r),
      .i_append         (append),
      .i_append_list    (append_list),
      .i_append_class   (pend_head.cls),
      .i_append_frames  (append_frames),
      .i_append_writer  (pend_head.writer),
      .i_append_bytes   (pend_head.bytes),
      .i_deq_take       (deq_take),
      .i_deq_class      (i_deq_class),
      .i_rd_issue       (rd_issue),
      .i_rd_issue_class (rd_issue_class),
      .i_rd_rel_valid   (rd_rel_valid),
      .i_scrap_rel_valid(scrap_rel_valid),
      .o_frames         (frames_r),
      .o_cells          (cells_r),
      .o_side_cells     (side_cells_r),
      .o_main_cells     (o_main_cells),
      .o_side_started   (side_started_r),
      .o_wr1_append     (wr1_append_r),
      .o_free_cells     (free_r),
      .i_ext_resv       (i_ext_resv),
      .o_avail_cells    (avail_r)
  );

  // ALLOCATORS AND BANKS
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      rel_a_valid[b] = rd_rel_valid && (rd_rel_cell[0] == b[0]);
      rel_b_valid[b] = scrap_rel_valid && (scrap_rel_cell[0] == b[0]);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    gtm_cell_alloc #(
        .BANK_CELLS (BANK_CELLS),
        .RESERVED   (RESERVED),
        .READY_DEPTH(READY_DEPTH)
    ) u_alloc (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .o_ready_valid(ready_valid[b]),
        .o_ready_addr (ready_addr[b]),
        .i_take       (take[b]),
        .i_rel_a_valid(rel_a_valid[b]),
        .i_rel_a_addr (rd_rel_cell[IDX_W-1:1]),
        .i_rel_b_valid(rel_b_valid[b]),
        .i_rel_b_addr (scrap_rel_cell[IDX_W-1:1]),
        .o_free_cells (bank_free[b])
    );

    gtm_cell_bank #(
        .BANK_CELLS (BANK_CELLS),
        .IDX_W      (IDX_W),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .AGE_LIMIT  (AGE_LIMIT),
        .SEQ_W      (SEQ_W)
    ) u_bank (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_push       (push[b]),
        .i_push_addr  (push_cell[IDX_W-1:1]),
        .i_push_data  (wr_beat.data),
        .i_push_next  (wr_go ? alloc_cell : rhead_r[join_class]),
        .i_push_nbytes(wr_go ? wr_beat.nbytes : NBYTES_W'(0)),
        .i_push_eof   (wr_go && wr_beat.eof),
        .i_push_err   (wr_go && wr_beat.err),
        .i_push_hop   (!wr_go),
        .o_queue_count(queue_count[b]),
        .o_push_seq   (push_seq[b]),
        .o_write_seq  (write_seq[b]),
        .o_read_block (bank_block[b]),
        .i_read       (bank_read[b]),
        .i_read_addr  (bank_addr),
        .o_read_data  (bank_data[b]),
        .o_read_next  (bank_next[b]),
        .o_read_nbytes(bank_nbytes[b]),
        .o_read_eof   (bank_eof[b]),
        .o_read_err   (bank_err[b]),
        .o_read_hop   (bank_hop[b]),
        .o_write      (bank_write[b]),
        .o_write_addr (bank_write_addr[b])
    );
  end

  // ERRORED INGRESS FRAMES
  gtm_cell_scrap #(
      .DEPTH(FRAME_CELLS),
      .IDX_W(IDX_W)
  ) u_scrap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_take     (wr_go && !wr_sel),
      .i_take_cell(alloc_cell),
      .i_eof      (wr_beat.eof),
      .i_err      (wr_beat.err),
      .o_rel_valid(scrap_rel_valid),
      .o_rel_cell (scrap_rel_cell),
      .o_held     (scrap_held)
  );

  // READER
  gtm_cell_reader #(
      .IDX_W(IDX_W)
  ) u_reader (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_frame_we     (frame_we_r),
      .i_frame_first  (frame_first_r),
      .i_frame_bytes  (frame_bytes_r),
      .i_frame_succ   (frame_succ_r),
      .i_append       (append && append_list),
      .i_append_class (pend_head.cls),
      .i_append_count (append_frames),
      .i_append_bytes (pend_head.bytes),
      .i_append_succ  (pend_head.succ),
      .i_append_bytes2(pend_head.bytes2),
      .i_append_succ2 (pend_head.succ2),
      .o_class_ready  (o_class_ready),
      .o_head_bytes   (o_head_bytes),
      .i_deq_valid    (i_deq_valid),
      .i_deq_class    (i_deq_class),
      .o_deq_ready    (o_deq_ready),
      .i_rd_en        (i_rd_en),
      .i_bank_block   (bank_block),
      .o_bank_read    (bank_read),
      .o_bank_addr    (bank_addr),
      .i_bank_data    (bank_data),
      .i_bank_next    (bank_next),
      .i_bank_nbytes  (bank_nbytes),
      .i_bank_eof     (bank_eof),
      .i_bank_err     (bank_err),
      .i_bank_hop     (bank_hop),
      .o_issue        (rd_issue),
      .o_issue_cell   (rd_issue_cell),
      .o_issue_class  (rd_issue_class),
      .o_rel_valid    (rd_rel_valid),
      .o_rel_cell     (rd_rel_cell),
      .o_rd_valid     (o_rd_valid),
      .o_rd_beat      (o_rd_beat)
  );

  assign deq_take = i_deq_valid && o_deq_ready;

  // APPEND
  // A frame joins its list once both bank queues have written every cell
  // pushed up to its EOF, so the reader never meets a cell still queued.
  // A join entry follows every EOF written before it, so the side frames it
  // appends have all left the FIFO, and it waits for the hop cell's link.
  assign pend_in = '{
          cls: wr_go ? wr_beat.cls : join_class,
          writer: wr_go && wr_sel,
          scrapped: scrapped,
          side: wr_go && !wr_sel && wr0_side,
          join_entry: !wr_go,
          count: run_frames_r[join_class],
          bytes: wr_go ? frame_bytes : join_bytes[0],
          succ: wr_go ? alloc_cell : join_succ[0],
          bytes2: join_bytes[1],
          succ2: join_succ[1],
          seq0: push_seq[0] + SEQ_W'(push[0]),
          seq1: push_seq[1] + SEQ_W'(push[1])
      };

  gtm_fifo #(
      .WIDTH     (PEND_W),
      .DEPTH     (PEND_DEPTH),
      .NEVER_FULL(1'b1)
  ) u_pend (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(wr_eof || (join_go && join_hop)),
      .o_push_ready(pend_room),
      .i_push_data (pend_in),
      .o_pop_valid (pend_valid),
      .i_pop_ready (pend_done),
      .o_pop_data  (pend_head_bits),
      .o_count     (pend_count)
  );

  assign pend_head = pend_t'(pend_head_bits);
  assign seq_diff[0] = write_seq[0] - pend_head.seq0;
  assign seq_diff[1] = write_seq[1] - pend_head.seq1;
  assign pend_done = !seq_diff[0][SEQ_W-1] && !seq_diff[1][SEQ_W-1];
  assign append = pend_valid && pend_done;
  assign append_list = !pend_head.scrapped && !pend_head.side;
  assign append_frames = pend_head.join_entry ? pend_head.count : CELL_CNT_W'(1);

  assign o_class_cells = cells_r;
  assign o_wr1_append = wr1_append_r;
  assign o_free_cells = free_r;
  assign o_avail_cells = avail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every cell is free, queued for release, in a class list, side run or
  // open frame, one of the unwritten cells each class holds, or read and on
  // its way back. The main cell is the class tail while no main frame of the
  // class is open, else the next cell of the open frame, and the side cell
  // likewise for side frames (pool B). Writer 1 can have a frame open in
  // every class at once, so the unwritten cells must also be distinct and no
  // class tail may be held by both writers.
  logic [ CELL_CNT_W+3:0]            cells_total;
  logic [NUM_CLASSES-1:0]            wr0_open_class;
  logic [NUM_CLASSES-1:0]            wr0_main_class;
  logic [      TAILS-1:0][IDX_W-1:0] unwritten_cell;
  logic                              unwritten_distinct;
  logic                              conserved;

  always_comb begin
    cells_total = (CELL_CNT_W+4)'(free_r) + (CELL_CNT_W+4)'(scrap_held)
                + (CELL_CNT_W+4)'(rd_rel_valid) + (CELL_CNT_W+4)'(scrap_rel_valid);
    unwritten_distinct = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      wr0_open_class[c] = wr0_open_r && (wr0_class_r == CLASS_W'(c));
      wr0_main_class[c] = wr0_open_class[c] && !wr0_side_r;
      if (wr1_open_r[c]) begin
        unwritten_cell[c] = wr1_next_r[c];
      end else if (wr0_main_class[c]) begin
        unwritten_cell[c] = wr0_next_r;
      end else begin
        unwritten_cell[c] = wtail_r[c];
      end
      if (HAS_WR1) begin
        unwritten_cell[(NUM_WRITERS-1)*NUM_CLASSES+c] =
          (wr0_open_class[c] && wr0_side_r) ? wr0_next_r : stail_r[c];
      end
      cells_total += (CELL_CNT_W + 4)'(cells_r[c]) + (CELL_CNT_W + 4)'(NUM_WRITERS);
    end
    for (int i = 0; i < TAILS; i++) begin
      for (int j = i + 1; j < TAILS; j++) begin
        if (unwritten_cell[i] == unwritten_cell[j]) begin
          unwritten_distinct = 1'b0;
        end
      end
    end
    conserved = (cells_total == (CELL_CNT_W+4)'(NUM_CELLS))
             && (free_r == CELL_CNT_W'(bank_free[0]) + CELL_CNT_W'(bank_free[1]))
             && ((wr0_main_class & wr1_open_r) == '0) && unwritten_distinct;
  end

  // CELL PLACES
  // A cell is free in its bank (bitmap or ready queue), one of the unwritten
  // cells, read and on its way back, or waiting in the scrap record. Any
  // other cell is held by a class, in its list, a side run or an open frame,
  // and carries the class of its last write. No cell may be in two places,
  // and every class count must equal the cells it holds. The vectors are
  // kept per bank and per class, so that at 4096 cells the check runs on
  // whole words and only the few queued places are marked one at a time.
  localparam int PLACES = 2 * READY_DEPTH + TAILS + 2 + FRAME_CELLS;

  logic [            1:0][BANK_CELLS-1:0]                 placed;
  logic [            1:0][BANK_CELLS-1:0]                 placed_twice;
  logic [NUM_CLASSES-1:0][           1:0][BANK_CELLS-1:0] class_cells_r;  // class of the last write
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0]                 held_cells;
  logic [     PLACES-1:0]                                 place_valid;
  logic [     PLACES-1:0][     IDX_W-1:0]                 place_cell;
  logic                                                   places_ok;
  logic                                                   issue_held;

  always_ff @(posedge i_clk) begin
    if (push_go) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_cells_r[c][push_cell[0]][push_cell[IDX_W-1:1]] <=
          (wr_go ? wr_beat.cls : join_class) == CLASS_W'(c);
      end
    end
  end

  always_comb begin
    // Ready queues, tails, reads and scrap releases
    place_valid = '0;
    place_cell  = '0;
    for (int k = 0; k < READY_DEPTH; k++) begin
      place_valid[k] = k < int'(g_bank[0].u_alloc.rq_count_r);
      place_cell[k] = {
        g_bank[0].u_alloc.rq_mem_r[(int'(g_bank[0].u_alloc.rq_rd_ptr_r)+k)%READY_DEPTH], 1'b0
      };
      place_valid[READY_DEPTH+k] = k < int'(g_bank[1].u_alloc.rq_count_r);
      place_cell[READY_DEPTH+k] = {
        g_bank[1].u_alloc.rq_mem_r[(int'(g_bank[1].u_alloc.rq_rd_ptr_r)+k)%READY_DEPTH], 1'b1
      };
    end
    for (int t = 0; t < TAILS; t++) begin
      place_valid[2*READY_DEPTH+t] = 1'b1;
      place_cell[2*READY_DEPTH+t]  = unwritten_cell[t];
    end
    place_valid[2*READY_DEPTH+TAILS]   = rd_rel_valid;
    place_cell[2*READY_DEPTH+TAILS]    = rd_rel_cell;
    place_valid[2*READY_DEPTH+TAILS+1] = scrap_rel_valid;
    place_cell[2*READY_DEPTH+TAILS+1]  = scrap_rel_cell;
    for (int k = 0; k < FRAME_CELLS; k++) begin
      place_valid[PLACES-FRAME_CELLS+k] = k < int'(u_scrap.rel_cnt_r);
      place_cell[PLACES-FRAME_CELLS+k]  = u_scrap.mem_r[(int'(u_scrap.rd_ptr_r)+k)%FRAME_CELLS];
    end

    placed[0]    = g_bank[0].u_alloc.bitmap_r;
    placed[1]    = g_bank[1].u_alloc.bitmap_r;
    placed_twice = '0;
    for (int p = 0; p < PLACES; p++) begin
      if (place_valid[p]) begin
        placed_twice[place_cell[p][0]][place_cell[p][IDX_W-1:1]] =
          placed_twice[place_cell[p][0]][place_cell[p][IDX_W-1:1]]
          || placed[place_cell[p][0]][place_cell[p][IDX_W-1:1]];
        placed[place_cell[p][0]][place_cell[p][IDX_W-1:1]] = 1'b1;
      end
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      held_cells[c] = CELL_CNT_W'($countones(class_cells_r[c] & ~placed));
    end
    places_ok = (placed_twice == '0) && (held_cells == cells_r);
  end

  // Kept apart from the scan above, which then runs once a cycle
  assign issue_held = !placed[rd_issue_cell[0]][rd_issue_cell[IDX_W-1:1]]
                   && class_cells_r[rd_issue_class][rd_issue_cell[0]][rd_issue_cell[IDX_W-1:1]];

`ifndef FORMAL
  initial begin
    assert (NUM_CELLS == (1 << IDX_W) && NUM_CELLS >= 32 && IDX_W <= CELL_IDX_W
            && NUM_WRITERS >= 1 && NUM_WRITERS <= 2 && FRAME_CELLS >= 2)
    else $fatal(1, "gtm_cell: unsupported parameters");
  end

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conserved)
  else $error("gtm_cell: cells not conserved (%0d)", cells_total);

  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_go |-> ready_valid[alloc_bank])
  else $error("gtm_cell: no ready cell for a write");

  a_cell_places :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) places_ok)
  else $error("gtm_cell: a cell is in two places or a class count is off");

  a_issue_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> issue_held)
  else
    $error("gtm_cell: cell %0d read outside the list of class %0d", rd_issue_cell, rd_issue_class);

  if (HAS_WR1) begin : g_join_checks
    a_join_no_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      join_go |-> !wr1_open_r[join_class] && !wr0_main_class[join_class])
    else $error("gtm_cell: join of class %0d inside a frame on its main tail", join_class);

    // Writer-1 frames ended, not yet appended
    localparam int PEND_PTR_W = $clog2(PEND_DEPTH);
    logic join_meets_wr1;

    always_comb begin
      join_meets_wr1 = 1'b0;
      for (int i = 0; i < PEND_DEPTH; i++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        pend_t entry;
        /* verilator lint_on UNUSEDSIGNAL */
        entry = pend_t'(u_pend.mem_r[PEND_PTR_W'(u_pend.rd_ptr_r+PEND_PTR_W'(i))]);
        if ((i < int'(pend_count)) && entry.writer && (entry.cls == join_class)) begin
          join_meets_wr1 = 1'b1;
        end
      end
    end

    a_join_after_append :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) join_go |-> !join_meets_wr1)
    else $error("gtm_cell: join of class %0d ahead of the append of a writer-1 frame", join_class);

    a_join_resv :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      join_go && join_hop |-> side_started_r[join_class] && (free_r != '0))
    else $error("gtm_cell: join cell of class %0d was not reserved", join_class);

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      a_side_cells :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stail_r[c] == rhead_r[c] && !(wr0_open_class[c] && wr0_side_r) |-> side_cells_r[c] == '0)
      else $error("gtm_cell: class %0d holds side cells with an empty side run", c);
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_ready_checks
    a_ready_frames :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_class_ready[c] == (frames_r[c] != '0));
  end

  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_valid == (pend_count != '0) && (!wr_eof || pend_room));

  if (!HAS_WR1) begin : g_no_wr1_checks
    a_wr1_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_wr1_ready && !o_wr1_append.valid);
  end

  // Read-after-write and side-run shadow
  gtm_cell_shadow #(
      .NUM_CELLS(NUM_CELLS)
  ) u_shadow (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push_go      (push_go),
      .i_push_cell    (push_cell),
      .i_alloc_cell   (alloc_cell),
      .i_bank_write   (bank_write),
      .i_bank_addr    (bank_write_addr),
      .i_wr_go        (wr_go),
      .i_wr_cell      (wr_cell),
      .i_wr_side      (!wr_sel && wr0_side),
      .i_wr_class     (wr_beat.cls),
      .i_join_go      (join_go),
      .i_join_class   (join_class),
      .i_rd_issue     (rd_issue),
      .i_rd_issue_cell(rd_issue_cell)
  );

  // A frame waits for its cells by sequence numbers that must not wrap.
  int pend_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !pend_valid || pend_done) begin
      pend_wait_r <= 0;
    end else begin
      pend_wait_r <= pend_wait_r + 1;
    end
  end

  a_pend_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_wait_r < QUEUE_DEPTH * (AGE_LIMIT + 1) + 2);
`else
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (conserved);
      assert (!wr_go || ready_valid[alloc_bank]);
    end
  end
`endif
`endif

endmodule
