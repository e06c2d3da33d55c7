// mw_hif unit test: mirror copies into host buffers posted on the mirror ring
//
// A packet buffer model answers cell reads two cycles after the grant and
// frees a frame's cells at mir_done, writing new bytes into them when they are
// reused. The host memory model takes AW, W and AR with random backpressure,
// answers B and R in order after a random latency and applies a write at its
// B. The software model posts descriptors with buffers of random sizes and
// checks every buffer byte for byte and every completion against its own
// record of the frames, together with alert records written at the same time.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vmw_hif.h"
#include "verilated.h"

namespace {

constexpr int kCells = 96;
constexpr int kCellBytes = 256;
constexpr uint64_t kStallLimit = 20000;
constexpr uint64_t kAlertBase = 0x0000000400000000ull;
constexpr uint64_t kMirrorBase = 0x0000000500000000ull;
constexpr uint64_t kBufferBase = 0x0000000600000000ull;
constexpr uint64_t kBufferStride = 0x10000;
constexpr uint8_t kUntouched = 0xA5;

std::mt19937 rng(0x4D4952u);
uint64_t cycle = 0;
unsigned errors = 0;
unsigned checks = 0;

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
  checks++;
  if (expected != seen) fail(what, expected, seen);
}

struct Frame {
  std::vector<int> cells;
  std::vector<uint8_t> bytes;
  bool done = false;
};

struct Mirror {
  int frame;
  bool dropped;
  uint32_t slot_index;  // descriptor count at the take
};

struct WriteBurst {
  uint64_t addr;
  unsigned beats;
  std::vector<uint8_t> data;
  std::vector<bool> strobe;
  uint64_t ready;
  bool error;
};

// One beat of a descriptor read, with the slot as it was at the handshake
struct ReadBurst {
  uint64_t addr;
  uint8_t data[32];
  uint64_t ready;
  bool error;
  bool last;
};

struct Descriptor {
  uint64_t buffer;
  uint16_t size;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vmw_hif> top;

  // Packet buffer model
  uint8_t cell_data[kCells][kCellBytes];
  int cell_next[kCells];
  int cell_owner[kCells];
  std::vector<Frame> frames;
  std::deque<std::pair<uint64_t, int>> responses;
  int grant_percent = 80;

  // Requests
  std::deque<int> to_mirror;
  std::deque<Mirror> taken;
  int source_percent = 50;

  // Host memory
  std::map<uint64_t, uint8_t> memory;
  std::deque<uint64_t> aw_addr;
  std::deque<unsigned> aw_beats;
  std::deque<WriteBurst> w_open;
  WriteBurst w_current;
  std::deque<WriteBurst> b_queue;
  std::deque<ReadBurst> r_queue;
  int aw_percent = 70, w_percent = 70, ar_percent = 70;
  unsigned latency = 20;
  int r_error_percent = 0;

  // Mirror ring software
  unsigned size_log2 = 4;
  uint16_t posted = 0;
  uint32_t issued = 0;
  uint16_t fetched = 0;  // read index, set back when MIRROR_POST moves back
  uint16_t fetched_high = 0;
  uint16_t read_limit = 0;  // max(MIRROR_POST, taken) in the cycle before
  bool ar_waiting = false;
  unsigned read_bursts = 0, long_reads = 0, slots_read_again = 0;
  unsigned reads_open = 0, reads_open_max = 0, single_post_reads = 0;
  std::vector<uint64_t> retracted;  // buffers of descriptors posted again
  uint16_t completions = 0;
  std::vector<Descriptor> descriptors;  // by slot index since reset
  uint64_t evt_mirror = 0, evt_drop = 0, evt_desc_err = 0, evt_trunc = 0;
  unsigned copies_checked = 0, drops_seen = 0, truncated_seen = 0, errors_seen = 0;
  uint64_t last_progress = 0;

  // Alerts alongside
  std::deque<std::vector<uint32_t>> alerts_to_send, alerts_sent;
  unsigned alerts_checked = 0;
  uint16_t alert_slots = 0;  // since reset

  // Mirror interrupt by count 1
  bool mirror_irq_expected = false;
  unsigned mirror_irq_rises = 0;

