// mw_hif unit test: alert records into a host ring through an AXI4 host memory
//
// The host memory model takes AW and W with random backpressure, answers B in
// order after a random latency, sometimes with SLVERR, and stores the data
// when it sends an OKAY. A software model consumes records from the ring and
// moves ALERT_CONS. Every record sent in must be written to the next slot or
// dropped, and a drop is legal only when the ring was full. The interrupt
// status and the irq pin are checked cycle by cycle against the moderation rule.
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

#ifndef WRITES_MAX
#define WRITES_MAX 256
#endif

namespace {

constexpr int kRecordWords = 16;
constexpr int kBeatWords = 8;
constexpr uint64_t kStallLimit = 5000;

std::mt19937 rng(0x484946u);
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

struct Record {
  uint32_t word[kRecordWords];
  uint16_t cons_at_accept;
  bool operator==(const Record &o) const { return std::memcmp(word, o.word, sizeof(word)) == 0; }
};

struct Burst {
  uint64_t addr;
  Record data;
  uint64_t ready;
  bool error;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vmw_hif> top;

  // Source of records
  std::deque<Record> to_send;
  std::deque<Record> sent;
  uint32_t serial = 0;
  int source_percent = 60;

  // Host memory
  std::deque<uint64_t> aw_queue;
  std::deque<Record> w_queue;
  std::deque<Burst> b_queue;
  Record w_current;
  int w_beat = 0;
  std::map<uint64_t, Record> memory;
  int aw_percent = 70, w_percent = 70, b_error_percent = 0;
  unsigned b_latency = 20;
  bool b_ready_now = false;

  // Ring model
  uint64_t base = 0;
  unsigned size_log2 = 4;
  uint16_t cons = 0;
  uint32_t issued = 0;
  uint32_t b_count = 0;
  uint32_t drops = 0;
  std::vector<Record> written;
  std::vector<bool> written_error;
  uint64_t evt_written = 0, evt_dropped = 0;
  uint64_t total_written = 0, total_dropped = 0;
  uint64_t last_progress = 0;

  // Interrupt model. The bench stands in for mw_csr: irq_enable is IRQ_ENABLE as
  // software writes it, applied at the next edge, and swap_next is the enabled
  // drain interrupt of the next cycle.
  unsigned irq_count = 1, irq_timer = 0;
  unsigned irq_enable = 1;
  unsigned enable_now = 0;
  bool swap_next = false, swap_now = false;
  int swap_percent = 0;
  bool drop_enable_at_rise = false, ack_at_swap_rise = false;
  unsigned enable_drops = 0, acks_at_swap = 0;
  uint32_t pending = 0;
  uint64_t first_b = 0;
  uint64_t set_at = UINT64_MAX;
  bool ack_now = false;
  unsigned irq_rises = 0;
  bool irq_status_prev = false;

  Bench() : ctx(new VerilatedContext), top(new Vmw_hif(ctx.get())) {}

  unsigned eff_log2() const { return size_log2 > 15 ? 15 : size_log2; }
  uint32_t size() const { return 1u << eff_log2(); }

  void model_reset() {
    total_written += evt_written;
    total_dropped += evt_dropped;
    to_send.clear();
    sent.clear();
    aw_queue.clear();
    w_queue.clear();
    b_queue.clear();
    w_beat = 0;
    cons = 0;
    issued = b_count = drops = 0;
    written.clear();
    written_error.clear();
    evt_written = evt_dropped = 0;
    pending = 0;
    set_at = UINT64_MAX;
    irq_status_prev = false;
    enable_now = 0;
    swap_next = swap_now = false;
    last_progress = cycle;
  }

  void reset(int cycles) {
    top->rst_n = 0;
    top->al_valid = 0;
    top->m_axi_awready = 0;
    top->m_axi_wready = 0;
    top->m_axi_bvalid = 0;
    top->irq_ack = 0;
    top->swap_irq_next = 0;
    for (int i = 0; i < cycles; i++) {
      top->clk = 0;
      top->eval();
      if (top->al_ready || top->m_axi_awvalid || top->m_axi_wvalid || top->m_axi_bready || top->irq) {
        fail("ready or valid in reset", 0, 1);
      }
      top->clk = 1;
      top->eval();
      cycle++;
    }
    model_reset();
    top->rst_n = 1;
  }

  void queue_records(int n) {
    for (int i = 0; i < n; i++) {
      Record r;
      for (int w = 0; w < kRecordWords; w++) r.word[w] = rng();
      r.word[0] = serial++;
      to_send.push_back(r);
    }
  }

