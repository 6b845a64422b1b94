// Bellwort-AUE reference model
#include "bw_model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <set>
#include <sstream>

#include "bw_crc.h"

namespace bw {

namespace {

constexpr uint32_t kIdValue = 0x42574155u;
constexpr uint32_t kVersionMajor = 1;
constexpr uint32_t kVersionMinor = 4;
constexpr uint32_t kVersionValue = (kVersionMajor << 16) | kVersionMinor;
constexpr uint32_t kVersionWithoutKinds = kVersionMajor << 16;
constexpr uint32_t kLevelClassKey = 1u << 19;
constexpr uint32_t kAuctionKindMask = 0x3;
constexpr int kPhaseKindShift = 16;
constexpr int kInstrMask = 0x7F;
constexpr uint32_t kCmdFields = 0x37F;
constexpr int kCollarMask = 0x7FF;

uint16_t get16(const uint8_t* p) { return uint16_t(p[0] | (p[1] << 8)); }
uint32_t get32(const uint8_t* p) {
  return uint32_t(p[0]) | (uint32_t(p[1]) << 8) | (uint32_t(p[2]) << 16) | (uint32_t(p[3]) << 24);
}
uint64_t get64(const uint8_t* p) { return uint64_t(get32(p)) | (uint64_t(get32(p + 4)) << 32); }
void put16(uint8_t* p, uint16_t v) {
  p[0] = uint8_t(v);
  p[1] = uint8_t(v >> 8);
}
void put32(uint8_t* p, uint32_t v) {
  for (int i = 0; i < 4; ++i) p[i] = uint8_t(v >> (8 * i));
}
void put64(uint8_t* p, uint64_t v) {
  put32(p, uint32_t(v));
  put32(p + 4, uint32_t(v >> 32));
}

int log2_exact(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

uint32_t strobe_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; ++i)
    if (strb & (1u << i)) mask |= 0xFFu << (8 * i);
  return mask;
}

bool same_msg(const Msg& a, const Msg& b) {
  for (int i = 0; i < kMsgBytes; ++i) {
    if (i >= kSeqOffset && i < kSeqOffset + 4) continue;
    if (a[i] != b[i]) return false;
  }
  return true;
}

const char* type_name(int type) {
  switch (type) {
    case MSG_ACK: return "ack";
    case MSG_REJECT: return "reject";
    case MSG_EXEC: return "exec";
    case MSG_AUCTION: return "auction";
    case MSG_EXTENSION: return "extension";
    case MSG_STATE: return "state";
    case MSG_PURGE: return "purge";
    case MSG_RESIDUAL: return "residual";
    case MSG_INDICATIVE: return "indicative";
    default: return "unknown";
  }
}

}  // namespace

uint64_t tick_recip(uint32_t tick_size) {
  return ((uint64_t(1) << kTickShift) + tick_size - 1) / tick_size;
}

uint64_t lot_recip(uint32_t lot_size) {
  return ((uint64_t(1) << kLotShift) + lot_size - 1) / lot_size;
}

std::vector<Beat> record_to_beats(const uint8_t bytes[kRecordBytes]) {
  std::vector<Beat> beats(kRecordBeats);
  for (int b = 0; b < kRecordBeats; ++b) {
    beats[b].data = get64(bytes + 8 * b);
    beats[b].last = (b == kRecordBeats - 1);
  }
  return beats;
}

void seal_record(uint8_t bytes[kRecordBytes]) { put32(bytes + 60, crc32_zlib(bytes, 60)); }

uint32_t msg_u32(const Msg& msg, int offset) { return get32(msg.data() + offset); }
uint64_t msg_u64(const Msg& msg, int offset) { return get64(msg.data() + offset); }

std::string describe_msg(const Msg& m) {
  char text[256];
  std::snprintf(text, sizeof text,
                "%s(type %d) chan %d code %d sidetype %d instr %d chanseq %u word %u val 0x%llx tail 0x%llx",
                type_name(m[0]), m[0], m[1], m[2], m[3], get16(&m[4]), get32(&m[8]), get32(&m[12]),
                (unsigned long long)get64(&m[16]), (unsigned long long)get64(&m[24]));
  std::string out = text;
  if (m[6] || m[7]) out += " bytes6-7 0x" + std::to_string(get16(&m[6]));
  return out;
}

Model::Model(const Params& params) : params_(params), ind_(params.num_instruments) {
  log_oid_ = log2_exact(params_.oid_buckets);
  log_lvl_ = log2_exact(params_.lvl_buckets);
  reset();
}

void Model::reset() {
  now_ = 0;
  step_now_ = 0;
  cycle_ = 0;
  time_history_.clear();
  for (auto& s : sessions_) s = Session();
  instruments_.assign(params_.num_instruments, Instrument());
  orders_.assign(params_.num_orders, Order());
  free_handles_.clear();
  for (int h = params_.num_orders - 1; h >= 0; --h) free_handles_.push_back(h);
  orders_live_ = 0;
  levels_live_ = 0;
  level_entries_ = 0;
  for (int t = 0; t < 2; ++t) {
    oid_ways_[t].assign(params_.oid_buckets * kWays, -1);
    lvl_ways_[t].assign(params_.lvl_buckets * kWays, 0);
  }
  for (int i = 0; i < kStash; ++i) {
    oid_stash_[i] = -1;
    lvl_stash_[i] = 0;
  }
  stage_words_.clear();
  staging_ = Staging();
  irq_raw_ = 0;
  irq_enable_ = 0;
  stash_threshold_ = 6;
  stash_compare_due_ = false;
  max_quantity_ = 1000000000u;
  phase_select_ = 0;
  for (auto& c : reject_count_) c = 0;
  cmd_status_ = 0;
  cmd_value_ = 0;
  cmd_written_ = false;
  entries_.clear();
  stagings_.clear();
  head_ = 0;
  window_.clear();
  uncrosses_.clear();
  purges_.clear();
  alloc_queue_.clear();
  closing_.clear();
  resolved_prefix_ = 0;
  prefix_done_.clear();
  active_purge_ = -1;
  last_finish_index_ = 0;
  for (auto& c : channel_seq_) c = 0;
  messages_matched_ = 0;
  hold_full_seen_ = 0;
  uncrosses_done_ = 0;
  draws_made_ = 0;
  draws_matched_ = 0;
  free_commands_ = 0;
  free_commands_after_ = 0;
  last_command_ = -1;
  ind_.reset();
}

void Model::advance(uint64_t now, uint64_t cycle) {
  now_ = now;
  step_now_ = now;
  cycle_ = cycle;

  // Compare the stash use with a threshold written one cycle ago
  if (stash_compare_due_) {
    stash_compare_due_ = false;
    update_stash_irq();
  }

  // Keep recent steps to find the cycle that reached an end set later
  const size_t kTimeHistory = size_t(1) << 16;
  if (!time_history_.empty() && now < time_history_.back().first) time_history_.clear();
  time_history_.emplace_back(now, cycle);
  if (time_history_.size() > kTimeHistory) time_history_.pop_front();

  // Track the cycle in which each end is reached. An end set when time of day has
  // already passed it was reached at a cycle the ports do not show
  for (Instrument& ins : instruments_) {
    if (ins.reach_end != ins.end) {
      ins.reach_end = ins.end;
      ins.reached = ins.end <= now;
      ins.reach_known = !ins.reached;
      ins.reach_cycle = cycle;
    } else if (!ins.reached && ins.end <= now) {
      ins.reached = true;
      ins.reach_cycle = cycle;
    }
  }
}

// First cycle whose time of day reached the end, when the kept steps show it
bool Model::reach_cycle_of(uint64_t end, uint64_t* cycle) const {
  if (time_history_.empty() || time_history_.front().first >= end) return false;
  auto it = std::lower_bound(time_history_.begin(), time_history_.end(), end,
                             [](const std::pair<uint64_t, uint64_t>& step, uint64_t t) { return step.first < t; });
  if (it == time_history_.end()) return false;
  *cycle = it->second;
  return true;
}

// ---------------------------------------------------------------------------
// Hashes and tables

void Model::oid_hashes(int session, uint64_t coid, uint32_t* h0, uint32_t* h1) {
  uint8_t key[9];
  key[0] = uint8_t(session);
  put64(key + 1, coid);
  *h0 = crc32_zlib(key, 9);
  *h1 = crc32c(key, 9);
}

void Model::lvl_hashes(int instrument, int band_index, uint32_t* h0, uint32_t* h1) {
  uint8_t key[3];
  key[0] = uint8_t(instrument);
  put16(key + 1, uint16_t(band_index));
  *h0 = crc32_zlib(key, 3);
  *h1 = crc32c(key, 3);
}

int Model::oid_find(int session, uint64_t coid) const {
  uint32_t h[2];
  oid_hashes(session, coid, &h[0], &h[1]);
  for (int t = 0; t < 2; ++t) {
    int bucket = int(h[t] & uint32_t(params_.oid_buckets - 1));
    for (int w = 0; w < kWays; ++w) {
      int handle = oid_ways_[t][bucket * kWays + w];
      if (handle >= 0 && orders_[handle].session == session && orders_[handle].coid == coid) return handle;
    }
  }
  for (int i = 0; i < kStash; ++i) {
    int handle = oid_stash_[i];
    if (handle >= 0 && orders_[handle].session == session && orders_[handle].coid == coid) return handle;
  }
  return -1;
}

int Model::oid_location(int session, uint64_t coid) const {
  int handle = oid_find(session, coid);
  if (handle < 0) return -1;
  return orders_[handle].oid_loc;
}

int Model::level_location(int instrument, int side, int band_index, int level_class) const {
  const auto& levels = instruments_[instrument].side[side].levels_of(level_class);
  auto it = levels.find(band_index);
  return it == levels.end() ? -1 : it->second.loc;
}

bool Model::oid_has_room(int session, uint64_t coid) const {
  uint32_t h[2];
  oid_hashes(session, coid, &h[0], &h[1]);
  for (int t = 0; t < 2; ++t) {
    int bucket = int(h[t] & uint32_t(params_.oid_buckets - 1));
    for (int w = 0; w < kWays; ++w)
      if (oid_ways_[t][bucket * kWays + w] < 0) return true;
  }
  for (int i = 0; i < kStash; ++i)
    if (oid_stash_[i] < 0) return true;
  return false;
}

// Location code: stash entries are 1 << 24 | index, ways are table << 20 | bucket * 4 + way
void Model::oid_insert(int handle) {
  const int mask = params_.oid_buckets - 1;
  auto hashes = [&](int h, uint32_t* out) {
    oid_hashes(orders_[h].session, orders_[h].coid, &out[0], &out[1]);
  };
  auto place = [&](int table, int slot, int h) {
    oid_ways_[table][slot] = h;
    if (oid_journal_) oid_journal_->insert(oid_journal_->end(), {(table << 20) | slot, h});
    orders_[h].oid_loc = (table << 20) | slot;
  };
  uint32_t h[2];
  hashes(handle, h);

  // Take a free way, table 0 first
  for (int t = 0; t < 2; ++t) {
    int bucket = int(h[t] & uint32_t(mask));
    for (int w = 0; w < kWays; ++w) {
      if (oid_ways_[t][bucket * kWays + w] < 0) {
        place(t, bucket * kWays + w, handle);
        return;
      }
    }
  }

  // Displace from the table 0 bucket
  int bucket = int(h[0] & uint32_t(mask));
  int way = int((h[0] >> log_oid_) & 3u);
  int moving = oid_ways_[0][bucket * kWays + way];
  place(0, bucket * kWays + way, handle);
  int table = 0;
  int evictions = 1;
  while (true) {
    int other = 1 - table;
    uint32_t mh[2];
    hashes(moving, mh);
    int target = int(mh[other] & uint32_t(mask));
    for (int w = 0; w < kWays; ++w) {
      if (oid_ways_[other][target * kWays + w] < 0) {
        place(other, target * kWays + w, moving);
        return;
      }
    }
    if (evictions == kMaxEvictions) break;
    int victim_way = int((mh[other] >> log_oid_) & 3u);
    int victim = oid_ways_[other][target * kWays + victim_way];
    place(other, target * kWays + victim_way, moving);
    moving = victim;
    table = other;
    ++evictions;
  }
  for (int i = 0; i < kStash; ++i) {
    if (oid_stash_[i] < 0) {
      oid_stash_[i] = moving;
      orders_[moving].oid_loc = (1 << 24) | i;
      if (oid_journal_) oid_journal_->insert(oid_journal_->end(), {(1 << 24) | i, moving});
      return;
    }
  }
  // Unreachable: the caller checked that a stash entry is free
  std::fprintf(stderr, "model: order-ID insert found no stash entry\n");
}

