// Phase control execute decisions

`include "bw_defs.vh"

module bw_ctl_exec #(
    parameter integer COUNT_W = 8
) (
    input wire clk,
    input wire rst_n,

    // Event at the execute stage
    input wire                   b_exec,
    input wire                   b_valid,
    input wire [            1:0] b_event,
    input wire                   b_replay,
    input wire [`BW_INSTR_W-1:0] b_instr,
    input wire [  `BW_TOK_W-1:0] b_token,
    input wire [            1:0] b_done_kind,
    input wire [ `BW_KIND_W-1:0] b_kind,
    input wire                   b_is_cmd,
    input wire [  `BW_CMD_W-1:0] b_cmd,
    input wire                   b_book_kind,
    input wire                   b_waits,
    input wire                   b_ge_end,

    // Its instrument
    input wire [       `BW_PHASE_W-1:0] b_phase,
    input wire                          b_held,
    input wire                          b_pending,
    input wire [        `BW_TIME_W-1:0] b_end,
    input wire [           COUNT_W-1:0] b_count,
    input wire                          b_configured,
    input wire                          b_undrawn,
    input wire [        `BW_TICK_W-1:0] b_collar_lo,
    input wire [        `BW_TICK_W-1:0] b_collar_hi,
    input wire [        `BW_TICK_W-1:0] ext_collar_lo,
    input wire [        `BW_TICK_W-1:0] ext_collar_hi,
    input wire [           COUNT_W-1:0] ext_max,
    input wire [        `BW_TICK_W-1:0] ext_step,
    input wire [       `BW_PRICE_W-1:0] ref_price,
    input wire [`BW_AUCTION_KIND_W-1:0] b_auction_kind,

    // Finished draw and replay
    input wire                          draw_done_valid,
    input wire [       `BW_INSTR_W-1:0] finish_instr,
    input wire [       `BW_PHASE_W-1:0] finish_phase,
    input wire [           COUNT_W-1:0] finish_count,
    input wire [        `BW_TIME_W-1:0] finish_end,
    input wire [`BW_AUCTION_KIND_W-1:0] finish_auction_kind,
    input wire                          rp_active,
    input wire [       `BW_INSTR_W-1:0] rp_instr,
    input wire                          hold_full,

    // Staged settings
    input wire [`BW_TIME_W-1:0] cfg_end,
    input wire [`BW_INTERVAL_W-1:0] cfg_ind_interval,
    input wire [`BW_TICK_W-1:0] cfg_collar_lo,
    input wire [`BW_TICK_W-1:0] cfg_collar_hi,
    input wire [`BW_AUCTION_KIND_W-1:0] cfg_auction_kind,

    output reg                   d_op_push,
    output reg [   `BW_OP_W-1:0] d_op,
    output reg                   d_phase_we,
    output reg [`BW_PHASE_W-1:0] d_phase,
    output reg                   d_end_we,
    output reg                   d_kind_we,
    output reg                   d_count_clear,
    output reg                   d_collar_we,
    output reg [ `BW_TICK_W-1:0] d_collar_lo,
    output reg [ `BW_TICK_W-1:0] d_collar_hi,
    output reg                   d_configured,
    output reg                   d_ext_we,
    output reg                   d_ref_we,
    output reg                   d_replay_req,
    output reg                   d_append,
    output reg                   d_pop,
    output reg                   d_stop,
    output reg                   d_retain,
    output reg                   d_fire,
    output reg                   d_draw,
    output reg                   d_draw_done,
    output reg                   d_finish_queued,

    // Registered results
    output wire                      stamp_pop,
    output wire                      cmd_done_valid,
    output wire [   `BW_INSTR_W-1:0] cmd_done_instrument,
    output wire [     `BW_CMD_W-1:0] cmd_done_result,
    output wire                      hold_overflow,
    output wire                      ind_cfg_valid,
    output wire [   `BW_INSTR_W-1:0] ind_cfg_instrument,
    output wire [`BW_INTERVAL_W-1:0] ind_cfg_interval
);

  // Events at the execute stage
  localparam [1:0] EV_DRAW = 2'd0;
  localparam [1:0] EV_DONE = 2'd1;
  localparam [1:0] EV_FIRE = 2'd2;

  localparam [1:0] DONE_EXTEND = 2'd1;
  localparam [1:0] DONE_PURGE = 2'd2;

  localparam [`BW_REASON_W-1:0] NO_REASON = `BW_RSN_NONE;

  reg d_stamp_pop;
  reg d_cmd_done;
  reg [`BW_CMD_W-1:0] d_cmd_result;
  reg d_overflow;
  reg [`BW_TIME_W-1:0] d_aux;

  reg stamp_pop_reg;
  reg cmd_done_valid_reg;
  reg [`BW_INSTR_W-1:0] cmd_done_instr_reg;
  reg [`BW_CMD_W-1:0] cmd_done_result_reg;
  reg overflow_reg;
  reg ind_cfg_valid_reg;
  reg [`BW_INSTR_W-1:0] ind_cfg_instr_reg;
  reg [`BW_INTERVAL_W-1:0] ind_cfg_interval_reg;

  wire b_live = b_phase == `BW_PHASE_CALL || b_phase == `BW_PHASE_EXTENSION;

  // A token waits while its instrument uncrosses or draws, and behind held records
  wire b_must_wait = b_phase == `BW_PHASE_UNCROSS || b_pending || (!b_replay && b_held);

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
      if (code == `BW_OP_ADD || code == `BW_OP_MODIFY) record_op[`BW_OP_CLASS] = tok[`BW_TOK_CLASS];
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
    input [`BW_AUCTION_KIND_W-1:0] auction_kind;
    begin
      state_op                      = {`BW_OP_W{1'b0}};
      state_op[`BW_OP_CODE]         = `BW_OP_STATE;
      state_op[`BW_OP_INSTR]        = instr;
      state_op[`BW_OP_PHASE]        = phase;
      state_op[`BW_OP_FLAGS]        = count;
      state_op[`BW_OP_AUX]          = end_time;
      state_op[`BW_OP_AUCTION_KIND] = auction_kind;
    end
  endfunction

  // Check the class of an add or modify against the auction kind and its place
  wire [ `BW_CLASS_W-1:0] b_class = b_token[`BW_TOK_CLASS];
  reg  [`BW_REASON_W-1:0] class_reason;

  always @(*) begin
    if (b_class == `BW_CLASS_CO && b_auction_kind != `BW_AUCTION_CLOSING) begin
      class_reason = `BW_RSN_CO_AUCTION;
    end else if (b_class == `BW_CLASS_IO && b_auction_kind == `BW_AUCTION_VOLATILITY) begin
      class_reason = `BW_RSN_IO_AUCTION;
    end else if (b_class == `BW_CLASS_IO && b_token[`BW_TOK_PLACE] != `BW_PLACE_IN_BAND) begin
      class_reason = `BW_RSN_IO_PLACE;
    end else begin
      class_reason = NO_REASON;
    end
  end

  always @(*) begin
    d_op_push       = 1'b0;
    d_op            = {`BW_OP_W{1'b0}};
    d_phase_we      = 1'b0;
    d_phase         = b_phase;
    d_end_we        = 1'b0;
    d_kind_we       = 1'b0;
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

    if (b_valid)
      case (b_event)
        // Fire an end found by the comparators if it still stands
        EV_FIRE: begin
          if (b_live && !b_held && !b_pending) d_fire = 1'b1;
        end

        // Publish a drawn end
        EV_DRAW: begin
          d_draw_done = 1'b1;
          d_op_push = 1'b1;
          d_op =
              state_op(finish_instr, finish_phase, finish_count, finish_end, finish_auction_kind);
        end

        // Finish an uncross or a purge
        EV_DONE: begin
          d_phase_we   = 1'b1;
          d_op_push    = 1'b1;
          // Ask for no replay while this instrument's list is replaying. That replay drains
          // the list, and a second request would start it again once it ends.
          d_replay_req = b_held && !(rp_active && rp_instr == b_instr);
          case (b_done_kind)
            DONE_PURGE: begin
              d_phase = `BW_PHASE_CLOSED;
              d_op =
                  state_op(b_instr, `BW_PHASE_CLOSED, b_count, {`BW_TIME_W{1'b0}}, b_auction_kind);
              d_cmd_done = 1'b1;
            end
            DONE_EXTEND: begin
              d_phase = `BW_PHASE_EXTENSION;
              d_op = state_op(b_instr, `BW_PHASE_EXTENSION, b_count, b_end, b_auction_kind);
            end
            default: begin
              d_phase = `BW_PHASE_HANDED_OFF;
              d_op = state_op(b_instr, `BW_PHASE_HANDED_OFF, b_count, {`BW_TIME_W{1'b0}},
                              b_auction_kind);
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
              d_op = state_op(finish_instr, finish_phase, finish_count, finish_end,
                              finish_auction_kind);
            end
          end else if (!b_is_cmd) begin
            d_stamp_pop = !b_replay;
            if (b_token[`BW_TOK_REASON] != `BW_RSN_NONE) begin
              d_op_push = 1'b1;
              d_op = record_op(b_token, `BW_OP_REJECT, b_token[`BW_TOK_REASON]);
            end else if (b_kind == `BW_KIND_RESYNC) begin
              d_op_push = 1'b1;
              d_op      = record_op(b_token, `BW_OP_ACK, NO_REASON);
            end else if (!b_book_kind) begin
              d_op_push = 1'b1;
              d_op      = record_op(b_token, `BW_OP_REJECT, `BW_RSN_KIND);
              d_pop     = b_replay;
            end else if (b_must_wait) begin
              if (b_replay) begin
                d_stop = 1'b1;
              end else if (hold_full) begin
                d_op_push  = 1'b1;
                d_op       = record_op(b_token, `BW_OP_REJECT, `BW_RSN_HOLD_FULL);
                d_overflow = 1'b1;
              end else begin
                d_append = 1'b1;
              end
            end else if (!b_live) begin
              d_op_push = 1'b1;
              d_op      = record_op(b_token, `BW_OP_REJECT, `BW_RSN_INSTR_STATE);
              d_pop     = b_replay;
            end else if (b_ge_end) begin
              // Fire first and look at the record again next cycle, when it will be held
              d_fire      = 1'b1;
              d_retain    = 1'b1;
              d_stamp_pop = 1'b0;
            end else if (class_reason != NO_REASON) begin
              d_op_push = 1'b1;
              d_op      = record_op(b_token, `BW_OP_REJECT, class_reason);
              d_pop     = b_replay;
            end else begin
              d_op_push = 1'b1;
              d_op = record_op(
                b_token,
                b_kind == `BW_KIND_ADD ? `BW_OP_ADD :
                               b_kind == `BW_KIND_CANCEL ? `BW_OP_CANCEL : `BW_OP_MODIFY,
                NO_REASON
              );
              d_pop = b_replay;
            end
          end else if (b_must_wait) begin
            if (b_replay) d_stop = 1'b1;
            else d_append = 1'b1;
          end else begin
            d_pop        = b_replay;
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
                  if (!b_configured || b_token[`BW_TOK_CMD_RES] != `BW_CMDRES_OK) begin
                    d_cmd_result = `BW_CMDRES_BAD_CONFIG;
                  end else begin
                    d_ref_we = 1'b1;
                    d_collar_we = 1'b1;
                    d_collar_lo = ext_collar_lo;
                    d_collar_hi = ext_collar_hi;
                    d_end_we = 1'b1;
                    d_kind_we = 1'b1;
                    d_count_clear = 1'b1;
                    d_phase_we = 1'b1;
                    d_phase = `BW_PHASE_CALL;
                    d_op_push = 1'b1;
                    d_op = state_op(b_instr, `BW_PHASE_CALL, {COUNT_W{1'b0}}, cfg_end,
                                    cfg_auction_kind);
                    d_cmd_result = `BW_CMDRES_OK;
                  end
                end else if (b_phase == `BW_PHASE_HANDED_OFF) begin
                  d_end_we = 1'b1;
                  d_kind_we = 1'b1;
                  d_count_clear = 1'b1;
                  d_phase_we = 1'b1;
                  d_phase = `BW_PHASE_CALL;
                  d_op_push = 1'b1;
                  d_op =
                      state_op(b_instr, `BW_PHASE_CALL, {COUNT_W{1'b0}}, cfg_end, cfg_auction_kind);
                  d_cmd_result = `BW_CMDRES_OK;
                end
              end
              `BW_CMD_CLOSE: begin
                if (b_live || b_phase == `BW_PHASE_HANDED_OFF) begin
                  d_phase_we = 1'b1;
                  d_phase = `BW_PHASE_CLOSING;
                  d_op_push = 1'b1;
                  d_op = state_op(b_instr, `BW_PHASE_CLOSING, b_count, {`BW_TIME_W{1'b0}},
                                  b_auction_kind);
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
    if (d_fire && b_undrawn) begin
      d_draw = 1'b1;
    end else if (d_fire) begin
      d_aux                    = {`BW_TIME_W{1'b0}};
      d_aux[`BW_AUX_COLLAR_LO] = b_collar_lo;
      d_aux[`BW_AUX_COLLAR_HI] = b_collar_hi;
      d_aux[`BW_AUX_EXT_COUNT] = b_count;
      d_aux[`BW_AUX_EXT_MAX]   = ext_max;
      d_aux[`BW_AUX_EXT_STEP]  = ext_step;
      d_op_push                = 1'b1;
      d_op                     = {`BW_OP_W{1'b0}};
      d_op[`BW_OP_CODE]        = `BW_OP_UNCROSS;
      d_op[`BW_OP_INSTR]       = b_instr;
      d_op[`BW_OP_PRICE]       = ref_price;
      d_op[`BW_OP_AUX]         = d_aux;
      d_phase_we               = 1'b1;
      d_phase                  = `BW_PHASE_UNCROSS;
    end
  end

  // Register the outputs. The stamp front then trails by a cycle, which can only delay an end.
  always @(posedge clk) begin
    if (!rst_n) begin
      stamp_pop_reg        <= 1'b0;
      cmd_done_valid_reg   <= 1'b0;
      cmd_done_instr_reg   <= {`BW_INSTR_W{1'b0}};
      cmd_done_result_reg  <= `BW_CMDRES_OK;
      overflow_reg         <= 1'b0;
      ind_cfg_valid_reg    <= 1'b0;
      ind_cfg_instr_reg    <= {`BW_INSTR_W{1'b0}};
      ind_cfg_interval_reg <= {`BW_INTERVAL_W{1'b0}};
    end else begin
      stamp_pop_reg        <= b_exec && d_stamp_pop;
      cmd_done_valid_reg   <= b_exec && d_cmd_done;
      cmd_done_instr_reg   <= b_instr;
      cmd_done_result_reg  <= d_cmd_result;
      overflow_reg         <= b_exec && d_overflow;
      ind_cfg_valid_reg    <= b_exec && d_configured;
      ind_cfg_instr_reg    <= b_instr;
      ind_cfg_interval_reg <= cfg_ind_interval;
    end
  end

  assign stamp_pop           = stamp_pop_reg;
  assign cmd_done_valid      = cmd_done_valid_reg;
  assign cmd_done_instrument = cmd_done_instr_reg;
  assign cmd_done_result     = cmd_done_result_reg;
  assign hold_overflow       = overflow_reg;
  assign ind_cfg_valid       = ind_cfg_valid_reg;
  assign ind_cfg_instrument  = ind_cfg_instr_reg;
  assign ind_cfg_interval    = ind_cfg_interval_reg;

endmodule
