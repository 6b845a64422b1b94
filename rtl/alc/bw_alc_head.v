// Uncross decision head stage

`include "bw_defs.vh"

module bw_alc_head #(
    parameter integer JOB_W = 32
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    dec_valid,
    output wire                    dec_ready,
    input  wire [ `BW_INSTR_W-1:0] dec_instrument,
    input  wire [             1:0] dec_outcome,
    input  wire [  `BW_TICK_W-1:0] dec_tick,
    input  wire [   `BW_SUM_W-1:0] dec_volume,
    input  wire [   `BW_SUM_W-1:0] dec_extra,
    input  wire                    dec_io_side,
    input  wire                    dec_use_ref,
    input  wire [ `BW_PRICE_W-1:0] dec_ref_price,
    input  wire [`BW_HANDLE_W-1:0] dec_head,
    input  wire [            63:0] dec_aux,
    input  wire                    dec_beyond,
    input  wire                    job_room,
    output wire                    job_push,
    output wire [       JOB_W-1:0] job_data,
    output wire                    op_valid,
    input  wire                    op_ready,
    output reg  [    `BW_OP_W-1:0] op_data,
    input  wire                    walker_req_valid,
    output wire                    walker_req_ready,
    input  wire [`BW_HANDLE_W-1:0] walker_req_handle,
    input  wire                    ost_req_ready,
    output wire                    ost_req_valid,
    output wire [`BW_HANDLE_W-1:0] ost_req_handle,
    input  wire                    ost_rsp_valid,
    input  wire [ `BW_PRICE_W-1:0] ost_rsp_price,
    output wire                    walker_rsp_valid,
    output wire                    idle
);

  localparam integer OP_W = `BW_OP_W;
  localparam integer AUX_W = 64;
  localparam integer FLAGS_W = 8;
  localparam integer PENDING_W = 3;
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_PRICE = 2'd1;
  localparam [1:0] STATE_PRICE_WAIT = 2'd2;
  localparam [1:0] STATE_SEND = 2'd3;

  reg [1:0] state_reg;
  reg [`BW_INSTR_W-1:0] instrument_reg;
  reg [1:0] outcome_reg;
  reg [`BW_TICK_W-1:0] tick_reg;
  reg [`BW_SUM_W-1:0] volume_reg;
  reg [`BW_SUM_W-1:0] extra_reg;
  reg io_side_reg;
  reg use_ref_reg;
  reg [`BW_PRICE_W-1:0] price_reg;
  reg [`BW_HANDLE_W-1:0] head_reg;
  reg [AUX_W-1:0] aux_reg;
  reg beyond_reg;
  reg [PENDING_W-1:0] walker_pending_reg;

  // Take a decision only while the job queue has room for it
  assign idle      = (state_reg == STATE_IDLE);
  assign dec_ready = idle && job_room;
  wire dec_take = dec_valid && dec_ready;

  // Hold the buy walker's new reads from the drain to the price response. The order store port
  // answers in order, so with no walker read left in flight the next response is the price.
  wire price_phase = (state_reg == STATE_PRICE) || (state_reg == STATE_PRICE_WAIT);
  wire drained = (walker_pending_reg == {PENDING_W{1'b0}});
  wire price_fire = (state_reg == STATE_PRICE) && drained && ost_req_ready;
  wire price_take = (state_reg == STATE_PRICE_WAIT) && ost_rsp_valid;
  wire walker_fire = walker_req_valid && walker_req_ready;

  assign walker_req_ready = ost_req_ready && !price_phase;
  assign walker_rsp_valid = ost_rsp_valid && !price_take;
  assign ost_req_valid = price_phase ? ((state_reg == STATE_PRICE) && drained) : walker_req_valid;
  assign ost_req_handle = price_phase ? head_reg : walker_req_handle;

  // Count the walker's reads in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      walker_pending_reg <= {PENDING_W{1'b0}};
    end else begin
      case ({
        walker_fire, walker_rsp_valid
      })
        2'b10:   walker_pending_reg <= walker_pending_reg + 1'b1;
        2'b01:   walker_pending_reg <= walker_pending_reg - 1'b1;
        default: walker_pending_reg <= walker_pending_reg;
      endcase
    end
  end

  // Publish the result, then queue the job behind it
  assign op_valid = (state_reg == STATE_SEND);
  assign job_push = op_valid && op_ready;
  assign job_data = {
    instrument_reg, outcome_reg, tick_reg, volume_reg, extra_reg, io_side_reg, price_reg, aux_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= STATE_IDLE;
      instrument_reg <= {`BW_INSTR_W{1'b0}};
      outcome_reg    <= `BW_OUT_NO_CROSS;
      tick_reg       <= {`BW_TICK_W{1'b0}};
      volume_reg     <= {`BW_SUM_W{1'b0}};
      extra_reg      <= {`BW_SUM_W{1'b0}};
      io_side_reg    <= `BW_SIDE_BUY;
      use_ref_reg    <= 1'b0;
      price_reg      <= {`BW_PRICE_W{1'b0}};
      head_reg       <= {`BW_HANDLE_W{1'b0}};
      aux_reg        <= {AUX_W{1'b0}};
      beyond_reg     <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (dec_take) begin
            instrument_reg <= dec_instrument;
            outcome_reg    <= dec_outcome;
            tick_reg       <= dec_tick;
            volume_reg     <= dec_volume;
            extra_reg      <= dec_extra;
            io_side_reg    <= dec_io_side;
            use_ref_reg    <= dec_use_ref;
            price_reg      <= dec_beyond ? {`BW_PRICE_W{1'b0}} : dec_ref_price;
            head_reg       <= dec_head;
            aux_reg        <= dec_aux;
            beyond_reg     <= dec_beyond;
            state_reg      <= (dec_use_ref || dec_beyond) ? STATE_SEND : STATE_PRICE;
          end
        end
        STATE_PRICE: begin
          if (price_fire) state_reg <= STATE_PRICE_WAIT;
        end
        STATE_PRICE_WAIT: begin
          if (price_take) begin
            price_reg <= ost_rsp_price;
            state_reg <= STATE_SEND;
          end
        end
        default: begin
          if (op_ready) state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Flag the auction result
  reg [FLAGS_W-1:0] auction_flags;
  always @(*) begin
    auction_flags = {FLAGS_W{1'b0}};
    auction_flags[`BW_AUC_NO_CROSS] = (outcome_reg == `BW_OUT_NO_CROSS);
    auction_flags[`BW_AUC_REF_PRICE] = use_ref_reg;
    auction_flags[`BW_AUC_NO_TRADE] = (outcome_reg == `BW_OUT_NO_TRADE);
    auction_flags[`BW_AUC_BEYOND] = beyond_reg;
  end

  // Format the auction or extension op
  always @(*) begin
    op_data                = {OP_W{1'b0}};
    op_data[`BW_OP_INSTR]  = instrument_reg;
    op_data[`BW_OP_TICK]   = tick_reg;
    op_data[`BW_OP_VOLUME] = volume_reg;
    op_data[`BW_OP_PRICE]  = price_reg;
    if (outcome_reg == `BW_OUT_EXTEND) begin
      op_data[`BW_OP_CODE] = `BW_OP_EXTENSION;
      op_data[`BW_OP_AUX]  = aux_reg;
    end else begin
      op_data[`BW_OP_CODE]  = `BW_OP_AUCTION;
      op_data[`BW_OP_FLAGS] = auction_flags;
    end
  end

endmodule
