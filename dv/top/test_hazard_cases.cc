// Deferred-queue bound, line rate under aging, held-segment faults and hold-timeout rules

namespace hazard_cases {

using flow_tests::bring_up_rules;
using flow_tests::filler;
using flow_tests::finish_checks;
using flow_tests::flow_rules;
using flow_tests::flows_in_set;
using flow_tests::LinkOrder;
using flow_tests::random_flow;
using flow_tests::ref_key;
using flow_tests::segment;
using held_cases::BusyDrains;
using held_cases::kJumbo;
using held_cases::model_key;
using held_cases::model_next;
using held_cases::place;

constexpr uint32_t kHoldTimeout = 0x0018, kIdleTimeout = 0x001C, kCloseTimeout = 0x0020, kAgingRate = 0x0024;
constexpr int kCounterHeld = 55, kCounterReinj = 57, kCounterDefer = 58, kCounterDrain = 59;
constexpr int kCounterTimeout = 61, kCounterHeldDrop = 62;
constexpr int kRecEvict = 3, kRecFlush = 4;  // record types of mw_stream.vh

// Every packet and stream record on the mw_ver to mw_rul link, chained behind the listeners
// built before it
class StreamLog {
 public:
  struct Packet {
    tb::LinkTransfer start;
    int status = -1;
    std::vector<std::pair<uint32_t, uint32_t>> events;
  };
  struct Record {
    int type = 0;
    uint32_t flow = 0;
    uint64_t cycle = 0;
    size_t after = 0;  // packets complete when it passed
  };

  StreamLog() {
    inner_ = tb::link_listener;
    tb::link_listener = [this](const tb::LinkTransfer& t) {
      if (inner_) inner_(t);
      take(t);
    };
  }
  ~StreamLog() { tb::link_listener = inner_; }

  // flow index that the flow's STARTs carried last, -1 before the first
  int64_t flow_index(const mw::FlowKey& key) const {
    auto it = index_.find(key);
    return it == index_.end() ? -1 : int64_t(it->second);
  }
  size_t records(int type, uint32_t flow) const {
    size_t count = 0;
    for (const Record& r : stream)
      if (r.type == type && r.flow == flow) count++;
    return count;
  }

  std::vector<Packet> packets;
  std::vector<Record> stream;

 private:
  void take(const tb::LinkTransfer& t) {
    if (t.record && t.type == tb::link::kRecStart) {
      open_ = true;
      packet_ = Packet();
      packet_.start = t;
      if (t.field(tb::link::kStFlowPkt, 1)) index_[tb::link_key(t)] = t.flow;
      return;
    }
    if (t.event && open_) packet_.events.push_back({t.content, t.end_offset});
    if (t.record && t.type == tb::link::kRecEnd && open_) {
      packet_.status = int(t.field(tb::link::kEnStatus, 3));
      packets.push_back(packet_);
      open_ = false;
      return;
    }
    if (t.record && t.type != tb::link::kRecEnd) stream.push_back(Record{t.type, t.flow, t.cycle, packets.size()});
  }

