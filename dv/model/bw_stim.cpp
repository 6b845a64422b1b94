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

}  // namespace bw
