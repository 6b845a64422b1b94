// Queues and totals checker

`include "bw_defs.vh"

module bw_agg_checker (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic eng_req_valid,
    input logic eng_req_ready,
    input logic eng_req_write,
    input logic eng_req_side,
    input logic eng_rsp_valid,
    input logic scan_req_valid,
    input logic scan_rsp_valid,
    input logic walk_buy_req_valid,
    input logic walk_buy_req_ready,
    input logic walk_buy_req_side,
    input logic walk_buy_rsp_valid,
    input logic walk_sell_req_valid,
    input logic walk_sell_req_ready,
    input logic walk_sell_req_side,
    input logic walk_sell_rsp_valid
);

  wire eng_fire = eng_req_valid && eng_req_ready;
  wire eng_read = eng_fire && (eng_req_write == `BW_AGGREQ_READ);
  wire walk_buy_fire = walk_buy_req_valid && walk_buy_req_ready;
  wire walk_sell_fire = walk_sell_req_valid && walk_sell_req_ready;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing is taken before the entries are cleared
  a_no_request_before_init :
  assert property (!init_done |-> !eng_fire && !walk_buy_fire && !walk_sell_fire);
  a_no_scan_before_init :
  assert property (scan_req_valid |-> init_done);

  // Scan takes both RAMs, and each side RAM serves one port a cycle
  a_scan_priority :
  assert property (scan_req_valid |->
                   !eng_req_ready && !walk_buy_req_ready && !walk_sell_req_ready);
  a_buy_ram_once :
  assert property ($onehot0(
      {
        walk_buy_fire && !walk_buy_req_side,
        walk_sell_fire && !walk_sell_req_side,
        eng_fire && !eng_req_side
      }
  ));
  a_sell_ram_once :
  assert property ($onehot0(
      {
        walk_buy_fire && walk_buy_req_side,
        walk_sell_fire && walk_sell_req_side,
        eng_fire && eng_req_side
      }
  ));
  a_walker_priority :
  assert property ((walk_buy_req_valid && (walk_buy_req_side == eng_req_side)) |-> !eng_req_ready);

  // Every read answers in exactly two cycles
  a_scan_latency :
  assert property (scan_req_valid |-> ##2 scan_rsp_valid);
  a_scan_response :
  assert property (scan_rsp_valid |-> $past(scan_req_valid, 2));
  a_engine_latency :
  assert property (eng_read |-> ##2 eng_rsp_valid);
  a_engine_response :
  assert property (eng_rsp_valid |-> $past(eng_read, 2));
  a_walk_buy_latency :
  assert property (walk_buy_fire |-> ##2 walk_buy_rsp_valid);
  a_walk_buy_response :
  assert property (walk_buy_rsp_valid |-> $past(walk_buy_fire, 2));
  a_walk_sell_latency :
  assert property (walk_sell_fire |-> ##2 walk_sell_rsp_valid);
  a_walk_sell_response :
  assert property (walk_sell_rsp_valid |-> $past(walk_sell_fire, 2));

endmodule

bind bw_agg bw_agg_checker u_agg_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .eng_req_valid      (eng_req_valid),
    .eng_req_ready      (eng_req_ready),
    .eng_req_write      (eng_req_write),
    .eng_req_side       (eng_req_side),
    .eng_rsp_valid      (eng_rsp_valid),
    .scan_req_valid     (scan_req_valid),
    .scan_rsp_valid     (scan_rsp_valid),
    .walk_buy_req_valid (walk_buy_req_valid),
    .walk_buy_req_ready (walk_buy_req_ready),
    .walk_buy_req_side  (walk_buy_req_side),
    .walk_buy_rsp_valid (walk_buy_rsp_valid),
    .walk_sell_req_valid(walk_sell_req_valid),
    .walk_sell_req_ready(walk_sell_req_ready),
    .walk_sell_req_side (walk_sell_req_side),
    .walk_sell_rsp_valid(walk_sell_rsp_valid)
);
