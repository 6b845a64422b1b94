// Occupancy bitmap

`include "bw_defs.vh"

module bw_bmp #(
    parameter integer NUM_INSTRUMENTS = 128,
    // Words with one set bit kept for each walker, a power of two
    parameter integer LONE_BANK = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    output wire                     init_done,
    input  wire                     eng_req_valid,
    output wire                     eng_req_ready,
    input  wire                     eng_req_set,
    input  wire [  `BW_INSTR_W-1:0] eng_req_instrument,
    input  wire                     eng_req_side,
    input  wire                     eng_req_io,
    input  wire [   `BW_TICK_W-1:0] eng_req_tick,
    input  wire [  `BW_INSTR_W-1:0] scan_sum_instrument,
    output wire [`BW_BAND_ROWS-1:0] scan_sum_buy,
    output wire [`BW_BAND_ROWS-1:0] scan_sum_sell,
    output wire [`BW_BAND_ROWS-1:0] scan_sum_buy_io,
    output wire [`BW_BAND_ROWS-1:0] scan_sum_sell_io,
    input  wire                     scan_req_valid,
    input  wire                     scan_req_low,
    output wire                     scan_req_ready,
    input  wire [  `BW_INSTR_W-1:0] scan_req_instrument,
    input  wire [    `BW_ROW_W-1:0] scan_req_row,
    output wire                     scan_rsp_valid,
    output wire [`BW_WORD_BITS-1:0] scan_rsp_buy_word,
    output wire [`BW_WORD_BITS-1:0] scan_rsp_sell_word,
    output wire [`BW_WORD_BITS-1:0] scan_rsp_buy_io_word,
    output wire [`BW_WORD_BITS-1:0] scan_rsp_sell_io_word,
    input  wire                     walk_buy_req_valid,
    output wire                     walk_buy_req_ready,
    input  wire [  `BW_INSTR_W-1:0] walk_buy_req_instrument,
    input  wire                     walk_buy_req_side,
    input  wire                     walk_buy_req_io,
    input  wire [   `BW_TICK_W-1:0] walk_buy_req_tick,
    input  wire                     walk_buy_req_down,
    output wire                     walk_buy_rsp_valid,
    output wire                     walk_buy_rsp_found,
    output wire [   `BW_TICK_W-1:0] walk_buy_rsp_tick,
    input  wire                     walk_sell_req_valid,
    output wire                     walk_sell_req_ready,
    input  wire [  `BW_INSTR_W-1:0] walk_sell_req_instrument,
    input  wire                     walk_sell_req_side,
    input  wire                     walk_sell_req_io,
    input  wire [   `BW_TICK_W-1:0] walk_sell_req_tick,
    input  wire                     walk_sell_req_down,
    output wire                     walk_sell_rsp_valid,
    output wire                     walk_sell_rsp_found,
    output wire [   `BW_TICK_W-1:0] walk_sell_rsp_tick
);

  localparam integer WORD_BITS = `BW_WORD_BITS;
  localparam integer PLANES = `BW_BMP_PLANES;
  localparam integer PLANE_W = `BW_BMP_PLANE_W;
  localparam integer ROW_DATA_W = `BW_BMP_ROW_DATA_W;
  localparam integer ROWS = `BW_BAND_ROWS;
  localparam integer ROW_W = `BW_ROW_W;
  localparam integer SUM_W = PLANES * ROWS;
  localparam integer BIT_W = `BW_TICK_W - `BW_ROW_W;
  localparam integer INDEX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam integer ADDR_W = INDEX_W + ROW_W;
  localparam integer DEPTH = NUM_INSTRUMENTS * ROWS;
  localparam integer LONE_PTR_W = $clog2(LONE_BANK);
  localparam integer LONE_DEPTH = 2 * LONE_BANK;
  localparam integer LONE_KEY_W = ADDR_W + PLANE_W;

  integer i;

  // Apply one set or clear to one plane of a row
  function [ROW_DATA_W-1:0] apply_change;
    input [ROW_DATA_W-1:0] row;
    input [PLANE_W-1:0] plane;
    input [BIT_W-1:0] bit_index;
    input set;
    reg [ROW_DATA_W-1:0] onehot;
    begin
      onehot = {{(ROW_DATA_W - 1) {1'b0}}, 1'b1} << {plane, bit_index};
      apply_change = set ? (row | onehot) : (row & ~onehot);
    end
  endfunction

  // Select the word of one plane
  function [WORD_BITS-1:0] plane_word;
    input [ROW_DATA_W-1:0] row;
    input [PLANE_W-1:0] plane;
    begin
      plane_word = row[plane*WORD_BITS+:WORD_BITS];
    end
  endfunction

  // Select the summary of one plane
  function [ROWS-1:0] plane_summary;
    input [SUM_W-1:0] sums;
    input [PLANE_W-1:0] plane;
    begin
      plane_summary = sums[plane*ROWS+:ROWS];
    end
  endfunction

  // Gather the summary bit of one row from every plane
  function [PLANES-1:0] row_occupancy;
    input [SUM_W-1:0] sums;
    input [ROW_W-1:0] row;
    integer p;
    begin
      for (p = 0; p < PLANES; p = p + 1) row_occupancy[p] = sums[{p[PLANE_W-1:0], row}];
    end
  endfunction

  // Flag the planes of a row that hold a set bit
  function [PLANES-1:0] row_words_occupied;
    input [ROW_DATA_W-1:0] row;
    integer p;
    begin
      for (p = 0; p < PLANES; p = p + 1) row_words_occupied[p] = |row[p*WORD_BITS+:WORD_BITS];
    end
  endfunction

  // Summary bits act as row valid bits, so reset alone initializes the unit
  reg init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // Summaries in flops, one array per plane to keep each array within the synthesis
  // limit for flop arrays
  reg [ROWS-1:0] sum_buy_reg[0:NUM_INSTRUMENTS-1];
  reg [ROWS-1:0] sum_sell_reg[0:NUM_INSTRUMENTS-1];
  reg [ROWS-1:0] sum_buy_io_reg[0:NUM_INSTRUMENTS-1];
  reg [ROWS-1:0] sum_sell_io_reg[0:NUM_INSTRUMENTS-1];

  // Row cache, write-back buffer and pending fill
  reg cache_valid_reg;
  reg [ADDR_W-1:0] cache_addr_reg;
  reg [ROW_DATA_W-1:0] cache_data_reg;
  reg [PLANES-1:0] cache_dirty_reg;
  reg wb_valid_reg;
  reg [ADDR_W-1:0] wb_addr_reg;
  reg [ROW_DATA_W-1:0] wb_data_reg;
  reg fill_pending_reg;
  reg fill_set_reg;
  reg [PLANE_W-1:0] fill_plane_reg;
  reg [BIT_W-1:0] fill_bit_reg;

  // Plane words known to hold exactly one set bit, from the rows the walkers read
  // Each walker fills a bank of its own, so that a walker running far ahead of its side's
  // clears does not push the other side's words out.
  reg [LONE_DEPTH-1:0] lone_valid_reg;
  reg [LONE_KEY_W-1:0] lone_key_reg[0:LONE_DEPTH-1];
  reg [BIT_W-1:0] lone_bit_reg[0:LONE_DEPTH-1];
  reg [LONE_PTR_W-1:0] lone_buy_ptr_reg;
  reg [LONE_PTR_W-1:0] lone_sell_ptr_reg;

  // Walkers
  wire walk_buy_rd_request;
  wire [`BW_INSTR_W-1:0] walk_buy_rd_instrument;
  wire [ROW_W-1:0] walk_buy_rd_row;
  wire [PLANE_W-1:0] walk_buy_plane;
  wire walk_buy_blocks;
  wire walk_buy_change_clear;
  wire walk_sell_rd_request;
  wire [`BW_INSTR_W-1:0] walk_sell_rd_instrument;
  wire [ROW_W-1:0] walk_sell_rd_row;
  wire [PLANE_W-1:0] walk_sell_plane;
  wire walk_sell_blocks;
  wire walk_sell_change_clear;
  wire [ROW_DATA_W-1:0] row_forward;

  // Decode the engine request
  wire [INDEX_W-1:0] eng_index = eng_req_instrument[INDEX_W-1:0];
  wire [ADDR_W-1:0] eng_addr = {eng_index, eng_req_tick[`BW_TICK_W-1:BIT_W]};
  wire [ROW_W-1:0] eng_row = eng_req_tick[`BW_TICK_W-1:BIT_W];
  wire [BIT_W-1:0] eng_bit = eng_req_tick[BIT_W-1:0];
  wire [PLANE_W-1:0] eng_plane = {eng_req_io, eng_req_side};
  wire [SUM_W-1:0] eng_sums = {
    sum_sell_io_reg[eng_index],
    sum_buy_io_reg[eng_index],
    sum_sell_reg[eng_index],
    sum_buy_reg[eng_index]
  };
  wire [PLANES-1:0] eng_occupancy = row_occupancy(eng_sums, eng_row);
  wire eng_hit = cache_valid_reg && (cache_addr_reg == eng_addr);
  wire eng_row_empty = ~|eng_occupancy;

  // Find the change's plane word among the words known to hold one bit
  wire [LONE_KEY_W-1:0] eng_key = {eng_addr, eng_plane};
  reg [LONE_DEPTH-1:0] eng_lone_match;
  reg eng_lone_clear;

  always @* begin
    eng_lone_clear = 1'b0;
    for (i = 0; i < LONE_DEPTH; i = i + 1) begin
      eng_lone_match[i] = lone_valid_reg[i] && (lone_key_reg[i] == eng_key);
      if (eng_lone_match[i] && (lone_bit_reg[i] == eng_bit)) eng_lone_clear = 1'b1;
    end
  end

  // Engine waits for scans, new searches it could disturb, running searches it could disturb, a
  // fill and a write-back
  wire scan_high = scan_req_valid && !scan_req_low;
  assign eng_req_ready = init_done_reg && !scan_high &&
                         !(walk_buy_req_valid && !walk_buy_change_clear) &&
                         !(walk_sell_req_valid && !walk_sell_change_clear) &&
                         !walk_buy_blocks && !walk_sell_blocks && !fill_pending_reg &&
                         !wb_valid_reg;

  wire eng_fire = eng_req_valid && eng_req_ready;
  wire eng_local = eng_fire && (eng_hit || eng_row_empty);

  // Clear the last bit of an uncached word in the summary alone
  // The RAM keeps the bit, which every read then masks, so the row is neither read nor
  // written and the cached row stays where it is.
  wire eng_lone = eng_fire && !eng_hit && !eng_row_empty && !eng_req_set && eng_lone_clear;
  wire eng_fill = eng_fire && !eng_hit && !eng_row_empty && !eng_lone;
  wire eng_cached = eng_local || eng_fill;

  // Apply a change to a cached or empty row at once, and to a missed row on its fill
  wire apply_valid = eng_local || eng_lone || fill_pending_reg;
  wire [ADDR_W-1:0] apply_addr = fill_pending_reg ? cache_addr_reg : eng_addr;
  wire [INDEX_W-1:0] apply_index = apply_addr[ADDR_W-1:ROW_W];
  wire [ROW_W-1:0] apply_row = apply_addr[ROW_W-1:0];
  wire [PLANE_W-1:0] apply_plane = fill_pending_reg ? fill_plane_reg : eng_plane;
  wire [ROW_DATA_W-1:0] fill_data = apply_change(
      row_forward, fill_plane_reg, fill_bit_reg, fill_set_reg
  );
  wire fill_occupied = |plane_word(fill_data, fill_plane_reg);
  wire [ROW_DATA_W-1:0] local_data = apply_change(
      eng_hit ? cache_data_reg : {ROW_DATA_W{1'b0}}, eng_plane, eng_bit, eng_req_set
  );
  wire local_occupied = |plane_word(local_data, eng_plane);
  wire [ROW_DATA_W-1:0] apply_data = fill_pending_reg ? fill_data : local_data;
  wire apply_occupied = fill_pending_reg ? fill_occupied : (local_occupied && !eng_lone);
  wire [PLANES-1:0] apply_onehot = {{(PLANES - 1) {1'b0}}, 1'b1} << apply_plane;

  // Mark the planes the engine changed since the row was cached
  // A clean plane holds what the RAM reads through the summary masks, and so does a changed
  // plane left empty, because its summary bit is clear. Only a changed plane that still holds a
  // bit then needs the row written back on eviction.
  wire [PLANES-1:0] dirty_base = (fill_pending_reg || !eng_hit) ? {PLANES{1'b0}} : cache_dirty_reg;
  wire cache_writeback = |(cache_dirty_reg & row_words_occupied(cache_data_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_INSTRUMENTS; i = i + 1) begin
        sum_buy_reg[i]     <= {ROWS{1'b0}};
        sum_sell_reg[i]    <= {ROWS{1'b0}};
        sum_buy_io_reg[i]  <= {ROWS{1'b0}};
        sum_sell_io_reg[i] <= {ROWS{1'b0}};
      end
    end else if (apply_valid) begin
      case (apply_plane)
        `BW_BMP_PLANE_BUY: sum_buy_reg[apply_index][apply_row] <= apply_occupied;
        `BW_BMP_PLANE_SELL: sum_sell_reg[apply_index][apply_row] <= apply_occupied;
        `BW_BMP_PLANE_BUY_IO: sum_buy_io_reg[apply_index][apply_row] <= apply_occupied;
        default: sum_sell_io_reg[apply_index][apply_row] <= apply_occupied;
      endcase
    end
  end

  // Grant the RAM to the scan, the walkers, an engine fill, then the write-back
  // A low-priority scan read also waits for a pending fill, write-back or engine request
  assign scan_req_ready = init_done_reg &&
                          (!scan_req_low || (!walk_buy_req_valid && !walk_sell_req_valid &&
                                             !walk_buy_rd_request && !walk_sell_rd_request &&
                                             !eng_req_valid && !fill_pending_reg && !wb_valid_reg));
  wire scan_fire = scan_req_valid && scan_req_ready;
  wire walk_buy_grant = walk_buy_rd_request && !scan_high;
  wire walk_sell_grant = walk_sell_rd_request && !scan_high && !walk_buy_rd_request;
  wire ram_read = scan_fire || walk_buy_grant || walk_sell_grant || eng_fill;
  wire wb_drain = wb_valid_reg && !ram_read;

  reg [ADDR_W-1:0] ram_addr;

  always @* begin
    if (scan_fire) ram_addr = {scan_req_instrument[INDEX_W-1:0], scan_req_row};
    else if (walk_buy_grant) ram_addr = {walk_buy_rd_instrument[INDEX_W-1:0], walk_buy_rd_row};
    else if (walk_sell_grant) ram_addr = {walk_sell_rd_instrument[INDEX_W-1:0], walk_sell_rd_row};
    else if (eng_fill) ram_addr = eng_addr;
    else ram_addr = wb_addr_reg;
  end

  wire [ROW_DATA_W-1:0] ram_rdata;

  bw_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (ROW_DATA_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_read || wb_drain),
      .we   (wb_drain),
      .addr (ram_addr),
      .wdata(wb_data_reg),
      .rdata(ram_rdata)
  );

  // Track the cache, write-back and fill
  always @(posedge clk) begin
    if (!rst_n) begin
      cache_valid_reg  <= 1'b0;
      cache_dirty_reg  <= {PLANES{1'b0}};
      wb_valid_reg     <= 1'b0;
      fill_pending_reg <= 1'b0;
    end else begin
      if (eng_cached) begin
        cache_valid_reg  <= eng_local;
        fill_pending_reg <= eng_fill;
        if (!eng_hit && cache_valid_reg) wb_valid_reg <= cache_writeback;
      end else if (fill_pending_reg) begin
        cache_valid_reg  <= 1'b1;
        fill_pending_reg <= 1'b0;
      end
      if (eng_local || fill_pending_reg) cache_dirty_reg <= dirty_base | apply_onehot;
      if (wb_drain) wb_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (eng_cached) begin
      cache_addr_reg <= eng_addr;
      fill_set_reg   <= eng_req_set;
      fill_plane_reg <= eng_plane;
      fill_bit_reg   <= eng_bit;
      if (!eng_hit) begin
        wb_addr_reg <= cache_addr_reg;
        wb_data_reg <= cache_data_reg;
      end
    end
    if (eng_local || fill_pending_reg) cache_data_reg <= apply_data;
  end

  // Hand each walker the summary of its own plane
  wire [INDEX_W-1:0] walk_buy_index = walk_buy_rd_instrument[INDEX_W-1:0];
  wire [INDEX_W-1:0] walk_sell_index = walk_sell_rd_instrument[INDEX_W-1:0];
  wire [SUM_W-1:0] walk_buy_sums = {
    sum_sell_io_reg[walk_buy_index],
    sum_buy_io_reg[walk_buy_index],
    sum_sell_reg[walk_buy_index],
    sum_buy_reg[walk_buy_index]
  };
  wire [SUM_W-1:0] walk_sell_sums = {
    sum_sell_io_reg[walk_sell_index],
    sum_buy_io_reg[walk_sell_index],
    sum_sell_reg[walk_sell_index],
    sum_buy_reg[walk_sell_index]
  };
  // Flag a pending fill of a walker's own instrument and plane, whose summary bit is not yet set
  wire walk_buy_stale = fill_pending_reg && (cache_addr_reg[ADDR_W-1:ROW_W] == walk_buy_index) &&
      (fill_plane_reg == walk_buy_plane);
  wire walk_sell_stale = fill_pending_reg && (cache_addr_reg[ADDR_W-1:ROW_W] == walk_sell_index) &&
      (fill_plane_reg == walk_sell_plane);
  wire [ROWS-1:0] walk_buy_summary = plane_summary(walk_buy_sums, walk_buy_plane);
  wire [ROWS-1:0] walk_sell_summary = plane_summary(walk_sell_sums, walk_sell_plane);

  // Forward the newest copy of the row just read
  // The RAM is never cleared, so a word whose summary bit is clear reads as zero. The summary
  // bits are taken when the read is issued, because nothing changes them before the data
  // arrives except a fill of the cached row, which is forwarded. A walker keeps only its own
  // plane of the row, so only that plane is unmasked for it.
  reg [ADDR_W-1:0] rd_addr_reg;
  reg [PLANES-1:0] rd_occupied_reg;
  reg rd_walk_reg;
  reg rd_sell_reg;
  reg [PLANE_W-1:0] rd_plane_reg;
  reg [PLANES-1:0] rd_occupied;
  wire [INDEX_W-1:0] scan_index = scan_req_instrument[INDEX_W-1:0];
  wire [SUM_W-1:0] scan_sums = {
    sum_sell_io_reg[scan_index],
    sum_buy_io_reg[scan_index],
    sum_sell_reg[scan_index],
    sum_buy_reg[scan_index]
  };
  wire [PLANES-1:0] scan_occupancy = row_occupancy(scan_sums, scan_req_row);
  wire walk_buy_occupied = walk_buy_summary[walk_buy_rd_row];
  wire walk_sell_occupied = walk_sell_summary[walk_sell_rd_row];
  wire [PLANES-1:0] walk_buy_onehot = {{(PLANES - 1) {1'b0}}, 1'b1} << walk_buy_plane;
  wire [PLANES-1:0] walk_sell_onehot = {{(PLANES - 1) {1'b0}}, 1'b1} << walk_sell_plane;

  always @* begin
    if (scan_fire) rd_occupied = scan_occupancy;
    else if (walk_buy_grant) rd_occupied = walk_buy_onehot & {PLANES{walk_buy_occupied}};
    else if (walk_sell_grant) rd_occupied = walk_sell_onehot & {PLANES{walk_sell_occupied}};
    else rd_occupied = eng_occupancy;
  end

  always @(posedge clk) begin
    if (ram_read) begin
      rd_addr_reg     <= ram_addr;
      rd_occupied_reg <= rd_occupied;
    end
    rd_plane_reg <= walk_buy_grant ? walk_buy_plane : walk_sell_plane;
    rd_sell_reg  <= !walk_buy_grant;
  end

  always @(posedge clk) begin
    if (!rst_n) rd_walk_reg <= 1'b0;
    else rd_walk_reg <= walk_buy_grant || walk_sell_grant;
  end

  reg [ROW_DATA_W-1:0] ram_masked;

  always @* begin
    for (i = 0; i < PLANES; i = i + 1) begin
      ram_masked[i*WORD_BITS+:WORD_BITS] = ram_rdata[i*WORD_BITS+:WORD_BITS] &
                                           {WORD_BITS{rd_occupied_reg[i]}};
    end
  end

  assign row_forward = (cache_valid_reg && (cache_addr_reg == rd_addr_reg)) ? cache_data_reg :
                       (wb_valid_reg && (wb_addr_reg == rd_addr_reg)) ? wb_data_reg : ram_masked;

  // Note a word with one set bit as a walker's row arrives
  // A word that an engine change meets in the same cycle, or one already noted, is skipped.
  wire [WORD_BITS-1:0] read_word = plane_word(row_forward, rd_plane_reg);
  wire read_lone = (|read_word) && ~|(read_word & (read_word - 1'b1));
  wire [LONE_KEY_W-1:0] read_key = {rd_addr_reg, rd_plane_reg};
  reg [BIT_W-1:0] read_bit;
  reg read_known;

  always @* begin
    read_bit = {BIT_W{1'b0}};
    for (i = 0; i < WORD_BITS; i = i + 1) begin
      if (read_word[i]) read_bit = read_bit | i[BIT_W-1:0];
    end
    read_known = 1'b0;
    for (i = 0; i < LONE_DEPTH; i = i + 1) begin
      if (lone_valid_reg[i] && (lone_key_reg[i] == read_key)) read_known = 1'b1;
    end
  end

  wire lone_insert = rd_walk_reg && read_lone && !read_known && !(eng_fire && (eng_key == read_key));
  wire [LONE_PTR_W:0] lone_slot = rd_sell_reg ? {1'b1, lone_sell_ptr_reg} : {1'b0, lone_buy_ptr_reg};

  // Forget a word at every engine change to it, and keep the newest words noted
  always @(posedge clk) begin
    if (!rst_n) begin
      lone_valid_reg <= {LONE_DEPTH{1'b0}};
      lone_buy_ptr_reg <= {LONE_PTR_W{1'b0}};
      lone_sell_ptr_reg <= {LONE_PTR_W{1'b0}};
    end else begin
      if (eng_fire) lone_valid_reg <= lone_valid_reg & ~eng_lone_match;
      if (lone_insert) begin
        lone_valid_reg[lone_slot] <= 1'b1;
        if (rd_sell_reg) lone_sell_ptr_reg <= lone_sell_ptr_reg + 1'b1;
        else lone_buy_ptr_reg <= lone_buy_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (lone_insert) begin
      lone_key_reg[lone_slot] <= read_key;
      lone_bit_reg[lone_slot] <= read_bit;
    end
  end

  // Answer scan row reads in two cycles
  reg scan_data_valid_reg;
  reg scan_rsp_valid_reg;
  reg [ROW_DATA_W-1:0] scan_rsp_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_data_valid_reg <= 1'b0;
      scan_rsp_valid_reg  <= 1'b0;
    end else begin
      scan_data_valid_reg <= scan_fire;
      scan_rsp_valid_reg  <= scan_data_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (scan_data_valid_reg) scan_rsp_row_reg <= row_forward;
  end

  assign scan_rsp_valid = scan_rsp_valid_reg;
  assign scan_rsp_buy_word = plane_word(scan_rsp_row_reg, `BW_BMP_PLANE_BUY);
  assign scan_rsp_sell_word = plane_word(scan_rsp_row_reg, `BW_BMP_PLANE_SELL);
  assign scan_rsp_buy_io_word = plane_word(scan_rsp_row_reg, `BW_BMP_PLANE_BUY_IO);
  assign scan_rsp_sell_io_word = plane_word(scan_rsp_row_reg, `BW_BMP_PLANE_SELL_IO);

  // Answer summary reads in one cycle, with a pending fill forwarded
  wire [INDEX_W-1:0] sum_index = scan_sum_instrument[INDEX_W-1:0];
  reg  [  SUM_W-1:0] sum_port;
  reg  [  SUM_W-1:0] scan_sum_reg;

  always @* begin
    sum_port = {
      sum_sell_io_reg[sum_index],
      sum_buy_io_reg[sum_index],
      sum_sell_reg[sum_index],
      sum_buy_reg[sum_index]
    };
    if (fill_pending_reg && (cache_addr_reg[ADDR_W-1:ROW_W] == sum_index)) begin
      sum_port[{fill_plane_reg, cache_addr_reg[ROW_W-1:0]}] = fill_occupied;
    end
  end

  always @(posedge clk) begin
    scan_sum_reg <= sum_port;
  end

  assign scan_sum_buy = plane_summary(scan_sum_reg, `BW_BMP_PLANE_BUY);
  assign scan_sum_sell = plane_summary(scan_sum_reg, `BW_BMP_PLANE_SELL);
  assign scan_sum_buy_io = plane_summary(scan_sum_reg, `BW_BMP_PLANE_BUY_IO);
  assign scan_sum_sell_io = plane_summary(scan_sum_reg, `BW_BMP_PLANE_SELL_IO);

  bw_bmp_walker u_walk_buy (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done_reg),
      .req_valid        (walk_buy_req_valid),
      .req_ready        (walk_buy_req_ready),
      .req_instrument   (walk_buy_req_instrument),
      .req_side         (walk_buy_req_side),
      .req_io           (walk_buy_req_io),
      .req_tick         (walk_buy_req_tick),
      .req_down         (walk_buy_req_down),
      .rsp_valid        (walk_buy_rsp_valid),
      .rsp_found        (walk_buy_rsp_found),
      .rsp_tick         (walk_buy_rsp_tick),
      .rd_request       (walk_buy_rd_request),
      .rd_instrument    (walk_buy_rd_instrument),
      .rd_row           (walk_buy_rd_row),
      .rd_grant         (walk_buy_grant),
      .row_data         (row_forward),
      .plane            (walk_buy_plane),
      .summary          (walk_buy_summary),
      .summary_stale    (walk_buy_stale),
      .change_valid     (eng_fire),
      .change_set       (eng_req_set),
      .change_instrument(eng_req_instrument),
      .change_plane     (eng_plane),
      .change_tick      (eng_req_tick),
      .change_blocked   (walk_buy_blocks),
      .change_clear     (walk_buy_change_clear)
  );

  bw_bmp_walker u_walk_sell (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done_reg),
      .req_valid        (walk_sell_req_valid),
      .req_ready        (walk_sell_req_ready),
      .req_instrument   (walk_sell_req_instrument),
      .req_side         (walk_sell_req_side),
      .req_io           (walk_sell_req_io),
      .req_tick         (walk_sell_req_tick),
      .req_down         (walk_sell_req_down),
      .rsp_valid        (walk_sell_rsp_valid),
      .rsp_found        (walk_sell_rsp_found),
      .rsp_tick         (walk_sell_rsp_tick),
      .rd_request       (walk_sell_rd_request),
      .rd_instrument    (walk_sell_rd_instrument),
      .rd_row           (walk_sell_rd_row),
      .rd_grant         (walk_sell_grant),
      .row_data         (row_forward),
      .plane            (walk_sell_plane),
      .summary          (walk_sell_summary),
      .summary_stale    (walk_sell_stale),
      .change_valid     (eng_fire),
      .change_set       (eng_req_set),
      .change_instrument(eng_req_instrument),
      .change_plane     (eng_plane),
      .change_tick      (eng_req_tick),
      .change_blocked   (walk_sell_blocks),
      .change_clear     (walk_sell_change_clear)
  );

endmodule
