// Reference rule evaluation: matched-content set, rule checks, verdict and alert per packet
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <stdexcept>
#include <utility>
#include <vector>

namespace mw_ref {

constexpr int kSetEntries = 32;
constexpr int kRuleHeaderListMax = 16;
constexpr int kRuleContentsMax = 8;
constexpr int kActionAlertBit = 2;
constexpr int kActionMirrorBit = 3;

constexpr int kModOffset = 1;
constexpr int kModDepth = 2;
constexpr int kModDistance = 4;
constexpr int kModWithin = 8;

constexpr int kRuleVerdictPass = 0;
constexpr int kRuleVerdictDrop = 1;
constexpr int kRuleVerdictBlock = 2;

// Positional modifier of one content of a rule, flags as kMod*. Offset and depth bound the
// content's start and end from the stream start. Distance and within bound them from the end of
// the occurrence used for the rule's previous content.
struct Modifier {
  uint8_t flags = 0;
  uint32_t offset = 0;
  uint32_t depth = 0;
  uint32_t distance = 0;
  uint32_t within = 0;
};

// Action bits [1:0] verdict, [2] alert, [3] mirror; the rule ID is the index in the rule vector.
// modifiers is empty or holds one entry per content, in the order of contents.
struct Rule {
  uint8_t action = 0;
  uint16_t header_id = 0;
  std::vector<uint16_t> contents;
  std::vector<Modifier> modifiers;

  Rule() = default;
  Rule(uint8_t action_bits, uint16_t header, std::vector<uint16_t> content_ids,
       std::vector<Modifier> content_modifiers = {})
      : action(action_bits), header_id(header), contents(std::move(content_ids)),
        modifiers(std::move(content_modifiers)) {}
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
  std::set<uint16_t> shared;
  std::map<uint16_t, uint32_t> lengths;             // content ID to string length
  std::map<uint16_t, std::vector<uint32_t>> lists;  // content ID to rule IDs, lowest first
  std::map<std::pair<uint16_t, uint16_t>, std::vector<uint32_t>> groups;  // (content, header ID)

  void build_lists() {
    lists.clear();
    groups.clear();
    for (uint32_t id = 0; id < rules.size(); ++id) {
      const Rule& rule = rules[id];
      if (rule.contents.size() > size_t(kRuleContentsMax))
        throw std::invalid_argument("rule with more than 8 contents");
      if (!rule.modifiers.empty() && rule.modifiers.size() != rule.contents.size())
        throw std::invalid_argument("rule modifiers do not match its contents");
      for (size_t i = 0; i < rule.modifiers.size(); ++i)
        if ((rule.modifiers[i].flags & (kModOffset | kModDistance)) && !lengths.count(rule.contents[i]))
          throw std::invalid_argument("start-based modifier on a content without a length");
      std::set<uint16_t> named(rule.contents.begin(), rule.contents.end());
      for (uint16_t content : named) {
        lists[content].push_back(id);
        if (shared.count(content)) groups[{content, rule.header_id}].push_back(id);
      }
    }
  }

