// Order-ID stash

`include "bw_defs.vh"

module bw_oid_stash #(
    parameter integer ENTRIES = 8,
    parameter integer INDEX_W = 3,
    parameter integer COUNT_W = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [`BW_SESSION_W-1:0] match_session,
    input  wire [   `BW_COID_W-1:0] match_coid,
    output wire                     hit,
    output wire [      INDEX_W-1:0] hit_index,
    output wire [ `BW_HANDLE_W-1:0] hit_handle,
    input  wire                     clear_valid,
    input  wire [      INDEX_W-1:0] clear_index,
    input  wire                     write_valid,
    input  wire [`BW_SESSION_W-1:0] write_session,
    input  wire [   `BW_COID_W-1:0] write_coid,
    input  wire [ `BW_HANDLE_W-1:0] write_handle,
    output wire [      INDEX_W-1:0] free_index,
    output wire                     full,
    output wire [      COUNT_W-1:0] used
);

  reg     [      ENTRIES-1:0] valid_reg;
  reg     [      ENTRIES-1:0] valid_next;
  reg     [`BW_SESSION_W-1:0] session_reg    [0:ENTRIES-1];
  reg     [   `BW_COID_W-1:0] coid_reg       [0:ENTRIES-1];
  reg     [ `BW_HANDLE_W-1:0] handle_reg     [0:ENTRIES-1];
  reg                         hit_reg;
  reg     [      INDEX_W-1:0] hit_index_reg;
  reg     [ `BW_HANDLE_W-1:0] hit_handle_reg;
  reg     [      COUNT_W-1:0] used_reg;

  reg     [      ENTRIES-1:0] match;
  reg     [      INDEX_W-1:0] match_index;
  reg     [      INDEX_W-1:0] lowest_free;
  reg     [      COUNT_W-1:0] used_next;
  integer                     i;

  // Compare every entry with the key
  always @(*) begin
    match = {ENTRIES{1'b0}};
    match_index = {INDEX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      match[i] = valid_reg[i] && (session_reg[i] == match_session) && (coid_reg[i] == match_coid);
      if (match[i]) match_index = i[INDEX_W-1:0];
    end
  end

  // Find the lowest free entry
  always @(*) begin
    lowest_free = {INDEX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) lowest_free = i[INDEX_W-1:0];
    end
  end

  // Apply clear and write
  always @(*) begin
    valid_next = valid_reg;
    if (clear_valid) valid_next[clear_index] = 1'b0;
    if (write_valid) valid_next[lowest_free] = 1'b1;
    used_next = {COUNT_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      used_next = used_next + {{(COUNT_W - 1) {1'b0}}, valid_next[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      used_reg  <= {COUNT_W{1'b0}};
      hit_reg   <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      used_reg  <= used_next;
      hit_reg   <= |match;
    end
  end

  // Store entry contents and the registered match
  always @(posedge clk) begin
    if (write_valid) begin
      session_reg[lowest_free] <= write_session;
      coid_reg[lowest_free]    <= write_coid;
      handle_reg[lowest_free]  <= write_handle;
    end
    hit_index_reg  <= match_index;
    hit_handle_reg <= handle_reg[match_index];
  end

  assign hit        = hit_reg;
  assign hit_index  = hit_index_reg;
  assign hit_handle = hit_handle_reg;
  assign free_index = lowest_free;
  assign full       = &valid_reg;
  assign used       = used_reg;

endmodule
