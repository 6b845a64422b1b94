// Phase control end detection

`include "bw_defs.vh"

module bw_ctl_ends #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [                `BW_TIME_W-1:0] time_of_day,
    input  wire                                  stamp_front_valid,
    input  wire [                `BW_TIME_W-1:0] stamp_front,
    input  wire [NUM_INSTRUMENTS*`BW_TIME_W-1:0] end_flat,
    input  wire [           NUM_INSTRUMENTS-1:0] live,
    input  wire [           NUM_INSTRUMENTS-1:0] mask,
    output wire                                  fire_valid,
    output wire [               `BW_INSTR_W-1:0] fire_instr
);

  localparam integer HALF_W = `BW_TIME_W / 2;
  localparam integer PICK_LEVELS = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam integer PICK_LEAVES = 1 << PICK_LEVELS;

  reg  [                    NUM_INSTRUMENTS-1:0] tod_lo_ge_reg;
  reg  [                    NUM_INSTRUMENTS-1:0] tod_hi_gt_reg;
  reg  [                    NUM_INSTRUMENTS-1:0] tod_hi_eq_reg;
  reg  [                    NUM_INSTRUMENTS-1:0] front_lo_lt_reg;
  reg  [                    NUM_INSTRUMENTS-1:0] front_hi_lt_reg;
  reg  [                    NUM_INSTRUMENTS-1:0] front_hi_eq_reg;
  reg  [                    NUM_INSTRUMENTS-1:0] live_reg;
  reg                                            front_valid_reg;

  reg                                            fire_valid_reg;
  reg  [                        `BW_INSTR_W-1:0] fire_instr_reg;
  reg                                            fire_valid_next;
  reg  [                        `BW_INSTR_W-1:0] fire_instr_next;

  wire [                    NUM_INSTRUMENTS-1:0] due;
  wire [                      2*PICK_LEAVES-1:1] pick_valid;
  wire [2*PICK_LEAVES*`BW_INSTR_W-1:`BW_INSTR_W] pick_instr;

  // Compare both halves of every end against the time and the stamp front
  genvar g;
  generate
    for (g = 0; g < NUM_INSTRUMENTS; g = g + 1) begin : g_compare
      wire [HALF_W-1:0] end_lo = end_flat[g*`BW_TIME_W+:HALF_W];
      wire [HALF_W-1:0] end_hi = end_flat[g*`BW_TIME_W+HALF_W+:HALF_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          tod_lo_ge_reg[g]   <= 1'b0;
          tod_hi_gt_reg[g]   <= 1'b0;
          tod_hi_eq_reg[g]   <= 1'b0;
          front_lo_lt_reg[g] <= 1'b0;
          front_hi_lt_reg[g] <= 1'b0;
          front_hi_eq_reg[g] <= 1'b0;
          live_reg[g]        <= 1'b0;
        end else begin
          tod_lo_ge_reg[g]   <= time_of_day[HALF_W-1:0] >= end_lo;
          tod_hi_gt_reg[g]   <= time_of_day[`BW_TIME_W-1:HALF_W] > end_hi;
          tod_hi_eq_reg[g]   <= time_of_day[`BW_TIME_W-1:HALF_W] == end_hi;
          front_lo_lt_reg[g] <= stamp_front[HALF_W-1:0] < end_lo;
          front_hi_lt_reg[g] <= stamp_front[`BW_TIME_W-1:HALF_W] < end_hi;
          front_hi_eq_reg[g] <= stamp_front[`BW_TIME_W-1:HALF_W] == end_hi;
          live_reg[g]        <= live[g];
        end
      end

      // The live bit sampled with the end keeps a just-rewritten end from firing on an old compare
      wire tod_reached = tod_hi_gt_reg[g] || (tod_hi_eq_reg[g] && tod_lo_ge_reg[g]);
      wire front_below = front_hi_lt_reg[g] || (front_hi_eq_reg[g] && front_lo_lt_reg[g]);
      assign due[g] = live_reg[g] && live[g] && !mask[g] && tod_reached &&
          !(front_valid_reg && front_below);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      front_valid_reg <= 1'b0;
    end else begin
      front_valid_reg <= stamp_front_valid;
    end
  end

  // Pick the lowest due instrument in a binary tree, lower half first at every node. A node
  // with neither half due passes its lower half's index on, so no due instrument gives 0.
  generate
    for (g = 0; g < PICK_LEAVES; g = g + 1) begin : g_pick_leaf
      if (g < NUM_INSTRUMENTS) begin : g_used
        assign pick_valid[PICK_LEAVES+g] = due[g];
      end else begin : g_pad
        assign pick_valid[PICK_LEAVES+g] = 1'b0;
      end
      localparam [`BW_INSTR_W-1:0] LEAF_INSTR = g;
      assign pick_instr[(PICK_LEAVES+g)*`BW_INSTR_W+:`BW_INSTR_W] = LEAF_INSTR;
    end

    for (g = 1; g < PICK_LEAVES; g = g + 1) begin : g_pick_node
      wire take_lower = pick_valid[2*g] || !pick_valid[2*g+1];
      assign pick_valid[g] = pick_valid[2*g] || pick_valid[2*g+1];
      assign pick_instr[g*`BW_INSTR_W+:`BW_INSTR_W] = take_lower ?
          pick_instr[2*g*`BW_INSTR_W+:`BW_INSTR_W] : pick_instr[(2*g+1)*`BW_INSTR_W+:`BW_INSTR_W];
    end
  endgenerate

  always @(*) begin
    fire_valid_next = pick_valid[1];
    fire_instr_next = pick_instr[`BW_INSTR_W+:`BW_INSTR_W];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fire_valid_reg <= 1'b0;
      fire_instr_reg <= {`BW_INSTR_W{1'b0}};
    end else begin
      fire_valid_reg <= fire_valid_next;
      fire_instr_reg <= fire_instr_next;
    end
  end

  assign fire_valid = fire_valid_reg;
  assign fire_instr = fire_instr_reg;

endmodule
