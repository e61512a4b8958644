+incdir+../../../rtl/include
../../../rtl/pkg/cb_pkg.sv
../../../rtl/common/cb_ram_sp.sv
../../../rtl/macro_models/fakeram_256x128.sv
../../../rtl/macro_models/fakeram7_256x32.sv
../../../rtl/top/cb_llr_in.sv
cb_llr_in_tb.sv
