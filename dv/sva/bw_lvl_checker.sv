// Level table checker

`include "bw_defs.vh"

module bw_lvl_checker #(
    parameter integer NUM_LEVELS   = 8192,
    parameter integer LVL_BUCKETS  = 4096,
    parameter integer LVL_BUCKET_W = 12
) (
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input logic        eng_req_valid,
    input logic        eng_req_wanted,
    input logic        eng_req_urgent,
    input logic        eng_req_ready,
    input logic [ 1:0] eng_req_cmd,
    input logic        eng_rsp_valid,
    input logic        scan_req_valid,
    input logic        scan_req_low,
    input logic        scan_rsp_valid,
    input logic        walk_buy_req_valid,
    input logic        walk_buy_req_ready,
    input logic        walk_buy_req_low,
    input logic        walk_buy_rsp_valid,
    input logic        walk_sell_req_valid,
    input logic        walk_sell_req_ready,
    input logic        walk_sell_req_low,
    input logic        walk_sell_rsp_valid,
    input logic [15:0] levels_live,
    input logic [ 3:0] stash_used,
    input logic        s2_valid,
    input logic [ 7:0] way_hit_buy,
    input logic [ 7:0] way_hit_sell,
    input logic [ 7:0] way_hit_buy_io,
    input logic [ 7:0] way_hit_sell_io,
    input logic [ 7:0] stash_hit_buy,
    input logic [ 7:0] stash_hit_sell,
    input logic [ 7:0] stash_hit_buy_io,
    input logic [ 7:0] stash_hit_sell_io,
    input logic        s1_valid,
    input logic        pick_probe,
    input logic [ 7:0] pick_stash_valid,
    input logic [ 2:0] pick_used0,
    input logic [ 2:0] pick_used1,
    input logic        pick_free_valid,
    input logic        pick_free_in_stash,
    input logic        pick_buy_found,
    input logic        pick_buy_io,
    input logic        pick_sell_found,
    input logic        pick_sell_io,
    input logic        pick_buy_io_found,
    input logic        pick_buy_io_io,
    input logic        pick_sell_io_found,
    input logic        pick_sell_io_io,
    input logic        walk_lookup,
    input logic        walk_io,
    input logic        walk_found,
    input logic        walk_found_io,
    input logic        price_create,
    input logic        price_room
);

  localparam integer STASH_DEPTH = 8;
  localparam integer NUM_WAYS = 4;

  wire eng_fire = eng_req_valid && eng_req_ready;
  wire eng_lookup = eng_fire && (eng_req_cmd != `BW_LVLREQ_WRITE);
  wire walk_buy_fire = walk_buy_req_valid && walk_buy_req_ready;
  wire walk_sell_fire = walk_sell_req_valid && walk_sell_req_ready;

  // Bucket indices are the low CRC bits, so the bucket count is a power of two
  initial begin
    a_bucket_geometry : assert (LVL_BUCKETS == (1 << LVL_BUCKET_W) && LVL_BUCKET_W <= 12);
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing is taken before the tables are cleared
  a_no_request_before_init :
  assert property (!init_done |-> !eng_fire && !walk_buy_fire && !walk_sell_fire);
  a_no_scan_before_init :
  assert property (scan_req_valid |-> init_done);
  a_legal_command :
  assert property (eng_req_valid |-> eng_req_cmd != 2'd3);

  // Scan first, then the engine while a record op asks, then walkers short of heads, then the
  // engine when its registered flag says it wants the port, then the other walkers, then the
  // engine, one access a cycle
  wire scan_high = scan_req_valid && !scan_req_low;
  wire walk_buy_high = walk_buy_req_valid && !walk_buy_req_low;
  wire walk_sell_high = walk_sell_req_valid && !walk_sell_req_low;
  wire walk_high = walk_buy_high || walk_sell_high;
  wire low_walker_fire = (walk_buy_fire && walk_buy_req_low) || (walk_sell_fire && walk_sell_req_low);
  wire eng_refused = eng_req_valid && !eng_req_ready;
  a_scan_priority :
  assert property (scan_high |-> !eng_req_ready && !walk_buy_req_ready && !walk_sell_req_ready);
  a_low_scan_last :
  assert property (scan_req_valid && scan_req_low |-> !eng_req_valid && !walk_buy_req_valid && !walk_sell_req_valid);
  a_urgent_engine_first :
  assert property (eng_req_urgent |-> !walk_buy_fire && !walk_sell_fire);
  a_walker_priority :
  assert property (walk_high && !eng_req_urgent |-> !eng_req_ready);
  a_wanted_engine_first :
  assert property (eng_req_wanted |-> !low_walker_fire);
  a_urgent_wanted :
  assert property (eng_req_urgent |-> eng_req_wanted);
  a_low_walker_first :
  assert property (!eng_req_wanted && (walk_buy_req_valid || walk_sell_req_valid) |-> !eng_req_ready);
  a_wanted_after_refusal :
  assert property (init_done && eng_refused |=> eng_req_wanted);
  a_one_access :
  assert property ($onehot0({scan_req_valid, walk_buy_fire, walk_sell_fire, eng_fire}));

  // The table idles while a request waits only when the engine's flags announced a request
  // that it no longer makes, because walkers keep out for that cycle
  a_no_idle :
  assert property (init_done && (eng_req_valid || walk_buy_req_valid || walk_sell_req_valid) &&
                   !(eng_req_wanted && !eng_req_valid) |->
                   scan_req_valid || eng_fire || walk_buy_fire || walk_sell_fire);

  // Starvation bounds outside a scan and a record op's accesses. A walker short of heads
  // waits at most one cycle, for the other walker of its rank, and the engine waits at most
  // one cycle while no walker short of heads asks.
  a_high_buy_walker_wait :
  assert property (init_done && walk_buy_high && !scan_high && !eng_req_urgent && !walk_buy_fire |->
                   walk_sell_fire && walk_sell_high);
  a_high_buy_walker_bound :
  assert property (init_done && walk_buy_high && !scan_high && !eng_req_urgent && !walk_buy_fire ##1
                   walk_buy_high && !scan_high && !eng_req_urgent |-> walk_buy_fire);
  a_high_sell_walker_wait :
  assert property (init_done && walk_sell_high && !scan_high && !eng_req_urgent && !walk_sell_fire |->
                   walk_buy_fire && walk_buy_high);
  a_high_sell_walker_bound :
  assert property (init_done && walk_sell_high && !scan_high && !eng_req_urgent && !walk_sell_fire ##1
                   walk_sell_high && !scan_high && !eng_req_urgent |-> walk_sell_fire);
  a_urgent_engine_bound :
  assert property (init_done && eng_req_urgent && eng_req_valid && !scan_high |-> eng_fire);
  a_engine_bound :
  assert property (init_done && eng_refused && !scan_high && !walk_high ##1 eng_req_valid && !scan_high && !walk_high |->
                   eng_fire);

  // Fixed latencies
  a_scan_latency :
  assert property (scan_req_valid |-> ##3 scan_rsp_valid);
  a_scan_response :
  assert property (scan_rsp_valid |-> $past(scan_req_valid, 3));
  a_engine_latency :
  assert property (eng_lookup |-> ##3 eng_rsp_valid);
  a_engine_response :
  assert property (eng_rsp_valid |-> $past(eng_lookup, 3));
  a_walk_buy_latency :
  assert property (walk_buy_fire |-> ##3 walk_buy_rsp_valid);
  a_walk_buy_response :
  assert property (walk_buy_rsp_valid |-> $past(walk_buy_fire, 3));
  a_walk_sell_latency :
  assert property (walk_sell_fire |-> ##3 walk_sell_rsp_valid);
  a_walk_sell_response :
  assert property (walk_sell_rsp_valid |-> $past(walk_sell_fire, 3));

  // Counters stay in range and move by one
  a_levels_bound :
  assert property (levels_live <= 16'(NUM_LEVELS));
  property p_levels_step;
    logic [15:0] previous;
    (1,
    previous = levels_live
    ) |=> (levels_live == previous) || (levels_live == previous + 16'd1) ||
        (levels_live == previous - 16'd1);
  endproperty
  a_levels_step :
  assert property (p_levels_step);
  a_stash_bound :
  assert property (stash_used <= 4'(STASH_DEPTH));

  // A key is stored at most once per side
  a_unique_buy :
  assert property (s2_valid |-> $onehot0(way_hit_buy));
  a_unique_sell :
  assert property (s2_valid |-> $onehot0(way_hit_sell));
  a_unique_stash_buy :
  assert property (s1_valid |-> $onehot0(stash_hit_buy));
  a_unique_stash_sell :
  assert property (s1_valid |-> $onehot0(stash_hit_sell));
  a_unique_buy_io :
  assert property (s2_valid |-> $onehot0(way_hit_buy_io));
  a_unique_sell_io :
  assert property (s2_valid |-> $onehot0(way_hit_sell_io));
  a_unique_stash_buy_io :
  assert property (s1_valid |-> $onehot0(stash_hit_buy_io));
  a_unique_stash_sell_io :
  assert property (s1_valid |-> $onehot0(stash_hit_sell_io));

  // Each plane of a lookup holds only levels of its own class
  a_plane_class :
  assert property (s2_valid |-> (!pick_buy_found || !pick_buy_io) && (!pick_sell_found || !pick_sell_io) &&
                   (!pick_buy_io_found || pick_buy_io_io) && (!pick_sell_io_found || pick_sell_io_io));
  a_walk_class :
  assert property (walk_lookup && walk_found |-> walk_found_io == walk_io);

  // A new price level is written only while fewer than the limit are live
  a_price_room :
  assert property (price_create |-> price_room);

  // A new level goes to the stash only when both its buckets are full
  a_stash_after_buckets :
  assert property (pick_probe && pick_free_valid && pick_free_in_stash |->
                   pick_used0 == 3'(NUM_WAYS) && pick_used1 == 3'(NUM_WAYS));

  // A probe finds no free slot only with buckets and stash all full
  a_refusal_cause :
  assert property (pick_probe && !pick_free_valid |->
                   &pick_stash_valid && pick_used0 == 3'(NUM_WAYS) && pick_used1 == 3'(NUM_WAYS));

endmodule

bind bw_lvl bw_lvl_checker #(
    .NUM_LEVELS  (NUM_LEVELS),
    .LVL_BUCKETS (LVL_BUCKETS),
    .LVL_BUCKET_W(LVL_BUCKET_W)
) u_lvl_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .eng_req_valid      (eng_req_valid),
    .eng_req_wanted     (eng_req_wanted),
    .eng_req_urgent     (eng_req_urgent),
    .eng_req_ready      (eng_req_ready),
    .eng_req_cmd        (eng_req_cmd),
    .eng_rsp_valid      (eng_rsp_valid),
    .scan_req_valid     (scan_fire),
    .scan_req_low       (scan_req_low),
    .scan_rsp_valid     (scan_rsp_valid),
    .walk_buy_req_valid (walk_buy_req_valid),
    .walk_buy_req_ready (walk_buy_req_ready),
    .walk_buy_req_low   (walk_buy_req_low),
    .walk_buy_rsp_valid (walk_buy_rsp_valid),
    .walk_sell_req_valid(walk_sell_req_valid),
    .walk_sell_req_ready(walk_sell_req_ready),
    .walk_sell_req_low  (walk_sell_req_low),
    .walk_sell_rsp_valid(walk_sell_rsp_valid),
    .levels_live        (levels_live),
    .stash_used         (stash_used),
    .s2_valid           (s1_valid_reg),
    .way_hit_buy        (u_pick.way_hit_buy),
    .way_hit_sell       (u_pick.way_hit_sell),
    .way_hit_buy_io     (u_pick.way_hit_buy_io),
    .way_hit_sell_io    (u_pick.way_hit_sell_io),
    .stash_hit_buy      (stash_hit_buy),
    .stash_hit_sell     (stash_hit_sell),
    .stash_hit_buy_io   (stash_hit_buy_io),
    .stash_hit_sell_io  (stash_hit_sell_io),
    .s1_valid           (s0_lookup),
    .pick_probe         (s1_valid_reg && (s1_src_reg == SRC_PROBE)),
    .pick_stash_valid   (s1_stash_valid_reg),
    .pick_used0         (u_pick.used0),
    .pick_used1         (u_pick.used1),
    .pick_free_valid    (u_pick.free_valid),
    .pick_free_in_stash (u_pick.free_location[`BW_LVL_LOC_STASH]),
    .pick_buy_found     (u_pick.buy_found),
    .pick_buy_io        (u_pick.buy_entry[`BW_LVL_IO]),
    .pick_sell_found    (u_pick.sell_found),
    .pick_sell_io       (u_pick.sell_entry[`BW_LVL_IO]),
    .pick_buy_io_found  (u_pick.buy_io_found),
    .pick_buy_io_io     (u_pick.buy_io_entry[`BW_LVL_IO]),
    .pick_sell_io_found (u_pick.sell_io_found),
    .pick_sell_io_io    (u_pick.sell_io_entry[`BW_LVL_IO]),
    .walk_lookup        (s1_valid_reg && ((s1_src_reg == SRC_WALK_BUY) || (s1_src_reg == SRC_WALK_SELL))),
    .walk_io            (s1_io_reg),
    .walk_found         (walk_found),
    .walk_found_io      (walk_entry[`BW_LVL_IO]),
    .price_create       (live_add),
    .price_room         (room)
);