  Bench() : ctx(new VerilatedContext), top(new Vmw_hif(ctx.get())) {}

  uint32_t ring_size() const { return 1u << std::min(size_log2, 15u); }

  void model_reset() {
    for (int c = 0; c < kCells; c++) cell_owner[c] = -1;
    for (auto &f : frames) f.done = true;
    responses.clear();
    to_mirror.clear();
    taken.clear();
    aw_addr.clear();
    aw_beats.clear();
    w_open.clear();
    w_current = WriteBurst();
    pending_completion.clear();
    b_queue.clear();
    r_queue.clear();
    posted = 0;
    issued = 0;
    fetched = 0;
    fetched_high = 0;
    read_limit = 0;
    ar_waiting = false;
    reads_open = 0;
    completions = 0;
    descriptors.clear();
    alerts_to_send.clear();
    alerts_sent.clear();
    alert_slots = 0;
    mirror_irq_expected = false;
    last_progress = cycle;
  }

  void reset(int cycles) {
    top->rst_n = 0;
    top->al_valid = 0;
    top->mir_valid = 0;
    top->pbf_rsp_valid = 0;
    top->m_axi_awready = 0;
    top->m_axi_wready = 0;
    top->m_axi_bvalid = 0;
    top->m_axi_arready = 0;
    top->m_axi_rvalid = 0;
    top->irq_ack = 0;
    top->swap_irq_next = 0;
    for (int i = 0; i < cycles; i++) {
      top->clk = 0;
      top->eval();
      if (top->al_ready || top->mir_ready || top->mir_done || top->pbf_req_valid || top->m_axi_awvalid ||
          top->m_axi_wvalid || top->m_axi_arvalid || top->m_axi_bready || top->m_axi_rready || top->irq) {
        fail("ready or valid in reset", 0, 1);
      }
      top->clk = 1;
      top->eval();
      cycle++;
    }
    model_reset();
    top->rst_n = 1;
  }

  // A frame of random bytes in free cells, linked in a random order
  bool make_frame(unsigned length) {
    std::vector<int> free;
    for (int c = 0; c < kCells; c++) {
      if (cell_owner[c] < 0) free.push_back(c);
    }
    unsigned ncells = (length + kCellBytes - 1) / kCellBytes;
    if (free.size() < ncells) return false;
    std::shuffle(free.begin(), free.end(), rng);
    Frame f;
    f.cells.assign(free.begin(), free.begin() + ncells);
    f.bytes.resize(length);
    for (auto &x : f.bytes) x = uint8_t(rng());
    int id = int(frames.size());
    for (unsigned k = 0; k < ncells; k++) {
      int c = f.cells[k];
      cell_owner[c] = id;
      for (int i = 0; i < kCellBytes; i++) {
        unsigned at = k * kCellBytes + unsigned(i);
        cell_data[c][i] = at < length ? f.bytes[at] : uint8_t(rng());
      }
      cell_next[c] = k + 1 < ncells ? f.cells[k + 1] : int(pick(kCells));
    }
    frames.push_back(f);
    to_mirror.push_back(id);
    return true;
  }

  // Software posts a descriptor: a buffer filled with a marker, then the slot. A slot
  // posted again after MIRROR_POST moved back gets a new buffer.
  void post(uint16_t size) {
    uint32_t index = posted;
    Descriptor d;
    d.buffer = kBufferBase + kBufferStride * (index % 64) + 256 * pick(4);
    d.size = size;
    if (index < descriptors.size()) {
      retracted.push_back(descriptors[index].buffer & ~0xFFull);
      d.buffer = descriptors[index].buffer ^ 0x4000;
      descriptors[index] = d;
    } else {
      descriptors.push_back(d);
    }
    for (unsigned i = 0; i < 10240; i++) memory[d.buffer + i] = kUntouched;
    uint64_t slot = kMirrorBase + 32ull * (index & (ring_size() - 1));
    for (int i = 0; i < 32; i++) memory[slot + i] = 0;
    for (int i = 0; i < 8; i++) memory[slot + i] = uint8_t(d.buffer >> (8 * i));
    memory[slot + 8] = uint8_t(size);
    memory[slot + 9] = uint8_t(size >> 8);
    posted++;
  }

