// mw_tro: ST_TRO_COPY on the re-injected copy of a frame that a split pass held
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "../../common/bits.h"
#include "Vmw_tro.h"
#include "verilated.h"

namespace {

constexpr int kStart = 0, kEnd = 1, kFill = 2, kFlush = 4;
constexpr int kStHandle = 0, kStCells = 12, kStReinj = 18, kStProto = 320, kStPayLen = 361;
constexpr int kStSeq = 448, kStFlags = 480, kStGroup = 512, kStFlwStat = 712;
constexpr int kStAct = 716, kStScanOff = 725, kStScanLen = 739, kStSplit = 787, kStCopy = 788;
constexpr int kEnHandle = 0, kEnCells = 12, kEnStatus = 18, kEnFrameLen = 21;
constexpr int kScan = 0, kNoscan = 1, kDrop = 2, kHold = 3;
constexpr int kMark = 1, kDrainEnd = 2;
constexpr unsigned kFlwHit = 0, kFlwNone = 5;
constexpr uint64_t kHeldBase = 0x40000000ull;
constexpr int kCredit = 288;

using Bits = std::array<uint32_t, 32>;

using mw_bits::get;
using mw_bits::put;

struct Rec {
  int type = 0;
  uint32_t slot = 0, flow = 0;
  Bits data{};
};

// Packet buffer bytes: the first two bytes of a cell hold its index
uint8_t cell_byte(unsigned cell, unsigned k) {
  if (k == 0) return uint8_t(cell);
  if (k == 1) return uint8_t(cell >> 8);
  return uint8_t(cell * 7 + k * 13 + 1);
}

struct Seg {
  uint32_t seq, len;
  unsigned handle, frame_len;
  bool reinj = false;
  unsigned flw_stat = kFlwHit;
};

Rec start_rec(unsigned slot, unsigned flow, const Seg &s) {
  Rec r;
  r.type = kStart;
  r.slot = slot;
  r.flow = flow;
  put(r.data, kStHandle, 12, s.handle);
  put(r.data, kStCells, 6, (s.frame_len + 255) / 256);
  put(r.data, kStReinj, 1, s.reinj);
  put(r.data, kStProto, 8, s.flw_stat == kFlwNone ? 0 : 6);
  put(r.data, kStPayLen, 17, s.len);
  put(r.data, kStSeq, 32, s.seq);
  put(r.data, kStFlags, 8, 0);
  put(r.data, kStGroup, 4, 0);
  put(r.data, kStFlwStat, 3, s.flw_stat);
  return r;
}

Rec end_rec(unsigned slot, unsigned flow, const Seg &s) {
  Rec r;
  r.type = kEnd;
  r.slot = slot;
  r.flow = flow;
  put(r.data, kEnHandle, 12, s.handle);
  put(r.data, kEnCells, 6, (s.frame_len + 255) / 256);
  put(r.data, kEnStatus, 3, 0);
  put(r.data, kEnFrameLen, 14, s.frame_len);
  return r;
}

struct Out {
  int type;
  unsigned slot;
  int act, scan_off, scan_len;
  bool reinj;
  uint32_t seq;
  bool split, copy;
};

struct Msg {
  int kind;
  unsigned slot;
};

// The bench of test_hold.cpp, cut down: mw_pbf's hold reads, mw_mem with
// read credit and chosen error responses, mw_prs's re-injection port and
// mw_vdt's held_done, with 30% backpressure on every port
struct Harness {
  std::unique_ptr<Vmw_tro> dut;
  std::mt19937 rng{11};
  uint64_t cycle = 0;
  unsigned errors = 0;
  unsigned reinject_handle = 0;
  int busy_percent = 30;
  uint16_t fail_mode = 0;
  uint16_t tick_now = 0, timeout = 0;
  std::deque<Rec> up;
  std::vector<Out> out;
  std::vector<Msg> msgs;
  std::deque<uint64_t> mark_frees;
  std::vector<std::vector<uint8_t>> rij_frames;
  std::vector<uint8_t> rij_cur;
  std::deque<uint64_t> held_done_due;
  std::map<uint64_t, std::vector<uint8_t>> dram;
  // Frames whose first DRAM line is read back with an error response
  std::vector<std::vector<uint8_t>> error_heads;
  std::deque<std::pair<int, unsigned>> pbf_pipe;
  std::deque<std::pair<uint64_t, unsigned>> wr_q;
  std::deque<std::tuple<uint64_t, uint64_t, unsigned>> rd_q;
  int credit = kCredit;
  unsigned hold_count[9] = {};
  std::vector<unsigned> flushes;

