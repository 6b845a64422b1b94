// Indicative candidate stream

`include "bw_defs.vh"

module bw_unx_ind (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    start,
    input  wire                                    stop,
    input  wire [                 `BW_INSTR_W-1:0] start_instrument,
    output wire [                 `BW_INSTR_W-1:0] instrument,
    output wire                                    busy,
    input  wire [               `BW_BAND_ROWS-1:0] sum_buy,
    input  wire [               `BW_BAND_ROWS-1:0] sum_sell,
    input  wire [               `BW_BAND_ROWS-1:0] sum_buy_io,
    input  wire [               `BW_BAND_ROWS-1:0] sum_sell_io,
    output wire                                    bmp_req_valid,
    input  wire                                    bmp_req_ready,
    output wire [                   `BW_ROW_W-1:0] bmp_req_row,
    input  wire [               `BW_WORD_BITS-1:0] bmp_rsp_buy_word,
    input  wire [               `BW_WORD_BITS-1:0] bmp_rsp_sell_word,
    input  wire [               `BW_WORD_BITS-1:0] bmp_rsp_buy_io_word,
    input  wire [               `BW_WORD_BITS-1:0] bmp_rsp_sell_io_word,
    output wire                                    lvl_req_valid,
    input  wire                                    lvl_req_ready,
    output wire [                  `BW_TICK_W-1:0] lvl_req_tick,
    input  wire                                    lvl_rsp_buy_found,
    input  wire [                   `BW_SUM_W-1:0] lvl_rsp_buy_qty,
    input  wire [                `BW_HANDLE_W-1:0] lvl_rsp_buy_head,
    input  wire                                    lvl_rsp_sell_found,
    input  wire [                   `BW_SUM_W-1:0] lvl_rsp_sell_qty,
    input  wire [                `BW_HANDLE_W-1:0] lvl_rsp_sell_head,
    input  wire                                    lvl_rsp_buy_io_found,
    input  wire [                   `BW_SUM_W-1:0] lvl_rsp_buy_io_qty,
    input  wire                                    lvl_rsp_sell_io_found,
    input  wire [                   `BW_SUM_W-1:0] lvl_rsp_sell_io_qty,
    output wire                                    frontier_valid,
    output wire [                  `BW_TICK_W-1:0] frontier_tick,
    output wire                                    view_read,
    output wire [                  `BW_TICK_W-1:0] view_tick,
    input  wire [              `BW_BMP_PLANES-1:0] view_hit,
    input  wire [              `BW_BMP_PLANES-1:0] view_found,
    input  wire [    `BW_BMP_PLANES*`BW_SUM_W-1:0] view_qty,
    output wire [                   `BW_ROW_W-1:0] view_row,
    input  wire [`BW_BMP_PLANES*`BW_WORD_BITS-1:0] view_row_hit,
    input  wire [`BW_BMP_PLANES*`BW_WORD_BITS-1:0] view_row_found,
    output wire                                    row_frontier_valid,
    output wire [                   `BW_ROW_W-1:0] row_frontier,
    output wire                                    token_valid,
    output wire                                    token_cand,
    output wire                                    token_last,
    output wire [                  `BW_TICK_W-1:0] token_tick,
    output wire                                    token_buy_found,
    output wire [                   `BW_SUM_W-1:0] token_buy_qty,
    output wire [                `BW_HANDLE_W-1:0] token_buy_head,
    output wire                                    token_sell_found,
    output wire [                   `BW_SUM_W-1:0] token_sell_qty,
    output wire [                `BW_HANDLE_W-1:0] token_sell_head,
    output wire                                    token_buy_io_found,
    output wire [                   `BW_SUM_W-1:0] token_buy_io_qty,
    output wire                                    token_sell_io_found,
    output wire [                   `BW_SUM_W-1:0] token_sell_io_qty
);

  localparam integer ROWS = `BW_BAND_ROWS;
  localparam integer WORD = `BW_WORD_BITS;
  localparam integer INDEX_W = $clog2(WORD);
  localparam integer BMP_LATENCY = 2;
  localparam integer LVL_LATENCY = 3;
  localparam integer FLIGHT_W = 2;
  localparam [`BW_TICK_W-1:0] REF_INDEX = `BW_REF_INDEX;
  localparam [`BW_ROW_W-1:0] REF_ROW = REF_INDEX[`BW_TICK_W-1:INDEX_W];
  localparam [INDEX_W-1:0] REF_BIT = REF_INDEX[INDEX_W-1:0];
  localparam integer SUM_W = `BW_SUM_W;
  localparam integer PLANES = `BW_BMP_PLANES;

  function [WORD-1:0] lowest_word_bit;
    input [WORD-1:0] word;
    integer shift;
    reg [WORD-1:0] prefix;
    begin
      prefix = word;
      for (shift = 1; shift < WORD; shift = shift * 2) prefix = prefix | (prefix << shift);
      lowest_word_bit = word & ~(prefix << 1);
    end
  endfunction

  function [INDEX_W-1:0] word_index;
    input [WORD-1:0] onehot;
    integer bit_index;
    begin
      word_index = {INDEX_W{1'b0}};
      for (bit_index = 0; bit_index < WORD; bit_index = bit_index + 1)
      if (onehot[bit_index]) word_index = word_index | bit_index[INDEX_W-1:0];
    end
  endfunction

  reg [`BW_INSTR_W-1:0] instrument_reg;
  reg active_reg;
  reg sum_wait_reg;
  reg [ROWS-1:0] rows_left_reg;
  reg row_wait_reg;
  reg [`BW_ROW_W-1:0] row_reg;
  reg [BMP_LATENCY-1:0] row_tag_reg;
  reg [WORD-1:0] word_reg;
  reg [`BW_ROW_W-1:0] word_row_reg;
  reg [FLIGHT_W-1:0] flight_reg;
  reg [LVL_LATENCY-1:0] level_tag_reg;
  reg [`BW_TICK_W-1:0] level_tick_reg[0:LVL_LATENCY-1];
  reg row_frontier_valid_reg;
  reg frontier_valid_reg;
  reg [`BW_TICK_W-1:0] frontier_tick_reg;
  reg token_valid_reg;
  reg token_cand_reg;
  reg token_last_reg;
  reg [`BW_TICK_W-1:0] token_tick_reg;
  reg token_buy_found_reg;
  reg [`BW_SUM_W-1:0] token_buy_qty_reg;
  reg [`BW_HANDLE_W-1:0] token_buy_head_reg;
  reg token_sell_found_reg;
  reg [`BW_SUM_W-1:0] token_sell_qty_reg;
  reg [`BW_HANDLE_W-1:0] token_sell_head_reg;
  reg token_buy_io_found_reg;
  reg [SUM_W-1:0] token_buy_io_qty_reg;
  reg token_sell_io_found_reg;
  reg [SUM_W-1:0] token_sell_io_qty_reg;

  // Read the next non-empty row once the current word is used up
  wire [ROWS-1:0] band_rows;
  wire [`BW_ROW_W-1:0] next_row;
  wire [ROWS-1:0] rows_rest;

  bw_unx_rows u_rows (
      .sum_buy    (sum_buy),
      .sum_sell   (sum_sell),
      .sum_buy_io (sum_buy_io),
      .sum_sell_io(sum_sell_io),
      .band_rows  (band_rows),
      .rows_left  (rows_left_reg),
      .next_row   (next_row),
      .rows_rest  (rows_rest)
  );

  wire row_issue = active_reg && !sum_wait_reg && !row_wait_reg && (word_reg == {WORD{1'b0}}) &&
      (rows_left_reg != {ROWS{1'b0}});
  wire row_fire = row_issue && bmp_req_ready;
  wire row_back = row_tag_reg[BMP_LATENCY-1];

  // Correct every plane of the row to the start view and add the reference
  wire [WORD-1:0] ref_word = {{(WORD - 1) {1'b0}}, 1'b1} << REF_BIT;
  wire [PLANES*WORD-1:0] rsp_planes = {
    bmp_rsp_sell_io_word, bmp_rsp_buy_io_word, bmp_rsp_sell_word, bmp_rsp_buy_word
  };
  wire [PLANES*WORD-1:0] view_planes = (rsp_planes & ~view_row_hit) | view_row_found;
  wire [        WORD-1:0] row_word =
      view_planes[`BW_BMP_PLANE_BUY*WORD+:WORD] | view_planes[`BW_BMP_PLANE_SELL*WORD+:WORD] |
      view_planes[`BW_BMP_PLANE_BUY_IO*WORD+:WORD] | view_planes[`BW_BMP_PLANE_SELL_IO*WORD+:WORD] |
      ((row_reg == REF_ROW) ? ref_word : {WORD{1'b0}});

  // Probe one band index per granted cycle
  wire [WORD-1:0] word_lowest = lowest_word_bit(word_reg);
  wire [`BW_TICK_W-1:0] probe_tick = {word_row_reg, word_index(word_lowest)};
  wire level_issue = active_reg && (word_reg != {WORD{1'b0}});
  wire level_fire = level_issue && lvl_req_ready;
  wire level_back = level_tag_reg[LVL_LATENCY-1];
  wire [`BW_TICK_W-1:0] back_tick = level_tick_reg[LVL_LATENCY-1];

  wire scan_done = active_reg && !sum_wait_reg && (rows_left_reg == {ROWS{1'b0}}) && !row_wait_reg &&
      (word_reg == {WORD{1'b0}}) && (flight_reg == {FLIGHT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      instrument_reg         <= {`BW_INSTR_W{1'b0}};
      active_reg             <= 1'b0;
      sum_wait_reg           <= 1'b0;
      rows_left_reg          <= {ROWS{1'b0}};
      row_wait_reg           <= 1'b0;
      row_reg                <= {`BW_ROW_W{1'b0}};
      row_tag_reg            <= {BMP_LATENCY{1'b0}};
      word_reg               <= {WORD{1'b0}};
      word_row_reg           <= {`BW_ROW_W{1'b0}};
      flight_reg             <= {FLIGHT_W{1'b0}};
      level_tag_reg          <= {LVL_LATENCY{1'b0}};
      frontier_valid_reg     <= 1'b0;
      frontier_tick_reg      <= {`BW_TICK_W{1'b0}};
      row_frontier_valid_reg <= 1'b0;
    end else begin
      if (start || stop) begin
        row_tag_reg   <= {BMP_LATENCY{1'b0}};
        level_tag_reg <= {LVL_LATENCY{1'b0}};
      end else begin
        row_tag_reg   <= {row_tag_reg[BMP_LATENCY-2:0], row_fire};
        level_tag_reg <= {level_tag_reg[LVL_LATENCY-2:0], level_fire};
      end

      if (start) begin
        instrument_reg         <= start_instrument;
        active_reg             <= 1'b1;
        sum_wait_reg           <= 1'b1;
        rows_left_reg          <= {ROWS{1'b0}};
        row_wait_reg           <= 1'b0;
        word_reg               <= {WORD{1'b0}};
        flight_reg             <= {FLIGHT_W{1'b0}};
        frontier_valid_reg     <= 1'b0;
        row_frontier_valid_reg <= 1'b0;
      end else if (stop) begin
        active_reg   <= 1'b0;
        sum_wait_reg <= 1'b0;
        word_reg     <= {WORD{1'b0}};
        row_wait_reg <= 1'b0;
        flight_reg   <= {FLIGHT_W{1'b0}};
      end else begin
        if (sum_wait_reg) begin
          sum_wait_reg  <= 1'b0;
          rows_left_reg <= band_rows;
        end

        if (row_fire) begin
          row_frontier_valid_reg <= 1'b1;
          rows_left_reg          <= rows_rest;
          row_wait_reg           <= 1'b1;
          row_reg                <= next_row;
        end

        if (row_back && row_wait_reg) begin
          row_wait_reg <= 1'b0;
          word_reg     <= row_word;
          word_row_reg <= row_reg;
        end else if (level_fire) begin
          word_reg <= word_reg & ~word_lowest;
        end

        if (level_fire) begin
          frontier_valid_reg <= 1'b1;
          frontier_tick_reg  <= probe_tick;
        end

        if (level_fire && !level_back) flight_reg <= flight_reg + 1'b1;
        else if (!level_fire && level_back) flight_reg <= flight_reg - 1'b1;

        if (scan_done) active_reg <= 1'b0;
      end
    end
  end

  integer stage;
  always @(posedge clk) begin
    level_tick_reg[0] <= probe_tick;
    for (stage = 1; stage < LVL_LATENCY; stage = stage + 1)
    level_tick_reg[stage] <= level_tick_reg[stage-1];
  end

  // Take each level from the start view where it holds the level
  wire [PLANES-1:0] rsp_found = {
    lvl_rsp_sell_io_found, lvl_rsp_buy_io_found, lvl_rsp_sell_found, lvl_rsp_buy_found
  };
  wire [PLANES*SUM_W-1:0] rsp_qty = {
    lvl_rsp_sell_io_qty, lvl_rsp_buy_io_qty, lvl_rsp_sell_qty, lvl_rsp_buy_qty
  };
  wire [PLANES-1:0] back_found = (rsp_found & ~view_hit) | (view_found & view_hit);
  reg [PLANES*SUM_W-1:0] back_qty;
  integer plane;
  always @(*) begin
    for (plane = 0; plane < PLANES; plane = plane + 1)
    back_qty[plane*SUM_W+:SUM_W] = view_hit[plane] ? view_qty[plane*SUM_W+:SUM_W] : rsp_qty[plane*SUM_W+:SUM_W];
  end
  wire back_buy_found = back_found[`BW_BMP_PLANE_BUY];
  wire back_sell_found = back_found[`BW_BMP_PLANE_SELL];

  // A probe that finds no level on either side is not a candidate, except the reference
  always @(posedge clk) begin
    if (!rst_n) begin
      token_valid_reg <= 1'b0;
      token_cand_reg  <= 1'b0;
      token_last_reg  <= 1'b0;
    end else begin
      token_valid_reg <= !stop && !start && ((active_reg && level_back) || scan_done);
      token_cand_reg  <= level_back && (back_buy_found || back_sell_found || (back_tick == REF_INDEX));
      token_last_reg <= scan_done;
    end
  end

  // IO levels count on every band index read, never as candidates
  always @(posedge clk) begin
    token_tick_reg          <= back_tick;
    token_buy_found_reg     <= back_buy_found;
    token_buy_qty_reg       <= back_qty[`BW_BMP_PLANE_BUY*SUM_W+:SUM_W];
    token_buy_head_reg      <= lvl_rsp_buy_head;
    token_sell_found_reg    <= back_sell_found;
    token_sell_qty_reg      <= back_qty[`BW_BMP_PLANE_SELL*SUM_W+:SUM_W];
    token_sell_head_reg     <= lvl_rsp_sell_head;
    token_buy_io_found_reg  <= level_back && back_found[`BW_BMP_PLANE_BUY_IO];
    token_buy_io_qty_reg    <= back_qty[`BW_BMP_PLANE_BUY_IO*SUM_W+:SUM_W];
    token_sell_io_found_reg <= level_back && back_found[`BW_BMP_PLANE_SELL_IO];
    token_sell_io_qty_reg   <= back_qty[`BW_BMP_PLANE_SELL_IO*SUM_W+:SUM_W];
  end

  assign instrument          = start ? start_instrument : instrument_reg;
  assign busy                = active_reg;
  assign row_frontier_valid  = row_frontier_valid_reg;
  assign row_frontier        = row_reg;
  assign bmp_req_valid       = row_issue;
  assign bmp_req_row         = next_row;
  assign lvl_req_valid       = level_issue;
  assign lvl_req_tick        = probe_tick;
  assign frontier_valid      = frontier_valid_reg;
  assign frontier_tick       = frontier_tick_reg;
  assign view_read           = level_tag_reg[LVL_LATENCY-2];
  assign view_tick           = level_tick_reg[LVL_LATENCY-2];
  assign view_row            = row_reg;
  assign token_valid         = token_valid_reg;
  assign token_cand          = token_cand_reg;
  assign token_last          = token_last_reg;
  assign token_tick          = token_tick_reg;
  assign token_buy_found     = token_buy_found_reg;
  assign token_buy_qty       = token_buy_qty_reg;
  assign token_buy_head      = token_buy_head_reg;
  assign token_sell_found    = token_sell_found_reg;
  assign token_sell_qty      = token_sell_qty_reg;
  assign token_sell_head     = token_sell_head_reg;
  assign token_buy_io_found  = token_buy_io_found_reg;
  assign token_buy_io_qty    = token_buy_io_qty_reg;
  assign token_sell_io_found = token_sell_io_found_reg;
  assign token_sell_io_qty   = token_sell_io_qty_reg;

endmodule
