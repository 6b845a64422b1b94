// AXI4-Stream source rules

module bw_axis_checker #(
    parameter integer DATA_W        = 128,
    parameter integer KEEP_W        = DATA_W / 8,
    parameter integer USER_W        = 1,
    // Set where the design drives tvalid, clear where the testbench does
    parameter bit     DESIGN_SOURCE = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [KEEP_W-1:0] tkeep,
    input logic              tlast,
    input logic [USER_W-1:0] tuser
);

  // Hold valid until the beat moves
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("tvalid dropped before tready");

  // Keep the beat stable while it waits
  logic [DATA_W+KEEP_W+USER_W:0] beat;
  assign beat = {tdata, tkeep, tuser, tlast};

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(beat))
  else $error("beat changed while waiting for tready");

  // Offer no beat in reset
  if (DESIGN_SOURCE) begin : g_reset_quiet
    a_valid_low_in_reset :
    assert property (@(posedge clk) !rst_n |-> !tvalid)
    else $error("tvalid high while rst_n is low");
  end

  // Drive no unknown control
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("tvalid unknown");

endmodule
