// Header checks and failed-write retirement of the spill unpacker.
module gtm_spill_unpack_check
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
    input logic i_clk,

    // BURST AT ITS START
    input logic i_start,
    input logic [ROWS*DATA_W-1:0] i_burst,
    input gtm_spill_tag_t i_burst_info,
    input logic i_burst_rerr,
    input logic i_map_valid,  // record starts of the block known
    input logic [MAP_W-1:0] i_map,
    output logic o_bad,
    output logic [LANE_W-1:0] o_first,
    output logic [LANES-1:0] o_lane_good,
    output logic [LANES-1:0][REC_LANES_W-1:0] o_lane_pay,  // payload lanes of the record
    output logic [LANES-1:0] o_lane_fits,
    output logic [LANES-1:0] o_lane_cand,  // fit decided by a later burst of the class
    output logic [LANES-1:0] o_lane_err,

    // FAILED WRITES
    input  logic [FAIL_ENTRIES-1:0]              i_fail_valid,
    input  logic [FAIL_ENTRIES-1:0][CLASS_W-1:0] i_fail_cls,
    input  logic [FAIL_ENTRIES-1:0][  BLK_W-1:0] i_fail_blk,
    input  logic [FAIL_ENTRIES-1:0][   LANE_W:0] i_fail_end,
    output logic [FAIL_ENTRIES-1:0]              o_fail_clear,
    input  logic [ NUM_CLASSES-1:0]              i_range_valid,
    input  logic [ NUM_CLASSES-1:0][  BLK_W-1:0] i_range_lo,
    input  logic [ NUM_CLASSES-1:0][  BLK_W-1:0] i_range_hi,
    input  logic [ NUM_CLASSES-1:0][   LANE_W:0] i_range_end,
    output logic [ NUM_CLASSES-1:0]              o_range_clear,

    // BURST AT ITS END
    input logic           i_done,
    // Only the class, block and stop lane are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input gtm_spill_tag_t i_info
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int LANE_BITS = 64;

  // BLOCK CHECKS
  // The segment and start lane are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  gtm_spill_tag_t                        new_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [     CLASS_W-1:0] new_cls;
  gtm_spill_blk_hdr_t                    blk_hdr;
  logic                                  blk_good;
  logic               [FAIL_ENTRIES-1:0] fail_hit;
  logic                                  range_hit;
  logic               [       BLK_W-1:0] range_from_lo;
  logic               [       BLK_W-1:0] range_to_hi;

  assign new_info = i_burst_info;
  assign new_cls  = new_info.cls;
  assign blk_hdr  = i_burst[LANE_BITS-1:0];
  assign blk_good = blk_hdr_ok(blk_hdr, new_cls, new_info.blk[7:0]);

  always_comb begin
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      fail_hit[e] = i_fail_valid[e] && (i_fail_cls[e] == new_cls)
                    && (i_fail_blk[e] == new_info.blk);
    end
  end

  assign range_from_lo = new_info.blk - i_range_lo[new_cls];
  assign range_to_hi   = i_range_hi[new_cls] - new_info.blk;
  assign range_hit     = i_range_valid[new_cls] && !range_from_lo[BLK_W-1] && !range_to_hi[BLK_W-1];

  assign o_bad         = i_burst_rerr || !blk_good || (|fail_hit) || range_hit;
  assign o_first       = blk_hdr.first;

  // PER-LANE RECORD CHECKS
  // Every lane is checked as a record header when the burst starts, so a step
  // only selects its lane's results. The fit against the start map matters
  // only in a bad block, whose starts are the map. A record that reaches the
  // end of the block with no known start after it in the burst, and no stop at
  // the committed pointer, has its next known start in a later burst, so its
  // lane is a candidate and never fits here.
  logic [LANES-1:0]                  new_good;
  logic [LANES-1:0][REC_LANES_W-1:0] new_pay;
  logic [LANES-1:0]                  new_fits;
  logic [LANES-1:0]                  new_cand;
  logic [LANES-1:0]                  new_starts;
  logic [LANES-1:0]                  new_err;
  logic [LANES-1:0]                  after_found;  // a known start lies past lane i
  logic [LANES-1:0][     LANE_W-1:0] after_lane;  // the first one
  logic [LANES-1:0]                  after_found_prev;
  logic [LANES-1:0][     LANE_W-1:0] after_lane_prev;

  // First known start past each lane, by doubling the span searched
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      after_found[i] = (i < LANES - 1) && new_starts[(i+1)%LANES];
      after_lane[i]  = LANE_W'(i + 1);
    end
    for (int b = 0; b < LANE_W; b++) begin
      after_found_prev = after_found;
      after_lane_prev  = after_lane;
      for (int i = 0; i < LANES; i++) begin
        if (!after_found_prev[i] && (i + (1 << b) < LANES)) begin
          after_found[i] = after_found_prev[(i+(1<<b))%LANES];
          after_lane[i]  = after_lane_prev[(i+(1<<b))%LANES];
        end
      end
    end
  end

  always_comb begin
    new_starts = '0;
    if (i_map_valid) begin
      new_starts[LANES-1:1] = i_map;
    end
    for (int i = 1; i < LANES; i++) begin
      if ((LANE_W + 1)'(i) >= new_info.stop) begin
        new_starts[i] = 1'b0;
      end
    end
    new_good = '0;
    new_pay  = '0;
    new_fits = '0;
    new_cand = '0;
    new_err  = '0;
    for (int i = 1; i < LANES; i++) begin
      gtm_spill_rec_hdr_t hdr;
      logic [REC_LANES_W:0] rec_end;

      hdr         = i_burst[i*LANE_BITS+:LANE_BITS];
      new_good[i] = rec_hdr_ok(hdr, new_cls);
      new_pay[i]  = REC_LANES_W'((hdr.len + LEN_W'(7)) >> 3);
      new_err[i]  = hdr.err;
      rec_end     = (REC_LANES_W + 1)'(i) + (REC_LANES_W + 1)'(rec_lanes(hdr.len));
      if (after_found[i]) begin
        new_fits[i] = (rec_end == (REC_LANES_W + 1)'(after_lane[i]));
      end else if (new_info.at_commit) begin
        new_fits[i] = (rec_end == (REC_LANES_W + 1)'(new_info.stop));
      end else begin
        new_cand[i] = (rec_end >= (REC_LANES_W + 1)'(LANES));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      o_lane_good <= new_good;
      o_lane_pay  <= new_pay;
      o_lane_fits <= new_fits;
      o_lane_cand <= new_cand;
      o_lane_err  <= new_err;
    end
  end

  // FAILED-WRITE RETIREMENT
  // Entries retire at the end of the burst, checked against the current
  // block. An entry is retired once a read has covered every lane its write
  // committed.
  logic [FAIL_ENTRIES-1:0] cur_fail_hit;
  logic [       BLK_W-1:0] cur_to_hi;
  logic [     CLASS_W-1:0] cls;

  assign cls = i_info.cls;

  always_comb begin
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      cur_fail_hit[e] = i_fail_valid[e] && (i_fail_cls[e] == cls) && (i_fail_blk[e] == i_info.blk);
    end
  end

  assign cur_to_hi = i_range_hi[cls] - i_info.blk;

  always_comb begin
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      o_fail_clear[e] = i_done && cur_fail_hit[e] && (i_info.stop >= i_fail_end[e]);
    end
    o_range_clear = '0;
    o_range_clear[cls] = i_done && i_range_valid[cls]
                         && (cur_to_hi[BLK_W-1]
                             || ((cur_to_hi == '0) && (i_info.stop >= i_range_end[cls])));
  end

endmodule
