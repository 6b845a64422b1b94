// Ingress unit testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbw_ing.h"
#include "bw_tb.h"

namespace {

constexpr int kNumInstruments = 128;
constexpr int kSessions = 16;
constexpr int kStampDepth = 32;
constexpr uint32_t kFrameMask = 0xFFFF;
constexpr uint64_t kWatchdogCycles = 200000;

// Token layout, from the shared definitions
struct Field {
  int lsb;
  int width;
};
constexpr Field kTokKind{0, 3};
constexpr Field kTokReason{3, 8};
constexpr Field kTokChannel{11, 5};
constexpr Field kTokSession{16, 4};
constexpr Field kTokSeq{20, 32};
constexpr Field kTokInstr{52, 7};
constexpr Field kTokSide{59, 1};
constexpr Field kTokOtype{60, 1};
constexpr Field kTokCoid{61, 64};
constexpr Field kTokPrice{125, 64};
constexpr Field kTokQty{189, 32};
constexpr Field kTokDisp{221, 32};
constexpr Field kTokStamp{253, 64};
constexpr Field kTokPlace{317, 2};
constexpr Field kTokTick{319, 11};
constexpr Field kTokIsCmd{330, 1};
constexpr Field kTokCmd{331, 2};
constexpr Field kTokCmdRes{333, 2};
constexpr Field kTokInstrRaw{335, 16};
constexpr Field kTokKindRaw{351, 8};
constexpr Field kTokSideRaw{359, 1};
constexpr Field kTokOtypeRaw{360, 1};
constexpr Field kTokClass{361, 2};
constexpr Field kTokRsvd{363, 21};

// Reject reasons
enum Reason : int {
  kOk = 0,
  kMacError = 1,
  kFrameLength = 2,
  kCrc = 3,
  kSessionRange = 4,
  kKind = 5,
  kQuarantined = 6,
  kSeqGap = 7,
  kSeqReplay = 8,
  kFieldBad = 9,
  kInstrRange = 10,
  kQuantity = 11,
};

enum Kind : int { kNone = 0, kAdd = 1, kCancel = 2, kModify = 3, kResync = 4 };

// Order classes in byte 6 of an add or modify
enum OrderClass : int { kRegular = 0, kClosingOnly = 1, kImbalanceOnly = 2 };

uint64_t get_field(const uint32_t* words, Field f) {
  uint64_t value = 0;
  for (int i = 0; i < f.width; ++i) {
    int bit = f.lsb + i;
    if ((words[bit / 32] >> (bit % 32)) & 1u) value |= (uint64_t{1} << i);
  }
  return value;
}

// zlib CRC-32, bitwise
uint32_t crc32_zlib(const uint8_t* data, size_t len) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < len; ++i) {
    crc ^= data[i];
    for (int k = 0; k < 8; ++k) crc = (crc & 1u) ? (crc >> 1) ^ 0xEDB88320u : (crc >> 1);
  }
  return crc ^ 0xFFFFFFFFu;
}

struct Record {
  uint8_t bytes[64];
};

void put_le(uint8_t* p, uint64_t v, int n) {
  for (int i = 0; i < n; ++i) p[i] = static_cast<uint8_t>(v >> (8 * i));
}
uint64_t get_le(const uint8_t* p, int n) {
  uint64_t v = 0;
  for (int i = 0; i < n; ++i) v |= uint64_t{p[i]} << (8 * i);
  return v;
}

void seal(Record& r) { put_le(r.bytes + 60, crc32_zlib(r.bytes, 60), 4); }

Record make_record(int kind, int session, int side, int otype, int instr, uint32_t seq,
                   uint64_t coid, uint64_t price, uint32_t qty, uint32_t disp, int order_class = 0) {
  Record r;
  std::memset(r.bytes, 0, sizeof(r.bytes));
  r.bytes[0] = static_cast<uint8_t>(kind);
  r.bytes[1] = static_cast<uint8_t>(session);
  r.bytes[2] = static_cast<uint8_t>(side);
  r.bytes[3] = static_cast<uint8_t>(otype);
  put_le(r.bytes + 4, static_cast<uint64_t>(instr), 2);
  r.bytes[6] = static_cast<uint8_t>(order_class);
  put_le(r.bytes + 8, seq, 4);
  put_le(r.bytes + 16, coid, 8);
  put_le(r.bytes + 24, price, 8);
  put_le(r.bytes + 32, qty, 4);
  put_le(r.bytes + 36, disp, 4);
  seal(r);
  return r;
}

struct Beat {
  uint64_t data;
  uint8_t keep;
  bool last;
  bool user;
};

struct Frame {
  std::vector<Beat> beats;
  std::string label;
};

Frame frame_of(const Record& r) {
  Frame f;
  for (int b = 0; b < 8; ++b) f.beats.push_back({get_le(r.bytes + 8 * b, 8), 0xFF, b == 7, false});
  return f;
}

// Expected token, computed from the specification
struct Expected {
  uint64_t kind, reason, channel, session, seq, instr, side, otype, coid, price, qty, disp, stamp;
  uint64_t instr_raw, kind_raw, side_raw, otype_raw, order_class;
  std::string label;
};

struct Model {
  uint32_t expected[kSessions];
  bool quarantined[kSessions];
  uint32_t max_quantity = 1000000000u;
  uint64_t gaps = 0;

  void reset() {
    for (int s = 0; s < kSessions; ++s) {
      expected[s] = 1;
      quarantined[s] = false;
    }
  }

