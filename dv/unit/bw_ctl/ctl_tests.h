// Phase control test cases

#pragma once

#include <functional>
#include <vector>

struct TestCase {
  const char* name;
  std::function<void(Bench&)> run;
};

static Config config_ending(uint64_t end) {
  Config c;
  c.end = end;
  return c;
}

// Wait for the model to see an instrument's end fire and the op to leave
static void wait_uncross(Bench& b, int i) {
  b.run_until([&] { return b.model.inst[i].phase != PH_CALL && b.model.inst[i].phase != PH_EXT &&
                           b.model.inst[i].expect.empty(); },
              5000, "uncross");
}

static void first_cycle_after_reset(Bench& b) {
  b.enter_reset();
  b.run(3);
  b.in_reset = false;
  b.send_record(3, K_ADD);
  b.send(b.upstream_reject());
  b.send_record(0, K_RESYNC);
  b.drain();
  b.send_command(3, CMD_CONFIGURE);
  b.drain();
  if (!b.closed_bit(3)) b.error("instrument 3 should read closed");
}

static void commands_closed_and_call(Bench& b) {
  // Commands on a closed instrument
  b.set_config(config_ending(b.tod + 100000));
  b.send_command(4, CMD_OPEN);
  b.drain();
  b.send_command(4, CMD_CLOSE);
  b.drain();
  b.send_command(4, CMD_CONFIGURE);
  b.drain();
  b.send_command(4, CMD_OPEN, RES_BAD_CONFIG);
  b.drain();
  if (b.read_phase(4) != PH_CLOSED) b.error("instrument 4 should still be closed");
  b.send_command(4, CMD_OPEN);
  b.drain();
  if (b.read_phase(4) != PH_CALL) b.error("instrument 4 should be in call");
  if (b.closed_bit(4)) b.error("instr_closed set for an open instrument");

  // Commands and records in call
  b.send_command(4, CMD_CONFIGURE);
  b.drain();
  b.send_command(4, CMD_OPEN);
  b.drain();
  for (int k = 0; k < 6; k++) b.send_record(4, k % 3 + 1);
  b.send_command(4, CMD_CLOSE);
  for (int k = 0; k < 3; k++) b.send_record(4, K_ADD);
  b.drain();
  if (b.read_phase(4) != PH_CLOSED) b.error("instrument 4 should be closed after its purge");
  if (!b.closed_bit(4)) b.error("instr_closed clear after the purge");

  // Reopen from closed with a new reference price
  Config c = config_ending(b.tod + 300);
  c.ref_price = 123'45000000ull;
  b.set_config(c);
  b.send_command(4, CMD_OPEN);
  b.drain();
  wait_uncross(b, 4);
  b.drain();
}

static void end_by_time(Bench& b) {
  uint64_t end = b.tod + 200;
  b.open_all({5, 6}, config_ending(end));
  b.send_record(5, K_ADD);
  b.send_record(6, K_CANCEL);
  b.run_until([&] { return b.tod >= end; }, 5000, "end time");
  uint64_t reached = b.cycle;
  wait_uncross(b, 5);
  wait_uncross(b, 6);
  uint64_t latency = b.uncross_cycle[5] - reached;
  std::printf("  end to uncross op: %" PRIu64 " cycles\n", latency);
  if (latency > 8) b.error("end fired %" PRIu64 " cycles after the time reached it", latency);
  b.drain();
  b.send_record(5, K_ADD);
  b.drain();
}

static void end_by_late_record(Bench& b) {
  uint64_t end = b.tod + 150;
  b.open_all({7, 8}, config_ending(end + 100000));
  b.open_all({9}, config_ending(end));
  b.run_until([&] { return b.tod + 10 >= end; }, 5000, "end approach");
  b.present_from = b.cycle + 60;
  b.send_record(8, K_ADD);
  b.run_until([&] { return b.tod >= end + 5; }, 100, "end passed");
  b.send_record(9, K_CANCEL);
  b.send_record(9, K_ADD);
  b.drain();
  if (b.uncross_cycle[9] <= b.record_op_cycle[8])
    b.error("instrument 9 fired before the record stamped below its end was taken");
}

static void stamp_front_rule(Bench& b) {
  uint64_t end = b.tod + 150;
  b.open_all({10}, config_ending(end));
  b.planned[10].push_back(Outcome{true, true});
  b.run_until([&] { return b.tod + 1 == end; }, 5000, "one before the end");
  b.present_from = b.cycle + 40;
  b.send_record(10, K_ADD);
  b.step();
  b.send_record(10, K_CANCEL);
  b.step();
  b.send_record(10, K_ADD);
  b.drain();
  if (b.read_phase(10) != PH_EXT) b.error("instrument 10 should be in extension");
}

static void records_around_fire(Bench& b) {
  // Each instrument gets a cancel and an add near its end, at a different offset
  const int first = 11;
  const int offsets = 9;
  uint64_t base = b.tod + 2000;
  for (int k = 0; k < offsets; k++) {
    b.open_all({first + k}, config_ending(base + 40 * k));
    b.planned[first + k].push_back(Outcome{true, false});
  }
  for (int k = 0; k < offsets; k++) {
    uint64_t end = base + 40 * k;
    int offset = k - 3;
    b.run_until([&] { return (int64_t)b.tod >= (int64_t)end + offset; }, 5000, "offset");
    b.send_record(first + k, K_CANCEL);
    b.step();
    b.send_record(first + k, K_ADD);
  }
  b.drain();
  std::printf("  cancel and add sent from 3 cycles before to 6 cycles after each end, across its fire cycle\n");

}