void Model::oid_erase(int handle) {
  int loc = orders_[handle].oid_loc;
  if (loc & (1 << 24)) {
    oid_stash_[loc & 0xFF] = -1;
  } else {
    oid_ways_[loc >> 20][loc & 0xFFFFF] = -1;
    if (oid_journal_) oid_journal_->insert(oid_journal_->end(), {loc, -1});
  }
  orders_[handle].oid_loc = -1;
}

// The first level of a price level counts against NUM_LEVELS, a second one of the
// other class only takes an entry
int Model::lvl_free_location(int instrument, int side, int index) const {
  if (!price_level_live(instrument, side, index) && levels_live_ >= params_.num_levels) return -1;
  uint32_t h[2];
  lvl_hashes(instrument, index, &h[0], &h[1]);
  int bucket[2];
  int used[2];
  for (int t = 0; t < 2; ++t) {
    bucket[t] = int(h[t] & uint32_t(params_.lvl_buckets - 1));
    used[t] = 0;
    for (int w = 0; w < kWays; ++w)
      if (lvl_ways_[t][bucket[t] * kWays + w]) ++used[t];
  }
  if (used[0] < kWays || used[1] < kWays) {
    int t = (used[0] <= used[1]) ? 0 : 1;
    for (int w = 0; w < kWays; ++w)
      if (!lvl_ways_[t][bucket[t] * kWays + w]) return (t << 20) | (bucket[t] * kWays + w);
  }
  for (int i = 0; i < kStash; ++i)
    if (!lvl_stash_[i]) return (1 << 24) | i;
  return -1;
}

void Model::lvl_insert(int instrument, int side, int index, int level_class, int location) {
  uint32_t key = (uint32_t(instrument) << 12) | (uint32_t(side) << 11) | uint32_t(index);
  if (level_class == CLASS_IO) key |= kLevelClassKey;
  if (location & (1 << 24)) {
    lvl_stash_[location & 0xFF] = key + 1;
  } else {
    lvl_ways_[location >> 20][location & 0xFFFFF] = key + 1;
  }
  ++level_entries_;
}

void Model::lvl_erase(int location) {
  if (location & (1 << 24)) {
    lvl_stash_[location & 0xFF] = 0;
  } else {
    lvl_ways_[location >> 20][location & 0xFFFFF] = 0;
  }
  --level_entries_;
}

bool Model::price_level_live(int instrument, int side, int index) const {
  const BookSide& bs = instruments_[instrument].side[side];
  return bs.levels.count(index) || bs.io_levels.count(index);
}

// Whether a limit order of this class at an in-band index needs a new level
bool Model::needs_level(int instrument, int side, int index, int level_class) const {
  return !instruments_[instrument].side[side].levels_of(level_class).count(index);
}

Model::Level& Model::create_level(int instrument, int side, int index, int level_class, int64_t price) {
  int loc = lvl_free_location(instrument, side, index);
  if (!price_level_live(instrument, side, index)) ++levels_live_;
  lvl_insert(instrument, side, index, level_class, loc);
  Level level;
  level.loc = loc;
  level.price = price;
  return instruments_[instrument].side[side].levels_of(level_class).emplace(index, level).first->second;
}

void Model::erase_level(int instrument, int side, int index, int level_class) {
  auto& levels = instruments_[instrument].side[side].levels_of(level_class);
  auto it = levels.find(index);
  lvl_erase(it->second.loc);
  levels.erase(it);
  if (!price_level_live(instrument, side, index)) --levels_live_;
}

int Model::oid_stash_used() const {
  int used = 0;
  for (int i = 0; i < kStash; ++i)
    if (oid_stash_[i] >= 0) ++used;
  return used;
}

int Model::lvl_stash_used() const {
  int used = 0;
  for (int i = 0; i < kStash; ++i)
    if (lvl_stash_[i]) ++used;
  return used;
}

void Model::update_stash_irq() {
  if (uint32_t(oid_stash_used()) > stash_threshold_ || uint32_t(lvl_stash_used()) > stash_threshold_)
    irq_raw_ |= 1u << IRQ_STASH_HIGH;
}

// ---------------------------------------------------------------------------
// Book

int Model::add_order(const Entry& e, int place, int index) {
  int handle = free_handles_.back();
  free_handles_.pop_back();
  Order& o = orders_[handle];
  o = Order();
  o.live = true;
  o.session = e.session;
  o.coid = e.coid;
  o.instrument = e.instrument;
  o.side = e.side;
  o.otype = e.otype;
  o.order_class = e.order_class;
  o.place = place;
  o.index = index;
  o.price = (place == PLACE_MARKET) ? 0 : e.price;
  o.qty = e.qty;
  o.disp = e.disp;
  ++orders_live_;
  oid_insert(handle);
  BookSide& bs = instruments_[e.instrument].side[e.side];
  switch (place) {
    case PLACE_MARKET: link_order(handle, bs.market); break;
    case PLACE_THROUGH: link_order(handle, bs.through); break;
    case PLACE_OUTSIDE: link_order(handle, bs.outside); break;
    default: {
      auto& levels = bs.levels_of(e.order_class);
      auto it = levels.find(index);
      Level& level =
          it != levels.end() ? it->second : create_level(e.instrument, e.side, index, e.order_class, e.price);
      level.qty += e.qty;
      link_order(handle, level.queue);
      break;
    }
  }
  update_stash_irq();
  return handle;
}

void Model::journal_edit(int kind, int handle, int prev, int next) {
  if (!book_journal_) return;
  BookEdit edit;
  edit.kind = kind;
  edit.handle = handle;
  edit.prev = prev;
  edit.next = next;
  book_journal_->push_back(edit);
}

// Append at the tail, journalled with the tail it follows
void Model::link_order(int handle, std::deque<int>& queue) {
  journal_edit(EDIT_LINK, handle, queue.empty() ? -1 : queue.back(), -1);
  queue.push_back(handle);
}

void Model::unlink_order(int handle, std::deque<int>& queue) {
  auto it = std::find(queue.begin(), queue.end(), handle);
  if (it == queue.end()) return;
  int prev = it == queue.begin() ? -1 : *(it - 1);
  int next = it + 1 == queue.end() ? -1 : *(it + 1);
  journal_edit(EDIT_UNLINK, handle, prev, next);
  queue.erase(it);
}

void Model::remove_order(int handle) {
  Order& o = orders_[handle];
  BookSide& bs = instruments_[o.instrument].side[o.side];
  switch (o.place) {
    case PLACE_MARKET: unlink_order(handle, bs.market); break;
    case PLACE_THROUGH: unlink_order(handle, bs.through); break;
    case PLACE_OUTSIDE: unlink_order(handle, bs.outside); break;
    default: {
      auto it = bs.levels_of(o.order_class).find(o.index);
      unlink_order(handle, it->second.queue);
      it->second.qty -= o.qty;
      if (it->second.queue.empty()) erase_level(o.instrument, o.side, o.index, o.order_class);
      break;
    }
  }
  oid_erase(handle);
  o.live = false;
  --orders_live_;
  free_handles_.push_back(handle);
}

void Model::reduce_order(int handle, uint32_t qty) {
  Order& o = orders_[handle];
  if (qty >= o.qty) {
    remove_order(handle);
    return;
  }
  if (o.place == PLACE_IN_BAND) instruments_[o.instrument].side[o.side].levels_of(o.order_class)[o.index].qty -= qty;
  o.qty -= qty;
  // A partly filled iceberg shows at most what remains
  if (o.disp > o.qty) o.disp = o.qty;
  journal_edit(EDIT_CHANGE, handle, -1, -1);
}

void Model::modify_order(int handle, const Entry& e, int place, int index, bool keep) {
  Order& o = orders_[handle];
  BookSide& bs = instruments_[o.instrument].side[o.side];
  auto& levels = bs.levels_of(o.order_class);
  if (keep) {
    if (o.place == PLACE_IN_BAND) {
      Level& level = levels[o.index];
      level.qty = level.qty - o.qty + e.qty;
    }
    o.qty = e.qty;
    o.disp = e.disp;
    journal_edit(EDIT_CHANGE, handle, -1, -1);
    return;
  }

  // Place a new level before the old one goes, as code 22 counts the old one as used
  if (place == PLACE_IN_BAND && !levels.count(index)) create_level(e.instrument, e.side, index, o.order_class, e.price);

  // Unlink from the old place
  switch (o.place) {
    case PLACE_MARKET: unlink_order(handle, bs.market); break;
    case PLACE_THROUGH: unlink_order(handle, bs.through); break;
    case PLACE_OUTSIDE: unlink_order(handle, bs.outside); break;
    default: {
      auto it = levels.find(o.index);
      unlink_order(handle, it->second.queue);
      it->second.qty -= o.qty;
      bool same = place == PLACE_IN_BAND && index == o.index;
      if (it->second.queue.empty() && !same) erase_level(o.instrument, o.side, o.index, o.order_class);
      break;
    }
  }

  // Append at the tail of the new place
  o.place = place;
  o.index = index;
  o.price = (place == PLACE_MARKET) ? 0 : e.price;
  o.qty = e.qty;
  o.disp = e.disp;
  switch (place) {
    case PLACE_MARKET: link_order(handle, bs.market); break;
    case PLACE_THROUGH: link_order(handle, bs.through); break;
    case PLACE_OUTSIDE: link_order(handle, bs.outside); break;
    default: {
      Level& level = levels[index];
      level.qty += e.qty;
      link_order(handle, level.queue);
      break;
    }
  }
  update_stash_irq();
}

// ---------------------------------------------------------------------------
// Prices

bool Model::price_to_tick(int instrument, int64_t price, int* reason, int64_t* global_tick) const {
  const InstrConfig& c = instruments_[instrument].config;
  *reason = RSN_NONE;
  if (price < 0 || c.tier_count < 1 || price < c.tiers[0].lower || price >= c.max_price) {
    *reason = RSN_PRICE_RANGE;
    return false;
  }
  int tier = 0;
  for (int t = 1; t < c.tier_count; ++t)
    if (price >= c.tiers[t].lower) tier = t;
  uint64_t offset = uint64_t(price - c.tiers[tier].lower);
  if (offset >= (uint64_t(1) << kTickShift)) {
    *reason = RSN_PRICE_RANGE;
    return false;
  }
  uint32_t tick = c.tiers[tier].tick_size;
  if (tick == 0 || offset % tick != 0) {
    *reason = RSN_OFF_TICK;
    return false;
  }
  *global_tick = int64_t(c.tiers[tier].base_tick + offset / tick);
  return true;
}

int Model::price_check(int instrument, int64_t price, int* place, int* index) const {
  int reason;
  int64_t global;
  if (!price_to_tick(instrument, price, &reason, &global)) return reason;
  const Instrument& ins = instruments_[instrument];
  int64_t band_index = global - ins.band_base;
  if (band_index >= 0 && band_index < kBandTicks) {
    *place = PLACE_IN_BAND;
    *index = int(band_index);
  } else {
    *place = PLACE_OUTSIDE;  // side decides below
    *index = band_index < 0 ? -1 : kBandTicks;
  }
  return RSN_NONE;
}

// ---------------------------------------------------------------------------
// Messages

Msg Model::reject_msg(const Entry& e, int reason) const {
  Msg m{};
  m[0] = MSG_REJECT;
  m[1] = uint8_t(e.channel);
  m[2] = uint8_t(reason);
  m[3] = uint8_t(e.side_bit | (e.otype_bit << 1));
  put16(&m[4], uint16_t(e.instr_raw));
  put32(&m[12], e.seq);
  put64(&m[16], e.coid);
  m[24] = uint8_t(e.kind_raw);
  return m;
}

Msg Model::ack_msg(const Entry& e, uint32_t qty, bool kept) const {
  Msg m{};
  m[0] = MSG_ACK;
  m[1] = uint8_t(e.session);
  m[2] = uint8_t(e.kind);
  if (e.kind == KIND_ADD || e.kind == KIND_MODIFY) m[3] = uint8_t(e.side | (e.otype << 1));
  if (e.kind != KIND_RESYNC) put16(&m[4], uint16_t(e.instrument));
  put32(&m[12], e.seq);
  if (e.kind != KIND_RESYNC) put64(&m[16], e.coid);
  put32(&m[24], qty);
  if (kept) m[28] = kAckKept;
  return m;
}

