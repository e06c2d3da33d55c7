// Reference brute-force string search over a byte stream
#pragma once

#include <algorithm>
#include <cstdint>
#include <tuple>
#include <vector>

namespace mw_ref {

struct SearchString {
  std::vector<uint8_t> bytes;
  bool case_sensitive = true;
  uint32_t content_id = 0;
};

// Offsets are stream offsets: end is the offset of the last byte
struct SearchMatch {
  uint32_t content_id = 0;
  uint64_t start = 0;
  uint64_t end = 0;
};

inline bool operator==(const SearchMatch& a, const SearchMatch& b) {
  return a.content_id == b.content_id && a.start == b.start && a.end == b.end;
}

inline uint8_t fold_byte(uint8_t byte) { return (byte >= 'A' && byte <= 'Z') ? uint8_t(byte + ('a' - 'A')) : byte; }

inline bool match_at(const SearchString& string, const std::vector<uint8_t>& stream, size_t position) {
  if (string.bytes.empty() || position + string.bytes.size() > stream.size()) return false;
  for (size_t i = 0; i < string.bytes.size(); ++i) {
    uint8_t seen = stream[position + i];
    uint8_t wanted = string.bytes[i];
    if (string.case_sensitive ? seen != wanted : fold_byte(seen) != fold_byte(wanted)) return false;
  }
  return true;
}

// Sorted by start, then end, then content ID
inline void sort_matches(std::vector<SearchMatch>& matches) {
  std::sort(matches.begin(), matches.end(), [](const SearchMatch& a, const SearchMatch& b) {
    return std::tie(a.start, a.end, a.content_id) < std::tie(b.start, b.end, b.content_id);
  });
}

// Every occurrence of every string; stream[0] is at stream offset base
inline std::vector<SearchMatch> search_all(const std::vector<SearchString>& strings, const std::vector<uint8_t>& stream,
                                           uint64_t base = 0) {
  std::vector<SearchMatch> matches;
  for (size_t position = 0; position < stream.size(); ++position)
    for (const SearchString& string : strings)
      if (match_at(string, stream, position))
        matches.push_back({string.content_id, base + position, base + position + string.bytes.size() - 1});
  sort_matches(matches);
  return matches;
}

// Occurrences lying wholly in [window_start, window_end), in stream offsets
inline std::vector<SearchMatch> search_window(const std::vector<SearchString>& strings,
                                              const std::vector<uint8_t>& stream, uint64_t window_start,
                                              uint64_t window_end, uint64_t base = 0) {
  std::vector<SearchMatch> matches;
  for (const SearchMatch& match : search_all(strings, stream, base))
    if (match.start >= window_start && match.end < window_end) matches.push_back(match);
  return matches;
}

// Occurrences whose last byte lies in [from, to): the matches a segment completes
inline std::vector<SearchMatch> search_ending_in(const std::vector<SearchString>& strings,
                                                 const std::vector<uint8_t>& stream, uint64_t from, uint64_t to,
                                                 uint64_t base = 0) {
  std::vector<SearchMatch> matches;
  for (const SearchMatch& match : search_all(strings, stream, base))
    if (match.end >= from && match.end < to) matches.push_back(match);
  return matches;
}

}  // namespace mw_ref
