// Book engine reference model

#pragma once

#include <array>
#include <stdexcept>
#include <cstdint>
#include <deque>
#include <map>
#include <optional>
#include <tuple>
#include <vector>

namespace eng {

// Op codes, places and message types of the specification
enum OpCode {
  OP_NOP = 0, OP_ADD = 1, OP_CANCEL = 2, OP_MODIFY = 3, OP_REJECT = 4, OP_ACK = 5,
  OP_UNCROSS = 6, OP_FENCE = 7, OP_AUCTION = 8, OP_FILL = 9, OP_PURGE = 10,
  OP_EXPORT = 11, OP_DONE = 12, OP_EXTENSION = 13, OP_STATE = 14, OP_INDICATIVE = 15
};
enum Place { PLACE_IN_BAND = 0, PLACE_THROUGH = 1, PLACE_OUTSIDE = 2, PLACE_MARKET = 3 };
enum MsgType { MSG_ACK = 1, MSG_REJECT = 2, MSG_EXEC = 3, MSG_AUCTION = 4, MSG_EXTENSION = 5,
               MSG_STATE = 6, MSG_PURGE = 7, MSG_RESIDUAL = 8, MSG_INDICATIVE = 9 };
enum Reason { RSN_MODIFY_CHANGE = 17, RSN_DUPLICATE_ID = 18, RSN_UNKNOWN_ID = 19, RSN_STORE_FULL = 20,
              RSN_ID_TABLE_FULL = 21, RSN_LEVEL_TABLE_FULL = 22 };
constexpr int CHAN_MARKET_DATA = 16;
constexpr int CHAN_RESIDUAL = 17;
constexpr int EXPORT_FIRST = 1;
constexpr int EXPORT_EXPIRE = 2;
constexpr int WALK_SIBLING = 4;
constexpr int CLASS_REGULAR = 0, CLASS_CO = 1, CLASS_IO = 2;
constexpr int PURGE_CLOSE = 0, PURGE_EXPIRE = 1;
constexpr int IND_SYNC = 0x80;
constexpr int BAND_TICKS = 2048;

// One engine op, as the fields of the op bus
struct Op {
  int code = OP_NOP;
  int instr = 0;
  int session = 0;
  int side = 0;
  int otype = 0;
  int place = 0;
  int tick = 0;
  uint32_t seq = 0;
  uint64_t coid = 0;
  uint64_t price = 0;
  uint32_t qty = 0;
  uint32_t disp = 0;
  int reason = 0;
  int channel = 0;
  int kind = 0;
  int handle = 0;
  uint32_t fill_qty = 0;
  uint64_t volume = 0;
  uint64_t aux = 0;
  int flags = 0;
  int phase = 0;
  int epoch = 0;
  int order_class = 0;
  int auction_kind = 0;
};

// A 32-byte message image and a commit notice
struct Msg {
  std::array<uint8_t, 32> b{};
  void put(int at, int bytes, uint64_t v) {
    for (int i = 0; i < bytes; i++) b[at + i] = uint8_t(v >> (8 * i));
  }
};
struct Notice {
  int code, instr, phase, flags;
  uint64_t aux, price;
};
struct Event {
  std::optional<Msg> msg;
  std::optional<Notice> notice;
};

// Reflected CRC-32 over bytes
inline uint32_t crc_bytes(uint32_t poly, const std::vector<uint8_t>& bytes) {
  uint32_t c = 0xFFFFFFFFu;
  for (uint8_t x : bytes) {
    c ^= x;
    for (int k = 0; k < 8; k++) c = (c & 1) ? (c >> 1) ^ poly : (c >> 1);
  }
  return c ^ 0xFFFFFFFFu;
}
constexpr uint32_t POLY_ZLIB = 0xEDB88320u;
constexpr uint32_t POLY_CASTAGNOLI = 0x82F63B78u;

inline std::vector<uint8_t> oid_key_bytes(int session, uint64_t coid) {
  std::vector<uint8_t> k{uint8_t(session)};
  for (int i = 0; i < 8; i++) k.push_back(uint8_t(coid >> (8 * i)));
  return k;
}
inline std::vector<uint8_t> lvl_key_bytes(int instr, int tick) {
  return {uint8_t(instr), uint8_t(tick & 0xFF), uint8_t(tick >> 8)};
}

struct Order {
  uint64_t id;
  int session;
  uint64_t coid;
  int instr, side, otype, place, tick;
  uint64_t price;
  uint32_t rem, disp;
  int handle = -1;
  int cls = CLASS_REGULAR;
  bool io() const { return cls == CLASS_IO; }
};

struct Geometry {
  int instruments, orders, levels, oid_buckets, oid_bucket_w, lvl_buckets, lvl_bucket_w;
};

// Which queue of an instrument and side an order rests in
enum QueueKind { Q_LEVEL = 0, Q_MARKET = 1, Q_THROUGH = 2, Q_OUTSIDE = 3 };
inline int queue_kind(int otype, int place) {
  if (otype == 1 || place == PLACE_MARKET) return Q_MARKET;
  if (place == PLACE_IN_BAND) return Q_LEVEL;
  if (place == PLACE_THROUGH) return Q_THROUGH;
  return Q_OUTSIDE;
}

class Model {
 public:
  explicit Model(const Geometry& g) : g_(g) { reset(); }

