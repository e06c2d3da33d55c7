// Split resends and tail holds across a rule swap (included by top_test.cc)

namespace splitswap_cases {

using flow_tests::segment;
using heldcopy_cases::Counts;
using heldcopy_cases::digits;
using heldcopy_cases::expect_egress;
using heldcopy_cases::Flow;
using heldcopy_cases::put;
using held_cases::model_key;
using held_cases::Run;

constexpr uint16_t kPort = 80;
constexpr uint32_t kHeader = 1, kHeaderOnly = 2;
constexpr uint32_t kContentX = 1, kContentY = 2;
constexpr uint32_t kRuleX = 10, kRuleY = 20, kRuleHeaderOnly = 30;
constexpr uint8_t kAlert = mw::kVerdictPass | mw::kActionAlert;
const std::string kStringX = "quixoticjazz", kStringY = "yodelingkite";

constexpr int kVdtPass = 38, kVdtDropRule = 39, kVdtDropFail = 43, kVdtDropTcp = 54, kTroHeld = 55, kTroReinj = 57;
constexpr int kStTroCopy = 788;
constexpr uint32_t kSwapPending = 2, kActiveBank = 4;

// Bank A alerts on X, bank B on Y and on every packet by header rule 2. Both banks list rule 10
// on X and rule 20 on Y, and only the actions differ, because the rule lists are a pool that
// both banks share. A rule that only passes makes no record and leaves the verdict alone.
mw::RuleSet bank_rules(bool bank_b) {
  mw::RuleSet rules;
  auto header = [&](uint32_t id) {
    mw::HeaderRule h;
    h.id = id;
    h.group = 0;
    h.proto = 6;
    h.dport_low = h.dport_high = kPort;
    rules.headers[id] = h;
  };
  auto rule = [&](uint32_t id, uint32_t content, const std::string& text, uint8_t action) {
    mw::Content c;
    c.id = content;
    c.bytes.assign(text.begin(), text.end());
    c.anchor_class = 8;
    rules.contents[content] = c;
    mw::Rule r;
    r.id = id;
    r.header = kHeader;
    r.action = action;
    r.contents = {mw::ContentRef{content}};
    rules.rules[id] = r;
  };
  header(kHeader);
  rule(kRuleX, kContentX, kStringX, bank_b ? mw::kVerdictPass : kAlert);
  rule(kRuleY, kContentY, kStringY, bank_b ? kAlert : mw::kVerdictPass);
  if (bank_b) {
    header(kHeaderOnly);
    mw::Rule r;
    r.id = kRuleHeaderOnly;
    r.header = kHeaderOnly;
    r.action = kAlert;
    rules.rules[r.id] = r;
  }
  return rules;
}

// Rule versions for the model, one per epoch. A frame from the MAC takes the epoch current at
// its arrival, and a simply held frame the epoch current at its re-injection, which each case
// sets before the frame that starts the drain. The model itself keeps the version of the first
// pass for the copy of a split resend or tail hold.
struct Versions {
  std::vector<mw::RuleSet> banks;
  uint32_t arrival = 0;
  uint32_t reinjection = 0;
  const std::vector<uint8_t>* arriving = nullptr;

  void attach(mw::Model& model) {
    model.use_version(banks[0], 0);
    model.on_decide([this, &model](const uint8_t* frame, size_t) {
      if (model.deciding_kept()) return;
      uint32_t epoch = arriving && frame == arriving->data() ? arrival : reinjection;
      model.use_version(banks[epoch & 1], epoch);
    });
  }
};

// flow STARTs on the mw_ver to mw_rul link with their stamps
class StampLog {
 public:
  struct Start {
    mw::FlowKey key;
    uint32_t seq = 0;
    bool reinjected = false;
    bool split = false;
    bool copy = false;
    uint32_t epoch = 0;
    bool epoch_change = false;
  };

  StampLog() {
    inner_ = tb::link_listener;
    tb::link_listener = [this](const tb::LinkTransfer& t) {
      if (inner_) inner_(t);
      if (!t.record || t.type != tb::link::kRecStart || !t.field(tb::link::kStFlowPkt, 1)) return;
      starts.push_back(Start{tb::link_key(t), uint32_t(t.field(tb::link::kStTcpSeq, 32)),
                             t.field(tb::link::kStReinj, 1) != 0, t.field(tb::link::kStTroSplit, 1) != 0,
                             t.field(kStTroCopy, 1) != 0, uint32_t(t.field(tb::link::kStEpoch, 8)),
                             t.field(tb::link::kStEpochChg, 1) != 0});
    };
  }
  ~StampLog() { tb::link_listener = inner_; }

