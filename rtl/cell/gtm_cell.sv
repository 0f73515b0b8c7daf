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
  localparam int FCELL_W = $clog2(FRAME_CELLS + 1);
  localparam int SCRAP_CNT_W = $clog2(FRAME_CELLS + 1);
  localparam bit HAS_WR1 = (NUM_WRITERS > 1);

  // Frames between EOF and append. Each one is appended at most
  // QUEUE_DEPTH * (AGE_LIMIT + 1) cycles after its EOF and EOFs are at least
  // a cycle apart, so 32 entries are enough.
  // A join entry carries the side run's frame count and its first two
  // frames, so the reader can fill both free slots in one step.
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

  // PER-CLASS STATE
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wtail_r;  // where the next frame is written
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wtail_nxt;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] frames_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] frames_nxt;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] cells_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] cells_nxt;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] side_cells_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] main_cells_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] side_cells_nxt;

  // SIDE RUNS AND JOIN STATE
  logic [NUM_CLASSES-1:0] epoch_r;  // epoch of the class list
  logic [NUM_CLASSES-1:0] epoch_nxt;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] stail_r;  // side tail
  logic [NUM_CLASSES-1:0][IDX_W-1:0] stail_nxt;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] rhead_r;  // side tail at the last join
  logic [NUM_CLASSES-1:0][IDX_W-1:0] rhead_nxt;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] run_frames_r;  // good side EOFs since the join
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] run_frames_nxt;
  logic [NUM_CLASSES-1:0][1:0][LEN_W-1:0] run_bytes_r;  // first two frames of the run
  logic [NUM_CLASSES-1:0][1:0][IDX_W-1:0] run_succ_r;
  logic [NUM_CLASSES-1:0] side_started_r;  // join cell reserved
  logic [NUM_CLASSES-1:0] side_started_nxt;
  logic [NUM_CLASSES-1:0] hop_pend_r;  // hop cell without its table entry
  logic [NUM_CLASSES-1:0] hop_pend_nxt;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] hop_cell_r;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] hop_cell_nxt;
  logic [NUM_CLASSES-1:0] join_pend_r;
  logic [CLASS_W-1:0] join_rr_r;
  logic [CLASS_W-1:0] join_class;
  logic join_waiting;
  logic join_go;
  logic join_hop;  // the run holds a frame, a hop cell is written
  logic [IDX_W-1:0] join_tail;
  logic join_table;  // the run's first frame is known
  logic [$clog2(NUM_CLASSES+1)-1:0] join_resv_nxt;

  // WRITER 0 STATE
  logic [IDX_W-1:0] wr0_next_r;  // cell allocated for the next beat
  logic [IDX_W-1:0] wr0_next_nxt;
  logic wr0_open_r;
  logic wr0_open_nxt;
  logic [CLASS_W-1:0] wr0_class_r;
  logic [FCELL_W-1:0] wr0_cells_r;  // cells of the open ingress frame
  logic [FCELL_W-1:0] wr0_cells_nxt;
  logic [LEN_W-1:0] wr0_bytes_r;  // bytes of the open frame so far
  logic [IDX_W-1:0] wr0_first_r;  // first cell of the open frame
  logic wr0_side_r;  // the open frame is in its class's side run
  logic wr0_side_nxt;
  logic wr0_side;  // the beat on the port belongs to a side frame

  // WRITER 1 STATE, ONE SET PER CLASS
  logic [NUM_CLASSES-1:0] wr1_open_r;
  logic [NUM_CLASSES-1:0] wr1_open_nxt;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wr1_next_r;  // cell allocated for the class's next beat
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wr1_next_nxt;
  logic [NUM_CLASSES-1:0][LEN_W-1:0] wr1_bytes_r;  // bytes of the open frame so far

  logic [IDX_W-1:0] wr0_cell;
  logic [IDX_W-1:0] wr1_cell;
  logic [LEN_W-1:0] frame_bytes;
  logic [IDX_W-1:0] frame_first;

  // WRITE STAGE
  logic wr1_room;
  logic wr_go;
  logic wr_sel;
  // The epoch is taken from the writer-0 port, before the writer select
  /* verilator lint_off UNUSEDSIGNAL */
  gtm_beat_t wr_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IDX_W-1:0] wr_cell;
  logic [IDX_W-1:0] push_cell;
  logic push_go;
  logic main_eof;
  logic [IDX_W-1:0] table_first;
  logic pref_bank;
  logic alloc_bank;
  logic [IDX_W-1:0] alloc_cell;
  logic wr_eof;
  logic scrapped;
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
  gtm_frame_evt_t wr1_append_r;

  // COUNTS
  logic [CELL_CNT_W-1:0] free_r;
  logic [CELL_CNT_W-1:0] free_nxt;
  logic [CELL_CNT_W-1:0] resv_r;
  logic [CELL_CNT_W-1:0] resv_nxt;
  logic [CELL_CNT_W-1:0] resv_term;
  logic signed [AVAIL_W:0] avail_base;
  logic signed [AVAIL_W:0] avail_wide;
  logic signed [AVAIL_W-1:0] avail_r;

  // JOIN SELECT
  // One join a cycle, in a cycle without an ingress beat, round robin from the
  // class after the last one joined. Writer 1 is refused the port then.
  always_comb begin
    join_class   = '0;
    join_waiting = 1'b0;
    for (int k = NUM_CLASSES - 1; k >= 0; k--) begin
      logic [CLASS_W-1:0] c;
      c = join_rr_r + CLASS_W'(k);
      if (join_pend_r[c]) begin
        join_class   = c;
        join_waiting = 1'b1;
      end
    end
  end

  assign join_go = HAS_WR1 && i_rst_n && join_waiting && !i_wr0_valid && (ready_valid != '0);
  assign join_hop   = (stail_r[join_class] != rhead_r[join_class])
                   || (wr0_open_r && wr0_side_r && (wr0_class_r == join_class));
  assign join_tail = wtail_r[join_class];
  assign join_table = (run_frames_r[join_class] != '0);

  // WRITER SELECT
  // Writer 0 never waits, so writer 1 is offered the port only in cycles
  // without an ingress beat or a join. Writer 1 also waits while a bank queue
  // is half full (to keep the reader's share of the banks) or while no ready
  // cell is queued. It never waits for its class, because the spill unit
  // starts a frame only in the class list's epoch and no writer-0 frame of
  // that epoch can then hold the class tail.
  assign wr1_room    = (queue_count[0] < QCNT_W'(QUEUE_DEPTH / 2))
                    && (queue_count[1] < QCNT_W'(QUEUE_DEPTH / 2))
                    && (ready_valid != '0);
  assign o_wr1_ready = HAS_WR1 && i_rst_n && !i_wr0_valid && !join_go && wr1_room;

  assign wr_go = i_wr0_valid || (i_wr1_valid && o_wr1_ready);
  assign wr_sel = !i_wr0_valid;
  assign wr_beat = wr_sel ? i_wr1_beat : i_wr0_beat;

  // CELL AND LINK
  // A frame starts in its class's pre-allocated tail, or in the side tail when
  // its epoch is not the list's. Every beat takes the cell its successor is
  // written to, from the bank opposite its own unless that bank has no ready
  // cell. Writer 1 keeps the next cell of every class because the unpacker
  // can move to another class at any beat. A join writes the link word of
  // the main tail (the hop cell) and takes a cell for the new side tail.
  assign wr0_side   = HAS_WR1 && (i_wr0_beat.sof ? (i_wr0_beat.epoch != epoch_r[i_wr0_beat.cls])
                                                 : wr0_side_r);
  assign wr0_cell   = i_wr0_beat.sof ? (wr0_side ? stail_r[i_wr0_beat.cls] : wtail_r[i_wr0_beat.cls])
                                     : wr0_next_r;
  assign wr1_cell = i_wr1_beat.sof ? wtail_r[i_wr1_beat.cls] : wr1_next_r[i_wr1_beat.cls];
  assign wr_cell = wr_sel ? wr1_cell : wr0_cell;
  assign push_go = wr_go || (join_go && join_hop);
  assign push_cell = wr_go ? wr_cell : join_tail;
  assign pref_bank = !push_cell[0];
  assign alloc_bank = ready_valid[pref_bank] ? pref_bank : !pref_bank;
  assign alloc_cell = {ready_addr[alloc_bank], alloc_bank};
  assign wr_eof = wr_go && wr_beat.eof;
  assign scrapped = wr_eof && !wr_sel && wr_beat.err;
  assign main_eof = wr_eof && (wr_sel || !wr0_side);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      push[b] = push_go && (push_cell[0] == b[0]);
      take[b] = push_go && (alloc_bank == b[0]);
    end
  end

  // WRITER STATE
  // A writer-1 frame has no first-cell register. It starts in its class
  // tail, which cannot move before the frame's own EOF.
  assign frame_bytes = (wr_beat.sof ? '0 : (wr_sel ? wr1_bytes_r[i_wr1_beat.cls] : wr0_bytes_r))
                     + LEN_W'(wr_beat.nbytes) + 1'b1;
  assign frame_first = wr_sel ? wtail_r[i_wr1_beat.cls] : (wr_beat.sof ? wr_cell : wr0_first_r);

  always_comb begin
    wr0_next_nxt     = wr0_next_r;
    wr0_open_nxt     = wr0_open_r;
    wr0_cells_nxt    = wr0_cells_r;
    wr0_side_nxt     = wr0_side_r;
    wr1_next_nxt     = wr1_next_r;
    wr1_open_nxt     = wr1_open_r;
    wtail_nxt        = wtail_r;
    stail_nxt        = stail_r;
    rhead_nxt        = rhead_r;
    epoch_nxt        = epoch_r;
    run_frames_nxt   = run_frames_r;
    side_started_nxt = side_started_r;
    hop_pend_nxt     = hop_pend_r;
    hop_cell_nxt     = hop_cell_r;
    if (wr_go && !wr_sel) begin
      wr0_next_nxt  = alloc_cell;
      wr0_open_nxt  = !wr_beat.eof;
      wr0_cells_nxt = wr_beat.eof ? '0 : (wr_beat.sof ? FCELL_W'(1) : wr0_cells_r + 1'b1);
      wr0_side_nxt  = wr0_side;
      if (wr_beat.sof && wr0_side) begin
        side_started_nxt[wr_beat.cls] = 1'b1;
      end
    end
    if (wr_go && wr_sel) begin
      wr1_next_nxt[wr_beat.cls] = alloc_cell;
      wr1_open_nxt[wr_beat.cls] = !wr_beat.eof;
    end
    if (wr_eof && !scrapped) begin
      if (wr_sel || !wr0_side) begin
        wtail_nxt[wr_beat.cls] = alloc_cell;
      end else begin
        stail_nxt[wr_beat.cls]      = alloc_cell;
        run_frames_nxt[wr_beat.cls] = run_frames_r[wr_beat.cls] + 1'b1;
      end
    end
    if (main_eof && !scrapped) begin
      hop_pend_nxt[wr_beat.cls] = 1'b0;
    end

    // The side tail becomes the main tail, an open side frame of the class
    // goes on as a main frame, and the hop cell waits for its table entry
    // unless the run's first frame has already ended.
    if (join_go) begin
      epoch_nxt[join_class]        = !epoch_r[join_class];
      side_started_nxt[join_class] = 1'b0;
      if (join_hop) begin
        wtail_nxt[join_class]      = stail_r[join_class];
        stail_nxt[join_class]      = alloc_cell;
        rhead_nxt[join_class]      = alloc_cell;
        run_frames_nxt[join_class] = '0;
        if (wr0_open_r && (wr0_class_r == join_class)) begin
          wr0_side_nxt = 1'b0;
        end
        if (join_table) begin
          hop_pend_nxt[join_class] = 1'b0;
        end else if (!hop_pend_r[join_class]) begin
          hop_pend_nxt[join_class] = 1'b1;
          hop_cell_nxt[join_class] = join_tail;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wtail_r[c] <= IDX_W'(c);
        stail_r[c] <= IDX_W'(NUM_CLASSES + c);
        rhead_r[c] <= IDX_W'(NUM_CLASSES + c);
      end
      wr0_next_r     <= '0;
      wr0_open_r     <= 1'b0;
      wr0_class_r    <= '0;
      wr0_cells_r    <= '0;
      wr0_side_r     <= 1'b0;
      wr1_next_r     <= '0;
      wr1_open_r     <= '0;
      epoch_r        <= '0;
      run_frames_r   <= '0;
      side_started_r <= '0;
      hop_pend_r     <= '0;
      hop_cell_r     <= '0;
      join_pend_r    <= '0;
      join_rr_r      <= '0;
    end else begin
      wtail_r     <= wtail_nxt;
      wr0_next_r  <= wr0_next_nxt;
      wr0_open_r  <= wr0_open_nxt;
      wr0_cells_r <= wr0_cells_nxt;
      wr0_side_r  <= wr0_side_nxt;
      wr1_next_r  <= wr1_next_nxt;
      wr1_open_r  <= wr1_open_nxt;
      if (HAS_WR1) begin
        stail_r <= stail_nxt;
        rhead_r <= rhead_nxt;
        epoch_r <= epoch_nxt;
        run_frames_r <= run_frames_nxt;
        side_started_r <= side_started_nxt;
        hop_pend_r <= hop_pend_nxt;
        hop_cell_r <= hop_cell_nxt;
        join_pend_r <= (join_pend_r | i_join) & ~(join_go ? (NUM_CLASSES'(1) << join_class) : '0);
        if (join_go) begin
          join_rr_r <= join_class + 1'b1;
        end
      end
      if (wr_go && !wr_sel) begin
        wr0_class_r <= wr_beat.cls;
      end
    end
  end

  // The first two good frames of a side run, for the hop cell and the reader
  always_ff @(posedge i_clk) begin
    if (wr_eof && !scrapped && !wr_sel && wr0_side && (run_frames_r[wr_beat.cls] < 2)) begin
      run_bytes_r[wr_beat.cls][run_frames_r[wr_beat.cls][0]] <= frame_bytes;
      run_succ_r[wr_beat.cls][run_frames_r[wr_beat.cls][0]]  <= alloc_cell;
    end
  end

  assign o_epoch = epoch_r;

  // Frame lengths and first cells are only read inside a frame
  always_ff @(posedge i_clk) begin
    if (wr_go && !wr_sel) begin
      wr0_bytes_r <= frame_bytes;
      if (wr_beat.sof) begin
        wr0_first_r <= wr_cell;
      end
    end
    if (wr_go && wr_sel) begin
      wr1_bytes_r[wr_beat.cls] <= frame_bytes;
    end
  end

  // FRAME TABLE WRITE
  // Registered to keep the writer select off the table's write port. A
  // released frame is not written, and its successor starts in the same tail.
  // The first good frame after a hop cell is entered at the hop cell, which
  // is where its predecessor's successor points. A join and an EOF never
  // share a cycle, so they share the port.
  assign table_first = (main_eof && hop_pend_r[wr_beat.cls]) ? hop_cell_r[wr_beat.cls] : frame_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_we_r <= 1'b0;
    end else begin
      frame_we_r <= (wr_eof && !scrapped) || (join_go && join_hop && join_table);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_eof) begin
      frame_first_r <= table_first;
      frame_bytes_r <= frame_bytes;
      frame_succ_r  <= alloc_cell;
    end else if (join_go) begin
      frame_first_r <= hop_pend_r[join_class] ? hop_cell_r[join_class] : join_tail;
      frame_bytes_r <= run_bytes_r[join_class][0];
      frame_succ_r  <= run_succ_r[join_class][0];
    end
  end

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
      .i_append       (append && !pend_head.scrapped && !pend_head.side),
      .i_append_class (pend_head.cls),
      .i_append_count (pend_head.join_entry ? pend_head.count : CELL_CNT_W'(1)),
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
          bytes: wr_go ? frame_bytes : run_bytes_r[join_class][0],
          succ: wr_go ? alloc_cell : run_succ_r[join_class][0],
          bytes2: run_bytes_r[join_class][1],
          succ2: run_succ_r[join_class][1],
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
  assign pend_done   = !seq_diff[0][SEQ_W-1] && !seq_diff[1][SEQ_W-1];
  assign append    = pend_valid && pend_done;

  // CLASS COUNTS
  // A join moves the side run's cells to the list and adds the hop cell
  always_comb begin
    frames_nxt     = frames_r;
    cells_nxt      = cells_r;
    side_cells_nxt = side_cells_r;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (append && !pend_head.scrapped && !pend_head.side && pend_head.cls == CLASS_W'(c)) begin
        frames_nxt[c] = frames_nxt[c] + (pend_head.join_entry ? pend_head.count : CELL_CNT_W'(1));
      end
      if (deq_take && i_deq_class == CLASS_W'(c)) begin
        frames_nxt[c] = frames_nxt[c] - 1'b1;
      end

      if (wr_go && wr_beat.cls == CLASS_W'(c)) begin
        cells_nxt[c] = cells_nxt[c] + 1'b1;
        if (!wr_sel && wr0_side) begin
          side_cells_nxt[c] = side_cells_nxt[c] + 1'b1;
        end
      end
      if (rd_issue && rd_issue_class == CLASS_W'(c)) begin
        cells_nxt[c] = cells_nxt[c] - 1'b1;
      end
      if (scrapped && wr_beat.cls == CLASS_W'(c)) begin
        cells_nxt[c] = cells_nxt[c] - CELL_CNT_W'(wr0_cells_r) - 1'b1;
        if (wr0_side) begin
          side_cells_nxt[c] = side_cells_nxt[c] - CELL_CNT_W'(wr0_cells_r) - 1'b1;
        end
      end
      if (join_go && join_class == CLASS_W'(c)) begin
        side_cells_nxt[c] = '0;
        if (join_hop) begin
          cells_nxt[c] = cells_nxt[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r     <= '0;
      cells_r      <= '0;
      side_cells_r <= '0;
      main_cells_r <= '0;
      wr1_append_r <= '0;
    end else begin
      frames_r     <= frames_nxt;
      cells_r      <= cells_nxt;
      side_cells_r <= HAS_WR1 ? side_cells_nxt : '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        main_cells_r[c] <= cells_nxt[c] - (HAS_WR1 ? side_cells_nxt[c] : '0);
      end
      wr1_append_r.valid <= HAS_WR1 && append && pend_head.writer;
      wr1_append_r.cls   <= pend_head.cls;
      wr1_append_r.bytes <= pend_head.bytes;
    end
  end

  assign o_class_cells = cells_r;
  assign o_main_cells = main_cells_r;
  assign o_wr1_append = wr1_append_r;

  // FREE CELLS AND RESERVATION
  // Released cells count as free in the cycle they reach the bitmap.
  // o_avail_cells follows every event after one cycle, one better than
  // AVAIL_LAT, so a one-cell frame that carried no reservation is seen by
  // the next SOF decision. The cells a write takes and the change of the
  // ingress reservation are folded into one term chosen by the beat type,
  // which leaves a single subtraction after the writer select.
  assign free_nxt = free_r - CELL_CNT_W'(push_go) + CELL_CNT_W'(rd_rel_valid)
                  + CELL_CNT_W'(scrap_rel_valid);

  // One cell per class from its first side SOF to its join, for the join
  always_comb begin
    join_resv_nxt = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      join_resv_nxt = join_resv_nxt + $bits(join_resv_nxt)'(HAS_WR1 && side_started_nxt[c]);
    end
  end
  assign resv_nxt = wr0_open_nxt ? CELL_CNT_W'(FRAME_CELLS) - CELL_CNT_W'(wr0_cells_nxt) : '0;

  always_comb begin
    if (join_go) begin
      resv_term = resv_r + CELL_CNT_W'(join_hop);
    end else if (!wr_go) begin
      resv_term = resv_r;
    end else if (wr_sel) begin
      resv_term = resv_r + 1'b1;
    end else if (wr_beat.eof) begin
      resv_term = CELL_CNT_W'(1);
    end else if (wr_beat.sof) begin
      resv_term = CELL_CNT_W'(FRAME_CELLS);
    end else begin
      resv_term = resv_r;
    end
  end

  assign avail_base = (AVAIL_W+1)'(free_r) + (AVAIL_W+1)'(rd_rel_valid)
                    + (AVAIL_W+1)'(scrap_rel_valid) - (AVAIL_W+1)'(i_ext_resv);
  assign avail_wide = avail_base - (AVAIL_W + 1)'(resv_term) - (AVAIL_W + 1)'(join_resv_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r  <= CELL_CNT_W'(NUM_CELLS - TAILS);
      resv_r  <= '0;
      avail_r <= AVAIL_W'(NUM_CELLS - TAILS);
    end else begin
      free_r <= free_nxt;
      resv_r <= resv_nxt;
      if (avail_wide < -(2 ** (AVAIL_W - 1))) begin
        avail_r <= AVAIL_W'(-(2 ** (AVAIL_W - 1)));
      end else begin
        avail_r <= AVAIL_W'(avail_wide);
      end
    end
  end

  assign o_free_cells  = free_r;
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

  a_resv_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r >= resv_r)
  else $error("gtm_cell: free cells %0d below the ingress reservation %0d", free_r, resv_r);

  a_avail_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    avail_wide == (AVAIL_W+1)'(free_nxt) - (AVAIL_W+1)'(resv_nxt) - (AVAIL_W+1)'(i_ext_resv)
                - (AVAIL_W+1)'(join_resv_nxt));

  // One writer per class tail, from SOF to EOF
  a_wr0_not_held_by_wr1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr0_valid && i_wr0_beat.sof && !wr0_side |-> !wr1_open_r[i_wr0_beat.cls])
  else $error("gtm_cell: writer 0 finds the class-%0d tail held by writer 1", i_wr0_beat.cls);

  a_wr1_not_held_by_wr0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr1_valid && o_wr1_ready && i_wr1_beat.sof |-> !wr0_main_class[i_wr1_beat.cls])
  else $error("gtm_cell: writer 1 finds the class-%0d tail held by writer 0", i_wr1_beat.cls);

  if (HAS_WR1) begin : g_join_checks
    // A join never meets a writer-1 frame or a main writer-0 frame of its
    // class, and its request is one pulse per hand-over.
    a_join_no_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      join_go |-> !wr1_open_r[join_class] && !wr0_main_class[join_class])
    else $error("gtm_cell: join of class %0d inside a frame on its main tail", join_class);

    a_join_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_join & join_pend_r) == '0)
    else $error("gtm_cell: join requested again before it was taken");

    a_join_resv :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      join_go && join_hop |-> side_started_r[join_class] && (free_r != '0))
    else $error("gtm_cell: join cell of class %0d was not reserved", join_class);

    a_side_epoch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr1_valid && o_wr1_ready && i_wr1_beat.sof |-> i_wr1_beat.epoch == epoch_r[i_wr1_beat.cls])
    else $error("gtm_cell: writer-1 frame outside the epoch of the class-%0d list", i_wr1_beat.cls);

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      a_main_cells :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(cells_r[c]) == 32'(main_cells_r[c]) + 32'(side_cells_r[c]));
      a_run_empty :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stail_r[c] == rhead_r[c] |-> run_frames_r[c] == '0);
      a_side_cells :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stail_r[c] == rhead_r[c] && !(wr0_open_class[c] && wr0_side_r) |-> side_cells_r[c] == '0)
      else $error("gtm_cell: class %0d holds side cells with an empty side run", c);
      c_join_hop :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
        join_go && join_class == CLASS_W'(c) && join_hop);
      c_join_open_side :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
        join_go && join_class == CLASS_W'(c) && wr0_open_class[c] && wr0_side_r);
    end
  end

  if (HAS_WR1) begin : g_wr1_checks
    a_wr1_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr1_valid && !o_wr1_ready |=> i_wr1_valid && $stable(
        i_wr1_beat
    ));
  end

  a_wr0_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr0_valid |-> (i_wr0_beat.sof == !wr0_open_r)
                    && (i_wr0_beat.sof || i_wr0_beat.cls == wr0_class_r));

  // Writer 1 may change class at any beat, with one open frame per class
  a_wr1_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr1_valid && o_wr1_ready |-> i_wr1_beat.sof == !wr1_open_r[i_wr1_beat.cls])
  else
    $error(
        "gtm_cell: writer-1 %s for class %0d",
        i_wr1_beat.sof ? "SOF inside a frame" : "beat outside a frame",
        i_wr1_beat.cls
    );


  a_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr0_valid && !i_wr0_beat.eof |-> int'(wr0_cells_r) < FRAME_CELLS - 1);

  a_wr1_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr1_valid && o_wr1_ready && !i_wr1_beat.sof && !i_wr1_beat.eof
    |-> int'(wr1_bytes_r[i_wr1_beat.cls]) <= (FRAME_CELLS - 2) * BEAT_BYTES);

  // The frame table takes a writer-1 frame's first cell from the class tail
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wr1_first_seen_r;

  always_ff @(posedge i_clk) begin
    if (wr_go && wr_sel && wr_beat.sof) begin
      wr1_first_seen_r[wr_beat.cls] <= wr_cell;
    end
  end

  a_wr1_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_eof && wr_sel && !wr_beat.sof |-> frame_first == wr1_first_seen_r[wr_beat.cls]);

  a_full_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_go && !wr_beat.eof |-> wr_beat.nbytes == NBYTES_W'(BEAT_BYTES - 1));

  a_deq_has_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deq_take |-> frames_r[i_deq_class] != '0);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_ready_checks
    a_ready_frames :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_class_ready[c] == (frames_r[c] != '0));
  end

  // Lengths presented at each dequeue, in read order. Every frame read must
  // have the length its class showed on o_head_bytes when it was dequeued.
  logic [LEN_W-1:0] deq_bytes_q[$];
  logic [LEN_W-1:0] read_bytes_r;
  logic [LEN_W-1:0] read_bytes;
  logic [LEN_W-1:0] deq_bytes_head;

  assign read_bytes = (o_rd_beat.sof ? '0 : read_bytes_r) + LEN_W'(o_rd_beat.nbytes) + 1'b1;
  logic deq_bytes_known;

  always_comb begin
    deq_bytes_known = (deq_bytes_q.size() != 0);
    deq_bytes_head  = deq_bytes_known ? deq_bytes_q[0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_bytes_q.delete();
      read_bytes_r <= '0;
    end else begin
      if (o_rd_valid) begin
        read_bytes_r <= read_bytes;
        if (o_rd_beat.eof) begin
          void'(deq_bytes_q.pop_front());
        end
      end
      if (deq_take) begin
        deq_bytes_q.push_back(o_head_bytes[i_deq_class]);
      end
    end
  end

  a_read_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && o_rd_beat.eof |-> deq_bytes_known && (read_bytes == deq_bytes_head))
  else
    $error(
        "gtm_cell: frame of %0d bytes read, %0d shown at its dequeue", read_bytes, deq_bytes_head
    );

  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_valid == (pend_count != '0) && (!wr_eof || pend_room));

  if (!HAS_WR1) begin : g_no_wr1_checks
    a_wr1_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_wr1_ready && !o_wr1_append.valid);
  end

  // Shadow state of every cell for the read-after-write rule: a read must
  // find the cell written and no newer write still queued.
  logic [NUM_CELLS-1:0]            written_r;
  int                              queued_r   [NUM_CELLS];
  logic [          1:0][IDX_W-1:0] write_cell;

  function automatic int queued_delta(input logic [IDX_W-1:0] which);
    queued_delta = (push_go && push_cell == which) ? 1 : 0;
    for (int b = 0; b < 2; b++) begin
      if (bank_write[b] && write_cell[b] == which) begin
        queued_delta -= 1;
      end
    end
  endfunction

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      write_cell[b] = {bank_write_addr[b], b[0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      for (int i = 0; i < NUM_CELLS; i++) begin
        queued_r[i] <= 0;
      end
    end else begin
      if (push_go) begin
        written_r[alloc_cell] <= 1'b0;
        queued_r[push_cell]   <= queued_r[push_cell] + queued_delta(push_cell);
      end
      for (int b = 0; b < 2; b++) begin
        if (bank_write[b]) begin
          written_r[write_cell[b]] <= 1'b1;
          queued_r[write_cell[b]]  <= queued_r[write_cell[b]] + queued_delta(write_cell[b]);
        end
      end
    end
  end

  // A side-run cell is never read before its run joins the class list
  typedef struct packed {
    logic               side;
    logic [CLASS_W-1:0] cls;
    int                 gen;
  } side_mark_t;

  side_mark_t side_mark_r[  NUM_CELLS];
  int         joins_r    [NUM_CLASSES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_CELLS; i++) begin
        side_mark_r[i] <= '0;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        joins_r[c] <= 0;
      end
    end else begin
      if (wr_go) begin
        side_mark_r[wr_cell] <= '{
            side: !wr_sel && wr0_side,
            cls: wr_beat.cls,
            gen: joins_r[wr_beat.cls]
        };
      end
      if (join_go) begin
        joins_r[join_class] <= joins_r[join_class] + 1;
      end
    end
  end

  a_side_hidden :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue && side_mark_r[rd_issue_cell].side
    |-> joins_r[side_mark_r[rd_issue_cell].cls] > side_mark_r[rd_issue_cell].gen)
  else $error("gtm_cell: side-run cell %0d read before its join", rd_issue_cell);

  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue |-> written_r[rd_issue_cell] && queued_r[rd_issue_cell] == 0)
  else $error("gtm_cell: read of cell %0d before its write", rd_issue_cell);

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
