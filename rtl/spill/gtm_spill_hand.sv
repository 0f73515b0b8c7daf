// Spill exit by hand-over, with the caught-up flags, read limits and join request.
module gtm_spill_hand
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
    input logic i_clk,
    input logic i_gclk,
    input logic i_rst_n,

    // RING STATE
    input gtm_spill_pos_t [NUM_CLASSES-1:0] i_pend,
    input gtm_spill_pos_t [NUM_CLASSES-1:0] i_commit,
    input gtm_spill_pos_t [NUM_CLASSES-1:0] i_rpos,
    input logic           [NUM_CLASSES-1:0] i_dirty,
    input logic           [NUM_CLASSES-1:0] i_inflight,
    input logic           [NUM_CLASSES-1:0] i_outstanding,
    input logic           [NUM_CLASSES-1:0] i_open,

    // EPOCH BOUNDARY AND FRAMES STILL HELD
    input logic           [NUM_CLASSES-1:0]      i_bnd_valid,
    input gtm_spill_pos_t [NUM_CLASSES-1:0]      i_bnd_pos,
    input logic           [NUM_CLASSES-1:0]      i_bnd_epoch,
    input logic           [NUM_CLASSES-1:0][1:0] i_epoch_held,
    input logic           [NUM_CLASSES-1:0]      i_pack_holds,

    // EPOCHS
    input  logic [NUM_CLASSES-1:0] i_adm_epoch,
    input  logic [NUM_CLASSES-1:0] i_pb_epoch,
    output logic [NUM_CLASSES-1:0] o_own_epoch,  // epoch the unit may still hand to writer 1
    output logic [NUM_CLASSES-1:0] o_pb_join,

    // FLAGS AND LIMITS
    output logic           [NUM_CLASSES-1:0] o_caught_up,
    output logic           [NUM_CLASSES-1:0] o_near,
    output logic           [NUM_CLASSES-1:0] o_read_caught,
    output logic           [NUM_CLASSES-1:0] o_bnd_live,
    output gtm_spill_pos_t [NUM_CLASSES-1:0] o_read_limit
);

  // Ring lag that still allows a hand-over, above the steady lag of one write
  // and one read latency at line rate (1 us at 12.5 GB/s, 50 blocks)
  localparam int NEAR_BLOCKS = 64;

  // CAUGHT-UP FLAGS
  // Under steady load the ring is never exactly caught up, because every
  // frame that arrives meanwhile is packed. Admission may therefore hand a
  // class over once its ring is near, and the join still waits for every
  // older frame. Drain-through needs the exact condition.
  logic [NUM_CLASSES-1:0] caught_up_r;
  logic [NUM_CLASSES-1:0] near_r;
  logic [NUM_CLASSES-1:0] read_caught_r;

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      caught_up_r   <= '1;
      near_r        <= '1;
      read_caught_r <= '1;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [BLK_W-1:0] lag;
        lag = i_pend[c].blk - i_rpos[c].blk;
        caught_up_r[c]   <= (i_rpos[c] == i_pend[c]) && !i_outstanding[c] && !i_open[c]
                            && !i_inflight[c] && !i_dirty[c];
        near_r[c] <= (lag < BLK_W'(NEAR_BLOCKS));
        read_caught_r[c] <= (i_rpos[c] == i_commit[c]) && !i_inflight[c];
      end
    end
  end

  assign o_caught_up   = caught_up_r;
  assign o_near        = near_r;
  assign o_read_caught = read_caught_r;

  // REFILL LIMIT OF EACH CLASS
  // Refill reads stop at the epoch boundary until the pool B list is in the
  // epoch of the records past it, and a class whose join has been requested
  // and not yet taken reads nothing, so every burst the unpacker takes is of
  // the epoch of its class list. The refill engine sees the limit as the
  // committed pointer, which is a record boundary like the epoch boundary.
  logic [NUM_CLASSES-1:0] own_epoch_r;

  assign o_bnd_live = i_bnd_valid & (i_bnd_epoch ^ i_pb_epoch);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [BLK_W-1:0] ahead;
      logic             bnd_before;
      ahead      = i_commit[c].blk - i_bnd_pos[c].blk;
      bnd_before = !ahead[BLK_W-1] && ((ahead != '0) || (i_commit[c].lane > i_bnd_pos[c].lane));
      if (own_epoch_r[c] != i_pb_epoch[c]) begin
        o_read_limit[c] = i_rpos[c];
      end else if (o_bnd_live[c] && bnd_before) begin
        o_read_limit[c] = i_bnd_pos[c];
      end else begin
        o_read_limit[c] = i_commit[c];
      end
    end
  end

  // JOIN REQUEST (UNGATED)
  // The unit asks pool B to join a class's side run once it holds no frame of
  // its own epoch of the class: none in staging or arriving there, none in
  // the packer or on writer 1 from it, none in the ring before the boundary
  // and none in a read or the unpacker. It then takes admission's epoch.
  // The inputs come from gated flops, which hold still while the clock is
  // off, and the request is on the ungated clock so it is always one cycle.
  logic [NUM_CLASSES-1:0] ring_own;
  logic [NUM_CLASSES-1:0] join_req;
  logic [NUM_CLASSES-1:0] join_r;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_bnd_valid[c]) begin
        ring_own[c] = (i_rpos[c] != i_bnd_pos[c]) || i_outstanding[c] || i_open[c];
      end else begin
        ring_own[c] = (i_rpos[c] != i_pend[c]) || i_outstanding[c] || i_open[c] || i_inflight[c]
                      || i_dirty[c];
      end
      join_req[c] = (own_epoch_r[c] != i_adm_epoch[c]) && !join_r[c]
                 && !i_epoch_held[c][own_epoch_r[c]] && !i_pack_holds[c] && !ring_own[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_r      <= '0;
      own_epoch_r <= '0;
    end else begin
      join_r      <= join_req;
      own_epoch_r <= own_epoch_r ^ join_req;
    end
  end

  assign o_pb_join   = join_r;
  assign o_own_epoch = own_epoch_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_join_checks
    a_join_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pb_join[c] |=> !o_pb_join[c])
    else $error("gtm_spill: join request of class %0d longer than one cycle", c);

    a_join_epoch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pb_join[c] |-> own_epoch_r[c] == i_adm_epoch[c] && own_epoch_r[c] != i_pb_epoch[c])
    else $error("gtm_spill: join of class %0d requested without a hand-over", c);

    a_one_handover :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      own_epoch_r[c] == i_adm_epoch[c] || own_epoch_r[c] == i_pb_epoch[c])
    else $error("gtm_spill: class %0d has three epochs live", c);
  end
`endif

endmodule
