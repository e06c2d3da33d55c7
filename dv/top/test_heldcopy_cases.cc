// Copies of held bytes, tail holds and verdicts carried to the copy of a split resend
// (included by top_test.cc)

namespace heldcopy_cases {

using flow_tests::finish_checks;
using flow_tests::random_flow;
using flow_tests::segment;
using held_cases::BusyDrains;
using held_cases::LinkLog;
using held_cases::model_key;
using held_cases::Run;

constexpr uint16_t kPort = 1002;
constexpr int kGroup = 2;
constexpr uint32_t kGroupClosed = 1u << kGroup;
constexpr uint32_t kRuleD = 1, kRuleM = 2;
constexpr uint8_t kActionD = mw::kVerdictDrop | mw::kActionAlert;
constexpr uint8_t kActionM = mw::kVerdictPass | mw::kActionAlert | mw::kActionMirror;
const std::string kStringD = "droppedwordz", kStringM = "mirrorthisxy";

constexpr int kTroRetrans = 19, kVdtPass = 38, kVdtDropRule = 39, kVdtDropBlocked = 40, kVdtDropFail = 43;
constexpr int kVdtAlert = 44, kVdtMirror = 45, kHifMirror = 48, kVdtDropTcp = 54, kTroHeld = 55, kTroReinj = 57;
constexpr int kTroDrain = 59, kTroHeldCopy = 63;
const std::map<int, const char*> kNames = {
    {kTroRetrans, "TRO_RETRANS"},   {kVdtPass, "VDT_PASS"},     {kVdtDropRule, "VDT_DROP_RULE"},
    {kVdtDropBlocked, "VDT_DROP_BLOCKED"}, {kVdtDropFail, "VDT_DROP_FAIL"}, {kVdtAlert, "VDT_ALERT"},
    {kVdtMirror, "VDT_MIRROR"},     {kHifMirror, "HIF_MIRROR"}, {kVdtDropTcp, "VDT_DROP_TCP"},
    {kTroHeld, "TRO_HELD"},         {kTroReinj, "TRO_REINJ"},   {kTroHeldCopy, "TRO_HELD_COPY"}};

// one header rule of group 2 for TCP to port 1002, D drops and alerts, M alerts and mirrors
mw::RuleSet copy_rules(bool mirror) {
  mw::RuleSet rules;
  mw::HeaderRule h;
  h.id = 0;
  h.group = kGroup;
  h.proto = 6;
  h.dport_low = h.dport_high = kPort;
  rules.headers[0] = h;
  auto add = [&](uint32_t id, const std::string& text, uint8_t action) {
    mw::Content c;
    c.id = id;
    c.bytes.assign(text.begin(), text.end());
    c.anchor_class = 8;
    rules.contents[id] = c;
    mw::Rule r;
    r.id = id;
    r.header = 0;
    r.action = action;
    r.contents = {mw::ContentRef{id}};
    rules.rules[id] = r;
  };
  add(kRuleD, kStringD, kActionD);
  if (mirror) add(kRuleM, kStringM, kActionM);
  return rules;
}

std::string digits(size_t length, std::mt19937_64& rng) {
  std::string text(length, '0');
  for (char& c : text) c = char('0' + rng() % 10);
  return text;
}

std::string put(std::string text, size_t at, const std::string& string) {
  text.replace(at, string.size(), string);
  return text;
}

bool contains(const std::vector<uint8_t>& frame, const std::string& string) {
  return std::search(frame.begin(), frame.end(), string.begin(), string.end()) != frame.end();
}

// A flow of the cases, its sequence numbers counted from N. Every frame sent is kept under a
// label, so that the frames on m_axis can be named, and byte-equal copies share one entry.
struct Flow {
  TcpFlow tcp;
  uint32_t n = 0;
  std::string name;
  std::vector<std::pair<std::string, std::vector<uint8_t>>> frames;

  Flow(std::mt19937_64& rng, const std::string& case_name, uint32_t before_n) : name(case_name) {
    tcp = random_flow(rng, kPort);
    n = tcp.seq + before_n;
  }

