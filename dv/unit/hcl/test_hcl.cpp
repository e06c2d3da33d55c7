// mw_hcl unit test: compiled header-rule tables against the reference classifier

// The reference classifier dominates the run time, so this file is optimized more than the model
#pragma GCC optimize("O2")

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "../../common/bits.h"
#include "Vmw_hcl.h"
#include "mw_ref_hcl.h"
#include "verilated.h"

#ifndef GROUPS
#define GROUPS 16
#endif

namespace {

using mw_ref::Address;
using mw_ref::HclPacket;
using mw_ref::HeaderRule;

constexpr int kGroups = GROUPS;
constexpr int kRules = kGroups * 256;

// Record types and field positions, as in the include files
constexpr int kFlowW = 24;
constexpr int kStart = 0, kEnd = 1, kFill = 2, kEvict = 3, kFlush = 4;
constexpr int kStEpoch = 19, kStPstat = 27, kStFlowpkt = 30, kStIpValid = 31;
constexpr int kStSrc = 32, kStDst = 160, kStSport = 288, kStDport = 304, kStProto = 320;
constexpr int kStIpv6 = 328, kStTcpFlags = 480;
constexpr int kStHdrCnt = 488, kStHdrOvf = 493, kStHoAct = 494, kStHoRule = 498;
constexpr int kStHoValid = 510, kStHdrGroup = 512, kStHdrIds = 520;
constexpr int kTblBound = 0x01, kTblVector = 0x02, kTblStride = 0x03, kTblAction = 0x04;
constexpr int kTblGroup = 0x05;
constexpr int kPstatOk = 0, kPstatNonflow = 1, kPstatParseErr = 2, kPstatHdrLong = 3;

constexpr uint64_t kWatchdog = 4000;
constexpr uint64_t kCycleLimit = 3000000;

template <int N>
struct Bits {
  std::array<uint32_t, N / 32> w{};
  void set(int lsb, int width, uint64_t value) { mw_bits::put(w, lsb, width, value); }
  void set_bit(int bit, bool value) { mw_bits::put(w, bit, 1, value); }
  bool bit(int b) const { return mw_bits::bit(w, b); }
  uint64_t get(int lsb, int width) const { return mw_bits::get(w, lsb, width); }
  void set_address(int lsb, const Address& address) {
    for (int i = 0; i < 128; ++i) set_bit(lsb + i, mw_ref::address_bit(address, i));
  }
  bool operator==(const Bits& other) const { return w == other.w; }
};

using Data = Bits<1024>;
using TableData = Bits<512>;

struct Record {
  int type = 0;
  uint32_t slot = 0;
  uint32_t flow = 0;
  uint32_t tag = 0;
  Data data;
};

struct TableWrite {
  int id = 0;
  int bank = 0;
  uint32_t addr = 0;
  TableData data;
};

// Table compiler: semantic header rules to HCL_* table images

Address port_value(uint32_t port) {
  Address value{};
  value[14] = uint8_t(port >> 8);
  value[15] = uint8_t(port);
  return value;
}

const Address kAllOnes = [] {
  Address value;
  value.fill(0xFF);
  return value;
}();

// Prefixes as address ranges, compared as 128-bit numbers
struct FieldRange {
  Address low;
  Address high;
};

FieldRange prefix_range(const Address& prefix, int length) {
  return FieldRange{mw_ref::prefix_low(prefix, length), mw_ref::prefix_high(prefix, length)};
}

bool field_accepts(const HeaderRule& rule, const FieldRange& range, int field, const Address& value) {
  if (!rule.valid) return false;
  if (field < 2) return !(value < range.low) && !(range.high < value);
  for (int i = 0; i < 14; ++i)
    if (value[i] != 0) return false;
  uint32_t port = (uint32_t(value[14]) << 8) | value[15];
  if (field == 2) return port >= rule.sport_lo && port <= rule.sport_hi;
  return port >= rule.dport_lo && port <= rule.dport_hi;
}

bool stride_accepts(const HeaderRule& rule, int stride, int nibble) {
  if (!rule.valid) return false;
  if (stride < 2) return rule.proto_any || ((rule.proto >> (4 * stride)) & 0xF) == nibble;
  int shift = 4 * (stride - 2);
  int mask = (rule.flags_mask >> shift) & 0xF;
  int value = (rule.flags_value >> shift) & 0xF;
  return ((nibble ^ value) & mask) == 0;
}

std::vector<TableWrite> compile_tables(const std::vector<HeaderRule>& rules, int bank) {
  std::vector<TableWrite> writes;
  auto add = [&](int id, uint32_t addr) -> TableData& {
    writes.push_back(TableWrite{});
    writes.back().id = id;
    writes.back().bank = bank;
    writes.back().addr = addr;
    return writes.back().data;
  };
  for (int g = 0; g < kGroups; ++g) {
    for (int field = 0; field < 4; ++field) {
      std::set<Address> bounds;
      std::vector<FieldRange> ranges(256);
      for (int j = 0; j < 256; ++j) {
        const HeaderRule& rule = rules[g * 256 + j];
        ranges[j] = field == 0 ? prefix_range(rule.src, rule.src_length) : prefix_range(rule.dst, rule.dst_length);
      }
      for (int j = 0; j < 256; ++j) {
        const HeaderRule& rule = rules[g * 256 + j];
        if (!rule.valid) continue;
        if (field < 2) {
          const Address& prefix = field == 0 ? rule.src : rule.dst;
          int length = field == 0 ? rule.src_length : rule.dst_length;
          Address low = mw_ref::prefix_low(prefix, length);
          Address above = mw_ref::prefix_high(prefix, length);
          if (low != Address{}) bounds.insert(low);
          if (mw_ref::address_increment(above)) bounds.insert(above);
        } else {
          uint32_t lo = field == 2 ? rule.sport_lo : rule.dport_lo;
          uint32_t hi = field == 2 ? rule.sport_hi : rule.dport_hi;
          if (lo != 0) bounds.insert(port_value(lo));
          if (hi != 0xFFFF) bounds.insert(port_value(hi + 1));
        }
      }
      if (bounds.size() > 512) {
        std::printf("FAIL compiler: group %d field %d needs %zu boundaries\n", g, field, bounds.size());
        std::exit(1);
      }
      std::vector<Address> sorted(bounds.begin(), bounds.end());
      while (sorted.size() < 512) sorted.push_back(kAllOnes);
      for (int i = 0; i < 512; ++i) {
        TableData& data = add(kTblBound, uint32_t((g << 11) | (field << 9) | i));
        for (int b = 0; b < 128; ++b) data.set_bit(b, mw_ref::address_bit(sorted[i], b));
      }
      // The first value of each interval stands for all of it
      for (int interval = 0; interval <= 512; ++interval) {
        Address first = interval == 0 ? Address{} : sorted[interval - 1];
        TableData& data = add(kTblVector, uint32_t((g << 12) | (field << 10) | interval));
        for (int j = 0; j < 256; ++j) data.set_bit(j, field_accepts(rules[g * 256 + j], ranges[j], field, first));
      }
    }
    for (int stride = 0; stride < 4; ++stride) {
      for (int nibble = 0; nibble < 16; ++nibble) {
        TableData& data = add(kTblStride, uint32_t((g << 6) | (stride << 4) | nibble));
        for (int j = 0; j < 256; ++j) data.set_bit(j, stride_accepts(rules[g * 256 + j], stride, nibble));
      }
    }
  }
  for (int action = 0; action < 4; ++action) {
    for (int word = 0; word < (kRules + 511) / 512; ++word) {
      TableData& data = add(kTblAction, uint32_t((action << 3) | word));
      for (int k = 0; k < 512 && word * 512 + k < kRules; ++k)
        data.set_bit(k, (rules[word * 512 + k].actions >> action) & 1);
    }
  }
  for (int id = 0; id < kRules; ++id) add(kTblGroup, uint32_t(id)).set(0, 4, rules[id].group & 0xF);
  return writes;
}

// Rule sets

// Distinct /32 destinations and distinct destination ranges, so a group's destination field
// needs all 513 intervals
std::vector<HeaderRule> dr12_rules(uint64_t seed) {
  std::vector<HeaderRule> rules = mw_ref::generate_header_rules(seed, kRules, false);
  std::mt19937_64 rng(seed ^ 0x5A5A);
  std::set<Address> used;
  for (HeaderRule& rule : rules) {
    Address dst;
    do dst = mw_ref::ipv4_mapped(uint8_t(rng()), uint8_t(rng()), uint8_t(rng()), uint8_t(rng()));
    while (!used.insert(dst).second);
    rule.dst = dst;
    rule.dst_length = 128;
  }
  return rules;
}

// Testbench state

struct Expected {
  Record record;
  bool classified = false;
  bool overflow = false;
  bool ho_valid = false;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmw_hcl> top;
  uint64_t cycle = 0;
  uint64_t last_progress = 0;
  std::mt19937_64 rng{12345};

