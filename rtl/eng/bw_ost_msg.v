// Egress message and commit notice of one op

`include "bw_defs.vh"

module bw_ost_msg (
    // The op bus carries fields that only other ops use
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `BW_OP_W-1:0] op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `BW_REASON_W-1:0] reason,
    input  wire [`BW_SESSION_W-1:0] order_session,
    input  wire [   `BW_COID_W-1:0] order_coid,
    input  wire [  `BW_INSTR_W-1:0] order_instr,
    input  wire                     order_side,
    input  wire                     order_otype,
    input  wire [  `BW_PRICE_W-1:0] order_price,
    input  wire [    `BW_QTY_W-1:0] order_remaining,
    input  wire [    `BW_QTY_W-1:0] order_displayed,
    input  wire [    `BW_QTY_W-1:0] amount,
    input  wire                     complete,
    input  wire                     kept,
    input  wire                     epoch_match,
    output reg                      msg_valid,
    output reg  [    `BW_MSG_W-1:0] msg,
    output reg                      notice_valid,
    output reg  [ `BW_COMMIT_W-1:0] notice
);

  localparam integer BYTE_W = 8;
  localparam integer HALF_W = 16;
  localparam integer VALUE_LSB = 128;
  localparam integer COLLAR_HI_LSB = 16;
  localparam integer SIDE_LSB = 24;
  localparam integer WORD_W = 32;
  localparam integer CAND_TICK_LSB = 32;

  wire [`BW_OPCODE_W-1:0] code = op[`BW_OP_CODE];
  wire [`BW_INSTR_W-1:0] instr = op[`BW_OP_INSTR];
  wire [`BW_KIND_W-1:0] kind = op[`BW_OP_KIND];
  wire [63:0] aux = op[`BW_OP_AUX];
  wire [`BW_CHANNEL_W-1:0] order_channel = {1'b0, order_session};
  wire [`BW_SUM_W-1:0] imbalance = aux[`BW_AUX_IND_IMB];
  wire [7:0] flags = op[`BW_OP_FLAGS];

  // An iceberg shows less than it holds; its last export message gives the displayed quantity
  wire iceberg = (order_displayed != {`BW_QTY_W{1'b0}}) && (order_displayed < order_remaining);
  wire export_second = !flags[`BW_EXPORT_FIRST] && iceberg;

  // A CO or IO order leaves at hand-off as one purge cancel on its own session
  wire expire = flags[`BW_EXPORT_EXPIRE];
  wire [`BW_PRICE_W-1:0] order_limit = (order_otype == `BW_OTYPE_MARKET) ? {`BW_PRICE_W{1'b0}} : order_price;

  // Zero-extend the narrow fields
  function [BYTE_W-1:0] side_byte;
    input side;
    input otype;
    begin
      side_byte = {6'd0, otype, side};
    end
  endfunction

  function [HALF_W-1:0] instr_half;
    input [`BW_INSTR_W-1:0] value;
    begin
      instr_half = {{(HALF_W - `BW_INSTR_W) {1'b0}}, value};
    end
  endfunction

  // Place the op fields in the message image
  always @(*) begin
    msg = {`BW_MSG_W{1'b0}};
    msg_valid = 1'b1;
    msg[`BW_MSG_INSTR] = instr_half(instr);
    msg[`BW_MSG_CHANNEL] = {3'd0, op[`BW_OP_CHANNEL]};
    case (code)
      `BW_OP_ADD, `BW_OP_CANCEL, `BW_OP_MODIFY: begin
        if (reason != `BW_RSN_NONE) begin
          msg[`BW_MSG_TYPE] = `BW_MSG_REJECT;
          msg[`BW_MSG_CODE] = reason;
          msg[`BW_MSG_SIDE] = side_byte(op[`BW_OP_SIDE], op[`BW_OP_OTYPE]);
          msg[`BW_MSG_WORD] = op[`BW_OP_SEQ];
          msg[`BW_MSG_COID] = op[`BW_OP_COID];
          msg[`BW_MSG_TAIL] = {56'd0, 5'd0, kind};
        end else begin
          msg[`BW_MSG_TYPE] = `BW_MSG_ACK;
          msg[`BW_MSG_CODE] = {5'd0, kind};
          msg[`BW_MSG_WORD] = op[`BW_OP_SEQ];
          msg[`BW_MSG_COID] = op[`BW_OP_COID];
          if (code != `BW_OP_CANCEL) begin
            msg[`BW_MSG_SIDE] = side_byte(op[`BW_OP_SIDE], op[`BW_OP_OTYPE]);
            msg[`BW_MSG_TAIL_LO] = op[`BW_OP_QTY];
            msg[`BW_MSG_KEPT] = (code == `BW_OP_MODIFY) && kept;
          end else begin
            msg[`BW_MSG_TAIL_LO] = amount;
          end
        end
      end
      `BW_OP_REJECT: begin
        msg[`BW_MSG_TYPE]  = `BW_MSG_REJECT;
        msg[`BW_MSG_CODE]  = op[`BW_OP_REASON];
        msg[`BW_MSG_SIDE]  = side_byte(op[`BW_OP_SIDE], op[`BW_OP_OTYPE]);
        msg[`BW_MSG_INSTR] = aux[`BW_AUX_INSTR_RAW];
        msg[`BW_MSG_WORD]  = op[`BW_OP_SEQ];
        msg[`BW_MSG_COID]  = op[`BW_OP_COID];
        msg[`BW_MSG_TAIL]  = {56'd0, aux[`BW_AUX_KIND_RAW]};
      end
      `BW_OP_ACK: begin
        msg[`BW_MSG_TYPE]  = `BW_MSG_ACK;
        msg[`BW_MSG_CODE]  = {5'd0, kind};
        msg[`BW_MSG_INSTR] = 16'd0;
        msg[`BW_MSG_WORD]  = op[`BW_OP_SEQ];
      end
      `BW_OP_STATE: begin
        msg[`BW_MSG_TYPE] = `BW_MSG_STATE;
        msg[`BW_MSG_CHANNEL] = {3'd0, `BW_CHAN_MARKET_DATA};
        msg[`BW_MSG_CODE] = {5'd0, op[`BW_OP_PHASE]};
        msg[`BW_MSG_WORD] = {24'd0, op[`BW_OP_FLAGS]};
        msg[`BW_MSG_COID] = aux;
        msg[`BW_MSG_STATE_KIND] = {6'd0, op[`BW_OP_AUCTION_KIND]};
      end
      `BW_OP_AUCTION: begin
        msg[`BW_MSG_TYPE] = `BW_MSG_AUCTION;
        msg[`BW_MSG_CHANNEL] = {3'd0, `BW_CHAN_MARKET_DATA};
        msg[`BW_MSG_CODE] = op[`BW_OP_FLAGS];
        msg[`BW_MSG_WORD] = {21'd0, op[`BW_OP_TICK]};
        msg[`BW_MSG_COID] = {16'd0, op[`BW_OP_VOLUME]};
        msg[`BW_MSG_TAIL] = op[`BW_OP_PRICE];
      end
      `BW_OP_EXTENSION: begin
        msg[`BW_MSG_TYPE] = `BW_MSG_EXTENSION;
        msg[`BW_MSG_CHANNEL] = {3'd0, `BW_CHAN_MARKET_DATA};
        msg[`BW_MSG_CODE] = {6'd0, aux[`BW_AUX_BEYOND], aux[`BW_AUX_BREACH_HIGH]};
        msg[`BW_MSG_WORD] = {24'd0, aux[`BW_AUX_EXT_COUNT]};
        msg[VALUE_LSB+:`BW_TICK_W] = aux[`BW_AUX_COLLAR_LO];
        msg[VALUE_LSB+COLLAR_HI_LSB+:`BW_TICK_W] = aux[`BW_AUX_COLLAR_HI];
        msg[VALUE_LSB+CAND_TICK_LSB+:`BW_TICK_W] = aux[`BW_AUX_CAND_TICK];
        msg[`BW_MSG_TAIL] = op[`BW_OP_PRICE];
      end
      `BW_OP_FILL: begin
        msg[`BW_MSG_TYPE] = `BW_MSG_EXEC;
        msg[`BW_MSG_CHANNEL] = {3'd0, order_channel};
        msg[`BW_MSG_CODE] = {7'd0, complete};
        msg[`BW_MSG_SIDE] = side_byte(order_side, order_otype);
        msg[`BW_MSG_INSTR] = instr_half(order_instr);
        msg[`BW_MSG_WORD] = amount;
        msg[`BW_MSG_COID] = order_coid;
        msg[`BW_MSG_TAIL] = op[`BW_OP_PRICE];
      end
      `BW_OP_PURGE: begin
        msg[`BW_MSG_TYPE] = `BW_MSG_PURGE;
        msg[`BW_MSG_CHANNEL] = {3'd0, order_channel};
        msg[`BW_MSG_CODE] = `BW_PURGE_CODE_CLOSE;
        msg[`BW_MSG_SIDE] = side_byte(order_side, order_otype);
        msg[`BW_MSG_INSTR] = instr_half(order_instr);
        msg[`BW_MSG_WORD] = amount;
        msg[`BW_MSG_COID] = order_coid;
        msg[`BW_MSG_TAIL] = order_limit;
      end
      `BW_OP_EXPORT: begin
        if (expire) begin
          msg[`BW_MSG_TYPE] = `BW_MSG_PURGE;
          msg[`BW_MSG_CHANNEL] = {3'd0, order_channel};
          msg[`BW_MSG_CODE] = `BW_PURGE_CODE_EXPIRE;
          msg[`BW_MSG_SIDE] = side_byte(order_side, order_otype);
          msg[`BW_MSG_INSTR] = instr_half(order_instr);
          msg[`BW_MSG_WORD] = amount;
          msg[`BW_MSG_COID] = order_coid;
          msg[`BW_MSG_TAIL] = order_limit;
        end else begin
          msg[`BW_MSG_TYPE] = `BW_MSG_RESIDUAL;
          msg[`BW_MSG_CHANNEL] = {3'd0, `BW_CHAN_RESIDUAL};
          msg[`BW_MSG_SIDE] = side_byte(order_side, order_otype);
          msg[SIDE_LSB+`BW_RES_ICEBERG] = iceberg;
          msg[`BW_MSG_INSTR] = instr_half(order_instr);
          msg[`BW_MSG_RES_SESSION] = {4'd0, order_session};
          msg[`BW_MSG_COID] = order_coid;
          if (export_second) begin
            msg[`BW_MSG_CODE] = `BW_RES_CODE_DISPLAY;
            msg[`BW_MSG_WORD] = order_displayed;
            msg[`BW_MSG_TAIL_LO] = order_remaining;
          end else begin
            msg[`BW_MSG_CODE] = `BW_RES_CODE_ORDER;
            msg[`BW_MSG_WORD] = order_remaining;
            msg[`BW_MSG_TAIL] = order_limit;
          end
        end
      end
      `BW_OP_INDICATIVE: begin
        msg_valid = epoch_match && !flags[`BW_IND_SYNC];
        msg[`BW_MSG_TYPE] = `BW_MSG_INDICATIVE;
        msg[`BW_MSG_CHANNEL] = {3'd0, `BW_CHAN_MARKET_DATA};
        msg[`BW_MSG_CODE] = flags;
        msg[`BW_MSG_IND_VERSION] = aux[`BW_AUX_IND_VERSION];
        msg[`BW_MSG_IND_IMB_LO] = imbalance[WORD_W-1:0];
        msg[`BW_MSG_IND_VOLUME] = op[`BW_OP_VOLUME];
        msg[`BW_MSG_IND_IMB_HI] = imbalance[`BW_SUM_W-1:WORD_W];
        msg[`BW_MSG_TAIL] = op[`BW_OP_PRICE];
      end
      default: msg_valid = 1'b0;
    endcase
  end

  // Copy the op into the commit notice
  always @(*) begin
    notice = {`BW_COMMIT_W{1'b0}};
    notice[`BW_COMMIT_CODE] = code;
    notice[`BW_COMMIT_INSTR] = instr;
    notice[`BW_COMMIT_PHASE] = op[`BW_OP_PHASE];
    notice[`BW_COMMIT_FLAGS] = op[`BW_OP_FLAGS];
    notice[`BW_COMMIT_AUX] = aux;
    notice[`BW_COMMIT_PRICE] = op[`BW_OP_PRICE];
    case (code)
      `BW_OP_UNCROSS, `BW_OP_STATE, `BW_OP_AUCTION, `BW_OP_EXTENSION, `BW_OP_FENCE, `BW_OP_DONE:
      notice_valid = 1'b1;
      default: notice_valid = 1'b0;
    endcase
  end

endmodule