  // Room for software to post: descriptors posted and not yet completed
  bool can_post() const { return uint16_t(posted - completions) < ring_size(); }

  // Descriptors are read up to max(MIRROR_POST, taken)
  uint16_t limit() const {
    uint16_t ahead = uint16_t(posted - issued);
    return ahead != 0 && ahead <= ring_size() ? posted : uint16_t(issued);
  }

  // A retracted descriptor's buffer is never written
  void check_retracted() {
    for (uint64_t base : retracted) {
      for (unsigned i = 0; i < 10240; i++) {
        if (memory[base + i] != kUntouched) {
          fail("write into a retracted buffer", base, base + i);
          break;
        }
      }
    }
    retracted.clear();
  }

  void check_completion(const Mirror &m) {
    const Frame &f = frames[m.frame];
    const Descriptor &d = descriptors[m.slot_index];
    uint64_t slot = kMirrorBase + 32ull * (m.slot_index & (ring_size() - 1));
    auto byte = [&](uint64_t a) { return memory.count(a) ? memory[a] : 0xEE; };
    bool desc_err = false;
    uint64_t buffer = 0;
    for (int i = 0; i < 8; i++) buffer |= uint64_t(byte(slot + i)) << (8 * i);
    uint16_t size = uint16_t(byte(slot + 8) | (byte(slot + 9) << 8));
    uint16_t length = uint16_t(byte(slot + 16) | (byte(slot + 17) << 8));
    uint16_t copied = uint16_t(byte(slot + 18) | (byte(slot + 19) << 8));
    uint8_t flags = byte(slot + 20);
    desc_err = flags & 4;
    checks++;
    expect("completion frame length", f.bytes.size(), length);
    expect("completion done flag", 1, flags & 1);
    if (desc_err) {
      errors_seen++;
      expect("copied after a descriptor error", 0, copied);
      return;
    }
    expect("completion buffer", d.buffer & ~0xFFull, buffer);
    expect("completion size", d.size, size);
    uint16_t want = std::min<size_t>(f.bytes.size(), d.size);
    expect("copied bytes", want, copied);
    expect("truncated flag", d.size < f.bytes.size(), (flags >> 1) & 1);
    if (d.size < f.bytes.size()) truncated_seen++;
    uint64_t base = d.buffer & ~0xFFull;
    for (unsigned i = 0; i < f.bytes.size() + 64 && i < 10240; i++) {
      uint8_t seen = byte(base + i);
      uint8_t exp = i < want ? f.bytes[i] : kUntouched;
      if (seen != exp) {
        fail("mirror buffer byte", exp, seen);
        std::printf("  frame %d byte %u of %zu, copied %u\n", m.frame, i, f.bytes.size(), want);
        break;
      }
    }
    copies_checked++;
  }

