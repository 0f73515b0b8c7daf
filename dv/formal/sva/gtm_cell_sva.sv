// Cell conservation, tail ownership and hand-over order of every gtm_cell.
module gtm_cell_sva
  import gtm_pkg::*;
#(
  parameter int NUM_CELLS = POOL_CELLS,
  parameter int NUM_WRITERS = 1,
  parameter int FRAME_CELLS = MAX_FRAME_CELLS,
  parameter int APPEND_BOUND = 24,  // QUEUE_DEPTH * (AGE_LIMIT + 1) of gtm_cell
  localparam int SCRAP_CNT_W = $clog2(FRAME_CELLS + 1)
) (
  input logic                                   i_clk,
  input logic                                   i_rst_n,
  input logic                                   i_wr0_valid,
  input gtm_beat_t                              i_wr0_beat,
  input logic                                   i_wr1_valid,
  input logic                                   o_wr1_ready,
  input gtm_beat_t                              i_wr1_beat,
  input gtm_frame_evt_t                         o_wr1_append,
  input logic [NUM_CLASSES-1:0]                 o_epoch,
  input logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_class_cells,
  input logic [CELL_CNT_W-1:0]                  o_free_cells,
  input logic signed [AVAIL_W-1:0]              o_avail_cells,
  input logic [SCRAP_CNT_W-1:0]                 scrap_held,
  input logic                                   rd_rel_valid,
  input logic                                   scrap_rel_valid,
  input logic                                   append,
  input logic [CLASS_W-1:0]                     append_cls,
  input logic                                   append_writer,
  input logic [NUM_CLASSES-1:0]                 i_join,
  input logic                                   wr_go,
  input logic                                   wr_sel,
  input gtm_beat_t                              wr_beat,
  input logic [$clog2(NUM_CELLS)-1:0]           wr_cell,
  input logic                                   push_go,
  input logic [$clog2(NUM_CELLS)-1:0]           push_cell,
  input logic                                   rd_issue,
  input logic [$clog2(NUM_CELLS)-1:0]           rd_issue_cell,
  input logic [CLASS_W-1:0]                     rd_issue_class,
  input logic                                   join_go,
  input logic [CLASS_W-1:0]                     join_class,
  input logic [NUM_CLASSES-1:0]                 join_pend_r
);

  logic wr1_take;
  logic wr_eof;

  assign wr1_take = i_wr1_valid && o_wr1_ready;
  assign wr_eof   = (i_wr0_valid && i_wr0_beat.eof) || (wr1_take && i_wr1_beat.eof);

  // CELL COUNT
  // Free, waiting for release, and in a class (list, side run, open frame
  // and the unwritten tail cells, one a writer, each class holds).
  int cells_total;

  always_comb begin
    cells_total = int'(o_free_cells) + int'(scrap_held) + int'(rd_rel_valid)
                + int'(scrap_rel_valid);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cells_total += int'(o_class_cells[c]) + NUM_WRITERS;
    end
  end

  // OPEN FRAMES
  // An ingress frame is on the main tail while its epoch is the list's. A
  // join toggles the list epoch, which moves an open side frame to the
  // main tail as the pool does. Pool A has one epoch.
  logic [NUM_CLASSES-1:0] wr1_open_r;
  logic                   wr0_open_r;
  logic [CLASS_W-1:0]     wr0_cls_r;
  logic                   wr0_epoch_r;
  logic                   wr0_main;
  logic                   wr0_sof_main;

  assign wr0_main     = wr0_open_r && (NUM_WRITERS == 1 || wr0_epoch_r == o_epoch[wr0_cls_r]);
  assign wr0_sof_main = i_wr0_valid && i_wr0_beat.sof
                     && (NUM_WRITERS == 1 || i_wr0_beat.epoch == o_epoch[i_wr0_beat.cls]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr1_open_r  <= '0;
      wr0_open_r  <= 1'b0;
      wr0_cls_r   <= '0;
      wr0_epoch_r <= 1'b0;
    end else begin
      if (i_wr0_valid) begin
        wr0_open_r <= !i_wr0_beat.eof;
        wr0_cls_r  <= i_wr0_beat.cls;
        if (i_wr0_beat.sof) begin
          wr0_epoch_r <= i_wr0_beat.epoch;
        end
      end
      if (wr1_take) begin
        wr1_open_r[i_wr1_beat.cls] <= !i_wr1_beat.eof;
      end
    end
  end

  // APPEND AGES
  // Frames are appended in the order of their EOF beats, and a join entry
  // in its place among them, so the oldest waiting entry is the next one
  // appended.
  longint unsigned cycle_r;
  longint unsigned eof_cycle_q[$];
  logic            eof_waiting;
  longint unsigned eof_oldest;

  always_comb begin
    eof_waiting = (eof_cycle_q.size() != 0);
    eof_oldest  = eof_waiting ? eof_cycle_q[0] : cycle_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
      eof_cycle_q.delete();
    end else begin
      cycle_r <= cycle_r + 1;
      if (append && eof_waiting) begin
        void'(eof_cycle_q.pop_front());
      end
      if (wr_eof || (join_go && push_go)) begin
        eof_cycle_q.push_back(cycle_r);
      end
    end
  end

  // FRAME GENERATIONS
  // Every join starts a generation of its class. An ingress frame whose
  // epoch is not the list's belongs to the next one, and a writer-1 frame
  // always to the list's own. Each cell keeps the generation and class of
  // its last write, whether a frame starts in it, and whether it is still
  // unread.
  int                     list_gen_r[NUM_CLASSES];
  int                     read_gen_r[NUM_CLASSES];  // of the last frame start read
  int                     wr0_gen_r;
  int                     wr1_gen_r[NUM_CLASSES];
  int                     beat_gen;
  int                     cell_gen_r[NUM_CELLS];
  logic [CLASS_W-1:0]     cell_cls_r[NUM_CELLS];
  logic [NUM_CELLS-1:0]   cell_start_r;
  logic [NUM_CELLS-1:0]   cell_unread_r;
  logic [NUM_CLASSES-1:0] wr1_open_pool;

  always_comb begin
    if (!wr_beat.sof) begin
      beat_gen = wr_sel ? wr1_gen_r[wr_beat.cls] : wr0_gen_r;
    end else if (NUM_WRITERS > 1 && !wr_sel && wr_beat.epoch != o_epoch[wr_beat.cls]) begin
      beat_gen = list_gen_r[wr_beat.cls] + 1;
    end else begin
      beat_gen = list_gen_r[wr_beat.cls];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        list_gen_r[c] <= 0;
        read_gen_r[c] <= 0;
        wr1_gen_r[c]  <= 0;
      end
      wr0_gen_r     <= 0;
      cell_start_r  <= '0;
      cell_unread_r <= '0;
      wr1_open_pool <= '0;
    end else begin
      if (wr_go) begin
        cell_gen_r[wr_cell]   <= beat_gen;
        cell_cls_r[wr_cell]   <= wr_beat.cls;
        cell_start_r[wr_cell] <= wr_beat.sof;
        if (wr_sel) begin
          wr1_gen_r[wr_beat.cls]     <= beat_gen;
          wr1_open_pool[wr_beat.cls] <= !wr_beat.eof;
        end else begin
          wr0_gen_r <= beat_gen;
        end
      end else if (join_go && push_go) begin
        cell_gen_r[push_cell]   <= list_gen_r[join_class] + 1;
        cell_cls_r[push_cell]   <= join_class;
        cell_start_r[push_cell] <= 1'b0;
      end
      if (push_go) begin
        cell_unread_r[push_cell] <= 1'b1;
      end
      if (rd_issue) begin
        cell_unread_r[rd_issue_cell] <= 1'b0;
        if (cell_start_r[rd_issue_cell]) begin
          read_gen_r[rd_issue_class] <= cell_gen_r[rd_issue_cell];
        end
      end
      if (join_go) begin
        list_gen_r[join_class] <= list_gen_r[join_class] + 1;
      end
    end
  end

  // LIST POSITIONS
  // Good frames of a class are numbered in list order: a frame on the main
  // tail at its EOF, and a side-run frame by its place in the run, behind
  // the main list as it stood at the join. Frame starts must be read in
  // exactly this order, one each.
  int                                            main_count_r[NUM_CLASSES];
  int                                            side_count_r[NUM_CLASSES];
  int                                            starts_read_r[NUM_CLASSES];
  int                                            join_base_r[NUM_CLASSES][int];  // by generation
  int                                            cell_pos_r[NUM_CELLS];
  logic [NUM_CELLS-1:0]                          cell_in_run_r;
  logic [$clog2(NUM_CELLS)-1:0]                  wr0_first_r;
  logic [NUM_CLASSES-1:0][$clog2(NUM_CELLS)-1:0] wr1_first_r;
  logic [$clog2(NUM_CELLS)-1:0]                  eof_first;
  logic                                          eof_good;
  logic                                          eof_in_run;
  int                                            start_pos;

  always_comb begin
    if (wr_beat.sof) begin
      eof_first = wr_cell;
    end else begin
      eof_first = wr_sel ? wr1_first_r[wr_beat.cls] : wr0_first_r;
    end
    eof_good   = wr_go && wr_beat.eof && !(!wr_sel && wr_beat.err);
    eof_in_run = !wr_sel && beat_gen > list_gen_r[wr_beat.cls];
    start_pos  = -1;
    if (!cell_in_run_r[rd_issue_cell]) begin
      start_pos = cell_pos_r[rd_issue_cell];
    end else if (join_base_r[rd_issue_class].exists(cell_gen_r[rd_issue_cell])) begin
      start_pos = join_base_r[rd_issue_class][cell_gen_r[rd_issue_cell]]
                + cell_pos_r[rd_issue_cell];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        main_count_r[c]  <= 0;
        side_count_r[c]  <= 0;
        starts_read_r[c] <= 0;
        join_base_r[c].delete();
      end
      cell_in_run_r <= '0;
    end else begin
      if (wr_go && wr_beat.sof) begin
        if (wr_sel) begin
          wr1_first_r[wr_beat.cls] <= wr_cell;
        end else begin
          wr0_first_r <= wr_cell;
        end
      end
      if (eof_good && eof_in_run) begin
        cell_pos_r[eof_first]     <= side_count_r[wr_beat.cls];
        cell_in_run_r[eof_first]  <= 1'b1;
        side_count_r[wr_beat.cls] <= side_count_r[wr_beat.cls] + 1;
      end else if (eof_good) begin
        cell_pos_r[eof_first]     <= main_count_r[wr_beat.cls];
        cell_in_run_r[eof_first]  <= 1'b0;
        main_count_r[wr_beat.cls] <= main_count_r[wr_beat.cls] + 1;
      end
      if (join_go) begin
        join_base_r[join_class][list_gen_r[join_class] + 1] <= main_count_r[join_class];
        main_count_r[join_class] <= main_count_r[join_class] + side_count_r[join_class];
        side_count_r[join_class] <= 0;
      end
      if (rd_issue && cell_start_r[rd_issue_cell]) begin
        starts_read_r[rd_issue_class] <= starts_read_r[rd_issue_class] + 1;
      end
    end
  end

  // PROPERTIES
  p_conservation: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cells_total == NUM_CELLS)
  else $error("gtm_cell_sva: %0d cells accounted in a pool of %0d", cells_total, NUM_CELLS);
  p_free_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(o_free_cells) <= NUM_CELLS - NUM_WRITERS * NUM_CLASSES)
  else $error("gtm_cell_sva: %0d free cells", o_free_cells);

  // TAIL OWNERSHIP
  // A tail is held from the SOF beat to the EOF beat. Writer 1 writes only
  // main tails.
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    p_main_one_writer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wr0_main && wr0_cls_r == CLASS_W'(c) && wr1_open_r[c]))
    else $error("gtm_cell_sva: class-%0d main tail open on both writers", c);
  end

  p_wr1_not_on_wr0: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr1_take && i_wr1_beat.sof |-> !(wr0_main && wr0_cls_r == i_wr1_beat.cls))
  else $error("gtm_cell_sva: writer-1 SOF of class %0d while writer 0 holds its main tail", i_wr1_beat.cls);
  p_wr0_not_on_wr1: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr0_sof_main |-> !wr1_open_r[i_wr0_beat.cls])
  else $error("gtm_cell_sva: writer-0 SOF of class %0d while writer 1 holds its main tail", i_wr0_beat.cls);
  p_append_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    append |-> eof_waiting)
  else $error("gtm_cell_sva: append without a waiting EOF or join");
  p_append_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eof_waiting |-> cycle_r - eof_oldest <= longint'(APPEND_BOUND))
  else $error("gtm_cell_sva: frame not appended %0d cycles after its EOF", APPEND_BOUND);
  p_wr1_append_follows: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    append && append_writer |=> o_wr1_append.valid && o_wr1_append.cls == $past(append_cls))
  else $error("gtm_cell_sva: writer-1 append not reported");

  // HAND-OVER ORDER
  // Every cell written is read at most once, by its own class, never before
  // the join that puts its generation in the list, and frames of a later
  // generation never ahead of an earlier one
  p_read_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue |-> cell_unread_r[rd_issue_cell])
  else $error("gtm_cell_sva: cell %0d read twice or before its write", rd_issue_cell);
  p_read_class: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue |-> cell_cls_r[rd_issue_cell] == rd_issue_class)
  else $error("gtm_cell_sva: class-%0d read of a cell of class %0d", rd_issue_class,
              cell_cls_r[rd_issue_cell]);
  p_side_hidden: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue |-> cell_gen_r[rd_issue_cell] <= list_gen_r[rd_issue_class])
  else $error("gtm_cell_sva: class-%0d side-run cell %0d read before its join", rd_issue_class,
              rd_issue_cell);
  p_handover_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue && cell_start_r[rd_issue_cell] |-> cell_gen_r[rd_issue_cell] >= read_gen_r[rd_issue_class])
  else $error("gtm_cell_sva: class-%0d frame of generation %0d read after one of %0d", rd_issue_class,
              cell_gen_r[rd_issue_cell], read_gen_r[rd_issue_class]);

  p_read_position: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_issue && cell_start_r[rd_issue_cell] |-> start_pos == starts_read_r[rd_issue_class])
  else $error("gtm_cell_sva: class-%0d frame start %0d read as frame %0d of the list, expected %0d",
              rd_issue_class, rd_issue_cell, starts_read_r[rd_issue_class], start_pos);

  // A join moves the main tail only while no writer holds it, and is not
  // requested again before it is taken
  p_join_no_open: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    join_go |-> !wr1_open_pool[join_class] && !(wr0_main && wr0_cls_r == join_class))
  else $error("gtm_cell_sva: join of class %0d while its main tail is held", join_class);
  p_join_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_join & join_pend_r) == '0)
  else $error("gtm_cell_sva: join requested again before it was taken");

  // POOL B RESERVATIONS
  // Free cells less the ingress reservation, the spill unit's reservations
  // and guarantees and the join cells never fall below zero
  if (NUM_WRITERS > 1) begin : g_resv_floor
    p_avail_floor: assert property (@(posedge i_clk) disable iff (!i_rst_n) o_avail_cells >= 0)
    else $error("gtm_cell_sva: pool B free cells %0d less reservations fell to %0d", o_free_cells,
                o_avail_cells);
  end

endmodule
