// Bitmap walker miter for mutant M20

`include "bw_defs.vh"

module bw_mutant_m20 (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          init_done,
    input wire                          req_valid,
    input wire [       `BW_INSTR_W-1:0] req_instrument,
    input wire                          req_side,
    input wire                          req_io,
    input wire [        `BW_TICK_W-1:0] req_tick,
    input wire                          req_down,
    input wire                          rd_grant,
    input wire [`BW_BMP_ROW_DATA_W-1:0] row_data,
    input wire [     `BW_BAND_ROWS-1:0] summary,
    input wire                          summary_stale,
    input wire                          change_valid,
    input wire                          change_set,
    input wire [       `BW_INSTR_W-1:0] change_instrument,
    input wire [   `BW_BMP_PLANE_W-1:0] change_plane,
    input wire [        `BW_TICK_W-1:0] change_tick
);

  // The proof starts in reset
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  wire                       gold_req_ready;
  wire                       gold_rsp_valid;
  wire                       gold_rsp_found;
  wire [     `BW_TICK_W-1:0] gold_rsp_tick;
  wire                       gold_rd_request;
  wire [    `BW_INSTR_W-1:0] gold_rd_instrument;
  wire [      `BW_ROW_W-1:0] gold_rd_row;
  wire [`BW_BMP_PLANE_W-1:0] gold_plane;
  wire                       gold_change_blocked;
  wire                       gold_change_clear;
  wire                       gate_req_ready;
  wire                       gate_rsp_valid;
  wire                       gate_rsp_found;
  wire [     `BW_TICK_W-1:0] gate_rsp_tick;
  wire                       gate_rd_request;
  wire [    `BW_INSTR_W-1:0] gate_rd_instrument;
  wire [      `BW_ROW_W-1:0] gate_rd_row;
  wire [`BW_BMP_PLANE_W-1:0] gate_plane;
  wire                       gate_change_blocked;
  wire                       gate_change_clear;

  bw_bmp_walker_gold u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .req_valid        (req_valid),
      .req_ready        (gold_req_ready),
      .req_instrument   (req_instrument),
      .req_side         (req_side),
      .req_io           (req_io),
      .req_tick         (req_tick),
      .req_down         (req_down),
      .rsp_valid        (gold_rsp_valid),
      .rsp_found        (gold_rsp_found),
      .rsp_tick         (gold_rsp_tick),
      .rd_request       (gold_rd_request),
      .rd_instrument    (gold_rd_instrument),
      .rd_row           (gold_rd_row),
      .rd_grant         (rd_grant && gold_rd_request),
      .row_data         (row_data),
      .plane            (gold_plane),
      .summary          (summary),
      .summary_stale    (summary_stale),
      .change_valid     (change_valid),
      .change_set       (change_set),
      .change_instrument(change_instrument),
      .change_plane     (change_plane),
      .change_tick      (change_tick),
      .change_blocked   (gold_change_blocked),
      .change_clear     (gold_change_clear)
  );

  bw_bmp_walker_gate u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .req_valid        (req_valid),
      .req_ready        (gate_req_ready),
      .req_instrument   (req_instrument),
      .req_side         (req_side),
      .req_io           (req_io),
      .req_tick         (req_tick),
      .req_down         (req_down),
      .rsp_valid        (gate_rsp_valid),
      .rsp_found        (gate_rsp_found),
      .rsp_tick         (gate_rsp_tick),
      .rd_request       (gate_rd_request),
      .rd_instrument    (gate_rd_instrument),
      .rd_row           (gate_rd_row),
      .rd_grant         (rd_grant && gate_rd_request),
      .row_data         (row_data),
      .plane            (gate_plane),
      .summary          (summary),
      .summary_stale    (summary_stale),
      .change_valid     (change_valid),
      .change_set       (change_set),
      .change_instrument(change_instrument),
      .change_plane     (change_plane),
      .change_tick      (change_tick),
      .change_blocked   (gate_change_blocked),
      .change_clear     (gate_change_clear)
  );

  // Compare every output once both copies have left reset, and the read row while a read is
  // requested, since the unit looks at it only then
  always @(*) begin
    if (!first_reg) begin
      assert (gold_req_ready == gate_req_ready);
      assert (gold_rsp_valid == gate_rsp_valid);
      assert (gold_rsp_found == gate_rsp_found);
      assert (gold_rsp_tick == gate_rsp_tick);
      assert (gold_rd_request == gate_rd_request);
      assert (gold_rd_instrument == gate_rd_instrument);
      assert (gold_plane == gate_plane);
      assert (gold_change_blocked == gate_change_blocked);
      assert (gold_change_clear == gate_change_clear);
      if (gold_rd_request) assert (gold_rd_row == gate_rd_row);
    end
  end

endmodule
