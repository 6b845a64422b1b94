// Bitmap proof walker requester

`include "bw_defs.vh"

module bw_formal_bmp_walk #(
    parameter integer INSTRUMENTS = 2,
    parameter integer INDEX_W = 1,
    parameter integer WALK_BOUND = 12,
    parameter integer SHADOW_W = INSTRUMENTS * `BW_BMP_PLANES * `BW_BAND_ROWS * `BW_WORD_BITS
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       live,
    input  wire                       request,
    input  wire                       continued,
    input  wire [        INDEX_W-1:0] instrument,
    input  wire                       side,
    input  wire                       io,
    input  wire [     `BW_TICK_W-1:0] tick,
    input  wire                       down,
    output wire                       req_valid,
    input  wire                       req_ready,
    output wire [    `BW_INSTR_W-1:0] req_instrument,
    output wire                       req_side,
    output wire                       req_io,
    output wire [     `BW_TICK_W-1:0] req_tick,
    output wire                       req_down,
    input  wire                       rsp_valid,
    input  wire                       rsp_found,
    input  wire [     `BW_TICK_W-1:0] rsp_tick,
    input  wire [       SHADOW_W-1:0] shadow,
    input  wire                       eng_fire,
    input  wire [        INDEX_W-1:0] eng_instrument,
    input  wire [`BW_BMP_PLANE_W-1:0] eng_plane,
    input  wire [     `BW_TICK_W-1:0] eng_tick,
    input  wire                       scan_valid,
    output wire                       fire,
    output wire                       fire_continued,
    output wire                       answer,
    output wire                       answer_fast,
    output wire                       answer_crossed,
    output wire [                1:0] crossings
);

  localparam integer TICK_W = `BW_TICK_W;
  localparam integer ROW_W = `BW_ROW_W;
  localparam integer BIT_W = TICK_W - ROW_W;
  localparam integer PLANE_W = `BW_BMP_PLANE_W;
  localparam integer TICKS = `BW_BAND_ROWS * `BW_WORD_BITS;
  localparam integer AGE_W = 5;
  localparam [TICK_W-1:0] LAST_TICK = {TICK_W{1'b1}};

  // Nearest set bit from a tick, inclusive, towards the search direction
  function [TICK_W:0] nearest;
    input [TICKS-1:0] bits;
    input [TICK_W-1:0] from;
    input toward_low;
    integer k;
    begin
      nearest = {(TICK_W + 1) {1'b0}};
      if (toward_low) begin
        for (k = 0; k < TICKS; k = k + 1) begin
          if (bits[k] && (k <= from)) nearest = {1'b1, k[TICK_W-1:0]};
        end
      end else begin
        for (k = TICKS - 1; k >= 0; k = k - 1) begin
          if (bits[k] && (k >= from)) nearest = {1'b1, k[TICK_W-1:0]};
        end
      end
    end
  endfunction

  // Requester state: held request, open search, last answer
  reg pend_reg;
  reg [INDEX_W-1:0] pend_instrument_reg;
  reg [PLANE_W-1:0] pend_plane_reg;
  reg [TICK_W-1:0] pend_tick_reg;
  reg pend_down_reg;
  reg open_reg;
  reg last_found_reg;
  reg [INDEX_W-1:0] last_instrument_reg;
  reg [PLANE_W-1:0] last_plane_reg;
  reg [TICK_W-1:0] last_tick_reg;
  reg last_down_reg;

  // Continue from the tick last found, which may arrive in this cycle, when asked and when the
  // band goes on
  wire found_now = rsp_valid ? rsp_found : last_found_reg;
  wire [TICK_W-1:0] found_tick = rsp_valid ? rsp_tick : last_tick_reg;
  wire can_continue = found_now &&
      (last_down_reg ? (found_tick != {TICK_W{1'b0}}) : (found_tick != LAST_TICK));
  wire take_continue = continued && can_continue;
  wire [TICK_W-1:0] continue_tick = last_down_reg ? found_tick - 1'b1 : found_tick + 1'b1;
  wire [INDEX_W-1:0] new_instrument = take_continue ? last_instrument_reg : instrument;
  wire [PLANE_W-1:0] new_plane = take_continue ? last_plane_reg : {io, side};
  wire [TICK_W-1:0] new_tick = take_continue ? continue_tick : tick;
  wire new_down = take_continue ? last_down_reg : down;

  // Present a held request until it is taken, and a new one only with no search open
  wire outstanding = open_reg && !rsp_valid;
  wire new_request = request && !outstanding;
  wire [INDEX_W-1:0] cur_instrument = pend_reg ? pend_instrument_reg : new_instrument;
  wire [PLANE_W-1:0] cur_plane = pend_reg ? pend_plane_reg : new_plane;
  wire [TICK_W-1:0] cur_tick = pend_reg ? pend_tick_reg : new_tick;
  wire cur_down = pend_reg ? pend_down_reg : new_down;

  assign req_valid = rst_n && (pend_reg || new_request);
  assign req_instrument = {{(`BW_INSTR_W - INDEX_W) {1'b0}}, cur_instrument};
  assign req_side = cur_plane[0];
  assign req_io = cur_plane[1];
  assign req_tick = cur_tick;
  assign req_down = cur_down;
  assign fire = req_valid && req_ready;

  // Mark a request that continues the last answer
  wire is_continued = can_continue && (cur_instrument == last_instrument_reg) &&
      (cur_plane == last_plane_reg) && (cur_down == last_down_reg) && (cur_tick == continue_tick);
  assign fire_continued = fire && is_continued;

  // Expected answer from the shadow as it stands when the search is taken
  wire [TICKS-1:0] plane_bits = shadow[{cur_instrument, cur_plane}*TICKS+:TICKS];
  wire [TICK_W:0] expected = nearest(plane_bits, cur_tick, cur_down);

  // Search state: range, expected answer, age, and whether the scan stayed idle
  reg [INDEX_W-1:0] open_instrument_reg;
  reg [PLANE_W-1:0] open_plane_reg;
  reg [TICK_W-1:0] open_tick_reg;
  reg open_down_reg;
  reg open_continued_reg;
  reg [ROW_W-1:0] open_from_row_reg;
  reg [TICK_W:0] expected_reg;
  reg [AGE_W-1:0] age_reg;
  reg quiet_reg;
  reg [1:0] crossings_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg       <= 1'b0;
      open_reg       <= 1'b0;
      last_found_reg <= 1'b0;
      crossings_reg  <= 2'd0;
    end else begin
      pend_reg <= req_valid && !req_ready;
      if (fire) open_reg <= 1'b1;
      else if (rsp_valid) open_reg <= 1'b0;
      if (rsp_valid) last_found_reg <= rsp_found;
      if (fire && !is_continued) crossings_reg <= 2'd0;
      else if (answer_crossed && (crossings_reg != 2'd3)) crossings_reg <= crossings_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      pend_instrument_reg <= cur_instrument;
      pend_plane_reg      <= cur_plane;
      pend_tick_reg       <= cur_tick;
      pend_down_reg       <= cur_down;
    end
    if (fire) begin
      open_instrument_reg <= cur_instrument;
      open_plane_reg      <= cur_plane;
      open_tick_reg       <= cur_tick;
      open_down_reg       <= cur_down;
      open_continued_reg  <= is_continued;
      open_from_row_reg   <= found_tick[TICK_W-1:BIT_W];
      expected_reg        <= expected;
      last_instrument_reg <= cur_instrument;
      last_plane_reg      <= cur_plane;
      last_down_reg       <= cur_down;
    end
    if (rsp_valid) last_tick_reg <= rsp_tick;
    if (fire) age_reg <= {{(AGE_W - 1) {1'b0}}, 1'b1};
    else if (age_reg != {AGE_W{1'b1}}) age_reg <= age_reg + 1'b1;
    if (fire) quiet_reg <= !scan_valid;
    else if (scan_valid) quiet_reg <= 1'b0;
  end

  // A change inside the range of a running search: same instrument and plane, at or beyond its
  // start tick
  wire [INDEX_W-1:0] range_instrument = fire ? cur_instrument : open_instrument_reg;
  wire [PLANE_W-1:0] range_plane = fire ? cur_plane : open_plane_reg;
  wire [TICK_W-1:0] range_tick = fire ? cur_tick : open_tick_reg;
  wire range_down = fire ? cur_down : open_down_reg;
  wire running = fire || outstanding;
  wire change_inside = eng_fire && (eng_instrument == range_instrument) && (eng_plane == range_plane) &&
      (range_down ? (eng_tick <= range_tick) : (eng_tick >= range_tick));

  // Properties
  wire answer_expected = rsp_found == expected_reg[TICK_W];
  wire answer_tick = !rsp_found || (rsp_tick == expected_reg[TICK_W-1:0]);
  wire answer_good = open_reg && answer_expected && answer_tick;
  wire range_good = !(running && change_inside);
  wire late = outstanding && quiet_reg && (age_reg >= WALK_BOUND[AGE_W-1:0]);

  always @(*) begin
    if (live) begin
      if (rsp_valid) assert (answer_good);
      assert (range_good);
      assert (!late);
    end
  end

`ifndef BW_PROOF
  assert property (@(posedge clk) disable iff (!live) rsp_valid |-> answer_good);
  assert property (@(posedge clk) disable iff (!live) running |-> !change_inside);
  assert property (@(posedge clk) disable iff (!live) outstanding && quiet_reg |-> age_reg < WALK_BOUND[AGE_W-1:0]);
`endif

  // Events for covers and the testbench
  assign answer = rsp_valid && open_reg;
  assign answer_fast = answer && (age_reg == {{(AGE_W - 1) {1'b0}}, 1'b1});
  assign answer_crossed = answer && open_continued_reg && rsp_found &&
      (rsp_tick[TICK_W-1:BIT_W] != open_from_row_reg);
  assign crossings = crossings_reg;

endmodule
