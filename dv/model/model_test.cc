// Directed tests of the reference model, each expectation worked out by hand from the specification
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "mw_model.h"

using namespace mw;

namespace {

int failures = 0;
int checks = 0;

#define EXPECT(condition)                                                             \
  do {                                                                                \
    checks++;                                                                         \
    if (!(condition)) {                                                               \
      failures++;                                                                     \
      std::printf("FAIL %s:%d: %s (in %s)\n", __FILE__, __LINE__, #condition, test_name); \
    }                                                                                 \
  } while (0)

const char* test_name = "";

std::vector<uint8_t> text(const std::string& s) { return std::vector<uint8_t>(s.begin(), s.end()); }

void put16(std::vector<uint8_t>& f, size_t at, uint32_t v) {
  f[at] = uint8_t(v >> 8);
  f[at + 1] = uint8_t(v);
}

void put32(std::vector<uint8_t>& f, size_t at, uint32_t v) {
  put16(f, at, v >> 16);
  put16(f, at + 2, v & 0xFFFF);
}

// one direction of an IPv4 TCP or UDP flow
struct Sender {
  uint32_t src = 0xC0A80001;
  uint32_t dst = 0x0A000001;
  uint16_t sport = 40000;
  uint16_t dport = 80;
  uint8_t proto = 6;
  int vlans = 0;
  uint8_t ihl = 5;

  std::vector<uint8_t> frame(const std::vector<uint8_t>& payload, uint32_t seq = 0, uint8_t flags = kAck) const {
    std::vector<uint8_t> f(14 + 4 * vlans, 0);
    f[0] = 2;
    f[6] = 2;
    size_t type_at = 12;
    for (int i = 0; i < vlans; i++) {
      put16(f, type_at, 0x8100);
      put16(f, type_at + 2, 100 + i);
      type_at += 4;
    }
    put16(f, type_at, 0x0800);
    size_t ip = f.size();
    size_t l4 = proto == 6 ? 20 : 8;
    size_t ip_header = size_t(ihl < 5 ? 5 : ihl) * 4;
    f.resize(ip + ip_header + l4, 0);
    f[ip] = uint8_t(0x40 | ihl);
    put16(f, ip + 2, uint32_t(ip_header + l4 + payload.size()));
    f[ip + 8] = 64;
    f[ip + 9] = proto;
    put32(f, ip + 12, src);
    put32(f, ip + 16, dst);
    size_t t = ip + ip_header;
    put16(f, t, sport);
    put16(f, t + 2, dport);
    if (proto == 6) {
      put32(f, t + 4, seq);
      f[t + 12] = 0x50;
      f[t + 13] = flags;
    } else {
      put16(f, t + 4, uint32_t(8 + payload.size()));
    }
    f.insert(f.end(), payload.begin(), payload.end());
    if (f.size() < 60) f.resize(60, 0);
    return f;
  }

  FlowKey key() const {
    FlowKey k;
    k.src[10] = k.src[11] = k.dst[10] = k.dst[11] = 0xFF;
    for (int i = 0; i < 4; i++) {
      k.src[12 + i] = uint8_t(src >> (24 - 8 * i));
      k.dst[12 + i] = uint8_t(dst >> (24 - 8 * i));
    }
    k.sport = sport;
    k.dport = dport;
    k.proto = proto;
    return k;
  }
};

struct Rules {
  RuleSet set;

  Rules() { header(0, 0); }

  // header rule accepting everything
  HeaderRule& header(uint32_t id, int group) {
    HeaderRule h;
    h.id = id;
    h.group = group;
    set.headers[id] = h;
    return set.headers[id];
  }

  void content(uint32_t id, const std::string& bytes, int anchor_class = 4, bool nocase = false) {
    Content c;
    c.id = id;
    c.bytes = text(bytes);
    c.anchor_class = anchor_class;
    c.nocase = nocase;
    set.contents[id] = c;
  }

  Rule& rule(uint32_t id, uint8_t action, std::vector<uint32_t> contents, uint32_t header = 0) {
    Rule r;
    r.id = id;
    r.action = action;
    r.header = header;
    for (uint32_t c : contents) {
      ContentRef ref;
      ref.content = c;
      r.contents.push_back(ref);
    }
    set.rules[id] = r;
    return set.rules[id];
  }
};

Outcome send(Model& model, const std::vector<uint8_t>& frame) { return model.packet(frame.data(), frame.size()); }

bool has_match(const Outcome& out, uint32_t content, uint64_t start) {
  for (const auto& m : out.matches)
    if (m.content == content && m.start == start) return true;
  return false;
}

bool has_rule(const Outcome& out, uint32_t rule) {
  for (uint32_t r : out.rules)
    if (r == rule) return true;
  return false;
}

std::string filler(size_t n, char c = '.') { return std::string(n, c); }

void test_trim() {
  test_name = "first copy wins";
  Model model;
  model.load_rules(Rules().set);
  Sender s;
  send(model, s.frame({}, 999, kSyn));
  Outcome a = send(model, s.frame(text("0123456789"), 1000));
  EXPECT(a.scanned && a.stream_start == 0 && a.new_bytes == 10);
  Outcome b = send(model, s.frame(text("XXXXXabcde"), 1005));
  EXPECT(b.scanned && b.stream_start == 10 && b.new_bytes == 5);
  Outcome c = send(model, s.frame(text("ZZZZ"), 1002));
  EXPECT(!c.scanned && !c.dropped);
  const Flow* flow = model.flow(s.key());
  std::vector<uint8_t> bytes;
  EXPECT(flow && stream_bytes(*flow, 0, 15, bytes) && bytes == text("0123456789abcde"));
  EXPECT(flow && flow->anomaly);
  EXPECT(model.counters()[evt::kTroAnomaly] == 1 && model.counters()[evt::kTroRetrans] == 1);
  EXPECT(model.counters()[evt::kTroInOrder] == 1);
}

void test_first_segment_base() {
  test_name = "first segment sets the base";
  Model model;
  model.load_rules(Rules().set);
  Sender s;
  Outcome a = send(model, s.frame(text("hello"), 0xFFFFFFFE));
  EXPECT(a.stream_start == 0 && a.new_bytes == 5);
  Outcome b = send(model, s.frame(text("world"), 3));  // across the sequence wrap
  EXPECT(b.scanned && b.stream_start == 5 && !b.discontinuity);
}

void test_drop_sequence() {
  test_name = "retransmission of a dropped segment";
  Rules rules;
  rules.content(1, "EVIL");
  rules.rule(5, kVerdictDrop, {1});
  rules.content(2, "GOOD");
  rules.rule(6, kVerdictDrop, {2});
  Model model;
  model.load_rules(rules.set);
  Sender s;
  send(model, s.frame({}, 99, kSyn));
  EXPECT(!send(model, s.frame(text(filler(1000)), 100)).dropped);
  Outcome a = send(model, s.frame(text(filler(500) + "EVIL" + filler(496)), 1100));
  EXPECT(a.dropped && a.reason == Reason::kRule && has_rule(a, 5));
  Outcome b = send(model, s.frame(text(filler(1000)), 1100));
  EXPECT(b.dropped && b.reason == Reason::kTcp && !b.has_alert);
  Outcome c = send(model, s.frame(text(filler(600)), 600));  // covers offset 1000 from below
  EXPECT(c.dropped && c.reason == Reason::kTcp);
  Outcome d = send(model, s.frame(text(filler(999)), 1101));  // old bytes after the saved one
  EXPECT(!d.dropped && !d.scanned);
  Outcome e = send(model, s.frame(text("GOOD" + filler(96)), 2100));
  EXPECT(e.dropped && e.reason == Reason::kRule);
  Outcome f = send(model, s.frame(text("GOOD" + filler(96)), 2100));  // only the first drop is saved
  EXPECT(!f.dropped && !f.scanned);
  Outcome g = send(model, s.frame(text(filler(10)), 1100));
  EXPECT(g.dropped && g.reason == Reason::kTcp);
  EXPECT(model.counters()[evt::kTroDropSeq] == 0 && model.counters()[evt::kVdtDropTcp] == 3);
}

void test_block() {
  test_name = "block flow";
  Rules rules;
  rules.content(1, "KILL");
  rules.rule(3, kVerdictBlock, {1});
  rules.content(2, "NOTE");
  rules.rule(4, kVerdictPass | kActionAlert, {2});
  Model model;
  model.load_rules(rules.set);
  Sender s, other;
  other.sport = 40001;
  Outcome a = send(model, s.frame(text("xxKILLxx"), 10));
  EXPECT(a.dropped && a.reason == Reason::kRule && (a.actions & kVerdictMask) == kVerdictBlock);
  Outcome b = send(model, s.frame(text("clean"), 18));
  EXPECT(b.dropped && b.reason == Reason::kBlocked);
  Outcome c = send(model, s.frame(text("a NOTE"), 23));
  EXPECT(c.dropped && c.reason == Reason::kBlocked && !c.has_alert && has_rule(c, 4));
  EXPECT(!send(model, other.frame(text("clean"), 1)).dropped);
  EXPECT(model.counters()[evt::kVdtDropBlocked] == 2 && model.counters()[evt::kVdtDropRule] == 1);
}

// the three search rules: tail reading (default), anchor in the segment, pending chains
enum Mode { kTail, kAnchorInSegment, kChains };

Config mode_config(Mode mode) {
  Config config;
  config.tail_anchors = mode != kAnchorInSegment;
  config.pending_chains = mode == kChains;
  return config;
}

void test_tail() {
  test_name = "strings across a boundary";
  Rules rules;
  rules.content(1, "0123456789abcdefWXYZ", 16);
  rules.content(2, "ghijklmnopqrstuvw", 16);
  rules.content(3, "QRSTuvwx", 4);
  rules.content(4, "KLMNOPQRSTUVWXYZabcd", 4);
  for (Mode mode : {kTail, kAnchorInSegment, kChains}) {
    Model model(mode_config(mode));
    model.load_rules(rules.set);
    Sender s;
    send(model, s.frame(text(filler(50) + "0123456789abcde"), 0));  // starts 15 before, anchor ends after
    Outcome b = send(model, s.frame(text("fWXYZ" + filler(20)), 65));
    EXPECT(has_match(b, 1, 50));
    send(model, s.frame(text(filler(33) + "ghijklmnopqrstuv"), 90));  // starts 16 before
    Outcome d = send(model, s.frame(text("w" + filler(30)), 139));
    EXPECT(has_match(d, 2, 123) == (mode == kChains));
    send(model, s.frame(text(filler(10) + "QRSTuv"), 170));  // anchor ends 2 before
    Outcome f = send(model, s.frame(text("wx" + filler(10)), 186));
    EXPECT(has_match(f, 3, 180) == (mode != kAnchorInSegment));
    send(model, s.frame(text(filler(10) + "KLMNOPQRSTUVWX"), 198));  // starts 14 before
    Outcome h = send(model, s.frame(text("YZabcd" + filler(10)), 222));
    EXPECT(has_match(h, 4, 208) == (mode != kAnchorInSegment));
    EXPECT(d.matches.size() + f.matches.size() + h.matches.size() <= 3);
  }
}

void test_anchor_last_byte() {
  test_name = "anchor in the last byte, then a 1-byte segment";
  Rules rules;
  rules.content(1, "abcdefgh", 4);
  rules.content(2, "0123456789ABCDEFghijklmn", 16);
  rules.content(3, "pqrstuvwxyz0123456789PQRSTUVWX", 4);
  for (Mode mode : {kTail, kAnchorInSegment, kChains}) {
    Model model(mode_config(mode));
    model.load_rules(rules.set);
    Sender s;
    Outcome a = send(model, s.frame(text("xyzabcd"), 0));
    Outcome b = send(model, s.frame(text("e"), 7));
    Outcome c = send(model, s.frame(text("fgh"), 8));
    EXPECT(a.matches.empty() && b.matches.empty());
    EXPECT(has_match(c, 1, 3) == (mode != kAnchorInSegment));
    send(model, s.frame(text("...." "0123456789ABCDEF"), 11));  // a 16-byte anchor, 17 back at the end
    send(model, s.frame(text("g"), 31));
    Outcome d = send(model, s.frame(text("hijklmn.."), 32));
    EXPECT(has_match(d, 2, 15) == (mode == kChains));
  }

  test_name = "pattern over three segments";
  for (Mode mode : {kTail, kAnchorInSegment, kChains}) {
    Model model(mode_config(mode));
    model.load_rules(rules.set);
    Sender s;
    send(model, s.frame(text("..ab"), 0));
    send(model, s.frame(text("cdef"), 4));
    Outcome c = send(model, s.frame(text("gh.."), 8));
    EXPECT(has_match(c, 1, 2) == (mode != kAnchorInSegment));
    EXPECT(c.matches.size() == (mode != kAnchorInSegment ? 1u : 0u));
    send(model, s.frame(text("....pqrst"), 12));  // 30 bytes over three segments, 25 back at the end
    send(model, s.frame(text("uvwxyz0123456789PQRS"), 21));
    Outcome f = send(model, s.frame(text("TUVWX."), 41));
    EXPECT(has_match(f, 3, 16) == (mode == kChains));
  }
}

void test_case() {
  test_name = "case folding";
  Rules rules;
  rules.content(1, "Select", 4, true);
  rules.content(2, "Union", 4, false);
  Model model;
  model.load_rules(rules.set);
  Sender s;
  Outcome a = send(model, s.frame(text("SELECT x UNION y Union select"), 0));
  EXPECT(has_match(a, 1, 0) && has_match(a, 1, 23) && has_match(a, 2, 17) && a.matches.size() == 3);
  EXPECT(model.match_holds(s.key(), 1, 5) && model.match_holds(s.key(), 2, 21));
  EXPECT(!model.match_holds(s.key(), 2, 12) && !model.match_holds(s.key(), 1, 4) && !model.match_holds(s.key(), 1, 99));
}

void test_set() {
  test_name = "matched set";
  Rules rules;
  rules.content(1, "pos!");
  rules.content(2, "one!");
  rules.content(3, "tail");
  Rule& r = rules.rule(7, kVerdictPass | kActionAlert, {1, 3});
  r.contents[0].offset = 0;
  r.contents[0].depth = 100;
  rules.rule(8, kVerdictPass, {2, 3});
  Model model;
  model.load_rules(rules.set);
  Sender s;
  send(model, s.frame(text("pos!one!pos!one!"), 0));
  send(model, s.frame(text("pos!one!"), 16));
  const Flow* flow = model.flow(s.key());
  int positional = 0, plain = 0;
  for (const auto& e : flow->set) {
    positional += e.content == 1;
    plain += e.content == 2;
  }
  EXPECT(positional == 3 && plain == 1);
  EXPECT(flow->set.size() == 4 && flow->set[1].content == 2 && flow->set[1].last == 7);
  Outcome c = send(model, s.frame(text("tail"), 24));
  EXPECT(has_rule(c, 7) && has_rule(c, 8) && c.has_alert && c.alert.rule == 7);

  test_name = "set overflow";
  Rules many;
  std::string payload;
  for (int i = 0; i < 33; i++) {
    char name[8];
    std::snprintf(name, sizeof name, "c%03d", i);
    many.content(uint32_t(i), name);
    payload += name;
  }
  many.content(33, "zzzz");
  many.rule(1, kVerdictPass | kActionAlert, {32});
  // two-content rules that never complete, so that every content takes an entry
  for (uint32_t i = 0; i < 33; i++) many.rule(10 + i, kVerdictPass, {i, 33});
  for (uint16_t mask : {uint16_t(0), uint16_t(1)}) {
    Config config;
    config.fail_closed_groups = mask;
    Model overflow(config);
    overflow.load_rules(many.set);
    Outcome o = send(overflow, s.frame(text(payload), 0));
    EXPECT(overflow.flow(s.key())->set.size() == 32 && overflow.counters()[evt::kRulSetOvf] == 1);
    EXPECT(o.dropped == (mask == 1) && has_rule(o, 1));
  }
}

void test_fail_modes() {
  test_name = "out-of-order segment, fail open";
  Rules rules;
  rules.header(0, 3);
  rules.content(1, "abcd");
  rules.content(2, "wxyz");
  rules.rule(1, kVerdictPass | kActionAlert, {1, 2});
  Model open;
  open.load_rules(rules.set);
  Sender s;
  send(open, s.frame(text("..abcd"), 0));
  Outcome a = send(open, s.frame(text("wxyz"), 100));
  EXPECT(!a.dropped && a.discontinuity && a.stream_start == 100 && has_match(a, 2, 100));
  EXPECT(!has_rule(a, 1));  // the set went with the discontinuity
  EXPECT(open.counters()[evt::kTroOoo] == 1 && open.counters()[evt::kTroFailOpen] == 1);
  Outcome b = send(open, s.frame(text("more"), 104));
  EXPECT(b.scanned && b.stream_start == 104 && !b.discontinuity);

  test_name = "out-of-order segment, fail closed";
  Config config;
  config.fail_closed_groups = 1 << 3;
  Model closed(config);
  closed.load_rules(rules.set);
  send(closed, s.frame(text("..abcd"), 0));
  Outcome c = send(closed, s.frame(text("wxyz"), 100));
  EXPECT(c.dropped && c.reason == Reason::kFail && !c.scanned);
  Outcome d = send(closed, s.frame(text(filler(94) + "wxyz"), 6));
  EXPECT(!d.dropped && has_rule(d, 1));
  EXPECT(closed.counters()[evt::kVdtDropFail] == 1 && closed.counters()[evt::kTroFailClosed] == 1);
}

void test_overflow_drop_sequence() {
  test_name = "a chain overflow failed closed saves the drop sequence";
  Rules rules;
  rules.header(0, 2);
  rules.content(1, std::string(30, 'k'));
  rules.rule(1, kVerdictPass | kActionAlert, {1});
  Sender s;
  std::vector<uint8_t> second = s.frame(text("678" + std::string(8, 'k')), 1006);
  for (bool closed : {true, false}) {
    Config config;
    config.pending_chains = true;
    config.fail_closed_groups = closed ? 1 << 2 : 0;
    Model model(config);
    model.load_rules(rules.set);
    send(model, s.frame(text("012345"), 1000));
    Outcome a = send(model, second);
    EXPECT(model.counters()[evt::kVerChainOvf] == 1 && a.scanned && a.stream_start == 6 && a.new_bytes == 11);
    EXPECT(a.dropped == closed && model.flow(s.key())->drop_valid == closed);
    Outcome b = send(model, second);
    EXPECT(b.dropped == closed && (!closed || b.reason == Reason::kTcp) && !b.scanned && !b.has_alert);
    EXPECT(model.counters()[evt::kVdtDropFail] == (closed ? 1u : 0u));
    EXPECT(model.counters()[evt::kVdtDropTcp] == (closed ? 1u : 0u));
  }

  test_name = "a set overflow failed closed saves the drop sequence";
  Rules set;
  set.header(0, 2);
  set.content(1, "abcde");
  set.content(2, "vwxyz");
  Rule& pair = set.rule(1, kVerdictPass | kActionAlert, {1, 2});
  pair.contents[1].distance = 2;
  pair.contents[1].within = 6;
  std::string copies;
  for (int i = 0; i < 34; i++) copies += "abcde" + std::to_string(i % 10);
  Config config;
  config.fail_closed_groups = 1 << 2;
  config.apply_modifiers = true;
  Model model(config);
  model.load_rules(set.set);
  send(model, s.frame(text("01234"), 50));
  Outcome c = send(model, s.frame(text(copies), 55));
  EXPECT(c.dropped && c.reason == Reason::kFail && c.stream_start == 5 && model.counters()[evt::kRulSetOvf] == 2);
  EXPECT(model.flow(s.key())->drop_valid && model.flow(s.key())->drop_offset == 5);
  Outcome d = send(model, s.frame(text(copies), 55));
  EXPECT(d.dropped && d.reason == Reason::kTcp);

  test_name = "mw_tro's own fail-closed drop saves no drop sequence";
  Model gap(config);
  gap.load_rules(set.set);
  send(gap, s.frame(text("01234"), 50));
  EXPECT(send(gap, s.frame(text("later"), 90)).reason == Reason::kFail && !gap.flow(s.key())->drop_valid);
}

void test_header_only_masks() {
  test_name = "header-only drop and block on one packet";
  for (int variant = 0; variant < 3; variant++) {
    Rules rules;
    for (uint32_t id : {20u, 21u}) {
      HeaderRule& h = rules.header(id, 0);
      h.proto = 6;
      h.dport_low = h.dport_high = 2000;
    }
    uint8_t alert = variant == 2 ? kActionAlert : 0;
    rules.rule(120, kVerdictDrop | alert, {}, 20);
    rules.rule(121, kVerdictBlock, {}, variant == 1 ? 20 : 21);
    Model model;
    model.load_rules(rules.set);
    Sender s;
    s.dport = 2000;
    Outcome a = send(model, s.frame(text(filler(20, 'a')), 0));
    EXPECT(a.header_only_actions == (kVerdictDrop | kVerdictBlock | alert));
    EXPECT(a.dropped && a.reason == Reason::kRule && (a.actions & kVerdictMask) == kVerdictBlock);
    EXPECT(model.flow(s.key())->blocked && model.flow(s.key())->drop_valid);
    EXPECT(a.has_alert == (variant == 2) && (!a.has_alert || (a.alert.action == 0x6 && a.alert.rule == 20)));
    Outcome b = send(model, s.frame(text(filler(20, 'b')), 20));
    EXPECT(b.dropped && b.reason == Reason::kBlocked && !b.has_alert);
  }
}

void test_lost_context() {
  test_name = "a first segment without flow state";
  Rules rules;
  rules.header(0, 1);
  rules.content(1, "abcd");
  rules.rule(1, kVerdictPass | kActionAlert, {1});
  Sender s;
  for (bool closed : {false, true}) {
    Config config;
    config.pending_chains = true;
    config.fail_closed_groups = closed ? 2 : 0;
    Model model(config);
    model.load_rules(rules.set);
    std::vector<uint8_t> first = s.frame(text("xyabcd"), 700);
    Outcome a = model.packet_without_context(first.data(), first.size());
    EXPECT(!model.flow(s.key()) && model.counters()[evt::kFlwNew] == 0);
    EXPECT(a.dropped == closed && a.discontinuity == !closed && a.scanned == !closed);
    EXPECT(closed || (a.stream_start == 0 && a.new_bytes == 6 && has_match(a, 1, 2) && a.alert.stream_offset == 0));
    EXPECT(model.counters()[closed ? evt::kTroFailClosed : evt::kTroFailOpen] == 1);
    Outcome b = send(model, s.frame(text("..abcd"), 706));
    EXPECT(!b.dropped && b.scanned && b.stream_start == 0 && !b.discontinuity && has_match(b, 1, 2));
  }
}

void test_frames() {
  test_name = "bad frames";
  Model model;
  model.load_rules(Rules().set);
  Sender s;
  auto good = s.frame(text("x"), 0);
  Outcome runt = model.packet(good.data(), 59);
  EXPECT(runt.dropped && runt.reason == Reason::kFrame);
  Outcome mac = model.packet(good.data(), good.size(), true);
  EXPECT(mac.dropped && mac.reason == Reason::kFrame);
  auto big = s.frame(text(std::string(9216 - 54 + 1, 'b')), 0);
  EXPECT(big.size() == 9217);
  Outcome oversize = send(model, big);
  EXPECT(oversize.dropped && oversize.reason == Reason::kFrame);
  auto truncated = s.frame(text(filler(100)), 0);
  truncated.resize(120);
  Outcome cut = send(model, truncated);
  EXPECT(cut.dropped && cut.reason == Reason::kFrame);
  // the first bad frame inserts the flow, with no other state
  const Flow* inserted = model.flow(s.key());
  EXPECT(inserted != nullptr && !inserted->listed && inserted->runs.empty() && inserted->set.empty());
  const auto& c = model.counters();
  EXPECT(c[evt::kFlwNew] == 1);
  EXPECT(c[evt::kPrsRunt] == 1 && c[evt::kPrsMacErr] == 1 && c[evt::kPrsOversize] == 1 && c[evt::kPrsTrunc] == 1);
  EXPECT(c[evt::kVdtDropFrame] == 4);
  auto largest = s.frame(text(std::string(9216 - 54, 'b')), 0);
  EXPECT(!send(model, largest).dropped);

  test_name = "parse errors";
  for (bool drop : {false, true}) {
    Config config;
    config.parse_error_drop = drop;
    Model parse(config);
    parse.load_rules(Rules().set);
    Sender bad;
    bad.ihl = 4;
    Outcome p = send(parse, bad.frame(text("abc"), 0));
    EXPECT(p.dropped == drop && !p.has_flow);
    EXPECT(parse.counters()[evt::kPrsParseErr] == 1);
    Sender tagged;
    tagged.vlans = 2;
    EXPECT(send(parse, tagged.frame(text("abc"), 0)).has_flow);
    tagged.vlans = 3;
    Outcome three = send(parse, tagged.frame(text("abc"), 0));
    EXPECT(!three.has_flow && three.dropped == drop);
  }

  test_name = "headers past byte 256";
  Sender options;
  options.ihl = 15;
  options.vlans = 2;
  auto frame = options.frame(text("abc"), 7);
  EXPECT(frame.size() == 22 + 60 + 20 + 3);
  Parsed fits = parse_frame(frame.data(), frame.size(), Config());
  EXPECT(fits.status == ParseStatus::kOk && fits.payload_offset == 102);
  Config narrow;
  narrow.max_header_bytes = 101;
  Parsed longer = parse_frame(frame.data(), frame.size(), narrow);
  EXPECT(longer.status == ParseStatus::kHeaderTooLong && longer.key.sport == 0 && longer.tcp_flags == 0);
  EXPECT(longer.ip_version == 4 && longer.key.proto == 6);
  narrow.max_header_bytes = 102;
  EXPECT(parse_frame(frame.data(), frame.size(), narrow).status == ParseStatus::kOk);
}

void test_headers() {
  test_name = "header list of 16";
  Rules rules;
  for (uint32_t id = 1; id <= 17; id++) rules.header(id, int(id % 16)).dst_len = 0;
  rules.set.headers.erase(0);
  rules.content(1, "data");
  rules.rule(100, kVerdictPass | kActionAlert, {1}, 16);
  rules.rule(101, kVerdictPass | kActionAlert, {1}, 17);
  Model model;
  model.load_rules(rules.set);
  Sender s;
  Outcome a = send(model, s.frame(text("data"), 0));
  const Flow* flow = model.flow(s.key());
  EXPECT(flow->header_list.size() == 16 && flow->header_list.front() == 1 && flow->header_list.back() == 16);
  EXPECT(flow->group == 1);
  EXPECT(has_rule(a, 100) && !has_rule(a, 101));
  EXPECT(model.counters()[evt::kHclHdrOvf] == 1);

  test_name = "header-only rules";
  Rules only;
  HeaderRule& syn = only.header(7, 0);
  syn.flags = kSyn;
  syn.flags_mask = kSyn | kAck;
  only.rule(50, kVerdictPass | kActionAlert, {}, 7);
  HeaderRule& udp = only.header(9, 0);
  udp.proto = 17;
  only.rule(51, kVerdictDrop, {}, 9);
  Model ho;
  ho.load_rules(only.set);
  Outcome b = send(ho, s.frame({}, 5, kSyn));
  EXPECT(b.has_alert && b.alert.header_only && b.alert.rule == 7 && !b.dropped);
  Outcome c = send(ho, s.frame({}, 5, kSyn | kAck));
  EXPECT(!c.has_alert);
  Sender datagram;
  datagram.proto = 17;
  EXPECT(send(ho, datagram.frame(text("x"))).reason == Reason::kRule);
  EXPECT(ho.counters()[evt::kHclHoMatch] == 2);
}

void test_alert_record() {
  test_name = "alert record";
  Rules rules;
  rules.content(1, "wxyz");
  rules.rule(9, kVerdictPass | kActionAlert | kActionMirror, {1});
  rules.rule(4, kVerdictDrop | kActionAlert, {1});
  rules.rule(2, kVerdictPass, {1});
  Model model;
  model.load_rules(rules.set);
  Sender s;
  send(model, s.frame(text("0123456789"), 0));
  auto frame = s.frame(text("..wxyz"), 10);
  Outcome a = send(model, frame);
  EXPECT(a.has_alert && a.alert.rule == 4 && a.dropped && a.mirror());
  auto bytes = a.alert.encode();
  const uint8_t expected_head[16] = {0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0xFF, 0xFF, 0xC0, 0xA8, 0, 1};
  EXPECT(std::memcmp(bytes.data(), expected_head, 16) == 0);
  EXPECT(bytes[28] == 0x0A && bytes[31] == 1);
  EXPECT(bytes[32] == 0x40 && bytes[33] == 0x9C && bytes[34] == 80 && bytes[35] == 0);
  EXPECT(bytes[36] == 6 && bytes[37] == 0);
  EXPECT(bytes[38] == 60 && bytes[39] == 0);
  EXPECT(bytes[40] == 4 && bytes[41] == 0 && bytes[44] == (kVerdictDrop | kActionAlert | kActionMirror));
  EXPECT(bytes[48] == 10 && bytes[49] == 0);
  EXPECT(model.counters()[evt::kVdtAlert] == 1 && model.counters()[evt::kVdtMirror] == 1);
}

void test_udp() {
  test_name = "UDP datagrams alone";
  Rules rules;
  rules.content(1, "left");
  rules.content(2, "right");
  rules.content(3, "splitword");
  rules.rule(1, kVerdictPass | kActionAlert, {1, 2});
  Model model;
  model.load_rules(rules.set);
  Sender s;
  s.proto = 17;
  Outcome a = send(model, s.frame(text("left ... split")));
  Outcome b = send(model, s.frame(text("word right")));
  EXPECT(has_match(a, 1, 0) && has_match(b, 2, 5) && b.stream_start == 0);
  EXPECT(!has_rule(b, 1) && a.matches.size() == 1 && b.matches.size() == 1);
  Outcome c = send(model, s.frame(text("right left")));
  EXPECT(has_rule(c, 1) && c.has_alert);
}

void test_modifiers() {
  test_name = "every occurrence of a positional content";
  Rules rules;
  rules.content(1, "aXbY");
  rules.content(2, "cZdW");
  Rule& early = rules.rule(1, kVerdictPass | kActionAlert, {1});
  early.contents[0].offset = 0;
  early.contents[0].depth = 20;
  Rule& near = rules.rule(2, kVerdictPass | kActionAlert, {1, 2});
  near.contents[1].distance = 0;
  near.contents[1].within = 10;
  Config config;
  config.apply_modifiers = true;
  Model model(config);
  model.load_rules(rules.set);
  Sender s;
  Outcome a = send(model, s.frame(text("aXbY" + filler(496) + "aXbY.." + "cZdW"), 0));
  EXPECT(has_rule(a, 1) && has_rule(a, 2));
  // every occurrence in the set is tried, so the pair from the first segment still matches
  Outcome b = send(model, s.frame(text(filler(30) + "cZdW"), 510));
  EXPECT(has_rule(b, 2) && !has_rule(b, 1));
}

void test_keep_modes() {
  test_name = "keep modes";
  Rules rules;
  for (uint32_t id = 1; id <= 9; id++) rules.content(id, "k" + std::to_string(id) + "__");
  rules.rule(1, kVerdictPass, {1, 2}).contents[1].within = 20;
  Rule& both = rules.rule(2, kVerdictPass, {3, 4});
  both.contents[1].distance = 2;
  both.contents[1].within = 6;
  rules.rule(3, kVerdictPass, {5});
  Rule& deep = rules.rule(4, kVerdictPass, {6});
  deep.contents[0].depth = 100;
  Rule& window = rules.rule(5, kVerdictPass, {7});
  window.contents[0].offset = 10;
  window.contents[0].depth = 100;
  rules.header(1, 0);
  rules.rule(6, kVerdictPass, {8, 9});
  rules.rule(7, kVerdictPass, {8, 9}, 1);
  std::map<uint32_t, KeepMode> modes = keep_modes(rules.set);
  EXPECT(modes.at(1).keep == Keep::kLast && modes.at(2).keep == Keep::kFirst);
  EXPECT(modes.at(3).keep == Keep::kEvery && modes.at(4).keep == Keep::kEvery);
  EXPECT(!modes.count(5));
  EXPECT(modes.at(6).keep == Keep::kFirst && modes.at(6).limit_valid && modes.at(6).limit == 99);
  EXPECT(modes.at(7).keep == Keep::kEvery && modes.at(7).limit_valid && modes.at(7).limit == 109);
  EXPECT(modes.at(1).header_valid && modes.at(1).header == 0 && !modes.at(1).limit_valid);
  EXPECT(modes.at(8).keep == Keep::kFirst && !modes.at(8).header_valid);

  test_name = "keep last over 1,000 occurrences";
  Rules common;
  common.content(1, "rep!");
  common.content(2, "fin!");
  common.content(3, "one!");
  common.rule(1, kVerdictPass | kActionAlert, {1, 2}).contents[1].within = 8;
  common.rule(2, kVerdictPass, {3});
  Config config;
  config.apply_modifiers = true;
  Model model(config);
  model.load_rules(common.set);
  Sender s;
  uint32_t seq = 0;
  for (int n = 0; n < 50; n++) {
    std::string payload = "one!";
    for (int i = 0; i < 20; i++) payload += "..rep!";
    send(model, s.frame(text(payload), seq));
    seq += uint32_t(payload.size());
  }
  const Flow* flow = model.flow(s.key());
  EXPECT(flow->set.size() == 1 && flow->set[0].last == seq - 1);
  Outcome last = send(model, s.frame(text("fin!"), seq));
  EXPECT(has_rule(last, 1) && model.counters()[evt::kRulSetOvf] == 0);
}

void test_wrap() {
  test_name = "stream offsets past 4 GiB";
  Rules rules;
  rules.content(1, "pre!");
  rules.content(2, "post");
  rules.content(3, "off!");
  Rule& pair = rules.rule(1, kVerdictPass | kActionAlert, {1, 2});
  pair.contents[1].distance = 2;
  pair.contents[1].within = 32;
  rules.rule(2, kVerdictPass | kActionAlert, {3}).contents[0].offset = 5;
  Config config;
  config.apply_modifiers = true;
  Model model(config);
  model.load_rules(rules.set);
  Sender s;
  send(model, s.frame({}, 999, kSyn));
  const uint64_t wrap = uint64_t(1) << 32;
  EXPECT(model.move_stream(s.key(), wrap - 40));
  EXPECT(!model.move_stream(s.key(), 0));

  // offset holds before the wrap, also after a pure ACK in the upper half
  Outcome before = send(model, s.frame(text("off!" + filler(13)), 1000));
  send(model, s.frame({}, 1017));
  Outcome again = send(model, s.frame(text("off!"), 1017));
  EXPECT(has_rule(before, 2) && has_rule(again, 2));

  // "pre!" ends at 0xFFFFFFF0 and "post" at 0x00000005 of the next 4 GiB: distance 2 and
  // within 32 hold in serial arithmetic
  Outcome across = send(model, s.frame(text("pre!" + filler(17) + "post" + "off!"), 1021));
  EXPECT(has_match(across, 1, wrap - 19) && has_match(across, 2, wrap + 2));
  EXPECT(has_rule(across, 1) && !has_rule(across, 2));
  EXPECT(model.flow(s.key())->wrapped);
  Outcome after = send(model, s.frame(text("off!"), 1050));
  EXPECT(after.matches.size() == 1 && !has_rule(after, 2));
}

void test_long_flow() {
  const uint64_t wrap = uint64_t(1) << 32;
  Config config;
  config.apply_modifiers = true;

  test_name = "a flow of 2 to 4 GiB compares plain numbers";
  Rules apart;
  apart.content(1, "aaa1");
  apart.content(2, "bbb2");
  apart.content(3, "ccc3");
  apart.content(4, "ddd4");
  apart.rule(1, kVerdictDrop, {1, 2}).contents[1].distance = 0;
  apart.rule(2, kVerdictPass | kActionAlert, {3, 4}).contents[1].distance = 0;
  apart.rule(3, kVerdictPass | kActionAlert, {1, 2}).contents[1].within = 100;
  Model model(config);
  model.load_rules(apart.set);
  Sender s;
  send(model, s.frame({}, 999, kSyn));
  Outcome low = send(model, s.frame(text(filler(100) + "bbb2" + filler(46) + "ccc3" + filler(46)), 1000));
  EXPECT(has_match(low, 2, 100) && has_match(low, 3, 150) && low.rules.empty());
  EXPECT(model.jump_stream(s.key(), 0xA0000000u));
  EXPECT(!model.jump_stream(s.key(), 0x10));
  Outcome high = send(model, s.frame(text(filler(10) + "aaa1" + filler(26) + "ddd4" + filler(10)), 1200));
  EXPECT(has_match(high, 1, 0xA000000Au) && has_match(high, 4, 0xA0000028u));
  EXPECT(!has_rule(high, 1) && has_rule(high, 2) && has_rule(high, 3));
  EXPECT(!model.flow(s.key())->wrapped && model.flow(s.key())->high);

  test_name = "every check of a packet across 2^32 is past 4 GiB";
  Rules cross;
  const std::string long_x = "xray" + std::string("yank") + "-over-the-wrap-line-0123456789ab";
  cross.content(1, long_x);
  cross.content(2, "yank");
  cross.content(3, "zulu");
  cross.rule(1, kVerdictDrop, {1, 2}).contents[0].depth = 200;
  cross.rule(2, kVerdictPass | kActionAlert, {1, 3});
  cross.rule(3, kVerdictPass | kActionAlert, {2}).contents[0].offset = 5;
  cross.rule(4, kVerdictPass | kActionAlert, {2});
  Model crossing(config);
  crossing.load_rules(cross.set);
  Sender c;
  send(crossing, c.frame({}, 999, kSyn));
  EXPECT(crossing.move_stream(c.key(), wrap - 0x80));
  std::string bytes = filler(0x80 - 24) + long_x + filler(0x100);
  Outcome packet = send(crossing, c.frame(text(bytes), 1000));
  EXPECT(has_match(packet, 1, wrap - 24) && has_match(packet, 2, wrap - 20));
  EXPECT(has_rule(packet, 4) && !has_rule(packet, 1) && !has_rule(packet, 3));
  EXPECT(crossing.flow(c.key())->wrapped);
  Outcome later = send(crossing, c.frame(text("zulu"), 1000 + uint32_t(bytes.size())));
  EXPECT(has_rule(later, 2));

  test_name = "keep first below the wrap keeps its first entry";
  Rules first;
  first.content(1, "aaa1");
  first.content(2, "bbb2");
  first.content(3, "ccc3");
  first.rule(1, kVerdictDrop, {1, 2}).contents[0].depth = 100;
  first.rule(2, kVerdictDrop, {1, 3}).contents[1].distance = 5;
  Model kept(config);
  kept.load_rules(first.set);
  Sender k;
  send(kept, k.frame({}, 999, kSyn));
  send(kept, k.frame(text(filler(46) + "aaa1" + filler(10)), 1000));
  EXPECT(kept.jump_stream(k.key(), 0x60000000u));
  send(kept, k.frame(text("aaa1" + filler(12)), 1060));
  const Flow* flow = kept.flow(k.key());
  EXPECT(flow->set.size() == 1 && flow->set[0].last == 49);
  EXPECT(kept.jump_stream(k.key(), 0x60001000u));
  Outcome deep = send(kept, k.frame(text("bbb2"), 1076));
  EXPECT(has_rule(deep, 1));
}

}  // namespace

// held segments, re-injection, hold timeout and aging (flow.cc)
void test_held() {
  Rules rules;
  rules.content(1, "abcd");
  rules.rule(1, kVerdictPass | kActionAlert, {1});
  Config config;
  config.hold_segments = true;
  Sender s;

  test_name = "held segments re-injected in sequence order";
  Model m(config);
  m.load_rules(rules.set);
  send(m, s.frame(text(filler(10)), 0));
  Outcome a = send(m, s.frame(text("..abcd...."), 20));
  Outcome b = send(m, s.frame(text(filler(10)), 30));
  EXPECT(a.held && b.held && m.held() == 2 && m.released().empty());
  Outcome c = send(m, s.frame(text(filler(10)), 10));
  EXPECT(!c.held && c.scanned && c.stream_start == 10);
  std::vector<Outcome> r = m.released();
  EXPECT(r.size() == 2 && r[0].packet == 1 && r[1].packet == 2 && r[0].reinjected);
  EXPECT(r.size() == 2 && r[0].stream_start == 20 && has_match(r[0], 1, 22) && r[0].has_alert);
  EXPECT(r.size() == 2 && r[1].stream_start == 30 && !r[1].discontinuity && m.held() == 0);

  test_name = "a copy inside a held segment is dropped, the held copy is scanned";
  Model twice(config);
  twice.load_rules(rules.set);
  send(twice, s.frame(text(filler(10)), 0));
  send(twice, s.frame(text("..abcd...."), 20));
  Outcome copy = send(twice, s.frame(text(filler(10)), 20));
  EXPECT(!copy.held && !copy.scanned && copy.dropped && copy.held_copy && copy.reason == Reason::kTcp);
  EXPECT(twice.counters()[evt::kTroRetrans] == 1 && twice.counters()[evt::kTroHeldCopy] == 1);
  EXPECT(twice.counters()[evt::kVdtDropTcp] == 1 && twice.flow(s.key())->next == 10 && twice.held() == 1);
  send(twice, s.frame(text(filler(10)), 10));
  r = twice.released();
  EXPECT(r.size() == 1 && r[0].packet == 1 && has_match(r[0], 1, 22));

  test_name = "a segment at next that runs into a held segment is a tail hold";
  Model cut(config);
  cut.load_rules(rules.set);
  send(cut, s.frame(text(filler(10)), 0));
  send(cut, s.frame(text("..abcd...."), 20));
  Outcome closer = send(cut, s.frame(text(filler(15, 'x')), 10));
  EXPECT(closer.held && closer.split && closer.scanned && closer.stream_start == 10 && closer.new_bytes == 10);
  r = cut.released();
  EXPECT(r.size() == 2 && r[0].stream_start == 20 && r[0].new_bytes == 10 && has_match(r[0], 1, 22));
  EXPECT(r.size() == 2 && r[1].packet == 2 && r[1].copy && !r[1].scanned && !r[1].dropped && cut.held() == 0);

  test_name = "fifth held segment, fail open";
  Model open(config);
  open.load_rules(rules.set);
  send(open, s.frame(text(filler(10)), 0));
  for (uint32_t k = 0; k < 4; k++) EXPECT(send(open, s.frame(text(filler(10)), 20 + 10 * k)).held);
  Outcome fifth = send(open, s.frame(text("abcd"), 60));
  EXPECT(!fifth.held && fifth.discontinuity && fifth.stream_start == 60 && has_match(fifth, 1, 60));
  r = open.released();
  EXPECT(r.size() == 4 && !r[0].scanned && !r[0].dropped && r[0].packet == 1 && r[3].packet == 4);
  EXPECT(open.held() == 0);

  test_name = "fifth held segment, fail closed";
  Config closed_config = config;
  closed_config.fail_closed_groups = 1;
  Model closed(closed_config);
  closed.load_rules(rules.set);
  send(closed, s.frame(text(filler(10)), 0));
  for (uint32_t k = 0; k < 4; k++) send(closed, s.frame(text(filler(10)), 20 + 10 * k));
  fifth = send(closed, s.frame(text("abcd"), 60));
  EXPECT(fifth.dropped && fifth.reason == Reason::kFail && closed.held() == 4);
  send(closed, s.frame(text(filler(10)), 10));
  r = closed.released();
  EXPECT(r.size() == 4 && r[0].stream_start == 20 && r[3].stream_start == 50 && !r[3].dropped);
  Outcome again = send(closed, s.frame(text("abcd"), 60));
  EXPECT(again.scanned && again.stream_start == 60 && !again.discontinuity && has_rule(again, 1));

  test_name = "hold timeout, fail open and fail closed";
  for (uint16_t group_closed : {0, 1}) {
    Config timed = config;
    timed.hold_timeout = 5;
    timed.fail_closed_groups = group_closed;
    Model t(timed);
    t.load_rules(rules.set);
    t.advance(100);
    send(t, s.frame(text(filler(10)), 0));
    EXPECT(send(t, s.frame(text("abcd"), 20)).held);
    t.advance(104);
    EXPECT(t.released().empty() && t.held() == 1);
    t.advance(105);
    r = t.released();
    EXPECT(r.size() == 1 && t.held() == 0);
    if (group_closed) {
      EXPECT(r.size() == 1 && r[0].dropped && r[0].reason == Reason::kFail);
    } else {
      EXPECT(r.size() == 1 && r[0].discontinuity && r[0].stream_start == 20 && has_match(r[0], 1, 20));
    }
  }

  test_name = "hold timeout with the nearest held segment at next";
  for (uint16_t group_closed : {0, 1}) {
    Config timed = config;
    timed.hold_timeout = 5;
    timed.fail_closed_groups = group_closed;
    Model t(timed);
    t.load_rules(rules.set);
    t.advance(100);
    send(t, s.frame(text(filler(10)), 0));
    send(t, s.frame(text(filler(10)), 20));
    send(t, s.frame(text(filler(10)), 30));
    send(t, s.frame(text(filler(10)), 50));
    t.drains_taken(true);
    send(t, s.frame(text(filler(10)), 10));
    t.drains_taken(false);
    EXPECT(t.held() == 3 && t.released().empty());
    t.advance(105);
    r = t.released();
    if (group_closed) {
      // the fail mode: 20 and 30 reach next in turn, 50 lies beyond a gap
      EXPECT(r.size() == 3 && !r[0].dropped && !r[1].dropped && r[2].dropped && t.held() == 0);
      EXPECT(t.hold_timeouts() == 1 && t.held_drops() == 1);
    } else {
      // a plain drain: 20 and 30 in order, 50 held again with a fresh timeout
      EXPECT(r.size() == 2 && r[0].stream_start == 20 && !r[0].discontinuity && r[1].stream_start == 30);
      EXPECT(t.held() == 1 && t.hold_timeouts() == 0 && t.held_drops() == 0);
      t.advance(109);
      EXPECT(t.released().empty() && t.held() == 1);
      t.advance(110);
      r = t.released();
      EXPECT(r.size() == 1 && r[0].discontinuity && r[0].stream_start == 50 && t.hold_timeouts() == 1);
    }
  }

  test_name = "first copy of each stream byte";
  Config tracked = config;
  tracked.track_first_copy = true;
  Model first(tracked);
  first.load_rules(rules.set);
  send(first, s.frame(text("0123456789"), 0));
  send(first, s.frame(text("ABCDEFGHIJ"), 20));
  send(first, s.frame(text("abcdefghijklmnopqrst"), 10));
  const std::map<uint64_t, FirstByte>* bytes = first.first_copy(s.key());
  EXPECT(bytes && bytes->size() == 30 && bytes->at(0).value == '0' && bytes->at(10).value == 'a');
  EXPECT(bytes && bytes->at(20).value == 'A' && bytes->at(20).packet == 1 && bytes->at(29).packet == 1);

  test_name = "idle and close timeouts";
  Config aging = config;
  aging.idle_timeout = 10;
  aging.close_timeout = 3;
  Model g(aging);
  g.load_rules(rules.set);
  Sender fin = s;
  fin.sport = 40001;
  g.advance(0);
  send(g, s.frame(text(filler(10)), 1000));
  send(g, fin.frame(text(filler(10)), 5000, kAck | kFin));
  g.advance(2);
  EXPECT(g.flow(fin.key()) != nullptr);
  g.advance(9);
  EXPECT(g.flow(fin.key()) == nullptr);
  EXPECT(send(g, s.frame(text(filler(10)), 1010)).stream_start == 10);
  g.advance(18);
  EXPECT(g.flow(s.key()) != nullptr);
  g.advance(19);
  EXPECT(g.flow(s.key()) == nullptr);
  Outcome back = send(g, s.frame(text("..abcd"), 1020));
  EXPECT(back.stream_start == 0 && has_match(back, 1, 2) && g.counters()[evt::kFlwNew] == 3);
}

// held entries keep their bytes against later copies (flow.cc)
void test_held_first_copy() {
  Rules rules;
  rules.content(1, "abcd");
  rules.rule(1, kVerdictPass | kActionAlert, {1});
  Config config;
  config.hold_segments = true;
  Config closed_config = config;
  closed_config.fail_closed_groups = 1;
  Sender s;
  std::vector<Outcome> r;

  test_name = "a copy over a held entry and the bytes after it is split";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(filler(60)), 0));
    EXPECT(send(m, s.frame(text("..abcd" + filler(44)), 110)).held);
    Outcome over = send(m, s.frame(text(filler(150)), 60));
    EXPECT(over.held && over.split && over.scanned && over.stream_start == 60 && over.new_bytes == 50);
    EXPECT(!over.dropped && !over.discontinuity);
    std::vector<Outcome> passes = m.split_passes();
    EXPECT(passes.size() == 1 && passes[0].packet == 2 && passes[0].new_bytes == 50);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].packet == 1 && r[0].stream_start == 110 && has_match(r[0], 1, 112));
    EXPECT(r.size() == 2 && r[1].packet == 2 && r[1].reinjected && !r[1].split && !r[1].dropped);
    EXPECT(r.size() == 2 && r[1].stream_start == 160 && r[1].new_bytes == 50 && !r[1].discontinuity);
    EXPECT(m.held() == 0 && m.flow(s.key())->next == 210 && m.split_passes().empty());
    EXPECT(m.counters()[evt::kTroAnomaly] == 2 && m.counters()[evt::kTroInOrder] == 2);
    EXPECT(m.counters()[evt::kTroFailOpen] == 0 && m.counters()[evt::kTroFailClosed] == 0);
    EXPECT(m.holds_made() == 2 && m.reinjections() == 2);
    EXPECT(m.counters()[evt::kPrsFrame] == 3 && m.counters()[evt::kVdtPass] == 3);
  }

  test_name = "a copy that ends inside held bytes is scanned up to them and comes back last";
  Model stop(config);
  stop.load_rules(rules.set);
  send(stop, s.frame(text(filler(10)), 0));
  send(stop, s.frame(text("..abcd...."), 20));
  send(stop, s.frame(text(filler(10)), 30));
  Outcome closer = send(stop, s.frame(text(filler(25)), 10));
  EXPECT(closer.held && closer.split && closer.scanned && closer.stream_start == 10 && closer.new_bytes == 10);
  r = stop.released();
  EXPECT(r.size() == 3 && r[0].stream_start == 20 && has_match(r[0], 1, 22) && r[1].stream_start == 30);
  EXPECT(r.size() == 3 && r[2].packet == 3 && r[2].copy && !r[2].scanned && !r[2].dropped);

  test_name = "a hold with an entry starting inside it, and one starting inside an entry";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(filler(100)), 0));
    EXPECT(send(m, s.frame(text(filler(5) + "abcd" + filler(91)), 400)).held);
    Outcome across = send(m, s.frame(text(filler(200)), 250));
    EXPECT(!across.held);
    if (closed) {
      EXPECT(across.dropped && m.held() == 1);
    } else {
      // the scan runs through the held entry to the segment end, and the entry's own bytes from there
      EXPECT(across.discontinuity && across.stream_start == 250 && across.new_bytes == 200);
      r = m.released();
      EXPECT(r.size() == 1 && r[0].stream_start == 450 && r[0].new_bytes == 50 && !has_match(r[0], 1, 405));
      EXPECT(m.held() == 0 && m.flow(s.key())->next == 500);
    }
  }
  Model cut(config);
  cut.load_rules(rules.set);
  send(cut, s.frame(text(filler(100)), 0));
  send(cut, s.frame(text(filler(100)), 400));
  EXPECT(send(cut, s.frame(text(filler(50) + "abcd" + filler(46)), 450)).held);
  send(cut, s.frame(text(filler(300)), 100));
  r = cut.released();
  EXPECT(r.size() == 2 && r[0].stream_start == 400 && r[1].stream_start == 500 && r[1].new_bytes == 50);
  EXPECT(r.size() == 2 && has_match(r[1], 1, 500) && cut.held() == 0);

  test_name = "a fail-open fifth segment over held entries";
  Model fifth(config);
  fifth.load_rules(rules.set);
  send(fifth, s.frame(text(filler(100)), 0));
  for (uint32_t at : {200u, 1000u, 1100u, 1200u}) send(fifth, s.frame(text(filler(100)), at));
  Outcome inside = send(fifth, s.frame(text(filler(100)), 250));
  EXPECT(inside.discontinuity && inside.stream_start == 300 && inside.new_bytes == 50);
  r = fifth.released();
  EXPECT(r.size() == 1 && !r[0].scanned && fifth.held() == 3 && fifth.flow(s.key())->next == 350);

  test_name = "a gap dropped while held bytes at next wait for a drain entry";
  Model wait(config);
  wait.load_rules(rules.set);
  send(wait, s.frame(text(filler(100)), 0));
  send(wait, s.frame(text(filler(100)), 200));
  wait.drains_taken(true);
  EXPECT(send(wait, s.frame(text(filler(100)), 100)).scanned);
  for (uint32_t at : {300u, 400u, 500u}) EXPECT(send(wait, s.frame(text(filler(100)), at)).held);
  Outcome dropped = send(wait, s.frame(text("abcd" + filler(96)), 600));
  EXPECT(dropped.dropped && dropped.reason == Reason::kFail && wait.held() == 4 && wait.released().empty());
  EXPECT(wait.counters()[evt::kTroFailOpen] == 0 && wait.counters()[evt::kTroFailClosed] == 0);
  wait.drains_taken(false);
  dropped = send(wait, s.frame(text("abcd" + filler(96)), 600));
  EXPECT(dropped.dropped && wait.held() == 0);
  r = wait.released();
  EXPECT(r.size() == 4 && r[0].stream_start == 200 && r[3].stream_start == 500 && !r[3].discontinuity);
  Outcome resent = send(wait, s.frame(text("abcd" + filler(96)), 600));
  EXPECT(resent.scanned && resent.stream_start == 600 && !resent.discontinuity && has_match(resent, 1, 600));
}

