// Register file command path

`include "bw_defs.vh"

module bw_csr_cmd #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input wire clk,
    input wire rst_n,

    // APB access
    input  wire        apb_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the command fields are read
    input  wire [31:0] s_apb_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 3:0] s_apb_pstrb,
    input  wire        cmd_request,
    output wire        cmd_waiting,
    output wire        cmd_respond,
    output wire        cmd_refused,
    output wire        cmd_refuse,
    output wire [31:0] cmd_image,
    output wire [31:0] cmd_status_image,

    // Commands in flight per instrument code
    output wire                          any_inflight,
    output reg  [(1 << `BW_INSTR_W)-1:0] inflight_wide,

    // Staging values under check
    input wire [                           2:0] tier_count,
    input wire [     `BW_TIERS*`BW_PRICE_W-1:0] tier_lower,
    input wire [ `BW_TIERS*`BW_TICK_SIZE_W-1:0] tier_size,
    input wire [`BW_TIERS*`BW_TICK_RECIP_W-1:0] tier_recip,
    input wire [                          31:0] lot_size,
    input wire [           `BW_LOT_RECIP_W-1:0] lot_recip,
    input wire [                `BW_TICK_W-1:0] collar_lo,
    input wire [                `BW_TICK_W-1:0] collar_hi,
    input wire [        `BW_AUCTION_KIND_W-1:0] auction_kind,

    // Commands towards the record path and their results
    input  wire                   init_done,
    input  wire [           15:0] frame_count,
    output wire                   m_cmd_valid,
    input  wire                   m_cmd_ready,
    output wire [`BW_INSTR_W-1:0] m_cmd_instrument,
    output wire [  `BW_CMD_W-1:0] m_cmd_code,
    output wire [           15:0] m_cmd_frames,
    input  wire                   cmd_done_valid,
    input  wire [`BW_INSTR_W-1:0] cmd_done_instrument,
    input  wire [            1:0] cmd_done_result
);

  localparam [`BW_INSTR_W:0] INSTR_LIMIT = NUM_INSTRUMENTS[`BW_INSTR_W:0];
  localparam [2:0] TIER_COUNT_MIN = 3'd1;
  localparam [2:0] TIER_COUNT_MAX = 3'd4;
  localparam [`BW_AUCTION_KIND_W-1:0] AUCTION_KIND_BAD = 2'd3;

  localparam integer PRICE_W = `BW_PRICE_W;
  localparam integer HALF_W = 32;
  localparam integer SIZE_W = `BW_TICK_SIZE_W;
  localparam integer INSTR_W = `BW_INSTR_W;
  localparam integer INSTR_SPACE = 1 << INSTR_W;
  localparam integer CMD_FIFO_DEPTH = 4;
  localparam integer CMD_FIFO_COUNT_W = 3;
  localparam integer FRAME_COUNT_W = 16;
  localparam integer CMD_ENTRY_W = FRAME_COUNT_W + INSTR_W + `BW_CMD_W;
  localparam integer CMD_CODE_FIELD = INSTR_W;
  localparam integer CMD_FRAMES_FIELD = INSTR_W + `BW_CMD_W;
  localparam integer CMD_CODE_LSB = 8;
  localparam integer CMD_INSTR_LANE = 0;
  localparam integer CMD_CODE_LANE = 1;

  reg [INSTR_W-1:0] new_instr_reg;
  reg [`BW_CMD_W-1:0] new_code_reg;
  reg [INSTR_W-1:0] cmd_instr_reg;
  reg [`BW_CMD_W-1:0] cmd_code_reg;
  reg [1:0] cmd_result_reg;
  reg [INSTR_W-1:0] cmd_result_instr_reg;
  reg cmd_any_done_reg;
  reg [NUM_INSTRUMENTS-1:0] inflight_reg;

  // Capture the command word with the request, where the bytes a write leaves
  // out keep the last command's fields. No reset is needed because the word is
  // read only while the request waits.
  always @(posedge clk) begin
    if (cmd_request) begin
      new_instr_reg <= s_apb_pstrb[CMD_INSTR_LANE] ? s_apb_pwdata[INSTR_W-1:0] : cmd_instr_reg;
      new_code_reg  <= s_apb_pstrb[CMD_CODE_LANE] ? s_apb_pwdata[CMD_CODE_LSB+:`BW_CMD_W] : cmd_code_reg;
    end
  end

  assign cmd_image = {22'd0, cmd_code_reg, 1'b0, cmd_instr_reg};
  assign cmd_status_image = {
    15'd0, cmd_any_done_reg, 1'b0, cmd_result_instr_reg, 6'd0, cmd_result_reg
  };

  // Widen the in-flight bits to every instrument code
  always @* begin
    inflight_wide = {INSTR_SPACE{1'b0}};
    inflight_wide[NUM_INSTRUMENTS-1:0] = inflight_reg;
  end

  assign any_inflight = |inflight_reg;

  // Command checks
  wire [INSTR_W-1:0] new_instr = new_instr_reg;
  wire [`BW_CMD_W-1:0] new_code = new_code_reg;
  reg waiting_reg;
  wire cmd_configure = waiting_reg && (new_code == `BW_CMD_CONFIGURE);
  wire new_instr_ok = ({1'b0, new_instr} < INSTR_LIMIT);
  wire new_instr_busy = new_instr_ok && inflight_wide[new_instr];
  wire cmd_fifo_ready;
  wire check_done;
  wire [`BW_TIERS:0] recip_ok;
  reg static_ok_reg;
  reg check_started_reg;

  reg tiers_recip_ok;
  integer tier;

  always @* begin
    tiers_recip_ok = 1'b1;
    for (tier = 0; tier < `BW_TIERS; tier = tier + 1) begin
      if (tier < tier_count && !recip_ok[tier]) tiers_recip_ok = 1'b0;
    end
  end

  wire config_ok = static_ok_reg && tiers_recip_ok && recip_ok[`BW_TIERS];
  assign cmd_refused = !new_instr_ok || new_instr_busy || (new_code == `BW_CMD_NONE) || !cmd_fifo_ready ||
      ((new_code == `BW_CMD_CONFIGURE) && !config_ok) ||
      ((new_code == `BW_CMD_OPEN) && (auction_kind == AUCTION_KIND_BAD));

  wire check_start = cmd_configure && !check_started_reg;

  // Wait one cycle, or through the configure check, then answer
  assign cmd_respond = waiting_reg && (!cmd_configure || (check_started_reg && check_done));
  assign cmd_waiting = waiting_reg;

  always @(posedge clk) begin
    if (!rst_n) waiting_reg <= 1'b0;
    else if (cmd_request) waiting_reg <= 1'b1;
    else if (cmd_respond) waiting_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) check_started_reg <= 1'b0;
    else if (cmd_respond) check_started_reg <= 1'b0;
    else if (check_start) check_started_reg <= 1'b1;
  end

  // Keep the answer until the write completes, so the issue follows what pslverr showed
  reg answered_reg;
  reg refused_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      answered_reg <= 1'b0;
      refused_reg  <= 1'b0;
    end else begin
      answered_reg <= cmd_respond;
      refused_reg  <= cmd_respond && cmd_refused;
    end
  end

  wire cmd_done = apb_done && answered_reg;
  wire cmd_issue = cmd_done && !refused_reg;
  assign cmd_refuse = cmd_done && refused_reg;

  // Reciprocal check
  bw_csr_recip_check u_recip_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (check_start),
      .tier_recip(tier_recip),
      .tier_size (tier_size),
      .lot_recip (lot_recip),
      .lot_size  (lot_size),
      .done      (check_done),
      .recip_ok  (recip_ok)
  );

  // Static configure checks, registered twice to split the 64-bit compares
  reg count_ok_reg;
  reg [`BW_TIERS-1:1] lower_hi_gt_reg;
  reg [`BW_TIERS-1:1] lower_hi_eq_reg;
  reg [`BW_TIERS-1:1] lower_lo_gt_reg;
  reg [`BW_TIERS-1:0] size_nonzero_reg;
  reg lot_nonzero_reg;
  reg collar_ok_reg;
  reg static_ok_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_ok_reg     <= 1'b0;
      lower_hi_gt_reg  <= {(`BW_TIERS - 1) {1'b0}};
      lower_hi_eq_reg  <= {(`BW_TIERS - 1) {1'b0}};
      lower_lo_gt_reg  <= {(`BW_TIERS - 1) {1'b0}};
      size_nonzero_reg <= {`BW_TIERS{1'b0}};
      lot_nonzero_reg  <= 1'b0;
      collar_ok_reg    <= 1'b0;
    end else begin
      count_ok_reg <= (tier_count >= TIER_COUNT_MIN) && (tier_count <= TIER_COUNT_MAX);
      for (tier = 1; tier < `BW_TIERS; tier = tier + 1) begin
        lower_hi_gt_reg[tier] <= $signed(
            tier_lower[tier*PRICE_W+HALF_W+:HALF_W]
        ) > $signed(
            tier_lower[(tier-1)*PRICE_W+HALF_W+:HALF_W]
        );
        lower_hi_eq_reg[tier] <= tier_lower[tier*PRICE_W+HALF_W+:HALF_W] ==
            tier_lower[(tier-1)*PRICE_W+HALF_W+:HALF_W];
        lower_lo_gt_reg[tier] <= tier_lower[tier*PRICE_W+:HALF_W] > tier_lower[(tier-1)*PRICE_W+:HALF_W];
      end
      for (tier = 0; tier < `BW_TIERS; tier = tier + 1) begin
        size_nonzero_reg[tier] <= (tier_size[tier*SIZE_W+:SIZE_W] != {SIZE_W{1'b0}});
      end
      lot_nonzero_reg <= (lot_size != 32'd0);
      collar_ok_reg   <= (collar_lo <= `BW_REF_INDEX) && (collar_hi >= `BW_REF_INDEX);
    end
  end

  always @* begin
    static_ok_next = count_ok_reg && lot_nonzero_reg && collar_ok_reg;
    for (tier = 0; tier < `BW_TIERS; tier = tier + 1) begin
      if (tier < tier_count && !size_nonzero_reg[tier]) static_ok_next = 1'b0;
      if (tier >= 1 && tier < tier_count &&
          !(lower_hi_gt_reg[tier] || (lower_hi_eq_reg[tier] && lower_lo_gt_reg[tier])))
        static_ok_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) static_ok_reg <= 1'b0;
    else static_ok_reg <= static_ok_next;
  end

  // Command FIFO towards the record path. Each entry keeps the frame count seen
  // in the cycle its write completes, which places it among the records.
  wire cmd_fifo_valid;
  wire [CMD_ENTRY_W-1:0] cmd_fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wire [CMD_FIFO_COUNT_W-1:0] cmd_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fifo #(
      .WIDTH  (CMD_ENTRY_W),
      .DEPTH  (CMD_FIFO_DEPTH),
      .COUNT_W(CMD_FIFO_COUNT_W)
  ) u_cmd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cmd_issue),
      .s_ready(cmd_fifo_ready),
      .s_data ({frame_count, new_code, new_instr}),
      .m_valid(cmd_fifo_valid),
      .m_ready(m_cmd_ready && init_done),
      .m_data (cmd_fifo_data),
      .count  (cmd_fifo_count)
  );

  assign m_cmd_valid      = cmd_fifo_valid && init_done;
  assign m_cmd_instrument = cmd_fifo_data[INSTR_W-1:0];
  assign m_cmd_code       = cmd_fifo_data[CMD_CODE_FIELD+:`BW_CMD_W];
  assign m_cmd_frames     = cmd_fifo_data[CMD_FRAMES_FIELD+:FRAME_COUNT_W];

  // Track commands in flight per instrument
  reg     [NUM_INSTRUMENTS-1:0] inflight_set;
  reg     [NUM_INSTRUMENTS-1:0] inflight_clear;
  integer                       instrument;

  always @* begin
    for (instrument = 0; instrument < NUM_INSTRUMENTS; instrument = instrument + 1) begin
      inflight_set[instrument] = cmd_issue && (new_instr == instrument[INSTR_W-1:0]);
      inflight_clear[instrument] = cmd_done_valid && (cmd_done_instrument == instrument[INSTR_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) inflight_reg <= {NUM_INSTRUMENTS{1'b0}};
    else inflight_reg <= (inflight_reg & ~inflight_clear) | inflight_set;
  end

  // Keep the last command written, and record command results
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_instr_reg <= {INSTR_W{1'b0}};
      cmd_code_reg  <= `BW_CMD_NONE;
    end else if (cmd_done) begin
      cmd_instr_reg <= new_instr;
      cmd_code_reg  <= new_code;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_result_reg       <= `BW_CMDRES_OK;
      cmd_result_instr_reg <= {INSTR_W{1'b0}};
      cmd_any_done_reg     <= 1'b0;
    end else if (cmd_done_valid) begin
      cmd_result_reg       <= cmd_done_result;
      cmd_result_instr_reg <= cmd_done_instrument;
      cmd_any_done_reg     <= 1'b1;
    end
  end

endmodule
