// Register transfers at the APB pins, cycle by cycle
#include <cstdio>
#include <string>
#include <vector>

#include "tb_cover.h"
#include "tb_harness.h"

namespace tb {

namespace {

constexpr uint32_t kIdValue = 0x42574155u;
constexpr uint32_t kVersionValue = 0x00010004u;
constexpr uint32_t kStashThresholdReset = 6;
constexpr uint32_t kMaxQuantityReset = 1000000000u;
constexpr uint32_t kStatusInitDone = 1u << 0;
constexpr uint32_t kStatusCmdBusy = 1u << 1;
constexpr int kCmdWaitStates = 32;
constexpr int kTimeout = 40;
constexpr uint64_t kFarEnd = uint64_t(1) << 62;

// One transfer and what it must answer. A read's value comes from the model in its
// setup cycle unless the test gives one
struct Transfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  bool has_value = false;
  uint32_t value = 0;
  uint32_t value_mask = 0xFFFFFFFFu;
  // Refused because a command is in flight, which the model does not time
  bool refused = false;
};

Transfer rd(uint32_t addr) {
  Transfer t;
  t.addr = addr;
  return t;
}

Transfer rd(uint32_t addr, uint32_t value, uint32_t mask = 0xFFFFFFFFu) {
  Transfer t = rd(addr);
  t.has_value = true;
  t.value = value;
  t.value_mask = mask;
  return t;
}

Transfer wr(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
  Transfer t;
  t.write = true;
  t.addr = addr;
  t.data = data;
  t.strb = strb;
  return t;
}

Transfer refused(uint32_t addr, uint32_t data) {
  Transfer t = wr(addr, data);
  t.refused = true;
  return t;
}

uint32_t cmd(int instrument, int code) { return uint32_t(instrument & 0x7F) | (uint32_t(code) << 8); }

std::string describe(const Transfer& t) {
  char text[80];
  if (t.write)
    std::snprintf(text, sizeof text, "write of 0x%03x = 0x%08x (strobes 0x%x)", t.addr, t.data, t.strb);
  else
    std::snprintf(text, sizeof text, "read of 0x%03x", t.addr);
  return text;
}

// Every output but s_axis_tready, s_apb_pready, m_axis_tvalid and m_axis_tkeep
// comes from a register, so no input may move an output before the clock edge. The
// two ready outputs may follow rst_n alone, and m_axis_tvalid must be low whenever
// rst_n is.
void check_registered(Harness& h, const std::string& where) {
  const Io base = h.outputs_with(h.pins());
  std::vector<Io> variants;
  Io flipped = h.pins();
  flipped.psel ^= 1;
  flipped.penable ^= 1;
  flipped.pwrite ^= 1;
  flipped.paddr ^= 0xFFC;
  flipped.pwdata = ~flipped.pwdata;
  flipped.pstrb ^= 0xF;
  flipped.pprot ^= 7;
  variants.push_back(flipped);
  Io stream = h.pins();
  stream.s_tvalid ^= 1;
  stream.s_tdata = ~stream.s_tdata;
  stream.s_tlast ^= 1;
  stream.s_tuser ^= 1;
  stream.s_tkeep ^= 0xFF;
  stream.m_tready ^= 1;
  stream.time_of_day += 12345;
  variants.push_back(stream);
  Io reset = h.pins();
  reset.rst_n ^= 1;
  variants.push_back(reset);
  for (size_t v = 0; v < variants.size(); ++v) {
    const Io out = h.outputs_with(variants[v]);
    const bool reset_variant = v + 1 == variants.size();
    const Io& low = variants[v].rst_n ? base : out;
    const bool tvalid_ok = reset_variant ? !low.m_tvalid : out.m_tvalid == base.m_tvalid;
    bool same = out.prdata == base.prdata && out.pslverr == base.pslverr && out.irq == base.irq && tvalid_ok &&
                out.m_tlast == base.m_tlast && out.m_tkeep == base.m_tkeep;
    for (int i = 0; i < 4; ++i) same = same && out.m_tdata[i] == base.m_tdata[i];
    if (v + 1 < variants.size()) same = same && out.s_tready == base.s_tready && out.pready == base.pready;
    if (!same) {
      static const char* const names[] = {"APB inputs", "stream inputs and the time of day", "rst_n"};
      char text[240];
      std::snprintf(text, sizeof text,
                    "%s: outputs moved with the %s in one cycle (pready %d->%d, pslverr %d->%d, prdata "
                    "0x%08x->0x%08x, m_tvalid %d->%d, irq %d->%d)",
                    where.c_str(), names[v], base.pready, out.pready, base.pslverr, out.pslverr, base.prdata,
                    out.prdata, base.m_tvalid, out.m_tvalid, base.irq, out.irq);
      h.error(text);
    }
  }
}

// Drive transfers cycle by cycle. With psel held, each setup phase follows the
// completing cycle of the one before, otherwise an idle cycle separates them. Every
// transfer is checked for its wait states, pslverr and read value, and the model
// takes each write at the edge that completes it. Returns the cycles taken.
uint64_t run_transfers(Harness& h, const std::vector<Transfer>& list, bool hold_psel, const std::string& what,
                       bool probe_outputs = false) {
  const uint64_t start = h.cycle();
  for (size_t k = 0; k < list.size() && !h.aborted(); ++k) {
    const Transfer& t = list[k];
    const std::string name = what + ", " + describe(t);

    // Setup phase: the read value is the register's in this cycle
    uint32_t expected = 0;
    bool known = t.has_value;
    if (t.has_value)
      expected = t.value;
    else if (!t.write)
      known = h.model().reg_read(t.addr, &expected);
    h.apb_pins(true, false, t.write, t.addr, t.data, t.strb);
    if (probe_outputs) check_registered(h, name + ", setup phase");
    h.tick();
    h.check(!h.last_cycle().pready, name + ": pready high in the setup phase");

    // Access phase until pready
    h.apb_pins(true, true, t.write, t.addr, t.data, t.strb);
    int waits = 0;
    bool done = false;
    while (!done && waits <= kTimeout) {
      if (probe_outputs) check_registered(h, name + ", access phase");
      h.tick();
      done = h.last_cycle().pready;
      if (!done) ++waits;
    }
    if (!done) {
      h.error(name + ": never completed");
      break;
    }
    const Io& c = h.last_cycle();

    // Wait states by the specification's table, for the command the merged value names
    int least = 0;
    int most = 0;
    if (t.write && t.addr == bw::REG_CMD) {
      least = 1;
      most = ((h.model().cmd_merged(t.data, t.strb) >> 8) & 3) == bw::CMD_CONFIGURE ? kCmdWaitStates : 1;
    }
    if (waits < least || waits > most)
      h.error(name + ": " + std::to_string(waits) + " wait states, expected " + std::to_string(least) + " to " +
              std::to_string(most));

    // Expected error, and the write's effect on the model
    bool error = false;
    if (t.refused) {
      error = true;
      if (t.addr == bw::REG_CMD) h.model().note_refused_command(t.data, t.strb);
    } else if (t.write && t.addr == bw::REG_CMD) {
      cover_command(h.model(), h.model().cmd_merged(t.data, t.strb));
      bool refused_now = false;
      h.model().cmd_write(t.data, c.time_of_day, &refused_now, t.strb);
      error = refused_now;
    } else if (t.write) {
      error = h.model().reg_write(t.addr, t.data, t.strb);
    } else {
      error = !bw::Model::reg_mapped(t.addr);
    }
    if (bool(c.pslverr) != error)
      h.error(name + (c.pslverr ? ": answered pslverr" : ": missed pslverr"));
    else if (t.refused && t.addr != bw::REG_CMD)
      cover_hit("apb_staging_refused_in_flight");
    if (t.write && t.addr == bw::REG_CMD)
      h.note(name + ": wait states " + std::to_string(waits) + (c.pslverr ? ", pslverr" : ""));
    if (!t.write && !error && known && (c.prdata & t.value_mask) != (expected & t.value_mask)) {
      char text[160];
      std::snprintf(text, sizeof text, ": read 0x%08x, expected 0x%08x under mask 0x%08x", c.prdata, expected,
                    t.value_mask);
      h.error(name + text);
    }
    if (t.write && c.prdata != 0) h.error(name + ": prdata not 0 in the completing cycle of a write");

    if (!hold_psel || k + 1 == list.size()) {
      h.apb_pins(false, false, false, 0, 0, 0);
      if (probe_outputs) check_registered(h, name + ", idle cycle");
      h.tick();
    }
  }
  h.apb_pins(false, false, false, 0, 0, 0);
  return h.cycle() - start;
}

// A sequence of transfers that take no wait state, with psel held: two cycles each
void back_to_back(Harness& h, const std::vector<Transfer>& list, const std::string& what, bool probe = false) {
  uint64_t cycles = run_transfers(h, list, true, what, probe);
  // The last transfer is followed by one idle cycle
  uint64_t expected = 2 * list.size() + 1;
  char text[200];
  std::snprintf(text, sizeof text, "%s: %zu transfers with psel held in %llu cycles (expected %llu)", what.c_str(),
                list.size(), (unsigned long long)cycles, (unsigned long long)expected);
  h.note(text);
  h.check(cycles == expected, std::string(text));
  if (cycles == expected && list.size() > 1) cover_hit("apb_back_to_back_psel_held");
}

// Wait for every command to finish and compare CMD_STATUS with the model
void settle_commands(Harness& h, int id) {
  h.wait_command_idle();
  uint64_t start = h.cycle();
  while (id >= 0 && h.model().command_result(id) < 0 && h.cycle() - start < 200000) h.tick();
  h.check(id < 0 || h.model().command_result(id) >= 0, "command finished in the model");
  h.read_check(bw::REG_CMD_STATUS, "CMD_STATUS");
}

// Staging words of a default setup, as back-to-back writes
std::vector<Transfer> staging(const bw::InstrSetup& setup) {
  std::vector<Transfer> list;
  for (auto& w : bw::staging_writes(setup)) list.push_back(wr(w.first, w.second));
  return list;
}

// Staging writes across the end of a command, each between two STATUS reads with
// psel held. A write is decided in its setup phase, so one set up while the command
// is in flight is refused even when the command ends before the write completes, and
// one set up after it has ended is accepted. The reads around each write bound that.
void staging_across_command_end(Harness& h, int instrument) {
  h.command(instrument, bw::CMD_OPEN);
  for (int k = 0; k < 40; ++k)
    h.send_record(add_order(h, instrument, k % 16, k % 2, price_at(instrument, k % 2 ? 1040 : 1000), 1));
  h.drain();
  h.command(instrument, bw::CMD_CLOSE, false);
  const int id = h.model().last_command_id();

  struct Step {
    bool busy_before = false;
    bool busy_after = false;
    bool refused = false;
    uint32_t data = 0;
  };
  std::vector<Step> steps;
  auto transfer = [&](bool write, uint32_t addr, uint32_t data, bool* slverr) {
    h.apb_pins(true, false, write, addr, data, 0xF);
    h.tick();
    h.apb_pins(true, true, write, addr, data, 0xF);
    h.tick();
    const Io& c = h.last_cycle();
    if (!c.pready) h.error("transfer across the end of a command took a wait state");
    *slverr = c.pslverr;
    return c.prdata;
  };
  bool slverr = false;
  bool busy = transfer(false, bw::REG_STATUS, 0, &slverr) & kStatusCmdBusy;
  int idle_reads = 0;
  for (uint32_t k = 0; idle_reads < 4 && k < 2000 && !h.aborted(); ++k) {
    Step step;
    step.busy_before = busy;
    step.data = 100 + k;
    transfer(true, bw::REG_LOT_SIZE, step.data, &step.refused);
    busy = transfer(false, bw::REG_STATUS, 0, &slverr) & kStatusCmdBusy;
    step.busy_after = busy;
    idle_reads = busy ? 0 : idle_reads + 1;
    steps.push_back(step);
  }
  h.apb_pins(false, false, false, 0, 0, 0);
  h.tick();

  // Refusals form a prefix, bounded by the reads around each write
  int refused_count = 0;
  int accepted_count = 0;
  bool accepted_seen = false;
  uint32_t last_accepted = 0;
  for (const Step& step : steps) {
    if (step.refused) {
      ++refused_count;
      h.check(!accepted_seen, "a staging write refused after one was accepted");
      h.check(step.busy_before, "a staging write refused although the read before it showed no command");
    } else {
      ++accepted_count;
      accepted_seen = true;
      last_accepted = step.data;
      h.model().reg_write(bw::REG_LOT_SIZE, step.data, 0xF);
      h.check(!step.busy_after, "a staging write accepted although the read after it showed the command");
    }
  }
  char text[160];
  std::snprintf(text, sizeof text, "staging writes across the end of a close: %d refused, %d accepted", refused_count,
                accepted_count);
  h.note(text);
  h.check(refused_count > 0 && accepted_count > 0, "staging writes met the close in flight and after it");
  settle_commands(h, id);
  back_to_back(h, {rd(bw::REG_LOT_SIZE, last_accepted), wr(bw::REG_LOT_SIZE, 1)}, "last accepted staging write kept");
}

// ---------------------------------------------------------------------------
// Back-to-back reads and writes, errors on both, commands and refused writes

void test_apb_transfers(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);

