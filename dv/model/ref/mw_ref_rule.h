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

// How the set keeps one content's occurrences, from the rules with two or more contents or
// with modifiers that name it
enum class Keep { kNone, kFirst, kLast, kEvery };
struct KeepMode {
  Keep keep = Keep::kNone;
  bool header_valid = false;
  uint16_t header = 0;
  bool limit_valid = false;
  uint32_t limit = 0;
};

struct RuleSet {
  std::vector<Rule> rules;
  // With keep_modes, inserts follow each content's keep mode and positional is not read, and a
  // check past 4 GiB fails its absolute tests and takes serial distance and within
  bool keep_modes = false;
  std::map<uint16_t, KeepMode> keep;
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
    build_keep();
  }

  void build_keep() {
    struct Pull {
      bool late = false, early = false, one_header = true, bounded = true;
      uint16_t header = 0;
      uint32_t limit = 0;
    };
    std::map<uint16_t, Pull> pulls;
    for (const Rule& rule : rules) {
      bool modifiers = false;
      for (const Modifier& m : rule.modifiers) modifiers = modifiers || m.flags != 0;
      if (rule.contents.size() < 2 && !modifiers) continue;
      for (size_t i = 0; i < rule.contents.size(); ++i) {
        bool fresh = !pulls.count(rule.contents[i]);
        Pull& pull = pulls[rule.contents[i]];
        if (!fresh && pull.header != rule.header_id) pull.one_header = false;
        pull.header = rule.header_id;
        uint8_t own = modifiers ? rule.modifiers[i].flags : 0;
        uint8_t next = modifiers && i + 1 < rule.contents.size() ? rule.modifiers[i + 1].flags : 0;
        if ((own & (kModOffset | kModDistance)) || (next & kModWithin)) pull.late = true;
        if ((own & (kModDepth | kModWithin)) || (next & kModDistance)) pull.early = true;
        int64_t bound = INT64_MAX;
        if (own & kModDepth)
          bound = int64_t((own & kModOffset) ? rule.modifiers[i].offset : 0) + rule.modifiers[i].depth - 1;
        if (i == 0 && (own & kModWithin)) bound = std::min(bound, int64_t(rule.modifiers[i].within) - 1);
        if (bound == INT64_MAX) pull.bounded = false;
        else pull.limit = std::max(pull.limit, uint32_t(std::max<int64_t>(bound, 0)));
      }
    }
    keep.clear();
    for (const auto& [content, pull] : pulls) {
      KeepMode& mode = keep[content];
      mode.keep = pull.late && pull.early ? Keep::kEvery : pull.late ? Keep::kLast : Keep::kFirst;
      mode.header_valid = pull.one_header;
      mode.header = pull.header;
      mode.limit_valid = pull.bounded;
      mode.limit = pull.limit;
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

// The flow's rule state: header list from mw_hcl, the matched-content set, and the wrapped and
// high bits of the stream offset
struct FlowRuleState {
  int header_count = 0;
  std::array<uint16_t, kRuleHeaderListMax> header_ids{};
  std::vector<SetEntry> set;
  bool set_overflow = false;
  bool wrapped = false;
  bool high = false;
};

// The packet's scanned bytes as its START gives them (ST_STREAM_OFF, ST_SCAN_LEN)
struct PacketScan {
  uint32_t stream_offset = 0;
  uint32_t scan_length = 0;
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
// for the rule's previous content, or -1 for the rule's first content. With serial and past (a
// check past 4 GiB), every test counted from the stream start fails and a later content's
// distance and within compare 32-bit end offsets by the sign bit of their difference. Any other
// check takes plain numbers, which are exact while the flow has not wrapped.
inline bool modifier_holds(const Modifier& modifier, uint32_t length, int64_t end, int64_t previous_end,
                           bool serial = false, bool past = false) {
  bool first = previous_end < 0;
  if (serial && past) {
    if ((modifier.flags & (kModOffset | kModDepth)) || (first && (modifier.flags & (kModDistance | kModWithin))))
      return false;
    if (first) return true;
    uint32_t e = uint32_t(end), p = uint32_t(previous_end);
    if ((modifier.flags & kModDistance) && ((e - p - modifier.distance - length) >> 31)) return false;
    if ((modifier.flags & kModWithin) && ((p + modifier.within - e) >> 31)) return false;
    return true;
  }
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
                             const ContentEvent& event, bool past = false) {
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
        if (modifier_holds(rule.modifiers[i], length, end, previous, rule_set.keep_modes, past)) {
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
  bool wrapped = false;        // wrap bits after the packet, committed with the set
  bool high = false;
};

// An event's insert under its content's keep mode; false when an append found the set full
inline bool keep_insert(const RuleSet& rule_set, const FlowRuleState& flow, std::vector<SetEntry>& set,
                        const ContentEvent& event, bool past) {
  auto mode = rule_set.keep.find(event.content);
  if (mode == rule_set.keep.end() || mode->second.keep == Keep::kNone) return true;
  if (mode->second.header_valid && !header_listed(flow, mode->second.header)) return true;
  if (mode->second.limit_valid && (past || event.end_offset > mode->second.limit)) return true;
  auto present = std::find_if(set.begin(), set.end(), [&](const SetEntry& e) { return e.content == event.content; });
  if (mode->second.keep == Keep::kFirst && present != set.end()) {
    if (past && ((event.end_offset - present->end_offset) >> 30)) present->end_offset = event.end_offset;
    return true;
  }
  if (mode->second.keep == Keep::kLast && present != set.end()) {
    present->end_offset = event.end_offset;
    return true;
  }
  if (int(set.size()) >= kSetEntries) return false;
  set.push_back({event.content, event.end_offset});
  return true;
}

// Each event first enters the set (the first occurrence of a content, or every occurrence of a
// positional one), then checks every rule in its content's list. A check passes when the rule's
// header ID is in the flow's header list and each of its contents is in the set or is the
// event's own content (which counts even when the set was full), with every modifier holding.
// A shared content checks only the rules that its groups select.
// With keep modes, the wrap bits of the flow and the packet's scan decide which checks are past
// 4 GiB, and the bits move only when the packet scanned bytes. Every check of a packet whose
// scan range runs past 2^32 is past 4 GiB, also one whose event ends before the wrap. A packet
// that ends exactly at 2^32 holds no wrapped byte, but its END still sets the wrapped bit.
inline PacketRuleResult evaluate_packet(const RuleSet& rule_set, const FlowRuleState& flow,
                                        const std::vector<ContentEvent>& events, const PacketScan& scan = {}) {
  PacketRuleResult result;
  result.set = flow.set;
  std::set<uint32_t> matched;
  bool scanned = scan.scan_length != 0;
  bool flow_past = flow.wrapped || (scanned && flow.high && !(scan.stream_offset >> 31));
  uint64_t reach = uint64_t(scan.stream_offset) + scan.scan_length;
  bool crossing = scanned && (reach >> 32);
  bool beyond = scanned && reach > (uint64_t(1) << 32);
  bool past = rule_set.keep_modes && (flow_past || beyond);
  result.wrapped = flow_past;
  result.high = flow.high;
  if (scanned) {
    result.wrapped = flow_past || crossing;
    result.high = (reach >> 31) & 1;
  }

  for (const ContentEvent& event : events) {
    if (rule_set.keep_modes) {
      if (!keep_insert(rule_set, flow, result.set, event, past)) result.set_overflow = true;
    } else if (rule_set.positional.count(event.content) || !set_holds(result.set, event.content)) {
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
      if (header_listed(flow, rule.header_id) && contents_present(rule_set, rule, result.set, event, past))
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
  flow.wrapped = result.wrapped;
  flow.high = result.high;
}

// Epoch change or stream discontinuity
inline void clear_set(FlowRuleState& flow) {
  flow.set.clear();
  flow.set_overflow = false;
}

}  // namespace mw_ref
