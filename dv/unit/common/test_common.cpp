// Common-block test against C++ reference models
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vmw_common_tb.h"
#include "verilated.h"

namespace {

constexpr uint64_t kCycles = 20000;
constexpr uint64_t kWatchdog = 50000;
constexpr uint64_t kResetAt[] = {4000, 9000, 15000};
constexpr unsigned kArbN = 5;

std::mt19937 rng(0x6d77u);
unsigned errors = 0;
uint64_t cycle = 0;

bool chance(unsigned percent) { return rng() % 100 < percent; }

void fail(const char *unit, const char *what, uint64_t expected, uint64_t seen) {
  if (errors < 20) {
    std::printf("ERROR cycle %llu %s: %s expected 0x%llx seen 0x%llx\n", (unsigned long long)cycle, unit,
                what, (unsigned long long)expected, (unsigned long long)seen);
  }
  errors++;
}

void expect(const char *unit, const char *what, uint64_t expected, uint64_t seen) {
  if (expected != seen) fail(unit, what, expected, seen);
}

// FIFO and skid ports, all 16-bit data
struct QueuePorts {
  CData &in_valid;
  CData &in_ready;
  SData &in_data;
  CData &out_valid;
  CData &out_ready;
  SData &out_data;
  CData *count;
};

// Queue reference with random producer and consumer
struct QueueCheck {
  const char *name;
  QueuePorts port;
  size_t depth;
  std::deque<uint16_t> queue;
  bool running = false;
  bool push = false;
  bool pop = false;
  uint64_t pushes = 0;
  uint64_t pops = 0;
  uint16_t held_data = 0;
  bool holding = false;

  void drive(unsigned write_percent, unsigned read_percent) {
    // Producer keeps valid and data until accepted
    if (!holding) {
      held_data = (uint16_t)rng();
      holding = chance(write_percent);
    }
    port.in_valid = holding;
    port.in_data = held_data;
    port.out_ready = chance(read_percent);
  }

  void check() {
    expect(name, "in_ready", running && queue.size() < depth, port.in_ready);
    expect(name, "out_valid", !queue.empty(), port.out_valid);
    if (port.count) expect(name, "count", queue.size(), *port.count);
    if (port.out_valid && !queue.empty()) expect(name, "out_data", queue.front(), port.out_data);
    push = port.in_valid && port.in_ready;
    pop = port.out_valid && port.out_ready;
  }

  void update() {
    if (pop && !queue.empty()) {
      queue.pop_front();
      pops++;
    }
    if (push) {
      queue.push_back(held_data);
      pushes++;
      holding = false;
    }
    running = true;
  }

  void reset() {
    queue.clear();
    running = false;
    push = false;
    pop = false;
  }
};

// Round-robin reference: first requester at or after the pointer
struct ArbCheck {
  unsigned pointer = 0;
  unsigned pending = 0;
  unsigned waited[kArbN] = {};
  unsigned max_wait = 0;
  bool held_mode = true;

  unsigned model_grant(unsigned request) const {
    for (unsigned k = 0; k < kArbN; k++) {
      unsigned i = (pointer + k) % kArbN;
      if ((request >> i) & 1) return 1u << i;
    }
    return 0;
  }

  void drive(Vmw_common_tb *top) {
    if (!held_mode)
      for (auto &w : waited) w = 0;
    if (held_mode) {
      for (unsigned i = 0; i < kArbN; i++)
        if (chance(10 + 20 * i)) pending |= 1u << i;
    } else {
      pending = rng() & ((1u << kArbN) - 1);
    }
    top->arb_req = pending;
    top->arb_advance = chance(70);
  }

  void check(Vmw_common_tb *top) {
    unsigned grant = top->arb_grant;
    expect("arb", "grant", model_grant(pending), grant);
    if (!top->arb_advance || grant == 0) return;
    unsigned winner = 0;
    while (!((grant >> winner) & 1)) winner++;
    pointer = (winner + 1) % kArbN;
    if (held_mode) {
      for (unsigned i = 0; i < kArbN; i++) {
        if (i == winner || !((pending >> i) & 1)) continue;
        waited[i]++;
        if (waited[i] > max_wait) max_wait = waited[i];
        if (waited[i] >= kArbN) fail("arb", "grants while waiting below", kArbN, waited[i]);
      }
      waited[winner] = 0;
      pending &= ~grant;
    }
  }

