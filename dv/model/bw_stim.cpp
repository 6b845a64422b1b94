// Record and configuration builders
#include "bw_stim.h"

#include <cstdio>
#include <cstring>

namespace bw {

namespace {

void put(uint8_t* p, uint64_t value, int bytes) {
  for (int i = 0; i < bytes; ++i) p[i] = uint8_t(value >> (8 * i));
}

}  // namespace

void build_record(const RecordFields& f, uint8_t b[kRecordBytes]) {
  std::memset(b, 0, kRecordBytes);
  b[0] = uint8_t(f.kind);
  b[1] = uint8_t(f.session);
  b[2] = uint8_t(f.side);
  b[3] = uint8_t(f.otype);
  put(b + 4, uint64_t(f.instrument), 2);
  b[kClassByte] = uint8_t(f.order_class);
  put(b + 8, f.seq, 4);
  put(b + 16, f.coid, 8);
  put(b + 24, uint64_t(f.price), 8);
  put(b + 32, f.qty, 4);
  put(b + 36, f.disp, 4);
  seal_record(b);
}

InstrSetup default_setup(int64_t ref_price) {
  InstrSetup s;
  s.tier_count = 1;
  s.tiers[0].lower = 0;
  s.tiers[0].tick_size = 1000000;  // 0.01
  s.tiers[0].recip = tick_recip(s.tiers[0].tick_size);
  s.tiers[0].base_tick = 0;
  s.lot_size = 1;
  s.max_price = 5000 * kPriceScale;
  s.collar_low = 0;
  s.collar_high = kBandTicks - 1;
  s.ext_step = 10;
  s.ext_max = 2;
  s.ext_duration = 2000;
  s.ref_price = ref_price;
  s.end = uint64_t(1) << 62;
  return s;
}

std::vector<std::pair<uint32_t, uint32_t>> staging_writes(const InstrSetup& s) {
  std::vector<std::pair<uint32_t, uint32_t>> w;
  auto w64 = [&](uint32_t addr, uint64_t value) {
    w.push_back({addr, uint32_t(value)});
    w.push_back({addr + 4, uint32_t(value >> 32)});
  };
  w.push_back({REG_TIER_COUNT, uint32_t(s.tier_count)});
  w.push_back({REG_LOT_SIZE, s.lot_size});
  w64(REG_LOT_RECIP, lot_recip(s.lot_size));
  w64(REG_REF_PRICE, uint64_t(s.ref_price));
  w64(REG_MAX_PRICE, uint64_t(s.max_price));
  w.push_back({REG_COLLAR, uint32_t(s.collar_low) | (uint32_t(s.collar_high) << 16)});
  w.push_back({REG_EXTENSION, uint32_t(s.ext_step) | (uint32_t(s.ext_max) << 16)});
  w64(REG_EXT_DURATION, s.ext_duration);
  w64(REG_END, s.end);
  for (int t = 0; t < kTiers; ++t) {
    uint32_t base = REG_TIER_BASE + REG_TIER_STRIDE * t;
    w64(base, uint64_t(s.tiers[t].lower));
    w.push_back({base + 0x08, s.tiers[t].tick_size});
    w64(base + 0x0C, s.tiers[t].recip);
    w64(base + 0x14, s.tiers[t].base_tick);
  }
  if (s.auction_kind >= 0) w.push_back({REG_AUCTION_KIND, uint32_t(s.auction_kind)});
  return w;
}

bool parse_price(const std::string& text, int64_t* price) {
  if (text.empty()) return false;
  size_t i = 0;
  bool negative = false;
  if (text[0] == '-') {
    negative = true;
    i = 1;
  }
  int64_t whole = 0;
  int64_t frac = 0;
  int frac_digits = 0;
  bool dot = false;
  bool any = false;
  for (; i < text.size(); ++i) {
    char c = text[i];
    if (c == '.' && !dot) {
      dot = true;
    } else if (c >= '0' && c <= '9') {
      any = true;
      if (dot) {
        if (frac_digits >= 8) return false;
        frac = frac * 10 + (c - '0');
        ++frac_digits;
      } else {
        whole = whole * 10 + (c - '0');
      }
    } else {
      return false;
    }
  }
  if (!any) return false;
  while (frac_digits < 8) {
    frac *= 10;
    ++frac_digits;
  }
  int64_t value = whole * kPriceScale + frac;
  *price = negative ? -value : value;
  return true;
}

std::string format_price(int64_t price) {
  char text[48];
  bool negative = price < 0;
  uint64_t magnitude = negative ? uint64_t(-price) : uint64_t(price);
  std::snprintf(text, sizeof text, "%s%llu.%08llu", negative ? "-" : "",
                (unsigned long long)(magnitude / kPriceScale), (unsigned long long)(magnitude % kPriceScale));
  return text;
}


// ---------------------------------------------------------------------------
// Price grid of a setup

bool setup_global_tick(const InstrSetup& setup, int64_t price, int64_t* global_tick) {
  if (setup.tier_count < 1 || price < setup.tiers[0].lower) return false;
  int tier = 0;
  for (int t = 1; t < setup.tier_count; ++t)
    if (price >= setup.tiers[t].lower) tier = t;
  const Tier& tr = setup.tiers[tier];
  int64_t offset = price - tr.lower;
  if (tr.tick_size == 0 || offset % int64_t(tr.tick_size) != 0) return false;
  *global_tick = int64_t(tr.base_tick) + offset / int64_t(tr.tick_size);
  return true;
}

int64_t setup_price_at(const InstrSetup& setup, int64_t global_tick) {
  int tier = 0;
  for (int t = 1; t < setup.tier_count; ++t)
    if (global_tick >= int64_t(setup.tiers[t].base_tick)) tier = t;
  const Tier& tr = setup.tiers[tier];
  return tr.lower + (global_tick - int64_t(tr.base_tick)) * int64_t(tr.tick_size);
}

// ---------------------------------------------------------------------------
// Order classes

int draw_class(std::mt19937_64& rng, const ClassMix& mix, int auction_kind, bool market, bool in_band) {
  if (!mix.on()) return CLASS_REGULAR;
  double u = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
  if (u < mix.co) return auction_kind == AUCTION_CLOSING ? CLASS_CO : CLASS_REGULAR;
  if (u < mix.co + mix.io && auction_kind != AUCTION_VOLATILITY && !market && in_band) return CLASS_IO;
  return CLASS_REGULAR;
}

int draw_auction_kind(std::mt19937_64& rng, const ClassMix& mix) {
  double u = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
  if (u < mix.volatility) return AUCTION_VOLATILITY;
  return u < mix.volatility + (1.0 - mix.volatility) / 2 ? AUCTION_OPENING : AUCTION_CLOSING;
}

// ---------------------------------------------------------------------------
// Mutated feed

const char* mutation_name(int mutation) {
  static const char* const names[MUT_CLASS_END] = {
      "none",          "bit flip",          "truncated",        "overlong",       "no tlast",
      "bad crc",       "tuser",             "tkeep",            "bad session",    "bad kind",
      "replay",        "gap",               "reserved byte",    "bad side",       "bad type",
      "unknown instr", "zero qty",          "max qty",          "qty above max",  "disp above qty",
      "disp off lot",  "qty off lot",       "negative price",   "off tick",       "price range",
      "duplicate id",  "unknown id",        "other instrument", "changed side",   "bad class",
      "io market",     "class for kind",    "io place",         "changed class"};
  return mutation >= 0 && mutation < MUT_CLASS_END ? names[mutation] : "?";
}

Feed::Feed(uint64_t seed, int num_instruments, double mutation_share)
    : rng_(seed * 0x9E3779B97F4A7C15ull + 0x1234),
      num_instruments_(num_instruments),
      share_(mutation_share),
      setups_(size_t(num_instruments)),
      ref_tick_(size_t(num_instruments), 0),
      drift_(size_t(num_instruments), 0) {}

void Feed::set_instrument(int instrument, const InstrSetup& setup) {
  setups_[size_t(instrument)] = setup;
  int64_t g = 0;
  setup_global_tick(setup, setup.ref_price, &g);
  ref_tick_[size_t(instrument)] = g;
}

void Feed::set_kind_mix(double add, double cancel, double modify, double resync) {
  mix_[0] = add;
  mix_[1] = cancel;
  mix_[2] = modify;
  mix_[3] = resync;
}

void Feed::forget_instrument(int instrument) {
  std::vector<FeedOrder> keep;
  for (const FeedOrder& o : live_)
    if (o.instrument != instrument) keep.push_back(o);
  live_.swap(keep);
}

int64_t Feed::band_price(int instrument, int index) const {
  return setup_price_at(setups_[size_t(instrument)], ref_tick_[size_t(instrument)] - kRefIndex + index);
}

int64_t Feed::valid_price(int instrument, int side, bool* in_band) {
  double u = uniform();
  int index;
  if (u < 0.04) {
    index = side == 0 ? kBandTicks + int(below(40)) : -1 - int(below(40));  // through
  } else if (u < 0.07) {
    index = side == 0 ? -1 - int(below(40)) : kBandTicks + int(below(40));  // outside
  } else {
    index = kRefIndex + (side == 0 ? int(below(40)) - 25 : int(below(40)) - 15) + drift_[size_t(instrument)];
  }
  if (in_band) *in_band = index >= 0 && index < kBandTicks;
  return band_price(instrument, index);
}

int64_t Feed::in_band_price(int instrument, int side) {
  int index = kRefIndex + (side == 0 ? int(below(40)) - 25 : int(below(40)) - 15) + drift_[size_t(instrument)];
  return band_price(instrument, index);
}

RecordFields Feed::valid_record(const Model& model, int kind, int instrument) {
  RecordFields f;
  f.kind = kind;
  f.instrument = instrument;
  f.session = int(below(kSessions));
  const InstrSetup& setup = setups_[size_t(instrument)];
  uint32_t lot = setup.lot_size ? setup.lot_size : 1;
  if (kind == KIND_ADD) {
    f.side = int(below(2));
    f.otype = uniform() < 0.1 ? 1 : 0;
    bool in_band = false;
    f.price = f.otype ? 0 : valid_price(instrument, f.side, &in_band);
    f.order_class = draw_class(rng_, class_mix_, model.auction_kind(instrument), f.otype == 1, in_band);
    f.qty = lot * uint32_t(1 + below(20));
    if (uniform() < 0.15) f.disp = lot * uint32_t(below(f.qty / lot + 1));
    f.coid = new_coid();
  } else if (kind == KIND_CANCEL || kind == KIND_MODIFY) {
    size_t k = size_t(below(live_.size()));
    FeedOrder& o = live_[k];
    f.instrument = o.instrument;
    f.session = o.session;
    f.coid = o.coid;
    f.side = o.side;
    f.otype = o.otype;
    if (kind == KIND_MODIFY) f.order_class = o.order_class;
    if (kind == KIND_CANCEL) {
      live_[k] = live_.back();
      live_.pop_back();
    } else {
      const InstrSetup& os = setups_[size_t(o.instrument)];
      uint32_t olot = os.lot_size ? os.lot_size : 1;
      double u = uniform();
      f.price = o.price;
      if (u < 0.45 && o.qty > olot) {
        f.qty = o.qty - olot * uint32_t(1 + below((o.qty - olot) / olot));  // smaller, keeps place
      } else if (u < 0.65) {
        f.qty = o.qty + olot * uint32_t(1 + below(5));  // larger, loses place
      } else {
        f.qty = olot * uint32_t(1 + below(20));
        // New price, kept in band for an IO order
        if (!o.otype) {
          f.price = o.order_class == CLASS_IO ? in_band_price(o.instrument, o.side) : valid_price(o.instrument, o.side);
        }
      }
      if (uniform() < 0.2) f.disp = olot * uint32_t(below(f.qty / olot + 1));
      o.qty = f.qty;
      o.price = f.price;
    }
  }
  return f;
}

int Feed::pick_mutation(int kind) {
  (void)kind;
  return 1 + int(below((class_mix_.on() ? MUT_CLASS_END : MUT_COUNT) - 1));
}

FeedFrame Feed::make(const Model& model, const RecordFields& fields, int mutation) {
  RecordFields f = fields;
  FeedFrame out;
  out.mutation = mutation;
  int instrument = f.instrument < num_instruments_ ? f.instrument : 0;
  const InstrSetup& setup = setups_[size_t(instrument)];
  uint32_t lot = setup.lot_size ? setup.lot_size : 1;
  int tier_count = setup.tier_count < 1 ? 1 : setup.tier_count;
  uint32_t expected = model.expected_seq(f.session & 0xF);

  // Field mutations, before the CRC is sealed
  switch (mutation) {
    case MUT_BAD_SESSION: f.session = kSessions + int(below(256 - kSessions)); break;
    case MUT_BAD_KIND: f.kind = uniform() < 0.3 ? 0 : 5 + int(below(251)); break;
    case MUT_REPLAY:
      if (expected > 3) f.seq = expected - 1 - uint32_t(below(3));
      break;
    case MUT_GAP: f.seq = expected + 1 + uint32_t(below(3)); break;
    case MUT_BAD_SIDE: f.side = 2 + int(below(254)); break;
    case MUT_BAD_TYPE: f.otype = 2 + int(below(254)); break;
    case MUT_UNKNOWN_INSTRUMENT: f.instrument = num_instruments_ + int(below(uint64_t(65536 - num_instruments_))); break;
    case MUT_ZERO_QTY: f.qty = 0; f.disp = 0; break;
    case MUT_MAX_QTY: f.qty = max_quantity_ - max_quantity_ % lot; f.disp = 0; break;
    case MUT_OVER_MAX_QTY: f.qty = uniform() < 0.5 ? max_quantity_ + 1 : 0xFFFFFFFFu; break;
    case MUT_DISP_ABOVE_QTY: f.disp = f.qty + 1 + uint32_t(below(lot * 4)); break;
    case MUT_DISP_OFF_LOT:
      if (f.qty > 1) f.disp = f.qty - 1 - uint32_t(below(f.qty - 1));
      break;
    case MUT_QTY_OFF_LOT: f.qty += 1 + uint32_t(below(lot > 1 ? lot - 1 : 1)); break;
    case MUT_NEGATIVE_PRICE:
      f.price = -(f.price ? (f.price < 0 ? -f.price : f.price) : kPriceScale) - int64_t(below(1000));
      break;
    case MUT_OFF_TICK: {
      // Off tick in a tier chosen at random
      int tier = int(below(uint64_t(tier_count)));
      const Tier& tr = setup.tiers[tier];
      uint32_t size = tr.tick_size ? tr.tick_size : 1;
      int64_t base = tr.lower + int64_t(size) * int64_t(below(40));
      if (size > 1) f.price = base + 1 + int64_t(below(size - 1));
      else f.price = base;
      break;
    }
    case MUT_PRICE_RANGE: {
      double u = uniform();
      if (u < 0.4)
        f.price = setup.max_price + int64_t(below(3)) * int64_t(setup.tiers[0].tick_size);
      else if (u < 0.7 && setup.tiers[0].lower > 0)
        f.price = setup.tiers[0].lower - int64_t(setup.tiers[0].tick_size) * int64_t(1 + below(3));
      else
        f.price = setup.tiers[tier_count - 1].lower + (int64_t(1) << 40) + int64_t(below(4)) * 1000000;
      break;
    }
    case MUT_DUPLICATE_ID:
      if (!live_.empty()) {
        const FeedOrder& o = live_[size_t(below(live_.size()))];
        if (f.kind == KIND_ADD) {
          f.session = o.session;
          f.coid = o.coid;
        }
      }
      break;
    case MUT_UNKNOWN_ID: f.coid = new_coid(); break;
    case MUT_OTHER_INSTRUMENT: f.instrument = (f.instrument + 1 + int(below(uint64_t(num_instruments_ - 1 > 0 ? num_instruments_ - 1 : 1)))) % num_instruments_; break;
    case MUT_CHANGE_SIDE:
      if (uniform() < 0.5 || f.kind != KIND_MODIFY) f.side ^= 1;
      else f.otype ^= 1;
      if (f.otype == 0 && f.price == 0) f.price = valid_price(instrument, f.side);
      break;

    // Class faults: byte 6 out of range (or set in a cancel or resync), an IO market
    // order, a class the auction kind refuses where there is one, an IO price through
    // or outside the band, and another class on a modify
    case MUT_BAD_CLASS:
      f.order_class = (f.kind == KIND_ADD || f.kind == KIND_MODIFY) ? 3 + int(below(253)) : 1 + int(below(255));
      break;
    case MUT_IO_MARKET:
      f.order_class = CLASS_IO;
      f.otype = 1;
      f.price = 0;
      break;
    case MUT_CLASS_KIND:
      f.order_class = model.auction_kind(instrument) == AUCTION_VOLATILITY && uniform() < 0.5 ? CLASS_IO : CLASS_CO;
      break;
    case MUT_IO_PLACE: {
      f.order_class = CLASS_IO;
      f.otype = 0;
      bool through = uniform() < 0.5;
      int index = (f.side == 0) == through ? kBandTicks + int(below(40)) : -1 - int(below(40));
      f.price = band_price(instrument, index);
      break;
    }
    case MUT_CHANGE_CLASS: f.order_class = (f.order_class + 1 + int(below(2))) % 3; break;
    default: break;
  }
  if (mutation == MUT_REPLAY || mutation == MUT_GAP) {
    // Already set
  } else {
    f.seq = model.expected_seq(f.session & 0xF);
  }

  uint8_t bytes[kRecordBytes];
  build_record(f, bytes);
  if (mutation == MUT_RESERVED) {
    static const int reserved[] = {6, 7, 12, 13, 14, 15};
    int at = uniform() < 0.4 ? reserved[below(6)] : 40 + int(below(20));
    // With classes in the feed, byte 6 of an add or modify is the class
    bool class_field = f.kind == KIND_ADD || f.kind == KIND_MODIFY;
    if (class_mix_.on() && class_field && at == kClassByte) at = kClassByte + 1;
    // A fault left on byte 6 of an add or modify is a class above IO, so it stays a field error
    bool class_byte = class_field && at == kClassByte;
    bytes[at] = class_byte ? uint8_t(CLASS_IO + 1 + below(255 - CLASS_IO)) : uint8_t(1 + below(255));
    seal_record(bytes);
  }
  if (mutation == MUT_BAD_CRC) bytes[60 + below(4)] ^= uint8_t(1u << below(8));
  if (mutation == MUT_BIT_FLIP) {
    int bit = int(below(8 * kRecordBytes));
    bytes[bit / 8] ^= uint8_t(1u << (bit % 8));
  }
  out.beats = record_to_beats(bytes);
  switch (mutation) {
    case MUT_TRUNCATED: out.beats.resize(size_t(1 + below(kRecordBeats - 1))); break;
    case MUT_OVERLONG: out.beats.resize(size_t(kRecordBeats + 1 + below(3))); break;
    case MUT_NO_LAST: out.beats.resize(size_t(kRecordBeats + 4)); break;
    default: break;
  }
  for (size_t i = 0; i < out.beats.size(); ++i) {
    if (i >= size_t(kRecordBeats)) out.beats[i].data = rng_();
    out.beats[i].keep = 0xFF;
    out.beats[i].user = false;
    out.beats[i].last = i + 1 == out.beats.size();
  }
  if (mutation == MUT_MAC_ERROR) out.beats[size_t(below(out.beats.size()))].user = true;
  if (mutation == MUT_KEEP) {
    size_t beat = size_t(below(out.beats.size()));
    out.beats[beat].keep = uint8_t(0xFF & ~(1u << below(8)));
    if (uniform() < 0.3) out.beats[beat].keep = uint8_t(below(256)) & 0x7F;
  }
  out.kind = f.kind;
  out.base_kind = fields.kind;
  out.session = f.session;
  out.instrument = f.instrument;
  out.order_class = f.order_class;
  return out;
}

FeedFrame Feed::next(const Model& model, int instrument) {
  int session = int(below(kSessions));
  uint32_t quarantined = model.quarantine_mask();

  // A quarantined session is resynchronized first, mostly
  if ((quarantined >> session) & 1u && uniform() < 0.7) {
    RecordFields f;
    f.kind = KIND_RESYNC;
    f.session = session;
    f.seq = model.expected_seq(session) + uint32_t(below(3));
    uint8_t bytes[kRecordBytes];
    build_record(f, bytes);
    FeedFrame out;
    out.beats = record_to_beats(bytes);
    out.kind = KIND_RESYNC;
    out.base_kind = KIND_RESYNC;
    out.session = session;
    return out;
  }

  if (instrument < 0) instrument = int(below(uint64_t(num_instruments_)));
  double u = uniform() * (mix_[0] + mix_[1] + mix_[2] + mix_[3]);
  int kind = KIND_ADD;
  if (u >= mix_[0]) kind = KIND_CANCEL;
  if (u >= mix_[0] + mix_[1]) kind = KIND_MODIFY;
  if (u >= mix_[0] + mix_[1] + mix_[2]) kind = KIND_RESYNC;
  if ((kind == KIND_CANCEL || kind == KIND_MODIFY) && live_.empty()) kind = KIND_ADD;

  bool mutate = uniform() < share_;
  RecordFields f;
  if (kind == KIND_RESYNC) {
    f.kind = KIND_RESYNC;
    f.session = session;
    f.seq = model.expected_seq(session);
  } else if (kind == KIND_ADD) {
    f = valid_record(model, kind, instrument);
    f.session = session;
  } else if (mutate) {
    // Leave the live list alone: the mutated record may not reach the book
    std::vector<FeedOrder> saved = live_;
    f = valid_record(model, kind, instrument);
    live_.swap(saved);
  } else {
    f = valid_record(model, kind, instrument);
  }
  int mutation = mutate ? pick_mutation(kind) : MUT_NONE;
  FeedFrame out = make(model, f, mutation);
  if (!mutate && kind == KIND_ADD) {
    FeedOrder o;
    o.instrument = f.instrument;
    o.session = f.session;
    o.side = f.side;
    o.otype = f.otype;
    o.order_class = f.order_class;
    o.coid = f.coid;
    o.price = f.price;
    o.qty = f.qty;
    live_.push_back(o);
  }
  return out;
}

}  // namespace bw