  std::vector<HeaderRule> bank_rules[2];
  std::deque<Record> to_send;
  std::deque<Expected> expected;
  std::deque<TableWrite> writes;

  int ready_percent = 100;
  int valid_percent = 100;
  int token_percent = 10;
  bool offer = false;
  Record offered;

  uint64_t checked = 0;
  uint64_t classified = 0;
  uint64_t with_list = 0;
  uint64_t overflows = 0;
  uint64_t ho_matches = 0;
  uint64_t evt_overflow = 0;
  uint64_t evt_ho = 0;
  uint64_t expected_evt_overflow = 0;
  uint64_t expected_evt_ho = 0;
  uint64_t failures = 0;

  uint64_t random_below(uint64_t bound) { return rng() % bound; }

  void fail(const char* what) {
    std::printf("FAIL test-hcl: %s at cycle %llu\n", what, (unsigned long long)cycle);
    std::exit(1);
  }

  void drive_inputs() {
    // Record offered on up
    if (!offer && !to_send.empty() && int(random_below(100)) < valid_percent) {
      offered = to_send.front();
      to_send.pop_front();
      offer = true;
    }
    top->up_valid = offer;
    top->up_type = offered.type;
    top->up_slot = offered.slot;
    top->up_flow = offered.flow;
    top->up_tag = offered.tag;
    for (int i = 0; i < 32; ++i) top->up_data[i] = offered.data.w[i];
    top->dn_ready = int(random_below(100)) < ready_percent;

    // Table write, one a cycle
    top->tbl_valid = !writes.empty();
    if (!writes.empty()) {
      const TableWrite& write = writes.front();
      top->tbl_id = write.id;
      top->tbl_bank = write.bank;
      top->tbl_addr = write.addr;
      for (int i = 0; i < 16; ++i) top->tbl_data[i] = write.data.w[i];
    }
  }