  std::function<void(const tb::LinkTransfer&)> inner_;
  std::map<mw::FlowKey, uint32_t> index_;
  Packet packet_;
  bool open_ = false;
};

// Checks a flow's scans on the link against the first copy of its stream that the model kept.
// Scans must follow each other in stream order, and every byte must be the first copy's. A scan
// may start beyond the previous one's end only with ST_TRO_DISC and only where the byte at the
// end was not sent before the scanning frame (a real gap, which fail open skips). At the end no
// byte sent after the last scan may be left unscanned. The content events must be those that a
// search of the scanned first-copy bytes finds, run by run between skips. A fail-open segment
// scanned on through a held run keeps its own copy of the run's bytes, which the case lists in
// fail_open and which then stand in for the first copy.
void check_stream(Bench& bench, Scoreboard& board, const StreamLog& log, const mw::FlowKey& key,
                  const std::string& name, const std::map<uint64_t, mw::FirstByte>& fail_open = {}) {
  int reported = 0;
  auto fail = [&](const std::string& text) {
    if (reported++ < 6) bench.failures.add(name + ": " + text);
  };
  const std::map<uint64_t, mw::FirstByte>* kept = board.model().first_copy(key);
  if (!kept || kept->empty()) {
    fail("the model kept no stream bytes for the flow, so nothing can be checked");
    return;
  }
  std::map<uint64_t, mw::FirstByte> winners = *kept;
  for (const auto& [offset, byte] : fail_open) winners[offset] = byte;
  const std::map<uint64_t, mw::FirstByte>* first = &winners;

  // frame of each START, in the order the frames were sent and for re-injected frames by the
  // frame that the design held under that sequence number
  mw::Config config = spec_config();
  std::deque<uint64_t> sent;
  for (uint64_t id = 0; id < board.sent(); id++) {
    mw::Parsed p = mw::parse_frame(board.frame(id).data(), board.frame(id).size(), config);
    if (p.status == mw::ParseStatus::kOk && p.key == key) sent.push_back(id);
  }
  std::map<uint32_t, std::deque<uint64_t>> held;
  uint64_t scanned_end = 0;
  std::vector<std::pair<uint64_t, uint64_t>> runs;  // scanned without a skip, [start, end)
  std::multiset<std::pair<uint32_t, uint64_t>> seen;
  for (const StreamLog::Packet& packet : log.packets) {
    const tb::LinkTransfer& start = packet.start;
    if (!start.field(tb::link::kStFlowPkt, 1) || !(tb::link_key(start) == key)) continue;
    uint32_t seq = uint32_t(start.field(tb::link::kStTcpSeq, 32));
    bool reinjected = start.field(tb::link::kStReinj, 1);
    int action = int(start.field(tb::link::kStTroAct, 3));
    uint64_t id = 0;
    if (reinjected) {
      auto it = held.find(seq);
      if (it == held.end() || it->second.empty()) {
        fail("re-injected START of seq " + std::to_string(seq) + " matches no frame the design held");
        continue;
      }
      id = it->second.front();
      if (!tb::link::holds(start)) it->second.pop_front();
    } else {
      if (sent.empty()) {
        fail("more STARTs on the link than frames sent");
        continue;
      }
      id = sent.front();
      sent.pop_front();
      if (tb::link::holds(start) && packet.status == 0) held[seq].push_back(id);
    }
    if (packet.status != 0 || action != tb::link::kTroScan) continue;
    uint64_t offset = start.field(tb::link::kStStreamOff, 32), count = start.field(tb::link::kStScanLen, 14);
    for (const auto& [content, end] : packet.events) seen.insert({content, end});
    if (!count) continue;
    std::string where = "frame " + std::to_string(id) + (reinjected ? " (re-injected)" : "");
    bool skip = start.field(tb::link::kStTroDisc, 1) != 0;
    if (offset < scanned_end) {
      fail(where + " is scanned from " + std::to_string(offset) + ", behind bytes already scanned up to " +
           std::to_string(scanned_end));
    } else if (offset > scanned_end) {
      auto at = first->find(scanned_end);
      bool gap = at == first->end() || at->second.packet > id;
      if (!skip || !gap)
        fail(where + " is scanned from " + std::to_string(offset) + (skip ? " with" : " without") +
             " ST_TRO_DISC, but bytes from " + std::to_string(scanned_end) + " on were sent " +
             (gap ? "later" : "before it and are never scanned"));
      runs.push_back({offset, offset});
    } else if (runs.empty()) {
      runs.push_back({offset, offset});
    }
    const std::vector<uint8_t>& frame = board.frame(id);
    size_t from = size_t(start.field(tb::link::kStPayOff, 9) + start.field(tb::link::kStScanOff, 14));
    for (uint64_t i = 0; i < count; i++) {
      auto byte = first->find(offset + i);
      if (from + i >= frame.size()) {
        fail(where + ": the scan range runs past the frame");
        break;
      }
      if (byte == first->end() || byte->second.value != frame[from + i]) {
        fail(where + ": stream byte " + std::to_string(offset + i) + " is scanned from " +
             (byte == first->end() ? std::string("a frame the model has no copy from")
                                   : "a later copy (first copy in frame " + std::to_string(byte->second.packet) + ")"));
        break;
      }
    }
    scanned_end = std::max(scanned_end, offset + count);
    runs.back().second = scanned_end;
  }
  auto unscanned = first->lower_bound(scanned_end);
  if (unscanned != first->end())
    fail("stream bytes from " + std::to_string(unscanned->first) + " (first sent in frame " +
         std::to_string(unscanned->second.packet) + ") are never scanned; the last scan ends at " +
         std::to_string(scanned_end));

  // every string in the scanned runs of the first copy
  std::multiset<std::pair<uint32_t, uint64_t>> expected;
  for (const auto& [run_start, run_end] : runs) {
    std::vector<uint8_t> bytes;
    for (uint64_t o = run_start; o < run_end; o++) {
      auto byte = first->find(o);
      bytes.push_back(byte == first->end() ? 0 : byte->second.value);
    }
    for (const auto& [id, content] : board.model().rules().contents) {
      size_t length = content.bytes.size();
      for (size_t at = 0; at + length <= bytes.size(); at++)
        if (mw::content_equal(content, bytes.data() + at, length)) expected.insert({id, run_start + at + length - 1});
    }
  }
  if (expected != seen) {
    std::string text = "content events";
    for (const auto& [c, e] : seen) text += " " + std::to_string(c) + "@" + std::to_string(e);
    text += ", the first copy holds";
    for (const auto& [c, e] : expected) text += " " + std::to_string(c) + "@" + std::to_string(e);
    fail(text);
  }
}

// Every frame sent leaves once unchanged and passes, and nothing stays held. Frames listed as
// gone may instead be dropped, as long as a drop counter counts each one that did not leave.
void check_delivery(Bench& bench, Scoreboard& board, const std::set<uint64_t>& may_drop = {}) {
  std::map<std::vector<uint8_t>, int> left;
  for (const tb::EgressFrame& e : bench.egress.frames) left[e.bytes]++;
  int reported = 0;
  uint64_t missing_allowed = 0;
  for (uint64_t id = 0; id < board.sent(); id++) {
    auto it = left.find(board.frame(id));
    if (it != left.end() && it->second > 0) {
      it->second--;
      continue;
    }
    if (may_drop.count(id)) {
      missing_allowed++;
      continue;
    }
    if (reported++ < 6) bench.failures.add("frame " + std::to_string(id) + " never left on m_axis");
  }
  for (const auto& [bytes, count] : left)
    if (count > 0 && reported++ < 12) bench.failures.add("a frame left m_axis " + std::to_string(count) + " extra times");
  std::array<uint64_t, 64> values = bench.counters();
  uint64_t drops = values[39] + values[40] + values[41] + values[42] + values[43] + values[54];
  if (drops != missing_allowed)
    bench.failures.add(std::to_string(missing_allowed) + " frames did not leave and the drop counters count " +
                       std::to_string(drops));
  if (values[kCounterHeld] != values[kCounterReinj])
    bench.failures.add("the design still holds " + std::to_string(values[kCounterHeld] - values[kCounterReinj]) +
                       " frames at the end (TRO_HELD " + std::to_string(values[kCounterHeld]) + ", TRO_REINJ " +
                       std::to_string(values[kCounterReinj]) + ")");
}

// runs until every frame has left or nothing moves for 30,000 cycles
void run_out(Bench& bench, Scoreboard& board, uint64_t cycles) {
  uint64_t start = bench.cycle(), last_progress = bench.cycle();
  size_t seen = bench.egress.frames.size();
  while (bench.cycle() - start < cycles) {
    bench.run(64);
    if (bench.top()->irq) bench.service_alerts();
    if (bench.egress.frames.size() != seen) {
      seen = bench.egress.frames.size();
      last_progress = bench.cycle();
    }
    if (bench.mac.idle() && bench.egress.frames.size() >= board.sent()) break;
    if (bench.cycle() - last_progress > 30000) break;
  }
  bench.run(500);
}

// The held-segment runs: the model keeps the first copy, and the checks above replace the
// frame-by-frame comparison with the model, whose decisions follow today's hold rules.
struct HeldRun : held_cases::Run {
  StreamLog stream;  // built after the base's listeners, which it chains
  std::vector<std::pair<mw::FlowKey, std::string>> watched;
  std::map<mw::FlowKey, std::map<uint64_t, mw::FirstByte>> fail_open;  // see check_stream

  HeldRun(const Args& args, uint32_t fail_closed) : held_cases::Run(args, fail_closed) {
    board.model().config().track_first_copy = true;
  }

  void watch(const TcpFlow& f, const std::string& name) { watched.push_back({model_key(f), name}); }

