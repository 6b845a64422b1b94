// White-box book monitor
#include "tb_monitor.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

namespace tb {

namespace {

// RAM wrapper instances and the tables they hold. Entry layouts are those of the
// shared definitions. A level way RAM g_way[k] holds table k / 4, way k % 4 by
// bucket, and so does an order-ID way RAM. The bitmap RAM is addressed by
// instrument * 32 + row and holds one 64-bit word per plane, plane 2 * class + side
// (regular buy, regular sell, IO buy, IO sell) in bits 64 p + 63 : 64 p. The totals
// RAM g_side[s] holds side s, addressed by instrument. The order store RAMs are
// addressed by handle.
struct TapTable {
  const char* path;
  int table;
  int index;
  int width;
};

constexpr int kLevel = 0;
constexpr int kBitmap = 1;
constexpr int kTotals = 2;
constexpr int kOrderId = 3;
constexpr int kStatic = 4;
constexpr int kQty = 5;
constexpr int kNext = 6;
constexpr int kPrev = 7;
constexpr int kLevelLoc = 8;
constexpr int kOidLoc = 9;
constexpr int kOther = 10;

const TapTable kTapTables[] = {
    {"u_eng.u_lvl.g_way[0].u_ram", kLevel, 0, 115},
    {"u_eng.u_lvl.g_way[1].u_ram", kLevel, 1, 115},
    {"u_eng.u_lvl.g_way[2].u_ram", kLevel, 2, 115},
    {"u_eng.u_lvl.g_way[3].u_ram", kLevel, 3, 115},
    {"u_eng.u_lvl.g_way[4].u_ram", kLevel, 4, 115},
    {"u_eng.u_lvl.g_way[5].u_ram", kLevel, 5, 115},
    {"u_eng.u_lvl.g_way[6].u_ram", kLevel, 6, 115},
    {"u_eng.u_lvl.g_way[7].u_ram", kLevel, 7, 115},
    {"u_eng.u_bmp.u_ram", kBitmap, 0, 256},
    {"u_eng.u_agg.g_side[0].u_ram", kTotals, 0, 378},
    {"u_eng.u_agg.g_side[1].u_ram", kTotals, 1, 378},
    {"u_eng.u_oid.g_way[0].u_ram", kOrderId, 0, 84},
    {"u_eng.u_oid.g_way[1].u_ram", kOrderId, 1, 84},
    {"u_eng.u_oid.g_way[2].u_ram", kOrderId, 2, 84},
    {"u_eng.u_oid.g_way[3].u_ram", kOrderId, 3, 84},
    {"u_eng.u_oid.g_way[4].u_ram", kOrderId, 4, 84},
    {"u_eng.u_oid.g_way[5].u_ram", kOrderId, 5, 84},
    {"u_eng.u_oid.g_way[6].u_ram", kOrderId, 6, 84},
    {"u_eng.u_oid.g_way[7].u_ram", kOrderId, 7, 84},
    {"u_eng.u_ost.u_store.u_static", kStatic, 0, 156},
    {"u_eng.u_ost.u_store.u_qty", kQty, 0, 64},
    {"u_eng.u_ost.u_store.u_next", kNext, 0, 16},
    {"u_eng.u_ost.u_store.u_prev", kPrev, 0, 16},
    {"u_eng.u_ost.u_store.u_lloc", kLevelLoc, 0, 16},
    {"u_eng.u_ost.u_store.u_oloc", kOidLoc, 0, 17},
};

// Field positions of the shared definitions
constexpr int kLvlValid = 0;
constexpr int kLvlInstrLo = 1, kLvlInstrW = 7;
constexpr int kLvlSide = 8;
constexpr int kLvlTickLo = 9, kLvlTickW = 11;
constexpr int kLvlQtyLo = 20, kLvlQtyW = 48;
constexpr int kLvlCountLo = 68, kLvlCountW = 16;
constexpr int kLvlHeadLo = 84, kLvlTailLo = 99, kHandleW = 15;
constexpr int kLvlIo = 114;
constexpr int kAggQueueW = 94;
constexpr int kAggHeadLo = 0, kAggTailLo = 15, kAggCountLo = 30, kAggCountW = 16, kAggTotalLo = 46;
constexpr int kAggTotalW = 48;
constexpr int kAggInBandLo = 282;
constexpr int kAggIoLo = 330;
constexpr int kRowsPerInstrument = 32;
constexpr int kRowBits = 64;
constexpr int kPlanes = 4;
constexpr int kOrdPriceLo = 0, kOrdTickLo = 64, kOrdPlaceLo = 75, kOrdOtype = 77, kOrdSide = 78;
constexpr int kOrdInstrLo = 79, kOrdCoidLo = 86, kOrdSessionLo = 150, kOrdClassLo = 154;
constexpr int kOrdDisplayedLo = 32;
constexpr int kLinkValid = 15;
constexpr int kOidCoidLo = 15, kOidSessionLo = 79, kOidValid = 83;
constexpr uint32_t kLvlLocStash = 1u << 15, kLvlLocTable = 1u << 14;
constexpr uint32_t kOidLocStash = 1u << 16, kOidLocTable = 1u << 15;

constexpr uint64_t kAgeCycles = 20000;
constexpr uint64_t kAgeMessages = 256;
constexpr size_t kAheadLimit = 8192;
// Writes of one op to one entry (a move that returns to its level) come this close
constexpr uint64_t kMergeCycles = 64;
// A cached entry's write may come this many cycles before the first order store
// write of the op whose change it carries
constexpr uint64_t kCommitSlack = 0;
constexpr uint64_t kNoCycle = ~0ull;
constexpr int kMaxReports = 12;

uint64_t bits(const uint32_t* words, int lo, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lo + i;
    if ((words[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

uint64_t make_key(int table, int index, uint32_t address) {
  return (uint64_t(table) << 40) | (uint64_t(index) << 20) | address;
}
int key_table(uint64_t key) { return int(key >> 40); }
int key_index(uint64_t key) { return int((key >> 20) & 0xFFFFF); }
uint32_t key_address(uint64_t key) { return uint32_t(key & 0xFFFFF); }
bool store_table(int table) { return table >= kStatic && table <= kOidLoc; }
// Tables whose entries the engine caches, so that their queued values may merge
bool cached_table(int table) { return table == kLevel || table == kTotals || table == kBitmap; }

uint64_t queue_word(int count, uint64_t total) { return (uint64_t(count) << 48) | total; }
uint64_t link_word(int handle) { return handle < 0 ? 0 : (uint64_t(1) << 16) | uint64_t(handle); }

// Model locations are table << 20 | bucket * 4 + way, or 1 << 24 | entry in the stash
uint64_t level_key(int location) {
  int slot = location & 0xFFFFF;
  return make_key(kLevel, (location >> 20) * 4 + slot % 4, uint32_t(slot / 4));
}
uint64_t oid_key(int location) {
  int slot = location & 0xFFFFF;
  return make_key(kOrderId, (location >> 20) * 4 + slot % 4, uint32_t(slot / 4));
}
bool in_stash(int location) { return (location & (1 << 24)) != 0; }
uint32_t level_location_field(int location) {
  if (in_stash(location)) return kLvlLocStash | uint32_t(location & 0xFF);
  return ((location >> 20) ? kLvlLocTable : 0) | uint32_t(location & 0xFFFFF);
}
uint32_t oid_location_field(int location) {
  if (in_stash(location)) return kOidLocStash | uint32_t(location & 0xFF);
  return ((location >> 20) ? kOidLocTable : 0) | uint32_t(location & 0xFFFFF);
}

uint64_t static_word(int place, int otype, int side, int instrument, int tick, int order_class) {
  return uint64_t(place) | (uint64_t(otype) << 2) | (uint64_t(side) << 3) | (uint64_t(instrument) << 4) |
         (uint64_t(order_class) << 11) | (uint64_t(tick) << 16);
}

// A level's first word: valid, instrument, side, band index and the IO class bit
constexpr int kLevelIoShift = 40;
uint64_t level_word(int instrument, int side, int index, bool io) {
  return 1 | (uint64_t(instrument) << 8) | (uint64_t(side) << 16) | (uint64_t(index) << 24) |
         (uint64_t(io) << kLevelIoShift);
}

// A level of the model's book by instrument, side, band index and class
uint32_t level_id(int instrument, int side, int index, bool io) {
  return (uint32_t(io) << 19) | (uint32_t(instrument) << 12) | (uint32_t(side) << 11) | uint32_t(index);
}

int plane_of(int side, bool io) { return (io ? 2 : 0) + side; }

// Fields the specification leaves open are not compared: the links of a level
// entry, the tick of an order that is not in band and the price of a market order
std::array<uint64_t, 5> masked(int table, std::array<uint64_t, 5> v) {
  switch (table) {
    case kLevel: v[3] = 0; break;
    case kStatic:
      if ((v[1] & 3) != bw::PLACE_IN_BAND) v[1] &= 0xFFFF;
      if ((v[1] & 3) == bw::PLACE_MARKET) v[0] = 0;
      break;
    default: break;
  }
  return v;
}

uint64_t order_key(int session, uint64_t coid) { return (coid << 4) ^ (coid >> 60) ^ uint64_t(session) ^ (uint64_t(session) << 56); }

// Entry to trace, as table:index:address, for debugging the monitor
uint64_t trace_key() {
  static uint64_t key = []() -> uint64_t {
    const char* text = std::getenv("BW_MONITOR_TRACE");
    unsigned table = 0, index = 0, address = 0;
    if (!text || std::sscanf(text, "%u:%u:%u", &table, &index, &address) != 3) return ~0ull;
    return (uint64_t(table) << 40) | (uint64_t(index) << 20) | address;
  }();
  return key;
}

}  // namespace

TapRegistry& tap_registry() {
  static TapRegistry registry;
  return registry;
}

Monitor::Monitor(Harness& harness) : h_(harness) {
  model_orders_.resize(size_t(h_.params().num_instruments));
  resting_.assign(size_t(h_.params().num_orders), Resting());
  for (int side = 0; side < 2; ++side) sums_[side].assign(size_t(h_.params().num_instruments), SideSums());
  image_owner_.assign(size_t(h_.params().num_orders), -1);
  imaged_rtl_.assign(size_t(h_.params().num_orders), -1);
  for (int side = 0; side < 2; ++side) queue_links_[side].assign(size_t(h_.params().num_instruments), {});
  rtl_of_.assign(size_t(h_.params().num_orders), -1);
  model_of_.assign(size_t(h_.params().num_orders), -1);
  size_t rows = size_t(h_.params().num_instruments * kRowsPerInstrument);
  bitmap_rows_.assign(rows, Value{});
  model_rows_.assign(rows, Value{});
  stored_rows_.assign(rows, Value{});
  row_written_.assign(rows, 0);
  row_changed_.assign(rows, 0);
  for (size_t r = 0; r < rows; ++r) rows_held_.insert(uint32_t(r));
  attach();
  h_.monitor_message = [this](const bw::Msg& msg) { on_message(msg); };
  h_.on_reset = [this](bool starting) { on_reset(starting); };
}

Monitor::~Monitor() {
  h_.model().set_oid_journal(nullptr);
  h_.model().set_book_journal(nullptr);
  h_.monitor_message = nullptr;
  h_.on_reset = nullptr;
  tap_registry().sink = nullptr;
  tap_registry().bitmap_sink = nullptr;
}

void Monitor::attach() {
  TapRegistry& registry = tap_registry();
  if (!registry.built || !registry.bitmap_tap) {
    h_.note("book monitor off: this build has no RAM taps");
    return;
  }
  bool list = std::getenv("BW_MONITOR_TAPS") != nullptr;
  mapped_.assign(registry.taps.size(), Mapped());
  std::set<std::pair<int, int>> found;
  for (size_t id = 0; id < registry.taps.size(); ++id) {
    std::string path = registry.taps[id].path;
    const std::string tail = ".u_tap";
    if (path.size() > tail.size() && path.compare(path.size() - tail.size(), tail.size(), tail) == 0)
      path.resize(path.size() - tail.size());
    if (list)
      h_.note("RAM tap " + path + " depth " + std::to_string(registry.taps[id].depth) + " width " +
              std::to_string(registry.taps[id].width));
    // A wrapper inside another wrapper is reported by the outer one
    bool nested = false;
    for (size_t other = 0; other < registry.taps.size(); ++other) {
      std::string outer = registry.taps[other].path;
      if (outer.size() > tail.size()) outer.resize(outer.size() - tail.size());
      if (other != id && path.size() > outer.size() && path.compare(0, outer.size() + 1, outer + ".") == 0)
        nested = true;
    }
    if (nested) continue;
    for (const TapTable& t : kTapTables) {
      const std::string name = t.path;
      if (path.size() < name.size() || path.compare(path.size() - name.size(), name.size(), name) != 0) continue;
      mapped_[id].table = t.table;
      mapped_[id].index = t.index;
      if (registry.taps[id].width != t.width)
        fail("RAM " + path + " is " + std::to_string(registry.taps[id].width) + " bits wide, not " +
             std::to_string(t.width));
      if (store_table(t.table) && registry.taps[id].depth < h_.params().num_orders)
        fail("order store RAM " + path + " holds fewer entries than there are handles");
      if (!found.insert({t.table, t.index}).second) fail("two RAM taps map to the entries of " + path);
      break;
    }
  }
  size_t wanted = sizeof kTapTables / sizeof kTapTables[0];
  if (found.size() != wanted) {
    std::string missing;
    for (const TapTable& t : kTapTables)
      if (!found.count({t.table, t.index})) missing += std::string(" ") + t.path;
    fail("these book RAMs were not found among " + std::to_string(registry.taps.size()) +
         " RAM taps, so the instance table needs an update:" + missing);
    return;
  }
  active_ = true;
  // A failure inside a DPI call must not unwind through the simulator, so it is
  // raised again at the next message
  registry.sink = [this](int id, uint32_t address, const uint32_t* words) {
    try {
      on_write(id, address, words);
    } catch (...) {
      stopped_ = true;
    }
  };
  registry.bitmap_sink = [this](int instrument, int side, bool io, int tick, bool set) {
    try {
      on_bitmap(instrument, side, io, tick, set);
    } catch (...) {
      stopped_ = true;
    }
  };
  h_.model().set_oid_journal(&oid_journal_);
  h_.model().set_book_journal(&book_journal_);
  rebuild_copy(std::map<uint64_t, Value>());
  h_.note(
      "book monitor on: 8 level ways, the bitmap's four planes, 2 totals RAMs, 8 order-ID ways and 6 order store RAMs "
      "decoded");
}

void Monitor::fail(const std::string& what) { h_.error("book monitor: " + what); }

void Monitor::disable(const std::string& why) {
  if (!active_) return;
  active_ = false;
  tap_registry().sink = nullptr;
  tap_registry().bitmap_sink = nullptr;
  h_.model().set_oid_journal(nullptr);
  h_.model().set_book_journal(nullptr);
  h_.note("book monitor off: " + why);
}

void Monitor::on_reset(bool starting) {
  if (!active_) return;
  if (!starting) {
    in_reset_ = false;
    // The bitmap RAM keeps its rows through a reset while the book is empty, so a row's
    // first write after it may clear stale bits of planes the model never changed.
    // Every plane therefore counts as empty until written
    for (auto& kv : entries_)
      if (key_table(kv.first) == kBitmap) kv.second.rtl = Value{};
    h_.model().set_oid_journal(&oid_journal_);
    h_.model().set_book_journal(&book_journal_);
    rebuild_copy(std::map<uint64_t, Value>());
    return;
  }
  in_reset_ = true;
  op_commit_ = kNoCycle;
  for (auto& kv : entries_) {
    kv.second.expect.clear();
    kv.second.ahead.clear();
    kv.second.model_known = false;
  }
  waiting_.clear();
  ahead_keys_.clear();
  oid_journal_.clear();
  moved_.clear();
  book_journal_.clear();
  for (auto& orders : model_orders_) orders.clear();
  std::fill(rtl_of_.begin(), rtl_of_.end(), -1);
  std::fill(model_of_.begin(), model_of_.end(), -1);
  rejects_.clear();
  // The bitmap RAM is not cleared by a reset, so no row is known until written
  std::fill(bitmap_rows_.begin(), bitmap_rows_.end(), Value{});
  std::fill(row_written_.begin(), row_written_.end(), 0);
  std::fill(row_changed_.begin(), row_changed_.end(), 0);
  for (size_t r = 0; r < bitmap_rows_.size(); ++r) rows_held_.insert(uint32_t(r));
  unit_row_ = -1;
  for (int side = 0; side < 2; ++side) recent_totals_[side] = ~0ull;
  for (int plane = 0; plane < kPlanes; ++plane) recent_level_[plane] = recent_row_[plane] = ~0ull;
}

// ---------------------------------------------------------------------------
// Writes

void Monitor::on_write(int tap, uint32_t address, const uint32_t* words) {
  const Mapped& m = mapped_[size_t(tap)];
  ++writes_[m.table];
  Value v{};
  uint64_t key;
  switch (m.table) {
    case kLevel:
      key = make_key(kLevel, m.index, address);
      if (bits(words, kLvlValid, 1)) {
        v[0] = level_word(int(bits(words, kLvlInstrLo, kLvlInstrW)), int(bits(words, kLvlSide, 1)),
                          int(bits(words, kLvlTickLo, kLvlTickW)), bits(words, kLvlIo, 1) != 0);
        v[1] = bits(words, kLvlQtyLo, kLvlQtyW);
        v[2] = bits(words, kLvlCountLo, kLvlCountW);
        v[3] = bits(words, kLvlHeadLo, kHandleW) | (bits(words, kLvlTailLo, kHandleW) << 16);
      }
      break;
    case kTotals:
      key = make_key(kTotals, m.index, address);
      for (int q = 0; q < 3; ++q) {
        int lo = q * kAggQueueW;
        v[q] = queue_word(int(bits(words, lo + kAggCountLo, kAggCountW)), bits(words, lo + kAggTotalLo, kAggTotalW));
        if (address < queue_links_[m.index].size()) {
          queue_links_[m.index][address][size_t(2 * q)] = int(bits(words, lo + kAggHeadLo, kHandleW));
          queue_links_[m.index][address][size_t(2 * q + 1)] = int(bits(words, lo + kAggTailLo, kHandleW));
        }
      }
      v[3] = bits(words, kAggInBandLo, kAggTotalW);
      v[4] = bits(words, kAggIoLo, kAggTotalW);
      break;
    case kBitmap: {
      // The four planes share a row but change apart, so each plane is an entry
      Value row{};
      for (int plane = 0; plane < kPlanes; ++plane) row[size_t(plane)] = bits(words, plane * kRowBits, kRowBits);
      if (address < bitmap_rows_.size()) {
        if (row == bitmap_rows_[address]) rows_held_.erase(address);
        row_written_[address] = 1;
        stored_rows_[address] = row;
      }
      for (int plane = 0; plane < kPlanes; ++plane)
        apply_write(make_key(kBitmap, plane, address), Value{row[size_t(plane)], 0, 0, 0, 0});
      return;
    }
    case kOrderId:
      key = make_key(kOrderId, m.index, address);
      if (bits(words, kOidValid, 1)) {
        v[0] = 1 | (bits(words, kOidSessionLo, 4) << 8);
        v[1] = bits(words, kOidCoidLo, 64);
        v[2] = bits(words, 0, kHandleW);
      }
      break;
    case kStatic:
      key = make_key(kStatic, 0, address);
      v[0] = bits(words, kOrdPriceLo, 64);
      v[1] = static_word(int(bits(words, kOrdPlaceLo, 2)), int(bits(words, kOrdOtype, 1)), int(bits(words, kOrdSide, 1)),
                         int(bits(words, kOrdInstrLo, 7)), int(bits(words, kOrdTickLo, 11)),
                         int(bits(words, kOrdClassLo, 2)));
      v[2] = bits(words, kOrdCoidLo, 64);
      v[3] = bits(words, kOrdSessionLo, 4);
      key_owner_[order_key(int(v[3]), v[2])] = int(address);
      break;
    case kQty:
      key = make_key(kQty, 0, address);
      v[0] = bits(words, 0, 32);
      v[1] = bits(words, kOrdDisplayedLo, 32);
      break;
    case kNext:
    case kPrev:
      key = make_key(m.table, 0, address);
      v[0] = bits(words, kLinkValid, 1) ? link_word(int(bits(words, 0, kHandleW))) : 0;
      break;
    case kLevelLoc:
      key = make_key(kLevelLoc, 0, address);
      v[0] = bits(words, 0, 16);
      break;
    case kOidLoc:
      key = make_key(kOidLoc, 0, address);
      v[0] = bits(words, 0, 17);
      break;
    default: return;
  }

  apply_write(key, v);
}

void Monitor::apply_write(uint64_t key, const Value& v) {
  if (key == trace_key()) h_.note("monitor trace: write " + value_text(key, v) + " at cycle " + std::to_string(h_.cycle()));
  int table = key_table(key);
  Entry& e = entries_[key];
  Value previous = masked(table, e.rtl);
  uint64_t previous_write = e.written;
  e.rtl = v;
  e.written = h_.cycle();
  if (in_reset_) return;
  Value cmp = masked(table, v);
  for (size_t j = 0; j < e.expect.size(); ++j) {
    if (e.expect[j].value != cmp) continue;
    // Only the cached tables may merge changes; the others write every step
    if (j > 0 && !cached_table(table)) {
      if (++unwritten_ <= kMaxReports)
        fail("after " + e.expect[0].record + ", " + entry_name(key) + " should hold " +
             value_text(key, e.expect[0].value) + " but the block went on to " + value_text(key, cmp) +
             " without writing it");
    }
    coalesced_ += j;
    e.expect.erase(e.expect.begin(), e.expect.begin() + long(j) + 1);
    e.matched = cmp;
    ++matched_writes_;
    if (e.expect.empty()) waiting_.erase(key);
    return;
  }
  // Rewriting the value an entry holds changes nothing
  if (cmp == previous) return;
  Write w;
  w.value = cmp;
  w.before = previous;
  w.cycle = h_.cycle();
  w.message = messages_;
  if (e.ahead.empty()) e.held_written = previous_write;
  e.ahead.push_back(w);
  ahead_keys_.insert(key);
  if (e.ahead.size() > kAheadLimit) {
    if (++overflows_ == 1) {
      std::string owners;
      if (table == kTotals)
        for (const auto& kv : image_)
          if (key_table(kv.first) == kTotals && kv.second == e.ahead.back().value)
            owners += " " + entry_name(kv.first);
      fail(entry_name(key) + " was written " + std::to_string(kAheadLimit) +
           " times with values the model has not reached; the newest holds " + value_text(key, e.ahead.back().value) +
           ", the model " + value_text(key, e.model) +
           (owners.empty() ? std::string() : ", as the model holds for" + owners));
    }
    e.ahead.pop_front();
  }
}

void Monitor::on_bitmap(int instrument, int side, bool io, int tick, bool set) {
  ++bitmap_changes_;
  uint32_t address = uint32_t(instrument * kRowsPerInstrument + tick / kRowBits);
  if (address >= bitmap_rows_.size()) {
    fail("the engine changed bitmap bit " + std::to_string(tick) + " of instrument " + std::to_string(instrument) +
         ", which does not exist");
    return;
  }
  if (unit_row_ >= 0 && uint32_t(unit_row_) != address) let_go(uint32_t(unit_row_));
  unit_row_ = int64_t(address);
  row_changed_[address] = 1;
  uint64_t& word = bitmap_rows_[address][size_t(plane_of(side & 1, io))];
  uint64_t bit = uint64_t(1) << (tick % kRowBits);
  word = set ? word | bit : word & ~bit;
  if (row_written_[address] && stored_rows_[address] == bitmap_rows_[address])
    rows_held_.erase(address);
  else
    rows_held_.insert(address);
}

// The bitmap unit lets its row go when the engine changes another. A plane that the
// changes left empty then reads as zero through its clear summary bit, whether or not
// the unit writes the row back, so it counts as written with zero. A plane that holds
// a bit still waits for the write-back.
void Monitor::let_go(uint32_t address) {
  if (!row_written_[address]) {
    stored_rows_[address] = Value{};
    row_written_[address] = 1;
  }
  for (int plane = 0; plane < kPlanes; ++plane) {
    if (bitmap_rows_[address][size_t(plane)] != 0) continue;
    stored_rows_[address][size_t(plane)] = 0;
    apply_write(make_key(kBitmap, plane, address), Value{});
  }
  if (stored_rows_[address] == bitmap_rows_[address]) rows_held_.erase(address);
}

// ---------------------------------------------------------------------------
// Model side

// Store entries of every order of an instrument whose handle in the block is known
void Monitor::order_image(int instrument, Image& image) {
  bw::Model& model = h_.model();
  std::set<int>& known = model_orders_[size_t(instrument)];
  std::set<int> now;
  for (int side = 0; side < 2; ++side) {
    std::vector<bw::Model::QueueOrders> queues = model.queue_views(instrument, side);
    for (const auto& q : queues) {
      for (const auto& o : q.orders) {
        now.insert(o.handle);
        if (rtl_of_[size_t(o.handle)] < 0 || mapped_key_.empty() ||
            mapped_key_[size_t(o.handle)] != order_key(o.session, o.coid))
          learn_handle(o.handle);
      }
    }
    for (const auto& q : queues) {
      for (size_t k = 0; k < q.orders.size(); ++k) {
        const auto& o = q.orders[k];
        int rtl = rtl_of_[size_t(o.handle)];
        if (rtl < 0) continue;
        uint32_t a = uint32_t(rtl);
        Value v{};
        v[0] = uint64_t(o.price);
        v[1] = static_word(q.place, o.otype, side, instrument, q.place == bw::PLACE_IN_BAND ? q.index : 0,
                           o.order_class);
        v[2] = o.coid;
        v[3] = uint64_t(o.session);
        image.push_back({make_key(kStatic, 0, a), v});
        image.push_back({make_key(kQty, 0, a), Value{o.qty, o.disp, 0, 0, 0}});
        int next = k + 1 < q.orders.size() ? rtl_of_[size_t(q.orders[k + 1].handle)] : -1;
        int prev = k > 0 ? rtl_of_[size_t(q.orders[k - 1].handle)] : -1;
        if (k + 1 == q.orders.size() || next >= 0)
          image.push_back({make_key(kNext, 0, a), Value{link_word(next), 0, 0, 0, 0}});
        if (k == 0 || prev >= 0) image.push_back({make_key(kPrev, 0, a), Value{link_word(prev), 0, 0, 0, 0}});
        uint32_t lloc = q.place == bw::PLACE_IN_BAND ? level_location_field(q.location) : 0;
        image.push_back({make_key(kLevelLoc, 0, a), Value{lloc, 0, 0, 0, 0}});
        image.push_back({make_key(kOidLoc, 0, a), Value{oid_location_field(o.oid_location), 0, 0, 0, 0}});
      }
    }
  }
  for (int handle : known)
    if (!now.count(handle)) unmap_model(handle);
  known.swap(now);
}

// The block's handle of an order: the one whose static fields were last written
// with the order's key
int Monitor::learn_handle(int model_handle) {
  bw::Model::OrderView o = h_.model().order_view(model_handle);
  uint64_t key = order_key(o.session, o.coid);
  auto it = key_owner_.find(key);
  if (it == key_owner_.end()) return -1;
  int rtl = it->second;
  if (rtl < 0 || rtl >= int(model_of_.size())) return -1;
  int other = model_of_[size_t(rtl)];
  if (other >= 0 && other != model_handle) {
    bw::Model::OrderView p = h_.model().order_view(other);
    if (p.live && rtl_of_[size_t(other)] == rtl && order_key(p.session, p.coid) == mapped_key_[size_t(other)]) {
      fail("handle " + std::to_string(rtl) + " holds order " + std::to_string(o.coid) + " of session " +
           std::to_string(o.session) + " while order " + std::to_string(p.coid) + " of session " +
           std::to_string(p.session) + " rests on it");
      return -1;
    }
  }
  map_handle(model_handle, rtl);
  return rtl;
}

void Monitor::map_handle(int model_handle, int rtl_handle) {
  if (mapped_key_.empty()) mapped_key_.assign(size_t(h_.params().num_orders), 0);
  int old = rtl_of_[size_t(model_handle)];
  if (old >= 0 && model_of_[size_t(old)] == model_handle) model_of_[size_t(old)] = -1;
  int other = model_of_[size_t(rtl_handle)];
  if (other >= 0 && other != model_handle && rtl_of_[size_t(other)] == rtl_handle) {
    rtl_of_[size_t(other)] = -1;
    remapped_.push_back(other);
  }
  rtl_of_[size_t(model_handle)] = rtl_handle;
  model_of_[size_t(rtl_handle)] = model_handle;
  bw::Model::OrderView o = h_.model().order_view(model_handle);
  mapped_key_[size_t(model_handle)] = order_key(o.session, o.coid);
}

void Monitor::unmap_model(int model_handle) {
  int rtl = rtl_of_[size_t(model_handle)];
  rtl_of_[size_t(model_handle)] = -1;
  if (rtl >= 0 && model_of_[size_t(rtl)] == model_handle) model_of_[size_t(rtl)] = -1;
}

Monitor::Image Monitor::model_image(int instrument) {
  Image image;
  bw::Model& model = h_.model();
  std::vector<uint64_t> rows[kPlanes];
  for (auto& plane : rows) plane.assign(kRowsPerInstrument, 0);
  for (const auto& level : model.level_views(instrument)) {
    bool io = level.level_class == bw::CLASS_IO;
    rows[plane_of(level.side, io)][size_t(level.index / kRowBits)] |= uint64_t(1) << (level.index % kRowBits);
    if (level.location < 0 || in_stash(level.location)) continue;  // stash entries are flops
    Value v{};
    v[0] = level_word(instrument, level.side, level.index, io);
    v[1] = level.qty;
    v[2] = uint64_t(level.count);
    image.push_back({level_key(level.location), v});
  }
  for (int side = 0; side < 2; ++side) {
    bw::Model::SideView s = model.side_view(instrument, side);
    Value v{};
    v[0] = queue_word(s.market.count, s.market.total);
    v[1] = queue_word(s.through.count, s.through.total);
    v[2] = queue_word(s.outside.count, s.outside.total);
    v[3] = s.in_band;
    v[4] = s.io_in_band;
    image.push_back({make_key(kTotals, side, uint32_t(instrument)), v});
  }
  for (int r = 0; r < kRowsPerInstrument; ++r)
    for (int plane = 0; plane < kPlanes; ++plane)
      image.push_back({make_key(kBitmap, plane, uint32_t(instrument * kRowsPerInstrument + r)),
                       Value{rows[plane][size_t(r)], 0, 0, 0, 0}});
  order_image(instrument, image);
  std::sort(image.begin(), image.end(),
            [](const std::pair<uint64_t, Value>& a, const std::pair<uint64_t, Value>& b) { return a.first < b.first; });
  return image;
}

void Monitor::model_changed(uint64_t key, const Value& value, const std::string& record) {
  if (key == trace_key()) h_.note("monitor trace: model " + value_text(key, value) + " after " + record);
  Entry& e = entries_[key];
  if (e.model_known && e.model == value) return;
  e.model = value;
  e.model_known = true;
  e.last_record = record;

  // A cached entry is written back after the op that changed it has committed, so
  // a write that came before the op's first order store write cannot carry its value
  int table = key_table(key);
  bool merges = cached_table(table);
  bool timed = merges && op_commit_ != kNoCycle;
  auto in_time = [&](size_t j) { return !timed || e.ahead[j].cycle + kCommitSlack >= op_commit_; };

  // The block usually writes before its message leaves, so look ahead first. A
  // match that opens a run of steps returning the entry to its value within a few
  // cycles gives way to a later match, because the run then belongs to one op
  auto find = [&](size_t from) {
    for (size_t j = from; j < e.ahead.size(); ++j)
      if (e.ahead[j].value == value && in_time(j)) return j;
    return e.ahead.size();
  };
  // Report a write of this value that came before the op committed
  auto report_early = [&](size_t j) {
    if (++early_writes_ <= kMaxReports)
      fail("the write in cycle " + std::to_string(e.ahead[j].cycle) + " changed " + entry_name(key) + " from " +
           value_text(key, e.ahead[j].before) + " to " + value_text(key, value) + ", the value that " + record +
           " gives it, but that op committed later: its first order store write came in cycle " +
           std::to_string(op_commit_));
    e.ahead.erase(e.ahead.begin() + long(j));
    if (e.ahead.empty()) ahead_keys_.erase(key);
  };

  // An entry that held this value before its oldest queued write already carries the
  // change, because the op rewrote the value (a freed handle given to a new tail
  // order writes the same empty next link). The queued writes belong to later ops
  // whose messages egress still holds, so they wait for the model's next changes
  if (!merges && e.expect.empty() && !e.ahead.empty() && e.ahead.front().before == value) {
    if (store_table(table) && e.held_written != kNoCycle) op_commit_ = std::min(op_commit_, e.held_written);
    e.matched = value;
    waiting_.erase(key);
    ++held_changes_;
    return;
  }
  size_t first = find(0);

  // A cached entry is written only with the values of whole ops and in their order,
  // so its writes follow the model's values with some merged away. A value matches
  // only the oldest queued write, since a later write of the same value may belong
  // to a later op (an add and a cancel of the same quantity). Otherwise it was
  // merged, and the older write waits for a later record or fails the age limit
  if (merges) {
    while (timed && !e.ahead.empty() && e.ahead[0].value == value && !in_time(0)) report_early(0);
    first = !e.ahead.empty() && e.ahead[0].value == value ? 0 : e.ahead.size();
  }
  while (!merges && first < e.ahead.size()) {
    size_t end = first;
    for (size_t m = first + 1; m < e.ahead.size() && e.ahead[m].cycle - e.ahead[first].cycle <= kMergeCycles; ++m)
      if (e.ahead[m].value == e.ahead[first].before) end = m;
    size_t later = end > first ? find(end + 1) : e.ahead.size();
    if (later == e.ahead.size()) break;
    first = later;
  }
  if (first == e.ahead.size() && timed) {
    for (size_t j = 0; j < e.ahead.size(); ++j) {
      if (e.ahead[j].value != value || in_time(j)) continue;
      report_early(j);
      break;
    }
  }
  if (first < e.ahead.size()) {
    size_t j = first;
    Write skipped = e.ahead[0];
    if (j > 0 && !merges) j -= drop_steps(e.ahead, j);
    // Earlier writes are passed over only as steps of the same op
    for (size_t k = 0; k < j; ++k) {
      if (e.ahead[j].cycle - e.ahead[k].cycle > kMergeCycles) {
        if (++unexplained_ <= kMaxReports) fail(unexplained(key, e.ahead[k]));
      } else {
        ++passed_over_;
      }
    }
    // Every step of an order-ID insert or delete is written, so a value the block
    // went past is a fault (the deferred tail link can merge a store entry's changes)
    if (table == kOrderId && !e.expect.empty() && ++unwritten_ <= kMaxReports)
      fail("after " + e.expect[0].record + ", " + entry_name(key) + " should hold " +
           value_text(key, e.expect[0].value) + " but the block went on to " + value_text(key, value) +
           " without writing it");
    // A store entry skips a model change only by merging it into the next (the
    // deferred tail link), so a write passed over as a step while a change waits
    // unwritten took that change's place
    if (store_table(table) && first > 0 && !e.expect.empty() && ++unwritten_ <= kMaxReports)
      fail("after " + e.expect[0].record + ", " + entry_name(key) + " should hold " +
           value_text(key, e.expect[0].value) + " but the block wrote " + value_text(key, skipped.value) +
           " in cycle " + std::to_string(skipped.cycle) + " and went on to " + value_text(key, value));
    uint64_t cycle = e.ahead[j].cycle;
    if (timed) {
      ++commit_checked_;
      least_lead_ = std::min(least_lead_, int64_t(cycle) - int64_t(op_commit_));
    }
    // The first store write of a message's op is no later than its commit
    if (store_table(table)) op_commit_ = std::min(op_commit_, cycle);
    e.ahead.erase(e.ahead.begin(), e.ahead.begin() + long(j) + 1);
    if (e.ahead.empty()) ahead_keys_.erase(key);
    e.matched = value;
    e.expect.clear();
    waiting_.erase(key);
    ++matched_writes_;
    return;
  }
  // Only the cached tables merge changes; the others write every step
  Value current = masked(table, e.rtl);
  if (value == current && e.ahead.empty() && (merges || e.expect.empty())) {
    // A store entry rewritten with the value it held still marks its op's commit
    if (store_table(table) && e.written != kNoCycle) op_commit_ = std::min(op_commit_, e.written);
    // Back to what the RAM holds: the writes between may be merged
    coalesced_ += e.expect.size();
    e.expect.clear();
    e.matched = value;
    waiting_.erase(key);
    return;
  }
  Expect x;
  x.value = value;
  x.record = record;
  x.cycle = h_.cycle();
  x.message = messages_;
  e.expect.push_back(x);
  waiting_.insert(key);
}

// Drop runs of writes among the first count that return an entry to the value it
// held within a few cycles: the steps of one op (a move unlinks an order and links
// it again). Returns how many were dropped
size_t Monitor::drop_steps(std::deque<Write>& ahead, size_t count) {
  size_t dropped = 0;
  size_t i = 0;
  while (i < count) {
    size_t end = i;
    for (size_t m = i + 1; m < count && ahead[m].cycle - ahead[i].cycle <= kMergeCycles; ++m)
      if (ahead[m].value == ahead[i].before) end = m;
    if (end == i) {
      ++i;
      continue;
    }
    size_t run = end - i + 1;
    ahead.erase(ahead.begin() + long(i), ahead.begin() + long(end) + 1);
    count -= run;
    dropped += run;
  }
  passed_over_ += dropped;
  return dropped;
}

// A store entry of a freed handle holds nothing the model fixes. Writes the model
// has not reached stay queued: the block may already have given the handle to a
// newer order, and a write that no order explains is still a fault. Values queued
// while the order rested stay queued too, so that a write the block skipped for an
// order that left soon after still fails the age limit
void Monitor::model_forgets(uint64_t key) {
  auto it = entries_.find(key);
  if (it == entries_.end()) return;
  Entry& e = it->second;
  e.model_known = false;
  if (e.expect.empty()) waiting_.erase(key);
}

void Monitor::on_message(const bw::Msg& msg) {
  if (stopped_) {
    stopped_ = false;
    fail("stopped after too many errors in RAM writes");
  }
  if (!active_ || in_reset_) return;
  ++messages_;
  int type = msg[0];
  if (type == bw::MSG_REJECT) {
    Reject r;
    r.message = messages_;
    r.cycle = h_.cycle();
    r.text = bw::describe_msg(msg);
    rejects_.push_back(r);
    if (rejects_.size() > 256) rejects_.pop_front();
  }

  std::string record;
  op_commit_ = kNoCycle;
  // Order-ID entries the model wrote for this message
  if (!oid_journal_.empty()) {
    record = "message " + std::to_string(messages_) + " (" + bw::describe_msg(msg) + ")";
    bw::Model& model = h_.model();
    for (size_t step = 0; step + 1 < oid_journal_.size(); step += 2) {
      int location = oid_journal_[step];
      int handle = oid_journal_[step + 1];
      Value v{};
      if (handle >= 0) {
        bw::Model::OrderView o = model.order_view(handle);
        v[0] = 1 | (uint64_t(o.session) << 8);
        v[1] = o.coid;
        if (rtl_of_[size_t(handle)] < 0 || mapped_key_.empty() ||
            mapped_key_[size_t(handle)] != order_key(o.session, o.coid))
          learn_handle(handle);
        // The entry must name the handle whose static fields hold this key
        int rtl = rtl_of_[size_t(handle)];
        if (rtl < 0) {
          fail("after " + record + ", order " + std::to_string(o.coid) + " of session " + std::to_string(o.session) +
               " is keyed in the order-ID table, but no handle's static fields were written with its key");
          v[2] = ~0ull;
        } else {
          v[2] = uint64_t(rtl);
          if (!in_stash(location)) ++handles_checked_;
        }
      }
      // Stash entries are flops, so only the moved key's order shows its new place
      if (!in_stash(location)) model_changed(oid_key(location), v, record);
      // A moved key's order records each place it takes
      if (handle >= 0 && rtl_of_[size_t(handle)] >= 0)
        model_changed(make_key(kOidLoc, 0, uint32_t(rtl_of_[size_t(handle)])),
                      Value{oid_location_field(location), 0, 0, 0}, record);
      if (handle >= 0) moved_.insert(handle);
    }
    oid_journal_.clear();
  }
  if (!book_journal_.empty() || !unmapped_.empty() || !remapped_.empty() || !moved_.empty()) {
    if (record.empty()) record = "message " + std::to_string(messages_) + " (" + bw::describe_msg(msg) + ")";
    follow_edits(record);
  }
  if (messages_ % 64 == 0) age_check();
}

// Store entries of one resting order on a known block handle. A link to a
// neighbour whose block handle is not yet known is left out
void Monitor::order_entries(int model_handle, int rtl_handle, Image& entries) const {
  bw::Model& model = h_.model();
  bw::Model::OrderView o = model.order_view(model_handle);
  const Resting& r = resting_[size_t(model_handle)];
  uint32_t a = uint32_t(rtl_handle);
  int location = -1;
  if (o.place == bw::PLACE_IN_BAND) {
    auto it = level_locations_.find(level_id(o.instrument, o.side, o.index, o.order_class == bw::CLASS_IO));
    if (it != level_locations_.end()) location = it->second;
  }
  Value v{};
  v[0] = uint64_t(o.price);
  v[1] = static_word(o.place, o.otype, o.side, o.instrument, o.place == bw::PLACE_IN_BAND ? o.index : 0,
                     o.order_class);
  v[2] = o.coid;
  v[3] = uint64_t(o.session);
  entries.push_back({make_key(kStatic, 0, a), v});
  entries.push_back({make_key(kQty, 0, a), Value{o.qty, o.disp, 0, 0, 0}});
  int next = r.next >= 0 ? rtl_of_[size_t(r.next)] : -1;
  int prev = r.prev >= 0 ? rtl_of_[size_t(r.prev)] : -1;
  if (r.next < 0 || next >= 0) entries.push_back({make_key(kNext, 0, a), Value{link_word(next), 0, 0, 0, 0}});
  if (r.prev < 0 || prev >= 0) entries.push_back({make_key(kPrev, 0, a), Value{link_word(prev), 0, 0, 0, 0}});
  uint32_t lloc = o.place == bw::PLACE_IN_BAND ? level_location_field(location) : 0;
  entries.push_back({make_key(kLevelLoc, 0, a), Value{lloc, 0, 0, 0, 0}});
  entries.push_back({make_key(kOidLoc, 0, a), Value{oid_location_field(o.oid_location), 0, 0, 0, 0}});
}

void Monitor::image_changed(uint64_t key, const Value& before, const Value& value, const std::string& record) {
  int table = key_table(key);
  model_changed(key, value, record);
  if (table == kTotals) recent_totals_[key_index(key)] = key;
  if (table == kLevel) {
    uint64_t word = value[0] | before[0];
    recent_level_[plane_of(int((word >> 16) & 1), ((word >> kLevelIoShift) & 1) != 0)] = key;
  }
  if (table == kBitmap) recent_row_[key_index(key)] = key;
}

// Apply the model's queue edits of one message to the copy of its book, and queue
// the entries that the touched orders, their neighbours, levels, bitmap rows and
// side totals now hold
void Monitor::follow_edits(const std::string& record) {
  bw::Model& model = h_.model();
  const int orders = h_.params().num_orders;
  auto copy_fault = [&](const std::string& what) {
    if (++copy_faults_ <= kMaxReports) fail("after " + record + ", the copy of the model's book " + what);
  };

  // Replay the links
  std::set<int> touched;
  for (const bw::Model::BookEdit& edit : book_journal_) {
    ++edits_;
    int handle = edit.handle;
    if (handle < 0 || handle >= orders || edit.prev >= orders || edit.next >= orders) {
      copy_fault("receives an edit of handle " + std::to_string(handle) + ", which does not exist");
      continue;
    }
    touched.insert(handle);
    Resting& r = resting_[size_t(handle)];
    if (edit.kind == bw::Model::EDIT_LINK) {
      if (edit.prev >= 0) {
        if (resting_[size_t(edit.prev)].next >= 0)
          copy_fault("links handle " + std::to_string(handle) + " after " + std::to_string(edit.prev) +
                     ", which is not its queue's tail");
        resting_[size_t(edit.prev)].next = handle;
        touched.insert(edit.prev);
      }
      r.prev = edit.prev;
      r.next = -1;
    } else if (edit.kind == bw::Model::EDIT_UNLINK) {
      if (r.prev != edit.prev || r.next != edit.next)
        copy_fault("holds handle " + std::to_string(handle) + " between " + std::to_string(r.prev) + " and " +
                   std::to_string(r.next) + ", the model unlinks it from between " + std::to_string(edit.prev) +
                   " and " + std::to_string(edit.next));
      if (edit.prev >= 0) {
        resting_[size_t(edit.prev)].next = edit.next;
        touched.insert(edit.prev);
      }
      if (edit.next >= 0) {
        resting_[size_t(edit.next)].prev = edit.prev;
        touched.insert(edit.next);
      }
      r.prev = -1;
      r.next = -1;
    }
  }
  book_journal_.clear();
  touched.insert(unmapped_.begin(), unmapped_.end());
  touched.insert(remapped_.begin(), remapped_.end());
  remapped_.clear();
  // Keys the order-ID table moved change their orders' recorded places
  touched.insert(moved_.begin(), moved_.end());
  moved_.clear();

  // Places, quantities and totals of the touched orders
  std::set<uint32_t> levels;
  std::set<std::pair<int, int>> sides;
  for (int handle : touched) {
    Resting& r = resting_[size_t(handle)];
    bw::Model::OrderView o = model.order_view(handle);
    if (r.live) {
      SideSums& sums = sums_[r.side][size_t(r.instrument)];
      if (r.place == bw::PLACE_IN_BAND) {
        (r.io ? sums.io_in_band : sums.in_band) -= r.qty;
        levels.insert(level_id(r.instrument, r.side, r.index, r.io));
      } else {
        int slot = r.place == bw::PLACE_MARKET ? 0 : (r.place == bw::PLACE_THROUGH ? 1 : 2);
        sums.count[slot] -= 1;
        sums.total[slot] -= r.qty;
      }
      sides.insert({r.instrument, r.side});
    }
    bool io = o.order_class == bw::CLASS_IO;
    if (o.live) {
      SideSums& sums = sums_[o.side][size_t(o.instrument)];
      if (o.place == bw::PLACE_IN_BAND) {
        (io ? sums.io_in_band : sums.in_band) += o.qty;
        levels.insert(level_id(o.instrument, o.side, o.index, io));
      } else {
        int slot = o.place == bw::PLACE_MARKET ? 0 : (o.place == bw::PLACE_THROUGH ? 1 : 2);
        sums.count[slot] += 1;
        sums.total[slot] += o.qty;
      }
      sides.insert({o.instrument, o.side});
    } else if (r.prev >= 0 || r.next >= 0) {
      copy_fault("still links handle " + std::to_string(handle) + ", which the model freed");
    }
    r.live = o.live;
    r.instrument = o.instrument;
    r.side = o.side;
    r.place = o.place;
    r.index = o.index;
    r.io = io;
    r.qty = o.qty;
  }

  // New entry values, applied in key order as a whole-instrument image would be
  std::map<uint64_t, std::pair<bool, Value>> changes;
  for (uint32_t level : levels) {
    int instrument = int((level >> 12) & 0x7F);
    int side = int((level >> 11) & 1);
    int index = int(level & 0x7FF);
    bool io = ((level >> 19) & 1) != 0;
    bw::Model::LevelView view;
    bool exists = model.level_view(instrument, side, index, &view, io ? bw::CLASS_IO : bw::CLASS_REGULAR);
    auto it = level_locations_.find(level);
    int old = it == level_locations_.end() ? -1 : it->second;
    if (old >= 0 && !in_stash(old) && (!exists || view.location != old)) changes[level_key(old)] = {false, Value{}};
    if (exists) {
      level_locations_[level] = view.location;
      if (view.location >= 0 && !in_stash(view.location)) {
        Value v{};
        v[0] = level_word(instrument, side, index, io);
        v[1] = view.qty;
        v[2] = uint64_t(view.count);
        changes[level_key(view.location)] = {true, v};
      }
    } else if (it != level_locations_.end()) {
      level_locations_.erase(it);
    }
    uint32_t row = uint32_t(instrument * kRowsPerInstrument + index / kRowBits);
    int plane = plane_of(side, io);
    uint64_t& word = model_rows_[row][size_t(plane)];
    uint64_t bit = uint64_t(1) << (index % kRowBits);
    word = exists ? word | bit : word & ~bit;
    changes[make_key(kBitmap, plane, row)] = {true, Value{word, 0, 0, 0, 0}};
  }
  for (const auto& side : sides) {
    const SideSums& sums = sums_[side.second][size_t(side.first)];
    Value v{};
    for (int slot = 0; slot < 3; ++slot) v[size_t(slot)] = queue_word(sums.count[slot], sums.total[slot]);
    v[3] = sums.in_band;
    v[4] = sums.io_in_band;
    changes[make_key(kTotals, side.second, uint32_t(side.first))] = {true, v};
  }

  // Block handles of the touched orders, and the neighbours whose links to them can
  // now be given
  std::vector<int> work(touched.begin(), touched.end());
  for (size_t k = 0; k < work.size(); ++k) {
    int handle = work[k];
    bw::Model::OrderView o = model.order_view(handle);
    if (!o.live) continue;
    if (rtl_of_[size_t(handle)] < 0 || mapped_key_.empty() ||
        mapped_key_[size_t(handle)] != order_key(o.session, o.coid))
      learn_handle(handle);
    std::vector<int> more;
    more.swap(remapped_);
    if (rtl_of_[size_t(handle)] != imaged_rtl_[size_t(handle)]) {
      more.push_back(resting_[size_t(handle)].prev);
      more.push_back(resting_[size_t(handle)].next);
    }
    for (int other : more)
      if (other >= 0 && touched.insert(other).second) work.push_back(other);
  }

  // Store entries: those of a block handle that no longer holds its order go first,
  // then the entries of each touched order
  for (int handle : touched) {
    int was = imaged_rtl_[size_t(handle)];
    bool live = resting_[size_t(handle)].live;
    if (was >= 0 && (!live || rtl_of_[size_t(handle)] != was)) {
      if (image_owner_[size_t(was)] == handle) {
        for (int table = kStatic; table <= kOidLoc; ++table) changes[make_key(table, 0, uint32_t(was))] = {false, Value{}};
        image_owner_[size_t(was)] = -1;
      }
      imaged_rtl_[size_t(handle)] = -1;
    }
    if (!live) {
      unmap_model(handle);
      unmapped_.erase(handle);
    }
  }
  for (int handle : touched) {
    if (!resting_[size_t(handle)].live) continue;
    int rtl = rtl_of_[size_t(handle)];
    if (rtl < 0) {
      unmapped_.insert(handle);
      continue;
    }
    unmapped_.erase(handle);
    Image entries;
    order_entries(handle, rtl, entries);
    for (int table = kStatic; table <= kOidLoc; ++table) changes[make_key(table, 0, uint32_t(rtl))] = {false, Value{}};
    for (const auto& kv : entries) changes[kv.first] = {true, kv.second};
    int owner = image_owner_[size_t(rtl)];
    if (owner >= 0 && owner != handle && imaged_rtl_[size_t(owner)] == rtl) imaged_rtl_[size_t(owner)] = -1;
    image_owner_[size_t(rtl)] = handle;
    imaged_rtl_[size_t(handle)] = rtl;
  }

  // Queue what changed, as the difference from the last image. Store entries go
  // first, because their writes mark when the op committed
  std::vector<const std::pair<const uint64_t, std::pair<bool, Value>>*> order;
  order.reserve(changes.size());
  for (const auto& change : changes)
    if (store_table(key_table(change.first))) order.push_back(&change);
  for (const auto& change : changes)
    if (!store_table(key_table(change.first))) order.push_back(&change);
  for (const auto* pointer : order) {
    const auto& change = *pointer;
    uint64_t key = change.first;
    auto it = image_.find(key);
    if (!change.second.first) {
      if (it == image_.end()) continue;
      Value before = it->second;
      image_.erase(it);
      if (store_table(key_table(key)))
        model_forgets(key);
      else
        image_changed(key, before, Value{}, record);
      continue;
    }
    const Value& value = change.second.second;
    if (it != image_.end() && it->second == value) continue;
    Value before = it == image_.end() ? Value{} : it->second;
    image_[key] = value;
    image_changed(key, before, value, record);
  }
}

// Take the copy of the model's book from the model itself, with the image a
// checkpoint built
void Monitor::rebuild_copy(const std::map<uint64_t, Value>& image) {
  bw::Model& model = h_.model();
  book_journal_.clear();
  remapped_.clear();
  unmapped_.clear();
  std::fill(resting_.begin(), resting_.end(), Resting());
  for (int side = 0; side < 2; ++side) std::fill(sums_[side].begin(), sums_[side].end(), SideSums());
  level_locations_.clear();
  std::fill(model_rows_.begin(), model_rows_.end(), Value{});
  for (int instrument = 0; instrument < h_.params().num_instruments; ++instrument) {
    for (const auto& level : model.level_views(instrument)) {
      bool io = level.level_class == bw::CLASS_IO;
      level_locations_[level_id(instrument, level.side, level.index, io)] = level.location;
      model_rows_[size_t(instrument * kRowsPerInstrument + level.index / kRowBits)][size_t(plane_of(level.side, io))] |=
          uint64_t(1) << (level.index % kRowBits);
    }
    for (int side = 0; side < 2; ++side) {
      SideSums& sums = sums_[side][size_t(instrument)];
      for (const auto& q : model.queue_views(instrument, side)) {
        for (size_t k = 0; k < q.orders.size(); ++k) {
          const auto& o = q.orders[k];
          Resting& r = resting_[size_t(o.handle)];
          r.live = true;
          r.instrument = instrument;
          r.side = side;
          r.place = q.place;
          r.index = q.index;
          r.io = q.level_class == bw::CLASS_IO;
          r.qty = o.qty;
          r.prev = k > 0 ? q.orders[k - 1].handle : -1;
          r.next = k + 1 < q.orders.size() ? q.orders[k + 1].handle : -1;
          if (q.place == bw::PLACE_IN_BAND) {
            (r.io ? sums.io_in_band : sums.in_band) += o.qty;
          } else {
            int slot = q.place == bw::PLACE_MARKET ? 0 : (q.place == bw::PLACE_THROUGH ? 1 : 2);
            sums.count[slot] += 1;
            sums.total[slot] += o.qty;
          }
          if (rtl_of_[size_t(o.handle)] < 0) unmapped_.insert(o.handle);
        }
      }
    }
  }
  image_.clear();
  image_.insert(image.begin(), image.end());
  std::fill(image_owner_.begin(), image_owner_.end(), -1);
  std::fill(imaged_rtl_.begin(), imaged_rtl_.end(), -1);
  for (const auto& kv : image) {
    if (key_table(kv.first) != kStatic) continue;
    int rtl = int(key_address(kv.first));
    int owner = model_of_[size_t(rtl)];
    if (owner < 0) continue;
    image_owner_[size_t(rtl)] = owner;
    imaged_rtl_[size_t(owner)] = rtl;
  }
}

// The copy of the model's book, and the image the messages left, against the model
// and a whole image built at a checkpoint
int Monitor::check_copy(const std::string& where, const std::map<uint64_t, Value>& image) {
  bw::Model& model = h_.model();
  int faults = 0;
  auto report = [&](const std::string& what) {
    if (++faults <= kMaxReports) fail(where + ": the copy of the model's book " + what);
  };
  int live = 0;
  for (const Resting& r : resting_)
    if (r.live) ++live;
  if (live != model.orders_live())
    report("holds " + std::to_string(live) + " orders, the model " + std::to_string(model.orders_live()));
  size_t levels = 0;
  for (int instrument = 0; instrument < h_.params().num_instruments; ++instrument) {
    std::vector<uint64_t> rows[kPlanes];
    for (auto& plane : rows) plane.assign(kRowsPerInstrument, 0);
    for (const auto& level : model.level_views(instrument)) {
      ++levels;
      bool io = level.level_class == bw::CLASS_IO;
      rows[plane_of(level.side, io)][size_t(level.index / kRowBits)] |= uint64_t(1) << (level.index % kRowBits);
      auto it = level_locations_.find(level_id(instrument, level.side, level.index, io));
      if (it == level_locations_.end() || it->second != level.location)
        report("places instrument " + std::to_string(instrument) + " side " + std::to_string(level.side) +
               (io ? " IO level " : " level ") + std::to_string(level.index) + " elsewhere");
    }
    for (int plane = 0; plane < kPlanes; ++plane)
      for (int r = 0; r < kRowsPerInstrument; ++r)
        if (model_rows_[size_t(instrument * kRowsPerInstrument + r)][size_t(plane)] != rows[plane][size_t(r)])
          report("differs in bitmap row " + std::to_string(r) + " of instrument " + std::to_string(instrument) +
                 " plane " + std::to_string(plane));
    for (int side = 0; side < 2; ++side) {
      bw::Model::SideView view = model.side_view(instrument, side);
      const SideSums& sums = sums_[side][size_t(instrument)];
      if (sums.count[0] != view.market.count || sums.total[0] != view.market.total ||
          sums.count[1] != view.through.count || sums.total[1] != view.through.total ||
          sums.count[2] != view.outside.count || sums.total[2] != view.outside.total || sums.in_band != view.in_band ||
          sums.io_in_band != view.io_in_band)
        report("differs in the totals of instrument " + std::to_string(instrument) + " side " + std::to_string(side));
      for (const auto& q : model.queue_views(instrument, side)) {
        for (size_t k = 0; k < q.orders.size(); ++k) {
          const auto& o = q.orders[k];
          const Resting& r = resting_[size_t(o.handle)];
          int prev = k > 0 ? q.orders[k - 1].handle : -1;
          int next = k + 1 < q.orders.size() ? q.orders[k + 1].handle : -1;
          if (!r.live || r.instrument != instrument || r.side != side || r.place != q.place ||
              (q.place == bw::PLACE_IN_BAND && (r.index != q.index || r.io != (q.level_class == bw::CLASS_IO))) ||
              r.qty != o.qty || r.prev != prev || r.next != next)
            report("differs at model handle " + std::to_string(o.handle) + " of instrument " +
                   std::to_string(instrument) + " side " + std::to_string(side));
        }
      }
    }
  }
  if (levels != level_locations_.size())
    report("holds " + std::to_string(level_locations_.size()) + " levels, the model " + std::to_string(levels));

  // Entries the messages left against the whole image. Store entries count only for
  // orders on the same block handle in both
  auto same_owner = [&](uint64_t key) {
    int rtl = int(key_address(key));
    int owner = image_owner_[size_t(rtl)];
    return owner >= 0 && model_of_[size_t(rtl)] == owner && imaged_rtl_[size_t(owner)] == rtl;
  };
  for (const auto& kv : image) {
    if (store_table(key_table(kv.first)) && !same_owner(kv.first)) continue;
    auto it = image_.find(kv.first);
    Value held = it == image_.end() ? Value{} : it->second;
    bool missing = it == image_.end() && (store_table(key_table(kv.first)) || key_table(kv.first) == kLevel);
    if (missing || held != kv.second)
      report("leaves " + entry_name(kv.first) + " at " + (missing ? std::string("nothing") : value_text(kv.first, held)) +
             ", the model holds " + value_text(kv.first, kv.second));
  }
  for (const auto& kv : image_) {
    if (image.count(kv.first)) continue;
    if (store_table(key_table(kv.first)) && !same_owner(kv.first)) continue;
    if (key_table(kv.first) == kBitmap && kv.second == Value{}) continue;
    report("leaves " + entry_name(kv.first) + " at " + value_text(kv.first, kv.second) + ", which the model lacks");
  }
  copy_faults_ += uint64_t(faults);
  return faults;
}

// The engine keeps the level, the totals entry and the bitmap row it last changed
// on each side in a write-back cache, so those may lag in the RAM until evicted. A
// regular and an IO level, and the words of each plane, are counted apart
bool Monitor::cacheable(uint64_t key) const {
  if (key_table(key) == kBitmap && rows_held_.count(key_address(key))) return true;
  for (int side = 0; side < 2; ++side)
    if (key == recent_totals_[side]) return true;
  for (int plane = 0; plane < kPlanes; ++plane)
    if (key == recent_level_[plane] || key == recent_row_[plane]) return true;
  return false;
}

std::string Monitor::unexplained(uint64_t key, const Write& write) const {
  std::string text = "the write in cycle " + std::to_string(write.cycle) + " changed " + entry_name(key) + " from " +
                     value_text(key, write.before) + " to " + value_text(key, write.value) +
                     ", which no accepted record explains";
  std::string near;
  for (const Reject& r : rejects_)
    if (r.message > write.message && r.message <= write.message + 32) near += "\n    " + r.text;
  if (!near.empty()) text += "; rejected records whose messages followed it:" + near;
  return text;
}

void Monitor::age_check() {
  std::vector<uint64_t> late;
  for (uint64_t key : waiting_) {
    Entry& e = entries_[key];
    if (e.expect.empty() || cacheable(key)) continue;
    const Expect& newest = e.expect.back();
    if (h_.cycle() - newest.cycle > kAgeCycles && messages_ - newest.message > kAgeMessages) late.push_back(key);
  }
  for (uint64_t key : late) {
    Entry& e = entries_[key];
    const Expect& newest = e.expect.back();
    fail("after " + newest.record + ", " + entry_name(key) + " should hold " + value_text(key, newest.value) +
         " but its last write holds " + value_text(key, masked(key_table(key), e.rtl)) + " (" +
         std::to_string(e.expect.size()) + " model changes not written)");
    e.matched = newest.value;
    e.expect.clear();
    e.ahead.clear();
    waiting_.erase(key);
  }

  // Writes the model never reached: a rejected record, or a change nothing asked for
  std::vector<uint64_t> stale;
  for (uint64_t key : ahead_keys_) {
    Entry& e = entries_[key];
    if (!e.ahead.empty() && h_.cycle() - e.ahead.front().cycle > kAgeCycles && !cached_table(key_table(key)))
      drop_steps(e.ahead, e.ahead.size());
    while (!e.ahead.empty()) {
      const Write& w = e.ahead.front();
      if (h_.cycle() - w.cycle <= kAgeCycles || messages_ - w.message <= kAgeMessages) break;
      if (++unexplained_ <= kMaxReports) fail(unexplained(key, w));
      e.ahead.pop_front();
    }
    if (e.ahead.empty()) stale.push_back(key);
  }
  for (uint64_t key : stale) ahead_keys_.erase(key);
}

// ---------------------------------------------------------------------------
// Whole-book comparison

void Monitor::final_checkpoint(const std::string& where) {
  if (!active_ || in_reset_ || h_.aborted()) return;
  // Let the engine idle with no book change so that its dirty entries are written back
  for (int attempt = 0; attempt < 20; ++attempt) {
    if (h_.model().pending() != 0 && !h_.drain()) return;
    uint64_t before = messages_;
    uint64_t writes = book_writes();
    h_.run(300);
    if (messages_ == before && h_.model().pending() == 0) {
      h_.note("book monitor: " + std::to_string(book_writes() - writes) + " book writes while the engine idled");
      checkpoint(where, true);
      return;
    }
  }
  fail(where + ": the block did not go quiet for 300 cycles in 20 tries, so the book was not compared");
}

int Monitor::check_structure(const std::string& where, bool strict, const std::set<uint64_t>& behind) {
  bw::Model& model = h_.model();
  const int orders = h_.params().num_orders;
  std::vector<int> visited(size_t(orders), 0);
  int broken = 0;
  auto report = [&](const std::string& what) {
    if (++broken <= kMaxReports) fail(where + ": " + what);
  };
  auto rtl_value = [&](uint64_t key) -> Value {
    auto it = entries_.find(key);
    return it == entries_.end() ? Value{} : masked(key_table(key), it->second.rtl);
  };
  auto link = [&](int table, int handle) -> int {
    auto it = entries_.find(make_key(table, 0, uint32_t(handle)));
    if (it == entries_.end() || !(it->second.rtl[0] >> 16)) return -1;
    return int(it->second.rtl[0] & 0xFFFF);
  };
  int walked = 0;
  for (int instrument = 0; instrument < h_.params().num_instruments; ++instrument) {
    for (int side = 0; side < 2; ++side) {
      std::vector<bw::Model::QueueOrders> queues = model.queue_views(instrument, side);
      for (size_t qi = 0; qi < queues.size(); ++qi) {
        const auto& q = queues[qi];
        size_t n = q.orders.size();
        if (n == 0) continue;
        char name[96];
        static const char* const places[4] = {"level", "through queue", "outside queue", "market queue"};
        if (q.place == bw::PLACE_IN_BAND)
          std::snprintf(name, sizeof name, "instrument %d side %d %s %d", instrument, side,
                        q.level_class == bw::CLASS_IO ? "IO level" : "level", q.index);
        else
          std::snprintf(name, sizeof name, "instrument %d side %d %s", instrument, side, places[q.place]);

        // Head and tail from the table entry, unless the entry is a flop or not yet written back
        int head = -1, tail = -1;
        bool known = false;
        if (q.place == bw::PLACE_IN_BAND) {
          uint64_t key = level_key(q.location);
          if (!in_stash(q.location) && !behind.count(key)) {
            auto it = entries_.find(key);
            if (it != entries_.end() && (it->second.rtl[0] & 1)) {
              head = int(it->second.rtl[3] & 0xFFFF);
              tail = int(it->second.rtl[3] >> 16);
              known = true;
            }
          }
        } else {
          uint64_t key = make_key(kTotals, side, uint32_t(instrument));
          if (!behind.count(key)) {
            int slot = q.place == bw::PLACE_MARKET ? 0 : (q.place == bw::PLACE_THROUGH ? 1 : 2);
            head = queue_links_[side][size_t(instrument)][size_t(2 * slot)];
            tail = queue_links_[side][size_t(instrument)][size_t(2 * slot + 1)];
            known = true;
          }
        }
        if (!known) {
          auto it = key_owner_.find(order_key(q.orders[0].session, q.orders[0].coid));
          if (it != key_owner_.end()) head = it->second;
        }
        if (head < 0) {
          report(std::string(name) + ": no head handle holds its first order");
          continue;
        }
        if (known && link(kPrev, head) >= 0)
          report(std::string(name) + ": head handle " + std::to_string(head) + " has a previous link");

        // Walk from the head, comparing each order in rank order
        int prev = -1;
        int at = head;
        size_t k = 0;
        for (; k < n; ++k) {
          const auto& o = q.orders[k];
          if (at < 0 || at >= orders) {
            report(std::string(name) + ": the walk ends after " + std::to_string(k) + " of " + std::to_string(n) +
                   " orders");
            break;
          }
          if (visited[size_t(at)]) {
            report(std::string(name) + ": handle " + std::to_string(at) + " is reached twice");
            break;
          }
          visited[size_t(at)] = 1;
          ++walked;
          map_handle(o.handle, at);
          Value want{};
          want[0] = uint64_t(o.price);
          want[1] = static_word(q.place, o.otype, side, instrument, q.place == bw::PLACE_IN_BAND ? q.index : 0,
                                o.order_class);
          want[2] = o.coid;
          want[3] = uint64_t(o.session);
          Value got = rtl_value(make_key(kStatic, 0, uint32_t(at)));
          std::string order = std::string(name) + " order " + std::to_string(k + 1) + " of " + std::to_string(n) +
                              " (handle " + std::to_string(at) + ", session " + std::to_string(o.session) +
                              " order ID " + std::to_string(o.coid) + ")";
          if (masked(kStatic, got) != masked(kStatic, want))
            report(order + ": static fields " + value_text(make_key(kStatic, 0, 0), got) + ", expected " +
                   value_text(make_key(kStatic, 0, 0), want));
          Value qty = rtl_value(make_key(kQty, 0, uint32_t(at)));
          if (qty[0] != o.qty || qty[1] != o.disp)
            report(order + ": remaining " + std::to_string(qty[0]) + " displayed " + std::to_string(qty[1]) +
                   ", expected " + std::to_string(o.qty) + " and " + std::to_string(o.disp));
          if (link(kPrev, at) != prev)
            report(order + ": previous link " + std::to_string(link(kPrev, at)) + ", expected " + std::to_string(prev));
          uint64_t lloc = rtl_value(make_key(kLevelLoc, 0, uint32_t(at)))[0];
          uint32_t want_lloc = q.place == bw::PLACE_IN_BAND ? level_location_field(q.location) : 0;
          if (lloc != want_lloc)
            report(order + ": level location 0x" + std::to_string(lloc) + ", expected " + std::to_string(want_lloc));
          uint64_t oloc = rtl_value(make_key(kOidLoc, 0, uint32_t(at)))[0];
          if (oloc != oid_location_field(o.oid_location))
            report(order + ": order-ID location " + std::to_string(oloc) + ", expected " +
                   std::to_string(oid_location_field(o.oid_location)));

          // Its key in the order-ID table, or in the stash
          if (in_stash(o.oid_location)) {
            ++stash_orders_;
          } else {
            Value entry = entries_.count(oid_key(o.oid_location)) ? entries_[oid_key(o.oid_location)].rtl : Value{};
            if (!(entry[0] & 1) || entry[0] >> 8 != uint64_t(o.session) || entry[1] != o.coid ||
                entry[2] != uint64_t(at))
              report(order + ": " + entry_name(oid_key(o.oid_location)) + " holds " +
                     value_text(oid_key(o.oid_location), entry));
          }
          prev = at;
          at = link(kNext, at);
        }
        if (k == n && at >= 0)
          report(std::string(name) + ": the walk goes on past its " + std::to_string(n) + " orders to handle " +
                 std::to_string(at));
        if (k == n && known && tail != prev)
          report(std::string(name) + ": tail handle " + std::to_string(tail) + ", but the last order is on " +
                 std::to_string(prev));
      }
    }
  }
  orders_walked_ += uint64_t(walked);
  if (walked != model.orders_live())
    report(std::to_string(walked) + " orders walked, the model holds " + std::to_string(model.orders_live()));

  // Every valid order-ID way entry keys a live order on its own handle
  for (auto& kv : entries_) {
    if (key_table(kv.first) != kOrderId || !(kv.second.rtl[0] & 1)) continue;
    int index = key_index(kv.first);
    int location = ((index / 4) << 20) | int(key_address(kv.first) * 4 + uint32_t(index % 4));
    int handle = model.oid_way_handle(location);
    int rtl = int(kv.second.rtl[2]);
    if (handle < 0) {
      report(entry_name(kv.first) + " holds " + value_text(kv.first, kv.second.rtl) + " but keys no live order");
    } else if (rtl_of_[size_t(handle)] != rtl || !visited[size_t(rtl)]) {
      report(entry_name(kv.first) + " holds " + value_text(kv.first, kv.second.rtl) + ", whose order rests on handle " +
             std::to_string(rtl_of_[size_t(handle)]));
    }
  }
  (void)strict;
  return broken;
}

void Monitor::checkpoint(const std::string& where, bool strict) {
  if (!active_ || in_reset_) return;
  ++checkpoints_;
  bool quiet = h_.model().pending() == 0;

  // Every write the model has not reached by a quiet point changed the book unasked
  if (quiet) {
    for (uint64_t key : ahead_keys_) {
      Entry& e = entries_[key];
      if (!cached_table(key_table(key))) drop_steps(e.ahead, e.ahead.size());
      for (const Write& w : e.ahead)
        if (++unexplained_ <= kMaxReports) fail(where + ": " + unexplained(key, w));
      e.ahead.clear();
    }
    ahead_keys_.clear();
  }

  // The bitmap unit writes back the row it changes once it moves to another, so at a
  // quiet point every changed row but one must hold in its RAM what the changes left.
  // A plane that the changes left empty is not awaited: every read masks it by its
  // clear summary bit, and the unit may clear a word's last bit in the summary alone,
  // leaving the RAM row as it was.
  if (quiet) {
    ++held_row_checks_;
    std::vector<uint32_t> lagging;
    for (size_t r = 0; r < row_changed_.size(); ++r) {
      if (!row_changed_[r]) continue;
      bool lags = false;
      for (int plane = 0; plane < kPlanes; ++plane) {
        uint64_t want = bitmap_rows_[r][size_t(plane)];
        if (want != 0 && (!row_written_[r] || stored_rows_[r][size_t(plane)] != want)) lags = true;
      }
      if (lags) lagging.push_back(uint32_t(r));
    }
    if (lagging.size() > 1) {
      std::string rows;
      for (size_t k = 0; k < lagging.size() && k < 6; ++k)
        rows += " " + std::to_string(lagging[k] % kRowsPerInstrument) + " of instrument " +
                std::to_string(lagging[k] / kRowsPerInstrument) + ",";
      fail(where + ": " + std::to_string(lagging.size()) +
           " bitmap rows hold in their RAM other words than the engine's changes left, where the bitmap unit holds "
           "one back at most: rows" + rows.substr(0, rows.size() - 1));
    }
  }

  // Edits the model made since its last message
  op_commit_ = kNoCycle;
  if (!book_journal_.empty()) follow_edits(where);

  // Level and totals entries the cache still holds, and the copy of the model's book
  // that the messages kept
  std::vector<Image> images(size_t(h_.params().num_instruments));
  std::set<uint64_t> behind_keys;
  std::map<uint64_t, Value> whole;
  for (int i = 0; i < h_.params().num_instruments; ++i) {
    images[size_t(i)] = model_image(i);
    whole.insert(images[size_t(i)].begin(), images[size_t(i)].end());
    for (auto& kv : images[size_t(i)]) {
      int table = key_table(kv.first);
      if (table != kLevel && table != kTotals) continue;
      auto it = entries_.find(kv.first);
      Value got = it == entries_.end() ? Value{} : masked(table, it->second.rtl);
      if (got != kv.second) behind_keys.insert(kv.first);
    }
  }
  int broken = check_copy(where, whole);
  whole.clear();
  broken += check_structure(where, strict, behind_keys);

  // Entry by entry, with the handles the walk found
  std::map<uint64_t, Value> image;
  for (int i = 0; i < h_.params().num_instruments; ++i) {
    Image part = model_image(i);
    image.insert(part.begin(), part.end());
  }
  rebuild_copy(image);
  bw::Model& model = h_.model();
  for (auto& kv : entries_) {
    if (key_table(kv.first) != kOrderId) continue;
    int index = key_index(kv.first);
    int location = ((index / 4) << 20) | int(key_address(kv.first) * 4 + uint32_t(index % 4));
    int handle = model.oid_way_handle(location);
    Value v{};
    if (handle >= 0) {
      bw::Model::OrderView o = model.order_view(handle);
      v[0] = 1 | (uint64_t(o.session) << 8);
      v[1] = o.coid;
      // The walks above gave each live order its handle, and report an order they
      // could not reach
      int rtl = rtl_of_[size_t(handle)];
      v[2] = rtl >= 0 ? uint64_t(rtl) : kv.second.rtl[2];
    }
    image[kv.first] = v;
  }
  int mismatches = 0;
  uint64_t compared = 0;
  std::vector<uint64_t> held;
  int behind = 0;
  int rows_held = 0;
  auto compare = [&](uint64_t key, const Value& want, Entry& e) {
    ++compared;
    int table = key_table(key);
    Value got = masked(table, e.rtl);
    e.model = want;
    e.model_known = true;
    e.ahead.clear();
    e.expect.clear();
    if (table == kBitmap && quiet) {
      // The row as the engine's changes leave it, then the RAM unless the unit holds the row
      uint32_t address = key_address(key);
      Value logical{bitmap_rows_[address][size_t(key_index(key))], 0, 0, 0};
      if (logical != want && ++mismatches <= kMaxReports)
        fail(where + ": the engine's changes leave " + entry_name(key) + " at " + value_text(key, logical) +
             ", the model " + value_text(key, want));
      if (rows_held_.count(address)) {
        // Compared through the changes; its write-back must still match
        e.matched = got;
        if (got != want) {
          ++rows_held;
          Expect x;
          x.value = want;
          x.record = e.last_record;
          x.cycle = h_.cycle();
          x.message = messages_;
          e.expect.push_back(x);
          held.push_back(key);
        }
        return;
      }
    }
    if (got == want) {
      e.matched = got;
      return;
    }
    bool cached = cached_table(table);
    if (cached && !strict) {
      // The engine queues and caches these writes, so an entry behind the model is
      // held as pending and must be written within the ageing bound
      ++deferred_;
      ++behind;
      e.matched = got;
      Expect x;
      x.value = want;
      x.record = e.last_record;
      x.cycle = h_.cycle();
      x.message = messages_;
      e.expect.push_back(x);
      held.push_back(key);
      return;
    }
    if (++mismatches <= kMaxReports)
      fail(where + ": " + entry_name(key) + " holds " + value_text(key, got) + ", the model " + value_text(key, want));
    e.matched = got;
  };
  for (auto& kv : image) compare(kv.first, kv.second, entries_[kv.first]);
  int unwritten = 0;
  for (auto& kv : entries_) {
    int table = key_table(kv.first);
    if (image.count(kv.first)) continue;
    if (store_table(table)) {
      // Values queued for an order that has left: written by the end, else still
      // under the age limit
      Entry& e = kv.second;
      if (e.expect.empty()) continue;
      if (!strict) {
        held.push_back(kv.first);
        continue;
      }
      if (++unwritten <= kMaxReports)
        fail(where + ": after " + e.expect.back().record + ", " + entry_name(kv.first) + " should hold " +
             value_text(kv.first, e.expect.back().value) + " but its last write holds " +
             value_text(kv.first, masked(table, e.rtl)));
      e.expect.clear();
      continue;
    }
    compare(kv.first, Value{}, kv.second);
  }
  mismatches += unwritten;
  waiting_.clear();
  waiting_.insert(held.begin(), held.end());
  compared_ += compared;
  if (strict) rows_held_at_end_ = uint64_t(rows_held);
  h_.note("book monitor at " + where + (strict ? " (strict)" : "") + ": " + std::to_string(compared) +
          " entries compared, " + std::to_string(behind) + " not yet written, " + std::to_string(rows_held) +
          " bitmap words held by the bitmap unit, " +
          std::to_string(mismatches + broken) + " broken; " + summary());
}

uint64_t Monitor::book_writes() const {
  uint64_t total = 0;
  for (int table = kLevel; table <= kOidLoc; ++table) total += writes_[table];
  return total;
}

std::string Monitor::summary() const {
  std::ostringstream text;
  text << "writes: level " << writes_[kLevel] << ", bitmap " << writes_[kBitmap] << ", totals " << writes_[kTotals]
       << ", order-ID " << writes_[kOrderId] << ", order store " << writes_[kStatic] + writes_[kQty] << " fields "
       << writes_[kNext] + writes_[kPrev] << " links " << writes_[kLevelLoc] + writes_[kOidLoc]
       << " locations, bitmap changes " << bitmap_changes_ << " (held rows checked at " << held_row_checks_
       << " quiet points); per-record matches " << matched_writes_ << ", merged " << coalesced_
       << ", steps passed over "
       << passed_over_ << ", held before queued writes " << held_changes_ << ", unexplained " << unexplained_
       << ", cached writes timed against their op's commit "
       << commit_checked_ << " (least lead " << (commit_checked_ ? std::to_string(least_lead_) : std::string("none"))
       << " cycles), before it " << early_writes_ << ", order-ID handles expected " << handles_checked_
       << ", entries behind the model at checkpoints " << deferred_
       << ", pending now " << waiting_.size() << "; " << checkpoints_ << " checkpoints compared " << compared_
       << " entries and walked " << orders_walked_ << " orders (" << stash_orders_ << " keyed in the stash); "
       << edits_ << " queue edits followed, " << copy_faults_ << " faults in the copy of the model's book";
  return text.str();
}

std::string Monitor::entry_name(uint64_t key) const {
  char text[128];
  uint32_t address = key_address(key);
  switch (key_table(key)) {
    case kLevel:
      std::snprintf(text, sizeof text, "level table %d way %d bucket %u", key_index(key) / 4, key_index(key) % 4,
                    address);
      break;
    case kTotals:
      std::snprintf(text, sizeof text, "totals entry of instrument %u side %d", address, key_index(key));
      break;
    case kBitmap: {
      static const char* const planes[kPlanes] = {"buy", "sell", "IO buy", "IO sell"};
      std::snprintf(text, sizeof text, "bitmap row %u of instrument %u, %s plane", address % kRowsPerInstrument,
                    address / kRowsPerInstrument, planes[key_index(key) & 3]);
      break;
    }
    case kOrderId:
      std::snprintf(text, sizeof text, "order-ID table %d way %d bucket %u", key_index(key) / 4, key_index(key) % 4,
                    address);
      break;
    case kStatic: std::snprintf(text, sizeof text, "static fields of handle %u", address); break;
    case kQty: std::snprintf(text, sizeof text, "quantities of handle %u", address); break;
    case kNext: std::snprintf(text, sizeof text, "next link of handle %u", address); break;
    case kPrev: std::snprintf(text, sizeof text, "previous link of handle %u", address); break;
    case kLevelLoc: std::snprintf(text, sizeof text, "level location of handle %u", address); break;
    case kOidLoc: std::snprintf(text, sizeof text, "order-ID location of handle %u", address); break;
    default: std::snprintf(text, sizeof text, "entry %llx", (unsigned long long)key); break;
  }
  return text;
}

std::string Monitor::value_text(uint64_t key, const Value& v) const {
  char text[240];
  auto u = [](uint64_t x) { return (unsigned long long)x; };
  switch (key_table(key)) {
    case kLevel:
      if (!(v[0] & 1)) return "no level";
      std::snprintf(text, sizeof text, "%slevel instrument %llu side %llu index %llu qty %llu count %llu",
                    ((v[0] >> kLevelIoShift) & 1) ? "IO " : "", u((v[0] >> 8) & 0xFF), u((v[0] >> 16) & 1),
                    u((v[0] >> 24) & 0x7FF), u(v[1]), u(v[2]));
      break;
    case kTotals:
      std::snprintf(text, sizeof text, "market %llu/%llu through %llu/%llu outside %llu/%llu in-band %llu IO %llu",
                    u(v[0] >> 48), u(v[0] & 0xFFFFFFFFFFFFull), u(v[1] >> 48), u(v[1] & 0xFFFFFFFFFFFFull),
                    u(v[2] >> 48), u(v[2] & 0xFFFFFFFFFFFFull), u(v[3]), u(v[4]));
      break;
    case kBitmap:
      std::snprintf(text, sizeof text, "word 0x%016llx", u(v[0]));
      break;
    case kOrderId:
      if (!(v[0] & 1)) return "no key";
      std::snprintf(text, sizeof text, "key session %llu order ID %llu handle %llu", u(v[0] >> 8), u(v[1]), u(v[2]));
      break;
    case kStatic:
      std::snprintf(text, sizeof text,
                    "price %lld place %llu type %llu side %llu instrument %llu class %llu tick %llu order ID %llu "
                    "session %llu",
                    (long long)v[0], u(v[1] & 3), u((v[1] >> 2) & 1), u((v[1] >> 3) & 1), u((v[1] >> 4) & 0x7F),
                    u((v[1] >> 11) & 3), u(v[1] >> 16), u(v[2]), u(v[3]));
      break;
    case kQty: std::snprintf(text, sizeof text, "remaining %llu displayed %llu", u(v[0]), u(v[1])); break;
    case kNext:
    case kPrev:
      if (!(v[0] >> 16)) return "no link";
      std::snprintf(text, sizeof text, "link to %llu", u(v[0] & 0xFFFF));
      break;
    default: std::snprintf(text, sizeof text, "0x%llx", u(v[0])); break;
  }
  return text;
}

}  // namespace tb
