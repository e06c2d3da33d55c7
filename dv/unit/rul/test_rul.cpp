// mw_rul unit test: content events against the reference rule evaluation
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "../../common/bits.h"
#include "Vmw_rul.h"
#include "mw_compile.h"
#include "mw_ref_rule.h"
#include "verilated.h"

namespace {

// Sizes, as passed to Verilator with -G
constexpr int kSlots = 16;
constexpr int kHandlers = 8;
constexpr int kContents = 256;
constexpr int kRules = 1024;
constexpr int kLists = 512;
constexpr int kModBlocks = 256;
constexpr int kBuckets = 256;
constexpr int kGroups = 256;

// Record types and field positions, as in the include files
constexpr int kStart = 0, kEnd = 1, kFill = 2, kEvict = 3, kFlush = 4;
constexpr int kStEpoch = 19, kStProto = 320, kStHdrCnt = 488, kStHdrOvf = 493;
constexpr int kStHdrGroup = 512, kStHdrIds = 520, kStFlwStat = 712, kStTroAct = 716;
constexpr int kStDisc = 719, kStScanLen = 739, kStStreamOff = 753, kStNewflow = 785, kStEpochChg = 786;
constexpr int kEnStatus = 18, kEnRulAct = 40, kEnRulRule = 44, kEnRulValid = 59;
constexpr int kEnRulSetOvf = 60, kEnRulAlertValid = 61, kEnRulStatic = 62, kEnRulAlertRule = 64;
constexpr int kCxRgroup = 306, kCxHdrCnt = 310, kCxHdrOvf = 315, kCxHdrIds = 316;
constexpr int kCxListed = 508, kCxWrapped = 509, kCxHigh = 510, kCxSetCnt = 1004;
constexpr int kKeepFirst = 0, kKeepEvery = 1, kKeepLast = 2, kKeepNone = 3;
constexpr int kFlwHit = 0, kFlwFilled = 1, kFlwNew = 2, kFlwFull = 3, kFlwNone = 5;
constexpr int kTroScan = 0, kTroNoscan = 1;
constexpr int kTblContent = 0x20, kTblList = 0x21, kTblRule = 0x22, kTblMod = 0x23,
              kTblShared = 0x24, kTblGroup = 0x25;
constexpr uint64_t kSetBase = 0x40000000ull;
constexpr int kFlows = 40;
constexpr uint64_t kCycleLimit = 2000000;

using Bits = std::array<uint32_t, 32>;

using mw_bits::get;
using mw_bits::put;

std::mt19937_64 rng(20261220);
int rnd(int n) { return int(rng() % uint64_t(n)); }
bool chance(int percent) { return rnd(100) < percent; }

// One step of stimulus: a beat on up_*, a staged line on stg_*, or a pause
struct Step {
  enum Kind { kBeat, kStage, kIdle } kind = kBeat;
  bool ctl = false;
  int type = 0;
  uint32_t slot = 0, flow = 0, tag = 0;
  Bits data{};
  bool lane = false;
  uint64_t lane_bits = 0;
  int handler = 0, line = 0;
  std::array<uint32_t, 16> line_data{};
};

struct Expect {
  int type;
  uint32_t slot, flow, tag;
  Bits data;
};

// A flow's rule slice as the context carries it, plus its matched set
struct Slice {
  bool listed = false;
  int group = 0;
  int hdr_cnt = 0;
  bool hdr_ovf = false;
  std::array<uint16_t, 16> ids{};
  std::vector<mw_ref::SetEntry> set;
  unsigned written = 0;  // lines written by a commit since the FILL
  bool wrapped = false, high = false;  // stream offset bits
};

struct Tables {
  mw_ref::RuleSet rules;
  std::vector<int> list_index;  // per content, list pool index
  std::map<std::pair<uint16_t, uint16_t>, int> group_lines;  // (content, header ID) to its lines
};

struct Totals {
  uint64_t events = 0, checks = 0, matches = 0, overflows = 0, mod_checks = 0, list_reads = 0;
  uint64_t index_reads = 0, group_checks = 0;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> ctx{new VerilatedContext};
  std::unique_ptr<Vmw_rul> top{new Vmw_rul{ctx.get()}};
  uint64_t cycle = 0;
  int errors = 0;

  Tables bank[2];
  std::array<int, kSlots> slot_flow{};  // -1 when empty
  std::array<Slice, kSlots> slot_state;
  std::array<bool, kSlots> slot_new{};
  std::array<Slice, kFlows> dram_ctx;  // the model's context store
  std::map<uint64_t, std::array<uint32_t, 16>> dram;  // what the design wrote, by line address
  int epoch = 0;
  int next_handler = 0;

  std::deque<Step> steps;
  std::deque<Expect> expect;
  Totals want, seen;
  int dn_ready_pct = 100;
  int up_gap_pct = 0;

  // DRAM responder state
  struct WriteReq {
    uint64_t addr;
    int beats;
  };
  std::deque<WriteReq> wr_reqs;
  std::deque<WriteReq> wr_expect;  // write-back of each EVICT, in EVICT order
  std::deque<std::pair<uint64_t, bool>> b_queue;  // due cycle, error
  int wr_beat = 0;
  uint64_t writes = 0, write_beats = 0;

  void fail(const char *what) {
    if (errors < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what);
    errors++;
  }

  void tick() {
    top->clk = 0;
    top->eval();
    ctx->timeInc(1);
    top->clk = 1;
    top->eval();
    ctx->timeInc(1);
    cycle++;
  }

  void idle_inputs() {
    top->up_valid = 0;
    top->up_ctl_valid = 0;
    top->up_lane_valid = 0;
    top->stg_valid = 0;
    top->tbl_valid = 0;
    top->mem_rd_ready = 1;
    top->mem_rdat_valid = 0;
    top->mem_rdat_tag = 0;
    top->mem_rdat_last = 0;
    top->mem_rdat_err = 0;
    top->mem_b_valid = 0;
    top->mem_b_tag = 0;
    top->mem_b_err = 0;
    top->set_base = kSetBase;
  }

  void reset(int cycles) {
    idle_inputs();
    top->rst_n = 0;
    for (int i = 0; i < cycles; i++) tick();
    top->rst_n = 1;
  }

  // ---------------------------------------------------------------------------
  // Tables
  void write_table(int id, int bank_sel, uint32_t addr, const std::array<uint32_t, 16> &data) {
    top->tbl_valid = 1;
    top->tbl_id = id;
    top->tbl_bank = bank_sel;
    top->tbl_addr = addr;
    for (int i = 0; i < 16; i++) top->tbl_data[i] = data[i];
    clock_cycle();
    top->tbl_valid = 0;
  }

  // Random modifiers for one content of a rule, offsets in the range the traffic uses
  static mw_ref::Modifier random_modifier(std::mt19937_64 &gen) {
    auto r = [&](int n) { return uint32_t(gen() % uint64_t(n)); };
    mw_ref::Modifier m;
    m.flags = uint8_t(r(16));
    m.offset = r(300);
    m.depth = 20 + r(600);
    m.distance = r(60);
    m.within = 10 + r(200);
    return m;
  }

  void write_rule(int b, uint32_t id, const mw_ref::Rule &rule, int &mod_block) {
    std::array<uint32_t, 16> d{};
    Bits tmp{};
    put(tmp, 0, 4, rule.action);
    put(tmp, 4, 12, rule.header_id);
    put(tmp, 16, 4, rule.contents.size());
    for (size_t k = 0; k < rule.contents.size(); k++) put(tmp, 20 + 14 * int(k), 14, rule.contents[k]);
    if (!rule.modifiers.empty()) {
      int block = mod_block++;
      if (block >= kModBlocks) fail("modifier pool too small for the test rules");
      put(tmp, 132, 1, 1);
      put(tmp, 133, 16, uint32_t(block));
      for (int k = 0; k < 8; k++) {
        Bits m{};
        if (k < int(rule.modifiers.size())) {
          const mw_ref::Modifier &mod = rule.modifiers[size_t(k)];
          put(m, 0, 16, mod.offset);
          put(m, 16, 16, mod.depth);
          put(m, 32, 16, mod.distance);
          put(m, 48, 16, mod.within);
          put(m, 64, 4, mod.flags);
          put(m, 68, 11, bank[b].rules.lengths.at(rule.contents[size_t(k)]));
        }
        std::array<uint32_t, 16> e{};
        for (int i = 0; i < 16; i++) e[i] = m[i];
        write_table(kTblMod, 0, uint32_t(block * 8 + k), e);
      }
    } else {
      // The block field is random: the design must ignore it without the valid bit
      put(tmp, 133, 16, rng());
    }
    for (int i = 0; i < 16; i++) d[i] = tmp[i];
    write_table(kTblRule, b, id, d);
  }

  // Group lines of each (shared content, header ID): up to 16 rules and 15 companions a line,
  // then the shared index buckets (content + 3 h) mod kBuckets
  void write_groups(int b, int &next_list) {
    const mw_ref::RuleSet &rs = bank[b].rules;
    int next_line = b * (kGroups / 2);
    std::map<int, std::vector<std::array<uint32_t, 2>>> buckets;  // ways: (content, header), line
    for (const auto &[key, members] : rs.groups) {
      std::vector<std::vector<uint32_t>> lines(1);
      std::vector<std::vector<uint16_t>> dicts(1);
      for (uint32_t id : members) {
        std::set<uint16_t> others;
        for (uint16_t c : rs.rules[id].contents)
          if (c != key.first) others.insert(c);
        std::set<uint16_t> merged(dicts.back().begin(), dicts.back().end());
        merged.insert(others.begin(), others.end());
        if (lines.back().size() == 16 || merged.size() > 15) {
          lines.emplace_back();
          dicts.emplace_back();
          merged = others;
        }
        lines.back().push_back(id);
        dicts.back().assign(merged.begin(), merged.end());
      }
      int first = next_line;
      bank[b].group_lines[key] = int(lines.size());
      for (size_t l = 0; l < lines.size(); l++) {
        int list = next_list++;
        if (next_list > (b + 1) * (kLists / 2)) fail("list pool too small for the test rules");
        Bits le{};
        for (size_t k = 0; k < lines[l].size(); k++) put(le, 15 * int(k), 15, lines[l][k]);
        put(le, 240, 22, rng());  // next fields are unused in a group's list
        std::array<uint32_t, 16> d{};
        for (int i = 0; i < 16; i++) d[i] = le[i];
        write_table(kTblList, 0, uint32_t(list), d);
        Bits g{};
        put(g, 0, 16, uint32_t(list));
        put(g, 16, 5, lines[l].size());
        put(g, 21, 4, dicts[l].size());
        if (l + 1 < lines.size()) {
          put(g, 25, 1, 1);
          put(g, 26, 13, uint32_t(next_line + 1));
        }
        for (size_t j = 0; j < 15; j++)
          put(g, 39 + 14 * int(j), 14, j < dicts[l].size() ? dicts[l][j] : uint32_t(rng()));
        for (size_t k = 0; k < lines[l].size(); k++)
          for (size_t j = 0; j < dicts[l].size(); j++)
            for (uint16_t c : rs.rules[lines[l][k]].contents)
              if (c == dicts[l][j]) put(g, 249 + 15 * int(k) + int(j), 1, 1);
        std::array<uint32_t, 16> d2{};
        for (int i = 0; i < 16; i++) d2[i] = g[i];
        write_table(kTblGroup, 0, uint32_t(next_line), d2);
        next_line++;
        if (next_line > (b + 1) * (kGroups / 2)) fail("group pool too small for the test rules");
      }
      int bucket = (key.first + 3 * key.second) % kBuckets;
      buckets[bucket].push_back({uint32_t(key.first) | uint32_t(key.second) << 14, uint32_t(first)});
    }
    for (int bucket = 0; bucket < kBuckets; bucket++) {
      Bits w{};
      const auto &ways = buckets[bucket];
      if (ways.size() > 4) fail("shared index bucket over four ways");
      for (size_t k = 0; k < 4; k++) {
        if (k < ways.size()) {
          put(w, 40 * int(k), 1, 1);
          put(w, 40 * int(k) + 1, 14, ways[k][0] & 0x3FFF);
          put(w, 40 * int(k) + 15, 12, ways[k][0] >> 14);
          put(w, 40 * int(k) + 27, 13, ways[k][1]);
        } else {
          put(w, 40 * int(k) + 1, 39, rng());  // invalid ways hold noise
        }
      }
      std::array<uint32_t, 16> d{};
      for (int i = 0; i < 16; i++) d[i] = w[i];
      write_table(kTblShared, b, uint32_t(bucket), d);
    }
  }

