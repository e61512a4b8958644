# Decoder core against the bit-exact model

CORE_TB := dv/tb/core
CORE_BUILD := $(BUILD_DIR)/model/core
CORE_DPI := $(CORE_TB)/cb_core_dpi.cpp $(CBM_SOURCES)
CORE_DPI_FLAGS := -I$(CBM_DIR)
CORE_DPI_LIB := $(DPI_BUILD)/libcb_core_dpi.so
CORE_SIM_DPI = $(call sim_dpi_lib,$(CORE_DPI_LIB))
CORE_PAIRS ?= 300
CORE_UCI_PAIRS ?= 100
CORE_LONG_PAIRS ?= 3000
CORE_LONG_SEEDS ?= 11 12 13 14
CORE_BUDGET ?= 1500
CORE_RANDOM = $(call random_start,cb_core)
CORE_SLICE_RANDOM = $(call random_start,cb_core_slice)

core_cases = $(CORE_BUILD)/cases_$(1)_$(2)_$(CORE_UCI_PAIRS).txt

$(CORE_BUILD)/cases_%.txt: $(CORE_TB)/gen_core_cases.py $(CORE_TB)/uci_cases.py $(CBM_DIR)/test_cbm.py \
  dv/gen/cb_frames.py
	@mkdir -p $(dir $@)
	$(PYTHON) $< --seed $(word 1,$(subst _, ,$*)) --pairs $(word 2,$(subst _, ,$*)) \
	  --uci-pairs $(word 3,$(subst _, ,$*)) --output $@

$(eval $(call cbm_dpi_lib,$(CORE_DPI_LIB),$(CORE_TB)/cb_core_dpi.cpp))

# One line a result, for comparing two runs pair by pair: a file name
CORE_RESULTS ?=
core_results = $(if $(CORE_RESULTS),+result_log=$(CORE_RESULTS))

# Run the testbench in the simulator: seed, pair count, extra plusargs
core_sim = $(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(1),$(CORE_SIM_DPI) \
  +cases=$(call core_cases,$(1),$(2)) +budget=$(CORE_BUDGET) $(3) $(core_results),$(CORE_RANDOM))

.PHONY: core-test core-saved core-long core-verilator core-kill core-slice core-slice-icg

# Expected results of the core-test sequence from the model alone, without the simulator:
# CORE_DRY_CASES names another case file
CORE_DRY := $(CORE_BUILD)/cb_core_dry
CORE_DRY_CASES ?= $(call core_cases,$(SEED),$(CORE_PAIRS))

$(CORE_DRY): $(CORE_TB)/cb_core_dry.cpp $(CORE_TB)/cb_core_dpi.cpp $(CBM_SOURCES) $(CBM_HEADERS)
	@mkdir -p $(dir $@)
	g++ $(CBM_CXXFLAGS) $(CORE_DPI_FLAGS) -o $@ $(CORE_TB)/cb_core_dry.cpp $(CORE_DPI)

.PHONY: core-dry

core-dry: $(CORE_DRY) $(CORE_DRY_CASES)
	@echo "test: expected results of $(CORE_DRY_CASES) from the model"
	$(CORE_DRY) $(CORE_DRY_CASES)

# A few hundred pairs, under two minutes
core-test: $(call core_cases,$(SEED),$(CORE_PAIRS)) $(CORE_DPI_LIB)
	@echo "test: cb_core against the model, seed $(SEED), $(CORE_PAIRS) pairs"
	$(call core_sim,$(SEED),$(CORE_PAIRS),)

# The same pairs with a third of them killed at random points
CORE_KILL_PERCENT ?= 35

core-kill: $(call core_cases,$(SEED),$(CORE_PAIRS)) $(CORE_DPI_LIB)
	@echo "test: cb_core with kills, seed $(SEED), $(CORE_PAIRS) pairs, $(CORE_KILL_PERCENT)% killed"
	$(call core_sim,$(SEED),$(CORE_PAIRS),+kill_percent=$(CORE_KILL_PERCENT))

# The core slice with its online bit driven in phases, some kills and a few resets
CORE_SLICE_RESETS ?= 4

