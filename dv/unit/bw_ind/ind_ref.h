// Indicative scheduling reference, written from the specification

#pragma once

#include <cstdint>
#include <vector>

struct IndFigures {
  uint64_t price = 0;
  uint64_t volume = 0;
  uint64_t imbalance = 0;
  uint32_t flags = 0;
  bool operator==(const IndFigures& o) const {
    return price == o.price && volume == o.volume && imbalance == o.imbalance && flags == o.flags;
  }
  bool operator!=(const IndFigures& o) const { return !(*this == o); }
};

// One instrument as the specification's indicative publication section describes it
struct IndInstrument {
  bool open = false;
  bool scanned_since_entry = false;
  bool scanned_ever = false;
  uint64_t scan_version = 0;
  bool published_ever = false;
  uint64_t last_publication = 0;
  uint64_t interval = 0;
  bool known = false;
  IndFigures last;
  uint64_t ref_price = 0;
};

class IndReference {
 public:
  explicit IndReference(int instruments) : instruments_(instruments) {}

  std::vector<IndInstrument>& table() { return instruments_; }
  IndInstrument& at(int i) { return instruments_[i]; }

  // Entering call or extension forgets the published figures; a state message that repeats
  // the open phase (a random end's draw) enters nothing
  void Enter(int i, bool open) {
    auto& s = instruments_[i];
    if (open && !s.open) {
      s.scanned_since_entry = false;
      s.known = false;
    }
    s.open = open;
  }

  // A dropped indicative leaves its figures unpublished, so the instrument is scanned again
  void Drop(int i) { instruments_[i].scanned_since_entry = false; }

  bool Due(int i, uint64_t version, uint64_t now) const {
    const auto& s = instruments_[i];
    if (!s.open) return false;
    const bool changed = !s.scanned_since_entry || (s.scanned_ever && version != s.scan_version);
    // An instrument that has not published since reset counts its last publication as time 0
    const uint64_t last = s.published_ever ? s.last_publication : 0;
    const bool time_ok = now >= last + s.interval;
    return changed && time_ok;
  }

  // A finished scan; returns whether its figures must be published
  bool Finish(int i, uint64_t start_version, const IndFigures& figures) {
    auto& s = instruments_[i];
    s.scanned_since_entry = true;
    s.scanned_ever = true;
    s.scan_version = start_version;
    return !s.known || s.last != figures;
  }

  void Publish(int i, const IndFigures& figures, uint64_t now) {
    auto& s = instruments_[i];
    s.known = true;
    s.last = figures;
    s.published_ever = true;
    s.last_publication = now;
  }

 private:
  std::vector<IndInstrument> instruments_;
};
