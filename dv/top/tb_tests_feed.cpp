// Mutated feed, stash pressure, tiered ticks and interrupt tests
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <set>

#include "tb_cover.h"
#include "tb_harness.h"
#include "tb_monitor.h"

namespace tb {

namespace {

using bw::RecordFields;

constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr int kStashThreshold = 5;

bool ends_clear(Harness& h, uint64_t ns) {
  for (int i = 0; i < h.params().num_instruments; ++i) {
    int phase = h.model().phase(i);
    if ((phase == bw::PH_CALL || phase == bw::PH_EXTENSION) && h.model().end_time(i) < h.now() + ns) return false;
  }
  return true;
}

void close_every(Harness& h) {
  for (int i = 0; i < h.params().num_instruments; ++i)
    if (h.model().phase(i) != bw::PH_CLOSED) h.command(i, bw::CMD_CLOSE);
}

uint64_t record_messages(const Harness& h) {
  uint64_t count = 0;
  for (auto& kv : h.tally)
    if (kv.first.first == bw::MSG_ACK || kv.first.first == bw::MSG_REJECT) count += kv.second;
  return count;
}

// Every frame gives exactly one acknowledgement or reject
void check_one_message_each(Harness& h, const char* where) {
  uint64_t messages = record_messages(h);
  char text[160];
  std::snprintf(text, sizeof text, "%s: %llu frames gave %llu acknowledgements and rejects", where,
                (unsigned long long)h.frames_sent, (unsigned long long)messages);
  h.check(messages == h.frames_sent, std::string("one message per record: ") + text);
}

double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

// ---------------------------------------------------------------------------
// Mutated feed

// Tier layouts by instrument: one tier, lots of 10, two tiers and four tiers
bw::InstrSetup feed_setup(int instrument, uint64_t end) {
  const int64_t ref = ref_of(instrument);
  bw::InstrSetup s = bw::default_setup(ref);
  switch (instrument % 4) {
    case 1: s.lot_size = 10; break;
    case 2:
      s.tier_count = 2;
      s.tiers[1].lower = ref + 50 * kTick;
      s.tiers[1].tick_size = uint32_t(5 * kTick);
      s.tiers[1].base_tick = uint64_t(s.tiers[1].lower / kTick);
      break;
    case 3: {
      // Ticks of 0.01, 0.02, 0.05 and 0.10; the band covers all four
      s.tier_count = 4;
      s.tiers[1].lower = ref - 300 * kTick;
      s.tiers[1].tick_size = uint32_t(2 * kTick);
      s.tiers[1].base_tick = uint64_t(s.tiers[1].lower / kTick);
      s.tiers[2].lower = ref + 200 * kTick;
      s.tiers[2].tick_size = uint32_t(5 * kTick);
      s.tiers[2].base_tick = s.tiers[1].base_tick + 250;
      s.tiers[3].lower = ref + 1200 * kTick;
      s.tiers[3].tick_size = uint32_t(10 * kTick);
      s.tiers[3].base_tick = s.tiers[2].base_tick + 200;
      break;
    }
    default: break;
  }
  for (int t = 0; t < s.tier_count; ++t) s.tiers[t].recip = bw::tick_recip(s.tiers[t].tick_size);
  // A maximum price far above the tiers, so that 2^40 above a tier is reached below it
  if (instrument % 8 == 7) s.max_price = int64_t(1) << 46;
  s.collar_low = 1004;
  s.collar_high = 1044;
  s.ext_step = 8;
  s.ext_max = 1;
  s.ext_duration = 4000;
  s.end = end;
  return s;
}

void set_traffic(Harness& h, uint64_t pattern) {
  switch (pattern % 4) {
    case 0: h.set_ingress(0.0, 0.0); break;
    case 1: h.set_ingress(0.1, 0.3); break;
    case 2: h.set_ingress(0.02, 0.6); break;
    default: h.set_ingress(0.0, 0.05); break;
  }
  // Long stalls are rare, because simulation time goes with cycles per record
  switch ((pattern / 4) % 8) {
    case 0:
    case 1: h.set_egress(EGRESS_READY); break;
    case 2: h.set_egress(EGRESS_RANDOM, 0.6); break;
    case 3:
    case 4: h.set_egress(EGRESS_BURSTS, 1.0, 40, 20); break;
    case 5:
    case 6: h.set_egress(EGRESS_RANDOM, 0.9); break;
    default: h.set_egress(EGRESS_BURSTS, 1.0, 300, 2000); break;
  }
}

void feed_run(Harness& h, const bw::ClassMix& mix) {
  auto start = std::chrono::steady_clock::now();
  uint64_t records = 100000;
  if (const char* arg = std::getenv("BW_RECORDS")) records = std::strtoull(arg, nullptr, 0);
  const int instruments = h.params().num_instruments;
  Monitor& monitor = *h.monitor;
  bw::Feed feed(h.rng()(), instruments, 0.30);
  // With a class mix every OPEN draws its auction kind, and class faults join the mutations
  feed.set_class_mix(mix);
  const int mutations = mix.on() ? int(bw::MUT_CLASS_END) : int(bw::MUT_COUNT);
  auto setup = [&](int instrument, uint64_t end) {
    bw::InstrSetup s = feed_setup(instrument, end);
    if (mix.on()) s.auction_kind = bw::draw_auction_kind(feed.rng(), mix);
    return s;
  };

  // Every instrument live, ends staggered so that auctions run during the feed. A
  // call lasts about 2,000 ns per instrument, so each instrument sees about a
  // hundred records per auction at either size.
  const uint64_t period = 2000 * uint64_t(instruments) * h.tod_step();
  for (int i = 0; i < instruments; ++i) {
    bw::InstrSetup s = setup(i, h.now() + period + period / 10 * uint64_t(i % 5));
    feed.set_instrument(i, s);
    h.configure_open(i, s);
  }
  h.note("all " + std::to_string(instruments) + " instruments open");

  uint64_t sent[5][bw::MUT_CLASS_END] = {};
  uint64_t pattern = 0;
  uint64_t next_lifecycle = 400;
  for (uint64_t n = 0; n < records && !h.aborted(); ++n) {
    if (n % 4000 == 0) {
      pattern = h.below(32);
      set_traffic(h, pattern);
    }

    // Sequence numbers come from the model, so each frame waits for the one before
    while (!h.ingress_idle()) h.tick();
    bw::FeedFrame frame = feed.next(h.model());
    Frame f;
    f.beats = frame.beats;
    h.send(f);
    ++sent[frame.base_kind >= 1 && frame.base_kind <= 4 ? frame.base_kind : 0][frame.mutation];

    // Reopen handed-off instruments, and now and then close and reopen one
    if (n >= next_lifecycle) {
      next_lifecycle = n + 400;
      for (int i = 0; i < instruments; ++i) {
        if (h.model().phase(i) != bw::PH_HANDED_OFF || h.uniform() >= 0.8) continue;
        double d = h.uniform();
        feed.set_drift(i, d < 0.15 ? 35 : (d < 0.3 ? -35 : 0));
        bw::InstrSetup s = setup(i, h.now() + period / 3 + h.below(period));
        h.stage(s);
        if (h.uniform() < 0.25) {
          h.command(i, bw::CMD_CLOSE);
          feed.forget_instrument(i);
        }
        h.command(i, bw::CMD_OPEN);
      }
    }

    // Quiet points: egress runs free while the feed drains
    if ((n + 1) % 5000 == 0) {
      h.set_egress(EGRESS_READY);
      h.drain();
      if (ends_clear(h, 5000)) {
        h.read_check(bw::REG_ORDERS_LIVE, "ORDERS_LIVE");
        h.read_check(bw::REG_LEVELS_LIVE, "LEVELS_LIVE");
        h.read_check(bw::REG_STASH_USE, "STASH_USE");
        monitor.checkpoint("record " + std::to_string(n + 1));
      }
      check_one_message_each(h, "so far");
      set_traffic(h, pattern);
    }
    if ((n + 1) % 20000 == 0) {
      h.set_egress(EGRESS_READY);
      h.drain();
      if (ends_clear(h, 5000)) h.check_registers();
      set_traffic(h, pattern);
      std::printf("  %llu records, %llu messages checked, %llu uncrosses, %.1f s\n", (unsigned long long)(n + 1),
                  (unsigned long long)h.model().messages_matched(), (unsigned long long)h.model().uncrosses_done(),
                  seconds_since(start));
      std::fflush(stdout);
    }
  }

  // End of the session: counters, one message per record, the whole book
  h.set_egress(EGRESS_RANDOM, 0.8);
  h.drain();
  while (!ends_clear(h, 5000) && !h.aborted()) {
    h.run(1000);
    h.drain();
  }
  h.check_registers();
  check_one_message_each(h, "end of the feed");
  monitor.checkpoint("end of the feed");
  close_every(h);
  h.drain();
  h.check_registers();
  monitor.checkpoint("after closing every instrument");
  h.check(h.model().orders_live() == 0, "every order purged at the end");

  // Report and cover every mutation of every record kind
  static const char* const kinds[5] = {"other", "add", "cancel", "modify", "resync"};
  uint64_t mutated = 0;
  uint64_t total = 0;
  for (int k = 0; k < 5; ++k) {
    std::string line = std::string("  ") + kinds[k] + ":";
    for (int m = 0; m < mutations; ++m) {
      total += sent[k][m];
      if (m) mutated += sent[k][m];
      if (k && m) cover_hit(cover_name("feed", kinds[k], bw::mutation_name(m)), sent[k][m]);
      if (sent[k][m]) line += " " + std::string(bw::mutation_name(m)) + " " + std::to_string(sent[k][m]) + ",";
    }
    if (k) std::printf("%s\n", line.c_str());
  }
  char text[200];
  std::snprintf(text, sizeof text, "%llu records, %.1f%% mutated, %.1f s; ", (unsigned long long)total,
                total ? 100.0 * double(mutated) / double(total) : 0.0, seconds_since(start));
  h.note(text + monitor.summary());
  if (records >= 20000) {
    for (int k = 1; k <= 4; ++k)
      for (int m = 1; m < mutations; ++m)
        if (!sent[k][m])
          h.error(std::string("cover: no ") + kinds[k] + " record with mutation " + bw::mutation_name(m));
    h.check(mutated * 100 >= total * 27 && mutated * 100 <= total * 33, "about 30% of the records mutated");
  }
}

void test_feed(Harness& h) { feed_run(h, bw::ClassMix()); }

// The mutated feed with CO and IO orders in opening and closing auctions and the class faults
void test_feed_kinds(Harness& h) { feed_run(h, kinds_mix()); }

// ---------------------------------------------------------------------------
// Order-ID stash pressure

// Client order IDs of one session that land in chosen buckets. Both bucket hashes are
// CRCs of a fixed-length key and so affine in the ID's bits. A random ID is moved onto
// its buckets by flipping, for each wrong bucket bit, a set of ID bits found once by
// elimination, and every key made is checked against the model's hashes.
class BucketKeys {
 public:
  BucketKeys(Harness& h, int session) : h_(h), session_(session) {
    while ((1 << bits_) < h.params().oid_buckets) ++bits_;
    const int width = 2 * bits_;
    const uint32_t origin = code(0);

    // Reduce the images of the 64 ID bits to one row per bucket bit
    std::vector<std::pair<uint32_t, uint64_t>> rows;
    for (int j = 0; j < 64; ++j) rows.push_back({code(uint64_t(1) << j) ^ origin, uint64_t(1) << j});
    for (int bit = 0; bit < width; ++bit) {
      size_t pivot = size_t(bit);
      while (pivot < rows.size() && !((rows[pivot].first >> bit) & 1u)) ++pivot;
      if (pivot == rows.size()) {
        h.error("order-ID bucket bit " + std::to_string(bit) + " does not depend on the client order ID");
        return;
      }
      std::swap(rows[pivot], rows[size_t(bit)]);
      for (size_t r = 0; r < rows.size(); ++r) {
        if (r != size_t(bit) && ((rows[r].first >> bit) & 1u)) {
          rows[r].first ^= rows[size_t(bit)].first;
          rows[r].second ^= rows[size_t(bit)].second;
        }
      }
    }
    for (int bit = 0; bit < width; ++bit) flip_.push_back(rows[size_t(bit)].second);
  }

