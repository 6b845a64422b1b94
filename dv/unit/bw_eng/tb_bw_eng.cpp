// Book engine testbench

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <map>
#include <set>
#include <tuple>
#include <string>

#include "Vbw_eng.h"
#include "eng_model.h"
#include "bw_tb.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif


using namespace eng;

// Sizes set by the vflags file of this folder
static const Geometry GEOM{16, 1024, 64, 256, 8, 32, 5};
static const uint64_t WATCHDOG_CYCLES = 20000;
static const int STREAK_LIMIT = 3;
static const int RUN_LIMIT = 31;
static const int BURST_LIMIT = 8;
static const int kOpWords = (452 + 31) / 32;

// Op bus and other field positions of the shared definitions
namespace f {
constexpr int CODE = 0, INSTR = 4, SESSION = 11, SIDE = 15, OTYPE = 16, PLACE = 17, TICK = 19,
              SEQ = 30, COID = 62, PRICE = 126, QTY = 190, DISP = 222, REASON = 254,
              CHANNEL = 262, KIND = 267, HANDLE = 270, FILL_QTY = 285, VOLUME = 317, AUX = 365,
              FLAGS = 429, PHASE = 437, EPOCH = 440, CLASS = 448, AUCTION_KIND = 450;
constexpr int C_CODE = 0, C_INSTR = 4, C_PHASE = 11, C_FLAGS = 14, C_AUX = 22, C_PRICE = 86;
constexpr int L_VALID = 0, L_INSTR = 1, L_SIDE = 8, L_TICK = 9, L_QTY = 20, L_COUNT = 68,
              L_HEAD = 84, L_TAIL = 99;
constexpr int A_Q[3] = {0, 94, 188};
constexpr int A_HEAD = 0, A_TAIL = 15, A_COUNT = 30, A_TOTAL = 46, A_INBAND = 282, A_IO = 330;
constexpr int L_IO = 114;
constexpr int AGG_WORDS = (378 + 31) / 32;
}  // namespace f

