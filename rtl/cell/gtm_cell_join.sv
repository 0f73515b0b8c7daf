// Side runs of pool B and their join to the class lists.
module gtm_cell_join
  import gtm_pkg::*;
#(
    parameter int IDX_W = 12,
    parameter int NUM_WRITERS = 1,
    parameter int PEND_DEPTH = 32  // entries of the append FIFO
) (
    input logic i_clk,
    input logic i_rst_n,

    // HAND-OVER REQUESTS
    input logic [NUM_CLASSES-1:0] i_join,

    // WRITE STAGE
    input logic                              i_wr0_valid,
    input logic [            1:0]            i_ready_valid,
    input logic                              i_wr_sel,
    input logic                              i_wr_eof,
    input logic [    CLASS_W-1:0]            i_wr_class,
    input logic                              i_scrapped,
    input logic                              i_main_eof,
    input logic                              i_wr0_side,
    input logic [      LEN_W-1:0]            i_frame_bytes,
    input logic [      IDX_W-1:0]            i_alloc_cell,
    input logic [NUM_CLASSES-1:0][IDX_W-1:0] i_wtail,
    input logic                              i_wr0_open,
    input logic                              i_wr0_side_open,
    input logic [    CLASS_W-1:0]            i_wr0_class,

    // APPENDS OF WRITER-1 FRAMES
    input logic               i_append_wr1,
    input logic [CLASS_W-1:0] i_append_class,

    // SIDE RUNS
    output logic [NUM_CLASSES-1:0]                 o_epoch,       // epoch of the class list
    output logic [NUM_CLASSES-1:0][     IDX_W-1:0] o_stail,
    output logic [NUM_CLASSES-1:0][     IDX_W-1:0] o_rhead,
    output logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] o_run_frames,
    output logic [NUM_CLASSES-1:0]                 o_hop_pend,
    output logic [NUM_CLASSES-1:0][     IDX_W-1:0] o_hop_cell,
    output logic [NUM_CLASSES-1:0]                 o_join_pend,

    // JOIN
    output logic                          o_join_go,
    output logic [CLASS_W-1:0]            o_join_class,
    output logic                          o_join_hop,
    output logic [  IDX_W-1:0]            o_join_tail,
    output logic                          o_join_table,
    output logic [        1:0][LEN_W-1:0] o_join_bytes,  // first two frames of the run
    output logic [        1:0][IDX_W-1:0] o_join_succ
);

  localparam bit HAS_WR1 = (NUM_WRITERS > 1);
  localparam int WAIT_W = $clog2(PEND_DEPTH + 1);

  // SIDE RUN STATE
  logic [NUM_CLASSES-1:0] epoch_r;
  logic [NUM_CLASSES-1:0] epoch_nxt;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] stail_r;  // side tail
  logic [NUM_CLASSES-1:0][IDX_W-1:0] stail_nxt;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] rhead_r;  // side tail at the last join
  logic [NUM_CLASSES-1:0][IDX_W-1:0] rhead_nxt;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] run_frames_r;  // good side EOFs since the join
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] run_frames_nxt;
  logic [NUM_CLASSES-1:0][1:0][LEN_W-1:0] run_bytes_r;  // first two frames of the run
  logic [NUM_CLASSES-1:0][1:0][IDX_W-1:0] run_succ_r;
  logic [NUM_CLASSES-1:0] hop_pend_r;  // hop cell without its table entry
  logic [NUM_CLASSES-1:0] hop_pend_nxt;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] hop_cell_r;
  logic [NUM_CLASSES-1:0][IDX_W-1:0] hop_cell_nxt;

  // JOIN SELECT STATE
  logic [NUM_CLASSES-1:0] join_pend_r;
  logic [NUM_CLASSES-1:0][WAIT_W-1:0] wr1_wait_r;  // writer-1 frames ended, not yet appended
  logic [NUM_CLASSES-1:0] join_ready;
  logic [CLASS_W-1:0] join_rr_r;
  logic [CLASS_W-1:0] join_class;
  logic join_waiting;
  logic join_go;
  logic join_hop;  // the run holds a frame, a hop cell is written
  logic [IDX_W-1:0] join_tail;
  logic join_table;  // the run's first frame is known

  // JOIN SELECT
  // One join a cycle, in a cycle without an ingress beat, round robin from the
  // class after the last one joined. Writer 1 is refused the port then. A
  // class joins only once its writer-1 frames have all been appended, so the
  // merged main tail never takes a writer-0 frame ahead of such an append.
  always_comb begin
    join_class   = '0;
    join_waiting = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      join_ready[c] = join_pend_r[c] && (wr1_wait_r[c] == '0);
    end
    for (int k = NUM_CLASSES - 1; k >= 0; k--) begin
      logic [CLASS_W-1:0] c;
      c = join_rr_r + CLASS_W'(k);
      if (join_ready[c]) begin
        join_class   = c;
        join_waiting = 1'b1;
      end
    end
  end

  assign join_go = HAS_WR1 && i_rst_n && join_waiting && !i_wr0_valid && (i_ready_valid != '0);
  assign join_hop   = (stail_r[join_class] != rhead_r[join_class])
                   || (i_wr0_open && i_wr0_side_open && (i_wr0_class == join_class));
  assign join_tail = i_wtail[join_class];
  assign join_table = (run_frames_r[join_class] != '0);

  // SIDE RUNS
  always_comb begin
    stail_nxt      = stail_r;
    rhead_nxt      = rhead_r;
    epoch_nxt      = epoch_r;
    run_frames_nxt = run_frames_r;
    hop_pend_nxt   = hop_pend_r;
    hop_cell_nxt   = hop_cell_r;
    if (i_wr_eof && !i_scrapped && !i_wr_sel && i_wr0_side) begin
      stail_nxt[i_wr_class]      = i_alloc_cell;
      run_frames_nxt[i_wr_class] = run_frames_r[i_wr_class] + 1'b1;
    end
    if (i_main_eof && !i_scrapped) begin
      hop_pend_nxt[i_wr_class] = 1'b0;
    end

    // The side tail becomes the main tail, and the hop cell waits for its
    // table entry unless the run's first frame has already ended
    if (join_go) begin
      epoch_nxt[join_class] = !epoch_r[join_class];
      if (join_hop) begin
        stail_nxt[join_class]      = i_alloc_cell;
        rhead_nxt[join_class]      = i_alloc_cell;
        run_frames_nxt[join_class] = '0;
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
        stail_r[c] <= IDX_W'(NUM_CLASSES + c);
        rhead_r[c] <= IDX_W'(NUM_CLASSES + c);
      end
      epoch_r      <= '0;
      run_frames_r <= '0;
      hop_pend_r   <= '0;
      hop_cell_r   <= '0;
      join_pend_r  <= '0;
      join_rr_r    <= '0;
      wr1_wait_r   <= '0;
    end else if (HAS_WR1) begin
      stail_r      <= stail_nxt;
      rhead_r      <= rhead_nxt;
      epoch_r      <= epoch_nxt;
      run_frames_r <= run_frames_nxt;
      hop_pend_r   <= hop_pend_nxt;
      hop_cell_r   <= hop_cell_nxt;
      join_pend_r  <= (join_pend_r | i_join) & ~(join_go ? (NUM_CLASSES'(1) << join_class) : '0);
      if (join_go) begin
        join_rr_r <= join_class + 1'b1;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wr1_wait_r[c] <= wr1_wait_r[c]
          + WAIT_W'(i_wr_eof && i_wr_sel && (i_wr_class == CLASS_W'(c)))
          - WAIT_W'(i_append_wr1 && (i_append_class == CLASS_W'(c)));
      end
    end
  end

  // First two good frames of the run
  always_ff @(posedge i_clk) begin
    if (i_wr_eof && !i_scrapped && !i_wr_sel && i_wr0_side && (run_frames_r[i_wr_class] < 2)) begin
      run_bytes_r[i_wr_class][run_frames_r[i_wr_class][0]] <= i_frame_bytes;
      run_succ_r[i_wr_class][run_frames_r[i_wr_class][0]]  <= i_alloc_cell;
    end
  end

  // OUTPUTS
  assign o_epoch      = epoch_r;
  assign o_stail      = stail_r;
  assign o_rhead      = rhead_r;
  assign o_run_frames = run_frames_r;
  assign o_hop_pend   = hop_pend_r;
  assign o_hop_cell   = hop_cell_r;
  assign o_join_pend  = join_pend_r;
  assign o_join_go    = join_go;
  assign o_join_class = join_class;
  assign o_join_hop   = join_hop;
  assign o_join_tail  = join_tail;
  assign o_join_table = join_table;
  assign o_join_bytes = run_bytes_r[join_class];
  assign o_join_succ  = run_succ_r[join_class];

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  if (HAS_WR1) begin : g_join_checks
    a_join_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_join & join_pend_r) == '0)
    else $error("gtm_cell: join requested again before it was taken");

    a_wr1_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_wr1 |-> wr1_wait_r[i_append_class] != '0)
    else $error("gtm_cell: writer-1 append of class %0d without its EOF", i_append_class);

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      a_run_empty :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stail_r[c] == rhead_r[c] |-> run_frames_r[c] == '0);
      c_join_hop :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
        join_go && join_class == CLASS_W'(c) && join_hop);
      c_join_open_side :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
        join_go && join_class == CLASS_W'(c) && i_wr0_open && i_wr0_class == CLASS_W'(c)
        && i_wr0_side_open);
    end
  end
`endif
`endif

endmodule