  void configure() {
    top->alert_base = base;
    top->alert_size_log2 = size_log2;
    top->alert_cons = cons;
    top->irq_count = irq_count;
    top->irq_timer = irq_timer;
    top->irq_enable_next = irq_enable;
    top->swap_irq_next = swap_next;
  }

  // Whether the model sets IRQ_STATUS bit 0 at the coming edge: the count and
  // the timer are compared every cycle, and a clear wins
  bool status_sets() const {
    if (ack_now || set_at <= cycle || pending == 0) return false;
    if (pending >= std::max(irq_count, 1u)) return true;
    return irq_timer != 0 && cycle >= first_b + 1 + 256ull * irq_timer;
  }

  // A write reaches the host: it must be the next record not dropped
  void host_write(uint64_t addr, const Record &data) {
    bool found = false;
    while (!sent.empty()) {
      Record r = sent.front();
      sent.pop_front();
      if (r == data) {
        found = true;
        break;
      }
      // Skipped record: it was dropped, legal only with the ring full at acceptance or later
      drops++;
      checks++;
      if ((uint16_t)(issued - r.cons_at_accept) < size()) {
        fail("record dropped while the ring had room", size(), (uint16_t)(issued - r.cons_at_accept));
      }
    }
    if (!found) {
      fail("written record not among those sent", 0, data.word[0]);
      return;
    }
    checks++;
    uint64_t expected_addr = (base & ~0x3Full) + 64ull * (issued & (size() - 1));
    expect("record address", expected_addr, addr);
    if ((uint16_t)(issued - cons) >= size()) {
      fail("record written over an unconsumed slot", size(), (uint16_t)(issued - cons));
    }
    written.push_back(data);
    written_error.push_back(false);
    issued++;
    last_progress = cycle;
  }

  // Software reads the records it has not consumed and moves ALERT_CONS
  void consume(bool all) {
    uint16_t prod = top->alert_prod;
    uint16_t avail = prod - cons;
    if (avail > size()) fail("ALERT_PROD more than a ring ahead of ALERT_CONS", size(), avail);
    for (uint16_t i = 0; i < avail; i++) {
      uint32_t k = (uint16_t)(cons + i);
      // k counts modulo 2^16, the model from reset
      uint32_t full_k = k + (written.size() & ~0xFFFFu);
      if (full_k >= written.size()) full_k -= 0x10000;
      if (full_k >= written.size()) {
        fail("ALERT_PROD past the records written", written.size(), full_k);
        break;
      }
      if (written_error[full_k]) continue;
      uint64_t addr = (base & ~0x3Full) + 64ull * (full_k & (size() - 1));
      auto it = memory.find(addr);
      checks++;
      if (it == memory.end() || !(it->second == written[full_k])) {
        fail("host memory slot does not hold the record", written[full_k].word[0],
             it == memory.end() ? 0xdeadull : it->second.word[0]);
      }
    }
    uint16_t take = all ? avail : (avail ? pick(avail + 1) : 0);
    cons = cons + take;
  }

