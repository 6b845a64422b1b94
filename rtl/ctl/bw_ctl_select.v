// Phase control event select

`include "bw_defs.vh"

module bw_ctl_select (
    input wire clk,
    input wire rst_n,

    // Candidate events
    input wire                   done_cand_valid,
    input wire [`BW_INSTR_W-1:0] done_cand_instr,
    input wire [            1:0] done_cand_kind,
    input wire                   draw_done_valid,
    input wire [`BW_INSTR_W-1:0] draw_done_instr,
    input wire                   fire_valid,
    input wire [`BW_INSTR_W-1:0] fire_instr,
    input wire                   rp_cand_valid,
    input wire [`BW_INSTR_W-1:0] rp_instr,
    input wire [  `BW_TOK_W-1:0] hold_data,
    input wire [ `BW_TIME_W-1:0] rp_end,
    input wire                   in_valid,
    input wire [  `BW_TOK_W-1:0] in_data,
    input wire [ `BW_TIME_W-1:0] in_end,

    // Execute stage
    input  wire                   exec_ready,
    input  wire                   op_room,
    input  wire                   d_retain,
    input  wire                   b_pending,
    input  wire [ `BW_TIME_W-1:0] b_end,
    output wire                   sel_done,
    output wire                   sel_draw,
    output wire                   sel_fire,
    output wire                   sel_rp,
    output wire                   sel_in,
    output wire                   a_valid,
    output wire [`BW_INSTR_W-1:0] a_instr,
    output wire                   b_valid,
    output wire [            1:0] b_event,
    output wire                   b_replay,
    output wire [`BW_INSTR_W-1:0] b_instr,
    output wire [  `BW_TOK_W-1:0] b_token,
    output wire [            1:0] b_done_kind,
    output wire [ `BW_KIND_W-1:0] b_kind,
    output wire                   b_is_cmd,
    output wire [  `BW_CMD_W-1:0] b_cmd,
    output wire                   b_book_kind,
    output wire                   b_ge_end,
    output wire                   b_waits,
    output wire                   b_exec,
    output wire                   token_new
);

  localparam integer HALF_W = `BW_TIME_W / 2;

  // Events at the execute stage
  localparam [1:0] EV_DRAW = 2'd0;
  localparam [1:0] EV_DONE = 2'd1;
  localparam [1:0] EV_FIRE = 2'd2;
  localparam [1:0] EV_TOKEN = 2'd3;

  localparam [1:0] DONE_PLAIN = 2'd0;

  reg                   favor_replay_reg;
  reg                   b_valid_reg;
  reg [            1:0] b_kind_reg;
  reg                   b_replay_reg;
  reg [`BW_INSTR_W-1:0] b_instr_reg;
  reg [  `BW_TOK_W-1:0] b_token_reg;
  reg [            1:0] b_done_kind_reg;
  reg                   b_hi_gt_reg;
  reg                   b_hi_eq_reg;
  reg                   b_lo_ge_reg;
  reg                   token_new_reg;

  // Look at the token at the execute stage
  assign b_kind = b_token_reg[`BW_TOK_KIND];
  assign b_is_cmd = b_token_reg[`BW_TOK_IS_CMD];
  assign b_book_kind = b_kind == `BW_KIND_ADD || b_kind == `BW_KIND_CANCEL ||
      b_kind == `BW_KIND_MODIFY;
  assign b_cmd = b_token_reg[`BW_TOK_CMD];

  // Pick the next event. A command at the execute stage may write the tables, and a record at or
  // past its end may stay a second cycle to fire first, so nothing is picked behind either.
  wire b_cmd_block = b_valid_reg && b_kind_reg == EV_TOKEN && b_is_cmd;
  wire b_may_retain = b_valid_reg && b_kind_reg == EV_TOKEN && !b_is_cmd && b_book_kind &&
      b_token_reg[`BW_TOK_REASON] == `BW_RSN_NONE && b_ge_end;
  wire a_go = (!b_valid_reg || exec_ready) && !b_may_retain && !b_cmd_block && !b_waits;

  // Take an event that sends a queued op only while the op FIFO has room for it. A fired end
  // sends its UNCROSS op in a lane of its own, so it goes whenever the stage moves.
  wire a_queue = a_go && op_room;

  assign sel_done = a_queue && done_cand_valid;
  assign sel_draw = a_queue && !done_cand_valid && draw_done_valid;
  assign sel_fire = a_go && !done_cand_valid && !draw_done_valid && fire_valid;
  assign sel_rp = a_queue && !done_cand_valid && !draw_done_valid && !fire_valid &&
      rp_cand_valid && (!in_valid || favor_replay_reg);
  assign sel_in = a_queue && !done_cand_valid && !draw_done_valid && !fire_valid && in_valid &&
      !(rp_cand_valid && favor_replay_reg);
  assign a_valid = sel_done || sel_draw || sel_fire || sel_rp || sel_in;

  assign a_instr = sel_done ? done_cand_instr : sel_draw ? draw_done_instr :
      sel_fire ? fire_instr : sel_rp ? rp_instr : in_data[`BW_TOK_INSTR];
  wire [`BW_TOK_W-1:0] a_token = sel_rp ? hold_data : in_data;

  // Compare both token sources with their ends before the pick, which keeps the pick off this path
  wire [`BW_TIME_W-1:0] in_stamp = in_data[`BW_TOK_STAMP];
  wire in_hi_gt = in_stamp[`BW_TIME_W-1:HALF_W] > in_end[`BW_TIME_W-1:HALF_W];
  wire in_hi_eq = in_stamp[`BW_TIME_W-1:HALF_W] == in_end[`BW_TIME_W-1:HALF_W];
  wire in_lo_ge = in_stamp[HALF_W-1:0] >= in_end[HALF_W-1:0];

  wire [`BW_TIME_W-1:0] rp_stamp = hold_data[`BW_TOK_STAMP];
  wire rp_hi_gt = rp_stamp[`BW_TIME_W-1:HALF_W] > rp_end[`BW_TIME_W-1:HALF_W];
  wire rp_hi_eq = rp_stamp[`BW_TIME_W-1:HALF_W] == rp_end[`BW_TIME_W-1:HALF_W];
  wire rp_lo_ge = rp_stamp[HALF_W-1:0] >= rp_end[HALF_W-1:0];

  assign b_ge_end = b_hi_gt_reg || (b_hi_eq_reg && b_lo_ge_reg);
  assign b_exec   = b_valid_reg && exec_ready;
  wire b_free = !b_valid_reg || (b_exec && !d_retain);

  // A new record or command of an instrument whose draw is under way waits here, comparing its
  // stamp with the end each cycle, so it sees the drawn end once the draw is published. It must
  // not go to the hold list, which may be full.
  wire b_bound = b_is_cmd || (b_token_reg[`BW_TOK_REASON] == `BW_RSN_NONE && b_book_kind);
  assign b_waits = b_valid_reg && b_kind_reg == EV_TOKEN && !b_replay_reg && b_bound && b_pending;
  wire [`BW_TIME_W-1:0] b_stamp = b_token_reg[`BW_TOK_STAMP];
  wire b_stamp_hi_gt = b_stamp[`BW_TIME_W-1:HALF_W] > b_end[`BW_TIME_W-1:HALF_W];
  wire b_stamp_hi_eq = b_stamp[`BW_TIME_W-1:HALF_W] == b_end[`BW_TIME_W-1:HALF_W];
  wire b_stamp_lo_ge = b_stamp[HALF_W-1:0] >= b_end[HALF_W-1:0];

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
      token_new_reg    <= 1'b0;
    end else begin
      token_new_reg <= b_free && (sel_in || sel_rp);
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

  assign b_valid = b_valid_reg;
  assign b_event = b_kind_reg;
  assign b_replay = b_replay_reg;
  assign b_instr = b_instr_reg;
  assign b_token = b_token_reg;
  assign b_done_kind = b_done_kind_reg;

  // Mark the first cycle of a token at the execute stage, in which its op can enter the
  // op FIFO. The engine reads it to keep its op register free for that op.
  assign token_new = token_new_reg;

endmodule
