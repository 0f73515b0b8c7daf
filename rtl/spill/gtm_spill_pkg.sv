// Ring formats, positions and constants shared by the spill unit's parts.
package gtm_spill_pkg;
  import gtm_pkg::*;

  // RING GEOMETRY
  localparam int LANES = 32;  // 8-byte lanes in a block
  localparam int LANE_W = 5;
  localparam int ROW_LANES = 8;
  localparam int ROWS = 4;  // beats in a block
  localparam int BLK_IN_SEG_W = 8;
  localparam int BLK_W = SEG_IDX_W + BLK_IN_SEG_W + 1;  // class block number, wraps
  localparam int SEG_LANES = 256 * 31;  // record lanes in a segment
  localparam int SEG_LEFT_W = 13;
  localparam int REC_LANES_W = 11;  // lanes of a record, header included
  localparam int MAP_W = 31;

  // POOL B RULES
  localparam int BLOCK_CELLS = 8;  // most cells one block can complete
  localparam int GUARANTEE_CELLS = MAX_FRAME_CELLS + BLOCK_CELLS;
  localparam int AVAIL_SLACK = 5;  // dequeued cells shown free early, writer-1 cells counted early
  localparam int CLAIM_MARGIN = 10;  // one-beat frames and join cells admission sends unseen
  localparam int FAIL_ENTRIES = 4;

  // Ring position, block and lane 1 to 31
  typedef struct packed {
    logic [BLK_W-1:0]  blk;
    logic [LANE_W-1:0] lane;
  } gtm_spill_pos_t;

  localparam gtm_spill_pos_t POS_START = '{blk: '0, lane: LANE_W'(1)};

  // Block from packer to write engine
  typedef struct packed {
    logic [CLASS_W-1:0]   cls;
    logic [SEG_IDX_W-1:0] seg;
    logic [BLK_W-1:0]     blk;
    logic [LANE_W-1:0]    first;
    logic [MAP_W-1:0]     prev_map;
    gtm_spill_pos_t       commit;    // end of the last record ending in this block or before
    logic                 full;      // every lane written, not a flush
  } gtm_spill_emit_t;

  // Outstanding refill read
  typedef struct packed {
    logic [CLASS_W-1:0]   cls;
    logic [SEG_IDX_W-1:0] seg;
    logic [BLK_W-1:0]     blk;
    logic [LANE_W-1:0]    start;
    logic [LANE_W:0]      stop;       // 32 when the block is read to its end
    logic                 at_commit;  // stop is the committed pointer, a record boundary
  } gtm_spill_tag_t;

  // HEADER FORMATS
  typedef struct packed {
    logic [16:0]        check;     // 63:47
    logic [MAP_W-1:0]   prev_map;  // lane i - 1 starts a record in the previous block
    logic [LANE_W-1:0]  first;     // lane of the first record header, 0 if none
    logic [7:0]         seq;       // block number mod 256
    logic [CLASS_W-1:0] cls;
  } gtm_spill_blk_hdr_t;

  typedef struct packed {
    logic [15:0]        check;  // 63:48
    logic [29:0]        rsvd;
    logic               err;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   len;    // client bytes
  } gtm_spill_rec_hdr_t;

  // Header check code
  function automatic logic [16:0] blk_hdr_code(input logic [46:0] b);
    return b[16:0] ^ b[33:17] ^ {4'b0000, b[46:34]} ^ 17'h15A5A;
  endfunction

  function automatic gtm_spill_blk_hdr_t blk_header(
      input logic [CLASS_W-1:0] cls, input logic [7:0] seq, input logic [LANE_W-1:0] first,
      input logic [MAP_W-1:0] prev_map);
    gtm_spill_blk_hdr_t h;
    h          = '0;
    h.cls      = cls;
    h.seq      = seq;
    h.first    = first;
    h.prev_map = prev_map;
    h.check    = blk_hdr_code(h[46:0]);
    return h;
  endfunction

  // Good block header
  function automatic logic blk_hdr_ok(input gtm_spill_blk_hdr_t h, input logic [CLASS_W-1:0] cls,
                                      input logic [7:0] seq);
    return (h.check == blk_hdr_code(h[46:0])) && (h.cls == cls) && (h.seq == seq);
  endfunction

  function automatic logic [15:0] rec_hdr_code(input logic [47:0] b);
    return b[15:0] ^ b[31:16] ^ b[47:32] ^ 16'hA5C3;
  endfunction

  function automatic gtm_spill_rec_hdr_t rec_header(input logic [LEN_W-1:0] len,
                                                    input logic [CLASS_W-1:0] cls);
    gtm_spill_rec_hdr_t h;
    h       = '0;
    h.len   = len;
    h.cls   = cls;
    h.check = rec_hdr_code(h[47:0]);
    return h;
  endfunction

  // Good record header
  function automatic logic rec_hdr_ok(input gtm_spill_rec_hdr_t h, input logic [CLASS_W-1:0] cls);
    return (h.check == rec_hdr_code(h[47:0])) && (h.cls == cls) &&
        (h.len >= LEN_W'(MIN_FRAME_BYTES)) && (h.len <= LEN_W'(MAX_FRAME_BYTES));
  endfunction

  // Lanes of a record, header included
  function automatic logic [REC_LANES_W-1:0] rec_lanes(input logic [LEN_W-1:0] len);
    return REC_LANES_W'((len + LEN_W'(7)) >> 3) + REC_LANES_W'(1);
  endfunction

  function automatic logic [7:0] len_beats(input logic [LEN_W-1:0] len);
    return 8'((len + LEN_W'(63)) >> 6);
  endfunction

endpackage
