// Stress probes: resets in mid-operation, modify storms, marginal icebergs, exports
#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "tb_harness.h"
#include "tb_monitor.h"

namespace tb {

namespace {

using bw::RecordFields;

constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr uint32_t kIdValue = 0x42574155u;

int instrument_in(const bw::Msg& m) { return m[4] | (m[5] << 8); }

// Sizes a reduced run can change without a rebuild
int env_or(const char* name, int fallback) {
  const char* arg = std::getenv(name);
  return arg ? std::atoi(arg) : fallback;
}

struct Order {
  int instrument;
  int session;
  uint64_t coid;
  int side;
  int64_t price;
  uint32_t qty;
};

RecordFields new_modify(Harness& h, const Order& o, int64_t price, uint32_t qty, uint32_t disp) {
  return modify_order(h, o.instrument, o.session, o.coid, o.side, price, qty, disp);
}

Order send_add(Harness& h, int instrument, int session, int side, int index, uint32_t qty, uint32_t disp = 0) {
  RecordFields f = add_order(h, instrument, session, side, price_at(instrument, index), qty, false, disp);
  h.send_record(f);
  return Order{instrument, session, f.coid, side, f.price, qty};
}

void put64(Harness& h, uint32_t addr, uint64_t value) {
  h.apb_write(addr, uint32_t(value));
  h.apb_write(addr + 4, uint32_t(value >> 32));
}

// Configure with an indicative interval and a random window, then open
void open_instrument(Harness& h, int instrument, const bw::InstrSetup& s, uint32_t interval, uint64_t window,
                     uint32_t seed) {
  h.stage(s);
  h.apb_write(bw::REG_IND_INTERVAL, interval);
  put64(h, bw::REG_RANDOM_WINDOW, window);
  h.apb_write(bw::REG_RANDOM_SEED, seed);
  h.command(instrument, bw::CMD_CONFIGURE);
  h.command(instrument, bw::CMD_OPEN);
}

bw::InstrSetup setup_for(int instrument, uint64_t end) {
  bw::InstrSetup s = bw::default_setup(ref_of(instrument));
  s.end = end;
  return s;
}

uint64_t count_seen(const Harness& h, size_t from, int type, int instrument = -1) {
  uint64_t n = 0;
  for (size_t k = from; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (m[0] == type && (instrument < 0 || instrument_in(m) == instrument)) ++n;
  }
  return n;
}

void close_open_ones(Harness& h) {
  for (int i = 0; i < h.params().num_instruments; ++i)
    if (h.model().phase(i) != bw::PH_CLOSED) h.command(i, bw::CMD_CLOSE);
}

// Access both ports in the first cycle after reset, then check the block comes up empty
void after_reset(Harness& h, int session) {
  RecordFields sync;
  sync.kind = bw::KIND_RESYNC;
  sync.session = session;
  sync.seq = 500 + uint32_t(session);
  h.set_seq(session, sync.seq + 1);
  h.send_record(sync);
  h.send_record(add_order(h, 0, session, 0, ref_of(0), 10));
  uint32_t id = h.apb_read(bw::REG_ID);
  h.check(id == kIdValue, "ID reads in the first cycle after reset");
  h.read_check(bw::REG_ORDERS_LIVE, "ORDERS_LIVE");
  h.read_check(bw::REG_IND_PUBLISHED, "IND_PUBLISHED");
  h.read_check(bw::REG_IND_ABANDONED, "IND_ABANDONED");
  h.read_check(bw::REG_HOLD_USE, "HOLD_USE");
  h.wait_init();
  h.set_egress(EGRESS_READY);
  h.drain();
  h.check_registers();
  h.check(h.model().orders_live() == 0, "the book is empty after reset");
}

// A short auction after a reset, so the block is shown to work again
void short_auction(Harness& h, int instrument) {
  h.set_egress(EGRESS_READY);
  uint64_t end = h.now() + 30000 * h.tod_step();
  open_instrument(h, instrument, setup_for(instrument, end), 0, 0, 1);
  for (int k = 0; k < 6; ++k) {
    send_add(h, instrument, k, 0, 1020 + k, 10 + uint32_t(k), k % 2 ? 5 : 0);
    send_add(h, instrument, 8 + k, 1, 1018 + k, 9 + uint32_t(k), k % 3 ? 0 : 3);
  }
  h.drain();
  size_t mark = h.seen().size();
  while (h.now() < end + 200 && !h.aborted()) h.tick();
  h.drain();
  h.check(count_seen(h, mark, bw::MSG_AUCTION, instrument) == 1, "the auction after reset published its result");
  h.check(count_seen(h, mark, bw::MSG_EXEC, instrument) > 0, "the auction after reset traded");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Reset during an export

void test_probe_reset_export(Harness& h) {
  for (int round = 0; round < 3 && !h.aborted(); ++round) {
    h.set_ingress(0.0, 0.0);
    h.set_egress(EGRESS_READY);
    const int orders = 500;
    uint64_t end = h.now() + (uint64_t(orders) * 16 + 20000) * h.tod_step();
    open_instrument(h, 0, setup_for(0, end), 0, 0, 1);
    // A book that does not cross, with icebergs, through and outside orders
    for (int k = 0; k < orders; ++k) {
      int side = k % 2;
      int index = side ? 1040 + int(h.below(300)) : 1000 - int(h.below(300));
      // Now and then an order outside the band: a buy below it or a sell above it
      if (k % 37 == 0) index = side ? 2300 : -200;
      uint32_t qty = 5 + uint32_t(h.below(20));
      uint32_t disp = k % 4 == 0 ? 1 + uint32_t(h.below(qty - 1)) : 0;
      send_add(h, 0, k % 16, side, index, qty, disp);
    }
    h.drain();
    h.set_egress(round == 1 ? EGRESS_BURSTS : EGRESS_RANDOM, 0.5, 30, 200);
    size_t mark = h.seen().size();
    while (h.now() < end && !h.aborted()) h.tick();
    uint64_t target = 20 + h.below(200);
    uint64_t waited = 0;
    while (count_seen(h, mark, bw::MSG_RESIDUAL, 0) < target && waited < 200000) {
      h.tick();
      ++waited;
    }
    uint64_t exported = count_seen(h, mark, bw::MSG_RESIDUAL, 0);
    h.check(exported >= target, "the export was under way before the reset");
    h.check(count_seen(h, mark, bw::MSG_STATE, 0) == 0, "the export had not finished before the reset");
    h.note("reset after " + std::to_string(exported) + " residual messages, round " + std::to_string(round));
    h.reset(1 + int(h.below(4)), false);
    after_reset(h, 3 + round);
    short_auction(h, 1 + round);
    close_open_ones(h);
    h.drain();
  }
}

// ---------------------------------------------------------------------------
// Reset during an indicative scan

void test_probe_reset_ind(Harness& h) {
  for (int round = 0; round < 4 && !h.aborted(); ++round) {
    h.set_ingress(0.0, 0.0);
    h.set_egress(EGRESS_READY);
    open_instrument(h, 0, setup_for(0, kFarEnd), 0, 0, 1);
    // Many levels, so that a scan lasts hundreds of cycles
    std::vector<Order> book;
    for (int k = 0; k < 400; ++k) {
      int side = k % 2;
      book.push_back(send_add(h, 0, k % 16, side, side ? 1010 + k / 2 : 1030 - k / 2, 10));
    }
    h.drain();
    size_t mark = h.seen().size();
    // Keep the book changing so scans follow one another
    uint64_t changes = 8 + h.below(40);
    for (uint64_t c = 0; c < changes; ++c) {
      Order& o = book[size_t(h.below(book.size()))];
      uint32_t qty = 1 + uint32_t(h.below(30));
      h.send_record(new_modify(h, o, o.price, qty, 0));
      o.qty = qty;
      h.run(h.below(300));
    }
    h.wait_ingress_idle();
    h.run(h.below(700));
    uint64_t published = count_seen(h, mark, bw::MSG_INDICATIVE, 0);
    h.check(published > 0, "indicatives were published before the reset");
    h.note("reset with " + std::to_string(published) + " indicatives published, round " + std::to_string(round));
    h.reset(1 + int(h.below(3)), false);
    after_reset(h, 6 + round);
    if (round % 2 == 1) short_auction(h, 2);
    close_open_ones(h);
    h.drain();
  }
}

// ---------------------------------------------------------------------------
// Reset during a modify burst

void test_probe_reset_modify(Harness& h) {
  for (int round = 0; round < 4 && !h.aborted(); ++round) {
    h.set_ingress(0.0, 0.0);
    h.set_egress(round % 2 ? EGRESS_RANDOM : EGRESS_READY, 0.6);
    open_instrument(h, 0, setup_for(0, kFarEnd), 0, 0, 1);
    std::vector<Order> hot;
    for (int k = 0; k < 40; ++k) hot.push_back(send_add(h, 0, k % 16, k % 2, k % 2 ? 1030 : 1020, 20, k % 3 ? 0 : 5));
    h.drain();
    // Modifies that keep, lose and move their place, queued back to back
    for (int k = 0; k < 200; ++k) {
      Order& o = hot[size_t(h.below(hot.size()))];
      double u = h.uniform();
      int64_t price = o.price;
      uint32_t qty = o.qty;
      if (u < 0.3) qty = std::max<uint32_t>(1, qty - 1);
      else if (u < 0.6) qty = qty + 3;
      else price = price_at(0, o.side ? 1025 + int(h.below(10)) : 1015 + int(h.below(10)));
      uint32_t disp = h.uniform() < 0.3 ? std::min<uint32_t>(qty, 2) : 0;
      h.send_record(new_modify(h, o, price, qty, disp));
      o.price = price;
      o.qty = qty;
    }
    h.run(300 + h.below(800));
    h.check(!h.ingress_idle(), "the modify burst was still arriving at the reset");
    h.note("reset during a modify burst, round " + std::to_string(round));
    h.reset(1 + int(h.below(3)), false);
    after_reset(h, 10 + round);
    if (round == 3) short_auction(h, 1);
    close_open_ones(h);
    h.drain();
  }
}

// ---------------------------------------------------------------------------
// Reset during random-end draws

void test_probe_reset_draw(Harness& h) {
  const int instruments = h.params().num_instruments;
  for (int round = 0; round < 6 && !h.aborted(); ++round) {
    h.set_ingress(0.0, 0.0);
    h.set_egress(EGRESS_READY);
    h.stage(setup_for(0, 0));
    for (int i = 0; i < instruments; ++i) {
      put64(h, bw::REG_RANDOM_WINDOW, 1 + h.below(uint64_t(1) << 30));
      h.apb_write(bw::REG_RANDOM_SEED, uint32_t(h.rng()()));
      h.command(i, bw::CMD_CONFIGURE);
    }
    uint64_t end = h.now() + (uint64_t(instruments) * 200 + 4000) * h.tod_step();
    put64(h, bw::REG_END, end);
    for (int i = 0; i < instruments; ++i) h.command(i, bw::CMD_OPEN);
    for (int i = 0; i < 4; ++i) send_add(h, i, i, 0, 1024, 10);
    h.drain();
    h.check(h.now() < end, "every instrument opened before the scheduled end");
    // Reset a few cycles after the common end, while the draws are under way
    int offset = round;
    while (h.now() < end && !h.aborted()) h.tick();
    h.run(uint64_t(offset));
    h.note("reset " + std::to_string(offset) + " cycles after the scheduled end, " +
           std::to_string(h.model().draws_made()) + " draws made in the model");
    h.reset(1 + int(h.below(3)), false);
    after_reset(h, round);
    // The draws work again after the reset
    h.stage(setup_for(0, 0));
    for (int i = 0; i < 2; ++i) {
      put64(h, bw::REG_RANDOM_WINDOW, 1 + h.below(3000));
      h.apb_write(bw::REG_RANDOM_SEED, uint32_t(h.rng()()));
      h.command(i, bw::CMD_CONFIGURE);
    }
    uint64_t again = h.now() + 6000 * h.tod_step();
    put64(h, bw::REG_END, again);
    for (int i = 0; i < 2; ++i) h.command(i, bw::CMD_OPEN);
    while (h.now() < again + 4000 && !h.aborted()) h.tick();
    h.drain();
    h.check(h.model().draws_made() == 2, "two draws after the reset");
    h.check(h.model().draws_matched() == h.model().draws_made(), "every draw after the reset matched");
    close_open_ones(h);
    h.drain();
  }
}

// ---------------------------------------------------------------------------
// Modify storm on one level while its instrument uncrosses: held modifies

void test_probe_modify_held(Harness& h) {
  for (int round = 0; round < 4 && !h.aborted(); ++round) {
    h.set_ingress(0.0, 0.0);
    h.set_egress(EGRESS_READY);
    const bool extend = round % 2 == 0;
    uint64_t end = h.now() + 60000 * h.tod_step();
    bw::InstrSetup s = setup_for(0, end);
    if (extend) {
      s.collar_low = 1000;
      s.collar_high = 1028;
      s.ext_step = 4;
      s.ext_max = 2;
      s.ext_duration = 15000;
    }
    open_instrument(h, 0, s, round < 2 ? 0 : 500, 0, 1);
    open_instrument(h, 1, setup_for(1, kFarEnd), 0, 0, 1);
    // Wide book so the scan is long, crossing around 1040
    for (int k = 0; k < 300; ++k) {
      send_add(h, 0, k % 16, 0, 700 + k, 3);
      send_add(h, 0, k % 16, 1, 1100 + k, 3);
    }
    std::vector<Order> hot;
    for (int k = 0; k < 24; ++k) hot.push_back(send_add(h, 0, k % 16, 0, 1040, 10, k % 4 ? 0 : 4));
    for (int k = 0; k < 12; ++k) hot.push_back(send_add(h, 0, k % 16, 1, 1040, 8, k % 3 ? 0 : 2));
    send_add(h, 0, 1, 1, 1036, 30);
    h.drain();
    h.check(h.now() + 3000 < end, "book built before the end");

    // Stream modifies of the hot level from before the end until well after it
    while (h.now() + 400 < end) h.tick();
    size_t mark = h.seen().size();
    int sent = 0;
    while (h.now() < end + 3000 && !h.aborted()) {
      if (h.ingress_idle()) {
        Order& o = hot[size_t(h.below(hot.size()))];
        double u = h.uniform();
        int64_t price = o.price;
        uint32_t qty = o.qty;
        if (u < 0.35) qty = std::max<uint32_t>(1, qty - 1 - uint32_t(h.below(3)));
        else if (u < 0.7) qty += 1 + uint32_t(h.below(5));
        else if (u < 0.85) price = price_at(0, o.side ? 1041 + int(h.below(4)) : 1037 + int(h.below(4)));
        else price = price_at(0, 1040);
        uint32_t disp = h.uniform() < 0.25 ? std::min<uint32_t>(qty, 1 + uint32_t(h.below(3))) : 0;
        h.send_record(new_modify(h, o, price, qty, disp));
        o.price = price;
        o.qty = qty;
        ++sent;
        if (sent % 5 == 0) h.send_record(add_order(h, 1, 15, sent % 2, price_at(1, 1020 + sent % 9), 2));
      }
      h.tick();
    }
    h.drain();
    uint32_t hold = h.apb_read(bw::REG_HOLD_USE);
    uint64_t kept = 0;
    for (size_t k = mark; k < h.seen().size(); ++k) {
      const bw::Msg& m = h.seen()[k].msg;
      if (m[0] == bw::MSG_ACK && m[2] == bw::KIND_MODIFY && (m[28] & 1)) ++kept;
    }
    char text[200];
    std::snprintf(text, sizeof text,
                  "round %d (%s): %d modifies, %llu kept their place, hold high-water %u, %llu held in the model",
                  round, extend ? "extension" : "trade", sent, (unsigned long long)kept, (hold >> 16) & 0x1FF,
                  (unsigned long long)h.model().hold_full_seen());
    h.note(text);
    h.check(((hold >> 16) & 0x1FF) > 0, "some modifies were held");
    h.check(count_seen(h, mark, extend ? bw::MSG_EXTENSION : bw::MSG_AUCTION, 0) >= 1,
            extend ? "the auction extended" : "the auction traded");
    // Let an extension run out, then compare
    if (extend) {
      uint64_t later = h.model().end_time(0);
      while (h.model().phase(0) != bw::PH_HANDED_OFF && h.now() < later + 40000 && !h.aborted()) h.tick();
      h.drain();
    }
    h.check_registers();
    close_open_ones(h);
    h.drain();
    h.check_registers();
  }
}

// ---------------------------------------------------------------------------
// Modify storm on one level while its indicative scan runs

void test_probe_modify_ind(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  Monitor& monitor = *h.monitor;
  open_instrument(h, 0, setup_for(0, kFarEnd), 0, 0, 1);
  open_instrument(h, 1, setup_for(1, kFarEnd), 300, 0, 1);
  for (int k = 0; k < 250; ++k) {
    send_add(h, 0, k % 16, 0, 760 + k, 4);
    send_add(h, 0, k % 16, 1, 1050 + k, 4);
  }
  std::vector<Order> hot;
  for (int k = 0; k < 16; ++k) hot.push_back(send_add(h, 0, k, k % 2, 1030 - 10 * (k % 2), 10, k % 4 ? 0 : 3));
  for (int k = 0; k < 10; ++k) hot.push_back(send_add(h, 1, k, k % 2, 1024, 5));
  h.drain();
  size_t mark = h.seen().size();
  for (int n = 0; n < 3000 && !h.aborted(); ++n) {
    if (n % 500 == 0) h.set_egress(n % 1000 ? EGRESS_RANDOM : EGRESS_READY, 0.7);
    while (!h.ingress_idle()) h.tick();
    Order& o = hot[size_t(h.below(hot.size()))];
    double u = h.uniform();
    int64_t price = o.price;
    uint32_t qty = o.qty;
    // Hot levels cross between 1020 and 1030, so the figures follow every change
    int hot_index = o.side ? 1020 : 1030;
    if (u < 0.4) qty = std::max<uint32_t>(1, qty - 1);
    else if (u < 0.75) qty += 1 + uint32_t(h.below(3));
    else if (u < 0.9) price = price_at(o.instrument, hot_index + int(h.below(5)) - 2);
    else price = price_at(o.instrument, hot_index);
    uint32_t disp = h.uniform() < 0.2 ? std::min<uint32_t>(qty, 2) : 0;
    h.send_record(new_modify(h, o, price, qty, disp));
    o.price = price;
    o.qty = qty;
    if (n % 7 == 0) h.run(h.below(400));
    if (n % 1000 == 999) {
      h.set_egress(EGRESS_READY);
      h.drain();
      monitor.checkpoint("modify " + std::to_string(n + 1));
    }
  }
  h.set_egress(EGRESS_READY);
  h.drain();
  h.run(20000);
  h.drain();
  uint64_t published = count_seen(h, mark, bw::MSG_INDICATIVE, 0);
  uint64_t abandoned = h.apb_read(bw::REG_IND_ABANDONED);
  h.note(std::to_string(published) + " indicatives of the stormed instrument, " + std::to_string(abandoned) +
         " scans abandoned");
  h.check(published > 10, "indicatives published during the storm");
  for (int i = 0; i < 2; ++i) {
    std::string why;
    h.check(h.model().ind().settled(i, &why), why);
  }
  h.read_check(bw::REG_IND_PUBLISHED, "IND_PUBLISHED");
  monitor.checkpoint("after the storm");
  h.check_registers();
  close_open_ones(h);
  h.drain();
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Icebergs as the marginal order on both sides at once

void test_probe_iceberg_margin(Harness& h) {
  const int instruments = std::min(8, h.params().num_instruments);
  uint64_t both_icebergs_filled = 0;
  uint64_t partial_icebergs = 0;
  for (int round = 0; round < 6 && !h.aborted(); ++round) {
    h.set_ingress(0.0, 0.0);
    h.set_egress(EGRESS_READY);
    uint64_t end = h.now() + (uint64_t(instruments) * 2000 + 30000) * h.tod_step();
    std::vector<std::pair<uint64_t, uint64_t>> marginal(static_cast<size_t>(instruments));
    for (int i = 0; i < instruments; ++i) {
      open_instrument(h, i, setup_for(i, end), 0, 0, 1);
      // Buys better than 1020, then a buy iceberg at 1020; sells better, then a sell iceberg at 1020
      int ahead = 1 + int(h.below(3));
      for (int k = 0; k < ahead; ++k) send_add(h, i, k, 0, 1030 - k, 5 + uint32_t(h.below(20)), k ? 0 : 2);
      for (int k = 0; k < ahead; ++k) send_add(h, i, 4 + k, 1, 1010 + k, 5 + uint32_t(h.below(20)), k ? 0 : 3);
      uint32_t buy_qty = 10 + uint32_t(h.below(60));
      uint32_t sell_qty = h.uniform() < 0.3 ? buy_qty : 10 + uint32_t(h.below(60));
      Order b = send_add(h, i, 8, 0, 1020, buy_qty, 1 + uint32_t(h.below(buy_qty - 1)));
      Order s = send_add(h, i, 9, 1, 1020, sell_qty, 1 + uint32_t(h.below(sell_qty - 1)));
      marginal[size_t(i)] = {b.coid, s.coid};
      // Orders that can't trade at 1020 behind them, some icebergs
      send_add(h, i, 10, 0, 1005, 7, 2);
      send_add(h, i, 11, 1, 1035, 7, 2);
      if (round % 2) {
        send_add(h, i, 12, 0, 0, 6, 0);
        RecordFields out = add_order(h, i, 13, 1, price_at(i, 2300), 9, false, 4);
        h.send_record(out);
      }
    }
    h.drain();
    h.set_egress(round % 3 == 2 ? EGRESS_RANDOM : EGRESS_READY, 0.5);
    size_t mark = h.seen().size();
    while (h.now() < end + 200 && !h.aborted()) h.tick();
    h.drain();
    for (int i = 0; i < instruments; ++i) {
      int filled[2] = {0, 0};
      for (size_t k = mark; k < h.seen().size(); ++k) {
        const bw::Msg& m = h.seen()[k].msg;
        if (m[0] != bw::MSG_EXEC || instrument_in(m) != i) continue;
        uint64_t coid = bw::msg_u64(m, 16);
        if (coid == marginal[size_t(i)].first) filled[0] = m[2] ? 2 : 1;
        if (coid == marginal[size_t(i)].second) filled[1] = m[2] ? 2 : 1;
      }
      if (filled[0] && filled[1]) ++both_icebergs_filled;
      if (filled[0] == 1 || filled[1] == 1) ++partial_icebergs;
    }
    h.check_registers();
    h.check(h.model().orders_live() == 0, "every book traded and exported");
  }
  char text[160];
  std::snprintf(text, sizeof text, "%llu auctions filled both marginal icebergs, %llu left one partly filled",
                (unsigned long long)both_icebergs_filled, (unsigned long long)partial_icebergs);
  h.note(text);
  h.check(both_icebergs_filled >= 20, "both marginal icebergs traded in most auctions");
  h.check(partial_icebergs >= 10, "a marginal iceberg was partly filled in many auctions");
}

// ---------------------------------------------------------------------------
// Closes and reopens interleaved with exports of other instruments

void test_probe_close_export(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int exporters = 2;
  const int others = std::min(6, h.params().num_instruments - exporters);
  const int orders = std::min(600, h.params().num_orders / 4);
  uint64_t end = h.now() + (uint64_t(orders * exporters + others * 40) * 16 + 60000) * h.tod_step();
  for (int i = 0; i < exporters + others; ++i) open_instrument(h, i, setup_for(i, i < exporters ? end : kFarEnd), 0, 0, 1);
  for (int k = 0; k < orders; ++k)
    for (int i = 0; i < exporters; ++i) {
      int side = k % 2;
      send_add(h, i, k % 16, side, side ? 1030 + k % 300 : 1020 - k % 300, 2 + uint32_t(k % 5), k % 6 ? 0 : 1);
    }
  for (int i = exporters; i < exporters + others; ++i)
    for (int k = 0; k < 40; ++k) send_add(h, i, k % 16, k % 2, k % 2 ? 1030 + k : 1018 - k, 3, k % 5 ? 0 : 1);
  h.drain();
  h.check(h.now() < end, "books built before the end");
  h.set_egress(EGRESS_RANDOM, 0.35);
  size_t mark = h.seen().size();
  while (h.now() < end && !h.aborted()) h.tick();

  // Close and reopen the others while the exports run, and each exporter once it is handed off
  int cycles_done = 0;
  uint64_t first_close = 0;
  bool reopened[exporters] = {};
  uint64_t exporter_reopens_inside = 0;
  for (int pass = 0; pass < 3 && !h.aborted(); ++pass) {
    for (int i = exporters; i < exporters + others && !h.aborted(); ++i) {
      if (!first_close) first_close = h.cycle();
      h.command(i, bw::CMD_CLOSE);
      bw::InstrSetup s = setup_for(i, kFarEnd);
      h.stage(s);
      h.command(i, bw::CMD_OPEN);
      for (int k = 0; k < 6; ++k) send_add(h, i, k, k % 2, k % 2 ? 1030 + k : 1018 - k, 3, k % 3 ? 0 : 1);
      ++cycles_done;
      for (int e = 0; e < exporters; ++e) {
        if (reopened[e] || h.model().phase(e) != bw::PH_HANDED_OFF) continue;
        bool other_busy = false;
        for (int x = 0; x < exporters; ++x)
          if (x != e && h.model().phase(x) == bw::PH_UNCROSS) other_busy = true;
        if (other_busy) ++exporter_reopens_inside;
        h.command(e, bw::CMD_CLOSE);
        h.stage(setup_for(e, kFarEnd));
        h.command(e, bw::CMD_OPEN);
        send_add(h, e, 1, 0, 1000, 4);
        reopened[e] = true;
      }
    }
  }
  h.set_egress(EGRESS_READY);
  h.drain();

  // Non-vacuous: the first close was written before the last residual message left
  uint64_t last_residual = 0;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (m[0] == bw::MSG_RESIDUAL && instrument_in(m) < exporters) last_residual = h.seen()[k].cycle;
  }
  char text[200];
  std::snprintf(text, sizeof text,
                "%d close and reopen pairs, first close at cycle %llu, last residual message at cycle %llu, "
                "%llu exporter reopened while the other exported",
                cycles_done, (unsigned long long)first_close, (unsigned long long)last_residual,
                (unsigned long long)exporter_reopens_inside);
  h.note(text);
  h.check(first_close < last_residual, "closes were written while the exports ran");
  h.check(reopened[0] && reopened[1], "both exporters were closed and reopened");
  h.check_registers();
  close_open_ones(h);
  h.drain();
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Egress stalled for long stretches during an allocation and an export

void test_probe_stall_export(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  Monitor& monitor = *h.monitor;
  const int per_side = 300;
  uint64_t end = h.now() + (uint64_t(per_side) * 40 + 40000) * h.tod_step();
  open_instrument(h, 0, setup_for(0, end), 0, 0, 1);
  open_instrument(h, 1, setup_for(1, kFarEnd), 0, 0, 1);
  // Crossing book: about half trades, the rest is exported
  for (int k = 0; k < per_side; ++k) {
    send_add(h, 0, k % 16, 0, 1000 + k % 60, 1 + uint32_t(k % 7), k % 5 ? 0 : 1);
    send_add(h, 0, (k + 3) % 16, 1, 1030 + k % 60 - 20, 1 + uint32_t(k % 6), k % 4 ? 0 : 1);
  }
  h.drain();
  h.set_egress(EGRESS_BURSTS, 1.0, 30, 1500);
  size_t mark = h.seen().size();
  while (h.now() < end && !h.aborted()) h.tick();
  // Records of another instrument while the stalls last
  for (int k = 0; k < 200 && !h.aborted(); ++k) {
    send_add(h, 1, k % 16, k % 2, k % 2 ? 1030 : 1018, 2);
    h.run(20);
  }
  for (uint64_t c = 0; c < 2000000 && h.model().phase(0) != bw::PH_HANDED_OFF && !h.aborted(); ++c) h.tick();
  h.check(h.model().phase(0) == bw::PH_HANDED_OFF, "the stalled uncross handed the instrument off");
  h.set_egress(EGRESS_READY);
  h.drain();
  uint64_t execs = count_seen(h, mark, bw::MSG_EXEC, 0);
  uint64_t residual = count_seen(h, mark, bw::MSG_RESIDUAL, 0);
  h.note(std::to_string(execs) + " execution reports and " + std::to_string(residual) +
         " residual messages under egress stalls, " + std::to_string(h.egress_stall_cycles) + " stall cycles");
  h.check(execs > 50 && residual > 50, "the stalls covered an allocation and an export");
  monitor.checkpoint("after the stalled uncross");
  h.check_registers();
  close_open_ones(h);
  h.drain();
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Modifies with the level table full: leaving, entering and moving between places

void test_probe_modify_full(Harness& h) {
  const int instruments = h.params().num_instruments;
  const int levels = h.params().num_levels;
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  Monitor& monitor = *h.monitor;
  for (int i = 0; i < instruments; ++i) open_instrument(h, i, setup_for(i, kFarEnd), 0, 0, 1);

  // One order per level until NUM_LEVELS levels are live
  std::vector<Order> book;
  for (int k = 0; h.model().levels_live() < levels && !h.aborted(); ++k) {
    int batch = std::min(64, levels - h.model().levels_live());
    for (int j = 0; j < batch; ++j, ++k) {
      int i = k % instruments;
      int side = (k / instruments) % 2;
      int index = side ? 1040 + k / (2 * instruments) : 1008 - k / (2 * instruments);
      book.push_back(send_add(h, i, k % 16, side, index, 10, k % 5 ? 0 : 4));
    }
    h.drain();
  }
  // Market orders to modify as well
  for (int i = 0; i < instruments; ++i) {
    RecordFields f = add_order(h, i, 15, i % 2, 0, 12, true);
    h.send_record(f);
    Order o{i, 15, f.coid, i % 2, 0, 12};
    book.push_back(o);
  }
  h.drain();
  h.check(h.model().levels_live() == levels, "every level entry in use");
  h.note("level table full with " + std::to_string(book.size()) + " orders");

  // Random modifies, with adds and cancels that keep the table at its limit
  uint32_t full_before = h.model().reject_count(bw::RSN_LEVEL_TABLE_FULL);
  uint32_t change_before = h.model().reject_count(bw::RSN_MODIFY_CHANGE);
  uint32_t unknown_before = h.model().reject_count(bw::RSN_UNKNOWN_ID);
  uint64_t modifies = 0;
  for (int n = 0; n < 4000 && !h.aborted(); ++n) {
    if (n % 1000 == 0) h.set_egress(n % 2000 ? EGRESS_RANDOM : EGRESS_READY, 0.6);
    while (!h.ingress_idle()) h.tick();
    // Refill freed level entries, so the table stays at its limit
    if (h.model().levels_live() < levels) {
      int i = int(h.below(uint64_t(instruments)));
      int side = int(h.below(2));
      book.push_back(send_add(h, i, int(h.below(16)), side, side ? 1120 + int(h.below(400)) : 500 + int(h.below(400)), 6));
      continue;
    }
    size_t pick = size_t(h.below(book.size()));
    Order& o = book[pick];
    bool market = o.price == 0;
    double u = h.uniform();
    if (u < 0.08) {
      // Cancel, and add one elsewhere
      RecordFields c;
      c.kind = bw::KIND_CANCEL;
      c.instrument = o.instrument;
      c.session = o.session;
      c.seq = h.next_seq(o.session);
      c.coid = o.coid;
      h.send_record(c);
      int i = int(h.below(uint64_t(instruments)));
      int side = int(h.below(2));
      o = send_add(h, i, int(h.below(16)), side, side ? 1030 + int(h.below(60)) : 990 + int(h.below(30)), 5);
      continue;
    }
    ++modifies;
    int64_t price = o.price;
    uint32_t qty = o.qty;
    double v = h.uniform();
    if (market) {
      // The price of a market modify is ignored, even negative or off tick
      price = v < 0.3 ? -int64_t(h.below(1000)) * kTick : int64_t(h.below(1u << 30));
      if (h.uniform() < 0.5) qty = std::max<uint32_t>(1, qty - 1);
      else qty += 1;
    } else if (v < 0.25) {
      qty = std::max<uint32_t>(1, qty - 1);
    } else if (v < 0.4) {
      qty += 2;
    } else if (v < 0.65) {
      // A new in-band price, often one with no level yet
      int index = o.side ? 1030 + int(h.below(90)) : 960 + int(h.below(60));
      price = price_at(o.instrument, index);
    } else if (v < 0.75) {
      // Through the band
      price = price_at(o.instrument, o.side ? -100 - int(h.below(5)) : 2200 + int(h.below(5)));
    } else if (v < 0.85) {
      // Outside the band
      price = price_at(o.instrument, o.side ? 2200 + int(h.below(5)) : -100 - int(h.below(5)));
    } else {
      // Back to a level of another order of the same side
      const Order& other = book[size_t(h.below(book.size()))];
      if (other.instrument == o.instrument && other.side == o.side && other.price != 0) price = other.price;
    }
    uint32_t disp = h.uniform() < 0.3 ? std::min<uint32_t>(qty, 1 + uint32_t(h.below(4))) : 0;
    RecordFields f = new_modify(h, o, price, qty, disp);
    f.otype = market ? 1 : 0;
    double w = h.uniform();
    bool valid = true;
    if (w < 0.03) {
      f.side ^= 1;
      valid = false;
    } else if (w < 0.05) {
      f.otype ^= 1;
      valid = false;
    } else if (w < 0.07) {
      // The order's ID under another instrument, with the other side
      f.instrument = (o.instrument + 1) % instruments;
      f.side ^= 1;
      valid = false;
    }
    h.send_record(f);
    if (valid) {
      o.price = market ? 0 : price;
      o.qty = qty;
    }
    if (n % 500 == 499) {
      h.set_egress(EGRESS_READY);
      h.drain();
      // A rejected modify leaves the order unchanged, so resynchronize from the model's view
      h.read_check(bw::REG_LEVELS_LIVE, "LEVELS_LIVE");
      h.read_check(bw::REG_ORDERS_LIVE, "ORDERS_LIVE");
      monitor.checkpoint("modify " + std::to_string(n + 1));
    }
  }
  h.set_egress(EGRESS_READY);
  h.drain();
  uint32_t full = h.model().reject_count(bw::RSN_LEVEL_TABLE_FULL) - full_before;
  uint32_t change = h.model().reject_count(bw::RSN_MODIFY_CHANGE) - change_before;
  uint32_t unknown = h.model().reject_count(bw::RSN_UNKNOWN_ID) - unknown_before;
  char text[200];
  std::snprintf(text, sizeof text, "%llu modifies: %u level-table-full, %u modify-change, %u unknown-ID rejects",
                (unsigned long long)modifies, full, change, unknown);
  h.note(text);
  h.check(full > 50, "modifies met the full level table");
  h.check(change > 20 && unknown > 20, "side, type and instrument changes were rejected");
  monitor.checkpoint("end of the modifies");
  h.check_registers();
  // The purge order shows every queue's order after the modifies
  close_open_ones(h);
  h.drain();
  h.check_registers();
  h.check(h.model().orders_live() == 0, "every order purged");
}

// ---------------------------------------------------------------------------
// Indicatives while the equilibrium level's only order keeps moving

void test_probe_ind_head(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int instruments = 2;
  std::vector<std::vector<Order>> movers(instruments);
  for (int i = 0; i < instruments; ++i) {
    open_instrument(h, i, setup_for(i, kFarEnd), 0, 0, 1);
    for (int k = 0; k < 120; ++k) {
      send_add(h, i, k % 16, 0, 800 + k, 2);
      send_add(h, i, k % 16, 1, 1100 + k, 2);
    }
    // Single-order levels in the crossing range, away from the reference
    for (int k = 0; k < 3; ++k) movers[size_t(i)].push_back(send_add(h, i, k, 0, 1030 + k, 10 + 2 * uint32_t(k)));
    for (int k = 0; k < 2; ++k) movers[size_t(i)].push_back(send_add(h, i, 4 + k, 1, 1012 + k, 5 + uint32_t(k)));
  }
  h.drain();
  size_t mark = h.seen().size();
  uint64_t moves = 0;
  for (int n = 0; n < 1500 && !h.aborted(); ++n) {
    while (!h.ingress_idle()) h.tick();
    int i = int(h.below(uint64_t(instruments)));
    std::vector<Order>& list = movers[size_t(i)];
    Order& o = list[size_t(h.below(list.size()))];
    double u = h.uniform();
    if (u < 0.15) {
      // Cancel and add it back at a fresh price, so level entries are freed and taken again
      RecordFields c;
      c.kind = bw::KIND_CANCEL;
      c.instrument = i;
      c.session = o.session;
      c.seq = h.next_seq(o.session);
      c.coid = o.coid;
      h.send_record(c);
      int index = o.side ? 1005 + int(h.below(18)) : 1026 + int(h.below(18));
      o = send_add(h, i, o.session, o.side, index, 3 + uint32_t(h.below(20)));
    } else {
      // Move to another price, or change the quantity in place
      int64_t price = o.price;
      uint32_t qty = o.qty;
      if (u < 0.75) {
        int index = o.side ? 1005 + int(h.below(18)) : 1026 + int(h.below(18));
        price = price_at(i, index);
      } else {
        qty = 1 + uint32_t(h.below(25));
      }
      h.send_record(new_modify(h, o, price, qty, h.uniform() < 0.2 ? 1 : 0));
      o.price = price;
      o.qty = qty;
      ++moves;
    }
    uint64_t pause = h.uniform() < 0.3 ? h.below(1500) : h.below(60);
    h.run(pause);
  }
  h.drain();
  h.run(20000);
  h.drain();
  uint64_t published = count_seen(h, mark, bw::MSG_INDICATIVE);
  uint64_t away = 0;
  for (size_t k = mark; k < h.seen().size(); ++k) {
    const bw::Msg& m = h.seen()[k].msg;
    if (m[0] == bw::MSG_INDICATIVE && !(m[2] & (bw::IND_REFERENCE | bw::IND_NO_CROSS))) ++away;
  }
  char text[160];
  std::snprintf(text, sizeof text, "%llu moves, %llu indicatives, %llu priced away from the reference",
                (unsigned long long)moves, (unsigned long long)published, (unsigned long long)away);
  h.note(text);
  h.check(away > 50, "indicatives priced at a moving level");
  for (int i = 0; i < instruments; ++i) {
    std::string why;
    h.check(h.model().ind().settled(i, &why), why);
  }
  h.read_check(bw::REG_IND_PUBLISHED, "IND_PUBLISHED");
  h.check_registers();
  close_open_ones(h);
  h.drain();
}

// ---------------------------------------------------------------------------
// Closes and records written around a scheduled end whose draw moves the end later

void test_probe_draw_commands(Harness& h) {
  const int instruments = std::min(8, h.params().num_instruments);
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  uint64_t closed_in_call = 0;
  for (int round = 0; round < 5 && !h.aborted(); ++round) {
    uint64_t base = h.now() + 30000 * h.tod_step();
    std::vector<uint64_t> ends(static_cast<size_t>(instruments));
    for (int i = 0; i < instruments; ++i) {
      ends[size_t(i)] = base + uint64_t(i) * 3000 * h.tod_step();
      h.stage(setup_for(i, ends[size_t(i)]));
      h.apb_write(bw::REG_IND_INTERVAL, i % 2 ? 0 : 200);
      // Windows well past the test's waits, except some that may draw an offset near 0
      put64(h, bw::REG_RANDOM_WINDOW, i % 4 == 3 ? 1 + h.below(40) : 200000 + h.below(100000));
      h.apb_write(bw::REG_RANDOM_SEED, uint32_t(h.rng()()));
      h.command(i, bw::CMD_CONFIGURE);
      h.command(i, bw::CMD_OPEN);
    }
    std::vector<std::vector<Order>> books(static_cast<size_t>(instruments));
    for (int i = 0; i < instruments; ++i)
      for (int k = 0; k < 8; ++k) books[size_t(i)].push_back(send_add(h, i, k, k % 2, k % 2 ? 1020 : 1028, 5, k % 3 ? 0 : 2));
    h.drain();
    h.allow_near_end(true);
    for (int i = 0; i < instruments && !h.aborted(); ++i) {
      // Records in flight across the end, then the close
      int64_t offset = int64_t(h.below(120)) - 80;
      uint64_t write_at = uint64_t(int64_t(ends[size_t(i)]) + offset * int64_t(h.tod_step()));
      uint64_t stream_from = write_at - 150 * h.tod_step();
      while (h.now() < stream_from && !h.aborted()) h.tick();
      for (int k = 0; k < 6; ++k) {
        Order& o = books[size_t(i)][size_t(h.below(8))];
        if (k % 2)
          h.send_record(new_modify(h, o, o.price, o.qty + 1, 0));
        else
          send_add(h, i, 9, k % 4 ? 1 : 0, 1024, 3);
      }
      while (h.now() + 10 * h.tod_step() < write_at && !h.aborted()) h.tick();
      int phase_before = h.model().phase(i);
      h.command(i, bw::CMD_CLOSE, false);
      h.run(200);
      if (phase_before == bw::PH_CALL) ++closed_in_call;
    }
    h.allow_near_end(false);
    h.drain();
    for (int i = 0; i < instruments; ++i) {
      // A close that met an uncross may leave a handed-off instrument, closed next
      if (h.model().phase(i) != bw::PH_CLOSED) h.command(i, bw::CMD_CLOSE);
    }
    h.drain();
    h.check_registers();
    for (int i = 0; i < instruments; ++i)
      h.check(h.model().phase(i) == bw::PH_CLOSED, "instrument " + std::to_string(i) + " closed");
    std::printf("  round %d: %llu draws made, %llu matched, %llu free commands\n", round,
                (unsigned long long)h.model().draws_made(), (unsigned long long)h.model().draws_matched(),
                (unsigned long long)h.model().free_commands());
    std::fflush(stdout);
  }
  h.check(h.model().draws_matched() == h.model().draws_made(), "every draw matched");
  h.check(h.model().draws_made() > 10, "closes met draws");
  h.note(std::to_string(closed_in_call) + " closes written in the call phase around a draw");
}

// ---------------------------------------------------------------------------
// Exactly 2^16 book changes inside one indicative interval: the version's low 16
// bits come back to the value of the last scan, and the instrument is still due

void test_probe_version_wrap(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const uint32_t changes = uint32_t(env_or("BW_PROBE_CHANGES", 1 << 16));
  const uint64_t interval = (uint64_t(changes) * 10 + 200000) * h.tod_step();
  size_t mark = h.seen().size();
  open_instrument(h, 0, setup_for(0, kFarEnd), uint32_t(interval), 0, 1);
  send_add(h, 0, 1, 0, 1030, 10);
  send_add(h, 0, 2, 1, 1020, 6);
  // A buy below the band takes no part in the figures
  RecordFields out = add_order(h, 0, 3, 0, price_at(0, -100), 5);
  h.send_record(out);
  Order outside{0, 3, out.coid, 0, out.price, 5};
  h.drain();
  uint64_t start = h.now();
  while (count_seen(h, mark, bw::MSG_INDICATIVE, 0) == 0 && h.now() < start + 20000 * h.tod_step()) h.tick();
  h.check(count_seen(h, mark, bw::MSG_INDICATIVE, 0) == 1, "one indicative after the open");
  if (h.errors()) return;

  // The version the indicative carries is the one its scan started from
  uint64_t published_at = 0;
  uint32_t scanned = 0;
  for (size_t k = mark; k < h.seen().size(); ++k)
    if (h.seen()[k].msg[0] == bw::MSG_INDICATIVE) {
      scanned = uint32_t(h.seen()[k].msg[6] | (h.seen()[k].msg[7] << 8));
      published_at = h.now();
    }
  uint32_t done = (h.model().book_version(0) - scanned) & 0xFFFFu;
  h.note("indicative carries version " + std::to_string(scanned) + ", " + std::to_string(done) +
         " changes since its scan started");

  // Changes that leave the figures alone, then one that moves them: 2^16 in all since the scan
  for (uint32_t n = done; n + 1 < changes && !h.aborted(); ++n) {
    while (!h.ingress_idle()) h.tick();
    uint32_t qty = n % 2 ? 5 : 6;
    h.send_record(new_modify(h, outside, outside.price, qty, 0));
    if (n % 16384 == 16383) {
      std::printf("  %u changes sent\n", n + 1);
      std::fflush(stdout);
    }
  }
  send_add(h, 0, 4, 1, 1020, 2);
  h.drain();
  uint32_t counted = h.model().book_version(0) - scanned;
  char text[200];
  std::snprintf(text, sizeof text, "%u book changes since the scan, storm ended %llu ns after the indicative "
                "(interval %llu ns)", counted, (unsigned long long)(h.now() - published_at),
                (unsigned long long)interval);
  h.note(text);
  h.check(counted == changes, "exactly the planned changes since the published scan");
  h.check(h.now() + 20000 < published_at + interval, "the storm ended inside the interval");
  h.check(count_seen(h, mark, bw::MSG_INDICATIVE, 0) == 1, "no indicative inside the interval");

  // Past the interval the changed figures must be published
  while (h.now() < published_at + interval + 40000 * h.tod_step() && !h.aborted()) h.tick();
  h.drain();
  uint64_t after = count_seen(h, mark, bw::MSG_INDICATIVE, 0);
  h.note(std::to_string(after - 1) + " indicatives after the interval");
  std::string why;
  h.check(h.model().ind().settled(0, &why), why);
  h.check(after == 2, "one indicative with the new figures after the interval");
  h.read_check(bw::REG_IND_PUBLISHED, "IND_PUBLISHED");
  close_open_ones(h);
  h.drain();
}

// ---------------------------------------------------------------------------
// Commands held behind a full hold queue, with a second command refused

void test_probe_hold_command(Harness& h) {
  int first_round = 0;
  if (const char* arg = std::getenv("BW_PROBE_ROUND")) first_round = std::atoi(arg);
  for (int round = first_round; round < 2 && !h.aborted(); ++round) {
    const bool extend = round == 1;
    h.set_ingress(0.0, 0.0);
    h.set_egress(EGRESS_READY);
    const int per_side = 900;
    uint64_t end = h.now() + (uint64_t(2 * per_side) * 12 + 40000) * h.tod_step();
    bw::InstrSetup a = setup_for(0, end);
    if (extend) {
      // The whole book trades at 1040, outside the collar, so the auction extends
      a.collar_low = 1000;
      a.collar_high = 1030;
      a.ext_step = 2;
      a.ext_max = 3;
      a.ext_duration = 30000;
    }
    open_instrument(h, 0, a, 0, 0, 1);
    open_instrument(h, 1, setup_for(1, kFarEnd), 0, 0, 1);
    for (int k = 0; k < per_side; ++k) {
      send_add(h, 0, k % 8, 0, 1040 + k % 20, 1);
      send_add(h, 0, 8 + k % 8, 1, 1040 - k % 20, 1);
    }
    h.drain();
    h.check(h.now() + 2000 < end, "book built before the end");
    size_t mark = h.seen().size();
    while (h.now() < end + 20) h.tick();

    // Fill the hold queue, write the close, then more records of both instruments
    for (int k = 0; k < 200; ++k) send_add(h, 0, 0, 0, 1024, 1);
    h.wait_ingress_idle();
    int phase = h.model().phase(0);
    h.command(0, bw::CMD_CLOSE, false);
    // A second command for the instrument is refused while the first waits
    h.apb_write_refused(bw::REG_CMD, 0 | (uint32_t(bw::CMD_OPEN) << 8));
    // Another instrument's command goes ahead while the close waits in the hold list
    h.apb_write(bw::REG_CMD, 1 | (uint32_t(bw::CMD_CLOSE) << 8));
    for (int k = 0; k < 120; ++k) {
      send_add(h, 0, 1, 1, 1024, 1);
      if (k % 4 == 0) send_add(h, 1, 2, 0, 1000, 1);
    }
    h.wait_ingress_idle();
    uint32_t hold = h.apb_read(bw::REG_HOLD_USE);
    h.set_egress(EGRESS_RANDOM, 0.7);
    h.drain();
    h.set_egress(EGRESS_READY);
    uint64_t hold_full = 0;
    for (size_t k = mark; k < h.seen().size(); ++k) {
      const bw::Msg& m = h.seen()[k].msg;
      if (m[0] == bw::MSG_REJECT && m[2] == bw::RSN_HOLD_FULL) ++hold_full;
    }
    char text[200];
    std::snprintf(text, sizeof text,
                  "round %d: close written in phase %d, hold use 0x%08x, %llu hold-full rejects, %llu purges, "
                  "phase now %d",
                  round, phase, hold, (unsigned long long)hold_full,
                  (unsigned long long)count_seen(h, mark, bw::MSG_PURGE, 0), h.model().phase(0));
    h.note(text);
    // The trade round writes the close during the allocation and overflows the queue;
    // the extension round writes it while the replayed list is still being joined
    if (!extend) {
      h.check(phase == bw::PH_UNCROSS, "the close was written while the instrument uncrossed");
      h.check(hold_full > 0, "the hold queue overflowed around the held close");
    } else {
      h.check(phase == bw::PH_EXTENSION, "the close was written in the extension");
      h.check(count_seen(h, mark, bw::MSG_PURGE, 0) > 0, "the close in the extension purged the book");
    }
    h.check(h.model().phase(0) == bw::PH_CLOSED && h.model().phase(1) == bw::PH_CLOSED, "both closes ran");
    h.check_registers();
  }
}

// ---------------------------------------------------------------------------
// A close held behind records of its uncrossing instrument, with records behind it

void test_probe_replay_close(Harness& h) {
  const int per_side = env_or("BW_PROBE_SIDE", 300);
  const int before = env_or("BW_PROBE_BEFORE", 20);
  const int after = env_or("BW_PROBE_AFTER", 20);
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  uint64_t end = h.now() + (uint64_t(2 * per_side) * 12 + 40000) * h.tod_step();
  open_instrument(h, 0, setup_for(0, end), 0, 0, 1);
  for (int k = 0; k < per_side; ++k) {
    send_add(h, 0, k % 8, 0, 1040 + k % 20, 1);
    send_add(h, 0, 8 + k % 8, 1, 1040 - k % 20, 1);
  }
  h.drain();
  size_t mark = h.seen().size();
  while (h.now() < end + 20) h.tick();
  for (int k = 0; k < before; ++k) send_add(h, 0, 0, 0, 1024, 1);
  h.wait_ingress_idle();
  int phase = h.model().phase(0);
  h.command(0, bw::CMD_CLOSE, false);
  for (int k = 0; k < after; ++k) send_add(h, 0, 1, 1, 1024, 1);
  h.wait_ingress_idle();
  h.drain();
  char text[160];
  std::snprintf(text, sizeof text, "%d a side, %d records before the close and %d after, close written in phase %d",
                per_side, before, after, phase);
  h.note(text);
  h.check(phase == bw::PH_UNCROSS, "the close was written while the instrument uncrossed");
  h.check(count_seen(h, mark, bw::MSG_EXEC, 0) == uint64_t(2 * per_side), "the whole book traded");
  h.check(h.model().phase(0) == bw::PH_CLOSED, "the held close ran");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// 256 closes and reopens inside one indicative interval: the instrument has not been
// scanned since it entered the call, so it publishes once the interval has passed

void test_probe_epoch_wrap(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int pairs = env_or("BW_PROBE_PAIRS", 256);
  const uint64_t interval = (uint64_t(pairs) * 600 + 40000) * h.tod_step();
  size_t mark = h.seen().size();
  open_instrument(h, 0, setup_for(0, kFarEnd), uint32_t(interval), 0, 1);
  uint64_t start = h.now();
  while (count_seen(h, mark, bw::MSG_INDICATIVE, 0) == 0 && h.now() < start + 20000 * h.tod_step()) h.tick();
  h.check(count_seen(h, mark, bw::MSG_INDICATIVE, 0) == 1, "one indicative after the open");
  uint64_t published_at = h.now();

  // Close and reopen, each time entering the call again with the same empty book
  for (int n = 0; n < pairs && !h.aborted(); ++n) {
    h.command(0, bw::CMD_CLOSE);
    h.command(0, bw::CMD_OPEN);
  }
  h.drain();
  char text[160];
  std::snprintf(text, sizeof text, "%d closes and reopens done %llu ns after the indicative (interval %llu ns)", pairs,
                (unsigned long long)(h.now() - published_at), (unsigned long long)interval);
  h.note(text);
  h.check(h.now() + 5000 < published_at + interval, "the reopens ended inside the interval");
  h.check(count_seen(h, mark, bw::MSG_INDICATIVE, 0) == 1, "no indicative inside the interval");

  // The figures were forgotten at the last entry to the call, so they are published again
  while (h.now() < published_at + interval + 20000 * h.tod_step() && !h.aborted()) h.tick();
  h.drain();
  uint64_t after = count_seen(h, mark, bw::MSG_INDICATIVE, 0);
  h.note(std::to_string(after - 1) + " indicatives after the interval");
  std::string why;
  h.check(h.model().ind().settled(0, &why), why);
  h.check(after == 2, "one indicative after the interval");
  h.read_check(bw::REG_IND_PUBLISHED, "IND_PUBLISHED");
  close_open_ones(h);
  h.drain();
}

// ---------------------------------------------------------------------------
// Reset while a hold list with a command in it is replayed

void test_probe_reset_replay(Harness& h) {
  for (int round = 0; round < 4 && !h.aborted(); ++round) {
    h.set_ingress(0.0, 0.0);
    h.set_egress(EGRESS_READY);
    const int per_side = 60;
    uint64_t end = h.now() + (uint64_t(2 * per_side) * 12 + 30000) * h.tod_step();
    open_instrument(h, 0, setup_for(0, end), 0, 0, 1);
    for (int k = 0; k < per_side; ++k) {
      send_add(h, 0, k % 8, 0, 1040 + k % 20, 1);
      send_add(h, 0, 8 + k % 8, 1, 1040 - k % 20, 1);
    }
    h.drain();
    size_t mark = h.seen().size();
    while (h.now() < end + 20) h.tick();
    for (int k = 0; k < 3; ++k) send_add(h, 0, 0, 0, 1024, 1);
    h.wait_ingress_idle();
    h.command(0, bw::CMD_CLOSE, false);
    for (int k = 0; k < 8; ++k) send_add(h, 0, 1, 1, 1024, 1);
    // Reset a few cycles after the hand-off state message, inside the replay
    uint64_t waited = 0;
    while (count_seen(h, mark, bw::MSG_STATE, 0) == 0 && waited < 100000) {
      h.tick();
      ++waited;
    }
    h.check(count_seen(h, mark, bw::MSG_STATE, 0) == 1, "the hand-off state message left before the reset");
    h.run(h.below(24));
    h.note("reset inside the replay, round " + std::to_string(round));
    h.reset(1 + int(h.below(3)), false);
    after_reset(h, 2 + round);
    short_auction(h, 1 + round % 3);
    close_open_ones(h);
    h.drain();
  }
}

}  // namespace

void add_probe_tests(std::map<std::string, TestFn>& registry) {
  registry["probe_reset_export"] = test_probe_reset_export;
  registry["probe_reset_ind"] = test_probe_reset_ind;
  registry["probe_reset_modify"] = test_probe_reset_modify;
  registry["probe_reset_draw"] = test_probe_reset_draw;
  registry["probe_modify_held"] = test_probe_modify_held;
  registry["probe_modify_ind"] = test_probe_modify_ind;
  registry["probe_iceberg_margin"] = test_probe_iceberg_margin;
  registry["probe_close_export"] = test_probe_close_export;
  registry["probe_stall_export"] = test_probe_stall_export;
  registry["probe_modify_full"] = test_probe_modify_full;
  registry["probe_ind_head"] = test_probe_ind_head;
  registry["probe_draw_commands"] = test_probe_draw_commands;
  registry["probe_version_wrap"] = test_probe_version_wrap;
  registry["probe_hold_command"] = test_probe_hold_command;
  registry["probe_replay_close"] = test_probe_replay_close;
  registry["probe_epoch_wrap"] = test_probe_epoch_wrap;
  registry["probe_reset_replay"] = test_probe_reset_replay;
}

}  // namespace tb
