// DRAM port test: three clients against an AXI slave that reorders across IDs
//
// Every 64-byte line holds its own address, a version and a pattern derived
// from both. A write carries a new version for each of its lines. A read must
// return, for each line, a version at least as new as the newest write
// accepted before the read was accepted, and never one that was not written.
// The slave samples read data when it takes the AR and applies a write only
// when it sends the B, so a read that passes a write in flight sees stale data.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vmw_mem.h"
#include "verilated.h"

#ifndef RBUF_FLW
#define RBUF_FLW 256
#endif
#ifndef RBUF_TRO
#define RBUF_TRO 288
#endif
#ifndef RBUF_RUL
#define RBUF_RUL 32
#endif
#ifndef WRITES_MAX
#define WRITES_MAX 64
#endif

namespace {

constexpr int kClients = 3;
constexpr int kWords = 16;
constexpr uint64_t kLines = 96;  // small region, so reads and writes collide
constexpr uint64_t kLineBase = 0x1234500;
constexpr uint64_t kPhaseCycles = 12000;
constexpr int kPhases = 4;
constexpr uint64_t kDrainCycles = 20000;
constexpr uint64_t kStallLimit = 4000;
const int kRbuf[kClients] = {RBUF_FLW, RBUF_TRO, RBUF_RUL};

std::mt19937 rng(0x4d454du);
uint64_t cycle = 0;
unsigned errors = 0;

bool chance(unsigned percent) { return rng() % 100 < percent; }
unsigned pick(unsigned n) { return rng() % n; }

void fail(const char *what, uint64_t expected, uint64_t seen) {
  if (errors < 30) {
    std::printf("ERROR cycle %llu: %s expected 0x%llx seen 0x%llx\n", (unsigned long long)cycle, what,
                (unsigned long long)expected, (unsigned long long)seen);
  }
  errors++;
}

void expect(const char *what, uint64_t expected, uint64_t seen) {
  if (expected != seen) fail(what, expected, seen);
}

uint32_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdull;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ull;
  x ^= x >> 33;
  return (uint32_t)x;
}

struct Line {
  uint32_t w[kWords];
};

Line make_line(uint64_t line, uint32_t version) {
  Line l;
  l.w[0] = (uint32_t)line;
  l.w[1] = version;
  for (int i = 2; i < kWords; i++) l.w[i] = mix((line << 32) ^ ((uint64_t)version << 8) ^ i);
  return l;
}

bool line_intact(const Line &l) {
  Line ref = make_line(l.w[0], l.w[1]);
  for (int i = 0; i < kWords; i++)
    if (ref.w[i] != l.w[i]) return false;
  return true;
}

// Slave memory, one version per line
std::map<uint64_t, uint32_t> dram;
uint32_t dram_version(uint64_t line) {
  auto it = dram.find(line);
  return it == dram.end() ? 0 : it->second;
}

// Error decisions of the slave, by ID and burst number within the ID
std::map<std::pair<unsigned, uint64_t>, std::vector<uint8_t>> read_errors;
std::map<std::pair<unsigned, uint64_t>, uint8_t> write_errors;

// Test-side view of writes
uint32_t next_version = 1;
std::map<uint64_t, uint32_t> accepted_version;  // newest accepted write per line
struct OpenWrite {
  uint64_t first;
  uint64_t last;
};
std::vector<OpenWrite> open_writes;  // created and not yet answered

bool overlaps_open_write(uint64_t first, uint64_t last) {
  for (auto &w : open_writes)
    if (w.first <= last && first <= w.last) return true;
  return false;
}

void close_open_write(uint64_t first, uint64_t last) {
  for (size_t i = 0; i < open_writes.size(); i++) {
    if (open_writes[i].first == first && open_writes[i].last == last) {
      open_writes.erase(open_writes.begin() + i);
      return;
    }
  }
  fail("answered write not open", first, last);
}

// AXI slave
struct SlaveRead {
  unsigned id;
  uint64_t first;
  unsigned beats;
  unsigned sent = 0;
  uint64_t ready_at;
  std::vector<Line> data;
  std::vector<uint8_t> resp;
};

struct SlaveWrite {
  unsigned id;
  uint64_t first;
  unsigned beats;
  uint32_t version;
  uint64_t ready_at;
  uint8_t resp;
};

