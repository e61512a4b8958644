+incdir+../../../rtl/include
../../../rtl/pkg/cb_pkg.sv
../../../rtl/top/cb_csr.sv
cb_csr_tb.sv