core-slice: $(call core_cases,$(SEED),$(CORE_PAIRS)) $(CORE_DPI_LIB)
	@echo "test: cb_core_slice drain and wake, seed $(SEED), $(CORE_PAIRS) pairs"
	$(call sim_run,$(CORE_TB)/cb_core_slice_tb.f,cb_core_tb,$(SEED),$(CORE_SIM_DPI) \
	  +cases=$(call core_cases,$(SEED),$(CORE_PAIRS)) +budget=$(CORE_BUDGET) \
	  +kill_percent=10 +resets=$(CORE_SLICE_RESETS),$(CORE_SLICE_RANDOM))

# The same run with the kit's own model of the clock-gate cell behind cb_clock_gate, on the DCI
# pairs alone to keep its time
CORE_ICG_CASES = $(CORE_BUILD)/cases_$(SEED)_$(CORE_PAIRS)_-1.txt

core-slice-icg: $(CORE_ICG_CASES) $(NETLIST_GATE_LIST) $(CORE_DPI_LIB)
	@echo "test: cb_core_slice with the ASAP7 clock-gate cell model, seed $(SEED), $(CORE_PAIRS) pairs"
	@$(call netlist_need,$(ASAP7_SEQ_MODELS))
	$(call netlist_sim_run,$(NETLIST_GATE_LIST),cb_core_tb,$(SEED),+incdir+$(CORE_TB) \
	  $(CORE_TB)/cb_core_slice_tb.sv $(CORE_SIM_DPI) \
	  +cases=$(CORE_ICG_CASES) +budget=$(CORE_BUDGET) \
	  +kill_percent=10 +resets=$(CORE_SLICE_RESETS),$(ASAP7_SEQ_MODELS),$(CORE_SLICE_RANDOM))

TESTS += core-slice-icg

# Pair sequences kept from earlier failures
CORE_SAVED := $(wildcard dv/tests/cases/core_*.txt)

core-saved: $(CORE_DPI_LIB)
	@set -e; for cases in $(CORE_SAVED); do \
	  echo "test: cb_core on $$cases"; \
	  $(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(SEED),$(CORE_SIM_DPI) \
	    +cases=$$cases +budget=$(CORE_BUDGET),$(CORE_RANDOM)); \
	done

# Thousands of pairs on fixed seeds, with every read latency
core-long: $(foreach seed,$(CORE_LONG_SEEDS),$(call core_cases,$(seed),$(CORE_LONG_PAIRS))) $(CORE_DPI_LIB)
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

# AWGN frames at the accuracy points, compared with the model
CORE_AGREE_BUILD := $(CORE_BUILD)/agree
CORE_AGREE_FRAMES ?= 2000
CORE_AGREE_SMOKE_FRAMES ?= 50
CORE_AGREE_SEED ?= 1
CORE_AGREE_JOBS ?= $(shell nproc)

# AL/A/index bits/Es-N0 in dB, each the float decoder's 1% point from the sweeps plus the
# measured gap. With the 4-bit index the points sit within 0.24 dB of the bit-exact model's
# 1% block-error point. With the 3-bit index they sit 0.14 to 1.26 dB above it, where the
# model fails 0 to 10 frames in 2,000.
CORE_AGREE_POINTS := \
  2/12/4/-3.00 2/140/4/4.90 4/12/4/-6.21 4/140/4/0.79 8/12/4/-9.19 8/140/4/-2.32 \
  2/12/3/-2.24 2/140/3/5.29 4/12/3/-4.95 4/140/3/1.45 8/12/3/-8.07 8/140/3/-0.97

# Segments at N = 1,024 with the ib4 and the ib3 sets: K_r = 65 (A = 54, E = 1,024), K_r = 500
# (A = 489, E = 1,000) and both segments of A = 1,706 (E = 2,048, K_r = 864), each at the
# bit-exact model's 1% codeword-error point of make sweep-uci-1024 for that index width
CORE_AGREE_N1024_POINTS := \
  54/1024/4/-7.27 489/1000/4/1.92 1706/2048/4/6.10 54/1024/3/-7.15 489/1000/3/2.15 1706/2048/3/6.20

# UCI codewords, A/E/index bits/Es-N0 in dB, the three codes of sweep-uci: a parity-check code
# at N = 64, a CRC11 code at N = 512, and a codeword of two segments (A_s = 201 with the filler,
# E_r = 575, N = 512), each segment counted on its own. Each Es/N0 is the bit-exact model's 1%
# codeword-error point for that code and index width, taken as the float decoder's 1% point
# from sweep-uci plus the measured gap.
CORE_AGREE_UCI_POINTS := \
  16/72/4/-0.17 200/500/4/1.18 401/1151/4/0.73 16/72/3/0.10 200/500/3/1.43 401/1151/3/1.08 \
  $(CORE_AGREE_N1024_POINTS)