  // A new key of the session whose buckets are in t0 and t1
  uint64_t next(const std::vector<uint32_t>& t0, const std::vector<uint32_t>& t1) {
    while (!h_.aborted()) {
      uint32_t want = t0[h_.below(t0.size())] | (t1[h_.below(t1.size())] << bits_);
      uint64_t coid = h_.rng()();
      uint32_t wrong = code(coid) ^ want;
      for (size_t bit = 0; bit < flip_.size(); ++bit)
        if ((wrong >> bit) & 1u) coid ^= flip_[bit];
      if (code(coid) != want) {
        h_.error("a steered client order ID missed its buckets, so the bucket hash is not affine");
        return 0;
      }
      if (coid != 0 && used_.insert(coid).second) return coid;
    }
    return 0;
  }

  // Both tables' buckets of a key, table 1's above table 0's
  uint32_t code(uint64_t coid) const {
    uint32_t a, b;
    bw::Model::oid_hashes(session_, coid, &a, &b);
    const uint32_t mask = (1u << bits_) - 1u;
    return (a & mask) | ((b & mask) << bits_);
  }

 private:
  Harness& h_;
  int session_;
  int bits_ = 0;
  std::vector<uint64_t> flip_;
  std::set<uint64_t> used_;
};

// Raise, mask, read and clear one interrupt bit, checking the irq output at each step
void irq_round(Harness& h, int bit, const char* name) {
  const uint32_t mask = 1u << bit;
  h.check(h.model().irq_raw() & mask, std::string(name) + " raised in the model");
  h.read_check(bw::REG_IRQ_RAW, "IRQ_RAW");
  h.apb_write(bw::REG_IRQ_ENABLE, 0);
  h.read_check(bw::REG_IRQ_STATUS, "IRQ_STATUS");
  h.check(!h.irq(), std::string("irq low with ") + name + " masked");
  h.apb_write(bw::REG_IRQ_ENABLE, mask);
  h.check(h.apb_read(bw::REG_IRQ_STATUS) == mask, std::string("IRQ_STATUS shows ") + name + " alone");
  h.run(2);
  h.check(h.irq(), std::string("irq high with ") + name + " enabled");
  h.apb_write(bw::REG_IRQ_RAW, mask);
  h.read_check(bw::REG_IRQ_RAW, "IRQ_RAW");
  h.read_check(bw::REG_IRQ_STATUS, "IRQ_STATUS");
  h.run(2);
  h.check(h.irq() == bool(h.model().irq_raw() & mask), std::string("irq follows ") + name + " after its clear");
  h.apb_write(bw::REG_IRQ_ENABLE, 0);
  cover_hit(cover_name("irq", name, "round"), h.errors() == 0);
}

void test_stash_pressure(Harness& h) {
  auto start = std::chrono::steady_clock::now();
  Monitor& monitor = *h.monitor;
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  for (int i = 0; i < 2; ++i) {
    bw::InstrSetup s = bw::default_setup(ref_of(i));
    s.end = kFarEnd;
    h.configure_open(i, s);
  }
  h.apb_write(bw::REG_STASH_THRESHOLD, kStashThreshold);

  // Two buckets of each table for 26 keys: 16 ways and 8 stash entries
  const int session = 9;
  uint32_t h0, h1;
  bw::Model::oid_hashes(session, 0x123456, &h0, &h1);
  const uint32_t mask = uint32_t(h.params().oid_buckets - 1);
  const std::vector<uint32_t> t0 = {h0 & mask, (h0 + 77) & mask};
  const std::vector<uint32_t> t1 = {h1 & mask, (h1 + 131) & mask};
  BucketKeys finder(h, session);
  std::vector<uint64_t> keys;
  while (keys.size() < 30 && !h.aborted()) keys.push_back(finder.next(t0, t1));
  if (h.errors()) return;
  char text[120];
  std::snprintf(text, sizeof text, "made 30 keys over two buckets of each order-ID table in %.3f s",
                seconds_since(start));
  h.note(text);

  std::vector<uint64_t> placed;
  int longest_chain = 0;
  int full_rejects = 0;
  for (uint64_t key : keys) {
    std::vector<int> before;
    for (uint64_t k : placed) before.push_back(h.model().oid_location(session, k));
    int live_before = h.model().orders_live();
    uint32_t rejects_before = h.model().reject_count(bw::RSN_ID_TABLE_FULL);
    int stash_before = h.model().oid_stash_used();
    // Let the engine's cached writes settle, so that a reject shows no write at all
    h.run(500);
    uint64_t writes_before = monitor.book_writes();
    RecordFields f = add_order(h, 0, session, 0, price_at(0, 1000), 1);
    f.coid = key;
    h.send_record(f);
    h.drain();
    if (h.model().reject_count(bw::RSN_ID_TABLE_FULL) != rejects_before) {
      // Rejected with the book unchanged: no RAM write, the same live orders and stash
      ++full_rejects;
      if (monitor.active())
        h.check(monitor.book_writes() == writes_before, "ID_TABLE_FULL writes no book RAM");
      h.check(stash_before == bw::kStash, "ID_TABLE_FULL only with the stash full");
      h.check(h.model().orders_live() == live_before, "ID_TABLE_FULL leaves the order count");
      h.read_check(bw::REG_ORDERS_LIVE, "ORDERS_LIVE");
      h.read_check(bw::REG_STASH_USE, "STASH_USE");
      monitor.checkpoint("ID_TABLE_FULL reject");
      continue;
    }
    int moved = 0;
    for (size_t j = 0; j < placed.size(); ++j)
      if (h.model().oid_location(session, placed[j]) != before[j]) ++moved;
    longest_chain = std::max(longest_chain, moved);
    cover_hit("oid_chain_two_keys", moved >= 2);
    placed.push_back(key);
    h.read_check(bw::REG_STASH_USE, "STASH_USE");
    h.read_check(bw::REG_IRQ_RAW, "IRQ_RAW");
    bool high = (h.model().irq_raw() >> bw::IRQ_STASH_HIGH) & 1u;
    if (h.model().oid_stash_used() <= kStashThreshold)
      h.check(!high, "STASH_HIGH clear while the stash holds no more than the threshold");
    else
      h.check(high, "STASH_HIGH raised once the stash holds more than the threshold");
  }
  h.note(std::to_string(placed.size()) + " keys placed, longest displacement moved " + std::to_string(longest_chain) +
         " keys, " + std::to_string(full_rejects) + " ID_TABLE_FULL rejects");
  h.check(longest_chain >= 2, "an insert displaced a chain of keys");
  h.check(full_rejects >= 1, "ID_TABLE_FULL reached");
  h.check(h.model().oid_stash_used() == bw::kStash, "order-ID stash filled to 8");
  irq_round(h, bw::IRQ_TABLE_FULL, "TABLE_FULL");

  // Clearing STASH_HIGH while the stash stays above the threshold leaves it set
  h.apb_write(bw::REG_IRQ_RAW, 1u << bw::IRQ_STASH_HIGH);
  h.read_check(bw::REG_IRQ_RAW, "IRQ_RAW");
  h.check((h.model().irq_raw() >> bw::IRQ_STASH_HIGH) & 1u, "STASH_HIGH stays set while its condition holds");

  // Raise the threshold to the stash use and clear STASH_HIGH, then lower the
  // threshold below the use. STASH_HIGH follows the threshold one cycle late, so the
  // read set up in the cycle after the write finds it clear and the next read set
  const uint32_t stash_high = 1u << bw::IRQ_STASH_HIGH;
  const int errors_before = h.errors();
  h.apb_write(bw::REG_STASH_THRESHOLD, bw::kStash);
  h.apb_write(bw::REG_IRQ_RAW, stash_high);
  h.read_check(bw::REG_IRQ_RAW, "IRQ_RAW");
  h.check(!(h.apb_read(bw::REG_IRQ_RAW) & stash_high), "STASH_HIGH cleared with the stash at the threshold");
  h.apb_write(bw::REG_STASH_THRESHOLD, bw::kStash - 1);
  const uint32_t next_cycle = h.apb_read(bw::REG_IRQ_RAW);
  const uint32_t later = h.apb_read(bw::REG_IRQ_RAW);
  h.check(!(next_cycle & stash_high), "STASH_HIGH read in the cycle after a STASH_THRESHOLD write follows the old threshold");
  h.check(later & stash_high, "STASH_HIGH read two cycles after a STASH_THRESHOLD write follows the new threshold");
  h.read_check(bw::REG_IRQ_RAW, "IRQ_RAW");
  h.apb_write(bw::REG_STASH_THRESHOLD, kStashThreshold);
  cover_hit("stash_high_threshold_lag", h.errors() == errors_before);

  // Delete stash entries and take them again
  std::vector<uint64_t> in_stash;
  for (uint64_t k : placed)
    if (h.model().oid_location(session, k) & (1 << 24)) in_stash.push_back(k);
  h.check(in_stash.size() == size_t(bw::kStash), "eight keys sit in the stash");
  for (size_t j = 0; j < 3 && j < in_stash.size(); ++j) {
    h.send_record(cancel_order(h, 0, session, in_stash[j]));
    h.drain();
    h.read_check(bw::REG_STASH_USE, "STASH_USE");
  }
  placed.erase(std::remove_if(placed.begin(), placed.end(),
                              [&](uint64_t k) {
                                return std::find(in_stash.begin(), in_stash.begin() + 3, k) != in_stash.begin() + 3;
                              }),
               placed.end());
  monitor.checkpoint("three stash entries freed");
  for (int j = 0; j < 3; ++j) {
    uint64_t key = finder.next(t0, t1);
    RecordFields f = add_order(h, 0, session, 1, price_at(0, 1050), 2);
    f.coid = key;
    h.send_record(f);
    h.drain();
    h.check(h.model().oid_location(session, key) >= 0, "a new key takes a freed entry");
    h.read_check(bw::REG_STASH_USE, "STASH_USE");
    placed.push_back(key);
  }
  h.check(h.model().oid_stash_used() == bw::kStash, "the freed stash entries are taken again");
  monitor.checkpoint("stash reused");

  // Empty the table, then clear STASH_HIGH for good
  for (uint64_t k : placed) {
    h.send_record(cancel_order(h, 0, session, k));
    h.drain();
    h.read_check(bw::REG_STASH_USE, "STASH_USE");
  }
  h.check(h.model().oid_stash_used() == 0, "order-ID stash empty");
  irq_round(h, bw::IRQ_STASH_HIGH, "STASH_HIGH");
  monitor.checkpoint("order-ID table emptied");
  h.check_registers();
  close_every(h);
  h.drain();
  h.check_registers();
  std::snprintf(text, sizeof text, "stash_pressure took %.1f s", seconds_since(start));
  h.note(text);
}

// ---------------------------------------------------------------------------
// Level stash pressure

struct LevelKey {
  int instrument;
  int side;
  int index;
};

// Placement of new levels as the specification gives it, to plan the stimulus
class LevelPlanner {
 public:
  LevelPlanner(int instruments, int buckets, int avoid) {
    occ_[0].assign(size_t(buckets), 0);
    occ_[1].assign(size_t(buckets), 0);
    by_bucket_[0].resize(size_t(buckets));
    by_bucket_[1].resize(size_t(buckets));
    for (int i = 0; i < instruments; ++i) {
      for (int index = 0; index < bw::kBandTicks; ++index) {
        uint32_t a, b;
        bw::Model::lvl_hashes(i, index, &a, &b);
        int key = i * bw::kBandTicks + index;
        hash_[0].push_back(int(a & uint32_t(buckets - 1)));
        hash_[1].push_back(int(b & uint32_t(buckets - 1)));
        if (i == avoid) continue;
        by_bucket_[0][size_t(hash_[0].back())].push_back(key);
        by_bucket_[1][size_t(hash_[1].back())].push_back(key);
      }
    }
  }

