// Level table

`include "bw_defs.vh"

module bw_lvl #(
    // The instrument field is hashed whole, so the table does not depend on the count
    /* verilator lint_off UNUSEDPARAM */
    parameter integer NUM_INSTRUMENTS = 128,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer NUM_LEVELS      = 8192,
    parameter integer LVL_BUCKETS     = 4096,
    parameter integer LVL_BUCKET_W    = 12
) (
    input  wire                       clk,
    input  wire                       rst_n,
    output wire                       init_done,
    input  wire                       eng_req_valid,
    input  wire                       eng_req_wanted,
    input  wire                       eng_req_urgent,
    output wire                       eng_req_ready,
    input  wire [                1:0] eng_req_cmd,
    input  wire [    `BW_INSTR_W-1:0] eng_req_instrument,
    input  wire [     `BW_TICK_W-1:0] eng_req_tick,
    input  wire [  `BW_LVL_LOC_W-1:0] eng_req_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] eng_req_entry,
    input  wire                       eng_req_create,
    input  wire                       eng_req_price,
    output wire                       eng_rsp_valid,
    output wire                       eng_rsp_buy_found,
    output wire [  `BW_LVL_LOC_W-1:0] eng_rsp_buy_location,
    output wire [`BW_LVL_ENTRY_W-1:0] eng_rsp_buy_entry,
    output wire                       eng_rsp_sell_found,
    output wire [  `BW_LVL_LOC_W-1:0] eng_rsp_sell_location,
    output wire [`BW_LVL_ENTRY_W-1:0] eng_rsp_sell_entry,
    output wire                       eng_rsp_buy_io_found,
    output wire [  `BW_LVL_LOC_W-1:0] eng_rsp_buy_io_location,
    output wire [`BW_LVL_ENTRY_W-1:0] eng_rsp_buy_io_entry,
    output wire                       eng_rsp_sell_io_found,
    output wire [  `BW_LVL_LOC_W-1:0] eng_rsp_sell_io_location,
    output wire [`BW_LVL_ENTRY_W-1:0] eng_rsp_sell_io_entry,
    output wire                       eng_rsp_free_valid,
    output wire [  `BW_LVL_LOC_W-1:0] eng_rsp_free_location,
    output wire [`BW_LVL_ENTRY_W-1:0] eng_rsp_read_entry,
    output wire                       eng_rsp_room,
    input  wire                       scan_req_valid,
    input  wire                       scan_req_low,
    output wire                       scan_req_ready,
    input  wire [    `BW_INSTR_W-1:0] scan_req_instrument,
    input  wire [     `BW_TICK_W-1:0] scan_req_tick,
    output wire                       scan_rsp_valid,
    output wire                       scan_rsp_buy_found,
    output wire [      `BW_SUM_W-1:0] scan_rsp_buy_qty,
    output wire [   `BW_HANDLE_W-1:0] scan_rsp_buy_head,
    output wire                       scan_rsp_sell_found,
    output wire [      `BW_SUM_W-1:0] scan_rsp_sell_qty,
    output wire [   `BW_HANDLE_W-1:0] scan_rsp_sell_head,
    output wire                       scan_rsp_buy_io_found,
    output wire [      `BW_SUM_W-1:0] scan_rsp_buy_io_qty,
    output wire                       scan_rsp_sell_io_found,
    output wire [      `BW_SUM_W-1:0] scan_rsp_sell_io_qty,
    input  wire                       walk_buy_req_valid,
    input  wire                       walk_buy_req_low,
    output wire                       walk_buy_req_ready,
    input  wire [    `BW_INSTR_W-1:0] walk_buy_req_instrument,
    input  wire                       walk_buy_req_side,
    input  wire [     `BW_TICK_W-1:0] walk_buy_req_tick,
    input  wire                       walk_buy_req_io,
    output wire                       walk_buy_rsp_valid,
    output wire                       walk_buy_rsp_found,
    output wire [  `BW_LVL_LOC_W-1:0] walk_buy_rsp_location,
    output wire [`BW_LVL_ENTRY_W-1:0] walk_buy_rsp_entry,
    output wire                       walk_buy_rsp_sibling,
    input  wire                       walk_sell_req_valid,
    input  wire                       walk_sell_req_low,
    output wire                       walk_sell_req_ready,
    input  wire [    `BW_INSTR_W-1:0] walk_sell_req_instrument,
    input  wire                       walk_sell_req_side,
    input  wire [     `BW_TICK_W-1:0] walk_sell_req_tick,
    input  wire                       walk_sell_req_io,
    output wire                       walk_sell_rsp_valid,
    output wire                       walk_sell_rsp_found,
    output wire [  `BW_LVL_LOC_W-1:0] walk_sell_rsp_location,
    output wire [`BW_LVL_ENTRY_W-1:0] walk_sell_rsp_entry,
    output wire                       walk_sell_rsp_sibling,
    output wire [               15:0] levels_live,
    output wire [                3:0] stash_used
);

  localparam integer NUM_TABLES = 2;
  localparam integer NUM_WAYS = 4;
  localparam integer NUM_RAMS = NUM_TABLES * NUM_WAYS;
  localparam integer RAM_IDX_W = 3;
  localparam integer STASH_DEPTH = 8;
  localparam integer STASH_IDX_W = 3;
  localparam integer ENTRY_W = `BW_LVL_ENTRY_W;
  localparam integer LOC_W = `BW_LVL_LOC_W;
  localparam integer LOC_BUCKET_W = 12;
  localparam integer LIVE_W = 16;
  localparam integer STASH_COUNT_W = 4;
  localparam integer LAST_BUCKET = LVL_BUCKETS - 1;

  // Sources of the lookup pipeline
  localparam integer SRC_W = 3;
  localparam [SRC_W-1:0] SRC_SCAN = 3'd0;
  localparam [SRC_W-1:0] SRC_WALK_BUY = 3'd1;
  localparam [SRC_W-1:0] SRC_WALK_SELL = 3'd2;
  localparam [SRC_W-1:0] SRC_PROBE = 3'd3;
  localparam [SRC_W-1:0] SRC_READ = 3'd4;
  localparam [SRC_W-1:0] SRC_WRITE = 3'd5;

  integer i;

  // Count valid bits
  function [STASH_COUNT_W-1:0] count_ones;
    input [STASH_DEPTH-1:0] bits;
    integer k;
    begin
      count_ones = {STASH_COUNT_W{1'b0}};
      for (k = 0; k < STASH_DEPTH; k = k + 1) begin
        count_ones = count_ones + {{(STASH_COUNT_W - 1) {1'b0}}, bits[k]};
      end
    end
  endfunction

  // Index of the lowest set bit
  function [STASH_IDX_W-1:0] lowest_index;
    input [STASH_DEPTH-1:0] bits;
    integer k;
    begin
      lowest_index = {STASH_IDX_W{1'b0}};
      for (k = STASH_DEPTH - 1; k >= 0; k = k - 1) begin
        if (bits[k]) lowest_index = k[STASH_IDX_W-1:0];
      end
    end
  endfunction

  // Clear every bucket after reset
  reg init_done_reg;
  reg [LVL_BUCKET_W-1:0] init_addr_reg;
  wire init_busy = !init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_addr_reg <= {LVL_BUCKET_W{1'b0}};
    end else if (init_busy) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == LAST_BUCKET[LVL_BUCKET_W-1:0]) init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // Grant the scan, then an urgent engine request, then the walkers that run low on heads,
  // then the engine, then the other walkers. Walkers of one rank take turns. Every lookup reads
  // all eight ways, so one access is granted per cycle.
  reg  walk_turn_sell_reg;

  // A low-priority scan request takes only a cycle that nobody else wants
  wire scan_high = scan_req_valid && !scan_req_low;
  assign scan_req_ready = init_done_reg &&
                          (!scan_req_low || (!walk_buy_req_valid && !walk_sell_req_valid && !eng_req_valid));
  wire scan_fire = scan_req_valid && scan_req_ready;

  // Rank the engine by its registered flags, so that a walker's ready never waits on the
  // order store's request logic. The urgent flag, raised while a record op is in the order
  // store, puts the engine ahead of every walker, and the wanted flag ahead of a walker with
  // heads in hand. A request that the flags do not announce waits a cycle behind a walker.
  wire walk_buy_high = walk_buy_req_valid && !walk_buy_req_low;
  wire walk_sell_high = walk_sell_req_valid && !walk_sell_req_low;
  wire buy_rank_open = !walk_buy_req_low || (!walk_sell_high && !eng_req_wanted);
  wire sell_rank_open = !walk_sell_req_low || (!walk_buy_high && !eng_req_wanted);
  wire sell_competes = walk_sell_req_valid && (walk_buy_req_low || !walk_sell_req_low);
  wire buy_competes = walk_buy_req_valid && (walk_sell_req_low || !walk_buy_req_low);
  assign walk_buy_req_ready  = init_done_reg && !scan_high && !eng_req_urgent && buy_rank_open &&
                               !(sell_competes && walk_turn_sell_reg);
  assign walk_sell_req_ready = init_done_reg && !scan_high && !eng_req_urgent && sell_rank_open &&
                               !(buy_competes && !walk_turn_sell_reg);
  wire eng_rank_open = !walk_buy_high && !walk_sell_high &&
                       (eng_req_wanted || (!walk_buy_req_valid && !walk_sell_req_valid));
  assign eng_req_ready = init_done_reg && !scan_high && (eng_req_urgent || eng_rank_open);

  wire walk_buy_fire = walk_buy_req_valid && walk_buy_req_ready;
  wire walk_sell_fire = walk_sell_req_valid && walk_sell_req_ready;
  wire eng_fire = eng_req_valid && eng_req_ready;
  wire access_fire = scan_fire || walk_buy_fire || walk_sell_fire || eng_fire;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_turn_sell_reg <= 1'b0;
    end else if (walk_buy_fire) begin
      walk_turn_sell_reg <= 1'b1;
    end else if (walk_sell_fire) begin
      walk_turn_sell_reg <= 1'b0;
    end
  end

  // Select the granted request
  reg [`BW_INSTR_W-1:0] grant_instr;
  reg [`BW_TICK_W-1:0] grant_tick;
  reg grant_side;
  reg grant_io;
  reg [SRC_W-1:0] grant_src;

  always @* begin
    grant_instr = eng_req_instrument;
    grant_tick  = eng_req_tick;
    grant_side  = `BW_SIDE_BUY;
    grant_io    = 1'b0;
    case (eng_req_cmd)
      `BW_LVLREQ_READ:  grant_src = SRC_READ;
      `BW_LVLREQ_WRITE: grant_src = SRC_WRITE;
      default:          grant_src = SRC_PROBE;
    endcase
    if (scan_fire) begin
      grant_instr = scan_req_instrument;
      grant_tick  = scan_req_tick;
      grant_src   = SRC_SCAN;
    end else if (walk_buy_fire) begin
      grant_instr = walk_buy_req_instrument;
      grant_tick  = walk_buy_req_tick;
      grant_side  = walk_buy_req_side;
      grant_io    = walk_buy_req_io;
      grant_src   = SRC_WALK_BUY;
    end else if (walk_sell_fire) begin
      grant_instr = walk_sell_req_instrument;
      grant_tick  = walk_sell_req_tick;
      grant_side  = walk_sell_req_side;
      grant_io    = walk_sell_req_io;
      grant_src   = SRC_WALK_SELL;
    end
  end

  // Register the granted request ahead of the hash and the RAM access
  // Writes take the same stage as reads, so every access keeps its grant order.
  reg s0_valid_reg;
  reg [SRC_W-1:0] s0_src_reg;
  reg [`BW_INSTR_W-1:0] s0_instr_reg;
  reg [`BW_TICK_W-1:0] s0_tick_reg;
  reg s0_side_reg;
  reg s0_io_reg;
  reg [LOC_W-1:0] s0_loc_reg;
  reg [ENTRY_W-1:0] s0_entry_reg;
  reg s0_create_reg;
  reg s0_price_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= access_fire;
    end
  end

  always @(posedge clk) begin
    if (access_fire) begin
      s0_src_reg    <= grant_src;
      s0_instr_reg  <= grant_instr;
      s0_tick_reg   <= grant_tick;
      s0_side_reg   <= grant_side;
      s0_io_reg     <= grant_io;
      s0_loc_reg    <= eng_req_location;
      s0_entry_reg  <= eng_req_entry;
      s0_create_reg <= eng_req_create;
      s0_price_reg  <= eng_req_price;
    end
  end

  wire s0_lookup = s0_valid_reg && (s0_src_reg != SRC_READ) && (s0_src_reg != SRC_WRITE);
  wire s0_read = s0_valid_reg && (s0_src_reg == SRC_READ);
  wire s0_write = s0_valid_reg && (s0_src_reg == SRC_WRITE);

  wire [LVL_BUCKET_W-1:0] bucket0;
  wire [LVL_BUCKET_W-1:0] bucket1;

  bw_lvl_hash #(
      .BUCKET_W(LVL_BUCKET_W)
  ) u_hash (
      .instrument(s0_instr_reg),
      .tick      (s0_tick_reg),
      .bucket0   (bucket0),
      .bucket1   (bucket1)
  );

  // Decode the engine location
  wire loc_stash = s0_loc_reg[`BW_LVL_LOC_STASH];
  wire [RAM_IDX_W-1:0] loc_ram = {s0_loc_reg[`BW_LVL_LOC_TABLE], s0_loc_reg[`BW_LVL_LOC_WAY]};
  wire [LOC_BUCKET_W-1:0] loc_bucket_field = s0_loc_reg[`BW_LVL_LOC_BUCKET];
  wire [LVL_BUCKET_W-1:0] loc_bucket = loc_bucket_field[LVL_BUCKET_W-1:0];
  wire [STASH_IDX_W-1:0] loc_stash_index = s0_loc_reg[STASH_IDX_W-1:0];

  // Way RAMs, table 0 in ways 0-3 and table 1 in ways 4-7. A read also looks its key
  // up in the other ways, so it finds the level of the other class at that tick.
  wire [NUM_RAMS*ENTRY_W-1:0] ram_rdata;
  wire [ENTRY_W-1:0] ram_wdata = init_busy ? {ENTRY_W{1'b0}} : s0_entry_reg;

  genvar g;
  generate
    for (g = 0; g < NUM_RAMS; g = g + 1) begin : g_way
      wire selected = !loc_stash && (loc_ram == g[RAM_IDX_W-1:0]);
      wire ram_en = init_busy || s0_lookup || s0_read || (s0_write && selected);
      wire ram_we = init_busy || (s0_write && selected);
      wire [LVL_BUCKET_W-1:0] lookup_bucket = (g < NUM_WAYS) ? bucket0 : bucket1;
      wire by_location = s0_write || (s0_read && selected);
      wire [LVL_BUCKET_W-1:0] ram_addr = init_busy ? init_addr_reg :
                                         by_location ? loc_bucket : lookup_bucket;

      bw_ram_sp #(
          .DEPTH (LVL_BUCKETS),
          .WIDTH (ENTRY_W),
          .ADDR_W(LVL_BUCKET_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata[g*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // Hold the stash in flops
  reg [ENTRY_W-1:0] stash_reg[0:STASH_DEPTH-1];
  reg [STASH_DEPTH-1:0] stash_valid;
  reg [STASH_DEPTH-1:0] stash_valid_next;
  reg [STASH_COUNT_W-1:0] stash_used_reg;
  wire stash_write = s0_write && loc_stash;

  always @* begin
    for (i = 0; i < STASH_DEPTH; i = i + 1) begin
      stash_valid[i] = stash_reg[i][`BW_LVL_VALID];
    end
    stash_valid_next = stash_valid;
    if (stash_write) stash_valid_next[loc_stash_index] = s0_entry_reg[`BW_LVL_VALID];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < STASH_DEPTH; i = i + 1) begin
        stash_reg[i] <= {ENTRY_W{1'b0}};
      end
      stash_used_reg <= {STASH_COUNT_W{1'b0}};
    end else begin
      if (stash_write) stash_reg[loc_stash_index] <= s0_entry_reg;
      stash_used_reg <= count_ones(stash_valid_next);
    end
  end

  assign stash_used = stash_used_reg;

  // Count live price levels, each (instrument, side, tick) with a level of either class
  reg [LIVE_W-1:0] levels_live_reg;
  wire live_add = s0_write && s0_create_reg && s0_price_reg && s0_entry_reg[`BW_LVL_VALID];
  wire live_remove = s0_write && !s0_create_reg && s0_price_reg && !s0_entry_reg[`BW_LVL_VALID];
  wire room = (levels_live_reg < NUM_LEVELS[LIVE_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      levels_live_reg <= {LIVE_W{1'b0}};
    end else if (live_add) begin
      levels_live_reg <= levels_live_reg + 1'b1;
    end else if (live_remove) begin
      levels_live_reg <= levels_live_reg - 1'b1;
    end
  end

  assign levels_live = levels_live_reg;

  // Match the stash against the key while the RAMs read, plane 2 * class + side
  localparam integer NUM_PLANES = 4;
  reg [STASH_DEPTH-1:0] stash_hit[0:NUM_PLANES-1];
  reg [ENTRY_W-1:0] stash_plane_entry[0:NUM_PLANES-1];
  integer plane;

  always @* begin
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin
      for (i = 0; i < STASH_DEPTH; i = i + 1) begin
        stash_hit[plane][i] = stash_reg[i][`BW_LVL_VALID] &&
                              (stash_reg[i][`BW_LVL_INSTR] == s0_instr_reg) &&
                              (stash_reg[i][`BW_LVL_TICK] == s0_tick_reg) &&
                              (stash_reg[i][`BW_LVL_SIDE] == plane[0]) &&
                              (stash_reg[i][`BW_LVL_IO] == plane[1]);
      end
      stash_plane_entry[plane] = {ENTRY_W{1'b0}};
      for (i = STASH_DEPTH - 1; i >= 0; i = i - 1) begin
        if (stash_hit[plane][i]) stash_plane_entry[plane] = stash_reg[i];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  wire [STASH_DEPTH-1:0] stash_hit_buy = stash_hit[0];
  wire [STASH_DEPTH-1:0] stash_hit_sell = stash_hit[1];
  wire [STASH_DEPTH-1:0] stash_hit_buy_io = stash_hit[2];
  wire [STASH_DEPTH-1:0] stash_hit_sell_io = stash_hit[3];
  /* verilator lint_on UNUSEDSIGNAL */

  // Carry the request and the stash result while the RAM data arrives
  reg s1_valid_reg;
  reg [SRC_W-1:0] s1_src_reg;
  reg [`BW_INSTR_W-1:0] s1_instr_reg;
  reg [`BW_TICK_W-1:0] s1_tick_reg;
  reg s1_side_reg;
  reg s1_io_reg;
  reg [LVL_BUCKET_W-1:0] s1_bucket0_reg;
  reg [LVL_BUCKET_W-1:0] s1_bucket1_reg;
  reg s1_room_reg;
  reg [LOC_W-1:0] s1_loc_reg;
  reg [NUM_PLANES-1:0] s1_stash_hit_reg;
  reg [STASH_IDX_W-1:0] s1_stash_index_reg[0:NUM_PLANES-1];
  reg [ENTRY_W-1:0] s1_stash_entry_reg[0:NUM_PLANES-1];
  reg [ENTRY_W-1:0] s1_stash_read_entry_reg;
  reg [STASH_DEPTH-1:0] s1_stash_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_lookup || s0_read;
    end
  end

  always @(posedge clk) begin
    if (s0_lookup || s0_read) begin
      s1_src_reg              <= s0_src_reg;
      s1_instr_reg            <= s0_instr_reg;
      s1_tick_reg             <= s0_tick_reg;
      s1_side_reg             <= s0_side_reg;
      s1_io_reg               <= s0_io_reg;
      s1_bucket0_reg          <= bucket0;
      s1_bucket1_reg          <= bucket1;
      s1_room_reg             <= room;
      s1_loc_reg              <= s0_loc_reg;
      s1_stash_read_entry_reg <= stash_reg[loc_stash_index];
      s1_stash_valid_reg      <= stash_valid;
      for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin
        s1_stash_hit_reg[plane]   <= |stash_hit[plane];
        s1_stash_index_reg[plane] <= lowest_index(stash_hit[plane]);
        s1_stash_entry_reg[plane] <= stash_plane_entry[plane];
      end
    end
  end

  // Match the ways on the RAM data and pick both sides and the free slot
  wire buy_found;
  wire [LOC_W-1:0] buy_location;
  wire [ENTRY_W-1:0] buy_entry;
  wire sell_found;
  wire [LOC_W-1:0] sell_location;
  wire [ENTRY_W-1:0] sell_entry;
  wire buy_io_found;
  wire [LOC_W-1:0] buy_io_location;
  wire [ENTRY_W-1:0] buy_io_entry;
  wire sell_io_found;
  wire [LOC_W-1:0] sell_io_location;
  wire [ENTRY_W-1:0] sell_io_entry;
  wire free_valid;
  wire [LOC_W-1:0] free_location;

  bw_lvl_pick #(
      .LVL_BUCKET_W(LVL_BUCKET_W),
      .NUM_WAYS    (NUM_WAYS),
      .NUM_RAMS    (NUM_RAMS),
      .STASH_DEPTH (STASH_DEPTH),
      .STASH_IDX_W (STASH_IDX_W)
  ) u_pick (
      .way_entries        (ram_rdata),
      .instrument         (s1_instr_reg),
      .tick               (s1_tick_reg),
      .bucket0            (s1_bucket0_reg),
      .bucket1            (s1_bucket1_reg),
      .stash_buy_hit      (s1_stash_hit_reg[0]),
      .stash_buy_index    (s1_stash_index_reg[0]),
      .stash_buy_entry    (s1_stash_entry_reg[0]),
      .stash_sell_hit     (s1_stash_hit_reg[1]),
      .stash_sell_index   (s1_stash_index_reg[1]),
      .stash_sell_entry   (s1_stash_entry_reg[1]),
      .stash_buy_io_hit   (s1_stash_hit_reg[2]),
      .stash_buy_io_index (s1_stash_index_reg[2]),
      .stash_buy_io_entry (s1_stash_entry_reg[2]),
      .stash_sell_io_hit  (s1_stash_hit_reg[3]),
      .stash_sell_io_index(s1_stash_index_reg[3]),
      .stash_sell_io_entry(s1_stash_entry_reg[3]),
      .stash_valid        (s1_stash_valid_reg),
      .buy_found          (buy_found),
      .buy_location       (buy_location),
      .buy_entry          (buy_entry),
      .sell_found         (sell_found),
      .sell_location      (sell_location),
      .sell_entry         (sell_entry),
      .buy_io_found       (buy_io_found),
      .buy_io_location    (buy_io_location),
      .buy_io_entry       (buy_io_entry),
      .sell_io_found      (sell_io_found),
      .sell_io_location   (sell_io_location),
      .sell_io_entry      (sell_io_entry),
      .free_valid         (free_valid),
      .free_location      (free_location)
  );

  // Pick the entry for a walker or a read
  wire s1_loc_stash = s1_loc_reg[`BW_LVL_LOC_STASH];
  wire [RAM_IDX_W-1:0] s1_loc_ram = {s1_loc_reg[`BW_LVL_LOC_TABLE], s1_loc_reg[`BW_LVL_LOC_WAY]};
  wire s1_is_read = (s1_src_reg == SRC_READ);
  wire [ENTRY_W-1:0] read_entry = s1_loc_stash ? s1_stash_read_entry_reg :
                                  ram_rdata[s1_loc_ram*ENTRY_W+:ENTRY_W];
  reg walk_found;
  reg [LOC_W-1:0] walk_location;
  reg [ENTRY_W-1:0] walk_entry;
  reg walk_sibling;
  wire [1:0] walk_plane = {s1_io_reg, s1_side_reg};

  always @* begin
    case (walk_plane)
      2'b01: begin
        walk_found    = sell_found;
        walk_location = sell_location;
        walk_entry    = sell_entry;
        walk_sibling  = sell_io_found;
      end
      2'b10: begin
        walk_found    = buy_io_found;
        walk_location = buy_io_location;
        walk_entry    = buy_io_entry;
        walk_sibling  = buy_found;
      end
      2'b11: begin
        walk_found    = sell_io_found;
        walk_location = sell_io_location;
        walk_entry    = sell_io_entry;
        walk_sibling  = sell_found;
      end
      default: begin
        walk_found    = buy_found;
        walk_location = buy_location;
        walk_entry    = buy_entry;
        walk_sibling  = buy_io_found;
      end
    endcase
  end

  wire one_found = s1_is_read || walk_found;
  wire [LOC_W-1:0] one_location = s1_is_read ? s1_loc_reg : walk_location;
  wire [ENTRY_W-1:0] one_entry = s1_is_read ? read_entry : walk_entry;

  // Register the responses
  reg eng_rsp_valid_reg;
  reg scan_rsp_valid_reg;
  reg walk_buy_rsp_valid_reg;
  reg walk_sell_rsp_valid_reg;
  reg res_buy_found_reg;
  reg [LOC_W-1:0] res_buy_location_reg;
  reg [ENTRY_W-1:0] res_buy_entry_reg;
  reg res_sell_found_reg;
  reg [LOC_W-1:0] res_sell_location_reg;
  reg [ENTRY_W-1:0] res_sell_entry_reg;
  reg res_buy_io_found_reg;
  reg [LOC_W-1:0] res_buy_io_location_reg;
  reg [ENTRY_W-1:0] res_buy_io_entry_reg;
  reg res_sell_io_found_reg;
  reg [LOC_W-1:0] res_sell_io_location_reg;
  reg [ENTRY_W-1:0] res_sell_io_entry_reg;
  reg res_room_reg;
  reg res_free_valid_reg;
  reg [LOC_W-1:0] res_free_location_reg;
  reg res_one_found_reg;
  reg [LOC_W-1:0] res_one_location_reg;
  reg [ENTRY_W-1:0] res_one_entry_reg;
  reg res_sibling_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_rsp_valid_reg       <= 1'b0;
      scan_rsp_valid_reg      <= 1'b0;
      walk_buy_rsp_valid_reg  <= 1'b0;
      walk_sell_rsp_valid_reg <= 1'b0;
    end else begin
      eng_rsp_valid_reg <= s1_valid_reg && ((s1_src_reg == SRC_PROBE) || (s1_src_reg == SRC_READ));
      scan_rsp_valid_reg <= s1_valid_reg && (s1_src_reg == SRC_SCAN);
      walk_buy_rsp_valid_reg <= s1_valid_reg && (s1_src_reg == SRC_WALK_BUY);
      walk_sell_rsp_valid_reg <= s1_valid_reg && (s1_src_reg == SRC_WALK_SELL);
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      res_buy_found_reg        <= buy_found;
      res_buy_location_reg     <= buy_location;
      res_buy_entry_reg        <= buy_entry;
      res_sell_found_reg       <= sell_found;
      res_sell_location_reg    <= sell_location;
      res_sell_entry_reg       <= sell_entry;
      res_buy_io_found_reg     <= buy_io_found;
      res_buy_io_location_reg  <= buy_io_location;
      res_buy_io_entry_reg     <= buy_io_entry;
      res_sell_io_found_reg    <= sell_io_found;
      res_sell_io_location_reg <= sell_io_location;
      res_sell_io_entry_reg    <= sell_io_entry;
      res_room_reg             <= s1_room_reg;
      res_free_valid_reg       <= free_valid;
      res_free_location_reg    <= free_location;
      res_one_found_reg        <= one_found;
      res_one_location_reg     <= one_location;
      res_one_entry_reg        <= one_entry;
      res_sibling_reg          <= walk_sibling;
    end
  end

  assign eng_rsp_valid            = eng_rsp_valid_reg;
  assign eng_rsp_buy_found        = res_buy_found_reg;
  assign eng_rsp_buy_location     = res_buy_location_reg;
  assign eng_rsp_buy_entry        = res_buy_entry_reg;
  assign eng_rsp_sell_found       = res_sell_found_reg;
  assign eng_rsp_sell_location    = res_sell_location_reg;
  assign eng_rsp_sell_entry       = res_sell_entry_reg;
  assign eng_rsp_buy_io_found     = res_buy_io_found_reg;
  assign eng_rsp_buy_io_location  = res_buy_io_location_reg;
  assign eng_rsp_buy_io_entry     = res_buy_io_entry_reg;
  assign eng_rsp_sell_io_found    = res_sell_io_found_reg;
  assign eng_rsp_sell_io_location = res_sell_io_location_reg;
  assign eng_rsp_sell_io_entry    = res_sell_io_entry_reg;
  assign eng_rsp_room             = res_room_reg;
  assign eng_rsp_free_valid       = res_free_valid_reg;
  assign eng_rsp_free_location    = res_free_location_reg;
  assign eng_rsp_read_entry       = res_one_entry_reg;

  assign scan_rsp_valid           = scan_rsp_valid_reg;
  assign scan_rsp_buy_found       = res_buy_found_reg;
  assign scan_rsp_buy_qty         = res_buy_entry_reg[`BW_LVL_QTY];
  assign scan_rsp_buy_head        = res_buy_entry_reg[`BW_LVL_HEAD];
  assign scan_rsp_sell_found      = res_sell_found_reg;
  assign scan_rsp_sell_qty        = res_sell_entry_reg[`BW_LVL_QTY];
  assign scan_rsp_sell_head       = res_sell_entry_reg[`BW_LVL_HEAD];
  assign scan_rsp_buy_io_found    = res_buy_io_found_reg;
  assign scan_rsp_buy_io_qty      = res_buy_io_entry_reg[`BW_LVL_QTY];
  assign scan_rsp_sell_io_found   = res_sell_io_found_reg;
  assign scan_rsp_sell_io_qty     = res_sell_io_entry_reg[`BW_LVL_QTY];

  assign walk_buy_rsp_valid       = walk_buy_rsp_valid_reg;
  assign walk_buy_rsp_found       = res_one_found_reg;
  assign walk_buy_rsp_location    = res_one_location_reg;
  assign walk_buy_rsp_entry       = res_one_entry_reg;
  assign walk_buy_rsp_sibling     = res_sibling_reg;
  assign walk_sell_rsp_valid      = walk_sell_rsp_valid_reg;
  assign walk_sell_rsp_found      = res_one_found_reg;
  assign walk_sell_rsp_location   = res_one_location_reg;
  assign walk_sell_rsp_entry      = res_one_entry_reg;
  assign walk_sell_rsp_sibling    = res_sibling_reg;

endmodule
