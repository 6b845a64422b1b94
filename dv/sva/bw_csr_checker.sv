// Register file checker

`include "bw_defs.vh"

module bw_csr_checker (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_apb_psel,
    input logic                          s_apb_penable,
    input logic                          s_apb_pwrite,
    input logic [                  11:0] s_apb_paddr,
    input logic [                  31:0] s_apb_pwdata,
    input logic [                   3:0] s_apb_pstrb,
    input logic                          s_apb_pready,
    input logic [                  31:0] s_apb_prdata,
    input logic                          s_apb_pslverr,
    input logic                          irq,
    input logic                          init_done,
    input logic                          m_cmd_valid,
    input logic                          m_cmd_ready,
    input logic [       `BW_INSTR_W-1:0] m_cmd_instrument,
    input logic [         `BW_CMD_W-1:0] m_cmd_code,
    input logic [                  15:0] m_cmd_frames,
    input logic                          cmd_done_valid,
    input logic [       `BW_INSTR_W-1:0] cmd_done_instrument,
    input logic [  (1<<`BW_INSTR_W)-1:0] inflight_wide,
    input logic [         `BW_IRQ_W-1:0] irq_raw_reg,
    input logic [         `BW_IRQ_W-1:0] irq_enable_reg,
    input logic [                   2:0] cmd_fifo_count,
    input logic                          cmd_issue,
    input logic                          ind_published_clear,
    input logic                          ind_published_pulse,
    input logic [                  31:0] ind_published_reg,
    input logic                          any_inflight,
    input logic [         `BW_CMD_W-1:0] cmd_issue_code,
    input logic [`BW_AUCTION_KIND_W-1:0] auction_kind
);

  localparam logic [2:0] CMD_FIFO_DEPTH = 3'd4;
  localparam int CMD_MAX_WAIT = 32;

  // Check the APB slave
  bw_apb_checker #(
      .ADDR_W  (12),
      .DATA_W  (32),
      .MAX_WAIT(CMD_MAX_WAIT)
  ) u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pready (s_apb_pready),
      .prdata (s_apb_prdata),
      .pslverr(s_apb_pslverr)
  );

  // Register offsets the timing rules name
  localparam logic [9:0] WORD_IRQ_RAW = 10'h004;
  localparam logic [9:0] WORD_IRQ_ENABLE = 10'h005;
  localparam logic [9:0] WORD_IND_PUBLISHED = 10'h00E;
  localparam logic [9:0] WORD_CMD = 10'h010;
  localparam int IRQ_W = `BW_IRQ_W;

  wire apb_setup = s_apb_psel && !s_apb_penable;
  wire apb_done = s_apb_psel && s_apb_penable && s_apb_pready;
  wire [9:0] word = s_apb_paddr[11:2];
  wire cmd_setup = apb_setup && s_apb_pwrite && word == WORD_CMD;

  // Answer every transfer but a CMD write in the access phase
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup && !cmd_setup |=> s_apb_pready)
  else $error("wait state on a transfer other than a CMD write");

  // Hold a CMD write one cycle, or through the check of a configure
  a_cmd_waits :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_setup |=> !s_apb_pready)
  else $error("CMD write answered without a wait state");

  a_cmd_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_setup && s_apb_pstrb[1] && s_apb_pwdata[9:8] != `BW_CMD_CONFIGURE |=> !s_apb_pready ##1 s_apb_pready)
  else $error("CMD write other than a configure not answered after one wait state");

  // Return the value held in the setup cycle, also for registers that change in the access cycle
  a_read_irq_raw :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_setup && !s_apb_pwrite && word == WORD_IRQ_RAW |=> s_apb_prdata == {
        {(32 - IRQ_W) {1'b0}}, $past(
      irq_raw_reg
  )})
  else $error("IRQ_RAW read did not return its setup-cycle value");

  a_read_ind_published :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_setup && !s_apb_pwrite && word == WORD_IND_PUBLISHED |=> s_apb_prdata == $past(
      ind_published_reg
  ))
  else $error("IND_PUBLISHED read did not return its setup-cycle value");

  // Land a write at the edge that completes it
  a_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done && s_apb_pwrite && !s_apb_pslverr && word == WORD_IRQ_ENABLE && s_apb_pstrb[0] |=>
      irq_enable_reg == $past(
      s_apb_pwdata[IRQ_W-1:0]
  ))
  else $error("IRQ_ENABLE write did not land at its completing edge");

  // Hold a command until the record path takes it
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmd_valid && !m_cmd_ready |=> m_cmd_valid && $stable(
      m_cmd_instrument
  ) && $stable(
      m_cmd_code
  ) && $stable(
      m_cmd_frames
  ))
  else $error("command changed before it was taken");

  // Offer no command before initialization ends
  a_cmd_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) m_cmd_valid |-> init_done)
  else $error("command offered before init_done");

  // Offer only real commands
  a_cmd_code :
  assert property (@(posedge clk) disable iff (!rst_n) m_cmd_valid |-> m_cmd_code != `BW_CMD_NONE)
  else $error("command with code zero offered");

  // Never overfill the command FIFO
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fifo_count <= CMD_FIFO_DEPTH)
  else $error("command FIFO count above its depth");

  a_fifo_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fifo_count == CMD_FIFO_DEPTH |-> !cmd_issue)
  else $error("command issued into a full FIFO");

  // Complete only commands that are in flight
  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done_valid |-> inflight_wide[cmd_done_instrument])
  else $error("command done for an instrument with none in flight");

  // Issue at most one command per instrument
  a_issue_single :
  assert property (@(posedge clk) disable iff (!rst_n) m_cmd_valid |-> inflight_wide[m_cmd_instrument])
  else $error("queued command without its in-flight bit");

  // Drive the interrupt from the enabled status
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_raw_reg & irq_enable_reg))
  else $error("irq differs from the enabled status");

  // Check the indicative counter: a write clears it even against a pulse, and a pulse adds one
  a_ind_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      ind_published_clear |=> ind_published_reg == 32'd0);

  a_ind_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ind_published_pulse && !ind_published_clear |=> ind_published_reg == $past(
      ind_published_reg
  ) + 32'd1);

  // Never issue an OPEN with the refused kind, and hold the kind while a command is in flight
  a_open_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_issue && cmd_issue_code == `BW_CMD_OPEN |-> auction_kind <= `BW_AUCTION_VOLATILITY)
  else $error("OPEN issued with auction kind %0d", auction_kind);

  a_kind_stable :
  assert property (@(posedge clk) disable iff (!rst_n) any_inflight |=> $stable(auction_kind))
  else $error("auction kind changed while a command was in flight");