  void check_output() {
    if (!top->dn_valid || !top->dn_ready) return;
    if (expected.empty()) fail("output record with none expected");
    const Expected& want = expected.front();
    Record seen;
    seen.type = top->dn_type;
    seen.slot = top->dn_slot;
    seen.flow = top->dn_flow;
    seen.tag = top->dn_tag;
    for (int i = 0; i < 32; ++i) seen.data.w[i] = top->dn_data[i];
    bool same = seen.type == want.record.type && seen.slot == want.record.slot &&
                seen.flow == want.record.flow && seen.tag == want.record.tag && seen.data == want.record.data;
    if (!same) {
      std::printf("mismatch on record %llu type %d (expected type %d)\n", (unsigned long long)checked, seen.type,
                  want.record.type);
      const int lsbs[] = {kStHdrCnt, kStHdrOvf, kStHoAct, kStHoRule, kStHoValid, kStHdrGroup};
      const int widths[] = {5, 1, 4, 12, 1, 4};
      const char* names[] = {"count", "overflow", "ho_act", "ho_rule", "ho_valid", "group"};
      for (int f = 0; f < 6; ++f)
        std::printf("  %-8s expected %llu seen %llu\n", names[f], (unsigned long long)want.record.data.get(lsbs[f], widths[f]),
                    (unsigned long long)seen.data.get(lsbs[f], widths[f]));
      for (int k = 0; k < 16; ++k)
        std::printf("  id[%d] expected %llu seen %llu\n", k,
                    (unsigned long long)want.record.data.get(kStHdrIds + 12 * k, 12),
                    (unsigned long long)seen.data.get(kStHdrIds + 12 * k, 12));
      for (int i = 0; i < 32; ++i)
        if (seen.data.w[i] != want.record.data.w[i])
          std::printf("  data word %d expected %08x seen %08x\n", i, want.record.data.w[i], seen.data.w[i]);
      fail("record mismatch");
    }
    if (want.classified) {
      ++classified;
      if (want.overflow) ++overflows;
      if (want.ho_valid) ++ho_matches;
      if (want.record.data.get(kStHdrCnt, 5) != 0) ++with_list;
    }
    expected.pop_front();
    ++checked;
    last_progress = cycle;
  }

