// Engine op arbiter proof harness

`include "bw_defs.vh"

module bw_formal_arb #(
    // Open UNCROSS ops at which the harness stops offering more
    parameter integer OPEN_MAX = 6
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    enable,
    input  wire                    rec_request,
    input  wire                    end_request,
    input  wire                    unx_request,
    input  wire [`BW_OPCODE_W-1:0] unx_pick,
    input  wire                    ind_request,
    input  wire                    end_waiting,
    input  wire                    record_next,
    input  wire                    uncross_due,
    input  wire                    notice_request,
    input  wire                    op_ready,
    output wire                    rec_fire,
    output wire                    end_fire,
    output wire                    unx_fire,
    output wire                    ind_fire
);

  localparam integer OP_W = `BW_OP_W;
  localparam integer OPEN_W = 4;
  localparam integer COUNT_W = 6;
  localparam [COUNT_W-1:0] COUNT_TOP = {COUNT_W{1'b1}};
  localparam integer LIGHT_WAIT_MAX = 31;
  localparam integer LIGHT_OWED = 31;
  localparam integer LIGHT_TURN_MAX = 33;

  // The proof starts from this value, and the testbench drives reset itself
  /* verilator lint_off PROCASSINIT */
  reg first_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Start the proof in reset
  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  // Requesters hold an op until it is taken, and keep its code
  reg                     rec_valid_reg;
  reg                     end_valid_reg;
  reg                     unx_valid_reg;
  reg  [`BW_OPCODE_W-1:0] unx_code_reg;
  reg                     ind_valid_reg;
  reg  [      OPEN_W-1:0] open_reg;

  wire                    s_rec_ready;
  wire                    s_end_ready;
  wire                    s_unx_ready;
  wire                    s_ind_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    m_op_valid;
  wire [        OP_W-1:0] m_op_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Offer an UNCROSS op only while few are open, so that the arbiter's count stays in range
  wire                    room = (open_reg < OPEN_MAX);
  wire                    unx_uncross_pick = (unx_pick == `BW_OP_UNCROSS);
  wire                    unx_uncross = (unx_code_reg == `BW_OP_UNCROSS);
  wire                    notice = rst_n && notice_request && (open_reg != {OPEN_W{1'b0}});

  assign rec_fire = rec_valid_reg && s_rec_ready;
  assign end_fire = end_valid_reg && s_end_ready;
  assign unx_fire = unx_valid_reg && s_unx_ready;
  assign ind_fire = ind_valid_reg && s_ind_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 1'b0;
      end_valid_reg <= 1'b0;
      unx_valid_reg <= 1'b0;
      ind_valid_reg <= 1'b0;
    end else begin
      if (!rec_valid_reg || rec_fire) rec_valid_reg <= rec_request;
      if (!end_valid_reg || end_fire) end_valid_reg <= end_request && room;
      if (!unx_valid_reg || unx_fire) unx_valid_reg <= unx_request && (room || !unx_uncross_pick);
      if (!ind_valid_reg || ind_fire) ind_valid_reg <= ind_request;
    end
  end

  always @(posedge clk) begin
    if (!unx_valid_reg || unx_fire) unx_code_reg <= unx_pick;
  end

  // Count UNCROSS ops granted and not yet noticed, and notice only one of them
  wire uncross_grant = end_fire || (unx_fire && unx_uncross);
  always @(posedge clk) begin
    if (!rst_n) open_reg <= {OPEN_W{1'b0}};
    else if (uncross_grant && !notice) open_reg <= open_reg + 1'b1;
    else if (notice && !uncross_grant) open_reg <= open_reg - 1'b1;
  end

  wire [OP_W-1:0] rec_data = {{(OP_W - `BW_OPCODE_W) {1'b0}}, `BW_OP_ADD};
  wire [OP_W-1:0] end_data = {{(OP_W - `BW_OPCODE_W) {1'b0}}, `BW_OP_UNCROSS};
  wire [OP_W-1:0] unx_data = {{(OP_W - `BW_OPCODE_W) {1'b0}}, unx_code_reg};
  wire [OP_W-1:0] ind_data = {{(OP_W - `BW_OPCODE_W) {1'b0}}, `BW_OP_INDICATIVE};

  bw_eng_arb u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .s_rec_valid   (rec_valid_reg),
      .s_rec_ready   (s_rec_ready),
      .s_rec_data    (rec_data),
      .s_end_valid   (end_valid_reg),
      .s_end_ready   (s_end_ready),
      .s_end_data    (end_data),
      .end_waiting   (end_waiting),
      .record_next   (record_next),
      .s_unx_valid   (unx_valid_reg),
      .s_unx_ready   (s_unx_ready),
      .s_unx_data    (unx_data),
      .uncross_due   (uncross_due),
      .uncross_notice(notice),
      .s_ind_valid   (ind_valid_reg),
      .s_ind_ready   (s_ind_ready),
      .s_ind_data    (ind_data),
      .m_op_valid    (m_op_valid),
      .m_op_ready    (op_ready),
      .m_op_data     (m_op_data)
  );

  // Classify the waiting uncross op as the engine checker does
  wire unx_light = (unx_code_reg == `BW_OP_EXPORT) || (unx_code_reg == `BW_OP_PURGE) ||
      (unx_code_reg == `BW_OP_FENCE) || (unx_code_reg == `BW_OP_DONE);
  wire hold = uncross_due || (open_reg != {OPEN_W{1'b0}});

  // Count grants that a waiting op sees, saturating
  reg [COUNT_W-1:0] light_waited_reg;
  reg [COUNT_W-1:0] light_turns_reg;
  wire light_waits = unx_valid_reg && unx_light && !s_unx_ready;
  wire [1:0] turn_grants = {1'b0, end_fire} + {1'b0, rec_fire};

  always @(posedge clk) begin
    if (!rst_n || !light_waits) light_waited_reg <= {COUNT_W{1'b0}};
    else if (rec_fire && light_waited_reg != COUNT_TOP) light_waited_reg <= light_waited_reg + 1'b1;
    if (!rst_n || !light_waits) light_turns_reg <= {COUNT_W{1'b0}};
    else if (light_turns_reg < COUNT_TOP - 1'b1) light_turns_reg <= light_turns_reg + turn_grants;
  end

  // Conditions of the properties below. The engine checker bound to bw_eng holds the
  // same properties as concurrent assertions for simulation.
  wire light_held_now = end_waiting && record_next && unx_valid_reg && unx_light;
  wire light_for_end = end_waiting && !hold && rec_valid_reg && unx_valid_reg && unx_light && s_unx_ready;
  wire record_for_end = end_waiting && !hold && rec_fire && unx_valid_reg && unx_light;

  // Keep light ops out of a cycle in which a record op may come for a flagged end
  always @(*) begin
    if (rst_n && !first_reg && light_held_now) assert (!s_unx_ready);
  end

  // Let a light op pass a waiting record op for a flagged end only when it is owed its turn
  always @(*) begin
    if (rst_n && !first_reg && light_for_end) assert (light_turns_reg >= LIGHT_OWED);
  end

  // Keep the wait bounds of light ops with the flag free
  always @(*) begin
    if (rst_n && !first_reg) begin
      assert (light_waited_reg <= LIGHT_WAIT_MAX);
      assert (light_turns_reg <= LIGHT_TURN_MAX);
    end
  end

  // Count free slots in a row that a flagged end leaves empty while a light op waits and
  // phase control pushes no record op
  localparam integer LEFT_MAX = 3;
  reg [2:0] left_reg;
  wire slot_left = enable && (!m_op_valid || op_ready) && unx_valid_reg && unx_light &&
      !s_unx_ready && !rec_fire && !end_fire && !(end_waiting && record_next);

  always @(posedge clk) begin
    if (!rst_n || !slot_left) left_reg <= 3'd0;
    else if (left_reg != 3'd7) left_reg <= left_reg + 1'b1;
  end

  // Never leave more than three free slots in a row empty for a flagged end
  always @(*) begin
    if (rst_n && !first_reg) assert (left_reg <= LEFT_MAX);
  end

  // Never leave a free slot empty while a record op waits for a flagged end, unless the
  // record op hint holds a light op that is owed its turn
  wire record_left = end_waiting && !hold && !record_next && rec_valid_reg && enable &&
      (!m_op_valid || op_ready) && !rec_fire && !end_fire && !s_unx_ready;

  always @(*) begin
    if (rst_n && !first_reg) assert (!record_left);
  end

  // Reach both rules and a light op owed its turn under a flagged end
  always @(*) begin
    if (rst_n && !first_reg) begin
      cover (light_held_now && rec_valid_reg);
      cover (record_for_end);
      cover (light_for_end);
      cover (left_reg == LEFT_MAX);
    end
  end

endmodule
