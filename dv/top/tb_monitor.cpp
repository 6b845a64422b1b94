// White-box book monitor
#include "tb_monitor.h"

#include <cstdio>
#include <cstdlib>
#include <sstream>

namespace tb {

namespace {

// RAM wrapper instances and the tables they hold. Entry layouts are those of the
// shared definitions: level entry BW_LVL_*, totals entry BW_AGG_*. A level way RAM
// g_way[k] holds table k / 4, way k % 4, addressed by bucket (BW_LVL_LOC_*). The
// bitmap RAM is addressed by instrument * 32 + row and holds the buy word in bits
// 63:0 and the sell word in bits 127:64. The totals RAM g_side[s] holds side s,
// addressed by instrument. The order-ID ways and the order store have no entry
// layout in the shared definitions, so their contents are not decoded. An order-ID
// way RAM g_way[k] holds table k / 4, way k % 4 by bucket (BW_OID_LOC_*), and each
// entry the model changes must be written.
struct TapTable {
  const char* path;
  int table;
  int index;
};

constexpr int kLevel = 0;
constexpr int kBitmap = 1;
constexpr int kTotals = 2;
constexpr int kOrderId = 3;
constexpr int kOrderStore = 4;

const TapTable kTapTables[] = {
    {"u_eng.u_lvl.g_way[0].u_ram", kLevel, 0},
    {"u_eng.u_lvl.g_way[1].u_ram", kLevel, 1},
    {"u_eng.u_lvl.g_way[2].u_ram", kLevel, 2},
    {"u_eng.u_lvl.g_way[3].u_ram", kLevel, 3},
    {"u_eng.u_lvl.g_way[4].u_ram", kLevel, 4},
    {"u_eng.u_lvl.g_way[5].u_ram", kLevel, 5},
    {"u_eng.u_lvl.g_way[6].u_ram", kLevel, 6},
    {"u_eng.u_lvl.g_way[7].u_ram", kLevel, 7},
    {"u_eng.u_bmp.u_ram", kBitmap, 0},
    {"u_eng.u_agg.g_side[0].u_ram", kTotals, 0},
    {"u_eng.u_agg.g_side[1].u_ram", kTotals, 1},
    {"u_eng.u_oid.g_way[0].u_ram", kOrderId, 0},
    {"u_eng.u_oid.g_way[1].u_ram", kOrderId, 1},
    {"u_eng.u_oid.g_way[2].u_ram", kOrderId, 2},
    {"u_eng.u_oid.g_way[3].u_ram", kOrderId, 3},
    {"u_eng.u_oid.g_way[4].u_ram", kOrderId, 4},
    {"u_eng.u_oid.g_way[5].u_ram", kOrderId, 5},
    {"u_eng.u_oid.g_way[6].u_ram", kOrderId, 6},
    {"u_eng.u_oid.g_way[7].u_ram", kOrderId, 7},
    {"u_eng.u_ost.", kOrderStore, 0},
};

// Field positions of the shared definitions
constexpr int kLvlValid = 0;
constexpr int kLvlInstrLo = 1, kLvlInstrW = 7;
constexpr int kLvlSide = 8;
constexpr int kLvlTickLo = 9, kLvlTickW = 11;
constexpr int kLvlQtyLo = 20, kLvlQtyW = 48;
constexpr int kLvlCountLo = 68, kLvlCountW = 16;
constexpr int kLvlHeadLo = 84, kLvlTailLo = 99, kHandleW = 15;
constexpr int kAggQueueW = 94;
constexpr int kAggHeadLo = 0, kAggTailLo = 15, kAggCountLo = 30, kAggCountW = 16, kAggTotalLo = 46;
constexpr int kAggTotalW = 48;
constexpr int kAggInBandLo = 282;
constexpr int kRowsPerInstrument = 32;
constexpr int kRowBits = 64;

constexpr uint64_t kAgeCycles = 20000;
constexpr uint64_t kAgeMessages = 256;
constexpr size_t kAheadLimit = 64;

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

uint64_t queue_word(int count, uint64_t total) { return (uint64_t(count) << 48) | total; }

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
  model_cache_.resize(size_t(h_.params().num_instruments));
  attach();
  h_.on_message = [this](const bw::Msg& msg) { on_message(msg); };
}

Monitor::~Monitor() {
  h_.model().set_oid_journal(nullptr);
  h_.on_message = nullptr;
  tap_registry().sink = nullptr;
}

void Monitor::attach() {
  TapRegistry& registry = tap_registry();
  if (!registry.built) {
    h_.note("book monitor off: this build has no RAM taps");
    return;
  }
  mapped_.assign(registry.taps.size(), Mapped());
  int found[TABLE_OTHER + 1] = {};
  std::set<int> level_ways;
  for (size_t id = 0; id < registry.taps.size(); ++id) {
    std::string path = registry.taps[id].path;
    const std::string tail = ".u_tap";
    if (path.size() > tail.size() && path.compare(path.size() - tail.size(), tail.size(), tail) == 0)
      path.resize(path.size() - tail.size());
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
      size_t at = path.find(t.path);
      if (at == std::string::npos) continue;
      mapped_[id].table = t.table;
      mapped_[id].index = t.index;
      if (t.table == kLevel) {
        level_ways.insert(t.index);
        if (registry.taps[id].width != 114) fail("level way RAM " + path + " is not 114 bits wide");
      }
      if (t.table == kTotals && registry.taps[id].width != 330) fail("totals RAM " + path + " is not 330 bits wide");
      if (t.table == kBitmap && registry.taps[id].width != 2 * kRowBits) fail("bitmap RAM " + path + " is not 128 bits wide");
      ++found[t.table];
      break;
    }
  }
  bool complete = level_ways.size() == 8 && found[kBitmap] == 1 && found[kTotals] == 2 && found[kOrderId] == 8;
  if (!complete) {
    fail("the level, bitmap, totals and order-ID RAMs were not all found among " +
         std::to_string(registry.taps.size()) + " RAM taps; update the instance table");
    return;
  }
  active_ = true;
  registry.sink = [this](int id, uint32_t address, const uint32_t* words) { on_write(id, address, words); };
  h_.model().set_oid_journal(&oid_journal_);
  h_.note("book monitor on: 8 level ways, bitmap and 2 totals RAMs decoded, 8 order-ID ways matched by entry, " +
          std::to_string(found[kOrderStore]) + " order-store RAMs counted");
}

