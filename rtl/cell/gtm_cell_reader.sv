// Pool reader that follows the class chains at one cell a cycle and releases cells as read.
module gtm_cell_reader
  import gtm_pkg::*;
#(
  parameter int IDX_W = 12,
  localparam int ADDR_W = IDX_W - 1
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // FRAME COMMANDS
  input  logic                             i_deq_valid,
  input  logic [CLASS_W-1:0]               i_deq_class,
  output logic                             o_deq_ready,

  // BANK READ PORTS
  input  logic                             i_rd_en,
  input  logic [1:0]                       i_bank_block,
  output logic [1:0]                       o_bank_read,
  output logic [ADDR_W-1:0]                o_bank_addr,
  input  logic [1:0][DATA_W-1:0]           i_bank_data,
  input  logic [1:0][IDX_W-1:0]            i_bank_next,
  input  logic [1:0][NBYTES_W-1:0]         i_bank_nbytes,
  input  logic [1:0]                       i_bank_eof,
  input  logic [1:0]                       i_bank_err,

  // ISSUED CELL
  output logic                             o_issue,
  output logic [IDX_W-1:0]                 o_issue_cell,
  output logic [CLASS_W-1:0]               o_issue_class,

  // RELEASE
  output logic                             o_rel_valid,
  output logic [IDX_W-1:0]                 o_rel_cell,

  // BEATS
  output logic                             o_rd_valid,
  output gtm_beat_t                        o_rd_beat
);

  logic [NUM_CLASSES-1:0][IDX_W-1:0] head_r;  // first cell of the oldest unread frame
  logic [NUM_CLASSES-1:0][IDX_W-1:0] head_nxt;

  logic                 cmd_valid;
  logic [CLASS_W-1:0]   cmd_class;
  logic                 cmd_pop;
  logic [1:0]           cmd_count;
  logic                 cmd_room;

  logic                 rd1_valid_r;  // read issued in the previous cycle
  logic                 rd1_bank_r;
  logic                 rd1_sof_r;
  logic [CLASS_W-1:0]   rd1_class_r;
  logic                 hold_valid_r;  // next cell of the current frame, not yet read
  logic [IDX_W-1:0]     hold_cell_r;
  logic [CLASS_W-1:0]   cur_class_r;

  logic [IDX_W-1:0]     link_next;
  logic                 link_eof;
  logic                 mid_frame;
  logic [IDX_W-1:0]     cont_cell;
  logic                 same_class;
  logic [IDX_W-1:0]     start_cell;
  logic [IDX_W-1:0]     read_cell;
  logic [CLASS_W-1:0]   cell_class;
  logic                 issue;

  logic                 rel_valid_r;
  logic [IDX_W-1:0]     rel_cell_r;
  logic                 rd_valid_r;
  gtm_beat_t            rd_beat_r;

  // COMMAND QUEUE
  // Two entries let the next frame start in the cycle after the last cell
  // of the current one, even for one-cell frames.
  gtm_fifo #(
    .WIDTH (CLASS_W),
    .DEPTH (2)
  ) u_cmd (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_push_valid (i_deq_valid),
    .o_push_ready (cmd_room),
    .i_push_data  (i_deq_class),
    .o_pop_valid  (cmd_valid),
    .i_pop_ready  (cmd_pop),
    .o_pop_data   (cmd_class),
    .o_count      (cmd_count)
  );

  assign o_deq_ready = i_rst_n && cmd_room;

  // NEXT CELL
  // The link word of the cell read last cycle comes straight from the link
  // RAM, so a chain is followed at one cell a cycle with only this mux
  // between the RAM output and the next RAM address. When a frame ends and
  // the next command is for the same class, its head is that same link,
  // one cycle before head_r holds it.
  assign link_next  = i_bank_next[rd1_bank_r];
  assign link_eof   = i_bank_eof[rd1_bank_r];
  assign mid_frame  = rd1_valid_r ? !link_eof : hold_valid_r;
  assign cont_cell  = rd1_valid_r ? link_next : hold_cell_r;
  assign same_class = rd1_valid_r && (cmd_class == rd1_class_r);
  assign start_cell = same_class ? link_next : head_r[cmd_class];
  assign read_cell  = mid_frame ? cont_cell : start_cell;
  assign cell_class = mid_frame ? cur_class_r : cmd_class;
  assign issue      = i_rd_en && (mid_frame || cmd_valid) && !i_bank_block[read_cell[0]];
  assign cmd_pop    = issue && !mid_frame;

  assign o_bank_read[0] = issue && !read_cell[0];
  assign o_bank_read[1] = issue && read_cell[0];
  assign o_bank_addr    = read_cell[IDX_W-1:1];
  assign o_issue        = issue;
  assign o_issue_cell   = read_cell;
  assign o_issue_class  = cell_class;

  // HEADS
  always_comb begin
    head_nxt = head_r;
    if (rd1_valid_r && link_eof) begin
      head_nxt[rd1_class_r] = link_next;
    end
  end

  // Each class's head starts at its reset tail cell, which is cell number
  // class.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        head_r[c] <= IDX_W'(c);
      end
      rd1_valid_r  <= 1'b0;
      rd1_bank_r   <= 1'b0;
      rd1_sof_r    <= 1'b0;
      rd1_class_r  <= '0;
      hold_valid_r <= 1'b0;
      hold_cell_r  <= '0;
      cur_class_r  <= '0;
      rel_valid_r  <= 1'b0;
      rel_cell_r   <= '0;
      rd_valid_r   <= 1'b0;
    end else begin
      head_r       <= head_nxt;
      rd1_valid_r  <= issue;
      hold_valid_r <= mid_frame && !issue;
      rel_valid_r  <= issue;
      rd_valid_r   <= rd1_valid_r;
      if (issue) begin
        rd1_bank_r  <= read_cell[0];
        rd1_sof_r   <= !mid_frame;
        rd1_class_r <= cell_class;
        cur_class_r <= cell_class;
        rel_cell_r  <= read_cell;
      end
      if (mid_frame && !issue) begin
        hold_cell_r <= cont_cell;
      end
    end
  end

  // BEAT OUTPUT
  always_ff @(posedge i_clk) begin
    if (rd1_valid_r) begin
      rd_beat_r.sof    <= rd1_sof_r;
      rd_beat_r.eof    <= link_eof;
      rd_beat_r.cls    <= rd1_class_r;
      rd_beat_r.nbytes <= i_bank_nbytes[rd1_bank_r];
      rd_beat_r.err    <= i_bank_err[rd1_bank_r] && link_eof;
      rd_beat_r.data   <= i_bank_data[rd1_bank_r];
    end
  end

  assign o_rel_valid = rel_valid_r;
  assign o_rel_cell  = rel_cell_r;
  assign o_rd_valid  = rd_valid_r;
  assign o_rd_beat   = rd_beat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  a_deq_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_deq_valid && !o_deq_ready |=> i_deq_valid && $stable(i_deq_class));
  a_issue_enabled: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> i_rd_en && !i_bank_block[read_cell[0]]);
  a_beat_latency: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> ##2 o_rd_valid);
  a_cmd_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_valid == (cmd_count != '0));
  a_known_cell: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> !$isunknown(read_cell));
`endif
`endif

endmodule
