// Proof harness of the cell pool at four cells per class with both writers.
module fv_cell
  import gtm_pkg::*;
#(
  parameter int NUM_CELLS = 32,
  parameter int FRAME_CELLS = 4,
  parameter int APPEND_BOUND = 24  // QUEUE_DEPTH * (AGE_LIMIT + 1) of gtm_cell
) (
  input logic               i_clk,
  input logic               i_rst_n,
  input logic               i_wr0_valid,
  input logic               i_wr0_sof,
  input logic               i_wr0_eof,
  input logic               i_wr0_err,
  input logic [CLASS_W-1:0] i_wr0_cls,
  input logic               i_wr0_epoch,  // progress task only
  input logic               i_wr1_valid,
  input logic               i_wr1_sof,
  input logic               i_wr1_eof,
  input logic               i_wr1_err,
  input logic [CLASS_W-1:0] i_wr1_cls,
  input logic               i_deq_valid,
  input logic [CLASS_W-1:0] i_deq_class,
  input logic               i_rd_en,
  input logic [NUM_CLASSES-1:0] i_join,  // progress task only
  input logic [CLASS_W-1:0] i_class  // class watched by the writer proof, any but fixed
);

  localparam int FCELL_W = $clog2(FRAME_CELLS + 1);
  localparam int HOLD_W = 6;  // LOCK_W of gtm_cell
  localparam int IDX_W = $clog2(NUM_CELLS);
  localparam int SEQ_W = 8;
  localparam int PEND_DEPTH = 32;
  localparam int AGE_W = 6;
  localparam int AGE_LIMIT = 2;  // of gtm_cell_bank

  // Fields of a pend_t entry of gtm_cell, from the top
  localparam int PEND_W = CLASS_W + 4 + CELL_CNT_W + 2 * (LEN_W + IDX_W + SEQ_W);
  localparam int PEND_CLS_LSB = PEND_W - CLASS_W;
  localparam int PEND_WRITER = PEND_CLS_LSB - 1;
  localparam int PEND_SEQ1_LSB = 0;
  localparam int PEND_SEQ0_LSB = SEQ_W;

  logic [NUM_CLASSES-1:0]                 join_req;
  gtm_beat_t                              wr0_beat;
  gtm_beat_t                              wr1_beat;
  logic                                   wr1_ready;
  gtm_frame_evt_t                         wr1_append;
  logic                                   deq_ready;
  logic                                   rd_valid;
  gtm_beat_t                              rd_beat;
  logic [NUM_CLASSES-1:0]                 class_ready;
  logic [NUM_CLASSES-1:0][LEN_W-1:0]      head_bytes;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_cells;
  logic [CELL_CNT_W-1:0]                  free_cells;
  logic [CELL_CNT_W-1:0]                  ext_resv;
  logic signed [AVAIL_W-1:0]              avail;

  // Payload and byte counts do not steer the pool, so they are fixed. The
  // progress task takes joins and ingress epochs freely, with no rule of
  // the spill unit, so side runs and join entries reach the append FIFO.
  always_comb begin
`ifdef FV_PROGRESS
    join_req        = i_join;
`else
    join_req        = '0;
`endif
    wr0_beat        = '0;
    wr0_beat.sof    = i_wr0_sof;
    wr0_beat.eof    = i_wr0_eof;
    wr0_beat.err    = i_wr0_err;
    wr0_beat.cls    = i_wr0_cls;
`ifdef FV_PROGRESS
    wr0_beat.epoch  = i_wr0_epoch;