// split resend: a segment over a held entry with new bytes after it (flow.cc)
void test_split_resend() {
  Rules rules;
  rules.content(1, "X-marker-one", 8);
  rules.content(2, "Z-marker-two", 8);
  rules.content(3, "W-held-copy!", 8);
  rules.content(4, "V-resend-cpy", 8);
  rules.content(5, "Y-between-12", 8);
  for (uint32_t c = 1; c <= 5; c++) rules.rule(c, kVerdictPass | kActionAlert, {c});
  Config config;
  config.hold_segments = true;
  Config closed_config = config;
  closed_config.fail_closed_groups = 1;
  Sender s;
  std::vector<Outcome> r, passes;
  auto with = [](std::string base, size_t at, const std::string& string) { return base.replace(at, string.size(), string); };

  test_name = "split resend: X and Z reported, the held copy wins";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(filler(20)), 0));
    EXPECT(send(m, s.frame(text(with(filler(50), 10, "W-held-copy!")), 70)).held);
    std::string resend = with(with(with(filler(150), 10, "X-marker-one"), 60, "V-resend-cpy"), 110, "Z-marker-two");
    Outcome first = send(m, s.frame(text(resend), 20));
    EXPECT(first.held && first.split && first.stream_start == 20 && first.new_bytes == 50);
    EXPECT(has_match(first, 1, 30) && first.has_alert && first.alert.rule == 1 && first.alert.stream_offset == 20);
    passes = m.split_passes();
    EXPECT(passes.size() == 1 && passes[0].has_alert && passes[0].alert.rule == 1);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].packet == 1 && has_match(r[0], 3, 80) && r[0].has_alert && !r[0].dropped);
    EXPECT(r.size() == 2 && r[1].packet == 2 && r[1].stream_start == 120 && r[1].new_bytes == 50);
    EXPECT(r.size() == 2 && has_match(r[1], 2, 130) && r[1].matches.size() == 1 && r[1].alert.rule == 2);
    EXPECT(r.size() == 2 && !r[1].dropped && !r[1].discontinuity);
    const Flow* f = m.flow(s.key());
    EXPECT(f && f->next == 170 && f->anomaly && f->matches.size() == 3);
    // the sender's next copies are wholly before next
    Outcome copy = send(m, s.frame(text(resend), 20));
    EXPECT(!copy.held && !copy.scanned && !copy.dropped);
    Outcome after = send(m, s.frame(text(filler(100)), 170));
    EXPECT(after.scanned && after.stream_start == 170 && !after.dropped);
    const auto& k = m.counters();
    EXPECT(k[evt::kVdtAlert] == 3 && k[evt::kVdtPass] == 5 && k[evt::kPrsFrame] == 5);
    EXPECT(k[evt::kTroAnomaly] == 2 && k[evt::kTroRetrans] == 1 && k[evt::kTroOoo] == 1);
    EXPECT(k[evt::kTroFailOpen] == 0 && k[evt::kTroFailClosed] == 0 && m.holds_made() == 2 && m.held() == 0);
  }

  test_name = "split resend across two held runs";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(filler(100)), 0));
    EXPECT(send(m, s.frame(text(filler(50)), 150)).held);
    EXPECT(send(m, s.frame(text(filler(50)), 250)).held);
    std::string resend =
        with(with(with(filler(250), 10, "X-marker-one"), 110, "Y-between-12"), 210, "Z-marker-two");
    Outcome first = send(m, s.frame(text(resend), 100));
    EXPECT(first.split && first.stream_start == 100 && first.new_bytes == 50 && has_match(first, 1, 110));
    passes = m.split_passes();
    EXPECT(passes.size() == 2 && passes[1].reinjected && passes[1].stream_start == 200 && passes[1].new_bytes == 50);
    EXPECT(passes.size() == 2 && has_match(passes[1], 5, 210) && passes[1].has_alert);
    r = m.released();
    EXPECT(r.size() == 3 && r[0].packet == 1 && r[0].stream_start == 150);
    EXPECT(r.size() == 3 && r[1].packet == 2 && r[1].stream_start == 250);
    EXPECT(r.size() == 3 && r[2].packet == 3 && r[2].stream_start == 300 && has_match(r[2], 2, 310));
    EXPECT(m.held() == 0 && m.flow(s.key())->next == 350);
    // holds: 150, 250, pass 1, 250 again and pass 2, all re-injected
    EXPECT(m.holds_made() == 5 && m.reinjections() == 5);
    EXPECT(m.counters()[evt::kTroAnomaly] == 3 && m.counters()[evt::kVdtAlert] == 3);
    EXPECT(m.counters()[evt::kPrsFrame] == 4 && m.counters()[evt::kVdtPass] == 4);
  }

  test_name = "split resend that stops at a held run";
  Model run(config);
  run.load_rules(rules.set);
  send(run, s.frame(text(filler(100)), 0));
  send(run, s.frame(text(filler(50)), 150));
  send(run, s.frame(text(filler(100)), 300));
  Outcome first = send(run, s.frame(text(filler(250)), 100));
  EXPECT(first.split && first.stream_start == 100 && first.new_bytes == 50);
  // 150 in order and 300 held again, the copy is a tail hold up to the run, then 300 and the copy again
  passes = run.split_passes();
  EXPECT(passes.size() == 2 && passes[1].copy && passes[1].stream_start == 200 && passes[1].new_bytes == 100);
  r = run.released();
  EXPECT(r.size() == 3 && r[0].packet == 1 && r[1].packet == 2 && r[1].stream_start == 300 && r[1].new_bytes == 100);
  EXPECT(r.size() == 3 && r[2].packet == 3 && r[2].copy && !r[2].scanned && !r[2].dropped);
  EXPECT(run.held() == 0 && run.flow(s.key())->next == 400 && run.holds_made() == 5);

  test_name = "split resend with every drain entry taken waits";
  Model taken(config);
  taken.load_rules(rules.set);
  send(taken, s.frame(text(filler(100)), 0));
  send(taken, s.frame(text(filler(50)), 150));
  send(taken, s.frame(text(filler(100)), 300));
  taken.drains_taken(true);
  first = send(taken, s.frame(text(filler(250)), 100));
  EXPECT(!first.held && !first.split && !first.scanned && first.dropped && first.reason == Reason::kFail);
  EXPECT(taken.released().empty() && taken.held() == 2 && taken.flow(s.key())->next == 100);
  EXPECT(taken.counters()[evt::kTroAnomaly] == 1 && taken.counters()[evt::kTroFailOpen] == 0);
  taken.drains_taken(false);
  first = send(taken, s.frame(text(filler(250)), 100));
  EXPECT(first.split && first.stream_start == 100 && first.new_bytes == 50);
  r = taken.released();
  EXPECT(r.size() == 3 && r[0].packet == 1 && r[1].packet == 2 && r[2].packet == 4 && r[2].copy && !r[2].scanned);

  test_name = "split resend with the nearest entry at next is a plain hold once its drain can start";
  Model at_next(config);
  at_next.load_rules(rules.set);
  send(at_next, s.frame(text(filler(100)), 0));
  send(at_next, s.frame(text(filler(50)), 150));
  at_next.drains_taken(true);
  send(at_next, s.frame(text(filler(50)), 100));
  first = send(at_next, s.frame(text("X-marker-one" + filler(138)), 100));
  EXPECT(!first.held && first.dropped && first.reason == Reason::kFail && !first.scanned && at_next.held() == 1);
  EXPECT(at_next.counters()[evt::kTroAnomaly] == 1 && at_next.counters()[evt::kTroFailOpen] == 0);
  at_next.drains_taken(false);
  first = send(at_next, s.frame(text("X-marker-one" + filler(138)), 100));
  EXPECT(first.held && first.split && !first.scanned && !first.has_alert);
  r = at_next.released();
  EXPECT(r.size() == 2 && r[0].packet == 1 && r[1].packet == 4 && r[1].stream_start == 200 && r[1].new_bytes == 50);
  EXPECT(r.size() == 2 && !r[1].copy && !r[1].dropped && at_next.held() == 0 && at_next.counters()[evt::kVdtAlert] == 0);

  test_name = "split resend over an entry at next without a free entry waits";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(filler(100)), 0));
    send(m, s.frame(text(filler(50)), 150));
    m.drains_taken(true);
    send(m, s.frame(text(filler(50)), 100));
    for (uint32_t at : {300u, 400u, 500u}) EXPECT(send(m, s.frame(text(filler(50)), at)).held);
    Outcome over = send(m, s.frame(text(filler(150)), 100));
    EXPECT(!over.held && over.dropped && over.reason == Reason::kFail && !over.scanned && m.held() == 4);
    EXPECT(m.counters()[evt::kTroFailOpen] == 0 && m.counters()[evt::kTroFailClosed] == 0);
    EXPECT(m.counters()[evt::kTroAnomaly] == 1 && m.split_passes().empty());
    // its resend once a drain entry is free starts the drain, and the next one is scanned after the held bytes
    m.drains_taken(false);
    over = send(m, s.frame(text(filler(150)), 100));
    EXPECT(over.dropped && m.held() == 3);
    r = m.released();
    EXPECT(r.size() == 1 && r[0].stream_start == 150 && m.flow(s.key())->next == 200);
    over = send(m, s.frame(text(filler(150)), 100));
    EXPECT(over.scanned && over.stream_start == 200 && over.new_bytes == 50 && !over.dropped);
  }

  test_name = "split resend: a header-only alert is made once, at the last pass";
  Rules header = rules;
  header.rule(9, kVerdictPass | kActionAlert, {});
  Model once(config);
  once.load_rules(header.set);
  send(once, s.frame(text(filler(20)), 0));
  send(once, s.frame(text(filler(50)), 70));
  Outcome pass = send(once, s.frame(text(filler(150)), 20));
  EXPECT(pass.split && !pass.has_alert && pass.header_only.empty());
  r = once.released();
  EXPECT(r.size() == 2 && r[1].has_alert && r[1].alert.header_only && once.counters()[evt::kVdtAlert] == 3);

  test_name = "split resend without a free entry: the frame wins";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(filler(20)), 0));
    for (uint32_t at : {70u, 300u, 400u, 500u}) EXPECT(send(m, s.frame(text(filler(50)), at)).held);
    Outcome over = send(m, s.frame(text("X-marker-one" + filler(138)), 20));
    EXPECT(!over.held && !over.split && m.split_passes().empty() && !over.dropped);
    EXPECT(!over.discontinuity && over.stream_start == 20 && over.new_bytes == 150 && has_match(over, 1, 20));
    EXPECT(m.counters()[evt::kTroAnomaly] == 1 && m.counters()[evt::kTroInOrder] == 1);
    EXPECT(m.counters()[evt::kTroFailOpen] == 0 && m.counters()[evt::kTroFailClosed] == 0);
    // 70 comes back behind next and passes, the others are held again
    r = m.released();
    EXPECT(r.size() == 1 && r[0].packet == 1 && !r[0].scanned && !r[0].dropped && !r[0].held_copy);
    EXPECT(m.held() == 3 && m.flow(s.key())->next == 170);
  }

  test_name = "split resend: a block or a drop at pass 1 decides the copy";
  Rules strict = rules;
  strict.rule(1, kVerdictBlock | kActionAlert, {1});
  strict.rule(5, kVerdictDrop, {5});
  for (uint32_t string : {1u, 5u}) {
    Model m(config);
    m.load_rules(strict.set);
    send(m, s.frame(text(filler(20)), 0));
    send(m, s.frame(text(filler(50)), 70));
    std::string resend = with(filler(150), 10, string == 1 ? "X-marker-one" : "Y-between-12");
    Outcome over = send(m, s.frame(text(resend), 20));
    EXPECT(over.split && !over.dropped && over.has_alert == (string == 1));
    r = m.released();
    EXPECT(r.size() == 2 && r[1].packet == 2 && r[1].dropped);
    if (string == 1) {
      // the held copy comes back into a blocked flow
      EXPECT(r.size() == 2 && r[0].dropped && r[0].reason == Reason::kBlocked && r[1].reason == Reason::kBlocked);
      EXPECT(m.counters()[evt::kVdtDropBlocked] == 2 && m.counters()[evt::kVdtAlert] == 1);
    } else {
      // the carried rule drop ranks ahead of the drop sequence that pass 1 saved
      EXPECT(r.size() == 2 && !r[0].dropped && r[1].reason == Reason::kRule);
      EXPECT(m.counters()[evt::kVdtDropTcp] == 0 && m.counters()[evt::kVdtDropRule] == 1);
    }
  }
}

