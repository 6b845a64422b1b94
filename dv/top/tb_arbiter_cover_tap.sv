// Engine arbiter cover point tap

module bw_eng_arb_cover_tap (
    input wire clk,
    input wire rst_n,
    input wire record_first,
    input wire burst_closed,
    input wire light_held,
    input wire slot_left
);
  import "DPI-C" function void bw_tap_cover(input string name);

  // Count the grants that a flagged end changes
  always @(posedge clk) begin
    if (rst_n) begin
      if (record_first) bw_tap_cover("flagged_end_record_first");
      if (burst_closed) bw_tap_cover("flagged_end_burst_closed");
      if (light_held) bw_tap_cover("flagged_end_light_held");
      if (slot_left) bw_tap_cover("flagged_end_slot_left");
    end
  end
endmodule

bind bw_eng_arb bw_eng_arb_cover_tap u_cover_tap (
    .clk(clk),
    .rst_n(rst_n),
    .record_first(end_waiting && !hold && rec_fire && s_unx_valid && unx_light),
    .burst_closed(end_waiting && (burst_reg != {BURST_W{1'b0}}) && !s_end_valid),
    .light_held(light_held && s_unx_valid && grant_ok && !end_turn && !rec_turn),
    .slot_left(end_hold && !light_held && s_unx_valid && grant_ok && !end_turn && !rec_turn)
);