  void accept_input() {
    if (!offer || !top->up_ready) return;
    offer = false;
    expected.push_back(expect(offered));
    if (expected.size() > 200) fail("scoreboard overflow");
  }

  Expected expect(const Record& in) {
    Expected out;
    out.record = in;
    if (in.type != kStart) return out;
    Data& data = out.record.data;
    data.set(kStHdrCnt, 5, 0);
    data.set(kStHdrOvf, 1, 0);
    data.set(kStHoAct, 4, 0);
    data.set(kStHoRule, 12, 0);
    data.set(kStHoValid, 1, 0);
    data.set(kStHdrGroup, 4, 0);
    for (int k = 0; k < 192; ++k) data.set_bit(kStHdrIds + k, false);
    if (!in.data.bit(kStIpValid)) return out;

    HclPacket packet;
    packet.ip_valid = true;
    Address src{}, dst{};
    for (int i = 0; i < 128; ++i) {
      if (in.data.bit(kStSrc + i)) src[15 - i / 8] |= uint8_t(1u << (i % 8));
      if (in.data.bit(kStDst + i)) dst[15 - i / 8] |= uint8_t(1u << (i % 8));
    }
    packet.src = src;
    packet.dst = dst;
    packet.sport = uint16_t(in.data.get(kStSport, 16));
    packet.dport = uint16_t(in.data.get(kStDport, 16));
    packet.proto = uint8_t(in.data.get(kStProto, 8));
    // Packets that are not TCP use flags 0
    packet.tcp_flags = packet.proto == mw_ref::kProtoTcp ? uint8_t(in.data.get(kStTcpFlags, 8)) : 0;

    int bank = int(in.data.get(kStEpoch, 1));
    mw_ref::HclResult result = mw_ref::classify(bank_rules[bank], packet);
    data.set(kStHdrCnt, 5, result.list.count);
    data.set(kStHdrOvf, 1, result.list.overflow);
    data.set(kStHoAct, 4, result.header_only.actions);
    data.set(kStHoRule, 12, result.header_only.rule);
    data.set(kStHoValid, 1, result.header_only.valid);
    data.set(kStHdrGroup, 4, result.list.group);
    for (int k = 0; k < 16; ++k) data.set(kStHdrIds + 12 * k, 12, result.list.ids[k]);
    out.classified = true;
    out.overflow = result.list.overflow;
    out.ho_valid = result.header_only.valid;
    expected_evt_overflow += out.overflow;
    expected_evt_ho += out.ho_valid;
    return out;
  }

