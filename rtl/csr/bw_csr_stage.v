// Staging registers and tier table

`include "bw_defs.vh"

module bw_csr_stage (
    input wire        clk,
    input wire        rst_n,
    input wire        write_plain,
    input wire        write_tier,
    input wire [ 9:0] word,
    input wire [31:0] write_image,

    output wire [                           2:0] cfg_tier_count,
    output wire [     `BW_TIERS*`BW_PRICE_W-1:0] cfg_tier_lower,
    output wire [ `BW_TIERS*`BW_TICK_SIZE_W-1:0] cfg_tier_size,
    output wire [`BW_TIERS*`BW_TICK_RECIP_W-1:0] cfg_tier_recip,
    output wire [     `BW_TIERS*`BW_GTICK_W-1:0] cfg_tier_base,
    output wire [                          31:0] cfg_lot_size,
    output wire [           `BW_LOT_RECIP_W-1:0] cfg_lot_recip,
    output wire [               `BW_PRICE_W-1:0] cfg_ref_price,
    output wire [               `BW_PRICE_W-1:0] cfg_max_price,
    output wire [                `BW_TICK_W-1:0] cfg_collar_lo,
    output wire [                `BW_TICK_W-1:0] cfg_collar_hi,
    output wire [                `BW_TICK_W-1:0] cfg_ext_step,
    output wire [                           7:0] cfg_ext_max,
    output wire [                `BW_TIME_W-1:0] cfg_ext_duration,
    output wire [                `BW_TIME_W-1:0] cfg_end,
    output wire [              `BW_WINDOW_W-1:0] cfg_random_window,
    output wire [                `BW_LFSR_W-1:0] cfg_random_seed,
    output wire [            `BW_INTERVAL_W-1:0] cfg_ind_interval,
    output wire [        `BW_AUCTION_KIND_W-1:0] cfg_auction_kind
);

  // Register offsets
  `include "bw_csr_table_addr.vh"

  // Fields of one tier's window
  localparam [2:0] TIER_LOWER_LO = 3'd0;
  localparam [2:0] TIER_LOWER_HI = 3'd1;
  localparam [2:0] TIER_TICK_SIZE = 3'd2;
  localparam [2:0] TIER_RECIP_LO = 3'd3;
  localparam [2:0] TIER_RECIP_HI = 3'd4;
  localparam [2:0] TIER_BASE_LO = 3'd5;
  localparam [2:0] TIER_BASE_HI = 3'd6;

  localparam integer PRICE_W = `BW_PRICE_W;
  localparam integer HALF_W = 32;
  localparam integer SIZE_W = `BW_TICK_SIZE_W;
  localparam integer RECIP_W = `BW_TICK_RECIP_W;
  localparam integer BASE_W = `BW_GTICK_W;
  localparam integer TICK_W = `BW_TICK_W;
  localparam integer WINDOW_W = `BW_WINDOW_W;

  reg [2:0] tier_count_reg;
  reg [`BW_TIERS*`BW_PRICE_W-1:0] tier_lower_reg;
  reg [`BW_TIERS*`BW_TICK_SIZE_W-1:0] tier_size_reg;
  reg [`BW_TIERS*`BW_TICK_RECIP_W-1:0] tier_recip_reg;
  reg [`BW_TIERS*`BW_GTICK_W-1:0] tier_base_reg;
  reg [31:0] lot_size_reg;
  reg [`BW_LOT_RECIP_W-1:0] lot_recip_reg;
  reg [`BW_PRICE_W-1:0] ref_price_reg;
  reg [`BW_PRICE_W-1:0] max_price_reg;
  reg [`BW_TICK_W-1:0] collar_lo_reg;
  reg [`BW_TICK_W-1:0] collar_hi_reg;
  reg [`BW_TICK_W-1:0] ext_step_reg;
  reg [7:0] ext_max_reg;
  reg [`BW_TIME_W-1:0] ext_duration_reg;
  reg [`BW_TIME_W-1:0] end_reg;
  reg [`BW_WINDOW_W-1:0] random_window_reg;
  reg [`BW_LFSR_W-1:0] random_seed_reg;
  reg [`BW_INTERVAL_W-1:0] ind_interval_reg;
  reg [`BW_AUCTION_KIND_W-1:0] auction_kind_reg;

  wire [1:0] tier_index = word[4:3];
  wire [2:0] tier_field = word[2:0];
  wire [`BW_TIERS-1:0] write_tier_hit = write_tier ? (4'b0001 << tier_index) : 4'b0000;
  integer tier;

  // Write staging registers
  always @(posedge clk) begin
    if (!rst_n) begin
      tier_count_reg    <= 3'd0;
      lot_size_reg      <= 32'd0;
      lot_recip_reg     <= {`BW_LOT_RECIP_W{1'b0}};
      ref_price_reg     <= {PRICE_W{1'b0}};
      max_price_reg     <= {PRICE_W{1'b0}};
      collar_lo_reg     <= {TICK_W{1'b0}};
      collar_hi_reg     <= {TICK_W{1'b0}};
      ext_step_reg      <= {TICK_W{1'b0}};
      ext_max_reg       <= 8'd0;
      ext_duration_reg  <= {PRICE_W{1'b0}};
      end_reg           <= {PRICE_W{1'b0}};
      random_window_reg <= {WINDOW_W{1'b0}};
      random_seed_reg   <= {`BW_LFSR_W{1'b0}};
      ind_interval_reg  <= {`BW_INTERVAL_W{1'b0}};
      auction_kind_reg  <= `BW_AUCTION_OPENING;
    end else if (write_plain) begin
      case (word)
        ADDR_TIER_COUNT[11:2]: tier_count_reg <= write_image[2:0];
        ADDR_LOT_SIZE[11:2]: lot_size_reg <= write_image;
        ADDR_LOT_RECIP_LO[11:2]: lot_recip_reg[HALF_W-1:0] <= write_image;
        ADDR_LOT_RECIP_HI[11:2]: lot_recip_reg[HALF_W] <= write_image[0];
        ADDR_REF_PRICE_LO[11:2]: ref_price_reg[HALF_W-1:0] <= write_image;
        ADDR_REF_PRICE_HI[11:2]: ref_price_reg[PRICE_W-1:HALF_W] <= write_image;
        ADDR_MAX_PRICE_LO[11:2]: max_price_reg[HALF_W-1:0] <= write_image;
        ADDR_MAX_PRICE_HI[11:2]: max_price_reg[PRICE_W-1:HALF_W] <= write_image;
        ADDR_COLLAR[11:2]: begin
          collar_lo_reg <= write_image[TICK_W-1:0];
          collar_hi_reg <= write_image[16+:TICK_W];
        end
        ADDR_EXTENSION[11:2]: begin
          ext_step_reg <= write_image[TICK_W-1:0];
          ext_max_reg  <= write_image[23:16];
        end
        ADDR_EXT_DURATION_LO[11:2]: ext_duration_reg[HALF_W-1:0] <= write_image;
        ADDR_EXT_DURATION_HI[11:2]: ext_duration_reg[PRICE_W-1:HALF_W] <= write_image;
        ADDR_END_LO[11:2]: end_reg[HALF_W-1:0] <= write_image;
        ADDR_END_HI[11:2]: end_reg[PRICE_W-1:HALF_W] <= write_image;
        ADDR_RANDOM_WINDOW_LO[11:2]: random_window_reg[HALF_W-1:0] <= write_image;
        ADDR_RANDOM_WINDOW_HI[11:2]:
        random_window_reg[WINDOW_W-1:HALF_W] <= write_image[WINDOW_W-HALF_W-1:0];
        ADDR_RANDOM_SEED[11:2]: random_seed_reg <= write_image;
        ADDR_IND_INTERVAL[11:2]: ind_interval_reg <= write_image;
        ADDR_AUCTION_KIND[11:2]: auction_kind_reg <= write_image[`BW_AUCTION_KIND_W-1:0];
        default: ;
      endcase
    end
  end

  // Write tier registers
  always @(posedge clk) begin
    if (!rst_n) begin
      tier_lower_reg <= {(`BW_TIERS * PRICE_W) {1'b0}};
      tier_size_reg  <= {(`BW_TIERS * SIZE_W) {1'b0}};
      tier_recip_reg <= {(`BW_TIERS * RECIP_W) {1'b0}};
      tier_base_reg  <= {(`BW_TIERS * BASE_W) {1'b0}};
    end else begin
      for (tier = 0; tier < `BW_TIERS; tier = tier + 1) begin
        if (write_tier_hit[tier]) begin
          case (tier_field)
            TIER_LOWER_LO: tier_lower_reg[tier*PRICE_W+:HALF_W] <= write_image;
            TIER_LOWER_HI: tier_lower_reg[tier*PRICE_W+HALF_W+:HALF_W] <= write_image;
            TIER_TICK_SIZE: tier_size_reg[tier*SIZE_W+:SIZE_W] <= write_image;
            TIER_RECIP_LO: tier_recip_reg[tier*RECIP_W+:HALF_W] <= write_image;
            TIER_RECIP_HI:
            tier_recip_reg[tier*RECIP_W+HALF_W+:RECIP_W-HALF_W] <= write_image[RECIP_W-HALF_W-1:0];
            TIER_BASE_LO: tier_base_reg[tier*BASE_W+:HALF_W] <= write_image;
            TIER_BASE_HI:
            tier_base_reg[tier*BASE_W+HALF_W+:BASE_W-HALF_W] <= write_image[BASE_W-HALF_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  assign cfg_tier_count = tier_count_reg;
  assign cfg_tier_lower = tier_lower_reg;
  assign cfg_tier_size = tier_size_reg;
  assign cfg_tier_recip = tier_recip_reg;
  assign cfg_tier_base = tier_base_reg;
  assign cfg_lot_size = lot_size_reg;
  assign cfg_lot_recip = lot_recip_reg;
  assign cfg_ref_price = ref_price_reg;
  assign cfg_max_price = max_price_reg;
  assign cfg_collar_lo = collar_lo_reg;
  assign cfg_collar_hi = collar_hi_reg;
  assign cfg_ext_step = ext_step_reg;
  assign cfg_ext_max = ext_max_reg;
  assign cfg_ext_duration = ext_duration_reg;
  assign cfg_end = end_reg;
  assign cfg_random_window = random_window_reg;
  assign cfg_random_seed = random_seed_reg;
  assign cfg_ind_interval = ind_interval_reg;
  assign cfg_auction_kind = auction_kind_reg;

endmodule
