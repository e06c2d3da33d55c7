// Top-level tests of mw_top against the reference model

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>

#include "../model/mw_model.h"
#include "../model/ref/mw_ref_bloom.h"
#include "../model/ref/mw_ref_crc.h"
#include "backdoor.h"
#include "bench.h"
#include "compile/mw_compile.h"
#include "tap.h"
#include "verdict_sum.h"
#include "miss_stats.h"
#include "reset_check.h"

namespace {

using tb::Bench;

struct Args {
  std::string test = "smoke";
  uint64_t seed = 1;
  std::string rules;
  std::string pcap;
  std::string h3 = "rtl/anc/mw_anc_h3.vh";
  uint64_t watchdog = 2000000;
  double seconds = 100.0;
  double mac_errors = 0.0;
  double ready = 1.0;
  int frames = 0;
  uint32_t fail_closed = 0;
  bool parse_drop = false;
  bool diagnose = false;
  bool ring_full = false;
  double dram_errors = 0.0;
  std::string pcap_out;
  bool table_bus = false;
};

// the model with the choices the specification made
mw::Config spec_config() {
  mw::Config config;
  config.tail_anchors = false;
  config.pending_chains = true;
  config.drop_sequence_scans = true;
  config.blocked_scans = true;
  config.apply_modifiers = true;
  config.hold_segments = true;
  return config;
}

std::string hex(const std::vector<uint8_t>& bytes, size_t limit = 16) {
  std::string text;
  char b[4];
  for (size_t i = 0; i < bytes.size() && i < limit; i++) {
    snprintf(b, sizeof b, "%02x", bytes[i]);
    text += b;
  }
  return text;
}

// expected outcomes of every frame sent, and the checks of egress, alerts and counters
class Scoreboard {
 public:
  Scoreboard(Bench& bench, const mw::Config& config) : bench_(bench), model_(config), config_(config) {}

  mw::Model& model() { return model_; }

  // other readings of the specification, run alongside to explain a counter difference
  void add_variant(const std::string& name, const mw::Config& config, const mw::RuleSet& rules) {
    variants_.emplace_back(name, std::make_unique<mw::Model>(config));
    variants_.back().second->load_rules(rules);
  }

  std::string describe_frame(uint64_t id) const {
    const mw::Outcome& o = outcomes_[id];
    const std::vector<uint8_t>& f = frames_[id];
    mw::Parsed p = mw::parse_frame(f.data(), f.size(), config_);
    char text[400];
    snprintf(text, sizeof text,
             "frame %lu: %zu bytes, flow %s, parse status %d, seq %u, flags 0x%02x, payload %zu; model: %s%s, "
             "scanned %u bytes from offset %lu, %zu matches, actions 0x%x",
             (unsigned long)id, f.size(), flow_text_[id].c_str(), int(p.status), p.seq, p.tcp_flags, p.payload_length,
             o.dropped ? "dropped " : "passed", o.dropped ? mw::reason_name(o.reason) : "", o.new_bytes,
             (unsigned long)o.stream_start, o.matches.size(), o.actions);
    return text;
  }

  // without_context: the frame's flow lookup ends in a DRAM error response (FLW_DRAM_ERR)
  uint64_t send(const std::vector<uint8_t>& frame, bool mac_error = false, bool without_context = false) {
    for (auto& variant : variants_) {
      if (without_context) variant.second->packet_without_context(frame.data(), frame.size());
      else variant.second->packet(frame.data(), frame.size(), mac_error);
    }
    frames_.push_back(frame);
    errors_.push_back(mac_error);
    mw::Outcome out = without_context ? model_.packet_without_context(frame.data(), frame.size())
                                      : model_.packet(frame.data(), frame.size(), mac_error);
    held_at_send_.push_back(out.held);
    uint64_t id = next_id_++;
    mw::Parsed parsed = mw::parse_frame(frame.data(), frame.size(), config_);
    flow_text_.push_back(parsed.status == mw::ParseStatus::kOk ? parsed.key.text() : std::string("nonflow"));
    outcomes_.push_back(out);
    order_.push_back(0);
    if (!out.held) decided(out);
    take_released();
    bench_.mac.push(tb::IngressFrame{frame, mac_error, id});
    return id;
  }

  // the model's clock, for hold timeouts and aging
  void advance(uint64_t tick) {
    model_.advance(tick);
    take_released();
  }

  // Split passes of a frame in decision order. Each scans and may alert, and none is the
  // frame's verdict.
  const std::deque<mw::Outcome>& split_passes(uint64_t id) const {
    static const std::deque<mw::Outcome> none;
    auto it = split_passes_.find(id);
    return it == split_passes_.end() ? none : it->second;
  }

  // Holds seen on the mw_ver to mw_rul link, committed at a good END. A drain that finds all
  // four drain entries taken does not start, so later segments of that flow lie beyond next and
  // are held too, where the model, which has no limit on drains, decides them at once. Which
  // segments that catches depends on timing and is reconciled at the end (reconcile_holds).
  void watch_holds() {
    watch_holds_ = true;
    tb::link_listener = [this](const tb::LinkTransfer& t) {
      if (!t.record) return;
      if (t.type == tb::link::kRecStart) {
        if (getenv("MW_TRACE_ORDER") && t.field(tb::link::kStFlowPkt, 1) && t.field(tb::link::kStTroDisc, 1))
          printf("  trace design discontinuity%s: flow %s seq %lu\n", t.field(tb::link::kStReinj, 1) ? " of a re-injected frame" : "",
                 tb::link_key(t).text().c_str(), (unsigned long)t.field(tb::link::kStTcpSeq, 32));
        hold_open_ = t.field(tb::link::kStFlowPkt, 1) && tb::link::holds(t);
        if (!hold_open_) return;
        open_hold_ = DesignHold{tb::link_key(t), uint32_t(t.field(tb::link::kStTcpSeq, 32)),
                                t.field(tb::link::kStReinj, 1) != 0};
        if (getenv("MW_TRACE_ORDER"))
          printf("  trace design hold%s: flow %s seq %u\n", open_hold_.reinjected ? " of a re-injected frame" : "",
                 open_hold_.key.text().c_str(), open_hold_.seq);
      } else if (t.type == tb::link::kRecEnd && hold_open_) {
        hold_open_ = false;
        if (t.field(tb::link::kEnStatus, 3) == 0) design_holds_.push_back(open_hold_);
      }
    };
  }
  ~Scoreboard() {
    if (watch_holds_) tb::link_listener = nullptr;
  }

  // Each committed hold is tied to the earliest good frame of its flow and sequence number not
  // yet tied. A hold the model also made needs nothing. A hold the model did not make is taken
  // as timing only when the model held an earlier segment of the flow at or before this one's
  // sequence number and decided it before this one, which is the drain that the design could not
  // start yet. Such a hold adds the counts of a hold (TRO_OOO and the classifier's counters of
  // the extra pass) to the model, and the flow's egress order is then checked separately for
  // scanned frames and for frames that scan nothing, because a retransmission may leave ahead
  // of the held frames it follows in the model. Every other hold difference is a failure.
  void reconcile_holds() {
    if (!watch_holds_ || reconciled_) return;
    reconciled_ = true;
    std::vector<mw::Parsed> parsed;
    for (const auto& f : frames_) parsed.push_back(mw::parse_frame(f.data(), f.size(), config_));
    std::vector<bool> tied(frames_.size(), false);
    for (const DesignHold& hold : design_holds_) {
      if (hold.reinjected) continue;
      int64_t found = -1;
      for (uint64_t id = 0; id < frames_.size() && found < 0; id++)
        if (!tied[id] && !errors_[id] && parsed[id].status == mw::ParseStatus::kOk && parsed[id].key == hold.key &&
            parsed[id].seq == hold.seq)
          found = int64_t(id);
      if (found < 0) {
        bench_.failures.add("the design held a segment of flow " + hold.key.text() + " at sequence number " +
                            std::to_string(hold.seq) + " that matches no good frame sent");
        continue;
      }
      uint64_t id = uint64_t(found);
      tied[id] = true;
      if (held_at_send_[id]) continue;
      bool pending = false;
      for (uint64_t earlier = 0; earlier < id && !pending; earlier++)
        pending = held_at_send_[earlier] && parsed[earlier].key == hold.key && order_[earlier] < order_[id] &&
                  int32_t(hold.seq - parsed[earlier].seq) >= 0;
      if (!pending) {
        bench_.failures.add("the design held " + describe_frame(id) + ", which the model decides at once with no drain "
                            "of its flow pending");
        continue;
      }
      model_.count_late_hold(frames_[id].data(), frames_[id].size());
      timing_flows_.insert(flow_text_[id]);
      late_holds_++;
    }
    for (uint64_t id = 0; id < frames_.size(); id++)
      if (held_at_send_[id] && !tied[id])
        bench_.failures.add("the model holds " + describe_frame(id) + " on arrival, and the design did not hold it");
    printf("holds: %zu on the link, %lu of them behind a drain that had not started\n", design_holds_.size(),
           (unsigned long)late_holds_);
  }
  uint64_t late_holds() const { return late_holds_; }
  bool watching_holds() const { return watch_holds_; }

