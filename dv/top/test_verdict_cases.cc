// Fail-closed resends, header-only action masks and packets without flow state (included by top_test.cc)

namespace verdict_cases {

using flow_tests::filler;
using flow_tests::finish_checks;
using flow_tests::hold_config;
using flow_tests::LinkOrder;
using flow_tests::random_flow;
using flow_tests::ref_key;
using flow_tests::segment;
using held_cases::check_discontinuities;
using held_cases::LinkLog;
using hazard_cases::StreamLog;

constexpr int kCounterFlwDramErr = 16, kCounterMemReadErr = 52;

// one bench with its own power-up state, rule set and fail mode
struct Case {
  Bench bench;
  Scoreboard board;
  LinkOrder link;
  LinkLog log;  // built after link, whose listener it chains
  StreamLog stream;
  mwc::Image image;
  tb::DramLayout layout;
  uint32_t closed = 0;

  Case(const Args& args, uint64_t seed, uint32_t fail_closed)
      : bench(seed, args.watchdog, args.seconds), board(bench, hold_config(fail_closed)), closed(fail_closed) {}

  // The tables go on mw_csr's table write bus, which takes half the cycles of TBL_* writes
  // (test-top-tableload compares the two loads).
  bool start(const Args& args, const mw::RuleSet& rules) {
    image = mwc::compile(rules, mw_ref::read_h3_table(args.h3), mwc::Options());
    for (const std::string& line : image.refused) bench.failures.add("compiler refused " + line);
    bench.reset(16);
    bench.run(4);
    if (!bench.bring_up(layout, 400000)) return false;
    tb::load_tables(bench, image.writes, (bench.read(tb::reg::kStatus) >> 2) & 1);
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kFailMode, closed);
    bench.mac.mode = tb::Mac::Mode::kBurst;
    bench.egress.ready_probability = args.ready;
    return true;
  }

  // until the MAC has taken every frame, then some cycles more
  void settle(uint64_t cycles) {
    uint64_t start = bench.cycle();
    while (!bench.mac.idle() && bench.cycle() - start < 60000) bench.run(16);
    if (!bench.mac.idle()) throw std::runtime_error("ingress stalled for 60,000 cycles");
    bench.run(cycles);
    if (bench.top()->irq) bench.service_alerts();
  }

  // every frame, verdict, alert and counter against the model, and the scans on the link
  void check() {
    finish_checks(bench, board, 200000, &link);
    board.check_counters(bench.counters());
    check_discontinuities(bench, board, log);
  }

  // the model's decision of a frame, which the case needs to mean what it says
  void expect_model(uint64_t id, bool dropped, mw::Reason reason, const std::string& what) {
    const mw::Outcome& out = board.outcome(id);
    if (out.dropped != dropped || out.reason != reason)
      bench.failures.add("setup: the model decides " + what + " as " + (out.dropped ? "dropped " : "passed ") +
                         mw::reason_name(out.reason) + ", the case needs " + (dropped ? "dropped " : "passed ") +
                         mw::reason_name(reason));
  }

  // none of these frames may leave on m_axis (a resend has the bytes of its first copy)
  void expect_kept(const std::vector<uint64_t>& ids, const std::string& what) {
    std::set<std::vector<uint8_t>> kept;
    for (uint64_t id : ids) kept.insert(board.frame(id));
    for (const std::vector<uint8_t>& bytes : kept) {
      size_t copies = 0;
      for (const tb::EgressFrame& e : bench.egress.frames) copies += e.bytes == bytes;
      if (copies)
        bench.failures.add(what + " left on m_axis " + std::to_string(copies) + (copies == 1 ? " time" : " times"));
    }
  }
};

mw::Content content(uint32_t id, const std::string& text, int anchor_class) {
  mw::Content c;
  c.id = id;
  c.bytes.assign(text.begin(), text.end());
  c.anchor_class = anchor_class;
  return c;
}

// header rule 5 of group 2 takes TCP to port 3000
constexpr uint16_t kFailPort = 3000;
constexpr uint32_t kFailGroup = 2;

mw::RuleSet fail_rules() {
  mw::RuleSet rules;
  mw::HeaderRule h;
  h.id = 5;
  h.group = int(kFailGroup);
  h.proto = 6;
  h.dport_low = h.dport_high = kFailPort;
  rules.headers[h.id] = h;
  return rules;
}

