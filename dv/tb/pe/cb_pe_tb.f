+incdir+../../../rtl/include
../../../rtl/pkg/cb_pkg.sv
../../../rtl/core/cb_pe_tcopy.sv
../../../rtl/core/cb_pe_chan.sv
../../../rtl/core/cb_pe_imem.sv
../../../rtl/core/cb_pe_lane.sv
../../../rtl/core/cb_pe.sv
cb_pe_tb.sv
