// Link partner of one port (far extender or local switch) behind a fiber delay.
module gtm_link_partner
  import gtm_pkg::*;
  import gtm_tb_pkg::*;
#(
  parameter string NAME = "partner"
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  // TOWARD THE BLOCK RECEIVE PORT
  output logic              o_tvalid,
  input  logic              i_tready,
  output logic [DATA_W-1:0] o_tdata,
  output logic [KEEP_W-1:0] o_tkeep,
  output logic              o_tlast,
  output logic              o_tuser,

  // FROM THE BLOCK TRANSMIT PORT
  input  logic              i_tvalid,
  output logic              o_tready,
  input  logic [DATA_W-1:0] i_tdata,
  input  logic [KEEP_W-1:0] i_tkeep,
  input  logic              i_tlast,
  input  logic              i_tuser
);

  // SETTINGS
  gtm_rate_e   rate = RATE_100G;
  longint      delay_cycles = 0;     // one way
  int          response_max = 32;    // cycles from PFC arrival to honouring it
  bit          honour_pfc = 1'b1;
  bit          check_lapse = 1'b1;   // a pause timer must not run out without XON
  bit          random_order = 1'b1;  // pick among ready priorities at random, else in turn
  logic [47:0] src_mac = 48'h02_00_00_00_00_AA;
  int          load_percent = 100;   // offered load of data frames
  int          untagged_prio = 0;    // priority that holds untagged frames while paused
  int          pair_percent = 0;     // picks that take a second frame in the same cycle

  // RESULTS
  gtm_frame    rx_q[$];              // frames seen at the block transmit port
  gtm_frame    pfc_log[$];           // PFC frames after the fiber delay
  int          lapses = 0;
  int          xoff_frames[NUM_PRIOS];
  int          xon_frames[NUM_PRIOS];
  longint      longest_xoff = 0;        // cycles of the longest continuous XOFF seen
  int          longest_xoff_prio = -1;
  longint      longest_xoff_start = -1;
  longint      xoff_since[NUM_PRIOS];
  pfc_sent_t   pfc_sent[$];             // PFC frames this partner queued, with their cycle

  // STATE
  gtm_frame    gen_q[NUM_PRIOS+1][$];  // per priority, then untagged
  gtm_frame    ctl_q[$];                // control and raw frames, sent first
  gtm_frame    fiber_q[$];              // PFC frames on their way to the partner
  longint      arrive_q[$];
  real         far_free = 0.0;          // far link busy until this cycle
  int          turn = 0;
  real         timer_end[NUM_PRIOS];
  bit          xoff_held[NUM_PRIOS];    // last PFC for the priority was XOFF

  gtm_axis_src #(
    .NAME ({NAME, ".tx"})
  ) u_src (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .o_tvalid (o_tvalid),
    .i_tready (i_tready),
    .o_tdata  (o_tdata),
    .o_tkeep  (o_tkeep),
    .o_tlast  (o_tlast),
    .o_tuser  (o_tuser)
  );

  gtm_axis_sink #(
    .NAME ({NAME, ".rx"})
  ) u_sink (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_tvalid (i_tvalid),
    .o_tready (o_tready),
    .i_tdata  (i_tdata),
    .i_tkeep  (i_tkeep),
    .i_tlast  (i_tlast),
    .i_tuser  (i_tuser)
  );

  initial begin
    for (int p = 0; p < NUM_PRIOS; p++) begin
      timer_end[p]   = 0.0;
      xoff_held[p]   = 1'b0;
      xoff_since[p]  = -1;
      xoff_frames[p] = 0;
      xon_frames[p]  = 0;
    end
  end

  // TEST INTERFACE
  function automatic void set_rate(gtm_rate_e new_rate);
    rate        = new_rate;
    u_src.rate  = new_rate;
    u_sink.rate = new_rate;
  endfunction

  function automatic void queue_frame(gtm_frame f);
    if (f.prio < 0) gen_q[UNTAGGED].push_back(f);
    else gen_q[f.prio].push_back(f);
  endfunction

  function automatic void queue_raw(gtm_frame f);
    ctl_q.push_back(f);
  endfunction

  // Sends a PFC frame built by scapy. Fails when the case file lacks it.
  function automatic void send_pfc(logic [7:0] enable, logic [7:0][15:0] times);
    string key = pfc_key(src_mac, enable, times);
    if (!pfc_ref.exists(key)) begin
      tb_error($sformatf("%s: no generated PFC frame for %s", NAME, key));
      return;
    end
    ctl_q.push_back(pfc_ref[key].copy());
    pfc_sent.push_back('{cycle: now, enable: enable, times: times});
  endfunction

  // A frame whose tlast was just taken stays pending until the model has it
  function automatic int pending();
    int count = ctl_q.size() + u_src.q.size() + u_src.sent_q.size();
    for (int p = 0; p <= NUM_PRIOS; p++) count += gen_q[p].size();
    if (u_src.current != null) count++;
    return count;
  endfunction

  function automatic bit paused(int prio);
    return honour_pfc && (real'(now) < timer_end[prio]);
  endfunction

  function automatic void flush();
    for (int p = 0; p <= NUM_PRIOS; p++) gen_q[p].delete();
    ctl_q.delete();
    fiber_q.delete();
    arrive_q.delete();
    u_src.flush();
    for (int p = 0; p < NUM_PRIOS; p++) begin
      timer_end[p] = 0.0;
      xoff_held[p] = 1'b0;
      xoff_since[p] = -1;
    end
    far_free = 0.0;
  endfunction

  // PFC FROM THE BLOCK
  function automatic void end_xoff(int prio);
    if (xoff_since[prio] >= 0 && now - xoff_since[prio] > longest_xoff) begin
      longest_xoff       = now - xoff_since[prio];
      longest_xoff_prio  = prio;
      longest_xoff_start = xoff_since[prio];
    end
    xoff_since[prio] = -1;
  endfunction

  // Longest XOFF so far, one still running included
  function automatic longint longest_xoff_now();
    longint longest = longest_xoff;
    for (int p = 0; p < NUM_PRIOS; p++)
      if (xoff_since[p] >= 0 && now - xoff_since[p] > longest) longest = now - xoff_since[p];
    return longest;
  endfunction

  // Priority and first cycle of that XOFF
  function automatic void longest_xoff_at(output int prio, output longint start);
    longint longest = longest_xoff;
    prio  = longest_xoff_prio;
    start = longest_xoff_start;
    for (int p = 0; p < NUM_PRIOS; p++)
      if (xoff_since[p] >= 0 && now - xoff_since[p] > longest) begin
        longest = now - xoff_since[p];
        prio    = p;
        start   = xoff_since[p];
      end
  endfunction

  function automatic void apply_pfc(gtm_frame f);
    pfc_fields_t fields = decode_pfc(f);
    pfc_log.push_back(f);
    for (int p = 0; p < NUM_PRIOS; p++) begin
      if (!fields.enable[p]) continue;
      if (fields.times[p] == 16'h0) begin
        end_xoff(p);
        xon_frames[p]++;
        xoff_held[p] = 1'b0;
        timer_end[p] = real'(now);
      end else begin
        xoff_frames[p]++;
        if (xoff_since[p] < 0) xoff_since[p] = now;
        xoff_held[p] = 1'b1;
        timer_end[p] = real'(now) + real'(fields.times[p]) * quantum_cycles(rate);
      end
    end
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      fiber_q.delete();
      arrive_q.delete();
      for (int p = 0; p < NUM_PRIOS; p++) begin
        timer_end[p] = 0.0;
        xoff_held[p] = 1'b0;
        xoff_since[p] = -1;
      end
    end else begin
      // Frames from the block enter the fiber
      while (u_sink.rcv_q.size() > 0) begin
        gtm_frame f;
        f = u_sink.rcv_q.pop_front();
        rx_q.push_back(f);
        if (is_mac_control(f)) begin
          fiber_q.push_back(f);
          arrive_q.push_back(f.eof_cycle + delay_cycles + longint'($urandom_range(response_max)));
        end
      end

      while (arrive_q.size() > 0 && arrive_q[0] <= now) begin
        void'(arrive_q.pop_front());
        apply_pfc(fiber_q.pop_front());
      end

      // Timer lapse while the block still holds XOFF
      for (int p = 0; p < NUM_PRIOS; p++) begin
        if (xoff_held[p] && real'(now) >= timer_end[p]) begin
          end_xoff(p);
          xoff_held[p] = 1'b0;
          lapses++;
          if (check_lapse)
            tb_error($sformatf("%s: pause timer of priority %0d ran out without XON or refresh",
                               NAME, p));
        end
      end

      // Far end picks its next frame when its own link is free. A pair is
      // handed to the source in one cycle, so two short frames can start in
      // consecutive cycles once the source has saved its credit.
      if (real'(now) >= far_free) begin
        int picks;
        picks = (pair_percent > 0 && $urandom_range(99) < pair_percent) ? 2 : 1;
        for (int n = 0; n < picks; n++) begin
          gtm_frame f;
          f = null;
          if (ctl_q.size() > 0) begin
            f = ctl_q.pop_front();
          end else begin
            int ready[$];
            int pick;
            ready.delete();
            for (int p = 0; p <= NUM_PRIOS; p++)
              if (gen_q[p].size() > 0 && !paused((p == UNTAGGED) ? untagged_prio : p)) ready.push_back(p);
            if (ready.size() > 0) begin
              pick = ready[0];
              if (random_order) pick = ready[$urandom_range(ready.size() - 1)];
              else foreach (ready[i]) if (ready[i] >= turn) begin
                pick = ready[i];
                break;
              end
              turn = (pick + 1) % (NUM_PRIOS + 1);
              f = gen_q[pick].pop_front();
            end
          end
          if (f != null) begin
            f.not_before = now + delay_cycles;
            u_src.q.push_back(f);
            // keep the fraction of a cycle, so back-to-back frames average the line rate
            if (far_free < real'(now) - 1.0) far_free = real'(now);
            far_free += wire_cycles(f.len(), rate) * 100.0 / real'(load_percent);
          end
        end
      end
    end
  end

endmodule
