// Egress scheduler for one transmit port.
module gtm_sched
  import gtm_pkg::*;
#(
    parameter int FIFO_DEPTH = 16  // smaller only in reduced layouts
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    // The port configuration also holds the PFC fields used by gtm_pfc
    /* verilator lint_off UNUSEDSIGNAL */
    input gtm_port_cfg_t                   i_port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input gtm_rate_e                       i_rate,
    input logic          [NUM_CLASSES-1:0] i_pause,
    input logic                            i_pfc_sent,  // a PFC frame of our own went out

    // CELL POOL READER
    input  logic      [NUM_CLASSES-1:0]            i_class_ready,
    input  logic      [NUM_CLASSES-1:0][LEN_W-1:0] i_head_bytes,
    output logic                                   o_deq_valid,
    output logic      [    CLASS_W-1:0]            o_deq_class,
    input  logic                                   i_deq_ready,
    output logic                                   o_rd_en,
    input  logic                                   i_rd_valid,
    input  gtm_beat_t                              i_rd_beat,

    // CREDIT TO ADMISSION
    output gtm_frame_evt_t o_charge,

    // TRANSMIT STREAM TOWARD PFC INSERTION
    output logic      o_tx_valid,
    input  logic      i_tx_ready,
    output gtm_beat_t o_tx_beat
);

  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int START_BEATS = 4;
  localparam int INFLIGHT_MAX = 7;  // committed frames whose last beat has not returned
  localparam int INFLIGHT_W = $clog2(INFLIGHT_MAX + 1);
  localparam int HIST_LEN = POOL_RD_LAT + 1;
  localparam int HIST_W = $clog2(HIST_LEN + 1);
  localparam int FRAC_W = 4;  // wire bytes are kept in sixteenths
  localparam int PFC_WIRE_BYTES = MIN_FRAME_BYTES + WIRE_OVERHEAD_BYTES;
  localparam int WIRE_W = 18;

  // Queued wire time allowed at commit, in bytes, and line rate in
  // sixteenths of a byte a cycle at 400 MHz
  localparam int THRESHOLD_100G = 687;
  localparam int THRESHOLD_50G = 296;
  localparam int THRESHOLD_25G = 109;
  localparam int DRAIN_100G = 500;
  localparam int DRAIN_50G = 250;
  localparam int DRAIN_25G = 125;

  // SELECTION AND COMMIT
  logic           [NUM_CLASSES-1:0] eligible;
  logic                             sel_valid;
  logic           [    CLASS_W-1:0] sel_class;
  logic                             commit_ok;
  logic                             commit;
  logic           [     WIRE_W-1:0] threshold;
  logic           [     WIRE_W-1:0] drain_rate;
  logic           [     WIRE_W-1:0] commit_wire;  // wire bytes of the selected head frame

  // FRAMES IN FLIGHT FROM THE POOL
  logic           [ INFLIGHT_W-1:0] inflight_r;
  logic           [ INFLIGHT_W-1:0] inflight_nxt;
  logic           [      LEN_W-1:0] arrive_bytes_r;
  logic           [      LEN_W-1:0] arrive_bytes_nxt;
  logic           [      LEN_W-1:0] beat_bytes;
  logic           [      LEN_W-1:0] frame_bytes;
  gtm_frame_evt_t                   charge_r;

  // QUEUED WIRE TIME
  logic           [     WIRE_W-1:0] queued_r;
  logic           [     WIRE_W-1:0] queued_nxt;
  logic           [     WIRE_W-1:0] queued_base;
  logic           [     WIRE_W-1:0] downstream_r;  // handed to PFC insertion, not yet on the wire
  logic           [     WIRE_W-1:0] downstream_nxt;
  logic           [     WIRE_W-1:0] pfc_add;
  logic           [     WIRE_W-1:0] drain;
  logic           [     WIRE_W-1:0] pop_add;
  logic           [      LEN_W-1:0] pop_bytes;

  // READ CONTROL
  logic           [   HIST_LEN-1:0] rd_hist_r;
  logic           [     HIST_W-1:0] rd_outstanding;
  logic                             rd_en_r;
  logic                             rd_en_nxt;

  // TRANSMIT FIFO
  logic                             fifo_push_ready;
  logic                             fifo_pop_valid;
  logic                             fifo_pop;
  gtm_beat_t                        fifo_head;

  // The epoch bit only matters in pool B, so the FIFO does not store it
  localparam int FIFO_W = $bits(gtm_beat_t) - 1;
  localparam int DATA_POS = $bits(i_rd_beat.data);

  logic [    FIFO_W-1:0] push_word;
  logic [    FIFO_W-1:0] pop_word;
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic [FIFO_CNT_W-1:0] eofs_r;
  logic [FIFO_CNT_W-1:0] eofs_nxt;
  logic                  out_open_r;
  logic                  start_ok;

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
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_strict      (i_port_cfg.strict),
      .i_quantum     (i_port_cfg.drr_quantum),
      .i_ready       (i_class_ready),
      .i_eligible    (eligible),
      .i_charge_valid(charge_r.valid),
      .i_charge_class(charge_r.cls),
      .i_charge_bytes(charge_r.bytes),
      .o_sel_valid   (sel_valid),
      .o_sel_class   (sel_class)
  );

  // The choice is a cycle old, so the class is checked again against the
  // pause and ready bits of this cycle before it is handed to the pool. A
  // request is raised only when the pool can take it at once, because a
  // request left waiting would have to be held even after its class was
  // paused. The pool's ready does not depend on the request.
  assign commit_ok   = (queued_r <= threshold) && (inflight_r != INFLIGHT_W'(INFLIGHT_MAX));
  assign o_deq_valid = sel_valid && eligible[sel_class] && commit_ok && i_deq_ready;
  assign o_deq_class = sel_class;
  assign commit      = o_deq_valid;

  // ARRIVING BEATS
  assign beat_bytes  = LEN_W'(i_rd_beat.nbytes) + LEN_W'(1);
  assign frame_bytes = arrive_bytes_r + beat_bytes;

  always_comb begin
    inflight_nxt     = inflight_r + INFLIGHT_W'(commit);
    arrive_bytes_nxt = arrive_bytes_r;
    if (i_rd_valid) begin
      if (i_rd_beat.eof) begin
        inflight_nxt     = inflight_nxt - 1'b1;
        arrive_bytes_nxt = '0;
      end else begin
        arrive_bytes_nxt = frame_bytes;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r     <= '0;
      arrive_bytes_r <= '0;
      charge_r       <= '0;
    end else begin
      inflight_r     <= inflight_nxt;
      arrive_bytes_r <= arrive_bytes_nxt;
      // The charge reads zero between frames, so admission never sees unknowns
      charge_r       <= '0;
      if (i_rd_valid && i_rd_beat.eof) begin
        charge_r <= '{valid: 1'b1, cls: i_rd_beat.cls, bytes: frame_bytes};
      end
    end
  end

  assign o_charge = charge_r;

  // QUEUED WIRE TIME
  // A frame counts in full from its commit, with the length the pool shows
  // for the class's head frame, until the port model has drained it.
  assign pop_bytes   = LEN_W'(fifo_head.nbytes) + LEN_W'(1) +
                       (fifo_head.eof ? LEN_W'(WIRE_OVERHEAD_BYTES) : LEN_W'(0));
  assign commit_wire = (WIRE_W'(i_head_bytes[sel_class]) + WIRE_W'(WIRE_OVERHEAD_BYTES)) << FRAC_W;

  always_comb begin
    pop_add = '0;
    if (fifo_pop) begin
      pop_add = WIRE_W'(pop_bytes) << FRAC_W;
    end

    // Our own PFC frames take wire time ahead of every queued frame
    pfc_add        = i_pfc_sent ? WIRE_W'(PFC_WIRE_BYTES << FRAC_W) : '0;

    drain          = (downstream_r < drain_rate) ? downstream_r : drain_rate;
    downstream_nxt = downstream_r + pop_add + pfc_add - drain;

    // The commit arrives late in the cycle, so it is added last
    queued_base    = queued_r + pfc_add - drain;
    queued_nxt     = queued_base + (commit ? commit_wire : '0);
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

  assign o_rd_en   = rd_en_r;

  // TRANSMIT FIFO
  assign push_word = {i_rd_beat[$bits(gtm_beat_t)-1:DATA_POS+1], i_rd_beat.data};

  always_comb begin
    fifo_head                                 = '0;
    fifo_head.data                            = pop_word[DATA_POS-1:0];
    fifo_head[$bits(gtm_beat_t)-1:DATA_POS+1] = pop_word[FIFO_W-1:DATA_POS];
  end

  gtm_fifo #(
      .WIDTH     (FIFO_W),
      .DEPTH     (FIFO_DEPTH),
      .NEVER_FULL(1'b1)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_rd_valid),
      .o_push_ready(fifo_push_ready),
      .i_push_data (push_word),
      .o_pop_valid (fifo_pop_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (pop_word),
      .o_count     (fifo_count)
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
  a_deq_never_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_deq_valid |-> i_deq_ready);

  a_deq_ready_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_deq_valid |-> i_class_ready[o_deq_class]);

  a_deq_not_paused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_deq_valid |-> !i_pause[o_deq_class]);

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> (inflight_r != '0));

  a_beat_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> (i_rd_beat.sof == (arrive_bytes_r == '0)));

  a_inflight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit |-> (inflight_r != INFLIGHT_W'(INFLIGHT_MAX)));

  a_head_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit |-> (i_head_bytes[o_deq_class] != '0)
               && (i_head_bytes[o_deq_class] <= LEN_W'(MAX_FRAME_CELLS * BEAT_BYTES)));

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> fifo_push_ready);

  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_open_r |-> o_tx_valid);

  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready |=> o_tx_valid && $stable(
      o_tx_beat
  ));

  a_queue_covers_downstream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_r >= downstream_r);

  a_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_charge.valid |-> (o_charge.bytes <= LEN_W'(MAX_FRAME_CELLS * BEAT_BYTES)) && (o_charge.bytes != '0));

  // Every frame read must have the length it was committed with, or the
  // queued wire time and the pause reaction bound are wrong.
  logic [LEN_W-1:0] commit_bytes_q[$];
  logic [LEN_W-1:0] commit_bytes_head;

  logic commit_bytes_known;

  always_comb begin
    commit_bytes_known = (commit_bytes_q.size() != 0);
    commit_bytes_head  = commit_bytes_known ? commit_bytes_q[0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_bytes_q.delete();
    end else begin
      if (charge_r.valid) begin
        void'(commit_bytes_q.pop_front());
      end
      if (commit) begin
        commit_bytes_q.push_back(i_head_bytes[o_deq_class]);
      end
    end
  end

  a_committed_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_charge.valid |-> commit_bytes_known && (o_charge.bytes == commit_bytes_head))
  else
    $error(
        "gtm_sched: frame of %0d bytes read, committed with %0d", o_charge.bytes, commit_bytes_head
    );
`endif

endmodule
