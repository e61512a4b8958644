# Castlebar-SCL floorplans of the layout units

# Core utilization in percent, where a unit needs other than config.mk gives

ifneq ($(PNR_UTILIZATION_$(CB_TOP)),)
export CORE_UTILIZATION = $(PNR_UTILIZATION_$(CB_TOP))
endif

# Repair margins in ps, where a unit needs other than config.mk gives

# Aim hold repair of cb_tbl higher, because routing took about 10 ps from the
# input paths into the enables of its RAM macros at BC.
PNR_HOLD_MARGIN_cb_tbl = 16

ifneq ($(PNR_SETUP_MARGIN_$(CB_TOP)),)
export SETUP_SLACK_MARGIN = $(PNR_SETUP_MARGIN_$(CB_TOP))
endif
ifneq ($(PNR_HOLD_MARGIN_$(CB_TOP)),)
export HOLD_SLACK_MARGIN = $(PNR_HOLD_MARGIN_$(CB_TOP))
endif
