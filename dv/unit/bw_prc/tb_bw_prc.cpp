// Price unit testbench

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbw_prc.h"
#include "bw_tb.h"

namespace {

constexpr int kNumInstruments = 128;
constexpr int kTokWords = 12;
constexpr int kMaxInside = 16;
constexpr uint64_t kWatchdogCycles = 100000;
constexpr int kBandTicks = 2048;
constexpr int kRefIndex = 1024;
constexpr uint32_t kFrameMask = 0xFFFF;
// A free unit takes a due command within this many cycles
constexpr uint64_t kCmdDueCycles = 3;

using i128 = __int128;
using Token = std::array<uint32_t, kTokWords>;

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
constexpr Field kTokClass{361, 2};
constexpr Field kTokRsvd{363, 21};
constexpr Field kTokTick{319, 11};
constexpr Field kTokIsCmd{330, 1};
constexpr Field kTokCmd{331, 2};
constexpr Field kTokCmdRes{333, 2};
constexpr Field kTokInstrRaw{335, 16};
constexpr Field kTokKindRaw{351, 8};

enum { kKindAdd = 1, kKindCancel = 2, kKindModify = 3, kKindResync = 4 };
enum { kCmdConfigure = 1, kCmdOpen = 2, kCmdClose = 3 };
enum { kResOk = 0, kResBadConfig = 2 };
enum { kPlaceInBand = 0, kPlaceThrough = 1, kPlaceOutside = 2, kPlaceMarket = 3 };
enum { kRsnPriceRange = 12, kRsnOffTick = 13, kRsnLotSize = 14 };

uint64_t get_field(const uint32_t* w, Field f) {
  uint64_t v = 0;
  for (int i = 0; i < f.width; ++i) {
    int bit = f.lsb + i;
    if ((w[bit / 32] >> (bit % 32)) & 1u) v |= uint64_t{1} << i;
  }
  return v;
}

void set_field(uint32_t* w, Field f, uint64_t v) {
  for (int i = 0; i < f.width; ++i) {
    int bit = f.lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((v >> i) & 1u) w[bit / 32] |= mask;
    else w[bit / 32] &= ~mask;
  }
}

// Instrument configuration as software writes it
struct Config {
  int count = 1;
  int64_t lower[4] = {0, 0, 0, 0};
  uint32_t size[4] = {1, 1, 1, 1};
  uint64_t recip[4] = {0, 0, 0, 0};
  uint64_t base[4] = {0, 0, 0, 0};
  uint32_t lot = 1;
  uint64_t lot_recip = 0;
  int64_t max_price = 0;
  int64_t ref_price = 0;
};

uint64_t ceil_div_pow2(int shift, uint64_t d) {
  i128 num = i128{1} << shift;
  return static_cast<uint64_t>((num + d - 1) / d);
}

// Independent price conversion, exact division
struct Conversion {
  int reason = 0;
  i128 gtick = 0;
};

Conversion convert(const Config& c, int64_t price) {
  Conversion r;
  if (price < 0 || c.count < 1 || price < c.lower[0] || price >= c.max_price) {
    r.reason = kRsnPriceRange;
    return r;
  }
  int t = 0;
  for (int k = 0; k < c.count; ++k) {
    if (price >= c.lower[k]) t = k;
  }
  i128 offset = i128{price} - i128{c.lower[t]};
  if (offset >= (i128{1} << 40)) {
    r.reason = kRsnPriceRange;
    return r;
  }
  if (offset % c.size[t] != 0) {
    r.reason = kRsnOffTick;
    return r;
  }
  r.gtick = i128{static_cast<int64_t>(c.base[t])} + offset / c.size[t];
  return r;
}

struct InstrumentModel {
  bool configured = false;
  bool placed = false;
  Config config;
  i128 band_base = 0;
};

// Expected output with the bits that are free for this token
struct Expected {
  Token token;
  bool place_free = false;
  bool is_cmd = false;
  uint32_t frames = 0;
  std::string label;
};

struct Knobs {
  int ready_percent = 100;
  int tok_percent = 100;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vbw_prc>(ctx_.get());
    clock_ = std::make_unique<bw_tb::Clock<Vbw_prc>>(top_.get(), ctx_.get());
    for (int i = 0; i < kNumInstruments; ++i) closed_[i] = true;
  }

  std::mt19937_64& rng() { return rng_; }
  InstrumentModel& instrument(int i) { return model_[i]; }
  Knobs& knobs() { return knobs_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t taken() const { return taken_; }
  uint64_t emitted() const { return emitted_; }
  uint64_t first_take() const { return first_take_; }
  uint64_t last_take() const { return last_take_; }
  void mark_rate() {
    first_take_ = 0;
    last_take_ = 0;
    rate_taken_ = 0;
  }
  uint64_t rate_taken() const { return rate_taken_; }
  size_t waiting() const { return toks_.size(); }
  uint64_t records_taken() const { return records_taken_; }
  uint64_t records_out() const { return records_out_; }
  bool command_waiting() const { return cmd_valid_; }
  void set_due_check(bool on) { check_due_wait_ = on; }

  // Offer a command without waiting for it
  void offer_command(int code, int instr, const Config& cfg, const std::string& label, int ahead) {
    cmd_cfg_ = cfg;
    drive_config(cfg);
    cmd_valid_ = true;
    cmd_code_ = code;
    cmd_instr_ = instr;
    cmd_label_ = label;
    cmd_frames_ = static_cast<uint32_t>(records_taken_ + static_cast<uint64_t>(ahead)) & kFrameMask;
    cmd_due_since_ = 0;
    cmd_done_ = false;
  }

  void set_closed(int instr, bool closed) { closed_[instr] = closed; }

  void reset(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) step();
    top_->rst_n = 1;
    toks_.clear();
    tok_offered_ = false;
    cmd_valid_ = false;
    expected_.clear();
    taken_ = 0;
    emitted_ = 0;
    records_taken_ = 0;
    records_out_ = 0;
    for (int i = 0; i < kNumInstruments; ++i) {
      model_[i].configured = false;
      model_[i].placed = false;
      closed_[i] = true;
    }
  }

