// Record and configuration builders shared by the model test and the testbench
#pragma once
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "bw_model.h"

namespace bw {

struct RecordFields {
  int kind = KIND_ADD;
  int session = 0;
  int side = 0;
  int otype = 0;
  int instrument = 0;
  uint32_t seq = 0;
  uint64_t coid = 0;
  int64_t price = 0;
  uint32_t qty = 0;
  uint32_t disp = 0;
};

struct InstrSetup {
  int tier_count = 1;
  Tier tiers[kTiers];
  uint32_t lot_size = 1;
  int64_t max_price = 0;
  int collar_low = 0;
  int collar_high = kBandTicks - 1;
  int ext_step = 0;
  int ext_max = 0;
  uint64_t ext_duration = 0;
  int64_t ref_price = 0;
  uint64_t end = 0;
};

// Fill a 64-byte record and its CRC
void build_record(const RecordFields& fields, uint8_t bytes[kRecordBytes]);

// A single-tier setup with a 0.01 tick around the reference price
InstrSetup default_setup(int64_t ref_price);

// Register writes that stage a setup, in address order
std::vector<std::pair<uint32_t, uint32_t>> staging_writes(const InstrSetup& setup);

// Decimal text such as "100.25" or "-3" to fixed point with eight decimals
bool parse_price(const std::string& text, int64_t* price);
std::string format_price(int64_t price);

}  // namespace bw