  // Outcome of the last modify, for the tests
  bool last_kept = false;

  void reset() {
    version_.assign(size_t(g_.instruments), 0);
    epoch_.assign(size_t(g_.instruments), 0);
    orders_.clear();
    by_key_.clear();
    levels_.clear();
    special_.assign(size_t(g_.instruments) * 2 * 3, {});
    oid_.assign(size_t(2) * g_.oid_buckets * 4, {});
    oid_stash_.assign(8, {});
    lvl_.assign(size_t(2) * g_.lvl_buckets * 4, {});
    lvl_stash_.assign(8, {});
    levels_live_ = 0;
    next_id_ = 1;
  }

  // Apply one op in commit order and return what the engine must emit
  Event apply(const Op& op) {
    Event ev;
    switch (op.code) {
      case OP_ADD: ev.msg = add(op); break;
      case OP_CANCEL: ev.msg = cancel(op); break;
      case OP_MODIFY: ev.msg = modify(op); break;
      case OP_EXPORT: ev.msg = export_order(op); break;
      case OP_INDICATIVE:
        // A sync op only marks the point at which the tables hold the book
        if (!(op.flags & IND_SYNC) && op.epoch == epoch_[size_t(op.instr)]) ev.msg = indicative(op);
        break;
      case OP_REJECT: {
        Msg m;
        m.put(0, 1, MSG_REJECT);
        m.put(1, 1, op.channel);
        m.put(2, 1, op.reason);
        m.put(3, 1, side_byte(op.side, op.otype));
        m.put(4, 2, op.aux & 0xFFFF);
        m.put(12, 4, op.seq);
        m.put(16, 8, op.coid);
        m.put(24, 1, (op.aux >> 16) & 0xFF);
        ev.msg = m;
        break;
      }
      case OP_ACK: {
        Msg m;
        m.put(0, 1, MSG_ACK);
        m.put(1, 1, op.channel);
        m.put(2, 1, op.kind);
        m.put(4, 2, op.instr);
        m.put(12, 4, op.seq);
        ev.msg = m;
        break;
      }
      case OP_STATE: {
        Msg m;
        m.put(0, 1, MSG_STATE);
        m.put(1, 1, CHAN_MARKET_DATA);
        m.put(2, 1, op.phase);
        m.put(4, 2, op.instr);
        m.put(12, 4, op.flags);
        m.put(16, 8, op.aux);
        m.put(24, 1, op.auction_kind);
        ev.msg = m;
        break;
      }
      case OP_AUCTION: {
        Msg m;
        m.put(0, 1, MSG_AUCTION);
        m.put(1, 1, CHAN_MARKET_DATA);
        m.put(2, 1, op.flags);
        m.put(4, 2, op.instr);
        m.put(12, 4, op.tick);
        m.put(16, 8, op.volume & 0xFFFFFFFFFFFFull);
        m.put(24, 8, op.price);
        ev.msg = m;
        break;
      }
      case OP_EXTENSION: {
        Msg m;
        m.put(0, 1, MSG_EXTENSION);
        m.put(1, 1, CHAN_MARKET_DATA);
        m.put(2, 1, (op.aux >> 49) & 1);
        m.put(4, 2, op.instr);
        m.put(12, 4, (op.aux >> 22) & 0xFF);
        uint64_t collar = (op.aux & 0x7FF) | (((op.aux >> 11) & 0x7FF) << 16);
        m.put(16, 8, collar);
        m.put(24, 8, op.price);
        ev.msg = m;
        break;
      }
      case OP_FILL:
      case OP_PURGE: ev.msg = remove_by_handle(op); break;
      default: break;
    }
    if (op.code == OP_UNCROSS || op.code == OP_STATE) epoch_[size_t(op.instr)]++;
    switch (op.code) {
      case OP_UNCROSS:
      case OP_STATE:
      case OP_AUCTION:
      case OP_EXTENSION:
      case OP_FENCE:
      case OP_DONE:
        ev.notice = Notice{op.code, op.instr, op.phase, op.flags, op.aux, op.price};
        break;
      default: break;
    }
    return ev;
  }