  Expected judge(const Frame& f, uint64_t stamp) {
    uint8_t b[64];
    std::memset(b, 0, sizeof(b));
    bool user = false;
    bool keep_bad = false;
    for (size_t i = 0; i < f.beats.size(); ++i) {
      const Beat& beat = f.beats[i];
      user |= beat.user;
      keep_bad |= beat.keep != 0xFF;
      if (i < 8) {
        for (int k = 0; k < 8; ++k) {
          if ((beat.keep >> k) & 1) b[8 * i + k] = static_cast<uint8_t>(beat.data >> (8 * k));
        }
      }
    }
    bool length_bad = f.beats.size() != 8 || keep_bad;
    bool byte1_present = (f.beats[0].keep >> 1) & 1;
    uint32_t crc = crc32_zlib(b, 60);
    bool crc_bad = crc != static_cast<uint32_t>(get_le(b + 60, 4));

    int kind_raw = b[0];
    int session_raw = b[1];
    int side_raw = b[2];
    int otype_raw = b[3];
    uint64_t instr_raw = get_le(b + 4, 2);
    uint32_t seq = static_cast<uint32_t>(get_le(b + 8, 4));
    uint32_t qty = static_cast<uint32_t>(get_le(b + 32, 4));
    uint32_t disp = static_cast<uint32_t>(get_le(b + 36, 4));
    bool add_modify = kind_raw == kAdd || kind_raw == kModify;
    bool resync = kind_raw == kResync;
    // Byte 6 is the order class of an add or modify and reserved in every other kind
    int class_raw = b[6];
    bool reserved_bad = !add_modify && class_raw != 0;
    for (int i : {7, 12, 13, 14, 15}) reserved_bad |= b[i] != 0;
    for (int i = 40; i < 60; ++i) reserved_bad |= b[i] != 0;
    bool class_bad = add_modify && (class_raw > kImbalanceOnly || (class_raw == kImbalanceOnly && otype_raw != 0));
    bool field_bad = reserved_bad || class_bad || (add_modify && (side_raw > 1 || otype_raw > 1));

    int reason = kOk;
    if (user) {
      reason = kMacError;
    } else if (length_bad) {
      reason = kFrameLength;
    } else if (crc_bad) {
      reason = kCrc;
    } else if (session_raw > 15) {
      reason = kSessionRange;
    } else if (kind_raw < 1 || kind_raw > 4) {
      reason = kKind;
    } else {
      int s = session_raw;
      bool consumed = false;
      if (resync) {
        expected[s] = seq + 1;
        quarantined[s] = false;
        consumed = true;
      } else if (quarantined[s]) {
        reason = kQuarantined;
      } else if (seq > expected[s]) {
        reason = kSeqGap;
        quarantined[s] = true;
        ++gaps;
      } else if (seq < expected[s]) {
        reason = kSeqReplay;
      } else {
        expected[s] = seq + 1;
        consumed = true;
      }
      if (consumed) {
        if (field_bad) {
          reason = kFieldBad;
        } else if (!resync && instr_raw >= kNumInstruments) {
          reason = kInstrRange;
        } else if (add_modify && (qty == 0 || qty > max_quantity || disp > qty)) {
          reason = kQuantity;
        }
      }
    }

    Expected e;
    e.kind = (kind_raw >= 1 && kind_raw <= 4) ? kind_raw : kNone;
    e.reason = reason;
    e.channel = (byte1_present && session_raw < 16) ? session_raw : 16;
    e.session = session_raw & 0xF;
    e.seq = seq;
    e.instr = instr_raw & 0x7F;
    e.side = side_raw & 1;
    e.otype = otype_raw & 1;
    e.coid = get_le(b + 16, 8);
    e.price = get_le(b + 24, 8);
    e.qty = qty;
    e.disp = disp;
    e.stamp = stamp;
    e.instr_raw = instr_raw;
    e.kind_raw = kind_raw;
    e.side_raw = side_raw & 1;
    e.otype_raw = otype_raw & 1;
    // The class travels for an add or modify whose fields pass code 9, and is 0 otherwise
    e.order_class = (add_modify && !field_bad) ? static_cast<uint64_t>(class_raw) : 0;
    e.label = f.label;
    return e;
  }
};

