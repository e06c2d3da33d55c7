// Reference rule evaluation: matched-content set, rule checks, verdict and alert per packet
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <stdexcept>
#include <vector>

namespace mw_ref {

constexpr int kSetEntries = 32;
constexpr int kRuleHeaderListMax = 16;
constexpr int kRuleContentsMax = 8;
constexpr int kActionAlertBit = 2;
constexpr int kActionMirrorBit = 3;

constexpr int kRuleVerdictPass = 0;
constexpr int kRuleVerdictDrop = 1;
constexpr int kRuleVerdictBlock = 2;

// Action bits [1:0] verdict, [2] alert, [3] mirror; the rule ID is the index in the rule vector
struct Rule {
  uint8_t action = 0;
  uint16_t header_id = 0;
  std::vector<uint16_t> contents;
};

// Ranks the verdict codes: BLOCK > DROP > PASS; the unused code 3 ranks as PASS
inline int verdict_rank(int verdict) {
  switch (verdict & 3) {
    case kRuleVerdictBlock: return 2;
    case kRuleVerdictDrop: return 1;
    default: return 0;
  }
}

inline int verdict_max(int a, int b) { return verdict_rank(a) >= verdict_rank(b) ? a : b; }

struct RuleSet {
  std::vector<Rule> rules;
  std::set<uint16_t> positional;
  std::map<uint16_t, std::vector<uint32_t>> lists;  // content ID to rule IDs, lowest first

  void build_lists() {
    lists.clear();
    for (uint32_t id = 0; id < rules.size(); ++id) {
      if (rules[id].contents.size() > size_t(kRuleContentsMax))
        throw std::invalid_argument("rule with more than 8 contents");
      std::set<uint16_t> named(rules[id].contents.begin(), rules[id].contents.end());
      for (uint16_t content : named) lists[content].push_back(id);
    }
  }

  const std::vector<uint32_t>& list_of(uint16_t content) const {
    static const std::vector<uint32_t> empty;
    auto found = lists.find(content);
    return found == lists.end() ? empty : found->second;
  }
};

inline RuleSet make_rule_set(const std::vector<Rule>& rules, const std::set<uint16_t>& positional = {}) {
  RuleSet set;
  set.rules = rules;
  set.positional = positional;
  set.build_lists();
  return set;
}

struct SetEntry {
  uint16_t content = 0;
  uint32_t end_offset = 0;
};

inline bool operator==(const SetEntry& a, const SetEntry& b) {
  return a.content == b.content && a.end_offset == b.end_offset;
}

struct ContentEvent {
  uint16_t content = 0;
  uint32_t end_offset = 0;
};

// The flow's rule state: header list from mw_hcl and the matched-content set
struct FlowRuleState {
  int header_count = 0;
  std::array<uint16_t, kRuleHeaderListMax> header_ids{};
  std::vector<SetEntry> set;
  bool set_overflow = false;
};

inline bool header_listed(const FlowRuleState& flow, uint16_t header_id) {
  for (int i = 0; i < flow.header_count && i < kRuleHeaderListMax; ++i)
    if (flow.header_ids[i] == header_id) return true;
  return false;
}

inline bool set_holds(const std::vector<SetEntry>& set, uint16_t content) {
  for (const SetEntry& entry : set)
    if (entry.content == content) return true;
  return false;
}

struct PacketRuleResult {
  std::vector<uint32_t> matched;  // rule IDs, lowest first, each once
  std::vector<int> checks;        // rule checks taken by each event
  int verdict = kRuleVerdictPass;
  uint8_t action = 0;  // verdict, alert and mirror over the matched rules (EN_RUL_ACT)
  bool valid = false;
  uint32_t rule = 0;  // lowest matched rule ID with the winning verdict (EN_RUL_RULE)
  bool alert_valid = false;
  uint32_t alert_rule = 0;  // lowest matched rule ID with the alert bit
  bool mirror = false;
  bool set_overflow = false;   // an insert of this packet found the set full
  std::vector<SetEntry> set;   // the set after the packet, committed only at a good END
};

// Each event first enters the set (the first occurrence of a content, or every occurrence of a
// positional one), then checks every rule in its content's list. A check passes when the rule's
// header ID is in the flow's header list and each of its contents is in the set or is the
// event's own content (which counts even when the set was full).
inline PacketRuleResult evaluate_packet(const RuleSet& rule_set, const FlowRuleState& flow,
                                        const std::vector<ContentEvent>& events) {
  PacketRuleResult result;
  result.set = flow.set;
  std::set<uint32_t> matched;

  for (const ContentEvent& event : events) {
    bool positional = rule_set.positional.count(event.content) != 0;
    if (positional || !set_holds(result.set, event.content)) {
      if (int(result.set.size()) < kSetEntries)
        result.set.push_back({event.content, event.end_offset});
      else
        result.set_overflow = true;
    }

    const std::vector<uint32_t>& list = rule_set.list_of(event.content);
    result.checks.push_back(int(list.size()));
    for (uint32_t id : list) {
      const Rule& rule = rule_set.rules[id];
      bool pass = header_listed(flow, rule.header_id);
      for (uint16_t content : rule.contents)
        pass = pass && (content == event.content || set_holds(result.set, content));
      if (pass) matched.insert(id);
    }
  }

  result.matched.assign(matched.begin(), matched.end());
  for (uint32_t id : result.matched) {
    uint8_t action = rule_set.rules[id].action & 0x0F;
    int verdict = action & 3;
    if (!result.valid || verdict_rank(verdict) > verdict_rank(result.verdict)) {
      result.verdict = verdict_rank(verdict) == 0 ? kRuleVerdictPass : verdict;
      result.rule = id;
    }
    result.valid = true;
    if (((action >> kActionAlertBit) & 1) && !result.alert_valid) {
      result.alert_valid = true;
      result.alert_rule = id;
    }
    result.mirror = result.mirror || ((action >> kActionMirrorBit) & 1);
  }
  result.action = uint8_t(result.verdict | (result.alert_valid ? 1u << kActionAlertBit : 0u) |
                          (result.mirror ? 1u << kActionMirrorBit : 0u));
  return result;
}

// Commit at a good END
inline void commit_packet(FlowRuleState& flow, const PacketRuleResult& result) {
  flow.set = result.set;
  flow.set_overflow = flow.set_overflow || result.set_overflow;
}

// Epoch change or stream discontinuity
inline void clear_set(FlowRuleState& flow) {
  flow.set.clear();
  flow.set_overflow = false;
}

}  // namespace mw_ref
