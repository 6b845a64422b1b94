// Phase control testbench

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vbw_ctl.h"
#include "bw_tb.h"
#include "ctl_model.h"

static const int NUM_INSTRUMENTS = 128;
static const int HOLD_DEPTH = 256;
static const int MAX_BAND_INDEX = 2047;
static const uint64_t DRAIN_LIMIT = 40000;

struct Notice {
  uint64_t at;
  int code;
  int instr;
  int flags;
  uint64_t aux;
};

struct Outcome {
  bool extend;
  bool high_side;
};

class Bench {
 public:
  Vbw_ctl* dut;
  bw_tb::Clock<Vbw_ctl>* clock;
  std::mt19937_64 rng;
  Model model{NUM_INSTRUMENTS, HOLD_DEPTH};
  Config cfg;
  uint64_t cycle = 0;
  uint64_t tod = 1000;
  bool in_reset = false;
  int errors = 0;

  // Record path side
  std::deque<Token> pending;
  std::deque<uint64_t> stamps;
  uint64_t present_from = 0;
  double tok_valid_prob = 1.0;
  bool tok_presented = false;

  // Engine side
  double ready_prob = 1.0;
  uint32_t done_delay_min = 4;
  uint32_t done_delay_max = 40;
  double extend_prob = 0.0;
  std::vector<Notice> notices;
  std::vector<bool> withhold;
  std::vector<Notice> withheld;
  std::vector<std::deque<Outcome>> planned;
  bool noise_notices = true;
  int tod_step_max = 1;
  double class_prob = 0.0;

  // Observations
  std::vector<int> uncross_order;
  std::vector<uint64_t> uncross_cycle;
  std::vector<uint64_t> record_op_cycle;
  int overflow_pulses = 0;
  uint64_t last_op_cycle = 0;
  uint64_t last_take_cycle = 0;
  int ops_seen = 0;
  int swaps = 0;
  int ind_cfg_seen = 0;
  uint32_t seq_counter = 1;

  explicit Bench(uint64_t seed) : rng(seed) {
    dut = new Vbw_ctl;
    clock = new bw_tb::Clock<Vbw_ctl>(dut, Verilated::threadContextp());
    withhold.assign(NUM_INSTRUMENTS, false);
    planned.assign(NUM_INSTRUMENTS, std::deque<Outcome>());
    uncross_cycle.assign(NUM_INSTRUMENTS, 0);
    record_op_cycle.assign(NUM_INSTRUMENTS, 0);
  }
  ~Bench() {
    dut->final();
    delete clock;
    delete dut;
  }