struct Knobs {
  int gap_percent = 0;
  int ready_percent = 100;
  int pop_percent = 100;
  bool require_full_rate = false;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vbw_ing>(ctx_.get());
    clock_ = std::make_unique<bw_tb::Clock<Vbw_ing>>(top_.get(), ctx_.get());
    tod_ = (rng_() & 0xFFFFFFFFFFull) << 20;
    model_.reset();
  }

  std::mt19937_64& rng() { return rng_; }
  Model& model() { return model_; }
  uint64_t cycle() const { return cycle_; }
  Vbw_ing* top() { return top_.get(); }
  VerilatedContext* context() { return ctx_.get(); }

  void set_max_quantity(uint32_t q) {
    model_.max_quantity = q;
    top_->cfg_max_quantity = q;
  }

  // Hold reset for some cycles; partial and queued frames are dropped
  void reset(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) step();
    top_->rst_n = 1;
    pending_.clear();
    current_valid_ = false;
    frame_cursor_ = -1;
    frame_beats_.clear();
    expected_.clear();
    stamps_.clear();
    model_.reset();
    sent_ = 0;
    popped_ = 0;
    token_pending_stamp_ = false;
    frames_counted_ = 0;
  }

  void queue(const Frame& f) { pending_.push_back(f); }

  // Step one clock with the driver, monitor and checks
  void step() {
    Vbw_ing* t = top_.get();
    t->clk = 0;
    tod_ += 1 + (rng_() % 3);
    t->time_of_day = tod_;
    t->enable = enable_ ? 1 : 0;

    // Present a beat, holding it until accepted
    if (!current_valid_ && t->rst_n && beat_source()) {
      current_valid_ = true;
    }
    if (current_valid_) {
      t->s_axis_tvalid = 1;
      t->s_axis_tdata = current_.data;
      t->s_axis_tkeep = current_.keep;
      t->s_axis_tlast = current_.last;
      t->s_axis_tuser = current_.user;
    } else {
      t->s_axis_tvalid = 0;
      t->s_axis_tdata = rng_();
      t->s_axis_tkeep = static_cast<uint8_t>(rng_());
      t->s_axis_tlast = rng_() & 1;
      t->s_axis_tuser = rng_() & 1;
    }
    t->m_tok_ready = (static_cast<int>(rng_() % 100) < knobs_.ready_percent) ? 1 : 0;
    t->stamp_pop = 0;
    t->eval();
    // The phase unit pops a stamp only for a token it has taken
    if (t->stamp_front_valid && popped_ < sent_ &&
        static_cast<int>(rng_() % 100) < knobs_.pop_percent) {
      t->stamp_pop = 1;
      t->eval();
    }

    bool rst = !t->rst_n;
    if (t->s_axis_tready && (rst || !enable_)) fail("tready high in reset or while disabled");
    if (!rst && knobs_.require_full_rate && current_valid_ && !t->s_axis_tready) {
      fail("tready low at full rate with the token path ready");
    }

    // The frame count covers last beats accepted in earlier cycles only
    bool last_now = current_valid_ && t->s_axis_tready && current_.last;
    if (!rst) {
      if (t->frame_count != (frames_counted_ & kFrameMask)) {
        char buf[128];
        std::snprintf(buf, sizeof(buf), "frame count %u, want %llu%s", t->frame_count,
                      static_cast<unsigned long long>(frames_counted_ & kFrameMask),
                      last_now ? " with a last beat in this cycle" : "");
        fail(buf);
      }
      if (last_now) ++count_checks_at_last_;
    }

    // Beat handshake
    if (current_valid_ && t->s_axis_tready) {
      ++beats_accepted_;
      if (current_.last) {
        if (stamps_.size() >= kStampDepth) fail("last beat accepted with the stamp queue full");
        pending_stamp_ = tod_;
        token_pending_stamp_ = true;
      }
      frame_beats_.push_back(current_);
      if (current_.last) {
        Frame f;
        f.beats = frame_beats_;
        f.label = current_label_;
        expected_.push_back(model_.judge(f, tod_));
        frame_beats_.clear();
      }
      current_valid_ = false;
    }

    // Token handshake
    if (!rst && t->m_tok_valid && t->m_tok_ready) {
      check_token(t->m_tok_data.data());
    }

    // Stamp front and pop
    if (!rst && t->stamp_front_valid) {
      if (stamps_.empty()) {
        fail("stamp front valid with no stamp outstanding");
      } else if (t->stamp_front != stamps_.front()) {
        fail("stamp front mismatch");
      }
    } else if (!rst && !stamps_.empty()) {
      fail("stamp front not valid with stamps outstanding");
    }
    if (!rst && t->stamp_pop && !stamps_.empty()) {
      stamps_.pop_front();
      ++popped_;
    }
    if (!rst && t->quarantine_set) ++quarantine_pulses_;

    clock_->Rise();
    ++cycle_;
    if (last_now && !rst) ++frames_counted_;
    if (token_pending_stamp_) {
      stamps_.push_back(pending_stamp_);
      token_pending_stamp_ = false;
    }
  }

  // Run until every queued frame has given its token
  bool drain(uint64_t limit = kWatchdogCycles) {
    bw_tb::Watchdog watchdog(limit);
    watchdog.Start(cycle_);
    while (!pending_.empty() || frame_cursor_ >= 0 || current_valid_ || !frame_beats_.empty() ||
           !expected_.empty()) {
      if (watchdog.Expired(cycle_)) {
        fail("watchdog: frames still pending");
        return false;
      }
      step();
    }
    for (int i = 0; i < 8; ++i) step();
    return true;
  }

  void check_quarantine() {
    uint32_t want = 0;
    for (int s = 0; s < kSessions; ++s) want |= model_.quarantined[s] ? (1u << s) : 0;
    if (top_->quarantine != want) fail("quarantine flags mismatch");
    if (quarantine_pulses_ != model_.gaps) fail("quarantine pulse count mismatch");
  }

  void fail(const std::string& what) {
    ++errors_;
    if (errors_ <= 20) std::printf("  error at cycle %llu: %s\n",
                                   static_cast<unsigned long long>(cycle_), what.c_str());
  }

  uint64_t errors() const { return errors_; }
  void clear_errors() { errors_ = 0; }
  Knobs& knobs() { return knobs_; }
  void set_enable(bool e) { enable_ = e; }
  uint64_t tokens() const { return sent_; }
  uint64_t beats_accepted() const { return beats_accepted_; }
  uint64_t outstanding_stamps() const { return stamps_.size(); }
  uint64_t frames_counted() const { return frames_counted_; }
  uint64_t count_checks_at_last() const { return count_checks_at_last_; }

 private:
  bool beat_source() {
    if (frame_cursor_ < 0) {
      if (pending_.empty()) return false;
      frame_now_ = pending_.front();
      pending_.pop_front();
      frame_cursor_ = 0;
    }
    if (static_cast<int>(rng_() % 100) < knobs_.gap_percent) return false;
    current_ = frame_now_.beats[frame_cursor_];
    current_label_ = frame_now_.label;
    ++frame_cursor_;
    if (frame_cursor_ >= static_cast<int>(frame_now_.beats.size())) frame_cursor_ = -1;
    return true;
  }

  void check_token(const uint32_t* w) {
    ++sent_;
    if (expected_.empty()) {
      fail("token with no frame outstanding");
      return;
    }
    Expected e = expected_.front();
    expected_.pop_front();
    struct Cmp {
      const char* name;
      Field f;
      uint64_t want;
    };
    const Cmp cmps[] = {
        {"KIND", kTokKind, e.kind},          {"REASON", kTokReason, e.reason},
        {"CHANNEL", kTokChannel, e.channel}, {"SESSION", kTokSession, e.session},
        {"SEQ", kTokSeq, e.seq},             {"INSTR", kTokInstr, e.instr},
        {"SIDE", kTokSide, e.side},          {"OTYPE", kTokOtype, e.otype},
        {"COID", kTokCoid, e.coid},          {"PRICE", kTokPrice, e.price},
        {"QTY", kTokQty, e.qty},             {"DISP", kTokDisp, e.disp},
        {"STAMP", kTokStamp, e.stamp},       {"PLACE", kTokPlace, 0},
        {"TICK", kTokTick, 0},               {"IS_CMD", kTokIsCmd, 0},
        {"CMD", kTokCmd, 0},                 {"CMD_RES", kTokCmdRes, 0},
        {"INSTR_RAW", kTokInstrRaw, e.instr_raw}, {"KIND_RAW", kTokKindRaw, e.kind_raw},
        {"SIDE_RAW", kTokSideRaw, e.side_raw},    {"OTYPE_RAW", kTokOtypeRaw, e.otype_raw},
        {"CLASS", kTokClass, e.order_class},      {"RSVD", kTokRsvd, 0},
    };
    for (const Cmp& c : cmps) {
      uint64_t got = get_field(w, c.f);
      if (got != c.want) {
        char buf[256];
        std::snprintf(buf, sizeof(buf), "%s: token field %s got 0x%llx want 0x%llx",
                      e.label.c_str(), c.name, static_cast<unsigned long long>(got),
                      static_cast<unsigned long long>(c.want));
        fail(buf);
      }
    }
    last_reason_ = static_cast<int>(e.reason);
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<bw_tb::Clock<Vbw_ing>> clock_;
  std::unique_ptr<Vbw_ing> top_;
  Model model_;
  Knobs knobs_;
  uint64_t tod_ = 0;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
  uint64_t sent_ = 0;
  uint64_t quarantine_pulses_ = 0;
  uint64_t beats_accepted_ = 0;
  uint64_t popped_ = 0;
  bool enable_ = true;
  std::deque<Frame> pending_;
  Frame frame_now_;
  int frame_cursor_ = -1;
  bool current_valid_ = false;
  Beat current_{};
  std::string current_label_;
  std::vector<Beat> frame_beats_;
  std::deque<Expected> expected_;
  std::deque<uint64_t> stamps_;
  uint64_t pending_stamp_ = 0;
  bool token_pending_stamp_ = false;
  int last_reason_ = 0;
  uint64_t frames_counted_ = 0;
  uint64_t count_checks_at_last_ = 0;
};