  // Bank 0 rewritten by the table compiler from the same rules, with contents named by 17 or
  // more rules shared. Expectations still come from the reference model, with the positional
  // and shared contents that the specification gives for these rules.
  void load_compiled_bank0(bool compiled_keep = false) {
    const mw_ref::RuleSet &ref = bank[0].rules;
    mw::RuleSet rs;
    for (int c = 0; c < kContents; c++) {
      mw::Content content;
      content.id = uint32_t(c);
      content.bytes.assign(ref.lengths.at(uint16_t(c)), uint8_t('a' + c % 26));
      rs.contents[uint32_t(c)] = content;
    }
    std::set<uint16_t> positional;
    for (uint32_t id = 0; id < ref.rules.size(); id++) {
      const mw_ref::Rule &rule = ref.rules[id];
      mw::Rule r;
      r.id = id;
      r.action = rule.action;
      r.header = rule.header_id;
      for (size_t k = 0; k < rule.contents.size(); k++) {
        mw::ContentRef cr;
        cr.content = rule.contents[k];
        if (!rule.modifiers.empty()) {
          const mw_ref::Modifier &m = rule.modifiers[k];
          if (m.flags & mw_ref::kModOffset) cr.offset = m.offset;
          if (m.flags & mw_ref::kModDepth) cr.depth = m.depth;
          if (m.flags & mw_ref::kModDistance) cr.distance = m.distance;
          if (m.flags & mw_ref::kModWithin) cr.within = m.within;
          if (m.flags) positional.insert(rule.contents.begin(), rule.contents.end());
        }
        r.contents.push_back(cr);
      }
      rs.rules[id] = r;
    }
    mwc::Options options;
    options.bloom = false;
    options.header_tables = false;
    options.verifier = false;
    options.shared_from = 17;
    options.shared_buckets = kBuckets;
    mwc::Image image = mwc::compile(rs, mw_ref::H3Table(), options);
    for (const std::string &line : image.refused) fail(("compiler refused " + line).c_str());

    std::map<uint32_t, std::pair<bool, uint32_t>> next_line;
    std::vector<std::array<uint32_t, 3>> firsts;  // content, header, first line
    for (const mwc::TableWrite &w : image.writes) {
      if (w.table < 0x20 || w.table > 0x25) continue;
      bool pool = w.table == kTblList || w.table == kTblMod || w.table == kTblGroup;
      uint32_t limit = w.table == kTblList ? kLists / 2 : w.table == kTblMod ? 8 * kModBlocks / 2 :
                       w.table == kTblGroup ? kGroups / 2 : 0xFFFFFFFFu;
      if (pool && w.address >= limit) fail("compiled pool entry beyond bank 0's half");
      mwc::TableWrite written = w;
      if (w.table == kTblContent && compiled_keep) {
        Bits d{};
        for (int i = 0; i < 16; i++) d[size_t(i)] = w.data[size_t(i)];
        KeepSpec k;
        k.mode = int(get(d, 22, 2));
        k.header_valid = get(d, 24, 1) != 0;
        k.header = uint16_t(get(d, 25, 12));
        k.limit_valid = get(d, 37, 1) != 0;
        k.limit = uint32_t(get(d, 38, 17));
        keep_spec[0][uint16_t(w.address)] = k;
      } else if (w.table == kTblContent) {
        // The reference model keeps every occurrence of a content of a rule with modifiers and the
        // first of any other, so the compiled keep fields are replaced by those two modes here.
        // The compiled fields are checked by the long-flow phase.
        Bits d{};
        for (int i = 0; i < 16; i++) d[size_t(i)] = w.data[size_t(i)];
        put(d, 22, 33, 0);
        put(d, 22, 2, positional.count(uint16_t(w.address)) ? kKeepEvery : kKeepFirst);
        for (int i = 0; i < 16; i++) written.data[size_t(i)] = d[size_t(i)];
      }
      write_table(w.table, 0, w.address, written.data);
      Bits d{};
      for (int i = 0; i < 16; i++) d[size_t(i)] = w.data[size_t(i)];
      if (w.table == kTblGroup) next_line[w.address] = {get(d, 25, 1) != 0, uint32_t(get(d, 26, 13))};
      if (w.table == kTblShared)
        for (int k = 0; k < 4; k++)
          if (get(d, 40 * k, 1))
            firsts.push_back({uint32_t(get(d, 40 * k + 1, 14)), uint32_t(get(d, 40 * k + 15, 12)),
                              uint32_t(get(d, 40 * k + 27, 13))});
    }
    std::set<uint16_t> shared(image.shared.begin(), image.shared.end());
    std::map<uint16_t, uint32_t> lengths = ref.lengths;
    std::vector<mw_ref::Rule> rules = ref.rules;
    bank[0].rules = mw_ref::make_rule_set(rules, positional, shared, lengths);
    bank[0].group_lines.clear();
    for (const auto &f : firsts) {
      int lines = 1;
      for (uint32_t line = f[2]; next_line[line].first; line = next_line[line].second) lines++;
      bank[0].group_lines[{uint16_t(f[0]), uint16_t(f[1])}] = lines;
    }
    std::printf("compiled bank 0: %zu shared contents, %zu group lines, %zu lists\n", image.shared.size(),
                image.group_lines, image.lists);
    if (shared.size() < 3) fail("compiler shared fewer contents than the test expects");
  }

  void make_tables(int b, uint64_t seed) {
    std::mt19937_64 gen(seed);
    auto r = [&](int n) { return int(gen() % uint64_t(n)); };
    std::vector<mw_ref::Rule> rules;
    std::map<uint16_t, int> uses;
    // 16 rules on the hot content 200 and one rule on 201 for the check-rate runs
    for (int i = 0; i < 16; i++) {
      mw_ref::Rule rule;
      rule.action = uint8_t(r(16));
      rule.header_id = 40;
      rule.contents = {200};
      if (i & 1) rule.contents.push_back(uint16_t(202 + i));
      rules.push_back(rule);
    }
    {
      mw_ref::Rule rule;
      rule.action = 5;
      rule.header_id = 40;
      rule.contents = {201};
      rules.push_back(rule);
    }
    // Long lists: 40 rules on content 220, 17 on content 221
    for (int i = 0; i < 57; i++) {
      mw_ref::Rule rule;
      rule.action = uint8_t(r(16));
      rule.header_id = uint16_t(i < 40 ? 41 : r(32));
      rule.contents = {uint16_t(i < 40 ? 220 : 221)};
      if (i % 3 == 1) rule.contents.push_back(uint16_t(r(96)));
      rules.push_back(rule);
    }
    // The specification's example: "abcd" (230) and "wxyz" (231), one rule per header rule 42 to 45
    std::set<uint16_t> positional = {230, 231};
    {
      mw_ref::Modifier none, first, second;
      first.flags = mw_ref::kModOffset | mw_ref::kModDepth;
      first.offset = 0;
      first.depth = 20;
      std::vector<std::vector<mw_ref::Modifier>> cases(4);
      cases[0] = {first, none};
      second.flags = mw_ref::kModWithin;
      second.within = 10;
      cases[1] = {none, second};
      second.flags = mw_ref::kModDistance | mw_ref::kModWithin;
      second.distance = 2;
      second.within = 6;
      cases[2] = {none, second};
      second.distance = 3;
      second.within = 10;
      cases[3] = {none, second};
      for (int i = 0; i < 4; i++) rules.push_back(mw_ref::Rule(uint8_t(4 + i), uint16_t(42 + i), {230, 231}, cases[size_t(i)]));
    }
    // Shared contents: 240 with 135 rules on header rule 50, 241 with 135 rules on header
    // rules 0 to 31, companions from contents 150 to 189
    std::set<uint16_t> shared = {240, 241};
    for (int i = 0; i < 270; i++) {
      mw_ref::Rule rule;
      rule.action = uint8_t(r(16));
      bool one_header = i < 135;
      rule.header_id = uint16_t(one_header ? 50 : r(32));
      rule.contents = {uint16_t(one_header ? 240 : 241)};
      int companions = one_header ? 1 + (i % 3 == 0) : 1 + r(2);
      for (int k = 0; k < companions; k++) rule.contents.push_back(uint16_t(150 + r(40)));
      std::swap(rule.contents[0], rule.contents[size_t(r(int(rule.contents.size())))]);
      rules.push_back(rule);
    }
    for (auto &rule : rules)
      for (uint16_t c : std::set<uint16_t>(rule.contents.begin(), rule.contents.end())) uses[c]++;
    int want_rules = 500 + r(300);
    while (int(rules.size()) < want_rules) {
      mw_ref::Rule rule;
      rule.action = uint8_t(r(16));
      rule.header_id = uint16_t(r(32));
      int n = r(9);
      for (int k = 0; k < n; k++) rule.contents.push_back(uint16_t(r(96)));
      std::set<uint16_t> named(rule.contents.begin(), rule.contents.end());
      bool room = true;
      for (uint16_t c : named) room = room && uses[c] < 16;
      if (!room) continue;
      for (uint16_t c : named) uses[c]++;
      if (n > 0 && r(100) < 12) {
        for (int k = 0; k < n; k++) rule.modifiers.push_back(random_modifier(gen));
        positional.insert(named.begin(), named.end());
      }
      rules.push_back(rule);
    }
    for (int c = 0; c < 96; c++)
      if (r(100) < 15) positional.insert(uint16_t(c));
    std::map<uint16_t, uint32_t> lengths;
    for (int c = 0; c < kContents; c++) lengths[uint16_t(c)] = uint32_t(4 + c % 13);
    lengths[230] = 4;
    lengths[231] = 4;
    bank[b].rules = mw_ref::make_rule_set(rules, positional, shared, lengths);
    bank[b].list_index.assign(kContents, 0);

    int mod_block = b * (kModBlocks / 2);
    for (uint32_t id = 0; id < rules.size(); id++) write_rule(b, id, rules[id], mod_block);
    if (mod_block > (b + 1) * (kModBlocks / 2)) fail("modifier blocks of the two banks overlap");

    // Lists in chained entries of 16 from the bank's half of the pool
    int next_list = b * (kLists / 2);
    write_groups(b, next_list);
    for (int c = 0; c < kContents; c++) {
      if (shared.count(uint16_t(c))) {
        Bits entry{};
        put(entry, 0, 21, rng());  // no list: the fields are random
        put(entry, 21, 1, 1);
        put(entry, 22, 2, bank[b].rules.positional.count(uint16_t(c)) ? kKeepEvery : kKeepFirst);
        std::array<uint32_t, 16> e{};
        e[0] = entry[0];
        write_table(kTblContent, b, c, e);
        continue;
      }
      const auto &list = bank[b].rules.list_of(uint16_t(c));
      int entries = int((list.size() + 15) / 16);
      int index = next_list;
      next_list += entries;
      if (next_list > (b + 1) * (kLists / 2)) fail("list pool too small for the test rules");
      bank[b].list_index[c] = index;
      for (int e = 0; e < entries; e++) {
        Bits tmp{};
        size_t from = size_t(e) * 16;
        size_t count = std::min<size_t>(16, list.size() - std::min(list.size(), from));
        for (size_t k = 0; k < count; k++) put(tmp, 15 * int(k), 15, list[from + k]);
        if (e + 1 < entries) {
          put(tmp, 240, 1, 1);
          put(tmp, 241, 16, uint32_t(index + e + 1));
          put(tmp, 257, 5, std::min<size_t>(16, list.size() - from - 16));
        } else {
          // Next fields are random beyond the last entry but for the valid bit
          put(tmp, 241, 21, rng());
        }
        std::array<uint32_t, 16> d{};
        for (int i = 0; i < 16; i++) d[i] = tmp[i];
        write_table(kTblList, 0, uint32_t(index + e), d);
      }
      Bits entry{};
      put(entry, 0, 16, index);
      put(entry, 16, 5, std::min<size_t>(16, list.size()));
      put(entry, 22, 2, bank[b].rules.positional.count(uint16_t(c)) ? kKeepEvery : kKeepFirst);
      std::array<uint32_t, 16> e{};
      e[0] = entry[0];
      write_table(kTblContent, b, c, e);
    }
  }

