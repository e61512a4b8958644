# Top-level tests of both builds

TOP_TB := dv/tb/top
TOP_TB_BUILD := $(BUILD_DIR)/toptb
TOP_TB_IMAGES := $(TOP_TB_BUILD)/images
TOP_TB_FRAMES := dv/tests/cases/top/frames.txt
TOP_TB_CODE_FRAMES := dv/tests/cases/top/code_frames.txt
TOP_TB_BUCKET_FRAMES := dv/tests/cases/top/bucket_frames.txt
TOP_TB_DPI := $(TOP_TB)/cb_top_tb.cpp $(sort $(wildcard dv/model/cbm/cbm_*.cpp))
TOP_TB_UCI_FRAMES := dv/tests/cases/top/uci_frames.txt
TOP_TB_ARGS = +images=$(TOP_TB_IMAGES) +frames=$(TOP_TB_FRAMES) +code_frames=$(TOP_TB_CODE_FRAMES) \
  +uci_frames=$(TOP_TB_UCI_FRAMES) +seed=$(SEED)

# Testbench parameters of each build, from the build list of the top-level Makefile
TOP_BUILD ?= small
top_params = $(addprefix -G ,$(PARAMS_$(1)))
top_sim = $(call sim_run,$(TOP_TB)/cb_top_tb.f,cb_top_tb,$(SEED),$(TOP_TB_DPI) $(call top_params,$(1)),$(call random_start,cb_top))

# CI sets, the small one split in two runs that make -j2 can overlap
TOP_TESTS_A := regs,unaligned,meet,scoreboard,smoke,invalid,doorbell,errors,reset,stop,thresh,dci,stop_fill,reset_abort,regs_abort,owed,tag_reuse,refusal_order,abort_active,code_mix,deadline_edges,deadline_queue,claim_order,stop_mix,stop_forced,stop_abort,tbl_banks,live_tags,tbl_bank_exhaust,idle_stop,idle_ring,idle_flight,spec_details
TOP_TESTS_B := pbch,extremes,tables,ring,back_to_back,race,random,throughput,dci3,abort_queued,abort_backpressure,drain,drain_abort,code_first,code_class,deadline_dispatch,deadline_stall,stop_commit,stop_backpressure,mode_alternate,rom_tables,bucket,tbl_beats,ring_page,tbl_commit_dispatch
TOP_TESTS_LARGE := smoke,dci,back_to_back,random,invalid,reset,ring_space,abort_sweep,deadline_reuse,drain,abort_active,code_mix,code_first,code_class,deadline_edges,deadline_dispatch,deadline_queue,claim_order,deadline_stall,deadline_drain,stop_mix,stop_commit,stop_abort,stop_backpressure,stop_forced,mode_alternate,rom_tables,tbl_beats,tbl_banks,live_tags,ring_page,bucket,owed,doorbell,errors,tbl_bank_exhaust,tbl_commit_dispatch,idle_stop,idle_ring,spec_details
TOP_TESTS_LONG := throughput16,random

# Table store tests
TOP_TESTS_TBL := tbl_beats,tbl_banks,tbl_bank_exhaust,tbl_commit_dispatch

# UCI segments of N = 1024
TOP_TESTS_UCI_LONG := uci_long,uci_long_notable,uci_long_abort,uci_abort_cores,uci_long_backpressure,uci_long_reset

# The 16-bit index wrap writes 66,547 slots, which takes the large build about ten minutes
# under Verilator, and the ring writer is the same in both builds, so only the small build's
# CI set runs it
TOP_TESTS_UCI_SMALL_ONLY := uci_index_wrap

# UCI jobs, a CI set of their own on each build. uci_commit_second runs the commit sweep of
# uci_commit_sweep and then a second one, so CI runs it in place of uci_commit_sweep.
TOP_TESTS_UCI := uci_alone,uci_forced,uci_mix,uci_segments,uci_sets,uci_invalid,uci_abort,uci_abort_backpressure,uci_ring_stall,uci_ring_refuse,uci_split,uci_commit_second,uci_reset,uci_ring_eight,uci_status,uci_status_abort,uci_staging,uci_stall_level,uci_split_jobs,uci_random,uci_index_wrap,uci_deadline_rules,uci_job_done,uci_owed,$(TOP_TESTS_UCI_LONG)

