// Register file unit testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../../sw/bw_regs.h"
#include "Vbw_csr_tb_top.h"
#include "bw_tb.h"

namespace {

// Sizes of the build under test (see vflags)
constexpr uint32_t kInstruments = 16;
constexpr uint32_t kOrdersLog2 = 11;
constexpr uint32_t kLevelsLog2 = 10;

constexpr int kIrqBits = 7;
constexpr int kIrqHoldOverflow = 0;
constexpr int kIrqStashHigh = 1;
constexpr int kIrqTableFull = 2;
constexpr int kIrqQuarantine = 3;
constexpr int kIrqConfigError = 4;
constexpr int kIrqCounterWrap = 5;
constexpr int kIrqCommandDone = 6;
constexpr int kReasonLast = 25;
constexpr int kCmdFifoDepth = 4;
constexpr int kCmdMaxWait = 32;
constexpr uint64_t kWatchdogCycles = 2000000;

// The register header must agree with the map this testbench was written from
static_assert(BW_REG_STATUS == 0x00C && BW_REG_IRQ_RAW == 0x010 && BW_REG_IRQ_STATUS == 0x018, "header offsets");
static_assert(BW_REG_MAX_QUANTITY == 0x020 && BW_REG_QUARANTINE == 0x034 && BW_REG_CMD == 0x040, "header offsets");
static_assert(BW_REG_PHASE == 0x04C && BW_REG_TIER_COUNT == 0x080 && BW_REG_END_HI == 0x0B4, "header offsets");
static_assert(BW_REG_TIER_LOWER_LO(3) == 0x160 && BW_REG_TIER_BASE_HI(2) == 0x158, "header tier offsets");
static_assert(BW_REG_TIER_RECIP_HI(1) == 0x130 && BW_REG_REJECT_COUNT(22) == 0x258, "header offsets");
static_assert(BW_ID_VALUE == 0x42574155u && BW_VERSION_VALUE == 0x00010004u, "header values");
static_assert(((BW_VERSION_VALUE & BW_VERSION_MAJOR_MASK) >> BW_VERSION_MAJOR_SHIFT) == 1u &&
                  ((BW_VERSION_VALUE & BW_VERSION_MINOR_MASK) >> BW_VERSION_MINOR_SHIFT) == 4u,
              "release 1.4");
static_assert(BW_REG_AUCTION_KIND == 0x0C8 && BW_REG_REJECT_COUNT(25) == 0x264 && BW_RSN_LAST == 25u,
              "header auction kind and counter offsets");
static_assert(BW_PHASE_KIND_SHIFT == 16u && BW_PHASE_KIND_MASK == 0x00030000u && BW_AUCTION_KIND_MASK == 3u,
              "header kind fields");
static_assert(BW_RSN_CO_AUCTION == 23u && BW_RSN_IO_AUCTION == 24u && BW_RSN_IO_PLACE == 25u &&
                  BW_AUCTION_CLOSING == 1u && BW_AUCTION_VOLATILITY == 2u,
              "header class codes and kinds");
static_assert(BW_IRQ_CONFIG_ERROR == 0x10u && BW_IRQ_COMMAND_DONE == 0x40u, "header interrupt bits");
static_assert(BW_CMD_CODE_SHIFT == 8u && BW_CMD_CLOSE == 3u && BW_PHASE_CLOSING == 5u, "header commands");
static_assert(BW_RSN_LEVEL_TABLE_FULL == 22u && BW_RSN_HOLD_FULL == 16u && BW_MSG_PURGE == 7u, "header codes");
static_assert(BW_COLLAR_HIGH_SHIFT == 16u && BW_EXTENSION_MAX_MASK == 0x00FF0000u, "header fields");
static_assert(BW_REG_IND_PUBLISHED == 0x038 && BW_REG_IND_ABANDONED == 0x03C && BW_REG_RANDOM_WINDOW_LO == 0x0B8,
              "header offsets");
static_assert(BW_REG_RANDOM_WINDOW_HI == 0x0BC && BW_REG_RANDOM_SEED == 0x0C0 && BW_REG_IND_INTERVAL == 0x0C4,
              "header offsets");
static_assert(BW_RANDOM_WINDOW_HI_MASK == 0xFFu && BW_LFSR_MASK == 0x80200003u && BW_RSN_MODIFY_CHANGE == 17u,
              "header random end and reasons");

enum Access { kUnmapped, kReadOnly, kReadWrite, kWriteClear, kCommand, kStaging, kCounter, kIndCounter };

uint32_t strobe_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane)
    if (strb & (1u << lane)) mask |= 0xFFu << (8 * lane);
  return mask;
}

uint64_t wide_bits(const uint32_t* words, int low, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = low + i;
    if ((words[bit / 32] >> (bit % 32)) & 1u) value |= 1ull << i;
  }
  return value;
}

// A command as the record path sees it, with the frame count of its write cycle
struct CommandEntry {
  uint32_t first;
  uint32_t second;
  uint32_t frames;
};

// Register model written from the Registers and Interrupts sections
struct Model {
  uint32_t irq_raw, irq_enable, stash_threshold, max_quantity;
  uint32_t cmd_instr, cmd_code;
  uint32_t cmd_result, cmd_result_instr;
  bool cmd_any_done;
  uint32_t phase_select;
  bool inflight[128];
  std::deque<CommandEntry> fifo;
  uint32_t counters[kReasonLast + 1];
  uint32_t tier_count, lot_size;
  uint64_t lot_recip, ref_price, max_price, ext_duration, end_time;
  uint32_t collar_lo, collar_hi, ext_step, ext_max;
  uint64_t lower[4], recip[4], base[4];
  uint32_t size[4];
  uint64_t random_window;
  uint32_t random_seed, ind_interval;
  uint32_t auction_kind;
  uint32_t ind_published, ind_abandoned;

  void reset() {
    irq_raw = irq_enable = 0;
    stash_threshold = 6;
    max_quantity = 1000000000u;
    cmd_instr = cmd_code = 0;
    cmd_result = cmd_result_instr = 0;
    cmd_any_done = false;
    phase_select = 0;
    memset(inflight, 0, sizeof inflight);
    fifo.clear();
    memset(counters, 0, sizeof counters);
    tier_count = lot_size = 0;
    lot_recip = ref_price = max_price = ext_duration = end_time = 0;
    collar_lo = collar_hi = ext_step = ext_max = 0;
    for (int t = 0; t < 4; ++t) lower[t] = recip[t] = base[t] = size[t] = 0;
    random_window = 0;
    random_seed = ind_interval = 0;
    auction_kind = 0;
    ind_published = ind_abandoned = 0;
  }

  bool any_inflight() const {
    for (uint32_t i = 0; i < kInstruments; ++i)
      if (inflight[i]) return true;
    return false;
  }

  static bool recip_ok(unsigned __int128 r, unsigned __int128 s, int shift) {
    unsigned __int128 bound = static_cast<unsigned __int128>(1) << shift;
    if (r == 0) return false;
    return r * s >= bound && (r - 1) * s < bound;
  }

  bool config_ok() const {
    if (tier_count < 1 || tier_count > 4) return false;
    for (uint32_t t = 0; t < tier_count; ++t) {
      if (size[t] == 0) return false;
      if (!recip_ok(recip[t], size[t], 40)) return false;
      if (t > 0 && !(static_cast<int64_t>(lower[t]) > static_cast<int64_t>(lower[t - 1]))) return false;
    }
    if (lot_size == 0) return false;
    if (!recip_ok(lot_recip, lot_size, 32)) return false;
    return collar_lo <= 1024 && collar_hi >= 1024;
  }
};

// Values the surrounding units drive
struct Inputs {
  uint32_t orders_live = 0, levels_live = 0, oid_stash = 0, lvl_stash = 0;
  uint32_t hold_used = 0, hold_high = 0, quarantine = 0;
  uint32_t frame_count = 0;
  uint32_t phase[128];
  uint32_t ext_count[128];
  uint32_t kind[128];
};

struct Completion {
  uint64_t due;
  uint32_t instrument;
  uint32_t result;
};

// A transfer as the APB timing of the specification decides it: in the cycle of
// its request (the setup phase, or an access phase that a reset left undecided),
// or for a CMD write in its last wait state
struct Decision {
  bool valid = false;
  bool command = false;
  bool configure = false;
  bool write = false;
  uint32_t addr = 0;
  Access access = kUnmapped;
  bool error = false;
  uint32_t rdata = 0;
  uint32_t merged = 0;
  uint32_t clear = 0;
  uint32_t cmd_instr = 0;
  uint32_t cmd_code = 0;
  int age = 0;
  bool refused_last = false;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_.reset(new VerilatedContext);
    context_->fatalOnError(false);
    top_.reset(new Vbw_csr_tb_top(context_.get()));
    clock_.reset(new bw_tb::Clock<Vbw_csr_tb_top>(top_.get(), context_.get()));
    for (int i = 0; i < 128; ++i) {
      inputs_.phase[i] = random(6);
      inputs_.ext_count[i] = random(256);
      inputs_.kind[i] = random(3);
    }
    idle_bus();
    top_->preset_valid = 0;
    top_->preset_ind_valid = 0;
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  uint32_t random(uint32_t limit) { return static_cast<uint32_t>(rng_() % limit); }
  uint32_t random32() { return static_cast<uint32_t>(rng_()); }
  uint64_t random64() { return rng_(); }
  bool chance(int percent) { return static_cast<int>(random(100)) < percent; }

