// Order-ID table

`include "bw_defs.vh"

module bw_oid #(
    parameter integer OID_BUCKETS  = 8192,
    parameter integer OID_BUCKET_W = 13
) (
    input  wire                     clk,
    input  wire                     rst_n,
    output wire                     init_done,
    input  wire                     req_valid,
    output wire                     req_ready,
    input  wire [              1:0] req_cmd,
    input  wire [`BW_SESSION_W-1:0] req_session,
    input  wire [   `BW_COID_W-1:0] req_coid,
    input  wire [ `BW_HANDLE_W-1:0] req_handle,
    input  wire [`BW_OID_LOC_W-1:0] req_location,
    input  wire                     req_reserve,
    output wire                     rsp_valid,
    output wire                     rsp_found,
    output wire [ `BW_HANDLE_W-1:0] rsp_handle,
    output wire [`BW_OID_LOC_W-1:0] rsp_location,
    output wire                     rsp_full,
    output wire                     loc_valid,
    input  wire                     loc_ready,
    output wire [ `BW_HANDLE_W-1:0] loc_handle,
    output wire [`BW_OID_LOC_W-1:0] loc_location,
    output wire [              3:0] stash_used
);

  // Geometry
  localparam integer WAYS = 4;
  localparam integer WAY_W = 2;
  localparam integer RAMS = 2 * WAYS;
  localparam integer STASH_ENTRIES = 8;
  localparam integer STASH_INDEX_W = 3;
  localparam integer STASH_COUNT_W = 4;
  localparam integer CMD_W = 2;
  localparam integer LOC_BUCKET_W = `BW_OID_LOC_W - 4;

  // Entry fields
  localparam integer HANDLE_LSB = `BW_OID_HANDLE_LSB;
  localparam integer COID_LSB = `BW_OID_COID_LSB;
  localparam integer SESSION_LSB = `BW_OID_SESSION_LSB;
  localparam integer VALID_BIT = `BW_OID_VALID;
  localparam integer ENTRY_W = `BW_OID_ENTRY_W;
  localparam integer LAST_BUCKET = OID_BUCKETS - 1;

  // Initialization
  reg     [ OID_BUCKET_W-1:0] init_count_reg;
  reg                         init_done_reg;

  // Hash stage
  reg                         s1_valid_reg;
  reg     [        CMD_W-1:0] s1_cmd_reg;
  reg     [`BW_SESSION_W-1:0] s1_session_reg;
  reg     [   `BW_COID_W-1:0] s1_coid_reg;
  reg     [ `BW_HANDLE_W-1:0] s1_handle_reg;
  reg     [`BW_OID_LOC_W-1:0] s1_location_reg;
  reg                         s1_reserve_reg;
  // Only the bucket and victim bits of each CRC are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [    `BW_CRC_W-1:0] s1_crc0;
  wire    [    `BW_CRC_W-1:0] s1_crc1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Access stage
  reg                         s2_valid_reg;
  reg     [        CMD_W-1:0] s2_cmd_reg;
  reg     [`BW_SESSION_W-1:0] s2_session_reg;
  reg     [   `BW_COID_W-1:0] s2_coid_reg;
  reg     [ `BW_HANDLE_W-1:0] s2_handle_reg;
  reg     [`BW_OID_LOC_W-1:0] s2_location_reg;
  reg                         s2_reserve_reg;
  reg     [ OID_BUCKET_W-1:0] s2_bucket0_reg;
  reg     [ OID_BUCKET_W-1:0] s2_bucket1_reg;
  reg     [        WAY_W-1:0] s2_victim_way_reg;

  // Compare stage
  reg                         s3_lookup_reg;
  reg                         s3_reserve_reg;
  reg     [`BW_SESSION_W-1:0] s3_session_reg;
  reg     [   `BW_COID_W-1:0] s3_coid_reg;
  reg     [ OID_BUCKET_W-1:0] s3_bucket0_reg;
  reg     [ OID_BUCKET_W-1:0] s3_bucket1_reg;
  reg     [        WAY_W-1:0] s3_victim_way_reg;

  // Responses
  reg                         rsp_valid_reg;
  reg                         rsp_found_reg;
  reg     [ `BW_HANDLE_W-1:0] rsp_handle_reg;
  reg     [`BW_OID_LOC_W-1:0] rsp_location_reg;
  reg                         rsp_full_reg;

  // Reservation held for the owed insert
  reg                         res_valid_reg;
  reg                         res_valid_next;
  reg     [`BW_SESSION_W-1:0] res_session_reg;
  reg     [   `BW_COID_W-1:0] res_coid_reg;
  reg     [ OID_BUCKET_W-1:0] res_bucket0_reg;
  reg     [ OID_BUCKET_W-1:0] res_bucket1_reg;
  reg     [        WAY_W-1:0] res_victim_way_reg;
  reg     [         RAMS-1:0] res_way_valid_reg;
  reg     [         RAMS-1:0] res_way_valid_next;
  reg     [    VALID_BIT-1:0] res_victim_reg;

  // Location notices
  reg                         loc_valid_reg;
  reg     [ `BW_HANDLE_W-1:0] loc_handle_reg;
  reg     [`BW_OID_LOC_W-1:0] loc_location_reg;

  // Way RAM ports
  reg     [         RAMS-1:0] ram_en;
  reg                         ram_we;
  reg     [ OID_BUCKET_W-1:0] ram_addr              [0:1];
  reg     [      ENTRY_W-1:0] ram_wdata;
  wire    [ RAMS*ENTRY_W-1:0] ram_rdata;

  // Stash
  wire                        stash_hit;
  wire    [STASH_INDEX_W-1:0] stash_hit_index;
  wire    [ `BW_HANDLE_W-1:0] stash_hit_handle;
  wire    [STASH_INDEX_W-1:0] stash_free_index;
  wire                        stash_full;
  wire    [STASH_COUNT_W-1:0] stash_count;

  // Chain
  wire                        chain_busy;
  wire                        chain_read;
  wire                        chain_write;
  wire                        chain_table;
  wire    [        WAY_W-1:0] chain_way;
  wire    [ OID_BUCKET_W-1:0] chain_bucket;
  wire    [      ENTRY_W-1:0] chain_wdata;
  wire                        chain_stash_write;
  wire    [`BW_SESSION_W-1:0] chain_stash_session;
  wire    [   `BW_COID_W-1:0] chain_stash_coid;
  wire    [ `BW_HANDLE_W-1:0] chain_stash_handle;
  wire                        chain_notice_valid;
  wire    [ `BW_HANDLE_W-1:0] chain_notice_handle;
  wire    [`BW_OID_LOC_W-1:0] chain_notice_location;

  wire                        accept;
  wire                        hold;
  wire                        chain_start;
  wire                        notice_ready;
  wire                        s2_lookup;
  wire                        s2_insert;
  wire                        s2_delete;
  wire                        s2_release;
  wire                        s2_delete_stash;
  wire                        s2_delete_way;
  wire                        delete_table;
  wire    [        WAY_W-1:0] delete_way;
  wire    [ OID_BUCKET_W-1:0] delete_bucket;
  wire                        insert_direct;
  wire    [      ENTRY_W-1:0] insert_entry;
  reg     [         RAMS-1:0] delete_mask_res;
  reg     [         RAMS-1:0] delete_mask_s3;
  reg                         place_free;
  reg                         place_table;
  reg     [        WAY_W-1:0] place_way;
  wire    [ OID_BUCKET_W-1:0] place_bucket;
  reg     [`BW_OID_LOC_W-1:0] place_location;
  reg     [         RAMS-1:0] s3_way_valid;
  reg     [         RAMS-1:0] s3_match;
  reg                         s3_way_found;
  reg     [        WAY_W-1:0] s3_match_way;
  reg                         s3_match_table;
  reg     [ `BW_HANDLE_W-1:0] s3_match_handle;
  reg     [`BW_OID_LOC_W-1:0] s3_location;
  reg     [ LOC_BUCKET_W-1:0] place_field;
  reg     [ LOC_BUCKET_W-1:0] match_field;
  // Bucket bits above OID_BUCKET_W are zero in a location
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ LOC_BUCKET_W-1:0] delete_field;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        s3_found;
  wire                        s3_no_room;
  wire                        s3_reserve_taken;
  wire    [    VALID_BIT-1:0] s3_victim_entry;
  integer                     k;

  // Accept requests
  assign hold = chain_busy || chain_start;
  assign req_ready = rst_n && init_done_reg && !hold;
  assign accept = req_valid && req_ready;

  // Clear every way after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      init_count_reg <= {OID_BUCKET_W{1'b0}};
      init_done_reg  <= 1'b0;
    end else if (!init_done_reg) begin
      init_count_reg <= init_count_reg + 1'b1;
      if (init_count_reg == LAST_BUCKET[OID_BUCKET_W-1:0]) init_done_reg <= 1'b1;
    end
  end

  // Register the request. Both early stages hold while a chain owns the RAMs,
  // so requests behind an insert see every write of its chain.
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (!hold) begin
      s1_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      s1_cmd_reg      <= req_cmd;
      s1_session_reg  <= req_session;
      s1_coid_reg     <= req_coid;
      s1_handle_reg   <= req_handle;
      s1_location_reg <= req_location;
      s1_reserve_reg  <= req_reserve;
    end
  end

  // Hash the key
  bw_oid_hash u_hash (
      .session(s1_session_reg),
      .coid   (s1_coid_reg),
      .crc0   (s1_crc0),
      .crc1   (s1_crc1)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg && !hold;
    end
  end

  always @(posedge clk) begin
    if (!hold) begin
      s2_cmd_reg        <= s1_cmd_reg;
      s2_session_reg    <= s1_session_reg;
      s2_coid_reg       <= s1_coid_reg;
      s2_handle_reg     <= s1_handle_reg;
      s2_location_reg   <= s1_location_reg;
      s2_reserve_reg    <= s1_reserve_reg;
      s2_bucket0_reg    <= s1_crc0[OID_BUCKET_W-1:0];
      s2_bucket1_reg    <= s1_crc1[OID_BUCKET_W-1:0];
      s2_victim_way_reg <= s1_crc0[OID_BUCKET_W+:WAY_W];
    end
  end

  // Decode the access stage
  assign s2_lookup = s2_valid_reg && (s2_cmd_reg == `BW_OIDREQ_LOOKUP);
  assign s2_insert = s2_valid_reg && (s2_cmd_reg == `BW_OIDREQ_INSERT);
  assign s2_delete = s2_valid_reg && (s2_cmd_reg == `BW_OIDREQ_DELETE);
  assign s2_release = s2_valid_reg && (s2_cmd_reg == `BW_OIDREQ_RELEASE);
  assign s2_delete_stash = s2_delete && s2_location_reg[`BW_OID_LOC_STASH];
  assign s2_delete_way = s2_delete && !s2_location_reg[`BW_OID_LOC_STASH];
  assign delete_table = s2_location_reg[`BW_OID_LOC_TABLE];
  assign delete_way = s2_location_reg[`BW_OID_LOC_WAY];
  assign delete_field = s2_location_reg[`BW_OID_LOC_BUCKET];
  assign delete_bucket = delete_field[OID_BUCKET_W-1:0];

  // Place the reserved key in table 0, then table 1, else at its victim way
  always @(*) begin
    place_free  = 1'b0;
    place_table = 1'b0;
    place_way   = res_victim_way_reg;
    for (k = RAMS - 1; k >= 0; k = k - 1) begin
      if (!res_way_valid_reg[k]) begin
        place_free  = 1'b1;
        place_table = (k >= WAYS);
        place_way   = k[WAY_W-1:0];
      end
    end
  end

  assign place_bucket = place_table ? res_bucket1_reg : res_bucket0_reg;

  always @(*) begin
    place_field = {LOC_BUCKET_W{1'b0}};
    place_field[OID_BUCKET_W-1:0] = place_bucket;
    place_location = {`BW_OID_LOC_W{1'b0}};
    place_location[`BW_OID_LOC_TABLE] = place_table;
    place_location[`BW_OID_LOC_BUCKET] = place_field;
    place_location[`BW_OID_LOC_WAY] = place_way;
  end

  // An insert that must evict or wait for the notice port goes to the chain
  assign notice_ready  = !loc_valid_reg || loc_ready;
  assign insert_direct = s2_insert && place_free && !loc_valid_reg;
  assign chain_start   = s2_insert && !(place_free && !loc_valid_reg);
  assign insert_entry  = {1'b1, res_session_reg, res_coid_reg, s2_handle_reg};

  // Drive the way RAMs
  always @(*) begin
    ram_en      = {RAMS{1'b0}};
    ram_we      = 1'b0;
    ram_addr[0] = s2_bucket0_reg;
    ram_addr[1] = s2_bucket1_reg;
    ram_wdata   = {ENTRY_W{1'b0}};
    if (!init_done_reg) begin
      ram_en      = {RAMS{1'b1}};
      ram_we      = 1'b1;
      ram_addr[0] = init_count_reg;
      ram_addr[1] = init_count_reg;
    end else if (chain_busy) begin
      ram_we      = chain_write;
      ram_addr[0] = chain_bucket;
      ram_addr[1] = chain_bucket;
      ram_wdata   = chain_wdata;
      for (k = 0; k < RAMS; k = k + 1) begin
        ram_en[k] = ((k >= WAYS) == chain_table) &&
            (chain_read || (chain_write && (k[WAY_W-1:0] == chain_way)));
      end
    end else if (s2_lookup) begin
      ram_en = {RAMS{1'b1}};
    end else if (s2_delete_way) begin
      ram_we      = 1'b1;
      ram_addr[0] = delete_bucket;
      ram_addr[1] = delete_bucket;
      for (k = 0; k < RAMS; k = k + 1) begin
        ram_en[k] = ((k >= WAYS) == delete_table) && (k[WAY_W-1:0] == delete_way);
      end
    end else if (insert_direct) begin
      ram_we      = 1'b1;
      ram_addr[0] = place_bucket;
      ram_addr[1] = place_bucket;
      ram_wdata   = insert_entry;
      for (k = 0; k < RAMS; k = k + 1) begin
        ram_en[k] = ((k >= WAYS) == place_table) && (k[WAY_W-1:0] == place_way);
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < RAMS; g = g + 1) begin : g_way
      bw_ram_sp #(
          .DEPTH (OID_BUCKETS),
          .WIDTH (ENTRY_W),
          .ADDR_W(OID_BUCKET_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[g]),
          .we   (ram_we),
          .addr (ram_addr[g/WAYS]),
          .wdata(ram_wdata),
          .rdata(ram_rdata[g*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // Stash entries in flops
  bw_oid_stash #(
      .ENTRIES(STASH_ENTRIES),
      .INDEX_W(STASH_INDEX_W),
      .COUNT_W(STASH_COUNT_W)
  ) u_stash (
      .clk          (clk),
      .rst_n        (rst_n),
      .match_session(s2_session_reg),
      .match_coid   (s2_coid_reg),
      .hit          (stash_hit),
      .hit_index    (stash_hit_index),
      .hit_handle   (stash_hit_handle),
      .clear_valid  (s2_delete_stash),
      .clear_index  (s2_location_reg[STASH_INDEX_W-1:0]),
      .write_valid  (chain_stash_write),
      .write_session(chain_stash_session),
      .write_coid   (chain_stash_coid),
      .write_handle (chain_stash_handle),
      .free_index   (stash_free_index),
      .full         (stash_full),
      .used         (stash_count)
  );

  // Displacement chain
  bw_oid_chain #(
      .BUCKET_W(OID_BUCKET_W),
      .ENTRY_W (ENTRY_W),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .INDEX_W (STASH_INDEX_W)
  ) u_chain (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (chain_start),
      .start_session   (res_session_reg),
      .start_coid      (res_coid_reg),
      .start_handle    (s2_handle_reg),
      .place_free      (place_free),
      .place_table     (place_table),
      .place_way       (place_way),
      .place_bucket    (place_bucket),
      .place_victim    (res_victim_reg),
      .notice_ready    (notice_ready),
      .table0_rdata    (ram_rdata[0+:WAYS*ENTRY_W]),
      .table1_rdata    (ram_rdata[WAYS*ENTRY_W+:WAYS*ENTRY_W]),
      .stash_free_index(stash_free_index),
      .busy            (chain_busy),
      .ram_read        (chain_read),
      .ram_write       (chain_write),
      .ram_table       (chain_table),
      .ram_way         (chain_way),
      .ram_bucket      (chain_bucket),
      .ram_wdata       (chain_wdata),
      .stash_write     (chain_stash_write),
      .stash_session   (chain_stash_session),
      .stash_coid      (chain_stash_coid),
      .stash_handle    (chain_stash_handle),
      .notice_valid    (chain_notice_valid),
      .notice_handle   (chain_notice_handle),
      .notice_location (chain_notice_location)
  );

  // Carry lookups to the compare stage
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_lookup_reg <= 1'b0;
    end else begin
      s3_lookup_reg <= s2_lookup;
    end
  end

  always @(posedge clk) begin
    s3_reserve_reg    <= s2_reserve_reg;
    s3_session_reg    <= s2_session_reg;
    s3_coid_reg       <= s2_coid_reg;
    s3_bucket0_reg    <= s2_bucket0_reg;
    s3_bucket1_reg    <= s2_bucket1_reg;
    s3_victim_way_reg <= s2_victim_way_reg;
  end

  // Compare the eight ways with the key
  always @(*) begin
    s3_way_found    = 1'b0;
    s3_match_way    = {WAY_W{1'b0}};
    s3_match_table  = 1'b0;
    s3_match_handle = {`BW_HANDLE_W{1'b0}};
    for (k = RAMS - 1; k >= 0; k = k - 1) begin
      s3_way_valid[k] = ram_rdata[k*ENTRY_W+VALID_BIT];
      s3_match[k] = s3_way_valid[k] &&
          (ram_rdata[k*ENTRY_W+SESSION_LSB+:`BW_SESSION_W] == s3_session_reg) &&
          (ram_rdata[k*ENTRY_W+COID_LSB+:`BW_COID_W] == s3_coid_reg);
      if (s3_match[k]) begin
        s3_way_found    = 1'b1;
        s3_match_way    = k[WAY_W-1:0];
        s3_match_table  = (k >= WAYS);
        s3_match_handle = ram_rdata[k*ENTRY_W+HANDLE_LSB+:`BW_HANDLE_W];
      end
    end
  end

  always @(*) begin
    match_field = {LOC_BUCKET_W{1'b0}};
    match_field[OID_BUCKET_W-1:0] = s3_match_table ? s3_bucket1_reg : s3_bucket0_reg;
    s3_location = {`BW_OID_LOC_W{1'b0}};
    if (s3_way_found) begin
      s3_location[`BW_OID_LOC_TABLE] = s3_match_table;
      s3_location[`BW_OID_LOC_BUCKET] = match_field;
      s3_location[`BW_OID_LOC_WAY] = s3_match_way;
    end else if (stash_hit) begin
      s3_location[`BW_OID_LOC_STASH] = 1'b1;
      s3_location[STASH_INDEX_W-1:0] = stash_hit_index;
    end
  end

  assign s3_found = s3_way_found || stash_hit;
  assign s3_no_room = (&s3_way_valid) && stash_full;
  assign s3_reserve_taken = s3_lookup_reg && s3_reserve_reg && !s3_found && !s3_no_room;
  assign s3_victim_entry = ram_rdata[s3_victim_way_reg*ENTRY_W+:VALID_BIT];

  // Respond to lookups
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= s3_lookup_reg;
    end
  end

  always @(posedge clk) begin
    rsp_found_reg <= s3_found;
    rsp_handle_reg   <= s3_way_found ? s3_match_handle : (stash_hit ? stash_hit_handle : {`BW_HANDLE_W{1'b0}});
    rsp_location_reg <= s3_location;
    rsp_full_reg <= s3_lookup_reg && s3_reserve_reg && !s3_found && s3_no_room;
  end

  // Track deletes that land on the reserved buckets. A delete one cycle behind
  // the reserving lookup is applied to the way bits being captured.
  always @(*) begin
    for (k = 0; k < RAMS; k = k + 1) begin
      delete_mask_res[k] = s2_delete_way && ((k >= WAYS) == delete_table) &&
          (k[WAY_W-1:0] == delete_way) &&
          (delete_bucket == ((k >= WAYS) ? res_bucket1_reg : res_bucket0_reg));
      delete_mask_s3[k] = s2_delete_way && ((k >= WAYS) == delete_table) &&
          (k[WAY_W-1:0] == delete_way) &&
          (delete_bucket == ((k >= WAYS) ? s3_bucket1_reg : s3_bucket0_reg));
    end
  end

  always @(*) begin
    res_valid_next = res_valid_reg;
    res_way_valid_next = res_way_valid_reg & ~delete_mask_res;
    if (s2_insert || s2_release) res_valid_next = 1'b0;
    if (s3_reserve_taken) begin
      res_valid_next = 1'b1;
      res_way_valid_next = s3_way_valid & ~delete_mask_s3;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg     <= 1'b0;
      res_way_valid_reg <= {RAMS{1'b1}};
    end else begin
      res_valid_reg     <= res_valid_next;
      res_way_valid_reg <= res_way_valid_next;
    end
  end

  always @(posedge clk) begin
    if (s3_reserve_taken) begin
      res_session_reg    <= s3_session_reg;
      res_coid_reg       <= s3_coid_reg;
      res_bucket0_reg    <= s3_bucket0_reg;
      res_bucket1_reg    <= s3_bucket1_reg;
      res_victim_way_reg <= s3_victim_way_reg;
      res_victim_reg     <= s3_victim_entry;
    end
  end

  // Report every written entry
  always @(posedge clk) begin
    if (!rst_n) begin
      loc_valid_reg <= 1'b0;
    end else if (insert_direct || chain_notice_valid) begin
      loc_valid_reg <= 1'b1;
    end else if (loc_ready) begin
      loc_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (insert_direct) begin
      loc_handle_reg   <= s2_handle_reg;
      loc_location_reg <= place_location;
    end else if (chain_notice_valid) begin
      loc_handle_reg   <= chain_notice_handle;
      loc_location_reg <= chain_notice_location;
    end
  end

  assign init_done    = init_done_reg;
  assign rsp_valid    = rsp_valid_reg;
  assign rsp_found    = rsp_found_reg;
  assign rsp_handle   = rsp_handle_reg;
  assign rsp_location = rsp_location_reg;
  assign rsp_full     = rsp_full_reg;
  assign loc_valid    = loc_valid_reg;
  assign loc_handle   = loc_handle_reg;
  assign loc_location = loc_location_reg;
  assign stash_used   = stash_count;

endmodule
