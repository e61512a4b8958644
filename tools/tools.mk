# Tool commands for the top-level Makefile

FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LEF_DIR ?= $(FLOW_HOME)/platforms/asap7/lef

# Simulator
SIM ?= poppy
SIM_FLAGS ?= --timescale 1ns/1ps

# Start every instance of the named modules from random register and memory contents:
# seed, module names. An unknown name is ignored by the simulator, so the Makefile checks
# the names before it passes them.
sim_random_init = --two-state=random:$(1) $(addprefix --two-state-module ,$(2))

# Compile and run a testbench: file list, top, seed, C/C++ files for DPI and options,
# modules that start from random contents (none: every register starts unknown)
sim_run = $(SIM) sim $(SIM_FLAGS) $(if $(strip $(5)),$(call sim_random_init,$(3),$(5))) \
  -F $(1) $(4) --top $(2) --seed $(3)

# Load a DPI shared library built beforehand, instead of C++ files that the simulator would
# compile on every run: library path
sim_dpi_lib = -sv_lib $(basename $(abspath $(1)))

# Gate-level simulation
include tools/netlist.mk

# Synthesis and its lint
SYN ?= gatesyn
CLOCK_PORT ?= clk_i
RESET_PORT ?= rst_ni
CLOCK_GATE_CELL ?= ICGx1_ASAP7_75t_R
CLOCK_GATE_PORTS ?= rtl/macro_models/$(CLOCK_GATE_CELL).sv
RAM_MACROS ?= fakeram_256x128 fakeram7_256x32 fakeregfile_64x64
RAM_MODELS ?= $(addprefix rtl/macro_models/,$(addsuffix .sv,$(RAM_MACROS)))

ELAB_FLAGS ?= --rules chip --no-latches \
  --clock $(CLOCK_PORT) --reset $(RESET_PORT) \
  --ours $(CLOCK_GATE_PORTS) --blackbox $(CLOCK_GATE_CELL) --empty-blackboxes \
  $(addprefix --ours ,$(RAM_MODELS)) $(addprefix --blackbox ,$(RAM_MACROS))

# Lint for synthesis: top, parameter assignments, file list
elab_run = $(SYN) lint --top $(1) $(ELAB_FLAGS) $(addprefix -G ,$(2)) -F $(3)

# Slow corner, standard cells first because the first file sets the time unit
SYN_CELL_LIBS ?= \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACRO_LIBS ?= $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(RAM_MACROS)))
SYN_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_EFFORT ?= medium
SYN_THREADS ?= 4

# Synthesize a unit: top, parameter assignments, file list, SDC, output folder
synth_run = SYN_TOP='$(1)' SYN_PARAMS='$(2)' SYN_FILELIST='$(3)' SYN_SDC='$(4)' \
  SYN_OUT='$(5)' SYN_LIBS='$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)' \
  SYN_DONT_USE='$(SYN_DONT_USE)' SYN_EFFORT='$(SYN_EFFORT)' SYN_THREADS='$(SYN_THREADS)' \
  $(SYN) tools/synth.tcl

# Tool versions, for logs
tool_versions = $(SIM) --version; $(SYN) --version
