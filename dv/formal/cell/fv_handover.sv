// Proof harness of the pool B hand-over: side runs, joins and epochs driven freely.
module fv_handover
  import gtm_pkg::*;
#(
  parameter int NUM_CELLS = 32,
  parameter int FRAME_CELLS = 4
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_wr0_valid,
  input logic                   i_wr0_sof,
  input logic                   i_wr0_eof,
  input logic                   i_wr0_err,
  input logic [CLASS_W-1:0]     i_wr0_cls,
  input logic                   i_wr0_epoch,
  input logic                   i_wr1_valid,
  input logic                   i_wr1_sof,
  input logic                   i_wr1_eof,
  input logic                   i_wr1_err,
  input logic [CLASS_W-1:0]     i_wr1_cls,
  input logic [NUM_CLASSES-1:0] i_join,
  input logic                   i_deq_valid,
  input logic [CLASS_W-1:0]     i_deq_class,
  input logic                   i_rd_en,
  input logic [CLASS_W-1:0]     i_class,  // watched class, any but fixed
  input logic                   i_mark_x,
  input logic                   i_mark_y
);

  localparam int FCELL_W = $clog2(FRAME_CELLS + 1);
  localparam int HOLD_W = 6;
  localparam int IDX_W = $clog2(NUM_CELLS);

  gtm_beat_t                              wr0_beat;
  gtm_beat_t                              wr1_beat;
  logic                                   wr1_ready;
  gtm_frame_evt_t                         wr1_append;
  logic [NUM_CLASSES-1:0]                 epoch;
  logic                                   deq_ready;
  logic                                   rd_valid;
  gtm_beat_t                              rd_beat;
  logic [NUM_CLASSES-1:0]                 class_ready;
  logic [NUM_CLASSES-1:0][LEN_W-1:0]      head_bytes;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_cells;
  logic [CELL_CNT_W-1:0]                  free_cells;
  logic [CELL_CNT_W-1:0]                  ext_resv;
  logic signed [AVAIL_W-1:0]              avail;

  // Writer 1 carries the list epoch of its class, as the spill unit's gate
  // lets through only frames of that epoch.
  always_comb begin
    wr0_beat        = '0;
    wr0_beat.sof    = i_wr0_sof;
    wr0_beat.eof    = i_wr0_eof;
    wr0_beat.err    = i_wr0_err;
    wr0_beat.cls    = i_wr0_cls;
    wr0_beat.epoch  = i_wr0_epoch;
    wr0_beat.nbytes = NBYTES_W'(BEAT_BYTES - 1);
    wr1_beat        = '0;
    wr1_beat.sof    = i_wr1_sof;
    wr1_beat.eof    = i_wr1_eof;
    wr1_beat.err    = i_wr1_err;
    wr1_beat.cls    = i_wr1_cls;
    wr1_beat.epoch  = epoch[i_wr1_cls];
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
    .i_join        (i_join),
    .o_epoch       (epoch),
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
  logic                                      init_r = 1'b1;
  logic                                      wr0_open_r;
  logic [CLASS_W-1:0]                        wr0_cls_r;
  logic                                      wr0_epoch_r;
  logic [FCELL_W-1:0]                        wr0_cnt_r;
  logic [NUM_CLASSES-1:0]                    wr1_open_r;
  logic [NUM_CLASSES-1:0][FCELL_W-1:0]       wr1_cnt_r;
  logic [NUM_CLASSES-1:0][1:0][HOLD_W-1:0]   wr1_busy_r;  // per epoch, SOF to o_wr1_append
  logic [NUM_CLASSES-1:0]                    adm_epoch_r;  // admission's epoch
  logic [NUM_CLASSES-1:0]                    unit_epoch_r;  // spill unit's epoch
  logic [2:0]                                wr1_sof_age_r;
  logic                                      wr1_wait_r;
  logic [3:0]                                wr1_fields_r;
  logic [CLASS_W-1:0]                        wr1_cls_r;
  logic                                      deq_wait_r;
  logic [CLASS_W-1:0]                        deq_class_r;
  logic                                      wr1_take;
  logic                                      wr0_sof;
  logic                                      wr1_sof;
  logic                                      handover;

  assign wr1_take = i_wr1_valid && wr1_ready;
  assign wr0_sof  = i_wr0_valid && i_wr0_sof;
  assign wr1_sof  = wr1_take && i_wr1_sof;
  assign handover = wr0_sof && (i_wr0_epoch != adm_epoch_r[i_wr0_cls]);

  always_comb begin
    ext_resv = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (wr1_open_r[c]) begin
        ext_resv += CELL_CNT_W'(FRAME_CELLS) - CELL_CNT_W'(wr1_cnt_r[c]);
      end
    end
  end

  // Appends of one class leave in EOF order, so the older epoch goes first
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      wr0_open_r    <= 1'b0;
      wr0_cls_r     <= '0;
      wr0_epoch_r   <= 1'b0;
      wr0_cnt_r     <= '0;
      wr1_open_r    <= '0;
      wr1_cnt_r     <= '0;
      wr1_busy_r    <= '0;
      adm_epoch_r   <= '0;
      unit_epoch_r  <= '0;
      wr1_sof_age_r <= '1;
      wr1_wait_r    <= 1'b0;
      deq_wait_r    <= 1'b0;
    end else begin
      if (i_wr0_valid) begin
        wr0_open_r <= !i_wr0_eof;
        wr0_cls_r  <= i_wr0_cls;
        wr0_cnt_r  <= i_wr0_eof ? '0 : wr0_cnt_r + 1'b1;
        if (i_wr0_sof) begin
          wr0_epoch_r            <= i_wr0_epoch;
          adm_epoch_r[i_wr0_cls] <= i_wr0_epoch;
        end
      end
      if (wr1_take) begin
        wr1_open_r[i_wr1_cls] <= !i_wr1_eof;
        wr1_cnt_r[i_wr1_cls]  <= i_wr1_eof ? '0 : wr1_cnt_r[i_wr1_cls] + 1'b1;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic old;
        old = !epoch[c];
        if (wr1_sof && i_wr1_cls == CLASS_W'(c)) begin
          wr1_busy_r[c][epoch[c]] <= wr1_busy_r[c][epoch[c]] + 1'b1;
        end
        if (wr1_append.valid && wr1_append.cls == CLASS_W'(c)) begin
          if (wr1_busy_r[c][old] != '0) begin
            wr1_busy_r[c][old] <= wr1_busy_r[c][old] - 1'b1;
          end else begin
            wr1_busy_r[c][!old] <= wr1_busy_r[c][!old] - 1'b1
                                 + HOLD_W'(wr1_sof && i_wr1_cls == CLASS_W'(c));
          end
        end
        if (i_join[c]) begin
          unit_epoch_r[c] <= adm_epoch_r[c];
        end
      end
      wr1_sof_age_r <= wr1_sof ? '0 : ((wr1_sof_age_r == '1) ? '1 : wr1_sof_age_r + 1'b1);
      wr1_wait_r    <= i_wr1_valid && !wr1_ready;
      deq_wait_r    <= i_deq_valid && !deq_ready;
    end
    wr1_fields_r <= {i_wr1_sof, i_wr1_eof, i_wr1_err, 1'b0};
    wr1_cls_r    <= i_wr1_cls;
    deq_class_r  <= i_deq_class;
  end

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
        assume (i_wr0_sof || (i_wr0_cls == wr0_cls_r && i_wr0_epoch == wr0_epoch_r));
        assume (i_wr0_eof || int'(wr0_cnt_r) < FRAME_CELLS - 1);
      end
      if (i_wr1_valid) begin
        assume (i_wr1_sof == !wr1_open_r[i_wr1_cls]);
        assume (i_wr1_eof || int'(wr1_cnt_r[i_wr1_cls]) < FRAME_CELLS - 1);
      end

      // Admission. A hand-over starts only once the previous one has
      // joined, and needs one cell more for its join.
      if (wr0_sof) begin
        assume (int'(avail) >= FRAME_CELLS + int'(handover)
                               + ((wr1_sof_age_r < 3'd2) ? FRAME_CELLS : 0));
      end
      if (handover) begin
        assume (adm_epoch_r[i_wr0_cls] == epoch[i_wr0_cls]);
      end
      if (i_wr1_valid && i_wr1_sof) begin
        assume (int'(avail) >= 2 * FRAME_CELLS);
      end

      // A class leaves spill mode without a hand-over only once its
      // spilled frames of the epoch have all been appended
      if (wr0_sof && !handover && i_wr0_epoch == epoch[i_wr0_cls]) begin
        assume (wr1_busy_r[i_wr0_cls][i_wr0_epoch] == '0);
      end

      // Staging holds a spilled frame until the ingress frame of its class
      // and epoch ahead of it has ended
      if (i_wr1_valid && i_wr1_sof) begin
        assume (!(wr0_open_r && wr0_cls_r == i_wr1_cls && wr0_epoch_r == epoch[i_wr1_cls]));
      end

      // Spill unit. Writer 1 starts a frame only in the list epoch and not
      // between a join request and its join. A join is requested once a
      // hand-over has left no frame of the older epoch in the unit.
      if (i_wr1_valid && i_wr1_sof) begin
        assume (unit_epoch_r[i_wr1_cls] == epoch[i_wr1_cls]);
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (i_join[c]) begin
          assume (unit_epoch_r[c] != adm_epoch_r[c] && !wr1_open_r[c]
                  && !(i_wr1_valid && i_wr1_cls == CLASS_W'(c)));
        end
      end

`ifdef FV_ONE_CLASS
      // Traffic of the watched class only, to keep the unrolled model small
      assume (!i_wr0_valid || i_wr0_cls == i_class);
      assume (!i_wr1_valid || i_wr1_cls == i_class);
      assume (!i_deq_valid || i_deq_class == i_class);
      assume ((i_join & ~(NUM_CLASSES'(1) << i_class)) == '0);
`endif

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

  // POOL STATE
  logic [NUM_CLASSES-1:0] pool_wr0_open;
  logic [NUM_CLASSES-1:0] pool_wr0_main;
  logic                   join_watched;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pool_wr0_open[c] = u_dut.wr0_open_r && u_dut.wr0_class_r == CLASS_W'(c);
      pool_wr0_main[c] = pool_wr0_open[c] && !u_dut.wr0_side_r;
    end
  end

  assign join_watched = u_dut.join_go && u_dut.join_class == i_class;

`ifdef FV_HO_WRITER
  // WRITER-1 FRAMES IN THE APPEND FIFO
  // Facts of the append FIFO. A writer-1 frame of the class leaves it only
  // while one is waiting (FIFO task), and every EOF finds room (progress
  // task of the cell harness, with joins and epochs free).
  logic [HOLD_W-1:0] hold1_r;  // SOF to append
  logic [HOLD_W-1:0] pushed_r;
  logic [HOLD_W-1:0] popped_r;
  logic [HOLD_W-1:0] waiting;
  logic              push_watched;
  logic              pop_watched;

  assign push_watched = u_dut.wr_eof && u_dut.pend_room && u_dut.wr_sel
                     && u_dut.wr_beat.cls == i_class;
  assign pop_watched  = u_dut.append && u_dut.pend_head.writer && u_dut.pend_head.cls == i_class;
  assign waiting      = pushed_r - popped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold1_r  <= '0;
      pushed_r <= '0;
      popped_r <= '0;
    end else begin
      hold1_r  <= hold1_r + HOLD_W'(wr1_sof && i_wr1_cls == i_class) - HOLD_W'(pop_watched);
      pushed_r <= pushed_r + HOLD_W'(push_watched);
      popped_r <= popped_r + HOLD_W'(pop_watched);
    end
  end

  always_comb begin
    if (i_rst_n && !init_r) begin
      assume (!u_dut.wr_eof || u_dut.pend_room);
      assume (!pop_watched || waiting != '0);
      assume (7'(waiting) <= 7'(u_dut.pend_count));
    end
  end
`endif

`ifdef FV_ORDER
  // MARKED FRAMES
  // X is any frame of the watched class, and Y any frame of the class
  // admitted after X. A writer-1 frame that starts after X was admitted
  // before X only while X is an ingress side frame whose run has not
  // joined. Both are followed by their first cell, which is watched after
  // its read until it is allocated again.
  typedef enum logic [1:0] {
    MARK_NONE,
    MARK_POOL,
    MARK_READ
  } mark_t;

  mark_t              x_state_r;
  mark_t              y_state_r;
  logic [IDX_W-1:0]   x_cell_r;
  logic [IDX_W-1:0]   y_cell_r;
  logic               x_open_r;  // marked ingress frame not yet ended
  logic               y_open_r;
  logic               x_side_r;
  logic               y_side_r;
  logic               y_one_cell_r;
  logic               x_writer1_r;
  logic               x_joined_r;
  logic               y_joined_r;
  logic               x_reused_r;
  logic               y_reused_r;
  logic               sof_watched;
  logic               sof_writer1;
  logic               sof_side;
  logic               mark_x;
  logic               mark_y;
  logic               x_read;
  logic               y_read;

  assign sof_watched = u_dut.wr_go && u_dut.wr_beat.sof && u_dut.wr_beat.cls == i_class;
  assign sof_writer1 = u_dut.wr_sel;
  assign sof_side    = !sof_writer1 && (i_wr0_epoch != epoch[i_class]);
  assign mark_x      = sof_watched && i_mark_x && x_state_r == MARK_NONE;
  assign mark_y      = sof_watched && i_mark_y && x_state_r != MARK_NONE && y_state_r == MARK_NONE
                    && !(sof_writer1 && x_side_r && !x_joined_r);
  assign x_read      = u_dut.rd_issue && u_dut.rd_issue_cell == x_cell_r && x_state_r == MARK_POOL;
  assign y_read      = u_dut.rd_issue && u_dut.rd_issue_cell == y_cell_r && y_state_r == MARK_POOL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_state_r  <= MARK_NONE;
      y_state_r  <= MARK_NONE;
      x_open_r   <= 1'b0;
      y_open_r   <= 1'b0;
      x_side_r   <= 1'b0;
      y_side_r   <= 1'b0;
      x_joined_r <= 1'b0;
      y_joined_r <= 1'b0;
      x_reused_r <= 1'b0;
      y_reused_r <= 1'b0;
    end else begin
      if (mark_x) begin
        x_state_r   <= MARK_POOL;
        x_cell_r    <= u_dut.wr_cell;
        x_open_r    <= !sof_writer1 && !u_dut.wr_beat.eof;
        x_side_r    <= sof_side;
        x_writer1_r <= sof_writer1;
        x_joined_r  <= 1'b0;
      end
      if (mark_y) begin
        y_state_r  <= MARK_POOL;
        y_cell_r   <= u_dut.wr_cell;
        y_open_r   <= !sof_writer1 && !u_dut.wr_beat.eof;
        y_side_r   <= sof_side;
        y_one_cell_r <= u_dut.wr_beat.eof;
        y_joined_r <= 1'b0;
      end
      if (i_wr0_valid && i_wr0_eof) begin
        x_open_r <= 1'b0;
        y_open_r <= 1'b0;
      end
      if (join_watched) begin
        x_joined_r <= 1'b1;
        y_joined_r <= 1'b1;
      end
      if (x_read) begin
        x_state_r <= MARK_READ;
      end
      if (y_read) begin
        y_state_r <= MARK_READ;
      end
      if (u_dut.push_go && u_dut.alloc_cell == x_cell_r) begin
        x_reused_r <= x_state_r == MARK_READ;
      end
      if (u_dut.push_go && u_dut.alloc_cell == y_cell_r) begin
        y_reused_r <= y_state_r == MARK_READ;
      end
    end
  end

  // LIST POSITION OF X
  // Good frames of the watched class are counted in list order: a frame on
  // the main tail at its EOF, or a side-run frame at the join that moves
  // its run behind the main list. X must be the frame start read at
  // exactly its position, so no frame is lost, repeated or read out of
  // place ahead of it.
  localparam int POS_W = 5;

  logic [NUM_CELLS-1:0] start_cell_r;  // a frame starts in the cell
  logic [POS_W-1:0]     main_count_r;
  logic [POS_W-1:0]     side_count_r;
  logic [POS_W-1:0]     starts_read_r;
  logic [POS_W-1:0]     x_pos_r;
  logic                 x_pos_known_r;
  logic                 x_in_run_r;  // X ended in the side run, position set at the join
  logic                 x_live_r;  // X between its SOF and EOF
  logic                 eof_watched;
  logic                 eof_good;
  logic                 eof_side;
  logic                 x_eof;
  logic                 start_read;

  assign eof_watched = u_dut.wr_eof && u_dut.wr_beat.cls == i_class;
  assign eof_good    = eof_watched && !u_dut.scrapped;
  assign eof_side    = !u_dut.wr_sel && u_dut.wr0_side;
  assign x_eof       = eof_watched && (mark_x || (x_live_r && (u_dut.wr_sel == x_writer1_r)));
  assign start_read  = u_dut.rd_issue && u_dut.rd_issue_class == i_class
                    && start_cell_r[u_dut.rd_issue_cell];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_cell_r  <= '0;
      main_count_r  <= '0;
      side_count_r  <= '0;
      starts_read_r <= '0;
      x_pos_known_r <= 1'b0;
      x_in_run_r    <= 1'b0;
      x_live_r      <= 1'b0;
    end else begin
      if (u_dut.push_go) begin
        start_cell_r[u_dut.push_cell] <= u_dut.wr_go && u_dut.wr_beat.sof;
      end
      if (start_read) begin
        starts_read_r <= starts_read_r + 1'b1;
      end

      // counts in list order
      if (eof_good && !eof_side) begin
        main_count_r <= main_count_r + 1'b1;
      end
      if (eof_good && eof_side) begin
        side_count_r <= side_count_r + 1'b1;
      end
      if (join_watched) begin
        main_count_r <= main_count_r + side_count_r;
        side_count_r <= '0;
      end

      // X
      if (mark_x) begin
        x_live_r <= 1'b1;
      end
      if (x_eof) begin
        x_live_r      <= 1'b0;
        x_pos_known_r <= !eof_side;
        x_in_run_r    <= eof_side;
        x_pos_r       <= eof_side ? side_count_r : main_count_r;
      end
      if (join_watched && x_in_run_r) begin
        x_in_run_r    <= 1'b0;
        x_pos_known_r <= 1'b1;
        x_pos_r       <= main_count_r + x_pos_r;
      end
    end
  end

  // An errored ingress frame is released unread, so marked ones end well
  always_comb begin
    if (i_rst_n && i_wr0_valid && i_wr0_eof && !i_wr0_sof && (x_open_r || y_open_r)) begin
      assume (!i_wr0_err);
    end
    if (i_rst_n && i_wr0_valid && i_wr0_eof && i_wr0_sof && (mark_x || mark_y)) begin
      assume (!i_wr0_err);
    end
  end
`endif

  // PROPERTIES
  always_comb begin
    if (i_rst_n && !init_r) begin
      // One writer per tail, with the join. A writer holds a tail from its
      // SOF beat to its EOF beat, writer 1 only the main tail, and a join
      // moves the main tail only while neither writer holds it.
      a_main_one_writer: assert (!(pool_wr0_main[i_class] && u_dut.wr1_open_r[i_class]));
      if (wr1_sof && i_wr1_cls == i_class) begin
        a_wr1_not_on_wr0: assert (!pool_wr0_main[i_class]);
      end
      if (wr0_sof && i_wr0_cls == i_class && !u_dut.wr0_side) begin
        a_wr0_not_on_wr1: assert (!u_dut.wr1_open_r[i_class]);
      end
      if (join_watched) begin
        a_join_no_open: assert (!u_dut.wr1_open_r[i_class] && !pool_wr0_main[i_class]);
      end
      a_join_once: assert (!(i_join[i_class] && u_dut.join_pend_r[i_class]));

`ifdef FV_HO_WRITER
      // Invariants: the pool's open flags, side flag and join requests
      // agree with the environment.
      a_wr0_open: assert (u_dut.wr0_open_r == wr0_open_r
                          && (!wr0_open_r || u_dut.wr0_class_r == wr0_cls_r));
      a_wr0_side: assert (!wr0_open_r || u_dut.wr0_side_r == (wr0_epoch_r != epoch[wr0_cls_r]));
      a_wr1_open: assert (u_dut.wr1_open_r == wr1_open_r);
      a_join_pend: assert (u_dut.join_pend_r == (unit_epoch_r ^ epoch));
      a_epochs: assert (((adm_epoch_r ~^ epoch) & (unit_epoch_r ^ epoch)) == '0);
      a_wr0_epoch: assert (!wr0_open_r || wr0_epoch_r == adm_epoch_r[wr0_cls_r]);
      a_busy_open: assert (!wr1_open_r[i_class]
                           || wr1_busy_r[i_class][epoch[i_class]] != '0);
      a_pend_count: assert (int'(u_dut.pend_count) <= 32);
      a_busy: assert (7'(wr1_busy_r[i_class][0]) + 7'(wr1_busy_r[i_class][1])
                      == 7'(hold1_r) + 7'(u_dut.wr1_append_r.valid
                                          && u_dut.wr1_append_r.cls == i_class));
      a_hold1: assert (hold1_r == waiting + HOLD_W'(wr1_open_r[i_class]));
      a_join_pend_quiet: assert (!(u_dut.join_pend_r[i_class] && wr1_open_r[i_class]));
      a_wr1_wait: assert (u_dut.u_join.wr1_wait_r[i_class] == waiting);

      // No join of the class while a writer-1 frame of the class has ended
      // and is not yet appended
      if (join_watched) begin
        a_join_after_append: assert (waiting == '0);
      end
`endif

`ifdef FV_ORDER
      // Order, exactly once and the hidden side run
      if (y_read) begin
        a_order: assert (x_state_r == MARK_READ);
        a_side_hidden: assert (!y_side_r || y_joined_r);
      end
      if (x_read) begin
        a_x_side_hidden: assert (!x_side_r || x_joined_r);
        a_x_position: assert (x_pos_known_r && starts_read_r == x_pos_r);
      end
      if (u_dut.rd_issue && u_dut.rd_issue_cell == x_cell_r && x_state_r == MARK_READ) begin
        a_x_once: assert (x_reused_r);
      end
      if (u_dut.rd_issue && u_dut.rd_issue_cell == y_cell_r && y_state_r == MARK_READ) begin
        a_y_once: assert (y_reused_r);
      end
`endif
    end
  end

`ifdef FV_ORDER
  // The case the rule exists for: X spilled before the hand-over, Y in the
  // side run, both read
  always_comb begin
    if (i_rst_n && !init_r) begin
      c_join_run: cover (join_watched && u_dut.join_hop);
      // A requested join held back by a writer-1 frame waiting for its append
      c_join_held: cover (u_dut.join_pend_r[i_class] && u_dut.u_join.wr1_wait_r[i_class] != '0
                          && !i_wr0_valid);
      c_side_read: cover (y_read && y_side_r && x_writer1_r);
      // Y is a one-cell side frame and the last frame of the list, so the
      // whole run up to Y has been read
      c_run_read: cover (y_read && y_side_r && x_writer1_r && y_one_cell_r
                         && starts_read_r + 1'b1 == main_count_r);
    end
  end
`endif

endmodule
