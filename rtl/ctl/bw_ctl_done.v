// Phase control done queue

`include "bw_defs.vh"

module bw_ctl_done #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer KIND_W          = 2
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   notice_valid,
    input  wire [`BW_INSTR_W-1:0] notice_instr,
    input  wire [     KIND_W-1:0] notice_kind,
    input  wire                   take,
    output wire                   cand_valid,
    output wire [`BW_INSTR_W-1:0] cand_instr,
    output wire [     KIND_W-1:0] cand_kind
);

  localparam integer IDX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;

  reg  [         KIND_W-1:0] done_kind_reg       [0:NUM_INSTRUMENTS-1];
  reg  [NUM_INSTRUMENTS-1:0] done_pending_reg;
  reg                        done_cand_valid_reg;
  reg  [    `BW_INSTR_W-1:0] done_cand_instr_reg;

  reg                        done_next_valid;
  reg  [    `BW_INSTR_W-1:0] done_next_instr;

  // The table index drops instrument bits that a smaller build does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          IDX_W-1:0] done_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done_index = done_cand_instr_reg[IDX_W-1:0];

  // Keep each instrument's notice until the select stage takes it
  genvar g;
  generate
    for (g = 0; g < NUM_INSTRUMENTS; g = g + 1) begin : g_notice
      always @(posedge clk) begin
        if (!rst_n) begin
          done_kind_reg[g]    <= {KIND_W{1'b0}};
          done_pending_reg[g] <= 1'b0;
        end else if (notice_valid && notice_instr == g) begin
          done_pending_reg[g] <= 1'b1;
          done_kind_reg[g]    <= notice_kind;
        end else if (take && done_cand_instr_reg == g) begin
          done_pending_reg[g] <= 1'b0;
        end
      end
    end
  endgenerate

  // Queue the lowest pending notice other than the one being taken
  integer k;
  always @(*) begin
    done_next_valid = 1'b0;
    done_next_instr = {`BW_INSTR_W{1'b0}};
    for (k = NUM_INSTRUMENTS - 1; k >= 0; k = k - 1) begin
      if (done_pending_reg[k] && !(take && done_cand_instr_reg == k[`BW_INSTR_W-1:0])) begin
        done_next_valid = 1'b1;
        done_next_instr = k[`BW_INSTR_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_cand_valid_reg <= 1'b0;
      done_cand_instr_reg <= {`BW_INSTR_W{1'b0}};
    end else begin
      done_cand_valid_reg <= done_next_valid;
      done_cand_instr_reg <= done_next_instr;
    end
  end

  assign cand_valid = done_cand_valid_reg;
  assign cand_instr = done_cand_instr_reg;
  assign cand_kind  = done_kind_reg[done_index];

endmodule
