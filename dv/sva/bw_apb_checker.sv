// APB4 protocol rules

module bw_apb_checker #(
    parameter int ADDR_W   = 12,
    parameter int DATA_W   = 32,
    parameter int MAX_WAIT = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [  ADDR_W-1:0] paddr,
    input logic [  DATA_W-1:0] pwdata,
    input logic [DATA_W/8-1:0] pstrb,
    input logic                pready,
    input logic [  DATA_W-1:0] prdata,
    input logic                pslverr
);

  int unsigned wait_count;

  // Count wait states of the current access
  always_ff @(posedge clk) begin
    if (!rst_n) wait_count <= 0;
    else if (psel && penable && !pready) wait_count <= wait_count + 1;
    else wait_count <= 0;
  end

  // Enable only inside a selected transfer
  a_enable_selected :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("penable without psel");

  // Follow setup with access
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("setup phase not followed by access");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(psel && !penable))
  else $error("access phase without setup");

  // Keep the request stable from setup to completion
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && (!penable || !pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("request changed inside a transfer");

  // End the access phase after ready
  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else $error("penable held after completion");

  // Report errors only at completion
  a_error_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else $error("pslverr outside a completing access");

  // Raise ready only in the one cycle that completes an access
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_ready_single :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("pready high in two cycles in a row");

  // Drive read data only in the completing cycle of a read
  a_data_at_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !pwrite) |-> prdata == '0)
  else $error("prdata not zero outside a completing read");

  // Clear the registered response at every reset edge
  a_reset_response :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && prdata == '0)
  else $error("APB response after a reset edge");

  // Complete no transfer while rst_n is low
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("pready high while rst_n is low");

  // Bound the wait states
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count <= MAX_WAIT)
  else $error("access held past the wait bound");

endmodule
