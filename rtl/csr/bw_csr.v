// APB register file, decode and interrupts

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
    output wire [        `BW_AUCTION_KIND_W-1:0] cfg_auction_kind,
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
    input  wire [        `BW_AUCTION_KIND_W-1:0] phase_kind,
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
  `include "bw_csr_table_addr.vh"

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
  localparam [15:0] VERSION_MAJOR = 16'd1;
  localparam [15:0] VERSION_MINOR = 16'd4;
  localparam [31:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};
  localparam [15:0] GEOMETRY_INSTRUMENTS = NUM_INSTRUMENTS[15:0];
  localparam [7:0] GEOMETRY_ORDERS = ORDERS_LOG2[7:0];
  localparam [7:0] GEOMETRY_LEVELS = LEVELS_LOG2[7:0];
  localparam [`BW_INSTR_W:0] INSTR_LIMIT = NUM_INSTRUMENTS[`BW_INSTR_W:0];
  localparam [3:0] STASH_THRESHOLD_RESET = 4'd6;
  localparam [31:0] MAX_QUANTITY_RESET = 32'd1000000000;

  localparam integer PRICE_W = `BW_PRICE_W;
  localparam integer HALF_W = 32;
  localparam integer SIZE_W = `BW_TICK_SIZE_W;
  localparam integer RECIP_W = `BW_TICK_RECIP_W;
  localparam integer BASE_W = `BW_GTICK_W;
  localparam integer INSTR_W = `BW_INSTR_W;
  localparam integer IRQ_W = `BW_IRQ_W;
  localparam integer WINDOW_W = `BW_WINDOW_W;
  localparam integer IND_COUNT_W = 32;

  // APB transfer phases
  reg pready_reg;
  reg pslverr_reg;
  reg [31:0] prdata_reg;
  wire cmd_waiting;

  wire apb_access = s_apb_psel && s_apb_penable;
  wire apb_setup = s_apb_psel && !s_apb_penable;
  wire apb_done = apb_access && pready_reg;

  // Decide a transfer in its setup phase. An access phase with no response due
  // and no command waiting lost its setup phase to a reset, so it is decided
  // again there to keep the master from waiting forever.
  wire apb_request = apb_setup || (apb_access && !pready_reg && !cmd_waiting);

  // Decode the request address
  wire [WORD_W-1:0] word = s_apb_paddr[11:2];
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
  reg [INSTR_W-1:0] phase_select_reg;
  reg [IND_COUNT_W-1:0] ind_published_reg;
  reg [IND_COUNT_W-1:0] ind_abandoned_reg;

  // Command path
  wire any_inflight;
  wire [(1 << INSTR_W)-1:0] inflight_wide;
  wire [31:0] cmd_image;
  wire [31:0] cmd_status_image;
  wire cmd_respond;
  wire cmd_refused;
  wire cmd_refuse;
  wire [31:0] counter_count;

  wire phase_select_ok = ({1'b0, phase_select_reg} < INSTR_LIMIT);
  wire phase_inflight = phase_select_ok && inflight_wide[phase_select_reg];

  wire [PRICE_W-1:0] sel_lower = cfg_tier_lower[tier_index*PRICE_W+:PRICE_W];
  wire [SIZE_W-1:0] sel_size = cfg_tier_size[tier_index*SIZE_W+:SIZE_W];
  wire [RECIP_W-1:0] sel_recip = cfg_tier_recip[tier_index*RECIP_W+:RECIP_W];
  wire [BASE_W-1:0] sel_base = cfg_tier_base[tier_index*BASE_W+:BASE_W];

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
      reg_mapped   = (counter_reason >= `BW_RSN_MAC_ERROR) && (counter_reason <= `BW_RSN_IO_PLACE);
      reg_writable = reg_mapped;
      read_image   = counter_count;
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
        ADDR_CMD_STATUS[11:2]: read_image = cmd_status_image;
        ADDR_PHASE_SELECT[11:2]: begin
          read_image[INSTR_W-1:0] = phase_select_reg;
          reg_writable = 1'b1;
        end
        ADDR_PHASE[11:2]:
        if (phase_select_ok)
          read_image = {
            14'd0, phase_kind, phase_ext_count, 3'd0, phase_inflight, 1'b0, phase_value
          };
        ADDR_TIER_COUNT[11:2]: read_image[2:0] = cfg_tier_count;
        ADDR_LOT_SIZE[11:2]: read_image = cfg_lot_size;
        ADDR_LOT_RECIP_LO[11:2]: read_image = cfg_lot_recip[HALF_W-1:0];
        ADDR_LOT_RECIP_HI[11:2]: read_image[0] = cfg_lot_recip[HALF_W];
        ADDR_REF_PRICE_LO[11:2]: read_image = cfg_ref_price[HALF_W-1:0];
        ADDR_REF_PRICE_HI[11:2]: read_image = cfg_ref_price[PRICE_W-1:HALF_W];
        ADDR_MAX_PRICE_LO[11:2]: read_image = cfg_max_price[HALF_W-1:0];
        ADDR_MAX_PRICE_HI[11:2]: read_image = cfg_max_price[PRICE_W-1:HALF_W];
        ADDR_COLLAR[11:2]: read_image = {5'd0, cfg_collar_hi, 5'd0, cfg_collar_lo};
        ADDR_EXTENSION[11:2]: read_image = {8'd0, cfg_ext_max, 5'd0, cfg_ext_step};
        ADDR_EXT_DURATION_LO[11:2]: read_image = cfg_ext_duration[HALF_W-1:0];
        ADDR_EXT_DURATION_HI[11:2]: read_image = cfg_ext_duration[PRICE_W-1:HALF_W];
        ADDR_END_LO[11:2]: read_image = cfg_end[HALF_W-1:0];
        ADDR_END_HI[11:2]: read_image = cfg_end[PRICE_W-1:HALF_W];
        ADDR_RANDOM_WINDOW_LO[11:2]: read_image = cfg_random_window[HALF_W-1:0];
        ADDR_RANDOM_WINDOW_HI[11:2]:
        read_image[WINDOW_W-HALF_W-1:0] = cfg_random_window[WINDOW_W-1:HALF_W];
        ADDR_RANDOM_SEED[11:2]: read_image = cfg_random_seed;
        ADDR_IND_INTERVAL[11:2]: read_image = cfg_ind_interval;
        ADDR_AUCTION_KIND[11:2]: read_image[`BW_AUCTION_KIND_W-1:0] = cfg_auction_kind;
        default: reg_mapped = 1'b0;
      endcase
      if (word >= ADDR_TIER_COUNT[11:2] && word <= ADDR_END_HI[11:2]) begin
        reg_writable = reg_mapped;
        reg_staging  = reg_mapped;
      end
      if (word >= ADDR_RANDOM_WINDOW_LO[11:2] && word <= ADDR_AUCTION_KIND[11:2]) begin
        reg_writable = reg_mapped;
        reg_staging  = reg_mapped;
      end
    end
  end

  // Merge the write data into the current image by byte strobes. IRQ_RAW merges
  // into zero, so the image holds exactly the bits to clear.
  wire write_clear = (word == ADDR_IRQ_RAW[11:2]);
  reg [31:0] write_image;
  reg [31:0] strobe_mask;
  integer    lane;

  always @* begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      strobe_mask[lane*8+:8] = {8{s_apb_pstrb[lane]}};
    end
    write_image = ((write_clear ? 32'd0 : read_image) & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
  end

  // Classify the request
  wire cmd_request = apb_request && s_apb_pwrite && (word == ADDR_CMD[11:2]);
  wire plain_request = apb_request && !cmd_request;
  wire request_error = !reg_mapped || (s_apb_pwrite && !reg_writable) ||
      (s_apb_pwrite && reg_staging && any_inflight);

  // Keep a decided write until it completes. The registered outputs stand for the
  // decision, so the data registers take no reset.
  reg [WORD_W-1:0] commit_word_reg;
  reg [31:0] commit_image_reg;
  reg commit_reg;

  always @(posedge clk) begin
    if (plain_request) begin
      commit_word_reg  <= word;
      commit_image_reg <= write_image;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) commit_reg <= 1'b0;
    else commit_reg <= plain_request && s_apb_pwrite && !request_error;
  end

  // Present the response in the cycle after the decision
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg  <= 32'd0;
    end else begin
      pready_reg  <= plain_request || cmd_respond;
      pslverr_reg <= (plain_request && request_error) || (cmd_respond && cmd_refused);
      prdata_reg  <= (plain_request && !s_apb_pwrite) ? read_image : 32'd0;
    end
  end

  // Select the register a completed write lands in
  wire write_commit = apb_done && commit_reg;
  wire commit_tier = (commit_word_reg[9:5] == TIER_WINDOW);
  wire commit_counter = (commit_word_reg[9:7] == COUNTER_WINDOW);
  wire write_plain = write_commit && !commit_tier && !commit_counter;
  wire write_tier = write_commit && commit_tier;

  bw_csr_cmd #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_cmd (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_done           (apb_done),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .cmd_request        (cmd_request),
      .cmd_waiting        (cmd_waiting),
      .cmd_respond        (cmd_respond),
      .cmd_refused        (cmd_refused),
      .cmd_refuse         (cmd_refuse),
      .cmd_image          (cmd_image),
      .cmd_status_image   (cmd_status_image),
      .any_inflight       (any_inflight),
      .inflight_wide      (inflight_wide),
      .tier_count         (cfg_tier_count),
      .tier_lower         (cfg_tier_lower),
      .tier_size          (cfg_tier_size),
      .tier_recip         (cfg_tier_recip),
      .lot_size           (cfg_lot_size),
      .lot_recip          (cfg_lot_recip),
      .collar_lo          (cfg_collar_lo),
      .collar_hi          (cfg_collar_hi),
      .auction_kind       (cfg_auction_kind),
      .init_done          (init_done),
      .frame_count        (frame_count),
      .m_cmd_valid        (m_cmd_valid),
      .m_cmd_ready        (m_cmd_ready),
      .m_cmd_instrument   (m_cmd_instrument),
      .m_cmd_code         (m_cmd_code),
      .m_cmd_frames       (m_cmd_frames),
      .cmd_done_valid     (cmd_done_valid),
      .cmd_done_instrument(cmd_done_instrument),
      .cmd_done_result    (cmd_done_result)
  );

  bw_csr_stage u_stage (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_plain      (write_plain),
      .write_tier       (write_tier),
      .word             (commit_word_reg),
      .write_image      (commit_image_reg),
      .cfg_tier_count   (cfg_tier_count),
      .cfg_tier_lower   (cfg_tier_lower),
      .cfg_tier_size    (cfg_tier_size),
      .cfg_tier_recip   (cfg_tier_recip),
      .cfg_tier_base    (cfg_tier_base),
      .cfg_lot_size     (cfg_lot_size),
      .cfg_lot_recip    (cfg_lot_recip),
      .cfg_ref_price    (cfg_ref_price),
      .cfg_max_price    (cfg_max_price),
      .cfg_collar_lo    (cfg_collar_lo),
      .cfg_collar_hi    (cfg_collar_hi),
      .cfg_ext_step     (cfg_ext_step),
      .cfg_ext_max      (cfg_ext_max),
      .cfg_ext_duration (cfg_ext_duration),
      .cfg_end          (cfg_end),
      .cfg_random_window(cfg_random_window),
      .cfg_random_seed  (cfg_random_seed),
      .cfg_ind_interval (cfg_ind_interval),
      .cfg_auction_kind (cfg_auction_kind)
  );

  // Write plain registers
  wire write_irq_enable = write_plain && (commit_word_reg == ADDR_IRQ_ENABLE[11:2]);
  wire [IRQ_W-1:0] irq_enable_next = write_irq_enable ? commit_image_reg[IRQ_W-1:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg      <= {IRQ_W{1'b0}};
      stash_threshold_reg <= STASH_THRESHOLD_RESET;
      max_quantity_reg    <= MAX_QUANTITY_RESET;
      phase_select_reg    <= {INSTR_W{1'b0}};
    end else begin
      irq_enable_reg <= irq_enable_next;
      if (write_plain) begin
        case (commit_word_reg)
          ADDR_STASH_THRESHOLD[11:2]: stash_threshold_reg <= commit_image_reg[3:0];
          ADDR_MAX_QUANTITY[11:2]: max_quantity_reg <= commit_image_reg;
          ADDR_PHASE_SELECT[11:2]: phase_select_reg <= commit_image_reg[INSTR_W-1:0];
          default: ;
        endcase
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
      .clear_valid (write_commit && commit_counter),
      .clear_reason({1'b0, commit_word_reg[6:0]}),
      .read_reason (counter_reason),
      .read_count  (counter_count),
      .wrap        (counter_wrap)
  );

  // Count indicative publications and abandoned scans, with a write winning over a pulse
  wire write_ind_published = write_plain && (commit_word_reg == ADDR_IND_PUBLISHED[11:2]);
  wire write_ind_abandoned = write_plain && (commit_word_reg == ADDR_IND_ABANDONED[11:2]);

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
  wire [IRQ_W-1:0] irq_clear = (write_plain && commit_word_reg == ADDR_IRQ_RAW[11:2]) ?
      commit_image_reg[IRQ_W-1:0] : {IRQ_W{1'b0}};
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

  wire [IRQ_W-1:0] irq_raw_next = (irq_raw_reg & ~irq_clear) | irq_set;

  // Register the interrupt pin from the next raw and enable bits, so it moves in
  // the same cycle as IRQ_STATUS
  reg irq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_raw_reg <= {IRQ_W{1'b0}};
      irq_reg     <= 1'b0;
    end else begin
      irq_raw_reg <= irq_raw_next;
      irq_reg     <= |(irq_raw_next & irq_enable_next);
    end
  end

  // Hold pready low while rst_n is low, so a transfer never completes at an edge
  // that resets the block. It is then decided again once the reset ends.
  assign s_apb_pready     = pready_reg && rst_n;
  assign s_apb_pslverr    = pslverr_reg;
  assign s_apb_prdata     = prdata_reg;
  assign irq              = irq_reg;

  assign cfg_max_quantity = max_quantity_reg;

  // Select a written instrument while its write completes. The phase is read back
  // through a register, and a PHASE read decided in the next cycle must see it.
  wire write_phase_select = commit_reg && (commit_word_reg == ADDR_PHASE_SELECT[11:2]);

  assign phase_select = write_phase_select ? commit_image_reg[INSTR_W-1:0] : phase_select_reg;

endmodule
