// Mirror ring tests at the top, included by top_test.cc

namespace mirror_tests {

constexpr uint32_t kMirrorBaseLo = 0x00C0, kMirrorBaseHi = 0x00C4, kMirrorSizeLog2 = 0x00C8;
constexpr uint32_t kMirrorProd = 0x00CC, kMirrorPost = 0x00D0;
constexpr int kVdtMirror = 45, kHifMirror = 48, kHifMirrorDrop = 49, kHifDescErr = 90, kHifTrunc = 91;
constexpr int kHifWriteErr = 92, kVdtMirrorBusy = 93;
constexpr uint8_t kMarker = 0xEE;

// contents and what their rules do
const char* const kPassMirror = "mirror-pass-a1";
const char* const kDropMirror = "mirror-drop-b2";
const char* const kAlertMirror = "mirror-alrt-c3";
const char* const kBlockMirror = "mirror-blck-d4";
const char* const kDropAlertMirror = "dropalrtmir-e5";
const char* const kAlertOnly = "plain-alert-f6";

// content rules on a header rule that takes every packet, and a header-only mirror action on
// sources in 10.9.0.0/16
mw::RuleSet mirror_rules() {
  mw::RuleSet rules;
  const char* texts[] = {kPassMirror, kDropMirror, kAlertMirror, kBlockMirror, kDropAlertMirror, kAlertOnly};
  const uint8_t actions[] = {uint8_t(mw::kVerdictPass | mw::kActionMirror),
                             uint8_t(mw::kVerdictDrop | mw::kActionMirror),
                             uint8_t(mw::kVerdictPass | mw::kActionAlert | mw::kActionMirror),
                             uint8_t(mw::kVerdictBlock | mw::kActionMirror),
                             uint8_t(mw::kVerdictDrop | mw::kActionAlert | mw::kActionMirror),
                             uint8_t(mw::kVerdictPass | mw::kActionAlert)};
  mw::HeaderRule any;
  any.id = 0;
  rules.headers[0] = any;
  mw::HeaderRule source;
  source.id = 1;
  source.src[10] = source.src[11] = 0xFF;
  source.src[12] = 10;
  source.src[13] = 9;
  source.src_len = 112;
  rules.headers[1] = source;
  for (uint32_t i = 0; i < 6; i++) {
    mw::Content c;
    c.id = i + 1;
    c.bytes.assign(texts[i], texts[i] + strlen(texts[i]));
    c.anchor_class = 8;
    rules.contents[c.id] = c;
    mw::Rule r;
    r.id = i + 1;
    r.action = actions[i];
    r.header = 0;
    r.contents = {mw::ContentRef{c.id}};
    rules.rules[r.id] = r;
  }
  mw::Rule header_only;
  header_only.id = 10;
  header_only.action = mw::kVerdictPass | mw::kActionMirror;
  header_only.header = 1;
  rules.rules[10] = header_only;
  return rules;
}

bool mirrored(const mw::Outcome& out) {
  return out.mirror() &&
         (out.reason == mw::Reason::kNone || out.reason == mw::Reason::kRule || out.reason == mw::Reason::kParse);
}

// software side of the mirror ring: posts buffers, takes completions and checks each copy
// against the frames the model mirrors
class MirrorSoftware {
 public:
  MirrorSoftware(Bench& bench, Scoreboard& board) : bench_(bench), board_(board) {}

  uint64_t base = 0x20000040ull;  // 32-byte aligned, not 64
  int size_log2 = 4;
  uint64_t pool = 0x40000000ull;
  std::function<uint32_t()> next_size = [] { return 16384u; };
  bool repost = true;

  uint64_t posted = 0, consumed = 0, interrupts = 0;
  uint64_t copies = 0, errors = 0, truncated = 0;

  void setup() {
    bench_.write(kMirrorBaseLo, uint32_t(base));
    bench_.write(kMirrorBaseHi, uint32_t(base >> 32));
    bench_.write(kMirrorSizeLog2, uint32_t(size_log2));
  }

  // after a reset, MIRROR_PROD restarts at zero, so software starts its indices again
  void post(uint64_t count) {
    uint64_t size = uint64_t(1) << size_log2;
    for (uint64_t i = 0; i < count && posted - consumed < size; i++) {
      uint64_t slot = (base & ~uint64_t(31)) + 32 * (posted % size);
      uint64_t buffer = pool + 0x10000 * next_buffer_++;
      uint32_t bytes = next_size();
      // bits 7:0 of the address and bytes 10 to 31 are ignored, so they carry junk
      uint64_t address = buffer | (bench_.rng() & 0xFF);
      for (int b = 0; b < 8; b++) bench_.host.memory[slot + uint64_t(b)] = uint8_t(address >> (8 * b));
      bench_.host.memory[slot + 8] = uint8_t(bytes);
      bench_.host.memory[slot + 9] = uint8_t(bytes >> 8);
      for (int b = 10; b < 32; b++) bench_.host.memory[slot + uint64_t(b)] = uint8_t(0xA0 + b);
      for (uint64_t b = 0; b < uint64_t(bytes) + 32; b++) bench_.host.memory[buffer + b] = kMarker;
      buffers_[posted] = {buffer, bytes};
      posted++;
    }
    bench_.write(kMirrorPost, uint32_t(posted & 0xFFFF));
  }

  // interrupt handler: alert ring first, then the mirror ring
  void service(bool clear = true) {
    uint32_t status = bench_.read(tb::reg::kIrqStatus);
    if (status & 1) bench_.service_alerts();
    if ((status & 2) && clear) {
      bench_.write(tb::reg::kIrqStatus, 2);
      interrupts++;
    }
    take();
  }