// copies of held bytes, tail holds and the verdict carry of kept frames (flow.cc, model.cc)
void test_held_copies() {
  const std::string drop_string = "dropthisdata", mirror_string = "mirrorstring";
  Rules rules;
  rules.set.headers.erase(0);
  HeaderRule& port = rules.header(2, 2);
  port.proto = 6;
  port.dport_low = port.dport_high = 1002;
  rules.content(1, mirror_string, 8);
  rules.content(2, drop_string, 8);
  rules.rule(1, kVerdictPass | kActionAlert | kActionMirror, {1}, 2);
  rules.rule(2, kVerdictDrop | kActionAlert, {2}, 2);
  Config config;
  config.hold_segments = true;
  Config closed_config = config;
  closed_config.fail_closed_groups = 1 << 2;
  Sender s;
  s.dport = 1002;
  std::vector<Outcome> r, passes;
  auto digits = [](size_t n) {
    std::string text;
    for (size_t i = 0; i < n; i++) text += char('0' + i % 10);
    return text;
  };
  auto with = [](std::string base, size_t at, const std::string& string) { return base.replace(at, string.size(), string); };
  // N is sequence number 1000, stream offset 20
  const std::string held_bytes = with(digits(60), 10, drop_string);

  test_name = "a copy of a held segment beyond next is dropped";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    EXPECT(send(m, s.frame(text(held_bytes), 1030)).held);
    Outcome copy = send(m, s.frame(text(held_bytes), 1030));
    EXPECT(!copy.held && copy.dropped && copy.held_copy && copy.reason == Reason::kTcp && !copy.scanned);
    EXPECT(!copy.has_alert && !copy.mirror() && copy.matches.empty() && m.released().empty());
    EXPECT(m.flow(s.key())->next == 20 && !m.flow(s.key())->drop_valid && m.held() == 1);
    const auto& k = m.counters();
    EXPECT(k[evt::kTroHeldCopy] == 1 && k[evt::kTroRetrans] == 1 && k[evt::kVdtDropTcp] == 1);
    EXPECT(k[evt::kTroFailOpen] == 0 && k[evt::kTroFailClosed] == 0 && k[evt::kVdtDropFail] == 0);
    Outcome closer = send(m, s.frame(text(digits(30)), 1000));
    EXPECT(closer.scanned && !closer.dropped && closer.stream_start == 20 && closer.new_bytes == 30);
    r = m.released();
    EXPECT(r.size() == 1 && r[0].packet == 1 && r[0].dropped && r[0].reason == Reason::kRule);
    EXPECT(r.size() == 1 && r[0].has_alert && r[0].alert.rule == 2 && has_match(r[0], 2, 60));
    Outcome after = send(m, s.frame(text(digits(40)), 1090));
    EXPECT(after.scanned && !after.dropped && after.stream_start == 110);
    EXPECT(k[evt::kPrsFrame] == 5 && k[evt::kVdtPass] == 3 && k[evt::kVdtDropRule] == 1 && k[evt::kVdtAlert] == 1);
  }

  test_name = "a copy of a held segment at next while its drain waits is dropped and starts the drain later";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(held_bytes), 1030));
    m.drains_taken(true);
    EXPECT(send(m, s.frame(text(digits(30)), 1000)).scanned);
    Outcome copy = send(m, s.frame(text(held_bytes), 1030));
    EXPECT(copy.dropped && copy.held_copy && copy.reason == Reason::kTcp && !copy.scanned && !copy.has_alert);
    EXPECT(m.released().empty() && m.held() == 1 && m.flow(s.key())->next == 50);
    m.drains_taken(false);
    copy = send(m, s.frame(text(held_bytes), 1030));
    EXPECT(copy.dropped && copy.held_copy && m.held() == 0);
    r = m.released();
    EXPECT(r.size() == 1 && r[0].packet == 1 && r[0].reason == Reason::kRule && has_match(r[0], 2, 60));
    EXPECT(m.counters()[evt::kTroHeldCopy] == 2 && m.counters()[evt::kVdtDropTcp] == 2);
    Outcome after = send(m, s.frame(text(digits(40)), 1090));
    EXPECT(after.scanned && !after.dropped && after.stream_start == 110);
  }

  test_name = "a hold whose END finds the waiting entry at next starts the drain";
  {
    Model m(config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(held_bytes), 1030));
    m.drains_taken(true);
    send(m, s.frame(text(digits(30)), 1000));
    m.drains_taken(false);
    Outcome after = send(m, s.frame(text(digits(40)), 1090));
    EXPECT(after.held && m.held() == 0);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].packet == 1 && r[0].reason == Reason::kRule);
    EXPECT(r.size() == 2 && r[1].packet == 3 && r[1].scanned && r[1].stream_start == 110 && !r[1].discontinuity);
  }

  test_name = "a copy beyond next asks for the waiting drain too";
  {
    Model m(config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(held_bytes), 1030));
    EXPECT(send(m, s.frame(text(digits(40)), 1090)).held);
    m.drains_taken(true);
    send(m, s.frame(text(digits(30)), 1000));
    m.drains_taken(false);
    Outcome copy = send(m, s.frame(text(digits(40)), 1090));
    EXPECT(copy.dropped && copy.held_copy && m.held() == 0);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].packet == 1 && r[1].packet == 2 && r[1].stream_start == 110 && !r[1].dropped);
  }

  test_name = "a copy of held bytes with RST changes no TCP state";
  {
    Model m(config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(held_bytes), 1030));
    Outcome copy = send(m, s.frame(text(held_bytes), 1030, kAck | kRst));
    EXPECT(copy.held_copy && !m.flow(s.key())->rst && m.counters()[evt::kTroRst] == 1);
  }

  test_name = "split resend: pass 1 mirror verdict carried to the copy";
  for (bool closed : {false, true}) {
    for (int place = 0; place < 3; place++) {
      // M in pass 1 only, in the copy's own bytes only, or in both
      Model m(closed ? closed_config : config);
      m.load_rules(rules.set);
      send(m, s.frame(text(digits(20)), 980));
      EXPECT(send(m, s.frame(text(digits(50)), 1050)).held);
      std::string resend = digits(150);
      if (place != 1) resend = with(resend, 10, mirror_string);
      if (place != 0) resend = with(resend, 110, mirror_string);
      Outcome first = send(m, s.frame(text(resend), 1000));
      EXPECT(first.split && first.new_bytes == 50 && first.has_alert == (place != 1));
      r = m.released();
      EXPECT(r.size() == 2 && r[0].packet == 1 && !r[0].dropped && !r[0].mirror());
      EXPECT(r.size() == 2 && r[1].packet == 2 && r[1].copy && !r[1].dropped && r[1].mirror());
      EXPECT(r.size() == 2 && r[1].carried_mirror == (place != 1) && r[1].stream_start == 120);
      EXPECT(m.counters()[evt::kVdtMirror] == 1 && m.counters()[evt::kVdtAlert] == (place == 2 ? 2u : 1u));
      const Flow* f = m.flow(s.key());
      EXPECT(!f->carry_mirror && !f->carry_drop && !f->carry_fail);
    }
  }

  test_name = "split resend: pass 1 drop verdict carried while a drop sequence is saved";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    Outcome early = send(m, s.frame(text(with(digits(20), 4, drop_string)), 940));
    EXPECT(early.dropped && early.reason == Reason::kRule && m.flow(s.key())->drop_offset == 0);
    EXPECT(!send(m, s.frame(text(digits(40)), 960)).dropped);
    EXPECT(send(m, s.frame(text(digits(50)), 1050)).held);
    Outcome first = send(m, s.frame(text(with(digits(150), 10, drop_string)), 1000));
    EXPECT(first.split && first.has_alert && first.alert.rule == 2 && m.flow(s.key())->drop_offset == 0);
    r = m.released();
    EXPECT(r.size() == 2 && !r[0].dropped && r[1].packet == 3 && r[1].copy && r[1].dropped);
    EXPECT(r.size() == 2 && r[1].reason == Reason::kRule && !r[1].has_alert);
    const auto& k = m.counters();
    EXPECT(k[evt::kVdtDropRule] == 2 && k[evt::kVdtDropTcp] == 0 && k[evt::kVdtPass] == 2 && k[evt::kVdtAlert] == 2);
  }

  test_name = "tail hold: the frame comes back after the held copy, as old data";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    EXPECT(send(m, s.frame(text(digits(60)), 1030)).held);
    Outcome first = send(m, s.frame(text(digits(90)), 1000));
    EXPECT(first.held && first.split && first.scanned && first.stream_start == 20 && first.new_bytes == 30);
    EXPECT(!first.dropped && !first.discontinuity);
    passes = m.split_passes();
    EXPECT(passes.size() == 1 && passes[0].packet == 2 && !passes[0].copy);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].packet == 1 && r[0].stream_start == 50 && r[0].new_bytes == 60 && !r[0].dropped);
    EXPECT(r.size() == 2 && r[1].packet == 2 && r[1].copy && r[1].reinjected && !r[1].scanned && !r[1].dropped);
    EXPECT(m.held() == 0 && m.flow(s.key())->next == 110 && m.flow(s.key())->anomaly);
    const auto& k = m.counters();
    EXPECT(k[evt::kTroAnomaly] == 1 && k[evt::kTroInOrder] == 2 && k[evt::kTroRetrans] == 1 && k[evt::kTroOoo] == 1);
    EXPECT(k[evt::kTroHeldCopy] == 0 && k[evt::kTroFailOpen] == 0 && k[evt::kTroFailClosed] == 0);
    EXPECT(m.holds_made() == 2 && m.reinjections() == 2 && k[evt::kPrsFrame] == 3 && k[evt::kVdtPass] == 3);
  }

  test_name = "tail hold over a held copy that a rule drops";
  {
    Model m(config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(held_bytes), 1030));
    Outcome first = send(m, s.frame(text(digits(90)), 1000));
    EXPECT(first.split && !first.has_alert);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].reason == Reason::kRule && r[0].has_alert && m.flow(s.key())->drop_offset == 50);
    EXPECT(r.size() == 2 && r[1].copy && r[1].dropped && r[1].reason == Reason::kTcp && !r[1].has_alert);
    EXPECT(m.counters()[evt::kVdtDropRule] == 1 && m.counters()[evt::kVdtDropTcp] == 1);
  }

  test_name = "tail hold with a drop rule and a mirror in its own bytes";
  {
    Model m(config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(digits(60)), 1030));
    Outcome first = send(m, s.frame(text(with(with(digits(90), 2, drop_string), 15, mirror_string)), 1000));
    EXPECT(first.split && first.has_alert && first.alert.rule == 1 && !first.dropped);
    EXPECT(m.flow(s.key())->drop_valid && m.flow(s.key())->drop_offset == 20);
    r = m.released();
    EXPECT(r.size() == 2 && !r[0].dropped && r[1].copy && r[1].dropped && r[1].reason == Reason::kRule);
    EXPECT(r.size() == 2 && r[1].carried_mirror && r[1].mirror() && !r[1].has_alert);
    const auto& k = m.counters();
    EXPECT(k[evt::kVdtDropRule] == 1 && k[evt::kVdtDropTcp] == 0 && k[evt::kVdtMirror] == 1 && k[evt::kVdtAlert] == 1);
  }

  test_name = "tail hold with a FIN takes the state at pass 1 and no sequence number";
  {
    Model m(config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(digits(60)), 1030));
    EXPECT(send(m, s.frame(text(digits(90)), 1000, kAck | kFin)).split);
    EXPECT(m.released().size() == 2 && m.flow(s.key())->fin && m.flow(s.key())->next == 110);
  }

  test_name = "tail hold without a free entry: the frame wins";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(held_bytes), 1030));
    for (uint32_t at : {1200u, 1300u, 1400u}) EXPECT(send(m, s.frame(text(digits(20)), at)).held);
    Outcome over = send(m, s.frame(text(digits(90)), 1000));
    EXPECT(!over.held && !over.split && !over.dropped && !over.discontinuity && m.split_passes().empty());
    EXPECT(over.scanned && over.stream_start == 20 && over.new_bytes == 90 && over.matches.empty());
    const auto& k = m.counters();
    EXPECT(k[evt::kTroAnomaly] == 1 && k[evt::kTroFailOpen] == 0 && k[evt::kTroFailClosed] == 0);
    r = m.released();
    EXPECT(r.size() == 1 && r[0].packet == 1 && !r[0].scanned && !r[0].dropped && !r[0].held_copy);
    EXPECT(m.held() == 3 && m.flow(s.key())->next == 110 && k[evt::kVdtAlert] == 0);
  }

  test_name = "tail hold whose drain cannot start waits";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(digits(60)), 1030));
    m.drains_taken(true);
    Outcome over = send(m, s.frame(text(digits(90)), 1000));
    EXPECT(!over.held && over.dropped && over.reason == Reason::kFail && !over.scanned && !over.held_copy);
    EXPECT(m.held() == 1 && m.flow(s.key())->next == 20 && m.released().empty() && m.split_passes().empty());
    const auto& k = m.counters();
    EXPECT(k[evt::kTroAnomaly] == 1 && k[evt::kTroFailOpen] == 0 && k[evt::kTroFailClosed] == 0);
    m.drains_taken(false);
    over = send(m, s.frame(text(digits(90)), 1000));
    EXPECT(over.held && over.split && over.new_bytes == 30);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].packet == 1 && r[1].packet == 3 && r[1].copy && !r[1].scanned && !r[1].dropped);
  }

  test_name = "fail open scans through a held run to the segment end";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(100)), 0));
    for (uint32_t at : {200u, 400u, 600u, 800u}) EXPECT(send(m, s.frame(text(digits(100)), at)).held);
    m.drains_taken(true);
    Outcome fifth = send(m, s.frame(text(digits(100)), 350));
    if (closed) {
      EXPECT(fifth.dropped && fifth.reason == Reason::kFail && m.flow(s.key())->next == 100);
      continue;
    }
    EXPECT(fifth.scanned && fifth.discontinuity && fifth.stream_start == 350 && fifth.new_bytes == 100);
    EXPECT(m.flow(s.key())->next == 450 && m.released().empty() && m.held() == 4);
    // the held entry cut at next keeps its bytes from 450 against later copies
    for (auto [at, bytes] : {std::pair<uint32_t, size_t>{450, 30}, {430, 60}, {400, 100}}) {
      Outcome copy = send(m, s.frame(text(digits(bytes)), at));
      EXPECT(copy.dropped && copy.held_copy && !copy.scanned);
    }
    m.drains_taken(false);
    Outcome copy = send(m, s.frame(text(digits(30)), 450));
    EXPECT(copy.dropped && copy.held_copy);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].packet == 1 && !r[0].scanned && !r[0].dropped);
    EXPECT(r.size() == 2 && r[1].packet == 2 && r[1].stream_start == 450 && r[1].new_bytes == 50);
    EXPECT(m.held() == 2 && m.flow(s.key())->next == 500 && m.counters()[evt::kTroHeldCopy] == 4);
  }

  test_name = "held bytes scanned from a fail-open frame take its copy in the first-copy map";
  {
    Config tracked = config;
    tracked.track_first_copy = true;
    Model m(tracked);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(100)), 0));
    send(m, s.frame(text(std::string(100, 'h')), 400));
    EXPECT(send(m, s.frame(text(std::string(200, 'f')), 250)).new_bytes == 200);
    const std::map<uint64_t, FirstByte>* bytes = m.first_copy(s.key());
    EXPECT(bytes && bytes->at(399).value == 'f' && bytes->at(400).value == 'f' && bytes->at(400).packet == 2);
    EXPECT(bytes && bytes->at(449).value == 'f' && bytes->at(450).value == 'h' && bytes->at(450).packet == 1);
  }

  test_name = "a bad frame starts no drain";
  {
    Model m(config);
    m.load_rules(rules.set);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(digits(60)), 1030));
    m.drains_taken(true);
    send(m, s.frame(text(digits(30)), 1000));
    m.drains_taken(false);
    std::vector<uint8_t> bad = s.frame(text(digits(40)), 1090);
    EXPECT(m.packet(bad.data(), bad.size(), true).reason == Reason::kFrame && m.released().empty());
    send(m, s.frame(text(digits(10)), 990));
    EXPECT(m.released().size() == 1 && m.held() == 0);
  }
}