// Record factory with a per-session sequence counter
struct Source {
  uint32_t next_seq[kSessions];
  std::mt19937_64* rng;
  explicit Source(std::mt19937_64* r) : rng(r) { reset(); }
  void reset() {
    for (int s = 0; s < kSessions; ++s) next_seq[s] = 1;
  }
  Record valid(int session) {
    std::mt19937_64& g = *rng;
    int kind = 1 + static_cast<int>(g() % 3);
    int side = static_cast<int>(g() & 1);
    int otype = static_cast<int>(g() & 1);
    int instr = static_cast<int>(g() % kNumInstruments);
    uint32_t qty = 1 + static_cast<uint32_t>(g() % 1000000);
    uint32_t disp = (g() & 1) ? static_cast<uint32_t>(g() % (qty + 1)) : 0;
    uint64_t price = g() % 100000000000ull;
    int order_class = kind == kCancel ? kRegular : static_cast<int>(g() % 3);
    if (order_class == kImbalanceOnly && otype == 1) order_class = kClosingOnly;
    return make_record(kind, session, side, otype, instr, next_seq[session]++, g(), price, qty,
                       disp, order_class);
  }
};

// Mutations that break one rule each
enum Fault {
  kFaultUser,
  kFaultShort,
  kFaultLong,
  kFaultKeep,
  kFaultCrc,
  kFaultSession,
  kFaultKind,
  kFaultGap,
  kFaultReplay,
  kFaultReserved,
  kFaultSide,
  kFaultOtype,
  kFaultInstr,
  kFaultQtyZero,
  kFaultQtyMax,
  kFaultDisp,
  kFaultClass,
  kFaultIoMarket,
  kFaultClassByte,
  kFaultCount
};

const char* fault_name(int f) {
  static const char* names[] = {"tuser",   "short",    "long",   "tkeep", "crc",  "session",
                                "kind",    "gap",      "replay", "reserved", "side", "otype",
                                "instr",   "qty-zero", "qty-max", "disp", "class",  "io-market",
                                "class-byte"};
  return names[f];
}

// Apply a field fault to a record (before sealing)
void field_fault(Record& r, int fault, std::mt19937_64& g, uint32_t max_quantity) {
  switch (fault) {
    case kFaultSession: r.bytes[1] = static_cast<uint8_t>(16 + g() % 240); break;
    case kFaultKind: {
      static const uint8_t bad[] = {0, 5, 6, 0x81, 0xFF};
      r.bytes[0] = bad[g() % 5];
      break;
    }
    case kFaultGap: put_le(r.bytes + 8, get_le(r.bytes + 8, 4) + 1 + g() % 5, 4); break;
    case kFaultReplay: put_le(r.bytes + 8, get_le(r.bytes + 8, 4) - 1 - g() % 3, 4); break;
    case kFaultReserved: {
      static const int where[] = {6, 7, 12, 13, 14, 15, 40, 47, 52, 59};
      r.bytes[where[g() % 10]] = static_cast<uint8_t>(1 + g() % 255);
      break;
    }
    case kFaultSide:
      r.bytes[0] = (g() & 1) ? 1 : 3;
      r.bytes[2] = static_cast<uint8_t>(2 + g() % 254);
      break;
    case kFaultOtype:
      r.bytes[0] = (g() & 1) ? 1 : 3;
      r.bytes[3] = static_cast<uint8_t>(2 + g() % 254);
      break;
    case kFaultInstr: put_le(r.bytes + 4, kNumInstruments + g() % 1000, 2); break;
    case kFaultQtyZero:
      r.bytes[0] = (g() & 1) ? 1 : 3;
      put_le(r.bytes + 32, 0, 4);
      break;
    case kFaultQtyMax:
      r.bytes[0] = (g() & 1) ? 1 : 3;
      put_le(r.bytes + 32, uint64_t{max_quantity} + 1 + g() % 100, 4);
      put_le(r.bytes + 36, 0, 4);
      break;
    case kFaultDisp: {
      r.bytes[0] = (g() & 1) ? 1 : 3;
      uint32_t q = 1 + static_cast<uint32_t>(g() % 1000);
      put_le(r.bytes + 32, q, 4);
      put_le(r.bytes + 36, q + 1 + g() % 10, 4);
      break;
    }
    case kFaultClass:
      r.bytes[0] = (g() & 1) ? 1 : 3;
      r.bytes[6] = static_cast<uint8_t>(3 + g() % 253);
      break;
    case kFaultIoMarket:
      r.bytes[0] = (g() & 1) ? 1 : 3;
      r.bytes[3] = 1;
      r.bytes[6] = kImbalanceOnly;
      break;
    case kFaultClassByte:
      r.bytes[0] = (g() & 1) ? kCancel : kResync;
      r.bytes[6] = static_cast<uint8_t>(1 + g() % 255);
      break;
    default: break;
  }
}

