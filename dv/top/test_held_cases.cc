// Owed drains, hold timeouts and the drain rate at the top (included by top_test.cc)

namespace held_cases {

using namespace flow_tests;

constexpr size_t kJumbo = 8946;  // payload of a 9,000-byte frame
constexpr int kCounterMiss = 11, kCounterHeld = 55, kCounterReinj = 57, kCounterDrain = 59, kCounterTimeout = 61;

// flow STARTs on the mw_ver to mw_rul link in their order, beside the LinkOrder checks
class LinkLog {
 public:
  struct Start {
    mw::FlowKey key;
    uint32_t seq = 0;
    bool reinjected = false;
    bool discontinuity = false;
    bool split = false;
    int action = 0;
  };

  LinkLog() {
    inner_ = tb::link_listener;
    tb::link_listener = [this](const tb::LinkTransfer& t) {
      if (inner_) inner_(t);
      take(t);
    };
  }
  ~LinkLog() { tb::link_listener = inner_; }

  // position of the first or last START of a frame, -1 when it never crossed
  int64_t find(const mw::FlowKey& key, uint32_t seq, bool reinjected, bool last = false) const {
    int64_t found = -1;
    for (size_t i = 0; i < starts.size(); i++) {
      const Start& s = starts[i];
      if (!(s.key == key) || s.seq != seq || s.reinjected != reinjected) continue;
      found = int64_t(i);
      if (!last) break;
    }
    return found;
  }

  std::vector<Start> starts;

 private:
  void take(const tb::LinkTransfer& t) {
    if (!t.record || t.type != tb::link::kRecStart || !t.field(tb::link::kStFlowPkt, 1)) return;
    Start s;
    s.key = tb::link_key(t);
    s.seq = uint32_t(t.field(tb::link::kStTcpSeq, 32));
    s.reinjected = t.field(tb::link::kStReinj, 1) != 0;
    s.discontinuity = t.field(tb::link::kStTroDisc, 1) != 0;
    s.action = int(t.field(tb::link::kStTroAct, 3));
    s.split = t.field(tb::link::kStTroSplit, 1) != 0;
    starts.push_back(s);
  }

  std::function<void(const tb::LinkTransfer&)> inner_;
};

mw::FlowKey model_key(const TcpFlow& f) {
  mw::FlowKey key;
  mw_ref::FlowKey ref = ref_key(f);
  key.src = ref.src;
  key.dst = ref.dst;
  key.sport = ref.sport;
  key.dport = ref.dport;
  key.proto = 6;
  return key;
}

// Four flows hold four jumbo segments each behind a 100-byte gap. Their gap closers start four
// drains of about 36 KB each, which keep every drain entry taken for thousands of cycles.
struct BusyDrains {
  std::vector<TcpFlow> flows;
  std::vector<uint32_t> first;

  void hold(Scoreboard& board, std::mt19937_64& rng, uint16_t port) {
    for (int k = 0; k < 4; k++) {
      flows.push_back(random_flow(rng, port));
      board.send(tcp_frame(flows.back(), 60, rng, 0x02));
      first.push_back(flows.back().seq);
    }
    for (size_t k = 0; k < 4; k++)
      for (uint32_t j = 0; j < 4; j++)
        board.send(segment(flows[k], first[k] + 100 + uint32_t(kJumbo) * j, filler(kJumbo, rng)));
  }

  void close(Scoreboard& board, std::mt19937_64& rng) {
    for (size_t k = 0; k < 4; k++) board.send(segment(flows[k], first[k], filler(100, rng)));
  }

