// Self-test of mw_ref_rule.h
#include "../mw_ref_rule.h"

#include <random>

#include "ref_check.h"

using namespace mw_ref;

// Second formulation: a rule matches when some event names one of its contents and, at that
// event, every content of the rule occurred before the packet or at or before that event
static std::vector<uint32_t> matched_by_prefix(const std::vector<Rule>& rules, const std::set<uint16_t>& before,
                                               const std::set<uint16_t>& header_list,
                                               const std::vector<ContentEvent>& events) {
  std::vector<uint32_t> matched;
  for (uint32_t id = 0; id < rules.size(); ++id) {
    const Rule& rule = rules[id];
    if (rule.contents.empty() || !header_list.count(rule.header_id)) continue;
    std::set<uint16_t> seen = before;
    bool hit = false;
    for (const ContentEvent& event : events) {
      seen.insert(event.content);
      bool named = std::find(rule.contents.begin(), rule.contents.end(), event.content) != rule.contents.end();
      bool all = true;
      for (uint16_t content : rule.contents) all = all && seen.count(content);
      hit = hit || (named && all);
    }
    if (hit) matched.push_back(id);
  }
  return matched;
}

// Brute force over every assignment of occurrences to the rule's contents, with the modifier
// arithmetic written out on start offsets
static bool positions_fit(const Rule& rule, const std::map<uint16_t, uint32_t>& lengths,
                          const std::vector<std::vector<int64_t>>& ends, size_t index, int64_t previous_end) {
  if (index == rule.contents.size()) return true;
  for (int64_t end : ends[index]) {
    int64_t length = lengths.count(rule.contents[index]) ? lengths.at(rule.contents[index]) : 1;
    int64_t start = end - length + 1;
    const Modifier& mod = rule.modifiers[index];
    int64_t window_start = (mod.flags & kModOffset) ? mod.offset : 0;
    bool fits = start >= window_start;
    if (mod.flags & kModDepth) fits = fits && end < window_start + int64_t(mod.depth);
    if (mod.flags & kModDistance) fits = fits && start - (previous_end + 1) >= int64_t(mod.distance);
    if (mod.flags & kModWithin) fits = fits && end - previous_end <= int64_t(mod.within);
    if (fits && positions_fit(rule, lengths, ends, index + 1, end)) return true;
  }
  return false;
}

static std::vector<uint32_t> matched_by_assignment(const RuleSet& rule_set, const FlowRuleState& flow,
                                                   const std::vector<ContentEvent>& events) {
  std::set<uint32_t> matched;
  std::vector<SetEntry> set = flow.set;
  for (const ContentEvent& event : events) {
    bool keep = rule_set.positional.count(event.content) || !set_holds(set, event.content);
    if (keep && set.size() < size_t(kSetEntries)) set.push_back({event.content, event.end_offset});
    for (uint32_t id = 0; id < rule_set.rules.size(); ++id) {
      const Rule& rule = rule_set.rules[id];
      if (std::find(rule.contents.begin(), rule.contents.end(), event.content) == rule.contents.end()) continue;
      if (!header_listed(flow, rule.header_id)) continue;
      std::vector<std::vector<int64_t>> ends(rule.contents.size());
      for (size_t i = 0; i < rule.contents.size(); ++i) {
        for (const SetEntry& entry : set)
          if (entry.content == rule.contents[i]) ends[i].push_back(entry.end_offset);
        if (rule.contents[i] == event.content) ends[i].push_back(event.end_offset);
      }
      Rule plain = rule;
      if (plain.modifiers.empty()) plain.modifiers.resize(plain.contents.size());
      if (positions_fit(plain, rule_set.lengths, ends, 0, -1)) matched.insert(id);
    }
  }
  return std::vector<uint32_t>(matched.begin(), matched.end());
}