# Every abort, deadline, owed-fill, drain and refusal test, one simulation each so that a hang
# stops only its own test
TOP_TESTS_ABORT := regs_abort,abort_queued,abort_active,abort_backpressure,owed,tag_reuse,refusal_order,drain,drain_abort,deadline_edges,deadline_dispatch,deadline_queue,claim_order,deadline_stall
TOP_TESTS_LARGE_ABORT := abort_sweep,deadline_reuse,abort_active,abort_queued,drain,drain_abort,deadline_edges,deadline_dispatch,deadline_queue,claim_order,deadline_stall,deadline_drain

# CI runs the sets once each under Verilator with coverage (top-cov-*, below)
TESTS += top-cov-a top-cov-b top-cov-large top-cov-uci top-cov-ucilarge

.PHONY: top-smoke top-test top-test-a top-test-b top-long top-images top-frames top-code-frames
.PHONY: top-bucket-frames
.PHONY: top-large-test top-large-throughput top-verilator coverage top-cov-a top-cov-b top-cov-large
.PHONY: top-cov-uci top-cov-ucilarge
.PHONY: top-abort-test top-large-abort-test top-tbl-test top-planted top-planted-run top-idle-test
.PHONY: top-uci top-uci-small top-uci-large top-uci-frames

# Table images come from the table generator, written once into the build folder
$(TOP_TB_IMAGES)/boundaries.txt: tables/gen_tables.py tables/image.py tables/termination.txt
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

# Rewrite the committed frames of the bucket test (not part of a normal run)
top-bucket-frames:
	$(PYTHON) $(TOP_TB)/make_bucket_frames.py --output $(TOP_TB_BUCKET_FRAMES)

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

# Each UCI test in its own run on both builds, with room for the sweeps
define top_uci_each
	@mkdir -p $(TOP_TB_BUILD)/uci
	@status=0; \
	for test in $(subst $(top_comma), ,$(2)); do \
	  echo "test: $$test ($(1) build), seed $(SEED)"; \
	  $(call top_sim,$(1)) $(TOP_TB_ARGS) +tests=$$test +watchdog=3000000 \
	    > $(TOP_TB_BUILD)/uci/$(1)-$$test.log 2>&1 || status=1; \
	  grep -hE '^top: [a-z0-9_]+ (PASS|FAIL)' $(TOP_TB_BUILD)/uci/$(1)-$$test.log \
	    || { echo "top: $$test FAIL (no result line)"; status=1; }; \
	done; \
	exit $$status
endef

TOP_UCI_TESTS ?= $(TOP_TESTS_UCI)

top-uci-small: top-images
	$(call top_uci_each,small,$(TOP_UCI_TESTS))

top-uci-large: top-images
	$(call top_uci_each,large,$(TOP_UCI_TESTS))

top-uci: top-uci-small top-uci-large

# Rewrite the committed UCI codewords and the reliability reference (not part of a normal run)
top-uci-frames:
	$(PYTHON) $(TOP_TB)/make_uci_frames.py --output $(TOP_TB_UCI_FRAMES)
	$(PYTHON) $(TOP_TB)/make_rom_ref.py

top-abort-test: top-images
	$(call top_each,small,$(TOP_TESTS_ABORT))

# Table store tests, one simulation each on the small and then the large build
TOP_TBL_TESTS ?= $(TOP_TESTS_TBL)

top-tbl-test: top-images
	$(call top_each,small,$(TOP_TBL_TESTS))
	$(call top_each,large,$(TOP_TBL_TESTS))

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
#
# Each C++ file of a build loads the precompiled header of the whole model (128 MB in the
# large build), which costs close to a second of compile time a file. The files are
# therefore split at 100,000 statements rather than 20,000, which gives the large build 112
# files instead of 405 with the same functions in them.
TOP_VERILATOR_JOBS ?= 2
TOP_VERILATOR_FLAGS := --cc --exe --main --timing --assert --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE -fno-inline-funcs --x-assign fast \
  --output-split 100000 --output-split-cfuncs 2000
TOP_VERILATOR_CFLAGS := -std=c++17

# Compile the code that runs once at time zero (Verilator's slow files) without optimization,
# which saves a quarter of its compile time, and the rest at -O1
TOP_VERILATOR_OPT := OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0
TOP_COVERAGE_FLAGS := --coverage-line --coverage-user

