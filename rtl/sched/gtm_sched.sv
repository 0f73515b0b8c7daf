// Egress scheduler for one transmit port.
module gtm_sched
  import gtm_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  // The port configuration also holds the PFC fields used by gtm_pfc
  /* verilator lint_off UNUSEDSIGNAL */
  input  gtm_port_cfg_t          i_port_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  gtm_rate_e              i_rate,
  input  logic [NUM_CLASSES-1:0] i_pause,

  // CELL POOL READER
  input  logic [NUM_CLASSES-1:0] i_class_ready,
  output logic                   o_deq_valid,
  output logic [CLASS_W-1:0]     o_deq_class,
  input  logic                   i_deq_ready,
  output logic                   o_rd_en,
  input  logic                   i_rd_valid,
  input  gtm_beat_t              i_rd_beat,

  // CREDIT TO ADMISSION
  output gtm_frame_evt_t         o_charge,

  // TRANSMIT STREAM TOWARD PFC INSERTION
  output logic                   o_tx_valid,
  input  logic                   i_tx_ready,
  output gtm_beat_t              o_tx_beat
);

  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int START_BEATS = 4;
  localparam int UNSIZED_MAX = 3;  // committed frames whose last beat has not returned
  localparam int UNSIZED_W = $clog2(UNSIZED_MAX + 1);
  localparam int HIST_LEN = POOL_RD_LAT + 1;
  localparam int HIST_W = $clog2(HIST_LEN + 1);
  localparam int FRAC_W = 4;  // wire bytes are kept in sixteenths
  localparam int WIRE_W = 18;
  localparam int PROVISIONAL_BYTES = 2 * BEAT_BYTES + WIRE_OVERHEAD_BYTES;

  // Queued wire time allowed at commit, in bytes, and line rate in
  // sixteenths of a byte a cycle at 400 MHz
  localparam int THRESHOLD_100G = 687;
  localparam int THRESHOLD_50G = 296;
  localparam int THRESHOLD_25G = 109;
  localparam int DRAIN_100G = 500;
  localparam int DRAIN_50G = 250;
  localparam int DRAIN_25G = 125;

  // SELECTION AND COMMIT
  logic [NUM_CLASSES-1:0]  eligible;
  logic                    sel_valid;
  logic [CLASS_W-1:0]      sel_class;
  logic                    commit_ok;
  logic                    commit;
  logic [WIRE_W-1:0]       threshold;
  logic [WIRE_W-1:0]       drain_rate;

  // FRAMES IN FLIGHT FROM THE POOL
  logic [UNSIZED_W-1:0]    unsized_r;
  logic [UNSIZED_W-1:0]    unsized_nxt;
  logic [1:0]              arrive_idx_r;  // beat of the arriving frame, saturates at 2
  logic [1:0]              arrive_idx_nxt;
  logic [LEN_W-1:0]        arrive_bytes_r;
  logic [LEN_W-1:0]        arrive_bytes_nxt;
  logic [LEN_W-1:0]        beat_bytes;
  logic [LEN_W-1:0]        frame_bytes;
  gtm_frame_evt_t          charge_r;

  // QUEUED WIRE TIME
  logic [WIRE_W-1:0]       queued_r;
  logic [WIRE_W-1:0]       queued_nxt;
  logic [WIRE_W-1:0]       queued_base;
  logic [WIRE_W-1:0]       downstream_r;  // handed to PFC insertion, not yet on the wire
  logic [WIRE_W-1:0]       downstream_nxt;
  logic [WIRE_W-1:0]       drain;
  logic [WIRE_W-1:0]       arrive_add;
  logic [WIRE_W-1:0]       arrive_sub;
  logic [WIRE_W-1:0]       pop_add;
  logic [LEN_W-1:0]        unused_bytes;  // of the two provisional cells, at a short frame's end
  logic [LEN_W-1:0]        pop_bytes;

  // READ CONTROL
  logic [HIST_LEN-1:0]     rd_hist_r;
  logic [HIST_W-1:0]       rd_outstanding;
  logic                    rd_en_r;
  logic                    rd_en_nxt;

  // TRANSMIT FIFO
  logic                    fifo_push_ready;
  logic                    fifo_pop_valid;
  logic                    fifo_pop;
  gtm_beat_t               fifo_head;
  logic [FIFO_CNT_W-1:0]   fifo_count;
  logic [FIFO_CNT_W-1:0]   eofs_r;
  logic [FIFO_CNT_W-1:0]   eofs_nxt;
  logic                    out_open_r;
  logic                    start_ok;

  // RATE
  always_comb begin
    case (i_rate)
      RATE_25G: begin
        threshold  = WIRE_W'(THRESHOLD_25G << FRAC_W);
        drain_rate = WIRE_W'(DRAIN_25G);
      end
      RATE_50G: begin
        threshold  = WIRE_W'(THRESHOLD_50G << FRAC_W);
        drain_rate = WIRE_W'(DRAIN_50G);
      end
      default: begin
        threshold  = WIRE_W'(THRESHOLD_100G << FRAC_W);
        drain_rate = WIRE_W'(DRAIN_100G);
      end
    endcase
  end

  // CLASS SELECTION
  assign eligible = i_class_ready & ~i_pause;

  gtm_sched_arb u_arb (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_strict       (i_port_cfg.strict),
    .i_quantum      (i_port_cfg.drr_quantum),
    .i_ready        (i_class_ready),
    .i_eligible     (eligible),
    .i_charge_valid (charge_r.valid),
    .i_charge_class (charge_r.cls),
    .i_charge_bytes (charge_r.bytes),
    .o_sel_valid    (sel_valid),
    .o_sel_class    (sel_class)
  );

  // The choice is a cycle old, so the class is checked again against the
  // pause and ready bits of this cycle before it is handed to the pool. A
  // request is raised only when the pool can take it at once, because a
  // request left waiting would have to be held even after its class was
  // paused. The pool's ready does not depend on the request.
  assign commit_ok   = (queued_r <= threshold) && (unsized_r < UNSIZED_W'(UNSIZED_MAX)) &&
                       (arrive_idx_r != 2'd2 || unsized_r == '0);
  assign o_deq_valid = sel_valid && eligible[sel_class] && commit_ok && i_deq_ready;
  assign o_deq_class = sel_class;
  assign commit      = o_deq_valid;

  // ARRIVING BEATS
  assign beat_bytes  = LEN_W'(i_rd_beat.nbytes) + LEN_W'(1);
  assign frame_bytes = arrive_bytes_r + beat_bytes;

  always_comb begin
    unsized_nxt      = unsized_r + UNSIZED_W'(commit);
    arrive_idx_nxt   = arrive_idx_r;
    arrive_bytes_nxt = arrive_bytes_r;
    if (i_rd_valid) begin
      if (i_rd_beat.eof) begin
        unsized_nxt      = unsized_nxt - 1'b1;
        arrive_idx_nxt   = '0;
        arrive_bytes_nxt = '0;
      end else begin
        arrive_idx_nxt   = (arrive_idx_r == 2'd2) ? 2'd2 : arrive_idx_r + 1'b1;
        arrive_bytes_nxt = frame_bytes;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsized_r      <= '0;
      arrive_idx_r   <= '0;
      arrive_bytes_r <= '0;
      charge_r       <= '0;
    end else begin
      unsized_r      <= unsized_nxt;
      arrive_idx_r   <= arrive_idx_nxt;
      arrive_bytes_r <= arrive_bytes_nxt;
      charge_r       <= '{valid: i_rd_valid && i_rd_beat.eof, cls: i_rd_beat.cls, bytes: frame_bytes};
    end
  end

  assign o_charge = charge_r;

  // QUEUED WIRE TIME
  assign unused_bytes = ((arrive_idx_r == 2'd0) ? LEN_W'(2 * BEAT_BYTES) : LEN_W'(BEAT_BYTES)) - beat_bytes;
  assign pop_bytes    = LEN_W'(fifo_head.nbytes) + LEN_W'(1) +
                        (fifo_head.eof ? LEN_W'(WIRE_OVERHEAD_BYTES) : LEN_W'(0));

  // A committed frame counts two cells and its overhead until its beats
  // return. Bytes past the second cell are added as they come, and the part
  // of the two cells that a short frame does not use is returned at its end.
  always_comb begin
    arrive_add = '0;
    arrive_sub = '0;
    if (i_rd_valid && (arrive_idx_r == 2'd2)) begin
      arrive_add = WIRE_W'(beat_bytes) << FRAC_W;
    end
    if (i_rd_valid && i_rd_beat.eof && (arrive_idx_r != 2'd2)) begin
      arrive_sub = WIRE_W'(unused_bytes) << FRAC_W;
    end

    pop_add = '0;
    if (fifo_pop) begin
      pop_add = WIRE_W'(pop_bytes) << FRAC_W;
    end

    drain          = (downstream_r < drain_rate) ? downstream_r : drain_rate;
    downstream_nxt = downstream_r + pop_add - drain;

    // The commit arrives late in the cycle, so it is added last
    queued_base = queued_r + arrive_add - arrive_sub - drain;
    queued_nxt  = queued_base + (commit ? WIRE_W'(PROVISIONAL_BYTES << FRAC_W) : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r     <= '0;
      downstream_r <= '0;
    end else begin
      queued_r     <= queued_nxt;
      downstream_r <= downstream_nxt;
    end
  end

  // READ ENABLE
  // A read may be issued only if it and every read that may still be in
  // flight find room in the FIFO. Pops are left out, which only errs low.
  always_comb begin
    rd_outstanding = '0;
    for (int i = 0; i < HIST_LEN - 1; i++) begin
      rd_outstanding = rd_outstanding + HIST_W'(rd_hist_r[i]);
    end
    rd_outstanding = rd_outstanding + HIST_W'(rd_en_r);
    rd_en_nxt = (32'(fifo_count) + 32'(i_rd_valid) + 32'(rd_outstanding) + 1) <= FIFO_DEPTH;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_hist_r <= '0;
      rd_en_r   <= 1'b0;
    end else begin
      rd_hist_r <= {rd_hist_r[HIST_LEN-2:0], rd_en_r};
      rd_en_r   <= rd_en_nxt;
    end
  end

  assign o_rd_en = rd_en_r;

  // TRANSMIT FIFO
  gtm_fifo #(
    .WIDTH      ($bits(gtm_beat_t)),
    .DEPTH      (FIFO_DEPTH),
    .NEVER_FULL (1'b1)
  ) u_fifo (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_push_valid (i_rd_valid),
    .o_push_ready (fifo_push_ready),
    .i_push_data  (i_rd_beat),
    .o_pop_valid  (fifo_pop_valid),
    .i_pop_ready  (fifo_pop),
    .o_pop_data   (fifo_head),
    .o_count      (fifo_count)
  );

  // A frame starts only when it is whole in the FIFO or has four beats in
  // it, because the pool then refills faster than any port drains.
  assign start_ok   = (eofs_r != '0) || (fifo_count >= FIFO_CNT_W'(START_BEATS));
  assign o_tx_valid = fifo_pop_valid && (out_open_r || start_ok);
  assign o_tx_beat  = fifo_head;
  assign fifo_pop   = o_tx_valid && i_tx_ready;

  always_comb begin
    eofs_nxt = eofs_r + FIFO_CNT_W'(i_rd_valid && i_rd_beat.eof) - FIFO_CNT_W'(fifo_pop && fifo_head.eof);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eofs_r     <= '0;
      out_open_r <= 1'b0;
    end else begin
      eofs_r <= eofs_nxt;
      if (fifo_pop) begin
        out_open_r <= !fifo_head.eof;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_deq_never_waits: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_deq_valid |-> i_deq_ready);
  a_deq_ready_class: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_deq_valid |-> i_class_ready[o_deq_class]);
  a_deq_not_paused: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_deq_valid |-> !i_pause[o_deq_class]);
  a_beat_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> (unsized_r != '0));
  a_beat_sof: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> (i_rd_beat.sof == (arrive_bytes_r == '0)));
  a_unsized_limit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit |-> (unsized_r != UNSIZED_W'(UNSIZED_MAX)));
  a_fifo_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> fifo_push_ready);
  a_no_underrun: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_open_r |-> o_tx_valid);
  a_tx_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready |=> o_tx_valid && $stable(o_tx_beat));
  a_queue_covers_downstream: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queued_r >= downstream_r);
  a_frame_length: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_charge.valid |-> (o_charge.bytes <= LEN_W'(MAX_FRAME_CELLS * BEAT_BYTES)) && (o_charge.bytes != '0));
`endif

endmodule
