// Directed tests of the model's pending chains and shared-content check counts
#include <cstdio>
#include <string>
#include <vector>

#include "mw_model.h"

using namespace mw;

namespace {

int failures = 0;
int checks = 0;
const char* test_name = "";

#define EXPECT(condition)                                                                   \
  do {                                                                                      \
    checks++;                                                                               \
    if (!(condition)) {                                                                     \
      failures++;                                                                           \
      std::printf("FAIL %s:%d: %s (in %s)\n", __FILE__, __LINE__, #condition, test_name); \
    }                                                                                       \
  } while (0)

std::vector<uint8_t> frame(const std::string& payload, uint32_t seq, uint8_t flags = kAck, uint16_t sport = 40000) {
  std::vector<uint8_t> f(54, 0);
  f[0] = 2;
  f[6] = 2;
  f[12] = 0x08;
  f[14] = 0x45;
  size_t total = 40 + payload.size();
  f[16] = uint8_t(total >> 8);
  f[17] = uint8_t(total);
  f[22] = 64;
  f[23] = 6;
  f[26] = 192, f[27] = 168, f[28] = 0, f[29] = 1;
  f[30] = 10, f[31] = 0, f[32] = 0, f[33] = 1;
  f[34] = uint8_t(sport >> 8);
  f[35] = uint8_t(sport);
  f[37] = 80;
  for (int i = 0; i < 4; i++) f[size_t(38 + i)] = uint8_t(seq >> (24 - 8 * i));
  f[46] = 0x50;
  f[47] = flags;
  f.insert(f.end(), payload.begin(), payload.end());
  if (f.size() < 60) f.resize(60, 0);
  return f;
}

struct Bed {
  RuleSet rules;
  Config config;
  std::unique_ptr<Model> model;
  uint32_t seq = 1000;

  Bed() {
    HeaderRule any;
    rules.headers[0] = any;
    config.pending_chains = true;
  }
  void content(uint32_t id, const std::string& bytes, int anchor_class = 4, bool nocase = false) {
    Content c;
    c.id = id;
    c.bytes.assign(bytes.begin(), bytes.end());
    c.anchor_class = anchor_class;
    c.nocase = nocase;
    rules.contents[id] = c;
    Rule r;
    r.id = id;
    r.action = kVerdictPass | kActionAlert;
    r.contents = {ContentRef{id}};
    rules.rules[id] = r;
  }
  void start() {
    model = std::make_unique<Model>(config);
    model->load_rules(rules);
    auto syn = frame("", seq - 1, kSyn);
    model->packet(syn.data(), syn.size());
  }
  Outcome send(const std::string& payload, bool bad = false) {
    auto f = frame(payload, seq);
    Outcome out = model->packet(f.data(), f.size(), bad);
    if (!bad) seq += uint32_t(payload.size());
    return out;
  }
};

bool found(const Outcome& out, uint32_t content, uint64_t start) {
  for (const Match& m : out.matches)
    if (m.content == content && m.start == start) return true;
  return false;
}

void test_long_string() {
  test_name = "1,024-byte string over 1-byte to 9,000-byte segments";
  std::string text;
  for (int i = 0; i < 1024; i++) text += char('a' + (i * 7 + i / 26) % 26);
  for (size_t piece : {size_t(1), size_t(3), size_t(100), size_t(600)}) {
    Bed bed;
    bed.content(1, text, 16);
    bed.start();
    std::string stream = std::string(50, '.') + text + "..";
    Outcome last;
    size_t matches = 0;
    for (size_t at = 0; at < stream.size(); at += piece) {
      last = bed.send(stream.substr(at, piece));
      matches += last.matches.size();
    }
    EXPECT(matches == 1);
    EXPECT(bed.model->counters()[evt::kVerChainOvf] == 0);
  }
  Bed bed;
  bed.content(1, text, 8);
  bed.start();
  std::string jumbo = std::string(8900, '-') + text.substr(0, 100);
  Outcome first = bed.send(jumbo);
  Outcome second = bed.send(text.substr(100) + std::string(8000, '-'));
  EXPECT(first.matches.empty() && found(second, 1, 8900));
}

void test_chain_overflow() {
  test_name = "five open chains";
  for (bool closed : {false, true}) {
    Bed bed;
    bed.content(1, "abcdefghij-one", 4);
    bed.content(2, "bcdefghij-two", 4);
    bed.content(3, "cdefghij-three", 4);
    bed.content(4, "defghij-four", 4);
    bed.content(5, "efghij-five", 4);
    if (closed) bed.config.fail_closed_groups = 1;
    bed.start();
    Outcome a = bed.send("......abcdefghij");
    EXPECT(bed.model->counters()[evt::kVerChainOvf] == 1);
    EXPECT(a.dropped == closed);
    EXPECT(!closed || a.reason == Reason::kFail);
    const Flow* flow = bed.model->flows().front();
    EXPECT(flow->chains.size() == 4);
    Outcome b = bed.send("-five....");
    EXPECT(b.matches.empty());
  }
  test_name = "four open chains";
  Bed bed;
  bed.content(1, "abcdefghij-one", 4);
  bed.content(2, "bcdefghij-two", 4);
  bed.content(3, "cdefghij-three", 4);
  bed.content(4, "defghij-four", 4);
  bed.start();
  bed.send("......abcdefghij");
  EXPECT(bed.model->counters()[evt::kVerChainOvf] == 0);
  Outcome b = bed.send("-four...");
  EXPECT(found(b, 4, 9));
}

void test_chain_drops() {
  test_name = "chains dropped on a discontinuity, kept over a bad frame";
  Bed bed;
  bed.content(1, "needle-across-segments", 4);
  bed.start();
  bed.send("....needle-acr");
  bed.send("oss-segm", true);
  Outcome good = bed.send("oss-segments");
  EXPECT(found(good, 1, 4));
  bed.send("....needle-acr");
  bed.seq += 5;  // a gap, fail open
  Outcome gap = bed.send("oss-segments..needle-across-segments");
  EXPECT(gap.discontinuity && gap.matches.size() == 1);

  test_name = "chains dropped on an epoch change";
  Bed swap;
  swap.content(1, "needle-across-segments", 4);
  swap.start();
  swap.send("....needle-acr");
  swap.model->load_rules(swap.rules);
  Outcome after = swap.send("oss-segments");
  EXPECT(after.matches.empty());
}

void test_case_twins() {
  test_name = "case twins across a boundary";
  for (size_t length : {size_t(4), size_t(5), size_t(17), size_t(40)}) {
    std::string text;
    for (size_t i = 0; i < length; i++) text += char((i % 2 ? 'a' : 'A') + i % 26);
    std::string lower;
    for (char c : text) lower += char(c >= 'A' && c <= 'Z' ? c + 32 : c);
    Bed bed;
    bed.content(1, text, 4, false);
    bed.content(2, text, 4, true);
    bed.start();
    std::string stream = "...." + text + "++" + lower + "..";
    size_t half = stream.size() / 2 + 1;
    Outcome a = bed.send(stream.substr(0, half));
    Outcome b = bed.send(stream.substr(half));
    std::vector<Match> all = a.matches;
    all.insert(all.end(), b.matches.begin(), b.matches.end());
    int exact = 0, folded = 0;
    for (const Match& m : all) (m.content == 1 ? exact : folded)++;
    EXPECT(exact == 1 && folded == 2);
  }
}

void test_shared_checks() {
  test_name = "shared content checks";
  Bed bed;
  bed.content(1, "shared-content", 4);
  for (uint32_t i = 0; i < 135; i++) {
    bed.content(100 + i, "companion-" + std::to_string(1000 + i), 8);
    Rule r;
    r.id = 1000 + i;
    r.action = kVerdictDrop;
    r.contents = {ContentRef{1}, ContentRef{100 + i}};
    bed.rules.rules[r.id] = r;
  }
  bed.config.shared_contents = {1};
  bed.start();
  uint64_t before = bed.model->counters()[evt::kRulCheck];
  bed.send("..shared-content..");
  // rule 1 alone names no other content
  EXPECT(bed.model->counters()[evt::kRulCheck] - before == 1);
  bed.send("..companion-1007..");
  before = bed.model->counters()[evt::kRulCheck];
  Outcome out = bed.send("..shared-content..");
  EXPECT(bed.model->counters()[evt::kRulCheck] - before == 2);
  EXPECT(out.dropped);
}

}  // namespace

int main() {
  test_long_string();
  test_chain_overflow();
  test_chain_drops();
  test_case_twins();
  test_shared_checks();
  std::printf("content_test: %d checks, %d failed\n", checks, failures);
  if (failures) std::printf("FAIL test-model-content\n");
  else std::printf("PASS test-model-content\n");
  return failures ? 1 : 0;
}
