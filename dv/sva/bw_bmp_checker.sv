// Bitmap checker

`include "bw_defs.vh"

module bw_bmp_checker #(
    parameter integer LONE_DEPTH = 64,
    parameter integer LONE_KEY_W = 14,
    parameter integer ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic eng_req_valid,
    input logic eng_req_ready,
    input logic scan_req_valid,
    input logic scan_req_low,
    input logic scan_rsp_valid,
    input logic walk_buy_req_valid,
    input logic walk_buy_req_ready,
    input logic walk_buy_rsp_valid,
    input logic walk_buy_rsp_found,
    input logic walk_buy_busy,
    input logic walk_buy_blocks,
    input logic walk_buy_grant,
    input logic walk_buy_eval_next,
    input logic walk_buy_word_empty,
    input logic walk_buy_held_cached,
    input logic walk_buy_held_agrees,
    input logic walk_buy_found_cached,
    input logic walk_buy_found_set,
    input logic walk_buy_main_read,
    input logic walk_buy_next_cached,
    input logic walk_buy_next_agrees,
    input logic walk_buy_ahead_grant,
    input logic walk_buy_ahead_beyond,
    input logic walk_buy_held,
    input logic [`BW_INSTR_W+`BW_BMP_PLANE_W:0] walk_buy_search,
    input logic walk_buy_change_clear,
    input logic walk_buy_fast,
    input logic walk_buy_fire_same,
    input logic walk_buy_fire_behind,
    input logic walk_buy_answer_held,
    input logic walk_buy_answer_beyond,
    input logic walk_buy_held_checked,
    input logic walk_buy_held_matches,
    input logic walk_buy_next_checked,
    input logic walk_buy_next_matches,
    input logic walk_sell_req_valid,
    input logic walk_sell_req_ready,
    input logic walk_sell_rsp_valid,
    input logic walk_sell_rsp_found,
    input logic walk_sell_busy,
    input logic walk_sell_blocks,
    input logic walk_sell_grant,
    input logic walk_sell_eval_next,
    input logic walk_sell_word_empty,
    input logic walk_sell_held_cached,
    input logic walk_sell_held_agrees,
    input logic walk_sell_found_cached,
    input logic walk_sell_found_set,
    input logic walk_sell_main_read,
    input logic walk_sell_next_cached,
    input logic walk_sell_next_agrees,
    input logic walk_sell_ahead_grant,
    input logic walk_sell_ahead_beyond,
    input logic walk_sell_held,
    input logic [`BW_INSTR_W+`BW_BMP_PLANE_W:0] walk_sell_search,
    input logic walk_sell_change_clear,
    input logic walk_sell_fast,
    input logic walk_sell_fire_same,
    input logic walk_sell_fire_behind,
    input logic walk_sell_answer_held,
    input logic walk_sell_answer_beyond,
    input logic walk_sell_held_checked,
    input logic walk_sell_held_matches,
    input logic walk_sell_next_checked,
    input logic walk_sell_next_matches,
    input logic [3:0] ram_reads,
    input logic scan_data_valid,
    input logic fill_pending,
    input logic cache_valid,
    input logic wb_valid,
    input logic addresses_match,
    input logic [`BW_BMP_PLANES-1:0] cache_sums,
    input logic [`BW_BMP_PLANES-1:0] cache_occupied,
    input logic eng_lone,
    input logic eng_lone_occupied,
    input logic [LONE_DEPTH-1:0] lone_valid,
    input logic [LONE_KEY_W-1:0] lone_key[0:LONE_DEPTH-1],
    input logic [`BW_TICK_W-`BW_ROW_W-1:0] lone_bit[0:LONE_DEPTH-1],
    input logic cache_settled,
    input logic [ADDR_W-1:0] eng_addr,
    input logic [`BW_BMP_ROW_DATA_W-1:0] eng_row_onehot,
    input logic apply_valid,
    input logic [`BW_BMP_ROW_DATA_W-1:0] apply_changed,
    input logic [`BW_BMP_ROW_DATA_W-1:0] apply_onehot,
    input logic eng_hit,
    input logic eng_fill,
    input logic [`BW_BMP_PLANE_W-1:0] eng_plane,
    input logic [ADDR_W-1:0] cache_addr,
    input logic [`BW_BMP_ROW_DATA_W-1:0] cache_data,
    input logic [`BW_BMP_PLANES-1:0] cache_dirty,
    input logic [`BW_BMP_ROW_DATA_W-1:0] wb_data,
    input logic ram_read,
    input logic ram_write,
    input logic [ADDR_W-1:0] ram_addr,
    input logic [`BW_BMP_ROW_DATA_W-1:0] ram_wdata,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [`BW_BMP_PLANES-1:0] rd_occupied,
    input logic [`BW_BMP_ROW_DATA_W-1:0] ram_masked,
    input logic [`BW_BMP_ROW_DATA_W-1:0] row_forward
);

  localparam integer WORD_BITS = `BW_WORD_BITS;
  localparam integer PLANES = `BW_BMP_PLANES;

  wire eng_fire = eng_req_valid && eng_req_ready;
  wire walk_buy_fire = walk_buy_req_valid && walk_buy_req_ready;
  wire walk_sell_fire = walk_sell_req_valid && walk_sell_req_ready;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing is taken before initialization
  a_no_request_before_init :
  assert property (!init_done |-> !eng_fire && !walk_buy_fire && !walk_sell_fire);
  a_no_scan_before_init :
  assert property (scan_req_valid |-> init_done);

  // A reset drops a pending write-back, so the RAM is written only after initialization
  a_no_write_before_init :
  assert property (!init_done |-> !wb_valid);

  // Engine changes wait for scans and walker searches
  a_scan_priority :
  assert property (scan_req_valid && !scan_req_low |-> !eng_req_ready);
  a_low_scan_last :
  assert property (scan_req_valid && scan_req_low |-> !eng_req_valid && !walk_buy_req_valid && !walk_sell_req_valid);
  a_walker_priority :
  assert property ((walk_buy_req_valid && !walk_buy_change_clear ||
                    walk_sell_req_valid && !walk_sell_change_clear || walk_buy_blocks ||
                    walk_sell_blocks) |-> !eng_req_ready);

  // A change that meets a continued search lies behind the tick that search continues from
  a_walk_buy_behind :
  assert property (eng_fire && walk_buy_fire && walk_buy_fast |-> walk_buy_change_clear);
  a_walk_sell_behind :
  assert property (eng_fire && walk_sell_fire && walk_sell_fast |-> walk_sell_change_clear);
  a_one_walker_read :
  assert property (!(walk_buy_grant && walk_sell_grant));

  // Check a change taken beside a new search of the same plane against the ports alone
  a_walk_buy_beside :
  assert property (eng_fire && walk_buy_fire && walk_buy_fire_same |-> walk_buy_fire_behind);
  a_walk_sell_beside :
  assert property (eng_fire && walk_sell_fire && walk_sell_fire_same |-> walk_sell_fire_behind);

  // Grant the single-port RAM to one read a cycle: scan, either walker or the engine's fill
  a_one_ram_read :
  assert property ($onehot0(ram_reads));

  // Scan row port answers in exactly two cycles
  a_scan_latency :
  assert property (scan_req_valid |-> ##2 scan_rsp_valid);
  a_scan_response :
  assert property (scan_rsp_valid |-> $past(scan_req_valid, 2));

  // One response per accepted search, in the next cycle for a continued one and after the
  // walker's own states otherwise
  logic buy_open;
  logic sell_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      buy_open  <= 1'b0;
      sell_open <= 1'b0;
    end else begin
      buy_open  <= walk_buy_fire || (buy_open && !walk_buy_rsp_valid);
      sell_open <= walk_sell_fire || (sell_open && !walk_sell_rsp_valid);
    end
  end

  a_walk_buy_busy :
  assert property (walk_buy_fire |=> walk_buy_busy || walk_buy_rsp_valid);
  a_walk_buy_response :
  assert property (walk_buy_rsp_valid |-> buy_open && !walk_buy_busy);
  a_walk_buy_one :
  assert property (walk_buy_fire |-> !buy_open || walk_buy_rsp_valid);
  a_walk_sell_busy :
  assert property (walk_sell_fire |=> walk_sell_busy || walk_sell_rsp_valid);
  a_walk_sell_response :
  assert property (walk_sell_rsp_valid |-> sell_open && !walk_sell_busy);
  a_walk_sell_one :
  assert property (walk_sell_fire |-> !sell_open || walk_sell_rsp_valid);

  // Count row reads per search: the start row and at most one more, besides the rows read
  // ahead
  logic [1:0] buy_reads;
  logic [1:0] sell_reads;

  always @(posedge clk) begin
    if (!rst_n || walk_buy_fire) buy_reads <= 2'd0;
    else if (walk_buy_grant && walk_buy_main_read && buy_reads != 2'd3)
      buy_reads <= buy_reads + 2'd1;
    if (!rst_n || walk_sell_fire) sell_reads <= 2'd0;
    else if (walk_sell_grant && walk_sell_main_read && sell_reads != 2'd3)
      sell_reads <= sell_reads + 2'd1;
  end

  a_walk_buy_reads :
  assert property (buy_reads <= 2'd2);
  a_walk_sell_reads :
  assert property (sell_reads <= 2'd2);

  // A row chosen from the summary is never empty
  a_walk_buy_summary :
  assert property (walk_buy_eval_next |-> !walk_buy_word_empty);
  a_walk_sell_summary :
  assert property (walk_sell_eval_next |-> !walk_sell_word_empty);

  // A row held by a walker matches the cached copy of that row
  a_walk_buy_held :
  assert property (walk_buy_held_cached |-> walk_buy_held_agrees);
  a_walk_sell_held :
  assert property (walk_sell_held_cached |-> walk_sell_held_agrees);

  // A row read ahead matches the cached copy of that row, and is never empty when answered from
  a_walk_buy_next :
  assert property (walk_buy_next_cached |-> walk_buy_next_agrees);
  a_walk_sell_next :
  assert property (walk_sell_next_cached |-> walk_sell_next_agrees);

  // A row read ahead lies beyond the held row while the walker keeps its search
  a_walk_buy_ahead :
  assert property (walk_buy_ahead_grant && walk_buy_held && $stable(
      walk_buy_search
  ) |-> walk_buy_ahead_beyond);
  a_walk_sell_ahead :
  assert property (walk_sell_ahead_grant && walk_sell_held && $stable(
      walk_sell_search
  ) |-> walk_sell_ahead_beyond);

  // A found tick lies beyond the start, in the row the walker then holds, and is set there
  a_walk_buy_answer :
  assert property (walk_buy_rsp_valid && walk_buy_rsp_found |-> walk_buy_answer_held && walk_buy_answer_beyond);
  a_walk_sell_answer :
  assert property (walk_sell_rsp_valid && walk_sell_rsp_found |-> walk_sell_answer_held && walk_sell_answer_beyond);

  // A held row and a row read ahead are empty exactly when the summary says so, outside a fill
  // of the walker's own plane
  a_walk_buy_held_summary :
  assert property (walk_buy_held_checked |-> walk_buy_held_matches);
  a_walk_sell_held_summary :
  assert property (walk_sell_held_checked |-> walk_sell_held_matches);
  a_walk_buy_next_summary :
  assert property (walk_buy_next_checked |-> walk_buy_next_matches);
  a_walk_sell_next_summary :
  assert property (walk_sell_next_checked |-> walk_sell_next_matches);

  // Row data never arrives while a fill is pending
  a_scan_data_no_fill :
  assert property (scan_data_valid |-> !fill_pending);

  // Cache, write-back buffer and summary agree, plane by plane
  a_fill_not_cached :
  assert property (fill_pending |-> !cache_valid);
  a_distinct_rows :
  assert property (cache_valid && wb_valid |-> !addresses_match);
  a_cache_summary :
  assert property (cache_valid |-> cache_sums == cache_occupied);

  // A word noted with one set bit holds exactly that bit while it is cached, and a clear in
  // the summary alone empties an occupied word
  logic [LONE_DEPTH-1:0] lone_cached;
  logic [LONE_DEPTH-1:0] lone_agrees;

  always_comb begin
    for (int k = 0; k < LONE_DEPTH; k++) begin
      lone_cached[k] = cache_settled && (lone_key[k][LONE_KEY_W-1:2] == cache_addr);
      lone_agrees[k] = cache_data[lone_key[k][1:0]*`BW_WORD_BITS+:`BW_WORD_BITS] ==
          (`BW_WORD_BITS'(1) << lone_bit[k]);
    end
  end

  a_lone_exact :
  assert property ((lone_valid & lone_cached & ~lone_agrees) == '0);
  a_lone_occupied :
  assert property (eng_lone |-> eng_lone_occupied);

  // A change alters exactly its own bit, never another plane
  a_plane_change :
  assert property (apply_valid |-> (apply_changed & ~apply_onehot) == '0);

  // Record the planes the engine changed since the cached row was taken, the row it last let
  // go, and the kind of each RAM read
  logic [PLANES-1:0] changed;
  logic evicted_valid;
  logic [ADDR_W-1:0] evicted_addr;
  logic [`BW_BMP_ROW_DATA_W-1:0] evicted_data;
  logic read_arrives;
  logic whole_read;
  wire eng_cached = eng_fire && !eng_lone;
  wire eviction = eng_cached && !eng_hit && cache_valid;
  wire [PLANES-1:0] eng_onehot = PLANES'(1) << eng_plane;
  wire writeback_owed = |(changed & cache_occupied);

  always @(posedge clk) begin
    if (!rst_n) begin
      changed <= '0;
      evicted_valid <= 1'b0;
      read_arrives <= 1'b0;
    end else begin
      if (eng_cached) changed <= (eng_hit ? changed : '0) | eng_onehot;
      if (eviction) evicted_valid <= 1'b1;
      read_arrives <= ram_read;
    end
  end

  always @(posedge clk) begin
    if (eviction) begin
      evicted_addr <= cache_addr;
      evicted_data <= cache_data;
    end else if (eng_lone && eng_addr == evicted_addr) begin
      evicted_data <= evicted_data & ~eng_row_onehot;
    end
    if (ram_read) whole_read <= scan_req_valid || eng_fill;
  end

  // Expand the occupancy taken with a read to a mask over the row
  logic [`BW_BMP_ROW_DATA_W-1:0] read_mask;

  always_comb begin
    for (int p = 0; p < PLANES; p++)
    read_mask[p*WORD_BITS+:WORD_BITS] = {WORD_BITS{rd_occupied[p]}};
  end

  logic [`BW_BMP_ROW_DATA_W-1:0] clean_mask;

  always_comb begin
    for (int p = 0; p < PLANES; p++)
    clean_mask[p*WORD_BITS+:WORD_BITS] = {WORD_BITS{rd_occupied[p] && !cache_dirty[p]}};
  end

  // The unit marks exactly the planes the engine changed in its row
  a_dirty_planes :
  assert property (cache_valid && !fill_pending |-> cache_dirty == changed);

  // A row is written back on eviction exactly when a changed plane still holds a bit, and
  // the RAM is written with the row as it was cached
  a_writeback_owed :
  assert property (eviction && writeback_owed |=> wb_valid && wb_data == $past(cache_data));
  a_writeback_skipped :
  assert property (eviction && !writeback_owed |=> !wb_valid);
  a_ram_write_row :
  assert property (ram_write |-> evicted_valid && ram_addr == evicted_addr && ram_wdata == evicted_data);

  // A plane the engine has not changed reads from the RAM as the cache holds it, so the
  // RAM needs no copy of a changed plane once that plane is empty
  a_clean_planes :
  assert property (read_arrives && cache_valid && rd_addr == cache_addr |->
                   ((ram_masked ^ cache_data) & clean_mask) == '0);

  // A read of the row last let go returns that row, whether written back or dropped; the
  // scan and a fill see every plane, a walker its own
  a_evicted_row :
  assert property (read_arrives && evicted_valid && rd_addr == evicted_addr &&
                   !(cache_valid && cache_addr == evicted_addr) |->
                   ((row_forward ^ evicted_data) & read_mask) == '0 &&
                   (!whole_read || row_forward == evicted_data));

  // A tick found in a cached row is set in the walker's own plane
  a_walk_buy_plane :
  assert property (walk_buy_rsp_valid && walk_buy_found_cached |-> walk_buy_found_set);
  a_walk_sell_plane :
  assert property (walk_sell_rsp_valid && walk_sell_found_cached |-> walk_sell_found_set);

endmodule

bind bw_bmp bw_bmp_checker #(
    .LONE_DEPTH(LONE_DEPTH),
    .LONE_KEY_W(LONE_KEY_W),
    .ADDR_W(ADDR_W)
) u_bmp_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .eng_req_valid(eng_req_valid),
    .eng_req_ready(eng_req_ready),
    .scan_req_valid(scan_fire),
    .scan_req_low(scan_req_low),
    .scan_rsp_valid(scan_rsp_valid),
    .walk_buy_req_valid(walk_buy_req_valid),
    .walk_buy_req_ready(walk_buy_req_ready),
    .walk_buy_rsp_valid(walk_buy_rsp_valid),
    .walk_buy_rsp_found(walk_buy_rsp_found),
    .walk_buy_busy(u_walk_buy.busy),
    .walk_buy_blocks(walk_buy_blocks),
    .walk_buy_grant(walk_buy_grant),
    .walk_buy_eval_next(u_walk_buy.state_reg == u_walk_buy.ST_EVAL_NEXT),
    .walk_buy_word_empty(u_walk_buy.word_reg == '0),
    .walk_buy_held_cached(u_walk_buy.held_valid_reg && cache_valid_reg && !fill_pending_reg &&
                          (cache_addr_reg == {u_walk_buy.instr_reg[INDEX_W-1:0], u_walk_buy.row_reg})),
    .walk_buy_held_agrees(u_walk_buy.word_reg == plane_word(cache_data_reg, u_walk_buy.plane_reg)),
    .walk_buy_found_cached(walk_buy_rsp_found && cache_valid_reg && !fill_pending_reg &&
                           (cache_addr_reg == {u_walk_buy.instr_reg[INDEX_W-1:0],
                                               walk_buy_rsp_tick[`BW_TICK_W-1:BIT_W]})),
    .walk_buy_found_set(cache_data_reg[{u_walk_buy.plane_reg, walk_buy_rsp_tick[BIT_W-1:0]}]),
    .walk_buy_main_read(u_walk_buy.main_read),
    .walk_buy_next_cached(u_walk_buy.next_valid_reg && cache_valid_reg && !fill_pending_reg &&
                          (cache_addr_reg == {u_walk_buy.instr_reg[INDEX_W-1:0], u_walk_buy.next_row_reg})),
    .walk_buy_next_agrees(u_walk_buy.next_word_reg == plane_word(
        cache_data_reg, u_walk_buy.plane_reg
    )),
    .walk_buy_ahead_grant(u_walk_buy.ahead_grant),
    .walk_buy_ahead_beyond(u_walk_buy.down_reg ? (u_walk_buy.ahead_row_reg < u_walk_buy.row_reg) :
                              (u_walk_buy.ahead_row_reg > u_walk_buy.row_reg)),
    .walk_buy_held(u_walk_buy.held_valid_reg),
    .walk_buy_search({u_walk_buy.instr_reg, u_walk_buy.plane_reg, u_walk_buy.down_reg}),
    .walk_buy_change_clear(walk_buy_change_clear),
    .walk_buy_fast(u_walk_buy.fast),
    .walk_buy_fire_same((eng_req_instrument == walk_buy_req_instrument) &&
                          (eng_plane == {walk_buy_req_io, walk_buy_req_side})),
    .walk_buy_fire_behind(walk_buy_req_down ? (eng_req_tick > walk_buy_req_tick) :
                            (eng_req_tick < walk_buy_req_tick)),
    .walk_buy_answer_held(u_walk_buy.held_valid_reg &&
                            (u_walk_buy.row_reg == walk_buy_rsp_tick[`BW_TICK_W-1:BIT_W]) &&
                            u_walk_buy.word_reg[walk_buy_rsp_tick[BIT_W-1:0]]),
    .walk_buy_answer_beyond(u_walk_buy.down_reg ? (walk_buy_rsp_tick <= u_walk_buy.start_tick_reg) :
                              (walk_buy_rsp_tick >= u_walk_buy.start_tick_reg)),
    .walk_buy_held_checked(u_walk_buy.held_valid_reg && !walk_buy_stale),
    .walk_buy_held_matches((|u_walk_buy.word_reg) == walk_buy_summary[u_walk_buy.row_reg]),
    .walk_buy_next_checked(u_walk_buy.next_valid_reg && !walk_buy_stale),
    .walk_buy_next_matches((|u_walk_buy.next_word_reg) == walk_buy_summary[u_walk_buy.next_row_reg]),
    .walk_sell_req_valid(walk_sell_req_valid),
    .walk_sell_req_ready(walk_sell_req_ready),
    .walk_sell_rsp_valid(walk_sell_rsp_valid),
    .walk_sell_rsp_found(walk_sell_rsp_found),
    .walk_sell_busy(u_walk_sell.busy),
    .walk_sell_blocks(walk_sell_blocks),
    .walk_sell_grant(walk_sell_grant),
    .walk_sell_eval_next(u_walk_sell.state_reg == u_walk_sell.ST_EVAL_NEXT),
    .walk_sell_word_empty(u_walk_sell.word_reg == '0),
    .walk_sell_held_cached(u_walk_sell.held_valid_reg && cache_valid_reg && !fill_pending_reg &&
                          (cache_addr_reg == {u_walk_sell.instr_reg[INDEX_W-1:0], u_walk_sell.row_reg})),
    .walk_sell_held_agrees(u_walk_sell.word_reg == plane_word(
        cache_data_reg, u_walk_sell.plane_reg
    )),
    .walk_sell_found_cached(walk_sell_rsp_found && cache_valid_reg && !fill_pending_reg &&
                            (cache_addr_reg == {u_walk_sell.instr_reg[INDEX_W-1:0],
                                                walk_sell_rsp_tick[`BW_TICK_W-1:BIT_W]})),
    .walk_sell_found_set(cache_data_reg[{u_walk_sell.plane_reg, walk_sell_rsp_tick[BIT_W-1:0]}]),
    .walk_sell_main_read(u_walk_sell.main_read),
    .walk_sell_next_cached(u_walk_sell.next_valid_reg && cache_valid_reg && !fill_pending_reg &&
                          (cache_addr_reg == {u_walk_sell.instr_reg[INDEX_W-1:0], u_walk_sell.next_row_reg})),
    .walk_sell_next_agrees(u_walk_sell.next_word_reg == plane_word(
        cache_data_reg, u_walk_sell.plane_reg
    )),
    .walk_sell_ahead_grant(u_walk_sell.ahead_grant),
    .walk_sell_ahead_beyond(u_walk_sell.down_reg ? (u_walk_sell.ahead_row_reg < u_walk_sell.row_reg) :
                              (u_walk_sell.ahead_row_reg > u_walk_sell.row_reg)),
    .walk_sell_held(u_walk_sell.held_valid_reg),
    .walk_sell_search({u_walk_sell.instr_reg, u_walk_sell.plane_reg, u_walk_sell.down_reg}),
    .walk_sell_change_clear(walk_sell_change_clear),
    .walk_sell_fast(u_walk_sell.fast),
    .walk_sell_fire_same((eng_req_instrument == walk_sell_req_instrument) &&
                          (eng_plane == {walk_sell_req_io, walk_sell_req_side})),
    .walk_sell_fire_behind(walk_sell_req_down ? (eng_req_tick > walk_sell_req_tick) :
                            (eng_req_tick < walk_sell_req_tick)),
    .walk_sell_answer_held(u_walk_sell.held_valid_reg &&
                            (u_walk_sell.row_reg == walk_sell_rsp_tick[`BW_TICK_W-1:BIT_W]) &&
                            u_walk_sell.word_reg[walk_sell_rsp_tick[BIT_W-1:0]]),
    .walk_sell_answer_beyond(u_walk_sell.down_reg ? (walk_sell_rsp_tick <= u_walk_sell.start_tick_reg) :
                              (walk_sell_rsp_tick >= u_walk_sell.start_tick_reg)),
    .walk_sell_held_checked(u_walk_sell.held_valid_reg && !walk_sell_stale),
    .walk_sell_held_matches((|u_walk_sell.word_reg) == walk_sell_summary[u_walk_sell.row_reg]),
    .walk_sell_next_checked(u_walk_sell.next_valid_reg && !walk_sell_stale),
    .walk_sell_next_matches((|u_walk_sell.next_word_reg) == walk_sell_summary[u_walk_sell.next_row_reg]),
    .ram_reads({scan_fire, walk_buy_grant, walk_sell_grant, eng_fill}),
    .scan_data_valid(scan_data_valid_reg),
    .fill_pending(fill_pending_reg),
    .cache_valid(cache_valid_reg),
    .wb_valid(wb_valid_reg),
    .addresses_match(cache_addr_reg == wb_addr_reg),
    .cache_sums({
      sum_sell_io_reg[cache_addr_reg[ADDR_W-1:ROW_W]][cache_addr_reg[ROW_W-1:0]],
      sum_buy_io_reg[cache_addr_reg[ADDR_W-1:ROW_W]][cache_addr_reg[ROW_W-1:0]],
      sum_sell_reg[cache_addr_reg[ADDR_W-1:ROW_W]][cache_addr_reg[ROW_W-1:0]],
      sum_buy_reg[cache_addr_reg[ADDR_W-1:ROW_W]][cache_addr_reg[ROW_W-1:0]]
    }),
    .cache_occupied({
      |plane_word(cache_data_reg, 2'd3),
      |plane_word(cache_data_reg, 2'd2),
      |plane_word(cache_data_reg, 2'd1),
      |plane_word(cache_data_reg, 2'd0)
    }),
    .eng_lone(eng_lone),
    .eng_lone_occupied(eng_occupancy[eng_plane]),
    .lone_valid(lone_valid_reg),
    .lone_key(lone_key_reg),
    .lone_bit(lone_bit_reg),
    .cache_settled(cache_valid_reg && !fill_pending_reg),
    .eng_addr(eng_addr),
    .eng_row_onehot({{(ROW_DATA_W - 1) {1'b0}}, 1'b1} << {eng_plane, eng_bit}),
    .apply_valid(apply_valid),
    .apply_changed(apply_data ^ (fill_pending_reg ? row_forward :
                                 eng_hit ? cache_data_reg : {ROW_DATA_W{1'b0}})),
    .apply_onehot({{(ROW_DATA_W - 1) {1'b0}}, 1'b1} << {apply_plane, (fill_pending_reg ? fill_bit_reg : eng_bit)}),
    .eng_hit(eng_hit),
    .eng_fill(eng_fill),
    .eng_plane(eng_plane),
    .cache_addr(cache_addr_reg),
    .cache_data(cache_data_reg),
    .cache_dirty(cache_dirty_reg),
    .wb_data(wb_data_reg),
    .ram_read(u_ram.en && !u_ram.we),
    .ram_write(u_ram.en && u_ram.we),
    .ram_addr(u_ram.addr),
    .ram_wdata(u_ram.wdata),
    .rd_addr(rd_addr_reg),
    .rd_occupied(rd_occupied_reg),
    .ram_masked(ram_masked),
    .row_forward(row_forward)
);