  Harness() : dut(new Vmw_tro) {}
  bool chance(int p) { return int(rng() % 100) < p; }

  void fail(const std::string &what) {
    if (errors < 30) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
    errors++;
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    up.clear();
    pbf_pipe.clear();
    wr_q.clear();
    rd_q.clear();
    credit = kCredit;
    rij_cur.clear();
    mark_frees.clear();
    held_done_due.clear();
    for (int i = 0; i < cycles; i++) tick(true);
    dut->rst_n = 1;
  }

  void tick(bool in_reset = false) {
    Vmw_tro &d = *dut;
    d.held_base = kHeldBase;
    d.fail_mode = fail_mode;
    d.hold_timeout = timeout;
    d.tick = tick_now;
    d.up_valid = !up.empty() && !in_reset;
    if (d.up_valid) {
      d.up_type = up.front().type;
      d.up_slot = up.front().slot;
      d.up_flow = up.front().flow;
      d.up_tag = 0;
      for (int i = 0; i < 32; i++) d.up_data[i] = up.front().data[i];
    }
    d.dn_ready = chance(100 - busy_percent);
    d.pbf_req_ready = chance(100 - busy_percent);
    d.free_ready = chance(100 - busy_percent);
    d.mem_wr_ready = chance(100 - busy_percent);
    d.mem_wdat_ready = chance(100 - busy_percent);
    d.rij_ready = chance(100 - busy_percent);
    d.flush_ready = chance(100 - busy_percent);
    int frees = 0;
    while (!in_reset && frees < 2 && !mark_frees.empty() && mark_frees.front() <= cycle) {
      mark_frees.pop_front();
      frees++;
    }
    d.drain_freed = frees;
    d.held_done = !in_reset && !held_done_due.empty() && held_done_due.front() <= cycle;
    if (d.held_done) held_done_due.pop_front();
    d.mem_b_valid = 0;
    d.mem_b_tag = 0;
    d.mem_b_err = 0;
    d.pbf_rsp_valid = 0;
    if (!pbf_pipe.empty() && pbf_pipe.front().first == 0) {
      unsigned cell = pbf_pipe.front().second;
      pbf_pipe.pop_front();
      d.pbf_rsp_valid = 1;
      for (int w = 0; w < 64; w++) {
        uint32_t v = 0;
        for (int b = 0; b < 4; b++) v |= uint32_t(cell_byte(cell, w * 4 + b)) << (8 * b);
        d.pbf_rsp_data[w] = v;
      }
      d.pbf_rsp_next = (cell + 1) & 0xFFF;
    }
    // DRAM read data, one beat a cycle once due. An error beat still carries
    // the stored data, as the top-level DRAM model does.
    d.mem_rdat_valid = 0;
    d.mem_rdat_err = 0;
    d.mem_rdat_tag = 0;
    d.mem_rdat_last = 0;
    if (!rd_q.empty() && std::get<0>(rd_q.front()) <= cycle) {
      auto &r = rd_q.front();
      uint64_t a = std::get<1>(r);
      auto it = dram.find(a);
      if (it == dram.end()) fail("read of a DRAM line never written");
      for (int w = 0; w < 16; w++) {
        uint32_t v = 0;
        for (int b = 0; b < 4; b++) v |= uint32_t(it == dram.end() ? 0 : it->second[w * 4 + b]) << (8 * b);
        d.mem_rdat_data[w] = v;
      }
      d.mem_rdat_valid = 1;
      d.mem_rdat_err = it != dram.end() &&
                       std::find(error_heads.begin(), error_heads.end(), it->second) != error_heads.end();
      std::get<1>(r) += 64;
      if (--std::get<2>(r) == 0) {
        d.mem_rdat_last = 1;
        rd_q.pop_front();
      }
    }
    d.mem_rd_ready = !in_reset && chance(100 - busy_percent);
    d.clk = 0;
    d.eval();

    if (!in_reset) {
      if (d.up_valid && d.up_ready) up.pop_front();
      if (d.dn_valid && d.dn_ready) {
        Out o{int(d.dn_type),
              unsigned(d.dn_slot),
              int(get(d.dn_data, kStAct, 3)),
              int(get(d.dn_data, kStScanOff, 14)),
              int(get(d.dn_data, kStScanLen, 14)),
              bool(get(d.dn_data, kStReinj, 1)),
              uint32_t(get(d.dn_data, kStSeq, 32)),
              bool(get(d.dn_data, kStSplit, 1)),
              bool(get(d.dn_data, kStCopy, 1))};
        if (o.type != kStart) o.split = o.copy = false;
        // mw_vdt decides every good held END some cycles after it leaves
        if (o.type == kEnd && !out.empty() && out.back().type == kStart &&
            (out.back().act == kHold || out.back().split) && get(d.dn_data, kEnStatus, 3) == 0) {
          uint64_t due = cycle + 5 + rng() % 60;
          if (!held_done_due.empty()) due = std::max(due, held_done_due.back() + 1);
          held_done_due.push_back(due);
        }
        out.push_back(o);
      }
      if (d.drain_valid) msgs.push_back({int(d.drain_kind), unsigned(d.drain_slot)});
      if (d.drain_valid && d.drain_kind == kDrainEnd) mark_frees.push_back(cycle + 6);
      if (d.pbf_req_valid && d.pbf_req_ready) pbf_pipe.push_back({2, unsigned(d.pbf_req_cell)});
      if (d.mem_wr_valid && d.mem_wr_ready) wr_q.push_back({d.mem_wr_addr, unsigned(d.mem_wr_len) + 1});
      if (d.mem_wdat_valid && d.mem_wdat_ready) {
        if (wr_q.empty()) {
          fail("write data without a request");
        } else {
          std::vector<uint8_t> line(64);
          for (int k = 0; k < 64; k++) line[k] = uint8_t(d.mem_wdat_data[k / 4] >> (8 * (k % 4)));
          dram[wr_q.front().first] = line;
          wr_q.front().first += 64;
          if (--wr_q.front().second == 0) wr_q.pop_front();
        }
      }
      if (d.mem_rd_valid && d.mem_rd_ready) {
        unsigned beats = unsigned(d.mem_rd_len) + 1;
        if (int(beats) > credit) fail("read beyond the client's receive credit");
        credit -= int(beats);
        uint64_t due = cycle + 20;
        if (!rd_q.empty()) due = std::max(due, std::get<0>(rd_q.back()));
        rd_q.push_back({due, d.mem_rd_addr, beats});
      }
      if (d.mem_rdat_free) credit++;
      if (d.rij_valid && d.rij_ready) {
        for (int k = 0; k < 64; k++)
          if ((d.rij_keep >> k) & 1) rij_cur.push_back(uint8_t(d.rij_data[k / 4] >> (8 * (k % 4))));
        if (d.rij_last) {
          rij_frames.push_back(rij_cur);
          rij_cur.clear();
        }
      }
      for (int i = 0; i < 9; i++) hold_count[i] += (d.hold_evt >> i) & 1;
      if (d.flush_valid && d.flush_ready) flushes.push_back(unsigned(d.flush_flow));
    }
    for (auto &p : pbf_pipe) p.first--;
    d.clk = 1;
    d.eval();
    cycle++;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void send(const std::vector<Rec> &records) {
    for (auto &r : records) up.push_back(r);
    for (int i = 0; i < 2000 && !up.empty(); i++) tick();
    if (!up.empty()) fail("records not taken");
  }

  void slot_record(int type, unsigned slot, unsigned flow) {
    Rec r;
    r.type = type;
    r.slot = slot;
    r.flow = flow;
    send({r});
  }

  void fill(unsigned slot, unsigned flow) { slot_record(kFill, slot, flow); }

  void packet(unsigned slot, unsigned flow, const Seg &s) {
    send({start_rec(slot, flow, s), end_rec(slot, flow, s)});
  }

  static std::vector<uint8_t> frame_bytes(const Seg &s) {
    std::vector<uint8_t> v;
    for (unsigned k = 0; k < s.frame_len; k++) v.push_back(cell_byte(s.handle + k / 256, k % 256));
    return v;
  }

  // A held frame as mw_prs and mw_flw send it back, with a handle of its own
  Seg reinject(unsigned slot, unsigned flow, const Seg &s) {
    Seg r = s;
    r.reinj = true;
    r.handle = reinject_handle;
    reinject_handle += 10;
    packet(slot, flow, r);
    return r;
  }

  // The read of a frame's first line will answer with an error
  void read_error_on(const Seg &s) {
    std::vector<uint8_t> head = frame_bytes(s);
    head.resize(64);
    error_heads.push_back(head);
  }

  std::vector<Out> starts_of(unsigned slot) const {
    std::vector<Out> v;
    for (auto &o : out)
      if (o.type == kStart && o.slot == slot) v.push_back(o);
    return v;
  }

  unsigned msgs_of(unsigned slot, int kind) const {
    unsigned n = 0;
    for (auto &m : msgs) n += m.slot == slot && m.kind == kind;
    return n;
  }

  void expect_frames(size_t from, const std::vector<Seg> &segs, const std::string &what) {
    if (rij_frames.size() != from + segs.size()) {
      fail(what + ": " + std::to_string(rij_frames.size() - from) + " frames re-injected, expected " +
           std::to_string(segs.size()));
      return;
    }
    for (size_t k = 0; k < segs.size(); k++)
      if (rij_frames[from + k] != frame_bytes(segs[k])) fail(what + ": frame " + std::to_string(k));
  }

  // Decision of the index-th START of a slot; a negative offset is not compared
  void expect_start(unsigned slot, size_t index, uint32_t seq, int act, int scan_off, int scan_len,
                    const std::string &what) {
    auto v = starts_of(slot);
    if (index >= v.size()) {
      fail(what + ": START missing");
      return;
    }
    const Out &o = v[index];
    if (o.seq != seq || o.act != act || (scan_off >= 0 && o.scan_off != scan_off) || o.scan_len != scan_len) {
      char buf[256];
      std::snprintf(buf, sizeof buf, "%s: seq %u act %d off %d len %d, expected seq %u act %d off %d len %d",
                    what.c_str(), o.seq, o.act, o.scan_off, o.scan_len, seq, act, scan_off, scan_len);
      fail(buf);
    }
  }

  // Split and copy bits of every START of a slot, in output order, as a
  // string of one letter per START: '-' neither, 's' split, 'c' copy, 'b' both
  std::string marks_of(unsigned slot) const {
    std::string m;
    for (auto &o : starts_of(slot)) m += o.split ? (o.copy ? 'b' : 's') : (o.copy ? 'c' : '-');
    return m;
  }

  void expect_marks(unsigned slot, const std::string &want, const std::string &what) {
    std::string got = marks_of(slot);
    if (got != want) fail(what + ": START marks " + got + ", expected " + want);
  }

  size_t copies() const {
    size_t n = 0;
    for (auto &o : out) n += o.type == kStart && o.copy;
    return n;
  }
};

// Four other flows each start a drain that waits for its re-injected frame,
// so every drain entry is taken
std::vector<Seg> take_drain_entries(Harness &h, unsigned flow_base, unsigned handle_base) {
  std::vector<Seg> busy_held;
  size_t frames = h.rij_frames.size();
  for (unsigned k = 0; k < 4; k++) {
    unsigned slot = 8 + k, flow = flow_base + k;
    h.fill(slot, flow);
    Seg held{1200, 100, handle_base + 20 * k, 154};
    h.packet(slot, flow, Seg{1000, 100, handle_base + 5 + 20 * k, 154});
    h.packet(slot, flow, held);
    h.packet(slot, flow, Seg{1100, 100, handle_base + 10 + 20 * k, 154});
    h.run(300);
    busy_held.push_back(held);
  }
  if (h.rij_frames.size() != frames + 4) h.fail("four drains under way");
  return busy_held;
}

void begin_phase(Harness &h, unsigned handle) {
  h.out.clear();
  h.msgs.clear();
  h.rij_frames.clear();
  h.reinject_handle = handle;
}

// Split resend under fail closed. Next at 600 with 650 to 699 held, a resend
// of 600 to 749 is split. The drain sends the held copy (no mark) and then
// the frame, whose copy carries ST_TRO_COPY. Packets of the flow deferred
// behind the drain, one of them a second copy of the resend with the same
// sequence number and length, carry neither bit.
void split_phase(Harness &h) {
  begin_phase(h, 1000);
  h.fail_mode = 1;
  const unsigned s = 0, f = 0xA00;
  h.fill(s, f);
  Seg held{650, 50, 100, 104}, resend{600, 150, 110, 204};
  h.packet(s, f, Seg{500, 100, 105, 154});
  h.packet(s, f, held);
  h.packet(s, f, resend);
  // Both reach mw_tro while the drain runs
  h.packet(s, f, Seg{750, 50, 115, 104});
  h.packet(s, f, Seg{600, 150, 120, 204});
  h.run(400);
  h.expect_start(s, 2, 600, kScan, 0, 50, "split: pass 1 scans up to the held entry");
  h.expect_frames(0, {held, resend}, "split: held copy, then the frame");
  h.expect_marks(s, "--s", "split: before the copies");
  h.reinject(s, f, held);
  h.reinject(s, f, resend);
  h.run(200);
  h.expect_start(s, 3, 650, kScan, 0, 50, "split: held copy in order");
  h.expect_start(s, 4, 600, kScan, 100, 50, "split: copy scanned after the held copy");
  h.expect_start(s, 5, 750, kScan, 0, 50, "split: deferred packet after the copy");
  h.expect_start(s, 6, 600, kNoscan, 0, 0, "split: deferred second resend is old data");
  h.expect_marks(s, "--s-c--", "split");
  h.packet(s, f, Seg{800, 50, 125, 104});
  h.run(100);
  h.expect_marks(s, "--s-c---", "split: later packet");
  if (h.msgs_of(s, kMark) != 1 || h.msgs_of(s, kDrainEnd) != 1) h.fail("split: one drain");
}

// A copy split again under fail open. With 650 to 699 and 750 to 799 held, a
// resend of 600 to 849 is split, its copy is split again behind the first held
// copy, and the extended drain brings the second held copy and then the frame
// once more. Both copies of the frame carry the bit, the second one without
// ST_TRO_SPLIT.
void split_again_phase(Harness &h) {
  begin_phase(h, 1200);
  h.fail_mode = 0;
  const unsigned s = 1, f = 0xA01;
  h.fill(s, f);
  Seg one{650, 50, 130, 104}, two{750, 50, 135, 104}, resend{600, 250, 145, 304};
  h.packet(s, f, Seg{500, 100, 140, 154});
  h.packet(s, f, one);
  h.packet(s, f, two);
  h.packet(s, f, resend);
  h.packet(s, f, Seg{850, 50, 150, 104});
  h.run(400);
  h.expect_start(s, 3, 600, kScan, 0, 50, "split again: pass 1");
  h.expect_frames(0, {one, two, resend}, "split again: first drain");
  h.reinject(s, f, one);
  Seg two_again = h.reinject(s, f, two);
  Seg resend_again = h.reinject(s, f, resend);
  h.run(400);
  h.expect_start(s, 4, 650, kScan, 0, 50, "split again: first held copy in order");
  h.expect_start(s, 5, 750, kHold, 0, 0, "split again: second held copy held again");
  h.expect_start(s, 6, 600, kScan, 100, 50, "split again: pass 2 splits again");
  h.expect_frames(3, {two_again, resend_again}, "split again: extended drain");
  h.reinject(s, f, two_again);
  h.reinject(s, f, resend_again);
  h.run(200);
  h.expect_start(s, 7, 750, kScan, 0, 50, "split again: second held copy in order");
  h.expect_start(s, 8, 600, kScan, 200, 50, "split again: pass 3 scans the rest");
  h.expect_start(s, 9, 850, kScan, 0, 50, "split again: deferred packet");
  h.expect_marks(s, "---s--b-c-", "split again");
  if (h.msgs_of(s, kMark) != 1 || h.msgs_of(s, kDrainEnd) != 1) h.fail("split again: one drain, extended");
}

// Drains without a split: a gap closer's drain, and a hold-timeout FLUSH's
// drain under fail open. No START carries the bit.
void no_split_phase(Harness &h) {
  begin_phase(h, 1400);
  h.fail_mode = 0;
  const unsigned s = 2, f = 0xA02;
  h.fill(s, f);
  Seg a{1200, 100, 160, 154}, b{1300, 50, 165, 104};
  h.packet(s, f, Seg{1000, 100, 170, 154});
  h.packet(s, f, a);
  h.packet(s, f, b);
  h.packet(s, f, Seg{1100, 100, 175, 154});
  h.packet(s, f, Seg{1350, 50, 180, 104});
  h.run(400);
  h.expect_frames(0, {a, b}, "no split: gap closer's drain");
  h.reinject(s, f, a);
  h.reinject(s, f, b);
  h.run(200);
  h.expect_start(s, 4, 1200, kScan, 0, 100, "no split: first held copy");
  h.expect_start(s, 6, 1350, kScan, 0, 50, "no split: deferred packet");
  h.expect_marks(s, "-------", "no split: gap closer");

  Seg c{1500, 50, 185, 104}, d{1600, 50, 190, 104};
  h.packet(s, f, c);
  h.packet(s, f, d);
  h.run(100);
  h.flushes.clear();
  h.timeout = 5;
  h.tick_now += 10;
  for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1 || h.flushes[0] != f) h.fail("no split: flush request");
  h.slot_record(kFlush, s, f);
  h.run(300);
  h.timeout = 0;
  h.expect_frames(2, {c, d}, "no split: timeout drain");
  h.reinject(s, f, c);
  h.reinject(s, f, d);
  h.run(200);
  h.expect_start(s, 9, 1500, kScan, 0, 50, "no split: first frame of the timeout drain");
  h.expect_marks(s, "-----------", "no split: timeout drain");
}

// A resend over held bytes at next while every drain entry is taken waits
// (dropped). Once an entry is free, its next copy has nothing to scan in pass
// 1, so the frame is a plain hold (no ST_TRO_SPLIT) whose END starts the
// drain, and its copy, which comes back last, carries no mark either
void plain_hold_phase(Harness &h) {
  begin_phase(h, 1600);
  h.fail_mode = 1;
  std::vector<Seg> busy = take_drain_entries(h, 0x700, 3400);
  const unsigned s = 12, f = 0x710;
  h.fill(s, f);
  Seg one{3200, 100, 3500, 154}, two{3300, 50, 3505, 104}, resend{3100, 300, 3520, 354};
  Seg again{3100, 300, 3525, 354};
  h.packet(s, f, Seg{3000, 100, 3510, 154});
  h.packet(s, f, one);
  h.packet(s, f, two);
  h.packet(s, f, Seg{3100, 100, 3515, 154});
  h.packet(s, f, resend);
  h.run(200);
  h.expect_start(s, 4, 3100, kDrop, 0, 0, "plain hold: waits for a drain entry");
  h.reinject(8, 0x700, busy[0]);
  h.run(50);
  h.packet(s, f, again);
  h.run(600);
  h.expect_start(s, 5, 3100, kHold, 0, 0, "plain hold: entry at next");
  h.expect_frames(4, {one, two, again}, "plain hold: held entries, then the frame");
  h.reinject(s, f, one);
  h.reinject(s, f, two);
  h.reinject(s, f, again);
  h.run(200);
  h.expect_start(s, 8, 3100, kScan, 250, 50, "plain hold: the frame after the held copies");
  h.expect_marks(s, "---------", "plain hold");
  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0x700 + k, busy[k]);
  h.run(100);
  for (unsigned k = 0; k < 4; k++) h.expect_marks(8 + k, "----", "plain hold: busy flow " + std::to_string(k));
}

