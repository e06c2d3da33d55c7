// Held segments, drains, aging, the miss rate and design-review cases (included by top_test.cc)

namespace flow_tests {

constexpr uint32_t kHoldTimeout = 0x0018, kIdleTimeout = 0x001C, kCloseTimeout = 0x0020, kAgingRate = 0x0024;

mw_ref::FlowKey ref_key(const TcpFlow& f) {
  mw_ref::FlowKey key;
  key.proto = 6;
  key.sport = f.sport;
  key.dport = f.dport;
  key.src = mw_ref::ipv4_mapped(uint8_t(f.src >> 24), uint8_t(f.src >> 16), uint8_t(f.src >> 8), uint8_t(f.src));
  key.dst = mw_ref::ipv4_mapped(uint8_t(f.dst >> 24), uint8_t(f.dst >> 16), uint8_t(f.dst >> 8), uint8_t(f.dst));
  return key;
}

TcpFlow random_flow(std::mt19937_64& rng, uint16_t dport) {
  TcpFlow f;
  f.src = 0xC0A80000u | uint32_t(rng() & 0xFFFF);
  f.dst = 0x0A000000u | uint32_t(rng() & 0xFFFFFF);
  f.sport = uint16_t(1024 + rng() % 60000);
  f.dport = dport;
  f.seq = uint32_t(rng());
  return f;
}

// flows whose first hash puts them in one cache set
std::vector<TcpFlow> flows_in_set(uint32_t set, int count, uint16_t dport, std::mt19937_64& rng) {
  std::vector<TcpFlow> flows;
  while (int(flows.size()) < count) {
    TcpFlow f = random_flow(rng, dport);
    if (mw_ref::cache_set(mw_ref::flow_hash1(ref_key(f))) == set) flows.push_back(f);
  }
  return flows;
}

// a segment at a chosen sequence number with chosen payload bytes
std::vector<uint8_t> segment(const TcpFlow& flow, uint32_t seq, const std::string& payload, uint8_t flags = 0x18) {
  TcpFlow copy = flow;
  copy.seq = seq;
  std::mt19937_64 unused(1);
  std::vector<uint8_t> frame = tcp_frame(copy, 54 + payload.size(), unused, flags);
  std::copy(payload.begin(), payload.end(), frame.begin() + 54);
  return frame;
}

std::string filler(size_t length, std::mt19937_64& rng) {
  std::string text(length, '.');
  for (char& c : text) c = char('a' + rng() % 26);
  return text;
}

// contents and alert rules; header rule 0 (group 0) takes dport 80, rule 1 (group 1) dport 81
mw::RuleSet flow_rules() {
  mw::RuleSet rules;
  auto content = [&](uint32_t id, const std::string& text, int anchor_class) {
    mw::Content c;
    c.id = id;
    c.bytes.assign(text.begin(), text.end());
    c.anchor_class = anchor_class;
    rules.contents[id] = c;
  };
  content(1, "needle-one-q7", 8);
  content(2, "second-part-z4", 8);
  content(3, "crossing+the+boundary", 4);
  for (uint32_t g = 0; g < 2; g++) {
    mw::HeaderRule h;
    h.id = g;
    h.group = int(g);
    h.proto = 6;
    h.dport_low = h.dport_high = uint16_t(80 + g);
    rules.headers[g] = h;
    for (uint32_t c = 1; c <= 3; c++) {
      mw::Rule r;
      r.id = 10 * g + c;
      r.header = g;
      r.action = mw::kVerdictPass | mw::kActionAlert;
      r.contents = {mw::ContentRef{c}};
      rules.rules[r.id] = r;
    }
  }
  return rules;
}

mw::Config hold_config(uint32_t fail_closed) {
  mw::Config config = spec_config();
  config.hold_segments = true;
  config.fail_closed_groups = uint16_t(fail_closed);
  return config;
}

// the counters the model predicts for held segments: frames, verdicts, scan and rule events
void check_verdict_counters(Bench& bench, Scoreboard& board, size_t held_left = 0) {
  std::array<uint64_t, 64> values = bench.counters();
  const auto& expected = board.model().counters();
  const int compared[] = {mw::evt::kPrsFrame,       mw::evt::kPrsMacErr,      mw::evt::kVerMatch,
                          mw::evt::kRulMatch,       mw::evt::kVdtPass,        mw::evt::kVdtDropRule,
                          mw::evt::kVdtDropBlocked, mw::evt::kVdtDropFrame,   mw::evt::kVdtDropFail,
                          mw::evt::kVdtAlert,       mw::evt::kVdtDropTcp};
  for (int i : compared) {
    // a bad frame's payload may be scanned before its END, so matches are a lower bound then
    bool lower_bound = board.bad_payloads() && (i == mw::evt::kVerMatch || i == mw::evt::kRulMatch);
    if (lower_bound && values[size_t(i)] >= expected[size_t(i)]) continue;
    // the model counts a frame when it decides it, so frames still held are added
    uint64_t want = expected[size_t(i)] + (i == mw::evt::kPrsFrame ? held_left : 0);
    if (values[size_t(i)] != want)
      bench.failures.add(std::string("counter ") + mw::counter_name(i) + ": expected " + std::to_string(want) +
                         ", read " + std::to_string(values[size_t(i)]));
  }
  uint64_t verdicts = values[38] + values[39] + values[40] + values[41] + values[42] + values[43] + values[54];
  if (verdicts + held_left != values[0])
    bench.failures.add("PRS_FRAME " + std::to_string(values[0]) + " differs from the sum of the verdict counters " +
                       std::to_string(verdicts) + " and the " + std::to_string(held_left) + " frames still held");
  if (board.model().held() != held_left)
    bench.failures.add("the model holds " + std::to_string(board.model().held()) + " segments at the end, " +
                       std::to_string(held_left) + " expected");
}

// Every packet on the mw_ver to mw_rul link, checked against the frames sent once the run ends:
// each flow is scanned in sequence order, a good scanned frame has exactly the model's scan and
// matches, every event has its content's bytes, and every frame sent crosses the link once
class LinkOrder {
 public:
  LinkOrder() {
    tb::link_listener = [this](const tb::LinkTransfer& transfer) { take(transfer); };
  }
  ~LinkOrder() { tb::link_listener = nullptr; }

  void check(Bench& bench, Scoreboard& board) {
    auto fail = [&](const std::string& text) {
      if (failures_++ < 12) bench.failures.add(text);
    };
    mw::Config config = spec_config();
    std::map<mw::FlowKey, std::deque<uint64_t>> per_flow;
    std::map<mw::FlowKey, size_t> sent_per_flow, started;
    std::map<std::pair<mw::FlowKey, uint32_t>, std::deque<uint64_t>> held;
    std::vector<mw::Parsed> parsed(board.sent());
    for (uint64_t id = 0; id < board.sent(); id++) {
      parsed[id] = mw::parse_frame(board.frame(id).data(), board.frame(id).size(), config);
      if (parsed[id].status != mw::ParseStatus::kOk) continue;
      per_flow[parsed[id].key].push_back(id);
      sent_per_flow[parsed[id].key]++;
      if (board.held_at_send(id)) held[{parsed[id].key, parsed[id].seq}].push_back(id);
    }
    std::map<mw::FlowKey, uint64_t> next;
    std::map<uint64_t, size_t> split_taken;
    const auto& contents = board.model().rules().contents;
    for (const Packet& packet : packets_) {
      const tb::LinkTransfer& start = packet.start;
      if (!start.field(tb::link::kStFlowPkt, 1)) {
        if (!packet.events.empty()) fail("content events on a packet that is not a flow");
        continue;
      }
      mw::FlowKey key = tb::link_key(start);
      uint32_t seq = uint32_t(start.field(tb::link::kStTcpSeq, 32));
      int action = int(start.field(tb::link::kStTroAct, 3));
      bool reinjected = start.field(tb::link::kStReinj, 1);
      int64_t id = -1;
      if (reinjected) {
        auto it = held.find({key, seq});
        if (it == held.end() || it->second.empty()) {
          fail("re-injected START of flow " + key.text() + " seq " + std::to_string(seq) + " matches no held frame");
          continue;
        }
        id = int64_t(it->second.front());
        if (!tb::link::holds(start)) it->second.pop_front();
        reinjections_++;
      } else {
        auto it = per_flow.find(key);
        if (it == per_flow.end() || it->second.empty()) {
          fail("START of flow " + key.text() + " on the mw_ver to mw_rul link matches no frame sent");
          continue;
        }
        id = int64_t(it->second.front());
        it->second.pop_front();
        started[key]++;
        if (key.proto == 6 && seq != parsed[size_t(id)].seq)
          fail("frame " + std::to_string(id) + ": START carries sequence number " + std::to_string(seq) + ", sent " +
               std::to_string(parsed[size_t(id)].seq));
      }
      const mw::Outcome& verdict = board.outcome(uint64_t(id));
      std::string where = "frame " + std::to_string(id) + (reinjected ? " (re-injected)" : "") + " of flow " + key.text();
      bool scan = action == tb::link::kTroScan;
      uint64_t first = start.field(tb::link::kStStreamOff, 32), count = start.field(tb::link::kStScanLen, 14);
      bool good = packet.status == 0 && !board.mac_error(uint64_t(id));

      // sequence order per flow
      if (scan && key.proto == 6 && count) {
        bool restart = start.field(tb::link::kStTroDisc, 1) || start.field(tb::link::kStNewFlow, 1);
        auto n = next.find(key);
        if (!restart && n != next.end() && first != n->second)
          fail(where + ": scanned from stream offset " + std::to_string(first) + ", the flow's next byte is " +
               std::to_string(n->second));
        if (good) next[key] = first + count;
      }

      // holds on both sides
      bool holds = tb::link::holds(start);
      if (good && !reinjected && board.held_at_send(uint64_t(id)) != holds)
        fail(where + (holds ? ": held by the design, the model decides it at once"
                            : ": held by the model, the design's action is " + std::to_string(action)));

      // A split pass is checked against the model's pass of that frame. A pass that scans
      // nothing leaves as a plain hold.
      const mw::Outcome* decision = nullptr;
      const std::deque<mw::Outcome>& passes = board.split_passes(uint64_t(id));
      size_t& passes_taken = split_taken[uint64_t(id)];
      if (good && holds && passes_taken < passes.size() &&
          (start.field(tb::link::kStTroSplit, 1) || !passes[passes_taken].scanned)) {
        decision = &passes[passes_taken++];
      } else if (good && start.field(tb::link::kStTroSplit, 1)) {
        fail(where + ": a split pass on the link, the model makes none here");
      }

      // the scan and matches of a good frame whose decision is final, against the model
      bool final = reinjected ? !holds : !board.held_at_send(uint64_t(id));
      if (final) decision = &verdict;
      if (good && decision && key.proto == 6) {
        const mw::Outcome& out = *decision;
        bool model_scans = out.scanned && out.new_bytes;
        if (scan && count && !model_scans)
          fail(where + ": scanned " + std::to_string(count) + " bytes from " + std::to_string(first) +
               ", the model scans none (" + (out.dropped ? mw::reason_name(out.reason) : "passed") + ")");
        else if (model_scans && (!scan || count != out.new_bytes || first != out.stream_start))
          fail(where + ": action " + std::to_string(action) + ", scanned " + std::to_string(scan ? count : 0) +
               " bytes from " + std::to_string(first) + ", the model " + std::to_string(out.new_bytes) + " from " +
               std::to_string(out.stream_start));
        std::multiset<std::pair<uint32_t, uint64_t>> expected, seen;
        for (const mw::Match& m : out.matches) expected.insert({m.content, m.last()});
        for (const auto& [content, end] : packet.events) seen.insert({content, end});
        if (expected != seen) {
          std::string text = where + ": events";
          for (const auto& [c, e] : seen) text += " " + std::to_string(c) + "@" + std::to_string(e);
          text += ", the model";
          for (const auto& [c, e] : expected) text += " " + std::to_string(c) + "@" + std::to_string(e);
          fail(text);
        }
      }

      // every event ends in the scanned bytes and has its content's bytes, from the frame or,
      // before it, from the model's stream
      const std::vector<uint8_t>& frame = board.frame(uint64_t(id));
      size_t from = size_t(start.field(tb::link::kStPayOff, 9) + start.field(tb::link::kStScanOff, 14));
      const mw::Flow* flow = board.model().flow(key);
      for (const auto& [content, end] : packet.events) {
        events_++;
        auto c = contents.find(content);
        std::string event = where + ": event of content " + std::to_string(content) + " ending at " + std::to_string(end);
        if (c == contents.end()) {
          fail(event + " names no loaded content");
          continue;
        }
        size_t length = c->second.bytes.size();
        if (!scan || end < first || end >= first + count || uint64_t(end) + 1 < length) {
          fail(event + " does not end in the scanned bytes");
          continue;
        }
        std::vector<uint8_t> bytes(length);
        bool known = true;
        for (size_t i = 0; i < length && known; i++) {
          uint64_t at = uint64_t(end) + 1 - length + i;
          std::vector<uint8_t> one;
          if (at >= first && from + (at - first) < frame.size()) bytes[i] = frame[from + size_t(at - first)];
          else if (flow && flow->tcp && mw::stream_bytes(*flow, at, 1, one)) bytes[i] = one[0];
          else known = false;
        }
        if (known && !mw::content_equal(c->second, bytes.data(), length)) fail(event + ": the stream holds other bytes");
      }
    }
    if (open_) fail("a packet was still open on the mw_ver to mw_rul link at the end");
    for (uint64_t id = 0; id < board.sent(); id++)
      if (split_taken[id] < board.split_passes(id).size())
        fail("frame " + std::to_string(id) + ": the model splits it " + std::to_string(board.split_passes(id).size()) +
             " times, " + std::to_string(split_taken[id]) + " split passes crossed the link");
    for (const auto& [key, count] : sent_per_flow)
      if (started[key] != count)
        fail("flow " + key.text() + ": " + std::to_string(count) + " frames sent, " + std::to_string(started[key]) +
             " STARTs on the mw_ver to mw_rul link");
    printf("link: %zu packets, %lu re-injected, %lu events checked\n", packets_.size(), (unsigned long)reinjections_,
           (unsigned long)events_);
  }

