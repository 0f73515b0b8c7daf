// Spill and refill engine between pool B and the HBM rings.
module gtm_spill
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    // The shares, reserve and enable fields belong to adm_s2l
    /* verilator lint_off UNUSEDSIGNAL */
    input gtm_spill_cfg_t                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [NUM_CLASSES-1:0] i_spill_mode,

    // FROM ADMISSION (never waits)
    input  logic            i_in_valid,
    input  gtm_beat_t       i_in_beat,
    output logic            o_room,
    output gtm_charge_ret_t o_ret,

    // POOL B, WRITER 1
    output logic                                             o_pb_valid,
    input  logic                                             i_pb_ready,
    output gtm_beat_t                                        o_pb_beat,
    input  gtm_frame_evt_t                                   i_pb_append,
    input  logic signed    [    AVAIL_W-1:0]                 i_pb_avail,
    input  logic           [NUM_CLASSES-1:0][CELL_CNT_W-1:0] i_pb_main_cells,
    input  logic           [NUM_CLASSES-1:0]                 i_tx_paused,      // local TX pauses
    output logic           [ CELL_CNT_W-1:0]                 o_pb_resv,

    // SPILL EXIT BY HAND-OVER
    output logic [NUM_CLASSES-1:0] o_caught_up,
    input  logic [NUM_CLASSES-1:0] i_adm_epoch,
    input  logic [NUM_CLASSES-1:0] i_pb_epoch,
    output logic [NUM_CLASSES-1:0] o_pb_join,

    // AXI4 MASTER TOWARD HBM
    output logic                  o_hbm_awvalid,
    input  logic                  i_hbm_awready,
    output logic [  HBM_ID_W-1:0] o_hbm_awid,
    output logic [HBM_ADDR_W-1:0] o_hbm_awaddr,
    output logic [           7:0] o_hbm_awlen,
    output logic [           2:0] o_hbm_awsize,
    output logic [           1:0] o_hbm_awburst,
    output logic                  o_hbm_wvalid,
    input  logic                  i_hbm_wready,
    output logic [    DATA_W-1:0] o_hbm_wdata,
    output logic [    KEEP_W-1:0] o_hbm_wstrb,
    output logic                  o_hbm_wlast,
    input  logic                  i_hbm_bvalid,
    output logic                  o_hbm_bready,
    input  logic [  HBM_ID_W-1:0] i_hbm_bid,
    input  logic [           1:0] i_hbm_bresp,
    output logic                  o_hbm_arvalid,
    input  logic                  i_hbm_arready,
    output logic [  HBM_ID_W-1:0] o_hbm_arid,
    output logic [HBM_ADDR_W-1:0] o_hbm_araddr,
    output logic [           7:0] o_hbm_arlen,
    output logic [           2:0] o_hbm_arsize,
    output logic [           1:0] o_hbm_arburst,
    input  logic                  i_hbm_rvalid,
    output logic                  o_hbm_rready,
    input  logic [  HBM_ID_W-1:0] i_hbm_rid,
    input  logic [    DATA_W-1:0] i_hbm_rdata,
    input  logic [           1:0] i_hbm_rresp,
    input  logic                  i_hbm_rlast,

    // STATUS AND EVENTS
    output logic           [SEG_CNT_W-1:0] o_seg_used,
    output logic           [SEG_CNT_W-1:0] o_seg_high,
    output logic                           o_clk_en,
    output gtm_spill_evt_t                 o_evt
);

  localparam int STAGE_WORDS = 256;
  localparam int STAGE_PTR_W = $clog2(STAGE_WORDS) + 1;

  // CLOCK GATE
  // The enable is forced high in reset so the synchronous reset reaches every
  // gated flop.
  logic gclk;
  logic busy;
  logic clk_en;
  logic [NUM_CLASSES-1:0] own_epoch;  // epoch the unit may still hand to writer 1

  assign clk_en = !i_rst_n || (|i_spill_mode) || i_in_valid || busy || (own_epoch != i_adm_epoch);

  gtm_clk_gate u_clk_gate (
      .i_clk    (i_clk),
      .i_en     (clk_en),
      .i_test_en(1'b0),
      .o_clk    (gclk)
  );

  assign o_clk_en = clk_en;

  // STAGING
  logic                        head_valid;
  logic [    CLASS_W-1:0]      head_cls;
  logic [      LEN_W-1:0]      head_len;
  logic                        head_epoch;
  logic [NUM_CLASSES-1:0][1:0] epoch_held;
  logic                        head_pop;
  logic                        beat_valid;
  logic [     DATA_W-1:0]      beat_data;
  logic                        beat_ready;
  logic [NUM_CLASSES-1:0]      class_waiting;
  // Staging fill level, used only by the status below
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGE_PTR_W-1:0]      free_words;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        stage_busy;
  logic                        stage_room;

  gtm_spill_stage #(
      .WORDS(STAGE_WORDS)
  ) u_stage (
      .i_clk          (gclk),
      .i_rst_n        (i_rst_n),
      .i_in_valid     (i_in_valid),
      .i_in_beat      (i_in_beat),
      .o_room         (stage_room),
      .o_head_valid   (head_valid),
      .o_head_cls     (head_cls),
      .o_head_len     (head_len),
      .o_head_epoch   (head_epoch),
      .i_head_pop     (head_pop),
      .o_beat_valid   (beat_valid),
      .o_beat_data    (beat_data),
      .i_beat_ready   (beat_ready),
      .o_class_waiting(class_waiting),
      .o_epoch_held   (epoch_held),
      .o_free_words   (free_words),
      .o_busy         (stage_busy)
  );

  assign o_room = stage_room && i_rst_n;

  // RING STATE OF EACH CLASS
  gtm_spill_pos_t  [NUM_CLASSES-1:0]              pend;
  gtm_spill_pos_t  [NUM_CLASSES-1:0]              commit;
  gtm_spill_pos_t  [NUM_CLASSES-1:0]              rpos;
  logic            [NUM_CLASSES-1:0]              dirty;
  logic            [NUM_CLASSES-1:0]              inflight;
  logic            [NUM_CLASSES-1:0]              outstanding;
  logic            [NUM_CLASSES-1:0]              open;
  // Refill policy status, not used by the hand-over
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [NUM_CLASSES-1:0]              refill_held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [NUM_CLASSES-1:0][AVAIL_W-1:0] class_room;
  logic            [NUM_CLASSES-1:0]              caught_up;
  logic            [NUM_CLASSES-1:0]              read_caught;
  logic signed     [    AVAIL_W-1:0]              avail;
  logic                                           issue;
  logic                                           drain_resv_valid;
  logic            [            7:0]              drain_resv_cells;

  // PACKER
  logic                                           seg_valid;
  logic            [  SEG_IDX_W-1:0]              seg_idx;
  logic                                           seg_none;
  logic                                           seg_take;
  logic                                           link_valid;
  logic            [  SEG_IDX_W-1:0]              link_from;
  logic            [  SEG_IDX_W-1:0]              link_to;
  logic                                           first_valid;
  logic            [    CLASS_W-1:0]              first_cls;
  logic                                           emit_valid;
  gtm_spill_emit_t                                emit;
  logic                                           emit_ready;
  logic                                           row_read_valid;
  logic            [    CLASS_W-1:0]              row_read_cls;
  logic            [            1:0]              row_read_row;
  logic                                           bs_re;
  logic            [    CLASS_W+1:0]              bs_raddr;
  logic            [     DATA_W-1:0]              bs_rdata;
  logic                                           drain_valid;
  gtm_beat_t                                      drain_beat;
  logic                                           drain_ready;
  logic            [    CLASS_W-1:0]              drain_resv_cls;
  logic            [NUM_CLASSES-1:0]              bnd_valid;
  gtm_spill_pos_t  [NUM_CLASSES-1:0]              bnd_pos;
  logic            [NUM_CLASSES-1:0]              bnd_epoch;
  logic            [NUM_CLASSES-1:0][  BLK_W-1:0] bnd_blk;
  logic            [NUM_CLASSES-1:0][  MAP_W-1:0] bnd_map;
  logic            [NUM_CLASSES-1:0]              pack_holds;
  gtm_frame_evt_t                                 seg_drop;
  logic                                           seg_drop_ready;
  logic                                           pack_busy;
  logic            [NUM_CLASSES-1:0][  BLK_W-1:0] pack_wblk;
  logic            [NUM_CLASSES-1:0][  MAP_W-1:0] pack_map;
  logic            [NUM_CLASSES-1:0][  MAP_W-1:0] pack_prev_map;

  gtm_spill_pack u_pack (
      .i_clk             (gclk),
      .i_rst_n           (i_rst_n),
      .i_flush_cycles    (i_cfg.flush_cycles),
      .i_head_valid      (head_valid),
      .i_head_cls        (head_cls),
      .i_head_len        (head_len),
      .i_head_epoch      (head_epoch),
      .o_head_pop        (head_pop),
      .i_beat_valid      (beat_valid),
      .i_beat_data       (beat_data),
      .o_beat_ready      (beat_ready),
      .i_class_waiting   (class_waiting),
      .i_caught_up       (caught_up),
      .i_own_epoch       (own_epoch),
      .i_pb_epoch        (i_pb_epoch),
      .i_read_caught     (read_caught),
      .i_class_room      (class_room),
      .i_pb_avail        (avail),
      .o_pend            (pend),
      .o_dirty           (dirty),
      .o_wblk            (pack_wblk),
      .o_map             (pack_map),
      .o_prev_map        (pack_prev_map),
      .o_bnd_valid       (bnd_valid),
      .o_bnd_pos         (bnd_pos),
      .o_bnd_epoch       (bnd_epoch),
      .o_bnd_blk         (bnd_blk),
      .o_bnd_map         (bnd_map),
      .o_holds           (pack_holds),
      .i_seg_valid       (seg_valid),
      .i_seg_idx         (seg_idx),
      .i_seg_none        (seg_none),
      .o_seg_take        (seg_take),
      .o_link_valid      (link_valid),
      .o_link_from       (link_from),
      .o_link_to         (link_to),
      .o_first_valid     (first_valid),
      .o_first_cls       (first_cls),
      .o_emit_valid      (emit_valid),
      .o_emit            (emit),
      .i_emit_ready      (emit_ready),
      .i_row_read_valid  (row_read_valid),
      .i_row_read_cls    (row_read_cls),
      .i_row_read_row    (row_read_row),
      .i_bs_re           (bs_re),
      .i_bs_raddr        (bs_raddr),
      .o_bs_rdata        (bs_rdata),
      .o_drain_valid     (drain_valid),
      .o_drain_beat      (drain_beat),
      .i_drain_ready     (drain_ready),
      .o_drain_resv_valid(drain_resv_valid),
      .o_drain_resv_cls  (drain_resv_cls),
      .o_drain_resv_cells(drain_resv_cells),
      .o_drop            (seg_drop),
      .i_drop_ready      (seg_drop_ready),
      .o_busy            (pack_busy)
  );

  // SEGMENTS
  logic                 look_valid;
  logic [SEG_IDX_W-1:0] look_seg;
  logic                 look_done;
  logic [SEG_IDX_W-1:0] look_next;
  logic                 seg_consumed;
  logic [SEG_IDX_W-1:0] seg_consumed_idx;
  logic                 seg_passed;
  logic [  CLASS_W-1:0] seg_passed_cls;
  logic [SEG_IDX_W-1:0] seg_passed_idx;
  logic                 seg_busy;
  logic                 tag_done;
  logic [  CLASS_W-1:0] tag_done_cls;

  gtm_spill_seg u_seg (
      .i_clk           (gclk),
      .i_rst_n         (i_rst_n),
      .i_seg_count     (i_cfg.seg_count),
      .o_valid         (seg_valid),
      .o_idx           (seg_idx),
      .o_none          (seg_none),
      .i_take          (seg_take),
      .i_link_valid    (link_valid),
      .i_link_from     (link_from),
      .i_link_to       (link_to),
      .i_look_valid    (look_valid),
      .i_look_seg      (look_seg),
      .o_look_done     (look_done),
      .o_look_next     (look_next),
      .i_consumed_valid(seg_consumed),
      .i_consumed_cls  (tag_done_cls),
      .i_consumed_seg  (seg_consumed_idx),
      .i_passed_valid  (seg_passed),
      .i_passed_cls    (seg_passed_cls),
      .i_passed_seg    (seg_passed_idx),
      .o_used          (o_seg_used),
      .o_high          (o_seg_high),
      .o_busy          (seg_busy)
  );

  // WRITES
  logic [FAIL_ENTRIES-1:0]              fail_valid;
  logic [FAIL_ENTRIES-1:0][CLASS_W-1:0] fail_cls;
  logic [FAIL_ENTRIES-1:0][  BLK_W-1:0] fail_blk;
  logic [FAIL_ENTRIES-1:0][   LANE_W:0] fail_end;
  logic [FAIL_ENTRIES-1:0]              fail_clear;
  logic [ NUM_CLASSES-1:0]              range_valid;
  logic [ NUM_CLASSES-1:0][  BLK_W-1:0] range_lo;
  logic [ NUM_CLASSES-1:0][  BLK_W-1:0] range_hi;
  logic [ NUM_CLASSES-1:0][   LANE_W:0] range_end;
  logic [ NUM_CLASSES-1:0]              range_clear;
  logic                                 wr_err;
  logic                                 wr_busy;
  logic                                 awvalid;
  logic                                 wvalid;
  logic                                 bready;

  gtm_spill_wr u_wr (
      .i_clk           (gclk),
      .i_rst_n         (i_rst_n),
      .i_hbm_base      (i_cfg.hbm_base),
      .i_emit_valid    (emit_valid),
      .i_emit          (emit),
      .o_emit_ready    (emit_ready),
      .o_row_read_valid(row_read_valid),
      .o_row_read_cls  (row_read_cls),
      .o_row_read_row  (row_read_row),
      .o_bs_re         (bs_re),
      .o_bs_raddr      (bs_raddr),
      .i_bs_rdata      (bs_rdata),
      .o_awvalid       (awvalid),
      .i_awready       (i_hbm_awready),
      .o_awaddr        (o_hbm_awaddr),
      .o_wvalid        (wvalid),
      .i_wready        (i_hbm_wready),
      .o_wdata         (o_hbm_wdata),
      .o_wlast         (o_hbm_wlast),
      .i_bvalid        (i_hbm_bvalid),
      .o_bready        (bready),
      .i_bresp         (i_hbm_bresp),
      .o_commit        (commit),
      .o_inflight      (inflight),
      .o_fail_valid    (fail_valid),
      .o_fail_cls      (fail_cls),
      .o_fail_blk      (fail_blk),
      .o_fail_end      (fail_end),
      .i_fail_clear    (fail_clear),
      .o_range_valid   (range_valid),
      .o_range_lo      (range_lo),
      .o_range_hi      (range_hi),
      .o_range_end     (range_end),
      .i_range_clear   (range_clear),
      .o_wr_err        (wr_err),
      .o_busy          (wr_busy)
  );

  assign o_hbm_awvalid = awvalid && i_rst_n;
  assign o_hbm_wvalid  = wvalid && i_rst_n;
  assign o_hbm_bready  = bready && i_rst_n;
  assign o_hbm_awid    = '0;
  assign o_hbm_awlen   = 8'(HBM_BURST_BEATS - 1);
  assign o_hbm_awsize  = 3'd6;
  assign o_hbm_awburst = 2'b01;
  assign o_hbm_wstrb   = '1;

  // HAND-OVER
  logic           [NUM_CLASSES-1:0] near;
  logic           [NUM_CLASSES-1:0] bnd_live;
  gtm_spill_pos_t [NUM_CLASSES-1:0] read_limit;

  gtm_spill_hand u_hand (
      .i_clk        (i_clk),
      .i_gclk       (gclk),
      .i_rst_n      (i_rst_n),
      .i_pend       (pend),
      .i_commit     (commit),
      .i_rpos       (rpos),
      .i_dirty      (dirty),
      .i_inflight   (inflight),
      .i_outstanding(outstanding),
      .i_open       (open),
      .i_bnd_valid  (bnd_valid),
      .i_bnd_pos    (bnd_pos),
      .i_bnd_epoch  (bnd_epoch),
      .i_epoch_held (epoch_held),
      .i_pack_holds (pack_holds),
      .i_adm_epoch  (i_adm_epoch),
      .i_pb_epoch   (i_pb_epoch),
      .o_own_epoch  (own_epoch),
      .o_pb_join    (o_pb_join),
      .o_caught_up  (caught_up),
      .o_near       (near),
      .o_read_caught(read_caught),
      .o_bnd_live   (bnd_live),
      .o_read_limit (read_limit)
  );

  assign o_caught_up = near;

  // REFILL
  logic                                             tag_valid;
  logic           [   HBM_ID_W-1:0]                 tag;
  gtm_spill_tag_t                                   issue_info;
  logic           [            3:0]                 tag_done_cells;
  logic                                             cell_written;
  logic                                             rd_busy;
  logic                                             arvalid;
  logic           [NUM_CLASSES-1:0][CELL_CNT_W-1:0] refill_cells;

  assign refill_cells = i_cfg.refill_cells;

  gtm_spill_rd u_rd (
      .i_clk             (gclk),
      .i_rst_n           (i_rst_n),
      .i_hbm_base        (i_cfg.hbm_base),
      .i_refill_cells    (refill_cells),
      .i_reserve_cells   (i_cfg.reserve_cells),
      .i_tx_paused       (i_tx_paused),
      .i_commit          (read_limit),
      .i_first_valid     (first_valid),
      .i_first_cls       (first_cls),
      .i_first_seg       (seg_idx),
      .o_rpos            (rpos),
      .o_outstanding     (outstanding),
      .i_active          (~caught_up),
      .o_look_valid      (look_valid),
      .o_look_seg        (look_seg),
      .i_look_done       (look_done),
      .i_look_next       (look_next),
      .o_passed_valid    (seg_passed),
      .o_passed_cls      (seg_passed_cls),
      .o_passed_seg      (seg_passed_idx),
      .i_tag_valid       (tag_valid),
      .i_tag             (tag),
      .o_issue           (issue),
      .o_issue_info      (issue_info),
      .i_tag_done        (tag_done),
      .i_tag_done_cls    (tag_done_cls),
      .i_tag_done_cells  (tag_done_cells),
      .o_arvalid         (arvalid),
      .i_arready         (i_hbm_arready),
      .o_arid            (o_hbm_arid),
      .o_araddr          (o_hbm_araddr),
      .i_pb_avail        (i_pb_avail),
      .i_pb_class_cells  (i_pb_main_cells),
      .i_drain_resv_valid(drain_resv_valid),
      .i_drain_resv_cls  (drain_resv_cls),
      .i_drain_resv_cells(drain_resv_cells),
      .i_cell_written    (cell_written),
      .i_cell_written_cls(o_pb_beat.cls),
      .o_pb_resv         (o_pb_resv),
      .o_class_room      (class_room),
      .o_refill_held     (refill_held),
      .o_avail           (avail),
      .o_busy            (rd_busy)
  );

  assign o_hbm_arvalid = arvalid && i_rst_n;
  assign o_hbm_arlen   = 8'(HBM_BURST_BEATS - 1);
  assign o_hbm_arsize  = 3'd6;
  assign o_hbm_arburst = 2'b01;

  // TRACKER
  logic           [NUM_CLASSES-1:0]            head_ready;
  logic           [NUM_CLASSES-1:0]            head_bad;
  logic           [NUM_CLASSES-1:0][BLK_W-1:0] head_blk;
  logic           [NUM_CLASSES-1:0]            has_next;
  logic           [NUM_CLASSES-1:0]            next_wait;
  logic           [NUM_CLASSES-1:0]            next_map_valid;
  logic           [NUM_CLASSES-1:0][MAP_W-1:0] next_map;
  logic           [NUM_CLASSES-1:0]            second_ok;
  logic                                        load_second;
  logic                                        load;
  logic           [    CLASS_W-1:0]            load_cls;
  logic                                        burst_valid;
  logic           [ROWS*DATA_W-1:0]            burst;
  gtm_spill_tag_t                              burst_info;
  logic                                        burst_rerr;
  logic                                        rd_err;
  logic                                        trk_busy;
  logic                                        rready;

  gtm_spill_trk u_trk (
      .i_clk           (gclk),
      .i_rst_n         (i_rst_n),
      .o_tag_valid     (tag_valid),
      .o_tag           (tag),
      .i_issue         (issue),
      .i_issue_info    (issue_info),
      .i_rvalid        (i_hbm_rvalid),
      .o_rready        (rready),
      .i_rid           (i_hbm_rid),
      .i_rdata         (i_hbm_rdata),
      .i_rresp         (i_hbm_rresp),
      .i_rlast         (i_hbm_rlast),
      .o_head_ready    (head_ready),
      .o_head_bad      (head_bad),
      .o_head_blk      (head_blk),
      .o_has_next      (has_next),
      .o_next_wait     (next_wait),
      .o_next_map_valid(next_map_valid),
      .o_next_map      (next_map),
      .o_second_ok     (second_ok),
      .i_load_second   (load_second),
      .i_load          (load),
      .i_load_cls      (load_cls),
      .o_burst_valid   (burst_valid),
      .o_burst         (burst),
      .o_burst_info    (burst_info),
      .o_burst_rerr    (burst_rerr),
      .i_done          (tag_done),
      .i_done_cls      (tag_done_cls),
      .i_fail_valid    (fail_valid),
      .i_fail_cls      (fail_cls),
      .i_fail_blk      (fail_blk),
      .i_range_valid   (range_valid),
      .i_range_lo      (range_lo),
      .i_range_hi      (range_hi),
      .o_rd_err        (rd_err),
      .o_busy          (trk_busy)
  );

  assign o_hbm_rready = rready && i_rst_n;

  // UNPACKER
  logic                         cell_valid;
  gtm_beat_t                    unpack_cell;
  logic                         cell_ready;
  logic                         skip_valid;
  logic           [CLASS_W-1:0] skip_cls;
  logic           [   LANE_W:0] skip_lanes;
  gtm_frame_evt_t               hbm_err;
  gtm_frame_evt_t               lost;
  logic                         unpack_busy;

  gtm_spill_unpack u_unpack (
      .i_clk           (gclk),
      .i_rst_n         (i_rst_n),
      .i_head_ready    (head_ready),
      .i_head_bad      (head_bad),
      .i_head_blk      (head_blk),
      .i_has_next      (has_next),
      .i_next_wait     (next_wait),
      .i_next_map_valid(next_map_valid),
      .i_next_map      (next_map),
      .i_second_ok     (second_ok),
      .o_load_second   (load_second),
      .i_wblk          (pack_wblk),
      .i_map           (pack_map),
      .i_prev_map      (pack_prev_map),
      .i_bnd_live      (bnd_live),
      .i_bnd_blk       (bnd_blk),
      .i_bnd_map       (bnd_map),
      .o_load          (load),
      .o_load_cls      (load_cls),
      .i_burst_valid   (burst_valid),
      .i_burst         (burst),
      .i_burst_info    (burst_info),
      .i_burst_rerr    (burst_rerr),
      .o_done          (tag_done),
      .o_done_cls      (tag_done_cls),
      .o_done_cells    (tag_done_cells),
      .i_fail_valid    (fail_valid),
      .i_fail_cls      (fail_cls),
      .i_fail_blk      (fail_blk),
      .i_fail_end      (fail_end),
      .o_fail_clear    (fail_clear),
      .i_range_valid   (range_valid),
      .i_range_lo      (range_lo),
      .i_range_hi      (range_hi),
      .i_range_end     (range_end),
      .o_range_clear   (range_clear),
      .o_cell_valid    (cell_valid),
      .o_cell          (unpack_cell),
      .i_cell_ready    (cell_ready),
      .o_seg_free      (seg_consumed),
      .o_seg_free_idx  (seg_consumed_idx),
      .o_skip_valid    (skip_valid),
      .o_skip_cls      (skip_cls),
      .o_skip_lanes    (skip_lanes),
      .o_hbm_err       (hbm_err),
      .o_lost          (lost),
      .o_open          (open),
      .o_busy          (unpack_busy)
  );

  // WRITER 1
  gtm_spill_w1 u_w1 (
      .i_clk        (gclk),
      .i_rst_n      (i_rst_n),
      .i_drain_valid(drain_valid),
      .i_drain_beat (drain_beat),
      .o_drain_ready(drain_ready),
      .i_cell_valid (cell_valid),
      .i_cell       (unpack_cell),
      .o_cell_ready (cell_ready),
      .i_own_epoch  (own_epoch),
      .o_pb_valid   (o_pb_valid),
      .i_pb_ready   (i_pb_ready),
      .o_pb_beat    (o_pb_beat),
      .o_written    (cell_written)
  );

  // CHARGE RETURN AND EVENTS
  logic ret_busy;

  gtm_spill_ret u_ret (
      .i_clk           (i_clk),
      .i_gclk          (gclk),
      .i_rst_n         (i_rst_n),
      .i_seg_drop      (seg_drop),
      .o_seg_drop_ready(seg_drop_ready),
      .i_skip_valid    (skip_valid),
      .i_skip_cls      (skip_cls),
      .i_skip_lanes    (skip_lanes),
      .i_pb_append     (i_pb_append),
      .i_hbm_err       (hbm_err),
      .i_lost          (lost),
      .i_wr_err        (wr_err),
      .i_rd_err        (rd_err),
      .o_ret           (o_ret),
      .o_evt           (o_evt),
      .o_busy          (ret_busy)
  );

  assign busy = stage_busy || pack_busy || seg_busy || wr_busy || rd_busy || trk_busy
                || unpack_busy || ret_busy || (|inflight) || (~&caught_up);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_gated_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !clk_en |-> !o_pb_valid && !o_hbm_awvalid && !o_hbm_wvalid && !o_hbm_arvalid)
  else $error("gtm_spill: interface active with the clock gated");

  a_write_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hbm_awvalid |-> o_hbm_awaddr[7:0] == '0);

  a_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hbm_bvalid |-> i_hbm_bid == '0);

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_epoch_checks
    a_wr1_epoch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pb_valid && o_pb_beat.sof && o_pb_beat.cls == CLASS_W'(c) |-> o_pb_beat.epoch == i_pb_epoch[c])
    else $error("gtm_spill: writer-1 frame of class %0d outside the epoch of its class list", c);
  end
`endif

endmodule
