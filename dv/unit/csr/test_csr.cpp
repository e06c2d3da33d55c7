// mw_csr unit test: register map, table-write pulses, counters and time base
//
// The expected register behaviour is written here from the register map in
// the interface document: implemented bits, reset values, access kinds and
// pulses. Counters are compared with a count of the events we drive, kept as
// an interval so a counter clear in flight is judged fairly.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vmw_csr.h"
#include "Vmw_csr___024root.h"
#include "verilated.h"

namespace {

constexpr int kCounters = 128;
constexpr int kBuilt = 104;
constexpr uint32_t kCounterEnd = 0x1000 + 8 * kCounters;
constexpr uint64_t kOpTimeout = 400;
constexpr int kHistory = 4;

enum Kind { kRw, kRoConst, kRoInput, kWo, kRw1c };

struct Reg {
  uint32_t mask;
  uint32_t reset;
  Kind kind;
};

std::mt19937 rng(0x435352u);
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

// Register map of the interface document
std::map<uint32_t, Reg> make_map() {
  std::map<uint32_t, Reg> m;
  m[0x000] = {0xFFFFFFFFu, 0x4D570001u, kRoConst};
  m[0x004] = {0x7u, 0, kRoInput};
  m[0x008] = {0, 0, kWo};
  m[0x00C] = {0xFFu, 0, kRoInput};
  m[0x010] = {0x1u, 0, kRw};
  m[0x014] = {0xFFFFu, 0, kRw};
  m[0x018] = {0xFFFFu, 0, kRw};
  m[0x01C] = {0xFFFFu, 0, kRw};
  m[0x020] = {0xFFFFu, 0, kRw};
  m[0x024] = {0xFFFFu, 0, kRw};
  m[0x028] = {0xFFFFu, 40000, kRw};
  for (uint32_t a = 0x040; a <= 0x064; a += 8) {
    m[a] = {0xFFFFFFFFu, 0, kRw};
    m[a + 4] = {0xFFu, 0, kRw};
  }
  m[0x068] = {0x1Fu, 0, kRw};
  m[0x06C] = {0, 0, kWo};
  m[0x080] = {0xFFFFFFFFu, 0, kRw};
  m[0x084] = {0xFFFFFFFFu, 0, kRw};
  m[0x088] = {0x1Fu, 0, kRw};
  m[0x08C] = {0xFFFFu, 0, kRoInput};
  m[0x090] = {0xFFFFu, 0, kRw};
  m[0x094] = {0xFFFFu, 0, kRw};
  m[0x098] = {0xFFFFu, 0, kRw};
  m[0x09C] = {0x7u, 0, kRw1c};
  m[0x0A0] = {0x7u, 0, kRw};
  m[0x0C0] = {0xFFFFFFFFu, 0, kRw};
  m[0x0C4] = {0xFFFFFFFFu, 0, kRw};
  m[0x0C8] = {0x1Fu, 0, kRw};
  m[0x0CC] = {0xFFFFu, 0, kRoInput};
  m[0x0D0] = {0xFFFFu, 0, kRw};
  m[0x100] = {0x13Fu, 0, kRw};
  m[0x104] = {0xFFFFFFu, 0, kRw};
  m[0x108] = {0, 0, kWo};
  for (uint32_t a = 0x140; a <= 0x17C; a += 4) m[a] = {0xFFFFFFFFu, 0, kRw};
  return m;
}

const std::map<uint32_t, Reg> kMap = make_map();

struct WriteOp {
  uint32_t addr;
  uint32_t data;
  uint8_t strb;
  int aw_delay;
  int w_delay;
  bool aw_done = false;
  bool w_done = false;
  bool accepted = false;
  uint64_t start = 0;
};

struct ReadOp {
  uint32_t addr;
  int ar_delay;
  bool ar_done = false;
  uint64_t start = 0;
  // Expected values at AR acceptance and at the response
  uint32_t before = 0;
  bool counter = false;
  bool low = false;
  int index = 0;
  uint64_t lower = 0;
};

// A frame stamped by the bench acting as mw_prs, finished after a delay
struct Frame {
  unsigned epoch;
  uint64_t done_at;
  bool held;
};

struct Pulse {
  uint32_t id, bank, addr;
  uint32_t data[16];
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vmw_csr> top;

  // Model state
  std::map<uint32_t, uint32_t> regs;
  uint64_t count_lo[kCounters];
  uint64_t count_hi[kCounters];
  uint64_t history_lo[kHistory][kCounters];
  std::deque<Pulse> tbl_expected;
  unsigned flow_start_expected = 0;
  std::deque<uint32_t> ack_expected;

