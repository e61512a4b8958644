[tasks]
prove
control

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I . --top cb_sched_uci_miter cb_pkg.sv cb_sched_uci.sv cb_sched_uci_mutant.sv cb_sched_uci_miter.sv
prep -top cb_sched_uci_miter

[files]
../../../rtl/include/cb_assert.svh
../../../rtl/pkg/cb_pkg.sv
../../../rtl/top/cb_sched_uci.sv
cb_sched_uci_miter.sv