static void ends_in_one_cycle(Bench& b, int count) {
  std::vector<int> list;
  for (int i = 0; i < count; i++) list.push_back(count == NUM_INSTRUMENTS ? i : 20 + i);
  uint64_t end = b.tod + 2000 + 40 * count;
  b.open_all(list, config_ending(end));
  b.uncross_order.clear();
  b.run_until([&] { return (int)b.uncross_order.size() == count; }, 20000, "all uncross ops");
  for (size_t k = 1; k < b.uncross_order.size(); k++)
    if (b.uncross_order[k] <= b.uncross_order[k - 1])
      b.error("uncross of %d after %d", b.uncross_order[k], b.uncross_order[k - 1]);
  std::printf("  %zu ends fired in ascending order over %" PRIu64 " cycles\n", b.uncross_order.size(),
              b.uncross_cycle[list.back()] - b.uncross_cycle[list.front()]);
  b.drain();
}

// Stall the op output while a higher instrument's end and then a lower one's are reached
static void ends_wait_in_order(Bench& b) {
  uint64_t end = b.tod + 2000;
  b.open_all({21}, config_ending(end + 1000000));
  b.open_all({20}, config_ending(end - 400));
  b.open_all({12}, config_ending(end));
  b.open_all({3}, config_ending(end + 400));
  b.uncross_order.clear();

  // Fill the op output with records and the execute stage with the first end
  b.ready_prob = 0.0;
  for (int k = 0; k < 2; k++) b.send_record(21, K_ADD);
  b.run_until([&] { return b.tod >= end + 800; }, 20000, "every end reached");

  // Release the output and expect the ends in the order they were reached
  b.ready_prob = 1.0;
  b.run_until([&] { return b.uncross_order.size() == 3; }, 20000, "three uncross ops");
  if (b.uncross_order[0] != 20 || b.uncross_order[1] != 12 || b.uncross_order[2] != 3)
    b.error("uncross order %d, %d, %d, expected 20, 12, 3", b.uncross_order[0], b.uncross_order[1],
            b.uncross_order[2]);
  else
    std::printf("  the ends fired in the order they were reached after the stall\n");
  b.drain();
}

static void hold_overflow(Bench& b) {
  uint64_t end = b.tod + 300;
  b.open_all({31}, config_ending(end + 1000000));
  uint64_t end32 = end + 500;
  b.open_all({32}, config_ending(end32));
  Config c = config_ending(end);
  c.ext_duration = 100000;
  b.open_all({30}, c);
  b.withhold[30] = true;
  b.planned[30].push_back(Outcome{true, true});
  wait_uncross(b, 30);

  // Fill the queue while another instrument keeps flowing
  int flowed = 0;
  for (int k = 0; k < HOLD_DEPTH; k++) {
    b.send_record(30, k % 7 == 0 ? K_CANCEL : K_ADD);
    if (k % 4 == 0) {
      b.send_record(31, K_ADD);
      flowed++;
    }
    b.step();
  }
  b.drain();
  std::printf("  %d records of another instrument passed while the queue filled\n", flowed);
  b.send_command(30, CMD_CONFIGURE);
  for (int k = 0; k < 8; k++) b.send_record(30, K_ADD);
  b.send_record(31, K_CANCEL);
  b.drain();
  b.check_hold(HOLD_DEPTH, HOLD_DEPTH, 8);

  // A record that fires its end into a full queue is rejected behind the uncross token
  if (b.tod + 10 >= end32) b.error("the queue filled too slowly for this case");
  b.run_until([&] { return b.tod + 10 >= end32; }, 5000, "end of 32 approaching");
  b.present_from = b.cycle + 30;
  b.send_record(31, K_ADD);
  b.run_until([&] { return b.tod >= end32 + 5; }, 100, "end of 32 passed");
  b.send_record(32, K_CANCEL);
  b.drain();
  b.check_hold(HOLD_DEPTH, HOLD_DEPTH, 9);

  // Replay in order after the extension, then let new records follow
  b.release(30);
  uint64_t released = b.cycle;
  b.run(200);
  for (int k = 0; k < 5; k++) b.send_record(30, K_ADD);
  b.run_until([&] { return b.model.inst[30].expect.empty(); }, 5000, "replay");
  std::printf("  %d held records replayed in %" PRIu64 " cycles\n", HOLD_DEPTH, b.cycle - released);
  b.drain();
  b.check_hold(0, HOLD_DEPTH, 9);
}

static void close_meets_held(Bench& b) {
  uint64_t end = b.tod + 200;
  b.open_all({40, 41, 42}, config_ending(end));
  b.withhold[40] = true;
  b.withhold[41] = true;
  b.withhold[42] = true;
  wait_uncross(b, 40);
  wait_uncross(b, 41);
  wait_uncross(b, 42);

  // A close between held records, an open held on an uncrossing instrument
  b.set_config(config_ending(b.tod + 100000));
  b.send_record(40, K_ADD);
  b.send_record(40, K_CANCEL);
  b.send_command(40, CMD_CLOSE);
  b.send_record(40, K_ADD);
  b.send_record(40, K_MODIFY);
  b.send_command(41, CMD_OPEN);
  b.send_record(41, K_ADD);
  b.send_command(42, CMD_CONFIGURE);
  b.drain();
  b.check_hold(5, 5, 0);
  if (b.read_phase(40) != PH_UNCROSS) b.error("instrument 40 should be uncrossing");

  b.release(40);
  b.release(41);
  b.release(42);
  b.drain();
  if (b.read_phase(40) != PH_CLOSED) b.error("instrument 40 should be closed");
  if (b.read_phase(41) != PH_CALL) b.error("instrument 41 should be in call again");
  if (b.read_phase(42) != PH_HANDED) b.error("instrument 42 should be handed off");

  // Reopen after hand-off keeps the reference and restarts the count
  b.send_command(42, CMD_OPEN);
  b.drain();
  b.send_record(42, K_ADD);
  b.send_command(41, CMD_CLOSE);
  b.drain();
  b.send_command(41, CMD_CLOSE);
  b.drain();
  b.check_hold(0, 5, 0);
}