  // ---------------------------------------------------------------------------
  // One clock with the DRAM responder and the output checker
  std::deque<Step> *drive = &steps;
  bool stepping = false;

  void clock_cycle() {
    // Inputs for this cycle
    top->dn_ready = rnd(100) < dn_ready_pct;
    top->mem_wr_ready = chance(70);
    top->mem_wdat_ready = chance(70);
    top->mem_b_valid = 0;
    if (!b_queue.empty() && b_queue.front().first <= cycle) {
      top->mem_b_valid = 1;
      top->mem_b_err = b_queue.front().second;
      top->mem_b_tag = 0;
    }
    top->clk = 0;
    top->eval();

    // Sample handshakes before the edge
    bool up_fire = top->up_valid && top->up_ready;
    if (top->up_valid && !top->init_done && top->up_ready) fail("up_ready before init_done");
    if (top->mem_rd_valid) fail("read request from mw_rul");
    if (top->mem_b_valid) b_queue.pop_front();
    if (top->mem_wr_valid && top->mem_wr_ready) {
      uint64_t addr = top->mem_wr_addr;
      int beats = int(top->mem_wr_len) + 1;
      if (addr % 64 || beats > 4 || addr < kSetBase || (addr - kSetBase) / 256 >= kFlows ||
          ((addr - kSetBase) % 256) / 64 + beats > 4 || top->mem_wr_tag != 0)
        fail("bad write request");
      wr_reqs.push_back({addr, beats});
      writes++;
      if (wr_expect.empty()) {
        fail("write request with no write-back expected");
      } else {
        if (wr_expect.front().addr != addr || wr_expect.front().beats != beats) {
          char msg[160];
          std::snprintf(msg, sizeof msg, "write-back at %llx of %d lines, expected %llx of %d lines",
                        (unsigned long long)addr, beats, (unsigned long long)wr_expect.front().addr,
                        wr_expect.front().beats);
          fail(msg);
        }
        wr_expect.pop_front();
      }
    }
    if (top->mem_wdat_valid && top->mem_wdat_ready) {
      if (wr_reqs.empty()) {
        fail("write data before its request");
      } else {
        auto &req = wr_reqs.front();
        std::array<uint32_t, 16> line{};
        for (int i = 0; i < 16; i++) line[i] = top->mem_wdat_data[i];
        dram[req.addr + 64 * uint64_t(wr_beat)] = line;
        write_beats++;
        wr_beat++;
        bool last = wr_beat == req.beats;
        if (bool(top->mem_wdat_last) != last) fail("wdat_last misplaced");
        if (last) {
          wr_beat = 0;
          wr_reqs.pop_front();
          b_queue.push_back({cycle + 1 + uint64_t(rnd(20)), chance(5)});
        }
      }
    }
    if (top->dn_valid && top->dn_ready) check_output();
    uint8_t evt = top->evt;

    top->clk = 1;
    top->eval();
    ctx->timeInc(2);
    cycle++;

    seen.events += evt & 1;
    seen.checks += (evt >> 1) & 1;
    seen.matches += (evt >> 2) & 1;
    seen.overflows += (evt >> 3) & 1;
    seen.mod_checks += (evt >> 4) & 1;
    seen.list_reads += (evt >> 5) & 1;
    seen.index_reads += (evt >> 6) & 1;
    seen.group_checks += (evt >> 7) & 1;
    if (up_fire) {
      accepted++;
      drive->pop_front();
      stepping = false;
    }
  }
  uint64_t accepted = 0;

  void check_output() {
    if (expect.empty()) {
      fail("output record with none expected");
      return;
    }
    Expect e = expect.front();
    expect.pop_front();
    Bits got{};
    for (int i = 0; i < 32; i++) got[i] = top->dn_data[i];
    bool same = int(top->dn_type) == e.type && top->dn_slot == e.slot && top->dn_flow == e.flow &&
                top->dn_tag == e.tag && got == e.data;
    if (!same) {
      char msg[256];
      std::snprintf(msg, sizeof msg,
                    "output type %d slot %u (expected type %d slot %u); END rule fields got %llx "
                    "expected %llx, slice fields got %llx expected %llx",
                    int(top->dn_type), unsigned(top->dn_slot), e.type, e.slot,
                    (unsigned long long)get(got, 40, 40), (unsigned long long)get(e.data, 40, 40),
                    (unsigned long long)get(got, 306, 64), (unsigned long long)get(e.data, 306, 64));
      fail(msg);
      for (int i = 0; i < 32; i++)
        if (got[i] != e.data[i] && errors < 20)
          std::printf("  word %d got %08x expected %08x\n", i, got[i], e.data[i]);
    }
  }

  // Present the next step; a beat waits for up_ready, a staged line takes one cycle
  void run_cycle() {
    if (cycle > kCycleLimit) {
      std::printf("ERROR watchdog: %llu cycles, %zu steps pending\nFAIL test-rul\n",
                  (unsigned long long)cycle, steps.size());
      std::exit(1);
    }
    top->up_valid = 0;
    top->stg_valid = 0;
    if (!steps.empty()) {
      Step &s = steps.front();
      if (s.kind == Step::kStage) {
        top->stg_valid = 1;
        top->stg_handler = s.handler;
        top->stg_line = s.line;
        for (int i = 0; i < 16; i++) top->stg_data[i] = s.line_data[i];
        steps.pop_front();
      } else if (s.kind == Step::kIdle) {
        steps.pop_front();
      } else if (stepping || !chance(up_gap_pct)) {
        stepping = true;  // valid stays up until the beat is taken
        top->up_valid = 1;
        top->up_ctl_valid = s.ctl;
        top->up_type = s.type;
        top->up_slot = s.slot;
        top->up_flow = s.flow;
        top->up_tag = s.tag;
        for (int i = 0; i < 32; i++) top->up_data[i] = s.data[i];
        top->up_lane_valid = s.lane;
        top->up_lane = s.lane_bits;
      }
    }
    clock_cycle();
  }

  // ---------------------------------------------------------------------------
  // Stimulus with its expected outputs
  Bits random_bits() {
    Bits b{};
    for (auto &w : b) w = uint32_t(rng());
    return b;
  }

  void push_beat(bool ctl, int type, uint32_t slot, uint32_t flow, uint32_t tag, const Bits &data,
                 bool lane, uint64_t lane_bits) {
    Step s;
    s.ctl = ctl;
    s.type = type;
    s.slot = slot;
    s.flow = flow;
    s.tag = tag;
    s.data = data;
    s.lane = lane;
    s.lane_bits = lane_bits;
    steps.push_back(s);
  }

  void expect_record(int type, uint32_t slot, uint32_t flow, uint32_t tag, const Bits &data) {
    expect.push_back({type, slot, flow, tag, data});
  }

  void put_slice(Bits &d, const Slice &s) {
    put(d, kCxRgroup, 4, s.group);
    put(d, kCxHdrCnt, 5, s.hdr_cnt);
    put(d, kCxHdrOvf, 1, s.hdr_ovf);
    for (int i = 0; i < 16; i++) put(d, kCxHdrIds + 12 * i, 12, s.ids[i]);
    put(d, kCxListed, 1, s.listed);
    put(d, kCxWrapped, 1, s.wrapped);
    put(d, kCxHigh, 1, s.high);
    put(d, kCxSetCnt, 6, s.set.size());
  }