  // Idle pins, and the outputs held against every input
  h.apb_pins(false, false, false, 0, 0, 0);
  h.run(20);
  check_registered(h, "idle");

  // Reads with psel held
  back_to_back(h,
               {rd(bw::REG_ID, kIdValue), rd(bw::REG_VERSION, kVersionValue), rd(bw::REG_GEOMETRY),
                rd(bw::REG_STATUS, kStatusInitDone, kStatusInitDone | kStatusCmdBusy),
                rd(bw::REG_STASH_THRESHOLD, kStashThresholdReset), rd(bw::REG_MAX_QUANTITY, kMaxQuantityReset),
                rd(bw::REG_IRQ_ENABLE, 0), rd(bw::REG_ORDERS_LIVE, 0)},
               "reads", true);

  // Each write read back in the next setup phase, partial strobes among them
  back_to_back(h,
               {wr(bw::REG_STASH_THRESHOLD, 3), rd(bw::REG_STASH_THRESHOLD, 3),
                wr(bw::REG_MAX_QUANTITY, 0x12345678u, 0x5), rd(bw::REG_MAX_QUANTITY),
                wr(bw::REG_IRQ_ENABLE, 0x7F), rd(bw::REG_IRQ_ENABLE, 0x7F), wr(bw::REG_IRQ_ENABLE, 0x15, 0x1),
                rd(bw::REG_IRQ_ENABLE), wr(bw::REG_PHASE_SELECT, 5), rd(bw::REG_PHASE_SELECT, 5),
                rd(bw::REG_PHASE), wr(bw::REG_LOT_SIZE, 0xA5A5A5A5u, 0x6), rd(bw::REG_LOT_SIZE),
                wr(bw::REG_IRQ_ENABLE, 0), wr(bw::REG_STASH_THRESHOLD, kStashThresholdReset),
                wr(bw::REG_MAX_QUANTITY, kMaxQuantityReset), wr(bw::REG_LOT_SIZE, 1), rd(bw::REG_LOT_SIZE, 1)},
               "writes read back", true);