 private:
  struct Packet {
    tb::LinkTransfer start;
    int status = -1;
    std::vector<std::pair<uint32_t, uint32_t>> events;
  };

  void take(const tb::LinkTransfer& transfer) {
    bool start = transfer.record && transfer.type == tb::link::kRecStart;
    bool end = transfer.record && transfer.type == tb::link::kRecEnd;
    if (start) {
      packet_ = Packet();
      packet_.start = transfer;
      open_ = true;
    }
    if (transfer.event && open_) packet_.events.push_back({transfer.content, transfer.end_offset});
    if (end && open_) {
      packet_.status = int(transfer.field(tb::link::kEnStatus, 3));
      open_ = false;
      packets_.push_back(packet_);
    }
  }

  std::vector<Packet> packets_;
  Packet packet_;
  bool open_ = false;
  uint64_t failures_ = 0, reinjections_ = 0, events_ = 0;
};

// the good frames sent, in ingress order, as a classic pcap for tshark's stream following
bool write_pcap(const std::string& path, Scoreboard& board) {
  FILE* file = fopen(path.c_str(), "wb");
  if (!file) return false;
  auto word = [&](uint32_t value, int bytes) {
    for (int i = 0; i < bytes; i++) fputc(int((value >> (8 * i)) & 0xFF), file);
  };
  word(0xA1B2C3D4u, 4);
  word(2, 2);
  word(4, 2);
  word(0, 4);
  word(0, 4);
  word(65535, 4);
  word(1, 4);
  uint32_t written = 0;
  for (uint64_t id = 0; id < board.sent(); id++) {
    if (board.mac_error(id)) continue;
    const std::vector<uint8_t>& frame = board.frame(id);
    word(uint32_t(written / 1000000), 4);
    word(uint32_t(written % 1000000), 4);
    word(uint32_t(frame.size()), 4);
    word(uint32_t(frame.size()), 4);
    fwrite(frame.data(), 1, frame.size(), file);
    written++;
  }
  return fclose(file) == 0;
}

// the model's decision of every frame, for --diagnose
void print_outcomes(Scoreboard& board) {
  for (uint64_t id = 0; id < board.sent(); id++) {
    const mw::Outcome& o = board.outcome(id);
    std::string matches;
    for (const mw::Match& m : o.matches) matches += " " + std::to_string(m.content) + "@" + std::to_string(m.last());
    printf("  %s%s%s%s, matches:%s\n", board.describe_frame(id).c_str(), board.held_at_send(id) ? ", held" : "",
           o.reinjected ? ", re-injected" : "", o.discontinuity ? ", discontinuity" : "", matches.c_str());
  }
}

// runs until every expected frame has left, or until nothing has left for 30,000 cycles
void finish_checks(Bench& bench, Scoreboard& board, uint64_t cycles, LinkOrder* link = nullptr,
                   size_t held_left = 0) {
  uint64_t start = bench.cycle(), last_progress = bench.cycle(), accepted = bench.mac.frames_sent;
  size_t seen = bench.egress.frames.size();
  while (bench.cycle() - start < cycles) {
    bench.run(64);
    if (bench.top()->irq) bench.service_alerts();
    if (bench.egress.frames.size() != seen || bench.mac.frames_sent != accepted) {
      seen = bench.egress.frames.size();
      accepted = bench.mac.frames_sent;
      last_progress = bench.cycle();
    }
    if (bench.mac.idle() && bench.egress.frames.size() >= board.passes()) break;
    if (bench.cycle() - last_progress > 30000) {
      bench.failures.add("nothing entered or left for 30,000 cycles, " + std::to_string(bench.mac.queue.size()) +
                         " frames at the MAC, " + std::to_string(int64_t(board.passes()) - int64_t(seen)) +
                         " expected frames still to leave");
      break;
    }
  }
  drain(bench, board, 0, true, false);
  board.check_missing();
  board.check_alerts();
  check_verdict_counters(bench, board, held_left);
  if (link) link->check(bench, board);
}

bool bring_up_rules(Bench& bench, const mw::RuleSet& rules, const std::string& h3_path, tb::DramLayout layout,
                    mwc::Image& image, uint64_t init_timeout = 400000) {
  image = mwc::compile(rules, mw_ref::read_h3_table(h3_path), mwc::Options());
  for (const std::string& line : image.refused) bench.failures.add("compiler refused " + line);
  bench.reset(16);
  bench.run(4);
  if (!bench.bring_up(layout, init_timeout)) return false;
  bench.program(image.writes, (bench.read(tb::reg::kStatus) >> 2) & 1);
  return true;
}

// whether pieces of a stream sent in this order never have more than a given number held
bool held_at_most(const std::vector<std::pair<uint32_t, std::string>>& pieces, const std::vector<size_t>& order,
                  size_t limit) {
  uint32_t base = pieces.front().first, next = 0;
  std::vector<std::pair<uint32_t, uint32_t>> held;
  for (size_t k : order) {
    uint32_t start = pieces[k].first - base, end = start + uint32_t(pieces[k].second.size());
    if (start > next) {
      if (held.size() == limit) return false;
      held.push_back({start, end});
      continue;
    }
    next = std::max(next, end);
    for (bool moved = true; moved;) {
      moved = false;
      for (size_t i = 0; i < held.size(); i++)
        if (held[i].first <= next) {
          next = std::max(next, held[i].second);
          held.erase(held.begin() + long(i));
          moved = true;
          break;
        }
    }
  }
  return true;
}

// ---------------------------------------------------------------------------------------------
// random out-of-order, duplicate and overlapping segments over many flows

int test_ooo(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = flow_rules();
  mwc::Image image;
  uint32_t closed = 0x0002;
  Scoreboard board(bench, hold_config(closed));
  LinkOrder link;
  try {
    if (!bring_up_rules(bench, rules, args.h3, tb::DramLayout(), image)) return finish(bench, "ooo");
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kFailMode, closed);
    bench.write(kHoldTimeout, 0xFFFF);
    bench.mac.mode = tb::Mac::Mode::kRandomIdle;
    bench.mac.idle_probability = 0.2;
    bench.egress.ready_probability = args.ready;
    std::mt19937_64& rng = bench.rng;
    const char* plants[] = {"needle-one-q7", "second-part-z4", "crossing+the+boundary"};

    int flow_count = args.frames ? args.frames : 48;
    std::vector<TcpFlow> flows;
    std::vector<std::vector<std::pair<uint32_t, std::string>>> pieces{size_t(flow_count)};
    for (int i = 0; i < flow_count; i++) {
      flows.push_back(random_flow(rng, uint16_t(80 + i % 2)));
      // a stream with planted contents, cut into 6 to 10 segments of 1 to 400 bytes
      std::string stream = filler(200 + rng() % 1200, rng);
      for (int p = 0; p < 3; p++) {
        std::string plant = plants[rng() % 3];
        size_t at = rng() % (stream.size() - plant.size());
        stream.replace(at, plant.size(), plant);
      }
      uint32_t base = flows.back().seq + 1;
      size_t at = 0;
      while (at < stream.size()) {
        size_t length = std::min(stream.size() - at, size_t(1 + rng() % 400));
        pieces[size_t(i)].push_back({base + uint32_t(at), stream.substr(at, length)});
        at += length;
      }
    }

    // each flow opens with a SYN; then segments leave in a window shuffled by up to 3 places,
    // with duplicates, overlapping copies with other bytes, and MAC errors
    std::vector<std::deque<std::vector<uint8_t>>> queues{size_t(flow_count)};
    std::vector<std::deque<bool>> errors{size_t(flow_count)};
    for (int i = 0; i < flow_count; i++) {
      TcpFlow syn = flows[size_t(i)];
      queues[size_t(i)].push_back(tcp_frame(syn, 60, rng, 0x02));
      errors[size_t(i)].push_back(false);
      auto& list = pieces[size_t(i)];
      // An order that would hold a fifth segment is drawn again, so that no flow takes a fail
      // mode and every stream can be compared with tshark's (the overflow has directed tests).
      std::vector<size_t> order(list.size());
      for (int attempt = 0; attempt < 50; attempt++) {
        for (size_t k = 0; k < order.size(); k++) order[k] = k;
        if (attempt == 49) break;
        for (size_t k = 0; k + 1 < order.size(); k++)
          if (rng() % 3 == 0) std::swap(order[k], order[std::min(order.size() - 1, k + 1 + rng() % 3)]);
        if (held_at_most(list, order, 4)) break;
      }
      for (size_t k : order) {
        const auto& [seq, text] = list[k];
        bool bad = double(rng() % 10000) < args.mac_errors * 10000;
        queues[size_t(i)].push_back(segment(flows[size_t(i)], seq, text));
        errors[size_t(i)].push_back(bad);
        if (bad) {
          queues[size_t(i)].push_back(segment(flows[size_t(i)], seq, text));
          errors[size_t(i)].push_back(false);
        }
        int roll = int(rng() % 10);
        if (roll == 0) {
          queues[size_t(i)].push_back(segment(flows[size_t(i)], seq, text));
          errors[size_t(i)].push_back(false);
        } else if (roll == 1 && text.size() > 8) {
          std::string other = filler(text.size(), rng);
          uint32_t shift = uint32_t(text.size() / 2);
          queues[size_t(i)].push_back(segment(flows[size_t(i)], seq + shift, other.substr(shift)));
          errors[size_t(i)].push_back(false);
        }
      }
      // the whole stream again in order, so no gap is left open at the end
      for (const auto& [seq, text] : list) {
        queues[size_t(i)].push_back(segment(flows[size_t(i)], seq, text));
        errors[size_t(i)].push_back(false);
      }
    }
    // four flows at a time interleaved at random, because mw_tro drains four flows at once and
    // a drain that finds no free entry waits for a later frame of its flow, which the model does
    // not know
    for (size_t group = 0; group < queues.size(); group += 4) {
      size_t left = 0;
      size_t last = std::min(queues.size(), group + 4);
      for (size_t i = group; i < last; i++) left += queues[i].size();
      while (left) {
        size_t i = group + rng() % (last - group);
        if (queues[i].empty()) continue;
        board.send(queues[i].front(), errors[i].front());
        queues[i].pop_front();
        errors[i].pop_front();
        left--;
      }
      uint64_t start = bench.cycle();
      while (!bench.mac.idle() && bench.cycle() - start < 40000) bench.run(64);
      if (!bench.mac.idle()) {
        bench.failures.add("ingress stalled for 40,000 cycles in flow group " + std::to_string(group / 4) +
                           ", frame " + std::to_string(bench.mac.queue.front().id) + " waiting");
        throw std::runtime_error("ingress stalled");
      }
      bench.run(3000);
      if (bench.top()->irq) bench.service_alerts();
    }
    finish_checks(bench, board, 3000000, &link);
    if (!args.pcap_out.empty() && !write_pcap(args.pcap_out, board))
      bench.failures.add("cannot write " + args.pcap_out);
    std::array<uint64_t, 64> values = bench.counters();
    printf("frames %lu, VDT_PASS %lu, VDT_DROP_FRAME %lu, VDT_DROP_FAIL %lu, alerts %zu\n",
           (unsigned long)board.sent(), (unsigned long)values[38], (unsigned long)values[41],
           (unsigned long)values[43], bench.ring.records.size());
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "ooo");
}

// ---------------------------------------------------------------------------------------------
// directed held-segment cases, one run, each on flows of its own

