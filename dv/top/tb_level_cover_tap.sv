// Level port cover point taps

module bw_lvl_cover_tap (
    input wire clk,
    input wire rst_n,
    input wire low_walker_first,
    input wire engine_wanted_first
);
  import "DPI-C" function void bw_tap_cover(input string name);

  // Count the grants between the engine and walkers with heads in hand
  always @(posedge clk) begin
    if (rst_n) begin
      if (low_walker_first) bw_tap_cover("level_low_walker_first");
      if (engine_wanted_first) bw_tap_cover("level_engine_wanted_first");
    end
  end
endmodule

module bw_ost_ahead_cover_tap (
    input wire clk,
    input wire rst_n,
    input wire hint_aimed
);
  import "DPI-C" function void bw_tap_cover(input string name);

  // Count the read aheads of a waiting side's first level
  always @(posedge clk) begin
    if (rst_n) begin
      if (hint_aimed) bw_tap_cover("level_ahead_hint");
    end
  end
endmodule

bind bw_lvl bw_lvl_cover_tap u_cover_tap (
    .clk(clk),
    .rst_n(rst_n),
    .low_walker_first(eng_req_valid && ((walk_buy_fire && walk_buy_req_low) ||
                                        (walk_sell_fire && walk_sell_req_low))),
    .engine_wanted_first(eng_fire && eng_req_wanted && (walk_buy_req_valid || walk_sell_req_valid))
);

bind bw_ost_ahead bw_ost_ahead_cover_tap u_cover_tap (
    .clk(clk),
    .rst_n(rst_n),
    .hint_aimed(hint_target)
);
