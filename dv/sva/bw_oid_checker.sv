// Order-ID table checker

`include "bw_defs.vh"

module bw_oid_checker (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     init_done,
    input wire                     req_valid,
    input wire                     req_ready,
    input wire [              1:0] req_cmd,
    input wire [`BW_SESSION_W-1:0] req_session,
    input wire [   `BW_COID_W-1:0] req_coid,
    input wire [ `BW_HANDLE_W-1:0] req_handle,
    input wire [`BW_OID_LOC_W-1:0] req_location,
    input wire                     req_reserve,
    input wire                     rsp_valid,
    input wire                     rsp_found,
    input wire                     rsp_full,
    input wire                     loc_valid,
    input wire                     loc_ready,
    input wire [ `BW_HANDLE_W-1:0] loc_handle,
    input wire [`BW_OID_LOC_W-1:0] loc_location,
    input wire [              3:0] stash_used,
    input wire                     chain_busy,
    input wire                     chain_start,
    input wire                     res_valid
);

  localparam [3:0] STASH_ENTRIES = 4'd8;
  localparam integer FLAGS_W = 16;
  localparam integer COUNT_W = 5;
  localparam integer INDEX_W = 4;

  wire accept = req_valid && req_ready;
  wire accept_lookup = accept && (req_cmd == `BW_OIDREQ_LOOKUP);
  wire accept_settle = accept && ((req_cmd == `BW_OIDREQ_INSERT) || (req_cmd == `BW_OIDREQ_RELEASE));

  // Track the reserve flag of every lookup awaiting its response
  reg [FLAGS_W-1:0] reserve_flags_reg;
  reg [COUNT_W-1:0] pending_reg;
  reg owed_reg;
  reg reserve_pending_reg;
  reg [`BW_SESSION_W-1:0] reserved_session_reg;
  reg [`BW_COID_W-1:0] reserved_coid_reg;

  wire [INDEX_W-1:0] pending_last = pending_reg[INDEX_W-1:0] - 1'b1;
  wire front_reserve = reserve_flags_reg[0];
  wire owed_now = rsp_valid && front_reserve && !rsp_found && !rsp_full;
  wire owed = owed_reg || owed_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_flags_reg   <= {FLAGS_W{1'b0}};
      pending_reg         <= {COUNT_W{1'b0}};
      owed_reg            <= 1'b0;
      reserve_pending_reg <= 1'b0;
    end else begin
      case ({
        accept_lookup, rsp_valid
      })
        2'b10: begin
          reserve_flags_reg[pending_reg[INDEX_W-1:0]] <= req_reserve;
          pending_reg <= pending_reg + 1'b1;
        end
        2'b01: begin
          reserve_flags_reg <= reserve_flags_reg >> 1;
          pending_reg <= pending_reg - 1'b1;
        end
        2'b11: begin
          reserve_flags_reg <= reserve_flags_reg >> 1;
          reserve_flags_reg[pending_last] <= req_reserve;
        end
        default: ;
      endcase
      if (accept_settle) owed_reg <= 1'b0;
      else if (owed_now) owed_reg <= 1'b1;
      if (accept_lookup && req_reserve) begin
        reserve_pending_reg  <= 1'b1;
        reserved_session_reg <= req_session;
        reserved_coid_reg    <= req_coid;
      end else if (rsp_valid && front_reserve) reserve_pending_reg <= 1'b0;
    end
  end

  // Initialization
  a_no_accept_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> init_done)
  else $error("request accepted before init_done");

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("init_done fell without reset");

  // Request handshake
  a_ready_only_drops_for_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !req_ready |-> chain_busy || chain_start)
  else $error("req_ready low outside a displacement chain");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      {req_cmd, req_session, req_coid, req_handle, req_location, req_reserve}
  ))
  else $error("request changed while waiting for req_ready");

  // Owed insert and reservation rules
  a_no_lookup_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) accept_lookup |-> !owed)
  else $error("lookup accepted while an insert or release is owed");

  a_settle_only_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n) accept_settle |-> owed)
  else $error("insert or release without an owed reservation");

  a_insert_reserved_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (req_cmd == `BW_OIDREQ_INSERT) |->
      req_session == reserved_session_reg && req_coid == reserved_coid_reg)
  else $error("insert of a key other than the reserved one");

  a_one_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_lookup && req_reserve |-> !reserve_pending_reg && !owed)
  else $error("second lookup with reserve while one is outstanding");

  a_reservation_held :
  assert property (@(posedge clk) disable iff (!rst_n) owed_reg |-> res_valid)
  else $error("owed insert without a held reservation");

  // Responses
  a_rsp_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> pending_reg != 0)
  else $error("response without an outstanding lookup");

  a_full_means_absent :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_full |-> rsp_valid && !rsp_found)
  else $error("rsp_full on a found key or without a response");

  // Location notices
  a_loc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      loc_valid && !loc_ready |=> loc_valid && $stable(
      loc_handle
  ) && $stable(
      loc_location
  ))
  else $error("location notice changed while loc_ready was low");

  a_loc_stash_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      loc_valid && loc_location[`BW_OID_LOC_STASH] |-> loc_location[`BW_OID_LOC_STASH-1:3] == 0)
  else $error("stash location with bucket bits set");

  // Stash occupancy
  a_stash_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stash_used <= STASH_ENTRIES)
  else $error("stash_used above the stash size");

  a_stash_step :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && $past(
      init_done
  ) |-> (stash_used <= $past(
      stash_used
  ) + 1))
  else $error("stash_used rose by more than one in a cycle");

endmodule

bind bw_oid bw_oid_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req_cmd     (req_cmd),
    .req_session (req_session),
    .req_coid    (req_coid),
    .req_handle  (req_handle),
    .req_location(req_location),
    .req_reserve (req_reserve),
    .rsp_valid   (rsp_valid),
    .rsp_found   (rsp_found),
    .rsp_full    (rsp_full),
    .loc_valid   (loc_valid),
    .loc_ready   (loc_ready),
    .loc_handle  (loc_handle),
    .loc_location(loc_location),
    .stash_used  (stash_used),
    .chain_busy  (chain_busy),
    .chain_start (chain_start),
    .res_valid   (res_valid_reg)
);