`endif
    wr0_beat.nbytes = NBYTES_W'(BEAT_BYTES - 1);
    wr1_beat        = '0;
    wr1_beat.sof    = i_wr1_sof;
    wr1_beat.eof    = i_wr1_eof;
    wr1_beat.err    = i_wr1_err;
    wr1_beat.cls    = i_wr1_cls;
    wr1_beat.nbytes = NBYTES_W'(BEAT_BYTES - 1);
  end

  gtm_cell #(
    .NUM_CELLS   (NUM_CELLS),
    .NUM_WRITERS (2),
    .FRAME_CELLS (FRAME_CELLS)
  ) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_wr0_valid   (i_wr0_valid),
    .i_wr0_beat    (wr0_beat),
    .i_wr1_valid   (i_wr1_valid),
    .o_wr1_ready   (wr1_ready),
    .i_wr1_beat    (wr1_beat),
    .o_wr1_append  (wr1_append),
    .i_join        (join_req),
    .o_epoch       (),
    .i_deq_valid   (i_deq_valid),
    .i_deq_class   (i_deq_class),
    .o_deq_ready   (deq_ready),
    .i_rd_en       (i_rd_en),
    .o_rd_valid    (rd_valid),
    .o_rd_beat     (rd_beat),
    .o_class_ready (class_ready),
    .o_head_bytes  (head_bytes),
    .o_class_cells (class_cells),
    .o_main_cells  (),
    .o_free_cells  (free_cells),
    .i_ext_resv    (ext_resv),
    .o_avail_cells (avail)
  );

  // ENVIRONMENT STATE
  logic                                 init_r = 1'b1;
  logic                                 wr0_open_r;
  logic [CLASS_W-1:0]                   wr0_cls_r;
  logic [FCELL_W-1:0]                   wr0_cnt_r;
  logic [NUM_CLASSES-1:0]               wr1_open_r;  // writer 1 may interleave classes
  logic [NUM_CLASSES-1:0][FCELL_W-1:0]  wr1_cnt_r;
  logic [NUM_CLASSES-1:0][HOLD_W-1:0]   wr1_busy_r;  // writer-1 frames from SOF to o_wr1_append
  logic [2:0]                           wr1_sof_age_r;
  logic                                 wr1_wait_r;
  logic [3:0]                           wr1_fields_r;
  logic [CLASS_W-1:0]                   wr1_cls_r;
  logic                                 deq_wait_r;
  logic [CLASS_W-1:0]                   deq_class_r;
  logic                                 wr1_take;
  logic                                 wr0_sof;
  logic                                 wr1_sof;

  assign wr1_take = i_wr1_valid && wr1_ready;
  assign wr0_sof  = i_wr0_valid && i_wr0_sof;
  assign wr1_sof  = wr1_take && i_wr1_sof;

  // The unpacker reserves the rest of each open frame, as the spill unit does
  always_comb begin
    ext_resv = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (wr1_open_r[c]) begin
        ext_resv += CELL_CNT_W'(FRAME_CELLS) - CELL_CNT_W'(wr1_cnt_r[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      wr0_open_r    <= 1'b0;
      wr0_cls_r     <= '0;
      wr0_cnt_r     <= '0;
      wr1_open_r    <= '0;
      wr1_cnt_r     <= '0;
      wr1_busy_r    <= '0;
      wr1_sof_age_r <= '1;
      wr1_wait_r    <= 1'b0;
      deq_wait_r    <= 1'b0;
    end else begin
      if (i_wr0_valid) begin
        wr0_open_r <= !i_wr0_eof;
        wr0_cls_r  <= i_wr0_cls;
        wr0_cnt_r  <= i_wr0_eof ? '0 : wr0_cnt_r + 1'b1;
      end
      if (wr1_take) begin
        wr1_open_r[i_wr1_cls] <= !i_wr1_eof;
        wr1_cnt_r[i_wr1_cls]  <= i_wr1_eof ? '0 : wr1_cnt_r[i_wr1_cls] + 1'b1;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wr1_busy_r[c] <= wr1_busy_r[c] + HOLD_W'(wr1_sof && i_wr1_cls == CLASS_W'(c))
                       - HOLD_W'(wr1_append.valid && wr1_append.cls == CLASS_W'(c));
      end
      wr1_sof_age_r <= wr1_sof ? '0 : ((wr1_sof_age_r == '1) ? '1 : wr1_sof_age_r + 1'b1);
      wr1_wait_r    <= i_wr1_valid && !wr1_ready;
      deq_wait_r    <= i_deq_valid && !deq_ready;
    end
    wr1_fields_r <= {i_wr1_sof, i_wr1_eof, i_wr1_err, 1'b0};
    wr1_cls_r    <= i_wr1_cls;
    deq_class_r  <= i_deq_class;
  end

  // RELEASES NOT YET READY
  // A released cell counts in o_avail_cells a cycle later but reaches a
  // ready queue only four cycles later. At full size the admission
  // threshold of MAX_FRAME_CELLS dwarfs the six cells this can hide, so the
  // harness admits an ingress frame only with FRAME_CELLS available besides
  // the cells released in the last three cycles.
  logic [2:0][1:0] release_hist_r;
  logic [2:0]      release_lag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_hist_r <= '0;
    end else begin
      release_hist_r <= {release_hist_r[1:0],
                         2'(u_dut.rd_rel_valid) + 2'(u_dut.scrap_rel_valid)};
    end
  end

  assign release_lag = 3'(release_hist_r[0]) + 3'(release_hist_r[1]) + 3'(release_hist_r[2]);

  // ASSUMPTIONS
  logic [CLASS_W-1:0] class_r;

  always_ff @(posedge i_clk) begin
    class_r <= i_class;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_class == class_r);
    end
    if (i_rst_n) begin
      // well-formed frames of at most FRAME_CELLS cells
      if (i_wr0_valid) begin
        assume (i_wr0_sof == !wr0_open_r);
        assume (i_wr0_sof || i_wr0_cls == wr0_cls_r);
        assume (i_wr0_eof || int'(wr0_cnt_r) < FRAME_CELLS - 1);
      end
      if (i_wr1_valid) begin
        assume (i_wr1_sof == !wr1_open_r[i_wr1_cls]);
        assume (i_wr1_eof || int'(wr1_cnt_r[i_wr1_cls]) < FRAME_CELLS - 1);
      end

      // admission, with room for a frame the other writer started too
      // recently to show in o_avail_cells, and the spill exit rule
      if (wr0_sof) begin
        assume (wr1_busy_r[i_wr0_cls] == '0);
        assume (int'(avail) >= FRAME_CELLS + ((wr1_sof_age_r < 3'd2) ? FRAME_CELLS : 0));
`ifndef FV_WRITER
`ifndef FV_PROGRESS
`ifndef FV_NO_LAG
        assume (int'(avail) - int'(release_lag) >= FRAME_CELLS);
