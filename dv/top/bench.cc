// Top-level testbench: clock, reset, port models, AXI4-Lite driver and host-side software

#include "bench.h"

#include <cstdio>

namespace tb {

Bench::Bench(uint64_t seed, uint64_t watchdog_cycles, double watchdog_seconds)
    : rng(seed), watchdog_(watchdog_cycles), watchdog_seconds_(watchdog_seconds) {
  started_ = std::chrono::steady_clock::now();
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->fatalOnError(false);
  context_->randSeed(int(seed & 0x7FFFFFFF));
  top_ = std::make_unique<Vmw_top>(context_.get());
  egress.failures = &failures;
  dram.failures = &failures;
  host.failures = &failures;
  dram.seed = seed;
  Vmw_top* t = top_.get();
  t->clk = 0;
  t->rst_n = 1;
  t->eval();
  t->rst_n = 0;
  t->s_axis_tvalid = 0;
  t->m_axis_tready = 0;
  t->s_axil_awvalid = 0;
  t->s_axil_wvalid = 0;
  t->s_axil_bready = 0;
  t->s_axil_arvalid = 0;
  t->s_axil_rready = 0;
  t->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::step() {
  Vmw_top* t = top_.get();
  if (cycle_ >= watchdog_) {
    if (!timed_out) failures.add("watchdog: no completion within " + std::to_string(watchdog_) + " cycles");
    timed_out = true;
    throw std::runtime_error("watchdog");
  }
  if ((cycle_ & 1023) == 0 && !timed_out) {
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started_).count();
    if (seconds > watchdog_seconds_) {
      failures.add("watchdog: " + std::to_string(int(seconds)) + " s of simulation at cycle " + std::to_string(cycle_));
      timed_out = true;
      throw std::runtime_error("watchdog");
    }
  }
  t->clk = 0;
  t->eval();
  mac.drive(t, cycle_, rng);
  egress.drive(t, rng);
  dram.drive(t, cycle_, rng);
  host.drive(t, cycle_);
  t->eval();

  // every ready and valid output is low in reset
  if (reset_asserted) {
    lite_ = LiteFires();
    if (t->s_axis_tready || t->m_axis_tvalid || t->m_axi_dram_arvalid || t->m_axi_dram_awvalid ||
        t->m_axi_dram_wvalid || t->m_axi_host_awvalid || t->m_axi_host_wvalid || t->s_axil_awready ||
        t->s_axil_wready || t->s_axil_arready || t->s_axil_bvalid || t->s_axil_rvalid || t->m_axi_dram_bready ||
        t->m_axi_dram_rready || t->m_axi_host_bready || t->m_axi_host_rready || t->m_axi_host_arvalid)
      failures.add("a ready or valid output is high in reset at cycle " + std::to_string(cycle_));
  } else {
    lite_.aw = t->s_axil_awvalid && t->s_axil_awready;
    lite_.w = t->s_axil_wvalid && t->s_axil_wready;
    lite_.b = t->s_axil_bvalid && t->s_axil_bready;
    lite_.ar = t->s_axil_arvalid && t->s_axil_arready;
    lite_.r = t->s_axil_rvalid && t->s_axil_rready;
    lite_.bresp = t->s_axil_bresp;
    lite_.rresp = t->s_axil_rresp;
    lite_.rdata = t->s_axil_rdata;
    mac.sample(t, cycle_);
    egress.sample(t, cycle_);
    dram.sample(t, cycle_, rng);
    host.sample(t, cycle_);
  }
  t->clk = 1;
  t->eval();
  cycle_++;
  if (context_->gotError() && !assertion_seen_) {
    assertion_seen_ = true;
    failures.add("an assertion or $stop fired at cycle " + std::to_string(cycle_) + " (message above)");
    throw std::runtime_error("assertion");
  }
  if (on_cycle) on_cycle();
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

void Bench::reset(uint64_t cycles) {
  Vmw_top* t = top_.get();
  t->rst_n = 0;
  reset_asserted = true;
  mac.reset();
  egress.reset();
  dram.reset();
  host.reset();
  t->s_axil_awvalid = 0;
  t->s_axil_wvalid = 0;
  t->s_axil_arvalid = 0;
  shadow_valid_ = false;
  ring.consumed = 0;
  run(cycles);
  t->rst_n = 1;
  reset_asserted = false;
}

bool Bench::wait_for(const std::function<bool()>& done, uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) {
    if (done()) return true;
    step();
  }
  return done();
}

void Bench::write(uint32_t address, uint32_t data, uint32_t strobes) {
  Vmw_top* t = top_.get();
  t->s_axil_awaddr = uint16_t(address);
  t->s_axil_awvalid = 1;
  t->s_axil_wdata = data;
  t->s_axil_wstrb = strobes;
  t->s_axil_wvalid = 1;
  t->s_axil_bready = 1;
  for (int i = 0; i < 1000; i++) {
    step();
    if (lite_.aw) t->s_axil_awvalid = 0;
    if (lite_.w) t->s_axil_wvalid = 0;
    if (lite_.b) {
      if (t->s_axil_awvalid || t->s_axil_wvalid) failures.add("AXI4-Lite B response before AW and W");
      if (lite_.bresp != 0) failures.add("AXI4-Lite write error response");
      t->s_axil_bready = 0;
      return;
    }
  }
  char text[96];
  snprintf(text, sizeof text, "AXI4-Lite write to 0x%04x got no response", address);
  failures.add(text);
  throw std::runtime_error("axil write timeout");
}

uint32_t Bench::read(uint32_t address) {
  Vmw_top* t = top_.get();
  t->s_axil_araddr = uint16_t(address);
  t->s_axil_arvalid = 1;
  t->s_axil_rready = 1;
  for (int i = 0; i < 1000; i++) {
    step();
    if (lite_.ar) t->s_axil_arvalid = 0;
    if (lite_.r) {
      if (lite_.rresp != 0) failures.add("AXI4-Lite read error response");
      t->s_axil_rready = 0;
      return lite_.rdata;
    }
  }
  char text[96];
  snprintf(text, sizeof text, "AXI4-Lite read of 0x%04x got no response", address);
  failures.add(text);
  throw std::runtime_error("axil read timeout");
}

uint64_t Bench::counter(int index) {
  uint32_t low = read(reg::kCounterBase + 8 * uint32_t(index));
  uint32_t high = read(reg::kCounterBase + 8 * uint32_t(index) + 4);
  return uint64_t(high) << 32 | low;
}

std::array<uint64_t, 64> Bench::counters() {
  std::array<uint64_t, 64> values{};
  for (int i = 0; i < 64; i++) values[size_t(i)] = counter(i);
  return values;
}

bool Bench::bring_up(const DramLayout& layout, uint64_t timeout) {
  auto base = [&](uint32_t reg_lo, uint64_t value) {
    write(reg_lo, uint32_t(value));
    write(reg_lo + 4, uint32_t(value >> 32));
  };
  base(reg::kDirBaseLo, layout.dir);
  base(reg::kCtxBaseLo, layout.ctx);
  base(reg::kSetBaseLo, layout.set);
  base(reg::kHeldBaseLo, layout.held);
  base(reg::kStashBaseLo, layout.stash);
  write(reg::kBucketsLog2, uint32_t(layout.buckets_log2));
  write(reg::kAlertBaseLo, uint32_t(ring.base));
  write(reg::kAlertBaseHi, uint32_t(ring.base >> 32));
  write(reg::kAlertSizeLog2, uint32_t(ring.size_log2));
  write(reg::kAlertCons, 0);
  write(reg::kIrqCount, ring.irq_count);
  write(reg::kIrqTimer, ring.irq_timer);
  write(reg::kIrqEnable, 1);
  write(reg::kFlowStart, 1);
  uint64_t start = cycle_;
  while (cycle_ - start < timeout) {
    if (read(reg::kStatus) & 1) return true;
    run(64);
  }
  failures.add("STATUS.INIT_DONE not set within " + std::to_string(timeout) + " cycles of FLOW_START");
  return false;
}

void Bench::program(const std::vector<mwc::TableWrite>& writes, int bank) {
  for (const mwc::TableWrite& w : writes) {
    uint32_t select = uint32_t(w.table) | uint32_t(bank) << 8;
    if (!shadow_valid_ || select != shadow_select_) {
      write(reg::kTblSelect, select);
      shadow_select_ = select;
    }
    for (int i = 0; i < 16; i++)
      if (!shadow_valid_ || shadow_data_[size_t(i)] != w.data[size_t(i)]) {
        write(reg::kTblData0 + 4 * uint32_t(i), w.data[size_t(i)]);
        shadow_data_[size_t(i)] = w.data[size_t(i)];
      }
    shadow_valid_ = true;
    write(reg::kTblAddr, w.address);
    write(reg::kTblCommand, 1);
    table_writes++;
  }
}

void Bench::service_alerts() {
  // clear first, then read the producer index, so no record is left without an interrupt
  uint32_t status = read(reg::kIrqStatus);
  if (status & 1) {
    write(reg::kIrqStatus, 1);
    ring.interrupts++;
  }
  uint32_t produced = read(reg::kAlertProd) & 0xFFFF;
  uint32_t size = 1u << ring.size_log2;
  while ((ring.consumed & 0xFFFF) != produced) {
    uint64_t at = ring.base + 64 * (ring.consumed % size);
    std::array<uint8_t, 64> record;
    for (int i = 0; i < 64; i++) record[size_t(i)] = host.byte(at + uint64_t(i));
    ring.records.push_back(record);
    ring.consumed++;
  }
  write(reg::kAlertCons, ring.consumed & 0xFFFF);
}

}  // namespace tb
