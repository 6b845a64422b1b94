// Instrument table register offsets
// Included inside the register file modules that decode them.

localparam [11:0] ADDR_TIER_COUNT = 12'h080;
localparam [11:0] ADDR_LOT_SIZE = 12'h084;
localparam [11:0] ADDR_LOT_RECIP_LO = 12'h088;
localparam [11:0] ADDR_LOT_RECIP_HI = 12'h08C;
localparam [11:0] ADDR_REF_PRICE_LO = 12'h090;
localparam [11:0] ADDR_REF_PRICE_HI = 12'h094;
localparam [11:0] ADDR_MAX_PRICE_LO = 12'h098;
localparam [11:0] ADDR_MAX_PRICE_HI = 12'h09C;
localparam [11:0] ADDR_COLLAR = 12'h0A0;
localparam [11:0] ADDR_EXTENSION = 12'h0A4;
localparam [11:0] ADDR_EXT_DURATION_LO = 12'h0A8;
localparam [11:0] ADDR_EXT_DURATION_HI = 12'h0AC;
localparam [11:0] ADDR_END_LO = 12'h0B0;
localparam [11:0] ADDR_END_HI = 12'h0B4;
localparam [11:0] ADDR_RANDOM_WINDOW_LO = 12'h0B8;
localparam [11:0] ADDR_RANDOM_WINDOW_HI = 12'h0BC;
localparam [11:0] ADDR_RANDOM_SEED = 12'h0C0;
localparam [11:0] ADDR_IND_INTERVAL = 12'h0C4;
localparam [11:0] ADDR_AUCTION_KIND = 12'h0C8;
