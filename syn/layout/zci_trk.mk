# Tracker slice layout size

# Lay the tracker out with 9 trackers, because its default of 64 synthesizes
# to about 270,000 cells, far past the 40,000 cells up to which a unit is laid
# out whole.
# Every part stays: the entries, the CAM with its write records, the decision,
# snoop, event and fault logic, the exclusive monitors and both levels of the
# free pick, which needs more than eight trackers. Both reserves keep their
# default of 4, so one tracker is left for normal requests.
#
# Note that 9 trackers still synthesize to about 68,800 cells, because the
# write records and the exclusive monitors do not scale with TRACKERS.
ifeq ($(ZCI_LAYOUT),1)
export VERILOG_TOP_PARAMS = TRACKERS 9
endif
