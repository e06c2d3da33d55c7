// Self-test of mw_ref_search.h
#include "../mw_ref_search.h"

#include <cctype>
#include <random>
#include <string>

#include "ref_check.h"

using namespace mw_ref;

static std::vector<uint8_t> bytes_of(const std::string& text) { return std::vector<uint8_t>(text.begin(), text.end()); }

// Second implementation with std::string::find on lowered copies
static std::vector<SearchMatch> find_based(const std::vector<SearchString>& strings, const std::string& stream) {
  std::vector<SearchMatch> matches;
  std::string lowered = stream;
  for (char& c : lowered) c = char(std::tolower(static_cast<unsigned char>(c)));
  for (const SearchString& string : strings) {
    std::string needle(string.bytes.begin(), string.bytes.end());
    const std::string& haystack = string.case_sensitive ? stream : lowered;
    if (!string.case_sensitive)
      for (char& c : needle) c = char(std::tolower(static_cast<unsigned char>(c)));
    for (size_t at = haystack.find(needle); at != std::string::npos; at = haystack.find(needle, at + 1))
      matches.push_back({string.content_id, at, at + needle.size() - 1});
  }
  sort_matches(matches);
  return matches;
}

int main() {
  std::vector<SearchString> strings = {
      {bytes_of("GET /"), true, 1},
      {bytes_of("get /"), false, 2},
      {bytes_of("/cgi-bin/phf"), false, 3},
      {bytes_of("/cgi-bin/"), true, 4},
      {bytes_of("phf"), true, 5},
  };
  std::string text = "GET /cgi-bin/PHF HTTP/1.0\r\nget /cgi-bin/phf";
  std::vector<SearchMatch> matches = search_all(strings, bytes_of(text), 1000);
  std::vector<SearchMatch> expected = {
      {1, 1000, 1004}, {2, 1000, 1004}, {3, 1004, 1015}, {4, 1004, 1012}, {2, 1027, 1031},
      {3, 1031, 1042}, {4, 1031, 1039}, {5, 1040, 1042},
  };
  sort_matches(expected);
  REF_CHECK(matches == expected);
  REF_CHECK_EQ(matches[2].content_id, 4);  // same start, shorter first
  REF_CHECK_EQ(matches[3].content_id, 3);

  // window and segment helpers
  std::vector<SearchMatch> window = search_window(strings, bytes_of(text), 1004, 1016, 1000);
  REF_CHECK_EQ(window.size(), 2u);
  REF_CHECK_EQ(window[0].content_id, 4);
  REF_CHECK_EQ(window[1].content_id, 3);
  REF_CHECK_EQ(search_window(strings, bytes_of(text), 1004, 1015, 1000).size(), 1u);
  std::vector<SearchMatch> ending = search_ending_in(strings, bytes_of(text), 1035, 1043, 1000);
  REF_CHECK_EQ(ending.size(), 3u);
  REF_CHECK_EQ(ending[0].start, 1031u);

  // self-overlapping string over a run of one byte
  std::vector<SearchString> run = {{std::vector<uint8_t>(100, 'A'), true, 9}};
  REF_CHECK_EQ(search_all(run, std::vector<uint8_t>(1000, 'A')).size(), 901u);
  REF_CHECK_EQ(search_all(run, std::vector<uint8_t>(99, 'A')).size(), 0u);
  run[0].case_sensitive = false;
  REF_CHECK_EQ(search_all(run, std::vector<uint8_t>(100, 'a')).size(), 1u);

  // folding is A-Z only
  std::vector<SearchString> symbols = {{bytes_of("[x]"), false, 1}, {std::vector<uint8_t>{0xC0}, false, 2}};
  REF_CHECK_EQ(search_all(symbols, bytes_of("{X}")).size(), 0u);
  REF_CHECK_EQ(search_all(symbols, bytes_of("[X]")).size(), 1u);
  REF_CHECK_EQ(search_all(symbols, std::vector<uint8_t>{0xE0}).size(), 0u);

  // random cross-check on a small alphabet
  std::mt19937_64 rng(3);
  int mismatches = 0;
  for (int n = 0; n < 200; ++n) {
    std::vector<SearchString> random_strings;
    for (uint32_t id = 0; id < 12; ++id) {
      std::string word;
      int length = 1 + int(rng() % 6);
      for (int i = 0; i < length; ++i) word.push_back("abAB"[rng() % 4]);
      random_strings.push_back({bytes_of(word), rng() % 2 == 0, id});
    }
    std::string stream;
    for (int i = 0; i < 300; ++i) stream.push_back("abAB"[rng() % 4]);
    if (!(search_all(random_strings, bytes_of(stream)) == find_based(random_strings, stream))) ++mismatches;
  }
  REF_CHECK_EQ(mismatches, 0);

  return ref_result("test-ref search");
}
