// mw_tro unit test: TCP segment sequences against a small TCP model
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../common/bits.h"
#include "Vmw_tro.h"
#include "verilated.h"

#ifndef SLOTS
#define SLOTS 16
#endif

namespace {

// Record and field positions, as in the include files
constexpr int kStart = 0, kEnd = 1, kFill = 2, kEvict = 3, kFlush = 4;
constexpr int kStFlwStat = 712, kStProto = 320, kStSeq = 448, kStFlags = 480, kStPayLen = 361;
constexpr int kStGroup = 512, kStNewflow = 785, kStEpoch = 19, kStEpochChg = 786;
constexpr int kStAct = 716, kStDisc = 719, kStAnom = 720, kStReason = 721, kStScanOff = 725;
constexpr int kStScanLen = 739, kStStreamOff = 753, kStSplit = 787, kStCopy = 788;
constexpr int kEnStatus = 18;
constexpr int kCxTcp = 528, kCxTcpW = 69, kCxHeld = 631, kCxHeldW = 154, kCxOwed = 1010;
constexpr int kCxEpoch = 298, kCxTroEpochValid = 1014, kCxTroEpoch = 1015, kCxTroStale = 1023;
constexpr int kFlwHit = 0, kFlwFilled = 1, kFlwNew = 2, kFlwFull = 3, kFlwDramErr = 4, kFlwNone = 5;
constexpr int kScan = 0, kNoscan = 1, kDrop = 2;
constexpr int kRsnNone = 0, kRsnOoo = 1, kRsnTableFull = 3, kRsnDramErr = 4;
constexpr int kTcpNone = 0, kTcpSyn = 1, kTcpOpen = 2, kTcpFin = 3, kTcpRst = 4;
constexpr uint8_t kFin = 1, kSyn = 2, kRst = 4;
enum { kEvInorder, kEvRetrans, kEvAnomaly, kEvOoo, kEvFailOpen, kEvFailClosed, kEvRst, kEvDropSeq };

using Bits = std::array<uint32_t, 32>;

using mw_bits::get;
using mw_bits::put;

struct Rec {
  int type = 0;
  uint32_t slot = 0, flow = 0, tag = 0;
  Bits data{};
  int packet = -1;               // index of the packet for START and END
  std::array<int, 8> events{};   // END: events the packet counts
};

// The TCP slice of one flow as the model keeps it
struct Slice {
  int state = kTcpNone;
  bool valid = false;
  uint32_t next = 0, base = 0;
  bool anom = false;
  std::array<uint64_t, 3> held{};  // 154 pass-through bits
  unsigned owed = 0;               // 4 pass-through bits
  bool epoch_valid = false;        // epoch of the last packet decided
  unsigned epoch = 0;
  bool stale = false;              // chains saved under an older epoch
};

void slice_to(Bits &d, const Slice &s) {
  put(d, kCxTcp, 3, s.state);
  put(d, kCxTcp + 3, 1, s.valid);
  put(d, kCxTcp + 4, 32, s.next);
  put(d, kCxTcp + 36, 32, s.base);
  put(d, kCxTcp + 68, 1, s.anom);
  put(d, kCxHeld, 64, s.held[0]);
  put(d, kCxHeld + 64, 64, s.held[1]);
  put(d, kCxHeld + 128, 26, s.held[2]);
  put(d, kCxOwed, 4, s.owed);
  put(d, kCxTroEpochValid, 1, s.epoch_valid);
  put(d, kCxTroEpoch, 8, s.epoch);
  put(d, kCxTroStale, 1, s.stale);
}

Slice slice_from(const Bits &d) {
  Slice s;
  s.state = int(get(d, kCxTcp, 3));
  s.valid = get(d, kCxTcp + 3, 1);
  s.next = uint32_t(get(d, kCxTcp + 4, 32));
  s.base = uint32_t(get(d, kCxTcp + 36, 32));
  s.anom = get(d, kCxTcp + 68, 1);
  s.held = {get(d, kCxHeld, 64), get(d, kCxHeld + 64, 64), get(d, kCxHeld + 128, 26)};
  s.owed = unsigned(get(d, kCxOwed, 4));
  s.epoch_valid = get(d, kCxTroEpochValid, 1);
  s.epoch = unsigned(get(d, kCxTroEpoch, 8));
  s.stale = get(d, kCxTroStale, 1);
  return s;
}

// What the model says for one START
struct Decision {
  int act = kNoscan, reason = kRsnNone;
  bool disc = false, anom = false;
  uint32_t scan_off = 0, scan_len = 0, stream_off = 0;
  bool commit = false;
  Slice next_slice;
  std::array<int, 8> events{};
};

// The TCP model, written from the ordering rules: first segment sets base and
// next, in order scans, a partial overlap scans the new part with the anomaly
// flag, a wholly old segment is not scanned, a gap takes the group's fail mode.
Decision decide(int flw_stat, bool tcp, uint32_t seq, uint8_t flags, uint32_t len, int group,
                bool newflow, const Slice &cur, uint16_t fail_mode) {
  Decision d;
  // Only a truncated frame claims more payload than 14 bits hold
  if (len >= (1u << 14)) return d;
  bool closed = (fail_mode >> group) & 1;
  bool has_slot = flw_stat == kFlwHit || flw_stat == kFlwFilled || flw_stat == kFlwNew;
  if (flw_stat == kFlwFull || flw_stat == kFlwDramErr) {
    if (closed) {
      d.act = kDrop;
      d.reason = flw_stat == kFlwFull ? kRsnTableFull : kRsnDramErr;
      d.events[kEvFailClosed] = 1;
    } else {
      d.act = len ? kScan : kNoscan;
      d.disc = len != 0;
      d.scan_len = len;
      d.events[kEvFailOpen] = 1;
    }
    return d;
  }
  if (!has_slot) return d;
  if (!tcp) {
    d.act = len ? kScan : kNoscan;
    d.disc = len != 0;
    d.scan_len = len;
    return d;
  }

  bool syn = flags & kSyn, fin = flags & kFin, rst = flags & kRst;
  Slice s = cur;
  bool init = !s.valid || newflow;
  uint32_t first = seq + (syn ? 1 : 0);
  if (init) {
    s.base = first;
    s.next = first;
  }
  int64_t start = int32_t(first - s.next);  // signed distance from next
  int64_t end = start + int64_t(len);
  uint32_t new_next = s.next;
  bool reached = false;
  d.commit = true;
  d.events[kEvRst] = rst;
  if (len == 0) {
    reached = (start == 0);
    if (reached && fin) new_next = s.next + 1;
  } else if (start == 0) {
    d.act = kScan;
    d.scan_len = len;
    d.stream_off = first - s.base;
    new_next = first + len + (fin ? 1 : 0);
    d.events[kEvInorder] = 1;
  } else if (start < 0 && end > 0) {
    d.act = kScan;
    d.anom = true;
    d.scan_off = uint32_t(-start);
    d.scan_len = uint32_t(end);
    d.stream_off = s.next - s.base;
    new_next = first + len + (fin ? 1 : 0);
    d.events[kEvAnomaly] = 1;
  } else if (start < 0) {
    d.events[kEvRetrans] = 1;
  } else if (closed) {
    d.act = kDrop;
    d.reason = kRsnOoo;
    d.commit = false;
    d.events[kEvOoo] = 1;
    d.events[kEvFailClosed] = 1;
  } else {
    d.act = kScan;
    d.disc = true;
    d.scan_len = len;
    d.stream_off = first - s.base;
    new_next = first + len + (fin ? 1 : 0);
    d.events[kEvOoo] = 1;
    d.events[kEvFailOpen] = 1;
  }
  if (rst || cur.state == kTcpRst)
    s.state = kTcpRst;
  else if (fin || cur.state == kTcpFin)
    s.state = kTcpFin;
  else if (syn && (init || cur.state == kTcpSyn))
    s.state = kTcpSyn;
  else
    s.state = kTcpOpen;
  s.valid = true;
  s.next = new_next;
  s.anom = cur.anom || d.anom;
  d.next_slice = s;
  return d;
}

struct Flow {
  bool tcp = true;
  Slice dram;          // context as last written back
  int slot = -1;       // cache slot, -1 when not cached
  bool fresh = true;   // next packet is the flow's first
  uint32_t isn = 0;
};

struct Phase {
  std::string name;
  uint32_t seed;
  int packets;
  int backpressure;   // percent of cycles dn_ready is low
  int idle;           // percent of cycles with no record offered
  int reset_after;    // packets before a reset in mid-traffic, 0 none
  uint16_t fail_mode;
  bool directed;
};

std::mt19937 rng;
uint64_t cycle = 0;
int errors = 0;

void fail(const std::string &what) {
  if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  errors++;
}

uint32_t pick(uint32_t n) { return n ? rng() % n : 0; }
bool chance(int percent) { return int(rng() % 100) < percent; }

Bits random_bits() {
  Bits b;
  for (auto &w : b) w = rng();
  return b;
}

class Bench {
 public:
  Bench() {
    ctx = std::make_unique<VerilatedContext>();
    ctx->randReset(2);
    top = std::make_unique<Vmw_tro>(ctx.get());
  }

