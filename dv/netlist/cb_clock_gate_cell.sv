// Clock gate wrapper, synthesis view

// Read the wrapper with SYNTHESIS set so that it instantiates the kit's cell. The
// define is taken back at once because the assertion macros also test it.
`define SYNTHESIS
`include "common/cb_clock_gate.sv"
`undef SYNTHESIS