int test_held(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = flow_rules();
  mwc::Image image;
  uint32_t closed = 0x0002;
  const uint32_t tick_cycles = 200, hold_ticks = 10;
  Scoreboard board(bench, hold_config(closed));
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  try {
    tb::DramLayout layout;
    if (args.test == "held-pool") layout.buckets_log2 = 14;
    if (!bring_up_rules(bench, rules, args.h3, layout, image)) return finish(bench, args.test);
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kFailMode, closed);
    bench.write(tb::reg::kTickDiv, tick_cycles);
    bench.write(kHoldTimeout, 0xFFFF);
    uint64_t tick_zero = bench.cycle();
    auto now = [&]() { return (bench.cycle() - tick_zero) / tick_cycles; };
    bench.mac.mode = tb::Mac::Mode::kBurst;
    bench.egress.ready_probability = args.ready;
    auto settle = [&](uint64_t cycles) {
      board.advance(now());
      uint64_t start = bench.cycle();
      while (!bench.mac.idle() && bench.cycle() - start < 40000) bench.run(32);
      if (!bench.mac.idle()) {
        bench.failures.add("ingress stalled for 40,000 cycles at cycle " + std::to_string(bench.cycle()) + ", frame " +
                           std::to_string(bench.mac.queue.front().id) + " waiting");
        throw std::runtime_error("ingress stalled");
      }
      bench.run(cycles);
      if (bench.top()->irq) bench.service_alerts();
      board.advance(now());
    };
    auto open = [&](TcpFlow& f) {
      board.send(tcp_frame(f, 60, rng, 0x02));
      return f.seq;
    };

    bool directed = args.test == "held", timeout = args.test == "held-timeout", park = args.test == "held-park";
    bool overlap = args.test == "held-overlap", evict = args.test == "held-evict", pool = args.test == "held-pool";

    // filler of a length with strings placed at given offsets
    auto place = [&](size_t length, const std::vector<std::pair<size_t, std::string>>& strings) {
      std::string text = filler(length, rng);
      for (const auto& [at, string] : strings) text.replace(at, string.size(), string);
      return text;
    };
    // four more flows of a flow's cache set, opened with a frame each, so that the set's four
    // ways turn over and the flow is evicted with whatever it holds
    auto evict_set = [&](std::vector<TcpFlow>& others) {
      for (TcpFlow& other : others) {
        uint32_t t = open(other);
        board.send(segment(other, t, filler(120, rng)));
      }
    };

    if (directed) printf("case %s at cycle %lu\n", "gap closed", (unsigned long)bench.cycle());
    // gap closed by the missing segment: 1 and 2 held, 0 re-injects them
    if (directed) {
      TcpFlow f = random_flow(rng, 80);
      uint32_t s = open(f);
      board.send(segment(f, s + 100, filler(100, rng)));
      board.send(segment(f, s + 200, "....needle-one-q7...." + filler(79, rng)));
      settle(2000);
      board.send(segment(f, s, filler(100, rng)));
      settle(3000);
    }

    if (directed) printf("case %s at cycle %lu\n", "copy of a held segment", (unsigned long)bench.cycle());
    // a copy of the held segment with other bytes arrives while it is held (the first copy is
    // scanned) and again after its re-injection (trimmed as old data)
    if (directed) {
      TcpFlow f = random_flow(rng, 80);
      uint32_t s = open(f);
      std::string first = "..needle-one-q7..." + filler(82, rng);
      std::string other = filler(100, rng);
      board.send(segment(f, s + 100, first));
      board.send(segment(f, s + 100, other));
      settle(2000);
      board.send(segment(f, s, filler(100, rng)));
      settle(3000);
      board.send(segment(f, s + 100, "...second-part-z4.." + filler(81, rng)));
      board.send(segment(f, s + 150, filler(100, rng)));
      settle(2000);
    }

    if (directed) printf("case %s at cycle %lu\n", "bad gap closer", (unsigned long)bench.cycle());
    // the gap closer ends with a MAC error (DR-16): nothing drains until the good copy
    if (directed) {
      TcpFlow f = random_flow(rng, 80);
      uint32_t s = open(f);
      std::string closer = filler(100, rng);
      board.send(segment(f, s + 100, "needle-one-q7" + filler(87, rng)));
      settle(2000);
      board.send(segment(f, s, closer), true);
      settle(3000);
      board.send(segment(f, s, closer));
      board.send(segment(f, s + 200, filler(50, rng)));
      settle(3000);
    }

    if (directed) printf("case %s at cycle %lu\n", "fifth held segment", (unsigned long)bench.cycle());
    // the fifth held segment of a flow takes the fail mode, open (port 80) and closed (port 81)
    for (uint16_t port : {uint16_t(80), uint16_t(81)}) {
      if (!directed) break;
      TcpFlow f = random_flow(rng, port);
      uint32_t s = open(f);
      for (int k = 1; k <= 5; k++) board.send(segment(f, s + 100 * uint32_t(k), filler(100, rng)));
      settle(3000);
      board.send(segment(f, s, filler(100, rng)));
      board.send(segment(f, s + 500, "crossing+the+boundary" + filler(79, rng)));
      settle(3000);
    }

    if (directed) printf("case %s at cycle %lu\n", "eviction with held segments", (unsigned long)bench.cycle());
    // eviction of a flow with held segments, and its return: four more flows of its cache set
    // take the four ways while it holds two segments
    if (directed) {
      uint32_t set = uint32_t(rng() % 2048);
      std::vector<TcpFlow> group = flows_in_set(set, 5, 80, rng);
      uint32_t s = open(group[0]);
      board.send(segment(group[0], s + 100, filler(100, rng)));
      board.send(segment(group[0], s + 200, "needle-one-q7" + filler(87, rng)));
      settle(2000);
      for (int k = 1; k < 5; k++) {
        uint32_t t = open(group[size_t(k)]);
        board.send(segment(group[size_t(k)], t, filler(200, rng)));
      }
      settle(3000);
      board.send(segment(group[0], s, filler(100, rng)));
      settle(3000);
    }

    if (directed) printf("case %s at cycle %lu\n", "victim while deferred", (unsigned long)bench.cycle());
    // a gap closed while a new flow of the same set misses: the closing flow's slot, with its
    // deferred segment behind the drain mark, must not become the victim (DR-19)
    if (directed) {
      uint32_t set = uint32_t(rng() % 2048);
      std::vector<TcpFlow> group = flows_in_set(set, 5, 80, rng);
      for (int k = 1; k < 4; k++) {
        uint32_t t = open(group[size_t(k)]);
        board.send(segment(group[size_t(k)], t, filler(50, rng)));
      }
      uint32_t s = open(group[0]);
      board.send(segment(group[0], s + 100, filler(100, rng)));
      settle(2000);
      board.send(segment(group[0], s, filler(100, rng)));
      board.send(segment(group[0], s + 200, "second-part-z4" + filler(86, rng)));
      board.send(tcp_frame(group[4], 60, rng, 0x02));
      board.send(tcp_frame(group[4], 200, rng));
      settle(3000);
    }

    if (directed) printf("case %s at cycle %lu\n", "parked during eviction", (unsigned long)bench.cycle());
    // a flow parked on its miss handler while another flow of its set evicts it again
    if (directed) {
      uint32_t set = uint32_t(rng() % 2048);
      std::vector<TcpFlow> group = flows_in_set(set, 6, 80, rng);
      for (TcpFlow& f : group) board.send(tcp_frame(f, 60, rng, 0x02));
      settle(3000);
      for (int round = 0; round < 3; round++)
        for (TcpFlow& f : group) board.send(tcp_frame(f, 120, rng));
      settle(3000);
    }


    // copies with other bytes that overlap a held segment, before and after it. The held copy
    // wins where it was first, the string across the boundary needs the held bytes, and the
    // strings placed in the losing copies must not be found.
    for (uint16_t port : {uint16_t(80), uint16_t(81)}) {
      if (!overlap) break;
      printf("case overlap, port %u, at cycle %lu\n", port, (unsigned long)bench.cycle());

      // an in-order segment reaching into a held one: scanned up to the held start
      TcpFlow front = random_flow(rng, port);
      uint32_t s = open(front);
      board.send(segment(front, s + 100, place(100, {{0, "he+boundary"}, {20, "second-part-z4"}})));
      settle(2000);
      board.send(segment(front, s, place(150, {{90, "crossing+t"}, {105, "needle-one-q7"}})));
      settle(3000);

      // An in-order segment that covers a held one and runs past it is a split resend under
      // either mode. Its bytes up to the held copy are scanned at once, the held copy follows
      // in order and the segment's copy is scanned after it. Under fail closed the sender then
      // resends its bytes on both sides of the held copy, which are retransmissions.
      TcpFlow over = random_flow(rng, port);
      s = open(over);
      board.send(segment(over, s + 100, place(50, {{10, "needle-one-q7"}})));
      settle(2000);
      std::string covering = place(250, {{120, "second-part-z4"}});
      board.send(segment(over, s, covering));
      settle(3000);
      if (port == 81) {
        board.send(segment(over, s, covering.substr(0, 100)));
        settle(3000);
        board.send(segment(over, s + 150, covering.substr(150)));
        settle(3000);
      }

      // two held segments overlapping: re-injected in sequence order, so the lower one's bytes
      // are scanned and the string crosses into the upper one
      TcpFlow pair = random_flow(rng, port);
      s = open(pair);
      board.send(segment(pair, s + 100, place(100, {{90, "crossing+t"}})));
      board.send(segment(pair, s + 150, place(100, {{30, "needle-one-q7"}, {50, "he+boundary"}})));
      settle(2000);
      board.send(segment(pair, s, filler(100, rng)));
      settle(3000);

      // a copy inside held bytes arrives while held: it is not held again, and its bytes are
      // never scanned
      TcpFlow inside = random_flow(rng, port);
      s = open(inside);
      board.send(segment(inside, s + 100, filler(200, rng)));
      board.send(segment(inside, s + 150, place(100, {{10, "second-part-z4"}})));
      settle(2000);
      board.send(segment(inside, s, filler(100, rng)));
      settle(3000);

      // after the drain, a copy with other bytes over the end of the re-injected data: the old
      // bytes are trimmed and the new ones scanned
      board.send(segment(front, front.seq + 180, place(80, {{5, "needle-one-q7"}, {40, "second-part-z4"}})));
      settle(3000);

      // a segment ending 64 KiB or more beyond next takes the fail mode; under fail open it is
      // scanned as a discontinuity and an earlier held segment follows it as old data
      TcpFlow far = random_flow(rng, port);
      s = open(far);
      if (port == 80) board.send(segment(far, s + 65000, filler(400, rng)));
      board.send(segment(far, s + 65500, place(100, {{20, "needle-one-q7"}})));
      settle(3000);
      board.send(segment(far, port == 80 ? s + 65600 : s, filler(100, rng)));
      settle(3000);
    }

    // eviction and held segments, open (port 80) and closed (port 81)
    for (uint16_t port : {uint16_t(80), uint16_t(81)}) {
      if (!evict) break;
      printf("case evict, port %u, at cycle %lu\n", port, (unsigned long)bench.cycle());

      // a flow evicted with two held segments gets its gap closer and more frames while other
      // flows of its set miss in the same burst: its frames park on its miss handler, and its
      // slot is wanted as a victim while it drains
      std::vector<TcpFlow> group = flows_in_set(uint32_t(rng() % 2048), 7, port, rng);
      TcpFlow& x = group[0];
      uint32_t s = open(x);
      board.send(segment(x, s + 100, place(100, {{10, "needle-one-q7"}})));
      board.send(segment(x, s + 200, place(100, {{95, "cros"}})));
      settle(2000);
      std::vector<TcpFlow> others(group.begin() + 1, group.begin() + 5);
      evict_set(others);
      settle(3000);
      board.send(segment(x, s, filler(100, rng)));
      board.send(segment(x, s + 300, place(100, {{0, "sing+the+boundary"}, {40, "second-part-z4"}})));
      for (size_t k = 5; k < 7; k++) {
        board.send(tcp_frame(group[k], 60, rng, 0x02));
        board.send(tcp_frame(group[k], 200, rng));
      }
      for (TcpFlow& other : others) board.send(tcp_frame(other, 90, rng));
      board.send(segment(x, s + 400, filler(50, rng)));
      for (TcpFlow& other : others) board.send(tcp_frame(other, 90, rng));
      settle(3000);

      // a flow evicted with four held segments gets a fifth while its context is in DRAM
      group = flows_in_set(uint32_t(rng() % 2048), 5, port, rng);
      TcpFlow& y = group[0];
      s = open(y);
      for (int k = 1; k <= 4; k++) board.send(segment(y, s + 100 * uint32_t(k), filler(100, rng)));
      settle(2000);
      others.assign(group.begin() + 1, group.end());
      evict_set(others);
      settle(3000);
      board.send(segment(y, s + 500, place(100, {{30, "needle-one-q7"}})));
      settle(3000);
      board.send(segment(y, s, filler(100, rng)));
      board.send(segment(y, s + 500, filler(100, rng)));
      board.send(segment(y, s + 600, filler(100, rng)));
      settle(3000);

      // a flow evicted with one held segment holds another after its return, then the gap closes
      group = flows_in_set(uint32_t(rng() % 2048), 5, port, rng);
      TcpFlow& z = group[0];
      s = open(z);
      board.send(segment(z, s + 200, place(100, {{0, "he+boundary"}})));
      settle(2000);
      others.assign(group.begin() + 1, group.end());
      evict_set(others);
      settle(3000);
      board.send(segment(z, s + 100, place(100, {{90, "crossing+t"}})));
      settle(2000);
      board.send(segment(z, s, filler(100, rng)));
      settle(3000);
    }

    // hold timeout, open and closed: a gap that no segment closes. The timeout is short only
    // here, so that no other case can reach it.
    if (timeout) {
      bench.write(kHoldTimeout, hold_ticks);
      board.model().config().hold_timeout = hold_ticks;
      for (uint16_t port : {uint16_t(80), uint16_t(81)}) {
        TcpFlow f = random_flow(rng, port);
        uint32_t s = open(f);
        board.send(segment(f, s + 100, "needle-one-q7" + filler(87, rng)));
        board.send(segment(f, s + 300, filler(100, rng)));
        board.send(segment(f, s + 400, filler(100, rng)));
      }
      // and a flow whose held segments time out while its context is in DRAM, so the FLUSH
      // finds it uncached
      for (uint16_t port : {uint16_t(80), uint16_t(81)}) {
        std::vector<TcpFlow> group = flows_in_set(uint32_t(rng() % 2048), 5, port, rng);
        uint32_t s = open(group[0]);
        board.send(segment(group[0], s + 100, "second-part-z4" + filler(86, rng)));
        board.send(segment(group[0], s + 300, filler(100, rng)));
        std::vector<TcpFlow> others(group.begin() + 1, group.end());
        evict_set(others);
      }
      settle(uint64_t(hold_ticks) * tick_cycles * 4);
    }

    // the held pool full: 16,384 flows hold a segment each, then a hold of one more flow takes
    // the fail mode, open (port 80) and closed (port 81). Eight gaps are closed, four at a time
    // because mw_tro drains four flows at once, and a new hold then finds room. The other
    // segments stay held to the end, where neither side may have released them.
    size_t held_left = 0;
    if (pool) {
      const int holders = 16384;
      std::vector<TcpFlow> flows;
      std::vector<uint32_t> first;
      bench.mac.mode = tb::Mac::Mode::kLineRate;
      for (int k = 0; k < holders; k++) {
        flows.push_back(random_flow(rng, uint16_t(80 + k % 2)));
        first.push_back(open(flows.back()));
        board.send(segment(flows.back(), first.back() + 100, filler(20, rng)));
        if (k % 512 == 511) settle(2000);
      }
      settle(20000);
      printf("case pool full at cycle %lu, %zu segments held in the model\n", (unsigned long)bench.cycle(),
             board.model().held());
      bench.mac.mode = tb::Mac::Mode::kBurst;
      for (uint16_t port : {uint16_t(80), uint16_t(81)}) {
        TcpFlow f = random_flow(rng, port);
        uint32_t s = open(f);
        board.send(segment(f, s + 100, place(100, {{10, "needle-one-q7"}})));
        board.send(segment(f, s + 200, filler(50, rng)));
        settle(3000);
        board.send(segment(f, s, filler(100, rng)));
        board.send(segment(f, s + 100, filler(100, rng)));
      }
      settle(3000);
      for (int k = 0; k < 8; k++) {
        board.send(segment(flows[size_t(k)], first[size_t(k)], filler(100, rng)));
        if (k % 4 == 3) settle(5000);
      }
      TcpFlow late = random_flow(rng, 80);
      uint32_t s = open(late);
      board.send(segment(late, s + 100, place(100, {{10, "second-part-z4"}})));
      settle(3000);
      board.send(segment(late, s, filler(100, rng)));
      settle(3000);
      held_left = size_t(holders - 8);
    }

    // four flows close a gap over four jumbo frames each while 64-byte frames of the same flows
    // keep arriving at line rate, more than the park buffer holds (DR-15)
    if (park) {
      std::vector<TcpFlow> group;
      std::vector<uint32_t> next;
      for (int k = 0; k < 4; k++) {
        group.push_back(random_flow(rng, 80));
        next.push_back(open(group.back()));
      }
      settle(3000);
      const size_t jumbo = 8946;
      for (int k = 0; k < 4; k++)
        for (int j = 1; j <= 4; j++)
          board.send(segment(group[size_t(k)], next[size_t(k)] + 100 + uint32_t(jumbo) * uint32_t(j - 1),
                             filler(jumbo, rng)));
      settle(3000);
      bench.mac.mode = tb::Mac::Mode::kLineRate;
      for (int k = 0; k < 4; k++) board.send(segment(group[size_t(k)], next[size_t(k)], filler(100, rng)));
      for (int k = 0; k < 4; k++) next[size_t(k)] += 100 + uint32_t(jumbo) * 4;
      for (int n = 0; n < 400; n++) {
        size_t k = size_t(n % 4);
        board.send(segment(group[k], next[k], filler(6, rng)));
        next[k] += 6;
      }
      settle(3000);
      bench.mac.mode = tb::Mac::Mode::kBurst;
    }

    finish_checks(bench, board, 2000000, &link, held_left);
    if (args.diagnose) print_outcomes(board);
    std::array<uint64_t, 64> values = bench.counters();
    printf("frames %lu, VDT_PASS %lu, VDT_DROP_FAIL %lu, VDT_DROP_FRAME %lu, alerts %zu, s_axis stall cycles %lu\n",
           (unsigned long)board.sent(), (unsigned long)values[38], (unsigned long)values[43],
           (unsigned long)values[41], bench.ring.records.size(), (unsigned long)bench.mac.stall_cycles);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, args.test);
}

