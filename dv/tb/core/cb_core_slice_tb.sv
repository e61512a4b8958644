// Core testbench around the core slice

`define CB_TB_SLICE
`include "cb_core_tb.sv"
