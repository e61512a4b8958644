[tasks]
prove_small prove
prove_large prove
control

[options]
prove: mode prove
prove: depth 3
control: mode bmc
control: depth 24

[engines]
smtbmc bitwuzla

[script]
prove_small: read_slang -D SYNTHESIS -I . --top cb_sched_miter cb_pkg.sv cb_miter_pkg.sv cb_ram_sp_cut.sv cb_sched_stage_cut.sv cb_sched_claim_cut.sv cb_sched_live_cut.sv fakeregfile_64x64.sv cb_ram_1r1w.sv cb_sched_rob.sv cb_sched_deadline.sv cb_sched_walk.sv cb_sched_uci.sv cb_sched_pick.sv cb_sched.sv cb_sched_mutant.sv cb_sched_miter.sv
prove_large: read_slang -D SYNTHESIS -I . -G NumCores=4 -G RobEntries=16 --top cb_sched_miter cb_pkg.sv cb_miter_pkg.sv cb_ram_sp_cut.sv cb_sched_stage_cut.sv cb_sched_claim_cut.sv cb_sched_live_cut.sv fakeregfile_64x64.sv cb_ram_1r1w.sv cb_sched_rob.sv cb_sched_deadline.sv cb_sched_walk.sv cb_sched_uci.sv cb_sched_pick.sv cb_sched.sv cb_sched_mutant.sv cb_sched_miter.sv
control: read_slang -D SYNTHESIS -D MITER_OUTPUTS_ONLY -I . --top cb_sched_miter cb_pkg.sv cb_miter_pkg.sv cb_ram_sp_cut.sv cb_sched_stage_cut.sv cb_sched_claim_cut.sv cb_sched_live_cut.sv fakeregfile_64x64.sv cb_ram_1r1w.sv cb_sched_rob.sv cb_sched_deadline.sv cb_sched_walk.sv cb_sched_uci.sv cb_sched_pick.sv cb_sched.sv cb_sched_mutant.sv cb_sched_miter.sv
prep -top cb_sched_miter

[files]
../../../rtl/include/cb_assert.svh
../../../rtl/pkg/cb_pkg.sv
../../../rtl/common/cb_ram_1r1w.sv
../../../rtl/macro_models/fakeregfile_64x64.sv
../../../rtl/top/cb_sched_rob.sv
../../../rtl/top/cb_sched_deadline.sv
../../../rtl/top/cb_sched_walk.sv
../../../rtl/top/cb_sched_uci.sv
../../../rtl/top/cb_sched_pick.sv
../../../rtl/top/cb_sched.sv
cb_miter_pkg.sv
cb_ram_sp_cut.sv
cb_sched_stage_cut.sv
cb_sched_claim_cut.sv
cb_sched_live_cut.sv
cb_sched_miter.sv