// reset in the middle of a drain, then traffic offered from the first cycle after reset
int test_held_reset(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = flow_rules();
  mwc::Image image;
  std::mt19937_64& rng = bench.rng;
  try {
    {
      Scoreboard before(bench, hold_config(0));
      if (!bring_up_rules(bench, rules, args.h3, tb::DramLayout(), image)) return finish(bench, "held-reset");
      before.model().load_rules(image.rules);
      bench.mac.mode = tb::Mac::Mode::kBurst;
      for (int k = 0; k < 4; k++) {
        TcpFlow f = random_flow(rng, 80);
        before.send(tcp_frame(f, 60, rng, 0x02));
        uint32_t s = f.seq;
        for (int j = 1; j <= 4; j++) before.send(segment(f, s + 100 + 8946 * uint32_t(j - 1), filler(8946, rng)));
        before.send(segment(f, s, filler(100, rng)));
        for (int n = 0; n < 20; n++) before.send(segment(f, s + 100 + 4 * 8946 + 6 * uint32_t(n), filler(6, rng)));
      }
      // reset once the first re-injected frames are on their way
      uint64_t start = bench.cycle();
      while (bench.egress.frames.size() < 12 && bench.cycle() - start < 400000) bench.run(16);
      if (bench.egress.frames.size() < 12) bench.failures.add("no drain under way before the reset");
    }
    bench.egress.frames.clear();
    bench.ring.records.clear();
    Scoreboard board(bench, hold_config(0));
    bench.reset(10);
    LinkOrder link;
    // a register access and a frame from the first cycle after reset; the frame's port has no
    // header rule, so it does not matter whether it passes before the tables are written
    uint32_t id = bench.read(tb::reg::kId);
    if (id != 0x4D570001) bench.failures.add("ID register wrong in the first access after reset");
    board.model().load_rules(image.rules);
    TcpFlow early = random_flow(rng, 82);
    board.send(tcp_frame(early, 60, rng, 0x02));
    board.send(tcp_frame(early, 100, rng));
    tb::DramLayout layout;
    if (!bench.bring_up(layout, 400000)) return finish(bench, "held-reset");
    bench.program(image.writes, (bench.read(tb::reg::kStatus) >> 2) & 1);
    TcpFlow first = random_flow(rng, 80);
    board.send(tcp_frame(first, 60, rng, 0x02));
    uint32_t s = first.seq;
    board.send(segment(first, s + 100, "needle-one-q7" + filler(87, rng)));
    board.send(segment(first, s, filler(100, rng)));
    for (int k = 0; k < 8; k++) {
      TcpFlow f = random_flow(rng, 80);
      board.send(tcp_frame(f, 60, rng, 0x02));
      board.send(tcp_frame(f, 300, rng));
    }
    finish_checks(bench, board, 1000000, &link);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "held-reset");
}

// ---------------------------------------------------------------------------------------------
// aging on the model's clock

// a field of one way in a directory line: valid in bit 0, fingerprint in 32:1, cache set in 43:33
uint64_t directory_field(const std::array<uint8_t, 64>& line, int way, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = 44 * way + lsb + i;
    value |= uint64_t((line[size_t(bit / 8)] >> (bit % 8)) & 1) << i;
  }
  return value;
}

// whether a flow has a way in either of its buckets, read from DRAM
bool in_directory(Bench& bench, const tb::DramLayout& layout, const TcpFlow& flow) {
  mw_ref::FlowHashes h = mw_ref::flow_hashes(ref_key(flow), layout.buckets_log2);
  for (uint32_t b : {h.bucket_a, h.bucket_b}) {
    std::array<uint8_t, 64> line = bench.dram.read_line((layout.dir >> 6) + b);
    for (int w = 0; w < 4; w++)
      if (directory_field(line, w, 0, 1) && directory_field(line, w, 1, 32) == h.fingerprint &&
          directory_field(line, w, 33, 11) == h.set)
        return true;
  }
  return false;
}

// With MW_TRACE_AGING set, prints every directory read and write of the given buckets and every
// context access of their flow indices, with the tick, for tracing aging visits and FLUSHes
void trace_buckets(Bench& bench, const tb::DramLayout& layout, const std::vector<uint32_t>& buckets,
                   uint64_t tick_zero, uint32_t tick_cycles) {
  if (!getenv("MW_TRACE_AGING")) return;
  bench.on_cycle = [&bench, layout, buckets, tick_zero, tick_cycles]() {
    Vmw_top* t = bench.top();
    bool read = t->m_axi_dram_arvalid && t->m_axi_dram_arready, write = t->m_axi_dram_awvalid && t->m_axi_dram_awready;
    if (!read && !write) return;
    uint64_t address = read ? t->m_axi_dram_araddr : t->m_axi_dram_awaddr;
    for (uint32_t b : buckets) {
      uint64_t line = layout.dir + uint64_t(b) * 64, context = layout.ctx + uint64_t(b) * 4 * 128;
      const char* what = address == line ? "directory line" : address >= context && address < context + 512 ? "context" : nullptr;
      if (!what) continue;
      printf("  trace tick %lu: %s %s of bucket %u at 0x%lx, ways", (unsigned long)((bench.cycle() - tick_zero) / tick_cycles),
             what, read ? "read" : "write", b, (unsigned long)address);
      std::array<uint8_t, 64> bytes = bench.dram.read_line(line >> 6);
      for (int w = 0; w < 4; w++)
        if (directory_field(bytes, w, 0, 1))
          printf(" %d (fingerprint %08lx, set %lu)", w, (unsigned long)directory_field(bytes, w, 1, 32),
                 (unsigned long)directory_field(bytes, w, 33, 11));
      printf("\n");
    }
  };
}

int test_aging(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = flow_rules();
  mwc::Image image;
  const uint32_t tick_cycles = 500, idle_ticks = 20, close_ticks = 5;
  mw::Config config = hold_config(0);
  config.idle_timeout = idle_ticks;
  config.close_timeout = close_ticks;
  Scoreboard board(bench, config);
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  try {
    tb::DramLayout layout;
    layout.buckets_log2 = 9;
    if (!bring_up_rules(bench, rules, args.h3, layout, image)) return finish(bench, "aging");
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kTickDiv, tick_cycles);
    bench.write(kIdleTimeout, idle_ticks);
    bench.write(kCloseTimeout, close_ticks);
    bench.write(kAgingRate, 16);  // the 512 buckets in 32 ticks
    uint64_t tick_zero = bench.cycle();
    auto now = [&]() { return (bench.cycle() - tick_zero) / tick_cycles; };
    bench.mac.mode = tb::Mac::Mode::kBurst;
    auto wait_ticks = [&](uint64_t ticks) {
      uint64_t until = bench.cycle() + ticks * tick_cycles;
      while (bench.cycle() < until) {
        bench.run(64);
        if (bench.top()->irq) bench.service_alerts();
      }
      board.advance(now());
    };

    // idle: A stops; B ends with FIN; C keeps sending every few ticks
    TcpFlow a = random_flow(rng, 80), b = random_flow(rng, 80), c = random_flow(rng, 80);
    for (TcpFlow* f : {&a, &b, &c}) board.send(tcp_frame(*f, 60, rng, 0x02));
    for (TcpFlow* f : {&a, &b, &c}) board.send(tcp_frame(*f, 200, rng));
    board.send(tcp_frame(b, 60, rng, 0x11));
    board.advance(now());
    // bucket pressure: flows of the same buckets as A miss while A is aged
    mw_ref::FlowHashes ha = mw_ref::flow_hashes(ref_key(a), layout.buckets_log2);
    std::vector<TcpFlow> neighbours;
    while (neighbours.size() < 6) {
      TcpFlow f = random_flow(rng, 80);
      mw_ref::FlowHashes h = mw_ref::flow_hashes(ref_key(f), layout.buckets_log2);
      if (h.bucket_a == ha.bucket_a || h.bucket_b == ha.bucket_a) neighbours.push_back(f);
    }
    for (int step = 0; step < 9; step++) {
      wait_ticks(8);
      board.send(tcp_frame(c, 100, rng));
      if (step >= 2 && step < 8) board.send(tcp_frame(neighbours[size_t(step - 2)], 60, rng, 0x02));
    }
    // after 72 ticks A (idle 20) and B (closed 5) have been gone for at least one pass over the
    // directory, and they come back as new flows, whose planted content shows the restarted
    // stream offset in the alert
    std::string text = "..needle-one-q7..";
    for (TcpFlow* f : {&a, &b}) {
      std::vector<uint8_t> frame = tcp_frame(*f, 54 + text.size(), rng);
      std::copy(text.begin(), text.end(), frame.begin() + 54);
      board.send(frame);
    }
    {
      std::vector<uint8_t> frame = tcp_frame(c, 54 + text.size(), rng);
      std::copy(text.begin(), text.end(), frame.begin() + 54);
      board.send(frame);
    }
    wait_ticks(4);

    // a flow with a frame parked or in flight while its idle time runs out: these frames carry
    // no content, so their verdicts and order are the same whether the visit removes the flow
    // or not, and the model's timing of the visit does not matter
    std::vector<TcpFlow> late;
    for (int k = 0; k < 8; k++) {
      late.push_back(random_flow(rng, 80));
      board.send(tcp_frame(late.back(), 60, rng, 0x02));
    }
    wait_ticks(idle_ticks - 1);
    for (int n = 0; n < 3; n++)
      for (TcpFlow& f : late) board.send(tcp_frame(f, 80, rng));
    finish_checks(bench, board, 400000, &link);
    std::array<uint64_t, 64> values = bench.counters();
    printf("FLW_NEW %lu, FLW_MISS %lu, VDT_PASS %lu, alerts %zu\n", (unsigned long)values[12],
           (unsigned long)values[11], (unsigned long)values[38], bench.ring.records.size());
    if (values[12] < board.model().counters()[mw::evt::kFlwNew])
      bench.failures.add("FLW_NEW " + std::to_string(values[12]) + " is below the model's " +
                         std::to_string(board.model().counters()[mw::evt::kFlwNew]) + ": an idle flow was not aged");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "aging");
}

