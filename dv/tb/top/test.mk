# Top-level tests of both builds

TOP_TB := dv/tb/top
TOP_TB_BUILD := $(BUILD_DIR)/toptb
TOP_TB_IMAGES := $(TOP_TB_BUILD)/images
TOP_TB_FRAMES := dv/tests/cases/top/frames.txt
TOP_TB_CODE_FRAMES := dv/tests/cases/top/code_frames.txt
TOP_TB_DPI := $(TOP_TB)/cb_top_tb.cpp $(sort $(wildcard dv/model/cbm/cbm_*.cpp))
TOP_TB_ARGS = +images=$(TOP_TB_IMAGES) +frames=$(TOP_TB_FRAMES) +code_frames=$(TOP_TB_CODE_FRAMES) \
  +seed=$(SEED)

# Testbench parameters of each build, from the build list of the top-level Makefile
TOP_BUILD ?= small
top_params = $(addprefix -G ,$(PARAMS_$(1)))
top_sim = $(call sim_run,$(TOP_TB)/cb_top_tb.f,cb_top_tb,$(SEED),$(TOP_TB_DPI) $(call top_params,$(1)))

# CI sets, the small one split in two runs that make -j2 can overlap
TOP_TESTS_A := regs,unaligned,meet,scoreboard,smoke,invalid,doorbell,errors,reset,stop,thresh,dci,stop_fill,reset_abort,regs_abort,owed,tag_reuse,refusal_order,abort_active,code_mix,deadline_edges,deadline_queue,claim_order,stop_mix,stop_forced,stop_abort,tbl_banks,live_tags
TOP_TESTS_B := pbch,extremes,tables,ring,back_to_back,race,random,throughput,dci3,abort_queued,abort_backpressure,drain,drain_abort,code_first,code_class,deadline_dispatch,deadline_stall,stop_commit,stop_backpressure,mode_alternate,rom_tables,tbl_beats,ring_page
TOP_TESTS_LARGE := smoke,dci,back_to_back,random,invalid,reset,ring_space,abort_sweep,deadline_reuse,drain,abort_active,code_mix,code_first,code_class,deadline_edges,deadline_dispatch,deadline_queue,claim_order,deadline_stall,deadline_drain,stop_mix,stop_commit,stop_abort,stop_backpressure,stop_forced,mode_alternate,rom_tables,tbl_beats,tbl_banks,live_tags,ring_page
TOP_TESTS_LONG := throughput16,random

# Every abort, deadline, owed-fill, drain and refusal test, one simulation each so that a hang
# stops only its own test
TOP_TESTS_ABORT := regs_abort,abort_queued,abort_active,abort_backpressure,owed,tag_reuse,refusal_order,drain,drain_abort,deadline_edges,deadline_dispatch,deadline_queue,claim_order,deadline_stall
TOP_TESTS_LARGE_ABORT := abort_sweep,deadline_reuse,abort_active,abort_queued,drain,drain_abort,deadline_edges,deadline_dispatch,deadline_queue,claim_order,deadline_stall,deadline_drain

# CI runs the sets once each under Verilator with coverage (top-cov-*, below)
TESTS += top-cov-a top-cov-b top-cov-large

.PHONY: top-smoke top-test top-test-a top-test-b top-long top-images top-frames top-code-frames
.PHONY: top-large-test top-large-throughput top-verilator coverage top-cov-a top-cov-b top-cov-large
.PHONY: top-abort-test top-large-abort-test top-planted top-planted-run

# Table images come from the table generator, written once into the build folder
$(TOP_TB_IMAGES)/boundaries.txt: tables/gen_tables.py tables/image.py
	@echo "top: generating table images"
	@mkdir -p $(TOP_TB_IMAGES)
	$(PYTHON) tables/gen_tables.py --output $(TOP_TB_IMAGES) > $(TOP_TB_BUILD)/images.log

top-images: $(TOP_TB_IMAGES)/boundaries.txt

# Rewrite the committed frames (not part of a normal run)
top-frames:
	$(PYTHON) $(TOP_TB)/make_frames.py --output $(TOP_TB_FRAMES)

