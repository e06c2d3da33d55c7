// Flow table, TCP ordering, brute-force content search, rule evaluation and verdicts
#include <algorithm>
#include <set>
#include <stdexcept>

#include "mw_model.h"

namespace mw {

namespace {

uint8_t fold(uint8_t byte) { return (byte >= 'A' && byte <= 'Z') ? byte + 32 : byte; }

bool prefix_match(const Address& value, const Address& prefix, int length) {
  int byte = 0;
  for (; length >= 8; byte++, length -= 8)
    if (value[byte] != prefix[byte]) return false;
  if (length == 0) return true;
  uint8_t mask = uint8_t(0xFF00 >> length);
  return (value[byte] & mask) == (prefix[byte] & mask);
}

// lookup structures of one rule version
struct Tables {
  RuleSet rules;
  std::vector<std::vector<uint32_t>> buckets;  // contents by their folded last two bytes
  std::map<uint32_t, std::vector<uint32_t>> content_rules;
  std::vector<bool> positional;
  std::map<uint32_t, uint8_t> header_actions;  // header-only action mask per header rule
  AnchorIndex anchors;
  std::map<uint32_t, KeepMode> keep;

  explicit Tables(const RuleSet& source) : rules(source), buckets(65536) {
    uint32_t top = rules.contents.empty() ? 0 : rules.contents.rbegin()->first;
    positional.assign(top + 1, false);
    for (const auto& [id, content] : rules.contents) {
      const auto& b = content.bytes;
      if (b.size() < 4) throw std::runtime_error("content " + std::to_string(id) + " is shorter than 4 bytes");
      if (content.anchor_class != 4 && content.anchor_class != 8 && content.anchor_class != 16)
        throw std::runtime_error("content " + std::to_string(id) + " has no anchor class");
      if (size_t(content.anchor_class) > b.size())
        throw std::runtime_error("content " + std::to_string(id) + " is shorter than its anchor");
      buckets[fold(b[b.size() - 2]) << 8 | fold(b.back())].push_back(id);
    }
    for (const auto& [id, rule] : rules.rules) {
      if (rule.contents.empty()) header_actions[rule.header] |= rule.action;
      // every content of a rule with a modifier keeps all its occurrences, as the compiler marks it
      bool any_positional = false;
      for (const auto& ref : rule.contents) any_positional = any_positional || ref.positional();
      for (const auto& ref : rule.contents) {
        content_rules[ref.content].push_back(id);
        if (any_positional) positional[ref.content] = true;
      }
    }
    anchors.build(rules);
    keep = keep_modes(rules);
  }
};

}  // namespace

struct RuleVersion {
  std::shared_ptr<Tables> tables;
  uint32_t epoch = 0;
};

namespace {

// A kept frame takes the version of its kept job over whatever is selected, and the selection is
// put back afterwards for the frames that follow
template <typename State>
struct KeptSelection {
  State& state;
  std::shared_ptr<Tables> tables;
  uint32_t epoch;
  explicit KeptSelection(State& s) : state(s), tables(s.tables), epoch(s.epoch) {
    if (!s.kept) return;
    s.tables = s.kept->tables;
    s.epoch = s.kept->epoch;
  }
  ~KeptSelection() {
    state.tables = tables;
    state.epoch = epoch;
  }
};

}  // namespace

// block outranks drop outranks pass, and the reserved code 3 counts as pass
uint8_t combine_actions(uint8_t a, uint8_t b) {
  auto rank = [](uint8_t action) { return (action & kVerdictMask) == 3 ? 0 : action & kVerdictMask; };
  uint8_t verdict = uint8_t(std::max(rank(a), rank(b)));
  return uint8_t(((a | b) & ~kVerdictMask) | verdict);
}

uint8_t header_only_action(uint8_t mask) {
  uint8_t verdict = (mask & kVerdictBlock) ? kVerdictBlock : (mask & kVerdictDrop) ? kVerdictDrop : kVerdictPass;
  return uint8_t((mask & ~kVerdictMask) | verdict);
}

const char* reason_name(Reason reason) {
  switch (reason) {
    case Reason::kNone: return "none";
    case Reason::kFrame: return "frame";
    case Reason::kBlocked: return "blocked";
    case Reason::kFail: return "fail";
    case Reason::kTcp: return "tcp";
    case Reason::kRule: return "rule";
    case Reason::kParse: return "parse";
  }
  return "?";
}

const char* counter_name(int index) {
  switch (index) {
    case evt::kPrsFrame: return "PRS_FRAME";
    case evt::kPrsMacErr: return "PRS_MAC_ERR";
    case evt::kPrsTrunc: return "PRS_TRUNC";
    case evt::kPrsOversize: return "PRS_OVERSIZE";
    case evt::kPrsRunt: return "PRS_RUNT";
    case evt::kPrsParseErr: return "PRS_PARSE_ERR";
    case evt::kPrsHdrLong: return "PRS_HDR_LONG";
    case evt::kPrsNonFlow: return "PRS_NONFLOW";
    case evt::kHclHdrOvf: return "HCL_HDR_OVF";
    case evt::kHclHoMatch: return "HCL_HO_MATCH";
    case evt::kFlwNew: return "FLW_NEW";
    case evt::kTroInOrder: return "TRO_INORDER";
    case evt::kTroRetrans: return "TRO_RETRANS";
    case evt::kTroAnomaly: return "TRO_ANOMALY";
    case evt::kTroOoo: return "TRO_OOO";
    case evt::kTroFailOpen: return "TRO_FAIL_OPEN";
    case evt::kTroFailClosed: return "TRO_FAIL_CLOSED";
    case evt::kTroRst: return "TRO_RST";
    case evt::kTroDropSeq: return "TRO_DROP_SEQ";
    case evt::kVerMatch: return "VER_MATCH";
    case evt::kVerChainOvf: return "VER_CHAIN_OVF";
    case evt::kRulEvent: return "RUL_EVENT";
    case evt::kRulCheck: return "RUL_CHECK";
    case evt::kRulMatch: return "RUL_MATCH";
    case evt::kRulSetOvf: return "RUL_SET_OVF";
    case evt::kVdtPass: return "VDT_PASS";
    case evt::kVdtDropRule: return "VDT_DROP_RULE";
    case evt::kVdtDropBlocked: return "VDT_DROP_BLOCKED";
    case evt::kVdtDropFrame: return "VDT_DROP_FRAME";
    case evt::kVdtDropParse: return "VDT_DROP_PARSE";
    case evt::kVdtDropFail: return "VDT_DROP_FAIL";
    case evt::kVdtAlert: return "VDT_ALERT";
    case evt::kVdtMirror: return "VDT_MIRROR";
    case evt::kVdtDropTcp: return "VDT_DROP_TCP";
    case evt::kTroHeldErr: return "TRO_HELD_ERR";
  }
  return nullptr;
}

bool counter_modelled(int index) { return counter_name(index) != nullptr; }

std::array<uint8_t, 64> AlertRecord::encode(bool address_wire_order) const {
  std::array<uint8_t, 64> bytes{};
  for (int i = 0; i < 16; i++) {
    int from = address_wire_order ? i : 15 - i;
    bytes[i] = key.src[from];
    bytes[16 + i] = key.dst[from];
  }
  auto put = [&](int at, uint64_t value, int count) {
    for (int i = 0; i < count; i++) bytes[at + i] = uint8_t(value >> (8 * i));
  };
  put(32, key.sport, 2);
  put(34, key.dport, 2);
  bytes[36] = key.proto;
  bytes[37] = uint8_t((ipv6 ? 1 : 0) | (header_only ? 2 : 0) | (parse_error ? 4 : 0));
  put(38, packet_length, 2);
  put(40, rule, 4);
  bytes[44] = action;
  put(48, stream_offset, 4);
  return bytes;
}

struct Model::State {
  Config config;
  uint32_t epoch = 0;
  std::shared_ptr<Tables> tables = std::make_shared<Tables>(RuleSet());
  std::map<FlowKey, Flow> flows;
  std::array<uint64_t, evt::kCount> counters{};
  uint64_t next_packet = 0;
  HeldCut cut;                           // what the held entries make of the segment (flow.cc)
  int timeout_copy = 0;                  // copy of a fail-open hold timeout, 1 for the first scanned (flow.cc)
  bool overflow_fail = false;            // a chain or set overflow failed the packet closed
  bool no_context = false;               // the flow lookup ended in a DRAM error
  std::map<uint32_t, std::shared_ptr<Tables>> versions;  // by epoch, for use_version
  std::function<void(const uint8_t*, size_t)> before_decide;
  std::shared_ptr<const RuleVersion> kept;  // version of the kept frame being decided (flow.cc)

