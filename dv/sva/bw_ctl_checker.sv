// Phase control checker

`include "bw_defs.vh"

module bw_ctl_checker #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer HOLD_DEPTH      = 256
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          s_tok_valid,
    input wire                          s_tok_ready,
    input wire [         `BW_TOK_W-1:0] s_tok_data,
    input wire                          m_op_valid,
    input wire                          m_op_ready,
    input wire [          `BW_OP_W-1:0] m_op_data,
    input wire                          m_uncross_valid,
    input wire                          m_uncross_ready,
    input wire [          `BW_OP_W-1:0] m_uncross_data,
    input wire                          lane_busy,
    input wire                          time_reached,
    input wire                          end_waiting,
    input wire                          record_next,
    input wire                          exec_token,
    input wire                          out_ready,
    input wire                          exec_event_fire,
    input wire                          exec_taken,
    input wire                          commit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the code and instrument of a notice are checked
    input wire [      `BW_COMMIT_W-1:0] commit_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                          cmd_done_valid,
    input wire [       `BW_INSTR_W-1:0] cmd_done_instrument,
    input wire [                   8:0] hold_used,
    input wire [                   8:0] hold_high,
    input wire                          stamp_pop,
    input wire                          stamp_front_valid,
    input wire                          op_push,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the code, class, reason, place and kind of an op are checked
    input wire [          `BW_OP_W-1:0] op_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [       `BW_PHASE_W-1:0] op_phase,
    input wire                          append_valid,
    input wire                          read_valid,
    input wire                          pop_valid,
    input wire                          extend_valid,
    input wire [       `BW_INSTR_W-1:0] extend_instr,
    input wire [                   8:0] fresh_count,
    input wire [                   8:0] free_count,
    input wire                          append_cmd,
    input wire [       `BW_INSTR_W-1:0] append_instr,
    input wire                          pop_cmd,
    input wire [       `BW_INSTR_W-1:0] pop_instr,
    input wire [       `BW_PHASE_W-1:0] notice_phase,
    input wire                          notice_pending,
    input wire                          replay_request,
    input wire                          replay_active,
    input wire [       `BW_INSTR_W-1:0] replay_instr,
    input wire [       `BW_INSTR_W-1:0] exec_instr,
    input wire                          draw_start,
    input wire                          draw_finish,
    input wire                          finish_pending,
    input wire [       `BW_PHASE_W-1:0] finish_phase,
    input wire                          exec_pending,
    input wire                          draw_queue_push,
    input wire                          draw_queue_ready,
    input wire [`BW_AUCTION_KIND_W-1:0] op_auction_kind,
    input wire                          kind_write,
    input wire [`BW_AUCTION_KIND_W-1:0] kind_written,
    input wire                          fire_valid,
    input wire                          fire_taken,
    input wire [       `BW_INSTR_W-1:0] fire_instr,
    input wire [   NUM_INSTRUMENTS-1:0] ends_reached,
    input wire [   NUM_INSTRUMENTS-1:0] ends_reached_before
);

  reg [NUM_INSTRUMENTS-1:0] cmd_busy_reg;
  reg [NUM_INSTRUMENTS-1:0] slot_busy_reg;

  wire tok_take = s_tok_valid && s_tok_ready;
  wire tok_cmd = s_tok_data[`BW_TOK_IS_CMD];
  wire [`BW_INSTR_W-1:0] tok_instr = s_tok_data[`BW_TOK_INSTR];
  wire [`BW_OPCODE_W-1:0] push_code = op_data[`BW_OP_CODE];
  wire push_book = push_code == `BW_OP_ADD || push_code == `BW_OP_CANCEL ||
      push_code == `BW_OP_MODIFY;
  wire [`BW_CLASS_W-1:0] push_class = op_data[`BW_OP_CLASS];
  wire [`BW_REASON_W-1:0] push_reason = op_data[`BW_OP_REASON];
  wire push_class_reject = push_code == `BW_OP_REJECT && push_reason >= `BW_RSN_CO_AUCTION &&
      push_reason <= `BW_RSN_IO_PLACE;

  // Track commands in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy_reg <= {NUM_INSTRUMENTS{1'b0}};
    end else begin
      if (cmd_done_valid) cmd_busy_reg[cmd_done_instrument] <= 1'b0;
      if (tok_take && tok_cmd) cmd_busy_reg[tok_instr] <= 1'b1;
    end
  end

  // Track command slots in the hold lists
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg <= {NUM_INSTRUMENTS{1'b0}};
    end else begin
      if (pop_cmd) slot_busy_reg[pop_instr] <= 1'b0;
      if (append_cmd) slot_busy_reg[append_instr] <= 1'b1;
    end
  end

  // Check handshakes
  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op_valid && !m_op_ready |=> m_op_valid && $stable(
      m_op_data
  ));

  a_uncross_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_uncross_valid && !m_uncross_ready |=> m_uncross_valid && $stable(
      m_uncross_data
  ));

  a_uncross_lane_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_uncross_valid |-> m_uncross_data[`BW_OP_CODE] == `BW_OP_UNCROSS);

  // Every UNCROSS op takes the lane, and only when it is free
  a_lane_free_at_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_push && push_code == `BW_OP_UNCROSS |-> !lane_busy);

  // An event other than a fired end is taken only with room for its op, so it finds the
  // op FIFO ready in its first cycle at the execute stage
  a_take_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_taken && !exec_event_fire |=> out_ready);

  // The lane passes other instruments' ops, never an op of its own instrument queued
  // before it. A shadow of the op FIFO's instruments, numbered by push, gives the ops
  // still queued that came before the lane's op. An ACK, and a REJECT of an instrument
  // number past the table, belong to no instrument and may be passed.
  localparam integer SHADOW = 8;
  reg [`BW_INSTR_W-1:0] shadow_reg[0:SHADOW-1];
  reg shadow_free_reg[0:SHADOW-1];
  wire [`BW_TIME_W-1:0] push_aux = op_data[`BW_OP_AUX];
  wire push_free = (push_code == `BW_OP_ACK) || ((push_code == `BW_OP_REJECT) && (push_aux[15:`BW_INSTR_W] != 0));
  integer pushed, popped, pushed_at_lane;
  reg [`BW_INSTR_W-1:0] lane_instr_reg;
  wire fifo_push = op_push && push_code != `BW_OP_UNCROSS;
  wire fifo_pop = m_op_valid && m_op_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      pushed <= 0;
      popped <= 0;
      pushed_at_lane <= 0;
    end else begin
      if (fifo_push) begin
        shadow_reg[pushed%SHADOW] <= op_data[`BW_OP_INSTR];
        shadow_free_reg[pushed%SHADOW] <= push_free;
        pushed <= pushed + 1;
      end
      if (fifo_pop) popped <= popped + 1;
      if (op_push && push_code == `BW_OP_UNCROSS) begin
        pushed_at_lane <= pushed;
        lane_instr_reg <= op_data[`BW_OP_INSTR];
      end
    end
  end

  logic older_same;
  always_comb begin
    older_same = 1'b0;
    for (int k = 0; k < SHADOW; k++)
      if (popped + k < pushed_at_lane && !shadow_free_reg[(popped+k)%SHADOW] &&
          shadow_reg[(popped+k)%SHADOW] == lane_instr_reg)
        older_same = 1'b1;
  end

  a_lane_after_own_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_uncross_valid && m_uncross_ready |-> !older_same);

  a_shadow_deep_enough :
  assert property (@(posedge clk) disable iff (!rst_n) pushed - popped <= SHADOW);

  c_lane_passes_op :
  cover property (@(posedge clk) disable iff (!rst_n) m_uncross_valid && m_uncross_ready && m_op_valid);

  c_lane_waits_own_op :
  cover property (@(posedge clk) disable iff (!rst_n) lane_busy && !m_uncross_valid);

  a_tok_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tok_valid && !s_tok_ready |=> s_tok_valid && $stable(
      s_tok_data
  ));

  a_stamp_pop_front :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_pop |-> stamp_front_valid);

  // Check the hold queue
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) {23'd0, hold_used} <= HOLD_DEPTH);

  a_hold_high :
  assert property (@(posedge clk) disable iff (!rst_n) hold_high >= hold_used);

  a_hold_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) hold_used + free_count == fresh_count);

  a_hold_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(append_valid && read_valid));

  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |=> !pop_valid);

  // Check commands
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_take && tok_cmd |-> !cmd_busy_reg[tok_instr]);

  a_done_for_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_done_valid |-> cmd_busy_reg[cmd_done_instrument]);

  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) append_cmd |-> !slot_busy_reg[append_instr]);

  a_slot_popped :
  assert property (@(posedge clk) disable iff (!rst_n) pop_cmd |-> slot_busy_reg[pop_instr]);

  // Check ops against the phase
  a_no_record_in_uncross :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_push && push_book |-> op_phase == `BW_PHASE_CALL || op_phase == `BW_PHASE_EXTENSION);

  a_extend_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_data[`BW_COMMIT_CODE] == `BW_OP_DONE && extend_valid |->
      commit_data[`BW_COMMIT_INSTR] != extend_instr);

  a_done_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_data[`BW_COMMIT_CODE] == `BW_OP_DONE |->
      notice_phase == `BW_PHASE_UNCROSS || notice_phase == `BW_PHASE_CLOSING);

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_data[`BW_COMMIT_CODE] == `BW_OP_DONE |-> !notice_pending);

  a_replay_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_request |-> !(replay_active && replay_instr == exec_instr));

  // Check random end draws
  a_draw_from_call :
  assert property (@(posedge clk) disable iff (!rst_n)
      draw_start |-> !exec_pending && op_phase == `BW_PHASE_CALL);

  a_draw_finish_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      draw_finish |-> finish_pending && finish_phase == `BW_PHASE_CALL);

  a_no_hold_in_draw :
  assert property (@(posedge clk) disable iff (!rst_n) append_valid |-> !exec_pending);

  a_draw_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) draw_queue_push |-> draw_queue_ready);

  // Check order classes: the book never gets a record its auction refuses, and a class code
  // comes only for a record applied in call or extension
  a_book_class_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_push && push_book |->
      !(push_class == `BW_CLASS_CO && op_auction_kind != `BW_AUCTION_CLOSING) &&
      !(push_class == `BW_CLASS_IO && (op_auction_kind == `BW_AUCTION_VOLATILITY ||
      op_data[`BW_OP_PLACE] != `BW_PLACE_IN_BAND)));

  a_cancel_no_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_push && push_code == `BW_OP_CANCEL |-> push_class == `BW_CLASS_REGULAR);

  a_class_reject_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_push && push_class_reject |-> op_phase == `BW_PHASE_CALL ||
      op_phase == `BW_PHASE_EXTENSION);

  a_state_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_push && push_code == `BW_OP_STATE |-> op_data[`BW_OP_AUCTION_KIND] <=
      `BW_AUCTION_VOLATILITY);

  a_kind_write_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      kind_write |-> kind_written <= `BW_AUCTION_VOLATILITY);

  a_no_record_in_draw :
  assert property (@(posedge clk) disable iff (!rst_n) op_push && push_book |-> !exec_pending);

  // Keep a waiting end ahead of ends reached after it was offered
  reg                       wait_valid_reg;
  reg [    `BW_INSTR_W-1:0] wait_instr_reg;
  reg [NUM_INSTRUMENTS-1:0] wait_seen_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg <= 1'b0;
      wait_instr_reg <= {`BW_INSTR_W{1'b0}};
      wait_seen_reg  <= {NUM_INSTRUMENTS{1'b0}};
    end else begin
      wait_valid_reg <= fire_valid && !fire_taken;
      wait_instr_reg <= fire_instr;
      wait_seen_reg  <= ends_reached_before;
    end
  end

  // The engine sees an end from the cycle after its time is reached until its UNCROSS op
  // has left the lane, and nothing else
  a_end_waiting_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) time_reached || lane_busy |=> end_waiting);

  a_end_waiting_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_waiting |-> $past(time_reached || lane_busy));

  // The engine's hint of a record op marks a token in its first cycle at the execute stage
  a_record_next_token :
  assert property (@(posedge clk) disable iff (!rst_n) record_next |-> exec_token);

  a_waiting_end_not_overtaken :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_valid_reg && fire_valid && fire_instr != wait_instr_reg && ends_reached[wait_instr_reg] |->
      wait_seen_reg[fire_instr]);

