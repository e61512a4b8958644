# Top-level tests of the small build

TOP_TB := dv/tb/top
TOP_TB_BUILD := $(BUILD_DIR)/toptb
TOP_TB_IMAGES := $(TOP_TB_BUILD)/images
TOP_TB_FRAMES := dv/tests/cases/top/frames.txt
TOP_TB_DPI := $(TOP_TB)/cb_top_tb.cpp $(sort $(wildcard dv/model/cbm/cbm_*.cpp))
TOP_VERILATOR_JOBS ?= 2
TOP_TB_ARGS = +images=$(TOP_TB_IMAGES) +frames=$(TOP_TB_FRAMES) +seed=$(SEED)

# CI set, split in two runs that make -j2 can overlap
TOP_TESTS_A := regs,unaligned,meet,smoke,invalid,doorbell,errors,reset,stop,thresh,dci
TOP_TESTS_B := pbch,extremes,tables,ring,back_to_back,race,random,throughput,dci3
TOP_TESTS_LONG := throughput16,random

TESTS += top-test

.PHONY: top-smoke top-test top-test-a top-test-b top-long top-images top-frames top-verilator

# Table images come from the table generator, written once into the build folder
$(TOP_TB_IMAGES)/boundaries.txt: tables/gen_tables.py tables/image.py
	@echo "top: generating table images"
	@mkdir -p $(TOP_TB_IMAGES)
	$(PYTHON) tables/gen_tables.py --output $(TOP_TB_IMAGES) > $(TOP_TB_BUILD)/images.log

top-images: $(TOP_TB_IMAGES)/boundaries.txt

# Rewrite the committed frames (not part of a normal run)
top-frames:
	$(PYTHON) $(TOP_TB)/make_frames.py --output $(TOP_TB_FRAMES)

top-smoke: top-images
	@echo "test: top-level smoke, seed $(SEED)"
	$(call sim_run,$(TOP_TB)/cb_top_tb.f,cb_top_tb,$(SEED),$(TOP_TB_DPI)) $(TOP_TB_ARGS) +tests=smoke

top-test-a: top-images
	@echo "test: top-level set A, seed $(SEED)"
	$(call sim_run,$(TOP_TB)/cb_top_tb.f,cb_top_tb,$(SEED),$(TOP_TB_DPI)) $(TOP_TB_ARGS) +tests=$(TOP_TESTS_A)

top-test-b: top-images
	@echo "test: top-level set B, seed $(SEED)"
	$(call sim_run,$(TOP_TB)/cb_top_tb.f,cb_top_tb,$(SEED),$(TOP_TB_DPI)) $(TOP_TB_ARGS) +tests=$(TOP_TESTS_B) +random_jobs=6

top-test: top-test-a top-test-b

top-long: top-images
	@echo "test: top-level long set, seed $(SEED)"
	$(call sim_run,$(TOP_TB)/cb_top_tb.f,cb_top_tb,$(SEED),$(TOP_TB_DPI)) $(TOP_TB_ARGS) +tests=$(TOP_TESTS_LONG) +random_jobs=40 +watchdog=6000000

# The same testbench under Verilator, for coverage runs
top-verilator: top-images
	@echo "test: top-level smoke under Verilator"
	@mkdir -p $(TOP_TB_BUILD)/verilator
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
	  --top-module cb_top_tb -F $(TOP_TB)/cb_top_tb.f $(abspath $(TOP_TB_DPI)) \
	  -CFLAGS -std=c++17 -j $(TOP_VERILATOR_JOBS) -Mdir $(TOP_TB_BUILD)/verilator -o Vcb_top_tb
	$(TOP_TB_BUILD)/verilator/Vcb_top_tb +verilator+seed+$(SEED) $(TOP_TB_ARGS) +tests=$${TOP_VERILATOR_TESTS:-smoke}
