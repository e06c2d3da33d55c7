// End-of-test check: every frame seen has exactly one verdict counter
#pragma once

#include <string>

#include "bench.h"

namespace tb {

// One counter over AXI4-Lite, the two halves in the order given. A read of a register that is
// not a counter may come between the halves and must not end the pair.
inline uint64_t counter_pair(Bench& bench, int index, bool high_first, bool status_between) {
  uint32_t low_address = reg::kCounterBase + 8 * uint32_t(index);
  uint32_t first = bench.read(high_first ? low_address + 4 : low_address);
  if (status_between) bench.read(reg::kStatus);
  uint32_t second = bench.read(high_first ? low_address : low_address + 4);
  return high_first ? (uint64_t(first) << 32 | second) : (uint64_t(second) << 32 | first);
}

// PRS_FRAME against the six VDT_DROP_* counters, VDT_DROP_TCP and VDT_PASS. A held frame is
// counted by mw_vdt only when it is re-injected, or by TRO_HELD_DROP alone, so frames still held
// are added as TRO_HELD - TRO_REINJ - TRO_HELD_DROP. The block may still be busy when a test
// ends, so a difference is read again once after 20,000 cycles.
inline void check_verdict_sum(Bench& bench) {
  if (bench.timed_out) {
    bench.failures.add("verdict counter sum not checked: the test stopped on its watchdog");
    return;
  }
  static const int kIndices[] = {0, 38, 39, 40, 41, 42, 43, 54, 55, 57, 62};
  static const char* kNames[] = {"PRS_FRAME",        "VDT_PASS",        "VDT_DROP_RULE",  "VDT_DROP_BLOCKED",
                                 "VDT_DROP_FRAME",   "VDT_DROP_PARSE",  "VDT_DROP_FAIL",  "VDT_DROP_TCP",
                                 "TRO_HELD",         "TRO_REINJ",       "TRO_HELD_DROP"};
  static unsigned calls = 0;
  try {
    for (int attempt = 0; attempt < 2; attempt++) {
      uint64_t v[11];
      for (int i = 0; i < 11; i++)
        v[i] = counter_pair(bench, kIndices[i], ((i + calls) & 1) != 0, (i + calls) % 3 == 0);
      calls++;
      uint64_t verdicts = v[1] + v[2] + v[3] + v[4] + v[5] + v[6] + v[7];
      uint64_t still_held = v[8] - v[9] - v[10];
      if (v[8] < v[9] + v[10]) {
        bench.failures.add("TRO_HELD " + std::to_string(v[8]) + " is below TRO_REINJ " + std::to_string(v[9]) +
                           " plus TRO_HELD_DROP " + std::to_string(v[10]));
        return;
      }
      if (v[0] == verdicts + v[10] + still_held) return;
      if (attempt == 0) {
        bench.run(20000);
        continue;
      }
      std::string line = "verdict counters: PRS_FRAME " + std::to_string(v[0]) + " is not the sum of";
      for (int i = 1; i < 11; i++) line += std::string(" ") + kNames[i] + "=" + std::to_string(v[i]);
      line += " (verdicts " + std::to_string(verdicts) + ", dropped held " + std::to_string(v[10]) +
              ", still held " + std::to_string(still_held) + ")";
      bench.failures.add(line);
    }
  } catch (const std::exception& e) {
    bench.failures.add(std::string("verdict counter sum not checked: ") + e.what());
  }
}

}  // namespace tb