  // Errors on reads and writes, with good transfers between them
  back_to_back(h,
               {rd(0x11C), rd(bw::REG_REJECT_COUNT), rd(0x0C8), rd(0x050), rd(0xFFC), rd(bw::REG_ID, kIdValue),
                wr(bw::REG_ID, 1), wr(bw::REG_VERSION, 2), wr(bw::REG_GEOMETRY, 3), wr(bw::REG_STATUS, 4),
                rd(bw::REG_STATUS, kStatusInitDone, kStatusInitDone), wr(bw::REG_IRQ_STATUS, 5),
                wr(bw::REG_ORDERS_LIVE, 6), wr(bw::REG_LEVELS_LIVE, 7), wr(bw::REG_STASH_USE, 8),
                wr(bw::REG_HOLD_USE, 9), wr(bw::REG_QUARANTINE, 10), wr(bw::REG_CMD_STATUS, 11),
                wr(bw::REG_PHASE, 12), wr(0x11C, 13), wr(bw::REG_REJECT_COUNT, 14), wr(0xFFC, 15),
                wr(bw::REG_REJECT_COUNT + 12, 0), rd(bw::REG_REJECT_COUNT + 12, 0)},
               "errors");

  // The same mix with an idle cycle between transfers
  uint64_t spaced = run_transfers(h, {rd(0x11C), wr(bw::REG_ID, 1), rd(bw::REG_ID, kIdValue),
                                      wr(bw::REG_STASH_THRESHOLD, 2), rd(bw::REG_STASH_THRESHOLD, 2),
                                      wr(bw::REG_STASH_THRESHOLD, kStashThresholdReset)},
                                  false, "spaced");
  h.check(spaced == 18, "six transfers with idle cycles between take 18 cycles");

