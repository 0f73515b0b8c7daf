// MAC-client receive driver: sends queued frames paced at the link rate.
module gtm_axis_src
  import gtm_pkg::*;
  import gtm_tb_pkg::*;
#(
  parameter string NAME = "src"
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  output logic              o_tvalid,
  input  logic              i_tready,
  output logic [DATA_W-1:0] o_tdata,
  output logic [KEEP_W-1:0] o_tkeep,
  output logic              o_tlast,
  output logic              o_tuser
);

  // SETTINGS
  gtm_rate_e rate = RATE_100G;
  bit        pacing = 1'b1;
  bit        check_ready = 1'b1;  // tready must be high out of reset
  bit        launch_at_reset = 1'b0;  // offer the first beat during reset, for the first cycle after
  byte unsigned null_byte = 8'hEE;  // tdata bytes past tkeep on the tlast beat

  // QUEUES
  gtm_frame  q[$];       // frames to send, each no earlier than its not_before
  gtm_frame  sent_q[$];  // frames whose tlast was accepted, for the model
  longint    beats_sent = 0;
  longint    bytes_sent = 0;
  longint    frames_sent = 0;
  longint    wire_bytes = 0;
  longint    first_sof = -1;
  longint    last_eof = -1;

  gtm_frame  current;
  int        offset;
  real       credit = 0.0;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tkeep  = '0;
    o_tlast  = 1'b0;
    o_tuser  = 1'b0;
  end

  function automatic real gbps();
    if (last_eof <= first_sof) return 0.0;
    return real'(wire_bytes) * 8.0 / (real'(last_eof - first_sof + 1) * CYCLE_NS);
  endfunction

  function automatic void flush();
    q.delete();
    current = null;
  endfunction

  function automatic void present_beat();
    int                count = current.len() - offset;
    logic [DATA_W-1:0] data = {KEEP_W{null_byte}};
    logic [KEEP_W-1:0] keep = '0;
    if (count > BEAT_BYTES) count = BEAT_BYTES;
    for (int i = 0; i < count; i++) begin
      data[i*8+:8] = current.data[offset+i];
      keep[i]      = 1'b1;
    end
    o_tdata  <= data;
    o_tkeep  <= keep;
    o_tlast  <= (offset + count >= current.len());
    o_tuser  <= (offset + count >= current.len()) ? current.err : 1'b0;
    o_tvalid <= 1'b1;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit = 0.0;
      if (launch_at_reset) begin
        if (current == null && q.size() > 0) begin
          current = q.pop_front();
          offset  = 0;
          present_beat();
        end
      end else begin
        o_tvalid <= 1'b0;
        o_tlast  <= 1'b0;
        current = null;
      end
    end else begin
      bit accepted;
      int count;
      accepted = o_tvalid && i_tready;

      if (check_ready && !i_tready) tb_error($sformatf("%s: tready low out of reset", NAME));

      credit += bytes_per_cycle(rate);

      // Beat taken
      if (accepted) begin
        count = current.len() - offset;
        if (count > BEAT_BYTES) count = BEAT_BYTES;
        if (offset == 0) begin
          current.sof_cycle = now;
          if (first_sof < 0) first_sof = now;
        end
        offset += count;
        beats_sent++;
        if (pacing) credit -= real'(count);
        if (offset >= current.len()) begin
          if (pacing) credit -= real'(WIRE_OVERHEAD_BYTES);
          current.eof_cycle = now;
          bytes_sent += current.len();
          wire_bytes += current.len() + WIRE_OVERHEAD_BYTES;
          last_eof = now;
          frames_sent++;
          sent_q.push_back(current);
          current = null;
        end
      end

      // Credit saved while idle is limited to one beat
      if (credit > real'(BEAT_BYTES)) credit = real'(BEAT_BYTES);

      // Next beat
      if (o_tvalid && !accepted) begin
        // hold the beat until it is taken
      end else if (current == null && q.size() > 0 && q[0].not_before <= now
                   && (!pacing || credit > 0.0)) begin
        current = q.pop_front();
        offset  = 0;
        present_beat();
      end else if (current != null && (!pacing || credit > 0.0)) begin
        present_beat();
      end else begin
        o_tvalid <= 1'b0;
        o_tlast  <= 1'b0;
      end
    end
  end

endmodule