std::string digits(size_t n) {
  std::string text;
  for (size_t i = 0; i < n; i++) text += char('0' + i % 10);
  return text;
}

std::string with(std::string base, size_t at, const std::string& string) { return base.replace(at, string.size(), string); }

// held frames lost to DRAM error responses (flow.cc)
void test_held_lost() {
  Rules port_only;
  port_only.set.headers.erase(0);
  HeaderRule& port = port_only.header(2, 2);
  port.proto = 6;
  port.dport_low = port.dport_high = 1002;
  const std::string needle = "needle-in-c!", mirror_string = "mirrorstring";
  Rules rules = port_only;
  rules.content(1, needle, 8);
  rules.content(2, mirror_string, 8);
  rules.rule(1, kVerdictPass | kActionAlert, {1}, 2);
  rules.rule(2, kVerdictPass | kActionAlert | kActionMirror, {2}, 2);
  Config config;
  config.hold_segments = true;
  Config closed_config = config;
  closed_config.fail_closed_groups = 1 << 2;
  std::vector<Outcome> r, lost;

  test_name = "held frames read back with errors are lost, and their flows go on from the lost bytes";
  {
    Model m(config);
    m.load_rules(port_only.set);
    std::vector<Sender> flows(7);
    for (size_t i = 0; i < flows.size(); i++) {
      flows[i].sport = uint16_t(41000 + i);
      flows[i].dport = 1002;
    }
    // frames 0 to 14: three per flow, the second held and lost at its re-injection
    for (int i = 0; i < 5; i++) {
      const Sender& f = flows[size_t(i)];
      send(m, f.frame(text(digits(20)), 1000));
      EXPECT(send(m, f.frame(text(digits(60)), 1050)).held);
      m.lose_held(f.key(), 1050);
      Outcome closer = send(m, f.frame(text(digits(30)), 1020));
      EXPECT(closer.scanned && closer.stream_start == 20 && closer.new_bytes == 30 && !closer.dropped);
      lost = m.lost();
      EXPECT(m.released().empty() && lost.size() == 1 && lost[0].lost && lost[0].packet == uint64_t(3 * i + 1));
      EXPECT(lost.size() == 1 && !lost[0].copy && !lost[0].kept && lost[0].frame_length == 114);
      EXPECT(m.flow(f.key())->next == 50 && m.held() == 0);
    }
    EXPECT(m.counters()[evt::kTroHeldErr] == 5 && m.reinjections() == 0 && m.held_lost() == 5);

    // frames 15 to 24: each sender resends the lost segment and goes on
    for (int i = 0; i < 5; i++) {
      const Sender& f = flows[size_t(i)];
      Outcome resend = send(m, f.frame(text(digits(60)), 1050));
      EXPECT(resend.scanned && resend.stream_start == 50 && resend.new_bytes == 60);
      EXPECT(!resend.dropped && !resend.discontinuity && !resend.held);
      Outcome next = send(m, f.frame(text(digits(40)), 1110));
      EXPECT(next.scanned && next.stream_start == 110 && !next.dropped && m.flow(f.key())->next == 150);
    }

    // frames 25 to 28 drain as usual, and frame 29 needs no drain
    const Sender& sixth = flows[5];
    send(m, sixth.frame(text(digits(20)), 1000));
    EXPECT(send(m, sixth.frame(text(digits(60)), 1050)).held);
    send(m, sixth.frame(text(digits(30)), 1020));
    r = m.released();
    EXPECT(r.size() == 1 && r[0].packet == 26 && r[0].stream_start == 50 && !r[0].dropped && m.lost().empty());
    EXPECT(send(m, sixth.frame(text(digits(40)), 1110)).stream_start == 110);
    EXPECT(!send(m, flows[6].frame(text(digits(20)), 1000)).dropped);

    const auto& k = m.counters();
    EXPECT(k[evt::kPrsFrame] == 30 && k[evt::kVdtPass] == 25 && k[evt::kVdtDropFail] == 0);
    EXPECT(k[evt::kTroHeldErr] == 5 && m.held_lost() == 5 && m.holds_made() == 6 && m.reinjections() == 1);
    EXPECT(m.holds_made() - m.reinjections() - m.held_lost() == m.held() && m.held() == 0);
    EXPECT(k[evt::kTroInOrder] == 25 && k[evt::kTroOoo] == 6 && k[evt::kTroFailOpen] == 0);
  }

  test_name = "a lost middle frame of a three-frame drain: the frame behind it is held again";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    Sender s;
    s.dport = 1002;
    send(m, s.frame(text(digits(20)), 1000));
    for (uint32_t at : {1040u, 1060u}) EXPECT(send(m, s.frame(text(digits(20)), at)).held);
    EXPECT(send(m, s.frame(text(with(digits(20), 5, needle)), 1080)).held);
    m.lose_held(s.key(), 1060);
    EXPECT(send(m, s.frame(text(digits(20)), 1020)).stream_start == 20);
    r = m.released();
    lost = m.lost();
    EXPECT(r.size() == 1 && r[0].packet == 1 && r[0].stream_start == 40 && r[0].new_bytes == 20 && !r[0].dropped);
    EXPECT(lost.size() == 1 && lost[0].packet == 2 && m.flow(s.key())->next == 60 && m.held() == 1);
    EXPECT(m.holds_made() == 4 && m.reinjections() == 2 && m.held_lost() == 1);
    EXPECT(m.counters()[evt::kTroOoo] == 4 && m.counters()[evt::kTroHeldErr] == 1);

    // the resend of the lost bytes reaches the frame held again
    Outcome resend = send(m, s.frame(text(digits(20)), 1060));
    EXPECT(resend.scanned && resend.stream_start == 60 && !resend.discontinuity && !resend.dropped);
    r = m.released();
    EXPECT(r.size() == 1 && r[0].packet == 3 && r[0].stream_start == 80 && has_match(r[0], 1, 85) && r[0].has_alert);
    EXPECT(m.lost().empty() && m.held() == 0 && m.flow(s.key())->next == 100);
    EXPECT(m.holds_made() == 4 && m.reinjections() == 3 && m.held_lost() == 1);
    const auto& k = m.counters();
    EXPECT(k[evt::kPrsFrame] == 6 && k[evt::kVdtPass] == 5 && k[evt::kTroInOrder] == 5 && k[evt::kVdtAlert] == 1);
    EXPECT(k[evt::kTroFailOpen] == 0 && k[evt::kTroFailClosed] == 0 && k[evt::kVdtDropFail] == 0);
  }

  test_name = "a lost split copy leaves its carry, and the resend of its bytes is scanned in order";
  for (bool closed : {false, true}) {
    Model m(closed ? closed_config : config);
    m.load_rules(rules.set);
    Sender s;
    s.dport = 1002;
    send(m, s.frame(text(digits(20)), 980));
    EXPECT(send(m, s.frame(text(digits(50)), 1050)).held);
    m.lose_held(s.key(), 1000);
    Outcome first = send(m, s.frame(text(with(digits(150), 10, mirror_string)), 1000));
    EXPECT(first.split && first.new_bytes == 50 && first.has_alert && first.alert.rule == 2);
    r = m.released();
    lost = m.lost();
    EXPECT(r.size() == 1 && r[0].packet == 1 && r[0].stream_start == 70 && r[0].new_bytes == 50 && !r[0].mirror());
    EXPECT(lost.size() == 1 && lost[0].packet == 2 && lost[0].copy && lost[0].kept && lost[0].epoch == first.epoch);
    EXPECT(m.held() == 0 && m.flow(s.key())->next == 120 && m.flow(s.key())->carry_mirror);
    EXPECT(m.holds_made() == 2 && m.reinjections() == 1 && m.held_lost() == 1);
    const auto& k = m.counters();
    EXPECT(k[evt::kPrsFrame] == 3 && k[evt::kVdtPass] == 2 && k[evt::kVdtMirror] == 0 && k[evt::kVdtAlert] == 1);
    EXPECT(k[evt::kTroHeldErr] == 1 && k[evt::kTroAnomaly] == 1 && k[evt::kTroInOrder] == 2);

    // a frame without ST_TRO_COPY does not read the carry
    Outcome resend = send(m, s.frame(text(digits(50)), 1100));
    EXPECT(resend.scanned && resend.stream_start == 120 && !resend.discontinuity && !resend.mirror());
    EXPECT(m.flow(s.key())->carry_mirror && k[evt::kVdtMirror] == 0);

    // the next first split pass writes the carry afresh
    EXPECT(send(m, s.frame(text(digits(50)), 1200)).held);
    EXPECT(send(m, s.frame(text(digits(150)), 1150)).split);
    r = m.released();
    EXPECT(r.size() == 2 && r[1].copy && !r[1].carried_mirror && !r[1].mirror() && !r[1].dropped);
    EXPECT(k[evt::kVdtMirror] == 0 && m.held() == 0 && m.flow(s.key())->next == 320);
  }

  test_name = "the resend of a lost frame's bytes is their first copy";
  {
    Config tracked = config;
    tracked.track_first_copy = true;
    Model m(tracked);
    m.load_rules(rules.set);
    Sender s;
    s.dport = 1002;
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(std::string(50, 'h')), 1050));
    m.lose_held(s.key(), 1000);
    m.lose_held(s.key(), 1050);
    EXPECT(send(m, s.frame(text(std::string(150, 'p')), 1000)).split);
    EXPECT(m.lost().size() == 2 && m.released().empty() && m.flow(s.key())->next == 70);
    const std::map<uint64_t, FirstByte>* bytes = m.first_copy(s.key());
    EXPECT(bytes && bytes->size() == 70 && bytes->at(69).value == 'p' && bytes->at(69).packet == 2);
    send(m, s.frame(text(std::string(100, 'r')), 1050));
    EXPECT(bytes && bytes->size() == 170 && bytes->at(70).value == 'r' && bytes->at(169).packet == 3);
  }

  test_name = "a lost frame in a hold-timeout drain: the frames behind it take the fail mode";
  for (bool closed : {false, true}) {
    Config timed = closed ? closed_config : config;
    timed.hold_timeout = 5;
    Model m(timed);
    m.load_rules(rules.set);
    Sender s;
    s.dport = 1002;
    int asked = 0;
    m.on_reinject([&](const uint8_t* frame, size_t length) {
      asked++;
      return parse_frame(frame, length, timed).seq == 1050;
    });
    m.advance(100);
    send(m, s.frame(text(digits(20)), 1000));
    for (uint32_t at : {1050u, 1070u, 1090u}) EXPECT(send(m, s.frame(text(digits(20)), at)).held);
    m.advance(105);
    r = m.released();
    lost = m.lost();
    EXPECT(asked == 3 && lost.size() == 1 && lost[0].packet == 1 && m.held() == 0 && m.hold_timeouts() == 1);
    const auto& k = m.counters();
    EXPECT(k[evt::kTroOoo] == 5 && k[evt::kTroHeldErr] == 1 && m.reinjections() == 2 && k[evt::kPrsFrame] == 4);
    if (closed) {
      EXPECT(r.size() == 2 && r[0].packet == 2 && r[0].dropped && r[0].reason == Reason::kFail && r[1].dropped);
      EXPECT(m.held_drops() == 2 && m.flow(s.key())->next == 20 && k[evt::kTroFailClosed] == 2);
    } else {
      EXPECT(r.size() == 2 && r[0].packet == 2 && r[0].discontinuity && r[0].stream_start == 70);
      EXPECT(r.size() == 2 && r[1].packet == 3 && !r[1].discontinuity && r[1].stream_start == 90);
      EXPECT(m.held_drops() == 0 && m.flow(s.key())->next == 110 && k[evt::kTroFailOpen] == 2);
      // the skip passed the lost bytes, so their resend is old data
      Outcome resend = send(m, s.frame(text(digits(20)), 1050));
      EXPECT(!resend.scanned && !resend.dropped && k[evt::kTroRetrans] == 1 && k[evt::kPrsFrame] == 5);
    }
  }
}