// Aging next to held segments, eviction and misses: a flow holding a segment outlives its idle
// time until its hold timeout, a flow evicted to DRAM ages there, an evicted flow whose frame
// arrives a few ticks before its idle time runs out keeps its stream, and a flow ages in a
// bucket that misses keep wanting
int test_aging_held(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = flow_rules();
  mwc::Image image;
  const uint32_t tick_cycles = 500, idle_ticks = 20, close_ticks = 5, hold_ticks = 50;
  uint32_t closed = 0x0002;
  mw::Config config = hold_config(closed);
  config.idle_timeout = idle_ticks;
  config.close_timeout = close_ticks;
  config.hold_timeout = hold_ticks;
  Scoreboard board(bench, config);
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  try {
    tb::DramLayout layout;
    layout.buckets_log2 = 9;
    if (!bring_up_rules(bench, rules, args.h3, layout, image)) return finish(bench, "aging-held");
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kFailMode, closed);
    bench.write(tb::reg::kTickDiv, tick_cycles);
    bench.write(kIdleTimeout, idle_ticks);
    bench.write(kCloseTimeout, close_ticks);
    bench.write(kHoldTimeout, hold_ticks);
    bench.write(kAgingRate, 16);  // the 512 buckets in 32 ticks
    uint64_t tick_zero = bench.cycle();
    auto now = [&]() { return (bench.cycle() - tick_zero) / tick_cycles; };
    bench.mac.mode = tb::Mac::Mode::kBurst;
    auto wait_ticks = [&](uint64_t ticks) {
      uint64_t until = bench.cycle() + ticks * tick_cycles;
      while (bench.cycle() < until) {
        bench.run(64);
        if (bench.top()->irq) bench.service_alerts();
      }
      board.advance(now());
    };
    auto with = [&](TcpFlow& f, uint32_t offset, size_t length, const std::string& text) {
      std::string payload = filler(length, rng);
      payload.replace(0, text.size(), text);
      return segment(f, f.seq + offset, payload);
    };

    // held: one flow of each fail mode holds a segment with a string in it past its idle time
    std::vector<TcpFlow> holders;
    for (uint16_t port : {uint16_t(80), uint16_t(81)}) {
      holders.push_back(random_flow(rng, port));
      TcpFlow& h = holders.back();
      board.send(tcp_frame(h, 60, rng, 0x02));
      board.send(with(h, 0, 100, ""));
      board.send(with(h, 200, 100, "needle-one-q7"));
    }

    std::vector<uint32_t> traced;
    for (const TcpFlow& h : holders) {
      mw_ref::FlowHashes hashes = mw_ref::flow_hashes(ref_key(h), layout.buckets_log2);
      traced.push_back(hashes.bucket_a);
      traced.push_back(hashes.bucket_b);
    }
    trace_buckets(bench, layout, traced, tick_zero, tick_cycles);

    // evicted: two flows of one cache set are pushed to DRAM by four flows of the same set that
    // keep sending; one stays quiet and ages in DRAM, the other returns a few ticks before its
    // idle time runs out and keeps its stream
    std::vector<TcpFlow> group = flows_in_set(uint32_t(rng() % 2048), 6, 80, rng);
    for (size_t k = 0; k < 2; k++) {
      board.send(tcp_frame(group[k], 60, rng, 0x02));
      board.send(with(group[k], 0, 100, ""));
      group[k].seq += 100;
    }

    // contended: a quiet flow whose bucket A new flows keep missing on from tick 18 to 50, so
    // its aging visit meets a handler on the bucket. Misses of one bucket are served one after
    // another, about one every 220 cycles, so a new flow is sent only while at most three
    // frames are still to leave. Sent faster, the misses queue up and hold the bucket long
    // after tick 50, and the flow rightly stays past the last visit before it returns.
    TcpFlow quiet = random_flow(rng, 80);
    uint32_t contended = mw_ref::flow_hashes(ref_key(quiet), layout.buckets_log2).bucket_a;
    board.send(tcp_frame(quiet, 60, rng, 0x02));
    board.send(with(quiet, 0, 100, ""));
    quiet.seq += 100;
    uint64_t contenders = 0;
    auto contend_ticks = [&](uint64_t ticks) {
      uint64_t until = bench.cycle() + ticks * tick_cycles;
      while (bench.cycle() < until) {
        TcpFlow f = random_flow(rng, 80);
        mw_ref::FlowHashes h = mw_ref::flow_hashes(ref_key(f), layout.buckets_log2);
        if (h.bucket_a != contended && h.bucket_b != contended) continue;
        while (board.passes() > bench.egress.frames.size() + 3 && bench.cycle() < until) {
          bench.run(16);
          if (bench.top()->irq) bench.service_alerts();
        }
        if (bench.cycle() >= until) break;
        board.send(tcp_frame(f, 60, rng, 0x02));
        contenders++;
        bench.run(60);
        if (bench.top()->irq) bench.service_alerts();
        board.advance(now());
      }
      board.advance(now());
    };

    board.advance(now());
    wait_ticks(2);
    for (size_t k = 2; k < 6; k++) board.send(tcp_frame(group[k], 60, rng, 0x02));
    for (int step = 0; step < 14; step++) {
      if (step >= 2 && step < 6) contend_ticks(8);
      else wait_ticks(8);
      for (size_t k = 2; k < 6; k++) board.send(tcp_frame(group[k], 80, rng));
      if (step == 1) {
        // tick 18 or so: two ticks short of the idle timeout at the earliest visit
        board.send(with(group[1], 0, 60, "...second-part-z4"));
        group[1].seq += 60;
      }
    }
    printf("%lu new flows missed on bucket %u during its visits\n", (unsigned long)contenders, contended);

    // the quiet flow has been idle since tick 2 and its bucket free since tick 50 or so, so two
    // passes have visited it
    if (in_directory(bench, layout, quiet))
      bench.failures.add("the quiet flow is still in the directory at tick " + std::to_string(now()) +
                         ", idle since tick 2");

    // tick 114 or so: the holders timed out at 50 and have aged since; they come back, as does
    // the flow that aged in DRAM, each as a new flow with the string at a restarted offset
    for (TcpFlow* f : {&holders[0], &holders[1], &group[0], &group[1], &quiet}) {
      f->seq += 4000;
      board.send(with(*f, 0, 60, "..needle-one-q7.."));
    }
    wait_ticks(4);
    finish_checks(bench, board, 400000, &link);
    std::array<uint64_t, 64> values = bench.counters();
    printf("FLW_NEW %lu, FLW_MISS %lu, FLW_EVICT %lu, VDT_PASS %lu, VDT_DROP_FAIL %lu, alerts %zu\n",
           (unsigned long)values[12], (unsigned long)values[11], (unsigned long)values[14], (unsigned long)values[38],
           (unsigned long)values[43], bench.ring.records.size());
    if (values[12] != board.model().counters()[mw::evt::kFlwNew])
      bench.failures.add("FLW_NEW " + std::to_string(values[12]) + ", the model " +
                         std::to_string(board.model().counters()[mw::evt::kFlwNew]));
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  bench.on_cycle = nullptr;
  return finish(bench, "aging-held");
}

// Flows that age after their hold timeout, in each fail mode. Each flow holds a segment past its
// idle time, so a visit evicts it with the segment and it keeps its way. The timeout's FLUSH
// brings it back and its segment is re-injected, after which it must age like any other flow
// and return as a new one. A second pair holds its segment with the flow cached at the timeout.
int test_aging_timeout(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = flow_rules();
  mwc::Image image;
  const uint32_t tick_cycles = 500, hold_ticks = 40;
  uint32_t closed = 0x0002;
  mw::Config config = hold_config(closed);
  config.idle_timeout = 10;
  config.close_timeout = 10;
  config.hold_timeout = hold_ticks;
  Scoreboard board(bench, config);
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  try {
    tb::DramLayout layout;
    layout.buckets_log2 = 9;
    if (!bring_up_rules(bench, rules, args.h3, layout, image)) return finish(bench, "aging-timeout");
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kFailMode, closed);
    bench.write(tb::reg::kTickDiv, tick_cycles);
    bench.write(kIdleTimeout, 10);
    bench.write(kCloseTimeout, 10);
    bench.write(kHoldTimeout, hold_ticks);
    bench.write(kAgingRate, 16);  // the 512 buckets in 32 ticks
    uint64_t tick_zero = bench.cycle();
    auto now = [&]() { return (bench.cycle() - tick_zero) / tick_cycles; };
    bench.mac.mode = tb::Mac::Mode::kBurst;
    auto wait_ticks = [&](uint64_t ticks) {
      uint64_t until = bench.cycle() + ticks * tick_cycles;
      while (bench.cycle() < until) {
        bench.run(50);
        if (bench.top()->irq) bench.service_alerts();
        board.advance(now());
      }
    };
    auto with = [&](TcpFlow& f, uint32_t offset, size_t length, const std::string& text) {
      std::string payload = filler(length, rng);
      payload.replace(0, text.size(), text);
      return segment(f, f.seq + offset, payload);
    };
    // four holders, open and closed twice; the first pair is evicted with its segment by a visit
    // at idle 10, the second keeps sending in order until tick 30 so it is cached at the timeout
    std::vector<TcpFlow> holders;
    std::vector<uint32_t> buckets;
    for (int k = 0; k < 4; k++) {
      holders.push_back(random_flow(rng, uint16_t(80 + k % 2)));
      TcpFlow& h = holders.back();
      board.send(tcp_frame(h, 60, rng, 0x02));
      board.send(with(h, 0, 100, ""));
      board.send(with(h, 5000, 100, "needle-one-q7"));
      mw_ref::FlowHashes hashes = mw_ref::flow_hashes(ref_key(h), layout.buckets_log2);
      buckets.push_back(hashes.bucket_a);
      buckets.push_back(hashes.bucket_b);
    }
    trace_buckets(bench, layout, buckets, tick_zero, tick_cycles);
    board.advance(now());
    uint32_t sent_in_order = 100;
    for (int step = 0; step < 6; step++) {
      wait_ticks(5);
      for (int k = 2; k < 4; k++) board.send(with(holders[size_t(k)], sent_in_order, 40, ""));
      sent_in_order += 40;
    }

    // the timeouts come at tick 41, every holder is idle 10 ticks after its re-injection, and
    // two passes of the directory follow
    wait_ticks(120 - now());
    for (int k = 0; k < 4; k++)
      if (in_directory(bench, layout, holders[size_t(k)]))
        bench.failures.add("holder " + std::to_string(k) + " (" + ((k % 2) ? "fail closed" : "fail open") +
                           (k < 2 ? ", evicted with its segment" : ", cached at the timeout") +
                           ") is still in the directory at tick " + std::to_string(now()));
    for (TcpFlow& f : holders) {
      f.seq += 9000;
      board.send(with(f, 0, 60, "..needle-one-q7.."));
    }
    wait_ticks(4);
    finish_checks(bench, board, 200000, &link);
    std::array<uint64_t, 64> values = bench.counters();
    printf("FLW_NEW %lu, FLW_EVICT %lu, VDT_PASS %lu, VDT_DROP_FAIL %lu, alerts %zu\n", (unsigned long)values[12],
           (unsigned long)values[14], (unsigned long)values[38], (unsigned long)values[43], bench.ring.records.size());
    if (values[12] != board.model().counters()[mw::evt::kFlwNew])
      bench.failures.add("FLW_NEW " + std::to_string(values[12]) + ", the model " +
                         std::to_string(board.model().counters()[mw::evt::kFlwNew]));
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  bench.on_cycle = nullptr;
  return finish(bench, "aging-timeout");
}

// A miss in a flow's cache set between the hold-timeout FLUSH leaving mw_flw and mw_tro's
// DRAIN_MARK, in each fail mode. Each holder fills its set with three companions sent after it,
// so it is the least recently used way. The FLUSH handler starts with a read of the holder's
// directory line, and the FLUSH leaves about 160 cycles later, so when that read is seen, six
// new flows of the set are offered at an offset that differs from holder to holder, to sweep
// the window. The link shows where a miss took the slot between the FLUSH and the holder's
// re-injected frame. Every packet is checked against the model.
int test_flush_race(const Args& args) {
  constexpr int kRecEvict = 3, kRecFlush = 4;  // record types of mw_stream.vh
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = flow_rules();
  mwc::Image image;
  const uint32_t tick_cycles = 500, hold_ticks = 10;
  const int holders_per_mode = 16, burst = 6;
  uint32_t closed = 0x0002;
  mw::Config config = hold_config(closed);
  config.hold_timeout = hold_ticks;
  Scoreboard board(bench, config);
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  struct Holder {
    std::vector<TcpFlow> set;  // holder, three companions, the burst
    std::vector<uint32_t> buckets;
    uint64_t offset = 0, seen_read = 0, due = 0;
    bool sent = false;
    int64_t slot = -1;
    int stage = 0;  // 1 after its FLUSH, 2 once a miss took the slot before its re-injected frame
    bool windowed = false;  // a burst flow's START passed between the FLUSH and the re-injected frame
  };
  std::vector<Holder> holders;
  try {
    tb::DramLayout layout;
    layout.buckets_log2 = 9;
    if (!bring_up_rules(bench, rules, args.h3, layout, image)) return finish(bench, "flush-race");
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kFailMode, closed);
    bench.write(tb::reg::kTickDiv, tick_cycles);
    bench.write(kHoldTimeout, hold_ticks);
    uint64_t tick_zero = bench.cycle();
    auto now = [&]() { return (bench.cycle() - tick_zero) / tick_cycles; };
    bench.mac.mode = tb::Mac::Mode::kBurst;

    // Holders have sets and buckets of their own, and no burst flow reads a holder's bucket,
    // so the first read of a holder's line after the timeout is its FLUSH handler's.
    std::set<uint32_t> sets, holder_buckets;
    for (int k = 0; k < 2 * holders_per_mode; k++) {
      Holder h;
      while (true) {
        h.set = flows_in_set(uint32_t(rng() % 2048), 4, uint16_t(80 + k % 2), rng);
        mw_ref::FlowHashes hashes = mw_ref::flow_hashes(ref_key(h.set[0]), layout.buckets_log2);
        if (sets.count(hashes.set) || holder_buckets.count(hashes.bucket_a) || holder_buckets.count(hashes.bucket_b))
          continue;
        sets.insert(hashes.set);
        holder_buckets.insert(hashes.bucket_a);
        holder_buckets.insert(hashes.bucket_b);
        h.buckets = {hashes.bucket_a, hashes.bucket_b};
        break;
      }
      h.offset = 100 + 8 * uint64_t(k / 2);
      holders.push_back(h);
    }
    for (Holder& h : holders) {
      uint32_t set = mw_ref::flow_hashes(ref_key(h.set[0]), layout.buckets_log2).set;
      while (h.set.size() < size_t(4 + burst)) {
        TcpFlow f = flows_in_set(set, 1, 80, rng)[0];
        mw_ref::FlowHashes hashes = mw_ref::flow_hashes(ref_key(f), layout.buckets_log2);
        if (!holder_buckets.count(hashes.bucket_a) && !holder_buckets.count(hashes.bucket_b)) h.set.push_back(f);
      }
    }
    for (Holder& h : holders) {
      TcpFlow& f = h.set[0];
      board.send(tcp_frame(f, 60, rng, 0x02));
      std::string payload = filler(100, rng);
      board.send(segment(f, f.seq, payload));
      payload = filler(100, rng);
      payload.replace(0, 13, "needle-one-q7");
      board.send(segment(f, f.seq + 200, payload));
    }
    for (Holder& h : holders)
      for (int c = 1; c <= 3; c++) board.send(tcp_frame(h.set[size_t(c)], 60, rng, 0x02));
    board.advance(now());

    // the FLUSH handler's line read, then the burst at the holder's offset
    bench.on_cycle = [&]() {
      Vmw_top* t = bench.top();
      bool read = t->m_axi_dram_arvalid && t->m_axi_dram_arready;
      for (Holder& h : holders) {
        if (read && !h.seen_read && now() >= hold_ticks)
          for (uint32_t b : h.buckets)
            if (t->m_axi_dram_araddr == layout.dir + uint64_t(b) * 64) {
              h.seen_read = bench.cycle();
              h.due = bench.cycle() + h.offset;
            }
        if (h.seen_read && !h.sent && bench.cycle() >= h.due) {
          h.sent = true;
          for (int k = 0; k < burst; k++) board.send(tcp_frame(h.set[size_t(4 + k)], 60, rng, 0x02));
        }
      }
    };
    auto previous = tb::link_listener;
    tb::link_listener = [&, previous](const tb::LinkTransfer& t) {
      previous(t);
      if (!t.record) return;
      for (Holder& h : holders) {
        if (t.type == kRecFlush && h.stage == 0 &&
            t.slot >> 2 == mw_ref::flow_hashes(ref_key(h.set[0]), layout.buckets_log2).set) {
          h.stage = 1;
          h.slot = int64_t(t.slot);
        } else if (h.stage == 1 && t.type == kRecEvict && int64_t(t.slot) == h.slot) {
          h.stage = 2;
        } else if (h.stage == 1 && t.type == tb::link::kRecStart && t.field(tb::link::kStReinj, 1) &&
                   tb::link_key(t).sport == h.set[0].sport && tb::link_key(t).dport == h.set[0].dport) {
          h.stage = 3;
        } else if (h.stage == 1 && t.type == tb::link::kRecStart) {
          for (size_t k = 4; k < h.set.size(); k++)
            if (tb::link_key(t).sport == h.set[k].sport && tb::link_key(t).dport == h.set[k].dport) h.windowed = true;
        }
      }
    };

    // ticks pass one at a time for the model's timeouts
    for (uint64_t tick = 0; tick < hold_ticks + 30; tick++) {
      uint64_t until = tick_zero + (tick + 1) * tick_cycles;
      while (bench.cycle() < until) {
        bench.run(16);
        if (bench.top()->irq) bench.service_alerts();
      }
      board.advance(now());
    }
    bench.on_cycle = nullptr;
    finish_checks(bench, board, 200000, &link);
    size_t triggered = 0, flushed = 0, raced = 0, windowed = 0;
    std::string offsets;
    for (const Holder& h : holders) {
      if (getenv("MW_TRACE_RACE"))
        printf("  trace holder offset %lu: read at %lu, stage %d, slot %ld\n", (unsigned long)h.offset,
               (unsigned long)h.seen_read, h.stage, (long)h.slot);
      triggered += h.sent;
      flushed += h.stage > 0;
      windowed += h.windowed;
      if (h.stage == 2) {
        raced++;
        offsets += " " + std::to_string(h.offset);
      }
    }
    printf("%zu of %zu holders sent their burst at their FLUSH read, %zu FLUSHes on the link, %zu bursts with a "
           "miss decided between the FLUSH and the re-injected frame, %zu slots taken by such a miss (burst "
           "offsets%s)\n",
           triggered, holders.size(), flushed, windowed, raced, offsets.c_str());
    if (triggered != holders.size()) bench.failures.add("a holder's FLUSH read was not seen");
    // the stimulus must reach the window, and a FLUSH in flight keeps its slot from every victim choice
    if (!windowed) bench.failures.add("no miss of a holder's set was decided between its FLUSH and its re-injected frame");
    if (raced) bench.failures.add("a miss took a holder's slot between its FLUSH and its re-injected frame");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  bench.on_cycle = nullptr;
  return finish(bench, "flush-race");
}