  int bucket(int table, int instrument, int index) const {
    return hash_[table][size_t(instrument * bw::kBandTicks + index)];
  }
  int occupancy(int table, int b) const { return occ_[table][size_t(b)]; }

  // Where a new level of this key goes: 0 or 1, or 2 for the stash
  int target(int instrument, int index) const {
    int a = bucket(0, instrument, index);
    int b = bucket(1, instrument, index);
    if (occ_[0][size_t(a)] >= bw::kWays && occ_[1][size_t(b)] >= bw::kWays) return 2;
    return occ_[0][size_t(a)] <= occ_[1][size_t(b)] ? 0 : 1;
  }

  void place(int instrument, int side, int index) {
    used_.insert(key(instrument, side, index));
    int t = target(instrument, index);
    if (t < 2) ++occ_[t][size_t(bucket(t, instrument, index))];
    plan.push_back(LevelKey{instrument, side, index});
  }

  void reserve(int instrument, int side, int index) { used_.insert(key(instrument, side, index)); }

  bool free_side(int key_index, int* side) const {
    for (int s = 0; s < 2; ++s) {
      if (!used_.count(uint64_t(key_index) * 2 + uint64_t(s))) {
        *side = s;
        return true;
      }
    }
    return false;
  }

  // Add levels until bucket b of a table holds the target count
  bool raise(int table, int b, int count, std::set<std::pair<int, int>> keep, int depth) {
    if (depth > 12) return false;
    keep.insert({table, b});
    while (occ_[table][size_t(b)] < count) {
      int best = -1;
      int best_side = 0;
      int best_other = -1;
      for (int k : by_bucket_[table][size_t(b)]) {
        int side;
        if (!free_side(k, &side)) continue;
        int other = hash_[1 - table][size_t(k)];
        if (keep.count({1 - table, other})) continue;
        if (best < 0 || occ_[1 - table][size_t(other)] > occ_[1 - table][size_t(best_other)]) {
          best = k;
          best_side = side;
          best_other = other;
        }
      }
      if (best < 0) return false;
      int instrument = best / bw::kBandTicks;
      int index = best % bw::kBandTicks;
      // Table 0 takes ties, table 1 only a strictly emptier bucket
      int need = table == 0 ? occ_[0][size_t(b)] : occ_[1][size_t(b)] + 1;
      if (need > bw::kWays) return false;
      if (occ_[1 - table][size_t(best_other)] < need && !raise(1 - table, best_other, need, keep, depth + 1))
        return false;
      if (target(instrument, index) != table) return false;
      place(instrument, best_side, index);
    }
    return true;
  }