static void set_bits(uint32_t* w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t m = 1u << (b % 32);
    if ((v >> i) & 1) w[b / 32] |= m;
    else w[b / 32] &= ~m;
  }
}
static uint64_t get_bits(const uint32_t* w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    v |= uint64_t((w[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : model_(GEOM), rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vbw_eng>(ctx_.get());
    clock_ = std::make_unique<bw_tb::Clock<Vbw_eng>>(top_.get(), ctx_.get());
    clear_inputs();
  }

  // ---------------------------------------------------------------- driving
  void clear_inputs() {
    top_->s_rec_valid = 0;
    top_->s_uncross_valid = 0;
    top_->s_unx_valid = 0;
    top_->s_ind_valid = 0;
    top_->uncross_due = 0;
    top_->end_waiting = 0;
    top_->record_next = 0;
    top_->m_msg_ready = 1;
    top_->lvl_scan_req_low = 0;
    top_->bmp_scan_req_low = 0;
    top_->lvl_scan_req_valid = 0;
    top_->bmp_scan_req_valid = 0;
    top_->agg_scan_req_valid = 0;
    top_->lvl_walk_buy_req_valid = 0;
    top_->lvl_walk_sell_req_valid = 0;
    top_->bmp_walk_buy_req_valid = 0;
    top_->bmp_walk_sell_req_valid = 0;
    top_->bmp_walk_buy_req_io = 0;
    top_->bmp_walk_sell_req_io = 0;
    top_->agg_walk_buy_req_valid = 0;
    top_->agg_walk_sell_req_valid = 0;
    top_->ost_walk_buy_req_valid = 0;
    top_->ost_walk_sell_req_valid = 0;
    top_->lvl_walk_buy_req_io = 0;
    top_->lvl_walk_sell_req_io = 0;
    top_->lvl_walk_buy_req_low = 0;
    top_->lvl_walk_sell_req_low = 0;
    top_->ahead_hint_valid = 0;
  }

  void encode(const Op& op, uint32_t* w) {
    for (int i = 0; i < kOpWords; i++) w[i] = 0;
    set_bits(w, f::CODE, 4, op.code);
    set_bits(w, f::INSTR, 7, op.instr);
    set_bits(w, f::SESSION, 4, op.session);
    set_bits(w, f::SIDE, 1, op.side);
    set_bits(w, f::OTYPE, 1, op.otype);
    set_bits(w, f::PLACE, 2, op.place);
    set_bits(w, f::TICK, 11, op.tick);
    set_bits(w, f::SEQ, 32, op.seq);
    set_bits(w, f::COID, 64, op.coid);
    set_bits(w, f::PRICE, 64, op.price);
    set_bits(w, f::QTY, 32, op.qty);
    set_bits(w, f::DISP, 32, op.disp);
    set_bits(w, f::REASON, 8, op.reason);
    set_bits(w, f::CHANNEL, 5, op.channel);
    set_bits(w, f::KIND, 3, op.kind);
    set_bits(w, f::HANDLE, 15, op.handle);
    set_bits(w, f::FILL_QTY, 32, op.fill_qty);
    set_bits(w, f::VOLUME, 48, op.volume);
    set_bits(w, f::AUX, 64, op.aux);
    set_bits(w, f::FLAGS, 8, op.flags);
    set_bits(w, f::PHASE, 3, op.phase);
    set_bits(w, f::EPOCH, 8, op.epoch);
    set_bits(w, f::CLASS, 2, op.order_class);
    set_bits(w, f::AUCTION_KIND, 2, op.auction_kind);
  }

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    va_list ap;
    va_start(ap, fmt);
    if (errors_ < 20) {
      std::printf("  ERROR cycle %llu: ", (unsigned long long)cycle_);
      std::vprintf(fmt, ap);
      std::printf("\n");
    }
    va_end(ap);
    errors_++;
  }

  // One clock cycle: drive, sample handshakes and outputs, then the edge
  void step() {
    if (!rec_active_ && !rec_q_.empty()) {
      if (rec_gap_ > 0) rec_gap_--;
      else rec_active_ = true;
    }
    if (!unx_active_ && !unx_q_.empty()) {
      if (unx_gap_ > 0) unx_gap_--;
      else unx_active_ = true;
    }
    if (!end_active_ && !end_q_.empty()) {
      if (end_gap_ > 0) end_gap_--;
      else end_active_ = true;
    }
    if (unx_active_) set_sibling(unx_q_.front());
    top_->s_rec_valid = rec_active_;
    top_->s_unx_valid = unx_active_;
    top_->s_uncross_valid = end_active_;
    top_->uncross_due = due_;
    top_->end_waiting = end_waiting_;
    top_->record_next = end_waiting_ && record_next_prob_ > 0.0 && uni(rng_) < record_next_prob_;
    if (rec_active_) encode(rec_q_.front(), top_->s_rec_data.data());
    if (end_active_) encode(end_q_.front(), top_->s_uncross_data.data());
    if (unx_active_) encode(unx_q_.front(), top_->s_unx_data.data());
    top_->m_msg_ready = (uni(rng_) < backpressure_) ? 0 : 1;
    if (poke_) poke_drive();
    if (!poke_) walker_drive();
    top_->rst_n = 1;
    clock_->Fall();
    if (poke_) poke_sample();
    bool walk_taken = top_->lvl_walk_buy_req_valid && top_->lvl_walk_buy_req_ready;



    bool rec_fire = top_->s_rec_valid && top_->s_rec_ready;
    bool unx_fire = top_->s_unx_valid && top_->s_unx_ready;
    bool end_fire = top_->s_uncross_valid && top_->s_uncross_ready;
    if ((rec_fire || unx_fire || end_fire) && !top_->init_done) error("op accepted before init_done");
    if (int(rec_fire) + int(unx_fire) + int(end_fire) > 1) error("two op inputs granted in one cycle");

    // Against fills and the other uncross ops, uncross first and records at least
    // once in four grants. Against export, purge, fence and done, records first,
    // except in a burst of up to eight light ops that opens when a light op is
    // granted with no record waiting, and the uncross op at least once in 32.
    int unx_code = unx_active_ ? unx_q_.front().code : 0;
    bool unx_light = unx_code == OP_EXPORT || unx_code == OP_PURGE || unx_code == OP_FENCE || unx_code == OP_DONE;
    // An UNCROSS op of the phase unit, on its own input, goes ahead of every record op and
    // of every uncross op but a light one owed its turn, which lets one UNCROSS op pass
    bool end_waits = end_active_;
    if (end_waits && rec_fire) error("record op granted ahead of a waiting UNCROSS op");
    if (end_waits && unx_fire && !(unx_light && run_ > RUN_LIMIT))
      error("uncross op granted ahead of a waiting UNCROSS op after %d records", run_);

    // From the grant of an UNCROSS op until its notice, and while an uncross is due,
    // uncross ops go first, and a record op gets one grant only after seven uncross
    // grants in a row
    bool hold = due_ || inside_ > 0;

    // While phase control flags a reached end, no burst runs, so a waiting record op goes
    // ahead of every light op but one owed its turn
    if (end_waiting_) burst_ = 0;
    if (end_waiting_ && !hold && !end_waits && top_->s_rec_valid && top_->s_unx_valid && unx_light) {
      if (rec_fire) end_rec_grants_++;
      if (unx_fire) end_light_grants_++;
    }
    if (end_waiting_ && unx_fire && unx_light) end_light_any_++;
    if (top_->end_waiting && top_->record_next && unx_fire && unx_light)
      error("light op granted while a record op may be pushed for a flagged end");
    if (top_->end_waiting && top_->record_next && top_->s_unx_valid && unx_light) end_light_held_++;
    if (hold) {
      if (rec_fire && rec_waited_grants_ < BURST_LIMIT - 1)
        error("record op granted while an uncross is decided, after %d uncross grants", rec_waited_grants_);
      if (unx_fire && top_->s_rec_valid) hold_unx_grants_++;
      if (rec_fire) hold_rec_grants_++;
      if (top_->s_rec_valid && !rec_fire) hold_rec_waits_++;
    }
    if (!end_waits && top_->s_rec_valid && top_->s_unx_valid && (rec_fire || unx_fire)) {
      both_wait_grants_++;
      bool light = unx_light;
      if (light) light_wait_grants_++;
      if (unx_fire) {
        if (!hold && light && burst_ == 0 && run_ < RUN_LIMIT)
          error("uncross op granted ahead of a record op after %d records, outside a burst", run_);
        if (!hold && !light && streak_ + 1 > STREAK_LIMIT)
          error("record op starved for %d uncross grants", streak_ + 1);
        streak_ = std::min(streak_ + 1, STREAK_LIMIT);
        if (light && burst_ > 0) burst_grants_++;
      } else {
        if (!hold && light && burst_ > 0) error("record op granted inside a burst of light ops");
        if (light && run_ + 1 > RUN_LIMIT) error("uncross op starved for %d record grants", run_ + 1);
        if (!hold && !light && streak_ < STREAK_LIMIT) error("record op granted ahead of a waiting uncross op");
        run_ = std::min(run_ + 1, RUN_LIMIT);
        rec_turns_++;
        if (light) light_rec_turns_++;
      }
    }

    // A waiting UNCROSS op ends a burst, and sees at most one light grant, one owed its
    // turn in 32
    if (end_waits && unx_fire) {
      uncross_light_waited_++;
      if (uncross_light_waited_ > 1) error("UNCROSS op waited behind %d grants", uncross_light_waited_);
    }
    if (!end_waits || end_fire) uncross_light_waited_ = 0;
    if (end_fire) uncross_record_grants_++;
    if (end_fire && top_->s_rec_valid) uncross_passed_++;

    // Count UNCROSS ops between their grant and their notice
    bool notice_uncross = top_->commit_valid && get_bits(top_->commit_data.data(), f::C_CODE, 4) == OP_UNCROSS;
    if (end_fire) inside_++;
    if (unx_fire && unx_code == OP_UNCROSS) inside_++;
    if (notice_uncross) {
      if (inside_ == 0) error("UNCROSS notice with no UNCROSS op granted");
      else inside_--;
    }

    // A waiting record op sees at most seven uncross grants, leaving out a light op
    // owed its turn ahead of a waiting UNCROSS op
    if (top_->s_rec_valid && unx_fire && !end_waits) {
      rec_waited_grants_++;
      max_rec_waited_ = std::max(max_rec_waited_, rec_waited_grants_);
      if (rec_waited_grants_ > BURST_LIMIT - 1)
        error("record op waited behind %d uncross grants", rec_waited_grants_);
    }
    if (rec_fire || !top_->s_rec_valid) rec_waited_grants_ = 0;

    if (rec_fire || end_fire || end_waiting_) burst_ = 0;
    else if (unx_fire && !unx_light) burst_ = 0;
    else if (unx_fire && burst_ > 0) burst_--;
    else if (unx_fire && !top_->s_rec_valid) burst_ = BURST_LIMIT - 1;
    if (unx_fire) run_ = 0;
    if (end_fire && top_->s_unx_valid) run_ = std::min(run_ + 1, RUN_LIMIT + 1);
    if (end_fire) {
      grant(end_q_.front());
      end_q_.pop_front();
      end_active_ = false;
      end_gap_ = draw_gap();
    }
    if (rec_fire) {
      streak_ = 0;
      grant(rec_q_.front());
      rec_q_.pop_front();
      rec_active_ = false;
      rec_gap_ = draw_gap();
    }
    if (unx_fire) {
      grant(unx_q_.front());
      unx_q_.pop_front();
      unx_active_ = false;
      unx_gap_ = draw_gap();
    }

    bool msg_fire = top_->m_msg_valid && top_->m_msg_ready;
    bool notice = top_->commit_valid;
    if (msg_fire || notice) check_output(msg_fire, notice);
    if (top_->ind_published) {
      ind_published_++;
      if (msg_fire && (top_->m_msg_data[0] & 0xFF) != MSG_INDICATIVE)
        error("indicative published with another message");
    }
    if (top_->ind_dropped) ind_dropped_++;
    if (top_->ind_sync) ind_syncs_++;
    if (top_->lvl_change_valid) level_notice();

    clock_->Rise();
#if VM_TRACE
    if (trace_ && cycle_ >= trace_from_ && cycle_ < trace_from_ + 4000) trace_->dump(cycle_ * 2 + 1);
#endif
    cycle_++;
    if (poke_) poke_release();
    if (!poke_ && walk_taken && !walk_q_.empty()) {
      top_->lvl_walk_buy_req_valid = 0;
      walk_q_.pop_front();
    }
  }

  // A walker op says whether the other class's level at its order's price is live
  // when it commits, which is the model's book before the op
  void set_sibling(Op& op) {
    bool walker = op.code == OP_FILL || op.code == OP_PURGE ||
                  (op.code == OP_EXPORT && !(op.flags & EXPORT_FIRST));
    if (!walker || sibling_fixed_) return;
    const Order* o = model_.find_handle(op.handle);
    op.flags &= ~WALK_SIBLING;
    if (o != nullptr && o->place == PLACE_IN_BAND && o->otype == 0 && model_.sibling_live(*o)) {
      op.flags |= WALK_SIBLING;
    }
  }

  // Level reads on the buy walker port, as allocation makes them ahead of its fills
  void walker_drive() {
    if (!top_->lvl_walk_buy_req_valid && !walk_q_.empty()) {
      top_->lvl_walk_buy_req_valid = 1;
      top_->lvl_walk_buy_req_instrument = std::get<0>(walk_q_.front());
      top_->lvl_walk_buy_req_side = std::get<1>(walk_q_.front());
      top_->lvl_walk_buy_req_tick = std::get<2>(walk_q_.front());
      top_->lvl_walk_buy_req_io = 0;
    }
  }

  // Scan and walker traffic on the storage ports, competing with the engine
  void poke_drive() {
    auto pick = [&](double p) { return uni(rng_) < p; };
    top_->lvl_scan_req_valid = pick(poke_rate_);
    top_->lvl_scan_req_instrument = rng_() % 16;
    top_->lvl_scan_req_tick = 1020 + rng_() % 8;
    top_->bmp_scan_req_valid = pick(poke_rate_);
    top_->bmp_scan_req_instrument = rng_() % 16;
    top_->bmp_scan_req_row = 15 + rng_() % 2;
    top_->agg_scan_req_valid = pick(poke_rate_);
    top_->agg_scan_req_instrument = rng_() % 16;
    if (!top_->ost_walk_buy_req_valid && pick(poke_rate_)) {
      top_->ost_walk_buy_req_valid = 1;
      top_->ost_walk_buy_req_handle = rng_() % GEOM.orders;
    }
    if (!top_->ost_walk_sell_req_valid && pick(poke_rate_)) {
      top_->ost_walk_sell_req_valid = 1;
      top_->ost_walk_sell_req_handle = rng_() % GEOM.orders;
    }
    if (!top_->lvl_walk_buy_req_valid && pick(poke_rate_)) {
      top_->lvl_walk_buy_req_valid = 1;
      top_->lvl_walk_buy_req_instrument = rng_() % 16;
      top_->lvl_walk_buy_req_side = 0;
      top_->lvl_walk_buy_req_tick = 1020 + rng_() % 8;
    }
    if (!top_->lvl_walk_sell_req_valid && pick(poke_rate_)) {
      top_->lvl_walk_sell_req_valid = 1;
      top_->lvl_walk_sell_req_instrument = rng_() % 16;
      top_->lvl_walk_sell_req_side = 1;
      top_->lvl_walk_sell_req_tick = 1020 + rng_() % 8;
    }
    if (!top_->agg_walk_buy_req_valid && pick(poke_rate_)) {
      top_->agg_walk_buy_req_valid = 1;
      top_->agg_walk_buy_req_instrument = rng_() % 16;
      top_->agg_walk_buy_req_side = 0;
    }
    if (!top_->agg_walk_sell_req_valid && pick(poke_rate_)) {
      top_->agg_walk_sell_req_valid = 1;
      top_->agg_walk_sell_req_instrument = rng_() % 16;
      top_->agg_walk_sell_req_side = 1;
    }
    if (!top_->bmp_walk_buy_req_valid && pick(poke_rate_)) {
      top_->bmp_walk_buy_req_valid = 1;
      top_->bmp_walk_buy_req_instrument = rng_() % 16;
      top_->bmp_walk_buy_req_side = 0;
      top_->bmp_walk_buy_req_tick = rng_() % 2048;
      top_->bmp_walk_buy_req_down = rng_() & 1;
    }
    if (!top_->bmp_walk_sell_req_valid && pick(poke_rate_)) {
      top_->bmp_walk_sell_req_valid = 1;
      top_->bmp_walk_sell_req_instrument = rng_() % 16;
      top_->bmp_walk_sell_req_side = 1;
      top_->bmp_walk_sell_req_tick = rng_() % 2048;
      top_->bmp_walk_sell_req_down = rng_() & 1;
    }
  }

  // Requests that were taken this cycle drop at the edge
  void poke_sample() {
    poke_taken_[0] = top_->ost_walk_buy_req_valid && top_->ost_walk_buy_req_ready;
    poke_taken_[1] = top_->ost_walk_sell_req_valid && top_->ost_walk_sell_req_ready;
    poke_taken_[2] = top_->lvl_walk_buy_req_valid && top_->lvl_walk_buy_req_ready;
    poke_taken_[3] = top_->lvl_walk_sell_req_valid && top_->lvl_walk_sell_req_ready;
    poke_taken_[4] = top_->agg_walk_buy_req_valid && top_->agg_walk_buy_req_ready;
    poke_taken_[5] = top_->agg_walk_sell_req_valid && top_->agg_walk_sell_req_ready;
    poke_taken_[6] = top_->bmp_walk_buy_req_valid && top_->bmp_walk_buy_req_ready;
    poke_taken_[7] = top_->bmp_walk_sell_req_valid && top_->bmp_walk_sell_req_ready;
  }
  void poke_release() {
    if (poke_taken_[0]) top_->ost_walk_buy_req_valid = 0;
    if (poke_taken_[1]) top_->ost_walk_sell_req_valid = 0;
    if (poke_taken_[2]) top_->lvl_walk_buy_req_valid = 0;
    if (poke_taken_[3]) top_->lvl_walk_sell_req_valid = 0;
    if (poke_taken_[4]) top_->agg_walk_buy_req_valid = 0;
    if (poke_taken_[5]) top_->agg_walk_sell_req_valid = 0;
    if (poke_taken_[6]) top_->bmp_walk_buy_req_valid = 0;
    if (poke_taken_[7]) top_->bmp_walk_sell_req_valid = 0;
    for (auto& t : poke_taken_) t = false;
  }
  void poke_stop() {
    poke_ = false;
    for (int i = 0; i < 16; i++) {
      bool busy = top_->ost_walk_buy_req_valid || top_->ost_walk_sell_req_valid ||
                  top_->lvl_walk_buy_req_valid || top_->lvl_walk_sell_req_valid ||
                  top_->agg_walk_buy_req_valid || top_->agg_walk_sell_req_valid ||
                  top_->bmp_walk_buy_req_valid || top_->bmp_walk_sell_req_valid;
      if (!busy) break;
      top_->clk = 0;
      top_->eval();
      poke_sample();
      top_->clk = 1;
      top_->eval();
      cycle_++;
      poke_release();
    }
    clear_inputs();
  }

  int draw_gap() {
    if (gap_prob_ <= 0.0) return 0;
    int g = 0;
    while (uni(rng_) < gap_prob_ && g < 8) g++;
    return g;
  }

  void grant(const Op& op) {
    grant_cycles_.push_back(cycle_);
    Event ev = model_.apply(op);
    ev.instr = op.instr;
    ev.no_instr = op.code == OP_ACK || (op.code == OP_REJECT && ((op.aux & 0xFFFF) >> 7) != 0);
    if (ev.msg || ev.notice) expected_.push_back(ev);
  }

  void check_output(bool msg_fire, bool notice) {
    if (expected_.empty()) {
      error("unexpected output (message %d, notice %d)", msg_fire, notice);
      return;
    }
    // An UNCROSS op passes other instruments' ops queued in the order store, so its notice
    // is matched with the first UNCROSS event expected, which must be of its instrument,
    // with no event of that instrument ahead of it
    const uint32_t* cw = top_->commit_data.data();
    if (notice && !msg_fire && int(get_bits(cw, f::C_CODE, 4)) == OP_UNCROSS &&
        !(expected_.front().notice && expected_.front().notice->code == OP_UNCROSS)) {
      int instr = int(get_bits(cw, f::C_INSTR, 7));
      for (auto it = expected_.begin(); it != expected_.end(); ++it) {
        if (it->notice && it->notice->code == OP_UNCROSS && !it->msg) {
          if (it->notice->instr != instr) error("UNCROSS notice of instrument %d ahead of an earlier one", instr);
          expected_.erase(it);
          uncross_early_++;
          notices_++;
          return;
        }
        if (it->instr == instr && !it->no_instr) {
          error("UNCROSS notice of instrument %d passed an op of its own instrument", instr);
          break;
        }
      }
    }
    Event ev = expected_.front();
    expected_.pop_front();
    if (bool(ev.msg) != msg_fire || bool(ev.notice) != notice) {
      error("output kind: message %d notice %d, expected message %d notice %d", msg_fire, notice,
            bool(ev.msg), bool(ev.notice));
      return;
    }
    if (msg_fire) {
      const uint32_t* w = top_->m_msg_data.data();
      bool same = true;
      for (int i = 0; i < 32; i++) {
        if (uint8_t(w[i / 4] >> (8 * (i % 4))) != ev.msg->b[i]) same = false;
      }
      if (!same) {
        std::string got, exp;
        char buf[4];
        for (int i = 0; i < 32; i++) {
          std::snprintf(buf, sizeof buf, "%02x", uint8_t(w[i / 4] >> (8 * (i % 4))));
          got += buf;
          std::snprintf(buf, sizeof buf, "%02x", ev.msg->b[i]);
          exp += buf;
        }
        error("message mismatch\n    got %s\n    exp %s\n    levels live %d, model %d",
              got.c_str(), exp.c_str(), top_->levels_live, model_.levels_live());
      }
      messages_++;
    }
    if (notice) {
      const uint32_t* w = top_->commit_data.data();
      const Notice& n = *ev.notice;
      if (int(get_bits(w, f::C_CODE, 4)) != n.code || int(get_bits(w, f::C_INSTR, 7)) != n.instr ||
          int(get_bits(w, f::C_PHASE, 3)) != n.phase ||
          int(get_bits(w, f::C_FLAGS, 8)) != n.flags || get_bits(w, f::C_AUX, 64) != n.aux ||
          get_bits(w, f::C_PRICE, 64) != n.price)
        error("commit notice mismatch for op code %d", n.code);
      notices_++;
    }
  }

  bool idle() const {
    return rec_q_.empty() && unx_q_.empty() && end_q_.empty() && !rec_active_ && !unx_active_ &&
        !end_active_ && expected_.empty();
  }

  // Run until every op is granted and every output seen
  void drain() {
    bw_tb::Watchdog watchdog(WATCHDOG_CYCLES);
    watchdog.Start(cycle_);
    while (!idle()) {
      step();
      if (watchdog.Expired(cycle_)) {
        error("watchdog: engine hung with %zu outputs outstanding", expected_.size());
        rec_q_.clear();
        unx_q_.clear();
        end_q_.clear();
        rec_active_ = unx_active_ = end_active_ = false;
        expected_.clear();
        return;
      }
    }
    // A displacement chain may still run for a few dozen cycles after its add
    for (int i = 0; i < 40; i++) step();
    if (top_->init_done && (top_->orders_live != model_.orders_live() ||
                            top_->levels_live != model_.levels_live() ||
                            top_->oid_stash_used != model_.oid_stash_used() ||
                            top_->lvl_stash_used != model_.lvl_stash_used()))
      error("counters at rest: orders %d/%d, levels %d/%d, stashes %d/%d and %d/%d",
            top_->orders_live, model_.orders_live(), top_->levels_live, model_.levels_live(),
            top_->oid_stash_used, model_.oid_stash_used(), top_->lvl_stash_used,
            model_.lvl_stash_used());
  }

  void reset(int cycles = 4) {
    clear_inputs();
    top_->rst_n = 0;
    for (int i = 0; i < cycles; i++) {
      clock_->Fall();
      if (i > 0 && (top_->m_msg_valid || top_->commit_valid)) error("output valid in reset");
      clock_->Rise();
      cycle_++;
    }
    top_->rst_n = 1;
    model_.reset();
    level_snapshot_.clear();
    level_noticed_.clear();
    rec_q_.clear();
    unx_q_.clear();
    end_q_.clear();
    rec_active_ = unx_active_ = end_active_ = false;
    expected_.clear();
    streak_ = 0;
    run_ = 0;
    burst_ = 0;
    rec_waited_grants_ = 0;
    inside_ = 0;
    uncross_light_waited_ = 0;
    due_ = false;
  }

  void wait_init() {
    bw_tb::Watchdog watchdog(WATCHDOG_CYCLES);
    watchdog.Start(cycle_);
    while (!top_->init_done) {
      step();
      if (watchdog.Expired(cycle_)) {
        error("watchdog: init_done never rose");
        return;
      }
    }
  }

  // ---------------------------------------------------------------- ops
  Op add(int instr, int side, int otype, int place, int tick, uint32_t qty, int session,
         uint64_t coid, int cls = CLASS_REGULAR) {
    Op op;
    op.code = OP_ADD;
    op.order_class = cls;
    op.kind = 1;
    op.instr = instr;
    op.side = side;
    op.otype = otype;
    op.place = otype ? PLACE_MARKET : place;
    op.tick = tick;
    op.qty = qty;
    op.disp = (uni(rng_) < 0.2) ? qty / 3 : 0;
    op.session = session;
    op.channel = session;
    op.coid = coid;
    op.seq = ++seq_;
    op.price = otype ? 0 : 100000000ull + uint64_t(tick) * 500000ull + uint64_t(place) * 7;
    return op;
  }
  Op cancel(int instr, int session, uint64_t coid) {
    Op op;
    op.code = OP_CANCEL;
    op.kind = 2;
    op.instr = instr;
    op.session = session;
    op.channel = session;
    op.coid = coid;
    op.seq = ++seq_;
    op.side = int(rng_() & 1);
    return op;
  }
  // A limit price for each place; outside the band the variant picks one of
  // several prices that share a place
  static uint64_t price_of(int place, int tick, int variant = 0) {
    if (place == PLACE_IN_BAND) return 100000000ull + uint64_t(tick) * 500000ull;
    return 100000000ull + uint64_t(place) * 7 + uint64_t(variant) * 1000003ull;
  }
  Op modify(int instr, int session, uint64_t coid, int side, int otype, int place, int tick, uint32_t qty,
            uint32_t disp, uint64_t price, int cls = CLASS_REGULAR) {
    Op op;
    op.code = OP_MODIFY;
    op.order_class = cls;
    op.kind = 3;
    op.instr = instr;
    op.session = session;
    op.channel = session;
    op.coid = coid;
    op.seq = ++seq_;
    op.side = side;
    op.otype = otype;
    op.place = otype ? PLACE_MARKET : place;
    op.tick = place == PLACE_IN_BAND ? tick : 0;
    op.qty = qty;
    op.disp = disp;
    op.price = otype ? 0 : price;
    return op;
  }
  // Modify a live order to a new place, keeping its side and type
  Op modify_to(const Order& o, int place, int tick, uint32_t qty, uint32_t disp, int variant = 0) {
    return modify(o.instr, o.session, o.coid, o.side, o.otype, place, tick, qty, disp, price_of(place, tick, variant),
                  o.cls);
  }
  Op modify_keep(const Order& o, uint32_t qty, uint32_t disp) {
    Op op = modify(o.instr, o.session, o.coid, o.side, o.otype, o.place, o.tick, qty, disp, o.price, o.cls);
    op.place = o.place;
    op.tick = o.tick;
    return op;
  }
  Op random_modify(int tick_span = 6) {
    auto& orders = model_.orders();
    double r = uni(rng_);
    if (orders.empty() || r < 0.05)
      return modify(int(rng_() % 16), int(rng_() % 16), next_coid(), 0, 0, PLACE_IN_BAND, 1022, 5, 0,
                    price_of(PLACE_IN_BAND, 1022));
    auto it = orders.begin();
    std::advance(it, long(rng_() % orders.size()));
    const Order& o = it->second;
    uint32_t qty = 1 + uint32_t(rng_() % 999999);
    uint32_t disp = uni(rng_) < 0.3 ? qty / 3 : (uni(rng_) < 0.2 ? qty : 0);
    Op op;
    double k = uni(rng_);
    if (k < 0.4) {
      // Same price, no more quantity
      uint32_t lower = o.rem > 1 && uni(rng_) < 0.8 ? 1 + uint32_t(rng_() % o.rem) : o.rem;
      op = modify_keep(o, lower, uni(rng_) < 0.5 ? lower / 2 : 0);
    } else if (o.otype == 1) {
      op = modify_keep(o, qty, disp);
    } else {
      double p = uni(rng_);
      int place = p < 0.7 ? PLACE_IN_BAND : (p < 0.85 ? PLACE_THROUGH : PLACE_OUTSIDE);
      // IO orders stay in band
      if (o.cls == CLASS_IO) place = PLACE_IN_BAND;
      int tick = 1020 + int(rng_() % uint64_t(tick_span));
      op = modify_to(o, place, tick, qty, disp, int(rng_() % 3));
    }
    if (r < 0.09) op.instr = (op.instr + 1 + int(rng_() % 15)) % 16;
    else if (r < 0.12) op.side ^= 1;
    else if (r < 0.14) op.otype ^= 1;
    else if (r < 0.16) op.order_class = (op.order_class + 1 + int(rng_() % 2)) % 3;
    return op;
  }
  Op random_add(int instr_limit = 16, int tick_span = 6) {
    int instr = int(rng_() % uint64_t(instr_limit));
    int side = int(rng_() & 1);
    double r = uni(rng_);
    int otype = r < 0.1 ? 1 : 0;
    int place = r < 0.75 ? PLACE_IN_BAND : (r < 0.87 ? PLACE_THROUGH : PLACE_OUTSIDE);
    int tick = place == PLACE_IN_BAND ? 1020 + int(rng_() % uint64_t(tick_span)) : 0;
    if (place == PLACE_OUTSIDE) tick = 0;
    uint32_t qty = 1 + uint32_t(rng_() % 999999);
    // CO orders of any type and place, IO orders as in-band limits only
    double c = uni(rng_);
    int cls = c < io_share_ ? CLASS_IO : (c < io_share_ + 0.15 ? CLASS_CO : CLASS_REGULAR);
    if (cls == CLASS_IO && (otype != 0 || place != PLACE_IN_BAND)) cls = CLASS_CO;
    return add(instr, side, otype, place, tick, qty, int(rng_() % 16), next_coid(), cls);
  }
  uint64_t next_coid() { return 0x5A00000000000000ull ^ (rng_() & 0x00FFFFFFFFFFFFFFull); }
  Op random_cancel() {
    auto& orders = model_.orders();
    double r = uni(rng_);
    if (orders.empty() || r < 0.08) return cancel(int(rng_() % 16), int(rng_() % 16), next_coid());
    auto it = orders.begin();
    std::advance(it, long(rng_() % orders.size()));
    const Order& o = it->second;
    int instr = o.instr;
    if (r < 0.15) instr = (instr + 1 + int(rng_() % 15)) % 16;
    return cancel(instr, o.session, o.coid);
  }
  Op random_record_other() {
    Op op;
    op.seq = ++seq_;
    op.session = int(rng_() % 16);
    op.channel = op.session;
    if (rng_() & 1) {
      op.code = OP_REJECT;
      op.reason = 1 + int(rng_() % 17);
      op.coid = rng_();
      op.side = int(rng_() & 1);
      op.otype = int(rng_() & 1);
      op.aux = (rng_() & 0xFFFF) | (uint64_t(1 + rng_() % 4) << 16);
      op.kind = 1;
    } else {
      op.code = OP_ACK;
      op.kind = 4;
    }
    return op;
  }
  Op random_uncross_op() {
    static const int codes[] = {OP_UNCROSS, OP_STATE, OP_AUCTION, OP_EXTENSION, OP_FENCE, OP_DONE};
    Op op;
    op.code = codes[rng_() % 6];
    op.instr = int(rng_() % 16);
    op.phase = int(rng_() % 6);
    op.flags = int(rng_() & 0xFF);
    op.aux = rng_() & 0x0003FFFFFFFFFFFFull;
    op.auction_kind = int(rng_() % 3);
    op.price = rng_();
    op.tick = int(rng_() % 2048);
    op.volume = rng_() & 0xFFFFFFFFFFFFull;
    return op;
  }

  void push_rec(const Op& op) { rec_q_.push_back(op); }
  void push_end(const Op& op) { end_q_.push_back(op); }
  void push_unx(const Op& op) { unx_q_.push_back(op); }

  // Random traffic on both inputs
  void traffic(int records, double unx_rate, double cancel_share, double modify_share = 0.0) {
    int made = 0;
    uint64_t start = cycle_;
    while (made < records || !idle()) {
      if (made < records && rec_q_.empty()) {
        double r = uni(rng_);
        if (r < cancel_share) push_rec(random_cancel());
        else if (r < cancel_share + modify_share) push_rec(random_modify());
        else if (r < cancel_share + modify_share + 0.1) push_rec(random_record_other());
        else push_rec(random_add());
        made++;
      }
      if (made < records && unx_q_.empty() && uni(rng_) < unx_rate) push_unx(random_uncross_op());
      step();
      if (made % 500 == 0 && made > 0 && rec_q_.empty()) progress_ = made;
      if (cycle_ - start > WATCHDOG_CYCLES * 20) {
        error("watchdog: traffic did not finish");
        break;
      }
    }
    drain();
  }

  // ---------------------------------------------------------------- book check
  void idle_step() { step(); }

  uint32_t scan_summary(int instr, int side) {
    top_->bmp_scan_sum_instrument = instr;
    idle_step();
    return side ? top_->bmp_scan_sum_sell : top_->bmp_scan_sum_buy;
  }

  // Words of the four planes of a row, plane 2 * class + side
  std::array<uint64_t, 4> scan_row(int instr, int row) {
    top_->bmp_scan_req_valid = 1;
    top_->bmp_scan_req_instrument = instr;
    top_->bmp_scan_req_row = row;
    idle_step();
    top_->bmp_scan_req_valid = 0;
    for (int i = 0; i < 8 && !top_->bmp_scan_rsp_valid; i++) idle_step();
    if (!top_->bmp_scan_rsp_valid) error("bitmap scan gave no response");
    return {top_->bmp_scan_rsp_buy_word, top_->bmp_scan_rsp_sell_word, top_->bmp_scan_rsp_buy_io_word,
            top_->bmp_scan_rsp_sell_io_word};
  }

  struct LevelScan {
    bool buy_found, sell_found;
    uint64_t buy_qty, sell_qty;
    int buy_head, sell_head;
    bool buy_io_found, sell_io_found;
    uint64_t buy_io_qty, sell_io_qty;
  };
  LevelScan scan_level(int instr, int tick) {
    top_->lvl_scan_req_valid = 1;
    top_->lvl_scan_req_instrument = instr;
    top_->lvl_scan_req_tick = tick;
    idle_step();
    top_->lvl_scan_req_valid = 0;
    for (int i = 0; i < 8 && !top_->lvl_scan_rsp_valid; i++) idle_step();
    if (!top_->lvl_scan_rsp_valid) error("level scan gave no response");
    return {bool(top_->lvl_scan_rsp_buy_found), bool(top_->lvl_scan_rsp_sell_found),
            top_->lvl_scan_rsp_buy_qty, top_->lvl_scan_rsp_sell_qty,
            int(top_->lvl_scan_rsp_buy_head), int(top_->lvl_scan_rsp_sell_head),
            bool(top_->lvl_scan_rsp_buy_io_found), bool(top_->lvl_scan_rsp_sell_io_found),
            top_->lvl_scan_rsp_buy_io_qty, top_->lvl_scan_rsp_sell_io_qty};
  }

  bool walk_level(int instr, int side, int tick, int io, uint32_t* entry, bool* sibling) {
    top_->lvl_walk_buy_req_valid = 1;
    top_->lvl_walk_buy_req_instrument = instr;
    top_->lvl_walk_buy_req_side = side;
    top_->lvl_walk_buy_req_tick = tick;
    top_->lvl_walk_buy_req_io = io;
    for (int i = 0; i < 16; i++) {
      top_->clk = 0;
      top_->eval();
      bool ready = top_->lvl_walk_buy_req_ready;
      top_->clk = 1;
      top_->eval();
      cycle_++;
      if (ready) break;
    }
    top_->lvl_walk_buy_req_valid = 0;
    for (int i = 0; i < 8 && !top_->lvl_walk_buy_rsp_valid; i++) idle_step();
    if (!top_->lvl_walk_buy_rsp_valid) error("level walker gave no response");
    for (int i = 0; i < 4; i++) entry[i] = top_->lvl_walk_buy_rsp_entry[i];
    *sibling = top_->lvl_walk_buy_rsp_sibling;
    top_->lvl_walk_buy_req_io = 0;
    return top_->lvl_walk_buy_rsp_found;
  }

  void scan_agg(int instr, uint32_t* buy, uint32_t* sell) {
    top_->agg_scan_req_valid = 1;
    top_->agg_scan_req_instrument = instr;
    idle_step();
    top_->agg_scan_req_valid = 0;
    for (int i = 0; i < 8 && !top_->agg_scan_rsp_valid; i++) idle_step();
    if (!top_->agg_scan_rsp_valid) error("totals scan gave no response");
    for (int i = 0; i < f::AGG_WORDS; i++) {
      buy[i] = top_->agg_scan_rsp_buy_entry[i];
      sell[i] = top_->agg_scan_rsp_sell_entry[i];
    }
  }

  // Walk one queue through the store's walker port and match it with the model
  void walk_queue(const char* what, int head, int tail, int count,
                  const std::deque<uint64_t>& ids) {
    if (count != int(ids.size())) {
      error("%s: count %d, model %zu", what, count, ids.size());
      return;
    }
    int h = head;
    int last = -1;
    for (size_t i = 0; i < ids.size(); i++) {
      top_->ost_walk_buy_req_valid = 1;
      top_->ost_walk_buy_req_handle = h;
      idle_step();
      top_->ost_walk_buy_req_valid = 0;
      if (!top_->ost_walk_buy_rsp_valid) error("store walker gave no response");
      Order& o = model_.orders().at(ids[i]);
      if (top_->ost_walk_buy_rsp_qty != o.rem || top_->ost_walk_buy_rsp_price != o.price ||
          top_->ost_walk_buy_rsp_disp != o.disp) {
        error("%s position %zu: qty %u disp %u price %llu, model qty %u disp %u price %llu", what, i,
              top_->ost_walk_buy_rsp_qty, top_->ost_walk_buy_rsp_disp,
              (unsigned long long)top_->ost_walk_buy_rsp_price, o.rem, o.disp, (unsigned long long)o.price);
        return;
      }
      o.handle = h;
      last = h;
      bool more = top_->ost_walk_buy_rsp_next_valid;
      if (more != (i + 1 < ids.size())) {
        error("%s position %zu: next valid %d", what, i, more);
        return;
      }
      h = top_->ost_walk_buy_rsp_next;
    }
    if (!ids.empty() && last != tail) error("%s: tail %d, walk ended at %d", what, tail, last);
  }

  // The first level notice of each level after a book check carries the
  // level as that check found it
  void level_notice() {
    auto key = std::make_tuple(int(top_->lvl_change_instrument), int(top_->lvl_change_side),
                               int(top_->lvl_change_tick), int(top_->lvl_change_io));
    level_notices_++;
    if (level_noticed_.count(key)) return;
    level_noticed_.insert(key);
    auto it = level_snapshot_.find(key);
    bool found = it != level_snapshot_.end();
    uint64_t qty = found ? it->second : 0;
    if (bool(top_->lvl_change_found) != found || uint64_t(top_->lvl_change_qty) != qty)
      error("level notice %d/%d/%d/%d: found %d qty %llu, the last book check had found %d qty %llu",
            std::get<0>(key), std::get<1>(key), std::get<2>(key), std::get<3>(key), int(top_->lvl_change_found),
            (unsigned long long)top_->lvl_change_qty, found, (unsigned long long)qty);
  }
  std::map<Model::LevelKey, uint64_t> level_state() {
    std::map<Model::LevelKey, uint64_t> now;
    for (auto& [k, q] : model_.levels()) now[k] = model_.queue_total(q);
    return now;
  }
  void level_snapshot() {
    auto now = level_state();
    // Every level that changed since the last check was announced
    std::set<Model::LevelKey> keys;
    for (auto& [k, v] : now) keys.insert(k);
    for (auto& [k, v] : level_snapshot_) keys.insert(k);
    for (auto& k : keys) {
      auto a = level_snapshot_.find(k), b = now.find(k);
      bool same = (a == level_snapshot_.end()) == (b == now.end()) && (a == level_snapshot_.end() || a->second == b->second);
      if (!same && !level_noticed_.count(k))
        error("level %d/%d/%d/%d changed without a notice", std::get<0>(k), std::get<1>(k), std::get<2>(k),
              std::get<3>(k));
    }
    level_snapshot_ = now;
    level_noticed_.clear();
  }
  void check_versions() {
    for (int instr = 0; instr < GEOM.instruments; instr++) {
      top_->ver_instrument = instr;
      idle_step();
      if (top_->ver_version != model_.version(instr) || top_->ver_epoch != (model_.epoch(instr) & 0xFF))
        error("instrument %d version %u epoch %u, model %u and %u", instr, top_->ver_version, top_->ver_epoch,
              model_.version(instr), model_.epoch(instr) & 0xFF);
    }
  }

  // Fence, then compare every table the engine keeps with the model
  void check_book(const char* name, bool fence_first = true) {
    drain();
    poke_stop();
    if (fence_first) {
      Op fence;
      fence.code = OP_FENCE;
      push_unx(fence);
      drain();
    }
    for (auto& kv : model_.orders()) kv.second.handle = -1;
    int before = errors_;
    for (int instr = 0; instr < GEOM.instruments; instr++) {
      // Bitmap rows and words of the four planes, plane 2 * class + side
      uint64_t words[4][32] = {};
      for (auto& [k, q] : model_.levels()) {
        if (std::get<0>(k) != instr) continue;
        int t = std::get<2>(k);
        words[2 * std::get<3>(k) + std::get<1>(k)][t / 64] |= 1ull << (t % 64);
      }
      uint32_t sum_exp[4] = {0, 0, 0, 0};
      for (int plane = 0; plane < 4; plane++) {
        for (int r = 0; r < 32; r++) {
          if (words[plane][r]) sum_exp[plane] |= 1u << r;
        }
      }
      uint32_t sum_got[4];
      sum_got[0] = scan_summary(instr, 0);
      sum_got[1] = top_->bmp_scan_sum_sell;
      sum_got[2] = top_->bmp_scan_sum_buy_io;
      sum_got[3] = top_->bmp_scan_sum_sell_io;
      uint32_t rows = 0;
      for (int plane = 0; plane < 4; plane++) {
        if (sum_got[plane] != sum_exp[plane])
          error("instrument %d bitmap plane %d summary %08x, model %08x", instr, plane, sum_got[plane],
                sum_exp[plane]);
        rows |= sum_got[plane] | sum_exp[plane];
      }
      for (int r = 0; r < 32; r++) {
        if (!((rows >> r) & 1)) continue;
        auto got = scan_row(instr, r);
        for (int plane = 0; plane < 4; plane++) {
          if (got[plane] != words[plane][r])
            error("instrument %d row %d plane %d word %016llx, model %016llx", instr, r, plane,
                  (unsigned long long)got[plane], (unsigned long long)words[plane][r]);
        }
      }

      // Levels through the scan and walker ports
      std::set<int> ticks;
      for (auto& [k, q] : model_.levels()) {
        if (std::get<0>(k) == instr) ticks.insert(std::get<2>(k));
      }
      for (int t : ticks) {
        LevelScan ls = scan_level(instr, t);
        for (int plane = 0; plane < 4; plane++) {
          int s = plane & 1, io = plane >> 1;
          auto it = model_.levels().find({instr, s, t, io});
          bool exp = it != model_.levels().end();
          bool other = model_.levels().count({instr, s, t, 1 - io}) != 0;
          bool got = io ? (s ? ls.sell_io_found : ls.buy_io_found) : (s ? ls.sell_found : ls.buy_found);
          if (got != exp) {
            error("instrument %d side %d tick %d class %d: scan found %d, model %d", instr, s, t, io, got, exp);
            continue;
          }
          if (!exp) continue;
          uint64_t qty = io ? (s ? ls.sell_io_qty : ls.buy_io_qty) : (s ? ls.sell_qty : ls.buy_qty);
          if (qty != model_.queue_total(it->second))
            error("instrument %d side %d tick %d class %d: scan qty %llu, model %llu", instr, s, t, io,
                  (unsigned long long)qty, (unsigned long long)model_.queue_total(it->second));
          uint32_t e[4];
          bool sibling = false;
          if (!walk_level(instr, s, t, io, e, &sibling)) {
            error("instrument %d side %d tick %d class %d: walker did not find the level", instr, s, t, io);
            continue;
          }
          if (sibling != other) error("instrument %d side %d tick %d class %d: sibling %d, model %d", instr, s, t,
                                      io, sibling, other);
          if (!get_bits(e, f::L_VALID, 1) || int(get_bits(e, f::L_INSTR, 7)) != instr ||
              int(get_bits(e, f::L_SIDE, 1)) != s || int(get_bits(e, f::L_TICK, 11)) != t ||
              int(get_bits(e, f::L_IO, 1)) != io)
            error("instrument %d side %d tick %d class %d: level key wrong", instr, s, t, io);
          if (get_bits(e, f::L_QTY, 48) != model_.queue_total(it->second))
            error("instrument %d side %d tick %d class %d: level qty wrong", instr, s, t, io);
          char what[64];
          std::snprintf(what, sizeof what, "level %d/%d/%d/%d", instr, s, t, io);
          walk_queue(what, int(get_bits(e, f::L_HEAD, 15)), int(get_bits(e, f::L_TAIL, 15)),
                     int(get_bits(e, f::L_COUNT, 16)), it->second);
        }
      }

      // Totals and special queues
      uint32_t ab[f::AGG_WORDS], as[f::AGG_WORDS];
      scan_agg(instr, ab, as);
      for (int s = 0; s < 2; s++) {
        uint32_t* a = s ? as : ab;
        if (get_bits(a, f::A_INBAND, 48) != model_.inband_total(instr, s))
          error("instrument %d side %d in-band total %llu, model %llu", instr, s,
                (unsigned long long)get_bits(a, f::A_INBAND, 48),
                (unsigned long long)model_.inband_total(instr, s));
        if (get_bits(a, f::A_IO, 48) != model_.inband_total(instr, s, true))
          error("instrument %d side %d IO total %llu, model %llu", instr, s,
                (unsigned long long)get_bits(a, f::A_IO, 48),
                (unsigned long long)model_.inband_total(instr, s, true));
        for (int k = 1; k <= 3; k++) {
          const auto& q = model_.special(instr, s, k);
          int base = f::A_Q[k - 1];
          if (get_bits(a, base + f::A_TOTAL, 48) != model_.queue_total(q))
            error("instrument %d side %d queue %d total wrong", instr, s, k);
          char what[64];
          std::snprintf(what, sizeof what, "queue %d/%d/%d", instr, s, k);
          walk_queue(what, int(get_bits(a, base + f::A_HEAD, 15)),
                     int(get_bits(a, base + f::A_TAIL, 15)),
                     int(get_bits(a, base + f::A_COUNT, 16)), q);
        }
      }
    }
    if (top_->orders_live != model_.orders_live())
      error("orders_live %d, model %d", top_->orders_live, model_.orders_live());
    if (top_->levels_live != model_.levels_live())
      error("levels_live %d, model %d", top_->levels_live, model_.levels_live());
    if (top_->oid_stash_used != model_.oid_stash_used())
      error("order-ID stash %d, model %d", top_->oid_stash_used, model_.oid_stash_used());
    if (top_->lvl_stash_used != model_.lvl_stash_used())
      error("level stash %d, model %d", top_->lvl_stash_used, model_.lvl_stash_used());
    level_snapshot();
    check_versions();
    std::printf("  book check %s: %d orders, %d levels, %s\n", name, model_.orders_live(),
                model_.levels_live(), errors_ == before ? "match" : "MISMATCH");
  }

  // Fill or purge the orders of a model queue in rank order, as a walker would
  void fill_queue(const std::deque<uint64_t>& ids_in, int code, double partial_share,
                  uint64_t price) {
    std::deque<uint64_t> ids = ids_in;
    for (auto id : ids) {
      Order& o = model_.orders().at(id);
      if (o.handle < 0) {
        error("fill of an order with no known handle");
        return;
      }
      Op op;
      op.code = code;
      op.instr = o.instr;
      op.side = o.side;
      op.handle = o.handle;
      op.price = price;
      op.fill_qty = o.rem;
      if (code == OP_FILL && o.rem > 1 && uni(rng_) < partial_share) op.fill_qty = o.rem / 2;
      push_unx(op);
    }
  }

  // ---------------------------------------------------------------- results
  void begin(const char* name) {
    std::printf("test %s\n", name);
    std::fflush(stdout);
    errors_ = 0;
    gap_prob_ = 0.3;
    backpressure_ = 0.2;
  }
  void end(const char* name) {
    if (errors_ != 0) std::printf("  %d errors\n", errors_);
    tally_.Record(name, errors_ == 0);
    std::fflush(stdout);
  }

  std::uniform_real_distribution<double> uni{0.0, 1.0};
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vbw_eng> top_;
  std::unique_ptr<bw_tb::Clock<Vbw_eng>> clock_;
  bw_tb::Tally tally_;
#if VM_TRACE
  VerilatedVcdC* trace_ = nullptr;
#endif
  uint64_t trace_from_ = 0;
  Model model_;
  std::mt19937_64 rng_;
  std::deque<Op> rec_q_, unx_q_, end_q_;
  std::deque<std::tuple<int, int, int>> walk_q_;
  std::deque<Event> expected_;
  std::vector<uint64_t> grant_cycles_;
  bool rec_active_ = false, unx_active_ = false, end_active_ = false;
  int rec_gap_ = 0, unx_gap_ = 0, end_gap_ = 0;
  double gap_prob_ = 0.3, backpressure_ = 0.2, poke_rate_ = 0.0;
  bool poke_ = false;
  bool poke_taken_[8] = {};
  int errors_ = 0, streak_ = 0, run_ = 0, burst_ = 0, rec_waited_grants_ = 0, max_rec_waited_ = 0;
  bool due_ = false, end_waiting_ = false;
  double record_next_prob_ = 0.0;
  uint64_t end_rec_grants_ = 0, end_light_grants_ = 0, end_light_any_ = 0, end_light_held_ = 0;
  int inside_ = 0, uncross_light_waited_ = 0;
  uint64_t hold_unx_grants_ = 0, hold_rec_grants_ = 0, hold_rec_waits_ = 0, uncross_record_grants_ = 0;
  uint64_t uncross_passed_ = 0, uncross_early_ = 0;
  uint64_t burst_grants_ = 0;
  uint64_t light_wait_grants_ = 0, light_rec_turns_ = 0;
  int progress_ = 0;
  uint64_t cycle_ = 0, messages_ = 0, notices_ = 0, both_wait_grants_ = 0, rec_turns_ = 0;
  uint32_t seq_ = 0;
  uint64_t ind_published_ = 0, ind_dropped_ = 0, ind_syncs_ = 0, level_notices_ = 0;
  std::map<Model::LevelKey, uint64_t> level_snapshot_;
  std::set<Model::LevelKey> level_noticed_;
  double io_share_ = 0.15;
  bool sibling_fixed_ = false;
};

// -------------------------------------------------------------------- tests

static void fresh(Bench& b) {
  b.reset();
  b.wait_init();
}

static void test_basic(Bench& b) {
  b.begin("basic_add_cancel");
  fresh(b);
  uint64_t k = 0x1000;
  for (int side = 0; side < 2; side++) {
    for (int i = 0; i < 3; i++) b.push_rec(b.add(2, side, 0, PLACE_IN_BAND, 1024 + i, 100 + i, 3, k++));
    b.push_rec(b.add(2, side, 1, PLACE_MARKET, 0, 50, 4, k++));
    b.push_rec(b.add(2, side, 0, PLACE_THROUGH, 0, 60, 4, k++));
    b.push_rec(b.add(2, side, 0, PLACE_OUTSIDE, 0, 70, 4, k++));
    b.push_rec(b.add(2, side, 0, PLACE_IN_BAND, 1024, 80, 5, k++));
  }
  b.drain();
  b.check_book("after adds");
  b.push_rec(b.cancel(2, 3, 0x1000));
  b.push_rec(b.cancel(2, 4, 0x1003));
  b.push_rec(b.cancel(2, 5, 0x1006));
  b.push_rec(b.cancel(2, 3, 0x1000));
  b.drain();
  b.check_book("after cancels");
  b.end("basic_add_cancel");
}

static void test_random(Bench& b) {
  b.begin("random_many_instruments");
  fresh(b);
  b.traffic(2500, 0.15, 0.3);
  b.check_book("after random traffic");
  b.traffic(1500, 0.15, 0.55);
  b.check_book("after cancel-heavy traffic");
  b.end("random_many_instruments");
}

static void test_contention(Bench& b) {
  b.begin("storage_port_contention");
  fresh(b);
  b.poke_ = true;
  b.poke_rate_ = 0.25;
  b.traffic(1500, 0.2, 0.35);
  b.check_book("after traffic beside scans and walkers");
  b.traffic(200, 0.0, 0.0);
  b.check_book("before contended fills");
  for (auto& [key, q] : b.model_.levels()) {
    if (std::get<0>(key) < 4) b.fill_queue(q, std::get<0>(key) & 1 ? OP_PURGE : OP_FILL, 0.3, 555);
  }
  b.poke_ = true;
  // Records of other instruments keep arriving while the fills run
  for (int i = 0; i < 300; i++) {
    if (b.rec_q_.empty()) {
      Op op = b.random_add();
      if (i % 3 == 2) {
        op = b.random_cancel();
        if (op.instr < 4) op.instr += 4;
      }
      b.push_rec(op);
    }
    b.step();
  }
  b.drain();
  b.check_book("after contended fills");
  b.end("storage_port_contention");
}

static void test_store_full(Bench& b) {
  b.begin("store_full");
  fresh(b);
  b.backpressure_ = 0.0;
  uint64_t k = 0x2000;
  for (int i = 0; i < GEOM.orders; i++) {
    int instr = i % 16;
    b.push_rec(b.add(instr, i & 1, i % 7 == 0, PLACE_IN_BAND, 1000 + (i / 32) % 2, 10 + i, i % 16, k++));
  }
  b.drain();
  if (b.model_.orders_live() != GEOM.orders) b.error("model store not full: %d", b.model_.orders_live());
  b.push_rec(b.add(1, 0, 0, PLACE_IN_BAND, 1000, 5, 1, 0x9999));
  b.push_rec(b.add(0, 0, 0, PLACE_IN_BAND, 1000, 5, 0, 0x2000));
  b.drain();
  b.push_rec(b.cancel(0, 0, 0x2000));
  b.push_rec(b.add(1, 0, 0, PLACE_IN_BAND, 1000, 5, 1, 0x9999));
  b.push_rec(b.add(1, 0, 0, PLACE_IN_BAND, 1000, 5, 1, 0x999A));
  b.drain();
  b.check_book("full store");
  b.end("store_full");
}

// Keys whose two buckets are the same pair
static std::vector<uint64_t> colliding_keys(Bench& b, int session, size_t n) {
  std::vector<uint64_t> keys;
  int b0 = b.model_.oid_bucket(0, session, 1), b1 = b.model_.oid_bucket(1, session, 1);
  for (uint64_t c = 1; keys.size() < n; c++) {
    if (b.model_.oid_bucket(0, session, c) == b0 && b.model_.oid_bucket(1, session, c) == b1)
      keys.push_back(c);
  }
  return keys;
}

static void test_id_table_full(Bench& b) {
  b.begin("id_table_full");
  fresh(b);
  auto keys = colliding_keys(b, 6, 18);
  for (auto c : keys) b.push_rec(b.add(3, 0, 0, PLACE_IN_BAND, 1010, 7, 6, c));
  b.drain();
  if (b.model_.oid_stash_used() != 8) b.error("model stash %d, crafted keys missed", b.model_.oid_stash_used());
  b.push_rec(b.cancel(3, 6, keys[2]));
  b.push_rec(b.add(3, 0, 0, PLACE_IN_BAND, 1010, 9, 6, keys[17]));
  b.drain();
  b.check_book("order-ID table full");
  b.end("id_table_full");
}

static void test_level_table_full(Bench& b) {
  b.begin("level_table_full");
  fresh(b);
  // Fill the live-level limit, then one more level
  uint64_t k = 0x3000;
  for (int i = 0; i < GEOM.levels + 2; i++)
    b.push_rec(b.add(i % 16, (i / 16) & 1, 0, PLACE_IN_BAND, 900 + i / 32, 10, 1, k++));
  b.push_rec(b.add(0, 0, 0, PLACE_IN_BAND, 900, 11, 1, k++));
  b.drain();
  b.check_book("live-level limit");

  // Levels whose buckets collide, until buckets and stash are full
  fresh(b);
  std::vector<std::pair<int, int>> keys;
  int b0 = b.model_.lvl_bucket(0, 0, 0), b1 = b.model_.lvl_bucket(1, 0, 0);
  for (int instr = 0; instr < 16 && keys.size() < 12; instr++) {
    for (int t = 0; t < BAND_TICKS && keys.size() < 12; t++) {
      if (b.model_.lvl_bucket(0, instr, t) == b0 && b.model_.lvl_bucket(1, instr, t) == b1)
        keys.push_back({instr, t});
    }
  }
  for (auto [instr, t] : keys) {
    b.push_rec(b.add(instr, 0, 0, PLACE_IN_BAND, t, 10, 2, k++));
    b.push_rec(b.add(instr, 1, 0, PLACE_IN_BAND, t, 10, 2, k++));
  }
  b.drain();
  b.check_book("colliding levels");
  b.end("level_table_full");
}

static void test_reject_unchanged(Bench& b) {
  b.begin("reject_unchanged");
  fresh(b);
  b.traffic(600, 0.0, 0.2);
  b.check_book("before rejects");
  int stash = b.top_->oid_stash_used, lstash = b.top_->lvl_stash_used;
  int live = b.top_->orders_live, levels = b.top_->levels_live;
  // Duplicates, unknown IDs and wrong instruments, back to back
  auto& orders = b.model_.orders();
  int n = 0;
  for (auto& [id, o] : orders) {
    if (n++ > 40) break;
    b.push_rec(b.add(o.instr, o.side, 0, PLACE_IN_BAND, 1500, 9, o.session, o.coid));
    b.push_rec(b.cancel((o.instr + 3) % 16, o.session, o.coid));
    b.push_rec(b.cancel(o.instr, (o.session + 1) % 16, o.coid ^ 0x77));
  }
  b.drain();
  if (b.top_->oid_stash_used != stash || b.top_->lvl_stash_used != lstash ||
      b.top_->orders_live != live || b.top_->levels_live != levels)
    b.error("counters changed by rejected ops");
  b.check_book("after rejects");
  b.traffic(400, 0.0, 0.3);
  b.check_book("placement after rejects");
  b.end("reject_unchanged");
}

static void test_dr13(Bench& b) {
  b.begin("dr13_back_to_back");
  std::printf("  covers DR-13: back-to-back ops on one level and one bucket, last handle\n");
  fresh(b);
  b.gap_prob_ = 0.0;
  b.backpressure_ = 0.0;
  auto keys = colliding_keys(b, 9, 14);
  for (size_t i = 0; i < keys.size(); i++) {
    b.push_rec(b.add(5, 1, 0, PLACE_IN_BAND, 1030, uint32_t(100 + i), 9, keys[i]));
    if (i % 3 == 2) b.push_rec(b.cancel(5, 9, keys[i - 1]));
  }
  for (size_t i = 0; i < keys.size(); i += 2) b.push_rec(b.cancel(5, 9, keys[i]));
  for (size_t i = 0; i < keys.size(); i += 2) b.push_rec(b.add(5, 1, 0, PLACE_IN_BAND, 1030, 5, 9, keys[i]));
  // Same key back to back: a second cancel must miss, a re-add must land
  for (size_t i = 1; i < keys.size(); i += 4) {
    b.push_rec(b.cancel(5, 9, keys[i]));
    b.push_rec(b.cancel(5, 9, keys[i]));
    b.push_rec(b.add(5, 1, 0, PLACE_IN_BAND, 1030, 77, 9, keys[i]));
    b.push_rec(b.add(5, 1, 0, PLACE_IN_BAND, 1030, 78, 9, keys[i]));
    b.push_rec(b.cancel(5, 9, keys[i]));
  }
  b.drain();
  b.check_book("one level, one bucket pair");

  // Two adds race for the last free handle
  uint64_t k = 0x4000;
  while (b.model_.orders_live() < GEOM.orders - 1) {
    b.push_rec(b.add(int(k % 16), int(k & 1), 1, PLACE_MARKET, 0, 3, int(k % 16), k));
    k++;
    if (b.rec_q_.size() > 64) b.drain();
  }
  b.drain();
  b.push_rec(b.add(6, 0, 1, PLACE_MARKET, 0, 3, 1, 0xAAAA0001));
  b.push_rec(b.add(6, 0, 1, PLACE_MARKET, 0, 3, 1, 0xAAAA0002));
  b.drain();
  b.check_book("last handle");
  b.end("dr13_back_to_back");
}

static void test_dr07(Bench& b) {
  b.begin("dr07_cancel_wrong_instrument");
  std::printf("  covers DR-07: a cancel naming another instrument is rejected as unknown\n");
  fresh(b);
  b.push_rec(b.add(7, 0, 0, PLACE_IN_BAND, 1024, 500, 2, 0xD07));
  b.push_rec(b.add(7, 1, 1, PLACE_MARKET, 0, 400, 2, 0xD08));
  b.push_rec(b.cancel(8, 2, 0xD07));
  b.push_rec(b.cancel(6, 2, 0xD08));
  b.drain();
  b.check_book("after mismatched cancels");
  b.push_rec(b.cancel(7, 2, 0xD07));
  b.push_rec(b.cancel(7, 2, 0xD08));
  b.drain();
  b.check_book("after matching cancels");
  b.end("dr07_cancel_wrong_instrument");
}

static void test_dr03(Bench& b) {
  b.begin("dr03_fill_level_removal");
  std::printf("  covers DR-03: fills update order, level, totals and bitmap in one op\n");
  fresh(b);
  uint64_t k = 0x5000;
  for (int i = 0; i < 48; i++) {
    b.push_rec(b.add(4, i & 1, 0, PLACE_IN_BAND, 1010 + (i / 2) % 4, 100 + i, 1, k++));
  }
  b.push_rec(b.add(4, 0, 1, PLACE_MARKET, 0, 77, 1, k++));
  b.push_rec(b.add(4, 1, 0, PLACE_THROUGH, 0, 66, 1, k++));
  b.drain();
  b.check_book("before fills");
  // Fills away from the head, back to back: middle, tail, then a reversed queue
  {
    std::deque<uint64_t> odd;
    for (auto& [key, q] : b.model_.levels()) {
      if (q.size() >= 5) {
        odd.push_back(q[0]);
        odd.push_back(q[2]);
        odd.push_back(q[1]);
        odd.push_back(q[q.size() - 1]);
      }
    }
    b.fill_queue(odd, OP_FILL, 0.0, 2222);
    b.drain();
    auto it = b.model_.levels().begin();
    std::deque<uint64_t> rev(it->second.rbegin(), it->second.rend());
    b.fill_queue(rev, OP_PURGE, 0, 0);
    b.drain();
    b.check_book("after fills away from the head");
  }
  // Partial and complete fills of every queue, with their levels removed
  for (auto& [key, q] : b.model_.levels()) b.fill_queue(q, OP_FILL, 0.3, 123456789);
  b.fill_queue(b.model_.special(4, 0, Q_MARKET), OP_FILL, 0.0, 123456789);
  b.fill_queue(b.model_.special(4, 1, Q_THROUGH), OP_FILL, 1.0, 123456789);
  b.drain();
  b.check_book("after fills");
  b.end("dr03_fill_level_removal");
}


// Orders of one instrument in the model, by client order ID
static const Order& order_of(Bench& b, int session, uint64_t coid) {
  const Order* o = b.model_.find_key(session, coid);
  if (!o) throw std::runtime_error("test: order not live in the model");
  return *o;
}

static void test_modify_basic(Bench& b) {
  b.begin("modify_places");
  std::printf("  modify: kept places, moves between levels and queues, rejects\n");
  fresh(b);
  uint64_t k = 0x9000;
  // Two levels a side, with market, through and outside queues
  for (int side = 0; side < 2; side++) {
    for (int i = 0; i < 4; i++) b.push_rec(b.add(3, side, 0, PLACE_IN_BAND, 1024 + (i & 1), 100 + i, 2, k++));
    b.push_rec(b.add(3, side, 1, PLACE_MARKET, 0, 50, 2, k++));
    b.push_rec(b.add(3, side, 1, PLACE_MARKET, 0, 51, 2, k++));
    b.push_rec(b.add(3, side, 0, PLACE_THROUGH, 0, 60, 2, k++));
    b.push_rec(b.add(3, side, 0, PLACE_THROUGH, 0, 61, 2, k++));
    b.push_rec(b.add(3, side, 0, PLACE_OUTSIDE, 0, 70, 2, k++));
  }
  b.push_rec(b.add(3, 0, 0, PLACE_IN_BAND, 1030, 80, 2, k++));
  b.drain();
  b.check_book("before modifies");

  // Kept places: lower quantity, same quantity with a new displayed quantity
  b.push_rec(b.modify_keep(order_of(b, 2, 0x9000), 40, 0));
  b.push_rec(b.modify_keep(order_of(b, 2, 0x9002), 102, 34));
  b.push_rec(b.modify_keep(order_of(b, 2, 0x9004), 20, 5));
  b.push_rec(b.modify_keep(order_of(b, 2, 0x9006), 60, 0));
  b.drain();
  b.check_book("kept places");

  // Moves: to another level, to a new level, higher quantity at the same price
  b.push_rec(b.modify_to(order_of(b, 2, 0x9001), PLACE_IN_BAND, 1024, 101, 0));
  b.push_rec(b.modify_to(order_of(b, 2, 0x9009), PLACE_IN_BAND, 1027, 30, 10));
  b.push_rec(b.modify_keep(order_of(b, 2, 0x9003), 500, 0));
  b.push_rec(b.modify_keep(order_of(b, 2, 0x9005), 90, 0));
  b.drain();
  b.check_book("moves between levels");

  // An order alone on its level: higher quantity there, then away and back
  const Order& alone = order_of(b, 2, 0x9012);
  b.push_rec(b.modify_keep(alone, 81, 0));
  b.push_rec(b.modify_to(order_of(b, 2, 0x9012), PLACE_IN_BAND, 1031, 82, 0));
  b.drain();
  b.push_rec(b.modify_to(order_of(b, 2, 0x9012), PLACE_IN_BAND, 1030, 83, 0));
  b.drain();
  b.check_book("alone on its level");

  // Between the band and the through and outside queues
  b.push_rec(b.modify_to(order_of(b, 2, 0x9008), PLACE_THROUGH, 0, 11, 0, 1));
  b.push_rec(b.modify_to(order_of(b, 2, 0x9007), PLACE_IN_BAND, 1026, 12, 0));
  b.push_rec(b.modify_to(order_of(b, 2, 0x900A), PLACE_OUTSIDE, 0, 13, 0, 2));
  b.push_rec(b.modify_to(order_of(b, 2, 0x900B), PLACE_THROUGH, 0, 14, 0, 2));
  b.push_rec(b.modify_to(order_of(b, 2, 0x9011), PLACE_IN_BAND, 1025, 15, 5));
  b.drain();
  b.check_book("band and special queues");

  // Rejects leave everything in place
  const Order& o = order_of(b, 2, 0x9000);
  Op unknown = b.modify_keep(o, 10, 0);
  unknown.coid = 0xDEAD;
  Op other_instr = b.modify_keep(o, 10, 0);
  other_instr.instr = 4;
  Op other_side = b.modify_keep(o, 10, 0);
  other_side.side ^= 1;
  Op other_type = b.modify_keep(o, 10, 0);
  other_type.otype = 1;
  other_type.place = PLACE_MARKET;
  b.push_rec(unknown);
  b.push_rec(other_instr);
  b.push_rec(other_side);
  b.push_rec(other_type);
  b.drain();
  b.check_book("after rejected modifies");

  // Modify then cancel of one key, back to back
  b.push_rec(b.modify_to(order_of(b, 2, 0x9000), PLACE_IN_BAND, 1029, 44, 0));
  b.push_rec(b.cancel(3, 2, 0x9000));
  b.push_rec(b.cancel(3, 2, 0x9001));
  b.push_rec(b.modify_keep(order_of(b, 2, 0x9003), 5, 0));
  b.drain();
  b.check_book("modify and cancel back to back");
  b.end("modify_places");
}

static void test_modify_random(Bench& b) {
  b.begin("modify_random");
  fresh(b);
  b.traffic(2500, 0.1, 0.2, 0.35);
  b.check_book("after random modifies");
  b.poke_ = true;
  b.poke_rate_ = 0.25;
  b.traffic(1500, 0.2, 0.2, 0.4);
  b.check_book("after modifies beside scans and walkers");
  b.end("modify_random");
}

// With no op in flight the engine writes its caches back by itself
static void test_idle_write_back(Bench& b) {
  b.begin("idle_write_back");
  fresh(b);
  for (int round = 0; round < 6; round++) {
    b.traffic(300, 0.0, 0.2, 0.3);
    b.drain();
    b.check_book("idle, without a fence", false);
  }
  b.end("idle_write_back");
}

static void test_modify_level_full(Bench& b) {
  b.begin("modify_level_full");
  std::printf("  modify: a new level counts the level it leaves, the last free level and stash entry\n");
  fresh(b);
  uint64_t k = 0xA000;
  for (int i = 0; i < GEOM.levels; i++)
    b.push_rec(b.add(i % 16, (i / 16) & 1, 0, PLACE_IN_BAND, 900 + i / 32, 10, 1, k++));
  b.drain();
  if (b.model_.levels_live() != GEOM.levels) b.error("model levels %d, not full", b.model_.levels_live());
  // Every order is alone on its level: a move to a new price is refused
  b.push_rec(b.modify_to(order_of(b, 1, 0xA000), PLACE_IN_BAND, 1500, 11, 0));
  b.push_rec(b.modify_to(order_of(b, 1, 0xA001), PLACE_IN_BAND, 1501, 12, 0));
  b.drain();
  b.check_book("refused at the live-level limit");
  // Moves to existing levels, to the through queue, and a kept place pass
  b.push_rec(b.modify_to(order_of(b, 1, 0xA000), PLACE_IN_BAND, 901, 13, 0));
  b.push_rec(b.modify_to(order_of(b, 1, 0xA001), PLACE_THROUGH, 0, 14, 0));
  b.push_rec(b.modify_keep(order_of(b, 1, 0xA002), 9, 3));
  b.drain();
  b.check_book("moves at the live-level limit");
  // One level free: a move of an order alone on its level takes it, and with
  // none free the same move is refused
  b.push_rec(b.add(2, 0, 0, PLACE_IN_BAND, 1700, 18, 1, k++));
  b.drain();
  std::printf("  %d of %d levels live\n", b.model_.levels_live(), GEOM.levels);
  b.push_rec(b.modify_to(order_of(b, 1, 0xA003), PLACE_IN_BAND, 1600, 15, 0));
  b.drain();
  b.push_rec(b.add(2, 0, 0, PLACE_IN_BAND, 1702, 19, 1, k++));
  b.push_rec(b.modify_to(order_of(b, 1, 0xA004), PLACE_IN_BAND, 1601, 16, 0));
  b.drain();
  if (b.model_.levels_live() != GEOM.levels || !b.model_.find_key(1, 0xA003) || b.model_.find_key(1, 0xA003)->tick != 1600 ||
      b.model_.find_key(1, 0xA004)->tick == 1601)
    b.error("last free level case not reached");
  b.check_book("last free level");

  // Level buckets and stash full: a move needing the last stash entry, then one more
  fresh(b);
  std::vector<std::pair<int, int>> keys;
  int b0 = b.model_.lvl_bucket(0, 0, 0), b1 = b.model_.lvl_bucket(1, 0, 0);
  for (int instr = 0; instr < 16 && keys.size() < 10; instr++) {
    for (int t = 0; t < BAND_TICKS && keys.size() < 10; t++) {
      if (b.model_.lvl_bucket(0, instr, t) == b0 && b.model_.lvl_bucket(1, instr, t) == b1) keys.push_back({instr, t});
    }
  }
  // Both sides of eight prices fill both buckets and the stash
  for (int i = 0; i < 8; i++) {
    b.push_rec(b.add(keys[i].first, 0, 0, PLACE_IN_BAND, keys[i].second, 10, 3, k++));
    b.push_rec(b.add(keys[i].first, 1, 0, PLACE_IN_BAND, keys[i].second, 10, 3, k++));
  }
  b.drain();
  std::printf("  level stash holds %d of 8\n", b.model_.lvl_stash_used());
  uint64_t first = k - 16;
  // Free one stash entry, then move two orders of other buckets onto colliding prices
  const Order& stashed = *b.model_.find_key(3, first + 15);
  b.push_rec(b.cancel(stashed.instr, 3, first + 15));
  uint64_t mover[2];
  for (int m = 0; m < 2; m++) {
    int instr = keys[8 + m].first, t = 100;
    while (b.model_.lvl_bucket(0, instr, t) == b0 || b.model_.lvl_bucket(1, instr, t) == b1) t++;
    mover[m] = k;
    b.push_rec(b.add(instr, 0, 0, PLACE_IN_BAND, t, 20, 3, k++));
  }
  b.drain();
  b.check_book("one stash entry free");
  int stash_before = b.model_.lvl_stash_used();
  b.push_rec(b.modify_to(order_of(b, 3, mover[0]), PLACE_IN_BAND, keys[8].second, 21, 0));
  b.push_rec(b.modify_to(order_of(b, 3, mover[1]), PLACE_IN_BAND, keys[9].second, 22, 0));
  b.drain();
  std::printf("  level stash %d, then %d\n", stash_before, b.model_.lvl_stash_used());
  if (stash_before != 7 || b.model_.lvl_stash_used() != 8 || order_of(b, 3, mover[1]).tick == keys[9].second)
    b.error("last stash entry case not reached");
  b.check_book("modifies for the last stash entry");
  b.end("modify_level_full");
}

// A walker reads the order a modify moves, and the order ahead of it, while
// the modify commits; every read sees the book before or after the modify
static void test_modify_walker(Bench& b) {
  b.begin("modify_walker");
  fresh(b);
  uint64_t k = 0xB000;
  for (int i = 0; i < 6; i++) b.push_rec(b.add(5, 0, 0, PLACE_IN_BAND, 1020, 10 + i, 4, k++));
  b.push_rec(b.add(5, 0, 0, PLACE_IN_BAND, 1021, 30, 4, k++));
  b.drain();
  b.check_book("before");
  int moved = 0, kept = 0, reads = 0;
  for (int round = 0; round < 40; round++) {
    const auto& q = b.model_.levels().at({5, 0, 1020, 0});
    if (q.size() < 3) break;
    const Order& target = b.model_.orders().at(q[1]);
    const Order& ahead = b.model_.orders().at(q[0]);
    int th = target.handle, ah = ahead.handle;
    if (th < 0 || ah < 0) {
      b.check_book("handles");
      continue;
    }
    struct View {
      uint32_t qty;
      uint64_t price;
      bool next_valid;
      int next;
    };
    View before{target.rem, target.price, true, b.model_.orders().at(q[2]).handle};
    bool move = round % 2 == 0;
    Op op = move ? b.modify_to(target, PLACE_IN_BAND, 1020 + (round % 4 == 0 ? 1 : 0), target.rem + 7, 0)
                 : b.modify_keep(target, target.rem - 1, 0);
    int tick_after = op.tick;
    b.push_rec(op);
    bool ahead_turn = false;
    bool seen_after = false, seen_ahead_after = false;
    uint64_t start = b.cycle_;
    while (!b.idle() || b.cycle_ - start < 12) {
      // The walker leaves the port free about one cycle in two, as allocation does
      if (!b.top_->ost_walk_buy_req_valid && (b.rng_() & 1)) {
        ahead_turn = !ahead_turn;
        b.top_->ost_walk_buy_req_valid = 1;
        b.top_->ost_walk_buy_req_handle = ahead_turn ? ah : th;
      }
      b.top_->clk = 0;
      b.top_->eval();
      bool taken = b.top_->ost_walk_buy_req_valid && b.top_->ost_walk_buy_req_ready;
      int asked = int(b.top_->ost_walk_buy_req_handle);
      b.step();
      if (taken) {
        b.top_->ost_walk_buy_req_valid = 0;
        reads++;
        uint32_t qty = b.top_->ost_walk_buy_rsp_qty;
        bool next_valid = b.top_->ost_walk_buy_rsp_next_valid;
        int next = int(b.top_->ost_walk_buy_rsp_next);
        if (asked == th) {
          bool is_before = qty == before.qty && next_valid == before.next_valid && next == before.next;
          bool is_after = qty == op.qty && (move ? !next_valid || tick_after == 1020 : next == before.next);
          if (is_before && !is_after && seen_after) b.error("walker saw the order go back before the modify");
          if (!is_before && !is_after) b.error("walker read a torn order: qty %u next %d/%d", qty, next_valid, next);
          if (is_after && !is_before) seen_after = true;
        } else {
          // The order ahead links to the moved order before, and past it after
          bool is_before = next_valid && next == th;
          bool is_after = move ? (next_valid && next == before.next) : is_before;
          if (!is_before && !is_after) b.error("walker read a torn neighbour: next %d/%d", next_valid, next);
          if (is_before && !is_after && seen_ahead_after) b.error("walker saw the neighbour go back");
          if (is_after && !is_before) seen_ahead_after = true;
        }
      }
      if (b.cycle_ - start > WATCHDOG_CYCLES) {
        b.error("watchdog: modify beside a walker did not finish");
        break;
      }
    }
    b.top_->ost_walk_buy_req_valid = 0;
    for (int i = 0; i < 4; i++) b.step();
    (move ? moved : kept)++;
    b.check_book("after modify beside a walker");
  }
  std::printf("  %d moves and %d kept places, %d walker reads beside them\n", moved, kept, reads);
  if (moved < 5 || kept < 5) b.error("too few modifies beside the walker");
  b.end("modify_walker");
}

// Export every order of one instrument in export order, icebergs with two ops
static void test_export(Bench& b) {
  b.begin("export");
  fresh(b);
  uint64_t k = 0xC000;
  for (int i = 0; i < 60; i++) {
    Op op = b.add(6, i & 1, i % 9 == 0, i % 7 == 3 ? PLACE_THROUGH : (i % 11 == 5 ? PLACE_OUTSIDE : PLACE_IN_BAND),
                  1020 + i % 5, 100 + i, i % 16, k++);
    op.disp = i % 3 == 0 ? op.qty / 4 : (i % 3 == 1 ? op.qty : 0);
    b.push_rec(op);
  }
  b.traffic(200, 0.0, 0.2, 0.2);
  b.check_book("before export");
  // Partial fills first, so some icebergs show less than they did
  std::deque<uint64_t> part;
  for (auto& [key, q] : b.model_.levels()) {
    if (std::get<0>(key) == 6 && !q.empty()) part.push_back(q.front());
  }
  b.fill_queue(part, OP_FILL, 1.0, 777);
  b.drain();
  b.check_book("after partial fills");
  int icebergs = 0, orders = 0;
  auto export_queue = [&](const std::deque<uint64_t>& ids) {
    for (auto id : ids) {
      Order& o = b.model_.orders().at(id);
      Op op;
      op.code = OP_EXPORT;
      op.instr = o.instr;
      op.side = o.side;
      op.handle = o.handle;
      if (o.disp != 0 && o.disp < o.rem) {
        op.flags = EXPORT_FIRST;
        b.push_unx(op);
        icebergs++;
      }
      op.flags = 0;
      b.push_unx(op);
      orders++;
    }
  };
  for (int s = 0; s < 2; s++) {
    export_queue(b.model_.special(6, s, Q_MARKET));
    export_queue(b.model_.special(6, s, Q_THROUGH));
    std::vector<std::deque<uint64_t>> levels;
    for (auto& [key, q] : b.model_.levels()) {
      if (std::get<0>(key) == 6 && std::get<1>(key) == s) levels.push_back(q);
    }
    if (s == 0) std::reverse(levels.begin(), levels.end());
    for (auto& q : levels) export_queue(q);
    export_queue(b.model_.special(6, s, Q_OUTSIDE));
  }
  b.gap_prob_ = 0.0;
  b.backpressure_ = 0.0;
  size_t first = b.grant_cycles_.size();
  b.drain();
  size_t ops = b.grant_cycles_.size() - first;
  double rate = ops > 1 ? double(b.grant_cycles_.back() - b.grant_cycles_[first]) / double(ops - 1) : 0;
  std::printf("  %d orders exported, %d icebergs, %.2f cycles per export op\n", orders, icebergs, rate);
  if (icebergs == 0) b.error("no iceberg exported");
  b.check_book("after export");
  b.end("export");
}

// Indicative ops publish only while their epoch is the instrument's own
static void test_indicative(Bench& b) {
  b.begin("indicative_epoch");
  fresh(b);
  uint64_t pub = b.ind_published_, drop = b.ind_dropped_, syncs = b.ind_syncs_;
  int expect_pub = 0, expect_drop = 0, expect_sync = 0;
  for (int i = 0; i < 120; i++) {
    int instr = int(b.rng_() % 16);
    if (b.rng_() % 3 == 0) {
      Op st;
      st.code = (b.rng_() & 1) ? OP_STATE : OP_UNCROSS;
      st.instr = instr;
      st.phase = 1;
      b.push_unx(st);
    }
    Op op;
    op.code = OP_INDICATIVE;
    op.instr = instr;
    op.price = b.rng_();
    op.volume = b.rng_() & 0xFFFFFFFFFFFFull;
    op.flags = int(b.rng_() & 0xF);
    op.aux = b.rng_();
    // Predict the epoch at commit: ops on the uncross input commit in order
    int epoch = int(b.model_.epoch(instr));
    for (auto& q : b.unx_q_) epoch += (q.instr == instr && (q.code == OP_STATE || q.code == OP_UNCROSS));
    op.epoch = (b.rng_() % 4 == 0) ? (epoch + 1) & 0xFF : epoch & 0xFF;
    (op.epoch == (epoch & 0xFF) ? expect_pub : expect_drop)++;
    // A sync op ahead of some indicatives, as the indicative unit sends one at a scan's start
    if (b.rng_() % 4 == 0) {
      Op sync = op;
      sync.flags = IND_SYNC;
      sync.epoch = int(b.rng_() & 0xFF);
      b.push_unx(sync);
      expect_sync++;
    }
    b.push_unx(op);
    if (b.rng_() % 2) b.push_rec(b.random_add());
  }
  b.drain();
  uint64_t got_pub = b.ind_published_ - pub, got_drop = b.ind_dropped_ - drop, got_sync = b.ind_syncs_ - syncs;
  std::printf("  %llu published, %llu dropped, %llu syncs\n", (unsigned long long)got_pub,
              (unsigned long long)got_drop, (unsigned long long)got_sync);
  if (got_sync != uint64_t(expect_sync)) b.error("%llu sync points, expected %d", (unsigned long long)got_sync, expect_sync);
  if (got_pub != uint64_t(expect_pub) || got_drop != uint64_t(expect_drop))
    b.error("indicative outcomes %llu/%llu, expected %d/%d", (unsigned long long)got_pub,
            (unsigned long long)got_drop, expect_pub, expect_drop);
  b.check_book("after indicatives");
  b.end("indicative_epoch");
}

static void test_purge(Bench& b) {
  b.begin("purge");
  fresh(b);
  b.traffic(500, 0.0, 0.1);
  b.check_book("before purge");
  int instr = 0, best = -1;
  for (int i = 0; i < 16; i++) {
    int n = 0;
    for (auto& [id, o] : b.model_.orders()) n += o.instr == i;
    if (n > best) {
      best = n;
      instr = i;
    }
  }
  // Purge order: market, through, outside, then levels ascending, buy then sell
  for (int s = 0; s < 2; s++) {
    for (int kind = 1; kind <= 3; kind++) b.fill_queue(b.model_.special(instr, s, kind), OP_PURGE, 0, 0);
    for (auto& [key, q] : b.model_.levels()) {
      if (std::get<0>(key) == instr && std::get<1>(key) == s) b.fill_queue(q, OP_PURGE, 0, 0);
    }
  }
  b.drain();
  b.check_book("after purge");
  b.end("purge");
}

static void test_arbiter(Bench& b) {
  b.begin("arbiter_one_in_four");
  fresh(b);
  b.gap_prob_ = 0.0;
  b.backpressure_ = 0.0;
  uint64_t before = b.both_wait_grants_, turns = b.rec_turns_;
  for (int i = 0; i < 200; i++) {
    b.push_rec(b.random_record_other());
    b.push_unx(b.random_uncross_op());
  }
  b.drain();
  uint64_t both = b.both_wait_grants_ - before, rec = b.rec_turns_ - turns;
  std::printf("  %llu grants with both waiting, %llu to records\n", (unsigned long long)both,
              (unsigned long long)rec);
  if (both < 100 || rec * 4 + 3 < both) b.error("arbiter share not exercised or not met");
  b.end("arbiter_one_in_four");
}

static void test_arbiter_light(Bench& b) {
  b.begin("arbiter_light_ops");
  fresh(b);
  b.gap_prob_ = 0.0;
  b.backpressure_ = 0.0;
  uint64_t before = b.light_wait_grants_, turns = b.light_rec_turns_;
  for (int i = 0; i < 200; i++) {
    b.push_rec(b.random_record_other());
    Op op = b.random_uncross_op();
    op.code = (i & 1) ? OP_FENCE : OP_DONE;
    b.push_unx(op);
  }
  b.drain();
  uint64_t both = b.light_wait_grants_ - before, rec = b.light_rec_turns_ - turns;
  std::printf("  %llu grants with records and fence or done ops waiting, %llu to records\n",
              (unsigned long long)both, (unsigned long long)rec);
  if (both < 100 || rec * 32 + 31 < both * 31 || (both - rec) * 32 + 31 < both)
    b.error("arbiter share not exercised or not met");
  b.end("arbiter_light_ops");
}

// Records with gaps against a stream of fence and done ops: a light op granted
// while no record waits opens a burst, which a record then waits behind
static void test_arbiter_burst(Bench& b) {
  b.begin("arbiter_light_burst");
  fresh(b);
  b.gap_prob_ = 0.6;
  b.backpressure_ = 0.0;
  uint64_t before = b.burst_grants_;
  b.max_rec_waited_ = 0;
  for (int i = 0; i < 300; i++) {
    b.push_rec(b.random_record_other());
    Op op = b.random_uncross_op();
    op.code = (i & 1) ? OP_FENCE : OP_DONE;
    b.push_unx(op);
    b.push_unx(op);
  }
  b.drain();
  uint64_t burst = b.burst_grants_ - before;
  std::printf("  %llu light grants inside bursts ahead of a waiting record, longest wait %d grants\n",
              (unsigned long long)burst, b.max_rec_waited_);
  if (burst < 20 || b.max_rec_waited_ < 2) b.error("light bursts not exercised");
  b.end("arbiter_light_burst");
}

// Records with gaps against a stream of fence and done ops while phase control flags a
// reached end in stretches: inside a stretch no burst runs, so a waiting record goes at
// the next grant unless a light op is owed its turn, and bursts resume between stretches
static void test_arbiter_end_waiting(Bench& b) {
  b.begin("arbiter_end_waiting");
  fresh(b);
  b.gap_prob_ = 0.6;
  b.backpressure_ = 0.0;
  uint64_t rec = b.end_rec_grants_, light = b.end_light_grants_, any = b.end_light_any_;
  uint64_t bursts = b.burst_grants_, held = b.end_light_held_;
  b.record_next_prob_ = 0.3;
  for (int i = 0; i < 300; i++) {
    b.push_rec(b.random_record_other());
    Op op = b.random_uncross_op();
    op.code = (i & 1) ? OP_FENCE : OP_DONE;
    b.push_unx(op);
    b.push_unx(op);
  }
  std::uniform_int_distribution<int> span(1, 40);
  while (!b.idle()) {
    b.end_waiting_ = !b.end_waiting_;
    for (int k = span(b.rng_); k > 0 && !b.idle(); k--) b.step();
  }
  b.end_waiting_ = false;
  b.record_next_prob_ = 0.0;
  b.drain();
  held = b.end_light_held_ - held;
  rec = b.end_rec_grants_ - rec;
  light = b.end_light_grants_ - light;
  any = b.end_light_any_ - any;
  bursts = b.burst_grants_ - bursts;
  std::printf("  flagged end: %llu record grants and %llu owed light grants with both waiting, "
              "%llu light grants in all, %llu cycles a light op was held for a record op to come; "
              "%llu light grants in bursts between\n",
              (unsigned long long)rec, (unsigned long long)light, (unsigned long long)any,
              (unsigned long long)held, (unsigned long long)bursts);
  if (rec < 50 || any < 50 || held < 20 || bursts < 20) b.error("flagged ends not exercised");
  b.end("arbiter_end_waiting");
}

// An uncross is due for a stretch of cycles while records and uncross ops stream:
// records wait, and get one grant after seven uncross grants in a row
static void test_arbiter_due(Bench& b) {
  b.begin("arbiter_uncross_due");
  fresh(b);
  b.gap_prob_ = 0.0;
  b.backpressure_ = 0.0;
  uint64_t unx = b.hold_unx_grants_, rec = b.hold_rec_grants_, waits = b.hold_rec_waits_;
  for (int round = 0; round < 6; round++) {
    for (int i = 0; i < 60; i++) {
      b.push_rec(b.random_record_other());
      Op op = b.random_uncross_op();
      if (round & 1) op.code = (i & 1) ? OP_FENCE : OP_DONE;
      b.push_unx(op);
    }
    b.due_ = true;
    for (int k = 0; k < 250; k++) b.step();
    b.due_ = false;
    b.drain();
  }
  unx = b.hold_unx_grants_ - unx;
  rec = b.hold_rec_grants_ - rec;
  waits = b.hold_rec_waits_ - waits;
  std::printf("  while due: %llu uncross grants with a record waiting, %llu record grants, %llu cycles a record waited\n",
              (unsigned long long)unx, (unsigned long long)rec, (unsigned long long)waits);
  if (unx < 200 || waits < 500 || rec == 0 || rec * (BURST_LIMIT - 1) > unx)
    b.error("hold of records while an uncross is due not exercised or not met");
  b.check_book("after the due windows");
  b.end("arbiter_uncross_due");
}

// UNCROSS ops on their own input among records and bursts of light ops: each waits for
// at most one light grant, passes the records queued ahead of it, and records behind it
// wait for its notice
static void test_arbiter_uncross_record(Bench& b) {
  b.begin("arbiter_uncross_record");
  fresh(b);
  b.gap_prob_ = 0.5;
  b.backpressure_ = 0.0;
  uint64_t uncross = b.uncross_record_grants_, waits = b.hold_rec_waits_, bursts = b.burst_grants_;
  uint64_t passed = b.uncross_passed_, early = b.uncross_early_;
  for (int i = 0; i < 400; i++) {
    b.push_rec(b.random_record_other());
    if (i % 8 == 5) {
      Op u = b.random_uncross_op();
      u.code = OP_UNCROSS;
      b.push_end(u);
    }
    Op op = b.random_uncross_op();
    op.code = (i & 1) ? OP_FENCE : OP_DONE;
    b.push_unx(op);
    b.push_unx(op);
  }
  b.drain();
  uncross = b.uncross_record_grants_ - uncross;
  waits = b.hold_rec_waits_ - waits;
  bursts = b.burst_grants_ - bursts;
  passed = b.uncross_passed_ - passed;
  early = b.uncross_early_ - early;
  std::printf("  %llu UNCROSS ops, %llu granted past a waiting record, %llu notices ahead of earlier ops, "
              "%llu cycles a record waited for a notice, %llu light grants in bursts\n",
              (unsigned long long)uncross, (unsigned long long)passed, (unsigned long long)early,
              (unsigned long long)waits, (unsigned long long)bursts);
  if (uncross != 50 || passed < 10 || waits < 100 || bursts < 20) b.error("UNCROSS ops not exercised");
  b.check_book("after UNCROSS record ops");
  b.end("arbiter_uncross_record");
}

// While an uncross is due, seven light grants in a row owe the waiting records a
// grant. Lane UNCROSS ops then arrive and keep coming until a waiting light op is
// owed its turn, and that light op must go next, never a record.
static void test_arbiter_lane_streak(Bench& b) {
  b.begin("arbiter_lane_after_streak");
  fresh(b);
  b.gap_prob_ = 0.0;
  b.backpressure_ = 0.0;
  b.rec_gap_ = b.unx_gap_ = b.end_gap_ = 0;
  for (int i = 0; i < 40; i++) b.push_rec(b.random_record_other());
  for (int i = 0; i < 8; i++) {
    Op op = b.random_uncross_op();
    op.code = (i & 1) ? OP_FENCE : OP_DONE;
    b.push_unx(op);
  }
  b.due_ = true;

  // Run the light grants up to the streak bound
  uint64_t streak = b.hold_unx_grants_;
  for (int k = 0; k < 400 && b.hold_unx_grants_ - streak < BURST_LIMIT - 1; k++) b.step();
  if (b.hold_unx_grants_ - streak != BURST_LIMIT - 1) b.error("streak of light grants not reached");

  // Offer lane ops until the last light op goes
  for (int i = 0; i < 40; i++) {
    Op u = b.random_uncross_op();
    u.code = OP_UNCROSS;
    b.push_end(u);
  }
  uint64_t lanes = b.uncross_record_grants_;
  uint64_t records = b.hold_rec_grants_;
  int lanes_before_light = -1;
  for (int k = 0; k < 2000 && !b.end_q_.empty(); k++) {
    b.step();
    if (lanes_before_light < 0 && b.unx_q_.empty()) lanes_before_light = int(b.uncross_record_grants_ - lanes);
  }
  std::printf("  %d lane grants ahead of the owed light op, %llu record grants meanwhile\n", lanes_before_light,
              (unsigned long long)(b.hold_rec_grants_ - records));
  if (lanes_before_light < RUN_LIMIT) b.error("light op not owed its turn behind the lane");
  b.due_ = false;
  b.drain();
  b.check_book("after the lane and streak case");
  b.end("arbiter_lane_after_streak");
}

// A light op waits behind a full-rate stream of adds until it is owed its turn. A
// lane UNCROSS op offered in that cycle, with the order store queue full, goes first,
// and the light op takes the grant after it.
static void test_arbiter_lane_owed(Bench& b) {
  b.begin("arbiter_lane_when_owed");
  fresh(b);
  b.gap_prob_ = 0.0;
  b.backpressure_ = 0.0;
  b.rec_gap_ = b.unx_gap_ = b.end_gap_ = 0;
  for (int i = 0; i < 60; i++) b.push_rec(b.random_add());
  b.step();
  Op light = b.random_uncross_op();
  light.code = OP_FENCE;
  b.push_unx(light);

  // Run record grants until the light op is owed its turn
  for (int k = 0; k < 2000 && b.run_ < RUN_LIMIT; k++) b.step();
  if (b.run_ != RUN_LIMIT || b.unx_q_.empty()) b.error("light op not owed its turn");

  // Offer the lane in the first cycle of the owed turn
  Op u = b.random_uncross_op();
  u.code = OP_UNCROSS;
  b.push_end(u);
  bool lane_first = false;
  int cycles = 0;
  for (; cycles < 200 && !(b.end_q_.empty() && b.unx_q_.empty()); cycles++) {
    b.step();
    if (b.end_q_.empty() && !b.unx_q_.empty()) lane_first = true;
  }
  std::printf("  lane %s the owed light op, both granted in %d cycles\n", lane_first ? "ahead of" : "behind",
              cycles);
  if (!lane_first) b.error("lane UNCROSS op waited for the owed light op");
  b.drain();
  b.check_book("after the owed light op");
  b.end("arbiter_lane_when_owed");
}

// UNCROSS ops among a steady stream of adds and cancels: each passes the queued ops of
// other instruments in the order store, and its notice comes ahead of theirs, but never
// ahead of an op of its own instrument
static void test_uncross_passes_store(Bench& b) {
  b.begin("uncross_passes_store");
  fresh(b);
  b.gap_prob_ = 0.0;
  b.backpressure_ = 0.0;
  uint64_t uncross = b.uncross_record_grants_, early = b.uncross_early_;
  int sent = 0;
  for (int i = 0; i < 6000; i++) {
    if (b.rec_q_.size() < 4) b.push_rec((b.rng_() & 1) ? b.random_cancel() : b.random_add());
    if (i % 50 == 25) {
      Op u = b.random_uncross_op();
      u.code = OP_UNCROSS;
      b.push_end(u);
      sent++;
    }
    b.step();
  }
  b.drain();
  uncross = b.uncross_record_grants_ - uncross;
  early = b.uncross_early_ - early;
  std::printf("  %llu UNCROSS ops, %llu notices ahead of earlier ops\n", (unsigned long long)uncross,
              (unsigned long long)early);
  if (int(uncross) != sent || early < uint64_t(sent) / 2) b.error("UNCROSS ops did not pass the order store queue");
  b.check_book("after UNCROSS ops among adds and cancels");
  b.end("uncross_passes_store");
}

static void test_reset(Bench& b) {
  b.begin("reset_mid_traffic");
  fresh(b);
  // Start traffic, then pull reset while ops and messages are in flight
  for (int i = 0; i < 300; i++) {
    if (b.rec_q_.empty()) b.push_rec(b.random_add());
    if (b.unx_q_.empty() && (i % 5 == 0)) b.push_unx(b.random_uncross_op());
    b.step();
  }
  b.reset(3);
  // Hold an op valid from the first cycle after reset
  b.push_rec(b.add(1, 0, 0, PLACE_IN_BAND, 1024, 42, 1, 0xBEEF));
  b.gap_prob_ = 0.0;
  uint64_t start = b.cycle_;
  b.wait_init();
  std::printf("  init took %llu cycles\n", (unsigned long long)(b.cycle_ - start));
  b.drain();
  b.traffic(400, 0.1, 0.3);
  b.check_book("after reset");
  b.end("reset_mid_traffic");
}

// Average cycles per op over a block of records, taken from grant times
static double block_rate(Bench& b, const std::vector<Op>& ops) {
  b.gap_prob_ = 0.0;
  b.backpressure_ = 0.0;
  size_t first = b.grant_cycles_.size();
  for (auto& op : ops) b.push_rec(op);
  b.drain();
  uint64_t t0 = b.grant_cycles_[first], t1 = b.grant_cycles_.back();
  return double(t1 - t0) / double(ops.size() - 1);
}

static void test_rate_add_cancel(Bench& b) {
  b.begin("rate_add_cancel");
  fresh(b);
  const int target = GEOM.orders * 3 / 4;
  const int block = 100;
  uint64_t k = 0x600000;
  std::vector<Op> fill;
  while (int(fill.size()) < target + block / 2) fill.push_back(b.random_add(16, 2));
  for (auto& op : fill) op.coid = k++;
  block_rate(b, fill);
  std::printf("  store holds %d of %d orders\n", b.model_.orders_live(), GEOM.orders);
  double add_sum = 0, cancel_sum = 0, mix_sum = 0, modify_sum = 0, all_sum = 0;
  int rounds = 4;
  for (int r = 0; r < rounds; r++) {
    std::vector<Op> cancels;
    auto it = b.model_.orders().begin();
    for (int i = 0; i < block; i++, ++it) cancels.push_back(b.cancel(it->second.instr, it->second.session, it->second.coid));
    double c = block_rate(b, cancels);
    std::vector<Op> adds;
    for (int i = 0; i < block; i++) {
      Op op = b.random_add(16, 2);
      op.coid = k++;
      adds.push_back(op);
    }
    double a = block_rate(b, adds);
    std::vector<Op> mix;
    auto jt = b.model_.orders().rbegin();
    for (int i = 0; i < block; i++) {
      if (b.rng_() & 1) {
        mix.push_back(b.cancel(jt->second.instr, jt->second.session, jt->second.coid));
        ++jt;
      } else {
        Op op = b.random_add(16, 2);
        op.coid = k++;
        mix.push_back(op);
      }
    }
    double m = block_rate(b, mix);
    // Modifies alone, half keeping their place and half moving
    std::vector<Op> mods;
    std::set<uint64_t> touched;
    auto pick_order = [&]() -> const Order& {
      for (;;) {
        auto it = b.model_.orders().begin();
        std::advance(it, long(b.rng_() % b.model_.orders().size()));
        if (touched.insert(it->first).second) return it->second;
      }
    };
    auto make_modify = [&](const Order& o, bool keep) {
      if (keep || o.otype == 1) return b.modify_keep(o, o.rem > 1 ? o.rem - 1 : o.rem, 0);
      int place = (b.uni(b.rng_) < 0.8 || o.cls == CLASS_IO) ? PLACE_IN_BAND : PLACE_THROUGH;
      return b.modify_to(o, place, 1020 + int(b.rng_() % 2), o.rem + 1, 0, int(b.rng_() % 3));
    };
    for (int i = 0; i < block; i++) mods.push_back(make_modify(pick_order(), i & 1));
    double d = block_rate(b, mods);
    // A third each of adds, cancels and modifies
    std::vector<Op> all;
    touched.clear();
    for (int i = 0; i < block; i++) {
      int kind = int(b.rng_() % 3);
      if (kind == 0) {
        Op op = b.random_add(16, 2);
        op.coid = k++;
        all.push_back(op);
      } else {
        const Order& o = pick_order();
        all.push_back(kind == 1 ? b.cancel(o.instr, o.session, o.coid) : make_modify(o, b.rng_() & 1));
      }
    }
    double w = block_rate(b, all);
    std::printf("  round %d: adds %.2f, cancels %.2f, mixed %.2f, modifies %.2f, with modifies %.2f cycles per op, store %d\n",
                r, a, c, m, d, w, b.model_.orders_live());
    add_sum += a;
    cancel_sum += c;
    mix_sum += m;
    modify_sum += d;
    all_sum += w;
  }
  double add_avg = add_sum / rounds, cancel_avg = cancel_sum / rounds;
  double mix_avg = mix_sum / rounds, modify_avg = modify_sum / rounds, all_avg = all_sum / rounds;
  std::printf("  adds average %.2f, cancels average %.2f, mixed %.2f cycles (target 6)\n",
              add_avg, cancel_avg, mix_avg);
  std::printf("  modifies average %.2f, a third each of adds, cancels and modifies %.2f cycles per record op (target 6)\n",
              modify_avg, all_avg);
  if (all_avg > 6.0) b.error("records with modifies average %.2f cycles, above 6", all_avg);
  if (mix_avg > 6.0) b.error("mixed adds and cancels average %.2f cycles, above 6", mix_avg);
  if (add_avg > 6.0) b.error("adds average %.2f cycles, above 6", add_avg);
  if (cancel_avg > 6.0) b.error("cancels average %.2f cycles, above 6", cancel_avg);
  b.check_book("after rate run");
  b.end("rate_add_cancel");
}

static void test_rate_fill(Bench& b) {
  b.begin("rate_fill");
  fresh(b);
  b.backpressure_ = 0.0;
  uint64_t k = 0x700000;
  for (int i = 0; i < 240; i++) b.push_rec(b.add(9, i & 1, 0, PLACE_IN_BAND, 1000 + (i / 2) % 2, 50 + i, i % 16, k++));
  b.drain();
  b.check_book("before fills");
  // Both sides interleaved, in rank order, as the two walkers would issue them
  std::vector<Op> ops;
  for (int s = 0; s < 2; s++) {
    std::vector<Op> side_ops;
    int level = 0;
    for (auto& [key, q] : b.model_.levels()) {
      if (std::get<1>(key) != s) continue;
      // The first level fills completely, the second up to a partly filled order
      size_t n = level++ == 0 ? q.size() : q.size() / 2 + 1;
      for (size_t i = 0; i < n; i++) {
        Order& o = b.model_.orders().at(q[i]);
        Op op;
        op.code = OP_FILL;
        op.instr = o.instr;
        op.side = s;
        op.handle = o.handle;
        op.price = 987654321;
        op.fill_qty = (i + 1 == n && level == 2) ? o.rem / 2 : o.rem;
        side_ops.push_back(op);
      }
    }
    if (s == 0) ops = side_ops;
    else {
      std::vector<Op> merged;
      for (size_t i = 0; i < std::max(ops.size(), side_ops.size()); i++) {
        if (i < ops.size()) merged.push_back(ops[i]);
        if (i < side_ops.size()) merged.push_back(side_ops[i]);
      }
      ops = merged;
    }
  }
  b.gap_prob_ = 0.0;
  size_t first = b.grant_cycles_.size();
  for (auto& op : ops) b.push_unx(op);
  b.drain();
  double rate = double(b.grant_cycles_.back() - b.grant_cycles_[first]) / double(ops.size() - 1);
  std::printf("  %zu fills at %.2f cycles per fill (target 2)\n", ops.size(), rate);
  if (rate > 2.0) b.error("fills average %.2f cycles, above 2", rate);
  b.check_book("after fills");
  b.end("rate_fill");
}

// Every order alone on its level, each fill preceded by a walker's read of its level
static void test_rate_fill_sparse(Bench& b) {
  b.begin("rate_fill_sparse");
  fresh(b);
  b.backpressure_ = 0.0;
  uint64_t k = 0x800000;
  int per_side = GEOM.levels / 2;
  for (int i = 0; i < per_side; i++) {
    b.push_rec(b.add(9, 0, 0, PLACE_IN_BAND, 1000 - i, 70 + i, i % 16, k++));
    b.push_rec(b.add(9, 1, 0, PLACE_IN_BAND, 1001 + i, 90 + i, i % 16, k++));
  }
  b.drain();
  b.check_book("sparse book");
  // Best prices first on each side, the two sides interleaved
  std::vector<std::pair<Op, std::tuple<int, int, int>>> plan;
  for (int i = 0; i < per_side; i++) {
    for (int s = 0; s < 2; s++) {
      int tick = s ? 1001 + i : 1000 - i;
      const auto& q = b.model_.levels().at({9, s, tick, 0});
      Order& o = b.model_.orders().at(q.front());
      Op op;
      op.code = OP_FILL;
      op.instr = 9;
      op.side = s;
      op.handle = o.handle;
      op.price = 31415;
      op.fill_qty = o.rem;
      plan.push_back({op, {9, s, tick}});
    }
  }
  b.gap_prob_ = 0.0;
  size_t first = b.grant_cycles_.size();
  // The walkers stay a few levels ahead of the fills that have committed
  const size_t lookahead = 4;
  size_t walked = 0, pushed = 0;
  uint64_t start = b.cycle_, reports = b.messages_;
  while (pushed < plan.size() || !b.idle()) {
    size_t done = size_t(b.messages_ - reports);
    while (walked < plan.size() && walked < done + lookahead) b.walk_q_.push_back(plan[walked++].second);
    // A fill goes out once its level has been read
    while (pushed < walked && b.walk_q_.size() + pushed < walked) b.push_unx(plan[pushed++].first);
    b.step();
    if (b.cycle_ - start > WATCHDOG_CYCLES) {
      b.error("watchdog: sparse fills did not finish");
      break;
    }
  }
  b.drain();
  // Sustained rate, leaving out the first and last walks of each side
  const size_t edge = 8;
  double overall = double(b.grant_cycles_.back() - b.grant_cycles_[first]) / double(plan.size() - 1);
  double rate = double(b.grant_cycles_[first + plan.size() - 1 - edge] - b.grant_cycles_[first + edge]) /
                double(plan.size() - 1 - 2 * edge);
  std::printf("  %zu fills, every order alone on its level: %.2f cycles per fill sustained, %.2f overall (target 2)\n",
              plan.size(), rate, overall);
  if (rate > 2.0) b.error("sparse fills sustain %.2f cycles, above 2", rate);
  b.check_book("after sparse fills");
  b.end("rate_fill_sparse");
}


// ------------------------------------------------------- order classes

// Push one export op per order, expiring CO and IO orders
static int expire_queue(Bench& b, const std::deque<uint64_t>& ids) {
  int expired = 0;
  for (auto id : ids) {
    Order& o = b.model_.orders().at(id);
    Op op;
    op.code = OP_EXPORT;
    op.instr = o.instr;
    op.side = o.side;
    op.handle = o.handle;
    if (o.cls != CLASS_REGULAR) {
      op.flags = EXPORT_EXPIRE;
      expired++;
    } else if (o.disp != 0 && o.disp < o.rem) {
      op.flags = EXPORT_FIRST;
      b.push_unx(op);
      op.flags = 0;
    }
    b.push_unx(op);
  }
  return expired;
}

// Regular, CO and IO orders share ticks on both sides; IO orders rest at levels of
// their own, and a level that empties beside the other class's level keeps its price level
static void test_io_levels(Bench& b) {
  b.begin("io_levels_beside_regular");
  fresh(b);
  uint64_t k = 0x810000;
  const int instr = 3;
  for (int round = 0; round < 3; round++) {
    for (int side = 0; side < 2; side++) {
      for (int tick = 1020; tick < 1024; tick++) {
        int cls = (round + tick + side) % 3;
        b.push_rec(b.add(instr, side, 0, PLACE_IN_BAND, tick, 100 + tick + round, round + 4 * side, k++, cls));
      }
    }
  }
  // A tick with IO levels alone, and IO orders of another instrument
  for (int side = 0; side < 2; side++) {
    b.push_rec(b.add(instr, side, 0, PLACE_IN_BAND, 1030, 40, 9, k++, CLASS_IO));
    b.push_rec(b.add(instr + 1, side, 0, PLACE_IN_BAND, 1020, 50, 9, k++, CLASS_IO));
  }
  b.drain();
  b.check_book("regular, CO and IO orders at shared ticks");
  int shared = 0;
  for (auto& [key, q] : b.model_.levels()) {
    if (std::get<3>(key) == 1 && b.model_.levels().count({std::get<0>(key), std::get<1>(key), std::get<2>(key), 0}))
      shared++;
  }
  std::printf("  %d IO levels beside a regular level, %d price levels for %zu levels\n", shared,
              b.model_.levels_live(), b.model_.levels().size());
  if (shared < 4) b.error("too few IO levels beside regular ones");

  // Cancel every regular and CO order of two ticks, so IO levels stay alone there
  std::vector<std::pair<int, uint64_t>> gone;
  for (auto& [id, o] : b.model_.orders()) {
    if (o.instr == instr && (o.tick == 1021 || o.tick == 1022) && o.cls != CLASS_IO) gone.push_back({o.session, o.coid});
  }
  for (auto& [session, coid] : gone) b.push_rec(b.cancel(instr, session, coid));
  b.drain();
  b.check_book("regular levels emptied beside IO levels");

  // Move IO orders onto ticks with and without a regular level, and lower one in place
  std::vector<Order> io_orders;
  for (auto& [id, o] : b.model_.orders()) {
    if (o.instr == instr && o.cls == CLASS_IO) io_orders.push_back(o);
  }
  int moves = 0;
  for (auto& o : io_orders) {
    int tick = 1020 + (moves % 5);
    if (moves % 4 == 3) b.push_rec(b.modify_keep(o, o.rem > 1 ? o.rem - 1 : o.rem, 0));
    else b.push_rec(b.modify_to(o, PLACE_IN_BAND, tick, o.rem + 10, 0));
    moves++;
  }
  b.drain();
  b.check_book("IO orders moved between ticks");

  // Fill a side in rank order, walker sibling flags set as at commit
  std::vector<std::deque<uint64_t>> fills;
  for (auto& [key, q] : b.model_.levels()) {
    if (std::get<0>(key) == instr && std::get<1>(key) == 0) fills.push_back(q);
  }
  for (auto& q : fills) b.fill_queue(q, OP_FILL, 0.2, 4242);
  b.drain();
  b.check_book("buy side filled");

  // Expire CO and IO orders and export the rest of both instruments
  int expired = 0;
  for (int i = instr; i <= instr + 1; i++) {
    for (int s = 0; s < 2; s++) {
      for (int kind = 1; kind <= 3; kind++) expired += expire_queue(b, b.model_.special(i, s, kind));
      std::vector<std::deque<uint64_t>> levels;
      for (auto& [key, q] : b.model_.levels()) {
        if (std::get<0>(key) == i && std::get<1>(key) == s) levels.push_back(q);
      }
      for (auto& q : levels) expired += expire_queue(b, q);
    }
  }
  b.drain();
  std::printf("  %d orders expired\n", expired);
  if (expired == 0) b.error("no order expired");
  b.check_book("after expiry and export");
  if (b.model_.orders_live() != 0) b.error("orders left after the export");
  b.end("io_levels_beside_regular");
}

// NUM_LEVELS counts price levels: each of them takes a regular and an IO level
static void test_price_levels(Bench& b) {
  b.begin("price_level_limit");
  fresh(b);
  uint64_t k = 0x820000;
  std::vector<std::pair<int, uint64_t>> regular, io;
  for (int i = 0; i < GEOM.levels; i++) {
    int instr = i % 16, side = (i / 16) & 1, tick = 900 + i / 32;
    uint64_t rk = k++, ik = k++;
    bool io_first = (i % 3) == 0;
    if (io_first) b.push_rec(b.add(instr, side, 0, PLACE_IN_BAND, tick, 10, 1, ik, CLASS_IO));
    b.push_rec(b.add(instr, side, 0, PLACE_IN_BAND, tick, 10, 1, rk, i % 5 == 0 ? CLASS_CO : CLASS_REGULAR));
    if (!io_first) b.push_rec(b.add(instr, side, 0, PLACE_IN_BAND, tick, 10, 1, ik, CLASS_IO));
    regular.push_back({instr, rk});
    io.push_back({instr, ik});
  }
  b.drain();
  int accepted = 0;
  for (auto& r : regular) accepted += b.model_.find_key(1, r.second) != nullptr;
  for (auto& r : io) accepted += b.model_.find_key(1, r.second) != nullptr;
  std::printf("  %d of %d orders accepted on %d price levels, %zu levels\n", accepted, 2 * GEOM.levels,
              b.model_.levels_live(), b.model_.levels().size());
  if (accepted != 2 * GEOM.levels || b.model_.levels_live() != GEOM.levels)
    b.error("the limit's price levels with two levels each were not all accepted");
  b.check_book("every price level with a regular and an IO level");

  // A new price level of either class is refused, a second order of a live one is not
  uint64_t r1 = k++, r2 = k++, r3 = k++;
  b.push_rec(b.add(0, 0, 0, PLACE_IN_BAND, 950, 10, 2, r1));
  b.push_rec(b.add(0, 1, 0, PLACE_IN_BAND, 951, 10, 2, r2, CLASS_IO));
  b.push_rec(b.add(0, 0, 0, PLACE_IN_BAND, 900, 10, 2, r3, CLASS_IO));
  b.drain();
  if (b.model_.find_key(2, r1) || b.model_.find_key(2, r2) || !b.model_.find_key(2, r3))
    b.error("new price levels not refused at the limit");

  // At the limit, an IO level is created again beside the regular level it had left
  b.push_rec(b.cancel(io[7].first, 1, io[7].second));
  b.drain();
  uint64_t r5 = k++;
  b.push_rec(b.add(io[7].first, (7 / 16) & 1, 0, PLACE_IN_BAND, 900 + 7 / 32, 12, 2, r5, CLASS_IO));
  b.drain();
  if (!b.model_.find_key(2, r5)) b.error("IO level beside a regular one refused at the limit");

  // A price level whose regular level leaves stays live while its IO level rests
  b.push_rec(b.cancel(regular[0].first, 1, regular[0].second));
  b.push_rec(b.add(0, 0, 0, PLACE_IN_BAND, 952, 10, 2, k++));
  b.drain();
  if (b.model_.levels_live() != GEOM.levels) b.error("price level count moved with one class left");
  b.push_rec(b.cancel(io[0].first, 1, io[0].second));
  b.push_rec(b.cancel(0, 2, r3));
  uint64_t r4 = k++;
  b.push_rec(b.add(0, 0, 0, PLACE_IN_BAND, 953, 10, 2, r4, CLASS_IO));
  b.drain();
  if (!b.model_.find_key(2, r4)) b.error("new price level refused after one left");
  b.check_book("price level limit");

  // Fills empty the regular level and then the IO level of each price, as walkers do
  for (int s = 0; s < 2; s++) {
    for (int io_pass = 0; io_pass < 2; io_pass++) {
      for (auto& [key, q] : b.model_.levels()) {
        if (std::get<0>(key) == 5 && std::get<1>(key) == s && std::get<3>(key) == io_pass)
          b.fill_queue(q, OP_FILL, 0.0, 1111);
      }
      b.drain();
    }
  }
  b.check_book("fills beside the other class's level");
  b.end("price_level_limit");
}

// A modify keeps the class: another class is refused with code 17
static void test_modify_class(Bench& b) {
  b.begin("modify_class");
  fresh(b);
  uint64_t k = 0x830000;
  for (int cls = 0; cls < 3; cls++) {
    for (int i = 0; i < 4; i++) b.push_rec(b.add(2, i & 1, 0, PLACE_IN_BAND, 1020 + i, 100, 3, k++, cls));
  }
  b.push_rec(b.add(2, 0, 1, PLACE_MARKET, 0, 80, 3, k++, CLASS_CO));
  b.drain();
  std::vector<Order> orders;
  for (auto& [id, o] : b.model_.orders()) orders.push_back(o);
  int changed = 0;
  for (auto& o : orders) {
    for (int other = 0; other < 3; other++) {
      if (other == o.cls) continue;
      Op op = b.modify_to(o, PLACE_IN_BAND, 1021, o.rem + 5, 0);
      op.order_class = other;
      b.push_rec(op);
      changed++;
    }
    b.push_rec(b.modify_keep(o, o.rem - 1, 0));
    if (o.otype == 0) b.push_rec(b.modify_to(o, PLACE_IN_BAND, 1023, o.rem + 7, 0));
  }
  b.drain();
  b.check_book("after modifies that keep or change the class");
  for (auto& o : orders) {
    const Order* now = b.model_.find_key(o.session, o.coid);
    if (!now || now->cls != o.cls) b.error("order %llx lost its class", (unsigned long long)o.coid);
  }
  std::printf("  %d modifies refused for their class\n", changed);
  b.end("modify_class");
}

// Every state message carries its op's auction kind in byte 24
static void test_state_kind(Bench& b) {
  b.begin("state_kind");
  fresh(b);
  for (int i = 0; i < 24; i++) {
    Op st;
    st.code = OP_STATE;
    st.instr = i % 16;
    st.phase = 1 + i % 5;
    st.flags = i;
    st.aux = 0x1000 + uint64_t(i);
    st.auction_kind = i % 3;
    b.push_rec(st);
  }
  b.drain();
  b.end("state_kind");
}

int main(int argc, char** argv) {
  const uint64_t seed = bw_tb::Seed(argc, argv);
  Verilated::commandArgs(argc, argv);
  bw_tb::Banner("bw_eng testbench", seed);
  Bench b(seed);
#if VM_TRACE
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+trace=", 0) == 0) {
      Verilated::traceEverOn(true);
      b.trace_ = new VerilatedVcdC;
      b.top_->trace(b.trace_, 99);
      b.trace_->open("eng.vcd");
      b.trace_from_ = std::stoull(a.substr(7));
    }
  }
