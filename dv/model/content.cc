// Pending chains: strings that run past the end of a segment
#include <algorithm>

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

}  // namespace mw