  const Start* find(const mw::FlowKey& key, uint32_t seq, bool reinjected) const {
    for (const Start& s : starts)
      if (s.key == key && s.seq == seq && s.reinjected == reinjected) return &s;
    return nullptr;
  }

  std::vector<Start> starts;

 private:
  std::function<void(const tb::LinkTransfer&)> inner_;
};

// alert records of a flow, with the header-only flag
struct Record {
  uint32_t rule = 0;
  bool header_only = false;
  uint8_t action = 0;
  uint32_t offset = 0;
  uint32_t length = 0;
  std::array<uint32_t, 5> fields() const { return {rule, uint32_t(header_only), action, offset, length}; }
  bool operator<(const Record& o) const { return fields() < o.fields(); }
  bool operator==(const Record& o) const { return fields() == o.fields(); }
};

void expect_records(Bench& bench, const Flow& flow, std::vector<Record> expected) {
  bench.service_alerts();
  auto le = [](const std::array<uint8_t, 64>& r, size_t at, int count) {
    uint32_t value = 0;
    for (int i = count - 1; i >= 0; i--) value = value << 8 | r[at + size_t(i)];
    return value;
  };
  std::vector<Record> seen;
  for (const auto& r : bench.ring.records) {
    uint32_t src = uint32_t(r[12]) << 24 | uint32_t(r[13]) << 16 | uint32_t(r[14]) << 8 | r[15];
    uint32_t dst = uint32_t(r[28]) << 24 | uint32_t(r[29]) << 16 | uint32_t(r[30]) << 8 | r[31];
    if (src != flow.tcp.src || dst != flow.tcp.dst || le(r, 32, 2) != flow.tcp.sport || le(r, 34, 2) != flow.tcp.dport)
      continue;
    seen.push_back(Record{le(r, 40, 4), (r[37] & 2) != 0, r[44], le(r, 48, 4), le(r, 38, 2)});
  }
  std::sort(seen.begin(), seen.end());
  std::sort(expected.begin(), expected.end());
  if (seen == expected) return;
  auto list = [](const std::vector<Record>& records) {
    std::string text;
    for (const Record& a : records)
      text += (text.empty() ? "" : ", ") + std::string(a.header_only ? "header rule " : "rule ") +
              std::to_string(a.rule) + " action " + std::to_string(a.action) + " offset " + std::to_string(a.offset) +
              " length " + std::to_string(a.length);
    return text.empty() ? std::string("none") : text;
  };
  bench.failures.add(flow.name + ": alert records " + list(seen) + "; expected " + list(expected));
}

struct Case {
  Run& run;
  Versions& versions;
  StampLog& stamps;
  uint32_t epoch = 0;  // current at the arrival of the next frame

  Flow flow(const std::string& name, uint32_t before_n) {
    Flow f(run.bench.rng, name, before_n);
    f.tcp.dport = kPort;
    return f;
  }

  std::vector<uint8_t> send(Flow& f, const std::string& label, int64_t from_n, const std::string& payload) {
    std::vector<uint8_t> frame = segment(f.tcp, uint32_t(int64_t(f.n) + from_n), payload);
    f.frames.push_back({label, frame});
    versions.arriving = &frame;
    run.board.send(frame);
    versions.arriving = nullptr;
    return frame;
  }

  // From here on the re-injection reads wait 2,000 cycles, so the drains that the next frames
  // start come back after the swap.
  void slow_reads() {
    run.bench.dram.latency = 2000;
    versions.reinjection = epoch + 1;
  }

  std::vector<uint8_t> resend(Flow& f, const std::string& label, const std::string& payload) {
    std::vector<uint8_t> frame = segment(f.tcp, f.n, payload);
    f.frames.push_back({label, frame});
    versions.arriving = &frame;
    uint64_t id = run.board.send(frame);
    versions.arriving = nullptr;
    const mw::Outcome& out = run.board.outcome(id);
    if (!out.kept || out.epoch != epoch)
      run.bench.failures.add("setup: " + f.name + ": the model decides the resend " + (out.kept ? "kept" : "not kept") +
                             " under epoch " + std::to_string(out.epoch) + ", expected kept under " +
                             std::to_string(epoch));
    return frame;
  }

