// Indicative job sequence

`include "bw_defs.vh"

module bw_unx_ind_job (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       commit_valid,
    input  wire [                3:0] commit_code,
    input  wire [    `BW_INSTR_W-1:0] commit_instrument,
    input  wire                       uncross_waiting,
    input  wire                       unx_idle,
    input  wire                       ind_job_valid,
    output wire                       ind_job_ready,
    input  wire [    `BW_INSTR_W-1:0] ind_job_instrument,
    input  wire                       ind_sync,
    input  wire [ `BW_BOOK_VER_W-1:0] ver_version,
    input  wire                       lvl_rsp_buy_found,
    input  wire [   `BW_HANDLE_W-1:0] lvl_rsp_buy_head,
    input  wire                       lvl_rsp_sell_found,
    input  wire [   `BW_HANDLE_W-1:0] lvl_rsp_sell_head,
    input  wire                       figures_valid,
    input  wire [     `BW_TICK_W-1:0] pick_tick,
    input  wire                       no_cross,
    input  wire                       beyond,
    input  wire [      `BW_SUM_W-1:0] figures_volume,
    input  wire [      `BW_SUM_W-1:0] figures_imbalance,
    input  wire                       figures_sell,
    input  wire [      `BW_SUM_W-1:0] book_abs,
    input  wire                       book_sell,
    output wire                       active,
    output wire                       scan_start,
    output wire                       scanning,
    output wire                       abandon,
    output wire                       flush_active,
    output wire [    `BW_INSTR_W-1:0] instrument,
    output wire                       reread,
    output wire                       reread_fire,
    output wire [     `BW_TICK_W-1:0] reread_tick,
    output wire                       sync_req,
    output wire                       ver_keep,
    output wire                       price_req_valid,
    input  wire                       price_req_ready,
    output wire [   `BW_HANDLE_W-1:0] price_req_handle,
    input  wire                       price_rsp_valid,
    input  wire [    `BW_PRICE_W-1:0] price_rsp_price,
    output wire                       res_valid,
    output wire                       res_abandoned,
    output wire [`BW_IND_FLAGS_W-1:0] res_flags,
    output wire [    `BW_PRICE_W-1:0] res_price,
    output wire [      `BW_SUM_W-1:0] res_volume,
    output wire [      `BW_SUM_W-1:0] res_imbalance
);

  localparam integer SUM_W = `BW_SUM_W;
  localparam integer FLAGS_W = `BW_IND_FLAGS_W;
  localparam integer LVL_LATENCY = 3;
  localparam integer FLUSH_W = 4;
  localparam integer RETRY_W = 3;
  localparam [FLUSH_W-1:0] FLUSH_CYCLES = 4'd12;
  localparam [RETRY_W-1:0] RETRY_MAX = 3'd7;
  localparam [`BW_TICK_W-1:0] REF_INDEX = `BW_REF_INDEX;
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_WAIT = 3'd1;
  localparam [2:0] STATE_SCAN = 3'd2;
  localparam [2:0] STATE_LEVEL = 3'd3;
  localparam [2:0] STATE_PRICE = 3'd4;
  localparam [2:0] STATE_DONE = 3'd5;

  reg [2:0] state_reg;
  reg [`BW_INSTR_W-1:0] instrument_reg;
  reg [FLUSH_W-1:0] flush_reg;
  reg [RETRY_W-1:0] retry_reg;
  reg [`BW_BOOK_VER_W-1:0] price_version_reg;
  reg [LVL_LATENCY-1:0] reread_tag_reg;
  reg reread_wait_reg;
  reg price_wait_reg;
  reg [`BW_HANDLE_W-1:0] price_handle_reg;
  reg [`BW_PRICE_W-1:0] price_reg;
  reg [`BW_TICK_W-1:0] win_tick_reg;
  reg [SUM_W-1:0] win_abs_reg;
  reg win_sell_reg;
  reg win_no_cross_reg;
  reg win_beyond_reg;
  reg [SUM_W-1:0] win_report_reg;
  reg res_valid_reg;
  reg res_abandoned_reg;
  reg [FLAGS_W-1:0] res_flags_reg;
  reg [`BW_PRICE_W-1:0] res_price_reg;
  reg [SUM_W-1:0] res_volume_reg;
  reg [SUM_W-1:0] res_imbalance_reg;

  // An uncross waiting or a phase change of the scanned instrument ends the job
  wire notice_phase = commit_valid && (commit_instrument == instrument_reg) &&
      ((commit_code == `BW_OP_UNCROSS) || (commit_code == `BW_OP_STATE));
  wire reread_back = reread_tag_reg[LVL_LATENCY-1];
  wire reread_found = lvl_rsp_buy_found || lvl_rsp_sell_found;
  wire price_back = (state_reg == STATE_PRICE) && price_wait_reg && price_rsp_valid;
  // The price holds when no book change of the instrument committed since the level was read at a sync point
  wire price_kept = (ver_version == price_version_reg);
  wire retry_out = price_back && !price_kept && (retry_reg == RETRY_MAX);
  assign active = (state_reg != STATE_IDLE);
  assign abandon = active && (uncross_waiting || notice_phase || retry_out ||
      ((state_reg == STATE_LEVEL) && reread_back && !reread_found));
  assign flush_active = (flush_reg != {FLUSH_W{1'b0}});

  // Take a job when nothing else waits, and start it at the engine's next settled point
  assign ind_job_ready = unx_idle && !active && !uncross_waiting && !flush_active;
  wire accept = ind_job_valid && ind_job_ready;
  // Start in a settled cycle, from the second cycle of the job on, when the version port reads the
  // job's instrument: the tables then hold the book at the version read
  assign scan_start  = (state_reg == STATE_WAIT) && ind_sync && !abandon;

  // Re-read the winning level at a sync point, at scan priority, for a live order whose price is the
  // level's price; its handle stays live while the instrument's version stands still
  assign reread_fire = (state_reg == STATE_LEVEL) && !reread_wait_reg && ind_sync;
  wire price_fire = (state_reg == STATE_PRICE) && !price_wait_reg && price_req_ready;

  always @(posedge clk) begin
    if (!rst_n || abandon) reread_tag_reg <= {LVL_LATENCY{1'b0}};
    else reread_tag_reg <= {reread_tag_reg[LVL_LATENCY-2:0], reread_fire};
  end

  // Step the job and give one result per job
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= STATE_IDLE;
      instrument_reg    <= {`BW_INSTR_W{1'b0}};
      flush_reg         <= {FLUSH_W{1'b0}};
      retry_reg         <= {RETRY_W{1'b0}};
      price_version_reg <= {`BW_BOOK_VER_W{1'b0}};
      reread_wait_reg   <= 1'b0;
      price_wait_reg    <= 1'b0;
      res_valid_reg     <= 1'b0;
      res_abandoned_reg <= 1'b0;
    end else begin
      res_valid_reg     <= 1'b0;
      res_abandoned_reg <= 1'b0;
      if (flush_active) flush_reg <= flush_reg - 1'b1;

      if (abandon) begin
        state_reg         <= STATE_IDLE;
        flush_reg         <= FLUSH_CYCLES;
        reread_wait_reg   <= 1'b0;
        price_wait_reg    <= 1'b0;
        res_valid_reg     <= 1'b1;
        res_abandoned_reg <= 1'b1;
      end else begin
        case (state_reg)
          STATE_IDLE: begin
            if (accept) begin
              state_reg      <= STATE_WAIT;
              instrument_reg <= ind_job_instrument;
            end
          end
          STATE_WAIT: begin
            if (scan_start) state_reg <= STATE_SCAN;
          end
          STATE_SCAN: begin
            if (figures_valid) begin
              win_tick_reg     <= pick_tick;
              win_abs_reg      <= figures_imbalance;
              win_sell_reg     <= figures_sell;
              win_no_cross_reg <= no_cross;
              win_beyond_reg   <= beyond;
              win_report_reg   <= figures_volume;
              // No price read beyond the band, at the reference or without a cross
              retry_reg        <= {RETRY_W{1'b0}};
              if (beyond || no_cross || (pick_tick == REF_INDEX)) state_reg <= STATE_DONE;
              else state_reg <= STATE_LEVEL;
            end
          end
          STATE_LEVEL: begin
            if (reread_fire) begin
              reread_wait_reg   <= 1'b1;
              price_version_reg <= ver_version;
            end
            if (reread_back) begin
              reread_wait_reg <= 1'b0;
              state_reg <= STATE_PRICE;
              price_handle_reg <= lvl_rsp_buy_found ? lvl_rsp_buy_head : lvl_rsp_sell_head;
            end
          end
          STATE_PRICE: begin
            if (price_fire) price_wait_reg <= 1'b1;
            // Read again at a new sync point when the instrument's book moved on meanwhile
            if (price_back) begin
              price_wait_reg <= 1'b0;
              price_reg      <= price_rsp_price;
              if (price_kept) begin
                state_reg <= STATE_DONE;
              end else begin
                state_reg <= STATE_LEVEL;
                retry_reg <= retry_reg + 1'b1;
              end
            end
          end
          STATE_DONE: begin
            state_reg     <= STATE_IDLE;
            res_valid_reg <= 1'b1;
          end
          default: begin
            state_reg <= STATE_IDLE;
          end
        endcase
      end
    end
  end

  // Build the figures; beyond the band the price is 0 and the volume the far side's total, and the
  // imbalance still comes from the band
  wire use_ref = !win_beyond_reg && (win_no_cross_reg || (win_tick_reg == REF_INDEX));
  always @(posedge clk) begin
    if (state_reg == STATE_DONE) begin
      res_flags_reg <= {FLAGS_W{1'b0}};
      res_flags_reg[`BW_IND_NO_CROSS] <= win_no_cross_reg && !win_beyond_reg;
      res_flags_reg[`BW_IND_REF_PRICE] <= use_ref;
      res_flags_reg[`BW_IND_BEYOND] <= win_beyond_reg;
      res_price_reg <= (use_ref || win_beyond_reg) ? {`BW_PRICE_W{1'b0}} : price_reg;
      res_volume_reg <= win_no_cross_reg && !win_beyond_reg ? {SUM_W{1'b0}} : win_report_reg;
      if (win_no_cross_reg) begin
        res_imbalance_reg           <= book_abs;
        res_flags_reg[`BW_IND_SELL] <= book_sell;
      end else begin
        res_imbalance_reg           <= win_abs_reg;
        res_flags_reg[`BW_IND_SELL] <= win_sell_reg;
      end
    end
  end

  assign scanning         = (state_reg == STATE_SCAN);
  assign instrument       = instrument_reg;
  assign reread           = (state_reg == STATE_LEVEL);
  assign reread_tick      = win_tick_reg;
  assign sync_req         = (state_reg == STATE_LEVEL) && !reread_wait_reg;
  assign ver_keep         = (state_reg == STATE_LEVEL) || (state_reg == STATE_PRICE);
  assign price_req_valid  = (state_reg == STATE_PRICE) && !price_wait_reg;
  assign price_req_handle = price_handle_reg;
  assign res_valid        = res_valid_reg;
  assign res_abandoned    = res_abandoned_reg;
  assign res_flags        = res_flags_reg;
  assign res_price        = res_price_reg;
  assign res_volume       = res_volume_reg;
  assign res_imbalance    = res_imbalance_reg;

endmodule
