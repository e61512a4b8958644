# Unit tests of the ingest, scheduling and result units

PERIPH_TB := dv/tb/periph
LLR_IN_RANDOM = $(call random_start,cb_llr_in)
SCHED_RANDOM = $(call random_start,cb_sched)

OUT_DPI_LIB := $(DPI_BUILD)/libcb_out_dpi.so
OUT_DPI = $(call sim_dpi_lib,$(OUT_DPI_LIB))
OUT_RANDOM = $(call random_start,cb_out cb_sched_rob)

$(eval $(call cbm_dpi_lib,$(OUT_DPI_LIB),$(PERIPH_TB)/cb_out_dpi.cpp))

TESTS += test-cb-out test-cb-out-small

test-cb-out: $(OUT_DPI_LIB)
	@echo "test: cb_out_tb (4 cores, 16 reorder entries), seed $(SEED)"
	$(call sim_run,$(PERIPH_TB)/cb_out_tb.f,cb_out_tb,$(SEED),$(OUT_DPI) -G NumCores=4 -G RobEntries=16,$(OUT_RANDOM))

test-cb-out-small: $(OUT_DPI_LIB)
	@echo "test: cb_out_tb (1 core, 4 reorder entries), seed $(SEED)"
	$(call sim_run,$(PERIPH_TB)/cb_out_tb.f,cb_out_tb,$(SEED),$(OUT_DPI) -G NumCores=1 -G RobEntries=4,$(OUT_RANDOM))

TESTS += test-cb-csr-large test-cb-csr-small

test-cb-csr-large:
	@echo "test: cb_csr_tb (4 cores), seed $(SEED)"
	$(call sim_run,$(PERIPH_TB)/cb_csr_tb.f,cb_csr_tb,$(SEED),-G NumCores=4,$(call random_start,cb_csr))

test-cb-csr-small:
	@echo "test: cb_csr_tb (1 core), seed $(SEED)"
	$(call sim_run,$(PERIPH_TB)/cb_csr_tb.f,cb_csr_tb,$(SEED),-G NumCores=1,$(call random_start,cb_csr))

TESTS += test-cb-regs

# The register header must compile cleanly and read the committed images as the table generator does
test-cb-regs:
	@echo "test: register header"
	@mkdir -p $(BUILD_DIR)/regs
	gcc -std=c99 -O1 -Wall -Wextra -Wpedantic -Werror -Isw -o $(BUILD_DIR)/regs/cb_regs_check \
	  $(PERIPH_TB)/cb_regs_check.c
	$(BUILD_DIR)/regs/cb_regs_check
	$(PYTHON) $(PERIPH_TB)/cb_regs_images.py $(BUILD_DIR)/regs/cb_regs_check tables/images

TESTS += test-cb-llr-in-large test-cb-llr-in-small

test-cb-llr-in-large:
	@echo "test: cb_llr_in_tb (4 cores, 144 units), seed $(SEED)"
	$(call sim_run,$(PERIPH_TB)/cb_llr_in_tb.f,cb_llr_in_tb,$(SEED),-G NumCores=4 -G SlotUnits=144,$(LLR_IN_RANDOM))

test-cb-llr-in-small:
	@echo "test: cb_llr_in_tb (1 core, 64 units), seed $(SEED)"
	$(call sim_run,$(PERIPH_TB)/cb_llr_in_tb.f,cb_llr_in_tb,$(SEED),-G NumCores=1 -G SlotUnits=64,$(LLR_IN_RANDOM))

# Seeds whose random owed run evicts a claim that another owed claim on its tag
# was placed behind, so CI reaches that case in both builds
TESTS += test-cb-llr-in-evict

test-cb-llr-in-evict:
	@echo "test: cb_llr_in_tb at seeds that evict an owed claim ahead of another"
	$(MAKE) --no-print-directory test-cb-llr-in-small SEED=4
	$(MAKE) --no-print-directory test-cb-llr-in-large SEED=3

TESTS += test-cb-sched-large test-cb-sched-small

# UCI codewords with their segments from the bit-exact model, and its UCI records through DPI
SCHED_UCI := $(BUILD_DIR)/sched/uci_segments.txt

$(SCHED_UCI): $(PERIPH_TB)/cb_sched_uci_ref.py $(wildcard dv/model/cbm/*.cpp dv/model/cbm/*.h dv/model/cbm/cbm.py)
	@mkdir -p $(dir $@)
	$(PYTHON) $(PERIPH_TB)/cb_sched_uci_ref.py -o $@

test-cb-sched-large: $(SCHED_UCI) $(OUT_DPI_LIB)
	@echo "test: cb_sched_tb (4 cores, 16 reorder entries, 144 units), seed $(SEED)"
	$(call sim_run,$(PERIPH_TB)/cb_sched_tb.f,cb_sched_tb,$(SEED),-G NumCores=4 -G RobEntries=16 \
	  -G SlotUnits=144 +uci_segments=$(abspath $(SCHED_UCI)) $(OUT_DPI),$(SCHED_RANDOM))

test-cb-sched-small: $(SCHED_UCI) $(OUT_DPI_LIB)
	@echo "test: cb_sched_tb (1 core, 4 reorder entries, 64 units), seed $(SEED)"
	$(call sim_run,$(PERIPH_TB)/cb_sched_tb.f,cb_sched_tb,$(SEED),-G NumCores=1 -G RobEntries=4 \
	  -G SlotUnits=64 +uci_segments=$(abspath $(SCHED_UCI)) $(OUT_DPI),$(SCHED_RANDOM))

# Seed range of both ingest builds, outside CI
LLR_IN_SEED_FIRST ?= 1
LLR_IN_SEED_LAST ?= 40

.PHONY: test-cb-llr-in-seeds

test-cb-llr-in-seeds:
	@mkdir -p $(BUILD_DIR)/llr_in_seeds
	@failed=""; \
	for build in small large; do \
	  for seed in $$(seq $(LLR_IN_SEED_FIRST) $(LLR_IN_SEED_LAST)); do \
	    log=$(BUILD_DIR)/llr_in_seeds/$$build-$$seed.log; \
	    if $(MAKE) --no-print-directory test-cb-llr-in-$$build SEED=$$seed > $$log 2>&1 \
	       && grep -q "cb_llr_in_tb: PASS" $$log; then \
	      echo "llr-in seeds: $$build seed $$seed pass"; \
	    else \
	      echo "llr-in seeds: $$build seed $$seed FAIL, see $$log"; \
	      failed="$$failed $$build:$$seed"; \
	    fi; \
	  done; \
	done; \
	if [ -n "$$failed" ]; then echo "llr-in seeds: failed$$failed" >&2; exit 1; fi; \
	echo "llr-in seeds: every seed from $(LLR_IN_SEED_FIRST) to $(LLR_IN_SEED_LAST) passes in both builds"