static void extension(Bench& b) {
  uint64_t end = b.tod + 200;
  Config c = config_ending(end);
  c.ext_duration = 300;
  c.ext_max = 2;
  c.ext_step = 24;
  b.open_all({50}, c);
  b.planned[50].push_back(Outcome{true, false});
  b.planned[50].push_back(Outcome{true, true});
  b.planned[50].push_back(Outcome{false, false});
  for (int k = 0; k < 3; k++) {
    b.run(60);
    b.send_record(50, K_ADD);
  }
  b.drain();
  for (int round = 0; round < 3; round++) {
    b.run_until(
        [&] {
          const Instrument& s = b.model.inst[50];
          return round < 2 ? (s.phase == PH_EXT && s.count == round + 1) : s.phase == PH_HANDED;
        },
        5000, "extension round");
    b.send_record(50, K_ADD);
    b.send_record(50, K_CANCEL);
    if (round == 0) {
      b.send_command(50, CMD_CONFIGURE);
      b.drain();
      b.send_command(50, CMD_OPEN);
    }
    b.drain();
    int phase = b.read_phase(50);
    std::printf("  round %d: phase %d count %d end %" PRIu64 "\n", round, phase, (int)b.dut->phase_ext_count,
                b.model.inst[50].end);
    if ((int)b.dut->phase_ext_count != b.model.inst[50].count) b.error("phase_ext_count disagrees with the model");
  }
  if (b.read_phase(50) != PH_HANDED) b.error("instrument 50 should be handed off after two extensions");

  // A held record stamped past the extended end fires it again at replay
  uint64_t end2 = b.tod + 200;
  Config d = config_ending(end2);
  d.ext_duration = 100;
  b.open_all({51}, d);
  b.withhold[51] = true;
  b.planned[51].push_back(Outcome{true, true});
  b.planned[51].push_back(Outcome{false, false});
  wait_uncross(b, 51);
  b.send_record(51, K_ADD);
  b.run_until([&] { return b.tod > end2 + 150; }, 5000, "past the extended end");
  b.send_record(51, K_CANCEL);
  b.send_record(51, K_ADD);
  b.drain();
  b.release(51);
  b.drain();
}

static void reset_in_traffic(Bench& b) {
  std::vector<int> list;
  for (int i = 60; i < 70; i++) list.push_back(i);
  b.open_all(list, config_ending(b.tod + 150));
  b.extend_prob = 0.5;
  b.ready_prob = 0.7;
  for (int k = 0; k < 300; k++) {
    if (b.pending.size() < 3) b.send_record(60 + b.rand_below(10), 1 + b.rand_below(3));
    b.step();
  }
  std::printf("  reset with %d held records\n", (int)b.dut->hold_used);
  b.reset(3);
  b.send_record(60, K_ADD);
  b.drain();
  if (b.dut->hold_used != 0 || b.dut->hold_high != 0) b.error("hold counters survived the reset");
  b.open_all({60}, config_ending(b.tod + 100));
  b.send_record(60, K_ADD);
  b.drain();
  b.extend_prob = 0.0;
  b.ready_prob = 1.0;
}

struct RandomPlan {
  int instruments;
  uint64_t cycles;
  uint32_t done_delay_max;
  double extend_prob;
  int ext_max;
  uint64_t ext_duration;
  uint64_t random_window;
};

