// Engine op arbiter miter for mutant M100

`include "bw_defs.vh"

module bw_mutant_m100 (
    input wire                clk,
    input wire                rst_n,
    input wire                enable,
    input wire                s_rec_valid,
    input wire [`BW_OP_W-1:0] s_rec_data,
    input wire                s_end_valid,
    input wire [`BW_OP_W-1:0] s_end_data,
    input wire                end_waiting,
    input wire                record_next,
    input wire                s_unx_valid,
    input wire [`BW_OP_W-1:0] s_unx_data,
    input wire                uncross_due,
    input wire                uncross_notice,
    input wire                s_ind_valid,
    input wire [`BW_OP_W-1:0] s_ind_data,
    input wire                m_op_ready
);

  // The proof starts in reset
  reg first_reg = 1'b1;
  reg after_reset_reg = 1'b0;

  always @(posedge clk) begin
    first_reg       <= 1'b0;
    after_reset_reg <= !rst_n;
  end

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  // Phase control's end flag is a register that reset clears, so it is low in the first
  // cycle after reset
  always @(*) begin
    if (rst_n && after_reset_reg) assume (!end_waiting);
  end

  wire                gold_rec_ready;
  wire                gold_end_ready;
  wire                gold_unx_ready;
  wire                gold_ind_ready;
  wire                gold_op_valid;
  wire [`BW_OP_W-1:0] gold_op_data;
  wire                gate_rec_ready;
  wire                gate_end_ready;
  wire                gate_unx_ready;
  wire                gate_ind_ready;
  wire                gate_op_valid;
  wire [`BW_OP_W-1:0] gate_op_data;

  bw_eng_arb_gold u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .s_rec_valid   (s_rec_valid),
      .s_rec_ready   (gold_rec_ready),
      .s_rec_data    (s_rec_data),
      .s_end_valid   (s_end_valid),
      .s_end_ready   (gold_end_ready),
      .s_end_data    (s_end_data),
      .end_waiting   (end_waiting),
      .record_next   (record_next),
      .s_unx_valid   (s_unx_valid),
      .s_unx_ready   (gold_unx_ready),
      .s_unx_data    (s_unx_data),
      .uncross_due   (uncross_due),
      .uncross_notice(uncross_notice),
      .s_ind_valid   (s_ind_valid),
      .s_ind_ready   (gold_ind_ready),
      .s_ind_data    (s_ind_data),
      .m_op_valid    (gold_op_valid),
      .m_op_ready    (m_op_ready),
      .m_op_data     (gold_op_data)
  );

  bw_eng_arb_gate u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .s_rec_valid   (s_rec_valid),
      .s_rec_ready   (gate_rec_ready),
      .s_rec_data    (s_rec_data),
      .s_end_valid   (s_end_valid),
      .s_end_ready   (gate_end_ready),
      .s_end_data    (s_end_data),
      .end_waiting   (end_waiting),
      .record_next   (record_next),
      .s_unx_valid   (s_unx_valid),
      .s_unx_ready   (gate_unx_ready),
      .s_unx_data    (s_unx_data),
      .uncross_due   (uncross_due),
      .uncross_notice(uncross_notice),
      .s_ind_valid   (s_ind_valid),
      .s_ind_ready   (gate_ind_ready),
      .s_ind_data    (s_ind_data),
      .m_op_valid    (gate_op_valid),
      .m_op_ready    (m_op_ready),
      .m_op_data     (gate_op_data)
  );

  // Compare every ready and the output valid in every cycle after reset, and the output
  // op while it is valid
  always @(*) begin
    if (rst_n && !first_reg) begin
      assert (gold_rec_ready == gate_rec_ready);
      assert (gold_end_ready == gate_end_ready);
      assert (gold_unx_ready == gate_unx_ready);
      assert (gold_ind_ready == gate_ind_ready);
      assert (gold_op_valid == gate_op_valid);
      if (gold_op_valid) assert (gold_op_data == gate_op_data);
    end
  end

endmodule
