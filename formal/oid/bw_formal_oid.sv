// Order-ID table proof harness

`include "bw_defs.vh"

module bw_formal_oid #(
    parameter integer BUCKETS  = 2,
    parameter integer BUCKET_W = 1,
    parameter integer KEY_BITS = 4,
    // Op of a one-op proof job (1 insert, 2 delete, 3 lookup), and the cycle by
    // which it must be done
    parameter integer OP       = 0,
    parameter integer BOUND    = 40,
    // An insert job may stop at the first eviction step, which the step job takes on
    parameter integer TO_STEP  = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     req_request,
    input  wire [              1:0] req_cmd,
    input  wire [     KEY_BITS-1:0] req_key,
    input  wire                     req_reserve,
    input  wire                     req_pick_stash,
    input  wire                     req_pick_table,
    input  wire [     BUCKET_W-1:0] req_pick_bucket,
    input  wire [              2:0] req_pick_index,
    input  wire                     loc_ready,
    input  wire [     KEY_BITS-1:0] watch_key,
    output wire                     init_done,
    output wire                     req_valid,
    output wire                     req_ready,
    output wire [ `BW_HANDLE_W-1:0] req_handle,
    output reg  [`BW_OID_LOC_W-1:0] req_location,
    output wire                     rsp_valid,
    output wire                     rsp_found,
    output wire [ `BW_HANDLE_W-1:0] rsp_handle,
    output wire [`BW_OID_LOC_W-1:0] rsp_location,
    output wire                     rsp_full,
    output wire                     loc_valid,
    output wire [ `BW_HANDLE_W-1:0] loc_handle,
    output wire [`BW_OID_LOC_W-1:0] loc_location,
    output wire [              3:0] stash_used,
    output wire                     watch_present,
    output wire                     watch_response,
    output wire                     watch_expected
);

  localparam integer PENDING = 16;
  localparam integer PENDING_W = 4;
  localparam integer DELETE_GAP = 3;
  localparam integer STASH_INDEX_W = 3;
  localparam [3:0] STASH_ENTRIES = 4'd8;
  localparam [`BW_HANDLE_W-1:0] WATCH_HANDLE = 1;
  localparam [`BW_HANDLE_W-1:0] OTHER_HANDLE = 0;

  // The proof starts from this value, and the testbench drives reset itself
  /* verilator lint_off PROCASSINIT */
  reg first_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Start the proof in reset, or out of reset from a consistent table
  always @(posedge clk) first_reg <= 1'b0;

`ifdef BW_PROOF_TABLE
  always @(*) assume (rst_n);
`elsif BW_PROOF_OP
  always @(*) assume (rst_n);
`else
  always @(*) begin
    if (first_reg) assume (!rst_n);
  end
`endif

  // Choose the watched key during reset
  reg [KEY_BITS-1:0] watch_key_reg;

  always @(posedge clk) begin
    if (!rst_n) watch_key_reg <= watch_key;
  end

  // Requester state: owed insert, reservation in flight, key it reserved
  reg owed_reg;
  reg reserve_pending_reg;
  reg [KEY_BITS-1:0] reserved_key_reg;
  reg [PENDING_W-1:0] since_insert_reg;
  reg [PENDING-1:0] pend_watch_reg;
  reg [PENDING-1:0] pend_present_reg;
  reg [PENDING-1:0] pend_reserve_reg;
  reg [PENDING_W-1:0] pend_count_reg;

  wire front_reserve = pend_reserve_reg[0];
  wire owed_now = rsp_valid && front_reserve && !rsp_found && !rsp_full;
  wire owed = owed_reg || owed_now;

  // Send only what the order store may send: lookups while nothing is owed, the owed
  // insert or release, and deletes clear of a fresh insert
  wire is_lookup = (req_cmd == `BW_OIDREQ_LOOKUP);
  wire is_insert = (req_cmd == `BW_OIDREQ_INSERT);
  wire is_delete = (req_cmd == `BW_OIDREQ_DELETE);
  wire is_release = (req_cmd == `BW_OIDREQ_RELEASE);
  wire legal = is_lookup ? !(owed || reserve_pending_reg) :
      (is_delete ? (since_insert_reg == DELETE_GAP[PENDING_W-1:0]) : owed);
  wire [KEY_BITS-1:0] key = is_insert ? reserved_key_reg : req_key;
  wire is_watch = (key == watch_key_reg);

  assign req_valid  = rst_n && req_request && legal;
  assign req_handle = is_watch ? WATCH_HANDLE : OTHER_HANDLE;

  always @(*) begin
    req_location = {`BW_OID_LOC_W{1'b0}};
    if (req_pick_stash) begin
      req_location[`BW_OID_LOC_STASH] = 1'b1;
      req_location[STASH_INDEX_W-1:0] = req_pick_index;
    end else begin
      req_location[`BW_OID_LOC_TABLE] = req_pick_table;
      req_location[`BW_OID_LOC_WAY] = req_pick_index[1:0];
      req_location[`BW_OID_LOC_BUCKET] = {{(`BW_OID_LOC_W - 4 - BUCKET_W) {1'b0}}, req_pick_bucket};
    end
  end

  bw_oid #(
      .OID_BUCKETS (BUCKETS),
      .OID_BUCKET_W(BUCKET_W)
  ) u_oid (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req_cmd     (req_cmd),
      .req_session ({`BW_SESSION_W{1'b0}}),
      .req_coid    ({{(`BW_COID_W - KEY_BITS) {1'b0}}, key}),
      .req_handle  (req_handle),
      .req_location(req_location),
      .req_reserve (req_reserve),
      .rsp_valid   (rsp_valid),
      .rsp_found   (rsp_found),
      .rsp_handle  (rsp_handle),
      .rsp_location(rsp_location),
      .rsp_full    (rsp_full),
      .loc_valid   (loc_valid),
      .loc_ready   (loc_ready),
      .loc_handle  (loc_handle),
      .loc_location(loc_location),
      .stash_used  (stash_used)
  );

  wire accept = req_valid && req_ready;
  wire accept_lookup = accept && is_lookup;
  wire accept_insert = accept && is_insert;
  wire accept_delete = accept && is_delete;
  wire accept_release = accept && is_release;

  // Shadow of the watched key
  reg present_reg;
  reg [`BW_OID_LOC_W-1:0] shadow_location_reg;
  reg moved_reg;

  wire notice_watch = loc_valid && (loc_handle == WATCH_HANDLE);
  wire [`BW_OID_LOC_W-1:0] current_location = notice_watch ? loc_location : shadow_location_reg;
  wire [PENDING_W-1:0] pend_slot = pend_count_reg - {{(PENDING_W - 1) {1'b0}}, rsp_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_count_reg      <= {PENDING_W{1'b0}};
      pend_watch_reg      <= {PENDING{1'b0}};
      pend_present_reg    <= {PENDING{1'b0}};
      pend_reserve_reg    <= {PENDING{1'b0}};
      present_reg         <= 1'b0;
      shadow_location_reg <= {`BW_OID_LOC_W{1'b0}};
      owed_reg            <= 1'b0;
      reserve_pending_reg <= 1'b0;
      reserved_key_reg    <= {KEY_BITS{1'b0}};
      since_insert_reg    <= DELETE_GAP[PENDING_W-1:0];
      moved_reg           <= 1'b0;
    end else begin
      // Queue lookups and retire them on responses
      if (rsp_valid) begin
        pend_watch_reg   <= pend_watch_reg >> 1;
        pend_present_reg <= pend_present_reg >> 1;
        pend_reserve_reg <= pend_reserve_reg >> 1;
      end
      if (accept_lookup) begin
        pend_watch_reg[pend_slot]   <= is_watch;
        pend_present_reg[pend_slot] <= present_reg;
        pend_reserve_reg[pend_slot] <= req_reserve;
      end
      pend_count_reg <= pend_count_reg + {{(PENDING_W - 1) {1'b0}}, accept_lookup} -
          {{(PENDING_W - 1) {1'b0}}, rsp_valid};

      // Track the owed insert
      if (accept_insert || accept_release) owed_reg <= 1'b0;
      else if (owed_now) owed_reg <= 1'b1;
      if (accept_lookup && req_reserve) begin
        reserve_pending_reg <= 1'b1;
        reserved_key_reg    <= req_key;
      end else if (rsp_valid && front_reserve) begin
        reserve_pending_reg <= 1'b0;
      end

      // Follow the watched key through inserts, notices and deletes
      if (accept_insert && is_watch) present_reg <= 1'b1;
      if (accept_delete && present_reg && (req_location == current_location)) present_reg <= 1'b0;
      if (loc_valid && loc_ready && notice_watch) begin
        shadow_location_reg <= loc_location;
        if (present_reg) moved_reg <= 1'b1;
      end
      if (accept_insert) since_insert_reg <= {PENDING_W{1'b0}};
      else if (since_insert_reg != DELETE_GAP[PENDING_W-1:0])
        since_insert_reg <= since_insert_reg + 1'b1;
    end
  end

  assign watch_present  = present_reg;
  assign watch_response = rsp_valid && pend_watch_reg[0];
  assign watch_expected = pend_present_reg[0];

  // Table contents read by path: every way and stash entry, whether it sits in a
  // bucket of its own hash, and whether its handle follows the watched key
  localparam integer WAYS = 4;
  localparam integer RAMS = 2 * WAYS;
  localparam integer SLOTS = RAMS * BUCKETS;
  localparam integer ENTRY_W = `BW_OID_ENTRY_W;
  localparam integer STASH_SLOTS = 8;
  localparam integer ALL_SLOTS = SLOTS + STASH_SLOTS;

  wire [ALL_SLOTS-1:0] slot_valid;
  wire [`BW_COID_W-1:0] slot_key[0:ALL_SLOTS-1];
  wire [ALL_SLOTS-1:0] slot_placed;
  wire [ALL_SLOTS-1:0] slot_handle_ok;
  wire [`BW_HANDLE_W-1:0] slot_handle[0:ALL_SLOTS-1];
  wire [`BW_SESSION_W-1:0] slot_session[0:ALL_SLOTS-1];
  wire [`BW_OID_LOC_W-1:0] slot_location[0:ALL_SLOTS-1];

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      localparam integer RAM = g / BUCKETS;
      localparam integer BUCKET = g % BUCKETS;
      localparam integer TABLE = RAM / WAYS;
      localparam integer WAY = RAM % WAYS;
      wire [  ENTRY_W-1:0] entry = u_oid.g_way[RAM].u_ram.g_flops.mem_reg[BUCKET];
      // Only the bucket bits of each hash are compared
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`BW_CRC_W-1:0] crc0;
      wire [`BW_CRC_W-1:0] crc1;
      /* verilator lint_on UNUSEDSIGNAL */
      bw_oid_hash u_hash (
          .session(entry[`BW_HANDLE_W+`BW_COID_W+:`BW_SESSION_W]),
          .coid   (entry[`BW_HANDLE_W+:`BW_COID_W]),
          .crc0   (crc0),
          .crc1   (crc1)
      );
      wire [BUCKET_W-1:0] home = (TABLE == 1) ? crc1[BUCKET_W-1:0] : crc0[BUCKET_W-1:0];
      assign slot_valid[g] = entry[`BW_OID_VALID];
      assign slot_key[g] = entry[`BW_OID_COID];
      assign slot_placed[g] = (home == BUCKET[BUCKET_W-1:0]) &&
          (entry[`BW_HANDLE_W+`BW_COID_W+:`BW_SESSION_W] == {`BW_SESSION_W{1'b0}});
      assign slot_handle[g] = entry[`BW_HANDLE_W-1:0];
      assign slot_session[g] = entry[`BW_HANDLE_W+`BW_COID_W+:`BW_SESSION_W];
      assign slot_handle_ok[g] = entry[`BW_HANDLE_W-1:0] ==
          ((slot_key[g][KEY_BITS-1:0] == watch_key_reg) ? WATCH_HANDLE : OTHER_HANDLE);
      assign slot_location[g] = {1'b0, TABLE[0], BUCKET[`BW_OID_LOC_W-5:0], WAY[1:0]};
    end
    for (g = 0; g < STASH_SLOTS; g = g + 1) begin : g_stash
      assign slot_valid[SLOTS+g] = u_oid.u_stash.valid_reg[g];
      assign slot_key[SLOTS+g] = u_oid.u_stash.coid_reg[g];
      assign slot_placed[SLOTS+g] = (u_oid.u_stash.session_reg[g] == {`BW_SESSION_W{1'b0}});
      assign slot_handle[SLOTS+g] = u_oid.u_stash.handle_reg[g];
      assign slot_session[SLOTS+g] = u_oid.u_stash.session_reg[g];
      assign slot_handle_ok[SLOTS+g] = u_oid.u_stash.handle_reg[g] ==
          ((slot_key[SLOTS+g][KEY_BITS-1:0] == watch_key_reg) ? WATCH_HANDLE : OTHER_HANDLE);
      assign slot_location[SLOTS+g] = {1'b1, {(`BW_OID_LOC_W - 4) {1'b0}}, g[2:0]};
    end
  endgenerate

  reg watch_in_table;
  reg [`BW_OID_LOC_W-1:0] watch_location;
  reg table_distinct;
  reg [3:0] stash_count;
  integer a;
  integer b;
  integer c;
  integer d;
  integer e;
  integer m;

  always @(*) begin
    watch_in_table = 1'b0;
    watch_location = {`BW_OID_LOC_W{1'b0}};
    table_distinct = 1'b1;
    stash_count = 4'd0;
    for (a = 0; a < ALL_SLOTS; a = a + 1) begin
      if (slot_valid[a] && (slot_key[a] == {{(`BW_COID_W - KEY_BITS) {1'b0}}, watch_key_reg})) begin
        watch_in_table = 1'b1;
        watch_location = slot_location[a];
      end
      for (b = a + 1; b < ALL_SLOTS; b = b + 1) begin
        if (slot_valid[a] && slot_valid[b] && (slot_key[a] == slot_key[b])) table_distinct = 1'b0;
      end
    end
    for (a = 0; a < STASH_SLOTS; a = a + 1) stash_count = stash_count + {3'd0, slot_valid[SLOTS+a]};
  end

  // Hold the watched key in exactly one place while it is live, and in none otherwise,
  // whenever no write is under way
  reg [4:0] watch_count;

  always @(*) begin
    watch_count = 5'd0;
    for (d = 0; d < ALL_SLOTS; d = d + 1) begin
      if (slot_valid[d] && (slot_key[d] == {{(`BW_COID_W - KEY_BITS) {1'b0}}, watch_key_reg}))
        watch_count = watch_count + 5'd1;
    end
  end

  // Keep every valid entry narrow, with session 0
  reg table_narrow;

  always @(*) begin
    table_narrow = 1'b1;
    for (c = 0; c < ALL_SLOTS; c = c + 1) begin
      if (slot_valid[c] && (((slot_key[c] >> KEY_BITS) != {`BW_COID_W{1'b0}}) ||
                            (slot_session[c] != {`BW_SESSION_W{1'b0}})))
        table_narrow = 1'b0;
    end
  end

  // Keep the watched key's entry in a bucket of its own hash with its own handle
  reg watch_kept;

  always @(*) begin
    watch_kept = 1'b1;
    for (e = 0; e < ALL_SLOTS; e = e + 1) begin
      if (slot_valid[e] && (slot_key[e] == {{(`BW_COID_W - KEY_BITS) {1'b0}}, watch_key_reg}) &&
          (!slot_placed[e] || !slot_handle_ok[e]))
        watch_kept = 1'b0;
    end
  end

  // Shape of the whole table, assumed at the start of a step job: every valid entry
  // is narrow, sits in a bucket of its own hash and carries the handle of its key, no
  // key is held twice, and the stash count matches its valid bits
  reg table_shape;

  always @(*) begin
    table_shape = table_distinct && table_narrow && (u_oid.u_stash.used_reg == stash_count);
    for (c = 0; c < ALL_SLOTS; c = c + 1) begin
      if (slot_valid[c] && (!slot_placed[c] || !slot_handle_ok[c])) table_shape = 1'b0;
    end
  end

  // The same invariant as seen from the watched key, which is free, so checking it
  // checks the table shape for every key at a cost linear in the slots
  wire count_good = (watch_count == {4'd0, present_reg});
  wire location_good = !present_reg || (watch_location == shadow_location_reg);
  wire stash_good = (u_oid.u_stash.used_reg == stash_count);
  wire table_good = table_narrow && watch_kept && count_good && location_good && stash_good;

  // At the start of each eviction step the table holds every live key but the one
  // being moved, which is held nowhere and carries its own handle, the stash has
  // room, the last notice names an entry as the table holds it, and the watched key
  // is where the notices put it or is the one being moved
  localparam [2:0] CHAIN_HASH = 3'd2;
  localparam [3:0] MAX_EVICTIONS = 4'd8;
  wire chain_step = (u_oid.u_chain.state_reg == CHAIN_HASH);
  wire [`BW_COID_W-1:0] moving_coid = u_oid.u_chain.coid_reg;
  wire moving_watch = (moving_coid == {{(`BW_COID_W - KEY_BITS) {1'b0}}, watch_key_reg});
  wire [3:0] evictions = u_oid.u_chain.evictions_reg;
  reg moving_free;
  reg notice_good;

  always @(*) begin
    moving_free = 1'b1;
    notice_good = !loc_valid;
    for (m = 0; m < ALL_SLOTS; m = m + 1) begin
      if (slot_valid[m] && (slot_key[m] == moving_coid)) moving_free = 1'b0;
      if (loc_valid && slot_valid[m] && (slot_location[m] == loc_location) && (slot_handle[m] == loc_handle))
        notice_good = 1'b1;
    end
  end

  wire moving_good = moving_free && notice_good &&
      (u_oid.u_chain.session_reg == {`BW_SESSION_W{1'b0}}) &&
      ((moving_coid >> KEY_BITS) == {`BW_COID_W{1'b0}}) &&
      (u_oid.u_chain.handle_reg == (moving_watch ? WATCH_HANDLE : OTHER_HANDLE)) &&
      (evictions != 4'd0) && (evictions <= MAX_EVICTIONS) && (stash_count != 4'd8);
  wire watch_chain_good = moving_watch ? (present_reg && (watch_count == 5'd0)) :
      ((watch_count == {4'd0, present_reg}) && (!present_reg || (watch_location == current_location)));
  wire chain_good = table_shape && moving_good && watch_chain_good;
  wire chain_good_watch = table_narrow && watch_kept && stash_good && moving_good && watch_chain_good;

  wire table_idle = !u_oid.chain_busy && !u_oid.s1_valid_reg && !u_oid.s2_valid_reg && !loc_valid;
  wire table_check = rst_n && init_done && !first_reg && table_idle;
  wire chain_check = rst_n && init_done && !first_reg && chain_step;

  // Pipeline, reservation and requester all quiet
  wire pipe_quiet = u_oid.init_done_reg && !u_oid.s1_valid_reg && !u_oid.s2_valid_reg &&
      !u_oid.s3_lookup_reg && !rsp_valid && !u_oid.res_valid_reg &&
      (pend_count_reg == {PENDING_W{1'b0}}) && !owed && !reserve_pending_reg &&
      (since_insert_reg == DELETE_GAP[PENDING_W-1:0]);

  // Quiet with the invariant, where every op must end
  wire op_done = pipe_quiet && table_idle;
  wire op_good = op_done && table_good;

`ifdef BW_PROOF_TABLE
  // Start from any consistent idle table instead of reset, with the pipeline and
  // requester idle
  always @(*) begin
    if (first_reg) begin
      assume (table_shape);
      assume (u_oid.init_done_reg && !u_oid.s1_valid_reg && !u_oid.s2_valid_reg && !u_oid.s3_lookup_reg);
      assume (!u_oid.rsp_valid_reg && !u_oid.loc_valid_reg && !u_oid.res_valid_reg);
      assume (u_oid.u_chain.state_reg == 3'd0);
      assume (pend_count_reg == {PENDING_W{1'b0}});
      assume (!owed_reg && !reserve_pending_reg && !moved_reg);
      assume (since_insert_reg == DELETE_GAP[PENDING_W-1:0]);
      assume (present_reg == watch_in_table);
      assume (!present_reg || (shadow_location_reg == watch_location));
    end
  end
`endif

`ifdef BW_PROOF_CHAIN
  // Spend the depth on one insert: a reserving lookup first, then only the owed insert
  always @(*) begin
    assume (req_request);
    assume (req_cmd == (first_reg ? `BW_OIDREQ_LOOKUP : `BW_OIDREQ_INSERT));
    assume (req_reserve);
  end
`endif

`ifdef BW_PROOF_OP
  // One op, sent in the first cycle from the starting table: a reserving lookup and
  // then the owed insert or release, a delete of a held entry, or a plain lookup; or
  // one eviction step from any state that meets the chain invariant. The notice port
  // always takes notices, as the order store's does.
  localparam integer OP_INSERT = 1;
  localparam integer OP_DELETE = 2;
  localparam integer OP_LOOKUP = 3;
  localparam integer OP_STEP = 4;

  reg [5:0] cycle_reg;
  reg [3:0] start_evictions_reg;

  always @(posedge clk) begin
    cycle_reg <= first_reg ? 6'd1 : ((cycle_reg == 6'd63) ? cycle_reg : cycle_reg + 6'd1);
    if (first_reg) start_evictions_reg <= evictions;
  end

  reg [4:0] pick_slot;
  always @(*) begin
    pick_slot = req_pick_stash ? (SLOTS + {2'd0, req_pick_index}) :
        ({req_pick_table, req_pick_index[1:0]} * BUCKETS + req_pick_bucket);
  end

  always @(*) begin
    assume (loc_ready);
    if (first_reg && (OP != OP_STEP)) begin
      assume (req_request);
      case (OP)
        OP_INSERT: begin
          assume (is_lookup);
          assume (req_reserve);
        end
        OP_DELETE: begin
          assume (is_delete);
          assume (slot_valid[pick_slot]);
        end
        default: begin
          assume (is_lookup);
          assume (!req_reserve);
        end
      endcase
    end else begin
      assume (req_request == owed);
      assume (is_insert || is_release);
    end
    if (first_reg && (OP == OP_STEP)) begin
      assume (chain_step && chain_good && pipe_quiet);
    end
  end

  // By BOUND the op is answered, its insert or release sent, and the table quiet
  // with the invariant. A job that stops at a step may instead be at the next
  // eviction step, one eviction on, with the chain invariant.
  wire [3:0] step_evictions = (OP == OP_STEP) ? (start_evictions_reg + 4'd1) : 4'd1;
  wire next_step = chain_step && (evictions == step_evictions);
  wire stop_at_step = (OP == OP_STEP) || (TO_STEP != 0);
  reg stepped_reg;

  always @(posedge clk) begin
    if (first_reg) stepped_reg <= 1'b0;
    else if (stop_at_step && next_step) stepped_reg <= 1'b1;
  end

  wire op_end = !first_reg && (cycle_reg == BOUND[5:0]);
  wire stepped = stop_at_step && (stepped_reg || next_step);
  wire step_check = !first_reg && stop_at_step && next_step;

  always @(*) begin
    if (op_end) assert (op_good || stepped);
    if (step_check) assert (pipe_quiet && chain_good_watch);
  end
`endif

`ifndef BW_PROOF_OP
  // Check the invariant at every quiet cycle. The chain invariant is left to the
  // step job, because checking it at every eviction step of these jobs costs more
  // than they can spend.
  always @(*) begin
    if (table_check) begin
      assert (count_good);
      assert (location_good);
      assert (watch_kept);
      assert (stash_good);
      assert (table_narrow);
    end
  end
`endif

  // Reach an eviction and a stash write
  always @(*) begin
    cover (u_oid.chain_notice_valid && u_oid.chain_write);
    cover (u_oid.chain_stash_write);
  end

  // Find the watched key exactly while it is live, at the place last reported
  always @(*) begin
    if (rst_n && watch_response) begin
      assert (rsp_found == watch_expected);
      if (watch_expected) begin
        assert (rsp_handle == WATCH_HANDLE);
        assert (rsp_location == current_location);
        assert (!rsp_full);
      end
    end
  end

  // Keep the stash within its entries and answer only lookups
  always @(*) begin
    if (rst_n) begin
      assert (stash_used <= STASH_ENTRIES);
      if (rsp_valid) assert (pend_count_reg != {PENDING_W{1'b0}});
    end
  end

  // Reach a displacement that moves the watched key, and a full table
  always @(*) begin
    if (rst_n) begin
      cover (moved_reg && watch_response && rsp_found);
      cover (rsp_valid && rsp_full);
      cover (watch_response && rsp_found);
    end
  end

`ifndef BW_PROOF
  // Concurrent twins of the properties above, run by the simulator
  wire handle_match = (rsp_handle == WATCH_HANDLE);
  wire location_match = (rsp_location == current_location);
  wire lookup_pending = (pend_count_reg != {PENDING_W{1'b0}});

  assert property (@(posedge clk) disable iff (!rst_n) watch_response |-> (rsp_found == watch_expected));
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_response && watch_expected |-> handle_match && location_match && !rsp_full);
  assert property (@(posedge clk) disable iff (!rst_n) stash_used <= STASH_ENTRIES);
  assert property (@(posedge clk) disable iff (!rst_n) table_check |-> count_good);
  assert property (@(posedge clk) disable iff (!rst_n) table_check |-> location_good);
  assert property (@(posedge clk) disable iff (!rst_n) table_check |-> watch_kept);
  assert property (@(posedge clk) disable iff (!rst_n) table_check |-> stash_good);
  assert property (@(posedge clk) disable iff (!rst_n) table_check |-> table_narrow);
  assert property (@(posedge clk) disable iff (!rst_n) chain_check |-> chain_good_watch);
  assert property (@(posedge clk) disable iff (!rst_n) chain_check |-> chain_good);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> lookup_pending);

  // An op sent to a quiet unit, with nothing sent after it and every notice taken,
  // leaves it quiet with the invariant within the cycles that the step jobs prove.
  // The insert is timed from its own request, since the testbench sends it a cycle
  // later than the proof does.
  wire lookup_alone = accept_lookup && op_done;
  wire delete_alone = accept_delete && table_idle;
  wire insert_alone = (accept_insert || accept_release) && table_idle && !u_oid.s3_lookup_reg;
  wire still_busy = !accept && loc_ready && !op_good;
  wire still_writing = !accept && !(table_idle && table_good);

  assert property (@(posedge clk) disable iff (!rst_n) not (lookup_alone ##1 still_busy [* 5]));
  assert property (@(posedge clk) disable iff (!rst_n) not (delete_alone ##1 still_writing [* 3]));
  assert property (@(posedge clk) disable iff (!rst_n) not (insert_alone ##1 still_busy [* 29]));
  cover property (@(posedge clk) disable iff (!rst_n) moved_reg && watch_response && rsp_found);
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_full);
`endif

endmodule
