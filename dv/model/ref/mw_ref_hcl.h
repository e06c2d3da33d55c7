// Reference header classification: match vectors, header list, header-only actions
#pragma once

#include <algorithm>
#include <array>
#include <bitset>
#include <cstdint>
#include <random>
#include <set>
#include <utility>
#include <vector>

#include "mw_ref_crc.h"
#include "mw_ref_parse.h"

namespace mw_ref {

constexpr int kHeaderRules = 4096;
constexpr int kHeaderPartitions = 16;
constexpr int kPartitionRules = 256;
constexpr int kHeaderListMax = 16;
constexpr int kIntervalsMax = 513;

// Header-only action bits, as the HCL_ACTION table numbers them
constexpr int kHoDrop = 0;
constexpr int kHoBlock = 1;
constexpr int kHoAlert = 2;
constexpr int kHoMirror = 3;

constexpr int kVerdictPass = 0;
constexpr int kVerdictDrop = 1;
constexpr int kVerdictBlock = 2;

constexpr uint8_t kTcpFin = 0x01;
constexpr uint8_t kTcpSyn = 0x02;
constexpr uint8_t kTcpRst = 0x04;
constexpr uint8_t kTcpPsh = 0x08;
constexpr uint8_t kTcpAck = 0x10;

struct HeaderRule {
  bool valid = true;
  Address src{};
  int src_length = 0;
  Address dst{};
  int dst_length = 0;
  uint16_t sport_lo = 0;
  uint16_t sport_hi = 0xFFFF;
  uint16_t dport_lo = 0;
  uint16_t dport_hi = 0xFFFF;
  bool proto_any = true;
  uint8_t proto = 0;
  uint8_t flags_value = 0;
  uint8_t flags_mask = 0;
  uint8_t group = 0;
  uint8_t actions = 0;
};

// The START fields the classifier reads. A frame without an IP header matches no rule.
struct HclPacket {
  bool ip_valid = true;
  Address src{};
  Address dst{};
  uint16_t sport = 0;
  uint16_t dport = 0;
  uint8_t proto = 0;
  uint8_t tcp_flags = 0;
};

inline HclPacket hcl_packet(const ParseResult& parsed) {
  HclPacket packet;
  packet.ip_valid = parsed.ip_version != 0;
  packet.src = parsed.key.src;
  packet.dst = parsed.key.dst;
  packet.sport = parsed.key.sport;
  packet.dport = parsed.key.dport;
  packet.proto = parsed.key.proto;
  packet.tcp_flags = parsed.tcp_flags;
  return packet;
}

// IPv4 prefix a.b.c.d/length as ::ffff:a.b.c.d/(96 + length)
inline std::pair<Address, int> ipv4_prefix(uint8_t a, uint8_t b, uint8_t c, uint8_t d, int length) {
  return {ipv4_mapped(a, b, c, d), 96 + length};
}

inline bool prefix_match(const Address& address, const Address& prefix, int length) {
  for (int i = 0; i < length; ++i) {
    int bit = 127 - i;
    if (address_bit(address, bit) != address_bit(prefix, bit)) return false;
  }
  return true;
}

inline bool rule_matches(const HeaderRule& rule, const HclPacket& packet, bool with_flags) {
  if (!rule.valid || !packet.ip_valid) return false;
  if (!prefix_match(packet.src, rule.src, rule.src_length)) return false;
  if (!prefix_match(packet.dst, rule.dst, rule.dst_length)) return false;
  if (packet.sport < rule.sport_lo || packet.sport > rule.sport_hi) return false;
  if (packet.dport < rule.dport_lo || packet.dport > rule.dport_hi) return false;
  if (!rule.proto_any && packet.proto != rule.proto) return false;
  if (with_flags && (packet.tcp_flags & rule.flags_mask) != (rule.flags_value & rule.flags_mask)) return false;
  return true;
}

// Bit h set when header rule h matches
using MatchVector = std::bitset<kHeaderRules>;

inline MatchVector match_vector(const std::vector<HeaderRule>& rules, const HclPacket& packet, bool with_flags) {
  MatchVector vector;
  for (size_t id = 0; id < rules.size() && id < size_t(kHeaderRules); ++id)
    if (rule_matches(rules[id], packet, with_flags)) vector.set(id);
  return vector;
}

// First 16 matching IDs, lowest first, and the rule group of the first one
struct HeaderList {
  int count = 0;
  bool overflow = false;
  std::array<uint16_t, kHeaderListMax> ids{};
  uint8_t group = 0;
};

inline HeaderList header_list(const std::vector<HeaderRule>& rules, const MatchVector& without_flags) {
  HeaderList list;
  for (int id = 0; id < kHeaderRules; ++id) {
    if (!without_flags.test(id)) continue;
    if (list.count == kHeaderListMax) {
      list.overflow = true;
      break;
    }
    list.ids[list.count++] = static_cast<uint16_t>(id);
  }
  if (list.count > 0) list.group = rules[list.ids[0]].group;
  return list;
}

// Header-only result from the vector with flags. The reported rule is the lowest matching ID
// with the alert bit, or when no matching rule alerts, the lowest matching ID with any action.
struct HeaderOnly {
  uint8_t actions = 0;
  bool valid = false;
  uint16_t rule = 0;
  int verdict = kVerdictPass;
};

inline HeaderOnly header_only(const std::vector<HeaderRule>& rules, const MatchVector& with_flags) {
  HeaderOnly result;
  int alert_rule = -1;
  int action_rule = -1;
  for (int id = 0; id < kHeaderRules && id < int(rules.size()); ++id) {
    if (!with_flags.test(id)) continue;
    uint8_t actions = rules[id].actions & 0x0F;
    result.actions |= actions;
    if (actions != 0 && action_rule < 0) action_rule = id;
    if (((actions >> kHoAlert) & 1) && alert_rule < 0) alert_rule = id;
  }
  result.valid = result.actions != 0;
  if (alert_rule >= 0)
    result.rule = static_cast<uint16_t>(alert_rule);
  else if (action_rule >= 0)
    result.rule = static_cast<uint16_t>(action_rule);
  if ((result.actions >> kHoBlock) & 1)
    result.verdict = kVerdictBlock;
  else if ((result.actions >> kHoDrop) & 1)
    result.verdict = kVerdictDrop;
  return result;
}

// Everything the classifier writes into START for one packet
struct HclResult {
  MatchVector without_flags;
  MatchVector with_flags;
  HeaderList list;
  HeaderOnly header_only;
};

inline HclResult classify(const std::vector<HeaderRule>& rules, const HclPacket& packet) {
  HclResult result;
  result.without_flags = match_vector(rules, packet, false);
  result.with_flags = match_vector(rules, packet, true);
  result.list = header_list(rules, result.without_flags);
  result.header_only = header_only(rules, result.with_flags);
  return result;
}

// Address ranges of prefixes, for the interval count
inline Address prefix_low(const Address& prefix, int length) {
  Address low = prefix;
  for (int bit = 0; bit < 128 - length; ++bit) low[15 - bit / 8] &= static_cast<uint8_t>(~(1u << (bit % 8)));
  return low;
}

inline Address prefix_high(const Address& prefix, int length) {
  Address high = prefix;
  for (int bit = 0; bit < 128 - length; ++bit) high[15 - bit / 8] |= static_cast<uint8_t>(1u << (bit % 8));
  return high;
}

// Adds one; returns false on wrap past all ones
inline bool address_increment(Address& address) {
  for (int i = 15; i >= 0; --i) {
    if (++address[i] != 0) return true;
  }
  return false;
}

// Elementary intervals of one field (0 source, 1 destination address, 2 source, 3 destination
// port) over the rules of one partition of 256 IDs
inline int interval_count(const std::vector<HeaderRule>& rules, int partition, int field) {
  std::set<Address> address_bounds;
  std::set<uint32_t> port_bounds;
  for (int id = partition * kPartitionRules; id < (partition + 1) * kPartitionRules && id < int(rules.size()); ++id) {
    const HeaderRule& rule = rules[id];
    if (!rule.valid) continue;
    if (field < 2) {
      const Address& prefix = field == 0 ? rule.src : rule.dst;
      int length = field == 0 ? rule.src_length : rule.dst_length;
      Address low = prefix_low(prefix, length);
      Address above = prefix_high(prefix, length);
      if (low != Address{}) address_bounds.insert(low);
      if (address_increment(above)) address_bounds.insert(above);
    } else {
      uint32_t lo = field == 2 ? rule.sport_lo : rule.dport_lo;
      uint32_t hi = field == 2 ? rule.sport_hi : rule.dport_hi;
      if (lo != 0) port_bounds.insert(lo);
      if (hi != 0xFFFF) port_bounds.insert(hi + 1);
    }
  }
  return 1 + int(field < 2 ? address_bounds.size() : port_bounds.size());
}

// Random rule sets. Raw mt19937_64 output is the same on every standard library, the
// distributions are not, so they are avoided.
inline uint64_t rng_below(std::mt19937_64& rng, uint64_t bound) { return rng() % bound; }

// Dense prefixes and ranges are short and wide, so that many rules match one packet
inline Address random_prefix(std::mt19937_64& rng, int& length, bool dense) {
  Address address{};
  if (rng_below(rng, 2) == 0) {
    length = dense ? 96 + int(rng_below(rng, 13)) : 96 + 8 + int(rng_below(rng, 25));
    address = ipv4_mapped(uint8_t(rng()), uint8_t(rng()), uint8_t(rng()), uint8_t(rng()));
  } else {
    length = dense ? int(rng_below(rng, 17)) : 16 + int(rng_below(rng, 113));
    for (uint8_t& byte : address) byte = uint8_t(rng());
  }
  return prefix_low(address, length);
}

inline std::pair<uint16_t, uint16_t> random_range(std::mt19937_64& rng, bool dense) {
  uint32_t lo = uint32_t(rng_below(rng, 65536));
  uint32_t width = 0;
  if (dense) lo &= 0x0FFF;
  switch (dense ? 3 : rng_below(rng, 4)) {
    case 0: width = 0; break;
    case 1: width = uint32_t(rng_below(rng, 16)); break;
    case 2: width = uint32_t(rng_below(rng, 1024)); break;
    default: width = uint32_t(rng_below(rng, 65536)); break;
  }
  uint32_t hi = std::min<uint32_t>(lo + width, 0xFFFF);
  return {uint16_t(lo), uint16_t(hi)};
}

// 4,096 rules in 16 partitions of 256 (by ID). Unless dense, every source prefix, destination
// prefix, source range and destination range is distinct over the whole set.
inline std::vector<HeaderRule> generate_header_rules(uint64_t seed, int count = kHeaderRules, bool dense = false) {
  std::mt19937_64 rng(seed);
  std::set<std::pair<Address, int>> src_used, dst_used;
  std::set<std::pair<uint16_t, uint16_t>> sport_used, dport_used;
  std::vector<HeaderRule> rules(count);
  for (HeaderRule& rule : rules) {
    do rule.src = random_prefix(rng, rule.src_length, dense);
    while (!src_used.insert({rule.src, rule.src_length}).second && !dense);
    do rule.dst = random_prefix(rng, rule.dst_length, dense);
    while (!dst_used.insert({rule.dst, rule.dst_length}).second && !dense);
    std::pair<uint16_t, uint16_t> range;
    do range = random_range(rng, dense);
    while (!sport_used.insert(range).second && !dense);
    rule.sport_lo = range.first;
    rule.sport_hi = range.second;
    do range = random_range(rng, dense);
    while (!dport_used.insert(range).second && !dense);
    rule.dport_lo = range.first;
    rule.dport_hi = range.second;
    uint64_t proto_pick = rng_below(rng, 10);
    rule.proto_any = proto_pick < 5;
    rule.proto = proto_pick < 5 ? 0 : (proto_pick < 8 ? kProtoTcp : kProtoUdp);
    if (rng_below(rng, 5) == 0) {
      rule.flags_mask = uint8_t(rng()) & (kTcpSyn | kTcpAck | kTcpFin | kTcpRst);
      rule.flags_value = uint8_t(rng()) & rule.flags_mask;
    }
    rule.group = uint8_t(rng_below(rng, 16));
    for (int action = 0; action < 4; ++action)
      if (rng_below(rng, 8) == 0) rule.actions |= uint8_t(1u << action);
  }
  return rules;
}

// A packet that falls inside one rule (other rules may match it as well)
inline HclPacket packet_for_rule(const HeaderRule& rule, std::mt19937_64& rng) {
  HclPacket packet;
  auto inside = [&](const Address& prefix, int length) {
    Address address = prefix;
    for (int bit = 0; bit < 128 - length; ++bit)
      if (rng_below(rng, 2)) address[15 - bit / 8] ^= uint8_t(1u << (bit % 8));
    return address;
  };
  packet.src = inside(rule.src, rule.src_length);
  packet.dst = inside(rule.dst, rule.dst_length);
  packet.sport = uint16_t(rule.sport_lo + rng_below(rng, uint64_t(rule.sport_hi - rule.sport_lo) + 1));
  packet.dport = uint16_t(rule.dport_lo + rng_below(rng, uint64_t(rule.dport_hi - rule.dport_lo) + 1));
  packet.proto = rule.proto_any ? (rng_below(rng, 2) ? kProtoTcp : kProtoUdp) : rule.proto;
  packet.tcp_flags = uint8_t(rng());
  if (rng_below(rng, 2)) packet.tcp_flags = uint8_t((packet.tcp_flags & ~rule.flags_mask) | rule.flags_value);
  return packet;
}

}  // namespace mw_ref