// Apply a framing fault to a frame (after sealing)
void frame_fault(Frame& f, int fault, std::mt19937_64& g) {
  switch (fault) {
    case kFaultUser: f.beats[g() % f.beats.size()].user = true; break;
    case kFaultShort: {
      size_t n = 1 + g() % 7;
      f.beats.resize(n);
      f.beats.back().last = true;
      break;
    }
    case kFaultLong: {
      f.beats.back().last = false;
      size_t extra = 1 + g() % 6;
      for (size_t i = 0; i < extra; ++i) f.beats.push_back({g(), 0xFF, i + 1 == extra, false});
      break;
    }
    case kFaultKeep: {
      Beat& b = f.beats[g() % f.beats.size()];
      b.keep = static_cast<uint8_t>(g() % 255);
      break;
    }
    case kFaultCrc: {
      int bit = static_cast<int>(g() % 512);
      f.beats[bit / 64].data ^= uint64_t{1} << (bit % 64);
      break;
    }
    default: break;
  }
}

bool is_frame_fault(int fault) { return fault <= kFaultCrc; }

// Build a frame with the given faults on the given session
Frame faulty_frame(Source& src, int session, const std::vector<int>& faults, uint32_t max_q) {
  std::mt19937_64& g = *src.rng;
  Record r = src.valid(session);
  for (int fault : faults) {
    if (!is_frame_fault(fault)) field_fault(r, fault, g, max_q);
  }
  seal(r);
  Frame f = frame_of(r);
  for (int fault : faults) {
    if (is_frame_fault(fault)) frame_fault(f, fault, g);
  }
  std::string label;
  for (int fault : faults) label += std::string(label.empty() ? "" : "+") + fault_name(fault);
  f.label = label.empty() ? "valid" : label;
  return f;
}

struct Suite {
  bw_tb::Tally tally;
  void record(const char* name, Bench& bench, bool ok) {
    tally.Record(name, ok && bench.errors() == 0);
    std::fflush(stdout);
    bench.clear_errors();
  }
};

}  // namespace

