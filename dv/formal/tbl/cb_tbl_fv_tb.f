+incdir+../../../rtl/include
../../../rtl/pkg/cb_pkg.sv
../../../rtl/macro_models/fakeram_256x128.sv
../../../rtl/common/cb_ram_sp.sv
../../../rtl/top/cb_tbl.sv
cb_tbl_fv.sv
cb_tbl_fv_tb.sv
