// Data delay line

module bw_prc_delay #(
    parameter integer WIDTH  = 8,
    parameter integer STAGES = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  reg [WIDTH-1:0] stage_reg[0:STAGES-1];

  integer i;
  always @(posedge clk) begin
    stage_reg[0] <= in_data;
    for (i = 1; i < STAGES; i = i + 1) begin
      stage_reg[i] <= stage_reg[i-1];
    end
  end

  assign out_data = stage_reg[STAGES-1];

endmodule