  void fill(int slot, int flow, bool fresh) {
    if (fresh) dram_ctx[flow] = Slice{};
    const Slice &c = dram_ctx[flow];
    int handler = next_handler;
    next_handler = (next_handler + 1) % kHandlers;
    // Staged lines: what the model keeps, garbage past the count
    int lines = int((c.set.size() + 7) / 8);
    for (int l = 0; l < lines; l++) {
      Step s;
      s.kind = Step::kStage;
      s.handler = handler;
      s.line = l;
      Bits tmp = random_bits();
      for (int e = 0; e < 8; e++) {
        size_t i = size_t(l * 8 + e);
        if (i < c.set.size()) {
          put(tmp, 46 * e, 14, c.set[i].content);
          put(tmp, 46 * e + 14, 32, c.set[i].end_offset);
        }
      }
      put(tmp, 368, 144, 0);
      for (int i = 0; i < 16; i++) s.line_data[i] = tmp[i];
      steps.push_back(s);
    }
    Bits d = random_bits();
    put_slice(d, c);
    push_beat(true, kFill, slot, flow, handler, d, false, 0);
    expect_record(kFill, slot, flow, handler, d);
    slot_flow[slot] = flow;
    slot_state[slot] = c;
    slot_state[slot].written = 0;
    slot_new[slot] = fresh;
  }

  void evict(int slot) {
    int flow = slot_flow[slot];
    Bits d = random_bits();
    push_beat(true, kEvict, slot, flow, 0, d, false, 0);
    Bits e = d;
    put_slice(e, slot_state[slot]);
    expect_record(kEvict, slot, flow, 0, e);
    // Lines from the first one written since the FILL to the last occupied one
    const Slice &st = slot_state[slot];
    if (!st.set.empty() && st.written) {
      unsigned first = 0;
      while (!((st.written >> first) & 1)) first++;
      unsigned last = unsigned(st.set.size() - 1) / 8;
      if (first <= last)
        wr_expect.push_back({kSetBase + 256 * uint64_t(flow) + 64 * first, int(last - first + 1)});
    }
    dram_ctx[flow] = slot_state[slot];
    dram_ctx[flow].written = 0;
    slot_flow[slot] = -1;
  }

  struct PacketSpec {
    int slot = -1;  // -1: no slot
    int flw_stat = kFlwHit;
    bool scan = true, disc = false, udp = false, newflow = false, epoch_chg = false, good = true;
    int hdr_cnt = 0, group = 0;
    bool hdr_ovf = false;
    std::array<uint16_t, 16> ids{};
    std::vector<mw_ref::ContentEvent> events;
    bool lane_with_start = false, lane_with_end = false;
    uint32_t stream_off = 0, scan_len = 0;
    bool given = false;             // results stated by the test instead of the model
    std::vector<uint32_t> matched;  // rules the specification matches, when given
  };

  // Keep fields of a content, as the specification derives them from its rules
  struct KeepSpec {
    int mode = kKeepFirst;
    bool header_valid = false;
    uint16_t header = 0;
    bool limit_valid = false;
    uint32_t limit = 0;
  };
  bool keep_by_spec = false;
  std::map<uint16_t, KeepSpec> keep_spec[2];  // per bank

  // The set after a packet's inserts, by the specification's keep rule
  std::vector<mw_ref::SetEntry> spec_inserts(std::vector<mw_ref::SetEntry> set,
                                             const std::vector<mw_ref::ContentEvent> &events,
                                             const mw_ref::FlowRuleState &flow, bool past,
                                             int &overflows, int b) {
    for (const auto &ev : events) {
      const KeepSpec &k = keep_spec[b].at(ev.content);
      if (k.mode == kKeepNone) continue;
      if (k.header_valid && !mw_ref::header_listed(flow, k.header)) continue;
      if (k.limit_valid && (past || ev.end_offset > k.limit)) continue;
      int found = -1;
      for (size_t i = 0; i < set.size() && found < 0; i++)
        if (set[i].content == ev.content) found = int(i);
      bool stale = past && found >= 0 && ((ev.end_offset - set[size_t(found)].end_offset) >> 30) != 0;
      if (k.mode == kKeepFirst && found >= 0 && !stale) continue;
      if (found >= 0 && k.mode != kKeepEvery) {
        set[size_t(found)].end_offset = ev.end_offset;
        continue;
      }
      if (set.size() < 32)
        set.push_back({ev.content, ev.end_offset});
      else
        overflows++;
    }
    return set;
  }

  // END fields of a stated list of matched rules
  mw_ref::PacketRuleResult stated_result(const mw_ref::RuleSet &rs, std::vector<uint32_t> matched) {
    mw_ref::PacketRuleResult res;
    std::sort(matched.begin(), matched.end());
    for (uint32_t id : matched) {
      int action = rs.rules[id].action & 0x0F;
      int verdict = action & 3;
      if (!res.valid || mw_ref::verdict_rank(verdict) > mw_ref::verdict_rank(res.verdict)) {
        res.verdict = mw_ref::verdict_rank(verdict) == 0 ? mw_ref::kRuleVerdictPass : verdict;
        res.rule = id;
      }
      res.valid = true;
      if ((action & 4) && !res.alert_valid) {
        res.alert_valid = true;
        res.alert_rule = id;
      }
      res.mirror = res.mirror || (action & 8);
    }
    res.action = uint8_t(res.verdict | (res.alert_valid ? 4 : 0) | (res.mirror ? 8 : 0));
    res.matched = matched;
    return res;
  }

  const std::map<std::pair<uint16_t, uint16_t>, int> *bank_rules_lines = nullptr;

  // Every passing check and every insert that finds the set full, counted by a plain loop
  void count_events(const mw_ref::RuleSet &rs, const mw_ref::FlowRuleState &flow,
                    const std::vector<mw_ref::ContentEvent> &events) {
    std::vector<mw_ref::SetEntry> set = flow.set;
    for (const auto &ev : events) {
      want.events++;
      bool have = false;
      for (const auto &s : set) have = have || s.content == ev.content;
      if (rs.positional.count(ev.content) || !have) {
        if (set.size() < 32)
          set.push_back({ev.content, ev.end_offset});
        else
          want.overflows++;
      }
      std::vector<uint32_t> list = rs.list_of(ev.content);
      if (rs.shared.count(ev.content)) {
        std::set<uint16_t> listed;
        for (int i = 0; i < flow.header_count && i < 16; i++) {
          if (!listed.insert(flow.header_ids[size_t(i)]).second) continue;
          want.index_reads++;
          auto lines = bank_rules_lines->find({ev.content, flow.header_ids[size_t(i)]});
          if (lines != bank_rules_lines->end()) want.group_checks += uint64_t(lines->second);
        }
        list = mw_ref::select_shared(rs, flow, set, ev.content).rules;
      } else if (list.size() > 16) {
        want.list_reads += (list.size() - 1) / 16;
      }
      for (uint32_t id : list) {
        want.checks++;
        const auto &rule = rs.rules[id];
        if (!rule.modifiers.empty()) want.mod_checks++;
        bool hdr = false;
        for (int i = 0; i < flow.header_count; i++) hdr = hdr || flow.header_ids[i] == rule.header_id;
        if (hdr && !rule.contents.empty() && mw_ref::contents_present(rs, rule, set, ev)) want.matches++;
      }
    }
  }

  void packet(PacketSpec p) {
    int b = epoch & 1;
    bool has_slot = p.slot >= 0 && (p.flw_stat == kFlwHit || p.flw_stat == kFlwFilled ||
                                     p.flw_stat == kFlwNew);
    Bits sd = random_bits();
    put(sd, kStEpoch, 8, epoch);
    put(sd, kStProto, 8, p.udp ? 17 : 6);
    put(sd, kStHdrCnt, 5, p.hdr_cnt);
    put(sd, kStHdrOvf, 1, p.hdr_ovf);
    put(sd, kStHdrGroup, 4, p.group);
    for (int i = 0; i < 16; i++) put(sd, kStHdrIds + 12 * i, 12, p.ids[i]);
    put(sd, kStFlwStat, 3, p.flw_stat);
    put(sd, kStTroAct, 3, p.scan ? kTroScan : kTroNoscan);
    put(sd, kStDisc, 1, p.disc);
    put(sd, kStNewflow, 1, p.newflow);
    put(sd, kStEpochChg, 1, p.epoch_chg);
    put(sd, kStScanLen, 14, p.scan_len);
    put(sd, kStStreamOff, 32, p.stream_off);
    uint32_t slot = p.slot >= 0 ? uint32_t(p.slot) : 0;
    uint32_t flow = p.slot >= 0 ? uint32_t(slot_flow[p.slot]) : 0;

    // Expected state and results
    mw_ref::FlowRuleState fr;
    Slice next;
    bool take = true, empty = true;
    if (has_slot) {
      next = slot_state[p.slot];
      take = !next.listed || p.newflow || p.epoch_chg;
      empty = p.disc || p.udp || p.newflow || p.epoch_chg;
    }
    if (take) {
      next.group = p.group;
      next.hdr_cnt = p.hdr_cnt;
      next.hdr_ovf = p.hdr_ovf;
      next.ids = p.ids;
    }
    if (empty) next.set.clear();
    next.listed = true;
    // Stream offset bits as the specification gives them
    bool old_wrapped = false, old_high = false, stored_wrapped = false;
    if (has_slot && !p.newflow) {
      stored_wrapped = next.wrapped;
      old_high = next.high;
      old_wrapped = next.wrapped || (p.scan_len && next.high && !(p.stream_off >> 31));
    }
    next.wrapped = old_wrapped;
    next.high = old_high;
    if (p.scan_len) {
      uint64_t stream_next = uint64_t(p.stream_off) + p.scan_len;
      next.wrapped = old_wrapped || ((stream_next >> 32) & 1);
      next.high = (stream_next >> 31) & 1;
    }
    // against the bits the slot held before the START
    bool stream_change = next.wrapped != stored_wrapped || next.high != old_high;
    fr.header_count = next.hdr_cnt;
    fr.header_ids = next.ids;
    fr.set = next.set;
    bank_rules_lines = &bank[b].group_lines;
    mw_ref::PacketRuleResult res;
    std::vector<mw_ref::SetEntry> after;
    if (keep_by_spec) {
      // The model has no keep modes, so each event is checked by it on the set that the
      // specification keeps before that event
      std::vector<mw_ref::SetEntry> kept = fr.set;
      bool past = old_wrapped || uint64_t(p.stream_off) + p.scan_len > (uint64_t(1) << 32);
      std::set<uint32_t> matched;
      int overflows = 0;
      uint64_t counted = want.overflows;
      for (const auto &ev : p.events) {
        mw_ref::FlowRuleState one = fr;
        one.set = kept;
        mw_ref::PacketRuleResult single = mw_ref::evaluate_packet(bank[b].rules, one, {ev});
        matched.insert(single.matched.begin(), single.matched.end());
        if (!p.given) count_events(bank[b].rules, one, {ev});
        kept = spec_inserts(kept, {ev}, fr, past, overflows, b);
      }
      want.overflows = counted + uint64_t(overflows);
      res = stated_result(bank[b].rules, std::vector<uint32_t>(matched.begin(), matched.end()));
      res.set_overflow = overflows > 0;
      after = kept;
    } else {
      res = mw_ref::evaluate_packet(bank[b].rules, fr, p.events);
      after = res.set;
      if (!p.given) count_events(bank[b].rules, fr, p.events);
    }
    if (p.given) {
      bool overflow = res.set_overflow;
      res = stated_result(bank[b].rules, p.matched);
      res.set_overflow = overflow;
    }
    if (has_slot && p.good) {
      for (size_t i = 0; i < after.size(); i++)
        if (i >= next.set.size() || !(after[i] == next.set[i])) next.written |= 1u << (i / 8);
      next.set = after;
      slot_state[p.slot] = next;
    }

    Bits ed = random_bits();
    put(ed, kEnStatus, 3, p.good ? 0 : 1 + rnd(4));
    Bits ee = ed;
    put(ee, kEnRulAct, 4, res.action);
    put(ee, kEnRulRule, 15, res.valid ? res.matched.front() : 0);
    put(ee, kEnRulValid, 1, res.valid);
    put(ee, kEnRulSetOvf, 1, res.set_overflow);
    put(ee, kEnRulAlertValid, 1, res.alert_valid);
    put(ee, kEnRulAlertRule, 15, res.alert_valid ? res.alert_rule : 0);
    put(ee, kEnRulStatic, 1, has_slot && p.good && (take || stream_change));

    // Beats: events may share the START and the END beat
    auto lane_of = [](const mw_ref::ContentEvent &ev) {
      return uint64_t(ev.content) | (uint64_t(ev.end_offset) << 14);
    };
    size_t n = p.events.size();
    size_t first = 0, last = n;
    bool with_start = p.lane_with_start && n > 0;
    push_beat(true, kStart, slot, flow, 0, sd, with_start, with_start ? lane_of(p.events[0]) : 0);
    if (with_start) first = 1;
    bool with_end = p.lane_with_end && n > first;
    if (with_end) last = n - 1;
    for (size_t i = first; i < last; i++) push_beat(false, 0, slot, flow, 0, random_bits(), true, lane_of(p.events[i]));
    push_beat(true, kEnd, slot, flow, 0, ed, with_end, with_end ? lane_of(p.events[n - 1]) : 0);
    expect_record(kStart, slot, flow, 0, sd);
    expect_record(kEnd, slot, flow, 0, ee);
    if (has_slot) slot_new[p.slot] = false;
    ends++;
    valid_ends += res.valid;
    alert_ends += res.alert_valid;
    overflow_ends += res.set_overflow;
  }

