# Castlebar-SCL build and test targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

include tools/tools.mk
include tools/pnr.mk

# Point the simulator's file lists at a copy of the RTL (RTL_ROOT=build/mut/m01/rtl),
# leaving defines as they are
RTL_ROOT ?= rtl
ifneq ($(RTL_ROOT),rtl)
rtl_lists = $(abspath $(RTL_ROOT))/../lists
rtl_list_sed = -e '/^[+]define[+]/b' -e 's/^(-F |[+]incdir[+])?[.][.]\/[.][.]\/[.][.]\/rtl(\/|$$)/\1$(subst /,\/,$(abspath $(RTL_ROOT)))\2/' \
  -e '/^(-F |[+]incdir[+])?\//!s/^(-F |[+]incdir[+])?([^ ].*)$$/\1$(subst /,\/,$(abspath $(dir $(1))))\/\2/'
rtl_list = $(shell mkdir -p $(rtl_lists) && sed -E $(call rtl_list_sed,$(1)) $(1) > $(rtl_lists)/$(notdir $(1)) && echo $(rtl_lists)/$(notdir $(1)))
$(eval tools_sim_run = $(value sim_run))
sim_run = $(call tools_sim_run,$(call rtl_list,$(1)),$(2),$(3),$(4),$(5))
endif

BUILD_DIR ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

RTL_LIST := rtl/cb.f
SIM_LIST := rtl/cb_sim.f
LINT_WAIVERS := rtl/lint/verilator.vlt
SDC := syn/cb.sdc
ROM_PKG := rtl/pkg/cb_rom_pkg.sv
ROM_GEN := scripts/gen_rom_pkg.py

# Shipped builds of cb_top
TOP ?= cb_top
PARAMS_small := NUM_CORES=1 SLOT_UNITS=64 ROB_ENTRIES=4
PARAMS_large := NUM_CORES=4 SLOT_UNITS=144 ROB_ENTRIES=16
PARAMS_default :=
ifeq ($(TOP),cb_top)
BUILDS ?= small large
else
BUILDS ?= default
endif

# Tests, appended to by each test.mk
TESTS :=
SEED ?= 1

# Every test starts the registers and memories of its design from random contents drawn
# from SEED. RANDOM_INIT=0 starts them unknown in the simulator and at zero in Verilator.
RANDOM_INIT ?= 1

# Modules to start from random contents: module names. Stop on a name that no RTL or
# harness file declares, because the simulator would ignore it.
random_start = $(if $(filter 1,$(RANDOM_INIT)),$(foreach module,$(1),$(if \
  $(shell grep -rlE '^module $(module)\b' $(RTL_ROOT) dv --include='*.sv' | head -1),$(module),\
  $(error no module $(module) to start from random contents))))
TEST_MK := $(sort $(wildcard dv/*/test.mk dv/*/*/test.mk dv/*/*/*/test.mk))
include $(TEST_MK)

.PHONY: ci lint elab test rom synth tools-check versions format coverage formal
.PHONY: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))
.PHONY: $(addprefix elab-,$(BUILDS)) $(TESTS)

# Under -j, make walks the prerequisites of ci in order and starts each target that is ready,
# waiting there for a free slot. A target that becomes ready behind the walk starts only on
# the next walk, once every ready target after it has a slot. The long jobs are therefore
# named first, longest first, and the short checks run in chains in which each waits for
# the one before it, so that a walk stops at no more than one check of a chain. The chains
# start when the large coverage build is done, so that the long jobs have the slots until
# then. The short checks were dealt out to the chains by their measured processor time, and
# a check that no chain names runs as soon as it is ready.
CI_LONG := mutants formal-rob-prove top-cov-large top-cov-ucilarge core-slice-icg top-cov-b top-cov-a \
  top-cov-uci formal-tbl-prove core-cov lint-verilator-large formal-out-cover formal-out-prove-ring32k \
  formal-sort-paths4
CI_CHAIN_1 := core-kill core-test test-cb-plan model-test core-saved test-cb-path-uci \
  test-cb-sched-large test-cb-out elab-small format test-fv-rob-large test-fv-rob test-fv-out-small \
  test-fv-sort-2 test-cb-path-sort test-cb-csr-small