  void queue_token(const Token& t, const std::string& label) { toks_.push_back({t, label}); }

  // Issue one command behind the next `ahead` queued records (all of them when
  // negative) and wait until its token leaves
  bool command(int code, int instr, const Config& cfg, const std::string& label, int ahead = -1) {
    if (ahead < 0 || ahead > static_cast<int>(toks_.size())) ahead = static_cast<int>(toks_.size());
    cmd_cfg_ = cfg;
    drive_config(cfg);
    cmd_valid_ = true;
    cmd_code_ = code;
    cmd_instr_ = instr;
    cmd_label_ = label;
    cmd_frames_ = static_cast<uint32_t>(records_taken_ + static_cast<uint64_t>(ahead)) & kFrameMask;
    cmd_due_since_ = 0;
    cmd_done_ = false;
    bw_tb::Watchdog watchdog(kWatchdogCycles);
    watchdog.Start(cycle_);
    while (!cmd_done_) {
      if (watchdog.Expired(cycle_)) {
        fail("watchdog: command did not leave");
        return false;
      }
      step();
    }
    return true;
  }

  bool drain() {
    bw_tb::Watchdog watchdog(kWatchdogCycles);
    watchdog.Start(cycle_);
    while (!toks_.empty() || !expected_.empty() || cmd_valid_) {
      if (watchdog.Expired(cycle_)) {
        fail("watchdog: tokens still inside");
        return false;
      }
      step();
    }
    for (int i = 0; i < 4; ++i) step();
    return true;
  }

  void step() {
    Vbw_prc* t = top_.get();
    t->clk = 0;
    for (int i = 0; i < 4; ++i) {
      uint32_t w = 0;
      for (int b = 0; b < 32; ++b) w |= (closed_[32 * i + b] ? 1u : 0u) << b;
      t->instr_closed[i] = w;
    }
    bool offer_tok = !toks_.empty() && (tok_offered_ ||
                                        static_cast<int>(rng_() % 100) < knobs_.tok_percent);
    tok_offered_ = offer_tok;
    t->s_tok_valid = offer_tok;
    if (offer_tok) {
      for (int i = 0; i < kTokWords; ++i) t->s_tok_data[i] = toks_.front().token[i];
    } else {
      for (int i = 0; i < kTokWords; ++i) t->s_tok_data[i] = static_cast<uint32_t>(rng_());
    }
    t->s_cmd_valid = cmd_valid_;
    t->s_cmd_instrument = cmd_valid_ ? cmd_instr_ : static_cast<uint8_t>(rng_() & 0x7F);
    t->s_cmd_code = cmd_valid_ ? cmd_code_ : static_cast<uint8_t>(rng_() & 3);
    t->s_cmd_frames = cmd_valid_ ? cmd_frames_ : static_cast<uint16_t>(rng_());
    t->m_tok_ready = (static_cast<int>(rng_() % 100) < knobs_.ready_percent) ? 1 : 0;
    t->eval();

    bool rst = !t->rst_n;
    if (!rst) {
      bool take_tok = t->s_tok_valid && t->s_tok_ready;
      bool take_cmd = t->s_cmd_valid && t->s_cmd_ready;
      if (take_tok && take_cmd) fail("record and command taken together");
      uint32_t taken_low = static_cast<uint32_t>(records_taken_) & kFrameMask;
      bool due = cmd_valid_ && taken_low == cmd_frames_;
      if (take_tok && due) fail(cmd_label_ + ": record taken past a waiting command");
      if (take_cmd && !due) fail(cmd_label_ + ": command taken before its records");
      // With the output always ready the unit is free, so a due command goes at once
      if (due && !take_cmd && cmd_due_since_ == 0) cmd_due_since_ = cycle_;
      if (due && check_due_wait_ && cycle_ - cmd_due_since_ > kCmdDueCycles) {
        fail(cmd_label_ + ": due command not taken by a free unit");
        cmd_due_since_ = cycle_;
      }
      if (take_tok) {
        expected_.push_back(expect_record(toks_.front().token, toks_.front().label));
        toks_.pop_front();
        tok_offered_ = false;
        ++records_taken_;
        note_take();
      } else if (take_cmd) {
        expected_.push_back(expect_command());
        cmd_valid_ = false;
        cmd_due_since_ = 0;
        note_take();
      }
      if (t->m_tok_valid && t->m_tok_ready) check_output(t->m_tok_data.data());
      if (taken_ - emitted_ > kMaxInside) fail("more than 16 tokens inside");
    }

    clock_->Rise();
    ++cycle_;
  }

  void fail(const std::string& what) {
    ++errors_;
    if (errors_ <= 20) {
      std::printf("  error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_),
                  what.c_str());
    }
  }
  uint64_t errors() const { return errors_; }
  void clear_errors() { errors_ = 0; }
  Vbw_prc* top() { return top_.get(); }
  VerilatedContext* context() { return ctx_.get(); }