  bool fails_closed(const Flow& flow) const { return (config.fail_closed_groups >> flow.group) & 1; }

  void assign_headers(Flow& flow, std::vector<uint32_t> ids) {
    flow.header_overflow = ids.size() > config.header_list_size;
    if (flow.header_overflow) ids.resize(config.header_list_size);
    flow.header_list = ids;
    flow.group = ids.empty() ? config.empty_list_group : tables->rules.headers.at(ids[0]).group;
  }

  // a new flow; without a header list it waits for its next frame to take one
  Flow& insert(const Parsed& parsed, const std::vector<uint32_t>* headers) {
    Flow flow;
    flow.key = parsed.key;
    flow.tcp = parsed.key.proto == 6;
    flow.epoch = epoch;
    if (headers) {
      assign_headers(flow, *headers);
    } else {
      flow.listed = false;
    }
    counters[evt::kFlwNew]++;
    return flows.emplace(parsed.key, std::move(flow)).first->second;
  }

  Flow& lookup(const Parsed& parsed, const std::vector<uint32_t>& headers) {
    auto it = flows.find(parsed.key);
    if (it == flows.end()) {
      return insert(parsed, &headers);
    } else if (!it->second.listed) {
      // the flow was inserted by a bad first frame, so this frame takes the list
      it->second.listed = true;
      it->second.epoch = epoch;
      assign_headers(it->second, headers);
    } else if (it->second.epoch != epoch) {
      // a new rule version drops the set and takes a new header list
      it->second.epoch = epoch;
      it->second.set.clear();
      it->second.chains.clear();
      assign_headers(it->second, headers);
    }
    return it->second;
  }