# The short run takes one index width a code, which keeps its simulation at 200 segments
CORE_AGREE_UCI_SMOKE_POINTS := \
  $(filter 16/72/4/% 200/500/4/% 401/1151/3/%,$(CORE_AGREE_UCI_POINTS))

agree_word = $(word $(2),$(subst /, ,$(1)))
agree_name = al$(call agree_word,$(1),1)_a$(call agree_word,$(1),2)_ib$(call agree_word,$(1),3)
agree_uci_name = uci_a$(call agree_word,$(1),1)_e$(call agree_word,$(1),2)_ib$(call agree_word,$(1),3)

# Generate and simulate one case file, keeping the exit status in its log: name, frames,
# generator option with its points
define core_agree_rule
.PHONY: core-agree-run-$(1)
core-agree-run-$(1): $(CORE_DPI_LIB)
	@mkdir -p $(dir $(CORE_AGREE_BUILD)/$(1))
	@rm -f $(CORE_AGREE_BUILD)/$(1).log
	@$(PYTHON) $(CORE_TB)/gen_core_cases.py --seed $(CORE_AGREE_SEED) --pairs $(2) \
	  --output $(CORE_AGREE_BUILD)/$(1).txt $(3)
	@echo "agree: simulating $(1)"
	@status=0; $(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(CORE_AGREE_SEED),$(CORE_SIM_DPI) \
	  +cases=$(CORE_AGREE_BUILD)/$(1).txt +budget=$(CORE_BUDGET),$(CORE_RANDOM)) \
	  > $(CORE_AGREE_BUILD)/$(1).log 2>&1 || status=$$$$?; \
	  echo "simulator exit status $$$$status" >> $(CORE_AGREE_BUILD)/$(1).log; \
	  echo "agree: $(1) finished with exit status $$$$status"
endef

# One simulation a point for the full run, and one for all DCI and one for all UCI points in
# the short run
CORE_AGREE_FULL := $(foreach point,$(CORE_AGREE_POINTS),full/$(call agree_name,$(point))) \
  $(foreach point,$(CORE_AGREE_UCI_POINTS),full/$(call agree_uci_name,$(point)))
$(foreach point,$(CORE_AGREE_POINTS),\
  $(eval $(call core_agree_rule,full/$(call agree_name,$(point)),$(CORE_AGREE_FRAMES),--accuracy $(point))))
$(foreach point,$(CORE_AGREE_UCI_POINTS),\
  $(eval $(call core_agree_rule,full/$(call agree_uci_name,$(point)),$(CORE_AGREE_FRAMES),\
    --uci-accuracy $(point))))
$(eval $(call core_agree_rule,smoke,$(CORE_AGREE_SMOKE_FRAMES),--accuracy $(CORE_AGREE_POINTS)))
$(eval $(call core_agree_rule,smoke-uci,$(CORE_AGREE_SMOKE_FRAMES),\
  --uci-accuracy $(CORE_AGREE_UCI_SMOKE_POINTS)))

# Names of the counted kinds: one a DCI point, one a UCI segment (codewords of two segments
# when A >= 1,013, or A >= 360 and E >= 1,088): UCI points
agree_names = \
  for point in $(CORE_AGREE_POINTS); do \
    echo $$point | awk -F/ '{ printf "al%s_a%s_ib%s %s\n", $$1, $$2, $$3, $$4 }'; \
  done; \
  for point in $(1); do \
    echo $$point | awk -F/ '{ name = sprintf("uci_a%s_e%s_ib%s", $$1, $$2, $$3); \
      if ($$1 >= 1013 || ($$1 >= 360 && $$2 >= 1088)) printf "%s_r0 %s\n%s_r1 %s\n", name, $$4, name, $$4; \
      else printf "%s %s\n", name, $$4 }'; \
  done

