# Sizes of the block
# The layout size is the one placed unit by unit; the full size is the default
# of every parameter. Widths are the base-two logarithms of the counts above them.

SIZE_NAMES := layout full

# Layout size
layout_INSTRUMENTS := 16
layout_ORDERS := 2048
layout_ORDER_W := 11
layout_LEVELS := 1024
layout_LEVEL_W := 10
layout_OID_BUCKETS := 512
layout_OID_BUCKET_W := 9
layout_LVL_BUCKETS := 512
layout_LVL_BUCKET_W := 9
layout_HOLD_DEPTH := 256

# Full size
full_INSTRUMENTS := 128
full_ORDERS := 32768
full_ORDER_W := 15
full_LEVELS := 8192
full_LEVEL_W := 13
full_OID_BUCKETS := 8192
full_OID_BUCKET_W := 13
full_LVL_BUCKETS := 4096
full_LVL_BUCKET_W := 12
full_HOLD_DEPTH := 256

# Parameters of the top at each size, as NAME=VALUE words
top_params = NUM_INSTRUMENTS=$($(1)_INSTRUMENTS) NUM_ORDERS=$($(1)_ORDERS) \
	NUM_LEVELS=$($(1)_LEVELS) OID_BUCKETS=$($(1)_OID_BUCKETS) \
	LVL_BUCKETS=$($(1)_LVL_BUCKETS) HOLD_DEPTH=$($(1)_HOLD_DEPTH)
