// Reject counters per reason

`include "bw_defs.vh"

module bw_csr_counters (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    count_valid,
    input  wire [`BW_REASON_W-1:0] count_reason,
    input  wire                    clear_valid,
    input  wire [`BW_REASON_W-1:0] clear_reason,
    input  wire [`BW_REASON_W-1:0] read_reason,
    output wire [            31:0] read_count,
    output wire                    wrap
);

  localparam integer COUNT_W = 32;
  localparam integer FIRST = 1;
  localparam integer LAST = `BW_RSN_COUNT - 1;

  reg [COUNT_W-1:0] count_reg[FIRST:LAST];
  reg [LAST:FIRST] wrap_hit;


  integer reason;

  // Count, with a clear winning over an increment in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      for (reason = FIRST; reason <= LAST; reason = reason + 1) begin
        count_reg[reason] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (reason = FIRST; reason <= LAST; reason = reason + 1) begin
        if (clear_valid && clear_reason == reason[`BW_REASON_W-1:0]) begin
          count_reg[reason] <= {COUNT_W{1'b0}};
        end else if (count_valid && count_reason == reason[`BW_REASON_W-1:0]) begin
          count_reg[reason] <= count_reg[reason] + 1'b1;
        end
      end
    end
  end

  // Flag a counter that rolls over to zero
  always @* begin
    for (reason = FIRST; reason <= LAST; reason = reason + 1) begin
      wrap_hit[reason] = count_valid && (count_reason == reason[`BW_REASON_W-1:0]) && !(clear_valid && clear_reason == reason[`BW_REASON_W-1:0]) &&
          (&count_reg[reason]);
    end
  end

  // Select the counter to read
  reg [COUNT_W-1:0] read_select;

  always @* begin
    read_select = {COUNT_W{1'b0}};
    for (reason = FIRST; reason <= LAST; reason = reason + 1) begin
      if (read_reason == reason[`BW_REASON_W-1:0]) read_select = count_reg[reason];
    end
  end

  assign wrap       = |wrap_hit;
  assign read_count = read_select;

endmodule
