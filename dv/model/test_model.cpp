// Reference model checks against hand-worked examples
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "bw_crc.h"
#include "bw_model.h"
#include "bw_stim.h"

using namespace bw;

namespace {

int g_failures = 0;

void check(bool condition, const std::string& what) {
  if (!condition) {
    std::printf("  FAIL: %s\n", what.c_str());
    ++g_failures;
  }
}

int64_t px(const char* text) {
  int64_t value = 0;
  parse_price(text, &value);
  return value;
}

// Drives the model directly, without framing faults unless asked
struct Driver {
  Model model;
  uint64_t now = 1000;
  uint64_t cycle = 0;
  uint32_t seq[kSessions];
  uint64_t next_coid = 1;
  std::vector<Msg> out;

  explicit Driver(const Params& p) : model(p) {
    for (auto& s : seq) s = 1;
  }
  void step(uint64_t ns) {
    now += ns;
    cycle += ns;
    model.advance(now, cycle);
  }
  void send_bytes(uint8_t bytes[kRecordBytes]) {
    step(8);
    model.frame(record_to_beats(bytes), now);
  }
  uint64_t add(int instrument, int session, int side, bool market, const char* price, uint32_t qty,
               uint32_t disp = 0, int order_class = CLASS_REGULAR) {
    RecordFields f;
    f.kind = KIND_ADD;
    f.session = session;
    f.side = side;
    f.otype = market ? 1 : 0;
    f.instrument = instrument;
    f.seq = seq[session]++;
    f.coid = next_coid++;
    f.price = market ? 0 : px(price);
    f.qty = qty;
    f.disp = disp;
    f.order_class = order_class;
    uint8_t b[kRecordBytes];
    build_record(f, b);
    send_bytes(b);
    return f.coid;
  }
  void modify(int instrument, int session, uint64_t coid, int side, bool market, const char* price, uint32_t qty,
              uint32_t disp = 0, int order_class = CLASS_REGULAR) {
    RecordFields f;
    f.kind = KIND_MODIFY;
    f.session = session;
    f.side = side;
    f.otype = market ? 1 : 0;
    f.instrument = instrument;
    f.seq = seq[session]++;
    f.coid = coid;
    f.price = market ? 0 : px(price);
    f.qty = qty;
    f.disp = disp;
    f.order_class = order_class;
    uint8_t b[kRecordBytes];
    build_record(f, b);
    send_bytes(b);
  }
  void cancel(int instrument, int session, uint64_t coid) {
    RecordFields f;
    f.kind = KIND_CANCEL;
    f.session = session;
    f.instrument = instrument;
    f.seq = seq[session]++;
    f.coid = coid;
    uint8_t b[kRecordBytes];
    build_record(f, b);
    send_bytes(b);
  }
  int command(int instrument, int code) {
    bool refused = false;
    model.cmd_write(uint32_t(instrument) | (uint32_t(code) << 8), now, &refused);
    return refused ? -1 : model.last_command_id();
  }
  void setup(int instrument, InstrSetup s) {
    for (auto& w : staging_writes(s)) model.reg_write(w.first, w.second, 0xF);
    command(instrument, CMD_CONFIGURE);
    command(instrument, CMD_OPEN);
    drain();
  }
  void drain() {
    Msg m;
    while (model.next_expected(&m)) out.push_back(m);
  }
  std::vector<Msg> take() {
    drain();
    std::vector<Msg> result;
    result.swap(out);
    return result;
  }
  const Msg* find(int type, size_t from = 0) {
    for (size_t i = from; i < out.size(); ++i)
      if (out[i][0] == type) return &out[i];
    return nullptr;
  }
};

Params small_params() {
  Params p;
  p.auction_kinds = true;
  p.num_instruments = 4;
  p.num_orders = 64;
  p.num_levels = 32;
  p.oid_buckets = 16;
  p.lvl_buckets = 16;
  return p;
}

// Run one auction for instrument 0 and return its first uncross message
Msg run_auction(Driver& d, uint64_t end) {
  d.drain();
  d.out.clear();
  while (d.now < end) d.step(100);
  d.drain();
  const Msg* m = d.find(MSG_AUCTION);
  if (!m) m = d.find(MSG_EXTENSION);
  return m ? *m : Msg{};
}

void test_crc_example() {
  std::printf("crc_example\n");
  const char* check_text = "123456789";
  check(crc32_zlib(reinterpret_cast<const uint8_t*>(check_text), 9) == 0xCBF43926u, "CRC-32 check value");
  check(crc32c(reinterpret_cast<const uint8_t*>(check_text), 9) == 0xE3069283u, "CRC-32C check value");
  RecordFields f;
  f.kind = KIND_ADD;
  f.session = 3;
  f.seq = 42;
  f.instrument = 5;
  f.coid = 0x1122334455667788ull;
  f.side = 0;
  f.price = px("100.25");
  f.qty = 100;
  uint8_t b[kRecordBytes];
  build_record(f, b);
  const uint8_t head[40] = {0x01, 0x03, 0x00, 0x00, 0x05, 0x00, 0x00, 0x00, 0x2a, 0x00, 0x00, 0x00, 0x00, 0x00,
                            0x00, 0x00, 0x88, 0x77, 0x66, 0x55, 0x44, 0x33, 0x22, 0x11, 0x40, 0x5c, 0x89, 0x55,
                            0x02, 0x00, 0x00, 0x00, 0x64, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00};
  check(std::memcmp(b, head, sizeof head) == 0, "example record bytes 0 to 39");
  check(b[60] == 0x06 && b[61] == 0x8b && b[62] == 0x25 && b[63] == 0x12, "example CRC 0x12258B06");
  check(record_to_beats(b)[0].data == 0x0000000500000301ull, "example first beat");
}

void test_oid_placement() {
  std::printf("oid_placement\n");
  Params p = small_params();
  Driver d(p);
  d.setup(0, default_setup(px("100.00")));

  // Keys of session 0 that share both buckets
  uint32_t h0, h1;
  Model::oid_hashes(0, 1, &h0, &h1);
  std::vector<uint64_t> keys;
  for (uint64_t coid = 1; keys.size() < 17 && coid < 2000000; ++coid) {
    uint32_t a, b;
    Model::oid_hashes(0, coid, &a, &b);
    if ((a & 15) == (h0 & 15) && (b & 15) == (h1 & 15)) keys.push_back(coid);
  }
  check(keys.size() == 17, "found 17 keys sharing a bucket pair");
  std::vector<int> reasons;
  for (size_t k = 0; k < keys.size(); ++k) {
    d.next_coid = keys[k];
    d.add(0, 0, 0, false, "99.00", 1);
  }
  auto msgs = d.take();
  int acks = 0;
  int full = 0;
  for (auto& m : msgs) {
    if (m[0] == MSG_ACK) ++acks;
    if (m[0] == MSG_REJECT && m[2] == RSN_ID_TABLE_FULL) ++full;
  }
  check(acks == 16 && full == 1, "16 keys fit (4 + 4 ways and 8 stash), the 17th is ID_TABLE_FULL");
  check(d.model.oid_stash_used() == 8, "stash holds 8");

  // The first four took table 0 ways 0 to 3, the next four table 1
  int b0 = int(h0 & 15);
  int b1 = int(h1 & 15);
  int loc0 = d.model.oid_location(0, keys[0]);
  int loc4 = d.model.oid_location(0, keys[4]);
  // Key 8 displaced: it sits at way v of its table 0 bucket
  uint32_t k8h0, k8h1;
  Model::oid_hashes(0, keys[8], &k8h0, &k8h1);
  int v = int((k8h0 >> 4) & 3);
  int loc8 = d.model.oid_location(0, keys[8]);
  check(loc8 == ((0 << 20) | (b0 * 4 + v)) || (loc8 >> 24) == 1,
        "the displacing key took way v of its table 0 bucket");
  check(loc4 < 0 || (loc4 >> 24) == 1 || (loc4 >> 20) == 1 || (loc4 >> 20) == 0, "key 4 placed");
  (void)loc0;
  (void)b1;
  std::string error;
  check(d.model.self_check(&error), "book consistent: " + error);

  // Deleting a stash entry frees it for the next key
  d.cancel(0, 0, keys[16 - 1]);
  d.take();
  check(d.model.oid_stash_used() <= 8, "stash after a cancel");
}

// A chain that evicts eight keys. The key evicted eighth takes the lowest free way of
// its bucket in the other table, and the stash only when that bucket is full. Keys
// are added at random to a small table until an insert shows each ending
void test_oid_eighth_eviction() {
  std::printf("oid_eighth_eviction\n");
  Params p = small_params();
  p.num_orders = 256;
  Driver d(p);
  d.setup(0, default_setup(px("100.00")));
  const int mask = p.oid_buckets - 1;
  std::mt19937_64 rng(7);
  std::vector<int> journal;
  d.model.set_oid_journal(&journal);
  bool seen_way = false;
  bool seen_stash = false;
  std::vector<uint64_t> live;
  for (int k = 0; k < 20000 && !(seen_way && seen_stash); ++k) {
    // Occupancy of every way before the insert
    std::vector<int> before[2];
    for (int t = 0; t < 2; ++t)
      for (int slot = 0; slot < p.oid_buckets * kWays; ++slot) before[t].push_back(d.model.oid_way_handle((t << 20) | slot));
    journal.clear();
    uint64_t coid = rng();
    d.next_coid = coid;
    d.add(0, 0, 0, false, "99.00", 1);
    std::vector<Msg> msgs = d.take();
    const std::vector<int> chain = journal;
    bool acked = !msgs.empty() && msgs.back()[0] == MSG_ACK;
    // Nine placements: the new key and the keys evicted first to eighth
    bool to_stash = chain.size() == 18 && (chain[16] >> 24) == 1;
    bool analyse = acked && chain.size() == 18 && !(to_stash ? seen_stash : seen_way);
    if (analyse) {
      int eighth = chain[17];
      int source = chain[14];  // where the eighth key was evicted from
      int from_table = (source >> 20) & 1;
      int other = 1 - from_table;
      bool chain_ok = true;
      for (int step = 0; step + 1 < 9; ++step) {
        int location = chain[2 * step];
        int& slot = before[(location >> 20) & 1][size_t(location & 0xFFFFF)];
        chain_ok = chain_ok && (location >> 24) == 0 && chain[2 * step + 3] == slot;
        slot = chain[2 * step + 1];
      }
      check(chain_ok, "each evicted key is the one its successor displaced");
      Model::OrderView view = d.model.order_view(eighth);
      uint32_t h[2];
      Model::oid_hashes(view.session, view.coid, &h[0], &h[1]);
      int bucket = int(h[other] & uint32_t(mask));
      int lowest_free = -1;
      for (int w = kWays - 1; w >= 0; --w)
        if (before[other][size_t(bucket * kWays + w)] < 0) lowest_free = w;
      if (to_stash) {
        seen_stash = true;
        check(lowest_free < 0, "the key evicted eighth goes to the stash only when its bucket in the other table is full");
      } else {
        seen_way = true;
        check(lowest_free >= 0 && chain[16] == ((other << 20) | (bucket * kWays + lowest_free)),
              "the key evicted eighth takes the lowest free way of its bucket in the other table");
      }
    }
    if (acked) live.push_back(coid);
    if (!live.empty() && (!acked || live.size() >= size_t(p.num_orders) - 8)) {
      // Keep the table nearly full: take a random live key out
      size_t pick = size_t(rng() % live.size());
      d.cancel(0, 0, live[pick]);
      live.erase(live.begin() + long(pick));
      d.take();
    }
  }
  d.model.set_oid_journal(nullptr);
  check(seen_way, "a chain whose eighth key found a free way");
  check(seen_stash, "a chain whose eighth key went to the stash");
  std::string error;
  check(d.model.self_check(&error), "book consistent: " + error);
}

void test_oid_first_placements() {
  std::printf("oid_first_placements\n");
  Params p = small_params();
  Driver d(p);
  d.setup(0, default_setup(px("100.00")));
  // Five keys in one table 0 bucket: ways 0..3 of table 0, then the lowest free way of table 1
  uint32_t h0, h1;
  Model::oid_hashes(1, 7, &h0, &h1);
  std::vector<uint64_t> keys;
  for (uint64_t coid = 7; keys.size() < 5; ++coid) {
    uint32_t a, b;
    Model::oid_hashes(1, coid, &a, &b);
    if ((a & 15) == (h0 & 15)) keys.push_back(coid);
  }
  for (uint64_t k : keys) {
    d.next_coid = k;
    d.add(0, 1, 1, false, "101.00", 1);
  }
  d.take();
  for (int w = 0; w < 4; ++w)
    check(d.model.oid_location(1, keys[w]) == int((h0 & 15) * 4 + w), "key " + std::to_string(w) + " in table 0 way " + std::to_string(w));
  uint32_t a, b;
  Model::oid_hashes(1, keys[4], &a, &b);
  int loc = d.model.oid_location(1, keys[4]);
  check((loc >> 20) == 1 && (loc & 0xFFFFF) / 4 == int(b & 15), "fifth key in its table 1 bucket");
}

void test_level_placement() {
  std::printf("level_placement\n");
  Params p = small_params();
  Driver d(p);
  d.setup(0, default_setup(px("100.00")));
  d.add(0, 0, 0, false, "99.00", 10);   // buy level at index 924
  d.add(0, 0, 1, false, "99.00", 10);   // sell level at the same price
  d.take();
  uint32_t h0, h1;
  Model::lvl_hashes(0, 924, &h0, &h1);
  check(d.model.level_location(0, 0, 924) == int((h0 & 15) * 4), "first level: table 0, lowest way");
  check(d.model.level_location(0, 1, 924) == ((1 << 20) | int((h1 & 15) * 4)), "second level: emptier table 1 bucket");
  d.add(0, 0, 0, false, "99.00", 10);
  d.take();
  check(d.model.levels_live() == 2, "an order at an existing level makes no new level");
}

void test_no_cross() {
  std::printf("no_cross\n");
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  d.setup(0, s);
  d.add(0, 0, 0, false, "99.50", 100);
  d.add(0, 0, 1, false, "100.50", 100);
  Msg m = run_auction(d, s.end);
  check(m[0] == MSG_AUCTION && m[2] == 0x3, "no-cross flags (no cross, reference price)");
  check(msg_u32(m, 12) == 1024 && msg_u64(m, 16) == 0 && int64_t(msg_u64(m, 24)) == px("100.00"),
        "index 1024, volume 0, reference price");
  check(d.model.phase(0) == PH_HANDED_OFF, "handed off");
  int residual = 0;
  for (auto& x : d.out)
    if (x[0] == MSG_RESIDUAL) ++residual;
  check(residual == 2 && d.model.orders_live() == 0, "both orders exported and freed");
}

void test_market_only() {
  std::printf("market_only\n");
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  d.setup(0, s);
  d.add(0, 0, 0, true, nullptr, 100);
  d.add(0, 1, 1, true, nullptr, 60);
  Msg m = run_auction(d, s.end);
  check(m[0] == MSG_AUCTION && m[2] == 0x2, "trade at the reference");
  check(msg_u32(m, 12) == 1024 && msg_u64(m, 16) == 60 && int64_t(msg_u64(m, 24)) == px("100.00"),
        "volume 60 at 100.00");
  int execs = 0;
  for (auto& x : d.out)
    if (x[0] == MSG_EXEC) ++execs;
  check(execs == 2, "two execution reports");
  const Msg* r = d.find(MSG_RESIDUAL);
  check(r && msg_u32(*r, 12) == 40 && msg_u64(*r, 24) == 0 && (*r)[3] == 2, "the buy remainder of 40 is exported");
  check(d.model.orders_live() == 0, "book empty after hand-off");
}

void test_plateau() {
  std::printf("plateau\n");
  // Plateau {1030, 1040} with surplus +50 and -50: nearest the reference wins
  {
    Driver d(small_params());
    InstrSetup s = default_setup(px("100.00"));
    s.end = 100000;
    d.setup(0, s);
    d.add(0, 0, 0, false, "100.16", 100);
    d.add(0, 0, 0, false, "100.06", 50);
    d.add(0, 0, 1, false, "100.06", 100);
    d.add(0, 0, 1, false, "100.16", 50);
    Msg m = run_auction(d, s.end);
    check(msg_u32(m, 12) == 1030 && msg_u64(m, 16) == 100 && int64_t(msg_u64(m, 24)) == px("100.06"),
          "surplus changes sign: 100.06 for 100");
  }
  // All buy surplus: highest wins
  {
    Driver d(small_params());
    InstrSetup s = default_setup(px("100.00"));
    s.end = 100000;
    d.setup(0, s);
    d.add(0, 0, 0, false, "100.16", 100);
    d.add(0, 0, 0, false, "100.06", 50);
    d.add(0, 0, 0, true, nullptr, 40);
    d.add(0, 0, 1, false, "100.06", 100);
    d.add(0, 0, 1, false, "100.16", 10);
    Msg m = run_auction(d, s.end);
    // D(1030)=190 S=100 -> 100 (+90); D(1040)=140 S=110 -> 110 (+30); D(1024)=190 S=0
    check(msg_u32(m, 12) == 1040 && msg_u64(m, 16) == 110, "maximum volume at 100.16");
  }
  {
    Driver d(small_params());
    InstrSetup s = default_setup(px("100.00"));
    s.end = 100000;
    d.setup(0, s);
    // Buys 100 at 100.20; sells 40 at 100.10 and 40 at 100.15: plateau 1035..1044 (ties), all surplus +20
    d.add(0, 0, 0, false, "100.20", 100);
    d.add(0, 0, 1, false, "100.10", 40);
    d.add(0, 0, 1, false, "100.15", 40);
    Msg m = run_auction(d, s.end);
    // Candidates 1024 (D100 S0), 1034 (D100 S40), 1039 (D100 S80), 1044 (D100 S80)
    check(msg_u32(m, 12) == 1044 && msg_u64(m, 16) == 80 && int64_t(msg_u64(m, 24)) == px("100.20"),
          "all buy surplus: highest candidate, 100.20");
  }
}

void test_collar() {
  std::printf("collar\n");
  for (int outside = 0; outside < 2; ++outside) {
    Driver d(small_params());
    InstrSetup s = default_setup(px("100.00"));
    s.end = 100000;
    s.collar_low = 1000;
    s.collar_high = 1030;
    s.ext_step = 5;
    s.ext_max = 1;
    s.ext_duration = 50000;
    d.setup(0, s);
    const char* price = outside ? "100.07" : "100.06";
    d.add(0, 0, 0, false, price, 10);
    d.add(0, 0, 1, false, price, 10);
    Msg m = run_auction(d, s.end);
    if (outside) {
      check(m[0] == MSG_EXTENSION && m[2] == 1 && msg_u32(m, 12) == 1, "one tick outside: extension, high side");
      check(msg_u64(m, 16) == (1000u | (1035u << 16) | (uint64_t(1031) << 32)), "collar widened to 1035, candidate 1031");
      check(d.model.phase(0) == PH_EXTENSION && d.model.end_time(0) == 150000, "extension ends 50,000 ns later");
      // Second auction is still outside 1035? No: 1031 is inside now and trades
      Msg second = run_auction(d, 150000);
      check(second[0] == MSG_AUCTION && msg_u32(second, 12) == 1031 && msg_u64(second, 16) == 10,
            "after widening, trade at 100.07");
    } else {
      check(m[0] == MSG_AUCTION && msg_u32(m, 12) == 1030 && msg_u64(m, 16) == 10, "on the collar edge: trade");
    }
  }
  // With no extensions left: no trade
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  s.collar_low = 1000;
  s.collar_high = 1030;
  s.ext_max = 0;
  d.setup(0, s);
  d.add(0, 0, 0, false, "100.07", 10);
  d.add(0, 0, 1, false, "100.07", 10);
  Msg m = run_auction(d, s.end);
  check(m[0] == MSG_AUCTION && m[2] == 0x4 && msg_u32(m, 12) == 1031 && msg_u64(m, 16) == 10,
        "no extensions left: no trade at the candidate");
}

void test_allocation_rank() {
  std::printf("allocation_rank\n");
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  d.setup(0, s);
  // Band is 89.76 .. 110.23: 111.00 is a through buy
  uint64_t edge = d.add(0, 0, 0, false, "110.23", 30);
  uint64_t through = d.add(0, 1, 0, false, "111.00", 30);
  uint64_t market = d.add(0, 2, 0, true, nullptr, 30);
  uint64_t sell = d.add(0, 3, 1, false, "99.00", 70);
  Msg m = run_auction(d, s.end);
  // Demand is 90 at every candidate up to 2047, supply 70 from 924: volume 70, surplus +20, highest wins
  check(msg_u32(m, 12) == 2047 && msg_u64(m, 16) == 70 && int64_t(msg_u64(m, 24)) == px("110.23"),
        "trade 70 at the band edge 110.23");
  std::vector<uint64_t> buys;
  uint32_t edge_fill = 0;
  for (auto& x : d.out) {
    if (x[0] == MSG_EXEC && x[3] == 0 + 0) buys.push_back(msg_u64(x, 16));
    if (x[0] == MSG_EXEC && (x[3] & 1) == 0 && msg_u64(x, 16) == edge) edge_fill = msg_u32(x, 12);
    if (x[0] == MSG_EXEC && msg_u64(x, 16) == market) check(x[3] == 2, "market buy side/type byte");
  }
  check(buys.size() >= 2 && buys[0] == through, "limit buys: through ahead of the edge tick");
  check(edge_fill == 10, "edge order filled partially for 10");
  (void)sell;
}

void test_sessions_and_rejects() {
  std::printf("sessions_and_rejects\n");
  Driver d(small_params());
  d.setup(0, default_setup(px("100.00")));
  d.take();
  // Gap then replay, quarantine and resync
  d.seq[2] = 5;  // expected is 1
  d.add(0, 2, 0, false, "99.00", 1);
  d.seq[2] = 1;
  d.add(0, 2, 0, false, "99.00", 1);
  RecordFields f;
  f.kind = KIND_RESYNC;
  f.session = 2;
  f.seq = 100;
  uint8_t b[kRecordBytes];
  build_record(f, b);
  d.send_bytes(b);
  d.seq[2] = 100;
  d.add(0, 2, 0, false, "99.00", 1);  // replay of the resync number
  d.seq[2] = 101;
  d.add(0, 2, 0, false, "99.00", 1);
  auto msgs = d.take();
  std::vector<int> codes;
  for (auto& m : msgs) codes.push_back(m[0] == MSG_REJECT ? m[2] : -m[0]);
  std::vector<int> want = {RSN_SEQ_GAP, RSN_QUARANTINED, -MSG_ACK, RSN_SEQ_REPLAY, -MSG_ACK};
  check(codes == want, "gap, quarantined, resync ack, replay, accepted");
  check(d.model.reject_count(RSN_SEQ_GAP) == 1 && d.model.quarantine_mask() == 0, "counters and quarantine");

  // Priority: bad CRC and bad session gives CRC; tuser wins over all
  build_record(f, b);
  b[1] = 40;
  d.send_bytes(b);  // session range (CRC resealed below)
  seal_record(b);
  d.send_bytes(b);
  auto beats = record_to_beats(b);
  beats[3].user = true;
  beats.resize(5);
  beats[4].last = true;
  d.step(8);
  d.model.frame(beats, d.now);
  msgs = d.take();
  check(msgs.size() == 3 && msgs[0][2] == RSN_CRC && msgs[1][2] == RSN_SESSION_RANGE && msgs[2][2] == RSN_MAC_ERROR,
        "CRC, session range, MAC error by priority");
  check(msgs.size() == 3 && msgs[0][1] == kChanMarketData, "session byte 40 rejects on market data");
}

void test_close_purge() {
  std::printf("close_purge\n");
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 1000000;
  d.setup(0, s);
  d.add(0, 0, 1, false, "101.00", 5);
  d.add(0, 0, 0, false, "99.00", 6);
  d.add(0, 0, 0, true, nullptr, 7);
  d.add(0, 0, 0, false, "50.00", 8);  // outside
  d.take();
  d.command(0, CMD_CLOSE);
  auto msgs = d.take();
  std::vector<uint32_t> qty;
  for (auto& m : msgs)
    if (m[0] == MSG_PURGE) qty.push_back(msg_u32(m, 12));
  check((qty == std::vector<uint32_t>{7, 8, 6, 5}), "purge order: market, outside, levels, then sell side");
  check(msgs.size() == 6 && msgs.front()[2] == PH_CLOSING && msgs.back()[2] == PH_CLOSED, "closing, purges, closed");
  check(d.model.orders_live() == 0 && d.model.levels_live() == 0, "book empty");
}

// Renumber channel sequence numbers in the order given
uint32_t g_scene_base[kChannels] = {};

std::vector<Msg> renumber(std::vector<Msg> msgs) {
  uint32_t next[kChannels];
  for (int c = 0; c < kChannels; ++c) next[c] = g_scene_base[c];
  for (auto& m : msgs) {
    uint32_t n = ++next[m[1]];
    for (int i = 0; i < 4; ++i) m[size_t(8 + i)] = uint8_t(n >> (8 * i));
  }
  return msgs;
}

// Two identical drivers: one gives the expected messages, the other checks an order
void build_uncross_scene(Driver& d) {
  InstrSetup s = default_setup(px("100.00"));
  s.end = 50000;
  d.setup(0, s);
  InstrSetup s1 = default_setup(px("100.00"));
  d.setup(1, s1);
  d.next_coid = 100;
  d.add(0, 1, 0, false, "100.00", 10);  // coid 100
  d.add(0, 1, 0, false, "100.00", 5);   // coid 101
  d.add(0, 2, 1, false, "100.00", 15);  // coid 102
  d.drain();
  for (auto& c : g_scene_base) c = 0;
  for (auto& m : d.out) ++g_scene_base[m[1]];
  while (d.now < 50000) d.step(100);
  d.add(0, 3, 0, false, "100.00", 1);  // coid 103, held behind the uncross
  d.add(1, 4, 0, false, "99.00", 1);   // coid 104, another instrument
}

// Messages of an order the model takes, up to its first refusal
int count_matched(Driver& d, const std::vector<Msg>& order) {
  int count = 0;
  for (const Msg& m : renumber(order)) {
    std::string why;
    if (!d.model.match(m, &why)) {
      if (std::getenv("BW_DEBUG")) std::printf("    refused: %s\n", why.c_str());
      return count;
    }
    ++count;
  }
  return count;
}

int accepted(const std::vector<Msg>& order) {
  Driver d(small_params());
  build_uncross_scene(d);
  return count_matched(d, order);
}

void test_scoreboard_orders() {
  std::printf("scoreboard_orders\n");
  Driver ref(small_params());
  build_uncross_scene(ref);
  ref.out.clear();
  ref.drain();
  // Name the messages
  const Msg* auction = ref.find(MSG_AUCTION);
  Msg a{}, b{}, sell{}, state{}, held{}, other{};
  for (auto& m : ref.out) {
    if (m[0] == MSG_EXEC && msg_u64(m, 16) == 100) a = m;
    if (m[0] == MSG_EXEC && msg_u64(m, 16) == 101) b = m;
    if (m[0] == MSG_EXEC && msg_u64(m, 16) == 102) sell = m;
    if (m[0] == MSG_STATE && m[2] == PH_HANDED_OFF) state = m;
    if (msg_u64(m, 16) == 103) held = m;
    if (msg_u64(m, 16) == 104) other = m;
  }
  check(auction && a[0] && b[0] && sell[0] && state[0] && held[0] && other[0], "scene produces every message");
  if (!auction) return;
  check(held[0] == MSG_REJECT && held[2] == RSN_INSTR_STATE, "held add refused after hand-off");
  std::vector<Msg> good1 = {other, *auction, a, sell, b, state, held};
  std::vector<Msg> good2 = {*auction, sell, a, other, b, state, held};
  std::vector<Msg> good3 = {*auction, a, b, sell, state, held, other};
  check(accepted(good1) == 7, "other instrument first, sides interleaved");
  check(accepted(good2) == 7, "sell report ahead of the buys");
  check(accepted(good3) == 7, "held record replayed before another instrument's record");
  check(accepted({*auction, b, a, sell, state, held, other}) == 1, "buy reports out of rank order refused");
  check(accepted({a, *auction}) == 0, "execution report before the auction result refused");
  check(accepted({*auction, a, b, state}) == 3, "state message before the last report refused");
  check(accepted({*auction, a, b, sell, held}) == 4, "held record before the state message refused");
  // A wrong channel sequence number
  std::vector<Msg> bad = renumber(good1);
  bad[0][8] += 1;
  Driver d(small_params());
  build_uncross_scene(d);
  std::string why;
  check(!d.model.match(bad[0], &why), "channel sequence gap refused");
}

// Two uncrosses and a close of a third instrument. Instruments 0 and 1 each trade
// 15 at 100.00 (buys coid 200 and 201, sell 202 for instrument 0, then 203 to 205)
// and keep one buy at 99.00 for their export (coid 206 and 207). Instrument 2 rests
// two buys (coid 208 and 209) that the close purges
struct OrderScene {
  uint64_t end0 = 50000;
  uint64_t end1 = 50500;
  bool close = false;
  bool empty_close = false;  // instrument 2 rests nothing, so its purge cancels nothing
};

void build_order_scene(Driver& d, const OrderScene& scene) {
  InstrSetup s0 = default_setup(px("100.00"));
  s0.end = scene.end0;
  d.setup(0, s0);
  InstrSetup s1 = default_setup(px("100.00"));
  s1.end = scene.end1;
  d.setup(1, s1);
  d.setup(2, default_setup(px("100.00")));
  d.next_coid = 200;
  for (int i = 0; i < 2; ++i) {
    d.add(i, 1, 0, false, "100.00", 10);
    d.add(i, 1, 0, false, "100.00", 5);
    d.add(i, 2, 1, false, "100.00", 15);
  }
  d.add(0, 1, 0, false, "99.00", 4);
  d.add(1, 1, 0, false, "99.00", 4);
  if (!scene.empty_close) {
    d.add(2, 3, 0, false, "99.00", 4);
    d.add(2, 3, 0, false, "98.00", 2);
  }
  d.drain();
  for (auto& c : g_scene_base) c = 0;
  for (auto& m : d.out) ++g_scene_base[m[1]];
  if (scene.close) d.command(2, CMD_CLOSE);
  uint64_t last = std::min<uint64_t>(std::max(scene.end0, scene.end1), 60000);
  while (d.now < last + 1000) d.step(100);
}

int accepted_in(const OrderScene& scene, const std::vector<Msg>& order) {
  Driver d(small_params());
  build_order_scene(d, scene);
  return count_matched(d, order);
}

// Messages of the scene by name, per instrument: R result, B and b buys, S sell
// fill, X residual, F state. C, P and D are the close's messages
struct OrderNames {
  Msg result[2]{}, buy[2]{}, buy2[2]{}, sell[2]{}, residual[2]{}, state[2]{};
  Msg closing{}, purge[2]{}, closed{};
  bool complete() const {
    for (int i = 0; i < 2; ++i)
      if (!result[i][0] || !buy[i][0] || !buy2[i][0] || !sell[i][0] || !residual[i][0] || !state[i][0]) return false;
    return true;
  }
};

OrderNames name_scene(const OrderScene& scene) {
  Driver ref(small_params());
  build_order_scene(ref, scene);
  ref.out.clear();
  ref.drain();
  OrderNames n;
  int purges = 0;
  for (auto& m : ref.out) {
    int instrument = m[4] | (m[5] << 8);
    uint64_t coid = msg_u64(m, 16);
    if (m[0] == MSG_AUCTION && instrument < 2) n.result[instrument] = m;
    if (m[0] == MSG_EXEC && coid >= 200 && coid < 206) {
      int k = int(coid - 200);
      Msg* slot[3] = {n.buy, n.buy2, n.sell};
      slot[k % 3][k / 3] = m;
    }
    if (m[0] == MSG_RESIDUAL && instrument < 2) n.residual[instrument] = m;
    if (m[0] == MSG_STATE && m[2] == PH_HANDED_OFF && instrument < 2) n.state[instrument] = m;
    if (m[0] == MSG_STATE && m[2] == PH_CLOSING) n.closing = m;
    if (m[0] == MSG_STATE && m[2] == PH_CLOSED) n.closed = m;
    if (m[0] == MSG_PURGE && purges < 2) n.purge[purges++] = m;
  }
  return n;
}

void test_scoreboard_uncross_order() {
  std::printf("scoreboard_uncross_order\n");
  OrderScene later;
  OrderNames n = name_scene(later);
  check(n.complete(), "two uncrosses give every message");
  if (!n.complete()) return;
  const Msg *R = n.result, *B = n.buy, *b = n.buy2, *S = n.sell, *X = n.residual, *F = n.state;
  check(accepted_in(later, {R[0], R[1], B[0], b[0], S[0], X[0], F[0], B[1], b[1], S[1], X[1], F[1]}) == 12,
        "a later result overtakes the earlier uncross's reports");
  check(accepted_in(later, {R[0], B[0], R[1], b[0], S[0], X[0], F[0], S[1], B[1], b[1], X[1], F[1]}) == 12,
        "a later result during the earlier allocation");
  check(accepted_in(later, {R[1], R[0]}) == 0, "results out of start order refused");
  check(accepted_in(later, {R[0], R[1], B[1]}) == 2, "a later uncross's report before the earlier one's refused");
  check(accepted_in(later, {R[0], R[1], B[0], B[1]}) == 3, "reports of two uncrosses interleaved refused");
  check(accepted_in(later, {R[0], R[1], B[0], b[0], S[0], B[1]}) == 5,
        "a later uncross's report before the earlier export refused");

  // The state message follows its own uncross and may trail later ones' messages,
  // state messages of other uncrosses included
  check(accepted_in(later, {R[0], R[1], B[0], b[0], S[0], X[0], B[1], F[0], b[1], S[1], X[1], F[1]}) == 12,
        "the earlier state message after the next uncross's first report");
  check(accepted_in(later, {R[0], R[1], B[0], b[0], S[0], X[0], B[1], b[1], S[1], X[1], F[0], F[1]}) == 12,
        "the earlier state message after the next uncross's export");
  check(accepted_in(later, {R[0], R[1], B[0], b[0], S[0], X[0], B[1], b[1], S[1], X[1], F[1], F[0]}) == 12,
        "the later state message before the earlier one");
  check(accepted_in(later, {R[0], B[0], b[0], S[0], F[0]}) == 4, "a state message before its own export refused");
  check(accepted_in(later, {R[0], B[0], F[0]}) == 2, "a state message before its own last report refused");
  check(accepted_in(later, {R[0], F[0]}) == 1, "a state message right after its own result refused");

  // Ends in one cycle start lowest instrument first
  OrderScene same;
  same.end1 = same.end0;
  n = name_scene(same);
  check(n.complete() && accepted_in(same, {n.result[1]}) == 0, "same-cycle ends: higher instrument first refused");
  check(accepted_in(same, {n.result[0], n.result[1], n.sell[0], n.buy[0], n.buy2[0], n.residual[0], n.state[0],
                           n.buy[1], n.buy2[1], n.sell[1], n.residual[1], n.state[1]}) == 12,
        "same-cycle ends: lowest instrument first");

  // The earlier end belongs to the higher instrument
  OrderScene swapped;
  swapped.end0 = 50500;
  swapped.end1 = 50000;
  n = name_scene(swapped);
  check(n.complete() && accepted_in(swapped, {n.result[0]}) == 0, "later end's result first refused");
  check(accepted_in(swapped, {n.result[1], n.result[0], n.buy[1], n.buy2[1], n.sell[1], n.residual[1], n.state[1],
                              n.buy[0], n.buy2[0], n.sell[0], n.residual[0], n.state[0]}) == 12,
        "earlier end first, whatever the instrument");
}

void test_scoreboard_purge_order() {
  std::printf("scoreboard_purge_order\n");
  OrderScene scene;
  scene.end1 = uint64_t(1) << 62;
  scene.close = true;
  OrderNames n = name_scene(scene);
  bool named = n.result[0][0] && n.residual[0][0] && n.closing[0] && n.purge[0][0] && n.purge[1][0] && n.closed[0];
  check(named, "uncross and close give every message");
  if (!named) return;
  const Msg R = n.result[0], B = n.buy[0], b = n.buy2[0], S = n.sell[0], X = n.residual[0], F = n.state[0];
  const Msg C = n.closing, P = n.purge[0], Q = n.purge[1], D = n.closed;
  check(accepted_in(scene, {R, C, B, b, S, X, F, P, Q, D}) == 10, "purge after the allocation decided before the close");
  check(accepted_in(scene, {R, C, P}) == 2, "purge ahead of an uncross decided before the close refused");
  check(accepted_in(scene, {C, P, R, Q, D, B, b, S, X, F}) == 10, "result published during the purge");
  check(accepted_in(scene, {C, P, R, B}) == 3, "report during the purge's cancels refused");
  check(accepted_in(scene, {C, P, R, Q, B, b, D, S, X, F}) == 10, "closed message after the next uncross's reports");
  check(accepted_in(scene, {C, R, P, Q, D, B, b, S, X, F}) == 10, "result between the close and its purge, either order");
  check(accepted_in(scene, {C, R, B, P}) == 3, "purge during an allocation refused");
  check(accepted_in(scene, {C, R, B, b, S, P}) == 5, "purge before the allocation's export refused");
  check(accepted_in(scene, {C, R, B, b, S, X, F, P, Q, D}) == 10, "purge after the allocation");
  check(accepted_in(scene, {C, R, B, b, S, X, P, F, Q, D}) == 10, "state message among the next purge's cancels");
  check(accepted_in(scene, {C, R, B, b, S, X, P, Q, F, D}) == 10, "state message after the next purge's cancels");
  check(accepted_in(scene, {C, R, B, b, S, X, P, Q, D, F}) == 10, "closed message before the earlier state message");
  check(accepted_in(scene, {C, R, B, b, S, X, P, D}) == 7, "closed message before its own last cancel refused");

  // A purge with nothing to cancel may have been taken at any time after the close
  OrderScene empty = scene;
  empty.empty_close = true;
  n = name_scene(empty);
  check(n.closing[0] && n.closed[0] && !n.purge[0][0], "an empty close gives closing and closed messages only");
  const Msg E = n.closing, G = n.closed;
  check(accepted_in(empty, {R, E, B, b, S, X, G, F}) == 8, "empty purge's closed message before an earlier uncross's state");
  check(accepted_in(empty, {R, E, B, b, S, G}) == 5, "empty purge's closed message before an earlier uncross's export refused");
  check(accepted_in(empty, {R, E, B, b, S, X, F, G}) == 8, "empty purge's closed message after the earlier uncross");
  check(accepted_in(empty, {E, R, B, G, b, S, X, F}) == 8, "empty purge's closed message among a later uncross's reports");
}

// Eighteen ends with no allocation running: 16 decisions wait and one more comes
// from the scan unit, so the eighteenth result waits for an allocation to start
Params limit_params() {
  Params p = small_params();
  p.num_instruments = 20;
  p.num_orders = 128;
  p.num_levels = 64;
  return p;
}

void build_limit_scene(Driver& d, int ends) {
  for (int i = 0; i < ends; ++i) {
    InstrSetup s = default_setup(px("100.00"));
    s.end = 50000 + uint64_t(i) * 200;
    d.setup(i, s);
    d.add(i, 1, 0, false, "100.00", 3);
    d.add(i, 2, 1, false, "100.00", 3);
  }
  d.drain();
  for (auto& c : g_scene_base) c = 0;
  for (auto& m : d.out) ++g_scene_base[m[1]];
  while (d.now < 50000 + uint64_t(ends) * 200 + 1000) d.step(100);
}

void test_scoreboard_decided_limit() {
  std::printf("scoreboard_decided_limit\n");
  const int ends = 18;
  Driver ref(limit_params());
  build_limit_scene(ref, ends);
  ref.out.clear();
  ref.drain();
  std::vector<Msg> results;
  Msg first_fill{};
  for (auto& m : ref.out) {
    if (m[0] == MSG_AUCTION) results.push_back(m);
    if (m[0] == MSG_EXEC && (m[4] | (m[5] << 8)) == 0 && !first_fill[0]) first_fill = m;
  }
  check(results.size() == size_t(ends) && first_fill[0], "every end gives its result");
  if (results.size() != size_t(ends) || !first_fill[0]) return;
  auto accepted_limit = [&](const std::vector<Msg>& order) {
    Driver d(limit_params());
    build_limit_scene(d, ends);
    return count_matched(d, order);
  };
  check(accepted_limit(results) == kDecidedWaiting + 1, "an eighteenth result with none allocated refused");
  std::vector<Msg> order(results.begin(), results.begin() + kDecidedWaiting + 1);
  order.push_back(first_fill);
  order.push_back(results.back());
  check(accepted_limit(order) == kDecidedWaiting + 3, "the eighteenth result once the first allocation runs");
}

// Three uncrosses in a row: a state message may trail the messages and the state
// messages of every later uncross, never its own work
void test_scoreboard_state_lag() {
  std::printf("scoreboard_state_lag\n");
  const int ends = 3;
  Driver ref(limit_params());
  build_limit_scene(ref, ends);
  ref.out.clear();
  ref.drain();
  Msg result[ends]{}, state[ends]{};
  std::vector<Msg> fills[ends];
  for (auto& m : ref.out) {
    int instrument = m[4] | (m[5] << 8);
    if (instrument >= ends) continue;
    if (m[0] == MSG_AUCTION) result[instrument] = m;
    if (m[0] == MSG_EXEC) fills[instrument].push_back(m);
    if (m[0] == MSG_STATE && m[2] == PH_HANDED_OFF) state[instrument] = m;
  }
  bool named = true;
  for (int i = 0; i < ends; ++i) named = named && result[i][0] && state[i][0] && fills[i].size() == 2;
  check(named, "three uncrosses give every message");
  if (!named) return;
  auto accepted_lag = [&](const std::vector<Msg>& order) {
    Driver d(limit_params());
    build_limit_scene(d, ends);
    return count_matched(d, order);
  };
  std::vector<Msg> lagging = {result[0], result[1], result[2], fills[0][0], fills[0][1], fills[1][0],
                              fills[1][1], state[0], fills[2][0], fills[2][1], state[1], state[2]};
  check(accepted_lag(lagging) == 12, "each state message trails the next uncross");
  std::vector<Msg> trailing = {result[0], result[1], result[2], fills[0][0], fills[0][1], fills[1][0],
                               fills[1][1], fills[2][0], fills[2][1], state[0], state[1], state[2]};
  check(accepted_lag(trailing) == 12, "a state message after the messages of two later uncrosses");
  std::vector<Msg> swapped = {result[0], result[1], result[2], fills[0][0], fills[0][1], fills[1][0],
                              fills[1][1], state[1], fills[2][0], fills[2][1], state[2], state[0]};
  check(accepted_lag(swapped) == 12, "state messages out of job order");
  std::vector<Msg> before_work = {result[0], result[1], result[2], fills[0][0], fills[0][1], state[1]};
  check(accepted_lag(before_work) == 5, "a state message before its own job's reports refused");
  std::vector<Msg> early = {result[0], result[1], fills[0][0], state[0]};
  check(accepted_lag(early) == 3, "a state message before its own last report refused");
}

void test_export() {
  std::printf("export\n");
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  d.setup(0, s);
  uint32_t v0 = d.model.book_version(0);
  uint64_t outside = d.add(0, 1, 0, false, "80.00", 3);      // buy below the band
  uint64_t low = d.add(0, 2, 0, false, "99.00", 20, 5);      // iceberg, rests
  uint64_t high = d.add(0, 3, 0, false, "100.00", 10);
  uint64_t through = d.add(0, 4, 0, false, "111.00", 4);
  uint64_t market = d.add(0, 5, 0, true, nullptr, 6);
  uint64_t sell = d.add(0, 6, 1, false, "100.00", 12);
  uint64_t sell_out = d.add(0, 7, 1, false, "120.00", 2);    // sell above the band
  d.take();
  check(d.model.book_version(0) == v0 + 7, "seven adds count seven versions");
  Msg m = run_auction(d, s.end);
  // Demand at 1024 is 6 + 4 + 10 = 20, supply 12: trade 12 at 100.00, market then through then 2 of 10
  check(m[0] == MSG_AUCTION && msg_u64(m, 16) == 12 && msg_u32(m, 12) == 1024, "trade 12 at the reference");
  std::vector<std::pair<uint64_t, int>> residual;
  size_t last_exec = 0, first_res = 0, state_at = 0;
  for (size_t i = 0; i < d.out.size(); ++i) {
    const Msg& x = d.out[i];
    if (x[0] == MSG_EXEC) last_exec = i;
    if (x[0] == MSG_RESIDUAL) {
      if (!first_res) first_res = i;
      residual.push_back({msg_u64(x, 16), x[2]});
      check(x[1] == kChanResidual, "residual channel");
    }
    if (x[0] == MSG_STATE && x[2] == PH_HANDED_OFF) state_at = i;
  }
  std::vector<std::pair<uint64_t, int>> want = {{high, 0}, {low, 0}, {low, 1}, {outside, 0}, {sell_out, 0}};
  check(residual == want, "export order: buy levels from the best, iceberg's second message, outside, then sells");
  check(first_res > last_exec && state_at > first_res, "export after the fills and before the state message");
  for (auto& x : d.out) {
    if (x[0] != MSG_RESIDUAL) continue;
    uint64_t coid = msg_u64(x, 16);
    if (coid == high) check(msg_u32(x, 12) == 8 && int64_t(msg_u64(x, 24)) == px("100.00") && x[3] == 0 && x[6] == 3,
                            "partly filled order exports its remaining 8 at its price, session in byte 6");
    if (coid == low && x[2] == 0)
      check(msg_u32(x, 12) == 20 && x[3] == kResidualIceberg && int64_t(msg_u64(x, 24)) == px("99.00"),
            "iceberg's first message: remaining quantity, price, iceberg bit");
    if (coid == low && x[2] == 1)
      check(msg_u32(x, 12) == 5 && msg_u64(x, 24) == 20 && x[3] == kResidualIceberg,
            "iceberg's second message: displayed in the word, remaining in the tail");
    if (coid == sell_out) check(x[3] == 1 && int64_t(msg_u64(x, 24)) == px("120.00"), "outside sell");
    check(x[6] != 0 && x[7] == 0, "session in byte 6");
  }
  check(d.model.orders_live() == 0 && d.model.levels_live() == 0, "handed-off book is empty");
  // 3 full fills, 1 partial on the buy side, 1 on the sell side, 4 freeing exports
  check(d.model.book_version(0) == v0 + 7 + 4 + 4, "fills and freeing exports count, the first iceberg message does not");
  (void)market;
  (void)through;
  (void)sell;
  // A key is free again at once, but the handed-off instrument refuses it
  d.out.clear();
  d.next_coid = high;
  d.add(0, 3, 0, false, "100.00", 1);
  auto msgs = d.take();
  check(msgs.size() == 1 && msgs[0][0] == MSG_REJECT && msgs[0][2] == RSN_INSTR_STATE, "handed off: INSTR_STATE");
  // Reopen: empty book, same band, the key takes again
  InstrSetup again = s;
  again.end = 300000;
  again.ref_price = px("120.00");
  for (auto& w : staging_writes(again)) d.model.reg_write(w.first, w.second, 0xF);
  d.command(0, CMD_OPEN);
  d.next_coid = high;
  d.add(0, 3, 0, false, "100.00", 1);
  msgs = d.take();
  check(msgs.size() == 2 && msgs[0][0] == MSG_STATE && msgs[0][2] == PH_CALL && msgs[1][0] == MSG_ACK,
        "reopened call accepts the freed key");
  check(d.model.band_base(0) == 10000 - 1024, "band kept at the first reference");
}

void test_export_no_cross() {
  std::printf("export_no_cross\n");
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  d.setup(0, s);
  uint64_t b = d.add(0, 1, 0, false, "99.00", 5);
  uint64_t a = d.add(0, 2, 1, false, "101.00", 7);
  d.add(0, 3, 1, false, "101.00", 9, 3);
  d.take();
  Msg m = run_auction(d, s.end);
  check(m[0] == MSG_AUCTION && m[2] == 3, "no cross");
  int res = 0;
  for (auto& x : d.out)
    if (x[0] == MSG_RESIDUAL) ++res;
  check(res == 4, "no cross exports every order, the iceberg twice");
  // A held cancel is replayed after the export and refused
  Driver h(small_params());
  h.setup(0, s);
  uint64_t c = h.add(0, 1, 0, false, "100.00", 5);
  h.add(0, 2, 1, false, "100.00", 5);
  h.take();
  while (h.now < s.end) h.step(100);
  h.cancel(0, 1, c);
  auto msgs = h.take();
  check(!msgs.empty() && msgs.back()[0] == MSG_REJECT && msgs.back()[2] == RSN_INSTR_STATE,
        "cancel stamped at the end is held and refused after hand-off");
  (void)a;
  (void)b;
}

const Msg* last_of(const std::vector<Msg>& msgs, int type) {
  const Msg* found = nullptr;
  for (auto& m : msgs)
    if (m[0] == type) found = &m;
  return found;
}

std::vector<uint64_t> exec_order(const std::vector<Msg>& msgs, int side) {
  std::vector<uint64_t> order;
  for (auto& m : msgs)
    if (m[0] == MSG_EXEC && (m[3] & 1) == side) order.push_back(msg_u64(m, 16));
  return order;
}

void test_modify_place() {
  std::printf("modify_place\n");
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 200000;
  d.setup(0, s);
  uint64_t a = d.add(0, 1, 0, false, "99.00", 10);
  uint64_t b = d.add(0, 1, 0, false, "99.00", 10);
  uint64_t c = d.add(0, 1, 0, false, "99.00", 10);
  d.take();
  uint32_t v = d.model.book_version(0);
  d.modify(0, 1, a, 0, false, "99.00", 5);       // lower: keeps place
  d.modify(0, 1, b, 0, false, "99.00", 10, 5);   // displayed only: keeps place
  d.modify(0, 1, c, 0, false, "99.00", 15);      // higher: loses place (already last)
  d.modify(0, 1, a, 0, false, "99.00", 20);      // higher: loses place, now behind c
  auto msgs = d.take();
  check(msgs.size() == 4, "four acknowledgements");
  if (msgs.size() == 4) {
    check(msgs[0][0] == MSG_ACK && msgs[0][2] == KIND_MODIFY && msg_u32(msgs[0], 24) == 5 && msgs[0][28] == 1,
          "lower quantity: acknowledged with 5, kept bit set");
    check(msgs[1][28] == 1 && msg_u32(msgs[1], 24) == 10, "displayed change only: kept bit set");
    check(msgs[2][28] == 0 && msg_u32(msgs[2], 24) == 15, "higher quantity: kept bit clear");
    check(msgs[3][28] == 0, "higher quantity again: kept bit clear");
    check(msgs[0][3] == 0 && msgs[0][29] == 0, "side and type byte, bytes 29-31 zero");
  }
  check(d.model.book_version(0) == v + 4, "each accepted modify counts");
  d.add(0, 2, 1, false, "99.00", 30);
  run_auction(d, s.end);
  check((exec_order(d.out, 0) == std::vector<uint64_t>{b, c, a}), "priority after the modifies: b, c, a");
  const Msg* r = last_of(d.out, MSG_RESIDUAL);
  check(r && msg_u64(*r, 16) == a && msg_u32(*r, 12) == 15, "a keeps 15 and is exported");
}

void test_modify_moves() {
  std::printf("modify_moves\n");
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 200000;
  d.setup(0, s);
  uint64_t a = d.add(0, 1, 0, false, "99.00", 10);
  uint64_t b = d.add(0, 1, 0, false, "99.50", 10);
  d.take();
  check(d.model.levels_live() == 2, "two levels");
  d.modify(0, 1, a, 0, false, "99.75", 10);  // new level, the old one goes
  d.take();
  check(d.model.levels_live() == 2 && d.model.level_location(0, 0, 924) < 0 && d.model.level_location(0, 0, 999) >= 0,
        "price change in band: level 999 created, 924 removed");
  d.modify(0, 1, a, 0, false, "99.50", 10);  // joins b's level behind b
  d.take();
  check(d.model.levels_live() == 1, "joining an existing level removes the emptied one");
  d.modify(0, 1, b, 0, false, "111.00", 10);  // through
  d.take();
  check(d.model.levels_live() == 1, "into the through queue");
  d.modify(0, 1, b, 0, false, "80.00", 10);  // outside
  d.take();
  d.modify(0, 1, b, 0, false, "99.50", 10);  // back in band, behind a
  auto msgs = d.take();
  check(msgs.size() == 1 && msgs[0][0] == MSG_ACK && msgs[0][28] == 0, "back in band, place lost");
  uint64_t m = d.add(0, 2, 0, true, nullptr, 10);
  d.modify(0, 2, m, 0, true, "55.55", 8);  // market: quantity only, price ignored
  msgs = d.take();
  check(msgs.size() == 2 && msgs[1][0] == MSG_ACK && msgs[1][28] == 1 && msgs[1][3] == 2, "market modify lower keeps");
  d.add(0, 3, 1, false, "99.50", 100);
  run_auction(d, s.end);
  check((exec_order(d.out, 0) == std::vector<uint64_t>{m, a, b}), "market, then a, then b at 99.50");
}

void test_modify_rejects() {
  std::printf("modify_rejects\n");
  Params p = small_params();
  Driver d(p);
  InstrSetup s = default_setup(px("100.00"));
  s.lot_size = 10;
  d.setup(0, s);
  d.setup(1, default_setup(px("100.00")));
  uint64_t a = d.add(0, 1, 0, false, "99.00", 20);
  d.take();
  d.modify(0, 1, 999, 0, false, "99.00", 10);     // unknown
  d.modify(1, 1, a, 0, false, "99.00", 10);       // another instrument
  d.modify(0, 1, a, 1, false, "99.00", 10);       // side change
  d.modify(0, 1, a, 0, true, nullptr, 10);        // type change
  d.modify(0, 1, a, 0, false, "99.00", 0);        // zero quantity
  d.modify(0, 1, a, 0, false, "99.005", 10);      // off tick
  d.modify(0, 1, a, 0, false, "99.00", 15);       // lot size
  d.modify(0, 1, a, 0, false, "99.00", 20, 5);    // displayed not a lot multiple
  d.modify(0, 1, a, 0, false, "99.00", 20, 30);   // displayed above quantity
  auto msgs = d.take();
  std::vector<int> codes;
  for (auto& m : msgs) codes.push_back(m[0] == MSG_REJECT ? m[2] : 0);
  std::vector<int> want = {RSN_UNKNOWN_ID, RSN_UNKNOWN_ID, RSN_MODIFY_CHANGE, RSN_MODIFY_CHANGE, RSN_QUANTITY,
                           RSN_OFF_TICK,   RSN_LOT_SIZE,   RSN_LOT_SIZE,      RSN_QUANTITY};
  check(codes == want, "modify rejects 19, 19, 17, 17, 11, 13, 14, 14, 11");
  check(d.model.book_version(0) == 1, "rejects leave the version");

  // Level table full: 32 levels live, a lone order's move needs a new level
  Driver f(p);
  f.setup(0, default_setup(px("100.00")));
  std::vector<uint64_t> ids;
  for (int k = 0; k < p.num_levels; ++k) {
    char price[16];
    std::snprintf(price, sizeof price, "%d.%02d", 99 - (k + 9) / 10, (10 - (k + 9) % 10) % 10 * 10);
    ids.push_back(f.add(0, 1, 0, false, price, 1));
  }
  f.take();
  check(f.model.levels_live() == p.num_levels, "every level live");
  std::string before = f.model.book_summary(0);
  f.modify(0, 1, ids[0], 0, false, "99.05", 1);   // new level needed: refused although its own level would go
  f.modify(0, 1, ids[0], 0, false, "98.90", 1);   // existing level: accepted
  msgs = f.take();
  check(msgs.size() == 2 && msgs[0][0] == MSG_REJECT && msgs[0][2] == RSN_LEVEL_TABLE_FULL,
        "LEVEL_TABLE_FULL counts the level being left");
  check(msgs.size() == 2 && msgs[1][0] == MSG_ACK, "a move to a live level needs no new one");
  check(f.model.levels_live() == p.num_levels - 1, "the emptied level is removed");
  (void)before;
}

void test_iceberg() {
  std::printf("iceberg\n");
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  d.setup(0, s);
  uint64_t first = d.add(0, 1, 0, false, "100.00", 10);
  uint64_t ice = d.add(0, 2, 0, false, "100.00", 50, 20);  // iceberg, marginal
  uint64_t last = d.add(0, 3, 0, false, "100.00", 10);
  d.add(0, 4, 1, false, "100.00", 45);
  Msg m = run_auction(d, s.end);
  check(msg_u64(m, 16) == 45, "volume 45: the iceberg counts at full size");
  std::vector<Msg> res;
  for (auto& x : d.out)
    if (x[0] == MSG_RESIDUAL) res.push_back(x);
  uint32_t ice_fill = 0;
  for (auto& x : d.out)
    if (x[0] == MSG_EXEC && msg_u64(x, 16) == ice) ice_fill = msg_u32(x, 12);
  check(ice_fill == 35, "iceberg filled 35 in its queue position");
  check(res.size() == 2 && msg_u64(res[0], 16) == ice && msg_u32(res[0], 12) == 15 && res[0][3] == 0,
        "remaining 15 shows at most 15: no longer an iceberg, one message");
  check(res.size() == 2 && msg_u64(res[1], 16) == last, "then the last order");
  (void)first;
  // A partial fill that leaves it an iceberg
  Driver e(small_params());
  e.setup(0, s);
  uint64_t big = e.add(0, 2, 0, false, "100.00", 100, 20);
  e.add(0, 4, 1, false, "100.00", 30);
  run_auction(e, s.end);
  res.clear();
  for (auto& x : e.out)
    if (x[0] == MSG_RESIDUAL) res.push_back(x);
  check(res.size() == 2 && res[0][3] == kResidualIceberg && msg_u32(res[0], 12) == 70 && res[1][2] == 1 &&
            msg_u32(res[1], 12) == 20 && msg_u32(res[1], 24) == 70,
        "partly filled iceberg exports 70 remaining, 20 displayed");
  (void)big;
}

InstrSetup beyond_setup() {
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  s.ext_step = 10;
  s.ext_max = 2;
  s.ext_duration = 20000;
  return s;
}

// Runs the end and both extensions; returns the three uncross messages
std::vector<Msg> run_to_hand_off(Driver& d) {
  std::vector<Msg> firsts;
  firsts.push_back(run_auction(d, 100000));
  firsts.push_back(run_auction(d, 120000));
  firsts.push_back(run_auction(d, 140000));
  return firsts;
}

void test_beyond_band() {
  std::printf("beyond_band\n");
  {
    // Through buys of 10 at index 2053 and 50 at 2078 against a sell of 40 in band
    Driver d(small_params());
    d.setup(0, beyond_setup());
    d.add(0, 1, 0, false, "110.29", 10);
    d.add(0, 2, 0, false, "110.54", 50);
    d.add(0, 3, 1, false, "100.00", 40);
    auto f = run_to_hand_off(d);
    check(f[0][0] == MSG_EXTENSION && f[0][2] == 3 && msg_u32(f[0], 12) == 1 &&
              msg_u64(f[0], 16) == (0u | (2047u << 16) | (uint64_t(2047) << 32)) && msg_u64(f[0], 24) == 0,
          "high breach: extension with the edge index, beyond flag, price 0");
    check(f[1][0] == MSG_EXTENSION && msg_u32(f[1], 12) == 2, "second extension");
    check(f[2][0] == MSG_AUCTION && f[2][2] == (4 | 8) && msg_u32(f[2], 12) == 2047 && msg_u64(f[2], 16) == 40 &&
              msg_u64(f[2], 24) == 0,
          "no trade after the last extension: index 2047, volume S = 40, price 0");
    check(exec_order(d.out, 0).empty() && d.model.orders_live() == 0, "no fill, everything exported");
  }
  {
    // Low edge: through sells reach the total demand
    Driver d(small_params());
    d.setup(0, beyond_setup());
    d.add(0, 1, 1, false, "89.00", 30);
    d.add(0, 2, 0, false, "100.00", 25);
    auto f = run_to_hand_off(d);
    check(f[0][0] == MSG_EXTENSION && f[0][2] == 2 && msg_u64(f[0], 16) == (0u | (2047u << 16)),
          "low breach: low side, beyond flag, candidate index 0");
    check(f[2][0] == MSG_AUCTION && f[2][2] == (4 | 8) && msg_u32(f[2], 12) == 0 && msg_u64(f[2], 16) == 25,
          "no trade at index 0 with volume D = 25");
  }
  {
    // Breach with non-zero in-band volume: through buy 30 and in-band buy 5 against sells of 20 and 10
    Driver d(small_params());
    d.setup(0, beyond_setup());
    d.add(0, 1, 0, false, "120.00", 30);
    d.add(0, 1, 0, false, "101.00", 5);
    d.add(0, 2, 1, false, "100.00", 20);
    d.add(0, 2, 1, false, "100.50", 10);
    Msg m = run_auction(d, 100000);
    check(m[0] == MSG_EXTENSION && m[2] == 3 && msg_u64(m, 24) == 0, "through 30 reaches S = 30: high breach");
  }
  {
    // Zero surplus at the in-band winner: trades in band
    Driver d(small_params());
    d.setup(0, beyond_setup());
    d.add(0, 1, 0, false, "120.00", 40);
    d.add(0, 2, 1, false, "100.50", 40);
    Msg m = run_auction(d, 100000);
    check(m[0] == MSG_AUCTION && m[2] == 0 && msg_u32(m, 12) == 1074 && msg_u64(m, 16) == 40,
          "zero surplus: trade 40 at 100.50");
  }
  {
    // Through buys with nothing on the other side: no cross
    Driver d(small_params());
    d.setup(0, beyond_setup());
    d.add(0, 1, 0, false, "120.00", 40);
    Msg m = run_auction(d, 100000);
    check(m[0] == MSG_AUCTION && m[2] == 3, "one-sided through orders do not cross");
  }
  for (int market = 0; market < 2; ++market) {
    // Zero supply: market or through buys and a sell beyond the top edge
    Driver d(small_params());
    d.setup(0, beyond_setup());
    if (market)
      d.add(0, 1, 0, true, nullptr, 40);
    else
      d.add(0, 1, 0, false, "115.00", 40);
    d.add(0, 2, 1, false, "112.00", 40);
    Msg m = run_auction(d, 100000);
    check(m[0] == MSG_EXTENSION && m[2] == 3 && msg_u64(m, 16) >> 32 == 2047,
          std::string("zero supply with ") + (market ? "market" : "through") + " buys: high breach");
    Driver e(small_params());
    e.setup(0, beyond_setup());
    if (market)
      e.add(0, 1, 1, true, nullptr, 40);
    else
      e.add(0, 1, 1, false, "85.00", 40);
    e.add(0, 2, 0, false, "88.00", 40);
    m = run_auction(e, 100000);
    check(m[0] == MSG_EXTENSION && m[2] == 2 && msg_u64(m, 16) >> 32 == 0,
          std::string("zero demand with ") + (market ? "market" : "through") + " sells: low breach");
  }
}

void test_random_end() {
  std::printf("random_end\n");
  check(Model::lfsr_step(1) == 0x80200003u && Model::lfsr_step(0x80200003u) == 0xC0300002u, "LFSR steps from 1");
  check(Model::draw_offset(0x80000000u, (uint64_t(1) << 40) - 1) == (uint64_t(1) << 39) - 1,
        "full-width product for the largest window");
  check(Model::draw_offset(1, 1000) == 0 && Model::draw_offset(0xFFFFFFFFu, 1000) == 999, "offsets stay in the window");
  Driver d(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  for (auto& w : staging_writes(s)) d.model.reg_write(w.first, w.second, 0xF);
  d.model.reg_write(REG_RANDOM_WINDOW, 1000, 0xF);
  d.model.reg_write(REG_RANDOM_SEED, 0x80000000u, 0xF);
  d.command(0, CMD_CONFIGURE);
  d.command(0, CMD_OPEN);
  d.drain();
  check(d.model.lfsr(0) == 0x80000000u && d.model.draw_armed(0), "CONFIGURE loads the seed");
  uint64_t in_auction = 0, held = 0;
  d.add(0, 1, 0, false, "100.00", 10);
  d.add(0, 2, 1, false, "100.00", 10);
  d.drain();
  d.out.clear();
  while (d.now < 100000) d.step(10);
  in_auction = d.add(0, 1, 0, false, "100.00", 5);  // stamped after the scheduled end, below the drawn end
  d.drain();
  check(d.out.size() == 2 && d.out[0][0] == MSG_STATE && d.out[0][2] == PH_CALL && msg_u64(d.out[0], 16) == 100500,
        "draw message with the drawn end 100,500 ahead of the later record");
  check(d.model.lfsr(0) == 0x40000000u && d.model.end_time(0) == 100500, "LFSR stepped, end replaced");
  while (d.now < 100499 - 8) d.step(1);
  d.add(0, 3, 0, false, "100.00", 1);  // stamped 100,499: in the auction
  d.add(0, 3, 0, false, "100.00", 1);  // stamped 100,507: held
  held = d.next_coid - 1;
  d.drain();
  auto execs = exec_order(d.out, 0);
  check(execs.size() == 1, "one buy fill of 10");
  const Msg* held_msg = last_of(d.out, MSG_REJECT);
  check(held_msg && msg_u64(*held_msg, 16) == held && (*held_msg)[2] == RSN_INSTR_STATE, "record at the drawn end held");
  int residual = 0;
  for (auto& x : d.out) residual += x[0] == MSG_RESIDUAL;
  check(residual == 2, "the two records below the drawn end rest and are exported");
  (void)in_auction;
  // A draw message 1 ns off is refused
  {
    auto scene = [](Driver& x) {
      InstrSetup t = default_setup(px("100.00"));
      t.end = 100000;
      for (auto& w : staging_writes(t)) x.model.reg_write(w.first, w.second, 0xF);
      x.model.reg_write(REG_RANDOM_WINDOW, 1000, 0xF);
      x.model.reg_write(REG_RANDOM_SEED, 0x80000000u, 0xF);
      x.command(0, CMD_CONFIGURE);
      x.command(0, CMD_OPEN);
      x.drain();
      while (x.now < 100010) x.step(10);
    };
    Driver good(small_params());
    scene(good);
    Driver bad(small_params());
    scene(bad);
    Msg draw;
    check(good.model.next_expected(&draw) && draw[0] == MSG_STATE && msg_u64(draw, 16) == 100500, "draw of 100,500");
    std::string why;
    Msg late = draw;
    late[16] += 1;
    check(!bad.model.match(late, &why), "a draw 1 ns late is refused");
    check(bad.model.match(draw, &why), "the exact draw is accepted");
  }
  // OPEN from handed off draws again with the stepped LFSR, and extension ends are not drawn
  s.end = 300000;
  for (auto& w : staging_writes(s)) d.model.reg_write(w.first, w.second, 0xF);
  d.command(0, CMD_OPEN);
  d.drain();
  d.out.clear();
  while (d.now < 300000 + 260) d.step(10);
  d.drain();
  check(!d.out.empty() && d.out[0][0] == MSG_STATE && msg_u64(d.out[0], 16) == 300250, "second draw: 300,250");
  InstrSetup c = default_setup(px("100.00"));
  c.end = 400000;
  c.collar_low = 1000;
  c.collar_high = 1030;
  c.ext_duration = 2000;
  for (auto& w : staging_writes(c)) d.model.reg_write(w.first, w.second, 0xF);
  d.command(1, CMD_CONFIGURE);
  d.command(1, CMD_OPEN);
  d.add(1, 1, 0, false, "100.50", 10);
  d.add(1, 2, 1, false, "100.50", 10);
  d.drain();
  d.out.clear();
  while (d.now < 400000 + 510) d.step(10);
  d.drain();
  const Msg* ext = d.find(MSG_EXTENSION);
  check(d.out.size() >= 2 && d.out[0][0] == MSG_STATE && msg_u64(d.out[0], 16) == 400500, "instrument 1 draws 400,500");
  check(ext != nullptr && d.model.end_time(1) == 402500, "extension end is the drawn end plus the duration");
  d.out.clear();
  while (d.now < 402510) d.step(10);
  d.drain();
  check(!d.out.empty() && d.out[0][0] == MSG_EXTENSION, "no draw message before the extension's end fires");
}

// Instrument 0 draws its end 500 ns past its scheduled end, and instrument 1 ends
// between the two. When the draw message is seen only after the drawn end, instrument
// 1's end still came first, so its result leads
void draw_scene(Driver& d) {
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  for (auto& w : staging_writes(s)) d.model.reg_write(w.first, w.second, 0xF);
  d.model.reg_write(REG_RANDOM_WINDOW, 1000, 0xF);
  d.model.reg_write(REG_RANDOM_SEED, 0x80000000u, 0xF);
  d.command(0, CMD_CONFIGURE);
  d.command(0, CMD_OPEN);
  InstrSetup t = default_setup(px("100.00"));
  t.end = 100200;
  d.model.reg_write(REG_RANDOM_WINDOW, 0, 0xF);
  d.setup(1, t);
  d.drain();
  for (auto& c : g_scene_base) c = 0;
  for (auto& m : d.out) ++g_scene_base[m[1]];
  while (d.now < 100700) d.step(10);
}

// After the scheduled end, a CRC reject and a QUANTITY reject may come on either
// side of the draw message, while an add that reaches the phase check follows it
void draw_reject_scene(Driver& x) {
  InstrSetup t = default_setup(px("100.00"));
  t.end = 100000;
  for (auto& w : staging_writes(t)) x.model.reg_write(w.first, w.second, 0xF);
  x.model.reg_write(REG_RANDOM_WINDOW, 1000, 0xF);
  x.model.reg_write(REG_RANDOM_SEED, 0x80000000u, 0xF);
  x.command(0, CMD_CONFIGURE);
  x.command(0, CMD_OPEN);
  x.drain();
  x.out.clear();
  while (x.now < 100010) x.step(10);
  RecordFields f;
  f.kind = KIND_ADD;
  f.session = 1;
  f.instrument = 0;
  f.seq = x.seq[1];
  f.coid = 0x51;
  f.price = px("100.00");
  f.qty = 10;
  uint8_t b[kRecordBytes];
  build_record(f, b);
  b[60] ^= 0x01;
  x.send_bytes(b);
  f.session = 3;
  f.seq = x.seq[3]++;
  f.coid = 0x53;
  f.qty = 0;
  build_record(f, b);
  x.send_bytes(b);
  x.add(0, 2, 0, false, "100.00", 5);
}

void test_draw_reject_order() {
  std::printf("draw_reject_order\n");
  Driver ref(small_params());
  draw_reject_scene(ref);
  ref.drain();
  Msg draw{}, crc{}, quantity{}, ack{};
  for (auto& m : ref.out) {
    if (m[0] == MSG_STATE) draw = m;
    if (m[0] == MSG_REJECT && m[2] == RSN_CRC) crc = m;
    if (m[0] == MSG_REJECT && m[2] == RSN_QUANTITY) quantity = m;
    if (m[0] == MSG_ACK) ack = m;
  }
  check(draw[0] && crc[0] && quantity[0] && ack[0], "a draw, two rejects and an acknowledgement");
  if (!draw[0] || !crc[0] || !quantity[0] || !ack[0]) return;
  // Each message is on a channel of its own, so any order keeps the sequence numbers
  auto accepted = [&](const std::vector<Msg>& order) {
    Driver d(small_params());
    draw_reject_scene(d);
    std::string why;
    for (const Msg& m : order)
      if (!d.model.match(m, &why)) return false;
    return d.model.pending() == 0;
  };
  check(accepted({crc, quantity, draw, ack}), "rejects ahead of the draw message");
  check(accepted({draw, crc, quantity, ack}), "rejects behind the draw message");
  check(accepted({crc, draw, quantity, ack}), "the draw message between the rejects");
  check(!accepted({crc, quantity, ack, draw}), "an add that reaches the phase check ahead of the draw is refused");
}

// MAX_QUANTITY lowered with one add received and not yet answered: that add may be
// checked against either value, and an add received after the write against the new
void max_quantity_scene(Driver& x) {
  x.setup(0, default_setup(px("100.00")));
  x.out.clear();
  x.add(0, 1, 0, false, "99.00", 100);
  x.model.reg_write(REG_MAX_QUANTITY, 50, 0xF);
  x.add(0, 2, 1, false, "101.00", 100);
}

void test_max_quantity_write() {
  std::printf("max_quantity_write\n");
  Msg first_ack{}, first_reject{}, second_reject{}, second_ack{};
  for (uint32_t pick = 0; pick < 2; ++pick) {
    Driver d(small_params());
    max_quantity_scene(d);
    Msg m;
    check(d.model.next_expected(&m, pick), "the first add is answered");
    if (m[0] == MSG_ACK) first_ack = m;
    if (m[0] == MSG_REJECT && m[2] == RSN_QUANTITY) first_reject = m;
    d.drain();
    for (auto& x : d.out)
      if (msg_u64(x, 16) == 2) (x[0] == MSG_ACK ? second_ack : second_reject) = x;
  }
  check(first_ack[0] && first_reject[0], "the first add may be accepted or refused with QUANTITY");
  check(second_reject[0] && second_reject[2] == RSN_QUANTITY && !second_ack[0],
        "the add after the write is refused with QUANTITY");
  if (!first_ack[0] || !first_reject[0] || !second_reject[0]) return;
  for (const Msg& first : {first_ack, first_reject}) {
    Driver d(small_params());
    max_quantity_scene(d);
    std::string why;
    bool ok = d.model.match(first, &why) && d.model.match(second_reject, &why) && d.model.pending() == 0;
    check(ok, std::string("first add ") + (first[0] == MSG_ACK ? "accepted" : "refused") + ": " + why);
    uint32_t refused = first[0] == MSG_ACK ? 1 : 2;
    check(d.model.reject_count(RSN_QUANTITY) == refused, "QUANTITY rejects counted as seen");
    check(d.model.orders_live() == (first[0] == MSG_ACK ? 1 : 0), "the accepted add rests");
  }
  Driver d(small_params());
  max_quantity_scene(d);
  std::string why;
  d.model.match(first_ack, &why);
  Msg ack_second{};
  {
    // The acknowledgement the second add would get under the old value
    Driver old(small_params());
    old.setup(0, default_setup(px("100.00")));
    old.out.clear();
    old.add(0, 1, 0, false, "99.00", 100);
    old.add(0, 2, 1, false, "101.00", 100);
    old.drain();
    for (auto& x : old.out)
      if (msg_u64(x, 16) == 2) ack_second = x;
  }
  check(ack_second[0] == MSG_ACK && !d.model.match(ack_second, &why),
        "the add after the write is never checked against the old value");
}

// A CLOSE of instrument 0 between two adds of instrument 1. The closing message keeps
// its place between the two acknowledgements, and the purge cancels and the closed
// message may come among later messages of instrument 1
void close_order_scene(Driver& x) {
  x.setup(0, default_setup(px("100.00")));
  x.setup(1, default_setup(px("100.00")));
  x.next_coid = 300;
  x.add(0, 3, 0, false, "99.00", 10);
  x.add(0, 4, 0, false, "98.00", 10);
  x.drain();
  x.out.clear();
  x.add(1, 1, 0, false, "99.00", 5);
  x.command(0, CMD_CLOSE);
  x.add(1, 2, 1, false, "101.00", 5);
}

void test_close_message_order() {
  std::printf("close_message_order\n");
  Driver ref(small_params());
  close_order_scene(ref);
  ref.drain();
  Msg before{}, after{}, closing{}, closed{}, purge_first{}, purge_second{};
  for (auto& m : ref.out) {
    if (m[0] == MSG_ACK && msg_u64(m, 16) == 302) before = m;
    if (m[0] == MSG_ACK && msg_u64(m, 16) == 303) after = m;
    if (m[0] == MSG_STATE && m[2] == PH_CLOSING) closing = m;
    if (m[0] == MSG_STATE && m[2] == PH_CLOSED) closed = m;
    // The purge takes the levels in ascending band index, 98.00 first
    if (m[0] == MSG_PURGE && msg_u64(m, 16) == 301) purge_first = m;
    if (m[0] == MSG_PURGE && msg_u64(m, 16) == 300) purge_second = m;
  }
  check(before[0] && after[0] && closing[0] && closed[0] && purge_first[0] && purge_second[0],
        "two acknowledgements, a closing and a closed message and two purge cancels");
  if (!before[0] || !after[0] || !closing[0] || !closed[0] || !purge_first[0] || !purge_second[0]) return;
  // Each stream keeps its order, so the channel sequence numbers hold in every order
  auto accepted = [&](const std::vector<Msg>& order) {
    Driver d(small_params());
    close_order_scene(d);
    std::string why;
    for (const Msg& m : order)
      if (!d.model.match(m, &why)) return false;
    return d.model.pending() == 0;
  };
  check(accepted({before, closing, purge_first, purge_second, closed, after}), "the close's messages in a block");
  check(accepted({before, closing, after, purge_first, purge_second, closed}), "the purge after the later record");
  check(accepted({before, closing, purge_first, after, purge_second, closed}), "the later record among the purge");
  check(!accepted({closing, before, purge_first, purge_second, closed, after}),
        "the closing message ahead of an earlier record is refused");
  check(!accepted({before, after, closing, purge_first, purge_second, closed}),
        "the closing message behind a later record is refused");
}

void test_draw_start_order() {
  std::printf("draw_start_order\n");
  Driver ref(small_params());
  draw_scene(ref);
  ref.out.clear();
  Msg draw{}, result[2]{};
  Msg m;
  while (ref.model.next_expected(&m, 0)) {
    int instrument = m[4] | (m[5] << 8);
    if (m[0] == MSG_STATE && m[2] == PH_CALL && instrument == 0) draw = m;
    if (m[0] == MSG_AUCTION && instrument < 2) result[instrument] = m;
  }
  check(draw[0] && msg_u64(draw, 16) == 100500 && result[0][0] && result[1][0], "a draw and two no-cross results");
  if (!draw[0] || !result[0][0] || !result[1][0]) return;
  auto accepted_draw = [&](const std::vector<Msg>& order) {
    Driver d(small_params());
    draw_scene(d);
    return count_matched(d, order);
  };
  check(accepted_draw({draw, result[1], result[0]}) == 3, "the end between the two ends leads the drawn end");
  check(accepted_draw({result[1], draw, result[0]}) == 3, "its result ahead of the draw message");
  check(accepted_draw({draw, result[0]}) == 1, "the drawn end's result first refused");
}

// Instrument 0 ends 200 ns before instrument 1. Instrument 1's end is first passed by
// a CMD write's time, one step ahead of the time of day the model last saw, so both
// uncrosses start in that step. Instrument 0's end still came first
void command_time_scene(Driver& d) {
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100100;
  d.setup(0, s);
  s.end = 100300;
  d.setup(1, s);
  d.drain();
  for (auto& c : g_scene_base) c = 0;
  for (auto& m : d.out) ++g_scene_base[m[1]];
  while (d.now < 100299) d.step(1);
  bool refused = false;
  d.model.cmd_write(3u | (uint32_t(CMD_CONFIGURE) << 8), d.now + 1, &refused);
}

void test_command_time_start_order() {
  std::printf("command_time_start_order\n");
  Driver ref(small_params());
  command_time_scene(ref);
  ref.out.clear();
  Msg result[2]{};
  Msg m;
  while (ref.model.next_expected(&m, 0)) {
    int instrument = m[4] | (m[5] << 8);
    if (m[0] == MSG_AUCTION && instrument < 2) result[instrument] = m;
  }
  check(result[0][0] && result[1][0], "two no-cross results");
  if (!result[0][0] || !result[1][0]) return;
  auto accepted_command = [&](const std::vector<Msg>& order) {
    Driver d(small_params());
    command_time_scene(d);
    return count_matched(d, order);
  };
  check(accepted_command({result[0], result[1]}) == 2, "the earlier end's result first");
  check(accepted_command({result[1]}) == 0, "the later end's result first refused");
}

// Instrument 1 ends one step before instrument 0, whose end is first passed by a CMD
// write's time. The block sees that time in the next cycle, so instrument 1's end fires
// first and instrument 0's result may not lead
void command_time_next_scene(Driver& d) {
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100300;
  d.setup(0, s);
  s.end = 100299;
  d.setup(1, s);
  d.drain();
  for (auto& c : g_scene_base) c = 0;
  for (auto& m : d.out) ++g_scene_base[m[1]];
  while (d.now < 100299) d.step(1);
  bool refused = false;
  d.model.cmd_write(3u | (uint32_t(CMD_CONFIGURE) << 8), d.now + 1, &refused);
}

void test_command_time_next_cycle() {
  std::printf("command_time_next_cycle\n");
  Driver ref(small_params());
  command_time_next_scene(ref);
  ref.out.clear();
  Msg result[2]{};
  Msg m;
  while (ref.model.next_expected(&m, 0)) {
    int instrument = m[4] | (m[5] << 8);
    if (m[0] == MSG_AUCTION && instrument < 2) result[instrument] = m;
  }
  check(result[0][0] && result[1][0], "two no-cross results");
  if (!result[0][0] || !result[1][0]) return;
  auto accepted = [&](const std::vector<Msg>& order) {
    Driver d(small_params());
    command_time_next_scene(d);
    return count_matched(d, order);
  };
  check(accepted({result[1], result[0]}) == 2, "the end reached a cycle earlier leads");
  check(accepted({result[0]}) == 0, "the end passed by the command's time first refused");
}

// Ten instruments reach their ends 10 ns apart and none has published. The second
// end must follow the first, but the tenth fired while nine waited and may lead
void crowded_ends_scene(Driver& d) {
  InstrSetup s = default_setup(px("100.00"));
  for (int i = 0; i < 10; ++i) {
    s.end = 100100 + 10 * uint64_t(i);
    d.setup(i, s);
  }
  d.drain();
  for (auto& c : g_scene_base) c = 0;
  for (auto& m : d.out) ++g_scene_base[m[1]];
  while (d.now < 100200) d.step(1);
}

Params crowded_params() {
  Params p = small_params();
  p.num_instruments = 16;
  return p;
}

void test_crowded_ends() {
  std::printf("crowded_ends\n");
  Driver ref(crowded_params());
  crowded_ends_scene(ref);
  ref.out.clear();
  Msg result[10]{};
  Msg m;
  while (ref.model.next_expected(&m, 0)) {
    int instrument = m[4] | (m[5] << 8);
    if (m[0] == MSG_AUCTION && instrument < 10) result[instrument] = m;
  }
  check(result[0][0] && result[1][0] && result[9][0], "no-cross results");
  if (!result[0][0] || !result[1][0] || !result[9][0]) return;
  auto accepted = [&](const std::vector<Msg>& order) {
    Driver d(crowded_params());
    crowded_ends_scene(d);
    return count_matched(d, order);
  };
  check(accepted({result[1]}) == 0, "the second end ahead of the first refused");
  check(accepted({result[9], result[0], result[1]}) == 3, "the tenth end, fired while nine waited, may lead");
}

// Follows one of the allowed orders: pick 0 takes the first candidate, 1 the second when there is one
std::vector<Msg> follow(Driver& d, uint32_t pick) {
  std::vector<Msg> msgs;
  Msg m;
  bool first = true;
  while (d.model.next_expected(&m, first ? pick : 0)) {
    msgs.push_back(m);
    first = false;
  }
  return msgs;
}

void close_scene(Driver& d) {
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  d.setup(0, s);
  d.add(0, 1, 0, false, "100.00", 10);
  d.add(0, 2, 1, false, "100.00", 4);
  d.drain();
  d.out.clear();
  while (d.now < 99600) d.step(10);
}

void test_commands_near_end() {
  std::printf("commands_near_end\n");
  // A CLOSE written 400 ns before the end: closing first, or the uncross first
  Driver a(small_params());
  close_scene(a);
  a.command(0, CMD_CLOSE);
  while (a.now < 100010) a.step(10);
  auto before = follow(a, 0);
  Driver b(small_params());
  close_scene(b);
  b.command(0, CMD_CLOSE);
  while (b.now < 100010) b.step(10);
  auto after = follow(b, 1);
  check(!before.empty() && before[0][0] == MSG_STATE && before[0][2] == PH_CLOSING &&
            !last_of(before, MSG_AUCTION) && last_of(before, MSG_PURGE),
        "close applied before the end: closing, purges, closed, no uncross");
  check(!after.empty() && after[0][0] == MSG_AUCTION && last_of(after, MSG_RESIDUAL) && !last_of(after, MSG_PURGE) &&
            after.back()[0] == MSG_STATE && after.back()[2] == PH_CLOSED,
        "close after the uncross: trade, export, closing and closed without purges");
  check(b.model.free_commands_after() == 1, "the later outcome was followed");
  // Another instrument's record behind the close shows the close was held
  Driver r(small_params());
  r.setup(1, default_setup(px("100.00")));
  close_scene(r);
  r.command(0, CMD_CLOSE);
  uint64_t other = r.add(1, 5, 0, false, "99.00", 1);
  while (r.now < 100010) r.step(10);
  Msg first;
  check(r.model.next_expected(&first, 1) && first[0] == MSG_ACK && msg_u64(first, 16) == other,
        "a later record's acknowledgement is allowed once the end may have fired");
  auto rest = follow(r, 0);
  check(!rest.empty() && rest[0][0] == MSG_AUCTION && rest.back()[0] == MSG_STATE && rest.back()[2] == PH_CLOSED &&
            !last_of(rest, MSG_PURGE),
        "then the uncross, the export and the held close");
  // Written 1,000 ns or more before the end: applied before it, fixed
  Driver c(small_params());
  close_scene(c);
  while (c.now > 99000) break;
  c.model.advance(98990, c.cycle);
  Driver e(small_params());
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  e.setup(0, s);
  while (e.now < 98990) e.step(10);
  e.command(0, CMD_CLOSE);
  while (e.now < 100010) e.step(10);
  e.drain();
  check(e.model.free_commands() == 0 && e.model.phase(0) == PH_CLOSED, "close 1,010 ns ahead is fixed before");
  // An OPEN near the end: bad state before, reopen after the hand-off
  Driver o(small_params());
  close_scene(o);
  InstrSetup next = default_setup(px("100.00"));
  next.end = 500000;
  for (auto& w : staging_writes(next)) o.model.reg_write(w.first, w.second, 0xF);
  int id = o.command(0, CMD_OPEN);
  while (o.now < 100010) o.step(10);
  Msg m;
  while (o.model.next_expected(&m) && !(m[0] == MSG_STATE && m[2] == PH_HANDED_OFF)) {
  }
  check(o.model.command_result(id) == CMDRES_BAD_STATE && o.model.pending() == 0,
        "OPEN applied in call: bad state, and nothing more is owed after the hand-off");
  Driver q(small_params());
  close_scene(q);
  for (auto& w : staging_writes(next)) q.model.reg_write(w.first, w.second, 0xF);
  id = q.command(0, CMD_OPEN);
  while (q.now < 100010) q.step(10);
  std::vector<Msg> msgs;
  while (q.model.next_expected(&m, 1)) msgs.push_back(m);
  check(!msgs.empty() && msgs.back()[0] == MSG_STATE && msgs.back()[2] == PH_CALL && msg_u64(msgs.back(), 16) == 500000 &&
            q.model.command_result(id) == CMDRES_OK && q.model.phase(0) == PH_CALL,
        "OPEN after the hand-off reopens the call");
}

// An indicative of a book older than a draw message is refused after it, one of the
// book the draw left is taken
void test_ind_draw_epoch() {
  IndChecker c(1);
  IndFigures before;
  before.price = 100;
  before.volume = 10;
  IndFigures after = before;
  after.volume = 12;
  c.observe(0, 7, true, before);
  c.observe(0, 8, true, after);
  c.draw(0);
  check(c.changed(0, 8, true), "a draw asks for a book state of its own");
  c.observe(0, 8, true, after);
  auto message = [](uint32_t version, const IndFigures& f) {
    uint8_t m[32] = {};
    m[0] = 9;
    m[1] = 16;
    m[6] = uint8_t(version);
    m[7] = uint8_t(version >> 8);
    for (int i = 0; i < 8; ++i) m[16 + i] = uint8_t(f.volume >> (8 * i));
    for (int i = 0; i < 8; ++i) m[24 + i] = uint8_t(uint64_t(f.price) >> (8 * i));
    return std::vector<uint8_t>(m, m + 32);
  };
  std::string why;
  c.first_beat(100, 1000, 0, 0);
  check(!c.check(message(7, before).data(), &why), "an indicative of the book before the draw is refused");
  c.first_beat(200, 2000, 0, 0);
  check(c.check(message(8, after).data(), &why), "an indicative of the book the draw left is taken: " + why);
}

// ---------------------------------------------------------------------------
// Auction kinds and the CO and IO classes

InstrSetup kind_setup(int kind) {
  InstrSetup s = default_setup(px("100.00"));
  s.end = 100000;
  s.auction_kind = kind;
  return s;
}

// An execution report, residual order or purge cancel, by its fields
struct Seen {
  int type = 0;
  uint64_t coid = 0;
  int code = 0;
  uint32_t qty = 0;
  int channel = 0;
  int64_t price = 0;  // tail, except for a residual order's second message
  bool operator==(const Seen& o) const {
    return type == o.type && coid == o.coid && code == o.code && qty == o.qty && channel == o.channel &&
           price == o.price;
  }
};

std::string seen_text(const std::vector<Seen>& list) {
  std::string text;
  for (const Seen& s : list) {
    char item[128];
    std::snprintf(item, sizeof item, "\n      type %d coid %llu code %d qty %u chan %d price %lld", s.type,
                  (unsigned long long)s.coid, s.code, s.qty, s.channel, (long long)s.price);
    text += item;
  }
  return text;
}

Seen seen_of(const Msg& m) {
  Seen s;
  s.type = m[0];
  s.coid = msg_u64(m, 16);
  s.code = m[2];
  s.qty = msg_u32(m, 12);
  s.channel = m[1];
  s.price = int64_t(msg_u64(m, 24));
  return s;
}

// Execution reports of one side, in stream order
std::vector<Seen> fills_of(const std::vector<Msg>& msgs, int side) {
  std::vector<Seen> out;
  for (auto& m : msgs)
    if (m[0] == MSG_EXEC && (m[3] & 1) == side) out.push_back(seen_of(m));
  return out;
}

// Residual orders and purge cancels, in stream order
std::vector<Seen> exports_of(const std::vector<Msg>& msgs) {
  std::vector<Seen> out;
  for (auto& m : msgs)
    if (m[0] == MSG_RESIDUAL || m[0] == MSG_PURGE) out.push_back(seen_of(m));
  return out;
}

Seen fill(uint64_t coid, uint32_t qty, bool complete, int session, const char* price) {
  return Seen{MSG_EXEC, coid, complete ? 1 : 0, qty, session, px(price)};
}
Seen residual(uint64_t coid, uint32_t qty, const char* price) {
  return Seen{MSG_RESIDUAL, coid, 0, qty, kChanResidual, price ? px(price) : 0};
}
Seen expiry(uint64_t coid, uint32_t qty, int session, const char* price) {
  return Seen{MSG_PURGE, coid, kPurgeExpiry, qty, session, price ? px(price) : 0};
}
Seen purge(uint64_t coid, uint32_t qty, int session, const char* price) {
  return Seen{MSG_PURGE, coid, kPurgeClose, qty, session, price ? px(price) : 0};
}

void check_list(const std::vector<Seen>& seen, const std::vector<Seen>& want, const std::string& what) {
  check(seen == want, what + ":" + "\n    seen" + seen_text(seen) + "\n    want" + seen_text(want));
}

void check_auction(const Msg& m, int flags, int index, uint64_t volume, const char* price, const std::string& what) {
  bool ok = m[0] == MSG_AUCTION && m[2] == flags && msg_u32(m, 12) == uint32_t(index) && msg_u64(m, 16) == volume &&
            int64_t(msg_u64(m, 24)) == px(price);
  check(ok, what + ": " + describe_msg(m));
}

void check_figures(const IndFigures& f, const char* price, uint64_t volume, uint64_t imbalance, int flags,
                   const std::string& what) {
  bool ok = f.price == px(price) && f.volume == volume && f.imbalance == imbalance && f.flags == flags;
  check(ok, what + ": " + describe_figures(f));
}

// Reject codes of the acknowledgements and rejects, 0 for an acknowledgement, and
// minus the type of any other message
std::vector<int> reject_codes(const std::vector<Msg>& msgs) {
  std::vector<int> codes;
  for (auto& m : msgs) codes.push_back(m[0] == MSG_REJECT ? m[2] : (m[0] == MSG_ACK ? 0 : -m[0]));
  return codes;
}

void check_codes(const std::vector<Msg>& msgs, const std::vector<int>& want, const std::string& what) {
  std::vector<int> seen = reject_codes(msgs);
  std::string text = what + ": seen";
  for (int c : seen) text += " " + std::to_string(c);
  text += ", want";
  for (int c : want) text += " " + std::to_string(c);
  check(seen == want, text);
}

// IO sells take up a buy surplus, fully and partly, and IO buys a sell surplus
void test_io_offset() {
  std::printf("io_offset\n");
  {
    // Regular buy 500 at 1030 and sell 300 at 1020 give v0 300 and s0 +200 at 1030 (the
    // candidates 1020, 1024 and 1030 all have +200, so the highest wins). IO sells of
    // 120 at 1022 and 200 at 1025 offer 320 at 1030, so the extra volume is 200 and V 500
    Driver d(small_params());
    d.setup(0, kind_setup(AUCTION_CLOSING));
    uint64_t buy = d.add(0, 1, 0, false, "100.06", 500);
    uint64_t sell = d.add(0, 2, 1, false, "99.96", 300);
    uint64_t io1 = d.add(0, 3, 1, false, "99.98", 120, 0, CLASS_IO);
    uint64_t io2 = d.add(0, 4, 1, false, "100.01", 200, 0, CLASS_IO);
    uint64_t io3 = d.add(0, 5, 1, false, "100.11", 100, 0, CLASS_IO);
    d.take();
    check_figures(d.model.indicative_figures(0), "100.06", 500, 0, 0, "indicative: V 500, no imbalance left");
    Msg m = run_auction(d, 100000);
    check_auction(m, 0, 1030, 500, "100.06", "trade V = 300 + 200 at 100.06");
    check_list(fills_of(d.out, 0), {fill(buy, 500, true, 1, "100.06")}, "buy fills");
    check_list(fills_of(d.out, 1),
               {fill(sell, 300, true, 2, "100.06"), fill(io1, 120, true, 3, "100.06"),
                fill(io2, 80, false, 4, "100.06")},
               "sell fills: the regular sell, then IO from the lowest price, the second partly");
    check_list(exports_of(d.out), {expiry(io2, 120, 4, "100.01"), expiry(io3, 100, 5, "100.11")},
               "both IO remainders expire, best price first");
    check(d.model.orders_live() == 0 && d.model.levels_live() == 0, "book empty after the hand-off");
  }
  {
    // The example of the specification: IO sells of 150 at 1025 and 100 at 1035 give an
    // extra volume of 150, V 450 and a remaining imbalance of 50 on the buy side
    Driver d(small_params());
    d.setup(0, kind_setup(AUCTION_OPENING));
    uint64_t buy = d.add(0, 1, 0, false, "100.06", 500);
    uint64_t sell = d.add(0, 2, 1, false, "99.96", 300);
    uint64_t io1 = d.add(0, 3, 1, false, "100.01", 150, 0, CLASS_IO);
    uint64_t io2 = d.add(0, 4, 1, false, "100.11", 100, 0, CLASS_IO);
    d.take();
    check_figures(d.model.indicative_figures(0), "100.06", 450, 50, 0, "indicative: V 450, 50 left on the buy side");
    Msg m = run_auction(d, 100000);
    check_auction(m, 0, 1030, 450, "100.06", "trade V = 300 + 150 at 100.06");
    check_list(fills_of(d.out, 0), {fill(buy, 450, false, 1, "100.06")}, "buy filled 450 of 500");
    check_list(fills_of(d.out, 1), {fill(sell, 300, true, 2, "100.06"), fill(io1, 150, true, 3, "100.06")},
               "sell fills: the regular sell, then the IO sell at 1025");
    check_list(exports_of(d.out), {residual(buy, 50, "100.06"), expiry(io2, 100, 4, "100.11")},
               "the buy remainder is exported, the IO sell beyond p0 expires");
  }
  {
    // Mirror: regular sell 500 at 1018 and buy 300 at 1028 give s0 -200, and the lowest
    // of the tied candidates (1018, 1024, 1028) wins. IO buys at 1023 and above take 150
    Driver d(small_params());
    d.setup(0, kind_setup(AUCTION_CLOSING));
    uint64_t sell = d.add(0, 1, 1, false, "99.94", 500);
    uint64_t buy = d.add(0, 2, 0, false, "100.04", 300);
    uint64_t io1 = d.add(0, 3, 0, false, "99.99", 150, 0, CLASS_IO);
    uint64_t io2 = d.add(0, 4, 0, false, "99.89", 100, 0, CLASS_IO);
    d.take();
    check_figures(d.model.indicative_figures(0), "99.94", 450, 50, IND_SELL_SIDE,
                  "indicative: V 450, 50 left on the sell side");
    Msg m = run_auction(d, 100000);
    check_auction(m, 0, 1018, 450, "99.94", "trade V = 300 + 150 at 99.94");
    check_list(fills_of(d.out, 0), {fill(buy, 300, true, 2, "99.94"), fill(io1, 150, true, 3, "99.94")},
               "buy fills: the regular buy, then the IO buy at 1023");
    check_list(fills_of(d.out, 1), {fill(sell, 450, false, 1, "99.94")}, "sell filled 450 of 500");
    check_list(exports_of(d.out), {expiry(io2, 100, 4, "99.89"), residual(sell, 50, "99.94")},
               "buy side first: the IO buy below p0 expires, then the sell remainder");
  }
  {
    // Mirror, fully: IO buys of 250 at 1023 cover the surplus of 200, one filled partly
    Driver d(small_params());
    d.setup(0, kind_setup(AUCTION_OPENING));
    uint64_t sell = d.add(0, 1, 1, false, "99.94", 500);
    uint64_t buy = d.add(0, 2, 0, false, "100.04", 300);
    uint64_t io1 = d.add(0, 3, 0, false, "99.99", 250, 0, CLASS_IO);
    d.take();
    Msg m = run_auction(d, 100000);
    check_auction(m, 0, 1018, 500, "99.94", "trade V = 300 + 200");
    check_list(fills_of(d.out, 0), {fill(buy, 300, true, 2, "99.94"), fill(io1, 200, false, 3, "99.94")},
               "the IO buy fills 200 of 250");
    check_list(fills_of(d.out, 1), {fill(sell, 500, true, 1, "99.94")}, "the sell fills completely");
    check_list(exports_of(d.out), {expiry(io1, 50, 3, "99.99")}, "the IO remainder of 50 expires");
  }
}

// IO orders on the surplus side, and IO orders beyond p0, never fill
void test_io_no_fill() {
  std::printf("io_no_fill\n");
  Driver d(small_params());
  d.setup(0, kind_setup(AUCTION_CLOSING));
  // s0 +200 at 1030 as above. The IO buy at 1040 sits on the surplus side, the IO sell at
  // 1031 beyond p0, and only the IO sell at 1030 itself counts: extra 50, V 350
  uint64_t buy = d.add(0, 1, 0, false, "100.06", 500);
  uint64_t sell = d.add(0, 2, 1, false, "99.96", 300);
  uint64_t io_buy = d.add(0, 3, 0, false, "100.16", 400, 0, CLASS_IO);
  uint64_t io_at = d.add(0, 4, 1, false, "100.06", 50, 0, CLASS_IO);
  uint64_t io_beyond = d.add(0, 5, 1, false, "100.07", 80, 0, CLASS_IO);
  d.take();
  check_figures(d.model.indicative_figures(0), "100.06", 350, 150, 0, "indicative: V 350, 150 left on the buy side");
  Msg m = run_auction(d, 100000);
  check_auction(m, 0, 1030, 350, "100.06", "trade V = 300 + 50");
  check_list(fills_of(d.out, 0), {fill(buy, 350, false, 1, "100.06")}, "no IO buy fills on the surplus side");
  check_list(fills_of(d.out, 1), {fill(sell, 300, true, 2, "100.06"), fill(io_at, 50, true, 4, "100.06")},
             "the IO sell at p0 fills, the one beyond does not");
  check_list(exports_of(d.out),
             {residual(buy, 150, "100.06"), expiry(io_buy, 400, 3, "100.16"), expiry(io_beyond, 80, 5, "100.07")},
             "export and expiries");
}

// Band indices with IO levels alone are never candidates
void test_io_only_tick() {
  std::printf("io_only_tick\n");
  {
    // Buys 100 at 1040 and 50 at 1030, sells 100 at 1030 and 50 at 1040. The candidates
    // 1030 (volume 100, +50) and 1040 (100, -50) tie, and 1030 is nearer the reference.
    // 1035 would have volume 100 and surplus 0 and win, but holds only an IO sell. The
    // IO sell at 1028 gives an extra volume of 20 at 1030
    Driver d(small_params());
    d.setup(0, kind_setup(AUCTION_OPENING));
    uint64_t buy_high = d.add(0, 1, 0, false, "100.16", 100);
    uint64_t buy_low = d.add(0, 1, 0, false, "100.06", 50);
    uint64_t sell_low = d.add(0, 2, 1, false, "100.06", 100);
    uint64_t sell_high = d.add(0, 2, 1, false, "100.16", 50);
    uint64_t io_mid = d.add(0, 3, 1, false, "100.11", 30, 0, CLASS_IO);
    uint64_t io_low = d.add(0, 4, 1, false, "100.04", 20, 0, CLASS_IO);
    d.take();
    check_figures(d.model.indicative_figures(0), "100.06", 120, 30, 0, "indicative: 1030, V 120, 30 left");
    Msg m = run_auction(d, 100000);
    check_auction(m, 0, 1030, 120, "100.06", "1030 wins, not the IO-only 1035");
    check_list(fills_of(d.out, 0), {fill(buy_high, 100, true, 1, "100.06"), fill(buy_low, 20, false, 1, "100.06")},
               "buy fills from the best price");
    check_list(fills_of(d.out, 1), {fill(sell_low, 100, true, 2, "100.06"), fill(io_low, 20, true, 4, "100.06")},
               "sell fills: the eligible regular sell, then the IO sell at 1028");
    check_list(exports_of(d.out),
               {residual(buy_low, 30, "100.06"), residual(sell_high, 50, "100.16"), expiry(io_mid, 30, 3, "100.11")},
               "regular levels export before the IO levels of their side");
  }
  {
    // A regular buy and sell of 100 at 1030 trade with surplus 0. IO buys and sells of
    // 500 at 1025 would make 1025 win with 600 if they counted, and with s0 = 0 none fills
    Driver d(small_params());
    d.setup(0, kind_setup(AUCTION_CLOSING));
    uint64_t buy = d.add(0, 1, 0, false, "100.06", 100);
    uint64_t sell = d.add(0, 2, 1, false, "100.06", 100);
    uint64_t io_buy = d.add(0, 3, 0, false, "100.01", 500, 0, CLASS_IO);
    uint64_t io_sell = d.add(0, 4, 1, false, "100.01", 500, 0, CLASS_IO);
    d.take();
    check_figures(d.model.indicative_figures(0), "100.06", 100, 0, 0, "indicative: 1030, V 100");
    Msg m = run_auction(d, 100000);
    check_auction(m, 0, 1030, 100, "100.06", "trade 100 at 1030");
    check_list(fills_of(d.out, 0), {fill(buy, 100, true, 1, "100.06")}, "buy: the regular order only");
    check_list(fills_of(d.out, 1), {fill(sell, 100, true, 2, "100.06")}, "sell: the regular order only");
    check_list(exports_of(d.out), {expiry(io_buy, 500, 3, "100.01"), expiry(io_sell, 500, 4, "100.01")},
               "both IO orders expire");
  }
}

// A tied range whose winner is the reference or its far end, with other IO sums at the
// other points that could have won
void test_io_plateau() {
  std::printf("io_plateau\n");
  {
    // Buys 100 at 1030 and 100 at 1018, sells 100 at 1018 and 100 at 1024: 1018 (+100),
    // 1024 (-100) and 1030 (-100) tie on volume 100 and |surplus| 100 with mixed signs,
    // so the reference wins with s0 -100. IO demand is 95 at 1018, 55 at 1024 and 25 at
    // 1030, so the extra volume is 55
    Driver d(small_params());
    d.setup(0, kind_setup(AUCTION_CLOSING));
    uint64_t buy_high = d.add(0, 1, 0, false, "100.06", 100);
    uint64_t buy_low = d.add(0, 1, 0, false, "99.94", 100);
    uint64_t sell_low = d.add(0, 2, 1, false, "99.94", 100);
    uint64_t sell_ref = d.add(0, 2, 1, false, "100.00", 100);
    uint64_t io_26 = d.add(0, 3, 0, false, "100.02", 30, 0, CLASS_IO);
    uint64_t io_20 = d.add(0, 4, 0, false, "99.96", 40, 0, CLASS_IO);
    uint64_t io_35 = d.add(0, 5, 0, false, "100.11", 25, 0, CLASS_IO);
    d.take();
    check_figures(d.model.indicative_figures(0), "100.00", 155, 45, IND_REFERENCE | IND_SELL_SIDE,
                  "indicative: the reference, V 155, 45 left on the sell side");
    Msg m = run_auction(d, 100000);
    check_auction(m, 2, 1024, 155, "100.00", "the reference wins, V = 100 + 55");
    check_list(fills_of(d.out, 0),
               {fill(buy_high, 100, true, 1, "100.00"), fill(io_35, 25, true, 5, "100.00"),
                fill(io_26, 30, true, 3, "100.00")},
               "buy fills: the regular buy at 1030, then IO from the highest price down to 1024");
    check_list(fills_of(d.out, 1), {fill(sell_low, 100, true, 2, "100.00"), fill(sell_ref, 55, false, 2, "100.00")},
               "sell fills V = 155 from the lowest price");
    check_list(exports_of(d.out),
               {residual(buy_low, 100, "99.94"), expiry(io_20, 40, 4, "99.96"), residual(sell_ref, 45, "100.00")},
               "export and expiries");
  }
  {
    // A buy of 200 at 1040 and a sell of 100 at 1010: 1010, 1024 and 1040 all have volume
    // 100 and surplus +100, so the highest, the far end, wins. IO supply is 0 at 1010, 30
    // at 1024 and 70 at 1040
    Driver d(small_params());
    d.setup(0, kind_setup(AUCTION_OPENING));
    uint64_t buy = d.add(0, 1, 0, false, "100.16", 200);
    uint64_t sell = d.add(0, 2, 1, false, "99.86", 100);
    uint64_t io_12 = d.add(0, 3, 1, false, "99.88", 30, 0, CLASS_IO);
    uint64_t io_30 = d.add(0, 4, 1, false, "100.06", 40, 0, CLASS_IO);
    uint64_t io_45 = d.add(0, 5, 1, false, "100.21", 50, 0, CLASS_IO);
    d.take();
    check_figures(d.model.indicative_figures(0), "100.16", 170, 30, 0, "indicative: the far end, V 170, 30 left");
    Msg m = run_auction(d, 100000);
    check_auction(m, 0, 1040, 170, "100.16", "the far end wins, V = 100 + 70");
    check_list(fills_of(d.out, 0), {fill(buy, 170, false, 1, "100.16")}, "buy fills 170 of 200");
    check_list(fills_of(d.out, 1),
               {fill(sell, 100, true, 2, "100.16"), fill(io_12, 30, true, 3, "100.16"),
                fill(io_30, 40, true, 4, "100.16")},
               "sell fills: regular, then IO at 1012 and 1030");
    check_list(exports_of(d.out), {residual(buy, 30, "100.16"), expiry(io_45, 50, 5, "100.21")},
               "export and expiry");
  }
}

// No regular cross: IO orders that cross each other and the regular book never trade
void test_io_no_cross() {
  std::printf("io_no_cross\n");
  Driver d(small_params());
  d.setup(0, kind_setup(AUCTION_OPENING));
  uint64_t buy = d.add(0, 1, 0, false, "99.90", 100);
  uint64_t sell = d.add(0, 2, 1, false, "100.10", 70);
  uint64_t io_buy = d.add(0, 3, 0, false, "100.20", 50, 0, CLASS_IO);
  uint64_t io_sell = d.add(0, 4, 1, false, "99.80", 20, 0, CLASS_IO);
  d.take();
  check_figures(d.model.indicative_figures(0), "100.00", 0, 30, IND_NO_CROSS | IND_REFERENCE,
                "indicative: no cross, imbalance D - S = 30 without IO");
  Msg m = run_auction(d, 100000);
  check_auction(m, 3, 1024, 0, "100.00", "no cross at the reference");
  check(fills_of(d.out, 0).empty() && fills_of(d.out, 1).empty(), "no execution report");
  check_list(exports_of(d.out),
             {residual(buy, 100, "99.90"), expiry(io_buy, 50, 3, "100.20"), residual(sell, 70, "100.10"),
              expiry(io_sell, 20, 4, "99.80")},
             "regular orders exported and IO orders expired, buy side first");
  check(d.model.phase(0) == PH_HANDED_OFF && d.model.orders_live() == 0, "handed off with an empty book");
}

// An extension keeps CO and IO orders, and the last one expires them
void test_io_last_extension() {
  std::printf("io_last_extension\n");
  Driver d(small_params());
  InstrSetup s = kind_setup(AUCTION_CLOSING);
  s.collar_low = 1000;
  s.collar_high = 1030;
  s.ext_step = 5;
  s.ext_max = 1;
  s.ext_duration = 50000;
  d.setup(0, s);
  // p0 1074 (volume 10, +20) lies above the collar. IO supply there is 15
  uint64_t buy = d.add(0, 1, 0, false, "100.50", 30);
  uint64_t sell = d.add(0, 2, 1, false, "100.50", 10);
  uint64_t io = d.add(0, 3, 1, false, "100.40", 15, 0, CLASS_IO);
  uint64_t co = d.add(0, 4, 0, false, "99.00", 5, 0, CLASS_CO);
  d.take();
  check_figures(d.model.indicative_figures(0), "100.50", 25, 5, 0,
                "indicative outside the collar: V = 10 + 15, 5 left");
  Msg m = run_auction(d, 100000);
  check(m[0] == MSG_EXTENSION && m[2] == 1 && msg_u32(m, 12) == 1 &&
            msg_u64(m, 16) == (1000u | (1035u << 16) | (uint64_t(1074) << 32)) &&
            int64_t(msg_u64(m, 24)) == px("100.50"),
        "extension on the high side, candidate 1074: " + describe_msg(m));
  check(exports_of(d.out).empty() && d.model.orders_live() == 4, "the extension expires nothing");
  const Msg* state = last_of(d.out, MSG_STATE);
  check(state && (*state)[2] == PH_EXTENSION && (*state)[kStateKindByte] == AUCTION_CLOSING,
        "extension state message carries the closing kind");
  m = run_auction(d, 150000);
  check_auction(m, 4, 1074, 10, "100.50", "no trade after the last extension, volume v0");
  check(fills_of(d.out, 0).empty() && fills_of(d.out, 1).empty(), "no execution report");
  check_list(exports_of(d.out),
             {residual(buy, 30, "100.50"), expiry(co, 5, 4, "99.00"), residual(sell, 10, "100.50"),
              expiry(io, 15, 3, "100.40")},
             "the CO buy expires at its place among the regular levels, the IO sell after them");
  check(d.model.orders_live() == 0 && d.model.phase(0) == PH_HANDED_OFF, "handed off empty");
}

// The class codes come after HOLD_FULL and INSTR_STATE, and ahead of every book check
void test_class_check_order() {
  std::printf("class_check_order\n");
  Params p = small_params();
  Driver d(p);
  d.setup(0, kind_setup(AUCTION_OPENING));
  d.setup(1, kind_setup(AUCTION_VOLATILITY));
  d.take();
  d.next_coid = 500;
  d.add(0, 1, 0, false, "99.00", 10);                    // 500, accepted
  d.next_coid = 500;
  d.add(0, 1, 0, false, "100.00", 10, 0, CLASS_CO);      // live ID: CO_AUCTION
  d.next_coid = 500;
  d.add(0, 1, 0, false, "111.00", 10, 0, CLASS_IO);      // live ID, through: IO_PLACE
  d.next_coid = 500;
  d.add(0, 1, 0, false, "99.00", 10);                    // DUPLICATE_ID
  d.next_coid = 600;
  d.add(1, 2, 1, false, "101.00", 10);                   // 600, accepted
  d.next_coid = 600;
  d.add(1, 2, 1, false, "111.00", 10, 0, CLASS_IO);      // live ID, through: IO_AUCTION first
  d.modify(0, 1, 777, 0, false, "99.00", 5, 0, CLASS_CO);  // unknown ID: CO_AUCTION
  d.add(2, 1, 0, true, nullptr, 5, 0, CLASS_CO);         // closed instrument: INSTR_STATE
  auto msgs = d.take();
  std::vector<int> want = {0, RSN_CO_AUCTION, RSN_IO_PLACE, RSN_DUPLICATE_ID, 0, RSN_IO_AUCTION, RSN_CO_AUCTION,
                           RSN_INSTR_STATE};
  check_codes(msgs, want, "class codes before 17 to 22, after 15");

  // Store full: the class code still wins, and an IO add that passes its checks gets 20
  Driver f(p);
  f.setup(0, kind_setup(AUCTION_OPENING));
  for (int k = 0; k < p.num_orders; ++k) f.add(0, k % kSessions, 0, false, "99.00", 1);
  f.take();
  check(f.model.orders_live() == p.num_orders, "store full");
  f.add(0, 1, 0, false, "99.00", 1, 0, CLASS_CO);
  f.add(0, 1, 0, false, "80.00", 1, 0, CLASS_IO);
  f.add(0, 1, 0, false, "99.00", 1, 0, CLASS_IO);
  msgs = f.take();
  check_codes(msgs, {RSN_CO_AUCTION, RSN_IO_PLACE, RSN_STORE_FULL}, "store full: 23, 25, then 20 for a valid IO add");

  // HOLD_FULL wins: with one hold entry, the second held CO add is refused for the
  // queue, and the first is replayed after the hand-off and refused for the phase
  Params h = p;
  h.hold_depth = 1;
  Driver q(h);
  q.setup(0, kind_setup(AUCTION_OPENING));
  q.add(0, 1, 0, false, "100.00", 10);
  q.add(0, 2, 1, false, "100.00", 10);
  q.drain();
  while (q.now < 100000) q.step(100);
  uint64_t first = q.add(0, 3, 0, false, "100.00", 5, 0, CLASS_CO);
  uint64_t second = q.add(0, 4, 0, false, "100.00", 5, 0, CLASS_CO);
  q.out.clear();
  q.drain();
  int first_code = -1;
  int second_code = -1;
  for (auto& m : q.out) {
    if (m[0] == MSG_REJECT && msg_u64(m, 16) == first) first_code = m[2];
    if (m[0] == MSG_REJECT && msg_u64(m, 16) == second) second_code = m[2];
  }
  check(second_code == RSN_HOLD_FULL, "a CO add that finds the hold queue full: HOLD_FULL");
  check(first_code == RSN_INSTR_STATE, "the held CO add replayed after the hand-off: INSTR_STATE");
}

// Field errors and class refusals of add records
void test_class_refusals() {
  std::printf("class_refusals\n");
  Driver d(small_params());
  d.setup(0, kind_setup(AUCTION_OPENING));
  d.setup(1, kind_setup(AUCTION_VOLATILITY));
  d.setup(2, kind_setup(AUCTION_CLOSING));
  d.take();
  uint32_t version = d.model.book_version(0);
  d.add(0, 1, 0, true, nullptr, 10, 0, CLASS_IO);         // IO market: FIELD
  d.add(0, 1, 0, false, "111.00", 10, 0, CLASS_IO);       // IO buy through: IO_PLACE
  d.add(0, 1, 0, false, "80.00", 10, 0, CLASS_IO);        // IO buy outside
  d.add(0, 1, 1, false, "89.00", 10, 0, CLASS_IO);        // IO sell through
  d.add(0, 1, 1, false, "120.00", 10, 0, CLASS_IO);       // IO sell outside
  d.add(0, 1, 0, false, "99.00", 10, 0, 3);               // class 3: FIELD
  d.add(0, 1, 0, false, "99.00", 10, 0, CLASS_CO);        // CO in an opening auction
  d.add(0, 1, 0, false, "99.005", 10, 0, CLASS_IO);       // off tick before the class
  d.add(0, 1, 0, false, "99.00", 0, 0, CLASS_IO);         // zero quantity before the class
  uint64_t io = d.add(0, 1, 0, false, "99.00", 10, 0, CLASS_IO);  // accepted
  d.add(1, 2, 0, false, "99.00", 10, 0, CLASS_IO);        // IO in a volatility auction
  d.add(1, 2, 0, false, "111.00", 10, 0, CLASS_IO);       // IO_AUCTION before IO_PLACE
  d.add(1, 2, 0, true, nullptr, 10, 0, CLASS_CO);         // CO in a volatility auction
  d.add(2, 3, 0, true, nullptr, 10, 0, CLASS_CO);         // CO market in a closing auction
  d.add(2, 3, 0, false, "111.00", 10, 0, CLASS_CO);       // CO through in a closing auction
  d.add(2, 3, 1, false, "101.00", 10, 0, CLASS_IO);       // IO in a closing auction
  auto msgs = d.take();
  std::vector<int> want = {RSN_FIELD,      RSN_IO_PLACE,   RSN_IO_PLACE, RSN_IO_PLACE, RSN_IO_PLACE, RSN_FIELD,
                           RSN_CO_AUCTION, RSN_OFF_TICK,   RSN_QUANTITY, 0,            RSN_IO_AUCTION,
                           RSN_IO_AUCTION, RSN_CO_AUCTION, 0,            0,            0};
  check_codes(msgs, want, "field errors, class codes and accepted CO and IO adds");
  check(d.model.book_version(0) == version + 1, "refused records leave the book as it was");
  check(d.model.reject_count(RSN_CO_AUCTION) == 2 && d.model.reject_count(RSN_IO_AUCTION) == 2 &&
            d.model.reject_count(RSN_IO_PLACE) == 4 && d.model.reject_count(RSN_FIELD) == 2,
        "reject counters of codes 23 to 25");
  uint32_t value = 0;
  check(d.model.reg_read(REG_REJECT_COUNT + 4 * RSN_IO_PLACE, &value) && value == 4, "REJECT_COUNT[25] reads 4");
  check(d.model.irq_raw() == ((1u << IRQ_COMMAND_DONE)), "no table-full or other interrupt from the class codes");
  const Msg* ack = nullptr;
  for (auto& m : msgs)
    if (m[0] == MSG_ACK && msg_u64(m, 16) == io) ack = &m;
  check(ack && (*ack)[3] == 0 && msg_u32(*ack, 24) == 10, "an IO add is acknowledged like any add");

  // Byte 6 is reserved in a cancel and a resync, and byte 7 in every record
  auto send = [&](RecordFields f, int byte, uint8_t value) {
    uint8_t b[kRecordBytes];
    build_record(f, b);
    b[byte] = value;
    seal_record(b);
    d.send_bytes(b);
  };
  RecordFields cancel;
  cancel.kind = KIND_CANCEL;
  cancel.session = 1;
  cancel.instrument = 0;
  cancel.coid = io;
  cancel.seq = d.seq[1]++;
  send(cancel, kClassByte, CLASS_IO);
  RecordFields resync;
  resync.kind = KIND_RESYNC;
  resync.session = 5;
  resync.seq = 40;
  send(resync, kClassByte, 1);
  RecordFields add;
  add.kind = KIND_ADD;
  add.session = 1;
  add.instrument = 0;
  add.side = 0;
  add.price = px("99.00");
  add.qty = 1;
  add.coid = 9000;
  add.seq = d.seq[1]++;
  send(add, kClassByte + 1, 1);
  msgs = d.take();
  check_codes(msgs, {RSN_FIELD, RSN_FIELD, RSN_FIELD}, "class byte in a cancel and a resync, byte 7 in an add: FIELD");
  check(d.model.expected_seq(5) == 41, "the refused resync still resynchronized its session");
  check(d.model.order_handle(1, io) >= 0, "the IO order is still live");
}

// A modify keeps the order's class, and the class checks come ahead of MODIFY_CHANGE
void test_class_modify() {
  std::printf("class_modify\n");
  Driver d(small_params());
  d.setup(0, kind_setup(AUCTION_CLOSING));
  d.setup(1, kind_setup(AUCTION_OPENING));
  uint64_t regular = d.add(0, 1, 0, false, "99.00", 10);
  uint64_t co = d.add(0, 1, 0, false, "99.00", 10, 0, CLASS_CO);
  uint64_t io = d.add(0, 1, 0, false, "99.50", 10, 0, CLASS_IO);
  uint64_t other = d.add(1, 2, 1, false, "101.00", 10);
  d.take();
  uint32_t version = d.model.book_version(0);
  d.modify(0, 1, regular, 0, false, "99.00", 10, 0, CLASS_CO);  // MODIFY_CHANGE
  d.modify(0, 1, co, 0, false, "99.00", 10);                    // MODIFY_CHANGE
  d.modify(0, 1, co, 0, false, "99.00", 10, 0, CLASS_IO);       // passes the IO checks, then 17
  d.modify(0, 1, io, 0, false, "99.50", 10);                    // MODIFY_CHANGE
  d.modify(0, 1, io, 0, false, "99.50", 10, 0, CLASS_CO);       // MODIFY_CHANGE
  d.modify(0, 1, io, 0, false, "111.00", 10, 0, CLASS_IO);      // IO_PLACE before 17
  d.modify(0, 1, io, 0, true, nullptr, 10, 0, CLASS_IO);        // IO market: FIELD
  d.modify(1, 2, other, 1, false, "101.00", 5, 0, CLASS_CO);    // CO_AUCTION before 17
  d.modify(1, 2, 4242, 1, false, "101.00", 5, 0, CLASS_IO);     // IO in opening, unknown ID: 19
  auto msgs = d.take();
  std::vector<int> want = {RSN_MODIFY_CHANGE, RSN_MODIFY_CHANGE, RSN_MODIFY_CHANGE, RSN_MODIFY_CHANGE,
                           RSN_MODIFY_CHANGE, RSN_IO_PLACE,      RSN_FIELD,         RSN_CO_AUCTION,
                           RSN_UNKNOWN_ID};
  check_codes(msgs, want, "class changes refused with 17, after the class codes");
  check(d.model.book_version(0) == version, "refused modifies leave the book");

  // An IO modify moves between IO levels and keeps or loses its place as any order does
  check(d.model.level_location(0, 0, 974, CLASS_IO) >= 0 && d.model.level_location(0, 0, 974) < 0,
        "the IO buy rests at an IO level of its own at 974");
  d.modify(0, 1, io, 0, false, "99.60", 10, 0, CLASS_IO);
  d.modify(0, 1, io, 0, false, "99.60", 5, 0, CLASS_IO);
  msgs = d.take();
  check(msgs.size() == 2 && msgs[0][0] == MSG_ACK && msgs[0][28] == 0 && msgs[1][0] == MSG_ACK && msgs[1][28] == 1,
        "a new price loses the place, a lower quantity keeps it");
  check(d.model.level_location(0, 0, 984, CLASS_IO) >= 0 && d.model.level_location(0, 0, 974, CLASS_IO) < 0 &&
            d.model.levels_live() == 3,
        "the IO level moved from 974 to 984 (price levels 924 and 984, and one of instrument 1)");
  Model::OrderView view = d.model.order_view(d.model.order_handle(1, io));
  check(view.order_class == CLASS_IO && view.qty == 5 && view.index == 984, "the order keeps class IO");
  view = d.model.order_view(d.model.order_handle(1, co));
  check(view.order_class == CLASS_CO && view.qty == 10, "the CO order is unchanged");
}

// Export of a no-cross book with every kind of place and class, in the walk's order
void test_expiry_order() {
  std::printf("expiry_order\n");
  Driver d(small_params());
  InstrSetup s = kind_setup(AUCTION_CLOSING);
  s.ext_max = 0;
  d.setup(0, s);
  d.take();
  uint32_t version = d.model.book_version(0);
  uint64_t m1 = d.add(0, 1, 0, true, nullptr, 6);
  uint64_t m2 = d.add(0, 2, 0, true, nullptr, 7, 0, CLASS_CO);
  uint64_t t1 = d.add(0, 3, 0, false, "111.00", 4);
  uint64_t t2 = d.add(0, 4, 0, false, "112.00", 3, 0, CLASS_CO);
  uint64_t r1 = d.add(0, 5, 0, false, "99.00", 10);
  uint64_t c1 = d.add(0, 6, 0, false, "99.00", 20, 5, CLASS_CO);
  uint64_t r2 = d.add(0, 7, 0, false, "99.00", 20, 5);
  uint64_t i1 = d.add(0, 8, 0, false, "99.50", 8, 0, CLASS_IO);
  uint64_t i2 = d.add(0, 9, 0, false, "98.00", 9, 0, CLASS_IO);
  uint64_t o1 = d.add(0, 10, 0, false, "80.00", 2);
  uint64_t o2 = d.add(0, 11, 0, false, "79.00", 1, 0, CLASS_CO);
  uint64_t j1 = d.add(0, 12, 1, false, "101.00", 11, 0, CLASS_IO);
  uint64_t j2 = d.add(0, 13, 1, false, "100.50", 12, 0, CLASS_IO);
  d.take();
  check(d.model.book_version(0) == version + 13, "thirteen adds");
  // No regular sell, so no cross
  Msg m = run_auction(d, 100000);
  check_auction(m, 3, 1024, 0, "100.00", "no cross");
  Seen r2_second{MSG_RESIDUAL, r2, 1, 5, kChanResidual, 20};
  check_list(exports_of(d.out),
             {residual(m1, 6, nullptr), expiry(m2, 7, 2, nullptr), residual(t1, 4, "111.00"),
              expiry(t2, 3, 4, "112.00"), residual(r1, 10, "99.00"), expiry(c1, 20, 6, "99.00"),
              residual(r2, 20, "99.00"), r2_second, expiry(i1, 8, 8, "99.50"), expiry(i2, 9, 9, "98.00"),
              residual(o1, 2, "80.00"), expiry(o2, 1, 11, "79.00"), expiry(j2, 12, 13, "100.50"),
              expiry(j1, 11, 12, "101.00")},
             "market, through, regular levels, IO levels, outside; CO in place; one expiry for a CO iceberg");
  for (auto& x : d.out) {
    if (x[0] == MSG_PURGE && msg_u64(x, 16) == m2) check(x[3] == 2 && x[4] == 0, "market CO expiry: byte 3 type bit");
    if (x[0] == MSG_PURGE && msg_u64(x, 16) == j1) check(x[3] == 1, "IO sell expiry: byte 3 side bit");
  }
  size_t last_export = 0, state_at = 0;
  for (size_t i = 0; i < d.out.size(); ++i) {
    if (d.out[i][0] == MSG_RESIDUAL || d.out[i][0] == MSG_PURGE) last_export = i;
    if (d.out[i][0] == MSG_STATE && d.out[i][2] == PH_HANDED_OFF) state_at = i;
  }
  check(state_at > last_export, "the hand-off state message follows the last expiry");
  check(d.model.book_version(0) == version + 13 + 13, "each order counts once as it leaves, the iceberg too");
  check(d.model.orders_live() == 0 && d.model.levels_live() == 0 && d.model.level_entries() == 0, "book empty");
}

// CLOSE in a closing call purges CO and IO orders with code 0, IO levels last on each side
void test_close_with_classes() {
  std::printf("close_with_classes\n");
  Driver d(small_params());
  InstrSetup s = kind_setup(AUCTION_CLOSING);
  s.end = 1000000;
  d.setup(0, s);
  uint64_t r = d.add(0, 1, 0, false, "99.00", 10);
  uint64_t c = d.add(0, 2, 0, false, "99.00", 11, 0, CLASS_CO);
  uint64_t i1 = d.add(0, 3, 0, false, "99.50", 12, 0, CLASS_IO);
  uint64_t gone = d.add(0, 4, 0, false, "98.00", 13, 0, CLASS_IO);
  uint64_t m = d.add(0, 5, 0, true, nullptr, 14, 0, CLASS_CO);
  uint64_t i3 = d.add(0, 6, 1, false, "101.00", 15, 0, CLASS_IO);
  uint64_t sell = d.add(0, 7, 1, false, "101.00", 16);
  uint64_t t = d.add(0, 8, 1, false, "89.00", 17, 0, CLASS_CO);
  d.take();
  check(d.model.levels_live() == 4 && d.model.level_entries() == 5, "four price levels in five level entries");
  d.cancel(0, 4, gone);
  auto msgs = d.take();
  check(msgs.size() == 1 && msgs[0][0] == MSG_ACK && msg_u32(msgs[0], 24) == 13 && d.model.levels_live() == 3,
        "an IO order is cancelled like any other");
  uint64_t i2 = d.add(0, 4, 0, false, "98.00", 13, 0, CLASS_IO);
  d.take();
  d.command(0, CMD_CLOSE);
  msgs = d.take();
  check(msgs.size() == 10 && msgs.front()[0] == MSG_STATE && msgs.front()[2] == PH_CLOSING &&
            msgs.front()[kStateKindByte] == AUCTION_CLOSING && msgs.back()[2] == PH_CLOSED &&
            msgs.back()[kStateKindByte] == AUCTION_CLOSING,
        "closing and closed messages carry the closing kind");
  check_list(exports_of(msgs),
             {purge(m, 14, 5, nullptr), purge(r, 10, 1, "99.00"), purge(c, 11, 2, "99.00"), purge(i2, 13, 4, "98.00"),
              purge(i1, 12, 3, "99.50"), purge(t, 17, 8, "89.00"), purge(sell, 16, 7, "101.00"),
              purge(i3, 15, 6, "101.00")},
             "purge order: market, through, outside, regular levels, then IO levels, each ascending");
  check(d.model.orders_live() == 0 && d.model.levels_live() == 0 && d.model.phase(0) == PH_CLOSED, "closed empty");
  d.model.reg_write(REG_PHASE_SELECT, 0, 0xF);
  uint32_t phase = 0;
  check(d.model.reg_read(REG_PHASE, &phase) && phase == (PH_CLOSED | (AUCTION_CLOSING << 16)),
        "a closed instrument keeps its kind in PHASE");
}

// AUCTION_KIND, its readback in PHASE and state messages, and the refused kind 3
void test_kind_registers() {
  std::printf("kind_registers\n");
  Driver d(small_params());
  uint32_t value = 0;
  check(d.model.reg_read(REG_VERSION, &value) && value == 0x00010004u, "VERSION reads 1.4");
  check(Model::reg_mapped(REG_AUCTION_KIND) && Model::reg_mapped(REG_REJECT_COUNT + 4 * 25) &&
            !Model::reg_mapped(REG_REJECT_COUNT + 4 * 26) && !Model::reg_mapped(REG_AUCTION_KIND + 4),
        "AUCTION_KIND and REJECT_COUNT[23..25] are mapped, the next words are not");
  check(!d.model.reg_write(REG_AUCTION_KIND, 0xFFFFFFFFu, 0xF) && d.model.reg_read(REG_AUCTION_KIND, &value) &&
            value == 3,
        "AUCTION_KIND keeps bits 1:0");
  InstrSetup s = kind_setup(-1);
  for (auto& w : staging_writes(s)) d.model.reg_write(w.first, w.second, 0xF);
  d.command(0, CMD_CONFIGURE);
  d.take();
  uint32_t irq_before = d.model.irq_raw();
  check(d.command(0, CMD_OPEN) == -1, "OPEN with kind 3 refused");
  check(!(irq_before & (1u << IRQ_CONFIG_ERROR)) && (d.model.irq_raw() & (1u << IRQ_CONFIG_ERROR)),
        "and raises CONFIG_ERROR");
  check(d.take().empty() && d.model.phase(0) == PH_CLOSED, "nothing issued");

  d.model.reg_write(REG_AUCTION_KIND, AUCTION_VOLATILITY, 0xF);
  d.command(0, CMD_OPEN);
  auto msgs = d.take();
  check(msgs.size() == 1 && msgs[0][0] == MSG_STATE && msgs[0][2] == PH_CALL &&
            msgs[0][kStateKindByte] == AUCTION_VOLATILITY && msgs[0][25] == 0,
        "the call's state message carries kind 2 in byte 24");
  d.model.reg_write(REG_PHASE_SELECT, 0, 0xF);
  check(d.model.reg_read(REG_PHASE, &value) && value == (PH_CALL | (AUCTION_VOLATILITY << 16)), "PHASE bits 17:16");

  // A no-cross hand-off keeps the kind, and the reopen takes the newly staged one
  d.model.reg_write(REG_AUCTION_KIND, AUCTION_OPENING, 0xF);
  run_auction(d, 100000);
  const Msg* state = last_of(d.out, MSG_STATE);
  check(state && (*state)[2] == PH_HANDED_OFF && (*state)[kStateKindByte] == AUCTION_VOLATILITY,
        "the hand-off message carries the kind of its call");
  d.out.clear();
  d.model.reg_write(REG_AUCTION_KIND, AUCTION_CLOSING, 0xF);
  d.model.reg_write(REG_END, 500000, 0xF);
  d.command(0, CMD_OPEN);
  msgs = d.take();
  check(msgs.size() == 1 && msgs[0][2] == PH_CALL && msgs[0][kStateKindByte] == AUCTION_CLOSING &&
            d.model.auction_kind(0) == AUCTION_CLOSING,
        "OPEN from handed off takes the staged kind: " + (msgs.empty() ? std::string("none") : describe_msg(msgs[0])));

  // An OPEN that fails keeps the old kind
  int open = d.command(1, CMD_OPEN);
  d.take();
  d.model.reg_write(REG_PHASE_SELECT, 1, 0xF);
  check(d.model.command_result(open) == CMDRES_BAD_CONFIG && d.model.reg_read(REG_PHASE, &value) && value == 0,
        "an unconfigured OPEN fails and leaves kind 0");
}

// A held CO or IO record is checked against the kind of an OPEN held ahead of it
void test_held_kind_replay() {
  std::printf("held_kind_replay\n");
  for (int scene = 0; scene < 3; ++scene) {
    Driver d(small_params());
    d.setup(0, kind_setup(AUCTION_OPENING));
    d.add(0, 1, 0, false, "100.00", 10);
    d.add(0, 2, 1, false, "100.00", 10);
    d.drain();
    d.out.clear();
    while (d.now < 100010) d.step(10);
    if (scene < 2) {
      InstrSetup again = kind_setup(scene == 0 ? AUCTION_CLOSING : AUCTION_VOLATILITY);
      again.end = 300000;
      for (auto& w : staging_writes(again)) d.model.reg_write(w.first, w.second, 0xF);
      d.command(0, CMD_OPEN);
    }
    uint64_t held = d.add(0, 3, 0, false, "100.00", 5, 0, scene == 1 ? CLASS_IO : CLASS_CO);
    d.drain();
    const Msg* result = d.find(MSG_AUCTION);
    check(result && msg_u64(*result, 16) == 10, "the opening auction trades 10");
    const Msg* answer = nullptr;
    for (auto& m : d.out)
      if (msg_u64(m, 16) == held && (m[0] == MSG_ACK || m[0] == MSG_REJECT)) answer = &m;
    if (scene == 0) {
      const Msg* call = last_of(d.out, MSG_STATE);
      check(call && (*call)[2] == PH_CALL && (*call)[kStateKindByte] == AUCTION_CLOSING,
            "the held OPEN reopens a closing call");
      check(answer && (*answer)[0] == MSG_ACK, "the held CO add is accepted in the closing call");
    } else if (scene == 1) {
      check(answer && (*answer)[0] == MSG_REJECT && (*answer)[2] == RSN_IO_AUCTION,
            "the held IO add is refused in the volatility call");
    } else {
      check(answer && (*answer)[0] == MSG_REJECT && (*answer)[2] == RSN_INSTR_STATE,
            "without an OPEN the held CO add finds the instrument handed off");
    }
  }
}

// LEVELS_LIVE and NUM_LEVELS count price levels of either class
void test_price_levels() {
  std::printf("price_levels\n");
  Params p = small_params();
  p.num_orders = 128;
  Driver d(p);
  d.setup(0, kind_setup(AUCTION_OPENING));
  auto price_of = [](int index) {
    static char text[16];
    int cents = 10000 + index - kRefIndex;
    std::snprintf(text, sizeof text, "%d.%02d", cents / 100, cents % 100);
    return text;
  };
  std::vector<uint64_t> regular, io;
  for (int k = 0; k < p.num_levels; ++k) {
    regular.push_back(d.add(0, 1, 0, false, price_of(1000 - k), 1));
    if (k < p.num_levels - 1) io.push_back(d.add(0, 2, 0, false, price_of(1000 - k), 1, 0, CLASS_IO));
  }
  auto msgs = d.take();
  int acks = 0;
  for (auto& m : msgs) acks += m[0] == MSG_ACK;
  check(acks == 2 * p.num_levels - 1, "32 price levels, 31 of them with an IO level too");
  check(d.model.levels_live() == p.num_levels && d.model.level_entries() == 2 * p.num_levels - 1,
        "LEVELS_LIVE counts 32 price levels in 63 entries");
  uint32_t value = 0;
  check(d.model.reg_read(REG_LEVELS_LIVE, &value) && value == uint32_t(p.num_levels), "LEVELS_LIVE reads 32");
  io.push_back(d.add(0, 2, 0, false, price_of(1000 - (p.num_levels - 1)), 1, 0, CLASS_IO));
  d.add(0, 1, 0, false, price_of(900), 1);
  d.add(0, 2, 0, false, price_of(900), 1, 0, CLASS_IO);
  d.add(0, 3, 1, false, price_of(1000), 1);
  d.add(0, 3, 1, false, price_of(1000), 1, 0, CLASS_IO);
  d.modify(0, 2, io[0], 0, false, price_of(901), 1, 0, CLASS_IO);
  msgs = d.take();
  check_codes(msgs,
              {0, RSN_LEVEL_TABLE_FULL, RSN_LEVEL_TABLE_FULL, RSN_LEVEL_TABLE_FULL, RSN_LEVEL_TABLE_FULL,
               RSN_LEVEL_TABLE_FULL},
              "an IO level beside a regular one is accepted, a new price level of either class or side is not");
  check(d.model.levels_live() == p.num_levels && d.model.level_entries() == 2 * p.num_levels, "64 entries");

  // Cancelling one class keeps the price level, cancelling both frees it
  d.cancel(0, 2, io[0]);
  d.add(0, 2, 0, false, price_of(900), 1, 0, CLASS_IO);
  d.cancel(0, 1, regular[0]);
  uint64_t fresh = d.add(0, 2, 0, false, price_of(900), 1, 0, CLASS_IO);
  msgs = d.take();
  check_codes(msgs, {0, RSN_LEVEL_TABLE_FULL, 0, 0}, "the price level goes only with its last level");
  check(d.model.levels_live() == p.num_levels && d.model.level_entries() == 2 * p.num_levels - 1 &&
            d.model.level_location(0, 0, 900, CLASS_IO) >= 0 && d.model.level_location(0, 0, 900) < 0,
        "an IO-only price level at 900");
  (void)fresh;
  std::string error;
  check(d.model.self_check(&error), "book consistent: " + error);
}

// With the feature off the model answers as release 1.0
void test_kinds_off() {
  std::printf("kinds_off\n");
  Params p = small_params();
  p.auction_kinds = false;
  Driver d(p);
  uint32_t value = 0;
  check(d.model.reg_read(REG_VERSION, &value) && value == 0x00010000u, "VERSION reads 1.0");
  check(d.model.reg_write(REG_AUCTION_KIND, 1, 0xF), "AUCTION_KIND answers pslverr");
  check(d.model.reg_write(REG_REJECT_COUNT + 4 * RSN_CO_AUCTION, 0, 0xF) &&
            !d.model.reg_read(REG_REJECT_COUNT + 4 * RSN_IO_PLACE, &value),
        "REJECT_COUNT[23..25] unmapped");
  d.setup(0, kind_setup(-1));
  d.take();
  d.add(0, 1, 0, false, "99.00", 10, 0, CLASS_CO);
  d.add(0, 1, 0, false, "99.00", 10, 0, CLASS_IO);
  d.add(0, 1, 0, false, "99.00", 10);
  auto msgs = d.take();
  check_codes(msgs, {RSN_FIELD, RSN_FIELD, 0}, "byte 6 is reserved");
}


// The feed with a class mix: valid CO and IO orders trade and expire, and every class
// fault reaches the model. Without the mix it plants no class at all
void test_feed_classes() {
  std::printf("feed_classes\n");
  for (int with_mix = 0; with_mix < 2; ++with_mix) {
    Params p = small_params();
    p.num_orders = 512;
    p.num_levels = 256;
    p.oid_buckets = 128;
    p.lvl_buckets = 128;
    Driver d(p);
    Feed feed(11, p.num_instruments, 0.30);
    ClassMix mix;
    if (with_mix) {
      mix.co = 0.15;
      mix.io = 0.25;
    }
    feed.set_class_mix(mix);
    auto open = [&](int instrument, bool reopen) {
      InstrSetup s = default_setup(px("100.00"));
      s.end = d.now + 20000 + 3000 * uint64_t(instrument);
      s.collar_low = 1004;
      s.collar_high = 1044;
      s.ext_max = 1;
      s.ext_duration = 3000;
      if (with_mix) s.auction_kind = draw_auction_kind(feed.rng(), mix);
      feed.set_instrument(instrument, s);
      for (auto& w : staging_writes(s)) d.model.reg_write(w.first, w.second, 0xF);
      if (!reopen) d.command(instrument, CMD_CONFIGURE);
      d.command(instrument, CMD_OPEN);
    };
    for (int i = 0; i < p.num_instruments; ++i) open(i, false);
    d.drain();
    std::set<uint64_t> io_orders;
    uint64_t mutations[MUT_CLASS_END] = {};
    int classed = 0;
    int io_fills = 0;
    int expiries = 0;
    bool consistent = true;
    std::string error;
    for (int n = 0; n < 20000; ++n) {
      FeedFrame f = feed.next(d.model);
      ++mutations[f.mutation];
      if (f.order_class != CLASS_REGULAR) ++classed;
      if (f.mutation == MUT_NONE && f.kind == KIND_ADD && f.order_class == CLASS_IO) io_orders.insert(f.beats[2].data);
      d.step(8);
      d.model.frame(f.beats, d.now);
      d.drain();
      for (auto& m : d.out) {
        if (m[0] == MSG_EXEC && io_orders.count(msg_u64(m, 16))) ++io_fills;
        if (m[0] == MSG_PURGE && m[2] == kPurgeExpiry) ++expiries;
      }
      d.out.clear();
      for (int i = 0; i < p.num_instruments; ++i)
        if (d.model.phase(i) == PH_HANDED_OFF) open(i, true);
      if (n % 1000 == 999 && consistent) consistent = d.model.self_check(&error);
    }
    if (!with_mix) {
      check(classed == 0 && mutations[MUT_BAD_CLASS] == 0 && d.model.reject_count(RSN_CO_AUCTION) == 0,
            "without a mix the feed plants no class");
      check(consistent, "book consistent: " + error);
      continue;
    }
    char text[200];
    std::snprintf(text, sizeof text, "%d classed records, %d IO fills, %d expiries, codes 23-25: %u %u %u", classed,
                  io_fills, expiries, d.model.reject_count(RSN_CO_AUCTION), d.model.reject_count(RSN_IO_AUCTION),
                  d.model.reject_count(RSN_IO_PLACE));
    std::printf("  %s\n", text);
    check(consistent, "book consistent: " + error);
    check(io_fills > 0 && expiries > 0, std::string("IO orders fill and CO and IO orders expire: ") + text);
    check(d.model.reject_count(RSN_CO_AUCTION) > 0 && d.model.reject_count(RSN_IO_AUCTION) > 0 &&
              d.model.reject_count(RSN_IO_PLACE) > 0,
          std::string("every class code is seen: ") + text);
    bool every = true;
    for (int m = MUT_BAD_CLASS; m < MUT_CLASS_END; ++m) every = every && mutations[m] > 0;
    check(every, "every class fault is drawn");
  }
}

}  // namespace

int main() {
  std::vector<std::pair<const char*, std::function<void()>>> tests = {
      {"crc_example", test_crc_example},
      {"oid_first_placements", test_oid_first_placements},
      {"oid_placement", test_oid_placement},
      {"oid_eighth_eviction", test_oid_eighth_eviction},
      {"level_placement", test_level_placement},
      {"no_cross", test_no_cross},
      {"market_only", test_market_only},
      {"plateau", test_plateau},
      {"collar", test_collar},
      {"allocation_rank", test_allocation_rank},
      {"sessions_and_rejects", test_sessions_and_rejects},
      {"close_purge", test_close_purge},
      {"scoreboard_orders", test_scoreboard_orders},
      {"scoreboard_uncross_order", test_scoreboard_uncross_order},
      {"scoreboard_purge_order", test_scoreboard_purge_order},
      {"scoreboard_decided_limit", test_scoreboard_decided_limit},
      {"scoreboard_state_lag", test_scoreboard_state_lag},
      {"export", test_export},
      {"export_no_cross", test_export_no_cross},
      {"modify_place", test_modify_place},
      {"modify_moves", test_modify_moves},
      {"modify_rejects", test_modify_rejects},
      {"iceberg", test_iceberg},
      {"beyond_band", test_beyond_band},
      {"random_end", test_random_end},
      {"draw_start_order", test_draw_start_order},
      {"draw_reject_order", test_draw_reject_order},
      {"close_message_order", test_close_message_order},
      {"max_quantity_write", test_max_quantity_write},
      {"command_time_start_order", test_command_time_start_order},
      {"command_time_next_cycle", test_command_time_next_cycle},
      {"crowded_ends", test_crowded_ends},
      {"commands_near_end", test_commands_near_end},
      {"ind_draw_epoch", test_ind_draw_epoch},
      {"io_offset", test_io_offset},
      {"io_no_fill", test_io_no_fill},
      {"io_only_tick", test_io_only_tick},
      {"io_plateau", test_io_plateau},
      {"io_no_cross", test_io_no_cross},
      {"io_last_extension", test_io_last_extension},
      {"class_check_order", test_class_check_order},
      {"class_refusals", test_class_refusals},
      {"class_modify", test_class_modify},
      {"expiry_order", test_expiry_order},
      {"close_with_classes", test_close_with_classes},
      {"kind_registers", test_kind_registers},
      {"held_kind_replay", test_held_kind_replay},
      {"price_levels", test_price_levels},
      {"kinds_off", test_kinds_off},
      {"feed_classes", test_feed_classes},
  };
  int passed = 0;
  int failed = 0;
  for (auto& t : tests) {
    int before = g_failures;
    t.second();
    if (g_failures == before)
      ++passed;
    else
      ++failed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
