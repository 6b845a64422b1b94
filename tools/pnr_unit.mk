# Router options for the unit layout flow

# Hold each clock tree to 40 ps of skew. The router's default allows a tenth of
# the period, which left 200 ps between the RAM macros and the registers they feed.
export CTS_ARGS = -max_skew 40

# Time the whole top's ports against a port clock that follows its own tree. Its
# clock reaches the registers about 780 ps after the root, and against the fixed
# 150 ps of the unit constraints the APB read data missed WC setup by up to 725 ps
# after the tree, and every input would need the difference as hold padding. The
# neighbouring blocks of the chip sit on the same balanced tree, so the aligned
# latency is the one that stands for them. The stock flow scripts do not read the
# router's own variable for this, so a hook sets it before every timed step and
# before the corner report.
ALIGN_STEPS = FLOORPLAN GLOBAL_PLACE_SKIP_IO GLOBAL_PLACE RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS \
	GLOBAL_ROUTE DETAIL_ROUTE FILLCELL FINAL_REPORT UNIT_REPORT
PNR_UNIT_ARGS_bw_top = $(foreach step,$(ALIGN_STEPS),PRE_$(step)_TCL=$(ROOT)/tools/pnr_align_clocks.tcl)
