# Reset release of the routed units

STA ?= sta
RESET_STA_THREADS ?= 2
RESET_STA_DIR ?= $(abspath $(BUILD_DIR))/reset_sta
RESET_STA_SDC ?= $(pnr_results)/6_final.sdc

# Each corner is timed in a run of its own, because OpenSTA 3.1.0 gives other figures for the
# second corner when both are defined in one run (cb_llr_in BC hold 0.09 ps there, 2.98 ps alone).
RESET_STA_CORNERS ?= WC BC

# Standard cells of a corner (SS or FF), then the RAM macros, which have one corner only
reset_sta_cells = AO_RVT_%_nldm_211120.lib.gz INVBUF_RVT_%_nldm_220122.lib.gz \
  OA_RVT_%_nldm_211120.lib.gz SEQ_RVT_%_nldm_220123.lib SIMPLE_RVT_%_nldm_211120.lib.gz
reset_sta_libs = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(subst %,$(1),$(reset_sta_cells))) \
  $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(RAM_MACROS)))

reset_sta_out = $(RESET_STA_DIR)/$(notdir $(pnr_dir))
reset_sta_signoff = $(pnr_dir)/reports/asap7/$(pnr_nickname)/base/6_signoff.rpt

.PHONY: pnr-reset-sta

# Time a unit's routed layout with OpenSTA and print the router's own figures beside it
pnr-reset-sta:
	@test -n "$(PNR_UNIT)" || { echo "error: set PNR_UNIT" >&2; exit 1; }
	@test -f $(pnr_results)/6_final.spef || { echo "error: no routed layout in $(pnr_results)" >&2; exit 1; }
	@echo "pnr-reset-sta: $(PNR_UNIT) ($(PNR_BUILD)) into $(reset_sta_out)"
	@rc=0; \
	for corner in $(RESET_STA_CORNERS); do \
	  mkdir -p $(reset_sta_out)/$$corner; \
	  CB_DESIGN=$(PNR_UNIT) RESET_STA_RESULTS=$(pnr_results) RESET_STA_SDC=$(RESET_STA_SDC) \
	    RESET_STA_OUT=$(reset_sta_out)/$$corner RESET_STA_CORNERS=$$corner \
	    RESET_STA_LIBS_WC="$(call reset_sta_libs,SS)" RESET_STA_LIBS_BC="$(call reset_sta_libs,FF)" \
	    $(STA) -no_splash -threads $(RESET_STA_THREADS) -exit $(CURDIR)/syn/pnr_reset_sta.tcl \
	    < /dev/null > $(reset_sta_out)/$$corner/sta.log 2>&1 || rc=$$?; \
	  grep -hE '^(reset_sta|Error)' $(reset_sta_out)/$$corner/sta.log || tail -20 $(reset_sta_out)/$$corner/sta.log; \
	done; \
	echo "pnr-reset-sta: figures of the router"; \
	grep -h '^corner' $(reset_sta_signoff) || echo "pnr-reset-sta: no sign-off report of the router"; \
	if [ $$rc -ne 0 ]; then echo "pnr-reset-sta: $(PNR_UNIT) FAILED (exit $$rc)" >&2; fi; \
	exit $$rc
