// Packet buffer test: one writer, four readers, two release ports
//
// The testbench keeps every frame's bytes and its cells as learned from the
// read responses. It checks the cell data, the links, the read latency, that
// no cell belongs to two live frames, that a reservation is granted only
// when the cells not held by live frames cover it (and the re-injection
// cells for a MAC frame), and at the end that every cell can be reserved.
// Some frames reserve fewer cells than they fill, as with trailing bytes.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vmw_pbf.h"
#include "verilated.h"

#ifndef CELLS
#define CELLS 4096
#endif

namespace {

constexpr int kClients = 4;
constexpr unsigned kReinjCells = 36;
constexpr unsigned kMaxCells = CELLS >= 256 ? 36 : 20;
constexpr uint64_t kPhaseCycles = CELLS >= 256 ? 30000 : 15000;
constexpr uint64_t kStallLimit = 6000;
constexpr unsigned kBurstFrames = 3000;
constexpr double kLineRateCycles = 2.69;  // 64-byte frames at 100 Gb/s and 400 MHz

std::mt19937 rng(0x504246u);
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

struct Frame {
  uint64_t serial;
  unsigned len;
  std::vector<uint8_t> data;
  unsigned cells;      // cells the frame fills
  unsigned reserved;   // cells asked for
  bool reinj;
  unsigned handle = 0;
  std::vector<int> cell;  // learned from responses
  unsigned beats_done = 0;
  bool started = false;
  bool written = false;
  bool scanned = false;
  int owner = 1;  // 1 egress, 2 hold move
  bool mirror = false;
  bool owner_done = false;
  bool mirror_done = false;
  bool release_queued = false;
  bool burst = false;
  bool pinned = false;
};
using FramePtr = std::shared_ptr<Frame>;

std::deque<FramePtr> live;                // reserved and not released, in reservation order
std::map<unsigned, uint64_t> cell_owner;  // cell -> frame serial
uint64_t next_serial = 1;

unsigned held_cells() {
  unsigned n = 0;
  for (auto &f : live) n += f->written ? f->cells : f->reserved;
  return n;
}

void own_cell(const FramePtr &f, unsigned index, unsigned c) {
  if (c >= CELLS) {
    fail("cell index out of range", CELLS, c);
    return;
  }
  auto it = cell_owner.find(c);
  if (it != cell_owner.end()) {
    if (it->second != f->serial || f->cell[index] != (int)c) fail("cell given to two frames", it->second, c);
    return;
  }
  for (unsigned i = 0; i < f->cell.size(); i++)
    if (f->cell[i] == (int)c && i != index) fail("cell twice in one frame", i, c);
  cell_owner[c] = f->serial;
  f->cell[index] = c;
}

// Writer: reservations run one frame ahead of the beats
struct Writer {
  FramePtr offer;                  // reservation being offered
  std::deque<FramePtr> reserved;   // reserved, beats to send
  bool beat_on = false;
  unsigned beat_rate = 85;
  bool generate = true;
  bool burst = false;              // 64- to 73-byte frames at full rate
  bool fixed_small = false;        // one-cell frames for the capacity check
  bool fixed_reinj = false;

  FramePtr make_frame() {
    auto f = std::make_shared<Frame>();
    f->serial = next_serial++;
    unsigned r = pick(100);
    unsigned max_len = kMaxCells * 256;
    if (fixed_small) {
      f->len = 1 + pick(256);
    } else if (burst) {
      f->len = 64 + pick(10);
    } else if (r < 35) {
      f->len = 1 + pick(128);
    } else if (r < 80) {
      f->len = 129 + pick(1400);
    } else {
      f->len = max_len - pick(2048);
    }
    if (f->len > max_len) f->len = max_len;
    f->cells = (f->len + 255) / 256;
    f->reserved = f->cells;
    if (!burst && !fixed_small && chance(25)) f->reserved += pick(kMaxCells - f->cells + 1);
    // Trailing bytes after the datagram: fewer cells reserved than used
    if (!burst && !fixed_small && f->cells > 1 && chance(8)) f->reserved = f->cells - 1 - pick(f->cells > 2 ? 2 : 1);
    f->reinj = fixed_small ? fixed_reinj : chance(20);
    f->data.resize(f->len);
    for (auto &b : f->data) b = rng();
    f->cell.assign(f->cells, -1);
    f->owner = chance(70) ? 1 : 2;
    f->burst = burst;
    f->mirror = chance(25);
    return f;
  }

