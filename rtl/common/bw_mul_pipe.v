// Pipelined unsigned multiplier

module bw_mul_pipe #(
    parameter integer A_W   = 40,
    parameter integer B_W   = 41,
    parameter integer P_W   = 81,
    parameter integer TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    input  wire [  A_W-1:0] s_a,
    input  wire [  B_W-1:0] s_b,
    input  wire [TAG_W-1:0] s_tag,
    output wire             m_valid,
    output wire [  P_W-1:0] m_product,
    output wire [TAG_W-1:0] m_tag
);

  localparam integer DIGIT_W = 16;
  localparam integer PP_W = 2 * DIGIT_W;
  localparam integer A_DIGITS = (A_W + DIGIT_W - 1) / DIGIT_W;
  localparam integer B_DIGITS = (B_W + DIGIT_W - 1) / DIGIT_W;
  localparam integer A_PAD_W = A_DIGITS * DIGIT_W;
  localparam integer B_PAD_W = B_DIGITS * DIGIT_W;
  localparam integer PP_COUNT = A_DIGITS * B_DIGITS;
  localparam integer MAX_A_DIGITS = 3;
  localparam integer ROW_VECTORS = 2 * MAX_A_DIGITS;
  localparam integer CHUNK_W = 32;
  localparam integer CHUNKS = (P_W + CHUNK_W - 1) / CHUNK_W;
  localparam integer WORK_W = CHUNKS * CHUNK_W;
  localparam integer LATENCY = 3 + CHUNKS;

  // Register the operands so each multiply starts from flops
  reg [A_W-1:0] a_reg;
  reg [B_W-1:0] b_reg;
  always @(posedge clk) begin
    a_reg <= s_a;
    b_reg <= s_b;
  end

  wire [A_PAD_W-1:0] a_pad = {{(A_PAD_W - A_W) {1'b0}}, a_reg};
  wire [B_PAD_W-1:0] b_pad = {{(B_PAD_W - B_W) {1'b0}}, b_reg};

  // Partial products, one 16x16 multiply each
  reg [PP_W-1:0] pp_reg[0:PP_COUNT-1];

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < A_DIGITS; gi = gi + 1) begin : g_pp_row
      for (gj = 0; gj < B_DIGITS; gj = gj + 1) begin : g_pp_col
        always @(posedge clk) begin
          pp_reg[gi*B_DIGITS+gj] <= a_pad[gi*DIGIT_W+:DIGIT_W] * b_pad[gj*DIGIT_W+:DIGIT_W];
        end
      end
    end
  endgenerate

  // Gather each row's even and odd products into two non-overlapping vectors.
  // The reduction below takes at most three rows, so A_W must not exceed 48.
  reg [WORK_W-1:0] row_vec[0:ROW_VECTORS-1];
  integer i;
  integer j;
  always @* begin
    for (i = 0; i < ROW_VECTORS; i = i + 1) begin
      row_vec[i] = {WORK_W{1'b0}};
    end
    for (i = 0; i < A_DIGITS; i = i + 1) begin
      for (j = 0; j < B_DIGITS; j = j + 1) begin
        row_vec[2*i+(j&1)] = row_vec[2*i+(j&1)] |
            ({{(WORK_W - PP_W) {1'b0}}, pp_reg[i*B_DIGITS+j]} << (DIGIT_W * (i + j)));
      end
    end
  end

  // Reduce six vectors to two with three carry-save levels
  wire [WORK_W-1:0] level1_sum0 = row_vec[0] ^ row_vec[1] ^ row_vec[2];
  wire [WORK_W-1:0] level1_carry0 =
      ((row_vec[0] & row_vec[1]) | (row_vec[0] & row_vec[2]) | (row_vec[1] & row_vec[2])) << 1;
  wire [WORK_W-1:0] level1_sum1 = row_vec[3] ^ row_vec[4] ^ row_vec[5];
  wire [WORK_W-1:0] level1_carry1 =
      ((row_vec[3] & row_vec[4]) | (row_vec[3] & row_vec[5]) | (row_vec[4] & row_vec[5])) << 1;
  wire [WORK_W-1:0] level2_sum = level1_sum0 ^ level1_carry0 ^ level1_sum1;
  wire [WORK_W-1:0] level2_carry = ((level1_sum0 & level1_carry0) |
                                    (level1_sum0 & level1_sum1) |
                                    (level1_carry0 & level1_sum1)) << 1;
  wire [WORK_W-1:0] level3_sum = level2_sum ^ level2_carry ^ level1_carry1;
  wire [WORK_W-1:0] level3_carry = ((level2_sum & level2_carry) |
                                    (level2_sum & level1_carry1) |
                                    (level2_carry & level1_carry1)) << 1;

  reg [WORK_W-1:0] csa_sum_reg;
  reg [WORK_W-1:0] csa_carry_reg;
  always @(posedge clk) begin
    csa_sum_reg   <= level3_sum;
    csa_carry_reg <= level3_carry;
  end

  // Add the two vectors one 32-bit chunk per stage
  wire [WORK_W-1:0] stage_sum[0:CHUNKS];
  wire [WORK_W-1:0] stage_carry[0:CHUNKS];
  wire [WORK_W-1:0] stage_result[0:CHUNKS];
  wire stage_cin[0:CHUNKS];

  assign stage_sum[0]    = csa_sum_reg;
  assign stage_carry[0]  = csa_carry_reg;
  assign stage_result[0] = {WORK_W{1'b0}};
  assign stage_cin[0]    = 1'b0;

  genvar gk;
  generate
    for (gk = 0; gk < CHUNKS; gk = gk + 1) begin : g_chunk
      reg [WORK_W-1:0] sum_reg;
      reg [WORK_W-1:0] carry_reg;
      reg [WORK_W-1:0] result_reg;
      reg cin_reg;
      wire [CHUNK_W:0] chunk_total = {1'b0, stage_sum[gk][gk*CHUNK_W+:CHUNK_W]} +
          {1'b0, stage_carry[gk][gk*CHUNK_W+:CHUNK_W]} + {{CHUNK_W{1'b0}}, stage_cin[gk]};
      always @(posedge clk) begin
        sum_reg <= stage_sum[gk];
        carry_reg <= stage_carry[gk];
        result_reg <= stage_result[gk];
        result_reg[gk*CHUNK_W+:CHUNK_W] <= chunk_total[CHUNK_W-1:0];
        cin_reg <= chunk_total[CHUNK_W];
      end
      assign stage_sum[gk+1]    = sum_reg;
      assign stage_carry[gk+1]  = carry_reg;
      assign stage_result[gk+1] = result_reg;
      assign stage_cin[gk+1]    = cin_reg;
    end
  endgenerate

  assign m_product = stage_result[CHUNKS][P_W-1:0];

  // Valid and tag travel beside the data
  reg [LATENCY-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:LATENCY-1];
  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
    end
  end
  always @(posedge clk) begin
    tag_reg[0] <= s_tag;
    for (k = 1; k < LATENCY; k = k + 1) begin
      tag_reg[k] <= tag_reg[k-1];
    end
  end

  assign m_valid = valid_reg[LATENCY-1];
  assign m_tag   = tag_reg[LATENCY-1];

endmodule