  const std::vector<uint32_t>& list_of(uint16_t content) const {
    static const std::vector<uint32_t> empty;
    auto found = lists.find(content);
    return found == lists.end() ? empty : found->second;
  }
};

inline RuleSet make_rule_set(const std::vector<Rule>& rules, const std::set<uint16_t>& positional = {},
                             const std::set<uint16_t>& shared = {},
                             const std::map<uint16_t, uint32_t>& lengths = {}) {
  RuleSet set;
  set.rules = rules;
  set.positional = positional;
  set.shared = shared;
  set.lengths = lengths;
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

// One occurrence against its modifier. previous_end is the end offset of the occurrence taken
// for the rule's previous content, or -1 for the rule's first content.
inline bool modifier_holds(const Modifier& modifier, uint32_t length, int64_t end, int64_t previous_end) {
  int64_t start = end - int64_t(length) + 1;
  int64_t base = (modifier.flags & kModOffset) ? int64_t(modifier.offset) : 0;
  if ((modifier.flags & kModOffset) && start < int64_t(modifier.offset)) return false;
  if ((modifier.flags & kModDepth) && end + 1 > base + int64_t(modifier.depth)) return false;
  if ((modifier.flags & kModDistance) && start < previous_end + 1 + int64_t(modifier.distance)) return false;
  if ((modifier.flags & kModWithin) && end - previous_end > int64_t(modifier.within)) return false;
  return true;
}

// Every occurrence of every content is tried. An occurrence of content i is usable when its own
// modifier holds against some usable occurrence of content i - 1, and the rule's contents are
// present when its last content has a usable occurrence. The event's own occurrence counts.
inline bool contents_present(const RuleSet& rule_set, const Rule& rule, const std::vector<SetEntry>& set,
                             const ContentEvent& event) {
  if (rule.modifiers.empty()) {
    for (uint16_t content : rule.contents)
      if (content != event.content && !set_holds(set, content)) return false;
    return true;
  }
  std::vector<int64_t> usable = {-1};
  for (size_t i = 0; i < rule.contents.size(); ++i) {
    uint16_t content = rule.contents[i];
    auto found = rule_set.lengths.find(content);
    uint32_t length = found == rule_set.lengths.end() ? 1 : found->second;
    std::vector<int64_t> ends;
    for (const SetEntry& entry : set)
      if (entry.content == content) ends.push_back(entry.end_offset);
    if (content == event.content) ends.push_back(event.end_offset);
    std::vector<int64_t> next;
    for (int64_t end : ends)
      for (int64_t previous : usable)
        if (modifier_holds(rule.modifiers[i], length, end, previous)) {
          next.push_back(end);
          break;
        }
    if (next.empty()) return false;
    usable = next;
  }
  return true;
}

// Rules that an event of a shared content selects: the groups of its content and each header ID
// of the flow's list, and in them the rules whose other contents are all in the set (by ID alone).
// group_checks counts one index read per listed header ID and one group line per 16 rules of a
// group found.
struct SharedSelection {
  int group_checks = 0;
  std::vector<uint32_t> rules;
};

inline SharedSelection select_shared(const RuleSet& rule_set, const FlowRuleState& flow,
                                     const std::vector<SetEntry>& set, uint16_t content) {
  SharedSelection selection;
  std::set<uint16_t> looked_up;
  for (int i = 0; i < flow.header_count && i < kRuleHeaderListMax; ++i) {
    ++selection.group_checks;
    if (!looked_up.insert(flow.header_ids[i]).second) continue;
    auto group = rule_set.groups.find({content, flow.header_ids[i]});
    if (group == rule_set.groups.end()) continue;
    selection.group_checks += int((group->second.size() + 15) / 16);
    for (uint32_t id : group->second) {
      bool companions = true;
      for (uint16_t other : rule_set.rules[id].contents)
        companions = companions && (other == content || set_holds(set, other));
      if (companions) selection.rules.push_back(id);
    }
  }
  std::sort(selection.rules.begin(), selection.rules.end());
  return selection;
}

struct PacketRuleResult {
  std::vector<uint32_t> matched;  // rule IDs, lowest first, each once
  std::vector<int> checks;        // full rule checks taken by each event (RUL_CHECK)
  std::vector<int> group_checks;  // index reads and group lines of each event (0 when not shared)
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
// event's own content (which counts even when the set was full), with every modifier holding.
// A shared content checks only the rules that its groups select.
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

    std::vector<uint32_t> list = rule_set.list_of(event.content);
    int group_checks = 0;
    if (rule_set.shared.count(event.content)) {
      SharedSelection selection = select_shared(rule_set, flow, result.set, event.content);
      group_checks = selection.group_checks;
      list = selection.rules;
    }
    result.group_checks.push_back(group_checks);
    result.checks.push_back(int(list.size()));
    for (uint32_t id : list) {
      const Rule& rule = rule_set.rules[id];
      if (header_listed(flow, rule.header_id) && contents_present(rule_set, rule, result.set, event))
        matched.insert(id);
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