# Rewrite the committed corner frames of the code tests (not part of a normal run)
top-code-frames:
	$(PYTHON) $(TOP_TB)/make_code_frames.py --output $(TOP_TB_CODE_FRAMES)

top-smoke: top-images
	@echo "test: top-level smoke ($(TOP_BUILD) build), seed $(SEED)"
	$(call top_sim,$(TOP_BUILD)) $(TOP_TB_ARGS) +tests=smoke

top-test-a: top-images
	@echo "test: top-level set A, seed $(SEED)"
	$(call top_sim,small) $(TOP_TB_ARGS) +tests=$(TOP_TESTS_A)

top-test-b: top-images
	@echo "test: top-level set B, seed $(SEED)"
	$(call top_sim,small) $(TOP_TB_ARGS) +tests=$(TOP_TESTS_B) +random_jobs=6

top-test: top-test-a top-test-b

top-large-test: top-images
	@echo "test: top-level set of the large build, seed $(SEED)"
	$(call top_sim,large) $(TOP_TB_ARGS) +tests=$(TOP_TESTS_LARGE) +random_jobs=6

# Each test in its own run, a summary line each, and a failure at the end if any failed
define top_each
	@mkdir -p $(TOP_TB_BUILD)/each
	@status=0; \
	for test in $(subst $(top_comma), ,$(2)); do \
	  echo "test: $$test ($(1) build), seed $(SEED)"; \
	  $(call top_sim,$(1)) $(TOP_TB_ARGS) +tests=$$test +watchdog=400000 \
	    > $(TOP_TB_BUILD)/each/$(1)-$$test.log 2>&1 || status=1; \
	  grep -hE '^top: [a-z0-9_]+ (PASS|FAIL)' $(TOP_TB_BUILD)/each/$(1)-$$test.log \
	    || { echo "top: $$test FAIL (no result line)"; status=1; }; \
	done; \
	exit $$status
endef

top-abort-test: top-images
	$(call top_each,small,$(TOP_TESTS_ABORT))

top-large-abort-test: top-images
	$(call top_each,large,$(TOP_TESTS_LARGE_ABORT))

# 256 decodes at levels 4 and 16 take over two CPU minutes, so they stay out of CI
top-large-throughput: top-images
	@echo "test: throughput of the large build, seed $(SEED)"
	$(call top_sim,large) $(TOP_TB_ARGS) +tests=throughput,throughput16 +watchdog=4000000

# Deliberate faults in copies of the RTL, each of which must fire its named check
TOP_PLANTED_DIR := $(TOP_TB_BUILD)/planted
PLANTED_TESTS ?= smoke

top-planted: top-images
	@echo "test: planted faults against the port checks, seed $(SEED)"
	$(PYTHON) $(TOP_TB)/planted.py --work $(TOP_PLANTED_DIR) --build-dir $(BUILD_DIR) --seed $(SEED)

# One run of the small build on the RTL under RTL_ROOT, called by planted.py
top-planted-run: top-images
	$(call top_sim,small) $(TOP_TB_ARGS) +tests=$(PLANTED_TESTS) +watchdog=300000

top-long: top-images
	@echo "test: top-level long set, seed $(SEED)"
	$(call top_sim,small) $(TOP_TB_ARGS) +tests=$(TOP_TESTS_LONG) +random_jobs=40 +watchdog=6000000

# Verilator build of the testbench. Tasks stay separate functions (-fno-inline-funcs),
# because inlining every register access into the test runner made one coroutine of
# several hundred thousand lines that the compiler could not finish. The tasks then touch
# module variables, which Verilator reports as IMPURE.
TOP_VERILATOR_JOBS ?= 2
TOP_VERILATOR_FLAGS := --cc --exe --main --timing --assert --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE -fno-inline-funcs --x-assign fast \
  --output-split 20000 --output-split-cfuncs 2000
TOP_VERILATOR_CFLAGS := -std=c++17 -O1
TOP_COVERAGE_FLAGS := --coverage-line --coverage-user

