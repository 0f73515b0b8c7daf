// Pool reader that follows the class chains at one cell a cycle.
module gtm_cell_reader
  import gtm_pkg::*;
#(
    parameter int IDX_W = 12,
    localparam int ADDR_W = IDX_W - 1,
    localparam int NUM_CELLS = 1 << IDX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // FRAME TABLE WRITE, ONE PER COMPLETE FRAME
    input logic             i_frame_we,
    input logic [IDX_W-1:0] i_frame_first,
    input logic [LEN_W-1:0] i_frame_bytes,
    input logic [IDX_W-1:0] i_frame_succ,   // first cell of the class's next frame

    // APPEND
    input logic                  i_append,
    input logic [   CLASS_W-1:0] i_append_class,
    input logic [CELL_CNT_W-1:0] i_append_count,   // frames, more than one at a join
    input logic [     LEN_W-1:0] i_append_bytes,
    input logic [     IDX_W-1:0] i_append_succ,
    input logic [     LEN_W-1:0] i_append_bytes2,  // second frame of a join
    input logic [     IDX_W-1:0] i_append_succ2,

    // HEAD FRAMES
    output logic [NUM_CLASSES-1:0]            o_class_ready,
    output logic [NUM_CLASSES-1:0][LEN_W-1:0] o_head_bytes,

    // FRAME COMMANDS
    input  logic               i_deq_valid,
    input  logic [CLASS_W-1:0] i_deq_class,
    output logic               o_deq_ready,

    // BANK READ PORTS
    input  logic                            i_rd_en,
    input  logic [       1:0]               i_bank_block,
    output logic [       1:0]               o_bank_read,
    output logic [ADDR_W-1:0]               o_bank_addr,
    input  logic [       1:0][  DATA_W-1:0] i_bank_data,
    input  logic [       1:0][   IDX_W-1:0] i_bank_next,
    input  logic [       1:0][NBYTES_W-1:0] i_bank_nbytes,
    input  logic [       1:0]               i_bank_eof,
    input  logic [       1:0]               i_bank_err,
    input  logic [       1:0]               i_bank_hop,

    // ISSUED CELL
    output logic               o_issue,
    output logic [  IDX_W-1:0] o_issue_cell,
    output logic [CLASS_W-1:0] o_issue_class,

    // RELEASE
    output logic             o_rel_valid,
    output logic [IDX_W-1:0] o_rel_cell,

    // BEATS
    output logic      o_rd_valid,
    output gtm_beat_t o_rd_beat
);

  logic [NUM_CLASSES-1:0][IDX_W-1:0] head_r;  // first cell of the oldest unread frame
  logic [NUM_CLASSES-1:0][IDX_W-1:0] head_nxt;

  logic cmd_valid;
  logic [CLASS_W-1:0] cmd_class;
  logic cmd_pop;
  logic [1:0] cmd_count;
  logic cmd_room;

  logic rd1_valid_r;  // read issued in the previous cycle
  logic rd1_bank_r;
  logic rd1_sof_r;
  logic [CLASS_W-1:0] rd1_class_r;
  logic hold_valid_r;  // next cell of the current frame, not yet read
  logic [IDX_W-1:0] hold_cell_r;
  logic [CLASS_W-1:0] cur_class_r;

  logic [IDX_W-1:0] link_next;
  logic link_eof;
  logic mid_frame;
  logic [IDX_W-1:0] cont_cell;
  logic same_class;
  logic [IDX_W-1:0] start_cell;
  logic [IDX_W-1:0] read_cell;
  logic [CLASS_W-1:0] cell_class;
  logic issue;

  logic hop_cell;
  logic hop_sof_r;  // a hop cell was read in place of the frame's first cell
  logic rd2_hop_r;
  logic rel_valid_r;
  logic [IDX_W-1:0] rel_cell_r;
  logic rd_valid_r;
  gtm_beat_t rd_beat_r;

  // FRAME LIST
  // Every class keeps its oldest two frames (head and next) in flops. Older
  // frames are only in the frame table, found through link_r.
  typedef struct packed {
    logic [LEN_W-1:0] bytes;
    logic [IDX_W-1:0] succ;
  } frame_entry_t;

  localparam int ENTRY_W = $bits(frame_entry_t);

  logic                                      deq_take;
  logic         [NUM_CLASSES-1:0]            head_valid_r;
  logic         [NUM_CLASSES-1:0]            head_valid_nxt;
  logic         [NUM_CLASSES-1:0][LEN_W-1:0] head_bytes_r;
  logic         [NUM_CLASSES-1:0][LEN_W-1:0] head_bytes_nxt;
  logic         [NUM_CLASSES-1:0]            next_valid_r;
  logic         [NUM_CLASSES-1:0]            next_valid_nxt;
  logic         [NUM_CLASSES-1:0][LEN_W-1:0] next_bytes_r;
  logic         [NUM_CLASSES-1:0][LEN_W-1:0] next_bytes_nxt;
  logic         [NUM_CLASSES-1:0][  IDX_W:0] stored_r;  // frames held only in the table
  logic         [NUM_CLASSES-1:0][  IDX_W:0] stored_nxt;
  logic         [NUM_CLASSES-1:0][IDX_W-1:0] link_r;  // first cell of the oldest frame not in flops
  logic         [NUM_CLASSES-1:0][IDX_W-1:0] link_nxt;
  logic         [NUM_CLASSES-1:0]            returned;
  logic         [NUM_CLASSES-1:0]            direct;
  logic         [NUM_CLASSES-1:0]            direct2;
  logic                                      fetch;
  logic         [      IDX_W-1:0]            fetch_addr;
  logic                                      fetch_valid_r;  // table read issued last cycle
  logic         [    CLASS_W-1:0]            fetch_class_r;
  frame_entry_t                              fetch_entry;
  logic         [    ENTRY_W-1:0]            fetch_bits;
  frame_entry_t                              table_entry;

  // COMMAND QUEUE
  // Two entries let the next frame start in the cycle after the last cell
  // of the current one, even for one-cell frames.
  gtm_fifo #(
      .WIDTH(CLASS_W),
      .DEPTH(2)
  ) u_cmd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_deq_valid),
      .o_push_ready(cmd_room),
      .i_push_data (i_deq_class),
      .o_pop_valid (cmd_valid),
      .i_pop_ready (cmd_pop),
      .o_pop_data  (cmd_class),
      .o_count     (cmd_count)
  );

  assign o_deq_ready    = i_rst_n && cmd_room;

  // NEXT CELL
  // The link word of the cell read last cycle comes straight from the link
  // RAM, so a chain is followed at one cell a cycle with only this mux
  // between the RAM output and the next RAM address. When a frame ends and
  // the next command is for the same class, its head is that same link,
  // one cycle before head_r holds it.
  assign link_next      = i_bank_next[rd1_bank_r];
  assign link_eof       = i_bank_eof[rd1_bank_r];
  assign mid_frame      = rd1_valid_r ? !link_eof : hold_valid_r;
  assign cont_cell      = rd1_valid_r ? link_next : hold_cell_r;
  assign same_class     = rd1_valid_r && (cmd_class == rd1_class_r);
  assign start_cell     = same_class ? link_next : head_r[cmd_class];
  assign read_cell      = mid_frame ? cont_cell : start_cell;
  assign cell_class     = mid_frame ? cur_class_r : cmd_class;
  assign issue          = i_rd_en && (mid_frame || cmd_valid) && !i_bank_block[read_cell[0]];
  assign cmd_pop        = issue && !mid_frame;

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

  // Class c starts at its reset tail, cell c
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
      rd_valid_r   <= rd1_valid_r && !hop_cell;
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

  // FRAME TABLE
  // Indexed by a frame's first cell. An entry is written no later than the
  // cycle its frame is appended and read only in a later cycle, and its first
  // cell is not released before the read, so no bypass is needed.
  assign table_entry = '{bytes: i_frame_bytes, succ: i_frame_succ};

  gtm_rf_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(ENTRY_W)
  ) u_frames (
      .i_clk  (i_clk),
      .i_we   (i_frame_we),
      .i_waddr(i_frame_first),
      .i_wdata(table_entry),
      .i_re   (fetch),
      .i_raddr(fetch_addr),
      .o_rdata(fetch_bits)
  );

  assign fetch_entry = frame_entry_t'(fetch_bits);

  // HEAD AND NEXT FRAMES
  // A class with frames in the table always has two frames in flops or in
  // the read returning now, so only a dequeue can open a slot and at most one
  // table read a cycle is needed. Its result is taken in the next cycle, and
  // when the same class is dequeued again then, the following read uses the
  // link that is just returning.
  assign deq_take = i_deq_valid && o_deq_ready;
  assign fetch = deq_take && (stored_r[i_deq_class] != '0);
  assign fetch_addr = (fetch_valid_r && (fetch_class_r == i_deq_class)) ? fetch_entry.succ
                                                                        : link_r[i_deq_class];

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic             second_valid;
      logic [LEN_W-1:0] second_bytes;

      returned[c]  = fetch_valid_r && (fetch_class_r == CLASS_W'(c));
      second_valid = next_valid_r[c] || returned[c];
      second_bytes = next_valid_r[c] ? next_bytes_r[c] : fetch_entry.bytes;

      // Dequeue
      if (deq_take && (i_deq_class == CLASS_W'(c))) begin
        head_valid_nxt[c] = second_valid;
        head_bytes_nxt[c] = second_bytes;
        next_valid_nxt[c] = 1'b0;
        next_bytes_nxt[c] = next_bytes_r[c];
      end else begin
        head_valid_nxt[c] = head_valid_r[c];
        head_bytes_nxt[c] = head_bytes_r[c];
        next_valid_nxt[c] = second_valid;
        next_bytes_nxt[c] = second_bytes;
      end

      // Direct append while the table is empty
      direct[c]  = i_append && (i_append_class == CLASS_W'(c)) && (stored_r[c] == '0)
                && (i_append_count != '0) && !(head_valid_nxt[c] && next_valid_nxt[c]);
      direct2[c] = direct[c] && !head_valid_nxt[c] && (i_append_count > CELL_CNT_W'(1));
      if (direct[c]) begin
        if (!head_valid_nxt[c]) begin
          head_valid_nxt[c] = 1'b1;
          head_bytes_nxt[c] = i_append_bytes;
        end else begin
          next_valid_nxt[c] = 1'b1;
          next_bytes_nxt[c] = i_append_bytes;
        end
      end
      if (direct2[c]) begin
        next_valid_nxt[c] = 1'b1;
        next_bytes_nxt[c] = i_append_bytes2;
      end

      stored_nxt[c] = stored_r[c];
      if (i_append && (i_append_class == CLASS_W'(c))) begin
        stored_nxt[c] = stored_nxt[c] + (IDX_W+1)'(i_append_count)
                      - (IDX_W+1)'(direct[c]) - (IDX_W+1)'(direct2[c]);
      end
      if (fetch && (i_deq_class == CLASS_W'(c))) begin
        stored_nxt[c] = stored_nxt[c] - 1'b1;
      end

      if (direct2[c]) begin
        link_nxt[c] = i_append_succ2;
      end else if (direct[c]) begin
        link_nxt[c] = i_append_succ;
      end else if (returned[c]) begin
        link_nxt[c] = fetch_entry.succ;
      end else begin
        link_nxt[c] = link_r[c];
      end
    end
  end

  // Class c starts at its reset tail, cell c
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r  <= '0;
      next_valid_r  <= '0;
      stored_r      <= '0;
      fetch_valid_r <= 1'b0;
      fetch_class_r <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        link_r[c] <= IDX_W'(c);
      end
    end else begin
      head_valid_r  <= head_valid_nxt;
      next_valid_r  <= next_valid_nxt;
      stored_r      <= stored_nxt;
      link_r        <= link_nxt;
      fetch_valid_r <= fetch;
      if (fetch) begin
        fetch_class_r <= i_deq_class;
      end
    end
  end

  // No reset, lengths of empty slots are unused
  always_ff @(posedge i_clk) begin
    head_bytes_r <= head_bytes_nxt;
    next_bytes_r <= next_bytes_nxt;
  end

  assign o_class_ready = head_valid_r;
  assign o_head_bytes = head_bytes_r;

  // BEAT OUTPUT
  // A hop cell (pool B join) is read and released like any cell, but its beat
  // is dropped and the next beat of the chain carries the SOF.
  assign hop_cell = i_bank_hop[rd1_bank_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hop_sof_r <= 1'b0;
      rd2_hop_r <= 1'b0;
    end else begin
      rd2_hop_r <= rd1_valid_r && hop_cell;
      if (rd1_valid_r) begin
        hop_sof_r <= hop_cell && (rd1_sof_r || hop_sof_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd1_valid_r) begin
      rd_beat_r.sof    <= rd1_sof_r || hop_sof_r;
      rd_beat_r.eof    <= link_eof;
      rd_beat_r.cls    <= rd1_class_r;
      rd_beat_r.nbytes <= i_bank_nbytes[rd1_bank_r];
      rd_beat_r.err    <= i_bank_err[rd1_bank_r] && link_eof;
      rd_beat_r.epoch  <= 1'b0;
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
  a_deq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_deq_valid && !o_deq_ready |=> i_deq_valid && $stable(
      i_deq_class
  ));

  a_issue_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> i_rd_en && !i_bank_block[read_cell[0]]);

  a_beat_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> ##2 (o_rd_valid || rd2_hop_r));

  a_hop_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd1_valid_r && hop_cell |-> !link_eof && (rd1_sof_r || hop_sof_r))
  else $error("gtm_cell_reader: hop cell not at the start of a frame");

  a_cmd_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_valid == (cmd_count != '0));

  a_known_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !$isunknown(read_cell));

  a_deq_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_take |-> head_valid_r[i_deq_class]);

  a_known_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch |-> !$isunknown(fetch_addr));

  a_known_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r[i_deq_class] |-> !$isunknown(
      head_bytes_r[i_deq_class]
  ));

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_list_checks
    a_slots_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid_r[c] |-> head_valid_r[c]);

    a_return_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      returned[c] |-> head_valid_r[c] && !next_valid_r[c]);

    a_table_behind_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stored_r[c] != '0) |-> (32'(head_valid_r[c]) + 32'(next_valid_r[c]) + 32'(returned[c]) == 2));
  end

  // Read lengths against those shown at dequeue
  logic [LEN_W-1:0] deq_bytes_q[$];
  logic [LEN_W-1:0] read_bytes_r;
  logic [LEN_W-1:0] read_bytes;
  logic [LEN_W-1:0] deq_bytes_head;
  logic deq_bytes_known;

  assign read_bytes = (o_rd_beat.sof ? '0 : read_bytes_r) + LEN_W'(o_rd_beat.nbytes) + 1'b1;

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
`endif
`endif

endmodule
