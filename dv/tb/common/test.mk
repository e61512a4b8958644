# Unit tests of the common wrappers

COMMON_TB := dv/tb/common

TESTS += test-cb-ram

test-cb-ram:
	@echo "test: cb_ram_tb, seed $(SEED)"
	$(call sim_run,$(COMMON_TB)/cb_ram_tb.f,cb_ram_tb,$(SEED),,$(call random_start,cb_ram_sp cb_ram_2p))
