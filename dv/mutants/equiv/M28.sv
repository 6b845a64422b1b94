// Scan pick miter for mutant M28

`include "bw_defs.vh"

module bw_mutant_m28 (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    clear,
    input wire                    in_valid,
    input wire                    in_cand,
    input wire                    in_last,
    input wire [  `BW_TICK_W-1:0] in_tick,
    input wire [`BW_HANDLE_W-1:0] in_head,
    input wire [   `BW_SUM_W-1:0] in_volume,
    input wire [   `BW_SUM_W-1:0] in_abs_surplus,
    input wire                    in_buy_surplus,
    input wire                    in_sell_surplus,
    input wire [   `BW_SUM_W-1:0] in_extra,
    input wire                    in_covered
);

  // The proof starts from this value
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  wire [   `BW_SUM_W-1:0] gold_abs;
  wire                    gold_done;
  wire [  `BW_TICK_W-1:0] gold_tick;
  wire [`BW_HANDLE_W-1:0] gold_head;
  wire [   `BW_SUM_W-1:0] gold_volume;
  wire                    gold_buy;
  wire                    gold_sell;
  wire [   `BW_SUM_W-1:0] gold_extra;
  wire                    gold_covered;
  wire [   `BW_SUM_W/2:0] gold_volume_lo;
  wire [   `BW_SUM_W/2:0] gold_abs_lo;
  wire [   `BW_SUM_W-1:0] gate_abs;
  wire                    gate_done;
  wire [  `BW_TICK_W-1:0] gate_tick;
  wire [`BW_HANDLE_W-1:0] gate_head;
  wire [   `BW_SUM_W-1:0] gate_volume;
  wire                    gate_buy;
  wire                    gate_sell;
  wire [   `BW_SUM_W-1:0] gate_extra;
  wire                    gate_covered;
  wire [   `BW_SUM_W/2:0] gate_volume_lo;
  wire [   `BW_SUM_W/2:0] gate_abs_lo;

  bw_unx_pick_gold u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .in_valid         (in_valid),
      .in_cand          (in_cand),
      .in_last          (in_last),
      .in_tick          (in_tick),
      .in_head          (in_head),
      .in_volume        (in_volume),
      .in_abs_surplus   (in_abs_surplus),
      .in_buy_surplus   (in_buy_surplus),
      .in_sell_surplus  (in_sell_surplus),
      .in_extra         (in_extra),
      .in_covered       (in_covered),
      .best_abs_surplus (gold_abs),
      .done             (gold_done),
      .done_tick        (gold_tick),
      .done_head        (gold_head),
      .done_volume      (gold_volume),
      .done_buy_surplus (gold_buy),
      .done_sell_surplus(gold_sell),
      .done_extra       (gold_extra),
      .done_covered     (gold_covered),
      .done_volume_lo   (gold_volume_lo),
      .done_abs_lo      (gold_abs_lo)
  );

  bw_unx_pick_gate u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .in_valid         (in_valid),
      .in_cand          (in_cand),
      .in_last          (in_last),
      .in_tick          (in_tick),
      .in_head          (in_head),
      .in_volume        (in_volume),
      .in_abs_surplus   (in_abs_surplus),
      .in_buy_surplus   (in_buy_surplus),
      .in_sell_surplus  (in_sell_surplus),
      .in_extra         (in_extra),
      .in_covered       (in_covered),
      .best_abs_surplus (gate_abs),
      .done             (gate_done),
      .done_tick        (gate_tick),
      .done_head        (gate_head),
      .done_volume      (gate_volume),
      .done_buy_surplus (gate_buy),
      .done_sell_surplus(gate_sell),
      .done_extra       (gate_extra),
      .done_covered     (gate_covered),
      .done_volume_lo   (gate_volume_lo),
      .done_abs_lo      (gate_abs_lo)
  );

  // Follow whether the job has offered a candidate, as the scan checker does
  reg seen_reg;
  reg final_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) seen_reg <= 1'b0;
    else if (in_valid && in_cand) seen_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) final_reg <= 1'b0;
    else final_reg <= in_valid && in_last;
  end

  // Take the scan's rule, asserted in the scan unit: no decision before a candidate
  always @(*) begin
    if (rst_n && final_reg) assume (seen_reg);
  end

  // Compare every output once both copies have left reset
  always @(*) begin
    if (!first_reg) begin
      assert (gold_done == gate_done);
      assert (gold_abs == gate_abs);
      if (gold_done) begin
        assert (gold_tick == gate_tick);
        assert (gold_head == gate_head);
        assert (gold_volume == gate_volume);
        assert (gold_buy == gate_buy);
        assert (gold_sell == gate_sell);
        assert (gold_extra == gate_extra);
        assert (gold_covered == gate_covered);
        assert (gold_volume_lo == gate_volume_lo);
        assert (gold_abs_lo == gate_abs_lo);
      end
    end
  end

endmodule