# Random start state of every register and memory, testbench included, drawn from SEED.
# The top-level runs start from zero by default. Verilator applies no asynchronous reset that
# is already low at time zero until the first clock edge, and where the reset synchronizer
# starts at 0 the units see no falling edge, so their random outputs reach the port checks at
# that edge. TOP_RANDOM_INIT=1 starts them random.
TOP_RANDOM_INIT ?= 0
TOP_RANDOM_FLAGS := $(if $(filter 1,$(TOP_RANDOM_INIT)),--x-initial unique)
TOP_RANDOM_ARGS = $(if $(filter 1,$(TOP_RANDOM_INIT)),+verilator+rand+reset+2) +verilator+seed+$(SEED)

# Take compile jobs from the calling make's job slots when it has them
top_compile_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(TOP_VERILATOR_JOBS))

# Verilate and compile: folder, build, extra flags
define top_verilate
	@mkdir -p $(1)
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) $(3) --top-module cb_top_tb $(addprefix -G,$(PARAMS_$(2))) \
	  -F $(TOP_TB)/cb_top_tb.f $(abspath $(TOP_TB_DPI)) -CFLAGS '$(TOP_VERILATOR_CFLAGS)' \
	  -Mdir $(1) -o Vcb_top_tb > $(1)/verilate.log
	+$(MAKE) --no-print-directory -s -C $(1) -f Vcb_top_tb.mk $(top_compile_jobs) Vcb_top_tb \
	  > $(1)/compile.log
endef

TOP_VERILATOR_DIR := $(TOP_TB_BUILD)/verilator-$(TOP_BUILD)

top-verilator: top-images
	@echo "test: top-level build under Verilator ($(TOP_BUILD) build)"
	$(call top_verilate,$(TOP_VERILATOR_DIR),$(TOP_BUILD),$(TOP_RANDOM_FLAGS))
	$(TOP_VERILATOR_DIR)/Vcb_top_tb $(TOP_RANDOM_ARGS) +verilator+error+limit+1000 \
	  $(TOP_TB_ARGS) +tests=$${TOP_VERILATOR_TESTS:-smoke} +random_jobs=6