  void step() {
    drive_inputs();
    top->clk = 0;
    top->eval();
    check_output();
    accept_input();
    if (top->tbl_valid) writes.pop_front();
    top->clk = 1;
    top->eval();
    evt_overflow += top->evt & 1;
    evt_ho += (top->evt >> 1) & 1;
    ++cycle;
    if (expected.empty()) last_progress = cycle;
    if (cycle - last_progress > kWatchdog) fail("watchdog: no output progress");
    if (cycle > kCycleLimit) fail("cycle limit");
  }

  // Reset held for a few cycles; every record inside the unit is lost
  void reset(int cycles) {
    top->rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
      top->clk = 0;
      top->eval();
      if (top->up_ready || top->dn_valid) fail("ready or valid during reset");
      top->clk = 1;
      top->eval();
      ++cycle;
    }
    expected.clear();
    offer = false;
    evt_overflow = evt_ho = expected_evt_overflow = expected_evt_ho = 0;
    top->clk = 0;
    top->eval();
    top->rst_n = 1;
    last_progress = cycle;
  }

  void run_until_idle() {
    while (!to_send.empty() || offer || !expected.empty() || !writes.empty()) step();
  }

  // Stimulus

  Record random_record(int type) {
    Record record;
    record.type = type;
    record.slot = uint32_t(random_below(1u << 13));
    record.flow = uint32_t(random_below(1u << kFlowW));
    record.tag = uint32_t(random_below(256));
    for (uint32_t& word : record.data.w) word = uint32_t(rng());
    return record;
  }

  Address random_address() {
    Address address{};
    if (random_below(2)) {
      address = mw_ref::ipv4_mapped(uint8_t(rng()), uint8_t(rng()), uint8_t(rng()), uint8_t(rng()));
    } else {
      for (uint8_t& byte : address) byte = uint8_t(rng());
    }
    if (random_below(50) == 0) address = kAllOnes;
    if (random_below(50) == 0) address = Address{};
    return address;
  }

  void add_packet(int bank, bool ip_valid, bool from_rule) {
    const std::vector<HeaderRule>& rules = bank_rules[bank];
    HclPacket packet;
    if (from_rule) {
      packet = mw_ref::packet_for_rule(rules[random_below(rules.size())], rng);
    } else {
      packet.src = random_address();
      packet.dst = random_address();
      packet.sport = uint16_t(random_below(8) == 0 ? 0xFFFF : rng());
      packet.dport = uint16_t(random_below(8) == 0 ? 0 : rng());
      packet.proto = random_below(3) == 0 ? uint8_t(rng()) : (random_below(2) ? 6 : 17);
      packet.tcp_flags = uint8_t(rng());
    }
    add_packet_for(bank, ip_valid, packet);
  }

  // One packet: START with the key fields, then END
  void add_packet_for(int bank, bool ip_valid, const HclPacket& packet) {
    Record start = random_record(kStart);
    start.data.set(kStEpoch, 8, (random_below(128) << 1) | uint64_t(bank));
    int pstat = random_below(4) == 0 ? int(random_below(4)) : kPstatOk;
    start.data.set(kStPstat, 3, pstat);
    start.data.set(kStFlowpkt, 1, pstat == kPstatOk);
    start.data.set(kStIpValid, 1, ip_valid);
    start.data.set_address(kStSrc, packet.src);
    start.data.set_address(kStDst, packet.dst);
    start.data.set(kStSport, 16, packet.sport);
    start.data.set(kStDport, 16, packet.dport);
    start.data.set(kStProto, 8, packet.proto);
    start.data.set(kStIpv6, 1, random_below(2));
    start.data.set(kStTcpFlags, 8, packet.tcp_flags);
    to_send.push_back(start);
    to_send.push_back(random_record(kEnd));
    if (int(random_below(100)) < token_percent) {
      const int tokens[] = {kFill, kEvict, kFlush};
      to_send.push_back(random_record(tokens[random_below(3)]));
    }
  }

