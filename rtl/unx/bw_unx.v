// Equilibrium scan

`include "bw_defs.vh"

module bw_unx #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       commit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The notice bus carries fields for other listeners
    input  wire [   `BW_COMMIT_W-1:0] commit_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       lvl_scan_req_valid,
    output wire [    `BW_INSTR_W-1:0] lvl_scan_req_instrument,
    output wire [     `BW_TICK_W-1:0] lvl_scan_req_tick,
    input  wire                       lvl_scan_rsp_valid,
    input  wire                       lvl_scan_rsp_buy_found,
    input  wire [      `BW_SUM_W-1:0] lvl_scan_rsp_buy_qty,
    input  wire [   `BW_HANDLE_W-1:0] lvl_scan_rsp_buy_head,
    input  wire                       lvl_scan_rsp_sell_found,
    input  wire [      `BW_SUM_W-1:0] lvl_scan_rsp_sell_qty,
    input  wire [   `BW_HANDLE_W-1:0] lvl_scan_rsp_sell_head,
    output wire [    `BW_INSTR_W-1:0] bmp_scan_sum_instrument,
    input  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_buy,
    input  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_sell,
    output wire                       bmp_scan_req_valid,
    output wire [    `BW_INSTR_W-1:0] bmp_scan_req_instrument,
    output wire [      `BW_ROW_W-1:0] bmp_scan_req_row,
    input  wire                       bmp_scan_rsp_valid,
    input  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_buy_word,
    input  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_sell_word,
    output wire                       agg_scan_req_valid,
    output wire [    `BW_INSTR_W-1:0] agg_scan_req_instrument,
    input  wire                       agg_scan_rsp_valid,
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_scan_rsp_buy_entry,
    input  wire [`BW_AGG_ENTRY_W-1:0] agg_scan_rsp_sell_entry,
    output wire                       dec_valid,
    input  wire                       dec_ready,
    output wire [    `BW_INSTR_W-1:0] dec_instrument,
    output wire [                1:0] dec_outcome,
    output wire [     `BW_TICK_W-1:0] dec_tick,
    output wire [      `BW_SUM_W-1:0] dec_volume,
    output wire                       dec_use_ref,
    output wire [    `BW_PRICE_W-1:0] dec_ref_price,
    output wire [   `BW_HANDLE_W-1:0] dec_head,
    output wire [               63:0] dec_aux,
    output wire                       dec_beyond,
    output wire                       busy
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer AUX_W = 64;
  localparam integer HALF = SUM_W / 2;
  localparam integer JOB_COUNT_W = $clog2(NUM_INSTRUMENTS + 1);
  localparam integer JOB_AUX_W = `BW_AUX_BREACH_HIGH;
  localparam integer JOB_W = JOB_AUX_W + `BW_PRICE_W;
  localparam [`BW_TICK_W-1:0] REF_INDEX = `BW_REF_INDEX;
  localparam [`BW_TICK_W-1:0] TICK_MAX = {`BW_TICK_W{1'b1}};
  localparam [`BW_TICK_W-1:0] TICK_MIN = {`BW_TICK_W{1'b0}};
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SCAN = 2'd1;
  localparam [1:0] STATE_DECIDE = 2'd2;
  localparam [1:0] STATE_OFFER = 2'd3;

  reg [1:0] state_reg;
  reg [`BW_INSTR_W-1:0] instrument_reg;
  reg agg_req_valid_reg;
  reg totals_lo_valid_reg;
  reg [HALF+1:0] buy_total_lo_reg;
  reg [HALF:0] sell_total_lo_reg;
  reg [HALF-1:0] buy_market_hi_reg;
  reg [HALF-1:0] buy_through_hi_reg;
  reg [HALF-1:0] buy_inband_hi_reg;
  reg [HALF-1:0] sell_market_hi_reg;
  reg [HALF-1:0] sell_through_hi_reg;
  reg [SUM_W-1:0] buy_const_reg;
  reg [SUM_W-1:0] sell_const_reg;
  reg dec_valid_reg;
  reg [1:0] dec_outcome_reg;
  reg [`BW_TICK_W-1:0] dec_tick_reg;
  reg [SUM_W-1:0] dec_volume_reg;
  reg dec_use_ref_reg;
  reg [`BW_HANDLE_W-1:0] dec_head_reg;
  reg [AUX_W-1:0] dec_aux_reg;
  reg dec_beyond_reg;

  wire job_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire job_fifo_ready;
  wire [JOB_COUNT_W-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BW_INSTR_W-1:0] job_instrument;
  wire [JOB_W-1:0] job_params;
  wire start;

  wire cand_valid;
  wire cand_cand;
  wire cand_last;
  wire [`BW_TICK_W-1:0] cand_tick;
  wire eval_valid;
  wire eval_cand;
  wire eval_last;
  wire [`BW_TICK_W-1:0] eval_tick;
  wire [`BW_HANDLE_W-1:0] eval_head;
  wire [SUM_W-1:0] eval_volume;
  wire [SUM_W-1:0] eval_abs;
  wire eval_buy_surplus;
  wire eval_sell_surplus;
  wire pick_done;
  wire [`BW_TICK_W-1:0] pick_tick;
  wire [`BW_HANDLE_W-1:0] pick_head;
  wire [SUM_W-1:0] pick_volume;
  wire pick_buy_surplus;
  wire pick_sell_surplus;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire beyond_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire beyond_high_test;
  wire beyond_low_test;
  wire beyond_zero_high;
  wire beyond_zero_low;
  wire [SUM_W-1:0] total_demand;
  wire [SUM_W-1:0] total_supply;

  // Queue a job for each uncross notice
  wire notice_uncross = commit_valid && (commit_data[`BW_COMMIT_CODE] == `BW_OP_UNCROSS);
  wire [`BW_INSTR_W-1:0] notice_instrument = commit_data[`BW_COMMIT_INSTR];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields below the breach bit travel with the job
  wire [AUX_W-1:0] notice_aux = commit_data[`BW_COMMIT_AUX];
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (`BW_INSTR_W),
      .DEPTH  (NUM_INSTRUMENTS),
      .COUNT_W(JOB_COUNT_W)
  ) u_job_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(notice_uncross),
      .s_ready(job_fifo_ready),
      .s_data (notice_instrument),
      .m_valid(job_valid),
      .m_ready(start),
      .m_data (job_instrument),
      .count  (job_count)
  );

  // Keep each job's parameters by instrument; a notice takes the port, so a job start waits a cycle
  assign start = (state_reg == STATE_IDLE) && job_valid && !notice_uncross;

  bw_ram_sp #(
      .DEPTH (NUM_INSTRUMENTS),
      .WIDTH (JOB_W),
      .ADDR_W(`BW_INSTR_W)
  ) u_job_params (
      .clk  (clk),
      .en   (notice_uncross || start),
      .we   (notice_uncross),
      .addr (notice_uncross ? notice_instrument : job_instrument),
      .wdata({commit_data[`BW_COMMIT_PRICE], notice_aux[JOB_AUX_W-1:0]}),
      .rdata(job_params)
  );

  wire [`BW_PRICE_W-1:0] job_price = job_params[JOB_W-1:JOB_AUX_W];
  wire [  JOB_AUX_W-1:0] job_aux = job_params[JOB_AUX_W-1:0];

  bw_unx_cand u_cand (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .start                  (start),
      .start_instrument       (job_instrument),
      .bmp_scan_sum_instrument(bmp_scan_sum_instrument),
      .bmp_scan_sum_buy       (bmp_scan_sum_buy),
      .bmp_scan_sum_sell      (bmp_scan_sum_sell),
      .bmp_scan_req_valid     (bmp_scan_req_valid),
      .bmp_scan_req_instrument(bmp_scan_req_instrument),
      .bmp_scan_req_row       (bmp_scan_req_row),
      .bmp_scan_rsp_valid     (bmp_scan_rsp_valid),
      .bmp_scan_rsp_buy_word  (bmp_scan_rsp_buy_word),
      .bmp_scan_rsp_sell_word (bmp_scan_rsp_sell_word),
      .lvl_scan_req_valid     (lvl_scan_req_valid),
      .lvl_scan_req_instrument(lvl_scan_req_instrument),
      .lvl_scan_req_tick      (lvl_scan_req_tick),
      .token_valid            (cand_valid),
      .token_cand             (cand_cand),
      .token_last             (cand_last),
      .token_tick             (cand_tick)
  );

  bw_unx_eval u_eval (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (start),
      .buy_const       (buy_const_reg),
      .sell_const      (sell_const_reg),
      .in_valid        (cand_valid),
      .in_cand         (cand_cand),
      .in_last         (cand_last),
      .in_tick         (cand_tick),
      .in_buy_found    (lvl_scan_rsp_valid && lvl_scan_rsp_buy_found),
      .in_buy_qty      (lvl_scan_rsp_buy_qty),
      .in_buy_head     (lvl_scan_rsp_buy_head),
      .in_sell_found   (lvl_scan_rsp_valid && lvl_scan_rsp_sell_found),
      .in_sell_qty     (lvl_scan_rsp_sell_qty),
      .in_sell_head    (lvl_scan_rsp_sell_head),
      .out_valid       (eval_valid),
      .out_cand        (eval_cand),
      .out_last        (eval_last),
      .out_tick        (eval_tick),
      .out_head        (eval_head),
      .out_volume      (eval_volume),
      .out_abs_surplus (eval_abs),
      .out_buy_surplus (eval_buy_surplus),
      .out_sell_surplus(eval_sell_surplus)
  );

  bw_unx_pick u_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (start),
      .in_valid         (eval_valid),
      .in_cand          (eval_cand),
      .in_last          (eval_last),
      .in_tick          (eval_tick),
      .in_head          (eval_head),
      .in_volume        (eval_volume),
      .in_abs_surplus   (eval_abs),
      .in_buy_surplus   (eval_buy_surplus),
      .in_sell_surplus  (eval_sell_surplus),
      .done             (pick_done),
      .done_tick        (pick_tick),
      .done_head        (pick_head),
      .done_volume      (pick_volume),
      .done_buy_surplus (pick_buy_surplus),
      .done_sell_surplus(pick_sell_surplus)
  );

  bw_unx_beyond u_beyond (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (start),
      .agg_valid     (agg_scan_rsp_valid),
      .agg_buy_entry (agg_scan_rsp_buy_entry),
      .agg_sell_entry(agg_scan_rsp_sell_entry),
      .ready         (beyond_ready),
      .high_test     (beyond_high_test),
      .low_test      (beyond_low_test),
      .zero_high     (beyond_zero_high),
      .zero_low      (beyond_zero_low),
      .demand        (total_demand),
      .supply        (total_supply)
  );

  // Read the side totals once per job
  always @(posedge clk) begin
    if (!rst_n) agg_req_valid_reg <= 1'b0;
    else agg_req_valid_reg <= start;
  end

  // Add the unconditional totals in two halves
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the total of each queue counts
  wire [`BW_AGG_Q_W-1:0] buy_market = agg_scan_rsp_buy_entry[`BW_AGG_MARKET];
  wire [`BW_AGG_Q_W-1:0] buy_through = agg_scan_rsp_buy_entry[`BW_AGG_THROUGH];
  wire [`BW_AGG_Q_W-1:0] sell_market = agg_scan_rsp_sell_entry[`BW_AGG_MARKET];
  wire [`BW_AGG_Q_W-1:0] sell_through = agg_scan_rsp_sell_entry[`BW_AGG_THROUGH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      SUM_W-1:0] buy_inband = agg_scan_rsp_buy_entry[`BW_AGG_INBAND];
  wire [      SUM_W-1:0] buy_market_total = buy_market[`BW_AGG_Q_TOTAL];
  wire [      SUM_W-1:0] buy_through_total = buy_through[`BW_AGG_Q_TOTAL];
  wire [      SUM_W-1:0] sell_market_total = sell_market[`BW_AGG_Q_TOTAL];
  wire [      SUM_W-1:0] sell_through_total = sell_through[`BW_AGG_Q_TOTAL];

  always @(posedge clk) begin
    if (!rst_n) totals_lo_valid_reg <= 1'b0;
    else totals_lo_valid_reg <= agg_scan_rsp_valid;
  end

  always @(posedge clk) begin
    if (agg_scan_rsp_valid) begin
      buy_total_lo_reg <= {2'b00, buy_market_total[HALF-1:0]} + {2'b00, buy_through_total[HALF-1:0]} +
          {2'b00, buy_inband[HALF-1:0]};
      sell_total_lo_reg <= {1'b0, sell_market_total[HALF-1:0]} + {1'b0, sell_through_total[HALF-1:0]};
      buy_market_hi_reg <= buy_market_total[SUM_W-1:HALF];
      buy_through_hi_reg <= buy_through_total[SUM_W-1:HALF];
      buy_inband_hi_reg <= buy_inband[SUM_W-1:HALF];
      sell_market_hi_reg <= sell_market_total[SUM_W-1:HALF];
      sell_through_hi_reg <= sell_through_total[SUM_W-1:HALF];
    end
    if (totals_lo_valid_reg) begin
      buy_const_reg <= {
        buy_market_hi_reg + buy_through_hi_reg + buy_inband_hi_reg + {{(HALF - 2) {1'b0}}, buy_total_lo_reg[HALF+1:HALF]},
        buy_total_lo_reg[HALF-1:0]
      };
      sell_const_reg <= {
        sell_market_hi_reg + sell_through_hi_reg + {{(HALF - 1) {1'b0}}, sell_total_lo_reg[HALF]},
        sell_total_lo_reg[HALF-1:0]
      };
    end
  end

  // Check the chosen price against the collar
  wire [`BW_TICK_W-1:0] collar_low = job_aux[`BW_AUX_COLLAR_LO];
  wire [`BW_TICK_W-1:0] collar_high = job_aux[`BW_AUX_COLLAR_HI];
  wire [7:0] ext_count = job_aux[`BW_AUX_EXT_COUNT];
  wire [7:0] ext_max = job_aux[`BW_AUX_EXT_MAX];
  wire [`BW_TICK_W-1:0] ext_step = job_aux[`BW_AUX_EXT_STEP];
  wire no_cross = (pick_volume == {SUM_W{1'b0}});
  wire beyond_high = (beyond_high_test && !no_cross && pick_buy_surplus) || beyond_zero_high;
  wire beyond_low = (beyond_low_test && !no_cross && pick_sell_surplus) || beyond_zero_low;
  wire beyond = beyond_high || beyond_low;
  wire breach_low = beyond ? beyond_low : (pick_tick < collar_low);
  wire breach_high = beyond ? beyond_high : (pick_tick > collar_high);
  wire [`BW_TICK_W-1:0] report_tick = beyond ? (beyond_high ? TICK_MAX : TICK_MIN) : pick_tick;
  wire [SUM_W-1:0] report_volume = beyond ? (beyond_high ? total_supply : total_demand) : pick_volume;
  wire may_extend = ext_count < ext_max;
  wire [`BW_TICK_W:0] widened_high = {1'b0, collar_high} + {1'b0, ext_step};
  wire [`BW_TICK_W-1:0] new_low = breach_low ? ((collar_low > ext_step) ? collar_low - ext_step : {`BW_TICK_W{1'b0}}) :
      collar_low;
  wire [`BW_TICK_W-1:0] new_high = breach_high ? (widened_high[`BW_TICK_W] ? TICK_MAX : widened_high[`BW_TICK_W-1:0]) :
      collar_high;

  reg [AUX_W-1:0] extend_aux;
  always @(*) begin
    extend_aux = {{(AUX_W - JOB_AUX_W) {1'b0}}, job_aux};
    extend_aux[`BW_AUX_COLLAR_LO] = new_low;
    extend_aux[`BW_AUX_COLLAR_HI] = new_high;
    extend_aux[`BW_AUX_EXT_COUNT] = ext_count + 8'd1;
    extend_aux[`BW_AUX_BREACH_HIGH] = breach_high;
    extend_aux[`BW_AUX_CAND_TICK] = report_tick;
    extend_aux[`BW_AUX_BEYOND] = beyond;
  end

  // Run one job at a time and hold the decision until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= STATE_IDLE;
      instrument_reg  <= {`BW_INSTR_W{1'b0}};
      dec_valid_reg   <= 1'b0;
      dec_outcome_reg <= `BW_OUT_NO_CROSS;
      dec_tick_reg    <= REF_INDEX;
      dec_volume_reg  <= {SUM_W{1'b0}};
      dec_use_ref_reg <= 1'b0;
      dec_head_reg    <= {`BW_HANDLE_W{1'b0}};
      dec_aux_reg     <= {AUX_W{1'b0}};
      dec_beyond_reg  <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg      <= STATE_SCAN;
            instrument_reg <= job_instrument;
          end
        end
        STATE_SCAN: begin
          if (pick_done) state_reg <= STATE_DECIDE;
        end
        STATE_DECIDE: begin
          state_reg      <= STATE_OFFER;
          dec_valid_reg  <= 1'b1;
          dec_head_reg   <= pick_head;
          dec_aux_reg    <= {{(AUX_W - JOB_AUX_W) {1'b0}}, job_aux};
          dec_beyond_reg <= beyond;
          if (no_cross && !beyond) begin
            dec_outcome_reg <= `BW_OUT_NO_CROSS;
            dec_tick_reg    <= REF_INDEX;
            dec_volume_reg  <= {SUM_W{1'b0}};
            dec_use_ref_reg <= 1'b1;
          end else begin
            dec_tick_reg    <= report_tick;
            dec_volume_reg  <= report_volume;
            dec_use_ref_reg <= !beyond && (pick_tick == REF_INDEX);
            if (!(breach_low || breach_high)) dec_outcome_reg <= `BW_OUT_TRADE;
            else if (may_extend) begin
              dec_outcome_reg <= `BW_OUT_EXTEND;
              dec_aux_reg     <= extend_aux;
            end else dec_outcome_reg <= `BW_OUT_NO_TRADE;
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

  assign agg_scan_req_valid      = agg_req_valid_reg;
  assign agg_scan_req_instrument = instrument_reg;
  assign dec_valid               = dec_valid_reg;
  assign dec_instrument          = instrument_reg;
  assign dec_outcome             = dec_outcome_reg;
  assign dec_tick                = dec_tick_reg;
  assign dec_volume              = dec_volume_reg;
  assign dec_use_ref             = dec_use_ref_reg;
  assign dec_ref_price           = job_price;
  assign dec_head                = dec_head_reg;
  assign dec_aux                 = dec_aux_reg;
  assign dec_beyond              = dec_beyond_reg;
  assign busy                    = job_valid || (state_reg != STATE_IDLE);

endmodule
