# Gate-level simulation with the ASAP7 cell models

NETLIST_DIR := dv/netlist
NETLIST_BUILD := $(BUILD_DIR)/netlist

# Cell models of the kit, read in place
ASAP7_CELL_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_SEQ_MODELS := $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
ASAP7_CELL_MODELS := $(addprefix $(ASAP7_CELL_MODEL_DIR)/, \
  asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  empty.v) $(ASAP7_SEQ_MODELS)

# Fail on a missing kit file: files
netlist_need = for file in $(1); do \
    test -f $$file || { echo "error: $$file not found" >&2; exit 1; }; \
  done

# Simulation list of the RTL with the synthesis view of the clock-gate wrapper
NETLIST_GATE_LIST := $(NETLIST_BUILD)/cb_sim_gate_cell.f
NETLIST_GATE_WRAPPER := $(abspath $(NETLIST_DIR)/cb_clock_gate_cell.sv)

$(NETLIST_GATE_LIST): rtl/cb.f rtl/cb_sim.f
	@mkdir -p $(@D)
	@echo "+incdir+$(CURDIR)/rtl" > $@.tmp
	@sed -E -e '/^\s*(\/\/.*)?$$/d' -e 's:^[+]incdir[+]:&$(CURDIR)/rtl/:' \
	  -e 's:^common/cb_clock_gate[.]sv$$:$(NETLIST_GATE_WRAPPER):' \
	  -e '/^[+\/]/!s:^:$(CURDIR)/rtl/:' rtl/cb.f >> $@.tmp
	@sed -E -e '/^\s*(\/\/.*)?$$/d' -e '/^-F /d' -e 's:^:$(CURDIR)/rtl/:' rtl/cb_sim.f >> $@.tmp
	@grep -qx '$(NETLIST_GATE_WRAPPER)' $@.tmp \
	  || { echo "error: common/cb_clock_gate.sv is not listed in rtl/cb.f" >&2; exit 1; }
	@mv $@.tmp $@