  // completions up to MIRROR_PROD, which must not run ahead of the completion responses
  void take() {
    uint64_t before = acked_before(bench_.cycle() - 1);
    uint32_t produced = bench_.read(kMirrorProd) & 0xFFFF;
    uint64_t count = consumed + ((produced - consumed) & 0xFFFF);
    uint64_t acked = bench_.host.completions_acked;
    if (count > acked || count < before)
      bench_.failures.add("MIRROR_PROD reads " + std::to_string(produced) + " with " + std::to_string(acked) +
                          " completion responses seen (" + std::to_string(before) + " before the read)");
    count = std::min(count, acked);
    uint64_t taken = 0;
    while (consumed < count) {
      check_completion(consumed);
      consumed++;
      taken++;
    }
    if (repost && taken) post(taken);
  }

  // expected copies: frames the model mirrors, in the order sent
  void sent(uint64_t id, const std::vector<uint8_t>& frame) {
    if (!mirrored(board_.outcome(id))) return;
    mw::Parsed parsed = mw::parse_frame(frame.data(), frame.size(), board_.model().config());
    pending_.push_back({id, frame, parsed.status == mw::ParseStatus::kOk ? parsed.key.text() : "nonflow"});
  }

  // mirrored frames without a copy: dropped, or lost to a descriptor error
  size_t uncopied() const { return pending_.size(); }

  void check_completion(uint64_t index) {
    uint64_t size = uint64_t(1) << size_log2;
    uint64_t slot = (base & ~uint64_t(31)) + 32 * (index % size);
    auto it = buffers_.find(index);
    if (it == buffers_.end()) {
      bench_.failures.add("completion " + std::to_string(index) + " for a descriptor never posted");
      return;
    }
    uint64_t buffer = it->second.first;
    uint32_t capacity = it->second.second;
    buffers_.erase(it);
    uint32_t length = uint32_t(bench_.host.word(slot + 16, 2));
    uint32_t copied = uint32_t(bench_.host.word(slot + 18, 2));
    uint8_t flags = bench_.host.byte(slot + 20);
    if (flags & 4) {
      errors++;
      release(buffer, capacity);
      bool known = false;
      for (const Pending& p : pending_) known = known || p.frame.size() == length;
      if (!known)
        bench_.failures.add("completion " + std::to_string(index) + " with a descriptor error gives frame length " +
                            std::to_string(length) + ", which no mirrored frame has");
      return;
    }
    copies++;
    if (flags & 2) truncated++;
    std::vector<uint8_t> bytes(copied);
    for (uint32_t i = 0; i < copied; i++) bytes[i] = bench_.host.byte(buffer + i);
    for (uint32_t i = copied; i < capacity + 32; i++)
      if (bench_.host.byte(buffer + i) != kMarker) {
        bench_.failures.add("copy " + std::to_string(index) + " wrote byte " + std::to_string(i) + " of its buffer, past the " +
                            std::to_string(copied) + " bytes copied");
        break;
      }
    release(buffer, capacity);

    // the oldest frame not yet matched with this length and these first bytes that keeps its
    // flow in order; a short copy can match several frames of one flow
    auto fallback = pending_.end();
    for (auto p = pending_.begin(); p != pending_.end(); ++p) {
      if (p->frame.size() != length || copied > length || !std::equal(bytes.begin(), bytes.end(), p->frame.begin()))
        continue;
      auto last = last_.find(p->flow);
      if (p->flow != "nonflow" && last != last_.end() && last->second > p->id) {
        if (fallback == pending_.end()) fallback = p;
        continue;
      }
      last_[p->flow] = p->id;
      pending_.erase(p);
      return;
    }
    if (fallback != pending_.end()) {
      bench_.failures.add("copy of frame " + std::to_string(fallback->id) + " completed after a later frame of flow " +
                          fallback->flow);
      pending_.erase(fallback);
      return;
    }
    bench_.failures.add("copy " + std::to_string(index) + " of " + std::to_string(copied) + " bytes (frame length " +
                        std::to_string(length) + ") matches no frame the model mirrors, starts " + hex(bytes));
  }

 private:
  uint64_t acked_before(uint64_t cycle) const {
    uint64_t n = 0;
    for (uint64_t at : bench_.host.ack_cycles)
      if (at + 1 < cycle) n++;
    return n;
  }
  void release(uint64_t buffer, uint32_t capacity) {
    for (uint64_t b = 0; b < uint64_t(capacity) + 32; b++) bench_.host.memory.erase(buffer + b);
  }

  struct Pending {
    uint64_t id;
    std::vector<uint8_t> frame;
    std::string flow;
  };

  Bench& bench_;
  Scoreboard& board_;
  uint64_t next_buffer_ = 0;
  std::map<uint64_t, std::pair<uint64_t, uint32_t>> buffers_;
  std::deque<Pending> pending_;
  std::map<std::string, uint64_t> last_;
};

// frames for these tests: TCP over IPv4 with a printable payload and a content planted in it
std::vector<uint8_t> planted(TcpFlow& flow, size_t bytes, const std::string& text, std::mt19937_64& rng) {
  std::vector<uint8_t> f = tcp_frame(flow, bytes, rng, 0x18, true);
  size_t payload = f.size() - 54;
  if (!text.empty() && payload >= text.size()) {
    size_t at = 54 + size_t(rng() % (payload - text.size() + 1));
    std::copy(text.begin(), text.end(), f.begin() + long(at));
  }
  return f;
}

// a TCP header shorter than 20 bytes: a parse error with its addresses known
std::vector<uint8_t> parse_error_frame(TcpFlow& flow, size_t bytes, std::mt19937_64& rng) {
  std::vector<uint8_t> f = tcp_frame(flow, bytes, rng, 0x18, true);
  f[34 + 12] = 0x20;
  return f;
}

TcpFlow source_flow(uint32_t n, std::mt19937_64& rng) {
  TcpFlow f;
  f.src = 0x0A090000u | (n + 1);
  f.dst = 0x0A800000u | (n + 1);
  f.sport = uint16_t(30000 + n);
  f.dport = 8080;
  f.seq = uint32_t(rng());
  return f;
}

struct Run {
  Bench& bench;
  Scoreboard board;
  MirrorSoftware software;
  Run(Bench& b, const mw::Config& config) : bench(b), board(b, config), software(b, board) {}

