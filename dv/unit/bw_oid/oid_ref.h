// Order-ID table reference model

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <optional>
#include <vector>

namespace oid {

// Location layout: stash flag, table, bucket, way
constexpr uint32_t kLocStash = 1u << 16;
constexpr int kLocTableBit = 15;
constexpr int kLocBucketLsb = 2;
constexpr int kWays = 4;
constexpr int kStashEntries = 8;
constexpr int kMaxEvictions = 8;

struct Key {
  uint8_t session = 0;
  uint64_t coid = 0;
  bool operator==(const Key &o) const { return session == o.session && coid == o.coid; }
};

struct Notice {
  uint16_t handle;
  uint32_t location;
};

// Reflected CRC-32 by table, one table per polynomial
class Crc32 {
 public:
  explicit Crc32(uint32_t reflected_poly) {
    for (uint32_t i = 0; i < 256; i++) {
      uint32_t c = i;
      for (int b = 0; b < 8; b++) c = (c & 1) ? (c >> 1) ^ reflected_poly : c >> 1;
      table_[i] = c;
    }
  }
  uint32_t operator()(const uint8_t *data, size_t len) const {
    uint32_t c = 0xFFFFFFFFu;
    for (size_t i = 0; i < len; i++) c = table_[(c ^ data[i]) & 0xFF] ^ (c >> 8);
    return c ^ 0xFFFFFFFFu;
  }

 private:
  std::array<uint32_t, 256> table_{};
};

inline const Crc32 &crc_zlib() {
  static const Crc32 c(0xEDB88320u);
  return c;
}
inline const Crc32 &crc_castagnoli() {
  static const Crc32 c(0x82F63B78u);
  return c;
}

// Session byte, then the client order ID little-endian
inline void key_bytes(const Key &k, uint8_t out[9]) {
  out[0] = k.session;
  for (int i = 0; i < 8; i++) out[1 + i] = uint8_t(k.coid >> (8 * i));
}

inline uint32_t hash(const Key &k, int table) {
  uint8_t b[9];
  key_bytes(k, b);
  return table == 0 ? crc_zlib()(b, 9) : crc_castagnoli()(b, 9);
}

inline uint32_t way_location(int table, uint32_t bucket, int way) {
  return (uint32_t(table) << kLocTableBit) | (bucket << kLocBucketLsb) | uint32_t(way);
}

inline uint32_t stash_location(int index) { return kLocStash | uint32_t(index); }

struct Stats {
  int chains = 0;
  int longest_chain = 0;
  int stash_placements = 0;
};

struct LookupResult {
  bool found = false;
  uint16_t handle = 0;
  uint32_t location = 0;
};

class Table {
 public:
  explicit Table(int bucket_bits) : bits_(bucket_bits), buckets_(1u << bucket_bits) { clear(); }

  void clear() {
    for (auto &t : ways_) t.assign(size_t(buckets_) * kWays, Entry{});
    stash_.fill(Entry{});
  }

  uint32_t bucket(const Key &k, int table) const { return hash(k, table) & (buckets_ - 1); }
  int victim_way(const Key &k, int table) const { return int(hash(k, table) >> bits_) & 3; }

  LookupResult lookup(const Key &k) const {
    LookupResult r;
    for (int t = 0; t < 2; t++) {
      uint32_t b = bucket(k, t);
      for (int w = 0; w < kWays; w++) {
        const Entry &e = at(t, b, w);
        if (e.valid && e.key == k) return {true, e.handle, way_location(t, b, w)};
      }
    }
    for (int i = 0; i < kStashEntries; i++) {
      if (stash_[i].valid && stash_[i].key == k) return {true, stash_[i].handle, stash_location(i)};
    }
    return r;
  }

  // Both buckets full and no free stash entry
  bool no_room(const Key &k) const {
    return bucket_full(0, bucket(k, 0)) && bucket_full(1, bucket(k, 1)) && stash_count() == kStashEntries;
  }

  // Insert an absent key; returns every entry written, in order
  std::vector<Notice> insert(const Key &k, uint16_t handle) {
    std::vector<Notice> notices;
    for (int t = 0; t < 2; t++) {
      uint32_t b = bucket(k, t);
      int w = lowest_free(t, b);
      if (w >= 0) {
        at(t, b, w) = Entry{true, k, handle};
        notices.push_back({handle, way_location(t, b, w)});
        return notices;
      }
    }
    // Displace: the new key takes its victim way in table 0
    stats.chains++;
    uint32_t b0 = bucket(k, 0);
    int v0 = victim_way(k, 0);
    Entry moving = at(0, b0, v0);
    at(0, b0, v0) = Entry{true, k, handle};
    notices.push_back({handle, way_location(0, b0, v0)});
    int from = 0;
    int evictions = 1;
    for (;;) {
      int t = 1 - from;
      uint32_t b = bucket(moving.key, t);
      int w = lowest_free(t, b);
      stats.longest_chain = std::max(stats.longest_chain, evictions);
      if (w >= 0) {
        at(t, b, w) = moving;
        notices.push_back({moving.handle, way_location(t, b, w)});
        return notices;
      }
      if (evictions == kMaxEvictions) {
        stats.stash_placements++;
        int s = lowest_free_stash();
        stash_[s] = moving;
        notices.push_back({moving.handle, stash_location(s)});
        return notices;
      }
      int v = victim_way(moving.key, t);
      Entry evicted = at(t, b, v);
      at(t, b, v) = moving;
      notices.push_back({moving.handle, way_location(t, b, v)});
      moving = evicted;
      from = t;
      evictions++;
    }
  }

  void erase(uint32_t location) {
    if (location & kLocStash) {
      stash_[location & 7].valid = false;
      return;
    }
    int t = (location >> kLocTableBit) & 1;
    uint32_t b = (location >> kLocBucketLsb) & ((1u << 13) - 1);
    at(t, b, location & 3).valid = false;
  }

  int stash_count() const {
    int n = 0;
    for (auto &e : stash_) n += e.valid;
    return n;
  }

  bool bucket_full(int t, uint32_t b) const { return lowest_free(t, b) < 0; }
  int bucket_bits() const { return bits_; }
  Stats stats;
  uint32_t buckets() const { return buckets_; }

 private:
  struct Entry {
    bool valid = false;
    Key key;
    uint16_t handle = 0;
  };

  Entry &at(int t, uint32_t b, int w) { return ways_[t][size_t(b) * kWays + w]; }
  const Entry &at(int t, uint32_t b, int w) const { return ways_[t][size_t(b) * kWays + w]; }

  int lowest_free(int t, uint32_t b) const {
    for (int w = 0; w < kWays; w++)
      if (!at(t, b, w).valid) return w;
    return -1;
  }

  int lowest_free_stash() const {
    for (int i = 0; i < kStashEntries; i++)
      if (!stash_[i].valid) return i;
    return -1;
  }

  int bits_;
  uint32_t buckets_;
  std::array<std::vector<Entry>, 2> ways_;
  std::array<Entry, kStashEntries> stash_{};
};

}  // namespace oid
