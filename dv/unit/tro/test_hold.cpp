// mw_tro held segments: hold, move to DRAM, drain, re-injection and deferral
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmw_tro.h"
#include "verilated.h"

namespace {

constexpr int kStart = 0, kEnd = 1, kFill = 2;
constexpr int kStHandle = 0, kStCells = 12, kStReinj = 18, kStProto = 320, kStPayLen = 361;
constexpr int kStSeq = 448, kStFlags = 480, kStGroup = 512, kStFlwStat = 712;
constexpr int kStAct = 716, kStDisc = 719, kStAnom = 720, kStScanOff = 725, kStScanLen = 739;
constexpr int kStStreamOff = 753;
constexpr int kEnHandle = 0, kEnCells = 12, kEnStatus = 18, kEnFrameLen = 21;
constexpr int kScan = 0, kNoscan = 1, kDrop = 2, kHold = 3;
constexpr int kPass = 0, kMark = 1, kDrainEnd = 2;
constexpr uint64_t kHeldBase = 0x40000000ull;
constexpr int kCredit = 288;

using Bits = std::array<uint32_t, 32>;

void put(Bits &b, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    uint32_t &w = b[(lsb + i) / 32];
    uint32_t m = 1u << ((lsb + i) % 32);
    w = ((v >> i) & 1) ? (w | m) : (w & ~m);
  }
}

