// Phase control replay sequencer

`include "bw_defs.vh"

module bw_ctl_replay #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [NUM_INSTRUMENTS-1:0] request,
    input  wire [NUM_INSTRUMENTS-1:0] held,
    input  wire                       port_busy,
    input  wire                       take,
    input  wire                       pop,
    input  wire                       stop,
    input  wire                       pop_last,
    output wire                       active,
    output wire                       cand_valid,
    output wire [    `BW_INSTR_W-1:0] instr,
    output wire                       read_valid,
    output wire                       read_next
);

  localparam integer IDX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;

  // Replay states
  localparam [1:0] RP_FETCH = 2'd0;
  localparam [1:0] RP_DATA = 2'd1;
  localparam [1:0] RP_AT_EXEC = 2'd2;

  reg  [NUM_INSTRUMENTS-1:0] replay_req_reg;
  reg                        rp_active_reg;
  reg  [    `BW_INSTR_W-1:0] rp_instr_reg;
  reg  [                1:0] rp_state_reg;

  reg                        pick_valid;
  reg  [    `BW_INSTR_W-1:0] pick_instr;

  // The list index drops instrument bits that a smaller build does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          IDX_W-1:0] rp_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       rp_read;
  wire                       rp_chain;

  assign rp_index = rp_instr_reg[IDX_W-1:0];

  // Keep one request per instrument until its replay starts
  genvar g;
  generate
    for (g = 0; g < NUM_INSTRUMENTS; g = g + 1) begin : g_request
      always @(posedge clk) begin
        if (!rst_n) replay_req_reg[g] <= 1'b0;
        else if (request[g]) replay_req_reg[g] <= 1'b1;
        else if (!rp_active_reg && pick_valid && pick_instr == g) replay_req_reg[g] <= 1'b0;
      end
    end
  endgenerate

  // Pick the lowest request
  integer k;
  always @(*) begin
    pick_valid = 1'b0;
    pick_instr = {`BW_INSTR_W{1'b0}};
    for (k = NUM_INSTRUMENTS - 1; k >= 0; k = k - 1) begin
      if (replay_req_reg[k]) begin
        pick_valid = 1'b1;
        pick_instr = k[`BW_INSTR_W-1:0];
      end
    end
  end

  // Replay one instrument's list at a time, reading the next entry as the head leaves. A new
  // token at the execute stage may append to the list, so no read starts beside it.
  assign rp_read  = rp_active_reg && rp_state_reg == RP_FETCH && held[rp_index] && !port_busy;
  assign rp_chain = pop && !pop_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      rp_active_reg <= 1'b0;
      rp_instr_reg  <= {`BW_INSTR_W{1'b0}};
      rp_state_reg  <= RP_FETCH;
    end else if (!rp_active_reg) begin
      if (pick_valid) begin
        rp_active_reg <= 1'b1;
        rp_instr_reg  <= pick_instr;
        rp_state_reg  <= RP_FETCH;
      end
    end else begin
      case (rp_state_reg)
        RP_FETCH: begin
          if (!held[rp_index]) rp_active_reg <= 1'b0;
          else if (rp_read) rp_state_reg <= RP_DATA;
        end
        RP_DATA: begin
          if (take) rp_state_reg <= RP_AT_EXEC;
        end
        default: begin
          if (stop) rp_active_reg <= 1'b0;
          else if (rp_chain) rp_state_reg <= RP_DATA;
          else if (pop) rp_state_reg <= RP_FETCH;
        end
      endcase
    end
  end

  assign active     = rp_active_reg;
  assign cand_valid = rp_active_reg && rp_state_reg == RP_DATA;
  assign instr      = rp_instr_reg;
  assign read_valid = rp_read || rp_chain;
  assign read_next  = rp_chain;

endmodule
