// Top-level testbench harness
#include "tb_harness.h"
#include "tb_cover.h"

#include <cstdio>
#include <cstdlib>
#include <stdexcept>

namespace tb {

namespace {

constexpr uint64_t kTimeBase = 1000000;
constexpr uint64_t kWatchdogCycles = 200000;
constexpr int kMaxErrors = 10;
constexpr int kApbTimeout = 40;
constexpr int kCommandQuiet = 40;
constexpr int kCmdWaitStates = 32;
constexpr uint64_t kEndClearance = 2000;
constexpr uint32_t kStatusInitDone = 1u << 0;
constexpr uint32_t kStatusCmdBusy = 1u << 1;

struct Abort : std::runtime_error {
  explicit Abort(const std::string& what) : std::runtime_error(what) {}
};

}  // namespace

Harness::Harness(Dut* dut, const bw::Params& params, uint64_t seed) : dut_(dut), params_(params), seed_(seed), rng_(seed) {
  verbose_ = std::getenv("BW_VERBOSE") != nullptr;
  trace_ = std::getenv("BW_MOCK_TRACE") != nullptr;
  model_.reset(new bw::Model(params_));
  for (auto& s : seq_) s = 1;
}

void Harness::check(bool condition, const std::string& what) {
  if (!condition) error(what);
}

void Harness::error(const std::string& what) {
  ++errors_;
  std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  std::fflush(stdout);
  if (errors_ >= kMaxErrors) {
    aborted_ = true;
    throw Abort("too many errors");
  }
}

void Harness::note(const std::string& what) {
  std::printf("  cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
  std::fflush(stdout);
}

// ---------------------------------------------------------------------------
// Stimulus construction

Frame Harness::make_frame(const bw::RecordFields& fields, const Fault& fault) const {
  uint8_t bytes[bw::kRecordBytes];
  bw::build_record(fields, bytes);
  if (fault.reserved_byte >= 0) {
    bytes[fault.reserved_byte] = fault.reserved_value;
    bw::seal_record(bytes);
  }
  if (fault.bad_crc) bytes[60] ^= 0x01;
  if (fault.flip_bit >= 0) bytes[fault.flip_bit / 8] ^= uint8_t(1u << (fault.flip_bit % 8));
  Frame f;
  f.beats = bw::record_to_beats(bytes);
  int beats = fault.beats;
  if (fault.no_last && beats <= bw::kRecordBeats) beats = bw::kRecordBeats + 1;
  f.beats.resize(size_t(beats));
  for (size_t i = 0; i < f.beats.size(); ++i) {
    if (i >= size_t(bw::kRecordBeats)) f.beats[i].data = 0;
    f.beats[i].keep = 0xFF;
    f.beats[i].last = (i + 1 == f.beats.size());
  }
  if (fault.user_beat >= 0 && fault.user_beat < beats) f.beats[size_t(fault.user_beat)].user = true;
  if (fault.keep_beat >= 0 && fault.keep_beat < beats) f.beats[size_t(fault.keep_beat)].keep = fault.keep_mask;
  return f;
}

void Harness::send(const Frame& frame) { frames_.push_back(frame); }

void Harness::send_record(const bw::RecordFields& fields, const Fault& fault) { send(make_frame(fields, fault)); }

// ---------------------------------------------------------------------------
// Clocking

void Harness::drive_ingress() {
  if (in_reset_) {
    io_.s_tvalid = 0;
    return;
  }
  if (io_.s_tvalid) return;  // held until accepted
  if (!in_frame_) {
    if (frames_.empty() || paused_) return;
    if (io_.time_of_day < frames_.front().not_before) return;
    if (gap_ == 0 && frames_.front().gap_before > 0) {
      gap_ = frames_.front().gap_before;
      frames_.front().gap_before = 0;
    }
  }
  if (gap_ > 0) {
    --gap_;
    return;
  }
  if (!in_frame_) {
    in_frame_ = true;
    beat_index_ = 0;
    current_.clear();
  }
  const bw::Beat& beat = frames_.front().beats[beat_index_];
  io_.s_tvalid = 1;
  io_.s_tdata = beat.data;
  io_.s_tkeep = beat.keep;
  io_.s_tlast = beat.last;
  io_.s_tuser = beat.user;
}

void Harness::drive_egress() {
  bool ready = true;
  switch (egress_mode_) {
    case EGRESS_READY: ready = true; break;
    case EGRESS_BLOCK: ready = false; break;
    case EGRESS_RANDOM: ready = uniform() < egress_probability_; break;
    case EGRESS_BURSTS:
      if (--burst_count_ <= 0) {
        burst_state_ = !burst_state_;
        burst_count_ = 1 + int(below(uint64_t(burst_state_ ? burst_on_ : burst_off_) + 1));
      }
      ready = burst_state_;
      break;
  }
  bool reset_ready = in_reset_ && uniform() < 0.5;
  if (in_reset_ && ready_in_reset_) reset_ready = true;
  io_.m_tready = (in_reset_ ? reset_ready : ready) ? 1 : 0;
}

void Harness::tick() {
  if (watch_time_ && !watch_cycle_ && io_.time_of_day >= watch_time_) watch_cycle_ = cycle_;
  drive_ingress();
  drive_egress();
  dut_->settle(io_);
  check_apb_pins();

  // Sample the handshakes the clock edge will take
  bool in_fire = io_.s_tvalid && io_.s_tready;
  bool out_fire = io_.m_tvalid && io_.m_tready;
  bool apb_done = io_.psel && io_.penable && io_.pready;

  // Flag an egress beat offered while rst_n is low, because the edge that resets the
  // block would move it
  if (!io_.rst_n && io_.m_tvalid) {
    error(std::string("egress tvalid high while rst_n is low") +
          (out_fire ? ", and tready took the beat" : ", with tready low"));
  }

  if (!in_reset_ && !first_active_cycle_ && (io_.s_tready || io_.m_tvalid)) first_active_cycle_ = cycle_;
  if (!in_reset_ && io_.m_tvalid && !io_.m_tready) ++egress_stall_cycles;
  if (!in_reset_ && in_frame_ && !io_.s_tvalid) ++ingress_gap_cycles;
  // Egress history for the indicative interval check
  busy_before_ = egress_busy_run_;
  egress_busy_run_ = io_.m_tvalid ? egress_busy_run_ + 1 : 0;
  if (in_reset_ || !io_.m_tready) last_not_ready_cycle_ = cycle_;
  if (count_tready && !in_reset_) {
    ++counted_cycles;
    if (!io_.s_tready) ++tready_low_cycles;
  }
  Io before = io_;

  dut_->clock(io_);
  ++cycle_;
  sampled_ = before;
  reset_edge_before_ = !before.rst_n;
  if (reset_edge_before_) apb_pins_known_ = true;
  after_edge(in_fire, out_fire, apb_done);

  // Egress stability while stalled
  if (!in_reset_ && before.m_tvalid && !before.m_tready) {
    bool stable = io_.m_tvalid && io_.m_tlast == before.m_tlast;
    for (int i = 0; i < 4; ++i) stable = stable && io_.m_tdata[i] == before.m_tdata[i];
    if (!stable) error("egress tvalid or tdata changed while stalled");
  }
  if (!in_reset_) io_.time_of_day += tod_step_;
  if (!in_reset_ && !ingress_idle() && cycle_ - last_progress_ > kWatchdogCycles) {
    aborted_ = true;
    error("watchdog: no ingress or egress progress for " + std::to_string(kWatchdogCycles) + " cycles");
    throw Abort("watchdog");
  }
}

void Harness::after_edge(bool in_fire, bool out_fire, bool apb_done) {
  const Io& pre = sampled_;
  if (apb_done) {
    apb_done_ = true;
    apb_rdata_ = pre.prdata;
    apb_err_ = pre.pslverr;
  }
  if (in_reset_) return;
  model_->advance(io_.time_of_day, cycle_);

  if (out_fire) {
    last_progress_ = cycle_;
    if (out_beat_ == 0) model_->ind().first_beat(cycle_ - 1, pre.time_of_day, busy_before_, last_not_ready_cycle_);
    if (pre.m_tkeep != 0xFFFF) error("egress tkeep not all ones");
    for (int i = 0; i < 4; ++i)
      for (int b = 0; b < 4; ++b) out_msg_[size_t(16 * out_beat_ + 4 * i + b)] = uint8_t(pre.m_tdata[i] >> (8 * b));
    bool last_expected = out_beat_ == 1;
    if (bool(pre.m_tlast) != last_expected) error("egress tlast on the wrong beat");
    if (pre.m_tlast || out_beat_ == 1) {
      out_beat_ = 0;
      ++messages_seen;
      seen_.push_back(Seen{out_msg_, cycle_});
      ++tally[{out_msg_[0], out_msg_[2]}];
      if (verbose_) note("egress " + bw::describe_msg(out_msg_));
      std::string why;
      if (!cover_match(*this, out_msg_, &why)) {
        if (out_msg_[0] == bw::MSG_AUCTION || out_msg_[0] == bw::MSG_EXTENSION) {
          int instrument = out_msg_[4] | (out_msg_[5] << 8);
          if (instrument < params_.num_instruments) why += "\n  " + model_->book_summary(instrument);
        }
        error(why);
      }
      if (monitor_message) monitor_message(out_msg_);
      if (on_message) on_message(out_msg_);
      if (trace_) std::fprintf(stderr, "H %d %s\n", model_->orders_live(), bw::describe_msg(out_msg_).c_str());
    } else {
      out_beat_ = 1;
    }
  }

  if (in_fire) {
    last_progress_ = cycle_;
    Frame& f = frames_.front();
    current_.push_back(f.beats[beat_index_]);
    io_.s_tvalid = 0;
    ++beat_index_;
    if (beat_index_ == f.beats.size()) {
      model_->frame(current_, io_.time_of_day);
      cover_record(current_);
      last_stamps.push_back(io_.time_of_day);
      if (last_stamps.size() > 16) last_stamps.erase(last_stamps.begin());
      frames_.pop_front();
      in_frame_ = false;
      ++frames_sent;
      if (gap_between_ > 0.0)
        while (uniform() < gap_between_) ++gap_;
    } else if (gap_inside_ > 0.0) {
      while (uniform() < gap_inside_) ++gap_;
    }
  }
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

void Harness::reset(int cycles, bool check_init) {
  begin_reset(false);
  for (int i = 0; i < cycles; ++i) tick();
  end_reset(check_init);
}

void Harness::begin_reset(bool keep_apb) {
  if (on_reset) on_reset(true);

  // Drop a message whose first beat has moved, which the reset cuts short
  if (!in_reset_ && out_beat_ == 1) {
    note("reset cut a message short after its first beat");
    cover_hit("egress_message_cut_by_reset");
  }
  in_reset_ = true;
  io_.rst_n = 0;
  if (!keep_apb) {
    io_.psel = 0;
    io_.penable = 0;
  }
  io_.s_tvalid = 0;
  frames_.clear();
  in_frame_ = false;
  gap_ = 0;

  // Drop a message whose first beat moved before the reset. The block discards
  // its second beat, so the sink starts the next message afresh.
  out_beat_ = 0;
}

void Harness::end_reset(bool check_init) {
  model_.reset(new bw::Model(params_));
  for (auto& s : seq_) s = 1;
  if (io_.time_of_day < kTimeBase) io_.time_of_day = kTimeBase;
  io_.rst_n = 1;
  in_reset_ = false;
  first_active_cycle_ = 0;
  aborted_ = false;
  frames_sent = 0;
  messages_seen = 0;
  tally.clear();
  egress_stall_cycles = 0;
  ingress_gap_cycles = 0;
  seen_.clear();
  last_progress_ = cycle_;
  model_->advance(io_.time_of_day, cycle_);
  if (check_init) wait_init();
}

bool Harness::wait_init() {
  // Ingress ready and egress valid stay low until initialization is done
  uint64_t limit = uint64_t(std::max(std::max(params_.oid_buckets, params_.lvl_buckets), 32 * params_.num_instruments)) + 64;
  uint64_t start = cycle_;
  while (true) {
    // A read returns STATUS as it stands in its setup phase, so only activity up to
    // that cycle came before a "not done" answer
    uint64_t setup_cycle = cycle_;
    uint32_t status = apb_read(bw::REG_STATUS);
    if (status & kStatusInitDone) break;
    if (first_active_cycle_ && first_active_cycle_ <= setup_cycle) {
      error("ingress tready or egress tvalid high before initialization is done");
      return false;
    }
    if (cycle_ - start > limit + 16) {
      error("initialization took more than " + std::to_string(limit) + " cycles");
      return false;
    }
  }
  note("initialization done after " + std::to_string(cycle_ - start) + " cycles");
  if (on_reset) on_reset(false);
  return true;
}

void Harness::wait_ingress_idle() {
  while (!ingress_idle()) tick();
}

// ---------------------------------------------------------------------------
// APB

uint32_t Harness::apb_read(uint32_t addr, bool* slverr) {
  io_.psel = 1;
  io_.penable = 0;
  io_.pwrite = 0;
  io_.paddr = uint16_t(addr);
  io_.pprot = uint8_t(below(8));
  tick();
  io_.penable = 1;
  apb_done_ = false;
  int waits = 0;
  for (; waits < kApbTimeout && !apb_done_; ++waits) tick();
  io_.psel = 0;
  io_.penable = 0;
  if (!apb_done_) error("APB read of " + std::to_string(addr) + " never completed");
  if (apb_done_) check_wait_states(false, addr, 0, waits);
  bool expect_err = !bw::Model::reg_mapped(addr);
  if (apb_err_ != expect_err)
    error("APB read of 0x" + std::to_string(addr) + (apb_err_ ? " answered pslverr" : " missed pslverr"));
  if (slverr) *slverr = apb_err_;
  return apb_rdata_;
}

bool Harness::apb_write(uint32_t addr, uint32_t data, uint32_t strb) {
  io_.psel = 1;
  io_.penable = 0;
  io_.pwrite = 1;
  io_.paddr = uint16_t(addr);
  io_.pwdata = data;
  io_.pstrb = uint8_t(strb);
  io_.pprot = uint8_t(below(8));
  tick();
  io_.penable = 1;
  apb_done_ = false;
  int waits = 0;
  for (; waits < kApbTimeout && !apb_done_; ++waits) tick();
  io_.psel = 0;
  io_.penable = 0;
  io_.pwrite = 0;
  if (!apb_done_) error("APB write of " + std::to_string(addr) + " never completed");
  if (apb_done_) check_wait_states(true, addr, addr == bw::REG_CMD ? model_->cmd_merged(data, strb) : data, waits);
  bool expect_err;
  if (addr == bw::REG_CMD) {
    bool refused = false;
    cover_command(*model_, model_->cmd_merged(data, strb));
    model_->cmd_write(data, io_.time_of_day, &refused, strb);
    expect_err = refused;
  } else {
    expect_err = model_->reg_write(addr, data, strb);
  }
  if (apb_err_ != expect_err) {
    char text[96];
    std::snprintf(text, sizeof text, "APB write of 0x%03x = 0x%08x: pslverr %d, expected %d", addr, data, apb_err_,
                  expect_err);
    error(text);
  }
  return apb_err_;
}

void Harness::apb_write_refused(uint32_t addr, uint32_t data) {
  io_.psel = 1;
  io_.penable = 0;
  io_.pwrite = 1;
  io_.paddr = uint16_t(addr);
  io_.pwdata = data;
  io_.pstrb = 0xF;
  tick();
  io_.penable = 1;
  apb_done_ = false;
  int waits = 0;
  for (; waits < kApbTimeout && !apb_done_; ++waits) tick();
  io_.psel = 0;
  io_.penable = 0;
  io_.pwrite = 0;
  char text[96];
  std::snprintf(text, sizeof text, "APB write of 0x%03x = 0x%08x while a command is in flight", addr, data);
  if (!apb_done_) error(std::string(text) + " never completed");
  if (apb_done_) check_wait_states(true, addr, data, waits);
  if (!apb_err_) error(std::string(text) + " did not answer pslverr");
  if (addr == bw::REG_CMD) model_->note_refused_command(data);
}

void Harness::apb_pins(bool psel, bool penable, bool pwrite, uint32_t addr, uint32_t wdata, uint32_t strb) {
  io_.psel = psel;
  io_.penable = penable;
  io_.pwrite = pwrite;
  io_.paddr = uint16_t(addr);
  io_.pwdata = wdata;
  io_.pstrb = uint8_t(strb);
}

Io Harness::outputs_with(const Io& inputs) {
  Io trial = inputs;
  dut_->settle(trial);
  dut_->settle(io_);
  return trial;
}

// Response pins in every cycle: pready only in the cycle that completes a transfer,
// never while rst_n is low nor in the cycle after a reset edge; with rst_n high,
// pslverr only in a completing cycle and prdata 0 but in the completing cycle of a
// read. In reset, prdata and pslverr may hold a response that does not complete.
void Harness::check_apb_pins() {
  if (!apb_pins_known_) return;
  const bool access = io_.psel && io_.penable;
  const bool completing = access && io_.pready;
  const char* fault = nullptr;
  if (io_.pready && !access)
    fault = "pready high outside an access phase";
  else if (io_.pready && !io_.rst_n)
    fault = "pready high while rst_n is low";
  else if (io_.pready && reset_edge_before_)
    fault = "pready high in the cycle after a clock edge with rst_n low";
  else if (io_.rst_n && io_.pslverr && !completing)
    fault = "pslverr high outside the cycle that completes a transfer";
  else if (io_.rst_n && io_.prdata != 0 && !(completing && !io_.pwrite))
    fault = "prdata not 0 outside the cycle that completes a read";
  if (!fault) return;
  char text[200];
  std::snprintf(text, sizeof text, "APB %s (psel %d penable %d pwrite %d rst_n %d, pready %d pslverr %d prdata 0x%08x)",
                fault, io_.psel, io_.penable, io_.pwrite, io_.rst_n, io_.pready, io_.pslverr, io_.prdata);
  error(text);
}

// Wait states of a completed transfer: none, but one for a CMD write and 1 to 32 for
// a CMD write of CONFIGURE
void Harness::check_wait_states(bool write, uint32_t addr, uint32_t data, int waits) {
  int states = waits - 1;
  int least = 0;
  int most = 0;
  if (write && addr == bw::REG_CMD) {
    least = 1;
    most = ((data >> 8) & 3) == bw::CMD_CONFIGURE ? kCmdWaitStates : 1;
  }
  if (states >= least && states <= most) return;
  char text[160];
  std::snprintf(text, sizeof text, "APB %s of 0x%03x = 0x%08x took %d wait states, expected %d to %d",
                write ? "write" : "read", addr, data, states, least, most);
  error(text);
}

bool Harness::read_check(uint32_t addr, const char* name) {
  uint32_t expected = 0;
  if (!model_->reg_read(addr, &expected)) return true;
  uint32_t value = apb_read(addr);
  if (value != expected) {
    char text[128];
    std::snprintf(text, sizeof text, "register %s (0x%03x) reads 0x%08x, expected 0x%08x", name, addr, value,
                  expected);
    error(text);
    return false;
  }
  return true;
}

void Harness::check_registers() {
  static const std::pair<uint32_t, const char*> regs[] = {
      {bw::REG_ID, "ID"},
      {bw::REG_VERSION, "VERSION"},
      {bw::REG_GEOMETRY, "GEOMETRY"},
      {bw::REG_IRQ_RAW, "IRQ_RAW"},
      {bw::REG_IRQ_ENABLE, "IRQ_ENABLE"},
      {bw::REG_IRQ_STATUS, "IRQ_STATUS"},
      {bw::REG_STASH_THRESHOLD, "STASH_THRESHOLD"},
      {bw::REG_MAX_QUANTITY, "MAX_QUANTITY"},
      {bw::REG_ORDERS_LIVE, "ORDERS_LIVE"},
      {bw::REG_LEVELS_LIVE, "LEVELS_LIVE"},
      {bw::REG_STASH_USE, "STASH_USE"},
      {bw::REG_QUARANTINE, "QUARANTINE"},
      {bw::REG_CMD_STATUS, "CMD_STATUS"},
  };
  for (auto& r : regs) read_check(r.first, r.second);
  for (int reason = 1; reason < bw::RSN_COUNT; ++reason) {
    std::string name = "REJECT_COUNT[" + std::to_string(reason) + "]";
    read_check(bw::REG_REJECT_COUNT + 4 * uint32_t(reason), name.c_str());
  }
  uint32_t enable = 0;
  model_->reg_read(bw::REG_IRQ_ENABLE, &enable);
  check(bool(io_.irq) == bool(model_->irq_raw() & enable), "irq output matches IRQ_RAW and IRQ_ENABLE");
  uint32_t status = apb_read(bw::REG_STATUS);
  check((status & kStatusInitDone) && !(status & kStatusCmdBusy), "STATUS reads idle and initialized");
  uint32_t hold = apb_read(bw::REG_HOLD_USE);
  check((hold & 0x1FF) == 0, "HOLD_USE shows no held records when idle");
  std::string why;
  check(model_->self_check(&why), "model book consistency: " + why);
}

// ---------------------------------------------------------------------------
// Commands

void Harness::wait_command_idle() {
  for (int i = 0; i < 100000; ++i) {
    uint32_t status = apb_read(bw::REG_STATUS);
    if (!(status & kStatusCmdBusy)) return;
  }
  error("a command stayed in flight");
}

int Harness::command(int instrument, int code, bool wait_done) {
  wait_command_idle();

  // The specification does not order a command against its instrument's end, so
  // keep commands clear of an end that is about to fire
  if (instrument < params_.num_instruments && !near_end_ok_) {
    const uint64_t window = kEndClearance * tod_step_;
    for (uint64_t i = 0; i < 4 * kWatchdogCycles; ++i) {
      int phase = model_->phase(instrument);
      bool near = (phase == bw::PH_CALL || phase == bw::PH_EXTENSION) &&
                  model_->end_time(instrument) <= io_.time_of_day + window;
      if (!near) break;
      tick();
    }
  }

  // Keep records clear of the command's ordering window
  wait_ingress_idle();
  run(kCommandQuiet);
  uint32_t value = uint32_t(instrument & 0x7F) | (uint32_t(code) << 8);
  if (verbose_)
    note("command " + std::to_string(code) + " for instrument " + std::to_string(instrument) + " at time " +
         std::to_string(io_.time_of_day) + ", model phase " + std::to_string(model_->phase(instrument)));
  bool err = apb_write(bw::REG_CMD, value);
  int id = err ? -1 : model_->last_command_id();
  if (wait_done && !err) {
    wait_command_idle();
    // The result is compared once the model has committed the command
    uint64_t start = cycle_;
    while (model_->command_result(id) < 0 && cycle_ - start < 200000) tick();
    uint32_t status = apb_read(bw::REG_CMD_STATUS);
    int result = model_->command_result(id);
    if (result < 0) {
      error("command " + std::to_string(code) + " for instrument " + std::to_string(instrument) +
            " never completed in the model: " + model_->pending_summary());
    } else {
      uint32_t expected = uint32_t(result) | (uint32_t(instrument) << 8) | (1u << 16);
      if (status != expected) {
        char text[128];
        std::snprintf(text, sizeof text, "CMD_STATUS 0x%08x after command %d for instrument %d, expected 0x%08x",
                      status, code, instrument, expected);
        error(text);
      }
    }
  }
  return id;
}

void Harness::stage(const bw::InstrSetup& setup) {
  for (auto& w : bw::staging_writes(setup)) apb_write(w.first, w.second);
}

void Harness::configure_open(int instrument, const bw::InstrSetup& setup) {
  stage(setup);
  command(instrument, bw::CMD_CONFIGURE);
  command(instrument, bw::CMD_OPEN);
}

std::string Harness::cover_summary() const {
  static const char* const names[] = {"",      "ack",   "reject", "exec",     "auction",
                                      "extension", "state", "purge",  "residual", "indicative"};
  std::string text;
  int last_type = -1;
  for (auto& kv : tally) {
    int type = kv.first.first;
    if (type != last_type) {
      text += std::string(text.empty() ? "" : "; ") + (type >= 1 && type <= 9 ? names[type] : "other");
      last_type = type;
    }
    text += " " + std::to_string(kv.first.second) + ":" + std::to_string(kv.second);
  }
  text += "; egress stall cycles " + std::to_string(egress_stall_cycles) + "; ingress gap cycles " +
          std::to_string(ingress_gap_cycles);
  return text;
}

// ---------------------------------------------------------------------------
// Completion

bool Harness::drain(uint64_t limit) {
  uint64_t start = cycle_;
  uint64_t quiet_since = cycle_;
  uint64_t seen_before = messages_seen;
  while (cycle_ - start < limit) {
    tick();
    if (messages_seen != seen_before) {
      seen_before = messages_seen;
      quiet_since = cycle_;
    }
    if (ingress_idle() && model_->pending() == 0 && cycle_ - quiet_since > 200) return true;
    if (ingress_idle() && cycle_ - quiet_since > 20000) break;
  }
  error("drain: " + model_->pending_summary());
  return false;
}

}  // namespace tb