void Monitor::fail(const std::string& what) {
  h_.error("book monitor: " + what);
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
        v[0] = 1 | (bits(words, kLvlInstrLo, kLvlInstrW) << 8) | (bits(words, kLvlSide, 1) << 16) |
               (bits(words, kLvlTickLo, kLvlTickW) << 24);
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
      }
      v[3] = bits(words, kAggInBandLo, kAggTotalW);
      break;
    case kBitmap:
      key = make_key(kBitmap, 0, address);
      v[0] = bits(words, 0, kRowBits);
      v[1] = bits(words, kRowBits, kRowBits);
      break;
    case kOrderId: {
      key = make_key(kOrderId, m.index, address);
      Written& w = oid_entries_[key];
      if (!w.expect.empty()) {
        w.expect.pop_front();
        ++oid_matched_;
        if (w.expect.empty()) oid_waiting_.erase(key);
      } else if (w.ahead < 4) {
        ++w.ahead;
      }
      return;
    }
    default: return;
  }

  if (key == trace_key()) h_.note("monitor trace: write " + value_text(key, v));

  // Links are checked at checkpoints only, so compare without them
  Entry& e = entries_[key];
  Value previous = e.rtl;
  e.rtl = v;
  Value cmp = v;
  if (m.table == kLevel) {
    cmp[3] = 0;
    previous[3] = 0;
  }
  for (size_t j = 0; j < e.expect.size(); ++j) {
    if (e.expect[j].value != cmp) continue;
    coalesced_ += j;
    e.expect.erase(e.expect.begin(), e.expect.begin() + long(j) + 1);
    e.matched = cmp;
    ++matched_writes_;
    if (e.expect.empty()) waiting_.erase(key);
    return;
  }
  if (cmp == previous) return;
  e.ahead.push_back({cmp, h_.cycle()});
  if (e.ahead.size() > kAheadLimit) e.ahead.pop_front();
}