Msg Model::residual_msg(const Residual& r) const {
  const Order& o = orders_[r.handle];
  if (r.expire) return order_msg(MSG_PURGE, r.handle, o.qty, kPurgeExpiry, o.price);
  Msg m{};
  m[0] = MSG_RESIDUAL;
  m[1] = kChanResidual;
  m[2] = uint8_t(r.code);
  m[3] = uint8_t(o.side | (o.otype << 1) | (r.iceberg ? kResidualIceberg : 0));
  put16(&m[4], uint16_t(o.instrument));
  m[6] = uint8_t(o.session);
  put64(&m[16], o.coid);
  if (r.code == 0) {
    put32(&m[12], o.qty);
    put64(&m[24], uint64_t(o.price));
  } else {
    put32(&m[12], o.disp);
    put32(&m[24], o.qty);
  }
  return m;
}

Msg Model::state_msg(int instrument, int phase, int ext_count, uint64_t end, int kind) const {
  Msg m{};
  m[0] = MSG_STATE;
  m[1] = kChanMarketData;
  m[2] = uint8_t(phase);
  put16(&m[4], uint16_t(instrument));
  put32(&m[12], uint32_t(ext_count));
  if (phase == PH_CALL || phase == PH_EXTENSION) put64(&m[16], end);
  m[kStateKindByte] = uint8_t(kind >= 0 ? kind : instruments_[instrument].auction_kind);
  return m;
}

Msg Model::order_msg(int type, int handle, uint32_t qty, int code, int64_t price) const {
  const Order& o = orders_[handle];
  Msg m{};
  m[0] = uint8_t(type);
  m[1] = uint8_t(o.session);
  m[2] = uint8_t(code);
  m[3] = uint8_t(o.side | (o.otype << 1));
  put16(&m[4], uint16_t(o.instrument));
  put32(&m[12], qty);
  put64(&m[16], o.coid);
  put64(&m[24], uint64_t(price));
  return m;
}

void Model::count_reject(int reason) {
  if (++reject_count_[reason] == 0) irq_raw_ |= 1u << IRQ_COUNTER_WRAP;
  if (reason == RSN_HOLD_FULL) irq_raw_ |= 1u << IRQ_HOLD_OVERFLOW;
  if (reason == RSN_STORE_FULL || reason == RSN_ID_TABLE_FULL || reason == RSN_LEVEL_TABLE_FULL)
    irq_raw_ |= 1u << IRQ_TABLE_FULL;
}

// ---------------------------------------------------------------------------
// Framing, validation and sessions (in arrival order)

Model::Entry Model::decode(const std::vector<Beat>& beats, uint64_t stamp) {
  Entry e;
  e.stamp = stamp;
  uint8_t b[kRecordBytes] = {};
  bool mac = false;
  bool keep_bad = false;
  for (size_t i = 0; i < beats.size(); ++i) {
    if (beats[i].user) mac = true;
    if (beats[i].keep != 0xFF) keep_bad = true;
    // Bytes whose tkeep bit is low read as zero (interface specification, Egress messages)
    uint64_t data = beats[i].data;
    for (int j = 0; j < 8; ++j)
      if (!((beats[i].keep >> j) & 1)) data &= ~(uint64_t(0xFF) << (8 * j));
    if (i < size_t(kRecordBeats)) put64(b + 8 * i, data);
  }
  bool length_bad = beats.size() != size_t(kRecordBeats) || keep_bad;
  bool short_frame = beats.empty() || !(beats[0].keep & 0x02);

  e.kind_raw = b[0];
  int session_raw = b[1];
  e.side_bit = b[2] & 1;
  e.otype_bit = b[3] & 1;
  e.instr_raw = get16(b + 4);
  e.seq = get32(b + 8);
  e.coid = get64(b + 16);
  e.price = int64_t(get64(b + 24));
  e.qty = get32(b + 32);
  e.disp = get32(b + 36);
  e.channel = (short_frame || session_raw >= kSessions) ? kChanMarketData : session_raw;
  e.kind = b[0];
  e.session = session_raw & 0xF;
  e.side = b[2];
  e.otype = b[3];
  e.instrument = e.instr_raw;

  auto reject = [&](int reason) {
    e.pre_reason = reason;
    return e;
  };
  if (mac) return reject(RSN_MAC_ERROR);
  if (length_bad) return reject(RSN_FRAME_LENGTH);
  if (crc32_zlib(b, 60) != get32(b + 60)) return reject(RSN_CRC);
  if (session_raw >= kSessions) return reject(RSN_SESSION_RANGE);
  if (e.kind < KIND_ADD || e.kind > KIND_RESYNC) return reject(RSN_KIND);

  // Session
  Session& s = sessions_[session_raw];
  if (e.kind == KIND_RESYNC) {
    s.expected = e.seq + 1;
    s.quarantined = false;
  } else if (s.quarantined) {
    return reject(RSN_QUARANTINED);
  } else {
    // Above and below are plain unsigned comparisons (interface specification, Sessions)
    if (e.seq > s.expected) {
      s.quarantined = true;
      irq_raw_ |= 1u << IRQ_QUARANTINE;
      return reject(RSN_SEQ_GAP);
    }
    if (e.seq < s.expected) return reject(RSN_SEQ_REPLAY);
    ++s.expected;
  }

  // Fields. Byte 6 is the order class of an add or modify, and reserved otherwise
  bool add_like = e.kind == KIND_ADD || e.kind == KIND_MODIFY;
  bool class_field = params_.auction_kinds && add_like;
  bool reserved = (!class_field && b[kClassByte] != 0) || b[kClassByte + 1] != 0 || get32(b + 12) != 0;
  for (int i = 40; i < 60; ++i) reserved |= b[i] != 0;
  if (class_field) e.order_class = b[kClassByte];
  bool bad_class = e.order_class > CLASS_IO || (e.order_class == CLASS_IO && e.otype == 1);
  if (reserved || (add_like && (e.side > 1 || e.otype > 1)) || bad_class) return reject(RSN_FIELD);
  if (e.kind == KIND_RESYNC) return e;
  if (e.instr_raw >= params_.num_instruments) return reject(RSN_INSTR_RANGE);
  e.has_instrument = true;
  if (add_like && (e.qty == 0 || e.qty > max_quantity_ || e.disp > e.qty)) return reject(RSN_QUANTITY);
  return e;
}

void Model::frame(const std::vector<Beat>& beats, uint64_t stamp) {
  Entry e = decode(beats, stamp);
  e.id = int(entries_.size());
  if (e.has_instrument) instruments_[e.instrument].open_entries.push_back(e.id);
  entries_.push_back(e);
  walk();
}

// ---------------------------------------------------------------------------
// Evaluation at commit

bool Model::holdable_now(const Entry& e) const {
  const Instrument& ins = instruments_[e.instrument];
  return ins.uncross >= 0 || !ins.held.empty();
}

// Take the other outcome of a quantity check that a MAX_QUANTITY write left free
void Model::toggle_quantity(Entry& e) { e.pre_reason = e.pre_reason == RSN_QUANTITY ? RSN_NONE : RSN_QUANTITY; }

Model::Outcome Model::other_quantity_outcome(Entry& e) {
  toggle_quantity(e);
  Outcome o = evaluate(e, false);
  toggle_quantity(e);
  return o;
}

Model::Outcome Model::evaluate(Entry& e, bool apply) {
  return e.is_cmd ? evaluate_command(e, apply) : evaluate_record(e, apply);
}

Model::Outcome Model::evaluate_record(Entry& e, bool apply) {
  Outcome out;
  auto reject = [&](int reason) {
    out.reason = reason;
    out.msg = reject_msg(e, reason);
    if (apply) count_reject(reason);
    return out;
  };
  if (e.pre_reason) return reject(e.pre_reason);
  if (e.kind == KIND_RESYNC) {
    out.msg = ack_msg(e, 0);
    return out;
  }

  Instrument& ins = instruments_[e.instrument];
  bool add_like = e.kind == KIND_ADD || e.kind == KIND_MODIFY;
  int place = PLACE_MARKET;
  int index = 0;
  if (add_like) {
    if (e.otype == 0) {
      int reason = price_check(e.instrument, e.price, &place, &index);
      if (reason) return reject(reason);
      if (place != PLACE_IN_BAND) {
        bool above = index >= kBandTicks;
        place = (above == (e.side == 0)) ? PLACE_THROUGH : PLACE_OUTSIDE;
        index = 0;
      }
    }
    uint32_t lot = ins.config.lot_size;
    if (lot != 0 && (e.qty % lot != 0 || e.disp % lot != 0)) return reject(RSN_LOT_SIZE);
  }

  // Phase check
  if (e.state == ENTRY_WAITING && holdable_now(e)) {
    out.holdable = true;
    return out;
  }
  if (e.state == ENTRY_WAITING && ins.draw_pending) {
    out.blocked = true;
    return out;
  }
  if (ins.phase == PH_CLOSED || ins.phase == PH_CLOSING || ins.phase == PH_HANDED_OFF)
    return reject(RSN_INSTR_STATE);

  // Class checks come between HOLD_FULL and MODIFY_CHANGE, against the kind now
  if (add_like) {
    int reason = class_check(e, place);
    if (reason) return reject(reason);
  }
  if (e.kind == KIND_MODIFY) return evaluate_modify(e, apply, place, index);

  if (e.kind == KIND_ADD) {
    if (oid_find(e.session, e.coid) >= 0) return reject(RSN_DUPLICATE_ID);
    if (orders_live_ >= params_.num_orders) return reject(RSN_STORE_FULL);
    if (!oid_has_room(e.session, e.coid)) return reject(RSN_ID_TABLE_FULL);
    if (place == PLACE_IN_BAND && needs_level(e.instrument, e.side, index, e.order_class) &&
        lvl_free_location(e.instrument, e.side, index) < 0)
      return reject(RSN_LEVEL_TABLE_FULL);
    out.msg = ack_msg(e, e.qty);
    if (apply) {
      add_order(e, place, index);
      ++ins.version;
    }
    return out;
  }

  // Cancel
  int handle = oid_find(e.session, e.coid);
  if (handle < 0 || orders_[handle].instrument != e.instrument) return reject(RSN_UNKNOWN_ID);
  out.msg = ack_msg(e, orders_[handle].qty);
  if (apply) {
    remove_order(handle);
    ++ins.version;
  }
  return out;
}

// CO only in a closing auction, IO not in a volatility auction and only in band
int Model::class_check(const Entry& e, int place) const {
  const Instrument& ins = instruments_[e.instrument];
  if (e.order_class == CLASS_CO && ins.auction_kind != AUCTION_CLOSING) return RSN_CO_AUCTION;
  if (e.order_class == CLASS_IO && ins.auction_kind == AUCTION_VOLATILITY) return RSN_IO_AUCTION;
  if (e.order_class == CLASS_IO && place != PLACE_IN_BAND) return RSN_IO_PLACE;
  return RSN_NONE;
}

Model::Outcome Model::evaluate_modify(Entry& e, bool apply, int place, int index) {
  Outcome out;
  auto reject = [&](int reason) {
    out.reason = reason;
    out.msg = reject_msg(e, reason);
    if (apply) count_reject(reason);
    return out;
  };
  Instrument& ins = instruments_[e.instrument];
  int handle = oid_find(e.session, e.coid);
  if (handle >= 0 && orders_[handle].instrument == e.instrument &&
      (orders_[handle].side != e.side || orders_[handle].otype != e.otype ||
       orders_[handle].order_class != e.order_class))
    return reject(RSN_MODIFY_CHANGE);
  if (handle < 0 || orders_[handle].instrument != e.instrument) return reject(RSN_UNKNOWN_ID);
  const Order& o = orders_[handle];

  // Same price and no more quantity keeps the place
  bool same_price = e.otype == 1 || o.price == e.price;
  bool keep = same_price && e.qty <= o.qty;
  if (!keep && place == PLACE_IN_BAND && needs_level(e.instrument, e.side, index, o.order_class) &&
      lvl_free_location(e.instrument, e.side, index) < 0)
    return reject(RSN_LEVEL_TABLE_FULL);
  out.msg = ack_msg(e, e.qty, keep);
  if (apply) {
    modify_order(handle, e, place, index, keep);
    ++ins.version;
  }
  return out;
}

