// Op FIFO with an instrument search

`include "bw_defs.vh"

module bw_op_fifo #(
    parameter integer DEPTH   = 2,
    parameter integer COUNT_W = 2
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [   `BW_OP_W-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [   `BW_OP_W-1:0] m_data,
    output wire [    COUNT_W-1:0] count,
    input  wire                   mark,
    input  wire [`BW_INSTR_W-1:0] match_instr,
    output wire                   match
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg  [   `BW_OP_W-1:0] mem_reg                   [0:DEPTH-1];
  reg  [`BW_INSTR_W-1:0] instr_reg                 [0:DEPTH-1];
  reg  [      DEPTH-1:0] full_reg;
  reg  [      DEPTH-1:0] no_instr_reg;
  reg  [      DEPTH-1:0] mark_reg;
  reg  [      PTR_W-1:0] rd_ptr_reg;
  reg  [      PTR_W-1:0] wr_ptr_reg;
  reg  [    COUNT_W-1:0] count_reg;

  wire                   push = s_valid && s_ready;
  wire                   pop = m_valid && m_ready;

  assign s_ready = (count_reg != DEPTH[COUNT_W-1:0]);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = mem_reg[rd_ptr_reg];
  assign count   = count_reg;

  // Flag ops that belong to no instrument. An ACK and a REJECT of an instrument number
  // past the table carry low bits that would otherwise alias a real instrument.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_TIME_W-1:0] s_aux = s_data[`BW_OP_AUX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:`BW_INSTR_W] s_raw_high = s_aux[15:`BW_INSTR_W];
  wire s_code_ack = (s_data[`BW_OP_CODE] == `BW_OP_ACK);
  wire s_code_reject = (s_data[`BW_OP_CODE] == `BW_OP_REJECT);
  wire s_no_instr = s_code_ack || (s_code_reject && |s_raw_high);

  // Search the entries marked by the last mark for the instrument. Entries pushed
  // later are never marked.
  reg match_any;
  integer k;
  always @(*) begin
    match_any = 1'b0;
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (mark_reg[k] && !no_instr_reg[k] && (instr_reg[k] == match_instr)) match_any = 1'b1;
    end
  end
  assign match = match_any;

  // Advance pointers, count and entry flags. A mark takes the entries held now, and
  // an entry loses its mark when it leaves.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
      full_reg   <= {DEPTH{1'b0}};
      mark_reg   <= {DEPTH{1'b0}};
    end else begin
      if (mark) mark_reg <= full_reg;
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
        full_reg[wr_ptr_reg] <= 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
        full_reg[rd_ptr_reg] <= 1'b0;
        mark_reg[rd_ptr_reg] <= 1'b0;
      end
      case ({
        push, pop
      })
        2'b10:   count_reg <= count_reg + 1'b1;
        2'b01:   count_reg <= count_reg - 1'b1;
        default: count_reg <= count_reg;
      endcase
    end
  end

  // Store ops and their instruments
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg]      <= s_data;
      instr_reg[wr_ptr_reg]    <= s_data[`BW_OP_INSTR];
      no_instr_reg[wr_ptr_reg] <= s_no_instr;
    end
  end

endmodule