 private:
  void note_take() {
    ++taken_;
    ++rate_taken_;
    if (first_take_ == 0) first_take_ = cycle_;
    last_take_ = cycle_;
  }

  void drive_config(const Config& c) {
    Vbw_prc* t = top_.get();
    t->cfg_tier_count = static_cast<uint8_t>(c.count);
    uint32_t lower[8] = {}, size[4] = {}, recip[6] = {}, base[6] = {};
    for (int k = 0; k < 4; ++k) {
      set_field(lower, Field{64 * k, 64}, static_cast<uint64_t>(c.lower[k]));
      set_field(size, Field{32 * k, 32}, c.size[k]);
      set_field(recip, Field{41 * k, 41}, c.recip[k]);
      set_field(base, Field{42 * k, 42}, c.base[k]);
    }
    for (int i = 0; i < 8; ++i) t->cfg_tier_lower[i] = lower[i];
    for (int i = 0; i < 4; ++i) t->cfg_tier_size[i] = size[i];
    for (int i = 0; i < 6; ++i) t->cfg_tier_recip[i] = recip[i];
    for (int i = 0; i < 6; ++i) t->cfg_tier_base[i] = base[i];
    t->cfg_lot_size = c.lot;
    t->cfg_lot_recip = c.lot_recip;
    t->cfg_ref_price = static_cast<uint64_t>(c.ref_price);
    t->cfg_max_price = static_cast<uint64_t>(c.max_price);
  }

  // Expected record token, from the specification's conversion rules
  Expected expect_record(const Token& in, const std::string& label) {
    Expected e;
    e.token = in;
    e.label = label;
    const uint32_t* w = in.data();
    uint64_t kind = get_field(w, kTokKind);
    bool checked = get_field(w, kTokReason) == 0 && get_field(w, kTokIsCmd) == 0 &&
                   (kind == kKindAdd || kind == kKindModify);
    int instr = static_cast<int>(get_field(w, kTokInstr));
    const InstrumentModel& m = model_[instr];
    if (!checked) return e;
    // Cleared tables: no tier, so every limit price is out of range and no lot is checked
    if (!m.configured) {
      if (get_field(w, kTokOtype) == 0) {
        set_field(e.token.data(), kTokReason, kRsnPriceRange);
        set_field(e.token.data(), kTokPlace, kPlaceInBand);
        set_field(e.token.data(), kTokTick, 0);
      }
      return e;
    }
    uint32_t qty = static_cast<uint32_t>(get_field(w, kTokQty));
    uint32_t disp = static_cast<uint32_t>(get_field(w, kTokDisp));
    bool lot_ok = (qty % m.config.lot) == 0 && (disp % m.config.lot) == 0;
    int reason = 0;
    int place = kPlaceInBand;
    int tick = 0;
    if (get_field(w, kTokOtype) == 1) {
      if (!lot_ok) reason = kRsnLotSize;
      else place = kPlaceMarket;
    } else {
      Conversion c = convert(m.config, static_cast<int64_t>(get_field(w, kTokPrice)));
      if (c.reason != 0) {
        reason = c.reason;
      } else if (!lot_ok) {
        reason = kRsnLotSize;
      } else {
        e.place_free = !m.placed;
        i128 index = c.gtick - m.band_base;
        bool sell = get_field(w, kTokSide) == 1;
        if (index >= 0 && index < kBandTicks) {
          place = kPlaceInBand;
          tick = static_cast<int>(index);
        } else if ((index < 0) == sell) {
          place = kPlaceThrough;
        } else {
          place = kPlaceOutside;
        }
      }
    }
    set_field(e.token.data(), kTokReason, reason);
    set_field(e.token.data(), kTokPlace, place);
    set_field(e.token.data(), kTokTick, tick);
    return e;
  }

  // Expected command token, applying the command to the model
  Expected expect_command() {
    Expected e;
    e.token.fill(0);
    e.label = cmd_label_;
    e.is_cmd = true;
    e.frames = cmd_frames_;
    uint32_t* w = e.token.data();
    set_field(w, kTokIsCmd, 1);
    set_field(w, kTokCmd, cmd_code_);
    set_field(w, kTokInstr, cmd_instr_);
    set_field(w, kTokInstrRaw, cmd_instr_);
    set_field(w, kTokChannel, 16);
    InstrumentModel& m = model_[cmd_instr_];
    bool closed = closed_[cmd_instr_];
    if (cmd_code_ == kCmdOpen) {
      set_field(w, kTokPrice, static_cast<uint64_t>(cmd_cfg_.ref_price));
      if (closed) {
        Conversion c;
        if (m.configured) c = convert(m.config, cmd_cfg_.ref_price);
        if (!m.configured || c.reason != 0) {
          set_field(w, kTokCmdRes, kResBadConfig);
        } else {
          m.band_base = c.gtick - kRefIndex;
          m.placed = true;
        }
      }
    } else if (cmd_code_ == kCmdConfigure && closed) {
      m.configured = true;
      m.config = cmd_cfg_;
    }
    return e;
  }