# Coverage builds of both builds, made again when a source or a flag changes
TOP_COVERAGE_DIR := $(TOP_TB_BUILD)/coverage
TOP_COVERAGE_SOURCES := $(wildcard rtl/*/*.sv rtl/include/*.svh rtl/*.f) \
  $(wildcard $(TOP_TB)/*.sv $(TOP_TB)/*.svh $(TOP_TB)/*.f) $(TOP_TB_DPI) $(CBM_HEADERS)

# Write each build's flags when they change, while the makefiles are read. A rule of its
# own would be a job that make -j runs ahead of the build and then passes over.
top_coverage_flags = $(TOP_COVERAGE_FLAGS) $(TOP_RANDOM_FLAGS) $(PARAMS_$(1))
$(foreach build,small large,$(shell mkdir -p $(TOP_COVERAGE_DIR)/$(build) && \
  echo '$(call top_coverage_flags,$(build))' | cmp -s - $(TOP_COVERAGE_DIR)/$(build)/flags \
  || echo '$(call top_coverage_flags,$(build))' > $(TOP_COVERAGE_DIR)/$(build)/flags))

$(TOP_COVERAGE_DIR)/%/Vcb_top_tb: $(TOP_COVERAGE_SOURCES) $(TOP_COVERAGE_DIR)/%/flags
	@echo "coverage: building the $* testbench with coverage"
	$(call top_verilate,$(TOP_COVERAGE_DIR)/$*,$*,$(TOP_COVERAGE_FLAGS) $(TOP_RANDOM_FLAGS))

# Run one CI set with coverage and fail on a failed test, an error or a missing result:
# run name, build, tests, extra plusargs. Only a run that passes keeps its data file.
top_comma := ,

define top_cov_run
	@echo "test: top-level set $(1) ($(2) build) under Verilator with coverage, seed $(SEED)"
	@rm -f $(TOP_COVERAGE_DIR)/$(1).dat $(TOP_COVERAGE_DIR)/$(1).run.dat
	@{ status=0; \
	  $(TOP_COVERAGE_DIR)/$(2)/Vcb_top_tb $(TOP_RANDOM_ARGS) +verilator+error+limit+1000 \
	    $(TOP_TB_ARGS) +tests=$(3) $(4) +verilator+coverage+file+$(TOP_COVERAGE_DIR)/$(1).run.dat \
	    2>&1 || status=$$?; echo "exit status $$status"; } \
	  | tee $(TOP_COVERAGE_DIR)/$(1).log | grep --line-buffered -E '^top: [a-z0-9_]+ (PASS|FAIL)' || true
	@status=$$(sed -n 's/^exit status //p' $(TOP_COVERAGE_DIR)/$(1).log); \
	missing=""; \
	for test in $(subst $(top_comma), ,$(3)); do \
	  grep -qx "top: $$test PASS" $(TOP_COVERAGE_DIR)/$(1).log || missing="$$missing $$test"; \
	done; \
	errors=$$(grep -cE '%Error|%Fatal|^(ERROR|FATAL)' $(TOP_COVERAGE_DIR)/$(1).log || true); \
	if [ "$$status" != 0 ] || [ -n "$$missing" ] || [ $$errors != 0 ] \
	   || [ ! -s $(TOP_COVERAGE_DIR)/$(1).run.dat ]; then \
	  echo "top: set $(1) FAIL, exit status $$status, $$errors error lines, not passed:$${missing:- none}"; \
	  grep -m 20 -E '%Error|%Fatal|^(ERROR|FATAL)' $(TOP_COVERAGE_DIR)/$(1).log || true; \
	  echo "top: log in $(TOP_COVERAGE_DIR)/$(1).log"; \
	  exit 1; \
	fi; \
	mv $(TOP_COVERAGE_DIR)/$(1).run.dat $(TOP_COVERAGE_DIR)/$(1).dat; \
	echo "top: set $(1) passed, $(words $(subst $(top_comma), ,$(3))) tests"
endef

top-cov-a: $(TOP_COVERAGE_DIR)/small/Vcb_top_tb top-images
	$(call top_cov_run,a,small,$(TOP_TESTS_A),)

top-cov-b: $(TOP_COVERAGE_DIR)/small/Vcb_top_tb top-images
	$(call top_cov_run,b,small,$(TOP_TESTS_B),+random_jobs=6)

top-cov-large: $(TOP_COVERAGE_DIR)/large/Vcb_top_tb top-images
	$(call top_cov_run,large,large,$(TOP_TESTS_LARGE),+random_jobs=6)

# Merge the three sets and report lines and branches by unit, the exclusions and the cover
# points of the test plan
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR := dv/coverage
COVERAGE_RUNS := a b large

coverage: $(addprefix top-cov-,$(COVERAGE_RUNS))
	@echo "coverage: merging $(COVERAGE_RUNS)"
	$(VERILATOR_COVERAGE) --write $(TOP_COVERAGE_DIR)/merged.dat \
	  $(addprefix $(TOP_COVERAGE_DIR)/,$(addsuffix .dat,$(COVERAGE_RUNS)))
	$(VERILATOR_COVERAGE) --write-info $(TOP_COVERAGE_DIR)/merged.info $(TOP_COVERAGE_DIR)/merged.dat
	@rm -rf $(TOP_COVERAGE_DIR)/annotated
	$(VERILATOR_COVERAGE) --annotate $(TOP_COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(TOP_COVERAGE_DIR)/merged.dat > $(TOP_COVERAGE_DIR)/annotate.log
	$(PYTHON) $(COVERAGE_DIR)/coverage_report.py --info $(TOP_COVERAGE_DIR)/merged.info \
	  --data $(TOP_COVERAGE_DIR)/merged.dat --exclusions $(COVERAGE_DIR)/exclusions.tsv \
	  --plan doc/verification.rst | tee $(TOP_COVERAGE_DIR)/report.txt