  // Command writes: one wait state, or 1 to 32 for a configure, and refusals
  back_to_back(h, staging(bw::default_setup(ref_of(2))), "staging");
  run_transfers(h, {wr(bw::REG_CMD, cmd(2, bw::CMD_CONFIGURE))}, true, "configure", true);
  int id = h.model().last_command_id();
  settle_commands(h, id);
  run_transfers(h,
                {rd(bw::REG_CMD, cmd(2, bw::CMD_CONFIGURE)), wr(bw::REG_CMD, cmd(2, bw::CMD_OPEN)),
                 rd(bw::REG_CMD, cmd(2, bw::CMD_OPEN)), rd(bw::REG_STATUS, kStatusInitDone, kStatusInitDone)},
                true, "open", true);
  settle_commands(h, h.model().last_command_id());

  // A phase selection is seen by the PHASE read right behind its write
  back_to_back(h,
               {wr(bw::REG_PHASE_SELECT, 2), rd(bw::REG_PHASE, bw::PH_CALL, 0x7), wr(bw::REG_PHASE_SELECT, 5),
                rd(bw::REG_PHASE, bw::PH_CLOSED, 0x7), wr(bw::REG_PHASE_SELECT, 2),
                rd(bw::REG_PHASE, bw::PH_CALL, 0x7)},
               "phase selection");

