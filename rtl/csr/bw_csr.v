// APB register file, commands and interrupts

`include "bw_defs.vh"

module bw_csr #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer ORDERS_LOG2     = 15,
    parameter integer LEVELS_LOG2     = 13
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  s_apb_psel,
    input  wire                                  s_apb_penable,
    input  wire                                  s_apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Addresses are word aligned
    input  wire [                          11:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                          31:0] s_apb_pwdata,
    input  wire [                           3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection is ignored
    input  wire [                           2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                  s_apb_pready,
    output wire [                          31:0] s_apb_prdata,
    output wire                                  s_apb_pslverr,
    output wire                                  irq,
    input  wire                                  init_done,
    output wire [                           2:0] cfg_tier_count,
    output wire [     `BW_TIERS*`BW_PRICE_W-1:0] cfg_tier_lower,
    output wire [ `BW_TIERS*`BW_TICK_SIZE_W-1:0] cfg_tier_size,
    output wire [`BW_TIERS*`BW_TICK_RECIP_W-1:0] cfg_tier_recip,
    output wire [     `BW_TIERS*`BW_GTICK_W-1:0] cfg_tier_base,
    output wire [                          31:0] cfg_lot_size,
    output wire [           `BW_LOT_RECIP_W-1:0] cfg_lot_recip,
    output wire [               `BW_PRICE_W-1:0] cfg_ref_price,
    output wire [               `BW_PRICE_W-1:0] cfg_max_price,
    output wire [                `BW_TICK_W-1:0] cfg_collar_lo,
    output wire [                `BW_TICK_W-1:0] cfg_collar_hi,
    output wire [                `BW_TICK_W-1:0] cfg_ext_step,
    output wire [                           7:0] cfg_ext_max,
    output wire [                `BW_TIME_W-1:0] cfg_ext_duration,
    output wire [                `BW_TIME_W-1:0] cfg_end,
    output wire [                 `BW_QTY_W-1:0] cfg_max_quantity,
    output wire [              `BW_WINDOW_W-1:0] cfg_random_window,
    output wire [                `BW_LFSR_W-1:0] cfg_random_seed,
    output wire [            `BW_INTERVAL_W-1:0] cfg_ind_interval,
    input  wire                                  ind_published_pulse,
    input  wire                                  ind_abandoned_pulse,
    output wire                                  m_cmd_valid,
    input  wire                                  m_cmd_ready,
    output wire [               `BW_INSTR_W-1:0] m_cmd_instrument,
    output wire [                 `BW_CMD_W-1:0] m_cmd_code,
    output wire [                          15:0] m_cmd_frames,
    input  wire                                  cmd_done_valid,
    input  wire [               `BW_INSTR_W-1:0] cmd_done_instrument,
    input  wire [                           1:0] cmd_done_result,
    output wire [               `BW_INSTR_W-1:0] phase_select,
    input  wire [               `BW_PHASE_W-1:0] phase_value,
    input  wire [                           7:0] phase_ext_count,
    input  wire                                  reject_valid,
    input  wire [              `BW_REASON_W-1:0] reject_reason,
    input  wire [                          15:0] orders_live,
    input  wire [                          15:0] levels_live,
    input  wire [                           3:0] oid_stash_used,
    input  wire [                           3:0] lvl_stash_used,
    input  wire [                           8:0] hold_used,
    input  wire [                           8:0] hold_high,
    input  wire                                  hold_overflow,
    input  wire [                          15:0] quarantine,
    input  wire                                  quarantine_set,
    input  wire [                          15:0] frame_count
);

  // Register offsets
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_VERSION = 12'h004;
  localparam [11:0] ADDR_GEOMETRY = 12'h008;
  localparam [11:0] ADDR_STATUS = 12'h00C;
  localparam [11:0] ADDR_IRQ_RAW = 12'h010;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h018;
  localparam [11:0] ADDR_STASH_THRESHOLD = 12'h01C;
  localparam [11:0] ADDR_MAX_QUANTITY = 12'h020;
  localparam [11:0] ADDR_ORDERS_LIVE = 12'h024;
  localparam [11:0] ADDR_LEVELS_LIVE = 12'h028;
  localparam [11:0] ADDR_STASH_USE = 12'h02C;
  localparam [11:0] ADDR_HOLD_USE = 12'h030;
  localparam [11:0] ADDR_QUARANTINE = 12'h034;
  localparam [11:0] ADDR_IND_PUBLISHED = 12'h038;
  localparam [11:0] ADDR_IND_ABANDONED = 12'h03C;
  localparam [11:0] ADDR_CMD = 12'h040;
  localparam [11:0] ADDR_CMD_STATUS = 12'h044;
  localparam [11:0] ADDR_PHASE_SELECT = 12'h048;
  localparam [11:0] ADDR_PHASE = 12'h04C;
  localparam [11:0] ADDR_TIER_COUNT = 12'h080;
  localparam [11:0] ADDR_LOT_SIZE = 12'h084;
  localparam [11:0] ADDR_LOT_RECIP_LO = 12'h088;
  localparam [11:0] ADDR_LOT_RECIP_HI = 12'h08C;
  localparam [11:0] ADDR_REF_PRICE_LO = 12'h090;
  localparam [11:0] ADDR_REF_PRICE_HI = 12'h094;
  localparam [11:0] ADDR_MAX_PRICE_LO = 12'h098;
  localparam [11:0] ADDR_MAX_PRICE_HI = 12'h09C;
  localparam [11:0] ADDR_COLLAR = 12'h0A0;
  localparam [11:0] ADDR_EXTENSION = 12'h0A4;
  localparam [11:0] ADDR_EXT_DURATION_LO = 12'h0A8;
  localparam [11:0] ADDR_EXT_DURATION_HI = 12'h0AC;
  localparam [11:0] ADDR_END_LO = 12'h0B0;
  localparam [11:0] ADDR_END_HI = 12'h0B4;
  localparam [11:0] ADDR_RANDOM_WINDOW_LO = 12'h0B8;
  localparam [11:0] ADDR_RANDOM_WINDOW_HI = 12'h0BC;
  localparam [11:0] ADDR_RANDOM_SEED = 12'h0C0;
  localparam [11:0] ADDR_IND_INTERVAL = 12'h0C4;

  // Tier window at 0x100 + 0x20 t and counter window at 0x200 + 4 r
  localparam integer WORD_W = 10;
  localparam [4:0] TIER_WINDOW = 5'b00010;
  localparam [2:0] COUNTER_WINDOW = 3'b001;
  localparam [2:0] TIER_LOWER_LO = 3'd0;
  localparam [2:0] TIER_LOWER_HI = 3'd1;
  localparam [2:0] TIER_TICK_SIZE = 3'd2;
  localparam [2:0] TIER_RECIP_LO = 3'd3;
  localparam [2:0] TIER_RECIP_HI = 3'd4;
  localparam [2:0] TIER_BASE_LO = 3'd5;
  localparam [2:0] TIER_BASE_HI = 3'd6;

  // Fixed values
  localparam [31:0] ID_VALUE = 32'h42574155;
  localparam [31:0] VERSION_VALUE = 32'h00010000;
  localparam [15:0] GEOMETRY_INSTRUMENTS = NUM_INSTRUMENTS[15:0];
  localparam [7:0] GEOMETRY_ORDERS = ORDERS_LOG2[7:0];
  localparam [7:0] GEOMETRY_LEVELS = LEVELS_LOG2[7:0];
  localparam [`BW_INSTR_W:0] INSTR_LIMIT = NUM_INSTRUMENTS[`BW_INSTR_W:0];
  localparam [3:0] STASH_THRESHOLD_RESET = 4'd6;
  localparam [31:0] MAX_QUANTITY_RESET = 32'd1000000000;
  localparam [2:0] TIER_COUNT_MIN = 3'd1;
  localparam [2:0] TIER_COUNT_MAX = 3'd4;

  localparam integer PRICE_W = `BW_PRICE_W;
  localparam integer HALF_W = 32;
  localparam integer SIZE_W = `BW_TICK_SIZE_W;
  localparam integer RECIP_W = `BW_TICK_RECIP_W;
  localparam integer BASE_W = `BW_GTICK_W;
  localparam integer TICK_W = `BW_TICK_W;
  localparam integer INSTR_W = `BW_INSTR_W;
  localparam integer IRQ_W = `BW_IRQ_W;
  localparam integer WINDOW_W = `BW_WINDOW_W;
  localparam integer IND_COUNT_W = 32;
  localparam integer CMD_FIFO_DEPTH = 4;
  localparam integer CMD_FIFO_COUNT_W = 3;
  localparam integer FRAME_COUNT_W = 16;
  localparam integer CMD_ENTRY_W = FRAME_COUNT_W + INSTR_W + `BW_CMD_W;
  localparam integer CMD_CODE_FIELD = INSTR_W;
  localparam integer CMD_FRAMES_FIELD = INSTR_W + `BW_CMD_W;

  // APB access decode
  wire apb_access = s_apb_psel && s_apb_penable;
  wire apb_setup = s_apb_psel && !s_apb_penable;

  // Capture the address and command word in the setup phase, so the access phase decodes
  // from flops. They take no reset because an access phase always follows a setup phase.
  localparam integer CMD_CODE_LSB = 8;
  localparam integer CMD_INSTR_LANE = 0;
  localparam integer CMD_CODE_LANE = 1;
  reg [WORD_W-1:0] word_reg;
  reg [`BW_INSTR_W-1:0] new_instr_reg;
  reg [`BW_CMD_W-1:0] new_code_reg;
  reg [`BW_INSTR_W-1:0] cmd_instr_reg;
  reg [`BW_CMD_W-1:0] cmd_code_reg;

  always @(posedge clk) begin
    if (apb_setup) begin
      word_reg <= s_apb_paddr[11:2];
      new_instr_reg <= s_apb_pstrb[CMD_INSTR_LANE] ? s_apb_pwdata[`BW_INSTR_W-1:0] : cmd_instr_reg;
      new_code_reg  <= s_apb_pstrb[CMD_CODE_LANE] ? s_apb_pwdata[CMD_CODE_LSB+:`BW_CMD_W] : cmd_code_reg;
    end
  end

  wire [WORD_W-1:0] word = word_reg;
  wire tier_window = (word[9:5] == TIER_WINDOW);
  wire [1:0] tier_index = word[4:3];
  wire [2:0] tier_field = word[2:0];
  wire counter_window = (word[9:7] == COUNTER_WINDOW);
  wire [`BW_REASON_W-1:0] counter_reason = {1'b0, word[6:0]};

  // Registers
  reg [IRQ_W-1:0] irq_raw_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [3:0] stash_threshold_reg;
  reg [31:0] max_quantity_reg;
  reg [1:0] cmd_result_reg;
  reg [INSTR_W-1:0] cmd_result_instr_reg;
  reg cmd_any_done_reg;
  reg [INSTR_W-1:0] phase_select_reg;
  reg [NUM_INSTRUMENTS-1:0] inflight_reg;

  // Staging registers
  reg [2:0] tier_count_reg;
  reg [31:0] lot_size_reg;
  reg [`BW_LOT_RECIP_W-1:0] lot_recip_reg;
  reg [PRICE_W-1:0] ref_price_reg;
  reg [PRICE_W-1:0] max_price_reg;
  reg [TICK_W-1:0] collar_lo_reg;
  reg [TICK_W-1:0] collar_hi_reg;
  reg [TICK_W-1:0] ext_step_reg;
  reg [7:0] ext_max_reg;
  reg [`BW_TIME_W-1:0] ext_duration_reg;
  reg [`BW_TIME_W-1:0] end_reg;
  reg [WINDOW_W-1:0] random_window_reg;
  reg [`BW_LFSR_W-1:0] random_seed_reg;
  reg [`BW_INTERVAL_W-1:0] ind_interval_reg;
  reg [IND_COUNT_W-1:0] ind_published_reg;
  reg [IND_COUNT_W-1:0] ind_abandoned_reg;
  reg [`BW_TIERS*PRICE_W-1:0] tier_lower_reg;
  reg [`BW_TIERS*SIZE_W-1:0] tier_size_reg;
  reg [`BW_TIERS*RECIP_W-1:0] tier_recip_reg;
  reg [`BW_TIERS*BASE_W-1:0] tier_base_reg;

  wire any_inflight = |inflight_reg;
  wire [31:0] cmd_image = {22'd0, cmd_code_reg, 1'b0, cmd_instr_reg};

  // Widen the in-flight bits to every instrument code
  localparam integer INSTR_SPACE = 1 << INSTR_W;
  reg [INSTR_SPACE-1:0] inflight_wide;

  always @* begin
    inflight_wide = {INSTR_SPACE{1'b0}};
    inflight_wide[NUM_INSTRUMENTS-1:0] = inflight_reg;
  end
  wire [31:0] counter_count;

  wire phase_select_ok = ({1'b0, phase_select_reg} < INSTR_LIMIT);
  wire phase_inflight = phase_select_ok && inflight_wide[phase_select_reg];

  wire [PRICE_W-1:0] sel_lower = tier_lower_reg[tier_index*PRICE_W+:PRICE_W];
  wire [SIZE_W-1:0] sel_size = tier_size_reg[tier_index*SIZE_W+:SIZE_W];
  wire [RECIP_W-1:0] sel_recip = tier_recip_reg[tier_index*RECIP_W+:RECIP_W];
  wire [BASE_W-1:0] sel_base = tier_base_reg[tier_index*BASE_W+:BASE_W];

  // Decode the address into a read image and its access class
  reg [31:0] read_image;
  reg reg_mapped;
  reg reg_writable;
  reg reg_staging;

  always @* begin
    read_image   = 32'd0;
    reg_mapped   = 1'b1;
    reg_writable = 1'b0;
    reg_staging  = 1'b0;
    if (tier_window) begin
      reg_writable = 1'b1;
      reg_staging  = 1'b1;
      case (tier_field)
        TIER_LOWER_LO:  read_image = sel_lower[HALF_W-1:0];
        TIER_LOWER_HI:  read_image = sel_lower[PRICE_W-1:HALF_W];
        TIER_TICK_SIZE: read_image = sel_size;
        TIER_RECIP_LO:  read_image = sel_recip[HALF_W-1:0];
        TIER_RECIP_HI:  read_image[RECIP_W-HALF_W-1:0] = sel_recip[RECIP_W-1:HALF_W];
        TIER_BASE_LO:   read_image = sel_base[HALF_W-1:0];
        TIER_BASE_HI:   read_image[BASE_W-HALF_W-1:0] = sel_base[BASE_W-1:HALF_W];
        default: begin
          reg_mapped   = 1'b0;
          reg_writable = 1'b0;
          reg_staging  = 1'b0;
        end
      endcase
    end else if (counter_window) begin
      reg_mapped   = (counter_reason >= `BW_RSN_MAC_ERROR) && (counter_reason <= `BW_RSN_LEVEL_TABLE_FULL);
      reg_writable = reg_mapped;
      read_image = counter_count;
    end else begin
      case (word)
        ADDR_ID[11:2]: read_image = ID_VALUE;
        ADDR_VERSION[11:2]: read_image = VERSION_VALUE;
        ADDR_GEOMETRY[11:2]: read_image = {GEOMETRY_LEVELS, GEOMETRY_ORDERS, GEOMETRY_INSTRUMENTS};
        ADDR_STATUS[11:2]: read_image = {30'd0, any_inflight, init_done};
        ADDR_IRQ_RAW[11:2]: begin
          read_image[IRQ_W-1:0] = irq_raw_reg;
          reg_writable = 1'b1;
        end
        ADDR_IRQ_ENABLE[11:2]: begin
          read_image[IRQ_W-1:0] = irq_enable_reg;
          reg_writable = 1'b1;
        end
        ADDR_IRQ_STATUS[11:2]: read_image[IRQ_W-1:0] = irq_raw_reg & irq_enable_reg;
        ADDR_STASH_THRESHOLD[11:2]: begin
          read_image[3:0] = stash_threshold_reg;
          reg_writable = 1'b1;
        end
        ADDR_MAX_QUANTITY[11:2]: begin
          read_image   = max_quantity_reg;
          reg_writable = 1'b1;
        end
        ADDR_ORDERS_LIVE[11:2]: read_image[15:0] = orders_live;
        ADDR_LEVELS_LIVE[11:2]: read_image[15:0] = levels_live;
        ADDR_STASH_USE[11:2]: read_image = {20'd0, lvl_stash_used, 4'd0, oid_stash_used};
        ADDR_HOLD_USE[11:2]: read_image = {7'd0, hold_high, 7'd0, hold_used};
        ADDR_QUARANTINE[11:2]: read_image[15:0] = quarantine;
        ADDR_IND_PUBLISHED[11:2]: begin
          read_image   = ind_published_reg;
          reg_writable = 1'b1;
        end
        ADDR_IND_ABANDONED[11:2]: begin
          read_image   = ind_abandoned_reg;
          reg_writable = 1'b1;
        end
        ADDR_CMD[11:2]: begin
          read_image   = cmd_image;
          reg_writable = 1'b1;
        end
        ADDR_CMD_STATUS[11:2]:
        read_image = {15'd0, cmd_any_done_reg, 1'b0, cmd_result_instr_reg, 6'd0, cmd_result_reg};
        ADDR_PHASE_SELECT[11:2]: begin
          read_image[INSTR_W-1:0] = phase_select_reg;
          reg_writable = 1'b1;
        end
        ADDR_PHASE[11:2]:
        read_image = {16'd0, phase_ext_count, 3'd0, phase_inflight, 1'b0, phase_value};
        ADDR_TIER_COUNT[11:2]: read_image[2:0] = tier_count_reg;
        ADDR_LOT_SIZE[11:2]: read_image = lot_size_reg;
        ADDR_LOT_RECIP_LO[11:2]: read_image = lot_recip_reg[HALF_W-1:0];
        ADDR_LOT_RECIP_HI[11:2]: read_image[0] = lot_recip_reg[HALF_W];
        ADDR_REF_PRICE_LO[11:2]: read_image = ref_price_reg[HALF_W-1:0];
        ADDR_REF_PRICE_HI[11:2]: read_image = ref_price_reg[PRICE_W-1:HALF_W];
        ADDR_MAX_PRICE_LO[11:2]: read_image = max_price_reg[HALF_W-1:0];
        ADDR_MAX_PRICE_HI[11:2]: read_image = max_price_reg[PRICE_W-1:HALF_W];
        ADDR_COLLAR[11:2]: read_image = {5'd0, collar_hi_reg, 5'd0, collar_lo_reg};
        ADDR_EXTENSION[11:2]: read_image = {8'd0, ext_max_reg, 5'd0, ext_step_reg};
        ADDR_EXT_DURATION_LO[11:2]: read_image = ext_duration_reg[HALF_W-1:0];
        ADDR_EXT_DURATION_HI[11:2]: read_image = ext_duration_reg[PRICE_W-1:HALF_W];
        ADDR_END_LO[11:2]: read_image = end_reg[HALF_W-1:0];
        ADDR_END_HI[11:2]: read_image = end_reg[PRICE_W-1:HALF_W];
        ADDR_RANDOM_WINDOW_LO[11:2]: read_image = random_window_reg[HALF_W-1:0];
        ADDR_RANDOM_WINDOW_HI[11:2]:
        read_image[WINDOW_W-HALF_W-1:0] = random_window_reg[WINDOW_W-1:HALF_W];
        ADDR_RANDOM_SEED[11:2]: read_image = random_seed_reg;
        ADDR_IND_INTERVAL[11:2]: read_image = ind_interval_reg;
        default: reg_mapped = 1'b0;
      endcase
      if (word >= ADDR_TIER_COUNT[11:2] && word <= ADDR_END_HI[11:2]) begin
        reg_writable = reg_mapped;
        reg_staging  = reg_mapped;
      end
      if (word >= ADDR_RANDOM_WINDOW_LO[11:2] && word <= ADDR_IND_INTERVAL[11:2]) begin
        reg_writable = reg_mapped;
        reg_staging  = reg_mapped;
      end
    end
  end

  // Merge the write data into the current image by byte strobes
  reg [31:0] write_image;
  reg [31:0] strobe_mask;
  integer    lane;

  always @* begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      strobe_mask[lane*8+:8] = {8{s_apb_pstrb[lane]}};
    end
    write_image = (read_image & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
  end

  // Command checks
  wire [INSTR_W-1:0] new_instr = new_instr_reg;
  wire [`BW_CMD_W-1:0] new_code = new_code_reg;
  wire cmd_access = apb_access && s_apb_pwrite && reg_mapped && !tier_window && !counter_window &&
      (word == ADDR_CMD[11:2]);
  wire cmd_configure = cmd_access && (new_code == `BW_CMD_CONFIGURE);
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
      if (tier < tier_count_reg && !recip_ok[tier]) tiers_recip_ok = 1'b0;
    end
  end

  wire config_ok = static_ok_reg && tiers_recip_ok && recip_ok[`BW_TIERS];
  wire cmd_refused = !new_instr_ok || new_instr_busy || (new_code == `BW_CMD_NONE) || !cmd_fifo_ready ||
      ((new_code == `BW_CMD_CONFIGURE) && !config_ok);

  wire check_start = cmd_configure && !check_started_reg;
  wire access_ready = !cmd_configure || (check_started_reg && check_done);

  // Hold pready low through the configure check
  always @(posedge clk) begin
    if (!rst_n) check_started_reg <= 1'b0;
    else if (!apb_access || access_ready) check_started_reg <= 1'b0;
    else if (check_start) check_started_reg <= 1'b1;
  end

  // Classify the access
  wire apb_error = !reg_mapped || (s_apb_pwrite && !reg_writable) ||
      (s_apb_pwrite && reg_staging && any_inflight) || (cmd_access && cmd_refused);
  wire apb_done = apb_access && access_ready;
  wire write_commit = apb_done && s_apb_pwrite && !apb_error;
  wire cmd_issue = apb_done && cmd_access && !cmd_refused;
  wire cmd_refuse = apb_done && cmd_access && cmd_refused;

  // Select the register a committed write lands in
  wire write_plain = write_commit && !tier_window && !counter_window;
  wire write_tier = write_commit && tier_window;
  wire [`BW_TIERS-1:0] write_tier_hit = write_tier ? (4'b0001 << tier_index) : 4'b0000;

  // Reciprocal check
  bw_csr_recip_check u_recip_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (check_start),
      .tier_recip(tier_recip_reg),
      .tier_size (tier_size_reg),
      .lot_recip (lot_recip_reg),
      .lot_size  (lot_size_reg),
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
      count_ok_reg <= (tier_count_reg >= TIER_COUNT_MIN) && (tier_count_reg <= TIER_COUNT_MAX);
      for (tier = 1; tier < `BW_TIERS; tier = tier + 1) begin
        lower_hi_gt_reg[tier] <= $signed(
            tier_lower_reg[tier*PRICE_W+HALF_W+:HALF_W]
        ) > $signed(
            tier_lower_reg[(tier-1)*PRICE_W+HALF_W+:HALF_W]
        );
        lower_hi_eq_reg[tier] <= tier_lower_reg[tier*PRICE_W+HALF_W+:HALF_W] ==
            tier_lower_reg[(tier-1)*PRICE_W+HALF_W+:HALF_W];
        lower_lo_gt_reg[tier] <= tier_lower_reg[tier*PRICE_W+:HALF_W] > tier_lower_reg[(tier-1)*PRICE_W+:HALF_W];
      end
      for (tier = 0; tier < `BW_TIERS; tier = tier + 1) begin
        size_nonzero_reg[tier] <= (tier_size_reg[tier*SIZE_W+:SIZE_W] != {SIZE_W{1'b0}});
      end
      lot_nonzero_reg <= (lot_size_reg != 32'd0);
      collar_ok_reg   <= (collar_lo_reg <= `BW_REF_INDEX) && (collar_hi_reg >= `BW_REF_INDEX);
    end
  end

  always @* begin
    static_ok_next = count_ok_reg && lot_nonzero_reg && collar_ok_reg;
    for (tier = 0; tier < `BW_TIERS; tier = tier + 1) begin
      if (tier < tier_count_reg && !size_nonzero_reg[tier]) static_ok_next = 1'b0;
      if (tier >= 1 && tier < tier_count_reg &&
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

  // Record command results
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

  // Write plain registers
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg      <= {IRQ_W{1'b0}};
      stash_threshold_reg <= STASH_THRESHOLD_RESET;
      max_quantity_reg    <= MAX_QUANTITY_RESET;
      cmd_instr_reg       <= {INSTR_W{1'b0}};
      cmd_code_reg        <= `BW_CMD_NONE;
      phase_select_reg    <= {INSTR_W{1'b0}};
      tier_count_reg      <= 3'd0;
      lot_size_reg        <= 32'd0;
      lot_recip_reg       <= {`BW_LOT_RECIP_W{1'b0}};
      ref_price_reg       <= {PRICE_W{1'b0}};
      max_price_reg       <= {PRICE_W{1'b0}};
      collar_lo_reg       <= {TICK_W{1'b0}};
      collar_hi_reg       <= {TICK_W{1'b0}};
      ext_step_reg        <= {TICK_W{1'b0}};
      ext_max_reg         <= 8'd0;
      ext_duration_reg    <= {PRICE_W{1'b0}};
      end_reg             <= {PRICE_W{1'b0}};
      random_window_reg   <= {WINDOW_W{1'b0}};
      random_seed_reg     <= {`BW_LFSR_W{1'b0}};
      ind_interval_reg    <= {`BW_INTERVAL_W{1'b0}};
    end else begin
      if (apb_done && cmd_access) begin
        cmd_instr_reg <= new_instr;
        cmd_code_reg  <= new_code;
      end
      if (write_plain) begin
        case (word)
          ADDR_IRQ_ENABLE[11:2]: irq_enable_reg <= write_image[IRQ_W-1:0];
          ADDR_STASH_THRESHOLD[11:2]: stash_threshold_reg <= write_image[3:0];
          ADDR_MAX_QUANTITY[11:2]: max_quantity_reg <= write_image;
          ADDR_PHASE_SELECT[11:2]: phase_select_reg <= write_image[INSTR_W-1:0];
          ADDR_TIER_COUNT[11:2]: tier_count_reg <= write_image[2:0];
          ADDR_LOT_SIZE[11:2]: lot_size_reg <= write_image;
          ADDR_LOT_RECIP_LO[11:2]: lot_recip_reg[HALF_W-1:0] <= write_image;
          ADDR_LOT_RECIP_HI[11:2]: lot_recip_reg[HALF_W] <= write_image[0];
          ADDR_REF_PRICE_LO[11:2]: ref_price_reg[HALF_W-1:0] <= write_image;
          ADDR_REF_PRICE_HI[11:2]: ref_price_reg[PRICE_W-1:HALF_W] <= write_image;
          ADDR_MAX_PRICE_LO[11:2]: max_price_reg[HALF_W-1:0] <= write_image;
          ADDR_MAX_PRICE_HI[11:2]: max_price_reg[PRICE_W-1:HALF_W] <= write_image;
          ADDR_COLLAR[11:2]: begin
            collar_lo_reg <= write_image[TICK_W-1:0];
            collar_hi_reg <= write_image[16+:TICK_W];
          end
          ADDR_EXTENSION[11:2]: begin
            ext_step_reg <= write_image[TICK_W-1:0];
            ext_max_reg  <= write_image[23:16];
          end
          ADDR_EXT_DURATION_LO[11:2]: ext_duration_reg[HALF_W-1:0] <= write_image;
          ADDR_EXT_DURATION_HI[11:2]: ext_duration_reg[PRICE_W-1:HALF_W] <= write_image;
          ADDR_END_LO[11:2]: end_reg[HALF_W-1:0] <= write_image;
          ADDR_END_HI[11:2]: end_reg[PRICE_W-1:HALF_W] <= write_image;
          ADDR_RANDOM_WINDOW_LO[11:2]: random_window_reg[HALF_W-1:0] <= write_image;
          ADDR_RANDOM_WINDOW_HI[11:2]:
          random_window_reg[WINDOW_W-1:HALF_W] <= write_image[WINDOW_W-HALF_W-1:0];
          ADDR_RANDOM_SEED[11:2]: random_seed_reg <= write_image;
          ADDR_IND_INTERVAL[11:2]: ind_interval_reg <= write_image;
          default: ;
        endcase
      end
    end
  end

  // Write tier registers
  always @(posedge clk) begin
    if (!rst_n) begin
      tier_lower_reg <= {(`BW_TIERS * PRICE_W) {1'b0}};
      tier_size_reg  <= {(`BW_TIERS * SIZE_W) {1'b0}};
      tier_recip_reg <= {(`BW_TIERS * RECIP_W) {1'b0}};
      tier_base_reg  <= {(`BW_TIERS * BASE_W) {1'b0}};
    end else begin
      for (tier = 0; tier < `BW_TIERS; tier = tier + 1) begin
        if (write_tier_hit[tier]) begin
          case (tier_field)
            TIER_LOWER_LO: tier_lower_reg[tier*PRICE_W+:HALF_W] <= write_image;
            TIER_LOWER_HI: tier_lower_reg[tier*PRICE_W+HALF_W+:HALF_W] <= write_image;
            TIER_TICK_SIZE: tier_size_reg[tier*SIZE_W+:SIZE_W] <= write_image;
            TIER_RECIP_LO: tier_recip_reg[tier*RECIP_W+:HALF_W] <= write_image;
            TIER_RECIP_HI:
            tier_recip_reg[tier*RECIP_W+HALF_W+:RECIP_W-HALF_W] <= write_image[RECIP_W-HALF_W-1:0];
            TIER_BASE_LO: tier_base_reg[tier*BASE_W+:HALF_W] <= write_image;
            TIER_BASE_HI:
            tier_base_reg[tier*BASE_W+HALF_W+:BASE_W-HALF_W] <= write_image[BASE_W-HALF_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  // Reject counters
  wire counter_wrap;

  bw_csr_counters u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .count_valid (reject_valid),
      .count_reason(reject_reason),
      .clear_valid (write_commit && counter_window),
      .clear_reason(counter_reason),
      .read_reason (counter_reason),
      .read_count  (counter_count),
      .wrap        (counter_wrap)
  );

  // Count indicative publications and abandoned scans, with a write winning over a pulse
  wire write_ind_published = write_plain && (word == ADDR_IND_PUBLISHED[11:2]);
  wire write_ind_abandoned = write_plain && (word == ADDR_IND_ABANDONED[11:2]);

  always @(posedge clk) begin
    if (!rst_n) begin
      ind_published_reg <= {IND_COUNT_W{1'b0}};
      ind_abandoned_reg <= {IND_COUNT_W{1'b0}};
    end else begin
      if (write_ind_published) ind_published_reg <= {IND_COUNT_W{1'b0}};
      else if (ind_published_pulse) ind_published_reg <= ind_published_reg + 1'b1;
      if (write_ind_abandoned) ind_abandoned_reg <= {IND_COUNT_W{1'b0}};
      else if (ind_abandoned_pulse) ind_abandoned_reg <= ind_abandoned_reg + 1'b1;
    end
  end

  // Raise and clear interrupts, with a set winning over a clear
  reg [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear = (write_plain && word == ADDR_IRQ_RAW[11:2]) ?
      (s_apb_pwdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]) : {IRQ_W{1'b0}};
  wire reject_table_full = reject_valid && (reject_reason >= `BW_RSN_STORE_FULL) &&
      (reject_reason <= `BW_RSN_LEVEL_TABLE_FULL);

  always @* begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[`BW_IRQ_HOLD_OVERFLOW] = hold_overflow;
    irq_set[`BW_IRQ_STASH_HIGH] = (oid_stash_used > stash_threshold_reg) || (lvl_stash_used > stash_threshold_reg);
    irq_set[`BW_IRQ_TABLE_FULL] = reject_table_full;
    irq_set[`BW_IRQ_QUARANTINE] = quarantine_set;
    irq_set[`BW_IRQ_CONFIG_ERROR] = cmd_refuse || (cmd_done_valid && cmd_done_result != `BW_CMDRES_OK);
    irq_set[`BW_IRQ_COUNTER_WRAP] = counter_wrap;
    irq_set[`BW_IRQ_COMMAND_DONE] = cmd_done_valid;
  end

  always @(posedge clk) begin
    if (!rst_n) irq_raw_reg <= {IRQ_W{1'b0}};
    else irq_raw_reg <= (irq_raw_reg & ~irq_clear) | irq_set;
  end

  // Hold pready low while rst_n is low, so that no transfer completes in reset
  assign s_apb_pready      = rst_n && access_ready;
  assign s_apb_pslverr     = s_apb_pready && apb_access && apb_error;
  assign s_apb_prdata      = (apb_access && !s_apb_pwrite) ? read_image : 32'd0;
  assign irq               = |(irq_raw_reg & irq_enable_reg);

  // Staging values
  assign cfg_tier_count    = tier_count_reg;
  assign cfg_tier_lower    = tier_lower_reg;
  assign cfg_tier_size     = tier_size_reg;
  assign cfg_tier_recip    = tier_recip_reg;
  assign cfg_tier_base     = tier_base_reg;
  assign cfg_lot_size      = lot_size_reg;
  assign cfg_lot_recip     = lot_recip_reg;
  assign cfg_ref_price     = ref_price_reg;
  assign cfg_max_price     = max_price_reg;
  assign cfg_collar_lo     = collar_lo_reg;
  assign cfg_collar_hi     = collar_hi_reg;
  assign cfg_ext_step      = ext_step_reg;
  assign cfg_ext_max       = ext_max_reg;
  assign cfg_ext_duration  = ext_duration_reg;
  assign cfg_end           = end_reg;
  assign cfg_max_quantity  = max_quantity_reg;
  assign cfg_random_window = random_window_reg;
  assign cfg_random_seed   = random_seed_reg;
  assign cfg_ind_interval  = ind_interval_reg;
  assign phase_select      = phase_select_reg;

endmodule
