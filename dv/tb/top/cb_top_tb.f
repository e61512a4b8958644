-F ../../../rtl/cb_sim.f
+incdir+.
cb_top_tb_mem.sv
cb_top_tb.sv
