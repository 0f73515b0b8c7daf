// Spill read tracker that lands read bursts and releases them in order per class.
module gtm_spill_trk
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // TAG ISSUE
    output logic                          o_tag_valid,
    output logic           [HBM_ID_W-1:0] o_tag,
    input  logic                          i_issue,
    input  gtm_spill_tag_t                i_issue_info,

    // AXI4 READ DATA
    input  logic                i_rvalid,
    output logic                o_rready,
    input  logic [HBM_ID_W-1:0] i_rid,
    input  logic [  DATA_W-1:0] i_rdata,
    input  logic [         1:0] i_rresp,
    input  logic                i_rlast,

    // RELEASE TO THE UNPACKER
    output logic [NUM_CLASSES-1:0] o_head_ready,
    output logic [NUM_CLASSES-1:0] o_head_bad,  // response error, bad header or failed write
    output logic [NUM_CLASSES-1:0][BLK_W-1:0] o_head_blk,
    output logic [NUM_CLASSES-1:0] o_has_next,
    output logic [NUM_CLASSES-1:0] o_next_wait,  // next burst still landing
    output logic [NUM_CLASSES-1:0] o_next_map_valid,  // next block's header is good and trusted
    output logic [NUM_CLASSES-1:0][MAP_W-1:0] o_next_map,
    output logic [NUM_CLASSES-1:0] o_second_ok,  // next burst landed and good
    input logic i_load,
    input logic [CLASS_W-1:0] i_load_cls,
    input logic i_load_second,  // load the burst after the head
    output logic o_burst_valid,
    output logic [ROWS*DATA_W-1:0] o_burst,
    output gtm_spill_tag_t o_burst_info,
    output logic o_burst_rerr,
    input logic i_done,
    input logic [CLASS_W-1:0] i_done_cls,

    // FAILED WRITES
    input logic [FAIL_ENTRIES-1:0] i_fail_valid,
    input logic [FAIL_ENTRIES-1:0][CLASS_W-1:0] i_fail_cls,
    input logic [FAIL_ENTRIES-1:0][BLK_W-1:0] i_fail_blk,
    input logic [NUM_CLASSES-1:0] i_range_valid,
    input logic [NUM_CLASSES-1:0][BLK_W-1:0] i_range_lo,
    input logic [NUM_CLASSES-1:0][BLK_W-1:0] i_range_hi,

    output logic o_rd_err,
    output logic o_busy
);

  localparam int TAGS = HBM_TAGS;
  localparam int TAG_CNT_W = HBM_ID_W + 1;

  // FREE TAGS
  // Tags never used come from a counter, so reset needs no walk.
  logic [TAG_CNT_W-1:0] fresh_r;
  logic                 recycled_valid;
  logic [ HBM_ID_W-1:0] recycled_tag;
  logic                 recycled_pop;
  logic                 recycle_push;
  logic [ HBM_ID_W-1:0] recycle_tag;
  logic                 recycle_ready;
  // Unused fill level, the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TAG_CNT_W-1:0] recycled_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gtm_fifo #(
      .WIDTH     (HBM_ID_W),
      .DEPTH     (TAGS),
      .NEVER_FULL(1'b1)
  ) u_free_tags (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(recycle_push),
      .o_push_ready(recycle_ready),
      .i_push_data (recycle_tag),
      .o_pop_valid (recycled_valid),
      .i_pop_ready (recycled_pop),
      .o_pop_data  (recycled_tag),
      .o_count     (recycled_count)
  );

  assign o_tag_valid  = (fresh_r != TAG_CNT_W'(TAGS)) || recycled_valid;
  assign o_tag        = (fresh_r != TAG_CNT_W'(TAGS)) ? HBM_ID_W'(fresh_r) : recycled_tag;
  assign recycled_pop = i_issue && (fresh_r == TAG_CNT_W'(TAGS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else if (i_issue && fresh_r != TAG_CNT_W'(TAGS)) begin
      fresh_r <= fresh_r + 1'b1;
    end
  end

  // READ DATA STAGE
  // Beats are registered before the tag table is looked up, so the header
  // check and the table updates start from flops.
  logic                land_r;
  logic [HBM_ID_W-1:0] land_tag_r;
  logic [  DATA_W-1:0] land_data_r;
  logic                land_err_r;  // SLVERR or DECERR
  logic                land_last_r;

  assign o_rready = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_r <= 1'b0;
    end else begin
      land_r <= i_rvalid && o_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid && o_rready) begin
      land_tag_r  <= i_rid;
      land_data_r <= i_rdata;
      land_err_r  <= (i_rresp == 2'b10) || (i_rresp == 2'b11);
      land_last_r <= i_rlast;
    end
  end

  // TAG TABLE
  // Each table has one read port, so the per-class heads below carry copies
  // of what the unpacker looks at.
  gtm_spill_tag_t                                      info_r     [TAGS];
  logic               [       TAGS-1:0]                complete_r;
  logic               [       TAGS-1:0]                rerr_r;
  logic               [       TAGS-1:0][          1:0] beat_r;
  logic               [       TAGS-1:0][ HBM_ID_W-1:0] next_r;
  logic               [       TAGS-1:0]                hdr_ok_r;
  logic               [       TAGS-1:0][    MAP_W-1:0] map_r;

  // Per-class lists in issue order
  logic               [NUM_CLASSES-1:0][ HBM_ID_W-1:0] head_r;
  logic               [NUM_CLASSES-1:0][ HBM_ID_W-1:0] second_r;
  logic               [NUM_CLASSES-1:0][ HBM_ID_W-1:0] third_r;
  logic               [NUM_CLASSES-1:0][ HBM_ID_W-1:0] tail_r;
  logic               [NUM_CLASSES-1:0][TAG_CNT_W-1:0] count_r;

  // Block header checked as its first beat lands
  gtm_spill_blk_hdr_t                                  land_hdr;
  logic               [    CLASS_W-1:0]                land_cls;
  logic               [            7:0]                land_seq;
  logic                                                land_first;
  logic                                                land_ok;

  assign land_hdr   = land_data_r[63:0];
  assign land_cls   = info_r[land_tag_r].cls;
  assign land_seq   = info_r[land_tag_r].blk[7:0];
  assign land_first = (beat_r[land_tag_r] == 2'd0);
  assign land_ok    = blk_hdr_ok(land_hdr, land_cls, land_seq) && !land_err_r;

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      info_r[o_tag] <= i_issue_info;
    end
    if (i_issue && count_r[i_issue_info.cls] != '0) begin
      next_r[tail_r[i_issue_info.cls]] <= o_tag;
    end
    if (land_r && land_first) begin
      hdr_ok_r[land_tag_r] <= land_ok;
      map_r[land_tag_r]    <= land_hdr.prev_map;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_r <= '0;
      rerr_r     <= '0;
      beat_r     <= '0;
    end else begin
      if (i_issue) begin
        complete_r[o_tag] <= 1'b0;
        rerr_r[o_tag]     <= 1'b0;
        beat_r[o_tag]     <= '0;
      end
      if (land_r) begin
        beat_r[land_tag_r] <= beat_r[land_tag_r] + 2'd1;
        if (land_err_r) begin
          rerr_r[land_tag_r] <= 1'b1;
        end
        if (land_last_r) begin
          complete_r[land_tag_r] <= 1'b1;
        end
      end
    end
  end

  // PER-CLASS HEAD AND SECOND
  // The two oldest bursts of each class are kept in registers. When the head
  // is done the second moves up and the third is read from the tag table, the
  // only table read that depends on a class.
  typedef struct packed {
    gtm_spill_tag_t   info;
    logic             complete;
    logic             rerr;
    logic             hdr_ok;
    logic [MAP_W-1:0] map;
  } slot_t;

  slot_t [NUM_CLASSES-1:0]                head_slot_r;
  slot_t [NUM_CLASSES-1:0]                second_slot_r;
  slot_t [NUM_CLASSES-1:0]                head_slot;
  slot_t [NUM_CLASSES-1:0]                second_slot;
  slot_t                                  third_slot;
  slot_t                                  issue_slot;
  logic  [   HBM_ID_W-1:0]                done_third;
  logic  [   HBM_ID_W-1:0]                done_fourth;
  logic  [NUM_CLASSES-1:0]                issue_c;
  logic  [NUM_CLASSES-1:0]                done_c;
  logic  [NUM_CLASSES-1:0][TAG_CNT_W-1:0] kept;  // bursts left ahead of an issued one

  function automatic slot_t landed(input slot_t s, input logic [HBM_ID_W-1:0] tag);
    slot_t t;
    t = s;
    if (land_r && land_tag_r == tag) begin
      t.complete = s.complete || land_last_r;
      t.rerr     = s.rerr || land_err_r;
      if (land_first) begin
        t.hdr_ok = land_ok;
        t.map    = land_hdr.prev_map;
      end
    end
    return t;
  endfunction

  assign done_third  = third_r[i_done_cls];
  assign done_fourth = next_r[done_third];

  // FAILED WRITES OF THE HEAD AND SECOND
  // A block in the failed-write list or its class's range may hold a stale
  // copy whose header passes, so its header is not trusted. The flags follow
  // the list one cycle late. That is safe because a block recorded after its
  // read was issued had a good write before that read, and every write of a
  // block carries the same previous map.
  function automatic logic failed_write(input logic [CLASS_W-1:0] cls, input logic [BLK_W-1:0] blk);
    logic [BLK_W-1:0] from_lo;
    logic [BLK_W-1:0] to_hi;
    logic             hit;
    from_lo = blk - i_range_lo[cls];
    to_hi   = i_range_hi[cls] - blk;
    hit     = i_range_valid[cls] && !from_lo[BLK_W-1] && !to_hi[BLK_W-1];
    for (int e = 0; e < FAIL_ENTRIES; e++) begin
      hit = hit || (i_fail_valid[e] && (i_fail_cls[e] == cls) && (i_fail_blk[e] == blk));
    end
    return hit;
  endfunction

  logic [NUM_CLASSES-1:0] head_failed_r;
  logic [NUM_CLASSES-1:0] second_failed_r;
  logic [NUM_CLASSES-1:0] head_failed;
  logic [NUM_CLASSES-1:0] second_failed;
  logic                   third_failed;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      head_failed[c]   = failed_write(CLASS_W'(c), head_slot_r[c].info.blk);
      second_failed[c] = failed_write(CLASS_W'(c), second_slot_r[c].info.blk);
    end
    third_failed = failed_write(i_done_cls, info_r[done_third].blk);
  end

  // A burst just issued has not landed, so its flag is set until the lookup
  // of the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_failed_r   <= '0;
      second_failed_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (done_c[c]) begin
          head_failed_r[c]   <= second_failed[c];
          second_failed_r[c] <= third_failed;
        end else begin
          head_failed_r[c]   <= head_failed[c];
          second_failed_r[c] <= second_failed[c];
        end
        if (issue_c[c]) begin
          if (kept[c] == TAG_CNT_W'(0)) begin
            head_failed_r[c] <= 1'b1;
          end else if (kept[c] == TAG_CNT_W'(1)) begin
            second_failed_r[c] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      issue_c[c]     = i_issue && (i_issue_info.cls == CLASS_W'(c));
      done_c[c]      = i_done && (i_done_cls == CLASS_W'(c));
      kept[c]        = count_r[c] - TAG_CNT_W'(done_c[c]);
      head_slot[c]   = landed(head_slot_r[c], head_r[c]);
      second_slot[c] = landed(second_slot_r[c], second_r[c]);
    end
    third_slot = landed(
      '{
          info: info_r[done_third],
          complete: complete_r[done_third],
          rerr: rerr_r[done_third],
          hdr_ok: hdr_ok_r[done_third],
          map: map_r[done_third]
      },
      done_third
    );
    issue_slot = '0;
    issue_slot.info = i_issue_info;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r        <= '0;
      second_r      <= '0;
      third_r       <= '0;
      tail_r        <= '0;
      count_r       <= '0;
      head_slot_r   <= '0;
      second_slot_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        // Landing and the move up when the head is done
        if (done_c[c]) begin
          head_r[c]        <= second_r[c];
          second_r[c]      <= third_r[c];
          third_r[c]       <= done_fourth;
          head_slot_r[c]   <= second_slot[c];
          second_slot_r[c] <= third_slot;
        end else begin
          head_slot_r[c]   <= head_slot[c];
          second_slot_r[c] <= second_slot[c];
        end

        // New burst at the end of the list
        if (issue_c[c]) begin
          tail_r[c] <= o_tag;
          if (kept[c] == TAG_CNT_W'(0)) begin
            head_r[c]      <= o_tag;
            head_slot_r[c] <= issue_slot;
          end else if (kept[c] == TAG_CNT_W'(1)) begin
            second_r[c]      <= o_tag;
            second_slot_r[c] <= issue_slot;
          end else if (kept[c] == TAG_CNT_W'(2)) begin
            third_r[c] <= o_tag;
          end
        end

        count_r[c] <= count_r[c] + TAG_CNT_W'(issue_c[c]) - TAG_CNT_W'(done_c[c]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_head_ready[c] = (count_r[c] != '0) && head_slot_r[c].complete;
      o_head_bad[c] = !head_slot_r[c].hdr_ok || head_slot_r[c].rerr || head_failed_r[c];
      o_head_blk[c] = head_slot_r[c].info.blk;
      o_has_next[c] = (count_r[c] > TAG_CNT_W'(1));
      o_next_wait[c] = o_has_next[c] && !second_slot_r[c].complete;
      o_second_ok[c]      = o_has_next[c] && second_slot_r[c].complete
                            && second_slot_r[c].hdr_ok && !second_slot_r[c].rerr
                            && !second_failed_r[c];
      o_next_map_valid[c] = o_second_ok[c]
                            && (second_slot_r[c].info.blk == head_slot_r[c].info.blk + 1'b1);
      o_next_map[c] = second_slot_r[c].map;
    end
  end

  assign recycle_push = i_done;
  assign recycle_tag  = head_r[i_done_cls];

  // LANDING BUFFER
  // Incoming beats win a bank. A load reads each bank in a cycle it is free.
  logic           [       ROWS-1:0]             bank_we;
  logic           [       ROWS-1:0]             bank_re;
  logic           [       ROWS-1:0]             bank_en;
  logic           [       ROWS-1:0][DATA_W-1:0] bank_rdata;
  logic                                         loading_r;
  logic           [   HBM_ID_W-1:0]             load_tag_r;
  gtm_spill_tag_t                               load_info_r;
  logic                                         load_rerr_r;
  logic           [       ROWS-1:0]             load_left_r;
  logic           [       ROWS-1:0]             load_got_r;
  logic           [       ROWS-1:0]             bank_re_r;
  logic           [ROWS*DATA_W-1:0]             burst_r;

  always_comb begin
    for (int b = 0; b < ROWS; b++) begin
      bank_we[b] = land_r && (beat_r[land_tag_r] == 2'(b));
      bank_re[b] = loading_r && load_left_r[b] && !bank_we[b];
      bank_en[b] = bank_we[b] || bank_re[b];
    end
  end

  for (genvar b = 0; b < ROWS; b++) begin : g_bank
    gtm_ram_sp #(
        .DEPTH(TAGS),
        .WIDTH(DATA_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_we[b] ? land_tag_r : load_tag_r),
        .i_wdata(land_data_r),
        .o_rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r     <= 1'b0;
      load_left_r   <= '0;
      load_got_r    <= '0;
      bank_re_r     <= '0;
      o_burst_valid <= 1'b0;
    end else begin
      bank_re_r     <= bank_re;
      o_burst_valid <= 1'b0;
      if (i_load) begin
        loading_r   <= 1'b1;
        load_left_r <= '1;
        load_got_r  <= '0;
      end else if (loading_r) begin
        load_left_r <= load_left_r & ~bank_re;
        load_got_r  <= load_got_r | bank_re_r;
        if ((load_got_r | bank_re_r) == '1) begin
          loading_r     <= 1'b0;
          o_burst_valid <= 1'b1;
        end
      end
    end
  end

  // A loaded burst has landed whole, so its copy cannot change any more
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      load_tag_r  <= i_load_second ? second_r[i_load_cls] : head_r[i_load_cls];
      load_info_r <= i_load_second ? second_slot_r[i_load_cls].info : head_slot_r[i_load_cls].info;
      load_rerr_r <= i_load_second ? second_slot_r[i_load_cls].rerr : head_slot_r[i_load_cls].rerr;
    end
    for (int b = 0; b < ROWS; b++) begin
      if (bank_re_r[b]) begin
        burst_r[b*DATA_W+:DATA_W] <= bank_rdata[b];
      end
    end
  end

  assign o_burst      = burst_r;
  assign o_burst_info = load_info_r;
  assign o_burst_rerr = load_rerr_r;
  assign o_rd_err     = land_r && land_last_r && (rerr_r[land_tag_r] || land_err_r);
  assign o_busy       = (|count_r) || land_r || loading_r || o_burst_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rid_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_r |-> !complete_r[land_tag_r])
  else $error("gtm_spill_trk: read data for a tag that is not outstanding");

  a_rlast_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    land_r |-> (land_last_r == (beat_r[land_tag_r] == 2'd3)))
  else $error("gtm_spill_trk: burst is not four beats");

  a_issue_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_tag_valid);

  a_load_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> (i_load_second ? o_second_ok[i_load_cls] : o_head_ready[i_load_cls]) && !loading_r);

  a_done_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> count_r[i_done_cls] != '0);

  a_recycle_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recycle_push |-> recycle_ready);

  // The copies follow the table
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_copy_checks
    a_second_link :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[c] > TAG_CNT_W'(1) |-> second_r[c] == next_r[head_r[c]]);

    a_third_link :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[c] > TAG_CNT_W'(2) |-> third_r[c] == next_r[second_r[c]]);

    a_head_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[c] != '0 |-> head_slot_r[c].complete == complete_r[head_r[c]]
                           && head_slot_r[c].rerr == rerr_r[head_r[c]]
                           && head_slot_r[c].info == info_r[head_r[c]]
                           && (!head_slot_r[c].complete
                               || head_slot_r[c].hdr_ok == hdr_ok_r[head_r[c]]));

    a_second_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[c] > TAG_CNT_W'(1) |-> second_slot_r[c].complete == complete_r[second_r[c]]
                                     && second_slot_r[c].rerr == rerr_r[second_r[c]]
                                     && second_slot_r[c].info == info_r[second_r[c]]
                                     && (!second_slot_r[c].complete
                                         || (second_slot_r[c].hdr_ok == hdr_ok_r[second_r[c]]
                                             && second_slot_r[c].map == map_r[second_r[c]])));
  end
`endif

endmodule
