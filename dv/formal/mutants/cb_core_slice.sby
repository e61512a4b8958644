[tasks]
prove
control

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I . --top cb_core_slice_miter cb_pkg.sv ICGx1_ASAP7_75t_R.sv cb_clock_gate.sv cb_core_cut.sv cb_core_slice.sv cb_core_slice_mutant.sv cb_core_slice_miter.sv
prep -top cb_core_slice_miter

[files]
../../../rtl/include/cb_assert.svh
../../../rtl/pkg/cb_pkg.sv
../../../rtl/common/cb_clock_gate.sv
../../../rtl/core/cb_core_slice.sv
ICGx1_ASAP7_75t_R.sv
cb_core_cut.sv
cb_core_slice_miter.sv