  void check_output(const uint32_t* w) {
    ++emitted_;
    if (expected_.empty()) {
      fail("token out with nothing inside");
      return;
    }
    Expected e = expected_.front();
    expected_.pop_front();
    Token got;
    for (int i = 0; i < kTokWords; ++i) got[i] = w[i];
    if (e.place_free) {
      set_field(got.data(), kTokPlace, 0);
      set_field(got.data(), kTokTick, 0);
      set_field(e.token.data(), kTokPlace, 0);
      set_field(e.token.data(), kTokTick, 0);
    }
    if (got != e.token) {
      char buf[512];
      std::snprintf(buf, sizeof(buf),
                    "%s: got reason %llu place %llu tick %llu res %llu, want reason %llu place "
                    "%llu tick %llu res %llu",
                    e.label.c_str(), (unsigned long long)get_field(got.data(), kTokReason),
                    (unsigned long long)get_field(got.data(), kTokPlace),
                    (unsigned long long)get_field(got.data(), kTokTick),
                    (unsigned long long)get_field(got.data(), kTokCmdRes),
                    (unsigned long long)get_field(e.token.data(), kTokReason),
                    (unsigned long long)get_field(e.token.data(), kTokPlace),
                    (unsigned long long)get_field(e.token.data(), kTokTick),
                    (unsigned long long)get_field(e.token.data(), kTokCmdRes));
      fail(buf);
    }
    // A command leaves after exactly the records its count names
    if (e.is_cmd) {
      uint32_t out_low = static_cast<uint32_t>(records_out_) & kFrameMask;
      if (out_low != e.frames) {
        fail(e.label + ": command left after " + std::to_string(out_low) + " records, count " +
             std::to_string(e.frames));
      }
    } else {
      ++records_out_;
    }
    if (get_field(w, kTokIsCmd) == 1) cmd_done_ = true;
  }

  struct Pending {
    Token token;
    std::string label;
  };

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<bw_tb::Clock<Vbw_prc>> clock_;
  std::unique_ptr<Vbw_prc> top_;
  InstrumentModel model_[kNumInstruments];
  bool closed_[kNumInstruments];
  Knobs knobs_;
  std::deque<Pending> toks_;
  bool tok_offered_ = false;
  std::deque<Expected> expected_;
  bool cmd_valid_ = false;
  bool cmd_done_ = false;
  uint32_t cmd_frames_ = 0;
  uint64_t cmd_due_since_ = 0;
  bool check_due_wait_ = false;
  uint64_t records_taken_ = 0;
  uint64_t records_out_ = 0;
  int cmd_code_ = 0;
  int cmd_instr_ = 0;
  std::string cmd_label_;
  Config cmd_cfg_;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
  uint64_t taken_ = 0;
  uint64_t emitted_ = 0;
  uint64_t first_take_ = 0;
  uint64_t last_take_ = 0;
  uint64_t rate_taken_ = 0;
};

// Random tier configuration with continuous global ticks
Config random_config(std::mt19937_64& g) {
  static const uint32_t sizes[] = {1, 5, 10, 25, 100, 1000, 12345, 1000000, 50000000};
  Config c;
  c.count = 1 + static_cast<int>(g() % 4);
  c.lower[0] = static_cast<int64_t>(g() % 100000000000ull);
  c.base[0] = g() % (uint64_t{1} << 41);
  // Put some bases just below a carry out of the adders' low half
  if (g() & 1) c.base[0] = ((g() % (uint64_t{1} << 19)) << 22) + (uint64_t{1} << 22) - 1 - g() % 3000;
  for (int t = 0; t < 4; ++t) {
    c.size[t] = (g() % 4 == 0) ? static_cast<uint32_t>(1 + g() % 0xFFFFFFFFull)
                               : sizes[g() % 9];
    c.recip[t] = ceil_div_pow2(40, c.size[t]);
    if (t > 0) {
      uint64_t ticks = 1 + g() % 5000;
      c.lower[t] = c.lower[t - 1] + static_cast<int64_t>(ticks * c.size[t - 1]);
      c.base[t] = c.base[t - 1] + ticks;
    }
  }
  c.lot = (g() % 3 == 0) ? 1 : static_cast<uint32_t>(1 + g() % 1000);
  c.lot_recip = ceil_div_pow2(32, c.lot);
  c.max_price = c.lower[c.count - 1] +
                static_cast<int64_t>((1 + g() % 100000) * c.size[c.count - 1]);
  if (g() % 4 == 0) c.max_price = c.lower[c.count - 1] + (int64_t{1} << 41);
  return c;
}

// Price at a global tick, searching the tiers from the top
bool price_of_gtick(const Config& c, i128 gtick, int64_t* price) {
  for (int t = c.count - 1; t >= 0; --t) {
    if (gtick >= i128{static_cast<int64_t>(c.base[t])}) {
      i128 p = i128{c.lower[t]} + (gtick - i128{static_cast<int64_t>(c.base[t])}) * c.size[t];
      if (p > i128{INT64_MAX}) return false;
      *price = static_cast<int64_t>(p);
      return true;
    }
  }
  return false;
}