  // The flow was past 4 GiB at the START of the packet being scanned, whose first byte is at
  // stream offset first_scanned. Every check of the packet is past 4 GiB when the flow is, or
  // when the packet's scanned bytes run past 2^32 (also the events that end before the wrap).
  // A packet that ends exactly at 2^32 holds no wrapped byte.
  bool flow_past = false;
  uint32_t first_scanned = 0;
  bool packet_crossing = false;
  bool event_past = false;

  // positional checks over the matched-content set, the event's own occurrence forced
  bool assign(const Rule& rule, size_t index, int64_t previous_end, const std::vector<SetEntry>& set,
              const Match& event, bool event_positional) const {
    if (index == rule.contents.size()) return true;
    const ContentRef& ref = rule.contents[index];
    bool check = config.apply_modifiers;
    // Bounds from the stream start (offset, depth, and distance or within of content 0) fail in
    // a check past 4 GiB. There, distance and within of a later content compare the 32-bit end
    // offsets by the sign bit of their difference. Every other test takes plain numbers.
    auto fits = [&](uint64_t start, uint64_t end) {
      if (!check) return true;
      int64_t s = int64_t(start), e = int64_t(end), p = int64_t(previous_end);
      int64_t distance = ref.distance == kUnset ? 0 : ref.distance;
      bool absolute = ref.offset != kUnset || ref.depth != kUnset ||
                      (index == 0 && (ref.distance != kUnset || ref.within != kUnset));
      if (absolute && event_past) return false;
      if (ref.offset != kUnset && s < ref.offset) return false;
      if (ref.depth != kUnset && e > (ref.offset == kUnset ? 0 : ref.offset) + ref.depth) return false;
      if (index == 0 || !config.serial_offsets || !event_past) {
        if (ref.distance != kUnset && s < p + distance) return false;
        if (ref.within != kUnset && e > p + (config.within_from_distance ? distance : 0) + ref.within) return false;
        return true;
      }
      uint32_t last = uint32_t(end - 1), previous = uint32_t(previous_end - 1), length = uint32_t(end - start);
      uint32_t within = uint32_t(ref.within + (config.within_from_distance ? distance : 0));
      if (ref.distance != kUnset && ((last - previous - uint32_t(distance) - length) >> 31)) return false;
      if (ref.within != kUnset && ((previous + within - last) >> 31)) return false;
      return true;
    };
    (void)event_positional;
    if (ref.content == event.content && fits(event.start, event.last() + 1) &&
        assign(rule, index + 1, event.last() + 1, set, event, event_positional))
      return true;
    for (const SetEntry& entry : set) {
      if (entry.content != ref.content || !fits(entry.start, entry.last + 1)) continue;
      if (assign(rule, index + 1, entry.last + 1, set, event, event_positional)) return true;
    }
    return false;
  }

  // a shared content takes full checks only of the rules on a listed header ID whose other
  // contents are all in the set
  uint64_t shared_checks(const Flow& flow, const std::vector<SetEntry>& view, const Match& match,
                         const std::vector<uint32_t>& list) const {
    uint64_t checks = 0;
    for (uint32_t header : std::set<uint32_t>(flow.header_list.begin(), flow.header_list.end())) {
      for (uint32_t id : list) {
        const Rule& rule = tables->rules.rules.at(id);
        if (rule.header != header) continue;
        bool companions = true;
        for (const ContentRef& ref : rule.contents)
          companions = companions && (ref.content == match.content ||
                                      std::any_of(view.begin(), view.end(),
                                                  [&](const SetEntry& e) { return e.content == ref.content; }));
        checks += companions;
      }
    }
    return checks;
  }