// ---------------------------------------------------------------------------
// Model side

std::map<uint64_t, Monitor::Value> Monitor::model_image(int instrument) const {
  std::map<uint64_t, Value> image;
  bw::Model& model = h_.model();
  std::vector<uint64_t> rows[2];
  rows[0].assign(kRowsPerInstrument, 0);
  rows[1].assign(kRowsPerInstrument, 0);
  for (const auto& level : model.level_views(instrument)) {
    rows[level.side][size_t(level.index / kRowBits)] |= uint64_t(1) << (level.index % kRowBits);
    if (level.location < 0 || (level.location & (1 << 24))) continue;  // stash entries are flops
    int table = level.location >> 20;
    int slot = level.location & 0xFFFFF;
    Value v{};
    v[0] = 1 | (uint64_t(instrument) << 8) | (uint64_t(level.side) << 16) | (uint64_t(level.index) << 24);
    v[1] = level.qty;
    v[2] = uint64_t(level.count);
    image[make_key(kLevel, table * 4 + slot % 4, uint32_t(slot / 4))] = v;
  }
  for (int side = 0; side < 2; ++side) {
    bw::Model::SideView s = model.side_view(instrument, side);
    Value v{};
    v[0] = queue_word(s.market.count, s.market.total);
    v[1] = queue_word(s.through.count, s.through.total);
    v[2] = queue_word(s.outside.count, s.outside.total);
    v[3] = s.in_band;
    image[make_key(kTotals, side, uint32_t(instrument))] = v;
  }
  for (int r = 0; r < kRowsPerInstrument; ++r) {
    Value v{};
    v[0] = rows[0][size_t(r)];
    v[1] = rows[1][size_t(r)];
    image[make_key(kBitmap, 0, uint32_t(instrument * kRowsPerInstrument + r))] = v;
  }
  return image;
}

