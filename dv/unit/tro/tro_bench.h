// Testbench of the Verilated mw_tro with models of its neighbours
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "../../common/bits.h"
#include "Vmw_tro.h"

namespace tro_bench {

constexpr int kStart = 0, kEnd = 1, kFill = 2, kEvict = 3, kFlush = 4;
constexpr int kStHandle = 0, kStCells = 12, kStReinj = 18, kStProto = 320, kStPayLen = 361;
constexpr int kStSeq = 448, kStFlags = 480, kStGroup = 512, kStFlwStat = 712;
constexpr int kStAct = 716, kStDisc = 719, kStAnom = 720, kStReason = 721, kStScanOff = 725, kStScanLen = 739;
constexpr int kStStreamOff = 753, kStEpoch = 19, kStEpochChg = 786, kStSplit = 787, kStCopy = 788;
constexpr int kCxTroEpochValid = 1014, kCxTroEpoch = 1015, kCxTroStale = 1023;
constexpr int kEnHandle = 0, kEnCells = 12, kEnStatus = 18, kEnFrameLen = 21;
constexpr int kScan = 0, kNoscan = 1, kDrop = 2, kHold = 3;
constexpr int kRsnOoo = 1, kRsnHeldCopy = 6;
constexpr unsigned kFstatGood = 0, kFstatMacErr = 1, kFstatLost = 5;
constexpr int kPass = 0, kMark = 1, kDrainEnd = 2;
constexpr unsigned kFlwHit = 0, kFlwNone = 5;
constexpr uint64_t kHeldBase = 0x40000000ull;
constexpr int kCredit = 288;
// How a re-injected frame keeps its epoch: not at all, as a frame of a kept
// job (counted in again by held_sent), or as the kept frame itself
constexpr int kNotKept = 0, kKeptJob = 1, kKeptFrame = 2;

using Bits = std::array<uint32_t, 32>;

using mw_bits::get;
using mw_bits::put;

struct Rec {
  int type = 0;
  uint32_t slot = 0, flow = 0;
  Bits data{};
};

// Bytes of a frame in the packet buffer: cells from the handle on, in order
// The first two bytes of a cell hold its index, so a re-injected frame names its handle.
inline uint8_t cell_byte(unsigned cell, unsigned k) {
  if (k == 0) return uint8_t(cell);
  if (k == 1) return uint8_t(cell >> 8);
  return uint8_t(cell * 7 + k * 13 + 1);
}

struct Seg {
  uint32_t seq, len;
  unsigned handle, frame_len;
  bool reinj = false;
  uint8_t flags = 0;
  unsigned epoch = 0;
  unsigned flw_stat = kFlwHit;
};

// A frame without a flow entry (FLW_NONE) carries no protocol
inline Rec start_rec(unsigned slot, unsigned flow, const Seg &s, int group = 0) {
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
  put(r.data, kStFlags, 8, s.flags);
  put(r.data, kStGroup, 4, group);
  put(r.data, kStFlwStat, 3, s.flw_stat);
  put(r.data, kStEpoch, 8, s.epoch);
  return r;
}

inline Rec end_rec_status(unsigned slot, unsigned flow, const Seg &s, unsigned status) {
  Rec r;
  r.type = kEnd;
  r.slot = slot;
  r.flow = flow;
  put(r.data, kEnHandle, 12, s.handle);
  put(r.data, kEnCells, 6, (s.frame_len + 255) / 256);
  put(r.data, kEnStatus, 3, status);
  put(r.data, kEnFrameLen, 14, s.frame_len);
  return r;
}

inline Rec end_rec(unsigned slot, unsigned flow, const Seg &s, bool good = true) {
  return end_rec_status(slot, flow, s, good ? kFstatGood : kFstatMacErr);
}

// Split and copy are false on every record but a START
struct Out {
  int type;
  unsigned slot;
  int act, scan_off, scan_len;
  uint32_t stream_off;
  bool disc, anom, reinj;
  uint32_t seq;
  bool epoch_chg, split, copy;
  int reason;
};

struct Msg {
  int kind;
  unsigned slot;
};

// The kept-epoch and lost-frame ports, read where the build has them. A
// check that needs a missing port fails.
template <typename T>
auto kept_ports(T &d, int) -> decltype(d.rij_kept, d.rij_epoch, bool()) {
  return true;
}
template <typename T>
bool kept_ports(T &, long) {
  return false;
}
template <typename T>
auto rij_kept_of(T &d, int) -> decltype(unsigned(d.rij_kept)) {
  return d.rij_kept;
}
template <typename T>
unsigned rij_kept_of(T &, long) {
  return 0;
}
template <typename T>
auto rij_epoch_of(T &d, int) -> decltype(unsigned(d.rij_epoch)) {
  return d.rij_epoch;
}
template <typename T>
unsigned rij_epoch_of(T &, long) {
  return 0;
}
template <typename T>
auto rij_lost_port(T &d, int) -> decltype(d.rij_lost, bool()) {
  return true;
}
template <typename T>
bool rij_lost_port(T &, long) {
  return false;
}
template <typename T>
auto rij_lost_of(T &d, int) -> decltype(unsigned(d.rij_lost)) {
  return d.rij_lost;
}
template <typename T>
unsigned rij_lost_of(T &, long) {
  return 0;
}
template <typename T>
auto sent_ports(T &d, int) -> decltype(d.held_sent_valid, d.held_sent_epoch, bool()) {
  return true;
}
template <typename T>
bool sent_ports(T &, long) {
  return false;
}
template <typename T>
auto sent_valid_of(T &d, int) -> decltype(unsigned(d.held_sent_valid)) {
  return d.held_sent_valid;
}
template <typename T>
unsigned sent_valid_of(T &, long) {
  return 0;
}
template <typename T>
auto sent_epoch_of(T &d, int) -> decltype(unsigned(d.held_sent_epoch)) {
  return d.held_sent_epoch;
}
template <typename T>
unsigned sent_epoch_of(T &, long) {
  return 0;
}
template <typename T>
auto lost_ports(T &d, int) -> decltype(d.held_lost_valid, d.held_lost_epoch, bool()) {
  return true;
}
template <typename T>
bool lost_ports(T &, long) {
  return false;
}
template <typename T>
auto lost_valid_of(T &d, int) -> decltype(unsigned(d.held_lost_valid)) {
  return d.held_lost_valid;
}
template <typename T>
unsigned lost_valid_of(T &, long) {
  return 0;
}
template <typename T>
auto lost_epoch_of(T &d, int) -> decltype(unsigned(d.held_lost_epoch)) {
  return d.held_lost_epoch;
}
template <typename T>
unsigned lost_epoch_of(T &, long) {
  return 0;
}

// A write burst accepted by mw_mem, in flight until its B response
struct WriteBurst {
  uint64_t addr;
  unsigned beats, tag, sent = 0;
  bool err = false;
  uint64_t b_due = 0;
};

// A read accepted by mw_mem. It is issued once no write in flight overlaps
// its lines, and its data comes at the due cycle at the earliest.
struct ReadBurst {
  uint64_t due, addr;
  unsigned beats, tag;
  bool issued = false;
};

// mw_flw's record stream, mw_pbf's cell reads, mw_mem with read credit and
// chosen error responses, mw_prs's re-injection port and mw_vdt's held_done,
// with backpressure on every port
struct Harness {
  std::unique_ptr<Vmw_tro> dut;
  std::mt19937 rng;
  unsigned error_lines;
  uint64_t cycle = 0;
  unsigned errors = 0;
  unsigned reinject_handle = 0;
  int busy_percent = 30;
  uint16_t fail_mode = 0;
  uint16_t tick_now = 0, timeout = 0;
  bool pbf_stall = false;
  std::deque<Rec> up;
  std::vector<Out> out;
  std::vector<Msg> msgs;
  // mw_flw's side of the mark count: each mark's handler is reported free a few cycles after
  // its DRAIN_END, when the drain handler's list would be released
  std::deque<uint64_t> mark_frees;
  unsigned marks_freed = 0;
  std::vector<std::vector<uint8_t>> rij_frames;
  std::vector<uint8_t> rij_cur;
  // rij_kept and rij_epoch of each re-injected frame, taken at its first beat
  std::vector<unsigned> rij_kept, rij_epoch;
  unsigned rij_cur_kept = 0, rij_cur_epoch = 0;
  // rij_lost of each re-injected frame, taken at its last beat
  std::vector<bool> rij_lost;
  uint64_t rij_lost_frames = 0;
  uint64_t rij_beats = 0;
  std::vector<uint64_t> rij_first_cycle;  // cycle of each frame's first beat
  // held_lost and held_sent pulses: cycle and epoch
  std::vector<unsigned> lost_epochs;
  std::vector<uint64_t> lost_cycles;
  std::vector<std::pair<uint64_t, unsigned>> sent_pulses;
  // Frames that must give a held_sent pulse, with its epoch. The pulse may
  // come some cycles after the first beat, so pulses are matched to these
  // frames in order.
  std::map<size_t, unsigned> sent_wanted;
  std::vector<unsigned> freed;
  // mw_vdt's decisions of held ENDs, in order, some cycles after they leave the unit
  std::deque<uint64_t> held_done_due;
  std::deque<unsigned> held_done_handle;  // handle of a split frame, or ~0u
  std::map<uint64_t, std::vector<uint8_t>> dram;  // 64-byte lines
  // Error responses are chosen by the line a frame writes. When a write lands
  // with a line of read_error_lines, its address goes into bad_lines, whose
  // reads answer with an error and random data until the line is written
  // again. A write burst whose first line is in write_error_lines gets an
  // error B. So a test picks a frame and beat, and the held slot's address is
  // taken from the write instead of being guessed.
  std::vector<std::vector<uint8_t>> read_error_lines, write_error_lines;
  std::set<uint64_t> bad_lines;
  // Beats given a read error, by the handle of the frame, so that a frame
  // sent with rij_lost is compared without its random beats
  std::map<unsigned, std::set<unsigned>> read_error_beats;
  unsigned write_errors_sent = 0;
  // Packet buffer reads in flight: cycles left, cell
  std::deque<std::pair<int, unsigned>> pbf_pipe;
  std::deque<WriteBurst> wr_q;
  std::deque<ReadBurst> rd_q;
  int credit = kCredit;
  unsigned evt_count[8] = {}, hold_count[9] = {};
  std::vector<std::pair<unsigned, int>> flushes;  // flow, kind
  Bits last_evict{};