  void content_event(Flow& flow, const Match& match, Outcome& out) {
    counters[evt::kRulEvent]++;
    bool positional = match.content < tables->positional.size() && tables->positional[match.content];
    auto present = std::find_if(flow.set.begin(), flow.set.end(),
                                [&](const SetEntry& e) { return e.content == match.content; });
    SetEntry entry{match.content, match.start, match.last()};
    event_past = flow_past || packet_crossing;
    bool append = positional || present == flow.set.end();
    if (config.keep_modes) {
      auto mode = tables->keep.find(match.content);
      append = false;
      if (mode == tables->keep.end() || mode->second.keep == Keep::kNone) {
      } else if (mode->second.header_valid &&
                 std::find(flow.header_list.begin(), flow.header_list.end(), mode->second.header) ==
                     flow.header_list.end()) {
      } else if (mode->second.limit_valid && (event_past || uint32_t(match.last()) > mode->second.limit)) {
      } else if (mode->second.keep == Keep::kFirst) {
        // past 4 GiB an entry 2^30 or more back is overwritten, because serial compares reach
        // only 2^31
        append = present == flow.set.end();
        if (!append && event_past && ((uint32_t(entry.last) - uint32_t(present->last)) >> 30)) *present = entry;
      } else if (mode->second.keep == Keep::kLast && present != flow.set.end()) {
        *present = entry;
      } else {
        append = true;
      }
    }
    bool overflow = false;
    if (append) {
      if (flow.set.size() >= config.set_entries) {
        overflow = true;
        counters[evt::kRulSetOvf]++;
        if (fails_closed(flow) && out.reason == Reason::kNone) {
          out.reason = Reason::kFail;
          overflow_fail = true;
        }
      } else {
        flow.set.push_back(entry);
      }
    }

    // the event's own content counts as present even when the set had no room for it
    auto it = tables->content_rules.find(match.content);
    if (it == tables->content_rules.end()) return;
    std::vector<SetEntry> with_event;
    if (overflow) {
      with_event = flow.set;
      with_event.push_back(entry);
    }
    const std::vector<SetEntry>& view = overflow ? with_event : flow.set;
    bool shared = config.shared_contents.count(match.content) != 0;
    if (shared) counters[evt::kRulCheck] += shared_checks(flow, view, match, it->second);
    for (uint32_t id : it->second) {
      if (!shared) counters[evt::kRulCheck]++;
      const Rule& rule = tables->rules.rules.at(id);
      if (std::find(flow.header_list.begin(), flow.header_list.end(), rule.header) == flow.header_list.end()) continue;
      if (!assign(rule, 0, 0, view, match, positional && config.apply_modifiers)) continue;
      counters[evt::kRulMatch]++;
      out.rules.push_back(id);
      out.actions = combine_actions(out.actions, rule.action);
    }
  }

  // Appends scanned bytes to the flow's stream and reports every content whose last byte is
  // among them. Without pending chains a string must start no earlier than the carried tail,
  // and with tail_anchors off its anchor must also end in the new bytes.
  void scan(Flow& flow, uint64_t start, const uint8_t* bytes, size_t length, Outcome& out, bool fresh_run) {
    if (fresh_run || flow.runs.empty() || flow.runs.back().end() != start) flow.runs.push_back(Run{start, {}});
    Run& run = flow.runs.back();
    size_t base = run.bytes.size();
    run.bytes.insert(run.bytes.end(), bytes, bytes + length);
    out.scanned = true;
    out.stream_start = start;
    out.new_bytes = uint32_t(length);
    first_scanned = uint32_t(start);
    flow_past = flow.wrapped || (flow.high && !(first_scanned >> 31));
    packet_crossing = uint64_t(first_scanned) + length > (uint64_t(1) << 32);

    size_t earliest = config.pending_chains ? 0 : base - std::min(base, config.tail_bytes);
    std::vector<Match> found;
    const auto& contents = tables->rules.contents;
    for (size_t i = std::max<size_t>(base, 1); i < run.bytes.size(); i++) {
      for (uint32_t id : tables->buckets[fold(run.bytes[i - 1]) << 8 | fold(run.bytes[i])]) {
        const Content& c = contents.at(id);
        size_t n = c.bytes.size();
        if (n > i + 1) continue;
        size_t first = i + 1 - n;
        if (first < earliest) continue;
        if (!config.pending_chains && !config.tail_anchors && first + size_t(c.anchor_class) - 1 < base) continue;
        if (!content_equal(c, run.bytes.data() + first, n)) continue;
        found.push_back(Match{id, run.start + first, uint32_t(n)});
      }
    }

    // events leave mw_ver in start-offset order
    std::sort(found.begin(), found.end(), [](const Match& a, const Match& b) {
      if (a.start != b.start) return a.start < b.start;
      if (a.length != b.length) return a.length < b.length;
      return a.content < b.content;
    });
    if (config.pending_chains && flow.tcp) {
      if (run.bytes.size() == length) flow.chains.clear();
      size_t open = pending_chains(tables->rules, tables->anchors, flow, run, base, found, config.chains_per_flow);
      if (open > config.chains_per_flow) {
        counters[evt::kVerChainOvf] += open - config.chains_per_flow;
        if (fails_closed(flow) && out.reason == Reason::kNone) {
          out.reason = Reason::kFail;
          overflow_fail = true;
        }
      }
    }
    counters[evt::kVerMatch] += found.size();
    for (const Match& match : found) {
      flow.matches.push_back(match);
      out.matches.push_back(match);
      content_event(flow, match, out);
    }

    // the wrap bits move only with scanned bytes, so a NOSCAN packet leaves them
    uint64_t reach = uint64_t(first_scanned) + length;
    flow.wrapped = flow_past || (reach >> 32);
    flow.high = (reach >> 31) & 1;
  }

