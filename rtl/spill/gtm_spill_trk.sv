// Spill read tracker: tags, landing buffer and per-class release order.
module gtm_spill_trk
  import gtm_pkg::*;
  import gtm_spill_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // TAG ISSUE
  output logic                                o_tag_valid,
  output logic [HBM_ID_W-1:0]                 o_tag,
  input  logic                                i_issue,
  input  gtm_spill_tag_t                      i_issue_info,

  // AXI4 READ DATA
  input  logic                                i_rvalid,
  output logic                                o_rready,
  input  logic [HBM_ID_W-1:0]                 i_rid,
  input  logic [DATA_W-1:0]                   i_rdata,
  input  logic [1:0]                          i_rresp,
  input  logic                                i_rlast,

  // RELEASE TO THE UNPACKER
  output logic [NUM_CLASSES-1:0]              o_head_ready,
  output logic [NUM_CLASSES-1:0]              o_head_bad,       // response error or bad header
  output logic [NUM_CLASSES-1:0][BLK_W-1:0]   o_head_blk,
  output logic [NUM_CLASSES-1:0]              o_has_next,
  output logic [NUM_CLASSES-1:0]              o_next_wait,      // next burst still landing
  output logic [NUM_CLASSES-1:0]              o_next_map_valid, // next block's header is good
  output logic [NUM_CLASSES-1:0][MAP_W-1:0]   o_next_map,
  output logic [NUM_CLASSES-1:0]              o_second_ok,      // next burst landed and good
  input  logic                                i_load,
  input  logic [CLASS_W-1:0]                  i_load_cls,
  input  logic                                i_load_second,    // load the burst after the head
  output logic                                o_burst_valid,
  output logic [ROWS*DATA_W-1:0]              o_burst,
  output gtm_spill_tag_t                      o_burst_info,
  output logic                                o_burst_rerr,
  input  logic                                i_done,
  input  logic [CLASS_W-1:0]                  i_done_cls,

  output logic                                o_rd_err,
  output logic                                o_busy
);

  localparam int TAGS = HBM_TAGS;
  localparam int TAG_CNT_W = HBM_ID_W + 1;

  // FREE TAGS
  // Tags never used come from a counter, so reset needs no walk.
  logic [TAG_CNT_W-1:0]  fresh_r;
  logic                  recycled_valid;
  logic [HBM_ID_W-1:0]   recycled_tag;
  logic                  recycled_pop;
  logic                  recycle_push;
  logic [HBM_ID_W-1:0]   recycle_tag;
  logic                  recycle_ready;
  // Fill level of a FIFO sized so that it is never needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TAG_CNT_W-1:0]  recycled_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gtm_fifo #(
    .WIDTH      (HBM_ID_W),
    .DEPTH      (TAGS),
    .NEVER_FULL (1'b1)
  ) u_free_tags (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_push_valid (recycle_push),
    .o_push_ready (recycle_ready),
    .i_push_data  (recycle_tag),
    .o_pop_valid  (recycled_valid),
    .i_pop_ready  (recycled_pop),
    .o_pop_data   (recycled_tag),
    .o_count      (recycled_count)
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

  // TAG TABLE
  gtm_spill_tag_t                 info_r[TAGS];
  logic [TAGS-1:0]                complete_r;
  logic [TAGS-1:0]                rerr_r;
  logic [TAGS-1:0][1:0]           beat_r;
  logic [TAGS-1:0][HBM_ID_W-1:0]  next_r;
  logic [TAGS-1:0]                hdr_ok_r;
  logic [TAGS-1:0][MAP_W-1:0]     map_r;

  // Per-class lists in issue order
  logic [NUM_CLASSES-1:0][HBM_ID_W-1:0]  head_r;
  logic [NUM_CLASSES-1:0][HBM_ID_W-1:0]  tail_r;
  logic [NUM_CLASSES-1:0][TAG_CNT_W-1:0] count_r;

  logic r_beat;
  assign o_rready = 1'b1;
  assign r_beat   = i_rvalid && o_rready;

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      info_r[o_tag] <= i_issue_info;
    end
    if (i_issue && count_r[i_issue_info.cls] != '0) begin
      next_r[tail_r[i_issue_info.cls]] <= o_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_r <= '0;
      rerr_r     <= '0;
      beat_r     <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      count_r    <= '0;
    end else begin
      if (i_issue) begin
        complete_r[o_tag] <= 1'b0;
        rerr_r[o_tag]     <= 1'b0;
        beat_r[o_tag]     <= '0;
        tail_r[i_issue_info.cls] <= o_tag;
        if (count_r[i_issue_info.cls] == '0) begin
          head_r[i_issue_info.cls] <= o_tag;
        end
      end
      if (r_beat) begin
        beat_r[i_rid] <= beat_r[i_rid] + 2'd1;
        if (i_rresp == 2'b10 || i_rresp == 2'b11) begin
          rerr_r[i_rid] <= 1'b1;
        end
        if (i_rlast) begin
          complete_r[i_rid] <= 1'b1;
        end
      end
      if (i_done) begin
        if (count_r[i_done_cls] == TAG_CNT_W'(1)) begin
          head_r[i_done_cls] <= o_tag;  // only matters when a tag is issued now
        end else begin
          head_r[i_done_cls] <= next_r[head_r[i_done_cls]];
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count_r[c] <= count_r[c]
                      + TAG_CNT_W'(i_issue && i_issue_info.cls == CLASS_W'(c))
                      - TAG_CNT_W'(i_done && i_done_cls == CLASS_W'(c));
      end
    end
  end

  // Block header checked as its first beat lands
  logic [63:0]     land_hdr;
  logic [CLASS_W-1:0] land_cls;
  logic [7:0]         land_seq;
  logic            land_ok;

  assign land_hdr  = i_rdata[63:0];
  assign land_cls  = info_r[i_rid].cls;
  assign land_seq  = info_r[i_rid].blk[7:0];
  assign land_ok   = (blk_check(land_hdr[46:0]) == land_hdr[63:47])
                     && (land_hdr[2:0] == land_cls)
                     && (land_hdr[10:3] == land_seq)
                     && (i_rresp == 2'b00 || i_rresp == 2'b01);

  always_ff @(posedge i_clk) begin
    if (r_beat && beat_r[i_rid] == 2'd0) begin
      hdr_ok_r[i_rid] <= land_ok;
      map_r[i_rid]    <= land_hdr[46:16];
    end
  end

  logic [NUM_CLASSES-1:0][HBM_ID_W-1:0] second;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      second[c]           = next_r[head_r[c]];
      o_head_ready[c]     = (count_r[c] != '0) && complete_r[head_r[c]];
      o_head_bad[c]       = !hdr_ok_r[head_r[c]] || rerr_r[head_r[c]];
      o_head_blk[c]       = info_r[head_r[c]].blk;
      o_has_next[c]       = (count_r[c] > TAG_CNT_W'(1));
      o_next_wait[c]      = o_has_next[c] && !complete_r[second[c]];
      o_next_map_valid[c] = o_has_next[c] && complete_r[second[c]] && hdr_ok_r[second[c]]
                            && !rerr_r[second[c]]
                            && (info_r[second[c]].blk == info_r[head_r[c]].blk + 1'b1);
      o_next_map[c]       = map_r[second[c]];
      o_second_ok[c]      = o_has_next[c] && complete_r[second[c]] && hdr_ok_r[second[c]]
                            && !rerr_r[second[c]];
    end
  end

  assign recycle_push = i_done;
  assign recycle_tag  = head_r[i_done_cls];

  // LANDING BUFFER
  // Incoming beats win a bank; a load reads each bank in a cycle it is free.
  logic [ROWS-1:0]                bank_we;
  logic [ROWS-1:0]                bank_re;
  logic [ROWS-1:0]                bank_en;
  logic [ROWS-1:0][DATA_W-1:0]    bank_rdata;
  logic                           loading_r;
  logic [HBM_ID_W-1:0]            load_tag_r;
  logic [ROWS-1:0]                load_left_r;
  logic [ROWS-1:0]                load_got_r;
  logic [ROWS-1:0]                bank_re_r;
  logic [ROWS*DATA_W-1:0]         burst_r;

  always_comb begin
    for (int b = 0; b < ROWS; b++) begin
      bank_we[b] = r_beat && (beat_r[i_rid] == 2'(b));
      bank_re[b] = loading_r && load_left_r[b] && !bank_we[b];
      bank_en[b] = bank_we[b] || bank_re[b];
    end
  end

  for (genvar b = 0; b < ROWS; b++) begin : g_bank
    gtm_ram_sp #(
      .DEPTH (TAGS),
      .WIDTH (DATA_W)
    ) u_bank (
      .i_clk   (i_clk),
      .i_en    (bank_en[b]),
      .i_we    (bank_we[b]),
      .i_addr  (bank_we[b] ? i_rid : load_tag_r),
      .i_wdata (i_rdata),
      .o_rdata (bank_rdata[b])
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

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      load_tag_r <= i_load_second ? second[i_load_cls] : head_r[i_load_cls];
    end
    for (int b = 0; b < ROWS; b++) begin
      if (bank_re_r[b]) begin
        burst_r[b*DATA_W+:DATA_W] <= bank_rdata[b];
      end
    end
  end

  assign o_burst      = burst_r;
  assign o_burst_info = info_r[load_tag_r];
  assign o_burst_rerr = rerr_r[load_tag_r];
  assign o_rd_err     = r_beat && i_rlast && (rerr_r[i_rid] || i_rresp == 2'b10 || i_rresp == 2'b11);
  assign o_busy       = (|count_r) || loading_r || o_burst_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rid_live: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_beat |-> !complete_r[i_rid])
  else $error("gtm_spill_trk: read data for a tag that is not outstanding");
  a_rlast_beat: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_beat |-> (i_rlast == (beat_r[i_rid] == 2'd3)))
  else $error("gtm_spill_trk: burst is not four beats");
  a_load_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> (i_load_second ? o_second_ok[i_load_cls] : o_head_ready[i_load_cls]) && !loading_r);
  a_done_live: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done |-> count_r[i_done_cls] != '0);
  a_recycle_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    recycle_push |-> recycle_ready);
`endif

endmodule