struct Slave {
  std::map<unsigned, std::deque<SlaveRead>> reads;
  std::map<unsigned, std::deque<SlaveWrite>> writes;
  std::map<unsigned, uint64_t> read_count;
  std::map<unsigned, uint64_t> write_count;
  std::deque<SlaveWrite> aw_waiting;             // address taken, data not complete
  std::deque<std::vector<Line>> w_done;          // data bursts complete, address not yet seen
  std::vector<Line> w_beats;
  bool r_busy = false;
  unsigned r_id = 0;
  bool b_busy = false;
  unsigned b_id = 0;
  unsigned ready_ar = 70, ready_aw = 70, ready_w = 75;

  void reset() {
    reads.clear();
    writes.clear();
    read_count.clear();
    write_count.clear();
    aw_waiting.clear();
    w_done.clear();
    w_beats.clear();
    r_busy = b_busy = false;
  }

  unsigned latency() { return chance(10) ? 40 + pick(120) : 3 + pick(30); }

  uint8_t resp_draw() { return chance(5) ? (chance(50) ? 2 : 3) : 0; }

  void take_ar(unsigned id, uint64_t addr, unsigned len) {
    SlaveRead r;
    r.id = id;
    r.first = addr >> 6;
    r.beats = len + 1;
    r.ready_at = cycle + latency();
    // An error burst has at least one error beat, not always the last
    bool err_burst = chance(6);
    unsigned err_beat = pick(r.beats);
    for (unsigned b = 0; b < r.beats; b++) {
      uint64_t line = r.first + b;
      r.data.push_back(make_line(line, dram_version(line)));
      r.resp.push_back(err_burst && (b == err_beat || chance(30)) ? (chance(50) ? 2 : 3) : 0);
    }
    read_errors[{id, read_count[id]++}] = r.resp;
    reads[id].push_back(r);
  }

  void pair_writes() {
    while (!aw_waiting.empty() && !w_done.empty()) {
      SlaveWrite w = aw_waiting.front();
      aw_waiting.pop_front();
      std::vector<Line> beats = w_done.front();
      w_done.pop_front();
      expect("W beats of a burst", w.beats, beats.size());
      w.version = beats.empty() ? 0 : beats[0].w[1];
      for (unsigned b = 0; b < beats.size(); b++) {
        if (!line_intact(beats[b])) fail("W data pattern", 0, beats[b].w[0]);
        expect("W line", w.first + b, beats[b].w[0]);
        expect("W version uniform", w.version, beats[b].w[1]);
      }
      w.ready_at = cycle + latency();
      w.resp = resp_draw();
      write_errors[{w.id, write_count[w.id]++}] = w.resp;
      writes[w.id].push_back(w);
    }
  }

  void take_aw(unsigned id, uint64_t addr, unsigned len) {
    SlaveWrite w;
    w.id = id;
    w.first = addr >> 6;
    w.beats = len + 1;
    aw_waiting.push_back(w);
    pair_writes();
  }

  void take_w(const Line &l, bool last) {
    w_beats.push_back(l);
    if (last) {
      w_done.push_back(w_beats);
      w_beats.clear();
      pair_writes();
    }
  }

  // Choose the next R beat: any ID whose head burst is due, beats of
  // different IDs may interleave.
  void choose_r() {
    std::vector<unsigned> due;
    for (auto &q : reads)
      if (!q.second.empty() && q.second.front().ready_at <= cycle) due.push_back(q.first);
    if (due.empty() || chance(15)) {
      r_busy = false;
      return;
    }
    r_busy = true;
    r_id = due[pick(due.size())];
  }

  void choose_b() {
    std::vector<unsigned> due;
    for (auto &q : writes)
      if (!q.second.empty() && q.second.front().ready_at <= cycle) due.push_back(q.first);
    if (due.empty() || chance(20)) {
      b_busy = false;
      return;
    }
    b_busy = true;
    b_id = due[pick(due.size())];
    // Data lands in the DRAM when the B is sent
    SlaveWrite &w = writes[b_id].front();
    for (unsigned b = 0; b < w.beats; b++) dram[w.first + b] = w.version;
  }
};

Slave slave;

// Clients
struct ReadRecord {
  uint64_t first;
  unsigned beats;
  unsigned got = 0;
  uint64_t seq;
  std::vector<uint32_t> min_version;
  bool err_seen = false;
};