static void random_traffic(Bench& b, const RandomPlan& plan) {
  b.ready_prob = 0.75;
  b.tok_valid_prob = 0.8;
  b.class_prob = 0.3;
  b.extend_prob = plan.extend_prob;
  b.tod_step_max = 3;
  b.done_delay_max = plan.done_delay_max;
  std::vector<int> all;
  for (int i = 0; i < plan.instruments; i++) all.push_back(i);
  Config c = config_ending(b.tod + 3000);
  c.ext_duration = plan.ext_duration;
  c.ext_max = plan.ext_max;
  c.random_window = plan.random_window;
  c.random_seed = (uint32_t)b.rng();
  b.open_all(all, c);

  const uint64_t margin = 600 + 3 * plan.done_delay_max;
  uint64_t stop = b.cycle + plan.cycles;
  int commands = 0;
  int replayed_uncrosses = 0;
  while (b.cycle < stop) {
    if (b.pending.size() < 3) {
      if (b.chance(0.05)) {
        b.send(b.upstream_reject());
      } else if (b.chance(0.02)) {
        b.send_record(b.rand_below(NUM_INSTRUMENTS), K_RESYNC);
      } else {
        int i = b.rand_below(plan.instruments);
        double r = (b.rng() % 100) / 100.0;
        b.send_record(i, r < 0.6 ? K_ADD : r < 0.95 ? K_CANCEL : K_MODIFY);
      }
    }
    // Commands never race an end, and the staged settings move only when none is in flight
    if (b.chance(0.01)) {
      int i = b.rand_below(plan.instruments);
      Instrument& s = b.model.inst[i];
      bool near_end = ((s.phase == PH_CALL || s.phase == PH_EXT) && s.end < b.tod + margin) ||
          (s.draws > 0 && b.tod < s.scheduled_end + margin) ||
          (s.phase == PH_UNCROSS && s.end + s.ext_duration < b.tod + margin);
      if (!s.cmd_busy && !near_end) {
        if (s.phase == PH_HANDED && b.chance(0.7)) {
          if (!b.any_command_busy()) {
            b.cfg.end = b.tod + 1000 + b.rand_below(3000);
            b.cfg.auction_kind = b.rand_below(3);
            b.send_command(i, CMD_OPEN);
            commands++;
          }
        } else if (s.phase == PH_CLOSED) {
          if (!b.any_command_busy()) {
            b.cfg.end = b.tod + 1000 + b.rand_below(3000);
            b.cfg.auction_kind = b.rand_below(3);
            b.send_command(i, b.chance(0.5) ? CMD_CONFIGURE : CMD_OPEN);
            commands++;
          }
        } else if (b.chance(0.3)) {
          b.send_command(i, CMD_CLOSE);
          commands++;
        } else if (b.chance(0.3)) {
          b.send_command(i, b.chance(0.5) ? CMD_CONFIGURE : CMD_OPEN);
          commands++;
        }
      }
    }
    if (b.model.held > HOLD_DEPTH - 32) b.error("random traffic came too close to a full queue");
    bool was_held = b.dut->hold_used != 0;
    b.step();
    if (was_held && b.dut->hold_used == 0) replayed_uncrosses++;
  }
  b.drain();
  int draws = 0;
  for (const Instrument& s : b.model.inst) draws += s.draws;
  std::printf("  %d ops, %d commands, %zu uncrosses, %d draws, hold high %d, queue emptied %d times, %d closing swaps\n",
              b.ops_seen, commands, b.uncross_order.size(), draws, (int)b.dut->hold_high, replayed_uncrosses, b.swaps);
  if ((int)b.dut->hold_used != b.model.held)
    b.error("hold_used %d, model holds %d", (int)b.dut->hold_used, b.model.held);
  int class_rejects = 0;
  for (const Instrument& s : b.model.inst) class_rejects += s.class_rejects;
  std::printf("  %d records refused for their class\n", class_rejects);
  if (class_rejects == 0) b.error("no record met a class check");
  b.ready_prob = 1.0;
  b.tok_valid_prob = 1.0;
  b.class_prob = 0.0;
  b.extend_prob = 0.0;
  b.tod_step_max = 1;
  b.done_delay_max = 40;
}

// With nothing held and the engine ready, one record passes every cycle
static void throughput(Bench& b) {
  std::vector<int> list;
  for (int i = 80; i < 96; i++) list.push_back(i);
  b.open_all(list, config_ending(b.tod + 1000000));
  const int records = 2000;
  for (int k = 0; k < records; k++) {
    if (k % 50 == 7) b.send(b.upstream_reject());
    else b.send_record(list[b.rand_below(list.size())], k % 3 == 0 ? K_CANCEL : K_ADD);
  }
  uint64_t start = b.cycle;
  b.run_until([&] { return b.pending.empty(); }, 3 * records, "all records taken");
  uint64_t taken = b.cycle - start;
  std::printf("  %d records taken in %" PRIu64 " cycles\n", records, taken);
  if (taken > (uint64_t)records + 8) b.error("record path slower than one per cycle");
  b.drain();
}

// Tokens that break the record path contract still get one answer each
static void malformed_tokens(Bench& b) {
  b.open_all({70}, config_ending(b.tod + 100000));
  for (int kind : {0, 5, 6, 7}) {
    Token t = b.record(70, kind);
    t.kind_raw = kind;
    b.send(t);
    b.send_record(70, K_ADD);
  }
  b.send_command(70, 0);
  b.drain();
  b.send_command(71, 0);
  b.drain();
}


static Config config_random(uint64_t end, uint64_t window, uint32_t seed) {
  Config c = config_ending(end);
  c.random_window = window;
  c.random_seed = seed;
  return c;
}

// Modifies leave as modify ops, wait in an uncross and meet the fire cycle like cancels
static void modify_ops(Bench& b) {
  b.open_all({90}, config_ending(b.tod + 100000));
  for (int k = 0; k < 6; k++) b.send_record(90, k % 2 ? K_MODIFY : K_ADD);
  b.drain();

  const int first = 100;
  const int offsets = 9;
  uint64_t base = b.tod + 2000;
  for (int k = 0; k < offsets; k++) {
    b.open_all({first + k}, config_ending(base + 40 * k));
    b.planned[first + k].push_back(Outcome{true, k % 2 == 0});
  }
  for (int k = 0; k < offsets; k++) {
    uint64_t end = base + 40 * k;
    int offset = k - 3;
    b.run_until([&] { return (int64_t)b.tod >= (int64_t)end + offset; }, 5000, "offset");
    b.send_record(first + k, K_MODIFY);
    b.step();
    b.send_record(first + k, K_MODIFY);
  }
  b.drain();

  // Held modifies replay in arrival order among cancels and adds
  b.open_all({109}, config_ending(b.tod + 200));
  b.withhold[109] = true;
  wait_uncross(b, 109);
  for (int k = 0; k < 9; k++) b.send_record(109, k % 3 + 1);
  b.drain();
  b.check_hold(9, 9, 0);
  b.release(109);
  b.drain();
  b.check_hold(0, 9, 0);
  std::printf("  modifies sent from 3 cycles before to 5 cycles after each end, and 3 held\n");
}