void Monitor::model_changed(uint64_t key, const Value& value, const std::string& record) {
  if (key == trace_key()) h_.note("monitor trace: model " + value_text(key, value) + " after " + record);
  Entry& e = entries_[key];
  if (e.model_known && e.model == value) return;
  e.model = value;
  e.model_known = true;
  e.last_record = record;

  // The block usually writes before its message leaves, so look ahead first
  for (size_t j = 0; j < e.ahead.size(); ++j) {
    if (e.ahead[j].first != value) continue;
    e.ahead.erase(e.ahead.begin(), e.ahead.begin() + long(j) + 1);
    e.matched = value;
    e.expect.clear();
    waiting_.erase(key);
    ++matched_writes_;
    return;
  }
  Value current = e.rtl;
  if (key_table(key) == kLevel) current[3] = 0;
  if (value == current && e.ahead.empty()) {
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

void Monitor::oid_changed(uint64_t key, const std::string& record) {
  Written& w = oid_entries_[key];
  if (w.ahead > 0) {
    --w.ahead;
    ++oid_matched_;
    return;
  }
  Expect x;
  x.record = record;
  x.cycle = h_.cycle();
  x.message = messages_;
  w.expect.push_back(x);
  oid_waiting_.insert(key);
}

void Monitor::on_message(const bw::Msg& msg) {
  if (!active_) return;
  ++messages_;

  // Order-ID entries the model wrote for this message
  if (!oid_journal_.empty()) {
    std::string record = "message " + std::to_string(messages_) + " (" + bw::describe_msg(msg) + ")";
    for (int location : oid_journal_) {
      int slot = location & 0xFFFFF;
      oid_changed(make_key(kOrderId, (location >> 20) * 4 + slot % 4, uint32_t(slot / 4)), record);
    }
    oid_journal_.clear();
  }
  int type = msg[0];
  bool changes = (type == bw::MSG_ACK && msg[2] >= 1 && msg[2] <= 3) || type == bw::MSG_EXEC ||
                 type == bw::MSG_PURGE || type == 8;
  if (changes) {
    int instrument = msg[4] | (msg[5] << 8);
    if (instrument < h_.params().num_instruments) {
      std::map<uint64_t, Value> image = model_image(instrument);
      std::string record = "message " + std::to_string(messages_) + " (" + bw::describe_msg(msg) + ")";
      std::map<uint64_t, Value>& old = model_cache_[size_t(instrument)];
      for (auto& kv : old) {
        if (image.count(kv.first)) continue;
        model_changed(kv.first, Value{}, record);
        if (key_table(kv.first) == kLevel) recent_level_[(kv.second[0] >> 16) & 1] = kv.first;
      }
      for (auto& kv : image) {
        auto it = old.find(kv.first);
        Value before = it == old.end() ? Value{} : it->second;
        if (it != old.end() && before == kv.second) continue;
        model_changed(kv.first, kv.second, record);
        if (key_table(kv.first) == kTotals) recent_totals_[key_index(kv.first)] = kv.first;
        if (key_table(kv.first) == kLevel) recent_level_[(kv.second[0] >> 16) & 1] = kv.first;
        if (key_table(kv.first) == kBitmap) {
          if (before[0] != kv.second[0]) recent_row_[0] = kv.first;
          if (before[1] != kv.second[1]) recent_row_[1] = kv.first;
        }
      }
      old.swap(image);
    }
  }
  if (messages_ % 64 == 0) age_check();
}

// The engine keeps the level, the totals entry and the bitmap row it last changed
// on each side in a write-back cache, so those may lag in the RAM until evicted
bool Monitor::cacheable(uint64_t key) const {
  for (int side = 0; side < 2; ++side)
    if (key == recent_level_[side] || key == recent_totals_[side] || key == recent_row_[side]) return true;
  return false;
}

void Monitor::age_check() {
  std::vector<uint64_t> late;
  for (uint64_t key : waiting_) {
    Entry& e = entries_[key];
    if (e.expect.empty() || cacheable(key)) continue;
    const Expect& newest = e.expect.back();
    if (h_.cycle() - newest.cycle > kAgeCycles && messages_ - newest.message > kAgeMessages) late.push_back(key);
  }
  std::vector<uint64_t> unwritten;
  for (uint64_t key : oid_waiting_) {
    const Written& w = oid_entries_[key];
    if (w.expect.empty()) continue;
    const Expect& oldest = w.expect.front();
    if (h_.cycle() - oldest.cycle > kAgeCycles && messages_ - oldest.message > kAgeMessages) unwritten.push_back(key);
  }
  for (uint64_t key : unwritten) {
    Written& w = oid_entries_[key];
    fail("after " + w.expect.front().record + ", " + entry_name(key) + " was never written");
    w.expect.clear();
    oid_waiting_.erase(key);
  }
  for (uint64_t key : late) {
    Entry& e = entries_[key];
    const Expect& newest = e.expect.back();
    fail("after " + newest.record + ", " + entry_name(key) + " should hold " + value_text(key, newest.value) +
         " but its last write holds " + value_text(key, e.rtl) + " (" + std::to_string(e.expect.size()) +
         " model changes not written)");
    e.matched = newest.value;
    e.expect.clear();
    e.ahead.clear();
    waiting_.erase(key);
  }
}

// ---------------------------------------------------------------------------
// Whole-book comparison

void Monitor::checkpoint(const std::string& where) {
  if (!active_) return;
  ++checkpoints_;
  std::map<uint64_t, Value> image;
  for (int i = 0; i < h_.params().num_instruments; ++i) {
    std::map<uint64_t, Value> part = model_image(i);
    model_cache_[size_t(i)] = part;
    image.insert(part.begin(), part.end());
  }
  int mismatches = 0;
  uint64_t compared = 0;
  std::vector<uint64_t> held;
  int behind = 0;
  auto compare = [&](uint64_t key, const Value& want, Entry& e) {
    ++compared;
    Value got = e.rtl;
    if (key_table(key) == kLevel) {
      // Links: one order has the same head and tail, more have different ones
      uint64_t head = got[3] & 0xFFFF;
      uint64_t tail = got[3] >> 16;
      if (got[0] & 1) {
        if ((got[2] == 1) != (head == tail) && mismatches < 5) {
          ++mismatches;
          fail(where + ": " + entry_name(key) + " holds " + std::to_string(got[2]) + " orders with head " +
               std::to_string(head) + " and tail " + std::to_string(tail));
        }
      }
      got[3] = 0;
    }
    if (got != want) {
      // The engine queues and caches writes, so an entry behind the model is held
      // as pending and must be written within the ageing bound
      ++deferred_;
      ++behind;
      e.model = want;
      e.model_known = true;
      e.matched = got;
      e.ahead.clear();
      e.expect.clear();
      Expect x;
      x.value = want;
      x.record = e.last_record;
      x.cycle = h_.cycle();
      x.message = messages_;
      e.expect.push_back(x);
      held.push_back(key);
      return;
    }
    e.model = want;
    e.model_known = true;
    e.matched = got;
    e.expect.clear();
    e.ahead.clear();
  };
  for (auto& kv : image) compare(kv.first, kv.second, entries_[kv.first]);
  for (auto& kv : entries_)
    if (!image.count(kv.first)) compare(kv.first, Value{}, kv.second);
  waiting_.clear();
  waiting_.insert(held.begin(), held.end());
  compared_ += compared;
  h_.note("book monitor at " + where + ": " + std::to_string(compared) + " entries compared, " +
          std::to_string(behind) + " not yet written, " + std::to_string(mismatches) + " broken; " + summary());
}

uint64_t Monitor::book_writes() const {
  uint64_t total = 0;
  for (int table = kLevel; table <= kOrderStore; ++table) total += writes_[table];
  return total;
}

std::string Monitor::summary() const {
  std::ostringstream text;
  text << "writes: level " << writes_[kLevel] << ", bitmap " << writes_[kBitmap] << ", totals " << writes_[kTotals]
       << ", order-ID " << writes_[kOrderId] << " (" << oid_matched_ << " matched to the model's entries, "
       << oid_waiting_.size() << " waiting), order store " << writes_[kOrderStore]
       << " not decoded; per-record matches " << matched_writes_ << ", merged " << coalesced_
       << ", entries behind the model at checkpoints " << deferred_ << ", pending now " << waiting_.size() << "; "
       << checkpoints_ << " checkpoints compared " << compared_ << " entries";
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
    case kBitmap:
      std::snprintf(text, sizeof text, "bitmap row %u of instrument %u", address % kRowsPerInstrument,
                    address / kRowsPerInstrument);
      break;
    case kOrderId:
      std::snprintf(text, sizeof text, "order-ID table %d way %d bucket %u", key_index(key) / 4, key_index(key) % 4,
                    address);
      break;
    default: std::snprintf(text, sizeof text, "entry %llx", (unsigned long long)key); break;
  }
  return text;
}

std::string Monitor::value_text(uint64_t key, const Value& v) const {
  char text[200];
  switch (key_table(key)) {
    case kLevel:
      if (!(v[0] & 1)) return "no level";
      std::snprintf(text, sizeof text, "level instrument %llu side %llu index %llu qty %llu count %llu",
                    (unsigned long long)((v[0] >> 8) & 0xFF), (unsigned long long)((v[0] >> 16) & 1),
                    (unsigned long long)(v[0] >> 24), (unsigned long long)v[1], (unsigned long long)v[2]);
      break;
    case kTotals:
      std::snprintf(text, sizeof text, "market %llu/%llu through %llu/%llu outside %llu/%llu in-band %llu",
                    (unsigned long long)(v[0] >> 48), (unsigned long long)(v[0] & 0xFFFFFFFFFFFFull),
                    (unsigned long long)(v[1] >> 48), (unsigned long long)(v[1] & 0xFFFFFFFFFFFFull),
                    (unsigned long long)(v[2] >> 48), (unsigned long long)(v[2] & 0xFFFFFFFFFFFFull),
                    (unsigned long long)v[3]);
      break;
    default:
      std::snprintf(text, sizeof text, "buy 0x%016llx sell 0x%016llx", (unsigned long long)v[0],
                    (unsigned long long)v[1]);
      break;
  }
  return text;
}

}  // namespace tb