# Random start state of every register and memory, testbench included, drawn from SEED.
# TOP_RANDOM_INIT=0 starts the top-level runs under Verilator at zero instead.
TOP_RANDOM_INIT ?= $(RANDOM_INIT)
TOP_RANDOM_FLAGS := $(if $(filter 1,$(TOP_RANDOM_INIT)),--x-initial unique)
TOP_RANDOM_ARGS = $(if $(filter 1,$(TOP_RANDOM_INIT)),+verilator+rand+reset+2) +verilator+seed+$(SEED)

# Take compile jobs from the calling make's job slots when it has them
top_compile_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(TOP_VERILATOR_JOBS))

# Compile jobs of each coverage build. They run beside make's own jobs instead of taking its
# slots, because under the job server the large build, the longest chain of make ci, was
# left with one slot while short tests held the others.
TOP_COVERAGE_COMPILE_JOBS ?= 4

# File list of the testbench, pointed at the copy of the RTL when RTL_ROOT names one
top_tb_list = $(if $(filter rtl,$(RTL_ROOT)),$(TOP_TB)/cb_top_tb.f,$(call rtl_list,$(TOP_TB)/cb_top_tb.f))

# Verilate and compile: folder, build, extra flags, and the job count of a compile that runs
# outside make's job slots (empty: take them from make)
define top_verilate
	@mkdir -p $(1)
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) $(3) --top-module cb_top_tb $(addprefix -G,$(PARAMS_$(2))) \
	  -F $(top_tb_list) $(abspath $(TOP_TB_DPI)) -CFLAGS '$(TOP_VERILATOR_CFLAGS)' \
	  -Mdir $(1) -o Vcb_top_tb > $(1)/verilate.log
	+$(if $(4),MAKEFLAGS= )$(MAKE) --no-print-directory -s -C $(1) -f Vcb_top_tb.mk \
	  $(if $(4),-j $(strip $(4)),$(top_compile_jobs)) $(TOP_VERILATOR_OPT) Vcb_top_tb > $(1)/compile.log
endef

TOP_VERILATOR_DIR := $(TOP_TB_BUILD)/verilator-$(TOP_BUILD)

top-verilator: top-images
	@echo "test: top-level build under Verilator ($(TOP_BUILD) build)"
	$(call top_verilate,$(TOP_VERILATOR_DIR),$(TOP_BUILD),$(TOP_RANDOM_FLAGS))
	$(TOP_VERILATOR_DIR)/Vcb_top_tb $(TOP_RANDOM_ARGS) +verilator+error+limit+1000 \
	  $(TOP_TB_ARGS) +tests=$${TOP_VERILATOR_TESTS:-smoke} +random_jobs=6

# Quiescing tests of the small build under Verilator, on the RTL under RTL_ROOT. The mutants
# of the idle line of cb_top run here. The run fails on a failed or missing test and on any
# error line, because an RTL assertion prints an error that the test does not count.
TOP_TESTS_IDLE := idle_stop,idle_ring,idle_flight
TOP_IDLE_TESTS ?= $(TOP_TESTS_IDLE)
TOP_IDLE_DIR := $(TOP_TB_BUILD)/verilator-idle

top-idle-test: top-images
	@echo "test: $(TOP_IDLE_TESTS) (small build) under Verilator, seed $(SEED)"
	$(call top_verilate,$(TOP_IDLE_DIR),small,$(TOP_RANDOM_FLAGS))
	@echo "top: running $(TOP_IDLE_TESTS)"
	@status=0; \
	$(TOP_IDLE_DIR)/Vcb_top_tb $(TOP_RANDOM_ARGS) +verilator+error+limit+1000 $(TOP_TB_ARGS) \
	  +tests=$(TOP_IDLE_TESTS) > $(TOP_IDLE_DIR)/run.log 2>&1 || status=$$?; \
	grep -E '^top: [a-z0-9_]+ (PASS|FAIL)' $(TOP_IDLE_DIR)/run.log || true; \
	missing=""; \
	for test in $(subst $(top_comma), ,$(TOP_IDLE_TESTS)); do \
	  grep -qx "top: $$test PASS" $(TOP_IDLE_DIR)/run.log || missing="$$missing $$test"; \
	done; \
	errors=$$(grep -cE '%Error|%Fatal|^(ERROR|FATAL)' $(TOP_IDLE_DIR)/run.log || true); \
	if [ $$status != 0 ] || [ -n "$$missing" ] || [ $$errors != 0 ]; then \
	  echo "top: idle tests FAIL, exit status $$status, $$errors error lines, not passed:$${missing:- none}"; \
	  grep -m 20 -E '%Error|%Fatal|^(ERROR|FATAL)' $(TOP_IDLE_DIR)/run.log || true; \
	  echo "top: log in $(TOP_IDLE_DIR)/run.log"; \
	  exit 1; \
	fi; \
	echo "top: idle tests passed"

