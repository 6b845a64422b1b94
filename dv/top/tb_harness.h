// Top-level testbench harness
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../model/bw_model.h"
#include "../model/bw_stim.h"

namespace tb {

class Monitor;

// Pin values of bw_top, inputs then outputs
struct Io {
  uint8_t rst_n = 0;
  uint64_t time_of_day = 0;
  uint64_t s_tdata = 0;
  uint8_t s_tkeep = 0;
  uint8_t s_tvalid = 0;
  uint8_t s_tlast = 0;
  uint8_t s_tuser = 0;
  uint8_t m_tready = 0;
  uint8_t psel = 0;
  uint8_t penable = 0;
  uint8_t pwrite = 0;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;

  uint8_t s_tready = 0;
  uint32_t m_tdata[4] = {0, 0, 0, 0};
  uint16_t m_tkeep = 0;
  uint8_t m_tvalid = 0;
  uint8_t m_tlast = 0;
  uint8_t pready = 0;
  uint32_t prdata = 0;
  uint8_t pslverr = 0;
  uint8_t irq = 0;
};

// The block under test: settle with the clock low, or run one clock edge
class Dut {
 public:
  virtual ~Dut() {}
  virtual void settle(Io& io) = 0;
  virtual void clock(Io& io) = 0;
};

struct Frame {
  std::vector<bw::Beat> beats;
  int gap_before = 0;
  uint64_t not_before = 0;  // earliest time of day for the first beat
};

// Record faults applied after the CRC is sealed
struct Fault {
  bool bad_crc = false;
  int flip_bit = -1;
  int beats = bw::kRecordBeats;
  bool no_last = false;
  int user_beat = -1;
  int keep_beat = -1;
  uint8_t keep_mask = 0xFF;
  int reserved_byte = -1;  // set before the CRC is sealed
  uint8_t reserved_value = 0;
};

enum EgressMode { EGRESS_READY = 0, EGRESS_RANDOM = 1, EGRESS_BLOCK = 2, EGRESS_BURSTS = 3 };

class Harness {
 public:
  Harness(Dut* dut, const bw::Params& params, uint64_t seed);

  // Clock and reset
  void tick();
  void run(uint64_t cycles);
  void reset(int cycles, bool check_init);
  // Reset in two steps, so that a test can drive the cycles between. With keep_apb
  // the APB pins stay as the test left them
  void begin_reset(bool keep_apb);
  void end_reset(bool check_init);
  bool wait_init();

  // Ingress
  void send(const Frame& frame);
  Frame make_frame(const bw::RecordFields& fields, const Fault& fault) const;
  void send_record(const bw::RecordFields& fields, const Fault& fault = Fault());
  bool ingress_idle() const { return frames_.empty() && !in_frame_; }
  // A message's first beat has moved and its second has not
  bool egress_mid_message() const { return out_beat_ == 1; }
  void pause_ingress(bool paused) { paused_ = paused; }
  void wait_ingress_idle();
  void set_ingress(double gap_inside, double gap_between) {
    gap_inside_ = gap_inside;
    gap_between_ = gap_between;
  }
  // Egress ready while rst_n is low: random unless a test holds it high
  void hold_ready_in_reset(bool high) { ready_in_reset_ = high; }
  void set_egress(EgressMode mode, double probability = 1.0, int on = 0, int off = 0) {
    egress_mode_ = mode;
    egress_probability_ = probability;
    burst_on_ = on;
    burst_off_ = off;
  }

  // APB
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr);
  bool apb_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  bool read_check(uint32_t addr, const char* name);
  // A write that the block must refuse for a reason the model does not time
  void apb_write_refused(uint32_t addr, uint32_t data);
  void check_registers();
  // APB pins for the next cycle, for a test that drives its transfers cycle by cycle
  void apb_pins(bool psel, bool penable, bool pwrite, uint32_t addr, uint32_t wdata = 0, uint32_t strb = 0xF);
  // Pins of the cycle that the last clock edge closed
  const Io& last_cycle() const { return sampled_; }
  // Inputs set for the next cycle, and the outputs that cycle would show with other
  // inputs; the next tick drives and settles its own inputs again
  const Io& pins() const { return io_; }
  Io outputs_with(const Io& inputs);

