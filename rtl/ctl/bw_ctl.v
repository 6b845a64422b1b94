// Phase control

`include "bw_defs.vh"

module bw_ctl #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer HOLD_DEPTH      = 256
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [     `BW_TIME_W-1:0] time_of_day,
    input  wire                       s_tok_valid,
    output wire                       s_tok_ready,
    input  wire [      `BW_TOK_W-1:0] s_tok_data,
    input  wire                       stamp_front_valid,
    input  wire [     `BW_TIME_W-1:0] stamp_front,
    output wire                       stamp_pop,
    output wire                       m_op_valid,
    input  wire                       m_op_ready,
    output wire [       `BW_OP_W-1:0] m_op_data,
    input  wire                       commit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only done notices matter here
    input  wire [   `BW_COMMIT_W-1:0] commit_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [NUM_INSTRUMENTS-1:0] instr_closed,
    output wire [NUM_INSTRUMENTS-1:0] instr_open,
    input  wire [    `BW_PRICE_W-1:0] cfg_ref_price,
    input  wire [     `BW_TICK_W-1:0] cfg_collar_lo,
    input  wire [     `BW_TICK_W-1:0] cfg_collar_hi,
    input  wire [     `BW_TICK_W-1:0] cfg_ext_step,
    input  wire [                7:0] cfg_ext_max,
    input  wire [     `BW_TIME_W-1:0] cfg_ext_duration,
    input  wire [     `BW_TIME_W-1:0] cfg_end,
    input  wire [   `BW_WINDOW_W-1:0] cfg_random_window,
    input  wire [     `BW_LFSR_W-1:0] cfg_random_seed,
    input  wire [ `BW_INTERVAL_W-1:0] cfg_ind_interval,
    output wire                       ind_cfg_valid,
    output wire [    `BW_INSTR_W-1:0] ind_cfg_instrument,
    output wire [ `BW_INTERVAL_W-1:0] ind_cfg_interval,
    output wire                       ind_ref_valid,
    output wire [    `BW_INSTR_W-1:0] ind_ref_instrument,
    output wire [    `BW_PRICE_W-1:0] ind_ref_price,
    /* verilator lint_off UNUSEDSIGNAL */
    // A smaller build reads only the low bits
    input  wire [    `BW_INSTR_W-1:0] phase_select,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [    `BW_PHASE_W-1:0] phase_value,
    output wire [                7:0] phase_ext_count,
    output wire                       cmd_done_valid,
    output wire [    `BW_INSTR_W-1:0] cmd_done_instrument,
    output wire [      `BW_CMD_W-1:0] cmd_done_result,
    output wire [                8:0] hold_used,
    output wire [                8:0] hold_high,
    output wire                       hold_overflow
);

  localparam integer COUNT_W = 8;
  localparam integer USED_W = 9;
  localparam integer HALF_W = `BW_TIME_W / 2;
  localparam integer LFSR_W = `BW_LFSR_W;
  localparam [LFSR_W-1:0] LFSR_RESET = `BW_LFSR_RESET;
  localparam [LFSR_W-1:0] LFSR_MASK = `BW_LFSR_MASK;

  // Extension table word
  localparam integer EXT_DUR_LSB = 0;
  localparam integer EXT_STEP_LSB = EXT_DUR_LSB + `BW_TIME_W;
  localparam integer EXT_MAX_LSB = EXT_STEP_LSB + `BW_TICK_W;
  localparam integer EXT_LO_LSB = EXT_MAX_LSB + COUNT_W;
  localparam integer EXT_HI_LSB = EXT_LO_LSB + `BW_TICK_W;
  localparam integer EXT_WINDOW_LSB = EXT_HI_LSB + `BW_TICK_W;
  localparam integer EXT_W = EXT_WINDOW_LSB + `BW_WINDOW_W;
  localparam integer IDX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;

  // Events at the execute stage
  localparam [1:0] EV_DRAW = 2'd0;
  localparam [1:0] EV_DONE = 2'd1;
  localparam [1:0] EV_FIRE = 2'd2;
  localparam [1:0] EV_TOKEN = 2'd3;

  localparam [1:0] DONE_PLAIN = 2'd0;
  localparam [1:0] DONE_EXTEND = 2'd1;
  localparam [1:0] DONE_PURGE = 2'd2;

  localparam [`BW_REASON_W-1:0] NO_REASON = `BW_RSN_NONE;

  localparam integer FIFO_DEPTH = 2;
  localparam integer FIFO_COUNT_W = 2;

  // Per-instrument state
  reg  [               `BW_PHASE_W-1:0] phase_reg            [0:NUM_INSTRUMENTS-1];
  reg  [                `BW_TIME_W-1:0] end_reg              [0:NUM_INSTRUMENTS-1];
  reg  [                   COUNT_W-1:0] count_reg            [0:NUM_INSTRUMENTS-1];
  reg  [                `BW_TICK_W-1:0] collar_lo_reg        [0:NUM_INSTRUMENTS-1];
  reg  [                `BW_TICK_W-1:0] collar_hi_reg        [0:NUM_INSTRUMENTS-1];
  reg  [                    LFSR_W-1:0] lfsr_reg             [0:NUM_INSTRUMENTS-1];
  reg  [           NUM_INSTRUMENTS-1:0] configured_reg;
  reg  [           NUM_INSTRUMENTS-1:0] draw_pending_reg;
  reg  [           NUM_INSTRUMENTS-1:0] undrawn_reg;

  reg                                   accept_reg;

  reg                                   favor_replay_reg;

  // Execute stage
  reg                                   b_valid_reg;
  reg  [                           1:0] b_kind_reg;
  reg                                   b_replay_reg;
  reg  [               `BW_INSTR_W-1:0] b_instr_reg;
  reg  [                 `BW_TOK_W-1:0] b_token_reg;
  reg  [                           1:0] b_done_kind_reg;
  reg                                   b_hi_gt_reg;
  reg                                   b_hi_eq_reg;
  reg                                   b_lo_ge_reg;

  // End extension pipeline
  reg                                   x_valid_reg;
  reg  [               `BW_INSTR_W-1:0] x_instr_reg;
  reg  [                      HALF_W:0] x_lo_reg;
  reg  [                    HALF_W-1:0] x_end_hi_reg;
  reg  [                    HALF_W-1:0] x_dur_hi_reg;

  // Outputs
  reg                                   stamp_pop_reg;
  reg                                   cmd_done_valid_reg;
  reg  [               `BW_INSTR_W-1:0] cmd_done_instr_reg;
  reg  [                 `BW_CMD_W-1:0] cmd_done_result_reg;
  reg                                   overflow_reg;
  reg  [               `BW_PHASE_W-1:0] phase_value_reg;
  reg  [                   COUNT_W-1:0] phase_count_reg;
  reg                                   ind_cfg_valid_reg;
  reg  [               `BW_INSTR_W-1:0] ind_cfg_instr_reg;
  reg  [            `BW_INTERVAL_W-1:0] ind_cfg_interval_reg;

  // FIFO counts are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              FIFO_COUNT_W-1:0] in_count;
  wire [              FIFO_COUNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                                  in_ready;
  wire                                  in_valid;
  wire [                 `BW_TOK_W-1:0] in_data;
  wire                                  out_ready;

  wire [                 `BW_TOK_W-1:0] hold_data;
  wire [           NUM_INSTRUMENTS-1:0] held;
  wire                                  hold_full;
  wire [                    USED_W-1:0] used;
  wire [                    USED_W-1:0] high;

  wire                                  fire_valid;
  wire [               `BW_INSTR_W-1:0] fire_instr;
  wire [NUM_INSTRUMENTS*`BW_TIME_W-1:0] end_flat;
  wire [           NUM_INSTRUMENTS-1:0] live;
  wire [           NUM_INSTRUMENTS-1:0] fire_mask;

  wire [                     EXT_W-1:0] ext_rdata;
  wire [               `BW_PRICE_W-1:0] ref_rdata;
  wire                                  ext_we;
  wire                                  ref_we;

  // Table indexes, which drop instrument bits that a smaller build does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               `BW_INSTR_W-1:0] in_instr;
  wire [                     IDX_W-1:0] in_index;
  wire [                     IDX_W-1:0] a_index;
  wire [                     IDX_W-1:0] b_index;
  wire [                     IDX_W-1:0] rp_index;
  wire [                     IDX_W-1:0] select_index;
  wire [                     IDX_W-1:0] notice_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Select stage
  wire                                  a_go;
  wire                                  sel_done;
  wire                                  sel_draw;
  wire                                  sel_fire;
  wire                                  sel_rp;
  wire                                  sel_in;
  wire                                  a_valid;
  wire [               `BW_INSTR_W-1:0] a_instr;
  wire [                 `BW_TOK_W-1:0] a_token;
  wire [                `BW_TIME_W-1:0] in_end;
  wire [                `BW_TIME_W-1:0] in_stamp;
  wire [                `BW_TIME_W-1:0] rp_end;
  wire [                `BW_TIME_W-1:0] rp_stamp;
  wire                                  in_hi_gt;
  wire                                  in_hi_eq;
  wire                                  in_lo_ge;
  wire                                  rp_hi_gt;
  wire                                  rp_hi_eq;
  wire                                  rp_lo_ge;

  // Execute stage controls
  reg                                   d_op_push;
  reg  [                  `BW_OP_W-1:0] d_op;
  reg                                   d_phase_we;
  reg  [               `BW_PHASE_W-1:0] d_phase;
  reg                                   d_end_we;
  reg                                   d_count_clear;
  reg                                   d_collar_we;
  reg  [                `BW_TICK_W-1:0] d_collar_lo;
  reg  [                `BW_TICK_W-1:0] d_collar_hi;
  reg                                   d_configured;
  reg                                   d_ext_we;
  reg                                   d_ref_we;
  reg                                   d_replay_req;
  reg                                   d_stamp_pop;
  reg                                   d_cmd_done;
  reg  [                 `BW_CMD_W-1:0] d_cmd_result;
  reg                                   d_append;
  reg                                   d_overflow;
  reg                                   d_pop;
  reg                                   d_stop;
  reg                                   d_retain;
  reg                                   d_fire;
  reg                                   d_draw;
  reg                                   d_draw_done;
  reg                                   d_finish_queued;
  reg  [                `BW_TIME_W-1:0] d_aux;

  wire                                  b_exec;
  wire                                  b_free;
  wire                                  b_cmd_block;
  wire                                  b_may_retain;
  wire [               `BW_PHASE_W-1:0] b_phase;
  wire                                  b_held;
  wire                                  b_live;
  wire                                  b_pending;
  wire                                  b_bound;
  wire                                  b_waits;
  wire [                `BW_TIME_W-1:0] b_stamp;
  wire                                  b_stamp_hi_gt;
  wire                                  b_stamp_hi_eq;
  wire                                  b_stamp_lo_ge;
  wire [               `BW_INSTR_W-1:0] finish_instr;
  wire [                     IDX_W-1:0] finish_index;
  wire                                  finish_valid;
  wire                                  b_ge_end;
  wire [                `BW_TIME_W-1:0] b_end;
  wire [                   COUNT_W-1:0] b_count;

  wire                                  notice_done;
  wire [               `BW_INSTR_W-1:0] notice_instr;
  wire [                           1:0] notice_kind;
  // A done notice uses only its flags, instrument and new collar
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                `BW_TIME_W-1:0] notice_aux;
  wire [                           7:0] notice_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                                  done_cand_valid;
  wire [               `BW_INSTR_W-1:0] done_cand_instr;
  wire [                           1:0] done_cand_kind;
  wire [           NUM_INSTRUMENTS-1:0] replay_request;
  wire                                  rp_active;
  wire                                  rp_cand_valid;
  wire [               `BW_INSTR_W-1:0] rp_instr;
  wire                                  hold_read_valid;
  wire                                  hold_read_next;
  wire                                  draw_end_we;
  wire [               `BW_INSTR_W-1:0] draw_end_instr;
  wire [                `BW_TIME_W-1:0] draw_end_value;
  wire                                  draw_done_valid;
  wire [               `BW_INSTR_W-1:0] draw_done_instr;
  wire [                    LFSR_W-1:0] b_lfsr;
  wire                                  hold_pop_last;

  // Build record ops from the token, with the raw fields in rejects
  /* verilator lint_off UNUSEDSIGNAL */
  // A record op needs only some of the token's fields
  function [`BW_OP_W-1:0] record_op;
    input [`BW_TOK_W-1:0] tok;
    input [`BW_OPCODE_W-1:0] code;
    input [`BW_REASON_W-1:0] reason;
    reg [`BW_TIME_W-1:0] raw_aux;
    reg [15:0] raw_instr;
    begin
      raw_instr                  = tok[`BW_TOK_INSTR_RAW];
      raw_aux                    = {`BW_TIME_W{1'b0}};
      raw_aux[`BW_AUX_INSTR_RAW] = raw_instr;
      raw_aux[`BW_AUX_KIND_RAW]  = tok[`BW_TOK_KIND_RAW];
      record_op                  = {`BW_OP_W{1'b0}};
      record_op[`BW_OP_CODE]     = code;
      record_op[`BW_OP_INSTR]    = tok[`BW_TOK_INSTR];
      record_op[`BW_OP_SESSION]  = tok[`BW_TOK_SESSION];
      record_op[`BW_OP_SIDE]     = tok[`BW_TOK_SIDE];
      record_op[`BW_OP_OTYPE]    = tok[`BW_TOK_OTYPE];
      record_op[`BW_OP_PLACE]    = tok[`BW_TOK_PLACE];
      record_op[`BW_OP_TICK]     = tok[`BW_TOK_TICK];
      record_op[`BW_OP_SEQ]      = tok[`BW_TOK_SEQ];
      record_op[`BW_OP_COID]     = tok[`BW_TOK_COID];
      record_op[`BW_OP_PRICE]    = tok[`BW_TOK_PRICE];
      record_op[`BW_OP_QTY]      = tok[`BW_TOK_QTY];
      record_op[`BW_OP_DISP]     = tok[`BW_TOK_DISP];
      record_op[`BW_OP_CHANNEL]  = tok[`BW_TOK_CHANNEL];
      record_op[`BW_OP_KIND]     = tok[`BW_TOK_KIND];
      if (code == `BW_OP_REJECT) begin
        record_op[`BW_OP_REASON] = reason;
        record_op[`BW_OP_INSTR]  = raw_instr[`BW_INSTR_W-1:0];
        record_op[`BW_OP_SIDE]   = tok[`BW_TOK_SIDE_RAW];
        record_op[`BW_OP_OTYPE]  = tok[`BW_TOK_OTYPE_RAW];
        record_op[`BW_OP_AUX]    = raw_aux;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [`BW_OP_W-1:0] state_op;
    input [`BW_INSTR_W-1:0] instr;
    input [`BW_PHASE_W-1:0] phase;
    input [COUNT_W-1:0] count;
    input [`BW_TIME_W-1:0] end_time;
    begin
      state_op               = {`BW_OP_W{1'b0}};
      state_op[`BW_OP_CODE]  = `BW_OP_STATE;
      state_op[`BW_OP_INSTR] = instr;
      state_op[`BW_OP_PHASE] = phase;
      state_op[`BW_OP_FLAGS] = count;
      state_op[`BW_OP_AUX]   = end_time;
    end
  endfunction

  // Take tokens
  bw_fifo #(
      .WIDTH  (`BW_TOK_W),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(FIFO_COUNT_W)
  ) u_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_tok_valid && accept_reg),
      .s_ready(in_ready),
      .s_data (s_tok_data),
      .m_valid(in_valid),
      .m_ready(sel_in),
      .m_data (in_data),
      .count  (in_count)
  );

  assign s_tok_ready = in_ready && accept_reg;

  always @(posedge clk) begin
    if (!rst_n) accept_reg <= 1'b0;
    else accept_reg <= 1'b1;
  end

  // Look at the token at the execute stage
  wire [`BW_KIND_W-1:0] b_kind = b_token_reg[`BW_TOK_KIND];
  wire b_is_cmd = b_token_reg[`BW_TOK_IS_CMD];
  wire b_book_kind = b_kind == `BW_KIND_ADD || b_kind == `BW_KIND_CANCEL ||
      b_kind == `BW_KIND_MODIFY;
  wire b_must_wait = b_phase == `BW_PHASE_UNCROSS || b_pending || (!b_replay_reg && b_held);
  wire [`BW_CMD_W-1:0] b_cmd = b_token_reg[`BW_TOK_CMD];

  // Cut instruments down to table indexes
  assign in_instr = in_data[`BW_TOK_INSTR];
  assign in_index = in_instr[IDX_W-1:0];
  assign a_index = a_instr[IDX_W-1:0];
  assign b_index = b_instr_reg[IDX_W-1:0];
  assign rp_index = rp_instr[IDX_W-1:0];
  assign select_index = phase_select[IDX_W-1:0];
  assign notice_index = notice_instr[IDX_W-1:0];

  // Pick the next event. A command at the execute stage may write the tables, and a record at or
  // past its end may stay a second cycle to fire first, so nothing is picked behind either.
  assign b_cmd_block = b_valid_reg && b_kind_reg == EV_TOKEN && b_is_cmd;
  assign b_may_retain = b_valid_reg && b_kind_reg == EV_TOKEN && !b_is_cmd && b_book_kind &&
      b_token_reg[`BW_TOK_REASON] == `BW_RSN_NONE && b_ge_end;
  assign a_go = (!b_valid_reg || out_ready) && !b_may_retain && !b_cmd_block && !b_waits;

  assign sel_done = a_go && done_cand_valid;
  assign sel_draw = a_go && !done_cand_valid && draw_done_valid;
  assign sel_fire = a_go && !done_cand_valid && !draw_done_valid && fire_valid;
  assign sel_rp = a_go && !done_cand_valid && !draw_done_valid && !fire_valid &&
      rp_cand_valid && (!in_valid || favor_replay_reg);
  assign sel_in = a_go && !done_cand_valid && !draw_done_valid && !fire_valid && in_valid &&
      !(rp_cand_valid && favor_replay_reg);
  assign a_valid = sel_done || sel_draw || sel_fire || sel_rp || sel_in;

  assign a_instr = sel_done ? done_cand_instr : sel_draw ? draw_done_instr :
      sel_fire ? fire_instr : sel_rp ? rp_instr : in_data[`BW_TOK_INSTR];
  assign a_token = sel_rp ? hold_data : in_data;

  // Compare both token sources with their ends before the pick, which keeps the pick off this path
  assign in_end = end_reg[in_index];
  assign in_stamp = in_data[`BW_TOK_STAMP];
  assign in_hi_gt = in_stamp[`BW_TIME_W-1:HALF_W] > in_end[`BW_TIME_W-1:HALF_W];
  assign in_hi_eq = in_stamp[`BW_TIME_W-1:HALF_W] == in_end[`BW_TIME_W-1:HALF_W];
  assign in_lo_ge = in_stamp[HALF_W-1:0] >= in_end[HALF_W-1:0];

  assign rp_end = end_reg[rp_index];
  assign rp_stamp = hold_data[`BW_TOK_STAMP];
  assign rp_hi_gt = rp_stamp[`BW_TIME_W-1:HALF_W] > rp_end[`BW_TIME_W-1:HALF_W];
  assign rp_hi_eq = rp_stamp[`BW_TIME_W-1:HALF_W] == rp_end[`BW_TIME_W-1:HALF_W];
  assign rp_lo_ge = rp_stamp[HALF_W-1:0] >= rp_end[HALF_W-1:0];

  // Read the instrument tables, which only a command at the execute stage writes
  assign ext_we = b_exec && d_ext_we;
  assign ref_we = b_exec && d_ref_we;

  bw_ram_sp #(
      .DEPTH (NUM_INSTRUMENTS),
      .WIDTH (EXT_W),
      .ADDR_W(IDX_W)
  ) u_ext (
      .clk(clk),
      .en(a_valid || ext_we),
      .we(ext_we),
      .addr(ext_we ? b_index : a_index),
      .wdata({
        cfg_random_window, cfg_collar_hi, cfg_collar_lo, cfg_ext_max, cfg_ext_step, cfg_ext_duration
      }),
      .rdata(ext_rdata)
  );

  bw_ram_sp #(
      .DEPTH (NUM_INSTRUMENTS),
      .WIDTH (`BW_PRICE_W),
      .ADDR_W(IDX_W)
  ) u_ref (
      .clk  (clk),
      .en   (a_valid || ref_we),
      .we   (ref_we),
      .addr (ref_we ? b_index : a_index),
      .wdata(cfg_ref_price),
      .rdata(ref_rdata)
  );

  // Load the execute stage
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg      <= 1'b0;
      b_kind_reg       <= EV_DONE;
      b_replay_reg     <= 1'b0;
      b_instr_reg      <= {`BW_INSTR_W{1'b0}};
      b_token_reg      <= {`BW_TOK_W{1'b0}};
      b_done_kind_reg  <= DONE_PLAIN;
      b_hi_gt_reg      <= 1'b0;
      b_hi_eq_reg      <= 1'b0;
      b_lo_ge_reg      <= 1'b0;
      favor_replay_reg <= 1'b0;
    end else begin
      if (b_free) begin
        b_valid_reg     <= a_valid;
        b_kind_reg      <= sel_done ? EV_DONE : sel_draw ? EV_DRAW : sel_fire ? EV_FIRE : EV_TOKEN;
        b_replay_reg    <= sel_rp;
        b_instr_reg     <= a_instr;
        b_token_reg     <= a_token;
        b_done_kind_reg <= done_cand_kind;
        b_hi_gt_reg     <= sel_rp ? rp_hi_gt : in_hi_gt;
        b_hi_eq_reg     <= sel_rp ? rp_hi_eq : in_hi_eq;
        b_lo_ge_reg     <= sel_rp ? rp_lo_ge : in_lo_ge;
      end else if (b_waits) begin
        b_hi_gt_reg <= b_stamp_hi_gt;
        b_hi_eq_reg <= b_stamp_hi_eq;
        b_lo_ge_reg <= b_stamp_lo_ge;
      end
      if (sel_rp) favor_replay_reg <= 1'b0;
      else if (sel_in) favor_replay_reg <= 1'b1;
    end
  end

  // Decide what the event does
  assign b_phase = phase_reg[b_index];
  assign b_held = held[b_index];
  assign b_live = b_phase == `BW_PHASE_CALL || b_phase == `BW_PHASE_EXTENSION;
  assign b_pending = draw_pending_reg[b_index];
  assign b_lfsr = lfsr_reg[b_index];
  assign b_ge_end = b_hi_gt_reg || (b_hi_eq_reg && b_lo_ge_reg);
  assign b_end = end_reg[b_index];
  assign b_count = count_reg[b_index];
  assign b_exec = b_valid_reg && out_ready;
  assign b_free = !b_valid_reg || (b_exec && !d_retain);

  // A new record or command of an instrument whose draw is under way waits here, comparing its
  // stamp with the end each cycle, so it sees the drawn end once the draw is published. It must
  // not go to the hold list, which may be full.
  assign b_bound = b_is_cmd || (b_token_reg[`BW_TOK_REASON] == `BW_RSN_NONE && b_book_kind);
  assign b_waits = b_valid_reg && b_kind_reg == EV_TOKEN && !b_replay_reg && b_bound && b_pending;
  assign b_stamp = b_token_reg[`BW_TOK_STAMP];
  assign b_stamp_hi_gt = b_stamp[`BW_TIME_W-1:HALF_W] > b_end[`BW_TIME_W-1:HALF_W];
  assign b_stamp_hi_eq = b_stamp[`BW_TIME_W-1:HALF_W] == b_end[`BW_TIME_W-1:HALF_W];
  assign b_stamp_lo_ge = b_stamp[HALF_W-1:0] >= b_end[HALF_W-1:0];

  // Publish finished draws as events of their own, or from the queue while a token waits
  assign finish_valid = b_exec && (d_draw_done || d_finish_queued);
  assign finish_instr = d_finish_queued ? draw_done_instr : b_instr_reg;
  assign finish_index = finish_instr[IDX_W-1:0];

  always @(*) begin
    d_op_push       = 1'b0;
    d_op            = {`BW_OP_W{1'b0}};
    d_phase_we      = 1'b0;
    d_phase         = b_phase;
    d_end_we        = 1'b0;
    d_count_clear   = 1'b0;
    d_collar_we     = 1'b0;
    d_collar_lo     = cfg_collar_lo;
    d_collar_hi     = cfg_collar_hi;
    d_configured    = 1'b0;
    d_ext_we        = 1'b0;
    d_ref_we        = 1'b0;
    d_replay_req    = 1'b0;
    d_stamp_pop     = 1'b0;
    d_cmd_done      = 1'b0;
    d_cmd_result    = `BW_CMDRES_OK;
    d_append        = 1'b0;
    d_overflow      = 1'b0;
    d_pop           = 1'b0;
    d_stop          = 1'b0;
    d_retain        = 1'b0;
    d_fire          = 1'b0;
    d_draw          = 1'b0;
    d_draw_done     = 1'b0;
    d_finish_queued = 1'b0;
    d_aux           = {`BW_TIME_W{1'b0}};

    if (b_valid_reg)
      case (b_kind_reg)
        // Fire an end found by the comparators if it still stands
        EV_FIRE: begin
          if (b_live && !b_held && !b_pending) d_fire = 1'b1;
        end

        // Publish a drawn end
        EV_DRAW: begin
          d_draw_done = 1'b1;
          d_op_push = 1'b1;
          d_op = state_op(finish_instr, phase_reg[finish_index], count_reg[finish_index],
                          end_reg[finish_index]);
        end

        // Finish an uncross or a purge
        EV_DONE: begin
          d_phase_we   = 1'b1;
          d_op_push    = 1'b1;
          // Ask for no replay while this instrument's list is replaying. That replay drains
          // the list, and a second request would start it again once it ends.
          d_replay_req = b_held && !(rp_active && rp_instr == b_instr_reg);
          case (b_done_kind_reg)
            DONE_PURGE: begin
              d_phase    = `BW_PHASE_CLOSED;
              d_op       = state_op(b_instr_reg, `BW_PHASE_CLOSED, b_count, {`BW_TIME_W{1'b0}});
              d_cmd_done = 1'b1;
            end
            DONE_EXTEND: begin
              d_phase = `BW_PHASE_EXTENSION;
              d_op    = state_op(b_instr_reg, `BW_PHASE_EXTENSION, b_count, b_end);
            end
            default: begin
              d_phase = `BW_PHASE_HANDED_OFF;
              d_op    = state_op(b_instr_reg, `BW_PHASE_HANDED_OFF, b_count, {`BW_TIME_W{1'b0}});
            end
          endcase
        end

        // Records and commands
        default: begin
          if (b_waits) begin
            d_retain = 1'b1;
            if (draw_done_valid) begin
              d_finish_queued = 1'b1;
              d_op_push = 1'b1;
              d_op = state_op(
                finish_instr,
                phase_reg[finish_index],
                count_reg[finish_index],
                end_reg[finish_index]
              );
            end
          end else if (!b_is_cmd) begin
            d_stamp_pop = !b_replay_reg;
            if (b_token_reg[`BW_TOK_REASON] != `BW_RSN_NONE) begin
              d_op_push = 1'b1;
              d_op = record_op(b_token_reg, `BW_OP_REJECT, b_token_reg[`BW_TOK_REASON]);
            end else if (b_kind == `BW_KIND_RESYNC) begin
              d_op_push = 1'b1;
              d_op      = record_op(b_token_reg, `BW_OP_ACK, NO_REASON);
            end else if (!b_book_kind) begin
              d_op_push = 1'b1;
              d_op      = record_op(b_token_reg, `BW_OP_REJECT, `BW_RSN_KIND);
              d_pop     = b_replay_reg;
            end else if (b_must_wait) begin
              if (b_replay_reg) begin
                d_stop = 1'b1;
              end else if (hold_full) begin
                d_op_push  = 1'b1;
                d_op       = record_op(b_token_reg, `BW_OP_REJECT, `BW_RSN_HOLD_FULL);
                d_overflow = 1'b1;
              end else begin
                d_append = 1'b1;
              end
            end else if (!b_live) begin
              d_op_push = 1'b1;
              d_op      = record_op(b_token_reg, `BW_OP_REJECT, `BW_RSN_INSTR_STATE);
              d_pop     = b_replay_reg;
            end else if (b_ge_end) begin
              // Fire first and look at the record again next cycle, when it will be held
              d_fire      = 1'b1;
              d_retain    = 1'b1;
              d_stamp_pop = 1'b0;
            end else begin
              d_op_push = 1'b1;
              d_op = record_op(
                b_token_reg,
                b_kind == `BW_KIND_ADD ? `BW_OP_ADD :
                               b_kind == `BW_KIND_CANCEL ? `BW_OP_CANCEL : `BW_OP_MODIFY,
                NO_REASON
              );
              d_pop = b_replay_reg;
            end
          end else if (b_must_wait) begin
            if (b_replay_reg) d_stop = 1'b1;
            else d_append = 1'b1;
          end else begin
            d_pop        = b_replay_reg;
            d_cmd_done   = 1'b1;
            d_cmd_result = `BW_CMDRES_BAD_STATE;
            case (b_cmd)
              `BW_CMD_CONFIGURE: begin
                if (b_phase == `BW_PHASE_CLOSED) begin
                  d_ext_we     = 1'b1;
                  d_collar_we  = 1'b1;
                  d_configured = 1'b1;
                  d_cmd_result = `BW_CMDRES_OK;
                end
              end
              `BW_CMD_OPEN: begin
                if (b_phase == `BW_PHASE_CLOSED) begin
                  if (!configured_reg[b_index] ||
                    b_token_reg[`BW_TOK_CMD_RES] != `BW_CMDRES_OK) begin
                    d_cmd_result = `BW_CMDRES_BAD_CONFIG;
                  end else begin
                    d_ref_we      = 1'b1;
                    d_collar_we   = 1'b1;
                    d_collar_lo   = ext_rdata[EXT_LO_LSB+:`BW_TICK_W];
                    d_collar_hi   = ext_rdata[EXT_HI_LSB+:`BW_TICK_W];
                    d_end_we      = 1'b1;
                    d_count_clear = 1'b1;
                    d_phase_we    = 1'b1;
                    d_phase       = `BW_PHASE_CALL;
                    d_op_push     = 1'b1;
                    d_op          = state_op(b_instr_reg, `BW_PHASE_CALL, {COUNT_W{1'b0}}, cfg_end);
                    d_cmd_result  = `BW_CMDRES_OK;
                  end
                end else if (b_phase == `BW_PHASE_HANDED_OFF) begin
                  d_end_we      = 1'b1;
                  d_count_clear = 1'b1;
                  d_phase_we    = 1'b1;
                  d_phase       = `BW_PHASE_CALL;
                  d_op_push     = 1'b1;
                  d_op          = state_op(b_instr_reg, `BW_PHASE_CALL, {COUNT_W{1'b0}}, cfg_end);
                  d_cmd_result  = `BW_CMDRES_OK;
                end
              end
              `BW_CMD_CLOSE: begin
                if (b_live || b_phase == `BW_PHASE_HANDED_OFF) begin
                  d_phase_we = 1'b1;
                  d_phase = `BW_PHASE_CLOSING;
                  d_op_push = 1'b1;
                  d_op = state_op(b_instr_reg, `BW_PHASE_CLOSING, b_count, {`BW_TIME_W{1'b0}});
                  d_cmd_done = 1'b0;
                end
              end
              default: begin
                d_cmd_result = `BW_CMDRES_BAD_STATE;
              end
            endcase
          end
        end
      endcase

    // Draw a random end in place of the first uncross of a scheduled end
    if (d_fire && undrawn_reg[b_index]) begin
      d_draw = 1'b1;
    end else if (d_fire) begin
      d_aux                    = {`BW_TIME_W{1'b0}};
      d_aux[`BW_AUX_COLLAR_LO] = collar_lo_reg[b_index];
      d_aux[`BW_AUX_COLLAR_HI] = collar_hi_reg[b_index];
      d_aux[`BW_AUX_EXT_COUNT] = b_count;
      d_aux[`BW_AUX_EXT_MAX]   = ext_rdata[EXT_MAX_LSB+:COUNT_W];
      d_aux[`BW_AUX_EXT_STEP]  = ext_rdata[EXT_STEP_LSB+:`BW_TICK_W];
      d_op_push                = 1'b1;
      d_op                     = {`BW_OP_W{1'b0}};
      d_op[`BW_OP_CODE]        = `BW_OP_UNCROSS;
      d_op[`BW_OP_INSTR]       = b_instr_reg;
      d_op[`BW_OP_PRICE]       = ref_rdata;
      d_op[`BW_OP_AUX]         = d_aux;
      d_phase_we               = 1'b1;
      d_phase                  = `BW_PHASE_UNCROSS;
    end
  end

  // Take commit notices of done ops
  assign notice_done = commit_valid && commit_data[`BW_COMMIT_CODE] == `BW_OP_DONE;
  assign notice_instr = commit_data[`BW_COMMIT_INSTR];
  assign notice_aux = commit_data[`BW_COMMIT_AUX];
  assign notice_flags = commit_data[`BW_COMMIT_FLAGS];
  assign notice_kind = notice_flags[`BW_DONE_PURGE] ? DONE_PURGE :
      notice_flags[`BW_DONE_EXTEND] ? DONE_EXTEND : DONE_PLAIN;

  // Update per-instrument state
  genvar g;
  generate
    for (g = 0; g < NUM_INSTRUMENTS; g = g + 1) begin : g_instr
      wire exec_here = b_exec && b_instr_reg == g;
      wire finish_here = finish_valid && finish_instr == g;
      wire extend_here = notice_done && notice_instr == g && notice_kind == DONE_EXTEND;

      always @(posedge clk) begin
        if (!rst_n) begin
          phase_reg[g]        <= `BW_PHASE_CLOSED;
          end_reg[g]          <= {`BW_TIME_W{1'b0}};
          count_reg[g]        <= {COUNT_W{1'b0}};
          collar_lo_reg[g]    <= {`BW_TICK_W{1'b0}};
          collar_hi_reg[g]    <= {`BW_TICK_W{1'b0}};
          lfsr_reg[g]         <= LFSR_RESET;
          configured_reg[g]   <= 1'b0;
          draw_pending_reg[g] <= 1'b0;
          undrawn_reg[g]      <= 1'b0;
        end else begin
          if (exec_here && d_phase_we) phase_reg[g] <= d_phase;

          if (exec_here && d_end_we) end_reg[g] <= cfg_end;
          else if (draw_end_we && draw_end_instr == g) end_reg[g] <= draw_end_value;
          else if (x_valid_reg && x_instr_reg == g)
            end_reg[g] <= {
              x_end_hi_reg + x_dur_hi_reg + {{(HALF_W - 1) {1'b0}}, x_lo_reg[HALF_W]},
              x_lo_reg[HALF_W-1:0]
            };

          if (exec_here && d_count_clear) count_reg[g] <= {COUNT_W{1'b0}};
          else if (extend_here) count_reg[g] <= notice_aux[`BW_AUX_EXT_COUNT];

          if (exec_here && d_collar_we) begin
            collar_lo_reg[g] <= d_collar_lo;
            collar_hi_reg[g] <= d_collar_hi;
          end else if (extend_here) begin
            collar_lo_reg[g] <= notice_aux[`BW_AUX_COLLAR_LO];
            collar_hi_reg[g] <= notice_aux[`BW_AUX_COLLAR_HI];
          end

          if (exec_here && d_configured) configured_reg[g] <= 1'b1;

          // Load the LFSR at a configure and step it once per draw
          if (exec_here && d_configured)
            lfsr_reg[g] <= (cfg_random_seed == {LFSR_W{1'b0}}) ? LFSR_RESET : cfg_random_seed;
          else if (finish_here)
            lfsr_reg[g] <= (lfsr_reg[g] >> 1) ^ (lfsr_reg[g][0] ? LFSR_MASK : {LFSR_W{1'b0}});

          // Draw once for each scheduled end of an instrument with a random window
          if (exec_here && d_end_we) undrawn_reg[g] <= ext_rdata[EXT_WINDOW_LSB+:`BW_WINDOW_W] != 0;
          else if (exec_here && d_draw) undrawn_reg[g] <= 1'b0;

          if (exec_here && d_draw) draw_pending_reg[g] <= 1'b1;
          else if (finish_here) draw_pending_reg[g] <= 1'b0;
        end
      end

      assign replay_request[g] = (exec_here && d_replay_req) || (finish_here && held[g]);
      assign end_flat[g*`BW_TIME_W+:`BW_TIME_W] = end_reg[g];
      assign instr_open[g] = phase_reg[g] == `BW_PHASE_CALL || phase_reg[g] == `BW_PHASE_EXTENSION;
      assign live[g] = instr_open[g] && !held[g] && !draw_pending_reg[g];
      assign fire_mask[g] = (sel_fire && fire_instr == g) || (b_valid_reg && b_instr_reg == g);
      assign instr_closed[g] = phase_reg[g] == `BW_PHASE_CLOSED;
    end
  endgenerate

  // Queue done notices
  bw_ctl_done #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_done (
      .clk         (clk),
      .rst_n       (rst_n),
      .notice_valid(notice_done),
      .notice_instr(notice_instr),
      .notice_kind (notice_kind),
      .take        (sel_done),
      .cand_valid  (done_cand_valid),
      .cand_instr  (done_cand_instr),
      .cand_kind   (done_cand_kind)
  );

  // Add the extension duration while the uncross runs. Nothing compares the end in that phase,
  // and an extension then finds it ready.
  always @(posedge clk) begin
    if (!rst_n) begin
      x_valid_reg  <= 1'b0;
      x_instr_reg  <= {`BW_INSTR_W{1'b0}};
      x_lo_reg     <= {(HALF_W + 1) {1'b0}};
      x_end_hi_reg <= {HALF_W{1'b0}};
      x_dur_hi_reg <= {HALF_W{1'b0}};
    end else begin
      x_valid_reg  <= b_exec && d_fire && !d_draw;
      x_instr_reg  <= b_instr_reg;
      x_lo_reg     <= {1'b0, b_end[HALF_W-1:0]} + {1'b0, ext_rdata[EXT_DUR_LSB+:HALF_W]};
      x_end_hi_reg <= b_end[`BW_TIME_W-1:HALF_W];
      x_dur_hi_reg <= ext_rdata[EXT_DUR_LSB+HALF_W+:HALF_W];
    end
  end

  // Replay held lists
  bw_ctl_replay #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_replay (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (replay_request),
      .held      (held),
      .port_busy (b_valid_reg && b_kind_reg == EV_TOKEN && !b_replay_reg),
      .take      (sel_rp),
      .pop       (b_exec && b_replay_reg && d_pop),
      .stop      (b_exec && b_replay_reg && d_stop),
      .pop_last  (hold_pop_last),
      .active    (rp_active),
      .cand_valid(rp_cand_valid),
      .instr     (rp_instr),
      .read_valid(hold_read_valid),
      .read_next (hold_read_next)
  );

  bw_ctl_hold #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .HOLD_DEPTH     (HOLD_DEPTH),
      .USED_W         (USED_W)
  ) u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .append_valid (b_exec && d_append),
      .append_is_cmd(b_is_cmd),
      .append_instr (b_instr_reg),
      .append_data  (b_token_reg),
      .pop_valid    (b_exec && d_pop),
      .read_valid   (hold_read_valid),
      .read_next    (hold_read_next),
      .replay_instr (rp_instr),
      .read_data    (hold_data),
      .pop_last     (hold_pop_last),
      .nonempty     (held),
      .full         (hold_full),
      .used         (used),
      .high         (high)
  );

  bw_ctl_ends #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_ends (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_of_day      (time_of_day),
      .stamp_front_valid(stamp_front_valid),
      .stamp_front      (stamp_front),
      .end_flat         (end_flat),
      .live             (live),
      .mask             (fire_mask),
      .fire_valid       (fire_valid),
      .fire_instr       (fire_instr)
  );

  bw_ctl_draw #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_draw (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (b_exec && d_draw),
      .start_instr (b_instr_reg),
      .start_window(ext_rdata[EXT_WINDOW_LSB+:`BW_WINDOW_W]),
      .start_lfsr  (b_lfsr),
      .end_flat    (end_flat),
      .end_we      (draw_end_we),
      .end_instr   (draw_end_instr),
      .end_value   (draw_end_value),
      .done_valid  (draw_done_valid),
      .done_ready  (sel_draw || (b_exec && d_finish_queued)),
      .done_instr  (draw_done_instr)
  );

  // Send ops
  bw_fifo #(
      .WIDTH  (`BW_OP_W),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(FIFO_COUNT_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(b_exec && d_op_push),
      .s_ready(out_ready),
      .s_data (d_op),
      .m_valid(m_op_valid),
      .m_ready(m_op_ready),
      .m_data (m_op_data),
      .count  (out_count)
  );



  // Register the outputs. The stamp front then trails by a cycle, which can only delay an end.
  always @(posedge clk) begin
    if (!rst_n) begin
      stamp_pop_reg        <= 1'b0;
      cmd_done_valid_reg   <= 1'b0;
      cmd_done_instr_reg   <= {`BW_INSTR_W{1'b0}};
      cmd_done_result_reg  <= `BW_CMDRES_OK;
      overflow_reg         <= 1'b0;
      phase_value_reg      <= `BW_PHASE_CLOSED;
      phase_count_reg      <= {COUNT_W{1'b0}};
      ind_cfg_valid_reg    <= 1'b0;
      ind_cfg_instr_reg    <= {`BW_INSTR_W{1'b0}};
      ind_cfg_interval_reg <= {`BW_INTERVAL_W{1'b0}};
    end else begin
      stamp_pop_reg        <= b_exec && d_stamp_pop;
      cmd_done_valid_reg   <= b_exec && d_cmd_done;
      cmd_done_instr_reg   <= b_instr_reg;
      cmd_done_result_reg  <= d_cmd_result;
      overflow_reg         <= b_exec && d_overflow;
      phase_value_reg      <= phase_reg[select_index];
      phase_count_reg      <= count_reg[select_index];
      ind_cfg_valid_reg    <= b_exec && d_configured;
      ind_cfg_instr_reg    <= b_instr_reg;
      ind_cfg_interval_reg <= cfg_ind_interval;
    end
  end

  assign stamp_pop           = stamp_pop_reg;
  assign cmd_done_valid      = cmd_done_valid_reg;
  assign cmd_done_instrument = cmd_done_instr_reg;
  assign cmd_done_result     = cmd_done_result_reg;
  assign hold_overflow       = overflow_reg;
  assign hold_used           = used;
  assign hold_high           = high;
  assign phase_value         = phase_value_reg;
  assign phase_ext_count     = phase_count_reg;
  assign ind_cfg_valid       = ind_cfg_valid_reg;
  assign ind_cfg_instrument  = ind_cfg_instr_reg;
  assign ind_cfg_interval    = ind_cfg_interval_reg;

  // Reference prices as they are written, for the indicative figures
  assign ind_ref_valid       = ref_we;
  assign ind_ref_instrument  = b_instr_reg;
  assign ind_ref_price       = cfg_ref_price;

endmodule