  // mw_tro: trim, scan, hold, or take the fail mode. A drop by mw_tro leaves the TCP state as it was.
  void tcp(Flow& flow, const Parsed& parsed, const uint8_t* frame, Outcome& out) {
    bool syn = parsed.tcp_flags & kSyn;
    uint32_t first = parsed.seq + (syn ? 1 : 0);
    if (!flow.synced) {
      flow.base_seq = first;
      flow.next = 0;
      flow.synced = true;
    }
    bool rst = parsed.tcp_flags & kRst;
    bool fin = parsed.tcp_flags & kFin;
    if (rst) counters[evt::kTroRst]++;
    auto commit = [&] {
      if (rst) flow.rst = true;
      if (fin) flow.fin = true;
    };

    size_t length = parsed.payload_length;
    const uint8_t* payload = frame + parsed.payload_offset;
    int32_t difference = int32_t(first - (flow.base_seq + uint32_t(flow.next)));
    int64_t offset = int64_t(flow.next) + difference;
    int64_t end = offset + int64_t(length);
    int64_t next = int64_t(flow.next);
    if (length == 0) {
      commit();
      if (fin && offset == next) flow.next++;
      return;
    }

    bool covers = flow.drop_valid && offset <= int64_t(flow.drop_offset) && int64_t(flow.drop_offset) < end;
    if (covers && !config.drop_sequence_scans) {
      commit();
      counters[evt::kTroDropSeq]++;
      out.reason = Reason::kTcp;
      return;
    }
    if (covers) out.reason = Reason::kTcp;

    if (end <= next) {
      commit();
      counters[evt::kTroRetrans]++;
      return;
    }

    // a copy of held bytes, which the held copy's own verdict decides
    if (cut.kind == HeldCut::Kind::kCopy) {
      counters[evt::kTroRetrans]++;
      counters[evt::kTroHeldCopy]++;
      out.reason = Reason::kTcp;
      out.held_copy = true;
      return;
    }

    // a segment that cannot be held while held bytes lie at next, or whose drain cannot start
    if (cut.kind == HeldCut::Kind::kWait) {
      counters[offset > next ? evt::kTroOoo : evt::kTroAnomaly]++;
      out.reason = Reason::kFail;
      return;
    }

    // A split pass or tail hold scans up to the first held entry in its new bytes. The rest waits
    // in the frame, and a FIN takes no sequence number here.
    if (cut.kind == HeldCut::Kind::kSplit) {
      commit();
      counters[evt::kTroAnomaly]++;
      flow.anomaly = true;
      if (int64_t(cut.to) > next)
        scan(flow, uint64_t(next), payload + (next - offset), size_t(int64_t(cut.to) - next), out, false);
      flow.next = cut.to;
      return;
    }

    bool fail_mode = cut.kind == HeldCut::Kind::kFailMode;
    int64_t from = fail_mode ? int64_t(cut.from) : offset;
    if (offset > next || fail_mode) {
      counters[offset > next ? evt::kTroOoo : evt::kTroAnomaly]++;
      if (fails_closed(flow)) {
        counters[evt::kTroFailClosed]++;
        out.reason = Reason::kFail;
        return;
      }
      commit();
      counters[evt::kTroFailOpen]++;
      if (config.discontinuity_clears_set) flow.set.clear();
      if (offset <= next) flow.anomaly = true;
      out.discontinuity = true;
      scan(flow, uint64_t(from), payload + (from - offset), size_t(end - from), out, true);
      flow.next = uint64_t(end) + (fin ? 1 : 0);
      return;
    }

    if (cut.kind == HeldCut::Kind::kTail) throw std::logic_error("a tail hold reached the scan");
    // a split or tail hold without a free entry counts as an overlap even at next
    bool wins = cut.kind == HeldCut::Kind::kWins;
    commit();
    size_t skip = size_t(next - offset);
    if (timeout_copy) {
      counters[evt::kTroOoo]++;
      counters[evt::kTroFailOpen]++;
      bool first = timeout_copy == 1;
      if (first && config.discontinuity_clears_set) flow.set.clear();
      out.discontinuity = first;
      scan(flow, uint64_t(next), payload + skip, size_t(end - offset) - skip, out, first);
      flow.next = uint64_t(end) + (fin ? 1 : 0);
      return;
    }
    if (skip || wins) {
      counters[evt::kTroAnomaly]++;
      flow.anomaly = true;
    } else {
      counters[evt::kTroInOrder]++;
    }
    scan(flow, uint64_t(next), payload + skip, size_t(end - offset) - skip, out, false);
    flow.next = uint64_t(end) + (fin ? 1 : 0);
  }

