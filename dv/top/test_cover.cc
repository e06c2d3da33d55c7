// Stimulus for the cover points of the test plan that no other test reaches (included by test_content.cc)

// Rule set of the cover test: every content has an alerting rule of its own, rule 1 needs
// eight contents, and two rules have none. Rule 1 has the lowest number, so an alert record
// names it whenever it matches.
struct CoverRules {
  mw::RuleSet rules;
  uint32_t next_rule = 100;

  static constexpr uint32_t kAnyHeader = 1, kFlowHeader = 2, kIcmpHeader = 3;
  static constexpr uint16_t kHeaderOnlyPort = 42000;

  CoverRules() {
    mw::HeaderRule any;
    any.id = kAnyHeader;
    rules.headers[any.id] = any;
    mw::HeaderRule flow;
    flow.id = kFlowHeader;
    flow.proto = 6;
    flow.sport_low = flow.sport_high = kHeaderOnlyPort;
    rules.headers[flow.id] = flow;
    mw::HeaderRule icmp;
    icmp.id = kIcmpHeader;
    icmp.proto = 1;
    rules.headers[icmp.id] = icmp;
    for (uint32_t header : {kFlowHeader, kIcmpHeader}) {
      mw::Rule rule;
      rule.id = 10 + header;
      rule.action = mw::kVerdictPass | mw::kActionAlert;
      rule.header = header;
      rules.rules[rule.id] = rule;
    }
  }

  void add(uint32_t id, const std::string& text, int anchor_class, bool nocase = false, bool alert = true) {
    mw::Content c;
    c.id = id;
    c.bytes.assign(text.begin(), text.end());
    c.anchor_class = anchor_class;
    c.nocase = nocase;
    rules.contents[id] = c;
    mw::Rule rule;
    rule.id = next_rule++;
    rule.action = mw::kVerdictPass | (alert ? mw::kActionAlert : 0);
    rule.header = kAnyHeader;
    rule.contents = {mw::ContentRef{id}};
    rules.rules[rule.id] = rule;
  }

  void add_all_of(uint32_t id, const std::vector<uint32_t>& contents) {
    mw::Rule rule;
    rule.id = id;
    rule.action = mw::kVerdictPass | mw::kActionAlert;
    rule.header = kAnyHeader;
    for (uint32_t content : contents) rule.contents.push_back(mw::ContentRef{content});
    rules.rules[id] = rule;
  }
};

// An ICMP echo request, which is not a flow and sees header-only rules only
std::vector<uint8_t> icmp_frame(uint32_t src, uint32_t dst, const std::string& payload) {
  std::vector<uint8_t> f(42, 0);
  f[0] = 0x02;
  f[5] = 0x01;
  f[6] = 0x02;
  f[11] = 0x02;
  f[12] = 0x08;
  uint8_t* ip = &f[14];
  ip[0] = 0x45;
  size_t total = 28 + payload.size();
  ip[2] = uint8_t(total >> 8);
  ip[3] = uint8_t(total);
  ip[8] = 64;
  ip[9] = 1;
  for (int i = 0; i < 4; i++) {
    ip[12 + i] = uint8_t(src >> (24 - 8 * i));
    ip[16 + i] = uint8_t(dst >> (24 - 8 * i));
  }
  uint32_t sum = 0;
  for (int i = 0; i < 20; i += 2) sum += uint32_t(ip[i] << 8 | ip[i + 1]);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  ip[10] = uint8_t(~sum >> 8);
  ip[11] = uint8_t(~sum);
  f[34] = 8;
  f.insert(f.end(), payload.begin(), payload.end());
  if (f.size() < 60) f.resize(60, 0);
  return f;
}