  std::vector<LevelKey> plan;

 private:
  static uint64_t key(int instrument, int side, int index) {
    return uint64_t(instrument * bw::kBandTicks + index) * 2 + uint64_t(side);
  }
  std::vector<int> occ_[2];
  std::vector<int> hash_[2];
  std::vector<std::vector<int>> by_bucket_[2];
  std::set<uint64_t> used_;
};

void test_level_stash(Harness& h) {
  auto start = std::chrono::steady_clock::now();
  Monitor& monitor = *h.monitor;
  const int instruments = h.params().num_instruments;
  const int traded = instruments - 1;
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  for (int i = 0; i < traded; ++i) {
    bw::InstrSetup s = bw::default_setup(ref_of(i));
    s.end = kFarEnd;
    h.configure_open(i, s);
  }
  h.apb_write(bw::REG_STASH_THRESHOLD, kStashThreshold);

  // Nine stash keys share one table 0 bucket; fill it, then each one's table 1 bucket
  LevelPlanner planner(instruments, h.params().lvl_buckets, traded);
  std::vector<LevelKey> stash_keys;
  int b0 = planner.bucket(0, traded, 1100);
  stash_keys.push_back(LevelKey{traded, 0, 1100});
  for (int i = 0; i < traded && stash_keys.size() < 9; ++i)
    for (int index = 0; index < bw::kBandTicks && stash_keys.size() < 9; ++index)
      if (planner.bucket(0, i, index) == b0) {
        bool clash = false;
        for (auto& k : stash_keys) clash |= planner.bucket(1, k.instrument, k.index) == planner.bucket(1, i, index);
        if (!clash) stash_keys.push_back(LevelKey{i, 1, index});
      }
  for (const LevelKey& k : stash_keys) {
    planner.reserve(k.instrument, 0, k.index);
    planner.reserve(k.instrument, 1, k.index);
  }
  bool planned = stash_keys.size() == 9 && planner.raise(0, b0, bw::kWays, {}, 0);
  for (size_t j = 0; planned && j < stash_keys.size(); ++j) {
    std::set<std::pair<int, int>> keep = {{0, b0}};
    planned = planner.raise(1, planner.bucket(1, stash_keys[j].instrument, stash_keys[j].index), bw::kWays, keep, 0);
  }
  h.check(planned, "a level placement plan that fills the level stash");
  if (!planned) return;
  h.note(std::to_string(planner.plan.size()) + " levels planned to fill the buckets of 9 stash keys");

  // The traded instrument ends once the stash is full
  uint64_t build = uint64_t(planner.plan.size() + 40) * 60 + 60000;
  bw::InstrSetup ts = bw::default_setup(ref_of(traded));
  ts.end = h.now() + build;
  h.configure_open(traded, ts);

  for (const LevelKey& k : planner.plan) {
    int64_t price = price_at(k.instrument, k.index);
    h.send_record(add_order(h, k.instrument, k.index % bw::kSessions, k.side, price, 1));
  }
  h.drain();
  h.check(h.model().lvl_stash_used() == 0, "planned levels all sit in ways");
  h.check(h.model().reject_count(bw::RSN_LEVEL_TABLE_FULL) == 0, "no level refused while filling");
  h.read_check(bw::REG_LEVELS_LIVE, "LEVELS_LIVE");
  monitor.checkpoint("buckets filled");

  // Eight stash levels, the first on the traded instrument, then one refused
  std::vector<RecordFields> stash_orders;
  for (size_t j = 0; j < 8; ++j) {
    const LevelKey& k = stash_keys[j];
    RecordFields f = add_order(h, k.instrument, 3, k.side, price_at(k.instrument, k.index), 10);
    if (j > 0) stash_orders.push_back(f);
    h.send_record(f);
    h.drain();
    h.check(h.model().level_location(k.instrument, k.side, k.index) >= (1 << 24), "the level goes to the stash");
    h.read_check(bw::REG_STASH_USE, "STASH_USE");
    h.read_check(bw::REG_IRQ_RAW, "IRQ_RAW");
    bool high = (h.model().irq_raw() >> bw::IRQ_STASH_HIGH) & 1u;
    h.check(high == (h.model().lvl_stash_used() > kStashThreshold), "STASH_HIGH follows the level stash");
  }
  h.check(h.model().lvl_stash_used() == bw::kStash, "level stash filled to 8");
  int live = h.model().levels_live();
  const LevelKey& extra = stash_keys[8];
  h.run(500);
  uint64_t writes_before = monitor.book_writes();
  h.send_record(add_order(h, extra.instrument, 4, extra.side, price_at(extra.instrument, extra.index), 10));
  h.drain();
  if (monitor.active()) h.check(monitor.book_writes() == writes_before, "LEVEL_TABLE_FULL writes no book RAM");
  h.check(h.model().reject_count(bw::RSN_LEVEL_TABLE_FULL) == 1, "a ninth stash level is LEVEL_TABLE_FULL");
  h.check(h.model().levels_live() == live, "LEVEL_TABLE_FULL leaves the levels");
  h.read_check(bw::REG_LEVELS_LIVE, "LEVELS_LIVE");
  monitor.checkpoint("LEVEL_TABLE_FULL reject");

  // Trade the stash level of the traded instrument away against a market sell
  h.send_record(add_order(h, traded, 5, 1, 0, 10, true));
  h.drain();
  while (h.now() < ts.end + 100) h.tick();
  h.drain();
  h.check(h.model().phase(traded) == bw::PH_HANDED_OFF, "the traded instrument uncrossed");
  h.check(h.model().lvl_stash_used() == bw::kStash - 1, "the traded level left the stash");
  h.read_check(bw::REG_STASH_USE, "STASH_USE");
  monitor.checkpoint("stash level traded");

  // The freed entry takes the refused key
  RecordFields retry = add_order(h, extra.instrument, 4, extra.side, price_at(extra.instrument, extra.index), 10);
  stash_orders.push_back(retry);
  h.send_record(retry);
  h.drain();
  h.check(h.model().lvl_stash_used() == bw::kStash, "the freed level stash entry is reused");
  h.read_check(bw::REG_STASH_USE, "STASH_USE");
  h.check_registers();
  monitor.checkpoint("level stash reused");

  // Cancel the only order of four stash levels, then let the close purge the other four
  for (size_t j = 0; j < 4; ++j) {
    const RecordFields& f = stash_orders[j];
    int used = h.model().lvl_stash_used();
    h.send_record(cancel_order(h, f.instrument, f.session, f.coid));
    h.drain();
    h.check(h.model().lvl_stash_used() == used - 1, "a cancel frees its level's stash entry");
    h.read_check(bw::REG_STASH_USE, "STASH_USE");
    h.read_check(bw::REG_LEVELS_LIVE, "LEVELS_LIVE");
    h.read_check(bw::REG_IRQ_RAW, "IRQ_RAW");
  }
  monitor.checkpoint("four stash levels cancelled");
  close_every(h);
  h.drain();
  h.check(h.model().lvl_stash_used() == 0, "level stash empty after closing");
  h.check_registers();
  monitor.checkpoint("after closing");
  char text[80];
  std::snprintf(text, sizeof text, "level_stash took %.1f s", seconds_since(start));
  h.note(text);
}

// ---------------------------------------------------------------------------
// Tiered ticks

struct TierSpec {
  int64_t lower;
  int64_t tick;
};

bw::InstrSetup tiered_setup(int64_t ref, const std::vector<TierSpec>& tiers, int64_t max_price) {
  bw::InstrSetup s = bw::default_setup(ref);
  s.tier_count = int(tiers.size());
  uint64_t base = 0;
  for (size_t t = 0; t < tiers.size(); ++t) {
    if (t > 0) base += uint64_t((tiers[t].lower - tiers[t - 1].lower) / tiers[t - 1].tick);
    s.tiers[t].lower = tiers[t].lower;
    s.tiers[t].tick_size = uint32_t(tiers[t].tick);
    s.tiers[t].recip = bw::tick_recip(uint32_t(tiers[t].tick));
    s.tiers[t].base_tick = base;
  }
  s.max_price = max_price;
  return s;
}

int64_t px(double value) { return int64_t(value * 100.0 + (value >= 0 ? 0.5 : -0.5)) * kTick; }

void test_tiers(Harness& h) {
  Monitor& monitor = *h.monitor;
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_RANDOM, 0.7);
  uint64_t end = h.now() + 400000;

