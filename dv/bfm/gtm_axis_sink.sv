// MAC-client transmit sink: takes beats at the link rate and checks the stream.
module gtm_axis_sink
  import gtm_pkg::*;
  import gtm_tb_pkg::*;
#(
  parameter string NAME = "sink"
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_tvalid,
  output logic              o_tready,
  input  logic [DATA_W-1:0] i_tdata,
  input  logic [KEEP_W-1:0] i_tkeep,
  input  logic              i_tlast,
  input  logic              i_tuser
);

  // SETTINGS
  gtm_rate_e rate = RATE_100G;
  bit        pacing = 1'b1;
  int        stall_percent = 0;  // extra random tready gaps

  // RESULTS
  gtm_frame  rcv_q[$];  // complete frames, for the model and the link partner
  longint    frames = 0;
  longint    bytes = 0;
  longint    wire_bytes = 0;
  longint    first_sof = -1;
  longint    last_eof = -1;
  gtm_port_timeline timeline = new();

  gtm_frame  current;
  real       credit = 0.0;
  logic      held_valid;  // last beat offered and not taken
  logic [DATA_W-1:0] held_data;
  logic [KEEP_W-1:0] held_keep;
  logic      held_last;

  initial o_tready = 1'b0;

  function automatic void clear_counts();
    frames     = 0;
    bytes      = 0;
    wire_bytes = 0;
    first_sof  = -1;
    last_eof   = -1;
  endfunction

  // Throughput in Gb/s of wire bytes between the first SOF and the last EOF
  function automatic real gbps();
    if (last_eof <= first_sof) return 0.0;
    return real'(wire_bytes) * 8.0 / (real'(last_eof - first_sof + 1) * CYCLE_NS);
  endfunction

  function automatic bit keep_ok(logic [KEEP_W-1:0] keep, logic last);
    if (!last) return keep == '1;
    if (keep == '0) return 1'b0;
    return ((keep + 1'b1) & keep) == '0;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeline.sample(now, 1'b0, 0);
      o_tready  <= 1'b0;
      current = null;
      credit  = 0.0;
      held_valid <= 1'b0;
    end else begin
      bit accepted;
      accepted = i_tvalid && o_tready;
      timeline.sample(now, i_tvalid === 1'b1,
                      accepted ? $countones(i_tkeep) + (i_tlast ? WIRE_OVERHEAD_BYTES : 0) : 0);

      // STREAM RULES
      if ($isunknown(i_tvalid)) tb_error($sformatf("%s: tvalid unknown", NAME));
      if (current != null && !i_tvalid)
        tb_error($sformatf("%s: tvalid dropped inside a frame", NAME));
      if (held_valid && (!i_tvalid || i_tdata != held_data || i_tkeep != held_keep
                         || i_tlast != held_last))
        tb_error($sformatf("%s: beat changed before it was taken", NAME));
      if (i_tvalid && !keep_ok(i_tkeep, i_tlast))
        tb_error($sformatf("%s: tkeep %h not contiguous (tlast %0b)", NAME, i_tkeep, i_tlast));
      held_valid <= i_tvalid && !o_tready;
      held_data  <= i_tdata;
      held_keep  <= i_tkeep;
      held_last  <= i_tlast;

      if (i_tvalid && current == null) begin
        current = new();
        current.sof_cycle = now;
        if (first_sof < 0) first_sof = now;
      end

      // Beat taken
      if (accepted) begin
        for (int i = 0; i < BEAT_BYTES; i++) if (i_tkeep[i]) current.data.push_back(i_tdata[i*8+:8]);
        if (pacing) credit -= real'($countones(i_tkeep));
        if (i_tlast) begin
          if (pacing) credit -= real'(WIRE_OVERHEAD_BYTES);
          current.err       = i_tuser;
          current.eof_cycle = now;
          frames++;
          bytes += current.len();
          wire_bytes += current.len() + WIRE_OVERHEAD_BYTES;
          last_eof = now;
          rcv_q.push_back(current);
          current = null;
        end
      end

      // Pacing
      credit += bytes_per_cycle(rate);
      if (credit > real'(BEAT_BYTES)) credit = real'(BEAT_BYTES);
      if (!pacing) o_tready <= ($urandom_range(99) >= stall_percent);
      else o_tready <= (credit > 0.0) && ($urandom_range(99) >= stall_percent);
    end
  end

endmodule