  explicit Harness(uint32_t seed, unsigned error_lines = 20)
      : dut(new Vmw_tro), rng(seed), error_lines(error_lines) {}
  bool chance(int p) { return int(rng() % 100) < p; }

  void fail(const std::string &what) {
    if (errors < error_lines) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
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
    held_done_handle.clear();
    for (int i = 0; i < cycles; i++) tick(true);
    dut->rst_n = 1;
  }

  void tick(bool in_reset = false) {
    Vmw_tro &d = *dut;
    d.held_base = kHeldBase;
    d.fail_mode = fail_mode;
    d.hold_timeout = timeout;
    d.tick = tick_now;
    // Upstream
    d.up_valid = !up.empty() && !in_reset;
    if (d.up_valid) {
      d.up_type = up.front().type;
      d.up_slot = up.front().slot;
      d.up_flow = up.front().flow;
      d.up_tag = 0;
      for (int i = 0; i < 32; i++) d.up_data[i] = up.front().data[i];
    }
    d.dn_ready = chance(100 - busy_percent);
    d.pbf_req_ready = !pbf_stall && chance(100 - busy_percent);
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
    marks_freed += frees;
    d.held_done = !in_reset && !held_done_due.empty() && held_done_due.front() <= cycle;
    if (d.held_done) {
      held_done_due.pop_front();
      held_done_handle.pop_front();
    }
    // B responses in request order, a few cycles after each burst's last beat
    d.mem_b_valid = 0;
    d.mem_b_tag = 0;
    d.mem_b_err = 0;
    if (!in_reset && !wr_q.empty() && wr_q.front().sent == wr_q.front().beats && wr_q.front().b_due <= cycle) {
      d.mem_b_valid = 1;
      d.mem_b_tag = wr_q.front().tag;
      d.mem_b_err = wr_q.front().err;
      write_errors_sent += wr_q.front().err;
      wr_q.pop_front();
    }
    // Packet buffer response two cycles after acceptance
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
    // Reads issue in order, each once no write in flight overlaps its lines
    // (mw_mem's rule), so every B of a line reaches the unit before its data
    for (auto &r : rd_q) {
      if (r.issued) continue;
      bool blocked = false;
      for (auto &w : wr_q) blocked |= w.addr < r.addr + 64 * r.beats && r.addr < w.addr + 64 * w.beats;
      if (blocked) break;
      r.issued = true;
      r.due = std::max(r.due, cycle + 4);
    }
    // DRAM read data, one beat a cycle once due
    d.mem_rdat_valid = 0;
    d.mem_rdat_err = 0;
    d.mem_rdat_tag = 0;
    d.mem_rdat_last = 0;
    if (!in_reset && !rd_q.empty() && rd_q.front().issued && rd_q.front().due <= cycle) {
      auto &r = rd_q.front();
      auto it = dram.find(r.addr);
      if (it == dram.end()) fail("read of a DRAM line never written");
      bool bad = bad_lines.count(r.addr) != 0;
      for (int w = 0; w < 16; w++) {
        uint32_t v = 0;
        for (int b = 0; b < 4; b++) v |= uint32_t(it == dram.end() ? 0 : it->second[w * 4 + b]) << (8 * b);
        d.mem_rdat_data[w] = bad ? uint32_t(rng()) : v;
      }
      d.mem_rdat_valid = 1;
      d.mem_rdat_err = bad;
      d.mem_rdat_tag = r.tag;
      r.addr += 64;
      if (--r.beats == 0) {
        d.mem_rdat_last = 1;
        rd_q.pop_front();
      }
    }
    d.mem_rd_ready = !in_reset && chance(100 - busy_percent);
    d.clk = 0;
    d.eval();

    // Sample handshakes before the edge
    if (!in_reset) {
      if (d.up_valid && d.up_ready) up.pop_front();
      if (d.dn_valid && d.dn_ready) {
        Out o{int(d.dn_type),
              unsigned(d.dn_slot),
              int(get(d.dn_data, kStAct, 3)),
              int(get(d.dn_data, kStScanOff, 14)),
              int(get(d.dn_data, kStScanLen, 14)),
              uint32_t(get(d.dn_data, kStStreamOff, 32)),
              bool(get(d.dn_data, kStDisc, 1)),
              bool(get(d.dn_data, kStAnom, 1)),
              bool(get(d.dn_data, kStReinj, 1)),
              uint32_t(get(d.dn_data, kStSeq, 32)),
              bool(get(d.dn_data, kStEpochChg, 1)),
              bool(get(d.dn_data, kStSplit, 1)),
              bool(get(d.dn_data, kStCopy, 1)),
              int(get(d.dn_data, kStReason, 4))};
        if (o.type != kStart) o.split = o.copy = false;
        if (!out.empty() && out.back().type == kStart && o.type != kEnd) {
          char buf[200];
          std::snprintf(buf, sizeof buf, "START slot %u seq %u followed by type %d slot %u seq %u", out.back().slot,
                        out.back().seq, o.type, o.slot, o.seq);
          fail(buf);
        }
        if (o.type == kEnd && !out.empty() && out.back().type == kStart &&
            (out.back().act == kHold || out.back().split) && get(d.dn_data, kEnStatus, 3) == 0) {
          uint64_t due = cycle + 5 + rng() % 60;
          if (!held_done_due.empty()) due = std::max(due, held_done_due.back() + 1);
          held_done_due.push_back(due);
          held_done_handle.push_back(out.back().split ? unsigned(get(d.dn_data, kEnHandle, 12)) : ~0u);
        }
        out.push_back(o);
        if (o.type == kEvict)
          for (int i = 0; i < 32; i++) last_evict[i] = d.dn_data[i];
      }
      if (d.drain_valid) msgs.push_back({int(d.drain_kind), unsigned(d.drain_slot)});
      if (d.drain_valid && d.drain_kind == kDrainEnd) mark_frees.push_back(cycle + 6);
      if (d.pbf_req_valid && d.pbf_req_ready) pbf_pipe.push_back({2, unsigned(d.pbf_req_cell)});
      if (d.free_valid && d.free_ready) {
        freed.push_back(d.free_head);
        for (unsigned hd : held_done_handle)
          if (hd == unsigned(d.free_head)) fail("split frame freed before mw_vdt decided its END");
      }
      if (d.mem_wr_valid && d.mem_wr_ready) {
        if (d.mem_wr_addr & 63) fail("unaligned DRAM write");
        WriteBurst w;
        w.addr = d.mem_wr_addr;
        w.beats = unsigned(d.mem_wr_len) + 1;
        w.tag = unsigned(d.mem_wr_tag);
        wr_q.push_back(w);
      }
      if (d.mem_wdat_valid && d.mem_wdat_ready) {
        // Data goes to the oldest burst that still waits for some
        auto w = wr_q.begin();
        while (w != wr_q.end() && w->sent == w->beats) ++w;
        if (w == wr_q.end()) {
          fail("write data without a request");
        } else {
          std::vector<uint8_t> line(64);
          for (int k = 0; k < 64; k++) line[k] = uint8_t(d.mem_wdat_data[k / 4] >> (8 * (k % 4)));
          uint64_t a = w->addr + 64 * w->sent;
          dram[a] = line;
          bad_lines.erase(a);
          auto r = std::find(read_error_lines.begin(), read_error_lines.end(), line);
          if (r != read_error_lines.end()) {
            bad_lines.insert(a);
            read_error_lines.erase(r);
          }
          if (w->sent == 0) {
            auto e = std::find(write_error_lines.begin(), write_error_lines.end(), line);
            if (e != write_error_lines.end()) {
              w->err = true;
              write_error_lines.erase(e);
            }
          }
          bool last = ++w->sent == w->beats;
          if (bool(d.mem_wdat_last) != last) fail("WLAST does not match the request length");
          if (last) w->b_due = cycle + 3 + rng() % 10;
        }
      }
      if (d.mem_rd_valid && d.mem_rd_ready) {
        unsigned beats = unsigned(d.mem_rd_len) + 1;
        if (int(beats) > credit) fail("read beyond the client's receive credit");
        credit -= int(beats);
        if ((d.mem_rd_addr & 4095) + beats * 64 > 4096) fail("read crosses 4 KiB");
        ReadBurst r;
        r.due = cycle + 20;
        if (!rd_q.empty()) r.due = std::max(r.due, rd_q.back().due);
        r.addr = d.mem_rd_addr;
        r.beats = beats;
        r.tag = unsigned(d.mem_rd_tag);
        rd_q.push_back(r);
      }
      if (d.mem_rdat_free) credit++;
      if (d.rij_valid && d.rij_ready) {
        unsigned kept = rij_kept_of(d, 0), epoch = rij_epoch_of(d, 0);
        if (rij_cur.empty()) {
          rij_first_cycle.push_back(cycle);
          rij_cur_kept = kept;
          rij_cur_epoch = epoch;
        } else if (kept != rij_cur_kept || (kept && epoch != rij_cur_epoch)) {
          fail("rij_kept or rij_epoch changes within a re-injected frame");
        }
        rij_beats++;
        for (int k = 0; k < 64; k++)
          if ((d.rij_keep >> k) & 1) rij_cur.push_back(uint8_t(d.rij_data[k / 4] >> (8 * (k % 4))));
        if (d.rij_last) {
          rij_frames.push_back(rij_cur);
          rij_kept.push_back(rij_cur_kept);
          rij_epoch.push_back(rij_cur_epoch);
          rij_lost.push_back(rij_lost_of(d, 0) != 0);
          rij_lost_frames += rij_lost.back();
          rij_cur.clear();
        }
      }
      if (lost_valid_of(d, 0)) {
        lost_epochs.push_back(lost_epoch_of(d, 0));
        lost_cycles.push_back(cycle);
      }
      if (sent_valid_of(d, 0)) sent_pulses.push_back({cycle, sent_epoch_of(d, 0)});
      for (int i = 0; i < 8; i++) evt_count[i] += (d.evt >> i) & 1;
      for (int i = 0; i < 9; i++) hold_count[i] += (d.hold_evt >> i) & 1;
      if (d.flush_valid && d.flush_ready) flushes.push_back({unsigned(d.flush_flow), int(d.flush_kind)});
    }
    for (auto &p : pbf_pipe) p.first--;
    d.clk = 1;
    d.eval();
    cycle++;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void wait_init() {
    for (int i = 0; i < 50 && !dut->init_done; i++) tick();
  }

  // Output, drain messages and re-injected frames start empty
  void begin_phase(unsigned handle) {
    out.clear();
    msgs.clear();
    rij_frames.clear();
    rij_kept.clear();
    rij_epoch.clear();
    rij_lost.clear();
    rij_first_cycle.clear();
    lost_epochs.clear();
    lost_cycles.clear();
    sent_pulses.clear();
    sent_wanted.clear();
    read_error_beats.clear();
    reinject_handle = handle;
  }

  void send(const std::vector<Rec> &records) {
    for (auto &r : records) up.push_back(r);
    for (int i = 0; i < 2000 && !up.empty(); i++) tick();
    if (!up.empty()) fail("records not taken");
  }

  // A slot record of one beat
  void slot_record(int type, unsigned slot, unsigned flow, const Bits &data = Bits{}) {
    Rec r;
    r.type = type;
    r.slot = slot;
    r.flow = flow;
    r.data = data;
    send({r});
  }

  void fill(unsigned slot, unsigned flow) { slot_record(kFill, slot, flow); }

  // A FILL that brings back a context, as mw_flw sends it after a miss
  void fill_context(unsigned slot, unsigned flow, const Bits &context) {
    slot_record(kFill, slot, flow, context);
  }

  void evict(unsigned slot, unsigned flow) { slot_record(kEvict, slot, flow); }

  void flush(unsigned slot, unsigned flow) { slot_record(kFlush, slot, flow); }

  void packet(unsigned slot, unsigned flow, const Seg &s, bool good = true, int group = 0) {
    send({start_rec(slot, flow, s, group), end_rec(slot, flow, s, good)});
  }

  // Expected bytes of a frame of the packet buffer
  static std::vector<uint8_t> frame_bytes(const Seg &s) {
    std::vector<uint8_t> v;
    for (unsigned k = 0; k < s.frame_len; k++) v.push_back(cell_byte(s.handle + k / 256, k % 256));
    return v;
  }

  // A held frame as mw_prs and mw_flw send it back, with a handle of its own
  Seg reinject(unsigned slot, unsigned flow, const Seg &s, unsigned status = kFstatGood) {
    Seg r = s;
    r.reinj = true;
    r.handle = reinject_handle;
    reinject_handle += 10;
    send({start_rec(slot, flow, r), end_rec_status(slot, flow, r, status)});
    return r;
  }

  // A frame that came with rij_lost, whose END mw_prs ends with FSTAT_LOST
  Seg reinject_lost(unsigned slot, unsigned flow, const Seg &s) { return reinject(slot, flow, s, kFstatLost); }

  // Four flows each start a drain that waits for its re-injected frame, so every
  // drain entry is taken. Returns the held segment of each.
  std::vector<Seg> take_drain_entries(unsigned flow_base, unsigned handle_base, const std::string &what) {
    std::vector<Seg> busy_held;
    size_t frames = rij_frames.size();
    for (unsigned k = 0; k < 4; k++) {
      unsigned slot = 8 + k, flow = flow_base + k;
      fill(slot, flow);
      Seg held{1200, 100, handle_base + 20 * k, 154};
      packet(slot, flow, Seg{1000, 100, handle_base + 5 + 20 * k, 154});
      packet(slot, flow, held);
      packet(slot, flow, Seg{1100, 100, handle_base + 10 + 20 * k, 154});
      run(300);
      busy_held.push_back(held);
    }
    if (rij_frames.size() != frames + 4) fail(what + ": four drains under way");
    return busy_held;
  }

  // Line beat of a frame as the move writes it: a quarter of one cell
  static std::vector<uint8_t> frame_line(const Seg &s, unsigned beat) {
    std::vector<uint8_t> line;
    for (unsigned k = 0; k < 64; k++) line.push_back(cell_byte(s.handle + beat / 4, (beat % 4) * 64 + k));
    return line;
  }

  // The re-injection read of that beat of the frame will answer with an
  // error. Set before the frame is moved.
  void read_error_on(const Seg &s, unsigned beat = 0) {
    read_error_lines.push_back(frame_line(s, beat));
    read_error_beats[s.handle].insert(beat);
  }

  // The hold move's write burst of that cell of the frame will get an error B
  void write_error_on(const Seg &s, unsigned burst = 0) { write_error_lines.push_back(frame_line(s, 4 * burst)); }

  // STARTs of one slot in output order
  std::vector<Out> starts_of(unsigned slot) const {
    std::vector<Out> v;
    for (auto &o : out)
      if (o.type == kStart && o.slot == slot) v.push_back(o);
    return v;
  }

  size_t starts() const {
    size_t n = 0;
    for (auto &o : out) n += o.type == kStart;
    return n;
  }

  size_t copies() const {
    size_t n = 0;
    for (auto &o : out) n += o.type == kStart && o.copy;
    return n;
  }

  // Drain messages of one kind for one slot
  unsigned msgs_of(unsigned slot, int kind) const {
    unsigned n = 0;
    for (auto &m : msgs) n += m.slot == slot && m.kind == kind;
    return n;
  }

  // The index-th START of one slot. An offset or discontinuity flag below zero is not compared.
  void expect_slot_start(unsigned slot, size_t index, uint32_t seq, int act, int scan_off, int scan_len,
                         const std::string &what, int disc = -1) {
    auto v = starts_of(slot);
    if (index >= v.size()) {
      fail(what + ": START missing");
      return;
    }
    const Out &o = v[index];
    if (o.seq != seq || o.act != act || (scan_off >= 0 && o.scan_off != scan_off) || o.scan_len != scan_len ||
        (disc >= 0 && o.disc != bool(disc))) {
      char buf[256];
      std::snprintf(buf, sizeof buf,
                    "%s: seq %u act %d off %d len %d disc %d, expected seq %u act %d off %d len %d disc %d",
                    what.c_str(), o.seq, o.act, o.scan_off, o.scan_len, int(o.disc), seq, act, scan_off, scan_len,
                    disc);
      fail(buf);
    }
  }

  // The index-th START in output order over every slot
  void expect_start(size_t index, uint32_t seq, int act, int scan_off, int scan_len, const std::string &what) {
    size_t n = 0;
    for (auto &o : out) {
      if (o.type != kStart) continue;
      if (n++ != index) continue;
      if (o.seq != seq || o.act != act || o.scan_off != scan_off || o.scan_len != scan_len) {
        char buf[256];
        std::snprintf(buf, sizeof buf,
                      "%s: START %zu seq %u act %d off %d len %d, expected seq %u act %d off %d len %d",
                      what.c_str(), index, o.seq, o.act, o.scan_off, o.scan_len, seq, act, scan_off, scan_len);
        fail(buf);
      }
      return;
    }
    fail(what + ": START missing");
  }

  // Anomaly and split flags of the index-th START of one slot
  void expect_flags(unsigned slot, size_t index, bool anom, bool split, const std::string &what) {
    auto v = starts_of(slot);
    if (index >= v.size()) {
      fail(what + ": START missing");
      return;
    }
    if (v[index].anom != anom || v[index].split != split) {
      char buf[200];
      std::snprintf(buf, sizeof buf, "%s: anomaly %d split %d, expected %d %d", what.c_str(), int(v[index].anom),
                    int(v[index].split), int(anom), int(split));
      fail(buf);
    }
  }

  // Drop reason of the index-th START of one slot
  void expect_reason(unsigned slot, size_t index, int reason, const std::string &what) {
    auto v = starts_of(slot);
    if (index >= v.size()) {
      fail(what + ": START missing");
    } else if (v[index].reason != reason) {
      fail(what + ": reason " + std::to_string(v[index].reason) + ", expected " + std::to_string(reason));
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

  // rij_kept and rij_epoch of a re-injected frame. A frame of a kept job other
  // than the kept frame is also noted for a held_sent pulse, which
  // expect_sent checks. An epoch below zero is not compared.
  void expect_kept(size_t frame, int how, int epoch, const std::string &what) {
    if (!kept_ports(*dut, 0)) {
      fail(what + ": mw_tro has no rij_kept and rij_epoch ports");
      return;
    }
    if (frame >= rij_kept.size()) {
      fail(what + ": frame " + std::to_string(frame) + " not re-injected");
      return;
    }
    bool kept = how != kNotKept;
    if (how == kKeptJob)
      sent_wanted[frame] = unsigned(epoch);
    else
      sent_wanted.erase(frame);
    if (rij_kept[frame] != unsigned(kept) || (kept && epoch >= 0 && rij_epoch[frame] != unsigned(epoch))) {
      char buf[200];
      std::snprintf(buf, sizeof buf, "%s: rij_kept %u epoch %u, expected %d epoch %d", what.c_str(), rij_kept[frame],
                    rij_epoch[frame], int(kept), epoch);
      fail(buf);
    }
  }

  // held_sent pulses since the phase began: one for each frame noted by
  // expect_kept, in frame order, with its epoch, none before the frame's
  // first beat, and no others
  void expect_sent(const std::string &what) {
    if (!sent_ports(*dut, 0)) {
      fail(what + ": mw_tro has no held_sent_valid and held_sent_epoch ports");
      return;
    }
    if (sent_pulses.size() != sent_wanted.size()) {
      fail(what + ": " + std::to_string(sent_pulses.size()) + " held_sent pulses, expected " +
           std::to_string(sent_wanted.size()));
      return;
    }
    size_t k = 0;
    for (auto &w : sent_wanted) {
      auto &p = sent_pulses[k++];
      if (p.second != w.second || w.first >= rij_first_cycle.size() || p.first < rij_first_cycle[w.first])
        fail(what + ": held_sent for frame " + std::to_string(w.first) + " epoch " + std::to_string(p.second) +
             ", expected epoch " + std::to_string(w.second) + " after its first beat");
    }
  }

  // held_lost_valid pulses since the phase began, with their epochs in order
  void expect_lost(const std::vector<unsigned> &epochs, const std::string &what) {
    if (!lost_ports(*dut, 0)) {
      fail(what + ": mw_tro has no held_lost_valid and held_lost_epoch ports");
      return;
    }
    if (lost_epochs != epochs) {
      std::string got, want;
      for (unsigned e : lost_epochs) got += " " + std::to_string(e);
      for (unsigned e : epochs) want += " " + std::to_string(e);
      fail(what + ": held_lost epochs {" + got + " }, expected {" + want + " }");
    }
  }

  // Re-injected frames from index on, against the expected segments in order.
  // The frames listed in lost, by their place in segs, must come with rij_lost
  // and every other one without. The beats of a lost frame that were given a
  // read error carry random data and are not compared. A test feeds back only
  // frames that match, as mw_prs would see them.
  bool expect_frames(size_t from, const std::vector<Seg> &segs, const std::string &what,
                     const std::set<size_t> &lost = {}) {
    if (rij_frames.size() != from + segs.size()) {
      fail(what + ": " + std::to_string(int64_t(rij_frames.size()) - int64_t(from)) + " frames re-injected, expected " +
           std::to_string(segs.size()));
      return false;
    }
    if (!lost.empty() && !rij_lost_port(*dut, 0)) {
      fail(what + ": mw_tro has no rij_lost port");
      return false;
    }
    bool same = true;
    for (size_t k = 0; k < segs.size(); k++) {
      bool want_lost = lost.count(k) != 0;
      std::vector<uint8_t> want = frame_bytes(segs[k]), got = rij_frames[from + k];
      auto bad = read_error_beats.find(segs[k].handle);
      if (want_lost && bad != read_error_beats.end() && got.size() == want.size())
        for (unsigned beat : bad->second)
          for (size_t i = 64 * beat; i < 64 * (beat + 1) && i < want.size(); i++) got[i] = want[i];
      if (got != want) {
        fail(what + ": frame " + std::to_string(k));
        same = false;
      }
      if (rij_lost[from + k] != want_lost) {
        fail(what + ": frame " + std::to_string(k) + (want_lost ? " without" : " with") + " rij_lost");
        same = false;
      }
    }
    return same;
  }
};

}  // namespace tro_bench