  // Instrument 0: four tiers and a boundary at 12.00 inside the collar
  bw::InstrSetup four =
      tiered_setup(px(11.80), {{px(10.00), px(0.01)}, {px(11.00), px(0.05)}, {px(12.00), px(0.10)}, {px(13.00), px(0.25)}},
                   px(20.00));
  four.collar_low = 1014;
  four.collar_high = 1034;
  four.end = end;
  // Instrument 1: the band spans two tiers
  bw::InstrSetup two = tiered_setup(px(100.00), {{px(0.01), px(0.01)}, {px(100.00), px(0.05)}}, px(1000.00));
  two.end = end + 20000;
  // Instrument 2: the band spans three tiers
  bw::InstrSetup three =
      tiered_setup(px(51.00), {{px(0.01), px(0.01)}, {px(50.00), px(0.02)}, {px(52.00), px(0.05)}}, px(500.00));
  three.end = end + 40000;
  const bw::InstrSetup* setups[3] = {&four, &two, &three};
  for (int i = 0; i < 3; ++i) h.configure_open(i, *setups[i]);

  // Each tier's lower bound, one tick below it, and off-tick prices in every tier
  int off_tick = 0;
  int range = 0;
  for (int i = 0; i < 3; ++i) {
    const bw::InstrSetup& s = *setups[i];
    for (int t = 0; t < s.tier_count; ++t) {
      int64_t lower = s.tiers[t].lower;
      int64_t tick = s.tiers[t].tick_size;
      h.send_record(add_order(h, i, 1, 0, lower, 5));
      cover_hit(cover_name("tier", std::to_string(t), "lower_bound"));
      if (t > 0) h.send_record(add_order(h, i, 1, 1, lower - s.tiers[t - 1].tick_size, 5));
      h.send_record(add_order(h, i, 2, 1, lower + 3 * tick, 5));
      if (tick > 1) {
        h.send_record(add_order(h, i, 2, 0, lower + tick / 2, 5));
        h.send_record(add_order(h, i, 2, 1, lower + 7 * tick + 1, 5));
        off_tick += 2;
        cover_hit(cover_name("tier", std::to_string(t), "off_tick"));
      }
    }
    h.send_record(add_order(h, i, 3, 0, s.tiers[0].lower - kTick, 5));
    h.send_record(add_order(h, i, 3, 1, s.max_price, 5));
    range += 2;
  }
  h.drain();
  h.check(h.model().reject_count(bw::RSN_OFF_TICK) == uint32_t(off_tick), "off-tick prices of every tier refused");
  h.check(h.model().reject_count(bw::RSN_PRICE_RANGE) == uint32_t(range), "prices outside the tiers refused");
  monitor.checkpoint("tier bounds");

