// Bank of 64-bit event counters in a register file with a read-modify-write pipeline.
module gtm_regs_cnt
  import gtm_pkg::*;
#(
  parameter int  ENTRIES = NUM_CLASSES,
  parameter int  FIELDS = 1,     // counters per entry, updated by one event
  parameter int  INC_W = LEN_W,  // width of one field's increment
  localparam int ENTRY_W = $clog2(ENTRIES),
  localparam int COUNT_W = 64
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // EVENTS
  input  logic                                 i_evt_valid,
  input  logic [ENTRY_W-1:0]                   i_evt_entry,
  input  logic [FIELDS-1:0][INC_W-1:0]         i_evt_inc,

  // CLEAR
  input  logic [ENTRIES-1:0][FIELDS-1:0]       i_clear,

  // REGISTER READ, data a cycle after the request
  input  logic                                 i_rd_en,
  input  logic [ENTRY_W-1:0]                   i_rd_entry,
  output logic [FIELDS-1:0][COUNT_W-1:0]       o_rd_count
);

  localparam int WORD_W = FIELDS * COUNT_W;

  typedef logic [FIELDS-1:0][COUNT_W-1:0] count_word_t;

  // S1: the RAM word of the event read in S0 is available
  logic                               s1_valid_r;
  logic [ENTRY_W-1:0]                 s1_entry_r;
  logic [FIELDS-1:0][INC_W-1:0]       s1_inc_r;
  logic [FIELDS-1:0]                  s1_stored_ok_r;  // RAM word holds a live count
  logic                               s1_from_s2_r;
  logic                               s1_from_s3_r;
  count_word_t                        s1_stored;
  count_word_t                        s1_base;

  // S2: the new count is written back
  logic                               s2_valid_r;
  logic [ENTRY_W-1:0]                 s2_entry_r;
  count_word_t                        s2_count_r;
  count_word_t                        s2_count_nxt;

  // S3: the word written in the previous cycle, which a read in S0 missed
  count_word_t                        s3_count_r;
  count_word_t                        s3_count_nxt;

  logic [ENTRIES-1:0][FIELDS-1:0]     live_r;
  logic [ENTRIES-1:0][FIELDS-1:0]     live_nxt;
  logic [FIELDS-1:0]                  rd_ok_r;
  count_word_t                        rd_stored;

  // UPDATE COPY
  gtm_rf_1r1w #(
    .DEPTH (ENTRIES),
    .WIDTH (WORD_W)
  ) u_update_rf (
    .i_clk   (i_clk),
    .i_we    (s2_valid_r),
    .i_waddr (s2_entry_r),
    .i_wdata (s2_count_r),
    .i_re    (i_evt_valid),
    .i_raddr (i_evt_entry),
    .o_rdata (s1_stored)
  );

  // READ COPY
  // A second copy written with the same words serves register reads, so
  // a read never competes with an event for the update copy's read port.
  gtm_rf_1r1w #(
    .DEPTH (ENTRIES),
    .WIDTH (WORD_W)
  ) u_read_rf (
    .i_clk   (i_clk),
    .i_we    (s2_valid_r),
    .i_waddr (s2_entry_r),
    .i_wdata (s2_count_r),
    .i_re    (i_rd_en),
    .i_raddr (i_rd_entry),
    .o_rdata (rd_stored)
  );

  // S0 TO S1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      s1_from_s2_r <= 1'b0;
      s1_from_s3_r <= 1'b0;
    end else begin
      s1_valid_r   <= i_evt_valid;
      s1_from_s2_r <= i_evt_valid && s1_valid_r && (s1_entry_r == i_evt_entry);
      s1_from_s3_r <= i_evt_valid && s2_valid_r && (s2_entry_r == i_evt_entry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_evt_valid) begin
      s1_entry_r     <= i_evt_entry;
      s1_inc_r       <= i_evt_inc;
      s1_stored_ok_r <= live_r[i_evt_entry] & ~i_clear[i_evt_entry];
    end
  end

  // S1 ADD
  // The newest copy of the count wins: the word being written (S2), then the
  // word written last cycle (S3), then the RAM. A clear in this cycle zeroes
  // the fields of older events still in the pipeline.
  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      if (s1_from_s2_r) begin
        s1_base[field] = s2_count_r[field];
      end else if (s1_from_s3_r) begin
        s1_base[field] = s3_count_r[field];
      end else if (s1_stored_ok_r[field]) begin
        s1_base[field] = s1_stored[field];
      end else begin
        s1_base[field] = '0;
      end
      s2_count_nxt[field] = i_clear[s1_entry_r][field] ? '0
                            : s1_base[field] + COUNT_W'(s1_inc_r[field]);
      s3_count_nxt[field] = i_clear[s2_entry_r][field] ? '0 : s2_count_r[field];
    end
  end

  // S2 AND S3
  // S3 keeps only the count. Whether an event needs it was decided in S0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_entry_r <= s1_entry_r;
      s2_count_r <= s2_count_nxt;
    end
    if (s2_valid_r) begin
      s3_count_r <= s3_count_nxt;
    end
  end

  // LIVE BITS
  // A counter whose bit is clear reads as zero, whatever its RAM word holds.
  // Reset and clears act on these flops only, so no RAM sweep is needed.
  always_comb begin
    live_nxt = live_r;
    if (s2_valid_r) begin
      live_nxt[s2_entry_r] = '1;
    end
    live_nxt &= ~i_clear;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live_nxt;
    end
  end

  // REGISTER READ
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ok_r <= '0;
    end else if (i_rd_en) begin
      rd_ok_r <= live_r[i_rd_entry];
    end
  end

  always_comb begin
    for (int field = 0; field < FIELDS; field++) begin
      o_rd_count[field] = rd_ok_r[field] ? rd_stored[field] : '0;
    end
  end

`ifndef SYNTHESIS
  // REFERENCE COUNTS
  // model_r counts every event directly. committed is what the RAM and the
  // live bits hold. Once the pipeline is empty the two must agree.
  count_word_t model_r[ENTRIES];
  count_word_t written_r[ENTRIES];
  count_word_t committed[ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        model_r[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int field = 0; field < FIELDS; field++) begin
          model_r[entry][field] <= (i_clear[entry][field] ? '0 : model_r[entry][field])
              + ((i_evt_valid && (i_evt_entry == ENTRY_W'(entry)))
                 ? COUNT_W'(i_evt_inc[field]) : '0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      written_r[s2_entry_r] <= s2_count_r;
    end
  end

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int field = 0; field < FIELDS; field++) begin
        committed[entry][field] = live_r[entry][field] ? written_r[entry][field] : '0;
      end
    end
  end

  // ASSERTIONS
  property p_event_known;
    @(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown(i_evt_valid) && (!i_evt_valid || !$isunknown({i_evt_entry, i_evt_inc}));
  endproperty
  a_event_known: assert property (p_event_known);

  property p_forward_one_source;
    @(posedge i_clk) disable iff (!i_rst_n)
      s1_from_s2_r || s1_from_s3_r |-> s1_valid_r;
  endproperty
  a_forward_one_source: assert property (p_forward_one_source);

  property p_write_follows_event;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid |=> ##1 s2_valid_r;
  endproperty
  a_write_follows_event: assert property (p_write_follows_event);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_check
    property p_count_matches_model;
      @(posedge i_clk) disable iff (!i_rst_n)
        !s1_valid_r && !s2_valid_r |-> committed[entry] == model_r[entry];
    endproperty
    a_count_matches_model: assert property (p_count_matches_model);
  end
`endif

endmodule
