# Castlebar-SCL settings of the layout units

# Parameters of a unit's build other than default, named as the unit declares them.
# The small build of these units is the default one, and the other units have no
# parameters, so they have only the default build.
PNR_PARAMS_large_cb_csr = NumCores=4 SlotUnits=144 RobEntries=16
PNR_PARAMS_large_cb_llr_in = NumCores=4 SlotUnits=144
PNR_PARAMS_large_cb_sched = NumCores=4 RobEntries=16
PNR_PARAMS_large_cb_tbl = NumCores=4

# Core utilization in percent, where a unit needs other than config.mk gives
# (PNR_UTILIZATION_<unit>)

# Give the core slice more room for its hold buffers, about 187,000. At 50 % the hold repair
# after global routing took more setup slack from the paths of pair_i into the front end, and
# setup missed at WC once the routed clock tree reached their registers earlier than its
# estimate.
PNR_UTILIZATION_cb_core_slice = 40

# Repair margins in ps, where a unit needs other than config.mk gives
# (PNR_SETUP_MARGIN_<unit>, PNR_HOLD_MARGIN_<unit>)

# Aim hold repair of cb_tbl higher, because routing took about 10 ps from the
# input paths into the enables of its RAM macros at BC.
PNR_HOLD_MARGIN_cb_tbl = 16

# Aim hold repair of cb_llr_in higher, because routing left it 1.6 ps of hold slack at BC
# on the write data of a RAM macro with the default margin.
PNR_HOLD_MARGIN_cb_llr_in = 16

# Aim hold repair of the core slice higher, because its whole layout on the release 1.0 RTL
# missed hold at BC by 2.2 ps on 213 endpoints after routing took the margin of 8 ps.
PNR_HOLD_MARGIN_cb_core_slice = 16