  int run_phase(const Phase &p);
  void reset(int cycles);

  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vmw_tro> top;

 private:
  void tick();
  void drive();
  void sample();
  void make_packet();
  void directed_packet();
  void cache_flow(int f);
  void emit_packet(int f, int flw_stat, bool tcp, uint32_t seq, uint8_t flags, uint32_t len, bool bad,
                   bool newflow);
  void lose_cache();

  Phase ph{};
  std::vector<Flow> flows;
  std::vector<int> slot_flow = std::vector<int>(SLOTS, -1);
  std::deque<Rec> in;
  std::deque<Rec> expect;
  struct Pending {
    int flow = -1;
    bool bad = false;
    Decision d;
    unsigned epoch = 0;
    bool stale = false;
  };
  unsigned epoch_now = 0;
  std::deque<Pending> pending;  // packets whose END is not yet taken
  std::array<uint64_t, 8> dut_evt{}, exp_evt{}, exp_evt_max{};
  int generated = 0;
  uint64_t last_progress = 0;
  bool offer = false;
  int directed_step = 0;
};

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
  top->dn_ready = 0;
  for (int i = 0; i < cycles; i++) {
    top->clk = 0;
    top->eval();
    // The first edge applies reset to registers that start from random values
    if (i > 0 && (top->up_ready || top->dn_valid)) fail("ready or valid high in reset");
    top->clk = 1;
    top->eval();
    cycle++;
  }
  top->rst_n = 1;
}