// A draw moves the end, records between the two ends join the auction, and the uncross follows
// the drawn end as any end
static void random_end_draw(Bench& b) {
  const uint32_t seed = 0x9E3779B9u;
  const uint64_t window = 700;
  uint64_t end = b.tod + 400;
  b.open_all({110}, config_random(end, window, seed));
  uint64_t drawn = end + draw_offset(seed, window);
  uint64_t reached = 0;
  int sent = 0;
  b.run_until(
      [&] {
        if (b.tod == drawn) reached = b.cycle;
        if (b.model.inst[110].phase == PH_UNCROSS) return true;
        if (b.tod % 23 == 0 && b.pending.empty()) {
          b.send_record(110, sent % 3 + 1);
          sent++;
        }
        return false;
      },
      5000, "drawn end");
  wait_uncross(b, 110);
  if (b.model.inst[110].draws != 1) b.error("instrument 110 drew %d times", b.model.inst[110].draws);
  if (reached == 0) b.error("time never equalled the drawn end");
  else if (b.uncross_cycle[110] - reached > 8)
    b.error("drawn end fired %" PRIu64 " cycles after the time reached it", b.uncross_cycle[110] - reached);
  std::printf("  scheduled %" PRIu64 ", drawn %" PRIu64 ", %d records around both ends, uncross %" PRIu64
              " cycles after the drawn end\n",
              end, drawn, sent, b.uncross_cycle[110] - reached);
  b.drain();

  // The LFSR carries over to the next call, and an extension's end is not drawn
  b.planned[110].push_back(Outcome{true, true});
  b.planned[110].push_back(Outcome{false, false});
  b.set_config(config_random(b.tod + 300, 1, 5));
  b.send_command(110, CMD_OPEN);
  b.drain();
  b.run_until([&] { return b.model.inst[110].phase == PH_HANDED && b.model.inst[110].expect.empty(); },
              5000, "second auction");
  if (b.model.inst[110].draws != 2) b.error("instrument 110 drew %d times in two calls", b.model.inst[110].draws);
  b.drain();
}

// A window of 1 draws an offset of 0, which fires at once
static void random_end_zero_offset(Bench& b) {
  uint64_t end = b.tod + 300;
  b.open_all({111}, config_random(end, 1, 0));
  b.run_until([&] { return b.tod >= end; }, 5000, "end");
  uint64_t reached = b.cycle;
  wait_uncross(b, 111);
  std::printf("  offset 0 uncross %" PRIu64 " cycles after the scheduled end\n", b.uncross_cycle[111] - reached);
  if (b.uncross_cycle[111] - reached > 24) b.error("a zero offset draw did not fire at once");
  if (b.model.inst[111].draws != 1) b.error("instrument 111 drew %d times", b.model.inst[111].draws);
  b.drain();
}

// The widest window and a scheduled end whose low half carries into the high half
static void random_end_wide(Bench& b) {
  b.tod = 0x1FFFFFF00ull;
  uint64_t end = b.tod + 0xD0;
  b.open_all({112}, config_random(end, (1ull << 40) - 1, 0xFFFFFFFFu));
  b.run_until([&] { return b.model.inst[112].draws == 1 && b.model.inst[112].expect.empty(); }, 5000, "draw");
  std::printf("  drawn end %016" PRIx64 "\n", b.model.inst[112].end);
  b.send_command(112, CMD_CLOSE);
  b.drain();
  if (b.read_phase(112) != PH_CLOSED) b.error("instrument 112 should be closed");
}

// Every instrument reaches its scheduled end in one cycle, each with its own seed
static void random_ends_one_cycle(Bench& b) {
  for (int i = 0; i < NUM_INSTRUMENTS; i++) {
    b.set_config(config_random(0, 2500, 0x1000u + 77u * i));
    b.send_command(i, CMD_CONFIGURE);
    b.drain();
  }
  uint64_t end = b.tod + 3000;
  b.set_config(config_random(end, 2500, 0));
  for (int i = 0; i < NUM_INSTRUMENTS; i++) b.send_command(i, CMD_OPEN);
  b.drain();
  b.uncross_order.clear();
  b.run_until([&] { return (int)b.uncross_order.size() == NUM_INSTRUMENTS; }, 20000, "all uncross ops");
  b.drain();
  int draws = 0;
  for (int i = 0; i < NUM_INSTRUMENTS; i++) draws += b.model.inst[i].draws;
  std::printf("  %d draws and %zu uncrosses\n", draws, b.uncross_order.size());
  if (draws != NUM_INSTRUMENTS) b.error("%d draws for %d scheduled ends", draws, NUM_INSTRUMENTS);
}

// Records sent around the scheduled end of instruments that draw
static void records_around_draw(Bench& b) {
  const int first = 113;
  const int offsets = 9;
  uint64_t base = b.tod + 2000;
  for (int k = 0; k < offsets; k++) {
    b.open_all({first + k}, config_random(base + 60 * k, 30 + 5 * k, 0x3000u + k));
    b.planned[first + k].push_back(Outcome{false, false});
  }
  for (int k = 0; k < offsets; k++) {
    uint64_t end = base + 60 * k;
    int offset = k - 3;
    b.run_until([&] { return (int64_t)b.tod >= (int64_t)end + offset; }, 5000, "offset");
    b.send_record(first + k, K_CANCEL);
    b.step();
    b.send_record(first + k, K_MODIFY);
    b.step();
    b.send_record(first + k, K_ADD);
  }
  b.drain();
  for (int k = 0; k < offsets; k++)
    if (b.model.inst[first + k].draws != 1) b.error("instrument %d drew %d times", first + k, b.model.inst[first + k].draws);
  std::printf("  records sent from 3 cycles before to 5 cycles after each scheduled end\n");
}