  uint64_t rand_below(uint64_t n) { return n ? rng() % n : 0; }
  bool chance(double p) { return (rng() >> 11) * (1.0 / 9007199254740992.0) < p; }

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    va_list ap;
    va_start(ap, fmt);
    std::printf("ERROR cycle %" PRIu64 ": ", cycle);
    std::vprintf(fmt, ap);
    std::printf("\n");
    va_end(ap);
    errors++;
  }

  // Drive one token or notice image
  template <int N, typename W>
  static void drive(W& port, const Bits<N>& b) {
    for (int i = 0; i < N; i++) port[i] = b.w[i];
  }
  template <int N, typename W>
  static Bits<N> sample(const W& port) {
    Bits<N> b;
    for (int i = 0; i < N; i++) b.w[i] = port[i];
    return b;
  }

  void drive_config() {
    dut->cfg_ref_price = cfg.ref_price;
    dut->cfg_collar_lo = cfg.collar_lo;
    dut->cfg_collar_hi = cfg.collar_hi;
    dut->cfg_ext_step = cfg.ext_step;
    dut->cfg_ext_max = cfg.ext_max;
    dut->cfg_ext_duration = cfg.ext_duration;
    dut->cfg_end = cfg.end;
    dut->cfg_random_window = cfg.random_window;
    dut->cfg_random_seed = cfg.random_seed;
    dut->cfg_ind_interval = cfg.ind_interval;
    dut->cfg_auction_kind = cfg.auction_kind;
  }

  bool any_command_busy() const {
    for (const Instrument& s : model.inst)
      if (s.cmd_busy) return true;
    return false;
  }

  void set_config(const Config& c) {
    if (any_command_busy()) error("testbench changed the staged settings with a command in flight");
    cfg = c;
  }

  // One clock cycle
  void step() {
    dut->rst_n = !in_reset;
    dut->time_of_day = tod;
    bool present = !pending.empty() && cycle >= present_from &&
        (tok_presented || chance(tok_valid_prob));
    dut->s_tok_valid = present;
    if (present) drive(dut->s_tok_data, pending.front().pack());
    tok_presented = present;
    dut->stamp_front_valid = !stamps.empty();
    dut->stamp_front = stamps.empty() ? 0 : stamps.front();
    dut->m_op_ready = chance(ready_prob);
    drive_config();

    // Send at most one commit notice
    int notice_index = -1;
    for (size_t k = 0; k < notices.size(); k++)
      if (notices[k].at <= cycle && (notice_index < 0 || notices[k].at < notices[notice_index].at))
        notice_index = (int)k;
    Notice sent{};
    dut->commit_valid = notice_index >= 0;
    if (notice_index >= 0) {
      sent = notices[notice_index];
      notices.erase(notices.begin() + notice_index);
      Bits<commit::WORDS> c;
      c.set(commit::CODE, sent.code);
      c.set(commit::INSTR, sent.instr);
      c.set(commit::FLAGS, sent.flags);
      c.set(commit::AUX, sent.aux);
      drive(dut->commit_data, c);
    } else {
      Bits<commit::WORDS> c;
      drive(dut->commit_data, c);
    }

    clock->Fall();

    bool tok_take = present && dut->s_tok_ready;
    bool op_take = dut->m_op_valid && dut->m_op_ready;
    OpBits op_seen = sample<op::WORDS>(dut->m_op_data);
    bool pop = dut->stamp_pop;
    bool done_valid = dut->cmd_done_valid;
    int done_instr = dut->cmd_done_instrument;
    int done_result = dut->cmd_done_result;
    bool overflow = dut->hold_overflow;
    bool ind_cfg = dut->ind_cfg_valid;
    int ind_cfg_instr = dut->ind_cfg_instrument;
    uint32_t ind_cfg_interval = dut->ind_cfg_interval;

    if (in_reset) {
      if (cycle > reset_start + 1) {
        if (dut->s_tok_ready) error("s_tok_ready high in reset");
        if (dut->m_op_valid) error("m_op_valid high in reset");
        if (pop) error("stamp_pop in reset");
      }
    }

    clock->Rise();
    model.cycle = cycle;
    model.tod = tod;
    if (bw_tb::TakeAssertion(Verilated::threadContextp())) error("assertion failed in the checker");

    if (!in_reset) {
      if (notice_index >= 0 && sent.code == OP_DONE) model.done(sent.instr, sent.flags, sent.aux, cfg);
      if (tok_take) {
        last_take_cycle = cycle;
        Token t = pending.front();
        pending.pop_front();
        tok_presented = false;
        model.arrive(t, cfg);
      }
      if (pop) {
        if (stamps.empty()) error("stamp_pop with no record outstanding");
        else stamps.pop_front();
      }
      if (op_take) check_op(op_seen);
      if (op_take && (op_seen.get(op::CODE) == OP_ADD || op_seen.get(op::CODE) == OP_CANCEL))
        record_op_cycle[op_seen.get(op::INSTR)] = cycle;
      if (done_valid) check_done(done_instr, done_result);
      if (overflow) overflow_pulses++;
      if (ind_cfg) check_ind_cfg(ind_cfg_instr, ind_cfg_interval);
      time_fire();
    }
    cycle++;
    tod += 1 + (tod_step_max > 1 ? rand_below(tod_step_max) : 0);
  }

  uint64_t reset_start = 0;

  // Fire ends in the model once every earlier record of the instrument has been taken
  void time_fire() {
    for (int i = 0; i < NUM_INSTRUMENTS; i++) {
      if (!model.live(i) || !model.inst[i].list.empty() || model.inst[i].racing ||
          tod < model.inst[i].end)
        continue;
      bool earlier = false;
      for (const Token& t : pending)
        if (t.instrument_bound() && !t.is_cmd && t.instr == i && t.stamp < model.inst[i].end) earlier = true;
      if (!earlier) model.fire_by_time(i);
    }
  }

  static std::string describe(const OpBits& o) {
    char buf[320];
    std::snprintf(buf, sizeof(buf),
                  "code %d instr %d phase %d flags %d aux %016" PRIx64 " price %" PRIx64
                  " seq %u reason %d kind %d coid %016" PRIx64,
                  (int)o.get(op::CODE), (int)o.get(op::INSTR), (int)o.get(op::PHASE),
                  (int)o.get(op::FLAGS), o.get(op::AUX), o.get(op::PRICE), (unsigned)o.get(op::SEQ),
                  (int)o.get(op::REASON), (int)o.get(op::KIND), o.get(op::COID));
    return buf;
  }

  void check_op(const OpBits& o) {
    ops_seen++;
    last_op_cycle = cycle;
    int code = o.get(op::CODE);
    int reason = o.get(op::REASON);
    if (code == OP_UNCROSS || code == OP_STATE) {
      Instrument& s = model.inst[o.get(op::INSTR)];
      bool call_state = code == OP_STATE && o.get(op::PHASE) == PH_CALL;
      if (s.racing) model.resolve_race(o.get(op::INSTR), code == OP_UNCROSS || (call_state && s.undrawn), cfg);
      if (s.fire_unseen && ((code == OP_UNCROSS && !s.unseen_draw) ||
                            (call_state && s.unseen_draw && o.get(op::AUX) == s.end)))
        s.fire_unseen = false;
    }
    std::deque<OpBits>* queue;
    if (code == OP_ACK || (code == OP_REJECT && reason < RSN_INSTR_STATE)) {
      queue = &model.expect_global;
    } else {
      queue = &model.inst[o.get(op::INSTR)].expect;
    }
    if (queue->empty()) {
      error("unexpected op: %s", describe(o).c_str());
    } else if (closing_swap(*queue, o)) {
      swaps++;
    } else if (!(queue->front() == o)) {
      error("op mismatch\n  got      %s\n  expected %s", describe(o).c_str(),
            describe(queue->front()).c_str());
      queue->pop_front();
    } else {
      queue->pop_front();
    }
    react(o);
  }

  static bool closed_state(const OpBits& o) {
    return o.get(op::CODE) == OP_STATE && o.get(op::PHASE) == PH_CLOSED;
  }
  static bool state_reject(const OpBits& o) {
    return o.get(op::CODE) == OP_REJECT && o.get(op::REASON) == RSN_INSTR_STATE;
  }

  // A record rejected while its instrument closes may land on either side of the closed state op
  static bool closing_swap(std::deque<OpBits>& queue, const OpBits& o) {
    const size_t window = 8;
    if (queue.front() == o) return false;
    if (closed_state(o)) {
      for (size_t k = 1; k < queue.size() && k <= window; k++) {
        if (!state_reject(queue[k - 1])) return false;
        if (queue[k] == o) {
          queue.erase(queue.begin() + k);
          return true;
        }
      }
      return false;
    }
    if (state_reject(o) && queue.size() >= 2 && closed_state(queue[0]) && queue[1] == o) {
      queue.erase(queue.begin() + 1);
      return true;
    }
    return false;
  }

  // Play the engine
  void react(const OpBits& o) {
    int code = o.get(op::CODE);
    int i = o.get(op::INSTR);
    if (code == OP_UNCROSS) {
      uncross_order.push_back(i);
      uncross_cycle[i] = cycle;
      uint64_t a = o.get(op::AUX);
      int lo = (a >> aux::COLLAR_LO.lsb) & 0x7ff;
      int hi = (a >> aux::COLLAR_HI.lsb) & 0x7ff;
      int count = (a >> aux::EXT_COUNT.lsb) & 0xff;
      int max = (a >> aux::EXT_MAX.lsb) & 0xff;
      int step_size = (a >> aux::EXT_STEP.lsb) & 0x7ff;
      Outcome out{false, false};
      if (!planned[i].empty()) {
        out = planned[i].front();
        planned[i].pop_front();
      } else if (count < max && chance(extend_prob)) {
        out = Outcome{true, chance(0.5)};
      }
      Notice n{cycle + done_delay_min + rand_below(done_delay_max - done_delay_min + 1), OP_DONE, i, 0, 0};
      if (out.extend) {
        if (out.high_side) hi = std::min(MAX_BAND_INDEX, hi + step_size);
        else lo = std::max(0, lo - step_size);
        n.flags = 1 << DONE_EXTEND;
        n.aux = ((uint64_t)lo << aux::COLLAR_LO.lsb) | ((uint64_t)hi << aux::COLLAR_HI.lsb) |
                ((uint64_t)(count + 1) << aux::EXT_COUNT.lsb);
      }
      if (withhold[i]) withheld.push_back(n);
      else notices.push_back(n);
    } else if (code == OP_STATE) {
      if (o.get(op::PHASE) == PH_CLOSING) {
        notices.push_back(Notice{cycle + done_delay_min + rand_below(done_delay_max - done_delay_min + 1),
                                 OP_DONE, i, 1 << DONE_PURGE, 0});
      }
      if (noise_notices) notices.push_back(Notice{cycle + 2, OP_STATE, i, 0, 0});
    }
  }

  void release(int i) {
    withhold[i] = false;
    for (size_t k = 0; k < withheld.size();) {
      if (withheld[k].instr == i) {
        withheld[k].at = cycle + 1;
        notices.push_back(withheld[k]);
        withheld.erase(withheld.begin() + k);
      } else {
        k++;
      }
    }
  }

  void check_ind_cfg(int i, uint32_t interval) {
    Instrument& s = model.inst[i];
    if (s.ind_configs == 0) {
      error("indicative setting for instrument %d with no configure applied", i);
      return;
    }
    s.ind_configs--;
    ind_cfg_seen++;
    if (interval != s.ind_interval)
      error("indicative interval %u for instrument %d, expected %u", interval, i, s.ind_interval);
  }

  void check_done(int i, int result) {
    Instrument& s = model.inst[i];
    if (s.racing) model.resolve_race(i, false, cfg);
    if (!s.cmd_busy) error("command done for instrument %d with no command in flight", i);
    if (s.expect_done.empty()) {
      error("unexpected command done for instrument %d result %d", i, result);
    } else {
      if (s.expect_done.front() != result)
        error("command done for instrument %d result %d expected %d", i, result, s.expect_done.front());
      s.expect_done.pop_front();
    }
    s.cmd_busy = false;
  }

  // Traffic
  Token record(int i, int kind) {
    Token t;
    t.kind = kind;
    t.instr = i;
    t.session = rand_below(16);
    t.channel = t.session;
    t.seq = seq_counter++;
    t.side = rand_below(2);
    t.otype = rand_below(2);
    t.coid = rng();
    t.price = rng() >> 20;
    t.qty = 1 + rand_below(100000);
    t.disp = rand_below(2) ? 0 : rand_below(t.qty);
    t.place = rand_below(4);
    t.tick = rand_below(2048);
    t.instr_raw = i;
    t.kind_raw = kind;
    t.side_raw = t.side;
    t.otype_raw = t.otype;
    if (class_prob > 0 && (kind == K_ADD || kind == K_MODIFY) && chance(class_prob))
      set_class(t, chance(0.5) ? CLASS_CO : CLASS_IO, chance(0.25) ? (int)rand_below(3) : PLACE_IN_BAND);
    return t;
  }

  // Give a record a class and a place that agrees with its order type. Ingress refuses IO
  // market orders, so an IO record never has the market place.
  static void set_class(Token& t, int order_class, int place) {
    t.order_class = order_class;
    t.place = place;
    t.otype = place == PLACE_MARKET ? 1 : 0;
    t.otype_raw = t.otype;
  }

  Token class_record(int i, int kind, int order_class, int place) {
    Token t = record(i, kind);
    set_class(t, order_class, place);
    return t;
  }

  Token upstream_reject() {
    Token t = record(rand_below(NUM_INSTRUMENTS), K_ADD);
    t.reason = 1 + rand_below(14);
    t.kind_raw = rand_below(256);
    t.instr_raw = rand_below(65536);
    t.kind = t.kind_raw & 7;
    t.side_raw = rand_below(2);
    t.otype_raw = rand_below(2);
    return t;
  }

  void send(Token t) {
    if (!t.is_cmd) {
      t.stamp = tod;
      stamps.push_back(tod);
    }
    pending.push_back(t);
  }

  void send_record(int i, int kind) { send(record(i, kind)); }

  void send_command(int i, int cmd, int res = RES_OK) {
    if (model.inst[i].cmd_busy) error("testbench issued a second command for instrument %d", i);
    model.inst[i].cmd_busy = true;
    Token t;
    t.is_cmd = true;
    t.cmd = cmd;
    t.cmd_res = res;
    t.instr = i;
    t.instr_raw = i;
    send(t);
  }

  void run(uint64_t n) {
    for (uint64_t k = 0; k < n; k++) step();
  }

  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
    bw_tb::Watchdog watchdog(limit);
    watchdog.Start(cycle);
    while (!watchdog.Expired(cycle + 1)) {
      if (done()) return true;
      step();
    }
    error("watchdog: %s not reached after %" PRIu64 " cycles", what, limit);
    return false;
  }

  bool quiet() const {
    if (!pending.empty() || !notices.empty()) return false;
    if (!model.expect_global.empty()) return false;
    for (const Instrument& s : model.inst)
      if (!s.expect.empty() || !s.expect_done.empty() || s.ind_configs || s.racing) return false;
    return !dut->m_op_valid && cycle > last_op_cycle + 8 && cycle > last_take_cycle + 8;
  }

  bool drain() { return run_until([this] { return quiet(); }, DRAIN_LIMIT, "drain"); }

  void enter_reset() {
    in_reset = true;
    reset_start = cycle;
  }

  void reset(int cycles = 4) {
    enter_reset();
    Token junk = record(0, K_ADD);
    pending.clear();
    stamps.clear();
    pending.push_back(junk);
    notices.clear();
    withheld.clear();
    withhold.assign(NUM_INSTRUMENTS, false);
    planned.assign(NUM_INSTRUMENTS, std::deque<Outcome>());
    run(cycles);
    pending.clear();
    tok_presented = false;
    model.reset();
    ind_cfg_seen = 0;
    overflow_pulses = 0;
    ops_seen = 0;
    swaps = 0;
    uncross_order.clear();
    in_reset = false;
  }

  // Configure and open a group of instruments with one staged setting
  void open_all(const std::vector<int>& list, const Config& c) {
    set_config(c);
    for (int i : list) send_command(i, CMD_CONFIGURE);
    drain();
    for (int i : list) send_command(i, CMD_OPEN);
    drain();
  }

  void check_hold(int used, int high, int overflows) {
    if ((int)dut->hold_used != used) error("hold_used %d expected %d", (int)dut->hold_used, used);
    if ((int)dut->hold_high != high) error("hold_high %d expected %d", (int)dut->hold_high, high);
    if (overflow_pulses != overflows)
      error("hold_overflow pulsed %d times, expected %d", overflow_pulses, overflows);
    if (model.overflows != overflows)
      error("model counted %d overflows, expected %d", model.overflows, overflows);
  }

  int read_phase(int i) {
    dut->phase_select = i;
    run(2);
    return dut->phase_value;
  }

  int read_kind(int i) {
    dut->phase_select = i;
    run(2);
    return dut->phase_kind;
  }

  bool closed_bit(int i) { return (dut->instr_closed[i / 32] >> (i % 32)) & 1; }
  bool open_bit(int i) { return (dut->instr_open[i / 32] >> (i % 32)) & 1; }
};

#include "ctl_tests.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::threadContextp()->fatalOnError(false);
  const uint64_t seed = bw_tb::Seed(argc, argv);
  bw_tb::Banner("bw_ctl unit test", seed);

  const char* only = nullptr;
  for (int k = 1; k < argc; k++)
    if (std::strncmp(argv[k], "+test=", 6) == 0) only = argv[k] + 6;

  Bench bench(seed);
  bw_tb::Tally tally;
  for (const TestCase& tc : test_cases()) {
    if (only && std::strcmp(only, tc.name) != 0) continue;
    int before = bench.errors;
    bench.reset();
    std::printf("running %s\n", tc.name);
    std::fflush(stdout);
    tc.run(bench);
    bench.drain();
    if (bench.errors != before) std::printf("  %d errors\n", bench.errors - before);
    tally.Record(tc.name, bench.errors == before);
    std::fflush(stdout);
  }
  return tally.Finish(Verilated::threadContextp());
}
