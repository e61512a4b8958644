+incdir+../../../rtl/include
../../../rtl/pkg/cb_pkg.sv
../../../rtl/top/cb_sched_rob.sv
cb_sched_rob_fv.sv
cb_sched_rob_fv_tb.sv
