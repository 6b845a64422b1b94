// Level table reference model

#ifndef LVL_MODEL_H
#define LVL_MODEL_H

#include <cstdint>
#include <vector>

namespace lvl {

using u128 = unsigned __int128;

constexpr int kEntryBits = 115;
constexpr int kIoBit = 114;
constexpr int kTables = 2;
constexpr int kWays = 4;
constexpr int kStash = 8;
constexpr int kLocStash = 15;
constexpr int kLocTable = 14;
constexpr int kLocBucketShift = 2;
constexpr int kLocBucketMask = 0xFFF;
constexpr int kLocWayMask = 0x3;
constexpr int kLocStashIndexMask = 0x7;

inline u128 EntryMask() { return (static_cast<u128>(1) << kEntryBits) - 1; }

// Fields of a level entry
struct Level {
  bool valid = false;
  int instrument = 0;
  int side = 0;
  int tick = 0;
  uint64_t qty = 0;
  int count = 0;
  int head = 0;
  int tail = 0;
  bool io = false;
};

inline u128 Pack(const Level& l) {
  u128 v = 0;
  v |= static_cast<u128>(l.valid ? 1 : 0);
  v |= static_cast<u128>(l.instrument & 0x7F) << 1;
  v |= static_cast<u128>(l.side & 1) << 8;
  v |= static_cast<u128>(l.tick & 0x7FF) << 9;
  v |= static_cast<u128>(l.qty & 0xFFFFFFFFFFFFull) << 20;
  v |= static_cast<u128>(l.count & 0xFFFF) << 68;
  v |= static_cast<u128>(l.head & 0x7FFF) << 84;
  v |= static_cast<u128>(l.tail & 0x7FFF) << 99;
  v |= static_cast<u128>(l.io ? 1 : 0) << kIoBit;
  return v;
}

inline bool RawValid(u128 v) { return (v & 1) != 0; }
inline int RawInstrument(u128 v) { return static_cast<int>((v >> 1) & 0x7F); }
inline int RawSide(u128 v) { return static_cast<int>((v >> 8) & 1); }
inline int RawTick(u128 v) { return static_cast<int>((v >> 9) & 0x7FF); }
inline uint64_t RawQty(u128 v) { return static_cast<uint64_t>((v >> 20) & 0xFFFFFFFFFFFFull); }
inline int RawHead(u128 v) { return static_cast<int>((v >> 84) & 0x7FFF); }
inline bool RawIo(u128 v) { return ((v >> kIoBit) & 1) != 0; }

// Reflected CRC-32 with initial value and final XOR of all ones
inline uint32_t Crc32(const uint8_t* data, int length, uint32_t poly) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < length; ++i) {
    crc ^= data[i];
    for (int b = 0; b < 8; ++b) crc = (crc & 1) ? (crc >> 1) ^ poly : crc >> 1;
  }
  return ~crc;
}

constexpr uint32_t kPolyIeee = 0xEDB88320u;
constexpr uint32_t kPolyCastagnoli = 0x82F63B78u;

struct Found {
  bool found = false;
  int location = 0;
  u128 entry = 0;
};

// valid: a new price level can be created (a free entry and fewer than NUM_LEVELS price
// levels live); free: a free entry exists
struct Slot {
  bool valid = false;
  bool free = false;
  int location = 0;
  bool in_stash = false;
  bool no_room = false;
};

// The table as the specification places levels
class Model {
 public:
  Model(int buckets, int num_levels) : buckets_(buckets), num_levels_(num_levels) { Reset(); }

  void Reset() {
    for (auto& way : ways_) way.assign(buckets_, 0);
    for (auto& entry : stash_) entry = 0;
    live_ = 0;
  }

  int buckets() const { return buckets_; }
  int live() const { return live_; }
  int num_levels() const { return num_levels_; }

  int StashUsed() const {
    int used = 0;
    for (auto entry : stash_) used += RawValid(entry) ? 1 : 0;
    return used;
  }

  void Buckets(int instrument, int tick, int* bucket0, int* bucket1) const {
    const uint8_t key[3] = {static_cast<uint8_t>(instrument), static_cast<uint8_t>(tick & 0xFF),
                            static_cast<uint8_t>(tick >> 8)};
    *bucket0 = static_cast<int>(Crc32(key, 3, kPolyIeee) & (buckets_ - 1));
    *bucket1 = static_cast<int>(Crc32(key, 3, kPolyCastagnoli) & (buckets_ - 1));
  }

