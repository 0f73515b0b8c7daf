// Receive parser of one port, with classification and MAC control termination.
module gtm_pfc_rx
  import gtm_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [NUM_CLASSES-1:0][CLASS_W-1:0] i_pcp_map,
    input logic [    CLASS_W-1:0]              i_default_class,

    // MAC CLIENT
    input  logic              i_tvalid,
    output logic              o_tready,
    input  logic [DATA_W-1:0] i_tdata,
    input  logic [KEEP_W-1:0] i_tkeep,
    input  logic              i_tlast,
    input  logic              i_tuser,

    // DATA FRAMES TOWARD ADMISSION
    output logic      o_valid,
    output gtm_beat_t o_beat,

    // ACCEPTED PFC FRAME
    output logic                                     o_pfc_valid,
    output logic [NUM_CLASSES-1:0]                   o_pfc_enable,
    output logic [NUM_CLASSES-1:0]                   o_pfc_nonzero,
    output logic [NUM_CLASSES-1:0][PAUSE_TIME_W-1:0] o_pfc_time,

    // FRAME EVENTS
    output gtm_frame_evt_t o_rx_frame,
    output gtm_frame_evt_t o_rx_err,
    output gtm_frame_evt_t o_runt,
    output gtm_frame_evt_t o_giant,
    output gtm_frame_evt_t o_mac_ctrl
);

  localparam int BEAT_CNT_W = 8;
  localparam int LAST_BEAT = MAX_FRAME_CELLS - 1;
  localparam logic [NBYTES_W-1:0] RUNT_LAST_NBYTES = NBYTES_W'(MIN_FRAME_BYTES - 1);
  localparam logic [NBYTES_W-1:0] MAX_LAST_NBYTES = NBYTES_W'(MAX_FRAME_BYTES - 1 - LAST_BEAT * BEAT_BYTES);

  typedef enum logic [1:0] {
    KIND_DATA = 2'd0,  // forwarded
    KIND_CTRL = 2'd1,  // consumed MAC control frame
    KIND_PFC  = 2'd2,  // consumed, acts at tlast
    KIND_DROP = 2'd3   // rest of a giant
  } kind_e;

  // INPUT REGISTER
  logic                                               in_valid_r;
  logic           [     DATA_W-1:0]                   in_data_r;
  logic           [     KEEP_W-1:0]                   in_keep_r;
  logic                                               in_last_r;
  logic                                               in_user_r;

  // FRAME STATE
  logic                                               in_frame_r;
  logic                                               in_frame_nxt;
  kind_e                                              kind_r;
  kind_e                                              kind_nxt;
  kind_e                                              kind;
  logic           [    CLASS_W-1:0]                   class_r;
  logic           [    CLASS_W-1:0]                   class_nxt;
  logic           [    CLASS_W-1:0]                   beat_class;
  logic           [ BEAT_CNT_W-1:0]                   beat_cnt_r;
  logic           [ BEAT_CNT_W-1:0]                   beat_cnt_nxt;
  logic           [NUM_CLASSES-1:0]                   pfc_enable_r;
  logic           [NUM_CLASSES-1:0][PAUSE_TIME_W-1:0] pfc_time_r;

  // HEADER FIELDS
  logic                                               first;
  logic           [           47:0]                   dst_mac;
  logic           [           15:0]                   ether_type;
  logic           [           15:0]                   opcode;
  logic           [            2:0]                   pcp;
  logic           [NUM_CLASSES-1:0]                   hdr_enable;
  logic           [NUM_CLASSES-1:0][PAUSE_TIME_W-1:0] hdr_time;
  logic                                               is_ctrl;
  logic                                               is_pfc;
  logic           [   NBYTES_W-1:0]                   nbytes;
  logic           [      LEN_W-1:0]                   length;
  logic                                               runt;
  logic                                               giant_cut;
  logic                                               giant_long;

  // OUTPUT
  logic                                               out_valid_nxt;
  gtm_beat_t                                          out_beat_nxt;
  logic                                               out_valid_r;
  gtm_beat_t                                          out_beat_r;
  logic                                               pfc_valid_nxt;
  logic                                               pfc_valid_r;
  logic           [NUM_CLASSES-1:0]                   pfc_enable_out_r;
  logic           [NUM_CLASSES-1:0]                   pfc_nonzero_r;
  logic           [NUM_CLASSES-1:0][PAUSE_TIME_W-1:0] pfc_time_out_r;
  gtm_frame_evt_t                                     rx_frame_nxt;
  gtm_frame_evt_t                                     rx_err_nxt;
  gtm_frame_evt_t                                     runt_nxt;
  gtm_frame_evt_t                                     giant_nxt;
  gtm_frame_evt_t                                     mac_ctrl_nxt;
  gtm_frame_evt_t                                     rx_frame_r;
  gtm_frame_evt_t                                     rx_err_r;
  gtm_frame_evt_t                                     runt_r;
  gtm_frame_evt_t                                     giant_r;
  gtm_frame_evt_t                                     mac_ctrl_r;

  // PORT SAMPLING
  // Ready follows the reset input directly, so a beat in the first cycle
  // after reset is taken. Every beat is taken while out of reset.
  assign o_tready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_tvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tvalid) begin
      in_data_r <= i_tdata;
      in_keep_r <= i_tkeep;
      in_last_r <= i_tlast;
      in_user_r <= i_tuser;
    end
  end

  // HEADER DECODE
  function automatic logic [7:0] data_byte(input logic [DATA_W-1:0] data, input int index);
    return data[8*index+:8];
  endfunction

  always_comb begin
    first = !in_frame_r;
    dst_mac = {
      data_byte(in_data_r, 0),
      data_byte(in_data_r, 1),
      data_byte(in_data_r, 2),
      data_byte(in_data_r, 3),
      data_byte(in_data_r, 4),
      data_byte(in_data_r, 5)
    };
    ether_type = {data_byte(in_data_r, 12), data_byte(in_data_r, 13)};
    opcode = {data_byte(in_data_r, 14), data_byte(in_data_r, 15)};
    pcp = data_byte(in_data_r, 14) [7:5];
    hdr_enable = data_byte(in_data_r, 17);
    for (int p = 0; p < NUM_CLASSES; p++) begin
      hdr_time[p] = {data_byte(in_data_r, 18 + 2 * p), data_byte(in_data_r, 19 + 2 * p)};
    end
    is_ctrl = (ether_type == ETYPE_MAC_CONTROL);
    is_pfc  = is_ctrl && (dst_mac == PFC_DST_MAC) && (opcode == OPCODE_PFC);
  end

  // Beat bytes from the highest keep bit
  always_comb begin
    nbytes = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (in_keep_r[i]) begin
        nbytes = NBYTES_W'(i);
      end
    end
  end

  // Saturates for a consumed frame of 255 beats or more
  assign length = (beat_cnt_r == '1) ? '1 :
                  {beat_cnt_r[LEN_W-NBYTES_W-1:0], NBYTES_W'(0)} + LEN_W'(nbytes) + LEN_W'(1);

  // FRAME KIND AND CLASS
  always_comb begin
    if (first) begin
      if (is_pfc) begin
        kind = KIND_PFC;
      end else if (is_ctrl) begin
        kind = KIND_CTRL;
      end else begin
        kind = KIND_DATA;
      end
    end else begin
      kind = kind_r;
    end

    if (!first) begin
      beat_class = class_r;
    end else if (ether_type == ETYPE_VLAN) begin
      beat_class = i_pcp_map[pcp];
    end else begin
      beat_class = i_default_class;
    end

    runt       = first && in_last_r && (nbytes < RUNT_LAST_NBYTES);
    giant_cut  = (beat_cnt_r == BEAT_CNT_W'(LAST_BEAT)) && !in_last_r;
    giant_long = (beat_cnt_r == BEAT_CNT_W'(LAST_BEAT)) && in_last_r && (nbytes > MAX_LAST_NBYTES);
  end

  // FRAME STATE UPDATE
  always_comb begin
    in_frame_nxt = in_frame_r;
    kind_nxt     = kind_r;
    class_nxt    = class_r;
    beat_cnt_nxt = beat_cnt_r;
    if (in_valid_r) begin
      in_frame_nxt = !in_last_r;
      class_nxt    = beat_class;
      kind_nxt     = (kind == KIND_DATA && giant_cut) ? KIND_DROP : kind;
      if (in_last_r) begin
        beat_cnt_nxt = '0;
      end else if (beat_cnt_r != '1) begin
        beat_cnt_nxt = beat_cnt_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      kind_r     <= KIND_DATA;
      class_r    <= '0;
      beat_cnt_r <= '0;
    end else begin
      in_frame_r <= in_frame_nxt;
      kind_r     <= kind_nxt;
      class_r    <= class_nxt;
      beat_cnt_r <= beat_cnt_nxt;
    end
  end

  // PFC fields held from the first beat
  always_ff @(posedge i_clk) begin
    if (in_valid_r && first) begin
      pfc_enable_r <= hdr_enable;
      pfc_time_r   <= hdr_time;
    end
  end

  // FORWARDED BEAT AND EVENTS
  always_comb begin
    out_valid_nxt = in_valid_r && (kind == KIND_DATA) && !runt;
    out_beat_nxt.sof = first;
    out_beat_nxt.eof = in_last_r || giant_cut;
    out_beat_nxt.cls = beat_class;
    out_beat_nxt.nbytes = giant_cut ? '1 : nbytes;
    out_beat_nxt.err = (in_last_r && in_user_r) || giant_cut || giant_long;
    out_beat_nxt.epoch = 1'b0;
    out_beat_nxt.data = in_data_r;

    pfc_valid_nxt = in_valid_r && in_last_r && (kind == KIND_PFC) && !in_user_r && !runt;

    rx_frame_nxt = in_valid_r ? gtm_frame_evt_t
'{valid: 1'b0, cls: beat_class, bytes: length}
    : '0;
    rx_err_nxt = rx_frame_nxt;
    runt_nxt = rx_frame_nxt;
    giant_nxt = rx_frame_nxt;
    mac_ctrl_nxt = rx_frame_nxt;
    if (in_valid_r) begin
      runt_nxt.valid = runt;
      mac_ctrl_nxt.valid = in_last_r && !runt && (kind == KIND_CTRL || (kind == KIND_PFC && in_user_r));
      if (kind == KIND_DATA && !runt) begin
        giant_nxt.valid    = giant_cut || giant_long;
        rx_err_nxt.valid   = in_last_r && in_user_r && !giant_long;
        rx_frame_nxt.valid = in_last_r && !in_user_r && !giant_long;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      pfc_valid_r <= 1'b0;
      rx_frame_r  <= '0;
      rx_err_r    <= '0;
      runt_r      <= '0;
      giant_r     <= '0;
      mac_ctrl_r  <= '0;
    end else begin
      out_valid_r <= out_valid_nxt;
      pfc_valid_r <= pfc_valid_nxt;
      rx_frame_r  <= rx_frame_nxt;
      rx_err_r    <= rx_err_nxt;
      runt_r      <= runt_nxt;
      giant_r     <= giant_nxt;
      mac_ctrl_r  <= mac_ctrl_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid_nxt) begin
      out_beat_r <= out_beat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pfc_valid_nxt) begin
      for (int p = 0; p < NUM_CLASSES; p++) begin
        pfc_enable_out_r[p] <= first ? hdr_enable[p] : pfc_enable_r[p];
        pfc_time_out_r[p]   <= first ? hdr_time[p] : pfc_time_r[p];
        pfc_nonzero_r[p]    <= first ? (hdr_time[p] != '0) : (pfc_time_r[p] != '0);
      end
    end
  end

  assign o_valid       = out_valid_r;
  // Event payloads and beat headers read zero while idle, so registers not
  // written since reset never reach the admission counters as unknowns.
  assign o_beat        = out_valid_r ? out_beat_r : gtm_beat_t'{data: out_beat_r.data, default: '0};
  assign o_pfc_valid   = pfc_valid_r;
  assign o_pfc_enable  = pfc_enable_out_r;
  assign o_pfc_nonzero = pfc_nonzero_r;
  assign o_pfc_time    = pfc_time_out_r;
  assign o_rx_frame    = rx_frame_r;
  assign o_rx_err      = rx_err_r;
  assign o_runt        = runt_r;
  assign o_giant       = giant_r;
  assign o_mac_ctrl    = mac_ctrl_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);

  a_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tvalid |-> ((i_tkeep & (i_tkeep + 1'b1)) == '0) && i_tkeep[0]);

  a_keep_full_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !i_tlast |-> &i_tkeep);
  logic out_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_open_r <= 1'b0;
    end else if (o_valid) begin
      out_open_r <= !o_beat.eof;
    end
  end

  a_out_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_beat.sof == !out_open_r));

  a_out_max_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r && (kind == KIND_DATA) |-> beat_cnt_r <= BEAT_CNT_W'(LAST_BEAT));

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {rx_frame_r.valid, rx_err_r.valid, runt_r.valid, giant_r.valid, mac_ctrl_r.valid, pfc_valid_r}
  ));

  a_class_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_nxt && !first |-> out_beat_nxt.cls == class_r);
`endif

endmodule
