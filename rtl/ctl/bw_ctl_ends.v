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
    output wire [               `BW_INSTR_W-1:0] fire_instr,
    output wire                                  time_reached
);

  localparam integer HALF_W = `BW_TIME_W / 2;
  localparam integer PICK_LEVELS = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam integer PICK_LEAVES = 1 << PICK_LEVELS;

  reg  [NUM_INSTRUMENTS-1:0] tod_lo_ge_reg;
  reg  [NUM_INSTRUMENTS-1:0] tod_hi_gt_reg;
  reg  [NUM_INSTRUMENTS-1:0] tod_hi_eq_reg;
  reg  [NUM_INSTRUMENTS-1:0] front_lo_lt_reg;
  reg  [NUM_INSTRUMENTS-1:0] front_hi_lt_reg;
  reg  [NUM_INSTRUMENTS-1:0] front_hi_eq_reg;
  reg  [NUM_INSTRUMENTS-1:0] live_reg;
  reg                        front_valid_reg;

  reg                        fire_valid_reg;
  reg  [    `BW_INSTR_W-1:0] fire_instr_reg;
  reg                        fire_valid_next;
  reg  [    `BW_INSTR_W-1:0] fire_instr_next;

  wire [NUM_INSTRUMENTS-1:0] due;
  wire [NUM_INSTRUMENTS-1:0] reached;
  wire [NUM_INSTRUMENTS-1:0] offered;
  wire [NUM_INSTRUMENTS-1:0] passed;

  // Ends wait in generations of the cycle in which they became due, oldest first. Past
  // GENERATIONS waiting generations, the youngest takes the new ends as well.
  localparam integer GENERATIONS = 8;
  localparam integer GEN_COUNT_W = $clog2(GENERATIONS + 1);

  reg  [                    NUM_INSTRUMENTS-1:0] reached_reg;
  reg  [        GENERATIONS*NUM_INSTRUMENTS-1:0] gen_reg;
  reg  [        GENERATIONS*NUM_INSTRUMENTS-1:0] gen_next;
  reg  [                        GEN_COUNT_W-1:0] gen_count_reg;
  reg  [                        GEN_COUNT_W-1:0] gen_count_next;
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
      assign passed[g] = live_reg[g] && live[g] && tod_reached;
      assign reached[g] = passed[g] && !(front_valid_reg && front_below);
      assign due[g] = reached[g] && !mask[g];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      front_valid_reg <= 1'b0;
    end else begin
      front_valid_reg <= stamp_front_valid;
    end
  end

  // Queue the ends that became due this cycle behind the generations already waiting
  wire [NUM_INSTRUMENTS-1:0] arrivals = reached & ~reached_reg;
  wire [NUM_INSTRUMENTS-1:0] head = gen_reg[0+:NUM_INSTRUMENTS];
  wire head_empty = ~|(head & reached);
  wire pop = gen_count_reg != 0 && head_empty;
  wire push = |arrivals;

  integer slot;
  always @(*) begin
    gen_count_next = gen_count_reg - {{(GEN_COUNT_W - 1) {1'b0}}, pop};
    for (slot = 0; slot < GENERATIONS; slot = slot + 1) begin
      if (pop && slot < GENERATIONS - 1) begin
        gen_next[slot*NUM_INSTRUMENTS+:NUM_INSTRUMENTS] =
            gen_reg[(slot+1)*NUM_INSTRUMENTS+:NUM_INSTRUMENTS] & reached;
      end else if (pop) begin
        gen_next[slot*NUM_INSTRUMENTS+:NUM_INSTRUMENTS] = {NUM_INSTRUMENTS{1'b0}};
      end else begin
        gen_next[slot*NUM_INSTRUMENTS+:NUM_INSTRUMENTS] =
            gen_reg[slot*NUM_INSTRUMENTS+:NUM_INSTRUMENTS] & reached;
      end
    end
    if (push) begin
      if (gen_count_next == GENERATIONS[GEN_COUNT_W-1:0]) begin
        gen_next[(GENERATIONS-1)*NUM_INSTRUMENTS+:NUM_INSTRUMENTS] =
            gen_next[(GENERATIONS-1)*NUM_INSTRUMENTS+:NUM_INSTRUMENTS] | arrivals;
      end else begin
        for (slot = 0; slot < GENERATIONS; slot = slot + 1) begin
          if (slot[GEN_COUNT_W-1:0] == gen_count_next) begin
            gen_next[slot*NUM_INSTRUMENTS+:NUM_INSTRUMENTS] = arrivals;
          end
        end
        gen_count_next = gen_count_next + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reached_reg   <= {NUM_INSTRUMENTS{1'b0}};
      gen_reg       <= {(GENERATIONS * NUM_INSTRUMENTS) {1'b0}};
      gen_count_reg <= {GEN_COUNT_W{1'b0}};
    end else begin
      reached_reg   <= reached;
      gen_reg       <= gen_next;
      gen_count_reg <= gen_count_next;
    end
  end

  // Offer the oldest waiting generation, or this cycle's arrivals when none waits. A later
  // end of a lower instrument must not overtake an end that waits for the phase check.
  assign offered = (gen_count_reg == 0) ? due : (head & due);

  // Pick the lowest due instrument in a binary tree, lower half first at every node. A node
  // with neither half due passes its lower half's index on, so no due instrument gives 0.
  generate
    for (g = 0; g < PICK_LEAVES; g = g + 1) begin : g_pick_leaf
      if (g < NUM_INSTRUMENTS) begin : g_used
        assign pick_valid[PICK_LEAVES+g] = offered[g];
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

  assign fire_valid   = fire_valid_reg;
  assign fire_instr   = fire_instr_reg;

  // Flag a live instrument whose time has reached its end, with or without records owed
  assign time_reached = |passed;

endmodule