  // Events that complete some rule now and then, with noise and repeats
  std::vector<mw_ref::ContentEvent> random_events(int b, int max_events, uint32_t &offset) {
    std::vector<mw_ref::ContentEvent> ev;
    int n = rnd(max_events + 1);
    const auto &rules = bank[b].rules.rules;
    while (int(ev.size()) < n) {
      if (chance(30)) {
        const auto &rule = rules[size_t(rnd(int(rules.size())))];
        for (uint16_t c : rule.contents) {
          offset += uint32_t(1 + rnd(40));
          ev.push_back({c, offset});
        }
      } else {
        offset += uint32_t(1 + rnd(40));
        ev.push_back({uint16_t(chance(5) ? 96 + rnd(kContents - 96) : rnd(96)), offset});
      }
    }
    return ev;
  }

  PacketSpec random_packet(int slot, uint32_t &offset) {
    PacketSpec p;
    p.slot = slot;
    int b = epoch & 1;
    if (slot >= 0) {
      p.flw_stat = slot_new[slot] ? kFlwNew : chance(20) ? kFlwFilled : kFlwHit;
      p.newflow = slot_new[slot];
      p.epoch_chg = chance(4);
    } else {
      p.flw_stat = chance(50) ? kFlwNone : kFlwFull;
    }
    p.scan = p.flw_stat != kFlwNone && chance(90);
    p.disc = p.flw_stat == kFlwFull || chance(8);
    p.udp = chance(15);
    p.good = chance(85);
    p.hdr_cnt = chance(10) ? 0 : 1 + rnd(16);
    p.hdr_ovf = p.hdr_cnt == 16 && chance(50);
    p.group = rnd(16);
    for (auto &id : p.ids) id = uint16_t(chance(70) ? rnd(32) : rnd(4096));
    if (p.scan) p.events = random_events(b, chance(10) ? 40 : 8, offset);
    p.lane_with_start = chance(40);
    p.lane_with_end = chance(30);
    return p;
  }

  void random_token() {
    int slot = rnd(kSlots);
    if (slot_flow[slot] >= 0) {
      evict(slot);
    } else {
      std::set<int> used(slot_flow.begin(), slot_flow.end());
      int flow;
      do flow = rnd(kFlows);
      while (used.count(flow));
      fill(slot, flow, chance(30));
    }
  }

  void random_traffic(int packets) {
    static uint32_t offset = 0;
    for (int i = 0; i < packets; i++) {
      if (chance(15)) random_token();
      if (chance(2)) epoch = (epoch + 1) & 0xFF;
      std::vector<int> live;
      for (int s = 0; s < kSlots; s++)
        if (slot_flow[s] >= 0) live.push_back(s);
      int slot = (!live.empty() && chance(85)) ? live[size_t(rnd(int(live.size())))] : -1;
      packet(random_packet(slot, offset));
      if (chance(3)) {
        Step s;
        s.kind = Step::kIdle;
        steps.push_back(s);
      }
    }
  }

  bool drain(uint64_t limit) {
    uint64_t start = cycle;
    while (!steps.empty() || !expect.empty() || !wr_reqs.empty() || !b_queue.empty() ||
           !wr_expect.empty()) {
      run_cycle();
      if (cycle - start > limit) {
        std::printf("ERROR watchdog: %zu steps and %zu records still pending after %llu cycles\n",
                    steps.size(), expect.size(), (unsigned long long)limit);
        errors++;
        return false;
      }
    }
    for (int i = 0; i < 8; i++) run_cycle();
    return true;
  }

  uint64_t valid_ends = 0, alert_ends = 0, overflow_ends = 0, ends = 0;

  void check_totals(const char *phase) {
    std::printf("%s: %llu content events, %llu checks, %llu matches, %llu overflows\n", phase,
                (unsigned long long)want.events, (unsigned long long)want.checks,
                (unsigned long long)want.matches, (unsigned long long)want.overflows);
    char msg[200];
    std::printf("%s: %llu checks with modifiers, %llu list entries read after the first\n", phase,
                (unsigned long long)want.mod_checks, (unsigned long long)want.list_reads);
    std::printf("%s: %llu shared index reads, %llu group lines checked\n", phase,
                (unsigned long long)want.index_reads, (unsigned long long)want.group_checks);
    if (seen.index_reads != want.index_reads || seen.group_checks != want.group_checks) {
      std::snprintf(msg, sizeof msg, "%s: index reads %llu/%llu group lines %llu/%llu (seen/expected)",
                    phase, (unsigned long long)seen.index_reads, (unsigned long long)want.index_reads,
                    (unsigned long long)seen.group_checks, (unsigned long long)want.group_checks);
      fail(msg);
    }
    if (seen.mod_checks != want.mod_checks || seen.list_reads != want.list_reads) {
      std::snprintf(msg, sizeof msg, "%s: modifier checks %llu/%llu list reads %llu/%llu (seen/expected)",
                    phase, (unsigned long long)seen.mod_checks, (unsigned long long)want.mod_checks,
                    (unsigned long long)seen.list_reads, (unsigned long long)want.list_reads);
      fail(msg);
    }
    if (seen.events != want.events || seen.checks != want.checks || seen.matches != want.matches ||
        seen.overflows != want.overflows) {
      std::snprintf(msg, sizeof msg,
                    "%s: events %llu/%llu checks %llu/%llu matches %llu/%llu overflows %llu/%llu "
                    "(seen/expected)",
                    phase, (unsigned long long)seen.events, (unsigned long long)want.events,
                    (unsigned long long)seen.checks, (unsigned long long)want.checks,
                    (unsigned long long)seen.matches, (unsigned long long)want.matches,
                    (unsigned long long)seen.overflows, (unsigned long long)want.overflows);
      fail(msg);
    }
  }

  // Written set lines against the model's store, entries below each flow's count
  void check_dram(const char *phase) {
    int bad = 0;
    for (int f = 0; f < kFlows; f++) {
      const auto &set = dram_ctx[f].set;
      for (size_t i = 0; i < set.size(); i++) {
        uint64_t addr = kSetBase + 256 * uint64_t(f) + 64 * (i / 8);
        auto it = dram.find(addr);
        if (it == dram.end()) {
          bad++;
          continue;
        }
        int e = int(i % 8);
        uint16_t c = uint16_t(get(it->second, 46 * e, 14));
        uint32_t o = uint32_t(get(it->second, 46 * e + 14, 32));
        if (c != set[i].content || o != set[i].end_offset) bad++;
      }
    }
    if (bad) {
      char msg[120];
      std::snprintf(msg, sizeof msg, "%s: %d set entries in DRAM differ from the model", phase, bad);
      fail(msg);
    }
  }

  // The model's store becomes the DRAM contents, as a testbench DRAM would hold after a reset
  void load_dram_from_model() {
    dram.clear();
    for (int f = 0; f < kFlows; f++) {
      const auto &set = dram_ctx[f].set;
      for (size_t i = 0; i < set.size(); i++) {
        uint64_t addr = kSetBase + 256 * uint64_t(f) + 64 * (i / 8);
        auto &line = dram[addr];
        mw_bits::put_within(line, 16, 46 * int(i % 8), 14, set[i].content);
        mw_bits::put_within(line, 16, 46 * int(i % 8) + 14, 32, set[i].end_offset);
      }
    }
  }
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb;
  tb.slot_flow.fill(-1);
  const uint64_t kWatchdog = 400000;

  // Reset, then table writes from the first cycle after it
  tb.reset(5);
  tb.make_tables(0, 11);
  tb.make_tables(1, 12);
  if (!tb.top->init_done) {
    std::printf("ERROR init sweep not done after table load\n");
    tb.errors++;
  }
  // Random starting sets for the model store
  for (int f = 0; f < kFlows; f++) {
    Slice &s = tb.dram_ctx[f];
    s.listed = chance(50);
    s.group = rnd(16);
    s.hdr_cnt = rnd(17);
    for (auto &id : s.ids) id = uint16_t(rnd(32));
    int n = rnd(33);
    std::set<uint16_t> named;
    uint32_t off = 0;
    while (int(s.set.size()) < n) {
      uint16_t c = uint16_t(rnd(96));
      off += 3;
      if (named.insert(c).second || tb.bank[0].rules.positional.count(c)) s.set.push_back({c, off});
    }
  }
  tb.load_dram_from_model();