`endif
`endif
`endif
      end
      if (i_wr1_valid && i_wr1_sof) begin
        assume (int'(avail) >= 2 * FRAME_CELLS);
      end

      // The pool has no class lock, so writer 1 must not start a class
      // while its ingress frame is open. Spill mode keeps them apart.
      if (i_wr1_valid && i_wr1_sof) begin
        assume (!(wr0_open_r && wr0_cls_r == i_wr1_cls));
      end

      // handshakes hold until taken
      if (wr1_wait_r) begin
        assume (i_wr1_valid);
        assume ({i_wr1_sof, i_wr1_eof, i_wr1_err, 1'b0} == wr1_fields_r);
        assume (i_wr1_cls == wr1_cls_r);
      end
      if (deq_wait_r) begin
        assume (i_deq_valid);
        assume (i_deq_class == deq_class_r);
      end
      if (i_deq_valid) begin
        assume (class_ready[i_deq_class]);
      end
    end
  end

  // FRAMES FROM SOF TO APPEND
  // Counted per writer and class from the accepted SOF to the append that
  // takes the frame off the append FIFO
  logic [NUM_CLASSES-1:0][HOLD_W-1:0] hold0_r;
  logic [NUM_CLASSES-1:0][HOLD_W-1:0] hold1_r;
  logic                               append;
  logic [CLASS_W-1:0]                 append_cls;
  logic                               append_writer;

  assign append        = u_dut.append;
  assign append_cls    = u_dut.pend_head.cls;
  assign append_writer = u_dut.pend_head.writer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold0_r <= '0;
      hold1_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        hold0_r[c] <= hold0_r[c] + HOLD_W'(wr0_sof && i_wr0_cls == CLASS_W'(c))
                    - HOLD_W'(append && !append_writer && append_cls == CLASS_W'(c));
        hold1_r[c] <= hold1_r[c] + HOLD_W'(wr1_sof && i_wr1_cls == CLASS_W'(c))
                    - HOLD_W'(append && append_writer && append_cls == CLASS_W'(c));
      end
    end
  end

  // APPEND FIFO CONTENTS
  // Read from the stored words between the read pointer and the count
  logic [4:0]                         pend_rd_ptr;
  logic [4:0]                         pend_wr_ptr;
  logic [5:0]                         pend_count;

  assign pend_rd_ptr = u_dut.u_pend.rd_ptr_r;
  assign pend_wr_ptr = u_dut.u_pend.wr_ptr_r;
  assign pend_count  = u_dut.u_pend.count_r;

  // Per slot: valid, and per bank the cells still queued up to the frame's
  // EOF (left) or the writes made since its last cell was written (late)
  logic [PEND_DEPTH-1:0]                 pend_valid_slot;
  logic [PEND_DEPTH-1:0][4:0]            slot_offset;  // place in the FIFO, 0 at the head
  logic [PEND_DEPTH-1:0][1:0][SEQ_W-1:0] slot_left;
  logic [PEND_DEPTH-1:0][1:0][SEQ_W-1:0] slot_late;
  logic [1:0][3:0]                       bank_count;
  logic [1:0][1:0]                       bank_age;
  logic [1:0][SEQ_W-1:0]                 bank_push_seq;
  logic [1:0][SEQ_W-1:0]                 bank_write_seq;

  assign bank_count[0]     = u_dut.g_bank[0].u_bank.u_queue.count_r;
  assign bank_count[1]     = u_dut.g_bank[1].u_bank.u_queue.count_r;
  assign bank_age[0]       = u_dut.g_bank[0].u_bank.age_r;
  assign bank_age[1]       = u_dut.g_bank[1].u_bank.age_r;
  assign bank_push_seq[0]  = u_dut.g_bank[0].u_bank.push_seq_r;
  assign bank_push_seq[1]  = u_dut.g_bank[1].u_bank.push_seq_r;
  assign bank_write_seq[0] = u_dut.g_bank[0].u_bank.write_seq_r;
  assign bank_write_seq[1] = u_dut.g_bank[1].u_bank.write_seq_r;

  always_comb begin
    for (int i = 0; i < PEND_DEPTH; i++) begin
      logic [PEND_W-1:0] word;
      logic [4:0]        offset;
      word               = u_dut.u_pend.mem_r[i];
      offset             = 5'(i) - pend_rd_ptr;
      slot_offset[i]     = offset;
      pend_valid_slot[i] = (6'(offset) < pend_count);
      slot_left[i][0]    = word[PEND_SEQ0_LSB +: SEQ_W] - bank_write_seq[0];
      slot_left[i][1]    = word[PEND_SEQ1_LSB +: SEQ_W] - bank_write_seq[1];
      slot_late[i][0]    = bank_write_seq[0] - word[PEND_SEQ0_LSB +: SEQ_W];
      slot_late[i][1]    = bank_write_seq[1] - word[PEND_SEQ1_LSB +: SEQ_W];
      if (slot_left[i][0] > SEQ_W'(127)) slot_left[i][0] = '0;
      if (slot_left[i][1] > SEQ_W'(127)) slot_left[i][1] = '0;
    end
  end

  // Frames of class i_class entering and leaving the append FIFO, per writer
  logic [1:0][HOLD_W-1:0] pushed_r;
  logic [1:0][HOLD_W-1:0] popped_r;
  logic [1:0][HOLD_W-1:0] waiting;
  logic [1:0]             push_watched;
  logic [1:0]             pop_watched;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      push_watched[w] = u_dut.wr_eof && u_dut.pend_room && u_dut.wr_beat.cls == i_class
                     && u_dut.wr_sel == w[0];
      pop_watched[w]  = append && append_cls == i_class && append_writer == w[0];
      waiting[w]      = pushed_r[w] - popped_r[w];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
      popped_r <= '0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        pushed_r[w] <= pushed_r[w] + HOLD_W'(push_watched[w]);
        popped_r[w] <= popped_r[w] + HOLD_W'(pop_watched[w]);
      end
    end
  end

  // AGES OF WAITING FRAMES
  // Cycles since the EOF of the frame in each append FIFO slot, or since
  // the join for a join entry
  logic [PEND_DEPTH-1:0][AGE_W-1:0] slot_age_r;
  logic                             pend_push;

  assign pend_push = u_dut.wr_eof || (u_dut.join_go && u_dut.join_hop);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PEND_DEPTH; i++) begin
      if (slot_age_r[i] != '1) begin
        slot_age_r[i] <= slot_age_r[i] + 1'b1;
      end
    end
    if (pend_push && u_dut.pend_room) begin
      slot_age_r[pend_wr_ptr] <= AGE_W'(1);
    end
  end

`ifdef FV_LIST
  // The append FIFO never overflows, as the progress task proves
  always_comb begin
    if (i_rst_n && !init_r) begin
      assume (!u_dut.wr_eof || u_dut.pend_room);
    end
  end