  // The swap once the resend's last beat has been taken. SWAP_PENDING must stay set until the
  // resend has left m_axis.
  void swap(const Flow& f, const std::vector<uint8_t>& frame) {
    Bench& bench = run.bench;
    if (!bench.wait_for([&]() { return bench.mac.idle(); }, 20000)) bench.failures.add(f.name + ": the resend was not taken");
    bench.write(tb::reg::kControl, 1);
    epoch++;
    versions.arrival = epoch;
    uint32_t now = bench.read(tb::reg::kEpoch) & 0xFF;
    if (now != epoch)
      bench.failures.add(f.name + ": EPOCH reads " + std::to_string(now) + " after the swap, expected " + std::to_string(epoch));

    uint64_t start = bench.cycle();
    uint32_t status = bench.read(tb::reg::kStatus);
    if (!(status & kSwapPending)) bench.failures.add(f.name + ": SWAP_PENDING is not set after the swap");
    while ((status & kSwapPending) && bench.cycle() - start < 100000) {
      bench.run(16);
      status = bench.read(tb::reg::kStatus);
    }
    uint64_t cleared = bench.cycle();
    auto left = [&]() -> const tb::EgressFrame* {
      for (const tb::EgressFrame& e : bench.egress.frames)
        if (e.bytes == frame) return &e;
      return nullptr;
    };
    if (status & kSwapPending) {
      bench.failures.add(f.name + ": SWAP_PENDING did not clear within 100,000 cycles of the swap");
    } else if (!left() || left()->last_cycle > cleared) {
      bench.failures.add(f.name + ": SWAP_PENDING read 0 " + std::to_string(cleared - start) +
                         " cycles after the swap, before the resend had left m_axis");
    }
    if (!(bench.read(tb::reg::kIrqStatus) & 4)) bench.failures.add(f.name + ": IRQ_STATUS bit 2 is not set after the drain");
    bench.write(tb::reg::kIrqStatus, 4);
    if (((bench.read(tb::reg::kStatus) & kActiveBank) != 0) != bool(epoch & 1))
      bench.failures.add(f.name + ": ACTIVE_BANK does not follow EPOCH");

    // the reads stay slow until the resend has left, however early the swap drained
    if (!bench.wait_for([&]() { return left() != nullptr; }, 100000))
      bench.failures.add(f.name + ": the resend did not leave m_axis within 100,000 cycles of the swap");
    bench.dram.latency = 160;
  }

  // Pass 1 must show the old epoch, or the swap came too early for the case. The held segment
  // ranked ahead of the copy and the copy itself belong to pass 1's drain job, so they keep
  // its stamp and carry no ST_EPOCH_CHG.
  void expect_kept_stamps(const Flow& f, uint32_t held_seq) {
    Bench& bench = run.bench;
    mw::FlowKey key = model_key(f.tcp);
    const StampLog::Start* pass = stamps.find(key, f.n, false);
    uint32_t old_epoch = (epoch - 1) & 0xFF;
    if (!pass || !pass->split) {
      bench.failures.add("setup: " + f.name + ": pass 1 of the resend did not cross the link as a split pass");
    } else if (pass->epoch != old_epoch) {
      bench.failures.add("setup: " + f.name + ": pass 1 is stamped epoch " + std::to_string(pass->epoch) + ", expected " +
                         std::to_string(old_epoch));
    }
    auto check = [&](const StampLog::Start* s, const std::string& what, bool copy) {
      if (!s) {
        bench.failures.add(f.name + ": " + what + " was not re-injected");
        return;
      }
      if (s->copy != copy)
        bench.failures.add(f.name + ": " + what + " carries ST_TRO_COPY " + std::to_string(int(s->copy)));
      if (s->epoch != old_epoch || s->epoch_change)
        bench.failures.add(f.name + ": " + what + " is stamped epoch " + std::to_string(s->epoch) + " with ST_EPOCH_CHG " +
                           std::to_string(int(s->epoch_change)) + ", expected epoch " + std::to_string(old_epoch) +
                           " of pass 1 and no change");
    };
    check(stamps.find(key, held_seq, true), "the held segment", false);
    check(stamps.find(key, f.n, true), "the copy of the resend", true);
  }