  // mw_vdt: first condition that applies, then the alert record
  void verdict(Outcome& out, Flow* flow, bool was_blocked, const Parsed& parsed) {
    // a split pass with nothing to scan is a plain hold, which mw_vdt does not see
    bool split = cut.kind == HeldCut::Kind::kSplit;
    if (split && !out.scanned) {
      out.reason = Reason::kNone;
      return;
    }

    // the last pass of a kept frame takes what its earlier passes carried
    bool carried_fail = false, carried_drop = false;
    if (flow && cut.copy && !split) {
      carried_fail = flow->carry_fail;
      carried_drop = flow->carry_drop;
      out.carried_mirror = flow->carry_mirror;
      flow->carry_fail = flow->carry_drop = flow->carry_mirror = false;
    }
    Reason reason = Reason::kNone;
    uint8_t verdict_bits = out.actions & kVerdictMask;
    if (was_blocked) {
      reason = Reason::kBlocked;
    } else if (out.reason == Reason::kFail || carried_fail) {
      reason = Reason::kFail;
    } else if (carried_drop) {
      reason = Reason::kRule;
    } else if (out.reason == Reason::kTcp) {
      reason = Reason::kTcp;
    } else if (verdict_bits != kVerdictPass) {
      reason = Reason::kRule;
    } else if (parsed.status != ParseStatus::kOk && parsed.status != ParseStatus::kNonFlow && config.parse_error_drop) {
      reason = Reason::kParse;
    }
    out.reason = reason;
    out.dropped = reason != Reason::kNone;

    if (flow && verdict_bits == kVerdictBlock && !was_blocked) flow->blocked = true;

    // A scanned segment dropped by rule, or failed closed by a chain or set overflow behind
    // mw_tro, keeps its first new byte, so that the sender's resend of it is dropped too. mw_tro
    // has already moved next past these bytes and would pass the resend unscanned.
    bool saves = reason == Reason::kRule || (reason == Reason::kFail && overflow_fail);
    if (flow && flow->tcp && saves && out.new_bytes && !flow->drop_valid) {
      flow->drop_valid = true;
      flow->drop_offset = out.stream_start;
    }

    // A split pass leaves the marks above and its alert, and neither releases nor drops the
    // frame, so it counts no verdict and makes no mirror copy. Its mirror and drop verdicts wait
    // for the copy's last pass. A first pass replaces what a lost copy may have left, and a
    // copy split again adds to it.
    if (split) {
      if (flow) {
        bool fail = reason == Reason::kFail && overflow_fail, drop = reason == Reason::kRule;
        bool mirror = (out.actions & kActionMirror) && (reason == Reason::kNone || reason == Reason::kRule);
        flow->carry_fail = fail || (cut.copy && flow->carry_fail);
        flow->carry_drop = drop || (cut.copy && flow->carry_drop);
        flow->carry_mirror = mirror || (cut.copy && flow->carry_mirror);
      }
      out.dropped = false;
      out.reason = Reason::kNone;
    }
    static const int drop_counter[] = {evt::kVdtPass,       evt::kVdtDropFrame, evt::kVdtDropBlocked, evt::kVdtDropFail,
                                       evt::kVdtDropTcp,    evt::kVdtDropRule,  evt::kVdtDropParse};
    if (!split) counters[drop_counter[int(reason)]]++;

    // alert and mirror only for a pass, a rule drop or a parse drop
    if (reason != Reason::kNone && reason != Reason::kRule && reason != Reason::kParse) return;
    if (out.mirror() && !split) counters[evt::kVdtMirror]++;

    // one alert record, naming the lowest rule that alerts
    uint32_t content_rule = UINT32_MAX, header_rule = UINT32_MAX;
    for (uint32_t id : out.rules)
      if (tables->rules.rules.at(id).action & kActionAlert) content_rule = std::min(content_rule, id);
    for (uint32_t id : out.header_only)
      if (tables->header_actions.at(id) & kActionAlert) header_rule = std::min(header_rule, id);
    if (content_rule == UINT32_MAX && header_rule == UINT32_MAX) return;
    bool header_only = content_rule == UINT32_MAX ||
                       (!config.alert_prefers_content && header_rule != UINT32_MAX && header_rule < content_rule);
    AlertRecord& alert = out.alert;
    out.has_alert = true;
    alert.key = parsed.key;
    alert.ipv6 = parsed.ip_version == 6;
    alert.header_only = header_only;
    alert.parse_error = parsed.status == ParseStatus::kError || parsed.status == ParseStatus::kHeaderTooLong;
    alert.packet_length = uint16_t(out.frame_length);
    alert.rule = header_only ? header_rule : content_rule;
    alert.action = out.actions;
    alert.stream_offset = uint32_t(out.stream_start);
    counters[evt::kVdtAlert]++;
  }
};

Model::Model(const Config& config) : state_(std::make_unique<State>()) {
  state_->config = config;
}

Model::~Model() = default;

void Model::load_rules(const RuleSet& rules) {
  state_->tables = std::make_shared<Tables>(rules);
  state_->epoch++;
}

void Model::use_version(const RuleSet& rules, uint32_t epoch) {
  std::shared_ptr<Tables>& tables = state_->versions[epoch];
  if (!tables) tables = std::make_shared<Tables>(rules);
  state_->tables = tables;
  state_->epoch = epoch;
}

void Model::on_decide(std::function<void(const uint8_t* frame, size_t length)> hook) {
  state_->before_decide = std::move(hook);
}

bool Model::deciding_kept() const { return state_->kept != nullptr; }

std::shared_ptr<const RuleVersion> Model::version() const {
  if (state_->kept) return state_->kept;
  auto current = std::make_shared<RuleVersion>();
  current->tables = state_->tables;
  current->epoch = state_->epoch;
  return current;
}

void Model::keep_version(std::shared_ptr<const RuleVersion> version) { state_->kept = std::move(version); }

uint32_t Model::version_epoch(const RuleVersion& version) { return version.epoch; }

// A lost frame was accepted on s_axis but is never decided, so PRS_FRAME takes it here
void Model::count_lost() {
  state_->counters[evt::kTroHeldErr]++;
  state_->counters[evt::kPrsFrame]++;
}

const RuleSet& Model::rules() const { return state_->tables->rules; }

std::vector<uint32_t> Model::header_matches(const Parsed& parsed, bool with_flags) const {
  std::vector<uint32_t> ids;
  if (parsed.ip_version == 0) return ids;
  for (const auto& [id, h] : state_->tables->rules.headers) {
    if (!prefix_match(parsed.key.src, h.src, h.src_len) || !prefix_match(parsed.key.dst, h.dst, h.dst_len)) continue;
    if (h.proto >= 0 && h.proto != parsed.key.proto) continue;
    if (parsed.key.sport < h.sport_low || parsed.key.sport > h.sport_high) continue;
    if (parsed.key.dport < h.dport_low || parsed.key.dport > h.dport_high) continue;
    if (with_flags && (parsed.tcp_flags & h.flags_mask) != h.flags) continue;
    ids.push_back(id);
  }
  return ids;
}

// header classifier, on every frame that has an IP header and again on a re-injected one
void Model::classify(const Parsed& parsed, Outcome& out) {
  State& s = *state_;
  auto& counters = s.counters;
  std::vector<uint32_t> headers = header_matches(parsed, false);
  if (headers.size() > s.config.header_list_size) counters[evt::kHclHdrOvf]++;
  for (uint32_t id : headers) {
    auto it = s.tables->header_actions.find(id);
    if (it == s.tables->header_actions.end() || it->second == 0) continue;
    const HeaderRule& h = s.tables->rules.headers.at(id);
    if ((parsed.tcp_flags & h.flags_mask) != h.flags) continue;
    out.header_only.push_back(id);
    out.header_only_actions |= it->second;
  }
  if (!out.header_only.empty()) counters[evt::kHclHoMatch]++;
}

// a segment going into the held pool is classified and counted beyond next, and decided later
void Model::count_hold(const Parsed& parsed) {
  KeptSelection<State> selection(*state_);
  Outcome ignored;
  classify(parsed, ignored);
  state_->counters[evt::kTroOoo]++;
}

void Model::count_late_hold(const uint8_t* frame, size_t length) {
  count_hold(parse_frame(frame, length, state_->config));
}

Outcome Model::decide(const uint8_t* frame, size_t length, bool mac_error, const HeldCut& cut, int timeout_copy) {
  State& s = *state_;
  if (s.before_decide) s.before_decide(frame, length);
  KeptSelection<State> selection(s);
  s.cut = cut;
  s.timeout_copy = timeout_copy;
  s.overflow_fail = false;
  auto& counters = s.counters;
  Outcome out;
  out.packet = s.next_packet++;
  out.frame_length = uint32_t(length);
  out.epoch = s.epoch;
  out.kept = s.kept != nullptr;
  // a frame counts once, at the pass that decides it
  if (cut.kind != HeldCut::Kind::kSplit) counters[evt::kPrsFrame]++;

  Parsed parsed = parse_frame(frame, length, s.config);
  switch (parsed.status) {
    case ParseStatus::kError: counters[evt::kPrsParseErr]++; break;
    case ParseStatus::kHeaderTooLong: counters[evt::kPrsHdrLong]++; break;
    case ParseStatus::kNonFlow: counters[evt::kPrsNonFlow]++; break;
    case ParseStatus::kOk: break;
  }

  classify(parsed, out);

  // a bad frame changes no state
  bool bad = true;
  if (mac_error) {
    counters[evt::kPrsMacErr]++;
  } else if (length < s.config.min_frame_bytes) {
    counters[evt::kPrsRunt]++;
  } else if (length > s.config.max_frame_bytes) {
    counters[evt::kPrsOversize]++;
  } else if (parsed.truncated) {
    counters[evt::kPrsTrunc]++;
  } else {
    bad = false;
  }
  if (bad) {
    // The lookup happens at START, so a bad first frame of a flow still inserts it, with no
    // other state, and the flow's next frame takes its header list.
    if (parsed.status == ParseStatus::kOk && s.flows.find(parsed.key) == s.flows.end()) {
      s.insert(parsed, nullptr);
    }
    out.dropped = true;
    out.reason = Reason::kFrame;
    counters[evt::kVdtDropFrame]++;
    return out;
  }

  // a split pass leaves the header-only action to the frame's last pass, which mw_hcl matches again
  if (cut.kind == HeldCut::Kind::kSplit) {
    out.header_only.clear();
    out.header_only_actions = 0;
  }
  out.actions = header_only_action(out.header_only_actions);
  if (parsed.status != ParseStatus::kOk) {
    s.verdict(out, nullptr, false, parsed);
    return out;
  }

  // Without flow state (FLW_DRAM_ERR) the packet has no slot, so the group's fail mode decides it
  // alone: fail open scans the whole payload from stream offset 0 as a discontinuity. The flow's
  // state in the model is neither read nor changed.
  if (s.no_context) {
    Flow lost;
    lost.key = parsed.key;
    lost.tcp = parsed.key.proto == 6;
    s.assign_headers(lost, header_matches(parsed, false));
    if (parsed.payload_length && s.fails_closed(lost)) {
      counters[evt::kTroFailClosed]++;
      out.reason = Reason::kFail;
    } else if (parsed.payload_length) {
      counters[evt::kTroFailOpen]++;
      out.discontinuity = true;
      s.scan(lost, 0, frame + parsed.payload_offset, parsed.payload_length, out, true);
    }
    s.verdict(out, nullptr, false, parsed);
    return out;
  }

  Flow& flow = s.lookup(parsed, header_matches(parsed, false));
  out.has_flow = true;
  bool was_blocked = flow.blocked;
  if (!was_blocked || s.config.blocked_scans) {
    if (flow.tcp) {
      s.tcp(flow, parsed, frame, out);
    } else if (parsed.payload_length) {
      // each datagram alone, from offset 0, with nothing carried
      flow.set.clear();
      s.scan(flow, 0, frame + parsed.payload_offset, parsed.payload_length, out, true);
      flow.set.clear();
    }
  }
  s.verdict(out, &flow, was_blocked, parsed);
  return out;
}

bool stream_bytes(const Flow& flow, uint64_t start, size_t length, std::vector<uint8_t>& bytes) {
  for (auto run = flow.runs.rbegin(); run != flow.runs.rend(); ++run) {
    if (start >= run->start && start + length <= run->end()) {
      auto from = run->bytes.begin() + long(start - run->start);
      bytes.assign(from, from + long(length));
      return true;
    }
  }
  return false;
}

bool content_equal(const Content& content, const uint8_t* bytes, size_t length) {
  if (length != content.bytes.size()) return false;
  for (size_t i = 0; i < length; i++)
    if (content.nocase ? fold(bytes[i]) != fold(content.bytes[i]) : bytes[i] != content.bytes[i]) return false;
  return true;
}

bool Model::match_holds(const FlowKey& key, uint32_t content, uint64_t last) const {
  const Flow* flow = this->flow(key);
  auto it = state_->tables->rules.contents.find(content);
  if (!flow || it == state_->tables->rules.contents.end() || flow->runs.empty()) return false;
  size_t length = it->second.bytes.size();
  if (last + 1 < length) return false;
  std::vector<uint8_t> bytes;
  if (!flow->tcp) {
    const Run& datagram = flow->runs.back();
    if (last >= datagram.bytes.size()) return false;
    bytes.assign(datagram.bytes.begin() + long(last + 1 - length), datagram.bytes.begin() + long(last + 1));
  } else if (!stream_bytes(*flow, last + 1 - length, length, bytes)) {
    return false;
  }
  return content_equal(it->second, bytes.data(), bytes.size());
}

Outcome Model::packet_without_context(const uint8_t* frame, size_t length) {
  Parsed parsed = parse_frame(frame, length, state_->config);
  if (parsed.status == ParseStatus::kOk && flow(parsed.key))
    throw std::logic_error("a lost context is modelled only for a flow the model does not know");
  state_->no_context = true;
  Outcome out;
  try {
    out = packet(frame, length, false);
  } catch (...) {
    state_->no_context = false;
    throw;
  }
  state_->no_context = false;
  return out;
}

bool Model::forget(const FlowKey& key) { return state_->flows.erase(key) != 0; }

const Flow* Model::flow(const FlowKey& key) const {
  auto it = state_->flows.find(key);
  return it == state_->flows.end() ? nullptr : &it->second;
}

bool Model::move_stream(const FlowKey& key, uint64_t offset) {
  auto it = state_->flows.find(key);
  if (it == state_->flows.end()) return false;
  Flow& flow = it->second;
  if (!flow.tcp || !flow.synced || flow.next != 0 || !flow.runs.empty() || !flow.set.empty()) return false;
  flow.base_seq -= uint32_t(offset);
  flow.next = offset;
  return true;
}

bool Model::jump_stream(const FlowKey& key, uint64_t offset) {
  auto it = state_->flows.find(key);
  if (it == state_->flows.end()) return false;
  Flow& flow = it->second;
  if (!flow.tcp || !flow.synced || offset < flow.next) return false;
  flow.base_seq -= uint32_t(offset - flow.next);
  flow.next = offset;
  return true;
}

std::vector<const Flow*> Model::flows() const {
  std::vector<const Flow*> list;
  for (const auto& [key, flow] : state_->flows) list.push_back(&flow);
  return list;
}

const std::array<uint64_t, evt::kCount>& Model::counters() const { return state_->counters; }

Config& Model::config() { return state_->config; }

}  // namespace mw
