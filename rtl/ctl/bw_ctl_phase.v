// Phase control instrument state

`include "bw_defs.vh"

module bw_ctl_phase #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer COUNT_W         = 8,
    parameter integer IDX_W           = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input wire clk,
    input wire rst_n,

    // Event at the execute stage and its decisions
    input wire                   b_valid,
    input wire                   b_exec,
    input wire [`BW_INSTR_W-1:0] b_instr,
    input wire                   d_phase_we,
    input wire [`BW_PHASE_W-1:0] d_phase,
    input wire                   d_end_we,
    input wire                   d_kind_we,
    input wire                   d_count_clear,
    input wire                   d_collar_we,
    input wire [ `BW_TICK_W-1:0] d_collar_lo,
    input wire [ `BW_TICK_W-1:0] d_collar_hi,
    input wire                   d_configured,
    input wire                   d_fire,
    input wire                   d_draw,
    input wire                   replay_req,

    // Settings and the extension table word of the instrument
    input wire [`BW_TIME_W-1:0] cfg_end,
    input wire [`BW_AUCTION_KIND_W-1:0] cfg_auction_kind,
    input wire [`BW_LFSR_W-1:0] cfg_random_seed,
    input wire [`BW_WINDOW_W-1:0] ext_window,
    input wire [`BW_TIME_W-1:0] ext_duration,

    // Drawn ends, finished draws and extensions
    input wire                   draw_end_we,
    input wire [`BW_INSTR_W-1:0] draw_end_instr,
    input wire [ `BW_TIME_W-1:0] draw_end_value,
    input wire                   finish_valid,
    input wire [`BW_INSTR_W-1:0] finish_instr,
    input wire                   extend_valid,
    input wire [`BW_INSTR_W-1:0] extend_instr,
    input wire [    COUNT_W-1:0] extend_count,
    input wire [ `BW_TICK_W-1:0] extend_collar_lo,
    input wire [ `BW_TICK_W-1:0] extend_collar_hi,

    // Held lists and the end comparators
    input  wire [           NUM_INSTRUMENTS-1:0] held,
    input  wire                                  sel_fire,
    input  wire [               `BW_INSTR_W-1:0] fire_instr,
    output wire [           NUM_INSTRUMENTS-1:0] replay_request,
    output wire [NUM_INSTRUMENTS*`BW_TIME_W-1:0] end_flat,
    output wire [           NUM_INSTRUMENTS-1:0] live,
    output wire [           NUM_INSTRUMENTS-1:0] fire_mask,
    output wire [           NUM_INSTRUMENTS-1:0] instr_open,
    output wire [           NUM_INSTRUMENTS-1:0] instr_closed,

    // Reads
    input  wire [      IDX_W-1:0] in_index,
    input  wire [      IDX_W-1:0] rp_index,
    input  wire [      IDX_W-1:0] b_index,
    input  wire [      IDX_W-1:0] finish_index,
    input  wire [      IDX_W-1:0] select_index,
    output wire [ `BW_TIME_W-1:0] in_end,
    output wire [ `BW_TIME_W-1:0] rp_end,
    output wire [`BW_PHASE_W-1:0] b_phase,
    output wire [ `BW_TIME_W-1:0] b_end,
    output wire [    COUNT_W-1:0] b_count,
    output wire [ `BW_LFSR_W-1:0] b_lfsr,
    output wire                   b_pending,
    output wire                   b_configured,
    output wire                   b_undrawn,
    output wire [ `BW_TICK_W-1:0] b_collar_lo,
    output wire [ `BW_TICK_W-1:0] b_collar_hi,
    output wire [`BW_PHASE_W-1:0] finish_phase,
    output wire [    COUNT_W-1:0] finish_count,
    output wire [ `BW_TIME_W-1:0] finish_end,
    output wire [`BW_PHASE_W-1:0] phase_value,
    output wire [    COUNT_W-1:0] phase_ext_count,

    // Auction kinds
    output wire [`BW_AUCTION_KIND_W-1:0] b_auction_kind,
    output wire [`BW_AUCTION_KIND_W-1:0] finish_auction_kind,
    output wire [`BW_AUCTION_KIND_W-1:0] phase_kind
);

  localparam integer HALF_W = `BW_TIME_W / 2;
  localparam integer LFSR_W = `BW_LFSR_W;
  localparam [LFSR_W-1:0] LFSR_RESET = `BW_LFSR_RESET;
  localparam [LFSR_W-1:0] LFSR_MASK = `BW_LFSR_MASK;

  reg [       `BW_PHASE_W-1:0] phase_reg        [0:NUM_INSTRUMENTS-1];
  reg [        `BW_TIME_W-1:0] end_reg          [0:NUM_INSTRUMENTS-1];
  reg [           COUNT_W-1:0] count_reg        [0:NUM_INSTRUMENTS-1];
  reg [        `BW_TICK_W-1:0] collar_lo_reg    [0:NUM_INSTRUMENTS-1];
  reg [        `BW_TICK_W-1:0] collar_hi_reg    [0:NUM_INSTRUMENTS-1];
  reg [            LFSR_W-1:0] lfsr_reg         [0:NUM_INSTRUMENTS-1];
  reg [`BW_AUCTION_KIND_W-1:0] kind_reg         [0:NUM_INSTRUMENTS-1];
  reg [   NUM_INSTRUMENTS-1:0] configured_reg;
  reg [   NUM_INSTRUMENTS-1:0] draw_pending_reg;
  reg [   NUM_INSTRUMENTS-1:0] undrawn_reg;

  reg [       `BW_PHASE_W-1:0] phase_value_reg;
  reg [           COUNT_W-1:0] phase_count_reg;
  reg [`BW_AUCTION_KIND_W-1:0] phase_kind_reg;

  // End extension pipeline
  reg                          x_valid_reg;
  reg [       `BW_INSTR_W-1:0] x_instr_reg;
  reg [              HALF_W:0] x_lo_reg;
  reg [            HALF_W-1:0] x_end_hi_reg;
  reg [            HALF_W-1:0] x_dur_hi_reg;

  // Read the instrument state
  assign in_end = end_reg[in_index];
  assign rp_end = end_reg[rp_index];
  assign b_phase = phase_reg[b_index];
  assign b_end = end_reg[b_index];
  assign b_count = count_reg[b_index];
  assign b_lfsr = lfsr_reg[b_index];
  assign b_pending = draw_pending_reg[b_index];
  assign b_configured = configured_reg[b_index];
  assign b_undrawn = undrawn_reg[b_index];
  assign b_collar_lo = collar_lo_reg[b_index];
  assign b_collar_hi = collar_hi_reg[b_index];
  assign finish_phase = phase_reg[finish_index];
  assign finish_count = count_reg[finish_index];
  assign finish_end = end_reg[finish_index];
  assign b_auction_kind = kind_reg[b_index];
  assign finish_auction_kind = kind_reg[finish_index];

  // Update per-instrument state
  genvar g;
  generate
    for (g = 0; g < NUM_INSTRUMENTS; g = g + 1) begin : g_instr
      wire exec_here = b_exec && b_instr == g;
      wire finish_here = finish_valid && finish_instr == g;
      wire extend_here = extend_valid && extend_instr == g;

      always @(posedge clk) begin
        if (!rst_n) begin
          phase_reg[g]        <= `BW_PHASE_CLOSED;
          end_reg[g]          <= {`BW_TIME_W{1'b0}};
          count_reg[g]        <= {COUNT_W{1'b0}};
          collar_lo_reg[g]    <= {`BW_TICK_W{1'b0}};
          collar_hi_reg[g]    <= {`BW_TICK_W{1'b0}};
          lfsr_reg[g]         <= LFSR_RESET;
          kind_reg[g]         <= `BW_AUCTION_OPENING;
          configured_reg[g]   <= 1'b0;
          draw_pending_reg[g] <= 1'b0;
          undrawn_reg[g]      <= 1'b0;
        end else begin
          if (exec_here && d_phase_we) phase_reg[g] <= d_phase;

          if (exec_here && d_end_we) end_reg[g] <= cfg_end;
          else if (draw_end_we && draw_end_instr == g) end_reg[g] <= draw_end_value;
          else if (x_valid_reg && x_instr_reg == g)
            end_reg[g] <= {
              x_end_hi_reg + x_dur_hi_reg + {{(HALF_W - 1) {1'b0}}, x_lo_reg[HALF_W]},
              x_lo_reg[HALF_W-1:0]
            };

          if (exec_here && d_kind_we) kind_reg[g] <= cfg_auction_kind;

          if (exec_here && d_count_clear) count_reg[g] <= {COUNT_W{1'b0}};
          else if (extend_here) count_reg[g] <= extend_count;

          if (exec_here && d_collar_we) begin
            collar_lo_reg[g] <= d_collar_lo;
            collar_hi_reg[g] <= d_collar_hi;
          end else if (extend_here) begin
            collar_lo_reg[g] <= extend_collar_lo;
            collar_hi_reg[g] <= extend_collar_hi;
          end

          if (exec_here && d_configured) configured_reg[g] <= 1'b1;

          // Load the LFSR at a configure and step it once per draw
          if (exec_here && d_configured)
            lfsr_reg[g] <= (cfg_random_seed == {LFSR_W{1'b0}}) ? LFSR_RESET : cfg_random_seed;
          else if (finish_here)
            lfsr_reg[g] <= (lfsr_reg[g] >> 1) ^ (lfsr_reg[g][0] ? LFSR_MASK : {LFSR_W{1'b0}});

          // Draw once for each scheduled end of an instrument with a random window
          if (exec_here && d_end_we) undrawn_reg[g] <= ext_window != 0;
          else if (exec_here && d_draw) undrawn_reg[g] <= 1'b0;

          if (exec_here && d_draw) draw_pending_reg[g] <= 1'b1;
          else if (finish_here) draw_pending_reg[g] <= 1'b0;
        end
      end

      assign replay_request[g] = (exec_here && replay_req) || (finish_here && held[g]);
      assign end_flat[g*`BW_TIME_W+:`BW_TIME_W] = end_reg[g];
      assign instr_open[g] = phase_reg[g] == `BW_PHASE_CALL || phase_reg[g] == `BW_PHASE_EXTENSION;
      assign live[g] = instr_open[g] && !held[g] && !draw_pending_reg[g];
      assign fire_mask[g] = (sel_fire && fire_instr == g) || (b_valid && b_instr == g);
      assign instr_closed[g] = phase_reg[g] == `BW_PHASE_CLOSED;
    end
  endgenerate

  // Add the extension duration while the uncross runs. Nothing compares the end in that phase,
  // and an extension then finds it ready.
  always @(posedge clk) begin
    if (!rst_n) begin
      x_valid_reg  <= 1'b0;
      x_instr_reg  <= {`BW_INSTR_W{1'b0}};
      x_lo_reg     <= {(HALF_W + 1) {1'b0}};
      x_end_hi_reg <= {HALF_W{1'b0}};
      x_dur_hi_reg <= {HALF_W{1'b0}};
    end else begin
      x_valid_reg  <= b_exec && d_fire && !d_draw;
      x_instr_reg  <= b_instr;
      x_lo_reg     <= {1'b0, b_end[HALF_W-1:0]} + {1'b0, ext_duration[HALF_W-1:0]};
      x_end_hi_reg <= b_end[`BW_TIME_W-1:HALF_W];
      x_dur_hi_reg <= ext_duration[`BW_TIME_W-1:HALF_W];
    end
  end

  // Register the phase, extension count and kind of the selected instrument
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_value_reg <= `BW_PHASE_CLOSED;
      phase_count_reg <= {COUNT_W{1'b0}};
      phase_kind_reg  <= `BW_AUCTION_OPENING;
    end else begin
      phase_value_reg <= phase_reg[select_index];
      phase_count_reg <= count_reg[select_index];
      phase_kind_reg  <= kind_reg[select_index];
    end
  end

  assign phase_value = phase_value_reg;
  assign phase_ext_count = phase_count_reg;
  assign phase_kind = phase_kind_reg;

endmodule
