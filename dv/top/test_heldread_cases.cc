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

constexpr int kPrsFrame = 0, kTroRetrans = 19, kVdtPass = 38, kMemReadErr = 52, kMemWriteErr = 53, kTroHeld = 55;
constexpr int kTroReinj = 57, kTroDefer = 58, kTroDrain = 59, kTroHeldErr = 60, kCsrSwap = 88, kCsrSwapRefused = 89;
constexpr int kVerdicts[] = {38, 39, 40, 41, 42, 43, 54};
const std::map<int, const char*> kNames = {
    {kPrsFrame, "PRS_FRAME"},       {kTroRetrans, "TRO_RETRANS"}, {kVdtPass, "VDT_PASS"},
    {39, "VDT_DROP_RULE"},          {40, "VDT_DROP_BLOCKED"},     {41, "VDT_DROP_FRAME"},
    {42, "VDT_DROP_PARSE"},         {43, "VDT_DROP_FAIL"},        {54, "VDT_DROP_TCP"},
    {kMemReadErr, "MEM_READ_ERR"},  {kMemWriteErr, "MEM_WRITE_ERR"}, {kTroHeld, "TRO_HELD"},
    {kTroReinj, "TRO_REINJ"},       {kTroDefer, "TRO_DEFER"},     {kTroDrain, "TRO_DRAIN"},     {kTroHeldErr, "TRO_HELD_ERR"},
    {kCsrSwap, "CSR_SWAP"},         {kCsrSwapRefused, "CSR_SWAP_REFUSED"}};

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
    for (int i = 0; i < 64; i++)
      if (mw::counter_modelled(i) && values[size_t(i)] != expected[size_t(i)])
        bench.failures.add(std::string("counter ") + std::to_string(i) + " " + mw::counter_name(i) + ": expected " +
                           std::to_string(expected[size_t(i)]) + ", read " + std::to_string(values[size_t(i)]));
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

    // a swap to the same rules in the other bank
    uint32_t status = run.bench.read(tb::reg::kStatus);
    if (status & 2) run.bench.failures.add("lost split copies: SWAP_PENDING is set before the swap");
    run.bench.program(run.image.writes, int((status >> 2) & 1) ^ 1);
    uint64_t swaps = run.bench.counter(kCsrSwap), refused = run.bench.counter(kCsrSwapRefused);
    run.bench.write(tb::reg::kControl, 1);
    uint64_t asked = run.bench.cycle();
    while ((run.bench.read(tb::reg::kStatus) & 2) && run.bench.cycle() - asked < kLeaveBound) run.bench.run(32);
    if (run.bench.read(tb::reg::kStatus) & 2)
      run.bench.failures.add("lost split copies: SWAP_PENDING did not clear within " + std::to_string(kLeaveBound) +
                             " cycles of a swap requested after the copies were lost");
    if (run.bench.counter(kCsrSwap) != swaps + 1 || run.bench.counter(kCsrSwapRefused) != refused)
      run.bench.failures.add("lost split copies: CSR_SWAP counted " + std::to_string(run.bench.counter(kCsrSwap) - swaps) +
                             " and CSR_SWAP_REFUSED " + std::to_string(run.bench.counter(kCsrSwapRefused) - refused) +
                             ", expected 1 and 0");
    if ((run.bench.read(tb::reg::kEpoch) & 0xFF) != 1)
      run.bench.failures.add("lost split copies: EPOCH is not 1 after the swap");
    run.bench.write(tb::reg::kIrqStatus, 4);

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

// returns -1 for a test name that is not one of these
int run(const Args& args) {
  if (args.test == "held-read-err") return test_held_read_err(args);
  if (args.test == "held-write-err") return test_held_write_err(args);
  if (args.test == "split-copy-lost") return test_split_copy_lost(args);
  return -1;
}

}  // namespace heldread_cases