  // Commands
  void wait_command_idle();
  // Let the next commands be written close to their instrument's end
  void allow_near_end(bool allow) { near_end_ok_ = allow; }
  int command(int instrument, int code, bool wait_done = true);
  void stage(const bw::InstrSetup& setup);
  void configure_open(int instrument, const bw::InstrSetup& setup);

  // Sessions as the stimulus sees them
  uint32_t next_seq(int session) { return seq_[session]++; }
  void set_seq(int session, uint32_t seq) { seq_[session] = seq; }
  uint32_t peek_seq(int session) const { return seq_[session]; }
  uint64_t new_coid() { return ++coid_counter_; }

  // Completion
  bool drain(uint64_t limit = 2000000);
  void check(bool condition, const std::string& what);
  void error(const std::string& what);
  void note(const std::string& what);

  // Observed messages
  struct Seen {
    bw::Msg msg;
    uint64_t cycle;
  };
  const std::vector<Seen>& seen() const { return seen_; }
  void clear_seen() { seen_.clear(); }

  bw::Model& model() { return *model_; }
  const bw::Params& params() const { return params_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t seed() const { return seed_; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  uint64_t below(uint64_t n) { return n ? rng_() % n : 0; }

  uint64_t cycle() const { return cycle_; }
  bool irq() const { return io_.irq != 0; }
  uint64_t now() const { return io_.time_of_day; }
  void set_tod_step(uint64_t step) { tod_step_ = step; }
  uint64_t tod_step() const { return tod_step_; }
  // Cycle in which the time of day first reached a value, recorded on request
  void watch_time(uint64_t time) { watch_time_ = time; watch_cycle_ = 0; }
  uint64_t watch_cycle() const { return watch_cycle_; }

  int errors() const { return errors_; }
  bool aborted() const { return aborted_; }

  // Statistics
  uint64_t tready_low_cycles = 0;
  uint64_t counted_cycles = 0;
  bool count_tready = false;
  uint64_t frames_sent = 0;
  uint64_t messages_seen = 0;
  std::vector<uint64_t> last_stamps;
  std::map<std::pair<int, int>, uint64_t> tally;  // (type, code) of checked messages
  uint64_t egress_stall_cycles = 0;
  uint64_t ingress_gap_cycles = 0;
  std::string cover_summary() const;

  // Observer of each message once the model has taken it
  std::function<void(const bw::Msg&)> on_message;
  // The book monitor's own observer of each message, which a test's observer leaves in place
  std::function<void(const bw::Msg&)> monitor_message;
  // Observer of a reset: true as it starts, false once initialization is done
  std::function<void(bool)> on_reset;
  // The book monitor of the running test
  Monitor* monitor = nullptr;

 private:
  void drive_ingress();
  void drive_egress();
  void after_edge(bool in_fire, bool out_fire, bool apb_done);
  void check_apb_pins();
  void check_wait_states(bool write, uint32_t addr, uint32_t data, int waits);

  Dut* dut_;
  bw::Params params_;
  std::unique_ptr<bw::Model> model_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  Io io_;
  Io sampled_;
  uint64_t cycle_ = 0;
  uint64_t tod_step_ = 1;
  uint64_t watch_time_ = 0;
  uint64_t watch_cycle_ = 0;
  bool in_reset_ = true;
  uint64_t first_active_cycle_ = 0;

  // Ingress
  std::deque<Frame> frames_;
  bool in_frame_ = false;
  size_t beat_index_ = 0;
  int gap_ = 0;
  bool paused_ = false;
  double gap_inside_ = 0.0;
  double gap_between_ = 0.0;
  std::vector<bw::Beat> current_;

  // Egress
  EgressMode egress_mode_ = EGRESS_READY;
  double egress_probability_ = 1.0;
  int burst_on_ = 0;
  int burst_off_ = 0;
  bool ready_in_reset_ = false;
  int burst_count_ = 0;
  bool burst_state_ = true;
  int out_beat_ = 0;
  bw::Msg out_msg_{};
  bool out_pending_ = false;
  Io out_hold_;
  std::vector<Seen> seen_;
  uint64_t egress_busy_run_ = 0;
  uint64_t busy_before_ = 0;
  uint64_t last_not_ready_cycle_ = 0;

  // APB
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_err_ = false;
  bool apb_pins_known_ = false;
  bool reset_edge_before_ = false;

  bool near_end_ok_ = false;
  uint64_t last_progress_ = 0;
  uint32_t seq_[bw::kSessions];
  uint64_t coid_counter_ = 0;
  int errors_ = 0;
  bool aborted_ = false;
  bool verbose_ = false;
  bool trace_ = false;
};

// Record builders and prices of the top-level tests. An instrument's reference
// price is 100 plus its number, and band index i lies i - 1,024 ticks of 0.01 away.
constexpr int64_t kTick = 1000000;

inline int64_t ref_of(int instrument) { return (100 + instrument) * bw::kPriceScale; }

inline int64_t price_at(int instrument, int index) { return ref_of(instrument) + int64_t(index - bw::kRefIndex) * kTick; }

inline bw::RecordFields add_order(Harness& h, int instrument, int session, int side, int64_t price, uint32_t qty,
                                  bool market = false, uint32_t disp = 0) {
  bw::RecordFields f;
  f.kind = bw::KIND_ADD;
  f.instrument = instrument;
  f.session = session;
  f.side = side;
  f.otype = market ? 1 : 0;
  f.price = market ? 0 : price;
  f.qty = qty;
  f.disp = disp;
  f.seq = h.next_seq(session);
  f.coid = h.new_coid();
  return f;
}

inline bw::RecordFields cancel_order(Harness& h, int instrument, int session, uint64_t coid) {
  bw::RecordFields f;
  f.kind = bw::KIND_CANCEL;
  f.instrument = instrument;
  f.session = session;
  f.seq = h.next_seq(session);
  f.coid = coid;
  return f;
}

inline bw::RecordFields modify_order(Harness& h, int instrument, int session, uint64_t coid, int side, int64_t price,
                                     uint32_t qty, uint32_t disp) {
  bw::RecordFields f;
  f.kind = bw::KIND_MODIFY;
  f.instrument = instrument;
  f.session = session;
  f.side = side;
  f.otype = 0;
  f.price = price;
  f.qty = qty;
  f.disp = disp;
  f.seq = h.next_seq(session);
  f.coid = coid;
  return f;
}

// Tests
using TestFn = std::function<void(Harness&)>;
std::map<std::string, TestFn>& test_registry();
std::map<std::string, TestFn>& ind_test_registry();
void add_end_tests(std::map<std::string, TestFn>& registry);
void register_feed_tests(std::map<std::string, TestFn>& registry);
void add_probe_tests(std::map<std::string, TestFn>& registry);
void add_order_tests(std::map<std::string, TestFn>& registry);
void add_scan_tests(std::map<std::string, TestFn>& registry);
void add_replay_tests(std::map<std::string, TestFn>& registry);
void add_apb_tests(std::map<std::string, TestFn>& registry);
void add_kinds_tests(std::map<std::string, TestFn>& registry);
void add_wide_tests(std::map<std::string, TestFn>& registry);
void add_budget_tests(std::map<std::string, TestFn>& registry);
void add_record_rate_tests(std::map<std::string, TestFn>& registry);
void add_reset_tests(std::map<std::string, TestFn>& registry);
void add_export_rate_tests(std::map<std::string, TestFn>& registry);
void add_export_shapes_tests(std::map<std::string, TestFn>& registry);
void add_export_random_tests(std::map<std::string, TestFn>& registry);
void add_shapes_tests(std::map<std::string, TestFn>& registry);
void add_ends_tests(std::map<std::string, TestFn>& registry);
// Share of CO and IO orders, and of volatility auctions, in the random tests with classes
// Sustained interval between events over the middle 80% of them, the reading of the
// allocation rate target; needs more than 10 events
inline double middle_interval(const std::vector<uint64_t>& cycles) {
  size_t low = cycles.size() / 10;
  size_t high = cycles.size() - 1 - cycles.size() / 10;
  return double(cycles[high] - cycles[low]) / double(high - low);
}
bw::ClassMix kinds_mix();
bool run_case_file(Harness& h, const std::string& path);

}  // namespace tb
