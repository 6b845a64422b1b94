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
    output wire                       eng_req_ready,
    input  wire [                1:0] eng_req_cmd,
    input  wire [    `BW_INSTR_W-1:0] eng_req_instrument,
    input  wire [     `BW_TICK_W-1:0] eng_req_tick,
    input  wire [  `BW_LVL_LOC_W-1:0] eng_req_location,
    input  wire [`BW_LVL_ENTRY_W-1:0] eng_req_entry,
    input  wire                       eng_req_create,
    output wire                       eng_rsp_valid,
    output wire                       eng_rsp_buy_found,
    output wire [  `BW_LVL_LOC_W-1:0] eng_rsp_buy_location,
    output wire [`BW_LVL_ENTRY_W-1:0] eng_rsp_buy_entry,
    output wire                       eng_rsp_sell_found,
    output wire [  `BW_LVL_LOC_W-1:0] eng_rsp_sell_location,
    output wire [`BW_LVL_ENTRY_W-1:0] eng_rsp_sell_entry,
    output wire                       eng_rsp_free_valid,
    output wire [  `BW_LVL_LOC_W-1:0] eng_rsp_free_location,
    output wire [`BW_LVL_ENTRY_W-1:0] eng_rsp_read_entry,
    input  wire                       scan_req_valid,
    input  wire [    `BW_INSTR_W-1:0] scan_req_instrument,
    input  wire [     `BW_TICK_W-1:0] scan_req_tick,
    output wire                       scan_rsp_valid,
    output wire                       scan_rsp_buy_found,
    output wire [      `BW_SUM_W-1:0] scan_rsp_buy_qty,
    output wire [   `BW_HANDLE_W-1:0] scan_rsp_buy_head,
    output wire                       scan_rsp_sell_found,
    output wire [      `BW_SUM_W-1:0] scan_rsp_sell_qty,
    output wire [   `BW_HANDLE_W-1:0] scan_rsp_sell_head,
    input  wire                       walk_buy_req_valid,
    output wire                       walk_buy_req_ready,
    input  wire [    `BW_INSTR_W-1:0] walk_buy_req_instrument,
    input  wire                       walk_buy_req_side,
    input  wire [     `BW_TICK_W-1:0] walk_buy_req_tick,
    output wire                       walk_buy_rsp_valid,
    output wire                       walk_buy_rsp_found,
    output wire [  `BW_LVL_LOC_W-1:0] walk_buy_rsp_location,
    output wire [`BW_LVL_ENTRY_W-1:0] walk_buy_rsp_entry,
    input  wire                       walk_sell_req_valid,
    output wire                       walk_sell_req_ready,
    input  wire [    `BW_INSTR_W-1:0] walk_sell_req_instrument,
    input  wire                       walk_sell_req_side,
    input  wire [     `BW_TICK_W-1:0] walk_sell_req_tick,
    output wire                       walk_sell_rsp_valid,
    output wire                       walk_sell_rsp_found,
    output wire [  `BW_LVL_LOC_W-1:0] walk_sell_rsp_location,
    output wire [`BW_LVL_ENTRY_W-1:0] walk_sell_rsp_entry,
    output wire [               15:0] levels_live,
    output wire [                3:0] stash_used
);

  localparam integer NUM_TABLES = 2;
  localparam integer NUM_WAYS = 4;
  localparam integer WAY_W = 2;
  localparam integer NUM_RAMS = NUM_TABLES * NUM_WAYS;
  localparam integer RAM_IDX_W = 3;
  localparam integer STASH_DEPTH = 8;
  localparam integer STASH_IDX_W = 3;
  localparam integer ENTRY_W = `BW_LVL_ENTRY_W;
  localparam integer LOC_W = `BW_LVL_LOC_W;
  // Valid, instrument, side and tick sit in the low bits of an entry
  localparam integer ENTRY_KEY_W = 20;
  localparam integer LOC_BUCKET_W = 12;
  localparam integer LIVE_W = 16;
  localparam integer STASH_COUNT_W = 4;
  localparam integer WAY_COUNT_W = 3;
  localparam integer LAST_BUCKET = LVL_BUCKETS - 1;

  // Sources of the lookup pipeline
  localparam integer SRC_W = 3;
  localparam [SRC_W-1:0] SRC_SCAN = 3'd0;
  localparam [SRC_W-1:0] SRC_WALK_BUY = 3'd1;
  localparam [SRC_W-1:0] SRC_WALK_SELL = 3'd2;
  localparam [SRC_W-1:0] SRC_PROBE = 3'd3;
  localparam [SRC_W-1:0] SRC_READ = 3'd4;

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

  // Location of a way entry
  function [LOC_W-1:0] way_location;
    input table_bit;
    input [LVL_BUCKET_W-1:0] bucket;
    input [WAY_W-1:0] way;
    reg [LOC_BUCKET_W-1:0] bucket_field;
    begin
      bucket_field = {LOC_BUCKET_W{1'b0}};
      bucket_field[LVL_BUCKET_W-1:0] = bucket;
      way_location = {LOC_W{1'b0}};
      way_location[`BW_LVL_LOC_TABLE] = table_bit;
      way_location[`BW_LVL_LOC_BUCKET] = bucket_field;
      way_location[`BW_LVL_LOC_WAY] = way;
    end
  endfunction

  // Location of a stash entry
  function [LOC_W-1:0] stash_location;
    input [STASH_IDX_W-1:0] index;
    begin
      stash_location = {LOC_W{1'b0}};
      stash_location[`BW_LVL_LOC_STASH] = 1'b1;
      stash_location[STASH_IDX_W-1:0] = index;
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

  // Grant the scan, then the walkers in turn, then the engine
  // Every lookup reads all eight ways, so one access is granted per cycle.
  reg  walk_turn_sell_reg;

  wire scan_fire = init_done_reg && scan_req_valid;
  assign walk_buy_req_ready  = init_done_reg && !scan_req_valid &&
                               !(walk_sell_req_valid && walk_turn_sell_reg);
  assign walk_sell_req_ready = init_done_reg && !scan_req_valid &&
                               !(walk_buy_req_valid && !walk_turn_sell_reg);
  assign eng_req_ready = init_done_reg && !scan_req_valid && !walk_buy_req_valid &&
                         !walk_sell_req_valid;

  wire walk_buy_fire = walk_buy_req_valid && walk_buy_req_ready;
  wire walk_sell_fire = walk_sell_req_valid && walk_sell_req_ready;
  wire eng_fire = eng_req_valid && eng_req_ready;
  wire probe_fire = eng_fire && (eng_req_cmd == `BW_LVLREQ_PROBE);
  wire read_fire = eng_fire && (eng_req_cmd == `BW_LVLREQ_READ);
  wire write_fire = eng_fire && (eng_req_cmd == `BW_LVLREQ_WRITE);
  wire lookup_fire = scan_fire || walk_buy_fire || walk_sell_fire || probe_fire;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_turn_sell_reg <= 1'b0;
    end else if (walk_buy_fire) begin
      walk_turn_sell_reg <= 1'b1;
    end else if (walk_sell_fire) begin
      walk_turn_sell_reg <= 1'b0;
    end
  end

  // Select the key of this cycle's lookup
  reg [`BW_INSTR_W-1:0] key_instr;
  reg [`BW_TICK_W-1:0] key_tick;
  reg key_side;
  reg [SRC_W-1:0] key_src;

  always @* begin
    key_instr = eng_req_instrument;
    key_tick  = eng_req_tick;
    key_side  = `BW_SIDE_BUY;
    key_src   = read_fire ? SRC_READ : SRC_PROBE;
    if (scan_fire) begin
      key_instr = scan_req_instrument;
      key_tick  = scan_req_tick;
      key_src   = SRC_SCAN;
    end else if (walk_buy_fire) begin
      key_instr = walk_buy_req_instrument;
      key_tick  = walk_buy_req_tick;
      key_side  = walk_buy_req_side;
      key_src   = SRC_WALK_BUY;
    end else if (walk_sell_fire) begin
      key_instr = walk_sell_req_instrument;
      key_tick  = walk_sell_req_tick;
      key_side  = walk_sell_req_side;
      key_src   = SRC_WALK_SELL;
    end
  end

  wire [LVL_BUCKET_W-1:0] bucket0;
  wire [LVL_BUCKET_W-1:0] bucket1;

  bw_lvl_hash #(
      .BUCKET_W(LVL_BUCKET_W)
  ) u_hash (
      .instrument(key_instr),
      .tick      (key_tick),
      .bucket0   (bucket0),
      .bucket1   (bucket1)
  );

  // Decode the engine location
  wire loc_stash = eng_req_location[`BW_LVL_LOC_STASH];
  wire [RAM_IDX_W-1:0] loc_ram = {
    eng_req_location[`BW_LVL_LOC_TABLE], eng_req_location[`BW_LVL_LOC_WAY]
  };
  wire [LOC_BUCKET_W-1:0] loc_bucket_field = eng_req_location[`BW_LVL_LOC_BUCKET];
  wire [LVL_BUCKET_W-1:0] loc_bucket = loc_bucket_field[LVL_BUCKET_W-1:0];
  wire [STASH_IDX_W-1:0] loc_stash_index = eng_req_location[STASH_IDX_W-1:0];

  // Way RAMs, table 0 in ways 0-3 and table 1 in ways 4-7
  wire [NUM_RAMS*ENTRY_W-1:0] ram_rdata;
  wire [ENTRY_W-1:0] ram_wdata = init_busy ? {ENTRY_W{1'b0}} : eng_req_entry;

  genvar g;
  generate
    for (g = 0; g < NUM_RAMS; g = g + 1) begin : g_way
      wire selected = !loc_stash && (loc_ram == g[RAM_IDX_W-1:0]);
      wire ram_en = init_busy || lookup_fire || ((read_fire || write_fire) && selected);
      wire ram_we = init_busy || (write_fire && selected);
      wire [LVL_BUCKET_W-1:0] lookup_bucket = (g < NUM_WAYS) ? bucket0 : bucket1;
      wire [LVL_BUCKET_W-1:0] ram_addr = init_busy ? init_addr_reg :
                                         lookup_fire ? lookup_bucket : loc_bucket;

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
  wire stash_write = write_fire && loc_stash;

  always @* begin
    for (i = 0; i < STASH_DEPTH; i = i + 1) begin
      stash_valid[i] = stash_reg[i][`BW_LVL_VALID];
    end
    stash_valid_next = stash_valid;
    if (stash_write) stash_valid_next[loc_stash_index] = eng_req_entry[`BW_LVL_VALID];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < STASH_DEPTH; i = i + 1) begin
        stash_reg[i] <= {ENTRY_W{1'b0}};
      end
      stash_used_reg <= {STASH_COUNT_W{1'b0}};
    end else begin
      if (stash_write) stash_reg[loc_stash_index] <= eng_req_entry;
      stash_used_reg <= count_ones(stash_valid_next);
    end
  end

  assign stash_used = stash_used_reg;

  // Count live levels
  reg [LIVE_W-1:0] levels_live_reg;
  wire live_add = write_fire && eng_req_create && eng_req_entry[`BW_LVL_VALID];
  wire live_remove = write_fire && !eng_req_create && !eng_req_entry[`BW_LVL_VALID];
  wire table_full = (levels_live_reg >= NUM_LEVELS[LIVE_W-1:0]);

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

  // Carry the request while the RAMs read
  reg s1_valid_reg;
  reg [SRC_W-1:0] s1_src_reg;
  reg [`BW_INSTR_W-1:0] s1_instr_reg;
  reg [`BW_TICK_W-1:0] s1_tick_reg;
  reg s1_side_reg;
  reg [LVL_BUCKET_W-1:0] s1_bucket0_reg;
  reg [LVL_BUCKET_W-1:0] s1_bucket1_reg;
  reg s1_full_reg;
  reg [LOC_W-1:0] s1_loc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= lookup_fire || read_fire;
    end
  end

  always @(posedge clk) begin
    if (lookup_fire || read_fire) begin
      s1_src_reg     <= key_src;
      s1_instr_reg   <= key_instr;
      s1_tick_reg    <= key_tick;
      s1_side_reg    <= key_side;
      s1_bucket0_reg <= bucket0;
      s1_bucket1_reg <= bucket1;
      s1_full_reg    <= table_full;
      s1_loc_reg     <= eng_req_location;
    end
  end

  // Match the stash against the key
  reg [STASH_DEPTH-1:0] stash_hit_buy;
  reg [STASH_DEPTH-1:0] stash_hit_sell;
  reg [ENTRY_W-1:0] stash_buy_entry;
  reg [ENTRY_W-1:0] stash_sell_entry;

  always @* begin
    for (i = 0; i < STASH_DEPTH; i = i + 1) begin
      stash_hit_buy[i] = stash_reg[i][`BW_LVL_VALID] &&
                         (stash_reg[i][`BW_LVL_INSTR] == s1_instr_reg) &&
                         (stash_reg[i][`BW_LVL_TICK] == s1_tick_reg) &&
                         (stash_reg[i][`BW_LVL_SIDE] == `BW_SIDE_BUY);
      stash_hit_sell[i] = stash_reg[i][`BW_LVL_VALID] &&
                          (stash_reg[i][`BW_LVL_INSTR] == s1_instr_reg) &&
                          (stash_reg[i][`BW_LVL_TICK] == s1_tick_reg) &&
                          (stash_reg[i][`BW_LVL_SIDE] == `BW_SIDE_SELL);
    end
    stash_buy_entry  = {ENTRY_W{1'b0}};
    stash_sell_entry = {ENTRY_W{1'b0}};
    for (i = STASH_DEPTH - 1; i >= 0; i = i - 1) begin
      if (stash_hit_buy[i]) stash_buy_entry = stash_reg[i];
      if (stash_hit_sell[i]) stash_sell_entry = stash_reg[i];
    end
  end

  // Register the RAM data
  reg s2_valid_reg;
  reg [SRC_W-1:0] s2_src_reg;
  reg [`BW_INSTR_W-1:0] s2_instr_reg;
  reg [`BW_TICK_W-1:0] s2_tick_reg;
  reg s2_side_reg;
  reg [LVL_BUCKET_W-1:0] s2_bucket0_reg;
  reg [LVL_BUCKET_W-1:0] s2_bucket1_reg;
  reg s2_full_reg;
  reg [LOC_W-1:0] s2_loc_reg;
  reg [NUM_RAMS*ENTRY_W-1:0] s2_way_entry_reg;
  reg s2_stash_buy_hit_reg;
  reg s2_stash_sell_hit_reg;
  reg [STASH_IDX_W-1:0] s2_stash_buy_index_reg;
  reg [STASH_IDX_W-1:0] s2_stash_sell_index_reg;
  reg [ENTRY_W-1:0] s2_stash_buy_entry_reg;
  reg [ENTRY_W-1:0] s2_stash_sell_entry_reg;
  reg [ENTRY_W-1:0] s2_stash_read_entry_reg;
  reg [STASH_DEPTH-1:0] s2_stash_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_src_reg              <= s1_src_reg;
      s2_instr_reg            <= s1_instr_reg;
      s2_tick_reg             <= s1_tick_reg;
      s2_side_reg             <= s1_side_reg;
      s2_bucket0_reg          <= s1_bucket0_reg;
      s2_bucket1_reg          <= s1_bucket1_reg;
      s2_full_reg             <= s1_full_reg;
      s2_loc_reg              <= s1_loc_reg;
      s2_way_entry_reg        <= ram_rdata;
      s2_stash_buy_hit_reg    <= |stash_hit_buy;
      s2_stash_sell_hit_reg   <= |stash_hit_sell;
      s2_stash_buy_index_reg  <= lowest_index(stash_hit_buy);
      s2_stash_sell_index_reg <= lowest_index(stash_hit_sell);
      s2_stash_buy_entry_reg  <= stash_buy_entry;
      s2_stash_sell_entry_reg <= stash_sell_entry;
      s2_stash_read_entry_reg <= stash_reg[s1_loc_reg[STASH_IDX_W-1:0]];
      s2_stash_valid_reg      <= stash_valid;
    end
  end

  // Match the ways and pick both sides
  reg [NUM_RAMS-1:0] way_valid;
  reg [NUM_RAMS-1:0] way_hit_buy;
  reg [NUM_RAMS-1:0] way_hit_sell;
  reg [ENTRY_KEY_W-1:0] way_key;
  reg buy_found;
  reg [LOC_W-1:0] buy_location;
  reg [ENTRY_W-1:0] buy_entry;
  reg sell_found;
  reg [LOC_W-1:0] sell_location;
  reg [ENTRY_W-1:0] sell_entry;

  always @* begin
    for (i = 0; i < NUM_RAMS; i = i + 1) begin
      way_key = s2_way_entry_reg[i*ENTRY_W+:ENTRY_KEY_W];
      way_valid[i] = way_key[`BW_LVL_VALID];
      way_hit_buy[i] = way_key[`BW_LVL_VALID] && (way_key[`BW_LVL_INSTR] == s2_instr_reg) &&
                       (way_key[`BW_LVL_TICK] == s2_tick_reg) &&
                       (way_key[`BW_LVL_SIDE] == `BW_SIDE_BUY);
      way_hit_sell[i] = way_key[`BW_LVL_VALID] && (way_key[`BW_LVL_INSTR] == s2_instr_reg) &&
                        (way_key[`BW_LVL_TICK] == s2_tick_reg) &&
                        (way_key[`BW_LVL_SIDE] == `BW_SIDE_SELL);
    end

    buy_found = s2_stash_buy_hit_reg;
    buy_entry = s2_stash_buy_entry_reg;
    buy_location = s2_stash_buy_hit_reg ? stash_location(s2_stash_buy_index_reg) : {LOC_W{1'b0}};
    sell_found = s2_stash_sell_hit_reg;
    sell_entry = s2_stash_sell_entry_reg;
    sell_location = s2_stash_sell_hit_reg ? stash_location(s2_stash_sell_index_reg) : {LOC_W{1'b0}};
    for (i = NUM_RAMS - 1; i >= 0; i = i - 1) begin
      if (way_hit_buy[i]) begin
        buy_found = 1'b1;
        buy_entry = s2_way_entry_reg[i*ENTRY_W+:ENTRY_W];
        buy_location = way_location(
            i >= NUM_WAYS, (i >= NUM_WAYS) ? s2_bucket1_reg : s2_bucket0_reg, i[WAY_W-1:0]);
      end
      if (way_hit_sell[i]) begin
        sell_found = 1'b1;
        sell_entry = s2_way_entry_reg[i*ENTRY_W+:ENTRY_W];
        sell_location = way_location(
            i >= NUM_WAYS, (i >= NUM_WAYS) ? s2_bucket1_reg : s2_bucket0_reg, i[WAY_W-1:0]);
      end
    end
  end

  // Pick the slot a new level would take
  reg [WAY_COUNT_W-1:0] used0;
  reg [WAY_COUNT_W-1:0] used1;
  reg use_table1;
  reg [NUM_WAYS-1:0] free_ways;
  reg [WAY_W-1:0] free_way;
  reg free_valid;
  reg [LOC_W-1:0] free_location;

  always @* begin
    used0 = {WAY_COUNT_W{1'b0}};
    used1 = {WAY_COUNT_W{1'b0}};
    for (i = 0; i < NUM_WAYS; i = i + 1) begin
      used0 = used0 + {{(WAY_COUNT_W - 1) {1'b0}}, way_valid[i]};
      used1 = used1 + {{(WAY_COUNT_W - 1) {1'b0}}, way_valid[NUM_WAYS+i]};
    end
    use_table1 = (used1 < used0);
    free_ways  = use_table1 ? ~way_valid[NUM_RAMS-1:NUM_WAYS] : ~way_valid[NUM_WAYS-1:0];
    free_way   = {WAY_W{1'b0}};
    for (i = NUM_WAYS - 1; i >= 0; i = i - 1) begin
      if (free_ways[i]) free_way = i[WAY_W-1:0];
    end
    if (|free_ways) begin
      free_valid = !s2_full_reg;
      free_location =
          way_location(use_table1, use_table1 ? s2_bucket1_reg : s2_bucket0_reg, free_way);
    end else begin
      free_valid = !s2_full_reg && !(&s2_stash_valid_reg);
      free_location = stash_location(lowest_index(~s2_stash_valid_reg));
    end
  end

  // Pick the entry for a walker or a read
  wire s2_loc_stash = s2_loc_reg[`BW_LVL_LOC_STASH];
  wire [RAM_IDX_W-1:0] s2_loc_ram = {s2_loc_reg[`BW_LVL_LOC_TABLE], s2_loc_reg[`BW_LVL_LOC_WAY]};
  wire s2_is_read = (s2_src_reg == SRC_READ);
  wire [ENTRY_W-1:0] read_entry = s2_loc_stash ? s2_stash_read_entry_reg :
                                  s2_way_entry_reg[s2_loc_ram*ENTRY_W+:ENTRY_W];
  wire one_found = s2_is_read || (s2_side_reg ? sell_found : buy_found);
  wire [LOC_W-1:0] one_location = s2_is_read ? s2_loc_reg :
                                  s2_side_reg ? sell_location : buy_location;
  wire [ENTRY_W-1:0] one_entry = s2_is_read ? read_entry : s2_side_reg ? sell_entry : buy_entry;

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
  reg res_free_valid_reg;
  reg [LOC_W-1:0] res_free_location_reg;
  reg res_one_found_reg;
  reg [LOC_W-1:0] res_one_location_reg;
  reg [ENTRY_W-1:0] res_one_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_rsp_valid_reg       <= 1'b0;
      scan_rsp_valid_reg      <= 1'b0;
      walk_buy_rsp_valid_reg  <= 1'b0;
      walk_sell_rsp_valid_reg <= 1'b0;
    end else begin
      eng_rsp_valid_reg <= s2_valid_reg && ((s2_src_reg == SRC_PROBE) || (s2_src_reg == SRC_READ));
      scan_rsp_valid_reg <= s2_valid_reg && (s2_src_reg == SRC_SCAN);
      walk_buy_rsp_valid_reg <= s2_valid_reg && (s2_src_reg == SRC_WALK_BUY);
      walk_sell_rsp_valid_reg <= s2_valid_reg && (s2_src_reg == SRC_WALK_SELL);
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      res_buy_found_reg     <= buy_found;
      res_buy_location_reg  <= buy_location;
      res_buy_entry_reg     <= buy_entry;
      res_sell_found_reg    <= sell_found;
      res_sell_location_reg <= sell_location;
      res_sell_entry_reg    <= sell_entry;
      res_free_valid_reg    <= free_valid;
      res_free_location_reg <= free_location;
      res_one_found_reg     <= one_found;
      res_one_location_reg  <= one_location;
      res_one_entry_reg     <= one_entry;
    end
  end

  assign eng_rsp_valid          = eng_rsp_valid_reg;
  assign eng_rsp_buy_found      = res_buy_found_reg;
  assign eng_rsp_buy_location   = res_buy_location_reg;
  assign eng_rsp_buy_entry      = res_buy_entry_reg;
  assign eng_rsp_sell_found     = res_sell_found_reg;
  assign eng_rsp_sell_location  = res_sell_location_reg;
  assign eng_rsp_sell_entry     = res_sell_entry_reg;
  assign eng_rsp_free_valid     = res_free_valid_reg;
  assign eng_rsp_free_location  = res_free_location_reg;
  assign eng_rsp_read_entry     = res_one_entry_reg;

  assign scan_rsp_valid         = scan_rsp_valid_reg;
  assign scan_rsp_buy_found     = res_buy_found_reg;
  assign scan_rsp_buy_qty       = res_buy_entry_reg[`BW_LVL_QTY];
  assign scan_rsp_buy_head      = res_buy_entry_reg[`BW_LVL_HEAD];
  assign scan_rsp_sell_found    = res_sell_found_reg;
  assign scan_rsp_sell_qty      = res_sell_entry_reg[`BW_LVL_QTY];
  assign scan_rsp_sell_head     = res_sell_entry_reg[`BW_LVL_HEAD];

  assign walk_buy_rsp_valid     = walk_buy_rsp_valid_reg;
  assign walk_buy_rsp_found     = res_one_found_reg;
  assign walk_buy_rsp_location  = res_one_location_reg;
  assign walk_buy_rsp_entry     = res_one_entry_reg;
  assign walk_sell_rsp_valid    = walk_sell_rsp_valid_reg;
  assign walk_sell_rsp_found    = res_one_found_reg;
  assign walk_sell_rsp_location = res_one_location_reg;
  assign walk_sell_rsp_entry    = res_one_entry_reg;

endmodule