int main(int argc, char** argv) {
  const uint64_t seed = bw_tb::Seed(argc, argv);
  Verilated::commandArgs(argc, argv);
  bw_tb::Banner("bw_ing testbench", seed);

  // Check the reference CRC against the specification's example
  {
    Record r = make_record(1, 3, 0, 0, 5, 42, 0x1122334455667788ull, 10025000000ull, 100, 0);
    uint32_t crc = static_cast<uint32_t>(get_le(r.bytes + 60, 4));
    if (crc != 0x12258B06u || get_le(r.bytes, 8) != 0x0000000500000301ull) {
      std::printf("reference CRC does not match the specification example\n0 passed, 1 failed\n");
      return 1;
    }
  }

  Bench bench(seed);
  Suite suite;
  Source src(&bench.rng());
  std::mt19937_64& g = bench.rng();
  bench.set_max_quantity(1000000000u);
  bench.reset(4);

  // Valid records on every session
  {
    std::printf("test valid records\n");
    for (int i = 0; i < 64; ++i) {
      Frame f = frame_of(src.valid(i % kSessions));
      f.label = "valid";
      bench.queue(f);
    }
    for (int s = 0; s < kSessions; ++s) {
      Record r = make_record(kResync, s, 0, 0, 0, src.next_seq[s]++, 0, 0, 0, 0);
      Frame f = frame_of(r);
      f.label = "resync";
      bench.queue(f);
    }
    bool ok = bench.drain();
    bench.check_quarantine();
    suite.record("valid records", bench, ok);
  }

  // Every fault alone, on its own session so sequence state stays simple
  for (int fault = 0; fault < kFaultCount; ++fault) {
    std::printf("test fault %s alone\n", fault_name(fault));
    bench.reset(3);
    src.reset();
    for (int rep = 0; rep < 12; ++rep) {
      int s = static_cast<int>(g() % kSessions);
      bench.queue(faulty_frame(src, s, {fault}, 1000000000u));
      // A resync clears any quarantine so the next fault is seen alone
      Record r = make_record(kResync, s, 0, 0, 0, 500 + rep, 0, 0, 0, 0);
      src.next_seq[s] = 501 + rep;
      Frame f = frame_of(r);
      f.label = "resync";
      bench.queue(f);
    }
    bool ok = bench.drain();
    bench.check_quarantine();
    std::string name = std::string("fault ") + fault_name(fault);
    suite.record(name.c_str(), bench, ok);
  }

  // Boundary values of every checked field, for each kind
  {
    std::printf("test field corners\n");
    bench.reset(3);
    src.reset();
    const uint32_t max_q = 1000000000u;
    bench.set_max_quantity(max_q);
    auto rec = [&](int kind, int s, int side, int otype, int instr, uint32_t qty, uint32_t disp,
                   const std::string& label) {
      Record r = make_record(kind, s, side, otype, instr, src.next_seq[s]++, g(),
                             static_cast<uint64_t>(-static_cast<int64_t>(1 + g() % 1000)), qty, disp);
      Frame f = frame_of(r);
      f.label = label;
      bench.queue(f);
    };
    for (int kind : {kAdd, kModify}) {
      std::string k = kind == kAdd ? "add " : "modify ";
      rec(kind, 1, 0, 0, kNumInstruments - 1, max_q, max_q, k + "largest quantity and instrument");
      rec(kind, 1, 1, 1, 0, max_q + 1, 0, k + "quantity one above the maximum");
      rec(kind, 1, 0, 1, 0, 0xFFFFFFFFu, 0, k + "quantity all ones");
      rec(kind, 1, 1, 0, 0, 0, 0, k + "quantity zero");
      rec(kind, 1, 0, 0, 0, 1, 1, k + "quantity one, displayed one");
      rec(kind, 1, 0, 0, 0, 1, 2, k + "displayed one above quantity");
      rec(kind, 1, 0, 0, 0, 5, 0xFFFFFFFFu, k + "displayed all ones");
      rec(kind, 1, 0, 0, kNumInstruments, 0, 0xFFFFFFFFu, k + "instrument and quantity both bad");
      rec(kind, 1, 2, 0, kNumInstruments, 0, 0, k + "side, instrument and quantity bad");
      rec(kind, 1, 0, 255, 0, 10, 0, k + "order type 255");
      rec(kind, 1, 0, 0, 0xFFFF, 10, 0, k + "instrument 0xFFFF");
    }
    // Cancels ignore side, type and the quantities, and a resync also the instrument
    rec(kCancel, 2, 7, 9, 3, 0, 0xFFFFFFFFu, "cancel with unchecked fields out of range");
    rec(kCancel, 2, 0, 0, kNumInstruments, 0, 0, "cancel of an instrument out of range");
    rec(kResync, 3, 200, 200, 0xFFFF, 0, 9, "resync with unchecked fields out of range");
    // Sequence number at the top of its range, then wrapped to zero
    {
      Record r = make_record(kResync, 4, 0, 0, 0, 0xFFFFFFFEu, 0, 0, 0, 0);
      Frame f = frame_of(r);
      f.label = "resync to the top";
      bench.queue(f);
      src.next_seq[4] = 0xFFFFFFFFu;
      rec(kAdd, 4, 0, 0, 0, 10, 0, "sequence 0xFFFFFFFF");
      rec(kAdd, 4, 0, 0, 0, 10, 0, "sequence wrapped to 0");
    }
    // Frames one beat short and one beat long, and tkeep low in the last beat or byte 1 only
    for (int variant = 0; variant < 5; ++variant) {
      Record r = make_record(kAdd, 5, 0, 0, 1, src.next_seq[5], g(), 100, 10, 0);
      Frame f = frame_of(r);
      switch (variant) {
        case 0:
          f.beats.resize(7);
          f.beats.back().last = true;
          f.label = "seven beats";
          break;
        case 1:
          f.beats.back().last = false;
          f.beats.push_back({0, 0xFF, true, false});
          f.label = "nine beats";
          break;
        case 2:
          f.beats.back().keep = 0x7F;
          f.label = "last beat tkeep 0x7F";
          break;
        case 3:
          f.beats[0].keep = 0xFD;
          f.label = "first beat without byte 1";
          break;
        default:
          f.beats.resize(1);
          f.beats[0].last = true;
          f.beats[0].user = true;
          f.beats[0].keep = 0x01;
          f.label = "one byte with tuser";
          break;
      }
      bench.queue(f);
    }
    bool ok = bench.drain();
    bench.check_quarantine();
    suite.record("field corners", bench, ok);
  }

  // Order class in byte 6: each class with each order type, and the class among other faults
  {
    std::printf("test order class corners\n");
    bench.reset(3);
    src.reset();
    auto rec = [&](int kind, int s, int otype, int instr, uint32_t qty, int order_class, const std::string& label) {
      Record r = make_record(kind, s, static_cast<int>(g() & 1), otype, instr, src.next_seq[s]++, g(),
                             100000000ull, qty, 0, order_class);
      Frame f = frame_of(r);
      f.label = label;
      bench.queue(f);
    };
    for (int kind : {kAdd, kModify}) {
      std::string k = kind == kAdd ? "add " : "modify ";
      rec(kind, 1, 0, 3, 10, kRegular, k + "regular limit");
      rec(kind, 1, 1, 3, 10, kRegular, k + "regular market");
      rec(kind, 1, 0, 3, 10, kClosingOnly, k + "CO limit");
      rec(kind, 1, 1, 3, 10, kClosingOnly, k + "CO market");
      rec(kind, 1, 0, 3, 10, kImbalanceOnly, k + "IO limit");
      rec(kind, 1, 1, 3, 10, kImbalanceOnly, k + "IO market");
      rec(kind, 1, 2, 3, 10, kImbalanceOnly, k + "IO with order type 2");
      rec(kind, 1, 0, 3, 10, 3, k + "class 3");
      rec(kind, 1, 0, 3, 10, 255, k + "class 255");
      rec(kind, 1, 1, kNumInstruments, 0, kImbalanceOnly, k + "IO market, instrument and quantity bad");
      rec(kind, 1, 0, kNumInstruments, 10, kClosingOnly, k + "CO with instrument out of range");
      rec(kind, 1, 0, 3, 0, kImbalanceOnly, k + "IO limit with quantity zero");
      // A class that passes code 9 stays in the token behind a sequence reject
      Record gap = make_record(kind, 2, 0, 0, 3, src.next_seq[2] + 5, g(), 100, 10, 0, kImbalanceOnly);
      Frame f = frame_of(gap);
      f.label = k + "IO limit with a sequence gap";
      bench.queue(f);
      Record sync = make_record(kResync, 2, 0, 0, 0, 900, 0, 0, 0, 0);
      src.next_seq[2] = 901;
      f = frame_of(sync);
      f.label = "resync after the gap";
      bench.queue(f);
      // Byte 7 stays reserved beside a valid class
      Record seven = make_record(kind, 1, 0, 0, 3, src.next_seq[1]++, g(), 100, 10, 0, kClosingOnly);
      seven.bytes[7] = 1;
      seal(seven);
      f = frame_of(seven);
      f.label = k + "CO with byte 7 set";
      bench.queue(f);
    }
    rec(kCancel, 3, 0, 3, 0, kRegular, "cancel with byte 6 zero");
    rec(kCancel, 3, 0, 3, 0, kClosingOnly, "cancel with byte 6 one");
    rec(kCancel, 3, 0, 3, 0, kImbalanceOnly, "cancel with byte 6 two");
    rec(kResync, 4, 0, 0, 0, kImbalanceOnly, "resync with byte 6 two");
    rec(kAdd, 4, 0, 3, 10, kClosingOnly, "CO add after a resync that failed code 9");
    rec(5, 5, 0, 3, 10, kClosingOnly, "kind 5 with a class");
    bool ok = bench.drain();
    bench.check_quarantine();
    suite.record("order class corners", bench, ok);
  }

  // Faults in combination, so the lowest code must win
  {
    std::printf("test fault combinations\n");
    bench.reset(3);
    src.reset();
    for (int rep = 0; rep < 400; ++rep) {
      int s = static_cast<int>(g() % kSessions);
      std::vector<int> faults;
      int count = 2 + static_cast<int>(g() % 3);
      for (int k = 0; k < count; ++k) faults.push_back(static_cast<int>(g() % kFaultCount));
      bench.queue(faulty_frame(src, s, faults, 1000000000u));
      if (g() % 4 == 0) {
        Record r = make_record(kResync, s, 0, 0, 0, static_cast<uint32_t>(g()), 0, 0, 0, 0);
        src.next_seq[s] = static_cast<uint32_t>(get_le(r.bytes + 8, 4)) + 1;
        Frame f = frame_of(r);
        f.label = "resync";
        bench.queue(f);
      }
    }
    bool ok = bench.drain();
    bench.check_quarantine();
    suite.record("fault combinations", bench, ok);
  }

  // Sequence gap, quarantine, replay and resync per session
  {
    std::printf("test sequence rules\n");
    bench.reset(3);
    src.reset();
    auto rec = [&](int kind, int s, uint32_t seq, const char* label) {
      Frame f = frame_of(make_record(kind, s, 0, 0, 1, seq, 7, 100, 10, 0));
      f.label = label;
      bench.queue(f);
    };
    rec(kAdd, 2, 1, "seq 1");
    rec(kAdd, 2, 1, "replay of 1");
    rec(kAdd, 2, 3, "gap to 3");
    rec(kAdd, 2, 2, "quarantined");
    rec(kCancel, 5, 1, "other session unaffected");
    rec(kResync, 2, 10, "resync to 10");
    rec(kAdd, 2, 11, "seq 11 after resync");
    rec(kAdd, 2, 11, "replay of 11");
    rec(kAdd, 2, 0xFFFFFFFFu, "gap to max");
    rec(kResync, 2, 0xFFFFFFFFu, "resync to max");
    rec(kAdd, 2, 0, "wrap to 0");
    rec(kAdd, 2, 1, "after wrap");
    rec(kResync, 7, 0, "resync on a fresh session");
    rec(kAdd, 7, 1, "seq 1 after resync");
    // Resync with a bad reserved byte still resets the session
    Record r = make_record(kResync, 9, 0, 0, 0, 40, 0, 0, 0, 0);
    r.bytes[50] = 1;
    seal(r);
    Frame f = frame_of(r);
    f.label = "resync with reserved byte";
    bench.queue(f);
    rec(kAdd, 9, 41, "seq 41 after bad resync");
    // A consumed number stays consumed when a later check fails
    Record q = make_record(kAdd, 11, 0, 0, 1, 1, 7, 100, 0, 0);
    f = frame_of(q);
    f.label = "quantity zero consumes";
    bench.queue(f);
    rec(kAdd, 11, 2, "next number after a field reject");
    bool ok = bench.drain();
    bench.check_quarantine();
    suite.record("sequence rules", bench, ok);
  }

  // Full rate, back-to-back frames on one session, tready must stay high
  {
    std::printf("test full rate\n");
    bench.reset(3);
    src.reset();
    bench.knobs() = Knobs{0, 100, 100, true};
    for (int i = 0; i < 300; ++i) {
      Frame f = frame_of(src.valid(i < 150 ? 4 : static_cast<int>(g() % kSessions)));
      f.label = "full rate";
      bench.queue(f);
    }
    uint64_t start = bench.cycle();
    bool ok = bench.drain();
    uint64_t cycles = bench.cycle() - start;
    std::printf("  300 frames in %llu cycles\n", static_cast<unsigned long long>(cycles));
    if (cycles > 300 * 8 + 40) bench.fail("full-rate stream took too long");
    bench.knobs() = Knobs{};
    suite.record("full rate", bench, ok);
  }

  // Gaps in tvalid inside frames, and token backpressure
  {
    std::printf("test tvalid gaps and backpressure\n");
    bench.reset(3);
    src.reset();
    bench.knobs() = Knobs{40, 50, 60, false};
    for (int i = 0; i < 200; ++i) {
      Frame f = frame_of(src.valid(static_cast<int>(g() % kSessions)));
      f.label = "gaps";
      bench.queue(f);
    }
    bool ok = bench.drain();
    bench.knobs() = Knobs{};
    suite.record("tvalid gaps and backpressure", bench, ok);
  }

  // One-beat frames back to back
  {
    std::printf("test one-beat frames\n");
    bench.reset(3);
    src.reset();
    for (int i = 0; i < 100; ++i) {
      Frame f = frame_of(src.valid(static_cast<int>(g() % kSessions)));
      f.beats.resize(1);
      f.beats[0].last = true;
      if (g() & 1) f.beats[0].keep = 0x01;
      f.label = "one beat";
      bench.queue(f);
    }
    bool ok = bench.drain();
    suite.record("one-beat frames", bench, ok);
  }

  // Stamp queue fills when stamps are not popped
  {
    std::printf("test stamp queue full\n");
    bench.reset(3);
    src.reset();
    bench.knobs() = Knobs{0, 100, 0, false};
    for (int i = 0; i < 40; ++i) {
      Frame f = frame_of(src.valid(static_cast<int>(g() % kSessions)));
      f.label = "stamps";
      bench.queue(f);
    }
    for (int i = 0; i < 2000; ++i) bench.step();
    if (bench.tokens() != kStampDepth) bench.fail("tokens sent with stamps not popped");
    if (bench.outstanding_stamps() != kStampDepth) bench.fail("stamp queue not full");
    bench.knobs() = Knobs{};
    bool ok = bench.drain();
    suite.record("stamp queue full", bench, ok);
  }

  // Enable low holds every beat off
  {
    std::printf("test enable low\n");
    bench.reset(3);
    src.reset();
    bench.set_enable(false);
    for (int i = 0; i < 3; ++i) bench.queue(frame_of(src.valid(1)));
    for (int i = 0; i < 100; ++i) bench.step();
    if (bench.tokens() != 0) bench.fail("token while disabled");
    bench.set_enable(true);
    bool ok = bench.drain();
    if (bench.tokens() != 3) bench.fail("frames lost across enable");
    suite.record("enable low", bench, ok);
  }

  // Reset in mid-frame, then a frame in the first cycle after reset
  {
    std::printf("test reset in mid-frame\n");
    bool ok = true;
    for (int rep = 0; rep < 20; ++rep) {
      bench.reset(2);
      src.reset();
      bench.knobs() = Knobs{static_cast<int>(g() % 30), 100, 100, false};
      for (int i = 0; i < 3; ++i) bench.queue(frame_of(src.valid(static_cast<int>(g() % 4))));
      int run = 1 + static_cast<int>(g() % 30);
      for (int i = 0; i < run; ++i) bench.step();
      bench.reset(1 + static_cast<int>(g() % 3));
      src.reset();
      bench.knobs() = Knobs{};
      for (int i = 0; i < 4; ++i) {
        Frame f = frame_of(src.valid(static_cast<int>(g() % 4)));
        f.label = "after reset";
        bench.queue(f);
      }
      uint64_t before = bench.tokens();
      uint64_t beats_before = bench.beats_accepted();
      bench.step();
      if (bench.beats_accepted() != beats_before + 1) {
        bench.fail("beat not accepted in the first cycle after reset");
      }
      ok &= bench.drain();
      if (bench.tokens() != before + 4) bench.fail("tokens after reset");
      bench.check_quarantine();
    }
    suite.record("reset in mid-frame", bench, ok);
  }

  // Frame count across its wrap, with short frames to reach it quickly
  {
    std::printf("test frame count wrap\n");
    bench.reset(3);
    src.reset();
    bool ok = true;
    uint64_t checks_before = bench.count_checks_at_last();
    const int frames = 65536 + 64;
    for (int i = 0; i < frames && ok; ++i) {
      Frame f = frame_of(src.valid(static_cast<int>(g() % kSessions)));
      f.beats.resize(1 + static_cast<size_t>(g() % 2));
      f.beats.back().last = true;
      f.label = "count filler";
      bench.queue(f);
      if (i % 16384 == 16383) {
        ok &= bench.drain();
        std::printf("  %llu frames counted\n", static_cast<unsigned long long>(bench.frames_counted()));
      }
    }
    ok &= bench.drain();
    if (bench.frames_counted() != static_cast<uint64_t>(frames)) bench.fail("frames counted by the testbench");
    if ((bench.top()->frame_count & kFrameMask) != (frames & kFrameMask)) bench.fail("frame count after the wrap");
    if (bench.count_checks_at_last() == checks_before) bench.fail("no count check in a last-beat cycle");
    suite.record("frame count wrap", bench, ok);
  }

  // Random soak with faults, gaps and backpressure
  {
    std::printf("test random soak\n");
    bench.reset(3);
    src.reset();
    bench.set_max_quantity(static_cast<uint32_t>(1000 + g() % 1000000));
    bench.knobs() = Knobs{10, 80, 70, false};
    for (int i = 0; i < 20000; ++i) {
      int s = static_cast<int>(g() % 6);
      std::vector<int> faults;
      if (g() % 100 < 30) faults.push_back(static_cast<int>(g() % kFaultCount));
      if (g() % 100 < 10) faults.push_back(static_cast<int>(g() % kFaultCount));
      bench.queue(faulty_frame(src, s, faults, bench.model().max_quantity));
      if (g() % 50 == 0) {
        Record r = make_record(kResync, s, 0, 0, 0, static_cast<uint32_t>(g() % 100), 0, 0, 0, 0);
        src.next_seq[s] = static_cast<uint32_t>(get_le(r.bytes + 8, 4)) + 1;
        Frame f = frame_of(r);
        f.label = "resync";
        bench.queue(f);
      }
      if (i % 5000 == 4999) {
        bool ok = bench.drain();
        std::printf("  soak %d frames, %llu tokens\n", i + 1,
                    static_cast<unsigned long long>(bench.tokens()));
        if (!ok) break;
      }
    }
    bool ok = bench.drain();
    bench.check_quarantine();
    bench.knobs() = Knobs{};
    suite.record("random soak", bench, ok);
  }

  bench.top()->final();
  return suite.tally.Finish(bench.context());
}