  // Book views for the checks; a level is keyed by instrument, side, tick and class (1 for IO)
  using LevelKey = std::tuple<int, int, int, int>;
  const std::map<LevelKey, std::deque<uint64_t>>& levels() const { return levels_; }
  const std::deque<uint64_t>& special(int instr, int side, int kind) const {
    return special_[index_special(instr, side, kind)];
  }
  std::deque<uint64_t>& special_mut(int instr, int side, int kind) {
    return special_[index_special(instr, side, kind)];
  }
  std::map<uint64_t, Order>& orders() { return orders_; }
  const Order* find_key(int session, uint64_t coid) const {
    auto it = by_key_.find({session, coid});
    return it == by_key_.end() ? nullptr : &orders_.at(it->second);
  }
  int orders_live() const { return int(orders_.size()); }
  uint32_t version(int instr) const { return version_[size_t(instr)]; }
  uint32_t epoch(int instr) const { return epoch_[size_t(instr)]; }
  Order* find_handle(int handle) {
    for (auto& [id, o] : orders_) {
      if (o.handle == handle) return &o;
    }
    return nullptr;
  }
  int levels_live() const { return levels_live_; }
  int oid_stash_used() const {
    int n = 0;
    for (auto& s : oid_stash_) n += s.valid;
    return n;
  }
  int lvl_stash_used() const {
    int n = 0;
    for (auto& s : lvl_stash_) n += s.valid;
    return n;
  }
  // In-band total of the regular levels of a side, or of its IO levels
  uint64_t inband_total(int instr, int side, bool io = false) const {
    uint64_t t = 0;
    for (auto& [k, q] : levels_) {
      if (std::get<0>(k) != instr || std::get<1>(k) != side || std::get<3>(k) != int(io)) continue;
      for (auto id : q) t += orders_.at(id).rem;
    }
    return t;
  }
  // Whether the level of the other class at an order's price is live
  bool sibling_live(const Order& o) const {
    return levels_.count(LevelKey{o.instr, o.side, o.tick, o.io() ? 0 : 1}) != 0;
  }
  uint64_t queue_total(const std::deque<uint64_t>& q) const {
    uint64_t t = 0;
    for (auto id : q) t += orders_.at(id).rem;
    return t;
  }

  // Hash helpers, also used to craft colliding keys
  int oid_bucket(int table, int session, uint64_t coid) const {
    uint32_t c = crc_bytes(table ? POLY_CASTAGNOLI : POLY_ZLIB, oid_key_bytes(session, coid));
    return int(c & uint32_t(g_.oid_buckets - 1));
  }
  int lvl_bucket(int table, int instr, int tick) const {
    uint32_t c = crc_bytes(table ? POLY_CASTAGNOLI : POLY_ZLIB, lvl_key_bytes(instr, tick));
    return int(c & uint32_t(g_.lvl_buckets - 1));
  }

 private:
  struct OidSlot {
    bool valid = false;
    int session = 0;
    uint64_t coid = 0;
  };
  struct LvlSlot {
    bool valid = false;
    int instr = 0, side = 0, tick = 0, io = 0;
  };

