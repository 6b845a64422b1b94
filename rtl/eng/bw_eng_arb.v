// Engine op arbiter

`include "bw_defs.vh"

module bw_eng_arb (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                enable,
    input  wire                s_rec_valid,
    output wire                s_rec_ready,
    input  wire [`BW_OP_W-1:0] s_rec_data,
    input  wire                s_end_valid,
    output wire                s_end_ready,
    input  wire [`BW_OP_W-1:0] s_end_data,
    input  wire                end_waiting,
    input  wire                record_next,
    input  wire                s_unx_valid,
    output wire                s_unx_ready,
    input  wire [`BW_OP_W-1:0] s_unx_data,
    input  wire                uncross_due,
    input  wire                uncross_notice,
    input  wire                s_ind_valid,
    output wire                s_ind_ready,
    input  wire [`BW_OP_W-1:0] s_ind_data,
    output wire                m_op_valid,
    input  wire                m_op_ready,
    output wire [`BW_OP_W-1:0] m_op_data
);

  localparam integer STREAK_W = 3;
  localparam [STREAK_W-1:0] STREAK_HEAVY = 3'd3;
  localparam [STREAK_W-1:0] STREAK_MAX = 3'd7;
  localparam integer RUN_W = 6;
  localparam [RUN_W-1:0] RUN_OWED = 6'd31;
  localparam [RUN_W-1:0] RUN_MAX = 6'd32;
  localparam integer BURST_W = 3;
  localparam [BURST_W-1:0] BURST_MORE = 3'd7;
  localparam integer INSIDE_W = 4;
  localparam integer HELD_W = 2;
  localparam [HELD_W-1:0] HELD_MAX = 2'd3;

  // Uncross grants in a row while a record op waits. A light op owed its turn ahead
  // of a waiting lane UNCROSS op is not counted, because that grant comes out of the
  // lane's share, which records wait for anyway.
  reg  [    STREAK_W-1:0] streak_reg;

  // Record and lane grants in a row while a light uncross op waits. The light op is
  // owed its turn at 31, and at 32 once a waiting lane UNCROSS op has gone ahead of it.
  reg  [       RUN_W-1:0] run_reg;

  // Light ops still to grant in the current burst
  reg  [     BURST_W-1:0] burst_reg;

  // UNCROSS ops granted whose notice has not come yet. At most seven are open: one
  // each in the output register, the order store slot, next and current, and three
  // notices in the message queue behind a message that egress holds. The count has
  // one bit of margin over that.
  reg  [    INSIDE_W-1:0] inside_reg;

  // Free grant slots since the last record grant while an end waits
  reg  [      HELD_W-1:0] held_reg;

  // Granted op, held until the engine takes it. The register keeps the grant
  // select and its fan-out over the op word off the path into the op queue.
  reg                     op_valid_reg;
  reg  [    `BW_OP_W-1:0] op_data_reg;

  // Records go first against export, purge, fence and done ops, so a full-rate
  // feed keeps flowing through a large export or purge. A light op granted while
  // no record waits opens a burst of eight, which holds records back for at most
  // seven more light grants. Export and purge ops in a row cost the order store
  // fewer cycles each than one placed between two records. A light op that waits
  // still gets one grant in 32, one more when a lane UNCROSS op passes it. A waiting
  // UNCROSS op ends a burst at once, because the uncross decision budget runs from its end.
  // So does an end that phase control has reached but not yet sent, because it waits
  // for the record ops ahead of it. While such an end waits, no burst opens, and no
  // light op is granted in a cycle in which phase control may push a record op, so that
  // the record op does not find the register holding a light op that the order store
  // cannot take yet.
  wire [`BW_OPCODE_W-1:0] unx_code = s_unx_data[`BW_OP_CODE];
  wire                    unx_export = (unx_code == `BW_OP_EXPORT) || (unx_code == `BW_OP_PURGE);
  wire                    unx_sync = (unx_code == `BW_OP_FENCE) || (unx_code == `BW_OP_DONE);
  wire                    unx_light = unx_export || unx_sync;
  wire                    burst_on = (burst_reg != {BURST_W{1'b0}}) && !s_end_valid && !end_waiting;
  wire                    light_owed = (run_reg >= RUN_OWED);
  wire                    lane_passed = (run_reg == RUN_MAX);
  wire                    heavy_first = (streak_reg < STREAK_HEAVY);
  wire                    share_first = unx_light ? (burst_on || light_owed) : heavy_first;

  // From the grant of an UNCROSS op until its auction op is granted, only allocation's
  // ops and UNCROSS ops enter, so that the engine has drained when the auction op
  // arrives. Other record ops wait, and get one grant after seven uncross grants in a
  // row, which keeps their bound.
  wire                    hold = uncross_due || (inside_reg != {INSIDE_W{1'b0}});
  wire                    streak_full = (streak_reg == STREAK_MAX);
  wire                    unx_first = hold ? !streak_full : share_first;
  wire                    rec_open = !hold || streak_full;

  // UNCROSS ops of the phase unit go first. A light op owed its turn lets one of them
  // pass, so that the lane never waits for a whole order store op, and takes the next
  // grant. A record op never goes while one waits, even after seven uncross grants in a row.
  wire                    slot_free = !op_valid_reg || m_op_ready;
  wire                    end_turn = s_end_valid && !(s_unx_valid && unx_light && lane_passed);
  wire                    rec_wins = !s_unx_valid || !unx_first;
  wire                    rec_turn = !s_end_valid && s_rec_valid && rec_open && rec_wins;
  wire                    light_held = end_waiting && record_next && unx_light;
  wire                    unx_turn = !end_turn && !rec_turn && s_unx_valid && !light_held;

  // While an end waits, leave the first three free slots after a record grant empty rather
  // than fill the output register with a light op, because the end's UNCROSS op can leave
  // the lane in the next cycle and would then wait for the order store to take that light
  // op. A light op owed its turn is never held.
  wire                    end_hold = end_waiting && !hold && unx_light && !light_owed && (held_reg != HELD_MAX);
  wire                    unx_pass = unx_turn && !end_hold;
  wire                    ops_idle = !s_rec_valid && !s_unx_valid && !s_end_valid;
  wire                    ind_turn = s_ind_valid && ops_idle && !hold;
  wire                    grant_ok = enable && slot_free;
  wire                    end_fire = grant_ok && end_turn;
  wire                    rec_fire = grant_ok && rec_turn;
  wire                    unx_fire = grant_ok && unx_pass;
  wire                    ind_fire = grant_ok && ind_turn;

  always @(posedge clk) begin
    if (!rst_n) begin
      streak_reg <= {STREAK_W{1'b0}};
    end else if (rec_fire) begin
      streak_reg <= {STREAK_W{1'b0}};
    end else if (unx_fire && s_rec_valid && !s_end_valid && (streak_reg != STREAK_MAX)) begin
      streak_reg <= streak_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= {RUN_W{1'b0}};
    end else if (unx_fire) begin
      run_reg <= {RUN_W{1'b0}};
    end else if ((rec_fire || end_fire) && s_unx_valid && (run_reg != RUN_MAX)) begin
      run_reg <= run_reg + 1'b1;
    end
  end

  // Count UNCROSS ops in the engine. Only phase control sends them, on their own
  // input, but one on the uncross input is counted too, so that every notice has its grant.
  wire uncross_grant = end_fire || (unx_fire && (unx_code == `BW_OP_UNCROSS));
  always @(posedge clk) begin
    if (!rst_n) inside_reg <= {INSIDE_W{1'b0}};
    else if (uncross_grant && !uncross_notice) inside_reg <= inside_reg + 1'b1;
    else if (uncross_notice && !uncross_grant) inside_reg <= inside_reg - 1'b1;
  end

  // Count free grant slots since the last record grant while an end waits
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {HELD_W{1'b0}};
    end else if (rec_fire || !end_waiting) begin
      held_reg <= {HELD_W{1'b0}};
    end else if (grant_ok && (held_reg != HELD_MAX)) begin
      held_reg <= held_reg + 1'b1;
    end
  end

  // Open, count down and end light bursts
  always @(posedge clk) begin
    if (!rst_n) begin
      burst_reg <= {BURST_W{1'b0}};
    end else if (rec_fire || end_fire || end_waiting) begin
      burst_reg <= {BURST_W{1'b0}};
    end else if (unx_fire) begin
      if (!unx_light) burst_reg <= {BURST_W{1'b0}};
      else if (burst_reg != {BURST_W{1'b0}}) burst_reg <= burst_reg - 1'b1;
      else if (!s_rec_valid) burst_reg <= BURST_MORE;
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
    end else if (slot_free) begin
      op_valid_reg <= end_fire || rec_fire || unx_fire || ind_fire;
    end
  end

  // Indicative ops take only a grant that neither other source wants
  always @(posedge clk) begin
    if (end_fire || rec_fire || unx_fire || ind_fire)
      op_data_reg <= end_turn ? s_end_data :
          (rec_turn ? s_rec_data : (ind_turn ? s_ind_data : s_unx_data));
  end

  assign s_end_ready = grant_ok && end_turn;
  assign s_rec_ready = grant_ok && rec_turn;
  assign s_unx_ready = grant_ok && unx_pass;
  assign s_ind_ready = grant_ok && ind_turn;
  assign m_op_valid  = op_valid_reg;
  assign m_op_data   = op_data_reg;

endmodule