  // A frame decided while each busy flow's gap closer had passed and its last re-injected
  // frame had not found every drain entry taken. The link keeps mw_tro's decision order.
  void check_taken(Bench& bench, const LinkLog& log, const TcpFlow& f, uint32_t seq, const std::string& what) const {
    int64_t at = log.find(model_key(f), seq, false);
    if (at < 0) {
      bench.failures.add("setup: " + what + " never crossed the mw_ver to mw_rul link");
      return;
    }
    for (size_t k = 0; k < 4; k++) {
      int64_t closer = log.find(model_key(flows[k]), first[k], false);
      int64_t last = log.find(model_key(flows[k]), first[k] + 100 + uint32_t(kJumbo) * 3, true, true);
      if (closer < 0 || last < 0 || closer > at || last < at)
        bench.failures.add("setup: " + what + " was not decided while busy flow " + std::to_string(k) +
                           " drained (link positions " + std::to_string(closer) + ", " + std::to_string(at) + ", " +
                           std::to_string(last) + "), so the case did not find four drains running");
    }
  }
};

// the next byte the model expects, as a sequence number
uint32_t model_next(Scoreboard& board, const TcpFlow& f) {
  const mw::Flow* flow = board.model().flow(model_key(f));
  return flow ? flow->base_seq + uint32_t(flow->next) : f.seq;
}

// the ordering counters, which the model predicts for these cases
void check_ordering_counters(Bench& bench, Scoreboard& board) {
  std::array<uint64_t, 64> values = bench.counters();
  const auto& expected = board.model().counters();
  for (int i : {mw::evt::kTroInOrder, mw::evt::kTroRetrans, mw::evt::kTroAnomaly, mw::evt::kTroOoo,
                mw::evt::kTroFailOpen, mw::evt::kTroFailClosed})
    if (values[size_t(i)] != expected[size_t(i)])
      bench.failures.add(std::string("counter ") + mw::counter_name(i) + ": expected " +
                         std::to_string(expected[size_t(i)]) + ", read " + std::to_string(values[size_t(i)]));

  // a drain that takes owed frames alone must not send the other held frames round again
  if (values[kCounterHeld] != board.model().holds_made())
    bench.failures.add("TRO_HELD: expected " + std::to_string(board.model().holds_made()) + ", read " +
                       std::to_string(values[kCounterHeld]));
  if (values[kCounterReinj] != board.model().reinjections())
    bench.failures.add("TRO_REINJ: expected " + std::to_string(board.model().reinjections()) + ", read " +
                       std::to_string(values[kCounterReinj]));
}

// the discontinuity mark of every scanned START against the model's decision of that frame
void check_discontinuities(Bench& bench, Scoreboard& board, const LinkLog& log) {
  mw::Config config = spec_config();
  std::map<std::pair<mw::FlowKey, uint32_t>, std::deque<uint64_t>> frames;
  for (uint64_t id = 0; id < board.sent(); id++) {
    mw::Parsed p = mw::parse_frame(board.frame(id).data(), board.frame(id).size(), config);
    if (p.status == mw::ParseStatus::kOk && p.key.proto == 6 && !board.mac_error(id))
      frames[{p.key, p.seq}].push_back(id);
  }
  int shown = 0;
  for (const LinkLog::Start& s : log.starts) {
    auto it = frames.find({s.key, s.seq});
    if (it == frames.end() || it->second.empty() || s.action == tb::link::kTroHold || s.split) continue;
    uint64_t id = it->second.front();
    if (s.reinjected != board.outcome(id).reinjected) continue;
    it->second.pop_front();
    if (s.action != tb::link::kTroScan) continue;
    if (s.discontinuity != board.outcome(id).discontinuity && shown++ < 8)
      bench.failures.add("frame " + std::to_string(id) + (s.reinjected ? " (re-injected)" : "") + " of flow " +
                         s.key.text() + " seq " + std::to_string(s.seq) + ": ST_TRO_DISC is " +
                         std::to_string(int(s.discontinuity)) + ", the model says " +
                         std::to_string(int(board.outcome(id).discontinuity)));
  }
}

struct Run {
  Bench bench;
  Scoreboard board;
  LinkOrder link;
  LinkLog log;  // built after link, whose listener it chains
  mwc::Image image;
  uint32_t closed = 0;
  uint64_t tick_zero = 0;
  uint32_t tick_cycles = 200;

  Run(const Args& args, uint32_t fail_closed)
      : bench(args.seed, args.watchdog, args.seconds), board(bench, hold_config(fail_closed)), closed(fail_closed) {}
  uint64_t now() { return (bench.cycle() - tick_zero) / tick_cycles; }

  bool start(const Args& args, const mw::RuleSet& rules = flow_rules()) {
    tb::DramLayout layout;
    if (!bring_up_rules(bench, rules, args.h3, layout, image)) return false;
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kFailMode, closed);
    bench.write(tb::reg::kTickDiv, tick_cycles);
    bench.write(kHoldTimeout, 0);
    tick_zero = bench.cycle();
    bench.mac.mode = tb::Mac::Mode::kBurst;
    return true;
  }

  // the hold timeout on both sides, from the next tick on
  void hold_timeout(uint32_t ticks) {
    bench.write(kHoldTimeout, ticks);
    board.model().config().hold_timeout = ticks;
  }

  void settle(uint64_t cycles) {
    board.advance(now());
    uint64_t start = bench.cycle();
    while (!bench.mac.idle() && bench.cycle() - start < 60000) bench.run(32);
    if (!bench.mac.idle()) {
      bench.failures.add("ingress stalled for 60,000 cycles at cycle " + std::to_string(bench.cycle()));
      throw std::runtime_error("ingress stalled");
    }
    bench.run(cycles);
    if (bench.top()->irq) bench.service_alerts();
    board.advance(now());
  }

