// End-of-test check: every frame seen has exactly one verdict counter, and every alert record
// and mirror copy made is written or dropped with a count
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

// PRS_FRAME against VDT_PASS and the six VDT_DROP_* counters. A held frame is counted by mw_vdt
// only when it is re-injected, so frames still held are added as TRO_HELD - TRO_REINJ -
// TRO_HELD_ERR, and held frames lost to a DRAM error response as TRO_HELD_ERR. A frame that a
// hold timeout drops without a re-injection is among those still held, as its verdict.
// Then VDT_ALERT = HIF_ALERT + HIF_ALERT_DROP and VDT_MIRROR =
// VDT_MIRROR_BUSY + HIF_MIRROR + HIF_MIRROR_DROP. The block may still be busy when a test
// ends, so a difference is read again once after 20,000 cycles.
inline void check_verdict_sum(Bench& bench) {
  if (bench.timed_out) {
    bench.failures.add("verdict counter sum not checked: the test stopped on its watchdog");
    return;
  }
  enum { kFrame, kPass, kRule, kBlocked, kBad, kParse, kFail, kTcp, kHeld, kReinj, kHeldErr, kHeldDrop, kAlert,
         kAlertWritten, kAlertDropped, kMirror, kMirrorBusy, kMirrorWritten, kMirrorDropped, kCount };
  static const int kIndices[kCount] = {0, 38, 39, 40, 41, 42, 43, 54, 55, 57, 60, 62, 44, 46, 47, 45, 93, 48, 49};
  static const char* kNames[kCount] = {
      "PRS_FRAME",  "VDT_PASS",  "VDT_DROP_RULE",    "VDT_DROP_BLOCKED", "VDT_DROP_FRAME", "VDT_DROP_PARSE",
      "VDT_DROP_FAIL", "VDT_DROP_TCP", "TRO_HELD",   "TRO_REINJ",        "TRO_HELD_ERR",   "TRO_HELD_DROP",
      "VDT_ALERT",  "HIF_ALERT", "HIF_ALERT_DROP", "VDT_MIRROR",  "VDT_MIRROR_BUSY",  "HIF_MIRROR",
      "HIF_MIRROR_DROP"};
  static unsigned calls = 0;
  try {
    for (int attempt = 0; attempt < 2; attempt++) {
      uint64_t v[kCount];
      for (int i = 0; i < kCount; i++)
        v[i] = counter_pair(bench, kIndices[i], ((i + calls) & 1) != 0, (i + calls) % 3 == 0);
      calls++;
      auto text = [&](int from, int to) {
        std::string line;
        for (int i = from; i <= to; i++) line += std::string(" ") + kNames[i] + "=" + std::to_string(v[i]);
        return line;
      };
      uint64_t verdicts = v[kPass] + v[kRule] + v[kBlocked] + v[kBad] + v[kParse] + v[kFail] + v[kTcp];
      std::vector<std::string> lines;
      if (v[kHeld] < v[kReinj] + v[kHeldErr]) {
        lines.push_back("TRO_REINJ + TRO_HELD_ERR is above TRO_HELD:" + text(kHeld, kHeldDrop));
      } else if (v[kFrame] != verdicts + v[kHeld] - v[kReinj]) {
        uint64_t still_held = v[kHeld] - v[kReinj] - v[kHeldErr];
        lines.push_back("verdict counters: PRS_FRAME " + std::to_string(v[kFrame]) + " is not the sum of" +
                        text(kPass, kHeldDrop) + " (verdicts " + std::to_string(verdicts) + ", still held " +
                        std::to_string(still_held) + ", lost " + std::to_string(v[kHeldErr]) + ")");
      }
      if (v[kAlert] != v[kAlertWritten] + v[kAlertDropped])
        lines.push_back("alert counters: VDT_ALERT is not HIF_ALERT + HIF_ALERT_DROP:" + text(kAlert, kAlertDropped));
      if (v[kMirror] != v[kMirrorBusy] + v[kMirrorWritten] + v[kMirrorDropped])
        lines.push_back("mirror counters: VDT_MIRROR is not VDT_MIRROR_BUSY + HIF_MIRROR + HIF_MIRROR_DROP:" +
                        text(kMirror, kMirrorDropped));
      if (lines.empty()) return;
      if (attempt == 0) {
        bench.run(20000);
        continue;
      }
      for (const std::string& line : lines) bench.failures.add(line);
    }
  } catch (const std::exception& e) {
    bench.failures.add(std::string("verdict counter sum not checked: ") + e.what());
  }
}

}  // namespace tb
