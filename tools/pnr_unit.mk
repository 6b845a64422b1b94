# Router options for the unit layout flow

# Hold each clock tree to 40 ps of skew. The router's default allows a tenth of
# the period, which left 200 ps between the RAM macros and the registers they feed.
export CTS_ARGS = -max_skew 40

# Time the whole top's ports against a port clock that follows its own tree. Its
# clock reaches the registers about 780 ps after the root, and against the fixed
# 150 ps of the unit constraints every output missed WC setup by up to 725 ps and
# every input needed the difference as hold padding. The neighbouring blocks of
# the chip sit on the same balanced tree, so the aligned latency is the one that
# stands for them.
PNR_UNIT_ARGS_bw_top = PNR_ALIGN_VIRTUAL_CLOCKS=1