// Flows lose their cached slices; the context in "DRAM" stays
void Bench::lose_cache() {
  for (auto &f : flows) f.slot = -1;
  slot_flow.assign(SLOTS, -1);
  in.clear();
  expect.clear();
  pending.clear();
}

void Bench::cache_flow(int f) {
  Flow &flow = flows[f];
  if (flow.slot >= 0) return;
  int slot = int(pick(SLOTS));
  if (slot_flow[slot] >= 0) {
    // EVICT: our slice goes out with the rest of the record unchanged
    int victim = slot_flow[slot];
    Rec ev;
    ev.type = kEvict;
    ev.slot = slot;
    ev.flow = victim;
    ev.data = random_bits();
    in.push_back(ev);
    Rec out = ev;
    slice_to(out.data, flows[victim].dram);
    expect.push_back(out);
    flows[victim].slot = -1;
  }
  Rec fill;
  fill.type = kFill;
  fill.slot = slot;
  fill.flow = f;
  fill.tag = pick(64);
  fill.data = random_bits();
  slice_to(fill.data, flow.dram);
  if (chance(70)) put(fill.data, kCxEpoch, 8, epoch_now);
  // A FILL without our epoch takes mw_flw's stored one
  if (!flow.dram.epoch_valid) {
    flow.dram.epoch_valid = true;
    flow.dram.epoch = unsigned(get(fill.data, kCxEpoch, 8));
    flow.dram.stale = false;
  }
  in.push_back(fill);
  expect.push_back(fill);
  slot_flow[slot] = f;
  flow.slot = slot;
  if (chance(5)) {
    Rec flush;
    flush.type = kFlush;
    flush.slot = pick(SLOTS);
    flush.flow = pick(1u << 24);
    flush.data = random_bits();
    in.push_back(flush);
    expect.push_back(flush);
  }
}

