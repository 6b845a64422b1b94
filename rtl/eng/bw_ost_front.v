// Op queue, key lookups ahead of the sequencer, and the order-ID port

`include "bw_defs.vh"

module bw_ost_front (
    input wire clk,
    input wire rst_n,

    // Ops from the arbiter
    input  wire                s_op_valid,
    output wire                s_op_ready,
    input  wire [`BW_OP_W-1:0] s_op_data,

    // Next op, loaded into the sequencer once its lookup is sent
    output reg                 next_valid,
    output reg  [`BW_OP_W-1:0] next_op,
    output wire                next_ready,
    input  wire                next_load,

    // Current op, for the lookup hazard
    input wire                     current_busy,
    input wire                     current_cancel,
    input wire [`BW_SESSION_W-1:0] current_session,
    input wire [   `BW_COID_W-1:0] current_coid,
    input wire                     oid_pending,

    // Table writes of the current op
    input  wire                     insert_valid,
    input  wire                     insert_accept,
    input  wire [ `BW_HANDLE_W-1:0] insert_handle,
    input  wire                     delete_valid,
    input  wire [`BW_OID_LOC_W-1:0] delete_location,
    output wire                     write_ready,

    // Order-ID table
    output wire                     oid_req_valid,
    input  wire                     oid_req_ready,
    output reg  [              1:0] oid_req_cmd,
    output reg  [`BW_SESSION_W-1:0] oid_req_session,
    output reg  [   `BW_COID_W-1:0] oid_req_coid,
    output wire [ `BW_HANDLE_W-1:0] oid_req_handle,
    output wire [`BW_OID_LOC_W-1:0] oid_req_location,
    output reg                      oid_req_reserve,
    input  wire                     oid_rsp_valid,
    input  wire                     oid_rsp_found,
    input  wire [ `BW_HANDLE_W-1:0] oid_rsp_handle,
    input  wire [`BW_OID_LOC_W-1:0] oid_rsp_location,
    input  wire                     oid_rsp_full,

    // Oldest lookup result, live or from a two-entry FIFO
    output wire                     lookup_valid,
    input  wire                     lookup_take,
    output wire                     lookup_found,
    output wire                     lookup_full,
    output wire [ `BW_HANDLE_W-1:0] lookup_handle,
    output wire [`BW_OID_LOC_W-1:0] lookup_location,
    output wire                     lookup_push,
    output wire                     lookup_room
);

  localparam integer OP_COUNT_W = 2;
  localparam integer LOOKUP_W = 2 + `BW_HANDLE_W + `BW_OID_LOC_W;
  localparam integer LOOKUP_COUNT_W = 2;

  // Op queue, with a slot that lets an UNCROSS op pass other instruments' queued ops

  wire queue_valid;
  wire [`BW_OP_W-1:0] queue_data;
  wire queue_pop;
  wire queue_ready;
  wire first_behind;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the FIFO ready is enough
  wire [OP_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  reg first_valid_reg;
  reg [`BW_OP_W-1:0] first_data_reg;

  wire first_pop;
  wire s_first = (s_op_data[`BW_OP_CODE] == `BW_OP_UNCROSS);
  wire first_take = s_op_valid && s_first && !first_valid_reg;
  assign s_op_ready = s_first ? !first_valid_reg : queue_ready;

  bw_op_fifo #(
      .DEPTH  (2),
      .COUNT_W(OP_COUNT_W)
  ) u_op_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_op_valid && !s_first),
      .s_ready    (queue_ready),
      .s_data     (s_op_data),
      .m_valid    (queue_valid),
      .m_ready    (queue_pop),
      .m_data     (queue_data),
      .count      (queue_count),
      .mark       (first_take),
      .match_instr(first_data_reg[`BW_OP_INSTR]),
      .match      (first_behind)
  );

  // The UNCROSS op goes next once every queued op of its own instrument that was ahead of
  // it has left
  wire first_go = first_valid_reg && !first_behind;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
    end else if (first_take) begin
      first_valid_reg <= 1'b1;
    end else if (first_pop) begin
      first_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (first_take) first_data_reg <= s_op_data;
  end

  // Key stage

  reg key_done_reg;
  wire [`BW_OPCODE_W-1:0] next_code = next_op[`BW_OP_CODE];
  wire next_is_add = (next_code == `BW_OP_ADD);
  wire next_is_cancel = (next_code == `BW_OP_CANCEL);
  wire next_is_modify = (next_code == `BW_OP_MODIFY);
  wire next_needs_key = next_is_add || next_is_cancel || next_is_modify;

  // A lookup may pass the delete of the cancel ahead of it when the keys
  // differ, because a delete never moves another key
  wire key_other = (next_op[`BW_OP_SESSION] != current_session) || (next_op[`BW_OP_COID] != current_coid);
  wire key_hoist = (next_is_cancel || next_is_modify) && current_cancel && current_busy && key_other;
  wire key_issue = next_valid && next_needs_key && !key_done_reg && (!oid_pending || key_hoist) &&
      !insert_valid && !delete_valid;
  wire key_fire = key_issue && oid_req_ready;

  assign next_ready = next_valid && (!next_needs_key || key_done_reg || key_fire);

  // The UNCROSS op also passes the next op of another instrument, which is parked with its
  // lookup state and goes next again once the UNCROSS op has loaded. A lookup already sent
  // stays valid, because an UNCROSS op writes no order-ID entry.
  reg park_valid_reg;
  reg park_key_reg;
  reg [`BW_OP_W-1:0] park_op_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_TIME_W-1:0] next_aux = next_op[`BW_OP_AUX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:`BW_INSTR_W] next_raw_high = next_aux[15:`BW_INSTR_W];
  wire next_no_instr = (next_code == `BW_OP_ACK) || ((next_code == `BW_OP_REJECT) && |next_raw_high);
  wire next_passable = (next_code != `BW_OP_UNCROSS) &&
      (next_no_instr || (next_op[`BW_OP_INSTR] != first_data_reg[`BW_OP_INSTR]));
  wire first_swap = first_go && !park_valid_reg && next_valid && !next_load && next_passable;
  wire park_back = park_valid_reg && next_load;
  assign first_pop = first_go && !park_valid_reg && (!next_valid || next_load || first_swap);
  assign queue_pop = queue_valid && !first_go && !park_valid_reg && (!next_valid || next_load);

  always @(posedge clk) begin
    if (!rst_n) begin
      next_valid     <= 1'b0;
      key_done_reg   <= 1'b0;
      park_valid_reg <= 1'b0;
      park_key_reg   <= 1'b0;
    end else begin
      if (first_swap) begin
        park_valid_reg <= 1'b1;
        park_key_reg   <= key_done_reg || key_fire;
        key_done_reg   <= 1'b0;
      end else if (park_back) begin
        park_valid_reg <= 1'b0;
        key_done_reg   <= park_key_reg;
      end else if (queue_pop || first_pop) begin
        next_valid   <= 1'b1;
        key_done_reg <= 1'b0;
      end else if (next_load) begin
        next_valid   <= 1'b0;
        key_done_reg <= 1'b0;
      end else if (key_fire) begin
        key_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (first_swap) park_op_reg <= next_op;
  end

  always @(posedge clk) begin
    if (first_pop) next_op <= first_data_reg;
    else if (park_back) next_op <= park_op_reg;
    else if (queue_pop) next_op <= queue_data;
  end

  // Order-ID port: the current op's write, else the next op's lookup

  assign oid_req_valid = insert_valid || delete_valid || key_issue;
  assign write_ready = oid_req_ready;
  assign oid_req_handle = insert_handle;
  assign oid_req_location = delete_location;

  always @(*) begin
    oid_req_cmd     = `BW_OIDREQ_LOOKUP;
    oid_req_session = next_op[`BW_OP_SESSION];
    oid_req_coid    = next_op[`BW_OP_COID];
    oid_req_reserve = next_is_add;
    if (insert_valid) begin
      oid_req_cmd     = insert_accept ? `BW_OIDREQ_INSERT : `BW_OIDREQ_RELEASE;
      oid_req_session = current_session;
      oid_req_coid    = current_coid;
      oid_req_reserve = 1'b0;
    end else if (delete_valid) begin
      oid_req_cmd     = `BW_OIDREQ_DELETE;
      oid_req_reserve = 1'b0;
    end
  end

  // Lookup results

  wire fifo_valid;
  wire [LOOKUP_W-1:0] fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOOKUP_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOOKUP_W-1:0] live = {oid_rsp_found, oid_rsp_full, oid_rsp_handle, oid_rsp_location};
  wire [LOOKUP_W-1:0] result = fifo_valid ? fifo_data : live;

  assign lookup_valid = fifo_valid || oid_rsp_valid;
  assign lookup_push  = oid_rsp_valid && !(lookup_take && !fifo_valid);

  bw_fifo #(
      .WIDTH  (LOOKUP_W),
      .DEPTH  (2),
      .COUNT_W(LOOKUP_COUNT_W)
  ) u_lookups (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(lookup_push),
      .s_ready(lookup_room),
      .s_data (live),
      .m_valid(fifo_valid),
      .m_ready(lookup_take && fifo_valid),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  assign lookup_found = result[LOOKUP_W-1];
  assign lookup_full = result[LOOKUP_W-2];
  assign lookup_handle = result[`BW_OID_LOC_W+:`BW_HANDLE_W];
  assign lookup_location = result[`BW_OID_LOC_W-1:0];

endmodule