  void reset() {
    offer.reset();
    reserved.clear();
    beat_on = false;
  }
};

Writer writer;

// A reader walks frames cell by cell
struct Walk {
  FramePtr f;
  unsigned index = 0;  // next cell to ask for
  bool waiting = false;
  bool hammer = false;  // re-reads the first cell, does not advance
};

struct InFlight {
  uint64_t due;
  std::shared_ptr<Walk> walk;
  unsigned index;
};

struct Reader {
  int client;
  std::vector<std::shared_ptr<Walk>> walks;
  std::deque<InFlight> flight;
  std::shared_ptr<Walk> offered;
  unsigned rate = 80;
  unsigned max_walks = 3;
  uint64_t cells_read = 0;

  void reset() {
    walks.clear();
    flight.clear();
    offered.reset();
  }
};

Reader readers[kClients];
std::deque<FramePtr> scan_queue;  // started frames, in order, not yet taken by the scanner
std::vector<FramePtr> scan_started;  // newest started frame

// Release ports
struct Release {
  std::deque<FramePtr> queue;
  bool on = false;
  unsigned rate = 70;
};
Release releases[2];  // egress, hold move

struct Ports {
  CData *req_valid, *req_ready;
  SData *req_cell;
  CData *rsp_valid;
  VlWide<64> *rsp_data;
  SData *rsp_next;
};

uint64_t frames_done = 0;
uint64_t reinj_seen = 0, reinj_expected = 0;
uint64_t wait_seen = 0, wait_expected = 0;

// Is cell `index` of the frame readable, judged from cur_handle, cur_bytes, cur_active
bool readable(Vmw_pbf *top, const Frame &f, unsigned index) {
  if (top->cur_handle == f.handle && top->cur_active) {
    unsigned need = (index + 1) * 256;
    if (need > f.len) need = f.len;
    return top->cur_bytes >= need;
  }
  // The frame reads as complete, so all its beats must have been taken
  if (!f.written) fail("frame shown complete before its last beat", f.serial, top->cur_handle);
  return f.written;
}

void clear_all() {
  writer.reset();
  for (auto &r : readers) r.reset();
  for (auto &r : releases) {
    r.queue.clear();
    r.on = false;
  }
  live.clear();
  scan_queue.clear();
  scan_started.clear();
  cell_owner.clear();
  reinj_seen = reinj_expected = 0;
  wait_seen = wait_expected = 0;
}

void release_frame(const FramePtr &f) {
  for (auto c : f->cell) {
    if (c < 0) {
      fail("released frame with unknown cells", f->serial, 0);
      continue;
    }
    cell_owner.erase(c);
  }
  for (size_t i = 0; i < live.size(); i++) {
    if (live[i] == f) {
      live.erase(live.begin() + i);
      break;
    }
  }
  frames_done++;
}

void maybe_release(const FramePtr &f) {
  if (f->pinned) return;
  if (f->owner_done && (!f->mirror || f->mirror_done) && !f->release_queued) {
    f->release_queued = true;
    releases[f->owner == 1 ? 0 : 1].queue.push_back(f);
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  auto ctx = std::make_unique<VerilatedContext>();
  auto top = std::make_unique<Vmw_pbf>(ctx.get());
  Ports ports[kClients] = {
      {&top->scan_req_valid, &top->scan_req_ready, &top->scan_req_cell, &top->scan_rsp_valid, &top->scan_rsp_data,
       &top->scan_rsp_next},
      {&top->egr_req_valid, &top->egr_req_ready, &top->egr_req_cell, &top->egr_rsp_valid, &top->egr_rsp_data,
       &top->egr_rsp_next},
      {&top->hold_req_valid, &top->hold_req_ready, &top->hold_req_cell, &top->hold_rsp_valid, &top->hold_rsp_data,
       &top->hold_rsp_next},
      {&top->mirr_req_valid, &top->mirr_req_ready, &top->mirr_req_cell, &top->mirr_rsp_valid, &top->mirr_rsp_data,
       &top->mirr_rsp_next}};
  for (int c = 0; c < kClients; c++) readers[c].client = c;

  // Phases: random traffic with resets in mid-traffic, a line-rate burst,
  // a drain, then the capacity check
  enum Phase { kTraffic, kBurst, kHammer, kDrain, kFillMac, kFillRelease, kFillReinj, kDone };
  Phase phase = kTraffic;
  int resets_left = 3;
  uint64_t phase_end = kPhaseCycles;
  bool in_reset = true;
  unsigned reset_left = 4;
  bool first_cycle = false;
  uint64_t last_progress = 0;
  uint64_t burst_start = 0, burst_frames_start = 0;
  unsigned burst_started = 0;
  unsigned fill_count = 0;
  uint64_t fill_idle = 0;
  uint64_t burst_first_beat = 0, burst_last_beat = 0;
  bool burst_timing = false;
  uint64_t hammer_end = 0;
  FramePtr hammer_frame;
  unsigned wait_cycles[kClients] = {0, 0, 0, 0};
  unsigned wait_worst = 0;

  top->clk = 0;
  top->rst_n = 0;
  top->eval();

  while (phase != kDone) {
    // Phase changes
    if (!in_reset) {
      if (phase == kTraffic && cycle >= phase_end) {
        if (resets_left > 0) {
          resets_left--;
          std::printf("cycle %llu: reset in mid-traffic (%zu frames live)\n", (unsigned long long)cycle,
                      live.size());
          in_reset = true;
          reset_left = 2 + pick(4);
          phase_end = cycle + kPhaseCycles;
          const unsigned rates[3] = {20, 70, 100};
          writer.beat_rate = rates[pick(3)];
          for (auto &r : readers) r.rate = rates[pick(3)];
          // Slow releases fill the buffer, so reservations wait
          const unsigned release_rates[4] = {1, 20, 70, 100};
          for (auto &r : releases) r.rate = release_rates[pick(4)];
        } else {
          phase = kBurst;
          writer.burst = true;
          writer.beat_rate = 100;
          for (auto &r : readers) r.rate = 100, r.max_walks = 4;
          for (auto &r : releases) r.rate = 100;
          burst_start = cycle;
          burst_frames_start = frames_done;
          burst_started = 0;
          std::printf("cycle %llu: line-rate burst of %u frames of 64 to 73 bytes\n", (unsigned long long)cycle,
                      kBurstFrames);
        }
      } else if (phase == kBurst && burst_started >= kBurstFrames) {
        // Every client reads one cell of one bank every cycle while the
        // writer goes on: no client may wait long
        phase = kHammer;
        writer.burst = false;
        writer.beat_rate = 100;
        hammer_end = cycle + 3000;
        std::printf("cycle %llu: all clients read one bank\n", (unsigned long long)cycle);
      } else if (phase == kHammer && !hammer_frame) {
        for (auto &f : live)
          if (f->scanned && !f->release_queued && !f->owner_done) {
            hammer_frame = f;
            f->pinned = true;
            break;
          }
      } else if (phase == kHammer && cycle >= hammer_end) {
        hammer_frame->pinned = false;
        maybe_release(hammer_frame);
        hammer_frame.reset();
        phase = kDrain;
        writer.generate = false;
      } else if (phase == kDrain && live.empty() && !writer.offer) {
        phase = kFillMac;
        writer.generate = true;
        writer.burst = false;
        writer.fixed_small = true;
        writer.fixed_reinj = false;
        for (auto &r : releases) r.queue.clear();
        fill_count = 0;
        fill_idle = cycle;
        std::printf("cycle %llu: drained, filling the buffer with one-cell MAC frames\n",
                    (unsigned long long)cycle);
      } else if (phase == kFillMac && cycle - fill_idle > 200) {
        // Reservations stayed closed with a MAC frame offered: count what fitted,
        // then release one frame, which must let the offered one in
        expect("MAC frames that fit", CELLS - kReinjCells, fill_count);
        releases[0].queue.push_back(live.front());
        phase = kFillRelease;
        fill_count = 0;
        fill_idle = cycle;
      } else if (phase == kFillRelease && fill_count == 1) {
        phase = kFillReinj;
        writer.fixed_reinj = true;
        fill_count = 0;
        fill_idle = cycle;
      } else if (phase == kFillRelease && cycle - fill_idle > 200) {
        fail("MAC frame not taken after a release", 1, 0);
        phase = kDone;
      } else if (phase == kFillReinj && cycle - fill_idle > 200) {
        expect("re-injected frames that fit", kReinjCells, fill_count);
        phase = kDone;
      }
    }
    bool filling = phase == kFillMac || phase == kFillRelease || phase == kFillReinj;

    // Drive inputs
    top->clk = 0;
    top->rst_n = in_reset ? 0 : 1;

    // Reservation
    if (!in_reset && !writer.offer && writer.generate &&
        (first_cycle || filling || (phase == kBurst ? burst_started < kBurstFrames : chance(40)))) {
      writer.offer = writer.make_frame();
    }
    top->rsv_valid = writer.offer != nullptr;
    if (writer.offer) {
      top->rsv_cells = writer.offer->reserved;
      top->rsv_reinj = writer.offer->reinj;
    }

    // Beats of the oldest reserved frame
    if (!writer.beat_on && !writer.reserved.empty() && chance(writer.beat_rate)) writer.beat_on = true;
    top->wr_valid = writer.beat_on;
    if (writer.beat_on) {
      Frame &f = *writer.reserved.front();
      unsigned base = f.beats_done * 64;
      unsigned n = f.len - base < 64 ? f.len - base : 64;
      for (int w = 0; w < 16; w++) {
        uint32_t v = 0;
        for (int b = 0; b < 4; b++) {
          unsigned at = w * 4 + b;
          uint8_t byte = at < n ? f.data[base + at] : (uint8_t)rng();
          v |= (uint32_t)byte << (8 * b);
        }
        top->wr_data[w] = v;
      }
      top->wr_last = base + n == f.len;
      top->wr_bytes = n;
    } else {
      top->wr_last = 0;
      top->wr_bytes = 64;
    }

    // Read requests; in the first cycle after reset every client asks for cell 0
    for (int c = 0; c < kClients; c++) {
      Reader &rd = readers[c];
      Ports &p = ports[c];
      if (!rd.offered && !in_reset && phase == kHammer && hammer_frame) {
        rd.offered = std::make_shared<Walk>();
        rd.offered->f = hammer_frame;
        rd.offered->hammer = true;
      } else if (!rd.offered && !in_reset && phase != kHammer && chance(rd.rate)) {
        std::vector<std::shared_ptr<Walk>> ready_walks;
        for (auto &w : rd.walks)
          if (!w->waiting && (c != 0 || readable(top.get(), *w->f, w->index))) ready_walks.push_back(w);
        if (!ready_walks.empty()) rd.offered = ready_walks[pick(ready_walks.size())];
      }
      *p.req_valid = rd.offered != nullptr || first_cycle;
      *p.req_cell = rd.offered ? rd.offered->f->cell[rd.offered->index] : 0;
    }

    // Releases
    for (int i = 0; i < 2; i++) {
      Release &r = releases[i];
      if (!r.on && !r.queue.empty() && chance(r.rate)) r.on = true;
      CData &valid = i == 0 ? top->egr_free_valid : top->hold_free_valid;
      SData &head = i == 0 ? top->egr_free_head : top->hold_free_head;
      CData &cells = i == 0 ? top->egr_free_cells : top->hold_free_cells;
      valid = r.on || first_cycle;
      head = r.on ? r.queue.front()->handle : 0;
      cells = r.on ? r.queue.front()->cells : 1;
    }
    top->eval();

    // Handshakes before the edge
    bool rsv = top->rsv_valid && top->rsv_ready;
    bool rsv_waiting = top->rsv_valid && !top->rsv_ready && top->init_done && !in_reset;
    unsigned rsv_handle = top->rsv_handle;
    bool wr = top->wr_valid && top->wr_ready;
    bool req[kClients];
    for (int c = 0; c < kClients; c++) {
      req[c] = *ports[c].req_valid && *ports[c].req_ready;
      wait_cycles[c] = (*ports[c].req_valid && !*ports[c].req_ready && !in_reset && top->init_done) ? wait_cycles[c] + 1 : 0;
      if (wait_cycles[c] > wait_worst) wait_worst = wait_cycles[c];
      if (wait_cycles[c] == 17) fail("read request waited over 16 cycles", c, wait_cycles[c]);
    }
    bool rel[2] = {top->egr_free_valid && top->egr_free_ready, top->hold_free_valid && top->hold_free_ready};
    if (first_cycle) {
      if (rsv || wr || req[0] || req[1] || req[2] || req[3] || rel[0] || rel[1])
        fail("transfer in the first cycle after reset", 0, 1);
      for (int c = 0; c < kClients; c++) req[c] = false;
      rel[0] = rel[1] = false;
    }
    if (in_reset && (rsv || wr || req[0] || req[1] || req[2] || req[3] || rel[0] || rel[1]))
      fail("transfer in reset", 0, 1);
    if (!in_reset && rsv) {
      // Room check against the cells held by live frames
      FramePtr f = writer.offer;
      unsigned room = CELLS - held_cells();
      unsigned need = f->reserved + (f->reinj ? 0 : kReinjCells);
      if (need > room) fail("reservation granted without room", room, need);
    }

    // Edge
    uint64_t now = cycle;
    top->clk = 1;
    top->eval();
    cycle++;

    if (in_reset) {
      clear_all();
      if (--reset_left == 0) {
        in_reset = false;
        first_cycle = true;
        last_progress = cycle;
      }
      continue;
    }
    first_cycle = false;

    if ((top->evt >> 1) & 1) reinj_seen++;
    if (top->evt & 1) wait_seen++;
    if (rsv_waiting) wait_expected++;

    // When the newest frame is complete, cur_bytes holds its length
    if (!top->cur_active && !scan_started.empty() && scan_started.back()->written &&
        top->cur_handle == scan_started.back()->handle) {
      expect("cur_bytes of a complete frame", scan_started.back()->len, top->cur_bytes);
    }

    // Reservation taken
    if (rsv) {
      FramePtr f = writer.offer;
      writer.offer.reset();
      f->handle = rsv_handle;
      own_cell(f, 0, rsv_handle);
      live.push_back(f);
      writer.reserved.push_back(f);
      if (f->reinj) reinj_expected++;
      if (phase == kBurst) burst_started++;
      if (filling) fill_count++, fill_idle = cycle;
      last_progress = cycle;
    }

    // Beat taken
    if (wr) {
      FramePtr f = writer.reserved.front();
      if (f->beats_done == 0) {
        f->started = true;
        if (!filling) scan_queue.push_back(f);
        scan_started.clear();
        scan_started.push_back(f);
        if (f->burst && !burst_timing) burst_timing = true, burst_first_beat = now;
      }
      f->beats_done++;
      writer.beat_on = false;
      if (f->beats_done * 64 >= f->len) {
        f->written = true;
        writer.reserved.pop_front();
        if (f->burst) burst_last_beat = now;
      }
      last_progress = cycle;
    }

    // Read requests taken
    for (int c = 0; c < kClients; c++) {
      if (!req[c]) continue;
      Reader &rd = readers[c];
      rd.offered->waiting = true;
      rd.flight.push_back({now + 2, rd.offered, rd.offered->index});
      rd.offered.reset();
    }

    // Responses
    for (int c = 0; c < kClients; c++) {
      Reader &rd = readers[c];
      Ports &p = ports[c];
      if (!*p.rsp_valid) continue;
      if (rd.flight.empty()) {
        fail("response with no request", c, 0);
        continue;
      }
      InFlight fl = rd.flight.front();
      rd.flight.pop_front();
      expect("read latency (cycles after the request)", fl.due, cycle);
      Frame &f = *fl.walk->f;
      unsigned base = fl.index * 256;
      unsigned n = f.len - base < 256 ? f.len - base : 256;
      for (unsigned i = 0; i < n; i++) {
        uint8_t got = (*p.rsp_data)[i / 4] >> (8 * (i % 4));
        if (got != f.data[base + i]) {
          fail("cell data byte", f.data[base + i], got);
          break;
        }
      }
      rd.cells_read++;
      last_progress = cycle;
      if (fl.walk->hammer) continue;
      fl.walk->waiting = false;
      fl.walk->index++;
      if (fl.walk->index < f.cells) {
        unsigned next = *p.rsp_next;
        if (f.cell[fl.walk->index] >= 0) {
          expect("next cell", f.cell[fl.walk->index], next);
        } else {
          own_cell(fl.walk->f, fl.walk->index, next);
        }
      } else {
        // Walk done
        FramePtr fp = fl.walk->f;
        for (size_t i = 0; i < rd.walks.size(); i++)
          if (rd.walks[i] == fl.walk) rd.walks.erase(rd.walks.begin() + i);
        if (c == 0) {
          fp->scanned = true;
        } else if (c == 3) {
          fp->mirror_done = true;
          maybe_release(fp);
        } else {
          fp->owner_done = true;
          maybe_release(fp);
        }
      }
    }

    // Hand frames to readers: the scanner takes started frames in order, the
    // others take scanned frames
    if (readers[0].walks.size() < readers[0].max_walks && !scan_queue.empty()) {
      auto w = std::make_shared<Walk>();
      w->f = scan_queue.front();
      scan_queue.pop_front();
      readers[0].walks.push_back(w);
    }
    for (auto &f : live) {
      if (!f->scanned || f->owner == 0) continue;
      // owner 1 or 2 reads once; mark by switching the owner's walk flag
      Reader &own = readers[f->owner];
      if (!f->owner_done && own.walks.size() < own.max_walks) {
        bool taken = false;
        for (auto &w : own.walks) taken = taken || w->f == f;
        if (!taken) {
          auto w = std::make_shared<Walk>();
          w->f = f;
          own.walks.push_back(w);
        }
      }
      Reader &mir = readers[3];
      if (f->mirror && !f->mirror_done && mir.walks.size() < mir.max_walks) {
        bool taken = false;
        for (auto &w : mir.walks) taken = taken || w->f == f;
        if (!taken) {
          auto w = std::make_shared<Walk>();
          w->f = f;
          mir.walks.push_back(w);
        }
      }
    }
    // A walk already finished must not restart: owner_done and mirror_done
    // are set when it ends, and the loop above skips those frames.

    // Releases taken
    for (int i = 0; i < 2; i++) {
      if (!rel[i]) continue;
      FramePtr f = releases[i].queue.front();
      releases[i].queue.pop_front();
      releases[i].on = false;
      release_frame(f);
      last_progress = cycle;
    }

    // Watchdog
    bool pending = !live.empty() || writer.offer;
    if (!filling && pending && cycle - last_progress > kStallLimit) {
      std::printf("ERROR cycle %llu: watchdog, no progress for %llu cycles (%zu frames live)\n",
                  (unsigned long long)cycle, (unsigned long long)kStallLimit, live.size());
      errors++;
      break;
    }
    if (errors > 30) break;
  }

  expect("re-injection events", reinj_expected, reinj_seen);
  expect("reservation wait events", wait_expected, wait_seen);
  std::printf("pbf CELLS=%d: %llu cycles of reservations waiting since the last reset\n", CELLS,
              (unsigned long long)wait_expected);
  double burst_rate = burst_started > 1 ? (double)(burst_last_beat - burst_first_beat) / (burst_started - 1) : 0;
  std::printf("pbf CELLS=%d: %llu cycles, %llu frames released, cells read %llu/%llu/%llu/%llu\n", CELLS,
              (unsigned long long)cycle, (unsigned long long)frames_done, (unsigned long long)readers[0].cells_read,
              (unsigned long long)readers[1].cells_read, (unsigned long long)readers[2].cells_read,
              (unsigned long long)readers[3].cells_read);
  std::printf("pbf CELLS=%d: longest read wait %u cycles\n", CELLS, wait_worst);
  std::printf("pbf CELLS=%d: line-rate burst %.2f cycles a frame (target %.2f)\n", CELLS, burst_rate,
              kLineRateCycles);
  if (CELLS >= 256 && (burst_rate <= 0 || burst_rate > kLineRateCycles)) fail("burst below line rate (cycles x100)", 269, burst_rate * 100);
  top->final();
  if (errors) {
    std::printf("FAIL test-pbf (%u errors)\n", errors);
    return 1;
  }
  std::printf("PASS test-pbf\n");
  return 0;
}
