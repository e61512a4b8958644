# Layout and equivalence of the units

ROUTER ?= /usr/local/bin/laypnr
EQ ?= eqcheck
PNR_UNITS ?= cb_csr cb_llr_in cb_tbl cb_out cb_quant cb_sched cb_rrec
PNR_BUILD ?= default
PNR_CORES ?= 2
EQ_WALL_S ?= 1800

# Largest flat design that eqcheck takes, 2^27 unless a unit needs more (2^30 at most).
# The reference of cb_path with the UCI logic is 187,266,729 by its count, so it gets 2^28.
EQ_MAX_SIZE_cb_path = 268435456
EQ_MAX_SIZE ?= $(or $(EQ_MAX_SIZE_$(PNR_UNIT)),134217728)

# Memory cap of eqcheck in GB, none unless given. On a shared machine the check of
# cb_path at 2^28 grew past 15 GB, so give a cap there to end it without an answer.
EQ_RSS_GB ?=

PNR_ROOT = $(abspath $(BUILD_DIR))/pnr
PNR_CONFIG = $(abspath syn/config.mk)

# Parameters of a unit's build: unit, build. The default build has none, cb_top takes those
# of its shipped builds, and another unit its own from syn/pnr_units.mk.
pnr_params_of = $(strip $(if $(filter default,$(2)),,\
  $(if $(filter cb_top,$(1)),$(PARAMS_$(2)),$(PNR_PARAMS_$(2)_$(1)))))

# Units of PNR_UNITS that have no parameters for PNR_BUILD
pnr_missing = $(strip $(if $(filter-out default,$(PNR_BUILD)),\
  $(foreach unit,$(PNR_UNITS),$(if $(call pnr_params_of,$(unit),$(PNR_BUILD)),,$(unit)))))

# Layout folder and summary entry of a unit's build, the default build in the unit's name
pnr_folder = $(1)$(if $(filter-out default,$(2)),_$(2))
pnr_summary = $(PNR_ROOT)/summary$(if $(filter-out default,$(PNR_BUILD)),_$(PNR_BUILD)).txt

pnr_params = $(call pnr_params_of,$(PNR_UNIT),$(PNR_BUILD))
pnr_dir = $(PNR_ROOT)/$(call pnr_folder,$(PNR_UNIT),$(PNR_BUILD))
pnr_nickname = $(PNR_UNIT)_$(PNR_BUILD)
pnr_results = $(pnr_dir)/results/asap7/$(pnr_nickname)/base
pnr_netlist = $(abspath $(BUILD_DIR))/synth/$(pnr_nickname)/$(PNR_UNIT).v
pnr_eq = $(pnr_dir)/eq

# Findings that leave an x in the reference
EQ_X_FINDINGS = ^(x|undriven|full_case|parallel_case)[[:space:]]

.PHONY: pnr pnr-unit pnr-synth pnr-layout pnr-equivalence

# Every unit in turn, one layout at a time, then the summary
pnr: tools-check
	@if [ -n "$(pnr_missing)" ]; then \
	  echo "error: no $(PNR_BUILD) build in syn/pnr_units.mk for $(pnr_missing)" >&2; exit 1; \
	fi
	@mkdir -p $(PNR_ROOT)
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  echo "pnr: unit $$unit"; \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	echo "pnr: summary"; \
	$(PYTHON) syn/pnr_check.py --summary $(PNR_ROOT) $(addsuffix :$(PNR_BUILD),$(PNR_UNITS)) \
	  | tee $(pnr_summary); \
	test $${PIPESTATUS[0]} -eq 0 || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: FAILED, see the table above" >&2; fi; \
	exit $$status

# Stop on a unit without parameters for the build
pnr_build_check = @test "$(PNR_BUILD)" = default -o -n "$(pnr_params)" \
  || { echo "error: no $(PNR_BUILD) build of $(PNR_UNIT) in syn/pnr_units.mk" >&2; exit 1; }

# One unit: synthesis, layout and its check, then equivalence of the routed netlist
pnr-unit:
	@test -n "$(PNR_UNIT)" || { echo "error: set PNR_UNIT" >&2; exit 1; }
	$(pnr_build_check)
	@rm -rf $(pnr_dir)
	@mkdir -p $(pnr_eq)/in
	@status=0; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-synth \
	  || { echo "fail synthesis" > $(pnr_dir)/equivalence.txt; exit 1; }; \
	synthesized=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-layout || status=1; \
	routed=$$(date +%s); \
	if [ -f $(pnr_results)/6_final.v ]; then \
	  $(MAKE) --no-print-directory pnr-equivalence || status=1; \
	else \
	  echo "pnr: $(PNR_UNIT) has no routed netlist, so equivalence fails" >&2; \
	  echo "fail no routed netlist" > $(pnr_dir)/equivalence.txt; \
	  status=1; \
	fi; \
	checked=$$(date +%s); \
	echo "$$((synthesized - start))/$$((routed - synthesized))/$$((checked - routed))" > $(pnr_dir)/time.txt; \
	echo "pnr: $(PNR_UNIT) took $$(cat $(pnr_dir)/time.txt) s (synthesis/layout/equivalence)"; \
	exit $$status