  // Epoch model: swaps accepted and refused, frames in flight per epoch
  unsigned epoch = 0;
  bool swap_pending = false;
  unsigned old_epoch = 0;
  uint64_t old_last_done = 0;
  bool swap_irq = false;
  // The drain interrupt as mw_hif's pin flop shows it, one edge after swap_irq_next
  bool swap_pin = false;
  // IRQ_ENABLE in this cycle, and a write of it with the cycle in which it completes
  unsigned enable_reg = 0, enable_new = 0;
  uint64_t enable_fire = UINT64_MAX;
  uint64_t drain_due = 0;
  unsigned swaps_expected = 0, refusals_expected = 0;
  unsigned swaps_seen = 0, refusals_seen = 0, drains_seen = 0;
  bool stamping = false;
  bool force_long = false;
  int stamp_percent = 20;
  int delay_max = 200;
  unsigned epoch_last_cycle = 0;
  std::vector<Frame> frames;

  // Inputs that software reads back
  bool init_done = false;
  uint16_t alert_prod = 0, mirror_prod = 0;
  uint8_t irq_status = 0;

  // Drivers
  std::deque<WriteOp> writes;
  std::deque<ReadOp> reads;
  bool write_wait_b = false;
  bool clear_in_flight = false;
  int evt_percent = 30;
  bool events_on = true;
  int b_ready_percent = 70;
  int r_ready_percent = 70;

  // The first half of a pair, for checking the 64-bit value at the second
  bool pair_open = false;
  int pair_index = 0;
  bool pair_high = false;
  uint32_t pair_word = 0;
  uint64_t pair_lower = 0, pair_upper = 0;
  unsigned pairs_checked = 0;

  // Time base observations
  uint64_t reset_end = 0;
  uint64_t last_tick_cycle = 0;
  uint16_t last_tick = 0;
  uint32_t tick_div_since = 0;
  uint64_t tick_div_changed = 0;
  unsigned ticks_checked = 0;

  Bench() : ctx(new VerilatedContext), top(new Vmw_csr(ctx.get())) {}

  uint32_t reg_value(uint32_t addr) const {
    auto it = kMap.find(addr);
    if (it == kMap.end()) return 0;
    switch (it->second.kind) {
      case kRw:
        return regs.at(addr);
      case kRoConst:
        return it->second.reset;
      case kRoInput:
        if (addr == 0x004) return (init_done ? 1u : 0u) | (swap_pending ? 2u : 0u) | ((epoch & 1u) << 2);
        if (addr == 0x00C) return epoch;
        if (addr == 0x08C) return alert_prod;
        return mirror_prod;
      case kRw1c:
        return irq_status | (swap_irq ? 4u : 0u);
      case kWo:
        return 0;
    }
    return 0;
  }

  static bool is_input(uint32_t addr) {
    auto it = kMap.find(addr);
    return it != kMap.end() && (it->second.kind == kRoInput || it->second.kind == kRw1c);
  }

  static bool is_clear(const WriteOp &op) { return op.addr == 0x008 && (op.strb & 1u) && (op.data & 2u); }

  void model_reset() {
    regs.clear();
    for (auto &e : kMap) {
      if (e.second.kind == kRw) regs[e.first] = e.second.reset;
    }
    for (int i = 0; i < kCounters; i++) {
      count_lo[i] = count_hi[i] = 0;
      for (int h = 0; h < kHistory; h++) history_lo[h][i] = 0;
    }
    tbl_expected.clear();
    flow_start_expected = 0;
    ack_expected.clear();
    writes.clear();
    reads.clear();
    write_wait_b = false;
    clear_in_flight = false;
    pair_open = false;
    tick_div_since = 40000;
    epoch = 0;
    swap_pending = false;
    swap_irq = false;
    swap_pin = false;
    enable_reg = 0;
    enable_fire = UINT64_MAX;
    drain_due = 0;
    epoch_last_cycle = 0;
    frames.clear();
  }

  unsigned in_flight(unsigned e) const {
    unsigned n = 0;
    for (auto &f : frames) n += (f.epoch == e);
    return n;
  }

