# Castlebar-SCL layout on ASAP7

# Design and build, cb_top small by default (CB_TOP=cb_pe CB_BUILD=default for one unit)
CB_TOP ?= cb_top
CB_BUILD ?= small
CB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = $(CB_TOP)
export DESIGN_NICKNAME = $(CB_TOP)_$(CB_BUILD)

# Sources from the synthesis file list
CB_RTL_FILES := $(shell sed -e 's:\s*//.*$$::' -e '/^\s*$$/d' -e '/^+incdir+/d' $(CB_ROOT)/rtl/cb.f)
export VERILOG_FILES = $(addprefix $(CB_ROOT)/rtl/,$(CB_RTL_FILES))
export VERILOG_INCLUDE_DIRS = $(CB_ROOT)/rtl/include
export SYNTH_HDL_FRONTEND = slang

# Parameters of the two shipped builds
CB_PARAMS_small = NUM_CORES 1 SLOT_UNITS 64 ROB_ENTRIES 4
CB_PARAMS_large = NUM_CORES 4 SLOT_UNITS 144 ROB_ENTRIES 16
CB_PARAMS_default =

# Per-unit settings
include $(CB_ROOT)/syn/pnr_units.mk

# Take a unit's own parameters for any build but default
ifeq ($(CB_TOP),cb_top)
export VERILOG_TOP_PARAMS = $(CB_PARAMS_$(CB_BUILD))
else ifeq ($(CB_BUILD),default)
export VERILOG_TOP_PARAMS =
else ifneq ($(PNR_PARAMS_$(CB_BUILD)_$(CB_TOP)),)
export VERILOG_TOP_PARAMS = $(subst =, ,$(PNR_PARAMS_$(CB_BUILD)_$(CB_TOP)))
else
$(error $(CB_TOP) has no parameters for build $(CB_BUILD) in syn/pnr_units.mk)
endif

# Constraints, the same file as synthesis, which reads the design's name
export SDC_FILE = $(CB_ROOT)/syn/cb.sdc
export CB_DESIGN = $(CB_TOP)

# RAM macros behind cb_ram_sp and cb_ram_1r1w
CB_MACROS = fakeram_256x128 fakeram7_256x32 fakeregfile_64x64
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,$(addsuffix .lef,$(CB_MACROS)))
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/,$(addsuffix .lib,$(CB_MACROS)))
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for optimization, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan, with a unit's own utilization where it has one
ifneq ($(PNR_UTILIZATION_$(CB_TOP)),)
export CORE_UTILIZATION = $(PNR_UTILIZATION_$(CB_TOP))
endif
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Repair margins in ps, for the flow's setup and hold repair and the second hold repair.
# Routing takes a few ps of the slack that repair builds, so repair aims above zero.
ifneq ($(PNR_SETUP_MARGIN_$(CB_TOP)),)
export SETUP_SLACK_MARGIN = $(PNR_SETUP_MARGIN_$(CB_TOP))
endif
ifneq ($(PNR_HOLD_MARGIN_$(CB_TOP)),)
export HOLD_SLACK_MARGIN = $(PNR_HOLD_MARGIN_$(CB_TOP))
endif
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 8

# Second hold repair after the clock tree, with buffers up to this share of the cells
export CB_HOLD_BUFFER_PERCENT ?= 60
export POST_CTS_TCL = $(CB_ROOT)/syn/pnr_hold.tcl

# Sign-off figures per corner after the final report
export POST_FINAL_REPORT_TCL = $(CB_ROOT)/syn/pnr_signoff.tcl

# Arrays of 4,096 bits or less stay in flops, larger ones are macros
export SYNTH_MEMORY_MAX_BITS = 4096
