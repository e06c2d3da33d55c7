// Transfers on the mw_ver to mw_rul link, as the bound tap reports them
#pragma once

#include <array>
#include <cstdint>
#include <functional>

#include "../model/mw_model.h"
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

// record types, START and END fields and scan actions, as mw_stream.vh
namespace link {
constexpr int kRecStart = 0, kRecEnd = 1;
constexpr int kStReinj = 18, kStEpoch = 19, kStPstat = 27, kStFlowPkt = 30, kStKey = 32, kStFrameLen = 336;
constexpr int kStPayOff = 352, kStTcpSeq = 448, kStTroAct = 716, kStTroDisc = 719, kStScanOff = 725;
constexpr int kStScanLen = 739, kStStreamOff = 753, kStNewFlow = 785, kStEpochChg = 786, kStTroSplit = 787;
constexpr int kEnStatus = 18;
constexpr int kTroScan = 0, kTroNoScan = 1, kTroDrop = 2, kTroHold = 3;

// a START whose frame mw_tro keeps: a plain hold, or a split pass that scans and is held
inline bool holds(const LinkTransfer& start) {
  return start.field(kStTroAct, 3) == kTroHold || start.field(kStTroSplit, 1);
}
}  // namespace link

// the flow key of a START
inline mw::FlowKey link_key(const LinkTransfer& start) {
  mw::FlowKey key;
  for (int i = 0; i < 16; i++) {
    key.src[size_t(i)] = uint8_t(start.field(link::kStKey + 120 - 8 * i, 8));
    key.dst[size_t(i)] = uint8_t(start.field(link::kStKey + 128 + 120 - 8 * i, 8));
  }
  key.sport = uint16_t(start.field(link::kStKey + 256, 16));
  key.dport = uint16_t(start.field(link::kStKey + 272, 16));
  key.proto = uint8_t(start.field(link::kStKey + 288, 8));
  return key;
}

// the tap calls this for every transfer; empty by default
extern std::function<void(const LinkTransfer&)> link_listener;

}  // namespace tb