  void apply_write(const WriteOp &op) {
    auto it = kMap.find(op.addr);
    if (it == kMap.end()) return;
    const Reg &r = it->second;
    if (r.kind == kRw) {
      uint32_t bytes = 0;
      for (int b = 0; b < 4; b++) {
        if (op.strb & (1u << b)) bytes |= 0xFFu << (8 * b);
      }
      uint32_t old = regs[op.addr];
      regs[op.addr] = ((old & ~bytes) | (op.data & bytes)) & r.mask;
      if (op.addr == 0x028 && regs[op.addr] != old) {
        tick_div_since = regs[op.addr];
        tick_div_changed = cycle;
      }
      if (op.addr == 0x0A0) {
        // A write completes in the cycle after both its address and data are held
        enable_new = regs[0x0A0];
        enable_fire = cycle + 1;
      }
      return;
    }
    if (!(op.strb & 1u)) return;
    if (op.addr == 0x108 && (op.data & 1u)) {
      Pulse p;
      uint32_t sel = regs[0x100];
      p.id = sel & 0x3Fu;
      p.bank = (sel >> 8) & 1u;
      p.addr = regs[0x104];
      for (int i = 0; i < 16; i++) p.data[i] = regs[0x140 + 4 * i];
      tbl_expected.push_back(p);
    }
    if (op.addr == 0x06C && (op.data & 1u)) flow_start_expected++;
    if (op.addr == 0x09C && (op.data & 3u)) ack_expected.push_back(op.data & 3u);
    if (op.addr == 0x09C && (op.data & 4u)) swap_irq = false;
    if (op.addr == 0x008 && (op.data & 1u)) {
      // The bench only asks for a swap when the outcome is certain
      if (swap_pending) {
        refusals_expected++;
      } else {
        swaps_expected++;
        old_epoch = epoch;
        epoch = (epoch + 1) & 0xFFu;
        swap_pending = true;
        drain_due = 0;
      }
    }
    if (op.addr == 0x008 && (op.data & 2u)) {
      // Clear point lies between acceptance and the response
      for (int i = 0; i < kCounters; i++) count_hi[i] = 0;
      clear_in_flight = true;
    }
  }

  void reset(int cycles) {
    top->rst_n = 0;
    top->s_axil_awvalid = 0;
    top->s_axil_wvalid = 0;
    top->s_axil_arvalid = 0;
    top->s_axil_bready = 0;
    top->s_axil_rready = 0;
    for (int w = 0; w < 4; w++) top->evt[w] = 0;
    top->stamp = 0;
    top->done_valid = 0;
    top->held_done_valid = 0;
    top->sent_valid = 0;
    top->sent_epoch = 0;
    top->lost_valid = 0;
    top->lost_epoch = 0;
    for (int i = 0; i < cycles; i++) {
      top->clk = 0;
      top->eval();
      if (top->s_axil_awready || top->s_axil_wready || top->s_axil_arready || top->s_axil_bvalid ||
          top->s_axil_rvalid || top->tbl_valid || top->swap_irq_next || top->csr_evt) {
        fail("ready or valid in reset", 0, 1);
      }
      top->clk = 1;
      top->eval();
      cycle++;
    }
    model_reset();
    top->rst_n = 1;
    reset_end = cycle;
    last_tick = 0;
    last_tick_cycle = cycle;
    tick_div_changed = cycle;
  }

  void queue_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, bool quick = false, bool swap = false) {
    WriteOp op;
    // Swaps only where the test means them
    if (addr == 0x008 && !swap) data &= ~1u;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op.aw_delay = quick ? 0 : (chance(30) ? 0 : pick(6));
    op.w_delay = quick ? 0 : (chance(30) ? 0 : pick(6));
    writes.push_back(op);
  }

  void queue_read(uint32_t addr, bool quick = false) {
    ReadOp op;
    op.addr = addr;
    op.ar_delay = quick ? 0 : (chance(40) ? 0 : pick(5));
    reads.push_back(op);
  }

  bool idle() const { return writes.empty() && reads.empty(); }

