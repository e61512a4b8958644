-F ../../../rtl/cb_sim.f
cb_ram_sp_check.sv
cb_ram_2p_check.sv
cb_ram_tb.sv
