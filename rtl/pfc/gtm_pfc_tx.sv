// PFC generator and insertion between the scheduler's frames on one transmit port.
module gtm_pfc_tx
  import gtm_pkg::*;
  import gtm_pfc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pfc_tx_en,
    input logic [PAUSE_TIME_W-1:0] i_pause_time,
    input logic [47:0] i_src_mac,
    input logic [NUM_CLASSES-1:0][CLASS_W-1:0] i_pcp_map,  // map of the controlled direction
    input logic [NUM_CLASSES-1:0] i_xoff,
    input gtm_rate_e i_rate,

    // QUANTA
    input logic [1:0] i_ticks,
    input logic       i_rescale,
    input logic       i_rescale_up,
    input logic [1:0] i_rescale_bits,

    // SCHEDULER STREAM
    input  logic      i_sched_valid,
    output logic      o_sched_ready,
    // Frames arrive whole and between boundaries, so sof and cls are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  gtm_beat_t i_sched_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    // MAC CLIENT
    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [DATA_W-1:0] o_tdata,
    output logic [KEEP_W-1:0] o_tkeep,
    output logic              o_tlast,
    output logic              o_tuser,

    // EVENT
    output logic                   o_evt_valid,
    output logic [NUM_CLASSES-1:0] o_evt_class
);

  localparam int GAP_W = $clog2(PFC_GAP_CYCLES);
  localparam int WIRE_W = 18;
  localparam int FRAC_W = 4;  // port model in sixteenths of a byte
  localparam int SOF_SLACK_CYCLES = 2;
  localparam int OUT_W = DATA_W + KEEP_W + 2;

  typedef struct packed {
    logic              last;
    logic              user;
    logic [KEEP_W-1:0] keep;
    logic [DATA_W-1:0] data;
  } out_beat_t;

  logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] match_r;
  logic [NUM_CLASSES-1:0] xoff_prio_r;
  logic [NUM_CLASSES-1:0] advertised_r;  // priorities named XOFF in the last frame
  logic [NUM_CLASSES-1:0] advertised_nxt;
  logic [PAUSE_TIMER_W-1:0] refresh_r;
  logic [PAUSE_TIMER_W-1:0] refresh_nxt;
  logic refresh_due_r;
  logic refresh_due_nxt;
  logic [GAP_W-1:0] gap_r;
  logic [GAP_W-1:0] gap_nxt;
  logic in_frame_r;
  logic in_frame_nxt;
  logic request;
  logic send_pfc;
  logic take_data;
  logic [NUM_CLASSES-1:0] pfc_enable;
  logic [DATA_W-1:0] pfc_data;
  logic [NUM_CLASSES-1:0] evt_class_nxt;
  logic evt_valid_r;
  logic [NUM_CLASSES-1:0] evt_class_r;

  // PORT MODEL
  logic [WIRE_W-1:0] drain_rate;
  logic [WIRE_W-1:0] port_queue_r;  // wire time ahead at line rate
  logic [WIRE_W-1:0] port_queue_nxt;
  logic [WIRE_W-1:0] port_drain;
  logic [LEN_W-1:0] push_bytes;
  logic sof_allowed_r;
  logic pfc_slot;

  // OUTPUT BUFFER
  logic push_valid;
  logic push_ready;
  out_beat_t push_beat;
  logic pop_valid;
  out_beat_t pop_beat;
  logic [1:0] out_count_unused;

  // XOFF IN PRIORITY TERMS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r     <= '0;
      xoff_prio_r <= '0;
    end else begin
      for (int p = 0; p < NUM_CLASSES; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          match_r[p][c] <= (i_pcp_map[p] == CLASS_W'(c));
        end
        xoff_prio_r[p] <= i_xoff[i_pcp_map[p]];
      end
    end
  end

  // PORT MODEL
  // Every beat offered to the port, our own PFC frames included, is counted
  // with its wire overhead and drained at line rate. A data frame may start
  // only when less than two cycles of wire time are ahead of it. The
  // scheduler keeps a frame in its FIFO until then, where it counts it at
  // full size, so the time our PFC frames take never hides from its commit
  // rule. Inside a frame beats are never held back.
  always_comb begin
    case (i_rate)
      RATE_25G: drain_rate = WIRE_W'(QUANTA_STEP_DEFAULT >> 2);
      RATE_50G: drain_rate = WIRE_W'(QUANTA_STEP_DEFAULT >> 1);
      default:  drain_rate = WIRE_W'(QUANTA_STEP_DEFAULT);
    endcase
  end

  assign port_drain = (port_queue_r < drain_rate) ? port_queue_r : drain_rate;

  always_comb begin
    push_bytes = '0;
    if (send_pfc) begin
      push_bytes = LEN_W'(PFC_FRAME_BYTES + WIRE_OVERHEAD_BYTES);
    end else if (take_data) begin
      push_bytes = LEN_W'(i_sched_beat.nbytes) + LEN_W'(1) +
                   (i_sched_beat.eof ? LEN_W'(WIRE_OVERHEAD_BYTES) : LEN_W'(0));
    end
    port_queue_nxt = port_queue_r + (WIRE_W'(push_bytes) << FRAC_W) - port_drain;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_queue_r  <= '0;
      sof_allowed_r <= 1'b1;
    end else begin
      port_queue_r  <= port_queue_nxt;
      sof_allowed_r <= (port_queue_nxt <= WIRE_W'(SOF_SLACK_CYCLES) * drain_rate);
    end
  end

  // FRAME REQUEST
  assign request       = i_pfc_tx_en &&
                         ((xoff_prio_r != advertised_r) || (refresh_due_r && (advertised_r != '0)));
  assign pfc_slot = !in_frame_r && request && (gap_r == '0);
  assign send_pfc = pfc_slot && push_ready;
  assign o_sched_ready = push_ready && (in_frame_r || (sof_allowed_r && !pfc_slot));
  assign take_data = i_sched_valid && o_sched_ready;

  // PFC FRAME CONTENT
  assign pfc_enable = xoff_prio_r | advertised_r;

  always_comb begin
    pfc_data = '0;
    for (int i = 0; i < 6; i++) begin
      pfc_data[8*i+:8]     = PFC_DST_MAC[8*(5-i)+:8];
      pfc_data[8*(6+i)+:8] = i_src_mac[8*(5-i)+:8];
    end
    pfc_data[8*12+:8] = ETYPE_MAC_CONTROL[15:8];
    pfc_data[8*13+:8] = ETYPE_MAC_CONTROL[7:0];
    pfc_data[8*14+:8] = OPCODE_PFC[15:8];
    pfc_data[8*15+:8] = OPCODE_PFC[7:0];
    pfc_data[8*17+:8] = pfc_enable;
    for (int p = 0; p < NUM_CLASSES; p++) begin
      if (xoff_prio_r[p]) begin
        pfc_data[8*(18+2*p)+:8] = i_pause_time[15:8];
        pfc_data[8*(19+2*p)+:8] = i_pause_time[7:0];
      end
    end
  end

  always_comb begin
    push_valid = send_pfc || take_data;
    if (send_pfc) begin
      push_beat.last = 1'b1;
      push_beat.user = 1'b0;
      push_beat.keep = KEEP_W'({PFC_FRAME_BYTES{1'b1}});
      push_beat.data = pfc_data;
    end else begin
      push_beat.last = i_sched_beat.eof;
      push_beat.user = i_sched_beat.eof && i_sched_beat.err;
      push_beat.keep = i_sched_beat.eof ? {KEEP_W{1'b1}} >> (NBYTES_W'(KEEP_W - 1) - i_sched_beat.nbytes) : '1;
      push_beat.data = i_sched_beat.data;
    end
  end

  // GENERATOR STATE
  always_comb begin
    in_frame_nxt    = in_frame_r;
    advertised_nxt  = advertised_r;
    refresh_nxt     = refresh_r;
    refresh_due_nxt = refresh_due_r;
    gap_nxt         = (gap_r != '0) ? gap_r - 1'b1 : '0;

    if (take_data) begin
      in_frame_nxt = !i_sched_beat.eof;
    end

    if (i_rescale) begin
      refresh_nxt = gtm_pfc_rescale(refresh_r, i_rescale_up, i_rescale_bits);
    end else if (refresh_r <= PAUSE_TIMER_W'(i_ticks)) begin
      refresh_nxt     = '0;
      refresh_due_nxt = 1'b1;
    end else begin
      refresh_nxt = refresh_r - PAUSE_TIMER_W'(i_ticks);
    end

    if (send_pfc) begin
      advertised_nxt  = xoff_prio_r;
      gap_nxt         = GAP_W'(PFC_GAP_CYCLES - 1);
      refresh_nxt     = PAUSE_TIMER_W'(i_pause_time >> 1);
      refresh_due_nxt = 1'b0;
    end

    if (!i_pfc_tx_en) begin
      advertised_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r    <= 1'b0;
      advertised_r  <= '0;
      refresh_r     <= '0;
      refresh_due_r <= 1'b0;
      gap_r         <= '0;
    end else begin
      in_frame_r    <= in_frame_nxt;
      advertised_r  <= advertised_nxt;
      refresh_r     <= refresh_nxt;
      refresh_due_r <= refresh_due_nxt;
      gap_r         <= gap_nxt;
    end
  end

  // EVENT
  always_comb begin
    evt_class_nxt = '0;
    for (int p = 0; p < NUM_CLASSES; p++) begin
      evt_class_nxt |= pfc_enable[p] ? match_r[p] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
      evt_class_r <= '0;
    end else begin
      evt_valid_r <= send_pfc;
      evt_class_r <= evt_class_nxt;
    end
  end

  assign o_evt_valid = evt_valid_r;
  assign o_evt_class = evt_class_r;

  // OUTPUT BUFFER
  // Two entries with a registered full flag, so tready reaches only flops.
  gtm_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_beat),
      .o_pop_valid (pop_valid),
      .i_pop_ready (i_tready),
      .o_pop_data  (pop_beat),
      .o_count     (out_count_unused)
  );

  // Valid is gated by the reset input, so it is low from the first cycle of
  // a reset and not only after its first clock edge
  assign o_tvalid = pop_valid && i_rst_n;
  assign o_tdata  = pop_beat.data;
  assign o_tkeep  = pop_beat.keep;
  assign o_tlast  = pop_beat.last;
  assign o_tuser  = pop_beat.user;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic port_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_open_r <= 1'b0;
    end else if (o_tvalid && i_tready) begin
      port_open_r <= !o_tlast;
    end
  end

  a_tvalid_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_open_r |-> o_tvalid);

  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tkeep
  ));

  a_pfc_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_pfc |-> !in_frame_r && !take_data);

  a_pfc_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_pfc |=> !send_pfc [* (PFC_GAP_CYCLES - 1)]);

  a_sched_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_frame_r |-> i_sched_valid);

  a_no_pfc_when_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pfc_tx_en |-> !send_pfc);
`endif

endmodule