endmodule

bind bw_ctl bw_ctl_checker #(
    .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
    .HOLD_DEPTH     (HOLD_DEPTH)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_tok_valid        (s_tok_valid),
    .s_tok_ready        (s_tok_ready),
    .s_tok_data         (s_tok_data),
    .m_op_valid         (m_op_valid),
    .m_op_ready         (m_op_ready),
    .m_op_data          (m_op_data),
    .m_uncross_valid    (m_uncross_valid),
    .m_uncross_ready    (m_uncross_ready),
    .m_uncross_data     (m_uncross_data),
    .lane_busy          (u_send.lane_valid_reg),
    .time_reached       (time_reached),
    .end_waiting        (end_waiting),
    .record_next        (record_next),
    .exec_token         (b_valid && b_event == EV_TOKEN),
    .out_ready          (u_send.fifo_ready),
    .exec_event_fire    (sel_fire),
    .exec_taken         (a_valid),
    .commit_valid       (commit_valid),
    .commit_data        (commit_data),
    .cmd_done_valid     (cmd_done_valid),
    .cmd_done_instrument(cmd_done_instrument),
    .hold_used          (hold_used),
    .hold_high          (hold_high),
    .stamp_pop          (stamp_pop),
    .stamp_front_valid  (stamp_front_valid),
    .op_push            (b_exec && d_op_push),
    .op_data            (d_op),
    .op_phase           (b_phase),
    .append_valid       (b_exec && d_append),
    .read_valid         (hold_read_valid),
    .pop_valid          (b_exec && d_pop),
    .extend_valid       (u_phase.x_valid_reg),
    .extend_instr       (u_phase.x_instr_reg),
    .fresh_count        (u_hold.fresh_reg),
    .free_count         (u_hold.free_count),
    .append_cmd         (b_exec && d_append && b_is_cmd),
    .append_instr       (b_instr),
    .pop_cmd            (b_exec && d_pop && b_is_cmd),
    .pop_instr          (rp_instr),
    .notice_phase       (u_phase.phase_reg[notice_index]),
    .notice_pending     (u_done.done_pending_reg[notice_index]),
    .replay_request     (b_exec && d_replay_req),
    .replay_active      (rp_active),
    .replay_instr       (rp_instr),
    .exec_instr         (b_instr),
    .draw_start         (b_exec && d_draw),
    .draw_finish        (finish_valid),
    .finish_pending     (u_phase.draw_pending_reg[finish_index]),
    .finish_phase       (u_phase.phase_reg[finish_index]),
    .exec_pending       (b_pending),
    .draw_queue_push    (u_draw.add_valid_reg),
    .draw_queue_ready   (u_draw.done_push_ready),
    .op_auction_kind    (b_auction_kind),
    .kind_write         (b_exec && d_kind_we),
    .kind_written       (cfg_auction_kind),
    .fire_valid         (fire_valid),
    .fire_taken         (sel_fire),
    .fire_instr         (fire_instr),
    .ends_reached       (u_ends.reached),
    .ends_reached_before(u_ends.reached_reg)
);