Token record_token(std::mt19937_64& g, int instr, int kind, int side, int otype, int64_t price,
                   uint32_t qty) {
  Token t;
  for (auto& w : t) w = static_cast<uint32_t>(g());
  uint32_t* w = t.data();
  set_field(w, kTokKind, kind);
  set_field(w, kTokReason, 0);
  set_field(w, kTokChannel, g() % 16);
  set_field(w, kTokSession, g() % 16);
  set_field(w, kTokInstr, instr);
  set_field(w, kTokSide, side);
  set_field(w, kTokOtype, otype);
  set_field(w, kTokPrice, static_cast<uint64_t>(price));
  set_field(w, kTokQty, qty);
  set_field(w, kTokDisp, 0);
  set_field(w, kTokPlace, 0);
  set_field(w, kTokTick, 0);
  set_field(w, kTokIsCmd, 0);
  set_field(w, kTokCmd, 0);
  set_field(w, kTokCmdRes, 0);
  set_field(w, kTokInstrRaw, instr);
  set_field(w, kTokKindRaw, kind);
  // Ingress passes the class of an add or modify, and never an IO market order
  int order_class = (kind == kKindAdd || kind == kKindModify) ? static_cast<int>(g() % 3) : 0;
  if (order_class == 2 && otype == 1) order_class = 1;
  set_field(w, kTokClass, order_class);
  set_field(w, kTokRsvd, 0);
  return t;
}

// Price near an interesting point of the instrument's grid
int64_t pick_price(std::mt19937_64& g, const InstrumentModel& m, std::string* label) {
  const Config& c = m.config;
  int64_t p = 0;
  switch (g() % 10) {
    case 0: case 1: case 2: {
      i128 index = static_cast<i128>(g() % (kBandTicks + 60)) - 30;
      *label = "band";
      if (price_of_gtick(c, m.band_base + index, &p)) return p;
      return c.lower[0];
    }
    case 3: {
      static const int edges[] = {-1, 0, 2047, 2048};
      *label = "band edge";
      if (price_of_gtick(c, m.band_base + edges[g() % 4], &p)) return p;
      return c.lower[0];
    }
    case 4: {
      int t = static_cast<int>(g() % c.count);
      static const int64_t deltas[] = {0, -1, 1};
      int64_t d = deltas[g() % 3];
      if (g() & 1) d = (g() & 1) ? static_cast<int64_t>(c.size[t]) : -static_cast<int64_t>(c.size[t > 0 ? t - 1 : 0]);
      *label = "tier boundary";
      return c.lower[t] + d;
    }
    case 5: {
      *label = "off tick by one";
      if (price_of_gtick(c, m.band_base + static_cast<i128>(g() % kBandTicks), &p)) {
        return p + ((g() & 1) ? 1 : -1);
      }
      return c.lower[0] + 1;
    }
    case 6:
      *label = "negative";
      return -static_cast<int64_t>(1 + g() % 1000000000000ull);
    case 7: {
      static const int64_t deltas[] = {0, -1, 1};
      *label = "max price";
      return c.max_price + deltas[g() % 3] -
             ((g() & 1) ? static_cast<int64_t>(c.size[c.count - 1]) : 0);
    }
    case 8: {
      int t = c.count - 1;
      *label = "offset limit";
      int64_t span = static_cast<int64_t>(((int64_t{1} << 40) / c.size[t]) * c.size[t]);
      return c.lower[t] + span + ((g() & 1) ? 0 : static_cast<int64_t>(c.size[t]));
    }
    default:
      *label = "random";
      return static_cast<int64_t>(g());
  }
}

struct Suite {
  bw_tb::Tally tally;
  void record(const char* name, Bench& b, bool ok) {
    tally.Record(name, ok && b.errors() == 0);
    std::fflush(stdout);
    b.clear_errors();
  }
};

// Configure and open a set of instruments with good references
bool setup_instruments(Bench& b, int first, int count) {
  std::mt19937_64& g = b.rng();
  bool ok = true;
  for (int i = first; i < first + count; ++i) {
    b.set_closed(i, true);
    Config c = random_config(g);
    ok &= b.command(kCmdConfigure, i, c, "configure");
    // Reference on tick, inside tier range and below max
    int t = static_cast<int>(g() % c.count);
    int64_t limit = (t + 1 < c.count) ? c.lower[t + 1] : c.max_price;
    int64_t steps = (limit - c.lower[t]) / c.size[t];
    int64_t offset_steps = ((int64_t{1} << 40) - 1) / c.size[t];
    if (steps > offset_steps) steps = offset_steps;
    if (steps > 1) steps = 1 + static_cast<int64_t>(g() % static_cast<uint64_t>(steps - 1));
    else steps = 0;
    c.ref_price = c.lower[t] + steps * c.size[t];
    if (c.ref_price - c.lower[t] >= (int64_t{1} << 40)) c.ref_price = c.lower[t];
    ok &= b.command(kCmdOpen, i, c, "open");
    b.set_closed(i, false);
  }
  return ok;
}

void random_records(Bench& b, int count, int instruments) {
  std::mt19937_64& g = b.rng();
  for (int n = 0; n < count; ++n) {
    int instr = static_cast<int>(g() % instruments);
    const InstrumentModel& m = b.instrument(instr);
    std::string label;
    int64_t price = m.configured ? pick_price(g, m, &label) : static_cast<int64_t>(g());
    uint32_t lot = m.configured ? m.config.lot : 1;
    uint32_t qty = lot * static_cast<uint32_t>(1 + g() % 1000);
    if (g() % 8 == 0) {
      qty += 1 + static_cast<uint32_t>(g() % 7);
      label += " lot";
    }
    int kind = (g() % 4 == 0) ? kKindModify : kKindAdd;
    int otype = (g() % 6 == 0) ? 1 : 0;
    Token t = record_token(g, instr, kind, static_cast<int>(g() & 1), otype, price, qty);
    switch (g() % 6) {
      case 0:
      case 1: {
        uint32_t lots = qty / lot;
        set_field(t.data(), kTokDisp, lot * static_cast<uint32_t>(g() % (lots + 1)));
        label += " iceberg";
        break;
      }
      case 2:
        set_field(t.data(), kTokDisp, lot + 1 + static_cast<uint32_t>(g() % 5));
        label += " display lot";
        break;
      case 3:
        set_field(t.data(), kTokDisp, static_cast<uint32_t>(g()));
        label += " display any";
        break;
      default: break;
    }
    switch (g() % 10) {
      case 0:
        set_field(t.data(), kTokKind, (g() & 1) ? kKindCancel : kKindResync);
        label = "pass kind";
        break;
      case 1:
        set_field(t.data(), kTokReason, 1 + g() % 11);
        label = "pass reject";
        break;
      default: break;
    }
    b.queue_token(t, label);
  }
}

}  // namespace