  // CMD with partial strobes issues the merged value. CMD holds an OPEN of
  // instrument 2. Byte 0 alone names instrument 3, so an OPEN of an instrument never
  // configured (bad configuration) is issued, not the CONFIGURE in the data. Byte 1
  // alone then makes it a CLOSE of instrument 3 (bad state), not one of instrument 5
  const uint32_t status_done = 1u << 16;
  int errors_before = h.errors();
  run_transfers(h, {wr(bw::REG_CMD, cmd(3, bw::CMD_CONFIGURE), 0x1)}, true, "CMD write of byte 0");
  settle_commands(h, h.model().last_command_id());
  run_transfers(h,
                {rd(bw::REG_CMD, cmd(3, bw::CMD_OPEN)),
                 rd(bw::REG_CMD_STATUS, uint32_t(bw::CMDRES_BAD_CONFIG) | (3u << 8) | status_done)},
                true, "merged OPEN issued");
  run_transfers(h, {wr(bw::REG_CMD, cmd(5, bw::CMD_CLOSE), 0x2)}, true, "CMD write of byte 1");
  settle_commands(h, h.model().last_command_id());
  run_transfers(h,
                {rd(bw::REG_CMD, cmd(3, bw::CMD_CLOSE)),
                 rd(bw::REG_CMD_STATUS, uint32_t(bw::CMDRES_BAD_STATE) | (3u << 8) | status_done),
                 wr(bw::REG_IRQ_RAW, 0xFFFFFFFFu)},
                true, "merged CLOSE issued");
  cover_hit("apb_cmd_partial_strobes", h.errors() == errors_before);

  // MAX_QUANTITY lowered under a stream of adds: every add received after the write
  // is refused with QUANTITY, and an earlier one may be checked against either value
  errors_before = h.errors();
  for (int k = 0; k < 60; ++k) h.send_record(add_order(h, 2, k % 16, k % 2, price_at(2, k % 2 ? 1060 : 990), 100));
  h.run(200);
  const uint32_t refused_before = h.model().reject_count(bw::RSN_QUANTITY);
  run_transfers(h, {wr(bw::REG_MAX_QUANTITY, 50)}, true, "MAX_QUANTITY lowered under traffic");
  const bool in_flight = !h.ingress_idle();
  h.drain();
  const uint32_t refused_after = h.model().reject_count(bw::RSN_QUANTITY) - refused_before;
  h.note("MAX_QUANTITY lowered with records in flight: " + std::to_string(refused_after) + " of 60 adds refused");
  h.check(in_flight && refused_after > 0 && refused_after < 60, "the write met the stream of adds");
  run_transfers(h, {wr(bw::REG_MAX_QUANTITY, kMaxQuantityReset), rd(bw::REG_MAX_QUANTITY, kMaxQuantityReset)}, true,
                "MAX_QUANTITY restored");
  h.read_check(bw::REG_REJECT_COUNT + 4 * bw::RSN_QUANTITY, "REJECT_COUNT[QUANTITY]");
  cover_hit("apb_max_quantity_under_traffic", h.errors() == errors_before);
  run_transfers(h,
                {wr(bw::REG_CMD, cmd(3, 0)), wr(bw::REG_CMD, cmd(h.params().num_instruments, bw::CMD_OPEN)),
                 wr(bw::REG_CMD, cmd(127, bw::CMD_CLOSE)), rd(bw::REG_CMD, cmd(127, bw::CMD_CLOSE)),
                 wr(bw::REG_LOT_SIZE, 0), wr(bw::REG_CMD, cmd(3, bw::CMD_CONFIGURE)), wr(bw::REG_LOT_SIZE, 1),
                 rd(bw::REG_IRQ_RAW)},
                true, "refused commands");
  h.check(h.model().irq_raw() & (1u << bw::IRQ_CONFIG_ERROR), "CONFIG_ERROR raised by the refused commands");
  run_transfers(h, {wr(bw::REG_IRQ_RAW, 0xFFFFFFFFu), rd(bw::REG_IRQ_RAW)}, true, "interrupts cleared");

