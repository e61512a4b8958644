-F ../../../rtl/cb_sim.f
cb_fifo_tb.sv