void Bench::emit_packet(int f, int flw_stat, bool tcp, uint32_t seq, uint8_t flags, uint32_t len,
                        bool bad, bool newflow) {
  Rec st;
  st.type = kStart;
  st.data = random_bits();
  int group = int(pick(16));
  put(st.data, kStFlwStat, 3, flw_stat);
  put(st.data, kStProto, 8, tcp ? 6 : 17);
  put(st.data, kStSeq, 32, seq);
  put(st.data, kStFlags, 8, flags | (pick(256) & 0xF8));
  put(st.data, kStPayLen, 17, len);
  put(st.data, kStGroup, 4, group);
  put(st.data, kStNewflow, 1, newflow);
  // Epochs change now and then, and the previous one stays live for a while
  if (chance(2)) epoch_now = (epoch_now + 1) & 0xFF;
  unsigned epoch = f < 0 ? pick(256) : (chance(15) ? (epoch_now - 1) & 0xFF : epoch_now);
  put(st.data, kStEpoch, 8, epoch);
  Slice cur;
  if (f >= 0) {
    st.slot = flows[f].slot;
    st.flow = f;
    cur = flows[f].dram;
  } else {
    st.slot = pick(1u << 13);
    st.flow = pick(1u << 24);
  }
  Decision d = decide(flw_stat, tcp, seq, flags, len, group, newflow, cur, ph.fail_mode);
  Rec out = st;
  put(out.data, kStAct, 3, d.act);
  put(out.data, kStDisc, 1, d.disc);
  put(out.data, kStAnom, 1, d.anom);
  put(out.data, kStReason, 4, d.reason);
  put(out.data, kStScanOff, 14, d.scan_off);
  put(out.data, kStScanLen, 14, d.scan_len);
  put(out.data, kStStreamOff, 32, d.stream_off);
  // mw_ver keeps saved chains at a packet that carries none, so after a
  // flagged packet without chains the next carrying one is flagged too
  bool carry = f >= 0 && tcp && d.act == kScan && d.scan_len != 0;
  bool chg = f >= 0 && !newflow && (cur.epoch != epoch || (cur.stale && carry));
  bool stale = !newflow && !carry && (cur.stale || chg);
  put(out.data, kStEpochChg, 1, chg);
  // No held segments without HOLD, so never a split resend
  put(out.data, kStSplit, 1, 0);
  put(out.data, kStCopy, 1, 0);
  st.packet = out.packet = generated;
  in.push_back(st);
  expect.push_back(out);

  Rec en;
  en.type = kEnd;
  en.slot = st.slot;
  en.flow = st.flow;
  en.data = random_bits();
  put(en.data, kEnStatus, 3, bad ? 1 + pick(4) : 0);
  en.packet = generated;
  in.push_back(en);
  if (!bad) en.events = d.events;
  expect.push_back(en);
  pending.push_back({f, bad, d, epoch, stale});
  generated++;
}