# Run the case files, then list each point and fail on a mismatch: frames, case files, UCI
# points
core_agree_run = \
  status=0; $(MAKE) --no-print-directory -k -j $(CORE_AGREE_JOBS) $(addprefix core-agree-run-,$(2)) \
    || status=1; \
  logs="$(addprefix $(CORE_AGREE_BUILD)/,$(addsuffix .log,$(2)))"; \
  for log in $$logs; do \
    grep -q '^simulator exit status 0$$' $$log 2>/dev/null && grep -q '^cb_core_tb: PASSED$$' $$log \
      || { echo "agree: $$log did not pass"; grep -m 20 -A 8 'MISMATCH\|FATAL\|ERROR\|Error' $$log || true; \
           status=1; }; \
  done; \
  printf '%-24s %8s %7s %11s %13s %12s  %s\n' point 'Es/N0 dB' frames mismatches 'model errors' \
    'core errors' result; \
  while read -r name es_n0; do \
    line=$$(cat $$logs 2>/dev/null | sed -n "s/^cbm_tb: $$name: \([0-9]*\) frames, \([0-9]*\) mismatches, block errors model \([0-9]*\) .*, core \([0-9]*\)$$/\1 \2 \3 \4/p"); \
    read -r frames mismatches model core <<< "$${line:-- - - -}"; \
    result=pass; \
    [ "$$frames" = $(1) ] && [ "$$mismatches" = 0 ] || { result=FAIL; status=1; }; \
    printf '%-24s %8s %7s %11s %13s %12s  %s\n' $$name $$es_n0 $$frames $$mismatches \
      $$model $$core $$result; \
  done < <($(call agree_names,$(3))); \
  [ $$status = 0 ] || { echo "agree: FAILED, logs in $(CORE_AGREE_BUILD)"; exit 1; }; \
  echo "agree: every result matches the model"

.PHONY: core-agree core-agree-smoke

# 2,000 frames at each of the 12 DCI accuracy points and each UCI segment of the 12 UCI points
core-agree: $(CORE_DPI_LIB)
	@echo "test: cb_core against the model at the accuracy points, $(CORE_AGREE_FRAMES) frames each"
	@$(call core_agree_run,$(CORE_AGREE_FRAMES),$(CORE_AGREE_FULL),\
	  $(CORE_AGREE_UCI_POINTS))

# 50 frames a point, under a minute
core-agree-smoke: $(CORE_DPI_LIB)
	@echo "test: cb_core against the model at the accuracy points, $(CORE_AGREE_SMOKE_FRAMES) frames each"
	@$(call core_agree_run,$(CORE_AGREE_SMOKE_FRAMES),smoke smoke-uci,\
	  $(CORE_AGREE_UCI_SMOKE_POINTS))

TESTS += core-test core-kill core-slice core-saved core-agree-smoke

# Noise-only candidates of code class 2 on the committed families, some of which a checkpoint
# must end
CORE_CHECKPOINT_PAIRS ?= 200

.PHONY: core-checkpoint

core-checkpoint: $(CORE_DPI_LIB)
	@echo "test: cb_core on noise-only class-2 candidates, seed $(SEED), $(CORE_CHECKPOINT_PAIRS) a family"
	@mkdir -p $(CORE_BUILD)/checkpoint
	$(PYTHON) $(CORE_TB)/gen_core_cases.py --seed $(SEED) --pairs $(CORE_CHECKPOINT_PAIRS) \
	  --checkpoint --output $(CORE_BUILD)/checkpoint/cases_$(SEED).txt
	$(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(SEED),$(CORE_SIM_DPI) \
	  +cases=$(CORE_BUILD)/checkpoint/cases_$(SEED).txt +budget=$(CORE_BUDGET),$(CORE_RANDOM))

TESTS += core-checkpoint

# One job of full decodes at AL 4, K = 164, alone and with a stopped pair after each decode.
# Fails when the stopped pairs make the job longer.
CORE_STOP_TIME_PAIRS ?= 12
CORE_STOP_TIME_BUILD := $(CORE_BUILD)/stop_time

.PHONY: core-stop-time

