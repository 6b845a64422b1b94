// Book version and phase epoch per instrument

`include "bw_defs.vh"

module bw_ost_ver #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input wire clk,
    input wire rst_n,

    // Counts of the committing op
    input wire                   count_valid,
    input wire [`BW_INSTR_W-1:0] count_instrument,
    input wire                   count_version,
    input wire                   count_epoch,

    // Epoch of the committing op's instrument, for the indicative check
    input  wire [`BW_INSTR_W-1:0] epoch_instrument,
    output wire [`BW_EPOCH_W-1:0] epoch_value,

    // Registered read port
    input  wire [   `BW_INSTR_W-1:0] ver_instrument,
    output reg  [`BW_BOOK_VER_W-1:0] ver_version,
    output reg  [   `BW_EPOCH_W-1:0] ver_epoch
);

  reg [`BW_BOOK_VER_W-1:0] version_reg[0:NUM_INSTRUMENTS-1];
  reg [`BW_EPOCH_W-1:0] epoch_reg[0:NUM_INSTRUMENTS-1];

  wire version_step = count_valid && count_version;
  wire epoch_step = count_valid && count_epoch;
  wire read_hit = (ver_instrument == count_instrument);

  // Count at commit
  integer instrument;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (instrument = 0; instrument < NUM_INSTRUMENTS; instrument = instrument + 1) begin
        version_reg[instrument] <= {`BW_BOOK_VER_W{1'b0}};
        epoch_reg[instrument]   <= {`BW_EPOCH_W{1'b0}};
      end
    end else begin
      if (version_step) version_reg[count_instrument] <= version_reg[count_instrument] + 1'b1;
      if (epoch_step) epoch_reg[count_instrument] <= epoch_reg[count_instrument] + 1'b1;
    end
  end

  assign epoch_value = epoch_reg[epoch_instrument];

  // Read with the count of this cycle included
  always @(posedge clk) begin
    if (!rst_n) begin
      ver_version <= {`BW_BOOK_VER_W{1'b0}};
      ver_epoch   <= {`BW_EPOCH_W{1'b0}};
    end else begin
      ver_version <= version_reg[ver_instrument] + {{(`BW_BOOK_VER_W - 1) {1'b0}}, version_step && read_hit};
      ver_epoch <= epoch_reg[ver_instrument] + {{(`BW_EPOCH_W - 1) {1'b0}}, epoch_step && read_hit};
    end
  end

endmodule