// A cancel, a modify and an add sent in the cycles around each drawn end
static void cancel_at_drawn_end(Bench& b) {
  const int first = 60;
  const int offsets = 9;
  uint64_t base = b.tod + 2000;
  std::vector<uint64_t> drawn;
  for (int k = 0; k < offsets; k++) {
    uint32_t seed = 0x5000u + 977u * k;
    uint64_t window = 40 + 7 * k;
    b.open_all({first + k}, config_random(base + 100 * k, window, seed));
    drawn.push_back(base + 100 * k + draw_offset(seed, window));
    b.planned[first + k].push_back(Outcome{false, false});
  }
  for (int k = 0; k < offsets; k++) {
    int offset = k - 3;
    b.run_until([&] { return (int64_t)b.tod >= (int64_t)drawn[k] + offset; }, 5000, "offset");
    b.send_record(first + k, K_CANCEL);
    b.step();
    b.send_record(first + k, K_MODIFY);
    b.step();
    b.send_record(first + k, K_ADD);
  }
  b.drain();
  for (int k = 0; k < offsets; k++)
    if (b.model.inst[first + k].draws != 1) b.error("instrument %d drew %d times", first + k, b.model.inst[first + k].draws);
  std::printf("  records sent from 3 cycles before to 5 cycles after each drawn end\n");
}

// Records that meet draws wait for them and never take a slot of a full hold queue
static void draws_with_full_queue(Bench& b) {
  uint64_t end = b.tod + 300;
  Config c = config_ending(end);
  c.ext_duration = 1000000;
  b.open_all({127}, c);
  b.withhold[127] = true;
  b.planned[127].push_back(Outcome{true, true});
  wait_uncross(b, 127);
  for (int k = 0; k < HOLD_DEPTH; k++) {
    b.send_record(127, K_ADD);
    b.step();
  }
  b.drain();
  b.check_hold(HOLD_DEPTH, HOLD_DEPTH, 0);

  const int count = 24;
  for (int i = 0; i < count; i++) {
    b.set_config(config_random(0, 400, 0x9E3779B9u * (i + 1)));
    b.send_command(i, CMD_CONFIGURE);
    b.drain();
  }
  uint64_t end2 = b.tod + 2000;
  b.set_config(config_random(end2, 400, 0));
  for (int i = 0; i < count; i++) b.send_command(i, CMD_OPEN);
  b.drain();
  // Keep the uncrosses open while records arrive, so none meets a hand-off
  for (int i = 0; i < count; i++) b.withhold[i] = true;
  b.run_until([&] { return b.tod + 4 >= end2; }, 5000, "scheduled end");
  for (int k = 0; k < 160; k++) {
    b.send_record(k % count, k % 5 == 0 ? K_CANCEL : k % 5 == 1 ? K_MODIFY : K_ADD);
    b.step();
  }
  b.drain();
  int draws = 0;
  for (int i = 0; i < count; i++) draws += b.model.inst[i].draws;
  std::printf("  %d draws with the hold queue full, %d records rejected for a full queue after an uncross\n", draws,
              b.model.overflows);
  if (draws != count) b.error("%d draws for %d scheduled ends", draws, count);
  b.check_hold(HOLD_DEPTH, HOLD_DEPTH, b.model.overflows);
  for (int i = 0; i < count; i++) b.release(i);
  b.release(127);
  b.drain();
}

// Commands written in the cycles around an end are applied before it or held to the replay
static void commands_meet_end(Bench& b, bool random) {
  const int cmds[3] = {CMD_CLOSE, CMD_OPEN, CMD_CONFIGURE};
  const int low = -12;
  const int high = 8;
  const uint32_t seed = 0x80000000u;
  const uint64_t window = 1000;
  b.model.race_window = 64;
  int instr = 0;
  int before_at[32] = {};
  int after_at[32] = {};
  int no_uncross = 0;
  for (int c = 0; c < 3; c++) {
    for (int offset = low; offset <= high; offset++, instr++) {
      uint64_t end = b.tod + 300;
      Config cfg = random ? config_random(end, window, seed) : config_ending(end);
      cfg.ext_duration = 100;
      b.open_all({instr}, cfg);
      if (offset % 2) b.planned[instr].push_back(Outcome{true, true});
      b.planned[instr].push_back(Outcome{false, false});
      int before = b.model.cmd_before;
      size_t uncrosses = b.uncross_order.size();
      b.run_until([&] { return (int64_t)b.tod >= (int64_t)end + offset; }, 5000, "offset");
      b.send_command(instr, cmds[c]);
      b.drain();
      bool applied_before = b.model.cmd_before > before;
      (applied_before ? before_at : after_at)[offset - low]++;
      if (offset <= -8 && !applied_before) b.error("command %d sent %d ns before the end was held", cmds[c], -offset);
      if (offset >= 6 && applied_before && !random)
        b.error("command %d sent %d ns after the end was applied before it", cmds[c], offset);
      if (random && !applied_before) b.error("command %d was held across a draw", cmds[c]);
      if (cmds[c] == CMD_CLOSE && applied_before) {
        if (b.uncross_order.size() != uncrosses) b.error("an uncross ran after a close applied in call");
        no_uncross++;
      }
      if (b.read_phase(instr) == PH_CALL || b.read_phase(instr) == PH_EXT) {
        b.send_command(instr, CMD_CLOSE);
        b.drain();
      }
    }
  }
  std::printf("  offset:  ");
  for (int offset = low; offset <= high; offset++) std::printf("%3d", offset);
  std::printf("\n  before:  ");
  for (int offset = low; offset <= high; offset++) std::printf("%3d", before_at[offset - low]);
  std::printf("\n  held:    ");
  for (int offset = low; offset <= high; offset++) std::printf("%3d", after_at[offset - low]);
  std::printf("\n  %d races decided before the fire, %d after, %d closes with no uncross\n", b.model.races_before,
              b.model.races_after, no_uncross);
  if (random && b.model.races_after == 0) b.error("no command met a draw");
  if (!random && (b.model.races_before == 0 || b.model.races_after == 0))
    b.error("the offsets did not reach both orders of a race");
  b.model.race_window = 0;
}

