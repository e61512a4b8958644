+incdir+.
-F ../../../rtl/cb_sim.f
cb_core_slice_tb.sv
