// Transfers on the mw_ver to mw_rul link, as the bound tap reports them
#pragma once

#include <array>
#include <cstdint>
#include <functional>

#include "../common/bits.h"

namespace tb {

struct LinkTransfer {
  bool record = false;
  int type = 0;
  uint32_t slot = 0;
  uint32_t flow = 0;
  uint32_t tag = 0;
  std::array<uint32_t, 32> data{};
  bool event = false;
  uint32_t content = 0;
  uint32_t end_offset = 0;
  uint64_t cycle = 0;  // cycles since the end of reset

  uint64_t field(int lsb, int width) const { return mw_bits::get(data, lsb, width); }
};

// the tap calls this for every transfer; empty by default
extern std::function<void(const LinkTransfer&)> link_listener;

}  // namespace tb