  // A packet inside one rule but with one field moved to an edge of that rule's range
  HclPacket edge_packet(int bank) {
    const HeaderRule& rule = bank_rules[bank][random_below(bank_rules[bank].size())];
    HclPacket packet = mw_ref::packet_for_rule(rule, rng);
    int field = int(random_below(4));
    int edge = int(random_below(4));
    if (field < 2) {
      const Address& prefix = field == 0 ? rule.src : rule.dst;
      int length = field == 0 ? rule.src_length : rule.dst_length;
      Address value = edge < 2 ? mw_ref::prefix_low(prefix, length) : mw_ref::prefix_high(prefix, length);
      if (edge == 1) {
        for (int i = 15; i >= 0; --i)
          if (value[i]-- != 0) break;
      }
      if (edge == 3) mw_ref::address_increment(value);
      (field == 0 ? packet.src : packet.dst) = value;
    } else {
      uint32_t lo = field == 2 ? rule.sport_lo : rule.dport_lo;
      uint32_t hi = field == 2 ? rule.sport_hi : rule.dport_hi;
      uint32_t values[] = {lo, lo - 1, hi, hi + 1};
      (field == 2 ? packet.sport : packet.dport) = uint16_t(values[edge]);
    }
    return packet;
  }

  void add_traffic(int packets, int bank_mask, int hit_percent, int non_ip_percent) {
    for (int i = 0; i < packets; ++i) {
      int bank = bank_mask == 3 ? int(random_below(2)) : (bank_mask == 2 ? 1 : 0);
      bool ip_valid = int(random_below(100)) >= non_ip_percent;
      add_packet(bank, ip_valid, int(random_below(100)) < hit_percent);
    }
  }