# Synthesis with the inner stages kept for the equivalence checker
pnr-synth:
	@test -n "$(PNR_UNIT)" || { echo "error: set PNR_UNIT" >&2; exit 1; }
	$(pnr_build_check)
	@echo "pnr: $(PNR_UNIT) synthesis ($(PNR_BUILD)$(if $(pnr_params),: $(pnr_params)))"
	@mkdir -p $(pnr_eq)
	@SYN_STAGES=$(pnr_eq)/stages $(MAKE) --no-print-directory synth \
	  TOP=$(PNR_UNIT) SYNTH_BUILD=$(PNR_BUILD) PARAMS_$(PNR_BUILD)="$(pnr_params)" \
	  SYN_THREADS=$(PNR_CORES) > $(pnr_dir)/synth.log 2>&1 \
	  || { tail -20 $(pnr_dir)/synth.log >&2; exit 1; }
	@grep -h "FLOW-040" $(pnr_dir)/synth.log || true

# The flow from the synthesized netlist, with make told that its synthesis is done
pnr-layout:
	@echo "pnr: $(PNR_UNIT) layout in $(pnr_dir)"
	@mkdir -p $(pnr_results)
	@cp -p $(pnr_netlist) $(pnr_results)/1_2_yosys.v
	@cp -p $(abspath $(SDC)) $(pnr_results)/1_2_yosys.sdc
	@cd $(pnr_dir) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(pnr_dir) \
	  CB_TOP=$(PNR_UNIT) CB_BUILD=$(PNR_BUILD) \
	  SYNTH_NETLIST_FILES=$(pnr_netlist) OPENROAD_EXE=$(ROUTER) NUM_CORES=$(PNR_CORES) \
	  -o $(pnr_results)/1_2_yosys.v -o $(pnr_results)/1_2_yosys.sdc \
	  > $(pnr_dir)/flow.log 2>&1 \
	  || { tail -30 $(pnr_dir)/flow.log >&2; echo "pnr: $(PNR_UNIT) layout flow failed" >&2; \
	       $(PYTHON) $(CURDIR)/syn/pnr_check.py --work $(pnr_dir) --nickname $(pnr_nickname) || true; exit 1; }
	@echo "pnr: $(PNR_UNIT) checking the final reports"
	@$(PYTHON) syn/pnr_check.py --work $(pnr_dir) --nickname $(pnr_nickname)

# Equivalence of the routed netlist with the RTL, run in its own real folder
pnr-equivalence:
	$(pnr_build_check)
	@echo "pnr: $(PNR_UNIT) equivalence of the routed netlist"
	@rm -f $(pnr_dir)/equivalence.txt
	@$(SYN) ref --top $(PNR_UNIT) $(addprefix -G ,$(pnr_params)) \
	  $(addprefix --lib ,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)) \
	  --findings $(pnr_eq)/in/findings.txt -o $(pnr_eq)/in/ref.v -F $(RTL_LIST) \
	  > $(pnr_eq)/ref.log 2>&1 || { tail -20 $(pnr_eq)/ref.log >&2; echo "fail reference" > $(pnr_dir)/equivalence.txt; exit 1; }
	@cp $(pnr_results)/6_final.v $(pnr_eq)/in/net.v
	@if grep -Eq '$(EQ_X_FINDINGS)' $(pnr_eq)/in/findings.txt; then x_rule=dont_care; else x_rule=free; fi; \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_UNIT)'"; \
	  echo "verilog_design2_top: '$(PNR_UNIT)'"; \
	  echo "liberty_files: [$$(printf "'%s', " $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) | sed 's/, $$//')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$x_rule"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['$(CLOCK_PORT)']"; \
	  echo "hints: ['stages']"; \
	  echo "budget_wall_s: $(EQ_WALL_S)"; \
	  echo "max_size: $(EQ_MAX_SIZE)"; \
	  if [ -n "$(EQ_RSS_GB)" ]; then echo "budget_rss_gb: $(EQ_RSS_GB)"; fi; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eq.log'"; \
	} > $(pnr_eq)/job.yaml; \
	echo "pnr: $(PNR_UNIT) job file $(pnr_eq)/job.yaml (golden_x: $$x_rule)"
	@cd $(pnr_eq) && rc=0 && $(EQ) --config job.yaml > run.log 2>&1 || rc=$$?; \
	grep -h "Verdict" run.log || tail -5 run.log; \
	if [ $$rc -eq 0 ]; then \
	  echo "pass" > $(pnr_dir)/equivalence.txt; \
	  echo "pnr: $(PNR_UNIT) routed netlist equivalent to the RTL"; \
	else \
	  echo "fail exit $$rc" > $(pnr_dir)/equivalence.txt; \
	  echo "pnr: $(PNR_UNIT) equivalence FAILED (exit $$rc)" >&2; \
	  exit 1; \
	fi

