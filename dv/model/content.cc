// Pending chains: strings that run past the end of a segment
#include <algorithm>
#include <cstdint>

#include "mw_model.h"

namespace mw {

namespace {

uint8_t fold(uint8_t byte) { return (byte >= 'A' && byte <= 'Z') ? byte + 32 : byte; }

std::string folded(const uint8_t* bytes, size_t length) {
  std::string text(length, '\0');
  for (size_t i = 0; i < length; i++) text[i] = char(fold(bytes[i]));
  return text;
}

bool prefix_equal(const Content& content, const uint8_t* bytes, size_t length) {
  for (size_t i = 0; i < length; i++)
    if (content.nocase ? fold(bytes[i]) != fold(content.bytes[i]) : bytes[i] != content.bytes[i]) return false;
  return true;
}

}  // namespace

bool ChainKey::operator<(const ChainKey& other) const {
  if (start != other.start) return start < other.start;
  return anchor_class < other.anchor_class;
}

bool ChainKey::operator==(const ChainKey& other) const {
  return start == other.start && anchor_class == other.anchor_class;
}

void AnchorIndex::build(const RuleSet& rules) {
  by_anchor.clear();
  longest = 0;
  for (const auto& [id, content] : rules.contents) {
    size_t anchor = size_t(content.anchor_class);
    if (content.bytes.size() < anchor) continue;
    by_anchor[{content.anchor_class, folded(content.bytes.data(), anchor)}].push_back(id);
    longest = std::max(longest, content.bytes.size());
  }
}

size_t pending_chains(const RuleSet& rules, const AnchorIndex& index, Flow& flow, const Run& run, size_t base,
                      std::vector<Match>& found, size_t limit) {
  // a string whose anchor ended before this segment is found only through a kept chain
  uint64_t segment_start = run.start + base;
  auto lost = [&](const Match& match) {
    const Content& content = rules.contents.at(match.content);
    if (match.start + uint64_t(content.anchor_class) > segment_start) return false;
    ChainKey key{match.start, content.anchor_class};
    return std::find(flow.chains.begin(), flow.chains.end(), key) == flow.chains.end();
  };
  found.erase(std::remove_if(found.begin(), found.end(), lost), found.end());

  // chains open at the new end: a string with its anchor complete and every byte so far equal
  std::vector<ChainKey> open;
  size_t end = run.bytes.size();
  size_t first = end > index.longest ? end - index.longest : 0;
  for (size_t at = first; at < end; at++) {
    for (int anchor_class : {4, 8, 16}) {
      size_t anchor = size_t(anchor_class);
      if (at + anchor > end) continue;
      auto entry = index.by_anchor.find({anchor_class, folded(run.bytes.data() + at, anchor)});
      if (entry == index.by_anchor.end()) continue;
      ChainKey key{run.start + at, anchor_class};
      bool carried = run.start + at + anchor <= segment_start;
      if (carried && std::find(flow.chains.begin(), flow.chains.end(), key) == flow.chains.end()) continue;
      for (uint32_t id : entry->second) {
        const Content& content = rules.contents.at(id);
        if (content.bytes.size() <= end - at) continue;
        if (prefix_equal(content, run.bytes.data() + at, end - at)) {
          open.push_back(key);
          break;
        }
      }
    }
  }
  std::sort(open.begin(), open.end());
  size_t count = open.size();
  if (open.size() > limit) open.resize(limit);
  flow.chains = open;
  return count;
}

std::map<uint32_t, KeepMode> keep_modes(const RuleSet& rules) {
  struct Pull {
    bool uses = false, late = false, early = false, one_header = true, bounded = true;
    uint32_t header = 0;
    uint64_t limit = 0;
  };
  std::map<uint32_t, Pull> pulls;
  for (const auto& [id, rule] : rules.rules) {
    bool modifiers = std::any_of(rule.contents.begin(), rule.contents.end(),
                                 [](const ContentRef& ref) { return ref.positional(); });
    if (rule.contents.size() < 2 && !modifiers) continue;
    for (size_t i = 0; i < rule.contents.size(); i++) {
      const ContentRef& own = rule.contents[i];
      const ContentRef* next = i + 1 < rule.contents.size() ? &rule.contents[i + 1] : nullptr;
      Pull& pull = pulls[own.content];
      if (pull.uses && pull.header != rule.header) pull.one_header = false;
      pull.uses = true;
      pull.header = rule.header;

      // a later occurrence serves every check an earlier one serves, or the reverse
      if (modifiers) {
        if (own.offset != kUnset || own.distance != kUnset || (next && next->within != kUnset)) pull.late = true;
        if (own.depth != kUnset || own.within != kUnset || (next && next->distance != kUnset)) pull.early = true;
      }

      // the largest end offset at which this position can still pass its own bounds, the
      // tighter one when it has both
      int64_t bound = INT64_MAX;
      if (own.depth != kUnset) bound = (own.offset == kUnset ? 0 : own.offset) + own.depth - 1;
      if (i == 0 && own.within != kUnset) bound = std::min(bound, own.within - 1);
      if (bound == INT64_MAX) pull.bounded = false;
      else pull.limit = std::max(pull.limit, uint64_t(std::max<int64_t>(bound, 0)));
    }
  }

  std::map<uint32_t, KeepMode> modes;
  for (const auto& [content, pull] : pulls) {
    KeepMode& mode = modes[content];
    mode.keep = pull.late && pull.early ? Keep::kEvery : pull.late ? Keep::kLast : Keep::kFirst;
    mode.header_valid = pull.one_header;
    mode.header = pull.header;
    mode.limit_valid = pull.bounded;
    mode.limit = pull.limit;
  }
  return modes;
}

}  // namespace mw