  // Refused staging writes and a second command while a close purges a book
  for (int k = 0; k < 300; ++k)
    h.send_record(add_order(h, 2, k % 16, k % 2, price_at(2, k % 2 ? 1030 + k % 20 : 1010 - k % 20), 1));
  h.drain();
  h.command(2, bw::CMD_CLOSE, false);
  int close_id = h.model().last_command_id();
  back_to_back(h,
               {rd(bw::REG_STATUS, kStatusCmdBusy, kStatusCmdBusy), refused(bw::REG_LOT_SIZE, 7),
                refused(bw::REG_REF_PRICE, 9), refused(bw::REG_TIER_BASE + 8, 3), refused(bw::REG_END + 4, 1),
                refused(bw::REG_IND_INTERVAL, 5), refused(bw::REG_COLLAR, 0x04000400u),
                wr(bw::REG_IRQ_ENABLE, 0x10), rd(bw::REG_IRQ_ENABLE, 0x10),
                rd(bw::REG_STATUS, kStatusCmdBusy, kStatusCmdBusy)},
               "staging writes while a close runs");
  run_transfers(h, {refused(bw::REG_CMD, cmd(2, bw::CMD_OPEN)), rd(bw::REG_STATUS, kStatusCmdBusy, kStatusCmdBusy)},
                true, "second command while a close runs");

  // A CLOSE completes when its instrument reaches closed, so PHASE shows the command
  // in flight until then, in call before the close is applied and in closing after
  const uint32_t phase_busy = 1u << 4;
  errors_before = h.errors();
  int closing_reads = 0;
  uint32_t phase = 0;
  for (int k = 0; k < 4000 && !h.aborted(); ++k) {
    phase = h.apb_read(bw::REG_PHASE);
    if ((phase & 0x7) == bw::PH_CLOSED) break;
    if ((phase & 0x7) == bw::PH_CLOSING) ++closing_reads;
    if (!(phase & phase_busy) || ((phase & 0x7) != bw::PH_CALL && (phase & 0x7) != bw::PH_CLOSING)) {
      char text[96];
      std::snprintf(text, sizeof text, "PHASE reads 0x%08x before closed, expected call or closing with the CLOSE in flight",
                    phase);
      h.error(text);
      break;
    }
  }
  char phase_text[96];
  std::snprintf(phase_text, sizeof phase_text, "PHASE read closing with the CLOSE in flight %d times, then 0x%08x",
                closing_reads, phase);
  h.note(phase_text);
  h.check(closing_reads > 0 && (phase & 0x7) == bw::PH_CLOSED, "PHASE went from closing to closed");
  cover_hit("apb_close_in_flight_until_closed", h.errors() == errors_before ? uint64_t(closing_reads) : 0);
  settle_commands(h, close_id);
  back_to_back(h,
               {rd(bw::REG_LOT_SIZE, 1), rd(bw::REG_REF_PRICE), rd(bw::REG_TIER_BASE + 8), rd(bw::REG_END + 4),
                rd(bw::REG_IND_INTERVAL), rd(bw::REG_COLLAR), wr(bw::REG_IRQ_ENABLE, 0),
                wr(bw::REG_IRQ_RAW, 0xFFFFFFFFu)},
               "staging kept");
  h.check(h.model().phase(2) == bw::PH_CLOSED, "the close ran");
  staging_across_command_end(h, 2);
  h.check_registers();
}

// ---------------------------------------------------------------------------
// PHASE for an instrument that does not exist

// PHASE reads 0 while PHASE_SELECT is not below NUM_INSTRUMENTS. Instrument 2 is
// opened and selected past the last instrument through its low bits, so a read of
// the instrument that the low bits name shows
void test_apb_phase_beyond(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);
  const uint32_t beyond = uint32_t(h.params().num_instruments) + 2;
  h.check(beyond <= 0x7F, "PHASE_SELECT can name an instrument past the last at this size");
  if (beyond > 0x7F) return;
  bw::InstrSetup setup = bw::default_setup(ref_of(2));
  setup.end = kFarEnd;
  h.configure_open(2, setup);
  const int errors_before = h.errors();
  back_to_back(h,
               {wr(bw::REG_PHASE_SELECT, 2), rd(bw::REG_PHASE, bw::PH_CALL, 0x7), wr(bw::REG_PHASE_SELECT, beyond),
                rd(bw::REG_PHASE_SELECT, beyond), rd(bw::REG_PHASE, 0), wr(bw::REG_PHASE_SELECT, 0x7F),
                rd(bw::REG_PHASE, 0), wr(bw::REG_PHASE_SELECT, 2), rd(bw::REG_PHASE, bw::PH_CALL, 0x7)},
               "phase of an instrument that does not exist");
  cover_hit("apb_phase_beyond_instruments", h.errors() == errors_before);
  h.check_registers();
}