  static int side_byte(int side, int otype) { return (side & 1) | ((otype & 1) << 1); }
  size_t index_special(int instr, int side, int kind) const {
    return (size_t(instr) * 2 + size_t(side)) * 3 + size_t(kind - 1);
  }
  OidSlot& oid_slot(int table, int bucket, int way) {
    return oid_[(size_t(table) * g_.oid_buckets + size_t(bucket)) * 4 + size_t(way)];
  }
  LvlSlot& lvl_slot(int table, int bucket, int way) {
    return lvl_[(size_t(table) * g_.lvl_buckets + size_t(bucket)) * 4 + size_t(way)];
  }
  uint32_t oid_crc(int table, int session, uint64_t coid) const {
    return crc_bytes(table ? POLY_CASTAGNOLI : POLY_ZLIB, oid_key_bytes(session, coid));
  }

  // Order-ID table: lookup, room check, insert with displacement, delete
  bool oid_room(int session, uint64_t coid) {
    int b0 = oid_bucket(0, session, coid), b1 = oid_bucket(1, session, coid);
    for (int w = 0; w < 4; w++) {
      if (!oid_slot(0, b0, w).valid || !oid_slot(1, b1, w).valid) return true;
    }
    for (auto& s : oid_stash_) {
      if (!s.valid) return true;
    }
    return false;
  }
  void oid_insert(int session, uint64_t coid) {
    OidSlot moving{true, session, coid};
    for (int t = 0; t < 2; t++) {
      int b = oid_bucket(t, session, coid);
      for (int w = 0; w < 4; w++) {
        if (!oid_slot(t, b, w).valid) {
          oid_slot(t, b, w) = moving;
          return;
        }
      }
    }
    int wb = g_.oid_bucket_w;
    int b0 = oid_bucket(0, session, coid);
    int v0 = int((oid_crc(0, session, coid) >> wb) & 3);
    std::swap(moving, oid_slot(0, b0, v0));
    int from = 0, evictions = 1;
    for (;;) {
      int t = 1 - from;
      int b = oid_bucket(t, moving.session, moving.coid);
      for (int w = 0; w < 4; w++) {
        if (!oid_slot(t, b, w).valid) {
          oid_slot(t, b, w) = moving;
          return;
        }
      }
      if (evictions != 8) {
        int v = int((oid_crc(t, moving.session, moving.coid) >> wb) & 3);
        std::swap(moving, oid_slot(t, b, v));
        from = t;
        evictions++;
      } else {
        for (auto& s : oid_stash_) {
          if (!s.valid) {
            s = moving;
            return;
          }
        }
        throw std::runtime_error("model: order-ID stash overflow");
      }
    }
  }
  void oid_delete(int session, uint64_t coid) {
    for (auto& s : oid_) {
      if (s.valid && s.session == session && s.coid == coid) {
        s = OidSlot{};
        return;
      }
    }
    for (auto& s : oid_stash_) {
      if (s.valid && s.session == session && s.coid == coid) {
        s = OidSlot{};
        return;
      }
    }
    throw std::runtime_error("model: order-ID delete of an absent key");
  }

