// Bitmap proof harness

`include "bw_defs.vh"

module bw_formal_bmp #(
    parameter integer INSTRUMENTS = 2,
    parameter integer INDEX_W = 1,
    parameter integer WALK_BOUND = 12,
    parameter integer ENG_BOUND = 16,
    // Whether the scan and the sell walker send requests
    parameter integer SCAN = 1,
    parameter integer SELL = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  eng_request,
    input  wire                  eng_set,
    input  wire [   INDEX_W-1:0] eng_instrument,
    input  wire                  eng_side,
    input  wire                  eng_io,
    input  wire [`BW_TICK_W-1:0] eng_tick,
    input  wire [   INDEX_W-1:0] sum_instrument,
    input  wire                  scan_request,
    input  wire                  scan_low,
    input  wire [   INDEX_W-1:0] scan_instrument,
    input  wire [ `BW_ROW_W-1:0] scan_row,
    input  wire                  buy_request,
    input  wire                  buy_continue,
    input  wire [   INDEX_W-1:0] buy_instrument,
    input  wire                  buy_side,
    input  wire                  buy_io,
    input  wire [`BW_TICK_W-1:0] buy_tick,
    input  wire                  buy_down,
    input  wire                  sell_request,
    input  wire                  sell_continue,
    input  wire [   INDEX_W-1:0] sell_instrument,
    input  wire                  sell_side,
    input  wire                  sell_io,
    input  wire [`BW_TICK_W-1:0] sell_tick,
    input  wire                  sell_down,
    output wire                  init_done,
    output wire                  eng_fire,
    output wire                  eng_fill_writeback,
    output wire                  scan_answer,
    output wire                  buy_fire,
    output wire                  buy_fire_continued,
    output wire                  buy_answer,
    output wire                  buy_answer_fast,
    output wire                  buy_answer_crossed,
    output wire                  sell_fire,
    output wire                  sell_fire_continued,
    output wire                  sell_answer,
    output wire                  sell_answer_fast,
    output wire                  sell_answer_crossed
);

  localparam integer TICK_W = `BW_TICK_W;
  localparam integer ROW_W = `BW_ROW_W;
  localparam integer ROWS = `BW_BAND_ROWS;
  localparam integer WORD_BITS = `BW_WORD_BITS;
  localparam integer BIT_W = TICK_W - ROW_W;
  localparam integer PLANES = `BW_BMP_PLANES;
  localparam integer PLANE_W = `BW_BMP_PLANE_W;
  localparam integer ROW_DATA_W = `BW_BMP_ROW_DATA_W;
  localparam integer TICKS = ROWS * WORD_BITS;
  localparam integer SLOTS = INSTRUMENTS * PLANES;
  localparam integer SHADOW_W = SLOTS * TICKS;
  localparam integer SUM_W = PLANES * ROWS;
  localparam integer AGE_W = 5;

  // Refuse widths that do not tile the band, which the unit takes for granted
  generate
    if ((ROWS != (1 << ROW_W)) || (WORD_BITS != (1 << BIT_W)) || (INSTRUMENTS != (1 << INDEX_W))) begin : g_size
      $error("bitmap widths do not tile the band");
    end
  endgenerate

  // The proof starts from this value, and the testbench drives reset itself
  /* verilator lint_off PROCASSINIT */
  reg first_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) first_reg <= 1'b0;

