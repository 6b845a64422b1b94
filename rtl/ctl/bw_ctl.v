// Phase control

`include "bw_defs.vh"

module bw_ctl #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer HOLD_DEPTH      = 256
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [        `BW_TIME_W-1:0] time_of_day,
    input  wire                          s_tok_valid,
    output wire                          s_tok_ready,
    input  wire [         `BW_TOK_W-1:0] s_tok_data,
    input  wire                          stamp_front_valid,
    input  wire [        `BW_TIME_W-1:0] stamp_front,
    output wire                          stamp_pop,
    output wire                          m_op_valid,
    input  wire                          m_op_ready,
    output wire [          `BW_OP_W-1:0] m_op_data,
    output wire                          m_uncross_valid,
    input  wire                          m_uncross_ready,
    output wire [          `BW_OP_W-1:0] m_uncross_data,
    output wire                          end_waiting,
    output wire                          record_next,
    input  wire                          commit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only done notices matter here
    input  wire [      `BW_COMMIT_W-1:0] commit_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [   NUM_INSTRUMENTS-1:0] instr_closed,
    output wire [   NUM_INSTRUMENTS-1:0] instr_open,
    input  wire [       `BW_PRICE_W-1:0] cfg_ref_price,
    input  wire [        `BW_TICK_W-1:0] cfg_collar_lo,
    input  wire [        `BW_TICK_W-1:0] cfg_collar_hi,
    input  wire [        `BW_TICK_W-1:0] cfg_ext_step,
    input  wire [                   7:0] cfg_ext_max,
    input  wire [        `BW_TIME_W-1:0] cfg_ext_duration,
    input  wire [        `BW_TIME_W-1:0] cfg_end,
    input  wire [      `BW_WINDOW_W-1:0] cfg_random_window,
    input  wire [        `BW_LFSR_W-1:0] cfg_random_seed,
    input  wire [    `BW_INTERVAL_W-1:0] cfg_ind_interval,
    input  wire [`BW_AUCTION_KIND_W-1:0] cfg_auction_kind,
    output wire                          ind_cfg_valid,
    output wire [       `BW_INSTR_W-1:0] ind_cfg_instrument,
    output wire [    `BW_INTERVAL_W-1:0] ind_cfg_interval,
    output wire                          ind_ref_valid,
    output wire [       `BW_INSTR_W-1:0] ind_ref_instrument,
    output wire [       `BW_PRICE_W-1:0] ind_ref_price,
    /* verilator lint_off UNUSEDSIGNAL */
    // A smaller build reads only the low bits
    input  wire [       `BW_INSTR_W-1:0] phase_select,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [       `BW_PHASE_W-1:0] phase_value,
    output wire [                   7:0] phase_ext_count,
    output wire [`BW_AUCTION_KIND_W-1:0] phase_kind,
    output wire                          cmd_done_valid,
    output wire [       `BW_INSTR_W-1:0] cmd_done_instrument,
    output wire [         `BW_CMD_W-1:0] cmd_done_result,
    output wire [                   8:0] hold_used,
    output wire [                   8:0] hold_high,
    output wire                          hold_overflow
);

  localparam integer COUNT_W = 8;
  localparam integer USED_W = 9;
  localparam integer LFSR_W = `BW_LFSR_W;

  // Extension table word
  localparam integer EXT_DUR_LSB = 0;
  localparam integer EXT_STEP_LSB = EXT_DUR_LSB + `BW_TIME_W;
  localparam integer EXT_MAX_LSB = EXT_STEP_LSB + `BW_TICK_W;
  localparam integer EXT_LO_LSB = EXT_MAX_LSB + COUNT_W;
  localparam integer EXT_HI_LSB = EXT_LO_LSB + `BW_TICK_W;
  localparam integer EXT_WINDOW_LSB = EXT_HI_LSB + `BW_TICK_W;
  localparam integer EXT_W = EXT_WINDOW_LSB + `BW_WINDOW_W;
  localparam integer IDX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;

  // Fired end and token events at the execute stage
  localparam [1:0] EV_FIRE = 2'd2;
  localparam [1:0] EV_TOKEN = 2'd3;

  localparam [1:0] DONE_PLAIN = 2'd0;
  localparam [1:0] DONE_EXTEND = 2'd1;
  localparam [1:0] DONE_PURGE = 2'd2;

  localparam integer FIFO_DEPTH = 2;
  localparam integer FIFO_COUNT_W = 2;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = 3;

  reg                                   accept_reg;

  // FIFO counts are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              FIFO_COUNT_W-1:0] in_count;
  wire [               OUT_COUNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                                  in_ready;
  wire                                  in_valid;
  wire [                 `BW_TOK_W-1:0] in_data;
  wire                                  exec_ready;
  wire                                  op_room;

  wire [                 `BW_TOK_W-1:0] hold_data;
  wire [           NUM_INSTRUMENTS-1:0] held;
  wire                                  hold_full;
  wire [                    USED_W-1:0] used;
  wire [                    USED_W-1:0] high;

  wire                                  fire_valid;
  wire [               `BW_INSTR_W-1:0] fire_instr;
  wire                                  time_reached;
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
  wire                                  sel_done;
  wire                                  sel_draw;
  wire                                  sel_fire;
  wire                                  sel_rp;
  wire                                  sel_in;
  wire                                  a_valid;
  wire [               `BW_INSTR_W-1:0] a_instr;
  wire [                `BW_TIME_W-1:0] in_end;
  wire [                `BW_TIME_W-1:0] rp_end;

  // Execute stage controls
  wire                                  d_op_push;
  wire [                  `BW_OP_W-1:0] d_op;
  wire                                  d_phase_we;
  wire [               `BW_PHASE_W-1:0] d_phase;
  wire                                  d_end_we;
  wire                                  d_kind_we;
  wire                                  d_count_clear;
  wire                                  d_collar_we;
  wire [                `BW_TICK_W-1:0] d_collar_lo;
  wire [                `BW_TICK_W-1:0] d_collar_hi;
  wire                                  d_configured;
  wire                                  d_ext_we;
  wire                                  d_ref_we;
  wire                                  d_replay_req;
  wire                                  d_append;
  wire                                  d_pop;
  wire                                  d_stop;
  wire                                  d_retain;
  wire                                  d_fire;
  wire                                  d_draw;
  wire                                  d_draw_done;
  wire                                  d_finish_queued;

  wire                                  b_exec;
  wire                                  b_valid;
  wire [                           1:0] b_event;
  wire                                  b_replay;
  wire [               `BW_INSTR_W-1:0] b_instr;
  wire [                 `BW_TOK_W-1:0] b_token;
  wire [                           1:0] b_done_kind;
  wire [                `BW_KIND_W-1:0] b_kind;
  wire                                  b_is_cmd;
  wire [                 `BW_CMD_W-1:0] b_cmd;
  wire                                  b_book_kind;
  wire [               `BW_PHASE_W-1:0] b_phase;
  wire                                  b_held;
  wire                                  b_pending;
  wire                                  b_waits;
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
  wire                                  b_configured;
  wire                                  b_undrawn;
  wire [                `BW_TICK_W-1:0] b_collar_lo;
  wire [                `BW_TICK_W-1:0] b_collar_hi;
  wire [               `BW_PHASE_W-1:0] finish_phase;
  wire [                   COUNT_W-1:0] finish_count;
  wire [                `BW_TIME_W-1:0] finish_end;
  wire [        `BW_AUCTION_KIND_W-1:0] b_auction_kind;
  wire [        `BW_AUCTION_KIND_W-1:0] finish_auction_kind;
  wire                                  hold_pop_last;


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
  // Cut instruments down to table indexes
  assign in_instr = in_data[`BW_TOK_INSTR];
  assign in_index = in_instr[IDX_W-1:0];
  assign a_index = a_instr[IDX_W-1:0];
  assign b_index = b_instr[IDX_W-1:0];
  assign rp_index = rp_instr[IDX_W-1:0];
  assign select_index = phase_select[IDX_W-1:0];
  assign notice_index = notice_instr[IDX_W-1:0];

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

  // Decide what the event does
  assign b_held = held[b_index];
  // Publish finished draws as events of their own, or from the queue while a token waits
  assign finish_valid = b_exec && (d_draw_done || d_finish_queued);
  assign finish_instr = d_finish_queued ? draw_done_instr : b_instr;
  assign finish_index = finish_instr[IDX_W-1:0];

  // Pick the next event and load the execute stage
  bw_ctl_select u_select (
      .clk(clk),
      .rst_n(rst_n),
      .done_cand_valid(done_cand_valid),
      .done_cand_instr(done_cand_instr),
      .done_cand_kind(done_cand_kind),
      .draw_done_valid(draw_done_valid),
      .draw_done_instr(draw_done_instr),
      .fire_valid(fire_valid),
      .fire_instr(fire_instr),
      .rp_cand_valid(rp_cand_valid),
      .rp_instr(rp_instr),
      .hold_data(hold_data),
      .rp_end(rp_end),
      .in_valid(in_valid),
      .in_data(in_data),
      .in_end(in_end),
      .exec_ready(exec_ready),
      .op_room(op_room),
      .d_retain(d_retain),
      .b_pending(b_pending),
      .b_end(b_end),
      .sel_done(sel_done),
      .sel_draw(sel_draw),
      .sel_fire(sel_fire),
      .sel_rp(sel_rp),
      .sel_in(sel_in),
      .a_valid(a_valid),
      .a_instr(a_instr),
      .b_valid(b_valid),
      .b_event(b_event),
      .b_replay(b_replay),
      .b_instr(b_instr),
      .b_token(b_token),
      .b_done_kind(b_done_kind),
      .b_kind(b_kind),
      .b_is_cmd(b_is_cmd),
      .b_cmd(b_cmd),
      .b_book_kind(b_book_kind),
      .b_ge_end(b_ge_end),
      .b_waits(b_waits),
      .b_exec(b_exec),
      .token_new(record_next)
  );

  // Decide what the event does at the execute stage
  bw_ctl_exec #(
      .COUNT_W(COUNT_W)
  ) u_exec (
      .clk(clk),
      .rst_n(rst_n),
      .b_exec(b_exec),
      .b_valid(b_valid),
      .b_event(b_event),
      .b_replay(b_replay),
      .b_instr(b_instr),
      .b_token(b_token),
      .b_done_kind(b_done_kind),
      .b_kind(b_kind),
      .b_is_cmd(b_is_cmd),
      .b_cmd(b_cmd),
      .b_book_kind(b_book_kind),
      .b_waits(b_waits),
      .b_ge_end(b_ge_end),
      .b_phase(b_phase),
      .b_held(b_held),
      .b_pending(b_pending),
      .b_end(b_end),
      .b_count(b_count),
      .b_configured(b_configured),
      .b_undrawn(b_undrawn),
      .b_collar_lo(b_collar_lo),
      .b_collar_hi(b_collar_hi),
      .ext_collar_lo(ext_rdata[EXT_LO_LSB+:`BW_TICK_W]),
      .ext_collar_hi(ext_rdata[EXT_HI_LSB+:`BW_TICK_W]),
      .ext_max(ext_rdata[EXT_MAX_LSB+:COUNT_W]),
      .ext_step(ext_rdata[EXT_STEP_LSB+:`BW_TICK_W]),
      .ref_price(ref_rdata),
      .b_auction_kind(b_auction_kind),
      .draw_done_valid(draw_done_valid),
      .finish_instr(finish_instr),
      .finish_phase(finish_phase),
      .finish_count(finish_count),
      .finish_end(finish_end),
      .finish_auction_kind(finish_auction_kind),
      .rp_active(rp_active),
      .rp_instr(rp_instr),
      .hold_full(hold_full),
      .cfg_end(cfg_end),
      .cfg_ind_interval(cfg_ind_interval),
      .cfg_collar_lo(cfg_collar_lo),
      .cfg_collar_hi(cfg_collar_hi),
      .cfg_auction_kind(cfg_auction_kind),
      .d_op_push(d_op_push),
      .d_op(d_op),
      .d_phase_we(d_phase_we),
      .d_phase(d_phase),
      .d_end_we(d_end_we),
      .d_kind_we(d_kind_we),
      .d_count_clear(d_count_clear),
      .d_collar_we(d_collar_we),
      .d_collar_lo(d_collar_lo),
      .d_collar_hi(d_collar_hi),
      .d_configured(d_configured),
      .d_ext_we(d_ext_we),
      .d_ref_we(d_ref_we),
      .d_replay_req(d_replay_req),
      .d_append(d_append),
      .d_pop(d_pop),
      .d_stop(d_stop),
      .d_retain(d_retain),
      .d_fire(d_fire),
      .d_draw(d_draw),
      .d_draw_done(d_draw_done),
      .d_finish_queued(d_finish_queued),
      .stamp_pop(stamp_pop),
      .cmd_done_valid(cmd_done_valid),
      .cmd_done_instrument(cmd_done_instrument),
      .cmd_done_result(cmd_done_result),
      .hold_overflow(hold_overflow),
      .ind_cfg_valid(ind_cfg_valid),
      .ind_cfg_instrument(ind_cfg_instrument),
      .ind_cfg_interval(ind_cfg_interval)
  );

  // Take commit notices of done ops
  assign notice_done = commit_valid && commit_data[`BW_COMMIT_CODE] == `BW_OP_DONE;
  assign notice_instr = commit_data[`BW_COMMIT_INSTR];
  assign notice_aux = commit_data[`BW_COMMIT_AUX];
  assign notice_flags = commit_data[`BW_COMMIT_FLAGS];
  assign notice_kind = notice_flags[`BW_DONE_PURGE] ? DONE_PURGE :
      notice_flags[`BW_DONE_EXTEND] ? DONE_EXTEND : DONE_PLAIN;

  // Keep the phase, end and draw state of every instrument
  bw_ctl_phase #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .COUNT_W(COUNT_W),
      .IDX_W(IDX_W)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .b_valid(b_valid),
      .b_exec(b_exec),
      .b_instr(b_instr),
      .d_phase_we(d_phase_we),
      .d_phase(d_phase),
      .d_end_we(d_end_we),
      .d_kind_we(d_kind_we),
      .d_count_clear(d_count_clear),
      .d_collar_we(d_collar_we),
      .d_collar_lo(d_collar_lo),
      .d_collar_hi(d_collar_hi),
      .d_configured(d_configured),
      .d_fire(d_fire),
      .d_draw(d_draw),
      .replay_req(d_replay_req),
      .cfg_end(cfg_end),
      .cfg_auction_kind(cfg_auction_kind),
      .cfg_random_seed(cfg_random_seed),
      .ext_window(ext_rdata[EXT_WINDOW_LSB+:`BW_WINDOW_W]),
      .ext_duration(ext_rdata[EXT_DUR_LSB+:`BW_TIME_W]),
      .draw_end_we(draw_end_we),
      .draw_end_instr(draw_end_instr),
      .draw_end_value(draw_end_value),
      .finish_valid(finish_valid),
      .finish_instr(finish_instr),
      .extend_valid(notice_done && notice_kind == DONE_EXTEND),
      .extend_instr(notice_instr),
      .extend_count(notice_aux[`BW_AUX_EXT_COUNT]),
      .extend_collar_lo(notice_aux[`BW_AUX_COLLAR_LO]),
      .extend_collar_hi(notice_aux[`BW_AUX_COLLAR_HI]),
      .held(held),
      .sel_fire(sel_fire),
      .fire_instr(fire_instr),
      .replay_request(replay_request),
      .end_flat(end_flat),
      .live(live),
      .fire_mask(fire_mask),
      .instr_open(instr_open),
      .instr_closed(instr_closed),
      .in_index(in_index),
      .rp_index(rp_index),
      .b_index(b_index),
      .finish_index(finish_index),
      .select_index(select_index),
      .in_end(in_end),
      .rp_end(rp_end),
      .b_phase(b_phase),
      .b_end(b_end),
      .b_count(b_count),
      .b_lfsr(b_lfsr),
      .b_pending(b_pending),
      .b_configured(b_configured),
      .b_undrawn(b_undrawn),
      .b_collar_lo(b_collar_lo),
      .b_collar_hi(b_collar_hi),
      .finish_phase(finish_phase),
      .finish_count(finish_count),
      .finish_end(finish_end),
      .phase_value(phase_value),
      .phase_ext_count(phase_ext_count),
      .b_auction_kind(b_auction_kind),
      .finish_auction_kind(finish_auction_kind),
      .phase_kind(phase_kind)
  );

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

  // Replay held lists
  bw_ctl_replay #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_replay (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (replay_request),
      .held      (held),
      .port_busy (b_valid && b_event == EV_TOKEN && !b_replay),
      .take      (sel_rp),
      .pop       (b_exec && b_replay && d_pop),
      .stop      (b_exec && b_replay && d_stop),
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
      .append_instr (b_instr),
      .append_data  (b_token),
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
      .fire_instr       (fire_instr),
      .time_reached     (time_reached)
  );

  bw_ctl_draw #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_draw (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (b_exec && d_draw),
      .start_instr (b_instr),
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

  // Send ops, with UNCROSS ops in a lane of their own
  bw_ctl_send #(
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_send (
      .clk            (clk),
      .rst_n          (rst_n),
      .b_fire_event   (b_event == EV_FIRE),
      .b_may_fire     (b_event == EV_TOKEN && b_ge_end),
      .push_valid     (b_exec && d_op_push),
      .push_data      (d_op),
      .exec_ready     (exec_ready),
      .op_room        (op_room),
      .m_op_valid     (m_op_valid),
      .m_op_ready     (m_op_ready),
      .m_op_data      (m_op_data),
      .m_uncross_valid(m_uncross_valid),
      .m_uncross_ready(m_uncross_ready),
      .m_uncross_data (m_uncross_data),
      .time_reached   (time_reached),
      .end_waiting    (end_waiting),
      .count          (out_count)
  );

  assign hold_used          = used;
  assign hold_high          = high;

  // Reference prices as they are written, for the indicative figures
  assign ind_ref_valid      = ref_we;
  assign ind_ref_instrument = b_instr;
  assign ind_ref_price      = cfg_ref_price;

endmodule
