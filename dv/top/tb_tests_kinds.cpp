// Auction kinds and CO and IO order tests
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_cover.h"
#include "tb_harness.h"
#include "tb_monitor.h"

namespace tb {

namespace {

using bw::RecordFields;

constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr int kOpening = bw::AUCTION_OPENING;
constexpr int kClosing = bw::AUCTION_CLOSING;
constexpr int kVolatility = bw::AUCTION_VOLATILITY;
constexpr int kRegular = bw::CLASS_REGULAR;
constexpr int kCo = bw::CLASS_CO;
constexpr int kIo = bw::CLASS_IO;
constexpr int kBuy = 0;
constexpr int kSell = 1;
// Band indices of a limit price through or outside the band
constexpr int kAbove = 2100;
constexpr int kBelow = -60;

int instrument_of(const bw::Msg& m) { return m[4] | (m[5] << 8); }

bw::InstrSetup kind_setup(int instrument, int kind, uint64_t end) {
  bw::InstrSetup s = bw::default_setup(ref_of(instrument));
  s.auction_kind = kind;
  s.end = end;
  return s;
}

void open_kind(Harness& h, int instrument, const bw::InstrSetup& s) {
  h.stage(s);
  h.command(instrument, bw::CMD_CONFIGURE);
  h.command(instrument, bw::CMD_OPEN);
}

void open_kind(Harness& h, int instrument, int kind, uint64_t end) {
  open_kind(h, instrument, kind_setup(instrument, kind, end));
}

// A limit add at a band index, of any class
RecordFields class_add(Harness& h, int instrument, int session, int side, int index, uint32_t qty, int order_class,
                       uint32_t disp = 0) {
  RecordFields f = add_order(h, instrument, session, side, price_at(instrument, index), qty, false, disp);
  f.order_class = order_class;
  return f;
}

RecordFields class_market(Harness& h, int instrument, int session, int side, uint32_t qty, int order_class) {
  RecordFields f = add_order(h, instrument, session, side, 0, qty, true);
  f.order_class = order_class;
  return f;
}

RecordFields class_modify(Harness& h, int instrument, int session, uint64_t coid, int side, int index, uint32_t qty,
                          int order_class, uint32_t disp = 0) {
  RecordFields f = modify_order(h, instrument, session, coid, side, price_at(instrument, index), qty, disp);
  f.order_class = order_class;
  return f;
}

// Send a record and give back its client order ID
uint64_t send(Harness& h, const RecordFields& f) {
  h.send_record(f);
  return f.coid;
}

// Time to build a book of this many records before its end
uint64_t build_time(Harness& h, int records) { return (uint64_t(records) * 16 + 8000) * h.tod_step() + 40000; }

// Run until the model has finished this many uncrosses since reset
void wait_uncrosses(Harness& h, uint64_t count) {
  const uint64_t start = h.cycle();
  while ((h.model().uncrosses_done() < count || h.model().pending() > 0) && !h.aborted()) {
    h.tick();
    if (h.cycle() - start > 4000000) {
      h.error("uncross " + std::to_string(count) + " did not finish: " + h.model().pending_summary());
      return;
    }
  }
  h.drain();
}

// Run through extensions until every instrument named is handed off
void wait_handed_off(Harness& h, const std::vector<int>& instruments) {
  for (int round = 0; round < 8 && !h.aborted(); ++round) {
    bool all = true;
    for (int i : instruments) all = all && h.model().phase(i) == bw::PH_HANDED_OFF;
    if (all) return;
    wait_uncrosses(h, h.model().uncrosses_done() + 1);
  }
  h.error("instruments not handed off after eight uncrosses");
}

// ---------------------------------------------------------------------------
// Messages of one instrument in the egress log, as lists worked by hand

struct Item {
  int type = 0;
  int code = 0;
  uint64_t coid = 0;
  uint64_t qty = 0;
  int64_t price = 0;
  bool operator==(const Item& o) const {
    return type == o.type && code == o.code && coid == o.coid && qty == o.qty && price == o.price;
  }
};

std::string items_text(const std::vector<Item>& items) {
  static const char* const names[] = {"?",     "ack",   "reject", "fill",     "auction",
                                      "extension", "state", "purge", "residual", "indicative"};
  std::string text;
  for (const Item& i : items) {
    char line[120];
    std::snprintf(line, sizeof line, " [%s code %d order %llu qty %llu price %lld]", names[i.type < 10 ? i.type : 0],
                  i.code, (unsigned long long)i.coid, (unsigned long long)i.qty, (long long)i.price);
    text += line;
  }
  return text.empty() ? " none" : text;
}

Item fill(uint64_t coid, uint64_t qty, bool complete, int64_t price) {
  return Item{bw::MSG_EXEC, complete ? 1 : 0, coid, qty, price};
}
Item residual(uint64_t coid, uint64_t qty, int64_t price) { return Item{bw::MSG_RESIDUAL, 0, coid, qty, price}; }
Item expiry(uint64_t coid, uint64_t qty, int64_t price) {
  return Item{bw::MSG_PURGE, bw::kPurgeExpiry, coid, qty, price};
}
Item purge(uint64_t coid, uint64_t qty, int64_t price) {
  return Item{bw::MSG_PURGE, bw::kPurgeClose, coid, qty, price};
}

Item item_of(const bw::Msg& m) {
  return Item{m[0], m[2], bw::msg_u64(m, 16), bw::msg_u32(m, 12), int64_t(bw::msg_u64(m, 24))};
}

// Execution reports of one side
std::vector<Item> fills_of(Harness& h, int instrument, int side) {
  std::vector<Item> out;
  for (auto& s : h.seen())
    if (s.msg[0] == bw::MSG_EXEC && instrument_of(s.msg) == instrument && (s.msg[3] & 1) == side)
      out.push_back(item_of(s.msg));
  return out;
}

// Residual orders (first messages) and expiries, in egress order
std::vector<Item> exports_of(Harness& h, int instrument) {
  std::vector<Item> out;
  for (auto& s : h.seen()) {
    if (instrument_of(s.msg) != instrument) continue;
    bool first = s.msg[0] == bw::MSG_RESIDUAL && s.msg[2] == 0;
    bool expired = s.msg[0] == bw::MSG_PURGE && s.msg[2] == bw::kPurgeExpiry;
    if (first || expired) out.push_back(item_of(s.msg));
  }
  return out;
}

std::vector<Item> purges_of(Harness& h, int instrument) {
  std::vector<Item> out;
  for (auto& s : h.seen())
    if (instrument_of(s.msg) == instrument && s.msg[0] == bw::MSG_PURGE) out.push_back(item_of(s.msg));
  return out;
}

std::vector<bw::Msg> results_of(Harness& h, int instrument) {
  std::vector<bw::Msg> out;
  for (auto& s : h.seen())
    if ((s.msg[0] == bw::MSG_AUCTION || s.msg[0] == bw::MSG_EXTENSION) && instrument_of(s.msg) == instrument)
      out.push_back(s.msg);
  return out;
}

// Run until an instrument's auction result or extension notice has left
void wait_result(Harness& h, int instrument) {
  const uint64_t start = h.cycle();
  while (results_of(h, instrument).empty() && !h.aborted()) {
    h.tick();
    if (h.cycle() - start > 2000000) {
      h.error("no auction result of instrument " + std::to_string(instrument) + ": " + h.model().pending_summary());
      return;
    }
  }
}

void check_items(Harness& h, const std::vector<Item>& seen, const std::vector<Item>& want, const std::string& what) {
  if (seen == want) return;
  h.error(what + ":\n    seen" + items_text(seen) + "\n    want" + items_text(want));
}

// The one auction result of an instrument: flags, band index, volume and price
void check_result(Harness& h, int instrument, int flags, int index, uint64_t volume, int64_t price,
                  const std::string& what) {
  std::vector<bw::Msg> results = results_of(h, instrument);
  if (results.size() != 1 || results[0][0] != bw::MSG_AUCTION) {
    h.error(what + ": expected one auction result, saw " + std::to_string(results.size()) + " results and notices");
    return;
  }
  const bw::Msg& m = results[0];
  bool ok = m[2] == flags && bw::msg_u32(m, 12) == uint32_t(index) && bw::msg_u64(m, 16) == volume &&
            int64_t(bw::msg_u64(m, 24)) == price;
  h.check(ok, what + ": " + bw::describe_msg(m));
  if (ok) h.note(what + ": " + bw::describe_msg(m));
}

// Each instrument's book is handed off empty
void check_empty(Harness& h, const std::vector<int>& instruments) {
  for (int i : instruments) {
    bool empty = true;
    for (int side = 0; side < 2; ++side) {
      bw::Model::SideView v = h.model().side_view(i, side);
      empty = empty && v.market.count == 0 && v.through.count == 0 && v.outside.count == 0 && v.in_band == 0 &&
              v.io_in_band == 0;
    }
    h.check(empty && h.model().phase(i) == bw::PH_HANDED_OFF,
            "instrument " + std::to_string(i) + " handed off with an empty book");
  }
}

// Model's answer for a record, to assert that a directed record met the case it aims at
int reject_of(Harness& h, uint64_t coid, int session, size_t from = 0) {
  const auto& seen = h.seen();
  for (size_t k = from; k < seen.size(); ++k) {
    const bw::Msg& m = seen[k].msg;
    if ((m[0] == bw::MSG_ACK || m[0] == bw::MSG_REJECT) && m[1] == session && bw::msg_u64(m, 16) == coid)
      return m[0] == bw::MSG_ACK ? 0 : m[2];
  }
  return -1;
}

// ---------------------------------------------------------------------------
// IO orders offset the surplus, fully and partly, on either side, and IO orders on the
// surplus side or beyond p0 never fill

void test_io_offset(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_RANDOM, 0.8);
  const uint64_t end = h.now() + build_time(h, 60);
  const int kinds[6] = {kClosing, kOpening, kClosing, kOpening, kClosing, kOpening};
  for (int i = 0; i < 6; ++i) open_kind(h, i, kinds[i], end);
  auto p = [](int i, int index) { return price_at(i, index); };

  // 0: buy 500 at 1030, sell 300 at 1020, so 1020, 1024 and 1030 each trade 300 with a
  // buy surplus of 200 and the highest wins. IO sells of 120 and 200 below p0 offer 320
  // there, so the extra volume is the whole surplus
  uint64_t a_buy = send(h, class_add(h, 0, 1, kBuy, 1030, 500, kRegular));
  uint64_t a_sell = send(h, class_add(h, 0, 2, kSell, 1020, 300, kRegular));
  uint64_t a_io1 = send(h, class_add(h, 0, 3, kSell, 1022, 120, kIo));
  uint64_t a_io2 = send(h, class_add(h, 0, 4, kSell, 1025, 200, kIo));
  uint64_t a_io3 = send(h, class_add(h, 0, 5, kSell, 1035, 100, kIo));

  // 1: the same regular book with 150 of IO supply at p0: V 450, 50 left on the buy side
  uint64_t b_buy = send(h, class_add(h, 1, 1, kBuy, 1030, 500, kRegular));
  uint64_t b_sell = send(h, class_add(h, 1, 2, kSell, 1020, 300, kRegular));
  uint64_t b_io1 = send(h, class_add(h, 1, 3, kSell, 1025, 150, kIo));
  uint64_t b_io2 = send(h, class_add(h, 1, 4, kSell, 1035, 100, kIo));

  // 2: the mirror, sell 500 at 1018 and buy 300 at 1028, so the lowest of 1018, 1024 and
  // 1028 wins with a sell surplus of 200; IO buys at p0 and above offer 150
  uint64_t c_sell = send(h, class_add(h, 2, 1, kSell, 1018, 500, kRegular));
  uint64_t c_buy = send(h, class_add(h, 2, 2, kBuy, 1028, 300, kRegular));
  uint64_t c_io1 = send(h, class_add(h, 2, 3, kBuy, 1023, 150, kIo));
  uint64_t c_io2 = send(h, class_add(h, 2, 4, kBuy, 1013, 100, kIo));

  // 3: the mirror, fully offset by one IO buy of 250 that fills 200
  uint64_t d_sell = send(h, class_add(h, 3, 1, kSell, 1018, 500, kRegular));
  uint64_t d_buy = send(h, class_add(h, 3, 2, kBuy, 1028, 300, kRegular));
  uint64_t d_io = send(h, class_add(h, 3, 3, kBuy, 1023, 250, kIo));

