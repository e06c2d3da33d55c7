// Long flows, the split request of one anchor and one flow at line rate (included by test_content.cc)

constexpr uint64_t kStreamWrap = uint64_t(1) << 32;

// A stretch of one flow's stream, filler with strings placed at absolute offsets
struct StreamText {
  uint64_t origin = 0;
  std::string bytes;

  StreamText(uint64_t from, size_t length) : origin(from), bytes(length, '.') {}
  void put(uint64_t at, const std::string& text) { bytes.replace(size_t(at - origin), text.size(), text); }
  std::string cut(uint64_t from, uint64_t to) const {
    return bytes.substr(size_t(from - origin), size_t(to - from));
  }
};

uint64_t bits_of(const std::array<uint8_t, 64>& line, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) value |= uint64_t(line[size_t((lsb + i) / 8)] >> ((lsb + i) % 8) & 1) << i;
  return value;
}

void set_bits(std::array<uint8_t, 64>& line, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    size_t at = size_t((lsb + i) / 8);
    uint8_t mask = uint8_t(1u << ((lsb + i) % 8));
    line[at] = uint8_t((line[at] & ~mask) | (((value >> i) & 1) ? mask : 0));
  }
}

// context fields of the volatile beat, bit positions within that beat
constexpr int kCxSeqValid = 531 - 512, kCxNextSeq = 532 - 512, kCxBaseSeq = 564 - 512;

// DRAM line of a flow's volatile context beat, found through its directory way; 0 when the
// directory does not hold the flow
uint64_t context_line(Bench& bench, const tb::DramLayout& layout, const Sender& flow) {
  mw_ref::FlowHashes hashes = mw_ref::flow_hashes(flow.ref_key(), layout.buckets_log2);
  for (uint32_t bucket : {hashes.bucket_a, hashes.bucket_b}) {
    std::array<uint8_t, 64> line = bench.dram.read_line((layout.dir >> 6) + bucket);
    if (!bench.dram.written((layout.dir >> 6) + bucket)) continue;
    for (int way = 0; way < 4; way++)
      if (bits_of(line, 44 * way, 1) && bits_of(line, 44 * way + 1, 32) == hashes.fingerprint)
        return (layout.ctx >> 6) + (uint64_t(bucket) * 4 + uint64_t(way)) * 2 + 1;
  }
  return 0;
}

mw::Content text_content(uint32_t id, const std::string& text, int anchor_class = 4) {
  mw::Content c;
  c.id = id;
  c.bytes.assign(text.begin(), text.end());
  c.anchor_class = anchor_class;
  return c;
}

mw::Rule alert_rule(uint32_t id, std::vector<mw::ContentRef> contents) {
  mw::Rule rule;
  rule.id = id;
  rule.header = 1;
  rule.action = mw::kVerdictPass | mw::kActionAlert;
  rule.contents = std::move(contents);
  return rule;
}

mw::ContentRef with(uint32_t content, int64_t offset, int64_t depth, int64_t distance, int64_t within) {
  mw::ContentRef ref;
  ref.content = content;
  ref.offset = offset;
  ref.depth = depth;
  ref.distance = distance;
  ref.within = within;
  return ref;
}

bool matched(const mw::Outcome& out, uint32_t rule) {
  return std::find(out.rules.begin(), out.rules.end(), rule) != out.rules.end();
}