  // The band of each instrument in global ticks: band index 0 and 2,047 and the tiers it covers
  for (int i = 0; i < 3; ++i) {
    const bw::InstrSetup& s = *setups[i];
    int64_t ref_tick = 0;
    bw::setup_global_tick(s, s.ref_price, &ref_tick);
    std::set<int> covered;
    for (int index = 0; index < bw::kBandTicks; ++index) {
      int64_t g = ref_tick - bw::kRefIndex + index;
      if (g < 0) continue;
      int tier = 0;
      for (int t = 1; t < s.tier_count; ++t)
        if (g >= int64_t(s.tiers[t].base_tick)) tier = t;
      int64_t price = bw::setup_price_at(s, g);
      if (price >= s.tiers[0].lower && price < s.max_price) covered.insert(tier);
    }
    h.note("instrument " + std::to_string(i) + ": band covers " + std::to_string(covered.size()) + " tiers");
    h.check(int(covered.size()) == s.tier_count, "the band spans every tier of the instrument");
    cover_hit(cover_name("band_over", std::to_string(covered.size()), "tiers"), int(covered.size()) == s.tier_count);
    // Orders at both band edges, through and outside
    int64_t low = bw::setup_price_at(s, ref_tick - bw::kRefIndex);
    int64_t high = bw::setup_price_at(s, ref_tick - bw::kRefIndex + bw::kBandTicks - 1);
    int64_t above = bw::setup_price_at(s, ref_tick - bw::kRefIndex + bw::kBandTicks);
    if (low >= s.tiers[0].lower) h.send_record(add_order(h, i, 4, 0, low, 3));
    h.send_record(add_order(h, i, 4, 1, high, 3));
    if (above < s.max_price) {
      h.send_record(add_order(h, i, 5, 0, above, 2));
      h.send_record(add_order(h, i, 5, 1, above, 2));
    }
  }
  h.drain();

