# Accuracy, noise-only and false-alarm sweeps on the models

SWEEP_DIR := dv/sweep
SWEEP_BUILD := $(BUILD_DIR)/sweep
SWEEP := $(SWEEP_BUILD)/cb_sweep
SWEEP_SOURCES := $(wildcard $(SWEEP_DIR)/*.cpp) $(CBM_SOURCES) dv/model/float/cb_float_model.cpp
SWEEP_HEADERS := $(wildcard $(SWEEP_DIR)/*.h) $(CBM_HEADERS) dv/model/float/cb_float_model.h
SWEEP_THREADS ?= $(shell nproc)
SWEEP_FAMILY ?= ib
SWEEP_SEED ?= 1
SWEEP_FRAMES ?= 20000
SWEEP_NOISE_FRAMES ?= 20000
SWEEP_ALARM_FRAMES ?= 200000
SWEEP_OPTIONS = --family $(SWEEP_FAMILY) --seed $(SWEEP_SEED) --threads $(SWEEP_THREADS) \
  --images tables/images

# Accuracy table: AL/A/Es-N0 range in dB, starting about 1 dB below the float 1% point
SWEEP_ACCURACY_POINTS := 2/12/-4.5:4:0.5 2/140/3.5:10:0.5 4/12/-7.5:2:0.5 \
  4/140/-0.5:6:0.5 8/12/-10.5:0:0.5 8/140/-3.5:4:0.5

# Noise-only candidates at the float 1% point of each configuration
SWEEP_NOISE_POINTS := 2/12/-3.35 2/140/4.71 4/12/-6.51 4/140/0.62 8/12/-9.63 8/140/-2.63

# Calibration: each code from 1 dB below its 1% point of the bit-exact model up to 12 dB
SWEEP_CALIBRATION_POINTS := 1/12/-1:12:0.5 2/12/-4:12:0.5 2/140/4:12:0.5 4/12/-7:12:0.5 \
  4/140/-0.5:12:0.5 8/12/-8:12:0.5 8/140/-3.5:12:0.5 16/12/-11.5:12:0.5 16/140/-5:12:0.5

$(SWEEP): $(SWEEP_SOURCES) $(SWEEP_HEADERS)
	@mkdir -p $(dir $@)
	g++ -O2 -std=c++17 -Wall -Wextra -Werror -I$(SWEEP_DIR) -I$(CBM_DIR) -Idv/model/float \
	  -o $@ $(SWEEP_SOURCES) -lpthread

.PHONY: sweep-smoke sweep-accuracy sweep-noise sweep-falsealarm sweep-calibrate

# Encoder against the generator, then short runs of every sweep, about 30 s
sweep-smoke: $(SWEEP)
	@echo "test: sweep encoder against the frame generator"
	$(PYTHON) $(SWEEP_DIR)/check_frames.py --sweep $(SWEEP)
	@echo "test: sweep accuracy run, 300 frames per point"
	@# A gap measured on 300 frames says little, so only a run error (status 2) fails here
	status=0; $(SWEEP) accuracy $(SWEEP_OPTIONS) --point 8/140/-3:0:1 --frames 300 || status=$$?; 	  test $$status -le 1
	@echo "test: sweep noise-only run, 2,000 frames"
	$(SWEEP) noise $(SWEEP_OPTIONS) --point 8/12/0 --frames 2000 --float

# 20,000 frames per point for the six codes of the accuracy table, both modes
sweep-accuracy: $(SWEEP)
	@echo "sweep: accuracy, $(SWEEP_FRAMES) frames per point"
	$(SWEEP) accuracy $(SWEEP_OPTIONS) --frames $(SWEEP_FRAMES) \
	  $(addprefix --point ,$(SWEEP_ACCURACY_POINTS))

# Early-termination share of noise-only candidates, estimated from the node schedule
sweep-noise: $(SWEEP)
	@echo "sweep: noise-only early termination, $(SWEEP_NOISE_FRAMES) frames per code"
	$(SWEEP) noise $(SWEEP_OPTIONS) --frames $(SWEEP_NOISE_FRAMES) --rntis 8 \
	  $(addprefix --point ,$(SWEEP_NOISE_POINTS))

# False alarms of the bit-exact and float decoders on the same noise and RNTI list
sweep-falsealarm: $(SWEEP)
	@echo "sweep: false alarms, $(SWEEP_ALARM_FRAMES) noise-only frames per code"
	$(SWEEP) noise $(SWEEP_OPTIONS) --frames $(SWEEP_ALARM_FRAMES) --rntis 8 --float \
	  $(addprefix --point ,$(SWEEP_NOISE_POINTS))

# Recalibrate C1 to C3 of every family and regenerate the table images
sweep-calibrate: $(SWEEP)
	@echo "sweep: calibrating the termination thresholds"
	@rm -f $(SWEEP_BUILD)/termination.txt
	@for family in ib uniform; do \
	  $(SWEEP) calibrate $(SWEEP_OPTIONS) --family $$family --lists 8,2 --frames 150 \
	    $(addprefix --point ,$(SWEEP_CALIBRATION_POINTS)) --output $(SWEEP_BUILD)/$$family.txt; \
	  cat $(SWEEP_BUILD)/$$family.txt >> $(SWEEP_BUILD)/termination.txt; \
	done
	cp $(SWEEP_BUILD)/termination.txt tables/termination.txt
	$(PYTHON) tables/gen_tables.py

TESTS += sweep-smoke
