// Order-ID insert and displacement chain

`include "bw_defs.vh"

module bw_oid_chain #(
    parameter integer BUCKET_W = 13,
    parameter integer ENTRY_W  = 84,
    parameter integer WAYS     = 4,
    parameter integer WAY_W    = 2,
    parameter integer INDEX_W  = 3
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     start,
    input  wire [`BW_SESSION_W-1:0] start_session,
    input  wire [   `BW_COID_W-1:0] start_coid,
    input  wire [ `BW_HANDLE_W-1:0] start_handle,
    input  wire                     place_free,
    input  wire                     place_table,
    input  wire [        WAY_W-1:0] place_way,
    input  wire [     BUCKET_W-1:0] place_bucket,
    input  wire [      ENTRY_W-2:0] place_victim,
    input  wire                     notice_ready,
    input  wire [ WAYS*ENTRY_W-1:0] table0_rdata,
    input  wire [ WAYS*ENTRY_W-1:0] table1_rdata,
    input  wire [      INDEX_W-1:0] stash_free_index,
    output wire                     busy,
    output reg                      ram_read,
    output reg                      ram_write,
    output reg                      ram_table,
    output reg  [        WAY_W-1:0] ram_way,
    output reg  [     BUCKET_W-1:0] ram_bucket,
    output reg  [      ENTRY_W-1:0] ram_wdata,
    output reg                      stash_write,
    output wire [`BW_SESSION_W-1:0] stash_session,
    output wire [   `BW_COID_W-1:0] stash_coid,
    output wire [ `BW_HANDLE_W-1:0] stash_handle,
    output reg                      notice_valid,
    output wire [ `BW_HANDLE_W-1:0] notice_handle,
    output reg  [`BW_OID_LOC_W-1:0] notice_location
);

  // Entry fields
  localparam integer HANDLE_LSB = `BW_OID_HANDLE_LSB;
  localparam integer COID_LSB = `BW_OID_COID_LSB;
  localparam integer SESSION_LSB = `BW_OID_SESSION_LSB;
  localparam integer VALID_BIT = `BW_OID_VALID;

  localparam integer LOC_BUCKET_W = `BW_OID_LOC_W - 4;

  // Chain bound
  localparam integer MAX_EVICTIONS = 8;
  localparam integer EVICT_W = 4;

  // States
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PLACE = 3'd1;
  localparam [2:0] ST_HASH = 3'd2;
  localparam [2:0] ST_READ = 3'd3;
  localparam [2:0] ST_MOVE = 3'd4;

  reg     [              2:0] state_reg;
  reg     [              2:0] state_next;
  reg     [`BW_SESSION_W-1:0] session_reg;
  reg     [`BW_SESSION_W-1:0] session_next;
  reg     [   `BW_COID_W-1:0] coid_reg;
  reg     [   `BW_COID_W-1:0] coid_next;
  reg     [ `BW_HANDLE_W-1:0] handle_reg;
  reg     [ `BW_HANDLE_W-1:0] handle_next;
  reg                         table_reg;
  reg                         table_next;
  reg     [     BUCKET_W-1:0] bucket_reg;
  reg     [     BUCKET_W-1:0] bucket_next;
  reg     [        WAY_W-1:0] victim_way_reg;
  reg     [        WAY_W-1:0] victim_way_next;
  reg     [      EVICT_W-1:0] evictions_reg;
  reg     [      EVICT_W-1:0] evictions_next;

  // Only the bucket and victim bits of each CRC are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [    `BW_CRC_W-1:0] crc0;
  wire    [    `BW_CRC_W-1:0] crc1;
  wire    [    `BW_CRC_W-1:0] target_crc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [ WAYS*ENTRY_W-1:0] target_rdata;
  reg     [         WAYS-1:0] target_valid;
  reg     [        WAY_W-1:0] free_way;
  reg                         has_free;
  wire    [      ENTRY_W-1:0] moving_entry;
  wire    [    VALID_BIT-1:0] evicted_entry;
  reg     [ LOC_BUCKET_W-1:0] place_field;
  reg     [ LOC_BUCKET_W-1:0] bucket_field;
  integer                     w;

  bw_oid_hash u_hash (
      .session(session_reg),
      .coid   (coid_reg),
      .crc0   (crc0),
      .crc1   (crc1)
  );

  // Hash the key for the table it leaves. From then on table_reg names its target.
  assign target_crc = table_reg ? crc0 : crc1;
  assign target_rdata = table_reg ? table1_rdata : table0_rdata;
  assign moving_entry = {1'b1, session_reg, coid_reg, handle_reg};
  assign evicted_entry = target_rdata[victim_way_reg*ENTRY_W+:VALID_BIT];

  // Find the lowest free way of the bucket just read
  always @(*) begin
    has_free = 1'b0;
    free_way = {WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      target_valid[w] = target_rdata[w*ENTRY_W+VALID_BIT];
      if (!target_valid[w]) begin
        has_free = 1'b1;
        free_way = w[WAY_W-1:0];
      end
    end
  end

  // Widen buckets to the location field
  always @(*) begin
    place_field = {LOC_BUCKET_W{1'b0}};
    place_field[BUCKET_W-1:0] = place_bucket;
    bucket_field = {LOC_BUCKET_W{1'b0}};
    bucket_field[BUCKET_W-1:0] = bucket_reg;
  end

  // Step the chain
  always @(*) begin
    state_next      = state_reg;
    session_next    = session_reg;
    coid_next       = coid_reg;
    handle_next     = handle_reg;
    table_next      = table_reg;
    bucket_next     = bucket_reg;
    victim_way_next = victim_way_reg;
    evictions_next  = evictions_reg;
    ram_read        = 1'b0;
    ram_write       = 1'b0;
    ram_table       = table_reg;
    ram_way         = free_way;
    ram_bucket      = bucket_reg;
    ram_wdata       = moving_entry;
    stash_write     = 1'b0;
    notice_valid    = 1'b0;
    notice_location = {`BW_OID_LOC_W{1'b0}};

    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          session_next = start_session;
          coid_next    = start_coid;
          handle_next  = start_handle;
          state_next   = ST_PLACE;
        end
      end

      // Write the new key where the reservation says
      ST_PLACE: begin
        ram_table  = place_table;
        ram_way    = place_way;
        ram_bucket = place_bucket;
        if (notice_ready) begin
          ram_write = 1'b1;
          notice_valid = 1'b1;
          notice_location[`BW_OID_LOC_TABLE] = place_table;
          notice_location[`BW_OID_LOC_WAY] = place_way;
          notice_location[`BW_OID_LOC_BUCKET] = place_field;
          if (place_free) begin
            state_next = ST_IDLE;
          end else begin
            session_next   = place_victim[SESSION_LSB+:`BW_SESSION_W];
            coid_next      = place_victim[COID_LSB+:`BW_COID_W];
            handle_next    = place_victim[HANDLE_LSB+:`BW_HANDLE_W];
            table_next     = 1'b0;
            evictions_next = {{(EVICT_W - 1) {1'b0}}, 1'b1};
            state_next     = ST_HASH;
          end
        end
      end

      // Hash the moving key for the other table
      ST_HASH: begin
        table_next      = !table_reg;
        bucket_next     = target_crc[BUCKET_W-1:0];
        victim_way_next = target_crc[BUCKET_W+:WAY_W];
        state_next      = ST_READ;
      end

      ST_READ: begin
        ram_read   = 1'b1;
        state_next = ST_MOVE;
      end

      // Take a free way, evict the victim way, or fall into the stash
      ST_MOVE: begin
        if (notice_ready) begin
          notice_valid = 1'b1;
          notice_location[`BW_OID_LOC_TABLE] = table_reg;
          notice_location[`BW_OID_LOC_BUCKET] = bucket_field;
          if (has_free) begin
            ram_write = 1'b1;
            notice_location[`BW_OID_LOC_WAY] = free_way;
            state_next = ST_IDLE;
          end else if (evictions_reg != MAX_EVICTIONS[EVICT_W-1:0]) begin
            ram_write = 1'b1;
            ram_way = victim_way_reg;
            notice_location[`BW_OID_LOC_WAY] = victim_way_reg;
            session_next = evicted_entry[SESSION_LSB+:`BW_SESSION_W];
            coid_next = evicted_entry[COID_LSB+:`BW_COID_W];
            handle_next = evicted_entry[HANDLE_LSB+:`BW_HANDLE_W];
            evictions_next = evictions_reg + 1'b1;
            state_next = ST_HASH;
          end else begin
            stash_write = 1'b1;
            notice_location = {`BW_OID_LOC_W{1'b0}};
            notice_location[`BW_OID_LOC_STASH] = 1'b1;
            notice_location[INDEX_W-1:0] = stash_free_index;
            state_next = ST_IDLE;
          end
        end
      end

      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_IDLE;
      table_reg     <= 1'b0;
      evictions_reg <= {EVICT_W{1'b0}};
    end else begin
      state_reg     <= state_next;
      table_reg     <= table_next;
      evictions_reg <= evictions_next;
    end
  end

  // Moving key and its target bucket
  always @(posedge clk) begin
    session_reg    <= session_next;
    coid_reg       <= coid_next;
    handle_reg     <= handle_next;
    bucket_reg     <= bucket_next;
    victim_way_reg <= victim_way_next;
  end

  assign busy          = (state_reg != ST_IDLE);
  assign stash_session = session_reg;
  assign stash_coid    = coid_reg;
  assign stash_handle  = handle_reg;
  assign notice_handle = handle_reg;

endmodule
