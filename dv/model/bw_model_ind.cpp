// Indicative publication checker
#include "bw_model_ind.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "bw_model.h"

namespace bw {

namespace {

constexpr size_t kHistoryDepth = 16384;
constexpr uint64_t kHandoffSlack = 4;
constexpr int kTypeIndicative = 9;
constexpr int kMarketData = 16;
constexpr int kFlagMask = 0xF;
constexpr uint64_t kMask48 = (uint64_t(1) << 48) - 1;

void put32_le(uint8_t* p, uint32_t v) {
  for (int i = 0; i < 4; ++i) p[i] = uint8_t(v >> (8 * i));
}

uint64_t bytes_le(const uint8_t* p, int count) {
  uint64_t v = 0;
  for (int i = count - 1; i >= 0; --i) v = (v << 8) | p[i];
  return v;
}

}  // namespace

std::string describe_figures(const IndFigures& f) {
  char text[160];
  std::snprintf(text, sizeof text, "price %lld volume %llu imbalance %llu%s flags 0x%x", (long long)f.price,
                (unsigned long long)f.volume, (unsigned long long)f.imbalance,
                (f.flags & IND_SELL_SIDE) ? " sell" : (f.imbalance ? " buy" : ""), f.flags);
  return text;
}

IndChecker::IndChecker(int instruments) : state_(size_t(instruments)) {}

void IndChecker::reset() {
  for (auto& s : state_) s = Instrument();
  published_ = 0;
  beat_cycle_ = 0;
  beat_time_ = 0;
  beat_busy_run_ = 0;
  beat_not_ready_ = 0;
  messages_ = 0;
  interval_checks_ = 0;
  stale_versions_ = 0;
  min_gap_margin_ = UINT64_MAX;
}

bool IndChecker::changed(int instrument, uint32_t version, bool open) const {
  const Instrument& s = state_[size_t(instrument)];
  if (s.history.empty()) return true;
  const Version& last = s.history.back();
  return s.drawn || last.version != version || last.open != open;
}

void IndChecker::observe(int instrument, uint32_t version, bool open, const IndFigures& figures) {
  Instrument& s = state_[size_t(instrument)];
  bool was_open = !s.history.empty() && s.history.back().open;

  // Each entry to call or extension starts an epoch and forgets the published figures
  if (open && !was_open) {
    ++s.epoch;
    s.has_published = false;
  }
  s.drawn = false;
  Version v;
  v.version = version;
  v.epoch = s.epoch;
  v.open = open;
  v.figures = figures;
  s.history.push_back(v);
  if (s.history.size() > kHistoryDepth) s.history.pop_front();
}

void IndChecker::draw(int instrument) {
  Instrument& s = state_[size_t(instrument)];
  ++s.epoch;
  s.drawn = true;
}

void IndChecker::first_beat(uint64_t cycle, uint64_t time, uint64_t busy_run, uint64_t last_not_ready) {
  beat_cycle_ = cycle;
  beat_time_ = time;
  beat_busy_run_ = busy_run;
  beat_not_ready_ = last_not_ready;
}

bool IndChecker::check(const uint8_t* m, std::string* error) {
  std::ostringstream text;
  ++messages_;
  int instrument = int(bytes_le(m + 4, 2));
  if (instrument >= int(state_.size())) {
    *error = "indicative for instrument " + std::to_string(instrument) + ", which does not exist";
    return false;
  }
  Instrument& s = state_[size_t(instrument)];
  text << "indicative of instrument " << instrument << ": ";
  if (m[1] != kMarketData || m[0] != kTypeIndicative || (m[2] & ~kFlagMask) || m[3] != 0) {
    text << "wrong channel, type, flag bits or byte 3";
    *error = text.str();
    return false;
  }

  // Decode
  uint32_t version16 = uint32_t(bytes_le(m + 6, 2));
  IndFigures seen;
  seen.flags = m[2];
  uint64_t value = bytes_le(m + 16, 8);
  seen.volume = value & kMask48;
  seen.imbalance = bytes_le(m + 12, 4) | ((value >> 48) << 32);
  seen.price = int64_t(bytes_le(m + 24, 8));
  text << describe_figures(seen) << " version " << version16 << ": ";

  // The instrument takes indicatives now
  if (s.history.empty() || !s.history.back().open) {
    text << "the instrument is not in call or extension";
    *error = text.str();
    return false;
  }
  const Version& now = s.history.back();

  // The latest version congruent to the message's
  const Version* found = nullptr;
  bool version_seen = false;
  uint32_t chosen = 0;
  for (auto it = s.history.rbegin(); it != s.history.rend(); ++it) {
    if (!version_seen) {
      if ((it->version & 0xFFFFu) != version16) continue;
      version_seen = true;
      chosen = it->version;
    }
    if (it->version != chosen) break;
    if (it->open && it->epoch == now.epoch) {
      found = &*it;
      break;
    }
  }
  if (!version_seen) {
    text << "no book state of this instrument carries that version (book at version " << now.version << ")";
    *error = text.str();
    return false;
  }
  if (!found) {
    text << "version " << chosen
         << " belongs to an earlier call or extension, to another phase, or to a scan that a random-end draw "
            "abandoned (book at version "
         << now.version << ")";
    *error = text.str();
    return false;
  }
  if (found->version != now.version) ++stale_versions_;
  if (seen != found->figures) {
    text << "expected " << describe_figures(found->figures) << " at book version " << found->version;
    *error = text.str();
    return false;
  }

  // Scans of one instrument run one at a time, so their start views never go back
  if (s.has_published && found->version < s.published_version) {
    text << "version " << found->version << " is older than the last published one, " << s.published_version;
    *error = text.str();
    return false;
  }

  // Publication only on change
  if (s.has_published && s.published == seen) {
    text << "the figures equal the last published ones";
    *error = text.str();
    return false;
  }

  // Minimum interval. The earlier message may have waited behind the busy egress
  // run before its first beat, so that run plus a few cycles of hand-off is allowed
  bool ok = true;
  if (s.has_time && s.interval > 0 && beat_cycle_ > s.cycle) {
    uint64_t gap_time = beat_time_ - s.time;
    uint64_t gap_cycles = beat_cycle_ - s.cycle;
    uint64_t window_start = s.cycle > s.busy_run + kHandoffSlack ? s.cycle - s.busy_run - kHandoffSlack : 0;
    if (beat_not_ready_ < window_start) {
      ++interval_checks_;
      uint64_t tolerance = (s.busy_run + kHandoffSlack) * gap_time / gap_cycles;
      uint64_t need = s.interval > tolerance ? s.interval - tolerance : 0;
      if (gap_time < need) {
        text << "only " << gap_time << " ns after the previous indicative (IND_INTERVAL " << s.interval
             << ", tolerance " << tolerance << " ns)";
        ok = false;
      } else if (gap_time >= s.interval) {
        min_gap_margin_ = std::min(min_gap_margin_, gap_time - s.interval);
      } else {
        min_gap_margin_ = 0;
      }
    }
  }
  s.has_published = true;
  s.published = seen;
  s.published_version = found->version;
  s.has_time = true;
  s.time = beat_time_;
  s.cycle = beat_cycle_;
  s.busy_run = beat_busy_run_;
  ++published_;
  if (!ok) *error = text.str();
  return ok;
}

bool IndChecker::propose(int instrument, uint64_t now, size_t back, uint8_t* m) const {
  const Instrument& s = state_[size_t(instrument)];
  if (s.history.empty() || !s.history.back().open) return false;
  if (s.has_time && now < s.time + s.interval) return false;
  // A scan starts only once the interval has run out, so only an instrument
  // without an interval can publish a state the book has moved past
  if (s.interval > 0) back = 0;
  size_t pick = s.history.size() - 1;
  while (back > 0 && pick > 0 && s.history[pick - 1].open && s.history[pick - 1].epoch == s.epoch &&
         !(s.has_published && s.history[pick - 1].version < s.published_version)) {
    --pick;
    --back;
  }
  const Version& v = s.history[pick];
  if (s.has_published && s.published == v.figures) return false;
  for (int i = 0; i < 32; ++i) m[i] = 0;
  m[0] = kTypeIndicative;
  m[1] = kMarketData;
  m[2] = uint8_t(v.figures.flags);
  m[4] = uint8_t(instrument);
  m[5] = uint8_t(instrument >> 8);
  m[6] = uint8_t(v.version);
  m[7] = uint8_t(v.version >> 8);
  for (int i = 0; i < 4; ++i) m[12 + i] = uint8_t(v.figures.imbalance >> (8 * i));
  uint64_t value = (v.figures.volume & kMask48) | ((v.figures.imbalance >> 32) << 48);
  for (int i = 0; i < 8; ++i) m[16 + i] = uint8_t(value >> (8 * i));
  for (int i = 0; i < 8; ++i) m[24 + i] = uint8_t(uint64_t(v.figures.price) >> (8 * i));
  return true;
}

bool IndChecker::settled(int instrument, std::string* error) const {
  const Instrument& s = state_[size_t(instrument)];
  std::ostringstream text;
  text << "instrument " << instrument << " after a quiet period: ";
  if (s.history.empty() || !s.history.back().open) {
    text << "not in call or extension";
    *error = text.str();
    return false;
  }
  const IndFigures& want = s.history.back().figures;
  if (!s.has_published) {
    text << "no indicative published in this call or extension, book " << describe_figures(want);
    *error = text.str();
    return false;
  }
  if (s.published != want) {
    text << "last published " << describe_figures(s.published) << ", book " << describe_figures(want);
    *error = text.str();
    return false;
  }
  return true;
}

const IndFigures* IndChecker::last_published(int instrument) const {
  const Instrument& s = state_[size_t(instrument)];
  return s.has_published ? &s.published : nullptr;
}

IndFigures IndChecker::current(int instrument) const {
  const Instrument& s = state_[size_t(instrument)];
  return s.history.empty() ? IndFigures() : s.history.back().figures;
}

bool IndChecker::is_open(int instrument) const {
  const Instrument& s = state_[size_t(instrument)];
  return !s.history.empty() && s.history.back().open;
}

// ---------------------------------------------------------------------------
// Model hooks

IndFigures Model::indicative_figures(int instrument) const {
  const Instrument& ins = instruments_[instrument];
  Decision d = decide(instrument);
  IndFigures f;

  // The imbalance comes from the band: the winner's surplus, or D minus S when
  // no in-band price has a volume (a breach beyond the band has a non-zero surplus
  // exactly when the band crossed). IO orders count only at an in-band equilibrium,
  // also outside the collar, as the extra volume and the surplus it takes up
  int64_t surplus = d.beyond ? d.surplus : d.remaining;
  bool crossed = d.beyond ? d.surplus != 0 : d.outcome != 1;
  if (!crossed) {
    uint64_t total[2] = {0, 0};
    for (int s = 0; s < 2; ++s) {
      const BookSide& bs = ins.side[s];
      for (int h : bs.market) total[s] += orders_[h].qty;
      for (int h : bs.through) total[s] += orders_[h].qty;
      for (auto& kv : bs.levels) total[s] += kv.second.qty;
    }
    surplus = int64_t(total[0]) - int64_t(total[1]);
  }
  if (d.beyond) {
    f.price = 0;
    f.volume = d.volume;
    f.flags = IND_BEYOND;
  } else if (!crossed) {
    f.price = ins.ref_price;
    f.volume = 0;
    f.flags = IND_NO_CROSS | IND_REFERENCE;
  } else {
    f.price = d.price;
    f.volume = d.traded();
    if (d.index == kRefIndex) f.flags = IND_REFERENCE;
  }
  if (surplus < 0) {
    f.flags |= IND_SELL_SIDE;
    f.imbalance = uint64_t(-surplus);
  } else {
    f.imbalance = uint64_t(surplus);
  }
  return f;
}

// Call and extension take indicatives, and so does the uncross until its
// result or extension notice has left
bool Model::ind_open(int instrument) const {
  const Instrument& ins = instruments_[instrument];
  if (ins.phase == PH_CALL || ins.phase == PH_EXTENSION) return true;
  return ins.phase == PH_UNCROSS && ins.uncross >= 0 && !uncrosses_[ins.uncross].started;
}

void Model::ind_sync() {
  for (int i = 0; i < params_.num_instruments; ++i) {
    bool open = ind_open(i);
    uint32_t version = instruments_[size_t(i)].version;
    if (!ind_.changed(i, version, open)) continue;
    ind_.observe(i, version, open, open ? indicative_figures(i) : IndFigures());
  }
}

bool Model::next_indicative(uint64_t cycle, uint32_t pick, Msg* msg) {
  walk();
  ind_sync();
  const int count = params_.num_instruments;
  for (int k = 0; k < count; ++k) {
    int i = int((pick + uint32_t(k)) % uint32_t(count));
    size_t back = (pick >> 8) % 4 == 0 ? (pick >> 12) % 8 : 0;
    if (!ind_.propose(i, now_, back, msg->data())) continue;
    uint32_t seq = channel_seq_[kChanMarketData] + 1;
    put32_le(msg->data() + kSeqOffset, seq);
    ind_.first_beat(cycle, now_, 0, 0);
    std::string error;
    if (!ind_.check(msg->data(), &error)) std::fprintf(stderr, "stand-in proposed a bad indicative: %s\n", error.c_str());
    channel_seq_[kChanMarketData] = seq;
    ++messages_matched_;
    return true;
  }
  return false;
}

bool Model::ind_match(const Msg& msg, std::string* error) {
  walk();
  ind_sync();
  bool ok = ind_.check(msg.data(), error);
  if (msg[1] != kChanMarketData) return false;
  uint32_t expected_seq = channel_seq_[kChanMarketData] + 1;
  uint32_t seen_seq = msg_u32(msg, kSeqOffset);
  channel_seq_[kChanMarketData] = seen_seq;
  ++messages_matched_;
  if (ok && seen_seq != expected_seq) {
    *error = "channel sequence number " + std::to_string(seen_seq) + ", expected " + std::to_string(expected_seq) +
             ": " + describe_msg(msg);
    return false;
  }
  return ok;
}

}  // namespace bw