// Random stimulus: segments placed around the model's next sequence number
void Bench::make_packet() {
  int kind = int(pick(100));
  uint32_t len = chance(85) ? pick(1461) : pick(9001);
  bool bad = chance(8);
  if (chance(2)) {
    len = (1u << 14) + pick(100000);
    bad = true;
  }
  if (kind < 6) {
    int stat = kind < 2 ? kFlwNone : (kind < 4 ? kFlwFull : kFlwDramErr);
    if (kind == 1) stat = 6 + int(pick(2));  // unused codes count as no flow
    emit_packet(-1, stat, chance(70), rng(), uint8_t(pick(8)), len, bad, false);
    return;
  }
  int f;
  if (flows.empty() || chance(4)) {
    Flow nf;
    nf.tcp = chance(85);
    nf.isn = chance(20) ? uint32_t(0xFFFFFFFFu - pick(20000)) : rng();
    flows.push_back(nf);
    f = int(flows.size()) - 1;
  } else {
    f = int(pick(uint32_t(flows.size())));
  }
  Flow &flow = flows[f];
  bool newflow = false;
  if (flow.fresh) {
    // A new flow's FILL carries a zero slice, sometimes stale bits
    if (flow.slot < 0) flow.dram = Slice();
    if (chance(30) && flow.slot < 0) {
      Bits junk = random_bits();
      flow.dram = slice_from(junk);
    }
    newflow = true;
  }
  cache_flow(f);
  int stat = newflow ? kFlwNew : (chance(20) ? kFlwFilled : kFlwHit);
  if (!flow.tcp) {
    flow.fresh = false;
    emit_packet(f, stat, false, rng(), 0, len, bad, newflow);
    return;
  }
  const Slice &s = flow.dram;
  uint32_t seq;
  uint8_t flags = 0;
  bool init = newflow || !s.valid;
  if (init) {
    seq = flow.isn;
    if (chance(70)) {
      flags = kSyn;
      if (chance(70)) len = 0;
    }
  } else {
    int how = int(pick(100));
    uint32_t k = 1 + pick(chance(80) ? 3000 : 100000);
    if (how < 45) {
      seq = s.next;
    } else if (how < 60) {
      seq = s.next - k;  // old or overlapping
    } else if (how < 75) {
      seq = s.next + k;  // gap
    } else if (how < 85) {
      seq = s.next - (len ? pick(len + 1) : 0);
    } else if (how < 90) {
      seq = rng();
    } else {
      seq = s.next;
      len = 0;
    }
    if (chance(5)) flags |= kSyn;
    if (chance(6)) flags |= kFin;
    if (chance(4)) flags |= kRst;
  }
  flow.fresh = false;
  emit_packet(f, stat, true, seq, flags, len, bad, newflow);
}

// Directed sequences on flows of their own, with hand-worked expectations
void Bench::directed_packet() {
  struct Step {
    int flow;
    uint32_t seq;
    uint8_t flags;
    uint32_t len;
    bool bad;
    int act;
    uint32_t scan_off, scan_len, stream_off;
  };
  // Flow 0: ISN 1000; flow 1 starts at 0xFFFFFF00 to cross the wrap; flow 2 is UDP
  static const Step steps[] = {
      {0, 1000, kSyn, 0, false, kNoscan, 0, 0, 0},            // SYN: base and next 1001
      {0, 1001, 0, 100, false, kScan, 0, 100, 0},             // in order
      {0, 1101, 0, 50, true, kScan, 0, 50, 100},              // bad END: no trace
      {0, 1101, 0, 50, false, kScan, 0, 50, 100},             // same again, in order
      {0, 1001, 0, 100, false, kNoscan, 0, 0, 0},             // wholly old
      {0, 1131, 0, 60, false, kScan, 20, 40, 150},            // overlap: 20 old bytes
      {0, 1300, 0, 10, false, kScan, 0, 10, 299},             // gap, group open
      {0, 1310, kFin, 5, false, kScan, 0, 5, 309},            // FIN: next 1316
      {0, 1316, 0, 0, false, kNoscan, 0, 0, 0},               // zero length
      {0, 1316, kRst, 8, false, kScan, 0, 8, 315},            // RST with data in order
      {1, 0xFFFFFF00u, kSyn, 0, false, kNoscan, 0, 0, 0},     // SYN near the wrap
      {1, 0xFFFFFF01u, 0, 0x200, false, kScan, 0, 0x200, 0},  // crosses 2^32
      {1, 0x101, 0, 16, false, kScan, 0, 16, 0x200},          // in order after the wrap
      {1, 0xFFFFFFF0u, 0, 0x130, false, kScan, 0x121, 0xF, 0x210},  // overlap across the wrap
      {2, 5, 0, 30, false, kScan, 0, 30, 0},                  // UDP
      {2, 5, 0, 0, false, kNoscan, 0, 0, 0},                  // empty UDP
  };
  constexpr int kSteps = sizeof(steps) / sizeof(steps[0]);
  if (directed_step >= kSteps) {
    make_packet();
    return;
  }
  while (flows.size() < 3) {
    Flow nf;
    nf.tcp = flows.size() != 2;
    flows.push_back(nf);
  }
  const Step &st = steps[directed_step++];
  Flow &flow = flows[st.flow];
  bool newflow = flow.fresh;
  if (newflow) flow.dram = Slice();
  cache_flow(st.flow);
  flow.fresh = false;
  emit_packet(st.flow, newflow ? kFlwNew : kFlwHit, flow.tcp, st.seq, st.flags, st.len, st.bad, newflow);
  const Decision &d = pending.back().d;
  if (ph.fail_mode == 0 && (d.act != st.act || d.scan_off != st.scan_off || d.scan_len != st.scan_len || d.stream_off != st.stream_off)) {
    char text[200];
    std::snprintf(text, sizeof text, "model disagrees with directed step %d: act %d off %u len %u stream %u",
                  directed_step - 1, d.act, d.scan_off, d.scan_len, d.stream_off);
    fail(text);
  }
}

