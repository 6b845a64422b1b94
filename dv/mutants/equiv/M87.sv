// Front stage miter for mutant M87

`include "bw_defs.vh"

module bw_mutant_m87 (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_op_valid,
    input wire [     `BW_OP_W-1:0] s_op_data,
    input wire                     next_load,
    input wire                     current_busy,
    input wire                     current_cancel,
    input wire [`BW_SESSION_W-1:0] current_session,
    input wire [   `BW_COID_W-1:0] current_coid,
    input wire                     oid_pending,
    input wire                     insert_valid,
    input wire                     insert_accept,
    input wire [ `BW_HANDLE_W-1:0] insert_handle,
    input wire                     delete_valid,
    input wire [`BW_OID_LOC_W-1:0] delete_location,
    input wire                     oid_req_ready,
    input wire                     oid_rsp_valid,
    input wire                     oid_rsp_found,
    input wire [ `BW_HANDLE_W-1:0] oid_rsp_handle,
    input wire [`BW_OID_LOC_W-1:0] oid_rsp_location,
    input wire                     oid_rsp_full,
    input wire                     lookup_take
);

  // The proof starts from this value
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  wire                     gold_s_op_ready;
  wire                     gold_next_valid;
  wire [     `BW_OP_W-1:0] gold_next_op;
  wire                     gold_next_ready;
  wire                     gold_write_ready;
  wire                     gold_oid_req_valid;
  wire [              1:0] gold_oid_req_cmd;
  wire [`BW_SESSION_W-1:0] gold_oid_req_session;
  wire [   `BW_COID_W-1:0] gold_oid_req_coid;
  wire [ `BW_HANDLE_W-1:0] gold_oid_req_handle;
  wire [`BW_OID_LOC_W-1:0] gold_oid_req_location;
  wire                     gold_oid_req_reserve;
  wire                     gold_lookup_valid;
  wire                     gold_lookup_found;
  wire                     gold_lookup_full;
  wire [ `BW_HANDLE_W-1:0] gold_lookup_handle;
  wire [`BW_OID_LOC_W-1:0] gold_lookup_location;
  wire                     gold_lookup_push;
  wire                     gold_lookup_room;
  wire                     gate_s_op_ready;
  wire                     gate_next_valid;
  wire [     `BW_OP_W-1:0] gate_next_op;
  wire                     gate_next_ready;
  wire                     gate_write_ready;
  wire                     gate_oid_req_valid;
  wire [              1:0] gate_oid_req_cmd;
  wire [`BW_SESSION_W-1:0] gate_oid_req_session;
  wire [   `BW_COID_W-1:0] gate_oid_req_coid;
  wire [ `BW_HANDLE_W-1:0] gate_oid_req_handle;
  wire [`BW_OID_LOC_W-1:0] gate_oid_req_location;
  wire                     gate_oid_req_reserve;
  wire                     gate_lookup_valid;
  wire                     gate_lookup_found;
  wire                     gate_lookup_full;
  wire [ `BW_HANDLE_W-1:0] gate_lookup_handle;
  wire [`BW_OID_LOC_W-1:0] gate_lookup_location;
  wire                     gate_lookup_push;
  wire                     gate_lookup_room;

  bw_ost_front_gold u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_op_valid      (s_op_valid),
      .s_op_ready      (gold_s_op_ready),
      .s_op_data       (s_op_data),
      .next_valid      (gold_next_valid),
      .next_op         (gold_next_op),
      .next_ready      (gold_next_ready),
      .next_load       (next_load),
      .current_busy    (current_busy),
      .current_cancel  (current_cancel),
      .current_session (current_session),
      .current_coid    (current_coid),
      .oid_pending     (oid_pending),
      .insert_valid    (insert_valid),
      .insert_accept   (insert_accept),
      .insert_handle   (insert_handle),
      .delete_valid    (delete_valid),
      .delete_location (delete_location),
      .write_ready     (gold_write_ready),
      .oid_req_valid   (gold_oid_req_valid),
      .oid_req_ready   (oid_req_ready),
      .oid_req_cmd     (gold_oid_req_cmd),
      .oid_req_session (gold_oid_req_session),
      .oid_req_coid    (gold_oid_req_coid),
      .oid_req_handle  (gold_oid_req_handle),
      .oid_req_location(gold_oid_req_location),
      .oid_req_reserve (gold_oid_req_reserve),
      .oid_rsp_valid   (oid_rsp_valid),
      .oid_rsp_found   (oid_rsp_found),
      .oid_rsp_handle  (oid_rsp_handle),
      .oid_rsp_location(oid_rsp_location),
      .oid_rsp_full    (oid_rsp_full),
      .lookup_valid    (gold_lookup_valid),
      .lookup_take     (lookup_take),
      .lookup_found    (gold_lookup_found),
      .lookup_full     (gold_lookup_full),
      .lookup_handle   (gold_lookup_handle),
      .lookup_location (gold_lookup_location),
      .lookup_push     (gold_lookup_push),
      .lookup_room     (gold_lookup_room)
  );

  bw_ost_front_gate u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_op_valid      (s_op_valid),
      .s_op_ready      (gate_s_op_ready),
      .s_op_data       (s_op_data),
      .next_valid      (gate_next_valid),
      .next_op         (gate_next_op),
      .next_ready      (gate_next_ready),
      .next_load       (next_load),
      .current_busy    (current_busy),
      .current_cancel  (current_cancel),
      .current_session (current_session),
      .current_coid    (current_coid),
      .oid_pending     (oid_pending),
      .insert_valid    (insert_valid),
      .insert_accept   (insert_accept),
      .insert_handle   (insert_handle),
      .delete_valid    (delete_valid),
      .delete_location (delete_location),
      .write_ready     (gate_write_ready),
      .oid_req_valid   (gate_oid_req_valid),
      .oid_req_ready   (oid_req_ready),
      .oid_req_cmd     (gate_oid_req_cmd),
      .oid_req_session (gate_oid_req_session),
      .oid_req_coid    (gate_oid_req_coid),
      .oid_req_handle  (gate_oid_req_handle),
      .oid_req_location(gate_oid_req_location),
      .oid_req_reserve (gate_oid_req_reserve),
      .oid_rsp_valid   (oid_rsp_valid),
      .oid_rsp_found   (oid_rsp_found),
      .oid_rsp_handle  (oid_rsp_handle),
      .oid_rsp_location(oid_rsp_location),
      .oid_rsp_full    (oid_rsp_full),
      .lookup_valid    (gate_lookup_valid),
      .lookup_take     (lookup_take),
      .lookup_found    (gate_lookup_found),
      .lookup_full     (gate_lookup_full),
      .lookup_handle   (gate_lookup_handle),
      .lookup_location (gate_lookup_location),
      .lookup_push     (gate_lookup_push),
      .lookup_room     (gate_lookup_room)
  );

  wire gold_lookup_request = gold_oid_req_valid && (gold_oid_req_cmd == `BW_OIDREQ_LOOKUP);
  wire gold_delete_request = gold_oid_req_valid && (gold_oid_req_cmd == `BW_OIDREQ_DELETE);

  // Compare every handshake, and each data output in the cycles in which it is defined.
  // The order-ID table reads the reserve flag only with a lookup, and the key of a
  // request only with a lookup or an insert.
  always @(*) begin
    if (!first_reg) begin
      assert (gold_s_op_ready == gate_s_op_ready);
      assert (gold_next_valid == gate_next_valid);
      assert (gold_next_ready == gate_next_ready);
      assert (gold_write_ready == gate_write_ready);
      assert (gold_oid_req_valid == gate_oid_req_valid);
      assert (gold_lookup_valid == gate_lookup_valid);
      assert (gold_lookup_push == gate_lookup_push);
      assert (gold_lookup_room == gate_lookup_room);
      if (gold_next_valid) assert (gold_next_op == gate_next_op);
      if (gold_oid_req_valid) begin
        assert (gold_oid_req_cmd == gate_oid_req_cmd);
        assert (gold_oid_req_handle == gate_oid_req_handle);
        assert (gold_oid_req_location == gate_oid_req_location);
      end
      if (gold_oid_req_valid && !gold_delete_request) begin
        assert (gold_oid_req_session == gate_oid_req_session);
        assert (gold_oid_req_coid == gate_oid_req_coid);
      end
      if (gold_lookup_request) assert (gold_oid_req_reserve == gate_oid_req_reserve);
      if (gold_lookup_valid) begin
        assert (gold_lookup_found == gate_lookup_found);
        assert (gold_lookup_full == gate_lookup_full);
        assert (gold_lookup_handle == gate_lookup_handle);
        assert (gold_lookup_location == gate_lookup_location);
      end
    end
  end

endmodule