  void load(int bank, const std::vector<HeaderRule>& rules) {
    bank_rules[bank] = rules;
    std::vector<TableWrite> image = compile_tables(rules, bank);
    writes.insert(writes.end(), image.begin(), image.end());
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench;
  bench.context = std::make_unique<VerilatedContext>();
  bench.context->commandArgs(argc, argv);
  bench.top = std::make_unique<Vmw_hcl>(bench.context.get());

  std::printf("test-hcl: %d groups, %d header rules\n", kGroups, kRules);

  // Reset, then a record and a table write in the first cycle after it
  bench.top->clk = 0;
  bench.top->rst_n = 1;
  bench.top->eval();
  bench.reset(5);
  std::vector<HeaderRule> dr12 = dr12_rules(101);
  std::vector<HeaderRule> dense = mw_ref::generate_header_rules(202, kRules, true);
  // Below 16 groups the dense set alone seldom lists more than 16 rules, so some match everything
  if (kGroups < 16) {
    for (int id = 5; id < kRules; id += kRules / 24) {
      dense[id].src_length = dense[id].dst_length = 0;
      dense[id].sport_lo = dense[id].dport_lo = 0;
      dense[id].sport_hi = dense[id].dport_hi = 0xFFFF;
    }
  }
  std::vector<HeaderRule> sparse = mw_ref::generate_header_rules(303, kRules, false);
  for (size_t i = 0; i < sparse.size(); i += 7) sparse[i].valid = false;
  {
    int most = 0;
    for (int g = 0; g < kGroups; ++g) most = std::max(most, mw_ref::interval_count(dr12, g, 1));
    std::printf("test-hcl: DR-12 set uses up to %d destination intervals in a group\n", most);
  }
  bench.load(0, dr12);
  bench.to_send.push_back(bench.random_record(kStart));
  bench.to_send.back().data.set(kStIpValid, 1, 0);
  bench.to_send.push_back(bench.random_record(kEnd));

  // Tables of both banks, with non-IP frames passing meanwhile
  bench.load(1, dense);
  bench.ready_percent = 70;
  bench.valid_percent = 50;
  bench.add_traffic(200, 3, 50, 100);
  bench.run_until_idle();
  uint64_t load_cycles = bench.cycle;
  std::printf("test-hcl: tables loaded in %llu cycles\n", (unsigned long long)load_cycles);

  // Directed: one packet per rule of the first group of each bank
  bench.ready_percent = 100;
  bench.valid_percent = 100;
  for (int bank = 0; bank < 2; ++bank) {
    for (int j = 0; j < 256; ++j) {
      bench.add_packet_for(bank, true, mw_ref::packet_for_rule(bench.bank_rules[bank][j], bench.rng));
    }
  }
  for (int i = 0; i < 600; ++i) {
    int bank = int(bench.random_below(2));
    bench.add_packet_for(bank, true, bench.edge_packet(bank));
  }

  // Values above the last boundary of every group, which has all 512 in use for destinations
  for (int g = 0; g < kGroups; ++g) {
    int top = g * 256;
    for (int j = g * 256; j < (g + 1) * 256; ++j)
      if (bench.bank_rules[0][top].dst < bench.bank_rules[0][j].dst) top = j;
    const HeaderRule& rule = bench.bank_rules[0][top];
    HclPacket packet = mw_ref::packet_for_rule(rule, bench.rng);
    packet.dst = kAllOnes;
    bench.add_packet_for(0, true, packet);
    packet.dst = mw_ref::prefix_high(rule.dst, rule.dst_length);
    mw_ref::address_increment(packet.dst);
    bench.add_packet_for(0, true, packet);
    packet.dst = rule.dst;
    bench.add_packet_for(0, true, packet);
  }
  bench.run_until_idle();

  // Random traffic on both banks with backpressure
  bench.ready_percent = 60;
  bench.valid_percent = 80;
  bench.add_traffic(1000, 3, 60, 5);
  bench.run_until_idle();

  // Throughput: back-to-back packets, no backpressure
  bench.ready_percent = 100;
  bench.valid_percent = 100;
  {
    const int packets = 500;
    bench.token_percent = 0;
    for (int i = 0; i < packets; ++i) bench.add_packet(int(bench.random_below(2)), true, true);
    bench.token_percent = 10;
    uint64_t begin = bench.cycle;
    bench.run_until_idle();
    uint64_t cycles = bench.cycle - begin;
    std::printf("test-hcl: %d packets back to back in %llu cycles\n", packets, (unsigned long long)cycles);
    if (cycles > uint64_t(2 * packets + 60)) bench.fail("throughput below a packet every 2 cycles");
  }

  // Bank 1 rewritten while bank 0 carries traffic
  bench.load(1, sparse);
  bench.ready_percent = 80;
  bench.add_traffic(600, 1, 60, 5);
  bench.run_until_idle();
  bench.add_traffic(600, 3, 60, 5);
  bench.run_until_idle();

  // Reset in mid-traffic, a record in the first cycle after it
  bench.ready_percent = 50;
  bench.add_traffic(400, 3, 60, 5);
  for (int i = 0; i < 300; ++i) bench.step();
  bench.reset(3);
  bench.to_send.clear();
  bench.valid_percent = 100;
  bench.add_traffic(600, 3, 60, 5);
  bench.run_until_idle();
  for (int i = 0; i < 10; ++i) bench.step();

  if (bench.evt_overflow != bench.expected_evt_overflow || bench.evt_ho != bench.expected_evt_ho) {
    std::printf("events: overflow %llu expected %llu, header-only %llu expected %llu\n",
                (unsigned long long)bench.evt_overflow, (unsigned long long)bench.expected_evt_overflow,
                (unsigned long long)bench.evt_ho, (unsigned long long)bench.expected_evt_ho);
    bench.fail("event count mismatch");
  }
  std::printf("test-hcl: %llu records checked, %llu classified, %llu with a list, %llu overflows, %llu header-only\n",
              (unsigned long long)bench.checked, (unsigned long long)bench.classified,
              (unsigned long long)bench.with_list, (unsigned long long)bench.overflows,
              (unsigned long long)bench.ho_matches);
  if (bench.with_list == 0 || bench.overflows == 0 || bench.ho_matches == 0) bench.fail("coverage: a result kind never seen");

  std::printf("PASS test-hcl (%llu cycles)\n", (unsigned long long)bench.cycle);
  bench.top->final();
  return 0;
}