`endif

`ifdef FV_WRITER
  // Facts of the append FIFO proved elsewhere. It never overflows (progress
  // task), and as a gtm_fifo it returns the words pushed, in order (FIFO
  // proof at depth 32), so a frame of the class leaves only while one is
  // waiting, and the frames waiting are no more than its count.
  always_comb begin
    if (i_rst_n && !init_r) begin
      assume (!u_dut.wr_eof || u_dut.pend_room);
      for (int w = 0; w < 2; w++) begin
        assume (!pop_watched[w] || waiting[w] != '0);
      end
      assume (7'(waiting[0]) + 7'(waiting[1]) <= 7'(pend_count));
    end
  end
`endif

  // CONSERVATION
  // Written here rather than taken from gtm_cell, because read_slang
  // defines SYNTHESIS and so drops the RTL's own formal assertions. Every
  // cell is free, waiting for release, in a class list, side run or open
  // frame, or one of the two unwritten cells each class holds (main and
  // side tail, or the next cell of the frame open on that tail).
  localparam int TAILS = 2 * NUM_CLASSES;

  logic [CELL_CNT_W+3:0]             cells_total;
  logic [TAILS-1:0][IDX_W-1:0]       unwritten_cell;
  logic                              unwritten_distinct;
  logic [NUM_CLASSES-1:0]            pool_wr0_open;
  logic [NUM_CLASSES-1:0]            pool_wr0_main;

  always_comb begin
    cells_total = (CELL_CNT_W+4)'(free_cells) + (CELL_CNT_W+4)'(u_dut.scrap_held)
                + (CELL_CNT_W+4)'(u_dut.rd_rel_valid) + (CELL_CNT_W+4)'(u_dut.scrap_rel_valid);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pool_wr0_open[c] = u_dut.wr0_open_r && u_dut.wr0_class_r == CLASS_W'(c);
      pool_wr0_main[c] = pool_wr0_open[c] && !u_dut.wr0_side_r;
      if (u_dut.wr1_open_r[c]) begin
        unwritten_cell[c] = u_dut.wr1_next_r[c];
      end else if (pool_wr0_main[c]) begin
        unwritten_cell[c] = u_dut.wr0_next_r;
      end else begin
        unwritten_cell[c] = u_dut.wtail_r[c];
      end
      unwritten_cell[NUM_CLASSES + c] = (pool_wr0_open[c] && u_dut.wr0_side_r)
                                      ? u_dut.wr0_next_r : u_dut.stail_r[c];
      cells_total += (CELL_CNT_W+4)'(class_cells[c]) + (CELL_CNT_W+4)'(2);
    end
    unwritten_distinct = 1'b1;
    for (int i = 0; i < TAILS; i++) begin
      for (int j = i + 1; j < TAILS; j++) begin
        if (unwritten_cell[i] == unwritten_cell[j]) begin
          unwritten_distinct = 1'b0;
        end
      end
    end
  end

`ifdef FV_LIST
  // LIST STATE
  // Frame numbers per class, counted modulo 64: good EOFs, appends, dequeues
  // and frame starts by the reader. Each cell keeps the number of the frame
  // it was last written in and the bank push number of that write. Each
  // append FIFO slot keeps the number of the frame it carries.
  localparam int FN_W = 6;
  localparam int BANK_ADDR_W = IDX_W - 1;
  localparam int LINK_W = IDX_W + NBYTES_W + 3;
  localparam int ENTRY_W = BANK_ADDR_W + DATA_W + LINK_W;

  logic [NUM_CLASSES-1:0][FN_W-1:0]  eof_num_r;
  logic [NUM_CLASSES-1:0][FN_W-1:0]  append_num_r;
  logic [NUM_CLASSES-1:0][FN_W-1:0]  deq_num_r;
  logic [NUM_CLASSES-1:0][FN_W-1:0]  start_num_r;
  logic [NUM_CELLS-1:0][FN_W-1:0]    cell_frame_r;
  logic [NUM_CELLS-1:0][SEQ_W-1:0]   cell_push_r;
  logic [NUM_CELLS-1:0][FCELL_W-1:0] cell_beat_r;  // place in its frame
  logic [PEND_DEPTH-1:0][FN_W-1:0]   slot_frame_r;
  logic                              reader_start;

  assign reader_start = u_dut.rd_issue && !u_dut.u_reader.mid_frame;

  always_ff @(posedge i_clk) begin
    if (u_dut.wr_go) begin
      cell_frame_r[u_dut.wr_cell] <= eof_num_r[u_dut.wr_beat.cls];
      if (u_dut.wr_beat.sof) begin
        cell_beat_r[u_dut.wr_cell] <= '0;
      end else if (u_dut.wr_sel) begin
        cell_beat_r[u_dut.wr_cell] <= wr1_cnt_r[u_dut.wr_beat.cls];
      end else begin
        cell_beat_r[u_dut.wr_cell] <= wr0_cnt_r;
      end
    end
    if (u_dut.push_go) begin
      cell_push_r[u_dut.push_cell] <= u_dut.push_seq[u_dut.push_cell[0]];
    end
    if (u_dut.wr_eof && u_dut.pend_room) begin
      slot_frame_r[pend_wr_ptr] <= eof_num_r[u_dut.wr_beat.cls];
    end
    if (!i_rst_n) begin
      eof_num_r    <= '0;
      append_num_r <= '0;
      deq_num_r    <= '0;
      start_num_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (u_dut.wr_eof && !u_dut.scrapped && u_dut.wr_beat.cls == CLASS_W'(c)) begin
          eof_num_r[c] <= eof_num_r[c] + 1'b1;
        end
        if (append && u_dut.append_list && append_cls == CLASS_W'(c)) begin
          append_num_r[c] <= append_num_r[c] + FN_W'(u_dut.append_frames);
        end
        if (i_deq_valid && deq_ready && i_deq_class == CLASS_W'(c)) begin
          deq_num_r[c] <= deq_num_r[c] + 1'b1;
        end
        if (reader_start && u_dut.u_reader.cmd_class == CLASS_W'(c)) begin
          start_num_r[c] <= start_num_r[c] + 1'b1;
        end
      end
    end
  end

  // Link word of every cell: the newest write still queued in its bank, else
  // the link RAM
  logic [NUM_CELLS-1:0][LINK_W-1:0]   cell_link;
  logic [NUM_CELLS-1:0]               cell_queued;
  logic [NUM_CELLS-1:0][2:0]          cell_place;  // queue position of the newest write
  logic [1:0][7:0][ENTRY_W-1:0]       queue_entry;
  logic [1:0][2:0]                    queue_head;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      queue_entry[0][k] = u_dut.g_bank[0].u_bank.u_queue.mem_r[k];
      queue_entry[1][k] = u_dut.g_bank[1].u_bank.u_queue.mem_r[k];
    end
    queue_head[0] = u_dut.g_bank[0].u_bank.u_queue.rd_ptr_r;
    queue_head[1] = u_dut.g_bank[1].u_bank.u_queue.rd_ptr_r;
    for (int i = 0; i < NUM_CELLS; i++) begin
      if (i % 2 == 0) begin
        cell_link[i] = u_dut.g_bank[0].u_bank.u_link.g_stored.mem[i/2];
      end else begin
        cell_link[i] = u_dut.g_bank[1].u_bank.u_link.g_stored.mem[i/2];
      end
      cell_queued[i] = 1'b0;
      cell_place[i]  = '0;
      for (int k = 0; k < 8; k++) begin
        if (k < int'(bank_count[i%2])
            && queue_entry[i%2][(int'(queue_head[i%2]) + k) % 8][ENTRY_W-1 -: BANK_ADDR_W]
               == BANK_ADDR_W'(i/2)) begin
          cell_link[i]   = queue_entry[i%2][(int'(queue_head[i%2]) + k) % 8][LINK_W-1:0];
          cell_queued[i] = 1'b1;
          cell_place[i]  = 3'(k);
        end
      end
    end
  end

  function automatic logic held(input logic [IDX_W-1:0] which);
    return !u_dut.placed[which[0]][which[IDX_W-1:1]];
  endfunction

  function automatic logic in_class(input logic [IDX_W-1:0] which, input logic [CLASS_W-1:0] cls);
    return u_dut.class_cells_r[cls][which[0]][which[IDX_W-1:1]];
  endfunction

  // Class of every cell from the class vectors of the pool's check
  logic [NUM_CELLS-1:0][CLASS_W-1:0] cell_class;
  logic [NUM_CELLS-1:0]              class_one;

  always_comb begin
    for (int i = 0; i < NUM_CELLS; i++) begin
      logic [NUM_CLASSES-1:0] bits;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bits[c] = u_dut.class_cells_r[c][i%2][i/2];
      end
      cell_class[i] = '0;
      for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
        if (bits[c]) cell_class[i] = CLASS_W'(c);
      end
      class_one[i] = (bits != '0) && ((bits & (bits - 1'b1)) == '0);
    end
  end

  // List entries of the append FIFO: not scrapped, not side, not a join
  logic [PEND_DEPTH-1:0]              slot_list;
  logic [PEND_DEPTH-1:0][CLASS_W-1:0] slot_cls;

  always_comb begin
    for (int j = 0; j < PEND_DEPTH; j++) begin
      slot_cls[j]  = u_dut.u_pend.mem_r[j][PEND_W-1 -: CLASS_W];
      slot_list[j] = pend_valid_slot[j] && !u_dut.u_pend.mem_r[j][PEND_WRITER-1]
                  && !u_dut.u_pend.mem_r[j][PEND_WRITER-2] && !u_dut.u_pend.mem_r[j][PEND_WRITER-3];
    end
  end

  // A link word is right for a cell of class c in frame f when its next cell
  // is held in class c in frame f (or f + 1 after an EOF), or is the class's
  // unwritten main cell and that frame has not started
  function automatic logic link_ok(input logic [LINK_W-1:0] link, input logic [CLASS_W-1:0] cls,
                                   input logic [FN_W-1:0] frame, input logic [FCELL_W-1:0] beat);
    logic [IDX_W-1:0]   next;
    logic [FN_W-1:0]    want;
    logic [FCELL_W-1:0] want_beat;
    next      = link[LINK_W-1 -: IDX_W];
    want      = frame + FN_W'(link[2]);
    want_beat = link[2] ? '0 : beat + 1'b1;
    return (held(next) && in_class(next, cls) && cell_frame_r[next] == want
            && cell_beat_r[next] == want_beat)
        || (next == unwritten_cell[cls] && want == eof_num_r[cls]
            && want_beat == (wr1_open_r[cls] ? wr1_cnt_r[cls]
                             : (wr0_open_r && wr0_cls_r == cls) ? wr0_cnt_r : '0));
  endfunction
`endif

  // HAND-OVER TIED OFF
  // i_join is low and every beat carries epoch 0, so the side state keeps
  // its reset values. Asserted in every task but progress, which also gives
  // induction the facts it needs.
  logic side_quiet;

  always_comb begin
    side_quiet = u_dut.epoch_r == '0 && u_dut.join_pend_r == '0 && !u_dut.wr0_side_r
              && u_dut.side_started_r == '0 && u_dut.hop_pend_r == '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      side_quiet &= u_dut.stail_r[c] == IDX_W'(NUM_CLASSES + c)
                 && u_dut.rhead_r[c] == IDX_W'(NUM_CLASSES + c)
                 && u_dut.run_frames_r[c] == '0 && u_dut.side_cells_r[c] == '0;
    end
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n && !init_r) begin
`ifndef FV_PROGRESS
      a_side_quiet: assert (side_quiet);
`endif

`ifdef FV_ALLOC
      a_alloc_ready: assert (!u_dut.push_go || u_dut.ready_valid[u_dut.alloc_bank]);
`endif

`ifdef FV_COUNT
      a_count: assert (cells_total == (CELL_CNT_W+4)'(NUM_CELLS));
      a_count_banks: assert (free_cells == CELL_CNT_W'(u_dut.bank_free[0])
                                           + CELL_CNT_W'(u_dut.bank_free[1]));
`endif

`ifdef FV_CONSERVE
      a_conservation: assert (cells_total == (CELL_CNT_W+4)'(NUM_CELLS));
      a_free_banks: assert (free_cells == CELL_CNT_W'(u_dut.bank_free[0])
                                          + CELL_CNT_W'(u_dut.bank_free[1]));
      a_open_exclusive: assert ((pool_wr0_main & u_dut.wr1_open_r) == '0);
      a_unwritten_distinct: assert (unwritten_distinct);
`ifdef FV_ALLOC_ASSUMED
      assume (!u_dut.wr_go || u_dut.ready_valid[u_dut.alloc_bank]);
`else
      a_alloc_ready: assert (!u_dut.wr_go || u_dut.ready_valid[u_dut.alloc_bank]);
`endif
      a_free_bound: assert (int'(free_cells) <= NUM_CELLS - TAILS);
      for (int b = 0; b < 2; b++) begin
        assert (!u_dut.bank_read[b] || !u_dut.bank_block[b]);  // a_read_allowed
        assert (!u_dut.push[b] || bank_count[b] != 4'd8);      // a_queue_room
      end
      a_scrap_room: assert (int'(u_dut.u_scrap.rel_cnt_r) + int'(u_dut.u_scrap.frame_cnt_r)
                            <= FRAME_CELLS);

      // Induction invariants
      a_inv_wr0_open: assert (u_dut.wr0_open_r == wr0_open_r
                              && (!wr0_open_r || u_dut.wr0_class_r == wr0_cls_r));
      a_inv_wr1_open: assert (u_dut.wr1_open_r == wr1_open_r);
      a_inv_wr0_cells: assert (!wr0_open_r || u_dut.u_write.wr0_cells_r == wr0_cnt_r);
      a_inv_scrap_frame: assert (int'(u_dut.u_scrap.frame_cnt_r)
                                 == (wr0_open_r ? int'(wr0_cnt_r) : 0));
      for (int c = 0; c < NUM_CLASSES; c++) begin
        assert (!wr1_open_r[c] || wr1_busy_r[c] != '0);  // a_inv_busy_open
        assert (int'(class_cells[c])  // a_inv_open_cells
                >= (wr0_open_r && wr0_cls_r == CLASS_W'(c) ? int'(wr0_cnt_r) : 0)
                   + (wr1_open_r[c] ? int'(wr1_cnt_r[c]) : 0));
      end
`endif

`ifdef FV_LIST
      a_cell_places: assert (u_dut.places_ok);
      a_issue_held: assert (!u_dut.rd_issue || u_dut.issue_held);

      // Harness beat counts
      assert (wr0_open_r == (wr0_cnt_r != '0) && u_dut.u_write.wr0_cells_r == wr0_cnt_r);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        assert (wr1_open_r[c] == (wr1_cnt_r[c] != '0)
                && int'(wr1_cnt_r[c]) < FRAME_CELLS);  // a_inv_wr1_count
      end

      // FIFO pointers and bank queues
      assert (u_dut.u_reader.u_cmd.count_r <= 2'd2
              && u_dut.u_reader.u_cmd.wr_ptr_r
                 == u_dut.u_reader.u_cmd.rd_ptr_r + 1'(u_dut.u_reader.u_cmd.count_r));
      a_inv_pend_pointers: assert (pend_wr_ptr == pend_rd_ptr + 5'(pend_count)
                                   && int'(pend_count) <= PEND_DEPTH);
      for (int b = 0; b < 2; b++) begin
        assert (bank_count[b] <= 4'd7 && bank_age[b] <= 2'(AGE_LIMIT)
                && (bank_count[b] != '0 || bank_age[b] == '0)
                && bank_push_seq[b] - bank_write_seq[b] == SEQ_W'(bank_count[b]));
      end
      assert (u_dut.g_bank[0].u_bank.u_queue.wr_ptr_r
              == u_dut.g_bank[0].u_bank.u_queue.rd_ptr_r + 3'(bank_count[0]));
      assert (u_dut.g_bank[1].u_bank.u_queue.wr_ptr_r
              == u_dut.g_bank[1].u_bank.u_queue.rd_ptr_r + 3'(bank_count[1]));
      assert (u_dut.g_bank[0].u_alloc.rq_count_r <= 3'd4
              && u_dut.g_bank[0].u_alloc.rq_wr_ptr_r
                 == u_dut.g_bank[0].u_alloc.rq_rd_ptr_r + 2'(u_dut.g_bank[0].u_alloc.rq_count_r));
      assert (u_dut.g_bank[1].u_alloc.rq_count_r <= 3'd4
              && u_dut.g_bank[1].u_alloc.rq_wr_ptr_r
                 == u_dut.g_bank[1].u_alloc.rq_rd_ptr_r + 2'(u_dut.g_bank[1].u_alloc.rq_count_r));

      // Open frames: the class tail is the first cell, held in the open
      // frame. The scrap record's frame region holds the other cells taken,
      // in order, the last being the next cell of the frame.
      begin
        logic [1:0] scrap_rel_end;
        logic [1:0] scrap_frame_end;
        scrap_rel_end   = u_dut.u_scrap.rd_ptr_r + 2'(u_dut.u_scrap.rel_cnt_r);
        scrap_frame_end = u_dut.u_scrap.start_ptr_r + 2'(u_dut.u_scrap.frame_cnt_r);
        assert (u_dut.u_scrap.start_ptr_r == scrap_rel_end
                && u_dut.u_scrap.wr_ptr_r == scrap_frame_end);  // a_inv_scrap_pointers
        assert (u_dut.u_scrap.rel_valid_r == u_dut.scrap_rel_valid);
      end
      if (wr0_open_r) begin
        assert (held(u_dut.wtail_r[wr0_cls_r])
                && in_class(u_dut.wtail_r[wr0_cls_r], wr0_cls_r)
                && cell_frame_r[u_dut.wtail_r[wr0_cls_r]] == eof_num_r[wr0_cls_r]);  // a_inv_wr0_first
        for (int k = 0; k < FRAME_CELLS; k++) begin
          logic [IDX_W-1:0] taken;
          taken = u_dut.u_scrap.mem_r[2'(u_dut.u_scrap.start_ptr_r + 2'(k))];
          if (k < int'(u_dut.u_scrap.frame_cnt_r)) begin
            if (k == int'(u_dut.u_scrap.frame_cnt_r) - 1) begin
              assert (taken == u_dut.wr0_next_r);  // a_inv_scrap_next
            end else begin
              assert (held(taken) && in_class(taken, wr0_cls_r)
                      && cell_frame_r[taken] == eof_num_r[wr0_cls_r]);  // a_inv_scrap_held
            end
            assert (taken != u_dut.wtail_r[wr0_cls_r]);
            for (int j = 0; j < k; j++) begin
              assert (taken != u_dut.u_scrap.mem_r[2'(u_dut.u_scrap.start_ptr_r + 2'(j))]);
            end
          end
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (wr1_open_r[c]) begin
          assert (held(u_dut.wtail_r[c])
                  && in_class(u_dut.wtail_r[c], CLASS_W'(c))
                  && cell_frame_r[u_dut.wtail_r[c]] == eof_num_r[c]);  // a_inv_wr1_first
        end
      end

      // Append FIFO: the list entries of a class carry consecutive frame
      // numbers from the next one to append, and every queued cell of a
      // waiting frame was pushed before the EOF that made its entry
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int waiting_frames;
        waiting_frames = 0;
        for (int j = 0; j < PEND_DEPTH; j++) begin
          if (slot_list[j] && slot_cls[j] == CLASS_W'(c)) begin
            waiting_frames++;
          end
        end
        assert (int'(eof_num_r[c] - append_num_r[c]) == waiting_frames);  // a_inv_waiting_slots
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int busy;
        busy = int'(wr1_open_r[c]) + int'(u_dut.wr1_append_r.valid && u_dut.wr1_append_r.cls == CLASS_W'(c));
        for (int j = 0; j < PEND_DEPTH; j++) begin
          if (pend_valid_slot[j] && u_dut.u_pend.mem_r[j][PEND_WRITER] && slot_cls[j] == CLASS_W'(c)) begin
            busy++;
          end
        end
        assert (int'(wr1_busy_r[c]) == busy);  // a_inv_wr1_busy
      end
      for (int j = 0; j < PEND_DEPTH; j++) begin
        if (pend_valid_slot[j]) begin
          assert (!u_dut.u_pend.mem_r[j][PEND_WRITER-2] && !u_dut.u_pend.mem_r[j][PEND_WRITER-3]
                  && !(u_dut.u_pend.mem_r[j][PEND_WRITER-1]
                       && u_dut.u_pend.mem_r[j][PEND_WRITER]));  // a_inv_slot_kind
        end
      end
      for (int j = 0; j < PEND_DEPTH; j++) begin
        if (slot_list[j]) begin
          int ahead;
          ahead = 0;
          for (int i = 0; i < PEND_DEPTH; i++) begin
            if (slot_list[i] && slot_cls[i] == slot_cls[j] && slot_offset[i] < slot_offset[j]) begin
              ahead++;
            end
          end
          assert (slot_frame_r[j] == append_num_r[slot_cls[j]] + FN_W'(ahead));  // a_inv_slot_frame
        end
      end
      for (int i = 0; i < NUM_CELLS; i++) begin
        if (cell_queued[i]) begin
          assert (cell_push_r[i] == bank_write_seq[i%2] + SEQ_W'(cell_place[i]));  // a_inv_cell_push
          if (held(IDX_W'(i))) begin
            for (int j = 0; j < PEND_DEPTH; j++) begin
              if (slot_list[j] && slot_cls[j] == cell_class[i]
                  && slot_frame_r[j] == cell_frame_r[i]) begin
                assert (slot_left[j][i%2] > SEQ_W'(cell_place[i]));  // a_inv_pushed_before_eof
              end
            end
          end
        end
      end

      // Reader pipeline
      a_inv_rd1_rel: assert (u_dut.u_reader.rd1_valid_r == u_dut.rd_rel_valid
                             && !(u_dut.u_reader.rd1_valid_r && u_dut.u_reader.hold_valid_r));
      if (u_dut.u_reader.rd1_valid_r) begin
        assert (u_dut.u_reader.rd1_bank_r == u_dut.rd_rel_cell[0]);  // a_inv_rd1_bank
        assert (u_dut.u_reader.rd1_class_r == u_dut.u_reader.cur_class_r
                && in_class(u_dut.rd_rel_cell, u_dut.u_reader.rd1_class_r)
                && cell_frame_r[u_dut.rd_rel_cell]
                   == start_num_r[u_dut.u_reader.rd1_class_r] - 1'b1);  // a_inv_rd1_cell
        assert (link_ok({u_dut.u_reader.link_next, NBYTES_W'(0), u_dut.u_reader.link_eof, 2'b00},
                        u_dut.u_reader.rd1_class_r, cell_frame_r[u_dut.rd_rel_cell],
                        cell_beat_r[u_dut.rd_rel_cell]));  // a_inv_rd1_link
      end
      if (u_dut.u_reader.hold_valid_r) begin
        assert (held(u_dut.u_reader.hold_cell_r)
                && in_class(u_dut.u_reader.hold_cell_r, u_dut.u_reader.cur_class_r)
                && cell_frame_r[u_dut.u_reader.hold_cell_r]
                   == start_num_r[u_dut.u_reader.cur_class_r] - 1'b1);  // a_inv_hold_cell
      end
      a_issue_written: assert (!u_dut.rd_issue || !cell_queued[u_dut.rd_issue_cell]);

      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic reading;
        int   commands;
        reading = (u_dut.u_reader.rd1_valid_r || u_dut.u_reader.hold_valid_r)
               && u_dut.u_reader.cur_class_r == CLASS_W'(c);
        commands = 0;
        for (int k = 0; k < 2; k++) begin
          if (k < int'(u_dut.u_reader.u_cmd.count_r)
              && u_dut.u_reader.u_cmd.mem_r[(int'(u_dut.u_reader.u_cmd.rd_ptr_r) + k) % 2]
                 == CLASS_W'(c)) begin
            commands++;
          end
        end

        // Frame counts
        assert (u_dut.frames_r[c] == CELL_CNT_W'(append_num_r[c] - deq_num_r[c])
                && u_dut.frames_r[c] <= CELL_CNT_W'(16));  // a_inv_frames
        assert (int'(u_dut.frames_r[c]) == int'(u_dut.u_reader.head_valid_r[c])
                + int'(u_dut.u_reader.next_valid_r[c]) + int'(u_dut.u_reader.returned[c])
                + int'(u_dut.u_reader.stored_r[c]));  // a_inv_reader_frames
        assert (!u_dut.u_reader.next_valid_r[c] || u_dut.u_reader.head_valid_r[c]);
        assert (!u_dut.u_reader.returned[c]
                || (u_dut.u_reader.head_valid_r[c] && !u_dut.u_reader.next_valid_r[c]));
        assert (int'(deq_num_r[c] - start_num_r[c]) == commands);  // a_inv_commands

        // Next frame to start
        if (!reading) begin
          assert ((held(u_dut.u_reader.head_r[c])
                   && in_class(u_dut.u_reader.head_r[c], CLASS_W'(c))
                   && cell_frame_r[u_dut.u_reader.head_r[c]] == start_num_r[c])
                  || (u_dut.u_reader.head_r[c] == unwritten_cell[c]
                      && eof_num_r[c] == start_num_r[c]));  // a_inv_head
        end
      end

      // Held cells
      for (int i = 0; i < NUM_CELLS; i++) begin
        if (held(i)) begin
          assert (class_one[i]);  // a_inv_class_one
          assert (link_ok(cell_link[i], cell_class[i], cell_frame_r[i], cell_beat_r[i]));  // a_inv_link
          if (cell_queued[i]) begin
            assert (cell_frame_r[i] - append_num_r[cell_class[i]]
                    <= eof_num_r[cell_class[i]]
                       - append_num_r[cell_class[i]]);  // a_inv_queued_late
          end
        end
      end
`endif

`ifdef FV_WRITER
      // The class is free, so what holds for it holds for every class. A
      // tail is held from the SOF beat to the EOF beat.
      a_open_one_writer: assert (!(wr0_open_r && wr0_cls_r == i_class && wr1_open_r[i_class]));
      a_main_one_writer: assert (!(pool_wr0_main[i_class] && u_dut.wr1_open_r[i_class]));
      if (wr1_sof && i_wr1_cls == i_class) begin
        a_wr1_not_on_wr0: assert (!pool_wr0_main[i_class]);
      end
      if (wr0_sof && i_wr0_cls == i_class && !u_dut.wr0_side) begin
        a_wr0_not_on_wr1: assert (!u_dut.wr1_open_r[i_class]);
      end

      // Invariants: the open flags and the frames waiting in the append
      // FIFO agree with the frames counted here.
      a_pend_count: assert (int'(pend_count) <= PEND_DEPTH);
      a_wr0_open: assert (u_dut.wr0_open_r == wr0_open_r
                          && (!wr0_open_r || u_dut.wr0_class_r == wr0_cls_r));
      a_wr1_open: assert (u_dut.wr1_open_r[i_class] == wr1_open_r[i_class]);
      a_wr1_busy: assert (wr1_busy_r[i_class]
                          == hold1_r[i_class] + HOLD_W'(u_dut.wr1_append_r.valid
                                                        && u_dut.wr1_append_r.cls == i_class));
      a_hold0: assert (hold0_r[i_class] == waiting[0] + HOLD_W'(wr0_open_r && wr0_cls_r == i_class));
      a_hold1: assert (hold1_r[i_class] == waiting[1] + HOLD_W'(wr1_open_r[i_class]));
`endif

`ifdef FV_PROGRESS
      // Every frame waiting in the append FIFO had its EOF at most
      // APPEND_BOUND cycles ago, and a frame leaves the FIFO only by being
      // appended, so it is appended within that bound.
      for (int i = 0; i < PEND_DEPTH; i++) begin
        if (pend_valid_slot[i]) begin
          if (u_dut.u_pend.mem_r[i][PEND_WRITER]) begin
            assert (slot_age_r[i] <= AGE_W'(APPEND_BOUND));  // a_append_bound_wr1
          end else begin
            assert (slot_age_r[i] <= AGE_W'(APPEND_BOUND));  // a_append_bound_wr0
          end
        end
      end
      a_pend_room: assert (!pend_push || u_dut.pend_room);
      a_pop_is_append: assert (append == (u_dut.pend_valid && u_dut.pend_done));

      // Invariants. A bank writes its queue head at the latest when the
      // head has waited AGE_LIMIT cycles, so a frame with r cells still
      // queued in a bank is done within 3r cycles less the head's wait.
      // Frames ahead of it are older and done no later.
      a_pend_pointers: assert (pend_wr_ptr == pend_rd_ptr + 5'(pend_count)
                               && int'(pend_count) <= PEND_DEPTH);
      for (int b = 0; b < 2; b++) begin
        assert (bank_count[b] <= 4'd7 && bank_age[b] <= 2'(AGE_LIMIT)
                && (bank_count[b] != '0 || bank_age[b] == '0)
                && bank_push_seq[b] - bank_write_seq[b] == SEQ_W'(bank_count[b]));
      end
      for (int i = 0; i < PEND_DEPTH; i++) begin
        if (pend_valid_slot[i]) begin
          assert (slot_age_r[i] != '0);
          assert (7'(slot_age_r[i]) + 7'(slot_offset[i]) >= 7'(pend_count));
          for (int b = 0; b < 2; b++) begin
            if (slot_left[i][b] != '0) begin
              assert (slot_left[i][b] <= SEQ_W'(bank_count[b])
                      && SEQ_W'(slot_age_r[i]) + 2'd3 * slot_left[i][b]
                         <= SEQ_W'(APPEND_BOUND - 2) + SEQ_W'(bank_age[b]));
            end else begin
              assert (slot_late[i][b] <= SEQ_W'(slot_age_r[i]));
            end
          end
        end
        if (pend_valid_slot[i] && pend_valid_slot[(i + 1) % PEND_DEPTH]
            && 5'(i) != pend_wr_ptr - 1'b1) begin
          assert (slot_age_r[i] > slot_age_r[(i + 1) % PEND_DEPTH]);
        end
      end
`endif
    end
  end

endmodule
