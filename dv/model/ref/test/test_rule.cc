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

  return ref_result("test-ref rule");
}
