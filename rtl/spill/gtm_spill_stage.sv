// Spill staging FIFO that holds whole frames in a double-width RAM.
module gtm_spill_stage
  import gtm_pkg::*;
#(
    parameter  int WORDS      = 256,                    // two beats a word
    parameter  int ROOM_WORDS = 80,                     // one maximum frame plus beats in flight
    parameter  int DESC_DEPTH = 128,
    localparam int PTR_W      = $clog2(WORDS) + 1,
    localparam int DESC_CNT_W = $clog2(DESC_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // FROM ADMISSION
    input  logic      i_in_valid,
    input  gtm_beat_t i_in_beat,
    output logic      o_room,

    // FRAME HEAD
    output logic               o_head_valid,
    output logic [CLASS_W-1:0] o_head_cls,
    output logic [  LEN_W-1:0] o_head_len,
    output logic               o_head_epoch,
    input  logic               i_head_pop,

    // BEATS OF POPPED FRAMES, IN ORDER
    output logic              o_beat_valid,
    output logic [DATA_W-1:0] o_beat_data,
    input  logic              i_beat_ready,

    // STATUS
    output logic [NUM_CLASSES-1:0] o_class_waiting,
    output logic [NUM_CLASSES-1:0][1:0]          o_epoch_held,  // a frame of the class and epoch is here or arriving
    output logic [PTR_W-1:0] o_free_words,
    output logic o_busy
);

  localparam int ADDR_W = $clog2(WORDS);
  localparam int DESC_W = 1 + CLASS_W + LEN_W;
  localparam int FCNT_W = $clog2(DESC_DEPTH + 1);
  localparam int OUT_DEPTH = 2;

  // WRITE SIDE
  logic [  DATA_W-1:0] even_data_r;
  logic                even_full_r;
  logic [   PTR_W-1:0] wr_ptr_r;
  logic [   PTR_W-1:0] frame_start_r;
  logic [   PTR_W-1:0] commit_ptr_r;
  logic [   LEN_W-1:0] frame_bytes_r;
  logic [   WORDS-1:0] odd_valid_r;  // second beat of the word is part of the frame
  logic [  KEEP_W-1:0] in_keep;
  logic [  DATA_W-1:0] in_data;  // null bytes of a tlast beat cleared
  logic                ram_we;
  logic [2*DATA_W-1:0] ram_wdata;
  logic [   LEN_W-1:0] frame_len;
  logic                good_eof;
  logic                bad_eof;

  // Record padding comes from the bytes past the count, which must be zero
  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      in_keep[i] = !i_in_beat.eof || (i_in_beat.nbytes >= NBYTES_W'(i));
      in_data[i*8+:8] = in_keep[i] ? i_in_beat.data[i*8+:8] : 8'h00;
    end
  end

  always_comb begin
    ram_we    = 1'b0;
    ram_wdata = {in_data, even_data_r};
    if (i_in_valid) begin
      if (even_full_r) begin
        ram_we = 1'b1;
      end else if (i_in_beat.eof) begin
        ram_we    = 1'b1;
        ram_wdata = {in_data, in_data};
      end
    end
  end

  assign frame_len = frame_bytes_r + LEN_W'(i_in_beat.nbytes) + LEN_W'(1);
  assign good_eof  = i_in_valid && i_in_beat.eof && !i_in_beat.err;
  assign bad_eof   = i_in_valid && i_in_beat.eof && i_in_beat.err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      even_full_r   <= 1'b0;
      wr_ptr_r      <= '0;
      frame_start_r <= '0;
      commit_ptr_r  <= '0;
      frame_bytes_r <= '0;
    end else if (i_in_valid) begin
      even_full_r   <= !even_full_r && !i_in_beat.eof;
      frame_bytes_r <= i_in_beat.eof ? '0 : frame_bytes_r + LEN_W'(BEAT_BYTES);
      if (bad_eof) begin
        wr_ptr_r <= frame_start_r;
      end else if (ram_we) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (good_eof) begin
        frame_start_r <= wr_ptr_r + 1'b1;
        commit_ptr_r  <= wr_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_in_valid && !even_full_r) begin
      even_data_r <= i_in_beat.data;
    end
    if (ram_we) begin
      odd_valid_r[wr_ptr_r[ADDR_W-1:0]] <= even_full_r;
    end
  end

  // FRAME DESCRIPTORS
  logic                  desc_push_ready;
  logic [    DESC_W-1:0] desc_pop_data;
  logic [DESC_CNT_W-1:0] desc_count;

  gtm_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(good_eof),
      .o_push_ready(desc_push_ready),
      .i_push_data ({i_in_beat.epoch, i_in_beat.cls, frame_len}),
      .o_pop_valid (o_head_valid),
      .i_pop_ready (i_head_pop),
      .o_pop_data  (desc_pop_data),
      .o_count     (desc_count)
  );

  assign o_head_cls   = desc_pop_data[LEN_W+:CLASS_W];
  assign o_head_len   = desc_pop_data[LEN_W-1:0];
  assign o_head_epoch = desc_pop_data[LEN_W+CLASS_W];

  // Frames waiting per class and epoch, and the frame being received
  logic [NUM_CLASSES-1:0][1:0][FCNT_W-1:0] class_frames_r;
  logic                                    in_open_r;
  logic [    CLASS_W-1:0]                  in_cls_r;
  logic                                    in_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_frames_r <= '0;
      in_open_r      <= 1'b0;
      in_cls_r       <= '0;
      in_epoch_r     <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int e = 0; e < 2; e++) begin
          class_frames_r[c][e] <= class_frames_r[c][e]
            + FCNT_W'(good_eof && (i_in_beat.cls == CLASS_W'(c)) && (i_in_beat.epoch == e[0]))
            - FCNT_W'(i_head_pop && o_head_valid && (o_head_cls == CLASS_W'(c))
                      && (o_head_epoch == e[0]));
        end
      end
      if (i_in_valid) begin
        in_open_r <= !i_in_beat.eof;
        if (i_in_beat.sof) begin
          in_cls_r   <= i_in_beat.cls;
          in_epoch_r <= i_in_beat.epoch;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_class_waiting[c] = (class_frames_r[c][0] != '0) || (class_frames_r[c][1] != '0);
      for (int e = 0; e < 2; e++) begin
        o_epoch_held[c][e] = (class_frames_r[c][e] != '0)
          || (in_open_r && (in_cls_r == CLASS_W'(c)) && (in_epoch_r == e[0]))
          || (i_in_valid && i_in_beat.sof && (i_in_beat.cls == CLASS_W'(c))
              && (i_in_beat.epoch == e[0]));
      end
    end
  end

  // READ SIDE
  // Reads use the cycles without a write and keep at most two words ahead.
  logic [   PTR_W-1:0] rd_ptr_r;
  logic                rd_issue;
  logic                rd_pending_r;
  logic                rd_odd_r;
  logic [2*DATA_W-1:0] ram_rdata;
  logic [         1:0] out_count;
  logic                out_push_ready;
  logic                out_valid;
  logic [  2*DATA_W:0] out_data;
  logic                out_pop;
  logic                half_r;  // next beat is the odd half of the head word

  assign rd_issue = !ram_we && (rd_ptr_r != commit_ptr_r)
                    && ({1'b0, out_count} + 3'(rd_pending_r) < 3'(OUT_DEPTH));

  gtm_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(2 * DATA_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_we || rd_issue),
      .i_we   (ram_we),
      .i_addr (ram_we ? wr_ptr_r[ADDR_W-1:0] : rd_ptr_r[ADDR_W-1:0]),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r     <= '0;
      rd_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= rd_issue;
      if (rd_issue) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_odd_r <= odd_valid_r[rd_ptr_r[ADDR_W-1:0]];
    end
  end

  gtm_fifo #(
      .WIDTH     (2 * DATA_W + 1),
      .DEPTH     (OUT_DEPTH),
      .NEVER_FULL(1'b1)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rd_pending_r),
      .o_push_ready(out_push_ready),
      .i_push_data ({rd_odd_r, ram_rdata}),
      .o_pop_valid (out_valid),
      .i_pop_ready (out_pop),
      .o_pop_data  (out_data),
      .o_count     (out_count)
  );

  assign o_beat_valid = out_valid;
  assign o_beat_data  = half_r ? out_data[DATA_W+:DATA_W] : out_data[DATA_W-1:0];
  assign out_pop      = out_valid && i_beat_ready && (half_r || !out_data[2*DATA_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
    end else if (out_valid && i_beat_ready) begin
      half_r <= !half_r && out_data[2*DATA_W];
    end
  end

  // ROOM AND STATUS
  logic [PTR_W-1:0] used_words;

  assign used_words = wr_ptr_r - rd_ptr_r;
  assign o_free_words = PTR_W'(WORDS) - used_words;
  assign o_room       = (o_free_words >= PTR_W'(ROOM_WORDS))
                        && (desc_count <= DESC_CNT_W'(DESC_DEPTH - 16));
  assign o_busy = (wr_ptr_r != rd_ptr_r) || even_full_r || out_valid || rd_pending_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> (used_words != PTR_W'(WORDS)))
  else $error("gtm_spill_stage: staging overflow");

  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) good_eof |-> desc_push_ready)
  else $error("gtm_spill_stage: descriptor overflow");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pending_r |-> out_push_ready);

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat_data
  ));

  a_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_valid |-> (i_in_beat.sof == (frame_bytes_r == '0)))
  else $error("gtm_spill_stage: sof out of place");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);
`endif

endmodule