int main(int argc, char** argv) {
  const uint64_t seed = bw_tb::Seed(argc, argv);
  Verilated::commandArgs(argc, argv);
  bw_tb::Banner("bw_prc testbench", seed);

  Bench b(seed);
  Suite suite;
  std::mt19937_64& g = b.rng();
  b.reset(4);

  // Records of instruments never configured: limit prices are out of range, the rest pass
  {
    std::printf("test unconfigured instruments\n");
    random_records(b, 100, kNumInstruments);
    bool ok = b.drain();
    suite.record("unconfigured instruments", b, ok);
  }

  // Configure and open, then price random records
  {
    std::printf("test configure and open\n");
    bool ok = setup_instruments(b, 0, 24);
    suite.record("configure and open", b, ok);
  }
  {
    std::printf("test random prices\n");
    random_records(b, 20000, 24);
    bool ok = b.drain();
    suite.record("random prices", b, ok);
  }

  // Band edges and one tick beyond, both sides, in every tier layout
  {
    std::printf("test band edges\n");
    for (int instr = 0; instr < 24; ++instr) {
      const InstrumentModel& m = b.instrument(instr);
      static const int edges[] = {-2, -1, 0, 1, 1023, 1024, 1025, 2046, 2047, 2048, 2049};
      for (int e : edges) {
        int64_t p;
        if (!price_of_gtick(m.config, m.band_base + e, &p)) continue;
        for (int side = 0; side < 2; ++side) {
          Token t = record_token(g, instr, kKindAdd, side, 0, p, m.config.lot);
          b.queue_token(t, "edge " + std::to_string(e));
        }
      }
    }
    bool ok = b.drain();
    suite.record("band edges", b, ok);
  }

  // IO adds and modifies around the band edges keep their class and get the place that the
  // phase check refuses through or outside the band
  {
    std::printf("test IO placement\n");
    for (int instr = 0; instr < 24; ++instr) {
      const InstrumentModel& m = b.instrument(instr);
      static const int edges[] = {-1, 0, 2047, 2048};
      for (int e : edges) {
        int64_t p;
        if (!price_of_gtick(m.config, m.band_base + e, &p)) continue;
        for (int side = 0; side < 2; ++side) {
          for (int kind : {kKindAdd, kKindModify}) {
            Token t = record_token(g, instr, kind, side, 0, p, m.config.lot);
            set_field(t.data(), kTokClass, 2);
            b.queue_token(t, "IO edge " + std::to_string(e));
          }
        }
      }
    }
    bool ok = b.drain();
    suite.record("IO placement", b, ok);
  }

  // Tier boundaries and off tick by one unit
  {
    std::printf("test tier boundaries\n");
    for (int instr = 0; instr < 24; ++instr) {
      const Config& c = b.instrument(instr).config;
      for (int t = 0; t < c.count; ++t) {
        for (int64_t d : {int64_t{-1}, int64_t{0}, int64_t{1}, static_cast<int64_t>(c.size[t]),
                          -static_cast<int64_t>(c.size[t > 0 ? t - 1 : 0])}) {
          Token tok = record_token(g, instr, kKindAdd, 0, 0, c.lower[t] + d, c.lot);
          b.queue_token(tok, "tier " + std::to_string(t) + " delta " + std::to_string(d));
        }
      }
    }
    bool ok = b.drain();
    suite.record("tier boundaries", b, ok);
  }

  // Negative prices, maximum price and lot failures
  {
    std::printf("test range and lot\n");
    for (int instr = 0; instr < 24; ++instr) {
      const Config& c = b.instrument(instr).config;
      b.queue_token(record_token(g, instr, kKindAdd, 0, 0, -1, c.lot), "minus one");
      b.queue_token(record_token(g, instr, kKindAdd, 1, 0, INT64_MIN, c.lot), "most negative");
      b.queue_token(record_token(g, instr, kKindAdd, 0, 0, c.max_price, c.lot), "at max");
      b.queue_token(
          record_token(g, instr, kKindAdd, 0, 0, c.max_price - c.size[c.count - 1], c.lot),
          "one tick below max");
      b.queue_token(record_token(g, instr, kKindAdd, 0, 0, c.lower[0], c.lot + 1), "lot plus one");
      b.queue_token(record_token(g, instr, kKindAdd, 0, 1, 0, c.lot * 3 + (c.lot > 1 ? 1 : 0)),
                    "market lot");
      b.queue_token(record_token(g, instr, kKindModify, 1, 1, -5, c.lot * 7), "market modify");
    }
    bool ok = b.drain();
    suite.record("range and lot", b, ok);
  }

  // Commands: bad references keep the old band, open instruments change nothing
  {
    std::printf("test commands\n");
    bool ok = true;
    for (int instr = 24; instr < 40; ++instr) {
      Config c = random_config(g);
      b.set_closed(instr, true);
      c.ref_price = c.lower[0];
      ok &= b.command(kCmdOpen, instr, c, "open unconfigured");
      ok &= b.command(kCmdConfigure, instr, c, "configure");
      ok &= b.command(kCmdOpen, instr, c, "open at tier 0 bound");
      Config bad = c;
      bad.ref_price = c.lower[0] + 1;
      if (c.size[0] > 1) ok &= b.command(kCmdOpen, instr, bad, "open off tick");
      bad.ref_price = c.max_price;
      ok &= b.command(kCmdOpen, instr, bad, "open at max");
      bad.ref_price = -100;
      ok &= b.command(kCmdOpen, instr, bad, "open negative");
      ok &= b.command(kCmdClose, instr, c, "close passes");
      b.set_closed(instr, false);
      Config other = random_config(g);
      ok &= b.command(kCmdConfigure, instr, other, "configure while open");
      // A reference that would convert under the stored tiers must still be ignored
      other.ref_price = c.lower[0] + c.size[0];
      ok &= b.command(kCmdOpen, instr, other, "open while open");
    }
    random_records(b, 600, 40);
    ok &= b.drain();
    suite.record("commands", b, ok);
  }

  // Commands merged into a record stream
  {
    std::printf("test commands among records\n");
    bool ok = true;
    b.knobs() = Knobs{70, 80};
    random_records(b, 400, 40);
    for (int i = 0; i < 8; ++i) {
      int instr = 40 + i;
      b.set_closed(instr, true);
      Config c = random_config(g);
      c.ref_price = c.lower[0];
      ok &= b.command(kCmdConfigure, instr, c, "configure in stream");
      ok &= b.command(kCmdOpen, instr, c, "open in stream");
      b.set_closed(instr, false);
    }
    ok &= b.drain();
    random_records(b, 400, 48);
    ok &= b.drain();
    b.knobs() = Knobs{};
    suite.record("commands among records", b, ok);
  }

  // A command goes in behind the records counted before it, while later ones wait
  {
    std::printf("test command under a full record stream\n");
    bool ok = true;
    b.knobs() = Knobs{100, 100};
    random_records(b, 600, 48);
    for (int i = 0; i < 4; ++i) b.step();
    for (int i = 0; i < 4; ++i) {
      int instr = 48 + i;
      b.set_closed(instr, true);
      Config c = random_config(g);
      c.ref_price = c.lower[0];
      uint64_t start = b.cycle();
      ok &= b.command(kCmdConfigure, instr, c, "configure in full stream", static_cast<int>(g() % 30));
      ok &= b.command(kCmdOpen, instr, c, "open in full stream", static_cast<int>(g() % 30));
      b.set_closed(instr, false);
      std::printf("  two commands in %llu cycles, %zu records still waiting\n",
                  static_cast<unsigned long long>(b.cycle() - start), b.waiting());
      if (b.waiting() == 0) b.fail("command waited for the whole record stream");
    }
    ok &= b.drain();
    suite.record("command under a full record stream", b, ok);
  }

  // A command behind a backlog of records leaves after exactly those records
  {
    std::printf("test command behind a record backlog\n");
    bool ok = true;
    b.knobs() = Knobs{100, 100};
    b.set_due_check(true);
    random_records(b, 40, 48);
    ok &= b.command(kCmdClose, 60, b.instrument(60).config, "close behind 40 records");
    if (b.waiting() != 0) b.fail("records left behind a command counted after them");
    random_records(b, 40, 48);
    uint64_t start_taken = b.records_taken();
    b.offer_command(kCmdClose, 61, b.instrument(61).config, "close behind 25 of 40 records", 25);
    uint64_t start = b.cycle();
    while (b.command_waiting() && b.cycle() - start < kWatchdogCycles) b.step();
    if (b.records_taken() - start_taken != 25) b.fail("command taken after the wrong record");
    if (b.waiting() != 15) b.fail("records behind the command did not wait");
    ok &= b.drain();
    // Slow output: records still ahead of the command, none behind it
    b.set_due_check(false);
    b.knobs() = Knobs{20, 60};
    random_records(b, 30, 48);
    ok &= b.command(kCmdClose, 62, b.instrument(62).config, "close behind a stalled backlog", 18);
    ok &= b.drain();
    b.knobs() = Knobs{};
    suite.record("command behind a record backlog", b, ok);
  }

  // A command with nothing ahead goes straight in, even with a record offered
  {
    std::printf("test command with no records pending\n");
    bool ok = true;
    b.knobs() = Knobs{100, 100};
    b.set_due_check(true);
    ok &= b.drain();
    for (int i = 0; i < 8; ++i) {
      uint64_t start = b.cycle();
      ok &= b.command(kCmdClose, 63, b.instrument(63).config, "close with no records");
      if (b.cycle() - start > 40) b.fail("command with no records pending was delayed");
    }
    // The record whose last beat lands in the command's own cycle is not counted,
    // so it is offered at once yet goes behind the command
    for (int i = 0; i < 8; ++i) {
      random_records(b, 1 + static_cast<int>(g() % 3), 48);
      uint64_t taken = b.records_taken();
      b.offer_command(kCmdClose, 64 + i, b.instrument(64 + i).config, "close ahead of an offered record", 0);
      uint64_t start = b.cycle();
      while (b.command_waiting() && b.cycle() - start < kWatchdogCycles) b.step();
      if (b.records_taken() != taken) b.fail("record overtook a command that was ahead of it");
      ok &= b.drain();
    }
    b.set_due_check(false);
    b.knobs() = Knobs{};
    suite.record("command with no records pending", b, ok);
  }

  // The record count wraps at 16 bits
  {
    std::printf("test record count wrap\n");
    bool ok = true;
    b.knobs() = Knobs{100, 100};
    uint32_t low = static_cast<uint32_t>(b.records_taken()) & kFrameMask;
    uint32_t fill = (kFrameMask + 1 - 10 - low) & kFrameMask;
    while (fill > 0 && ok) {
      uint32_t chunk = fill > 20000 ? 20000 : fill;
      for (uint32_t n = 0; n < chunk; ++n) {
        Token t = record_token(g, static_cast<int>(g() % 48), kKindCancel, 0, 0, 0, 1);
        b.queue_token(t, "wrap filler");
      }
      ok &= b.drain();
      fill -= chunk;
    }
    std::printf("  %llu records taken before the wrap\n",
                static_cast<unsigned long long>(b.records_taken()));
    b.set_due_check(true);
    random_records(b, 24, 48);
    ok &= b.command(kCmdClose, 70, b.instrument(70).config, "close across the wrap", 16);
    ok &= b.command(kCmdClose, 71, b.instrument(71).config, "close after the wrap", 4);
    ok &= b.drain();
    if ((b.records_taken() & kFrameMask) >= 0x100) b.fail("record count did not wrap");
    random_records(b, 200, 48);
    ok &= b.command(kCmdClose, 72, b.instrument(72).config, "close past the wrap", 150);
    ok &= b.drain();
    b.set_due_check(false);
    b.knobs() = Knobs{};
    suite.record("record count wrap", b, ok);
  }

  // Displayed quantities on and off the lot, for adds and modifies of both types
  {
    std::printf("test displayed quantity lot\n");
    for (int instr = 0; instr < 24; ++instr) {
      const InstrumentModel& m = b.instrument(instr);
      const Config& c = m.config;
      int64_t p = c.lower[0];
      price_of_gtick(c, m.band_base + 1024, &p);
      uint32_t qty = c.lot * 40;
      const uint32_t disps[] = {0, c.lot, c.lot - 1, c.lot + 1, qty, qty - 1, c.lot * 39, 0xFFFFFFFFu,
                                (0xFFFFFFFFu / c.lot) * c.lot};
      for (uint32_t d : disps) {
        for (int kind : {kKindAdd, kKindModify}) {
          for (int otype = 0; otype < 2; ++otype) {
            Token t = record_token(g, instr, kind, otype, otype, p, qty);
            set_field(t.data(), kTokDisp, d);
            b.queue_token(t, "display " + std::to_string(d) + " lot " + std::to_string(c.lot));
          }
        }
      }
      // Largest quantities on and off the lot
      uint32_t top = (0xFFFFFFFFu / c.lot) * c.lot;
      b.queue_token(record_token(g, instr, kKindAdd, 0, 0, p, top), "largest lot multiple");
      b.queue_token(record_token(g, instr, kKindModify, 1, 1, p, 0xFFFFFFFFu), "largest quantity");
      b.queue_token(record_token(g, instr, kKindModify, 0, 0, p, top - 1), "below largest multiple");
    }
    bool ok = b.drain();
    suite.record("displayed quantity lot", b, ok);
  }

  // Throughput: one record every three cycles with the output ready
  {
    std::printf("test throughput\n");
    b.knobs() = Knobs{100, 100};
    random_records(b, 2000, 48);
    b.mark_rate();
    bool ok = b.drain();
    uint64_t span = b.last_take() - b.first_take();
    std::printf("  %llu items taken over %llu cycles\n",
                static_cast<unsigned long long>(b.rate_taken()),
                static_cast<unsigned long long>(span));
    if (span > 3 * (b.rate_taken() - 1)) b.fail("below one record every three cycles");
    suite.record("throughput", b, ok);
  }

  // Output backpressure
  {
    std::printf("test backpressure\n");
    b.knobs() = Knobs{30, 100};
    random_records(b, 1500, 48);
    bool ok = b.drain();
    b.knobs() = Knobs{};
    suite.record("backpressure", b, ok);
  }

  // Reset in mid-traffic clears the configured flags, then a token right after
  {
    std::printf("test reset in mid-traffic\n");
    b.knobs() = Knobs{60, 90};
    random_records(b, 200, 48);
    for (int i = 0; i < 150; ++i) b.step();
    b.reset(2);
    b.knobs() = Knobs{60, 100};
    random_records(b, 50, 48);
    b.step();
    if (b.taken() != 1) b.fail("token not taken in the first cycle after reset");
    bool ok = b.drain();
    // Tier entries survive reset but the instrument counts as unconfigured
    for (int instr = 0; instr < 4; ++instr) {
      Config c = b.instrument(instr).config;
      c.ref_price = c.lower[0];
      ok &= b.command(kCmdOpen, instr, c, "open after reset");
    }
    ok &= setup_instruments(b, 0, 8);
    random_records(b, 300, 8);
    ok &= b.drain();
    b.knobs() = Knobs{};
    suite.record("reset in mid-traffic", b, ok);
  }

  b.top()->final();
  return suite.tally.Finish(b.context());
}
