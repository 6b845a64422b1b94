// Reference book of the order store proofs

`include "bw_defs.vh"

module bw_formal_ost_book #(
    parameter integer NUM_ORDERS = 4,
    parameter integer ORDER_W    = 2,
    parameter integer KEY_BITS   = 3,
    // Parts of the shape a proof of the book alone checks, and the op codes it takes,
    // one bit per code
    parameter integer CHECKS     = 127,
    parameter integer CODES      = 65535
) (
    input wire clk,
    input wire rst_n,

    // Op that commits this cycle, and the handle the free list offers an add
    input wire                  commit,
    input wire [           3:0] op_code,
    input wire                  op_side,
    input wire                  op_otype,
    input wire [           1:0] op_price,
    input wire [  KEY_BITS-1:0] op_key,
    input wire [`BW_QTY_W-1:0]  op_qty,
    input wire [`BW_QTY_W-1:0]  op_disp,
    input wire [   ORDER_W-1:0] op_handle,
    input wire                  op_first,
    input wire [   ORDER_W-1:0] take_handle,

    // Every handle's order: its fields, queue and rank, and its neighbours by rank
    output wire [           NUM_ORDERS-1:0] live,
    output wire [           NUM_ORDERS-1:0] side,
    output wire [           NUM_ORDERS-1:0] otype,
    output wire [           NUM_ORDERS-1:0] tick,
    output wire [ `BW_PLACE_W*NUM_ORDERS-1:0] place,
    output wire [         2*NUM_ORDERS-1:0] price,
    output wire [  KEY_BITS*NUM_ORDERS-1:0] key,
    output wire [ `BW_QTY_W*NUM_ORDERS-1:0] rem,
    output wire [ `BW_QTY_W*NUM_ORDERS-1:0] disp,
    output wire [   ORDER_W*NUM_ORDERS-1:0] rank,
    output wire [         4*NUM_ORDERS-1:0] queue_ids,
    output wire [           NUM_ORDERS-1:0] next_exists,
    output wire [`BW_HANDLE_W*NUM_ORDERS-1:0] next,
    output wire [`BW_HANDLE_W*NUM_ORDERS-1:0] prev,
    output wire [                     15:0] live_count,

    // Every queue's count, total, head and tail, kept step by step
    output wire [     16*16-1:0] queue_count,
    output wire [`BW_SUM_W*16-1:0] queue_sum,
    output wire [`BW_HANDLE_W*16-1:0] queue_head,
    output wire [`BW_HANDLE_W*16-1:0] queue_tail,
    output wire [2*`BW_SUM_W-1:0] inband_sum,
    output wire [              15:0] levels,

    // The op places an order, and the book is in shape
    output wire places,
    output wire good
);

  localparam integer QW = `BW_QTY_W;
  localparam integer SW = `BW_SUM_W;
  localparam integer HW = `BW_HANDLE_W;
  localparam integer QUEUES = 16;

  // Queue kinds in a queue number {side, kind, tick}
  localparam [1:0] KIND_LEVEL = 2'd0;
  localparam [1:0] KIND_MARKET = 2'd1;
  localparam [1:0] KIND_THROUGH = 2'd2;
  localparam [1:0] KIND_OUTSIDE = 2'd3;

  localparam [3:0] CODE_ADD = `BW_OP_ADD;
  localparam [3:0] CODE_CANCEL = `BW_OP_CANCEL;
  localparam [3:0] CODE_MODIFY = `BW_OP_MODIFY;
  localparam [3:0] CODE_FILL = `BW_OP_FILL;
  localparam [3:0] CODE_PURGE = `BW_OP_PURGE;
  localparam [3:0] CODE_EXPORT = `BW_OP_EXPORT;

  // Queue of an order: market orders go to the market queue whatever their place
  function [3:0] queue_of;
    input queue_side;
    input queue_otype;
    input [`BW_PLACE_W-1:0] queue_place;
    input queue_tick;
    reg [1:0] kind;
    begin
      if ((queue_otype == `BW_OTYPE_MARKET) || (queue_place == `BW_PLACE_MARKET)) kind = KIND_MARKET;
      else if (queue_place == `BW_PLACE_IN_BAND) kind = KIND_LEVEL;
      else if (queue_place == `BW_PLACE_THROUGH) kind = KIND_THROUGH;
      else kind = KIND_OUTSIDE;
      queue_of = {queue_side, kind, (kind == KIND_LEVEL) && queue_tick};
    end
  endfunction

  // Place of a limit price: two in-band ticks, through and outside on either side
  function [`BW_PLACE_W-1:0] place_of;
    input place_side;
    input [1:0] place_price;
    begin
      if ((place_price == 2'd1) || (place_price == 2'd2)) place_of = `BW_PLACE_IN_BAND;
      else if ((place_price == 2'd3) != place_side) place_of = `BW_PLACE_THROUGH;
      else place_of = `BW_PLACE_OUTSIDE;
    end
  endfunction

  // Orders
  reg [NUM_ORDERS-1:0] live_reg;
  reg [NUM_ORDERS-1:0] side_reg;
  reg [NUM_ORDERS-1:0] otype_reg;
  reg [`BW_PLACE_W-1:0] place_reg[0:NUM_ORDERS-1];
  reg [NUM_ORDERS-1:0] tick_reg;
  reg [1:0] price_reg[0:NUM_ORDERS-1];
  reg [KEY_BITS-1:0] key_reg[0:NUM_ORDERS-1];
  reg [QW-1:0] rem_reg[0:NUM_ORDERS-1];
  reg [QW-1:0] disp_reg[0:NUM_ORDERS-1];
  reg [ORDER_W-1:0] rank_reg[0:NUM_ORDERS-1];

  // Queues
  reg [15:0] count_reg[0:QUEUES-1];
  reg [SW-1:0] sum_reg[0:QUEUES-1];
  reg [HW-1:0] head_reg[0:QUEUES-1];
  reg [HW-1:0] tail_reg[0:QUEUES-1];
  reg [SW-1:0] inband_reg[0:1];
  reg [15:0] levels_reg;
  reg [15:0] live_count_reg;

  // Queue numbers and neighbours by rank
  reg [3:0] queue_id[0:NUM_ORDERS-1];
  reg [NUM_ORDERS-1:0] next_found;
  reg [HW-1:0] next_handle[0:NUM_ORDERS-1];
  reg [HW-1:0] prev_handle[0:NUM_ORDERS-1];
  reg [15:0] live_total;
  integer h;
  integer g;

  always @(*) begin
    live_total = 16'd0;
    for (h = 0; h < NUM_ORDERS; h = h + 1) begin
      queue_id[h] = queue_of(side_reg[h], otype_reg[h], place_reg[h], tick_reg[h]);
      live_total  = live_total + {15'd0, live_reg[h]};
    end
    for (h = 0; h < NUM_ORDERS; h = h + 1) begin
      next_found[h]  = 1'b0;
      next_handle[h] = {HW{1'b0}};
      prev_handle[h] = {HW{1'b0}};
      for (g = 0; g < NUM_ORDERS; g = g + 1) begin
        if (live_reg[g] && (queue_id[g] == queue_id[h])) begin
          if ({1'b0, rank_reg[g]} == {1'b0, rank_reg[h]} + 1'b1) begin
            next_found[h]  = 1'b1;
            next_handle[h] = g[HW-1:0];
          end
          if ({1'b0, rank_reg[g]} + 1'b1 == {1'b0, rank_reg[h]}) prev_handle[h] = g[HW-1:0];
        end
      end
    end
  end

  // Find the op's order and decide as the specification does

  reg key_found;
  reg [ORDER_W-1:0] key_at;
  reg [ORDER_W-1:0] target;
  reg do_remove;
  reg do_place;
  reg do_keep;
  reg do_part;
  reg [ORDER_W-1:0] place_rank;
  integer f;

  wire [`BW_PLACE_W-1:0] new_place = op_otype ? `BW_PLACE_MARKET : place_of(op_side, op_price);
  wire new_tick = !op_otype && (op_price == 2'd2);
  wire [3:0] new_queue = queue_of(op_side, op_otype, new_place, new_tick);

  always @(*) begin
    key_found = 1'b0;
    key_at = {ORDER_W{1'b0}};
    for (f = 0; f < NUM_ORDERS; f = f + 1) begin
      if (live_reg[f] && (key_reg[f] == op_key)) begin
        key_found = 1'b1;
        key_at = f[ORDER_W-1:0];
      end
    end
    target = op_handle;
    do_remove = 1'b0;
    do_place = 1'b0;
    do_keep = 1'b0;
    do_part = 1'b0;
    case (op_code)
      CODE_ADD: begin
        target   = take_handle;
        do_place = !key_found && (live_count_reg != NUM_ORDERS);
      end
      CODE_CANCEL: begin
        target    = key_at;
        do_remove = key_found;
      end
      CODE_MODIFY: begin
        target = key_at;
        if (key_found && (side_reg[key_at] == op_side) && (otype_reg[key_at] == op_otype)) begin
          if (((op_otype == `BW_OTYPE_MARKET) || (price_reg[key_at] == op_price)) &&
              (op_qty <= rem_reg[key_at])) begin
            do_keep = 1'b1;
          end else begin
            do_remove = 1'b1;
            do_place  = 1'b1;
          end
        end
      end
      CODE_FILL: begin
        if (op_qty == rem_reg[target]) do_remove = 1'b1;
        else do_part = 1'b1;
      end
      CODE_PURGE: do_remove = 1'b1;
      CODE_EXPORT: do_remove = !op_first;
      default: ;
    endcase

    // A placed order joins the tail of its queue as it stands without it
    place_rank = {ORDER_W{1'b0}};
    for (f = 0; f < NUM_ORDERS; f = f + 1) begin
      if (live_reg[f] && (f != target) && (queue_id[f] == new_queue)) place_rank = place_rank + 1'b1;
    end
  end

  wire [QW-1:0] target_rem = rem_reg[target];
  wire [QW-1:0] part_left = target_rem - op_qty;
  wire [3:0] old_queue = queue_id[target];
  wire old_head = (rank_reg[target] == {ORDER_W{1'b0}});
  wire old_tail = ({{(16 - ORDER_W) {1'b0}}, rank_reg[target]} + 16'd1 == count_reg[old_queue]);

  // Take the order out of its queue, then place it at the tail of the new one
  reg [15:0] count_next[0:QUEUES-1];
  reg [SW-1:0] sum_next[0:QUEUES-1];
  reg [HW-1:0] head_next[0:QUEUES-1];
  reg [HW-1:0] tail_next[0:QUEUES-1];
  integer q;

  always @(*) begin
    for (q = 0; q < QUEUES; q = q + 1) begin
      count_next[q] = count_reg[q];
      sum_next[q]   = sum_reg[q];
      head_next[q]  = head_reg[q];
      tail_next[q]  = tail_reg[q];
      if (q == old_queue) begin
        if (do_remove) begin
          count_next[q] = count_next[q] - 16'd1;
          sum_next[q]   = sum_next[q] - {{(SW - QW) {1'b0}}, target_rem};
          if (old_head) head_next[q] = next_handle[target];
          if (old_tail) tail_next[q] = prev_handle[target];
        end
        if (do_part) sum_next[q] = sum_next[q] - {{(SW - QW) {1'b0}}, op_qty};
        if (do_keep) sum_next[q] = sum_next[q] - {{(SW - QW) {1'b0}}, target_rem} + {{(SW - QW) {1'b0}}, op_qty};
      end
      if (do_place && (q == new_queue)) begin
        if (count_next[q] == 16'd0) head_next[q] = {{(HW - ORDER_W) {1'b0}}, target};
        tail_next[q]  = {{(HW - ORDER_W) {1'b0}}, target};
        count_next[q] = count_next[q] + 16'd1;
        sum_next[q]   = sum_next[q] + {{(SW - QW) {1'b0}}, op_qty};
      end
    end
  end

  // Side totals over the levels, the count of levels and of live orders, step by step
  wire old_level = (old_queue[2:1] == KIND_LEVEL);
  wire new_level = (new_queue[2:1] == KIND_LEVEL);
  reg [SW-1:0] inband_next[0:1];
  reg [15:0] levels_next;
  integer t;

  always @(*) begin
    for (t = 0; t < 2; t = t + 1) begin
      inband_next[t] = inband_reg[t];
      if (old_level && (old_queue[3] == t[0])) begin
        if (do_remove) inband_next[t] = inband_next[t] - {{(SW - QW) {1'b0}}, target_rem};
        if (do_part) inband_next[t] = inband_next[t] - {{(SW - QW) {1'b0}}, op_qty};
        if (do_keep) inband_next[t] = inband_next[t] - {{(SW - QW) {1'b0}}, target_rem} + {{(SW - QW) {1'b0}}, op_qty};
      end
      if (do_place && new_level && (new_queue[3] == t[0])) inband_next[t] = inband_next[t] + {{(SW - QW) {1'b0}}, op_qty};
    end
    levels_next = levels_reg;
    for (t = 0; t < QUEUES; t = t + 1) begin
      if (t[2:1] == KIND_LEVEL) begin
        if ((count_reg[t] == 16'd0) && (count_next[t] != 16'd0)) levels_next = levels_next + 16'd1;
        if ((count_reg[t] != 16'd0) && (count_next[t] == 16'd0)) levels_next = levels_next - 16'd1;
      end
    end
  end

  wire [15:0] live_count_next = live_count_reg + {15'd0, do_place && !do_remove} - {15'd0, do_remove && !do_place};

  integer u;
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {NUM_ORDERS{1'b0}};
      inband_reg[0] <= {SW{1'b0}};
      inband_reg[1] <= {SW{1'b0}};
      levels_reg <= 16'd0;
      live_count_reg <= 16'd0;
      for (u = 0; u < QUEUES; u = u + 1) begin
        count_reg[u] <= 16'd0;
        sum_reg[u]   <= {SW{1'b0}};
      end
    end else if (commit) begin
      inband_reg[0] <= inband_next[0];
      inband_reg[1] <= inband_next[1];
      levels_reg <= levels_next;
      live_count_reg <= live_count_next;
      for (u = 0; u < QUEUES; u = u + 1) begin
        count_reg[u] <= count_next[u];
        sum_reg[u]   <= sum_next[u];
        head_reg[u]  <= head_next[u];
        tail_reg[u]  <= tail_next[u];
      end
      for (u = 0; u < NUM_ORDERS; u = u + 1) begin
        if (u == target) begin
          if (do_place) begin
            live_reg[u]  <= 1'b1;
            side_reg[u]  <= op_side;
            otype_reg[u] <= op_otype;
            place_reg[u] <= new_place;
            tick_reg[u]  <= new_tick;
            price_reg[u] <= op_price;
            key_reg[u]   <= op_key;
            rem_reg[u]   <= op_qty;
            disp_reg[u]  <= op_disp;
            rank_reg[u]  <= place_rank;
          end else if (do_remove) begin
            live_reg[u] <= 1'b0;
          end else if (do_keep) begin
            rem_reg[u]  <= op_qty;
            disp_reg[u] <= op_disp;
          end else if (do_part) begin
            rem_reg[u] <= part_left;
            if (disp_reg[u] > part_left) disp_reg[u] <= part_left;
          end
        end else if (do_remove && live_reg[u] && (queue_id[u] == old_queue) && (rank_reg[u] > rank_reg[target])) begin
          rank_reg[u] <= rank_reg[u] - 1'b1;
        end
      end
    end
  end

  // Shape of the book: ranks run from 0 without a gap in every queue, no two orders
  // share a key, the fields agree with the place, and the kept counts, totals, heads and tails are those of
  // the orders. Each part has a bit of its own, so a proof can take them one at a time.
  localparam integer PARTS = 7;
  reg [PARTS-1:0] part_good;
  reg [15:0] members;
  reg [SW-1:0] total;
  reg [SW-1:0] level_total[0:1];
  reg [15:0] level_count;
  reg [HW-1:0] first;
  reg [HW-1:0] last;
  integer a;
  integer b;

  always @(*) begin
    part_good = {PARTS{1'b1}};
    members = 16'd0;
    total = {SW{1'b0}};
    level_total[0] = {SW{1'b0}};
    level_total[1] = {SW{1'b0}};
    level_count = 16'd0;
    first = {HW{1'b0}};
    last = {HW{1'b0}};
    for (a = 0; a < QUEUES; a = a + 1) begin
      members = 16'd0;
      total   = {SW{1'b0}};
      for (b = 0; b < NUM_ORDERS; b = b + 1) begin
        if (live_reg[b] && (queue_id[b] == a[3:0])) begin
          members = members + 16'd1;
          total   = total + {{(SW - QW) {1'b0}}, rem_reg[b]};
        end
      end
      first = {HW{1'b0}};
      last  = {HW{1'b0}};
      for (b = 0; b < NUM_ORDERS; b = b + 1) begin
        if (live_reg[b] && (queue_id[b] == a[3:0])) begin
          if (rank_reg[b] == {ORDER_W{1'b0}}) first = b[HW-1:0];
          if ({{(16 - ORDER_W) {1'b0}}, rank_reg[b]} + 16'd1 == members) last = b[HW-1:0];
          if ({{(16 - ORDER_W) {1'b0}}, rank_reg[b]} >= members) part_good[0] = 1'b0;
        end
      end
      if (count_reg[a] != members) part_good[1] = 1'b0;
      if (sum_reg[a] != total) part_good[2] = 1'b0;
      if ((members != 16'd0) && ((head_reg[a] != first) || (tail_reg[a] != last))) part_good[3] = 1'b0;
      if (a[2:1] == KIND_LEVEL) begin
        level_total[a[3]] = level_total[a[3]] + sum_reg[a];
        if (count_reg[a] != 16'd0) level_count = level_count + 16'd1;
      end
    end
    if ((inband_reg[0] != level_total[0]) || (inband_reg[1] != level_total[1])) part_good[4] = 1'b0;
    if (levels_reg != level_count) part_good[5] = 1'b0;
    if (live_count_reg != live_total) part_good[6] = 1'b0;
    for (a = 0; a < NUM_ORDERS; a = a + 1) begin
      if (live_reg[a]) begin
        for (b = 0; b < NUM_ORDERS; b = b + 1) begin
          if ((b != a) && live_reg[b] && (queue_id[b] == queue_id[a]) && (rank_reg[b] == rank_reg[a]))
            part_good[0] = 1'b0;
          if ((b != a) && live_reg[b] && (key_reg[b] == key_reg[a])) part_good[0] = 1'b0;
        end
        if (rem_reg[a] == {QW{1'b0}}) part_good[0] = 1'b0;
        if (otype_reg[a] == `BW_OTYPE_MARKET) begin
          if ((place_reg[a] != `BW_PLACE_MARKET) || (price_reg[a] != 2'd0) || tick_reg[a]) part_good[0] = 1'b0;
        end else begin
          if (place_reg[a] != place_of(side_reg[a], price_reg[a])) part_good[0] = 1'b0;
          if (tick_reg[a] != (price_reg[a] == 2'd2)) part_good[0] = 1'b0;
        end
      end
    end
  end

  wire good_now = &part_good;
  wire [PARTS-1:0] parts_checked = CHECKS[PARTS-1:0];

  // Flatten the outputs
  genvar v;
  generate
    for (v = 0; v < NUM_ORDERS; v = v + 1) begin : g_order
      assign place[v*`BW_PLACE_W+:`BW_PLACE_W] = place_reg[v];
      assign price[v*2+:2] = price_reg[v];
      assign key[v*KEY_BITS+:KEY_BITS] = key_reg[v];
      assign rem[v*QW+:QW] = rem_reg[v];
      assign disp[v*QW+:QW] = disp_reg[v];
      assign rank[v*ORDER_W+:ORDER_W] = rank_reg[v];
      assign queue_ids[v*4+:4] = queue_id[v];
      assign next[v*HW+:HW] = next_handle[v];
      assign prev[v*HW+:HW] = prev_handle[v];
    end
    for (v = 0; v < QUEUES; v = v + 1) begin : g_queue
      assign queue_count[v*16+:16] = count_reg[v];
      assign queue_sum[v*SW+:SW] = sum_reg[v];
      assign queue_head[v*HW+:HW] = head_reg[v];
      assign queue_tail[v*HW+:HW] = tail_reg[v];
    end
    for (v = 0; v < 2; v = v + 1) begin : g_side
      assign inband_sum[v*SW+:SW] = inband_reg[v];
    end
  endgenerate

`ifdef BW_PROOF_BOOK
  // One commit from any book in shape, of an op the engine can commit: a fill, purge
  // or export names a live order and a fill takes at most what remains, an add that
  // places takes a handle no order holds, and no quantity is zero
  /* verilator lint_off PROCASSINIT */
  reg first_reg = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) first_reg <= 1'b0;

  wire by_handle = (op_code == CODE_FILL) || (op_code == CODE_PURGE) || (op_code == CODE_EXPORT);
  wire [15:0] codes_taken = CODES[15:0];

  always @(*) begin
    assume (rst_n);
    if (first_reg) begin
      assume (good_now);
      assume (commit);
      assume ((op_code == CODE_ADD) || (op_code == CODE_CANCEL) || (op_code == CODE_MODIFY) || by_handle);
      assume (codes_taken[op_code]);
      assume (op_qty != {QW{1'b0}});
      if (op_otype == `BW_OTYPE_MARKET) assume (op_price == 2'd0);
      if (by_handle) assume (live_reg[op_handle]);
      if (op_code == CODE_FILL) assume (op_qty <= rem_reg[op_handle]);
      if ((op_code == CODE_ADD) && do_place) assume (!live_reg[take_handle]);
    end else begin
      assume (!commit);
      if (parts_checked[0]) assert (part_good[0]);
      if (parts_checked[1]) assert (part_good[1]);
      if (parts_checked[2]) assert (part_good[2]);
      if (parts_checked[3]) assert (part_good[3]);
      if (parts_checked[4]) assert (part_good[4]);
      if (parts_checked[5]) assert (part_good[5]);
      if (parts_checked[6]) assert (part_good[6]);
    end
  end
`endif

  assign live = live_reg;
  assign side = side_reg;
  assign otype = otype_reg;
  assign tick = tick_reg;
  assign next_exists = next_found;
  assign live_count = live_count_reg;
  assign levels = levels_reg;
  assign places = do_place;
  assign good = good_now;

endmodule