// A flow whose context starts 300 bytes before the 4 GiB wrap of the stream offset. Its base
// sequence number is moved back in DRAM while the flow is evicted, so the fetch after the
// eviction brings the new base. Distance and within pair occurrences on both sides of the wrap,
// and offset and depth must fail after it although the 32-bit offsets there are small.
int test_wrap(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  Strings strings;
  const char* texts[] = {"alpha1", "bravo2", "charl3", "delta4", "echo55", "foxtr6", "golf77"};
  for (uint32_t i = 0; i < 7; i++) strings.rules.contents[i + 1] = text_content(i + 1, texts[i]);
  const int64_t u = mw::kUnset;
  auto& rules = strings.rules.rules;
  rules[10] = alert_rule(10, {mw::ContentRef{1}, with(2, u, u, u, 50)});
  rules[11] = alert_rule(11, {mw::ContentRef{1}, with(3, u, u, 20, u)});
  rules[12] = alert_rule(12, {with(4, 0, 400, u, u)});
  rules[13] = alert_rule(13, {with(5, 5, u, u, u)});
  rules[14] = alert_rule(14, {mw::ContentRef{6}});
  rules[15] = alert_rule(15, {mw::ContentRef{1}, with(3, u, u, u, 50)});
  rules[16] = alert_rule(16, {mw::ContentRef{1}, with(7, u, u, u, 260)});

  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  mwc::Options compile_options;
  compile_options.shared_from = kSharedFrom;
  mwc::Image image = mwc::compile(strings.rules, h3, compile_options);
  mw::Config config = content_config();
  Checker checker(bench, config);
  checker.model().load_rules(image.rules);
  tb::DramLayout layout;
  try {
    if (!bring_up(bench, image, layout, 0, true)) return report(bench, options.test);
    bench.mac.mode = tb::Mac::Mode::kBurst;

    // the flow, then eight more of its cache set so that it is evicted
    std::vector<Sender> set = same_set(bench.rng, 9);
    Sender& flow = set[0];
    checker.send(flow.frame("", 0x02));
    settle(bench, checker, 100000);
    uint64_t evictions = bench.counter(14);
    for (size_t i = 1; i < set.size(); i++) checker.send(set[i].frame("", 0x02));
    settle(bench, checker, 200000);
    bench.run(4000);
    if (bench.counter(14) == evictions) checker.fail("no eviction after eight flows of the same cache set");

    uint64_t line = context_line(bench, layout, flow);
    if (!line || !bench.dram.written(line)) {
      checker.fail("the flow's context was not written back to DRAM, so its base cannot be moved");
      finish_checks(bench, checker);
      return report(bench, options.test);
    }
    std::array<uint8_t, 64> beat = bench.dram.read_line(line);
    uint32_t next_seq = uint32_t(bits_of(beat, kCxNextSeq, 32)), base_seq = uint32_t(bits_of(beat, kCxBaseSeq, 32));
    if (!bits_of(beat, kCxSeqValid, 1) || next_seq != flow.seq || base_seq != flow.seq)
      checker.fail("the evicted context holds next " + std::to_string(next_seq) + " and base " +
                   std::to_string(base_seq) + ", the SYN gave both " + std::to_string(flow.seq));
    const uint64_t origin = kStreamWrap - 300;
    set_bits(beat, kCxBaseSeq, 32, uint32_t(base_seq - uint32_t(origin)));
    bench.dram.poke(line, beat);
    Sender copy = flow;
    std::vector<uint8_t> probe = copy.frame("");
    if (!checker.model().move_stream(mw::parse_frame(probe.data(), probe.size(), config).key, origin))
      checker.fail("the model could not move the flow's stream");

    // the stream around the wrap, W = 2^32
    const uint64_t wrap = kStreamWrap;
    StreamText stream(origin, 700);
    stream.put(origin + 10, texts[4]);   // offset 5 holds before the wrap
    stream.put(origin + 30, texts[3]);   // too deep
    stream.put(origin + 150, texts[4]);  // and after a pure ACK in the upper half
    stream.put(wrap - 40, texts[0]);     // ends at W - 35
    stream.put(wrap - 3, texts[5]);      // across the wrap and a segment boundary
    stream.put(wrap + 5, texts[1]);      // within 50 of W - 35
    stream.put(wrap + 60, texts[2]);     // distance 20 holds, within 50 does not
    stream.put(wrap + 210, texts[6]);    // within 260 of W - 35, in a later packet
    stream.put(wrap + 250, texts[3]);    // depth 400 would hold on the low 32 bits
    stream.put(wrap + 300, texts[4]);    // offset 5 would hold on the low 32 bits
    // the second packet ends one byte short of 2^32, because a packet that reaches it checks
    // every event as past 4 GiB
    const uint64_t cuts[] = {origin, origin + 100, wrap - 1, wrap + 200, wrap + 400};
    std::vector<uint64_t> ids;
    for (int i = 0; i < 4; i++) {
      ids.push_back(checker.send(flow.frame(stream.cut(cuts[i], cuts[i + 1]))));
      if (i == 0) ids.push_back(checker.send(flow.frame("", 0x10)));
    }
    settle(bench, checker, 200000);
    finish_checks(bench, checker);

    // the model's own reading of the cases, so that a model slip cannot hide a design fault
    const std::vector<std::vector<uint32_t>> expected = {{13}, {}, {13}, {14, 10, 11}, {16}};
    for (size_t i = 0; i < ids.size(); i++) {
      const mw::Outcome& out = checker.outcome(ids[i]);
      std::set<uint32_t> got(out.rules.begin(), out.rules.end());
      std::set<uint32_t> want(expected[i].begin(), expected[i].end());
      if (got != want) {
        std::string text;
        for (uint32_t r : got) text += " " + std::to_string(r);
        checker.fail("model: frame " + std::to_string(i + 1) + " after the move matches rules" + text +
                     ", the cases need another set");
      }
    }
    printf("RESULT wrap_events %lu events\n", (unsigned long)checker.events_checked());
    printf("RESULT wrap_alerts %zu records\n", bench.ring.records.size());
  } catch (const std::exception& e) {
    checker.fail(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}

// Two flows of one cache set, evicted and moved in DRAM. The first carries B and C near the
// stream start and then jumps to 2.5 GiB, where A and D come more than 2^31 bytes later. Below
// the wrap the relative tests are plain numbers, so "A, then B distance 0" must not match and
// "C, then D distance 0" must. The second starts 128 bytes before 2^32 and its first packet
// crosses it. X ends past the wrap, Y (inside X) ends before it, and every check of the packet
// is past 4 GiB, so neither "X depth 200, then Y" nor "Y offset 5" may match.
int test_wrapfix(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  Strings strings;
  const std::string long_x = "xray" + std::string("yankee") + "-over-the-wrap-line-0123456789";
  const char* texts[] = {"alpha1", "bravo2", "charl3", "delta4", "yankee", "zulu99"};
  for (uint32_t i = 0; i < 4; i++) strings.rules.contents[i + 1] = text_content(i + 1, texts[i]);
  strings.rules.contents[5] = text_content(5, long_x);
  strings.rules.contents[6] = text_content(6, texts[4]);
  strings.rules.contents[7] = text_content(7, texts[5]);
  const int64_t u = mw::kUnset;
  auto& rules = strings.rules.rules;
  rules[20] = alert_rule(20, {mw::ContentRef{1}, with(2, u, u, 0, u)});
  rules[21] = alert_rule(21, {mw::ContentRef{3}, with(4, u, u, 0, u)});
  rules[22] = alert_rule(22, {mw::ContentRef{1}, with(2, u, u, u, 100)});
  rules[30] = alert_rule(30, {with(5, u, 200, u, u), mw::ContentRef{6}});
  rules[31] = alert_rule(31, {mw::ContentRef{5}, mw::ContentRef{7}});
  rules[32] = alert_rule(32, {with(6, 5, u, u, u)});
  rules[33] = alert_rule(33, {mw::ContentRef{6}});

  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  mwc::Options compile_options;
  compile_options.shared_from = kSharedFrom;
  mwc::Image image = mwc::compile(strings.rules, h3, compile_options);
  mw::Config config = content_config();
  Checker checker(bench, config);
  checker.model().load_rules(image.rules);
  tb::DramLayout layout;
  try {
    if (!bring_up(bench, image, layout, 0, true)) return report(bench, options.test);
    bench.mac.mode = tb::Mac::Mode::kBurst;

    // both flows, the first with B at 100 and C at 150, then ten more of their cache set
    std::vector<Sender> set = same_set(bench.rng, 12);
    Sender& apart = set[0];
    Sender& cross = set[1];
    checker.send(apart.frame("", 0x02));
    checker.send(cross.frame("", 0x02));
    StreamText low(0, 300);
    low.put(100, texts[1]);
    low.put(150, texts[2]);
    uint64_t low_id = checker.send(apart.frame(low.cut(0, 300)));
    settle(bench, checker, 100000);
    uint64_t evictions = bench.counter(14);
    for (size_t i = 2; i < set.size(); i++) checker.send(set[i].frame("", 0x02));
    settle(bench, checker, 200000);
    bench.run(4000);
    if (bench.counter(14) < evictions + 2) checker.fail("fewer than two evictions after ten flows of the same cache set");

    // new base sequence numbers, so that the next byte of each flow lands where the case needs it
    const uint64_t far = 0xA0000000u, origin = kStreamWrap - 0x80;
    struct Move {
      Sender* flow;
      uint64_t offset;
    };
    bool moved = true;
    for (Move move : {Move{&apart, far}, Move{&cross, origin}}) {
      uint64_t line = context_line(bench, layout, *move.flow);
      if (!line || !bench.dram.written(line)) {
        checker.fail("a flow's context was not written back to DRAM, so its base cannot be moved");
        moved = false;
        continue;
      }
      std::array<uint8_t, 64> beat = bench.dram.read_line(line);
      uint32_t next_seq = uint32_t(bits_of(beat, kCxNextSeq, 32));
      if (!bits_of(beat, kCxSeqValid, 1) || next_seq != move.flow->seq)
        checker.fail("the evicted context holds next " + std::to_string(next_seq) + ", the flow sends " +
                     std::to_string(move.flow->seq));
      set_bits(beat, kCxBaseSeq, 32, uint32_t(next_seq - uint32_t(move.offset)));
      bench.dram.poke(line, beat);
      Sender copy = *move.flow;
      std::vector<uint8_t> probe = copy.frame("");
      if (!checker.jump_stream(mw::parse_frame(probe.data(), probe.size(), config).key, move.offset))
        checker.fail("the model could not move a flow's stream");
    }
    if (!moved) {
      finish_checks(bench, checker);
      return report(bench, options.test);
    }

    // A at 2.5 GiB + 10 after B, D 2.5 GiB after C
    StreamText high(far, 200);
    high.put(far + 10, texts[0]);
    high.put(far + 40, texts[3]);
    uint64_t high_id = checker.send(apart.frame(high.cut(far, far + 200)));

    // X from 2^32 - 24 to 2^32 + 15, Y from 2^32 - 20, then Z in the next packet
    StreamText around(origin, 0x280);
    around.put(kStreamWrap - 24, long_x);
    around.put(origin + 0x240, texts[5]);
    uint64_t cross_id = checker.send(cross.frame(around.cut(origin, origin + 0x200)));
    uint64_t after_id = checker.send(cross.frame(around.cut(origin + 0x200, origin + 0x280)));
    settle(bench, checker, 200000);
    finish_checks(bench, checker);

    // the model's own reading of the cases, so that a model slip cannot hide a design fault
    const std::vector<std::pair<uint64_t, std::set<uint32_t>>> expected = {
        {low_id, {}}, {high_id, {21, 22}}, {cross_id, {33}}, {after_id, {31}}};
    const char* names[] = {"B and C", "A and D at 2.5 GiB", "X and Y across 2^32", "Z after the wrap"};
    for (size_t i = 0; i < expected.size(); i++) {
      const mw::Outcome& out = checker.outcome(expected[i].first);
      std::set<uint32_t> got(out.rules.begin(), out.rules.end());
      if (got != expected[i].second) {
        std::string text;
        for (uint32_t r : got) text += " " + std::to_string(r);
        checker.fail(std::string("model: the packet with ") + names[i] + " matches rules" + text +
                     ", the case needs another set");
      }
    }
    printf("RESULT wrapfix_events %lu events\n", (unsigned long)checker.events_checked());
    printf("RESULT wrapfix_alerts %zu records\n", bench.ring.records.size());
  } catch (const std::exception& e) {
    checker.fail(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}

// One flow with 1,000 occurrences of a positional content and 40 single-content matches. Only
// the last occurrence can complete the final rule, and no insert may find the set full.
int test_setcap(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  Strings strings;
  const std::string common = "posit1", last = "qfinal";
  strings.rules.contents[1] = text_content(1, common);
  strings.rules.contents[2] = text_content(2, last);
  const int64_t u = mw::kUnset;
  strings.rules.rules[1] = alert_rule(1, {mw::ContentRef{1}, with(2, u, u, u, 8)});
  std::vector<std::string> singles;
  for (uint32_t i = 0; i < 40; i++) {
    char text[16];
    snprintf(text, sizeof text, "n%02uxk%c", i, char('a' + i % 26));
    singles.push_back(text);
    strings.add(100 + i, text, 4);
  }

  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  mwc::Options compile_options;
  compile_options.shared_from = kSharedFrom;
  mwc::Image image = mwc::compile(strings.rules, h3, compile_options);
  mw::Config config = content_config();
  config.fail_closed_groups = 0x2;
  Checker checker(bench, config);
  checker.model().load_rules(image.rules);
  tb::DramLayout layout;
  try {
    if (!bring_up(bench, image, layout, 0x2, true)) return report(bench, options.test);
    bench.mac.mode = tb::Mac::Mode::kBurst;

    // source port 41004 puts the flow in the fail-closed group, so an overflow drops
    Sender flow;
    flow.sport = 41004;
    flow.seq = uint32_t(bench.rng());
    checker.send(flow.frame("", 0x02));
    const int segments = 50, per_segment = 20;
    for (int s = 0; s < segments; s++) {
      std::string payload;
      if (s < 40) payload += ".." + singles[size_t(s)] + "..";
      for (int n = 0; n < per_segment; n++) payload += (n ? ".." : "") + common;
      checker.send(flow.frame(payload));
    }
    uint64_t final_id = checker.send(flow.frame(last + "...."));
    settle(bench, checker, 400000);
    finish_checks(bench, checker);

    uint64_t overflows = bench.counter(37);
    if (overflows) checker.fail("RUL_SET_OVF counted " + std::to_string(overflows) + " inserts that found the set full");
    if (!matched(checker.outcome(final_id), 1)) checker.fail("model: the final rule does not match in the last frame");
    printf("RESULT setcap_set_overflows %lu inserts\n", (unsigned long)overflows);
    printf("RESULT setcap_events %lu events\n", (unsigned long)checker.events_checked());
  } catch (const std::exception& e) {
    checker.fail(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}

// Five strings behind one anchor and requests split right after the shared prefix, so one
// pending chain must cover all five
int test_dr7split(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  Strings strings;
  const char* paths[] = {"/cgi-bin/phf", "/cgi-bin/php.cgi", "/cgi-bin/wrap", "/cgi-bin/test-cgi", "/cgi-bin/handler"};
  for (uint32_t i = 0; i < 5; i++) strings.add(1 + i, paths[i], 8);

  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  mwc::Options compile_options;
  compile_options.shared_from = kSharedFrom;
  mwc::Image image = mwc::compile(strings.rules, h3, compile_options);
  mw::Config config = content_config();
  config.fail_closed_groups = 0x2;
  Checker checker(bench, config);
  checker.model().load_rules(image.rules);
  tb::DramLayout layout;
  try {
    if (!bring_up(bench, image, layout, 0x2, true)) return report(bench, options.test);
    bench.mac.mode = tb::Mac::Mode::kRandomIdle;
    bench.mac.idle_probability = 0.1;

    // one flow per string and split point, half of them failing closed (port 41004 is one flow,
    // so the others differ in their address)
    struct Split {
      std::string before, after;
    };
    std::vector<Split> splits;
    for (const char* path : paths) {
      std::string rest = std::string(path).substr(9);
      splits.push_back({"GET /cgi-bin/", rest + " HTTP/1.0\r\n"});
      splits.push_back({"GET /cgi-bin", "/" + rest + " HTTP/1.0\r\n"});
    }
    splits.push_back({"GET /cgi-bin/ph", "p.cgi HTTP/1.0\r\n"});
    splits.push_back({"GET /cgi-bin/", "other HTTP/1.0\r\n"});
    splits.push_back({"GET /cgi-bin/", "p"});
    std::vector<Sender> flows(splits.size());
    for (size_t i = 0; i < flows.size(); i++) {
      flows[i].src = 0xC0A80100u + uint32_t(i);
      flows[i].sport = i % 2 ? 41004 : uint16_t(46000 + i);
      flows[i].seq = uint32_t(bench.rng());
      checker.send(flows[i].frame("", 0x02));
    }
    settle(bench, checker, 100000);
    uint64_t overflows_before = bench.counter(32);
    for (size_t i = 0; i < flows.size(); i++) checker.send(flows[i].frame(splits[i].before));
    for (size_t i = 0; i < flows.size(); i++) checker.send(flows[i].frame(splits[i].after));

    // the last flow goes one byte at a time after the prefix
    Sender bytewise;
    bytewise.src = 0xC0A80200u;
    bytewise.sport = 41004;
    bytewise.seq = uint32_t(bench.rng());
    checker.send(bytewise.frame("", 0x02));
    checker.send(bytewise.frame("GET /cgi-bin/"));
    for (char c : std::string("test-cgi HTTP/1.0")) checker.send(bytewise.frame(std::string(1, c)));
    settle(bench, checker, 400000);
    finish_checks(bench, checker);

    uint64_t overflows = bench.counter(32) - overflows_before;
    if (overflows) checker.fail("VER_CHAIN_OVF counted " + std::to_string(overflows) + " chains lost");
    if (checker.model().counters()[mw::evt::kVerChainOvf])
      checker.fail("model: the split requests overflow the chains");
    printf("RESULT dr7split_chain_overflows %lu chains\n", (unsigned long)overflows);
    printf("RESULT dr7split_events %lu events\n", (unsigned long)checker.events_checked());
  } catch (const std::exception& e) {
    checker.fail(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}

struct PhaseRate {
  uint64_t frames = 0;
  uint64_t stalls = 0;
  double mpps = 0;
};

// One TCP flow of 64-byte frames (60 bytes on s_axis, 6 payload bytes) at line rate: frames
// without a match, with a match each, and with a string open across every boundary
int test_oneflow(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  Strings strings;
  strings.add(1, "q7x!", 4);
  strings.add(2, "abcdef", 4);

  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  mwc::Image image = mwc::compile(strings.rules, h3, mwc::Options());
  Checker checker(bench, content_config());
  checker.model().load_rules(image.rules);
  tb::DramLayout layout;
  bench.ring.size_log2 = 14;
  const int count = options.frames ? options.frames : 3000;
  PhaseRate rates[3];
  try {
    if (!bring_up(bench, image, layout, 0, true)) return report(bench, options.test);
    bench.mac.mode = tb::Mac::Mode::kBurst;
    Sender flow;
    flow.seq = uint32_t(bench.rng());
    checker.send(flow.frame("", 0x02));
    checker.send(flow.frame("......"));
    settle(bench, checker, 100000);

    auto phase = [&](const std::function<std::string(int)>& payload) {
      bench.mac.mode = tb::Mac::Mode::kLineRate;
      bench.mac.stall_cycles = 0;
      bench.mac.frames_sent = 0;
      std::array<uint64_t, 64> before = bench.counters();
      for (int n = 0; n < count; n++) checker.send(flow.frame(payload(n)));
      settle(bench, checker, 200ull * uint64_t(count) + 100000);
      PhaseRate rate;
      rate.frames = bench.mac.frames_sent;
      rate.stalls = bench.mac.stall_cycles;
      uint64_t span = bench.mac.last_beat_cycle - bench.mac.first_beat_cycle + 1;
      rate.mpps = double(rate.frames) / (double(span) * 2.5e-9) / 1e6;

      // where the frames waited, for the phase alone
      std::array<uint64_t, 64> after = bench.counters();
      printf("%lu frames in %lu cycles: ANC_STALL %lu, PBF_RSV_WAIT %lu, VER_MATCH %lu, HIF_ALERT %lu\n",
             (unsigned long)rate.frames, (unsigned long)span, (unsigned long)(after[29] - before[29]),
             (unsigned long)(after[26] - before[26]), (unsigned long)(after[30] - before[30]),
             (unsigned long)(after[46] - before[46]));
      return rate;
    };
    const char digits[] = "0123456789";
    rates[0] = phase([&](int n) {
      std::string text(6, '0');
      for (int i = 0; i < 6; i++) text[size_t(i)] = digits[(n * 7 + i * 3) % 10];
      return text;
    });
    rates[1] = phase([](int n) { return n % 2 ? std::string("q7x!..") : std::string(".q7x!."); });
    rates[2] = phase([](int n) { return n ? std::string("efabcd") : std::string("..abcd"); });
    finish_checks(bench, checker);

    const char* names[] = {"nomatch", "match", "chain"};
    for (int i = 0; i < 3; i++) {
      printf("RESULT oneflow_%s_mpps %.1f Mpps\n", names[i], rates[i].mpps);
      printf("RESULT oneflow_%s_stalls %lu cycles\n", names[i], (unsigned long)rates[i].stalls);
      if (rates[i].frames != uint64_t(count))
        checker.fail(std::string(names[i]) + ": " + std::to_string(rates[i].frames) + " frames sent of " +
                     std::to_string(count));
    }
    for (int i = 0; i < 2; i++)
      if (rates[i].stalls)
        checker.fail(std::string("s_axis_tready low for ") + std::to_string(rates[i].stalls) +
                     " cycles in the " + names[i] + " phase at line rate");
  } catch (const std::exception& e) {
    checker.fail(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}
