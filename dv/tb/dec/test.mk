# Smoke test of the decoder against the bit-exact model

DEC_TB := dv/tb/dec
DEC_DPI_LIB := $(DPI_BUILD)/libcb_dec_dpi.so
DEC_RANDOM = $(call random_start,cb_dec)

TESTS += test-cb-dec

$(eval $(call cbm_dpi_lib,$(DEC_DPI_LIB),$(DEC_TB)/cb_dec_dpi.cpp))

test-cb-dec: $(DEC_DPI_LIB)
	@echo "test: cb_dec_tb, seed $(SEED)"
	$(call sim_run,$(DEC_TB)/cb_dec_tb.f,cb_dec_tb,$(SEED),$(call sim_dpi_lib,$(DEC_DPI_LIB)),$(DEC_RANDOM))