void Bench::drive() {
  top->dn_ready = !chance(ph.backpressure);
  if (!offer) {
    if (in.empty() && generated < ph.packets) {
      if (ph.directed)
        directed_packet();
      else
        make_packet();
    }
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
  for (int i = 0; i < 8; i++) dut_evt[i] += (top->evt >> i) & 1;

  // Held-segment ports idle without HOLD
  if (top->rij_valid || top->mem_rd_valid || top->mem_wr_valid) fail("held-segment port active without HOLD");
  if (top->held_sent_valid || top->held_lost_valid || ((top->hold_evt >> 5) & 1))
    fail("held frame counted without HOLD");

  if (top->up_valid && top->up_ready) {
    Rec r = in.front();
    in.pop_front();
    offer = false;
    if (r.type == kEnd) {
      // The END is taken: the packet's change is the model's committed state
      Pending p = pending.front();
      pending.pop_front();
      if (!p.bad) {
        if (p.flow >= 0 && p.d.commit) flows[p.flow].dram = p.d.next_slice;
        // Every good END of a packet with a slot records its epoch
        if (p.flow >= 0) {
          flows[p.flow].dram.epoch = p.epoch;
          flows[p.flow].dram.stale = p.stale;
        }
        for (int i = 0; i < 8; i++) exp_evt_max[i] += p.d.events[i];
      }
    }
  }
  if (top->dn_valid && top->dn_ready) {
    last_progress = cycle;
    if (expect.empty()) {
      fail("record out with none expected");
      return;
    }
    Rec e = expect.front();
    expect.pop_front();
    Bits seen;
    for (int i = 0; i < 32; i++) seen[i] = top->dn_data[i];
    bool same = top->dn_type == e.type && top->dn_slot == e.slot && top->dn_flow == e.flow &&
                top->dn_tag == e.tag && seen == e.data;
    if (!same) {
      char text[300];
      std::snprintf(text, sizeof text,
                    "record %d (packet %d): type %d/%d slot %u/%u act %llu/%llu off %llu/%llu len %llu/%llu "
                    "stream %llu/%llu disc %llu/%llu anom %llu/%llu (expected/seen)",
                    e.type, e.packet, e.type, top->dn_type, e.slot, top->dn_slot,
                    (unsigned long long)get(e.data, kStAct, 3), (unsigned long long)get(seen, kStAct, 3),
                    (unsigned long long)get(e.data, kStScanOff, 14), (unsigned long long)get(seen, kStScanOff, 14),
                    (unsigned long long)get(e.data, kStScanLen, 14), (unsigned long long)get(seen, kStScanLen, 14),
                    (unsigned long long)get(e.data, kStStreamOff, 32),
                    (unsigned long long)get(seen, kStStreamOff, 32), (unsigned long long)get(e.data, kStDisc, 1),
                    (unsigned long long)get(seen, kStDisc, 1), (unsigned long long)get(e.data, kStAnom, 1),
                    (unsigned long long)get(seen, kStAnom, 1));
      fail(text);
      {
        for (int i = 0; i < 1024; i++)
          if (get(e.data, i, 1) != get(seen, i, 1)) {
            std::printf("  first differing bit %d\n", i);
            break;
          }
      }
    }
    // Events of a packet have been counted once its END has left
    for (int i = 0; i < 8; i++) exp_evt[i] += e.events[i];
  }
}

int Bench::run_phase(const Phase &p) {
  ph = p;
  rng.seed(p.seed);
  if (p.directed) {
    // Directed flows start fresh; slots the model forgets are simply refilled
    flows.clear();
    slot_flow.assign(SLOTS, -1);
  }
  generated = 0;
  directed_step = 0;
  top->fail_mode = p.fail_mode;
  top->held_base = 0;
  top->hold_timeout = 0;
  top->tick = 0;
  top->mem_rd_ready = 0;
  top->mem_rdat_valid = 0;
  top->mem_wr_ready = 0;
  top->mem_wdat_ready = 0;
  top->mem_b_valid = 0;
  top->pbf_req_ready = 0;
  top->pbf_rsp_valid = 0;
  top->free_ready = 0;
  top->rij_ready = 0;
  top->flush_ready = 0;
  top->drain_freed = 0;
  top->held_done = 0;
  int errors_before = errors;
  bool reset_done = p.reset_after == 0;
  last_progress = cycle;
  uint64_t limit = cycle + 400000;
  while (cycle < limit) {
    if (!reset_done && generated >= p.reset_after) {
      // Reset with records in flight: events of packets still inside may or
      // may not have been counted, everything else must match
      reset_done = true;
      std::printf("  [%s] reset at cycle %llu with %zu records expected out\n", p.name.c_str(),
                  (unsigned long long)cycle, expect.size());
      reset(3);
      for (int i = 0; i < 8; i++) {
        if (dut_evt[i] < exp_evt[i] || dut_evt[i] > exp_evt_max[i]) fail("event count at reset " + std::to_string(i));
        dut_evt[i] = exp_evt[i] = exp_evt_max[i] = 0;
      }
      lose_cache();
      // A FILL offered in the first cycle after reset
      if (flows.empty()) flows.push_back(Flow());
      cache_flow(0);
      offer = true;
      last_progress = cycle;
    }
    tick();
    if (in.empty() && expect.empty() && pending.empty() && generated >= p.packets) break;
    if (cycle - last_progress > 5000) {
      fail("watchdog: no output for 5000 cycles");
      break;
    }
  }
  for (int i = 0; i < 20; i++) tick();
  for (int i = 0; i < 8; i++) {
    if (dut_evt[i] != exp_evt[i] || exp_evt[i] != exp_evt_max[i]) {
      fail("event " + std::to_string(i) + " count " + std::to_string(dut_evt[i]) + " expected " +
           std::to_string(exp_evt[i]));
    }
  }
  std::printf("  [%s] %d packets, events in-order %llu retrans %llu anomaly %llu ooo %llu open %llu "
              "closed %llu rst %llu, %s\n",
              p.name.c_str(), generated, (unsigned long long)dut_evt[0], (unsigned long long)dut_evt[1],
              (unsigned long long)dut_evt[2], (unsigned long long)dut_evt[3], (unsigned long long)dut_evt[4],
              (unsigned long long)dut_evt[5], (unsigned long long)dut_evt[6],
              errors == errors_before ? "ok" : "FAILED");
  dut_evt = {};
  exp_evt = {};
  exp_evt_max = {};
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
      {"directed", 11, 16, 0, 0, 0, 0x0000, true},
      {"random", 41, 3000, 20, 10, 1500, 0x5A5A, false},
  };
#else
  const Phase phases[] = {
      {"directed", 11, 16, 0, 0, 0, 0x0000, true},
      {"directed-closed", 12, 16, 20, 10, 0, 0xFFFF, true},
      {"random", 21, 6000, 0, 0, 0, 0x5A5A, false},
      {"backpressure", 22, 6000, 40, 20, 0, 0x0F0F, false},
      {"reset", 23, 6000, 25, 10, 2500, 0x3C3C, false},
      {"after-reset", 24, 3000, 10, 5, 0, 0xFFFF, false},
  };
#endif
  for (const Phase &p : phases) bench.run_phase(p);
#if VM_COVERAGE
  // coverage builds write their data from final
  bench.top->final();
#endif
  if (errors) {
    std::printf("FAIL test-tro (%d slots): %d errors\n", SLOTS, errors);
    return 1;
  }
  std::printf("PASS test-tro (%d slots)\n", SLOTS);
  return 0;
}
