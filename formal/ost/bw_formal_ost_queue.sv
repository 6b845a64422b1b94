// Order store queue proof harness

`include "bw_defs.vh"

// Path of the handle free list inside the book engine
`define BW_FORMAL_FREE u_eng.u_ost.u_ctrl.u_apply.u_free

module bw_formal_ost_queue #(
    parameter integer NUM_ORDERS   = 4,
    parameter integer ORDER_W      = 2,
    parameter integer OID_BUCKETS  = 2,
    parameter integer OID_BUCKET_W = 1,
    parameter integer LVL_BUCKETS  = 2,
    parameter integer LVL_BUCKET_W = 1,
    parameter integer KEY_BITS     = 3,
    parameter integer SETTLE       = 4
) (
    input wire clk,
    input wire rst_n,

    // Free choices of the next record op
    input wire                rec_request,
    input wire [         1:0] rec_kind,
    input wire                rec_side,
    input wire                rec_market,
    input wire                rec_tick,
    input wire [KEY_BITS-1:0] rec_key,
    input wire [         1:0] rec_qty,
    input wire                rec_disp,

    // Free choices of the next run of fills
    input wire               fill_request,
    input wire [        4:0] fill_queue,
    input wire [ORDER_W-1:0] fill_length,
    input wire [        1:0] fill_last_qty,
    input wire               fill_purge,

    input wire msg_ready,

    output wire        init_done,
    output wire        quiet,
    output wire        fill_run,
    output wire [15:0] orders_live,
    output wire        links_ok,
    output wire        orders_ok,
    output wire        once_ok,
    output wire        levels_ok,
    output wire        hash_ok,
    output wire        count_ok,
    output wire        state_ok,
    output wire [ 5:0] events
);

  localparam integer OP_W = `BW_OP_W;
  localparam integer HW = `BW_HANDLE_W;
  localparam integer COUNT_W = ORDER_W + 1;
  localparam integer LVL_RAMS = 8;
  localparam integer LVL_SLOTS = LVL_RAMS * LVL_BUCKETS;
  localparam integer LVL_STASH = 8;
  localparam integer LEVELS = LVL_SLOTS;
  localparam integer SPECIALS = 6;
  localparam integer QUEUES = LEVELS + SPECIALS;
  localparam integer OID_RAMS = 8;
  localparam integer OID_SLOTS = OID_RAMS * OID_BUCKETS;
  localparam integer OID_STASH = 8;
  localparam integer KEYS = OID_SLOTS + OID_STASH;
  localparam integer Q_W = `BW_AGG_Q_W;
  localparam [`BW_TICK_W-1:0] TICK_LOW = 11'd1023;
  localparam [`BW_PRICE_W-1:0] PRICE_LOW = 64'd611500000;
  localparam [`BW_PRICE_W-1:0] PRICE_HIGH = 64'd612000000;
  localparam [`BW_PRICE_W-1:0] PRICE_FILL = 64'd100000000;

  // The proof starts from this value, and the testbench drives reset itself
  /* verilator lint_off PROCASSINIT */
  reg first_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Start the proof in reset
  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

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
      .NUM_LEVELS     (LEVELS),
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
      .lvl_scan_req_tick           ({`BW_TICK_W{1'b0}}),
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
      .lvl_walk_buy_req_tick       ({`BW_TICK_W{1'b0}}),
      .lvl_walk_buy_rsp_valid      (),
      .lvl_walk_buy_rsp_found      (),
      .lvl_walk_buy_rsp_location   (),
      .lvl_walk_buy_rsp_entry      (),
      .lvl_walk_sell_req_valid     (1'b0),
      .lvl_walk_sell_req_io        (1'b0),
      .lvl_walk_sell_req_ready     (),
      .lvl_walk_sell_req_instrument({`BW_INSTR_W{1'b0}}),
      .lvl_walk_sell_req_side      (1'b1),
      .lvl_walk_sell_req_tick      ({`BW_TICK_W{1'b0}}),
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
      .bmp_walk_buy_req_tick       ({`BW_TICK_W{1'b0}}),
      .bmp_walk_buy_req_down       (1'b0),
      .bmp_walk_buy_req_io         (1'b0),
      .bmp_walk_buy_rsp_valid      (),
      .bmp_walk_buy_rsp_found      (),
      .bmp_walk_buy_rsp_tick       (),
      .bmp_walk_sell_req_valid     (1'b0),
      .bmp_walk_sell_req_ready     (),
      .bmp_walk_sell_req_instrument({`BW_INSTR_W{1'b0}}),
      .bmp_walk_sell_req_side      (1'b1),
      .bmp_walk_sell_req_tick      ({`BW_TICK_W{1'b0}}),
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

  // Sequencer, commit and write queue state, read by path
  wire seq_idle = (u_eng.u_ost.u_ctrl.u_decide.u_seq.state_reg == 3'd0);
  wire link_pending = u_eng.u_ost.u_ctrl.u_apply.u_commit.link_pending_reg;
  wire level_writes_waiting = u_eng.u_ost.u_ctrl.u_apply.u_writes.level_valid;
  wire bitmap_writes_waiting = u_eng.u_ost.u_ctrl.u_apply.u_writes.bitmap_valid;
  wire commit_fire = u_eng.u_ost.u_ctrl.u_apply.commit_fire;
  wire unlink_fire = u_eng.u_ost.u_ctrl.u_apply.unlink_fire;
  wire move_same_level = u_eng.u_ost.u_ctrl.u_decide.u_modify.mod_same_level_reg;
  wire modify_keeps = u_eng.u_ost.u_ctrl.u_apply.mod_ok && u_eng.u_ost.u_ctrl.u_decide.mod_keeps;
  wire remove_ok = u_eng.u_ost.u_ctrl.u_apply.remove_ok;
  wire cancel_op = u_eng.u_ost.u_ctrl.u_apply.op_is_cancel;
  wire add_ok = u_eng.u_ost.u_ctrl.u_apply.add_ok;

  // Stored orders

  wire [HW-1:0] next_handle[0:NUM_ORDERS-1];
  wire [HW-1:0] prev_handle[0:NUM_ORDERS-1];
  wire [NUM_ORDERS-1:0] next_valid;
  wire [NUM_ORDERS-1:0] prev_valid;
  wire [`BW_QTY_W-1:0] remaining[0:NUM_ORDERS-1];
  wire [NUM_ORDERS-1:0] order_side;
  wire [`BW_PLACE_W-1:0] order_place[0:NUM_ORDERS-1];
  wire [`BW_TICK_W-1:0] order_tick[0:NUM_ORDERS-1];
  wire [`BW_INSTR_W-1:0] order_instr[0:NUM_ORDERS-1];
  wire [`BW_LVL_LOC_W-1:0] order_lloc[0:NUM_ORDERS-1];
  wire [`BW_OID_LOC_W-1:0] order_oloc[0:NUM_ORDERS-1];
  wire [NUM_ORDERS-1:0] live;

  // Freed handles sit in the top register and the stack; never-used ones lie past the fresh count
  wire [COUNT_W-1:0] fresh = `BW_FORMAL_FREE.fresh_reg;
  wire [COUNT_W-1:0] depth = `BW_FORMAL_FREE.depth_reg;
  wire top_valid = `BW_FORMAL_FREE.top_valid_reg;
  wire [ORDER_W-1:0] top = `BW_FORMAL_FREE.top_reg;

  genvar g;
  generate
    for (g = 0; g < NUM_ORDERS; g = g + 1) begin : g_order
      wire [`BW_ORD_STATIC_W-1:0] fields = u_eng.u_ost.u_store.u_static.g_flops.mem_reg[g];
      wire [`BW_ORD_QTY_W-1:0] qty = u_eng.u_ost.u_store.u_qty.g_flops.mem_reg[g];
      wire [`BW_ORD_LINK_W-1:0] next_link = u_eng.u_ost.u_store.u_next.g_flops.mem_reg[g];
      wire [`BW_ORD_LINK_W-1:0] prev_link = u_eng.u_ost.u_store.u_prev.g_flops.mem_reg[g];
      reg stacked;
      integer s;
      always @(*) begin
        stacked = 1'b0;
        for (s = 0; s < NUM_ORDERS; s = s + 1) begin
          if ((s < depth) && (`BW_FORMAL_FREE.u_stack.g_flops.mem_reg[s] == g[ORDER_W-1:0]))
            stacked = 1'b1;
        end
      end
      assign live[g] = (g < fresh) && !(top_valid && (top == g[ORDER_W-1:0])) && !stacked;
      assign next_handle[g] = next_link[`BW_ORD_LINK_HANDLE];
      assign next_valid[g] = next_link[`BW_ORD_LINK_VALID];
      assign prev_handle[g] = prev_link[`BW_ORD_LINK_HANDLE];
      assign prev_valid[g] = prev_link[`BW_ORD_LINK_VALID];
      assign remaining[g] = qty[`BW_ORD_REMAINING];
      assign order_side[g] = fields[`BW_ORD_SIDE];
      assign order_place[g] = fields[`BW_ORD_PLACE];
      assign order_tick[g] = fields[`BW_ORD_TICK];
      assign order_instr[g] = fields[`BW_ORD_INSTR];
      assign order_lloc[g] = u_eng.u_ost.u_store.u_lloc.g_flops.mem_reg[g];
      assign order_oloc[g] = u_eng.u_ost.u_store.u_oloc.g_flops.mem_reg[g];
    end
  endgenerate

  // Queues: level ways, level stash, then the market, through and outside queues of each side

  wire [QUEUES-1:0] queue_valid;
  wire [QUEUES-1:0] queue_level;
  wire [QUEUES-1:0] queue_side;
  wire [HW-1:0] queue_head[0:QUEUES-1];
  wire [HW-1:0] queue_tail[0:QUEUES-1];
  wire [15:0] queue_count[0:QUEUES-1];
  wire [`BW_SUM_W-1:0] queue_total[0:QUEUES-1];
  wire [`BW_PLACE_W-1:0] queue_place[0:QUEUES-1];
  wire [`BW_TICK_W-1:0] queue_tick[0:QUEUES-1];
  wire [`BW_INSTR_W-1:0] queue_instr[0:QUEUES-1];
  wire [`BW_LVL_LOC_W-1:0] queue_loc[0:QUEUES-1];
  wire [`BW_SUM_W-1:0] inband_total[0:1];

  generate
    for (g = 0; g < LEVELS; g = g + 1) begin : g_level
      localparam integer RAM = g / LVL_BUCKETS;
      localparam integer BUCKET = g % LVL_BUCKETS;
      wire [`BW_LVL_ENTRY_W-1:0] entry = u_eng.u_lvl.g_way[RAM].u_ram.g_flops.mem_reg[BUCKET];
      assign queue_loc[g]   = {1'b0, RAM[2], BUCKET[11:0], RAM[1:0]};
      assign queue_valid[g] = entry[`BW_LVL_VALID];
      assign queue_level[g] = 1'b1;
      assign queue_side[g]  = entry[`BW_LVL_SIDE];
      assign queue_head[g]  = entry[`BW_LVL_HEAD];
      assign queue_tail[g]  = entry[`BW_LVL_TAIL];
      assign queue_count[g] = entry[`BW_LVL_COUNT];
      assign queue_total[g] = entry[`BW_LVL_QTY];
      assign queue_place[g] = `BW_PLACE_IN_BAND;
      assign queue_tick[g]  = entry[`BW_LVL_TICK];
      assign queue_instr[g] = entry[`BW_LVL_INSTR];
    end
    for (g = 0; g < SPECIALS; g = g + 1) begin : g_special
      localparam integer SIDE = g / 3;
      localparam integer KIND = g % 3;
      wire [`BW_AGG_ENTRY_W-1:0] entry = u_eng.u_agg.g_side[SIDE].u_ram.g_flops.mem_reg[0];
      wire [Q_W-1:0] queue = entry[KIND*Q_W+:Q_W];
      assign queue_count[LEVELS+g] = queue[`BW_AGG_Q_COUNT];
      assign queue_valid[LEVELS+g] = (queue[`BW_AGG_Q_COUNT] != 16'd0);
      assign queue_level[LEVELS+g] = 1'b0;
      assign queue_side[LEVELS+g] = SIDE[0];
      assign queue_head[LEVELS+g] = queue[`BW_AGG_Q_HEAD];
      assign queue_tail[LEVELS+g] = queue[`BW_AGG_Q_TAIL];
      assign queue_total[LEVELS+g] = queue[`BW_AGG_Q_TOTAL];
      assign queue_place[LEVELS+g] = (KIND == 0) ? `BW_PLACE_MARKET :
          ((KIND == 1) ? `BW_PLACE_THROUGH : `BW_PLACE_OUTSIDE);
      assign queue_tick[LEVELS+g] = {`BW_TICK_W{1'b0}};
      assign queue_instr[LEVELS+g] = {`BW_INSTR_W{1'b0}};
      assign queue_loc[LEVELS+g] = {`BW_LVL_LOC_W{1'b0}};
      if (KIND == 0) begin : g_inband
        assign inband_total[SIDE] = entry[`BW_AGG_INBAND];
      end
    end
  endgenerate

  // Level stash entries, unused while the ways have room for every level of the book
  wire [LVL_STASH-1:0] level_stash_valid;

  generate
    for (g = 0; g < LVL_STASH; g = g + 1) begin : g_level_stash
      assign level_stash_valid[g] = u_eng.u_lvl.stash_reg[g][`BW_LVL_VALID];
    end
  endgenerate

  // Order-ID entries by handle

  wire [KEYS-1:0] key_valid;
  wire [HW-1:0] key_handle[0:KEYS-1];
  wire [`BW_OID_LOC_W-1:0] key_loc[0:KEYS-1];

  generate
    for (g = 0; g < OID_SLOTS; g = g + 1) begin : g_key
      localparam integer RAM = g / OID_BUCKETS;
      localparam integer BUCKET = g % OID_BUCKETS;
      wire [`BW_OID_ENTRY_W-1:0] entry = u_eng.u_oid.g_way[RAM].u_ram.g_flops.mem_reg[BUCKET];
      assign key_valid[g] = entry[`BW_OID_VALID];
      assign key_handle[g] = entry[`BW_OID_HANDLE];
      assign key_loc[g] = {1'b0, RAM[2], BUCKET[12:0], RAM[1:0]};
    end
    for (g = 0; g < OID_STASH; g = g + 1) begin : g_key_stash
      assign key_valid[OID_SLOTS+g] = u_eng.u_oid.u_stash.valid_reg[g];
      assign key_handle[OID_SLOTS+g] = u_eng.u_oid.u_stash.handle_reg[g];
      assign key_loc[OID_SLOTS+g] = {1'b1, 13'd0, g[2:0]};
    end
  endgenerate

  // Walk every queue from its head

  reg [HW-1:0] node[0:QUEUES-1][0:NUM_ORDERS-1];
  reg [NUM_ORDERS-1:0] in_range[0:QUEUES-1];
  reg links_good;
  reg orders_good;
  reg once_good;
  reg levels_good;
  reg hash_good;
  reg count_good;
  reg [`BW_SUM_W-1:0] sum;
  reg [`BW_SUM_W-1:0] inband_sum[0:1];
  reg [3:0] seen;
  reg [15:0] live_count;
  reg [ORDER_W-1:0] at;
  integer q;
  integer k;
  integer h;
  integer r;

  always @(*) begin
    links_good = 1'b1;
    orders_good = 1'b1;
    once_good = 1'b1;
    levels_good = 1'b1;
    hash_good = 1'b1;
    count_good = 1'b1;
    inband_sum[0] = {`BW_SUM_W{1'b0}};
    inband_sum[1] = {`BW_SUM_W{1'b0}};
    for (q = 0; q < QUEUES; q = q + 1) begin
      node[q][0] = queue_head[q];
      for (k = 1; k < NUM_ORDERS; k = k + 1) node[q][k] = next_handle[node[q][k-1][ORDER_W-1:0]];
      for (k = 0; k < NUM_ORDERS; k = k + 1)
      in_range[q][k] = queue_valid[q] && (k < queue_count[q]);
      sum = {`BW_SUM_W{1'b0}};
      if (queue_valid[q]) begin
        // Hold between one order and all of them, one instrument only
        if (queue_count[q] > NUM_ORDERS) links_good = 1'b0;
        if (queue_instr[q] != {`BW_INSTR_W{1'b0}}) levels_good = 1'b0;
        if (prev_valid[queue_head[q][ORDER_W-1:0]]) links_good = 1'b0;
        for (k = 0; k < NUM_ORDERS; k = k + 1) begin
          at = node[q][k][ORDER_W-1:0];
          if (in_range[q][k]) begin
            if ((node[q][k] >> ORDER_W) != 0) links_good = 1'b0;
            if (!live[at]) once_good = 1'b0;
            if (k + 1 < queue_count[q]) begin
              if (!next_valid[at] || !prev_valid[next_handle[at][ORDER_W-1:0]] ||
                  (prev_handle[next_handle[at][ORDER_W-1:0]] != node[q][k]))
                links_good = 1'b0;
            end else begin
              if (next_valid[at] || (node[q][k] != queue_tail[q])) links_good = 1'b0;
            end
            // Keep the order's own fields in line with its queue
            if ((order_side[at] != queue_side[q]) || (order_place[at] != queue_place[q]) ||
                (order_instr[at] != {`BW_INSTR_W{1'b0}}))
              orders_good = 1'b0;
            if (queue_level[q] && ((order_tick[at] != queue_tick[q]) ||
                                   (order_lloc[at] != queue_loc[q])))
              orders_good = 1'b0;
            if (remaining[at] == {`BW_QTY_W{1'b0}}) orders_good = 1'b0;
            sum = sum + {{(`BW_SUM_W - `BW_QTY_W) {1'b0}}, remaining[at]};
          end
        end
        if (sum != queue_total[q]) count_good = 1'b0;
        if (queue_level[q]) inband_sum[queue_side[q]] = inband_sum[queue_side[q]] + sum;
      end
    end
    if ((inband_sum[0] != inband_total[0]) || (inband_sum[1] != inband_total[1])) count_good = 1'b0;

    // Find each live handle in exactly one queue and no free one in any
    live_count = 16'd0;
    for (h = 0; h < NUM_ORDERS; h = h + 1) begin
      seen = 4'd0;
      for (q = 0; q < QUEUES; q = q + 1) begin
        for (k = 0; k < NUM_ORDERS; k = k + 1) begin
          if (in_range[q][k] && (node[q][k] == h[HW-1:0])) seen = seen + 4'd1;
        end
      end
      if (seen != (live[h] ? 4'd1 : 4'd0)) once_good = 1'b0;
      live_count = live_count + {15'd0, live[h]};

      // Hold one order-ID entry for each live handle, at the location the order keeps
      seen = 4'd0;
      for (r = 0; r < KEYS; r = r + 1) begin
        if (key_valid[r] && (key_handle[r] == h[HW-1:0])) begin
          seen = seen + 4'd1;
          if (live[h] && (key_loc[r] != order_oloc[h])) hash_good = 1'b0;
        end
      end
      if (seen != (live[h] ? 4'd1 : 4'd0)) hash_good = 1'b0;
    end
    if (live_count != orders_live) count_good = 1'b0;

    // Keep one level per side and price, every level non-empty, and the level stash empty
    if (level_stash_valid != {LVL_STASH{1'b0}}) levels_good = 1'b0;
    for (q = 0; q < LEVELS; q = q + 1) begin
      if (queue_valid[q] && (queue_count[q] == 16'd0)) levels_good = 1'b0;
      for (r = 0; r < q; r = r + 1) begin
        if (queue_valid[q] && queue_valid[r] && (queue_side[q] == queue_side[r]) &&
            (queue_tick[q] == queue_tick[r]))
          levels_good = 1'b0;
      end
    end
  end

  // Engine state beside the book

  localparam [`BW_TICK_W-1:0] TICK_HIGH = TICK_LOW + 1'b1;

  wire [`BW_LVL_ENTRY_W-1:0] level_entry[0:LEVELS-1];
  wire [LEVELS-1:0] level_placed;
  wire [`BW_AGG_ENTRY_W-1:0] totals_entry[0:1];

  generate
    for (g = 0; g < LEVELS; g = g + 1) begin : g_place
      localparam integer RAM = g / LVL_BUCKETS;
      localparam integer BUCKET = g % LVL_BUCKETS;
      wire [LVL_BUCKET_W-1:0] bucket0;
      wire [LVL_BUCKET_W-1:0] bucket1;
      bw_lvl_hash #(
          .BUCKET_W(LVL_BUCKET_W)
      ) u_hash (
          .instrument(queue_instr[g]),
          .tick      (queue_tick[g]),
          .bucket0   (bucket0),
          .bucket1   (bucket1)
      );
      assign level_entry[g] = u_eng.u_lvl.g_way[RAM].u_ram.g_flops.mem_reg[BUCKET];
      assign level_placed[g] = !queue_valid[g] ||
          (((RAM < 4) ? bucket0 : bucket1) == BUCKET[LVL_BUCKET_W-1:0]);
    end
    for (g = 0; g < 2; g = g + 1) begin : g_totals
      assign totals_entry[g] = u_eng.u_agg.g_side[g].u_ram.g_flops.mem_reg[0];
    end
  endgenerate

  wire [1:0] cache_level_valid = u_eng.u_ost.u_cache.level_valid_reg;
  wire [1:0] cache_totals_valid = u_eng.u_ost.u_cache.totals_valid_reg;

  // Pipelines and request queues of the engine and its tables, all empty
  wire pipes_idle = !u_eng.u_arb.op_valid_reg &&
      !u_eng.u_ost.u_ctrl.u_decide.u_front.next_valid &&
      !u_eng.u_ost.u_ctrl.u_decide.u_front.first_valid_reg &&
      !u_eng.u_ost.u_ctrl.u_decide.u_front.park_valid_reg &&
      (u_eng.u_ost.u_ctrl.u_decide.u_front.u_op_queue.count_reg == 2'd0) &&
      (u_eng.u_ost.u_ctrl.u_decide.u_front.u_lookups.count_reg == 2'd0) &&
      (u_eng.u_ost.u_ctrl.u_apply.u_out.u_msg_queue.count_reg == 3'd0) &&
      !u_eng.u_ost.u_ctrl.u_decide.u_seq.oid_pending_reg &&
      !u_eng.u_ost.u_ctrl.u_decide.u_seq.delete_todo_reg &&
      !u_eng.u_ost.u_store.fresh_reg && !u_eng.u_ost.u_store.prev_fresh_reg && !u_eng.u_ost.u_store.prev_hold_reg &&
      (u_eng.u_ost.u_cache.level_count_reg == 2'd0) &&
      !u_eng.u_ost.u_cache.level_read_todo_reg && !u_eng.u_ost.u_cache.level_probe_todo_reg &&
      !u_eng.u_ost.u_cache.totals_read_todo_reg && !u_eng.u_ost.u_cache.totals_wait_reg &&
      !`BW_FORMAL_FREE.refill_reg &&
      u_eng.u_lvl.init_done_reg && !u_eng.u_lvl.s0_valid_reg && !u_eng.u_lvl.s1_valid_reg &&
      !u_eng.u_lvl.eng_rsp_valid_reg &&
      u_eng.u_oid.init_done_reg && !u_eng.u_oid.s1_valid_reg && !u_eng.u_oid.s2_valid_reg &&
      !u_eng.u_oid.s3_lookup_reg && !u_eng.u_oid.rsp_valid_reg && !u_eng.u_oid.loc_valid_reg &&
      (u_eng.u_oid.u_chain.state_reg == 3'd0) &&
      u_eng.u_agg.init_done_reg && !u_eng.u_agg.eng_data_reg && !u_eng.u_agg.eng_rsp_valid_reg &&
      u_eng.u_bmp.init_done_reg && !u_eng.u_bmp.fill_pending_reg;

  reg state_good;
  reg cache_match;
  integer f;

  always @(*) begin
    state_good = 1'b1;

    // Keep the free list to distinct handles that were handed out before
    if ((fresh > NUM_ORDERS) || (depth > fresh)) state_good = 1'b0;
    if (top_valid && ({1'b0, top} >= fresh)) state_good = 1'b0;
    for (f = 0; f < NUM_ORDERS; f = f + 1) begin
      if (f < depth) begin
        if ({1'b0, `BW_FORMAL_FREE.u_stack.g_flops.mem_reg[f]} >= fresh) state_good = 1'b0;
        if (top_valid && (`BW_FORMAL_FREE.u_stack.g_flops.mem_reg[f] == top)) state_good = 1'b0;
        for (r = 0; r < f; r = r + 1) begin
          if (`BW_FORMAL_FREE.u_stack.g_flops.mem_reg[f] == `BW_FORMAL_FREE.u_stack.g_flops.mem_reg[r])
            state_good = 1'b0;
        end
      end
    end

    // Keep every level in a bucket of its own hash, on one of the two prices
    if (level_placed != {LEVELS{1'b1}}) state_good = 1'b0;
    for (q = 0; q < LEVELS; q = q + 1) begin
      if (queue_valid[q] && (queue_tick[q] != TICK_LOW) && (queue_tick[q] != TICK_HIGH))
        state_good = 1'b0;
    end

    // Hold in each clean cache entry what the table holds
    for (f = 0; f < 2; f = f + 1) begin
      if (cache_level_valid[f]) begin
        cache_match = 1'b0;
        for (q = 0; q < LEVELS; q = q + 1) begin
          if ((queue_loc[q] == u_eng.u_ost.u_cache.level_location_reg[f]) &&
              (level_entry[q] == u_eng.u_ost.u_cache.level_entry_reg[f]))
            cache_match = 1'b1;
        end
        if (!cache_match) state_good = 1'b0;
      end
      if (cache_totals_valid[f] && (u_eng.u_ost.u_cache.totals_instr_reg[f] == {`BW_INSTR_W{1'b0}}) &&
          (u_eng.u_ost.u_cache.totals_entry_reg[f] != totals_entry[f]))
        state_good = 1'b0;
    end
  end

  // Commits by kind, for the testbench's tally: add, cancel, fill or purge, modify
  // that keeps, modify that moves, move back to its own level
  assign events = {
    unlink_fire && move_same_level,
    unlink_fire,
    commit_fire && modify_keeps,
    commit_fire && remove_ok && !cancel_op,
    commit_fire && remove_ok && cancel_op,
    commit_fire && add_ok
  };

  assign links_ok = links_good;
  assign orders_ok = orders_good;
  assign once_ok = once_good;
  assign levels_ok = levels_good;
  assign hash_ok = hash_good;
  assign count_ok = count_good;
  assign state_ok = state_good;

  // Ops owed a message, and the quiet points at which the tables hold the whole book

  reg [3:0] owed_reg;
  reg [3:0] settle_reg;
  wire rec_fire = rec_valid_reg && s_rec_ready;
  wire unx_fire = unx_valid && s_unx_ready;
  wire msg_fire = m_msg_valid && msg_ready;

  wire engine_calm = (owed_reg == 4'd0) && !rec_valid_reg && !unx_valid &&
      seq_idle && !link_pending &&
      (u_eng.u_ost.u_cache.level_dirty_reg == 2'b00) && (u_eng.u_ost.u_cache.totals_dirty_reg == 2'b00) &&
      (u_eng.u_ost.u_cache.level_wb_todo_reg == 2'b00) && !u_eng.u_ost.u_cache.totals_wb_todo_reg &&
      !level_writes_waiting && !bitmap_writes_waiting;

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

  // Calm for SETTLE cycles, by which time the pipelines must be empty
  wire settled = rst_n && init_done && engine_calm && (settle_reg == SETTLE[3:0]);
  assign quiet = rst_n && init_done && engine_calm && pipes_idle;

  // Record ops: adds, cancels and modifies of one instrument on two prices and the market queue

  reg [1:0] kind_reg;
  reg side_reg;
  reg market_reg;
  reg tick_reg;
  reg [KEY_BITS-1:0] key_reg;
  reg [1:0] qty_reg;
  reg disp_reg;
  reg [7:0] seq_reg;
  reg run_reg;

  wire [`BW_TICK_W-1:0] op_tick = TICK_LOW + {10'd0, tick_reg};
  wire [`BW_PRICE_W-1:0] op_price = tick_reg ? PRICE_HIGH : PRICE_LOW;
  wire [3:0] op_code = (kind_reg == 2'd1) ? `BW_OP_CANCEL : ((kind_reg == 2'd2) ? `BW_OP_MODIFY : `BW_OP_ADD);
  wire [`BW_QTY_W-1:0] op_qty = {{(`BW_QTY_W - 2) {1'b0}}, qty_reg} + 1'b1;

  always @(*) begin
    rec_data = {OP_W{1'b0}};
    rec_data[`BW_OP_CODE] = op_code;
    rec_data[`BW_OP_SIDE] = side_reg;
    rec_data[`BW_OP_OTYPE] = market_reg;
    rec_data[`BW_OP_PLACE] = market_reg ? `BW_PLACE_MARKET : `BW_PLACE_IN_BAND;
    rec_data[`BW_OP_TICK] = market_reg ? {`BW_TICK_W{1'b0}} : op_tick;
    rec_data[`BW_OP_SEQ] = {24'd0, seq_reg};
    rec_data[`BW_OP_COID] = {{(`BW_COID_W - KEY_BITS) {1'b0}}, key_reg};
    rec_data[`BW_OP_PRICE]    = market_reg ? {`BW_PRICE_W{1'b0}} : op_price;
    rec_data[`BW_OP_QTY] = op_qty;
    rec_data[`BW_OP_DISP] = disp_reg ? {{(`BW_QTY_W - 1) {1'b0}}, 1'b1} : {`BW_QTY_W{1'b0}};
    rec_data[`BW_OP_KIND] = (kind_reg == 2'd1) ? 3'd2 : ((kind_reg == 2'd2) ? 3'd3 : 3'd1);
    if (kind_reg == 2'd1) begin
      rec_data[`BW_OP_SIDE]  = 1'b0;
      rec_data[`BW_OP_OTYPE] = 1'b0;
      rec_data[`BW_OP_PLACE] = `BW_PLACE_IN_BAND;
      rec_data[`BW_OP_TICK]  = {`BW_TICK_W{1'b0}};
      rec_data[`BW_OP_PRICE] = {`BW_PRICE_W{1'b0}};
      rec_data[`BW_OP_QTY]   = {`BW_QTY_W{1'b0}};
      rec_data[`BW_OP_DISP]  = {`BW_QTY_W{1'b0}};
    end
  end

  // Send a record op only while no run of fills is on its way, as the phase unit holds
  // records of an uncrossing instrument
  wire rec_load = init_done && rec_request && !run_reg && (!rec_valid_reg || rec_fire);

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
      kind_reg   <= rec_kind;
      side_reg   <= rec_side;
      market_reg <= rec_market;
      tick_reg   <= rec_tick;
      key_reg    <= rec_key;
      qty_reg    <= rec_qty;
      disp_reg   <= rec_disp;
    end
  end

  // Fills: at a quiet point, walk one queue from its head as allocation does, filling
  // whole orders and then part or all of the last one, or purging them

  reg [HW-1:0] run_handle_reg[0:NUM_ORDERS-1];
  reg [`BW_QTY_W-1:0] run_qty_reg[0:NUM_ORDERS-1];
  reg [ORDER_W-1:0] run_index_reg;
  reg [ORDER_W-1:0] run_last_reg;
  reg run_side_reg;
  reg run_purge_reg;
  reg [`BW_TICK_W-1:0] run_tick_reg[0:NUM_ORDERS-1];

  wire [4:0] pick = (fill_queue < QUEUES) ? fill_queue : 5'd0;
  wire [15:0] pick_count = queue_count[pick];
  wire [ORDER_W-1:0] pick_last = ({{(16 - ORDER_W) {1'b0}}, fill_length} < pick_count) ? fill_length :
      pick_count[ORDER_W-1:0] - 1'b1;
  wire run_start = quiet && fill_request && queue_valid[pick] && (pick_count != 16'd0) &&
      (pick_count <= NUM_ORDERS);
  wire [`BW_QTY_W-1:0] last_remaining = remaining[node[pick][pick_last][ORDER_W-1:0]];
  wire [`BW_QTY_W-1:0] last_part = {{(`BW_QTY_W - 2) {1'b0}}, fill_last_qty} + 1'b1;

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

  integer n;
  always @(posedge clk) begin
    if (run_start) begin
      run_index_reg <= {ORDER_W{1'b0}};
      run_last_reg  <= pick_last;
      run_side_reg  <= queue_side[pick];
      run_purge_reg <= fill_purge;
      for (n = 0; n < NUM_ORDERS; n = n + 1) begin
        run_handle_reg[n] <= node[pick][n];
        run_qty_reg[n]    <= remaining[node[pick][n][ORDER_W-1:0]];
        run_tick_reg[n]   <= order_tick[node[pick][n][ORDER_W-1:0]];
      end
      if (last_part < last_remaining) run_qty_reg[pick_last] <= last_part;
    end else if (unx_fire) begin
      run_index_reg <= run_index_reg + 1'b1;
    end
  end

  always @(*) begin
    unx_data                  = {OP_W{1'b0}};
    unx_data[`BW_OP_CODE]     = run_purge_reg ? `BW_OP_PURGE : `BW_OP_FILL;
    unx_data[`BW_OP_SIDE]     = run_side_reg;
    unx_data[`BW_OP_HANDLE]   = run_handle_reg[run_index_reg];
    unx_data[`BW_OP_TICK]     = run_tick_reg[run_index_reg];
    unx_data[`BW_OP_PRICE]    = run_purge_reg ? {`BW_PRICE_W{1'b0}} : PRICE_FILL;
    unx_data[`BW_OP_FILL_QTY] = run_purge_reg ? {`BW_QTY_W{1'b0}} : run_qty_reg[run_index_reg];
  end

  // Properties, checked where the engine is quiet and the tables hold the whole book
  always @(*) begin
    if (quiet) begin
      assert (links_good);
      assert (orders_good);
      assert (once_good);
      assert (levels_good);
      assert (hash_good);
      assert (count_good);
      assert (state_good);
    end
    if (settled) assert (pipes_idle);
  end


  // Reach a quiet book with orders on both prices and in the market queue, and a run of fills
  always @(*) begin
    if (rst_n) begin
      cover (quiet && (live_count == NUM_ORDERS));
      cover (quiet && run_start && (pick_last != {ORDER_W{1'b0}}));
    end
  end

`ifndef BW_PROOF
  // Concurrent twins of the properties above, run by the simulator
  a_links :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> links_good);
  a_orders :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> orders_good);
  a_once :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> once_good);
  a_levels :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> levels_good);
  a_hash :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> hash_good);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> count_good);
  a_settled :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> pipes_idle);
  a_state :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> state_good);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) quiet && (live_count == NUM_ORDERS));
`endif

endmodule
`undef BW_FORMAL_FREE
