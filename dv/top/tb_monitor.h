// White-box book monitor
#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <utility>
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
  // Bit changes the engine hands to the bitmap unit: instrument, side, IO plane, tick, set
  bool bitmap_tap = false;
  std::function<void(int, int, bool, int, bool)> bitmap_sink;
};
TapRegistry& tap_registry();

// Rebuilds the stored book from RAM writes and compares it with the model
class Monitor {
 public:
  explicit Monitor(Harness& harness);
  ~Monitor();

  // Whether the tables were found; without taps in the build the monitor is off
  bool active() const { return active_; }

  // Compare every entry of the tables with the model's book, at a quiet point.
  // Level, bitmap and totals entries still held in the engine's cache may lag
  // unless strict is set
  void checkpoint(const std::string& where, bool strict = false);
  // Let the engine go idle until it has written back its cache, then compare strictly
  void final_checkpoint(const std::string& where);
  std::string summary() const;

  // Writes seen to every book RAM, the order store included
  uint64_t book_writes() const;

  // A reset of the block: forget every expectation, follow the new model
  void on_reset(bool starting);
  // Leave the book unchecked in a test that cannot run the monitor, saying why
  void disable(const std::string& why);

 private:
  enum Table {
    TABLE_LEVEL = 0,
    TABLE_BITMAP,
    TABLE_TOTALS,
    TABLE_ORDER_ID,
    TABLE_STATIC,
    TABLE_QTY,
    TABLE_NEXT,
    TABLE_PREV,
    TABLE_LEVEL_LOC,
    TABLE_OID_LOC,
    TABLE_OTHER
  };
  using Value = std::array<uint64_t, 5>;
  using Image = std::vector<std::pair<uint64_t, Value>>;
  struct Expect {
    Value value;
    std::string record;
    uint64_t cycle = 0;
    uint64_t message = 0;
  };
  struct Write {
    Value value;
    Value before;
    uint64_t cycle = 0;
    uint64_t message = 0;
  };
  struct Entry {
    Value rtl{};
    uint64_t written = ~0ull;  // cycle of the last write, ~0 before the first
    uint64_t held_written = ~0ull;  // cycle of the last write before the oldest queued one
    Value matched{};
    Value model{};
    bool model_known = false;
    std::string last_record;
    std::deque<Expect> expect;
    std::deque<Write> ahead;
  };
  struct Mapped {
    int table = TABLE_OTHER;
    int index = 0;
  };
  struct Reject {
    uint64_t message = 0;
    uint64_t cycle = 0;
    std::string text;
  };

  void attach();
  void on_write(int tap, uint32_t address, const uint32_t* words);
  void apply_write(uint64_t key, const Value& value);
  void on_bitmap(int instrument, int side, bool io, int tick, bool set);
  void let_go(uint32_t address);
  void on_message(const bw::Msg& msg);
  void follow_edits(const std::string& record);
  void order_entries(int model_handle, int rtl_handle, Image& entries) const;
  void image_changed(uint64_t key, const Value& before, const Value& value, const std::string& record);
  void rebuild_copy(const std::map<uint64_t, Value>& image);
  int check_copy(const std::string& where, const std::map<uint64_t, Value>& image);
  void model_changed(uint64_t key, const Value& value, const std::string& record);
  void model_forgets(uint64_t key);
  size_t drop_steps(std::deque<Write>& ahead, size_t count);
  void age_check();
  Image model_image(int instrument);
  void order_image(int instrument, Image& image);
  int learn_handle(int model_handle);
  void map_handle(int model_handle, int rtl_handle);
  void unmap_model(int model_handle);
  std::string entry_name(uint64_t key) const;
  std::string value_text(uint64_t key, const Value& value) const;
  std::string unexplained(uint64_t key, const Write& write) const;
  void fail(const std::string& what);
  bool cacheable(uint64_t key) const;
  int check_structure(const std::string& where, bool strict, const std::set<uint64_t>& behind);

  Harness& h_;
  bool active_ = false;
  bool in_reset_ = false;
  std::vector<Mapped> mapped_;
  std::unordered_map<uint64_t, Entry> entries_;

