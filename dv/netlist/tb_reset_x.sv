// Netlist reset from unknown state

`timescale 1ns / 1ps

module tb_reset_x;

  // The specification sets no minimum reset length, and every register reads its
  // reset value in the cycle after rst_n rises, so one reset edge is the default
  localparam integer CHECK_CYCLES = 2000;
  localparam integer APB_STATUS = 12'h00C;
  localparam integer STATUS_INIT_DONE = 0;

  integer reset_cycles;
  integer cycle;
  integer failures;
  integer first_unknown;
  integer init_cycle;
  reg transfer_done;

  reg clk;
  reg rst_n;
  reg [63:0] time_of_day;
  reg [63:0] s_axis_tdata;
  reg [7:0] s_axis_tkeep;
  reg s_axis_tvalid;
  reg s_axis_tlast;
  reg s_axis_tuser;
  reg m_axis_tready;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [11:0] s_apb_paddr;
  reg [31:0] s_apb_pwdata;
  reg [3:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;

  wire s_axis_tready;
  wire [127:0] m_axis_tdata;
  wire [15:0] m_axis_tkeep;
  wire m_axis_tvalid;
  wire m_axis_tlast;
  wire s_apb_pready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire irq;

  bw_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_of_day  (time_of_day),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // Control outputs as one word
  wire [20:0] control = {
    s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tkeep, s_apb_pready, s_apb_pslverr, irq
  };

  // Report which control output is unknown
  task report_unknown;
    begin
      $display(
          "cycle %0d after reset: unknown control output: s_axis_tready=%b m_axis_tvalid=%b m_axis_tlast=%b m_axis_tkeep=%b s_apb_pready=%b s_apb_pslverr=%b irq=%b",
          cycle, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tkeep, s_apb_pready,
          s_apb_pslverr, irq);
    end
  endtask

  // Start one APB read with its setup phase
  task apb_read_setup(input [11:0] address);
    begin
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'b0;
      s_apb_paddr = address;
    end
  endtask

  always #1.25 clk = ~clk;

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    $display("reset from unknown state: rst_n low for %0d cycle%s, then %0d cycles checked",
             reset_cycles, reset_cycles == 1 ? "" : "s", CHECK_CYCLES);

    // Hold reset with every input known and idle
    clk = 1'b0;
    rst_n = 1'b0;
    time_of_day = 64'd1_000_000;
    s_axis_tdata = 64'd0;
    s_axis_tkeep = 8'hFF;
    s_axis_tvalid = 1'b0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = 1'b0;
    m_axis_tready = 1'b1;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = 12'd0;
    s_apb_pwdata = 32'd0;
    s_apb_pstrb = 4'd0;
    s_apb_pprot = 3'd0;
    repeat (reset_cycles) @(posedge clk);

    // Release reset and start a STATUS read in the first cycle after it
    #0.1 rst_n = 1'b1;
    apb_read_setup(APB_STATUS);
    failures = 0;
    first_unknown = -1;
    init_cycle = -1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      // Sample the outputs just before the next edge
      #2.3;
      if ($isunknown(control)) begin
        if (failures < 10) report_unknown();
        if (first_unknown < 0) first_unknown = cycle;
        failures = failures + 1;
      end
      if (s_apb_psel && s_apb_penable && s_apb_pready === 1'b1) begin
        if ($isunknown(s_apb_prdata)) begin
          $display("cycle %0d after reset: STATUS reads %b", cycle, s_apb_prdata);
          failures = failures + 1;
        end else if (s_apb_prdata[STATUS_INIT_DONE] && init_cycle < 0) begin
          init_cycle = cycle;
          $display("cycle %0d after reset: STATUS reads 0x%08x, initialization done", cycle,
                   s_apb_prdata);
        end
      end
      transfer_done = s_apb_psel && s_apb_penable && s_apb_pready === 1'b1;
      @(posedge clk);
      #0.1;
      time_of_day = time_of_day + 64'd1;

      // Step the read, and read STATUS again every 16 cycles
      if (transfer_done) begin
        s_apb_psel = 1'b0;
        s_apb_penable = 1'b0;
      end else if (s_apb_psel && !s_apb_penable) begin
        s_apb_penable = 1'b1;
      end else if (!s_apb_psel && cycle % 16 == 15) begin
        apb_read_setup(APB_STATUS);
      end
    end

    // Sum up
    if (init_cycle < 0) begin
      $display("initialization never reported done in %0d cycles", CHECK_CYCLES);
      failures = failures + 1;
    end
    if (s_axis_tready !== 1'b1) begin
      $display("s_axis_tready is %b after initialization, expected 1", s_axis_tready);
      failures = failures + 1;
    end
    if (failures != 0) begin
      $error("reset from unknown state: %0d failures, the first in cycle %0d after reset",
             failures, first_unknown);
    end else begin
      $display("reset from unknown state: every control output known in all %0d cycles",
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
