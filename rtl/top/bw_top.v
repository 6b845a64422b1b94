// Bellwort-AUE top level

`include "bw_defs.vh"

module bw_top #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer NUM_ORDERS      = 32768,
    parameter integer NUM_LEVELS      = 8192,
    parameter integer OID_BUCKETS     = 8192,
    parameter integer LVL_BUCKETS     = 4096,
    parameter integer HOLD_DEPTH      = 256
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 63:0] time_of_day,
    input  wire [ 63:0] s_axis_tdata,
    input  wire [  7:0] s_axis_tkeep,
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire         s_axis_tlast,
    input  wire         s_axis_tuser,
    output wire [127:0] m_axis_tdata,
    output wire [ 15:0] m_axis_tkeep,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire         m_axis_tlast,
    input  wire         s_apb_psel,
    input  wire         s_apb_penable,
    input  wire         s_apb_pwrite,
    input  wire [ 11:0] s_apb_paddr,
    input  wire [ 31:0] s_apb_pwdata,
    input  wire [  3:0] s_apb_pstrb,
    input  wire [  2:0] s_apb_pprot,
    output wire         s_apb_pready,
    output wire [ 31:0] s_apb_prdata,
    output wire         s_apb_pslverr,
    output wire         irq
);

  localparam integer ORDER_W = $clog2(NUM_ORDERS);
  localparam integer LEVEL_W = $clog2(NUM_LEVELS);
  localparam integer OID_BUCKET_W = $clog2(OID_BUCKETS);
  localparam integer LVL_BUCKET_W = $clog2(LVL_BUCKETS);
  localparam integer TIERS = `BW_TIERS;
  localparam integer KIND_W = `BW_AUCTION_KIND_W;

  // Initialization
  wire                       init_done;

  // Ingress to pricing
  wire                       ing_tok_valid;
  wire                       ing_tok_ready;
  wire [      `BW_TOK_W-1:0] ing_tok_data;
  wire                       stamp_front_valid;
  wire [     `BW_TIME_W-1:0] stamp_front;
  wire                       stamp_pop;
  wire [               15:0] quarantine;
  wire                       quarantine_set;

  // Pricing to phase control
  wire                       prc_tok_valid;
  wire                       prc_tok_ready;
  wire [      `BW_TOK_W-1:0] prc_tok_data;
  wire [NUM_INSTRUMENTS-1:0] instr_closed;

  // Commands
  wire                       cmd_valid;
  wire                       cmd_ready;
  wire [    `BW_INSTR_W-1:0] cmd_instrument;
  wire [      `BW_CMD_W-1:0] cmd_code;
  wire [               15:0] cmd_frames;
  wire [               15:0] frame_count;
  wire                       cmd_done_valid;
  wire [    `BW_INSTR_W-1:0] cmd_done_instrument;
  wire [                1:0] cmd_done_result;
  wire [    `BW_INSTR_W-1:0] phase_select;
  wire [    `BW_PHASE_W-1:0] phase_value;
  wire [                7:0] phase_ext_count;
  wire [         KIND_W-1:0] phase_kind;

  // Staged configuration
  wire [                2:0] cfg_tier_count;
  wire [       TIERS*64-1:0] cfg_tier_lower;
  wire [       TIERS*32-1:0] cfg_tier_size;
  wire [       TIERS*41-1:0] cfg_tier_recip;
  wire [       TIERS*42-1:0] cfg_tier_base;
  wire [               31:0] cfg_lot_size;
  wire [               32:0] cfg_lot_recip;
  wire [               63:0] cfg_ref_price;
  wire [               63:0] cfg_max_price;
  wire [     `BW_TICK_W-1:0] cfg_collar_lo;
  wire [     `BW_TICK_W-1:0] cfg_collar_hi;
  wire [     `BW_TICK_W-1:0] cfg_ext_step;
  wire [                7:0] cfg_ext_max;
  wire [               63:0] cfg_ext_duration;
  wire [               63:0] cfg_end;
  wire [               31:0] cfg_max_quantity;
  wire [   `BW_WINDOW_W-1:0] cfg_random_window;
  wire [     `BW_LFSR_W-1:0] cfg_random_seed;
  wire [ `BW_INTERVAL_W-1:0] cfg_ind_interval;
  wire [         KIND_W-1:0] cfg_auction_kind;

  // Phase control towards indicative publication, and its counts towards the registers
  wire [NUM_INSTRUMENTS-1:0] instr_open;
  wire                       ind_cfg_valid;
  wire [    `BW_INSTR_W-1:0] ind_cfg_instrument;
  wire [ `BW_INTERVAL_W-1:0] ind_cfg_interval;
  wire                       ind_ref_valid;
  wire [    `BW_INSTR_W-1:0] ind_ref_instrument;
  wire [    `BW_PRICE_W-1:0] ind_ref_price;
  wire                       ind_published_pulse;
  wire                       ind_abandoned_pulse;

  // Indicative jobs, results, ops and price reads
  wire                       ind_op_valid;
  wire                       ind_op_ready;
  wire [       `BW_OP_W-1:0] ind_op_data;
  wire                       ind_job_valid;
  wire                       ind_job_ready;
  wire [    `BW_INSTR_W-1:0] ind_job_instrument;
  wire                       ind_res_valid;
  wire                       ind_res_abandoned;
  wire [    `BW_INSTR_W-1:0] ind_res_instrument;
  wire [`BW_IND_FLAGS_W-1:0] ind_res_flags;
  wire [    `BW_PRICE_W-1:0] ind_res_price;
  wire [      `BW_SUM_W-1:0] ind_res_volume;
  wire [      `BW_SUM_W-1:0] ind_res_imbalance;
  wire                       price_req_valid;
  wire                       price_req_ready;
  wire [   `BW_HANDLE_W-1:0] price_req_handle;
  wire                       price_rsp_valid;
  wire                       alc_ost_sell_req_valid;
  wire                       alc_ost_sell_req_ready;
  wire [   `BW_HANDLE_W-1:0] alc_ost_sell_req_handle;
  wire                       alc_ost_sell_rsp_valid;
  wire [    `BW_INSTR_W-1:0] ver_instrument;
  wire                       bmp_change_valid;
  wire [    `BW_INSTR_W-1:0] bmp_change_instrument;
  wire                       bmp_change_side;
  wire [     `BW_TICK_W-1:0] bmp_change_tick;
  wire                       bmp_change_set;
  wire                       lvl_scan_req_low;
  wire                       lvl_scan_req_ready;
  wire                       bmp_scan_req_low;
  wire                       bmp_scan_req_ready;

  // Engine ops, messages and commit notices
  wire                       rec_op_valid;
  wire                       rec_op_ready;
  wire [       `BW_OP_W-1:0] rec_op_data;
  wire                       end_op_valid;
  wire                       end_op_ready;
  wire [       `BW_OP_W-1:0] end_op_data;
  wire                       unx_op_valid;
  wire                       unx_op_ready;
  wire [       `BW_OP_W-1:0] unx_op_data;
  wire                       uncross_due;
  wire                       ahead_hint_valid;
  wire                       ahead_hint_side;
  wire [    `BW_INSTR_W-1:0] ahead_hint_instrument;
  wire [     `BW_TICK_W-1:0] ahead_hint_tick;
  wire                       ahead_hint_io;
  wire [  `BW_LVL_LOC_W-1:0] ahead_hint_location;
  wire                       end_waiting;
  wire                       record_next;
  wire                       msg_valid;
  wire                       msg_ready;
  wire [      `BW_MSG_W-1:0] msg_data;
  wire                       commit_valid;
  wire [   `BW_COMMIT_W-1:0] commit_data;

  // Status towards the registers
  wire [               15:0] orders_live;
  wire [               15:0] levels_live;
  wire [                3:0] oid_stash_used;
  wire [                3:0] lvl_stash_used;
  wire [                8:0] hold_used;
  wire [                8:0] hold_high;
  wire                       hold_overflow;
  wire                       reject_valid;
  wire [   `BW_REASON_W-1:0] reject_reason;

  // Scan ports
  wire                       lvl_scan_req_valid;
  wire [    `BW_INSTR_W-1:0] lvl_scan_req_instrument;
  wire [     `BW_TICK_W-1:0] lvl_scan_req_tick;
  wire                       lvl_scan_rsp_valid;
  wire                       lvl_scan_rsp_buy_found;
  wire [      `BW_SUM_W-1:0] lvl_scan_rsp_buy_qty;
  wire [   `BW_HANDLE_W-1:0] lvl_scan_rsp_buy_head;
  wire                       lvl_scan_rsp_sell_found;
  wire [      `BW_SUM_W-1:0] lvl_scan_rsp_sell_qty;
  wire [   `BW_HANDLE_W-1:0] lvl_scan_rsp_sell_head;
  wire [    `BW_INSTR_W-1:0] bmp_scan_sum_instrument;
  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_buy;
  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_sell;
  wire                       bmp_scan_req_valid;
  wire [    `BW_INSTR_W-1:0] bmp_scan_req_instrument;
  wire [      `BW_ROW_W-1:0] bmp_scan_req_row;
  wire                       bmp_scan_rsp_valid;
  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_buy_word;
  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_sell_word;
  wire                       agg_scan_req_valid;
  wire [    `BW_INSTR_W-1:0] agg_scan_req_instrument;
  wire                       agg_scan_rsp_valid;
  wire [`BW_AGG_ENTRY_W-1:0] agg_scan_rsp_buy_entry;
  wire [`BW_AGG_ENTRY_W-1:0] agg_scan_rsp_sell_entry;

  // Decision
  wire                       dec_valid;
  wire                       dec_ready;
  wire [    `BW_INSTR_W-1:0] dec_instrument;
  wire [                1:0] dec_outcome;
  wire [     `BW_TICK_W-1:0] dec_tick;
  wire [      `BW_SUM_W-1:0] dec_volume;
  wire [      `BW_SUM_W-1:0] dec_extra;
  wire                       dec_io_side;
  wire                       dec_use_ref;
  wire [    `BW_PRICE_W-1:0] dec_ref_price;
  wire [   `BW_HANDLE_W-1:0] dec_head;
  wire [               63:0] dec_aux;
  wire                       dec_beyond;

  // Walker ports, buy side
  wire                       lvl_walk_buy_req_valid;
  wire                       lvl_walk_buy_req_low;
  wire                       lvl_walk_buy_req_ready;
  wire [    `BW_INSTR_W-1:0] lvl_walk_buy_req_instrument;
  wire                       lvl_walk_buy_req_side;
  wire [     `BW_TICK_W-1:0] lvl_walk_buy_req_tick;
  wire                       lvl_walk_buy_rsp_valid;
  wire                       lvl_walk_buy_rsp_found;
  wire [  `BW_LVL_LOC_W-1:0] lvl_walk_buy_rsp_location;
  wire [`BW_LVL_ENTRY_W-1:0] lvl_walk_buy_rsp_entry;
  wire                       bmp_walk_buy_req_valid;
  wire                       bmp_walk_buy_req_ready;
  wire [    `BW_INSTR_W-1:0] bmp_walk_buy_req_instrument;
  wire                       bmp_walk_buy_req_side;
  wire [     `BW_TICK_W-1:0] bmp_walk_buy_req_tick;
  wire                       bmp_walk_buy_req_down;
  wire                       bmp_walk_buy_rsp_valid;
  wire                       bmp_walk_buy_rsp_found;
  wire [     `BW_TICK_W-1:0] bmp_walk_buy_rsp_tick;
  wire                       agg_walk_buy_req_valid;
  wire                       agg_walk_buy_req_ready;
  wire [    `BW_INSTR_W-1:0] agg_walk_buy_req_instrument;
  wire                       agg_walk_buy_req_side;
  wire                       agg_walk_buy_rsp_valid;
  wire [`BW_AGG_ENTRY_W-1:0] agg_walk_buy_rsp_entry;
  wire                       ost_walk_buy_req_valid;
  wire                       ost_walk_buy_req_ready;
  wire [   `BW_HANDLE_W-1:0] ost_walk_buy_req_handle;
  wire                       ost_walk_buy_rsp_valid;
  wire                       ost_walk_buy_rsp_next_valid;
  wire [   `BW_HANDLE_W-1:0] ost_walk_buy_rsp_next;
  wire [      `BW_QTY_W-1:0] ost_walk_buy_rsp_qty;
  wire [      `BW_QTY_W-1:0] ost_walk_buy_rsp_disp;
  wire [    `BW_PRICE_W-1:0] ost_walk_buy_rsp_price;

  // Walker ports, sell side
  wire                       lvl_walk_sell_req_valid;
  wire                       lvl_walk_sell_req_low;
  wire                       lvl_walk_sell_req_ready;
  wire [    `BW_INSTR_W-1:0] lvl_walk_sell_req_instrument;
  wire                       lvl_walk_sell_req_side;
  wire [     `BW_TICK_W-1:0] lvl_walk_sell_req_tick;
  wire                       lvl_walk_sell_rsp_valid;
  wire                       lvl_walk_sell_rsp_found;
  wire [  `BW_LVL_LOC_W-1:0] lvl_walk_sell_rsp_location;
  wire [`BW_LVL_ENTRY_W-1:0] lvl_walk_sell_rsp_entry;
  wire                       bmp_walk_sell_req_valid;
  wire                       bmp_walk_sell_req_ready;
  wire [    `BW_INSTR_W-1:0] bmp_walk_sell_req_instrument;
  wire                       bmp_walk_sell_req_side;
  wire [     `BW_TICK_W-1:0] bmp_walk_sell_req_tick;
  wire                       bmp_walk_sell_req_down;
  wire                       bmp_walk_sell_rsp_valid;
  wire                       bmp_walk_sell_rsp_found;
  wire [     `BW_TICK_W-1:0] bmp_walk_sell_rsp_tick;
  wire                       agg_walk_sell_req_valid;
  wire                       agg_walk_sell_req_ready;
  wire [    `BW_INSTR_W-1:0] agg_walk_sell_req_instrument;
  wire                       agg_walk_sell_req_side;
  wire                       agg_walk_sell_rsp_valid;
  wire [`BW_AGG_ENTRY_W-1:0] agg_walk_sell_rsp_entry;
  wire                       ost_walk_sell_req_valid;
  wire                       ost_walk_sell_req_ready;
  wire [   `BW_HANDLE_W-1:0] ost_walk_sell_req_handle;
  wire                       ost_walk_sell_rsp_valid;
  wire                       ost_walk_sell_rsp_next_valid;
  wire [   `BW_HANDLE_W-1:0] ost_walk_sell_rsp_next;
  wire [      `BW_QTY_W-1:0] ost_walk_sell_rsp_qty;
  wire [      `BW_QTY_W-1:0] ost_walk_sell_rsp_disp;
  wire [    `BW_PRICE_W-1:0] ost_walk_sell_rsp_price;

  // IO planes of the bitmap
  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_buy_io;
  wire [  `BW_BAND_ROWS-1:0] bmp_scan_sum_sell_io;
  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_buy_io_word;
  wire [  `BW_WORD_BITS-1:0] bmp_scan_rsp_sell_io_word;
  wire                       bmp_walk_buy_req_io;
  wire                       bmp_walk_sell_req_io;

  // Book version, indicative outcomes and level changes towards the indicative units
  wire [ `BW_BOOK_VER_W-1:0] ver_version;
  wire [    `BW_EPOCH_W-1:0] ver_epoch;
  wire                       ind_sync;
  // The indicative unit still waits on a settled level; the engine now reports a sync op's commit instead
  wire                       ind_sync_req;
  wire                       ind_ver_keep;
  wire                       ind_published;
  wire [    `BW_INSTR_W-1:0] ind_published_instrument;
  wire                       ind_dropped;
  wire [    `BW_INSTR_W-1:0] ind_dropped_instrument;
  wire                       lvl_change_valid;
  wire [    `BW_INSTR_W-1:0] lvl_change_instrument;
  wire                       lvl_change_side;
  wire [     `BW_TICK_W-1:0] lvl_change_tick;
  wire                       lvl_change_found;
  wire [      `BW_SUM_W-1:0] lvl_change_qty;

  // IO fields of the book's scan and change ports
  wire                       lvl_scan_rsp_buy_io_found;
  wire [      `BW_SUM_W-1:0] lvl_scan_rsp_buy_io_qty;
  wire                       lvl_scan_rsp_sell_io_found;
  wire [      `BW_SUM_W-1:0] lvl_scan_rsp_sell_io_qty;
  wire                       lvl_change_io;
  wire                       bmp_change_io;

  // Class fields of the walker ports
  wire                       lvl_walk_buy_req_io;
  wire                       lvl_walk_sell_req_io;
  wire                       lvl_walk_buy_rsp_sibling;
  wire                       lvl_walk_sell_rsp_sibling;
  wire [    `BW_CLASS_W-1:0] ost_walk_buy_rsp_class;
  wire [    `BW_CLASS_W-1:0] ost_walk_sell_rsp_class;

  // Busy flags are read by the units' bound checkers, not at this level
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       unx_busy;
  wire                       alc_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sample time of day for the end compares
  // The end compares fan every bit out to each instrument, so they start from this
  // register rather than the port. Ends therefore see the time one cycle late.
  reg  [     `BW_TIME_W-1:0] time_of_day_reg;

  always @(posedge clk) begin
    if (!rst_n) time_of_day_reg <= {`BW_TIME_W{1'b0}};
    else time_of_day_reg <= time_of_day;
  end

  // Framing and validation
  bw_ing #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_ing (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (init_done),
      .time_of_day      (time_of_day),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tuser     (s_axis_tuser),
      .m_tok_valid      (ing_tok_valid),
      .m_tok_ready      (ing_tok_ready),
      .m_tok_data       (ing_tok_data),
      .stamp_front_valid(stamp_front_valid),
      .stamp_front      (stamp_front),
      .stamp_pop        (stamp_pop),
      .cfg_max_quantity (cfg_max_quantity),
      .quarantine       (quarantine),
      .quarantine_set   (quarantine_set),
      .frame_count      (frame_count)
  );

  // Price normalization and command merge
  bw_prc #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_prc (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tok_valid     (ing_tok_valid),
      .s_tok_ready     (ing_tok_ready),
      .s_tok_data      (ing_tok_data),
      .s_cmd_valid     (cmd_valid),
      .s_cmd_ready     (cmd_ready),
      .s_cmd_instrument(cmd_instrument),
      .s_cmd_code      (cmd_code),
      .s_cmd_frames    (cmd_frames),
      .m_tok_valid     (prc_tok_valid),
      .m_tok_ready     (prc_tok_ready),
      .m_tok_data      (prc_tok_data),
      .instr_closed    (instr_closed),
      .cfg_tier_count  (cfg_tier_count),
      .cfg_tier_lower  (cfg_tier_lower),
      .cfg_tier_size   (cfg_tier_size),
      .cfg_tier_recip  (cfg_tier_recip),
      .cfg_tier_base   (cfg_tier_base),
      .cfg_lot_size    (cfg_lot_size),
      .cfg_lot_recip   (cfg_lot_recip),
      .cfg_ref_price   (cfg_ref_price),
      .cfg_max_price   (cfg_max_price)
  );

  // Phase machine and hold queue
  bw_ctl #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .HOLD_DEPTH     (HOLD_DEPTH)
  ) u_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
      .time_of_day        (time_of_day_reg),
      .s_tok_valid        (prc_tok_valid),
      .s_tok_ready        (prc_tok_ready),
      .s_tok_data         (prc_tok_data),
      .stamp_front_valid  (stamp_front_valid),
      .stamp_front        (stamp_front),
      .stamp_pop          (stamp_pop),
      .m_op_valid         (rec_op_valid),
      .m_op_ready         (rec_op_ready),
      .m_op_data          (rec_op_data),
      .m_uncross_valid    (end_op_valid),
      .m_uncross_ready    (end_op_ready),
      .m_uncross_data     (end_op_data),
      .end_waiting        (end_waiting),
      .record_next        (record_next),
      .commit_valid       (commit_valid),
      .commit_data        (commit_data),
      .instr_closed       (instr_closed),
      .instr_open         (instr_open),
      .cfg_ref_price      (cfg_ref_price),
      .cfg_collar_lo      (cfg_collar_lo),
      .cfg_collar_hi      (cfg_collar_hi),
      .cfg_ext_step       (cfg_ext_step),
      .cfg_ext_max        (cfg_ext_max),
      .cfg_ext_duration   (cfg_ext_duration),
      .cfg_end            (cfg_end),
      .cfg_random_window  (cfg_random_window),
      .cfg_random_seed    (cfg_random_seed),
      .cfg_ind_interval   (cfg_ind_interval),
      .cfg_auction_kind   (cfg_auction_kind),
      .ind_cfg_valid      (ind_cfg_valid),
      .ind_cfg_instrument (ind_cfg_instrument),
      .ind_cfg_interval   (ind_cfg_interval),
      .ind_ref_valid      (ind_ref_valid),
      .ind_ref_instrument (ind_ref_instrument),
      .ind_ref_price      (ind_ref_price),
      .phase_select       (phase_select),
      .phase_value        (phase_value),
      .phase_ext_count    (phase_ext_count),
      .phase_kind         (phase_kind),
      .cmd_done_valid     (cmd_done_valid),
      .cmd_done_instrument(cmd_done_instrument),
      .cmd_done_result    (cmd_done_result),
      .hold_used          (hold_used),
      .hold_high          (hold_high),
      .hold_overflow      (hold_overflow)
  );

  // Book engine
  bw_eng #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_ORDERS     (NUM_ORDERS),
      .ORDER_W        (ORDER_W),
      .NUM_LEVELS     (NUM_LEVELS),
      .OID_BUCKETS    (OID_BUCKETS),
      .OID_BUCKET_W   (OID_BUCKET_W),
      .LVL_BUCKETS    (LVL_BUCKETS),
      .LVL_BUCKET_W   (LVL_BUCKET_W)
  ) u_eng (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .init_done                   (init_done),
      .s_rec_valid                 (rec_op_valid),
      .s_rec_ready                 (rec_op_ready),
      .s_rec_data                  (rec_op_data),
      .s_uncross_valid             (end_op_valid),
      .s_uncross_ready             (end_op_ready),
      .s_uncross_data              (end_op_data),
      .end_waiting                 (end_waiting),
      .record_next                 (record_next),
      .s_unx_valid                 (unx_op_valid),
      .s_unx_ready                 (unx_op_ready),
      .s_unx_data                  (unx_op_data),
      .uncross_due                 (uncross_due),
      .ahead_hint_valid            (ahead_hint_valid),
      .ahead_hint_side             (ahead_hint_side),
      .ahead_hint_instrument       (ahead_hint_instrument),
      .ahead_hint_tick             (ahead_hint_tick),
      .ahead_hint_io               (ahead_hint_io),
      .ahead_hint_location         (ahead_hint_location),
      .s_ind_valid                 (ind_op_valid),
      .s_ind_ready                 (ind_op_ready),
      .s_ind_data                  (ind_op_data),
      .m_msg_valid                 (msg_valid),
      .m_msg_ready                 (msg_ready),
      .m_msg_data                  (msg_data),
      .commit_valid                (commit_valid),
      .commit_data                 (commit_data),
      .lvl_scan_req_valid          (lvl_scan_req_valid),
      .lvl_scan_req_low            (lvl_scan_req_low),
      .lvl_scan_req_ready          (lvl_scan_req_ready),
      .lvl_scan_req_instrument     (lvl_scan_req_instrument),
      .lvl_scan_req_tick           (lvl_scan_req_tick),
      .lvl_scan_rsp_valid          (lvl_scan_rsp_valid),
      .lvl_scan_rsp_buy_found      (lvl_scan_rsp_buy_found),
      .lvl_scan_rsp_buy_qty        (lvl_scan_rsp_buy_qty),
      .lvl_scan_rsp_buy_head       (lvl_scan_rsp_buy_head),
      .lvl_scan_rsp_sell_found     (lvl_scan_rsp_sell_found),
      .lvl_scan_rsp_sell_qty       (lvl_scan_rsp_sell_qty),
      .lvl_scan_rsp_sell_head      (lvl_scan_rsp_sell_head),
      .lvl_scan_rsp_buy_io_found   (lvl_scan_rsp_buy_io_found),
      .lvl_scan_rsp_buy_io_qty     (lvl_scan_rsp_buy_io_qty),
      .lvl_scan_rsp_sell_io_found  (lvl_scan_rsp_sell_io_found),
      .lvl_scan_rsp_sell_io_qty    (lvl_scan_rsp_sell_io_qty),
      .bmp_scan_sum_instrument     (bmp_scan_sum_instrument),
      .bmp_scan_sum_buy            (bmp_scan_sum_buy),
      .bmp_scan_sum_sell           (bmp_scan_sum_sell),
      .bmp_scan_req_valid          (bmp_scan_req_valid),
      .bmp_scan_req_low            (bmp_scan_req_low),
      .bmp_scan_req_ready          (bmp_scan_req_ready),
      .bmp_scan_req_instrument     (bmp_scan_req_instrument),
      .bmp_scan_req_row            (bmp_scan_req_row),
      .bmp_scan_rsp_valid          (bmp_scan_rsp_valid),
      .bmp_scan_rsp_buy_word       (bmp_scan_rsp_buy_word),
      .bmp_scan_rsp_sell_word      (bmp_scan_rsp_sell_word),
      .bmp_scan_sum_buy_io         (bmp_scan_sum_buy_io),
      .bmp_scan_sum_sell_io        (bmp_scan_sum_sell_io),
      .bmp_scan_rsp_buy_io_word    (bmp_scan_rsp_buy_io_word),
      .bmp_scan_rsp_sell_io_word   (bmp_scan_rsp_sell_io_word),
      .agg_scan_req_valid          (agg_scan_req_valid),
      .agg_scan_req_instrument     (agg_scan_req_instrument),
      .agg_scan_rsp_valid          (agg_scan_rsp_valid),
      .agg_scan_rsp_buy_entry      (agg_scan_rsp_buy_entry),
      .agg_scan_rsp_sell_entry     (agg_scan_rsp_sell_entry),
      .lvl_walk_buy_req_valid      (lvl_walk_buy_req_valid),
      .lvl_walk_buy_req_low        (lvl_walk_buy_req_low),
      .lvl_walk_buy_req_ready      (lvl_walk_buy_req_ready),
      .lvl_walk_buy_req_instrument (lvl_walk_buy_req_instrument),
      .lvl_walk_buy_req_side       (lvl_walk_buy_req_side),
      .lvl_walk_buy_req_tick       (lvl_walk_buy_req_tick),
      .lvl_walk_buy_req_io         (lvl_walk_buy_req_io),
      .lvl_walk_buy_rsp_valid      (lvl_walk_buy_rsp_valid),
      .lvl_walk_buy_rsp_found      (lvl_walk_buy_rsp_found),
      .lvl_walk_buy_rsp_location   (lvl_walk_buy_rsp_location),
      .lvl_walk_buy_rsp_entry      (lvl_walk_buy_rsp_entry),
      .lvl_walk_buy_rsp_sibling    (lvl_walk_buy_rsp_sibling),
      .bmp_walk_buy_req_valid      (bmp_walk_buy_req_valid),
      .bmp_walk_buy_req_ready      (bmp_walk_buy_req_ready),
      .bmp_walk_buy_req_instrument (bmp_walk_buy_req_instrument),
      .bmp_walk_buy_req_side       (bmp_walk_buy_req_side),
      .bmp_walk_buy_req_tick       (bmp_walk_buy_req_tick),
      .bmp_walk_buy_req_down       (bmp_walk_buy_req_down),
      .bmp_walk_buy_req_io         (bmp_walk_buy_req_io),
      .bmp_walk_buy_rsp_valid      (bmp_walk_buy_rsp_valid),
      .bmp_walk_buy_rsp_found      (bmp_walk_buy_rsp_found),
      .bmp_walk_buy_rsp_tick       (bmp_walk_buy_rsp_tick),
      .agg_walk_buy_req_valid      (agg_walk_buy_req_valid),
      .agg_walk_buy_req_ready      (agg_walk_buy_req_ready),
      .agg_walk_buy_req_instrument (agg_walk_buy_req_instrument),
      .agg_walk_buy_req_side       (agg_walk_buy_req_side),
      .agg_walk_buy_rsp_valid      (agg_walk_buy_rsp_valid),
      .agg_walk_buy_rsp_entry      (agg_walk_buy_rsp_entry),
      .ost_walk_buy_req_valid      (ost_walk_buy_req_valid),
      .ost_walk_buy_req_ready      (ost_walk_buy_req_ready),
      .ost_walk_buy_req_handle     (ost_walk_buy_req_handle),
      .ost_walk_buy_rsp_valid      (ost_walk_buy_rsp_valid),
      .ost_walk_buy_rsp_next_valid (ost_walk_buy_rsp_next_valid),
      .ost_walk_buy_rsp_next       (ost_walk_buy_rsp_next),
      .ost_walk_buy_rsp_qty        (ost_walk_buy_rsp_qty),
      .ost_walk_buy_rsp_disp       (ost_walk_buy_rsp_disp),
      .ost_walk_buy_rsp_price      (ost_walk_buy_rsp_price),
      .ost_walk_buy_rsp_class      (ost_walk_buy_rsp_class),
      .lvl_walk_sell_req_valid     (lvl_walk_sell_req_valid),
      .lvl_walk_sell_req_low       (lvl_walk_sell_req_low),
      .lvl_walk_sell_req_ready     (lvl_walk_sell_req_ready),
      .lvl_walk_sell_req_instrument(lvl_walk_sell_req_instrument),
      .lvl_walk_sell_req_side      (lvl_walk_sell_req_side),
      .lvl_walk_sell_req_tick      (lvl_walk_sell_req_tick),
      .lvl_walk_sell_req_io        (lvl_walk_sell_req_io),
      .lvl_walk_sell_rsp_valid     (lvl_walk_sell_rsp_valid),
      .lvl_walk_sell_rsp_found     (lvl_walk_sell_rsp_found),
      .lvl_walk_sell_rsp_location  (lvl_walk_sell_rsp_location),
      .lvl_walk_sell_rsp_entry     (lvl_walk_sell_rsp_entry),
      .lvl_walk_sell_rsp_sibling   (lvl_walk_sell_rsp_sibling),
      .bmp_walk_sell_req_valid     (bmp_walk_sell_req_valid),
      .bmp_walk_sell_req_ready     (bmp_walk_sell_req_ready),
      .bmp_walk_sell_req_instrument(bmp_walk_sell_req_instrument),
      .bmp_walk_sell_req_side      (bmp_walk_sell_req_side),
      .bmp_walk_sell_req_tick      (bmp_walk_sell_req_tick),
      .bmp_walk_sell_req_down      (bmp_walk_sell_req_down),
      .bmp_walk_sell_req_io        (bmp_walk_sell_req_io),
      .bmp_walk_sell_rsp_valid     (bmp_walk_sell_rsp_valid),
      .bmp_walk_sell_rsp_found     (bmp_walk_sell_rsp_found),
      .bmp_walk_sell_rsp_tick      (bmp_walk_sell_rsp_tick),
      .agg_walk_sell_req_valid     (agg_walk_sell_req_valid),
      .agg_walk_sell_req_ready     (agg_walk_sell_req_ready),
      .agg_walk_sell_req_instrument(agg_walk_sell_req_instrument),
      .agg_walk_sell_req_side      (agg_walk_sell_req_side),
      .agg_walk_sell_rsp_valid     (agg_walk_sell_rsp_valid),
      .agg_walk_sell_rsp_entry     (agg_walk_sell_rsp_entry),
      .ost_walk_sell_req_valid     (ost_walk_sell_req_valid),
      .ost_walk_sell_req_ready     (ost_walk_sell_req_ready),
      .ost_walk_sell_req_handle    (ost_walk_sell_req_handle),
      .ost_walk_sell_rsp_valid     (ost_walk_sell_rsp_valid),
      .ost_walk_sell_rsp_next_valid(ost_walk_sell_rsp_next_valid),
      .ost_walk_sell_rsp_next      (ost_walk_sell_rsp_next),
      .ost_walk_sell_rsp_qty       (ost_walk_sell_rsp_qty),
      .ost_walk_sell_rsp_disp      (ost_walk_sell_rsp_disp),
      .ost_walk_sell_rsp_price     (ost_walk_sell_rsp_price),
      .ost_walk_sell_rsp_class     (ost_walk_sell_rsp_class),
      .ver_instrument              (ver_instrument),
      .ver_version                 (ver_version),
      .ver_epoch                   (ver_epoch),
      .ind_published               (ind_published),
      .ind_published_instrument    (ind_published_instrument),
      .ind_dropped                 (ind_dropped),
      .ind_dropped_instrument      (ind_dropped_instrument),
      .lvl_change_valid            (lvl_change_valid),
      .lvl_change_instrument       (lvl_change_instrument),
      .lvl_change_side             (lvl_change_side),
      .lvl_change_io               (lvl_change_io),
      .lvl_change_tick             (lvl_change_tick),
      .lvl_change_found            (lvl_change_found),
      .lvl_change_qty              (lvl_change_qty),
      .bmp_change_valid            (bmp_change_valid),
      .bmp_change_instrument       (bmp_change_instrument),
      .bmp_change_side             (bmp_change_side),
      .bmp_change_io               (bmp_change_io),
      .bmp_change_tick             (bmp_change_tick),
      .bmp_change_set              (bmp_change_set),
      .ind_sync                    (ind_sync),
      .orders_live                 (orders_live),
      .levels_live                 (levels_live),
      .oid_stash_used              (oid_stash_used),
      .lvl_stash_used              (lvl_stash_used)
  );

  // Equilibrium scan
  bw_unx #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_unx (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .commit_valid              (commit_valid),
      .commit_data               (commit_data),
      .lvl_scan_req_valid        (lvl_scan_req_valid),
      .lvl_scan_req_low          (lvl_scan_req_low),
      .lvl_scan_req_ready        (lvl_scan_req_ready),
      .lvl_scan_req_instrument   (lvl_scan_req_instrument),
      .lvl_scan_req_tick         (lvl_scan_req_tick),
      .lvl_scan_rsp_valid        (lvl_scan_rsp_valid),
      .lvl_scan_rsp_buy_found    (lvl_scan_rsp_buy_found),
      .lvl_scan_rsp_buy_qty      (lvl_scan_rsp_buy_qty),
      .lvl_scan_rsp_buy_head     (lvl_scan_rsp_buy_head),
      .lvl_scan_rsp_sell_found   (lvl_scan_rsp_sell_found),
      .lvl_scan_rsp_sell_qty     (lvl_scan_rsp_sell_qty),
      .lvl_scan_rsp_sell_head    (lvl_scan_rsp_sell_head),
      .lvl_scan_rsp_buy_io_found (lvl_scan_rsp_buy_io_found),
      .lvl_scan_rsp_buy_io_qty   (lvl_scan_rsp_buy_io_qty),
      .lvl_scan_rsp_sell_io_found(lvl_scan_rsp_sell_io_found),
      .lvl_scan_rsp_sell_io_qty  (lvl_scan_rsp_sell_io_qty),
      .bmp_scan_sum_instrument   (bmp_scan_sum_instrument),
      .bmp_scan_sum_buy          (bmp_scan_sum_buy),
      .bmp_scan_sum_sell         (bmp_scan_sum_sell),
      .bmp_scan_sum_buy_io       (bmp_scan_sum_buy_io),
      .bmp_scan_sum_sell_io      (bmp_scan_sum_sell_io),
      .bmp_scan_req_valid        (bmp_scan_req_valid),
      .bmp_scan_req_low          (bmp_scan_req_low),
      .bmp_scan_req_ready        (bmp_scan_req_ready),
      .bmp_scan_req_instrument   (bmp_scan_req_instrument),
      .bmp_scan_req_row          (bmp_scan_req_row),
      .bmp_scan_rsp_valid        (bmp_scan_rsp_valid),
      .bmp_scan_rsp_buy_word     (bmp_scan_rsp_buy_word),
      .bmp_scan_rsp_sell_word    (bmp_scan_rsp_sell_word),
      .bmp_scan_rsp_buy_io_word  (bmp_scan_rsp_buy_io_word),
      .bmp_scan_rsp_sell_io_word (bmp_scan_rsp_sell_io_word),
      .agg_scan_req_valid        (agg_scan_req_valid),
      .agg_scan_req_instrument   (agg_scan_req_instrument),
      .agg_scan_rsp_valid        (agg_scan_rsp_valid),
      .agg_scan_rsp_buy_entry    (agg_scan_rsp_buy_entry),
      .agg_scan_rsp_sell_entry   (agg_scan_rsp_sell_entry),
      .dec_valid                 (dec_valid),
      .dec_ready                 (dec_ready),
      .dec_instrument            (dec_instrument),
      .dec_outcome               (dec_outcome),
      .dec_tick                  (dec_tick),
      .dec_volume                (dec_volume),
      .dec_extra                 (dec_extra),
      .dec_io_side               (dec_io_side),
      .dec_use_ref               (dec_use_ref),
      .dec_ref_price             (dec_ref_price),
      .dec_head                  (dec_head),
      .dec_aux                   (dec_aux),
      .dec_beyond                (dec_beyond),
      .busy                      (unx_busy),
      .lvl_change_valid          (lvl_change_valid),
      .lvl_change_instrument     (lvl_change_instrument),
      .lvl_change_side           (lvl_change_side),
      .lvl_change_io             (lvl_change_io),
      .lvl_change_tick           (lvl_change_tick),
      .lvl_change_found          (lvl_change_found),
      .lvl_change_qty            (lvl_change_qty),
      .bmp_change_valid          (bmp_change_valid),
      .bmp_change_instrument     (bmp_change_instrument),
      .bmp_change_side           (bmp_change_side),
      .bmp_change_io             (bmp_change_io),
      .bmp_change_tick           (bmp_change_tick),
      .bmp_change_set            (bmp_change_set),
      .ind_sync                  (ind_sync),
      .ver_version               (ver_version),
      .sync_req                  (ind_sync_req),
      .ver_keep                  (ind_ver_keep),
      .ind_job_valid             (ind_job_valid),
      .ind_job_ready             (ind_job_ready),
      .ind_job_instrument        (ind_job_instrument),
      .ind_res_valid             (ind_res_valid),
      .ind_res_abandoned         (ind_res_abandoned),
      .ind_res_instrument        (ind_res_instrument),
      .ind_res_flags             (ind_res_flags),
      .ind_res_price             (ind_res_price),
      .ind_res_volume            (ind_res_volume),
      .ind_res_imbalance         (ind_res_imbalance),
      .price_req_valid           (price_req_valid),
      .price_req_ready           (price_req_ready),
      .price_req_handle          (price_req_handle),
      .price_rsp_valid           (price_rsp_valid),
      .price_rsp_price           (ost_walk_sell_rsp_price)
  );

  // Indicative scheduling and publication
  bw_ind #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_ind (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .time_of_day             (time_of_day),
      .instr_open              (instr_open),
      .ind_cfg_valid           (ind_cfg_valid),
      .ind_cfg_instrument      (ind_cfg_instrument),
      .ind_cfg_interval        (ind_cfg_interval),
      .ref_valid               (ind_ref_valid),
      .ref_instrument          (ind_ref_instrument),
      .ref_price               (ind_ref_price),
      .commit_valid            (commit_valid),
      .commit_data             (commit_data),
      .ver_instrument          (ver_instrument),
      .ver_version             (ver_version),
      .ver_epoch               (ver_epoch),
      .job_valid               (ind_job_valid),
      .job_ready               (ind_job_ready),
      .job_instrument          (ind_job_instrument),
      .res_valid               (ind_res_valid),
      .res_abandoned           (ind_res_abandoned),
      .res_instrument          (ind_res_instrument),
      .res_flags               (ind_res_flags),
      .res_price               (ind_res_price),
      .res_volume              (ind_res_volume),
      .res_imbalance           (ind_res_imbalance),
      .m_op_valid              (ind_op_valid),
      .m_op_ready              (ind_op_ready),
      .m_op_data               (ind_op_data),
      .ind_sync                (ind_sync),
      .sync_req                (ind_sync_req),
      .ver_keep                (ind_ver_keep),
      .ind_published           (ind_published),
      .ind_published_instrument(ind_published_instrument),
      .ind_dropped             (ind_dropped),
      .ind_dropped_instrument  (ind_dropped_instrument),
      .ind_published_pulse     (ind_published_pulse),
      .ind_abandoned_pulse     (ind_abandoned_pulse)
  );

  // Allocation keeps the order store's sell walker port; indicative price reads take its free cycles
  bw_ind_port u_ind_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_alc_req_valid (alc_ost_sell_req_valid),
      .s_alc_req_ready (alc_ost_sell_req_ready),
      .s_alc_req_handle(alc_ost_sell_req_handle),
      .s_alc_rsp_valid (alc_ost_sell_rsp_valid),
      .s_unx_req_valid (price_req_valid),
      .s_unx_req_ready (price_req_ready),
      .s_unx_req_handle(price_req_handle),
      .s_unx_rsp_valid (price_rsp_valid),
      .m_req_valid     (ost_walk_sell_req_valid),
      .m_req_ready     (ost_walk_sell_req_ready),
      .m_req_handle    (ost_walk_sell_req_handle),
      .m_rsp_valid     (ost_walk_sell_rsp_valid)
  );

  // Allocation and purge
  bw_alc #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_alc (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .dec_valid                   (dec_valid),
      .dec_ready                   (dec_ready),
      .dec_instrument              (dec_instrument),
      .dec_outcome                 (dec_outcome),
      .dec_tick                    (dec_tick),
      .dec_volume                  (dec_volume),
      .dec_extra                   (dec_extra),
      .dec_io_side                 (dec_io_side),
      .dec_use_ref                 (dec_use_ref),
      .dec_ref_price               (dec_ref_price),
      .dec_head                    (dec_head),
      .dec_aux                     (dec_aux),
      .dec_beyond                  (dec_beyond),
      .commit_valid                (commit_valid),
      .commit_data                 (commit_data),
      .m_op_valid                  (unx_op_valid),
      .m_op_ready                  (unx_op_ready),
      .m_op_data                   (unx_op_data),
      .uncross_due                 (uncross_due),
      .ahead_hint_valid            (ahead_hint_valid),
      .ahead_hint_side             (ahead_hint_side),
      .ahead_hint_instrument       (ahead_hint_instrument),
      .ahead_hint_tick             (ahead_hint_tick),
      .ahead_hint_io               (ahead_hint_io),
      .ahead_hint_location         (ahead_hint_location),
      .lvl_walk_buy_req_valid      (lvl_walk_buy_req_valid),
      .lvl_walk_buy_req_low        (lvl_walk_buy_req_low),
      .lvl_walk_buy_req_ready      (lvl_walk_buy_req_ready),
      .lvl_walk_buy_req_instrument (lvl_walk_buy_req_instrument),
      .lvl_walk_buy_req_side       (lvl_walk_buy_req_side),
      .lvl_walk_buy_req_tick       (lvl_walk_buy_req_tick),
      .lvl_walk_buy_req_io         (lvl_walk_buy_req_io),
      .lvl_walk_buy_rsp_valid      (lvl_walk_buy_rsp_valid),
      .lvl_walk_buy_rsp_found      (lvl_walk_buy_rsp_found),
      .lvl_walk_buy_rsp_location   (lvl_walk_buy_rsp_location),
      .lvl_walk_buy_rsp_entry      (lvl_walk_buy_rsp_entry),
      .lvl_walk_buy_rsp_sibling    (lvl_walk_buy_rsp_sibling),
      .bmp_walk_buy_req_valid      (bmp_walk_buy_req_valid),
      .bmp_walk_buy_req_ready      (bmp_walk_buy_req_ready),
      .bmp_walk_buy_req_instrument (bmp_walk_buy_req_instrument),
      .bmp_walk_buy_req_side       (bmp_walk_buy_req_side),
      .bmp_walk_buy_req_tick       (bmp_walk_buy_req_tick),
      .bmp_walk_buy_req_down       (bmp_walk_buy_req_down),
      .bmp_walk_buy_req_io         (bmp_walk_buy_req_io),
      .bmp_walk_buy_rsp_valid      (bmp_walk_buy_rsp_valid),
      .bmp_walk_buy_rsp_found      (bmp_walk_buy_rsp_found),
      .bmp_walk_buy_rsp_tick       (bmp_walk_buy_rsp_tick),
      .agg_walk_buy_req_valid      (agg_walk_buy_req_valid),
      .agg_walk_buy_req_ready      (agg_walk_buy_req_ready),
      .agg_walk_buy_req_instrument (agg_walk_buy_req_instrument),
      .agg_walk_buy_req_side       (agg_walk_buy_req_side),
      .agg_walk_buy_rsp_valid      (agg_walk_buy_rsp_valid),
      .agg_walk_buy_rsp_entry      (agg_walk_buy_rsp_entry),
      .ost_walk_buy_req_valid      (ost_walk_buy_req_valid),
      .ost_walk_buy_req_ready      (ost_walk_buy_req_ready),
      .ost_walk_buy_req_handle     (ost_walk_buy_req_handle),
      .ost_walk_buy_rsp_valid      (ost_walk_buy_rsp_valid),
      .ost_walk_buy_rsp_next_valid (ost_walk_buy_rsp_next_valid),
      .ost_walk_buy_rsp_next       (ost_walk_buy_rsp_next),
      .ost_walk_buy_rsp_qty        (ost_walk_buy_rsp_qty),
      .ost_walk_buy_rsp_disp       (ost_walk_buy_rsp_disp),
      .ost_walk_buy_rsp_class      (ost_walk_buy_rsp_class),
      .ost_walk_buy_rsp_price      (ost_walk_buy_rsp_price),
      .lvl_walk_sell_req_valid     (lvl_walk_sell_req_valid),
      .lvl_walk_sell_req_low       (lvl_walk_sell_req_low),
      .lvl_walk_sell_req_ready     (lvl_walk_sell_req_ready),
      .lvl_walk_sell_req_instrument(lvl_walk_sell_req_instrument),
      .lvl_walk_sell_req_side      (lvl_walk_sell_req_side),
      .lvl_walk_sell_req_tick      (lvl_walk_sell_req_tick),
      .lvl_walk_sell_req_io        (lvl_walk_sell_req_io),
      .lvl_walk_sell_rsp_valid     (lvl_walk_sell_rsp_valid),
      .lvl_walk_sell_rsp_found     (lvl_walk_sell_rsp_found),
      .lvl_walk_sell_rsp_location  (lvl_walk_sell_rsp_location),
      .lvl_walk_sell_rsp_entry     (lvl_walk_sell_rsp_entry),
      .lvl_walk_sell_rsp_sibling   (lvl_walk_sell_rsp_sibling),
      .bmp_walk_sell_req_valid     (bmp_walk_sell_req_valid),
      .bmp_walk_sell_req_ready     (bmp_walk_sell_req_ready),
      .bmp_walk_sell_req_instrument(bmp_walk_sell_req_instrument),
      .bmp_walk_sell_req_side      (bmp_walk_sell_req_side),
      .bmp_walk_sell_req_tick      (bmp_walk_sell_req_tick),
      .bmp_walk_sell_req_down      (bmp_walk_sell_req_down),
      .bmp_walk_sell_req_io        (bmp_walk_sell_req_io),
      .bmp_walk_sell_rsp_valid     (bmp_walk_sell_rsp_valid),
      .bmp_walk_sell_rsp_found     (bmp_walk_sell_rsp_found),
      .bmp_walk_sell_rsp_tick      (bmp_walk_sell_rsp_tick),
      .agg_walk_sell_req_valid     (agg_walk_sell_req_valid),
      .agg_walk_sell_req_ready     (agg_walk_sell_req_ready),
      .agg_walk_sell_req_instrument(agg_walk_sell_req_instrument),
      .agg_walk_sell_req_side      (agg_walk_sell_req_side),
      .agg_walk_sell_rsp_valid     (agg_walk_sell_rsp_valid),
      .agg_walk_sell_rsp_entry     (agg_walk_sell_rsp_entry),
      .ost_walk_sell_req_valid     (alc_ost_sell_req_valid),
      .ost_walk_sell_req_ready     (alc_ost_sell_req_ready),
      .ost_walk_sell_req_handle    (alc_ost_sell_req_handle),
      .ost_walk_sell_rsp_valid     (alc_ost_sell_rsp_valid),
      .ost_walk_sell_rsp_next_valid(ost_walk_sell_rsp_next_valid),
      .ost_walk_sell_rsp_next      (ost_walk_sell_rsp_next),
      .ost_walk_sell_rsp_qty       (ost_walk_sell_rsp_qty),
      .ost_walk_sell_rsp_disp      (ost_walk_sell_rsp_disp),
      .ost_walk_sell_rsp_class     (ost_walk_sell_rsp_class),
      .ost_walk_sell_rsp_price     (ost_walk_sell_rsp_price),
      .busy                        (alc_busy)
  );

  // Egress
  bw_egr u_egr (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (init_done),
      .s_msg_valid  (msg_valid),
      .s_msg_ready  (msg_ready),
      .s_msg_data   (msg_data),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .reject_valid (reject_valid),
      .reject_reason(reject_reason)
  );

  // Registers
  bw_csr #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .ORDERS_LOG2    (ORDER_W),
      .LEVELS_LOG2    (LEVEL_W)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_pprot        (s_apb_pprot),
      .s_apb_pready       (s_apb_pready),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pslverr      (s_apb_pslverr),
      .irq                (irq),
      .init_done          (init_done),
      .cfg_tier_count     (cfg_tier_count),
      .cfg_tier_lower     (cfg_tier_lower),
      .cfg_tier_size      (cfg_tier_size),
      .cfg_tier_recip     (cfg_tier_recip),
      .cfg_tier_base      (cfg_tier_base),
      .cfg_lot_size       (cfg_lot_size),
      .cfg_lot_recip      (cfg_lot_recip),
      .cfg_ref_price      (cfg_ref_price),
      .cfg_max_price      (cfg_max_price),
      .cfg_collar_lo      (cfg_collar_lo),
      .cfg_collar_hi      (cfg_collar_hi),
      .cfg_ext_step       (cfg_ext_step),
      .cfg_ext_max        (cfg_ext_max),
      .cfg_ext_duration   (cfg_ext_duration),
      .cfg_end            (cfg_end),
      .cfg_max_quantity   (cfg_max_quantity),
      .cfg_random_window  (cfg_random_window),
      .cfg_random_seed    (cfg_random_seed),
      .cfg_ind_interval   (cfg_ind_interval),
      .cfg_auction_kind   (cfg_auction_kind),
      .ind_published_pulse(ind_published_pulse),
      .ind_abandoned_pulse(ind_abandoned_pulse),
      .m_cmd_valid        (cmd_valid),
      .m_cmd_ready        (cmd_ready),
      .m_cmd_instrument   (cmd_instrument),
      .m_cmd_code         (cmd_code),
      .m_cmd_frames       (cmd_frames),
      .cmd_done_valid     (cmd_done_valid),
      .cmd_done_instrument(cmd_done_instrument),
      .cmd_done_result    (cmd_done_result),
      .phase_select       (phase_select),
      .phase_value        (phase_value),
      .phase_ext_count    (phase_ext_count),
      .phase_kind         (phase_kind),
      .reject_valid       (reject_valid),
      .reject_reason      (reject_reason),
      .orders_live        (orders_live),
      .levels_live        (levels_live),
      .oid_stash_used     (oid_stash_used),
      .lvl_stash_used     (lvl_stash_used),
      .hold_used          (hold_used),
      .hold_high          (hold_high),
      .hold_overflow      (hold_overflow),
      .quarantine         (quarantine),
      .quarantine_set     (quarantine_set),
      .frame_count        (frame_count)
  );

endmodule