  void fail(const std::string& what) {
    if (case_errors_ < 8) printf("  error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    ++case_errors_;
  }

  void expect(uint64_t got, uint64_t want, const char* what) {
    if (got != want) {
      char text[200];
      snprintf(text, sizeof text, "%s: got 0x%llx, expected 0x%llx", what, static_cast<unsigned long long>(got),
               static_cast<unsigned long long>(want));
      fail(text);
    }
  }

  void idle_bus() {
    top_->s_apb_psel = 0;
    top_->s_apb_penable = 0;
    top_->s_apb_pwrite = 0;
    top_->s_apb_paddr = 0;
    top_->s_apb_pwdata = 0;
    top_->s_apb_pstrb = 0;
    top_->s_apb_pprot = 0;
  }

  // Address decode of the model
  Access classify(uint32_t addr) const {
    uint32_t word = (addr & 0xFFFu) >> 2;
    if (word >= 0x40 && word < 0x60) return (word & 7) == 7 ? kUnmapped : kStaging;
    if (word >= 0x80 && word < 0x100) {
      uint32_t reason = word - 0x80;
      return (reason >= 1 && reason <= kReasonLast) ? kCounter : kUnmapped;
    }
    switch (word * 4) {
      case 0x000: case 0x004: case 0x008: case 0x00C: case 0x018: case 0x024: case 0x028:
      case 0x02C: case 0x030: case 0x034: case 0x044: case 0x04C:
        return kReadOnly;
      case 0x010:
        return kWriteClear;
      case 0x038: case 0x03C:
        return kIndCounter;
      case 0x014: case 0x01C: case 0x020: case 0x048:
        return kReadWrite;
      case 0x040:
        return kCommand;
      default:
        break;
    }
    if (word * 4 >= 0x080 && word * 4 <= 0x0C8) return kStaging;
    return kUnmapped;
  }

  uint32_t model_read(uint32_t addr) const {
    const Model& m = model_;
    uint32_t word = (addr & 0xFFFu) >> 2;
    if (classify(addr) == kUnmapped) return 0;
    if (word >= 0x40 && word < 0x60) {
      uint32_t t = (word >> 3) & 3;
      switch (word & 7) {
        case 0: return static_cast<uint32_t>(m.lower[t]);
        case 1: return static_cast<uint32_t>(m.lower[t] >> 32);
        case 2: return m.size[t];
        case 3: return static_cast<uint32_t>(m.recip[t]);
        case 4: return static_cast<uint32_t>(m.recip[t] >> 32) & 0x1FFu;
        case 5: return static_cast<uint32_t>(m.base[t]);
        default: return static_cast<uint32_t>(m.base[t] >> 32) & 0x3FFu;
      }
    }
    if (word >= 0x80) return m.counters[word - 0x80];
    bool phase_ok = m.phase_select < kInstruments;
    switch (word * 4) {
      case 0x000: return 0x42574155u;
      case 0x004: return 0x00010004u;
      case 0x008: return kInstruments | (kOrdersLog2 << 16) | (kLevelsLog2 << 24);
      case 0x00C: return (init_done_ ? 1u : 0u) | (m.any_inflight() ? 2u : 0u);
      case 0x010: return m.irq_raw;
      case 0x014: return m.irq_enable;
      case 0x018: return m.irq_raw & m.irq_enable;
      case 0x01C: return m.stash_threshold;
      case 0x020: return m.max_quantity;
      case 0x024: return inputs_.orders_live;
      case 0x028: return inputs_.levels_live;
      case 0x02C: return inputs_.oid_stash | (inputs_.lvl_stash << 8);
      case 0x030: return inputs_.hold_used | (inputs_.hold_high << 16);
      case 0x034: return inputs_.quarantine;
      case 0x038: return m.ind_published;
      case 0x03C: return m.ind_abandoned;
      case 0x040: return m.cmd_instr | (m.cmd_code << 8);
      case 0x044: return m.cmd_result | (m.cmd_result_instr << 8) | (m.cmd_any_done ? 0x10000u : 0u);
      case 0x048: return m.phase_select;
      case 0x04C:
        if (!phase_ok) return 0;
        return inputs_.phase[m.phase_select] | (m.inflight[m.phase_select] ? 0x10u : 0u) |
               (inputs_.ext_count[m.phase_select] << 8) | (inputs_.kind[m.phase_select] << 16);
      case 0x080: return m.tier_count;
      case 0x084: return m.lot_size;
      case 0x088: return static_cast<uint32_t>(m.lot_recip);
      case 0x08C: return static_cast<uint32_t>(m.lot_recip >> 32) & 1u;
      case 0x090: return static_cast<uint32_t>(m.ref_price);
      case 0x094: return static_cast<uint32_t>(m.ref_price >> 32);
      case 0x098: return static_cast<uint32_t>(m.max_price);
      case 0x09C: return static_cast<uint32_t>(m.max_price >> 32);
      case 0x0A0: return m.collar_lo | (m.collar_hi << 16);
      case 0x0A4: return m.ext_step | (m.ext_max << 16);
      case 0x0A8: return static_cast<uint32_t>(m.ext_duration);
      case 0x0AC: return static_cast<uint32_t>(m.ext_duration >> 32);
      case 0x0B0: return static_cast<uint32_t>(m.end_time);
      case 0x0B4: return static_cast<uint32_t>(m.end_time >> 32);
      case 0x0B8: return static_cast<uint32_t>(m.random_window);
      case 0x0BC: return static_cast<uint32_t>(m.random_window >> 32) & 0xFFu;
      case 0x0C0: return m.random_seed;
      case 0x0C4: return m.ind_interval;
      case 0x0C8: return m.auction_kind;
      default: return 0;
    }
  }

  static void set_low(uint64_t& field, uint32_t value) { field = (field & ~0xFFFFFFFFull) | value; }
  static void set_high(uint64_t& field, uint32_t value, uint64_t mask) {
    field = (field & 0xFFFFFFFFull) | ((static_cast<uint64_t>(value) & mask) << 32);
  }

  // Apply a committed write to a read-write or staging register
  void model_write(uint32_t addr, uint32_t value) {
    Model& m = model_;
    uint32_t word = (addr & 0xFFFu) >> 2;
    if (word >= 0x40 && word < 0x60) {
      uint32_t t = (word >> 3) & 3;
      switch (word & 7) {
        case 0: set_low(m.lower[t], value); break;
        case 1: set_high(m.lower[t], value, 0xFFFFFFFFull); break;
        case 2: m.size[t] = value; break;
        case 3: set_low(m.recip[t], value); break;
        case 4: set_high(m.recip[t], value, 0x1FFull); break;
        case 5: set_low(m.base[t], value); break;
        default: set_high(m.base[t], value, 0x3FFull); break;
      }
      return;
    }
    switch (word * 4) {
      case 0x014: m.irq_enable = value & 0x7Fu; break;
      case 0x01C: m.stash_threshold = value & 0xFu; break;
      case 0x020: m.max_quantity = value; break;
      case 0x048: m.phase_select = value & 0x7Fu; break;
      case 0x080: m.tier_count = value & 7u; break;
      case 0x084: m.lot_size = value; break;
      case 0x088: set_low(m.lot_recip, value); break;
      case 0x08C: set_high(m.lot_recip, value, 1ull); break;
      case 0x090: set_low(m.ref_price, value); break;
      case 0x094: set_high(m.ref_price, value, 0xFFFFFFFFull); break;
      case 0x098: set_low(m.max_price, value); break;
      case 0x09C: set_high(m.max_price, value, 0xFFFFFFFFull); break;
      case 0x0A0: m.collar_lo = value & 0x7FFu; m.collar_hi = (value >> 16) & 0x7FFu; break;
      case 0x0A4: m.ext_step = value & 0x7FFu; m.ext_max = (value >> 16) & 0xFFu; break;
      case 0x0A8: set_low(m.ext_duration, value); break;
      case 0x0AC: set_high(m.ext_duration, value, 0xFFFFFFFFull); break;
      case 0x0B0: set_low(m.end_time, value); break;
      case 0x0B4: set_high(m.end_time, value, 0xFFFFFFFFull); break;
      case 0x0B8: set_low(m.random_window, value); break;
      case 0x0BC: set_high(m.random_window, value, 0xFFull); break;
      case 0x0C0: m.random_seed = value; break;
      case 0x0C4: m.ind_interval = value; break;
      case 0x0C8: m.auction_kind = value & 3u; break;
      default: break;
    }
  }

  // Drive the surrounding units for one cycle
  void drive_background() {
    top_->reject_valid = 0;
    top_->reject_reason = 0;
    top_->hold_overflow = 0;
    top_->quarantine_set = 0;
    top_->cmd_done_valid = 0;
    top_->ind_published_pulse = 0;
    top_->ind_abandoned_pulse = 0;
    if (background_) {
      top_->ind_published_pulse = chance(20);
      top_->ind_abandoned_pulse = chance(10);
      if (chance(30)) {
        top_->reject_valid = 1;
        top_->reject_reason = chance(90) ? 1 + random(kReasonLast) : random(40);
      }
      top_->hold_overflow = chance(2);
      top_->quarantine_set = chance(2);
      if (chance(5)) inputs_.oid_stash = random(9);
      if (chance(5)) inputs_.lvl_stash = random(9);
      if (chance(5)) inputs_.orders_live = random(65536);
      if (chance(5)) inputs_.levels_live = random(65536);
      if (chance(5)) inputs_.hold_used = random(257);
      if (chance(5)) inputs_.hold_high = random(257);
      if (chance(5)) inputs_.quarantine = random(65536);
    }
    if (forced_reject_ >= 0) {
      top_->reject_valid = 1;
      top_->reject_reason = forced_reject_;
    }
    if (forced_hold_) top_->hold_overflow = 1;
    if (forced_quarantine_) top_->quarantine_set = 1;
    if (forced_ind_) {
      top_->ind_published_pulse = 1;
      top_->ind_abandoned_pulse = 1;
    }
    for (auto it = completions_.begin(); it != completions_.end(); ++it) {
      if (it->due <= cycle_) {
        top_->cmd_done_valid = 1;
        top_->cmd_done_instrument = it->instrument;
        top_->cmd_done_result = it->result;
        done_now_ = *it;
        completions_.erase(it);
        break;
      }
    }
    // Frames arrive at the framing unit independently of APB
    if (frame_rate_ > 0 && chance(frame_rate_)) inputs_.frame_count = (inputs_.frame_count + 1) & 0xFFFFu;
    top_->frame_count = inputs_.frame_count;
    top_->init_done = init_done_;
    top_->m_cmd_ready = cmd_ready_pct_ > 0 && chance(cmd_ready_pct_);
    top_->orders_live = inputs_.orders_live;
    top_->levels_live = inputs_.levels_live;
    top_->oid_stash_used = inputs_.oid_stash;
    top_->lvl_stash_used = inputs_.lvl_stash;
    top_->hold_used = inputs_.hold_used;
    top_->hold_high = inputs_.hold_high;
    top_->quarantine = inputs_.quarantine;
  }

  // Advance one clock and mirror the edge in the model
  void tick() {
    done_now_.instrument = 0xFFFFFFFFu;
    drive_background();
    top_->eval();
    // The phase port answers the instrument selected in the previous cycle, through
    // a register as the phase control does
    uint32_t select = top_->phase_select & 0x7F;

    if (top_->rst_n) {
      check_outputs();
      edge_model();
    } else if (reset_edges_ == 0) {
      // No transfer completes in the cycle rst_n falls; its decision is lost
      if (top_->s_apb_pready) fail("pready high in the cycle rst_n falls");
      decision_ = Decision();
    } else {
      // Registered outputs are clear after the first reset edge
      if (top_->s_apb_pready || top_->s_apb_pslverr || top_->s_apb_prdata) fail("APB response after a reset edge");
      if (top_->m_cmd_valid) fail("m_cmd_valid high after a reset edge");
    }
    reset_edges_ = top_->rst_n ? 0 : reset_edges_ + 1;

    clock_->Rise();
    top_->phase_value = inputs_.phase[select];
    top_->phase_ext_count = inputs_.ext_count[select];
    top_->phase_kind = inputs_.kind[select];
    clock_->Fall();
    ++cycle_;
    if (bw_tb::TakeAssertion(context_.get())) fail("assertion failed");
  }

  void check_outputs() {
    bool want_irq = (model_.irq_raw & model_.irq_enable) != 0;
    if (static_cast<bool>(top_->irq) != want_irq) {
      char text[160];
      snprintf(text, sizeof text, "irq pin differs from the model (raw %02x enable %02x)", model_.irq_raw, model_.irq_enable);
      fail(text);
    }
    bool want_cmd = !model_.fifo.empty() && init_done_;
    if (static_cast<bool>(top_->m_cmd_valid) != want_cmd) fail("m_cmd_valid differs from the model");
    if (want_cmd && top_->m_cmd_valid) {
      expect(top_->m_cmd_instrument, model_.fifo.front().first, "m_cmd_instrument");
      expect(top_->m_cmd_code, model_.fifo.front().second, "m_cmd_code");
      expect(top_->m_cmd_frames, model_.fifo.front().frames, "m_cmd_frames");
    }
    check_response();
  }

  // Check the registered APB response of this cycle against the decision
  void check_response() {
    const Decision& d = decision_;
    bool pready = top_->s_apb_pready;
    bool allowed = false;
    bool required = false;
    if (d.valid && !d.command) {
      allowed = required = d.age == 1;
    } else if (d.valid && !d.configure) {
      allowed = required = d.age == 2;
    } else if (d.valid) {
      allowed = d.age >= 2 && d.age <= kCmdMaxWait + 1;
      required = d.age == kCmdMaxWait + 1;
    }
    if (pready && !allowed) fail("pready high in a cycle that completes no decided transfer");
    if (!pready && required) fail("pready low in the cycle the decided transfer must complete");
    if (!pready) {
      if (top_->s_apb_pslverr) fail("pslverr high without pready");
      if (top_->s_apb_prdata != 0) fail("prdata not zero without pready");
    } else if (allowed) {
      expect(top_->s_apb_prdata, d.write ? 0 : d.rdata, d.write ? "prdata of a write" : "read data");
      expect(top_->s_apb_pslverr, d.command ? d.refused_last : d.error, "pslverr");
    }
    if (top_->s_apb_psel && top_->s_apb_penable) {
      if (!pready) {
        ++waits_;
      } else {
        completed_ = true;
        last_rdata_ = top_->s_apb_prdata;
        last_error_ = top_->s_apb_pslverr;
      }
    }
  }

  // Refusal of the waiting command if it were decided in this cycle
  bool command_refused(const Decision& d) const {
    const Model& m = model_;
    return d.cmd_instr >= kInstruments || m.inflight[d.cmd_instr] || d.cmd_code == 0 ||
           m.fifo.size() == kCmdFifoDepth || (d.cmd_code == 1 && !m.config_ok()) ||
           (d.cmd_code == 2 && m.auction_kind == 3);
  }

  // Decide a transfer from the state of this cycle
  void decide() {
    const Model& m = model_;
    Decision d;
    d.valid = true;
    d.addr = top_->s_apb_paddr;
    d.write = top_->s_apb_pwrite;
    d.access = classify(d.addr);
    uint32_t mask = strobe_mask(top_->s_apb_pstrb);
    uint32_t image = model_read(d.addr);
    d.command = d.write && d.access == kCommand;
    if (d.command) {
      uint32_t merged = (image & ~mask) | (top_->s_apb_pwdata & mask);
      d.cmd_instr = merged & 0x7F;
      d.cmd_code = (merged >> 8) & 3;
      d.configure = d.cmd_code == 1;
    } else {
      d.error = d.access == kUnmapped || (d.write && d.access == kReadOnly) ||
                (d.write && d.access == kStaging && m.any_inflight());
      d.rdata = d.write ? 0 : image;
      d.merged = (image & ~mask) | (top_->s_apb_pwdata & mask);
      d.clear = top_->s_apb_pwdata & mask & 0x7Fu;
    }
    decision_ = d;
  }

  void edge_model() {
    Model& m = model_;
    uint32_t set = 0;
    uint32_t clear = 0;
    int clear_counter = -1;
    bool clear_published = false;
    bool clear_abandoned = false;
    bool cmd_issue = false;
    uint32_t issue_instr = 0;
    uint32_t issue_code = 0;
    uint32_t issue_frames = 0;

    // The threshold in force before this edge decides
    if (top_->oid_stash_used > m.stash_threshold || top_->lvl_stash_used > m.stash_threshold)
      set |= 1u << kIrqStashHigh;

    // A waiting command decides from this cycle's state when it answers next cycle
    bool refused_now = decision_.valid && decision_.command && command_refused(decision_);

    // APB transfer completing at this edge, with what was decided for it
    if (top_->s_apb_psel && top_->s_apb_penable && top_->s_apb_pready && decision_.valid) {
      const Decision& d = decision_;
      if (d.command) {
        bool refused = d.refused_last;
        m.cmd_instr = d.cmd_instr;
        m.cmd_code = d.cmd_code;
        if (refused) {
          set |= 1u << kIrqConfigError;
        } else {
          cmd_issue = true;
          issue_instr = d.cmd_instr;
          issue_code = d.cmd_code;
          issue_frames = top_->frame_count;
          issued_frames_.push_back(issue_frames);
        }
        last_cmd_refused_ = refused;
      } else if (d.write && !d.error) {
        if (d.access == kWriteClear) clear = d.clear;
        else if (d.access == kCounter) clear_counter = static_cast<int>(((d.addr & 0xFFFu) >> 2) - 0x80);
        else if (d.access == kIndCounter && (d.addr & 0xFFFu) == 0x038) clear_published = true;
        else if (d.access == kIndCounter) clear_abandoned = true;
        else model_write(d.addr, d.merged);
      }
      decision_ = Decision();
    } else if (top_->s_apb_psel && (!top_->s_apb_penable || !decision_.valid)) {
      decide();
    }
    if (decision_.valid) {
      if (decision_.age > 0) decision_.refused_last = refused_now;
      ++decision_.age;
    }

    // Interrupt sources
    if (top_->hold_overflow) set |= 1u << kIrqHoldOverflow;
    if (top_->reject_valid && top_->reject_reason >= 20 && top_->reject_reason <= 22) set |= 1u << kIrqTableFull;
    if (top_->quarantine_set) set |= 1u << kIrqQuarantine;
    if (top_->cmd_done_valid) {
      set |= 1u << kIrqCommandDone;
      if (top_->cmd_done_result != 0) set |= 1u << kIrqConfigError;
    }

    // Counters, where a write wins over an increment
    if (top_->reject_valid && top_->reject_reason >= 1 && top_->reject_reason <= kReasonLast) {
      int reason = top_->reject_reason;
      if (reason != clear_counter) {
        if (m.counters[reason] == 0xFFFFFFFFu) set |= 1u << kIrqCounterWrap;
        m.counters[reason] += 1;
      }
    }
    if (clear_counter >= 0) m.counters[clear_counter] = 0;
    if (clear_published) m.ind_published = 0;
    else if (top_->ind_published_pulse) m.ind_published += 1;
    if (clear_abandoned) m.ind_abandoned = 0;
    else if (top_->ind_abandoned_pulse) m.ind_abandoned += 1;
    m.irq_raw = (m.irq_raw & ~clear) | set;

    // Commands
    if (top_->cmd_done_valid) {
      uint32_t instr = top_->cmd_done_instrument;
      m.inflight[instr] = false;
      m.cmd_result = top_->cmd_done_result;
      m.cmd_result_instr = instr;
      m.cmd_any_done = true;
    }
    if (top_->m_cmd_valid && top_->m_cmd_ready && !m.fifo.empty()) {
      auto taken = m.fifo.front();
      m.fifo.pop_front();
      ++commands_taken_;
      if (auto_complete_) {
        uint32_t result = complete_fault_pct_ > 0 && chance(complete_fault_pct_) ? 1 + random(2) : 0;
        completions_.push_back({cycle_ + 1 + random(complete_delay_), taken.first, result});
      }
    }
    if (cmd_issue) {
      m.fifo.push_back({issue_instr, issue_code, issue_frames});
      m.inflight[issue_instr] = true;
    }
  }

  struct Result {
    uint32_t rdata;
    bool error;
    int waits;
  };

  // One APB transfer
  Result apb(bool write, uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
    uint32_t cmd_before = model_.cmd_instr | (model_.cmd_code << 8);
    top_->s_apb_psel = 1;
    top_->s_apb_penable = 0;
    top_->s_apb_pwrite = write;
    top_->s_apb_paddr = addr & 0xFFF;
    top_->s_apb_pwdata = data;
    top_->s_apb_pstrb = write ? strb : 0;
    if (race_setup_) apply_race();
    tick();
    if (race_setup_) {
      race_setup_ = false;
      forced_reject_ = -1;
      forced_hold_ = forced_quarantine_ = false;
      forced_ind_ = false;
    }
    top_->s_apb_penable = 1;
    completed_ = false;
    waits_ = 0;
    int guard = 0;
    while (!completed_ && guard++ < 200) {
      if (race_hook_) race_hook_ = false, apply_race();
      tick();
      forced_reject_ = -1;
      forced_hold_ = forced_quarantine_ = false;
      forced_ind_ = false;
    }
    if (!completed_) fail("watchdog: APB access never completed");
    uint32_t cmd_image = cmd_before;
    bool command = write && classify(addr) == kCommand;
    bool configure = command && ((((cmd_image & ~strobe_mask(strb)) | (data & strobe_mask(strb))) >> 8) & 3) == 1;
    if (waits_ > kCmdMaxWait) fail("more than 32 wait states");
    if (!command && waits_ != 0) fail("wait states on an access other than a CMD write");
    if (command && !configure && waits_ != 1) fail("a CMD write other than a configure took other than one wait state");
    if (configure && waits_ < 1) fail("a configure took no wait state");
    if (!hold_bus_) {
      idle_bus();
      int gap = static_cast<int>(random(3));
      for (int i = 0; i < gap; ++i) tick();
    }
    return {last_rdata_, last_error_, waits_};
  }

  uint32_t read(uint32_t addr) { return apb(false, addr, 0).rdata; }
  bool write(uint32_t addr, uint32_t data, uint8_t strb = 0xF) { return !apb(true, addr, data, strb).error; }

  void apply_race() {
    forced_ind_ = race_ind_;
    forced_reject_ = race_reject_;
    forced_hold_ = race_hold_;
    forced_quarantine_ = race_quarantine_;
  }

  void reset(int cycles, bool keep_bus = false) {
    top_->rst_n = 0;
    if (!keep_bus) idle_bus();
    for (int i = 0; i < cycles; ++i) tick();
    model_.reset();
    completions_.clear();
    top_->rst_n = 1;
  }

  void settle() {
    uint64_t start = cycle_;
    while ((!completions_.empty() || !model_.fifo.empty()) && cycle_ - start < 5000) tick();
    if (!completions_.empty() || !model_.fifo.empty()) fail("commands never drained");
    for (int i = 0; i < 3; ++i) tick();
  }

  void check_all_registers() {
    for (uint32_t word = 0; word < 1024; ++word) {
      uint32_t addr = word * 4;
      Access access = classify(addr);
      Result result = apb(false, addr, 0);
      if (access == kUnmapped && !result.error) fail("unmapped read without pslverr");
    }
  }

  void check_cfg() {
    const Model& m = model_;
    expect(top_->cfg_tier_count, m.tier_count, "cfg_tier_count");
    expect(top_->cfg_lot_size, m.lot_size, "cfg_lot_size");
    expect(top_->cfg_lot_recip, m.lot_recip, "cfg_lot_recip");
    expect(top_->cfg_ref_price, m.ref_price, "cfg_ref_price");
    expect(top_->cfg_max_price, m.max_price, "cfg_max_price");
    expect(top_->cfg_collar_lo, m.collar_lo, "cfg_collar_lo");
    expect(top_->cfg_collar_hi, m.collar_hi, "cfg_collar_hi");
    expect(top_->cfg_ext_step, m.ext_step, "cfg_ext_step");
    expect(top_->cfg_ext_max, m.ext_max, "cfg_ext_max");
    expect(top_->cfg_ext_duration, m.ext_duration, "cfg_ext_duration");
    expect(top_->cfg_end, m.end_time, "cfg_end");
    expect(top_->cfg_max_quantity, m.max_quantity, "cfg_max_quantity");
    expect(top_->cfg_random_window, m.random_window, "cfg_random_window");
    expect(top_->cfg_random_seed, m.random_seed, "cfg_random_seed");
    expect(top_->cfg_ind_interval, m.ind_interval, "cfg_ind_interval");
    expect(top_->cfg_auction_kind, m.auction_kind, "cfg_auction_kind");
    expect(top_->phase_select, m.phase_select, "phase_select");
    for (int t = 0; t < 4; ++t) {
      expect(wide_bits(top_->cfg_tier_lower.data(), 64 * t, 64), m.lower[t], "cfg_tier_lower");
      expect(wide_bits(top_->cfg_tier_size.data(), 32 * t, 32), m.size[t], "cfg_tier_size");
      expect(wide_bits(top_->cfg_tier_recip.data(), 41 * t, 41), m.recip[t], "cfg_tier_recip");
      expect(wide_bits(top_->cfg_tier_base.data(), 42 * t, 42), m.base[t], "cfg_tier_base");
    }
  }

  // Stage a configuration that passes every check
  void stage_good_config() {
    settle();
    uint32_t count = 1 + random(4);
    int64_t lower = static_cast<int64_t>(random64() % 1000000000000ull);
    write(0x080, count);
    for (uint32_t t = 0; t < 4; ++t) {
      uint32_t size = chance(10) ? 1 + random(3) : (chance(10) ? 0xFFFFFFFFu - random(5) : 1 + random32());
      uint64_t recip = ((1ull << 40) + size - 1) / size;
      write(0x100 + 0x20 * t, static_cast<uint32_t>(lower));
      write(0x104 + 0x20 * t, static_cast<uint32_t>(static_cast<uint64_t>(lower) >> 32));
      write(0x108 + 0x20 * t, size);
      write(0x10C + 0x20 * t, static_cast<uint32_t>(recip));
      write(0x110 + 0x20 * t, static_cast<uint32_t>(recip >> 32));
      write(0x114 + 0x20 * t, random32());
      write(0x118 + 0x20 * t, random32());
      lower += 1 + static_cast<int64_t>(random64() % (chance(30) ? 0x100000000ull : 1000ull));
    }
    uint32_t lot = chance(10) ? 1 : (chance(10) ? 0xFFFFFFFFu - random(3) : 1 + random32());
    uint64_t lot_recip = ((1ull << 32) + lot - 1) / lot;
    write(0x084, lot);
    write(0x088, static_cast<uint32_t>(lot_recip));
    write(0x08C, static_cast<uint32_t>(lot_recip >> 32));
    write(0x0A0, (1024 - random(1025)) | ((1024 + random(1024)) << 16));
    write(0x0A4, random32());
  }

  // Issue a configure and compare the verdict with the model
  void configure(uint32_t instrument, bool expect_ok, const char* what) {
    bool model_ok = model_.config_ok();
    if (model_ok != expect_ok) {
      char text[160];
      snprintf(text, sizeof text, "testbench staged %s but the model says %s", what, model_ok ? "good" : "bad");
      fail(text);
    }
    Result result = apb(true, 0x040, instrument | (1u << 8));
    if (result.error == expect_ok) {
      char text[160];
      snprintf(text, sizeof text, "configure with %s answered %s", what, result.error ? "pslverr" : "ok");
      fail(text);
    }
    if (result.waits == 0) fail("configure took no wait states");
    max_waits_ = std::max(max_waits_, result.waits);
  }

  bool run_case(const char* name, void (Bench::*body)()) {
    case_errors_ = 0;
    printf("case %s\n", name);
    fflush(stdout);
    const uint64_t start = cycle_;
    bw_tb::Watchdog watchdog(kWatchdogCycles);
    watchdog.Start(start);
    (this->*body)();
    if (watchdog.Expired(cycle_)) fail("watchdog: case ran too long");
    printf("  %llu cycles\n", static_cast<unsigned long long>(cycle_ - start));
    fflush(stdout);
    return case_errors_ == 0;
  }

  void quiet() {
    frame_rate_ = 50;
    background_ = false;
    auto_complete_ = true;
    complete_delay_ = 8;
    complete_fault_pct_ = 0;
    cmd_ready_pct_ = 100;
    init_done_ = true;
  }

  // Load a counter through the wrapper, on a cycle with no reject
  void preset_counter(uint32_t reason, uint32_t value) {
    top_->preset_valid = 1;
    top_->preset_reason = reason;
    top_->preset_value = value;
    tick();
    top_->preset_valid = 0;
    model_.counters[reason] = value;
  }

  // Cases
  void case_reset_values() {
    quiet();
    init_done_ = false;
    reset(4);
    // The first access comes in the first cycle after reset
    check_all_registers();
    check_cfg();
    init_done_ = true;
    tick();
    expect(read(0x00C), 1, "STATUS after init");
  }

  void case_access_types() {
    quiet();
    reset(2);
    // Writes to read-only and unmapped addresses change nothing
    for (uint32_t word = 0; word < 1024; ++word) {
      uint32_t addr = word * 4;
      Access access = classify(addr);
      if (access == kReadOnly || access == kUnmapped) {
        Result result = apb(true, addr, random32(), static_cast<uint8_t>(random(16)));
        if (!result.error) fail("write to a read-only or unmapped address without pslverr");
      }
    }
    check_all_registers();
    // Read-write registers with random strobes
    std::vector<uint32_t> writable = {0x014, 0x01C, 0x020, 0x048};
    for (uint32_t addr = 0x080; addr <= 0x0C8; addr += 4) writable.push_back(addr);
    for (uint32_t t = 0; t < 4; ++t)
      for (uint32_t k = 0; k < 7; ++k) writable.push_back(0x100 + 0x20 * t + 4 * k);
    for (int round = 0; round < 600; ++round) {
      uint32_t addr = writable[random(writable.size())];
      apb(true, addr, random32(), static_cast<uint8_t>(random(16)));
      if (chance(50)) read(writable[random(writable.size())]);
    }
    for (uint32_t addr : writable) read(addr);
    check_cfg();
    // Write-one-to-clear and reads of the status mirror
    forced_hold_ = false;
    write(0x014, 0x7F);
    race_hold_ = true;
    race_reject_ = 21;
    race_quarantine_ = true;
    race_hook_ = true;
    read(0x000);
    race_hold_ = race_quarantine_ = false;
    race_reject_ = -1;
    read(0x010);
    read(0x018);
    write(0x010, 0x7F, 0x1);
    expect(read(0x010), 0, "IRQ_RAW after clearing");
    expect(top_->irq, 0, "irq after clearing");
  }

  void case_configure_checks() {
    quiet();
    reset(2);
    uint32_t instrument = 0;
    auto next = [&]() {
      settle();
      instrument = (instrument + 1) % kInstruments;
      return instrument;
    };
    for (int round = 0; round < 30; ++round) {
      stage_good_config();
      configure(next(), true, "a good configuration");
    }
    // One fault at a time on a good configuration
    for (int round = 0; round < 16; ++round) {
      stage_good_config();
      uint32_t count = model_.tier_count;
      uint32_t t = random(count);
      uint64_t recip = model_.recip[t];
      switch (round) {
        case 0: write(0x10C + 0x20 * t, static_cast<uint32_t>(recip + 1)); write(0x110 + 0x20 * t, static_cast<uint32_t>((recip + 1) >> 32)); break;
        case 1: write(0x10C + 0x20 * t, static_cast<uint32_t>(recip - 1)); write(0x110 + 0x20 * t, static_cast<uint32_t>((recip - 1) >> 32)); break;
        case 2: write(0x10C + 0x20 * t, 0); write(0x110 + 0x20 * t, 0); break;
        case 3: write(0x108 + 0x20 * t, 0); break;
        case 4: write(0x088, static_cast<uint32_t>(model_.lot_recip + 1)); write(0x08C, static_cast<uint32_t>((model_.lot_recip + 1) >> 32)); break;
        case 5: write(0x088, static_cast<uint32_t>(model_.lot_recip - 1)); write(0x08C, static_cast<uint32_t>((model_.lot_recip - 1) >> 32)); break;
        case 6: write(0x084, 0); break;
        case 7: write(0x080, chance(50) ? 0 : 5 + random(3)); break;
        case 8: write(0x0A0, 1025 | (1500u << 16)); break;
        case 9: write(0x0A0, 100 | (1023u << 16)); break;
        case 10:
          if (count < 2) { write(0x080, 2); count = 2; }
          write(0x120, static_cast<uint32_t>(model_.lower[0]));
          write(0x124, static_cast<uint32_t>(model_.lower[0] >> 32));
          break;
        case 11:
          if (count < 2) { write(0x080, 3); count = 3; }
          write(0x124, 0x80000000u | random32());
          break;
        case 12:
        case 13: {
          // A power-of-two size puts r*s exactly on the upper bound
          uint32_t shift = random(32);
          uint64_t exact = 1ull << (40 - shift);
          uint64_t recip = round == 12 ? exact + 1 : exact;
          write(0x108 + 0x20 * t, 1u << shift);
          write(0x10C + 0x20 * t, static_cast<uint32_t>(recip));
          write(0x110 + 0x20 * t, static_cast<uint32_t>(recip >> 32));
          if (round == 13) {
            configure(next(), true, "an exact power-of-two reciprocal");
            continue;
          }
          break;
        }
        default: {
          uint32_t shift = random(32);
          uint64_t exact = 1ull << (32 - shift);
          uint64_t recip = round == 14 ? exact + 1 : exact;
          write(0x084, 1u << shift);
          write(0x088, static_cast<uint32_t>(recip));
          write(0x08C, static_cast<uint32_t>(recip >> 32));
          if (round == 15) {
            configure(next(), true, "an exact power-of-two lot reciprocal");
            continue;
          }
          break;
        }
      }
      configure(next(), false, "one fault");
    }
    // An unused tier's values are ignored
    stage_good_config();
    write(0x080, 1);
    write(0x16C, 12345);
    write(0x128, 0);
    configure(next(), true, "garbage in unused tiers");
    // Reciprocals near the correct value, judged by the model
    for (int round = 0; round < 40; ++round) {
      stage_good_config();
      uint32_t t = random(model_.tier_count);
      int64_t delta = static_cast<int64_t>(random(5)) - 2;
      uint64_t recip = (model_.recip[t] + delta) & ((1ull << 41) - 1);
      write(0x10C + 0x20 * t, static_cast<uint32_t>(recip));
      write(0x110 + 0x20 * t, static_cast<uint32_t>(recip >> 32));
      configure(next(), model_.config_ok(), "a nearby reciprocal");
    }
    printf("  most wait states seen: %d\n", max_waits_);
  }

  void case_command_flow() {
    quiet();
    reset(2);
    auto_complete_ = false;
    cmd_ready_pct_ = 0;
    stage_good_config();
    // Refusals that issue nothing
    if (write(0x040, kInstruments | (2u << 8))) fail("instrument out of range accepted");
    if (write(0x040, 3)) fail("command zero accepted");
    expect(read(0x010) & (1u << kIrqConfigError), 1u << kIrqConfigError, "CONFIG_ERROR after refusal");
    write(0x010, 0x7F);
    // Fill the FIFO, then refuse the fifth
    for (uint32_t i = 0; i < 4; ++i)
      if (!write(0x040, i | ((2 + (i & 1)) << 8))) fail("command refused with room in the FIFO");
    if (write(0x040, 9 | (3u << 8))) fail("fifth waiting command accepted");
    if (write(0x040, 2 | (3u << 8))) fail("second command for one instrument accepted");
    expect(read(0x00C) & 2, 2, "STATUS command in flight");
    // Staging writes are refused while commands are in flight
    uint32_t before = read(0x084);
    if (write(0x084, before ^ 0x5555)) fail("staging write accepted while a command is in flight");
    expect(read(0x084), before, "staging value after refused write");
    if (write(0x124, 1)) fail("tier write accepted while a command is in flight");
    write(0x020, 777);
    // Phase reads through the selector
    for (uint32_t i = 0; i < 20; ++i) {
      write(0x048, chance(80) ? random(kInstruments) : random(128));
      read(0x04C);
    }
    // Let the record path take them and complete with mixed results
    cmd_ready_pct_ = 40;
    auto_complete_ = true;
    complete_fault_pct_ = 50;
    complete_delay_ = 20;
    settle();
    read(0x044);
    expect(read(0x00C) & 2, 0, "STATUS after all commands completed");
    if (!write(0x084, before ^ 0x5555)) fail("staging write refused with nothing in flight");
    // Commands issued before initialization run once it ends
    init_done_ = false;
    reset(3);
    for (uint32_t i = 0; i < 3; ++i) write(0x040, (5 + i) | (3u << 8));
    for (int i = 0; i < 30; ++i) {
      tick();
      if (top_->m_cmd_valid) fail("command offered before init_done");
    }
    init_done_ = true;
    settle();
    expect(read(0x044) >> 16, 1, "CMD_STATUS done flag");
    // Random command traffic
    complete_fault_pct_ = 30;
    complete_delay_ = 40;
    cmd_ready_pct_ = 60;
    for (int round = 0; round < 300; ++round) {
      uint32_t code = random(4);
      uint32_t instr = chance(90) ? random(kInstruments) : random(128);
      apb(true, 0x040, instr | (code << 8), chance(80) ? 0xF : static_cast<uint8_t>(random(16)));
      if (chance(30)) read(0x04C);
      if (chance(20)) write(0x048, random(kInstruments));
      if (chance(20)) read(0x044);
    }
    settle();
  }

  // Commands keep the frame count of the cycle their write completes, across the wrap
  void case_command_frames() {
    quiet();
    reset(2);
    issued_frames_.clear();
    // A count that moves every cycle, so a sample one cycle off is caught
    frame_rate_ = 100;
    inputs_.frame_count = 0xFFFAu;
    cmd_ready_pct_ = 0;
    for (uint32_t i = 0; i < kCmdFifoDepth; ++i) {
      if (!write(0x040, (2 + i) | (3u << 8))) fail("command refused with room in the queue");
    }
    if (issued_frames_.size() != kCmdFifoDepth) fail("commands not issued");
    bool below = false;
    bool above = false;
    for (uint32_t f : issued_frames_) {
      below |= f < 0x100u;
      above |= f >= 0xFF00u;
    }
    if (!below || !above) fail("frame counts did not straddle the wrap");
    // A count that stands still while commands wait
    frame_rate_ = 0;
    cmd_ready_pct_ = 50;
    settle();
    inputs_.frame_count = 0x1234u;
    cmd_ready_pct_ = 0;
    for (uint32_t i = 0; i < 2; ++i) write(0x040, (8 + i) | (3u << 8));
    for (int i = 0; i < 10; ++i) tick();
    cmd_ready_pct_ = 100;
    frame_rate_ = 70;
    settle();
    printf("  %zu commands issued with their frame counts\n", issued_frames_.size());
  }

  void case_counters() {
    quiet();
    reset(2);
    background_ = true;
    for (int round = 0; round < 400; ++round) {
      uint32_t reason = chance(90) ? 1 + random(kReasonLast) : random(40);
      uint32_t addr = 0x200 + 4 * reason;
      if (chance(70)) read(addr);
      else apb(true, addr, random32(), static_cast<uint8_t>(random(16)));
    }
    background_ = false;
    // A write and an increment in one cycle: the write wins
    for (int round = 0; round < 20; ++round) {
      uint32_t reason = 1 + random(kReasonLast);
      race_reject_ = static_cast<int>(reason);
      race_hook_ = true;
      write(0x200 + 4 * reason, 0);
      race_reject_ = -1;
      expect(read(0x200 + 4 * reason), 0, "counter after a racing write");
    }
    // Wrap from the top value
    for (int round = 0; round < 6; ++round) {
      uint32_t reason = 1 + random(kReasonLast);
      preset_counter(reason, 0xFFFFFFFEu);
      write(0x010, 0x7F);
      forced_reject_ = static_cast<int>(reason);
      tick();
      tick();
      forced_reject_ = -1;
      tick();
      expect(read(0x200 + 4 * reason), 0, "counter after wrapping");
      expect((read(0x010) >> kIrqCounterWrap) & 1, 1, "COUNTER_WRAP after wrapping");
      // A clearing write in the wrapping cycle wins and raises nothing
      preset_counter(reason, 0xFFFFFFFFu);
      write(0x010, 0x7F);
      race_reject_ = static_cast<int>(reason);
      race_hook_ = true;
      write(0x200 + 4 * reason, 0);
      race_reject_ = -1;
      expect((read(0x010) >> kIrqCounterWrap) & 1, 0, "COUNTER_WRAP when the write won");
    }
  }

  void case_interrupts() {
    quiet();
    reset(2);
    inputs_.oid_stash = 0;
    inputs_.lvl_stash = 0;
    write(0x014, 0x7F);
    // Each source on its own
    inputs_.oid_stash = 7;
    tick();
    expect((read(0x010) >> kIrqStashHigh) & 1, 1, "STASH_HIGH from the order-ID stash");
    inputs_.oid_stash = 6;
    write(0x010, 1u << kIrqStashHigh);
    expect((read(0x010) >> kIrqStashHigh) & 1, 0, "STASH_HIGH at the threshold");
    inputs_.lvl_stash = 8;
    tick();
    expect((read(0x010) >> kIrqStashHigh) & 1, 1, "STASH_HIGH from the level stash");
    // A set source keeps the bit through a clear
    write(0x010, 1u << kIrqStashHigh);
    expect((read(0x010) >> kIrqStashHigh) & 1, 1, "STASH_HIGH while the level stash is high");
    inputs_.lvl_stash = 0;
    write(0x01C, 2);
    write(0x010, 0x7F);
    inputs_.oid_stash = 3;
    tick();
    expect((read(0x010) >> kIrqStashHigh) & 1, 1, "STASH_HIGH with a lower threshold");
    inputs_.oid_stash = 0;
    write(0x010, 0x7F);
    for (uint32_t reason = 18; reason <= 23; ++reason) {
      forced_reject_ = static_cast<int>(reason);
      tick();
      forced_reject_ = -1;
      uint32_t want = (reason >= 20 && reason <= 22) ? 1 : 0;
      expect((read(0x010) >> kIrqTableFull) & 1, want, "TABLE_FULL by reason");
      write(0x010, 0x7F);
    }
    // Set and clear in one cycle: the set wins
    for (int round = 0; round < 20; ++round) {
      int bit = chance(50) ? kIrqHoldOverflow : kIrqQuarantine;
      race_hold_ = bit == kIrqHoldOverflow;
      race_quarantine_ = bit == kIrqQuarantine;
      race_hook_ = true;
      write(0x010, 0x7F);
      race_hold_ = race_quarantine_ = false;
      expect((read(0x010) >> bit) & 1, 1, "set racing a clear");
      write(0x010, 0x7F);
      expect(read(0x010), 0, "IRQ_RAW after clearing");
    }
    // Enables gate the pin
    forced_hold_ = true;
    tick();
    forced_hold_ = false;
    write(0x014, 0x7E);
    expect(top_->irq, 0, "irq with the bit disabled");
    expect(read(0x018), 0, "IRQ_STATUS with the bit disabled");
    write(0x014, 0x01, 0x1);
    expect(top_->irq, 1, "irq with the bit enabled");
    write(0x014, 0x00, 0x0);
    expect(read(0x014), 1, "IRQ_ENABLE after a write with no strobes");
    // Random sources and clears
    background_ = true;
    for (int round = 0; round < 300; ++round) {
      if (chance(40)) apb(true, 0x010, random32(), static_cast<uint8_t>(random(16)));
      if (chance(20)) apb(true, 0x014, random32(), static_cast<uint8_t>(random(16)));
      if (chance(10)) write(0x01C, random(16));
      read(chance(50) ? 0x010 : 0x018);
    }
    background_ = false;
  }

  void case_random_mix() {
    quiet();
    reset(2);
    background_ = true;
    complete_fault_pct_ = 30;
    complete_delay_ = 30;
    cmd_ready_pct_ = 70;
    for (int round = 0; round < 3000; ++round) {
      uint32_t pick = random(100);
      uint32_t addr;
      if (pick < 10) addr = 0x040;
      else if (pick < 30) addr = 0x080 + 4 * random(19);
      else if (pick < 50) addr = 0x100 + 4 * random(32);
      else if (pick < 65) addr = 0x200 + 4 * random(32);
      else addr = 4 * random(1024);
      bool is_write = chance(50);
      uint32_t data = random32();
      if (addr == 0x040 && chance(50)) {
        if (chance(50) && model_.fifo.empty()) stage_good_config();
        data = random(kInstruments + 2) | ((1 + random(3)) << 8);
      }
      apb(is_write, addr, data, chance(70) ? 0xF : static_cast<uint8_t>(random(16)));
    }
    background_ = false;
    settle();
    check_all_registers();
    check_cfg();
  }

  // Indicative counters: pulses, a write against a pulse in one cycle, and the wrap
  void case_indicative_counters() {
    quiet();
    reset(2);
    top_->preset_ind_valid = 0;
    background_ = true;
    for (int round = 0; round < 200; ++round) {
      uint32_t addr = chance(50) ? 0x038 : 0x03C;
      if (chance(30)) apb(true, addr, random32(), static_cast<uint8_t>(random(16)));
      else read(addr);
    }
    background_ = false;
    for (uint32_t addr : {0x038u, 0x03Cu}) {
      for (int round = 0; round < 4; ++round) {
        race_ind_ = true;
        race_hook_ = true;
        apb(true, addr, round == 0 ? 0 : random32(), static_cast<uint8_t>(round));
        race_ind_ = false;
        expect(read(addr), 0, "indicative counter after a write that met a pulse");
      }
    }
    for (int which = 0; which < 2; ++which) {
      top_->preset_ind_valid = 1;
      top_->preset_ind_abandoned = which;
      top_->preset_ind_value = 0xFFFFFFFEu;
      tick();
      top_->preset_ind_valid = 0;
      (which ? model_.ind_abandoned : model_.ind_published) = 0xFFFFFFFEu;
      uint32_t addr = which ? 0x03C : 0x038;
      expect(read(addr), 0xFFFFFFFEu, "preset indicative counter");
      for (int k = 0; k < 3; ++k) {
        forced_ind_ = true;
        tick();
        forced_ind_ = false;
      }
      uint32_t got = read(addr);
      expect(got, 1, "indicative counter after its wrap");
      expect(read(0x010) & (1u << kIrqCounterWrap), 0, "COUNTER_WRAP from an indicative counter");
    }
  }

  void case_reset_mid_traffic() {
    for (int round = 0; round < 8; ++round) {
      quiet();
      background_ = true;
      cmd_ready_pct_ = 30;
      complete_delay_ = 50;
      stage_good_config();
      for (int i = 0; i < 20; ++i) apb(true, 0x040, random(kInstruments) | ((2 + random(2)) << 8));
      // Reset with a transfer in its setup or access phase
      top_->s_apb_psel = 1;
      top_->s_apb_penable = 0;
      top_->s_apb_pwrite = 1;
      top_->s_apb_paddr = 0x014;
      top_->s_apb_pwdata = 0x7F;
      top_->s_apb_pstrb = 0xF;
      if (chance(50)) {
        tick();
        top_->s_apb_penable = 1;
      }
      background_ = false;
      reset(1 + random(3));
      // Access in the first cycle after reset
      expect(read(0x014), 0, "IRQ_ENABLE after reset");
      expect(read(0x00C), 1, "STATUS after reset");
      check_all_registers();
      check_cfg();
    }
  }

  // Transfers back to back with psel held high: each setup phase follows the
  // completing cycle of the one before, and each transfer is checked cycle by cycle
  void case_back_to_back() {
    quiet();
    reset(2);
    hold_bus_ = true;
    auto timed = [&](bool is_write, uint32_t addr, uint32_t data, int cycles, const char* what) {
      uint64_t start = cycle_;
      Result result = apb(is_write, addr, data);
      if (static_cast<int>(cycle_ - start) != cycles) {
        char text[160];
        snprintf(text, sizeof text, "%s took %d cycles with psel held, expected %d", what,
                 static_cast<int>(cycle_ - start), cycles);
        fail(text);
      }
      if (!top_->s_apb_psel) fail("psel dropped between held transfers");
      return result;
    };
    for (int round = 0; round < 40; ++round) {
      uint32_t value = random32();
      // Write then read the same register in the next transfer
      timed(true, 0x020, value, 2, "MAX_QUANTITY write");
      expect(timed(false, 0x020, 0, 2, "MAX_QUANTITY read").rdata, value, "MAX_QUANTITY read right after its write");
      // Errors on a read and on a write, between good transfers
      if (!timed(false, 0x050 + 4 * random(12), 0, 2, "unmapped read").error) fail("unmapped read without pslverr");
      if (!timed(true, 0x000, value, 2, "ID write").error) fail("read-only write without pslverr");
      expect(timed(false, 0x000, 0, 2, "ID read").rdata, 0x42574155u, "ID after a refused write");
      if (!timed(true, 0x11C + 0x20 * random(4), value, 2, "unmapped tier write").error)
        fail("unmapped tier write without pslverr");
      // Select an instrument and read its phase in the next transfer
      uint32_t instrument = random(kInstruments);
      timed(true, 0x048, instrument, 2, "PHASE_SELECT write");
      expect(timed(false, 0x04C, 0, 2, "PHASE read").rdata & 7, inputs_.phase[instrument], "PHASE right after its select");
      // Clear a counter and read it in the next transfer
      uint32_t reason = 1 + random(kReasonLast);
      idle_bus();
      preset_counter(reason, value | 1);
      timed(true, 0x200 + 4 * reason, 0, 2, "counter clear");
      expect(timed(false, 0x200 + 4 * reason, 0, 2, "counter read").rdata, 0, "counter right after its clear");
      // A command takes one wait state, and the staging write behind it is refused
      idle_bus();
      settle();
      bool issued = !timed(true, 0x040, random(kInstruments) | (2u << 8), 3, "OPEN write").error;
      if (!issued) fail("OPEN refused with nothing in flight");
      if (!timed(true, 0x084, value, 2, "staging write behind a command").error)
        fail("staging write right after a command without pslverr");
      if (!timed(true, 0x040, kInstruments | (2u << 8), 3, "refused OPEN write").error)
        fail("OPEN of an instrument out of range without pslverr");
    }
    hold_bus_ = false;
    idle_bus();
    settle();
  }

  // Reads of a register that changes in the setup cycle, the access cycle or between
  void case_read_changes() {
    quiet();
    reset(2);
    for (int round = 0; round < 20; ++round) {
      uint32_t reason = 1 + random(kReasonLast);
      uint32_t before = model_.counters[reason];
      // An increment in the access cycle is returned by the next read
      race_reject_ = static_cast<int>(reason);
      race_hook_ = true;
      expect(read(0x200 + 4 * reason), before, "counter read while it counts in the access cycle");
      race_reject_ = -1;
      expect(read(0x200 + 4 * reason), before + 1, "counter read after it counted");
      // An increment in the setup cycle lands at its end, after the read's sample
      race_reject_ = static_cast<int>(reason);
      race_setup_ = true;
      expect(read(0x200 + 4 * reason), before + 1, "counter read while it counts in the setup cycle");
      race_reject_ = -1;
      expect(read(0x200 + 4 * reason), before + 2, "counter read after it counted in the setup cycle");
      // An interrupt raised in the access cycle
      write(0x010, 0x7F);
      race_hold_ = true;
      race_hook_ = true;
      expect(read(0x010) & 1u, 0, "IRQ_RAW read while HOLD_OVERFLOW rises in the access cycle");
      race_hold_ = false;
      expect(read(0x010) & 1u, 1, "IRQ_RAW read after HOLD_OVERFLOW rose");
      // An indicative count in the access cycle
      uint32_t published = model_.ind_published;
      race_ind_ = true;
      race_hook_ = true;
      expect(read(0x038), published, "IND_PUBLISHED read while it counts in the access cycle");
      race_ind_ = false;
      expect(read(0x038), published + 1, "IND_PUBLISHED read after it counted");
    }
  }

  // Transfers at the edges of a reset: in their access phase in the cycle rst_n falls, cut off
  // in the setup phase or a wait state, and started in the first cycle after reset
  void case_reset_edges() {
    for (int round = 0; round < 24; ++round) {
      quiet();
      reset(2);
      write(0x014, 0x7F);
      write(0x020, 12345);
      int kind = round % 4;
      if (kind == 0 || kind == 1) {
        // The access phase is the cycle in which rst_n falls: pready stays low, and
        // the transfer is decided again in the first cycle after reset ends
        bool is_write = kind == 1;
        top_->s_apb_psel = 1;
        top_->s_apb_penable = 0;
        top_->s_apb_pwrite = is_write;
        top_->s_apb_paddr = is_write ? 0x020 : 0x014;
        top_->s_apb_pwdata = 777;
        top_->s_apb_pstrb = is_write ? 0xF : 0;
        tick();
        top_->s_apb_penable = 1;
        top_->rst_n = 0;
        completed_ = false;
        tick();
        if (completed_) fail("transfer completed in the cycle rst_n fell");
        reset(static_cast<int>(random(3)), true);
        decision_ = Decision();
        int cycles = 0;
        while (!completed_ && cycles < 40) {
          tick();
          ++cycles;
        }
        if (cycles != 2) {
          char text[120];
          snprintf(text, sizeof text, "transfer cut at the reset edge completed %d cycles after reset ended, expected 2",
                   cycles);
          fail(text);
        }
        if (last_error_) fail("pslverr on a transfer decided again after reset");
        uint32_t data = last_rdata_;
        idle_bus();
        tick();
        if (is_write) {
          expect(read(0x020), 777, "write decided again after reset");
        } else {
          expect(read(0x014), data, "read decided again after reset");
        }
        reset(1 + random(3));
      } else {
        // The setup phase, and maybe some access cycles, fall in reset; the access
        // phase then waits and is decided in the first cycle after reset ends
        bool command = kind == 3;
        top_->s_apb_psel = 1;
        top_->s_apb_penable = 0;
        top_->s_apb_pwrite = command ? 1 : chance(50);
        top_->s_apb_paddr = command ? 0x040 : (top_->s_apb_pwrite ? 0x01C : 0x020);
        top_->s_apb_pwdata = command ? (random(kInstruments) | (3u << 8)) : 9;
        top_->s_apb_pstrb = top_->s_apb_pwrite ? 0xF : 0;
        top_->rst_n = 0;
        tick();
        top_->s_apb_penable = 1;
        reset(static_cast<int>(random(3)), true);
        decision_ = Decision();
        completed_ = false;
        int cycles = 0;
        while (!completed_ && cycles < 40) {
          tick();
          ++cycles;
        }
        int want = command ? 3 : 2;
        if (cycles != want) {
          char text[120];
          snprintf(text, sizeof text, "transfer cut by reset completed %d cycles after reset ended, expected %d", cycles,
                   want);
          fail(text);
        }
        if (command && last_error_) fail("CLOSE decided after reset answered pslverr");
        if (!command && !top_->s_apb_pwrite) expect(last_rdata_, 1000000000u, "MAX_QUANTITY read decided after reset");
        idle_bus();
        for (int i = 0; i < 3; ++i) tick();
        reset(1 + random(3));
      }
      // The first cycle after reset: a setup phase there completes with no wait state
      switch (random(4)) {
        case 0: expect(read(0x014), 0, "IRQ_ENABLE in the first cycle after reset"); break;
        case 1: if (!apb(false, 0x3FC, 0).error) fail("unmapped read after reset without pslverr"); break;
        case 2: if (!apb(true, 0x024, 1).error) fail("read-only write after reset without pslverr"); break;
        default: if (!write(0x01C, 3)) fail("write in the first cycle after reset refused"); break;
      }
      expect(read(0x020), 1000000000u, "MAX_QUANTITY after reset");
      check_all_registers();
      check_cfg();
    }
  }

  // AUCTION_KIND: a staging register whose value 3 refuses OPEN, the kind in PHASE, and the
  // counters of the class codes
  void case_auction_kind() {
    quiet();
    reset(2);
    expect(read(0x0C8), 0, "AUCTION_KIND after reset");
    for (uint32_t value : {1u, 2u, 3u, 0xFFFFFFFEu, 0x5u}) {
      write(0x0C8, value);
      expect(read(0x0C8), value & 3u, "AUCTION_KIND read back");
      check_cfg();
    }
    write(0x0C8, 3);
    write(0x0C8, 0, 0xE);
    expect(read(0x0C8), 3, "AUCTION_KIND after a write without its byte");

    // OPEN is refused while the kind is 3, with CONFIG_ERROR and nothing issued
    cmd_ready_pct_ = 0;
    write(0x010, 0x7F);
    if (write(0x040, 4 | (2u << 8))) fail("OPEN accepted with AUCTION_KIND 3");
    expect((read(0x010) >> kIrqConfigError) & 1, 1, "CONFIG_ERROR after a refused OPEN");
    expect(read(0x00C) & 2, 0, "STATUS after a refused OPEN");
    if (!model_.fifo.empty() || top_->m_cmd_valid) fail("a refused OPEN was issued");
    expect(read(0x040), 4 | (2u << 8), "CMD after a refused OPEN");

    // CONFIGURE and CLOSE do not look at the kind
    stage_good_config();
    configure(5, true, "a good configuration with AUCTION_KIND 3");
    if (!write(0x040, 6 | (3u << 8))) fail("CLOSE refused with AUCTION_KIND 3");
    cmd_ready_pct_ = 100;
    settle();

    // Every other kind lets OPEN through, and stays while the OPEN is in flight
    for (uint32_t kind = 0; kind < 3; ++kind) {
      write(0x0C8, kind);
      cmd_ready_pct_ = 0;
      if (!write(0x040, (7 + kind) | (2u << 8))) fail("OPEN refused with a kind below 3");
      if (write(0x0C8, 3)) fail("AUCTION_KIND written while a command is in flight");
      expect(read(0x0C8), kind, "AUCTION_KIND after a refused write");
      expect(top_->cfg_auction_kind, kind, "cfg_auction_kind while the OPEN is in flight");
      cmd_ready_pct_ = 100;
      settle();
    }

    // PHASE bits 17:16 carry the selected instrument's kind
    for (uint32_t i = 0; i < kInstruments; ++i) {
      write(0x048, i);
      uint32_t phase = read(0x04C);
      expect((phase >> 16) & 3u, inputs_.kind[i], "PHASE kind");
      expect(phase >> 18, 0, "PHASE bits above the kind");
    }

    // The class codes have counters of their own and raise no TABLE_FULL
    write(0x010, 0x7F);
    for (uint32_t reason = 23; reason <= 25; ++reason) {
      forced_reject_ = static_cast<int>(reason);
      tick();
      tick();
      forced_reject_ = -1;
      tick();
      expect(read(0x200 + 4 * reason), 2, "class code counter");
      write(0x200 + 4 * reason, 0, 0x2);
      expect(read(0x200 + 4 * reason), 0, "class code counter after its clear");
    }
    expect((read(0x010) >> kIrqTableFull) & 1, 0, "TABLE_FULL after class codes");
    if (!apb(false, 0x268, 0).error) fail("REJECT_COUNT[26] read without pslverr");
    expect(read(0x004), 0x00010004u, "VERSION");
  }

  VerilatedContext* context() { return context_.get(); }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbw_csr_tb_top> top_;
  std::unique_ptr<bw_tb::Clock<Vbw_csr_tb_top>> clock_;
  Model model_;
  Inputs inputs_;
  std::deque<Completion> completions_;
  Completion done_now_{};
  Decision decision_;
  uint64_t cycle_ = 0;
  uint64_t commands_taken_ = 0;
  int case_errors_ = 0;
  int reset_edges_ = 0;
  bool background_ = false;
  bool auto_complete_ = true;
  int complete_delay_ = 8;
  int complete_fault_pct_ = 0;
  int cmd_ready_pct_ = 100;
  bool init_done_ = true;
  int frame_rate_ = 50;
  std::vector<uint32_t> issued_frames_;
  int forced_reject_ = -1;
  bool forced_hold_ = false;
  bool forced_quarantine_ = false;
  bool forced_ind_ = false;
  bool race_ind_ = false;
  bool race_hook_ = false;
  bool race_setup_ = false;
  bool hold_bus_ = false;
  int race_reject_ = -1;
  bool race_hold_ = false;
  bool race_quarantine_ = false;
  bool completed_ = false;
  int waits_ = 0;
  int max_waits_ = 0;
  uint32_t last_rdata_ = 0;
  bool last_error_ = false;
  bool last_cmd_refused_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_csr testbench", seed);
  Bench bench(seed);
  bw_tb::Tally tally;
  auto run = [&](const char* name, void (Bench::*body)()) { tally.Record(name, bench.run_case(name, body)); };
  run("reset_values", &Bench::case_reset_values);
  run("access_types", &Bench::case_access_types);
  run("configure_checks", &Bench::case_configure_checks);
  run("command_flow", &Bench::case_command_flow);
  run("command_frames", &Bench::case_command_frames);
  run("counters", &Bench::case_counters);
  run("interrupts", &Bench::case_interrupts);
  run("random_mix", &Bench::case_random_mix);
  run("indicative_counters", &Bench::case_indicative_counters);
  run("reset_mid_traffic", &Bench::case_reset_mid_traffic);
  run("back_to_back", &Bench::case_back_to_back);
  run("read_changes", &Bench::case_read_changes);
  run("reset_edges", &Bench::case_reset_edges);
  run("auction_kind", &Bench::case_auction_kind);
  return tally.Finish(bench.context());
}