core-stop-time: $(CORE_DPI_LIB)
	@echo "test: cb_core job time with and without stopped pairs, $(CORE_STOP_TIME_PAIRS) decodes"
	@mkdir -p $(CORE_STOP_TIME_BUILD)
	@set -e; for job in decoded alternating; do \
	  $(PYTHON) $(CORE_TB)/gen_core_cases.py --seed $(SEED) --pairs $(CORE_STOP_TIME_PAIRS) \
	    --stop-time $$job --output $(CORE_STOP_TIME_BUILD)/$$job.txt; \
	  echo "stop-time: simulating the $$job job"; \
	  $(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(SEED),$(CORE_SIM_DPI) \
	    +cases=$(CORE_STOP_TIME_BUILD)/$$job.txt +budget=$(CORE_BUDGET) +grant_percent=100 \
	    +ready_percent=100 +stall_percent=0) > $(CORE_STOP_TIME_BUILD)/$$job.log 2>&1 \
	    || { echo "stop-time: the $$job job failed, log in $(CORE_STOP_TIME_BUILD)/$$job.log"; \
	         grep -m 20 -A 8 'MISMATCH\|FATAL\|ERROR\|Error' $(CORE_STOP_TIME_BUILD)/$$job.log; exit 1; }; \
	done; \
	decoded=$$(sed -n 's/^cb_core_tb: job time \([0-9]*\) cycles .*/\1/p' $(CORE_STOP_TIME_BUILD)/decoded.log); \
	alternating=$$(sed -n 's/^cb_core_tb: job time \([0-9]*\) cycles .*/\1/p' $(CORE_STOP_TIME_BUILD)/alternating.log); \
	stopped=$$(sed -n 's/^cb_core_tb: \([0-9]*\) stopped results.*/\1/p' $(CORE_STOP_TIME_BUILD)/alternating.log); \
	[ -n "$$decoded" ] && [ -n "$$alternating" ] && [ "$$stopped" = $(CORE_STOP_TIME_PAIRS) ] \
	  || { echo "stop-time: no job time or too few stopped pairs ($${stopped:-none}) in the logs"; exit 1; }; \
	echo "stop-time: $(CORE_STOP_TIME_PAIRS) decodes alone take $$decoded cycles"; \
	echo "stop-time: the same decodes with $$stopped stopped pairs between them take $$alternating cycles"; \
	[ $$alternating -le $$decoded ] || { echo "stop-time: FAILED, the stopped pairs add cycles"; exit 1; }; \
	echo "stop-time: passed"

# Decoder cycles at L = 8 of UCI codes and of the DCI code at N = 512, K = 164, one noiseless
# decode at a time, and the front end's LLRs a cycle. Fails when the DCI decode leaves
# CORE_DCI_CYCLES.
CORE_MEASURE_PAIRS ?= 6
CORE_DCI_CYCLES ?= 579
CORE_MEASURE_BUILD := $(CORE_BUILD)/measure

.PHONY: core-uci-measure

core-uci-measure: $(CORE_DPI_LIB)
	@echo "test: cb_core decoder cycles and front-end rate, $(CORE_MEASURE_PAIRS) decodes a code"
	@mkdir -p $(CORE_MEASURE_BUILD)
	@$(PYTHON) $(CORE_TB)/gen_core_cases.py --seed $(SEED) --pairs $(CORE_MEASURE_PAIRS) --measure \
	  --output $(CORE_MEASURE_BUILD)/cases.txt
	@echo "measure: simulating"
	@$(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(SEED),$(CORE_SIM_DPI) \
	  +cases=$(CORE_MEASURE_BUILD)/cases.txt +budget=$(CORE_BUDGET) +grant_percent=100 \
	  +ready_percent=100 +stall_percent=0,$(CORE_RANDOM)) > $(CORE_MEASURE_BUILD)/sim.log 2>&1 \
	  || { echo "measure: the simulation failed, log in $(CORE_MEASURE_BUILD)/sim.log"; \
	       grep -m 20 -A 8 'MISMATCH\|FATAL\|ERROR\|Error' $(CORE_MEASURE_BUILD)/sim.log; exit 1; }
	@printf '%-28s %6s %12s %12s %8s %14s %14s\n' code pairs 'mean cycles' 'worst cycles' 'E_r' \
	  'LLRs/cycle gd' 'LLRs/cycle ds'
	@status=0; for code in $$(sed -n 's/^cbm_tb: cycles of measure-\([^ ]*\) decodes: .*/\1/p' \
	    $(CORE_MEASURE_BUILD)/sim.log); do \
	  read -r pairs mean worst <<< "$$(sed -n "s/^cbm_tb: cycles of measure-$$code decodes: \([0-9]*\) pairs, mean \([0-9]*\), worst \([0-9]*\)$$/\1 \2 \3/p" $(CORE_MEASURE_BUILD)/sim.log)"; \
	  read -r fpairs llrs gd ds <<< "$$(sed -n "s/^cbm_tb: front end of measure-$$code decodes: \([0-9]*\) pairs, \([0-9]*\) LLRs, .*(\([0-9.]*\) LLRs a cycle), .*(\([0-9.]*\) LLRs a cycle)$$/\1 \2 \3 \4/p" $(CORE_MEASURE_BUILD)/sim.log)"; \
	  printf '%-28s %6s %12s %12s %8s %14s %14s\n' $$code $$pairs $$mean $$worst \
	    $$(( $${llrs:-0} / ($${fpairs:-1} > 0 ? $${fpairs:-1} : 1) )) $${gd:--} $${ds:--}; \
	  if [ "$${code#dci-n512-k164}" != "$$code" ] && [ "$$worst" != $(CORE_DCI_CYCLES) ]; then \
	    echo "measure: the DCI decode at N = 512, K = 164, L = 8 takes $$worst cycles, not $(CORE_DCI_CYCLES)"; \
	    status=1; \
	  fi; \
	done; \
	grep -q '^cb_core_tb: PASSED$$' $(CORE_MEASURE_BUILD)/sim.log || { echo "measure: no pass line"; status=1; }; \
	grep -q '^cbm_tb: cycles of measure-dci-n512-k164' $(CORE_MEASURE_BUILD)/sim.log \
	  || { echo "measure: no DCI decode measured"; status=1; }; \
	[ $$status = 0 ] || { echo "measure: FAILED, log in $(CORE_MEASURE_BUILD)/sim.log"; exit 1; }; \
	echo "measure: every result matches the model, gd is to the gather's done, ds to the decode start"

