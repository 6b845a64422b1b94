// Phase control reference model

#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "ctl_fields.h"

struct Token {
  bool is_cmd = false;
  int cmd = 0;
  int cmd_res = RES_OK;
  int kind = K_ADD;
  int reason = 0;
  int channel = 0;
  int session = 0;
  uint32_t seq = 0;
  int instr = 0;
  int side = 0;
  int otype = 0;
  uint64_t coid = 0;
  uint64_t price = 0;
  uint32_t qty = 0;
  uint32_t disp = 0;
  uint64_t stamp = 0;
  int place = 0;
  int tick = 0;
  int instr_raw = 0;
  int kind_raw = 0;
  int side_raw = 0;
  int otype_raw = 0;
  int order_class = CLASS_REGULAR;

  bool is_record() const { return !is_cmd; }
  bool book_kind() const { return kind == K_ADD || kind == K_CANCEL || kind == K_MODIFY; }
  bool instrument_bound() const { return is_cmd || (reason == 0 && book_kind()); }

  Bits<tok::WORDS> pack() const {
    Bits<tok::WORDS> b;
    b.set(tok::KIND, kind);
    b.set(tok::REASON, reason);
    b.set(tok::CHANNEL, channel);
    b.set(tok::SESSION, session);
    b.set(tok::SEQ, seq);
    b.set(tok::INSTR, instr);
    b.set(tok::SIDE, side);
    b.set(tok::OTYPE, otype);
    b.set(tok::COID, coid);
    b.set(tok::PRICE, price);
    b.set(tok::QTY, qty);
    b.set(tok::DISP, disp);
    b.set(tok::STAMP, stamp);
    b.set(tok::PLACE, place);
    b.set(tok::TICK, tick);
    b.set(tok::IS_CMD, is_cmd);
    b.set(tok::CMD, cmd);
    b.set(tok::CMD_RES, cmd_res);
    b.set(tok::INSTR_RAW, instr_raw);
    b.set(tok::KIND_RAW, kind_raw);
    b.set(tok::SIDE_RAW, side_raw);
    b.set(tok::OTYPE_RAW, otype_raw);
    b.set(tok::CLASS, order_class);
    return b;
  }
};

// Staged configuration, as the register file would drive it
struct Config {
  uint64_t ref_price = 100'00000000ull;
  int collar_lo = 1000;
  int collar_hi = 1048;
  int ext_step = 16;
  int ext_max = 2;
  uint64_t ext_duration = 400;
  uint64_t end = 0;
  uint64_t random_window = 0;
  uint32_t random_seed = 0;
  uint32_t ind_interval = 0;
  int auction_kind = AUCTION_OPENING;
};

// One step of the random end LFSR
inline uint32_t lfsr_step(uint32_t v) { return (v >> 1) ^ ((v & 1u) ? 0x80200003u : 0u); }

inline uint64_t draw_offset(uint32_t lfsr, uint64_t window) {
  return (uint64_t)(((unsigned __int128)lfsr * window) >> 32);
}

// Ops as the specification defines them
inline OpBits record_op(const Token& t, int code, int reason) {
  OpBits o;
  o.set(op::CODE, code);
  o.set(op::INSTR, t.instr);
  o.set(op::SESSION, t.session);
  o.set(op::SIDE, t.side);
  o.set(op::OTYPE, t.otype);
  o.set(op::PLACE, t.place);
  o.set(op::TICK, t.tick);
  o.set(op::SEQ, t.seq);
  o.set(op::COID, t.coid);
  o.set(op::PRICE, t.price);
  o.set(op::QTY, t.qty);
  o.set(op::DISP, t.disp);
  o.set(op::CHANNEL, t.channel);
  o.set(op::KIND, t.kind);
  if (code == OP_ADD || code == OP_MODIFY) o.set(op::CLASS, t.order_class);
  if (code == OP_REJECT) {
    o.set(op::REASON, reason);
    o.set(op::INSTR, t.instr_raw & 0x7f);
    o.set(op::SIDE, t.side_raw);
    o.set(op::OTYPE, t.otype_raw);
    uint64_t a = 0;
    a |= (uint64_t)(t.instr_raw & 0xffff) << aux::INSTR_RAW.lsb;
    a |= (uint64_t)(t.kind_raw & 0xff) << aux::KIND_RAW.lsb;
    o.set(op::AUX, a);
  }
  return o;
}

