// Shared widths, limits, types and configuration structures of Garlic-TM.
package gtm_pkg;

  // DATAPATH
  localparam int DATA_W = 512;
  localparam int KEEP_W = DATA_W / 8;
  localparam int BEAT_BYTES = KEEP_W;
  localparam int NBYTES_W = 6;  // bytes in a beat minus one
  localparam int NUM_CLASSES = 8;
  localparam int CLASS_W = 3;

  // FRAMES (client bytes, no preamble and no FCS)
  localparam int MIN_FRAME_BYTES = 60;
  localparam int MAX_FRAME_BYTES = 9212;
  localparam int MAX_FRAME_CELLS = 144;
  localparam int LEN_W = 14;
  localparam int WIRE_OVERHEAD_BYTES = 24;  // preamble, FCS and minimum gap

  // CELL POOLS
  localparam int POOL_CELLS = 4096;
  localparam int CELL_IDX_W = 12;
  localparam int CELL_CNT_W = 13;
  localparam int AVAIL_W = 14;  // signed free cells less reservations
  localparam int AVAIL_LAT = 2;  // cycles from a writer event to o_avail_cells
  localparam int POOL_RD_LAT = 4;  // most cycles from a read issue to its beat

  // ACCOUNTING
  localparam int BYTE_CNT_W = 32;
  localparam int RECORD_HDR_BYTES = 8;
  localparam int ALPHA_W = 4;
  localparam int SPAN_KM_W = 8;
  localparam int KM_RTT_BYTES = 122_500;
  localparam int HDRM_FRAMES_BYTES = 2 * 9216;

  // PAUSE AND PFC
  localparam int PAUSE_TIME_W = 16;
  localparam int PAUSE_TIMER_W = 18;
  localparam int QUANTA_STEP_W = 11;
  localparam int QUANTA_FRAC_W = 10;  // phase accumulator fraction, 1/1024 quantum
  localparam int QUANTA_STEP_DEFAULT = 500;  // 2.5 ns over 5.12 ns at 100 Gb/s
  localparam int QUANTUM_W = 16;  // DRR quantum in bytes
  localparam logic [15:0] ETYPE_MAC_CONTROL = 16'h8808;
  localparam logic [15:0] ETYPE_VLAN = 16'h8100;
  localparam logic [15:0] OPCODE_PFC = 16'h0101;
  localparam logic [47:0] PFC_DST_MAC = 48'h01_80_C2_00_00_01;

  // HBM
  localparam int HBM_ADDR_W = 40;
  localparam int HBM_ID_W = 6;
  localparam int HBM_TAGS = 64;
  localparam int HBM_BURST_BEATS = 4;
  localparam int SEG_BYTES = 65536;
  localparam int SEG_MAX = 1024;
  localparam int SEG_IDX_W = 10;
  localparam int SEG_CNT_W = 11;
  localparam int FLUSH_W = 16;

  // APB
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  typedef enum logic [1:0] {
    RATE_25G  = 2'd0,
    RATE_50G  = 2'd1,
    RATE_100G = 2'd2
  } gtm_rate_e;

  // One 64-byte beat of a frame inside the block. A frame starts at byte 0
  // of a beat, so one beat is exactly one cell.
  typedef struct packed {
    logic                sof;
    logic                eof;
    logic [CLASS_W-1:0]  cls;     // valid on every beat
    logic [NBYTES_W-1:0] nbytes;  // bytes in the beat minus one, 63 unless eof
    logic                err;     // valid at eof
    logic                epoch;   // class epoch at SOF in adm_s2l, zero toward the span
    logic [DATA_W-1:0]   data;
  } gtm_beat_t;

  // Frame-level report (charge, counters)
  typedef struct packed {
    logic               valid;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   bytes;  // client bytes
  } gtm_frame_evt_t;

  // Charge returned by the spill unit for frames it appended to pool B or
  // dropped. A drop also credits the class's use.
  typedef struct packed {
    logic                  valid;
    logic [CLASS_W-1:0]    cls;
    logic [BYTE_CNT_W-1:0] charge;
    logic                  drop;
  } gtm_charge_ret_t;

  // CONFIGURATION
  typedef struct packed {
    logic [NUM_CLASSES-1:0][CLASS_W-1:0]   pcp_map;        // class of each received PCP
    logic [CLASS_W-1:0]                    default_class;  // class of untagged frames
    logic                                  pfc_rx_en;      // honour received PFC
    logic                                  pfc_tx_en;      // send PFC
    logic [PAUSE_TIME_W-1:0]               pause_time;     // quanta in a sent XOFF
    logic [47:0]                           src_mac;
    logic [NUM_CLASSES-1:0]                strict;         // transmit: strict priority classes
    logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] drr_quantum;    // transmit: DRR quantum in bytes
  } gtm_port_cfg_t;

  typedef struct packed {
    logic [NUM_CLASSES-1:0]              lossless;
    logic [NUM_CLASSES-1:0][ALPHA_W-1:0] alpha;       // code k: alpha = 2^(k-6)
    logic [BYTE_CNT_W-1:0]               pool_limit;  // P, cells (l2s) or bytes (s2l)
    logic [BYTE_CNT_W-1:0]               headroom;    // H in cells, l2s only
    logic [SPAN_KM_W-1:0]                span_km;     // s2l only
    logic [BYTE_CNT_W-1:0]               hdrm_extra;  // s2l only, bytes
    logic [BYTE_CNT_W-1:0]               xon_delta;
  } gtm_adm_cfg_t;

  typedef struct packed {
    logic                                   enable;
    logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] spill_cells;
    logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] refill_cells;
    logic [CELL_CNT_W-1:0]                  reserve_cells;
    logic [FLUSH_W-1:0]                     flush_cycles;
    logic [HBM_ADDR_W-1:0]                  hbm_base;       // 64 KiB aligned
    logic [SEG_CNT_W-1:0]                   seg_count;      // 1 to SEG_MAX
  } gtm_spill_cfg_t;

  typedef struct packed {
    gtm_rate_e                local_rate;
    logic [QUANTA_STEP_W-1:0] quanta_step;  // 1/1024 quanta a core cycle at 100 Gb/s
    gtm_port_cfg_t            local_port;
    gtm_port_cfg_t            span_port;
    gtm_adm_cfg_t             l2s;
    gtm_adm_cfg_t             s2l;
    gtm_spill_cfg_t           spill;
  } gtm_cfg_t;

  // EVENTS FOR COUNTERS AND INTERRUPTS
  typedef struct packed {
    gtm_frame_evt_t         rx_frame;      // data frame forwarded to admission
    gtm_frame_evt_t         rx_err;        // forwarded frame that ended with the error flag
    gtm_frame_evt_t         runt;
    gtm_frame_evt_t         giant;
    gtm_frame_evt_t         mac_ctrl;      // non-PFC or errored MAC control frame
    logic                   pfc_valid;     // PFC frame accepted
    logic [NUM_CLASSES-1:0] pfc_class;     // classes it paused or released
    logic                   tx_pfc_valid;
    logic [NUM_CLASSES-1:0] tx_pfc_class;  // classes named in a sent PFC frame
  } gtm_pfc_port_evt_t;

  typedef struct packed {
    gtm_frame_evt_t accept;        // frame charged at eof
    gtm_frame_evt_t lossy_drop;
    gtm_frame_evt_t overrun_drop;  // lossless frame with no buffer
    gtm_frame_evt_t spilled;       // frame sent to the spill unit
  } gtm_adm_evt_t;

  typedef struct packed {
    gtm_frame_evt_t refilled;  // frame appended to pool B from HBM
    gtm_frame_evt_t hbm_err;   // frame delivered with the HBM error flag
    gtm_frame_evt_t lost;      // frame dropped for a bad HBM block
    gtm_frame_evt_t seg_drop;  // frame dropped, no free segment
    logic           wr_err;    // write response error
    logic           rd_err;    // read response error
  } gtm_spill_evt_t;

  // STATUS
  typedef struct packed {
    logic [NUM_CLASSES-1:0]                 local_pause;   // local TX classes paused
    logic [NUM_CLASSES-1:0]                 span_pause;    // span TX classes paused
    logic [NUM_CLASSES-1:0]                 l2s_xoff;
    logic [NUM_CLASSES-1:0]                 s2l_xoff;
    logic [NUM_CLASSES-1:0]                 spill_mode;
    logic                                   spill_clk_en;  // spill unit clock enabled
    logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] l2s_use;       // cells
    logic [NUM_CLASSES-1:0][BYTE_CNT_W-1:0] s2l_use;       // bytes
    logic [BYTE_CNT_W-1:0]                  l2s_total;
    logic [BYTE_CNT_W-1:0]                  s2l_total;
    logic [BYTE_CNT_W-1:0]                  s2l_headroom;
    logic [CELL_CNT_W-1:0]                  pool_a_free;
    logic [CELL_CNT_W-1:0]                  pool_b_free;
    logic [SEG_CNT_W-1:0]                   seg_used;
    logic [SEG_CNT_W-1:0]                   seg_high;      // segments handed out since reset
  } gtm_status_t;

  function automatic logic [LEN_W-1:0] record_bytes(input logic [LEN_W-1:0] len);
    return LEN_W'(RECORD_HDR_BYTES) + ((len + LEN_W'(7)) & ~LEN_W'(7));
  endfunction

endpackage
