+incdir+../../../rtl/include
../../../rtl/pkg/cb_pkg.sv
../../../rtl/core/cb_path_sort.sv
cb_path_sort_fv.sv
cb_path_sort_fv_tb.sv