# Segments at N = 1,024: the short sequence in CI, the full one with CORE_N1024_PAIRS random
# codewords, once as it is and once with kills, outside it
CORE_N1024_BUILD := $(CORE_BUILD)/n1024
CORE_N1024_PAIRS ?= 100
CORE_N1024_GEN := $(CORE_TB)/gen_core_cases.py $(CORE_TB)/uci_cases.py dv/gen/cb_frames.py

$(CORE_N1024_BUILD)/short_%.txt: $(CORE_N1024_GEN)
	@mkdir -p $(dir $@)
	$(PYTHON) $< --seed $* --n1024 short --output $@

$(CORE_N1024_BUILD)/full_%_$(CORE_N1024_PAIRS).txt: $(CORE_N1024_GEN)
	@mkdir -p $(dir $@)
	$(PYTHON) $< --seed $* --n1024 full --pairs $(CORE_N1024_PAIRS) --output $@

core_n1024_sim = $(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(SEED),$(CORE_SIM_DPI) \
  +cases=$(1) +budget=$(CORE_BUDGET) $(2) $(core_results),$(CORE_RANDOM))

.PHONY: core-n1024 core-n1024-long core-n1024-measure

core-n1024: $(CORE_N1024_BUILD)/short_$(SEED).txt $(CORE_DPI_LIB)
	@echo "test: cb_core on segments at N = 1024 and the two-beat hand-over, seed $(SEED)"
	$(call core_n1024_sim,$<,)

core-n1024-long: $(CORE_N1024_BUILD)/full_$(SEED)_$(CORE_N1024_PAIRS).txt $(CORE_DPI_LIB)
	@echo "test: cb_core on the full N = 1024 sequence, seed $(SEED), $(CORE_N1024_PAIRS) random pairs"
	$(call core_n1024_sim,$<,)
	@echo "test: the same sequence with $(CORE_KILL_PERCENT)% of the pairs killed"
	$(call core_n1024_sim,$<,+kill_percent=$(CORE_KILL_PERCENT))

TESTS += core-n1024

# Decoder cycles at L = 8 of N = 1,024 segments, alone and behind a level-1 DCI decode, the
# front end's LLRs a cycle, and the gap from the end of the decode ahead to the decode start
CORE_N1024_MEASURE_BUILD := $(CORE_BUILD)/measure_n1024

