// Receive pause timers of one port and their translation to paused classes.
module gtm_pfc_timers
  import gtm_pkg::*;
  import gtm_pfc_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_pfc_rx_en,
    input logic [NUM_CLASSES-1:0][CLASS_W-1:0] i_pcp_map,    // map of the paused direction
    input logic [NUM_CLASSES-1:0]              i_lossless,   // lossless mask of that direction

    // ACCEPTED PFC FRAME
    input logic                                     i_pfc_valid,
    input logic [NUM_CLASSES-1:0]                   i_pfc_enable,
    input logic [NUM_CLASSES-1:0]                   i_pfc_nonzero,
    input logic [NUM_CLASSES-1:0][PAUSE_TIME_W-1:0] i_pfc_time,

    // QUANTA
    input logic [1:0] i_ticks,
    input logic       i_rescale,
    input logic       i_rescale_up,
    input logic [1:0] i_rescale_bits,

    // PAUSE AND EVENT
    output logic [NUM_CLASSES-1:0] o_pause,
    output logic                   o_evt_valid,
    output logic [NUM_CLASSES-1:0] o_evt_class
);

  logic [NUM_CLASSES-1:0][  NUM_CLASSES-1:0] match_r;  // priority p maps to class c
  logic [NUM_CLASSES-1:0]                    honour_r;
  logic [NUM_CLASSES-1:0]                    load;
  logic [NUM_CLASSES-1:0][PAUSE_TIMER_W-1:0] timer_r;
  logic [NUM_CLASSES-1:0][PAUSE_TIMER_W-1:0] timer_nxt;
  logic [NUM_CLASSES-1:0]                    running_r;
  logic [NUM_CLASSES-1:0]                    running_nxt;
  logic [NUM_CLASSES-1:0]                    pause_nxt;
  logic [NUM_CLASSES-1:0]                    pause_r;
  logic [NUM_CLASSES-1:0]                    evt_class_nxt;
  logic [NUM_CLASSES-1:0]                    evt_class_r;
  logic                                      evt_valid_r;

  // CONFIGURATION DECODE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r  <= '0;
      honour_r <= '0;
    end else begin
      for (int p = 0; p < NUM_CLASSES; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          match_r[p][c] <= (i_pcp_map[p] == CLASS_W'(c));
        end
        honour_r[p] <= i_pfc_rx_en && i_lossless[i_pcp_map[p]];
      end
    end
  end

  // TIMERS
  always_comb begin
    for (int p = 0; p < NUM_CLASSES; p++) begin
      load[p]        = i_pfc_valid && i_pfc_enable[p] && honour_r[p];
      timer_nxt[p]   = timer_r[p];
      running_nxt[p] = running_r[p];
      if (load[p]) begin
        timer_nxt[p]   = PAUSE_TIMER_W'(i_pfc_time[p]);
        running_nxt[p] = i_pfc_nonzero[p];
      end else if (i_rescale) begin
        timer_nxt[p] = gtm_pfc_rescale(timer_r[p], i_rescale_up, i_rescale_bits);
      end else if (timer_r[p] <= PAUSE_TIMER_W'(i_ticks)) begin
        timer_nxt[p]   = '0;
        running_nxt[p] = 1'b0;
      end else begin
        timer_nxt[p] = timer_r[p] - PAUSE_TIMER_W'(i_ticks);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r   <= '0;
      running_r <= '0;
    end else begin
      timer_r   <= timer_nxt;
      running_r <= running_nxt;
    end
  end

  // CLASS TRANSLATION
  always_comb begin
    pause_nxt     = '0;
    evt_class_nxt = '0;
    for (int p = 0; p < NUM_CLASSES; p++) begin
      pause_nxt |= running_nxt[p] ? match_r[p] : '0;
      evt_class_nxt |= load[p] ? match_r[p] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_r     <= '0;
      evt_valid_r <= 1'b0;
      evt_class_r <= '0;
    end else begin
      pause_r     <= pause_nxt;
      evt_valid_r <= i_pfc_valid;
      evt_class_r <= evt_class_nxt;
    end
  end

  assign o_pause     = pause_r;
  assign o_evt_valid = evt_valid_r;
  assign o_evt_class = evt_class_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_CLASSES; p++) begin : g_assert
    a_running_matches_timer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r[p] == (timer_r[p] != '0));

    a_load_wins :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load[p] |=> timer_r[p] == PAUSE_TIMER_W'($past(
        i_pfc_time[p]
    )));

    a_no_load_when_disabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !honour_r[p] |-> !load[p]);
  end

  a_pause_needs_timer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (running_r == '0) |-> (o_pause == '0));
`endif

endmodule