  // Instrument 0 crosses across the boundary at 12.00, inside the collar
  h.send_record(add_order(h, 0, 6, 0, px(12.10), 40));
  h.send_record(add_order(h, 0, 6, 0, px(11.95), 30));
  h.send_record(add_order(h, 0, 7, 1, px(11.90), 35));
  h.send_record(add_order(h, 0, 7, 1, px(12.00), 30));
  // Instruments 1 and 2 cross at the tier boundary
  h.send_record(add_order(h, 1, 6, 0, px(100.05), 20));
  h.send_record(add_order(h, 1, 7, 1, px(99.99), 20));
  h.send_record(add_order(h, 2, 6, 0, px(52.05), 20));
  h.send_record(add_order(h, 2, 7, 1, px(51.98), 20));
  h.drain();
  monitor.checkpoint("tier books built");
  h.clear_seen();
  while (h.now() < end + 40100) h.tick();
  h.drain();
  int results = 0;
  for (auto& m : h.seen()) {
    if (m.msg[0] != bw::MSG_AUCTION && m.msg[0] != bw::MSG_EXTENSION) continue;
    ++results;
    h.note("instrument " + std::to_string(m.msg[4]) + ": " + bw::describe_msg(m.msg));
  }
  h.check(results == 3, "three auctions over tiered bands");
  monitor.checkpoint("after the tiered auctions");
  h.check_registers();
  close_every(h);
  h.drain();
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Counters and interrupts

void test_interrupts(Harness& h) {
  Monitor& monitor = *h.monitor;
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  h.apb_write(bw::REG_IRQ_ENABLE, 0);

  // COMMAND_DONE
  bw::InstrSetup s0 = bw::default_setup(ref_of(0));
  s0.end = kFarEnd;
  h.configure_open(0, s0);
  irq_round(h, bw::IRQ_COMMAND_DONE, "COMMAND_DONE");

  // CONFIG_ERROR: a command of code 0 is refused
  h.apb_write(bw::REG_CMD, 0);
  irq_round(h, bw::IRQ_CONFIG_ERROR, "CONFIG_ERROR");

  // QUARANTINE: a sequence gap
  RecordFields gap = add_order(h, 0, 11, 0, price_at(0, 1000), 1);
  gap.seq += 5;
  h.send_record(gap);
  h.drain();
  h.read_check(bw::REG_QUARANTINE, "QUARANTINE");
  irq_round(h, bw::IRQ_QUARANTINE, "QUARANTINE");
  RecordFields resync;
  resync.kind = bw::KIND_RESYNC;
  resync.session = 11;
  resync.seq = 500;
  h.set_seq(11, 501);
  h.send_record(resync);
  h.drain();
  h.read_check(bw::REG_QUARANTINE, "QUARANTINE");

  // TABLE_FULL and STASH_HIGH: seventeen keys on one bucket pair
  h.apb_write(bw::REG_STASH_THRESHOLD, 7);
  uint32_t a, b;
  bw::Model::oid_hashes(12, 0x777000, &a, &b);
  const uint32_t mask = uint32_t(h.params().oid_buckets - 1);
  BucketKeys finder(h, 12);
  std::vector<uint64_t> keys;
  while (keys.size() < 17 && !h.aborted()) keys.push_back(finder.next({a & mask}, {b & mask}));
  for (uint64_t key : keys) {
    RecordFields f = add_order(h, 0, 12, 1, price_at(0, 1040), 1);
    f.coid = key;
    h.send_record(f);
  }
  h.drain();
  h.check(h.model().reject_count(bw::RSN_ID_TABLE_FULL) == 1, "the seventeenth key is ID_TABLE_FULL");
  h.read_check(bw::REG_IRQ_RAW, "IRQ_RAW");
  h.check(((h.model().irq_raw() >> bw::IRQ_STASH_HIGH) & 1u) == 1u, "STASH_HIGH above a threshold of 7");
  irq_round(h, bw::IRQ_TABLE_FULL, "TABLE_FULL");
  for (uint64_t key : keys) h.send_record(cancel_order(h, 0, 12, key));
  h.drain();
  irq_round(h, bw::IRQ_STASH_HIGH, "STASH_HIGH");

  // HOLD_OVERFLOW: egress held while an uncross waits, and 260 records behind it
  bw::InstrSetup s1 = bw::default_setup(ref_of(1));
  s1.end = h.now() + 60000;
  h.configure_open(1, s1);
  // More execution reports than egress can buffer, so the uncross waits for it
  for (int k = 0; k < 80; ++k) {
    h.send_record(add_order(h, 1, 1, 0, price_at(1, 1030), 1));
    h.send_record(add_order(h, 1, 2, 1, price_at(1, 1020), 1));
  }
  h.drain();
  h.set_egress(EGRESS_BLOCK);
  while (h.now() < s1.end + 200) h.tick();
  for (int k = 0; k < 260; ++k) h.send_record(add_order(h, 1, k % 8, k % 2, price_at(1, 1000 + k % 40), 1));
  h.run(6000);
  h.set_egress(EGRESS_READY);
  h.drain();
  h.check(h.model().hold_full_seen() >= 1, "records past the hold queue refused");
  irq_round(h, bw::IRQ_HOLD_OVERFLOW, "HOLD_OVERFLOW");

  // Counters: each reason against the model, then a clearing write
  h.check_registers();
  for (int reason = 1; reason < bw::RSN_COUNT; ++reason) {
    if (!h.model().reject_count(reason)) continue;
    h.apb_write(bw::REG_REJECT_COUNT + 4 * uint32_t(reason), 0x1234, uint32_t(h.below(16)));
    h.read_check(bw::REG_REJECT_COUNT + 4 * uint32_t(reason), "REJECT_COUNT");
  }
  monitor.checkpoint("end of the interrupt test");
  close_every(h);
  h.drain();
  h.check_registers();
}

}  // namespace

void register_feed_tests(std::map<std::string, TestFn>& registry) {
  registry["feed"] = test_feed;
  registry["feed_kinds"] = test_feed_kinds;
  registry["stash_pressure"] = test_stash_pressure;
  registry["level_stash"] = test_level_stash;
  registry["tiers"] = test_tiers;
  registry["interrupts"] = test_interrupts;
}

}  // namespace tb
