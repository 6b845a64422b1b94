// Scan candidate stream

`include "bw_defs.vh"

module bw_unx_cand (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     start,
    input  wire [  `BW_INSTR_W-1:0] start_instrument,
    output wire [  `BW_INSTR_W-1:0] bmp_scan_sum_instrument,
    input  wire [`BW_BAND_ROWS-1:0] bmp_scan_sum_buy,
    input  wire [`BW_BAND_ROWS-1:0] bmp_scan_sum_sell,
    input  wire [`BW_BAND_ROWS-1:0] bmp_scan_sum_buy_io,
    input  wire [`BW_BAND_ROWS-1:0] bmp_scan_sum_sell_io,
    output wire                     bmp_scan_req_valid,
    output wire [  `BW_INSTR_W-1:0] bmp_scan_req_instrument,
    output wire [    `BW_ROW_W-1:0] bmp_scan_req_row,
    input  wire                     bmp_scan_rsp_valid,
    input  wire [`BW_WORD_BITS-1:0] bmp_scan_rsp_buy_word,
    input  wire [`BW_WORD_BITS-1:0] bmp_scan_rsp_sell_word,
    input  wire [`BW_WORD_BITS-1:0] bmp_scan_rsp_buy_io_word,
    input  wire [`BW_WORD_BITS-1:0] bmp_scan_rsp_sell_io_word,
    output wire                     lvl_scan_req_valid,
    output wire [  `BW_INSTR_W-1:0] lvl_scan_req_instrument,
    output wire [   `BW_TICK_W-1:0] lvl_scan_req_tick,
    output wire                     token_valid,
    output wire                     token_cand,
    output wire                     token_last,
    output wire [   `BW_TICK_W-1:0] token_tick
);

  localparam integer ROWS = `BW_BAND_ROWS;
  localparam integer WORD = `BW_WORD_BITS;
  localparam integer INDEX_W = $clog2(WORD);
  localparam integer ROW_DEPTH = 8;
  localparam integer ROW_COUNT_W = 4;
  localparam integer ROW_ENTRY_W = `BW_ROW_W + WORD;
  localparam [`BW_TICK_W-1:0] REF_INDEX = `BW_REF_INDEX;
  localparam [`BW_ROW_W-1:0] REF_ROW = REF_INDEX[`BW_TICK_W-1:INDEX_W];
  localparam [INDEX_W-1:0] REF_BIT = REF_INDEX[INDEX_W-1:0];
  localparam integer BMP_LATENCY = 2;
  localparam integer LVL_LATENCY = 3;

  // Lowest set bit of a row word
  function [WORD-1:0] below_mask;
    input [WORD-1:0] word;
    integer shift;
    reg [WORD-1:0] prefix;
    begin
      prefix = word;
      for (shift = 1; shift < WORD; shift = shift * 2) prefix = prefix | (prefix << shift);
      below_mask = prefix << 1;
    end
  endfunction

  function [INDEX_W-1:0] onehot_index;
    input [WORD-1:0] onehot;
    integer bit_index;
    begin
      onehot_index = {INDEX_W{1'b0}};
      for (bit_index = 0; bit_index < WORD; bit_index = bit_index + 1)
      if (onehot[bit_index]) onehot_index = onehot_index | bit_index[INDEX_W-1:0];
    end
  endfunction

  reg [`BW_INSTR_W-1:0] instrument_reg;
  reg sum_wait_reg;
  reg sum_pending_reg;
  reg scanning_reg;
  reg [ROWS-1:0] rows_left_reg;
  reg [ROW_COUNT_W-1:0] inflight_reg;
  reg row_req_valid_reg;
  reg [`BW_ROW_W-1:0] row_req_row_reg;
  reg [`BW_ROW_W-1:0] row_tag_reg[0:BMP_LATENCY-1];
  reg [WORD-1:0] word_reg;
  reg [`BW_ROW_W-1:0] word_row_reg;
  reg probe_valid_reg;
  reg probe_cand_reg;
  reg probe_last_reg;
  reg [`BW_TICK_W-1:0] probe_tick_reg;
  reg tag_valid_reg[0:LVL_LATENCY-1];
  reg tag_cand_reg[0:LVL_LATENCY-1];
  reg tag_last_reg[0:LVL_LATENCY-1];
  reg [`BW_TICK_W-1:0] tag_tick_reg[0:LVL_LATENCY-1];

  wire [ROW_COUNT_W-1:0] row_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker; credits keep the FIFO from filling
  wire row_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire row_fifo_valid;
  wire [ROW_ENTRY_W-1:0] row_fifo_data;
  wire row_fifo_pop;

  // Pick the next non-empty row while credits remain
  wire [ROWS-1:0] band_rows;
  wire [`BW_ROW_W-1:0] next_row;
  wire [ROWS-1:0] rows_rest;

  bw_unx_rows u_rows (
      .sum_buy    (bmp_scan_sum_buy),
      .sum_sell   (bmp_scan_sum_sell),
      .sum_buy_io (bmp_scan_sum_buy_io),
      .sum_sell_io(bmp_scan_sum_sell_io),
      .band_rows  (band_rows),
      .rows_left  (rows_left_reg),
      .next_row   (next_row),
      .rows_rest  (rows_rest)
  );

  wire [ROW_COUNT_W:0] row_reserved = {1'b0, inflight_reg} + {1'b0, row_count};
  wire row_credit = row_reserved < ROW_DEPTH[ROW_COUNT_W:0];
  wire row_issue = scanning_reg && (rows_left_reg != {ROWS{1'b0}}) && row_credit;

  // Merge all four planes of a returned row, with the reference always present
  wire [WORD-1:0] ref_word = {{(WORD - 1) {1'b0}}, 1'b1} << REF_BIT;
  wire [        WORD-1:0] row_union =
      bmp_scan_rsp_buy_word | bmp_scan_rsp_sell_word | bmp_scan_rsp_buy_io_word | bmp_scan_rsp_sell_io_word |
      ((row_tag_reg[BMP_LATENCY-1] == REF_ROW) ? ref_word : {WORD{1'b0}});

  // Take the lowest band index of the current word
  wire [WORD-1:0] word_below = below_mask(word_reg);
  wire [WORD-1:0] word_lowest = word_reg & ~word_below;
  wire [WORD-1:0] word_rest = word_reg & word_below;
  wire word_has = (word_reg != {WORD{1'b0}});
  wire rows_done = (rows_left_reg == {ROWS{1'b0}}) && (inflight_reg == {ROW_COUNT_W{1'b0}});
  wire fifo_done = !row_fifo_valid && rows_done;
  wire emit_cand = scanning_reg && word_has;
  wire emit_last = emit_cand && (word_rest == {WORD{1'b0}}) && fifo_done;
  wire emit_end = scanning_reg && !word_has && fifo_done && !sum_wait_reg && !sum_pending_reg;
  wire load_word = scanning_reg && row_fifo_valid && (!word_has || (word_rest == {WORD{1'b0}}));
  assign row_fifo_pop = load_word;

  bw_fifo #(
      .WIDTH  (ROW_ENTRY_W),
      .DEPTH  (ROW_DEPTH),
      .COUNT_W(ROW_COUNT_W)
  ) u_row_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(bmp_scan_rsp_valid && scanning_reg),
      .s_ready(row_fifo_ready),
      .s_data ({row_tag_reg[BMP_LATENCY-1], row_union}),
      .m_valid(row_fifo_valid),
      .m_ready(row_fifo_pop),
      .m_data (row_fifo_data),
      .count  (row_count)
  );

  // Sequence the summary read and the row reads
  always @(posedge clk) begin
    if (!rst_n) begin
      instrument_reg    <= {`BW_INSTR_W{1'b0}};
      sum_wait_reg      <= 1'b0;
      sum_pending_reg   <= 1'b0;
      scanning_reg      <= 1'b0;
      rows_left_reg     <= {ROWS{1'b0}};
      inflight_reg      <= {ROW_COUNT_W{1'b0}};
      row_req_valid_reg <= 1'b0;
      row_req_row_reg   <= {`BW_ROW_W{1'b0}};
    end else begin
      row_req_valid_reg <= row_issue;
      if (row_issue) row_req_row_reg <= next_row;

      if (row_issue && !(bmp_scan_rsp_valid && scanning_reg)) inflight_reg <= inflight_reg + 1'b1;
      else if (!row_issue && bmp_scan_rsp_valid && scanning_reg)
        inflight_reg <= inflight_reg - 1'b1;

      sum_pending_reg <= sum_wait_reg;
      if (start) begin
        instrument_reg <= start_instrument;
        sum_wait_reg   <= 1'b1;
        scanning_reg   <= 1'b1;
        rows_left_reg  <= {ROWS{1'b0}};
      end else if (sum_wait_reg) begin
        sum_wait_reg <= 1'b0;
      end else if (sum_pending_reg) begin
        rows_left_reg <= band_rows;
      end else begin
        if (row_issue) rows_left_reg <= rows_rest;
        if (emit_last || emit_end) scanning_reg <= 1'b0;
      end
    end
  end

  // Carry the row number alongside the fixed read latency
  integer stage;
  always @(posedge clk) begin
    row_tag_reg[0] <= row_req_row_reg;
    for (stage = 1; stage < BMP_LATENCY; stage = stage + 1)
    row_tag_reg[stage] <= row_tag_reg[stage-1];
  end

  // Walk the current word one band index per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg        <= {WORD{1'b0}};
      word_row_reg    <= {`BW_ROW_W{1'b0}};
      probe_valid_reg <= 1'b0;
      probe_cand_reg  <= 1'b0;
      probe_last_reg  <= 1'b0;
      probe_tick_reg  <= {`BW_TICK_W{1'b0}};
    end else begin
      if (start) word_reg <= {WORD{1'b0}};
      else if (load_word) begin
        word_reg     <= row_fifo_data[WORD-1:0];
        word_row_reg <= row_fifo_data[ROW_ENTRY_W-1:WORD];
      end else if (emit_cand) word_reg <= word_rest;

      probe_valid_reg <= emit_cand || emit_end;
      probe_cand_reg  <= emit_cand;
      probe_last_reg  <= emit_last || emit_end;
      if (emit_cand) probe_tick_reg <= {word_row_reg, onehot_index(word_lowest)};
    end
  end

  // Align each token with its level response
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < LVL_LATENCY; stage = stage + 1) begin
        tag_valid_reg[stage] <= 1'b0;
        tag_cand_reg[stage]  <= 1'b0;
        tag_last_reg[stage]  <= 1'b0;
        tag_tick_reg[stage]  <= {`BW_TICK_W{1'b0}};
      end
    end else begin
      tag_valid_reg[0] <= probe_valid_reg;
      tag_cand_reg[0]  <= probe_cand_reg;
      tag_last_reg[0]  <= probe_last_reg;
      tag_tick_reg[0]  <= probe_tick_reg;
      for (stage = 1; stage < LVL_LATENCY; stage = stage + 1) begin
        tag_valid_reg[stage] <= tag_valid_reg[stage-1];
        tag_cand_reg[stage]  <= tag_cand_reg[stage-1];
        tag_last_reg[stage]  <= tag_last_reg[stage-1];
        tag_tick_reg[stage]  <= tag_tick_reg[stage-1];
      end
    end
  end

  assign bmp_scan_sum_instrument = instrument_reg;
  assign bmp_scan_req_valid      = row_req_valid_reg;
  assign bmp_scan_req_instrument = instrument_reg;
  assign bmp_scan_req_row        = row_req_row_reg;
  assign lvl_scan_req_valid      = probe_valid_reg && probe_cand_reg;
  assign lvl_scan_req_instrument = instrument_reg;
  assign lvl_scan_req_tick       = probe_tick_reg;
  assign token_valid             = tag_valid_reg[LVL_LATENCY-1];
  assign token_cand              = tag_cand_reg[LVL_LATENCY-1];
  assign token_last              = tag_last_reg[LVL_LATENCY-1];
  assign token_tick              = tag_tick_reg[LVL_LATENCY-1];

endmodule