  // Directed: two contents in two packets, a bad END between, overflow, positional repeats
  {
    int b = 0;
    tb.epoch = 0;
    tb.fill(0, 0, true);
    // a two-content rule from bank 0 with header in the list
    const auto &rules = tb.bank[b].rules.rules;
    size_t pick = 0;
    for (size_t i = 0; i < rules.size(); i++)
      if (rules[i].contents.size() == 2 && rules[i].contents[0] != rules[i].contents[1] &&
          rules[i].header_id < 32) {
        pick = i;
        break;
      }
    Bench::PacketSpec p;
    p.slot = 0;
    p.flw_stat = kFlwNew;
    p.newflow = true;
    p.hdr_cnt = 1;
    p.ids[0] = rules[pick].header_id;
    p.events = {{rules[pick].contents[0], 10}};
    tb.packet(p);
    p.flw_stat = kFlwHit;
    p.newflow = false;
    p.good = false;
    p.events = {{uint16_t(rules[pick].contents[1] ^ 1), 20}};
    tb.packet(p);
    p.good = true;
    p.events = {{rules[pick].contents[1], 30}};
    tb.packet(p);
    // 40 distinct contents: overflow on the 33rd
    p.events.clear();
    for (int i = 0; i < 40; i++) p.events.push_back({uint16_t(100 + i), uint32_t(40 + i)});
    p.disc = true;
    tb.packet(p);
    // a positional content repeated
    uint16_t pos = *tb.bank[0].rules.positional.begin();
    p.events = {{pos, 1}, {pos, 2}, {pos, 3}};
    tb.packet(p);
    tb.evict(0);
    if (!tb.drain(kWatchdog)) return 1;
    tb.check_totals("directed");
  }

  // The specification's modifier example: "abcd" at 0 and 500, "wxyz" at 506, each rule alone
  {
    const bool expected[4] = {true, true, true, false};
    tb.fill(2, 2, true);
    for (int i = 0; i < 4; i++) {
      Bench::PacketSpec p;
      p.slot = 2;
      p.flw_stat = i == 0 ? kFlwNew : kFlwHit;
      p.newflow = i == 0;
      p.epoch_chg = i > 0;  // each case starts from an empty set with its own header list
      p.hdr_cnt = 1;
      p.ids[0] = uint16_t(42 + i);
      p.events = {{230, 3}, {230, 503}, {231, 509}};
      mw_ref::FlowRuleState fr;
      fr.header_count = 1;
      fr.header_ids[0] = p.ids[0];
      for (int b = 0; b < 2; b++) {
        mw_ref::PacketRuleResult res = mw_ref::evaluate_packet(tb.bank[b].rules, fr, p.events);
        if (res.valid != expected[i]) {
          std::printf("ERROR modifier example rule %d: model gives %d, the specification %d\n", i,
                      int(res.valid), int(expected[i]));
          tb.errors++;
        }
      }
      tb.packet(p);
    }
    tb.evict(2);
    if (!tb.drain(kWatchdog)) return 1;
    tb.check_totals("modifier example");
  }

  // Shared content 240 with 135 rules on header rule 50, then 241 with rules on header rules
  // 0 to 31 and a list of 16 of them. Companions 150 to 152 are present first.
  {
    tb.fill(3, 3, true);
    for (int k = 0; k < 2; k++) {
      Bench::PacketSpec p;
      p.slot = 3;
      p.flw_stat = k == 0 ? kFlwNew : kFlwHit;
      p.newflow = k == 0;
      p.epoch_chg = k > 0;
      p.hdr_cnt = k == 0 ? 1 : 16;
      for (int i = 0; i < 16; i++) p.ids[size_t(i)] = uint16_t(k == 0 ? 50 : 2 * i);
      p.events = {{150, 10}, {151, 20}, {152, 30}, {uint16_t(240 + k), 40}};
      mw_ref::FlowRuleState fr;
      fr.header_count = p.hdr_cnt;
      fr.header_ids = p.ids;
      mw_ref::PacketRuleResult res = mw_ref::evaluate_packet(tb.bank[0].rules, fr, p.events);
      uint64_t checks0 = tb.seen.checks, lines0 = tb.seen.group_checks, reads0 = tb.seen.index_reads;
      tb.packet(p);
      if (!tb.drain(kWatchdog)) return 1;
      uint64_t shared_checks = tb.seen.checks - checks0;
      for (size_t i = 0; i + 1 < res.checks.size(); i++) shared_checks -= uint64_t(res.checks[i]);
      std::printf("shared content of 135 rules on %s: %llu rule checks, %llu group lines, %llu index "
                  "reads\n",
                  k == 0 ? "one header rule" : "32 header rules", (unsigned long long)shared_checks,
                  (unsigned long long)(tb.seen.group_checks - lines0),
                  (unsigned long long)(tb.seen.index_reads - reads0));
      if (shared_checks > 16) {
        std::printf("ERROR shared content took more than 16 rule checks\n");
        tb.errors++;
      }
    }
    tb.evict(3);
    if (!tb.drain(kWatchdog)) return 1;
    tb.check_totals("shared contents");
  }

  // Check rate: 16-rule and 1-rule events back to back
  {
    tb.dn_ready_pct = 100;
    tb.up_gap_pct = 0;
    tb.epoch = 0;
    tb.fill(1, 1, true);
    Bench::PacketSpec p;
    p.slot = 1;
    p.flw_stat = kFlwNew;
    p.newflow = true;
    p.hdr_cnt = 1;
    p.ids[0] = 40;
    tb.packet(p);
    if (!tb.drain(kWatchdog)) return 1;
    p.flw_stat = kFlwHit;
    p.newflow = false;
    p.hdr_cnt = 2;
    p.ids[1] = 41;
    for (int k = 0; k < 3; k++) {
      uint16_t content = k == 0 ? 200 : k == 1 ? 201 : 220;
      p.events.clear();
      for (int i = 0; i < 200; i++) p.events.push_back({content, uint32_t(i)});
      uint64_t checks0 = tb.seen.checks;
      tb.packet(p);
      uint64_t c0 = tb.cycle;
      if (!tb.drain(kWatchdog)) return 1;
      uint64_t cycles = tb.cycle - c0 - 8;  // drain adds 8 idle cycles
      uint64_t checks = tb.seen.checks - checks0;
      double rate = double(checks) / double(cycles);
      std::printf("check rate: %d-rule events, %llu checks in %llu cycles, %.3f checks a cycle\n",
                  k == 0 ? 16 : k == 1 ? 1 : 40, (unsigned long long)checks, (unsigned long long)cycles, rate);
      if (rate < 0.9) {
        std::printf("ERROR check rate below 0.9 a cycle\n");
        tb.errors++;
      }
    }
    // Packet rate: START with one 1-rule event, then END, back to back
    {
      uint64_t ends0 = tb.ends;
      for (int i = 0; i < 300; i++) {
        p.events = {{201, uint32_t(i)}};
        p.lane_with_start = true;
        tb.packet(p);
      }
      uint64_t c0 = tb.cycle;
      if (!tb.drain(kWatchdog)) return 1;
      double per_packet = double(tb.cycle - c0 - 8) / double(tb.ends - ends0);
      std::printf("packet rate: %.3f cycles a packet with one event each\n", per_packet);
      if (per_packet > 2.05) {
        std::printf("ERROR packet rate above 2 cycles a packet\n");
        tb.errors++;
      }
    }
    tb.evict(1);
    if (!tb.drain(kWatchdog)) return 1;
    tb.check_totals("check rate");
  }

  // Random traffic, full speed, then with backpressure and gaps
  for (int phase = 0; phase < 3; phase++) {
    tb.dn_ready_pct = phase == 0 ? 100 : phase == 1 ? 60 : 30;
    tb.up_gap_pct = phase == 0 ? 0 : 25;
    for (int chunk = 0; chunk < 20; chunk++) {
      tb.random_traffic(60);
      while (tb.steps.size() > 200) tb.run_cycle();
    }
    if (!tb.drain(kWatchdog)) return 1;
  }
  tb.check_totals("random");
  for (int s = 0; s < kSlots; s++)
    if (tb.slot_flow[s] >= 0) tb.evict(s);
  if (!tb.drain(kWatchdog)) return 1;
  tb.check_dram("random");

  // Reset in mid-traffic, then traffic from the first cycle after it
  {
    tb.dn_ready_pct = 70;
    tb.up_gap_pct = 10;
    for (int s = 0; s < 8; s++) tb.fill(s, s + 2, false);
    tb.random_traffic(100);
    for (int i = 0; i < 150; i++) tb.run_cycle();
    tb.reset(3);
    tb.steps.clear();
    tb.expect.clear();
    tb.wr_reqs.clear();
    tb.wr_expect.clear();
    tb.b_queue.clear();
    tb.wr_beat = 0;
    tb.stepping = false;
    tb.slot_flow.fill(-1);
    tb.load_dram_from_model();
    tb.want = Totals{};
    tb.seen = Totals{};
    // The first FILL is presented in the first cycle after reset
    tb.fill(0, 5, false);
    bool early = tb.top->init_done;
    tb.run_cycle();
    if (early) {
      std::printf("ERROR init_done high in the first cycle after reset\n");
      tb.errors++;
    }
    for (int chunk = 0; chunk < 10; chunk++) {
      tb.random_traffic(60);
      while (tb.steps.size() > 200) tb.run_cycle();
    }
    if (!tb.drain(kWatchdog)) return 1;
    for (int s = 0; s < kSlots; s++)
      if (tb.slot_flow[s] >= 0) tb.evict(s);
    if (!tb.drain(kWatchdog)) return 1;
    tb.check_totals("after reset");
    tb.check_dram("after reset");
  }

  // Bank 0 from the table compiler, then random traffic in both banks
  {
    tb.dn_ready_pct = 70;
    tb.up_gap_pct = 10;
    tb.want = Totals{};
    tb.seen = Totals{};
    tb.load_compiled_bank0();
    for (int chunk = 0; chunk < 10; chunk++) {
      tb.random_traffic(60);
      while (tb.steps.size() > 200) tb.run_cycle();
    }
    if (!tb.drain(kWatchdog)) return 1;
    for (int s = 0; s < kSlots; s++)
      if (tb.slot_flow[s] >= 0) tb.evict(s);
    if (!tb.drain(kWatchdog)) return 1;
    tb.check_totals("compiled tables");
    tb.check_dram("compiled tables");
  }