  uint64_t sent() const { return next_id_; }
  size_t alert_count() const { return alerts_.size(); }
  uint64_t passes() const { return passes_; }
  uint64_t bad_payloads() const { return bad_payloads_; }
  // A frame that the model never scans, while the design may scan its payload before it drops
  // the frame (a held frame lost behind its header beats)
  void mark_bad_payload() { bad_payloads_++; }
  const mw::Outcome& outcome(uint64_t id) const { return outcomes_[id]; }
  const std::vector<uint8_t>& frame(uint64_t id) const { return frames_[id]; }
  bool mac_error(uint64_t id) const { return errors_[id]; }
  bool held_at_send(uint64_t id) const { return held_at_send_[id]; }

  // a frame's verdict, at once or at its re-injection; egress per flow follows this order
  void decided(const mw::Outcome& out) {
    uint64_t id = out.packet;
    const std::vector<uint8_t>& frame = frames_[id];
    mw::Parsed parsed = mw::parse_frame(frame.data(), frame.size(), config_);
    if (out.reason == mw::Reason::kFrame && parsed.status == mw::ParseStatus::kOk && parsed.payload_length > 0)
      bad_payloads_++;
    if (!out.dropped) {
      expected_[frame].push_back(id);
      passes_++;
    }
    if (out.has_alert) alerts_.push_back(out.alert.encode(true));
    outcomes_[id] = out;
    order_[id] = decisions_++;
  }

  void take_released() {
    for (const mw::Outcome& pass : model_.split_passes()) {
      if (pass.has_alert) alerts_.push_back(pass.alert.encode(true));
      split_passes_[pass.packet].push_back(pass);
    }
    for (const mw::Outcome& again : model_.released()) decided(again);
  }

  // egress frames against the expected passes, once each and in order per flow
  void check_egress() {
    reconcile_holds();
    if (checked_ > bench_.egress.frames.size()) checked_ = 0;
    for (size_t i = checked_; i < bench_.egress.frames.size(); i++) {
      const tb::EgressFrame& f = bench_.egress.frames[i];
      auto it = expected_.find(f.bytes);
      if (it == expected_.end() || it->second.empty()) {
        bench_.failures.add("egress frame not expected (dropped by the model or a duplicate), " +
                            std::to_string(f.bytes.size()) + " bytes, starts " + hex(f.bytes));
        continue;
      }
      uint64_t id = it->second.front();
      it->second.pop_front();
      matched_.push_back({id, i});
      // Held frames that come back behind next pass unscanned as old data. When every drain
      // entry is taken their drain starts at a later END of the flow, so they keep their order
      // among themselves only.
      std::string flow = flow_text_[id];
      if (watch_holds_ && outcomes_[id].reinjected && !outcomes_[id].scanned) flow += " (re-injected old data)";
      else if (timing_flows_.count(flow) && !outcomes_[id].scanned) flow += " (frames that scan nothing)";
      auto last = last_id_.find(flow);
      if (flow != "nonflow" && last != last_id_.end() && order_[last->second] > order_[id]) {
        bench_.failures.add("frame " + std::to_string(id) + " left after frame " + std::to_string(last->second) +
                            " of the same flow " + flow);
        if (getenv("MW_TRACE_ORDER") && !traced_.count(flow)) {
          traced_.insert(flow);
          for (uint64_t other = 0; other < frames_.size(); other++)
            if (flow_text_[other] == flow)
              printf("  trace %s%s%s decision %lu: %s\n", errors_[other] ? "MAC error " : "",
                     held_at_send_[other] ? "held " : "", outcomes_[other].reinjected ? "re-injected " : "",
                     (unsigned long)order_[other], describe_frame(other).c_str());
        }
      }
      if (last == last_id_.end() || order_[id] > order_[last->second]) last_id_[flow] = id;
    }
    checked_ = bench_.egress.frames.size();
  }

  // every egress frame was sent, leaves at most as often as it was sent, and flows keep their order
  void check_unique_egress() {
    std::map<std::vector<uint8_t>, std::deque<uint64_t>> sent;
    for (uint64_t id = 0; id < frames_.size(); id++) sent[frames_[id]].push_back(id);
    std::map<std::string, uint64_t> last;
    for (const tb::EgressFrame& f : bench_.egress.frames) {
      auto it = sent.find(f.bytes);
      if (it == sent.end() || it->second.empty()) {
        bench_.failures.add("egress frame that was not sent or left twice, " + std::to_string(f.bytes.size()) + " bytes");
        continue;
      }
      uint64_t id = it->second.front();
      it->second.pop_front();
      const std::string& flow = flow_text_[id];
      if (last.count(flow) && last[flow] > id)
        bench_.failures.add("frame " + std::to_string(id) + " left after a later frame of its flow");
      last[flow] = std::max(id, last.count(flow) ? last[flow] : id);
    }
  }

  void check_missing() {
    size_t missing = 0;
    for (const auto& [bytes, ids] : expected_)
      for (uint64_t id : ids) {
        if (missing++ < 10) {
          const mw::Outcome& o = outcomes_[id];
          bench_.failures.add("frame " + std::to_string(id) + " (" + std::to_string(bytes.size()) + " bytes, flow " +
                              flow_text_[id] + ", scanned " + std::to_string(o.new_bytes) + " bytes, " +
                              std::to_string(o.matches.size()) + " matches) was expected on m_axis and did not leave");
        }
      }
    if (missing > 10) bench_.failures.add(std::to_string(missing) + " expected frames did not leave in all");
  }

  // alert records as multisets, timestamps masked
  void check_alerts() {
    std::multiset<std::vector<uint8_t>> expected, seen;
    for (const auto& r : alerts_) expected.insert(std::vector<uint8_t>(r.begin(), r.begin() + 56));
    for (const auto& r : bench_.ring.records) {
      seen.insert(std::vector<uint8_t>(r.begin(), r.begin() + 56));
      uint64_t stamp = 0;
      for (int i = 0; i < 8; i++) stamp |= uint64_t(r[size_t(56 + i)]) << (8 * i);
      if (stamp > bench_.cycle()) bench_.failures.add("alert timestamp beyond the current cycle");
    }
    int shown = 0;
    for (const auto& r : expected)
      if (!seen.count(r) && shown++ < 5) bench_.failures.add("alert record expected, not on the ring: " + describe(r));
    for (const auto& r : seen)
      if (!expected.count(r) && shown++ < 10) bench_.failures.add("alert record on the ring, not expected: " + describe(r));
    if (expected.size() != seen.size())
      bench_.failures.add("alert records: expected " + std::to_string(expected.size()) + ", seen " +
                          std::to_string(seen.size()));
  }