Model::Outcome Model::evaluate_command(Entry& e, bool apply) {
  Outcome out;
  Instrument& ins = instruments_[e.instrument];
  const Staging& stg = stagings_[e.staging];
  if (e.state == ENTRY_WAITING && holdable_now(e)) {
    out.holdable = true;
    return out;
  }
  if (e.state == ENTRY_WAITING && ins.draw_pending) {
    out.blocked = true;
    return out;
  }
  int result = CMDRES_OK;
  switch (e.cmd_code) {
    case CMD_CONFIGURE:
      if (ins.phase != PH_CLOSED) {
        result = CMDRES_BAD_STATE;
      } else if (apply) {
        ins.config = stg.config;
        ins.configured = true;
        ins.lfsr = stg.config.random_seed ? stg.config.random_seed : 1u;
        ind_.set_interval(e.instrument, stg.config.ind_interval);
      }
      out.silent = true;
      break;
    case CMD_OPEN:
      if (ins.phase == PH_CLOSED) {
        int reason;
        int64_t global = 0;
        if (!ins.configured || !price_to_tick(e.instrument, stg.ref_price, &reason, &global)) {
          result = CMDRES_BAD_CONFIG;
          out.silent = true;
        } else {
          out.msg = state_msg(e.instrument, PH_CALL, 0, stg.end, stg.auction_kind);
          if (apply) {
            ins.band_base = global - kRefIndex;
            ins.ref_price = stg.ref_price;
            ins.collar_low = ins.config.collar_low;
            ins.collar_high = ins.config.collar_high;
          }
        }
      } else if (ins.phase == PH_HANDED_OFF) {
        out.msg = state_msg(e.instrument, PH_CALL, 0, stg.end, stg.auction_kind);
      } else {
        result = CMDRES_BAD_STATE;
        out.silent = true;
        // Near an end the same OPEN may instead follow the hand-off and reopen
        if (apply && e.free_cmd && (ins.phase == PH_CALL || ins.phase == PH_EXTENSION)) {
          ins.alt_open = e.id;
          ins.alt_config_error = (irq_raw_ >> IRQ_CONFIG_ERROR) & 1u;
        }
      }
      if (apply && result == CMDRES_OK) {
        ins.phase = PH_CALL;
        ins.ext_count = 0;
        ins.end = stg.end;
        ins.auction_kind = stg.auction_kind;
        ins.draw_armed = ins.config.random_window != 0;
      }
      break;
    case CMD_CLOSE:
      if (ins.phase == PH_CLOSED) {
        result = CMDRES_BAD_STATE;
        out.silent = true;
      } else {
        out.msg = state_msg(e.instrument, PH_CLOSING, ins.ext_count, 0);
        if (apply) {
          ins.phase = PH_CLOSING;
          ins.draw_armed = false;
          start_purge(e.instrument, e.id);
        }
      }
      break;
    default: break;
  }
  if (apply && !(e.cmd_code == CMD_CLOSE && result == CMDRES_OK)) {
    e.cmd_result = result;
    cmd_status_ = uint32_t(result) | (uint32_t(e.instrument) << 8) | (1u << 16);
    irq_raw_ |= 1u << IRQ_COMMAND_DONE;
    if (result != CMDRES_OK) irq_raw_ |= 1u << IRQ_CONFIG_ERROR;
  }
  return out;
}

// ---------------------------------------------------------------------------
// Auction

Model::Decision Model::decide(int instrument) const {
  const Instrument& ins = instruments_[instrument];
  const BookSide& buy = ins.side[0];
  const BookSide& sell = ins.side[1];
  auto queue_total = [&](const std::deque<int>& q) {
    uint64_t total = 0;
    for (int h : q) total += orders_[h].qty;
    return total;
  };
  uint64_t buy_fixed = queue_total(buy.market) + queue_total(buy.through);
  uint64_t sell_fixed = queue_total(sell.market) + queue_total(sell.through);

  std::set<int> indices;
  indices.insert(kRefIndex);
  for (auto& kv : buy.levels) indices.insert(kv.first);
  for (auto& kv : sell.levels) indices.insert(kv.first);
  std::vector<int> cand(indices.begin(), indices.end());
  size_t n = cand.size();
  std::vector<uint64_t> demand(n), supply(n);
  uint64_t run = sell_fixed;
  for (size_t k = 0; k < n; ++k) {
    auto it = sell.levels.find(cand[k]);
    if (it != sell.levels.end()) run += it->second.qty;
    supply[k] = run;
  }
  const uint64_t total_supply = run;
  run = buy_fixed;
  for (size_t k = n; k-- > 0;) {
    auto it = buy.levels.find(cand[k]);
    if (it != buy.levels.end()) run += it->second.qty;
    demand[k] = run;
  }
  const uint64_t total_demand = run;

  // Highest volume, then lowest absolute surplus
  uint64_t best_volume = 0;
  for (size_t k = 0; k < n; ++k) best_volume = std::max(best_volume, std::min(demand[k], supply[k]));
  Decision d;
  bool crossed = best_volume != 0;
  if (crossed) {
    uint64_t best_abs = UINT64_MAX;
    for (size_t k = 0; k < n; ++k) {
      if (std::min(demand[k], supply[k]) != best_volume) continue;
      int64_t s = int64_t(demand[k]) - int64_t(supply[k]);
      best_abs = std::min(best_abs, uint64_t(s < 0 ? -s : s));
    }
    std::vector<size_t> rest;
    bool all_pos = true;
    bool all_neg = true;
    for (size_t k = 0; k < n; ++k) {
      if (std::min(demand[k], supply[k]) != best_volume) continue;
      int64_t s = int64_t(demand[k]) - int64_t(supply[k]);
      if (uint64_t(s < 0 ? -s : s) != best_abs) continue;
      rest.push_back(k);
      if (s <= 0) all_pos = false;
      if (s >= 0) all_neg = false;
    }

    // Market pressure, then the reference
    size_t pick = rest.front();
    if (all_pos) {
      pick = rest.back();
    } else if (all_neg) {
      pick = rest.front();
    } else {
      int best_distance = 1 << 30;
      for (size_t k : rest) {
        int distance = std::abs(cand[k] - kRefIndex);
        if (distance < best_distance || (distance == best_distance && cand[k] > kRefIndex)) {
          best_distance = distance;
          pick = k;
        }
      }
    }
    d.index = cand[pick];
    d.volume = best_volume;
    d.surplus = int64_t(demand[pick]) - int64_t(supply[pick]);
  }

  // Breach beyond the band: the in-band winner's surplus side, or an empty opposite side
  bool high = crossed && d.surplus > 0 && !buy.through.empty() && buy_fixed >= total_supply;
  bool low = crossed && d.surplus < 0 && !sell.through.empty() && sell_fixed >= total_demand;
  if (total_supply == 0 && (!buy.market.empty() || !buy.through.empty()) && !sell.outside.empty()) high = true;
  if (total_demand == 0 && (!sell.market.empty() || !sell.through.empty()) && !buy.outside.empty()) low = true;
  d.remaining = d.surplus;
  if (high || low) {
    d.beyond = true;
    d.high = high;
    d.index = high ? kBandTicks - 1 : 0;
    d.volume = high ? total_supply : total_demand;
    d.price = 0;
    d.outcome = (ins.ext_count < ins.config.ext_max) ? 2 : 3;
    return d;
  }

  if (!crossed) {
    d.outcome = 1;
    d.index = kRefIndex;
    d.price = ins.ref_price;
    return d;
  }
  if (d.index == kRefIndex) {
    d.price = ins.ref_price;
  } else {
    auto it = buy.levels.find(d.index);
    d.price = (it != buy.levels.end()) ? it->second.price : sell.levels.at(d.index).price;
  }
  d.high = d.index > ins.collar_high;
  if (d.index < ins.collar_low || d.index > ins.collar_high)
    d.outcome = (ins.ext_count < ins.config.ext_max) ? 2 : 3;
  else
    d.outcome = 0;
  io_figures(instrument, &d);
  return d;
}

// IO sums at the equilibrium, and the extra volume that IO orders opposite the
// surplus add to it
void Model::io_figures(int instrument, Decision* d) const {
  const Instrument& ins = instruments_[instrument];
  d->io_demand = 0;
  d->io_supply = 0;
  for (auto& kv : ins.side[0].io_levels)
    if (kv.first >= d->index) d->io_demand += kv.second.qty;
  for (auto& kv : ins.side[1].io_levels)
    if (kv.first <= d->index) d->io_supply += kv.second.qty;
  d->extra = 0;
  if (d->surplus > 0) d->extra = std::min(uint64_t(d->surplus), d->io_supply);
  if (d->surplus < 0) d->extra = std::min(uint64_t(-d->surplus), d->io_demand);
  d->remaining = d->surplus > 0 ? d->surplus - int64_t(d->extra) : d->surplus + int64_t(d->extra);
}

uint32_t Model::lfsr_step(uint32_t value) { return (value >> 1) ^ ((value & 1u) ? kLfsrMask : 0u); }

uint64_t Model::draw_offset(uint32_t lfsr, uint64_t window) {
  unsigned __int128 product = (unsigned __int128)lfsr * (unsigned __int128)window;
  return uint64_t(product >> 32);
}

Msg Model::first_end_msg(int instrument) const {
  const Instrument& ins = instruments_[instrument];
  if (ins.draw_armed)
    return state_msg(instrument, ins.phase, ins.ext_count, ins.end + draw_offset(ins.lfsr, ins.config.random_window));
  Decision d = decide(instrument);
  Msg m{};
  m[1] = kChanMarketData;
  put16(&m[4], uint16_t(instrument));
  if (d.outcome == 2) {
    int low = ins.collar_low;
    int hi = ins.collar_high;
    if (d.high)
      hi = std::min(hi + ins.config.ext_step, kBandTicks - 1);
    else
      low = std::max(low - ins.config.ext_step, 0);
    m[0] = MSG_EXTENSION;
    m[2] = uint8_t((d.high ? 1 : 0) | (d.beyond ? 2 : 0));
    put32(&m[12], uint32_t(ins.ext_count + 1));
    put64(&m[16], uint64_t(low) | (uint64_t(hi) << 16) | (uint64_t(d.index) << 32));
    put64(&m[24], uint64_t(d.price));
  } else {
    int flags = 0;
    if (d.outcome == 1) flags |= 1 << 0;
    if (!d.beyond && d.index == kRefIndex) flags |= 1 << 1;
    if (d.outcome == 3) flags |= 1 << 2;
    if (d.beyond) flags |= 1 << 3;
    m[0] = MSG_AUCTION;
    m[2] = uint8_t(flags);
    put32(&m[12], uint32_t(d.index));
    put64(&m[16], d.outcome == 0 ? d.traded() : d.volume);
    put64(&m[24], uint64_t(d.price));
  }
  return m;
}

void Model::start_uncross(int instrument) {
  Instrument& ins = instruments_[instrument];
  UncrossJob job;
  job.instrument = instrument;
  job.decision = decide(instrument);
  job.first = first_end_msg(instrument);
  const Decision& d = job.decision;
  job.new_phase = d.outcome == 2 ? PH_EXTENSION : PH_HANDED_OFF;
  if (d.outcome == 0) allocate(instrument, &job);
  // An end that the time of day passed in this step was not yet marked reached, so
  // mark it here rather than take the cycle its end was set. A CMD write's time is
  // one step ahead of this cycle's time of day, and the block first sees it in the
  // next cycle, so an end passed only by that time is reached there
  if (ins.reach_end == ins.end && !ins.reached && ins.end <= now_) {
    ins.reached = true;
    ins.reach_cycle = ins.end <= step_now_ ? cycle_ : cycle_ + 1;
  }
  // Start window: the end fires at the earliest after the cycle that reached it, and
  // at the latest once the last message that it waited for was seen. Take the early
  // side from the kept steps, because an end drawn in this step still has the
  // scheduled end's reach cycle
  uint64_t reached_at = 0;
  if (reach_cycle_of(ins.end, &reached_at))
    job.early = reached_at + 1;
  else
    job.early = ins.reach_known ? ins.reach_cycle + 1 : 0;
  job.late = std::max(ins.reach_cycle + 1, ins.event_cycle);
  job.end = ins.end;

  // Collect the firing cycles of other uncrosses that may wait beside this one when
  // its end fires. An end whose window is one cycle is keyed by that cycle, and any
  // other end by its own number, so the count never falls below the block's
  const uint64_t job_key = fire_key(job, int(uncrosses_.size()));
  for (const Instrument& other : instruments_) {
    if (other.uncross < 0) continue;
    UncrossJob& waiting = uncrosses_[other.uncross];
    if (waiting.started) continue;
    const uint64_t waiting_key = fire_key(waiting, other.uncross);
    if (waiting_key == job_key) continue;
    job.crowd.insert(waiting_key);
    if (job.early <= std::max(waiting.late, records_passed(waiting.end))) waiting.crowd.insert(job_key);
  }
  ins.phase = PH_UNCROSS;
  ins.uncross = int(uncrosses_.size());
  uncrosses_.push_back(job);
}

