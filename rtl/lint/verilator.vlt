`verilator_config

// Shared packages hold constants and tables for every unit, and any one top
// leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"

// Assertions read rst_ni in their disable iff clause, which Verilator counts as a
// synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// The reset synchronizer samples a constant into flops that rst_ni clears
// asynchronously, which is the intended structure
lint_off -rule SYNCASYNCNET -file "*rtl/common/cb_reset_sync.sv"
