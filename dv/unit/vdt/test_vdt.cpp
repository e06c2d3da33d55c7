// mw_vdt unit test: verdicts, drop reasons, egress bytes and order, alerts, evictions
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../common/bits.h"
#include "../../model/ref/mw_ref_parse.h"
#include "../../model/ref/mw_ref_rule.h"
#include "Vmw_vdt.h"
#include "verilated.h"

#ifndef SLOTS
#define SLOTS 16
#endif

namespace {

// Record and field positions, as in the include files
constexpr int kStart = 0, kEnd = 1, kFill = 2, kEvict = 3, kFlush = 4;
constexpr int kStHandle = 0, kStCells = 12, kStReinj = 18, kStEpoch = 19, kStPstat = 27, kStFlowpkt = 30;
constexpr int kStIpvalid = 31;
constexpr int kStKey = 32, kStFrameLen = 336, kStPayOff = 352, kStPayLen = 361, kStHash1 = 384;
constexpr int kStHash2 = 416, kStSeq = 448, kStFlags = 480;
constexpr int kStHoAct = 494, kStHoRule = 498, kStHoValid = 510;
constexpr int kStFlwStat = 712, kStAct = 716, kStTroReason = 721, kStScanOff = 725, kStScanLen = 739;
constexpr int kStStreamOff = 753, kStNewflow = 785, kStEpochChg = 786, kStSplit = 787, kStCopy = 788;
constexpr int kEnHandle = 0, kEnCells = 12, kEnStatus = 18, kEnFrameLen = 21, kEnRulAct = 40;
constexpr int kEnRulRule = 44, kEnRulValid = 59, kEnAlertValid = 61, kEnAlertRule = 64;
constexpr int kEnChainOvf = 35, kEnSetOvf = 60, kEnRulStatic = 62, kStHdrGroup = 512;
constexpr int kCxBlocked = 597, kCxDropValid = 598, kCxDropSeq = 599;
constexpr int kFlwHit = 0, kFlwFilled = 1, kFlwNew = 2, kFlwFull = 3, kFlwDramErr = 4, kFlwNone = 5;
constexpr int kScan = 0, kNoscan = 1, kDrop = 2, kHold = 3;
constexpr int kRsnOoo = 1, kRsnHeldCopy = 6;
constexpr int kCells = 4096;
// END status of a held frame lost to a DRAM error on re-injection, beyond the reference codes
constexpr int kFstatLost = 5;

// Event bits and reasons
enum { kPass, kDropRule, kDropBlocked, kDropFrame, kDropParse, kDropFail, kAlert, kMirror, kDropTcp };
// A held frame or split pass: mw_tro keeps the frame, and no reason is counted
constexpr int kKept = -1;
// A lost frame: dropped and freed like a bad frame, but counted by mw_tro and not here
constexpr int kLost = -2;
const char *kEventName[9] = {"pass", "rule", "blocked", "frame", "parse", "fail", "alert", "mirror", "tcp"};

using Bits = std::array<uint32_t, 32>;

using mw_bits::get;
using mw_bits::put;

std::mt19937 rng;
uint64_t cycle = 0;
int errors = 0;
int print_limit = 25;

void fail(const std::string &what) {
  if (errors < print_limit) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  errors++;
}

uint32_t pick(uint32_t n) { return n ? rng() % n : 0; }
bool chance(int percent) { return int(rng() % 100) < percent; }

Bits random_bits() {
  Bits b;
  for (auto &w : b) w = rng();
  return b;
}

struct Rec {
  int type = 0;
  uint32_t slot = 0, flow = 0, tag = 0;
  Bits data{};
  int packet = -1;
};

// Our slice: blocked, drop sequence, static beat changed since FILL, and the verdicts
// that split passes carry to the frame's last pass
struct Slice {
  bool blocked = false, drop_valid = false, dirty = false;
  uint32_t drop_seq = 0;
  bool carry_mirror = false, carry_rule = false, carry_fail = false;
};

// A directed packet, or the eviction of its flow, with its outcome worked out by hand
struct Case {
  const char *name;
  int flow;  // index into the directed flows
  bool evict;
  uint32_t seq;
  uint8_t flags;
  int payload;
  int act;        // ST_TRO_ACT
  int scan_off;   // ST_SCAN_OFF, and ST_SCAN_LEN is the rest of the payload when scanned
  int ho_act;     // ST_HO_ACT, valid when not 0
  int rule_act;   // EN_RUL_ACT, -1 for no rule result
  bool chain_ovf;
  bool set_ovf;
  int reason;
  int action;     // alert record's action byte, -1 for no record
  bool mirror;
  bool blocked;   // slice after the packet
  int64_t drop_seq;  // -1 for none
  int pass = 0;      // kOnePass, kSplitPass, kCopyPass or kCopySplitPass
  int tro_reason = 0;  // ST_TRO_REASON
  bool bad = false;    // END status not good
  bool refill = false;  // no packet: a FILL of the flow's own slot from its slice
  int status = -1;      // END status of a bad packet, TRUNC when not given
};

// ST_TRO_SPLIT and ST_TRO_COPY of a directed packet
enum { kOnePass, kSplitPass, kCopyPass, kCopySplitPass };

struct FlowState {
  mw_ref::FlowKey key;
  bool tcp = true;
  bool ipv6 = false;
  int slot = -1;
  Slice dram;
  uint32_t next_seq = 0;
  bool fresh = true;
  std::vector<uint8_t> split_frame;  // the frame of the last split pass, for its copies
};

struct Packet {
  int id = 0;
  std::vector<uint8_t> frame;
  std::vector<int> cells;
  int epoch = 0;
  int reason = kPass;
  bool has_alert = false;
  std::array<uint8_t, 64> alert{};
  bool mirror = false;
  bool good = true;
  int flow = -1;
  bool commit = false;
  Slice next_slice;
  uint64_t end_taken = 0;
  bool end_in = false;
  bool freed = false;
  int responses = 0;
  bool mirror_done = false;
  bool mirror_requested = false;
  bool left = false;  // its good held END also pulses held_left_valid
  const Case *directed_case = nullptr;
};

// A mirror request taken by the bench acting as mw_hif, answered later
struct MirrorTaken {
  int packet;
  uint64_t due;
};

// Frame of a flow: Ethernet, IPv4 or IPv6, TCP or UDP, then the payload
std::vector<uint8_t> build_frame(const FlowState &f, uint32_t seq, uint8_t flags, int payload) {
  std::vector<uint8_t> b;
  for (int i = 0; i < 12; i++) b.push_back(uint8_t(rng()));
  int l4 = f.tcp ? 20 : 8;
  if (f.ipv6) {
    b.push_back(0x86);
    b.push_back(0xDD);
    b.push_back(0x60);
    b.push_back(0);
    b.push_back(0);
    b.push_back(0);
    b.push_back(uint8_t((l4 + payload) >> 8));
    b.push_back(uint8_t(l4 + payload));
    b.push_back(f.key.proto);
    b.push_back(64);
    for (int i = 0; i < 16; i++) b.push_back(f.key.src[i]);
    for (int i = 0; i < 16; i++) b.push_back(f.key.dst[i]);
  } else {
    int total = 20 + l4 + payload;
    b.push_back(0x08);
    b.push_back(0x00);
    b.push_back(0x45);
    b.push_back(0);
    b.push_back(uint8_t(total >> 8));
    b.push_back(uint8_t(total));
    for (int i = 0; i < 4; i++) b.push_back(0);
    b.push_back(64);
    b.push_back(f.key.proto);
    b.push_back(0);
    b.push_back(0);
    for (int i = 12; i < 16; i++) b.push_back(f.key.src[i]);
    for (int i = 12; i < 16; i++) b.push_back(f.key.dst[i]);
  }
  b.push_back(uint8_t(f.key.sport >> 8));
  b.push_back(uint8_t(f.key.sport));
  b.push_back(uint8_t(f.key.dport >> 8));
  b.push_back(uint8_t(f.key.dport));
  if (f.tcp) {
    for (int i = 3; i >= 0; i--) b.push_back(uint8_t(seq >> (8 * i)));
    for (int i = 0; i < 4; i++) b.push_back(0);
    b.push_back(0x50);
    b.push_back(flags);
    for (int i = 0; i < 6; i++) b.push_back(0);
  } else {
    b.push_back(uint8_t((8 + payload) >> 8));
    b.push_back(uint8_t(8 + payload));
    b.push_back(0);
    b.push_back(0);
  }
  for (int i = 0; i < payload; i++) b.push_back(uint8_t(rng()));
  while (b.size() < 60) b.push_back(0);
  return b;
}

// A frame that is not a flow: another ethertype, another protocol or a bad header
std::vector<uint8_t> build_other(int len) {
  std::vector<uint8_t> b(len);
  for (auto &x : b) x = uint8_t(rng());
  int kind = int(pick(3));
  if (kind == 0) {
    b[12] = 0x88;
    b[13] = 0xB5;
  } else {
    b[12] = 0x08;
    b[13] = 0x00;
    b[14] = kind == 1 ? 0x45 : 0x43;  // IHL 3 is a parse error
    b[16] = uint8_t((len - 14) >> 8);
    b[17] = uint8_t(len - 14);
    b[20] = 0;
    b[21] = 0;
    b[23] = 47;  // GRE
  }
  return b;
}

struct Phase {
  std::string name;
  uint32_t seed;
  int packets;
  int axis_stall;     // percent of cycles tready is low
  int grant_loss;     // percent of cycles a cell request is not granted
  int side_stall;     // percent of cycles free, alert and evict ports are not ready
  int idle;           // percent of cycles with no record offered
  int reset_after;    // packets before a reset in mid-traffic, 0 none
  bool parse_action;
  uint32_t fail_mode;  // per group, 1 = fail closed
  int big;            // percent of frames over 1,518 bytes
  bool clean;         // passing 1,518-byte TCP frames only; measures the egress rate
  bool mirror_all = false;  // with clean, every frame's rule action also mirrors it
  const Case *cases = nullptr;  // hand-written cases instead of random packets, one per packet
  int hold = 0;                 // percent of cached TCP packets held with TRO_HOLD
  int lost = 0;                 // percent of packets whose END is lost
};

// held_left_valid goes with the good END of a held packet that is neither a split pass nor
// a copy, so its epoch leaves the swap drain there
bool held_left(const Bits &st, bool good) {
  return good && get(st, kStAct, 3) == kHold && !get(st, kStSplit, 1) && !get(st, kStCopy, 1);
}

// Header-only bits are a mask: block over drop over pass
int ho_verdict(int ho_act) { return (ho_act & 2) ? 2 : (ho_act & 1) ? 1 : 0; }

// Directed flows: TCP or UDP, and rule group. Group 3 fails closed, the others open.
constexpr uint32_t kDirectedFailMode = 0x0008;
const bool kCaseTcp[] = {true, true, true, true, true, false, true, true, true, true, true, true, true,
                         true, true, true, true, true, true, true, true, true, true, true, true, true};
const int kCaseGroup[] = {3, 3, 4, 3, 3, 3, 3, 5, 5, 5, 5, 5, 5, 2, 2, 2, 2, 3, 2, 2, 2, 2, 2, 2, 2, 2};
constexpr int kCaseFlows = 26;

// Each packet's verdict, alert action byte and slice follow from the verdict table by
// hand. Actions: 1 drop, 2 block, 3 both, 4 alert, 8 mirror.
const Case kResendCases[] = {
    // A chain overflow under fail closed saves the first new byte, and the resend covers it
    {"chain overflow: segment 1", 0, false, 1000, 0x10, 6, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"chain overflow: segment 2", 0, false, 1006, 0x10, 11, kScan, 0, 0, -1, true, false, kDropFail, -1, false, false, 1006},
    {"chain overflow: resend", 0, false, 1006, 0x10, 11, kNoscan, 0, 0, -1, false, false, kDropTcp, -1, false, false, 1006},
    {"chain overflow: segment 3", 0, false, 1017, 0x10, 5, kScan, 0, 0, -1, false, false, kPass, -1, false, false, 1006},
    {"chain overflow: evict", 0, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 1006},
    // A set overflow of a segment that overlaps old bytes saves its first new byte
    {"set overflow: segment 1", 1, false, 5000, 0x10, 5, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"set overflow: segment 2", 1, false, 5003, 0x10, 206, kScan, 2, 0, -1, false, true, kDropFail, -1, false, false, 5005},
    {"set overflow: resend", 1, false, 5005, 0x10, 204, kNoscan, 0, 0, -1, false, false, kDropTcp, -1, false, false, 5005},
    {"set overflow: old bytes", 1, false, 5000, 0x10, 5, kNoscan, 0, 0, -1, false, false, kPass, -1, false, false, 5005},
    {"set overflow: evict", 1, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 5005},
    // Fail open passes an overflow and saves nothing
    {"fail open: overflow", 2, false, 2000, 0x10, 8, kScan, 0, 0, -1, true, true, kPass, -1, false, false, -1},
    {"fail open: resend", 2, false, 2000, 0x10, 8, kNoscan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"fail open: evict", 2, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
    // mw_tro's own drop scanned nothing, so nothing is saved
    {"tro drop: segment", 3, false, 3000, 0x10, 8, kDrop, 0, 0, -1, true, false, kDropFail, -1, false, false, -1},
    {"tro drop: resend", 3, false, 3000, 0x10, 8, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"tro drop: evict", 3, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
    // An earlier drop sequence is kept, so the later segment's resend alone passes
    {"saved first: rule drop", 4, false, 4000, 0x10, 10, kScan, 0, 0, 1, false, false, kDropRule, -1, false, false, 4000},
    {"saved first: overflow", 4, false, 4010, 0x10, 10, kScan, 0, 0, -1, true, false, kDropFail, -1, false, false, 4000},
    {"saved first: later resend", 4, false, 4010, 0x10, 10, kNoscan, 0, 0, -1, false, false, kPass, -1, false, false, 4000},
    {"saved first: evict", 4, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 4000},
    // A datagram has no sequence to save
    {"udp: overflow", 5, false, 0, 0, 12, kScan, 0, 0, -1, false, true, kDropFail, -1, false, false, -1},
    {"udp: evict", 5, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
    // A SYN's data starts one past its sequence number
    {"syn: overflow", 6, false, 7000, 0x02, 10, kScan, 0, 0, -1, true, false, kDropFail, -1, false, false, 7001},
    {"syn: resend", 6, false, 7000, 0x02, 10, kNoscan, 0, 0, -1, false, false, kDropTcp, -1, false, false, 7001},
    {"syn: evict", 6, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 7001},
};

const Case kHeaderCases[] = {
    // Header-only drop and block together block the flow
    {"header drop and block: segment 1", 7, false, 9000, 0x10, 20, kScan, 0, 3, -1, false, false, kDropRule, -1, false, true, 9000},
    {"header drop and block: segment 2", 7, false, 9020, 0x10, 20, kScan, 0, 3, -1, false, false, kDropBlocked, -1, false, true, 9000},
    {"header drop and block: evict", 7, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, true, 9000},
    // The record's action byte carries the combined verdict
    {"header drop, block, alert: segment 1", 8, false, 9500, 0x10, 20, kNoscan, 0, 7, -1, false, false, kDropRule, 0x06, false, true, -1},
    {"header drop, block, alert: segment 2", 8, false, 9520, 0x10, 20, kNoscan, 0, 0, -1, false, false, kDropBlocked, -1, false, true, -1},
    {"header drop, block, alert: evict", 8, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, true, -1},
    // Header drop, block and mirror with a content drop that alerts: block, alert, mirror
    {"header block over content drop", 9, false, 9800, 0x10, 20, kScan, 0, 0xB, 5, false, false, kDropRule, 0x0E, true, true, 9800},
    {"header block over content drop: evict", 9, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, true, 9800},
    {"header block and alert, content drop", 10, false, 9900, 0x10, 20, kNoscan, 0, 6, 1, false, false, kDropRule, 0x06, false, true, -1},
    {"header block and alert, content drop: evict", 10, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, true, -1},
    // A content rule's code 3 is reserved and passes
    {"content code 3 with alert", 11, false, 9950, 0x10, 20, kScan, 0, 0, 7, false, false, kPass, 0x04, false, false, -1},
    {"content code 3 with alert: evict", 11, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
    {"header drop and alert", 12, false, 9970, 0x10, 20, kScan, 0, 5, -1, false, false, kDropRule, 0x05, false, false, 9970},
    {"header drop and alert: evict", 12, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 9970},
};

// Split resends: the verdicts of kept split passes reach the frame's last pass (ST_TRO_COPY).
// The segments follow the mw_tro unit document, so next and the held entries add up, but only
// the START fields matter here.
const Case kCarryCases[] = {
    // Mirror in pass 1 only: the copy is forwarded and mirrored once
    {"mirror: in order", 13, false, 9980, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"mirror: held segment", 13, false, 10050, 0x10, 50, kHold, 0, 0, -1, false, false, kKept, -1, false, false, -1},
    {"mirror: resend pass 1", 13, false, 10000, 0x10, 150, kScan, 0, 0, 0xC, false, false, kKept, 0x0C, false, false, -1,
     kSplitPass},
    {"mirror: held segment back", 13, false, 10050, 0x10, 50, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"mirror: resend copy", 13, false, 10000, 0x10, 150, kScan, 100, 0, -1, false, false, kPass, -1, true, false, -1,
     kCopyPass},
    // Both passes mirror: still one copy
    {"mirror twice: resend pass 1", 13, false, 10150, 0x10, 150, kScan, 0, 0, 0x8, false, false, kKept, -1, false, false,
     -1, kSplitPass},
    {"mirror twice: resend copy", 13, false, 10150, 0x10, 150, kScan, 100, 0, 0x8, false, false, kPass, -1, true, false,
     -1, kCopyPass},
    // The last pass ended the carry
    {"mirror: later copy", 13, false, 10300, 0x10, 20, kNoscan, 0, 0, -1, false, false, kPass, -1, false, false, -1,
     kCopyPass},
    {"mirror: evict", 13, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
    // Drop in pass 1 while an earlier drop sequence is saved: the copy is dropped by rule
    {"saved drop: rule drop", 14, false, 19940, 0x10, 20, kScan, 0, 0, 5, false, false, kDropRule, 0x05, false, false,
     19940},
    {"saved drop: in order", 14, false, 19960, 0x10, 40, kScan, 0, 0, -1, false, false, kPass, -1, false, false, 19940},
    {"saved drop: held segment", 14, false, 20050, 0x10, 50, kHold, 0, 0, -1, false, false, kKept, -1, false, false,
     19940},
    {"saved drop: resend pass 1", 14, false, 20000, 0x10, 150, kScan, 0, 0, 5, false, false, kKept, 0x05, false, false,
     19940, kSplitPass},
    {"saved drop: held segment back", 14, false, 20050, 0x10, 50, kScan, 0, 0, -1, false, false, kPass, -1, false, false,
     19940},
    {"saved drop: resend copy", 14, false, 20000, 0x10, 150, kScan, 100, 0, -1, false, false, kDropRule, -1, false, false,
     19940, kCopyPass},
    {"saved drop: evict", 14, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 19940},
    // Drop in pass 1 with no earlier drop sequence: pass 1 saves one, and the copy that
    // covers it counts the rule drop
    {"first drop: in order", 15, false, 30000, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"first drop: resend pass 1", 15, false, 30020, 0x10, 150, kScan, 0, 0, 1, false, false, kKept, -1, false, false,
     30020, kSplitPass},
    {"first drop: resend copy", 15, false, 30020, 0x10, 150, kScan, 100, 0, -1, false, false, kDropRule, -1, false, false,
     30020, kCopyPass},
    {"first drop: sender's resend", 15, false, 30020, 0x10, 150, kNoscan, 0, 0, -1, false, false, kDropTcp, -1, false,
     false, 30020},
    {"first drop: evict", 15, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 30020},
    // Split twice: mirror in pass 1, drop in pass 2, both reach the last pass
    {"split twice: in order", 16, false, 580, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"split twice: held 650", 16, false, 650, 0x10, 50, kHold, 0, 0, -1, false, false, kKept, -1, false, false, -1},
    {"split twice: held 750", 16, false, 750, 0x10, 50, kHold, 0, 0, -1, false, false, kKept, -1, false, false, -1},
    {"split twice: resend pass 1", 16, false, 600, 0x10, 250, kScan, 0, 0, 0x8, false, false, kKept, -1, false, false, -1,
     kSplitPass},
    {"split twice: 650 back", 16, false, 650, 0x10, 50, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"split twice: 750 held again", 16, false, 750, 0x10, 50, kHold, 0, 0, -1, false, false, kKept, -1, false, false, -1},
    {"split twice: copy split again", 16, false, 600, 0x10, 250, kScan, 100, 0, 1, false, false, kKept, -1, false, false,
     700, kCopySplitPass},
    {"split twice: 750 back", 16, false, 750, 0x10, 50, kScan, 0, 0, -1, false, false, kPass, -1, false, false, 700},
    {"split twice: last copy", 16, false, 600, 0x10, 250, kScan, 200, 0, -1, false, false, kDropRule, -1, true, false, 700,
     kCopyPass},
    {"split twice: evict", 16, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 700},
    // Fail closed: a set overflow in pass 1 drops the copy ahead of its own alert and mirror
    {"fail closed: in order", 17, false, 40000, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"fail closed: resend pass 1", 17, false, 40020, 0x10, 150, kScan, 0, 0, 0x8, false, true, kKept, -1, false, false,
     40020, kSplitPass},
    {"fail closed: resend copy", 17, false, 40020, 0x10, 150, kScan, 100, 0, 0xC, false, false, kDropFail, -1, false,
     false, 40020, kCopyPass},
    {"fail closed: evict", 17, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 40020},
    // A sender's copy of held bytes dropped by mw_tro: an ordering drop, no alert or mirror
    {"held copy: in order", 18, false, 50000, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"held copy: held", 18, false, 50050, 0x10, 50, kHold, 0, 0, -1, false, false, kKept, -1, false, false, -1},
    {"held copy: sender's copy", 18, false, 50050, 0x10, 50, kDrop, 0, 0xC, -1, false, false, kDropTcp, -1, false, false,
     -1, kOnePass, kRsnHeldCopy},
    {"held copy: gap dropped", 18, false, 50200, 0x10, 10, kDrop, 0, 0, -1, false, false, kDropFail, -1, false, false, -1,
     kOnePass, kRsnOoo},
    {"held copy: evict", 18, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
    // An EVICT between pass 1 and the copy ends the carry
    {"evict clears: in order", 19, false, 60000, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"evict clears: resend pass 1", 19, false, 60020, 0x10, 150, kScan, 0, 0, 0x9, false, false, kKept, -1, false, false,
     60020, kSplitPass},
    {"evict clears: evict", 19, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 60020},
    {"evict clears: resend copy", 19, false, 60020, 0x10, 150, kScan, 100, 0, -1, false, false, kDropTcp, -1, false, false,
     60020, kCopyPass},
    {"evict clears: evict again", 19, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 60020},
    // A FILL alone ends it too
    {"fill clears: in order", 20, false, 70000, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"fill clears: resend pass 1", 20, false, 70020, 0x10, 150, kScan, 0, 0, 0x9, false, false, kKept, -1, false, false,
     70020, kSplitPass},
    {"fill clears: fill", 20, false, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 70020, kOnePass, 0, false,
     true},
    {"fill clears: resend copy", 20, false, 70020, 0x10, 150, kScan, 100, 0, -1, false, false, kDropTcp, -1, false, false,
     70020, kCopyPass},
    {"fill clears: evict", 20, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, 70020},
    // A copy that is held again keeps the carry, and a copy with a bad END ends it
    {"copy ends: in order", 21, false, 80000, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"copy ends: resend pass 1", 21, false, 80020, 0x10, 150, kScan, 0, 0, 0x8, false, false, kKept, -1, false, false, -1,
     kSplitPass},
    {"copy ends: copy held", 21, false, 80020, 0x10, 150, kHold, 0, 0, -1, false, false, kKept, -1, false, false, -1,
     kCopyPass},
    {"copy ends: copy back", 21, false, 80020, 0x10, 150, kScan, 100, 0, -1, false, false, kPass, -1, true, false, -1,
     kCopyPass},
    {"copy ends: second resend pass 1", 21, false, 80170, 0x10, 150, kScan, 0, 0, 0x8, false, false, kKept, -1, false,
     false, -1, kSplitPass},
    {"copy ends: second copy, bad END", 21, false, 80170, 0x10, 150, kScan, 100, 0, -1, false, false, kDropFrame, -1,
     false, false, -1, kCopyPass, 0, true},
    {"copy ends: third resend pass 1", 21, false, 80170, 0x10, 150, kScan, 0, 0, -1, false, false, kKept, -1, false, false,
     -1, kSplitPass},
    {"copy ends: third copy", 21, false, 80170, 0x10, 150, kScan, 100, 0, -1, false, false, kPass, -1, false, false, -1,
     kCopyPass},
    {"copy ends: evict", 21, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
};
// Held ENDs that leave the swap drain and those that keep their epoch: a plain hold pulses
// held_done and held_left, a split pass or a copy held or split again pulses held_done
// alone, and a bad END pulses neither
const Case kLeftCases[] = {
    {"left: in order", 22, false, 100000, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"left: plain hold", 22, false, 100050, 0x10, 50, kHold, 0, 0, -1, false, false, kKept, -1, false, false, -1},
    {"left: plain hold, bad END", 22, false, 100100, 0x10, 50, kHold, 0, 0, -1, false, false, kDropFrame, -1, false,
     false, -1, kOnePass, 0, true},
    {"left: resend pass 1", 22, false, 100020, 0x10, 150, kScan, 0, 0, -1, false, false, kKept, -1, false, false, -1,
     kSplitPass},
    {"left: held segment back", 22, false, 100050, 0x10, 50, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"left: copy held again", 22, false, 100020, 0x10, 150, kHold, 0, 0, -1, false, false, kKept, -1, false, false, -1,
     kCopyPass},
    {"left: copy back", 22, false, 100020, 0x10, 150, kScan, 100, 0, -1, false, false, kPass, -1, false, false, -1,
     kCopyPass},
    {"left: resend pass 1, bad END", 22, false, 100170, 0x10, 150, kScan, 0, 0, -1, false, false, kDropFrame, -1, false,
     false, -1, kSplitPass, 0, true},
    {"left: plain hold again", 22, false, 100250, 0x10, 50, kHold, 0, 0, -1, false, false, kKept, -1, false, false, -1},
    {"left: evict", 22, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
    {"split again: in order", 23, false, 200000, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"split again: resend pass 1", 23, false, 200020, 0x10, 250, kScan, 0, 0, -1, false, false, kKept, -1, false, false,
     -1, kSplitPass},
    {"split again: copy split again", 23, false, 200020, 0x10, 250, kScan, 100, 0, -1, false, false, kKept, -1, false,
     false, -1, kCopySplitPass},
    {"split again: last copy, bad END", 23, false, 200020, 0x10, 250, kScan, 200, 0, -1, false, false, kDropFrame, -1,
     false, false, -1, kCopyPass, 0, true},
    {"split again: second resend pass 1", 23, false, 200020, 0x10, 250, kScan, 0, 0, -1, false, false, kKept, -1, false,
     false, -1, kSplitPass},
    {"split again: copy held again, bad END", 23, false, 200020, 0x10, 250, kHold, 0, 0, -1, false, false, kDropFrame, -1,
     false, false, -1, kCopyPass, 0, true},
    {"split again: segment held again", 23, false, 200300, 0x10, 40, kHold, 0, 0, -1, false, false, kKept, -1, false,
     false, -1},
    {"split again: copy split again, bad END", 23, false, 200020, 0x10, 250, kScan, 100, 0, -1, false, false, kDropFrame,
     -1, false, false, -1, kCopySplitPass, 0, true},
    {"split again: copy held again", 23, false, 200020, 0x10, 250, kHold, 0, 0, -1, false, false, kKept, -1, false, false,
     -1, kCopyPass},
    {"split again: evict", 23, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
};
// Held frames lost on re-injection, between good frames and MAC errors of the same flow.
// A lost frame takes no header-only or rule action, saves nothing, pulses no held done,
// and a lost copy ends the carry like any bad copy.
const Case kLostCases[] = {
    {"lost: in order", 24, false, 300000, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"lost: held segment", 24, false, 300050, 0x10, 50, kHold, 0, 0, -1, false, false, kKept, -1, false, false, -1},
    {"lost: MAC error", 24, false, 300020, 0x10, 30, kScan, 0, 0, -1, false, false, kDropFrame, -1, false, false, -1,
     kOnePass, 0, true, false, mw_ref::kFstatMacErr},
    {"lost: held segment back, lost", 24, false, 300050, 0x10, 50, kScan, 0, 2, 0xD, false, false, kLost, -1, false,
     false, -1, kOnePass, 0, true, false, kFstatLost},
    {"lost: resend", 24, false, 300020, 0x10, 30, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"lost: held again, lost", 24, false, 300050, 0x10, 50, kHold, 0, 0, -1, false, false, kLost, -1, false, false, -1,
     kOnePass, 0, true, false, kFstatLost},
    {"lost: MAC error with a drop", 24, false, 300050, 0x10, 50, kScan, 0, 0, 1, false, false, kDropFrame, -1, false,
     false, -1, kOnePass, 0, true, false, mw_ref::kFstatMacErr},
    {"lost: last segment", 24, false, 300050, 0x10, 50, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"lost: evict", 24, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
    {"lost split: in order", 25, false, 400000, 0x10, 20, kScan, 0, 0, -1, false, false, kPass, -1, false, false, -1},
    {"lost split: held segment", 25, false, 400050, 0x10, 50, kHold, 0, 0, -1, false, false, kKept, -1, false, false,
     -1},
    {"lost split: resend pass 1", 25, false, 400020, 0x10, 150, kScan, 0, 0, 0x8, false, false, kKept, -1, false, false,
     -1, kSplitPass},
    {"lost split: held segment back, lost", 25, false, 400050, 0x10, 50, kScan, 0, 0, -1, false, false, kLost, -1,
     false, false, -1, kOnePass, 0, true, false, kFstatLost},
    {"lost split: copy, lost", 25, false, 400020, 0x10, 150, kScan, 100, 0, -1, false, false, kLost, -1, false, false,
     -1, kCopyPass, 0, true, false, kFstatLost},
    {"lost split: second resend pass 1", 25, false, 400020, 0x10, 150, kScan, 0, 0, -1, false, false, kKept, -1, false,
     false, -1, kSplitPass},
    {"lost split: second copy", 25, false, 400020, 0x10, 150, kScan, 100, 0, -1, false, false, kPass, -1, false, false,
     -1, kCopyPass},
    {"lost split: third resend pass 1, lost", 25, false, 400170, 0x10, 150, kScan, 0, 0, 0x8, false, false, kLost, -1,
     false, false, -1, kSplitPass, 0, true, false, kFstatLost},
    {"lost split: third copy", 25, false, 400170, 0x10, 150, kScan, 100, 0, -1, false, false, kPass, -1, false, false,
     -1, kCopyPass},
    {"lost split: evict", 25, true, 0, 0, 0, 0, 0, 0, -1, false, false, 0, -1, false, false, -1},
};
constexpr int kResendCount = int(sizeof(kResendCases) / sizeof(kResendCases[0]));
constexpr int kLostCount = int(sizeof(kLostCases) / sizeof(kLostCases[0]));
constexpr int kLeftCount = int(sizeof(kLeftCases) / sizeof(kLeftCases[0]));
constexpr int kCarryCount = int(sizeof(kCarryCases) / sizeof(kCarryCases[0]));
constexpr int kHeaderCount = int(sizeof(kHeaderCases) / sizeof(kHeaderCases[0]));

class Bench {
 public:
  Bench() {
    ctx = std::make_unique<VerilatedContext>();
    ctx->randReset(2);
    top = std::make_unique<Vmw_vdt>(ctx.get());
    reset_pbf();
  }

  int run_phase(const Phase &p);
  void reset(int cycles);

  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vmw_vdt> top;

 private:
  void tick();
  void drive();
  void sample();
  bool make_packet();
  bool make_directed();
  void place_cells(Packet &pk, int ncells);
  void cache_flow(int f);
  void evict_slot(int slot);
  void refill_slot(int f);
  void fill_alert(Packet &pk, const Bits &st, const Bits &en, int action);
  void reset_pbf();
  void lose_all();
  void decide(Packet &pk, const Bits &st, const Bits &en, const Slice &cur, bool has_slot, bool tcp);

  Phase ph{};
  std::vector<FlowState> flows;
  std::vector<int> directed_flow;     // flows index of each directed flow
  std::deque<const Case *> reason_case;  // directed case of each END taken, in order
  std::vector<int> slot_flow = std::vector<int>(SLOTS, -1);
  std::map<int, Slice> slot_slice;
  std::vector<Packet> packets;
  std::deque<Rec> in;
  std::deque<int> pass_order;     // packets to leave on m_axis, in order
  std::deque<int> req_expect;     // cells to be requested, in order
  std::deque<std::array<uint8_t, 64>> alert_expect;
  std::deque<int> alert_packet;
  std::deque<Rec> ev_expect;
  std::deque<bool> ev_dirty_expect;
  // Epochs of kept frames in END order, and whether each also leaves the swap drain
  struct Held {
    int epoch;
    bool left;
    int packet;
  };
  std::deque<Held> held_expect;
  int held_seen = 0, left_seen = 0, left_expected = 0;
  std::array<uint64_t, 9> dut_evt{}, exp_min{}, exp_max{};
  std::deque<int> free_cells_list;
  std::vector<std::array<uint8_t, 256>> cell_data = std::vector<std::array<uint8_t, 256>>(kCells);
  std::vector<int> cell_next = std::vector<int>(kCells, 0);
  std::vector<int> cell_owner = std::vector<int>(kCells, -1);
  struct Response {
    uint64_t due;
    int cell;
  };
  std::deque<Response> responses;
  int egress_packet = -1;
  size_t egress_bytes = 0;
  int done_pending = -1;
  int generated = 0;
  int live = 0;  // packets not yet released
  bool offer = false;
  uint64_t last_progress = 0;
  int sent_frames = 0, dropped_frames = 0, alerts_seen = 0, evicts_seen = 0;
  int kept_frames = 0, carried = 0;  // split or held frames, and last passes that took a carry
  int lost_ends = 0, lost_freed = 0;
  uint64_t beats = 0, first_beat = 0, last_beat = 0;
  uint64_t latency_min = ~0ull;  // cycles from taking an END to its first beat

  // Mirror requests expected in END order, and those taken and not yet done
  std::deque<int> mirror_expect;
  std::deque<MirrorTaken> mirror_taken;
  unsigned mirrors_done = 0;
  uint64_t mirror_skipped = 0, dut_mirror_busy = 0;
};

void Bench::reset_pbf() {
  std::vector<int> cells(kCells);
  for (int i = 0; i < kCells; i++) cells[i] = i;
  std::shuffle(cells.begin(), cells.end(), rng);
  free_cells_list.assign(cells.begin(), cells.end());
  cell_owner.assign(kCells, -1);
  responses.clear();
}

// A reset loses every frame and every cached slice; "DRAM" keeps its contexts
void Bench::lose_all() {
  for (auto &f : flows) f.slot = -1;
  slot_flow.assign(SLOTS, -1);
  slot_slice.clear();
  in.clear();
  pass_order.clear();
  req_expect.clear();
  alert_expect.clear();
  alert_packet.clear();
  ev_expect.clear();
  ev_dirty_expect.clear();
  for (const Held &h : held_expect) left_expected -= h.left;
  held_expect.clear();
  for (auto &p : packets) p.freed = true;
  live = 0;
  lost_ends = lost_freed;
  reset_pbf();
  egress_packet = -1;
  egress_bytes = 0;
  done_pending = -1;
  offer = false;
  mirror_expect.clear();
  mirror_taken.clear();
}

void Bench::tick() {
  top->clk = 0;
  top->eval();
  drive();
  top->eval();
  sample();
  top->clk = 1;
  top->eval();
  cycle++;
}

void Bench::reset(int cycles) {
  top->rst_n = 0;
  top->up_valid = 0;
  top->pbf_rsp_valid = 0;
  for (int i = 0; i < cycles; i++) {
    top->clk = 0;
    top->eval();
    // The first edge applies reset to registers that start from random values
    if (i > 0 && (top->up_ready || top->m_axis_tvalid || top->pbf_req_valid || top->free_valid ||
                  top->ev_valid || top->al_valid || top->done_valid))
      fail("ready or valid high in reset");
    top->clk = 1;
    top->eval();
    cycle++;
  }
  top->rst_n = 1;
}

void Bench::cache_flow(int f) {
  FlowState &flow = flows[f];
  if (flow.slot >= 0) return;
  int slot = int(pick(SLOTS));
  if (slot_flow[slot] >= 0) evict_slot(slot);
  Rec fill;
  fill.type = kFill;
  fill.slot = slot;
  fill.flow = f;
  fill.tag = pick(64);
  fill.data = random_bits();
  put(fill.data, kCxBlocked, 1, flow.dram.blocked);
  put(fill.data, kCxDropValid, 1, flow.dram.drop_valid);
  put(fill.data, kCxDropSeq, 32, flow.dram.drop_seq);
  in.push_back(fill);
  slot_flow[slot] = f;
  slot_slice[slot] = flow.dram;
  slot_slice[slot].dirty = false;
  flow.slot = slot;
  if (chance(5)) {
    Rec flush;
    flush.type = kFlush;
    flush.slot = pick(SLOTS);
    flush.data = random_bits();
    in.push_back(flush);
  }
}

void Bench::evict_slot(int slot) {
  int victim = slot_flow[slot];
  Rec ev;
  ev.type = kEvict;
  ev.slot = slot;
  ev.flow = victim;
  ev.data = random_bits();
  in.push_back(ev);
  Slice s = slot_slice[slot];
  s.carry_mirror = s.carry_rule = s.carry_fail = false;
  Rec out = ev;
  put(out.data, kCxBlocked, 1, s.blocked);
  put(out.data, kCxDropValid, 1, s.drop_valid);
  put(out.data, kCxDropSeq, 32, s.drop_seq);
  ev_expect.push_back(out);
  ev_dirty_expect.push_back(s.dirty);
  s.dirty = false;
  flows[victim].dram = s;
  flows[victim].slot = -1;
  slot_flow[slot] = -1;
}

// A FILL of a cached flow's slot again, without an EVICT, so that only the FILL writes it
void Bench::refill_slot(int f) {
  FlowState &flow = flows[f];
  Rec fill;
  fill.type = kFill;
  fill.slot = uint32_t(flow.slot);
  fill.flow = uint32_t(f);
  fill.data = random_bits();
  Slice &s = slot_slice[flow.slot];
  put(fill.data, kCxBlocked, 1, s.blocked);
  put(fill.data, kCxDropValid, 1, s.drop_valid);
  put(fill.data, kCxDropSeq, 32, s.drop_seq);
  in.push_back(fill);
  s.dirty = false;
  s.carry_mirror = s.carry_rule = s.carry_fail = false;
}

// Alert record of a packet, a content rule named before a header-only rule
void Bench::fill_alert(Packet &pk, const Bits &st, const Bits &en, int action) {
  bool rule_alert = get(en, kEnAlertValid, 1);
  int pstat = int(get(st, kStPstat, 3));
  mw_ref::ParseResult pr = mw_ref::parse_frame(pk.frame, false);
  auto &a = pk.alert;
  a.fill(0);
  for (int i = 0; i < 16; i++) {
    a[i] = pr.key.src[i];
    a[16 + i] = pr.key.dst[i];
  }
  a[32] = uint8_t(pr.key.sport);
  a[33] = uint8_t(pr.key.sport >> 8);
  a[34] = uint8_t(pr.key.dport);
  a[35] = uint8_t(pr.key.dport >> 8);
  a[36] = pr.key.proto;
  bool parse_bad = pstat == mw_ref::kPstatParseErr || pstat == mw_ref::kPstatHdrLong;
  a[37] = uint8_t((pr.key.ipv6 ? 1 : 0) | (rule_alert ? 0 : 2) | (parse_bad ? 4 : 0));
  uint32_t frame_len = uint32_t(get(en, kEnFrameLen, 14));
  a[38] = uint8_t(frame_len);
  a[39] = uint8_t(frame_len >> 8);
  uint32_t rule = rule_alert ? uint32_t(get(en, kEnAlertRule, 15)) : uint32_t(get(st, kStHoRule, 12));
  for (int i = 0; i < 4; i++) a[40 + i] = uint8_t(rule >> (8 * i));
  a[44] = uint8_t(action);
  uint32_t stream = uint32_t(get(st, kStStreamOff, 32));
  for (int i = 0; i < 4; i++) a[48 + i] = uint8_t(stream >> (8 * i));
}

// The verdict table: the first condition that applies
void Bench::decide(Packet &pk, const Bits &st, const Bits &en, const Slice &cur, bool has_slot, bool tcp) {
  bool good = get(en, kEnStatus, 3) == mw_ref::kFstatGood;
  bool lost = get(en, kEnStatus, 3) == kFstatLost;
  int pstat = int(get(st, kStPstat, 3));
  bool split = get(st, kStSplit, 1);
  bool held = get(st, kStAct, 3) == kHold || split;
  bool copy = get(st, kStCopy, 1);
  bool last = copy && !held;
  // A split pass leaves the header-only action to the frame's last pass
  int ho_act = (get(st, kStHoValid, 1) && !split) ? int(get(st, kStHoAct, 4)) : 0;
  bool carry_mirror = last && cur.carry_mirror;
  bool carry_rule = last && cur.carry_rule;
  bool carry_fail = last && cur.carry_fail;
  if (good && (carry_mirror || carry_rule || carry_fail)) carried++;
  int rule_act = get(en, kEnRulValid, 1) ? int(get(en, kEnRulAct, 4)) : 0;
  int verdict = mw_ref::verdict_max(rule_act & 3, ho_verdict(ho_act));
  int rank = mw_ref::verdict_rank(verdict);
  bool tro_drop = get(st, kStAct, 3) == kDrop;
  bool held_copy = tro_drop && get(st, kStTroReason, 4) == kRsnHeldCopy;
  uint32_t first = uint32_t(get(st, kStSeq, 32)) + ((get(st, kStFlags, 8) & 2) ? 1 : 0);
  uint32_t len = uint32_t(get(st, kStPayLen, 17));
  bool covers = tcp && has_slot && cur.drop_valid && len > 0 && uint32_t(cur.drop_seq - first) < len;
  bool scanned = get(st, kStAct, 3) == kScan && get(st, kStScanLen, 14) != 0;

  pk.good = good;
  pk.left = held_left(st, good);
  if (!good)
    pk.reason = lost ? kLost : kDropFrame;
  else if (held && !split)
    pk.reason = kKept;
  else if (has_slot && cur.blocked)
    pk.reason = kDropBlocked;
  else if ((tro_drop && !held_copy) || carry_fail ||
           ((get(en, kEnSetOvf, 1) || get(en, kEnChainOvf, 1)) && ((ph.fail_mode >> get(st, kStHdrGroup, 4)) & 1)))
    pk.reason = kDropFail;
  else if (held_copy)
    pk.reason = kDropTcp;
  else if (carry_rule)
    pk.reason = kDropRule;
  else if (covers)
    pk.reason = kDropTcp;
  else if (rank != 0)
    pk.reason = kDropRule;
  else if ((pstat == mw_ref::kPstatParseErr || pstat == mw_ref::kPstatHdrLong) && ph.parse_action)
    pk.reason = kDropParse;
  else
    pk.reason = kPass;

  Slice s = cur;
  if (get(st, kStNewflow, 1) || get(st, kStEpochChg, 1) || get(en, kEnRulStatic, 1)) s.dirty = true;
  if (good && pk.reason != kKept && rank == 2) s.blocked = true;
  // mw_tro drops are never scanned, so a scanned fail drop is an overflow
  if (good && (pk.reason == kDropRule || pk.reason == kDropFail) && tcp && scanned && !cur.drop_valid) {
    s.drop_valid = true;
    s.drop_seq = first + uint32_t(get(st, kStScanOff, 14));
  }

  // Alert record, a content rule before a header-only rule
  bool rule_alert = get(en, kEnAlertValid, 1);
  bool ho_alert = (ho_act & 4) != 0;
  // Only frames that reach the rule verdict make an alert or a mirror request
  bool verdict_row = pk.reason == kDropRule || pk.reason == kDropParse || pk.reason == kPass;
  bool mirror_bit = ((rule_act | ho_act) & 8) != 0;
  pk.mirror = verdict_row && (mirror_bit || carry_mirror);
  pk.has_alert = verdict_row && (rule_alert || ho_alert);

  // A good split pass keeps the frame and adds its verdict to the carry, and any other
  // copy that is not kept ends the carry
  if (good && split) {
    s.carry_mirror = s.carry_mirror || (verdict_row && mirror_bit);
    s.carry_rule = s.carry_rule || pk.reason == kDropRule;
    s.carry_fail = s.carry_fail || pk.reason == kDropFail;
    pk.reason = kKept;
    pk.mirror = false;
  } else if (copy && !(good && held)) {
    s.carry_mirror = s.carry_rule = s.carry_fail = false;
  }
  pk.commit = has_slot;
  pk.next_slice = s;
  if (pk.has_alert) fill_alert(pk, st, en, (rank == 2 ? 2 : rank == 1 ? 1 : 0) | ((rule_act | ho_act) & 0xC));
}

// The next directed case: its packet with START and END fields set by hand, or an eviction
// Cells of the frame, linked, with random bytes past its end
void Bench::place_cells(Packet &pk, int ncells) {
  for (int i = 0; i < ncells; i++) {
    int cell = free_cells_list.front();
    free_cells_list.pop_front();
    pk.cells.push_back(cell);
    cell_owner[cell] = pk.id;
    for (int j = 0; j < 256; j++) {
      size_t at = size_t(i) * 256 + size_t(j);
      cell_data[cell][j] = at < pk.frame.size() ? pk.frame[at] : uint8_t(rng());
    }
  }
  for (int i = 0; i < ncells; i++) cell_next[pk.cells[i]] = i + 1 < ncells ? pk.cells[i + 1] : int(pick(kCells));
}

bool Bench::make_directed() {
  const Case &c = ph.cases[generated];
  if (directed_flow.empty()) directed_flow.assign(kCaseFlows, -1);
  int &f = directed_flow[c.flow];
  if (f < 0) {
    FlowState nf;
    nf.tcp = kCaseTcp[c.flow];
    nf.key.proto = nf.tcp ? 6 : 17;
    nf.key.sport = uint16_t(1024 + c.flow);
    nf.key.dport = 2000;
    nf.key.src = mw_ref::ipv4_mapped(10, 0, 0, uint8_t(c.flow));
    nf.key.dst = mw_ref::ipv4_mapped(10, 1, 0, 1);
    flows.push_back(nf);
    f = int(flows.size()) - 1;
  }
  FlowState &flow = flows[f];
  if (c.refill) {
    cache_flow(f);
    refill_slot(f);
    generated++;
    return true;
  }
  if (c.evict) {
    cache_flow(f);
    evict_slot(flow.slot);
    Rec &e = ev_expect.back();
    if (get(e.data, kCxBlocked, 1) != uint32_t(c.blocked) || get(e.data, kCxDropValid, 1) != uint32_t(c.drop_seq >= 0) ||
        (c.drop_seq >= 0 && get(e.data, kCxDropSeq, 32) != uint32_t(c.drop_seq)))
      fail(std::string(c.name) + ": bench slice differs from the case");
    generated++;
    return true;
  }

  Packet pk;
  pk.id = int(packets.size());
  pk.directed_case = &c;
  bool split = c.pass == kSplitPass || c.pass == kCopySplitPass;
  bool copy = c.pass == kCopyPass || c.pass == kCopySplitPass;
  // A copy is the frame of its split pass, byte for byte
  if (copy && !flow.split_frame.empty())
    pk.frame = flow.split_frame;
  else
    pk.frame = build_frame(flow, c.seq, c.flags, c.payload);
  if (split) flow.split_frame = pk.frame;
  int ncells = int((pk.frame.size() + 255) / 256);
  if (int(free_cells_list.size()) < ncells) return false;
  bool newflow = flow.fresh;
  flow.fresh = false;
  cache_flow(f);
  place_cells(pk, ncells);

  mw_ref::ParseResult pr = mw_ref::parse_frame(pk.frame, false);
  int status = c.bad ? (c.status >= 0 ? c.status : mw_ref::kFstatTrunc) : mw_ref::kFstatGood;
  Bits st = random_bits();
  put(st, kStHandle, 12, pk.cells[0]);
  put(st, kStCells, 6, ncells);
  if (status == kFstatLost) put(st, kStReinj, 1, 1);
  pk.epoch = int(pick(256));
  put(st, kStEpoch, 8, pk.epoch);
  put(st, kStPstat, 3, pr.pstat);
  put(st, kStFlowpkt, 1, pr.flowpkt);
  put(st, kStIpvalid, 1, 1);
  std::vector<uint32_t> key = mw_ref::key_words(pr.key);
  for (int i = 0; i < mw_ref::kKeyBits; i++) put(st, kStKey + i, 1, (key[i / 32] >> (i % 32)) & 1);
  put(st, kStFrameLen, 14, pk.frame.size());
  put(st, kStPayOff, 9, pr.payload_offset);
  put(st, kStPayLen, 17, pr.payload_length);
  put(st, kStSeq, 32, pr.tcp_seq);
  put(st, kStFlags, 8, pr.tcp_flags);
  put(st, kStHoValid, 1, c.ho_act != 0);
  put(st, kStHoAct, 4, c.ho_act);
  put(st, kStHoRule, 12, 20);
  put(st, kStHdrGroup, 4, kCaseGroup[c.flow]);
  put(st, kStFlwStat, 3, newflow ? kFlwNew : kFlwHit);
  put(st, kStAct, 3, c.act);
  put(st, kStTroReason, 4, c.tro_reason);
  put(st, kStScanOff, 14, c.act == kScan ? c.scan_off : 0);
  put(st, kStScanLen, 14, c.act == kScan ? c.payload - c.scan_off : 0);
  put(st, kStStreamOff, 32, rng());
  put(st, kStNewflow, 1, newflow);
  put(st, kStEpochChg, 1, 0);
  put(st, kStSplit, 1, split);
  put(st, kStCopy, 1, copy);

  Bits en = random_bits();
  put(en, kEnHandle, 12, pk.cells[0]);
  put(en, kEnCells, 6, ncells);
  put(en, kEnStatus, 3, status);
  put(en, kEnFrameLen, 14, pk.frame.size());
  put(en, kEnRulValid, 1, c.rule_act >= 0);
  put(en, kEnRulAct, 4, c.rule_act >= 0 ? c.rule_act : 0);
  put(en, kEnAlertValid, 1, c.rule_act >= 0 && (c.rule_act & 4));
  put(en, kEnAlertRule, 15, 100 + generated);
  put(en, kEnChainOvf, 1, c.chain_ovf);
  put(en, kEnSetOvf, 1, c.set_ovf);
  put(en, kEnRulStatic, 1, 0);

  pk.reason = c.reason;
  pk.good = !c.bad;
  pk.left = held_left(st, pk.good);
  pk.flow = f;
  pk.commit = true;
  Slice next = slot_slice[flow.slot];
  next.dirty = next.dirty || newflow;
  next.blocked = c.blocked;
  next.drop_valid = c.drop_seq >= 0;
  next.drop_seq = c.drop_seq >= 0 ? uint32_t(c.drop_seq) : next.drop_seq;
  pk.next_slice = next;
  pk.mirror = c.mirror;
  pk.has_alert = c.action >= 0;
  if (pk.has_alert) fill_alert(pk, st, en, c.action);

  Rec rs;
  rs.type = kStart;
  rs.slot = uint32_t(flow.slot);
  rs.flow = uint32_t(f);
  rs.data = st;
  rs.packet = pk.id;
  Rec re = rs;
  re.type = kEnd;
  re.data = en;
  in.push_back(rs);
  in.push_back(re);
  if (pk.has_alert) {
    alert_expect.push_back(pk.alert);
    alert_packet.push_back(pk.id);
  }
  packets.push_back(pk);
  generated++;
  live++;
  return true;
}

// One packet, with tokens ahead of it when its flow is not cached
bool Bench::make_packet() {
  if (ph.cases) return make_directed();
  int kind = ph.clean ? 99 : int(pick(100));
  int payload = chance(ph.big) ? int(pick(8900)) : int(pick(1400));
  if (chance(10)) payload = int(pick(8));
  if (ph.clean) payload = 1460;
  Packet pk;
  pk.id = int(packets.size());
  FlowState *flow = nullptr;
  int f = -1;
  int flw_stat = kFlwNone;
  bool newflow = false;
  if (kind < 8) {
    pk.frame = build_other(60 + int(pick(ph.big ? 3000 : 600)));
  } else {
    if (flows.empty() || chance(5)) {
      FlowState nf;
      nf.tcp = ph.clean || chance(80);
      nf.ipv6 = !ph.clean && chance(30);
      nf.key.ipv6 = nf.ipv6;
      nf.key.proto = nf.tcp ? 6 : 17;
      nf.key.sport = uint16_t(rng());
      nf.key.dport = uint16_t(rng());
      for (int i = 0; i < 16; i++) {
        nf.key.src[i] = uint8_t(rng());
        nf.key.dst[i] = uint8_t(rng());
      }
      if (!nf.ipv6) {
        nf.key.src = mw_ref::ipv4_mapped(uint8_t(rng()), uint8_t(rng()), uint8_t(rng()), uint8_t(rng()));
        nf.key.dst = mw_ref::ipv4_mapped(uint8_t(rng()), uint8_t(rng()), uint8_t(rng()), uint8_t(rng()));
      }
      nf.next_seq = rng();
      flows.push_back(nf);
      f = int(flows.size()) - 1;
    } else {
      f = int(pick(uint32_t(flows.size())));
    }
    flow = &flows[f];
    if (kind < 11) {
      flw_stat = chance(50) ? kFlwFull : kFlwDramErr;
      f = -1;
    } else {
      newflow = flow->fresh;
      flow->fresh = false;
      if (newflow) flow->dram = Slice();
      flw_stat = newflow ? kFlwNew : (chance(20) ? kFlwFilled : kFlwHit);
    }
    uint32_t seq = flow->next_seq;
    // Some segments go back over a saved drop sequence
    if (f >= 0 && flow->tcp && flow->slot >= 0 && slot_slice[flow->slot].drop_valid && chance(50) &&
        payload > 0) {
      // Often exactly at the edges: first byte, last byte, one past it
      static const int kEdge[4] = {0, -1, 0, 1};
      int edge = int(pick(6));
      uint32_t back = edge < 4 ? uint32_t(payload + kEdge[edge]) : pick(uint32_t(payload) + 2);
      if (edge == 0) back = 0;
      seq = slot_slice[flow->slot].drop_seq - back;
    } else if (f >= 0 && !flow->tcp && chance(5)) {
      payload = 0;
    }
    uint8_t flags = ph.clean ? 0x10 : uint8_t(pick(256) & (chance(70) ? 0x1D : 0x1F));
    pk.frame = build_frame(*flow, seq, flags, payload);
    flow->next_seq = seq + uint32_t(payload);
  }
  if (pk.frame.size() > 9216) pk.frame.resize(9216);
  int ncells = int((pk.frame.size() + 255) / 256);
  if (int(free_cells_list.size()) < ncells) return false;
  if (f >= 0) cache_flow(f);

  place_cells(pk, ncells);

  mw_ref::ParseResult pr = mw_ref::parse_frame(pk.frame, false);
  Bits st = random_bits();
  put(st, kStHandle, 12, pk.cells[0]);
  put(st, kStCells, 6, ncells);
  pk.epoch = int(pick(256));
  put(st, kStEpoch, 8, pk.epoch);
  int pstat = pr.pstat;
  if (f < 0 && flw_stat == kFlwNone && chance(10)) pstat = mw_ref::kPstatHdrLong;
  put(st, kStPstat, 3, pstat);
  put(st, kStFlowpkt, 1, pr.flowpkt);
  put(st, kStIpvalid, 1, pr.ip_version != 0);
  std::vector<uint32_t> key = mw_ref::key_words(pr.key);
  for (int i = 0; i < mw_ref::kKeyBits; i++) put(st, kStKey + i, 1, (key[i / 32] >> (i % 32)) & 1);
  put(st, kStFrameLen, 14, pk.frame.size());
  put(st, kStPayOff, 9, pr.payload_offset);
  put(st, kStPayLen, 17, pr.payload_length);
  put(st, kStHash1, 32, pr.hash1);
  put(st, kStHash2, 32, pr.hash2);
  put(st, kStSeq, 32, pr.tcp_seq);
  put(st, kStFlags, 8, pr.tcp_flags);
  bool ho = chance(25);
  put(st, kStHoValid, 1, ho);
  // Verdicts other than pass are kept rare, or every flow ends up blocked
  put(st, kStHoAct, 4, (pick(4) << 2) | (chance(15) ? (chance(70) ? 1 : pick(4)) : 0));
  put(st, kStHoRule, 12, pick(4096));
  put(st, kStFlwStat, 3, flw_stat);
  int act = kNoscan;
  uint32_t off = 0, scan = 0;
  if (ph.clean) {
    put(st, kStHoValid, 1, 0);
  } else if (flw_stat <= kFlwNew || flw_stat == kFlwFull || flw_stat == kFlwDramErr) {
    int r = int(pick(100));
    if (r < 8) {
      act = kDrop;
    } else if (r < 20 || pr.payload_length == 0) {
      act = kNoscan;
    } else {
      act = kScan;
      off = chance(30) ? pick(uint32_t(pr.payload_length)) : 0;
      scan = uint32_t(pr.payload_length) - off;
    }
  }
  // Held segments, without a rule or header-only result
  bool hold = ph.hold && f >= 0 && flow->tcp && flw_stat <= kFlwNew && chance(ph.hold);
  if (hold) {
    act = kHold;
    off = scan = 0;
    put(st, kStHoValid, 1, 0);
  }
  put(st, kStAct, 3, act);
  put(st, kStScanOff, 14, off);
  put(st, kStScanLen, 14, scan);
  put(st, kStStreamOff, 32, rng());
  put(st, kStNewflow, 1, newflow);
  put(st, kStEpochChg, 1, chance(5));
  // Split passes of scanned TCP segments, and copies with no split pass in between, so the
  // carry is checked against the verdict table and not the order that mw_tro keeps
  put(st, kStSplit, 1, f >= 0 && flow->tcp && act == kScan && chance(8));
  put(st, kStCopy, 1, f >= 0 && !ph.clean && chance(20));

  Bits en = random_bits();
  put(en, kEnHandle, 12, pk.cells[0]);
  put(en, kEnCells, 6, ncells);
  int status = (ph.clean || chance(90)) ? 0 : 1 + pick(4);
  // Lost frames come back from the held region, so they are re-injected
  if (ph.lost && chance(ph.lost)) {
    status = kFstatLost;
    put(st, kStReinj, 1, 1);
  }
  put(en, kEnStatus, 3, status);
  put(en, kEnFrameLen, 14, pk.frame.size());
  bool rule_valid = ph.clean ? ph.mirror_all : chance(30);
  put(en, kEnRulValid, 1, rule_valid);
  int rule_act = ph.clean ? 8 : int((pick(4) << 2) | (chance(25) ? (chance(70) ? 1 : pick(4)) : 0));
  put(en, kEnRulAct, 4, rule_act);
  put(en, kEnRulRule, 15, pick(32768));
  put(en, kEnAlertValid, 1, rule_valid && (rule_act & 4));
  put(en, kEnAlertRule, 15, pick(32768));
  if (hold) {
    put(en, kEnRulValid, 1, 0);
    put(en, kEnAlertValid, 1, 0);
  }

  bool has_slot = f >= 0;
  Slice cur = has_slot ? slot_slice[flows[f].slot] : Slice();
  decide(pk, st, en, cur, has_slot, flow && flow->tcp);
  pk.flow = f;

  Rec rs;
  rs.type = kStart;
  rs.slot = has_slot ? uint32_t(flows[f].slot) : pick(1u << 13);
  rs.flow = has_slot ? uint32_t(f) : 0;
  rs.data = st;
  rs.packet = pk.id;
  Rec re = rs;
  re.type = kEnd;
  re.data = en;
  in.push_back(rs);
  in.push_back(re);
  if (pk.has_alert) {
    alert_expect.push_back(pk.alert);
    alert_packet.push_back(pk.id);
  }
  packets.push_back(pk);
  generated++;
  live++;
  return true;
}

void Bench::drive() {
  top->time_now = cycle;
  top->parse_action = ph.parse_action;
  top->fail_mode = ph.fail_mode;
  top->m_axis_tready = !chance(ph.axis_stall);
  top->pbf_req_ready = !chance(ph.grant_loss);
  top->free_ready = !chance(ph.side_stall);
  top->al_ready = !chance(ph.side_stall);
  top->ev_ready = !chance(ph.side_stall);
  top->mir_ready = !chance(ph.side_stall);
  top->mir_done = !mirror_taken.empty() && mirror_taken.front().due <= cycle && !chance(ph.side_stall);

  // Cell responses two cycles after the grant
  top->pbf_rsp_valid = 0;
  if (!responses.empty() && responses.front().due == cycle) {
    int c = responses.front().cell;
    responses.pop_front();
    top->pbf_rsp_valid = 1;
    for (int w = 0; w < 64; w++) {
      uint32_t v = 0;
      for (int k = 0; k < 4; k++) v |= uint32_t(cell_data[c][w * 4 + k]) << (8 * k);
      top->pbf_rsp_data[w] = v;
    }
    top->pbf_rsp_next = cell_next[c];
    if (cell_owner[c] >= 0) packets[cell_owner[c]].responses++;
  }

  if (!offer) {
    if (in.empty() && generated < ph.packets) make_packet();
    offer = !in.empty() && !chance(ph.idle);
  }
  top->up_valid = offer;
  if (offer) {
    const Rec &r = in.front();
    top->up_type = r.type;
    top->up_slot = r.slot;
    top->up_flow = r.flow;
    top->up_tag = r.tag;
    for (int i = 0; i < 32; i++) top->up_data[i] = r.data[i];
  }
}

void Bench::sample() {
  for (int i = 0; i < 9; i++) dut_evt[i] += (top->evt >> i) & 1;
  dut_mirror_busy += (top->evt >> 9) & 1;

  // Directed packets: each decision's reason, in END order
  int seen_reason = -1;
  for (int r : {kPass, kDropRule, kDropBlocked, kDropFrame, kDropParse, kDropFail, kDropTcp})
    if ((top->evt >> r) & 1) seen_reason = r;
  if (ph.cases && seen_reason >= 0) {
    if (reason_case.empty()) {
      fail("decision with no directed packet waiting");
    } else {
      const Case &c = *reason_case.front();
      reason_case.pop_front();
      if (seen_reason != c.reason)
        fail(std::string(c.name) + ": " + kEventName[seen_reason] + ", expected " + kEventName[c.reason]);
    }
  }

  // held_done at the good END of each kept frame, with its epoch, and held_left with it
  // for the frames that leave the swap drain
  if (top->held_left_valid && !top->held_done_valid) fail("held_left_valid without held_done_valid");
  if (top->held_done_valid) {
    held_seen++;
    if (top->held_left_valid) left_seen++;
    if (held_expect.empty()) {
      fail("held done with no kept frame");
    } else {
      const Held &h = held_expect.front();
      const Packet &pk = packets[h.packet];
      std::string name = pk.directed_case ? std::string(pk.directed_case->name) : "packet " + std::to_string(pk.id);
      if (top->held_done_epoch != uint32_t(h.epoch)) fail(name + ": held done epoch");
      if (bool(top->held_left_valid) != h.left)
        fail(name + ": held_left_valid " + std::to_string(top->held_left_valid) + ", expected " +
             std::to_string(h.left));
      held_expect.pop_front();
    }
  }

  // done pulse a cycle after each release, with the frame's epoch
  if (done_pending >= 0) {
    if (!top->done_valid) fail("no done pulse after a free");
    else if (top->done_epoch != packets[done_pending].epoch) fail("done epoch");
    done_pending = -1;
  } else if (top->done_valid) {
    fail("done pulse without a free");
  }

  // Records in
  if (top->up_valid && top->up_ready) {
    Rec r = in.front();
    in.pop_front();
    offer = false;
    if (r.type == kEnd) {
      Packet &pk = packets[r.packet];
      pk.end_in = true;
      pk.end_taken = cycle;
      if (pk.commit) slot_slice[flows[pk.flow].slot] = pk.next_slice;
      if (pk.reason == kKept) {
        // mw_tro moves a kept frame, so its cells go back here and must never be freed
        held_expect.push_back({pk.epoch, pk.left, pk.id});
        if (pk.left) left_expected++;
        kept_frames++;
        if (pk.has_alert) {
          exp_max[kAlert]++;
          exp_min[kAlert]++;
        }
        if (pk.mirror) fail("packet " + std::to_string(pk.id) + " is kept and cannot be mirrored");
        pk.freed = true;
        live--;
        for (int x : pk.cells) {
          cell_owner[x] = -1;
          free_cells_list.push_back(x);
        }
      } else {
        if (pk.reason == kLost) {
          lost_ends++;
        } else {
          if (pk.directed_case) reason_case.push_back(pk.directed_case);
          exp_max[pk.reason]++;
        }
        if (pk.has_alert) exp_max[kAlert]++;
        if (pk.mirror) {
          exp_max[kMirror]++;
          mirror_expect.push_back(pk.id);
        }
        if (pk.reason == kPass) {
          pass_order.push_back(pk.id);
          for (int c : pk.cells) req_expect.push_back(c);
        }
      }
    }
  }

  // Mirror requests in END order, done after a random copy time
  if (top->mir_done) {
    packets[mirror_taken.front().packet].mirror_done = true;
    mirror_taken.pop_front();
    mirrors_done++;
  }
  if (top->mir_valid && top->mir_ready) {
    // Copies dropped with every tag in use make no request
    while (!mirror_expect.empty() && uint32_t(packets[mirror_expect.front()].cells[0]) != top->mir_handle) {
      mirror_expect.pop_front();
      mirror_skipped++;
    }
    if (mirror_expect.empty()) {
      fail("mirror request with none expected");
    } else {
      Packet &pk = packets[mirror_expect.front()];
      mirror_expect.pop_front();
      if (top->mir_handle != uint32_t(pk.cells[0])) fail("mirror handle of packet " + std::to_string(pk.id));
      if (top->mir_len != pk.frame.size()) fail("mirror length of packet " + std::to_string(pk.id));
      if (pk.freed) fail("mirror request after the free of packet " + std::to_string(pk.id));
      pk.mirror_requested = true;
      mirror_taken.push_back({pk.id, cycle + 1 + pick(ph.side_stall > 20 ? 400 : 40)});
    }
  }

  // Cell requests: the cells of passed frames, in order
  if (top->pbf_req_valid && top->pbf_req_ready) {
    int c = top->pbf_req_cell;
    if (req_expect.empty() || req_expect.front() != c) {
      fail("cell request " + std::to_string(c) + " expected " +
           (req_expect.empty() ? std::string("none") : std::to_string(req_expect.front())));
    } else {
      req_expect.pop_front();
    }
    responses.push_back({cycle + 2, c});
  }

  // Egress beats
  if (top->m_axis_tvalid && top->m_axis_tready) {
    last_progress = cycle;
    if (beats == 0) first_beat = cycle;
    beats++;
    last_beat = cycle;
    if (egress_packet < 0) {
      if (pass_order.empty()) {
        fail("frame out that should not pass");
        return;
      }
      egress_packet = pass_order.front();
      pass_order.pop_front();
      egress_bytes = 0;
      uint64_t wait = cycle - packets[egress_packet].end_taken;
      latency_min = std::min(latency_min, wait);
    }
    Packet &pk = packets[egress_packet];
    bool last = top->m_axis_tlast;
    size_t left = pk.frame.size() - egress_bytes;
    uint64_t keep = top->m_axis_tkeep;
    uint64_t want_keep = left >= 64 ? ~0ull : ((1ull << left) - 1);
    if (keep != want_keep || last != (left <= 64)) {
      fail("packet " + std::to_string(pk.id) + " beat at byte " + std::to_string(egress_bytes) + " keep or last");
    }
    for (int k = 0; k < 64 && size_t(k) < left; k++) {
      uint8_t seen = uint8_t(top->m_axis_tdata[k / 4] >> (8 * (k % 4)));
      if (seen != pk.frame[egress_bytes + size_t(k)]) {
        fail("packet " + std::to_string(pk.id) + " byte " + std::to_string(egress_bytes + size_t(k)));
        break;
      }
    }
    egress_bytes += 64;
    if (last || egress_bytes >= pk.frame.size()) {
      egress_packet = -1;
      sent_frames++;
    }
  }

  // Releases: once per frame, all its cells, a passed frame only after it was read
  if (top->free_valid && top->free_ready) {
    last_progress = cycle;
    int c = top->free_head;
    int id = cell_owner[c];
    if (id < 0 || packets[id].cells[0] != c || packets[id].freed || !packets[id].end_in) {
      fail("free of cell " + std::to_string(c) + " that heads no decided frame");
    } else {
      Packet &pk = packets[id];
      if (top->free_cells != pk.cells.size()) fail("free cell count of packet " + std::to_string(id));
      if (pk.reason == kPass && pk.responses != int(pk.cells.size()))
        fail("packet " + std::to_string(id) + " freed before all its cells were read");
      if (pk.reason != kPass && pk.responses != 0) fail("dropped packet " + std::to_string(id) + " was read");
      if (pk.mirror && !pk.mirror_done && pk.mirror_requested) fail("mirrored packet " + std::to_string(id) + " freed before its copy ended");
      pk.freed = true;
      live--;
      if (pk.reason != kPass) dropped_frames++;
      for (int x : pk.cells) {
        cell_owner[x] = -1;
        free_cells_list.push_back(x);
      }
      if (pk.reason == kLost) {
        lost_freed++;
      } else {
        exp_min[pk.reason]++;
      }
      if (pk.has_alert) exp_min[kAlert]++;
      if (pk.mirror) exp_min[kMirror]++;
      done_pending = id;
    }
  }

  // Alert records, in order, timestamp between the END and now
  if (top->al_valid && top->al_ready) {
    if (alert_expect.empty()) {
      fail("alert record with none expected");
    } else {
      std::array<uint8_t, 64> seen{};
      for (int k = 0; k < 64; k++) seen[k] = uint8_t(top->al_data[k / 4] >> (8 * (k % 4)));
      const Packet &pk = packets[alert_packet.front()];
      uint64_t ts = 0;
      for (int k = 0; k < 8; k++) ts |= uint64_t(seen[56 + k]) << (8 * k);
      for (int k = 56; k < 64; k++) seen[k] = 0;
      if (seen != alert_expect.front()) {
        for (int k = 0; k < 64; k++)
          if (seen[k] != alert_expect.front()[k]) {
            fail((pk.directed_case ? std::string(pk.directed_case->name) + ": " : std::string()) +
                 "alert record of packet " + std::to_string(pk.id) + " byte " + std::to_string(k) + " expected " +
                 std::to_string(alert_expect.front()[k]) + " seen " + std::to_string(seen[k]));
            break;
          }
      }
      if (ts < pk.end_taken || ts > cycle) fail("alert timestamp");
      alert_expect.pop_front();
      alert_packet.pop_front();
      alerts_seen++;
    }
  }

  // Evicted contexts, in order
  if (top->ev_valid && top->ev_ready) {
    if (ev_expect.empty()) {
      fail("evicted context with none expected");
    } else {
      const Rec &e = ev_expect.front();
      Bits seen;
      for (int i = 0; i < 32; i++) seen[i] = top->ev_ctx[i];
      if (seen != e.data || top->ev_slot != e.slot || top->ev_flow != e.flow ||
          bool(top->ev_static_dirty) != ev_dirty_expect.front())
        fail("evicted context of slot " + std::to_string(e.slot) + " flow " + std::to_string(e.flow) + ": blocked " +
             std::to_string(get(seen, kCxBlocked, 1)) + " drop sequence " + std::to_string(get(seen, kCxDropValid, 1)) +
             "/" + std::to_string(get(seen, kCxDropSeq, 32)) + ", expected " + std::to_string(get(e.data, kCxBlocked, 1)) +
             " " + std::to_string(get(e.data, kCxDropValid, 1)) + "/" + std::to_string(get(e.data, kCxDropSeq, 32)));
      ev_expect.pop_front();
      ev_dirty_expect.pop_front();
      evicts_seen++;
    }
  }
}

int Bench::run_phase(const Phase &p) {
  ph = p;
  rng.seed(p.seed);
  // Every directed case is reported, behind whatever errors it causes
  print_limit = errors + (p.cases ? 1000 : 25);
  generated = 0;
  int errors_before = errors;
  bool reset_done = p.reset_after == 0;
  last_progress = cycle;
  uint64_t limit = cycle + 3000000;
  sent_frames = dropped_frames = alerts_seen = evicts_seen = 0;
  kept_frames = carried = 0;
  lost_ends = lost_freed = 0;
  held_seen = left_seen = left_expected = 0;
  beats = 0;
  latency_min = ~0ull;
  while (cycle < limit) {
    if (!reset_done && generated >= p.reset_after) {
      reset_done = true;
      std::printf("  [%s] reset at cycle %llu with %zu frames to send\n", p.name.c_str(), (unsigned long long)cycle,
                  pass_order.size());
      reset(3);
      for (int i = 0; i < 9; i++) {
        if (dut_evt[i] < exp_min[i] || dut_evt[i] > exp_max[i])
          fail(std::string("event ") + kEventName[i] + " count at reset");
        dut_evt[i] = exp_min[i] = exp_max[i] = 0;
      }
      mirror_skipped = dut_mirror_busy = 0;
      lose_all();
      last_progress = cycle;
      // A record offered in the first cycle after reset
      if (make_packet()) offer = true;
    }
    tick();
    bool idle = in.empty() && pass_order.empty() && egress_packet < 0 && alert_expect.empty() && ev_expect.empty();
    if (generated >= p.packets && idle && live == 0) break;
    if (cycle - last_progress > 20000) {
      fail("watchdog: no egress or release for 20000 cycles");
      break;
    }
  }
  // The last held END may still be in the decision stages
  for (int i = 0; i < 20; i++) tick();
  if (!held_expect.empty()) {
    const Packet &pk = packets[held_expect.front().packet];
    fail(std::to_string(held_expect.size()) + " kept frames without held done, the first " +
         (pk.directed_case ? std::string(pk.directed_case->name) : "packet " + std::to_string(pk.id)));
  }
  held_expect.clear();
  if (left_seen != left_expected)
    fail("held_left_valid pulses " + std::to_string(left_seen) + ", expected " + std::to_string(left_expected));
  if (p.hold && (left_expected == 0 || kept_frames == left_expected))
    fail("phase held no plain frame or no kept pass");
  std::printf("  [%s] %d held done pulses, %d with held left (%d expected)\n", p.name.c_str(), held_seen, left_seen,
              left_expected);
  // Mirror verdicts left without a request were dropped with every tag in use
  mirror_skipped += mirror_expect.size();
  mirror_expect.clear();
  if (mirror_skipped != dut_mirror_busy)
    fail("mirror copies dropped busy " + std::to_string(dut_mirror_busy) + " expected " +
         std::to_string(mirror_skipped));
  std::printf("  [%s] %llu mirror copies dropped with every tag in use\n", p.name.c_str(),
              (unsigned long long)mirror_skipped);
  mirror_skipped = dut_mirror_busy = 0;
  for (int i = 0; i < 20; i++) tick();
  for (int i = 0; i < 9; i++) {
    if (dut_evt[i] != exp_min[i] || exp_min[i] != exp_max[i])
      fail(std::string("event ") + kEventName[i] + " count " + std::to_string(dut_evt[i]) + " expected " +
           std::to_string(exp_max[i]));
  }
  if (int(free_cells_list.size()) != kCells) fail("cells not returned: " + std::to_string(kCells - free_cells_list.size()));
  std::printf("  [%s] %d packets, %d sent, %d dropped, %d kept, %d alerts, %d evictions; pass %llu rule %llu "
              "blocked %llu frame %llu parse %llu fail %llu tcp %llu mirror %llu, %s\n",
              p.name.c_str(), generated, sent_frames, dropped_frames, kept_frames, alerts_seen, evicts_seen,
              (unsigned long long)dut_evt[kPass], (unsigned long long)dut_evt[kDropRule],
              (unsigned long long)dut_evt[kDropBlocked], (unsigned long long)dut_evt[kDropFrame],
              (unsigned long long)dut_evt[kDropParse], (unsigned long long)dut_evt[kDropFail],
              (unsigned long long)dut_evt[kDropTcp], (unsigned long long)dut_evt[kMirror],
              errors == errors_before ? "ok" : "FAILED");
  if (carried) std::printf("  [%s] %d last passes took a carried verdict\n", p.name.c_str(), carried);
  if (lost_ends || p.lost || p.cases == kLostCases) {
    std::printf("  [%s] %d lost frames dropped uncounted, %d freed\n", p.name.c_str(), lost_ends, lost_freed);
    if (lost_ends == 0 || lost_freed != lost_ends) fail("lost frames taken and freed differ, or none was sent");
  }
  if (p.clean) {
    double rate = beats ? double(beats) / double(last_beat - first_beat + 1) : 0.0;
    std::printf("  [%s] egress %.3f beats a cycle over %llu beats, END to first beat at least %llu cycles\n",
                p.name.c_str(), rate, (unsigned long long)beats, (unsigned long long)latency_min);
    if (rate < 0.95) fail("egress rate under 0.95 beats a cycle");
  }
  dut_evt = {};
  exp_min = {};
  exp_max = {};
  return errors - errors_before;
}

}  // namespace

int main(int argc, char **argv) {
  Bench bench;
  bench.ctx->commandArgs(argc, argv);
  bench.reset(4);
#if SLOTS > 64
  // Full size: few evictions, the whole slot address in use
  const Phase phases[] = {
      {"random", 51, 2000, 20, 10, 10, 5, 1000, true, 0xA5A5, 10, false},
      {"fail-closed-resend", 52, kResendCount, 20, 10, 10, 5, 0, false, kDirectedFailMode, 0, false, false,
       kResendCases},
      {"header-only-mask", 53, kHeaderCount, 20, 10, 10, 5, 0, false, kDirectedFailMode, 0, false, false,
       kHeaderCases},
      {"split-carry", 54, kCarryCount, 20, 10, 10, 5, 0, false, kDirectedFailMode, 0, false, false, kCarryCases},
      {"held-left", 55, kLeftCount, 20, 10, 10, 5, 0, false, kDirectedFailMode, 0, false, false, kLeftCases},
      {"held-random", 56, 1500, 20, 10, 10, 5, 700, true, 0x0F0F, 10, false, false, nullptr, 15},
      {"lost-directed", 57, kLostCount, 20, 10, 10, 5, 0, false, kDirectedFailMode, 0, false, false, kLostCases},
      {"lost-random", 58, 1500, 20, 10, 10, 5, 0, true, 0x0F0F, 10, false, false, nullptr, 15, 8},
  };
#else
  const Phase phases[] = {
      {"smooth", 31, 3000, 0, 0, 0, 0, 0, false, 0, 5, false},
      {"backpressure", 32, 3000, 40, 30, 20, 10, 0, true, 0x00FF, 10, false},
      {"stalled-axis", 33, 1500, 85, 10, 50, 0, 0, false, 0xFFFF, 20, false},
      {"reset", 34, 3000, 30, 20, 10, 5, 1500, true, 0x5555, 10, false},
      {"after-reset", 35, 2000, 10, 10, 5, 0, 0, false, 0, 5, false},
      {"egress-rate", 36, 400, 0, 0, 0, 0, 0, false, 0, 0, true},
      {"egress-rate-mirrored", 37, 400, 0, 0, 0, 0, 0, false, 0, 0, true, true},
      {"fail-closed-resend", 38, kResendCount, 20, 10, 10, 5, 0, false, kDirectedFailMode, 0, false, false,
       kResendCases},
      {"header-only-mask", 39, kHeaderCount, 20, 10, 10, 5, 0, false, kDirectedFailMode, 0, false, false,
       kHeaderCases},
      {"split-carry", 40, kCarryCount, 20, 10, 10, 5, 0, false, kDirectedFailMode, 0, false, false, kCarryCases},
      {"held-left", 41, kLeftCount, 20, 10, 10, 5, 0, false, kDirectedFailMode, 0, false, false, kLeftCases},
      {"held-random", 42, 3000, 30, 20, 10, 5, 1500, true, 0x5555, 10, false, false, nullptr, 15},
      {"lost-directed", 43, kLostCount, 40, 30, 20, 10, 0, false, kDirectedFailMode, 0, false, false, kLostCases},
      {"lost-random", 44, 3000, 30, 20, 20, 5, 1500, true, 0x5555, 10, false, false, nullptr, 15, 8},
  };
#endif
  // +phase=NAME runs that phase alone
  std::string only;
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+phase=", 0) == 0) only = std::string(argv[i]).substr(7);
  int ran = 0;
  for (const Phase &p : phases)
    if (only.empty() || p.name == only) {
      bench.run_phase(p);
      ran++;
    }
  if (ran == 0) fail("no phase named " + only);
#if VM_COVERAGE
  // coverage builds write their data from final
  bench.top->final();
#endif
  if (errors) {
    std::printf("FAIL test-vdt (%d slots): %d errors\n", SLOTS, errors);
    return 1;
  }
  std::printf("PASS test-vdt (%d slots)\n", SLOTS);
  return 0;
}