inline OpBits state_op(int instr, int phase, int count, uint64_t end_time, int auction_kind) {
  OpBits o;
  o.set(op::CODE, OP_STATE);
  o.set(op::INSTR, instr);
  o.set(op::PHASE, phase);
  o.set(op::FLAGS, count);
  o.set(op::AUX, end_time);
  o.set(op::AUCTION_KIND, auction_kind);
  return o;
}

// Class checks of an applied add or modify, in code order among themselves
inline int class_reason(const Token& t, int auction_kind) {
  if (t.order_class == CLASS_CO && auction_kind != AUCTION_CLOSING) return RSN_CO_AUCTION;
  if (t.order_class == CLASS_IO && auction_kind == AUCTION_VOLATILITY) return RSN_IO_AUCTION;
  if (t.order_class == CLASS_IO && t.place != PLACE_IN_BAND) return RSN_IO_PLACE;
  return 0;
}

struct Instrument {
  int phase = PH_CLOSED;
  uint64_t end = 0;
  int count = 0;
  int collar_lo = 0;
  int collar_hi = 0;
  bool configured = false;
  int cfg_collar_lo = 0;
  int cfg_collar_hi = 0;
  int ext_step = 0;
  int ext_max = 0;
  uint64_t ext_duration = 0;
  uint64_t ref_price = 0;
  uint64_t window = 0;
  uint32_t lfsr = 1;
  bool undrawn = false;
  int draws = 0;
  uint64_t scheduled_end = 0;
  uint32_t ind_interval = 0;
  int ind_configs = 0;
  int auction_kind = AUCTION_OPENING;
  int class_rejects = 0;
  std::deque<Token> list;
  std::deque<OpBits> expect;
  std::deque<int> expect_done;
  bool cmd_busy = false;
  uint64_t fired_at_cycle = 0;

  // A command that met a time-fired end and whose order the design decides
  bool racing = false;
  Token race_cmd;
  bool fire_unseen = false;
  bool unseen_draw = false;
  int prev_phase = PH_CLOSED;
  uint64_t prev_end = 0;
  uint32_t prev_lfsr = 1;
};

struct Model {
  int num_instruments;
  int hold_depth;
  std::vector<Instrument> inst;
  std::deque<OpBits> expect_global;
  int held = 0;
  int high = 0;
  int overflows = 0;
  uint64_t cycle = 0;
  uint64_t tod = 0;
  uint64_t race_window = 0;
  int races_before = 0;
  int races_after = 0;
  int cmd_before = 0;
  int cmd_after = 0;

  Model(int n, int depth) : num_instruments(n), hold_depth(depth), inst(n) {}

  void reset() {
    inst.assign(num_instruments, Instrument());
    expect_global.clear();
    held = 0;
    high = 0;
    overflows = 0;
    race_window = 0;
    races_before = 0;
    races_after = 0;
    cmd_before = 0;
    cmd_after = 0;
  }

  OpBits uncross_op(int i) const {
    const Instrument& s = inst[i];
    OpBits o;
    o.set(op::CODE, OP_UNCROSS);
    o.set(op::INSTR, i);
    o.set(op::PRICE, s.ref_price);
    uint64_t a = 0;
    a |= (uint64_t)s.collar_lo << aux::COLLAR_LO.lsb;
    a |= (uint64_t)s.collar_hi << aux::COLLAR_HI.lsb;
    a |= (uint64_t)s.count << aux::EXT_COUNT.lsb;
    a |= (uint64_t)s.ext_max << aux::EXT_MAX.lsb;
    a |= (uint64_t)s.ext_step << aux::EXT_STEP.lsb;
    o.set(op::AUX, a);
    return o;
  }

  bool live(int i) const { return inst[i].phase == PH_CALL || inst[i].phase == PH_EXT; }