// ---------------------------------------------------------------------------
// Transfers at the edges of a reset

// Reads of reset values and a write, from the first cycle after reset
void first_cycle_transfers(Harness& h, const std::string& what) {
  const int before = h.errors();
  h.check(h.pins().rst_n == 1 && h.last_cycle().rst_n == 0, what + ": next cycle is the first after reset");
  back_to_back(h,
               {rd(bw::REG_ID, kIdValue), rd(bw::REG_STASH_THRESHOLD, kStashThresholdReset),
                rd(bw::REG_MAX_QUANTITY, kMaxQuantityReset), rd(bw::REG_IRQ_ENABLE, 0), rd(bw::REG_IRQ_RAW, 0),
                rd(bw::REG_ORDERS_LIVE, 0), rd(bw::REG_LEVELS_LIVE, 0), rd(bw::REG_CMD_STATUS, 0),
                rd(bw::REG_LOT_SIZE, 0), rd(bw::REG_HOLD_USE, 0), wr(bw::REG_STASH_THRESHOLD, 4),
                rd(bw::REG_STASH_THRESHOLD, 4), wr(bw::REG_STASH_THRESHOLD, kStashThresholdReset)},
               what + ", first cycle after reset", true);
  if (h.errors() == before) cover_hit("apb_first_cycle_after_reset");
}

// A transfer whose setup phase, access phase or wait state falls in reset cycles does
// not complete there. It is decided again in the first cycle after reset and
// completes after its wait states
void decide_after_reset(Harness& h, const Transfer& t, bool setup_in_reset, const std::string& what) {
  const int reset_cycles = 4;
  if (setup_in_reset) {
    h.begin_reset(false);
    h.run(reset_cycles - 2);
    h.apb_pins(true, false, t.write, t.addr, t.data, t.strb);
    h.tick();
    h.apb_pins(true, true, t.write, t.addr, t.data, t.strb);
    h.tick();
  } else {
    h.apb_pins(true, false, t.write, t.addr, t.data, t.strb);
    h.tick();
    h.apb_pins(true, true, t.write, t.addr, t.data, t.strb);
    h.begin_reset(true);
    for (int k = 0; k < reset_cycles; ++k) {
      h.tick();
      h.check(!h.last_cycle().pready, what + ": completed in a reset cycle");
    }
  }
  h.check(!h.last_cycle().pready, what + ": completed in a reset cycle");
  h.end_reset(false);

  // The first cycle after reset decides, then the wait states, then completion
  int expected_waits = t.write && t.addr == bw::REG_CMD ? 1 : 0;
  int cycles = 0;
  while (cycles <= kTimeout) {
    h.tick();
    ++cycles;
    if (h.last_cycle().pready) break;
  }
  char text[160];
  std::snprintf(text, sizeof text, "%s: completed %d cycles after the first cycle out of reset, expected %d", what.c_str(),
                cycles - 1, 1 + expected_waits);
  h.note(text);
  h.check(cycles - 1 == 1 + expected_waits, text);
  const Io& c = h.last_cycle();
  bool error = false;
  if (t.write && t.addr == bw::REG_CMD) {
    cover_command(h.model(), h.model().cmd_merged(t.data, t.strb));
    bool refused_now = false;
    h.model().cmd_write(t.data, c.time_of_day, &refused_now, t.strb);
    error = refused_now;
  } else if (t.write) {
    error = h.model().reg_write(t.addr, t.data, t.strb);
  } else {
    error = !bw::Model::reg_mapped(t.addr);
    if (t.has_value) h.check(c.prdata == t.value, what + ": read value after reset");
  }
  h.check(bool(c.pslverr) == error, what + (error ? ": missed pslverr" : ": answered pslverr"));
  if (cycles - 1 == 1 + expected_waits && bool(c.pslverr) == error)
    cover_hit(setup_in_reset ? "apb_setup_in_reset" : "apb_access_in_reset");
  h.apb_pins(false, false, false, 0, 0, 0);
  h.tick();
}