// the passes of one frame under one rule version (flow.cc, model.cc)
void test_kept_epochs() {
  const std::string x = "qwertyuiopas", y = "zxcvbnmlkjhg", z = "crossingpair";
  Rules bank_a, bank_b;
  for (Rules* bank : {&bank_a, &bank_b}) {
    bank->set.headers.erase(0);
    HeaderRule& web = bank->header(1, 0);
    web.proto = 6;
    web.dport_low = web.dport_high = 80;
    bank->content(1, x, 8);
    bank->content(2, y, 8);
    bank->content(3, z, 8);
  }
  bank_a.rule(10, kVerdictPass | kActionAlert, {1}, 1);
  bank_b.rule(20, kVerdictPass | kActionAlert, {2}, 1);
  HeaderRule& second = bank_b.header(2, 0);
  second.proto = 6;
  second.dport_low = second.dport_high = 80;
  bank_b.rule(30, kActionAlert, {}, 2);
  Config config;
  config.hold_segments = true;
  Sender s;
  std::vector<Outcome> r, passes;

  // The swap lands after the resend's first beat was stamped, so the hook selects the new
  // version for every re-injected frame, and it counts the decisions in kept jobs.
  struct Swap {
    Model& model;
    const std::vector<uint8_t>& resend;
    int calls = 0, kept = 0;
    void to(const RuleSet& rules, uint32_t epoch) {
      model.on_decide([this, &rules, epoch](const uint8_t* frame, size_t) {
        if (frame == resend.data()) return;
        calls++;
        kept += model.deciding_kept();
        model.use_version(rules, epoch);
      });
    }
  };

  test_name = "split resend across a swap from bank A: its kept job under bank A, rule 10 alone";
  {
    Model m(config);
    m.use_version(bank_a.set, 0);
    send(m, s.frame(text(digits(20)), 980));
    EXPECT(send(m, s.frame(text(digits(50)), 1050)).held);
    std::vector<uint8_t> resend = s.frame(text(with(with(digits(150), 10, x), 110, y)), 1000);
    Swap swap{m, resend};
    swap.to(bank_b.set, 1);
    Outcome first = m.packet(resend.data(), resend.size());
    m.on_decide(nullptr);
    EXPECT(first.split && first.epoch == 0 && !first.kept && has_match(first, 1, 30));
    EXPECT(first.has_alert && first.alert.rule == 10 && !first.alert.header_only);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].packet == 1 && r[0].epoch == 0 && r[0].kept && !r[0].copy);
    EXPECT(r.size() == 2 && r[0].stream_start == 70 && r[0].header_only.empty() && !r[0].has_alert);
    EXPECT(r.size() == 2 && r[1].packet == 2 && r[1].copy && r[1].kept && r[1].epoch == 0);
    EXPECT(r.size() == 2 && r[1].stream_start == 120 && r[1].new_bytes == 50 && has_match(r[1], 2, 130));
    EXPECT(r.size() == 2 && r[1].rules.empty() && r[1].header_only.empty() && !r[1].has_alert && !r[1].dropped);
    EXPECT(swap.calls == 2 && swap.kept == 2);

    // frames after the job take the version selected for them
    Outcome after = send(m, s.frame(text(with(digits(40), 0, y)), 1150));
    EXPECT(after.epoch == 1 && !after.kept && has_rule(after, 20) && after.alert.rule == 20);
    EXPECT(m.counters()[evt::kVdtAlert] == 2 && m.counters()[evt::kVdtPass] == 4);
  }

  test_name = "split resend across a swap from bank B: the frame's records come from bank B";
  {
    Model m(config);
    m.use_version(bank_b.set, 1);
    send(m, s.frame(text(digits(20)), 980));
    EXPECT(send(m, s.frame(text(digits(50)), 1050)).held);
    std::vector<uint8_t> resend = s.frame(text(with(with(digits(150), 10, y), 110, x)), 1000);
    Swap swap{m, resend};
    swap.to(bank_a.set, 2);
    Outcome first = m.packet(resend.data(), resend.size());
    m.on_decide(nullptr);
    EXPECT(first.split && first.epoch == 1 && has_match(first, 2, 30) && first.alert.rule == 20);
    EXPECT(first.header_only.empty() && !first.alert.header_only);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].epoch == 1 && r[0].kept && r[0].alert.header_only && r[0].alert.rule == 2);
    EXPECT(r.size() == 2 && r[1].copy && r[1].kept && r[1].epoch == 1 && has_match(r[1], 1, 130));
    EXPECT(r.size() == 2 && r[1].rules.empty() && r[1].has_alert && r[1].alert.header_only && r[1].alert.rule == 2);
    // the prefix under bank B makes a header-only record of its own
    EXPECT(swap.calls == 2 && swap.kept == 2 && m.counters()[evt::kVdtAlert] == 4);
  }

  test_name = "tail hold across a swap: the held frame and the copy are matched under bank A";
  {
    Model m(config);
    m.use_version(bank_a.set, 0);
    send(m, s.frame(text(digits(20)), 980));
    EXPECT(send(m, s.frame(text(digits(60)), 1030)).held);
    std::vector<uint8_t> resend = s.frame(text(with(digits(90), 5, x)), 1000);
    Swap swap{m, resend};
    swap.to(bank_b.set, 1);
    Outcome first = m.packet(resend.data(), resend.size());
    m.on_decide(nullptr);
    EXPECT(first.split && first.epoch == 0 && first.new_bytes == 30 && has_match(first, 1, 25));
    EXPECT(first.alert.rule == 10 && !first.alert.header_only);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].epoch == 0 && r[0].kept && r[0].stream_start == 50 && !r[0].has_alert);
    EXPECT(r.size() == 2 && r[1].copy && r[1].kept && r[1].epoch == 0 && !r[1].scanned && !r[1].dropped);
    EXPECT(r.size() == 2 && r[1].header_only.empty() && !r[1].has_alert);
    EXPECT(swap.calls == 2 && swap.kept == 2 && m.counters()[evt::kVdtAlert] == 1);
  }

  test_name = "a string across the held frame and the copy of a kept job is found";
  {
    Config chained = config;
    chained.pending_chains = true;
    Model m(chained);
    m.use_version(bank_a.set, 0);
    send(m, s.frame(text(digits(20)), 980));
    EXPECT(send(m, s.frame(text(with(digits(50), 44, z.substr(0, 6))), 1050)).held);
    std::vector<uint8_t> resend = s.frame(text(with(with(digits(150), 10, x), 94, z)), 1000);
    Swap swap{m, resend};
    swap.to(bank_b.set, 1);
    m.packet(resend.data(), resend.size());
    m.on_decide(nullptr);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].epoch == 0 && r[1].epoch == 0 && r[1].stream_start == 120);
    EXPECT(r.size() == 2 && has_match(r[1], 3, 114) && r[1].matches.size() == 1);
  }

  test_name = "a copy split again across a swap: both kept jobs under bank A";
  {
    Model m(config);
    m.use_version(bank_a.set, 0);
    send(m, s.frame(text(digits(600)), 0));
    EXPECT(send(m, s.frame(text(digits(50)), 650)).held);
    EXPECT(send(m, s.frame(text(digits(50)), 750)).held);
    std::vector<uint8_t> resend = s.frame(text(with(with(with(digits(250), 10, x), 110, y), 210, y)), 600);
    Swap swap{m, resend};
    swap.to(bank_b.set, 1);
    m.packet(resend.data(), resend.size());
    m.on_decide(nullptr);
    passes = m.split_passes();
    EXPECT(passes.size() == 2 && passes[0].epoch == 0 && passes[0].alert.rule == 10);
    EXPECT(passes.size() == 2 && passes[1].copy && passes[1].kept && passes[1].epoch == 0);
    EXPECT(passes.size() == 2 && passes[1].stream_start == 700 && has_match(passes[1], 2, 710) && !passes[1].has_alert);
    r = m.released();
    EXPECT(r.size() == 3 && r[0].packet == 1 && r[0].epoch == 0 && r[1].packet == 2 && r[1].epoch == 0);
    EXPECT(r.size() == 3 && r[0].kept && r[1].kept && !r[0].has_alert && !r[1].has_alert);
    EXPECT(r.size() == 3 && r[2].copy && r[2].kept && r[2].epoch == 0 && r[2].stream_start == 800);
    EXPECT(r.size() == 3 && has_match(r[2], 2, 810) && r[2].rules.empty() && !r[2].has_alert);
    // 650, pass 2, 750 (not decided when it is held again) and the last pass
    EXPECT(swap.calls == 4 && swap.kept == 4 && m.flow(s.key())->next == 850);
    EXPECT(m.counters()[evt::kVdtAlert] == 1);
  }

  test_name = "a held frame drained by a gap closer is stamped again at its re-injection";
  {
    Model m(config);
    m.use_version(bank_a.set, 0);
    send(m, s.frame(text(digits(20)), 980));
    EXPECT(send(m, s.frame(text(with(digits(50), 5, y)), 1050)).held);
    std::vector<uint8_t> closer = s.frame(text(digits(50)), 1000);
    Swap swap{m, closer};
    swap.to(bank_b.set, 1);
    Outcome gap = m.packet(closer.data(), closer.size());
    m.on_decide(nullptr);
    EXPECT(gap.scanned && gap.epoch == 0 && !gap.kept);
    r = m.released();
    EXPECT(r.size() == 1 && r[0].epoch == 1 && !r[0].kept && has_rule(r[0], 20) && r[0].alert.rule == 20);
    EXPECT(swap.calls == 1 && swap.kept == 0);
  }

  test_name = "a plain hold over held bytes starts a drain that is stamped again";
  {
    Model m(config);
    m.use_version(bank_a.set, 0);
    send(m, s.frame(text(digits(20)), 980));
    EXPECT(send(m, s.frame(text(digits(50)), 1050)).held);
    m.drains_taken(true);
    EXPECT(send(m, s.frame(text(digits(50)), 1000)).stream_start == 20);
    m.drains_taken(false);
    std::vector<uint8_t> resend = s.frame(text(with(digits(150), 60, y)), 1050);
    Swap swap{m, resend};
    swap.to(bank_b.set, 1);
    Outcome hold = m.packet(resend.data(), resend.size());
    m.on_decide(nullptr);
    EXPECT(hold.held && !hold.scanned && !hold.has_alert);
    r = m.released();
    EXPECT(r.size() == 2 && r[0].packet == 1 && r[0].epoch == 1 && r[1].packet == 3 && r[1].epoch == 1);
    EXPECT(r.size() == 2 && !r[0].kept && !r[1].copy && !r[1].kept && r[1].stream_start == 120 && has_rule(r[1], 20));
    EXPECT(swap.calls == 2 && swap.kept == 0);
  }

  test_name = "frames of a kept job lost across a swap report the kept pass's epoch";
  for (bool held_lost : {false, true}) {
    Model m(config);
    m.use_version(bank_a.set, 0);
    send(m, s.frame(text(digits(20)), 980));
    send(m, s.frame(text(digits(50)), 1050));
    std::vector<uint8_t> resend = s.frame(text(with(digits(150), 10, x)), 1000);
    m.lose_held(s.key(), held_lost ? 1050 : 1000);
    Swap swap{m, resend};
    swap.to(bank_b.set, 1);
    m.packet(resend.data(), resend.size());
    m.on_decide(nullptr);
    std::vector<Outcome> lost = m.lost();
    r = m.released();
    EXPECT(lost.size() == 1 && lost[0].kept && lost[0].epoch == 0 && lost[0].copy == !held_lost);
    EXPECT(r.size() == 1 && r[0].kept && r[0].epoch == 0 && r[0].copy == held_lost);
    EXPECT(swap.calls == 1 && swap.kept == 1);
    if (held_lost) {
      // the copy fills the lost bytes from its own data
      EXPECT(r.size() == 1 && r[0].stream_start == 70 && r[0].new_bytes == 100 && m.flow(s.key())->next == 170);
    }
  }
}

int main() {
  std::vector<std::function<void()>> tests = {test_trim,  test_first_segment_base, test_drop_sequence, test_block,
                                              test_tail,  test_anchor_last_byte,  test_case,          test_set,
                                              test_fail_modes, test_overflow_drop_sequence, test_header_only_masks,
                                              test_lost_context, test_frames,        test_headers,       test_alert_record,
                                              test_udp,   test_modifiers, test_keep_modes, test_wrap,
                                              test_long_flow,
                                              test_held,
                                              test_held_first_copy,
                                              test_split_resend,
                                              test_held_copies,
                                              test_held_lost,
                                              test_kept_epochs};
  for (auto& test : tests) test();
  std::printf("model_test: %d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
