# Gate-level simulation options

NETLIST_SIM_THREADS ?= 2

# Run a netlist or cell model without timing: file list, top, seed, extra files and
# options, cell model files (modules taken only where instantiated), modules that start
# from random contents (none: from X)
netlist_sim_run = $(SIM) sim $(SIM_FLAGS) -nospecify \
  --threads $(NETLIST_SIM_THREADS) --build-threads $(NETLIST_SIM_THREADS) \
  $(if $(strip $(6)),$(call sim_random_init,$(3),$(6))) \
  $(addprefix -v ,$(5)) -F $(1) $(4) --top $(2) --seed $(3)