  // Queue heads and tails of the totals entries, by side and instrument
  std::vector<std::array<int, 6>> queue_links_[2];
  // Latest handle whose static fields were written with a key
  std::unordered_map<uint64_t, int> key_owner_;
  // Model handle to the block's handle and back
  std::vector<int> rtl_of_;
  std::vector<int> model_of_;
  std::vector<uint64_t> mapped_key_;
  std::vector<std::set<int>> model_orders_;

  // Bitmap rows as the engine's changes leave them, one word per plane (2 * class +
  // side), and the rows whose last changes the bitmap unit has not yet written to its RAM
  std::vector<Value> bitmap_rows_;
  std::vector<Value> stored_rows_;
  std::vector<char> row_written_;
  // Rows the engine changed since the last reset; the bitmap unit holds at most one of
  // them back from its RAM at a quiet point
  std::vector<char> row_changed_;
  uint64_t held_row_checks_ = 0;
  std::set<uint32_t> rows_held_;
  uint64_t bitmap_changes_ = 0;
  uint64_t rows_held_at_end_ = 0;
  // Row the bitmap unit holds, the one the engine changed last, or -1
  int64_t unit_row_ = -1;

  std::vector<int> oid_journal_;
  std::set<int> moved_;  // model handles whose order-ID keys moved in this message
  std::set<uint64_t> waiting_;
  std::set<uint64_t> ahead_keys_;
  // The model's book as last imaged, kept from the model's queue edits so that a
  // message costs what it touched: each order's place, quantity and queue links
  // (model handles), the side totals, the level locations and the bitmap rows
  struct Resting {
    bool live = false;
    int instrument = 0;
    int side = 0;
    int place = 0;
    int index = 0;
    bool io = false;
    uint32_t qty = 0;
    int prev = -1;
    int next = -1;
  };
  struct SideSums {
    int count[3] = {};
    uint64_t total[3] = {};
    uint64_t in_band = 0;
    uint64_t io_in_band = 0;
  };
  std::vector<bw::Model::BookEdit> book_journal_;
  std::vector<Resting> resting_;
  std::vector<SideSums> sums_[2];
  std::unordered_map<uint32_t, int> level_locations_;
  std::vector<Value> model_rows_;
  // Live model handles whose block handle is not yet known
  std::set<int> unmapped_;
  // Model handles that lost their block handle to another order
  std::vector<int> remapped_;
  // Entries of the model's book by key, and which order the store entries of each
  // block handle describe
  std::unordered_map<uint64_t, Value> image_;
  std::vector<int> image_owner_;
  std::vector<int> imaged_rtl_;
  uint64_t edits_ = 0;
  uint64_t copy_faults_ = 0;
  std::deque<Reject> rejects_;
  // The level last changed on each side and class, the totals entry of each side and
  // the bitmap word of each plane
  uint64_t recent_totals_[2] = {~0ull, ~0ull};
  uint64_t recent_level_[4] = {~0ull, ~0ull, ~0ull, ~0ull};
  uint64_t recent_row_[4] = {~0ull, ~0ull, ~0ull, ~0ull};
  uint64_t deferred_ = 0;
  uint64_t messages_ = 0;
  // Cycle of the first order store write of the op behind the message being
  // followed, before which that op cannot have committed; ~0 when none was seen
  uint64_t op_commit_ = ~0ull;
  uint64_t commit_checked_ = 0;
  uint64_t early_writes_ = 0;
  int64_t least_lead_ = INT64_MAX;
  uint64_t handles_checked_ = 0;
  uint64_t writes_[TABLE_OTHER + 1] = {};
  uint64_t matched_writes_ = 0;
  uint64_t coalesced_ = 0;
  uint64_t passed_over_ = 0;
  uint64_t held_changes_ = 0;
  uint64_t unexplained_ = 0;
  uint64_t unwritten_ = 0;
  uint64_t overflows_ = 0;
  bool stopped_ = false;
  uint64_t checkpoints_ = 0;
  uint64_t compared_ = 0;
  uint64_t orders_walked_ = 0;
  uint64_t stash_orders_ = 0;
};

}  // namespace tb