  // every counter the model predicts, and the sum of the verdict counters
  void check_counters(const std::array<uint64_t, 64>& values) {
    reconcile_holds();
    if (watch_holds_ && values[55] != design_holds_.size())
      bench_.failures.add("TRO_HELD reads " + std::to_string(values[55]) + ", and " +
                          std::to_string(design_holds_.size()) + " holds with a good END crossed the link");
    const auto& expected = model_.counters();
    for (int i = 0; i < 64; i++) {
      if (!mw::counter_modelled(i)) continue;
      // A bad frame's payload may have been scanned before its END arrived, so scan and rule
      // counters are only a lower bound when bad frames carried payload.
      bool lower_bound = bad_payloads_ && (i == mw::evt::kVerMatch || i == mw::evt::kRulEvent ||
                                           i == mw::evt::kRulCheck || i == mw::evt::kRulMatch);
      if (lower_bound && values[size_t(i)] >= expected[size_t(i)]) continue;
      if (values[size_t(i)] != expected[size_t(i)])
        bench_.failures.add(std::string("counter ") + std::to_string(i) + " " + mw::counter_name(i) + ": expected " +
                            std::to_string(expected[size_t(i)]) + ", read " + std::to_string(values[size_t(i)]));
    }
    for (auto& [name, variant] : variants_) {
      std::string line = "  reading '" + name + "' gives";
      bool same = true;
      for (int i = 0; i < 64; i++) {
        if (!mw::counter_modelled(i) || expected[size_t(i)] == variant->counters()[size_t(i)]) continue;
        line += std::string(" ") + mw::counter_name(i) + "=" + std::to_string(variant->counters()[size_t(i)]);
        same = false;
      }
      printf("%s\n", same ? (line + " the same counters").c_str() : line.c_str());
    }
    uint64_t verdicts = values[38] + values[39] + values[40] + values[41] + values[42] + values[43] + values[54];
    if (verdicts != values[0])
      bench_.failures.add("PRS_FRAME " + std::to_string(values[0]) + " differs from the sum of the verdict counters " +
                          std::to_string(verdicts));
  }

  std::vector<std::pair<uint64_t, size_t>> matched_;

 private:
  static std::string describe(const std::vector<uint8_t>& r) {
    char text[160];
    uint32_t rule = uint32_t(r[40]) | uint32_t(r[41]) << 8 | uint32_t(r[42]) << 16 | uint32_t(r[43]) << 24;
    uint32_t offset = uint32_t(r[48]) | uint32_t(r[49]) << 8 | uint32_t(r[50]) << 16 | uint32_t(r[51]) << 24;
    snprintf(text, sizeof text, "ports %u>%u proto %u flags %u length %u rule %u action %u offset %u",
             r[32] | r[33] << 8, r[34] | r[35] << 8, r[36], r[37], r[38] | r[39] << 8, rule, r[44], offset);
    return text;
  }