  // Level table: room check, placement, removal. levels_live_ counts price levels, so a
  // level beside the other class's level of its price needs an entry but no room.
  bool price_live(int instr, int side, int tick) const {
    return levels_.count(LevelKey{instr, side, tick, 0}) != 0 || levels_.count(LevelKey{instr, side, tick, 1}) != 0;
  }
  bool lvl_room(int instr, int side, int tick) {
    if (!price_live(instr, side, tick) && levels_live_ >= g_.levels) return false;
    int b0 = lvl_bucket(0, instr, tick), b1 = lvl_bucket(1, instr, tick);
    for (int w = 0; w < 4; w++) {
      if (!lvl_slot(0, b0, w).valid || !lvl_slot(1, b1, w).valid) return true;
    }
    for (auto& s : lvl_stash_) {
      if (!s.valid) return true;
    }
    return false;
  }
  void lvl_place(int instr, int side, int tick, int io) {
    int b0 = lvl_bucket(0, instr, tick), b1 = lvl_bucket(1, instr, tick);
    int used0 = 0, used1 = 0;
    for (int w = 0; w < 4; w++) {
      used0 += lvl_slot(0, b0, w).valid;
      used1 += lvl_slot(1, b1, w).valid;
    }
    int t = used1 < used0 ? 1 : 0;
    int b = t ? b1 : b0;
    LvlSlot s{true, instr, side, tick, io};
    if (!price_live(instr, side, tick)) levels_live_++;
    for (int w = 0; w < 4; w++) {
      if (!lvl_slot(t, b, w).valid) {
        lvl_slot(t, b, w) = s;
        return;
      }
    }
    for (auto& e : lvl_stash_) {
      if (!e.valid) {
        e = s;
        return;
      }
    }
    throw std::runtime_error("model: level stash overflow");
  }
  // Called after the level left levels_
  void lvl_remove(int instr, int side, int tick, int io) {
    if (!price_live(instr, side, tick)) levels_live_--;
    for (auto& s : lvl_) {
      if (s.valid && s.instr == instr && s.side == side && s.tick == tick && s.io == io) {
        s = LvlSlot{};
        return;
      }
    }
    for (auto& s : lvl_stash_) {
      if (s.valid && s.instr == instr && s.side == side && s.tick == tick && s.io == io) {
        s = LvlSlot{};
        return;
      }
    }
    throw std::runtime_error("model: removal of an absent level");
  }

  Msg reject(const Op& op, int reason) {
    Msg m;
    m.put(0, 1, MSG_REJECT);
    m.put(1, 1, op.channel);
    m.put(2, 1, reason);
    m.put(3, 1, side_byte(op.side, op.otype));
    m.put(4, 2, op.instr);
    m.put(12, 4, op.seq);
    m.put(16, 8, op.coid);
    m.put(24, 1, op.kind);
    return m;
  }

  Msg add(const Op& op) {
    int kind = queue_kind(op.otype, op.place);
    int io = op.order_class == CLASS_IO ? 1 : 0;
    LevelKey lk{op.instr, op.side, op.tick, io};
    bool level_exists = kind == Q_LEVEL && levels_.count(lk) != 0;
    if (by_key_.count({op.session, op.coid})) return reject(op, RSN_DUPLICATE_ID);
    if (int(orders_.size()) >= g_.orders) return reject(op, RSN_STORE_FULL);
    if (!oid_room(op.session, op.coid)) return reject(op, RSN_ID_TABLE_FULL);
    if (kind == Q_LEVEL && !level_exists && !lvl_room(op.instr, op.side, op.tick))
      return reject(op, RSN_LEVEL_TABLE_FULL);
    oid_insert(op.session, op.coid);
    if (kind == Q_LEVEL && !level_exists) lvl_place(op.instr, op.side, op.tick, io);
    Order o{next_id_++, op.session, op.coid, op.instr, op.side, op.otype, op.place, op.tick,
            op.price, op.qty, op.disp, -1, op.order_class};
    orders_[o.id] = o;
    by_key_[{op.session, op.coid}] = o.id;
    if (kind == Q_LEVEL) levels_[lk].push_back(o.id);
    else special_[index_special(op.instr, op.side, kind)].push_back(o.id);
    version_[size_t(op.instr)]++;
    Msg m;
    m.put(0, 1, MSG_ACK);
    m.put(1, 1, op.channel);
    m.put(2, 1, op.kind);
    m.put(3, 1, side_byte(op.side, op.otype));
    m.put(4, 2, op.instr);
    m.put(12, 4, op.seq);
    m.put(16, 8, op.coid);
    m.put(24, 4, op.qty);
    return m;
  }

  // Take an order out of its queue, its level and both tables
  void unlink(const Order& o) {
    int kind = queue_kind(o.otype, o.place);
    std::deque<uint64_t>* q;
    LevelKey lk{o.instr, o.side, o.tick, o.io() ? 1 : 0};
    if (kind == Q_LEVEL) q = &levels_[lk];
    else q = &special_[index_special(o.instr, o.side, kind)];
    for (auto it = q->begin(); it != q->end(); ++it) {
      if (*it == o.id) {
        q->erase(it);
        break;
      }
    }
    if (kind == Q_LEVEL && q->empty()) {
      levels_.erase(lk);
      lvl_remove(o.instr, o.side, o.tick, o.io() ? 1 : 0);
    }
    oid_delete(o.session, o.coid);
    by_key_.erase({o.session, o.coid});
  }