`ifdef BW_PROOF
  // Reset in the first cycle only
  always @(*) assume (rst_n == !first_reg);
`endif

  wire live = rst_n && !first_reg;
  reg  live_reg;

  always @(posedge clk) live_reg <= live;

  // Word of one plane and row of the shadow
  function [WORD_BITS-1:0] shadow_word;
    input [SHADOW_W-1:0] bits;
    input [INDEX_W-1:0] instrument;
    input [PLANE_W-1:0] plane;
    input [ROW_W-1:0] row;
    begin
      shadow_word = bits[{instrument, plane}*TICKS+row*WORD_BITS+:WORD_BITS];
    end
  endfunction

  // All four plane words of one row of the shadow
  function [ROW_DATA_W-1:0] shadow_row;
    input [SHADOW_W-1:0] bits;
    input [INDEX_W-1:0] instrument;
    input [ROW_W-1:0] row;
    integer p;
    begin
      for (p = 0; p < PLANES; p = p + 1)
      shadow_row[p*WORD_BITS+:WORD_BITS] = shadow_word(bits, instrument, p[PLANE_W-1:0], row);
    end
  endfunction

  // Row occupancy of every plane of one instrument, in the summary port's order
  function [SUM_W-1:0] shadow_summary;
    input [SHADOW_W-1:0] bits;
    input [INDEX_W-1:0] instrument;
    integer p;
    integer r;
    begin
      for (p = 0; p < PLANES; p = p + 1) begin
        for (r = 0; r < ROWS; r = r + 1)
        shadow_summary[p*ROWS+r] = |shadow_word(bits, instrument, p[PLANE_W-1:0], r[ROW_W-1:0]);
      end
    end
  endfunction

  // Engine requester: a change held until it is taken
  reg eng_pend_reg;
  reg eng_pend_set_reg;
  reg [INDEX_W-1:0] eng_pend_instrument_reg;
  reg [PLANE_W-1:0] eng_pend_plane_reg;
  reg [TICK_W-1:0] eng_pend_tick_reg;

  wire eng_req_valid = rst_n && (eng_pend_reg || eng_request);
  wire eng_req_ready;
  wire eng_cur_set = eng_pend_reg ? eng_pend_set_reg : eng_set;
  wire [INDEX_W-1:0] eng_cur_instrument = eng_pend_reg ? eng_pend_instrument_reg : eng_instrument;
  wire [PLANE_W-1:0] eng_cur_plane = eng_pend_reg ? eng_pend_plane_reg : {eng_io, eng_side};
  wire [TICK_W-1:0] eng_cur_tick = eng_pend_reg ? eng_pend_tick_reg : eng_tick;
  assign eng_fire = eng_req_valid && eng_req_ready;

  // Scan requester: a row read held until it is taken
  reg scan_pend_reg;
  reg scan_pend_low_reg;
  reg [INDEX_W-1:0] scan_pend_instrument_reg;
  reg [ROW_W-1:0] scan_pend_row_reg;

  wire scan_req_valid = rst_n && (SCAN != 0) && (scan_pend_reg || scan_request);
  wire scan_req_ready;
  wire scan_cur_low = scan_pend_reg ? scan_pend_low_reg : scan_low;
  wire [INDEX_W-1:0] scan_cur_instrument = scan_pend_reg ? scan_pend_instrument_reg : scan_instrument;
  wire [ROW_W-1:0] scan_cur_row = scan_pend_reg ? scan_pend_row_reg : scan_row;
  wire scan_fire = scan_req_valid && scan_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_pend_reg  <= 1'b0;
      scan_pend_reg <= 1'b0;
    end else begin
      eng_pend_reg  <= eng_req_valid && !eng_req_ready;
      scan_pend_reg <= scan_req_valid && !scan_req_ready;
    end
  end

  always @(posedge clk) begin
    eng_pend_set_reg         <= eng_cur_set;
    eng_pend_instrument_reg  <= eng_cur_instrument;
    eng_pend_plane_reg       <= eng_cur_plane;
    eng_pend_tick_reg        <= eng_cur_tick;
    scan_pend_low_reg        <= scan_cur_low;
    scan_pend_instrument_reg <= scan_cur_instrument;
    scan_pend_row_reg        <= scan_cur_row;
  end

  // Shadow bitmap, changed by every change the unit takes
  reg [SHADOW_W-1:0] shadow_reg;

  always @(posedge clk) begin
    if (!rst_n) shadow_reg <= {SHADOW_W{1'b0}};
    else if (eng_fire)
      shadow_reg[{eng_cur_instrument, eng_cur_plane}*TICKS+eng_cur_tick] <= eng_cur_set;
  end

  // Unit under proof
  wire walk_buy_req_valid;
  wire walk_buy_req_ready;
  wire [`BW_INSTR_W-1:0] walk_buy_req_instrument;
  wire walk_buy_req_side;
  wire walk_buy_req_io;
  wire [TICK_W-1:0] walk_buy_req_tick;
  wire walk_buy_req_down;
  wire walk_buy_rsp_valid;
  wire walk_buy_rsp_found;
  wire [TICK_W-1:0] walk_buy_rsp_tick;
  wire walk_sell_req_valid;
  wire walk_sell_req_ready;
  wire [`BW_INSTR_W-1:0] walk_sell_req_instrument;
  wire walk_sell_req_side;
  wire walk_sell_req_io;
  wire [TICK_W-1:0] walk_sell_req_tick;
  wire walk_sell_req_down;
  wire walk_sell_rsp_valid;
  wire walk_sell_rsp_found;
  wire [TICK_W-1:0] walk_sell_rsp_tick;
  wire [ROWS-1:0] scan_sum_buy;
  wire [ROWS-1:0] scan_sum_sell;
  wire [ROWS-1:0] scan_sum_buy_io;
  wire [ROWS-1:0] scan_sum_sell_io;
  wire scan_rsp_valid;
  wire [WORD_BITS-1:0] scan_rsp_buy_word;
  wire [WORD_BITS-1:0] scan_rsp_sell_word;
  wire [WORD_BITS-1:0] scan_rsp_buy_io_word;
  wire [WORD_BITS-1:0] scan_rsp_sell_io_word;

  bw_bmp #(
      .NUM_INSTRUMENTS(INSTRUMENTS)
  ) u_bmp (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_done               (init_done),
      .eng_req_valid           (eng_req_valid),
      .eng_req_ready           (eng_req_ready),
      .eng_req_set             (eng_cur_set),
      .eng_req_instrument      ({{(`BW_INSTR_W - INDEX_W) {1'b0}}, eng_cur_instrument}),
      .eng_req_side            (eng_cur_plane[0]),
      .eng_req_io              (eng_cur_plane[1]),
      .eng_req_tick            (eng_cur_tick),
      .scan_sum_instrument     ({{(`BW_INSTR_W - INDEX_W) {1'b0}}, sum_instrument}),
      .scan_sum_buy            (scan_sum_buy),
      .scan_sum_sell           (scan_sum_sell),
      .scan_sum_buy_io         (scan_sum_buy_io),
      .scan_sum_sell_io        (scan_sum_sell_io),
      .scan_req_valid          (scan_req_valid),
      .scan_req_low            (scan_cur_low),
      .scan_req_ready          (scan_req_ready),
      .scan_req_instrument     ({{(`BW_INSTR_W - INDEX_W) {1'b0}}, scan_cur_instrument}),
      .scan_req_row            (scan_cur_row),
      .scan_rsp_valid          (scan_rsp_valid),
      .scan_rsp_buy_word       (scan_rsp_buy_word),
      .scan_rsp_sell_word      (scan_rsp_sell_word),
      .scan_rsp_buy_io_word    (scan_rsp_buy_io_word),
      .scan_rsp_sell_io_word   (scan_rsp_sell_io_word),
      .walk_buy_req_valid      (walk_buy_req_valid),
      .walk_buy_req_ready      (walk_buy_req_ready),
      .walk_buy_req_instrument (walk_buy_req_instrument),
      .walk_buy_req_side       (walk_buy_req_side),
      .walk_buy_req_io         (walk_buy_req_io),
      .walk_buy_req_tick       (walk_buy_req_tick),
      .walk_buy_req_down       (walk_buy_req_down),
      .walk_buy_rsp_valid      (walk_buy_rsp_valid),
      .walk_buy_rsp_found      (walk_buy_rsp_found),
      .walk_buy_rsp_tick       (walk_buy_rsp_tick),
      .walk_sell_req_valid     (walk_sell_req_valid),
      .walk_sell_req_ready     (walk_sell_req_ready),
      .walk_sell_req_instrument(walk_sell_req_instrument),
      .walk_sell_req_side      (walk_sell_req_side),
      .walk_sell_req_io        (walk_sell_req_io),
      .walk_sell_req_tick      (walk_sell_req_tick),
      .walk_sell_req_down      (walk_sell_req_down),
      .walk_sell_rsp_valid     (walk_sell_rsp_valid),
      .walk_sell_rsp_found     (walk_sell_rsp_found),
      .walk_sell_rsp_tick      (walk_sell_rsp_tick)
  );

  // Walker requesters, each checking its own answers
  wire [1:0] buy_crossings;
  wire [1:0] sell_crossings;

  bw_formal_bmp_walk #(
      .INSTRUMENTS(INSTRUMENTS),
      .INDEX_W    (INDEX_W),
      .WALK_BOUND (WALK_BOUND)
  ) u_buy (
      .clk           (clk),
      .rst_n         (rst_n),
      .live          (live),
      .request       (buy_request),
      .continued     (buy_continue),
      .instrument    (buy_instrument),
      .side          (buy_side),
      .io            (buy_io),
      .tick          (buy_tick),
      .down          (buy_down),
      .req_valid     (walk_buy_req_valid),
      .req_ready     (walk_buy_req_ready),
      .req_instrument(walk_buy_req_instrument),
      .req_side      (walk_buy_req_side),
      .req_io        (walk_buy_req_io),
      .req_tick      (walk_buy_req_tick),
      .req_down      (walk_buy_req_down),
      .rsp_valid     (walk_buy_rsp_valid),
      .rsp_found     (walk_buy_rsp_found),
      .rsp_tick      (walk_buy_rsp_tick),
      .shadow        (shadow_reg),
      .eng_fire      (eng_fire),
      .eng_instrument(eng_cur_instrument),
      .eng_plane     (eng_cur_plane),
      .eng_tick      (eng_cur_tick),
      .scan_valid    (scan_req_valid),
      .fire          (buy_fire),
      .fire_continued(buy_fire_continued),
      .answer        (buy_answer),
      .answer_fast   (buy_answer_fast),
      .answer_crossed(buy_answer_crossed),
      .crossings     (buy_crossings)
  );

  bw_formal_bmp_walk #(
      .INSTRUMENTS(INSTRUMENTS),
      .INDEX_W    (INDEX_W),
      .WALK_BOUND (WALK_BOUND)
  ) u_sell (
      .clk           (clk),
      .rst_n         (rst_n),
      .live          (live),
      .request       (sell_request && (SELL != 0)),
      .continued     (sell_continue),
      .instrument    (sell_instrument),
      .side          (sell_side),
      .io            (sell_io),
      .tick          (sell_tick),
      .down          (sell_down),
      .req_valid     (walk_sell_req_valid),
      .req_ready     (walk_sell_req_ready),
      .req_instrument(walk_sell_req_instrument),
      .req_side      (walk_sell_req_side),
      .req_io        (walk_sell_req_io),
      .req_tick      (walk_sell_req_tick),
      .req_down      (walk_sell_req_down),
      .rsp_valid     (walk_sell_rsp_valid),
      .rsp_found     (walk_sell_rsp_found),
      .rsp_tick      (walk_sell_rsp_tick),
      .shadow        (shadow_reg),
      .eng_fire      (eng_fire),
      .eng_instrument(eng_cur_instrument),
      .eng_plane     (eng_cur_plane),
      .eng_tick      (eng_cur_tick),
      .scan_valid    (scan_req_valid),
      .fire          (sell_fire),
      .fire_continued(sell_fire_continued),
      .answer        (sell_answer),
      .answer_fast   (sell_answer_fast),
      .answer_crossed(sell_answer_crossed),
      .crossings     (sell_crossings)
  );

  // Scan row answers: the shadow row as it stood when the read was taken, two cycles on
  reg scan_stage1_reg;
  reg scan_stage2_reg;
  reg [ROW_DATA_W-1:0] scan_row1_reg;
  reg [ROW_DATA_W-1:0] scan_row2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_stage1_reg <= 1'b0;
      scan_stage2_reg <= 1'b0;
    end else begin
      scan_stage1_reg <= scan_fire;
      scan_stage2_reg <= scan_stage1_reg;
    end
  end

  always @(posedge clk) begin
    scan_row1_reg <= shadow_row(shadow_reg, scan_cur_instrument, scan_cur_row);
    scan_row2_reg <= scan_row1_reg;
  end

  wire [ROW_DATA_W-1:0] scan_words = {
    scan_rsp_sell_io_word, scan_rsp_buy_io_word, scan_rsp_sell_word, scan_rsp_buy_word
  };
  wire scan_timed = (scan_rsp_valid == scan_stage2_reg);
  wire scan_good = !scan_stage2_reg || (scan_words == scan_row2_reg);
  assign scan_answer = scan_rsp_valid;

  // Summary reads: the shadow's row occupancy one cycle on
  reg [SUM_W-1:0] summary_reg;

  always @(posedge clk) summary_reg <= shadow_summary(shadow_reg, sum_instrument);

  wire [SUM_W-1:0] summary_words = {scan_sum_sell_io, scan_sum_buy_io, scan_sum_sell, scan_sum_buy};
  wire summary_good = (summary_words == summary_reg);

  // Engine progress: waiting cycles of a change, and whether every walker and scan request
  // stayed low meanwhile
  wire others_valid = walk_buy_req_valid || walk_sell_req_valid || scan_req_valid;
  reg [AGE_W-1:0] eng_age_reg;
  reg eng_quiet_reg;

  always @(posedge clk) begin
    if (!rst_n || !eng_req_valid || eng_req_ready) begin
      eng_age_reg   <= {AGE_W{1'b0}};
      eng_quiet_reg <= 1'b1;
    end else begin
      if (eng_age_reg != {AGE_W{1'b1}}) eng_age_reg <= eng_age_reg + 1'b1;
      if (others_valid) eng_quiet_reg <= 1'b0;
    end
  end

  wire eng_late = eng_req_valid && !eng_req_ready && eng_quiet_reg && !others_valid &&
      (eng_age_reg >= ENG_BOUND[AGE_W-1:0]);

  // Walker internals: the held row word and the row read ahead, each checked against the
  // shadow while the walker marks it valid. Only this block names the walker's registers.
  wire buy_held_good = !u_bmp.u_walk_buy.held_valid_reg || (u_bmp.u_walk_buy.word_reg == shadow_word(
      shadow_reg,
      u_bmp.u_walk_buy.instr_reg[INDEX_W-1:0],
      u_bmp.u_walk_buy.plane_reg,
      u_bmp.u_walk_buy.row_reg
  ));
  wire buy_ahead_good = !u_bmp.u_walk_buy.next_valid_reg || (u_bmp.u_walk_buy.next_word_reg == shadow_word(
      shadow_reg,
      u_bmp.u_walk_buy.instr_reg[INDEX_W-1:0],
      u_bmp.u_walk_buy.plane_reg,
      u_bmp.u_walk_buy.next_row_reg
  ));
  wire sell_held_good = !u_bmp.u_walk_sell.held_valid_reg || (u_bmp.u_walk_sell.word_reg == shadow_word(
      shadow_reg,
      u_bmp.u_walk_sell.instr_reg[INDEX_W-1:0],
      u_bmp.u_walk_sell.plane_reg,
      u_bmp.u_walk_sell.row_reg
  ));
  wire sell_ahead_good = !u_bmp.u_walk_sell.next_valid_reg || (u_bmp.u_walk_sell.next_word_reg == shadow_word(
      shadow_reg,
      u_bmp.u_walk_sell.instr_reg[INDEX_W-1:0],
      u_bmp.u_walk_sell.plane_reg,
      u_bmp.u_walk_sell.next_row_reg
  ));
  wire held_good = buy_held_good && sell_held_good && buy_ahead_good && sell_ahead_good;

  // Unit internals: the summaries, the cached row, the write-back buffer and the RAM agree with
  // the shadow. A pending fill has yet to set its summary bit and holds the old row in the RAM.
  // These are lemmas for the solver as much as properties, and only this block names the row
  // store's registers.
  localparam integer ADDR_W = INDEX_W + ROW_W;
  wire [ADDR_W-1:0] cache_addr = u_bmp.cache_addr_reg;
  wire [ADDR_W-1:0] wb_addr = u_bmp.wb_addr_reg;
  wire cache_valid = u_bmp.cache_valid_reg;
  wire wb_valid = u_bmp.wb_valid_reg;
  wire fill_pending = u_bmp.fill_pending_reg;
  wire store_shape = !(fill_pending && cache_valid) && !(cache_valid && wb_valid && (cache_addr == wb_addr)) &&
      !(fill_pending && wb_valid && (cache_addr == wb_addr));
  wire [SLOTS*ROWS-1:0] store_word_good;
  genvar gi;
  genvar gr;
  genvar gp;

  generate
    for (gi = 0; gi < INSTRUMENTS; gi = gi + 1) begin : g_instrument
      for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_row
        localparam [ADDR_W-1:0] ADDR = gi * ROWS + gr;
        wire [ROW_DATA_W-1:0] ram_row = u_bmp.u_ram.g_flops.mem_reg[ADDR];
        wire [PLANES-1:0] sums = {
          u_bmp.sum_sell_io_reg[gi][gr],
          u_bmp.sum_buy_io_reg[gi][gr],
          u_bmp.sum_sell_reg[gi][gr],
          u_bmp.sum_buy_reg[gi][gr]
        };
        wire cached = cache_valid && (cache_addr == ADDR);
        wire held_back = wb_valid && (wb_addr == ADDR);
        for (gp = 0; gp < PLANES; gp = gp + 1) begin : g_plane
          wire [WORD_BITS-1:0] expected = shadow_word(shadow_reg, gi, gp, gr);
          wire [WORD_BITS-1:0] stored = ram_row[gp*WORD_BITS+:WORD_BITS] & {WORD_BITS{sums[gp]}};
          wire [WORD_BITS-1:0] onehot = {{(WORD_BITS - 1) {1'b0}}, 1'b1} << u_bmp.fill_bit_reg;
          wire [WORD_BITS-1:0] filled = u_bmp.fill_set_reg ? (stored | onehot) : (stored & ~onehot);
          wire filling = fill_pending && (cache_addr == ADDR) && (u_bmp.fill_plane_reg == gp);
          wire sum_good = filling || (sums[gp] == |expected);
          wire cache_good = !cached || (u_bmp.cache_data_reg[gp*WORD_BITS+:WORD_BITS] == expected);
          wire back_good = !held_back || (u_bmp.wb_data_reg[gp*WORD_BITS+:WORD_BITS] == expected);
          wire ram_good = cached || held_back || (filling ? (filled == expected) : (stored == expected));
          assign store_word_good[(gi*ROWS+gr)*PLANES+gp] = sum_good && cache_good && back_good && ram_good;
        end
      end
    end
  endgenerate

  wire store_good = store_shape && (&store_word_good);

  // Properties of the shared ports
  always @(*) begin
    if (live) begin
      assert (scan_timed);
      assert (scan_good);
      assert (!eng_late);
      assert (held_good);
      assert (store_good);
    end
    if (live && live_reg) assert (summary_good);
  end

`ifndef BW_PROOF
  assert property (@(posedge clk) disable iff (!live) scan_rsp_valid == scan_stage2_reg);
  assert property (@(posedge clk) disable iff (!live) scan_stage2_reg |-> scan_words == scan_row2_reg);
  assert property (@(posedge clk) disable iff (!live || !live_reg) summary_words == summary_reg);
  assert property (@(posedge clk) disable iff (!live)
      eng_req_valid && !eng_req_ready && eng_quiet_reg && !others_valid |-> eng_age_reg < ENG_BOUND[AGE_W-1:0]);
  assert property (@(posedge clk) disable iff (!live) buy_held_good && buy_ahead_good);
  assert property (@(posedge clk) disable iff (!live) sell_held_good && sell_ahead_good);
  assert property (@(posedge clk) disable iff (!live) store_good);
`endif

  // A change that fills a row while the row changed last is written back, seen at the port: a
  // change to another row than the last one, whose planes are not all empty
  reg last_valid_reg;
  reg [INDEX_W+ROW_W-1:0] last_row_reg;
  wire [INDEX_W+ROW_W-1:0] eng_row = {eng_cur_instrument, eng_cur_tick[TICK_W-1:BIT_W]};

  always @(posedge clk) begin
    if (!rst_n) last_valid_reg <= 1'b0;
    else if (eng_fire) last_valid_reg <= 1'b1;
    if (eng_fire) last_row_reg <= eng_row;
  end

  assign eng_fill_writeback = eng_fire && last_valid_reg && (eng_row != last_row_reg) &&
      (|shadow_row(
      shadow_reg, eng_cur_instrument, eng_cur_tick[TICK_W-1:BIT_W]
  ));

  // Reach two row crossings of continued searches, an answer from the row read ahead, and a
  // fill with a write-back
  always @(*) begin
    if (live) begin
      cover (buy_crossings == 2'd2);
      if (SELL != 0) cover (sell_crossings == 2'd2);
      cover (buy_answer_fast && buy_answer_crossed);
      cover (eng_fill_writeback);
    end
  end

endmodule