  // waits until the design holds no more than the given number of segments
  void wait_held(uint64_t left, uint64_t cycles) {
    if (!bench.wait_for([&]() { return bench.counter(kCounterHeld) - bench.counter(kCounterReinj) <= left; }, cycles))
      bench.failures.add("the design still holds " +
                         std::to_string(bench.counter(kCounterHeld) - bench.counter(kCounterReinj)) +
                         " segments after " + std::to_string(cycles) + " cycles, " + std::to_string(left) + " expected");
  }

  int finish_run(const Args& args) {
    finish_checks(bench, board, 2000000, &link);
    check_ordering_counters(bench, board);
    check_discontinuities(bench, board, log);
    if (args.diagnose) print_outcomes(board);
    return finish(bench, args.test);
  }
};

// filler of a length with strings placed at given offsets
std::string place(std::mt19937_64& rng, size_t length, const std::vector<std::pair<size_t, std::string>>& strings) {
  std::string text = filler(length, rng);
  for (const auto& [at, string] : strings) text.replace(at, string.size(), string);
  return text;
}

// ---------------------------------------------------------------------------------------------
// Three flows hold four segments each, the last beyond a second gap, when a fifth segment takes
// fail open while four other flows drain. It ends inside the last held segment, which is cut to
// its bytes beyond next while the drain is owed. Copies with other bytes then arrive over those
// bytes: one that runs past the cut entry (it overtakes it), one wholly inside it, one that
// ends with it and an overlap that ends inside it (the held copy wins), and one over older
// bytes. After the four drains
// have ended, a segment at next starts each owed drain.
int test_owed_overlap(const Args& args) {
  Run run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  try {
    if (!run.start(args)) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;

    // three flows, each with segments held at 100, 200, 300 and 600
    BusyDrains busy;
    busy.hold(board, rng, 80);
    std::vector<TcpFlow> flows;
    std::vector<uint32_t> first;
    for (int k = 0; k < 3; k++) {
      flows.push_back(random_flow(rng, 80));
      board.send(tcp_frame(flows.back(), 60, rng, 0x02));
      first.push_back(flows.back().seq);
      uint32_t s = first.back();
      board.send(segment(flows.back(), s + 100, filler(100, rng)));
      board.send(segment(flows.back(), s + 200, filler(100, rng)));
      board.send(segment(flows.back(), s + 300, filler(100, rng)));
      board.send(segment(flows.back(), s + 600, place(rng, 100, {{55, "second-part-z4"}})));
    }
    run.settle(3000);
    run.wait_held(28, 20000);

    // four drains start, then the fifth segments and the copies arrive
    busy.close(board, rng);
    board.model().drains_taken(true);
    std::vector<std::pair<size_t, uint32_t>> taken;
    for (size_t k = 0; k < 3; k++) {
      board.send(segment(flows[k], first[k] + 450, filler(200, rng)));
      taken.push_back({k, first[k] + 450});
    }
    board.send(segment(flows[0], first[0] + 650, place(rng, 100, {{10, "needle-one-q7"}, {60, "second-part-z4"}})));
    board.send(segment(flows[1], first[1] + 660, place(rng, 30, {{5, "needle-one-q7"}})));
    board.send(segment(flows[1], first[1] + 650, place(rng, 50, {{15, "needle-one-q7"}})));
    board.send(segment(flows[2], first[2] + 150, place(rng, 100, {{20, "needle-one-q7"}})));
    board.send(segment(flows[2], first[2] + 640, place(rng, 40, {{20, "needle-one-q7"}})));
    taken.push_back({0, first[0] + 650});
    taken.push_back({1, first[1] + 660});
    taken.push_back({1, first[1] + 650});
    taken.push_back({2, first[2] + 640});
    run.settle(0);
    run.wait_held(12, 100000);
    run.bench.run(2000);
    board.model().drains_taken(false);
    for (const auto& [k, seq] : taken)
      busy.check_taken(run.bench, run.log, flows[k], seq, "flow " + std::to_string(k) + " seq " + std::to_string(seq));

    // The drains are free again. A segment at next starts each owed drain, and the next one
    // follows at once, so it waits behind the drain. On the flows whose cut entry lies at next
    // the first segment is a short copy of held bytes, which leaves the entry to be scanned.
    for (size_t k = 0; k < 3; k++) {
      size_t length = k == 0 ? 100 : 30;
      board.send(segment(flows[k], model_next(board, flows[k]), place(rng, length, {{10, "needle-one-q7"}})));
      board.send(segment(flows[k], model_next(board, flows[k]), filler(80, rng)));
    }
    run.settle(4000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_run(args);
}

// ---------------------------------------------------------------------------------------------
// Drains wanted while four others run. Flow A's gap closer overtakes its first held segment
// and leaves a second one beyond next, then two segments follow in order and a third is held.
// Once the drains have ended the next segment of A starts the owed drain, which takes the owed
// segment alone. A later gap closer drains the other two, the third is held again, and the
// segment deferred behind that drain closes its gap, which extends the drain rather than
// starting another (one TRO_DRAIN). Flows B (fail open and fail closed) and C
// owe a drain when the hold timeout comes: B's other segment takes the fail mode, and C, whose
// segments are all owed, drains with no fail mode.
int test_owed_drain(const Args& args) {
  Run run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  try {
    if (!run.start(args)) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;

    BusyDrains busy;
    busy.hold(board, rng, 80);
    struct Case {
      TcpFlow flow;
      uint32_t first = 0;
      bool far = true;
    };
    std::vector<Case> cases(4);
    uint16_t ports[4] = {80, 80, 81, 80};
    for (size_t k = 0; k < 4; k++) {
      cases[k].flow = random_flow(rng, ports[k]);
      cases[k].far = k < 3;
      board.send(tcp_frame(cases[k].flow, 60, rng, 0x02));
      cases[k].first = cases[k].flow.seq;
      uint32_t s = cases[k].first;
      board.send(segment(cases[k].flow, s + 100, place(rng, 100, {{20, "needle-one-q7"}})));
      if (cases[k].far) board.send(segment(cases[k].flow, s + 1000, place(rng, 100, {{40, "second-part-z4"}})));
    }
    run.settle(3000);
    run.wait_held(23, 20000);

    // The gap closers reach past the first held segment while the four drains run. Under the
    // split resend they are scanned up to it and held, so the design holds what the model
    // holds, not the eight of the fail-mode rule this scenario was written for.
    busy.close(board, rng);
    board.model().drains_taken(true);
    for (Case& c : cases) board.send(segment(c.flow, c.first, place(rng, 250, {{200, "crossing+the+boundary"}})));
    TcpFlow& a = cases[0].flow;
    uint32_t s = cases[0].first;
    board.send(segment(a, s + 250, place(rng, 100, {{50, "needle-one-q7"}})));
    board.send(segment(a, s + 350, filler(100, rng)));
    board.send(segment(a, s + 1200, place(rng, 100, {{60, "second-part-z4"}})));
    run.settle(0);
    run.wait_held(board.model().held(), 100000);
    run.bench.run(2000);
    board.model().drains_taken(false);
    for (size_t k = 0; k < 4; k++)
      busy.check_taken(run.bench, run.log, cases[k].flow, cases[k].first, "gap closer of case " + std::to_string(k));
    busy.check_taken(run.bench, run.log, a, s + 350, "second segment of flow A after its gap closer");

    // The owed drain of A at its next segment takes the owed segment alone, and the segment
    // sent right behind it waits for the drain. A later gap closer drains the other one.
    board.send(segment(a, s + 450, filler(100, rng)));
    board.send(segment(a, s + 550, filler(100, rng)));
    run.settle(3000);
    uint64_t drains = run.bench.counter(kCounterDrain);
    board.send(segment(a, s + 650, place(rng, 350, {{340, "crossing+t"}})));
    board.send(segment(a, s + 1100, filler(100, rng)));
    run.settle(3000);
    if (run.bench.counter(kCounterDrain) != drains + 1)
      run.bench.failures.add("flow A's gap closer and the segment deferred behind it started " +
                             std::to_string(run.bench.counter(kCounterDrain) - drains) + " drains, expected 1");

    // the hold timeout of B and C
    uint64_t timeouts = run.bench.counter(kCounterTimeout);
    run.hold_timeout(5);
    run.settle(uint64_t(run.tick_cycles) * 20);
    run.wait_held(0, 20000);
    run.settle(2000);
    if (run.bench.counter(kCounterTimeout) - timeouts != 2)
      run.bench.failures.add("TRO_HOLD_TIMEOUT counted " + std::to_string(run.bench.counter(kCounterTimeout) - timeouts) +
                             " timeouts, expected 2 (flow B in each fail mode, none for flow C)");
    for (size_t k = 1; k < 4; k++) board.send(segment(cases[k].flow, model_next(board, cases[k].flow), filler(60, rng)));
    run.settle(2000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_run(args);
}

// ---------------------------------------------------------------------------------------------
// Fail-open and fail-closed hold timeouts of flows whose held copies follow each other without
// a gap beyond the one never closed. A string crosses from the first copy into the second, so
// the second copy's discontinuity decides whether it is found.
int test_timeout_two(const Args& args) {
  Run run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  try {
    if (!run.start(args)) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;

    // two copies in each fail mode, then three copies and one more beyond a second gap
    for (int k = 0; k < 3; k++) {
      uint16_t port = k == 1 ? 81 : 80;
      bool more = k == 2;
      TcpFlow f = random_flow(rng, port);
      board.send(tcp_frame(f, 60, rng, 0x02));
      uint32_t s = f.seq;
      board.send(segment(f, s + 100, place(rng, 100, {{90, "crossing+t"}})));
      board.send(segment(f, s + 200, place(rng, 100, {{0, "he+boundary"}, {40, "second-part-z4"}, {90, "crossing+t"}})));
      if (more) {
        board.send(segment(f, s + 300, place(rng, 100, {{0, "he+boundary"}})));
        board.send(segment(f, s + 500, place(rng, 100, {{10, "needle-one-q7"}})));
      }
    }
    run.settle(3000);
    run.hold_timeout(10);
    run.settle(uint64_t(run.tick_cycles) * 40);
    run.wait_held(0, 20000);
    run.settle(2000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_run(args);
}

// ---------------------------------------------------------------------------------------------
// The rate of the hold moves and of re-injection. A flow holds four 9,000-byte frames and then
// drains them while 16 other flows send 64-byte frames at line rate. The DRAM port shows the
// moves (writes to the held region) and the re-injection reads. The figures are printed, with
// the spare half of ingress beside them, and the run checks every frame against the model. The
// pass mark is the requirement's: no s_axis_tready stall from the first re-injection read until
// the last held frame has left.
class HeldTraffic {
 public:
  HeldTraffic(Bench& bench, uint64_t base) : bench_(bench), base_(base) {}

  void sample() {
    Vmw_top* t = bench_.top();
    uint64_t cycle = bench_.cycle();
    if (aw_valid_ && t->m_axi_dram_awready && in_region(aw_addr_)) {
      uint64_t slot = (aw_addr_ - base_) / 9216;
      Span& span = writes[slot];
      if (!span.bytes) span.first = cycle;
      span.last = cycle + aw_beats_;
      span.bytes += uint64_t(aw_beats_) * 64;
    }
    if (ar_valid_ && t->m_axi_dram_arready) reads_by_id_[ar_id_].push_back(in_region(ar_addr_) ? ar_beats_ : 0);
    if (t->m_axi_dram_rvalid && r_ready_) {
      std::deque<int>& queue = reads_by_id_[t->m_axi_dram_rid];
      if (!queue.empty()) {
        if (queue.front()) {
          if (!read.bytes) read.first = cycle;
          read.last = cycle;
          read.bytes += 64;
        }
        if (t->m_axi_dram_rlast) queue.pop_front();
      }
    }
    if (read.bytes) stalls.push_back(bench_.mac.stall_cycles);
    aw_valid_ = t->m_axi_dram_awvalid;
    aw_addr_ = t->m_axi_dram_awaddr;
    aw_beats_ = int(t->m_axi_dram_awlen) + 1;
    ar_valid_ = t->m_axi_dram_arvalid;
    ar_addr_ = t->m_axi_dram_araddr;
    ar_beats_ = int(t->m_axi_dram_arlen) + 1;
    ar_id_ = t->m_axi_dram_arid;
    r_ready_ = t->m_axi_dram_rready;
  }

  struct Span {
    uint64_t first = 0, last = 0, bytes = 0;
  };
  std::map<uint64_t, Span> writes;
  Span read;
  std::vector<uint64_t> stalls;  // ingress stall cycles, each cycle from the first read on

  uint64_t stalls_until(uint64_t cycle) const {
    if (stalls.empty()) return 0;
    size_t at = std::min(stalls.size() - 1, size_t(cycle > read.first ? cycle - read.first : 0));
    return stalls[at] - stalls.front();
  }

 private:
  bool in_region(uint64_t address) const { return address >= base_ && address < base_ + 65536ull * 9216; }

  Bench& bench_;
  uint64_t base_;
  bool aw_valid_ = false, ar_valid_ = false, r_ready_ = false;
  uint64_t aw_addr_ = 0, ar_addr_ = 0;
  int aw_beats_ = 0, ar_beats_ = 0;
  uint32_t ar_id_ = 0;
  std::map<uint32_t, std::deque<int>> reads_by_id_;
};

int test_drain_rate(const Args& args) {
  Run run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  tb::DramLayout layout;
  HeldTraffic traffic(run.bench, layout.held);
  try {
    if (!run.start(args)) return finish(run.bench, args.test);
    std::vector<TcpFlow> background;
    for (int k = 0; k < 16; k++) {
      background.push_back(random_flow(rng, 80));
      board.send(tcp_frame(background.back(), 60, rng, 0x02));
    }
    TcpFlow f = random_flow(rng, 80);
    board.send(tcp_frame(f, 60, rng, 0x02));
    uint32_t s = f.seq;
    run.settle(3000);

    run.bench.on_cycle = [&traffic]() { traffic.sample(); };
    run.bench.mac.mode = tb::Mac::Mode::kLineRate;
    size_t next_flow = 0;
    auto small = [&](int count) {
      for (int n = 0; n < count; n++) board.send(tcp_frame(background[next_flow++ % background.size()], 64, rng));
    };
    std::vector<std::vector<uint8_t>> held;
    uint64_t stall_before = run.bench.mac.stall_cycles;
    small(200);
    for (uint32_t j = 0; j < 4; j++) {
      held.push_back(segment(f, s + 100 + uint32_t(kJumbo) * j, filler(kJumbo, rng)));
      board.send(held.back());
      small(60);
    }
    small(600);
    board.send(segment(f, s, filler(100, rng)));
    small(3000);
    run.settle(3000);
    uint64_t stall_total = run.bench.mac.stall_cycles - stall_before;
    run.bench.on_cycle = nullptr;

    // the four re-injected frames on egress
    uint64_t drained = 0;
    int found = 0;
    for (const tb::EgressFrame& e : run.bench.egress.frames)
      for (const auto& frame : held)
        if (e.bytes == frame) {
          drained = std::max(drained, e.last_cycle);
          found++;
        }
    if (found != 4) run.bench.failures.add(std::to_string(found) + " of the 4 held frames left on m_axis");
    if (traffic.writes.size() != 4 || !traffic.read.bytes) {
      run.bench.failures.add("the DRAM port showed " + std::to_string(traffic.writes.size()) +
                             " held slots written and " + std::to_string(traffic.read.bytes) +
                             " bytes read back, so the rates cannot be measured");
    } else {
      uint64_t bytes = 0, cycles = 0;
      for (const auto& [slot, span] : traffic.writes) {
        bytes += span.bytes;
        cycles += span.last - span.first;
      }
      double move = double(bytes) / double(cycles);
      double reinject = double(traffic.read.bytes) / double(traffic.read.last - traffic.read.first + 1);
      uint64_t stall_drain = traffic.stalls_until(drained);
      printf("RESULT drain_move_rate %.2f bytes/cycle\n", move);
      printf("RESULT drain_move_rate_gbps %.1f Gb/s\n", move * 3.2);
      printf("RESULT drain_reinject_rate %.2f bytes/cycle\n", reinject);
      printf("RESULT drain_reinject_rate_gbps %.1f Gb/s\n", reinject * 3.2);
      printf("RESULT drain_time %lu cycles\n", (unsigned long)(drained > traffic.read.first ? drained - traffic.read.first : 0));
      printf("RESULT drain_ingress_stall %lu cycles\n", (unsigned long)stall_drain);
      printf("RESULT drain_ingress_stall_phase %lu cycles\n", (unsigned long)stall_total);
      printf("RESULT drain_spare_ingress 32.00 bytes/cycle\n");

      // no ingress stall while the drain runs
      if (stall_drain)
        run.bench.failures.add("s_axis_tready low for " + std::to_string(stall_drain) + " of the drain's " +
                               std::to_string(drained > traffic.read.first ? drained - traffic.read.first : 0) +
                               " cycles under 64-byte frames at line rate");
    }
  } catch (const std::exception& e) {
    run.bench.on_cycle = nullptr;
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_run(args);
}

// ---------------------------------------------------------------------------------------------
// The ingress stall of one drain under 64-byte frames at line rate. Each frame has 60 bytes
// before the FCS and a 6-byte payload, and the MAC sends one every 2.69 cycles. 32 flows send
// 900 of them round robin, and after the 101st the gap closer of a 33rd flow starts the drain
// of its four held 9,000-byte frames. No cache set of either build holds more than three of
// the 33 flows, because a set of the 64-slot build contains whole sets of the full one, and
// every context hits. The requirement is no stall at all, which test-top-drain-rate checks.
// Here the stall cycles from the first of the 900 frames until the MAC is idle must stay
// within a regression bound of 578 cycles. The cycle at which the last held frame leaves is
// printed too, because a drain that waits for the MAC to go idle stalls nothing.
mw::RuleSet pass_rules() {
  mw::RuleSet rules;
  mw::HeaderRule header;
  header.id = 0;
  header.proto = 6;
  header.dport_low = header.dport_high = 80;
  rules.headers[header.id] = header;
  mw::Rule rule;
  rule.id = 1;
  rule.header = header.id;
  rule.action = mw::kVerdictPass;
  rules.rules[rule.id] = rule;
  return rules;
}

int test_drain_stall(const Args& args) {
  const size_t held_payload = 8942, frames = 900, closer_after = 101;
  const uint64_t stall_bound = 578;
  Run run(args, 0);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  try {
    if (!run.start(args, pass_rules())) return finish(run.bench, args.test);
    run.bench.dram.latency = 160;

    // 33 flows, at most three in a set of the 64-slot cache
    std::map<uint32_t, int> per_set;
    std::vector<TcpFlow> flows;
    while (flows.size() < 33) {
      TcpFlow f = random_flow(rng, 80);
      int& count = per_set[mw_ref::cache_set(mw_ref::flow_hash1(ref_key(f)), 64)];
      if (count == 3) continue;
      count++;
      flows.push_back(f);
    }
    TcpFlow held_flow = flows.back();
    flows.pop_back();
    for (TcpFlow& f : flows) board.send(tcp_frame(f, 60, rng));

    // 100 bytes, a 100-byte gap, then four held segments
    uint32_t s = held_flow.seq;
    board.send(segment(held_flow, s, filler(100, rng)));
    std::vector<std::vector<uint8_t>> held;
    for (uint32_t j = 0; j < 4; j++) {
      held.push_back(segment(held_flow, s + 200 + uint32_t(held_payload) * j, filler(held_payload, rng)));
      board.send(held.back());
    }
    run.settle(5000);
    if (run.bench.counter(kCounterHeld) != 4)
      run.bench.failures.add("setup: TRO_HELD is " + std::to_string(run.bench.counter(kCounterHeld)) +
                             " before the line-rate phase, 4 expected");

    // line-rate phase
    uint64_t misses = run.bench.counter(kCounterMiss);
    run.bench.mac.mode = tb::Mac::Mode::kLineRate;
    uint64_t stall_before = run.bench.mac.stall_cycles, phase_start = run.bench.cycle();
    for (size_t n = 0; n < frames; n++) {
      board.send(tcp_frame(flows[n % flows.size()], 60, rng));
      if (n + 1 == closer_after) board.send(segment(held_flow, s + 100, filler(100, rng)));
    }
    if (!run.bench.wait_for([&]() { return run.bench.mac.idle(); }, 60000))
      throw std::runtime_error("the MAC still had frames 60,000 cycles into the line-rate phase");
    uint64_t stalls = run.bench.mac.stall_cycles - stall_before;
    uint64_t phase = run.bench.cycle() - phase_start;
    run.settle(3000);
    if (run.bench.counter(kCounterMiss) != misses)
      run.bench.failures.add("setup: " + std::to_string(run.bench.counter(kCounterMiss) - misses) +
                             " context misses in the line-rate phase, every context should hit");

    // the four re-injected frames on egress
    int found = 0;
    uint64_t drained = 0;
    for (const tb::EgressFrame& e : run.bench.egress.frames)
      for (const auto& frame : held)
        if (e.bytes == frame) {
          found++;
          drained = std::max(drained, e.last_cycle);
        }
    if (found != 4) run.bench.failures.add(std::to_string(found) + " of the 4 held frames left on m_axis");

    printf("RESULT drain_stall_ingress %lu cycles\n", (unsigned long)stalls);
    printf("RESULT drain_stall_phase %lu cycles\n", (unsigned long)phase);
    printf("RESULT drain_stall_last_held_out %lu cycles after the phase began\n",
           (unsigned long)(drained > phase_start ? drained - phase_start : 0));
    if (stalls > stall_bound)
      run.bench.failures.add("s_axis_tready low for " + std::to_string(stalls) +
                             " cycles under 64-byte frames at line rate while four 9,000-byte held frames "
                             "drain, at most " + std::to_string(stall_bound));
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_run(args);
}

// ---------------------------------------------------------------------------------------------
// Hold timeouts that fall due while another flow's FLUSH is slow to come back. Flow S is evicted
// with a held segment, so its FLUSH reads the directory, the context and the set lines, and the
// DRAM answers after 1,200 cycles in this phase. Four cached flows hold a segment two ticks
// after S and fall due while S's FLUSH is outstanding. Each timeout must come within one scan
// pass plus 8,192 moving cycles for every FLUSH asked for ahead of it and for its own. Egress
// is always ready, so every cycle moves.
int test_timeout_flush(const Args& args) {
  Run run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  const uint32_t ticks = 20;
  const uint64_t wait_bound = 8192, slow_latency = 1200;
  try {
    if (!run.start(args)) return finish(run.bench, args.test);
    run.hold_timeout(ticks);

    std::vector<TcpFlow> group = flows_in_set(uint32_t(rng() % 2048), 5, 80, rng);
    TcpFlow& slow = group[0];
    board.send(tcp_frame(slow, 60, rng, 0x02));
    board.send(segment(slow, slow.seq + 100, place(rng, 100, {{10, "needle-one-q7"}})));
    for (size_t k = 1; k < 5; k++) {
      board.send(tcp_frame(group[k], 60, rng, 0x02));
      board.send(segment(group[k], group[k].seq, filler(120, rng)));
    }
    run.bench.run(50);
    uint64_t slow_held = run.bench.cycle();
    std::vector<TcpFlow> fast;
    for (int k = 0; k < 4; k++) {
      fast.push_back(random_flow(rng, k == 3 ? 81 : 80));
      board.send(tcp_frame(fast.back(), 60, rng, 0x02));
    }
    run.bench.run(2 * run.tick_cycles);
    uint64_t fast_held = run.bench.cycle();
    for (TcpFlow& f : fast) board.send(segment(f, f.seq + 100, place(rng, 100, {{20, "second-part-z4"}})));
    run.bench.wait_for([&]() { return run.bench.mac.idle(); }, 20000);
    fast_held = std::max(fast_held, run.bench.cycle());
    run.bench.dram.latency = slow_latency;

    // due once the age exceeds the timeout, with a tick of slack for the phase of the tick
    uint64_t pass = run.bench.counter(kCounterHeld) + 64;
    uint64_t slow_due = slow_held + uint64_t(ticks + 2) * run.tick_cycles;
    uint64_t fast_due = fast_held + uint64_t(ticks + 2) * run.tick_cycles;
    uint64_t timeouts_before = run.bench.counter(kCounterTimeout);
    std::vector<uint64_t> seen;
    uint64_t limit = fast_due + pass + 5 * wait_bound + 20000;
    while (run.bench.cycle() < limit && seen.size() < 5) {
      run.bench.run(16);
      uint64_t count = run.bench.counter(kCounterTimeout) - timeouts_before;
      while (seen.size() < count) seen.push_back(run.bench.cycle());
    }
    run.bench.dram.latency = 160;
    board.advance(run.now());
    if (seen.size() < 5)
      run.bench.failures.add("TRO_HOLD_TIMEOUT counted " + std::to_string(seen.size()) + " of 5 timeouts by cycle " +
                             std::to_string(run.bench.cycle()));
    for (size_t i = 0; i < seen.size(); i++) {
      uint64_t due = i == 0 ? std::min(slow_due, fast_due) : fast_due;
      uint64_t late = seen[i] > due ? seen[i] - due : 0;
      printf("RESULT timeout_flush_%zu %lu cycles after due\n", i, (unsigned long)late);
      uint64_t bound = pass + (i + 1) * wait_bound;
      if (late > bound)
        run.bench.failures.add("timeout " + std::to_string(i) + " came " + std::to_string(late) +
                               " cycles after it fell due, beyond one scan pass and " + std::to_string(i + 1) +
                               " FLUSH waits (" + std::to_string(bound) + ")");
    }
    run.settle(3000);
    for (TcpFlow& f : fast) board.send(segment(f, model_next(board, f), filler(50, rng)));
    board.send(segment(slow, model_next(board, slow), filler(50, rng)));
    run.settle(3000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_run(args);
}

// returns -1 for a test name that is not one of these
int run(const Args& args) {
  if (args.test == "owed-overlap") return test_owed_overlap(args);
  if (args.test == "owed-drain") return test_owed_drain(args);
  if (args.test == "timeout-two") return test_timeout_two(args);
  if (args.test == "drain-rate") return test_drain_rate(args);
  if (args.test == "drain-stall") return test_drain_stall(args);
  if (args.test == "timeout-flush") return test_timeout_flush(args);
  return -1;
}

}  // namespace held_cases
