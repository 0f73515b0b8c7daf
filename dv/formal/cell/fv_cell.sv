// Proof harness of the cell pool at four cells per class with both writers.
module fv_cell
  import gtm_pkg::*;
#(
  parameter int NUM_CELLS = 32,
  parameter int FRAME_CELLS = 4
) (
  input logic               i_clk,
  input logic               i_rst_n,
  input logic               i_wr0_valid,
  input logic               i_wr0_sof,
  input logic               i_wr0_eof,
  input logic               i_wr0_err,
  input logic [CLASS_W-1:0] i_wr0_cls,
  input logic               i_wr1_valid,
  input logic               i_wr1_sof,
  input logic               i_wr1_eof,
  input logic               i_wr1_err,
  input logic [CLASS_W-1:0] i_wr1_cls,
  input logic               i_deq_valid,
  input logic [CLASS_W-1:0] i_deq_class,
  input logic               i_rd_en
);

  localparam int FCELL_W = $clog2(FRAME_CELLS + 1);

  gtm_beat_t                              wr0_beat;
  gtm_beat_t                              wr1_beat;
  logic                                   wr1_ready;
  gtm_frame_evt_t                         wr1_append;
  logic                                   deq_ready;
  logic                                   rd_valid;
  gtm_beat_t                              rd_beat;
  logic [NUM_CLASSES-1:0]                 class_ready;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_cells;
  logic [CELL_CNT_W-1:0]                  free_cells;
  logic [CELL_CNT_W-1:0]                  ext_resv;
  logic signed [AVAIL_W-1:0]              avail;

  // Payload and byte counts do not steer the pool, so they are fixed.
  always_comb begin
    wr0_beat        = '0;
    wr0_beat.sof    = i_wr0_sof;
    wr0_beat.eof    = i_wr0_eof;
    wr0_beat.err    = i_wr0_err;
    wr0_beat.cls    = i_wr0_cls;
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
    .i_join        ('0),
    .o_epoch       (),
    .i_deq_valid   (i_deq_valid),
    .i_deq_class   (i_deq_class),
    .o_deq_ready   (deq_ready),
    .i_rd_en       (i_rd_en),
    .o_rd_valid    (rd_valid),
    .o_rd_beat     (rd_beat),
    .o_class_ready (class_ready),
    .o_class_cells (class_cells),
    .o_main_cells  (),
    .o_free_cells  (free_cells),
    .i_ext_resv    (ext_resv),
    .o_avail_cells (avail)
  );

  // ENVIRONMENT STATE
  logic                    init_r = 1'b1;
  logic [1:0]              open_r;
  logic [1:0][CLASS_W-1:0] cls_r;
  logic [1:0][FCELL_W-1:0] cnt_r;
  logic [NUM_CLASSES-1:0][2:0] wr1_hold_r;  // writer-1 frames from SOF to append
  logic [2:0]              wr0_sof_age_r;
  logic [2:0]              wr1_sof_age_r;
  logic                    wr1_wait_r;
  logic [3:0]              wr1_fields_r;
  logic [CLASS_W-1:0]      wr1_cls_r;
  logic                    deq_wait_r;
  logic [CLASS_W-1:0]      deq_class_r;
  logic                    wr1_take;

  assign wr1_take = i_wr1_valid && wr1_ready;

  // The unpacker reserves the rest of its open frame, as the spill unit does.
  assign ext_resv = open_r[1] ? CELL_CNT_W'(FRAME_CELLS) - CELL_CNT_W'(cnt_r[1]) : '0;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      open_r        <= '0;
      cls_r         <= '0;
      cnt_r         <= '0;
      wr1_hold_r    <= '0;
      wr0_sof_age_r <= '1;
      wr1_sof_age_r <= '1;
      wr1_wait_r    <= 1'b0;
      deq_wait_r    <= 1'b0;
    end else begin
      if (i_wr0_valid) begin
        open_r[0] <= !i_wr0_eof;
        cls_r[0]  <= i_wr0_cls;
        cnt_r[0]  <= i_wr0_eof ? '0 : cnt_r[0] + 1'b1;
      end
      if (wr1_take) begin
        open_r[1] <= !i_wr1_eof;
        cls_r[1]  <= i_wr1_cls;
        cnt_r[1]  <= i_wr1_eof ? '0 : cnt_r[1] + 1'b1;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wr1_hold_r[c] <= wr1_hold_r[c] + 3'(wr1_take && i_wr1_sof && i_wr1_cls == CLASS_W'(c))
                       - 3'(wr1_append.valid && wr1_append.cls == CLASS_W'(c));
      end
      wr0_sof_age_r <= (i_wr0_valid && i_wr0_sof) ? '0 : ((wr0_sof_age_r == '1) ? '1 : wr0_sof_age_r + 1'b1);
      wr1_sof_age_r <= (wr1_take && i_wr1_sof) ? '0 : ((wr1_sof_age_r == '1) ? '1 : wr1_sof_age_r + 1'b1);
      wr1_wait_r    <= i_wr1_valid && !wr1_ready;
      deq_wait_r    <= i_deq_valid && !deq_ready;
    end
    wr1_fields_r <= {i_wr1_sof, i_wr1_eof, i_wr1_err, 1'b0};
    wr1_cls_r    <= i_wr1_cls;
    deq_class_r  <= i_deq_class;
  end

  // ASSUMPTIONS
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      // well-formed frames of at most FRAME_CELLS cells
      if (i_wr0_valid) begin
        assume (i_wr0_sof == !open_r[0]);
        assume (i_wr0_sof || i_wr0_cls == cls_r[0]);
        assume (i_wr0_eof || int'(cnt_r[0]) < FRAME_CELLS - 1);
      end
      if (i_wr1_valid) begin
        assume (i_wr1_sof == !open_r[1]);
        assume (i_wr1_sof || i_wr1_cls == cls_r[1]);
        assume (i_wr1_eof || int'(cnt_r[1]) < FRAME_CELLS - 1);
      end

      // admission, with room for a frame the other writer started too
      // recently to show in o_avail_cells
      if (i_wr0_valid && i_wr0_sof) begin
        assume (wr1_hold_r[i_wr0_cls] == '0);
        assume (int'(avail) >= FRAME_CELLS + ((wr1_sof_age_r < 3'd2) ? FRAME_CELLS : 0));
      end
      if (i_wr1_valid && i_wr1_sof) begin
        assume (int'(avail) >= 2 * FRAME_CELLS);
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

  // CHECKS
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (int'(free_cells) <= NUM_CELLS - NUM_CLASSES);
    end
  end

endmodule
