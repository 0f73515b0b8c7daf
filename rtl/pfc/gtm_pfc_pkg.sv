// Constants and helpers shared by the PFC sub-modules.
package gtm_pfc_pkg;

  import gtm_pkg::*;

  localparam int PFC_GAP_CYCLES = 48;  // least spacing of sent PFC frames
  localparam int PFC_FRAME_BYTES = 60;

  // Rescale a running timer for a local rate change. Going slower the value
  // is rounded up, so a pause is never shortened.
  function automatic logic [PAUSE_TIMER_W-1:0] gtm_pfc_rescale(
      input logic [PAUSE_TIMER_W-1:0] value, input logic up, input logic [1:0] bits);
    logic [PAUSE_TIMER_W+1:0] wide;
    if (up) begin
      wide = {2'b00, value} << bits;
      return (wide[PAUSE_TIMER_W+1:PAUSE_TIMER_W] != 2'b00) ? '1 : wide[PAUSE_TIMER_W-1:0];
    end
    wide = ({2'b00, value} + ((PAUSE_TIMER_W + 2)'(1) << bits) - 1'b1) >> bits;
    return wide[PAUSE_TIMER_W-1:0];
  endfunction

endpackage