  // Returns true when the uncross starts, false when a draw moved the end instead
  bool fire(int i) {
    Instrument& s = inst[i];
    if (s.undrawn) {
      s.undrawn = false;
      s.scheduled_end = s.end;
      s.end += draw_offset(s.lfsr, s.window);
      s.lfsr = lfsr_step(s.lfsr);
      s.draws++;
      s.expect.push_back(state_op(i, s.phase, s.count, s.end, s.auction_kind));
      return false;
    }
    s.expect.push_back(uncross_op(i));
    s.phase = PH_UNCROSS;
    s.fired_at_cycle = cycle;
    return true;
  }

  // An end reached by time; the design may still take a command of the instrument first
  void fire_by_time(int i) {
    Instrument& s = inst[i];
    s.prev_phase = s.phase;
    s.prev_end = s.end;
    s.prev_lfsr = s.lfsr;
    s.unseen_draw = !fire(i);
    s.fire_unseen = race_window > 0;
  }

  // Take back a fire that the design has not shown yet
  void unfire(int i) {
    Instrument& s = inst[i];
    s.expect.pop_back();
    s.phase = s.prev_phase;
    s.end = s.prev_end;
    s.lfsr = s.prev_lfsr;
    if (s.unseen_draw) {
      s.undrawn = true;
      s.draws--;
    }
    s.fire_unseen = false;
  }

  void hold(const Token& t) {
    Instrument& s = inst[t.instr];
    if (t.is_cmd) {
      s.list.push_back(t);
      return;
    }
    if (held >= hold_depth) {
      s.expect.push_back(record_op(t, OP_REJECT, RSN_HOLD_FULL));
      overflows++;
      return;
    }
    s.list.push_back(t);
    held++;
    if (held > high) high = held;
  }

  // Returns false when the record fired its end and must wait
  bool apply_record(const Token& t) {
    Instrument& s = inst[t.instr];
    if (!live(t.instr)) {
      s.expect.push_back(record_op(t, OP_REJECT, RSN_INSTR_STATE));
      return true;
    }
    while (t.stamp >= s.end) {
      if (fire(t.instr)) return false;
    }
    int reason = class_reason(t, s.auction_kind);
    if (reason) {
      s.expect.push_back(record_op(t, OP_REJECT, reason));
      s.class_rejects++;
      return true;
    }
    int code = t.kind == K_ADD ? OP_ADD : t.kind == K_CANCEL ? OP_CANCEL : OP_MODIFY;
    s.expect.push_back(record_op(t, code, 0));
    return true;
  }

  void apply_command(const Token& t, const Config& cfg) {
    Instrument& s = inst[t.instr];
    int result = RES_BAD_STATE;
    switch (t.cmd) {
      case CMD_CONFIGURE:
        if (s.phase == PH_CLOSED) {
          s.cfg_collar_lo = cfg.collar_lo;
          s.cfg_collar_hi = cfg.collar_hi;
          s.collar_lo = cfg.collar_lo;
          s.collar_hi = cfg.collar_hi;
          s.ext_step = cfg.ext_step;
          s.ext_max = cfg.ext_max;
          s.ext_duration = cfg.ext_duration;
          s.window = cfg.random_window;
          s.lfsr = cfg.random_seed ? cfg.random_seed : 1u;
          s.ind_interval = cfg.ind_interval;
          s.ind_configs++;
          s.configured = true;
          result = RES_OK;
        }
        break;
      case CMD_OPEN:
        if (s.phase == PH_CLOSED) {
          if (!s.configured || t.cmd_res != RES_OK) {
            result = RES_BAD_CONFIG;
          } else {
            s.ref_price = cfg.ref_price;
            s.collar_lo = s.cfg_collar_lo;
            s.collar_hi = s.cfg_collar_hi;
            s.end = cfg.end;
            s.undrawn = s.window != 0;
            s.count = 0;
            s.phase = PH_CALL;
            s.auction_kind = cfg.auction_kind;
            s.expect.push_back(state_op(t.instr, PH_CALL, 0, s.end, s.auction_kind));
            result = RES_OK;
          }
        } else if (s.phase == PH_HANDED) {
          s.end = cfg.end;
          s.undrawn = s.window != 0;
          s.count = 0;
          s.phase = PH_CALL;
          s.auction_kind = cfg.auction_kind;
          s.expect.push_back(state_op(t.instr, PH_CALL, 0, s.end, s.auction_kind));
          result = RES_OK;
        }
        break;
      case CMD_CLOSE:
        if (live(t.instr) || s.phase == PH_HANDED) {
          s.phase = PH_CLOSING;
          s.expect.push_back(state_op(t.instr, PH_CLOSING, s.count, 0, s.auction_kind));
          return;
        }
        break;
      default:
        break;
    }
    s.expect_done.push_back(result);
  }