  uint64_t send(const std::vector<uint8_t>& frame, bool mac_error = false) {
    uint64_t id = board.send(frame, mac_error);
    software.sent(id, frame);
    return id;
  }
};

// runs until the MAC is idle, every expected frame has left and the mirror ring is idle,
// taking interrupts as they come
void settle(Run& run, uint64_t cycles, bool clear = true) {
  Bench& bench = run.bench;
  uint64_t start = bench.cycle();
  int quiet = 0;
  while (bench.cycle() - start < cycles && quiet < 2) {
    bench.run(256);
    if (bench.top()->irq) run.software.service(clear);
    bool idle = bench.mac.idle() && bench.egress.frames.size() >= run.board.passes() && bench.host.mirror_idle();
    quiet = idle ? quiet + 1 : 0;
  }
  if (quiet < 2) bench.failures.add("the block did not settle within " + std::to_string(cycles) + " cycles");
  bench.run(1000);
  run.software.service(clear);
  run.board.check_egress();
}

struct Expect {
  int64_t hif_drop = -1;  // -1 for any
  int64_t busy = -1;
  int64_t desc_errors = -1;
};

// counters against the model and the copies seen
void check_mirror_counters(Run& run, const Expect& expect) {
  Bench& bench = run.bench;
  MirrorSoftware& sw = run.software;
  uint64_t vdt = bench.counter(kVdtMirror), written = bench.counter(kHifMirror), dropped = bench.counter(kHifMirrorDrop);
  uint64_t desc = bench.counter(kHifDescErr), trunc = bench.counter(kHifTrunc), werr = bench.counter(kHifWriteErr);
  uint64_t busy = bench.counter(kVdtMirrorBusy);
  uint64_t expected = run.board.model().counters()[size_t(kVdtMirror)];
  printf("mirror: VDT_MIRROR %lu (model %lu), HIF_MIRROR %lu, HIF_MIRROR_DROP %lu, VDT_MIRROR_BUSY %lu, "
         "HIF_MIRROR_DESC_ERR %lu, HIF_MIRROR_TRUNC %lu, HIF_WRITE_ERR %lu; %lu copies checked, %lu truncated, "
         "%lu descriptor errors\n",
         (unsigned long)vdt, (unsigned long)expected, (unsigned long)written, (unsigned long)dropped,
         (unsigned long)busy, (unsigned long)desc, (unsigned long)trunc, (unsigned long)werr,
         (unsigned long)sw.copies, (unsigned long)sw.truncated, (unsigned long)sw.errors);
  auto require = [&](bool ok, const std::string& text) {
    if (!ok) bench.failures.add(text);
  };
  require(vdt == expected, "VDT_MIRROR " + std::to_string(vdt) + ", the model mirrors " + std::to_string(expected));
  require(vdt == written + dropped + busy,
          "VDT_MIRROR " + std::to_string(vdt) + " is not HIF_MIRROR + HIF_MIRROR_DROP + VDT_MIRROR_BUSY (" +
              std::to_string(written) + " + " + std::to_string(dropped) + " + " + std::to_string(busy) + ")");
  require(written == bench.host.completions_acked,
          "HIF_MIRROR " + std::to_string(written) + ", completion responses " +
              std::to_string(bench.host.completions_acked));
  require(written == sw.copies + sw.errors, "HIF_MIRROR " + std::to_string(written) + ", completions taken " +
                                                std::to_string(sw.copies + sw.errors));
  require(desc == bench.host.read_errors && desc == sw.errors,
          "HIF_MIRROR_DESC_ERR " + std::to_string(desc) + ", error responses given " +
              std::to_string(bench.host.read_errors) + ", completions with the error flag " + std::to_string(sw.errors));
  require(trunc == sw.truncated, "HIF_MIRROR_TRUNC " + std::to_string(trunc) + ", truncated completions " +
                                     std::to_string(sw.truncated));
  require(werr == bench.host.write_errors, "HIF_WRITE_ERR " + std::to_string(werr) + ", error responses given " +
                                               std::to_string(bench.host.write_errors));
  require(sw.uncopied() == dropped + busy + desc,
          std::to_string(sw.uncopied()) + " mirrored frames have no copy, HIF_MIRROR_DROP + VDT_MIRROR_BUSY + "
          "HIF_MIRROR_DESC_ERR is " + std::to_string(dropped + busy + desc));
  uint32_t produced = bench.read(kMirrorProd) & 0xFFFF;
  require(produced == (bench.host.completions_acked & 0xFFFF),
          "MIRROR_PROD " + std::to_string(produced) + " at the end, completion responses " +
              std::to_string(bench.host.completions_acked));
  if (expect.hif_drop >= 0)
    require(dropped == uint64_t(expect.hif_drop),
            "HIF_MIRROR_DROP " + std::to_string(dropped) + ", expected " + std::to_string(expect.hif_drop));
  if (expect.busy >= 0)
    require(busy == uint64_t(expect.busy),
            "VDT_MIRROR_BUSY " + std::to_string(busy) + ", expected " + std::to_string(expect.busy));
  if (expect.desc_errors >= 0)
    require(desc == uint64_t(expect.desc_errors),
            "HIF_MIRROR_DESC_ERR " + std::to_string(desc) + ", expected " + std::to_string(expect.desc_errors));
  require(sw.copies + sw.errors > 0, "no mirror copy was completed, so nothing was checked");
  printf("RESULT mirror_copies %lu copies\n", (unsigned long)sw.copies);
}

// reset, bring-up with both rings and the tables, the mirror ring set and posted
bool start_mirror(Bench& bench, Run& run, const mw::RuleSet& rules, const Args& args, mwc::Image& image) {
  mw_ref::H3Table h3 = mw_ref::read_h3_table(args.h3);
  image = mwc::compile(rules, h3, mwc::Options());
  for (const std::string& line : image.refused) bench.failures.add("compiler refused " + line);
  bench.reset(16);
  bench.run(4);
  if (!bench.bring_up(tb::DramLayout(), 400000)) return false;
  bench.program(image.writes, (bench.read(tb::reg::kStatus) >> 2) & 1);
  run.board.model().load_rules(image.rules);
  bench.write(tb::reg::kIrqEnable, 3);
  run.software.setup();
  run.software.post(uint64_t(1) << run.software.size_log2);
  return true;
}

const size_t kEdgeLengths[] = {60, 64, 95, 96, 97, 255, 256, 257, 287, 288, 511, 512, 513, 1514, 2048, 4097, 9216};

// pass, rule drop, block, alert and parse drop with mirror actions, bad frames and frames
// without a mirror action; buffers of every size from 0, so some copies are cut
int test_mirror(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::Config config = spec_config();
  config.parse_error_drop = true;
  Run run(bench, config);
  run.software.next_size = [&bench]() -> uint32_t {
    switch (bench.rng() % 8) {
      case 0: return uint32_t(bench.rng() % 600);
      case 1: return 256;
      case 2: return 0;
      default: return 10000;
    }
  };
  mwc::Image image;
  try {
    if (!start_mirror(bench, run, mirror_rules(), args, image)) return finish(bench, args.test);
    bench.write(tb::reg::kParseAction, 1);
    bench.mac.mode = tb::Mac::Mode::kRandomIdle;
    bench.mac.idle_probability = 0.5;
    bench.egress.ready_probability = args.ready < 1.0 ? args.ready : 0.8;
    std::vector<TcpFlow> flows = make_flows(12, bench.rng);
    std::vector<TcpFlow> sources;
    for (uint32_t i = 0; i < 4; i++) sources.push_back(source_flow(i, bench.rng));
    for (TcpFlow& f : flows) run.send(tcp_frame(f, 60, bench.rng, 0x02));
    for (TcpFlow& f : sources) run.send(tcp_frame(f, 60, bench.rng, 0x02));
    // the block content only on the last two flows, so most flows stay open
    const char* texts[] = {kPassMirror, kPassMirror, kDropMirror, kAlertMirror, kDropAlertMirror,
                           kAlertOnly,  "",          "",          kBlockMirror};
    int frames = args.frames ? args.frames : 240;
    for (int i = 0; i < frames; i++) {
      size_t length = kEdgeLengths[bench.rng() % (sizeof kEdgeLengths / sizeof kEdgeLengths[0])];
      if (length == 9216 && bench.rng() % 3) length = 1514;
      uint64_t pick = bench.rng() % 10;
      if (pick < 7) {
        size_t which = bench.rng() % flows.size();
        TcpFlow& f = flows[which];
        const char* text = texts[bench.rng() % 9];
        if (text == kBlockMirror && which < flows.size() - 2) text = kPassMirror;
        // a bad frame leaves no gap, so no segment behind it is held for good
        bool mac_error = bench.rng() % 25 == 0;
        uint32_t seq = f.seq;
        run.send(planted(f, length, text, bench.rng), mac_error);
        if (mac_error) f.seq = seq;
      } else if (pick < 9) {
        run.send(planted(sources[bench.rng() % sources.size()], length, "", bench.rng));
      } else {
        TcpFlow& f = sources[bench.rng() % sources.size()];
        uint32_t seq = f.seq;
        run.send(parse_error_frame(f, std::max<size_t>(length, 80), bench.rng));
        f.seq = seq;
      }
      if (i % 40 == 39) settle(run, 400000);
    }
    settle(run, 800000);
    run.board.check_missing();
    run.board.check_alerts();
    run.board.check_counters(bench.counters());
    check_mirror_counters(run, Expect());
    uint64_t parse_mirrors = 0, drop_mirrors = 0, alert_mirrors = 0;
    for (uint64_t id = 0; id < run.board.sent(); id++) {
      const mw::Outcome& o = run.board.outcome(id);
      if (!mirrored(o)) continue;
      if (o.reason == mw::Reason::kParse) parse_mirrors++;
      if (o.reason == mw::Reason::kRule) drop_mirrors++;
      if (o.has_alert) alert_mirrors++;
    }
    printf("mirrored frames: %lu rule drops, %lu parse drops, %lu with an alert\n", (unsigned long)drop_mirrors,
           (unsigned long)parse_mirrors, (unsigned long)alert_mirrors);
    if (!parse_mirrors || !drop_mirrors || !alert_mirrors || !run.software.truncated)
      bench.failures.add("the traffic missed a case: a parse drop, a rule drop, an alert or a cut copy");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

// a ring with two descriptors posted, copies behind slow descriptor reads with the descriptors
// read ahead and with the reads outstanding, then a descriptor read answered with an error
int test_mirror_full(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Run run(bench, spec_config());
  run.software.repost = false;
  run.software.base = 0x12000005Bull;  // above 4 GiB, bits 4:0 ignored
  mwc::Image image;
  try {
    mw::RuleSet rules = mirror_rules();
    mw_ref::H3Table h3 = mw_ref::read_h3_table(args.h3);
    image = mwc::compile(rules, h3, mwc::Options());
    bench.reset(16);
    bench.run(4);
    if (!bench.bring_up(tb::DramLayout(), 400000)) return finish(bench, args.test);
    bench.program(image.writes, (bench.read(tb::reg::kStatus) >> 2) & 1);
    run.board.model().load_rules(image.rules);
    bench.write(tb::reg::kIrqEnable, 3);
    run.software.setup();
    bench.mac.mode = tb::Mac::Mode::kBurst;
    std::vector<TcpFlow> flows = make_flows(4, bench.rng);
    for (TcpFlow& f : flows) run.send(tcp_frame(f, 60, bench.rng, 0x02));
    settle(run, 100000);

    // ring full: two posted, six mirrored one at a time
    run.software.post(2);
    for (int i = 0; i < 6; i++) {
      run.send(planted(flows[0], 300, kPassMirror, bench.rng));
      settle(run, 100000);
    }
    uint64_t full_drops = bench.counter(kHifMirrorDrop);
    if (full_drops != 4 || bench.host.reads != 2)
      bench.failures.add("ring of two descriptors and six copies: HIF_MIRROR_DROP " + std::to_string(full_drops) +
                         " and " + std::to_string(bench.host.reads) + " descriptor reads, expected 4 and 2");
    run.software.post(2);
    for (int i = 0; i < 2; i++) {
      run.send(planted(flows[1], 700, kAlertMirror, bench.rng));
      settle(run, 100000);
    }

    // ten mirrored frames back to back while each descriptor read takes 3,000 cycles. With the
    // ten descriptors read ahead every copy is made. With the reads still outstanding, eight
    // copies wait for them, two find every tag of mw_vdt busy, and egress must not wait
    run.software.post(10);
    settle(run, 100000);
    bench.host.read_latency = 3000;
    uint64_t completions_before = bench.host.completions_written;
    for (int i = 0; i < 10; i++) run.send(planted(flows[2], 200, kPassMirror, bench.rng));
    settle(run, 100000);
    uint64_t busy = bench.counter(kVdtMirrorBusy);
    if (busy != 0 || bench.host.completions_written - completions_before != 10)
      bench.failures.add("ten copies with their descriptors read ahead: VDT_MIRROR_BUSY " + std::to_string(busy) +
                         " and " + std::to_string(bench.host.completions_written - completions_before) +
                         " completions, expected 0 and 10");

    run.software.post(8);
    completions_before = bench.host.completions_written;
    size_t egress_before = bench.egress.frames.size();
    for (int i = 0; i < 10; i++) run.send(planted(flows[2], 200, kPassMirror, bench.rng));
    settle(run, 100000);
    busy = bench.counter(kVdtMirrorBusy);
    if (busy != 2) bench.failures.add("ten copies behind slow descriptor reads: VDT_MIRROR_BUSY " + std::to_string(busy) + ", expected 2");
    if (bench.host.completions_written - completions_before != 8)
      bench.failures.add("ten copies behind slow descriptor reads: " +
                         std::to_string(bench.host.completions_written - completions_before) + " completions, expected 8");
    if (bench.egress.frames.size() >= egress_before + 10 && completions_before < bench.host.completions.size()) {
      uint64_t first_completion = bench.host.completions[completions_before].cycle;
      uint64_t last_egress = bench.egress.frames[egress_before + 9].last_cycle;
      printf("mirrored frames left by cycle %lu, first of their completions at %lu\n", (unsigned long)last_egress,
             (unsigned long)first_completion);
      if (last_egress > first_completion)
        bench.failures.add("egress of mirrored frames waited for the host: last frame at cycle " +
                           std::to_string(last_egress) + ", first completion at " + std::to_string(first_completion));
    }
    bench.host.read_latency = 40;

    // a descriptor read answered with SLVERR takes the descriptor and copies nothing; every
    // descriptor posted so far is used, so the next one read is the next one taken
    bench.host.read_error_at.insert(bench.host.reads);
    run.software.post(2);
    run.send(planted(flows[3], 1000, kDropMirror, bench.rng));
    settle(run, 100000);
    run.send(planted(flows[3], 1000, kPassMirror, bench.rng));
    settle(run, 100000);

    run.board.check_missing();
    run.board.check_alerts();
    run.board.check_counters(bench.counters());
    Expect expect;
    expect.hif_drop = 4;
    expect.busy = 2;
    expect.desc_errors = 1;
    check_mirror_counters(run, expect);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

// host backpressure and slow responses on the mirror writes, error responses, alert records
// sharing the channel, frames up to 9,216 bytes
int test_mirror_host(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Run run(bench, spec_config());
  run.software.size_log2 = 5;
  run.software.pool = 0xFFFF234500000000ull;
  run.software.next_size = [&bench]() -> uint32_t { return bench.rng() % 4 ? 9216u : uint32_t(bench.rng() % 9216); };
  mwc::Image image;
  try {
    if (!start_mirror(bench, run, mirror_rules(), args, image)) return finish(bench, args.test);
    bench.host.aw_ready = 0.3;
    bench.host.w_ready = 0.4;
    bench.host.ar_ready = 0.5;
    bench.host.latency = 150;
    bench.host.read_latency = 150;
    bench.host.write_error = 0.03;
    bench.mac.mode = tb::Mac::Mode::kRandomIdle;
    bench.mac.idle_probability = 0.3;
    bench.egress.ready_probability = 0.9;
    std::vector<TcpFlow> flows = make_flows(8, bench.rng);
    for (TcpFlow& f : flows) run.send(tcp_frame(f, 60, bench.rng, 0x02));
    const char* texts[] = {kPassMirror, kAlertMirror, kDropAlertMirror, kAlertOnly, kPassMirror};
    int frames = args.frames ? args.frames : 120;
    for (int i = 0; i < frames; i++) {
      size_t length = bench.rng() % 6 == 0 ? 9216 : 60 + bench.rng() % 3000;
      run.send(planted(flows[bench.rng() % flows.size()], length, texts[bench.rng() % 5], bench.rng));
      if (i % 30 == 29) settle(run, 800000);
    }
    settle(run, 1500000);
    run.board.check_missing();
    run.board.check_alerts();
    run.board.check_counters(bench.counters());
    check_mirror_counters(run, Expect());
    printf("host: %lu data bursts, %lu write error responses\n", (unsigned long)bench.host.data_bursts,
           (unsigned long)bench.host.write_errors);
    if (!bench.host.write_errors) bench.failures.add("no write error response was given, so none was checked");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

// the mirror interrupt alone enabled, its pin checked every cycle against the moderation rule
// by count, by timer and with IRQ_COUNT 0
int test_mirror_irq(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Run run(bench, spec_config());
  mwc::Image image;
  try {
    if (!start_mirror(bench, run, mirror_rules(), args, image)) return finish(bench, args.test);
    bench.mac.mode = tb::Mac::Mode::kBurst;
    std::vector<TcpFlow> flows = make_flows(4, bench.rng);
    for (TcpFlow& f : flows) run.send(tcp_frame(f, 60, bench.rng, 0x02));
    settle(run, 100000);
    bench.write(tb::reg::kIrqEnable, 2);

    struct Batch {
      uint32_t count, timer;
      int frames;
      int gap;  // cycles between frames
    };
    const Batch batches[] = {{3, 0, 3, 400}, {3, 0, 5, 0}, {8, 1, 2, 50}, {0, 0, 2, 300}, {4, 2, 6, 120}, {2, 3, 1, 0}};
    uint64_t raised_before = 0;
    for (const Batch& b : batches) {
      bench.write(tb::reg::kIrqStatus, 2);
      bench.write(tb::reg::kIrqCount, b.count);
      bench.write(tb::reg::kIrqTimer, b.timer);
      raised_before = bench.host.mirror_irq.raised;
      for (int i = 0; i < b.frames; i++) {
        run.send(planted(flows[size_t(i) % flows.size()], 200 + size_t(i) * 64, kPassMirror, bench.rng));
        bench.run(uint64_t(b.gap) + 1);
      }
      // no clear until the ring is idle and the timer has had its time
      uint64_t start = bench.cycle();
      while (!(bench.mac.idle() && bench.host.mirror_idle()) && bench.cycle() - start < 100000) bench.run(64);
      bench.run(256ull * b.timer + 600);
      if (bench.host.mirror_irq.raised == raised_before)
        bench.failures.add("no mirror interrupt for " + std::to_string(b.frames) + " copies at IRQ_COUNT " +
                           std::to_string(b.count) + ", IRQ_TIMER " + std::to_string(b.timer));
      run.software.take();
    }
    bench.write(tb::reg::kIrqStatus, 2);
    settle(run, 100000, false);
    printf("mirror interrupt: %lu raised, pin checked in %lu cycles\n", (unsigned long)bench.host.mirror_irq.raised,
           (unsigned long)bench.host.mirror_irq.checked);
    if (bench.host.mirror_irq.checked < 1000) bench.failures.add("the mirror interrupt pin was hardly checked");
    run.board.check_missing();
    run.board.check_counters(bench.counters());
    check_mirror_counters(run, Expect());
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

// resets in the middle of a copy's data, with copies waiting for their descriptor reads and
// with a completion waiting for the response, each followed by a register access in the first
// cycle after it, a new bring-up and copies from slot 0 again
int test_mirror_reset(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mwc::Image image;
  int resets = 0;
  const char* cuts[] = {"data", "data", "descriptor read", "completion response"};
  try {
    for (int round = 0; round < 4; round++) {
      Run run(bench, spec_config());
      run.software.repost = round != 2;
      if (!start_mirror(bench, run, mirror_rules(), args, image)) return finish(bench, args.test);
      bench.host.w_ready = 0.2 + 0.2 * (round % 2);
      bench.host.latency = round == 3 ? 400 : 100;
      bench.host.read_latency = round == 2 ? 400 : 40;
      bench.mac.mode = tb::Mac::Mode::kBurst;
      std::vector<TcpFlow> flows = make_flows(4, bench.rng);
      for (TcpFlow& f : flows) run.send(tcp_frame(f, 60, bench.rng, 0x02));
      settle(run, 100000);
      for (int i = 0; i < 4; i++) run.send(planted(flows[size_t(i)], 1200, kPassMirror, bench.rng));
      settle(run, 200000);
      run.board.check_missing();
      check_mirror_counters(run, Expect());

      // descriptors are read ahead, so the read cut needs every one held on chip used first
      if (round == 2) {
        for (int i = 0; i < 12; i++) run.send(planted(flows[size_t(i) % 4], 100, kPassMirror, bench.rng));
        settle(run, 200000);
      }

      // the copy at the cut point
      size_t length = round < 2 ? 9216 : 700;
      for (int i = 0; i < 3; i++) run.send(planted(flows[size_t(i)], length, kPassMirror, bench.rng));
      uint64_t start = bench.cycle();
      uint64_t bursts = bench.host.data_bursts, wait = 3 + uint64_t(round) * 5;
      uint64_t reads = bench.host.reads, written = bench.host.completions_written;
      if (round == 2) run.software.post(2);
      auto at_cut = [&]() {
        switch (round) {
          case 2: return bench.host.reads > reads && bench.host.reading();
          case 3: return bench.host.completions_written > written &&
                         bench.host.completions_acked < bench.host.completions_written;
          default: return bench.host.data_bursts >= bursts + wait;
        }
      };
      while (!at_cut() && bench.cycle() - start < 200000) bench.run(1);
      if (!at_cut()) {
        bench.failures.add(std::string("no copy reached the cut point (") + cuts[round] + ") to reset");
        break;
      }
      bench.run(bench.rng() % 4);
      bench.reset(20);
      resets++;

      // first cycle after reset: the ring registers read back their reset values
      uint32_t produced = bench.read(kMirrorProd);
      if (produced != 0)
        bench.failures.add("MIRROR_PROD reads " + std::to_string(produced) + " in the first cycle after a reset at the " +
                           cuts[round]);
      if (bench.read(kMirrorPost) != 0) bench.failures.add("MIRROR_POST not 0 after reset");
      // any write or read from the copy cut by reset fails in the host model, which has no ring now
      bench.run(2000);
      bench.egress.frames.clear();
    }
    // the last bring-up: copies start from slot 0
    Run run(bench, spec_config());
    if (!start_mirror(bench, run, mirror_rules(), args, image)) return finish(bench, args.test);
    bench.host.read_latency = 40;
    bench.host.latency = 100;
    bench.mac.mode = tb::Mac::Mode::kBurst;
    std::vector<TcpFlow> flows = make_flows(4, bench.rng);
    for (TcpFlow& f : flows) run.send(tcp_frame(f, 60, bench.rng, 0x02));
    for (int i = 0; i < 12; i++) run.send(planted(flows[size_t(i) % 4], 300 + size_t(i) * 100, kAlertMirror, bench.rng));
    settle(run, 300000);
    run.board.check_missing();
    run.board.check_alerts();
    run.board.check_counters(bench.counters());
    check_mirror_counters(run, Expect());
    printf("RESULT mirror_resets %d resets\n", resets);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

// every frame mirrored at line rate with contexts hit: copies beyond what the host keeps up
// with are dropped and counted, and ingress and egress must not slow down
int test_mirror_rate(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Run run(bench, spec_config());
  run.software.size_log2 = 8;
  run.software.next_size = [] { return 1600u; };
  mwc::Image image;
  try {
    if (!start_mirror(bench, run, mirror_rules(), args, image)) return finish(bench, args.test);
    bench.host.read_latency = 20;
    bench.host.latency = 20;
    std::vector<TcpFlow> flows;
    for (uint32_t i = 0; i < 64; i++) flows.push_back(source_flow(i, bench.rng));
    bench.mac.mode = tb::Mac::Mode::kBurst;
    for (TcpFlow& f : flows) run.send(tcp_frame(f, 60, bench.rng, 0x02));
    for (TcpFlow& f : flows) run.send(tcp_frame(f, 100, bench.rng));
    settle(run, 200000);

    struct Load {
      size_t bytes;
      int count;
    };
    const Load loads[] = {{60, args.frames ? args.frames : 2000}, {1514, 200}};
    for (const Load& load : loads) {
      bench.mac.mode = tb::Mac::Mode::kLineRate;
      bench.mac.stall_cycles = 0;
      bench.mac.frames_sent = 0;
      size_t egress_from = bench.egress.frames.size();
      uint64_t copies_from = bench.host.completions_written;
      for (int i = 0; i < load.count; i++) run.send(tcp_frame(flows[size_t(i) % flows.size()], load.bytes, bench.rng));
      settle(run, 50ull * uint64_t(load.count) + 50000);
      uint64_t span = bench.mac.last_beat_cycle - bench.mac.first_beat_cycle + 1;
      double offered = double(bench.mac.frames_sent) / (double(span) * 2.5e-9) / 1e6;
      size_t left = bench.egress.frames.size() - egress_from;
      double egress = 0;
      if (left > 1) {
        uint64_t egress_span = bench.egress.frames.back().last_cycle - bench.egress.frames[egress_from].first_cycle + 1;
        egress = double(left) / (double(egress_span) * 2.5e-9) / 1e6;
      }
      printf("%zu-byte frames all mirrored: %.1f Mpps offered, %.1f Mpps on m_axis, %lu tready stall cycles, "
             "%lu copies written\n",
             load.bytes, offered, egress, (unsigned long)bench.mac.stall_cycles,
             (unsigned long)(bench.host.completions_written - copies_from));
      printf("RESULT mirror_rate_%zu %.1f Mpps\n", load.bytes, bench.mac.stall_cycles ? 0.0 : offered);
      printf("RESULT mirror_rate_%zu_stalls %lu cycles\n", load.bytes, (unsigned long)bench.mac.stall_cycles);
      if (bench.mac.stall_cycles)
        bench.failures.add("s_axis_tready low for " + std::to_string(bench.mac.stall_cycles) + " cycles with every " +
                           std::to_string(load.bytes) + "-byte frame mirrored at line rate");
      if (egress < 0.95 * offered)
        bench.failures.add("egress of mirrored " + std::to_string(load.bytes) + "-byte frames at " +
                           std::to_string(egress) + " Mpps against " + std::to_string(offered) + " offered");
    }
    run.board.check_missing();
    run.board.check_counters(bench.counters());
    check_mirror_counters(run, Expect());
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

// host reads and writes answered after 1 us (400 cycles), contexts hit, frames at line rate.
// With one flow in four mirrored, every copy must be made and ingress must not stall. With
// every frame mirrored, ingress must not stall and the copies made are reported.
int test_mirror_latency(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Run run(bench, spec_config());
  run.software.size_log2 = 10;
  run.software.next_size = [] { return 1600u; };
  mwc::Image image;
  try {
    if (!start_mirror(bench, run, mirror_rules(), args, image)) return finish(bench, args.test);
    bench.host.read_latency = 400;
    bench.host.latency = 400;

    // flows 4k+3 come from 10.9.0.0/16, which the header-only rule mirrors
    std::vector<TcpFlow> others = make_flows(64, bench.rng);
    std::vector<TcpFlow> quarter, all;
    for (uint32_t i = 0; i < 64; i++) quarter.push_back(i % 4 == 3 ? source_flow(i, bench.rng) : others[i]);
    for (uint32_t i = 0; i < 64; i++) all.push_back(source_flow(64 + i, bench.rng));
    bench.mac.mode = tb::Mac::Mode::kBurst;
    for (std::vector<TcpFlow>* set : {&quarter, &all}) {
      for (TcpFlow& f : *set) run.send(tcp_frame(f, 60, bench.rng, 0x02));
      for (TcpFlow& f : *set) run.send(tcp_frame(f, 100, bench.rng));
    }
    settle(run, 200000);

    struct Load {
      const char* name;
      std::vector<TcpFlow>* flows;
      size_t bytes;
      int count;
    };
    int small = args.frames ? args.frames : 4000;
    const Load loads[] = {{"quarter", &quarter, 60, small},
                          {"quarter", &quarter, 1514, small / 8},
                          {"all", &all, 60, small},
                          {"all", &all, 1514, small / 8}};
    for (const Load& load : loads) {
      bench.mac.mode = tb::Mac::Mode::kLineRate;
      bench.mac.stall_cycles = 0;
      bench.mac.frames_sent = 0;
      uint64_t copies_from = bench.host.completions_written;
      uint64_t busy_from = bench.counter(kVdtMirrorBusy), drops_from = bench.counter(kHifMirrorDrop);
      uint64_t mirrored_from = bench.counter(kVdtMirror);
      for (int i = 0; i < load.count; i++)
        run.send(tcp_frame((*load.flows)[size_t(i) % load.flows->size()], load.bytes, bench.rng));
      settle(run, 60ull * uint64_t(load.count) + 100000);
      uint64_t span = bench.mac.last_beat_cycle - bench.mac.first_beat_cycle + 1;
      double offered = double(bench.mac.frames_sent) / (double(span) * 2.5e-9) / 1e6;
      uint64_t mirrored = bench.counter(kVdtMirror) - mirrored_from;
      uint64_t copies = bench.host.completions_written - copies_from;
      uint64_t busy = bench.counter(kVdtMirrorBusy) - busy_from, drops = bench.counter(kHifMirrorDrop) - drops_from;
      double copied = mirrored ? 100.0 * double(copies) / double(mirrored) : 0.0;
      int wire = int(load.bytes) + 4;
      printf("%d-byte frames, %s mirrored, 400-cycle host: %.1f Mpps offered, %lu tready stall cycles, %lu of %lu "
             "mirror verdicts copied, %lu VDT_MIRROR_BUSY, %lu HIF_MIRROR_DROP, %.1f Mcopies/s\n",
             wire, load.name, offered, (unsigned long)bench.mac.stall_cycles, (unsigned long)copies,
             (unsigned long)mirrored, (unsigned long)busy, (unsigned long)drops,
             double(copies) / (double(span) * 2.5e-9) / 1e6);
      printf("RESULT mirror_latency_%s_%d %.1f Mpps\n", load.name, wire, bench.mac.stall_cycles ? 0.0 : offered);
      printf("RESULT mirror_latency_%s_%d_copied %.1f %%\n", load.name, wire, copied);
      printf("RESULT mirror_latency_%s_%d_dropped %lu copies\n", load.name, wire, (unsigned long)(busy + drops));
      if (bench.mac.stall_cycles)
        bench.failures.add("s_axis_tready low for " + std::to_string(bench.mac.stall_cycles) + " cycles with " +
                           load.name + " " + std::to_string(wire) + "-byte frames mirrored behind a 400-cycle host");
      if (std::string(load.name) == "quarter" && (busy || drops || copies != mirrored || !mirrored))
        bench.failures.add(std::to_string(wire) + "-byte frames, one flow in four mirrored behind a 400-cycle host: " +
                           std::to_string(copies) + " of " + std::to_string(mirrored) + " copied, " +
                           std::to_string(busy) + " VDT_MIRROR_BUSY and " + std::to_string(drops) +
                           " HIF_MIRROR_DROP with descriptors posted");
    }
    printf("host: %lu descriptor reads in %lu bursts, %lu of several beats\n", (unsigned long)bench.host.reads,
           (unsigned long)bench.host.read_bursts, (unsigned long)bench.host.long_reads);
    run.board.check_missing();
    run.board.check_counters(bench.counters());
    check_mirror_counters(run, Expect());
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

int run(const Args& args) {
  if (args.test == "mirror") return test_mirror(args);
  if (args.test == "mirror-full") return test_mirror_full(args);
  if (args.test == "mirror-host") return test_mirror_host(args);
  if (args.test == "mirror-irq") return test_mirror_irq(args);
  if (args.test == "mirror-reset") return test_mirror_reset(args);
  if (args.test == "mirror-rate") return test_mirror_rate(args);
  if (args.test == "mirror-latency") return test_mirror_latency(args);
  return -1;
}

}  // namespace mirror_tests