  std::vector<uint8_t> send(Scoreboard& board, const std::string& label, int64_t from_n, const std::string& payload) {
    std::vector<uint8_t> frame = segment(tcp, uint32_t(int64_t(n) + from_n), payload);
    bool known = false;
    for (auto& [text, bytes] : frames)
      if (bytes == frame) {
        text += " or " + label;
        known = true;
      }
    if (!known) frames.push_back({label, frame});
    board.send(frame);
    return frame;
  }

  std::string label(const std::vector<uint8_t>& frame) const {
    for (const auto& [text, bytes] : frames)
      if (bytes == frame) return text;
    return "a frame of " + std::to_string(frame.size()) + " bytes that was not sent";
  }

  bool owns(const std::vector<uint8_t>& f) const {
    auto be = [&](size_t at, int count) {
      uint32_t value = 0;
      for (int i = 0; i < count; i++) value = value << 8 | f[at + size_t(i)];
      return value;
    };
    return f.size() >= 54 && f[12] == 0x08 && f[13] == 0 && f[23] == 6 && be(26, 4) == tcp.src && be(30, 4) == tcp.dst &&
           be(34, 2) == tcp.sport && be(36, 2) == tcp.dport;
  }
};

// the flow's frames on m_axis, in their order, against the labels expected
void expect_egress(Bench& bench, const Flow& flow, const std::vector<std::string>& expected) {
  std::vector<std::string> seen;
  for (const tb::EgressFrame& e : bench.egress.frames) {
    if (!flow.owns(e.bytes)) continue;
    seen.push_back(flow.label(e.bytes));
    if (contains(e.bytes, kStringD))
      bench.failures.add(flow.name + ": m_axis carried D in " + flow.label(e.bytes));
  }
  if (seen == expected) return;
  auto list = [](const std::vector<std::string>& labels) {
    std::string text;
    for (const std::string& l : labels) text += (text.empty() ? "" : ", ") + l;
    return text.empty() ? std::string("nothing") : text;
  };
  bench.failures.add(flow.name + ": m_axis carried " + list(seen) + "; expected " + list(expected));
}

// counter changes over a case
struct Counts {
  std::array<uint64_t, 64> before{};
  void take(Bench& bench) { before = bench.counters(); }
  void expect(Bench& bench, const std::string& name, const std::map<int, uint64_t>& wanted) const {
    std::array<uint64_t, 64> now = bench.counters();
    for (const auto& [index, value] : wanted) {
      uint64_t delta = now[size_t(index)] - before[size_t(index)];
      if (delta != value)
        bench.failures.add(name + ": " + kNames.at(index) + " counted " + std::to_string(delta) + ", expected " +
                           std::to_string(value));
    }
  }
};

// alert records of the flow on the ring, as rule, action, stream offset and frame length
struct Alert {
  uint32_t rule = 0;
  uint8_t action = 0;
  uint32_t offset = 0;
  uint32_t length = 0;
  std::array<uint32_t, 4> fields() const { return {rule, action, offset, length}; }
  bool operator<(const Alert& o) const { return fields() < o.fields(); }
  bool operator==(const Alert& o) const { return fields() == o.fields(); }
};

void expect_alerts(Bench& bench, const Flow& flow, std::vector<Alert> expected) {
  bench.service_alerts();
  auto le = [](const std::array<uint8_t, 64>& r, size_t at, int count) {
    uint32_t value = 0;
    for (int i = count - 1; i >= 0; i--) value = value << 8 | r[at + size_t(i)];
    return value;
  };
  std::vector<Alert> seen;
  for (const auto& r : bench.ring.records) {
    bool mapped = r[10] == 0xFF && r[11] == 0xFF;
    uint32_t src = uint32_t(r[12]) << 24 | uint32_t(r[13]) << 16 | uint32_t(r[14]) << 8 | r[15];
    uint32_t dst = uint32_t(r[28]) << 24 | uint32_t(r[29]) << 16 | uint32_t(r[30]) << 8 | r[31];
    if (!mapped || src != flow.tcp.src || dst != flow.tcp.dst || le(r, 32, 2) != flow.tcp.sport ||
        le(r, 34, 2) != flow.tcp.dport)
      continue;
    if (r[36] != 6 || r[37] != 0)
      bench.failures.add(flow.name + ": alert record with protocol " + std::to_string(r[36]) + " and flags " +
                         std::to_string(r[37]) + ", expected 6 and 0");
    seen.push_back(Alert{le(r, 40, 4), r[44], le(r, 48, 4), le(r, 38, 2)});
  }
  std::sort(seen.begin(), seen.end());
  std::sort(expected.begin(), expected.end());
  if (seen == expected) return;
  auto list = [](const std::vector<Alert>& alerts) {
    std::string text;
    for (const Alert& a : alerts)
      text += (text.empty() ? "" : ", ") + std::string("rule ") + std::to_string(a.rule) + " action " +
              std::to_string(a.action) + " offset " + std::to_string(a.offset) + " length " + std::to_string(a.length);
    return text.empty() ? std::string("none") : text;
  };
  bench.failures.add(flow.name + ": alert records " + list(seen) + "; expected " + list(expected));
}

// A frame decided while every busy flow drained, which is after its gap closer and before its
// last re-injected frame. The latest START of the sequence number counts, because the held
// segment of the flow may carry the same one.
void check_during_drains(Bench& bench, const LinkLog& log, const BusyDrains& busy, const Flow& flow, uint32_t seq,
                         const std::string& what) {
  int64_t at = log.find(model_key(flow.tcp), seq, false, true);
  if (at < 0) {
    bench.failures.add("setup: " + what + " never crossed the mw_ver to mw_rul link");
    return;
  }
  for (size_t k = 0; k < busy.flows.size(); k++) {
    int64_t closer = log.find(model_key(busy.flows[k]), busy.first[k], false);
    int64_t last = log.find(model_key(busy.flows[k]), busy.first[k] + 100 + uint32_t(held_cases::kJumbo) * 3, true, true);
    if (closer < 0 || last < 0 || closer > at || last < at)
      bench.failures.add("setup: " + what + " was not decided while busy flow " + std::to_string(k) +
                         " drained (link positions " + std::to_string(closer) + ", " + std::to_string(at) + ", " +
                         std::to_string(last) + ")");
  }
}

// the reference model's comparison, as in the other held-segment cases
int compare_with_model(Run& run, const Args& args) {
  finish_checks(run.bench, run.board, 400000, &run.link);
  run.board.check_counters(run.bench.counters());
  held_cases::check_ordering_counters(run.bench, run.board);
  held_cases::check_discontinuities(run.bench, run.board, run.log);
  return finish(run.bench, args.test);
}

// ---------------------------------------------------------------------------------------------
// Copy of a held segment beyond next, once with group 2 open and once closed. Next is N, and
// B = N+30 to N+89 with D at N+40 is held. B's copy, byte for byte, lies wholly in the held
// entry, so it is dropped (TRO_HELD_COPY, VDT_DROP_TCP) and never leaves. The gap closer
// N to N+29 drains B, which D drops by rule with its alert, and N+90 onward pass.
int test_heldcopy_beyond(const Args& args) {
  Run run(args, 0);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  try {
    if (!run.start(args, copy_rules(false))) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    for (bool closed : {false, true}) {
      run.bench.write(tb::reg::kFailMode, closed ? kGroupClosed : 0);
      board.model().config().fail_closed_groups = uint16_t(closed ? kGroupClosed : 0);
      Counts counts;
      counts.take(run.bench);
      Flow f(rng, closed ? "copy beyond next, fail closed" : "copy beyond next, fail open", 20);
      f.send(board, "N-20..N-1", -20, digits(20, rng));
      run.settle(300);
      std::string b = put(digits(60, rng), 10, kStringD);
      std::vector<uint8_t> held = f.send(board, "B", 30, b);
      run.settle(300);
      f.send(board, "the copy of B", 30, b);
      run.settle(300);
      f.send(board, "the gap closer N..N+29", 0, digits(30, rng));
      run.settle(2000);
      f.send(board, "N+90..N+189", 90, digits(100, rng));
      f.send(board, "N+190..N+289", 190, digits(100, rng));
      run.settle(4000);

      expect_egress(run.bench, f, {"N-20..N-1", "the gap closer N..N+29", "N+90..N+189", "N+190..N+289"});
      counts.expect(run.bench, f.name,
                    {{kTroHeldCopy, 1}, {kVdtDropTcp, 1}, {kVdtDropRule, 1}, {kVdtAlert, 1}, {kVdtPass, 4},
                     {kVdtDropFail, 0}, {kTroRetrans, 1}, {kTroHeld, 1}, {kTroReinj, 1}});
      expect_alerts(run.bench, f, {Alert{kRuleD, kActionD, 50, uint32_t(held.size())}});
    }
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return compare_with_model(run, args);
}

// ---------------------------------------------------------------------------------------------
// The same bytes with the drain waiting, on two flows. Four busy flows drain with 3,000-cycle
// DRAM reads when each gap closer N to N+29 moves next to B and its END finds no free drain
// entry. B's copy then lies wholly in the entry at next, so it is dropped and never leaves.
// Once the busy drains have ended, the first flow's N+90 is held and its END drains B. The
// second flow's sender resends B instead, and that copy's END starts the drain. D drops B by
// rule on both flows.
int test_heldcopy_owed(const Args& args) {
  Run run(args, 0);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  std::vector<Flow> flows = {Flow(rng, "copy while the drain waits, drained by a hold", 20),
                             Flow(rng, "copy while the drain waits, drained by a second copy", 20)};
  std::vector<std::string> b;
  std::vector<uint32_t> lengths;
  Counts counts;
  try {
    if (!run.start(args, copy_rules(false))) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    counts.take(run.bench);
    for (Flow& f : flows) {
      f.send(board, "N-20..N-1", -20, digits(20, rng));
      run.settle(300);
      b.push_back(put(digits(60, rng), 10, kStringD));
      lengths.push_back(uint32_t(f.send(board, "B", 30, b.back()).size()));
    }
    BusyDrains busy;
    busy.hold(board, rng, kPort);
    run.settle(3000);
    run.wait_held(18, 20000);

    run.bench.dram.latency = 3000;
    uint64_t drains = run.bench.counter(kTroDrain);
    busy.close(board, rng);
    board.model().drains_taken(true);
    if (!run.bench.wait_for([&]() { return run.bench.counter(kTroDrain) >= drains + 4; }, 20000))
      run.bench.failures.add("setup: the four busy drains did not start");
    for (Flow& f : flows) f.send(board, "the gap closer N..N+29", 0, digits(30, rng));
    run.settle(300);
    for (size_t k = 0; k < flows.size(); k++) flows[k].send(board, "the copy of B", 30, b[k]);
    run.settle(300);
    run.wait_held(2, 400000);
    run.bench.dram.latency = 160;
    run.bench.run(2000);
    board.model().drains_taken(false);
    for (const Flow& f : flows) {
      check_during_drains(run.bench, run.log, busy, f, f.n, f.name + ": the gap closer");
      check_during_drains(run.bench, run.log, busy, f, f.n + 30, f.name + ": the copy of B");
    }

    flows[1].send(board, "the second copy of B", 30, b[1]);
    run.settle(3000);
    for (Flow& f : flows) {
      f.send(board, "N+90..N+189", 90, digits(100, rng));
      run.settle(3000);
      f.send(board, "N+190..N+289", 190, digits(100, rng));
      run.settle(3000);
    }
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  for (size_t k = 0; k < flows.size(); k++) {
    expect_egress(run.bench, flows[k], {"N-20..N-1", "the gap closer N..N+29", "N+90..N+189", "N+190..N+289"});
    expect_alerts(run.bench, flows[k], {Alert{kRuleD, kActionD, 50, lengths[k]}});
  }
  counts.expect(run.bench, "both flows",
                {{kTroHeldCopy, 3}, {kVdtDropTcp, 3}, {kVdtDropRule, 2}, {kVdtAlert, 2}, {kVdtDropFail, 0}});
  return compare_with_model(run, args);
}

// ---------------------------------------------------------------------------------------------
// Tail hold. Next is N and the held copy H = N+30 to N+89, when the resend R = N to N+89
// arrives with H's bytes. Pass 1 scans N to N+29 and holds R behind H, so R leaves only after
// H's verdict. Without D, m_axis carries H and then R. With D in H (and so in R), H is dropped
// by rule and R, which covers the drop sequence N+30 that H saved, is dropped too.
int test_tail_hold(const Args& args) {
  Run run(args, 0);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  try {
    if (!run.start(args, copy_rules(false))) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    for (bool with_d : {false, true}) {
      Counts counts;
      counts.take(run.bench);
      Flow f(rng, with_d ? "tail hold with D" : "tail hold without D", 20);
      f.send(board, "N-20..N-1", -20, digits(20, rng));
      run.settle(300);
      std::string h = digits(60, rng);
      if (with_d) h = put(h, 10, kStringD);
      std::vector<uint8_t> held = f.send(board, "the held copy N+30..N+89", 30, h);
      run.settle(300);
      f.send(board, "the resend N..N+89", 0, digits(30, rng) + h);
      run.settle(3000);
      f.send(board, "N+90..N+189", 90, digits(100, rng));
      run.settle(3000);

      if (with_d) {
        expect_egress(run.bench, f, {"N-20..N-1", "N+90..N+189"});
        counts.expect(run.bench, f.name,
                      {{kVdtDropRule, 1}, {kVdtDropTcp, 1}, {kVdtAlert, 1}, {kVdtPass, 2}, {kVdtDropFail, 0},
                       {kTroHeld, 2}, {kTroReinj, 2}, {kTroHeldCopy, 0}});
        expect_alerts(run.bench, f, {Alert{kRuleD, kActionD, 50, uint32_t(held.size())}});
      } else {
        expect_egress(run.bench, f, {"N-20..N-1", "the held copy N+30..N+89", "the resend N..N+89", "N+90..N+189"});
        counts.expect(run.bench, f.name,
                      {{kVdtPass, 4}, {kVdtDropRule, 0}, {kVdtDropTcp, 0}, {kVdtDropFail, 0}, {kTroHeld, 2},
                       {kTroReinj, 2}, {kTroHeldCopy, 0}});
        expect_alerts(run.bench, f, {});
      }
    }
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return compare_with_model(run, args);
}

// ---------------------------------------------------------------------------------------------
// Verdicts of pass 1 of a split resend carried to its copy. Next is N and N+50 to N+99 is held
// when the resend N to N+149 arrives with the held copy's bytes. Case 1 has M (alert, mirror)
// at N+10, so pass 1 writes the alert record and the frame is forwarded and mirrored once at
// its copy. In case 2 the flow first saved the drop sequence N-60 with D, and the resend has D
// at N+10. Pass 1 writes D's alert and its drop is carried, so the copy is dropped by rule.
constexpr uint32_t kMirrorBase = 0x20000000u, kMirrorPool = 0x40000000u, kMirrorBuffer = 16384;
constexpr int kMirrorSizeLog2 = 4;

void post_mirror_buffers(Bench& bench) {
  bench.write(mirror_tests::kMirrorBaseLo, kMirrorBase);
  bench.write(mirror_tests::kMirrorBaseHi, 0);
  bench.write(mirror_tests::kMirrorSizeLog2, kMirrorSizeLog2);
  uint32_t slots = 1u << kMirrorSizeLog2;
  for (uint32_t k = 0; k < slots; k++) {
    uint64_t slot = kMirrorBase + 32ull * k, buffer = kMirrorPool + 0x10000ull * k;
    for (int b = 0; b < 8; b++) bench.host.memory[slot + uint64_t(b)] = uint8_t(buffer >> (8 * b));
    bench.host.memory[slot + 8] = uint8_t(kMirrorBuffer);
    bench.host.memory[slot + 9] = uint8_t(kMirrorBuffer >> 8);
  }
  bench.write(mirror_tests::kMirrorPost, slots);
}

// completed copies, each as the bytes it wrote
std::vector<std::vector<uint8_t>> mirror_copies(Bench& bench) {
  std::vector<std::vector<uint8_t>> copies;
  uint32_t produced = bench.read(mirror_tests::kMirrorProd) & 0xFFFF;
  for (uint32_t k = 0; k < produced && k < (1u << kMirrorSizeLog2); k++) {
    uint64_t slot = kMirrorBase + 32ull * k;
    uint64_t buffer = bench.host.word(slot, 8);
    uint32_t length = uint32_t(bench.host.word(slot + 16, 2)), copied = uint32_t(bench.host.word(slot + 18, 2));
    uint8_t flags = bench.host.byte(slot + 20);
    if (flags != 1 || copied != length)
      bench.failures.add("mirror completion " + std::to_string(k) + ": flags " + std::to_string(flags) + ", " +
                         std::to_string(copied) + " of " + std::to_string(length) + " bytes copied");
    std::vector<uint8_t> bytes(copied);
    for (uint32_t i = 0; i < copied; i++) bytes[i] = bench.host.byte(buffer + i);
    copies.push_back(bytes);
  }
  return copies;
}

int test_split_carry(const Args& args) {
  Run run(args, 0);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  try {
    if (!run.start(args, copy_rules(true))) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    post_mirror_buffers(run.bench);

    // case 1, M in pass 1
    Counts counts;
    counts.take(run.bench);
    Flow p(rng, "split resend with M", 20);
    p.send(board, "N-20..N-1", -20, digits(20, rng));
    run.settle(300);
    std::string held = digits(50, rng);
    p.send(board, "the held copy N+50..N+99", 50, held);
    run.settle(2000);
    std::string resend = put(digits(50, rng), 10, kStringM) + held + digits(50, rng);
    std::vector<uint8_t> mirrored = p.send(board, "the resend N..N+149", 0, resend);
    run.settle(4000);
    expect_egress(run.bench, p, {"N-20..N-1", "the held copy N+50..N+99", "the resend N..N+149"});
    counts.expect(run.bench, p.name,
                  {{kVdtMirror, 1}, {kHifMirror, 1}, {kVdtAlert, 1}, {kVdtPass, 3}, {kVdtDropRule, 0},
                   {kVdtDropTcp, 0}, {kVdtDropFail, 0}});
    expect_alerts(run.bench, p, {Alert{kRuleM, kActionM, 20, uint32_t(mirrored.size())}});
    std::vector<std::vector<uint8_t>> copies = mirror_copies(run.bench);
    if (copies.size() != 1 || copies[0] != mirrored) {
      std::string text;
      for (const auto& c : copies) text += (text.empty() ? "" : ", ") + p.label(c);
      run.bench.failures.add(p.name + ": the mirror ring holds " + std::to_string(copies.size()) + " copies (" +
                             (text.empty() ? std::string("none") : text) + "), expected one of the resend N..N+149");
    }

    // case 2, a drop sequence saved before and D in pass 1
    counts.take(run.bench);
    Flow q(rng, "split resend with D after a saved drop sequence", 60);
    std::vector<uint8_t> first = q.send(board, "N-60..N-41 with D", -60, put(digits(20, rng), 4, kStringD));
    run.settle(300);
    q.send(board, "N-40..N-1", -40, digits(40, rng));
    run.settle(300);
    held = digits(50, rng);
    q.send(board, "the held copy N+50..N+99", 50, held);
    run.settle(2000);
    resend = put(digits(50, rng), 10, kStringD) + held + digits(50, rng);
    std::vector<uint8_t> dropped = q.send(board, "the resend N..N+149", 0, resend);
    run.settle(4000);
    expect_egress(run.bench, q, {"N-40..N-1", "the held copy N+50..N+99"});
    counts.expect(run.bench, q.name,
                  {{kVdtDropRule, 2}, {kVdtDropTcp, 0}, {kVdtDropFail, 0}, {kVdtAlert, 2}, {kVdtPass, 2},
                   {kVdtMirror, 0}});
    expect_alerts(run.bench, q,
                  {Alert{kRuleD, kActionD, 0, uint32_t(first.size())}, Alert{kRuleD, kActionD, 60, uint32_t(dropped.size())}});
    uint32_t produced = run.bench.read(mirror_tests::kMirrorProd) & 0xFFFF;
    if (produced != copies.size())
      run.bench.failures.add(q.name + ": MIRROR_PROD moved from " + std::to_string(copies.size()) + " to " +
                             std::to_string(produced));
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return compare_with_model(run, args);
}

// returns -1 for a test name that is not one of these
int run(const Args& args) {
  if (args.test == "heldcopy-beyond") return test_heldcopy_beyond(args);
  if (args.test == "heldcopy-owed") return test_heldcopy_owed(args);
  if (args.test == "tail-hold") return test_tail_hold(args);
  if (args.test == "split-carry") return test_split_carry(args);
  return -1;
}

}  // namespace heldcopy_cases