  void step() {
    // Drain interrupt: a random level, held low while a clear of IRQ_ENABLE waits.
    // The two cases where gates between flops could glitch are made on purpose: bit 0
    // cleared as the drain interrupt rises, and IRQ_ENABLE bit 0 cleared as bit 0 rises.
    if (drop_enable_at_rise) {
      swap_next = false;
    } else if (chance(swap_percent)) {
      swap_next = !swap_next;
    }
    bool status_now = set_at <= cycle;
    if (ack_at_swap_rise && status_now && (enable_now & 1u) && !swap_now && !ack_now) {
      swap_next = true;
      ack_now = true;
      ack_at_swap_rise = false;
      acks_at_swap++;
    }
    if (drop_enable_at_rise && !swap_now && (enable_now & 1u) && status_sets()) {
      irq_enable &= ~1u;
      drop_enable_at_rise = false;
      enable_drops++;
    }
    configure();

    // Source
    top->al_valid = 0;
    if (!to_send.empty() && chance(source_percent)) {
      top->al_valid = 1;
      for (int w = 0; w < kRecordWords; w++) top->al_data[w] = to_send.front().word[w];
    }
    top->irq_ack = ack_now ? 1 : 0;

    // Host memory channels
    top->m_axi_awready = chance(aw_percent);
    top->m_axi_wready = chance(w_percent);
    top->m_axi_bvalid = 0;
    if (!b_queue.empty() && b_queue.front().ready <= cycle) {
      top->m_axi_bvalid = 1;
      top->m_axi_bid = 0;
      top->m_axi_bresp = b_queue.front().error ? 2 : 0;
    }
    top->m_axi_rvalid = 0;
    top->m_axi_arready = 1;
    top->pbf_req_ready = 1;
    top->pbf_rsp_valid = 0;
    top->mir_valid = 0;
    top->mirror_base = 0;
    top->mirror_size_log2 = 4;
    top->mirror_post = 0;

    top->clk = 0;
    top->eval();

    // Interrupt against the model, before this cycle's events
    bool status = top->irq_status & 1u;
    bool expected_status = set_at <= cycle;
    expect("irq_status bit 0", expected_status, status);
    expect("irq_status bit 1", 0, (top->irq_status >> 1) & 1u);
    expect("irq", (expected_status && (enable_now & 1u)) || swap_now, top->irq);
    if (status && !irq_status_prev) irq_rises++;
    irq_status_prev = status;
    expect("mirror_prod", 0, top->mirror_prod);
    expect("no cell read without a mirror request", 0, top->pbf_req_valid);
    expect("no descriptor read without a mirror request", 0, top->m_axi_arvalid);

    // Events are one cycle pulses
    if (top->evt & 1u) evt_written++;
    if (top->evt & 2u) evt_dropped++;
    expect("mirror events", 0, (top->evt >> 2) & 15u);

    // Record accepted
    if (top->al_valid && top->al_ready) {
      Record r = to_send.front();
      r.cons_at_accept = cons;
      to_send.pop_front();
      sent.push_back(r);
      last_progress = cycle;
    }

    // AW and W
    if (top->m_axi_awvalid && top->m_axi_awready) {
      expect("awlen", 1, top->m_axi_awlen);
      expect("awsize", 5, top->m_axi_awsize);
      expect("awburst", 1, top->m_axi_awburst);
      expect("awid", 0, top->m_axi_awid);
      aw_queue.push_back(top->m_axi_awaddr);
    }
    if (top->m_axi_wvalid && top->m_axi_wready) {
      expect("wstrb", 0xFFFFFFFFu, top->m_axi_wstrb);
      for (int w = 0; w < kBeatWords; w++) w_current.word[kBeatWords * w_beat + w] = top->m_axi_wdata[w];
      expect("wlast", w_beat == 1, top->m_axi_wlast);
      if (w_beat == 1) {
        w_queue.push_back(w_current);
        w_beat = 0;
      } else {
        w_beat = 1;
      }
    }
    while (!aw_queue.empty() && !w_queue.empty()) {
      Burst burst;
      burst.addr = aw_queue.front();
      burst.data = w_queue.front();
      burst.ready = cycle + 1 + pick(b_latency);
      if (!b_queue.empty() && burst.ready < b_queue.back().ready) burst.ready = b_queue.back().ready;
      burst.error = chance(b_error_percent);
      aw_queue.pop_front();
      w_queue.pop_front();
      host_write(burst.addr, burst.data);
      b_queue.push_back(burst);
    }

    // B, stored when answered OKAY
    bool b_take = top->m_axi_bvalid && top->m_axi_bready;
    if (b_take) {
      Burst burst = b_queue.front();
      b_queue.pop_front();
      if (!burst.error) memory[burst.addr] = burst.data;
      if (b_count < written_error.size()) written_error[b_count] = burst.error;
      b_count++;
      last_progress = cycle;
    }
    if (top->m_axi_bvalid && !top->m_axi_bready) fail("bready low", 1, 0);

    // Interrupt model. The clear restarts the count and the timer, and a
    // record in the cycle of the clear counts toward the next interrupt.
    if (status_sets()) set_at = cycle + 1;
    if (ack_now) {
      pending = 0;
      set_at = UINT64_MAX;
    }
    if (b_take) {
      if (pending == 0) first_b = cycle;
      if (pending < 0xFFFF) pending++;
    }
    ack_now = false;
    enable_now = irq_enable & 3u;
    swap_now = swap_next;

    top->clk = 1;
    top->eval();
    cycle++;

    // ALERT_PROD follows the B responses
    expect("alert_prod", (uint16_t)b_count, top->alert_prod);
  }

  bool quiet() const {
    return to_send.empty() && aw_queue.empty() && w_queue.empty() && b_queue.empty() &&
           !top->m_axi_awvalid && !top->m_axi_wvalid;
  }