void test_apb_reset(Harness& h) {
  h.set_ingress(0.0, 0.0);
  h.set_egress(EGRESS_READY);

  // A reset with nothing running
  h.begin_reset(false);
  h.run(4);
  h.end_reset(false);
  first_cycle_transfers(h, "idle reset");
  h.wait_init();
  h.check_registers();

  // A reset while records flow, one instrument allocates and egress stalls now and then
  uint64_t end = h.now() + 40000 * h.tod_step();
  bw::InstrSetup big = bw::default_setup(ref_of(0));
  big.end = end;
  h.configure_open(0, big);
  bw::InstrSetup other = bw::default_setup(ref_of(1));
  other.end = kFarEnd;
  h.configure_open(1, other);
  for (int k = 0; k < 600; ++k) {
    h.send_record(add_order(h, 0, k % 16, 0, ref_of(0), 1));
    h.send_record(add_order(h, 0, (k + 5) % 16, 1, ref_of(0), 1));
  }
  h.drain();
  h.check(h.now() + 1000 < end, "book built before the end");
  while (h.now() < end && !h.aborted()) h.tick();
  for (int k = 0; k < 400; ++k) h.send_record(add_order(h, 1, k % 16, k % 2, price_at(1, 1000 + k % 40), 3));
  h.set_egress(EGRESS_RANDOM, 0.6);
  bool allocating = false;
  for (int i = 0; i < 20000 && !allocating; ++i) {
    h.tick();
    allocating = !h.seen().empty() && h.seen().back().msg[0] == bw::MSG_EXEC;
  }
  h.check(allocating && !h.ingress_idle(), "an allocation and records in flight before the reset");

  // Outputs held against the inputs while both streams move
  for (int i = 0; i < 256 && !h.ingress_idle(); ++i) {
    if (i % 16 == 0) check_registered(h, "allocation with records in flight");
    h.tick();
  }
  // Reset right after a message's first beat has moved. The reset cuts the message
  // short, so the sink drops that beat and the next beat starts a new message
  for (int i = 0; i < 2000 && !h.egress_mid_message(); ++i) h.tick();
  h.check(h.egress_mid_message(), "a message's first beat moved before the reset");
  h.note("reset in mid-traffic");
  h.begin_reset(false);
  h.run(2);
  h.end_reset(false);
  h.set_egress(EGRESS_READY);
  first_cycle_transfers(h, "reset in mid-traffic");
  h.wait_init();

  // Messages after the cut start on a first beat
  bw::InstrSetup after = bw::default_setup(ref_of(1));
  after.end = kFarEnd;
  h.configure_open(1, after);
  for (int k = 0; k < 8; ++k) h.send_record(add_order(h, 1, k % 16, k % 2, price_at(1, 1000 + k), 1));
  h.drain();
  h.check(h.messages_seen >= 9, "messages after the reset that cut one short");
  h.check_registers();

  // Transfers whose access phase falls in the cycle in which rst_n falls: none
  // completes at the resetting edge, and each is decided again after the reset
  decide_after_reset(h, wr(bw::REG_STASH_THRESHOLD, 2), false, "write whose access phase met the reset");
  back_to_back(h, {rd(bw::REG_STASH_THRESHOLD, 2), wr(bw::REG_STASH_THRESHOLD, kStashThresholdReset)},
               "write decided after the reset took effect");
  h.wait_init();
  decide_after_reset(h, wr(bw::REG_ID, 1), false, "read-only write whose access phase met the reset");
  h.wait_init();
  decide_after_reset(h, rd(bw::REG_ID, kIdValue), false, "read whose access phase met the reset");
  h.wait_init();
  decide_after_reset(h, rd(0x11C), false, "unmapped read whose access phase met the reset");
  h.wait_init();

  // Transfers set up in reset, or with a wait state in it, decided again after it
  decide_after_reset(h, rd(bw::REG_STASH_THRESHOLD, kStashThresholdReset), true, "read set up in reset");
  h.wait_init();
  decide_after_reset(h, wr(bw::REG_STASH_THRESHOLD, 5), true, "write set up in reset");
  back_to_back(h, {rd(bw::REG_STASH_THRESHOLD, 5), wr(bw::REG_STASH_THRESHOLD, kStashThresholdReset)},
               "write set up in reset took effect");
  h.wait_init();
  decide_after_reset(h, wr(bw::REG_ID, 1), true, "read-only write set up in reset");
  h.wait_init();
  decide_after_reset(h, wr(bw::REG_CMD, cmd(0, bw::CMD_OPEN)), false, "command whose wait state met the reset");
  settle_commands(h, h.model().last_command_id());
  h.wait_init();
  decide_after_reset(h, wr(bw::REG_CMD, cmd(0, 0)), false, "refused command whose wait state met the reset");
  h.wait_init();
  h.drain();
  h.check_registers();
}

}  // namespace

void add_apb_tests(std::map<std::string, TestFn>& registry) {
  registry["apb_transfers"] = test_apb_transfers;
  registry["apb_reset"] = test_apb_reset;
  registry["apb_phase_beyond"] = test_apb_phase_beyond;
}

}  // namespace tb
