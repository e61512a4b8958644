# Unit test of the PE array

PE_TB := dv/tb/pe

TESTS += test-cb-pe

test-cb-pe:
	@echo "test: cb_pe_tb, seed $(SEED)"
	$(call sim_run,$(PE_TB)/cb_pe_tb.f,cb_pe_tb,$(SEED),,$(call random_start,cb_pe))