  // 4: a buy surplus with an IO buy on the surplus side, an IO sell at p0 and one a tick
  // beyond it: only the sell at p0 fills
  uint64_t e_buy = send(h, class_add(h, 4, 1, kBuy, 1030, 500, kRegular));
  uint64_t e_sell = send(h, class_add(h, 4, 2, kSell, 1020, 300, kRegular));
  uint64_t e_io_buy = send(h, class_add(h, 4, 3, kBuy, 1040, 400, kIo));
  uint64_t e_io_at = send(h, class_add(h, 4, 4, kSell, 1030, 50, kIo));
  uint64_t e_io_beyond = send(h, class_add(h, 4, 5, kSell, 1031, 80, kIo));

  // 5: the mirror, a sell surplus with an IO sell on the surplus side, an IO buy at p0
  // and one a tick below it
  uint64_t f_sell = send(h, class_add(h, 5, 1, kSell, 1018, 500, kRegular));
  uint64_t f_buy = send(h, class_add(h, 5, 2, kBuy, 1028, 300, kRegular));
  uint64_t f_io_sell = send(h, class_add(h, 5, 3, kSell, 1010, 400, kIo));
  uint64_t f_io_at = send(h, class_add(h, 5, 4, kBuy, 1018, 60, kIo));
  uint64_t f_io_beyond = send(h, class_add(h, 5, 5, kBuy, 1017, 90, kIo));
  h.drain();
  h.check(h.now() + 1000 < end, "books built before the end");
  h.monitor->checkpoint("books built");
  h.clear_seen();
  wait_uncrosses(h, 6);

  check_result(h, 0, 0, 1030, 500, p(0, 1030), "buy surplus fully offset: V = 300 + 200");
  check_items(h, fills_of(h, 0, kBuy), {fill(a_buy, 500, true, p(0, 1030))}, "instrument 0 buy fills");
  check_items(h, fills_of(h, 0, kSell),
              {fill(a_sell, 300, true, p(0, 1030)), fill(a_io1, 120, true, p(0, 1030)),
               fill(a_io2, 80, false, p(0, 1030))},
              "instrument 0 sell fills: the regular sell, then IO from the lowest price");
  check_items(h, exports_of(h, 0), {expiry(a_io2, 120, p(0, 1025)), expiry(a_io3, 100, p(0, 1035))},
              "instrument 0: both IO remainders expire");

  check_result(h, 1, 0, 1030, 450, p(1, 1030), "buy surplus partly offset: V = 300 + 150");
  check_items(h, fills_of(h, 1, kBuy), {fill(b_buy, 450, false, p(1, 1030))}, "instrument 1 buy fills");
  check_items(h, fills_of(h, 1, kSell), {fill(b_sell, 300, true, p(1, 1030)), fill(b_io1, 150, true, p(1, 1030))},
              "instrument 1 sell fills");
  check_items(h, exports_of(h, 1), {residual(b_buy, 50, p(1, 1030)), expiry(b_io2, 100, p(1, 1035))},
              "instrument 1: the buy remainder exported, the IO sell beyond p0 expired");

  check_result(h, 2, 0, 1018, 450, p(2, 1018), "sell surplus partly offset: V = 300 + 150");
  check_items(h, fills_of(h, 2, kBuy), {fill(c_buy, 300, true, p(2, 1018)), fill(c_io1, 150, true, p(2, 1018))},
              "instrument 2 buy fills: the regular buy, then the IO buy");
  check_items(h, fills_of(h, 2, kSell), {fill(c_sell, 450, false, p(2, 1018))}, "instrument 2 sell fills");
  check_items(h, exports_of(h, 2), {expiry(c_io2, 100, p(2, 1013)), residual(c_sell, 50, p(2, 1018))},
              "instrument 2: the IO buy below p0 expires, then the sell remainder is exported");

  check_result(h, 3, 0, 1018, 500, p(3, 1018), "sell surplus fully offset: V = 300 + 200");
  check_items(h, fills_of(h, 3, kBuy), {fill(d_buy, 300, true, p(3, 1018)), fill(d_io, 200, false, p(3, 1018))},
              "instrument 3 buy fills: the IO buy fills 200 of 250");
  check_items(h, fills_of(h, 3, kSell), {fill(d_sell, 500, true, p(3, 1018))}, "instrument 3 sell fills");
  check_items(h, exports_of(h, 3), {expiry(d_io, 50, p(3, 1023))}, "instrument 3: the IO remainder expires");

  check_result(h, 4, 0, 1030, 350, p(4, 1030), "IO on the surplus side and beyond p0: V = 300 + 50");
  check_items(h, fills_of(h, 4, kBuy), {fill(e_buy, 350, false, p(4, 1030))}, "instrument 4: no IO buy fills");
  check_items(h, fills_of(h, 4, kSell), {fill(e_sell, 300, true, p(4, 1030)), fill(e_io_at, 50, true, p(4, 1030))},
              "instrument 4: the IO sell at p0 fills, the one beyond does not");
  check_items(h, exports_of(h, 4),
              {residual(e_buy, 150, p(4, 1030)), expiry(e_io_buy, 400, p(4, 1040)),
               expiry(e_io_beyond, 80, p(4, 1031))},
              "instrument 4 export and expiries");

