[tasks]
prove
control

[options]
prove: mode prove
prove: depth 3
control: mode bmc
control: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -I . --top cb_out_miter cb_pkg.sv cb_out.sv cb_out_mutant.sv cb_out_miter.sv
control: read_slang -D SYNTHESIS -D MITER_OUTPUTS_ONLY -I . --top cb_out_miter cb_pkg.sv cb_out.sv cb_out_mutant.sv cb_out_miter.sv
prep -top cb_out_miter

[files]
../../../rtl/include/cb_assert.svh
../../../rtl/pkg/cb_pkg.sv
../../../rtl/top/cb_out.sv
cb_out_miter.sv
