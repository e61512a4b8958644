# Decoder core against the bit-exact model

CORE_TB := dv/tb/core
CORE_BUILD := $(BUILD_DIR)/model/core
CORE_DPI := $(CORE_TB)/cb_core_dpi.cpp $(CBM_SOURCES)
CORE_DPI_FLAGS := -I$(CBM_DIR)
CORE_PAIRS ?= 300
CORE_LONG_PAIRS ?= 3000
CORE_LONG_SEEDS ?= 11 12 13 14
CORE_BUDGET ?= 1500

core_cases = $(CORE_BUILD)/cases_$(1)_$(2).txt

$(CORE_BUILD)/cases_%.txt: $(CORE_TB)/gen_core_cases.py $(CBM_DIR)/test_cbm.py dv/gen/cb_frames.py
	@mkdir -p $(dir $@)
	$(PYTHON) $< --seed $(word 1,$(subst _, ,$*)) --pairs $(word 2,$(subst _, ,$*)) --output $@

# Run the testbench in the simulator: seed, pair count, extra plusargs
core_sim = $(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(1),$(CORE_DPI) $(CORE_DPI_FLAGS) \
  +cases=$(call core_cases,$(1),$(2)) +budget=$(CORE_BUDGET) $(3))

.PHONY: core-test core-saved core-long core-verilator

# A few hundred pairs, under two minutes
core-test: $(call core_cases,$(SEED),$(CORE_PAIRS))
	@echo "test: cb_core against the model, seed $(SEED), $(CORE_PAIRS) pairs"
	$(call core_sim,$(SEED),$(CORE_PAIRS),)

# Pair sequences kept from earlier failures
CORE_SAVED := $(wildcard dv/tests/cases/core_*.txt)

core-saved:
	@set -e; for cases in $(CORE_SAVED); do \
	  echo "test: cb_core on $$cases"; \
	  $(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(SEED),$(CORE_DPI) $(CORE_DPI_FLAGS) \
	    +cases=$$cases +budget=$(CORE_BUDGET)); \
	done

# Thousands of pairs on fixed seeds, with every read latency
core-long: $(foreach seed,$(CORE_LONG_SEEDS),$(call core_cases,$(seed),$(CORE_LONG_PAIRS)))
	@set -e; latency=1; for seed in $(CORE_LONG_SEEDS); do \
	  echo "test: cb_core long run, seed $$seed, read latency $$latency"; \
	  $(call core_sim,$${seed},$(CORE_LONG_PAIRS),+gather_latency=$$latency +table_latency=$$latency \
	    +grant_percent=$$((40 + 15 * latency))); \
	  latency=$$((latency % 3 + 1)); \
	done

# The same test built with Verilator
core-verilator: $(call core_cases,$(SEED),$(CORE_PAIRS))
	@echo "test: cb_core against the model in Verilator, seed $(SEED)"
	@mkdir -p $(CORE_BUILD)/verilator
	$(VERILATOR) --binary --timing -j 0 -Wno-fatal -Wno-lint -Wno-style --top-module cb_core_tb \
	  -Mdir $(CORE_BUILD)/verilator -o cb_core_tb \
	  -F $(CORE_TB)/cb_core_tb.f $(abspath $(CORE_DPI)) \
	  -CFLAGS "-std=c++17 -O2 -I$(abspath $(CBM_DIR))"
	$(CORE_BUILD)/verilator/cb_core_tb +cases=$(call core_cases,$(SEED),$(CORE_PAIRS)) \
	  +budget=$(CORE_BUDGET) +verilator+seed+$(SEED)

TESTS += core-test core-saved
