// Self-test of mw_ref_hcl.h
#include "../mw_ref_hcl.h"

#include "ref_check.h"

using namespace mw_ref;

// Second formulation of a rule match over address ranges, to cross-check the prefix compare
static bool range_match(const HeaderRule& rule, const HclPacket& packet, bool with_flags) {
  if (packet.src < prefix_low(rule.src, rule.src_length) || packet.src > prefix_high(rule.src, rule.src_length))
    return false;
  if (packet.dst < prefix_low(rule.dst, rule.dst_length) || packet.dst > prefix_high(rule.dst, rule.dst_length))
    return false;
  if (packet.sport < rule.sport_lo || packet.sport > rule.sport_hi) return false;
  if (packet.dport < rule.dport_lo || packet.dport > rule.dport_hi) return false;
  if (!rule.proto_any && rule.proto != packet.proto) return false;
  if (with_flags && ((packet.tcp_flags ^ rule.flags_value) & rule.flags_mask) != 0) return false;
  return true;
}

int main() {
  // prefixes
  Address host = ipv4_mapped(10, 1, 2, 3);
  std::pair<Address, int> net = ipv4_prefix(10, 1, 0, 0, 16);
  REF_CHECK(prefix_match(host, net.first, net.second));
  REF_CHECK(!prefix_match(ipv4_mapped(10, 2, 2, 3), net.first, net.second));
  REF_CHECK(prefix_match(host, Address{}, 0));
  std::pair<Address, int> any_v4 = ipv4_prefix(0, 0, 0, 0, 0);
  REF_CHECK_EQ(any_v4.second, 96);
  REF_CHECK(prefix_match(host, any_v4.first, any_v4.second));
  Address v6{};
  v6[0] = 0x20;
  v6[1] = 0x01;
  REF_CHECK(!prefix_match(v6, any_v4.first, any_v4.second));
  REF_CHECK(prefix_match(host, host, 128));

  // fields and flags
  HeaderRule syn;
  syn.dst = ipv4_prefix(192, 168, 0, 0, 16).first;
  syn.dst_length = 112;
  syn.dport_lo = 80;
  syn.dport_hi = 80;
  syn.proto_any = false;
  syn.proto = kProtoTcp;
  syn.flags_value = kTcpSyn;
  syn.flags_mask = kTcpSyn | kTcpAck;
  HclPacket packet;
  packet.src = host;
  packet.dst = ipv4_mapped(192, 168, 4, 4);
  packet.sport = 1234;
  packet.dport = 80;
  packet.proto = kProtoTcp;
  packet.tcp_flags = kTcpSyn;
  REF_CHECK(rule_matches(syn, packet, false));
  REF_CHECK(rule_matches(syn, packet, true));
  packet.tcp_flags = kTcpSyn | kTcpAck;
  REF_CHECK(rule_matches(syn, packet, false));
  REF_CHECK(!rule_matches(syn, packet, true));
  packet.dport = 81;
  REF_CHECK(!rule_matches(syn, packet, false));
  packet.dport = 80;
  packet.proto = kProtoUdp;
  REF_CHECK(!rule_matches(syn, packet, false));
  syn.valid = false;
  packet.proto = kProtoTcp;
  REF_CHECK(!rule_matches(syn, packet, false));

  // frames without an IP header match nothing, other non-flow frames do
  {
    HeaderRule any;
    std::vector<uint8_t> arp(60, 0);
    arp[12] = 0x08;
    arp[13] = 0x06;
    REF_CHECK(!rule_matches(any, hcl_packet(parse_frame(arp)), false));
    std::vector<uint8_t> icmp(60, 0);
    icmp[12] = 0x08;
    icmp[14] = 0x45;
    icmp[17] = 46;
    icmp[23] = 1;
    ParseResult parsed = parse_frame(icmp);
    REF_CHECK_EQ(parsed.pstat, kPstatNonflow);
    REF_CHECK(rule_matches(any, hcl_packet(parsed), true));
    any.sport_lo = 1;
    REF_CHECK(!rule_matches(any, hcl_packet(parsed), true));
  }

  // header list: 20 catch-all rules, the first 16 are listed
  {
    std::vector<HeaderRule> rules(100);
    for (HeaderRule& rule : rules) rule.valid = false;
    for (int i = 0; i < 20; ++i) {
      rules[5 * i].valid = true;
      rules[5 * i].group = uint8_t(i % 16);
    }
    rules[0].group = 7;
    HclResult result = classify(rules, packet);
    REF_CHECK_EQ(result.without_flags.count(), 20u);
    REF_CHECK_EQ(result.list.count, 16);
    REF_CHECK(result.list.overflow);
    REF_CHECK_EQ(result.list.ids[0], 0);
    REF_CHECK_EQ(result.list.ids[15], 75);
    REF_CHECK_EQ(result.list.group, 7);
    rules[80].valid = false;
    rules[85].valid = false;
    rules[90].valid = false;
    rules[95].valid = false;
    result = classify(rules, packet);
    REF_CHECK_EQ(result.list.count, 16);
    REF_CHECK(!result.list.overflow);
    REF_CHECK(!result.header_only.valid);
    REF_CHECK_EQ(result.header_only.verdict, kVerdictPass);

    // header-only actions and the reported rule
    rules[10].actions = 1u << kHoMirror;
    rules[20].actions = 1u << kHoDrop;
    rules[30].actions = 1u << kHoAlert;
    rules[40].actions = (1u << kHoBlock) | (1u << kHoAlert);
    rules[40].flags_mask = kTcpFin;
    rules[40].flags_value = kTcpFin;
    result = classify(rules, packet);
    REF_CHECK(result.header_only.valid);
    REF_CHECK_EQ(result.header_only.actions, (1u << kHoMirror) | (1u << kHoDrop) | (1u << kHoAlert));
    REF_CHECK_EQ(result.header_only.rule, 30);
    REF_CHECK_EQ(result.header_only.verdict, kVerdictDrop);
    REF_CHECK(result.without_flags.test(40));
    REF_CHECK(!result.with_flags.test(40));
    packet.tcp_flags = kTcpFin;
    result = classify(rules, packet);
    REF_CHECK_EQ(result.header_only.actions, 0x0Fu);
    REF_CHECK_EQ(result.header_only.verdict, kVerdictBlock);
    REF_CHECK_EQ(result.header_only.rule, 30);
    rules[30].actions = 0;
    result = classify(rules, packet);
    REF_CHECK_EQ(result.header_only.rule, 40);
    rules[40].actions = 1u << kHoBlock;
    result = classify(rules, packet);
    REF_CHECK_EQ(result.header_only.rule, 10);
  }

  // the DR-12 rule set: distinct fields, at most 513 intervals per field and partition
  {
    std::vector<HeaderRule> rules = generate_header_rules(12);
    REF_CHECK_EQ(rules.size(), 4096u);
    std::set<std::pair<Address, int>> sources, destinations;
    std::set<std::pair<int, int>> sports, dports;
    for (const HeaderRule& rule : rules) {
      sources.insert({rule.src, rule.src_length});
      destinations.insert({rule.dst, rule.dst_length});
      sports.insert({rule.sport_lo, rule.sport_hi});
      dports.insert({rule.dport_lo, rule.dport_hi});
    }
    REF_CHECK_EQ(sources.size(), 4096u);
    REF_CHECK_EQ(destinations.size(), 4096u);
    REF_CHECK_EQ(sports.size(), 4096u);
    REF_CHECK_EQ(dports.size(), 4096u);
    int widest = 0;
    for (int partition = 0; partition < kHeaderPartitions; ++partition)
      for (int field = 0; field < 4; ++field) widest = std::max(widest, interval_count(rules, partition, field));
    REF_CHECK(widest <= kIntervalsMax);
    REF_CHECK(widest > 400);
    std::printf("DR-12 rule set, seed 12: at most %d intervals in one field of one partition\n", widest);

    std::vector<HeaderRule> again = generate_header_rules(12);
    bool same = true;
    for (size_t i = 0; i < rules.size(); ++i)
      same = same && rules[i].src == again[i].src && rules[i].dport_hi == again[i].dport_hi &&
             rules[i].actions == again[i].actions;
    REF_CHECK(same);

    std::mt19937_64 rng(99);
    int mismatches = 0;
    int own_rule_missed = 0;
    size_t listed = 0;
    for (int n = 0; n < 300; ++n) {
      int target = int(rng_below(rng, 4096));
      HclPacket probe = packet_for_rule(rules[target], rng);
      if (n % 3 == 0) probe.src = packet_for_rule(rules[rng_below(rng, 4096)], rng).src;
      MatchVector plain = match_vector(rules, probe, false);
      MatchVector flagged = match_vector(rules, probe, true);
      for (int id = 0; id < 4096; ++id) {
        if (plain.test(id) != range_match(rules[id], probe, false)) ++mismatches;
        if (flagged.test(id) != range_match(rules[id], probe, true)) ++mismatches;
      }
      if (n % 3 != 0 && !plain.test(target)) ++own_rule_missed;
      listed += plain.count();
    }
    REF_CHECK_EQ(mismatches, 0);
    REF_CHECK_EQ(own_rule_missed, 0);
    std::printf("300 probe packets: %zu matching rules in all\n", listed);
  }

  // dense rule set: long header lists and overflow
  {
    std::vector<HeaderRule> rules = generate_header_rules(5, 4096, true);
    std::mt19937_64 rng(5);
    int mismatches = 0;
    int overflows = 0;
    size_t listed = 0;
    for (int n = 0; n < 200; ++n) {
      HclPacket probe = packet_for_rule(rules[rng_below(rng, 4096)], rng);
      HclResult result = classify(rules, probe);
      for (int id = 0; id < 4096; ++id) {
        if (result.without_flags.test(id) != range_match(rules[id], probe, false)) ++mismatches;
        if (result.with_flags.test(id) != range_match(rules[id], probe, true)) ++mismatches;
      }
      int expected_count = int(std::min<size_t>(result.without_flags.count(), 16));
      if (result.list.count != expected_count) ++mismatches;
      if (result.list.overflow != (result.without_flags.count() > 16)) ++mismatches;
      overflows += result.list.overflow ? 1 : 0;
      listed += result.without_flags.count();
    }
    REF_CHECK_EQ(mismatches, 0);
    REF_CHECK(overflows > 0 && overflows < 200);
    std::printf("dense set, 200 probes: %zu matching rules, %d header-list overflows\n", listed, overflows);
  }

  return ref_result("test-ref hcl");
}
