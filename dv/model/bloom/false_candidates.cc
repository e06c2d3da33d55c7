// False candidates a cycle on random payload with the Bloom image of a full rule set
#include <array>
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "../ref/mw_ref_bloom.h"

namespace {

constexpr double kTarget = 0.08;

int class_of_width(int width) { return width == 4 ? 0 : width == 8 ? 1 : width == 16 ? 2 : -1; }

std::vector<uint8_t> from_hex(const std::string& text) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i + 1 < text.size(); i += 2) bytes.push_back(uint8_t(std::stoul(text.substr(i, 2), nullptr, 16)));
  return bytes;
}

// content ID CASE CLASS HEX lines of the rule-set text format
bool read_anchors(const std::string& path, std::vector<mw_ref::Anchor>& anchors, int& contents) {
  std::ifstream file(path);
  if (!file) {
    std::printf("cannot open %s\n", path.c_str());
    return false;
  }
  std::string line;
  contents = 0;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string kind, id, nocase, hex;
    int width = 0;
    if (!(fields >> kind) || kind != "content") continue;
    if (!(fields >> id >> nocase >> width >> hex)) {
      std::printf("bad content line: %s\n", line.c_str());
      return false;
    }
    std::vector<uint8_t> data = from_hex(hex);
    mw_ref::Anchor anchor;
    anchor.anchor_class = class_of_width(width);
    if (anchor.anchor_class < 0 || int(data.size()) < width) {
      std::printf("content %s: class %d does not fit its %zu bytes\n", id.c_str(), width, data.size());
      return false;
    }
    for (int i = 0; i < width; ++i) anchor.bytes.push_back(mw_ref::fold_byte(data[i]));
    anchors.push_back(anchor);
    ++contents;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3) {
    std::printf("usage: %s RULES H3_VH [PAYLOAD_BYTES] [SEED]\nFAIL test-dr13-model\n", argv[0]);
    return 1;
  }
  std::string rules_path = argv[1];
  std::string h3_path = argv[2];
  uint64_t payload_bytes = argc > 3 ? std::stoull(argv[3]) : uint64_t(1) << 20;
  uint64_t seed = argc > 4 ? std::stoull(argv[4]) : 1;

  // H3 table from the include file
  mw_ref::H3Table table;
  try {
    table = mw_ref::read_h3_table(h3_path);
  } catch (const std::exception& error) {
    std::printf("H3 table in %s does not parse: %s\nFAIL test-dr13-model\n", h3_path.c_str(), error.what());
    return 1;
  }
  int zero_entries = 0;
  for (int c = 0; c < mw_ref::kAnchorClasses; ++c)
    for (int k = 0; k < mw_ref::kBloomHashes; ++k)
      for (int j = 0; j < mw_ref::kWindowBytes[c]; ++j)
        for (int b = 0; b < 8; ++b) zero_entries += table.q[c][k][j][b] == 0;
  if (zero_entries > 0) std::printf("warning: %d H3 entries in use are zero\n", zero_entries);

  // anchors and Bloom image
  std::vector<mw_ref::Anchor> anchors;
  int contents = 0;
  if (!read_anchors(rules_path, anchors, contents)) {
    std::printf("FAIL test-dr13-model\n");
    return 1;
  }
  mw_ref::BloomImage image = mw_ref::build_bloom(table, anchors);
  std::set<std::vector<uint8_t>> true_anchors[mw_ref::kAnchorClasses];
  for (const mw_ref::Anchor& anchor : anchors) true_anchors[anchor.anchor_class].insert(anchor.bytes);

  std::printf("%d contents from %s\n", contents, rules_path.c_str());
  double expected_per_cycle = 0;
  for (int c = 0; c < mw_ref::kAnchorClasses; ++c) {
    int strings = 0;
    for (const mw_ref::Anchor& anchor : anchors) strings += anchor.anchor_class == c;
    double rate = 1;
    std::printf("class %2d: %5d strings, %5zu distinct anchors, partition fill", mw_ref::kWindowBytes[c], strings,
                true_anchors[c].size());
    for (int k = 0; k < mw_ref::kBloomHashes; ++k) {
      int set = 0;
      for (bool bit : image.part[c][k]) set += bit;
      double fill = double(set) / mw_ref::kBloomPartBits;
      rate *= fill;
      std::printf(" %.4f", fill);
    }
    std::printf(", false-positive rate from fill %.2e\n", rate);
    expected_per_cycle += rate * mw_ref::kBeatBytes;
  }

  // scan, carrying the last 15 bytes as history
  std::mt19937_64 rng(seed);
  std::vector<uint8_t> history;
  std::vector<uint8_t> beat(mw_ref::kBeatBytes);
  uint64_t beats = payload_bytes / mw_ref::kBeatBytes;
  uint64_t false_hits[mw_ref::kAnchorClasses] = {};
  uint64_t true_hits = 0;
  for (uint64_t n = 0; n < beats; ++n) {
    for (int i = 0; i < mw_ref::kBeatBytes; i += 8) {
      uint64_t random = rng();
      for (int b = 0; b < 8; ++b) beat[i + b] = uint8_t(random >> (8 * b));
    }
    std::bitset<3 * mw_ref::kBeatBytes> hits = mw_ref::hit_vector(image, table, history, beat);
    if (hits.any()) {
      std::vector<uint8_t> bytes = history;
      bytes.insert(bytes.end(), beat.begin(), beat.end());
      for (int c = 0; c < mw_ref::kAnchorClasses; ++c) {
        for (int p = 0; p < mw_ref::kBeatBytes; ++p) {
          if (!hits.test(mw_ref::kBeatBytes * c + p)) continue;
          int last = int(history.size()) + p;
          std::vector<uint8_t> window;
          for (int i = last - mw_ref::kWindowBytes[c] + 1; i <= last; ++i)
            window.push_back(mw_ref::fold_byte(bytes[i]));
          if (true_anchors[c].count(window))
            ++true_hits;
          else
            ++false_hits[c];
        }
      }
    }
    history.insert(history.end(), beat.begin(), beat.end());
    if (history.size() > size_t(mw_ref::kTailBytes)) history.erase(history.begin(), history.end() - mw_ref::kTailBytes);
  }

  uint64_t false_total = false_hits[0] + false_hits[1] + false_hits[2];
  double per_cycle = beats ? double(false_total) / double(beats) : 0;
  std::printf("%llu bytes in %llu beats (seed %llu): false candidates by class %llu %llu %llu, true anchors %llu\n",
              static_cast<unsigned long long>(beats * mw_ref::kBeatBytes), static_cast<unsigned long long>(beats),
              static_cast<unsigned long long>(seed), static_cast<unsigned long long>(false_hits[0]),
              static_cast<unsigned long long>(false_hits[1]), static_cast<unsigned long long>(false_hits[2]),
              static_cast<unsigned long long>(true_hits));
  std::printf("expected from partition fill %.4f per_cycle\n", expected_per_cycle);
  std::printf("RESULT dr13_false_candidates_model %.4f per_cycle\n", per_cycle);
  bool ok = beats > 0 && contents > 0 && per_cycle <= kTarget;
  std::printf("%s test-dr13-model (target %.2f per cycle)\n", ok ? "PASS" : "FAIL", kTarget);
  return ok ? 0 : 1;
}
