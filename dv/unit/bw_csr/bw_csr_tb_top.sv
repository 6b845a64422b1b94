// Register file test wrapper

`include "bw_defs.vh"

module bw_csr_tb_top (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [3:0] s_apb_pstrb,
    input logic [2:0] s_apb_pprot,
    output logic s_apb_pready,
    output logic [31:0] s_apb_prdata,
    output logic s_apb_pslverr,
    output logic irq,
    input logic init_done,
    output logic [2:0] cfg_tier_count,
    output logic [`BW_TIERS*`BW_PRICE_W-1:0] cfg_tier_lower,
    output logic [`BW_TIERS*`BW_TICK_SIZE_W-1:0] cfg_tier_size,
    output logic [`BW_TIERS*`BW_TICK_RECIP_W-1:0] cfg_tier_recip,
    output logic [`BW_TIERS*`BW_GTICK_W-1:0] cfg_tier_base,
    output logic [31:0] cfg_lot_size,
    output logic [`BW_LOT_RECIP_W-1:0] cfg_lot_recip,
    output logic [`BW_PRICE_W-1:0] cfg_ref_price,
    output logic [`BW_PRICE_W-1:0] cfg_max_price,
    output logic [`BW_TICK_W-1:0] cfg_collar_lo,
    output logic [`BW_TICK_W-1:0] cfg_collar_hi,
    output logic [`BW_TICK_W-1:0] cfg_ext_step,
    output logic [7:0] cfg_ext_max,
    output logic [`BW_TIME_W-1:0] cfg_ext_duration,
    output logic [`BW_TIME_W-1:0] cfg_end,
    output logic [`BW_QTY_W-1:0] cfg_max_quantity,
    output logic [`BW_WINDOW_W-1:0] cfg_random_window,
    output logic [`BW_LFSR_W-1:0] cfg_random_seed,
    output logic [`BW_INTERVAL_W-1:0] cfg_ind_interval,
    input logic ind_published_pulse,
    input logic ind_abandoned_pulse,
    output logic m_cmd_valid,
    input logic m_cmd_ready,
    output logic [`BW_INSTR_W-1:0] m_cmd_instrument,
    output logic [`BW_CMD_W-1:0] m_cmd_code,
    output logic [15:0] m_cmd_frames,
    input logic cmd_done_valid,
    input logic [`BW_INSTR_W-1:0] cmd_done_instrument,
    input logic [1:0] cmd_done_result,
    output logic [`BW_INSTR_W-1:0] phase_select,
    input logic [`BW_PHASE_W-1:0] phase_value,
    input logic [7:0] phase_ext_count,
    input logic reject_valid,
    input logic [`BW_REASON_W-1:0] reject_reason,
    input logic [15:0] orders_live,
    input logic [15:0] levels_live,
    input logic [3:0] oid_stash_used,
    input logic [3:0] lvl_stash_used,
    input logic [8:0] hold_used,
    input logic [8:0] hold_high,
    input logic hold_overflow,
    input logic [15:0] quarantine,
    input logic quarantine_set,
    input logic [15:0] frame_count,
    input logic preset_valid,
    input logic [`BW_REASON_W-1:0] preset_reason,
    input logic [31:0] preset_value,
    input logic preset_ind_valid,
    input logic preset_ind_abandoned,
    input logic [31:0] preset_ind_value
);

  localparam int NUM_INSTRUMENTS = 16;
  localparam int ORDERS_LOG2 = 11;
  localparam int LEVELS_LOG2 = 10;

  bw_csr #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .ORDERS_LOG2    (ORDERS_LOG2),
      .LEVELS_LOG2    (LEVELS_LOG2)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .init_done(init_done),
      .cfg_tier_count(cfg_tier_count),
      .cfg_tier_lower(cfg_tier_lower),
      .cfg_tier_size(cfg_tier_size),
      .cfg_tier_recip(cfg_tier_recip),
      .cfg_tier_base(cfg_tier_base),
      .cfg_lot_size(cfg_lot_size),
      .cfg_lot_recip(cfg_lot_recip),
      .cfg_ref_price(cfg_ref_price),
      .cfg_max_price(cfg_max_price),
      .cfg_collar_lo(cfg_collar_lo),
      .cfg_collar_hi(cfg_collar_hi),
      .cfg_ext_step(cfg_ext_step),
      .cfg_ext_max(cfg_ext_max),
      .cfg_ext_duration(cfg_ext_duration),
      .cfg_end(cfg_end),
      .cfg_max_quantity(cfg_max_quantity),
      .cfg_random_window(cfg_random_window),
      .cfg_random_seed(cfg_random_seed),
      .cfg_ind_interval(cfg_ind_interval),
      .ind_published_pulse(ind_published_pulse),
      .ind_abandoned_pulse(ind_abandoned_pulse),
      .m_cmd_valid(m_cmd_valid),
      .m_cmd_ready(m_cmd_ready),
      .m_cmd_instrument(m_cmd_instrument),
      .m_cmd_code(m_cmd_code),
      .m_cmd_frames(m_cmd_frames),
      .cmd_done_valid(cmd_done_valid),
      .cmd_done_instrument(cmd_done_instrument),
      .cmd_done_result(cmd_done_result),
      .phase_select(phase_select),
      .phase_value(phase_value),
      .phase_ext_count(phase_ext_count),
      .reject_valid(reject_valid),
      .reject_reason(reject_reason),
      .orders_live(orders_live),
      .levels_live(levels_live),
      .oid_stash_used(oid_stash_used),
      .lvl_stash_used(lvl_stash_used),
      .hold_used(hold_used),
      .hold_high(hold_high),
      .hold_overflow(hold_overflow),
      .quarantine(quarantine),
      .quarantine_set(quarantine_set),
      .frame_count(frame_count)
  );

  // Preset a reject counter so that a wrap can be reached in a short test
  always @(posedge clk) begin
    if (preset_valid) u_dut.u_counters.count_reg[preset_reason] <= preset_value;
  end

  // Preset an indicative counter so that its wrap can be reached
  always @(posedge clk) begin
    if (preset_ind_valid && !preset_ind_abandoned) u_dut.ind_published_reg <= preset_ind_value;
    if (preset_ind_valid && preset_ind_abandoned) u_dut.ind_abandoned_reg <= preset_ind_value;
  end

endmodule
