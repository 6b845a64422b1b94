// Phase control hold queue

`include "bw_defs.vh"

module bw_ctl_hold #(
    parameter integer NUM_INSTRUMENTS = 128,
    parameter integer HOLD_DEPTH      = 256,
    parameter integer USED_W          = 9
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       append_valid,
    input  wire                       append_is_cmd,
    input  wire [    `BW_INSTR_W-1:0] append_instr,
    input  wire [      `BW_TOK_W-1:0] append_data,
    input  wire                       pop_valid,
    input  wire                       read_valid,
    input  wire                       read_next,
    input  wire [    `BW_INSTR_W-1:0] replay_instr,
    output wire [      `BW_TOK_W-1:0] read_data,
    output wire                       pop_last,
    output wire [NUM_INSTRUMENTS-1:0] nonempty,
    output wire                       full,
    output wire [         USED_W-1:0] used,
    output wire [         USED_W-1:0] high
);

  // Record slots first, then one command slot per instrument
  localparam integer SLOT_COUNT = HOLD_DEPTH + NUM_INSTRUMENTS;
  localparam integer SLOT_W = $clog2(SLOT_COUNT);
  localparam integer POOL_W = $clog2(HOLD_DEPTH);
  localparam [USED_W-1:0] POOL_SIZE = HOLD_DEPTH[USED_W-1:0];
  localparam [SLOT_W-1:0] CMD_BASE = HOLD_DEPTH[SLOT_W-1:0];
  localparam integer IDX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;

  // List indexes drop instrument bits that a smaller build does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] append_index = append_instr[IDX_W-1:0];
  wire [IDX_W-1:0] replay_index = replay_instr[IDX_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SLOT_W-1:0] head_reg[0:NUM_INSTRUMENTS-1];
  reg [SLOT_W-1:0] tail_reg[0:NUM_INSTRUMENTS-1];
  reg [NUM_INSTRUMENTS-1:0] nonempty_reg;

  reg [USED_W-1:0] fresh_reg;
  reg [USED_W-1:0] used_reg;
  reg [USED_W-1:0] high_reg;

  reg bypass_valid_reg;
  reg [SLOT_W-1:0] bypass_slot_reg;
  reg [SLOT_W-1:0] bypass_next_reg;

  wire [SLOT_W-1:0] link_rd_data;
  wire [POOL_W-1:0] free_head;
  wire free_valid;

  // Free list room and count are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire free_room;
  wire [USED_W-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Allocate a slot
  wire fresh_left = fresh_reg != POOL_SIZE;
  wire append_record = append_valid && !append_is_cmd;
  wire take_fresh = append_record && fresh_left;
  wire take_free = append_record && !fresh_left;
  wire [         SLOT_W-1:0] record_slot = fresh_left ? fresh_reg[SLOT_W-1:0] :
      {{(SLOT_W - POOL_W) {1'b0}}, free_head};
  wire [         SLOT_W-1:0] append_slot = append_is_cmd ?
      CMD_BASE + {{(SLOT_W - `BW_INSTR_W) {1'b0}}, append_instr} : record_slot;

  wire append_linked = append_valid && nonempty_reg[append_index];

  // Find the slot after the head being popped. A link written last cycle is not yet on the
  // read port, so it comes from the bypass register.
  wire [SLOT_W-1:0] pop_slot = head_reg[replay_index];
  wire pop_end = pop_slot == tail_reg[replay_index];
  wire [         SLOT_W-1:0] pop_next = (bypass_valid_reg && bypass_slot_reg == pop_slot) ?
      bypass_next_reg : link_rd_data;
  wire pop_record = pop_valid && (pop_slot < CMD_BASE);

  wire [         USED_W-1:0] used_next = (append_record && !pop_record) ? used_reg + 1'b1 :
      (pop_record && !append_record) ? used_reg - 1'b1 : used_reg;

  assign pop_last = pop_end;
  assign full     = !fresh_left && !free_valid;
  assign nonempty = nonempty_reg;
  assign used     = used_reg;
  assign high     = high_reg;

  bw_ram_sp #(
      .DEPTH (SLOT_COUNT),
      .WIDTH (`BW_TOK_W),
      .ADDR_W(SLOT_W)
  ) u_entries (
      .clk  (clk),
      .en   (append_valid || read_valid),
      .we   (append_valid),
      .addr (append_valid ? append_slot : read_next ? pop_next : head_reg[replay_index]),
      .wdata(append_data),
      .rdata(read_data)
  );

  bw_ram_1r1w #(
      .DEPTH (SLOT_COUNT),
      .WIDTH (SLOT_W),
      .ADDR_W(SLOT_W)
  ) u_links (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(head_reg[replay_index]),
      .rd_data(link_rd_data),
      .wr_en  (append_linked),
      .wr_addr(tail_reg[append_index]),
      .wr_data(append_slot)
  );

  bw_fifo #(
      .WIDTH  (POOL_W),
      .DEPTH  (HOLD_DEPTH),
      .COUNT_W(USED_W)
  ) u_free (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pop_record),
      .s_ready(free_room),
      .s_data (pop_slot[POOL_W-1:0]),
      .m_valid(free_valid),
      .m_ready(take_free),
      .m_data (free_head),
      .count  (free_count)
  );

  // Update list ends
  genvar g;
  generate
    for (g = 0; g < NUM_INSTRUMENTS; g = g + 1) begin : g_list
      wire append_here = append_valid && append_instr == g;
      wire pop_here = pop_valid && replay_instr == g;

      always @(posedge clk) begin
        if (!rst_n) begin
          head_reg[g]     <= {SLOT_W{1'b0}};
          tail_reg[g]     <= {SLOT_W{1'b0}};
          nonempty_reg[g] <= 1'b0;
        end else if (append_here) begin
          tail_reg[g]     <= append_slot;
          nonempty_reg[g] <= 1'b1;
          if (!nonempty_reg[g]) head_reg[g] <= append_slot;
        end else if (pop_here) begin
          if (pop_end) nonempty_reg[g] <= 1'b0;
          else head_reg[g] <= pop_next;
        end
      end
    end
  endgenerate

  // Count records and remember the last link write
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg        <= {USED_W{1'b0}};
      used_reg         <= {USED_W{1'b0}};
      high_reg         <= {USED_W{1'b0}};
      bypass_valid_reg <= 1'b0;
      bypass_slot_reg  <= {SLOT_W{1'b0}};
      bypass_next_reg  <= {SLOT_W{1'b0}};
    end else begin
      if (take_fresh) fresh_reg <= fresh_reg + 1'b1;
      used_reg <= used_next;
      if (used_next > high_reg) high_reg <= used_next;
      bypass_valid_reg <= append_linked;
      bypass_slot_reg  <= tail_reg[append_index];
      bypass_next_reg  <= append_slot;
    end
  end



endmodule