// Configures hand the indicative interval on, and the open flags follow the phase
static void indicative_settings(Bench& b) {
  Config c = config_ending(b.tod + 400);
  c.ind_interval = 0xDEADBEEFu;
  b.open_all({120, 121}, c);
  if (b.ind_cfg_seen != 2) b.error("%d indicative settings for two configures", b.ind_cfg_seen);
  if (!b.open_bit(120) || !b.open_bit(121) || b.open_bit(122)) b.error("instr_open does not show the calls");
  b.withhold[120] = true;
  wait_uncross(b, 120);
  b.drain();
  if (b.open_bit(120)) b.error("instr_open set in the uncross");
  b.release(120);
  b.drain();
  if (b.open_bit(120)) b.error("instr_open set after hand-off");
  c.ind_interval = 0;
  b.set_config(c);
  b.send_command(120, CMD_CONFIGURE);
  b.drain();
  b.send_command(121, CMD_CLOSE);
  b.drain();
  b.send_command(121, CMD_CONFIGURE);
  b.drain();
  if (b.ind_cfg_seen != 3) b.error("%d indicative settings for three applied configures", b.ind_cfg_seen);
}

static Config config_kind(uint64_t end, int auction_kind) {
  Config c = config_ending(end);
  c.auction_kind = auction_kind;
  return c;
}

// Every class at every place in each auction kind, with the kind read back in PHASE
static void class_checks_each_kind(Bench& b) {
  const int first = 0;
  for (int kind = AUCTION_OPENING; kind <= AUCTION_VOLATILITY; kind++)
    b.open_all({first + kind}, config_kind(b.tod + 1000000, kind));
  for (int kind = AUCTION_OPENING; kind <= AUCTION_VOLATILITY; kind++) {
    if (b.read_kind(first + kind) != kind) b.error("instrument %d reads kind %d, opened as %d", first + kind,
                                                   b.read_kind(first + kind), kind);
    for (int order_class = CLASS_REGULAR; order_class <= CLASS_IO; order_class++) {
      for (int place = PLACE_IN_BAND; place <= PLACE_MARKET; place++) {
        if (order_class == CLASS_IO && place == PLACE_MARKET) continue;
        b.send(b.class_record(first + kind, K_ADD, order_class, place));
        b.send(b.class_record(first + kind, K_MODIFY, order_class, place));
      }
    }
    b.send_record(first + kind, K_CANCEL);
  }
  b.drain();
  int rejects = 0;
  for (int kind = AUCTION_OPENING; kind <= AUCTION_VOLATILITY; kind++) rejects += b.model.inst[first + kind].class_rejects;
  std::printf("  %d of 66 adds and modifies refused for their class\n", rejects);
  // Opening: CO at 4 places and IO through and outside; closing: IO through and outside; volatility: CO and IO
  if (rejects != 2 * (6 + 2 + 7)) b.error("%d class rejects, expected 30", rejects);
}

// DR-38 at the phase check: the class code comes before anything the book decides, and after
// INSTR_STATE and HOLD_FULL
static void dr38_class_check_order(Bench& b) {
  uint64_t end = b.tod + 300;
  b.open_all({34}, config_kind(end + 1000000, AUCTION_OPENING));
  Config c = config_kind(end, AUCTION_OPENING);
  c.ext_duration = 100000;
  b.open_all({33}, c);

  // A CO add in an opening call leaves as a reject with code 23, never as an add for the book
  // to refuse as a duplicate
  Token co = b.class_record(34, K_ADD, CLASS_CO, PLACE_IN_BAND);
  b.send(co);
  b.send(co);
  b.send(b.class_record(34, K_ADD, CLASS_IO, PLACE_OUTSIDE));
  b.drain();
  if (b.model.inst[34].class_rejects != 3) b.error("instrument 34 counted %d class rejects", b.model.inst[34].class_rejects);

  // A CO add on a closed instrument is refused for its state
  b.send(b.class_record(35, K_ADD, CLASS_CO, PLACE_IN_BAND));
  b.drain();

  // With the hold queue full the same records are refused with HOLD_FULL
  b.withhold[33] = true;
  b.planned[33].push_back(Outcome{true, true});
  wait_uncross(b, 33);
  for (int k = 0; k < HOLD_DEPTH; k++) {
    b.send_record(33, K_ADD);
    b.step();
  }
  b.drain();
  b.send(b.class_record(33, K_ADD, CLASS_CO, PLACE_IN_BAND));
  b.send(b.class_record(33, K_MODIFY, CLASS_IO, PLACE_THROUGH));
  b.drain();
  b.check_hold(HOLD_DEPTH, HOLD_DEPTH, 2);
  if (b.model.inst[33].class_rejects != 0) b.error("a class code came ahead of HOLD_FULL");
  b.release(33);
  b.drain();
  b.check_hold(0, HOLD_DEPTH, 2);
}