  Msg cancel(const Op& op) {
    auto it = by_key_.find({op.session, op.coid});
    if (it == by_key_.end() || orders_.at(it->second).instr != op.instr)
      return reject(op, RSN_UNKNOWN_ID);
    Order o = orders_.at(it->second);
    unlink(o);
    orders_.erase(o.id);
    version_[size_t(op.instr)]++;
    Msg m;
    m.put(0, 1, MSG_ACK);
    m.put(1, 1, op.channel);
    m.put(2, 1, op.kind);
    m.put(4, 2, op.instr);
    m.put(12, 4, op.seq);
    m.put(16, 8, op.coid);
    m.put(24, 4, o.rem);
    return m;
  }

  Msg remove_by_handle(const Op& op) {
    Order* found = nullptr;
    for (auto& [id, o] : orders_) {
      if (o.handle == op.handle) found = &o;
    }
    if (!found) throw std::runtime_error("model: fill or purge of an unknown handle");
    Order& o = *found;
    bool fill = op.code == OP_FILL;
    uint32_t amount = fill ? op.fill_qty : o.rem;
    if (amount > o.rem) throw std::runtime_error("model: fill above the remaining quantity");
    bool complete = amount == o.rem;
    Msg m;
    m.put(0, 1, fill ? MSG_EXEC : MSG_PURGE);
    m.put(1, 1, o.session);
    m.put(2, 1, fill ? int(complete) : 0);
    m.put(3, 1, side_byte(o.side, o.otype));
    m.put(4, 2, o.instr);
    m.put(12, 4, amount);
    m.put(16, 8, o.coid);
    m.put(24, 8, fill ? op.price : (o.otype == 1 ? 0 : o.price));
    o.rem -= amount;
    // A partly filled iceberg shows at most what remains
    if (o.disp > o.rem) o.disp = o.rem;
    version_[size_t(o.instr)]++;
    if (complete) {
      Order copy = o;
      unlink(copy);
      orders_.erase(copy.id);
    }
    return m;
  }

  // Take an order out of its queue only, removing its level when it empties
  // unless the order goes straight back to that level
  void unqueue(const Order& o, bool keep_level) {
    int kind = queue_kind(o.otype, o.place);
    LevelKey lk{o.instr, o.side, o.tick, o.io() ? 1 : 0};
    std::deque<uint64_t>& q = kind == Q_LEVEL ? levels_[lk] : special_[index_special(o.instr, o.side, kind)];
    for (auto it = q.begin(); it != q.end(); ++it) {
      if (*it == o.id) {
        q.erase(it);
        break;
      }
    }
    if (kind == Q_LEVEL && q.empty() && !keep_level) {
      levels_.erase(lk);
      lvl_remove(o.instr, o.side, o.tick, o.io() ? 1 : 0);
    }
  }

  Msg modify(const Op& op) {
    auto it = by_key_.find({op.session, op.coid});
    if (it == by_key_.end() || orders_.at(it->second).instr != op.instr)
      return reject(op, RSN_UNKNOWN_ID);
    Order& o = orders_.at(it->second);
    if (o.side != op.side || o.otype != op.otype || o.cls != op.order_class)
      return reject(op, RSN_MODIFY_CHANGE);
    bool same_price = op.otype == 1 || o.price == op.price;
    bool keep = same_price && op.qty <= o.rem;
    int kind = queue_kind(op.otype, op.place);
    int io = o.io() ? 1 : 0;
    LevelKey lk{op.instr, op.side, op.tick, io};
    bool exists = kind == Q_LEVEL && levels_.count(lk) != 0;
    if (!keep && kind == Q_LEVEL && !exists && !lvl_room(op.instr, op.side, op.tick))
      return reject(op, RSN_LEVEL_TABLE_FULL);
    if (!keep) {
      // The new level is placed while the old one still counts as live
      if (kind == Q_LEVEL && !exists) lvl_place(op.instr, op.side, op.tick, io);
      bool same_level = kind == Q_LEVEL && queue_kind(o.otype, o.place) == Q_LEVEL && o.tick == op.tick;
      unqueue(o, same_level);
      o.place = op.place;
      o.tick = op.tick;
      o.price = op.price;
      if (kind == Q_LEVEL) levels_[lk].push_back(o.id);
      else special_[index_special(op.instr, op.side, kind)].push_back(o.id);
    }
    o.rem = op.qty;
    o.disp = op.disp;
    last_kept = keep;
    version_[size_t(op.instr)]++;
    Msg m;
    m.put(0, 1, MSG_ACK);
    m.put(1, 1, op.channel);
    m.put(2, 1, op.kind);
    m.put(3, 1, side_byte(op.side, op.otype));
    m.put(4, 2, op.instr);
    m.put(12, 4, op.seq);
    m.put(16, 8, op.coid);
    m.put(24, 4, op.qty);
    m.put(28, 1, keep ? 1 : 0);
    return m;
  }