# Equivalence of a unit's synthesized netlist with the RTL of another file list, for a
# change that must keep every cycle: make eq-rtl EQ_UNIT=cb_sched EQ_GOLDEN_LIST=old/rtl/cb.f
EQ_UNIT ?=
EQ_BUILD ?= default
EQ_GOLDEN_LIST ?= $(RTL_LIST)
EQ_RTL_RESET ?=
eq_rtl_dir = $(abspath $(BUILD_DIR))/eq/$(EQ_UNIT)_$(EQ_BUILD)
eq_rtl_netlist = $(abspath $(BUILD_DIR))/synth/$(EQ_UNIT)_$(EQ_BUILD)/$(EQ_UNIT).v

.PHONY: eq-rtl

eq-rtl: tools-check
	@test -n "$(EQ_UNIT)" || { echo "error: set EQ_UNIT" >&2; exit 1; }
	@test -f "$(EQ_GOLDEN_LIST)" || { echo "error: no file list $(EQ_GOLDEN_LIST)" >&2; exit 1; }
	@rm -rf $(eq_rtl_dir)
	@mkdir -p $(eq_rtl_dir)/in
	@echo "eq-rtl: $(EQ_UNIT) ($(EQ_BUILD)) synthesis of $(RTL_LIST)"
	@SYN_STAGES=$(eq_rtl_dir)/stages $(MAKE) --no-print-directory synth \
	  TOP=$(EQ_UNIT) SYNTH_BUILD=$(EQ_BUILD) SYN_THREADS=$(PNR_CORES) > $(eq_rtl_dir)/synth.log 2>&1 \
	  || { tail -20 $(eq_rtl_dir)/synth.log >&2; echo "eq-rtl: $(EQ_UNIT) synthesis FAILED" >&2; exit 1; }
	@cp $(eq_rtl_netlist) $(eq_rtl_dir)/in/net.v
	@echo "eq-rtl: $(EQ_UNIT) reference from $(EQ_GOLDEN_LIST)"
	@$(SYN) ref --top $(EQ_UNIT) $(addprefix -G ,$(PARAMS_$(EQ_BUILD))) \
	  $(addprefix --lib ,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)) \
	  --findings $(eq_rtl_dir)/in/findings.txt -o $(eq_rtl_dir)/in/ref.v -F $(EQ_GOLDEN_LIST) \
	  > $(eq_rtl_dir)/ref.log 2>&1 \
	  || { tail -20 $(eq_rtl_dir)/ref.log >&2; echo "eq-rtl: $(EQ_UNIT) reference FAILED" >&2; exit 1; }
	@if grep -Eq '$(EQ_X_FINDINGS)' $(eq_rtl_dir)/in/findings.txt; then x_rule=dont_care; else x_rule=free; fi; \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(EQ_UNIT)'"; \
	  echo "verilog_design2_top: '$(EQ_UNIT)'"; \
	  echo "liberty_files: [$$(printf "'%s', " $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) | sed 's/, $$//')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$x_rule"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['$(CLOCK_PORT)']"; \
	  if [ -n "$(EQ_RTL_RESET)" ]; then echo "reset: {$(RESET_PORT): 0}"; echo "reset_cycles: 1"; fi; \
	  echo "hints: ['stages']"; \
	  echo "budget_wall_s: $(EQ_WALL_S)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eq.log'"; \
	} > $(eq_rtl_dir)/job.yaml; \
	echo "eq-rtl: $(EQ_UNIT) job file $(eq_rtl_dir)/job.yaml (golden_x: $$x_rule)"
	@cd $(eq_rtl_dir) && rc=0 && $(EQ) --config job.yaml > run.log 2>&1 || rc=$$?; \
	grep -h "Verdict" run.log || tail -5 run.log; \
	if [ $$rc -eq 0 ]; then \
	  echo "eq-rtl: $(EQ_UNIT) ($(EQ_BUILD)) netlist of $(RTL_LIST) equivalent to $(EQ_GOLDEN_LIST)"; \
	else \
	  echo "eq-rtl: $(EQ_UNIT) ($(EQ_BUILD)) equivalence FAILED (exit $$rc)" >&2; \
	  exit 1; \
	fi