// Held CO and IO records are checked at their replay against the kind then in force
static void held_class_records_across_open(Bench& b) {
  struct Round {
    int old_kind;
    bool reopen;
    int new_kind;
  };
  const Round rounds[] = {
      {AUCTION_OPENING, true, AUCTION_CLOSING},
      {AUCTION_CLOSING, true, AUCTION_VOLATILITY},
      {AUCTION_VOLATILITY, true, AUCTION_OPENING},
      {AUCTION_CLOSING, false, AUCTION_CLOSING},
  };
  int instr = 36;
  for (const Round& r : rounds) {
    b.open_all({instr}, config_kind(b.tod + 200, r.old_kind));
    b.withhold[instr] = true;
    wait_uncross(b, instr);
    if (r.reopen) {
      b.set_config(config_kind(b.tod + 1000000, r.new_kind));
      b.send_command(instr, CMD_OPEN);
    }
    for (int order_class = CLASS_REGULAR; order_class <= CLASS_IO; order_class++) {
      b.send(b.class_record(instr, K_ADD, order_class, PLACE_IN_BAND));
      b.send(b.class_record(instr, K_MODIFY, order_class, PLACE_THROUGH));
    }
    b.send_record(instr, K_CANCEL);
    b.drain();
    b.check_hold(7, 7, 0);
    b.release(instr);
    b.drain();
    int kind = b.read_kind(instr);
    std::printf("  kind %d, %s, kind %d after replay, %d class rejects\n", r.old_kind,
                r.reopen ? "open held ahead" : "no open held", kind, b.model.inst[instr].class_rejects);
    if (kind != (r.reopen ? r.new_kind : r.old_kind)) b.error("instrument %d reads kind %d after replay", instr, kind);
    instr++;
  }

  // A held CO record replayed in an extension meets the unchanged kind
  b.open_all({instr}, config_kind(b.tod + 200, AUCTION_OPENING));
  b.withhold[instr] = true;
  b.planned[instr].push_back(Outcome{true, false});
  wait_uncross(b, instr);
  b.send(b.class_record(instr, K_ADD, CLASS_CO, PLACE_MARKET));
  b.send(b.class_record(instr, K_ADD, CLASS_IO, PLACE_IN_BAND));
  b.drain();
  b.release(instr);
  b.drain();
  if (b.read_phase(instr) != PH_EXT) b.error("instrument %d should be in extension", instr);
  if (b.model.inst[instr].class_rejects != 1) b.error("%d class rejects in the extension", b.model.inst[instr].class_rejects);
}

// A refused or failed OPEN keeps the kind; only an OPEN that completes without a fault takes a new one
static void kind_kept_by_failed_open(Bench& b) {
  b.open_all({45}, config_kind(b.tod + 1000000, AUCTION_CLOSING));
  b.set_config(config_kind(b.tod + 1000000, AUCTION_VOLATILITY));
  b.send_command(45, CMD_OPEN);
  b.drain();
  b.send_command(46, CMD_OPEN, RES_BAD_CONFIG);
  b.drain();
  if (b.read_kind(45) != AUCTION_CLOSING) b.error("a bad-state OPEN changed the kind");
  if (b.read_kind(46) != AUCTION_OPENING) b.error("a bad-configuration OPEN changed the kind");
  b.send(b.class_record(45, K_ADD, CLASS_CO, PLACE_IN_BAND));
  b.send_command(45, CMD_CLOSE);
  b.drain();
  if (b.read_kind(45) != AUCTION_CLOSING) b.error("a close changed the kind");
}

static std::vector<TestCase> test_cases() {
  return {
      {"first_cycle_after_reset", first_cycle_after_reset},
      {"dr11_commands_closed_call_close_reopen", commands_closed_and_call},
      {"dr09_end_by_time", end_by_time},
      {"end_by_late_record", end_by_late_record},
      {"dr06_stamp_front_one_before_at_after_end", stamp_front_rule},
      {"cancel_add_around_fire", records_around_fire},
      {"two_ends_one_cycle", [](Bench& b) { ends_in_one_cycle(b, 2); }},
      {"all_ends_one_cycle", [](Bench& b) { ends_in_one_cycle(b, NUM_INSTRUMENTS); }},
      {"ends_wait_in_order", ends_wait_in_order},
      {"hold_overflow_and_replay", hold_overflow},
      {"dr12_close_meets_held_records_dr11_reopen", close_meets_held},
      {"extension_collar_and_end", extension},
      {"reset_in_traffic", reset_in_traffic},
      {"malformed_tokens", malformed_tokens},
      {"throughput_one_per_cycle", throughput},
      {"modify_ops_held_and_at_fire", modify_ops},
      {"random_end_draw_and_carry", random_end_draw},
      {"random_end_zero_offset", random_end_zero_offset},
      {"random_end_wide_window", random_end_wide},
      {"random_ends_one_cycle", random_ends_one_cycle},
      {"records_around_draw", records_around_draw},
      {"cancel_at_drawn_end", cancel_at_drawn_end},
      {"draws_with_full_hold_queue", draws_with_full_queue},
      {"commands_meet_end", [](Bench& b) { commands_meet_end(b, false); }},
      {"commands_meet_draw", [](Bench& b) { commands_meet_end(b, true); }},
      {"indicative_settings_and_open_flags", indicative_settings},
      {"class_checks_each_kind", class_checks_each_kind},
      {"dr38_class_check_order", dr38_class_check_order},
      {"held_class_records_across_open", held_class_records_across_open},
      {"kind_kept_by_failed_open", kind_kept_by_failed_open},
      {"random_traffic", [](Bench& b) { random_traffic(b, RandomPlan{NUM_INSTRUMENTS, 30000, 120, 0.4, 2, 500, 0}); }},
      {"random_hold_pressure", [](Bench& b) { random_traffic(b, RandomPlan{16, 30000, 500, 0.6, 3, 300, 0}); }},
      {"random_traffic_random_ends",
       [](Bench& b) { random_traffic(b, RandomPlan{32, 30000, 200, 0.4, 2, 400, 900}); }},
  };
}