  void check_read(ReadOp &op, uint32_t seen) {
    if (op.counter) {
      int idx = op.index;
      uint64_t upper = count_hi[idx];
      bool high = !op.low;
      if (idx >= kBuilt) {
        expect(high ? "reserved counter high" : "reserved counter low", 0, seen);
        pair_open = false;
        return;
      }
      if (pair_open && pair_index == idx && pair_high != high) {
        // The other half of the same sample
        uint64_t value = high ? ((uint64_t)seen << 32) | pair_word : ((uint64_t)pair_word << 32) | seen;
        checks++;
        pairs_checked++;
        if (value < pair_lower || value > pair_upper) {
          fail("64-bit counter pair outside window", pair_lower, value);
          std::printf("  counter %d %s first, window 0x%llx..0x%llx\n", idx, pair_high ? "high" : "low",
                      (unsigned long long)pair_lower, (unsigned long long)pair_upper);
        }
        pair_open = false;
        return;
      }
      pair_open = true;
      pair_index = idx;
      pair_high = high;
      pair_word = seen;
      pair_lower = op.lower;
      pair_upper = upper;
      checks++;
      if (high) {
        // One half alone: its own range of the window
        if (seen < (uint32_t)(op.lower >> 32) || seen > (uint32_t)(upper >> 32) || upper < op.lower) {
          fail("counter high word outside window", op.lower >> 32, seen);
        }
      } else {
        uint64_t span = upper - op.lower;
        uint32_t offset = seen - (uint32_t)op.lower;
        if (upper < op.lower || offset > span) {
          fail("counter low word outside window", op.lower, seen);
          std::printf("  counter %d window 0x%llx..0x%llx\n", idx, (unsigned long long)op.lower,
                      (unsigned long long)upper);
        }
      }
      return;
    }
    uint32_t now = reg_value(op.addr);
    checks++;
    if (seen != op.before && seen != now) {
      fail("register read", now, seen);
      std::printf("  offset 0x%03x value at AR 0x%x\n", op.addr, op.before);
    }
  }

  void check_outputs() {
    auto base40 = [&](uint32_t lo) { return ((uint64_t)(regs[lo + 4] & 0xFF) << 32) | regs[lo]; };
    auto base64 = [&](uint32_t lo) { return ((uint64_t)regs[lo + 4] << 32) | regs[lo]; };
    expect("parse_action", regs[0x010], top->parse_action);
    expect("fail_mode", regs[0x014], top->fail_mode);
    expect("hold_timeout", regs[0x018], top->hold_timeout);
    expect("idle_timeout", regs[0x01C], top->idle_timeout);
    expect("close_timeout", regs[0x020], top->close_timeout);
    expect("aging_rate", regs[0x024], top->aging_rate);
    expect("dir_base", base40(0x040), top->dir_base);
    expect("ctx_base", base40(0x048), top->ctx_base);
    expect("set_base", base40(0x050), top->set_base);
    expect("held_base", base40(0x058), top->held_base);
    expect("stash_base", base40(0x060), top->stash_base);
    expect("buckets_log2", regs[0x068], top->buckets_log2);
    expect("alert_base", base64(0x080), top->alert_base);
    expect("alert_size_log2", regs[0x088], top->alert_size_log2);
    expect("alert_cons", regs[0x090], top->alert_cons);
    expect("irq_count", regs[0x094], top->irq_count);
    expect("irq_timer", regs[0x098], top->irq_timer);
    expect("mirror_base", base64(0x0C0), top->mirror_base);
    expect("mirror_size_log2", regs[0x0C8], top->mirror_size_log2);
    expect("mirror_post", regs[0x0D0], top->mirror_post);
    expect("epoch", epoch, top->epoch);
    expect("irq_enable bit 2 kept", (regs[0x0A0] >> 2) & 1u,
           top->rootp->mw_csr__DOT__csr_irq_enable_q >> 2);
  }

