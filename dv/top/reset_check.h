// Reset with every input port offering a transfer, and the checks that none is taken
#pragma once

#include <string>

#include "bench.h"

namespace tb {

// Holds rst_n low for the given cycles while s_axis, the three AXI4-Lite request channels
// (a write of CONTROL.SWAP and a read of EPOCH), m_axis ready and every ready and response of
// both AXI4 masters are offered, and fails on any ready or valid output that is high. The
// inputs are withdrawn before rst_n rises, so the caller's first access after it falls in
// the first cycle. Returns the number of cycles checked.
inline int reset_offering(Bench& bench, int cycles, const std::string& where) {
  bench.reset(1);
  Vmw_top* t = bench.top();
  t->rst_n = 0;
  bench.reset_asserted = true;
  t->s_axis_tvalid = 1;
  t->s_axis_tlast = 1;
  t->s_axis_tkeep = ~uint64_t(0);
  for (int i = 0; i < 16; i++) t->s_axis_tdata[i] = 0x5A5A5A5Au;
  t->s_axil_awaddr = uint16_t(reg::kControl);
  t->s_axil_awvalid = 1;
  t->s_axil_wdata = 1;
  t->s_axil_wstrb = 0xF;
  t->s_axil_wvalid = 1;
  t->s_axil_araddr = uint16_t(reg::kEpoch);
  t->s_axil_arvalid = 1;
  t->s_axil_bready = 1;
  t->s_axil_rready = 1;
  t->m_axis_tready = 1;
  t->m_axi_dram_awready = 1;
  t->m_axi_dram_wready = 1;
  t->m_axi_dram_arready = 1;
  t->m_axi_dram_bvalid = 1;
  t->m_axi_dram_rvalid = 1;
  t->m_axi_dram_rlast = 1;
  t->m_axi_host_awready = 1;
  t->m_axi_host_wready = 1;
  t->m_axi_host_arready = 1;
  t->m_axi_host_bvalid = 1;
  t->m_axi_host_rvalid = 1;
  t->m_axi_host_rlast = 1;
  int checked = 0;
  for (int i = 0; i < cycles; i++) {
    t->clk = 0;
    t->eval();
    std::string high;
    auto flag = [&](bool value, const char* name) {
      if (value) high += std::string(" ") + name;
    };
    flag(t->s_axis_tready, "s_axis_tready");
    flag(t->s_axil_awready, "s_axil_awready");
    flag(t->s_axil_wready, "s_axil_wready");
    flag(t->s_axil_arready, "s_axil_arready");
    flag(t->s_axil_bvalid, "s_axil_bvalid");
    flag(t->s_axil_rvalid, "s_axil_rvalid");
    flag(t->m_axis_tvalid, "m_axis_tvalid");
    flag(t->m_axi_dram_awvalid, "m_axi_dram_awvalid");
    flag(t->m_axi_dram_wvalid, "m_axi_dram_wvalid");
    flag(t->m_axi_dram_arvalid, "m_axi_dram_arvalid");
    flag(t->m_axi_dram_bready, "m_axi_dram_bready");
    flag(t->m_axi_dram_rready, "m_axi_dram_rready");
    flag(t->m_axi_host_awvalid, "m_axi_host_awvalid");
    flag(t->m_axi_host_wvalid, "m_axi_host_wvalid");
    flag(t->m_axi_host_arvalid, "m_axi_host_arvalid");
    flag(t->m_axi_host_bready, "m_axi_host_bready");
    flag(t->m_axi_host_rready, "m_axi_host_rready");
    if (!high.empty()) bench.failures.add(where + ": in reset cycle " + std::to_string(i) + " high:" + high);
    t->clk = 1;
    t->eval();
    checked++;
  }
  t->s_axis_tvalid = 0;
  t->s_axis_tlast = 0;
  t->s_axil_awvalid = 0;
  t->s_axil_wvalid = 0;
  t->s_axil_arvalid = 0;
  t->s_axil_bready = 0;
  t->s_axil_rready = 0;
  t->m_axi_dram_bvalid = 0;
  t->m_axi_dram_rvalid = 0;
  t->m_axi_dram_rlast = 0;
  t->m_axi_host_bvalid = 0;
  t->m_axi_host_rvalid = 0;
  t->m_axi_host_rlast = 0;
  t->rst_n = 1;
  bench.reset_asserted = false;
  return checked;
}

}  // namespace tb