  Bench& bench_;
  mw::Model model_;
  mw::Config config_;
  uint64_t next_id_ = 0;
  uint64_t passes_ = 0;
  uint64_t bad_payloads_ = 0;
  size_t checked_ = 0;
  std::vector<mw::Outcome> outcomes_;
  std::vector<uint64_t> order_;
  uint64_t decisions_ = 0;
  std::vector<std::string> flow_text_;
  std::map<std::vector<uint8_t>, std::deque<uint64_t>> expected_;
  std::map<std::string, uint64_t> last_id_;
  std::vector<std::array<uint8_t, 64>> alerts_;
  std::map<uint64_t, std::deque<mw::Outcome>> split_passes_;
  std::vector<std::vector<uint8_t>> frames_;
  std::vector<bool> errors_;
  std::vector<bool> held_at_send_;
  std::set<std::string> traced_;
  std::vector<std::pair<std::string, std::unique_ptr<mw::Model>>> variants_;
  struct DesignHold {
    mw::FlowKey key;
    uint32_t seq = 0;
    bool reinjected = false;
  };
  bool watch_holds_ = false;
  bool reconciled_ = false;
  bool hold_open_ = false;
  DesignHold open_hold_;
  std::vector<DesignHold> design_holds_;
  std::set<std::string> timing_flows_;
  uint64_t late_holds_ = 0;
};

// frames built here for the rate tests: TCP over IPv4, in order per flow
struct TcpFlow {
  uint32_t src = 0, dst = 0;
  uint16_t sport = 0, dport = 0;
  uint32_t seq = 0;
};

std::vector<uint8_t> tcp_frame(TcpFlow& flow, size_t frame_bytes, std::mt19937_64& rng, uint8_t flags = 0x18,
                               bool printable = false) {
  size_t payload = (flags & 0x02) ? 0 : frame_bytes - 54;
  std::vector<uint8_t> f(std::max<size_t>(frame_bytes, 60), 0);
  const uint8_t dst_mac[6] = {0x02, 0, 0, 0, 0, 1}, src_mac[6] = {0x02, 0, 0, 0, 0, 2};
  memcpy(&f[0], dst_mac, 6);
  memcpy(&f[6], src_mac, 6);
  f[12] = 0x08;
  f[13] = 0x00;
  uint8_t* ip = &f[14];
  ip[0] = 0x45;
  uint16_t total = uint16_t(20 + 20 + payload);
  ip[2] = uint8_t(total >> 8);
  ip[3] = uint8_t(total);
  ip[8] = 64;
  ip[9] = 6;
  for (int i = 0; i < 4; i++) {
    ip[12 + i] = uint8_t(flow.src >> (24 - 8 * i));
    ip[16 + i] = uint8_t(flow.dst >> (24 - 8 * i));
  }
  uint32_t sum = 0;
  for (int i = 0; i < 20; i += 2) sum += uint32_t(ip[i] << 8 | ip[i + 1]);
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  ip[10] = uint8_t(~sum >> 8);
  ip[11] = uint8_t(~sum);
  uint8_t* tcp = &f[34];
  tcp[0] = uint8_t(flow.sport >> 8);
  tcp[1] = uint8_t(flow.sport);
  tcp[2] = uint8_t(flow.dport >> 8);
  tcp[3] = uint8_t(flow.dport);
  for (int i = 0; i < 4; i++) tcp[4 + i] = uint8_t(flow.seq >> (24 - 8 * i));
  tcp[12] = 0x50;
  tcp[13] = flags;
  tcp[14] = 0xFF;
  tcp[15] = 0xFF;
  for (size_t i = 0; i < payload; i++) f[54 + i] = printable ? uint8_t('a' + rng() % 26) : uint8_t(rng());
  flow.seq += uint32_t(payload) + ((flags & 0x02) ? 1 : 0) + ((flags & 0x01) ? 1 : 0);
  return f;
}

std::vector<uint8_t> udp_frame(uint32_t src, uint32_t dst, uint16_t sport, uint16_t dport, size_t frame_bytes,
                               std::mt19937_64& rng) {
  size_t payload = frame_bytes - 42;
  std::vector<uint8_t> f(frame_bytes, 0);
  f[0] = 0x02;
  f[11] = 0x02;
  f[12] = 0x08;
  uint8_t* ip = &f[14];
  ip[0] = 0x45;
  uint16_t total = uint16_t(28 + payload);
  ip[2] = uint8_t(total >> 8);
  ip[3] = uint8_t(total);
  ip[8] = 64;
  ip[9] = 17;
  for (int i = 0; i < 4; i++) {
    ip[12 + i] = uint8_t(src >> (24 - 8 * i));
    ip[16 + i] = uint8_t(dst >> (24 - 8 * i));
  }
  uint8_t* udp = &f[34];
  udp[0] = uint8_t(sport >> 8);
  udp[1] = uint8_t(sport);
  udp[2] = uint8_t(dport >> 8);
  udp[3] = uint8_t(dport);
  udp[4] = uint8_t((payload + 8) >> 8);
  udp[5] = uint8_t(payload + 8);
  for (size_t i = 0; i < payload; i++) f[42 + i] = uint8_t(rng());
  return f;
}

// common start: reset, bring-up, tables
struct Setup {
  mwc::Image image;
  bool ok = false;
};

Setup start(Bench& bench, const mw::RuleSet& rules, const std::string& h3_path, const mwc::Options& options,
            uint64_t init_timeout = 400000, bool table_bus = false) {
  Setup setup;
  mw_ref::H3Table h3 = mw_ref::read_h3_table(h3_path);
  setup.image = mwc::compile(rules, h3, options);
  for (const std::string& line : setup.image.refused) printf("compiler refused %s\n", line.c_str());
  bench.reset(16);
  bench.run(4);
  uint32_t id = bench.read(tb::reg::kId);
  if (id != 0x4D570001) {
    char text[64];
    snprintf(text, sizeof text, "ID reads 0x%08x", id);
    bench.failures.add(text);
  }
  tb::DramLayout layout;
  if (!bench.bring_up(layout, init_timeout)) return setup;
  int bank = (bench.read(tb::reg::kStatus) >> 2) & 1;
  uint64_t before = bench.cycle();
  if (table_bus) tb::load_tables(bench, setup.image.writes, bank);
  else bench.program(setup.image.writes, bank);
  printf("%s %zu table entries in %lu cycles\n", table_bus ? "loaded on the table bus" : "programmed",
         setup.image.writes.size(), (unsigned long)(bench.cycle() - before));
  setup.ok = true;
  return setup;
}

// Runs until the MAC is idle and every expected frame has left, serving the alert ring. Gaps
// left by frames that are never sent again (MAC errors, reordered pcaps) keep segments held,
// so with release the hold timeout is then cut to one short tick on both sides, and the held
// segments leave by their group's fail mode.
bool drain(Bench& bench, Scoreboard& board, uint64_t cycles, bool serve = true, bool release = true) {
  auto wait = [&]() {
    uint64_t start = bench.cycle();
    while (bench.cycle() - start < cycles) {
      bench.run(64);
      if (serve && bench.top()->irq) bench.service_alerts();
      if (bench.mac.idle() && bench.egress.frames.size() >= board.passes()) break;
    }
  };
  wait();
  // A drain that found no free entry must start at a later good END of its flow. Segments the
  // design still holds after the wait, beyond those the model holds, had no such END or were
  // never reached again, and the runs so far show only the second. They fail the test and then
  // leave by the timeout like the others.
  bool design_holds = false;
  if (board.watching_holds()) {
    uint64_t held = bench.counter(55) - bench.counter(57);
    design_holds = held > 0;
    printf("held when traffic ended: %zu segments in the model, %lu in the design\n", board.model().held(),
           (unsigned long)held);
    if (held > board.model().held())
      bench.failures.add(std::to_string(held) + " segments are still held in the design once traffic has ended, " +
                         std::to_string(board.model().held()) + " in the model, so a drain was never started");
  }
  if (release && (board.model().held() || design_holds)) {
    printf("%zu segments held at the end by the model%s, released by a hold timeout of one tick\n",
           board.model().held(), design_holds ? " and some by the design" : "");
    bench.write(0x0018, 1);
    bench.write(tb::reg::kTickDiv, 64);
    board.model().config().hold_timeout = 1;
    board.advance(uint64_t(1) << 40);
    wait();
  }
  bench.run(3000);
  if (serve) bench.service_alerts();
  board.check_egress();
  if (getenv("MW_TRACE_ORDER")) {
    uint64_t held = 0, reinjected = 0;
    for (uint64_t id = 0; id < board.sent(); id++) {
      held += board.held_at_send(id);
      reinjected += board.outcome(id).reinjected;
    }
    printf("model: %lu frames held on arrival, %lu decided at their re-injection\n", (unsigned long)held,
           (unsigned long)reinjected);
    for (uint64_t id = 0; id < board.sent(); id++)
      if (board.held_at_send(id) || (board.outcome(id).reason == mw::Reason::kFail && !board.mac_error(id)) ||
          board.outcome(id).discontinuity)
        printf("  trace %s%s%sdecision %s\n", board.outcome(id).discontinuity ? "discontinuity " : "",
               board.held_at_send(id) ? "held " : "",
               board.outcome(id).reinjected ? "re-injected " : "", board.describe_frame(id).c_str());
  }
  return bench.mac.idle();
}

// counter names for the failure report
const char* kCounterNames[64] = {
    "PRS_FRAME", "PRS_MAC_ERR", "PRS_TRUNC", "PRS_OVERSIZE", "PRS_RUNT", "PRS_PARSE_ERR", "PRS_HDR_LONG",
    "PRS_NONFLOW", "HCL_HDR_OVF", "HCL_HO_MATCH", "FLW_HIT", "FLW_MISS", "FLW_NEW", "FLW_TABLE_FULL",
    "FLW_EVICT", "FLW_PARK", "FLW_DRAM_ERR", "FLW_STASH", "TRO_INORDER", "TRO_RETRANS", "TRO_ANOMALY",
    "TRO_OOO", "TRO_FAIL_OPEN", "TRO_FAIL_CLOSED", "TRO_RST", "TRO_DROP_SEQ", "PBF_RSV_WAIT", "PBF_REINJ",
    "ANC_CANDIDATE", "ANC_STALL", "VER_MATCH", "VER_FALSE", "VER_CHAIN_OVF", "VER_CUT", "RUL_EVENT",
    "RUL_CHECK", "RUL_MATCH", "RUL_SET_OVF", "VDT_PASS", "VDT_DROP_RULE", "VDT_DROP_BLOCKED",
    "VDT_DROP_FRAME", "VDT_DROP_PARSE", "VDT_DROP_FAIL", "VDT_ALERT", "VDT_MIRROR", "HIF_ALERT",
    "HIF_ALERT_DROP", "HIF_MIRROR", "HIF_MIRROR_DROP", "MEM_READ", "MEM_WRITE", "MEM_READ_ERR",
    "MEM_WRITE_ERR", "VDT_DROP_TCP"};

int finish(Bench& bench, const std::string& name) {
  tb::check_verdict_sum(bench);
  bench.failures.print();
  if (bench.failures.any() && !bench.timed_out) {
    // state at the end, for the failure report
    try {
      printf("  at cycle %lu: MAC %zu frames queued, %lu sent, %lu tready stall cycles; %zu frames on m_axis\n",
             (unsigned long)bench.cycle(), bench.mac.queue.size(), (unsigned long)bench.mac.frames_sent,
             (unsigned long)bench.mac.stall_cycles, bench.egress.frames.size());
      if (!bench.mac.queue.empty())
        printf("  frame %lu (%zu bytes) waits at the MAC, s_axis_tready %d\n", (unsigned long)bench.mac.queue.front().id,
               bench.mac.queue.front().bytes.size(), int(bench.top()->s_axis_tready));
      std::array<uint64_t, 64> values = bench.counters();
      std::string line = "  counters:";
      for (int i = 0; i < 55; i++)
        if (values[size_t(i)] && kCounterNames[i]) line += " " + std::string(kCounterNames[i]) + "=" + std::to_string(values[size_t(i)]);
      printf("%s\n", line.c_str());
    } catch (const std::exception&) {
    }
  }
  if (bench.failures.any()) {
    printf("FAIL test-top-%s (%zu findings)\n", name.c_str(), bench.failures.lines.size());
    return 1;
  }
  printf("PASS test-top-%s\n", name.c_str());
  return 0;
}

// generator pcap against the model: a few TCP and UDP flows (smoke) or the directed corner cases
int test_pcap(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = mw::read_rules(args.rules);
  mwc::Options options;
  if (args.ring_full) bench.ring.size_log2 = 4;
  Setup setup = start(bench, rules, args.h3, options);
  if (!setup.ok) return finish(bench, args.test);
  mw::Config config = spec_config();
  config.fail_closed_groups = uint16_t(args.fail_closed);
  config.parse_error_drop = args.parse_drop;
  Scoreboard board(bench, config);
  board.model().load_rules(setup.image.rules);
  bench.write(tb::reg::kFailMode, args.fail_closed);
  bench.write(tb::reg::kParseAction, args.parse_drop ? 1 : 0);
  bench.mac.mode = tb::Mac::Mode::kRandomIdle;
  bench.mac.idle_probability = 0.2;
  bench.egress.ready_probability = args.ready;

  mw::Config tail = config;
  tail.tail_anchors = true;
  board.add_variant("anchors in the tail found", tail, setup.image.rules);

  std::vector<mw::PcapRecord> records = mw::read_pcap(args.pcap);
  board.watch_holds();
  std::vector<bool> errors;
  for (size_t i = 0; i < records.size(); i++)
    errors.push_back(args.mac_errors > 0 && double(bench.rng() % 10000) < args.mac_errors * 10000);

  // one frame at a time, the counters compared after each
  if (args.diagnose) {
    std::array<uint64_t, 64> hardware_before = bench.counters(), model_before{};
    int reported = 0;
    try {
      for (size_t i = 0; i < records.size() && reported < 8; i++) {
        uint64_t id = board.send(records[i].frame, errors[i]);
        while (!bench.mac.idle()) bench.run(16);
        bench.run(1500);
        std::array<uint64_t, 64> hardware = bench.counters(), model = board.model().counters();
        std::string line;
        for (int c = 0; c < 64; c++) {
          if (!mw::counter_modelled(c)) continue;
          uint64_t hw = hardware[size_t(c)] - hardware_before[size_t(c)], md = model[size_t(c)] - model_before[size_t(c)];
          if (hw != md) line += std::string(" ") + mw::counter_name(c) + " +" + std::to_string(hw) + " (model +" + std::to_string(md) + ")";
        }
        if (!line.empty()) {
          bench.failures.add("diverges at " + board.describe_frame(id) + ":" + line);
          reported++;
        }
        hardware_before = hardware;
        model_before = model;
      }
    } catch (const std::exception& e) {
      bench.failures.add(std::string("stopped: ") + e.what());
    }
    return finish(bench, args.test);
  }

  for (size_t i = 0; i < records.size(); i++) board.send(records[i].frame, errors[i]);
  printf("sent %zu frames, %lu expected to pass\n", records.size(), (unsigned long)board.passes());
  std::array<uint64_t, 64> values{};
  try {
    drain(bench, board, 400000, !args.ring_full);
    board.check_missing();
    values = bench.counters();
    board.check_counters(values);
    size_t expected_alerts = board.alert_count();
    if (args.ring_full) {
      // nothing consumed: the first 16 records are written, the rest dropped and counted
      size_t kept = std::min<size_t>(expected_alerts, 16);
      uint32_t produced = bench.read(tb::reg::kAlertProd) & 0xFFFF;
      if (produced != kept || values[46] != kept || values[47] != expected_alerts - kept)
        bench.failures.add("full ring: " + std::to_string(expected_alerts) + " records made, expected " +
                           std::to_string(kept) + " written, read ALERT_PROD " + std::to_string(produced) +
                           ", HIF_ALERT " + std::to_string(values[46]) + ", HIF_ALERT_DROP " + std::to_string(values[47]));
      if (expected_alerts <= 16) bench.failures.add("full ring: the traffic made too few alerts to fill the ring");
    } else {
      board.check_alerts();
      if (values[46] != bench.ring.records.size() || values[47] != 0)
        bench.failures.add("HIF_ALERT " + std::to_string(values[46]) + " and HIF_ALERT_DROP " + std::to_string(values[47]) +
                           " against " + std::to_string(bench.ring.records.size()) + " records on the ring");
      if (expected_alerts && !bench.ring.interrupts) bench.failures.add("alert records were written but no interrupt was raised");
    }
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  printf("RESULT %s_frames %lu frames\n", args.test.c_str(), (unsigned long)board.sent());
  printf("RESULT %s_passed %zu frames\n", args.test.c_str(), bench.egress.frames.size());
  printf("RESULT %s_alerts %zu records\n", args.test.c_str(), bench.ring.records.size());
  printf("RESULT %s_interrupts %lu interrupts\n", args.test.c_str(), (unsigned long)bench.ring.interrupts);
  printf("RESULT %s_matches %lu events\n", args.test.c_str(), (unsigned long)values[30]);
  printf("RESULT %s_late_holds %lu segments\n", args.test.c_str(), (unsigned long)board.late_holds());
  return finish(bench, args.test);
}

// warm flows, then frames at line rate; any tready low is a miss of the target
struct RateResult {
  double mpps = 0;
  uint64_t stalls = 0;
  uint64_t max_latency = 0;
  double mean_latency = 0;
  uint64_t frames = 0;
};

RateResult rate_run(Bench& bench, Scoreboard& board, std::vector<TcpFlow>& flows, size_t low, size_t high,
                    int count) {
  RateResult result;
  bench.mac.mode = tb::Mac::Mode::kLineRate;
  bench.mac.stall_cycles = 0;
  bench.mac.frames_sent = 0;
  size_t egress_from = bench.egress.frames.size();
  size_t matched_from = board.matched_.size();
  uint64_t first_id = board.sent();
  for (int i = 0; i < count; i++) {
    TcpFlow& flow = flows[size_t(i) % flows.size()];
    size_t bytes = low + size_t(i) % (high - low + 1);
    board.send(tcp_frame(flow, bytes, bench.rng), false);
  }
  uint64_t start = bench.cycle();
  drain(bench, board, 50ull * uint64_t(count) + 20000);
  (void)start;
  (void)egress_from;
  result.frames = bench.mac.frames_sent;
  uint64_t span = bench.mac.last_beat_cycle - bench.mac.first_beat_cycle + 1;
  result.mpps = double(result.frames) / (double(span) * 2.5e-9) / 1e6;
  result.stalls = bench.mac.stall_cycles;
  uint64_t total = 0, n = 0;
  for (size_t i = matched_from; i < board.matched_.size(); i++) {
    uint64_t id = board.matched_[i].first;
    if (id < first_id) continue;
    const tb::EgressFrame& f = bench.egress.frames[board.matched_[i].second];
    uint64_t latency = f.first_cycle - bench.mac.end_cycle[id];
    result.max_latency = std::max(result.max_latency, latency);
    total += latency;
    n++;
  }
  result.mean_latency = n ? double(total) / double(n) : 0;
  return result;
}

std::vector<TcpFlow> make_flows(int count, std::mt19937_64& rng) {
  std::vector<TcpFlow> flows;
  for (int i = 0; i < count; i++) {
    TcpFlow f;
    f.src = 0x0A000000u | uint32_t(i + 1);
    f.dst = 0x0A800000u | uint32_t(i + 1);
    f.sport = uint16_t(20000 + i);
    f.dport = 80;
    f.seq = uint32_t(rng());
    flows.push_back(f);
  }
  return flows;
}

// warm every flow with a SYN and one data segment, then let the misses settle
void warm(Bench& bench, Scoreboard& board, std::vector<TcpFlow>& flows) {
  bench.mac.mode = tb::Mac::Mode::kBurst;
  for (TcpFlow& f : flows) board.send(tcp_frame(f, 60, bench.rng, 0x02), false);
  for (TcpFlow& f : flows) board.send(tcp_frame(f, 100, bench.rng), false);
  drain(bench, board, 200000);
}

mw::RuleSet no_rules() { return mw::RuleSet(); }

// rule set of a figure, for its RESULT line
std::string rule_set_name(const Args& args, const mwc::Image& image) {
  if (args.rules.empty()) return "no rules";
  return args.rules.substr(args.rules.find_last_of('/') + 1) + ", " + std::to_string(image.rules.contents.size()) +
         " strings, " + std::to_string(image.rules.rules.size()) + " rules";
}

// the model with the contents that the compiler made shared
mw::Config rate_config(const mwc::Image& image) {
  mw::Config config = spec_config();
  config.shared_contents.insert(image.shared.begin(), image.shared.end());
  return config;
}

// rule work during the measured runs
void print_rule_work(const std::array<uint64_t, 64>& before, const std::array<uint64_t, 64>& after) {
  auto rise = [&](int index) { return (unsigned long)(after[size_t(index)] - before[size_t(index)]); };
  printf("during the runs: ANC_CANDIDATE %lu, VER_MATCH %lu, VER_FALSE %lu, RUL_EVENT %lu, RUL_CHECK %lu, "
         "RUL_MATCH %lu, HIF_ALERT %lu\n",
         rise(28), rise(30), rise(31), rise(34), rise(35), rise(36), rise(46));
}

int test_linerate(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mwc::Options options;
  Setup setup = start(bench, args.rules.empty() ? no_rules() : mw::read_rules(args.rules), args.h3, options, 400000,
                      args.table_bus);
  if (!setup.ok) return finish(bench, "linerate");
  Scoreboard board(bench, rate_config(setup.image));
  board.model().load_rules(setup.image.rules);
  const std::string set = rule_set_name(args, setup.image);
  std::vector<TcpFlow> flows = make_flows(64, bench.rng);
  try {
    warm(bench, board, flows);
    uint64_t hits_before = bench.counter(10);
    std::array<uint64_t, 64> work_before = bench.counters();
    int small = args.frames ? args.frames : 3000;
    RateResult wire64 = rate_run(bench, board, flows, 60, 60, small);
    RateResult a = rate_run(bench, board, flows, 60, 69, small);
    RateResult b = rate_run(bench, board, flows, 1514, 1514, small / 10);
    RateResult c = rate_run(bench, board, flows, 8996, 8996, 40);
    uint64_t hits = bench.counter(10) - hits_before;
    print_rule_work(work_before, bench.counters());
    printf("64 byte frames: %lu frames, %.1f Mpps offered at line rate, %lu tready stall cycles\n",
           (unsigned long)wire64.frames, wire64.mpps, (unsigned long)wire64.stalls);
    printf("RESULT linerate_64 %.1f Mpps (%s)\n", wire64.stalls ? 0.0 : wire64.mpps, set.c_str());
    printf("RESULT linerate_64_stalls %lu cycles (%s)\n", (unsigned long)wire64.stalls, set.c_str());
    if (wire64.stalls) bench.failures.add("s_axis_tready low during 64 byte frames at line rate (" +
                                          std::to_string(wire64.stalls) + " cycles)");
    printf("64-73 byte frames: %lu frames, %.1f Mpps offered at line rate, %lu tready stall cycles\n",
           (unsigned long)a.frames, a.mpps, (unsigned long)a.stalls);
    printf("1518 byte frames: %lu frames, %.2f Mpps, %lu tready stall cycles\n", (unsigned long)b.frames, b.mpps,
           (unsigned long)b.stalls);
    printf("9000 byte frames: %lu frames, %.3f Mpps, %lu tready stall cycles\n", (unsigned long)c.frames, c.mpps,
           (unsigned long)c.stalls);
    printf("FLW_HIT during the runs: %lu of %lu frames\n", (unsigned long)hits,
           (unsigned long)(wire64.frames + a.frames + b.frames + c.frames));
    printf("RESULT linerate_9000 %.3f Mpps (%s)\n", c.stalls ? 0.0 : c.mpps, set.c_str());
    printf("RESULT linerate_9000_stalls %lu cycles (%s)\n", (unsigned long)c.stalls, set.c_str());
    if (c.stalls) bench.failures.add("s_axis_tready low during 9000 byte frames at line rate (" +
                                     std::to_string(c.stalls) + " cycles)");
    printf("RESULT linerate_64_73 %.1f Mpps (%s)\n", a.stalls ? 0.0 : a.mpps, set.c_str());
    printf("RESULT linerate_64_73_stalls %lu cycles (%s)\n", (unsigned long)a.stalls, set.c_str());
    printf("RESULT linerate_1518 %.2f Mpps (%s)\n", b.stalls ? 0.0 : b.mpps, set.c_str());
    printf("RESULT linerate_1518_stalls %lu cycles (%s)\n", (unsigned long)b.stalls, set.c_str());
    if (a.stalls) bench.failures.add("s_axis_tready low during 64-73 byte frames at line rate (" +
                                     std::to_string(a.stalls) + " cycles)");
    if (b.stalls) bench.failures.add("s_axis_tready low during 1518 byte frames at line rate (" +
                                     std::to_string(b.stalls) + " cycles)");
    board.check_missing();
    board.check_counters(bench.counters());
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
    printf("RESULT linerate_64_73 0 Mpps (%s)\n", set.c_str());
  }
  return finish(bench, "linerate");
}

int test_latency(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mwc::Options options;
  Setup setup = start(bench, args.rules.empty() ? no_rules() : mw::read_rules(args.rules), args.h3, options, 400000,
                      args.table_bus);
  if (!setup.ok) return finish(bench, "latency");
  Scoreboard board(bench, rate_config(setup.image));
  board.model().load_rules(setup.image.rules);
  const std::string set = rule_set_name(args, setup.image);
  std::vector<TcpFlow> flows = make_flows(16, bench.rng);
  bench.egress.ready_probability = 1.0;
  try {
    warm(bench, board, flows);
    std::array<uint64_t, 64> work_before = bench.counters();
    RateResult a = rate_run(bench, board, flows, 60, 69, args.frames ? args.frames : 1000);
    RateResult b = rate_run(bench, board, flows, 200, 1514, 200);
    print_rule_work(work_before, bench.counters());
    uint64_t worst = std::max(a.max_latency, b.max_latency);
    printf("small frames: max %lu, mean %.1f cycles; 200-1514 byte frames: max %lu, mean %.1f cycles\n",
           (unsigned long)a.max_latency, a.mean_latency, (unsigned long)b.max_latency, b.mean_latency);
    printf("RESULT latency_max %lu cycles (%s)\n", (unsigned long)worst, set.c_str());
    if (worst > 256) bench.failures.add("verdict latency " + std::to_string(worst) + " cycles, over 256");
    board.check_missing();
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
    printf("RESULT latency_max none cycles (%s)\n", set.c_str());
  }
  return finish(bench, "latency");
}

// reset in mid-traffic, then every port in the first cycle after reset
int test_reset(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = args.rules.empty() ? no_rules() : mw::read_rules(args.rules);
  mwc::Options options;
  Setup setup = start(bench, rules, args.h3, options);
  if (!setup.ok) return finish(bench, "reset");
  try {
    {
      Scoreboard board(bench, spec_config());
      board.model().load_rules(setup.image.rules);
      std::vector<TcpFlow> flows = make_flows(32, bench.rng);
      bench.mac.mode = tb::Mac::Mode::kLineRate;
      for (int i = 0; i < 600; i++) board.send(tcp_frame(flows[size_t(i) % flows.size()], 60 + size_t(i % 700), bench.rng));
      bench.run(1500);
      // frames that left before the reset must each be expected, once
      bench.reset(20);
      board.check_egress();
      bench.egress.frames.clear();
    }

    // first cycle after reset: valid on s_axis, an AXI4-Lite read and write, ready on the masters
    Vmw_top* t = bench.top();
    t->s_axis_tvalid = 1;
    t->s_axis_tlast = 1;
    t->s_axis_tkeep = ~uint64_t(0);
    for (int i = 0; i < 16; i++) t->s_axis_tdata[i] = 0xA5A5A5A5u;
    t->s_axil_araddr = tb::reg::kId;
    t->s_axil_arvalid = 1;
    t->s_axil_rready = 1;
    t->s_axil_awaddr = tb::reg::kIrqCount;
    t->s_axil_awvalid = 1;
    t->s_axil_wdata = 3;
    t->s_axil_wstrb = 0xF;
    t->s_axil_wvalid = 1;
    t->s_axil_bready = 1;
    t->m_axis_tready = 1;
    t->m_axi_dram_arready = 1;
    t->m_axi_dram_awready = 1;
    t->m_axi_dram_wready = 1;
    t->m_axi_host_awready = 1;
    t->m_axi_host_wready = 1;
    bool read_done = false, write_done = false;
    uint32_t id = 0;
    for (int i = 0; i < 200 && !(read_done && write_done); i++) {
      t->clk = 0;
      t->eval();
      bool ar = t->s_axil_arvalid && t->s_axil_arready;
      bool aw = t->s_axil_awvalid && t->s_axil_awready;
      bool w = t->s_axil_wvalid && t->s_axil_wready;
      if (t->s_axis_tready) bench.failures.add("s_axis_tready high after reset before FLOW_START, cycle " + std::to_string(i));
      if (t->m_axi_dram_arvalid || t->m_axi_dram_awvalid || t->m_axi_host_awvalid || t->m_axis_tvalid)
        bench.failures.add("a master port is active after reset before FLOW_START, cycle " + std::to_string(i));
      if (t->s_axil_rvalid && !t->s_axil_arvalid) {
        read_done = true;
        id = t->s_axil_rdata;
      }
      if (t->s_axil_bvalid && !t->s_axil_awvalid && !t->s_axil_wvalid) {
        write_done = true;
        if (t->s_axil_bresp) bench.failures.add("write in the first cycle after reset got an error response");
      }
      t->clk = 1;
      t->eval();
      if (ar) t->s_axil_arvalid = 0;
      if (aw) t->s_axil_awvalid = 0;
      if (w) t->s_axil_wvalid = 0;
      if (read_done) t->s_axil_rready = 0;
      if (write_done) t->s_axil_bready = 0;
    }
    t->s_axil_rready = 0;
    t->s_axil_bready = 0;
    if (!read_done) bench.failures.add("AXI4-Lite read issued in the first cycle after reset got no response");
    else if (id != 0x4D570001) bench.failures.add("ID read in the first cycle after reset returned " + std::to_string(id));
    if (!write_done) bench.failures.add("AXI4-Lite write issued in the first cycle after reset got no response");
    else if (bench.read(tb::reg::kIrqCount) != 3) bench.failures.add("IRQ_COUNT written in the first cycle after reset reads back wrong");

    // the frame offered in the first cycle stays offered until it is taken, and counts
    Scoreboard board(bench, spec_config());
    board.model().load_rules(setup.image.rules);
    board.send(std::vector<uint8_t>(64, 0xA5), false);

    // bring-up again: tables are rewritten, flows from before are not found again
    tb::DramLayout layout;
    if (!bench.bring_up(layout, 400000)) return finish(bench, "reset");
    int bank = (bench.read(tb::reg::kStatus) >> 2) & 1;
    bench.program(setup.image.writes, bank);
    std::vector<TcpFlow> flows = make_flows(32, bench.rng);
    for (int i = 0; i < 300; i++) board.send(tcp_frame(flows[size_t(i) % flows.size()], 60 + size_t(i % 500), bench.rng));
    drain(bench, board, 400000);
    board.check_missing();
    std::array<uint64_t, 64> values = bench.counters();
    board.check_counters(values);
    printf("RESULT reset_frames_after %lu frames\n", (unsigned long)values[0]);
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "reset");
}

// more flows than cache slots: contexts leave for DRAM and come back between two segments, and
// the tail and the matched set must survive the trip
int test_evict(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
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
  mw::HeaderRule any;
  any.id = 0;
  rules.headers[0] = any;
  mw::Rule both, crossing;
  both.id = 1;
  both.action = mw::kVerdictPass | mw::kActionAlert;
  both.contents = {mw::ContentRef{1}, mw::ContentRef{2}};
  crossing.id = 2;
  crossing.action = mw::kVerdictPass | mw::kActionAlert;
  crossing.contents = {mw::ContentRef{3}};
  rules.rules[1] = both;
  rules.rules[2] = crossing;

  bench.ring.irq_count = 8;
  mwc::Options options;
  tb::DramLayout layout;
  layout.buckets_log2 = 9;
  mw_ref::H3Table h3 = mw_ref::read_h3_table(args.h3);
  mwc::Image image = mwc::compile(rules, h3, options);
  for (const std::string& line : image.refused) bench.failures.add("compiler refused " + line);
  mw::Config config = spec_config();
  config.fail_closed_groups = uint16_t(args.fail_closed);
  Scoreboard board(bench, config);
  board.model().load_rules(image.rules);
  int flows_count = args.frames ? args.frames : 16;  // cache sets
  try {
    bench.reset(16);
    bench.run(4);
    if (!bench.bring_up(layout, 400000)) return finish(bench, "evict");
    bench.program(image.writes, (bench.read(tb::reg::kStatus) >> 2) & 1);
    bench.write(tb::reg::kFailMode, args.fail_closed);
    // seven flows in each of a few cache sets of four ways, found with the reference hash
    std::vector<TcpFlow> flows;
    std::map<uint32_t, int> per_set;
    std::vector<uint32_t> targets;
    for (int i = 0; i < flows_count; i++) targets.push_back(uint32_t(bench.rng() % 2048));
    std::set<std::pair<uint32_t, uint32_t>> used;
    while (flows.size() < size_t(7 * flows_count)) {
      TcpFlow f;
      f.src = 0xC0A80000u | uint32_t(bench.rng() & 0xFFFF);
      f.dst = 0x0A000000u | uint32_t(bench.rng() & 0xFFFFFF);
      f.sport = uint16_t(1024 + bench.rng() % 60000);
      f.dport = 443;
      f.seq = uint32_t(bench.rng());
      mw_ref::FlowKey key;
      key.proto = 6;
      key.sport = f.sport;
      key.dport = f.dport;
      key.src = mw_ref::ipv4_mapped(uint8_t(f.src >> 24), uint8_t(f.src >> 16), uint8_t(f.src >> 8), uint8_t(f.src));
      key.dst = mw_ref::ipv4_mapped(uint8_t(f.dst >> 24), uint8_t(f.dst >> 16), uint8_t(f.dst >> 8), uint8_t(f.dst));
      uint32_t set = mw_ref::cache_set(mw_ref::flow_hash1(key));
      if (std::find(targets.begin(), targets.end(), set) == targets.end() || per_set[set] >= 7) continue;
      if (!used.insert({f.src ^ (uint32_t(f.sport) << 16), f.dst}).second) continue;
      per_set[set]++;
      flows.push_back(f);
    }
    // the anchor "cros" ends one byte after the boundary, so the string is found from the tail
    std::string first = "....needle-one-q7.............................cro";
    std::string second = "ssing+the+boundary....second-part-z4..";
    auto segment = [&](TcpFlow& f, const std::string& text) {
      std::vector<uint8_t> frame = tcp_frame(f, 54 + text.size(), bench.rng);
      std::copy(text.begin(), text.end(), frame.begin() + 54);
      return frame;
    };
    bench.mac.mode = tb::Mac::Mode::kBurst;
    for (TcpFlow& f : flows) board.send(tcp_frame(f, 60, bench.rng, 0x02));
    for (TcpFlow& f : flows) board.send(segment(f, first));
    for (TcpFlow& f : flows) board.send(segment(f, second));
    for (TcpFlow& f : flows) board.send(segment(f, "third.segment.needle-one-q7.again"));
    std::array<uint64_t, 64> values{};
    if (args.dram_errors > 0) {
      // error responses make outcomes the model cannot know: only the invariants are checked
      bench.dram.error_probability = args.dram_errors;
      uint64_t start = bench.cycle();
      while (!bench.mac.idle() && bench.cycle() - start < 2000000) {
        bench.run(64);
        if (bench.top()->irq) bench.service_alerts();
      }
      // segments behind frames lost to DRAM errors stay held, so they leave by a short timeout
      bench.dram.error_probability = 0;
      bench.write(0x0018, 1);
      bench.write(tb::reg::kTickDiv, 64);
      bench.run(20000);
      board.check_unique_egress();
      values = bench.counters();
      uint64_t verdicts = values[38] + values[39] + values[40] + values[41] + values[42] + values[43] + values[54];
      if (values[0] != board.sent() || verdicts != values[0])
        bench.failures.add("with DRAM errors: " + std::to_string(board.sent()) + " frames sent, PRS_FRAME " +
                           std::to_string(values[0]) + ", verdict counters sum to " + std::to_string(verdicts));
      if (values[38] != bench.egress.frames.size())
        bench.failures.add("VDT_PASS " + std::to_string(values[38]) + " but " + std::to_string(bench.egress.frames.size()) +
                           " frames on m_axis");
      if (values[52] + values[53] == 0) bench.failures.add("no DRAM error response was counted");
      printf("DRAM errors: MEM_READ_ERR %lu, MEM_WRITE_ERR %lu, FLW_DRAM_ERR %lu, VDT_DROP_FAIL %lu, VDT_PASS %lu\n",
             (unsigned long)values[52], (unsigned long)values[53], (unsigned long)values[16], (unsigned long)values[43],
             (unsigned long)values[38]);
      return finish(bench, "dramerr");
    }
    drain(bench, board, 2000000);
    board.check_missing();
    board.check_alerts();
    values = bench.counters();
    board.check_counters(values);
    printf("FLW_HIT %lu, FLW_MISS %lu, FLW_EVICT %lu, FLW_PARK %lu, MEM_READ %lu, MEM_WRITE %lu, interrupts %lu\n",
           (unsigned long)values[10], (unsigned long)values[11], (unsigned long)values[14], (unsigned long)values[15],
           (unsigned long)values[50], (unsigned long)values[51], (unsigned long)bench.ring.interrupts);
    printf("RESULT evict_evictions %lu contexts\n", (unsigned long)values[14]);
    printf("RESULT evict_cycles %lu cycles\n", (unsigned long)bench.cycle());
    if (values[14] == 0) bench.failures.add("no eviction happened, so the test did not test it");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "evict");
}

// random payload against every string loaded, false candidates per beat of scanned payload
int test_false(const Args& args) {
  Bench bench(args.seed, args.watchdog, args.seconds);
  mw::RuleSet rules = mw::read_rules(args.rules);
  // No header rule: the strides are written to reject every packet, so that no
  // frame depends on the power-up contents of the header tables
  rules.headers.clear();
  mwc::Options options;
  options.verifier = false;
  options.rule_tables = false;
  Setup setup = start(bench, rules, args.h3, options);
  if (!setup.ok) return finish(bench, "false");
  printf("anchors per class: %zu %zu %zu (%zu strings)\n", setup.image.anchors[0], setup.image.anchors[1],
         setup.image.anchors[2], setup.image.rules.contents.size());
  try {
    bench.mac.mode = tb::Mac::Mode::kLineRate;
    uint64_t before_false = bench.counter(31), before_cand = bench.counter(28);
    uint64_t payload = 0;
    int frames = args.frames ? args.frames : 400;
    mw_ref::H3Table h3 = mw_ref::read_h3_table(args.h3);
    mw_ref::BloomImage bloom;
    for (const auto& [id, c] : setup.image.rules.contents)
      mw_ref::add_anchor(bloom, h3, mwc::class_index(c.anchor_class), c.bytes);
    uint64_t reference_hits = 0;
    for (int i = 0; i < frames; i++) {
      std::vector<uint8_t> f = udp_frame(0x0A000001u + uint32_t(i % 8), 0x0A800001u, 5000, 53, 1514, bench.rng);
      payload += 1514 - 42;
      for (size_t end = 42; end < f.size(); end++)
        for (int c = 0; c < 3; c++) {
          size_t length = size_t(mw_ref::kWindowBytes[size_t(c)]);
          if (end + 1 >= 42 + length && mw_ref::bloom_lookup(bloom, h3, c, &f[end + 1 - length])) reference_hits++;
        }
      bench.mac.push(tb::IngressFrame{f, false, uint64_t(i)});
    }
    uint64_t start = bench.cycle();
    while (!bench.mac.idle() && bench.cycle() - start < 2000000) bench.run(256);
    bench.run(5000);
    uint64_t false_candidates = bench.counter(31) - before_false;
    uint64_t candidates = false_candidates + bench.counter(30) + bench.counter(33);
    printf("candidates %lu (false, match and cut), reference Bloom hits %lu\n", (unsigned long)candidates,
           (unsigned long)reference_hits);
    if (candidates != reference_hits)
      bench.failures.add("candidates " + std::to_string(candidates) + " differ from the reference Bloom hits " +
                         std::to_string(reference_hits));
    uint64_t anchor_beats = bench.counter(28) - before_cand;
    uint64_t forwarded = bench.egress.frames.size();
    double beats = double(payload) / 32.0;
    double rate = double(false_candidates) / beats;
    printf("%d frames, %lu forwarded, %lu payload bytes, %lu false candidates, %lu beats with a hit\n", frames,
           (unsigned long)forwarded, (unsigned long)payload, (unsigned long)false_candidates,
           (unsigned long)anchor_beats);
    printf("RESULT false_candidates %.4f per_cycle\n", rate);
    if (forwarded != uint64_t(frames)) bench.failures.add("not every frame was forwarded");
    if (rate > 0.08) bench.failures.add("false candidates above 0.08 a cycle");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return finish(bench, "false");
}

#include "test_flow.cc"
#include "test_mirror.cc"
#include "test_reset_paths.cc"
#include "test_flw_hazard.cc"
#include "test_held_cases.cc"
#include "test_hazard_cases.cc"
#include "test_verdict_cases.cc"
#include "test_heldcopy_cases.cc"
#include "test_splitswap_cases.cc"

#include "test_heldread_cases.cc"

}  // namespace

int content_test(int argc, char** argv);  // test_content.cc

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  setvbuf(stdout, nullptr, _IOLBF, 0);
  Args args;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    auto value = [&]() { return i + 1 < argc ? std::string(argv[++i]) : std::string(); };
    if (a == "--test") args.test = value();
    else if (a == "--seed") args.seed = std::stoull(value());
    else if (a == "--rules") args.rules = value();
    else if (a == "--pcap") args.pcap = value();
    else if (a == "--h3") args.h3 = value();
    else if (a == "--watchdog") args.watchdog = std::stoull(value());
    else if (a == "--seconds") args.seconds = std::stod(value());
    else if (a == "--mac-errors") args.mac_errors = std::stod(value());
    else if (a == "--ready") args.ready = std::stod(value());
    else if (a == "--frames") args.frames = std::stoi(value());
    else if (a == "--fail-closed") args.fail_closed = uint32_t(std::stoul(value(), nullptr, 0));
    else if (a == "--parse-drop") args.parse_drop = true;
    else if (a == "--diagnose") args.diagnose = true;
    else if (a == "--ring-full") args.ring_full = true;
    else if (a == "--dram-errors") args.dram_errors = std::stod(value());
    else if (a == "--pcap-out") args.pcap_out = value();
    else if (a == "--table-bus") args.table_bus = true;
  }
  try {
    if (int status = content_test(argc, argv); status >= 0) return status;
    if (int result = flow_tests::run(args); result >= 0) return result;
    if (int result = mirror_tests::run(args); result >= 0) return result;
    if (int result = flw_hazard::run(args); result >= 0) return result;
    if (int result = held_cases::run(args); result >= 0) return result;
    if (int result = hazard_cases::run(args); result >= 0) return result;
    if (int result = verdict_cases::run(args); result >= 0) return result;
    if (int result = heldread_cases::run(args); result >= 0) return result;
    if (int result = heldcopy_cases::run(args); result >= 0) return result;
    if (int result = splitswap_cases::run(args); result >= 0) return result;
    if (args.test == "smoke" || args.test == "corner" || args.test == "mix" || args.test == "ring") return test_pcap(args);
    if (args.test == "linerate") return test_linerate(args);
    if (args.test == "latency") return test_latency(args);
    if (args.test == "reset") return test_reset(args);
    if (args.test == "reset-paths") return reset_paths::test_reset_paths(args);
    if (args.test == "false") return test_false(args);
    if (args.test == "evict" || args.test == "dramerr") return test_evict(args);
  } catch (const std::exception& e) {
    printf("FAIL test-top-%s: %s\n", args.test.c_str(), e.what());
    return 1;
  }
  printf("FAIL unknown test %s\n", args.test.c_str());
  return 1;
}