// Fills of a trade. Each side fills V in rank order from its regular and CO orders,
// and the side opposite the surplus, whose eligible ones total v0, then fills the
// extra volume from its IO levels, from the best price towards the equilibrium
void Model::allocate(int instrument, UncrossJob* job) const {
  const Instrument& ins = instruments_[instrument];
  const Decision& d = job->decision;
  job->trade_price = d.price;
  const int opposite = d.surplus > 0 ? 1 : (d.surplus < 0 ? 0 : -1);
  for (int s = 0; s < 2; ++s) {
    const BookSide& bs = ins.side[s];
    uint64_t left = d.traded();
    auto take = [&](int h) {
      if (left == 0) return;
      uint32_t q = uint32_t(std::min<uint64_t>(left, orders_[h].qty));
      job->fills[s].push_back(Fill{h, q, q == orders_[h].qty});
      left -= q;
    };
    auto walk_levels = [&](const std::map<int, Level>& levels) {
      if (s == 0) {
        for (auto it = levels.rbegin(); it != levels.rend() && it->first >= d.index; ++it)
          for (int h : it->second.queue) take(h);
      } else {
        for (auto it = levels.begin(); it != levels.end() && it->first <= d.index; ++it)
          for (int h : it->second.queue) take(h);
      }
    };
    for (int h : bs.market) take(h);
    for (int h : bs.through) take(h);
    walk_levels(bs.levels);
    if (s == opposite) walk_levels(bs.io_levels);
    if (left != 0) std::fprintf(stderr, "model: side %d of instrument %d left %llu unallocated\n", s, instrument,
                                (unsigned long long)left);
  }
}

// The residual book in export order: buy side first, each side in rank order, outside last
void Model::build_export(UncrossJob& job) {
  job.export_built = true;
  const Instrument& ins = instruments_[job.instrument];
  for (int s = 0; s < 2; ++s) {
    const BookSide& bs = ins.side[s];
    std::vector<int> handles(bs.market.begin(), bs.market.end());
    handles.insert(handles.end(), bs.through.begin(), bs.through.end());
    for (const auto* levels : {&bs.levels, &bs.io_levels}) {
      if (s == 0) {
        for (auto it = levels->rbegin(); it != levels->rend(); ++it)
          handles.insert(handles.end(), it->second.queue.begin(), it->second.queue.end());
      } else {
        for (auto it = levels->begin(); it != levels->end(); ++it)
          handles.insert(handles.end(), it->second.queue.begin(), it->second.queue.end());
      }
    }
    handles.insert(handles.end(), bs.outside.begin(), bs.outside.end());

    // CO and IO orders expire with one message each, icebergs included
    for (int h : handles) {
      const Order& o = orders_[h];
      if (o.order_class != CLASS_REGULAR) {
        job.exports.push_back(Residual{h, 0, false, true});
        continue;
      }
      bool iceberg = o.disp != 0 && o.disp < o.qty;
      job.exports.push_back(Residual{h, 0, iceberg, false});
      if (iceberg) job.exports.push_back(Residual{h, 1, true, false});
    }
  }
}

void Model::finish_uncross(int instrument) {
  Instrument& ins = instruments_[instrument];
  UncrossJob& job = uncrosses_[ins.uncross];
  if (job.new_phase == PH_EXTENSION) {
    uint64_t packed = msg_u64(job.first, 16);
    ins.collar_low = int(packed & kCollarMask);
    ins.collar_high = int((packed >> 16) & kCollarMask);
    ins.ext_count += 1;
    ins.end += ins.config.ext_duration;
    ins.alt_open = -1;
  }
  ins.phase = job.new_phase;
  leave_closing(ins.uncross);
  ins.uncross = -1;
  ins.had_final = true;
  ins.last_final_cycle = cycle_;
  ins.event_cycle = cycle_;
  ++uncrosses_done_;
}

void Model::start_purge(int instrument, int command) {
  Instrument& ins = instruments_[instrument];
  PurgeJob job;
  job.instrument = instrument;
  job.command = command;
  for (int s = 0; s < 2; ++s) {
    const BookSide& bs = ins.side[s];
    for (int h : bs.market) job.handles.push_back(h);
    for (int h : bs.through) job.handles.push_back(h);
    for (int h : bs.outside) job.handles.push_back(h);
    for (auto& kv : bs.levels)
      for (int h : kv.second.queue) job.handles.push_back(h);
    for (auto& kv : bs.io_levels)
      for (int h : kv.second.queue) job.handles.push_back(h);
  }
  job.closing_index = messages_matched_;
  ins.purge = int(purges_.size());
  purges_.push_back(job);
}

// Cycle by which every record stamped below an end has passed the phase check, as
// the latest of their messages, or UINT64_MAX while one of them has not been seen.
// Records of every instrument count, because an end waits for all of them
uint64_t Model::records_passed(uint64_t end) {
  while (resolved_prefix_ < entries_.size() && entries_[resolved_prefix_].state == ENTRY_DONE) {
    const Entry& e = entries_[resolved_prefix_];
    uint64_t last = prefix_done_.empty() ? 0 : prefix_done_.back();
    prefix_done_.push_back(e.is_cmd ? last : std::max(last, e.done_cycle));
    ++resolved_prefix_;
  }
  auto below = std::partition_point(entries_.begin(), entries_.begin() + long(resolved_prefix_),
                                    [end](const Entry& e) { return e.stamp < end; });
  size_t count = size_t(below - entries_.begin());
  if (count == resolved_prefix_ && resolved_prefix_ < entries_.size() && entries_[resolved_prefix_].stamp < end)
    return UINT64_MAX;
  return count ? prefix_done_[count - 1] : 0;
}

// Latest cycle in which an end can have fired
uint64_t Model::latest_start(const UncrossJob& job) {
  return std::max(job.late, records_passed(job.end));
}

// Firing cycle of an end whose window is one cycle, otherwise a key of its own
uint64_t Model::fire_key(const UncrossJob& job, int index) {
  const uint64_t latest = latest_start(job);
  return latest == job.early ? job.early : (uint64_t(1) << 63) | uint64_t(index);
}

// Whether one uncross certainly started before another. Ends that fire in one cycle
// start in ascending instrument order
bool Model::starts_before(const UncrossJob& first, const UncrossJob& second) {
  uint64_t late = latest_start(first);
  if (late == UINT64_MAX) return false;
  return late < second.early || (late == second.early && first.instrument < second.instrument);
}

// Auction results come in start order, and at most the waiting decisions and the
// one in the scan unit are published ahead of their allocation. An end that fires
// while ends of kEndGenerations other cycles wait joins the latest of them, so it is
// not held behind an end of an earlier cycle once that many may have waited
bool Model::result_allowed(int job) {
  const UncrossJob& self = uncrosses_[job];
  for (const Instrument& other : instruments_) {
    if (other.uncross < 0 || other.uncross == job) continue;
    const UncrossJob& earlier = uncrosses_[other.uncross];
    if (earlier.started || !starts_before(earlier, self)) continue;
    if (int(self.crowd.size()) >= kEndGenerations && latest_start(earlier) < self.early) continue;
    return false;
  }
  int waiting = int(alloc_queue_.size());
  if (waiting && uncrosses_[alloc_queue_.front()].worked) --waiting;
  return waiting < kDecidedWaiting + 1;
}

// Reports and export follow every earlier uncross and never run during a purge's
// cancels
bool Model::work_allowed(int job) const {
  return active_purge_ < 0 && !alloc_queue_.empty() && alloc_queue_.front() == job;
}

// A purge runs alone, and starts only when no uncross that was decided before it
// could start waits for its allocation
bool Model::purge_allowed(const PurgeJob& job) const {
  if (job.started) return true;
  if (active_purge_ >= 0) return false;
  if (!alloc_queue_.empty() && uncrosses_[alloc_queue_.front()].worked) return false;
  uint64_t mark = std::max(job.closing_index, last_finish_index_);
  for (int id : alloc_queue_)
    if (uncrosses_[id].result_index < mark) return false;
  return true;
}

// A purge with nothing to cancel sends only its closed message, and the ports do not
// show when the allocation took it. Its closed message waits only for the work of the
// uncrosses decided before the close, which runs before the purge
bool Model::empty_purge_allowed(const PurgeJob& job) const {
  for (int id : alloc_queue_)
    if (uncrosses_[id].result_index < job.closing_index) return false;
  return true;
}

bool Model::in_closing(int tag) const { return std::find(closing_.begin(), closing_.end(), tag) != closing_.end(); }

void Model::leave_closing(int tag) {
  auto it = std::find(closing_.begin(), closing_.end(), tag);
  if (it != closing_.end()) closing_.erase(it);
}

// Move the uncross at the head of the allocation queue to the closing list once its
// last report and export message was seen. One with no report or export leaves as
// soon as it may start, and marks no finish because the ports do not show when the
// allocation took it
void Model::settle_jobs() {
  while (!alloc_queue_.empty() && work_allowed(alloc_queue_.front())) {
    int id = alloc_queue_.front();
    UncrossJob& job = uncrosses_[id];
    if (job.next[0] < job.fills[0].size() || job.next[1] < job.fills[1].size()) return;
    if (job.new_phase == PH_HANDED_OFF && !job.export_built) build_export(job);
    if (job.next_export < job.exports.size()) return;
    alloc_queue_.pop_front();
    closing_.push_back(id);
    if (job.worked) last_finish_index_ = job.last_work_index;
  }
}

// ---------------------------------------------------------------------------
// Scoreboard

int Model::count_held_records() const {
  int count = 0;
  for (const Instrument& ins : instruments_)
    for (int id : ins.held)
      if (!entries_[id].is_cmd) ++count;
  return count;
}

int Model::held_now() const { return count_held_records(); }

bool Model::work_running() const { return !alloc_queue_.empty() && uncrosses_[alloc_queue_.front()].worked; }

// Whether the instrument's end can fire now. A command near the end that comes first
// lets it fire only when the block shows it did (free_ahead)
bool Model::end_reached(int instrument, bool* free_ahead) {
  Instrument& ins = instruments_[instrument];
  *free_ahead = false;
  if (ins.phase != PH_CALL && ins.phase != PH_EXTENSION) return false;
  if (ins.uncross >= 0 || ins.draw_pending || ins.end > now_) return false;
  while (!ins.open_entries.empty() && entries_[ins.open_entries.front()].state == ENTRY_DONE)
    ins.open_entries.pop_front();
  for (int id : ins.open_entries) {
    const Entry& e = entries_[id];
    if (e.state == ENTRY_DONE) continue;
    if (e.free_cmd && !*free_ahead) {
      *free_ahead = true;
      continue;
    }
    if (e.stamp < ins.end) return false;
    break;
  }
  return true;
}

bool Model::try_fire(int instrument) {
  bool free_ahead = false;
  if (!end_reached(instrument, &free_ahead) || free_ahead) return false;
  fire(instrument);
  return true;
}

void Model::fire(int instrument) {
  Instrument& ins = instruments_[instrument];
  if (ins.draw_armed) {
    uint64_t drawn = ins.end + draw_offset(ins.lfsr, ins.config.random_window);
    ins.draw_msg = first_end_msg(instrument);
    ins.lfsr = lfsr_step(ins.lfsr);
    ins.end = drawn;
    ins.draw_armed = false;
    ins.draw_pending = true;
    ++draws_made_;
    return;
  }
  start_uncross(instrument);
}

void Model::fire_ready() {
  for (int i = 0; i < params_.num_instruments; ++i) try_fire(i);
}

void Model::resolve(Entry& e) {
  e.state = ENTRY_DONE;
  e.done_cycle = cycle_;
  if (e.has_instrument || e.is_cmd) instruments_[e.instrument].event_cycle = cycle_;
}