int main() {
  const uint8_t alert = 1u << kActionAlertBit;
  const uint8_t mirror = 1u << kActionMirrorBit;
  std::vector<Rule> rules = {
      {kRuleVerdictDrop, 5, {10, 11}},           // 0
      {uint8_t(kRuleVerdictPass | alert), 5, {11}},  // 1
      {kRuleVerdictBlock, 7, {12}},              // 2
      {uint8_t(kRuleVerdictBlock | mirror), 5, {}},  // 3
      {uint8_t(kRuleVerdictDrop | alert), 5, {12, 13}},  // 4
      {kRuleVerdictPass, 6, {20, 20}},           // 5
  };
  RuleSet rule_set = make_rule_set(rules, {20});
  REF_CHECK_EQ(rule_set.list_of(11).size(), 2u);
  REF_CHECK_EQ(rule_set.list_of(20).size(), 1u);
  REF_CHECK_EQ(rule_set.list_of(99).size(), 0u);

  FlowRuleState flow;
  flow.header_count = 2;
  flow.header_ids[0] = 5;
  flow.header_ids[1] = 6;

  // contents over two packets
  PacketRuleResult first = evaluate_packet(rule_set, flow, {{10, 100}});
  REF_CHECK(first.matched.empty());
  REF_CHECK_EQ(first.checks.size(), 1u);
  REF_CHECK_EQ(first.checks[0], 1);
  REF_CHECK(!first.valid);
  REF_CHECK_EQ(first.action, 0u);
  commit_packet(flow, first);
  PacketRuleResult second = evaluate_packet(rule_set, flow, {{11, 200}, {12, 210}});
  REF_CHECK((second.matched == std::vector<uint32_t>{0, 1}));
  REF_CHECK_EQ(second.checks[0], 2);
  REF_CHECK_EQ(second.checks[1], 2);
  REF_CHECK_EQ(second.verdict, kRuleVerdictDrop);
  REF_CHECK_EQ(second.rule, 0u);
  REF_CHECK(second.alert_valid);
  REF_CHECK_EQ(second.alert_rule, 1u);
  REF_CHECK_EQ(second.action, kRuleVerdictDrop | alert);

  // a frame error leaves no trace: the same packet again without the commit
  PacketRuleResult again = evaluate_packet(rule_set, flow, {{13, 300}});
  REF_CHECK(again.matched.empty());
  commit_packet(flow, second);
  again = evaluate_packet(rule_set, flow, {{13, 300}});
  REF_CHECK((again.matched == std::vector<uint32_t>{4}));
  REF_CHECK_EQ(again.alert_rule, 4u);

  // inserts of the current packet count, in event order
  FlowRuleState fresh;
  fresh.header_count = 1;
  fresh.header_ids[0] = 5;
  PacketRuleResult both = evaluate_packet(rule_set, fresh, {{11, 5}, {10, 9}});
  REF_CHECK((both.matched == std::vector<uint32_t>{0, 1}));
  REF_CHECK_EQ(both.set.size(), 2u);

  // header outside the list, block outranks drop
  PacketRuleResult block = evaluate_packet(rule_set, fresh, {{12, 1}});
  REF_CHECK(block.matched.empty());
  fresh.header_ids[1] = 7;
  fresh.header_count = 2;
  block = evaluate_packet(rule_set, fresh, {{10, 1}, {11, 2}, {12, 3}});
  REF_CHECK((block.matched == std::vector<uint32_t>{0, 1, 2}));
  REF_CHECK_EQ(block.verdict, kRuleVerdictBlock);
  REF_CHECK_EQ(block.rule, 2u);
  REF_CHECK_EQ(block.action, kRuleVerdictBlock | alert);

  // first entry kept, positional content keeps every occurrence
  PacketRuleResult repeats = evaluate_packet(rule_set, flow, {{10, 500}, {20, 510}, {20, 520}});
  REF_CHECK_EQ(repeats.set.size(), 5u);
  REF_CHECK((repeats.set[0] == SetEntry{10, 100}));
  REF_CHECK((repeats.set[3] == SetEntry{20, 510}));
  REF_CHECK((repeats.set[4] == SetEntry{20, 520}));
  REF_CHECK((repeats.matched == std::vector<uint32_t>{0, 5}));
  REF_CHECK_EQ(repeats.checks[1], 1);

  // a 33rd entry overflows; the event's own content still counts in its checks
  std::vector<ContentEvent> many;
  for (uint16_t content = 100; content < 132; ++content) many.push_back({content, content});
  many.push_back({11, 999});
  FlowRuleState full;
  full.header_count = 1;
  full.header_ids[0] = 5;
  PacketRuleResult overflow = evaluate_packet(rule_set, full, many);
  REF_CHECK(overflow.set_overflow);
  REF_CHECK_EQ(overflow.set.size(), 32u);
  REF_CHECK((overflow.matched == std::vector<uint32_t>{1}));
  commit_packet(full, overflow);
  REF_CHECK(full.set_overflow);
  clear_set(full);
  REF_CHECK(full.set.empty() && !full.set_overflow);

  // verdict ranking
  REF_CHECK_EQ(verdict_max(kRuleVerdictDrop, kRuleVerdictBlock), kRuleVerdictBlock);
  REF_CHECK_EQ(verdict_max(kRuleVerdictPass, kRuleVerdictDrop), kRuleVerdictDrop);
  REF_CHECK_EQ(verdict_max(kRuleVerdictPass, 3), kRuleVerdictPass);

  // random cross-check against the second formulation, no overflow
  std::mt19937_64 rng(6);
  int mismatches = 0;
  long total_checks = 0;
  for (int n = 0; n < 500; ++n) {
    std::vector<Rule> random_rules(40);
    for (Rule& rule : random_rules) {
      rule.action = uint8_t(rng() % 16);
      rule.header_id = uint16_t(rng() % 4);
      int count = int(rng() % 4);
      for (int i = 0; i < count; ++i) rule.contents.push_back(uint16_t(rng() % 12));
    }
    RuleSet random_set = make_rule_set(random_rules);
    FlowRuleState state;
    state.header_count = 2;
    state.header_ids[0] = 0;
    state.header_ids[1] = uint16_t(1 + rng() % 3);
    std::set<uint16_t> before;
    for (int i = 0; i < int(rng() % 4); ++i) {
      uint16_t content = uint16_t(rng() % 12);
      if (before.insert(content).second) state.set.push_back({content, 0});
    }
    std::vector<ContentEvent> events;
    for (int i = 0; i < 6; ++i) events.push_back({uint16_t(rng() % 12), uint32_t(i)});
    PacketRuleResult result = evaluate_packet(random_set, state, events);
    std::set<uint16_t> header_list = {state.header_ids[0], state.header_ids[1]};
    if (result.matched != matched_by_prefix(random_rules, before, header_list, events)) ++mismatches;
    for (size_t i = 0; i < events.size(); ++i) {
      int expected_checks = 0;
      for (const Rule& rule : random_rules)
        expected_checks += std::find(rule.contents.begin(), rule.contents.end(), events[i].content) !=
                           rule.contents.end();
      if (result.checks[i] != expected_checks) ++mismatches;
      total_checks += result.checks[i];
    }
  }
  REF_CHECK_EQ(mismatches, 0);
  std::printf("500 random packets: %ld rule checks\n", total_checks);

  // positional: A at 0, A at 500 and B at 506 (both 4 bytes)
  {
    Modifier first_20;
    first_20.flags = kModDepth;
    first_20.depth = 20;
    Modifier after_a;
    after_a.flags = kModWithin;
    after_a.within = 10;
    Modifier none;
    std::vector<Rule> positional_rules = {
        {kRuleVerdictDrop, 5, {30, 31}, {first_20, none}},    // A in the first 20 bytes, B anywhere
        {kRuleVerdictDrop, 5, {30, 31}, {none, after_a}},     // B within 10 bytes after A
        {kRuleVerdictDrop, 5, {30, 31}, {none, first_20}},    // B in the first 20 bytes
    };
    RuleSet positional_set = make_rule_set(positional_rules, {30, 31}, {}, {{30, 4}, {31, 4}});
    FlowRuleState state;
    state.header_count = 1;
    state.header_ids[0] = 5;
    PacketRuleResult result = evaluate_packet(positional_set, state, {{30, 3}, {30, 503}, {31, 509}});
    REF_CHECK((result.matched == std::vector<uint32_t>{0, 1}));
    REF_CHECK_EQ(result.set.size(), 3u);

    // offset, depth, distance and within at their edges
    Modifier window;
    window.flags = kModOffset | kModDepth;
    window.offset = 10;
    window.depth = 8;  // the string lies in bytes 10 to 17
    Modifier gap;
    gap.flags = kModDistance | kModWithin;
    gap.distance = 2;
    gap.within = 9;  // starts 2 or more bytes after A, ends at most 9 bytes after A's end
    std::vector<Rule> edge_rules = {{kRuleVerdictDrop, 5, {40}, {window}}, {kRuleVerdictDrop, 5, {41, 42}, {none, gap}}};
    RuleSet edge_set = make_rule_set(edge_rules, {40, 41, 42}, {}, {{40, 4}, {41, 4}, {42, 4}});
    REF_CHECK(evaluate_packet(edge_set, state, {{40, 13}}).matched.size() == 1);   // 10 to 13
    REF_CHECK(evaluate_packet(edge_set, state, {{40, 17}}).matched.size() == 1);   // 14 to 17
    REF_CHECK(evaluate_packet(edge_set, state, {{40, 12}}).matched.empty());       // 9 to 12
    REF_CHECK(evaluate_packet(edge_set, state, {{40, 18}}).matched.empty());       // 15 to 18
    REF_CHECK(evaluate_packet(edge_set, state, {{41, 103}, {42, 109}}).matched.size() == 1);  // start 106
    REF_CHECK(evaluate_packet(edge_set, state, {{41, 103}, {42, 112}}).matched.size() == 1);  // end 112
    REF_CHECK(evaluate_packet(edge_set, state, {{41, 103}, {42, 108}}).matched.empty());      // start 105
    REF_CHECK(evaluate_packet(edge_set, state, {{41, 103}, {42, 113}}).matched.empty());      // end 113
    REF_CHECK(evaluate_packet(edge_set, state, {{42, 109}, {41, 103}}).matched.size() == 1);  // order of events is free
  }

  // shared content: 135 rules on one header cost group checks plus the rules about to match
  {
    std::vector<Rule> shared_rules;
    for (uint16_t i = 0; i < 135; ++i) shared_rules.push_back({kRuleVerdictDrop, 9, {50, uint16_t(1000 + i)}});
    for (uint16_t header = 10; header < 25; ++header) shared_rules.push_back({kRuleVerdictPass, header, {50}});
    RuleSet shared_set = make_rule_set(shared_rules, {}, {50});
    FlowRuleState state;
    state.header_count = 1;
    state.header_ids[0] = 9;
    PacketRuleResult lone = evaluate_packet(shared_set, state, {{50, 10}});
    REF_CHECK(lone.matched.empty());
    REF_CHECK_EQ(lone.checks[0], 0);
    REF_CHECK_EQ(lone.group_checks[0], 10);  // one index read, 9 group lines
    PacketRuleResult pair = evaluate_packet(shared_set, state, {{1007, 10}, {50, 20}});
    REF_CHECK((pair.matched == std::vector<uint32_t>{7}));
    REF_CHECK_EQ(pair.checks[0], 1);
    REF_CHECK_EQ(pair.checks[1], 1);
    state.header_count = 16;
    for (int i = 1; i < 16; ++i) state.header_ids[i] = uint16_t(9 + i);
    PacketRuleResult wide = evaluate_packet(shared_set, state, {{50, 20}});
    REF_CHECK_EQ(wide.matched.size(), 15u);
    REF_CHECK_EQ(wide.group_checks[0], 16 + 9 + 15);
    REF_CHECK_EQ(wide.checks[0], 15);
  }

  // random cross-check of modifiers and shared groups against brute force
  int positional_mismatches = 0;
  int positional_matches = 0;
  for (int n = 0; n < 2000; ++n) {
    std::vector<Rule> random_rules(24);
    std::map<uint16_t, uint32_t> lengths;
    for (uint16_t content = 0; content < 8; ++content) lengths[content] = uint32_t(4 + rng() % 6);
    for (Rule& rule : random_rules) {
      rule.action = uint8_t(rng() % 16);
      rule.header_id = uint16_t(rng() % 3);
      int count = int(1 + rng() % 3);
      for (int i = 0; i < count; ++i) {
        rule.contents.push_back(uint16_t(rng() % 8));
        Modifier mod;
        mod.flags = uint8_t(rng() % 16);
        mod.offset = uint32_t(rng() % 40);
        mod.depth = uint32_t(4 + rng() % 40);
        mod.distance = uint32_t(rng() % 20);
        mod.within = uint32_t(rng() % 40);
        rule.modifiers.push_back(mod);
      }
      if (rng() % 4 == 0) rule.modifiers.clear();
    }
    std::set<uint16_t> positional, shared;
    for (uint16_t content = 0; content < 8; ++content) {
      if (rng() % 2) positional.insert(content);
      if (rng() % 3 == 0) shared.insert(content);
    }
    RuleSet random_set = make_rule_set(random_rules, positional, shared, lengths);
    RuleSet unshared_set = make_rule_set(random_rules, positional, {}, lengths);
    FlowRuleState state;
    state.header_count = 2;
    state.header_ids[0] = 0;
    state.header_ids[1] = uint16_t(1 + rng() % 2);
    std::vector<ContentEvent> events;
    uint32_t offset = 0;
    for (int i = 0; i < 10; ++i) {
      offset += uint32_t(rng() % 12);
      events.push_back({uint16_t(rng() % 8), offset + 8});
    }
    PacketRuleResult result = evaluate_packet(random_set, state, events);
    PacketRuleResult unshared = evaluate_packet(unshared_set, state, events);
    if (result.matched != matched_by_assignment(random_set, state, events)) ++positional_mismatches;
    if (result.matched != unshared.matched) ++positional_mismatches;
    positional_matches += int(result.matched.size());
  }
  REF_CHECK_EQ(positional_mismatches, 0);
  REF_CHECK(positional_matches > 1000);
  std::printf("2000 random positional packets: %d rule matches\n", positional_matches);

  // keep modes against a set that keeps every occurrence: the same matches over three packets,
  // with the flow's stream placed anywhere from 0 to just before the 4 GiB wrap
  int keep_mismatches = 0, keep_matches = 0, kept_fewer = 0;
  for (int n = 0; n < 2000; ++n) {
    std::vector<Rule> random_rules(16);
    std::map<uint16_t, uint32_t> lengths;
    for (uint16_t content = 0; content < 8; ++content) lengths[content] = uint32_t(4 + rng() % 6);
    for (Rule& rule : random_rules) {
      rule.header_id = uint16_t(rng() % 3);
      int count = int(1 + rng() % 3);
      for (int i = 0; i < count; ++i) {
        rule.contents.push_back(uint16_t(rng() % 8));
        Modifier mod;
        mod.flags = uint8_t(rng() % 16);
        mod.offset = uint32_t(rng() % 40);
        mod.depth = uint32_t(4 + rng() % 60);
        mod.distance = uint32_t(rng() % 20);
        mod.within = uint32_t(rng() % 40);
        rule.modifiers.push_back(mod);
      }
      if (rng() % 4 == 0) rule.modifiers.clear();
    }
    RuleSet kept = make_rule_set(random_rules, {}, {}, lengths);
    kept.keep_modes = true;
    RuleSet every = kept;
    for (uint16_t content = 0; content < 8; ++content) every.keep[content] = KeepMode{Keep::kEvery};
    FlowRuleState a, b;
    a.header_count = b.header_count = 2;
    a.header_ids[0] = b.header_ids[0] = 0;
    a.header_ids[1] = b.header_ids[1] = uint16_t(1 + rng() % 2);
    uint32_t offset = rng() % 2 ? 0 : uint32_t(0xFFFFFF00u + rng() % 64);
    for (int packet = 0; packet < 3; ++packet) {
      PacketScan scan{offset, 0};
      std::vector<ContentEvent> events;
      uint32_t at = offset;
      for (int i = 0; i < 7; ++i) {
        at += uint32_t(rng() % 14);
        events.push_back({uint16_t(rng() % 8), at + 9});
      }
      scan.scan_length = at + 20 - offset;
      PacketRuleResult x = evaluate_packet(kept, a, events, scan);
      PacketRuleResult y = evaluate_packet(every, b, events, scan);
      if (x.matched != y.matched || x.set_overflow || y.set_overflow) ++keep_mismatches;
      kept_fewer += x.set.size() < y.set.size();
      keep_matches += int(x.matched.size());
      commit_packet(a, x);
      commit_packet(b, y);
      offset += scan.scan_length;
    }
  }
  REF_CHECK_EQ(keep_mismatches, 0);
  REF_CHECK(keep_matches > 1000 && kept_fewer > 1000);
  std::printf("2000 random flows under keep modes: %d rule matches, %d packets with a smaller set\n", keep_matches,
              kept_fewer);

  // keep first below the wrap: "A depth 100, then B" and "A, then C distance 5". The entry of
  // A at 50 stays when A recurs 1.5 GiB later, so B at 0x60001000 still completes the first rule.
  Modifier none;
  Modifier after{kModDistance, 0, 0, 0, 0};
  {
    Modifier shallow{kModDepth, 0, 100, 0, 0};
    Modifier five{kModDistance, 0, 0, 5, 0};
    RuleSet first_kept = make_rule_set({{kRuleVerdictDrop, 0, {60, 61}, {shallow, none}},
                                        {kRuleVerdictDrop, 0, {60, 62}, {none, five}}},
                                       {}, {}, {{60, 4}, {61, 4}, {62, 4}});
    first_kept.keep_modes = true;
    REF_CHECK(first_kept.keep.at(60).keep == Keep::kFirst && !first_kept.keep.at(60).limit_valid);
    FlowRuleState state;
    state.header_count = 1;
    PacketRuleResult early = evaluate_packet(first_kept, state, {{60, 50}}, {40, 20});
    commit_packet(state, early);
    PacketRuleResult again = evaluate_packet(first_kept, state, {{60, 0x60000003}}, {0x60000000, 8});
    REF_CHECK(again.set.size() == 1 && again.set[0].end_offset == 50);
    commit_packet(state, again);
    PacketRuleResult later = evaluate_packet(first_kept, state, {{61, 0x60001003}}, {0x60001000, 8});
    REF_CHECK(later.matched == std::vector<uint32_t>{0});
  }

  // keep first past the wrap: an entry 2^30 or more behind the event is overwritten
  {
    RuleSet far = make_rule_set({{kRuleVerdictPass, 0, {60, 61}, {none, after}}}, {}, {}, {{60, 4}, {61, 4}});
    far.keep_modes = true;
    FlowRuleState state;
    state.header_count = 1;
    state.wrapped = true;
    PacketRuleResult first = evaluate_packet(far, state, {{60, 10}}, {7, 8});
    commit_packet(state, first);
    PacketRuleResult near = evaluate_packet(far, state, {{60, 10 + (1u << 30) - 1}}, {10 + (1u << 30) - 8, 8});
    REF_CHECK(near.set.size() == 1 && near.set[0].end_offset == 10);
    PacketRuleResult aged = evaluate_packet(far, state, {{60, 10 + (1u << 30)}}, {10 + (1u << 30) - 7, 8});
    REF_CHECK(aged.set.size() == 1 && aged.set[0].end_offset == 10 + (1u << 30));
  }

  // a flow of 2 to 4 GiB that has not wrapped compares plain numbers at any distance
  {
    Modifier within{kModWithin, 0, 0, 0, 100};
    RuleSet apart = make_rule_set({{kRuleVerdictDrop, 0, {70, 71}, {none, after}},
                                   {kRuleVerdictDrop, 0, {72, 73}, {none, after}},
                                   {kRuleVerdictDrop, 0, {70, 71}, {none, within}}},
                                  {}, {}, {{70, 4}, {71, 4}, {72, 4}, {73, 4}});
    apart.keep_modes = true;
    FlowRuleState state;
    state.header_count = 1;
    PacketRuleResult low = evaluate_packet(apart, state, {{71, 103}, {72, 203}}, {0, 300});
    commit_packet(state, low);
    PacketRuleResult high = evaluate_packet(apart, state, {{70, 0xA0000003}, {73, 0x90000003 + 0x10000000}},
                                            {0xA0000000, 0x100});
    REF_CHECK(!high.wrapped && high.high);
    REF_CHECK((high.matched == std::vector<uint32_t>{1, 2}));

    // the same pair past the wrap is 2^31 or more apart, where serial compares are not exact
    REF_CHECK(modifier_holds(after, 4, 103, 0xA0000003, true, true));
    REF_CHECK(!modifier_holds(after, 4, 103, 0xA0000003, true, false));
  }

  // a packet that crosses 2^32: X (100 bytes) ends past the wrap and is inserted, then Y ends
  // before it. "X depth 200, then Y" must not match, because every check of the packet is past
  // 4 GiB and X truly ends past 4 GiB. Keeping every occurrence gives the same result.
  {
    Modifier deep{kModDepth, 0, 200, 0, 0};
    std::vector<Rule> rules = {{kRuleVerdictDrop, 0, {80, 81}, {deep, none}}, {kRuleVerdictDrop, 0, {80, 82}}};
    RuleSet cross = make_rule_set(rules, {}, {}, {{80, 100}, {81, 4}, {82, 4}});
    cross.keep_modes = true;
    RuleSet limited = make_rule_set({rules[0]}, {}, {}, {{80, 100}, {81, 4}, {82, 4}});
    limited.keep_modes = true;
    REF_CHECK(limited.keep.at(80).limit_valid && limited.keep.at(80).limit == 199);
    FlowRuleState state;
    state.header_count = 1;
    state.high = true;
    PacketScan scan{0xFFFFFF80u, 0x200};
    std::vector<ContentEvent> events = {{80, 0x23}, {81, 0xFFFFFFD3u}};
    PacketRuleResult kept = evaluate_packet(cross, state, events, scan);
    PacketRuleResult bounded = evaluate_packet(limited, state, events, scan);
    REF_CHECK(kept.set.size() == 2 && kept.set[0].content == 80 && kept.matched.empty() && kept.wrapped);
    REF_CHECK(bounded.set.size() == 1 && bounded.set[0].content == 81 && bounded.matched.empty());
  }

  // the serial example: previous end 0xFFFFFFF0, a 4-byte content ending at 5, distance 2,
  // within 32; past 4 GiB an offset fails although the low bits pass
  Modifier relative{kModDistance | kModWithin, 0, 0, 2, 32};
  REF_CHECK(modifier_holds(relative, 4, 5, 0xFFFFFFF0, true, true));
  REF_CHECK(!modifier_holds(relative, 4, 5, 0xFFFFFFF0, false, false));
  Modifier offset_five{kModOffset, 5, 0, 0, 0};
  REF_CHECK(modifier_holds(offset_five, 4, 20, -1, true, false));
  REF_CHECK(!modifier_holds(offset_five, 4, 20, -1, true, true));

  return ref_result("test-ref rule");
}