CI_CHAIN_2 := core-slice lint-verilator-small model-agree sweep-smoke test-cb-dec float-check \
  test-cb-sched-small test-fv-tbl test-cb-pe test-cb-regs lint-slang-small rom test-cb-llr-in-large \
  test-fv-out test-cb-ram
CI_CHAIN_3 := tables-check core-agree-smoke test-cb-front core-checkpoint core-noise-smoke gen-check \
  test-cb-out-small elab-large test-cb-llr-in-evict lint-slang-large test-fv-sort-8 test-fv-sort-4 \
  test-cb-llr-in-small test-fv-out-large test-cb-csr-large
CI_CHAIN_PROOFS := formal-out-prove formal-out-prove-ring4 formal-tbl-cover formal-out-prove-ring1 \
  formal-rob-cover formal-sort-paths2 formal-sort-cover

ci: $(CI_LONG) coverage formal rom format lint elab test

# Chain a list of targets after the large coverage build, in make ci alone
ci_chain = $(eval $(firstword $(1)): | $(TOP_COVERAGE_DIR)/large/Vcb_top_tb)$(foreach link,\
  $(join $(addsuffix :|,$(wordlist 2,$(words $(1)),$(1))),$(wordlist 2,$(words $(1)),x $(1))),\
  $(eval $(subst :|,: | ,$(link))))

ifneq ($(filter ci,$(or $(MAKECMDGOALS),$(.DEFAULT_GOAL))),)
$(foreach chain,CI_CHAIN_1 CI_CHAIN_2 CI_CHAIN_3 CI_CHAIN_PROOFS,$(call ci_chain,$($(chain))))
endif

# Fail at once on a missing tool
tools-check:
	@for tool in $(VERILATOR) $(SLANG) $(SIM) $(SYN) $(PYTHON) verible-verilog-format; do \
	  command -v $$tool >/dev/null || { echo "error: $$tool not found on PATH" >&2; exit 1; }; \
	done

# Print the version of every tool
versions:
	@$(tool_versions)
	@$(VERILATOR) --version
	@$(SLANG) --version
	@verible-verilog-format --version | head -1
	@$(PYTHON) --version
	@$(PYTHON) -c 'import numpy, importlib.metadata as m; print("numpy", numpy.__version__, "py3gpp", m.version("py3gpp"))'

# RTL must be as Verible formats it
format: tools-check
	@echo "format: checking RTL with Verible"
	@status=0; for file in $$(git ls-files 'rtl/*.sv' 'rtl/*.svh'); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 \
	    || { echo "error: $$file is not formatted" >&2; status=1; }; \
	done; exit $$status

# Lint
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%: tools-check
	@echo "lint: Verilator on $(TOP) ($*)"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*)) $(LINT_WAIVERS) -F $(SIM_LIST)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%: tools-check
	@echo "lint: slang on $(TOP) ($*)"
	$(SLANG) --quiet --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) -F $(SIM_LIST)

# Synthesis lint
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: tools-check
	@echo "elab: $(TOP) ($*)"
	$(call elab_run,$(TOP),$(PARAMS_$*),$(RTL_LIST))

# Synthesis of one unit
SYNTH_BUILD ?= $(firstword $(BUILDS))
synth: tools-check
	@echo "synth: $(TOP) ($(SYNTH_BUILD))"
	@mkdir -p $(BUILD_DIR)/synth
	$(call synth_run,$(TOP),$(PARAMS_$(SYNTH_BUILD)),$(RTL_LIST),$(SDC),$(BUILD_DIR)/synth/$(TOP)_$(SYNTH_BUILD)) \
	  2>&1 | tee $(BUILD_DIR)/synth/$(TOP)_$(SYNTH_BUILD).log

# Tests
test: tools-check $(TESTS)
	@echo "test: $(words $(TESTS)) passed, 0 failed"

# Generated ROM package must match the committed one
rom: tools-check
	@mkdir -p $(BUILD_DIR)/rom
	$(PYTHON) $(ROM_GEN) -o $(BUILD_DIR)/rom/cb_rom_pkg.sv
	@diff -u $(ROM_PKG) $(BUILD_DIR)/rom/cb_rom_pkg.sv \
	  || { echo "error: $(ROM_PKG) differs from $(ROM_GEN) output" >&2; exit 1; }
	@echo "rom: $(ROM_PKG) is up to date"