void Model::close_window_before(int entry_id) {
  std::vector<int> keep;
  for (int id : window_) {
    if (id < entry_id)
      entries_[id].state = ENTRY_HELD;
    else if (id != entry_id)
      keep.push_back(id);
  }
  window_.swap(keep);
}

void Model::drop_held(int instrument, int entry_id) {
  auto& held = instruments_[instrument].held;
  auto it = std::find(held.begin(), held.end(), entry_id);
  if (it != held.end()) held.erase(it);
}

void Model::walk() {
  while (true) {
    fire_ready();

    // Apply silent replays at the front of hold lists
    bool progressed = false;
    for (int i = 0; i < params_.num_instruments; ++i) {
      Instrument& ins = instruments_[i];
      if (ins.uncross >= 0 || ins.held.empty()) continue;
      Entry& f = entries_[ins.held.front()];
      if (!f.is_cmd) continue;
      Outcome o = evaluate(f, false);
      if (!o.silent) continue;
      drop_alternative(f);
      evaluate(f, true);
      ins.held.pop_front();
      close_window_before(f.id);
      resolve(f);
      progressed = true;
    }
    if (progressed) continue;

    if (head_ >= entries_.size()) return;
    Entry& e = entries_[head_];
    if (e.state == ENTRY_DONE) {
      ++head_;
      continue;
    }
    if (e.has_instrument || e.is_cmd) try_fire(e.instrument);

    // A record that passes the free quantity check and is held joins the window,
    // from which its QUANTITY reject stays possible
    if (e.quantity_free && e.pre_reason == RSN_QUANTITY && other_quantity_outcome(e).holdable) toggle_quantity(e);
    Outcome o = evaluate(e, false);
    if (o.blocked) return;
    if (o.holdable) {
      e.hold_bound = count_held_records();
      e.state = ENTRY_WINDOW;
      instruments_[e.instrument].held.push_back(e.id);
      window_.push_back(e.id);
      ++head_;
      continue;
    }
    if (o.silent) {
      evaluate(e, true);
      resolve(e);
      ++head_;
      continue;
    }
    return;
  }
}

std::vector<Model::Candidate> Model::candidates() {
  settle_jobs();
  std::vector<Candidate> out;
  if (head_ < entries_.size()) {
    Entry& e = entries_[head_];
    Outcome o = evaluate(e, false);
    if (!o.holdable && !o.silent && !o.blocked) {
      Candidate c;
      c.source = 0;
      c.entry = e.id;
      c.msg = o.msg;
      out.push_back(c);
    }
    if (e.quantity_free) {
      Outcome other = other_quantity_outcome(e);
      if (!other.holdable && !other.silent && !other.blocked) {
        Candidate c;
        c.source = 0;
        c.entry = e.id;
        c.other_quantity = true;
        c.msg = other.msg;
        out.push_back(c);
      }
    }

    // A later record of another instrument shows that a command near an end was held
    bool free_ahead = false;
    if (e.free_cmd && !instruments_[e.instrument].draw_armed && end_reached(e.instrument, &free_ahead) &&
        free_ahead) {
      for (size_t j = head_ + 1; j < entries_.size(); ++j) {
        Entry& next = entries_[j];
        if (next.state != ENTRY_WAITING) continue;
        if ((next.has_instrument || next.is_cmd) && next.instrument == e.instrument) break;
        Outcome later = evaluate(next, false);
        if (!later.holdable && !later.silent && !later.blocked) {
          Candidate c;
          c.source = 8;
          c.entry = next.id;
          c.instrument = e.instrument;
          c.msg = later.msg;
          out.push_back(c);
        }
        break;
      }
    }
  }
  for (int id : window_) {
    Entry& e = entries_[id];
    if (e.quantity_free && e.pre_reason == RSN_NONE) {
      Candidate c;
      c.source = 1;
      c.entry = id;
      c.other_quantity = true;
      c.msg = reject_msg(e, RSN_QUANTITY);
      out.push_back(c);
    }
    if (e.is_cmd || e.hold_bound < params_.hold_depth) continue;
    Candidate c;
    c.source = 1;
    c.entry = id;
    c.msg = reject_msg(e, RSN_HOLD_FULL);
    out.push_back(c);
  }
  for (int i = 0; i < params_.num_instruments; ++i) {
    Instrument& ins = instruments_[i];
    if (ins.uncross < 0 && !ins.held.empty()) {
      Entry& f = entries_[ins.held.front()];
      int saved = f.state;
      f.state = ENTRY_HELD;
      Outcome o = evaluate(f, false);
      Outcome other;
      other.silent = true;
      if (f.quantity_free) other = other_quantity_outcome(f);
      f.state = saved;
      if (!o.silent) {
        Candidate c;
        c.source = 2;
        c.entry = f.id;
        c.instrument = i;
        c.msg = o.msg;
        out.push_back(c);
      }
      if (!other.silent) {
        Candidate c;
        c.source = 2;
        c.entry = f.id;
        c.instrument = i;
        c.other_quantity = true;
        c.msg = other.msg;
        out.push_back(c);
      }
    }
    if (ins.uncross >= 0) {
      UncrossJob& job = uncrosses_[ins.uncross];
      Candidate c;
      c.source = 3;
      c.instrument = i;
      if (!job.started) {
        c.step = 0;
        c.msg = job.first;
        if (result_allowed(ins.uncross)) out.push_back(c);
      } else if (in_closing(ins.uncross)) {
        // A state message may come once its own job's work is seen, in any order with other jobs
        c.step = 3;
        int count = ins.ext_count + (job.new_phase == PH_EXTENSION ? 1 : 0);
        uint64_t end = ins.end + (job.new_phase == PH_EXTENSION ? ins.config.ext_duration : 0);
        c.msg = state_msg(i, job.new_phase, count, end);
        out.push_back(c);
      } else if (work_allowed(ins.uncross)) {
        bool any = false;
        for (int s = 0; s < 2; ++s) {
          if (job.next[s] < job.fills[s].size()) {
            const Fill& f = job.fills[s][job.next[s]];
            c.step = 1 + s;
            c.msg = order_msg(MSG_EXEC, f.handle, f.qty, f.complete ? 1 : 0, job.trade_price);
            out.push_back(c);
            any = true;
          }
        }
        if (!any && job.new_phase == PH_HANDED_OFF && !job.export_built) build_export(job);
        if (!any && job.next_export < job.exports.size()) {
          c.step = 4;
          c.msg = residual_msg(job.exports[job.next_export]);
          out.push_back(c);
        }
      }
    }
    if (ins.draw_pending) {
      Candidate c;
      c.source = 5;
      c.instrument = i;
      c.msg = ins.draw_msg;
      out.push_back(c);
    }
    bool free_ahead = false;
    if (end_reached(i, &free_ahead) && free_ahead) {
      Candidate c;
      c.source = 6;
      c.instrument = i;
      c.msg = first_end_msg(i);
      out.push_back(c);
    }
    if (ins.alt_open >= 0 && ins.uncross < 0 && ins.phase == PH_HANDED_OFF &&
        (ins.held.empty() || ins.held.front() > ins.alt_open)) {
      const Entry& open = entries_[ins.alt_open];
      Candidate c;
      c.source = 7;
      c.instrument = i;
      c.entry = open.id;
      c.msg = state_msg(i, PH_CALL, 0, stagings_[open.staging].end, stagings_[open.staging].auction_kind);
      out.push_back(c);
    }
    if (ins.purge >= 0 && purges_[ins.purge].handles.empty()) {
      Candidate c;
      c.source = 4;
      c.instrument = i;
      c.step = 1;
      c.msg = state_msg(i, PH_CLOSED, ins.ext_count, 0);
      if (empty_purge_allowed(purges_[ins.purge])) out.push_back(c);
    } else if (ins.purge >= 0 && purge_allowed(purges_[ins.purge])) {
      PurgeJob& job = purges_[ins.purge];
      Candidate c;
      c.source = 4;
      c.instrument = i;
      if (job.next < job.handles.size()) {
        int h = job.handles[job.next];
        c.step = 0;
        c.msg = order_msg(MSG_PURGE, h, orders_[h].qty, 0, orders_[h].price);
        out.push_back(c);
      } else {
        // The closed message follows its own cancels, in any order with other jobs' state messages
        c.step = 1;
        c.msg = state_msg(i, PH_CLOSED, ins.ext_count, 0);
        out.push_back(c);
      }
    }
  }
  return out;
}

void Model::apply(const Candidate& c) {
  switch (c.source) {
    case 0: {
      Entry& e = entries_[c.entry];
      if (c.other_quantity) toggle_quantity(e);
      drop_alternative(e);
      e.free_cmd = false;
      evaluate(e, true);
      resolve(e);
      for (int id : window_) entries_[id].state = ENTRY_HELD;
      window_.clear();
      ++head_;
      break;
    }
    case 1: {
      Entry& e = entries_[c.entry];
      if (c.other_quantity) {
        toggle_quantity(e);
        evaluate(e, true);
      } else {
        count_reject(RSN_HOLD_FULL);
        ++hold_full_seen_;
      }
      drop_held(e.instrument, e.id);
      close_window_before(e.id);
      resolve(e);
      break;
    }
    case 2: {
      Entry& e = entries_[c.entry];
      if (c.other_quantity) toggle_quantity(e);
      drop_alternative(e);
      instruments_[c.instrument].held.pop_front();
      close_window_before(e.id);
      e.state = ENTRY_HELD;
      evaluate(e, true);
      resolve(e);
      break;
    }
    case 3: {
      Instrument& ins = instruments_[c.instrument];
      UncrossJob& job = uncrosses_[ins.uncross];
      if (c.step == 0) {
        job.started = true;
        job.crowd.clear();
        job.result_index = messages_matched_;
        alloc_queue_.push_back(ins.uncross);
      } else if (c.step == 1 || c.step == 2) {
        job.worked = true;
        job.last_work_index = messages_matched_;
        int s = c.step - 1;
        const Fill& f = job.fills[s][job.next[s]++];
        reduce_order(f.handle, f.qty);
        ++ins.version;
      } else if (c.step == 4) {
        job.worked = true;
        job.last_work_index = messages_matched_;
        const Residual& r = job.exports[job.next_export++];
        // An iceberg's first message leaves the order in place for its second
        if (r.code == 1 || !r.iceberg) {
          remove_order(r.handle);
          ++ins.version;
        }
      } else {
        finish_uncross(c.instrument);
      }
      break;
    }
    case 4: {
      Instrument& ins = instruments_[c.instrument];
      PurgeJob& job = purges_[ins.purge];
      job.started = true;
      if (c.step == 0) {
        active_purge_ = c.instrument;
        remove_order(job.handles[job.next++]);
        ++ins.version;
        // The last cancel ends the purge's work, and its closed message may trail
        // the next job's messages
        if (job.next == job.handles.size()) {
          active_purge_ = -1;
          closing_.push_back(purge_tag(ins.purge));
          last_finish_index_ = messages_matched_;
        }
      } else {
        leave_closing(purge_tag(ins.purge));
        ins.phase = PH_CLOSED;
        ins.purge = -1;
        ins.event_cycle = cycle_;
        Entry& cmd = entries_[job.command];
        cmd.cmd_result = CMDRES_OK;
        cmd_status_ = uint32_t(CMDRES_OK) | (uint32_t(c.instrument) << 8) | (1u << 16);
        irq_raw_ |= 1u << IRQ_COMMAND_DONE;
      }
      break;
    }
    case 5: {
      Instrument& ins = instruments_[c.instrument];
      ins.draw_pending = false;
      ins.event_cycle = cycle_;
      ++draws_matched_;
      ind_.draw(c.instrument);
      break;
    }
    case 6: {
      // The end fired ahead of the command near it, which now follows the end
      Instrument& ins = instruments_[c.instrument];
      fire(c.instrument);
      for (int id : ins.open_entries) {
        Entry& e = entries_[id];
        if (e.state == ENTRY_DONE || !e.free_cmd) continue;
        ++free_commands_after_;
        e.free_cmd = ins.draw_pending && e.stamp + kCommandLead > ins.end;
        break;
      }
      if (ins.draw_pending) {
        ins.draw_pending = false;
        ++draws_matched_;
        ind_.draw(c.instrument);
      } else {
        // The start window of an end that a command near it hid is not checked
        UncrossJob& job = uncrosses_[ins.uncross];
        job.started = true;
        job.crowd.clear();
        job.result_index = messages_matched_;
        alloc_queue_.push_back(ins.uncross);
      }
      break;
    }
    case 8: {
      // The end fired first: start its uncross, hold the command, then take the record
      fire(c.instrument);
      Entry& cmd = entries_[head_];
      cmd.free_cmd = false;
      ++free_commands_after_;
      walk();
      Entry& e = entries_[c.entry];
      if (size_t(c.entry) == head_) {
        evaluate(e, true);
        resolve(e);
        for (int id : window_) entries_[id].state = ENTRY_HELD;
        window_.clear();
        ++head_;
      }
      break;
    }
    case 7: {
      // The OPEN followed the hand-off instead and reopens the call
      Instrument& ins = instruments_[c.instrument];
      Entry& e = entries_[c.entry];
      const Staging& stg = stagings_[e.staging];
      ins.alt_open = -1;
      ins.phase = PH_CALL;
      ins.ext_count = 0;
      ins.end = stg.end;
      ins.auction_kind = stg.auction_kind;
      ins.draw_armed = ins.config.random_window != 0;
      ins.event_cycle = cycle_;
      e.cmd_result = CMDRES_OK;
      cmd_status_ = uint32_t(CMDRES_OK) | (uint32_t(c.instrument) << 8) | (1u << 16);
      if (!ins.alt_config_error) irq_raw_ &= ~(1u << IRQ_CONFIG_ERROR);
      ++free_commands_after_;
      break;
    }
    default: break;
  }
}