template <class W>
uint64_t get(const W &b, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) v |= uint64_t((b[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1) << i;
  return v;
}

struct Rec {
  int type = 0;
  uint32_t slot = 0, flow = 0;
  Bits data{};
};

// Bytes of a frame in the packet buffer: cells from the handle on, in order
uint8_t cell_byte(unsigned cell, unsigned k) { return uint8_t(cell * 7 + k * 13 + 1); }

struct Seg {
  uint32_t seq, len;
  unsigned handle, frame_len;
  bool reinj = false;
  uint8_t flags = 0;
};

Rec start_rec(unsigned slot, unsigned flow, const Seg &s, int group = 0) {
  Rec r;
  r.type = kStart;
  r.slot = slot;
  r.flow = flow;
  put(r.data, kStHandle, 12, s.handle);
  put(r.data, kStCells, 6, (s.frame_len + 255) / 256);
  put(r.data, kStReinj, 1, s.reinj);
  put(r.data, kStProto, 8, 6);
  put(r.data, kStPayLen, 17, s.len);
  put(r.data, kStSeq, 32, s.seq);
  put(r.data, kStFlags, 8, s.flags);
  put(r.data, kStGroup, 4, group);
  put(r.data, kStFlwStat, 3, 0);
  return r;
}

Rec end_rec(unsigned slot, unsigned flow, const Seg &s, bool good = true) {
  Rec r;
  r.type = kEnd;
  r.slot = slot;
  r.flow = flow;
  put(r.data, kEnHandle, 12, s.handle);
  put(r.data, kEnCells, 6, (s.frame_len + 255) / 256);
  put(r.data, kEnStatus, 3, good ? 0 : 1);
  put(r.data, kEnFrameLen, 14, s.frame_len);
  return r;
}

struct Out {
  int type;
  unsigned slot;
  int act, scan_off, scan_len;
  uint32_t stream_off;
  bool disc, anom, reinj;
  uint32_t seq;
};

struct Msg {
  int kind;
  unsigned slot;
};

struct Harness {
  std::unique_ptr<Vmw_tro> dut;
  std::mt19937 rng{7};
  uint64_t cycle = 0;
  unsigned errors = 0;
  int busy_percent = 30;
  std::deque<Rec> up;
  std::vector<Out> out;
  std::vector<Msg> msgs;
  std::vector<std::vector<uint8_t>> rij_frames;
  std::vector<uint8_t> rij_cur;
  std::vector<unsigned> freed;
  std::map<uint64_t, std::vector<uint8_t>> dram;  // 64-byte lines
  // Packet buffer reads in flight: cycles left, cell
  std::deque<std::pair<int, unsigned>> pbf_pipe;
  // DRAM writes accepted, waiting for data: address, beats
  std::deque<std::pair<uint64_t, unsigned>> wr_q;
  // DRAM reads: due cycle, address, beats
  std::deque<std::tuple<uint64_t, uint64_t, unsigned>> rd_q;
  int credit = kCredit;
  unsigned evt_count[8] = {}, hold_count[6] = {};

  Harness() : dut(new Vmw_tro) {}
  bool chance(int p) { return int(rng() % 100) < p; }

  void fail(const std::string &what) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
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
    for (int i = 0; i < cycles; i++) tick(true);
    dut->rst_n = 1;
  }

  void tick(bool in_reset = false) {
    Vmw_tro &d = *dut;
    d.held_base = kHeldBase;
    d.fail_mode = fail_mode;
    d.hold_timeout = 0;
    d.tick = uint16_t(cycle);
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
    d.pbf_req_ready = chance(100 - busy_percent);
    d.free_ready = chance(100 - busy_percent);
    d.mem_wr_ready = chance(100 - busy_percent);
    d.mem_wdat_ready = chance(100 - busy_percent);
    d.rij_ready = chance(100 - busy_percent);
    d.flush_ready = 0;
    d.mem_b_valid = 0;
    d.mem_b_tag = 0;
    d.mem_b_err = 0;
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
    // DRAM read data, one beat a cycle once due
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
      std::get<1>(r) += 64;
      if (--std::get<2>(r) == 0) {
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
        Out o{int(d.dn_type), unsigned(d.dn_slot), int(get(d.dn_data, kStAct, 3)),
              int(get(d.dn_data, kStScanOff, 14)), int(get(d.dn_data, kStScanLen, 14)),
              uint32_t(get(d.dn_data, kStStreamOff, 32)), bool(get(d.dn_data, kStDisc, 1)),
              bool(get(d.dn_data, kStAnom, 1)), bool(get(d.dn_data, kStReinj, 1)),
              uint32_t(get(d.dn_data, kStSeq, 32))};
        out.push_back(o);
      }
      if (d.drain_valid) msgs.push_back({int(d.drain_kind), unsigned(d.drain_slot)});
      if (d.pbf_req_valid && d.pbf_req_ready) pbf_pipe.push_back({2, unsigned(d.pbf_req_cell)});
      if (d.free_valid && d.free_ready) freed.push_back(d.free_head);
      if (d.mem_wr_valid && d.mem_wr_ready) {
        if (d.mem_wr_addr & 63) fail("unaligned DRAM write");
        wr_q.push_back({d.mem_wr_addr, unsigned(d.mem_wr_len) + 1});
      }
      if (d.mem_wdat_valid && d.mem_wdat_ready) {
        if (wr_q.empty()) {
          fail("write data without a request");
        } else {
          std::vector<uint8_t> line(64);
          for (int k = 0; k < 64; k++) line[k] = uint8_t(d.mem_wdat_data[k / 4] >> (8 * (k % 4)));
          dram[wr_q.front().first] = line;
          wr_q.front().first += 64;
          bool last = --wr_q.front().second == 0;
          if (bool(d.mem_wdat_last) != last) fail("WLAST does not match the request length");
          if (last) wr_q.pop_front();
        }
      }
      if (d.mem_rd_valid && d.mem_rd_ready) {
        unsigned beats = unsigned(d.mem_rd_len) + 1;
        if (int(beats) > credit) fail("read beyond the client's receive credit");
        credit -= int(beats);
        if ((d.mem_rd_addr & 4095) + beats * 64 > 4096) fail("read crosses 4 KiB");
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
      for (int i = 0; i < 8; i++) evt_count[i] += (d.evt >> i) & 1;
      for (int i = 0; i < 6; i++) hold_count[i] += (d.hold_evt >> i) & 1;
    }
    for (auto &p : pbf_pipe) p.first--;
    d.clk = 1;
    d.eval();
    cycle++;
  }

  uint16_t fail_mode = 0;

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void wait_init() {
    for (int i = 0; i < 50 && !dut->init_done; i++) tick();
  }

  void send(const std::vector<Rec> &records) {
    for (auto &r : records) up.push_back(r);
    for (int i = 0; i < 2000 && !up.empty(); i++) tick();
    if (!up.empty()) fail("records not taken");
  }

  void fill(unsigned slot, unsigned flow) {
    Rec r;
    r.type = kFill;
    r.slot = slot;
    r.flow = flow;
    send({r});
  }

  void packet(unsigned slot, unsigned flow, const Seg &s, bool good = true, int group = 0) {
    send({start_rec(slot, flow, s, group), end_rec(slot, flow, s, good)});
  }

  // Expected bytes of a frame of the packet buffer
  static std::vector<uint8_t> frame_bytes(const Seg &s) {
    std::vector<uint8_t> v;
    for (unsigned k = 0; k < s.frame_len; k++) v.push_back(cell_byte(s.handle + k / 256, k % 256));
    return v;
  }

  void expect_start(size_t index, uint32_t seq, int act, int scan_off, int scan_len, const char *what) {
    // index counts STARTs in output order
    size_t n = 0;
    for (auto &o : out) {
      if (o.type != kStart) continue;
      if (n++ != index) continue;
      if (o.seq != seq || o.act != act || o.scan_off != scan_off || o.scan_len != scan_len) {
        char buf[256];
        std::snprintf(buf, sizeof buf,
                      "%s: START %zu seq %u act %d off %d len %d, expected seq %u act %d off %d len %d",
                      what, index, o.seq, o.act, o.scan_off, o.scan_len, seq, act, scan_off, scan_len);
        fail(buf);
      }
      return;
    }
    fail(std::string(what) + ": START missing");
  }

  size_t starts() const {
    size_t n = 0;
    for (auto &o : out) n += o.type == kStart;
    return n;
  }
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Harness h;
  h.reset(3);
  h.wait_init();

  // Flow A in slot 3: 1000 in order, 1200 and 1300 held, 1100 closes the gap
  const unsigned slot = 3, flow = 0x123;
  h.fill(slot, flow);
  Seg s0{1000, 100, 10, 154}, s2{1200, 100, 20, 154}, s3{1300, 50, 30, 104}, s1{1100, 100, 40, 154};
  Seg s4{1350, 600, 50, 654};
  h.packet(slot, flow, s0);
  h.packet(slot, flow, s2);
  h.packet(slot, flow, s3);
  h.run(200);
  h.expect_start(0, 1000, kScan, 0, 100, "in order");
  h.expect_start(1, 1200, kHold, 0, 0, "first hold");
  h.expect_start(2, 1300, kHold, 0, 0, "second hold");
  if (h.freed.size() != 2 || h.freed[0] != 20 || h.freed[1] != 30) h.fail("held frames' cells not freed in order");
  if (h.hold_count[0] != 2) h.fail("two holds counted");

  // The gap closer, then at once a packet of the flow that must be deferred
  h.packet(slot, flow, s1);
  h.packet(slot, flow, s4);
  h.run(300);
  h.expect_start(3, 1100, kScan, 0, 100, "gap closer");
  if (h.starts() != 4) h.fail("deferred packet left before the re-injected ones");
  if (h.rij_frames.size() != 2) {
    h.fail("two re-injected frames");
  } else {
    if (h.rij_frames[0] != Harness::frame_bytes(s2)) h.fail("first re-injected frame bytes");
    if (h.rij_frames[1] != Harness::frame_bytes(s3)) h.fail("second re-injected frame bytes");
  }

  // mw_prs parses the re-injected frames and mw_flw sends them with the slot
  Seg r2 = s2, r3 = s3;
  r2.reinj = r3.reinj = true;
  r2.handle = 60;
  r3.handle = 70;
  h.packet(slot, flow, r2);
  h.run(20);
  if (h.starts() != 5) h.fail("deferred packet left before the last re-injected frame");
  h.packet(slot, flow, r3);
  h.run(100);
  h.expect_start(4, 1200, kScan, 0, 100, "re-injected 1200");
  h.expect_start(5, 1300, kScan, 0, 50, "re-injected 1300");
  h.expect_start(6, 1350, kScan, 0, 600, "deferred 1350 after the drain");

  // Decision channel: a decrement per START from mw_flw, one mark, one end
  {
    std::vector<int> kinds;
    for (auto &m : h.msgs) {
      kinds.push_back(m.kind);
      if (m.slot != slot) h.fail("drain message for another slot");
    }
    std::vector<int> want = {kPass, kPass, kPass, kPass, kMark, kPass, kPass, kPass, kDrainEnd};
    if (kinds != want) {
      std::string k;
      for (int x : kinds) k += char('0' + x);
      h.fail("drain messages " + k + ", expected 000010002");
    }
  }

  // Partial overlap of a held segment: the held copy wins
  h.msgs.clear();
  size_t base_starts = h.starts();
  Seg p1{2100, 100, 80, 154}, p0{1950, 200, 90, 254};
  h.packet(slot, flow, p1);
  h.packet(slot, flow, p0);
  h.run(300);
  h.expect_start(base_starts, 2100, kHold, 0, 0, "hold beyond 1950");
  h.expect_start(base_starts + 1, 1950, kScan, 0, 150, "overlap cut at the held segment");
  if (h.rij_frames.size() != 3) h.fail("held frame re-injected after the overlap");
  Seg rp1 = p1;
  rp1.reinj = true;
  rp1.handle = 100;
  h.packet(slot, flow, rp1);
  h.run(50);
  h.expect_start(base_starts + 2, 2100, kScan, 0, 100, "held copy scanned whole");

  // A bad END on the gap closer starts nothing
  base_starts = h.starts();
  size_t frames = h.rij_frames.size();
  Seg b2{2400, 100, 110, 154}, b1{2200, 200, 120, 254};
  h.packet(slot, flow, b2);
  h.packet(slot, flow, b1, false);
  h.run(200);
  if (h.rij_frames.size() != frames) h.fail("re-injection after a bad END");
  h.packet(slot, flow, b1);
  h.run(300);
  if (h.rij_frames.size() != frames + 1) h.fail("no re-injection after the good resend");
  Seg rb2 = b2;
  rb2.reinj = true;
  rb2.handle = 130;
  h.packet(slot, flow, rb2);
  h.run(50);
  h.expect_start(base_starts + 3, 2400, kScan, 0, 100, "held segment after the resend");

  // Five held segments: the fifth takes the fail mode, closed then open
  base_starts = h.starts();
  h.fail_mode = 1;
  for (int k = 0; k < 5; k++) {
    Seg s{uint32_t(3000 + 100 * k), 50, unsigned(200 + 2 * k), 104};
    h.packet(slot, flow, s);
  }
  h.run(300);
  for (int k = 0; k < 4; k++) h.expect_start(base_starts + k, 3000 + 100 * k, kHold, 0, 0, "four held");
  h.expect_start(base_starts + 4, 3400, kDrop, 0, 0, "fifth dropped, fail closed");
  if (h.hold_count[1] != 1) h.fail("overflow counted once");
  h.fail_mode = 0;
  frames = h.rij_frames.size();
  Seg o5{3500, 50, 220, 104};
  h.packet(slot, flow, o5);
  h.run(800);
  h.expect_start(base_starts + 5, 3500, kScan, 0, 50, "fifth scanned, fail open");
  if (h.rij_frames.size() != frames + 4) h.fail("fail open re-injects the four held frames");

  // Reset in mid-drain, and a FILL in the first cycle after it
  h.reset(5);
  h.out.clear();
  h.fill(5, 0x55);
  h.packet(5, 0x55, s0);
  h.run(50);
  h.expect_start(0, 1000, kScan, 0, 100, "first packet after reset");

  h.dut->final();
  std::printf("  holds %u overflows %u re-injected %u deferred %u drains %u errors %u\n", h.hold_count[0],
              h.hold_count[1], h.hold_count[2], h.hold_count[3], h.hold_count[4], h.hold_count[5]);
  if (h.errors) {
    std::printf("FAIL test-tro-hold: %u errors\n", h.errors);
    return 1;
  }
  std::printf("PASS test-tro-hold: %llu cycles\n", (unsigned long long)h.cycle);
  return 0;
}