  static int WayLocation(int table, int bucket, int way) {
    return (table << kLocTable) | (bucket << kLocBucketShift) | way;
  }
  static int StashLocation(int index) { return (1 << kLocStash) | index; }

  u128 Read(int location) const {
    if (location >> kLocStash & 1) return stash_[location & kLocStashIndexMask];
    const int table = (location >> kLocTable) & 1;
    const int bucket = ((location >> kLocBucketShift) & kLocBucketMask) & (buckets_ - 1);
    return ways_[table * kWays + (location & kLocWayMask)][bucket];
  }

  // A level written alone at its price, with no level of the other class there
  bool PriceFlag(u128 entry) const {
    return !Lookup(RawInstrument(entry), RawTick(entry), RawSide(entry), !RawIo(entry)).found;
  }

  // live_ counts price levels, so a write changes it only with its price flag
  void Write(int location, u128 entry, bool create, bool price) {
    if (create && price && RawValid(entry)) ++live_;
    if (!create && price && !RawValid(entry)) --live_;
    if (location >> kLocStash & 1) {
      stash_[location & kLocStashIndexMask] = entry;
      return;
    }
    const int table = (location >> kLocTable) & 1;
    const int bucket = ((location >> kLocBucketShift) & kLocBucketMask) & (buckets_ - 1);
    ways_[table * kWays + (location & kLocWayMask)][bucket] = entry;
  }

  // Locations of every live level
  std::vector<int> LiveLocations() const {
    std::vector<int> locations;
    for (int table = 0; table < kTables; ++table) {
      for (int way = 0; way < kWays; ++way) {
        for (int bucket = 0; bucket < buckets_; ++bucket) {
          if (RawValid(ways_[table * kWays + way][bucket])) {
            locations.push_back(WayLocation(table, bucket, way));
          }
        }
      }
    }
    for (int i = 0; i < kStash; ++i) {
      if (RawValid(stash_[i])) locations.push_back(StashLocation(i));
    }
    return locations;
  }

  bool Room() const { return live_ < num_levels_; }

  Found Lookup(int instrument, int tick, int side, bool io = false) const {
    Found result;
    int bucket[2];
    Buckets(instrument, tick, &bucket[0], &bucket[1]);
    for (int table = 0; table < kTables; ++table) {
      for (int way = 0; way < kWays; ++way) {
        const u128 e = ways_[table * kWays + way][bucket[table]];
        if (Matches(e, instrument, tick, side, io)) {
          result.found = true;
          result.location = WayLocation(table, bucket[table], way);
          result.entry = e;
          return result;
        }
      }
    }
    for (int i = 0; i < kStash; ++i) {
      if (Matches(stash_[i], instrument, tick, side, io)) {
        result.found = true;
        result.location = StashLocation(i);
        result.entry = stash_[i];
        return result;
      }
    }
    return result;
  }

  // Lowest free way of the emptier bucket, table 0 on a tie, else lowest free stash entry
  Slot FreeSlot(int instrument, int tick) const {
    Slot slot;
    int bucket[2];
    Buckets(instrument, tick, &bucket[0], &bucket[1]);
    int used[2] = {0, 0};
    for (int table = 0; table < kTables; ++table) {
      for (int way = 0; way < kWays; ++way) {
        used[table] += RawValid(ways_[table * kWays + way][bucket[table]]) ? 1 : 0;
      }
    }
    const int table = used[1] < used[0] ? 1 : 0;
    for (int way = 0; way < kWays; ++way) {
      if (!RawValid(ways_[table * kWays + way][bucket[table]])) {
        slot.free = true;
        slot.valid = live_ < num_levels_;
        slot.location = WayLocation(table, bucket[table], way);
        return slot;
      }
    }
    for (int i = 0; i < kStash; ++i) {
      if (!RawValid(stash_[i])) {
        slot.free = true;
        slot.valid = live_ < num_levels_;
        slot.location = StashLocation(i);
        slot.in_stash = true;
        return slot;
      }
    }
    slot.no_room = true;
    return slot;
  }

 private:
  static bool Matches(u128 e, int instrument, int tick, int side, bool io) {
    return RawValid(e) && RawInstrument(e) == instrument && RawTick(e) == tick && RawSide(e) == side &&
           RawIo(e) == io;
  }

  int buckets_;
  int num_levels_;
  std::vector<u128> ways_[kTables * kWays];
  u128 stash_[kStash];
  int live_ = 0;
};

}  // namespace lvl

#endif
