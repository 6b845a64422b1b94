// Scan collar check

`include "bw_defs.vh"

module bw_unx_collar (
    input  wire [`BW_AUX_BREACH_HIGH-1:0] job_aux,
    input  wire [         `BW_TICK_W-1:0] pick_tick,
    input  wire [          `BW_SUM_W-1:0] pick_volume,
    input  wire                           pick_buy_surplus,
    input  wire                           pick_sell_surplus,
    input  wire                           beyond_high_test,
    input  wire                           beyond_low_test,
    input  wire                           beyond_zero_high,
    input  wire                           beyond_zero_low,
    input  wire [          `BW_SUM_W-1:0] total_demand,
    input  wire [          `BW_SUM_W-1:0] total_supply,
    output wire                           no_cross,
    output wire                           beyond,
    output wire                           breach,
    output wire                           may_extend,
    output wire [         `BW_TICK_W-1:0] report_tick,
    output wire [          `BW_SUM_W-1:0] report_volume,
    output reg  [                   63:0] extend_aux
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer AUX_W = 64;
  localparam integer JOB_AUX_W = `BW_AUX_BREACH_HIGH;
  localparam [`BW_TICK_W-1:0] TICK_MAX = {`BW_TICK_W{1'b1}};
  localparam [`BW_TICK_W-1:0] TICK_MIN = {`BW_TICK_W{1'b0}};

  // Check the chosen price against the collar
  wire [`BW_TICK_W-1:0] collar_low = job_aux[`BW_AUX_COLLAR_LO];
  wire [`BW_TICK_W-1:0] collar_high = job_aux[`BW_AUX_COLLAR_HI];
  wire [7:0] ext_count = job_aux[`BW_AUX_EXT_COUNT];
  wire [7:0] ext_max = job_aux[`BW_AUX_EXT_MAX];
  wire [`BW_TICK_W-1:0] ext_step = job_aux[`BW_AUX_EXT_STEP];
  wire beyond_high = (beyond_high_test && !no_cross && pick_buy_surplus) || beyond_zero_high;
  wire beyond_low = (beyond_low_test && !no_cross && pick_sell_surplus) || beyond_zero_low;
  wire breach_low = beyond ? beyond_low : (pick_tick < collar_low);
  wire breach_high = beyond ? beyond_high : (pick_tick > collar_high);

  // Widen the breached side by one step, clamped to the band
  wire [`BW_TICK_W:0] widened_high = {1'b0, collar_high} + {1'b0, ext_step};
  wire [`BW_TICK_W-1:0] new_low = breach_low ? ((collar_low > ext_step) ? collar_low - ext_step : {`BW_TICK_W{1'b0}}) :
      collar_low;
  wire [`BW_TICK_W-1:0] new_high = breach_high ? (widened_high[`BW_TICK_W] ? TICK_MAX : widened_high[`BW_TICK_W-1:0]) :
      collar_high;

  always @(*) begin
    extend_aux = {{(AUX_W - JOB_AUX_W) {1'b0}}, job_aux};
    extend_aux[`BW_AUX_COLLAR_LO] = new_low;
    extend_aux[`BW_AUX_COLLAR_HI] = new_high;
    extend_aux[`BW_AUX_EXT_COUNT] = ext_count + 8'd1;
    extend_aux[`BW_AUX_BREACH_HIGH] = breach_high;
    extend_aux[`BW_AUX_CAND_TICK] = report_tick;
    extend_aux[`BW_AUX_BEYOND] = beyond;
  end

  assign no_cross = (pick_volume == {SUM_W{1'b0}});
  assign beyond = beyond_high || beyond_low;
  assign breach = breach_low || breach_high;
  assign may_extend = ext_count < ext_max;
  assign report_tick = beyond ? (beyond_high ? TICK_MAX : TICK_MIN) : pick_tick;
  assign report_volume = beyond ? (beyond_high ? total_supply : total_demand) : pick_volume;

endmodule