  // A token reaching the phase check for the first time
  void arrive(const Token& t, const Config& cfg) {
    if (t.is_record() && t.reason != 0) {
      expect_global.push_back(record_op(t, OP_REJECT, t.reason));
      return;
    }
    if (t.is_record() && !t.book_kind() && t.kind != K_RESYNC) {
      expect_global.push_back(record_op(t, OP_REJECT, RSN_KIND));
      return;
    }
    if (t.is_record() && t.kind == K_RESYNC) {
      expect_global.push_back(record_op(t, OP_ACK, 0));
      return;
    }
    Instrument& s = inst[t.instr];
    if (t.is_cmd && race_window > 0 && s.list.empty() && !s.racing) {
      if (s.fire_unseen) unfire(t.instr);
      if (live(t.instr) && tod + race_window >= s.end) {
        s.racing = true;
        s.race_cmd = t;
        return;
      }
    }
    if (!t.is_cmd) s.fire_unseen = false;
    if (t.is_cmd && race_window > 0 && !s.racing) {
      // A command that finds the end passed counts as applied after it
      if (!s.list.empty() || !live(t.instr)) cmd_after++;
      else cmd_before++;
    }
    if (s.racing) {
      hold(t);
      return;
    }
    if (!s.list.empty() || s.phase == PH_UNCROSS) {
      hold(t);
      return;
    }
    if (t.is_cmd) {
      apply_command(t, cfg);
      return;
    }
    if (!apply_record(t)) hold(t);
  }

  // The design showed an op or a command result of an instrument with a racing command
  void resolve_race(int i, bool fire_first, const Config& cfg) {
    Instrument& s = inst[i];
    s.racing = false;
    Token t = s.race_cmd;
    if (fire_first) {
      races_after++;
      if (fire(i)) {
        cmd_after++;
        s.list.push_front(t);
        return;
      }
    } else {
      races_before++;
    }
    cmd_before++;
    apply_command(t, cfg);
    replay(i, cfg);
  }

  void replay(int i, const Config& cfg) {
    Instrument& s = inst[i];
    while (!s.list.empty() && s.phase != PH_UNCROSS) {
      Token t = s.list.front();
      if (t.is_cmd) {
        s.list.pop_front();
        apply_command(t, cfg);
        continue;
      }
      if (!apply_record(t)) break;
      s.list.pop_front();
      held--;
    }
  }

  // Commit notice of a done op
  void done(int i, int flags, uint64_t aux_word, const Config& cfg) {
    Instrument& s = inst[i];
    if (flags & (1 << DONE_PURGE)) {
      s.phase = PH_CLOSED;
      s.expect.push_back(state_op(i, PH_CLOSED, s.count, 0, s.auction_kind));
      s.expect_done.push_back(RES_OK);
    } else if (flags & (1 << DONE_EXTEND)) {
      s.collar_lo = (aux_word >> aux::COLLAR_LO.lsb) & 0x7ff;
      s.collar_hi = (aux_word >> aux::COLLAR_HI.lsb) & 0x7ff;
      s.count = (aux_word >> aux::EXT_COUNT.lsb) & 0xff;
      s.end += s.ext_duration;
      s.phase = PH_EXT;
      s.expect.push_back(state_op(i, PH_EXT, s.count, s.end, s.auction_kind));
    } else {
      s.phase = PH_HANDED;
      s.expect.push_back(state_op(i, PH_HANDED, s.count, 0, s.auction_kind));
    }
    replay(i, cfg);
  }
};
