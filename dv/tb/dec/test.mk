# Smoke test of the decoder against the bit-exact model

DEC_TB := dv/tb/dec
DEC_DPI := $(DEC_TB)/cb_dec_dpi.cpp $(CBM_SOURCES)
DEC_RANDOM = $(call random_start,cb_dec)

TESTS += test-cb-dec

test-cb-dec:
	@echo "test: cb_dec_tb, seed $(SEED)"
	$(call sim_run,$(DEC_TB)/cb_dec_tb.f,cb_dec_tb,$(SEED),$(DEC_DPI) -I$(CBM_DIR),$(DEC_RANDOM))