core-n1024-measure: $(CORE_DPI_LIB)
	@echo "test: cb_core decoder cycles and start delay at N = 1024, $(CORE_MEASURE_PAIRS) decodes a code"
	@mkdir -p $(CORE_N1024_MEASURE_BUILD)
	@$(PYTHON) $(CORE_TB)/gen_core_cases.py --seed $(SEED) --pairs $(CORE_MEASURE_PAIRS) --measure-n1024 \
	  --output $(CORE_N1024_MEASURE_BUILD)/cases.txt
	@echo "measure: simulating"
	@$(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(SEED),$(CORE_SIM_DPI) \
	  +cases=$(CORE_N1024_MEASURE_BUILD)/cases.txt +budget=$(CORE_BUDGET) +grant_percent=100 \
	  +ready_percent=100 +stall_percent=0,$(CORE_RANDOM)) > $(CORE_N1024_MEASURE_BUILD)/sim.log 2>&1 \
	  || { echo "measure: the simulation failed, log in $(CORE_N1024_MEASURE_BUILD)/sim.log"; \
	       grep -m 20 -A 8 'MISMATCH\|FATAL\|ERROR\|Error' $(CORE_N1024_MEASURE_BUILD)/sim.log; exit 1; }
	@printf '%-36s %6s %12s %12s %10s %6s %14s %14s %10s\n' code pairs 'mean cycles' 'worst cycles' \
	  'tb cycles' 'E_r' 'LLRs/cycle gd' 'LLRs/cycle ds' 'start gap'
	@log=$(CORE_N1024_MEASURE_BUILD)/sim.log; status=0; \
	for code in $$(sed -n 's/^cbm_tb: cycles of measure-\([^ ]*\) decodes: .*/\1/p' $$log); do \
	  read -r pairs mean worst <<< "$$(sed -n "s/^cbm_tb: cycles of measure-$$code decodes: \([0-9]*\) pairs, mean \([0-9]*\), worst \([0-9]*\)$$/\1 \2 \3/p" $$log)"; \
	  read -r fpairs llrs gd ds <<< "$$(sed -n "s/^cbm_tb: front end of measure-$$code decodes: \([0-9]*\) pairs, \([0-9]*\) LLRs, .*(\([0-9.]*\) LLRs a cycle), .*(\([0-9.]*\) LLRs a cycle)$$/\1 \2 \3 \4/p" $$log)"; \
	  gap=$$(sed -n "s/^cbm_tb: start of measure-$$code decodes: [0-9]* pairs, mean \([0-9]*\), .*/\1/p" $$log); \
	  span=$$(sed -n "s/^cbm_tb: span of measure-$$code decodes: [0-9]* pairs, mean \([0-9]*\), .*/\1/p" $$log); \
	  case $$code in *-behind-dci) ;; *) gap=-;; esac; \
	  printf '%-36s %6s %12s %12s %10s %6s %14s %14s %10s\n' $$code $$pairs $$mean $$worst $${span:--} \
	    $$(( $${llrs:-0} / ($${fpairs:-1} > 0 ? $${fpairs:-1} : 1) )) $${gd:--} $${ds:--} $${gap:--}; \
	done; \
	for code in $$(sed -n 's/^need N=1024 measure-//p' $(CORE_N1024_MEASURE_BUILD)/cases.txt); do \
	  grep -q "^cbm_tb: cycles of measure-$$code decodes" $$log \
	    || { echo "measure: no decode of $$code measured"; status=1; }; \
	done; \
	grep -q '^cb_core_tb: PASSED$$' $$log || { echo "measure: no pass line"; status=1; }; \
	[ $$status = 0 ] || { echo "measure: FAILED, log in $$log"; exit 1; }; \
	echo "measure: every result matches the model, tb cycles run from the decode start to the result,"; \
	echo "measure: gd is to the gather's done, ds to the decode start, and the start gap from the end"; \
	echo "measure: of the DCI decode ahead to the decode start"

# Noise-only early termination on the committed ib4 and ib3 sets, N = 512, K = 164, L = 8
CORE_NOISE_BUILD := $(CORE_BUILD)/noise
CORE_NOISE_PAIRS ?= 300
CORE_NOISE_SMOKE_PAIRS ?= 60
CORE_NOISE_SEED ?= 1
CORE_NOISE_JOBS ?= 2

# AL/A/index bits/Es-N0 in dB, each at the float decoder's 1% point of the code
CORE_NOISE_POINTS := 4/140/4/0.62 8/140/4/-2.63 4/140/3/0.62 8/140/3/-2.63