  // Bank 0 again with the compiler's keep fields. Each event is checked by the model on the set
  // that the specification keeps, and the kept sets are compared at write-back.
  {
    tb.want = Totals{};
    tb.seen = Totals{};
    for (int b = 0; b < 2; b++) tb.keep_spec[b].clear();
    for (int c = 0; c < kContents; c++) {
      Bench::KeepSpec k;
      k.mode = tb.bank[1].rules.positional.count(uint16_t(c)) ? kKeepEvery : kKeepFirst;
      tb.keep_spec[1][uint16_t(c)] = k;
    }
    tb.load_compiled_bank0(true);
    int modes[4] = {0, 0, 0, 0}, headers = 0, limits = 0;
    for (const auto &[c, k] : tb.keep_spec[0]) {
      modes[k.mode]++;
      headers += k.header_valid;
      limits += k.limit_valid;
    }
    std::printf("compiled keep modes: %d none, %d first, %d last, %d every, %d with a header, %d with a "
                "limit\n",
                modes[0], modes[1], modes[2], modes[3], headers, limits);
    tb.keep_by_spec = true;
    for (int chunk = 0; chunk < 10; chunk++) {
      tb.random_traffic(60);
      while (tb.steps.size() > 200) tb.run_cycle();
    }
    if (!tb.drain(kWatchdog)) return 1;
    for (int s = 0; s < kSlots; s++)
      if (tb.slot_flow[s] >= 0) tb.evict(s);
    if (!tb.drain(kWatchdog)) return 1;
    tb.keep_by_spec = false;
    tb.check_totals("compiled keep modes");
    tb.check_dram("compiled keep modes");
  }

