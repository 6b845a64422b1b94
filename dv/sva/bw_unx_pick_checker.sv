// Scan pick checker

module bw_unx_pick_checker (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic in_cand,
    input logic in_last,
    input logic any
);

  logic seen_reg;
  logic final_reg;

  // Follow whether the job has offered a candidate
  always_ff @(posedge clk) begin
    if (!rst_n || clear) seen_reg <= 1'b0;
    else if (in_valid && in_cand) seen_reg <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) final_reg <= 1'b0;
    else final_reg <= in_valid && in_last;
  end

  // Decide no job before its first candidate, so the reset value of the best volume is never read
  a_candidate_first :
  assert property (@(posedge clk) disable iff (!rst_n) final_reg |-> seen_reg)
  else $error("scan job decided without a candidate");

  a_best_kept :
  assert property (@(posedge clk) disable iff (!rst_n) final_reg |-> any)
  else $error("scan decision read the best volume of an empty job");

endmodule

bind bw_unx_pick bw_unx_pick_checker u_bw_unx_pick_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .in_valid(in_valid),
    .in_cand (in_cand),
    .in_last (in_last),
    .any     (any_reg)
);