  Msg export_order(const Op& op) {
    Order* found = find_handle(op.handle);
    if (!found) throw std::runtime_error("model: export of an unknown handle");
    Order& o = *found;
    if (op.flags & EXPORT_EXPIRE) {
      // One purge cancel of code 1 on the order's own session, and the order leaves
      Msg m;
      m.put(0, 1, MSG_PURGE);
      m.put(1, 1, o.session);
      m.put(2, 1, PURGE_EXPIRE);
      m.put(3, 1, side_byte(o.side, o.otype));
      m.put(4, 2, o.instr);
      m.put(12, 4, o.rem);
      m.put(16, 8, o.coid);
      m.put(24, 8, o.otype == 1 ? 0 : o.price);
      version_[size_t(o.instr)]++;
      Order copy = o;
      unlink(copy);
      orders_.erase(copy.id);
      return m;
    }
    bool iceberg = o.disp != 0 && o.disp < o.rem;
    bool first = (op.flags & EXPORT_FIRST) != 0;
    bool second = !first && iceberg;
    Msg m;
    m.put(0, 1, MSG_RESIDUAL);
    m.put(1, 1, CHAN_RESIDUAL);
    m.put(2, 1, second ? 1 : 0);
    m.put(3, 1, side_byte(o.side, o.otype) | (iceberg ? 4 : 0));
    m.put(4, 2, o.instr);
    m.put(6, 1, o.session);
    m.put(16, 8, o.coid);
    if (second) {
      m.put(12, 4, o.disp);
      m.put(24, 4, o.rem);
    } else {
      m.put(12, 4, o.rem);
      m.put(24, 8, o.otype == 1 ? 0 : o.price);
    }
    if (!first) {
      version_[size_t(o.instr)]++;
      Order copy = o;
      unlink(copy);
      orders_.erase(copy.id);
    }
    return m;
  }

  Msg indicative(const Op& op) {
    Msg m;
    uint64_t imb = op.aux & 0xFFFFFFFFFFFFull;
    m.put(0, 1, MSG_INDICATIVE);
    m.put(1, 1, CHAN_MARKET_DATA);
    m.put(2, 1, op.flags);
    m.put(4, 2, op.instr);
    m.put(6, 2, (op.aux >> 48) & 0xFFFF);
    m.put(12, 4, imb & 0xFFFFFFFFu);
    m.put(16, 6, op.volume & 0xFFFFFFFFFFFFull);
    m.put(22, 2, (imb >> 32) & 0xFFFF);
    m.put(24, 8, op.price);
    return m;
  }

  Geometry g_;
  std::map<uint64_t, Order> orders_;
  std::map<std::pair<int, uint64_t>, uint64_t> by_key_;
  std::map<LevelKey, std::deque<uint64_t>> levels_;
  std::vector<std::deque<uint64_t>> special_;
  std::vector<OidSlot> oid_;
  std::vector<OidSlot> oid_stash_;
  std::vector<LvlSlot> lvl_;
  std::vector<LvlSlot> lvl_stash_;
  int levels_live_ = 0;
  uint64_t next_id_ = 1;
  std::vector<uint32_t> version_;
  std::vector<uint32_t> epoch_;
};

}  // namespace eng