  void step() {
    top->mirror_base = kMirrorBase;
    top->mirror_size_log2 = size_log2;
    top->mirror_post = posted;
    uint16_t limit_now = limit();
    top->alert_base = kAlertBase;
    top->alert_size_log2 = 12;
    top->alert_cons = alert_slots;
    top->irq_count = 1;
    top->irq_timer = 0;
    top->irq_enable_next = 2;
    top->swap_irq_next = 0;
    top->irq_ack = 0;

    // Sources
    top->mir_valid = 0;
    if (!to_mirror.empty() && chance(source_percent)) {
      const Frame &f = frames[to_mirror.front()];
      top->mir_valid = 1;
      top->mir_handle = f.cells[0];
      top->mir_len = f.bytes.size();
    }
    top->al_valid = 0;
    if (!alerts_to_send.empty() && chance(30)) {
      top->al_valid = 1;
      for (int w = 0; w < 16; w++) top->al_data[w] = alerts_to_send.front()[w];
    }

    // Packet buffer responses two cycles after the grant
    top->pbf_req_ready = chance(grant_percent);
    top->pbf_rsp_valid = 0;
    if (!responses.empty() && responses.front().first == cycle) {
      int c = responses.front().second;
      responses.pop_front();
      top->pbf_rsp_valid = 1;
      for (int w = 0; w < 64; w++) {
        uint32_t v = 0;
        for (int k = 0; k < 4; k++) v |= uint32_t(cell_data[c][4 * w + k]) << (8 * k);
        top->pbf_rsp_data[w] = v;
      }
      top->pbf_rsp_next = cell_next[c];
    }

    // Host channels
    top->m_axi_awready = chance(aw_percent);
    top->m_axi_wready = chance(w_percent);
    top->m_axi_arready = chance(ar_percent);
    top->m_axi_bvalid = 0;
    if (!b_queue.empty() && b_queue.front().ready <= cycle) {
      top->m_axi_bvalid = 1;
      top->m_axi_bid = 0;
      top->m_axi_bresp = b_queue.front().error ? 2 : 0;
    }
    top->m_axi_rvalid = 0;
    if (!r_queue.empty() && r_queue.front().ready <= cycle) {
      const ReadBurst &r = r_queue.front();
      top->m_axi_rvalid = 1;
      top->m_axi_rid = 0;
      top->m_axi_rlast = r.last;
      top->m_axi_rresp = r.error ? 2 : 0;
      for (int w = 0; w < 8; w++) {
        uint32_t v = 0;
        for (int k = 0; k < 4; k++) {
          v |= uint32_t(r.error ? uint8_t(rng()) : r.data[4 * w + k]) << (8 * k);
        }
        top->m_axi_rdata[w] = v;
      }
    }

    top->clk = 0;
    top->eval();

    // Mirror interrupt: set two cycles after each completion B, count 1
    bool status = (top->irq_status >> 1) & 1u;
    if (status && !mirror_irq_expected) fail("mirror interrupt without a completion", 0, 1);
    if (status) {
      mirror_irq_rises++;
      top->irq_ack = 2;
      mirror_irq_expected = false;
    }
    expect("irq follows the mirror status", status, top->irq);
    top->eval();

    // Events
    if (top->evt & 4u) evt_mirror++;
    if (top->evt & 8u) evt_drop++;
    if (top->evt & 16u) evt_desc_err++;
    if (top->evt & 32u) evt_trunc++;

    // mir_done: the oldest request taken is finished, its cells are freed
    if (top->mir_done) {
      if (taken.empty()) {
        fail("mir_done with no request", 0, 1);
      } else {
        Mirror m = taken.front();
        taken.pop_front();
        Frame &f = frames[m.frame];
        f.done = true;
        for (int c : f.cells) {
          cell_owner[c] = -1;
          for (int i = 0; i < kCellBytes; i++) cell_data[c][i] = uint8_t(rng());
        }
        last_progress = cycle;
      }
    }

    // Request taken: dropped exactly when software has posted nothing new
    if (top->mir_valid && top->mir_ready) {
      Mirror m;
      m.frame = to_mirror.front();
      to_mirror.pop_front();
      // none posted, or MIRROR_POST moved back behind the descriptors taken
      uint16_t pending = uint16_t(posted - issued);
      m.dropped = pending == 0 || pending > ring_size();
      m.slot_index = issued;
      if (!m.dropped) issued++;
      if (m.dropped) drops_seen++;
      taken.push_back(m);
      pending_completion.push_back(m);
      last_progress = cycle;
    }

    // Cell reads: only cells of a frame whose copy is still open
    if (top->pbf_req_valid && top->pbf_req_ready) {
      int c = top->pbf_req_cell;
      int owner = c < kCells ? cell_owner[c] : -1;
      if (owner < 0 || frames[owner].done) fail("cell read outside an open copy", 0, c);
      responses.push_back({cycle + 2, c});
    }

    // Alert records accepted
    if (top->al_valid && top->al_ready) {
      alerts_sent.push_back(alerts_to_send.front());
      alerts_to_send.pop_front();
    }

    // AW, W and AR
    if (top->m_axi_awvalid && top->m_axi_awready) {
      expect("awsize", 5, top->m_axi_awsize);
      expect("awburst", 1, top->m_axi_awburst);
      uint64_t a = top->m_axi_awaddr;
      unsigned beats = top->m_axi_awlen + 1u;
      if ((a & 0xFFF) + 32ull * beats > 0x1000) fail("burst crosses 4 KiB", 0, a);
      aw_addr.push_back(a);
      aw_beats.push_back(beats);
    }
    if (top->m_axi_wvalid && top->m_axi_wready) {
      uint32_t strb = top->m_axi_wstrb;
      for (int i = 0; i < 32; i++) {
        w_current.data.push_back(uint8_t(top->m_axi_wdata[i / 4] >> (8 * (i % 4))));
        w_current.strobe.push_back((strb >> i) & 1u);
      }
      w_current.beats++;
      if (top->m_axi_wlast) {
        w_open.push_back(w_current);
        w_current = WriteBurst();
      }
    }
    while (!aw_addr.empty() && !w_open.empty()) {
      WriteBurst burst = w_open.front();
      w_open.pop_front();
      burst.addr = aw_addr.front();
      expect("wlast at awlen", aw_beats.front(), burst.beats);
      aw_addr.pop_front();
      aw_beats.pop_front();
      burst.ready = cycle + 1 + pick(latency);
      if (!b_queue.empty() && burst.ready < b_queue.back().ready) burst.ready = b_queue.back().ready;
      burst.error = false;
      b_queue.push_back(burst);
    }
    // Descriptor reads: the next slots not yet read, all below the limit of the cycle the
    // read was decided in, not past the ring end or 4 KiB. A read is judged when it is first
    // presented, because a held AR may not change.
    if (top->m_axi_arvalid && !ar_waiting) {
      expect("arsize", 5, top->m_axi_arsize);
      expect("arburst", 1, top->m_axi_arburst);
      uint64_t a = top->m_axi_araddr;
      unsigned beats = top->m_axi_arlen + 1u;
      if (beats > 8) fail("descriptor read of more than eight beats", 8, beats);
      expect("descriptor address", kMirrorBase + 32ull * (fetched & (ring_size() - 1)), a);
      uint16_t unread = uint16_t(read_limit - fetched);
      if (unread < beats || unread > ring_size()) fail("descriptor read past max(MIRROR_POST, taken)", unread, beats);
      if ((fetched & (ring_size() - 1)) + beats > ring_size()) fail("descriptor read past the ring end", 0, a);
      if ((a & 0xFFF) + 32ull * beats > 0x1000) fail("descriptor read crosses 4 KiB", 0, a);
      uint16_t again = uint16_t(fetched_high - fetched);
      if (again != 0 && again <= 64) slots_read_again += std::min<unsigned>(again, beats);
      fetched = uint16_t(fetched + beats);
      if (uint16_t(fetched - fetched_high) <= 64) fetched_high = fetched;
    }
    if (top->m_axi_arvalid && top->m_axi_arready) {
      uint64_t a = top->m_axi_araddr;
      unsigned beats = top->m_axi_arlen + 1u;
      uint64_t ready = cycle + 1 + pick(latency);
      if (!r_queue.empty() && ready < r_queue.back().ready) ready = r_queue.back().ready;
      for (unsigned k = 0; k < beats; k++) {
        ReadBurst r;
        r.addr = a + 32ull * k;
        for (int i = 0; i < 32; i++) r.data[i] = memory.count(r.addr + i) ? memory[r.addr + i] : 0;
        r.ready = ready + k;
        r.error = chance(r_error_percent);
        r.last = k + 1 == beats;
        r_queue.push_back(r);
      }
      read_bursts++;
      if (beats > 1) long_reads++;
      reads_open++;
      reads_open_max = std::max(reads_open_max, reads_open);
    }
    ar_waiting = top->m_axi_arvalid && !top->m_axi_arready;

    // A MIRROR_POST moved back discards what was read at or past max(MIRROR_POST, taken)
    uint16_t excess = uint16_t(fetched - limit_now);
    if (excess != 0 && excess <= 64) fetched = limit_now;
    read_limit = limit_now;
    if (top->m_axi_rvalid && top->m_axi_rready) {
      if (r_queue.front().last) reads_open--;
      r_queue.pop_front();
    }
    if (top->m_axi_rvalid && !top->m_axi_rready) fail("rready low", 1, 0);

    // B: the write lands; a completion finishes the oldest copy
    if (top->m_axi_bvalid && top->m_axi_bready) {
      WriteBurst burst = b_queue.front();
      b_queue.pop_front();
      for (size_t i = 0; i < burst.data.size(); i++) {
        if (burst.strobe[i]) memory[burst.addr + i] = burst.data[i];
      }
      last_progress = cycle;
      if (burst.addr >= kAlertBase && burst.addr < kMirrorBase) {
        checks++;
        if (alerts_sent.empty() || burst.beats != 2) {
          fail("alert write not expected", 0, burst.addr);
        } else {
          for (int w = 0; w < 16; w++) {
            uint32_t v = 0;
            for (int k = 0; k < 4; k++) v |= uint32_t(burst.data[4 * w + k]) << (8 * k);
            if (v != alerts_sent.front()[w]) {
              fail("alert record word", alerts_sent.front()[w], v);
              break;
            }
          }
          expect("alert slot", kAlertBase + 64ull * alert_slots, burst.addr);
          alerts_sent.pop_front();
          alerts_checked++;
          alert_slots++;
        }
      } else if (burst.addr >= kMirrorBase && burst.addr < kBufferBase) {
        // Completions come in request order, after drops in between
        while (!pending_completion.empty() && pending_completion.front().dropped) pending_completion.pop_front();
        if (pending_completion.empty()) {
          fail("completion with no copy open", 0, burst.addr);
        } else {
          check_completion(pending_completion.front());
          pending_completion.pop_front();
          completions++;
          mirror_irq_expected = true;
        }
      }
    }

    top->clk = 1;
    top->eval();
    cycle++;
    expect("mirror_prod", completions, top->mirror_prod);
  }