// FLUSH of stash flows: eight flows whose two buckets are the same pair fill both, and four
// more go to the stash. Each of these holds a segment, one of each fail mode stays cached and
// the other is pushed out of the cache by four new flows of its set, so the timeout's FLUSH
// finds one in its slot and brings the other in from the stash region.
int test_flush_stash(const Args& args) {
  constexpr int kRecFill = 2, kRecFlush = 4;  // record types of mw_stream.vh
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = flow_rules();
  mwc::Image image;
  const uint32_t tick_cycles = 500, hold_ticks = 20;
  uint32_t closed = 0x0002;
  mw::Config config = hold_config(closed);
  config.hold_timeout = hold_ticks;
  Scoreboard board(bench, config);
  LinkOrder link;
  std::mt19937_64& rng = bench.rng;
  try {
    tb::DramLayout layout;
    layout.buckets_log2 = 9;
    if (!bring_up_rules(bench, rules, args.h3, layout, image)) return finish(bench, "flush-stash");
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kFailMode, closed);
    bench.write(tb::reg::kTickDiv, tick_cycles);
    bench.write(kHoldTimeout, hold_ticks);
    uint64_t tick_zero = bench.cycle();
    auto now = [&]() { return (bench.cycle() - tick_zero) / tick_cycles; };
    bench.mac.mode = tb::Mac::Mode::kBurst;

    // twelve flows whose buckets are the two of one pair, group 0 and 1 alternately
    uint32_t pair[2] = {uint32_t(rng() % 512), 0};
    do pair[1] = uint32_t(rng() % 512);
    while (pair[1] == pair[0]);
    std::vector<TcpFlow> crowd;
    while (crowd.size() < 12) {
      TcpFlow f = random_flow(rng, uint16_t(80 + crowd.size() % 2));
      mw_ref::FlowHashes h = mw_ref::flow_hashes(ref_key(f), layout.buckets_log2);
      bool a_in = h.bucket_a == pair[0] || h.bucket_a == pair[1], b_in = h.bucket_b == pair[0] || h.bucket_b == pair[1];
      if (a_in && b_in && h.bucket_a != h.bucket_b) crowd.push_back(f);
    }
    uint64_t flushes = 0, stash_flushes = 0, brought_in = 0;
    std::map<uint32_t, uint32_t> filled;  // flow of a slot's FILL with no START since
    auto previous = tb::link_listener;
    tb::link_listener = [&, previous](const tb::LinkTransfer& t) {
      previous(t);
      if (!t.record) return;
      if (t.type == kRecFill) filled[t.slot] = t.flow;
      if (t.type == tb::link::kRecStart) filled.erase(t.slot);
      if (t.type != kRecFlush) return;
      flushes++;
      if (t.flow < 4u << layout.buckets_log2) return;
      stash_flushes++;
      auto it = filled.find(t.slot);
      brought_in += it != filled.end() && it->second == t.flow;
    };
    for (size_t k = 0; k < 8; k++) board.send(tcp_frame(crowd[k], 60, rng, 0x02));
    while (!bench.mac.idle()) bench.run(64);
    bench.run(3000);
    for (size_t k = 8; k < 12; k++) {
      TcpFlow& f = crowd[k];
      board.send(tcp_frame(f, 60, rng, 0x02));
      board.send(segment(f, f.seq, filler(100, rng)));
      std::string payload = filler(100, rng);
      payload.replace(0, 13, "needle-one-q7");
      board.send(segment(f, f.seq + 200, payload));
    }
    while (!bench.mac.idle()) bench.run(64);
    bench.run(3000);

    // the last two leave the cache
    for (size_t k = 10; k < 12; k++)
      for (const TcpFlow& f : flows_in_set(mw_ref::flow_hashes(ref_key(crowd[k]), layout.buckets_log2).set, 4, 80, rng)) {
        TcpFlow copy = f;
        board.send(tcp_frame(copy, 60, rng, 0x02));
      }
    for (uint64_t tick = now(); tick < hold_ticks + 12; tick++) {
      uint64_t until = tick_zero + (tick + 1) * tick_cycles;
      while (bench.cycle() < until) {
        bench.run(16);
        if (bench.top()->irq) bench.service_alerts();
      }
      board.advance(now());
    }
    finish_checks(bench, board, 200000, &link);
    std::array<uint64_t, 64> values = bench.counters();
    printf("FLW_STASH %lu, FLW_EVICT %lu, %lu FLUSH records, %lu of stash flows, %lu of them behind their FILL\n",
           (unsigned long)values[17], (unsigned long)values[14], (unsigned long)flushes, (unsigned long)stash_flushes,
           (unsigned long)brought_in);
    if (brought_in != 2)
      bench.failures.add(std::to_string(brought_in) + " FLUSH records of stash flows behind their own FILL, 2 expected");
    if (values[17] != 4) bench.failures.add("FLW_STASH " + std::to_string(values[17]) + ", 4 flows expected in the stash");
    if (stash_flushes != 4)
      bench.failures.add(std::to_string(stash_flushes) + " FLUSH records of stash flows, 4 expected");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "flush-stash");
}