void Model::drop_alternative(const Entry& e) {
  if (!e.has_instrument && !e.is_cmd) return;
  Instrument& ins = instruments_[e.instrument];
  if (ins.alt_open >= 0 && e.id > ins.alt_open) ins.alt_open = -1;
}

bool Model::match(const Msg& msg, std::string* error) {
  if (msg[0] == MSG_INDICATIVE) return ind_match(msg, error);
  walk();
  int channel = msg[1];
  if (channel >= kChannels) {
    *error = "message on a channel that does not exist: " + describe_msg(msg);
    return false;
  }
  uint32_t expected_seq = channel_seq_[channel] + 1;
  uint32_t seen_seq = msg_u32(msg, kSeqOffset);
  std::vector<Candidate> cands = candidates();
  for (const Candidate& c : cands) {
    if (!same_msg(c.msg, msg)) continue;
    // Apply even with a wrong sequence number, so that one fault is reported once
    channel_seq_[channel] = seen_seq;
    apply(c);
    ++messages_matched_;
    walk();
    ind_sync();
    if (seen_seq != expected_seq) {
      *error = "channel sequence number " + std::to_string(seen_seq) + ", expected " +
               std::to_string(expected_seq) + ": " + describe_msg(msg);
      return false;
    }
    return true;
  }
  std::ostringstream text;
  text << "unexpected message: " << describe_msg(msg) << "\n  allowed now (" << cands.size() << "):";
  for (const Candidate& c : cands) text << "\n    " << describe_msg(c.msg);

  // A later record or command that the message belongs to was let through early
  const size_t kLookahead = 64;
  for (size_t i = head_ + 1; i < entries_.size() && i <= head_ + kLookahead; ++i) {
    Entry& e = entries_[i];
    if (e.state != ENTRY_WAITING) continue;
    Outcome o = evaluate(e, false);
    if (o.holdable || o.silent || o.blocked || !same_msg(o.msg, msg)) continue;
    text << "\n  it belongs to a later record or command, " << (i - head_) << " places behind the next one";
    channel_seq_[channel] = seen_seq;
    evaluate(e, true);
    resolve(e);
    ++messages_matched_;
    walk();
    ind_sync();
    break;
  }
  *error = text.str();
  return false;
}

bool Model::next_expected(Msg* msg, uint32_t pick) {
  walk();
  std::vector<Candidate> cands = candidates();
  if (cands.empty()) return false;
  const Candidate chosen = cands[pick % cands.size()];
  *msg = chosen.msg;
  int channel = (*msg)[1];
  channel_seq_[channel] += 1;
  put32(msg->data() + kSeqOffset, channel_seq_[channel]);
  apply(chosen);
  ++messages_matched_;
  walk();
  ind_sync();
  return true;
}

bool Model::reg_mapped(uint32_t addr) {
  if (addr & 3) return false;
  if (addr <= REG_QUARANTINE) return true;
  if (addr >= REG_CMD && addr <= REG_PHASE) return true;
  if (addr == REG_IND_PUBLISHED || addr == REG_IND_ABANDONED) return true;
  if (addr >= REG_TIER_COUNT && addr <= REG_AUCTION_KIND) return true;
  if (addr >= REG_TIER_BASE && addr < REG_TIER_BASE + kTiers * REG_TIER_STRIDE)
    return (addr - REG_TIER_BASE) % REG_TIER_STRIDE <= 0x18;
  return addr > REG_REJECT_COUNT && addr < REG_REJECT_COUNT + 4 * RSN_COUNT;
}

// L of the trigger budget counts band indices with a level of either class
int Model::distinct_prices(int instrument) const {
  std::set<int> indices;
  for (int s = 0; s < 2; ++s) {
    for (auto& kv : instruments_[instrument].side[s].levels) indices.insert(kv.first);
    for (auto& kv : instruments_[instrument].side[s].io_levels) indices.insert(kv.first);
  }
  return int(indices.size());
}

size_t Model::pending() {
  walk();
  size_t count = 0;
  for (size_t i = head_; i < entries_.size(); ++i)
    if (entries_[i].state != ENTRY_DONE) ++count;
  for (const Instrument& ins : instruments_) {
    count += ins.held.size();
    if (ins.uncross >= 0) ++count;
    if (ins.purge >= 0) ++count;
    if (ins.draw_pending) ++count;
  }
  return count;
}

std::string Model::pending_summary() {
  walk();
  std::vector<Candidate> cands = candidates();
  std::ostringstream text;
  text << pending() << " expected messages or jobs outstanding";
  for (const Candidate& c : cands) text << "\n    next allowed: " << describe_msg(c.msg);
  return text.str();
}

int Model::command_result(int command_id) const {
  if (command_id < 0 || command_id >= int(entries_.size())) return -1;
  return entries_[command_id].cmd_result;
}

uint32_t Model::quarantine_mask() const {
  uint32_t mask = 0;
  for (int s = 0; s < kSessions; ++s)
    if (sessions_[s].quarantined) mask |= 1u << s;
  return mask;
}

// ---------------------------------------------------------------------------
// Registers

// Only the instrument and command fields are kept, so reserved bits read as zero
uint32_t Model::cmd_merged(uint32_t data, uint32_t strb) const {
  uint32_t mask = strobe_mask(strb);
  return ((cmd_value_ & ~mask) | (data & mask)) & kCmdFields;
}

void Model::note_refused_command(uint32_t data, uint32_t strb) {
  cmd_value_ = cmd_merged(data, strb);
  cmd_written_ = true;
  irq_raw_ |= 1u << IRQ_CONFIG_ERROR;
}

int Model::cmd_write(uint32_t data, uint64_t now, bool* refused, uint32_t strb) {
  uint32_t value = cmd_merged(data, strb);
  cmd_value_ = value;
  cmd_written_ = true;
  int instrument = int(value & kInstrMask);
  int code = int((value >> 8) & 3);
  bool bad = instrument >= params_.num_instruments || code == 0;
  if (code == CMD_CONFIGURE) {
    const InstrConfig& c = staging_.config;
    bool ok = c.tier_count >= 1 && c.tier_count <= kTiers;
    for (int t = 0; ok && t < c.tier_count; ++t) {
      if (c.tiers[t].tick_size == 0 || c.tiers[t].recip != tick_recip(c.tiers[t].tick_size)) ok = false;
      if (t > 0 && c.tiers[t].lower <= c.tiers[t - 1].lower) ok = false;
    }
    if (c.lot_size == 0 || c.lot_recip != lot_recip(c.lot_size)) ok = false;
    if (c.collar_low > kRefIndex || c.collar_high < kRefIndex) ok = false;
    if (!ok) bad = true;
  }
  if (code == CMD_OPEN && staging_.auction_kind == kAuctionKindRefused) bad = true;
  *refused = bad;
  if (bad) {
    irq_raw_ |= 1u << IRQ_CONFIG_ERROR;
    return 1;
  }
  now_ = std::max(now_, now);
  walk();
  Entry e;
  e.id = int(entries_.size());
  e.is_cmd = true;
  e.cmd_code = code;
  e.instrument = instrument;
  e.stamp = now;

  // Written less than the lead before an end that has not fired: either outcome may follow
  const Instrument& ins = instruments_[instrument];
  bool open_phase = ins.phase == PH_CALL || ins.phase == PH_EXTENSION;
  if (open_phase && ins.uncross < 0 && now + kCommandLead > ins.end) {
    e.free_cmd = true;
    ++free_commands_;
  }
  e.staging = int(stagings_.size());
  stagings_.push_back(staging_);
  instruments_[instrument].open_entries.push_back(e.id);
  entries_.push_back(e);
  last_command_ = e.id;
  walk();
  return 0;
}

bool Model::reg_write(uint32_t addr, uint32_t data, uint32_t strb) {
  uint32_t mask = strobe_mask(strb);
  auto merge = [&](uint32_t old) { return (old & ~mask) | (data & mask); };
  switch (addr) {
    case REG_IRQ_RAW:
      irq_raw_ &= ~(data & mask);
      update_stash_irq();
      return false;
    case REG_IRQ_ENABLE: irq_enable_ = merge(irq_enable_) & ((1u << 7) - 1); return false;
    case REG_STASH_THRESHOLD:
      // STASH_HIGH follows the new threshold one cycle late, so a read set up in the
      // next cycle still finds the bit as the old threshold left it
      stash_threshold_ = merge(stash_threshold_) & 0xFu;
      stash_compare_due_ = true;
      return false;
    case REG_MAX_QUANTITY: {
      // Records received before the write may be checked against either value
      uint32_t before = max_quantity_;
      max_quantity_ = merge(max_quantity_);
      for (size_t i = head_; i < entries_.size() && before != max_quantity_; ++i) {
        Entry& e = entries_[i];
        bool add_like = e.kind == KIND_ADD || e.kind == KIND_MODIFY;
        if (e.is_cmd || e.state == ENTRY_DONE || !e.has_instrument || !add_like) continue;
        if (e.pre_reason != RSN_NONE && e.pre_reason != RSN_QUANTITY) continue;
        bool shape_bad = e.qty == 0 || e.disp > e.qty;
        if (shape_bad) continue;
        if ((e.qty > before) != (e.qty > max_quantity_)) e.quantity_free = true;
      }
      return false;
    }
    case REG_PHASE_SELECT: phase_select_ = merge(phase_select_) & kInstrMask; return false;
    case REG_IND_PUBLISHED: ind_.clear_published(); return false;
    case REG_IND_ABANDONED: return false;
    default: break;
  }
  if (!params_.auction_kinds && (addr == REG_AUCTION_KIND || addr >= REG_REJECT_COUNT + 4 * RSN_CO_AUCTION))
    return true;
  if (addr > REG_REJECT_COUNT && addr < REG_REJECT_COUNT + 4 * RSN_COUNT && (addr & 3) == 0) {
    reject_count_[(addr - REG_REJECT_COUNT) / 4] = 0;
    return false;
  }

  // Staging words and their masks
  uint32_t word_mask = 0;
  switch (addr) {
    case REG_TIER_COUNT: word_mask = 0x7; break;
    case REG_LOT_SIZE: word_mask = 0xFFFFFFFF; break;
    case REG_LOT_RECIP: word_mask = 0xFFFFFFFF; break;
    case REG_LOT_RECIP + 4: word_mask = 0x1; break;
    case REG_REF_PRICE:
    case REG_REF_PRICE + 4:
    case REG_MAX_PRICE:
    case REG_MAX_PRICE + 4:
    case REG_EXT_DURATION:
    case REG_EXT_DURATION + 4:
    case REG_END:
    case REG_END + 4:
    case REG_RANDOM_WINDOW:
    case REG_RANDOM_SEED:
    case REG_IND_INTERVAL: word_mask = 0xFFFFFFFF; break;
    case REG_RANDOM_WINDOW + 4: word_mask = 0xFF; break;
    case REG_AUCTION_KIND: word_mask = kAuctionKindMask; break;
    case REG_COLLAR: word_mask = 0x07FF07FF; break;
    case REG_EXTENSION: word_mask = 0x00FF07FF; break;
    default: break;
  }
  if (addr >= REG_TIER_BASE && addr < REG_TIER_BASE + kTiers * REG_TIER_STRIDE) {
    switch ((addr - REG_TIER_BASE) % REG_TIER_STRIDE) {
      case 0x00:
      case 0x04:
      case 0x08:
      case 0x0C:
      case 0x14: word_mask = 0xFFFFFFFF; break;
      case 0x10: word_mask = 0x1FF; break;
      case 0x18: word_mask = 0x3FF; break;
      default: break;
    }
  }
  if (!word_mask) return true;
  stage_words_[addr] = merge(stage_words_[addr]) & word_mask;

  // Rebuild the staged settings
  auto w = [&](uint32_t a) {
    auto it = stage_words_.find(a);
    return it == stage_words_.end() ? 0u : it->second;
  };
  auto w64 = [&](uint32_t a) { return uint64_t(w(a)) | (uint64_t(w(a + 4)) << 32); };
  InstrConfig& c = staging_.config;
  c.tier_count = int(w(REG_TIER_COUNT));
  c.lot_size = w(REG_LOT_SIZE);
  c.lot_recip = w64(REG_LOT_RECIP);
  c.max_price = int64_t(w64(REG_MAX_PRICE));
  c.collar_low = int(w(REG_COLLAR) & kCollarMask);
  c.collar_high = int((w(REG_COLLAR) >> 16) & kCollarMask);
  c.ext_step = int(w(REG_EXTENSION) & kCollarMask);
  c.ext_max = int((w(REG_EXTENSION) >> 16) & 0xFF);
  c.ext_duration = w64(REG_EXT_DURATION);
  c.random_window = w64(REG_RANDOM_WINDOW);
  c.random_seed = w(REG_RANDOM_SEED);
  c.ind_interval = w(REG_IND_INTERVAL);
  for (int t = 0; t < kTiers; ++t) {
    uint32_t base = REG_TIER_BASE + REG_TIER_STRIDE * t;
    c.tiers[t].lower = int64_t(w64(base));
    c.tiers[t].tick_size = w(base + 0x08);
    c.tiers[t].recip = w64(base + 0x0C);
    c.tiers[t].base_tick = w64(base + 0x14);
  }
  staging_.ref_price = int64_t(w64(REG_REF_PRICE));
  staging_.end = w64(REG_END);
  staging_.auction_kind = int(w(REG_AUCTION_KIND));
  return false;
}