  std::deque<Mirror> pending_completion;

  bool quiet() const {
    return to_mirror.empty() && taken.empty() && b_queue.empty() && r_queue.empty() && aw_addr.empty() &&
           w_open.empty() && alerts_to_send.empty() && alerts_sent.empty() && !top->m_axi_awvalid &&
           !top->m_axi_wvalid && !top->m_axi_arvalid;
  }

  void drain(const char *phase, bool keep_posting) {
    uint64_t guard = 0;
    while (!quiet() || guard < 8) {
      if (keep_posting && can_post() && chance(20)) post(uint16_t(chance(80) ? 9216 : pick(2000)));
      step();
      guard = quiet() ? guard + 1 : 0;
      if (cycle - last_progress > kStallLimit) {
        fail("watchdog: no progress", 0, cycle - last_progress);
        std::printf("  phase %s: %zu to mirror, %zu taken, %zu bursts open\n", phase, to_mirror.size(), taken.size(),
                    b_queue.size());
        return;
      }
    }
    while (!pending_completion.empty() && pending_completion.front().dropped) pending_completion.pop_front();
    expect("completions outstanding", 0, pending_completion.size());
  }

  void frames_of(int n, unsigned min_len, unsigned max_len) {
    for (int i = 0; i < n; i++) {
      unsigned len = min_len + pick(max_len - min_len + 1);
      while (!make_frame(len)) step();
    }
  }