  check_result(h, 5, 0, 1018, 360, p(5, 1018), "mirror: V = 300 + 60");
  check_items(h, fills_of(h, 5, kBuy), {fill(f_buy, 300, true, p(5, 1018)), fill(f_io_at, 60, true, p(5, 1018))},
              "instrument 5: the IO buy at p0 fills, the one below does not");
  check_items(h, fills_of(h, 5, kSell), {fill(f_sell, 360, false, p(5, 1018))}, "instrument 5: no IO sell fills");
  check_items(h, exports_of(h, 5),
              {expiry(f_io_beyond, 90, p(5, 1017)), residual(f_sell, 140, p(5, 1018)),
               expiry(f_io_sell, 400, p(5, 1010))},
              "instrument 5: buy side first, then the regular sell remainder before the IO sell");
  check_empty(h, {0, 1, 2, 3, 4, 5});
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Band indices that hold only IO levels are never candidates

void test_io_only_tick(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const uint64_t end = h.now() + build_time(h, 30);
  open_kind(h, 0, kOpening, end);
  open_kind(h, 1, kClosing, end);
  open_kind(h, 2, kClosing, end);
  auto p = [](int i, int index) { return price_at(i, index); };

  // 0: 1030 (volume 100, +50) and 1040 (100, -50) tie and 1030 is nearer the reference.
  // 1035, where only an IO sell rests, would trade 100 with no surplus and win
  uint64_t a_buy_high = send(h, class_add(h, 0, 1, kBuy, 1040, 100, kRegular));
  uint64_t a_buy_low = send(h, class_add(h, 0, 1, kBuy, 1030, 50, kRegular));
  uint64_t a_sell_low = send(h, class_add(h, 0, 2, kSell, 1030, 100, kRegular));
  uint64_t a_sell_high = send(h, class_add(h, 0, 2, kSell, 1040, 50, kRegular));
  uint64_t a_io_mid = send(h, class_add(h, 0, 3, kSell, 1035, 30, kIo));
  uint64_t a_io_low = send(h, class_add(h, 0, 4, kSell, 1028, 20, kIo));

  // 1: a regular cross of 100 at 1030 with no surplus. IO buys and sells of 500 at 1025
  // would win there with 600 if they counted, and none fills
  uint64_t b_buy = send(h, class_add(h, 1, 1, kBuy, 1030, 100, kRegular));
  uint64_t b_sell = send(h, class_add(h, 1, 2, kSell, 1030, 100, kRegular));
  uint64_t b_io_buy = send(h, class_add(h, 1, 3, kBuy, 1025, 500, kIo));
  uint64_t b_io_sell = send(h, class_add(h, 1, 4, kSell, 1025, 500, kIo));

  // 2: buy 100 at 1030 and sell 60 at 1020 give a plateau of buy surpluses, so 1030
  // wins with v0 60 and s0 +40. Counted as supply, the IO sell of 100 at 1026 would
  // move the price to 1026 with a sell surplus; it fills 40 instead
  uint64_t c_buy = send(h, class_add(h, 2, 1, kBuy, 1030, 100, kRegular));
  uint64_t c_sell = send(h, class_add(h, 2, 2, kSell, 1020, 60, kRegular));
  uint64_t c_io = send(h, class_add(h, 2, 3, kSell, 1026, 100, kIo));
  h.drain();
  h.monitor->checkpoint("books built");
  h.clear_seen();
  wait_uncrosses(h, 3);

  check_result(h, 0, 0, 1030, 120, p(0, 1030), "1030 wins, not the IO-only 1035; V = 100 + 20");
  check_items(h, fills_of(h, 0, kBuy),
              {fill(a_buy_high, 100, true, p(0, 1030)), fill(a_buy_low, 20, false, p(0, 1030))},
              "instrument 0 buy fills from the best price");
  check_items(h, fills_of(h, 0, kSell),
              {fill(a_sell_low, 100, true, p(0, 1030)), fill(a_io_low, 20, true, p(0, 1030))},
              "instrument 0 sell fills: the regular sell, then the IO sell at 1028");
  check_items(h, exports_of(h, 0),
              {residual(a_buy_low, 30, p(0, 1030)), residual(a_sell_high, 50, p(0, 1040)),
               expiry(a_io_mid, 30, p(0, 1035))},
              "instrument 0: regular levels exported before the IO level of their side");

  check_result(h, 1, 0, 1030, 100, p(1, 1030), "a cross of 100 at 1030, the IO-only 1025 ignored");
  check_items(h, fills_of(h, 1, kBuy), {fill(b_buy, 100, true, p(1, 1030))}, "instrument 1 buy fills");
  check_items(h, fills_of(h, 1, kSell), {fill(b_sell, 100, true, p(1, 1030))}, "instrument 1 sell fills");
  check_items(h, exports_of(h, 1), {expiry(b_io_buy, 500, p(1, 1025)), expiry(b_io_sell, 500, p(1, 1025))},
              "instrument 1: both IO orders expire");

  check_result(h, 2, 0, 1030, 100, p(2, 1030), "1030 with a buy surplus, not the IO-only 1026; V = 60 + 40");
  check_items(h, fills_of(h, 2, kBuy), {fill(c_buy, 100, true, p(2, 1030))}, "instrument 2 buy fills");
  check_items(h, fills_of(h, 2, kSell), {fill(c_sell, 60, true, p(2, 1030)), fill(c_io, 40, false, p(2, 1030))},
              "instrument 2 sell fills: the IO sell fills 40 of 100");
  check_items(h, exports_of(h, 2), {expiry(c_io, 60, p(2, 1026))}, "instrument 2: the IO remainder expires");
  check_empty(h, {0, 1, 2});
}

// ---------------------------------------------------------------------------
// Tied ranges won by the reference, the far end and the near end, with other IO sums
// at each point that could have won

void test_io_plateau(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const uint64_t end = h.now() + build_time(h, 30);
  open_kind(h, 0, kClosing, end);
  open_kind(h, 1, kOpening, end);
  open_kind(h, 2, kClosing, end);
  auto p = [](int i, int index) { return price_at(i, index); };

  // 0: 1018 (+100), 1024 (-100) and 1030 (-100) tie with mixed signs, so the reference
  // wins with s0 -100. IO demand is 95 at 1018, 55 at 1024 and 25 at 1030
  uint64_t a_buy_high = send(h, class_add(h, 0, 1, kBuy, 1030, 100, kRegular));
  uint64_t a_buy_low = send(h, class_add(h, 0, 1, kBuy, 1018, 100, kRegular));
  uint64_t a_sell_low = send(h, class_add(h, 0, 2, kSell, 1018, 100, kRegular));
  uint64_t a_sell_ref = send(h, class_add(h, 0, 2, kSell, 1024, 100, kRegular));
  uint64_t a_io_26 = send(h, class_add(h, 0, 3, kBuy, 1026, 30, kIo));
  uint64_t a_io_20 = send(h, class_add(h, 0, 4, kBuy, 1020, 40, kIo));
  uint64_t a_io_35 = send(h, class_add(h, 0, 5, kBuy, 1035, 25, kIo));

  // 1: 1010, 1024 and 1040 each trade 100 with +100, so the highest, the far end, wins.
  // IO supply is 0 at 1010, 30 at 1024 and 70 at 1040
  uint64_t b_buy = send(h, class_add(h, 1, 1, kBuy, 1040, 200, kRegular));
  uint64_t b_sell = send(h, class_add(h, 1, 2, kSell, 1010, 100, kRegular));
  uint64_t b_io_12 = send(h, class_add(h, 1, 3, kSell, 1012, 30, kIo));
  uint64_t b_io_30 = send(h, class_add(h, 1, 4, kSell, 1030, 40, kIo));
  uint64_t b_io_45 = send(h, class_add(h, 1, 5, kSell, 1045, 50, kIo));

  // 2: 1008, 1024 and 1038 each trade 100 with -100, so the lowest wins. IO demand is
  // 70 at 1008, 30 at 1024 and 0 at 1038
  uint64_t c_sell = send(h, class_add(h, 2, 1, kSell, 1008, 200, kRegular));
  uint64_t c_buy = send(h, class_add(h, 2, 2, kBuy, 1038, 100, kRegular));
  uint64_t c_io_36 = send(h, class_add(h, 2, 3, kBuy, 1036, 30, kIo));
  uint64_t c_io_20 = send(h, class_add(h, 2, 4, kBuy, 1020, 40, kIo));
  uint64_t c_io_03 = send(h, class_add(h, 2, 5, kBuy, 1003, 50, kIo));
  h.drain();
  h.monitor->checkpoint("books built");
  h.clear_seen();
  wait_uncrosses(h, 3);

  check_result(h, 0, 2, 1024, 155, ref_of(0), "the reference wins, V = 100 + 55");
  check_items(h, fills_of(h, 0, kBuy),
              {fill(a_buy_high, 100, true, ref_of(0)), fill(a_io_35, 25, true, ref_of(0)),
               fill(a_io_26, 30, true, ref_of(0))},
              "instrument 0 buy fills: the regular buy, then IO from the highest price down to 1024");
  check_items(h, fills_of(h, 0, kSell),
              {fill(a_sell_low, 100, true, ref_of(0)), fill(a_sell_ref, 55, false, ref_of(0))},
              "instrument 0 sell fills");
  check_items(h, exports_of(h, 0),
              {residual(a_buy_low, 100, p(0, 1018)), expiry(a_io_20, 40, p(0, 1020)),
               residual(a_sell_ref, 45, p(0, 1024))},
              "instrument 0 export and expiry");

  check_result(h, 1, 0, 1040, 170, p(1, 1040), "the far end wins, V = 100 + 70");
  check_items(h, fills_of(h, 1, kBuy), {fill(b_buy, 170, false, p(1, 1040))}, "instrument 1 buy fills");
  check_items(h, fills_of(h, 1, kSell),
              {fill(b_sell, 100, true, p(1, 1040)), fill(b_io_12, 30, true, p(1, 1040)),
               fill(b_io_30, 40, true, p(1, 1040))},
              "instrument 1 sell fills: regular, then IO at 1012 and 1030");
  check_items(h, exports_of(h, 1), {residual(b_buy, 30, p(1, 1040)), expiry(b_io_45, 50, p(1, 1045))},
              "instrument 1 export and expiry");

  check_result(h, 2, 0, 1008, 170, p(2, 1008), "the near end wins, V = 100 + 70");
  check_items(h, fills_of(h, 2, kBuy),
              {fill(c_buy, 100, true, p(2, 1008)), fill(c_io_36, 30, true, p(2, 1008)),
               fill(c_io_20, 40, true, p(2, 1008))},
              "instrument 2 buy fills: regular, then IO from the highest price");
  check_items(h, fills_of(h, 2, kSell), {fill(c_sell, 170, false, p(2, 1008))}, "instrument 2 sell fills");
  check_items(h, exports_of(h, 2), {expiry(c_io_03, 50, p(2, 1003)), residual(c_sell, 30, p(2, 1008))},
              "instrument 2 expiry and export");
  check_empty(h, {0, 1, 2});
}

// ---------------------------------------------------------------------------
// Outcomes without a trade: no cross, a breach beyond the band and an equilibrium
// outside the collar (extensions that keep IO orders), and the last extension

void test_io_outcomes(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const uint64_t end = h.now() + build_time(h, 30);
  const uint64_t duration = 60000 * h.tod_step();
  auto p = [](int i, int index) { return price_at(i, index); };

  open_kind(h, 0, kOpening, end);
  bw::InstrSetup s = kind_setup(1, kClosing, end);
  s.collar_low = 1000;
  s.collar_high = 1030;
  s.ext_step = 5;
  s.ext_max = 1;
  s.ext_duration = duration;
  open_kind(h, 1, s);
  s = kind_setup(2, kOpening, end);
  s.ext_step = 10;
  s.ext_max = 1;
  s.ext_duration = duration;
  open_kind(h, 2, s);
  s = kind_setup(3, kClosing, end);
  s.collar_low = 1000;
  s.collar_high = 1030;
  s.ext_step = 10;
  s.ext_max = 2;
  s.ext_duration = duration;
  open_kind(h, 3, s);

  // 0: no regular cross, while IO orders cross each other and the regular book
  uint64_t a_buy = send(h, class_add(h, 0, 1, kBuy, 1014, 100, kRegular));
  uint64_t a_sell = send(h, class_add(h, 0, 2, kSell, 1034, 70, kRegular));
  uint64_t a_io_buy = send(h, class_add(h, 0, 3, kBuy, 1044, 50, kIo));
  uint64_t a_io_sell = send(h, class_add(h, 0, 4, kSell, 1004, 20, kIo));

  // 1: p0 1074 (volume 10, +20) above the collar: an extension that keeps every order,
  // then no trade after the last one
  uint64_t b_buy = send(h, class_add(h, 1, 1, kBuy, 1074, 30, kRegular));
  uint64_t b_sell = send(h, class_add(h, 1, 2, kSell, 1074, 10, kRegular));
  uint64_t b_io = send(h, class_add(h, 1, 3, kSell, 1064, 15, kIo));
  uint64_t b_co = send(h, class_add(h, 1, 4, kBuy, 924, 5, kCo));

  // 2: a through buy of 80 against a sell of 60 at 1030 breaches beyond the band. With
  // the IO sell of 40 counted in S, the through buy would no longer reach it
  uint64_t c_through = send(h, class_add(h, 2, 1, kBuy, kAbove, 80, kRegular));
  uint64_t c_sell = send(h, class_add(h, 2, 2, kSell, 1030, 60, kRegular));
  uint64_t c_io = send(h, class_add(h, 2, 3, kSell, 1028, 40, kIo));

  // 3: p0 1034 above the collar extends it to 1040 with the IO orders kept, and the
  // next end trades there with the IO sell
  uint64_t d_buy = send(h, class_add(h, 3, 1, kBuy, 1034, 100, kRegular));
  uint64_t d_sell = send(h, class_add(h, 3, 2, kSell, 1034, 60, kRegular));
  uint64_t d_io_sell = send(h, class_add(h, 3, 3, kSell, 1020, 25, kIo));
  uint64_t d_io_buy = send(h, class_add(h, 3, 4, kBuy, 1040, 15, kIo));
  h.drain();
  h.monitor->checkpoint("books built");
  h.clear_seen();

  // First ends: a no-cross result and three extension notices
  wait_uncrosses(h, 4);
  check_result(h, 0, 3, 1024, 0, ref_of(0), "no regular cross: no cross at the reference");
  h.check(fills_of(h, 0, kBuy).empty() && fills_of(h, 0, kSell).empty(), "instrument 0: no execution report");
  check_items(h, exports_of(h, 0),
              {residual(a_buy, 100, p(0, 1014)), expiry(a_io_buy, 50, p(0, 1044)), residual(a_sell, 70, p(0, 1034)),
               expiry(a_io_sell, 20, p(0, 1004))},
              "instrument 0: regular orders exported and IO orders expired, buy side first");
  struct Notice {
    int instrument;
    int flags;
    uint64_t collar;
    int index;
    int64_t price;
  };
  const Notice notices[] = {
      {1, 1, 1000u | (1035u << 16), 1074, p(1, 1074)},
      {2, 3, 0u | (2047u << 16), 2047, 0},
      {3, 1, 1000u | (1040u << 16), 1034, p(3, 1034)},
  };
  for (const Notice& n : notices) {
    std::vector<bw::Msg> r = results_of(h, n.instrument);
    bool ok = r.size() == 1 && r[0][0] == bw::MSG_EXTENSION && r[0][2] == n.flags && bw::msg_u32(r[0], 12) == 1 &&
              bw::msg_u64(r[0], 16) == (n.collar | (uint64_t(n.index) << 32)) &&
              int64_t(bw::msg_u64(r[0], 24)) == n.price;
    h.check(ok, "instrument " + std::to_string(n.instrument) + ": extension notice " +
                    (r.empty() ? std::string("missing") : bw::describe_msg(r[0])));
    h.check(exports_of(h, n.instrument).empty(), "the extension expires nothing");
    h.check(h.model().phase(n.instrument) == bw::PH_EXTENSION,
            "instrument " + std::to_string(n.instrument) + " in extension");
  }
  h.check(h.model().orders_live() == 4 + 3 + 4, "every order of the extended instruments still rests");
  h.monitor->checkpoint("in the extensions");
  h.check_registers();

  // Second ends: no trade after the last extension on 1 and 2, a trade in the widened
  // collar on 3
  h.clear_seen();
  wait_uncrosses(h, 7);
  check_result(h, 1, 4, 1074, 10, p(1, 1074), "no trade after the last extension, volume v0");
  h.check(fills_of(h, 1, kBuy).empty() && fills_of(h, 1, kSell).empty(), "instrument 1: no execution report");
  check_items(h, exports_of(h, 1),
              {residual(b_buy, 30, p(1, 1074)), expiry(b_co, 5, p(1, 924)), residual(b_sell, 10, p(1, 1074)),
               expiry(b_io, 15, p(1, 1064))},
              "instrument 1: the CO buy expires among the regular levels, the IO sell after them");
  check_result(h, 2, 12, 2047, 60, 0, "no trade beyond the band, volume S without IO");
  check_items(h, exports_of(h, 2),
              {residual(c_through, 80, p(2, kAbove)), residual(c_sell, 60, p(2, 1030)), expiry(c_io, 40, p(2, 1028))},
              "instrument 2 export and expiry");
  check_result(h, 3, 0, 1034, 85, p(3, 1034), "trade in the widened collar, V = 60 + 25");
  check_items(h, fills_of(h, 3, kBuy), {fill(d_buy, 85, false, p(3, 1034))}, "instrument 3 buy fills");
  check_items(h, fills_of(h, 3, kSell), {fill(d_sell, 60, true, p(3, 1034)), fill(d_io_sell, 25, true, p(3, 1034))},
              "instrument 3 sell fills");
  check_items(h, exports_of(h, 3), {residual(d_buy, 15, p(3, 1034)), expiry(d_io_buy, 15, p(3, 1040))},
              "instrument 3 export and expiry");
  check_empty(h, {0, 1, 2, 3});
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Allocation rate with IO levels in the book, measured as alloc_rate does

// Sustained interval between execution reports, checked against the target
double rate_of(Harness& h, size_t expected, const char* what) {
  std::vector<uint64_t> cycles;
  for (auto& m : h.seen())
    if (m.msg[0] == bw::MSG_EXEC) cycles.push_back(m.cycle);
  h.check(cycles.size() == expected, std::string(what) + ": " + std::to_string(cycles.size()) +
                                         " execution reports, expected " + std::to_string(expected));
  if (cycles.size() <= 10) return 0.0;
  double interval = middle_interval(cycles);
  double overall = double(cycles.back() - cycles.front()) / double(cycles.size() - 1);
  char text[240];
  std::snprintf(text, sizeof text,
                "%s: %zu execution reports, one every %.3f cycles sustained, %.3f overall (target 2)", what,
                cycles.size(), interval, overall);
  h.note(text);
  h.check(interval <= 2.0, std::string("allocation rate target missed, ") + text);
  cover_hit(cover_name("io", "alloc rate", "measured"));
  return interval;
}

// The book of the review: regular buys at 2000 and 1030 with 969 IO-only ticks between
// them, and regular sells at 1030, no surplus. Each regular quantity is split into
// orders of 5 so that the rate is taken over many reports. Without its IO orders the
// book is the control, which the same target holds
double review_book(Harness& h, int instrument, bool with_io) {
  const int deep = 150;
  const int io_ticks = 1999 - 1031 + 1;
  uint64_t end = h.now() + build_time(h, 4 * deep + io_ticks);
  open_kind(h, instrument, kOpening, end);
  for (int k = 0; k < deep; ++k) {
    h.send_record(class_add(h, instrument, 1, kBuy, 2000, 5, kRegular));
    h.send_record(class_add(h, instrument, 2, kSell, 1030, 5, kRegular));
    h.send_record(class_add(h, instrument, 3, kSell, 1030, 5, kRegular));
  }
  if (with_io)
    for (int index = 1031; index <= 1999; ++index) h.send_record(class_add(h, instrument, 4, kBuy, index, 1, kIo));
  for (int k = 0; k < deep; ++k) h.send_record(class_add(h, instrument, 5, kBuy, 1030, 5, kRegular));
  h.drain();
  h.check(h.now() + 1000 < end, "book of the review built before the end");
  h.note(std::string(with_io ? "book of the review: " : "the same book without IO orders: ") +
         std::to_string(h.model().orders_live()) + " orders on " + std::to_string(h.model().levels_live()) +
         " price levels");
  h.clear_seen();
  wait_uncrosses(h, h.model().uncrosses_done() + 1);
  check_result(h, instrument, 0, 1030, uint64_t(10 * deep), price_at(instrument, 1030),
               "the book of the review trades at 1030");
  h.check(exports_of(h, instrument).size() == size_t(with_io ? io_ticks : 0), "every IO buy expires at the hand-off");
  return rate_of(h, size_t(4 * deep),
                 with_io ? "969 IO-only ticks between two regular buy levels" : "control without IO orders");
}

void test_io_alloc_rate(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  // IO-only ticks cost the walkers nothing: the book of the review keeps the target, and
  // takes no longer than the same book without its IO orders
  double with_io = review_book(h, 0, true);
  double control = review_book(h, 2, false);
  char text[160];
  std::snprintf(text, sizeof text, "book of the review: one report every %.3f cycles with IO orders, %.3f without",
                with_io, control);
  h.note(text);
  // One cycle over the measured span is the resolution of the comparison
  h.check(with_io <= control + 0.0025, std::string("IO-only ticks slow the allocation: ") + text);

  // Regular buys alone at even indices with IO buys between them, sells on one deep
  // level: the lowest of 1000, 1024 and 1100 wins with a sell surplus of 750, and the
  // buy walker then fills 150 IO buys from the highest index
  const int pairs = 300;
  const int sells = 450;
  uint64_t end = h.now() + build_time(h, 2 * pairs + sells);
  open_kind(h, 1, kClosing, end);
  std::vector<uint64_t> io_buys;
  for (int k = 0; k < pairs; ++k) {
    h.send_record(class_add(h, 1, 6, kBuy, 1100 + 2 * k, 5, kRegular));
    io_buys.push_back(send(h, class_add(h, 1, 7, kBuy, 1101 + 2 * k, 5, kIo)));
  }
  for (int k = 0; k < sells; ++k) h.send_record(class_add(h, 1, 8, kSell, 1000, 5, kRegular));
  h.drain();
  h.check(h.now() + 1000 < end, "alternating book built before the end");
  h.clear_seen();
  wait_uncrosses(h, 3);
  rate_of(h, size_t(pairs + pairs / 2 + sells), "regular and IO levels alternating");
  check_result(h, 1, 0, 1000, uint64_t(5 * (pairs + pairs / 2)), price_at(1, 1000),
               "the alternating book trades V = 1500 + 750 at 1000");
  // The IO pass takes the IO buys from the highest index down, after every regular buy
  std::vector<Item> buys = fills_of(h, 1, kBuy);
  std::vector<Item> want_io;
  for (int k = 0; k < pairs / 2; ++k)
    want_io.push_back(fill(io_buys[size_t(pairs - 1 - k)], 5, true, price_at(1, 1000)));
  if (buys.size() == size_t(pairs + pairs / 2)) {
    std::vector<Item> io_part(buys.begin() + pairs, buys.end());
    check_items(h, io_part, want_io, "IO buys filled after the regular buys, from the highest index");
  } else {
    h.error("buy side: " + std::to_string(buys.size()) + " fills, expected 300 regular and 150 IO");
  }
  check_empty(h, {0, 1, 2});
}

// ---------------------------------------------------------------------------
// CO and IO records refused for their class, with the class code ahead of every book
// check and behind HOLD_FULL

void test_class_refusals(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  Monitor& monitor = *h.monitor;
  open_kind(h, 0, kOpening, kFarEnd);
  open_kind(h, 1, kClosing, kFarEnd);
  open_kind(h, 2, kVolatility, kFarEnd);
  open_kind(h, 3, kOpening, kFarEnd);

  struct Case {
    RecordFields record;
    int reason;
    const char* what;
  };
  std::vector<Case> cases;
  auto add_case = [&](const RecordFields& f, int reason, const char* what) { cases.push_back(Case{f, reason, what}); };

  // Resting orders that later records name
  RecordFields rest_regular = class_add(h, 0, 9, kBuy, 1010, 10, kRegular);
  RecordFields rest_closing = class_add(h, 1, 9, kBuy, 1010, 10, kRegular);
  RecordFields rest_co = class_add(h, 1, 9, kSell, 1040, 10, kCo);
  RecordFields rest_io = class_add(h, 1, 9, kSell, 1041, 10, kIo);
  for (const RecordFields& f : {rest_regular, rest_closing, rest_co, rest_io}) add_case(f, 0, "a resting order");

  // Kinds that refuse the class
  add_case(class_add(h, 0, 1, kBuy, 1010, 10, kCo), bw::RSN_CO_AUCTION, "CO limit in an opening auction");
  add_case(class_market(h, 0, 1, kSell, 10, kCo), bw::RSN_CO_AUCTION, "CO market in an opening auction");
  add_case(class_add(h, 2, 1, kBuy, 1010, 10, kCo), bw::RSN_CO_AUCTION, "CO in a volatility auction");
  add_case(class_add(h, 2, 1, kBuy, 1010, 10, kIo), bw::RSN_IO_AUCTION, "IO in a volatility auction");
  add_case(class_add(h, 2, 1, kBuy, kAbove, 10, kIo), bw::RSN_IO_AUCTION, "IO through in a volatility auction");
  // IO prices that are not in the band
  add_case(class_add(h, 0, 2, kBuy, kAbove, 10, kIo), bw::RSN_IO_PLACE, "IO buy through the band");
  add_case(class_add(h, 1, 2, kSell, kBelow, 10, kIo), bw::RSN_IO_PLACE, "IO sell through the band");
  add_case(class_add(h, 1, 2, kBuy, kBelow, 10, kIo), bw::RSN_IO_PLACE, "IO buy outside the band");
  add_case(class_add(h, 0, 2, kSell, kAbove, 10, kIo), bw::RSN_IO_PLACE, "IO sell outside the band");
  // Field errors
  add_case(class_market(h, 1, 3, kBuy, 10, kIo), bw::RSN_FIELD, "IO market order");
  add_case(class_add(h, 1, 3, kBuy, 1010, 10, 3), bw::RSN_FIELD, "class 3");
  add_case(class_add(h, 1, 3, kBuy, 1010, 10, 255), bw::RSN_FIELD, "class 255");
  RecordFields cancel_class = cancel_order(h, 1, 3, rest_closing.coid);
  cancel_class.order_class = kCo;
  add_case(cancel_class, bw::RSN_FIELD, "a cancel with byte 6 set");
  RecordFields resync_class;
  resync_class.kind = bw::KIND_RESYNC;
  resync_class.session = 3;
  resync_class.seq = h.next_seq(3);
  resync_class.order_class = kIo;
  add_case(resync_class, bw::RSN_FIELD, "a resync with byte 6 set");
  // Accepted in their kinds
  add_case(class_add(h, 1, 4, kBuy, 1011, 10, kCo), 0, "CO limit in a closing auction");
  add_case(class_market(h, 1, 4, kBuy, 10, kCo), 0, "CO market in a closing auction");
  add_case(class_add(h, 1, 4, kSell, kAbove, 10, kCo), 0, "CO sell outside the band in a closing auction");
  add_case(class_add(h, 0, 4, kBuy, 1011, 10, kIo), 0, "IO in an opening auction");
  add_case(class_add(h, 1, 4, kSell, 1050, 10, kIo, 5), 0, "IO iceberg in a closing auction");

  // The class code ahead of a duplicate ID
  RecordFields dup = class_add(h, 0, 9, kBuy, 1012, 10, kCo);
  dup.coid = rest_regular.coid;
  add_case(dup, bw::RSN_CO_AUCTION, "CO add whose ID is live, opening auction");
  dup = class_add(h, 2, 9, kSell, 1012, 10, kIo);
  dup.coid = rest_regular.coid;
  add_case(dup, bw::RSN_IO_AUCTION, "IO add whose ID is live, volatility auction");
  dup = class_add(h, 1, 9, kBuy, kAbove, 10, kIo);
  dup.coid = rest_regular.coid;
  add_case(dup, bw::RSN_IO_PLACE, "IO add through the band whose ID is live");
  dup = class_add(h, 1, 9, kBuy, 1012, 10, kIo);
  dup.coid = rest_regular.coid;
  add_case(dup, bw::RSN_DUPLICATE_ID, "IO add whose ID is live, closing auction");

  // Modifies: the class code ahead of the unknown ID and the changed class
  add_case(class_modify(h, 0, 9, rest_regular.coid, kBuy, 1012, 10, kCo), bw::RSN_CO_AUCTION,
           "modify to class CO in an opening auction");
  add_case(class_modify(h, 0, 9, h.new_coid(), kBuy, 1012, 10, kCo), bw::RSN_CO_AUCTION,
           "modify of an unknown ID with class CO in an opening auction");
  add_case(class_modify(h, 1, 9, rest_closing.coid, kBuy, 1012, 10, kCo), bw::RSN_MODIFY_CHANGE,
           "modify of a regular order to class CO");
  add_case(class_modify(h, 1, 9, rest_closing.coid, kBuy, 1012, 10, kIo), bw::RSN_MODIFY_CHANGE,
           "modify of a regular order to class IO");
  add_case(class_modify(h, 1, 9, rest_co.coid, kSell, 1040, 5, kRegular), bw::RSN_MODIFY_CHANGE,
           "modify of a CO order to class regular");
  add_case(class_modify(h, 1, 9, rest_co.coid, kSell, 1040, 5, kIo), bw::RSN_MODIFY_CHANGE,
           "modify of a CO order to class IO");
  add_case(class_modify(h, 1, 9, rest_io.coid, kSell, 1041, 5, kRegular), bw::RSN_MODIFY_CHANGE,
           "modify of an IO order to class regular");
  add_case(class_modify(h, 1, 9, rest_io.coid, kSell, 1041, 5, kCo), bw::RSN_MODIFY_CHANGE,
           "modify of an IO order to class CO");
  add_case(class_modify(h, 1, 9, rest_io.coid, kSell, kBelow, 5, kIo), bw::RSN_IO_PLACE,
           "modify of an IO order through the band");
  add_case(class_modify(h, 1, 9, rest_io.coid, kSell, 1045, 5, kIo), 0, "modify of an IO order to a new price");
  add_case(class_modify(h, 1, 9, rest_co.coid, kSell, kAbove, 5, kCo), 0, "modify of a CO order out of the band");

  h.clear_seen();
  for (const Case& c : cases) h.send_record(c.record);
  h.drain();
  for (const Case& c : cases) {
    int seen = -1;
    for (auto& s : h.seen()) {
      const bw::Msg& m = s.msg;
      if ((m[0] == bw::MSG_ACK || m[0] == bw::MSG_REJECT) && bw::msg_u32(m, 12) == c.record.seq &&
          m[1] == c.record.session)
        seen = m[0] == bw::MSG_ACK ? 0 : m[2];
    }
    h.check(seen == c.reason, std::string(c.what) + ": answered " + std::to_string(seen) + ", expected " +
                                  std::to_string(c.reason));
  }
  monitor.checkpoint("after the class refusals");
  h.check_registers();

  // Keys of one session that share a bucket pair: 16 fill both buckets and the stash,
  // then a CO key that would be ID_TABLE_FULL is refused for its class first
  const uint32_t mask = uint32_t(h.params().oid_buckets - 1);
  const int session = 5;
  uint32_t first0, first1;
  bw::Model::oid_hashes(session, 0x6000000, &first0, &first1);
  std::vector<uint64_t> keys;
  for (uint64_t coid = 0x6000000; keys.size() < 18; ++coid) {
    uint32_t a, b;
    bw::Model::oid_hashes(session, coid, &a, &b);
    if ((a & mask) == (first0 & mask) && (b & mask) == (first1 & mask)) keys.push_back(coid);
  }
  for (size_t k = 0; k < 16; ++k) {
    RecordFields f = class_add(h, 3, session, kBuy, 1000, 1, kRegular);
    f.coid = keys[k];
    h.send_record(f);
  }
  h.drain();
  h.check(h.model().oid_stash_used() == bw::kStash, "order-ID stash full");
  h.clear_seen();
  RecordFields co_full = class_add(h, 3, session, kBuy, 1000, 1, kCo);
  co_full.coid = keys[16];
  h.send_record(co_full);
  RecordFields io_full = class_add(h, 1, session, kBuy, 1000, 1, kIo);
  io_full.coid = keys[16];
  h.send_record(io_full);
  RecordFields io_place_full = class_add(h, 0, session, kBuy, kBelow, 1, kIo);
  io_place_full.coid = keys[17];
  h.send_record(io_place_full);
  h.drain();
  h.check(reject_of(h, keys[16], session) == bw::RSN_CO_AUCTION, "CO add with the order-ID table full: CO_AUCTION");
  int second = -1;
  int count = 0;
  for (auto& s : h.seen())
    if (s.msg[0] == bw::MSG_REJECT && bw::msg_u64(s.msg, 16) == keys[16] && ++count == 2) second = s.msg[2];
  h.check(second == bw::RSN_ID_TABLE_FULL, "IO add in a closing auction with the order-ID table full: ID_TABLE_FULL");
  h.check(reject_of(h, keys[17], session) == bw::RSN_IO_PLACE, "IO add outside the band with the table full: IO_PLACE");
  for (size_t k = 0; k < 16; ++k) h.send_record(cancel_order(h, 3, session, keys[k]));
  h.drain();

  // Market orders fill the order store, then the class codes come ahead of STORE_FULL
  int filled = 0;
  while (h.model().orders_live() < h.params().num_orders && !h.aborted()) {
    int batch = std::min(64, h.params().num_orders - h.model().orders_live());
    for (int j = 0; j < batch; ++j, ++filled) h.send_record(add_order(h, 3, 10 + filled % 4, filled % 2, 0, 1, true));
    h.drain();
  }
  h.check(h.model().orders_live() == h.params().num_orders, "order store full");
  h.clear_seen();
  const RecordFields full_cases[] = {
      class_add(h, 0, 11, kBuy, 1012, 10, kCo),    class_add(h, 2, 11, kBuy, 1012, 10, kIo),
      class_add(h, 1, 11, kBuy, kAbove, 10, kIo),  class_add(h, 1, 11, kBuy, 1012, 10, kCo),
      class_add(h, 1, 11, kSell, 1050, 10, kIo),   class_add(h, 0, 11, kBuy, 1012, 10, kRegular),
  };
  const int full_reasons[] = {bw::RSN_CO_AUCTION, bw::RSN_IO_AUCTION, bw::RSN_IO_PLACE,
                              bw::RSN_STORE_FULL,  bw::RSN_STORE_FULL, bw::RSN_STORE_FULL};
  for (const RecordFields& f : full_cases) h.send_record(f);
  h.drain();
  for (size_t k = 0; k < sizeof full_reasons / sizeof full_reasons[0]; ++k)
    h.check(reject_of(h, full_cases[k].coid, 11) == full_reasons[k],
            "store full, case " + std::to_string(k) + ": reason " +
                std::to_string(reject_of(h, full_cases[k].coid, 11)) + ", expected " + std::to_string(full_reasons[k]));
  monitor.checkpoint("after the store-full refusals");
  h.check_registers();
  for (int i = 0; i < 4; ++i) h.command(i, bw::CMD_CLOSE);
  h.drain();

  // A long allocation of an opening auction fills the hold queue. A CO add held before
  // the hand-off is replayed while handed off, and one that finds the queue full is
  // refused with HOLD_FULL, not with its class code
  const int per_side = 950;
  uint64_t end = h.now() + build_time(h, 2 * per_side);
  open_kind(h, 0, kOpening, end);
  for (int k = 0; k < per_side; ++k) {
    h.send_record(class_add(h, 0, k % 8, kBuy, 1030 + k % 30, 1, kRegular));
    h.send_record(class_add(h, 0, 8 + k % 8, kSell, 1000 + k % 30, 1, kRegular));
  }
  h.drain();
  h.clear_seen();
  while (h.now() < end + 20 * h.tod_step()) h.tick();
  const int held = h.params().hold_depth;
  std::vector<RecordFields> held_records;
  for (int k = 0; k < held + 4; ++k) {
    int order_class = k >= held || k % 3 == 0 ? kCo : (k % 3 == 1 ? kIo : kRegular);
    RecordFields f = class_add(h, 0, 12 + k % 2, kBuy, 1024, 1, order_class);
    held_records.push_back(f);
    h.send_record(f);
  }
  h.wait_ingress_idle();
  h.drain();
  int hold_full = 0;
  int state_rejects = 0;
  for (const RecordFields& f : held_records) {
    int reason = reject_of(h, f.coid, f.session);
    if (reason == bw::RSN_HOLD_FULL) ++hold_full;
    if (reason == bw::RSN_INSTR_STATE) ++state_rejects;
    if (reason != bw::RSN_HOLD_FULL && reason != bw::RSN_INSTR_STATE)
      h.error("held record of class " + std::to_string(f.order_class) + " answered " + std::to_string(reason));
  }
  h.note(std::to_string(hold_full) + " HOLD_FULL and " + std::to_string(state_rejects) +
         " INSTR_STATE rejects of held records");
  // The uncross outlasts the records, so exactly the CO adds past the queue's depth
  // find it full
  h.check(hold_full == 4 && state_rejects == held,
          "the CO adds past the hold queue are HOLD_FULL, the held records INSTR_STATE");
  cover_hit(cover_name("class", "hold full", "before class"), uint64_t(hold_full));
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Cancel and modify of CO and IO orders with icebergs, then held records replayed across
// an OPEN that changes the kind

void test_class_book(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_RANDOM, 0.7);
  auto p = [](int i, int index) { return price_at(i, index); };
  uint64_t end = h.now() + build_time(h, 40);
  open_kind(h, 0, kClosing, end);

  uint64_t c1 = send(h, class_add(h, 0, 1, kBuy, 1030, 100, kCo));
  uint64_t c2 = send(h, class_market(h, 0, 2, kBuy, 40, kCo));
  uint64_t c3 = send(h, class_add(h, 0, 3, kSell, 1020, 200, kCo, 50));
  uint64_t i1 = send(h, class_add(h, 0, 4, kSell, 1025, 80, kIo, 20));
  uint64_t i2 = send(h, class_add(h, 0, 5, kSell, 1026, 120, kIo));
  uint64_t i3 = send(h, class_add(h, 0, 6, kBuy, 1022, 60, kIo));
  uint64_t r1 = send(h, class_add(h, 0, 7, kBuy, 1030, 290, kRegular));
  uint64_t r2 = send(h, class_add(h, 0, 8, kSell, 1020, 100, kRegular));
  uint64_t c4 = send(h, class_add(h, 0, 9, kBuy, kAbove, 30, kCo));
  uint64_t c5 = send(h, class_add(h, 0, 10, kSell, kAbove, 20, kCo));
  h.drain();
  size_t mark = h.seen().size();

  // Cancels, and modifies that keep or lose the place
  h.send_record(cancel_order(h, 0, 9, c4));
  h.send_record(cancel_order(h, 0, 6, i3));
  h.send_record(class_modify(h, 0, 4, i1, kSell, 1025, 60, kIo, 20));
  h.send_record(class_modify(h, 0, 5, i2, kSell, 1024, 120, kIo));
  h.send_record(class_modify(h, 0, 1, c1, kBuy, 1030, 120, kCo));
  h.send_record(class_modify(h, 0, 3, c3, kSell, 1020, 200, kCo, 40));
  h.send_record(class_modify(h, 0, 10, c5, kSell, 1040, 20, kCo));
  RecordFields market_modify = class_market(h, 0, 2, kBuy, 40, kCo);
  market_modify.kind = bw::KIND_MODIFY;
  market_modify.coid = c2;
  h.send_record(market_modify);
  h.send_record(class_modify(h, 0, 4, i1, kSell, kAbove, 60, kIo));
  h.send_record(class_modify(h, 0, 4, i1, kSell, 1025, 0, kIo));
  h.drain();
  struct Answer {
    uint64_t coid;
    int session;
    int type;
    int code;
    bool kept;
  };
  const Answer answers[] = {
      {c4, 9, bw::MSG_ACK, bw::KIND_CANCEL, false}, {i3, 6, bw::MSG_ACK, bw::KIND_CANCEL, false},
      {i1, 4, bw::MSG_ACK, bw::KIND_MODIFY, true},  {i2, 5, bw::MSG_ACK, bw::KIND_MODIFY, false},
      {c1, 1, bw::MSG_ACK, bw::KIND_MODIFY, false}, {c3, 3, bw::MSG_ACK, bw::KIND_MODIFY, true},
      {c5, 10, bw::MSG_ACK, bw::KIND_MODIFY, false}, {c2, 2, bw::MSG_ACK, bw::KIND_MODIFY, true},
      {i1, 4, bw::MSG_REJECT, bw::RSN_IO_PLACE, false}, {i1, 4, bw::MSG_REJECT, bw::RSN_QUANTITY, false},
  };
  size_t at = mark;
  for (const Answer& a : answers) {
    bool found = false;
    for (; at < h.seen().size() && !found; ++at) {
      const bw::Msg& m = h.seen()[at].msg;
      if ((m[0] != bw::MSG_ACK && m[0] != bw::MSG_REJECT) || m[1] != a.session || bw::msg_u64(m, 16) != a.coid)
        continue;
      found = true;
      bool ok = m[0] == a.type && m[2] == a.code && (m[0] != bw::MSG_ACK || bool(m[28] & bw::kAckKept) == a.kept);
      h.check(ok, "answer to order " + std::to_string(a.coid) + ": " + bw::describe_msg(m));
    }
    h.check(found, "an answer for order " + std::to_string(a.coid) + " in record order");
  }

  // Buys: market CO 40, 290 and the moved CO 120 at 1030; sells: 100 and the CO iceberg
  // 200 at 1020, the moved CO 20 at 1040, IO 120 at 1024 and the IO iceberg 60 at 1025.
  // 1020, 1024 and 1030 trade 300 with +150, so 1030 wins and the IO sells fill 150
  h.clear_seen();
  wait_uncrosses(h, 1);
  check_result(h, 0, 0, 1030, 450, p(0, 1030), "closing auction with CO and IO orders: V = 300 + 150");
  check_items(h, fills_of(h, 0, kBuy),
              {fill(c2, 40, true, p(0, 1030)), fill(r1, 290, true, p(0, 1030)), fill(c1, 120, true, p(0, 1030))},
              "buy fills: the CO market order, then 1030 in arrival order after the CO order lost its place");
  check_items(h, fills_of(h, 0, kSell),
              {fill(c3, 200, true, p(0, 1030)), fill(r2, 100, true, p(0, 1030)), fill(i2, 120, true, p(0, 1030)),
               fill(i1, 30, false, p(0, 1030))},
              "sell fills: the CO iceberg and the regular sell, then the moved IO sell and 30 of the IO iceberg");
  check_items(h, exports_of(h, 0), {expiry(c5, 20, p(0, 1040)), expiry(i1, 30, p(0, 1025))},
              "the CO sell and the IO iceberg's remainder expire, one message each");
  check_empty(h, {0});

  // Held records across an OPEN that changes the kind. An opening auction of 400 fills a
  // side hands off; records and an OPEN for a closing auction wait in its hold list
  h.set_egress(EGRESS_READY);
  const int per_side = 400;
  struct Reopen {
    int instrument;
    int from;
    int to;
  };
  const Reopen reopens[] = {{1, kOpening, kClosing}, {2, kClosing, kVolatility}, {3, kVolatility, kOpening}};
  uint64_t done = h.model().uncrosses_done();
  for (const Reopen& r : reopens) {
    end = h.now() + build_time(h, 2 * per_side);
    open_kind(h, r.instrument, r.from, end);
    for (int k = 0; k < per_side; ++k) {
      h.send_record(class_add(h, r.instrument, k % 8, kBuy, 1030, 1, kRegular));
      h.send_record(class_add(h, r.instrument, 8 + k % 8, kSell, 1020, 1, kRegular));
    }
    h.drain();
    h.clear_seen();
    wait_result(h, r.instrument);
    std::vector<RecordFields> before = {class_add(h, r.instrument, 12, kBuy, 1010, 5, kCo),
                                        class_add(h, r.instrument, 12, kBuy, 1010, 5, kIo)};
    for (const RecordFields& f : before) h.send_record(f);
    bw::InstrSetup s = kind_setup(r.instrument, r.to, kFarEnd);
    h.stage(s);
    h.command(r.instrument, bw::CMD_OPEN, false);
    std::vector<RecordFields> after = {class_add(h, r.instrument, 13, kBuy, 1010, 5, kCo),
                                       class_add(h, r.instrument, 13, kBuy, 1010, 5, kIo),
                                       class_add(h, r.instrument, 13, kBuy, kAbove, 5, kIo),
                                       class_market(h, r.instrument, 13, kBuy, 5, kCo)};
    for (const RecordFields& f : after) h.send_record(f);
    h.wait_ingress_idle();
    ++done;
    wait_uncrosses(h, done);
    h.wait_command_idle();
    h.drain();
    for (const RecordFields& f : before)
      h.check(reject_of(h, f.coid, f.session) == bw::RSN_INSTR_STATE,
              "a class record held ahead of the OPEN is replayed while handed off");
    const int co_reason = r.to == kClosing ? 0 : bw::RSN_CO_AUCTION;
    const int io_reason = r.to == kVolatility ? bw::RSN_IO_AUCTION : 0;
    const int place_reason = r.to == kVolatility ? bw::RSN_IO_AUCTION : bw::RSN_IO_PLACE;
    const int want[] = {co_reason, io_reason, place_reason, co_reason};
    for (size_t k = 0; k < after.size(); ++k)
      h.check(reject_of(h, after[k].coid, after[k].session) == want[k],
              "held class record " + std::to_string(k) + " checked against the kind the OPEN set: answered " +
                  std::to_string(reject_of(h, after[k].coid, after[k].session)) + ", expected " +
                  std::to_string(want[k]));
    h.apb_write(bw::REG_PHASE_SELECT, uint32_t(r.instrument));
    uint32_t phase = h.apb_read(bw::REG_PHASE);
    h.check(phase == (uint32_t(bw::PH_CALL) | (uint32_t(r.to) << 16)), "PHASE reads the call of the new kind");
    h.read_check(bw::REG_PHASE, "PHASE");
  }

  // A held CO record replayed into an extension keeps the closing kind
  end = h.now() + build_time(h, 2 * per_side);
  bw::InstrSetup s = kind_setup(4, kClosing, end);
  s.collar_low = 1000;
  s.collar_high = 1025;
  s.ext_max = 1;
  s.ext_duration = 200000 * h.tod_step();
  open_kind(h, 4, s);
  for (int k = 0; k < per_side; ++k) {
    h.send_record(class_add(h, 4, k % 8, kBuy, 1030, 1, kRegular));
    h.send_record(class_add(h, 4, 8 + k % 8, kSell, 1030, 1, kRegular));
  }
  h.drain();
  h.clear_seen();
  // Egress held off keeps the extension notice, and so the records stamped after the
  // end stay in the hold list until the extension starts
  h.set_egress(EGRESS_BLOCK);
  while (h.now() < end + 100 * h.tod_step() && !h.aborted()) h.tick();
  RecordFields held_co = class_add(h, 4, 14, kBuy, 1010, 5, kCo);
  RecordFields held_io = class_add(h, 4, 14, kSell, 1040, 5, kIo);
  h.send_record(held_co);
  h.send_record(held_io);
  h.run(200);
  h.set_egress(EGRESS_READY);
  ++done;
  wait_uncrosses(h, done);
  h.check(h.model().phase(4) == bw::PH_EXTENSION, "instrument 4 extended");
  h.check(reject_of(h, held_co.coid, 14) == 0 && reject_of(h, held_io.coid, 14) == 0,
          "held CO and IO adds replayed into the extension are accepted");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Expiry at hand-off mixed with the residual export, over every queue and class

void test_expiry_mix(Harness& h) {
  h.set_ingress(0.02, 0.2);
  h.set_egress(EGRESS_RANDOM, 0.6);
  const int orders = 600;
  const uint64_t end = h.now() + build_time(h, 2 * orders);
  open_kind(h, 0, kClosing, end);
  open_kind(h, 1, kOpening, end + 5000 * h.tod_step());
  size_t classes[2][3] = {};
  for (int instrument = 0; instrument < 2; ++instrument) {
    for (int k = 0; k < orders; ++k) {
      int side = int(h.below(2));
      double u = h.uniform();
      int order_class = u < 0.3 ? kIo : (u < 0.55 && instrument == 0 ? kCo : kRegular);
      uint32_t qty = uint32_t(1 + h.below(30));
      uint32_t disp = h.uniform() < 0.2 ? uint32_t(h.below(qty)) : 0;
      double place = h.uniform();
      RecordFields f;
      if (order_class != kIo && place < 0.06) {
        f = class_market(h, instrument, k % 16, side, qty, order_class);
      } else if (order_class != kIo && place < 0.12) {
        f = class_add(h, instrument, k % 16, side, side == kBuy ? kAbove : kBelow, qty, order_class, disp);
      } else if (order_class != kIo && place < 0.18) {
        f = class_add(h, instrument, k % 16, side, side == kBuy ? kBelow : kAbove, qty, order_class, disp);
      } else {
        // Buys mostly below the reference and sells above it, so the book crosses a little
        int index = side == kBuy ? 990 + int(h.below(40)) : 1020 + int(h.below(40));
        f = class_add(h, instrument, k % 16, side, index, qty, order_class, disp);
      }
      ++classes[instrument][order_class];
      h.send_record(f);
    }
  }
  h.drain();
  h.check(h.now() + 1000 < end, "books built before the end");
  h.monitor->checkpoint("books built");
  h.clear_seen();
  wait_handed_off(h, {0, 1});
  for (int instrument = 0; instrument < 2; ++instrument) {
    size_t expired = 0, exported = 0, fills = 0;
    bool export_started = false, fill_after_export = false;
    for (auto& s : h.seen()) {
      if (instrument_of(s.msg) != instrument) continue;
      if (s.msg[0] == bw::MSG_PURGE && s.msg[2] == bw::kPurgeExpiry) {
        ++expired;
        export_started = true;
      }
      if (s.msg[0] == bw::MSG_RESIDUAL) {
        if (s.msg[2] == 0) ++exported;
        export_started = true;
      }
      if (s.msg[0] == bw::MSG_EXEC) {
        ++fills;
        if (export_started) fill_after_export = true;
      }
    }
    char text[200];
    std::snprintf(text, sizeof text,
                  "instrument %d: %zu regular, %zu CO and %zu IO orders; %zu fills, %zu residual orders, %zu expiries",
                  instrument, classes[instrument][0], classes[instrument][1], classes[instrument][2], fills, exported,
                  expired);
    h.note(text);
    h.check(expired > 0 && exported > 0, "expiries and residual orders both seen");
    h.check(!fill_after_export, "every execution report before the export");
  }
  check_empty(h, {0, 1});
  h.check_registers();
}

// CLOSE during a closing call purges CO and IO orders with code 0, and a CLOSE applied
// after a hand-off finds them already expired
void test_close_classes(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_RANDOM, 0.8);
  auto p = [](int i, int index) { return price_at(i, index); };
  open_kind(h, 0, kClosing, kFarEnd);
  uint64_t io_low = send(h, class_add(h, 0, 1, kBuy, 1000, 10, kIo));
  uint64_t co_market = send(h, class_market(h, 0, 2, kBuy, 20, kCo));
  uint64_t reg_low = send(h, class_add(h, 0, 3, kBuy, 1000, 30, kRegular));
  uint64_t co_through = send(h, class_add(h, 0, 4, kBuy, kAbove, 40, kCo));
  uint64_t co_level = send(h, class_add(h, 0, 5, kBuy, 1010, 50, kCo, 10));
  uint64_t co_outside = send(h, class_add(h, 0, 6, kBuy, kBelow, 60, kCo));
  uint64_t io_high = send(h, class_add(h, 0, 7, kBuy, 1012, 70, kIo, 7));
  uint64_t io_sell = send(h, class_add(h, 0, 8, kSell, 1040, 80, kIo));
  uint64_t co_sell = send(h, class_add(h, 0, 9, kSell, 1045, 90, kCo));
  h.drain();
  h.clear_seen();
  h.command(0, bw::CMD_CLOSE);
  h.drain();
  check_items(h, purges_of(h, 0),
              {purge(co_market, 20, 0), purge(co_through, 40, p(0, kAbove)), purge(co_outside, 60, p(0, kBelow)),
               purge(reg_low, 30, p(0, 1000)), purge(co_level, 50, p(0, 1010)), purge(io_low, 10, p(0, 1000)),
               purge(io_high, 70, p(0, 1012)), purge(co_sell, 90, p(0, 1045)), purge(io_sell, 80, p(0, 1040))},
              "close of a closing call: market, through, outside, regular levels, then IO levels, buy side first");
  h.check(h.model().phase(0) == bw::PH_CLOSED, "instrument 0 closed");

  // A CLOSE held behind an uncross that hands off: the export expires the CO and IO
  // orders and the close purges nothing
  const int per_side = 400;
  const uint64_t end = h.now() + build_time(h, 2 * per_side + 10);
  open_kind(h, 1, kClosing, end);
  for (int k = 0; k < per_side; ++k) {
    h.send_record(class_add(h, 1, k % 8, kBuy, 1030, 1, k % 5 == 0 ? kCo : kRegular));
    h.send_record(class_add(h, 1, 8 + k % 8, kSell, 1020, 1, kRegular));
  }
  uint64_t io_left = send(h, class_add(h, 1, 9, kBuy, 1010, 15, kIo));
  uint64_t co_left = send(h, class_add(h, 1, 9, kSell, 1060, 25, kCo));
  h.drain();
  h.clear_seen();
  h.set_egress(EGRESS_READY);
  wait_result(h, 1);
  h.command(1, bw::CMD_CLOSE, false);
  wait_uncrosses(h, 1);
  h.wait_command_idle();
  h.drain();
  h.check(purges_of(h, 1).size() == 2, "no purge cancel after the hand-off, only the two expiries");
  check_items(h, exports_of(h, 1), {expiry(io_left, 15, p(1, 1010)), expiry(co_left, 25, p(1, 1060))},
              "the IO buy and the CO sell expire at the hand-off");
  h.check(h.model().phase(1) == bw::PH_CLOSED, "instrument 1 closed after the hand-off");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Price levels of either class: every in-band price level of the specification's count
// holds one regular and one IO order

void test_io_levels_full(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const int instruments = h.params().num_instruments;
  const int levels = h.params().num_levels;
  const int per_side = levels / (2 * instruments);
  for (int i = 0; i < instruments; ++i) open_kind(h, i, i % 2 ? kClosing : kOpening, kFarEnd);

  // Buys below the reference and sells above it, so no book crosses. The level table's
  // placement depends on the order of the adds as well as on the hash: this order, one
  // instrument after another, places every level at both sizes, while the same book
  // added one tick after another across all instruments leaves 888 of its 16,384
  // levels without a slot at full size
  std::vector<RecordFields> regular;
  int sent = 0;
  for (int i = 0; i < instruments; ++i) {
    for (int k = 0; k < per_side; ++k) {
      for (int side = 0; side < 2; ++side) {
        int index = side == kBuy ? bw::kRefIndex - 1 - k : bw::kRefIndex + 1 + k;
        RecordFields r = class_add(h, i, sent % 16, side, index, 10, kRegular);
        h.send_record(r);
        regular.push_back(r);
        h.send_record(class_add(h, i, (sent + 1) % 16, side, index, 10, kIo));
        sent += 2;
      }
    }
    if (i % 4 == 3) h.drain();
  }
  h.drain();
  int rejected = 0;
  for (auto& kv : h.tally)
    if (kv.first.first == bw::MSG_REJECT) rejected += int(kv.second);
  char text[200];
  std::snprintf(text, sizeof text,
                "%d records for %d price levels, %d rejected; %d orders, %d price levels, %d level entries", sent,
                levels, rejected, h.model().orders_live(), h.model().levels_live(), h.model().level_entries());
  h.note(text);
  h.check(rejected == 0, "every add of the full set of price levels accepted");
  h.check(h.model().levels_live() == levels && h.model().level_entries() == 2 * levels,
          "the model holds the price levels with two entries each");
  h.check(h.apb_read(bw::REG_LEVELS_LIVE) == uint32_t(levels), "LEVELS_LIVE reads NUM_LEVELS");
  h.read_check(bw::REG_ORDERS_LIVE, "ORDERS_LIVE");
  h.monitor->checkpoint("every price level live");

  // A regular order leaves its price level live beside its IO level, and a new price
  // level is refused while NUM_LEVELS are live
  const RecordFields& gone = regular[0];
  h.send_record(cancel_order(h, gone.instrument, gone.session, gone.coid));
  h.drain();
  h.read_check(bw::REG_LEVELS_LIVE, "LEVELS_LIVE");
  h.clear_seen();
  RecordFields fresh = class_add(h, 0, 3, kBuy, 900, 10, kRegular);
  RecordFields fresh_io = class_add(h, 1, 3, kSell, 1200, 10, kIo);
  int gone_index = gone.side == kBuy ? bw::kRefIndex - 1 : bw::kRefIndex + 1;
  RecordFields back = class_add(h, gone.instrument, 4, gone.side, gone_index, 10, kRegular);
  h.send_record(fresh);
  h.send_record(fresh_io);
  h.send_record(back);
  h.drain();
  h.check(reject_of(h, fresh.coid, 3) == bw::RSN_LEVEL_TABLE_FULL, "a regular add at a new price level is refused");
  h.check(reject_of(h, fresh_io.coid, 3) == bw::RSN_LEVEL_TABLE_FULL, "an IO add at a new price level is refused");
  h.check(reject_of(h, back.coid, 4) == 0, "a regular add beside the IO level of a live price level is accepted");
  h.check(h.apb_read(bw::REG_LEVELS_LIVE) == uint32_t(levels), "LEVELS_LIVE still reads NUM_LEVELS");
  h.monitor->checkpoint("after the refused price levels");
  h.check_registers();
  for (int i = 0; i < instruments; ++i) h.command(i, bw::CMD_CLOSE);
  h.drain();
  h.check(h.apb_read(bw::REG_LEVELS_LIVE) == 0, "LEVELS_LIVE reads 0 after the closes");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Indicatives with IO orders during a closing call

void ind_settle(Harness& h, uint64_t cycles) {
  h.drain();
  h.run(cycles);
  h.drain();
  for (int i = 0; i < h.params().num_instruments; ++i) {
    if (!h.model().ind().is_open(i)) continue;
    std::string why;
    h.check(h.model().ind().settled(i, &why), why);
  }
  h.read_check(bw::REG_IND_PUBLISHED, "IND_PUBLISHED");
}

bw::IndFigures ind_figures(int64_t price, uint64_t volume, int64_t surplus, int flags) {
  bw::IndFigures f;
  f.price = price;
  f.volume = volume;
  f.imbalance = uint64_t(surplus < 0 ? -surplus : surplus);
  f.flags = flags | (surplus < 0 ? bw::IND_SELL_SIDE : 0);
  return f;
}

void expect_ind(Harness& h, int instrument, const bw::IndFigures& want, const char* what) {
  bw::IndFigures model = h.model().indicative_figures(instrument);
  h.check(model == want, std::string(what) + ": model figures " + bw::describe_figures(model) + ", worked by hand " +
                             bw::describe_figures(want));
  const bw::Msg* last = nullptr;
  for (auto& s : h.seen())
    if (s.msg[0] == bw::MSG_INDICATIVE && instrument_of(s.msg) == instrument) last = &s.msg;
  if (!last) {
    h.error(std::string(what) + ": no indicative seen");
    return;
  }
  bw::IndFigures got;
  got.flags = (*last)[2];
  uint64_t value = bw::msg_u64(*last, 16);
  got.volume = value & ((uint64_t(1) << 48) - 1);
  got.imbalance = bw::msg_u32(*last, 12) | ((value >> 48) << 32);
  got.price = int64_t(bw::msg_u64(*last, 24));
  h.check(got == want, std::string(what) + ": last indicative " + bw::describe_figures(got) + ", worked by hand " +
                           bw::describe_figures(want));
  h.note(std::string(what) + ": " + bw::describe_figures(got));
}

void test_ind_kinds(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  auto p = [](int i, int index) { return price_at(i, index); };
  for (int i = 0; i < 10; ++i) {
    bw::InstrSetup s = kind_setup(i, i == 9 ? kOpening : kClosing, kFarEnd);
    if (i == 8) {
      s.collar_low = 1000;
      s.collar_high = 1030;
    }
    open_kind(h, i, s);
  }
  ind_settle(h, 4000);

  // Buy surplus fully, then partly, offset; the sell-side mirror
  for (int i : {0, 1}) {
    h.send_record(class_add(h, i, 1, kBuy, 1030, 500, kRegular));
    h.send_record(class_add(h, i, 2, kSell, 1020, 300, kRegular));
  }
  h.send_record(class_add(h, 0, 3, kSell, 1022, 120, kIo));
  h.send_record(class_add(h, 0, 4, kSell, 1025, 200, kIo));
  uint64_t partly = send(h, class_add(h, 1, 3, kSell, 1025, 150, kIo));
  h.send_record(class_add(h, 1, 4, kSell, 1035, 100, kIo));
  h.send_record(class_add(h, 2, 1, kSell, 1018, 500, kRegular));
  h.send_record(class_add(h, 2, 2, kBuy, 1028, 300, kRegular));
  h.send_record(class_add(h, 2, 3, kBuy, 1023, 150, kIo));
  h.send_record(class_add(h, 2, 4, kBuy, 1013, 100, kIo));
  // IO on the surplus side and beyond p0
  h.send_record(class_add(h, 3, 1, kBuy, 1030, 500, kRegular));
  h.send_record(class_add(h, 3, 2, kSell, 1020, 300, kRegular));
  h.send_record(class_add(h, 3, 3, kBuy, 1040, 400, kIo));
  h.send_record(class_add(h, 3, 4, kSell, 1030, 50, kIo));
  h.send_record(class_add(h, 3, 5, kSell, 1031, 80, kIo));
  // An IO-only tick that would win as a candidate
  h.send_record(class_add(h, 4, 1, kBuy, 1040, 100, kRegular));
  h.send_record(class_add(h, 4, 1, kBuy, 1030, 50, kRegular));
  h.send_record(class_add(h, 4, 2, kSell, 1030, 100, kRegular));
  h.send_record(class_add(h, 4, 2, kSell, 1040, 50, kRegular));
  h.send_record(class_add(h, 4, 3, kSell, 1035, 30, kIo));
  h.send_record(class_add(h, 4, 4, kSell, 1028, 20, kIo));
  // A tie won by the reference, and one won by the far end
  h.send_record(class_add(h, 5, 1, kBuy, 1030, 100, kRegular));
  h.send_record(class_add(h, 5, 1, kBuy, 1018, 100, kRegular));
  h.send_record(class_add(h, 5, 2, kSell, 1018, 100, kRegular));
  h.send_record(class_add(h, 5, 2, kSell, 1024, 100, kRegular));
  h.send_record(class_add(h, 5, 3, kBuy, 1026, 30, kIo));
  h.send_record(class_add(h, 5, 4, kBuy, 1020, 40, kIo));
  h.send_record(class_add(h, 5, 5, kBuy, 1035, 25, kIo));
  h.send_record(class_add(h, 6, 1, kBuy, 1040, 200, kRegular));
  h.send_record(class_add(h, 6, 2, kSell, 1010, 100, kRegular));
  h.send_record(class_add(h, 6, 3, kSell, 1012, 30, kIo));
  h.send_record(class_add(h, 6, 4, kSell, 1030, 40, kIo));
  h.send_record(class_add(h, 6, 5, kSell, 1045, 50, kIo));
  // No regular cross, with crossing IO orders
  h.send_record(class_add(h, 7, 1, kBuy, 1014, 100, kRegular));
  h.send_record(class_add(h, 7, 2, kSell, 1034, 70, kRegular));
  h.send_record(class_add(h, 7, 3, kBuy, 1044, 50, kIo));
  h.send_record(class_add(h, 7, 4, kSell, 1004, 20, kIo));
  // An equilibrium outside the collar still shows the extra volume
  h.send_record(class_add(h, 8, 1, kBuy, 1074, 30, kRegular));
  h.send_record(class_add(h, 8, 2, kSell, 1074, 10, kRegular));
  h.send_record(class_add(h, 8, 3, kSell, 1064, 15, kIo));
  // A breach beyond the band gives figures without IO quantity
  h.send_record(class_add(h, 9, 1, kBuy, kAbove, 80, kRegular));
  h.send_record(class_add(h, 9, 2, kSell, 1030, 60, kRegular));
  h.send_record(class_add(h, 9, 3, kSell, 1028, 40, kIo));
  ind_settle(h, 8000);
  h.monitor->checkpoint("books built");

  expect_ind(h, 0, ind_figures(p(0, 1030), 500, 0, 0), "buy surplus fully offset");
  expect_ind(h, 1, ind_figures(p(1, 1030), 450, 50, 0), "buy surplus partly offset");
  expect_ind(h, 2, ind_figures(p(2, 1018), 450, -50, 0), "sell surplus partly offset");
  expect_ind(h, 3, ind_figures(p(3, 1030), 350, 150, 0), "IO on the surplus side and beyond p0");
  expect_ind(h, 4, ind_figures(p(4, 1030), 120, 30, 0), "an IO-only tick is no candidate");
  expect_ind(h, 5, ind_figures(ref_of(5), 155, -45, bw::IND_REFERENCE), "the reference wins a tie");
  expect_ind(h, 6, ind_figures(p(6, 1040), 170, 30, 0), "the far end wins a tie");
  expect_ind(h, 7, ind_figures(ref_of(7), 0, 30, bw::IND_NO_CROSS | bw::IND_REFERENCE), "no regular cross");
  expect_ind(h, 8, ind_figures(p(8, 1074), 25, 5, 0), "equilibrium outside the collar");
  expect_ind(h, 9, ind_figures(0, 60, 20, bw::IND_BEYOND), "breach beyond the band");

  // Changes to IO orders alone move the published figures
  h.send_record(cancel_order(h, 1, 3, partly));
  h.send_record(class_add(h, 0, 6, kSell, 1030, 40, kIo));
  ind_settle(h, 6000);
  expect_ind(h, 1, ind_figures(p(1, 1030), 300, 200, 0), "the IO sell at p0 cancelled");
  expect_ind(h, 0, ind_figures(p(0, 1030), 500, 0, 0), "more IO supply than the surplus");
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Resets with IO orders resting, and an access on each port in the first cycle after

void test_reset_kinds(Harness& h) {
  open_kind(h, 0, kClosing, h.now() + 40000);
  open_kind(h, 1, kOpening, h.now() + 40000);
  h.set_ingress(0.05, 0.1);
  h.set_egress(EGRESS_RANDOM, 0.7);
  for (int k = 0; k < 300; ++k) {
    int instrument = k % 2;
    int order_class = k % 3 == 0 ? kIo : (k % 3 == 1 && instrument == 0 ? kCo : kRegular);
    h.send_record(class_add(h, instrument, k % 16, k % 2, 1014 + int(h.below(20)), 10, order_class));
  }
  h.run(1500 + h.below(400));
  uint64_t io_resting = 0;
  for (int i = 0; i < 2; ++i)
    for (int side = 0; side < 2; ++side) io_resting += h.model().side_view(i, side).io_in_band;
  h.check(io_resting > 0, "IO orders rest when the reset comes");
  h.note("reset in mid-traffic with IO orders resting");
  h.reset(5, false);

  // First cycle after reset: a CO add on ingress and reads of the new registers
  h.send_record(class_add(h, 0, 3, kBuy, 1024, 10, kCo));
  h.check(h.apb_read(bw::REG_AUCTION_KIND) == 0, "AUCTION_KIND reads 0 in the first cycle after reset");
  h.read_check(bw::REG_PHASE, "PHASE");
  h.read_check(bw::REG_REJECT_COUNT + 4 * bw::RSN_CO_AUCTION, "REJECT_COUNT[23]");
  h.read_check(bw::REG_VERSION, "VERSION");
  // An OPEN of a closing auction staged and written during initialization runs once it ends
  h.stage(kind_setup(0, kClosing, kFarEnd));
  h.apb_write(bw::REG_CMD, 0 | (bw::CMD_CONFIGURE << 8));
  h.wait_init();
  h.drain();
  h.set_egress(EGRESS_READY);
  h.command(0, bw::CMD_OPEN);
  h.read_check(bw::REG_PHASE, "PHASE");
  uint64_t co = send(h, class_add(h, 0, 3, kBuy, 1024, 10, kCo));
  uint64_t io = send(h, class_add(h, 0, 4, kSell, 1030, 10, kIo));
  h.drain();
  h.check(reject_of(h, co, 3) == 0 && reject_of(h, io, 4) == 0, "CO and IO adds accepted after the reset");
  h.check_registers();

  // Reset again in the middle of an allocation with IO fills to come
  uint64_t end = h.now() + 40000;
  open_kind(h, 1, kOpening, end);
  h.set_ingress(0.0, 0.0);
  for (int k = 0; k < 400; ++k) {
    h.send_record(class_add(h, 1, k % 16, kBuy, 1024, 1, kRegular));
    h.send_record(class_add(h, 1, (k + 5) % 16, kSell, 1024, 2, kRegular));
    if (k % 4 == 0) h.send_record(class_add(h, 1, (k + 9) % 16, kBuy, 1024 + k % 16 / 4, 1, kIo));
  }
  h.set_egress(EGRESS_RANDOM, 0.5);
  while (h.now() < end) h.tick();
  h.wait_ingress_idle();
  bool allocating = false;
  for (int i = 0; i < 20000 && !allocating; ++i) {
    h.tick();
    allocating = !h.seen().empty() && h.seen().back().msg[0] == bw::MSG_EXEC;
  }
  h.check(allocating, "reached the allocation before the second reset");
  h.note("reset during an allocation with IO orders resting");
  h.reset(3, false);
  h.check(h.apb_read(bw::REG_PHASE) == 0, "PHASE reads closed and kind 0 in the first cycle after reset");
  h.read_check(bw::REG_LEVELS_LIVE, "LEVELS_LIVE");
  h.wait_init();
  h.set_egress(EGRESS_READY);
  h.drain();
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Results in the order the ends fired, with egress held off over the ends or ready.
// Each round's instruments end in the order listed, their numbers out of that order,
// so that an order by instrument number shows. The first trades with IO orders, the
// second extends and the third trades with IO orders on the buy side

void test_io_end_order(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  struct Round {
    std::vector<std::pair<int, int>> ends;  // instrument and ns after the first end
    bool blocked;
    int busy;  // instrument allocating 400 fills a side over the ends, -1 for none
    bool plain;  // regular orders alone, as in release 1.0
  };
  const int last = h.params().num_instruments - 1;
  const Round rounds[] = {
      {{{7, 0}, {last, 300}, {1, 600}}, true, -1, false},
      {{{7, 0}, {last, 300}, {1, 600}}, false, -1, false},
      {{{6, 0}, {last - 1, 40}, {2, 80}}, true, -1, false},
      {{{last, 0}, {0, 470}}, true, -1, false},
      {{{last - 2, 0}, {3, 5}}, true, -1, false},
      {{{last - 2, 0}, {3, 5}}, false, -1, false},
      // Two ends during another instrument's allocation, then the ends of a random
      // session that met an allocation and a long egress stall, without CO and IO
      // orders and with them
      {{{13, 0}, {10, 470}}, false, 2, true},
      {{{13, 0}, {10, 470}}, true, 2, true},
      {{{6, 0}, {8, 1033}, {1, 1079}, {13, 2471}, {10, 2941}}, true, 2, true},
      {{{6, 0}, {8, 1033}, {1, 1079}, {13, 2471}, {10, 2941}}, true, 2, false},
  };
  int number = 0;
  for (const Round& r : rounds) {
    if (h.aborted()) break;
    // Each round starts from a reset, so that a fault in one leaves the next unchanged
    if (number > 0) h.reset(8, true);
    const uint64_t end = h.now() + build_time(h, 30 + (r.busy >= 0 ? 800 : 0));
    if (r.busy >= 0) {
      open_kind(h, r.busy, kClosing, end - 700 * h.tod_step());
      for (int k = 0; k < 400; ++k) {
        h.send_record(class_add(h, r.busy, k % 8, kBuy, 1030, 1, k % 4 == 0 && !r.plain ? kCo : kRegular));
        h.send_record(class_add(h, r.busy, 8 + k % 8, kSell, 1020, 1, kRegular));
      }
      if (!r.plain) h.send_record(class_add(h, r.busy, 9, kSell, 1025, 40, kIo));
    }
    for (size_t k = 0; k < r.ends.size(); ++k) {
      int i = r.ends[k].first;
      uint64_t at = end + uint64_t(r.ends[k].second) * h.tod_step();
      const int io = r.plain ? kRegular : kIo;
      if (k % 3 == 1) {
        bw::InstrSetup s = kind_setup(i, r.plain ? kOpening : kVolatility, at);
        s.collar_low = 1000;
        s.collar_high = 1030;
        s.ext_max = 1;
        s.ext_duration = 100000 * h.tod_step();
        open_kind(h, i, s);
        h.send_record(class_add(h, i, 1, kBuy, 1074, 30, kRegular));
        h.send_record(class_add(h, i, 2, kSell, 1074, 10, kRegular));
      } else if (k % 3 == 0) {
        open_kind(h, i, kOpening, at);
        h.send_record(class_add(h, i, 1, kBuy, 1030, 500, kRegular));
        h.send_record(class_add(h, i, 2, kSell, 1020, 300, kRegular));
        h.send_record(class_add(h, i, 3, kSell, 1022, 120, io));
        h.send_record(class_add(h, i, 4, kSell, 1025, 200, io));
        h.send_record(class_add(h, i, 5, kBuy, 1010, 50, io));
      } else {
        open_kind(h, i, kClosing, at);
        h.send_record(class_add(h, i, 1, kSell, 1018, 500, kRegular));
        h.send_record(class_add(h, i, 2, kBuy, 1028, 300, kRegular));
        h.send_record(class_add(h, i, 3, kBuy, 1023, 150, io));
        h.send_record(class_add(h, i, 4, kBuy, 1013, 100, r.plain ? kRegular : kCo));
      }
    }
    h.drain();
    h.clear_seen();
    const uint64_t done = h.model().uncrosses_done();
    if (r.busy >= 0) {
      // Hold egress off from the busy instrument's first fills
      wait_result(h, r.busy);
      h.run(70);
    } else {
      while (h.now() + 200 * h.tod_step() < end && !h.aborted()) h.tick();
    }
    if (r.blocked) h.set_egress(EGRESS_BLOCK);
    uint64_t release = end + uint64_t(r.ends.back().second + (r.busy >= 0 ? 500 : 2000)) * h.tod_step();
    while (h.now() < release && !h.aborted()) h.tick();
    h.set_egress(EGRESS_READY);
    wait_uncrosses(h, done + r.ends.size() + (r.busy >= 0 ? 1 : 0));
    std::vector<int> want, order;
    if (r.busy >= 0) want.push_back(r.busy);
    std::string text = "round " + std::to_string(number++) + (r.plain ? ", regular orders only" : "") +
                       ", egress " + (r.blocked ? "held off over the ends" : "ready") +
                       (r.busy >= 0 ? " during an allocation" : "") + ": ends of instruments";
    for (const auto& e : r.ends) {
      want.push_back(e.first);
      text += " " + std::to_string(e.first) + " (+" + std::to_string(e.second) + " ns)";
    }
    for (auto& m : h.seen())
      if (m.msg[0] == bw::MSG_AUCTION || m.msg[0] == bw::MSG_EXTENSION) order.push_back(instrument_of(m.msg));
    text += ", results of";
    for (int i : order) text += " " + std::to_string(i);
    h.note(text);
    h.check(order == want, text + ": results out of end order");
    for (const auto& e : r.ends) h.command(e.first, bw::CMD_CLOSE);
    if (r.busy >= 0) h.command(r.busy, bw::CMD_CLOSE);
    h.drain();
  }
}

// ---------------------------------------------------------------------------
// Ends reached while egress is held off, with a lower instrument's end last

void test_ends_wait_order(Harness& h) {
  h.set_egress(EGRESS_READY);
  const std::vector<int> order = {8, 9, 10, 11, 12, 14, 3};
  const uint64_t step = 2000 * h.tod_step();
  const uint64_t end = h.now() + build_time(h, 60 * int(order.size()));
  for (size_t k = 0; k < order.size(); ++k) open_kind(h, order[k], k % 2 ? kClosing : kVolatility, end + k * step);

  // Give each instrument a book of 30 fills a side
  for (int instrument : order) {
    for (int k = 0; k < 30; ++k) {
      h.send_record(class_add(h, instrument, k % 8, kBuy, 1030, 1, kRegular));
      h.send_record(class_add(h, instrument, 8 + k % 8, kSell, 1020, 1, kRegular));
    }
  }
  h.drain();
  h.clear_seen();
  const uint64_t done = h.model().uncrosses_done();

  // Hold egress off past every end, so the later ends wait behind the first uncrosses
  h.set_egress(EGRESS_BLOCK);
  while (h.now() < end + order.size() * step + step && !h.aborted()) h.tick();
  h.set_egress(EGRESS_READY);
  wait_uncrosses(h, done + order.size());
  h.drain();

  // Check the results came in the order the ends were reached
  std::vector<int> seen;
  for (const auto& s : h.seen())
    if (s.msg[0] == bw::MSG_AUCTION || s.msg[0] == bw::MSG_EXTENSION) seen.push_back(instrument_of(s.msg));
  std::string text;
  for (int instrument : seen) text += " " + std::to_string(instrument);
  h.note("auction results in the order" + text);
  h.check(seen == order, "auction results in the order the ends were reached (8 9 10 11 12 14 3)");
  check_empty(h, order);
  h.check_registers();
}

}  // namespace

bw::ClassMix kinds_mix() {
  bw::ClassMix mix;
  mix.co = 0.1;
  mix.io = 0.15;
  mix.volatility = 0.2;
  return mix;
}

void add_kinds_tests(std::map<std::string, TestFn>& registry) {
  registry["io_offset"] = test_io_offset;
  registry["io_only_tick"] = test_io_only_tick;
  registry["io_plateau"] = test_io_plateau;
  registry["io_outcomes"] = test_io_outcomes;
  registry["io_alloc_rate"] = test_io_alloc_rate;
  registry["class_refusals"] = test_class_refusals;
  registry["class_book"] = test_class_book;
  registry["expiry_mix"] = test_expiry_mix;
  registry["close_classes"] = test_close_classes;
  registry["io_levels_full"] = test_io_levels_full;
  registry["ind_kinds"] = test_ind_kinds;
  registry["reset_kinds"] = test_reset_kinds;
  registry["io_end_order"] = test_io_end_order;
  registry["ends_wait_order"] = test_ends_wait_order;
}

}  // namespace tb