  int finish_case(const Args& args, const std::set<uint64_t>& may_drop = {}) {
    run_out(bench, board, 400000);
    check_delivery(bench, board, may_drop);
    for (const auto& [key, name] : watched) check_stream(bench, board, stream, key, name, fail_open[key]);
    return finish(bench, args.test);
  }
};

// ---------------------------------------------------------------------------------------------
// HS-6. Four other flows drain. With next at 100 and 200 to 299 held, the in-order 100 to 199
// reaches the entry but cannot start a drain. Three more segments are held behind it, and a
// fifth one takes fail open. Once the drains have ended the fifth segment is sent twice more, as
// a sender resends what is not acknowledged, and then 700 to 799. The stream has no gap, so
// every byte of 0 to 799 must be scanned once and in order, including the string across 199
// and 200. Copies of the fifth segment may be dropped if a drop counter counts them.
int test_hs6(const Args& args) {
  HeldRun run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  std::set<uint64_t> resent;
  try {
    if (!run.start(args)) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    BusyDrains busy;
    busy.hold(board, rng, 80);
    TcpFlow f = random_flow(rng, 80);
    board.send(tcp_frame(f, 60, rng, 0x02));
    uint32_t s = f.seq;
    run.watch(f, "flow at next");
    board.send(segment(f, s, filler(100, rng)));
    board.send(segment(f, s + 200, place(rng, 100, {{0, "he+boundary"}, {30, "needle-one-q7"}})));
    run.settle(3000);
    run.wait_held(17, 20000);

    busy.close(board, rng);
    board.model().drains_taken(true);
    board.send(segment(f, s + 100, place(rng, 100, {{90, "crossing+t"}})));
    board.send(segment(f, s + 300, filler(100, rng)));
    board.send(segment(f, s + 400, place(rng, 100, {{10, "second-part-z4"}})));
    board.send(segment(f, s + 500, filler(100, rng)));
    std::vector<uint8_t> fifth = segment(f, s + 600, filler(100, rng));
    resent.insert(board.send(fifth));
    run.settle(0);
    run.wait_held(4, 100000);
    run.bench.run(2000);
    board.model().drains_taken(false);
    busy.check_taken(run.bench, run.log, f, s + 100, "the segment that reaches the held entry");
    busy.check_taken(run.bench, run.log, f, s + 600, "the fifth segment");

    // the sender resends the fifth segment twice, as TCP would until it is acknowledged
    for (int k = 0; k < 2; k++) {
      resent.insert(board.send(fifth));
      run.settle(3000);
    }
    board.send(segment(f, s + 700, filler(100, rng)));
    run.settle(4000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_case(args, resent);
}

// ---------------------------------------------------------------------------------------------
// HS-7, split resend. Each flow has 20 bytes in order (next at N) and N+50 to N+99 held when the
// sender's coalesced resend arrives over the held bytes with new bytes after them, followed by
// N+150 onward in order. Every group 1 flow fails closed and sends the resend three times, 600
// cycles apart. Both groups must forward every frame and scan the stream in order, the held
// copy winning for its bytes. The resend's copy of N+50 to N+99 equals the held copy on one
// flow of each group and differs on another, where a string only in the held copy (W) must be
// reported and one only in the resend (V) must not. A third flow of each group also holds
// N+150 to N+199, so the resend N to N+249 crosses two held runs with new bytes (Y) between them.
constexpr const char* kSplitX = "X-marker-one";
constexpr const char* kSplitZ = "Z-marker-two";
constexpr const char* kSplitW = "W-held-copy!";
constexpr const char* kSplitV = "V-resend-cpy";
constexpr const char* kSplitY = "Y-between-12";

// flow_rules with five 12-byte strings, each alerting in both groups
mw::RuleSet split_rules() {
  mw::RuleSet rules = flow_rules();
  const char* strings[] = {kSplitX, kSplitZ, kSplitW, kSplitV, kSplitY};
  for (uint32_t k = 0; k < 5; k++) {
    mw::Content c;
    c.id = 4 + k;
    c.bytes.assign(strings[k], strings[k] + 12);
    c.anchor_class = 8;
    rules.contents[c.id] = c;
    for (uint32_t g = 0; g < 2; g++) {
      mw::Rule r;
      r.id = 10 * g + c.id;
      r.header = g;
      r.action = mw::kVerdictPass | mw::kActionAlert;
      r.contents = {mw::ContentRef{c.id}};
      rules.rules[r.id] = r;
    }
  }
  return rules;
}

int test_hs7(const Args& args) {
  HeldRun run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  enum Kind { kEqual, kDiffer, kTwoRuns };
  struct Case {
    TcpFlow flow;
    uint32_t next = 0;
    bool closed = false;
    Kind kind = kEqual;
    std::string name;
    std::vector<std::string> reported, not_reported;
  };
  std::vector<Case> cases;
  try {
    if (!run.start(args, split_rules())) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;

    for (bool closed : {true, false})
      for (Kind kind : {kEqual, kDiffer, kTwoRuns}) {
        Case c;
        c.flow = random_flow(rng, closed ? 81 : 80);
        c.closed = closed;
        c.kind = kind;
        c.name = std::string(closed ? "fail closed" : "fail open") +
                 (kind == kEqual ? ", equal copies" : kind == kDiffer ? ", differing copies" : ", two held runs");
        board.send(tcp_frame(c.flow, 60, rng, 0x02));
        board.send(segment(c.flow, c.flow.seq, filler(20, rng)));
        c.next = c.flow.seq + 20;
        run.watch(c.flow, c.name);
        cases.push_back(c);
      }

    // the held segments, and each flow's resend
    std::vector<std::vector<uint8_t>> resends;
    for (Case& c : cases) {
      std::string held = c.kind == kEqual ? filler(50, rng) : place(rng, 50, {{10, kSplitW}});
      board.send(segment(c.flow, c.next + 50, held));
      size_t length = c.kind == kTwoRuns ? 250 : 150;
      std::string resend = place(rng, length, {{10, kSplitX}, {length - 40, kSplitZ}});
      if (c.kind == kEqual) resend.replace(50, 50, held);
      if (c.kind == kDiffer) resend.replace(60, 12, kSplitV);
      if (c.kind == kTwoRuns) {
        board.send(segment(c.flow, c.next + 150, filler(50, rng)));
        resend.replace(110, 12, kSplitY);
      }
      resends.push_back(segment(c.flow, c.next, resend));
      c.reported = {kSplitX, kSplitZ};
      if (c.kind != kEqual) c.reported.push_back(kSplitW);
      if (c.kind == kTwoRuns) c.reported.push_back(kSplitY);
      if (c.kind == kDiffer) c.not_reported = {kSplitV};
    }
    run.settle(2000);
    uint64_t holding = run.bench.counter(kCounterHeld) - run.bench.counter(kCounterReinj);
    if (holding != 8) run.bench.failures.add("setup: the design holds " + std::to_string(holding) + " segments, 8 expected");

    // one resend at a time, so that every drain finds a free entry
    for (size_t k = 0; k < cases.size(); k++)
      for (int copy = 0; copy < (cases[k].closed ? 3 : 1); copy++) {
        board.send(resends[k]);
        run.settle(600);
      }
    for (Case& c : cases) {
      uint32_t after = c.next + (c.kind == kTwoRuns ? 250 : 150);
      board.send(segment(c.flow, after, filler(100, rng)));
      board.send(segment(c.flow, after + 100, filler(100, rng)));
    }
    run.settle(4000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }

  // The model's reading of the rule, so that the checks below are not vacuous: the strings of
  // the first copy are reported and the resend's own copy of held bytes is not
  for (const Case& c : cases) {
    const mw::Flow* flow = board.model().flow(model_key(c.flow));
    auto found = [&](const std::string& string) {
      if (!flow) return false;
      for (const mw::Match& m : flow->matches) {
        const mw::Content& content = board.model().rules().contents.at(m.content);
        if (std::string(content.bytes.begin(), content.bytes.end()) == string) return true;
      }
      return false;
    };
    for (const std::string& string : c.reported)
      if (!found(string)) run.bench.failures.add("model: " + c.name + " does not report " + string);
    for (const std::string& string : c.not_reported)
      if (found(string)) run.bench.failures.add("model: " + c.name + " reports " + string);
  }

  finish_checks(run.bench, board, 400000, &run.link);
  board.check_counters(run.bench.counters());
  held_cases::check_ordering_counters(run.bench, board);
  held_cases::check_discontinuities(run.bench, board, run.log);
  check_delivery(run.bench, board);
  for (const auto& [key, name] : run.watched) check_stream(run.bench, board, run.stream, key, name);
  return finish(run.bench, args.test);
}

// ---------------------------------------------------------------------------------------------
// Split resend verdicts. As in test_hs7, one resend at a time over N+50 to N+99 held. X blocks
// and Y drops, so pass 1 blocks one flow of each group (the held copy and the resend's copy are
// then dropped as blocked) and drops on another, a verdict that the copy carries, so the copy
// is dropped by rule ahead of the drop sequence that pass 1 saved. A flow of a third header
// rule has a header-only alert, which must be made once per frame. Another flow also holds
// N+200 to N+299, so its resend N to N+249 is held with the entry N+100 to N+199, comes back
// after the run is held again, is held once more behind the run (a tail hold) and comes back
// last as old data. The last three resends carry a FIN, a RST, or follow a copy with a MAC
// error.
int test_split_verdict(const Args& args) {
  HeldRun run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  mw::RuleSet rules = split_rules();
  for (uint32_t g = 0; g < 2; g++) {
    rules.rules[10 * g + 4].action = mw::kVerdictBlock | mw::kActionAlert;
    rules.rules[10 * g + 8].action = mw::kVerdictDrop;
  }
  mw::HeaderRule other = rules.headers[0];
  other.id = 2;
  other.dport_low = other.dport_high = 82;
  rules.headers[2] = other;
  mw::Rule header_only;
  header_only.id = 30;
  header_only.header = 2;
  header_only.action = mw::kVerdictPass | mw::kActionAlert;
  rules.rules[30] = header_only;
  struct Case {
    TcpFlow flow;
    uint32_t next = 0;
    std::string resend;
    bool run_at_end = false;
    uint8_t flags = 0x18;
    bool bad_first = false;  // a copy with a MAC error goes first
  };
  std::vector<Case> cases;
  try {
    if (!run.start(args, rules)) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    auto add = [&](uint16_t port, const std::vector<std::pair<size_t, std::string>>& strings, bool run_at_end) {
      Case c;
      c.flow = random_flow(rng, port);
      c.run_at_end = run_at_end;
      board.send(tcp_frame(c.flow, 60, rng, 0x02));
      board.send(segment(c.flow, c.flow.seq, filler(20, rng)));
      c.next = c.flow.seq + 20;
      c.resend = place(rng, run_at_end ? 250 : 150, strings);
      cases.push_back(c);
    };
    for (uint16_t port : {uint16_t(80), uint16_t(81)}) {
      add(port, {{10, kSplitX}}, false);
      add(port, {{10, kSplitY}, {110, kSplitZ}}, false);
    }
    add(82, {{110, kSplitZ}}, false);
    add(80, {{10, kSplitW}, {160, kSplitZ}}, true);
    add(80, {{10, kSplitW}, {110, kSplitZ}}, false);
    cases.back().flags = 0x19;
    add(80, {{10, kSplitW}, {110, kSplitZ}}, false);
    cases.back().flags = 0x1C;
    add(80, {{10, kSplitW}, {110, kSplitZ}}, false);
    cases.back().bad_first = true;
    for (Case& c : cases) {
      board.send(segment(c.flow, c.next + 50, filler(50, rng)));
      if (c.run_at_end) board.send(segment(c.flow, c.next + 200, filler(100, rng)));
    }
    run.settle(2000);
    for (Case& c : cases) {
      if (c.bad_first) {
        board.send(segment(c.flow, c.next, c.resend, c.flags), true);
        run.settle(600);
      }
      board.send(segment(c.flow, c.next, c.resend, c.flags));
      run.settle(600);
    }
    for (Case& c : cases)
      if (c.flags == 0x18) board.send(segment(c.flow, c.next + (c.run_at_end ? 300 : 150), filler(100, rng)));
    run.settle(4000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }

  // the cases the model must make: two blocked flows of three drops each, two copies that
  // carry the drop of their pass 1
  const auto& expected = board.model().counters();
  if (expected[mw::evt::kVdtDropBlocked] != 6 || expected[mw::evt::kVdtDropRule] != 2 ||
      expected[mw::evt::kVdtDropTcp] != 0)
    run.bench.failures.add("setup: the model drops " + std::to_string(expected[mw::evt::kVdtDropBlocked]) +
                           " frames as blocked, " + std::to_string(expected[mw::evt::kVdtDropRule]) + " by rule and " +
                           std::to_string(expected[mw::evt::kVdtDropTcp]) + " by the drop sequence, 6, 2 and 0 expected");
  printf("model: VDT_DROP_BLOCKED %lu, VDT_DROP_RULE %lu, VDT_DROP_TCP %lu, VDT_ALERT %lu, holds %lu\n",
         (unsigned long)expected[mw::evt::kVdtDropBlocked], (unsigned long)expected[mw::evt::kVdtDropRule],
         (unsigned long)expected[mw::evt::kVdtDropTcp], (unsigned long)expected[mw::evt::kVdtAlert],
         (unsigned long)board.model().holds_made());
  finish_checks(run.bench, board, 400000, &run.link);
  board.check_counters(run.bench.counters());
  held_cases::check_ordering_counters(run.bench, board);
  held_cases::check_discontinuities(run.bench, board, run.log);
  return finish(run.bench, args.test);
}

// ---------------------------------------------------------------------------------------------
// Split resend whose drain cannot start. Four other flows drain when each resend arrives, so
// pass 1 could not start its drain, and the resend takes the wait rule: it is dropped under
// either mode and changes nothing. Flow A (fail open) holds N+50 to N+99, flow B (fail closed)
// also N+200 to N+299, and their resends are N to N+149 and N to N+249. Once the drains have
// ended, the sender resends once more, and each resend is split as usual. B's copy then ends in
// its run, so it is held again behind the run (a tail hold) and comes back last as old data.
int test_split_wait(const Args& args) {
  HeldRun run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  std::vector<uint64_t> first_ids, second_ids;
  try {
    if (!run.start(args, split_rules())) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    BusyDrains busy;
    busy.hold(board, rng, 80);
    TcpFlow a = random_flow(rng, 80), b = random_flow(rng, 81);
    std::vector<std::pair<TcpFlow*, std::vector<uint8_t>>> resends;
    for (TcpFlow* f : {&a, &b}) {
      bool run_at_end = f == &b;
      board.send(tcp_frame(*f, 60, rng, 0x02));
      uint32_t s = f->seq;
      board.send(segment(*f, s, filler(20, rng)));
      board.send(segment(*f, s + 70, place(rng, 50, {{10, kSplitW}})));
      if (run_at_end) board.send(segment(*f, s + 220, filler(100, rng)));
      size_t length = run_at_end ? 250 : 150;
      resends.push_back({f, segment(*f, s + 20, place(rng, length, {{10, kSplitX}, {length - 40, kSplitZ}}))});
    }
    run.settle(3000);
    run.wait_held(19, 20000);

    busy.close(board, rng);
    board.model().drains_taken(true);
    for (auto& [f, frame] : resends) first_ids.push_back(board.send(frame));
    run.settle(0);
    run.wait_held(3, 100000);
    run.bench.run(2000);
    board.model().drains_taken(false);
    for (auto& [f, frame] : resends) busy.check_taken(run.bench, run.log, *f, f->seq + 20, "the resend");

    for (auto& [f, frame] : resends) {
      second_ids.push_back(board.send(frame));
      run.settle(3000);
    }
    for (auto& [f, frame] : resends) board.send(segment(*f, model_next(board, *f), filler(100, rng)));
    run.settle(4000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  // first resends dropped unsplit, second ones split once (A) and twice (B, its tail hold)
  for (uint64_t id : first_ids)
    if (!board.split_passes(id).empty() || !board.outcome(id).dropped)
      run.bench.failures.add("setup: the model splits frame " + std::to_string(id) + " " +
                             std::to_string(board.split_passes(id).size()) + " times and " +
                             (board.outcome(id).dropped ? "drops" : "passes") + " it, a drop by the wait rule expected");
  for (size_t k = 0; k < second_ids.size(); k++)
    if (board.split_passes(second_ids[k]).size() != k + 1)
      run.bench.failures.add("setup: the model splits frame " + std::to_string(second_ids[k]) + " " +
                             std::to_string(board.split_passes(second_ids[k]).size()) + " times, " +
                             std::to_string(k + 1) + " expected");
  finish_checks(run.bench, board, 400000, &run.link);
  board.check_counters(run.bench.counters());
  held_cases::check_ordering_counters(run.bench, board);
  held_cases::check_discontinuities(run.bench, board, run.log);
  return finish(run.bench, args.test);
}

// ---------------------------------------------------------------------------------------------
// HS-8. With next at 100, 400 to 499 is held first and 250 to 449 later with other bytes over
// 400 to 449. The later segment cannot be held over the entry's start, so group 0 fails open:
// it is scanned to its end with its own copy of 400 to 449, and the held copy comes back
// scanned from 450. The gap closer is then old data.
int test_hs8(const Args& args) {
  HeldRun run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  try {
    if (!run.start(args)) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    TcpFlow f = random_flow(rng, 80);
    board.send(tcp_frame(f, 60, rng, 0x02));
    uint32_t s = f.seq;
    run.watch(f, "overlapping holds");
    board.send(segment(f, s, filler(100, rng)));
    board.send(segment(f, s + 400, place(rng, 100, {{5, "needle-one-q7"}})));
    std::string later = place(rng, 200, {{150, "second-part-z4"}});
    uint64_t later_id = board.send(segment(f, s + 250, later));
    for (uint64_t i = 150; i < 200; i++) run.fail_open[model_key(f)][250 + i] = mw::FirstByte{uint8_t(later[i]), later_id};
    run.settle(2000);
    run.wait_held(2, 20000);
    board.send(segment(f, s + 100, filler(150, rng)));
    board.send(segment(f, s + 500, filler(100, rng)));
    run.settle(4000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_case(args);
}

// ---------------------------------------------------------------------------------------------
// HS-9. With next at 100 the flow holds 200 to 299 and 600 to 899 in four entries. A fifth
// segment 250 to 349 with other bytes over 250 to 299 takes fail open. Skipping the real gap
// at 100 is allowed, but 250 to 299 must not be scanned from the second copy.
int test_hs9(const Args& args) {
  HeldRun run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  try {
    if (!run.start(args)) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    TcpFlow f = random_flow(rng, 80);
    board.send(tcp_frame(f, 60, rng, 0x02));
    uint32_t s = f.seq;
    run.watch(f, "fail open inside a held entry");
    board.send(segment(f, s, filler(100, rng)));
    board.send(segment(f, s + 200, place(rng, 100, {{60, "needle-one-q7"}})));
    for (uint32_t at : {600u, 700u, 800u}) board.send(segment(f, s + at, filler(100, rng)));
    run.settle(2000);
    run.wait_held(4, 20000);
    board.send(segment(f, s + 250, place(rng, 100, {{15, "second-part-z4"}})));
    run.settle(3000);
    board.send(segment(f, model_next(board, f), filler(250, rng)));
    run.settle(3000);
    board.send(segment(f, model_next(board, f), filler(100, rng)));
    run.settle(3000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_case(args);
}

// ---------------------------------------------------------------------------------------------
// HS-13. Flow H holds 200 to 299 and is evicted by eight flows of its cache set, and DRAM
// answers the reads of its hold-timeout FLUSH with errors. That FLW_NONE is not a lost flow, so
// H's held frame must still come back and be scanned once a later FLUSH succeeds. Flow G is then
// held and evicted the same way, and its directory way is cleared in DRAM, which stands for a
// flow that has left the table, so its FLUSH comes back as FLW_NONE. G's held frame must then
// leave or be counted as dropped, and the scan must stop asking for the flow.
int test_hs13(const Args& args) {
  HeldRun run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  Bench& bench = run.bench;
  const uint32_t ticks = 5;
  std::set<uint64_t> gone;
  try {
    tb::DramLayout layout;
    if (!run.start(args)) return finish(bench, args.test);
    bench.write(kAgingRate, 0);

    // one held flow, evicted by eight others of its set; returns its flow index
    auto held_and_evicted = [&](TcpFlow& f, const std::string& name, uint64_t& held_id) -> int64_t {
      board.send(tcp_frame(f, 60, rng, 0x02));
      uint32_t s = f.seq;
      board.send(segment(f, s, filler(100, rng)));
      held_id = board.send(segment(f, s + 200, place(rng, 100, {{20, "needle-one-q7"}})));
      run.settle(2000);
      int64_t index = run.stream.flow_index(model_key(f));
      if (index < 0) throw std::runtime_error(name + " never crossed the mw_ver to mw_rul link");
      uint32_t set = mw_ref::cache_set(mw_ref::flow_hash1(ref_key(f)));
      for (TcpFlow& other : flows_in_set(set, 8, 82, rng)) board.send(tcp_frame(other, 60, rng, 0x02));
      run.settle(3000);
      if (!run.stream.records(kRecEvict, uint32_t(index)))
        throw std::runtime_error(name + " was not evicted by eight flows of its cache set");
      return index;
    };

    // H: the reads of its first FLUSH are answered with errors
    TcpFlow h = random_flow(rng, 80);
    run.watch(h, "flow H");
    uint64_t h_held = 0;
    int64_t h_index = held_and_evicted(h, "flow H", h_held);
    bench.dram.error_probability = 1.0;
    run.hold_timeout(ticks);
    uint64_t asked = bench.cycle();
    bool answered = bench.wait_for([&]() { return run.stream.records(kRecFlush, uint32_t(h_index)) > 0; }, 12000);
    bench.dram.error_probability = 0.0;
    printf("flow H (index %ld): first FLUSH record %lu cycles after its timeout was written\n", (long)h_index,
           (unsigned long)(bench.cycle() - asked));
    if (!answered)
      bench.failures.add("no FLUSH record of flow H within 12,000 cycles of its timeout while DRAM answered reads "
                         "with errors");
    run.settle(uint64_t(run.tick_cycles) * 20);
    run.settle(2000);
    board.send(segment(h, model_next(board, h), filler(60, rng)));
    run.settle(2000);
    run.hold_timeout(0);

    // G: the flow leaves the table while it holds a segment
    TcpFlow g = random_flow(rng, 80);
    uint64_t g_held = 0;
    int64_t g_index = held_and_evicted(g, "flow G", g_held);
    gone.insert(g_held);
    uint64_t bucket = uint64_t(g_index) / 4, way = uint64_t(g_index) % 4;
    if (bucket >= (1ull << layout.buckets_log2)) throw std::runtime_error("flow G lies in the stash");
    std::array<uint8_t, 64> line = bench.dram.read_line((layout.dir >> 6) + bucket);
    line[size_t(44 * way / 8)] &= uint8_t(~(1u << (44 * way % 8)));
    bench.dram.poke((layout.dir >> 6) + bucket, line);

    // G times out; it is not compared with the model, which still has the flow
    size_t flushes_before = run.stream.records(kRecFlush, uint32_t(g_index));
    bench.write(kHoldTimeout, ticks);
    bench.run(uint64_t(run.tick_cycles) * (ticks + 40));
    size_t flushes = run.stream.records(kRecFlush, uint32_t(g_index)) - flushes_before;
    printf("RESULT hs13_gone_flushes %zu FLUSH records in 40 ticks\n", flushes);
    if (flushes > 2)
      bench.failures.add("the hold-timeout scan asked for the lost flow G " + std::to_string(flushes) +
                         " times in 40 ticks");
    bench.write(kHoldTimeout, 0);
  } catch (const std::exception& e) {
    bench.dram.error_probability = 0.0;
    bench.failures.add(std::string("stopped: ") + e.what());
    return finish(bench, args.test);
  }
  return run.finish_case(args, gone);
}

// ---------------------------------------------------------------------------------------------
// Hold timeouts whose nearest held entry lies at next. While four other flows drain, flow A
// (fail open) and flow B (fail closed) each reach a held entry with an in-order segment, and
// one more segment is held behind it. B also holds a third segment beyond a gap. At the hold
// timeout A drains plainly, with no discontinuity and no TRO_HOLD_TIMEOUT, and the string
// across its entry is found. B takes the fail mode, scans the two frames that reach next in
// turn and drops the one beyond the gap, which TRO_HELD_DROP counts. Flow C (fail closed, no
// entry at next) drops its one held frame.
int test_timeout_next(const Args& args) {
  held_cases::Run run(args, 0x0002);
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  try {
    if (!run.start(args)) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    BusyDrains busy;
    busy.hold(board, rng, 80);
    std::vector<TcpFlow> flows;
    std::vector<uint32_t> first;
    for (uint16_t port : {80, 81, 81}) {
      flows.push_back(random_flow(rng, port));
      board.send(tcp_frame(flows.back(), 60, rng, 0x02));
      first.push_back(flows.back().seq);
      board.send(segment(flows.back(), first.back(), filler(100, rng)));
    }
    for (size_t k = 0; k < 2; k++)
      board.send(segment(flows[k], first[k] + 200, place(rng, 100, {{0, "he+boundary"}, {40, "second-part-z4"}})));
    board.send(segment(flows[2], first[2] + 300, place(rng, 100, {{10, "needle-one-q7"}})));
    run.settle(3000);
    run.wait_held(19, 20000);

    busy.close(board, rng);
    board.model().drains_taken(true);
    for (size_t k = 0; k < 2; k++) {
      board.send(segment(flows[k], first[k] + 100, place(rng, 100, {{90, "crossing+t"}})));
      board.send(segment(flows[k], first[k] + 300, place(rng, 100, {{10, "needle-one-q7"}})));
    }
    board.send(segment(flows[1], first[1] + 500, place(rng, 100, {{10, "needle-one-q7"}})));
    run.settle(0);
    run.wait_held(6, 100000);
    run.bench.run(2000);
    board.model().drains_taken(false);
    for (size_t k = 0; k < 2; k++) {
      std::string name = k ? "flow B" : "flow A";
      busy.check_taken(run.bench, run.log, flows[k], first[k] + 100, name + "'s segment that reaches the entry");
      busy.check_taken(run.bench, run.log, flows[k], first[k] + 300, name + "'s segment held behind it");
    }

    uint64_t timeouts = run.bench.counter(kCounterTimeout), drops = run.bench.counter(kCounterHeldDrop);
    uint64_t model_timeouts = board.model().hold_timeouts(), model_drops = board.model().held_drops();
    run.hold_timeout(5);
    run.settle(uint64_t(run.tick_cycles) * 20);
    run.wait_held(0, 20000);
    run.settle(2000);
    uint64_t timeout_rise = run.bench.counter(kCounterTimeout) - timeouts;
    uint64_t drop_rise = run.bench.counter(kCounterHeldDrop) - drops;
    uint64_t want_timeouts = board.model().hold_timeouts() - model_timeouts;
    uint64_t want_drops = board.model().held_drops() - model_drops;
    printf("RESULT timeout_next_timeouts %lu (model %lu)\nRESULT timeout_next_held_drops %lu (model %lu)\n",
           (unsigned long)timeout_rise, (unsigned long)want_timeouts, (unsigned long)drop_rise,
           (unsigned long)want_drops);
    if (timeout_rise != want_timeouts)
      run.bench.failures.add("TRO_HOLD_TIMEOUT rose by " + std::to_string(timeout_rise) + ", the model counts " +
                             std::to_string(want_timeouts));
    if (drop_rise != want_drops)
      run.bench.failures.add("TRO_HELD_DROP rose by " + std::to_string(drop_rise) + ", the model counts " +
                             std::to_string(want_drops));
    for (TcpFlow& f : flows) board.send(segment(f, model_next(board, f), filler(60, rng)));
    run.settle(2000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_run(args);
}

// ---------------------------------------------------------------------------------------------
// A hold timeout during the flow's own drain. With next at 100 the flow holds 200 to 299 and
// three jumbo segments beyond gaps. The gap closer drains them, and the jumbo frames are held
// again under a fresh index. A hold timeout of one 16-cycle tick is written once the drain has
// started, so the fresh index falls due while the later jumbo frames still come back. Its FLUSH
// must change nothing, and the timeout after the drain sends the three frames in sequence
// order under fail open. The run fails as a setup fault unless a FLUSH of the flow crossed the
// link between the first and the last re-held frame.
int test_flush_drain(const Args& args) {
  held_cases::Run run(args, 0x0002);
  run.tick_cycles = 16;
  std::mt19937_64& rng = run.bench.rng;
  Scoreboard& board = run.board;
  StreamLog stream;
  try {
    if (!run.start(args)) return finish(run.bench, args.test);
    run.bench.egress.ready_probability = args.ready;
    TcpFlow f = random_flow(rng, 80);
    board.send(tcp_frame(f, 60, rng, 0x02));
    uint32_t s = f.seq;
    board.send(segment(f, s, filler(100, rng)));
    board.send(segment(f, s + 200, place(rng, 100, {{10, "needle-one-q7"}})));
    std::vector<uint32_t> jumbo;
    for (uint32_t k = 0, at = 400; k < 3; k++, at += uint32_t(kJumbo) + 100) {
      jumbo.push_back(s + at);
      board.send(segment(f, s + at, place(rng, kJumbo, {{100, "second-part-z4"}, {kJumbo - 10, "crossing+t"}})));
    }
    run.settle(3000);
    run.wait_held(4, 20000);

    uint64_t drains = run.bench.counter(kCounterDrain);
    board.send(segment(f, s + 100, filler(100, rng)));
    if (!run.bench.wait_for([&]() { return run.bench.counter(kCounterDrain) > drains; }, 20000))
      throw std::runtime_error("the gap closer started no drain");
    run.hold_timeout(1);
    run.settle(2000);
    run.wait_held(0, 60000);
    run.settle(2000);

    // a FLUSH of the flow between the first and the last re-held START
    int64_t index = stream.flow_index(model_key(f));
    size_t first_rehold = SIZE_MAX, last_rehold = 0;
    for (size_t i = 0; i < stream.packets.size(); i++) {
      const tb::LinkTransfer& t = stream.packets[i].start;
      if (!t.field(tb::link::kStFlowPkt, 1) || !(tb::link_key(t) == model_key(f))) continue;
      if (t.field(tb::link::kStReinj, 1) && t.field(tb::link::kStTroAct, 3) == tb::link::kTroHold) {
        first_rehold = std::min(first_rehold, i);
        last_rehold = std::max(last_rehold, i);
      }
    }
    bool met = false;
    for (const StreamLog::Record& r : stream.stream)
      if (r.type == kRecFlush && int64_t(r.flow) == index && r.after > first_rehold && r.after <= last_rehold) met = true;
    printf("RESULT flush_drain_met %d\n", int(met));
    if (first_rehold == SIZE_MAX)
      run.bench.failures.add("setup: no re-injected frame of the flow was held again");
    else if (!met)
      run.bench.failures.add("setup: no FLUSH of the flow came while its drain still re-held frames");
    board.send(segment(f, model_next(board, f), filler(60, rng)));
    run.settle(2000);
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
    return finish(run.bench, args.test);
  }
  return run.finish_run(args);
}

// ---------------------------------------------------------------------------------------------
// DR-31. New flows first take every handler that misses may take, behind 8,000-cycle DRAM reads.
// Then, with reads at 1,500 cycles, flow A, which holds one segment, and flows B, C and D, which
// hold four jumbo segments each, close their gaps, so their marks take the four handlers kept
// for marks. A sends 160 in-order segments behind its gap closer, which park on its drain
// handler. A's drain ends first, while B, C and D still re-inject, and its handler then has the
// long list to release. Flow E's gap closer is sent 4, 6 or 8 cycles after the first data beat
// of A's frame comes back from DRAM, one offset a trial, so that it reaches the lookup right behind A's re-injected frame
// and may be decided right after A's DRAIN_END, and E keeps sending 300 segments at line rate. Every frame must leave once, in
// order and as the model decides it, within the cycle watchdog. The run fails as a setup fault
// unless in some trial E's gap closer was decided between A's re-injected frame and A's replayed
// list. TRO_DEFER is printed, because the fill of the deferred queue is not visible at the ports.
int test_defer_long(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Scoreboard board(bench, flow_tests::hold_config(0));
  board.model().config().hold_timeout = 0;
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  const int64_t offsets[] = {4, 6, 8};
  try {
    mwc::Image image;
    tb::DramLayout layout;
    if (!bring_up_rules(bench, flow_rules(), args.h3, layout, image)) return finish(bench, args.test);
    board.model().load_rules(image.rules);
    bench.write(kHoldTimeout, 0);
    bench.write(kAgingRate, 0);
    bench.mac.mode = tb::Mac::Mode::kLineRate;

    std::set<uint32_t> sets;
    auto new_flow = [&](uint16_t dport) {
      while (true) {
        TcpFlow f = random_flow(rng, dport);
        if (sets.insert(mw_ref::cache_set(mw_ref::flow_hash1(ref_key(f)))).second) return f;
      }
    };
    std::map<mw::FlowKey, size_t> reinjected;
    struct Start {
      mw::FlowKey key;
      uint32_t seq = 0;
      bool reinjected = false;
    };
    std::vector<Start> starts;  // flow packets of the trial, in link order
    mw::FlowKey watched_a, watched_e;
    uint64_t a_back_cycle = 0, e_cycle = 0;
    auto previous = tb::link_listener;
    tb::link_listener = [&, previous](const tb::LinkTransfer& t) {
      previous(t);
      if (!t.record || t.type != tb::link::kRecStart || !t.field(tb::link::kStFlowPkt, 1)) return;
      bool again = t.field(tb::link::kStReinj, 1) != 0;
      if (again) reinjected[tb::link_key(t)]++;
      starts.push_back(Start{tb::link_key(t), uint32_t(t.field(tb::link::kStTcpSeq, 32)), again});
      if (again && tb::link_key(t) == watched_a && !a_back_cycle) a_back_cycle = bench.cycle();
      if (!again && tb::link_key(t) == watched_e && !e_cycle) e_cycle = bench.cycle();
    };

    // the first read of the held region in a trial, which is A's re-injection
    tb::DramLayout regions;
    uint64_t held_read = 0, held_data = 0;
    uint32_t held_id = 0;
    bench.on_cycle = [&]() {
      Vmw_top* top = bench.top();
      if (held_read && !held_data && top->m_axi_dram_rvalid && top->m_axi_dram_rready &&
          top->m_axi_dram_rid == held_id)
        held_data = bench.cycle();
      if (held_read || !(top->m_axi_dram_arvalid && top->m_axi_dram_arready)) return;
      uint64_t address = top->m_axi_dram_araddr;
      if (address >= regions.held && address < regions.held + 65536ull * 9216) {
        held_read = bench.cycle();
        held_id = top->m_axi_dram_arid;
      }
    };

    uint64_t most_deferred = 0;
    int cases_made = 0;
    for (int64_t offset : offsets) {
      // A, then B, C and D, then E, each with next at 100
      bench.dram.latency = 160;
      std::vector<TcpFlow> flows;
      std::vector<uint32_t> next;
      for (int k = 0; k < 5; k++) {
        flows.push_back(new_flow(80));
        board.send(tcp_frame(flows.back(), 60, rng, 0x02));
        next.push_back(flows.back().seq);
        board.send(segment(flows.back(), next.back(), filler(100, rng)));
      }
      flw_hazard::settle(bench, board, "the openings");
      for (size_t k = 0; k < 5; k++) {
        bool busy = k >= 1 && k <= 3;
        for (uint32_t j = 0; j < (busy ? 4u : 1u); j++)
          board.send(segment(flows[k], next[k] + 200 + uint32_t(kJumbo) * j, filler(busy ? kJumbo : 100, rng)));
      }
      flw_hazard::settle(bench, board, "the holds", 3000);

      // the misses' reads take 8,000 cycles and the re-injection reads 1,500, so every handler
      // that misses may take is still busy when A's drain ends
      bench.dram.latency = 8000;
      uint64_t reads = bench.dram.reads;
      for (int k = 0; k < 64; k++) {
        TcpFlow miss = new_flow(82);
        board.send(tcp_frame(miss, 60, rng, 0x02));
      }
      bench.wait_for([&]() { return bench.dram.reads >= reads + 60; }, 4000);
      bench.dram.latency = 1500;
      mw::FlowKey a_key = model_key(flows[0]), e_key = model_key(flows[4]);
      starts.clear();
      held_read = held_data = a_back_cycle = e_cycle = 0;
      watched_a = a_key;
      watched_e = e_key;
      for (size_t k = 0; k < 4; k++) board.send(segment(flows[k], next[k] + 100, filler(100, rng)));
      for (uint32_t j = 0; j < 160; j++) board.send(segment(flows[0], next[0] + 300 + 100 * j, filler(100, rng)));

      // E's gap closer goes in about when A's frame comes back from DRAM
      if (!bench.wait_for([&]() { return held_read != 0; }, 20000))
        throw std::runtime_error("no read of the held region after the gap closers");
      uint64_t deferred = bench.counter(kCounterDefer);
      if (!bench.wait_for([&]() { return held_data != 0; }, 20000))
        throw std::runtime_error("the first read of the held region was never answered");
      while (bench.cycle() < held_data + uint64_t(offset)) bench.run(1);
      uint64_t e_sent = bench.cycle();

      TcpFlow& last = flows[4];
      board.send(segment(last, next[4] + 100, filler(100, rng)));
      for (uint32_t j = 0; j < 300; j++) board.send(segment(last, next[4] + 300 + 100 * j, filler(100, rng)));
      size_t busy_reads = 0;
      bench.wait_for([&]() {
        busy_reads = bench.dram.read_ids();
        return std::any_of(starts.begin(), starts.end(), [&](const Start& s) { return s.key == e_key; });
      }, 20000);
      flw_hazard::settle(bench, board, "the trial at offset " + std::to_string(offset), 6000);
      uint64_t back_delay = a_back_cycle > held_read ? a_back_cycle - held_read : 0;
      uint64_t travel = e_cycle > e_sent ? e_cycle - e_sent : 0;
      uint64_t trial = bench.counter(kCounterDefer) - deferred;
      most_deferred = std::max(most_deferred, trial);

      // The case is made when E's gap closer is decided after A's re-injected frame and before
      // the eighth of A's later frames, because at most seven are deferred and the rest are
      // replayed from the handler after the DRAIN_END.
      int64_t closer = -1, back = -1, eighth = -1;
      int later = 0;
      uint32_t e_closer_seq = next[4] + 100, a_parked_from = next[0] + 300;
      for (size_t i = 0; i < starts.size(); i++) {
        const Start& start = starts[i];
        if (start.key == e_key && start.seq == e_closer_seq && !start.reinjected && closer < 0) closer = int64_t(i);
        if (start.key == a_key && start.reinjected && back < 0) back = int64_t(i);
        if (start.key == a_key && !start.reinjected && back >= 0 && start.seq - a_parked_from < 160 * 100 &&
            ++later == 8)
          eighth = int64_t(i);
      }
      bool made = back >= 0 && closer > back && eighth > closer;
      cases_made += made;
      printf("offset %ld (A on the link %lu cycles after its read, E's closer %lu cycles after it was sent): TRO_DEFER rose by %lu, read IDs busy at E's closer %zu, link positions of A's re-injected "
             "frame %ld, E's closer %ld, A's eighth later frame %ld\n",
             (long)offset, (unsigned long)back_delay, (unsigned long)travel, (unsigned long)trial, busy_reads, (long)back, (long)closer, (long)eighth);
    }
    printf("RESULT defer_long_deferred_max %lu packets in one trial\n", (unsigned long)most_deferred);
    printf("RESULT defer_long_cases_made %d of %zu trials\n", cases_made, sizeof offsets / sizeof offsets[0]);
    if (!cases_made)
      bench.failures.add("setup: in no trial was E's gap closer decided between A's re-injected frame and A's "
                         "replayed list");
    bench.on_cycle = nullptr;
    finish_checks(bench, board, 400000, &link);
  } catch (const std::exception& e) {
    bench.on_cycle = nullptr;
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

// ---------------------------------------------------------------------------------------------
// DR-35. A 512-bucket table holds two flows a bucket on average, all of them cached. 64-byte frames
// of those flows at line rate run first with aging off and then with AGING_RATE at 0xFFFF, its
// largest value, and an idle timeout that ages nothing. The target is no s_axis_tready stall
// in either run. The DRAM reads of the second run are the aging visits' directory reads,
// because every flow hits.
int test_aging_rate(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Scoreboard board(bench, spec_config());
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  try {
    mwc::Image image;
    tb::DramLayout layout;
    layout.buckets_log2 = 9;
    const uint32_t buckets = 1u << layout.buckets_log2;
    if (!bring_up_rules(bench, flow_rules(), args.h3, layout, image)) return finish(bench, args.test);
    board.model().load_rules(image.rules);
    bench.write(kAgingRate, 0);
    bench.write(kIdleTimeout, 0xFFFF);
    bench.write(kCloseTimeout, 0xFFFF);
    bench.write(kHoldTimeout, 0);

    // two flows a bucket as placement predicts it (the emptier bucket, A on a tie), at most
    // four a cache set so that no flow is evicted
    std::vector<int> fill(buckets, 0);
    std::map<uint32_t, int> per_set;
    std::vector<TcpFlow> flows;
    for (int tries = 0; flows.size() < 2 * buckets && tries < 400000; tries++) {
      TcpFlow f = random_flow(rng, 80);
      mw_ref::FlowHashes h = mw_ref::flow_hashes(ref_key(f), layout.buckets_log2);
      uint32_t bucket = fill[h.bucket_b] < fill[h.bucket_a] ? h.bucket_b : h.bucket_a;
      if (fill[bucket] >= 2 || per_set[h.set] >= 4) continue;
      fill[bucket]++;
      per_set[h.set]++;
      flows.push_back(f);
    }
    bench.mac.mode = tb::Mac::Mode::kLineRate;
    for (TcpFlow& f : flows) board.send(tcp_frame(f, 60, rng, 0x02));
    drain(bench, board, 400000);

    std::vector<int> ways(5, 0);
    for (uint32_t b = 0; b < buckets; b++) {
      std::array<uint8_t, 64> line = bench.dram.read_line((layout.dir >> 6) + b);
      int valid = 0;
      for (int w = 0; w < 4; w++) valid += int(flow_tests::directory_field(line, w, 0, 1));
      ways[size_t(valid)]++;
    }
    printf("%zu flows; buckets with 0 to 4 valid ways: %d %d %d %d %d\n", flows.size(), ways[0], ways[1], ways[2],
           ways[3], ways[4]);
    double mean = double(ways[1] + 2 * ways[2] + 3 * ways[3] + 4 * ways[4]) / double(buckets);
    printf("RESULT aging_rate_ways %.2f valid ways a bucket\n", mean);
    if (mean < 1.95)
      bench.failures.add("setup: the buckets hold " + std::to_string(mean) + " valid ways on average, not two");

    RateResult off = rate_run(bench, board, flows, 60, 60, 6000);
    bench.write(kAgingRate, 0xFFFF);
    bench.run(2000);
    uint64_t reads = bench.dram.reads, hits = bench.counter(10);
    RateResult on = rate_run(bench, board, flows, 60, 60, 20000);
    uint64_t visits = bench.dram.reads - reads, hit_rise = bench.counter(10) - hits;
    bench.write(kAgingRate, 0);
    uint64_t span = bench.mac.last_beat_cycle - bench.mac.first_beat_cycle + 1;
    printf("RESULT aging_rate_off_mpps %.1f Mpps\nRESULT aging_rate_off_stalls %lu cycles\n", off.mpps,
           (unsigned long)off.stalls);
    printf("RESULT aging_rate_max_mpps %.1f Mpps\nRESULT aging_rate_max_stalls %lu cycles\n", on.mpps,
           (unsigned long)on.stalls);
    printf("RESULT aging_rate_max_reads %lu DRAM reads in %lu cycles\n", (unsigned long)visits, (unsigned long)span);
    if (!visits) bench.failures.add("no DRAM read while AGING_RATE was 0xFFFF, so aging did not run");
    if (hit_rise != on.frames)
      bench.failures.add("FLW_HIT rose by " + std::to_string(hit_rise) + " for " + std::to_string(on.frames) +
                         " frames of cached flows");
    if (off.stalls)
      bench.failures.add("s_axis_tready low for " + std::to_string(off.stalls) + " cycles with aging off");
    if (on.stalls)
      bench.failures.add("s_axis_tready low for " + std::to_string(on.stalls) +
                         " cycles with AGING_RATE at 0xFFFF; the target is no stall at line rate");
    finish_checks(bench, board, 400000, &link);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

// returns -1 for a test name that is not one of these
int run(const Args& args) {
  if (args.test == "hs6") return test_hs6(args);
  if (args.test == "hs7") return test_hs7(args);
  if (args.test == "split-verdict") return test_split_verdict(args);
  if (args.test == "split-wait") return test_split_wait(args);
  if (args.test == "hs8") return test_hs8(args);
  if (args.test == "hs9") return test_hs9(args);
  if (args.test == "hs13") return test_hs13(args);
  if (args.test == "timeout-next") return test_timeout_next(args);
  if (args.test == "flush-drain") return test_flush_drain(args);
  if (args.test == "defer-long") return test_defer_long(args);
  if (args.test == "aging-rate") return test_aging_rate(args);
  return -1;
}

}  // namespace hazard_cases