  // One clock cycle: drive, settle, observe handshakes, then the edge
  void step() {
    // Inputs that software reads back change now and then
    // Inputs hold still while a read of one of them is in flight
    bool input_read = !reads.empty() && is_input(reads.front().addr);
    if (!input_read) {
      if (chance(2)) init_done = !init_done;
      if (chance(3)) alert_prod = rng();
      if (chance(3)) mirror_prod = rng();
      if (chance(3)) irq_status = rng() & 3u;
    }
    top->init_done = init_done;
    top->alert_prod = alert_prod;
    top->mirror_prod = mirror_prod;
    top->irq_status = irq_status;

    // Events, the reserved bits too
    uint32_t evt[kCounters / 32] = {0, 0, 0, 0};
    if (events_on) {
      for (int i = 0; i < kCounters; i++) {
        if (chance(evt_percent)) evt[i / 32] |= 1u << (i % 32);
      }
    }
    for (int w = 0; w < kCounters / 32; w++) top->evt[w] = evt[w];

    // Frames: the bench stamps like mw_prs, with the epoch it saw last cycle,
    // and finishes them through done and held_done after a random delay
    top->stamp = 0;
    if (force_long || (stamping && chance(stamp_percent))) {
      top->stamp = 1;
      uint64_t delay = force_long ? 400 : 1 + pick(delay_max);
      frames.push_back({epoch_last_cycle, cycle + delay, chance(30)});
      force_long = false;
    }
    top->done_valid = 0;
    top->held_done_valid = 0;
    for (size_t k = 0; k < frames.size(); k++) {
      Frame &f = frames[k];
      if (f.done_at > cycle) continue;
      bool held = f.held;
      if (held ? top->held_done_valid : top->done_valid) continue;
      if (held) {
        top->held_done_valid = 1;
        top->held_done_epoch = f.epoch;
      } else {
        top->done_valid = 1;
        top->done_epoch = f.epoch;
      }
      if (swap_pending && f.epoch == old_epoch) old_last_done = cycle;
      frames.erase(frames.begin() + k);
      k--;
    }
    if (swap_pending && drain_due == 0 && epoch_last_cycle == epoch && in_flight(old_epoch) == 0) {
      // Drained once the last old frame is done, and no earlier than the
      // cycle after the flip
      drain_due = cycle;
    }

    // Write channel
    WriteOp *w = writes.empty() ? nullptr : &writes.front();
    top->s_axil_awvalid = 0;
    top->s_axil_wvalid = 0;
    bool read_open = !reads.empty() && reads.front().ar_done;
    if (w && !write_wait_b && !(is_clear(*w) && read_open && !w->aw_done && !w->w_done)) {
      if (w->start == 0) w->start = cycle;
      if (!w->aw_done && w->aw_delay-- <= 0) {
        top->s_axil_awvalid = 1;
        top->s_axil_awaddr = w->addr;
      }
      if (!w->w_done && w->w_delay-- <= 0) {
        top->s_axil_wvalid = 1;
        top->s_axil_wdata = w->data;
        top->s_axil_wstrb = w->strb;
      }
    }
    top->s_axil_bready = chance(b_ready_percent);

    // Read channel, held back while a counter clear is in flight
    ReadOp *r = reads.empty() ? nullptr : &reads.front();
    top->s_axil_arvalid = 0;
    bool clear_waiting = clear_in_flight || (w && !write_wait_b && is_clear(*w));
    if (r && !(clear_waiting && !r->ar_done)) {
      if (r->start == 0) r->start = cycle;
      if (!r->ar_done && r->ar_delay-- <= 0) {
        top->s_axil_arvalid = 1;
        top->s_axil_araddr = r->addr;
      }
    }
    top->s_axil_rready = chance(r_ready_percent);

    top->clk = 0;
    top->eval();

    // Swap events and the drain interrupt
    if (top->csr_evt & 1u) swaps_seen++;
    if (top->csr_evt & 2u) refusals_seen++;
    if (swap_pending && (regs[0x0A0] & 4u)) {
      bool old_left = in_flight(old_epoch) == 0;
      if (swap_pin && !old_left) fail("drain interrupt with old frames in flight", in_flight(old_epoch), 1);
      if (swap_pin) {
        swap_pending = false;
        swap_irq = true;
        drains_seen++;
      } else if (drain_due && cycle > drain_due + 6) {
        fail("drain interrupt late", drain_due, cycle);
        swap_pending = false;
        swap_irq = true;
      }
    }

    // Pulses seen this cycle
    if (top->tbl_valid) {
      if (tbl_expected.empty()) {
        fail("unexpected table write", 0, 1);
      } else {
        Pulse p = tbl_expected.front();
        tbl_expected.pop_front();
        expect("tbl_id", p.id, top->tbl_id);
        expect("tbl_bank", p.bank, top->tbl_bank);
        expect("tbl_addr", p.addr, top->tbl_addr);
        for (int i = 0; i < 16; i++) expect("tbl_data word", p.data[i], top->tbl_data[i]);
      }
    }
    if (top->flow_start) {
      if (flow_start_expected == 0) fail("unexpected flow_start", 0, 1);
      else flow_start_expected--;
    }
    if (top->irq_ack) {
      if (ack_expected.empty()) {
        fail("unexpected irq_ack", 0, top->irq_ack);
      } else {
        expect("irq_ack bits", ack_expected.front(), top->irq_ack);
        ack_expected.pop_front();
      }
    }

    // Read handshakes
    if (r && !r->ar_done && top->s_axil_arvalid && top->s_axil_arready) {
      r->ar_done = true;
      r->counter = r->addr >= 0x1000 && r->addr < kCounterEnd;
      if (r->counter) {
        r->index = (r->addr - 0x1000) >> 3;
        r->low = !(r->addr & 4u);
        // Two cycles of slack below the count at acceptance
        r->lower = history_lo[kHistory - 2][r->index];
      } else {
        r->before = reg_value(r->addr);
      }
    } else if (r && r->ar_done && top->s_axil_rvalid && top->s_axil_rready) {
      expect("rresp", 0, top->s_axil_rresp);
      check_read(*r, top->s_axil_rdata);
      reads.pop_front();
    } else if (!r && top->s_axil_rvalid) {
      fail("R without a read", 0, 1);
    }
    if (r && r->start && cycle > r->start + kOpTimeout) {
      fail("read timed out", r->addr, cycle - r->start);
      reads.pop_front();
    }

    // Write handshakes
    if (w && !write_wait_b) {
      if (top->s_axil_awvalid && top->s_axil_awready) w->aw_done = true;
      if (top->s_axil_wvalid && top->s_axil_wready) w->w_done = true;
      if (w->aw_done && w->w_done) {
        apply_write(*w);
        write_wait_b = true;
      }
    } else if (w && write_wait_b && top->s_axil_bvalid && top->s_axil_bready) {
      expect("bresp", 0, top->s_axil_bresp);
      if (w->addr == 0x108 && (w->strb & 1u) && (w->data & 1u) && !tbl_expected.empty()) {
        fail("table write not done before the response", 0, 1);
      }
      if (clear_in_flight && is_clear(*w)) {
        for (int i = 0; i < kCounters; i++) {
          count_lo[i] = 0;
          for (int h = 0; h < kHistory; h++) history_lo[h][i] = 0;
        }
        clear_in_flight = false;
      }
      writes.pop_front();
      write_wait_b = false;
      check_outputs();
    } else if (!w && top->s_axil_bvalid) {
      fail("B without a write", 0, 1);
    }
    if (w && w->start && cycle > w->start + kOpTimeout) {
      fail("write timed out", w->addr, cycle - w->start);
      writes.pop_front();
      write_wait_b = false;
    }

    // Time base
    uint64_t since = cycle - reset_end;
    if (top->time_now != since && top->time_now + 1 != since) {
      fail("time_now against cycles since reset", since, top->time_now);
    }
    if (top->tick != last_tick) {
      expect("tick step", (uint16_t)(last_tick + 1), top->tick);
      if (tick_div_since == 0 && cycle > tick_div_changed + 4) fail("tick moved with TICK_DIV 0", 0, 1);
      if (tick_div_since != 0 && tick_div_changed + 2 < last_tick_cycle) {
        expect("tick period", tick_div_since, cycle - last_tick_cycle);
        ticks_checked++;
      }
      last_tick = top->tick;
      last_tick_cycle = cycle;
    }

    epoch_last_cycle = top->epoch;

    // IRQ_ENABLE as it will be after this edge, for mw_hif's pin flop
    unsigned enable_next = enable_fire == cycle ? enable_new : enable_reg;
    expect("irq_enable_next", enable_next & 3u, top->irq_enable_next);
    enable_reg = enable_next;
    swap_pin = top->swap_irq_next;

    // Count the events we drove, after the checks of this cycle
    for (int h = 0; h + 1 < kHistory; h++) {
      for (int i = 0; i < kCounters; i++) history_lo[h][i] = history_lo[h + 1][i];
    }
    for (int i = 0; i < kCounters; i++) {
      if (evt[i / 32] & (1u << (i % 32))) {
        count_lo[i]++;
        count_hi[i]++;
      }
      history_lo[kHistory - 1][i] = count_lo[i];
    }

    top->clk = 1;
    top->eval();
    cycle++;
  }