struct WriteRecord {
  uint64_t first;
  unsigned beats;
  uint32_t version;
  uint64_t seq;
};

struct Client {
  int index;
  int rbuf;
  // request being offered
  bool rd_on = false;
  uint64_t rd_addr = 0;
  unsigned rd_len = 0, rd_tag = 0;
  bool wr_on = false;
  uint64_t wr_addr = 0;
  unsigned wr_len = 0, wr_tag = 0;
  uint32_t wr_version = 0;
  // beats of accepted writes, in order
  std::deque<std::pair<Line, bool>> wdat;
  bool wdat_on = false;
  // scoreboards per tag
  std::map<unsigned, std::deque<ReadRecord>> reads;
  std::map<unsigned, std::deque<WriteRecord>> writes;
  std::map<unsigned, uint64_t> read_seq, write_seq;
  int buffered = 0;
  uint64_t reads_open = 0, writes_open = 0;
  unsigned free_rate = 60;

  void reset() {
    rd_on = wr_on = wdat_on = false;
    wdat.clear();
    reads.clear();
    writes.clear();
    read_seq.clear();
    write_seq.clear();
    buffered = 0;
    reads_open = writes_open = 0;
  }

  unsigned id(unsigned tag) const { return ((unsigned)index << 6) | tag; }

  void offer(bool generate, bool first_cycle) {
    if (!rd_on && (first_cycle || (generate && chance(30)))) {
      unsigned max_len = rbuf < 16 ? rbuf - 1 : 15;
      rd_len = chance(50) ? 0 : pick(max_len + 1);
      uint64_t line = kLineBase + pick(kLines - rd_len);
      rd_addr = line << 6;
      rd_tag = pick(chance(50) ? 4 : 64);
      rd_on = true;
    }
    if (!wr_on && (first_cycle || (generate && chance(20)))) {
      unsigned len = chance(50) ? 0 : pick(8);
      uint64_t line = kLineBase + pick(kLines - len);
      if (!overlaps_open_write(line, line + len)) {
        wr_len = len;
        wr_addr = line << 6;
        wr_tag = pick(chance(50) ? 4 : 64);
        wr_version = next_version++;
        open_writes.push_back({line, line + len});
        wr_on = true;
      }
    }
    if (!wdat_on && !wdat.empty() && chance(70)) wdat_on = true;
  }
};

Client clients[kClients];

// Verilator port bundles per client
struct Ports {
  CData *rd_valid, *rd_ready;
  QData *rd_addr;
  CData *rd_len, *rd_tag;
  CData *rdat_valid;
  VlWide<16> *rdat_data;
  CData *rdat_tag, *rdat_last, *rdat_err, *rdat_free;
  CData *wr_valid, *wr_ready;
  QData *wr_addr;
  CData *wr_len, *wr_tag;
  CData *wdat_valid, *wdat_ready;
  VlWide<16> *wdat_data;
  CData *wdat_last;
  CData *b_valid, *b_tag, *b_err;
};

