// Order store op-step proof harness

`include "bw_defs.vh"

// Paths inside the book engine
`define BW_FORMAL_FREE u_eng.u_ost.u_ctrl.u_apply.u_free
`define BW_FORMAL_STORE u_eng.u_ost.u_store
`define BW_FORMAL_CACHE u_eng.u_ost.u_cache
`define BW_FORMAL_AHEAD u_eng.u_ost.u_cache.u_ahead
`define BW_FORMAL_APPLY u_eng.u_ost.u_ctrl.u_apply
`define BW_FORMAL_DECIDE u_eng.u_ost.u_ctrl.u_decide

module bw_formal_ost #(
    parameter integer NUM_ORDERS   = 4,
    parameter integer ORDER_W      = 2,
    parameter integer OID_BUCKETS  = 2,
    parameter integer OID_BUCKET_W = 1,
    parameter integer LVL_BUCKETS  = 2,
    parameter integer LVL_BUCKET_W = 1,
    parameter integer KEY_BITS     = 3,
    parameter integer QTY_BITS     = 3,
    parameter integer TICK_LOW     = 1023,
    parameter integer OP_SLOTS     = 8,
    parameter integer SETTLE       = 4,
    // Op kind of a proof job, and the cycle by which its op must be done
    parameter integer OP_KIND      = 0,
    parameter integer BOUND        = 24,
    // Properties a proof job checks, one bit per group in the order of the outputs
    parameter integer CHECKS       = 127
) (
    input wire clk,
    input wire rst_n,

    // Free choices of the next record op
    input wire                rec_request,
    input wire [         1:0] rec_kind,
    input wire                rec_side,
    input wire                rec_market,
    input wire [         1:0] rec_price,
    input wire [KEY_BITS-1:0] rec_key,
    input wire [QTY_BITS-1:0] rec_qty,
    input wire [QTY_BITS-1:0] rec_disp,

    // Free choices of the next run of fills, purges or exports
    input wire               fill_request,
    input wire [ORDER_W-1:0] fill_handle,
    input wire               fill_any,
    input wire [ORDER_W-1:0] fill_length,
    input wire [QTY_BITS-1:0] fill_last_qty,
    input wire [        1:0] fill_kind,
    input wire               fill_tick,

    input wire msg_ready,

    output wire        init_done,
    output wire        quiet,
    output wire        fill_run,
    output wire [15:0] orders_live,
    output wire        shadow_ok,
    output wire        free_ok,
    output wire        orders_ok,
    output wire        levels_ok,
    output wire        specials_ok,
    output wire        hash_ok,
    output wire        cache_ok,
    output wire [ 6:0] events
);

  localparam integer OP_W = `BW_OP_W;
  localparam integer HW = `BW_HANDLE_W;
  localparam integer QW = `BW_QTY_W;
  localparam integer TW = `BW_TICK_W;
  localparam integer COUNT_W = ORDER_W + 1;
  localparam integer LVL_RAMS = 8;
  localparam integer LVL_SLOTS = LVL_RAMS * LVL_BUCKETS;
  localparam integer LVL_STASH = 8;
  localparam integer OID_RAMS = 8;
  localparam integer OID_SLOTS = OID_RAMS * OID_BUCKETS;
  localparam integer OID_STASH = 8;
  localparam integer KEYS = OID_SLOTS + OID_STASH;
  localparam integer QUEUE_IDS = 16;
  localparam integer SLOT_W = 4;
  localparam [TW-1:0] TICK_ZERO = TICK_LOW;
  localparam [TW-1:0] TICK_ONE = TICK_LOW + 1;

  // Level queues in a queue number {side, kind, tick}
  localparam [1:0] KIND_LEVEL = 2'd0;

  // The proof starts from this value, and the testbench drives reset itself
  /* verilator lint_off PROCASSINIT */
  reg first_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) first_reg <= 1'b0;

  // Place of a limit price: two in-band ticks, through and outside on either side
  function [`BW_PLACE_W-1:0] place_of;
    input side;
    input [1:0] price;
    begin
      if ((price == 2'd1) || (price == 2'd2)) place_of = `BW_PLACE_IN_BAND;
      else if ((price == 2'd3) != side) place_of = `BW_PLACE_THROUGH;
      else place_of = `BW_PLACE_OUTSIDE;
    end
  endfunction

  // Engine ports
  wire s_rec_ready;
  wire s_unx_ready;
  wire m_msg_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_MSG_W-1:0] m_msg_data;
  wire commit_valid;
  wire [`BW_COMMIT_W-1:0] commit_data;
  wire [15:0] levels_live;
  wire [3:0] oid_stash_used;
  wire [3:0] lvl_stash_used;
  /* verilator lint_on UNUSEDSIGNAL */
  reg rec_valid_reg;
  wire unx_valid;
  reg [OP_W-1:0] rec_data;
  reg [OP_W-1:0] unx_data;

  bw_eng #(
      .NUM_INSTRUMENTS(1),
      .NUM_ORDERS     (NUM_ORDERS),
      .ORDER_W        (ORDER_W),
      .NUM_LEVELS     (LVL_SLOTS),
      .OID_BUCKETS    (OID_BUCKETS),
      .OID_BUCKET_W   (OID_BUCKET_W),
      .LVL_BUCKETS    (LVL_BUCKETS),
      .LVL_BUCKET_W   (LVL_BUCKET_W)
  ) u_eng (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .init_done                   (init_done),
      .s_rec_valid                 (rec_valid_reg),
      .s_rec_ready                 (s_rec_ready),
      .s_rec_data                  (rec_data),
      .s_uncross_valid             (1'b0),
      .s_uncross_ready             (),
      .s_uncross_data              ({OP_W{1'b0}}),
      .end_waiting                 (1'b0),
      .record_next                 (1'b0),
      .uncross_due                 (1'b0),
      .s_unx_valid                 (unx_valid),
      .s_unx_ready                 (s_unx_ready),
      .s_unx_data                  (unx_data),
      .ahead_hint_valid            (1'b0),
      .ahead_hint_side             (1'b0),
      .ahead_hint_instrument       ({`BW_INSTR_W{1'b0}}),
      .ahead_hint_tick             ({`BW_TICK_W{1'b0}}),
      .ahead_hint_io               (1'b0),
      .ahead_hint_location         ({`BW_LVL_LOC_W{1'b0}}),
      .s_ind_valid                 (1'b0),
      .s_ind_ready                 (),
      .s_ind_data                  ({OP_W{1'b0}}),
      .m_msg_valid                 (m_msg_valid),
      .m_msg_ready                 (msg_ready),
      .m_msg_data                  (m_msg_data),
      .commit_valid                (commit_valid),
      .commit_data                 (commit_data),
      .lvl_scan_req_valid          (1'b0),
      .lvl_scan_req_low            (1'b0),
      .lvl_scan_req_ready          (),
      .lvl_scan_req_instrument     ({`BW_INSTR_W{1'b0}}),
      .lvl_scan_req_tick           ({TW{1'b0}}),
      .lvl_scan_rsp_valid          (),
      .lvl_scan_rsp_buy_found      (),
      .lvl_scan_rsp_buy_qty        (),
      .lvl_scan_rsp_buy_head       (),
      .lvl_scan_rsp_sell_found     (),
      .lvl_scan_rsp_sell_qty       (),
      .lvl_scan_rsp_sell_head      (),
      .lvl_walk_buy_req_valid      (1'b0),
      .lvl_walk_buy_req_io         (1'b0),
      .lvl_walk_buy_req_ready      (),
      .lvl_walk_buy_req_instrument ({`BW_INSTR_W{1'b0}}),
      .lvl_walk_buy_req_side       (1'b0),
      .lvl_walk_buy_req_tick       ({TW{1'b0}}),
      .lvl_walk_buy_rsp_valid      (),
      .lvl_walk_buy_rsp_found      (),
      .lvl_walk_buy_rsp_location   (),
      .lvl_walk_buy_rsp_entry      (),
      .lvl_walk_sell_req_valid     (1'b0),
      .lvl_walk_sell_req_io        (1'b0),
      .lvl_walk_sell_req_ready     (),
      .lvl_walk_sell_req_instrument({`BW_INSTR_W{1'b0}}),
      .lvl_walk_sell_req_side      (1'b1),
      .lvl_walk_sell_req_tick      ({TW{1'b0}}),
      .lvl_walk_sell_rsp_valid     (),
      .lvl_walk_sell_rsp_found     (),
      .lvl_walk_sell_rsp_location  (),
      .lvl_walk_sell_rsp_entry     (),
      .bmp_scan_sum_instrument     ({`BW_INSTR_W{1'b0}}),
      .bmp_scan_sum_buy            (),
      .bmp_scan_sum_sell           (),
      .bmp_scan_req_valid          (1'b0),
      .bmp_scan_req_low            (1'b0),
      .bmp_scan_req_ready          (),
      .bmp_scan_req_instrument     ({`BW_INSTR_W{1'b0}}),
      .bmp_scan_req_row            ({`BW_ROW_W{1'b0}}),
      .bmp_scan_rsp_valid          (),
      .bmp_scan_rsp_buy_word       (),
      .bmp_scan_rsp_sell_word      (),
      .bmp_scan_sum_buy_io         (),
      .bmp_scan_sum_sell_io        (),
      .bmp_scan_rsp_buy_io_word    (),
      .bmp_scan_rsp_sell_io_word   (),
      .bmp_walk_buy_req_valid      (1'b0),
      .bmp_walk_buy_req_ready      (),
      .bmp_walk_buy_req_instrument ({`BW_INSTR_W{1'b0}}),
      .bmp_walk_buy_req_side       (1'b0),
      .bmp_walk_buy_req_tick       ({TW{1'b0}}),
      .bmp_walk_buy_req_down       (1'b0),
      .bmp_walk_buy_req_io         (1'b0),
      .bmp_walk_buy_rsp_valid      (),
      .bmp_walk_buy_rsp_found      (),
      .bmp_walk_buy_rsp_tick       (),
      .bmp_walk_sell_req_valid     (1'b0),
      .bmp_walk_sell_req_ready     (),
      .bmp_walk_sell_req_instrument({`BW_INSTR_W{1'b0}}),
      .bmp_walk_sell_req_side      (1'b1),
      .bmp_walk_sell_req_tick      ({TW{1'b0}}),
      .bmp_walk_sell_req_down      (1'b0),
      .bmp_walk_sell_req_io        (1'b0),
      .bmp_walk_sell_rsp_valid     (),
      .bmp_walk_sell_rsp_found     (),
      .bmp_walk_sell_rsp_tick      (),
      .agg_scan_req_valid          (1'b0),
      .agg_scan_req_instrument     ({`BW_INSTR_W{1'b0}}),
      .agg_scan_rsp_valid          (),
      .agg_scan_rsp_buy_entry      (),
      .agg_scan_rsp_sell_entry     (),
      .agg_walk_buy_req_valid      (1'b0),
      .agg_walk_buy_req_ready      (),
      .agg_walk_buy_req_instrument ({`BW_INSTR_W{1'b0}}),
      .agg_walk_buy_req_side       (1'b0),
      .agg_walk_buy_rsp_valid      (),
      .agg_walk_buy_rsp_entry      (),
      .agg_walk_sell_req_valid     (1'b0),
      .agg_walk_sell_req_ready     (),
      .agg_walk_sell_req_instrument({`BW_INSTR_W{1'b0}}),
      .agg_walk_sell_req_side      (1'b1),
      .agg_walk_sell_rsp_valid     (),
      .agg_walk_sell_rsp_entry     (),
      .ost_walk_buy_req_valid      (1'b0),
      .ost_walk_buy_req_ready      (),
      .ost_walk_buy_req_handle     ({HW{1'b0}}),
      .ost_walk_buy_rsp_valid      (),
      .ost_walk_buy_rsp_next_valid (),
      .ost_walk_buy_rsp_next       (),
      .ost_walk_buy_rsp_qty        (),
      .ost_walk_buy_rsp_disp       (),
      .ost_walk_buy_rsp_price      (),
      .ost_walk_sell_req_valid     (1'b0),
      .ost_walk_sell_req_ready     (),
      .ost_walk_sell_req_handle    ({HW{1'b0}}),
      .ost_walk_sell_rsp_valid     (),
      .ost_walk_sell_rsp_next_valid(),
      .ost_walk_sell_rsp_next      (),
      .ost_walk_sell_rsp_qty       (),
      .ost_walk_sell_rsp_disp      (),
      .ost_walk_sell_rsp_price     (),
      .ver_instrument              ({`BW_INSTR_W{1'b0}}),
      .ver_version                 (),
      .ver_epoch                   (),
      .ind_published               (),
      .ind_published_instrument    (),
      .ind_dropped                 (),
      .ind_dropped_instrument      (),
      .lvl_change_valid            (),
      .lvl_change_instrument       (),
      .lvl_change_side             (),
      .lvl_change_tick             (),
      .lvl_change_found            (),
      .lvl_change_qty              (),
      .ind_sync                    (),
      .bmp_change_valid            (),
      .bmp_change_instrument       (),
      .bmp_change_side             (),
      .bmp_change_tick             (),
      .bmp_change_set              (),
      .orders_live                 (orders_live),
      .levels_live                 (levels_live),
      .oid_stash_used              (oid_stash_used),
      .lvl_stash_used              (lvl_stash_used)
  );

  wire rec_fire = rec_valid_reg && s_rec_ready;
  wire unx_fire = unx_valid && s_unx_ready;
  wire msg_fire = m_msg_valid && msg_ready;
  wire commit_fire = `BW_FORMAL_APPLY.commit_fire;
  wire unlink_fire = `BW_FORMAL_APPLY.unlink_fire;
  wire [HW-1:0] take_handle = `BW_FORMAL_FREE.take_handle;

  // Ops in flight, in the order the arbiter grants them

  localparam [3:0] CODE_ADD = `BW_OP_ADD;
  localparam [3:0] CODE_CANCEL = `BW_OP_CANCEL;
  localparam [3:0] CODE_MODIFY = `BW_OP_MODIFY;
  localparam [3:0] CODE_FILL = `BW_OP_FILL;
  localparam [3:0] CODE_PURGE = `BW_OP_PURGE;
  localparam [3:0] CODE_EXPORT = `BW_OP_EXPORT;

  reg [3:0] slot_code_reg[0:OP_SLOTS-1];
  reg slot_side_reg[0:OP_SLOTS-1];
  reg slot_otype_reg[0:OP_SLOTS-1];
  reg [1:0] slot_price_reg[0:OP_SLOTS-1];
  reg [KEY_BITS-1:0] slot_key_reg[0:OP_SLOTS-1];
  reg [QW-1:0] slot_qty_reg[0:OP_SLOTS-1];
  reg [QW-1:0] slot_disp_reg[0:OP_SLOTS-1];
  reg [ORDER_W-1:0] slot_handle_reg[0:OP_SLOTS-1];
  reg slot_first_reg[0:OP_SLOTS-1];
  reg [SLOT_W-1:0] slots_used_reg;

  // Record op fields as sent
  reg [1:0] kind_reg;
  reg side_reg;
  reg market_reg;
  reg [1:0] price_reg;
  reg [KEY_BITS-1:0] key_reg;
  reg [QW-1:0] qty_reg;
  reg [QW-1:0] disp_reg;
  reg [7:0] seq_reg;

  // Run fields as sent
  reg run_reg;
  reg [HW-1:0] run_handle_reg[0:NUM_ORDERS-1];
  reg [QW-1:0] run_qty_reg[0:NUM_ORDERS-1];
  reg [ORDER_W-1:0] run_index_reg;
  reg [ORDER_W-1:0] run_last_reg;
  reg run_side_reg;
  reg [1:0] run_kind_reg;
  reg run_tick_reg;

  wire [3:0] rec_code = (kind_reg == 2'd1) ? CODE_CANCEL : ((kind_reg == 2'd2) ? CODE_MODIFY : CODE_ADD);
  wire [3:0] run_code = (run_kind_reg == 2'd0) ? CODE_FILL : ((run_kind_reg == 2'd1) ? CODE_PURGE : CODE_EXPORT);
  wire [SLOT_W-1:0] slot_at = slots_used_reg - {{(SLOT_W - 1) {1'b0}}, commit_fire};
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      slots_used_reg <= {SLOT_W{1'b0}};
    end else begin
      slots_used_reg <= slots_used_reg + {{(SLOT_W - 1) {1'b0}}, rec_fire || unx_fire} -
          {{(SLOT_W - 1) {1'b0}}, commit_fire};
    end
  end

  always @(posedge clk) begin
    if (commit_fire) begin
      for (s = 0; s + 1 < OP_SLOTS; s = s + 1) begin
        slot_code_reg[s]   <= slot_code_reg[s+1];
        slot_side_reg[s]   <= slot_side_reg[s+1];
        slot_otype_reg[s]  <= slot_otype_reg[s+1];
        slot_price_reg[s]  <= slot_price_reg[s+1];
        slot_key_reg[s]    <= slot_key_reg[s+1];
        slot_qty_reg[s]    <= slot_qty_reg[s+1];
        slot_disp_reg[s]   <= slot_disp_reg[s+1];
        slot_handle_reg[s] <= slot_handle_reg[s+1];
        slot_first_reg[s]  <= slot_first_reg[s+1];
      end
    end
    if (rec_fire) begin
      slot_code_reg[slot_at]   <= rec_code;
      slot_side_reg[slot_at]   <= side_reg;
      slot_otype_reg[slot_at]  <= market_reg;
      slot_price_reg[slot_at]  <= market_reg ? 2'd0 : price_reg;
      slot_key_reg[slot_at]    <= key_reg;
      slot_qty_reg[slot_at]    <= qty_reg;
      slot_disp_reg[slot_at]   <= disp_reg;
      slot_handle_reg[slot_at] <= {ORDER_W{1'b0}};
      slot_first_reg[slot_at]  <= 1'b0;
    end else if (unx_fire) begin
      slot_code_reg[slot_at]   <= run_code;
      slot_side_reg[slot_at]   <= run_side_reg;
      slot_otype_reg[slot_at]  <= 1'b0;
      slot_price_reg[slot_at]  <= 2'd0;
      slot_key_reg[slot_at]    <= {KEY_BITS{1'b0}};
      slot_qty_reg[slot_at]    <= run_qty_reg[run_index_reg];
      slot_disp_reg[slot_at]   <= {QW{1'b0}};
      slot_handle_reg[slot_at] <= run_handle_reg[run_index_reg][ORDER_W-1:0];
      slot_first_reg[slot_at]  <= (run_kind_reg == 2'd3);
    end
  end

  // Reference book, changed at each commit by the oldest op

  wire [NUM_ORDERS-1:0] book_live;
  wire [NUM_ORDERS-1:0] book_side;
  wire [NUM_ORDERS-1:0] book_otype;
  wire [NUM_ORDERS-1:0] book_tick;
  wire [`BW_PLACE_W*NUM_ORDERS-1:0] book_place;
  wire [2*NUM_ORDERS-1:0] book_price;
  wire [KEY_BITS*NUM_ORDERS-1:0] book_key;
  wire [QW*NUM_ORDERS-1:0] book_rem;
  wire [QW*NUM_ORDERS-1:0] book_disp;
  wire [ORDER_W*NUM_ORDERS-1:0] book_rank;
  wire [4*NUM_ORDERS-1:0] book_queue;
  wire [NUM_ORDERS-1:0] next_exists;
  wire [HW*NUM_ORDERS-1:0] book_next;
  wire [HW*NUM_ORDERS-1:0] book_prev;
  wire [15:0] live_count;
  wire [16*QUEUE_IDS-1:0] book_count;
  wire [`BW_SUM_W*QUEUE_IDS-1:0] book_sum;
  wire [HW*QUEUE_IDS-1:0] book_head;
  wire [HW*QUEUE_IDS-1:0] book_tail;
  wire [2*`BW_SUM_W-1:0] book_inband;
  wire [15:0] book_levels;
  wire do_place;
  wire shadow_good;

  bw_formal_ost_book #(
      .NUM_ORDERS(NUM_ORDERS),
      .ORDER_W   (ORDER_W),
      .KEY_BITS  (KEY_BITS)
  ) u_book (
      .clk        (clk),
      .rst_n      (rst_n),
      .commit     (commit_fire),
      .op_code    (slot_code_reg[0]),
      .op_side    (slot_side_reg[0]),
      .op_otype   (slot_otype_reg[0]),
      .op_price   (slot_price_reg[0]),
      .op_key     (slot_key_reg[0]),
      .op_qty     (slot_qty_reg[0]),
      .op_disp    (slot_disp_reg[0]),
      .op_handle  (slot_handle_reg[0]),
      .op_first   (slot_first_reg[0]),
      .take_handle(take_handle[ORDER_W-1:0]),
      .live       (book_live),
      .side       (book_side),
      .otype      (book_otype),
      .tick       (book_tick),
      .place      (book_place),
      .price      (book_price),
      .key        (book_key),
      .rem        (book_rem),
      .disp       (book_disp),
      .rank       (book_rank),
      .queue_ids  (book_queue),
      .next_exists(next_exists),
      .next       (book_next),
      .prev       (book_prev),
      .live_count (live_count),
      .queue_count(book_count),
      .queue_sum  (book_sum),
      .queue_head (book_head),
      .queue_tail (book_tail),
      .inband_sum (book_inband),
      .levels     (book_levels),
      .places     (do_place),
      .good       (shadow_good)
  );

  wire [`BW_PLACE_W-1:0] book_place_of[0:NUM_ORDERS-1];
  wire [1:0] book_price_of[0:NUM_ORDERS-1];
  wire [KEY_BITS-1:0] book_key_of[0:NUM_ORDERS-1];
  wire [QW-1:0] book_rem_of[0:NUM_ORDERS-1];
  wire [QW-1:0] book_disp_of[0:NUM_ORDERS-1];
  wire [ORDER_W-1:0] book_rank_of[0:NUM_ORDERS-1];
  wire [3:0] queue_id[0:NUM_ORDERS-1];
  wire [HW-1:0] next_expected[0:NUM_ORDERS-1];
  wire [HW-1:0] prev_expected[0:NUM_ORDERS-1];
  wire [15:0] queue_count[0:QUEUE_IDS-1];
  wire [`BW_SUM_W-1:0] queue_sum[0:QUEUE_IDS-1];
  wire [HW-1:0] queue_head[0:QUEUE_IDS-1];
  wire [HW-1:0] queue_tail[0:QUEUE_IDS-1];

  genvar w;
  generate
    for (w = 0; w < NUM_ORDERS; w = w + 1) begin : g_book_order
      assign book_place_of[w] = book_place[w*`BW_PLACE_W+:`BW_PLACE_W];
      assign book_price_of[w] = book_price[w*2+:2];
      assign book_key_of[w] = book_key[w*KEY_BITS+:KEY_BITS];
      assign book_rem_of[w] = book_rem[w*QW+:QW];
      assign book_disp_of[w] = book_disp[w*QW+:QW];
      assign book_rank_of[w] = book_rank[w*ORDER_W+:ORDER_W];
      assign queue_id[w] = book_queue[w*4+:4];
      assign next_expected[w] = book_next[w*HW+:HW];
      assign prev_expected[w] = book_prev[w*HW+:HW];
    end
    for (w = 0; w < QUEUE_IDS; w = w + 1) begin : g_book_queue
      assign queue_count[w] = book_count[w*16+:16];
      assign queue_sum[w] = book_sum[w*`BW_SUM_W+:`BW_SUM_W];
      assign queue_head[w] = book_head[w*HW+:HW];
      assign queue_tail[w] = book_tail[w*HW+:HW];
    end
  endgenerate

  // Engine state read by path

  // Free handles sit in the top register and the stack; never-used ones lie past the fresh count
  wire [COUNT_W-1:0] fresh = `BW_FORMAL_FREE.fresh_reg;
  wire [COUNT_W-1:0] depth = `BW_FORMAL_FREE.depth_reg;
  wire top_valid = `BW_FORMAL_FREE.top_valid_reg;
  wire [ORDER_W-1:0] top = `BW_FORMAL_FREE.top_reg;

  wire [NUM_ORDERS-1:0] rtl_live;
  wire [`BW_ORD_STATIC_W-1:0] order_fields[0:NUM_ORDERS-1];
  wire [`BW_ORD_QTY_W-1:0] order_qty[0:NUM_ORDERS-1];
  wire [`BW_ORD_LINK_W-1:0] order_next[0:NUM_ORDERS-1];
  wire [`BW_ORD_LINK_W-1:0] order_prev[0:NUM_ORDERS-1];
  wire [`BW_LVL_LOC_W-1:0] order_lloc[0:NUM_ORDERS-1];
  wire [`BW_OID_LOC_W-1:0] order_oloc[0:NUM_ORDERS-1];

  genvar v;
  generate
    for (v = 0; v < NUM_ORDERS; v = v + 1) begin : g_order
      reg stacked;
      integer k;
      always @(*) begin
        stacked = 1'b0;
        for (k = 0; k < NUM_ORDERS; k = k + 1) begin
          if ((k < depth) && (`BW_FORMAL_FREE.u_stack.g_flops.mem_reg[k] == v[ORDER_W-1:0])) stacked = 1'b1;
        end
      end
      assign rtl_live[v] = (v < fresh) && !(top_valid && (top == v[ORDER_W-1:0])) && !stacked;
      assign order_fields[v] = `BW_FORMAL_STORE.u_static.g_flops.mem_reg[v];
      assign order_qty[v] = `BW_FORMAL_STORE.u_qty.g_flops.mem_reg[v];
      assign order_next[v] = `BW_FORMAL_STORE.u_next.g_flops.mem_reg[v];
      assign order_prev[v] = `BW_FORMAL_STORE.u_prev.g_flops.mem_reg[v];
      assign order_lloc[v] = `BW_FORMAL_STORE.u_lloc.g_flops.mem_reg[v];
      assign order_oloc[v] = `BW_FORMAL_STORE.u_oloc.g_flops.mem_reg[v];
    end
  endgenerate

  // Home buckets of the two in-band prices, and of every key, worked out once from
  // constant keys, so the checks below compare stored fields with constants
  wire [LVL_BUCKET_W-1:0] tick_home0[0:1];
  wire [LVL_BUCKET_W-1:0] tick_home1[0:1];
  wire [OID_BUCKET_W-1:0] key_home0[0:(1<<KEY_BITS)-1];
  wire [OID_BUCKET_W-1:0] key_home1[0:(1<<KEY_BITS)-1];

  generate
    for (v = 0; v < 2; v = v + 1) begin : g_tick_home
      bw_lvl_hash #(
          .BUCKET_W(LVL_BUCKET_W)
      ) u_hash (
          .instrument({`BW_INSTR_W{1'b0}}),
          .tick      ((v == 1) ? TICK_ONE : TICK_ZERO),
          .bucket0   (tick_home0[v]),
          .bucket1   (tick_home1[v])
      );
    end
    for (v = 0; v < (1 << KEY_BITS); v = v + 1) begin : g_key_home
      localparam [KEY_BITS-1:0] KEY = v;
      // Only the bucket bits of each hash are compared
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`BW_CRC_W-1:0] crc0;
      wire [`BW_CRC_W-1:0] crc1;
      /* verilator lint_on UNUSEDSIGNAL */
      bw_oid_hash u_hash (
          .session({`BW_SESSION_W{1'b0}}),
          .coid   ({{(`BW_COID_W - KEY_BITS) {1'b0}}, KEY}),
          .crc0   (crc0),
          .crc1   (crc1)
      );
      assign key_home0[v] = crc0[OID_BUCKET_W-1:0];
      assign key_home1[v] = crc1[OID_BUCKET_W-1:0];
    end
  endgenerate

  // Level ways, each in a bucket of its own hash if it holds one of the two prices
  wire [`BW_LVL_ENTRY_W-1:0] level_entry[0:LVL_SLOTS-1];
  wire [`BW_LVL_LOC_W-1:0] level_loc[0:LVL_SLOTS-1];
  wire [LVL_SLOTS-1:0] level_home;

  generate
    for (v = 0; v < LVL_SLOTS; v = v + 1) begin : g_level
      localparam integer RAM = v / LVL_BUCKETS;
      localparam integer BUCKET = v % LVL_BUCKETS;
      wire [`BW_LVL_ENTRY_W-1:0] entry = u_eng.u_lvl.g_way[RAM].u_ram.g_flops.mem_reg[BUCKET];
      wire high = (entry[`BW_LVL_TICK] == TICK_ONE);
      assign level_entry[v] = entry;
      assign level_loc[v] = {1'b0, RAM[2], BUCKET[11:0], RAM[1:0]};
      assign level_home[v] = (((RAM < 4) ? tick_home0[high] : tick_home1[high]) == BUCKET[LVL_BUCKET_W-1:0]);
    end
  endgenerate

  // Order-ID ways and stash, and their home buckets
  wire [KEYS-1:0] key_valid;
  wire [HW-1:0] key_handle[0:KEYS-1];
  wire [`BW_COID_W-1:0] key_coid[0:KEYS-1];
  wire [`BW_SESSION_W-1:0] key_session[0:KEYS-1];
  wire [`BW_OID_LOC_W-1:0] key_loc[0:KEYS-1];
  wire [KEYS-1:0] key_home;

  generate
    for (v = 0; v < OID_SLOTS; v = v + 1) begin : g_key
      localparam integer RAM = v / OID_BUCKETS;
      localparam integer BUCKET = v % OID_BUCKETS;
      wire [`BW_OID_ENTRY_W-1:0] entry = u_eng.u_oid.g_way[RAM].u_ram.g_flops.mem_reg[BUCKET];
      wire [KEY_BITS-1:0] key = entry[`BW_OID_COID_LSB+:KEY_BITS];
      assign key_valid[v] = entry[`BW_OID_VALID];
      assign key_handle[v] = entry[`BW_OID_HANDLE];
      assign key_coid[v] = entry[`BW_OID_COID];
      assign key_session[v] = entry[`BW_OID_SESSION];
      assign key_loc[v] = {1'b0, RAM[2], BUCKET[12:0], RAM[1:0]};
      assign key_home[v] = (((RAM < 4) ? key_home0[key] : key_home1[key]) == BUCKET[OID_BUCKET_W-1:0]);
    end
    for (v = 0; v < OID_STASH; v = v + 1) begin : g_key_stash
      assign key_valid[OID_SLOTS+v] = u_eng.u_oid.u_stash.valid_reg[v];
      assign key_handle[OID_SLOTS+v] = u_eng.u_oid.u_stash.handle_reg[v];
      assign key_coid[OID_SLOTS+v] = u_eng.u_oid.u_stash.coid_reg[v];
      assign key_session[OID_SLOTS+v] = u_eng.u_oid.u_stash.session_reg[v];
      assign key_loc[OID_SLOTS+v] = {1'b1, 13'd0, v[2:0]};
      assign key_home[OID_SLOTS+v] = 1'b1;
    end
  endgenerate

  // Special queues and side totals
  wire [`BW_AGG_ENTRY_W-1:0] totals_entry[0:1];
  assign totals_entry[0] = u_eng.u_agg.g_side[0].u_ram.g_flops.mem_reg[0];
  assign totals_entry[1] = u_eng.u_agg.g_side[1].u_ram.g_flops.mem_reg[0];

  // Check the engine's book against the shadow

  reg free_good;
  reg orders_good;
  reg levels_good;
  reg specials_good;
  reg hash_good;
  reg cache_good;
  reg level_found;
  reg hash_found;
  reg cache_found;
  reg [3:0] level_queue;
  reg [3:0] special_queue;
  reg [3:0] stash_count;
  reg [`BW_AGG_Q_W-1:0] special;
  reg [`BW_LVL_LOC_W-1:0] cache_location;
  integer fa;
  integer cs;
  integer fb;
  integer oa;
  integer la;
  integer lb;
  integer sa;
  integer sb;
  integer ka;
  integer kb;
  integer ca;
  integer cb;

  // Free list: distinct handles that were handed out before, and exactly the free ones
  always @(*) begin
    free_good = 1'b1;
    if ((fresh > NUM_ORDERS) || (depth > fresh)) free_good = 1'b0;
    if (top_valid && ({1'b0, top} >= fresh)) free_good = 1'b0;
    if ((depth != {COUNT_W{1'b0}}) && !top_valid) free_good = 1'b0;
    for (fa = 0; fa < NUM_ORDERS; fa = fa + 1) begin
      if (fa < depth) begin
        if ({1'b0, `BW_FORMAL_FREE.u_stack.g_flops.mem_reg[fa]} >= fresh) free_good = 1'b0;
        if (top_valid && (`BW_FORMAL_FREE.u_stack.g_flops.mem_reg[fa] == top)) free_good = 1'b0;
        for (fb = 0; fb < fa; fb = fb + 1) begin
          if (`BW_FORMAL_FREE.u_stack.g_flops.mem_reg[fa] == `BW_FORMAL_FREE.u_stack.g_flops.mem_reg[fb])
            free_good = 1'b0;
        end
      end
    end
    if (rtl_live != book_live) free_good = 1'b0;
    if (orders_live != live_count) free_good = 1'b0;
  end

  // Orders: fields, quantities and links as the shadow has them
  always @(*) begin
    orders_good = 1'b1;
    for (oa = 0; oa < NUM_ORDERS; oa = oa + 1) begin
      if (book_live[oa]) begin
        if ((order_fields[oa][`BW_ORD_SIDE] != book_side[oa]) ||
            (order_fields[oa][`BW_ORD_OTYPE] != book_otype[oa]) ||
            (order_fields[oa][`BW_ORD_PLACE] != book_place_of[oa]) ||
            (order_fields[oa][`BW_ORD_PRICE] != {{(`BW_PRICE_W - 2) {1'b0}}, book_price_of[oa]}) ||
            (order_fields[oa][`BW_ORD_TICK] != ((book_place_of[oa] == `BW_PLACE_IN_BAND) ?
                (book_tick[oa] ? TICK_ONE : TICK_ZERO) : {TW{1'b0}})) ||
            (order_fields[oa][`BW_ORD_INSTR] != {`BW_INSTR_W{1'b0}}) ||
            (order_fields[oa][`BW_ORD_COID] != {{(`BW_COID_W - KEY_BITS) {1'b0}}, book_key_of[oa]}) ||
            (order_fields[oa][`BW_ORD_SESSION] != {`BW_SESSION_W{1'b0}}) ||
            (order_fields[oa][`BW_ORD_CLASS] != `BW_CLASS_REGULAR))
          orders_good = 1'b0;
        if ((order_qty[oa][`BW_ORD_REMAINING] != book_rem_of[oa]) ||
            (order_qty[oa][`BW_ORD_DISPLAYED] != book_disp_of[oa]))
          orders_good = 1'b0;
        if (order_next[oa][`BW_ORD_LINK_VALID] != next_exists[oa]) orders_good = 1'b0;
        if (next_exists[oa] && (order_next[oa][`BW_ORD_LINK_HANDLE] != next_expected[oa])) orders_good = 1'b0;
        if (order_prev[oa][`BW_ORD_LINK_VALID] != (book_rank_of[oa] != {ORDER_W{1'b0}})) orders_good = 1'b0;
        if ((book_rank_of[oa] != {ORDER_W{1'b0}}) && (order_prev[oa][`BW_ORD_LINK_HANDLE] != prev_expected[oa]))
          orders_good = 1'b0;
      end
    end
  end

  // Levels: one valid way per price and side with orders, at the place its orders
  // keep, holding the count, total, head and tail of its queue; no other valid way
  always @(*) begin
    levels_good = 1'b1;
    level_found = 1'b0;
    for (lb = 0; lb < LVL_SLOTS; lb = lb + 1) begin
      level_queue = {level_entry[lb][`BW_LVL_SIDE], KIND_LEVEL, level_entry[lb][`BW_LVL_TICK] == TICK_ONE};
      if (level_entry[lb][`BW_LVL_VALID]) begin
        if ((level_entry[lb][`BW_LVL_INSTR] != {`BW_INSTR_W{1'b0}}) || !level_home[lb] || level_entry[lb][`BW_LVL_IO] ||
            ((level_entry[lb][`BW_LVL_TICK] != TICK_ZERO) && (level_entry[lb][`BW_LVL_TICK] != TICK_ONE)))
          levels_good = 1'b0;
        if ((queue_count[level_queue] == 16'd0) || (level_entry[lb][`BW_LVL_COUNT] != queue_count[level_queue]) ||
            (level_entry[lb][`BW_LVL_QTY] != queue_sum[level_queue]) ||
            (level_entry[lb][`BW_LVL_HEAD] != queue_head[level_queue]) ||
            (level_entry[lb][`BW_LVL_TAIL] != queue_tail[level_queue]) ||
            (order_lloc[queue_head[level_queue][ORDER_W-1:0]] != level_loc[lb]))
          levels_good = 1'b0;
      end
    end
    for (la = 0; la < NUM_ORDERS; la = la + 1) begin
      if (book_live[la] && (queue_id[la][2:1] == KIND_LEVEL)) begin
        level_found = 1'b0;
        for (lb = 0; lb < LVL_SLOTS; lb = lb + 1) begin
          if ((order_lloc[la] == level_loc[lb]) && level_entry[lb][`BW_LVL_VALID] &&
              (level_entry[lb][`BW_LVL_SIDE] == book_side[la]) &&
              (level_entry[lb][`BW_LVL_TICK] == (book_tick[la] ? TICK_ONE : TICK_ZERO)))
            level_found = 1'b1;
        end
        if (!level_found) levels_good = 1'b0;
      end
    end
    if (u_eng.u_lvl.levels_live_reg != book_levels) levels_good = 1'b0;
    for (lb = 0; lb < LVL_STASH; lb = lb + 1) begin
      if (u_eng.u_lvl.stash_reg[lb][`BW_LVL_VALID]) levels_good = 1'b0;
    end
    if (u_eng.u_lvl.stash_used_reg != 4'd0) levels_good = 1'b0;
  end

  // Special queues and side totals
  always @(*) begin
    specials_good = 1'b1;
    for (sa = 0; sa < 2; sa = sa + 1) begin
      for (sb = 1; sb < 4; sb = sb + 1) begin
        special_queue = {sa[0], sb[1:0], 1'b0};
        special = totals_entry[sa][`BW_AGG_Q_W*(sb-1)+:`BW_AGG_Q_W];
        if ((special[`BW_AGG_Q_COUNT] != queue_count[special_queue]) ||
            (special[`BW_AGG_Q_TOTAL] != queue_sum[special_queue]))
          specials_good = 1'b0;
        if ((queue_count[special_queue] != 16'd0) && ((special[`BW_AGG_Q_HEAD] != queue_head[special_queue]) ||
                                              (special[`BW_AGG_Q_TAIL] != queue_tail[special_queue])))
          specials_good = 1'b0;
      end
      if ((totals_entry[sa][`BW_AGG_INBAND] != book_inband[sa*`BW_SUM_W+:`BW_SUM_W]) ||
          (totals_entry[sa][`BW_AGG_IO] != {`BW_SUM_W{1'b0}}))
        specials_good = 1'b0;
    end
  end

  // Order-ID table: one entry per live order, at the place the order keeps, in a
  // bucket of its own hash; every valid entry belongs to a live order
  always @(*) begin
    hash_good   = 1'b1;
    hash_found  = 1'b0;
    stash_count = 4'd0;
    for (kb = 0; kb < KEYS; kb = kb + 1) begin
      if (key_valid[kb]) begin
        if ((key_handle[kb] >= NUM_ORDERS) || !key_home[kb] ||
            (key_session[kb] != {`BW_SESSION_W{1'b0}}))
          hash_good = 1'b0;
        else if (!book_live[key_handle[kb][ORDER_W-1:0]] ||
                 (key_coid[kb] != {{(`BW_COID_W - KEY_BITS) {1'b0}}, book_key_of[key_handle[kb][ORDER_W-1:0]]}) ||
                 (order_oloc[key_handle[kb][ORDER_W-1:0]] != key_loc[kb]))
          hash_good = 1'b0;
        if (kb >= OID_SLOTS) stash_count = stash_count + 4'd1;
      end
    end
    for (ka = 0; ka < NUM_ORDERS; ka = ka + 1) begin
      if (book_live[ka]) begin
        hash_found = 1'b0;
        for (kb = 0; kb < KEYS; kb = kb + 1) begin
          if (key_valid[kb] && (key_loc[kb] == order_oloc[ka]) && (key_handle[kb] == ka[HW-1:0])) hash_found = 1'b1;
        end
        if (!hash_found) hash_good = 1'b0;
      end
    end
    if (u_eng.u_oid.u_stash.used_reg != stash_count) hash_good = 1'b0;
  end

  // Caches: each valid entry holds what its table holds, a level of its own side
  always @(*) begin
    cache_good = 1'b1;
    cache_found = 1'b0;
    cache_location = {`BW_LVL_LOC_W{1'b0}};
    for (ca = 0; ca < 2; ca = ca + 1) begin
      if (`BW_FORMAL_CACHE.level_valid_reg[ca]) begin
        cache_location = `BW_FORMAL_CACHE.level_location_reg[ca];
        cache_found = 1'b0;
        for (cb = 0; cb < LVL_SLOTS; cb = cb + 1) begin
          if ((level_loc[cb] == cache_location) &&
              (level_entry[cb] == `BW_FORMAL_CACHE.level_entry_reg[ca]))
            cache_found = 1'b1;
        end
        if (!cache_found || (`BW_FORMAL_CACHE.level_entry_reg[ca][`BW_LVL_SIDE] != ca[0]) ||
            `BW_FORMAL_CACHE.level_sibling_reg[ca])
          cache_good = 1'b0;
      end
      for (cs = 3 * ca; cs < 3 * ca + 3; cs = cs + 1) begin
        if (`BW_FORMAL_AHEAD.valid_reg[cs]) begin
          cache_found = 1'b0;
          for (cb = 0; cb < LVL_SLOTS; cb = cb + 1) begin
            if ((level_loc[cb] == `BW_FORMAL_AHEAD.location_reg[cs]) &&
                (level_entry[cb] == `BW_FORMAL_AHEAD.entry_reg[cs]))
              cache_found = 1'b1;
          end
          if (!cache_found || `BW_FORMAL_AHEAD.sibling_reg[cs]) cache_good = 1'b0;
        end
      end
      if (`BW_FORMAL_CACHE.totals_valid_reg[ca] &&
          ((`BW_FORMAL_CACHE.totals_instr_reg[ca] != {`BW_INSTR_W{1'b0}}) ||
           (`BW_FORMAL_CACHE.totals_entry_reg[ca] != totals_entry[ca])))
        cache_good = 1'b0;
    end
  end

  // Everything the checks above read from the engine, in one vector
  localparam integer FREE_VIEW_W = 2 * COUNT_W + 1 + ORDER_W + NUM_ORDERS * ORDER_W;
  localparam integer ORDER_VIEW_W = `BW_ORD_STATIC_W + `BW_ORD_QTY_W + 2 * `BW_ORD_LINK_W +
      `BW_LVL_LOC_W + `BW_OID_LOC_W;
  localparam integer KEY_VIEW_W = 1 + HW + `BW_COID_W + `BW_SESSION_W;
  localparam integer CACHE_VIEW_W = 2 * (9 + 4 * `BW_LVL_LOC_W + 4 * `BW_LVL_ENTRY_W + `BW_INSTR_W +
      `BW_AGG_ENTRY_W);
  localparam integer VIEW_W = FREE_VIEW_W + NUM_ORDERS * ORDER_VIEW_W + (LVL_SLOTS + LVL_STASH) *
      `BW_LVL_ENTRY_W + 32 + 2 * `BW_AGG_ENTRY_W + KEYS * KEY_VIEW_W + 16 + CACHE_VIEW_W + 16;

  wire [FREE_VIEW_W-1:0] free_view;
  wire [NUM_ORDERS*ORDER_VIEW_W-1:0] order_view;
  wire [(LVL_SLOTS+LVL_STASH)*`BW_LVL_ENTRY_W-1:0] level_view;
  wire [KEYS*KEY_VIEW_W-1:0] key_view;
  wire [CACHE_VIEW_W-1:0] cache_view;
  wire [VIEW_W-1:0] view;
  wire [15:0] levels_view = u_eng.u_lvl.levels_live_reg;
  wire [15:0] level_stash_view = {12'd0, u_eng.u_lvl.stash_used_reg};
  wire [15:0] key_stash_view = {12'd0, u_eng.u_oid.u_stash.used_reg};

  generate
    for (v = 0; v < NUM_ORDERS; v = v + 1) begin : g_order_view
      assign free_view[v*ORDER_W+:ORDER_W] = `BW_FORMAL_FREE.u_stack.g_flops.mem_reg[v];
      assign order_view[v*ORDER_VIEW_W+:ORDER_VIEW_W] = {
        order_fields[v], order_qty[v], order_next[v], order_prev[v], order_lloc[v], order_oloc[v]
      };
    end
    for (v = 0; v < LVL_SLOTS; v = v + 1) begin : g_level_view
      assign level_view[v*`BW_LVL_ENTRY_W+:`BW_LVL_ENTRY_W] = level_entry[v];
    end
    for (v = 0; v < LVL_STASH; v = v + 1) begin : g_stash_view
      assign level_view[(LVL_SLOTS+v)*`BW_LVL_ENTRY_W+:`BW_LVL_ENTRY_W] = u_eng.u_lvl.stash_reg[v];
    end
    for (v = 0; v < KEYS; v = v + 1) begin : g_key_view
      assign key_view[v*KEY_VIEW_W+:KEY_VIEW_W] = {key_valid[v], key_handle[v], key_coid[v], key_session[v]};
    end
    for (v = 0; v < 2; v = v + 1) begin : g_cache_view
      assign cache_view[v*(CACHE_VIEW_W/2)+:(CACHE_VIEW_W/2)] = {
        `BW_FORMAL_CACHE.level_valid_reg[v],
        `BW_FORMAL_CACHE.level_sibling_reg[v],
        `BW_FORMAL_CACHE.level_location_reg[v],
        `BW_FORMAL_CACHE.level_entry_reg[v],
        `BW_FORMAL_CACHE.totals_valid_reg[v],
        `BW_FORMAL_CACHE.totals_instr_reg[v],
        `BW_FORMAL_CACHE.totals_entry_reg[v],
        `BW_FORMAL_AHEAD.valid_reg[3*v],
        `BW_FORMAL_AHEAD.sibling_reg[3*v],
        `BW_FORMAL_AHEAD.location_reg[3*v],
        `BW_FORMAL_AHEAD.entry_reg[3*v],
        `BW_FORMAL_AHEAD.valid_reg[3*v+1],
        `BW_FORMAL_AHEAD.sibling_reg[3*v+1],
        `BW_FORMAL_AHEAD.location_reg[3*v+1],
        `BW_FORMAL_AHEAD.entry_reg[3*v+1],
        `BW_FORMAL_AHEAD.valid_reg[3*v+2],
        `BW_FORMAL_AHEAD.sibling_reg[3*v+2],
        `BW_FORMAL_AHEAD.location_reg[3*v+2],
        `BW_FORMAL_AHEAD.entry_reg[3*v+2]
      };
    end
  endgenerate

  assign free_view[FREE_VIEW_W-1:NUM_ORDERS*ORDER_W] = {fresh, depth, top_valid, top};
  assign view = {
    free_view,
    order_view,
    level_view,
    levels_view,
    level_stash_view,
    totals_entry[1],
    totals_entry[0],
    key_view,
    key_stash_view,
    cache_view,
    orders_live
  };

  // A quiet engine keeps what the checks read and commits nothing, so the book at the
  // first quiet cycle after an op is the book checked at the end of the proof
  reg [VIEW_W-1:0] view_last_reg;
  reg calm_last_reg;

  always @(posedge clk) begin
    view_last_reg <= view;
    calm_last_reg <= quiet;
  end

  wire idle_good = (!calm_last_reg || (view == view_last_reg)) && !(quiet && commit_fire);

  assign shadow_ok = shadow_good;
  assign free_ok = free_good;
  assign orders_ok = orders_good;
  assign levels_ok = levels_good;
  assign specials_ok = specials_good;
  assign hash_ok = hash_good;
  assign cache_ok = cache_good;

  // Quiet: every op has its message, the sequencer is idle, nothing is dirty or
  // queued, and every pipeline and request queue of the engine and its tables is empty

  reg [3:0] owed_reg;
  reg [3:0] settle_reg;

  wire fifos_empty =
      (`BW_FORMAL_DECIDE.u_front.u_op_queue.count_reg == 2'd0) &&
      (`BW_FORMAL_DECIDE.u_front.u_op_queue.rd_ptr_reg == `BW_FORMAL_DECIDE.u_front.u_op_queue.wr_ptr_reg) &&
      (`BW_FORMAL_DECIDE.u_front.u_lookups.count_reg == 2'd0) &&
      (`BW_FORMAL_DECIDE.u_front.u_lookups.rd_ptr_reg == `BW_FORMAL_DECIDE.u_front.u_lookups.wr_ptr_reg) &&
      (`BW_FORMAL_APPLY.u_out.u_msg_queue.count_reg == 3'd0) &&
      (`BW_FORMAL_APPLY.u_out.u_msg_queue.rd_ptr_reg == `BW_FORMAL_APPLY.u_out.u_msg_queue.wr_ptr_reg) &&
      (`BW_FORMAL_APPLY.u_writes.u_level_queue.count_reg == 3'd0) &&
      (`BW_FORMAL_APPLY.u_writes.u_level_queue.rd_ptr_reg == `BW_FORMAL_APPLY.u_writes.u_level_queue.wr_ptr_reg) &&
      (`BW_FORMAL_APPLY.u_writes.g_bitmap_queue[0].u_bitmap_queue.count_reg == 3'd0) &&
      (`BW_FORMAL_APPLY.u_writes.g_bitmap_queue[0].u_bitmap_queue.rd_ptr_reg ==
       `BW_FORMAL_APPLY.u_writes.g_bitmap_queue[0].u_bitmap_queue.wr_ptr_reg) &&
      (`BW_FORMAL_APPLY.u_writes.g_bitmap_queue[1].u_bitmap_queue.count_reg == 3'd0) &&
      (`BW_FORMAL_APPLY.u_writes.g_bitmap_queue[1].u_bitmap_queue.rd_ptr_reg ==
       `BW_FORMAL_APPLY.u_writes.g_bitmap_queue[1].u_bitmap_queue.wr_ptr_reg) &&
      (`BW_FORMAL_APPLY.u_writes.queue_removed == 3'd0) &&
      (`BW_FORMAL_APPLY.u_writes.queue_removed_stash == 3'd0) &&
      (`BW_FORMAL_APPLY.u_writes.queue_created == 3'd0) &&
      (`BW_FORMAL_APPLY.u_writes.queue_created_stash == 3'd0);

  wire engine_idle =
      !u_eng.u_arb.op_valid_reg && (u_eng.u_arb.inside_reg == 4'd0) && !`BW_FORMAL_DECIDE.u_front.next_valid &&
      !`BW_FORMAL_DECIDE.u_front.first_valid_reg && !`BW_FORMAL_DECIDE.u_front.park_valid_reg &&
      (`BW_FORMAL_DECIDE.u_seq.state_reg == 3'd0) && !`BW_FORMAL_DECIDE.u_seq.oid_pending_reg &&
      !`BW_FORMAL_DECIDE.u_seq.delete_todo_reg &&
      !`BW_FORMAL_STORE.fresh_reg && !`BW_FORMAL_STORE.prev_fresh_reg && !`BW_FORMAL_STORE.prev_hold_reg &&
      !`BW_FORMAL_APPLY.u_commit.link_pending_reg && (`BW_FORMAL_APPLY.u_commit.insert_age_reg == 2'd0) &&
      !`BW_FORMAL_FREE.refill_reg &&
      (`BW_FORMAL_CACHE.level_dirty_reg == 2'b00) && (`BW_FORMAL_CACHE.totals_dirty_reg == 2'b00) &&
      (`BW_FORMAL_CACHE.level_wb_todo_reg == 2'b00) && !`BW_FORMAL_CACHE.level_read_todo_reg &&
      !`BW_FORMAL_CACHE.level_probe_todo_reg && !`BW_FORMAL_CACHE.totals_wb_todo_reg &&
      !`BW_FORMAL_CACHE.totals_read_todo_reg && !`BW_FORMAL_CACHE.totals_wait_reg &&
      (`BW_FORMAL_AHEAD.want_reg == 6'd0) && (`BW_FORMAL_AHEAD.wait_reg == 6'd0) &&
      (`BW_FORMAL_AHEAD.stale_reg == 6'd0) && !`BW_FORMAL_CACHE.capture_wait_reg &&
      !`BW_FORMAL_CACHE.serve_reg &&
      (`BW_FORMAL_CACHE.level_count_reg == 2'd0) && (`BW_FORMAL_CACHE.seq_count_reg == 2'd0);

  wire tables_idle =
      u_eng.u_oid.init_done_reg && !u_eng.u_oid.s1_valid_reg && !u_eng.u_oid.s2_valid_reg &&
      !u_eng.u_oid.s3_lookup_reg && !u_eng.u_oid.rsp_valid_reg && !u_eng.u_oid.loc_valid_reg &&
      !u_eng.u_oid.res_valid_reg && (u_eng.u_oid.u_chain.state_reg == 3'd0) &&
      u_eng.u_lvl.init_done_reg && !u_eng.u_lvl.s0_valid_reg && !u_eng.u_lvl.s1_valid_reg &&
      !u_eng.u_lvl.eng_rsp_valid_reg &&
      u_eng.u_agg.init_done_reg && !u_eng.u_agg.eng_data_reg && !u_eng.u_agg.eng_rsp_valid_reg &&
      u_eng.u_bmp.init_done_reg && !u_eng.u_bmp.fill_pending_reg && !u_eng.u_bmp.wb_valid_reg &&
      (u_eng.u_bmp.u_walk_buy.state_reg == 3'd0) && (u_eng.u_bmp.u_walk_sell.state_reg == 3'd0);

  // Calm: nothing owed, sent or held, the conditions earlier revisions checked at
  wire engine_calm = (owed_reg == 4'd0) && !rec_valid_reg && !unx_valid &&
      (`BW_FORMAL_DECIDE.u_seq.state_reg == 3'd0) && !`BW_FORMAL_APPLY.u_commit.link_pending_reg &&
      (`BW_FORMAL_CACHE.level_dirty_reg == 2'b00) && (`BW_FORMAL_CACHE.totals_dirty_reg == 2'b00) &&
      (`BW_FORMAL_CACHE.level_wb_todo_reg == 2'b00) && !`BW_FORMAL_CACHE.totals_wb_todo_reg &&
      !`BW_FORMAL_APPLY.u_writes.level_valid && !`BW_FORMAL_APPLY.u_writes.bitmap_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg   <= 4'd0;
      settle_reg <= 4'd0;
    end else begin
      owed_reg <= owed_reg + {3'd0, rec_fire} + {3'd0, unx_fire} - {3'd0, msg_fire};
      if (!engine_calm) settle_reg <= 4'd0;
      else if (settle_reg != SETTLE[3:0]) settle_reg <= settle_reg + 4'd1;
    end
  end

  wire settled = rst_n && init_done && engine_calm && (settle_reg == SETTLE[3:0]);
  wire pipes_idle = fifos_empty && engine_idle && tables_idle;
  assign quiet = rst_n && init_done && engine_calm && pipes_idle && (slots_used_reg == {SLOT_W{1'b0}});

  // Record ops: adds, cancels and modifies of one instrument

  wire [TW-1:0] op_tick_value = (price_reg == 2'd2) ? TICK_ONE : TICK_ZERO;
  wire [`BW_PLACE_W-1:0] rec_place = market_reg ? `BW_PLACE_MARKET : place_of(side_reg, price_reg);

  always @(*) begin
    rec_data = {OP_W{1'b0}};
    rec_data[`BW_OP_CODE] = rec_code;
    rec_data[`BW_OP_SIDE] = side_reg;
    rec_data[`BW_OP_OTYPE] = market_reg;
    rec_data[`BW_OP_PLACE] = rec_place;
    rec_data[`BW_OP_TICK] = (rec_place == `BW_PLACE_IN_BAND) ? op_tick_value : {TW{1'b0}};
    rec_data[`BW_OP_SEQ] = {24'd0, seq_reg};
    rec_data[`BW_OP_COID] = {{(`BW_COID_W - KEY_BITS) {1'b0}}, key_reg};
    rec_data[`BW_OP_PRICE] = market_reg ? {`BW_PRICE_W{1'b0}} : {{(`BW_PRICE_W - 2) {1'b0}}, price_reg};
    rec_data[`BW_OP_QTY] = qty_reg;
    rec_data[`BW_OP_DISP] = disp_reg;
    rec_data[`BW_OP_KIND] = (kind_reg == 2'd1) ? `BW_KIND_CANCEL :
        ((kind_reg == 2'd2) ? `BW_KIND_MODIFY : `BW_KIND_ADD);
    if (kind_reg == 2'd1) begin
      rec_data[`BW_OP_SIDE]  = 1'b0;
      rec_data[`BW_OP_OTYPE] = 1'b0;
      rec_data[`BW_OP_PLACE] = `BW_PLACE_IN_BAND;
      rec_data[`BW_OP_TICK]  = {TW{1'b0}};
      rec_data[`BW_OP_PRICE] = {`BW_PRICE_W{1'b0}};
      rec_data[`BW_OP_QTY]   = {QW{1'b0}};
      rec_data[`BW_OP_DISP]  = {QW{1'b0}};
    end
  end

  // Send a record op only while no run is on its way, as the phase unit holds
  // records of an uncrossing instrument
  wire rec_load = init_done && rec_request && !run_reg && (!rec_valid_reg || rec_fire);
  wire [QW-1:0] rec_qty_value = (rec_qty == {QTY_BITS{1'b0}}) ? {{(QW - 1) {1'b0}}, 1'b1} :
      {{(QW - QTY_BITS) {1'b0}}, rec_qty};

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 1'b0;
      seq_reg       <= 8'd0;
    end else begin
      if (rec_fire) seq_reg <= seq_reg + 8'd1;
      if (rec_load) rec_valid_reg <= 1'b1;
      else if (rec_fire) rec_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rec_load) begin
      kind_reg   <= (rec_kind == 2'd3) ? 2'd0 : rec_kind;
      side_reg   <= rec_side;
      market_reg <= rec_market;
      price_reg  <= rec_price;
      key_reg    <= rec_key;
      qty_reg    <= rec_qty_value;
      disp_reg   <= {{(QW - QTY_BITS) {1'b0}}, rec_disp};
    end
  end

  // Runs: at a quiet point, walk one queue from its head as allocation does, filling
  // whole orders and then part or all of the last one, or purging or exporting them;
  // or take one order anywhere in its queue

  wire [3:0] pick_queue = queue_id[fill_handle];
  wire [15:0] pick_count = queue_count[pick_queue];
  wire [ORDER_W-1:0] pick_last = fill_any ? {ORDER_W{1'b0}} :
      (({{(16 - ORDER_W) {1'b0}}, fill_length} < pick_count) ? fill_length : pick_count[ORDER_W-1:0] - 1'b1);
  wire run_start = quiet && fill_request && book_live[fill_handle];
  reg [HW-1:0] run_pick[0:NUM_ORDERS-1];
  reg [QW-1:0] run_pick_qty[0:NUM_ORDERS-1];
  wire [QW-1:0] last_part = {{(QW - QTY_BITS) {1'b0}}, fill_last_qty};

  integer n;
  integer m;
  integer pa;
  always @(*) begin
    for (n = 0; n < NUM_ORDERS; n = n + 1) begin
      run_pick[n] = {HW{1'b0}};
      run_pick_qty[n] = {QW{1'b0}};
      for (pa = 0; pa < NUM_ORDERS; pa = pa + 1) begin
        if (book_live[pa] && (queue_id[pa] == pick_queue) && (book_rank_of[pa] == n[ORDER_W-1:0])) begin
          run_pick[n] = pa[HW-1:0];
          run_pick_qty[n] = book_rem_of[pa];
        end
      end
    end
    if (fill_any) begin
      run_pick[0] = {{(HW - ORDER_W) {1'b0}}, fill_handle};
      run_pick_qty[0] = book_rem_of[fill_handle];
    end
    if ((last_part != {QW{1'b0}}) && (last_part < run_pick_qty[pick_last])) run_pick_qty[pick_last] = last_part;
  end

  assign unx_valid = run_reg;
  assign fill_run  = run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else if (run_start) begin
      run_reg <= 1'b1;
    end else if (unx_fire && (run_index_reg == run_last_reg)) begin
      run_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (run_start) begin
      run_index_reg <= {ORDER_W{1'b0}};
      run_last_reg  <= pick_last;
      run_side_reg  <= book_side[fill_handle];
      run_kind_reg  <= fill_kind;
      run_tick_reg  <= fill_tick;
      for (m = 0; m < NUM_ORDERS; m = m + 1) begin
        run_handle_reg[m] <= run_pick[m];
        run_qty_reg[m]    <= run_pick_qty[m];
      end
    end else if (unx_fire) begin
      run_index_reg <= run_index_reg + 1'b1;
    end
  end

  always @(*) begin
    unx_data                  = {OP_W{1'b0}};
    unx_data[`BW_OP_CODE]     = run_code;
    unx_data[`BW_OP_SIDE]     = run_side_reg;
    unx_data[`BW_OP_HANDLE]   = run_handle_reg[run_index_reg];
    if (run_kind_reg == 2'd0) begin
      unx_data[`BW_OP_TICK]     = run_tick_reg ? TICK_ONE : TICK_ZERO;
      unx_data[`BW_OP_PRICE]    = {{(`BW_PRICE_W - 2) {1'b0}}, run_tick_reg ? 2'd2 : 2'd1};
      unx_data[`BW_OP_FILL_QTY] = run_qty_reg[run_index_reg];
    end
    if (run_kind_reg == 2'd3) unx_data[`BW_OP_FLAGS] = 8'd1 << `BW_EXPORT_FIRST;
  end

  // Commits by kind, for the testbench's tally: add, cancel, fill or purge, modify
  // that keeps, modify that moves, move back to its own level, export
  wire move_same_level = `BW_FORMAL_DECIDE.u_modify.mod_same_level_reg;
  wire modify_keeps = `BW_FORMAL_APPLY.mod_ok && `BW_FORMAL_DECIDE.mod_keeps;
  wire remove_ok = `BW_FORMAL_APPLY.remove_ok;
  wire cancel_op = `BW_FORMAL_APPLY.op_is_cancel;
  wire add_ok = `BW_FORMAL_APPLY.add_ok;
  wire export_op = (`BW_FORMAL_DECIDE.op_code == `BW_OP_EXPORT);
  assign events = {
    commit_fire && export_op,
    unlink_fire && move_same_level,
    unlink_fire,
    commit_fire && modify_keeps,
    commit_fire && remove_ok && !cancel_op && !export_op,
    commit_fire && remove_ok && cancel_op,
    commit_fire && add_ok
  };

  // Properties, checked where the engine is quiet and the tables hold the whole book
  wire book_good = shadow_good && free_good && orders_good && levels_good && specials_good && hash_good &&
      cache_good;
  wire slots_good = !((rec_fire || unx_fire) && (slots_used_reg == OP_SLOTS[SLOT_W-1:0])) &&
      !(commit_fire && (slots_used_reg == {SLOT_W{1'b0}}));

  // An add takes a handle that no order holds
  wire take_good = !(commit_fire && (slot_code_reg[0] == CODE_ADD) && do_place &&
                     ((take_handle >= NUM_ORDERS) || book_live[take_handle[ORDER_W-1:0]]));

`ifndef BW_PROOF
  always @(*) begin
    if (quiet) begin
      assert (shadow_good);
      assert (free_good);
      assert (orders_good);
      assert (levels_good);
      assert (specials_good);
      assert (hash_good);
      assert (cache_good);
    end
  end
`endif

`ifndef BW_PROOF
  always @(*) begin
    if (rst_n) begin
      assert (slots_good);
      assert (take_good);
      assert (idle_good);
      if (settled) assert (pipes_idle);
    end
  end
`endif

`ifdef BW_PROOF
  // Op kinds of the proof jobs
  localparam integer KIND_ADD = 1;
  localparam integer KIND_CANCEL = 2;
  localparam integer KIND_MODIFY_KEEP = 3;
  localparam integer KIND_MODIFY_MOVE = 4;
  localparam integer KIND_FILL_FULL = 5;
  localparam integer KIND_FILL_PART = 6;
  localparam integer KIND_EXPORT = 7;
  localparam integer KIND_PURGE = 8;
  localparam integer KIND_IDLE = 9;

  // One op from any quiet book that meets the properties, then the engine must be
  // quiet again by BOUND cycles, so the depth covers the op to its end. Op kind 0
  // starts in reset instead and sends nothing, so the first quiet book is checked.
  reg [5:0] cycle_reg;
  reg msg_ready_last_reg;
  reg sent_reg;

  always @(posedge clk) begin
    cycle_reg <= first_reg ? 6'd1 : ((cycle_reg == 6'd63) ? cycle_reg : cycle_reg + 6'd1);
    msg_ready_last_reg <= msg_ready;
    if (first_reg) sent_reg <= 1'b0;
    else if (rec_fire || unx_fire) sent_reg <= 1'b1;
  end

  wire rec_job = (OP_KIND >= KIND_ADD) && (OP_KIND <= KIND_MODIFY_MOVE);
  wire [ORDER_W-1:0] rec_at = key_at_start(rec_key);
  wire rec_found = key_live_start(rec_key);

  function key_live_start;
    input [KEY_BITS-1:0] key;
    integer k;
    begin
      key_live_start = 1'b0;
      for (k = 0; k < NUM_ORDERS; k = k + 1) begin
        if (book_live[k] && (book_key_of[k] == key)) key_live_start = 1'b1;
      end
    end
  endfunction

  function [ORDER_W-1:0] key_at_start;
    input [KEY_BITS-1:0] key;
    integer k;
    begin
      key_at_start = {ORDER_W{1'b0}};
      for (k = 0; k < NUM_ORDERS; k = k + 1) begin
        if (book_live[k] && (book_key_of[k] == key)) key_at_start = k[ORDER_W-1:0];
      end
    end
  endfunction

  wire rec_same = rec_found && (book_side[rec_at] == rec_side) && (book_otype[rec_at] == rec_market);
  wire rec_keeps = ((rec_market == `BW_OTYPE_MARKET) || (book_price_of[rec_at] == rec_price)) &&
      ({{(QW - QTY_BITS) {1'b0}}, rec_qty} <= book_rem_of[rec_at]);

  always @(*) begin
    if (!msg_ready_last_reg && !first_reg) assume (msg_ready);
    if (OP_KIND == 0) begin
      assume (rst_n == !first_reg);
      assume (!rec_request && !fill_request);
    end else if (OP_KIND == KIND_IDLE) begin
      // The quiet state follows some state, so whatever one cycle settles holds in it
      if (!first_reg) assume (rst_n);
      if (!first_reg && (cycle_reg == 6'd1)) assume (quiet);
    end else if (first_reg) begin
      assume (rst_n);
      assume (init_done && pipes_idle && engine_calm);
      assume (owed_reg == 4'd0);
      assume (!rec_valid_reg && !run_reg && (slots_used_reg == {SLOT_W{1'b0}}));
      assume (settle_reg == 4'd0);
      assume (book_good);
      assume (rec_request == rec_job);
      assume (fill_request == !rec_job);
      assume (rec_qty != {QTY_BITS{1'b0}});
      if (rec_market) assume (rec_price == 2'd0);
      case (OP_KIND)
        KIND_ADD: assume (rec_kind == 2'd0);
        KIND_CANCEL: assume (rec_kind == 2'd1);
        KIND_MODIFY_KEEP: begin
          assume (rec_kind == 2'd2);
          assume (!(rec_same && !rec_keeps));
        end
        KIND_MODIFY_MOVE: begin
          assume (rec_kind == 2'd2);
          assume (rec_same && !rec_keeps);
        end
        default: begin
          assume (fill_any);
          assume (book_live[fill_handle]);
        end
      endcase
      case (OP_KIND)
        KIND_FILL_FULL: begin
          assume (fill_kind == 2'd0);
          assume (fill_last_qty == {QTY_BITS{1'b0}});
        end
        KIND_FILL_PART: begin
          assume (fill_kind == 2'd0);
          assume (fill_last_qty != {QTY_BITS{1'b0}});
          assume ({{(QW - QTY_BITS) {1'b0}}, fill_last_qty} < book_rem_of[fill_handle]);
        end
        KIND_EXPORT: assume (fill_kind[1]);
        KIND_PURGE: assume (fill_kind == 2'd1);
        default: ;
      endcase
    end else begin
      assume (rst_n);
      assume (!rec_request && !fill_request);
    end
  end

  // The op is sent, committed and the engine quiet again by BOUND cycles. A quiet
  // engine with no op to take stays as it is, so the book is checked once, there.
  // The properties of every cycle are gathered in a flag checked at the same time,
  // so the solver need only look at that last cycle.
  reg quiet_last_reg;
  reg trouble_reg;
  wire trouble_now = !slots_good || !take_good || (settled && !pipes_idle) ||
      (sent_reg && quiet_last_reg && !quiet);

  always @(posedge clk) begin
    quiet_last_reg <= quiet;
    if (first_reg) trouble_reg <= 1'b0;
    else if (trouble_now) trouble_reg <= 1'b1;
  end

  wire [6:0] checks = CHECKS[6:0];

  // One cycle from any quiet engine, which keeps the state the checks read
  always @(*) begin
    if ((OP_KIND == KIND_IDLE) && !first_reg && (cycle_reg == 6'd2)) assert (idle_good);
  end

  always @(*) begin
    if ((OP_KIND != KIND_IDLE) && !first_reg && (cycle_reg == BOUND[5:0])) begin
      assert (!trouble_reg && !trouble_now);
      assert ((sent_reg || (OP_KIND == 0)) && quiet);
      if (checks[0]) assert (shadow_good);
      if (checks[1]) assert (free_good);
      if (checks[2]) assert (orders_good);
      if (checks[3]) assert (levels_good);
      if (checks[4]) assert (specials_good);
      if (checks[5]) assert (hash_good);
      if (checks[6]) assert (cache_good);
    end
  end

  // Reach the end of the op
  always @(*) begin
    if (!first_reg) cover (sent_reg && quiet);
  end
`endif

`ifndef BW_PROOF
  // Concurrent twins of the properties above, run by the simulator
  a_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> shadow_good);
  a_free :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> free_good);
  a_orders :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> orders_good);
  a_levels :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> levels_good);
  a_specials :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> specials_good);
  a_hash :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> hash_good);
  a_cache :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> cache_good);
  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slots_good);
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) take_good);
  a_idle_commit :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !commit_fire);
  a_idle_view :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |=> (view == $past(view)));
  a_settled :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> pipes_idle);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) quiet && (live_count == NUM_ORDERS));
`endif

endmodule
`undef BW_FORMAL_FREE
`undef BW_FORMAL_STORE
`undef BW_FORMAL_CACHE
`undef BW_FORMAL_APPLY
`undef BW_FORMAL_DECIDE
