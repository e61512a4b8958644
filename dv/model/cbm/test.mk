# Bit-exact model

CBM_DIR := dv/model/cbm
CBM_SOURCES := $(wildcard $(CBM_DIR)/cbm*.cpp)
CBM_HEADERS := $(wildcard $(CBM_DIR)/cbm*.h)
CBM_LIB := $(BUILD_DIR)/model/libcbm.so
CBM_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -Werror -fPIC

$(CBM_LIB): $(CBM_SOURCES) $(CBM_HEADERS)
	@mkdir -p $(dir $@)
	g++ $(CBM_CXXFLAGS) -shared -o $@ $(CBM_SOURCES)

# Build the DPI code of a testbench with the model once into a shared library, which every
# run of that testbench loads, because the simulator would otherwise compile the same C++ on
# every run: library, testbench C++ files. The optimization level is the one that the
# simulator took for the C++ files.
CBM_DPI_CXXFLAGS := -O1 -std=c++17 -fPIC -shared -I$(CBM_DIR)
DPI_BUILD := $(BUILD_DIR)/dpi

define cbm_dpi_lib
$(1): $(2) $(CBM_SOURCES) $(CBM_HEADERS)
	@mkdir -p $$(dir $$@)
	g++ $(CBM_DPI_CXXFLAGS) -o $$@ $(2) $(CBM_SOURCES)
endef

.PHONY: model-lib model-rom model-test
model-lib: $(CBM_LIB)

# Regenerate the constant tables and compare with the committed header
model-rom:
	@echo "test: model tables against py3gpp"
	$(PYTHON) $(CBM_DIR)/gen_cbm_rom.py --check

# About 30 s
model-test: $(CBM_LIB) model-rom
	@echo "test: bit-exact model against the frame generator"
	CBM_LIB=$(abspath $(CBM_LIB)) $(PYTHON) $(CBM_DIR)/test_cbm.py

TESTS += model-test