#endif
  const std::vector<std::function<void(Bench&)>> tests = {
      test_basic,        test_random,     test_contention,      test_store_full,      test_id_table_full,
      test_level_table_full, test_reject_unchanged, test_dr13, test_dr07,
      test_dr03,         test_purge,      test_arbiter,         test_arbiter_light, test_arbiter_burst,
      test_arbiter_end_waiting, test_arbiter_due,  test_arbiter_uncross_record, test_arbiter_lane_streak,
      test_arbiter_lane_owed, test_uncross_passes_store, test_reset,
      test_modify_basic, test_modify_random, test_idle_write_back, test_modify_level_full, test_modify_walker,
      test_export,       test_indicative,  test_io_levels,       test_price_levels,  test_modify_class,
      test_state_kind,
      test_rate_add_cancel, test_rate_fill, test_rate_fill_sparse};
  for (auto& t : tests) {
    try {
      t(b);
    } catch (const std::exception& e) {
      b.error("exception: %s", e.what());
      b.end("(aborted)");
    }
  }
  std::printf("%llu messages and %llu notices checked in %llu cycles\n",
              (unsigned long long)b.messages_, (unsigned long long)b.notices_,
              (unsigned long long)b.cycle_);
  b.top_->final();
  return b.tally_.Finish(b.ctx_.get());
}