# Coverage builds of both builds, made again when a source or a flag changes
TOP_COVERAGE_DIR := $(TOP_TB_BUILD)/coverage
TOP_COVERAGE_SOURCES := $(wildcard rtl/*/*.sv rtl/include/*.svh rtl/*.f) \
  $(wildcard $(TOP_TB)/*.sv $(TOP_TB)/*.svh $(TOP_TB)/*.f) $(TOP_TB_DPI) $(CBM_HEADERS)

# Write each build's flags when they change, while the makefiles are read. A rule of its
# own would be a job that make -j runs ahead of the build and then passes over.
top_coverage_flags = $(TOP_VERILATOR_FLAGS) $(TOP_COVERAGE_FLAGS) $(TOP_RANDOM_FLAGS) $(PARAMS_$(1)) \
  $(TOP_VERILATOR_OPT)
$(foreach build,small large,$(shell mkdir -p $(TOP_COVERAGE_DIR)/$(build) && \
  echo '$(call top_coverage_flags,$(build))' | cmp -s - $(TOP_COVERAGE_DIR)/$(build)/flags \
  || echo '$(call top_coverage_flags,$(build))' > $(TOP_COVERAGE_DIR)/$(build)/flags))

$(TOP_COVERAGE_DIR)/%/Vcb_top_tb: $(TOP_COVERAGE_SOURCES) $(TOP_COVERAGE_DIR)/%/flags
	@echo "coverage: building the $* testbench with coverage"
	$(call top_verilate,$(TOP_COVERAGE_DIR)/$*,$*,$(TOP_COVERAGE_FLAGS) $(TOP_RANDOM_FLAGS),\
	  $(TOP_COVERAGE_COMPILE_JOBS))

# Run one share of a CI set with coverage and fail on a failed test, an error or a missing
# result: run name, build, tests, extra plusargs. Only a run that passes keeps its data file.
top_comma := ,
top_space := $(subst ,, )

define top_cov_run
	@echo "test: top-level share $(1) ($(2) build) under Verilator with coverage, seed $(SEED)"
	@rm -f $(TOP_COVERAGE_DIR)/$(1).dat $(TOP_COVERAGE_DIR)/$(1).run.dat $(TOP_COVERAGE_DIR)/$(1).time
	@[ -n "$(3)" ] || { echo "top: share $(1) FAIL, no tests left in it"; exit 1; }
	@TIMEFORMAT='%0R s wall, %0U s user'; \
	{ time { status=0; \
	  stdbuf -oL $(TOP_COVERAGE_DIR)/$(2)/Vcb_top_tb $(TOP_RANDOM_ARGS) +verilator+error+limit+1000 \
	    $(TOP_TB_ARGS) +tests=$(3) $(4) +verilator+coverage+file+$(TOP_COVERAGE_DIR)/$(1).run.dat \
	    2>&1 || status=$$?; echo "exit status $$status"; } \
	  | tee $(TOP_COVERAGE_DIR)/$(1).log | { grep --line-buffered -E '^top: [a-z0-9_]+ (PASS|FAIL)' \
	  || true; } | while read -r line; do echo "$$line ($(1), $$SECONDS s)"; done; } 2> $(TOP_COVERAGE_DIR)/$(1).time
	@status=$$(sed -n 's/^exit status //p' $(TOP_COVERAGE_DIR)/$(1).log); \
	missing=""; \
	for test in $(subst $(top_comma), ,$(3)); do \
	  grep -qx "top: $$test PASS" $(TOP_COVERAGE_DIR)/$(1).log || missing="$$missing $$test"; \
	done; \
	errors=$$(grep -cE '%Error|%Fatal|^(ERROR|FATAL)' $(TOP_COVERAGE_DIR)/$(1).log || true); \
	if [ "$$status" != 0 ] || [ -n "$$missing" ] || [ $$errors != 0 ] \
	   || [ ! -s $(TOP_COVERAGE_DIR)/$(1).run.dat ]; then \
	  echo "top: share $(1) FAIL, exit status $$status, $$errors error lines, not passed:$${missing:- none}"; \
	  grep -m 20 -E '%Error|%Fatal|^(ERROR|FATAL)' $(TOP_COVERAGE_DIR)/$(1).log || true; \
	  echo "top: log in $(TOP_COVERAGE_DIR)/$(1).log"; \
	  exit 1; \
	fi; \
	mv $(TOP_COVERAGE_DIR)/$(1).run.dat $(TOP_COVERAGE_DIR)/$(1).dat; \
	echo "top: share $(1) passed, $(words $(subst $(top_comma), ,$(3))) tests in $$(tail -1 $(TOP_COVERAGE_DIR)/$(1).time)"
endef

# CI sets under coverage: build, tests and plusargs of each, longest set first
TOP_COV_SETS := large a b uci ucilarge
TOP_COV_BUILD_large := large
TOP_COV_TESTS_large = $(TOP_TESTS_LARGE)
TOP_COV_ARGS_large := +random_jobs=6
TOP_COV_BUILD_a := small
TOP_COV_TESTS_a = $(TOP_TESTS_A)
TOP_COV_ARGS_a :=
TOP_COV_BUILD_b := small
TOP_COV_TESTS_b = $(TOP_TESTS_B)
TOP_COV_ARGS_b := +random_jobs=6
TOP_COV_BUILD_uci := small
TOP_COV_TESTS_uci = $(TOP_TESTS_UCI)
TOP_COV_ARGS_uci := +watchdog=3000000
TOP_COV_BUILD_ucilarge := large
TOP_COV_TESTS_ucilarge = $(subst $(top_space),$(top_comma),$(filter-out $(TOP_TESTS_UCI_SMALL_ONLY),\
  $(call top_words,$(TOP_TESTS_UCI))))
TOP_COV_ARGS_ucilarge := +watchdog=3000000

# Shares of each set, each run as a simulator process of its own, so that make -j spreads a
# set over several jobs. Every share but the last names its tests, and the last takes every
# test of the set that no other share names, so a test added to a set always runs. The
# shares were balanced by the measured run time of each test, and the longest come first so
# that make starts them first.
TOP_COV_SHARES_large := 1 2 3 4 5 6 7 8
TOP_COV_large_1 := deadline_reuse stop_commit tbl_beats
TOP_COV_large_2 := random reset ring_space code_first deadline_stall
TOP_COV_large_3 := smoke claim_order stop_abort stop_forced mode_alternate
TOP_COV_large_4 := dci invalid deadline_edges deadline_queue stop_backpressure
TOP_COV_large_5 := abort_active code_mix deadline_drain tbl_banks
TOP_COV_large_6 := back_to_back abort_sweep code_class deadline_dispatch
TOP_COV_large_7 := drain stop_mix rom_tables live_tags ring_page bucket
TOP_COV_SHARES_a := 1 2 3
TOP_COV_a_1 := abort_active code_mix deadline_edges dci stop_forced
TOP_COV_a_2 := stop_abort deadline_queue claim_order doorbell
TOP_COV_SHARES_b := 1 2 3
TOP_COV_b_1 := random throughput code_first dci3
TOP_COV_b_2 := stop_commit drain deadline_dispatch stop_backpressure
TOP_COV_SHARES_ucilarge := 1 2 3 4 5 6 7
TOP_COV_ucilarge_1 := uci_commit_second
TOP_COV_ucilarge_2 := uci_abort_cores uci_sets uci_ring_refuse
TOP_COV_ucilarge_3 := uci_abort_backpressure uci_random uci_split_jobs
TOP_COV_ucilarge_4 := uci_staging uci_deadline_rules uci_split
TOP_COV_ucilarge_5 := uci_long_reset uci_long uci_abort uci_job_done
TOP_COV_ucilarge_6 := uci_long_abort uci_status_abort uci_segments uci_mix uci_alone
TOP_COV_SHARES_uci := 1 2 3 4 5
TOP_COV_uci_1 := uci_index_wrap
TOP_COV_uci_2 := uci_abort_cores uci_commit_second uci_abort
TOP_COV_uci_3 := uci_long_abort uci_long uci_deadline_rules uci_long_reset uci_status_abort uci_alone
TOP_COV_uci_4 := uci_abort_backpressure uci_split uci_staging uci_split_jobs uci_mix uci_segments \
  uci_forced uci_invalid uci_status uci_random uci_sets uci_ring_eight

# Tests of a share, in the order of its set: set, share
top_words = $(subst $(top_comma), ,$(1))
top_named = $(foreach share,$(filter-out $(lastword $(TOP_COV_SHARES_$(1))),$(TOP_COV_SHARES_$(1))),\
  $(TOP_COV_$(1)_$(share)))
top_share_tests = $(subst $(top_space),$(top_comma),$(strip \
  $(if $(filter $(2),$(lastword $(TOP_COV_SHARES_$(1)))),\
    $(filter-out $(call top_named,$(1)),$(call top_words,$(TOP_COV_TESTS_$(1)))),\
    $(filter $(TOP_COV_$(1)_$(2)),$(call top_words,$(TOP_COV_TESTS_$(1)))))))

TOP_COV_RUNS := $(foreach set,$(TOP_COV_SETS),$(addprefix $(set)-,$(TOP_COV_SHARES_$(set))))

# Rules of a set and its shares: set
define top_cov_set
$(addprefix top-cov-$(1)-,$(TOP_COV_SHARES_$(1))): top-cov-$(1)-%: \
  $(TOP_COVERAGE_DIR)/$(TOP_COV_BUILD_$(1))/Vcb_top_tb top-images
	$$(call top_cov_run,$(1)-$$*,$(TOP_COV_BUILD_$(1)),$$(call top_share_tests,$(1),$$*),$(TOP_COV_ARGS_$(1)))

top-cov-$(1): $(addprefix top-cov-$(1)-,$(TOP_COV_SHARES_$(1)))
	@echo "top: set $(1) passed, $$(words $$(call top_words,$$(TOP_COV_TESTS_$(1)))) tests in $(words $(TOP_COV_SHARES_$(1))) runs"
endef
$(foreach set,$(TOP_COV_SETS),$(eval $(call top_cov_set,$(set))))
.PHONY: $(addprefix top-cov-,$(TOP_COV_RUNS))

# Merge every share and the core-level run (dv/coverage/test.mk), and report lines and
# branches by unit, the exclusions and the cover points of the test plan. The shares are also
# merged alone, for a second table without the core-level run.
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR := dv/coverage
TOP_COV_DATA := $(addprefix $(TOP_COVERAGE_DIR)/,$(addsuffix .dat,$(TOP_COV_RUNS)))

coverage: $(addprefix top-cov-,$(TOP_COV_SETS)) core-cov
	@echo "coverage: merging $(words $(TOP_COV_RUNS)) top-level runs ($(TOP_COV_RUNS)) and the core-level run"
	$(VERILATOR_COVERAGE) --write $(TOP_COVERAGE_DIR)/merged.dat $(TOP_COV_DATA) $(COV_CORE_DATA)
	$(VERILATOR_COVERAGE) --write-info $(TOP_COVERAGE_DIR)/merged.info $(TOP_COVERAGE_DIR)/merged.dat
	$(VERILATOR_COVERAGE) --write $(TOP_COVERAGE_DIR)/top.dat $(TOP_COV_DATA)
	$(VERILATOR_COVERAGE) --write-info $(TOP_COVERAGE_DIR)/top.info $(TOP_COVERAGE_DIR)/top.dat
	@rm -rf $(TOP_COVERAGE_DIR)/annotated
	$(VERILATOR_COVERAGE) --annotate $(TOP_COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(TOP_COVERAGE_DIR)/merged.dat > $(TOP_COVERAGE_DIR)/annotate.log
	$(PYTHON) $(COVERAGE_DIR)/coverage_report.py --info $(TOP_COVERAGE_DIR)/merged.info \
	  --data $(TOP_COVERAGE_DIR)/merged.dat --exclusions $(COVERAGE_DIR)/exclusions.tsv \
	  --plan doc/verification.rst --baseline-info $(TOP_COVERAGE_DIR)/top.info \
	  --baseline-data $(TOP_COVERAGE_DIR)/top.dat --baseline-name "the top-level runs" $(COV_REPORT_RUNS) \
	  | tee $(TOP_COVERAGE_DIR)/report.txt
