// DPI-C entry of the content-event tap
#include "tap.h"

#include "svdpi.h"

namespace tb {
std::function<void(const LinkTransfer&)> link_listener;
}  // namespace tb

extern "C" void mw_tap_transfer(unsigned int ctl_valid, unsigned int rec_type, unsigned int slot, unsigned int flow,
                                unsigned int tag, const svBitVecVal* data, unsigned int lane_valid,
                                unsigned long long lane, unsigned long long cycle) {
  if (!tb::link_listener) return;
  tb::LinkTransfer transfer;
  transfer.record = ctl_valid;
  transfer.type = int(rec_type);
  transfer.slot = slot;
  transfer.flow = flow;
  transfer.tag = tag;
  for (size_t i = 0; i < transfer.data.size(); i++) transfer.data[i] = data[i];
  transfer.event = lane_valid;
  transfer.content = uint32_t(lane & 0x3FFF);
  transfer.end_offset = uint32_t(lane >> 14);
  transfer.cycle = cycle;
  tb::link_listener(transfer);
}
