// Level table grant proof harness

`include "bw_defs.vh"

module bw_formal_lvl #(
    parameter integer NUM_LEVELS   = 16,
    parameter integer LVL_BUCKETS  = 2,
    parameter integer LVL_BUCKET_W = 1
) (
    input  wire clk,
    input  wire rst_n,
    input  wire eng_request,
    input  wire eng_wants,
    input  wire eng_record,
    input  wire scan_request,
    input  wire scan_low,
    input  wire walk_buy_request,
    input  wire walk_buy_low,
    input  wire walk_sell_request,
    input  wire walk_sell_low,
    output wire eng_fire,
    output wire scan_fire,
    output wire walk_buy_fire,
    output wire walk_sell_fire
);

  // The proof starts from this value, and the testbench drives reset itself
  /* verilator lint_off PROCASSINIT */
  reg first_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Start the proof in reset
  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  // Requesters hold a request until it is taken. A walker's rank may change while it
  // waits, because it follows the heads the walker holds.
  reg  eng_valid_reg;
  reg  scan_valid_reg;
  reg  scan_low_reg;
  reg  walk_buy_valid_reg;
  reg  walk_sell_valid_reg;

  wire init_done;
  wire eng_ready;
  wire scan_ready;
  wire walk_buy_ready;
  wire walk_sell_ready;

  assign eng_fire       = eng_valid_reg && eng_ready;
  assign scan_fire      = scan_valid_reg && scan_ready;
  assign walk_buy_fire  = walk_buy_valid_reg && walk_buy_ready;
  assign walk_sell_fire = walk_sell_valid_reg && walk_sell_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_valid_reg       <= 1'b0;
      scan_valid_reg      <= 1'b0;
      scan_low_reg        <= 1'b0;
      walk_buy_valid_reg  <= 1'b0;
      walk_sell_valid_reg <= 1'b0;
    end else begin
      if (!eng_valid_reg || eng_fire) eng_valid_reg <= eng_request;
      if (!scan_valid_reg || scan_fire) begin
        scan_valid_reg <= scan_request && init_done;
        scan_low_reg   <= scan_low;
      end
      if (!walk_buy_valid_reg || walk_buy_fire) walk_buy_valid_reg <= walk_buy_request;
      if (!walk_sell_valid_reg || walk_sell_fire) walk_sell_valid_reg <= walk_sell_request;
    end
  end

  // Raise the engine's flags as the order store does: wanted after a refused request
  // or when it may ask, and urgent only beside wanted while a record op runs
  reg  eng_wanted_reg;
  reg  eng_urgent_reg;
  wire eng_wanted_next = (eng_valid_reg && !eng_ready) || eng_wants;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_wanted_reg <= 1'b0;
      eng_urgent_reg <= 1'b0;
    end else begin
      eng_wanted_reg <= eng_wanted_next;
      eng_urgent_reg <= eng_wanted_next && eng_record;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bw_lvl #(
      .NUM_LEVELS  (NUM_LEVELS),
      .LVL_BUCKETS (LVL_BUCKETS),
      .LVL_BUCKET_W(LVL_BUCKET_W)
  ) u_lvl (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_done               (init_done),
      .eng_req_valid           (eng_valid_reg),
      .eng_req_wanted          (eng_wanted_reg),
      .eng_req_urgent          (eng_urgent_reg),
      .eng_req_ready           (eng_ready),
      .eng_req_cmd             (`BW_LVLREQ_PROBE),
      .eng_req_instrument      ({`BW_INSTR_W{1'b0}}),
      .eng_req_tick            ({`BW_TICK_W{1'b0}}),
      .eng_req_location        ({`BW_LVL_LOC_W{1'b0}}),
      .eng_req_entry           ({`BW_LVL_ENTRY_W{1'b0}}),
      .eng_req_create          (1'b0),
      .eng_req_price           (1'b0),
      .eng_rsp_valid           (),
      .eng_rsp_buy_found       (),
      .eng_rsp_buy_location    (),
      .eng_rsp_buy_entry       (),
      .eng_rsp_sell_found      (),
      .eng_rsp_sell_location   (),
      .eng_rsp_sell_entry      (),
      .eng_rsp_buy_io_found    (),
      .eng_rsp_buy_io_location (),
      .eng_rsp_buy_io_entry    (),
      .eng_rsp_sell_io_found   (),
      .eng_rsp_sell_io_location(),
      .eng_rsp_sell_io_entry   (),
      .eng_rsp_free_valid      (),
      .eng_rsp_free_location   (),
      .eng_rsp_read_entry      (),
      .eng_rsp_room            (),
      .scan_req_valid          (scan_valid_reg),
      .scan_req_low            (scan_low_reg),
      .scan_req_ready          (scan_ready),
      .scan_req_instrument     ({`BW_INSTR_W{1'b0}}),
      .scan_req_tick           ({`BW_TICK_W{1'b0}}),
      .scan_rsp_valid          (),
      .scan_rsp_buy_found      (),
      .scan_rsp_buy_qty        (),
      .scan_rsp_buy_head       (),
      .scan_rsp_sell_found     (),
      .scan_rsp_sell_qty       (),
      .scan_rsp_sell_head      (),
      .scan_rsp_buy_io_found   (),
      .scan_rsp_buy_io_qty     (),
      .scan_rsp_sell_io_found  (),
      .scan_rsp_sell_io_qty    (),
      .walk_buy_req_valid      (walk_buy_valid_reg),
      .walk_buy_req_low        (walk_buy_low),
      .walk_buy_req_ready      (walk_buy_ready),
      .walk_buy_req_instrument ({`BW_INSTR_W{1'b0}}),
      .walk_buy_req_side       (`BW_SIDE_BUY),
      .walk_buy_req_tick       ({`BW_TICK_W{1'b0}}),
      .walk_buy_req_io         (1'b0),
      .walk_buy_rsp_valid      (),
      .walk_buy_rsp_found      (),
      .walk_buy_rsp_location   (),
      .walk_buy_rsp_entry      (),
      .walk_buy_rsp_sibling    (),
      .walk_sell_req_valid     (walk_sell_valid_reg),
      .walk_sell_req_low       (walk_sell_low),
      .walk_sell_req_ready     (walk_sell_ready),
      .walk_sell_req_instrument({`BW_INSTR_W{1'b0}}),
      .walk_sell_req_side      (`BW_SIDE_SELL),
      .walk_sell_req_tick      ({`BW_TICK_W{1'b0}}),
      .walk_sell_req_io        (1'b0),
      .walk_sell_rsp_valid     (),
      .walk_sell_rsp_found     (),
      .walk_sell_rsp_location  (),
      .walk_sell_rsp_entry     (),
      .walk_sell_rsp_sibling   (),
      .levels_live             (),
      .stash_used              ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Conditions of the properties below, as the level table checker bound to bw_lvl
  // names them. The checker holds the same properties as concurrent assertions.
  wire scan_high = scan_fire && !scan_low_reg;
  wire walk_buy_high = walk_buy_valid_reg && !walk_buy_low;
  wire walk_sell_high = walk_sell_valid_reg && !walk_sell_low;
  wire walk_high = walk_buy_high || walk_sell_high;
  wire low_walker_fire = (walk_buy_fire && walk_buy_low) || (walk_sell_fire && walk_sell_low);
  wire eng_refused = eng_valid_reg && !eng_ready;
  wire any_request = eng_valid_reg || walk_buy_valid_reg || walk_sell_valid_reg;
  wire check = rst_n && !first_reg;
  wire [2:0] fire_count = scan_fire + walk_buy_fire + walk_sell_fire + eng_fire;

  // Keep the grant order: scan, urgent engine, walkers short of heads, wanted engine,
  // other walkers, engine, one access a cycle
  always @(*) begin
    if (check) begin
      if (scan_high) assert (!eng_ready && !walk_buy_ready && !walk_sell_ready);
      if (scan_fire && scan_low_reg)
        assert (!eng_valid_reg && !walk_buy_valid_reg && !walk_sell_valid_reg);
      if (eng_urgent_reg) assert (!walk_buy_fire && !walk_sell_fire);
      if (walk_high && !eng_urgent_reg) assert (!eng_ready);
      if (eng_wanted_reg) assert (!low_walker_fire);
      if (!eng_wanted_reg && (walk_buy_valid_reg || walk_sell_valid_reg)) assert (!eng_ready);
      assert (fire_count <= 3'd1);
      if (!init_done) assert (!eng_fire && !walk_buy_fire && !walk_sell_fire);
    end
  end

  // Leave the table idle beside a waiting request only for a flag that announced a
  // request the engine no longer makes
  always @(*) begin
    if (check && init_done && any_request && !(eng_wanted_reg && !eng_valid_reg))
      assert (scan_fire || eng_fire || walk_buy_fire || walk_sell_fire);
  end

  // Keep the starvation bounds: a walker short of heads waits one cycle at most, for the
  // other walker of its rank, an urgent engine request never waits outside a scan, and the
  // engine waits one cycle at most while no walker short of heads asks
  wire buy_waits = init_done && walk_buy_high && !scan_high && !eng_urgent_reg && !walk_buy_fire;
  wire sell_waits = init_done && walk_sell_high && !scan_high && !eng_urgent_reg && !walk_sell_fire;
  wire eng_waits = init_done && eng_refused && !scan_high && !walk_high;
  reg buy_waited_reg;
  reg sell_waited_reg;
  reg eng_waited_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buy_waited_reg  <= 1'b0;
      sell_waited_reg <= 1'b0;
      eng_waited_reg  <= 1'b0;
    end else begin
      buy_waited_reg  <= buy_waits;
      sell_waited_reg <= sell_waits;
      eng_waited_reg  <= eng_waits;
    end
  end

  always @(*) begin
    if (check) begin
      if (buy_waits) assert (walk_sell_fire && walk_sell_high);
      if (sell_waits) assert (walk_buy_fire && walk_buy_high);
      if (buy_waited_reg && walk_buy_high && !scan_high && !eng_urgent_reg) assert (walk_buy_fire);
      if (sell_waited_reg && walk_sell_high && !scan_high && !eng_urgent_reg)
        assert (walk_sell_fire);
      if (init_done && eng_urgent_reg && eng_valid_reg && !scan_high) assert (eng_fire);
      if (eng_waited_reg && eng_valid_reg && !scan_high && !walk_high) assert (eng_fire);
    end
  end

  // Reach each rank's grant and each bound at its limit
  always @(*) begin
    if (check) begin
      cover (eng_urgent_reg && eng_fire && walk_buy_high && walk_sell_high);
      cover (eng_wanted_reg && eng_fire && walk_buy_valid_reg && walk_buy_low && walk_sell_valid_reg && walk_sell_low);
      cover (!eng_wanted_reg && walk_buy_fire && walk_buy_low && eng_valid_reg);
      cover (buy_waited_reg && walk_buy_fire && walk_buy_high);
      cover (sell_waited_reg && walk_sell_fire && walk_sell_high);
      cover (eng_waited_reg && eng_fire);
      cover (init_done && eng_wanted_reg && !eng_valid_reg && walk_buy_valid_reg && walk_buy_low &&
             !walk_buy_fire && !walk_sell_fire && !scan_fire);
    end
  end

endmodule
