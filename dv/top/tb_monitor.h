// White-box book monitor
#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_harness.h"

namespace tb {

// One RAM wrapper instance seen by the bound taps
struct RamTap {
  std::string path;
  int depth = 0;
  int width = 0;
  uint64_t writes = 0;
};

struct TapRegistry {
  bool built = false;  // the simulator carries the taps
  std::vector<RamTap> taps;
  std::function<void(int, uint32_t, const uint32_t*)> sink;
};
TapRegistry& tap_registry();

// Rebuilds the stored book from RAM writes and compares it with the model
class Monitor {
 public:
  explicit Monitor(Harness& harness);
  ~Monitor();

  // Whether the tables were found; without taps in the build the monitor is off
  bool active() const { return active_; }

  // Compare every entry of the tables with the model's book, at a quiet point
  void checkpoint(const std::string& where);
  std::string summary() const;

  // Writes seen to every book RAM, the order store included
  uint64_t book_writes() const;

 private:
  enum Table { TABLE_LEVEL = 0, TABLE_BITMAP, TABLE_TOTALS, TABLE_ORDER_ID, TABLE_ORDER_STORE, TABLE_OTHER };
  using Value = std::array<uint64_t, 4>;
  struct Expect {
    Value value;
    std::string record;
    uint64_t cycle = 0;
    uint64_t message = 0;
  };
  struct Entry {
    Value rtl{};
    Value matched{};
    Value model{};
    bool model_known = false;
    std::string last_record;
    std::deque<Expect> expect;
    std::deque<std::pair<Value, uint64_t>> ahead;
  };
  struct Mapped {
    int table = TABLE_OTHER;
    int index = 0;
  };

  void attach();
  void on_write(int tap, uint32_t address, const uint32_t* words);
  void on_message(const bw::Msg& msg);
  void model_changed(uint64_t key, const Value& value, const std::string& record);
  void age_check();
  std::map<uint64_t, Value> model_image(int instrument) const;
  std::string entry_name(uint64_t key) const;
  std::string value_text(uint64_t key, const Value& value) const;
  void oid_changed(uint64_t key, const std::string& record);
  void fail(const std::string& what);
  bool cacheable(uint64_t key) const;

  Harness& h_;
  bool active_ = false;
  std::vector<Mapped> mapped_;
  std::map<uint64_t, Entry> entries_;

  // Order-ID way entries: their layout is not published, so only the writes are matched
  struct Written {
    std::deque<Expect> expect;
    int ahead = 0;
  };
  std::map<uint64_t, Written> oid_entries_;
  std::set<uint64_t> oid_waiting_;
  std::vector<int> oid_journal_;
  uint64_t oid_matched_ = 0;
  std::set<uint64_t> waiting_;
  std::vector<std::map<uint64_t, Value>> model_cache_;
  uint64_t recent_totals_[2] = {~0ull, ~0ull};
  uint64_t recent_level_[2] = {~0ull, ~0ull};
  uint64_t recent_row_[2] = {~0ull, ~0ull};
  uint64_t deferred_ = 0;
  uint64_t messages_ = 0;
  uint64_t writes_[TABLE_OTHER + 1] = {};
  uint64_t matched_writes_ = 0;
  uint64_t coalesced_ = 0;
  uint64_t checkpoints_ = 0;
  uint64_t compared_ = 0;
};

}  // namespace tb