  bool run_until_idle(uint64_t limit) {
    uint64_t end = cycle + limit;
    while (!idle() && cycle < end) step();
    if (!idle()) {
      fail("watchdog: operations left", 0, writes.size() + reads.size());
      return false;
    }
    return true;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) step();
  }

  // Counters are preloaded through the hierarchy, since counting to 2^32 in
  // simulation is out of reach. The model starts from the same values.
  void preload(int index, uint64_t value) {
    top->rootp->mw_csr__DOT__u_count__DOT__count_low[index] = (uint32_t)value;
    top->rootp->mw_csr__DOT__u_count__DOT__count_high[index] = (uint32_t)(value >> 32);
    count_lo[index] = count_hi[index] = value;
    for (int h = 0; h < kHistory; h++) history_lo[h][index] = value;
  }
};

uint32_t random_rw_addr() {
  static std::vector<uint32_t> rw;
  if (rw.empty()) {
    for (auto &e : kMap) {
      if (e.second.kind == kRw) rw.push_back(e.first);
    }
  }
  return rw[pick(rw.size())];
}

uint32_t random_any_addr() {
  unsigned kind = pick(10);
  if (kind < 6) {
    auto it = kMap.begin();
    std::advance(it, pick(kMap.size()));
    return it->first;
  }
  if (kind < 8) return 0x1000 + 4 * pick(2 * kCounters);
  if (kind == 8) return 4 * pick(0x80);
  return kCounterEnd + 4 * pick((0x10000 - kCounterEnd) / 4);
}

