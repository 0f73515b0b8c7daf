// FIFO wrapper read with SYNTHESIS defined, as its concurrent assertions cannot be read by the proof front end.
`define SYNTHESIS
`include "gtm_fifo.sv"
`undef SYNTHESIS
