// Decision timing of ends against the budget
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace tb {

class Harness;

// One end as the ports show it
struct EndTiming {
  int instrument = 0;
  uint64_t end = 0;
  int distinct = 0;           // L when the end is reached
  uint64_t reach_cycle = 0;   // cycle in which time of day reached the end
  uint64_t result_cycle = 0;  // cycle of the auction result or extension notice
  bool in_scan = false;       // an earlier end's result was not yet seen
  int waiting = 0;            // results seen with no report, export or state message yet
  bool held = false;          // the budget holds for this end
  uint64_t latency = 0;       // cycles from the end to the result's first beat
};

// Decide from the egress log since a place which ends the budget holds for, and time them
void judge_ends(const Harness& h, size_t mark, std::vector<EndTiming>& ends);

// Worst figures of a group of ends
struct EndGroup {
  int ends = 0;
  int held = 0;
  int over = 0;
  long excess = -1000000;
  uint64_t latency = 0;
  int distinct = 0;
  void add(const EndGroup& other);
};

// Print each end, check every held end against L + 64 and give the group's figures
EndGroup hold_ends(Harness& h, const std::string& what, const std::vector<EndTiming>& ends);
void report_group(Harness& h, const std::string& what, const EndGroup& group);

}  // namespace tb
