// Generated and measured top-level tests
#include <algorithm>
#include <cstdio>
#include <set>

#include "tb_harness.h"
#include "tb_monitor.h"

namespace tb {

namespace {

using bw::RecordFields;

constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr int kBudgetSlack = 64;

void open_all(Harness& h, int count, uint64_t end) {
  for (int i = 0; i < count; ++i) {
    bw::InstrSetup s = bw::default_setup(ref_of(i));
    s.end = end;
    h.configure_open(i, s);
  }
}

void close_all(Harness& h) {
  for (int i = 0; i < h.params().num_instruments; ++i) {
    int phase = h.model().phase(i);
    if (phase != bw::PH_CLOSED) h.command(i, bw::CMD_CLOSE);
  }
}

// ---------------------------------------------------------------------------
// Random sessions with faults, held records, ends and backpressure

struct LiveOrder {
  int instrument;
  int session;
  uint64_t coid;
};

// Registers are compared only while no end can fire during the reads
bool no_end_within(Harness& h, uint64_t ns) {
  for (int i = 0; i < h.params().num_instruments; ++i) {
    int phase = h.model().phase(i);
    if ((phase == bw::PH_CALL || phase == bw::PH_EXTENSION) && h.model().end_time(i) < h.now() + ns) return false;
  }
  return true;
}

// Whether a limit price is in its instrument's band
bool in_band(Harness& h, int instrument, int64_t price) {
  int reason = 0;
  int64_t global = 0;
  if (!h.model().price_to_tick(instrument, price, &reason, &global)) return false;
  int64_t index = global - h.model().band_base(instrument);
  return index >= 0 && index < bw::kBandTicks;
}

// With a class mix, each OPEN stages a drawn auction kind and valid adds carry CO and IO
// orders where the kind takes them; without one the stimulus is that of release 1.0
void random_session(Harness& h, uint64_t records, double invalid_share, bool lifecycle, double hold_bias,
                    const bw::ClassMix& mix = bw::ClassMix()) {
  const int instruments = h.params().num_instruments;
  Monitor& monitor = *h.monitor;
  std::vector<LiveOrder> live;
  std::vector<bool> quarantined(bw::kSessions, false);
  // A drift moves an instrument's prices so that some auctions land outside the collar
  std::vector<int> drift(size_t(instruments), 0);

  // Configure every instrument, some with tiers and lots
  for (int i = 0; i < instruments; ++i) {
    bw::InstrSetup s = bw::default_setup(ref_of(i));
    if (i % 4 == 1) s.lot_size = 10;
    if (i % 4 == 2) {
      // Second tier of 0.05 from ref + 0.50, continuous in global ticks
      s.tier_count = 2;
      s.tiers[1].lower = ref_of(i) + 50 * kTick;
      s.tiers[1].tick_size = 5 * kTick;
      s.tiers[1].recip = bw::tick_recip(s.tiers[1].tick_size);
      s.tiers[1].base_tick = uint64_t(s.tiers[1].lower / kTick);
    }
    s.collar_low = 1004;
    s.collar_high = 1044;
    s.ext_step = 8;
    s.ext_max = 1;
    s.ext_duration = 4000;
    s.end = h.now() + 20000 + 4000 * uint64_t(i % 3);
    if (mix.on()) s.auction_kind = bw::draw_auction_kind(h.rng(), mix);
    h.configure_open(i, s);
  }

  auto pick_price = [&](int instrument, int side) {
    double u = h.uniform();
    int offset;
    if (u < 0.04) {
      offset = side == 0 ? 1100 + int(h.below(50)) : -1100 - int(h.below(50));  // through
    } else if (u < 0.07) {
      offset = side == 0 ? -1100 - int(h.below(50)) : 1100 + int(h.below(50));  // outside
    } else {
      offset = (side == 0 ? int(h.below(40)) - 25 : int(h.below(40)) - 15) + drift[size_t(instrument)];
    }
    int64_t price = ref_of(instrument) + int64_t(offset) * kTick;
    if (instrument % 4 == 2 && price >= ref_of(instrument) + 50 * kTick)
      price -= (price - ref_of(instrument) - 50 * kTick) % (5 * kTick);
    return price;
  };

  uint64_t next_report = 10000;
  uint64_t next_lifecycle = 400;
  for (uint64_t n = 0; n < records && !h.aborted(); ++n) {
    // Vary the ingress and egress patterns
    if (n % 4000 == 0) {
      int pattern = int(h.below(4));
      if (pattern == 0) h.set_ingress(0.0, 0.0);
      if (pattern == 1) h.set_ingress(0.1, 0.3);
      if (pattern == 2) h.set_ingress(0.02, 0.6);
      if (pattern == 3) h.set_ingress(0.0, 0.05);
      int egress = int(h.below(5));
      if (egress == 4) h.set_egress(EGRESS_BURSTS, 1.0, 300, 3000);
      if (egress == 0) h.set_egress(EGRESS_READY);
      if (egress == 1) h.set_egress(EGRESS_RANDOM, 0.6);
      if (egress == 2) h.set_egress(EGRESS_BURSTS, 1.0, 40, 20);
      if (egress == 3) h.set_egress(EGRESS_RANDOM, 0.9);
    }

    // Keep the ingress queue short so stamps follow the traffic
    while (!h.ingress_idle() && h.aborted() == false) {
      h.tick();
      if (h.ingress_idle()) break;
    }

    int session = int(h.below(bw::kSessions));
    int instrument = int(h.below(uint64_t(instruments)));
    if (hold_bias > 0.0 && h.uniform() < hold_bias) {
      // Aim at an instrument that is uncrossing, so that its records are held
      for (int i = 0; i < instruments; ++i)
        if (h.model().phase(i) == bw::PH_UNCROSS) instrument = i;
    }
    RecordFields f;
    Fault fault;
    bool consumes = true;

    // A quarantined session is resynchronized first
    if (quarantined[size_t(session)] && h.uniform() < 0.7) {
      f.kind = bw::KIND_RESYNC;
      f.session = session;
      f.seq = h.peek_seq(session) + uint32_t(h.below(3));
      h.set_seq(session, f.seq + 1);
      quarantined[size_t(session)] = false;
      h.send_record(f);
      continue;
    }

    double u = h.uniform();
    bool valid = h.uniform() >= invalid_share;
    if (u < 0.55 || (live.size() < 50 && u < 0.9)) {
      int side = int(h.below(2));
      bool market = h.uniform() < 0.1;
      uint32_t lot = instrument % 4 == 1 ? 10 : 1;
      uint32_t qty = lot * uint32_t(1 + h.below(20));
      f.kind = bw::KIND_ADD;
      f.instrument = instrument;
      f.session = session;
      f.side = side;
      f.otype = market ? 1 : 0;
      f.price = market ? 0 : pick_price(instrument, side);
      f.qty = qty;
      if (h.uniform() < 0.1) f.disp = qty / 2;
      f.coid = h.new_coid();
      if (mix.on())
        f.order_class = bw::draw_class(h.rng(), mix, h.model().auction_kind(instrument), market,
                                       !market && in_band(h, instrument, f.price));
    } else if (u < 0.92 && !live.empty()) {
      size_t k = size_t(h.below(live.size()));
      LiveOrder o = live[k];
      live[k] = live.back();
      live.pop_back();
      f.kind = bw::KIND_CANCEL;
      f.instrument = o.instrument;
      f.session = o.session;
      f.coid = o.coid;
      session = o.session;
      if (quarantined[size_t(session)]) continue;
    } else if (u < 0.95) {
      f.kind = bw::KIND_CANCEL;
      f.instrument = instrument;
      f.session = session;
      f.coid = h.new_coid();
    } else if (u < 0.97) {
      f.kind = bw::KIND_MODIFY;
      f.instrument = instrument;
      f.session = session;
      f.side = int(h.below(2));
      f.price = pick_price(instrument, f.side);
      f.qty = 10;
      f.coid = h.new_coid();
    } else {
      f.kind = bw::KIND_RESYNC;
      f.session = session;
      f.seq = h.peek_seq(session);
      h.set_seq(session, f.seq + 1);
      quarantined[size_t(session)] = false;
      h.send_record(f);
      continue;
    }
    f.seq = h.peek_seq(session);

    bool was_quarantined = quarantined[size_t(session)];
    if (!valid) {
      switch (h.below(19)) {
        case 15:
          fault.reserved_byte = int(h.uniform() < 0.5 ? 6 + h.below(2) : 40 + h.below(20));
          fault.reserved_value = uint8_t(1 + h.below(255));
          // Byte 6 of an add or modify is the order class, so a fault there is a class above IO
          if (fault.reserved_byte == bw::kClassByte && (f.kind == bw::KIND_ADD || f.kind == bw::KIND_MODIFY))
            fault.reserved_value = uint8_t(bw::CLASS_IO + 1 + fault.reserved_value % (255 - bw::CLASS_IO));
          break;
        case 16:
          if (f.kind == bw::KIND_ADD) f.side = 2 + int(h.below(5));
          break;
        case 17:
          if (f.kind == bw::KIND_ADD && f.instrument % 4 == 1) f.qty += 3;
          break;
        case 18:
          if (f.kind == bw::KIND_ADD && !live.empty()) {
            const LiveOrder& o = live[size_t(h.below(live.size()))];
            f.session = o.session;
            session = o.session;
            f.coid = o.coid;
            f.seq = h.peek_seq(session);
          }
          break;
        case 0: fault.flip_bit = int(h.below(512)); consumes = false; break;
        case 1: fault.beats = 1 + int(h.below(7)); consumes = false; break;
        case 2: fault.beats = 9 + int(h.below(2)); consumes = false; break;
        case 3: fault.bad_crc = true; consumes = false; break;
        case 4:
          if (f.seq > 4) f.seq -= 1 + uint32_t(h.below(3));
          else fault.bad_crc = true;
          consumes = false;
          break;
        case 5:
          f.seq += 1 + uint32_t(h.below(3));
          consumes = false;
          quarantined[size_t(session)] = true;
          break;
        case 6:
          if (f.kind == bw::KIND_ADD && !f.otype) f.price += kTick / 2;
          break;
        case 7:
          if (f.kind == bw::KIND_ADD && !f.otype) f.price = -f.price;
          break;
        case 8: f.qty = 0; break;
        case 9: f.qty = 1000000001u; break;
        case 10: f.instrument = instruments + int(h.below(100)); break;
        case 11: fault.user_beat = int(h.below(8)); consumes = false; break;
        case 12:
          fault.keep_beat = 6 + int(h.below(2));
          fault.keep_mask = 0x7F;
          consumes = false;
          break;
        case 13: f.session = 16 + int(h.below(200)); consumes = false; break;
        default: f.kind = h.uniform() < 0.5 ? 0 : 5 + int(h.below(10)); consumes = false; break;
      }
    }
    if (was_quarantined) consumes = false;
    if (consumes) h.set_seq(session, h.peek_seq(session) + 1);
    if (valid && f.kind == bw::KIND_ADD && !was_quarantined)
      live.push_back(LiveOrder{f.instrument, f.session, f.coid});
    h.send_record(f, fault);

    // Reopen handed-off instruments and now and then close and reopen one
    if (lifecycle && n >= next_lifecycle) {
      next_lifecycle = n + 400;
      for (int i = 0; i < instruments; ++i) {
        int phase = h.model().phase(i);
        if (phase == bw::PH_HANDED_OFF && h.uniform() < 0.8) {
          double d = h.uniform();
          drift[size_t(i)] = d < 0.15 ? 35 : (d < 0.3 ? -35 : 0);
          bw::InstrSetup s = bw::default_setup(ref_of(i));
          s.end = h.now() + 10000 + h.below(30000);
          if (mix.on()) s.auction_kind = bw::draw_auction_kind(h.rng(), mix);
          h.stage(s);
          if (h.uniform() < 0.25) {
            h.command(i, bw::CMD_CLOSE);
            h.command(i, bw::CMD_OPEN);
          } else {
            h.command(i, bw::CMD_OPEN);
          }
        }
      }
    }
    if ((n + 1) % 2000 == 0) {
      // Compare the book's counters whenever no end can fire during the reads
      h.drain();
      if (no_end_within(h, 200)) {
        h.read_check(bw::REG_ORDERS_LIVE, "ORDERS_LIVE");
        h.read_check(bw::REG_LEVELS_LIVE, "LEVELS_LIVE");
        h.read_check(bw::REG_STASH_USE, "STASH_USE");
        monitor.checkpoint("record " + std::to_string(n + 1));
      }
    }
    if (n + 1 >= next_report) {
      next_report += 10000;
      h.drain();
      if (no_end_within(h, 5000)) {
        h.check_registers();
        std::printf("  registers compared\n");
      }
      std::printf("  %llu records sent, %llu messages checked, %llu uncrosses\n", (unsigned long long)(n + 1),
                  (unsigned long long)h.model().messages_matched(), (unsigned long long)h.model().uncrosses_done());
      std::fflush(stdout);
    }
  }
  h.set_egress(EGRESS_RANDOM, 0.8);
  h.drain();
  if (no_end_within(h, 5000)) h.check_registers();
  monitor.checkpoint("end of the session");
  close_all(h);
  h.drain();
  h.check_registers();
  monitor.checkpoint("after closing every instrument");
  h.check(h.model().orders_live() == 0, "every order purged at the end");
}

void test_random(Harness& h) {
  uint64_t records = 100000;
  if (const char* arg = std::getenv("BW_RECORDS")) records = std::strtoull(arg, nullptr, 0);
  random_session(h, records, 0.2, true, 0.0);
  h.note("random session: " + std::to_string(h.model().uncrosses_done()) + " uncrosses, " +
         std::to_string(h.model().messages_matched()) + " messages");
}

// Records aimed at uncrossing instruments, so that hold lists grow and overflow
// The random session with a share of CO and IO orders in opening and closing auctions
void test_random_kinds(Harness& h) {
  uint64_t records = 100000;
  if (const char* arg = std::getenv("BW_RECORDS")) records = std::strtoull(arg, nullptr, 0);
  random_session(h, records, 0.2, true, 0.0, kinds_mix());
  h.note("random session with CO and IO orders: " + std::to_string(h.model().uncrosses_done()) + " uncrosses, " +
         std::to_string(h.model().messages_matched()) + " messages");
}

void test_random_hold(Harness& h) {
  uint64_t records = 30000;
  if (const char* arg = std::getenv("BW_RECORDS")) records = std::strtoull(arg, nullptr, 0);
  random_session(h, records, 0.2, true, 0.6);
  h.note("held-record session: " + std::to_string(h.model().hold_full_seen()) + " hold-full rejects");
}

// ---------------------------------------------------------------------------
// Ingress rate with the store 75% full and a fifth invalid

void tready_run(Harness& h, const bw::ClassMix& mix) {
  const int instruments = h.params().num_instruments;
  const int target_live = h.params().num_orders * 3 / 4;
  const int levels_per_side = std::max(1, (h.params().num_levels * 7 / 8) / (2 * instruments));
  if (mix.on()) {
    // Opening and closing auctions only, so that every passive add may carry a class
    bw::ClassMix kinds = mix;
    kinds.volatility = 0.0;
    for (int i = 0; i < instruments; ++i) {
      bw::InstrSetup s = bw::default_setup(ref_of(i));
      s.end = kFarEnd;
      s.auction_kind = bw::draw_auction_kind(h.rng(), kinds);
      h.configure_open(i, s);
    }
  } else {
    open_all(h, instruments, kFarEnd);
  }
  auto with_class = [&](RecordFields f) {
    if (mix.on()) f.order_class = bw::draw_class(h.rng(), mix, h.model().auction_kind(f.instrument), false, true);
    return f;
  };
  std::vector<LiveOrder> live;
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);

