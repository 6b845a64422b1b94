// Order store op states and reads

`include "bw_defs.vh"

module bw_ost_seq (
    input wire clk,
    input wire rst_n,

    // Current op
    input wire                    op_is_add,
    input wire                    op_is_cancel,
    input wire                    op_is_modify,
    input wire                    op_is_peek,
    input wire                    op_by_handle,
    input wire                    op_is_remove,
    input wire                    op_is_notice,
    input wire                    op_is_simple,
    input wire                    op_places,
    input wire [ `BW_INSTR_W-1:0] op_instr,
    input wire                    op_side,
    input wire [`BW_HANDLE_W-1:0] op_handle,

    // Next op and its lookup
    input  wire                     next_valid,
    input  wire [ `BW_OPCODE_W-1:0] next_code,
    input  wire [ `BW_HANDLE_W-1:0] next_handle,
    input  wire                     next_ready,
    output wire                     seq_load,
    input  wire                     lookup_valid,
    output wire                     lookup_take,
    input  wire                     lookup_found,
    input  wire                     lookup_full,
    input  wire [ `BW_HANDLE_W-1:0] lookup_handle,
    input  wire [`BW_OID_LOC_W-1:0] lookup_location,
    output wire                     key_found_now,
    output wire                     key_full_now,
    output wire [ `BW_HANDLE_W-1:0] key_handle,

    // Order as read, and what it leaves
    input wire [  `BW_INSTR_W-1:0] order_instr_now,
    input wire                     order_side_now,
    input wire [`BW_LVL_LOC_W-1:0] order_level_location,
    input wire [`BW_OID_LOC_W-1:0] order_oid_location,
    input wire                     order_prev_valid_now,
    input wire                     order_level_cached,
    input wire                     order_totals_hit,
    input wire                     op_totals_hit,
    input wire                     add_in_band,
    input wire                     rem_in_band,
    input wire                     rem_alone,
    input wire                     rem_complete,
    input wire [ `BW_HANDLE_W-1:0] rem_head,
    input wire                     mod_change_now,
    input wire                     mod_same_level_now,

    // Ports and queues the reads and commits wait for
    input wire walk_busy,
    input wire oid_loc_valid,
    input wire oid_req_ready,
    input wire oid_insert,
    input wire oid_write_ready,
    input wire inserts_settled,
    input wire link_pending,
    input wire cache_flushing,
    input wire cache_busy_next,
    input wire level_write_valid,
    input wire bitmap_write_valid,
    input wire prev_busy,

    // Commit of the current op
    input  wire                    commit_fire,
    input  wire                    unlink_fire,
    input  wire                    remove_writes_links,
    output wire                    commit_state,
    output wire [`BW_REASON_W-1:0] reject_reason,
    output wire                    unlinked,

    // States
    output wire busy,
    output wire in_issue,
    output wire in_read,
    output wire issue_go,
    output wire issue_first,
    output wire probe_first,
    output wire writes_drained,
    output wire oid_pending,

    // Store reads
    output wire                    order_read,
    output wire                    prev_read,
    output wire [`BW_HANDLE_W-1:0] read_handle,
    output wire                    prev_known,
    output wire                    rem_prev_valid,
    output wire                    rem_prev_ok,

    // Level, totals and order-ID requests
    output wire                     new_level_probe,
    output wire                     new_level_read,
    output wire                     new_totals_read,
    output wire                     want_side,
    output wire [  `BW_INSTR_W-1:0] want_instr,
    output wire [`BW_LVL_LOC_W-1:0] want_location,
    output wire                     want_delete,
    output wire [`BW_OID_LOC_W-1:0] want_delete_location,
    output wire                     pending_side,
    output wire [  `BW_INSTR_W-1:0] pending_instr,
    output wire [`BW_LVL_LOC_W-1:0] pending_location
);

  // Sequencer states
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_ISSUE = 3'd1;
  localparam [2:0] S_READ = 3'd2;
  localparam [2:0] S_WAIT = 3'd3;
  localparam [2:0] S_COMMIT = 3'd4;

  reg [2:0] state_reg;
  reg oid_pending_reg;
  reg [`BW_REASON_W-1:0] reject_reason_reg;
  reg issued_reg;

  // Lookup result of the current op
  reg key_have_reg;
  reg key_found_reg;
  reg key_full_reg;
  reg [`BW_HANDLE_W-1:0] key_handle_reg;
  reg [`BW_OID_LOC_W-1:0] key_location_reg;

  // Where the pending requests point
  reg delete_todo_reg;
  reg pending_side_reg;
  reg [`BW_INSTR_W-1:0] pending_instr_reg;
  reg [`BW_LVL_LOC_W-1:0] pending_location_reg;
  reg [`BW_OID_LOC_W-1:0] delete_location_reg;

  // The previous link of the current order has been read
  reg prev_known_reg;

  // The moving half of a modify has unlinked its order
  reg unlinked_reg;

  wire wait_done;
  wire chain_read;
  wire chain_prev;
  wire key_read;
  wire fill_read;
  wire prev_go;

  // Lookup result

  wire found_now = key_have_reg ? key_found_reg : lookup_found;
  wire [`BW_HANDLE_W-1:0] handle_now = key_have_reg ? key_handle_reg : lookup_handle;
  wire result_now = key_have_reg || lookup_valid;
  wire op_by_key = op_is_add || op_is_cancel || op_is_modify;

  // The current op takes the oldest result
  assign lookup_take = !key_have_reg && lookup_valid && op_by_key && ((state_reg == S_ISSUE) || (state_reg == S_WAIT));

  assign key_found_now = key_have_reg ? key_found_reg : lookup_found;
  assign key_full_now = key_have_reg ? key_full_reg : lookup_full;
  assign key_handle = key_handle_reg;

  // Cache hits for the order just read
  wire rem_level_hit = !rem_in_band || rem_alone || (op_is_modify && mod_same_level_now) || order_level_cached;
  wire rem_totals_hit = order_totals_hit;
  wire rem_deletes = rem_complete;
  wire rem_instr_bad = (op_is_cancel || op_is_modify) && (order_instr_now != op_instr);

  // Add and modify need their side's totals entry
  wire add_totals_hit = op_totals_hit;

  // Per-state decisions

  assign probe_first = op_places && add_in_band && !issued_reg;
  assign in_issue = (state_reg == S_ISSUE);
  assign in_read = (state_reg == S_READ);
  // A notice waits for the queued level and bitmap writes, because its
  // listener may start reading the book at once
  assign writes_drained = !level_write_valid && !bitmap_write_valid;
  assign issue_go = in_issue && !cache_flushing && (!op_is_notice || writes_drained);
  assign issue_first = issue_go && !issued_reg;

  // Store reads wait for walkers, location notices, the deferred link and
  // inserts whose notices are still arriving
  wire oid_settled = inserts_settled && oid_req_ready && !oid_loc_valid;
  wire read_port_free = !walk_busy && !oid_loc_valid && !link_pending;
  assign key_read = issue_go && (op_is_cancel || op_is_modify) && result_now && found_now && read_port_free &&
      !(op_is_modify && prev_busy);
  assign fill_read = issue_go && op_by_handle && read_port_free && oid_settled;
  assign order_read = key_read || fill_read || chain_read;

  wire [`BW_HANDLE_W-1:0] rem_handle = (op_is_cancel || op_is_modify) ? key_handle_reg : op_handle;
  assign read_handle = chain_read ? next_handle : ((op_is_cancel || op_is_modify) ? handle_now : op_handle);

  // New requests raised this cycle
  assign new_level_probe = issue_first && op_places && add_in_band;
  wire new_totals_for_add = issue_first && op_places && !add_totals_hit;
  wire read_ok = in_read && !rem_instr_bad && !mod_change_now;
  wire take_ok = read_ok && !op_is_peek;
  wire take_totals = take_ok && !op_is_modify;
  assign new_level_read  = take_ok && !rem_level_hit;
  assign new_totals_read = (take_totals && !rem_totals_hit) || new_totals_for_add;
  wire new_delete = take_ok && op_is_remove && rem_deletes;

  assign want_delete = delete_todo_reg || new_delete;
  // A modify's totals read was sent for its own instrument and side at issue
  wire read_sets_pending = in_read && !op_is_modify;
  assign want_side = read_sets_pending ? order_side_now : (in_issue ? op_side : pending_side_reg);
  assign want_instr = read_sets_pending ? order_instr_now : (in_issue ? op_instr : pending_instr_reg);
  assign want_location = in_read ? order_level_location : pending_location_reg;
  assign want_delete_location = in_read ? (op_is_cancel ? key_location_reg : order_oid_location) : delete_location_reg;

  // A chained fill skips the previous link, which it needs only when the order
  // is not at the head of its queue; it is read then before the commit
  wire rem_is_head = (rem_handle == rem_head);
  assign rem_prev_ok = prev_known_reg || rem_is_head;
  assign rem_prev_valid = prev_known_reg && order_prev_valid_now;
  wire head_ready = (read_ok && !new_level_read && !new_totals_read) ||
      ((state_reg == S_WAIT) && wait_done) || (state_reg == S_COMMIT);
  assign prev_go = op_is_remove && (reject_reason_reg == `BW_RSN_NONE) && !prev_known_reg && head_ready &&
      !rem_is_head && !prev_busy;
  // A removal's first read goes without the previous link while a held link write
  // takes that RAM, and reads it later as a chained read does; a modify waits for it
  wire first_prev = (key_read || fill_read) && !prev_busy;
  assign prev_read = first_prev || prev_go || chain_prev;

  // Ready to commit

  wire simple_go = issue_go && op_is_simple;
  wire fast_go = read_ok && !op_is_modify && !new_level_read && !new_totals_read && (!new_delete || oid_req_ready);
  assign commit_state = (state_reg == S_COMMIT) || simple_go || fast_go || ((state_reg == S_WAIT) && wait_done);

  // A fill committing from the read cycle reads the next fill's order at once
  wire next_is_fill = next_valid && ((next_code == `BW_OP_FILL) || (next_code == `BW_OP_PURGE) ||
      (next_code == `BW_OP_EXPORT));
  assign chain_read = in_read && commit_fire && next_is_fill && !remove_writes_links && read_port_free &&
      oid_settled;

  // The chained order's previous link is read too, unless a held link write
  // takes that RAM this cycle
  assign chain_prev = chain_read && !prev_busy;

  wire delete_fire = want_delete && oid_write_ready;

  // Loading the next op

  wire seq_idle = (state_reg == S_IDLE) || commit_fire;
  assign seq_load = seq_idle && next_ready;
  wire next_needs_oid = (next_code == `BW_OP_ADD) || (next_code == `BW_OP_CANCEL) ||
      (next_code == `BW_OP_FILL) || (next_code == `BW_OP_PURGE) ||
      (next_code == `BW_OP_EXPORT);

  // Sequencer state

  wire delete_todo_next = want_delete && !delete_fire;
  wire key_have_next = key_have_reg || lookup_take;
  assign wait_done = !cache_busy_next && !delete_todo_next && (!op_by_key || key_have_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= S_IDLE;
      prev_known_reg    <= 1'b0;
      oid_pending_reg   <= 1'b0;
      reject_reason_reg <= `BW_RSN_NONE;
      key_have_reg      <= 1'b0;
      issued_reg        <= 1'b0;
      unlinked_reg      <= 1'b0;
      delete_todo_reg   <= 1'b0;
    end else begin
      delete_todo_reg <= delete_todo_next;
      if (lookup_take) key_have_reg <= 1'b1;
      if (issue_go) issued_reg <= 1'b1;
      if (unlink_fire) unlinked_reg <= 1'b1;
      if (delete_fire || (in_read && !new_delete)) oid_pending_reg <= 1'b0;
      if (oid_insert && oid_req_ready) oid_pending_reg <= 1'b0;

      case (state_reg)
        S_ISSUE: begin
          if (issue_go) begin
            if (op_is_add) begin
              state_reg <= S_WAIT;
            end else if (op_is_cancel || op_is_modify) begin
              if (result_now && !found_now) begin
                // A modify drains the probe and totals read it sent first
                state_reg         <= op_is_modify ? S_WAIT : S_COMMIT;
                reject_reason_reg <= `BW_RSN_UNKNOWN_ID;
                oid_pending_reg   <= 1'b0;
              end else if (order_read) begin
                state_reg <= S_READ;
              end
            end else if (op_by_handle) begin
              if (order_read) state_reg <= S_READ;
            end
          end
        end
        S_READ: begin
          if (rem_instr_bad || mod_change_now) begin
            state_reg         <= op_is_modify ? S_WAIT : S_COMMIT;
            reject_reason_reg <= rem_instr_bad ? `BW_RSN_UNKNOWN_ID : `BW_RSN_MODIFY_CHANGE;
            oid_pending_reg   <= 1'b0;
          end else if (!commit_fire) begin
            state_reg <= wait_done ? S_COMMIT : S_WAIT;
          end
        end
        S_WAIT: begin
          if (wait_done) state_reg <= S_COMMIT;
        end
        default: ;
      endcase

      if (commit_fire) oid_pending_reg <= 1'b0;
      if (first_prev || prev_go) prev_known_reg <= 1'b1;
      if (seq_load) begin
        prev_known_reg    <= chain_prev;
        state_reg         <= chain_read ? S_READ : S_ISSUE;
        oid_pending_reg   <= next_needs_oid;
        reject_reason_reg <= `BW_RSN_NONE;
        key_have_reg      <= 1'b0;
        issued_reg        <= 1'b0;
        unlinked_reg      <= 1'b0;
      end else if (commit_fire) begin
        state_reg    <= S_IDLE;
        unlinked_reg <= 1'b0;
      end
    end
  end

  // Capture the lookup result for the current op
  always @(posedge clk) begin
    if (lookup_take) begin
      key_found_reg    <= lookup_found;
      key_full_reg     <= lookup_full;
      key_handle_reg   <= lookup_handle;
      key_location_reg <= lookup_location;
    end
  end

  // Remember where the pending requests point
  always @(posedge clk) begin
    if (in_read) begin
      pending_location_reg <= order_level_location;
      delete_location_reg  <= op_is_cancel ? key_location_reg : order_oid_location;
    end
    if (read_sets_pending) begin
      pending_side_reg  <= order_side_now;
      pending_instr_reg <= order_instr_now;
    end else if (issue_first && op_places) begin
      pending_side_reg  <= op_side;
      pending_instr_reg <= op_instr;
    end
  end

  assign busy = (state_reg != S_IDLE);
  assign oid_pending = oid_pending_reg;
  assign reject_reason = reject_reason_reg;
  assign unlinked = unlinked_reg;
  assign prev_known = prev_known_reg;
  assign pending_side = pending_side_reg;
  assign pending_instr = pending_instr_reg;
  assign pending_location = pending_location_reg;

endmodule