# Simulate each code on its own, up to CORE_NOISE_JOBS at once, then list the shares:
# candidates, points. A missed 40% target is reported, and only a failed run or a mismatch
# fails.
core_noise_run = \
  mkdir -p $(CORE_NOISE_BUILD); \
  status=0; results=""; \
  for point in $(2); do \
    while [ $$(jobs -rp | wc -l) -ge $(CORE_NOISE_JOBS) ]; do wait -n || true; done; \
    name=$$(echo $$point | awk -F/ '{ printf "al%s_a%s_ib%s", $$1, $$2, $$3 }'); \
    log=$(CORE_NOISE_BUILD)/$$name.log; \
    rm -f $$log; \
    echo "noise: simulating $$name"; \
    { $(PYTHON) $(CORE_TB)/gen_core_cases.py --seed $(CORE_NOISE_SEED) --pairs $(1) \
        --output $(CORE_NOISE_BUILD)/$$name.txt --noise $$point > $$log.gen 2>&1 \
      && { run=0; $(call sim_run,$(CORE_TB)/cb_core_tb.f,cb_core_tb,$(CORE_NOISE_SEED),$(CORE_SIM_DPI) \
             +cases=$(CORE_NOISE_BUILD)/$$name.txt +budget=$(CORE_BUDGET),$(CORE_RANDOM)) \
             > $$log 2>&1 || run=$$?; echo "simulator exit status $$run" >> $$log; }; } & \
  done; \
  wait; \
  for point in $(2); do \
    name=$$(echo $$point | awk -F/ '{ printf "al%s_a%s_ib%s", $$1, $$2, $$3 }'); \
    log=$(CORE_NOISE_BUILD)/$$name.log; \
    run=$$(sed -n 's/^simulator exit status //p' $$log 2>/dev/null); \
    full=$$(sed -n 's/^cbm_tb: cycles of budget decodes: \([0-9]*\) pairs, mean \([0-9]*\), .*/\1 \2/p' $$log 2>/dev/null); \
    noise=$$(sed -n 's/^cbm_tb: cycles of budget-noise decodes: \([0-9]*\) pairs, mean \([0-9]*\), .*/\1 \2/p' $$log 2>/dev/null); \
    share=$$(sed -n 's/^cbm_tb: noise-only decodes of the same code average \([0-9]*\)% .*/\1/p' $$log 2>/dev/null); \
    if [ "$$run" != 0 ] || ! grep -q '^cb_core_tb: PASSED$$' $$log || [ -z "$$full" ] || \
       [ -z "$$noise" ] || [ -z "$$share" ]; then \
      echo "noise: $$name did not pass (exit status $${run:-none}), log in $$log"; \
      cat $$log.gen 2>/dev/null | tail -5; \
      grep -m 20 -A 8 'MISMATCH\|FATAL\|ERROR\|Error' $$log 2>/dev/null || true; \
      status=1; continue; \
    fi; \
    echo "noise: $$name $$(sed -n 's/^cbm_tb: \(statuses: .*\)/\1/p' $$log)"; \
    echo "noise: $$name $$(sed -n 's/^cbm_tb: \(stopped pairs: .*\)/\1/p' $$log)"; \
    target=met; [ $$share -le 40 ] || target=MISSED; \
    results="$$results$$name $$full $$noise $$share% $$target\n"; \
  done; \
  printf '%-14s %10s %11s %11s %12s %6s  %s\n' code 'full pairs' 'full cycles' 'noise pairs' \
    'noise cycles' share 'target 40%'; \
  printf %b "$$results" | while read -r name fp fc np nc share target; do \
    printf '%-14s %10s %11s %11s %12s %6s  %s\n' $$name $$fp $$fc $$np $$nc $$share $$target; \
  done; \
  [ $$status = 0 ] || { echo "noise: FAILED, logs in $(CORE_NOISE_BUILD)"; exit 1; }; \
  echo "noise: every result matches the model"

.PHONY: core-noise core-noise-smoke

# 300 candidates a code, about two minutes a code
core-noise: $(CORE_DPI_LIB)
	@echo "test: cb_core noise-only cycle share, $(CORE_NOISE_PAIRS) candidates a code"
	@$(call core_noise_run,$(CORE_NOISE_PAIRS),$(CORE_NOISE_POINTS))

# 60 candidates at AL 8 with the ib4 sets only, under a minute
core-noise-smoke: $(CORE_DPI_LIB)
	@echo "test: cb_core noise-only cycle share, $(CORE_NOISE_SMOKE_PAIRS) candidates at AL 8"
	@$(call core_noise_run,$(CORE_NOISE_SMOKE_PAIRS),$(word 2,$(CORE_NOISE_POINTS)))

TESTS += core-noise-smoke
