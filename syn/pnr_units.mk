# Castlebar-SCL floorplans of the layout units

# Core utilization in percent, where a unit needs other than config.mk gives

ifneq ($(PNR_UTILIZATION_$(CB_TOP)),)
export CORE_UTILIZATION = $(PNR_UTILIZATION_$(CB_TOP))
endif
