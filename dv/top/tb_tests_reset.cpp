// Reset with a beat waiting at egress
#include <cstdio>
#include <map>
#include <string>

#include "tb_harness.h"

namespace tb {

namespace {

constexpr uint64_t kFarEnd = uint64_t(1) << 62;
constexpr uint32_t kNoIndicatives = 0xFFFFFFFFu;
constexpr uint32_t kIdValue = 0x42574155u;
constexpr uint64_t kOfferLimit = 4000;
constexpr int kStreamRecords = 160;

uint32_t channel_seq(const bw::Msg& m) {
  return uint32_t(m[8]) | (uint32_t(m[9]) << 8) | (uint32_t(m[10]) << 16) | (uint32_t(m[11]) << 24);
}

// Open instrument 0 with indicatives off, so the only messages are the test's own
void open_zero(Harness& h) {
  bw::InstrSetup s = bw::default_setup(ref_of(0));
  s.end = kFarEnd;
  h.stage(s);
  h.apb_write(bw::REG_IND_INTERVAL, kNoIndicatives);
  h.command(0, bw::CMD_CONFIGURE);
  h.command(0, bw::CMD_OPEN);
}

// Tick until egress offers a beat that waits, with tlast as asked
bool wait_for_waiting_beat(Harness& h, bool last, const std::string& what) {
  for (uint64_t i = 0; i < kOfferLimit; ++i) {
    h.tick();
    const Io& pins = h.last_cycle();
    if (pins.m_tvalid && !pins.m_tready && bool(pins.m_tlast) == last) return true;
  }
  h.error(what + ": no " + (last ? "second" : "first") + " beat waited at egress within " +
          std::to_string(kOfferLimit) + " cycles");
  return false;
}

// Reset for some cycles with egress ready, and check that no beat was offered
void reset_with_ready(Harness& h, int cycles, const std::string& what) {
  const Io waiting = h.last_cycle();
  h.note(what + ": reset of " + std::to_string(cycles) + " cycles with the " +
         (waiting.m_tlast ? "second" : "first") + " beat of a message waiting at egress");
  h.hold_ready_in_reset(true);
  h.begin_reset(false);
  int offered = 0;
  int taken = 0;
  for (int i = 0; i < cycles; ++i) {
    h.tick();
    const Io& pins = h.last_cycle();
    h.check(pins.m_tready, what + ": m_axis_tready held high in reset");
    if (pins.m_tvalid) ++offered;
    if (pins.m_tvalid && pins.m_tready) ++taken;
  }
  h.hold_ready_in_reset(false);
  h.check(offered == 0, what + ": m_axis_tvalid high in " + std::to_string(offered) + " of " +
                            std::to_string(cycles) + " reset cycles, " + std::to_string(taken) + " beats taken");
  h.end_reset(false);
}

// Check the block comes up again, then acknowledges an add with fresh channel numbers
void after_reset(Harness& h, int session, const std::string& what) {
  // Read in the first cycle after the reset
  uint32_t id = h.apb_read(bw::REG_ID);
  h.check(id == kIdValue, what + ": ID reads in the first cycle after reset");
  h.read_check(bw::REG_ORDERS_LIVE, "ORDERS_LIVE");
  if (!h.wait_init()) return;

  // Open again and send one add
  h.set_egress(EGRESS_READY);
  open_zero(h);
  bw::RecordFields add = add_order(h, 0, session, 0, ref_of(0), 10);
  h.send_record(add);
  h.drain();

  // Number every channel from 1 again
  std::map<int, uint32_t> first_seq;
  bool acked = false;
  for (auto& seen : h.seen()) {
    const bw::Msg& m = seen.msg;
    first_seq.emplace(m[1], channel_seq(m));
    bool ack = m[0] == bw::MSG_ACK && m[1] == session && m[2] == bw::KIND_ADD;
    if (!ack) continue;
    acked = true;
    h.check(channel_seq(m) == 1, what + ": the add's acknowledgement has channel sequence number " +
                                     std::to_string(channel_seq(m)) + ", expected 1");
  }
  h.check(acked, what + ": the add after reset was acknowledged");
  for (auto& channel : first_seq)
    h.check(channel.second == 1, what + ": channel " + std::to_string(channel.first) +
                                     " restarted at sequence number " + std::to_string(channel.second));
  h.check_registers();
}

// Acknowledgement waiting at egress with tready low
void round_waiting_ack(Harness& h, int cycles, int session) {
  const std::string what = "waiting acknowledgement, round " + std::to_string(cycles);
  h.set_egress(EGRESS_BLOCK);
  h.send_record(add_order(h, 0, session, 0, ref_of(0), 10));
  if (!wait_for_waiting_beat(h, false, what)) return;
  h.run(4);
  h.check((h.last_cycle().m_tdata[0] & 0xFF) == bw::MSG_ACK, what + ": the waiting beat is an acknowledgement");
  reset_with_ready(h, cycles, what);
  after_reset(h, session, what);
}

// First beat taken, second waiting
void round_mid_message(Harness& h, int cycles, int session) {
  const std::string what = "mid-message, round " + std::to_string(cycles);
  h.set_egress(EGRESS_BLOCK);
  h.send_record(add_order(h, 0, session, 1, ref_of(0) + 5 * kTick, 7));
  if (!wait_for_waiting_beat(h, false, what)) return;

  // Take the first beat alone
  h.set_egress(EGRESS_READY);
  h.tick();
  h.set_egress(EGRESS_BLOCK);
  const Io moved = h.last_cycle();
  h.check(moved.m_tvalid && moved.m_tready && !moved.m_tlast, what + ": the first beat moved");
  if (!wait_for_waiting_beat(h, true, what)) return;
  reset_with_ready(h, cycles, what);
  after_reset(h, session, what);
}

// Stream of acknowledgements with random ready, reset on a waiting beat
void round_stream(Harness& h, int round, int session) {
  const std::string what = "stream, round " + std::to_string(round);
  h.set_ingress(0.05, 0.1);
  h.set_egress(EGRESS_RANDOM, 0.5);
  for (int k = 0; k < kStreamRecords; ++k) {
    int side = int(h.below(2));
    int index = side ? 1030 + int(h.below(200)) : 1010 - int(h.below(200));
    h.send_record(add_order(h, 0, k % bw::kSessions, side, price_at(0, index), 1 + uint32_t(h.below(50))));
  }
  h.run(100 + h.below(400));
  if (!wait_for_waiting_beat(h, round % 2 == 1, what)) return;
  reset_with_ready(h, 1 + int(h.below(3)), what);
  h.set_ingress(0.0, 0.0);
  after_reset(h, session, what);
}

void test_reset_egress(Harness& h) {
  open_zero(h);
  for (int cycles = 1; cycles <= 3 && !h.aborted(); ++cycles) round_waiting_ack(h, cycles, cycles);
  for (int cycles = 1; cycles <= 3 && !h.aborted(); ++cycles) round_mid_message(h, cycles, 4 + cycles);
  for (int round = 0; round < 4 && !h.aborted(); ++round) round_stream(h, round, 8 + round);
}

}  // namespace

void add_reset_tests(std::map<std::string, TestFn>& registry) { registry["reset_egress"] = test_reset_egress; }

}  // namespace tb
