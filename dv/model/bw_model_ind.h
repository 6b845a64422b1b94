// Indicative publication checker
#pragma once
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace bw {

// Indicative flags, byte 2 of a type 9 message
enum IndFlag { IND_NO_CROSS = 1, IND_REFERENCE = 2, IND_SELL_SIDE = 4, IND_BEYOND = 8 };

struct IndFigures {
  int64_t price = 0;
  uint64_t volume = 0;
  uint64_t imbalance = 0;
  int flags = 0;
  bool operator==(const IndFigures& o) const {
    return price == o.price && volume == o.volume && imbalance == o.imbalance && flags == o.flags;
  }
  bool operator!=(const IndFigures& o) const { return !(*this == o); }
};

std::string describe_figures(const IndFigures& figures);

// Keeps every book state of each instrument that an indicative may carry, and
// checks each type 9 message against the state its book version names
class IndChecker {
 public:
  explicit IndChecker(int instruments);
  void reset();

  // Book state after a committed message: full book version, whether the
  // instrument takes indicatives (call or extension), and the figures then
  bool changed(int instrument, uint32_t version, bool open) const;
  void observe(int instrument, uint32_t version, bool open, const IndFigures& figures);

  // A random-end draw's state message: scans started before it are abandoned and
  // their indicatives dropped, so the next book state starts an epoch of its own
  void draw(int instrument);

  // IND_INTERVAL copied by a CONFIGURE
  void set_interval(int instrument, uint32_t interval) { state_[size_t(instrument)].interval = interval; }

  // The first beat of the message now leaving: its cycle and time of day, the
  // run of cycles with egress valid just before it, and the last cycle in
  // which egress was not ready
  void first_beat(uint64_t cycle, uint64_t time, uint64_t busy_run, uint64_t last_not_ready);

  // Check one type 9 message; the caller has synchronized the book states
  bool check(const uint8_t* msg, std::string* error);

  // For a stand-in of the block: a type 9 message that the rules allow now for
  // the instrument, from the state `back` entries before the latest one in the
  // current epoch (fewer when the epoch holds fewer)
  bool propose(int instrument, uint64_t now, size_t back, uint8_t* msg) const;

  // IND_PUBLISHED
  uint32_t published() const { return published_; }
  void clear_published() { published_ = 0; }

  // After a quiet period: the last figures published in this call or
  // extension equal the figures of the current book
  bool settled(int instrument, std::string* error) const;
  const IndFigures* last_published(int instrument) const;
  IndFigures current(int instrument) const;
  bool is_open(int instrument) const;

  // Statistics for the tests
  uint64_t messages() const { return messages_; }
  uint64_t interval_checks() const { return interval_checks_; }
  uint64_t stale_versions() const { return stale_versions_; }
  uint64_t min_gap_margin() const { return min_gap_margin_; }

 private:
  struct Version {
    uint32_t version = 0;
    uint32_t epoch = 0;
    bool open = false;
    IndFigures figures;
  };
  struct Instrument {
    std::deque<Version> history;
    uint32_t epoch = 0;
    bool drawn = false;  // a draw's epoch waits for its first book state
    uint32_t interval = 0;
    bool has_published = false;  // in the current call or extension
    IndFigures published;
    uint32_t published_version = 0;
    bool has_time = false;  // since reset
    uint64_t time = 0;
    uint64_t cycle = 0;
    uint64_t busy_run = 0;
    bool timed = false;
  };

  std::vector<Instrument> state_;
  uint32_t published_ = 0;
  uint64_t beat_cycle_ = 0;
  uint64_t beat_time_ = 0;
  uint64_t beat_busy_run_ = 0;
  uint64_t beat_not_ready_ = 0;
  uint64_t messages_ = 0;
  uint64_t interval_checks_ = 0;
  uint64_t stale_versions_ = 0;
  uint64_t min_gap_margin_ = UINT64_MAX;
};

}  // namespace bw
