// Top-level testbench: clock, reset, port models, AXI4-Lite driver and host-side software
#pragma once

#include <chrono>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmw_top.h"
#include "compile/mw_compile.h"
#include "models.h"
#include "verilated.h"

namespace tb {

// register offsets, as mw_csr_map.vh
namespace reg {
constexpr uint32_t kId = 0x0000, kStatus = 0x0004, kControl = 0x0008, kEpoch = 0x000C;
constexpr uint32_t kParseAction = 0x0010, kFailMode = 0x0014, kTickDiv = 0x0028;
constexpr uint32_t kDirBaseLo = 0x0040, kCtxBaseLo = 0x0048, kSetBaseLo = 0x0050;
constexpr uint32_t kHeldBaseLo = 0x0058, kStashBaseLo = 0x0060, kBucketsLog2 = 0x0068;
constexpr uint32_t kFlowStart = 0x006C;
constexpr uint32_t kAlertBaseLo = 0x0080, kAlertBaseHi = 0x0084, kAlertSizeLog2 = 0x0088;
constexpr uint32_t kAlertProd = 0x008C, kAlertCons = 0x0090, kIrqCount = 0x0094, kIrqTimer = 0x0098;
constexpr uint32_t kIrqStatus = 0x009C, kIrqEnable = 0x00A0;
constexpr uint32_t kTblSelect = 0x0100, kTblAddr = 0x0104, kTblCommand = 0x0108, kTblData0 = 0x0140;
constexpr uint32_t kCounterBase = 0x1000;
}  // namespace reg

struct DramLayout {
  uint64_t dir = 0x0000000000ull;
  uint64_t ctx = 0x0100000000ull;
  uint64_t set = 0x0200000000ull;
  uint64_t held = 0x0400000000ull;
  uint64_t stash = 0x0600000000ull;
  int buckets_log2 = 10;
};

struct AlertRing {
  uint64_t base = 0x10000000ull;
  int size_log2 = 10;
  uint32_t consumed = 0;
  std::vector<std::array<uint8_t, 64>> records;
  uint64_t interrupts = 0;
  uint32_t irq_count = 1;
  uint32_t irq_timer = 4;
};

class Bench {
 public:
  Bench(uint64_t seed, uint64_t watchdog_cycles, double watchdog_seconds = 100.0);
  ~Bench();

  Vmw_top* top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  Failures failures;
  Mac mac;
  Switch egress;
  Dram dram;
  Host host;
  AlertRing ring;
  std::mt19937_64 rng;
  bool reset_asserted = false;
  bool timed_out = false;
  std::function<void()> on_cycle;  // called after each clock edge

  // one clock cycle with every model
  void step();
  void run(uint64_t cycles);
  void reset(uint64_t cycles);

  // AXI4-Lite, blocking; a write with partial strobes is allowed
  void write(uint32_t address, uint32_t data, uint32_t strobes = 0xF);
  uint32_t read(uint32_t address);
  uint64_t counter(int index);
  std::array<uint64_t, 64> counters();
  bool wait_for(const std::function<bool()>& done, uint64_t cycles);

  // bring-up: DRAM regions, FLOW_START, INIT_DONE, alert ring
  bool bring_up(const DramLayout& layout, uint64_t timeout);
  // table image through TBL_* registers, only changed data words rewritten
  void program(const std::vector<mwc::TableWrite>& writes, int bank);
  uint64_t table_writes = 0;

  // interrupt handler: consume records up to ALERT_PROD
  void service_alerts();

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmw_top> top_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 0;
  bool assertion_seen_ = false;
  double watchdog_seconds_ = 100.0;
  std::chrono::steady_clock::time_point started_;
  struct LiteFires {
    bool aw = false, w = false, b = false, ar = false, r = false;
    uint32_t bresp = 0, rresp = 0, rdata = 0;
  } lite_;
  bool shadow_valid_ = false;
  uint32_t shadow_select_ = 0;
  std::array<uint32_t, 16> shadow_data_{};
};

}  // namespace tb