  // a held segment of a drain that no kept pass started, re-injected after the swap
  void expect_new_stamp(const Flow& f, uint32_t held_seq) {
    const StampLog::Start* s = stamps.find(model_key(f.tcp), held_seq, true);
    if (!s) run.bench.failures.add(f.name + ": the held segment was not re-injected");
    else if (s->epoch != (epoch & 0xFF))
      run.bench.failures.add(f.name + ": the held segment re-injected after the swap is stamped epoch " +
                             std::to_string(s->epoch) + ", expected " + std::to_string(epoch & 0xFF));
  }
};

// ---------------------------------------------------------------------------------------------
// Next is N and a segment is held when the resend from N arrives with its bytes, and the swap
// follows the resend's last beat. Case 1 is a split resend over N+50 to N+99 with X in pass 1
// and Y in the copy's own bytes, from bank A to B. Case 2 swaps back with Y in pass 1 and X in
// the copy. Case 3 is a tail hold over N+30 to N+89 with X in pass 1, from A to B. In case 4,
// from B to A, Y starts in the held segment and ends in the copy's own bytes, so it is found
// only when the chain that the held segment leaves reaches the copy. The held segment and the
// copy come back in pass 1's drain job, so every frame of the case is decided under pass 1's
// bank. In case 1 flow H's gap closer starts a plain drain just before the resend, whose
// segment with Y comes back after the swap under bank B, and flow G keeps a segment with Y
// held through the swap, which must not wait for it, and closes its gap afterwards.
int test_split_swap(const Args& args) {
  Run run(args, 0);
  Scoreboard& board = run.board;
  Versions versions;
  StampLog stamps;
  Case c{run, versions, stamps};
  try {
    versions.banks = {bank_rules(false), bank_rules(true)};
    if (!run.start(args, versions.banks[0])) return finish(run.bench, args.test);
    versions.banks[0] = run.image.rules;
    mwc::Image image_b = mwc::compile(versions.banks[1], mw_ref::read_h3_table(args.h3), mwc::Options());
    for (const std::string& line : image_b.refused) run.bench.failures.add("compiler refused " + line);
    versions.banks[1] = image_b.rules;
    int active = int(run.bench.read(tb::reg::kStatus) & kActiveBank) >> 2;
    if (active != 0) run.bench.failures.add("setup: bank 1 is active after reset");
    run.bench.program(image_b.writes, active ^ 1);
    versions.attach(board.model());
    run.bench.egress.ready_probability = args.ready;
    std::mt19937_64& rng = run.bench.rng;
    Counts counts;

    // case 1, split resend from A to B, with flows G and H
    counts.take(run.bench);
    Flow f1 = c.flow("split resend from bank A to B", 20);
    Flow g = c.flow("segment held through the swap", 20);
    Flow h = c.flow("plain drain across the swap", 20);
    for (Flow* f : {&f1, &g, &h}) c.send(*f, "N-20..N-1", -20, digits(20, rng));
    run.settle(300);
    std::string held = digits(50, rng);
    c.send(f1, "the held copy N+50..N+99", 50, held);
    std::vector<uint8_t> held_g = c.send(g, "N+30..N+89 with Y", 30, put(digits(60, rng), 10, kStringY));
    std::vector<uint8_t> held_h = c.send(h, "N+30..N+89 with Y", 30, put(digits(60, rng), 10, kStringY));
    run.settle(2000);
    c.slow_reads();
    c.send(h, "the gap closer N..N+29", 0, digits(30, rng));
    std::string payload = put(digits(50, rng), 10, kStringX) + held + put(digits(50, rng), 10, kStringY);
    std::vector<uint8_t> resend1 = c.resend(f1, "the resend N..N+149", payload);
    c.swap(f1, resend1);
    run.settle(2000);
    if (run.bench.counter(kTroHeld) - run.bench.counter(kTroReinj) != 1)
      run.bench.failures.add(g.name + ": the segment is not held after the swap has drained");
    versions.reinjection = c.epoch;
    std::vector<uint8_t> closer_g = c.send(g, "the gap closer N..N+29", 0, digits(30, rng));
    run.settle(3000);
    c.expect_kept_stamps(f1, f1.n + 50);
    c.expect_new_stamp(h, h.n + 30);
    c.expect_new_stamp(g, g.n + 30);
    expect_egress(run.bench, f1, {"N-20..N-1", "the held copy N+50..N+99", "the resend N..N+149"});
    expect_egress(run.bench, g, {"N-20..N-1", "the gap closer N..N+29", "N+30..N+89 with Y"});
    expect_egress(run.bench, h, {"N-20..N-1", "the gap closer N..N+29", "N+30..N+89 with Y"});
    expect_records(run.bench, f1, {Record{kRuleX, false, kAlert, 20, uint32_t(resend1.size())}});
    expect_records(run.bench, g,
                   {Record{kHeaderOnly, true, kAlert, 20, uint32_t(closer_g.size())},
                    Record{kRuleY, false, kAlert, 50, uint32_t(held_g.size())}});
    expect_records(run.bench, h, {Record{kRuleY, false, kAlert, 50, uint32_t(held_h.size())}});
    counts.expect(run.bench, f1.name,
                  {{kVdtPass, 9}, {kVdtDropRule, 0}, {kVdtDropTcp, 0}, {kVdtDropFail, 0}, {kTroHeld, 4}, {kTroReinj, 4}});

    // case 2, split resend from B back to A
    counts.take(run.bench);
    Flow f2 = c.flow("split resend from bank B to A", 20);
    std::vector<uint8_t> first2 = c.send(f2, "N-20..N-1", -20, digits(20, rng));
    run.settle(300);
    held = digits(50, rng);
    std::vector<uint8_t> held2 = c.send(f2, "the held copy N+50..N+99", 50, held);
    run.settle(2000);
    c.slow_reads();
    payload = put(digits(50, rng), 10, kStringY) + held + put(digits(50, rng), 10, kStringX);
    std::vector<uint8_t> resend2 = c.resend(f2, "the resend N..N+149", payload);
    c.swap(f2, resend2);
    run.settle(3000);
    c.expect_kept_stamps(f2, f2.n + 50);
    expect_egress(run.bench, f2, {"N-20..N-1", "the held copy N+50..N+99", "the resend N..N+149"});
    expect_records(run.bench, f2,
                   {Record{kHeaderOnly, true, kAlert, 0, uint32_t(first2.size())},
                    Record{kRuleY, false, kAlert, 20, uint32_t(resend2.size())},
                    Record{kHeaderOnly, true, kAlert, 70, uint32_t(held2.size())},
                    Record{kHeaderOnly, true, kAlert, 120, uint32_t(resend2.size())}});
    counts.expect(run.bench, f2.name,
                  {{kVdtPass, 3}, {kVdtDropRule, 0}, {kVdtDropTcp, 0}, {kVdtDropFail, 0}, {kTroHeld, 2}, {kTroReinj, 2}});

    // case 3, tail hold from A to B
    counts.take(run.bench);
    Flow f3 = c.flow("tail hold from bank A to B", 20);
    c.send(f3, "N-20..N-1", -20, digits(20, rng));
    run.settle(300);
    held = digits(60, rng);
    c.send(f3, "the held copy N+30..N+89", 30, held);
    run.settle(2000);
    c.slow_reads();
    std::vector<uint8_t> resend3 = c.resend(f3, "the resend N..N+89", put(digits(30, rng), 5, kStringX) + held);
    c.swap(f3, resend3);
    run.settle(3000);
    c.expect_kept_stamps(f3, f3.n + 30);
    expect_egress(run.bench, f3, {"N-20..N-1", "the held copy N+30..N+89", "the resend N..N+89"});
    expect_records(run.bench, f3, {Record{kRuleX, false, kAlert, 20, uint32_t(resend3.size())}});
    counts.expect(run.bench, f3.name,
                  {{kVdtPass, 3}, {kVdtDropRule, 0}, {kVdtDropTcp, 0}, {kVdtDropFail, 0}, {kTroHeld, 2}, {kTroReinj, 2}});

    // case 4, Y across the held segment and the copy, from B to A
    counts.take(run.bench);
    Flow f4 = c.flow("string across the held segment and the copy, from bank B to A", 20);
    std::vector<uint8_t> first4 = c.send(f4, "N-20..N-1", -20, digits(20, rng));
    run.settle(300);
    held = digits(40, rng) + kStringY.substr(0, 10);
    std::vector<uint8_t> held4 = c.send(f4, "the held copy N+50..N+99", 50, held);
    run.settle(2000);
    c.slow_reads();
    payload = digits(50, rng) + held + kStringY.substr(10) + digits(48, rng);
    std::vector<uint8_t> resend4 = c.resend(f4, "the resend N..N+149", payload);
    c.swap(f4, resend4);
    run.settle(3000);
    c.expect_kept_stamps(f4, f4.n + 50);
    expect_egress(run.bench, f4, {"N-20..N-1", "the held copy N+50..N+99", "the resend N..N+149"});
    expect_records(run.bench, f4,
                   {Record{kHeaderOnly, true, kAlert, 0, uint32_t(first4.size())},
                    Record{kHeaderOnly, true, kAlert, 70, uint32_t(held4.size())},
                    Record{kRuleY, false, kAlert, 120, uint32_t(resend4.size())}});
    counts.expect(run.bench, f4.name,
                  {{kVdtPass, 3}, {kVdtDropRule, 0}, {kVdtDropTcp, 0}, {kVdtDropFail, 0}, {kTroHeld, 2}, {kTroReinj, 2}});
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    board.model().on_decide(nullptr);
    return finish(run.bench, args.test);
  }
  int result = heldcopy_cases::compare_with_model(run, args);
  board.model().on_decide(nullptr);
  return result;
}

// returns -1 for a test name that is not one of these
int run(const Args& args) {
  if (args.test == "split-swap") return test_split_swap(args);
  return -1;
}

}  // namespace splitswap_cases