  // Long flows: bank 0 rewritten by the compiler with rules whose contents take each keep mode
  {
    tb.dn_ready_pct = 80;
    tb.up_gap_pct = 10;
    tb.epoch = 0;
    tb.want = Totals{};
    tb.seen = Totals{};
    const uint16_t kAbcd = 1, kWxyz = 2, kHdrX = 3, kHdrY = 4, kLim = 5, kPqrs = 6, kTuvw = 7, kWide = 8,
                   kNarrow = 9;
    const uint32_t kLongRule = 0, kHiddenRule = 41, kLimRule = 42, kSerialRule = 43, kDepthRule = 44,
                   kAfterRule = 45, kNearRule = 46, kCrossRule = 47, kWideRule = 48, kOffsetRule = 49;
    auto unset = [] {
      mw::ContentRef ref;
      return ref;
    };
    mw::RuleSet rs;
    std::vector<mw_ref::Rule> model_rules(50);
    std::set<uint16_t> positional;
    std::map<uint16_t, uint32_t> lengths;
    auto add_content = [&](uint16_t id) {
      mw::Content content;
      content.id = id;
      content.bytes = {uint8_t('a' + id % 26), uint8_t('b'), uint8_t('c'), uint8_t('0' + id % 10)};
      rs.contents[id] = content;
      lengths[id] = 4;
    };
    // refs with modifiers for the compiler, the same for the model
    auto add_rule = [&](uint32_t id, uint8_t action, uint16_t header, std::vector<mw::ContentRef> refs) {
      mw::Rule r;
      r.id = id;
      r.action = action;
      r.header = header;
      r.contents = refs;
      rs.rules[id] = r;
      mw_ref::Rule m;
      m.action = action;
      m.header_id = header;
      bool modified = false;
      for (const auto &ref : refs) modified = modified || ref.positional();
      for (const auto &ref : refs) {
        m.contents.push_back(uint16_t(ref.content));
        if (!modified) continue;
        mw_ref::Modifier mod;
        if (ref.offset != mw::kUnset) mod.flags |= mw_ref::kModOffset, mod.offset = uint32_t(ref.offset);
        if (ref.depth != mw::kUnset) mod.flags |= mw_ref::kModDepth, mod.depth = uint32_t(ref.depth);
        if (ref.distance != mw::kUnset) mod.flags |= mw_ref::kModDistance, mod.distance = uint32_t(ref.distance);
        if (ref.within != mw::kUnset) mod.flags |= mw_ref::kModWithin, mod.within = uint32_t(ref.within);
        m.modifiers.push_back(mod);
        positional.insert(uint16_t(ref.content));
      }
      model_rules[id] = m;
    };
    for (uint16_t c : {kAbcd, kWxyz, kHdrX, kHdrY, kLim, kPqrs, kTuvw, kNarrow}) add_content(c);
    rs.contents[kWide].id = kWide;
    rs.contents[kWide].bytes.assign(100, uint8_t('w'));
    lengths[kWide] = 100;
    mw::ContentRef abcd = unset(), wxyz = unset();
    abcd.content = kAbcd;
    wxyz.content = kWxyz;
    wxyz.within = 20;
    add_rule(kLongRule, 4, 7, {abcd, wxyz});
    for (uint16_t i = 0; i < 40; i++) {
      add_content(uint16_t(10 + i));
      mw::ContentRef one = unset();
      one.content = uint16_t(10 + i);
      add_rule(1 + i, 0, 7, {one});
    }
    mw::ContentRef x = unset(), y = unset(), lim = unset(), plain_wxyz = unset();
    x.content = kHdrX;
    y.content = kHdrY;
    add_rule(kHiddenRule, 5, 9, {x, y});
    lim.content = kLim;
    lim.offset = 2;
    lim.depth = 10;
    plain_wxyz.content = kWxyz;
    add_rule(kLimRule, 1, 7, {lim, plain_wxyz});
    mw::ContentRef pqrs = unset(), tuvw = unset(), pqrs_depth = unset(), tuvw_plain = unset();
    pqrs.content = kPqrs;
    tuvw.content = kTuvw;
    tuvw.distance = 2;
    tuvw.within = 32;
    add_rule(kSerialRule, 4, 7, {pqrs, tuvw});
    pqrs_depth.content = kPqrs;
    pqrs_depth.offset = 0;
    pqrs_depth.depth = 64;
    tuvw_plain.content = kTuvw;
    add_rule(kDepthRule, 8, 8, {pqrs_depth, tuvw_plain});
    mw::ContentRef tuvw_after = unset(), tuvw_near = unset();
    tuvw_after.content = kTuvw;
    tuvw_after.distance = 0;
    add_rule(kAfterRule, 4, 7, {pqrs, tuvw_after});
    tuvw_near.content = kTuvw;
    tuvw_near.within = 100;
    add_rule(kNearRule, 4, 7, {pqrs, tuvw_near});
    mw::ContentRef wide_depth = unset(), wide = unset(), narrow = unset();
    wide_depth.content = kWide;
    wide_depth.depth = 200;
    narrow.content = kNarrow;
    add_rule(kCrossRule, 4, 7, {wide_depth, narrow});
    wide.content = kWide;
    add_rule(kWideRule, 4, 7, {wide, tuvw_plain});
    mw::ContentRef narrow_offset = unset();
    narrow_offset.content = kNarrow;
    narrow_offset.offset = 4;
    add_rule(kOffsetRule, 4, 7, {narrow_offset});

    // Keep fields by the specification's Set capacity rules, worked by hand for these rules
    auto spec = [](int mode, int header, int limit) {
      Bench::KeepSpec k;
      k.mode = mode;
      k.header_valid = header >= 0;
      k.header = uint16_t(header < 0 ? 0 : header);
      k.limit_valid = limit >= 0;
      k.limit = uint32_t(limit < 0 ? 0 : limit);
      return k;
    };
    tb.keep_spec[0].clear();
    tb.keep_spec[0][kAbcd] = spec(kKeepLast, 7, -1);    // next content's within pulls late
    tb.keep_spec[0][kWxyz] = spec(kKeepFirst, 7, -1);   // own within pulls early
    tb.keep_spec[0][kHdrX] = spec(kKeepFirst, 9, -1);
    tb.keep_spec[0][kHdrY] = spec(kKeepFirst, 9, -1);
    tb.keep_spec[0][kLim] = spec(kKeepEvery, 7, 11);    // offset 2 and depth 10
    tb.keep_spec[0][kPqrs] = spec(kKeepEvery, -1, -1);  // two header rules, one position unbounded
    tb.keep_spec[0][kTuvw] = spec(kKeepEvery, -1, -1);
    tb.keep_spec[0][kWide] = spec(kKeepFirst, 7, -1);    // one position unbounded
    tb.keep_spec[0][kNarrow] = spec(kKeepLast, 7, -1);  // own offset pulls late
    for (uint16_t i = 0; i < 40; i++) tb.keep_spec[0][uint16_t(10 + i)] = spec(kKeepNone, -1, -1);

    mwc::Options options;
    options.bloom = false;
    options.header_tables = false;
    options.verifier = false;
    options.shared_from = 0;
    options.shared_buckets = kBuckets;
    mwc::Image image = mwc::compile(rs, mw_ref::H3Table(), options);
    for (const std::string &line : image.refused) tb.fail(("compiler refused " + line).c_str());
    for (const mwc::TableWrite &w : image.writes) {
      if (w.table < 0x20 || w.table > 0x25) continue;
      tb.write_table(w.table, 0, w.address, w.data);
      if (w.table != kTblContent) continue;
      Bits d{};
      for (int i = 0; i < 16; i++) d[size_t(i)] = w.data[size_t(i)];
      const Bench::KeepSpec &k = tb.keep_spec[0].at(uint16_t(w.address));
      bool same = int(get(d, 22, 2)) == k.mode && bool(get(d, 24, 1)) == k.header_valid &&
                  (!k.header_valid || get(d, 25, 12) == k.header) && bool(get(d, 37, 1)) == k.limit_valid &&
                  (!k.limit_valid || get(d, 38, 17) == k.limit);
      if (!same) {
        char msg[160];
        std::snprintf(msg, sizeof msg, "content %u compiled with keep %d header %d/%d limit %d/%d",
                      unsigned(w.address), int(get(d, 22, 2)), int(get(d, 24, 1)), int(get(d, 25, 12)),
                      int(get(d, 37, 1)), int(get(d, 38, 17)));
        tb.fail(msg);
      }
    }
    tb.bank[0].rules = mw_ref::make_rule_set(model_rules, positional, {}, lengths);
    tb.bank[0].group_lines.clear();
    tb.keep_by_spec = true;

    // One flow: "abcd" 1,000 times, 40 single-content matches, then "wxyz" 10 bytes after the
    // last "abcd". Occurrences of contents with a header rule not listed or past their limit
    // take no entry.
    tb.fill(0, 30, true);
    Bench::PacketSpec p;
    p.slot = 0;
    p.flw_stat = kFlwNew;
    p.newflow = true;
    p.hdr_cnt = 1;
    p.ids[0] = 7;
    p.events = {{kLim, 5}, {kLim, 100}, {kHdrX, 110}, {kHdrY, 120}};
    for (uint16_t i = 0; i < 20; i++) p.events.push_back({uint16_t(10 + i), 200u + 10u * i});
    tb.packet(p);
    p.flw_stat = kFlwHit;
    p.newflow = false;
    uint32_t last_abcd = 0;
    for (int k = 0; k < 40; k++) {
      p.events.clear();
      for (int i = 0; i < 25; i++) {
        last_abcd = 1003 + 30 * uint32_t(25 * k + i);
        p.events.push_back({kAbcd, last_abcd});
      }
      if (k < 20) p.events.push_back({uint16_t(30 + k), last_abcd + 2});
      tb.packet(p);
      if (k % 8 == 0) tb.drain(kWatchdog);
    }
    p.events = {{kWxyz, last_abcd + 10}};
    mw_ref::FlowRuleState fr;
    fr.header_count = 1;
    fr.header_ids[0] = 7;
    fr.set = tb.slot_state[0].set;
    mw_ref::PacketRuleResult last = mw_ref::evaluate_packet(tb.bank[0].rules, fr, p.events);
    bool long_match = std::find(last.matched.begin(), last.matched.end(), kLongRule) != last.matched.end();
    bool lim_match = std::find(last.matched.begin(), last.matched.end(), kLimRule) != last.matched.end();
    if (!long_match || !lim_match) tb.fail("model misses the long-flow rules with the kept set");
    tb.packet(p);
    const auto &kept = tb.slot_state[0].set;
    std::printf("long flow: 1,000 \"abcd\", 40 single-content matches, %zu set entries kept\n", kept.size());
    if (kept.size() != 3 || kept[0].content != kLim || kept[1].content != kAbcd ||
        kept[1].end_offset != last_abcd || kept[2].content != kWxyz)
      tb.fail("long-flow set differs from the specification");
    tb.evict(0);
    if (!tb.drain(kWatchdog)) return 1;
    tb.check_totals("long flow");
    if (tb.overflow_ends) std::printf("(set overflows above are from the earlier phases)\n");

    // Stream offsets past 4 GiB. Results are those of the specification's serial and past
    // rules, which the reference model does not have, so each packet states its matches.
    tb.want = Totals{};
    tb.seen = Totals{};
    auto wrap_packet = [&](int slot, int flw_stat, bool newflow, uint32_t stream_off, uint32_t scan_len,
                           std::vector<mw_ref::ContentEvent> events, std::vector<uint32_t> matched) {
      Bench::PacketSpec q;
      q.slot = slot;
      q.flw_stat = flw_stat;
      q.newflow = newflow;
      q.hdr_cnt = 2;
      q.ids[0] = 7;
      q.ids[1] = 8;
      q.stream_off = stream_off;
      q.scan_len = scan_len;
      q.events = events;
      q.given = true;
      q.matched = matched;
      tb.packet(q);
    };
    // Flow 31 has high set and crosses the wrap in its second packet
    tb.dram_ctx[31] = Slice{};
    tb.dram_ctx[31].high = true;
    tb.fill(1, 31, false);
    wrap_packet(1, kFlwFilled, false, 0, 0, {}, {});  // scans nothing, keeps high
    wrap_packet(1, kFlwHit, false, 0xFFFFFFE0u, 0x40, {{kPqrs, 0xFFFFFFF0u}, {kTuvw, 0x00000005u}},
                {kSerialRule, kAfterRule, kNearRule});
    wrap_packet(1, kFlwHit, false, 0x20, 0x40, {{kPqrs, 0x25}, {kTuvw, 0x2C}}, {kSerialRule, kAfterRule, kNearRule});
    // Flow 32 is fresh: the same bytes at the stream start match both rules
    tb.fill(2, 32, true);
    wrap_packet(2, kFlwNew, true, 0x20, 0x40, {{kPqrs, 0x25}, {kTuvw, 0x2C}},
                {kSerialRule, kDepthRule, kAfterRule, kNearRule});
    // Flow 33 has high set and its next packet starts in the low half: wrapped at its START
    tb.dram_ctx[33] = Slice{};
    tb.dram_ctx[33].high = true;
    tb.fill(3, 33, false);
    wrap_packet(3, kFlwFilled, false, 0x10, 0x40, {{kPqrs, 0x15}, {kTuvw, 0x1C}}, {kSerialRule, kAfterRule, kNearRule});

    // Flow 34: "wxyz" keeps first and the flow has not wrapped, so its first entry stays
    tb.fill(4, 34, true);
    wrap_packet(4, kFlwNew, true, 0x60, 0x40, {{kWxyz, 0x64}}, {});
    wrap_packet(4, kFlwHit, false, 0x40000060, 0x40, {{kWxyz, 0x40000070}}, {});
    wrap_packet(4, kFlwHit, false, 0x40000100, 0x40, {{kWxyz, 0x40000110}}, {});
    if (tb.slot_state[4].set.size() != 1 || tb.slot_state[4].set[0].end_offset != 0x64)
      tb.fail("keep-first entry of a flow below 4 GiB was replaced");
    tb.evict(4);

    // Flow 38 has wrapped, so an occurrence 2^30 after the keep-first entry replaces it
    tb.dram_ctx[38] = Slice{};
    tb.dram_ctx[38].wrapped = true;
    tb.fill(8, 38, false);
    wrap_packet(8, kFlwFilled, false, 0x60, 0x40, {{kWxyz, 0x64}}, {});
    wrap_packet(8, kFlwHit, false, 0x40000060, 0x40, {{kWxyz, 0x40000070}}, {});
    wrap_packet(8, kFlwHit, false, 0x40000100, 0x40, {{kWxyz, 0x40000110}}, {});
    if (tb.slot_state[8].set.size() != 1 || tb.slot_state[8].set[0].end_offset != 0x40000070)
      tb.fail("keep-first entry 2^30 old past 4 GiB was not replaced");
    tb.evict(8);

    // Flows 35 and 36 stay below 4 GiB with pairs more than 2^31 apart, where only plain
    // compares give the modifier table's answer
    tb.fill(5, 35, true);
    wrap_packet(5, kFlwNew, true, 0x60, 0x40, {{kTuvw, 0x67}}, {});
    wrap_packet(5, kFlwHit, false, 0xA0000000u, 0x40, {{kPqrs, 0xA0000003u}}, {kNearRule});
    tb.fill(6, 36, true);
    wrap_packet(6, kFlwNew, true, 0x20, 0x40, {{kPqrs, 0x27}}, {});
    wrap_packet(6, kFlwHit, false, 0x90000000u, 0x40, {{kTuvw, 0x90000003u}}, {kDepthRule, kAfterRule});

    // Flow 37 crosses the wrap in one packet. The wide content ends past 2^32 ahead of a narrow
    // one that ends before it, and the depth must not hold for the wrapped end offset.
    tb.dram_ctx[37] = Slice{};
    tb.dram_ctx[37].high = true;
    tb.fill(7, 37, false);
    wrap_packet(7, kFlwFilled, false, 0xFFFFFF80u, 0x200, {{kWide, 0x23}, {kNarrow, 0xFFFFFFD3u}}, {});
    if (tb.slot_state[7].set.size() != 2) tb.fail("crossing packet: set differs from the specification");
    for (int slot = 5; slot <= 7; slot++) tb.evict(slot);

    // Flow 36 again, fresh with high set: a packet that ends exactly at 2^32 is not past 4 GiB,
    // and the next one is
    tb.dram_ctx[36] = Slice{};
    tb.dram_ctx[36].high = true;
    tb.fill(10, 36, false);
    wrap_packet(10, kFlwFilled, false, 0xFFFFFF00u, 0x100, {{kNarrow, 0xFFFFFF13u}}, {kOffsetRule});
    wrap_packet(10, kFlwHit, false, 0, 0x40, {{kNarrow, 0x13}}, {});
    tb.evict(10);

    // Flow 39 is listed with high set and not wrapped, as after a bad END at the wrap. Its next
    // packet starts in the low half and ends past 2^31, so only the START changes a bit, and
    // the END must still set EN_RUL_STATIC.
    tb.dram_ctx[39] = Slice{};
    tb.dram_ctx[39].listed = true;
    tb.dram_ctx[39].hdr_cnt = 1;
    tb.dram_ctx[39].ids[0] = 7;
    tb.dram_ctx[39].high = true;
    tb.fill(9, 39, false);
    wrap_packet(9, kFlwFilled, false, 0x7FFFFFF0u, 0x40, {}, {});
    if (!tb.slot_state[9].wrapped || !tb.slot_state[9].high)
      tb.fail("stream bits of flow 39 differ from the specification");
    tb.evict(9);
    const bool want_wrapped[3] = {true, false, true};
    for (int k = 0; k < 3; k++) {
      const Slice &st = tb.slot_state[size_t(1 + k)];
      if (st.wrapped != want_wrapped[k] || st.high)
        tb.fail("stream bits of a wrap flow differ from the specification");
    }
    for (int slot = 1; slot <= 3; slot++) tb.evict(slot);
    if (!tb.drain(kWatchdog)) return 1;
    std::printf("past 4 GiB: %llu content events, %llu checks, %llu matches\n",
                (unsigned long long)tb.seen.events, (unsigned long long)tb.seen.checks,
                (unsigned long long)tb.seen.matches);
    // Check passes by hand: flow 31 has 3 at "tuvw" in its second packet and 3 at each event of
    // its third (through the pair kept from the second), flow 32 has 4, flow 33 has 3, flow 35
    // has 1 and flow 36 has 2 and then 1 at the wrap
    if (tb.seen.matches != 20) tb.fail("past 4 GiB: rule check passes differ from the 20 stated");
    tb.keep_by_spec = false;
    tb.check_dram("long flows");
  }

  std::printf("%llu packets: %llu with a rule match, %llu with an alert, %llu with a set overflow\n",
              (unsigned long long)tb.ends, (unsigned long long)tb.valid_ends,
              (unsigned long long)tb.alert_ends, (unsigned long long)tb.overflow_ends);
  std::printf("cover: set overflow %llu\n", (unsigned long long)tb.overflow_ends);
  std::printf("%llu cycles, %llu beats in, %llu set writes (%llu beats), %llu content events\n",
              (unsigned long long)tb.cycle, (unsigned long long)tb.accepted,
              (unsigned long long)tb.writes, (unsigned long long)tb.write_beats,
              (unsigned long long)tb.seen.events);
#if VM_COVERAGE
  // coverage builds write their data from final
  tb.top->final();
#endif
  if (tb.errors) {
    std::printf("FAIL test-rul: %d errors\n", tb.errors);
    return 1;
  }
  std::printf("PASS test-rul\n");
  return 0;
}