// Table churn at load one half, with every directory write followed against the rules of
// aging and move-back. Each round sends new flows, and a few of them crowd four buckets so that
// they overflow to the stash. After its frames have left, four new flows of each crowding flow's
// cache set push it out of the cache, so it may move back (a cached stash flow may not). The
// engine visits at most about one bucket every 23 cycles, so 16 visits a tick of 500 cycles walk
// the 256 buckets in 16 ticks, and a flow idle at tick T must be gone after two passes (one may
// skip its bucket while misses hold it).
int test_churn(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  const uint32_t tick_cycles = 500, round_ticks = 24, idle_ticks = 180, rate = 16, pass_ticks = 16;
  const int per_round = 64, crowded = 3, evictors_each = 4;
  const uint64_t settle_cycles = 1000;  // a write-back or an insert is done by then
  int rounds = args.frames ? args.frames : 18;
  mw::Config config = spec_config();
  config.idle_timeout = idle_ticks;
  config.close_timeout = idle_ticks;
  Scoreboard board(bench, config);
  std::mt19937_64& rng = bench.rng;
  try {
    mwc::Image image;
    tb::DramLayout layout;
    layout.buckets_log2 = 8;
    const uint32_t buckets = 1u << layout.buckets_log2;
    if (!bring_up_rules(bench, flow_rules(), args.h3, layout, image)) return finish(bench, "churn");
    board.model().load_rules(image.rules);
    bench.write(tb::reg::kTickDiv, tick_cycles);
    bench.write(kIdleTimeout, idle_ticks);
    bench.write(kCloseTimeout, idle_ticks);
    bench.write(kAgingRate, rate);
    uint64_t tick_zero = bench.cycle();
    auto now = [&]() { return (bench.cycle() - tick_zero) / tick_cycles; };
    auto run_to = [&](uint64_t tick) {
      while (now() < tick) {
        bench.run(64);
        if (bench.top()->irq) bench.service_alerts();
      }
      board.advance(now());
    };
    auto settle = [&]() {
      uint64_t start = bench.cycle();
      while ((!bench.mac.idle() || bench.egress.frames.size() < board.passes()) && bench.cycle() - start < 100000) {
        bench.run(32);
        if (bench.top()->irq) bench.service_alerts();
      }
      if (!bench.mac.idle() || bench.egress.frames.size() < board.passes())
        throw std::runtime_error("frames did not leave within 100,000 cycles");
    };

    struct Tracked {
      TcpFlow flow;
      mw_ref::FlowHashes hashes;
      bool crowding = false;
      uint64_t sent_tick = 0, last_tick = 0;  // first frame offered, all frames left
      uint64_t sent_cycle = 0;
      uint64_t uncached_cycle = UINT64_MAX;   // known to be out of the cache from then on
      int bucket = -1;                        // way's bucket, -1 while in the stash or before
      bool placed = false, gone = false;
      int64_t moved_tick = -1;
    };
    std::vector<Tracked> all;
    std::map<std::pair<uint32_t, uint32_t>, std::vector<size_t>> by_tag;  // fingerprint and set
    std::vector<std::vector<size_t>> by_bucket(buckets);
    std::set<uint32_t> hot;
    while (hot.size() < 4) hot.insert(uint32_t(rng() % buckets));
    auto add = [&](const TcpFlow& f, bool crowding) {
      Tracked t;
      t.flow = f;
      t.hashes = mw_ref::flow_hashes(ref_key(f), layout.buckets_log2);
      t.crowding = crowding;
      t.sent_tick = now();
      t.sent_cycle = bench.cycle();
      size_t id = all.size();
      all.push_back(t);
      by_tag[{t.hashes.fingerprint, t.hashes.set}].push_back(id);
      by_bucket[t.hashes.bucket_a].push_back(id);
      if (t.hashes.bucket_b != t.hashes.bucket_a) by_bucket[t.hashes.bucket_b].push_back(id);
      return id;
    };
    auto in_stash = [&](const Tracked& t) {
      return !t.placed && !t.gone && t.sent_cycle + settle_cycles < bench.cycle();
    };

    // every change of a directory line, seen within four cycles of its write
    std::vector<std::array<uint8_t, 64>> shadow(buckets);
    for (uint32_t b = 0; b < buckets; b++) shadow[b] = bench.dram.read_line((layout.dir >> 6) + b);
    uint64_t visits_freeing = 0, moves = 0, move_checks = 0, aged = 0, relocations = 0;
    auto fail = [&](const std::string& text) {
      if (bench.failures.lines.size() < 40) bench.failures.add("tick " + std::to_string(now()) + ": " + text);
    };
    auto line_change = [&](uint32_t b, const std::array<uint8_t, 64>& before, const std::array<uint8_t, 64>& after) {
      std::set<std::pair<uint32_t, uint32_t>> old_ways, new_ways;
      for (int w = 0; w < 4; w++) {
        if (directory_field(before, w, 0, 1))
          old_ways.insert({uint32_t(directory_field(before, w, 1, 32)), uint32_t(directory_field(before, w, 33, 11))});
        if (directory_field(after, w, 0, 1))
          new_ways.insert({uint32_t(directory_field(after, w, 1, 32)), uint32_t(directory_field(after, w, 33, 11))});
      }
      auto owner = [&](const std::pair<uint32_t, uint32_t>& tag) -> int64_t {
        auto it = by_tag.find(tag);
        if (it == by_tag.end()) return -1;
        for (size_t id : it->second)
          if (!all[id].gone && (all[id].hashes.bucket_a == b || all[id].hashes.bucket_b == b)) return int64_t(id);
        return -1;
      };
      std::vector<size_t> cleared, added;
      for (const auto& tag : old_ways)
        if (!new_ways.count(tag)) {
          int64_t id = owner(tag);
          if (id < 0) fail("bucket " + std::to_string(b) + " loses a way that no flow of the run owns");
          else cleared.push_back(size_t(id));
        }
      for (const auto& tag : new_ways)
        if (!old_ways.count(tag)) {
          int64_t id = owner(tag);
          if (id < 0) fail("bucket " + std::to_string(b) + " gains a way that no flow of the run owns");
          else added.push_back(size_t(id));
        }

      // A resident added while it has a way in its other bucket is relocated: it must go to the
      // first free way of that bucket, and only while the stash is full. The write of its old
      // line that follows clears it there.
      std::vector<size_t> aged_now, inserted, relocated_now;
      for (size_t id : cleared)
        if (all[id].bucket == int(b)) aged_now.push_back(id);
      for (size_t id : added) {
        Tracked& t = all[id];
        if (t.placed && t.bucket != int(b)) relocated_now.push_back(id);
        else if (t.placed) fail("flow " + std::to_string(id) + " added twice to bucket " + std::to_string(b));
        else inserted.push_back(id);
      }
      for (size_t id : relocated_now) {
        Tracked& t = all[id];
        uint32_t from = uint32_t(t.bucket);
        uint32_t other = t.hashes.bucket_a == from ? t.hashes.bucket_b : t.hashes.bucket_a;
        size_t stashed = 0;
        for (const Tracked& u : all) stashed += in_stash(u);
        int first_free = -1;
        for (int w = 0; w < 4 && first_free < 0; w++)
          if (!directory_field(before, w, 0, 1)) first_free = w;
        int way = -1;
        for (int w = 0; w < 4; w++)
          if (directory_field(after, w, 0, 1) && directory_field(after, w, 1, 32) == t.hashes.fingerprint &&
              directory_field(after, w, 33, 11) == t.hashes.set)
            way = w;
        if (other != b) fail("flow " + std::to_string(id) + " relocated from bucket " + std::to_string(from) + " to " +
                             std::to_string(b) + ", which is not its other bucket");
        if (way != first_free)
          fail("flow " + std::to_string(id) + " relocated into way " + std::to_string(way) + " of bucket " +
               std::to_string(b) + ", the first free way is " + std::to_string(first_free));
        if (stashed < 256)
          fail("flow " + std::to_string(id) + " relocated while the stash holds " + std::to_string(stashed) + " flows");
        t.bucket = int(b);
        relocations++;
      }

      // a cleared way is an aged flow, which must have been idle for IDLE_TIMEOUT ticks
      for (size_t id : aged_now) {
        Tracked& t = all[id];
        if (now() + 1 < t.sent_tick + idle_ticks)
          fail("flow " + std::to_string(id) + " aged after " + std::to_string(now() - t.sent_tick) + " ticks");
        t.gone = true;
        aged++;
      }
      if (aged_now.empty()) {
        for (size_t id : inserted) {
          all[id].placed = true;
          all[id].bucket = int(b);
        }
        return;
      }

      // A visit that frees a way moves one stash flow of the bucket back, when the flow is not
      // cached. This is checked when every stash flow of the bucket is known to be out of the
      // cache, because a cached one found first may keep the others waiting.
      visits_freeing++;
      std::vector<size_t> stash;
      bool all_eligible = true;
      for (size_t id : by_bucket[b])
        if (in_stash(all[id])) {
          stash.push_back(id);
          all_eligible &= all[id].uncached_cycle != UINT64_MAX && all[id].uncached_cycle + settle_cycles < bench.cycle();
        }
      size_t moved = 0;
      for (size_t id : inserted) {
        Tracked& t = all[id];
        if (!in_stash(t)) {
          fail("a visit of bucket " + std::to_string(b) + " adds flow " + std::to_string(id) + ", which is not in the stash");
          continue;
        }
        if (t.uncached_cycle == UINT64_MAX)
          printf("  note: flow %zu moved back without being pushed out of the cache by the test\n", id);
        t.placed = true;
        t.bucket = int(b);
        t.moved_tick = int64_t(now());
        moved++;
        moves++;
      }
      if (moved > 1) fail("a visit of bucket " + std::to_string(b) + " moves " + std::to_string(moved) + " stash flows back");
      if (!stash.empty() && all_eligible) {
        move_checks++;
        if (!moved)
          fail("a visit of bucket " + std::to_string(b) + " frees " + std::to_string(aged_now.size()) + " ways while " +
               std::to_string(stash.size()) + " stash flows of the bucket are out of the cache, and moves none back");
      }
    };
    bench.on_cycle = [&]() {
      if (bench.cycle() % 4) return;
      for (uint32_t b = 0; b < buckets; b++) {
        std::array<uint8_t, 64> line = bench.dram.read_line((layout.dir >> 6) + b);
        if (line != shadow[b]) {
          line_change(b, shadow[b], line);
          shadow[b] = line;
        }
      }
    };

    bench.mac.mode = tb::Mac::Mode::kLineRate;
    size_t most_in_stash = 0;
    bool other_reported = false;
    for (int round = 0; round < rounds; round++) {
      run_to(uint64_t(round) * round_ticks);
      size_t first = all.size();
      std::vector<size_t> crowders;
      for (int k = 0; k < per_round - crowded * evictors_each; k++) {
        bool crowd = k < crowded;
        while (true) {
          TcpFlow f = random_flow(rng, 82);
          mw_ref::FlowHashes h = mw_ref::flow_hashes(ref_key(f), layout.buckets_log2);
          if (crowd && !(hot.count(h.bucket_a) && hot.count(h.bucket_b))) continue;
          size_t id = add(f, crowd);
          if (crowd) crowders.push_back(id);
          board.send(tcp_frame(all[id].flow, 60, rng, 0x02));
          board.send(tcp_frame(all[id].flow, 160, rng));
          break;
        }
      }
      settle();

      // four new flows of each crowding flow's cache set take the set's four ways, least
      // recently used first, so the crowding flow leaves the cache
      for (size_t c : crowders)
        for (const TcpFlow& f : flows_in_set(all[c].hashes.set, evictors_each, 82, rng)) {
          size_t id = add(f, false);
          board.send(tcp_frame(all[id].flow, 60, rng, 0x02));
        }
      settle();
      for (size_t c : crowders) all[c].uncached_cycle = bench.cycle();
      for (size_t id = first; id < all.size(); id++) all[id].last_tick = now() + 1;
      run_to(uint64_t(round) * round_ticks + 8);

      // the directory against the flows
      std::map<std::pair<uint32_t, uint32_t>, int> seen;
      size_t ways = 0, stashed = 0, live = 0;
      for (uint32_t b = 0; b < buckets; b++) {
        std::array<uint8_t, 64> line = bench.dram.read_line((layout.dir >> 6) + b);
        for (int w = 0; w < 4; w++)
          if (directory_field(line, w, 0, 1)) {
            ways++;
            seen[{uint32_t(directory_field(line, w, 1, 32)), uint32_t(directory_field(line, w, 33, 11))}]++;
          }
      }
      size_t placed = 0;
      for (size_t id = 0; id < all.size(); id++) {
        const Tracked& t = all[id];
        if (t.placed && !t.gone) {
          placed++;
          uint64_t due = std::max<uint64_t>(t.last_tick + idle_ticks, t.moved_tick < 0 ? 0 : uint64_t(t.moved_tick)) +
                         2 * pass_ticks + 2;
          if (now() > due) fail("flow " + std::to_string(id) + " is still in bucket " + std::to_string(t.bucket) +
                                " " + std::to_string(now() - t.last_tick) + " ticks after its last frame");
        }
        if (in_stash(t)) stashed++;
        if (!t.gone && now() < t.last_tick + idle_ticks) live++;
      }
      for (const auto& [tag, count] : seen)
        if (count > 1) fail(std::to_string(count) + " ways hold one fingerprint");

      // every way records its flow's other bucket, which relocation reads (bits 198:177 + 22w,
      // flag in bit 265 + w)
      size_t without_other = 0, wrong_other = 0;
      for (const Tracked& t : all) {
        if (!t.placed || t.gone || t.hashes.bucket_a == t.hashes.bucket_b) continue;
        std::array<uint8_t, 64> line = bench.dram.read_line((layout.dir >> 6) + uint32_t(t.bucket));
        uint32_t other = t.hashes.bucket_a == uint32_t(t.bucket) ? t.hashes.bucket_b : t.hashes.bucket_a;
        for (int w = 0; w < 4; w++) {
          if (!directory_field(line, w, 0, 1) || directory_field(line, w, 1, 32) != t.hashes.fingerprint ||
              directory_field(line, w, 33, 11) != t.hashes.set)
            continue;
          if (!directory_field(line, 0, 265 + w, 1)) without_other++;
          else if (directory_field(line, 0, 177 + 22 * w, 22) != other) wrong_other++;
        }
      }
      if ((without_other || wrong_other) && !other_reported) {
        fail(std::to_string(without_other) + " ways record no other bucket and " + std::to_string(wrong_other) +
             " another bucket than their flow's (reported once)");
        other_reported = true;
      }
      if (ways != placed)
        fail(std::to_string(ways) + " valid ways, the directory writes account for " + std::to_string(placed));
      if (stashed > 256) fail(std::to_string(stashed) + " flows in no way, more than the stash holds");
      most_in_stash = std::max(most_in_stash, stashed);
      if (bench.failures.lines.size() > 40) throw std::runtime_error("too many failures");
      if (round % 6 == 5)
        printf("round %d: %zu live flows, %zu in ways, %zu in the stash\n", round, live, ways, stashed);
    }
    bench.on_cycle = nullptr;
    finish_checks(bench, board, 400000);
    std::array<uint64_t, 64> values = bench.counters();
    printf("RESULT churn_replacements %lu flows\n", (unsigned long)all.size());
    printf("RESULT churn_table_full %lu events\n", (unsigned long)values[13]);
    printf("FLW_NEW %lu, FLW_STASH %lu, FLW_EVICT %lu; %lu aged, %lu visits freed ways, %lu moved back, %lu "
           "move-back checks, %lu relocated, at most %zu flows in the stash\n",
           (unsigned long)values[12], (unsigned long)values[17], (unsigned long)values[14], (unsigned long)aged,
           (unsigned long)visits_freeing, (unsigned long)moves, (unsigned long)move_checks, (unsigned long)relocations,
           most_in_stash);
    if (values[13]) bench.failures.add("table-full events under churn at load one half");
    if (values[12] != all.size()) bench.failures.add("FLW_NEW differs from the flows sent");
    if (!move_checks || !moves) bench.failures.add("no visit found a stash flow to move back, so move-back was not exercised");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  bench.on_cycle = nullptr;
  return finish(bench, "churn");
}

// ---------------------------------------------------------------------------------------------
// miss rate: 256-byte frames over 1M flows in the DRAM table, every one missing the cache

struct TablePlacement {
  int buckets_log2 = 19;
  std::vector<uint8_t> fill;  // ways used per bucket
  uint64_t stash = 0;
};

std::array<uint8_t, 64> directory_line(const std::vector<std::pair<uint32_t, uint32_t>>& ways) {
  std::array<uint8_t, 64> line{};
  auto put = [&](int bit, uint64_t value, int width) {
    for (int i = 0; i < width; i++)
      if ((value >> i) & 1) line[size_t((bit + i) / 8)] |= uint8_t(1u << ((bit + i) % 8));
  };
  for (size_t w = 0; w < ways.size(); w++) {
    put(int(44 * w), 1, 1);
    put(int(44 * w) + 1, ways[w].first, 32);
    put(int(44 * w) + 33, ways[w].second, 11);
  }
  return line;
}

int test_missrate(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::Config config = spec_config();
  Scoreboard board(bench, config);
  try {
    tb::DramLayout layout;
    layout.buckets_log2 = 19;
    mwc::Image image;
    if (!bring_up_rules(bench, mw::RuleSet(), args.h3, layout, image, 4000000)) return finish(bench, "missrate");
    board.model().load_rules(image.rules);

    // 1M flows placed as mw_flw places them: the emptier candidate bucket, A on a tie
    const uint32_t flow_count = 1u << 20;
    uint32_t buckets = 1u << layout.buckets_log2;
    std::vector<uint8_t> fill(buckets, 0);
    struct Placed {
      uint32_t index;
      uint32_t fingerprint;
      uint32_t set;
    };
    std::vector<TcpFlow> flows(flow_count);
    std::vector<Placed> placed(flow_count);
    std::vector<std::vector<std::pair<uint32_t, uint32_t>>> lines(buckets);
    uint32_t unplaced = 0;
    for (uint32_t i = 0; i < flow_count; i++) {
      TcpFlow& f = flows[i];
      f.src = 0x0A000000u | (i >> 8);
      f.dst = 0x0B000000u | (i & 0xFF);
      f.sport = uint16_t(1024 + (i * 7919u) % 60000);
      f.dport = 80;
      f.seq = uint32_t(bench.rng());
      mw_ref::FlowHashes h = mw_ref::flow_hashes(ref_key(f), layout.buckets_log2);
      uint32_t bucket = fill[h.bucket_b] < fill[h.bucket_a] ? h.bucket_b : h.bucket_a;
      if (fill[bucket] == 4) {
        placed[i].index = UINT32_MAX;
        unplaced++;
        continue;
      }
      placed[i] = Placed{bucket * 4 + fill[bucket], h.fingerprint, h.set};
      lines[bucket].push_back({h.fingerprint, h.set});
      fill[bucket]++;
    }
    printf("placed %u flows in %u buckets, %u left for the stash (not used)\n", flow_count - unplaced, buckets,
           unplaced);

    // the frames' flows, distinct and uniform over the table; their directory lines and
    // contexts are written into DRAM as if the flows had been evicted before
    int measured = args.frames ? args.frames : 8000;
    int warm = 8192 + 1024;
    std::vector<uint32_t> chosen;
    std::set<uint32_t> taken;
    while (int(chosen.size()) < warm + measured) {
      uint32_t i = uint32_t(bench.rng() % flow_count);
      if (placed[i].index == UINT32_MAX || !taken.insert(i).second) continue;
      chosen.push_back(i);
    }
    for (uint32_t i : chosen) {
      mw_ref::FlowHashes h = mw_ref::flow_hashes(ref_key(flows[i]), layout.buckets_log2);
      for (uint32_t bucket : {h.bucket_a, h.bucket_b})
        bench.dram.poke((layout.dir >> 6) + bucket, directory_line(lines[bucket]));
      std::array<uint8_t, 64> beat{};
      std::vector<uint32_t> words = mw_ref::key_words(ref_key(flows[i]));
      for (size_t w = 0; w < words.size(); w++)
        for (int b = 0; b < 4; b++)
          if (w * 4 + size_t(b) < 38) beat[w * 4 + size_t(b)] |= uint8_t(words[w] >> (8 * b));
      beat[297 / 8] |= uint8_t(1u << (297 % 8));  // valid
      beat[508 / 8] |= uint8_t(1u << (508 % 8));  // listed, empty header list
      uint64_t line = (layout.ctx >> 6) + uint64_t(placed[i].index) * 2;
      bench.dram.poke(line, beat);
      bench.dram.poke(line + 1, std::array<uint8_t, 64>{});
    }

    // warm the cache full, so every measured miss evicts and writes back. A 256-byte frame on
    // the wire is 252 bytes on s_axis, as for the other line-rate runs.
    const size_t frame_bytes = 252;
    bench.mac.mode = tb::Mac::Mode::kLineRate;
    for (int n = 0; n < warm; n++) board.send(tcp_frame(flows[chosen[size_t(n)]], frame_bytes, bench.rng));
    drain(bench, board, 2000000);
    uint64_t reads = bench.dram.read_beats, writes = bench.dram.write_beats;
    std::array<uint64_t, 64> before = bench.counters();
    bench.mac.stall_cycles = 0;
    bench.mac.frames_sent = 0;
    uint64_t samples = 0, in_use = 0, peak = 0;
    uint64_t starved = bench.dram.starved_cycles, write_beats = bench.dram.write_beats;
    tb::MissStats stats;
    bench.on_cycle = [&]() {
      stats.sample(bench.top());
      if (bench.cycle() % 8) return;
      size_t ids = bench.dram.read_ids();
      in_use += ids;
      peak = std::max<uint64_t>(peak, ids);
      samples++;
    };
    for (int n = warm; n < warm + measured; n++)
      board.send(tcp_frame(flows[chosen[size_t(n)]], frame_bytes, bench.rng));
    uint64_t start = bench.cycle();
    while (!bench.mac.idle() && bench.cycle() - start < 4000000) bench.run(64);
    uint64_t span = bench.mac.last_beat_cycle - bench.mac.first_beat_cycle + 1;
    uint64_t moved = (bench.dram.read_beats - reads + bench.dram.write_beats - writes) * 64;
    bench.on_cycle = nullptr;
    stats.set_frames(bench.mac.frames_sent);
    stats.print(double(span) / double(bench.mac.frames_sent ? bench.mac.frames_sent : 1));
    printf("  DRAM: %.2f read and %.2f write beats a frame, a ready read waited for bandwidth in %lu cycles\n",
           double(bench.dram.read_beats - reads) / double(bench.mac.frames_sent ? bench.mac.frames_sent : 1),
           double(bench.dram.write_beats - write_beats) / double(bench.mac.frames_sent ? bench.mac.frames_sent : 1),
           (unsigned long)(bench.dram.starved_cycles - starved));
    drain(bench, board, 2000000);
    board.check_missing();
    std::array<uint64_t, 64> values = bench.counters();
    double mpps = double(bench.mac.frames_sent) / (double(span) * 2.5e-9) / 1e6;
    double gbps = double(moved) / (double(span) * 2.5e-9) / 1e9;
    uint64_t misses = values[11] - before[11], hits = values[10] - before[10];
    printf("%lu frames in %lu cycles, %lu s_axis stall cycles, FLW_MISS %lu, FLW_HIT %lu, FLW_EVICT %lu\n",
           (unsigned long)bench.mac.frames_sent, (unsigned long)span, (unsigned long)bench.mac.stall_cycles,
           (unsigned long)misses, (unsigned long)hits, (unsigned long)(values[14] - before[14]));
    printf("RESULT miss_rate_mpps %.2f Mpps (line rate 45.29)\n", mpps);
    printf("RESULT miss_stall_cycles %lu cycles\n", (unsigned long)bench.mac.stall_cycles);
    printf("RESULT miss_handlers_mean %.1f handlers (read IDs outstanding, peak %lu)\n",
           samples ? double(in_use) / double(samples) : 0.0, (unsigned long)peak);
    printf("RESULT miss_dram_gbytes %.2f GB/s (of 17.9)\n", gbps);
    if (hits) bench.failures.add(std::to_string(hits) + " measured frames hit the cache");
    if (bench.mac.stall_cycles) bench.failures.add("s_axis_tready was low for " + std::to_string(bench.mac.stall_cycles) +
                                                   " cycles: the miss target is line rate with no stall");
    if (mpps < 45.29 * 0.99) bench.failures.add("below line rate");
    if (values[38] != board.passes()) bench.failures.add("VDT_PASS differs from the frames sent");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "missrate");
}

// ---------------------------------------------------------------------------------------------
// design-review cases

// DR-1: jumbo frames of new flows park behind a stalled DRAM and fill the packet buffer, then a
// frame of a cached flow arrives
int test_dr1(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Scoreboard board(bench, spec_config());
  try {
    mwc::Image image;
    if (!bring_up_rules(bench, flow_rules(), args.h3, tb::DramLayout(), image)) return finish(bench, "dr1");
    board.model().load_rules(image.rules);
    bench.mac.mode = tb::Mac::Mode::kBurst;
    TcpFlow cached = random_flow(bench.rng, 80);
    board.send(tcp_frame(cached, 60, bench.rng, 0x02));
    drain(bench, board, 100000);
    bench.dram.latency = 30000;
    for (int k = 0; k < 130; k++) {
      TcpFlow f = random_flow(bench.rng, 80);
      board.send(tcp_frame(f, 9000, bench.rng));
    }
    board.send(tcp_frame(cached, 200, bench.rng));
    bench.run(20000);
    bench.dram.latency = 160;
    finish_checks(bench, board, 2000000);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "dr1");
}

// DR-3: fill the configured table to a load of one half with no table-full event
int test_dr3(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Scoreboard board(bench, spec_config());
  try {
    mwc::Image image;
    tb::DramLayout layout;
    layout.buckets_log2 = 10;
    if (!bring_up_rules(bench, mw::RuleSet(), args.h3, layout, image)) return finish(bench, "dr3");
    board.model().load_rules(image.rules);
    bench.mac.mode = tb::Mac::Mode::kLineRate;
    int flows = 2 << layout.buckets_log2;
    for (int k = 0; k < flows; k++) {
      TcpFlow f = random_flow(bench.rng, 80);
      board.send(tcp_frame(f, 60, bench.rng, 0x02));
    }
    drain(bench, board, 2000000);
    board.check_missing();
    std::array<uint64_t, 64> values = bench.counters();
    printf("RESULT dr3_flows %d flows, FLW_NEW %lu, FLW_TABLE_FULL %lu, FLW_STASH %lu\n", flows,
           (unsigned long)values[12], (unsigned long)values[13], (unsigned long)values[17]);
    if (values[13]) bench.failures.add("table-full events at load one half");
    if (values[12] != uint64_t(flows)) bench.failures.add("FLW_NEW differs from the flows sent");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "dr3");
}

// DR-5: 8,192 cached flows, four in each set, each with one matched content in its set; then a
// round of 64-byte frames completing a two-content rule at line rate
int test_dr5(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules;
  auto content = [&](uint32_t id, const std::string& text) {
    mw::Content c;
    c.id = id;
    c.bytes.assign(text.begin(), text.end());
    c.anchor_class = 4;
    rules.contents[id] = c;
  };
  content(1, "q7x!");
  content(2, "z4y?");
  rules.headers[0] = mw::HeaderRule();
  mw::Rule both;
  both.id = 1;
  both.action = mw::kVerdictPass | mw::kActionAlert;
  both.contents = {mw::ContentRef{1}, mw::ContentRef{2}};
  rules.rules[1] = both;
  Scoreboard board(bench, spec_config());
  try {
    mwc::Image image;
    bench.ring.size_log2 = 14;
    tb::DramLayout layout;
    layout.buckets_log2 = 12;  // 8,192 flows at load one half
    if (!bring_up_rules(bench, rules, args.h3, layout, image)) return finish(bench, "dr5");
    board.model().load_rules(image.rules);
    std::map<uint32_t, int> per_set;
    std::vector<TcpFlow> flows;
    while (flows.size() < 8192) {
      TcpFlow f = random_flow(bench.rng, 80);
      uint32_t set = mw_ref::cache_set(mw_ref::flow_hash1(ref_key(f)));
      if (per_set[set] >= 4) continue;
      per_set[set]++;
      flows.push_back(f);
    }
    bench.mac.mode = tb::Mac::Mode::kLineRate;
    for (TcpFlow& f : flows) {
      board.send(segment(f, f.seq, "q7x!.."));
      f.seq += 6;
    }
    drain(bench, board, 3000000);
    bench.mac.stall_cycles = 0;
    bench.mac.frames_sent = 0;
    size_t from = board.matched_.size();
    uint64_t first_id = board.sent();
    for (TcpFlow& f : flows) {
      board.send(segment(f, f.seq, "z4y?.."));
      f.seq += 6;
    }
    drain(bench, board, 3000000);
    board.check_missing();
    board.check_alerts();
    uint64_t worst = 0;
    for (size_t i = from; i < board.matched_.size(); i++) {
      uint64_t id = board.matched_[i].first;
      if (id < first_id) continue;
      worst = std::max(worst, bench.egress.frames[board.matched_[i].second].first_cycle - bench.mac.end_cycle[id]);
    }
    uint64_t span = bench.mac.last_beat_cycle - bench.mac.first_beat_cycle + 1;
    printf("RESULT dr5_mpps %.2f Mpps\n", double(bench.mac.frames_sent) / (double(span) * 2.5e-9) / 1e6);
    printf("RESULT dr5_stall_cycles %lu cycles\n", (unsigned long)bench.mac.stall_cycles);
    printf("RESULT dr5_latency_max %lu cycles\n", (unsigned long)worst);
    if (bench.mac.stall_cycles) bench.failures.add("s_axis_tready low at line rate with 8,192 cached flows");
    if (worst > 256) bench.failures.add("verdict latency above 256 cycles");
    std::array<uint64_t, 64> values = bench.counters();
    if (values[11] > 8192) bench.failures.add("misses in the second round: FLW_MISS " + std::to_string(values[11]));
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "dr5");
}

// DR-8: twelve flows whose two candidate buckets are the same pair, interleaved, order per flow
int test_dr8(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  Scoreboard board(bench, spec_config());
  try {
    mwc::Image image;
    tb::DramLayout layout;
    layout.buckets_log2 = 9;
    if (!bring_up_rules(bench, flow_rules(), args.h3, layout, image)) return finish(bench, "dr8");
    board.model().load_rules(image.rules);
    std::vector<TcpFlow> flows;
    uint32_t low = 0, high = 0;
    while (flows.size() < 12) {
      TcpFlow f = random_flow(bench.rng, 80);
      mw_ref::FlowHashes h = mw_ref::flow_hashes(ref_key(f), layout.buckets_log2);
      uint32_t a = std::min(h.bucket_a, h.bucket_b), b = std::max(h.bucket_a, h.bucket_b);
      if (a == b) continue;
      if (flows.empty()) {
        low = a;
        high = b;
      } else if (a != low || b != high) {
        continue;
      }
      flows.push_back(f);
    }
    printf("12 flows share buckets %u and %u\n", low, high);
    bench.mac.mode = tb::Mac::Mode::kLineRate;
    bench.egress.ready_probability = args.ready;
    for (TcpFlow& f : flows) board.send(tcp_frame(f, 60, bench.rng, 0x02));
    for (int round = 0; round < 6; round++)
      for (TcpFlow& f : flows) board.send(tcp_frame(f, 64 + bench.rng() % 200, bench.rng));
    finish_checks(bench, board, 1000000);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "dr8");
}

// DR-10: 64-byte frames of cached flows, each completing a content listed by 16 rules
int test_dr10(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules;
  mw::Content c;
  c.id = 1;
  std::string text = "wx4!";
  c.bytes.assign(text.begin(), text.end());
  c.anchor_class = 4;
  rules.contents[1] = c;
  rules.headers[0] = mw::HeaderRule();
  for (uint32_t r = 1; r <= 16; r++) {
    mw::Rule rule;
    rule.id = r;
    rule.action = mw::kVerdictPass;
    rule.contents = {mw::ContentRef{1}};
    rules.rules[r] = rule;
  }
  Scoreboard board(bench, spec_config());
  try {
    mwc::Image image;
    if (!bring_up_rules(bench, rules, args.h3, tb::DramLayout(), image)) return finish(bench, "dr10");
    board.model().load_rules(image.rules);
    std::vector<TcpFlow> flows = make_flows(64, bench.rng);
    bench.mac.mode = tb::Mac::Mode::kBurst;
    for (TcpFlow& f : flows) board.send(tcp_frame(f, 60, bench.rng, 0x02));
    drain(bench, board, 200000);
    bench.mac.mode = tb::Mac::Mode::kLineRate;
    bench.mac.stall_cycles = 0;
    bench.mac.frames_sent = 0;
    int count = args.frames ? args.frames : 3000;
    for (int n = 0; n < count; n++) {
      TcpFlow& f = flows[size_t(n) % flows.size()];
      board.send(segment(f, f.seq, "wx4!.."));
      f.seq += 6;
    }
    finish_checks(bench, board, 2000000);
    uint64_t span = bench.mac.last_beat_cycle - bench.mac.first_beat_cycle + 1;
    double mpps = double(bench.mac.frames_sent) / (double(span) * 2.5e-9) / 1e6;
    std::array<uint64_t, 64> values = bench.counters();
    printf("RESULT dr10_mpps %.2f Mpps (64-byte line rate 148.8)\n", mpps);
    printf("RESULT dr10_checks_per_frame %.2f checks\n", double(values[35]) / double(board.sent()));
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "dr10");
}

// returns -1 for a test name that is not one of these
int run(const Args& args) {
  if (args.test == "ooo") return test_ooo(args);
  if (args.test == "held" || args.test == "held-timeout" || args.test == "held-park" || args.test == "held-overlap" ||
      args.test == "held-evict" || args.test == "held-pool")
    return test_held(args);
  if (args.test == "held-reset") return test_held_reset(args);
  if (args.test == "aging") return test_aging(args);
  if (args.test == "aging-held") return test_aging_held(args);
  if (args.test == "aging-timeout") return test_aging_timeout(args);
  if (args.test == "flush-race") return test_flush_race(args);
  if (args.test == "flush-stash") return test_flush_stash(args);
  if (args.test == "churn") return test_churn(args);
  if (args.test == "missrate") return test_missrate(args);
  if (args.test == "dr1") return test_dr1(args);
  if (args.test == "dr3") return test_dr3(args);
  if (args.test == "dr5") return test_dr5(args);
  if (args.test == "dr8") return test_dr8(args);
  if (args.test == "dr10") return test_dr10(args);
  return -1;
}

}  // namespace flow_tests