// New flows whose candidate buckets include one bucket, so that their misses wait for each other
std::vector<Sender> bucket_sharers(std::mt19937_64& rng, int buckets_log2, size_t count) {
  std::vector<Sender> flows;
  uint32_t bucket = 0;
  while (flows.size() < count) {
    Sender s;
    s.src = 0xC0A90000u | uint32_t(rng() & 0xFFFF);
    s.dst = 0x0A010000u | uint32_t(rng() & 0xFFFF);
    s.sport = uint16_t(1024 + rng() % 40000);
    s.dport = 8080;
    s.seq = uint32_t(rng());
    mw_ref::FlowHashes h = mw_ref::flow_hashes(s.ref_key(), buckets_log2);
    if (flows.empty()) bucket = h.bucket_a;
    if (h.bucket_a == bucket || h.bucket_b == bucket) flows.push_back(s);
  }
  return flows;
}

int test_cover(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  CoverRules set;

  // match points: case-sensitive and case-insensitive strings, 1,024 bytes, one anchor shared
  // by three strings
  set.add(20, "Host:", 4);
  set.add(21, "cookie:", 4, true);
  std::string long_string = pattern(1024, 31);
  set.add(22, long_string, 16);
  const char* cgi[] = {"/cgi-bin/alpha.cgi", "/cgi-bin/bravo.cgi", "/cgi-bin/gamma.cgi"};
  for (uint32_t i = 0; i < 3; i++) set.add(23 + i, cgi[i], 8);

  // eight contents of rule 1, each also alerting alone
  const char* parts[] = {"part-one:", "part-two:", "part-three:", "part-four:",
                         "part-five:", "part-six:", "part-seven:", "part-eight:"};
  std::vector<uint32_t> eight;
  for (uint32_t i = 0; i < 8; i++) {
    set.add(30 + i, parts[i], 8);
    eight.push_back(30 + i);
  }
  set.add_all_of(1, eight);

  // a string that matches at every offset of a run of its byte fills the candidate queue
  set.add(40, std::string(100, 'A'), 16, false, false);

  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  mwc::Options compile_options;
  compile_options.shared_from = kSharedFrom;
  mwc::Image image = mwc::compile(set.rules, h3, compile_options);
  mw::Config config = content_config();
  config.shared_contents.insert(image.shared.begin(), image.shared.end());
  config.fail_closed_groups = uint16_t(options.fail_closed);
  Checker checker(bench, config);
  checker.model().load_rules(image.rules);
  bench.egress.ready_probability = options.ready;
  bench.ring.size_log2 = 12;
  tb::DramLayout layout;
  try {
    if (!bring_up(bench, image, layout, options.fail_closed)) return report(bench, options.test);
    bench.mac.mode = tb::Mac::Mode::kRandomIdle;
    bench.mac.idle_probability = 0.1;

    std::vector<Sender> flows(6);
    for (size_t i = 0; i < flows.size(); i++) {
      flows[i].sport = uint16_t(43000 + i);
      flows[i].seq = uint32_t(bench.rng());
    }
    flows[5].sport = CoverRules::kHeaderOnlyPort;
    for (Sender& s : flows) checker.send(s.frame("", 0x02));

    // strings of each kind, the long one in one frame and across two
    checker.send(flows[0].frame("GET / HTTP/1.1\r\nHost: a.example\r\nCOOKIE: id=1\r\nhost: b\r\n"));
    checker.send(flows[0].frame("...." + long_string + "...."));
    checker.send(flows[0].frame(".." + long_string.substr(0, 500)));
    checker.send(flows[0].frame(long_string.substr(500) + ".."));
    checker.send(flows[1].frame("GET /cgi-bin/alpha.cgi?x /cgi-bin/gamma.cgi /cgi-bin/bravo.cgi /cgi-bin/beta.cgi"));

    // all eight contents of rule 1, over two segments
    checker.send(flows[2].frame("..part-one:..part-two:..part-three:..part-four:.."));
    checker.send(flows[2].frame("..part-five:..part-six:..part-seven:..part-eight:.."));

    // header-only alerts, on a flow and on frames that are not flows
    checker.send(flows[5].frame("no content in this segment"));
    checker.send(flows[5].frame("nor in this one"));
    checker.send(icmp_frame(0xC0A80101, 0x0A000002, "ping one"));
    checker.send(icmp_frame(0xC0A80102, 0x0A000002, "ping two"));

    // a run of 1,000 bytes that each start a candidate
    checker.send(flows[3].frame(".." + std::string(1000, 'A') + ".."));
    settle(bench, checker, 600000);

    // held copies: one that cuts the in-order segment reaching into it, and one that the
    // in-order segment overtakes
    Sender& cut = flows[4];
    uint32_t base = cut.seq;
    cut.seq = base + 200;
    checker.send(cut.frame(std::string(100, 'h')));
    cut.seq = base;
    checker.send(cut.frame(std::string(250, 'n')));
    cut.seq = base + 300;
    checker.send(cut.frame("after the drain"));
    Sender& over = flows[1];
    base = over.seq;
    over.seq = base + 100;
    checker.send(over.frame(std::string(50, 'h')));
    over.seq = base;
    checker.send(over.frame(std::string(300, 'n')));
    checker.send(over.frame("after the drain"));
    settle(bench, checker, 600000);

    // a hand-over: new flows on one bucket, all missing at once
    bench.mac.mode = tb::Mac::Mode::kLineRate;
    std::vector<Sender> sharers = bucket_sharers(bench.rng, layout.buckets_log2, 6);
    for (Sender& s : sharers) checker.send(s.frame("", 0x02));
    for (Sender& s : sharers) checker.send(s.frame("Host: shared bucket"));
    settle(bench, checker, 600000);

    finish_checks(bench, checker);

    // Counts of what the design did, from the link and the alert ring, which the checks
    // above compare with the model
    const auto& contents = checker.model().rules().contents;
    auto folded_anchor = [](const mw::Content& c) {
      std::string anchor;
      for (int i = 0; i < c.anchor_class; i++) {
        uint8_t byte = c.bytes[size_t(i)];
        anchor += char(byte >= 'A' && byte <= 'Z' ? byte + 32 : byte);
      }
      return std::to_string(c.anchor_class) + anchor;
    };
    std::map<std::string, int> anchors;
    for (const auto& [id, c] : contents) anchors[folded_anchor(c)]++;
    uint64_t sensitive = 0, insensitive = 0, longest = 0, shared = 0;
    for (const auto& [content, cycle] : checker.event_cycles_) {
      auto c = contents.find(content);
      if (c == contents.end()) continue;
      (c->second.nocase ? insensitive : sensitive)++;
      longest += c->second.bytes.size() == 1024;
      shared += anchors[folded_anchor(c->second)] > 1;
    }
    uint64_t eight_alerts = 0, flow_header_only = 0, icmp_header_only = 0;
    for (const auto& r : bench.ring.records) {
      uint32_t rule = uint32_t(r[40]) | uint32_t(r[41]) << 8 | uint32_t(r[42]) << 16 | uint32_t(r[43]) << 24;
      bool header_only = r[37] & 2;
      eight_alerts += !header_only && rule == 1;
      flow_header_only += header_only && rule == CoverRules::kFlowHeader;
      icmp_header_only += header_only && rule == CoverRules::kIcmpHeader;
    }
    printf("cover: case-sensitive %lu, case-insensitive %lu, 1024-byte string %lu, shared prefix %lu, "
           "rule of 8 contents %lu, rule of 0 contents %lu, header-only rule %lu\n",
           (unsigned long)sensitive, (unsigned long)insensitive, (unsigned long)longest, (unsigned long)shared,
           (unsigned long)eight_alerts, (unsigned long)flow_header_only, (unsigned long)icmp_header_only);
    printf("RESULT cover_frames %lu frames\n", (unsigned long)checker.sent());
  } catch (const std::exception& e) {
    checker.fail(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}
