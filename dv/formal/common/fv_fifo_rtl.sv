// FIFO wrapper without its concurrent assertions, which the proof front end cannot read.
`define SYNTHESIS
`include "gtm_fifo.sv"
`undef SYNTHESIS
