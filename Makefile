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

# Builds and settings of the layout units, and the timing of their reset release
include syn/pnr_units.mk
include syn/reset_sta.mk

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

# Under -j, make starts jobs in the order in which it meets them, so the longest chains are
# named first: the large and then the small coverage build with the shares of their sets,
# the mutants, the longest proofs and the clock-gate cell run of the core slice
ci: top-cov-large top-cov-ucilarge top-cov-a top-cov-b top-cov-uci mutants formal-tbl-prove formal-rob-prove core-slice-icg \
  coverage formal rom format lint elab test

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
	CB_DESIGN=$(TOP) $(call synth_run,$(TOP),$(PARAMS_$(SYNTH_BUILD)),$(RTL_LIST),$(SDC),$(BUILD_DIR)/synth/$(TOP)_$(SYNTH_BUILD)) \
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