  // Copies take the descriptors left over from earlier posting
  void use_up() {
    while (posted != uint16_t(issued)) {
      frames_of(1, 60, 100);
      drain("use up", false);
    }
  }

  void alerts(int n) {
    for (int i = 0; i < n; i++) {
      std::vector<uint32_t> r(16);
      for (auto &w : r) w = rng();
      alerts_to_send.push_back(r);
    }
  }
};

}  // namespace

int main(int argc, char **argv) {
  Bench b;
  b.ctx->commandArgs(argc, argv);
  b.top->clk = 0;
  b.top->rst_n = 0;
  b.top->eval();
  b.reset(4);

  // Copies of every length class, buffers large enough
  for (int i = 0; i < 16; i++) {
    while (!b.can_post()) b.step();
    b.post(9216);
  }
  b.frames_of(6, 60, 64);
  b.drain("short", true);
  b.frames_of(30, 60, 9216);
  b.drain("all lengths", true);

  // Lengths around the beat and cell edges, and buffers smaller than the frame
  b.use_up();
  for (unsigned len : {31u, 32u, 33u, 255u, 256u, 257u, 511u, 512u, 513u, 2048u, 9215u, 9216u}) {
    while (!b.can_post()) b.step();
    b.post(uint16_t(len > 40 && chance(40) ? len - 1 - pick(30) : 9216));
    b.frames_of(1, len, len);
    b.drain("edges", false);
  }

  // Ring empty of descriptors: every copy dropped, then posts resume
  b.frames_of(10, 60, 600);
  b.drain("no descriptors", false);
  if (b.drops_seen < 10) fail("copies not dropped with no descriptor", 10, b.drops_seen);

  // Host backpressure, long latency, slow grants, with alerts on the same channel
  b.aw_percent = 15;
  b.w_percent = 20;
  b.ar_percent = 20;
  b.latency = 150;
  b.grant_percent = 30;
  b.alerts(60);
  b.frames_of(20, 60, 4000);
  b.drain("backpressure", true);
  b.aw_percent = b.w_percent = b.ar_percent = 100;
  b.latency = 2;
  b.grant_percent = 100;
  b.source_percent = 100;
  b.alerts(40);
  b.frames_of(30, 60, 3000);
  b.drain("fast host", true);

  // Descriptor read errors, on descriptors posted from here on because the ones posted
  // before were read ahead already
  b.use_up();
  b.r_error_percent = 30;
  b.frames_of(20, 60, 2000);
  b.drain("descriptor errors", true);
  b.r_error_percent = 0;

  // MIRROR_POST moved back behind the descriptors taken: copies are dropped, the descriptors
  // held past taken are discarded and read again once MIRROR_POST is restored
  b.use_up();
  for (int i = 0; i < 4; i++) b.post(9216);
  b.frames_of(1, 60, 600);
  b.drain("before moving back", false);
  uint16_t restored = b.posted;
  unsigned drops_before = b.drops_seen, copies_before = b.copies_checked, again_before = b.slots_read_again;
  b.posted = uint16_t(b.issued - 1);
  b.frames_of(2, 60, 600);
  b.drain("moved back", false);
  expect("copies dropped with MIRROR_POST moved back", drops_before + 2, b.drops_seen);
  b.posted = restored;
  b.frames_of(3, 60, 600);
  b.drain("restored", false);
  expect("copies after MIRROR_POST is restored", copies_before + 3, b.copies_checked);
  expect("slots read again after MIRROR_POST is restored", again_before + 3, b.slots_read_again);

  // Four of eight descriptors held on chip retracted and posted again with new buffers:
  // the copies use the new buffers, and the old ones stay untouched
  b.use_up();
  for (int i = 0; i < 8; i++) b.post(9216);
  b.frames_of(2, 60, 600);
  b.drain("eight held", false);
  drops_before = b.drops_seen;
  copies_before = b.copies_checked;
  again_before = b.slots_read_again;
  b.posted = uint16_t(b.posted - 4);
  for (int i = 0; i < 20; i++) b.step();
  for (int i = 0; i < 4; i++) b.post(9216);
  b.frames_of(6, 60, 600);
  b.drain("posted again", false);
  expect("copies after posting again", copies_before + 6, b.copies_checked);
  expect("copies dropped after posting again", drops_before, b.drops_seen);
  expect("slots read again after posting again", again_before + 4, b.slots_read_again);
  b.check_retracted();

  // The same with arready held low, so the retracted slots are still in the read presented
  // before the move
  b.use_up();
  b.ar_percent = 0;
  for (int i = 0; i < 8; i++) b.post(9216);
  for (int i = 0; i < 20; i++) b.step();
  copies_before = b.copies_checked;
  again_before = b.slots_read_again;
  b.posted = uint16_t(b.posted - 4);
  for (int i = 0; i < 20; i++) b.step();
  for (int i = 0; i < 4; i++) b.post(9216);
  for (int i = 0; i < 20; i++) b.step();
  b.ar_percent = 70;
  b.frames_of(8, 60, 600);
  b.drain("posted again, arready low", false);
  expect("copies after posting again with arready low", copies_before + 8, b.copies_checked);
  expect("slots read again with arready low", again_before + 4, b.slots_read_again);
  b.check_retracted();

  // Copies taken while their reads wait behind a low arready, then MIRROR_POST moved back
  // below the copies taken: both descriptors are still read and both copies complete
  b.use_up();
  b.ar_percent = 0;
  b.source_percent = 100;
  b.post(9216);
  for (int i = 0; i < 5; i++) b.step();
  b.post(9216);
  copies_before = b.copies_checked;
  drops_before = b.drops_seen;
  b.frames_of(2, 60, 600);
  while (!b.to_mirror.empty()) b.step();
  b.posted = uint16_t(b.posted - 1);
  for (int i = 0; i < 20; i++) b.step();
  b.ar_percent = 70;
  b.drain("taken ahead of the read", false);
  b.posted = uint16_t(b.issued);
  expect("copies taken ahead of their read", copies_before + 2, b.copies_checked);
  expect("copies dropped when taken ahead of their read", drops_before, b.drops_seen);

  // One descriptor posted at a time behind a 400-cycle host on a ring of 128: the reads are
  // bounded by the 64 beats of the store, not by a count of reads
  b.use_up();
  b.size_log2 = 7;
  b.latency = 400;
  b.ar_percent = 100;
  b.reads_open_max = 0;
  for (int i = 0; i < 60; i++) {
    b.post(9216);
    b.step();
    b.step();
  }
  b.frames_of(60, 60, 200);
  b.drain("one descriptor at a time", false);
  b.single_post_reads = b.reads_open_max;
  if (b.single_post_reads < 30) fail("one-beat reads in flight behind a slow host", 30, b.single_post_reads);
  b.use_up();
  b.size_log2 = 4;
  b.latency = 2;
  b.ar_percent = 70;

  // Events before the resets, which may cut a pulse
  expect("mirror written events", b.copies_checked + b.errors_seen, b.evt_mirror);
  expect("mirror drop events", b.drops_seen, b.evt_drop);
  expect("descriptor error events", b.errors_seen, b.evt_desc_err);
  expect("truncation events", b.truncated_seen, b.evt_trunc);

  // Resets in mid-copy, a request and an alert offered in the first cycle after
  for (int round = 0; round < 6; round++) {
    b.aw_percent = 30 + pick(70);
    b.w_percent = 30 + pick(70);
    b.latency = 1 + pick(80);
    b.source_percent = 100;
    for (int i = 0; i < 4 && b.can_post(); i++) b.post(9216);
    b.frames_of(3, 2000, 9216);
    uint64_t until = cycle + 50 + pick(300);
    while (cycle < until) b.step();
    b.reset(1 + pick(3));
    for (int i = 0; i < 4; i++) b.post(9216);
    b.frames_of(2, 60, 1000);
    b.alerts(1);
    b.drain("after reset", true);
  }

  if (b.copies_checked < 100) fail("too few copies checked", 100, b.copies_checked);
  if (b.truncated_seen < 2) fail("too few truncated copies", 2, b.truncated_seen);
  if (b.errors_seen < 2) fail("too few descriptor errors", 2, b.errors_seen);
  if (b.mirror_irq_rises < 50) fail("too few mirror interrupts", 50, b.mirror_irq_rises);
  if (b.long_reads < 10) fail("too few descriptor reads of several beats", 10, b.long_reads);
  std::printf("%s test-hif (mirror): %u checks, %u copies, %u truncated, %u dropped, %u descriptor errors, "
              "%u alerts, %u interrupts, %u descriptor reads (%u of several beats, at most %u in flight with one "
              "posted at a time), %u errors, %llu cycles\n",
              errors ? "FAIL" : "PASS", checks, b.copies_checked, b.truncated_seen, b.drops_seen, b.errors_seen,
              b.alerts_checked, b.mirror_irq_rises, b.read_bursts, b.long_reads, b.single_post_reads, errors, (unsigned long long)cycle);
  b.top->final();
  return errors ? 1 : 0;
}
