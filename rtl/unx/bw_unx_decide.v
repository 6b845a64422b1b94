// Scan decision

`include "bw_defs.vh"

module bw_unx_decide (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           start,
    input  wire [        `BW_INSTR_W-1:0] start_instrument,
    input  wire [`BW_AUX_BREACH_HIGH-1:0] job_aux,
    input  wire                           flush_active,
    input  wire                           pick_done,
    input  wire [         `BW_TICK_W-1:0] pick_tick,
    input  wire [       `BW_HANDLE_W-1:0] pick_head,
    input  wire [          `BW_SUM_W-1:0] pick_volume,
    input  wire [          `BW_SUM_W-1:0] pick_abs,
    input  wire                           pick_buy_surplus,
    input  wire                           pick_sell_surplus,
    input  wire [          `BW_SUM_W-1:0] pick_extra,
    input  wire                           pick_covered,
    input  wire [          `BW_SUM_W/2:0] pick_volume_lo,
    input  wire [          `BW_SUM_W/2:0] pick_abs_lo,
    input  wire                           beyond_high_test,
    input  wire                           beyond_low_test,
    input  wire                           beyond_zero_high,
    input  wire                           beyond_zero_low,
    input  wire [          `BW_SUM_W-1:0] total_demand,
    input  wire [          `BW_SUM_W-1:0] total_supply,
    output wire                           active,
    output wire                           deciding,
    output wire [        `BW_INSTR_W-1:0] instrument,
    output wire                           no_cross,
    output wire                           beyond,
    output wire                           figures_valid,
    output wire [          `BW_SUM_W-1:0] figures_volume,
    output wire [          `BW_SUM_W-1:0] figures_imbalance,
    output wire                           figures_sell,
    output wire                           dec_valid,
    input  wire                           dec_ready,
    output wire [                    1:0] dec_outcome,
    output wire [         `BW_TICK_W-1:0] dec_tick,
    output wire [          `BW_SUM_W-1:0] dec_volume,
    output wire [          `BW_SUM_W-1:0] dec_extra,
    output wire                           dec_io_side,
    output wire                           dec_use_ref,
    output wire [       `BW_HANDLE_W-1:0] dec_head,
    output wire [                   63:0] dec_aux,
    output wire                           dec_beyond
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer AUX_W = 64;
  localparam integer JOB_AUX_W = `BW_AUX_BREACH_HIGH;
  localparam [`BW_TICK_W-1:0] REF_INDEX = `BW_REF_INDEX;
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SCAN = 2'd1;
  localparam [1:0] STATE_OFFER = 2'd2;

  reg [1:0] state_reg;
  reg [`BW_INSTR_W-1:0] instrument_reg;
  reg dec_valid_reg;
  reg [1:0] dec_outcome_reg;
  reg [`BW_TICK_W-1:0] dec_tick_reg;
  reg [SUM_W-1:0] dec_volume_reg;
  reg [SUM_W-1:0] dec_extra_reg;
  reg dec_io_side_reg;
  reg dec_use_ref_reg;
  reg [`BW_HANDLE_W-1:0] dec_head_reg;
  reg [AUX_W-1:0] dec_aux_reg;
  reg dec_beyond_reg;

  wire breach;
  wire may_extend;
  wire [`BW_TICK_W-1:0] report_tick;
  wire [SUM_W-1:0] report_volume;
  wire [AUX_W-1:0] extend_aux;
  wire [SUM_W-1:0] extra;
  wire io_side;

  bw_unx_collar u_collar (
      .job_aux          (job_aux),
      .pick_tick        (pick_tick),
      .pick_volume      (pick_volume),
      .pick_buy_surplus (pick_buy_surplus),
      .pick_sell_surplus(pick_sell_surplus),
      .beyond_high_test (beyond_high_test),
      .beyond_low_test  (beyond_low_test),
      .beyond_zero_high (beyond_zero_high),
      .beyond_zero_low  (beyond_zero_low),
      .total_demand     (total_demand),
      .total_supply     (total_supply),
      .no_cross         (no_cross),
      .beyond           (beyond),
      .breach           (breach),
      .may_extend       (may_extend),
      .report_tick      (report_tick),
      .report_volume    (report_volume),
      .extend_aux       (extend_aux)
  );

  // IO orders add volume only where the regular orders cross inside the band
  bw_unx_extra u_extra (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (pick_done),
      .in_enable       (!no_cross && !beyond),
      .in_volume       (report_volume),
      .in_abs_surplus  (pick_abs),
      .in_buy_surplus  (pick_buy_surplus),
      .in_sell_surplus (pick_sell_surplus),
      .in_extra        (pick_extra),
      .in_covered      (pick_covered),
      .in_volume_lo    (pick_volume_lo),
      .in_abs_lo       (pick_abs_lo),
      .out_valid       (figures_valid),
      .out_extra       (extra),
      .out_volume      (figures_volume),
      .out_abs_surplus (figures_imbalance),
      .out_sell_surplus(figures_sell),
      .out_io_side     (io_side)
  );

  // A done pulse of an abandoned indicative job can still be on its way
  wire decide = (state_reg == STATE_SCAN) && figures_valid && !flush_active;

  // Run one uncross job at a time and hold the decision until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= STATE_IDLE;
      instrument_reg  <= {`BW_INSTR_W{1'b0}};
      dec_valid_reg   <= 1'b0;
      dec_outcome_reg <= `BW_OUT_NO_CROSS;
      dec_tick_reg    <= REF_INDEX;
      dec_volume_reg  <= {SUM_W{1'b0}};
      dec_extra_reg   <= {SUM_W{1'b0}};
      dec_io_side_reg <= `BW_SIDE_BUY;
      dec_use_ref_reg <= 1'b0;
      dec_head_reg    <= {`BW_HANDLE_W{1'b0}};
      dec_aux_reg     <= {AUX_W{1'b0}};
      dec_beyond_reg  <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg      <= STATE_SCAN;
            instrument_reg <= start_instrument;
          end
        end
        STATE_SCAN: begin
          if (decide) begin
            state_reg       <= STATE_OFFER;
            dec_valid_reg   <= 1'b1;
            dec_head_reg    <= pick_head;
            dec_aux_reg     <= {{(AUX_W - JOB_AUX_W) {1'b0}}, job_aux};
            dec_beyond_reg  <= beyond;
            dec_extra_reg   <= {SUM_W{1'b0}};
            dec_io_side_reg <= io_side;
            if (no_cross && !beyond) begin
              dec_outcome_reg <= `BW_OUT_NO_CROSS;
              dec_tick_reg    <= REF_INDEX;
              dec_volume_reg  <= {SUM_W{1'b0}};
              dec_use_ref_reg <= 1'b1;
            end else begin
              dec_tick_reg    <= report_tick;
              dec_volume_reg  <= report_volume;
              dec_use_ref_reg <= !beyond && (pick_tick == REF_INDEX);
              if (!breach) begin
                dec_outcome_reg <= `BW_OUT_TRADE;
                dec_volume_reg  <= figures_volume;
                dec_extra_reg   <= extra;
              end else if (may_extend) begin
                dec_outcome_reg <= `BW_OUT_EXTEND;
                dec_aux_reg     <= extend_aux;
              end else dec_outcome_reg <= `BW_OUT_NO_TRADE;
            end
          end
        end
        default: begin
          if (dec_ready) begin
            state_reg     <= STATE_IDLE;
            dec_valid_reg <= 1'b0;
          end
        end
      endcase
    end
  end

  assign active      = (state_reg != STATE_IDLE);
  assign deciding    = decide;
  assign instrument  = instrument_reg;
  assign dec_valid   = dec_valid_reg;
  assign dec_outcome = dec_outcome_reg;
  assign dec_tick    = dec_tick_reg;
  assign dec_volume  = dec_volume_reg;
  assign dec_extra   = dec_extra_reg;
  assign dec_io_side = dec_io_side_reg;
  assign dec_use_ref = dec_use_ref_reg;
  assign dec_head    = dec_head_reg;
  assign dec_aux     = dec_aux_reg;
  assign dec_beyond  = dec_beyond_reg;

endmodule
