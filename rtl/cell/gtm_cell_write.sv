// Pool write port with its class tails, cell counts and free-cell reservation.
module gtm_cell_write
  import gtm_pkg::*;
#(
    parameter int NUM_CELLS = POOL_CELLS,
    parameter int NUM_WRITERS = 1,
    parameter int FRAME_CELLS = MAX_FRAME_CELLS,
    parameter int QUEUE_DEPTH = 8,
    localparam int IDX_W = $clog2(NUM_CELLS),
    localparam int BANK_ADDR_W = IDX_W - 1,
    localparam int QCNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int FCELL_W = $clog2(FRAME_CELLS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // WRITER 0, INGRESS
    input logic      i_wr0_valid,
    input gtm_beat_t i_wr0_beat,

    // WRITER 1, UNPACKER
    input  logic      i_wr1_valid,
    output logic      o_wr1_ready,
    output logic      o_wr1_room,
    input  gtm_beat_t i_wr1_beat,

    // SIDE RUNS AND THE JOIN
    input logic [NUM_CLASSES-1:0]            i_epoch,
    input logic [NUM_CLASSES-1:0][IDX_W-1:0] i_stail,
    input logic [NUM_CLASSES-1:0]            i_hop_pend,
    input logic [NUM_CLASSES-1:0][IDX_W-1:0] i_hop_cell,
    input logic                              i_join_go,
    input logic [    CLASS_W-1:0]            i_join_class,
    input logic                              i_join_hop,
    input logic [      IDX_W-1:0]            i_join_tail,
    input logic                              i_join_table,
    input logic [      LEN_W-1:0]            i_join_bytes,  // first frame of the run
    input logic [      IDX_W-1:0]            i_join_succ,

    // READY CELLS AND BANK QUEUES
    input logic [1:0]                  i_ready_valid,
    input logic [1:0][BANK_ADDR_W-1:0] i_ready_addr,
    input logic [1:0][     QCNT_W-1:0] i_queue_count,

    // WRITE STAGE
    output logic                  o_wr_go,
    output logic                  o_wr_sel,
    output gtm_beat_t             o_wr_beat,
    output logic      [IDX_W-1:0] o_wr_cell,
    output logic                  o_wr_eof,
    output logic                  o_scrapped,
    output logic                  o_main_eof,
    output logic                  o_wr0_side,    // the beat belongs to a side frame
    output logic      [LEN_W-1:0] o_frame_bytes, // bytes of the frame up to this beat

    // PUSH AND ALLOCATION
    output logic             o_push_go,
    output logic [IDX_W-1:0] o_push_cell,
    output logic [      1:0] o_push,
    output logic [      1:0] o_take,
    output logic             o_alloc_bank,
    output logic [IDX_W-1:0] o_alloc_cell,

    // WRITER STATE
    output logic [NUM_CLASSES-1:0][IDX_W-1:0] o_wtail,
    output logic                              o_wr0_open,
    output logic [    CLASS_W-1:0]            o_wr0_class,
    output logic                              o_wr0_side_open,  // the open frame is a side frame
    output logic [      IDX_W-1:0]            o_wr0_next,
    output logic [NUM_CLASSES-1:0]            o_wr1_open,
    output logic [NUM_CLASSES-1:0][IDX_W-1:0] o_wr1_next,

    // FRAME TABLE WRITE
    output logic             o_table_we,
    output logic [IDX_W-1:0] o_table_first,
    output logic [LEN_W-1:0] o_table_bytes,
    output logic [IDX_W-1:0] o_table_succ,

    // APPEND, THE HEAD OF THE APPEND FIFO
    input logic                  i_append,
    input logic                  i_append_list,    // not released and not a side frame
    input logic [   CLASS_W-1:0] i_append_class,
    input logic [CELL_CNT_W-1:0] i_append_frames,
    input logic                  i_append_writer,
    input logic [     LEN_W-1:0] i_append_bytes,

    // DEQUEUE, READ AND RELEASE
    input logic               i_deq_take,
    input logic [CLASS_W-1:0] i_deq_class,
    input logic               i_rd_issue,
    input logic [CLASS_W-1:0] i_rd_issue_class,
    input logic               i_rd_rel_valid,
    input logic               i_scrap_rel_valid,

    // COUNTS
    output logic           [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_frames,
    output logic           [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_cells,
    output logic           [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_side_cells,
    output logic           [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_main_cells,
    output logic           [NUM_CLASSES-1:0]                 o_side_started,  // join cell reserved
    output gtm_frame_evt_t                                   o_wr1_append,
    output logic           [ CELL_CNT_W-1:0]                 o_free_cells,
    input  logic           [ CELL_CNT_W-1:0]                 i_ext_resv,
    output logic signed    [    AVAIL_W-1:0]                 o_avail_cells
);

  localparam bit HAS_WR1 = (NUM_WRITERS > 1);
  localparam int TAILS = NUM_CLASSES * NUM_WRITERS;
  localparam int RESV_W = $clog2(NUM_CLASSES + 1);

  // CLASS TAILS
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wtail_r;  // where the next frame is written
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wtail_nxt;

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
  logic wr0_side;
  logic wr0_new_side;
  logic [IDX_W-1:0] wr0_sof_cell;

  // WRITER 1 STATE, ONE SET PER CLASS
  logic [NUM_CLASSES-1:0] wr1_open_r;
  logic [NUM_CLASSES-1:0] wr1_open_nxt;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wr1_next_r;  // cell allocated for the class's next beat
  logic [NUM_CLASSES-1:0][IDX_W-1:0] wr1_next_nxt;
  logic [NUM_CLASSES-1:0][LEN_W-1:0] wr1_bytes_r;  // bytes of the open frame so far

  // WRITE STAGE
  logic wr1_room;
  logic wr_go;
  logic wr_sel;
  gtm_beat_t wr_beat;
  logic [IDX_W-1:0] wr0_cell;
  logic [IDX_W-1:0] wr1_cell;
  logic [IDX_W-1:0] wr_cell;
  logic [IDX_W-1:0] push_cell;
  logic push_go;
  logic pref_bank;
  logic alloc_bank;
  logic [IDX_W-1:0] alloc_cell;
  logic wr_eof;
  logic scrapped;
  logic main_eof;
  logic [LEN_W-1:0] frame_bytes;
  logic [LEN_W-1:0] bytes_before;
  logic [IDX_W-1:0] frame_first;
  logic [IDX_W-1:0] table_first;

  // FRAME TABLE WRITE
  logic frame_we_r;
  logic [IDX_W-1:0] frame_first_r;
  logic [LEN_W-1:0] frame_bytes_r;
  logic [IDX_W-1:0] frame_succ_r;

  // CLASS COUNTS
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] frames_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] frames_nxt;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] cells_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] cells_nxt;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] side_cells_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] main_cells_r;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] side_cells_nxt;
  gtm_frame_evt_t wr1_append_r;

  // FREE AND RESERVED CELLS
  logic [CELL_CNT_W-1:0] free_r;
  logic [CELL_CNT_W-1:0] free_nxt;
  logic [CELL_CNT_W-1:0] resv_r;
  logic [CELL_CNT_W-1:0] resv_nxt;
  logic [CELL_CNT_W-1:0] resv_term;
  logic signed [AVAIL_W:0] avail_base;
  logic signed [AVAIL_W:0] avail_wide;
  logic signed [AVAIL_W-1:0] avail_r;
  logic [NUM_CLASSES-1:0] side_started_r;
  logic [NUM_CLASSES-1:0] side_started_nxt;
  logic [RESV_W-1:0] join_resv_nxt;

  // WRITER SELECT
  // Writer 0 never waits, so writer 1 is offered the port only in cycles
  // without an ingress beat or a join. Writer 1 also waits while a bank queue
  // is half full (to keep the reader's share of the banks) or while no ready
  // cell is queued. It never waits for its class, because the spill unit
  // starts a frame only in the class list's epoch and no writer-0 frame of
  // that epoch can then hold the class tail.
  assign wr1_room    = (i_queue_count[0] < QCNT_W'(QUEUE_DEPTH / 2))
                    && (i_queue_count[1] < QCNT_W'(QUEUE_DEPTH / 2))
                    && (i_ready_valid != '0);
  assign o_wr1_ready = HAS_WR1 && i_rst_n && !i_wr0_valid && !i_join_go && wr1_room;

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
  assign wr0_new_side = i_wr0_beat.epoch != i_epoch[i_wr0_beat.cls];
  assign wr0_side = HAS_WR1 && (i_wr0_beat.sof ? wr0_new_side : wr0_side_r);
  assign wr0_sof_cell = wr0_side ? i_stail[i_wr0_beat.cls] : wtail_r[i_wr0_beat.cls];
  assign wr0_cell = i_wr0_beat.sof ? wr0_sof_cell : wr0_next_r;
  assign wr1_cell = i_wr1_beat.sof ? wtail_r[i_wr1_beat.cls] : wr1_next_r[i_wr1_beat.cls];
  assign wr_cell = wr_sel ? wr1_cell : wr0_cell;
  assign push_go = wr_go || (i_join_go && i_join_hop);
  assign push_cell = wr_go ? wr_cell : i_join_tail;
  assign pref_bank = !push_cell[0];
  assign alloc_bank = i_ready_valid[pref_bank] ? pref_bank : !pref_bank;
  assign alloc_cell = {i_ready_addr[alloc_bank], alloc_bank};
  assign wr_eof = wr_go && wr_beat.eof;
  assign scrapped = wr_eof && !wr_sel && wr_beat.err;
  assign main_eof = wr_eof && (wr_sel || !wr0_side);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      o_push[b] = push_go && (push_cell[0] == b[0]);
      o_take[b] = push_go && (alloc_bank == b[0]);
    end
  end

  // WRITER STATE
  // A writer-1 frame has no first-cell register. It starts in its class
  // tail, which cannot move before the frame's own EOF.
  assign bytes_before = wr_sel ? wr1_bytes_r[i_wr1_beat.cls] : wr0_bytes_r;
  assign frame_bytes  = (wr_beat.sof ? '0 : bytes_before) + LEN_W'(wr_beat.nbytes) + 1'b1;
  assign frame_first  = wr_sel ? wtail_r[i_wr1_beat.cls] : (wr_beat.sof ? wr_cell : wr0_first_r);

  always_comb begin
    wr0_next_nxt  = wr0_next_r;
    wr0_open_nxt  = wr0_open_r;
    wr0_cells_nxt = wr0_cells_r;
    wr0_side_nxt  = wr0_side_r;
    wr1_next_nxt  = wr1_next_r;
    wr1_open_nxt  = wr1_open_r;
    wtail_nxt     = wtail_r;
    if (wr_go && !wr_sel) begin
      wr0_next_nxt  = alloc_cell;
      wr0_open_nxt  = !wr_beat.eof;
      wr0_cells_nxt = wr_beat.eof ? '0 : (wr_beat.sof ? FCELL_W'(1) : wr0_cells_r + 1'b1);
      wr0_side_nxt  = wr0_side;
    end
    if (wr_go && wr_sel) begin
      wr1_next_nxt[wr_beat.cls] = alloc_cell;
      wr1_open_nxt[wr_beat.cls] = !wr_beat.eof;
    end
    if (wr_eof && !scrapped && (wr_sel || !wr0_side)) begin
      wtail_nxt[wr_beat.cls] = alloc_cell;
    end

    // Join, side tail becomes the main tail
    if (i_join_go && i_join_hop) begin
      wtail_nxt[i_join_class] = i_stail[i_join_class];
      if (wr0_open_r && (wr0_class_r == i_join_class)) begin
        wr0_side_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wtail_r[c] <= IDX_W'(c);
      end
      wr0_next_r  <= '0;
      wr0_open_r  <= 1'b0;
      wr0_class_r <= '0;
      wr0_cells_r <= '0;
      wr0_side_r  <= 1'b0;
      wr1_next_r  <= '0;
      wr1_open_r  <= '0;
    end else begin
      wtail_r     <= wtail_nxt;
      wr0_next_r  <= wr0_next_nxt;
      wr0_open_r  <= wr0_open_nxt;
      wr0_cells_r <= wr0_cells_nxt;
      wr0_side_r  <= wr0_side_nxt;
      wr1_next_r  <= wr1_next_nxt;
      wr1_open_r  <= wr1_open_nxt;
      if (wr_go && !wr_sel) begin
        wr0_class_r <= wr_beat.cls;
      end
    end
  end

  // No reset, read only inside a frame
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
  assign table_first = (main_eof && i_hop_pend[wr_beat.cls]) ? i_hop_cell[wr_beat.cls] : frame_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_we_r <= 1'b0;
    end else begin
      frame_we_r <= (wr_eof && !scrapped) || (i_join_go && i_join_hop && i_join_table);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_eof) begin
      frame_first_r <= table_first;
      frame_bytes_r <= frame_bytes;
      frame_succ_r  <= alloc_cell;
    end else if (i_join_go) begin
      frame_first_r <= i_hop_pend[i_join_class] ? i_hop_cell[i_join_class] : i_join_tail;
      frame_bytes_r <= i_join_bytes;
      frame_succ_r  <= i_join_succ;
    end
  end

  // CLASS COUNTS
  // A join moves the side run's cells to the list and adds the hop cell
  always_comb begin
    frames_nxt     = frames_r;
    cells_nxt      = cells_r;
    side_cells_nxt = side_cells_r;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_append && i_append_list && i_append_class == CLASS_W'(c)) begin
        frames_nxt[c] = frames_nxt[c] + i_append_frames;
      end
      if (i_deq_take && i_deq_class == CLASS_W'(c)) begin
        frames_nxt[c] = frames_nxt[c] - 1'b1;
      end

      if (wr_go && wr_beat.cls == CLASS_W'(c)) begin
        cells_nxt[c] = cells_nxt[c] + 1'b1;
        if (!wr_sel && wr0_side) begin
          side_cells_nxt[c] = side_cells_nxt[c] + 1'b1;
        end
      end
      if (i_rd_issue && i_rd_issue_class == CLASS_W'(c)) begin
        cells_nxt[c] = cells_nxt[c] - 1'b1;
      end
      if (scrapped && wr_beat.cls == CLASS_W'(c)) begin
        cells_nxt[c] = cells_nxt[c] - CELL_CNT_W'(wr0_cells_r) - 1'b1;
        if (wr0_side) begin
          side_cells_nxt[c] = side_cells_nxt[c] - CELL_CNT_W'(wr0_cells_r) - 1'b1;
        end
      end
      if (i_join_go && i_join_class == CLASS_W'(c)) begin
        side_cells_nxt[c] = '0;
        if (i_join_hop) begin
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
      wr1_append_r.valid <= HAS_WR1 && i_append && i_append_writer;
      wr1_append_r.cls   <= i_append_class;
      wr1_append_r.bytes <= i_append_bytes;
    end
  end

  // FREE CELLS AND RESERVATION
  // Released cells count as free in the cycle they reach the bitmap.
  // o_avail_cells follows every event after one cycle, one better than
  // AVAIL_LAT, so a one-cell frame that carried no reservation is seen by
  // the next SOF decision. The cells a write takes and the change of the
  // ingress reservation are folded into one term chosen by the beat type,
  // which leaves a single subtraction after the writer select.
  assign free_nxt = free_r - CELL_CNT_W'(push_go) + CELL_CNT_W'(i_rd_rel_valid)
                  + CELL_CNT_W'(i_scrap_rel_valid);

  // Join cell, reserved from the first side SOF
  always_comb begin
    side_started_nxt = side_started_r;
    if (wr_go && !wr_sel && wr_beat.sof && wr0_side) begin
      side_started_nxt[wr_beat.cls] = 1'b1;
    end
    if (i_join_go) begin
      side_started_nxt[i_join_class] = 1'b0;
    end
    join_resv_nxt = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      join_resv_nxt = join_resv_nxt + RESV_W'(HAS_WR1 && side_started_nxt[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_started_r <= '0;
    end else if (HAS_WR1) begin
      side_started_r <= side_started_nxt;
    end
  end

  assign resv_nxt = wr0_open_nxt ? CELL_CNT_W'(FRAME_CELLS) - CELL_CNT_W'(wr0_cells_nxt) : '0;

  always_comb begin
    if (i_join_go) begin
      resv_term = resv_r + CELL_CNT_W'(i_join_hop);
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

  assign avail_base = (AVAIL_W+1)'(free_r) + (AVAIL_W+1)'(i_rd_rel_valid)
                    + (AVAIL_W+1)'(i_scrap_rel_valid) - (AVAIL_W+1)'(i_ext_resv);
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

  // OUTPUTS
  assign o_wr1_room      = wr1_room;
  assign o_wr_go         = wr_go;
  assign o_wr_sel        = wr_sel;
  assign o_wr_beat       = wr_beat;
  assign o_wr_cell       = wr_cell;
  assign o_wr_eof        = wr_eof;
  assign o_scrapped      = scrapped;
  assign o_main_eof      = main_eof;
  assign o_wr0_side      = wr0_side;
  assign o_frame_bytes   = frame_bytes;
  assign o_push_go       = push_go;
  assign o_push_cell     = push_cell;
  assign o_alloc_bank    = alloc_bank;
  assign o_alloc_cell    = alloc_cell;
  assign o_wtail         = wtail_r;
  assign o_wr0_open      = wr0_open_r;
  assign o_wr0_class     = wr0_class_r;
  assign o_wr0_side_open = wr0_side_r;
  assign o_wr0_next      = wr0_next_r;
  assign o_wr1_open      = wr1_open_r;
  assign o_wr1_next      = wr1_next_r;
  assign o_table_we      = frame_we_r;
  assign o_table_first   = frame_first_r;
  assign o_table_bytes   = frame_bytes_r;
  assign o_table_succ    = frame_succ_r;
  assign o_frames        = frames_r;
  assign o_cells         = cells_r;
  assign o_side_cells    = side_cells_r;
  assign o_main_cells    = main_cells_r;
  assign o_side_started  = side_started_r;
  assign o_wr1_append    = wr1_append_r;
  assign o_free_cells    = free_r;
  assign o_avail_cells   = avail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  logic [NUM_CLASSES-1:0] wr0_main_class;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      wr0_main_class[c] = wr0_open_r && (wr0_class_r == CLASS_W'(c)) && !wr0_side_r;
    end
  end

  // One writer per class tail, from SOF to EOF
  a_wr0_not_held_by_wr1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr0_valid && i_wr0_beat.sof && !wr0_side |-> !wr1_open_r[i_wr0_beat.cls])
  else $error("gtm_cell: writer 0 finds the class-%0d tail held by writer 1", i_wr0_beat.cls);

  a_wr1_not_held_by_wr0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr1_valid && o_wr1_ready && i_wr1_beat.sof |-> !wr0_main_class[i_wr1_beat.cls])
  else $error("gtm_cell: writer 1 finds the class-%0d tail held by writer 0", i_wr1_beat.cls);

  if (HAS_WR1) begin : g_wr1_checks
    a_side_epoch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr1_valid && o_wr1_ready && i_wr1_beat.sof |-> i_wr1_beat.epoch == i_epoch[i_wr1_beat.cls])
    else $error("gtm_cell: writer-1 frame outside the epoch of the class-%0d list", i_wr1_beat.cls);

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

  a_resv_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r >= resv_r)
  else $error("gtm_cell: free cells %0d below the ingress reservation %0d", free_r, resv_r);

  a_avail_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    avail_wide == (AVAIL_W+1)'(free_nxt) - (AVAIL_W+1)'(resv_nxt) - (AVAIL_W+1)'(i_ext_resv)
                - (AVAIL_W+1)'(join_resv_nxt));

  a_deq_has_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_deq_take |-> frames_r[i_deq_class] != '0);

  if (HAS_WR1) begin : g_side_checks
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      a_main_cells :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(cells_r[c]) == 32'(main_cells_r[c]) + 32'(side_cells_r[c]));
    end
  end

  a_full_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_go && !wr_beat.eof |-> wr_beat.nbytes == NBYTES_W'(BEAT_BYTES - 1));
`endif
`endif

endmodule
