// Head stage miter for reset-value mutants

`include "bw_defs.vh"

module bw_mutant_head (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    dec_valid,
    input wire [ `BW_INSTR_W-1:0] dec_instrument,
    input wire [             1:0] dec_outcome,
    input wire [  `BW_TICK_W-1:0] dec_tick,
    input wire [   `BW_SUM_W-1:0] dec_volume,
    input wire [   `BW_SUM_W-1:0] dec_extra,
    input wire                    dec_io_side,
    input wire                    dec_use_ref,
    input wire [ `BW_PRICE_W-1:0] dec_ref_price,
    input wire [`BW_HANDLE_W-1:0] dec_head,
    input wire [            63:0] dec_aux,
    input wire                    dec_beyond,
    input wire                    job_room,
    input wire                    op_ready,
    input wire                    walker_req_valid,
    input wire [`BW_HANDLE_W-1:0] walker_req_handle,
    input wire                    ost_req_ready,
    input wire                    ost_rsp_valid,
    input wire [ `BW_PRICE_W-1:0] ost_rsp_price
);

  localparam integer JOB_W = `BW_INSTR_W + 2 + `BW_TICK_W + 2 * `BW_SUM_W + 1 + `BW_PRICE_W + 64;

  // The proof starts from this value
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  wire                    gold_dec_ready;
  wire                    gold_job_push;
  wire [       JOB_W-1:0] gold_job_data;
  wire                    gold_op_valid;
  wire [    `BW_OP_W-1:0] gold_op_data;
  wire                    gold_walker_req_ready;
  wire                    gold_ost_req_valid;
  wire [`BW_HANDLE_W-1:0] gold_ost_req_handle;
  wire                    gold_walker_rsp_valid;
  wire                    gold_idle;
  wire                    gate_dec_ready;
  wire                    gate_job_push;
  wire [       JOB_W-1:0] gate_job_data;
  wire                    gate_op_valid;
  wire [    `BW_OP_W-1:0] gate_op_data;
  wire                    gate_walker_req_ready;
  wire                    gate_ost_req_valid;
  wire [`BW_HANDLE_W-1:0] gate_ost_req_handle;
  wire                    gate_walker_rsp_valid;
  wire                    gate_idle;

  bw_alc_head_gold #(
      .JOB_W(JOB_W)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_valid        (dec_valid),
      .dec_ready        (gold_dec_ready),
      .dec_instrument   (dec_instrument),
      .dec_outcome      (dec_outcome),
      .dec_tick         (dec_tick),
      .dec_volume       (dec_volume),
      .dec_extra        (dec_extra),
      .dec_io_side      (dec_io_side),
      .dec_use_ref      (dec_use_ref),
      .dec_ref_price    (dec_ref_price),
      .dec_head         (dec_head),
      .dec_aux          (dec_aux),
      .dec_beyond       (dec_beyond),
      .job_room         (job_room),
      .job_push         (gold_job_push),
      .job_data         (gold_job_data),
      .op_valid         (gold_op_valid),
      .op_ready         (op_ready),
      .op_data          (gold_op_data),
      .walker_req_valid (walker_req_valid),
      .walker_req_ready (gold_walker_req_ready),
      .walker_req_handle(walker_req_handle),
      .ost_req_ready    (ost_req_ready),
      .ost_req_valid    (gold_ost_req_valid),
      .ost_req_handle   (gold_ost_req_handle),
      .ost_rsp_valid    (ost_rsp_valid),
      .ost_rsp_price    (ost_rsp_price),
      .walker_rsp_valid (gold_walker_rsp_valid),
      .idle             (gold_idle)
  );

  bw_alc_head_gate #(
      .JOB_W(JOB_W)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_valid        (dec_valid),
      .dec_ready        (gate_dec_ready),
      .dec_instrument   (dec_instrument),
      .dec_outcome      (dec_outcome),
      .dec_tick         (dec_tick),
      .dec_volume       (dec_volume),
      .dec_extra        (dec_extra),
      .dec_io_side      (dec_io_side),
      .dec_use_ref      (dec_use_ref),
      .dec_ref_price    (dec_ref_price),
      .dec_head         (dec_head),
      .dec_aux          (dec_aux),
      .dec_beyond       (dec_beyond),
      .job_room         (job_room),
      .job_push         (gate_job_push),
      .job_data         (gate_job_data),
      .op_valid         (gate_op_valid),
      .op_ready         (op_ready),
      .op_data          (gate_op_data),
      .walker_req_valid (walker_req_valid),
      .walker_req_ready (gate_walker_req_ready),
      .walker_req_handle(walker_req_handle),
      .ost_req_ready    (ost_req_ready),
      .ost_req_valid    (gate_ost_req_valid),
      .ost_req_handle   (gate_ost_req_handle),
      .ost_rsp_valid    (ost_rsp_valid),
      .ost_rsp_price    (ost_rsp_price),
      .walker_rsp_valid (gate_walker_rsp_valid),
      .idle             (gate_idle)
  );

  // Compare every handshake, and each data output in the cycles in which bw_alc takes it
  always @(*) begin
    if (!first_reg) begin
      assert (gold_dec_ready == gate_dec_ready);
      assert (gold_job_push == gate_job_push);
      assert (gold_op_valid == gate_op_valid);
      assert (gold_walker_req_ready == gate_walker_req_ready);
      assert (gold_ost_req_valid == gate_ost_req_valid);
      assert (gold_walker_rsp_valid == gate_walker_rsp_valid);
      assert (gold_idle == gate_idle);
      if (gold_job_push) assert (gold_job_data == gate_job_data);
      if (gold_op_valid) assert (gold_op_data == gate_op_data);
      if (gold_ost_req_valid) assert (gold_ost_req_handle == gate_ost_req_handle);
    end
  end

endmodule
