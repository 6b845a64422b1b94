# Router options for the unit layout flow

# Hold each clock tree to 40 ps of skew. The router's default allows a tenth of
# the period, which left 200 ps between the RAM macros and the registers they feed.
export CTS_ARGS = -max_skew 40