  void reset() {
    pointer = 0;
    for (auto &w : waited) w = 0;
  }
};

// Byte-wise table CRC, MSB first, no reflection, no final XOR
struct CrcModel {
  uint32_t table[256];
  CrcModel() {
    for (uint32_t b = 0; b < 256; b++) {
      uint32_t crc = b << 24;
      for (int k = 0; k < 8; k++) crc = (crc & 0x80000000u) ? (crc << 1) ^ 0x04C11DB7u : crc << 1;
      table[b] = crc;
    }
  }
  uint32_t run(const uint8_t *bytes, size_t length) const {
    uint32_t crc = 0xFFFFFFFFu;
    for (size_t i = 0; i < length; i++) crc = (crc << 8) ^ table[((crc >> 24) ^ bytes[i]) & 0xFF];
    return crc;
  }
};

// RAM references, contents known only after a write
struct RamModel {
  uint16_t mem[16] = {};
  bool written[16] = {};
  bool rdata_known = false;
  uint16_t rdata = 0;
};

// Tiled RAMs: which words were written, so a read is compared only where the plain array is known
struct TileCheck {
  std::vector<bool> written;
  bool known = false;
  explicit TileCheck(unsigned depth) : written(depth, false) {}
};

template <typename Wide>
bool wide_equal(const Wide &a, const Wide &b, unsigned bits) {
  for (unsigned w = 0; w * 32 < bits; w++) {
    uint32_t mask = (bits - w * 32 >= 32) ? 0xFFFFFFFFu : ((1u << (bits - w * 32)) - 1);
    if ((a[w] & mask) != (b[w] & mask)) return false;
  }
  return true;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  auto context = std::make_unique<VerilatedContext>();
  auto top = std::make_unique<Vmw_common_tb>(context.get());

  QueueCheck queues[] = {
      {"fifo_a",
       {top->fifo_a_wr_valid, top->fifo_a_wr_ready, top->fifo_a_wr_data, top->fifo_a_rd_valid,
        top->fifo_a_rd_ready, top->fifo_a_rd_data, &top->fifo_a_count},
       4},
      {"fifo_b",
       {top->fifo_b_wr_valid, top->fifo_b_wr_ready, top->fifo_b_wr_data, top->fifo_b_rd_valid,
        top->fifo_b_rd_ready, top->fifo_b_rd_data, &top->fifo_b_count},
       5},
      {"fifo_ram_a",
       {top->fifo_ram_a_wr_valid, top->fifo_ram_a_wr_ready, top->fifo_ram_a_wr_data, top->fifo_ram_a_rd_valid,
        top->fifo_ram_a_rd_ready, top->fifo_ram_a_rd_data, &top->fifo_ram_a_count},
       8},
      {"fifo_ram_b",
       {top->fifo_ram_b_wr_valid, top->fifo_ram_b_wr_ready, top->fifo_ram_b_wr_data, top->fifo_ram_b_rd_valid,
        top->fifo_ram_b_rd_ready, top->fifo_ram_b_rd_data, &top->fifo_ram_b_count},
       5},
      {"skid",
       {top->skid_in_valid, top->skid_in_ready, top->skid_in_data, top->skid_out_valid, top->skid_out_ready,
        top->skid_out_data, nullptr},
       2},
  };
  ArbCheck arb;
  CrcModel crc;
  RamModel ram;
  RamModel ram2;
  RamModel slot;
  unsigned slot_addr = 0;
  bool slot_view_known = false;
  uint16_t slot_view = 0;
  TileCheck tile(300);
  TileCheck tile2(200);
  uint64_t tile_compares = 0;

  // Fixed CRC-32/MPEG-2 check value
  const uint8_t check_string[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  expect("crc", "model check value", 0x0376E6E7u, crc.run(check_string, 9));

  // Reset from whatever state the model starts in
  top->clk = 0;
  top->rst_n = 0;
  top->eval();
  top->clk = 1;
  top->eval();
  top->clk = 0;
  top->rst_n = 1;
  top->eval();

  uint64_t stream_cycles = 0;
  uint64_t stream_pops[5] = {};
  unsigned reset_index = 0;

  for (cycle = 0; cycle < kCycles; cycle++) {
    if (cycle >= kWatchdog) {
      std::printf("ERROR watchdog at cycle %llu\n", (unsigned long long)cycle);
      return 1;
    }

    // Phases: random, full rate, drain heavy, fill heavy
    unsigned phase = (cycle / 1000) % 4;
    unsigned write_percent = phase == 1 ? 100 : phase == 2 ? 30 : phase == 3 ? 90 : 60;
    unsigned read_percent = phase == 1 ? 100 : phase == 2 ? 90 : phase == 3 ? 25 : 55;
    arb.held_mode = (cycle / 2500) % 2 == 0;

    // Reset under traffic, held for two cycles
    bool in_reset = reset_index < 3 && cycle >= kResetAt[reset_index] && cycle < kResetAt[reset_index] + 2;
    if (reset_index < 3 && cycle == kResetAt[reset_index] + 2) reset_index++;

    for (auto &q : queues) q.drive(write_percent, read_percent);
    arb.drive(top.get());

    // CRC over random words, and the check string every 97 cycles
    uint64_t word = ((uint64_t)rng() << 32) | rng();
    top->crc64_data = word;
    uint8_t bytes72[9];
    for (auto &b : bytes72) b = (uint8_t)rng();
    if (cycle % 97 == 0)
      for (int i = 0; i < 9; i++) bytes72[i] = check_string[i];
    top->crc72_data[2] = bytes72[0];
    top->crc72_data[1] = (uint32_t)bytes72[1] << 24 | (uint32_t)bytes72[2] << 16 | (uint32_t)bytes72[3] << 8 |
                         bytes72[4];
    top->crc72_data[0] = (uint32_t)bytes72[5] << 24 | (uint32_t)bytes72[6] << 16 | (uint32_t)bytes72[7] << 8 |
                         bytes72[8];

    // Sparse vectors for the priority encoder
    unsigned vec = rng() & rng() & rng() & 0x1FFF;
    top->ffs_vec = vec;

    top->ram_en = chance(60);
    top->ram_we = chance(40);
    top->ram_addr = rng() & 15;
    top->ram_wdata = (uint16_t)rng();
    top->ram2_rd_en = chance(60);
    top->ram2_rd_addr = rng() & 15;
    top->ram2_wr_en = chance(50);
    top->ram2_wr_addr = chance(30) ? top->ram2_rd_addr : rng() & 15;
    top->ram2_wr_data = (uint16_t)rng();
    top->tile_en = chance(70);
    top->tile_we = chance(40);
    top->tile_addr = rng() % 300;
    for (int w = 0; w < 3; w++) top->tile_wdata[w] = rng();
    top->tile_wdata[2] &= 0x3F;
    top->tile2_rd_en = chance(60);
    top->tile2_rd_addr = rng() % 200;
    top->tile2_wr_en = chance(50);
    top->tile2_wr_addr = chance(30) ? top->tile2_rd_addr : rng() % 200;
    for (int w = 0; w < 4; w++) top->tile2_wr_data[w] = rng();
    top->tile2_wr_data[3] &= 0xF;

    // Slot RAM: reads often held for several cycles, writes often to the held address
    top->slot_rd_en = chance(35);
    top->slot_rd_addr = rng() & 7;
    top->slot_wr_en = chance(60);
    top->slot_wr_addr = chance(40) ? (top->slot_rd_en ? top->slot_rd_addr : slot_addr) : rng() & 7;
    top->slot_wr_data = (uint16_t)rng();

    if (in_reset) {
      top->rst_n = 0;
      top->eval();
      for (auto &q : queues) q.reset();
      arb.reset();
      for (auto &q : queues) {
        expect(q.name, "in_ready in reset", 0, q.port.in_ready);
        expect(q.name, "out_valid in reset", 0, q.port.out_valid);
      }
    } else {
      top->rst_n = 1;
      top->eval();

      for (auto &q : queues) q.check();
      arb.check(top.get());
    }

    // Combinational blocks
    uint8_t bytes64[8];
    for (int i = 0; i < 8; i++) bytes64[i] = (uint8_t)(word >> (56 - 8 * i));
    expect("crc64", "crc", crc.run(bytes64, 8), top->crc64_out);
    expect("crc72", "crc", crc.run(bytes72, 9), top->crc72_out);
    expect("ffs", "found", vec != 0, top->ffs_found);
    if (vec) {
      unsigned lowest = 0;
      while (!((vec >> lowest) & 1)) lowest++;
      expect("ffs", "index", lowest, top->ffs_index);
    }

    // RAM outputs from the previous edge
    if (ram.rdata_known) expect("ram_1rw", "rdata", ram.rdata, top->ram_rdata);
    if (ram2.rdata_known) expect("ram_1r1w", "rd_data", ram2.rdata, top->ram2_rd_data);
    if (tile.known) {
      tile_compares++;
      if (!wide_equal(top->tile_plain_rdata, top->tile_tiled_rdata, 70))
        fail("ram_1rw tiled", "rdata equal to the plain array", 1, 0);
    }
    if (tile2.known) {
      tile_compares++;
      if (!wide_equal(top->tile2_plain_rd_data, top->tile2_tiled_rd_data, 100))
        fail("ram_1r1w tiled", "rd_data equal to the plain array", 1, 0);
    }

    // Slot RAM: this cycle's write to the read address wins, else the newest since the read
    if (!in_reset) {
      if (top->slot_wr_en && top->slot_wr_addr == slot_addr)
        expect("slot_ram", "rd_data same-cycle write", top->slot_wr_data, top->slot_rd_data);
      else if (slot_view_known)
        expect("slot_ram", "rd_data", slot_view, top->slot_rd_data);
    }

    if (phase == 1 && !in_reset) {
      stream_cycles++;
      for (int i = 0; i < 5; i++) stream_pops[i] += queues[i].pop;
    }

    // Clock edge
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();

    if (!in_reset)
      for (auto &q : queues) q.update();

    // RAM references: a read sees the contents before this edge's write
    if (top->ram_en) {
      unsigned a = top->ram_addr;
      if (top->ram_we) {
        ram.mem[a] = top->ram_wdata;
        ram.written[a] = true;
      } else {
        ram.rdata_known = ram.written[a];
        ram.rdata = ram.mem[a];
      }
    }
    if (top->ram2_rd_en) {
      unsigned a = top->ram2_rd_addr;
      ram2.rdata_known = ram2.written[a];
      ram2.rdata = ram2.mem[a];
    }
    if (top->ram2_wr_en) {
      ram2.mem[top->ram2_wr_addr] = top->ram2_wr_data;
      ram2.written[top->ram2_wr_addr] = true;
    }
    if (top->slot_wr_en) {
      slot.mem[top->slot_wr_addr] = top->slot_wr_data;
      slot.written[top->slot_wr_addr] = true;
    }
    if (in_reset) {
      // The read register and the forward flag are reset, the RAM is not
      slot_addr = 0;
      slot_view_known = false;
    } else if (top->slot_rd_en) {
      slot_addr = top->slot_rd_addr;
      slot_view_known = slot.written[slot_addr];
      slot_view = slot.mem[slot_addr];
    } else if (top->slot_wr_en && top->slot_wr_addr == slot_addr) {
      slot_view_known = true;
      slot_view = top->slot_wr_data;
    }
    if (top->tile_en) {
      if (top->tile_we) {
        tile.written[top->tile_addr] = true;
      } else {
        tile.known = tile.written[top->tile_addr];
      }
    }
    if (top->tile2_rd_en) tile2.known = tile2.written[top->tile2_rd_addr];
    if (top->tile2_wr_en) tile2.written[top->tile2_wr_addr] = true;
  }

  top->final();

  // Full-rate phases must move one entry per cycle, less the refill after a phase change
  for (int i = 0; i < 5; i++) {
    uint64_t minimum = stream_cycles - 5 * 10;
    if (stream_pops[i] < minimum) fail(queues[i].name, "pops in full-rate phases at least", minimum, stream_pops[i]);
  }

  for (auto &q : queues)
    std::printf("  %-10s pushes %llu pops %llu\n", q.name, (unsigned long long)q.pushes, (unsigned long long)q.pops);
  std::printf("  arbiter longest wait %u grants (limit %u)\n", arb.max_wait, kArbN - 1);
  std::printf("  full-rate cycles %llu\n", (unsigned long long)stream_cycles);
  std::printf("  tiled RAM reads compared %llu\n", (unsigned long long)tile_compares);
  if (tile_compares < 1000) fail("tiled RAMs", "reads compared at least", 1000, tile_compares);

  if (errors || arb.max_wait == 0) {
    std::printf("FAIL test-common: %u errors\n", errors);
    return 1;
  }
  std::printf("PASS test-common: %llu cycles\n", (unsigned long long)cycle);
  return 0;
}