  // Run until every record is resolved, with a watchdog
  void drain(const char *phase) {
    uint64_t guard = 0;
    while (!quiet() || guard < 8) {
      step();
      guard = quiet() ? guard + 1 : 0;
      if (cycle - last_progress > kStallLimit) {
        fail("watchdog: no progress", 0, cycle - last_progress);
        std::printf("  phase %s: %zu to send, %zu bursts open\n", phase, to_send.size(), b_queue.size());
        return;
      }
    }
    // Records never written were dropped
    while (!sent.empty()) {
      Record r = sent.front();
      sent.pop_front();
      drops++;
      checks++;
      if ((uint16_t)(issued - r.cons_at_accept) < size()) {
        fail("record dropped while the ring had room", size(), (uint16_t)(issued - r.cons_at_accept));
      }
    }
    expect("written events", b_count, evt_written);
    expect("dropped events", drops, evt_dropped);
    expect("records written", issued, b_count);
  }

  void run(uint64_t n) {
    for (uint64_t i = 0; i < n; i++) step();
  }
};

}  // namespace

int main(int argc, char **argv) {
  Bench b;
  b.ctx->commandArgs(argc, argv);
  b.top->clk = 0;
  b.top->rst_n = 0;
  b.top->eval();

  // A record in the first cycle after reset, ring at a high address with
  // unaligned low bits that must be ignored
  b.reset(4);
  b.base = 0x00000012FFFFFC00ull | 0x15;
  b.size_log2 = 6;
  b.irq_count = 1000;
  b.queue_records(1);
  b.source_percent = 100;
  b.drain("first cycle");
  b.source_percent = 60;
  b.queue_records(300);
  b.aw_percent = 80;
  b.w_percent = 80;
  for (int n = 0; n < 10; n++) {
    b.run(60);
    b.consume(false);
  }
  b.drain("steady");
  b.consume(true);
  b.run(5);

  // Fill until full: software stops consuming, then catches up
  b.size_log2 = 4;
  b.queue_records(100);
  b.source_percent = 100;
  b.drain("fill");
  if (b.drops < 50) fail("ring did not fill", 50, b.drops);
  b.consume(true);
  b.queue_records(40);
  b.drain("after catch-up");
  b.consume(true);

  // Heavy backpressure and long B latency, up to the write limit
  b.aw_percent = 20;
  b.w_percent = 30;
  b.b_latency = 200;
  b.size_log2 = 8;
  b.queue_records(200);
  for (int n = 0; n < 40; n++) {
    b.run(50);
    b.consume(chance(50));
  }
  b.drain("backpressure");
  b.consume(true);
  b.aw_percent = 100;
  b.w_percent = 100;
  b.b_latency = 3;
  b.queue_records(200);
  for (int n = 0; n < 20; n++) {
    b.run(25);
    b.consume(false);
  }
  b.drain("fast host");
  b.consume(true);

  // Error responses still use their slot
  b.b_error_percent = 20;
  b.aw_percent = 70;
  b.w_percent = 70;
  b.b_latency = 20;
  b.queue_records(150);
  for (int n = 0; n < 20; n++) {
    b.run(40);
    b.consume(false);
  }
  b.drain("errors");
  b.consume(true);
  b.b_error_percent = 0;

  // Interrupt by count, acknowledged at random times
  b.irq_count = 5;
  b.irq_timer = 0;
  b.size_log2 = 10;
  b.run(3);
  b.ack_now = true;
  b.run(3);
  unsigned rises = b.irq_rises;
  b.queue_records(200);
  b.source_percent = 30;
  for (int n = 0; n < 300; n++) {
    b.run(10);
    if (b.top->irq_status & 1u) {
      b.run(pick(20));
      b.ack_now = true;
      b.consume(true);
    }
  }
  b.drain("irq count");
  if (b.irq_rises - rises < 20) fail("too few count interrupts", 20, b.irq_rises - rises);
  b.consume(true);
  b.ack_now = true;
  b.run(3);

  // Interrupt by timer: single records, and a count that is never reached
  b.irq_count = 1000;
  for (unsigned t : {1u, 2u, 3u}) {
    b.irq_timer = t;
    b.run(2);
    b.ack_now = true;
    b.run(2);
    rises = b.irq_rises;
    b.queue_records(1 + pick(3));
    b.drain("irq timer");
    b.run(256 * t + 50);
    if (b.irq_rises - rises != 1) fail("timer interrupt", 1, b.irq_rises - rises);
    b.consume(true);
    b.ack_now = true;
    b.run(2);
  }
  // Count 0 and the timer both set, enable off
  b.irq_count = 0;
  b.irq_timer = 1;
  b.irq_enable = 0;
  b.queue_records(20);
  for (int n = 0; n < 30; n++) {
    b.run(20);
    if (chance(50)) b.ack_now = true;
  }
  b.drain("irq count 0");
  b.consume(true);
  b.irq_enable = 1;

  // The pin against bit 0 and the drain interrupt: it must stay low when IRQ_ENABLE
  // bit 0 clears as bit 0 rises, and stay high when bit 0 clears as the drain
  // interrupt rises
  b.irq_count = 2;
  b.irq_timer = 0;
  b.size_log2 = 10;
  b.source_percent = 20;
  b.swap_percent = 4;
  b.ack_now = true;
  b.run(2);
  for (int k = 0; k < 30; k++) {
    b.queue_records(8);
    b.ack_now = true;
    b.step();
    b.drop_enable_at_rise = true;
    for (int n = 0; n < 1000 && b.drop_enable_at_rise; n++) b.step();
    b.run(5);
    b.irq_enable = 1;
    b.ack_at_swap_rise = true;
    for (int n = 0; n < 1000 && b.ack_at_swap_rise; n++) b.step();
    b.run(5);
    b.consume(true);
  }
  b.drop_enable_at_rise = false;
  b.ack_at_swap_rise = false;
  b.drain("irq pin");
  b.consume(true);
  if (b.enable_drops < 25) fail("IRQ_ENABLE cleared as bit 0 rises", 25, b.enable_drops);
  if (b.acks_at_swap < 25) fail("bit 0 cleared as the drain interrupt rises", 25, b.acks_at_swap);
  b.swap_percent = 0;
  b.swap_next = false;
  b.irq_enable = 1;
  b.ack_now = true;
  b.run(3);

  // Ring of more than 2^15 records is taken as 2^15
  b.irq_count = 1000;
  b.irq_timer = 0;
  b.ack_now = true;
  b.size_log2 = 16;
  b.aw_percent = 100;
  b.w_percent = 100;
  b.b_latency = 4;
  b.source_percent = 100;
  b.queue_records(32768 + 40 - (uint16_t)(b.issued - b.cons));
  b.drain("largest ring");
  if (b.drops < 40) fail("ring of 2^15 did not fill", 40, b.drops);
  b.consume(true);

  // Rate: a record offered every cycle, the host ready at once and answering each write
  // after 60 cycles. One record per 64-byte frame at line rate is one every 2.69 cycles.
  b.irq_count = 1000;
  b.irq_timer = 0;
  b.size_log2 = 14;
  b.aw_percent = 100;
  b.w_percent = 100;
  b.b_latency = 60;
  b.source_percent = 100;
  const int rate_records = 2000;
  b.queue_records(rate_records);
  uint64_t rate_begin = cycle;
  while (!b.to_send.empty() && cycle - rate_begin < 100000) b.step();
  double rate = double(cycle - rate_begin) / rate_records;
  std::printf("alert rate (WRITES_MAX %d): %.2f cycles a record\n", WRITES_MAX, rate);
  if (WRITES_MAX >= 256 && rate > 2.69) fail("alert records slower than one per 2.69 cycles", 269, uint64_t(rate * 100));
  b.drain("rate");
  b.consume(true);

  // Random traffic with resets in mid-traffic and a record right after each
  for (int round = 0; round < 10; round++) {
    b.size_log2 = 4 + pick(4);
    b.aw_percent = 30 + pick(70);
    b.w_percent = 30 + pick(70);
    b.b_latency = 1 + pick(60);
    b.source_percent = 20 + pick(80);
    b.irq_count = 1 + pick(8);
    b.irq_timer = pick(3);
    b.base = ((uint64_t)rng() << 32 | rng()) & ~0x3Full;
    b.queue_records(100 + pick(100));
    for (int n = 0; n < 30; n++) {
      b.run(20);
      if (chance(40)) b.consume(false);
      if (chance(20)) b.ack_now = true;
    }
    if (round % 2 == 1) {
      b.reset(1 + pick(4));
      b.queue_records(3);
      b.source_percent = 100;
    }
    b.drain("random");
    b.consume(true);
  }

  std::printf("%s test-hif (WRITES_MAX %d): %u checks, %u records written, %u dropped, %u interrupts, "
              "%u enable clears at a rise, %u clears at a drain interrupt, %u errors, %llu cycles\n",
              errors ? "FAIL" : "PASS", WRITES_MAX, checks, (unsigned)(b.total_written + b.evt_written),
              (unsigned)(b.total_dropped + b.evt_dropped), b.irq_rises, b.enable_drops, b.acks_at_swap,
              errors, (unsigned long long)cycle);
  b.top->final();
  (void)rises;
  return errors ? 1 : 0;
}