uint8_t random_strb() { return chance(60) ? 0xF : (uint8_t)pick(16); }

}  // namespace

int main(int argc, char **argv) {
  Bench b;
  b.ctx->commandArgs(argc, argv);
  b.top->clk = 0;
  b.top->rst_n = 0;
  b.top->eval();

  // Reset values, with a write and a read in the first cycle after reset
  b.reset(5);
  b.queue_write(0x014, 0x0000A5A5u, 0xF, true);
  b.queue_read(0x028, true);
  b.queue_read(0x000, true);
  b.run_until_idle(200);
  for (auto &e : kMap) b.queue_read(e.first);
  b.run_until_idle(4000);
  b.check_outputs();

  // Every register written and read back, full and partial strobes
  b.events_on = false;
  for (int round = 0; round < 6; round++) {
    for (auto &e : kMap) {
      if (e.first == 0x008) continue;
      b.queue_write(e.first, rng(), round < 2 ? 0xF : random_strb());
      b.queue_read(e.first);
    }
    b.run_until_idle(20000);
  }
  b.check_outputs();

  // Table writes: select, address and data changed between commands
  for (int n = 0; n < 60; n++) {
    b.queue_write(0x100, rng(), random_strb());
    b.queue_write(0x104, rng(), random_strb());
    for (int k = pick(4); k > 0; k--) b.queue_write(0x140 + 4 * pick(16), rng(), random_strb());
    b.queue_write(0x108, chance(80) ? 1u : (rng() & ~1u), chance(90) ? 0xF : random_strb());
    if (chance(30)) b.queue_write(0x108, 1u);
  }
  b.run_until_idle(60000);

  // Pulses: flow start, interrupt acknowledge, swap ignored
  for (int n = 0; n < 40; n++) {
    b.queue_write(0x06C, rng() & 3u, random_strb());
    b.queue_write(0x09C, rng(), random_strb());
    b.queue_write(0x008, rng() & 2u ? 0u : 4u, 0xF);
    b.queue_read(0x004);
    b.queue_read(0x00C);
    b.queue_read(0x008);
  }
  b.run_until_idle(40000);

  // Time base: short tick periods, then stopped, then the reset value
  b.events_on = true;
  for (uint32_t div : {1u, 2u, 7u, 13u, 0u, 5u}) {
    b.queue_write(0x028, div);
    b.run_until_idle(200);
    b.run(200);
  }
  b.queue_write(0x028, 40000u);
  b.run_until_idle(200);
  b.run(85000);
  if (b.ticks_checked < 50) fail("too few tick periods checked", 50, b.ticks_checked);

  // Counters: preloaded near the 2^32 carry, read in low and high pairs while
  // events run, so a torn pair would be off by 2^32
  for (int round = 0; round < 8; round++) {
    b.run_until_idle(1000);
    b.events_on = false;
    b.run(3);
    for (int i = 0; i < kBuilt; i++) {
      uint64_t v = ((uint64_t)pick(0x10000) << 32) | (0xFFFFFFFFu - pick(60));
      b.preload(i, v);
    }
    b.events_on = true;
    b.evt_percent = 10 + 20 * (round % 4);
    for (int n = 0; n < 300; n++) {
      int idx = pick(kCounters);
      uint32_t first = chance(50) ? 4 : 0;
      b.queue_read(0x1000 + 8 * idx + first);
      if (chance(10)) b.queue_read(random_any_addr());
      if (chance(85)) b.queue_read(0x1000 + 8 * idx + (4 - first));
    }
    b.run_until_idle(60000);
  }

  // Clears while events run, then quiet and exact
  for (int round = 0; round < 6; round++) {
    b.queue_write(0x008, 2u);
    for (int n = 0; n < 40; n++) {
      int idx = pick(kCounters);
      b.queue_read(0x1000 + 8 * idx);
      b.queue_read(0x1000 + 8 * idx + 4);
    }
    b.run_until_idle(20000);
  }
  b.events_on = false;
  b.run(10);
  for (int i = 0; i < kCounters; i++) {
    b.queue_read(0x1000 + 8 * i);
    b.queue_read(0x1000 + 8 * i + 4);
  }
  b.run_until_idle(20000);
  b.events_on = true;

  // Epoch swaps with frames in flight: the flip, the pending bit, the drain
  // interrupt, second swaps refused while one drains, and resets mid-swap
  b.run_until_idle(1000);
  b.queue_write(0x0A0, 0x4u);
  b.run_until_idle(200);
  b.stamping = true;
  unsigned swaps_done = 0, refusals_done = 0;
  for (int round = 0; round < 60; round++) {
    b.stamp_percent = round % 5 == 0 ? 0 : 5 + pick(60);
    b.delay_max = round % 3 == 0 ? 500 : 30;
    b.run(20 + pick(80));
    uint64_t wait_end = cycle + 5000;
    while (b.swap_pending && cycle < wait_end) b.step();
    if (b.swap_pending) fail("swap never drained", 0, 1);
    b.queue_write(0x09C, 0x4u);
    b.queue_read(0x09C);
    b.run_until_idle(200);
    bool hold_old = chance(60);
    if (hold_old) {
      b.force_long = true;
      b.step();
    }
    b.queue_write(0x008, 1u, 0xF, false, true);
    b.queue_read(0x004);
    b.queue_read(0x00C);
    swaps_done++;
    if (hold_old) {
      for (int k = 1 + pick(3); k > 0; k--) {
        b.queue_write(0x008, 1u, 0xF, false, true);
        b.queue_read(0x004);
        refusals_done++;
      }
    }
    b.run_until_idle(300);
    if (round % 10 == 9) {
      // Reset with the swap still draining, then a swap in the first cycle
      b.run(pick(30));
      b.reset(1 + pick(3));
      b.queue_write(0x008, 1u, 0xF, true, true);
      b.queue_read(0x00C, true);
      b.queue_write(0x0A0, 0x4u);
      swaps_done++;
      b.run_until_idle(300);
    }
  }
  b.stamping = false;
  b.run(800);
  b.run_until_idle(200);
  if (b.swap_pending) fail("last swap never drained", 0, 1);
  expect("swaps accepted (events)", b.swaps_expected, b.swaps_seen);
  expect("swaps refused (events)", b.refusals_expected, b.refusals_seen);
  if (b.swaps_expected < swaps_done || b.refusals_expected < refusals_done / 2) {
    fail("too few swaps or refusals exercised", swaps_done, b.swaps_expected);
  }
  if (b.drains_seen < 50) fail("too few drains seen", 50, b.drains_seen);
  b.queue_write(0x09C, 0x4u);
  b.queue_write(0x0A0, 0x0u);
  b.run_until_idle(200);

  // Random traffic with resets in mid-traffic and accesses right after them
  for (int round = 0; round < 12; round++) {
    for (int n = 0; n < 150; n++) {
      unsigned kind = pick(10);
      if (kind < 4) {
        b.queue_write(random_rw_addr(), rng(), random_strb());
      } else if (kind < 5) {
        b.queue_write(random_any_addr(), rng(), random_strb());
      } else if (kind < 8) {
        b.queue_read(random_any_addr());
      } else {
        int idx = pick(kCounters);
        b.queue_read(0x1000 + 8 * idx);
        b.queue_read(0x1000 + 8 * idx + 4);
      }
    }
    b.b_ready_percent = 30 + pick(70);
    b.r_ready_percent = 30 + pick(70);
    if (round % 3 == 2) {
      b.run(50 + pick(200));
      b.reset(1 + pick(4));
      b.queue_read(0x1000 + 8 * pick(kBuilt), true);
      b.queue_write(random_rw_addr(), rng(), 0xF, true);
      b.queue_read(0x028, true);
    }
    b.run_until_idle(100000);
    b.check_outputs();
  }

  std::printf("%s test-csr: %u checks, %u counter pairs, %u tick periods, %u swaps, %u refused, %u drains, "
              "%u errors, %llu cycles\n",
              errors ? "FAIL" : "PASS", checks, b.pairs_checked, b.ticks_checked, b.swaps_seen, b.refusals_seen,
              b.drains_seen,
              errors, (unsigned long long)cycle);
  b.top->final();
  return errors ? 1 : 0;
}
