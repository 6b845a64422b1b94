// Bitmap cover point taps

module bw_bmp_walker_cover_tap (
    input wire clk,
    input wire rst_n,
    input wire fast_held,
    input wire fast_ahead,
    input wire ahead_arrival
);
  import "DPI-C" function void bw_tap_cover(input string name);

  // Count the ways a walker answers a continued search
  always @(posedge clk) begin
    if (rst_n) begin
      if (fast_held) bw_tap_cover("bitmap_fast_held");
      if (fast_ahead) bw_tap_cover("bitmap_fast_ahead");
      if (ahead_arrival) bw_tap_cover("bitmap_ahead_arrival");
    end
  end
endmodule

module bw_bmp_cover_tap (
    input wire clk,
    input wire rst_n,
    input wire change_beside_search,
    input wire clear_summary_only,
    input wire writeback_skipped
);
  import "DPI-C" function void bw_tap_cover(input string name);

  // Count the engine changes that take the new paths
  always @(posedge clk) begin
    if (rst_n) begin
      if (change_beside_search) bw_tap_cover("bitmap_change_beside_search");
      if (clear_summary_only) bw_tap_cover("bitmap_clear_summary_only");
      if (writeback_skipped) bw_tap_cover("bitmap_writeback_skipped");
    end
  end
endmodule

bind bw_bmp_walker bw_bmp_walker_cover_tap u_cover_tap (
    .clk(clk),
    .rst_n(rst_n),
    .fast_held(req_fire && fast && (|cont_bits)),
    .fast_ahead(req_fire && fast && !(|cont_bits) && (|later_rows)),
    .ahead_arrival((state_reg == ST_EVAL_START) && skip_reg && !(|start_bits) && ahead_ready &&
                   ahead_data_reg)
);

bind bw_bmp bw_bmp_cover_tap u_cover_tap (
    .clk(clk),
    .rst_n(rst_n),
    .change_beside_search(eng_fire && ((walk_buy_req_valid && walk_buy_req_ready) ||
                                       (walk_sell_req_valid && walk_sell_req_ready))),
    .clear_summary_only(eng_lone),
    .writeback_skipped(eng_cached && !eng_hit && cache_valid_reg && !cache_writeback)
);
