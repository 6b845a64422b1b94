// Bitmap next-set-bit walker

`include "bw_defs.vh"

module bw_bmp_walker (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          init_done,
    input  wire                          req_valid,
    output wire                          req_ready,
    input  wire [       `BW_INSTR_W-1:0] req_instrument,
    input  wire                          req_side,
    input  wire                          req_io,
    input  wire [        `BW_TICK_W-1:0] req_tick,
    input  wire                          req_down,
    output wire                          rsp_valid,
    output wire                          rsp_found,
    output wire [        `BW_TICK_W-1:0] rsp_tick,
    output wire                          rd_request,
    output wire [       `BW_INSTR_W-1:0] rd_instrument,
    output wire [         `BW_ROW_W-1:0] rd_row,
    input  wire                          rd_grant,
    input  wire [`BW_BMP_ROW_DATA_W-1:0] row_data,
    output wire [   `BW_BMP_PLANE_W-1:0] plane,
    input  wire [     `BW_BAND_ROWS-1:0] summary,
    input  wire                          summary_stale,
    input  wire                          change_valid,
    input  wire                          change_set,
    input  wire [       `BW_INSTR_W-1:0] change_instrument,
    input  wire [   `BW_BMP_PLANE_W-1:0] change_plane,
    input  wire [        `BW_TICK_W-1:0] change_tick,
    output wire                          change_blocked,
    output wire                          change_clear
);

  localparam integer WORD_BITS = `BW_WORD_BITS;
  localparam integer PLANE_W = `BW_BMP_PLANE_W;
  localparam integer ROWS = `BW_BAND_ROWS;
  localparam integer ROW_W = `BW_ROW_W;
  localparam integer BIT_W = `BW_TICK_W - `BW_ROW_W;

  localparam [BIT_W-1:0] LAST_BIT = {BIT_W{1'b1}};

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_READ_START = 3'd1;
  localparam [STATE_W-1:0] ST_DATA_START = 3'd2;
  localparam [STATE_W-1:0] ST_EVAL_START = 3'd3;
  localparam [STATE_W-1:0] ST_READ_NEXT = 3'd4;
  localparam [STATE_W-1:0] ST_DATA_NEXT = 3'd5;
  localparam [STATE_W-1:0] ST_EVAL_NEXT = 3'd6;

  // Index of the lowest set bit
  function [BIT_W-1:0] lowest_bit;
    input [WORD_BITS-1:0] bits;
    integer k;
    begin
      lowest_bit = {BIT_W{1'b0}};
      for (k = WORD_BITS - 1; k >= 0; k = k - 1) begin
        if (bits[k]) lowest_bit = k[BIT_W-1:0];
      end
    end
  endfunction

  // Index of the highest set bit
  function [BIT_W-1:0] highest_bit;
    input [WORD_BITS-1:0] bits;
    integer k;
    begin
      highest_bit = {BIT_W{1'b0}};
      for (k = 0; k < WORD_BITS; k = k + 1) begin
        if (bits[k]) highest_bit = k[BIT_W-1:0];
      end
    end
  endfunction

  // Index of the lowest non-empty row
  function [ROW_W-1:0] lowest_row;
    input [ROWS-1:0] bits;
    integer k;
    begin
      lowest_row = {ROW_W{1'b0}};
      for (k = ROWS - 1; k >= 0; k = k - 1) begin
        if (bits[k]) lowest_row = k[ROW_W-1:0];
      end
    end
  endfunction

  // Index of the highest non-empty row
  function [ROW_W-1:0] highest_row;
    input [ROWS-1:0] bits;
    integer k;
    begin
      highest_row = {ROW_W{1'b0}};
      for (k = 0; k < ROWS; k = k + 1) begin
        if (bits[k]) highest_row = k[ROW_W-1:0];
      end
    end
  endfunction

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [`BW_INSTR_W-1:0] instr_reg;
  reg [PLANE_W-1:0] plane_reg;
  reg down_reg;
  reg [ROW_W-1:0] row_reg;
  reg [ROW_W-1:0] row_next;
  reg [BIT_W-1:0] bit_reg;
  reg [`BW_TICK_W-1:0] start_tick_reg;
  reg [WORD_BITS-1:0] word_reg;
  reg [WORD_BITS-1:0] word_next;
  reg held_valid_reg;
  reg rsp_valid_reg;
  reg rsp_valid_next;
  reg rsp_found_reg;
  reg rsp_found_next;
  reg [`BW_TICK_W-1:0] rsp_tick_reg;
  reg [`BW_TICK_W-1:0] rsp_tick_next;
  reg cont_valid_reg;
  reg next_valid_reg;
  reg [ROW_W-1:0] next_row_reg;
  reg [WORD_BITS-1:0] next_word_reg;
  reg [WORD_BITS-1:0] next_word_next;
  reg ahead_data_reg;
  reg ahead_want_reg;
  reg ahead_want_next;
  reg [ROW_W-1:0] ahead_row_reg;
  reg [ROW_W-1:0] ahead_row_next;
  reg skip_reg;
  reg promote;

  wire req_fire = req_valid && req_ready;
  wire [PLANE_W-1:0] req_plane = {req_io, req_side};

  // Answer a search that starts in the row held from the last one without a RAM read
  wire held_hit = held_valid_reg && (req_instrument == instr_reg) && (req_plane == plane_reg) &&
      (req_tick[`BW_TICK_W-1:BIT_W] == row_reg);

  assign req_ready = init_done && (state_reg == ST_IDLE);
  wire busy = (state_reg != ST_IDLE);
  wire main_read = (state_reg == ST_READ_START) || (state_reg == ST_READ_NEXT);

  // Mask the start row towards the search direction, past the start bit for a continued search
  wire [WORD_BITS-1:0] up_mask = ({WORD_BITS{1'b1}} << bit_reg) << skip_reg;
  wire [WORD_BITS-1:0] down_mask = ({WORD_BITS{1'b1}} >> (LAST_BIT - bit_reg)) >> skip_reg;
  wire [WORD_BITS-1:0] start_bits = word_reg & (down_reg ? down_mask : up_mask);

  // Mask the summary to the rows beyond the start row
  wire [ROWS-1:0] rows_above = ({ROWS{1'b1}} << row_reg) << 1;
  wire [ROWS-1:0] rows_below = ~({ROWS{1'b1}} << row_reg);
  wire [ROWS-1:0] later_rows = summary & (down_reg ? rows_below : rows_above);
  wire [ROW_W-1:0] later_pick = down_reg ? highest_row(later_rows) : lowest_row(later_rows);

  wire [BIT_W-1:0] start_pick = down_reg ? highest_bit(start_bits) : lowest_bit(start_bits);
  wire [BIT_W-1:0] next_pick = down_reg ? highest_bit(word_reg) : lowest_bit(word_reg);

  // The next non-empty row, read ahead into its own word and usable in the cycle its data arrives
  // The word counts only while the summary still names its row as the next one, and it is
  // never empty then but for a clear whose fill has yet to reach the summary.
  wire [WORD_BITS-1:0] captured = row_data[plane_reg*WORD_BITS+:WORD_BITS];
  wire [WORD_BITS-1:0] next_base = ahead_data_reg ? captured : next_word_reg;
  wire ahead_ready = (next_valid_reg || ahead_data_reg) && (|later_rows) &&
      (next_row_reg == later_pick) && (|next_base);
  wire [BIT_W-1:0] ahead_pick = down_reg ? highest_bit(next_base) : lowest_bit(next_base);

  // Mask the summary to the rows beyond the row read ahead, which the walker holds once promoted
  wire [ROWS-1:0] beyond_above = ({ROWS{1'b1}} << next_row_reg) << 1;
  wire [ROWS-1:0] beyond_below = ~({ROWS{1'b1}} << next_row_reg);
  wire [ROWS-1:0] beyond_rows = summary & (down_reg ? beyond_below : beyond_above);
  wire [ROW_W-1:0] beyond_pick = down_reg ? highest_row(beyond_rows) : lowest_row(beyond_rows);

  // Read the next non-empty row ahead once per row, from a decision taken a cycle earlier
  // The decision is registered to keep the summary's priority encoder off the RAM address and
  // the engine's ready. A row that the summary no longer names by the time its data arrives
  // is simply not used.
  wire ahead_request = ahead_want_reg && ((state_reg == ST_IDLE) || (state_reg == ST_EVAL_START));
  wire ahead_grant = ahead_request && rd_grant;

  // Continue a search from the tick after the last one found while idle, from the held row past
  // that tick or the row read ahead, with the answer in the next cycle. A row read ahead that
  // the summary no longer names, a search past the band's ends, or a pending fill of the
  // walker's own plane, which has yet to reach the summary, takes the path below.
  wire [`BW_TICK_W-1:0] cont_tick = down_reg ? rsp_tick_reg - 1'b1 : rsp_tick_reg + 1'b1;
  wire [BIT_W-1:0] found_bit = rsp_tick_reg[BIT_W-1:0];
  wire [WORD_BITS-1:0] cont_mask = down_reg ? ~({WORD_BITS{1'b1}} << found_bit) :
      (({WORD_BITS{1'b1}} << found_bit) << 1);
  wire [WORD_BITS-1:0] cont_bits = word_reg & cont_mask;
  wire [BIT_W-1:0] cont_pick = down_reg ? highest_bit(cont_bits) : lowest_bit(cont_bits);
  wire cont_match = cont_valid_reg && held_valid_reg && (req_instrument == instr_reg) &&
      (req_plane == plane_reg) && (req_down == down_reg) && (req_tick == cont_tick);
  wire cont_answer = (|cont_bits) || (~|later_rows) || ahead_ready;
  wire fast = cont_match && cont_answer && !summary_stale;

  always @* begin
    state_next = state_reg;
    row_next = row_reg;
    promote = 1'b0;
    rsp_valid_next = 1'b0;
    rsp_found_next = rsp_found_reg;
    rsp_tick_next = rsp_tick_reg;
    case (state_reg)
      ST_IDLE: begin
        if (req_fire && fast) begin
          rsp_valid_next = 1'b1;
          if (|cont_bits) begin
            rsp_found_next = 1'b1;
            rsp_tick_next  = {row_reg, cont_pick};
          end else if (|later_rows) begin
            promote = 1'b1;
            row_next = next_row_reg;
            rsp_found_next = 1'b1;
            rsp_tick_next = {next_row_reg, ahead_pick};
          end else begin
            rsp_found_next = 1'b0;
            rsp_tick_next  = {`BW_TICK_W{1'b0}};
          end
        end else if (req_fire && cont_match) begin
          // Search on from the held row, where the row read ahead can still answer
          state_next = ST_EVAL_START;
        end else if (req_fire) begin
          state_next = held_hit ? ST_EVAL_START : ST_READ_START;
          row_next   = req_tick[`BW_TICK_W-1:BIT_W];
        end
      end
      ST_READ_START: begin
        if (rd_grant) state_next = ST_DATA_START;
      end
      ST_DATA_START: begin
        state_next = ST_EVAL_START;
      end
      ST_EVAL_START: begin
        if (|start_bits) begin
          state_next = ST_IDLE;
          rsp_valid_next = 1'b1;
          rsp_found_next = 1'b1;
          rsp_tick_next = {row_reg, start_pick};
        end else if (ahead_ready) begin
          state_next = ST_IDLE;
          promote = 1'b1;
          row_next = next_row_reg;
          rsp_valid_next = 1'b1;
          rsp_found_next = 1'b1;
          rsp_tick_next = {next_row_reg, ahead_pick};
        end else if (ahead_grant && (|later_rows) && (ahead_row_reg == later_pick)) begin
          // Wait a cycle for the row being read ahead
          state_next = ST_EVAL_START;
        end else if (|later_rows) begin
          state_next = ST_READ_NEXT;
          row_next   = later_pick;
        end else begin
          state_next = ST_IDLE;
          rsp_valid_next = 1'b1;
          rsp_found_next = 1'b0;
          rsp_tick_next = {`BW_TICK_W{1'b0}};
        end
      end
      ST_READ_NEXT: begin
        if (rd_grant) state_next = ST_DATA_NEXT;
      end
      ST_DATA_NEXT: begin
        state_next = ST_EVAL_NEXT;
      end
      ST_EVAL_NEXT: begin
        state_next = ST_IDLE;
        rsp_valid_next = 1'b1;
        rsp_found_next = |word_reg;
        rsp_tick_next = {row_reg, next_pick};
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  assign rd_request = main_read || ahead_request;
  assign rd_instrument = instr_reg;
  assign rd_row = main_read ? row_reg : ahead_row_reg;
  assign plane = plane_reg;

  // Hold off an engine change that a running search could see, and any change while it reads
  // A change behind the start tick or in another plane cannot alter the result, so it goes ahead.
  wire change_in_range = (change_instrument == instr_reg) && (change_plane == plane_reg) &&
                         (down_reg ? (change_tick <= start_tick_reg) :
                                     (change_tick >= start_tick_reg));
  assign change_blocked = rd_request || (busy && change_in_range);

  // Let an engine change meet a new search that it cannot alter, because the change then lies
  // behind the search's start tick or in another plane, and the search reads after it
  assign change_clear = (change_instrument != req_instrument) || (change_plane != req_plane) ||
      (req_down ? (change_tick > req_tick) : (change_tick < req_tick));

  // Keep the held row equal to the bitmap
  // The word captured from the RAM misses an engine change accepted in the same cycle, and a
  // held word misses every later one, so each change to the row is applied here as well.
  wire capture = (state_reg == ST_DATA_START) || (state_reg == ST_DATA_NEXT);
  wire [WORD_BITS-1:0] word_base = capture ? captured : word_reg;
  wire [WORD_BITS-1:0] change_onehot = {{(WORD_BITS - 1) {1'b0}}, 1'b1} << change_tick[BIT_W-1:0];
  wire change_here = change_valid && (change_instrument == instr_reg) && (change_plane == plane_reg);
  wire snoop = change_here && (capture || held_valid_reg) &&
      (change_tick[`BW_TICK_W-1:BIT_W] == row_reg);

  always @* begin
    word_next = word_base;
    if (snoop) word_next = change_set ? (word_base | change_onehot) : (word_base & ~change_onehot);
  end

  // Keep the row read ahead equal to the bitmap in the same way
  wire snoop_next = change_here && (ahead_data_reg || next_valid_reg) &&
      (change_tick[`BW_TICK_W-1:BIT_W] == next_row_reg);

  always @* begin
    next_word_next = next_base;
    if (snoop_next)
      next_word_next = change_set ? (next_base | change_onehot) : (next_base & ~change_onehot);
  end

  // Drop the held row and the row read ahead whenever another row is about to be read
  wire read_next = (state_next == ST_READ_START) || (state_next == ST_READ_NEXT);

  // Decide the next read ahead: the row beyond the one promoted, or the row beyond the held one
  // while the walker waits for a continued search and that row is neither held nor on its way
  wire cont_valid_next = rsp_valid_next ?
      (rsp_found_next && (down_reg ? (rsp_tick_next != {`BW_TICK_W{1'b0}}) :
                                     (rsp_tick_next != {`BW_TICK_W{1'b1}}))) :
      (cont_valid_reg && !req_fire);
  wire later_on_hand = ((next_valid_reg || ahead_data_reg) && (next_row_reg == later_pick)) ||
      (ahead_grant && (ahead_row_reg == later_pick));
  wire stay_held = held_valid_reg && !read_next &&
      (((state_next == ST_IDLE) && cont_valid_next) || (state_next == ST_EVAL_START));

  always @* begin
    if (promote) begin
      ahead_want_next = |beyond_rows;
      ahead_row_next  = beyond_pick;
    end else begin
      ahead_want_next = stay_held && (|later_rows) && !later_on_hand;
      ahead_row_next  = later_pick;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      rsp_valid_reg  <= 1'b0;
      cont_valid_reg <= 1'b0;
      ahead_want_reg <= 1'b0;
    end else begin
      state_reg      <= state_next;
      rsp_valid_reg  <= rsp_valid_next;
      // A found tick short of the band's end can be continued from
      cont_valid_reg <= cont_valid_next;
      ahead_want_reg <= ahead_want_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
      next_valid_reg <= 1'b0;
      ahead_data_reg <= 1'b0;
    end else begin
      if (read_next) held_valid_reg <= 1'b0;
      else if (capture) held_valid_reg <= 1'b1;
      ahead_data_reg <= ahead_grant && !read_next;
      if (read_next || promote || ahead_grant) next_valid_reg <= 1'b0;
      else if (ahead_data_reg) next_valid_reg <= 1'b1;
    end
  end

  // Latch the request, the row words and the row read ahead
  always @(posedge clk) begin
    row_reg       <= row_next;
    rsp_found_reg <= rsp_found_next;
    rsp_tick_reg  <= rsp_tick_next;
    if (ahead_want_next) ahead_row_reg <= ahead_row_next;
    if (req_fire) begin
      instr_reg <= req_instrument;
      plane_reg <= req_plane;
      down_reg <= req_down;
      bit_reg <= cont_match ? found_bit : req_tick[BIT_W-1:0];
      skip_reg <= cont_match;
      start_tick_reg <= req_tick;
    end
    if (promote) word_reg <= next_word_next;
    else if (capture || snoop) word_reg <= word_next;
    if (ahead_grant) next_row_reg <= ahead_row_reg;
    if (ahead_data_reg || snoop_next) next_word_reg <= next_word_next;
  end

  assign rsp_valid = rsp_valid_reg;
  assign rsp_found = rsp_found_reg;
  assign rsp_tick  = rsp_tick_reg;

endmodule
