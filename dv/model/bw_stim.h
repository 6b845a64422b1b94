// Record and configuration builders shared by the model test and the testbench
#pragma once
#include <cstdint>
#include <random>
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
  int order_class = CLASS_REGULAR;  // byte 6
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
  // Kind staged in AUCTION_KIND for the OPEN; -1 leaves the register alone
  int auction_kind = -1;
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


// Global tick of an on-tick price, and the price of a global tick, by a setup's tiers
bool setup_global_tick(const InstrSetup& setup, int64_t price, int64_t* global_tick);
int64_t setup_price_at(const InstrSetup& setup, int64_t global_tick);

// Share of CO and IO orders among valid adds, none by default. A drawn CO order is
// kept only in a closing auction, and a drawn IO order only as an in-band limit
// order in an opening or closing auction, so that valid records stay valid
struct ClassMix {
  double co = 0.0;
  double io = 0.0;
  double volatility = 0.2;  // share of volatility auctions among drawn kinds
  bool on() const { return co > 0.0 || io > 0.0; }
};

// The class of a valid add. Draws nothing from the generator while the mix is off
int draw_class(std::mt19937_64& rng, const ClassMix& mix, int auction_kind, bool market, bool in_band);

// An auction kind for an OPEN: opening and closing alike, volatility at its share
int draw_auction_kind(std::mt19937_64& rng, const ClassMix& mix);

// Mutations of the feed; each names the fault it plants
enum Mutation {
  MUT_NONE = 0,
  MUT_BIT_FLIP,
  MUT_TRUNCATED,
  MUT_OVERLONG,
  MUT_NO_LAST,
  MUT_BAD_CRC,
  MUT_MAC_ERROR,
  MUT_KEEP,
  MUT_BAD_SESSION,
  MUT_BAD_KIND,
  MUT_REPLAY,
  MUT_GAP,
  MUT_RESERVED,
  MUT_BAD_SIDE,
  MUT_BAD_TYPE,
  MUT_UNKNOWN_INSTRUMENT,
  MUT_ZERO_QTY,
  MUT_MAX_QTY,
  MUT_OVER_MAX_QTY,
  MUT_DISP_ABOVE_QTY,
  MUT_DISP_OFF_LOT,
  MUT_QTY_OFF_LOT,
  MUT_NEGATIVE_PRICE,
  MUT_OFF_TICK,
  MUT_PRICE_RANGE,
  MUT_DUPLICATE_ID,
  MUT_UNKNOWN_ID,
  MUT_OTHER_INSTRUMENT,
  MUT_CHANGE_SIDE,
  MUT_COUNT,
  // Order class faults follow the release 1.0 ones and are drawn only with a class
  // mix, so that counts sized by MUT_COUNT stay valid while it is off
  MUT_BAD_CLASS = MUT_COUNT,
  MUT_IO_MARKET,
  MUT_CLASS_KIND,
  MUT_IO_PLACE,
  MUT_CHANGE_CLASS,
  MUT_CLASS_END
};
const char* mutation_name(int mutation);

// One frame of the feed, with what was planted in it
struct FeedFrame {
  std::vector<Beat> beats;
  int kind = 0;
  int base_kind = 0;
  int mutation = MUT_NONE;
  int session = 0;
  int instrument = 0;
  int order_class = CLASS_REGULAR;  // byte 6 as sent
};

// An order the feed believes is resting
struct FeedOrder {
  int instrument = 0;
  int session = 0;
  int side = 0;
  int otype = 0;
  int order_class = CLASS_REGULAR;
  uint64_t coid = 0;
  int64_t price = 0;
  uint32_t qty = 0;
};

// Records for a call-auction session, a set share of them mutated. Sequence numbers
// and quarantine come from the model, so the feed must be read with ingress idle.
class Feed {
 public:
  Feed(uint64_t seed, int num_instruments, double mutation_share);

  void set_instrument(int instrument, const InstrSetup& setup);
  void set_drift(int instrument, int ticks) { drift_[size_t(instrument)] = ticks; }
  void set_max_quantity(uint32_t value) { max_quantity_ = value; }
  void set_kind_mix(double add, double cancel, double modify, double resync);
  // CO and IO orders among the adds, and class faults among the mutations
  void set_class_mix(const ClassMix& mix) { class_mix_ = mix; }
  const ClassMix& class_mix() const { return class_mix_; }
  void forget_instrument(int instrument);
  uint64_t new_coid() { return ++coid_; }

  // The next frame; instrument -1 picks one at random
  FeedFrame next(const Model& model, int instrument = -1);

  // A record of the given kind and fields, with one mutation planted
  FeedFrame make(const Model& model, const RecordFields& fields, int mutation);

  size_t live_orders() const { return live_.size(); }
  std::mt19937_64& rng() { return rng_; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  uint64_t below(uint64_t n) { return n ? rng_() % n : 0; }

 private:
  int64_t valid_price(int instrument, int side, bool* in_band = nullptr);
  int64_t in_band_price(int instrument, int side);
  int64_t band_price(int instrument, int index) const;
  RecordFields valid_record(const Model& model, int kind, int instrument);
  int pick_mutation(int kind);

  std::mt19937_64 rng_;
  int num_instruments_;
  double share_;
  double mix_[4] = {0.55, 0.25, 0.15, 0.05};
  ClassMix class_mix_;
  uint32_t max_quantity_ = 1000000000u;
  uint64_t coid_ = 0x7000000000000000ull;
  std::vector<InstrSetup> setups_;
  std::vector<int64_t> ref_tick_;
  std::vector<int> drift_;
  std::vector<FeedOrder> live_;
};

}  // namespace bw
