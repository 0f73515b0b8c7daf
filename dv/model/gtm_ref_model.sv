// Transaction-level model of the per-class queues and pause state, with the scoreboard.
package gtm_model_pkg;
  import gtm_pkg::*;
  import gtm_tb_pkg::*;

class gtm_model;

  localparam int XOFF_LAG_CYCLES = 1600;  // a PFC waits behind one 25 Gb/s jumbo frame
  localparam int L2S_SLACK_CELLS = 2 * MAX_FRAME_CELLS + 32;
  localparam int S2L_SLACK_BYTES = 2 * 9216 + 4096;
  localparam int CONSERVE_SLACK_CELLS = 2 * MAX_FRAME_CELLS + 32;

  // CONFIGURATION MIRROR (what the tests wrote)
  gtm_cfg_t cfg;

  // EXPECTED FRAMES, per direction and class, in arrival order
  gtm_frame exp_q[2][NUM_CLASSES][$];

  // PAUSE HISTORY OF RECEIVED PFC, per port and priority
  longint   pfc_eof[2][NUM_PRIOS][$];
  int       pfc_time[2][NUM_PRIOS][$];
  real      pfc_quantum[2][NUM_PRIOS][$];
  gtm_port_timeline tx_time[2];  // set by the testbench, raw cycles without it

  // XOFF STATE SENT BY THE BLOCK, per sending port, in classes
  logic [NUM_CLASSES-1:0] sent_xoff[2];
  logic [NUM_PRIOS-1:0]   sent_xoff_prio[2];
  longint   last_pfc_tx[2];
  longint   xoff_miss_since[2][NUM_CLASSES];
  longint   xon_miss_since[2][NUM_CLASSES];

  // COUNTS
  longint   rx_data[2];
  longint   rx_pfc[2];
  longint   runts[2];
  longint   giants[2];
  longint   mac_ctrl[2];
  longint   rx_errs[2];
  longint   tx_data[2];
  longint   tx_pfc[2];
  longint   tx_bytes[2];
  longint   lossy_drops[2][NUM_CLASSES];
  longint   lossless_bytes_in[2];
  longint   lossless_bytes_out[2];
  longint   buf_cells[2][NUM_CLASSES];  // frames received and not yet sent
  longint   buf_record[2][NUM_CLASSES];
  longint   overrun_events[2];
  longint   pfc_rx_class[2][NUM_CLASSES];  // received PFC frames naming the class
  longint   pfc_tx_class[2][NUM_CLASSES];  // sent PFC frames naming the class
  longint   xoff_rises[2][NUM_CLASSES];    // XON to XOFF changes in sent PFC frames
  longint   xon_sent[2][NUM_CLASSES];
  longint   pfc_scapy_matches[2];
  longint   max_l2s_total = 0;
  longint   max_s2l_total = 0;
  bit       check_xoff_prediction = 1'b1;
  bit       check_conservation = 1'b1;
  bit       expect_hbm_err = 1'b0;
  // A bad HBM block may deliver a flagged frame with other bytes or length, or
  // drop frames, so with hbm_err_loose those outcomes are counted, not failed.
  bit       hbm_err_loose = 1'b0;
  bit       tail_loss_ok = 1'b0;     // with hbm_err_loose, frames missing at the end are counted too
  longint   hbm_err_seen = 0;        // flagged frames at local TX
  longint   hbm_err_undecoded = 0;   // flagged frames that name no testbench frame
  longint   hbm_gap_frames = 0;      // lossless frames skipped while loose
  // Sequence numbers below this one were sent before the last reset. A bad
  // block can hold a stale copy of that run's ring, so a flagged frame may
  // carry its bytes and name one of those frames.
  int unsigned stale_seq_limit = 0;
  longint   pause_violations = 0;
  longint   stalled_starts[2];       // late in cycles, within the bound at line rate
  real      stalled_worst[2];        // their largest line-rate count
  longint   stalled_latest[2];       // their latest start in cycles

  // PER-CLASS COUNTS, by the class the receiving port gives the frame
  longint   rx_data_c[2][NUM_CLASSES];
  longint   rx_bytes_c[2][NUM_CLASSES];
  longint   rx_err_c[2][NUM_CLASSES];
  longint   runt_c[2][NUM_CLASSES];
  longint   giant_c[2][NUM_CLASSES];
  longint   mac_ctrl_c[2][NUM_CLASSES];
  longint   tx_data_c[2][NUM_CLASSES];   // by transmit port
  longint   tx_bytes_c[2][NUM_CLASSES];
  longint   lossy_drop_bytes[2][NUM_CLASSES];
  // With expect_overrun the partner ignores our XOFF, so lossless frames may be
  // dropped at admission. Missing lossless frames are then counted here.
  bit       expect_overrun = 1'b0;
  longint   overrun_drops[2][NUM_CLASSES];
  longint   overrun_drop_bytes[2][NUM_CLASSES];
  // An XON must find the class below its XON level, with the slack of the
  // XOFF prediction
  bit       check_xon_level = 1'b0;
  // A MAC that stalls tready delays the first beat of our PFC frame behind the
  // port's output buffer, so the refresh spacing seen at the port shrinks
  real      refresh_slack_cycles = 0.0;
  longint   xon_level_checked = 0;

  function void clear();
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        exp_q[d][c].delete();
        lossy_drops[d][c] = 0;
        buf_cells[d][c]   = 0;
        buf_record[d][c]  = 0;
        xoff_miss_since[d][c] = -1;
        xon_miss_since[d][c]  = -1;
        pfc_rx_class[d][c] = 0;
        pfc_tx_class[d][c] = 0;
        xoff_rises[d][c]   = 0;
        xon_sent[d][c]     = 0;
        rx_data_c[d][c]    = 0;
        rx_bytes_c[d][c]   = 0;
        rx_err_c[d][c]     = 0;
        runt_c[d][c]       = 0;
        giant_c[d][c]      = 0;
        mac_ctrl_c[d][c]   = 0;
        tx_data_c[d][c]    = 0;
        tx_bytes_c[d][c]   = 0;
        lossy_drop_bytes[d][c] = 0;
        overrun_drops[d][c] = 0;
        overrun_drop_bytes[d][c] = 0;
      end
      pfc_scapy_matches[d] = 0;
      for (int p = 0; p < NUM_PRIOS; p++) begin
        pfc_eof[d][p].delete();
        pfc_time[d][p].delete();
        pfc_quantum[d][p].delete();
      end
      sent_xoff[d] = '0;
      sent_xoff_prio[d] = '0;
      last_pfc_tx[d] = -1;
      rx_data[d] = 0;
      rx_pfc[d] = 0;
      runts[d] = 0;
      giants[d] = 0;
      mac_ctrl[d] = 0;
      rx_errs[d] = 0;
      tx_data[d] = 0;
      tx_pfc[d] = 0;
      tx_bytes[d] = 0;
      lossless_bytes_in[d] = 0;
      lossless_bytes_out[d] = 0;
      overrun_events[d] = 0;
    end
    hbm_err_seen = 0;
    hbm_err_undecoded = 0;
    hbm_gap_frames = 0;
  endfunction

  function new();
    clear();
  endfunction

  // HELPERS
  function gtm_port_cfg_t port_cfg(int port);
    return (port == PORT_LOCAL) ? cfg.local_port : cfg.span_port;
  endfunction

  function gtm_adm_cfg_t adm_cfg(int dir);
    return (dir == DIR_L2S) ? cfg.l2s : cfg.s2l;
  endfunction

  function gtm_rate_e port_rate(int port);
    return (port == PORT_LOCAL) ? cfg.local_rate : RATE_100G;
  endfunction

  // Class of a priority on the frames that leave on a port: the map of the other port
  function int tx_class_of_prio(int port, int prio);
    gtm_port_cfg_t rx_cfg = port_cfg(1 - port);
    return int'(rx_cfg.pcp_map[prio]);
  endfunction

  function int rx_class_of(int port, gtm_frame f);
    gtm_port_cfg_t pc = port_cfg(port);
    if (f.get16(12) == ETYPE_VLAN) return int'(pc.pcp_map[f.data[14][7:5]]);
    return int'(pc.default_class);
  endfunction

  function longint headroom(int dir);
    if (dir == DIR_L2S) return longint'(cfg.l2s.headroom);
    return longint'(cfg.s2l.span_km) * KM_RTT_BYTES + HDRM_FRAMES_BYTES
           + longint'(cfg.s2l.hdrm_extra);
  endfunction

  function longint shared_pool(int dir);
    longint s = longint'(adm_cfg(dir).pool_limit) - headroom(dir);
    return (s < 0) ? 0 : s;
  endfunction

  function longint threshold(int dir, int cls, longint total);
    gtm_adm_cfg_t ac = adm_cfg(dir);
    longint free_part = shared_pool(dir) - total;
    int     code = int'(ac.alpha[cls]);
    if (code > 9) code = 9;
    if (free_part < 0) free_part = 0;
    return (code >= 6) ? (free_part <<< (code - 6)) : (free_part >>> (6 - code));
  endfunction

  function longint model_use(int dir, int cls);
    return (dir == DIR_L2S) ? buf_cells[dir][cls] : buf_record[dir][cls];
  endfunction

  function longint model_total(int dir);
    longint total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) total += model_use(dir, c);
    return total;
  endfunction

  // RECEIVE PORTS
  function void rx_frame(int port, gtm_frame f);
    int dir = (port == PORT_LOCAL) ? DIR_L2S : DIR_S2L;
    if (f.len() < MIN_FRAME_BYTES) begin
      runts[port]++;
      runt_c[port][rx_class_of(port, f)]++;
      return;
    end
    if (is_mac_control(f)) begin
      pfc_fields_t fields = decode_pfc(f);
      if (fields.opcode == OPCODE_PFC && fields.dst == PFC_DST_MAC && !f.err) begin
        rx_pfc[port]++;
        if (port_cfg(port).pfc_rx_en) begin
          logic [NUM_CLASSES-1:0] hit = '0;
          for (int p = 0; p < NUM_PRIOS; p++) begin
            if (!fields.enable[p]) continue;
            if (!adm_cfg(1 - dir).lossless[tx_class_of_prio(port, p)]) continue;
            hit[tx_class_of_prio(port, p)] = 1'b1;
            pfc_eof[port][p].push_back(f.eof_cycle);
            pfc_time[port][p].push_back(int'(fields.times[p]));
            pfc_quantum[port][p].push_back(quantum_cycles(port_rate(port)));
          end
          for (int c = 0; c < NUM_CLASSES; c++) if (hit[c]) pfc_rx_class[port][c]++;
        end
      end else begin
        mac_ctrl[port]++;
        mac_ctrl_c[port][rx_class_of(port, f)]++;
      end
      return;
    end
    if (f.len() > MAX_FRAME_BYTES) begin
      giants[port]++;
      giant_c[port][rx_class_of(port, f)]++;
      return;
    end
    if (f.err) begin
      rx_errs[port]++;
      rx_err_c[port][rx_class_of(port, f)]++;
      return;
    end
    f.cls = rx_class_of(port, f);
    f.dir = dir;
    rx_data[port]++;
    rx_data_c[port][f.cls]++;
    rx_bytes_c[port][f.cls] += f.len();
    exp_q[dir][f.cls].push_back(f);
    buf_cells[dir][f.cls] += cells_of(f.len());
    buf_record[dir][f.cls] += record_of(f.len());
    if (adm_cfg(dir).lossless[f.cls]) lossless_bytes_in[dir] += f.len();
  endfunction

  // Cycles at line rate from a PFC frame's tlast to a start on the port
  function real react_cycles(int port, longint eof, longint t);
    if (tx_time[port] == null) return real'(t - eof);
    return tx_time[port].line_cycles(eof, t, port_rate(port));
  endfunction

  // A frame of class cls starting at cycle t on port violates a received
  // pause, counted at line rate or, with raw set, in plain cycles
  function bit paused_at(int port, int cls, longint t, bit raw, output int prio_hit,
                         output longint pause_eof);
    prio_hit = -1;
    pause_eof = -1;
    for (int p = 0; p < NUM_PRIOS; p++) begin
      int last;
      if (tx_class_of_prio(port, p) != cls) continue;
      last = -1;
      for (int i = 0; i < pfc_eof[port][p].size(); i++)
        if (pfc_eof[port][p][i] + PAUSE_REACT_CYCLES < t
            && (raw || react_cycles(port, pfc_eof[port][p][i], t) > real'(PAUSE_REACT_CYCLES))) last = i;
      if (last < 0 || pfc_time[port][p][last] == 0) continue;
      // a later XON that the block may already have applied
      begin
        bit released = 1'b0;
        for (int i = last + 1; i < pfc_eof[port][p].size(); i++)
          if (pfc_eof[port][p][i] < t && pfc_time[port][p][i] == 0) released = 1'b1;
        if (released) continue;
      end
      if (real'(t) < real'(pfc_eof[port][p][last])
                     + real'(pfc_time[port][p][last] - 1) * pfc_quantum[port][p][last] - 8.0) begin
        prio_hit = p;
        pause_eof = pfc_eof[port][p][last];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // TRANSMIT PORTS
  function void tx_frame(int port, gtm_frame f);
    int          dir = (port == PORT_SPAN) ? DIR_L2S : DIR_S2L;
    int          fdir;
    int unsigned seq;
    gtm_frame    expected;
    bit          found = 1'b0;
    int          prio_hit;
    longint      pause_eof;
    bit          late_cycles;
    longint      cycles_eof;

    if (is_mac_control(f)) begin
      check_pfc_tx(port, f);
      return;
    end
    if (f.err && expect_hbm_err) hbm_err_seen++;
    if (!decode_data_frame(f, fdir, seq) && f.err && hbm_err_loose) begin
      hbm_err_undecoded++;
      tx_data[port]++;
      tx_bytes[port] += f.len();
      return;
    end
    if (decode_data_frame(f, fdir, seq) && fdir == dir && seq < stale_seq_limit) begin
      if (f.err && hbm_err_loose) begin
        hbm_err_undecoded++;
        tx_data[port]++;
        tx_bytes[port] += f.len();
      end else
        tb_error($sformatf("port %0d: frame seq %0d sent before the reset left the block", port, seq));
      return;
    end
    if (!decode_data_frame(f, fdir, seq)) begin
      tb_error($sformatf("port %0d: transmitted frame of %0d bytes is not a testbench frame",
                         port, f.len()));
      return;
    end
    if (fdir != dir) begin
      tb_error($sformatf("port %0d: frame seq %0d of direction %0d left on the wrong port", port,
                         seq, fdir));
      return;
    end

    // Find it at the head of its class, skipping lossy frames that were dropped
    for (int c = 0; c < NUM_CLASSES && !found; c++) begin
      for (int i = 0; i < exp_q[dir][c].size(); i++) begin
        if (exp_q[dir][c][i].seq != seq) continue;
        found = 1'b1;
        for (int j = 0; j < i; j++) begin
          gtm_frame skipped = exp_q[dir][c].pop_front();
          if (adm_cfg(dir).lossless[c] && expect_overrun) begin
            overrun_drops[dir][c]++;
            overrun_drop_bytes[dir][c] += skipped.len();
            lossless_bytes_in[dir] -= skipped.len();
          end else if (adm_cfg(dir).lossless[c] && hbm_err_loose) begin
            hbm_gap_frames++;
            lossless_bytes_in[dir] -= skipped.len();
          end else if (adm_cfg(dir).lossless[c])
            tb_error($sformatf({"dir %0d class %0d: lossless frame seq %0d missing or out of order",
                                " (seq %0d came first)"}, dir, c, skipped.seq, seq));
          else begin
            lossy_drops[dir][c]++;
            lossy_drop_bytes[dir][c] += skipped.len();
          end
          buf_cells[dir][c] -= cells_of(skipped.len());
          buf_record[dir][c] -= record_of(skipped.len());
        end
        expected = exp_q[dir][c].pop_front();
        break;
      end
    end
    // A flagged frame's header can lie in a bad block and name a frame by a
    // stale or mixed header, so it counts as naming none
    if (!found && f.err && hbm_err_loose) begin
      hbm_err_undecoded++;
      tx_data[port]++;
      tx_bytes[port] += f.len();
      return;
    end
    if (!found) begin
      tb_error($sformatf("port %0d: frame seq %0d not expected (duplicate or never sent)", port,
                         seq));
      return;
    end

    buf_cells[dir][expected.cls] -= cells_of(expected.len());
    buf_record[dir][expected.cls] -= record_of(expected.len());
    tx_data[port]++;
    tx_bytes[port] += f.len();
    tx_data_c[port][expected.cls]++;
    tx_bytes_c[port][expected.cls] += f.len();
    if (adm_cfg(dir).lossless[expected.cls])
      lossless_bytes_out[dir] += (f.err && hbm_err_loose) ? expected.len() : f.len();

    if (!same_bytes(f, expected) && !(f.err && hbm_err_loose))
      tb_error($sformatf("port %0d: frame seq %0d class %0d data differs (len %0d, expected %0d)",
                         port, seq, expected.cls, f.len(), expected.len()));
    if (f.err && !expect_hbm_err)
      tb_error($sformatf("port %0d: frame seq %0d sent with the error flag", port, seq));

    // A start late in plain cycles but not at line rate waited on the MAC
    late_cycles = paused_at(port, expected.cls, f.sof_cycle, 1'b1, prio_hit, pause_eof);
    cycles_eof  = pause_eof;
    if (paused_at(port, expected.cls, f.sof_cycle, 1'b0, prio_hit, pause_eof)) begin
      pause_violations++;
      tb_error($sformatf({"port %0d: frame seq %0d of class %0d (%0d bytes) started at %0d,",
                          " %0d cycles (%0.1f at line rate) after the tlast of a PFC pausing priority %0d"},
                         port, seq, expected.cls, f.len(), f.sof_cycle, f.sof_cycle - pause_eof,
                         react_cycles(port, pause_eof, f.sof_cycle), prio_hit));
    end else if (late_cycles) begin
      stalled_starts[port]++;
      if (react_cycles(port, cycles_eof, f.sof_cycle) > stalled_worst[port])
        stalled_worst[port] = react_cycles(port, cycles_eof, f.sof_cycle);
      if (f.sof_cycle - cycles_eof > stalled_latest[port]) stalled_latest[port] = f.sof_cycle - cycles_eof;
    end
  endfunction

  // PFC SENT BY THE BLOCK
  function void check_pfc_tx(int port, gtm_frame f);
    pfc_fields_t            fields = decode_pfc(f);
    gtm_port_cfg_t          pc = port_cfg(port);
    int                     dir = (port == PORT_LOCAL) ? DIR_L2S : DIR_S2L;
    logic [NUM_CLASSES-1:0] xoff_now = '0;
    logic [NUM_CLASSES-1:0] named = '0;
    string                  key;
    gtm_frame               ref_frame;

    tx_pfc[port]++;
    if (f.len() != MIN_FRAME_BYTES) tb_error($sformatf("port %0d: PFC frame of %0d bytes", port, f.len()));
    if (fields.dst != PFC_DST_MAC || fields.opcode != OPCODE_PFC || !fields.reserved_zero || !fields.pad_zero)
      tb_error($sformatf("port %0d: malformed PFC frame %s", port, f.hex()));
    if (fields.src != pc.src_mac)
      tb_error($sformatf("port %0d: PFC source %012x, expected %012x", port, fields.src, pc.src_mac));
    if (!pc.pfc_tx_en) tb_error($sformatf("port %0d: PFC sent with pfc_tx_en clear", port));

    // Byte compare with scapy where the case file has the frame
    key = pfc_key(fields.src, fields.enable, fields.times);
    if (pfc_ref.exists(key)) begin
      if (!same_bytes(pfc_ref[key], f))
        tb_error($sformatf("port %0d: PFC frame differs from scapy: %s vs %s", port, f.hex(),
                           pfc_ref[key].hex()));
      else pfc_scapy_matches[port]++;
    end else begin
      ref_frame = make_pfc(fields.src, fields.enable, fields.times);
      if (!same_bytes(ref_frame, f)) begin
        tb_error($sformatf("port %0d: PFC frame differs from the builder", port));
      end
    end

    // Priorities to classes through the receive map of this direction
    for (int p = 0; p < NUM_PRIOS; p++) begin
      int c = int'(pc.pcp_map[p]);
      if (!fields.enable[p]) begin
        if (fields.times[p] != 0)
          tb_error($sformatf("port %0d: PFC time %0d on disabled priority %0d", port, fields.times[p], p));
        continue;
      end
      named[c] = 1'b1;
      if (fields.times[p] != 0) begin
        if (fields.times[p] != pc.pause_time)
          tb_error($sformatf("port %0d: PFC time %0d, pause time is %0d", port, fields.times[p],
                             pc.pause_time));
        xoff_now[c] = 1'b1;
      end
    end

    for (int c = 0; c < NUM_CLASSES; c++) if (named[c]) pfc_tx_class[port][c]++;

    // Every priority of an XOFF class is named with the pause time, a priority
    // named XOFF in the last frame and no longer XOFF is named with zero, and
    // no other priority is named. Judged per priority, because a PCP map write
    // can move a priority between classes while its class is XOFF.
    for (int p = 0; p < NUM_PRIOS; p++) begin
      int c = int'(pc.pcp_map[p]);
      bit expect_enable = xoff_now[c] || sent_xoff_prio[port][p];
      if (fields.enable[p] != expect_enable || (fields.enable[p] && ((fields.times[p] != 0) != xoff_now[c])))
        tb_error($sformatf("port %0d: priority %0d of class %0d named with enable %b and time %0d, class XOFF %b, priority XOFF in the last frame %b",
                           port, p, c, fields.enable[p], fields.times[p], xoff_now[c], sent_xoff_prio[port][p]));
    end

    // XOFF only for lossless classes
    for (int c = 0; c < NUM_CLASSES; c++)
      if (xoff_now[c] && !adm_cfg(dir).lossless[c])
        tb_error($sformatf("port %0d: XOFF for lossy class %0d", port, c));

    // Refresh spacing: a frame that changes nothing must not come early. The
    // refresh timer restarts when a frame is offered, so offers (the first
    // cycle of tvalid) are compared, not the ends the sink's pacing moves.
    if (last_pfc_tx[port] >= 0 && xoff_now == sent_xoff[port] && named == xoff_now) begin
      real quantum = quantum_cycles(port_rate(port));
      real half = real'(pc.pause_time) / 2.0 * quantum;
      real earliest = half - 2.0 * quantum - refresh_slack_cycles;
      if (real'(f.sof_cycle - last_pfc_tx[port]) < earliest)
        tb_error($sformatf("port %0d: PFC refresh offered %0d cycles after the last, half pause time is %0.0f",
                           port, f.sof_cycle - last_pfc_tx[port], half));
    end
    if (check_xon_level) begin
      longint slack = (dir == DIR_L2S) ? L2S_SLACK_CELLS : S2L_SLACK_BYTES;
      longint total = model_total(dir);
      longint delta = longint'(adm_cfg(dir).xon_delta);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!(named[c] && !xoff_now[c] && sent_xoff[port][c])) continue;
        xon_level_checked++;
        if (model_use(dir, c) >= threshold(dir, c, total) - delta + slack
            || total >= shared_pool(dir) - delta + slack)
          tb_error($sformatf("port %0d: XON for class %0d with use %0d and total %0d, XON levels %0d and %0d",
                             port, c, model_use(dir, c), total, threshold(dir, c, total) - delta,
                             shared_pool(dir) - delta));
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (xoff_now[c] && !sent_xoff[port][c]) xoff_rises[port][c]++;
      if (named[c] && !xoff_now[c]) xon_sent[port][c]++;
    end
    sent_xoff[port] = xoff_now;
    for (int p = 0; p < NUM_PRIOS; p++) sent_xoff_prio[port][p] = fields.enable[p] && fields.times[p] != 0;
    last_pfc_tx[port] = f.sof_cycle;
  endfunction

  // PER-CYCLE CHECKS
  function void cycle_check(gtm_status_t i_status, gtm_adm_evt_t i_l2s_evt, gtm_adm_evt_t i_s2l_evt);
    begin
      // Headroom: buffered use never above P
      if (expect_overrun) begin
        if (i_l2s_evt.overrun_drop.valid) overrun_events[DIR_L2S]++;
        if (i_s2l_evt.overrun_drop.valid) overrun_events[DIR_S2L]++;
        return;
      end
      if (longint'(i_status.l2s_total) > longint'(cfg.l2s.pool_limit))
        tb_error($sformatf("l2s total %0d cells above P %0d", i_status.l2s_total, cfg.l2s.pool_limit));
      if (longint'(i_status.s2l_total) > longint'(cfg.s2l.pool_limit))
        tb_error($sformatf("s2l total %0d bytes above P %0d", i_status.s2l_total, cfg.s2l.pool_limit));
      if (longint'(i_status.l2s_total) > max_l2s_total) max_l2s_total = longint'(i_status.l2s_total);
      if (longint'(i_status.s2l_total) > max_s2l_total) max_s2l_total = longint'(i_status.s2l_total);
      if (i_l2s_evt.overrun_drop.valid) begin
        overrun_events[DIR_L2S]++;
        tb_error($sformatf("l2s overrun drop, class %0d", i_l2s_evt.overrun_drop.cls));
      end
      if (i_s2l_evt.overrun_drop.valid) begin
        overrun_events[DIR_S2L]++;
        tb_error($sformatf("s2l overrun drop, class %0d", i_s2l_evt.overrun_drop.cls));
      end

      // Pool A conservation as seen at the status: free plus charged cells near the pool
      if (check_conservation) begin
        longint gap;
        gap = longint'(POOL_CELLS - NUM_CLASSES) - longint'(i_status.pool_a_free)
              - longint'(i_status.l2s_total);
        if (gap > CONSERVE_SLACK_CELLS || gap < -CONSERVE_SLACK_CELLS)
          tb_error($sformatf("pool A free %0d plus charged %0d far from %0d", i_status.pool_a_free,
                             i_status.l2s_total, POOL_CELLS - NUM_CLASSES));
      end
    end
    count_check();
  endfunction

  // Checks on the model's own counts, which read no internal net
  function void count_check();
    if (expect_overrun) return;
    // Model count of lossless bytes in the block against P
    begin
      longint lossless_cells;
      longint lossless_record;
      lossless_cells = 0;
      lossless_record = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (cfg.l2s.lossless[c]) lossless_cells += buf_cells[DIR_L2S][c];
        if (cfg.s2l.lossless[c]) lossless_record += buf_record[DIR_S2L][c];
      end
      if (lossless_cells > longint'(cfg.l2s.pool_limit) + L2S_SLACK_CELLS)
        tb_error($sformatf("l2s lossless cells in flight %0d above P", lossless_cells));
      if (lossless_record > longint'(cfg.s2l.pool_limit) + S2L_SLACK_BYTES)
        tb_error($sformatf("s2l lossless bytes in flight %0d above P", lossless_record));
    end

    // XOFF predicted from the model counts, judged on the PFC frames sent
    if (check_xoff_prediction) xoff_prediction();
  endfunction

  function void xoff_prediction();
    for (int d = 0; d < 2; d++) begin
      int     port = (d == DIR_L2S) ? PORT_LOCAL : PORT_SPAN;
      longint slack = (d == DIR_L2S) ? L2S_SLACK_CELLS : S2L_SLACK_BYTES;
      longint total = model_total(d);
      longint delta = longint'(adm_cfg(d).xon_delta);
      if (!port_cfg(port).pfc_tx_en) continue;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        longint t = threshold(d, c, total);
        bit must_xoff;
        bit must_xon;
        if (!adm_cfg(d).lossless[c]) continue;
        must_xoff = (model_use(d, c) >= t + slack) || (total >= shared_pool(d) + slack);
        must_xon  = (model_use(d, c) + slack < t - delta) && (total + slack < shared_pool(d) - delta);
        if (must_xoff && !sent_xoff[port][c]) begin
          if (xoff_miss_since[d][c] < 0) xoff_miss_since[d][c] = now;
          else if (now - xoff_miss_since[d][c] > XOFF_LAG_CYCLES) begin
            tb_error($sformatf({"dir %0d class %0d: use %0d over threshold %0d (total %0d, S %0d)",
                                " and no XOFF sent"}, d, c, model_use(d, c), t, total, shared_pool(d)));
            xoff_miss_since[d][c] = now;
          end
        end else xoff_miss_since[d][c] = -1;
        if (must_xon && sent_xoff[port][c]) begin
          if (xon_miss_since[d][c] < 0) xon_miss_since[d][c] = now;
          else if (now - xon_miss_since[d][c] > XOFF_LAG_CYCLES) begin
            tb_error($sformatf("dir %0d class %0d: use %0d below XON level and still XOFF", d, c,
                               model_use(d, c)));
            xon_miss_since[d][c] = now;
          end
        end else xon_miss_since[d][c] = -1;
      end
    end
  endfunction

  // END OF TEST
  // Every lossless frame must have left. Lossy frames still queued were dropped.
  function void final_check();
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (exp_q[d][c].size() == 0) continue;
        if (adm_cfg(d).lossless[c] && expect_overrun) begin
          while (exp_q[d][c].size() > 0) begin
            gtm_frame f = exp_q[d][c].pop_front();
            overrun_drops[d][c]++;
            overrun_drop_bytes[d][c] += f.len();
            lossless_bytes_in[d] -= f.len();
            buf_cells[d][c] -= cells_of(f.len());
            buf_record[d][c] -= record_of(f.len());
          end
        end else if (adm_cfg(d).lossless[c] && hbm_err_loose && tail_loss_ok) begin
          while (exp_q[d][c].size() > 0) begin
            gtm_frame f = exp_q[d][c].pop_front();
            hbm_gap_frames++;
            lossless_bytes_in[d] -= f.len();
            buf_cells[d][c] -= cells_of(f.len());
            buf_record[d][c] -= record_of(f.len());
          end
        end else if (adm_cfg(d).lossless[c])
          tb_error($sformatf("dir %0d class %0d: %0d lossless frames never delivered (first seq %0d)",
                             d, c, exp_q[d][c].size(), exp_q[d][c][0].seq));
        else begin
          lossy_drops[d][c] += exp_q[d][c].size();
          while (exp_q[d][c].size() > 0) begin
            gtm_frame f = exp_q[d][c].pop_front();
            lossy_drop_bytes[d][c] += f.len();
            buf_cells[d][c] -= cells_of(f.len());
            buf_record[d][c] -= record_of(f.len());
          end
        end
      end
      if (lossless_bytes_in[d] != lossless_bytes_out[d])
        tb_error($sformatf("dir %0d: %0d lossless bytes in, %0d out", d, lossless_bytes_in[d],
                           lossless_bytes_out[d]));
    end
  endfunction

  function longint pending(int dir);
    longint count = 0;
    for (int c = 0; c < NUM_CLASSES; c++) count += exp_q[dir][c].size();
    return count;
  endfunction

  function longint total_lossy_drops(int dir);
    longint count = 0;
    for (int c = 0; c < NUM_CLASSES; c++) count += lossy_drops[dir][c];
    return count;
  endfunction

endclass

endpackage
