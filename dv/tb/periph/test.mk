# Unit tests of the ingest, scheduling and result units

PERIPH_TB := dv/tb/periph

TESTS += test-cb-out

test-cb-out:
	@echo "test: cb_out_tb, seed $(SEED)"
	$(call sim_run,$(PERIPH_TB)/cb_out_tb.f,cb_out_tb,$(SEED),)
