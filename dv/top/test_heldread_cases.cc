// Held frames lost to DRAM error responses on their move or re-injection (included by top_test.cc)

namespace heldread_cases {

using heldcopy_cases::digits;
using heldcopy_cases::expect_egress;
using heldcopy_cases::Flow;
using held_cases::Run;

constexpr uint16_t kPort = 1002;
constexpr int kGroup = 2;
constexpr uint64_t kSlotBytes = 9216, kSlots = 65536;
constexpr uint64_t kLeaveBound = 20000;
constexpr int kSlverr = 2, kDecerr = 3;

constexpr int kPrsFrame = 0, kPrsMacErr = 1, kTroRetrans = 19, kVdtPass = 38, kVdtDropRule = 39, kVdtDropBlocked = 40;
constexpr int kVdtDropFrame = 41, kVdtDropParse = 42, kVdtDropFail = 43, kVdtAlert = 44, kVdtMirror = 45, kHifAlert = 46;
constexpr int kMemReadErr = 52, kMemWriteErr = 53, kVdtDropTcp = 54, kTroHeld = 55, kTroReinj = 57, kTroDefer = 58;
constexpr int kTroDrain = 59, kTroHeldErr = 60, kCsrSwap = 88, kCsrSwapRefused = 89;
constexpr int kVerdicts[] = {38, 39, 40, 41, 42, 43, 54};
const std::map<int, const char*> kNames = {
    {kPrsFrame, "PRS_FRAME"},           {kPrsMacErr, "PRS_MAC_ERR"},   {kTroRetrans, "TRO_RETRANS"},
    {kVdtPass, "VDT_PASS"},             {kVdtDropRule, "VDT_DROP_RULE"}, {kVdtDropBlocked, "VDT_DROP_BLOCKED"},
    {kVdtDropFrame, "VDT_DROP_FRAME"},  {kVdtDropParse, "VDT_DROP_PARSE"}, {kVdtDropFail, "VDT_DROP_FAIL"},
    {kVdtAlert, "VDT_ALERT"},           {kVdtMirror, "VDT_MIRROR"},    {kHifAlert, "HIF_ALERT"},
    {kVdtDropTcp, "VDT_DROP_TCP"},      {kMemReadErr, "MEM_READ_ERR"}, {kMemWriteErr, "MEM_WRITE_ERR"},
    {kTroHeld, "TRO_HELD"},         {kTroReinj, "TRO_REINJ"},     {kTroDefer, "TRO_DEFER"},
    {kTroDrain, "TRO_DRAIN"},       {kTroHeldErr, "TRO_HELD_ERR"}, {kCsrSwap, "CSR_SWAP"},
    {kCsrSwapRefused, "CSR_SWAP_REFUSED"}};

// one header rule of group 2 for TCP to port 1002 and no content rule
mw::RuleSet header_rule() {
  mw::RuleSet rules;
  mw::HeaderRule h;
  h.id = 0;
  h.group = kGroup;
  h.proto = 6;
  h.dport_low = h.dport_high = kPort;
  rules.headers[0] = h;
  return rules;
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

// a frame of a flow sent under its label, with its input index
struct Sent {
  uint64_t id = 0;
  std::vector<uint8_t> bytes;
};

Sent send(Scoreboard& board, Flow& flow, const std::string& label, int64_t from_n, const std::string& payload) {
  Sent s;
  s.bytes = flow.send(board, label, from_n, payload);
  s.id = board.sent() - 1;
  return s;
}

tb::ErrorWindow held_region(int response) {
  tb::DramLayout layout;
  tb::ErrorWindow window;
  window.on = true;
  window.from = layout.held;
  window.to = layout.held + kSlots * kSlotBytes;
  window.response = response;
  return window;
}

// every frame on m_axis was sent at s_axis, and leaves no more often than it was sent
void check_sent_only(Bench& bench, Scoreboard& board) {
  std::map<std::vector<uint8_t>, int> sent;
  for (uint64_t id = 0; id < board.sent(); id++) sent[board.frame(id)]++;
  int shown = 0;
  for (size_t i = 0; i < bench.egress.frames.size(); i++) {
    const tb::EgressFrame& e = bench.egress.frames[i];
    auto it = sent.find(e.bytes);
    if (it != sent.end() && it->second > 0) {
      it->second--;
      continue;
    }
    if (shown++ < 8)
      bench.failures.add("m_axis frame " + std::to_string(i) + " (" + std::to_string(e.bytes.size()) +
                         " bytes, starts " + hex(e.bytes) + ", cycle " + std::to_string(e.last_cycle) + ") " +
                         (it == sent.end() ? "was never sent at s_axis" : "left more often than it was sent"));
  }
  if (shown > 8) bench.failures.add(std::to_string(shown) + " m_axis frames were not sent at s_axis in all");
}

// the frame left m_axis within the bound of its last beat at s_axis
void check_left_within(Bench& bench, const Flow& flow, const Sent& frame, uint64_t bound) {
  std::string name = flow.name + ": " + flow.label(frame.bytes);
  if (frame.id >= bench.mac.end_cycle.size()) {
    bench.failures.add(name + " was never taken at s_axis");
    return;
  }
  uint64_t in = bench.mac.end_cycle[frame.id];
  for (const tb::EgressFrame& e : bench.egress.frames) {
    if (e.bytes != frame.bytes || e.last_cycle < in) continue;
    if (e.last_cycle - in > bound)
      bench.failures.add(name + " left " + std::to_string(e.last_cycle - in) + " cycles after it was taken, beyond " +
                         std::to_string(bound));
    return;
  }
  bench.failures.add(name + " did not leave m_axis within " + std::to_string(bench.cycle() - in) +
                     " cycles of being taken at s_axis");
}

std::vector<std::string> labels(const Flow& flow, const std::vector<Sent>& frames) {
  std::vector<std::string> text;
  for (const Sent& s : frames) text.push_back(flow.label(s.bytes));
  return text;
}

// Frames still held once idle are TRO_HELD - TRO_REINJ - TRO_HELD_ERR, none in these cases, and
// every frame that PRS_FRAME counts has one verdict unless it is held or lost.
void check_accounting(Bench& bench, const std::string& name) {
  std::array<uint64_t, 64> v = bench.counters();
  uint64_t verdicts = 0;
  for (int i : kVerdicts) verdicts += v[size_t(i)];
  std::string text = " (PRS_FRAME " + std::to_string(v[kPrsFrame]) + ", verdicts " + std::to_string(verdicts) +
                     ", TRO_HELD " + std::to_string(v[kTroHeld]) + ", TRO_REINJ " + std::to_string(v[kTroReinj]) +
                     ", TRO_HELD_ERR " + std::to_string(v[kTroHeldErr]) + ")";
  if (v[kTroHeld] < v[kTroReinj] + v[kTroHeldErr]) {
    bench.failures.add(name + ": TRO_REINJ + TRO_HELD_ERR is above TRO_HELD" + text);
    return;
  }
  uint64_t held = v[kTroHeld] - v[kTroReinj] - v[kTroHeldErr];
  if (held)
    bench.failures.add(name + ": " + std::to_string(held) + " frames still held once idle, expected none" + text);
  if (v[kPrsFrame] != verdicts + held + v[kTroHeldErr])
    bench.failures.add(name + ": PRS_FRAME is not the verdicts plus the frames held and lost" + text);
  if (v[kVdtPass] != bench.egress.frames.size())
    bench.failures.add(name + ": VDT_PASS " + std::to_string(v[kVdtPass]) + " but " +
                       std::to_string(bench.egress.frames.size()) + " frames on m_axis");
}

// Four flows each hold N+50 to N+109 behind N to N+19 and close their gaps back to back while
// the DRAM answers after 3,000 cycles, so that the four drains run at once. A drain entry or
// deferred queue left over from the case keeps a frame held.
void probe_drains(Run& run, const std::string& name) {
  std::mt19937_64& rng = run.bench.rng;
  std::vector<Flow> flows;
  std::vector<Sent> first, held;
  for (int k = 0; k < 4; k++) {
    flows.emplace_back(rng, name + ", probe flow " + std::to_string(k), 0);
    first.push_back(send(run.board, flows.back(), "N..N+19", 0, digits(20, rng)));
    run.settle(300);
    held.push_back(send(run.board, flows.back(), "N+50..N+109", 50, digits(60, rng)));
    run.settle(300);
  }
  run.settle(2000);
  run.bench.dram.latency = 3000;
  std::vector<Sent> closers;
  for (Flow& f : flows) closers.push_back(send(run.board, f, "the gap closer N+20..N+49", 20, digits(30, rng)));
  run.settle(0);
  auto drained = [&]() {
    size_t found = 0;
    for (const tb::EgressFrame& e : run.bench.egress.frames)
      for (const Sent& h : held) found += e.bytes == h.bytes;
    return found >= held.size();
  };
  if (!run.bench.wait_for(drained, kLeaveBound))
    run.bench.failures.add(name + ": the four probe drains did not all end within " + std::to_string(kLeaveBound) +
                           " cycles, so a drain entry or a deferred queue was left taken");
  run.bench.dram.latency = 160;
  run.bench.run(2000);
  for (size_t k = 0; k < flows.size(); k++) {
    check_left_within(run.bench, flows[k], held[k], kLeaveBound + 3000);
    expect_egress(run.bench, flows[k], labels(flows[k], {first[k], closers[k], held[k]}));
  }
}

// idle at the end: nothing at the MAC or half-way out, and no frame held
void check_idle(Run& run, const std::string& name) {
  run.bench.run(3000);
  if (!run.bench.mac.idle()) run.bench.failures.add(name + ": frames still wait at s_axis at the end");
  if (run.bench.egress.in_frame()) run.bench.failures.add(name + ": a frame is half-way out of m_axis at the end");
  check_accounting(run.bench, name);
}

// the model takes the frame of the flow with this sequence number as lost at its next re-injection
void lose(Scoreboard& board, const Flow& flow, int64_t from_n) {
  board.model().lose_held(held_cases::model_key(flow.tcp), uint32_t(int64_t(flow.n) + from_n));
}

// Every frame, scan and counter against the model, as in the other held-segment cases. The
// verdict sum of the scoreboard is left out, because it has no term for lost frames, and
// check_accounting stands in for it.
int compare_with_model(Run& run, const Args& args) {
  Bench& bench = run.bench;
  Scoreboard& board = run.board;
  try {
    uint64_t start = bench.cycle();
    while (bench.cycle() - start < 100000 && !(bench.mac.idle() && bench.egress.frames.size() >= board.passes())) {
      bench.run(64);
      if (bench.top()->irq) bench.service_alerts();
    }
    drain(bench, board, 0, true, false);
    board.check_missing();
    board.check_alerts();
    std::array<uint64_t, 64> values = bench.counters();
    const auto& expected = board.model().counters();
    for (int i = 0; i < 64; i++) {
      if (!mw::counter_modelled(i)) continue;
      // a frame lost behind its header beats may be scanned up to its error
      bool lower_bound = board.bad_payloads() && (i == mw::evt::kVerMatch || i == mw::evt::kRulEvent ||
                                                  i == mw::evt::kRulCheck || i == mw::evt::kRulMatch);
      if (lower_bound && values[size_t(i)] >= expected[size_t(i)]) continue;
      if (values[size_t(i)] != expected[size_t(i)])
        bench.failures.add(std::string("counter ") + std::to_string(i) + " " + mw::counter_name(i) + ": expected " +
                           std::to_string(expected[size_t(i)]) + ", read " + std::to_string(values[size_t(i)]));
    }
    if (board.model().held())
      bench.failures.add("the model still holds " + std::to_string(board.model().held()) + " frames at the end");
    run.link.check(bench, board);
    held_cases::check_ordering_counters(bench, board);
    held_cases::check_discontinuities(bench, board, run.log);
    check_sent_only(bench, board);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

// ---------------------------------------------------------------------------------------------
// Five flows each send N to N+19, then N+50 to N+109, which is held, then the gap closer N+20
// to N+49, 3,000 cycles apart, while every read of the held region comes back with SLVERR and
// random data on each beat. Each held frame is lost at its re-injection (TRO_HELD_ERR), its
// drain ends, and the flow waits at N+50. With the DRAM answering normally again, each sender
// resends N+50 to N+109 and sends N+110 to N+149, and all ten must leave within 20,000 cycles.
// Then a sixth flow holds and drains N+50 to N+109 as usual, and a seventh sends one segment.
int test_held_read_err(const Args& args) {
  Run run(args, 0);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  const std::string name = "held read errors";
  std::vector<Flow> flows;
  std::vector<std::vector<Sent>> expected;
  try {
    if (!run.start(args, header_rule())) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    Counts counts;
    counts.take(run.bench);

    // five flows whose held frames read back with errors
    run.bench.dram.read_window = held_region(kSlverr);
    std::vector<std::string> held_bytes;
    for (int k = 0; k < 5; k++) {
      flows.emplace_back(rng, "flow " + std::to_string(k + 1), 0);
      Flow& f = flows.back();
      expected.push_back({send(board, f, "N..N+19", 0, digits(20, rng))});
      run.settle(300);
      held_bytes.push_back(digits(60, rng));
      send(board, f, "N+50..N+109", 50, held_bytes.back());
      lose(board, f, 50);
      run.settle(300);
      expected.back().push_back(send(board, f, "the gap closer N+20..N+49", 20, digits(30, rng)));
      run.settle(3000);
    }
    run.bench.dram.read_window.on = false;
    uint64_t bad_beats = run.bench.dram.read_window.taken;
    if (bad_beats < 5)
      run.bench.failures.add("setup: the DRAM answered " + std::to_string(bad_beats) +
                             " read beats of the held region with SLVERR, at least 5 expected");
    counts.expect(run.bench, name + ", after the errors",
                  {{kTroHeldErr, 5}, {kTroHeld, 5}, {kTroReinj, 0}, {kTroDrain, 5}, {kMemReadErr, 5}, {kVdtPass, 10}});

    // resends and next segments
    std::vector<Sent> after;
    for (size_t k = 0; k < 5; k++) {
      after.push_back(send(board, flows[k], "the resend N+50..N+109", 50, held_bytes[k]));
      expected[k].push_back(after.back());
      run.settle(300);
      after.push_back(send(board, flows[k], "N+110..N+149", 110, digits(40, rng)));
      expected[k].push_back(after.back());
      run.settle(300);
    }
    run.settle(kLeaveBound);
    for (size_t k = 0; k < after.size(); k++) check_left_within(run.bench, flows[k / 2], after[k], kLeaveBound);

    // a sixth flow held and drained as usual, then a seventh flow's first segment
    flows.emplace_back(rng, "flow 6", 0);
    Flow& six = flows.back();
    expected.push_back({send(board, six, "N..N+19", 0, digits(20, rng))});
    run.settle(300);
    Sent held = send(board, six, "N+50..N+109", 50, digits(60, rng));
    run.settle(300);
    expected.back().push_back(send(board, six, "the gap closer N+20..N+49", 20, digits(30, rng)));
    Sent next = send(board, six, "N+110..N+149", 110, digits(40, rng));
    expected.back().push_back(held);
    expected.back().push_back(next);
    flows.emplace_back(rng, "flow 7", 0);
    expected.push_back({send(board, flows.back(), "N..N+19", 0, digits(20, rng))});
    run.settle(kLeaveBound);
    check_left_within(run.bench, six, held, kLeaveBound);
    check_left_within(run.bench, six, next, kLeaveBound);
    check_left_within(run.bench, flows.back(), expected.back()[0], kLeaveBound);

    for (size_t k = 0; k < flows.size(); k++) expect_egress(run.bench, flows[k], labels(flows[k], expected[k]));
    counts.expect(run.bench, name,
                  {{kTroHeldErr, 5}, {kTroHeld, 6}, {kTroReinj, 1}, {kTroDrain, 6}, {kMemReadErr, 5},
                   {kMemWriteErr, 0}, {kVdtPass, 25}, {kPrsFrame, 30}, {kTroRetrans, 0}});
    check_accounting(run.bench, name);
    probe_drains(run, name);
    check_idle(run, name);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
  }
  return compare_with_model(run, args);
}

// ---------------------------------------------------------------------------------------------
// A write error on a hold move, once with SLVERR and once with DECERR. The flow holds N+50 to
// N+109, whose move gets the error on B, and N+150 to N+209. The gap closer N+20 to N+49 drains
// both: the first is lost at its re-injection and the second comes back beyond next and is held
// again. The sender's resend of N+50 to N+109 and N+110 to N+149 then drain it as usual.
int test_held_write_err(const Args& args) {
  Run run(args, 0);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  tb::Dram& dram = run.bench.dram;
  tb::DramLayout layout;
  try {
    if (!run.start(args, header_rule())) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    for (int response : {kSlverr, kDecerr}) {
      Counts counts;
      counts.take(run.bench);
      Flow f(rng, response == kSlverr ? "hold move with SLVERR" : "hold move with DECERR", 0);
      std::vector<Sent> expected = {send(board, f, "N..N+19", 0, digits(20, rng))};
      run.settle(300);

      // the error goes to the first burst into the held region alone
      dram.write_window = held_region(response);
      dram.on_write = [&](uint64_t address, int) {
        if (address >= layout.held && address < layout.held + kSlots * kSlotBytes) dram.write_window.on = false;
      };
      std::string lost = digits(60, rng);
      send(board, f, "N+50..N+109", 50, lost);
      lose(board, f, 50);
      run.settle(300);
      dram.on_write = nullptr;
      dram.write_window.on = false;
      if (dram.write_window.taken != 1)
        run.bench.failures.add("setup: " + f.name + ": " + std::to_string(dram.write_window.taken) +
                               " write bursts got the error, expected 1");
      Sent later = send(board, f, "N+150..N+209", 150, digits(60, rng));
      run.settle(300);
      expected.push_back(send(board, f, "the gap closer N+20..N+49", 20, digits(30, rng)));
      run.settle(3000);
      counts.expect(run.bench, f.name + ", after the drain",
                    {{kTroHeldErr, 1}, {kMemWriteErr, 1}, {kTroHeld, 3}, {kTroReinj, 1}, {kTroDrain, 1}, {kVdtPass, 2}});

      Sent resend = send(board, f, "the resend N+50..N+109", 50, lost);
      run.settle(300);
      Sent next = send(board, f, "N+110..N+149", 110, digits(40, rng));
      run.settle(3000);
      Sent last = send(board, f, "N+210..N+249", 210, digits(40, rng));
      run.settle(3000);
      for (const Sent& s : {resend, next, later, last}) {
        expected.push_back(s);
        check_left_within(run.bench, f, s, kLeaveBound);
      }
      expect_egress(run.bench, f, labels(f, expected));
      counts.expect(run.bench, f.name,
                    {{kTroHeldErr, 1}, {kMemWriteErr, 1}, {kMemReadErr, 0}, {kTroHeld, 3}, {kTroReinj, 2},
                     {kTroDrain, 2}, {kVdtPass, 6}, {kPrsFrame, 7}});
      check_accounting(run.bench, f.name);
    }
    probe_drains(run, "hold moves with write errors");
    check_idle(run, "hold moves with write errors");
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
  }
  return compare_with_model(run, args);
}

// ---------------------------------------------------------------------------------------------
// STARTs on the mw_ver to mw_rul link that carry ST_TRO_COPY, by flow and sequence number
class CopyMarks {
 public:
  static constexpr int kStTroCopy = 788;

  CopyMarks() {
    inner_ = tb::link_listener;
    tb::link_listener = [this](const tb::LinkTransfer& t) {
      if (inner_) inner_(t);
      if (t.record && t.type == tb::link::kRecStart && t.field(tb::link::kStFlowPkt, 1) && t.field(kStTroCopy, 1))
        marks_.push_back({tb::link_key(t), uint32_t(t.field(tb::link::kStTcpSeq, 32))});
    };
  }
  ~CopyMarks() { tb::link_listener = inner_; }

  size_t count(const Flow& flow, int64_t from_n) const {
    mw::FlowKey key = held_cases::model_key(flow.tcp);
    uint32_t seq = uint32_t(int64_t(flow.n) + from_n);
    return size_t(std::count_if(marks_.begin(), marks_.end(), [&](const auto& m) { return m.first == key && m.second == seq; }));
  }

 private:
  std::vector<std::pair<mw::FlowKey, uint32_t>> marks_;
  std::function<void(const tb::LinkTransfer&)> inner_;
};

// A swap to the same rules in the other bank, which must complete within the bound
void swap_banks(Run& run, const std::string& name) {
  uint32_t status = run.bench.read(tb::reg::kStatus);
  if (status & 2) run.bench.failures.add(name + ": SWAP_PENDING is set before the swap");
  run.bench.program(run.image.writes, int((status >> 2) & 1) ^ 1);
  uint64_t swaps = run.bench.counter(kCsrSwap), refused = run.bench.counter(kCsrSwapRefused);
  run.bench.write(tb::reg::kControl, 1);
  uint64_t asked = run.bench.cycle();
  while ((run.bench.read(tb::reg::kStatus) & 2) && run.bench.cycle() - asked < kLeaveBound) run.bench.run(32);
  if (run.bench.read(tb::reg::kStatus) & 2)
    run.bench.failures.add(name + ": SWAP_PENDING did not clear within " + std::to_string(kLeaveBound) +
                           " cycles of a swap requested after the loss");
  if (run.bench.counter(kCsrSwap) != swaps + 1 || run.bench.counter(kCsrSwapRefused) != refused)
    run.bench.failures.add(name + ": CSR_SWAP counted " + std::to_string(run.bench.counter(kCsrSwap) - swaps) +
                           " and CSR_SWAP_REFUSED " + std::to_string(run.bench.counter(kCsrSwapRefused) - refused) +
                           ", expected 1 and 0");
  if ((run.bench.read(tb::reg::kEpoch) & 0xFF) != 1) run.bench.failures.add(name + ": EPOCH is not 1 after the swap");
  run.bench.write(tb::reg::kIrqStatus, 4);
}

// A split resend whose copy is lost, on two flows. Next is N and N+50 to N+99 is held when the
// resend N to N+149 arrives with the held copy's bytes. Pass 1 scans N to N+49 and holds the
// frame, whose move we watch so that only the copy's re-injection read comes back with SLVERR.
// The held copy passes and the copy is lost. The sender's next copy of the resend passes from
// N+100, sent once the drain has ended on the first flow and right behind the resend on the
// second, where it waits in the deferred queue and must not take the lost copy's ST_TRO_COPY.
// A swap requested afterwards must complete, because the lost copies no longer count under
// their epoch, and a frame of each flow after the swap passes under the new bank.
int test_split_copy_lost(const Args& args) {
  Run run(args, 0);
  CopyMarks marks;
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  tb::Dram& dram = run.bench.dram;
  tb::DramLayout layout;
  std::vector<Flow> flows;
  std::vector<std::vector<Sent>> expected;
  try {
    if (!run.start(args, header_rule())) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    Counts total;
    total.take(run.bench);
    for (bool deferred : {false, true}) {
      Counts counts;
      counts.take(run.bench);
      flows.emplace_back(rng, deferred ? "lost split copy, next copy deferred" : "lost split copy", 20);
      Flow& p = flows.back();
      expected.push_back({send(board, p, "N-20..N-1", -20, digits(20, rng))});
      run.settle(300);
      std::string held = digits(50, rng);
      expected.back().push_back(send(board, p, "the held copy N+50..N+99", 50, held));
      run.settle(2000);

      // the read window covers the slot that the resend's move writes
      dram.read_window = tb::ErrorWindow();
      dram.on_write = [&](uint64_t address, int beats) {
        if (address < layout.held || address >= layout.held + kSlots * kSlotBytes) return;
        dram.read_window.on = true;
        dram.read_window.from = address;
        dram.read_window.to = address + uint64_t(beats) * 64;
        dram.read_window.response = kSlverr;
        dram.on_write = nullptr;
      };
      std::string resend = digits(50, rng) + held + digits(50, rng);
      lose(board, p, 0);
      send(board, p, "the resend N..N+149", 0, resend);
      Sent again;
      if (deferred) again = send(board, p, "the second resend N..N+149", 0, resend);
      run.settle(4000);
      dram.on_write = nullptr;
      dram.read_window.on = false;
      if (dram.read_window.taken == 0)
        run.bench.failures.add("setup: " + p.name + ": no re-injection read of the resend's slot came back with SLVERR");
      if (deferred && run.bench.counters()[kTroDefer] == counts.before[kTroDefer])
        run.bench.failures.add("setup: " + p.name + ": the second resend was not deferred behind the drain");
      if (!deferred) {
        counts.expect(run.bench, p.name + ", after the drain",
                      {{kTroHeldErr, 1}, {kTroHeld, 2}, {kTroReinj, 1}, {kTroDrain, 1}, {kMemReadErr, 1}, {kVdtPass, 2}});
        again = send(board, p, "the second resend N..N+149", 0, resend);
        run.settle(3000);
      }
      expected.back().push_back(again);
      check_left_within(run.bench, p, again, kLeaveBound);
      if (marks.count(p, 0))
        run.bench.failures.add(p.name + ": " + std::to_string(marks.count(p, 0)) +
                               " STARTs at N carried ST_TRO_COPY, and the only copy was lost");
      counts.expect(run.bench, p.name,
                    {{kTroHeldErr, 1}, {kTroHeld, 2}, {kTroReinj, 1}, {kTroDrain, 1}, {kMemReadErr, 1}, {kVdtPass, 3},
                     {kPrsFrame, 4}});
    }

    swap_banks(run, "lost split copies");

    for (size_t k = 0; k < flows.size(); k++) {
      Sent next = send(board, flows[k], "N+150..N+249", 150, digits(100, rng));
      expected[k].push_back(next);
      run.settle(3000);
      check_left_within(run.bench, flows[k], next, kLeaveBound);
      expect_egress(run.bench, flows[k], labels(flows[k], expected[k]));
    }
    total.expect(run.bench, "lost split copies",
                 {{kTroHeldErr, 2}, {kTroHeld, 4}, {kTroReinj, 2}, {kTroDrain, 2}, {kMemReadErr, 2}, {kVdtPass, 8},
                  {kPrsFrame, 10}});
    check_accounting(run.bench, "lost split copies");
    probe_drains(run, "lost split copies");
    check_idle(run, "lost split copies");
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
  }
  return compare_with_model(run, args);
}

// ---------------------------------------------------------------------------------------------
// Read errors behind the header beats

constexpr int kHeaderBeats = 4, kFstatLost = 5;
constexpr uint32_t kMarker = 1;
const std::string kMarkerText = "lostbeatmarker";

// the header rule of group 2 with one string that alerts and passes
mw::RuleSet marker_rules() {
  mw::RuleSet rules = header_rule();
  mw::Content c;
  c.id = kMarker;
  c.bytes.assign(kMarkerText.begin(), kMarkerText.end());
  c.anchor_class = 8;
  rules.contents[kMarker] = c;
  mw::Rule r;
  r.id = kMarker;
  r.header = 0;
  r.action = mw::kVerdictPass | mw::kActionAlert;
  r.contents = {mw::ContentRef{kMarker}};
  rules.rules[kMarker] = r;
  return rules;
}

// Puts the read window over beats first to last of the next frame moved into the held region.
// The move writes a frame's cells in order from the slot base, so its first burst names the slot.
struct SlotWindow {
  tb::DramLayout layout;
  uint64_t slot = 0;
  bool seen = false;

  void arm(tb::Dram& dram, int first, int last, int response) {
    dram.read_window = tb::ErrorWindow();
    seen = false;
    dram.on_write = [this, &dram, first, last, response](uint64_t address, int) {
      if (seen || address < layout.held || address >= layout.held + kSlots * kSlotBytes) return;
      seen = true;
      slot = address;
      dram.read_window.on = true;
      dram.read_window.from = address + uint64_t(first) * 64;
      dram.read_window.to = address + uint64_t(last + 1) * 64;
      dram.read_window.response = response;
    };
  }

  // the window off, and whether the move and the read went as the case needs
  void disarm(Bench& bench, const std::string& name, int beats) {
    bench.dram.on_write = nullptr;
    bench.dram.read_window.on = false;
    if (!seen) {
      bench.failures.add("setup: " + name + ": the held frame was never moved into the held region");
      return;
    }
    if ((slot - layout.held) % kSlotBytes)
      bench.failures.add("setup: " + name + ": the first burst of the hold move is not at a slot base");
    if (bench.dram.read_window.taken != uint64_t(beats))
      bench.failures.add("setup: " + name + ": " + std::to_string(bench.dram.read_window.taken) +
                         " read beats got the error, expected " + std::to_string(beats));
  }
};

// Flow packets on the mw_ver to mw_rul link with their END status and content events
class LinkPackets {
 public:
  struct Packet {
    mw::FlowKey key;
    uint32_t seq = 0;
    bool reinjected = false;
    bool copy = false;
    int status = -1;
    size_t events = 0;
  };

  LinkPackets() {
    inner_ = tb::link_listener;
    tb::link_listener = [this](const tb::LinkTransfer& t) {
      if (inner_) inner_(t);
      take(t);
    };
  }
  ~LinkPackets() { tb::link_listener = inner_; }

  std::vector<Packet> find(const Flow& flow, int64_t from_n) const {
    mw::FlowKey key = held_cases::model_key(flow.tcp);
    uint32_t seq = uint32_t(int64_t(flow.n) + from_n);
    std::vector<Packet> found;
    for (const Packet& p : packets_)
      if (p.key == key && p.seq == seq) found.push_back(p);
    return found;
  }

 private:
  void take(const tb::LinkTransfer& t) {
    if (t.record && t.type == tb::link::kRecStart) {
      open_ = t.field(tb::link::kStFlowPkt, 1) != 0;
      if (!open_) return;
      Packet p;
      p.key = tb::link_key(t);
      p.seq = uint32_t(t.field(tb::link::kStTcpSeq, 32));
      p.reinjected = t.field(tb::link::kStReinj, 1) != 0;
      p.copy = t.field(CopyMarks::kStTroCopy, 1) != 0;
      packets_.push_back(p);
    } else if (t.event && open_) {
      packets_.back().events++;
    } else if (t.record && t.type == tb::link::kRecEnd && open_) {
      packets_.back().status = int(t.field(tb::link::kEnStatus, 3));
      open_ = false;
    }
  }

  std::vector<Packet> packets_;
  bool open_ = false;
  std::function<void(const tb::LinkTransfer&)> inner_;
};

// A frame lost behind its header beats reaches the link once, re-injected and ended with
// FSTAT_LOST. One lost on a header beat or on its move never reaches it.
void check_lost_on_link(Bench& bench, const LinkPackets& link, const Flow& flow, int64_t from_n, bool late) {
  std::vector<LinkPackets::Packet> found;
  for (const LinkPackets::Packet& p : link.find(flow, from_n))
    if (p.reinjected) found.push_back(p);
  if (!late) {
    if (!found.empty())
      bench.failures.add(flow.name + ": the frame lost on a header beat crossed the mw_ver to mw_rul link " +
                         std::to_string(found.size()) + " times");
    return;
  }
  if (found.size() != 1 || found[0].status != kFstatLost) {
    bench.failures.add("setup: " + flow.name + ": the lost frame crossed the mw_ver to mw_rul link " +
                       std::to_string(found.size()) + " times" +
                       (found.empty() ? "" : ", ending with status " + std::to_string(found[0].status)) +
                       ", expected once with FSTAT_LOST");
    return;
  }
  printf("%s: lost frame on the link with %zu content events\n", flow.name.c_str(), found[0].events);
}

// the model took the mark of exactly this frame
void check_model_lost(Bench& bench, Scoreboard& board, const std::string& name, const Sent& frame, bool copy) {
  std::vector<mw::Outcome> lost = board.model().lost();
  if (lost.size() != 1 || lost[0].packet != frame.id || lost[0].copy != copy || lost[0].kept != copy)
    bench.failures.add("setup: " + name + ": the model lost " + std::to_string(lost.size()) +
                       " frames, expected frame " + std::to_string(frame.id) + " alone");
}

// Each case is one flow that sends N to N+19, holds a frame at N+50 with the marker string in
// its beat 1, and closes the gap with N+20 to N+49 while the held slot's read has errors on
// the listed beats. The resend of the frame and the segment after it must then pass in order.
struct LateCase {
  std::string name;
  size_t frame_bytes;
  int first;  // error beats, 64 bytes each from beat 0
  int last;
  int response;
};

int test_held_read_late(const Args& args) {
  Run run(args, 0);
  LinkPackets link;
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  tb::Dram& dram = run.bench.dram;
  SlotWindow window;
  std::vector<Flow> flows;
  try {
    if (!run.start(args, marker_rules())) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;

    auto beats = [](size_t bytes) { return int((bytes + 63) / 64); };
    const std::vector<LateCase> cases = {
        {"beats 4 to 140 of a 9,000-byte frame", 9000, 4, beats(9000) - 1, kSlverr},
        {"beat 8 of a 1,000-byte frame", 1000, 8, 8, kDecerr},
        {"the last beat of a 600-byte frame", 600, beats(600) - 1, beats(600) - 1, kSlverr},
        {"beat 4 of a 600-byte frame", 600, 4, 4, kDecerr},
        {"beat 3 of a 600-byte frame", 600, 3, 3, kSlverr}};
    for (const LateCase& c : cases) {
      bool late = c.first >= kHeaderBeats;
      Counts counts;
      counts.take(run.bench);
      flows.emplace_back(rng, c.name, 0);
      Flow& f = flows.back();
      Sent first = send(board, f, "N..N+19", 0, digits(20, rng));
      run.settle(300);

      // the held frame, its marker ahead of every error beat
      size_t payload = c.frame_bytes - 54;
      std::string held = heldcopy_cases::put(digits(payload, rng), 40, kMarkerText);
      std::string held_label = "N+50..N+" + std::to_string(49 + payload);
      window.arm(dram, c.first, c.last, c.response);
      Sent lost = send(board, f, held_label, 50, held);
      lose(board, f, 50);
      if (late) board.mark_bad_payload();
      run.settle(2000);
      Sent closer = send(board, f, "the gap closer N+20..N+49", 20, digits(30, rng));
      run.settle(3000);
      window.disarm(run.bench, f.name, c.last - c.first + 1);
      check_model_lost(run.bench, board, f.name, lost, false);
      check_lost_on_link(run.bench, link, f, 50, late);
      counts.expect(run.bench, f.name + ", after the drain",
                    {{kTroHeldErr, 1}, {kTroHeld, 1}, {kTroReinj, 0}, {kTroDrain, 1},
                     {kMemReadErr, dram.read_window.bursts}, {kMemWriteErr, 0}, {kPrsFrame, 3}, {kPrsMacErr, 0},
                     {kVdtPass, 2}, {kVdtDropRule, 0}, {kVdtDropBlocked, 0}, {kVdtDropFrame, 0}, {kVdtDropParse, 0},
                     {kVdtDropFail, 0}, {kVdtDropTcp, 0}, {kVdtAlert, 0}, {kVdtMirror, 0}, {kHifAlert, 0}});

      // resend and the next segment
      Sent resend = send(board, f, "the resend " + held_label, 50, held);
      run.settle(300);
      int64_t end = int64_t(50 + payload);
      Sent next = send(board, f, "N+" + std::to_string(end) + "..N+" + std::to_string(end + 39), end, digits(40, rng));
      run.settle(3000);
      check_left_within(run.bench, f, resend, kLeaveBound);
      check_left_within(run.bench, f, next, kLeaveBound);
      expect_egress(run.bench, f, labels(f, {first, closer, resend, next}));
      counts.expect(run.bench, f.name,
                    {{kTroHeldErr, 1}, {kTroHeld, 1}, {kTroReinj, 0}, {kTroDrain, 1}, {kTroRetrans, 0},
                     {kPrsFrame, 5}, {kVdtPass, 4}, {kVdtDropFrame, 0}, {kVdtAlert, 1}});
      check_accounting(run.bench, f.name);
      probe_drains(run, f.name);
    }

    // a split resend whose copy is lost on its last beat
    Counts counts;
    counts.take(run.bench);
    flows.emplace_back(rng, "split copy lost on its last beat", 20);
    Flow& p = flows.back();
    std::vector<Sent> expected = {send(board, p, "N-20..N-1", -20, digits(20, rng))};
    run.settle(300);
    std::string held = digits(50, rng);
    expected.push_back(send(board, p, "the held copy N+50..N+99", 50, held));
    run.settle(2000);

    // 546 bytes from N make a 600-byte frame, its marker in beat 2 beyond the held copy
    std::string resend = digits(50, rng) + held + heldcopy_cases::put(digits(446, rng), 10, kMarkerText);
    window.arm(dram, beats(600) - 1, beats(600) - 1, kSlverr);
    lose(board, p, 0);
    board.mark_bad_payload();
    Sent first_resend = send(board, p, "the resend N..N+545", 0, resend);
    run.settle(4000);
    window.disarm(run.bench, p.name, 1);
    check_model_lost(run.bench, board, p.name, first_resend, true);
    check_lost_on_link(run.bench, link, p, 0, true);
    counts.expect(run.bench, p.name + ", after the drain",
                  {{kTroHeldErr, 1}, {kTroHeld, 2}, {kTroReinj, 1}, {kTroDrain, 1},
                   {kMemReadErr, dram.read_window.bursts}, {kVdtPass, 2}, {kVdtDropFrame, 0}, {kVdtAlert, 0},
                   {kHifAlert, 0}});
    Sent again = send(board, p, "the second resend N..N+545", 0, resend);
    run.settle(3000);
    expected.push_back(again);
    check_left_within(run.bench, p, again, kLeaveBound);
    for (const LinkPackets::Packet& packet : link.find(p, 0))
      if (packet.copy && !(packet.reinjected && packet.status == kFstatLost))
        run.bench.failures.add(p.name + ": a START at N other than the lost copy carried ST_TRO_COPY");
    counts.expect(run.bench, p.name,
                  {{kTroHeldErr, 1}, {kTroHeld, 2}, {kTroReinj, 1}, {kTroDrain, 1}, {kPrsFrame, 4}, {kVdtPass, 3},
                   {kVdtAlert, 1}});

    // the swap that the lost copy must not hold up
    swap_banks(run, p.name);
    Sent after = send(board, p, "N+546..N+645", 546, digits(100, rng));
    expected.push_back(after);
    run.settle(3000);
    check_left_within(run.bench, p, after, kLeaveBound);
    expect_egress(run.bench, p, labels(p, expected));
    check_accounting(run.bench, p.name);
    probe_drains(run, p.name);
    check_idle(run, "late read errors");
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
  }
  return compare_with_model(run, args);
}

// returns -1 for a test name that is not one of these
int run(const Args& args) {
  if (args.test == "held-read-err") return test_held_read_err(args);
  if (args.test == "held-write-err") return test_held_write_err(args);
  if (args.test == "split-copy-lost") return test_split_copy_lost(args);
  if (args.test == "held-read-late") return test_held_read_late(args);
  return -1;
}

}  // namespace heldread_cases
