// Reciprocal check for the configure command

`include "bw_defs.vh"

module bw_csr_recip_check (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  start,
    input  wire [`BW_TIERS*`BW_TICK_RECIP_W-1:0] tier_recip,
    input  wire [ `BW_TIERS*`BW_TICK_SIZE_W-1:0] tier_size,
    input  wire [           `BW_LOT_RECIP_W-1:0] lot_recip,
    input  wire [                 `BW_QTY_W-1:0] lot_size,
    output wire                                  done,
    output wire [                   `BW_TIERS:0] recip_ok
);

  // Product r * s is built column by column from 16-bit limbs
  localparam integer LIMB_W = 16;
  localparam integer RECIP_LIMBS = 3;
  localparam integer OPERAND_W = LIMB_W * RECIP_LIMBS;
  localparam integer SIZE_W = `BW_TICK_SIZE_W;
  localparam integer PART_W = 2 * LIMB_W;
  localparam integer ACC_W = PART_W + 2;
  localparam integer CARRY_W = ACC_W - LIMB_W;
  localparam integer PRODUCT_W = OPERAND_W + SIZE_W;
  localparam integer PRODUCTS = `BW_TIERS + 1;
  localparam integer PRODUCT_IDX_W = 3;
  localparam integer COLUMN_W = 2;
  localparam [COLUMN_W-1:0] COLUMN_FIRST = 2'd0;
  localparam [COLUMN_W-1:0] COLUMN_LAST = 2'd3;
  localparam [PRODUCT_IDX_W-1:0] PRODUCT_LOT = `BW_TIERS;
  localparam integer QUOT_W = PRODUCT_W - SIZE_W;
  // A correct reciprocal r = ceil(2^K / s) gives 2^K <= r*s < 2^K + s, so bits above
  // bit 31 of r*s equal 2^(K-32) and the low 32 bits are below s
  localparam [QUOT_W-1:0] TIER_QUOT = {{(QUOT_W - 9) {1'b0}}, 9'h100};
  localparam [QUOT_W-1:0] LOT_QUOT = {{(QUOT_W - 1) {1'b0}}, 1'b1};

  // Issue counters
  reg issue_active_reg;
  reg [PRODUCT_IDX_W-1:0] issue_product_reg;
  reg [COLUMN_W-1:0] issue_column_reg;

  wire issue_last = (issue_product_reg == PRODUCT_LOT) && (issue_column_reg == COLUMN_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_active_reg  <= 1'b0;
      issue_product_reg <= {PRODUCT_IDX_W{1'b0}};
      issue_column_reg  <= COLUMN_FIRST;
    end else if (start) begin
      issue_active_reg  <= 1'b1;
      issue_product_reg <= {PRODUCT_IDX_W{1'b0}};
      issue_column_reg  <= COLUMN_FIRST;
    end else if (issue_active_reg) begin
      issue_column_reg <= issue_column_reg + 1'b1;
      if (issue_column_reg == COLUMN_LAST) issue_product_reg <= issue_product_reg + 1'b1;
      if (issue_last) issue_active_reg <= 1'b0;
    end
  end

  // Select the operands of the product being issued
  reg [OPERAND_W-1:0] recip_sel;
  reg [   SIZE_W-1:0] size_sel;

  always @* begin
    recip_sel = {OPERAND_W{1'b0}};
    size_sel  = {SIZE_W{1'b0}};
    if (issue_product_reg == PRODUCT_LOT) begin
      recip_sel[`BW_LOT_RECIP_W-1:0] = lot_recip;
      size_sel = lot_size;
    end else begin
      recip_sel[`BW_TICK_RECIP_W-1:0] = tier_recip[issue_product_reg[1:0]*`BW_TICK_RECIP_W+:`BW_TICK_RECIP_W];
      size_sel = tier_size[issue_product_reg[1:0]*SIZE_W+:SIZE_W];
    end
  end

  wire [       LIMB_W-1:0] recip_limb0 = recip_sel[0+:LIMB_W];
  wire [       LIMB_W-1:0] recip_limb1 = recip_sel[LIMB_W+:LIMB_W];
  wire [       LIMB_W-1:0] recip_limb2 = recip_sel[2*LIMB_W+:LIMB_W];
  wire [       LIMB_W-1:0] size_limb0 = size_sel[0+:LIMB_W];
  wire [       LIMB_W-1:0] size_limb1 = size_sel[LIMB_W+:LIMB_W];

  // Stage 1: limb pairs of one column
  reg                      op_valid_reg;
  reg  [PRODUCT_IDX_W-1:0] op_product_reg;
  reg  [     COLUMN_W-1:0] op_column_reg;
  reg  [       LIMB_W-1:0] op_a0_reg;
  reg  [       LIMB_W-1:0] op_b0_reg;
  reg  [       LIMB_W-1:0] op_a1_reg;
  reg  [       LIMB_W-1:0] op_b1_reg;

  always @(posedge clk) begin
    if (!rst_n) op_valid_reg <= 1'b0;
    else op_valid_reg <= issue_active_reg && !start;
  end

  always @(posedge clk) begin
    op_product_reg <= issue_product_reg;
    op_column_reg  <= issue_column_reg;
    case (issue_column_reg)
      2'd0: begin
        op_a0_reg <= recip_limb0;
        op_b0_reg <= size_limb0;
        op_a1_reg <= {LIMB_W{1'b0}};
        op_b1_reg <= {LIMB_W{1'b0}};
      end
      2'd1: begin
        op_a0_reg <= recip_limb1;
        op_b0_reg <= size_limb0;
        op_a1_reg <= recip_limb0;
        op_b1_reg <= size_limb1;
      end
      2'd2: begin
        op_a0_reg <= recip_limb2;
        op_b0_reg <= size_limb0;
        op_a1_reg <= recip_limb1;
        op_b1_reg <= size_limb1;
      end
      default: begin
        op_a0_reg <= recip_limb2;
        op_b0_reg <= size_limb1;
        op_a1_reg <= {LIMB_W{1'b0}};
        op_b1_reg <= {LIMB_W{1'b0}};
      end
    endcase
  end

  // Stage 2: two 16x16 partial products
  reg                     part_valid_reg;
  reg [PRODUCT_IDX_W-1:0] part_product_reg;
  reg [     COLUMN_W-1:0] part_column_reg;
  reg [       PART_W-1:0] part0_reg;
  reg [       PART_W-1:0] part1_reg;

  always @(posedge clk) begin
    if (!rst_n) part_valid_reg <= 1'b0;
    else part_valid_reg <= op_valid_reg && !start;
  end

  always @(posedge clk) begin
    part_product_reg <= op_product_reg;
    part_column_reg  <= op_column_reg;
    part0_reg        <= op_a0_reg * op_b0_reg;
    part1_reg        <= op_a1_reg * op_b1_reg;
  end

  // Stage 3: column sum with the carry of the previous column
  reg sum_valid_reg;
  reg [PRODUCT_IDX_W-1:0] sum_product_reg;
  reg [CARRY_W-1:0] carry_reg;
  reg [PRODUCT_W-1:0] product_reg;

  wire [ACC_W-1:0] carry_in = (part_column_reg == COLUMN_FIRST) ? {ACC_W{1'b0}} : {{(ACC_W - CARRY_W) {1'b0}}, carry_reg};
  wire [ACC_W-1:0] column_sum = carry_in + {2'b00, part0_reg} + {2'b00, part1_reg};

  always @(posedge clk) begin
    if (!rst_n) sum_valid_reg <= 1'b0;
    else sum_valid_reg <= part_valid_reg && !start && (part_column_reg == COLUMN_LAST);
  end

  always @(posedge clk) begin
    if (part_valid_reg) begin
      carry_reg <= column_sum[ACC_W-1:LIMB_W];
      product_reg[part_column_reg*LIMB_W+:LIMB_W] <= column_sum[LIMB_W-1:0];
      if (part_column_reg == COLUMN_LAST)
        product_reg[PRODUCT_W-1:PRODUCT_W-LIMB_W] <= column_sum[PART_W-1:LIMB_W];
      sum_product_reg <= part_product_reg;
    end
  end

  // Stage 4: compare against the bounds of a correct reciprocal
  reg [  SIZE_W-1:0] cmp_size;
  reg [  QUOT_W-1:0] cmp_quot;
  reg [PRODUCTS-1:0] ok_reg;
  reg                done_reg;

  always @* begin
    if (sum_product_reg == PRODUCT_LOT) begin
      cmp_size = lot_size;
      cmp_quot = LOT_QUOT;
    end else begin
      cmp_size = tier_size[sum_product_reg[1:0]*SIZE_W+:SIZE_W];
      cmp_quot = TIER_QUOT;
    end
  end

  wire product_ok = (product_reg[PRODUCT_W-1:SIZE_W] == cmp_quot) && (product_reg[SIZE_W-1:0] < cmp_size);

  always @(posedge clk) begin
    if (!rst_n) begin
      ok_reg   <= {PRODUCTS{1'b0}};
      done_reg <= 1'b0;
    end else if (start) begin
      ok_reg   <= {PRODUCTS{1'b0}};
      done_reg <= 1'b0;
    end else if (sum_valid_reg) begin
      ok_reg[sum_product_reg] <= product_ok;
      if (sum_product_reg == PRODUCT_LOT) done_reg <= 1'b1;
    end
  end

  assign done     = done_reg;
  assign recip_ok = ok_reg;

endmodule