endmodule

bind bw_csr bw_csr_checker u_bw_csr_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_apb_psel         (s_apb_psel),
    .s_apb_penable      (s_apb_penable),
    .s_apb_pwrite       (s_apb_pwrite),
    .s_apb_paddr        (s_apb_paddr),
    .s_apb_pwdata       (s_apb_pwdata),
    .s_apb_pstrb        (s_apb_pstrb),
    .s_apb_pready       (s_apb_pready),
    .s_apb_prdata       (s_apb_prdata),
    .s_apb_pslverr      (s_apb_pslverr),
    .irq                (irq),
    .init_done          (init_done),
    .m_cmd_valid        (m_cmd_valid),
    .m_cmd_ready        (m_cmd_ready),
    .m_cmd_instrument   (m_cmd_instrument),
    .m_cmd_code         (m_cmd_code),
    .m_cmd_frames       (m_cmd_frames),
    .cmd_done_valid     (cmd_done_valid),
    .cmd_done_instrument(cmd_done_instrument),
    .inflight_wide      (inflight_wide),
    .irq_raw_reg        (irq_raw_reg),
    .irq_enable_reg     (irq_enable_reg),
    .cmd_fifo_count     (u_cmd.cmd_fifo_count),
    .cmd_issue          (u_cmd.cmd_issue),
    .ind_published_clear(write_ind_published),
    .ind_published_pulse(ind_published_pulse),
    .ind_published_reg  (ind_published_reg),
    .any_inflight       (any_inflight),
    .cmd_issue_code     (u_cmd.new_code),
    .auction_kind       (cfg_auction_kind)
);