#define BIND(p, t, c)                                                                                  \
  p = Ports{&t->c##_rd_valid,   &t->c##_rd_ready,   &t->c##_rd_addr,   &t->c##_rd_len,                 \
            &t->c##_rd_tag,     &t->c##_rdat_valid, &t->c##_rdat_data, &t->c##_rdat_tag,               \
            &t->c##_rdat_last,  &t->c##_rdat_err,   &t->c##_rdat_free, &t->c##_wr_valid,               \
            &t->c##_wr_ready,   &t->c##_wr_addr,    &t->c##_wr_len,    &t->c##_wr_tag,                 \
            &t->c##_wdat_valid, &t->c##_wdat_ready, &t->c##_wdat_data, &t->c##_wdat_last,              \
            &t->c##_b_valid,    &t->c##_b_tag,      &t->c##_b_err}

Ports ports[kClients];

// Event counts since the last reset
uint64_t evt_seen[4], evt_expected[4];

void clear_state() {
  slave.reset();
  for (auto &c : clients) c.reset();
  read_errors.clear();
  write_errors.clear();
  // Writes in flight at the reset may or may not have landed
  open_writes.clear();
  accepted_version = dram;
  for (int i = 0; i < 4; i++) evt_seen[i] = evt_expected[i] = 0;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  auto ctx = std::make_unique<VerilatedContext>();
  auto top = std::make_unique<Vmw_mem>(ctx.get());
  BIND(ports[0], top, flw);
  BIND(ports[1], top, tro);
  BIND(ports[2], top, rul);
  for (int c = 0; c < kClients; c++) {
    clients[c].index = c;
    clients[c].rbuf = kRbuf[c];
  }

  uint64_t total_reads = 0, total_writes = 0, total_read_errs = 0, total_write_errs = 0;
  uint64_t last_progress = 0;
  bool in_reset = true;
  unsigned reset_left = 4;
  bool first_cycle = false;
  uint64_t phase_end = kPhaseCycles;
  int phase = 0;
  bool draining = false;
  unsigned idle_tail = 0;
  uint64_t drain_end = 0;

  top->clk = 0;
  top->rst_n = 0;
  top->eval();

  while (true) {
    // Phase control: reset in mid-traffic, then a final drain
    if (!in_reset && !draining && cycle >= phase_end) {
      phase++;
      if (phase < kPhases) {
        std::printf("cycle %llu: reset in mid-traffic\n", (unsigned long long)cycle);
        in_reset = true;
        reset_left = 3 + pick(3);
        // Each phase has its own consumer and slave speeds
        const unsigned rates[3] = {8, 60, 95};
        for (auto &cl : clients) cl.free_rate = rates[pick(3)];
        slave.ready_ar = 30 + pick(70);
        slave.ready_aw = 30 + pick(70);
        slave.ready_w = 30 + pick(70);
        phase_end = cycle + kPhaseCycles;
      } else {
        draining = true;
        drain_end = cycle + kDrainCycles;
      }
    }
    bool generate = !in_reset && !draining;

    // Drive inputs
    top->clk = 0;
    top->rst_n = in_reset ? 0 : 1;
    for (int c = 0; c < kClients; c++) {
      Client &cl = clients[c];
      Ports &p = ports[c];
      if (!in_reset) cl.offer(generate, first_cycle);
      *p.rd_valid = cl.rd_on;
      *p.rd_addr = cl.rd_addr;
      *p.rd_len = cl.rd_len;
      *p.rd_tag = cl.rd_tag;
      *p.wr_valid = cl.wr_on;
      *p.wr_addr = cl.wr_addr;
      *p.wr_len = cl.wr_len;
      *p.wr_tag = cl.wr_tag;
      *p.wdat_valid = cl.wdat_on;
      if (cl.wdat_on) {
        for (int i = 0; i < kWords; i++) (*p.wdat_data)[i] = cl.wdat.front().first.w[i];
        *p.wdat_last = cl.wdat.front().second;
      } else {
        for (int i = 0; i < kWords; i++) (*p.wdat_data)[i] = rng();
        *p.wdat_last = 0;
      }
      bool free_now = !in_reset && cl.buffered > 0 && chance(cl.free_rate);
      *p.rdat_free = free_now;
      if (free_now) cl.buffered--;
    }
    first_cycle = false;

    // Slave outputs
    top->m_axi_arready = chance(slave.ready_ar);
    top->m_axi_awready = chance(slave.ready_aw);
    top->m_axi_wready = chance(slave.ready_w);
    if (!slave.r_busy) slave.choose_r();
    top->m_axi_rvalid = slave.r_busy;
    if (slave.r_busy) {
      SlaveRead &r = slave.reads[slave.r_id].front();
      top->m_axi_rid = r.id;
      Line l = r.resp[r.sent] ? make_line(0xdead, 0xbad) : r.data[r.sent];
      for (int i = 0; i < kWords; i++) top->m_axi_rdata[i] = l.w[i];
      top->m_axi_rresp = r.resp[r.sent];
      top->m_axi_rlast = r.sent + 1 == r.beats;
    }
    if (!slave.b_busy) slave.choose_b();
    top->m_axi_bvalid = slave.b_busy;
    if (slave.b_busy) {
      SlaveWrite &w = slave.writes[slave.b_id].front();
      top->m_axi_bid = w.id;
      top->m_axi_bresp = w.resp;
    }
    top->eval();

    // Handshakes seen before the edge
    bool ar = top->m_axi_arvalid && top->m_axi_arready;
    uint64_t ar_addr = top->m_axi_araddr;
    unsigned ar_id = top->m_axi_arid, ar_len = top->m_axi_arlen;
    bool aw = top->m_axi_awvalid && top->m_axi_awready;
    uint64_t aw_addr = top->m_axi_awaddr;
    unsigned aw_id = top->m_axi_awid, aw_len = top->m_axi_awlen;
    bool w = top->m_axi_wvalid && top->m_axi_wready;
    Line w_line;
    for (int i = 0; i < kWords; i++) w_line.w[i] = top->m_axi_wdata[i];
    bool w_last = top->m_axi_wlast;
    bool r = top->m_axi_rvalid && top->m_axi_rready;
    bool b = top->m_axi_bvalid && top->m_axi_bready;
    bool rd_take[kClients], wr_take[kClients], wdat_take[kClients];
    for (int c = 0; c < kClients; c++) {
      rd_take[c] = *ports[c].rd_valid && *ports[c].rd_ready;
      wr_take[c] = *ports[c].wr_valid && *ports[c].wr_ready;
      wdat_take[c] = *ports[c].wdat_valid && *ports[c].wdat_ready;
      if (in_reset && (rd_take[c] || wr_take[c] || wdat_take[c])) fail("transfer in reset", 0, c);
    }
    if (in_reset && (ar || aw || w)) fail("AXI transfer in reset", 0, 1);

    // Edge
    top->clk = 1;
    top->eval();
    cycle++;

    // Outputs of the edge: responses to clients
    for (int c = 0; c < kClients; c++) {
      Client &cl = clients[c];
      Ports &p = ports[c];
      if (*p.rdat_valid && !in_reset) {
        last_progress = cycle;
        cl.buffered++;
        if (cl.buffered > cl.rbuf) fail("receive buffer overflow", cl.rbuf, cl.buffered);
        unsigned tag = *p.rdat_tag;
        auto &q = cl.reads[tag];
        if (q.empty()) {
          fail("read data with no read open", cl.id(tag), c);
        } else {
          ReadRecord &rec = q.front();
          auto key = std::make_pair(cl.id(tag), rec.seq);
          auto it = read_errors.find(key);
          uint8_t resp = (it == read_errors.end() || rec.got >= it->second.size()) ? 0xff : it->second[rec.got];
          if (resp == 0xff) fail("read data without a slave burst", cl.id(tag), rec.seq);
          expect("rdat_err", resp >= 2, *p.rdat_err);
          expect("rdat_last", rec.got + 1 == rec.beats, *p.rdat_last);
          if (resp >= 2) rec.err_seen = true;
          if (resp < 2) {
            Line l;
            for (int i = 0; i < kWords; i++) l.w[i] = (*p.rdat_data)[i];
            uint64_t line = rec.first + rec.got;
            expect("read line", (uint32_t)line, l.w[0]);
            if (!line_intact(l)) fail("read data pattern", line, l.w[1]);
            if (l.w[1] < rec.min_version[rec.got]) fail("stale read (passed a write)", rec.min_version[rec.got], l.w[1]);
            auto av = accepted_version.find(line);
            uint32_t newest = av == accepted_version.end() ? 0 : av->second;
            if (l.w[1] > newest) fail("read of a version never accepted", newest, l.w[1]);
          }
          rec.got++;
          if (rec.got == rec.beats) {
            if (rec.err_seen) evt_expected[2]++;
            q.pop_front();
            cl.reads_open--;
          }
        }
      }
      if (*p.b_valid && !in_reset) {
        last_progress = cycle;
        unsigned tag = *p.b_tag;
        auto &q = cl.writes[tag];
        if (q.empty()) {
          fail("B with no write open", cl.id(tag), c);
        } else {
          WriteRecord &rec = q.front();
          auto it = write_errors.find({cl.id(tag), rec.seq});
          if (it == write_errors.end()) {
            fail("B without a slave write", cl.id(tag), rec.seq);
          } else {
            expect("b_err", it->second >= 2, *p.b_err);
            if (it->second >= 2) evt_expected[3]++;
          }
          close_open_write(rec.first, rec.first + rec.beats - 1);
          q.pop_front();
          cl.writes_open--;
        }
      }
    }
    for (int i = 0; i < 4; i++)
      if (!in_reset && ((top->evt >> i) & 1)) evt_seen[i]++;

    // Update the models with the handshakes of the edge
    if (in_reset) {
      if (--reset_left == 0) {
        in_reset = false;
        first_cycle = true;  // every client offers a read and a write at once
        clear_state();
        last_progress = cycle;
      } else {
        clear_state();
      }
      continue;
    }
    if (ar) slave.take_ar(ar_id, ar_addr, ar_len), total_reads++;
    if (aw) slave.take_aw(aw_id, aw_addr, aw_len);
    if (w) slave.take_w(w_line, w_last);
    if (r) {
      SlaveRead &rd = slave.reads[slave.r_id].front();
      rd.sent++;
      if (rd.sent == rd.beats) slave.reads[slave.r_id].pop_front();
      slave.r_busy = false;
    }
    if (b) {
      slave.writes[slave.b_id].pop_front();
      slave.b_busy = false;
    }
    for (int c = 0; c < kClients; c++) {
      Client &cl = clients[c];
      if (rd_take[c]) {
        last_progress = cycle;
        ReadRecord rec;
        rec.first = cl.rd_addr >> 6;
        rec.beats = cl.rd_len + 1;
        rec.seq = cl.read_seq[cl.rd_tag]++;
        for (unsigned i = 0; i < rec.beats; i++) {
          auto av = accepted_version.find(rec.first + i);
          rec.min_version.push_back(av == accepted_version.end() ? 0 : av->second);
        }
        cl.reads[cl.rd_tag].push_back(rec);
        cl.reads_open++;
        cl.rd_on = false;
        evt_expected[0]++;
      }
    }
    // Writes of the same cycle come after the reads, whose order is free
    for (int c = 0; c < kClients; c++) {
      Client &cl = clients[c];
      if (wr_take[c]) {
        last_progress = cycle;
        WriteRecord rec;
        rec.first = cl.wr_addr >> 6;
        rec.beats = cl.wr_len + 1;
        rec.version = cl.wr_version;
        rec.seq = cl.write_seq[cl.wr_tag]++;
        cl.writes[cl.wr_tag].push_back(rec);
        cl.writes_open++;
        for (unsigned i = 0; i < rec.beats; i++) {
          accepted_version[rec.first + i] = rec.version;
          cl.wdat.push_back({make_line(rec.first + i, rec.version), i + 1 == rec.beats});
        }
        cl.wr_on = false;
        evt_expected[1]++;
        total_writes++;
      }
      if (wdat_take[c]) {
        cl.wdat.pop_front();
        cl.wdat_on = false;
      }
    }

    // Watchdog and end
    bool pending = false;
    for (auto &cl : clients)
      pending = pending || cl.reads_open || cl.writes_open || cl.rd_on || cl.wr_on || !cl.wdat.empty();
    if (pending && cycle - last_progress > kStallLimit) {
      std::printf("ERROR cycle %llu: watchdog, no progress for %llu cycles\n", (unsigned long long)cycle,
                  (unsigned long long)kStallLimit);
      errors++;
      break;
    }
    if (draining && !pending && ++idle_tail > 8) break;
    if (draining && cycle > drain_end) {
      std::printf("ERROR cycle %llu: drain did not finish\n", (unsigned long long)cycle);
      errors++;
      break;
    }
    if (errors > 30) break;
  }

  // Event counts of the last phase, which ran to a drain
  const char *evt_names[4] = {"read events", "write events", "read error events", "write error events"};
  for (int i = 0; i < 4; i++) expect(evt_names[i], evt_expected[i], evt_seen[i]);
  for (auto &e : read_errors)
    for (auto x : e.second) total_read_errs += x >= 2;
  for (auto &e : write_errors) total_write_errs += e.second >= 2;

  top->final();
  std::printf("mem: %llu cycles, %llu reads, %llu writes issued; last phase %llu read and %llu write error responses\n",
              (unsigned long long)cycle, (unsigned long long)total_reads, (unsigned long long)total_writes,
              (unsigned long long)total_read_errs, (unsigned long long)total_write_errs);
  if (errors) {
    std::printf("FAIL test-mem (%u errors)\n", errors);
    return 1;
  }
  std::printf("PASS test-mem\n");
  return 0;
}
