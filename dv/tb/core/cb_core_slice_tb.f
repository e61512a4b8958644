+define+CB_TB_SLICE
-F ../../../rtl/cb_sim.f
cb_core_tb.sv