// DRAM read errors on held frames. mw_tro_rij counts the error and sends the
// frame on with whatever data came back, so what mw_prs and mw_flw make of it
// is open. Here the first frame of a split drain comes back with its sequence
// number garbled, then is lost to a frame without a slot, and last the split
// frame itself is read with an error and comes back whole. The mark goes on the
// split frame's copy every time and on nothing else.
void read_error_phase(Harness &h) {
  begin_phase(h, 1800);
  h.fail_mode = 1;

  // Garbled sequence number, same slot
  const unsigned s = 3, f = 0xA03;
  h.fill(s, f);
  Seg held{650, 50, 200, 104}, resend{600, 150, 205, 204};
  h.packet(s, f, Seg{500, 100, 210, 154});
  h.packet(s, f, held);
  h.read_error_on(held);
  unsigned read_errors = h.hold_count[5];
  h.packet(s, f, resend);
  h.run(400);
  h.expect_frames(0, {held, resend}, "read error: drain");
  if (h.hold_count[5] == read_errors) h.fail("read error: error response counted");
  Seg garbled = held;
  garbled.seq = 650 + 0x20000;
  h.reinject(s, f, garbled);
  h.reinject(s, f, resend);
  h.run(200);
  h.expect_start(s, 4, 600, kScan, 50, 100, "read error: copy scanned from next");
  h.expect_marks(s, "--s-c", "read error: garbled frame before the copy");
  if (h.msgs_of(s, kDrainEnd) != 1) h.fail("read error: drain ends");
  h.error_heads.clear();

  // The split frame itself read with an error, back in its slot
  const unsigned t = 4, g = 0xA04;
  h.fill(t, g);
  Seg t_held{650, 50, 220, 104}, t_resend{600, 150, 225, 204};
  h.packet(t, g, Seg{500, 100, 230, 154});
  h.packet(t, g, t_held);
  h.run(200);
  size_t frames = h.rij_frames.size();
  h.read_error_on(t_resend);
  h.packet(t, g, t_resend);
  h.run(400);
  h.expect_frames(frames, {t_held, t_resend}, "read error on the frame: drain");
  h.reinject(t, g, t_held);
  h.reinject(t, g, t_resend);
  h.run(200);
  h.expect_marks(t, "--s-c", "read error on the frame itself");
  h.error_heads.clear();

  // Lost: the first frame comes back as a frame without a slot. The drain of
  // slot 5 then waits for it for good, so this case goes last.
  const unsigned u = 5, k = 0xA05;
  h.fill(u, k);
  Seg u_held{650, 50, 240, 104}, u_resend{600, 150, 245, 204};
  h.packet(u, k, Seg{500, 100, 250, 154});
  h.packet(u, k, u_held);
  h.read_error_on(u_held);
  frames = h.rij_frames.size();
  h.packet(u, k, u_resend);
  h.run(400);
  h.expect_frames(frames, {u_held, u_resend}, "lost frame: drain");
  Seg lost = u_held;
  lost.flw_stat = kFlwNone;
  h.reinject(15, 0, lost);
  h.reinject(u, k, u_resend);
  h.run(200);
  h.expect_start(u, 3, 600, kScan, 50, 100, "lost frame: copy scanned from next");
  h.expect_marks(u, "--sc", "lost frame");
  h.error_heads.clear();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Harness h;
  h.reset(3);
  for (int i = 0; i < 50 && !h.dut->init_done; i++) h.tick();

  split_phase(h);
  size_t copies = h.copies();
  split_again_phase(h);
  copies += h.copies();
  no_split_phase(h);
  copies += h.copies();
  plain_hold_phase(h);
  copies += h.copies();
  read_error_phase(h);
  copies += h.copies();
  if (copies != 6) h.fail("copies marked " + std::to_string(copies) + ", expected 6");

  h.dut->final();
  if (h.errors) {
    std::printf("FAIL test-tro-copy: %u errors\n", h.errors);
    return 1;
  }
  std::printf("PASS test-tro-copy: %llu cycles, %zu copies marked\n", (unsigned long long)h.cycle, copies);
  return 0;
}