// ---------------------------------------------------------------------------------------------
// A segment failed closed behind mw_tro, by a chain overflow (chain) or a set overflow (set),
// then the sender's identical resend 500 cycles later. The first is dropped with VDT_DROP_FAIL
// and saves the drop sequence, so the resend is dropped with VDT_DROP_TCP.
int test_fail_resend(const Args& args) {
  bool chain = args.test == "fail-chain";
  mw::RuleSet rules = fail_rules();
  std::string first, second;
  if (chain) {
    // eight 'k' open five candidates of the 30-byte string, one more than a flow keeps
    rules.contents[1] = content(1, std::string(30, 'k'), 4);
    mw::Rule r;
    r.id = 1;
    r.header = 5;
    r.action = mw::kVerdictPass | mw::kActionAlert;
    r.contents = {mw::ContentRef{1}};
    rules.rules[r.id] = r;
    first = "012345";
    second = "678" + std::string(8, 'k');
  } else {
    // every occurrence of A takes an entry, so the 33rd overflows the 32-entry set
    rules.contents[1] = content(1, "quack", 4);
    rules.contents[2] = content(2, "vwxyz", 4);
    mw::Rule r;
    r.id = 1;
    r.header = 5;
    r.action = mw::kVerdictPass | mw::kActionAlert;
    mw::ContentRef b{2};
    b.distance = 2;
    b.within = 6;
    r.contents = {mw::ContentRef{1}, b};
    rules.rules[r.id] = r;
    first = "01234";
    for (int i = 0; i < 34; i++) second += "quack" + std::to_string(i % 10);
  }

  Case run(args, args.seed, 1u << kFailGroup);
  try {
    if (!run.start(args, rules)) return finish(run.bench, args.test);
    TcpFlow flow = random_flow(run.bench.rng, kFailPort);
    uint32_t seq = flow.seq;
    uint64_t one = run.board.send(segment(flow, seq, first));
    run.settle(500);
    uint64_t two = run.board.send(segment(flow, seq + uint32_t(first.size()), second));
    run.settle(500);
    uint64_t resend = run.board.send(segment(flow, seq + uint32_t(first.size()), second));
    run.settle(3000);

    run.expect_model(one, false, mw::Reason::kNone, "the first segment");
    run.expect_model(two, true, mw::Reason::kFail, "the overflowing segment");
    run.expect_model(resend, true, mw::Reason::kTcp, "its resend");
    const auto& counters = run.board.model().counters();
    if (chain ? counters[mw::evt::kVerChainOvf] != 1 : counters[mw::evt::kRulSetOvf] != 2)
      run.bench.failures.add(std::string("setup: the model counts ") +
                             (chain ? "VER_CHAIN_OVF " + std::to_string(counters[mw::evt::kVerChainOvf]) + ", not 1"
                                    : "RUL_SET_OVF " + std::to_string(counters[mw::evt::kRulSetOvf]) + ", not 2"));
    run.check();
    run.expect_kept({two, resend}, "the segment failed closed (or its resend)");
  } catch (const std::exception& e) {
    run.bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(run.bench, args.test);
}

// ---------------------------------------------------------------------------------------------
// Header rules 20 and 21 take TCP to port 2000. Header-only rule 120 drops on header 20, and
// rule 121 blocks on header 21 (first case) or on header 20 too (second case, both mask bits on
// one header rule); in the third case rule 120 also alerts. Two segments of one flow follow:
// the first is dropped by rule and blocks the flow, the second is dropped as blocked.
int test_ho_mask(const Args& args) {
  const char* names[3] = {"drop on rule 20 and block on rule 21", "drop and block on rule 20",
                          "drop and alert on rule 20, block on rule 21"};
  std::vector<std::string> findings;
  for (int variant = 0; variant < 3; variant++) {
    mw::RuleSet rules;
    for (uint32_t id : {20u, 21u}) {
      mw::HeaderRule h;
      h.id = id;
      h.proto = 6;
      h.dport_low = h.dport_high = 2000;
      rules.headers[id] = h;
    }
    mw::Rule drop;
    drop.id = 120;
    drop.header = 20;
    drop.action = mw::kVerdictDrop | (variant == 2 ? mw::kActionAlert : 0);
    rules.rules[drop.id] = drop;
    mw::Rule block;
    block.id = 121;
    block.header = variant == 1 ? 20 : 21;
    block.action = mw::kVerdictBlock;
    rules.rules[block.id] = block;

    Case run(args, args.seed + uint64_t(variant), 0);
    try {
      if (run.start(args, rules)) {
        TcpFlow flow = random_flow(run.bench.rng, 2000);
        uint64_t one = run.board.send(segment(flow, flow.seq, filler(20, run.bench.rng)));
        uint64_t two = run.board.send(segment(flow, flow.seq + 20, filler(20, run.bench.rng)));
        run.settle(3000);
        run.expect_model(one, true, mw::Reason::kRule, "the first segment");
        run.expect_model(two, true, mw::Reason::kBlocked, "the second segment");
        const mw::Outcome& out = run.board.outcome(one);
        if ((out.actions & mw::kVerdictMask) != mw::kVerdictBlock || out.has_alert != (variant == 2) ||
            (out.has_alert && out.alert.action != (mw::kVerdictBlock | mw::kActionAlert)))
          run.bench.failures.add("setup: the model's action for the first segment is " + std::to_string(out.actions));
        run.check();
        run.expect_kept({one}, "the segment dropped by header-only rule");
        run.expect_kept({two}, "the segment of the blocked flow");
      }
    } catch (const std::exception& e) {
      run.bench.failures.add(std::string("stopped: ") + e.what());
    }
    tb::check_verdict_sum(run.bench);
    printf("%s %s\n", run.bench.failures.any() ? "failed:" : "passed:", names[variant]);
    for (const std::string& line : run.bench.failures.lines) findings.push_back(std::string(names[variant]) + ": " + line);
  }
  for (const std::string& line : findings) printf("  %s\n", line.c_str());
  if (!findings.empty()) {
    printf("FAIL test-top-%s (%zu findings)\n", args.test.c_str(), findings.size());
    return 1;
  }
  printf("PASS test-top-%s\n", args.test.c_str());
  return 0;
}

// ---------------------------------------------------------------------------------------------
// The first TCP segment of a new flow of a fail-open group, one of whose two directory line
// reads is answered SLVERR or DECERR, from four power-up states. The packet has no flow state,
// so it is scanned whole from stream offset 0 as a discontinuity and passes. The flow's next
// segment, 500 cycles later, starts it as a new flow. The slice RAM that mw_tro reads for a
// packet without a slot holds whatever it powered up with, so the states are those that put a
// live held entry under the scan.
// mw_tro's slice RAM, and the held fields of a slice as the bound checker reads them: the valid
// bit, four entries of a 16-bit offset and a 14-bit length, and an owed bit per entry
const char* const kSliceRam = "TOP.mw_top.u_tro.u_pipe.u_slice.u_ram";
constexpr int kHeldValid = 69, kHeldEntries = 100, kHeldOwed = 223;
constexpr uint32_t kFirstBytes = 120;

// Live held entries of a slot's slice, and how many of them share a byte with a scan, in the
// checker's 16-bit arithmetic
int held_over_scan(const tb::RamContents& ram, uint32_t slot, uint32_t scan_offset, uint32_t scan_length,
                   int& live) {
  live = 0;
  if (slot >= uint32_t(ram.depth)) return 0;
  const uint32_t* row = ram.words.data() + size_t(slot) * size_t(ram.row_words());
  auto bits = [&](int lsb, int width) {
    uint32_t value = 0;
    for (int i = 0; i < width; i++) value |= ((row[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1u) << i;
    return value;
  };
  int over = 0;
  for (int k = 0; k < 4; k++) {
    uint32_t offset = bits(kHeldEntries + 30 * k, 16), length = bits(kHeldEntries + 30 * k + 16, 14);
    if (!bits(kHeldValid, 1) || bits(kHeldOwed + k, 1) || length == 0) continue;
    live++;
    uint32_t to_scan = (scan_offset - offset) & 0xFFFF, from_scan = (offset - scan_offset) & 0xFFFF;
    if (scan_length != 0 && (to_scan < length || from_scan < scan_length)) over++;
  }
  return over;
}

int test_dir_error(const Args& args) {
  std::vector<std::string> findings;
  int reached = 0, named = 0;

  // Power-up states whose slice at slot 0, which the STARTs of these packets have named, has a
  // live held entry under the scan. Building a model sets its power-up state, so each is looked
  // at before any run.
  std::vector<uint64_t> seeds;
  for (uint64_t seed = args.seed; seeds.size() < 4 && seed < args.seed + 400; seed++) {
    Bench probe(seed, args.watchdog, args.seconds);
    tb::claim_rams();
    tb::RamContents slices;
    if (!tb::read_ram(kSliceRam, slices)) {
      printf("FAIL test-top-%s: no RAM %s\n", args.test.c_str(), kSliceRam);
      return 1;
    }
    int live = 0;
    if (held_over_scan(slices, 0, 0, kFirstBytes, live)) seeds.push_back(seed);
  }

  for (size_t k = 0; k < seeds.size(); k++) {
    int response = (k & 1) ? 3 : 2;
    bool line_b = (k >> 1) & 1;
    uint64_t seed = seeds[k];
    char name[96];
    snprintf(name, sizeof name, "power-up state %lu, %s on directory line %c", (unsigned long)seed,
             response == 2 ? "SLVERR" : "DECERR", line_b ? 'B' : 'A');
    Case run(args, seed, 0);
    tb::RamContents slices;
    try {
      if (run.start(args, flow_tests::flow_rules())) {
        tb::claim_rams();
        if (!tb::read_ram(kSliceRam, slices)) throw std::runtime_error(std::string("no RAM ") + kSliceRam);
        TcpFlow flow = random_flow(run.bench.rng, 80);
        mw_ref::FlowHashes h = mw_ref::flow_hashes(ref_key(flow), run.layout.buckets_log2);
        run.bench.dram.read_errors[(run.layout.dir >> 6) + (line_b ? h.bucket_b : h.bucket_a)] = response;
        std::string first = filler(kFirstBytes, run.bench.rng), second = filler(60, run.bench.rng);
        first.replace(40, 13, "needle-one-q7");
        second.replace(10, 14, "second-part-z4");
        uint64_t one = run.board.send(segment(flow, flow.seq, first), false, true);
        run.settle(500);
        uint64_t two = run.board.send(segment(flow, flow.seq + uint32_t(first.size()), second));
        run.settle(3000);

        const mw::Outcome& out = run.board.outcome(one);
        if (out.dropped || !out.discontinuity || out.stream_start != 0 || out.new_bytes != first.size() ||
            !out.has_alert)
          run.bench.failures.add("setup: the model does not scan the first segment whole as a discontinuity");
        run.expect_model(two, false, mw::Reason::kNone, "the second segment");
        if (run.bench.dram.read_errors_taken != 1)
          run.bench.failures.add("setup: the directory line was never read, so no error response was given");
        std::array<uint64_t, 64> values = run.bench.counters();
        if (values[kCounterFlwDramErr] != 1 || values[kCounterMemReadErr] != 1)
          run.bench.failures.add("FLW_DRAM_ERR reads " + std::to_string(values[kCounterFlwDramErr]) +
                                 " and MEM_READ_ERR " + std::to_string(values[kCounterMemReadErr]) + ", 1 each expected");
        run.check();
      }
    } catch (const std::exception& e) {
      run.bench.failures.add(std::string("stopped: ") + e.what());
    }
    // the slice at power-up of the slot that the packet's START named
    for (const StreamLog::Packet& packet : run.stream.packets) {
      if (!packet.start.field(tb::link::kStFlowPkt, 1)) continue;
      int live = 0, over = held_over_scan(slices, packet.start.slot, 0, kFirstBytes, live);
      printf("%s: START names slot %u, whose power-up slice has %d live held entries, %d of them over the scan\n",
             name, packet.start.slot, live, over);
      named++;
      reached += over > 0;
      break;
    }
    tb::check_verdict_sum(run.bench);
    printf("%s %s\n", run.bench.failures.any() ? "failed:" : "passed:", name);
    for (const std::string& line : run.bench.failures.lines) findings.push_back(std::string(name) + ": " + line);
  }
  if (seeds.size() < 4) findings.push_back("setup: only " + std::to_string(seeds.size()) + " of 400 power-up states "
                                           "have a live held entry under the scan at slot 0");
  if (named && !reached)
    findings.push_back("setup: in no run did the START name a slot with a live held entry under the scan");
  for (const std::string& line : findings) printf("  %s\n", line.c_str());
  if (!findings.empty()) {
    printf("FAIL test-top-%s (%zu findings)\n", args.test.c_str(), findings.size());
    return 1;
  }
  printf("PASS test-top-%s\n", args.test.c_str());
  return 0;
}

int run(const Args& args) {
  if (args.test == "fail-chain" || args.test == "fail-set") return test_fail_resend(args);
  if (args.test == "ho-mask") return test_ho_mask(args);
  if (args.test == "dir-error") return test_dir_error(args);
  return -1;
}

}  // namespace verdict_cases