bool Model::reg_read(uint32_t addr, uint32_t* value) const {
  switch (addr) {
    case REG_ID: *value = kIdValue; return true;
    case REG_VERSION: *value = params_.auction_kinds ? kVersionValue : kVersionWithoutKinds; return true;
    case REG_GEOMETRY:
      *value = uint32_t(params_.num_instruments) | (uint32_t(log2_exact(params_.num_orders)) << 16) |
               (uint32_t(log2_exact(params_.num_levels)) << 24);
      return true;
    case REG_IRQ_RAW: *value = irq_raw_; return true;
    case REG_IRQ_ENABLE: *value = irq_enable_; return true;
    case REG_IRQ_STATUS: *value = irq_raw_ & irq_enable_; return true;
    case REG_STASH_THRESHOLD: *value = stash_threshold_; return true;
    case REG_MAX_QUANTITY: *value = max_quantity_; return true;
    case REG_ORDERS_LIVE: *value = uint32_t(orders_live_); return true;
    case REG_LEVELS_LIVE: *value = uint32_t(levels_live_); return true;
    case REG_STASH_USE: *value = uint32_t(oid_stash_used()) | (uint32_t(lvl_stash_used()) << 8); return true;
    case REG_QUARANTINE: *value = quarantine_mask(); return true;
    case REG_CMD_STATUS: *value = cmd_status_; return true;
    case REG_CMD:
      if (!cmd_written_) return false;
      *value = cmd_value_;
      return true;
    case REG_IND_PUBLISHED: *value = ind_.published(); return true;
    case REG_PHASE_SELECT: *value = phase_select_; return true;
    case REG_PHASE:
      if (phase_select_ >= uint32_t(params_.num_instruments)) {
        *value = 0;
        return true;
      }
      *value = uint32_t(instruments_[phase_select_].phase) | (uint32_t(instruments_[phase_select_].ext_count) << 8) |
               (uint32_t(instruments_[phase_select_].auction_kind) << kPhaseKindShift);
      return true;
    default: break;
  }
  if (!params_.auction_kinds && (addr == REG_AUCTION_KIND || addr >= REG_REJECT_COUNT + 4 * RSN_CO_AUCTION))
    return false;
  if (addr > REG_REJECT_COUNT && addr < REG_REJECT_COUNT + 4 * RSN_COUNT && (addr & 3) == 0) {
    *value = reject_count_[(addr - REG_REJECT_COUNT) / 4];
    return true;
  }
  auto it = stage_words_.find(addr);
  if (it != stage_words_.end()) {
    *value = it->second;
    return true;
  }
  return false;
}

// ---------------------------------------------------------------------------
// Consistency

std::string Model::book_summary(int instrument) const {
  std::ostringstream text;
  const Instrument& ins = instruments_[instrument];
  text << "book of instrument " << instrument << " (phase " << ins.phase << ", kind " << ins.auction_kind << ", ref "
       << ins.ref_price << ", collar " << ins.collar_low << ".." << ins.collar_high << ")";
  static const char* const places[] = {"level", "through", "outside", "market"};
  static const char* const classes[] = {"", " CO", " IO"};
  for (int s = 0; s < 2; ++s) {
    const BookSide& bs = ins.side[s];
    auto line = [&](int h) {
      const Order& o = orders_[h];
      text << "\n    " << (s ? "sell " : "buy  ") << places[o.place] << classes[o.order_class] << " index " << o.index
           << " qty " << o.qty << " coid 0x" << std::hex << o.coid << std::dec << " session " << o.session;
    };
    for (int h : bs.market) line(h);
    for (int h : bs.through) line(h);
    for (int h : bs.outside) line(h);
    for (auto& kv : bs.levels)
      for (int h : kv.second.queue) line(h);
    for (auto& kv : bs.io_levels)
      for (int h : kv.second.queue) line(h);
  }
  return text.str();
}

bool Model::self_check(std::string* error) const {
  std::ostringstream text;
  std::vector<int> seen(params_.num_orders, 0);
  int levels = 0;
  int entries = 0;
  for (int i = 0; i < params_.num_instruments; ++i) {
    for (int s = 0; s < 2; ++s) {
      const BookSide& bs = instruments_[i].side[s];
      for (const auto* q : {&bs.market, &bs.through, &bs.outside}) {
        for (int h : *q) {
          ++seen[h];
          if (orders_[h].order_class == CLASS_IO) text << "IO order " << h << " outside an IO level\n";
        }
      }
      for (int level_class : {int(CLASS_REGULAR), int(CLASS_IO)}) {
        for (auto& kv : bs.levels_of(level_class)) {
          ++entries;
          if (level_class == CLASS_IO || !bs.io_levels.count(kv.first)) ++levels;
          uint64_t sum = 0;
          for (int h : kv.second.queue) {
            ++seen[h];
            sum += orders_[h].qty;
            if (orders_[h].index != kv.first) text << "order " << h << " sits at the wrong level\n";
            if ((orders_[h].order_class == CLASS_IO) != (level_class == CLASS_IO))
              text << "order " << h << " sits at a level of another class\n";
          }
          if (sum != kv.second.qty) text << "level " << i << "/" << s << "/" << kv.first << " aggregate mismatch\n";
          if (kv.second.queue.empty()) text << "empty level kept\n";
        }
      }
    }
  }
  int live = 0;
  for (int h = 0; h < params_.num_orders; ++h) {
    if (orders_[h].live) {
      ++live;
      if (seen[h] != 1) text << "order " << h << " sits in " << seen[h] << " queues\n";
      if (oid_find(orders_[h].session, orders_[h].coid) != h) text << "order " << h << " not found by its key\n";
    } else if (seen[h]) {
      text << "free handle " << h << " is queued\n";
    }
  }
  int slots = 0;
  for (int t = 0; t < 2; ++t)
    for (int v : oid_ways_[t]) slots += v >= 0;
  for (int i = 0; i < kStash; ++i) slots += oid_stash_[i] >= 0;
  if (live != orders_live_ || slots != live) text << "live order count mismatch\n";
  if (levels != levels_live_) text << "live price level count mismatch\n";
  int used = 0;
  for (int t = 0; t < 2; ++t)
    for (uint32_t v : lvl_ways_[t]) used += v != 0;
  for (int i = 0; i < kStash; ++i) used += lvl_stash_[i] != 0;
  if (entries != level_entries_ || used != entries) text << "level entry count mismatch\n";
  *error = text.str();
  return error->empty();
}

// ---------------------------------------------------------------------------
// Book contents by table entry

std::vector<Model::LevelView> Model::level_views(int instrument) const {
  std::vector<LevelView> out;
  for (int level_class : {int(CLASS_REGULAR), int(CLASS_IO)}) {
    for (int s = 0; s < 2; ++s) {
      for (auto& kv : instruments_[instrument].side[s].levels_of(level_class)) {
        LevelView v;
        v.side = s;
        v.index = kv.first;
        v.level_class = level_class;
        v.location = kv.second.loc;
        v.qty = kv.second.qty;
        v.count = int(kv.second.queue.size());
        out.push_back(v);
      }
    }
  }
  return out;
}

bool Model::level_view(int instrument, int side, int index, LevelView* view, int level_class) const {
  const auto& levels = instruments_[instrument].side[side].levels_of(level_class);
  auto it = levels.find(index);
  if (it == levels.end()) return false;
  view->side = side;
  view->index = index;
  view->level_class = level_class;
  view->location = it->second.loc;
  view->qty = it->second.qty;
  view->count = int(it->second.queue.size());
  return true;
}

Model::SideView Model::side_view(int instrument, int side) const {
  const BookSide& bs = instruments_[instrument].side[side];
  auto queue = [&](const std::deque<int>& q) {
    QueueView v;
    v.count = int(q.size());
    for (int h : q) v.total += orders_[h].qty;
    return v;
  };
  SideView v;
  v.market = queue(bs.market);
  v.through = queue(bs.through);
  v.outside = queue(bs.outside);
  for (auto& kv : bs.levels) v.in_band += kv.second.qty;
  for (auto& kv : bs.io_levels) v.io_in_band += kv.second.qty;
  return v;
}

Model::OrderView Model::order_view(int handle) const {
  const Order& o = orders_[handle];
  OrderView v;
  v.live = o.live;
  v.handle = handle;
  v.instrument = o.instrument;
  v.side = o.side;
  v.session = o.session;
  v.coid = o.coid;
  v.otype = o.otype;
  v.order_class = o.order_class;
  v.place = o.place;
  v.index = o.index;
  v.price = o.price;
  v.qty = o.qty;
  v.disp = o.disp;
  v.oid_location = o.oid_loc;
  return v;
}

std::vector<Model::QueueOrders> Model::queue_views(int instrument, int side) const {
  const BookSide& bs = instruments_[instrument].side[side];
  std::vector<QueueOrders> out;
  auto add = [&](int place, int index, int location, const std::deque<int>& q, int level_class) {
    QueueOrders v;
    v.place = place;
    v.index = index;
    v.level_class = level_class;
    v.location = location;
    for (int h : q) v.orders.push_back(order_view(h));
    out.push_back(v);
  };
  add(PLACE_MARKET, 0, -1, bs.market, CLASS_REGULAR);
  add(PLACE_THROUGH, 0, -1, bs.through, CLASS_REGULAR);
  add(PLACE_OUTSIDE, 0, -1, bs.outside, CLASS_REGULAR);
  for (auto& kv : bs.levels) add(PLACE_IN_BAND, kv.first, kv.second.loc, kv.second.queue, CLASS_REGULAR);
  for (auto& kv : bs.io_levels) add(PLACE_IN_BAND, kv.first, kv.second.loc, kv.second.queue, CLASS_IO);
  return out;
}

int Model::oid_way_handle(int location) const {
  int table = location >> 20;
  int slot = location & 0xFFFFF;
  if (table < 0 || table > 1 || slot >= int(oid_ways_[table].size())) return -1;
  return oid_ways_[table][size_t(slot)];
}

}  // namespace bw