  auto passive = [&](int instrument, int side) {
    int offset = 1 + int(h.below(uint64_t(levels_per_side)));
    return price_at(instrument, side == 0 ? bw::kRefIndex - offset : bw::kRefIndex + offset);
  };

  // Fill the store
  for (int k = 0; k < target_live; ++k) {
    int instrument = k % instruments;
    int side = (k / instruments) % 2;
    RecordFields f = with_class(add_order(h, instrument, k % bw::kSessions, side, passive(instrument, side), 10));
    live.push_back(LiveOrder{instrument, f.session, f.coid});
    h.send_record(f);
  }
  h.drain();
  h.check(h.model().orders_live() == target_live, "store filled to 75%");
  h.note("store holds " + std::to_string(h.model().orders_live()) + " orders on " +
         std::to_string(h.model().levels_live()) + " levels");

  uint64_t records = 200000;
  if (const char* arg = std::getenv("BW_RECORDS")) records = std::strtoull(arg, nullptr, 0);
  h.tready_low_cycles = 0;
  h.counted_cycles = 0;
  h.count_tready = true;
  for (uint64_t n = 0; n < records && !h.aborted(); ++n) {
    while (!h.ingress_idle()) {
      h.tick();
      if (h.ingress_idle()) break;
    }
    int session = int(h.below(bw::kSessions));
    RecordFields f;
    Fault fault;
    if (n % 5 == 4) {
      // One in five invalid: framing, CRC, field and range faults
      int instrument = int(h.below(uint64_t(instruments)));
      f = add_order(h, instrument, session, 0, passive(instrument, 0), 10);
      switch (h.below(6)) {
        case 0: fault.bad_crc = true; h.set_seq(session, f.seq); break;
        case 1: fault.beats = 4; h.set_seq(session, f.seq); break;
        case 2: f.price += kTick / 2; break;
        case 3: f.qty = 0; break;
        case 4: f.instrument = instruments + 3; break;
        default:
          if (f.seq > 1) f.seq -= 1;
          else fault.bad_crc = true;
          h.set_seq(session, f.seq + (fault.bad_crc ? 0 : 1));
          break;
      }
      h.send_record(f, fault);
      continue;
    }
    if (int(live.size()) >= target_live || (live.size() > 0 && h.uniform() < 0.5 && int(live.size()) > target_live - 8)) {
      size_t k = size_t(h.below(live.size()));
      LiveOrder o = live[k];
      live[k] = live.back();
      live.pop_back();
      h.send_record(cancel_order(h, o.instrument, o.session, o.coid));
    } else {
      int instrument = int(h.below(uint64_t(instruments)));
      int side = int(h.below(2));
      RecordFields a = with_class(add_order(h, instrument, session, side, passive(instrument, side), 10));
      live.push_back(LiveOrder{instrument, a.session, a.coid});
      h.send_record(a);
    }
    if ((n + 1) % 20000 == 0) {
      std::printf("  %llu records, tready low on %llu of %llu cycles\n", (unsigned long long)(n + 1),
                  (unsigned long long)h.tready_low_cycles, (unsigned long long)h.counted_cycles);
      std::fflush(stdout);
    }
  }
  h.wait_ingress_idle();
  h.count_tready = false;
  double share = h.counted_cycles ? double(h.tready_low_cycles) / double(h.counted_cycles) : 1.0;
  char text[160];
  std::snprintf(text, sizeof text, "tready low on %.3f%% of %llu cycles (target at most 2%%)", 100.0 * share,
                (unsigned long long)h.counted_cycles);
  h.note(text);
  h.check(share <= 0.02, std::string("ingress rate target missed: ") + text);
  h.drain();
  h.check_registers();
}

void test_tready(Harness& h) { tready_run(h, bw::ClassMix()); }

// The ingress rate with a share of CO and IO orders among the adds
void test_tready_kinds(Harness& h) { tready_run(h, kinds_mix()); }

// ---------------------------------------------------------------------------
// Decision latency against L + 64

// Time to build a book of this many records before its end
uint64_t build_time(Harness& h, int records) {
  return (uint64_t(records) * 16 + 5000) * h.tod_step() + 40000;
}

void latency_case(Harness& h, int instrument, int buy_levels, int sell_levels) {
  uint64_t end = h.now() + build_time(h, buy_levels + sell_levels);
  bw::InstrSetup s = bw::default_setup(ref_of(instrument));
  s.end = end;
  h.configure_open(instrument, s);
  for (int k = 0; k < buy_levels; ++k)
    h.send_record(add_order(h, instrument, 1, 0, price_at(instrument, 700 + k), 10));
  for (int k = 0; k < sell_levels; ++k)
    h.send_record(add_order(h, instrument, 2, 1, price_at(instrument, 600 + 2 * k), 10));
  h.drain();
  h.check(h.now() + 1000 < end, "book built before the end");
  int distinct = h.model().distinct_prices(instrument);
  h.clear_seen();
  h.watch_time(end);
  uint64_t done_before = h.model().uncrosses_done();
  while (h.model().uncrosses_done() == done_before || h.model().pending() > 0) {
    h.tick();
    if (h.now() > end + 1000000) break;
  }
  h.drain();
  uint64_t result_cycle = 0;
  for (auto& s2 : h.seen())
    if ((s2.msg[0] == bw::MSG_AUCTION || s2.msg[0] == bw::MSG_EXTENSION) && !result_cycle) result_cycle = s2.cycle;
  h.check(result_cycle != 0, "auction result seen");
  uint64_t first_beat = result_cycle - 1;
  uint64_t latency = first_beat - h.watch_cycle();
  // The first beat of the result comes after the decision, so holding it to L + 64 is stricter
  uint64_t budget = uint64_t(distinct) + kBudgetSlack;
  char text[200];
  std::snprintf(text, sizeof text,
                "L = %d: auction result first beat %llu cycles after the end (budget L + 64 = %llu)", distinct,
                (unsigned long long)latency, (unsigned long long)budget);
  h.note(text);
  h.check(latency <= budget, std::string("decision latency target missed: ") + text);
  h.command(instrument, bw::CMD_CLOSE);
  h.drain();
}

void test_latency(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  latency_case(h, 0, 1, 1);
  latency_case(h, 1, 300, 300);
  latency_case(h, 2, 500, 400);
}

// ---------------------------------------------------------------------------
// Allocation rate: one execution report every 2 cycles

void alloc_rate_case(Harness& h, int instrument, int levels) {
  uint64_t end = h.now() + build_time(h, 800);
  bw::InstrSetup s = bw::default_setup(ref_of(instrument));
  s.end = end;
  h.configure_open(instrument, s);
  const int per_side = 400;
  const int per_level = per_side / levels;
  for (int k = 0; k < per_side; ++k) {
    int buy_index = 1100 + k / per_level;
    int sell_index = 600 + k / per_level;
    h.send_record(add_order(h, instrument, 3, 0, price_at(instrument, buy_index), 5));
    h.send_record(add_order(h, instrument, 4, 1, price_at(instrument, sell_index), 5));
  }
  h.drain();
  h.clear_seen();
  while (h.now() < end) h.tick();
  h.drain();
  std::vector<uint64_t> cycles;
  for (auto& m : h.seen())
    if (m.msg[0] == bw::MSG_EXEC) cycles.push_back(m.cycle);
  h.check(cycles.size() == size_t(2 * per_side), "every order filled");
  if (cycles.size() > 10) {
    // The sustained rate is taken over the middle 80% of the reports
    double interval = middle_interval(cycles);
    double overall = double(cycles.back() - cycles.front()) / double(cycles.size() - 1);
    char text[200];
    std::snprintf(text, sizeof text,
                  "%s: %zu execution reports, one every %.3f cycles sustained, %.3f overall (target 2)",
                  levels == per_side ? "every order alone on its level"
                  : levels == 1      ? "one level a side"
                                     : "four levels a side, both sides moving together",
                  cycles.size(), interval, overall);
    h.note(text);
    h.check(interval <= 2.0, std::string("allocation rate target missed, ") + text);
  }
}

void test_alloc_rate(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  alloc_rate_case(h, 0, 1);
  alloc_rate_case(h, 1, 400);
  // Both walkers move to a new level of 100 orders after the same fill count
  alloc_rate_case(h, 2, 4);
}

// ---------------------------------------------------------------------------
// Hold queue filling and overflowing while another instrument flows

void test_hold_overflow(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  uint64_t end = h.now() + build_time(h, 1900);
  bw::InstrSetup a = bw::default_setup(ref_of(0));
  a.end = end;
  h.configure_open(0, a);
  bw::InstrSetup b = bw::default_setup(ref_of(1));
  b.end = kFarEnd;
  h.configure_open(1, b);

  // A long allocation for instrument 0: 950 orders a side, all filled
  const int per_side = 950;
  for (int k = 0; k < per_side; ++k) {
    h.send_record(add_order(h, 0, k % 8, 0, price_at(0, 1030 + k % 30), 1));
    h.send_record(add_order(h, 0, 8 + k % 8, 1, price_at(0, 1000 + k % 30), 1));
  }
  h.drain();
  h.clear_seen();
  while (h.now() < end + 20) h.tick();

  // 300 records for the uncrossing instrument, with 60 for another among them
  int held_records = 300;
  int other = 0;
  for (int k = 0; k < held_records; ++k) {
    h.send_record(add_order(h, 0, 0, 0, price_at(0, 1024), 1));
    if (k % 5 == 0) {
      h.send_record(add_order(h, 1, 1, 0, price_at(1, 1000), 1));
      ++other;
    }
  }
  h.wait_ingress_idle();
  h.drain();

  uint64_t hold_full = 0;
  uint64_t other_acks_before_done = 0;
  bool done = false;
  for (auto& m : h.seen()) {
    if (m.msg[0] == bw::MSG_REJECT && m.msg[2] == bw::RSN_HOLD_FULL) ++hold_full;
    if (m.msg[0] == bw::MSG_STATE && m.msg[4] == 0 && m.msg[2] == bw::PH_HANDED_OFF) done = true;
    if (!done && m.msg[0] == bw::MSG_ACK && m.msg[4] == 1) ++other_acks_before_done;
  }
  h.note("hold-full rejects " + std::to_string(hold_full) + ", other instrument acks during the uncross " +
         std::to_string(other_acks_before_done));
  h.check(hold_full == uint64_t(held_records - h.params().hold_depth),
          "exactly the records past 256 are rejected with HOLD_FULL");
  h.check(other_acks_before_done > 0, "the other instrument's records flowed during the uncross");
  uint32_t hold_use = h.apb_read(bw::REG_HOLD_USE);
  h.check(((hold_use >> 16) & 0x1FF) == uint32_t(h.params().hold_depth), "HOLD_USE high-water mark is 256");
  h.check(h.model().irq_raw() & (1u << bw::IRQ_HOLD_OVERFLOW), "hold overflow interrupt raised");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Reset in mid-traffic, then an access on both ports in the first cycle

void test_reset_mid(Harness& h) {
  open_all(h, 2, h.now() + 30000);
  h.set_ingress(0.05, 0.1);
  h.set_egress(EGRESS_RANDOM, 0.7);
  for (int k = 0; k < 300; ++k) {
    int instrument = k % 2;
    h.send_record(add_order(h, instrument, k % 16, k % 2, price_at(instrument, 1014 + int(h.below(20))), 10));
  }
  h.run(1200 + h.below(400));
  h.note("reset in mid-traffic");
  h.reset(5, false);

  // First cycle after reset: a record on ingress and a read on APB
  RecordFields f;
  f.kind = bw::KIND_RESYNC;
  f.session = 3;
  f.seq = 77;
  h.set_seq(3, 78);
  h.send_record(f);
  h.send_record(add_order(h, 0, 3, 0, ref_of(0), 10));
  uint32_t id = h.apb_read(bw::REG_ID);
  h.check(id == 0x42574155u, "ID reads in the first cycle after reset");
  h.read_check(bw::REG_MAX_QUANTITY, "MAX_QUANTITY");
  h.read_check(bw::REG_ORDERS_LIVE, "ORDERS_LIVE");
  // A configure written during initialization runs once it ends
  bw::InstrSetup s = bw::default_setup(ref_of(0));
  h.stage(s);
  h.apb_write(bw::REG_CMD, 0 | (bw::CMD_CONFIGURE << 8));
  h.wait_init();
  h.drain();
  h.set_egress(EGRESS_READY);
  h.command(0, bw::CMD_OPEN);
  h.send_record(add_order(h, 0, 3, 0, ref_of(0), 10));
  h.drain();
  h.check_registers();

  // Reset again in the middle of an allocation with egress stalled now and then
  uint64_t end = h.now() + 30000;
  bw::InstrSetup big = bw::default_setup(ref_of(1));
  big.end = end;
  h.configure_open(1, big);
  h.set_ingress(0.0, 0.0);
  for (int k = 0; k < 400; ++k) {
    h.send_record(add_order(h, 1, k % 16, 0, ref_of(1), 1));
    h.send_record(add_order(h, 1, (k + 5) % 16, 1, ref_of(1), 1));
  }
  h.set_egress(EGRESS_RANDOM, 0.5);
  uint64_t done_before = h.model().messages_matched();
  while (h.now() < end) h.tick();
  h.wait_ingress_idle();
  bool allocating = false;
  for (int i = 0; i < 20000 && !allocating; ++i) {
    h.tick();
    allocating = !h.seen().empty() && h.seen().back().msg[0] == bw::MSG_EXEC;
  }
  (void)done_before;
  h.check(allocating, "reached the allocation before the second reset");
  h.note("reset during an allocation");
  h.reset(3, false);
  f.seq = 9;
  h.set_seq(3, 10);
  h.send_record(f);
  h.check(h.apb_read(bw::REG_ORDERS_LIVE) == 0, "ORDERS_LIVE reads 0 in the first cycle after reset");
  h.wait_init();
  h.set_egress(EGRESS_READY);
  h.drain();
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Store, order-ID table and level table full

void test_table_full(Harness& h) {
  const int instruments = h.params().num_instruments;
  open_all(h, instruments, kFarEnd);
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);

  // Seventeen keys that share both order-ID buckets: 4 + 4 ways and 8 stash entries
  const uint32_t mask = uint32_t(h.params().oid_buckets - 1);
  uint32_t h0, h1;
  bw::Model::oid_hashes(5, 0x5000000, &h0, &h1);
  std::vector<uint64_t> keys;
  for (uint64_t coid = 0x5000000; keys.size() < 17; ++coid) {
    uint32_t a, b;
    bw::Model::oid_hashes(5, coid, &a, &b);
    if ((a & mask) == (h0 & mask) && (b & mask) == (h1 & mask)) keys.push_back(coid);
  }
  h.note("found 17 keys sharing a bucket pair");
  for (uint64_t key : keys) {
    RecordFields f = add_order(h, 0, 5, 0, price_at(0, 1000), 1);
    f.coid = key;
    h.send_record(f);
  }
  h.drain();
  h.check(h.model().reject_count(bw::RSN_ID_TABLE_FULL) == 1, "the seventeenth key is ID_TABLE_FULL");
  h.check(h.model().oid_stash_used() == bw::kStash, "order-ID stash full");
  h.check_registers();
  // Free one stash entry and take it again
  h.send_record(cancel_order(h, 0, 5, keys[12]));
  RecordFields again = add_order(h, 0, 5, 0, price_at(0, 1000), 1);
  again.coid = keys[16];
  h.send_record(again);
  h.drain();

  // Levels up to NUM_LEVELS, then one more
  const int levels = h.params().num_levels;
  int made = h.model().levels_live();
  for (int k = 0; made < levels + 2; ++k) {
    int instrument = k % instruments;
    int index = 100 + k / instruments;
    h.send_record(add_order(h, instrument, 6, 0, price_at(instrument, index), 1));
    ++made;
  }
  h.drain();
  h.check(h.model().reject_count(bw::RSN_LEVEL_TABLE_FULL) >= 2, "new levels past the limit are LEVEL_TABLE_FULL");
  h.check(h.model().levels_live() <= levels, "no more than NUM_LEVELS levels live");
  h.send_record(add_order(h, 0, 6, 0, price_at(0, 100), 1));
  h.drain();

  // Empty the stash, then market orders until the store is full, then two more
  for (uint64_t key : keys) h.send_record(cancel_order(h, 0, 5, key));
  h.drain();
  int k = 0;
  while (h.model().orders_live() < h.params().num_orders && !h.aborted()) {
    int before = h.model().orders_live();
    int batch = std::min(64, h.params().num_orders - before);
    for (int j = 0; j < batch; ++j, ++k) h.send_record(add_order(h, k % instruments, 7, k % 2, 0, 1, true));
    h.drain();
    if (h.model().orders_live() == before) break;
  }
  h.send_record(add_order(h, 1, 7, 0, 0, 1, true));
  h.send_record(add_order(h, 2, 7, 1, 0, 1, true));
  h.drain();
  h.check(h.model().reject_count(bw::RSN_STORE_FULL) >= 2, "adds past NUM_ORDERS are STORE_FULL");
  h.check(h.model().orders_live() == h.params().num_orders, "store full");
  h.check(h.model().irq_raw() & (1u << bw::IRQ_TABLE_FULL), "table full interrupt raised");
  h.check_registers();
  close_all(h);
  h.drain();
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Several instruments ending in the same cycle

void same_end(Harness& h, const std::vector<int>& instruments) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  for (int i : instruments) {
    h.stage(bw::default_setup(ref_of(i)));
    h.command(i, bw::CMD_CONFIGURE);
  }
  // One end for all, far enough for the opens and the books
  uint64_t end = h.now() + (20000 + 300 * instruments.size()) * h.tod_step();
  for (int i : instruments) {
    bw::InstrSetup s = bw::default_setup(ref_of(i));
    s.end = end;
    h.stage(s);
    h.command(i, bw::CMD_OPEN);
  }
  for (int i : instruments) {
    h.send_record(add_order(h, i, i % 16, 0, price_at(i, 1030), 20));
    h.send_record(add_order(h, i, (i + 1) % 16, 1, price_at(i, 1020), 15));
  }
  h.drain();
  h.check(h.now() + 100 < end, "books built before the end");
  h.clear_seen();
  while (h.now() < end + 100) h.tick();
  h.drain();
  std::vector<int> order;
  for (auto& m : h.seen())
    if (m.msg[0] == bw::MSG_AUCTION) order.push_back(m.msg[4] | (m.msg[5] << 8));
  std::vector<int> want = instruments;
  std::sort(want.begin(), want.end());
  h.check(order == want, "uncrosses started in ascending instrument order");
  h.note(std::to_string(order.size()) + " auction results in ascending order");
}

void test_same_end_two(Harness& h) { same_end(h, {9, 4}); }

void test_same_end_all(Harness& h) {
  std::vector<int> all;
  for (int i = h.params().num_instruments - 1; i >= 0; --i) all.push_back(i);
  same_end(h, all);
}

}  // namespace

std::map<std::string, TestFn>& test_registry() {
  static std::map<std::string, TestFn> registry = {
      {"random", test_random},
      {"random_hold", test_random_hold},
      {"random_kinds", test_random_kinds},
      {"tready_kinds", test_tready_kinds},
      {"tready", test_tready},
      {"latency", test_latency},
      {"alloc_rate", test_alloc_rate},
      {"hold_overflow", test_hold_overflow},
      {"reset_mid", test_reset_mid},
      {"table_full", test_table_full},
      {"same_end_two", test_same_end_two},
      {"same_end_all", test_same_end_all},
  };
  static bool merged = false;
  if (!merged) {
    merged = true;
    for (auto& entry : ind_test_registry()) registry.insert(entry);
    add_end_tests(registry);
    register_feed_tests(registry);
    add_probe_tests(registry);
    add_order_tests(registry);
    add_scan_tests(registry);
    add_replay_tests(registry);
    add_apb_tests(registry);
    add_kinds_tests(registry);
    add_wide_tests(registry);
    add_budget_tests(registry);
    add_record_rate_tests(registry);
    add_reset_tests(registry);
    add_export_rate_tests(registry);
    add_export_shapes_tests(registry);
    add_export_random_tests(registry);
    add_shapes_tests(registry);
    add_ends_tests(registry);
  }
  return registry;
}

}  // namespace tb
