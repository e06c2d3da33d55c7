// Top-level content tests: pending chains, the content-event tap, shared contents
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>

#include "../model/mw_model.h"
#include "../model/ref/mw_ref_crc.h"
#include "backdoor.h"
#include "bench.h"
#include "compile/mw_compile.h"
#include "tap.h"
#include "reset_check.h"
#include "verdict_sum.h"

namespace {

using tb::Bench;

using namespace tb::link;

struct Options {
  std::string test;
  uint64_t seed = 1;
  std::string rules;
  std::string pcap;
  std::string h3 = "rtl/anc/mw_anc_h3.vh";
  uint64_t watchdog = 4000000;
  double seconds = 100.0;
  int frames = 0;
  uint32_t fail_closed = 0;
  double ready = 1.0;
};

// a model without pending chains, for a design that lacks them
bool no_chains = false;

// the compiler makes a content shared when this many rules name it
constexpr size_t kSharedFrom = 17;

// the model as the specification reads once chains, modifiers and shared groups are built
mw::Config content_config() {
  mw::Config config;
  config.tail_anchors = false;
  config.pending_chains = true;
  config.apply_modifiers = true;
  config.within_from_distance = false;
  config.drop_sequence_scans = true;
  config.blocked_scans = true;
  config.hold_segments = true;
  if (no_chains) config.pending_chains = false;
  return config;
}

mw::FlowKey key_of(const tb::LinkTransfer& start) { return tb::link_key(start); }

// one packet as it crossed the mw_ver to mw_rul link
struct LinkPacket {
  tb::LinkTransfer start;
  int status = -1;
  std::vector<std::pair<uint32_t, uint32_t>> events;  // content, end offset
};

// Frames sent, the model's outcomes, and the checks of the link, egress, alerts and counters
class Checker {
 public:
  Checker(Bench& bench, const mw::Config& config) : bench_(bench), model_(config), config_(config) {
    tb::link_listener = [this](const tb::LinkTransfer& transfer) { take(transfer); };
  }
  ~Checker() { tb::link_listener = nullptr; }

  // content and cycle of every event on the link
  std::vector<std::pair<uint32_t, uint64_t>> event_cycles_;

  mw::Model& model() { return model_; }

  // Moves the flow's next byte forward in the model. The link is checked after the run, so the
  // scan order check takes the new offset from the next frame sent.
  bool jump_stream(const mw::FlowKey& key, uint64_t offset) {
    if (!model_.jump_stream(key, offset)) return false;
    jumps_[key] = {frames_.size(), offset};
    return true;
  }
  uint64_t sent() const { return frames_.size(); }
  uint64_t passes() const { return passes_; }
  uint64_t events_checked() const { return events_checked_; }
  uint64_t packets_checked() const { return packets_checked_; }
  const mw::Outcome& outcome(uint64_t id) const { return outcomes_[id]; }

  // With deferred outcomes the model runs at the end, each frame under the rule version of the
  // epoch stamp that the link shows for it.
  void defer(const std::vector<mw::RuleSet>& versions) {
    deferred_ = true;
    versions_ = versions;
    model_.use_version(versions_.at(0), 0);
  }
  bool deferred() const { return deferred_; }

  uint64_t send(const std::vector<uint8_t>& frame, bool mac_error = false) {
    uint64_t id = frames_.size();
    frames_.push_back(frame);
    errors_.push_back(mac_error);
    mw::Parsed parsed = mw::parse_frame(frame.data(), frame.size(), config_);
    parsed_.push_back(parsed);
    if (parsed.status == mw::ParseStatus::kOk) per_flow_[parsed.key].push_back(id);
    if (!deferred_) evaluate(id);
    bench_.mac.push(tb::IngressFrame{frame, mac_error, id});
    return id;
  }

  // link packets to frames, deferred outcomes, then every link check
  void check_link() {
    std::vector<int64_t> ids;
    std::map<uint64_t, uint32_t> stamps;
    for (const LinkPacket& packet : link_packets_) {
      int64_t id = -1;
      if (packet.start.field(kStFlowPkt, 1)) {
        mw::FlowKey key = key_of(packet.start);
        id = frame_of(packet, key);
        if (id < 0) fail("START of flow " + key.text() + " on the link matches no frame sent");
        else if (!packet.start.field(kStReinj, 1)) stamps[uint64_t(id)] = uint32_t(packet.start.field(kStEpoch, 8));
        else if (stamps.count(uint64_t(id)) && stamps[uint64_t(id)] != packet.start.field(kStEpoch, 8)) held_across_++;
      } else if (!packet.events.empty()) {
        fail("content events on a packet that is not a flow");
      }
      ids.push_back(id);
    }
    if (deferred_) {
      // A held frame is stamped again at its re-injection, so the model decides it under the
      // stamp of its re-injected START, taken in link order per flow and sequence number.
      std::map<std::pair<mw::FlowKey, uint32_t>, std::deque<uint32_t>> reinjected;
      for (const LinkPacket& packet : link_packets_)
        if (packet.start.field(kStFlowPkt, 1) && packet.start.field(kStReinj, 1) &&
            packet.start.field(kStTroAct, 3) != uint64_t(kTroHold))
          reinjected[{key_of(packet.start), uint32_t(packet.start.field(kStTcpSeq, 32))}].push_back(
              uint32_t(packet.start.field(kStEpoch, 8)));
      auto select = [&](uint32_t stamp) {
        if (stamp < versions_.size()) model_.use_version(versions_[stamp], stamp);
        else fail("a frame is stamped with epoch " + std::to_string(stamp) + ", for which no rule version was written");
      };
      int64_t current = -1;
      model_.on_decide([&](const uint8_t* frame, size_t length) {
        if (current >= 0 && frame == frames_[size_t(current)].data()) return;
        mw::Parsed p = mw::parse_frame(frame, length, config_);
        auto& list = reinjected[{p.key, p.seq}];
        if (list.empty()) {
          fail("the model decides a held frame of flow " + p.key.text() + " at sequence number " +
               std::to_string(p.seq) + ", and no re-injected START of it crossed the link");
          return;
        }
        reinjected_stamps_ += list.front() != model_epoch_;
        select(list.front());
        list.pop_front();
      });
      uint32_t epoch = 0;
      size_t version = 0;
      for (uint64_t id = 0; id < frames_.size(); id++) {
        auto stamp = stamps.find(id);
        if (stamp == stamps.end()) {
          fail("frame " + std::to_string(id) + " has no epoch stamp on the link");
        } else if (stamp->second != epoch) {
          if (stamp->second != ((epoch + 1) & 0xFF) || version + 1 >= versions_.size()) {
            fail("frame " + std::to_string(id) + " stamped with epoch " + std::to_string(stamp->second) +
                 " after epoch " + std::to_string(epoch) + " (stamps must follow ingress order)");
          } else {
            epoch = stamp->second;
            version++;
          }
        }
        model_epoch_ = epoch;
        select(epoch);
        current = int64_t(id);
        evaluate(id);
      }
      model_.on_decide(nullptr);
      stamps_used_ = version;
    }
    for (size_t i = 0; i < link_packets_.size(); i++)
      if (ids[i] >= 0) check_packet(link_packets_[i], uint64_t(ids[i]));
    if (const char* trace = getenv("MW_TRACE_FLOW"))
      for (size_t i = 0; i < link_packets_.size(); i++) {
        const tb::LinkTransfer& t = link_packets_[i].start;
        if (ids[i] < 0 || parsed_[size_t(ids[i])].key.sport != std::stoul(trace)) continue;
        const mw::Outcome& o = outcomes_[size_t(ids[i])];
        printf("  trace frame %ld%s action %lu epoch %lu seq %lu stream %lu+%lu events %zu status %d; model %s from %lu+%u, %zu matches\n",
               (long)ids[i], t.field(kStReinj, 1) ? " re-injected" : "", (unsigned long)t.field(kStTroAct, 3),
               (unsigned long)t.field(kStEpoch, 8), (unsigned long)t.field(kStTcpSeq, 32),
               (unsigned long)t.field(kStStreamOff, 32), (unsigned long)t.field(kStScanLen, 14),
               link_packets_[i].events.size(), link_packets_[i].status, o.dropped ? "dropped" : "passed",
               (unsigned long)o.stream_start, o.new_bytes, o.matches.size());
      }
  }
  size_t versions_stamped() const { return stamps_used_; }
  // held frames re-injected under a newer epoch than the frame whose decision released them
  uint64_t reinjected_across() const { return reinjected_stamps_; }
  // re-injected STARTs whose stamp differs from the frame's first one
  uint64_t held_across() const { return held_across_; }

  // every egress frame was expected, once, and each flow left in order
  void check_egress() {
    if (outcomes_.size() != frames_.size()) fail("frames without a model outcome");
    std::map<std::vector<uint8_t>, std::deque<uint64_t>> expected = expected_;
    std::map<std::string, uint64_t> last;
    for (const tb::EgressFrame& f : bench_.egress.frames) {
      auto it = expected.find(f.bytes);
      if (it == expected.end() || it->second.empty()) {
        fail("egress frame of " + std::to_string(f.bytes.size()) + " bytes not expected (dropped by the model, or twice)");
        continue;
      }
      uint64_t id = it->second.front();
      it->second.pop_front();
      // a held frame is decided at its re-injection, so a flow keeps the model's decision order
      std::string flow = parsed_[id].status == mw::ParseStatus::kOk ? parsed_[id].key.text() : "";
      uint64_t order = order_.count(id) ? order_[id] : id;
      if (!flow.empty() && last.count(flow) && last[flow] > order)
        fail("frame " + std::to_string(id) + " left after a frame of flow " + flow + " that the model decides later");
      if (!flow.empty()) last[flow] = std::max(order, last.count(flow) ? last[flow] : order);
    }
    size_t missing = 0;
    for (const auto& [bytes, ids] : expected)
      for (uint64_t id : ids)
        if (missing++ < 8) fail("frame " + std::to_string(id) + " expected on m_axis did not leave");
  }

  void check_alerts() {
    std::multiset<std::vector<uint8_t>> expected, seen;
    for (const auto& r : alerts_) expected.insert(std::vector<uint8_t>(r.begin(), r.begin() + 56));
    for (const auto& r : bench_.ring.records) seen.insert(std::vector<uint8_t>(r.begin(), r.begin() + 56));
    int shown = 0;
    for (const auto& r : expected)
      if (!seen.count(r) && shown++ < 6) fail("alert record expected, not on the ring: " + describe(r));
    for (const auto& r : seen)
      if (!expected.count(r) && shown++ < 12) fail("alert record on the ring, not expected: " + describe(r));
    if (expected.size() != seen.size())
      fail("alert records: expected " + std::to_string(expected.size()) + ", seen " + std::to_string(seen.size()));
  }

  // modelled counters, and the sum of the verdict counters against the frames seen
  void check_counters() {
    std::array<uint64_t, 64> values = bench_.counters();
    const auto& expected = model_.counters();
    for (int i = 0; i < 64; i++) {
      if (!mw::counter_modelled(i)) continue;
      if (values[size_t(i)] != expected[size_t(i)])
        fail(std::string("counter ") + mw::counter_name(i) + ": expected " + std::to_string(expected[size_t(i)]) +
             ", read " + std::to_string(values[size_t(i)]));
    }
    uint64_t verdicts = values[38] + values[39] + values[40] + values[41] + values[42] + values[43] + values[54];
    if (verdicts != values[0] || values[0] != sent())
      fail("verdict counters sum to " + std::to_string(verdicts) + ", PRS_FRAME " + std::to_string(values[0]) + ", " +
           std::to_string(sent()) + " frames sent");
  }

  // every packet that crossed the link was checked, and every scanned frame crossed it
  void check_link_complete() {
    if (open_) fail("a packet was still open on the mw_ver to mw_rul link at the end");
    for (const auto& [key, ids] : per_flow_) {
      size_t taken = taken_[key];
      if (taken != ids.size())
        fail("flow " + key.text() + ": " + std::to_string(ids.size()) + " frames sent, " + std::to_string(taken) +
             " STARTs on the mw_ver to mw_rul link");
    }
  }

  void fail(const std::string& text) { bench_.failures.add(text); }

 private:
  void take(const tb::LinkTransfer& transfer) {
    if (transfer.event) event_cycles_.push_back({transfer.content, transfer.cycle});
    bool start = transfer.record && transfer.type == kRecStart;
    bool end = transfer.record && transfer.type == kRecEnd;
    if (start) {
      if (open_) fail("START on the mw_ver to mw_rul link while a packet is open");
      packet_ = LinkPacket();
      packet_.start = transfer;
      open_ = true;
    }
    if (transfer.event) {
      if (!open_) fail("content event outside a packet on the mw_ver to mw_rul link");
      else packet_.events.push_back({transfer.content, transfer.end_offset});
    }
    if (end) {
      if (!open_) {
        fail("END on the mw_ver to mw_rul link without a START");
        return;
      }
      packet_.status = int(transfer.field(kEnStatus, 3));
      open_ = false;
      link_packets_.push_back(packet_);
    }
  }

  // the sent frame behind a START: the next of its flow, or for a re-injected frame the
  // earlier one with the same sequence number
  int64_t frame_of(const LinkPacket& packet, const mw::FlowKey& key) {
    auto flow = per_flow_.find(key);
    if (flow == per_flow_.end()) return -1;
    uint32_t seq = uint32_t(packet.start.field(kStTcpSeq, 32));
    size_t& taken = taken_[key];
    if (packet.start.field(kStReinj, 1)) {
      for (size_t i = taken; i-- > 0;)
        if (parsed_[flow->second[i]].seq == seq) return int64_t(flow->second[i]);
      return -1;
    }
    if (taken >= flow->second.size()) return -1;
    return int64_t(flow->second[taken++]);
  }

  // bytes of the flow's stream as the packet saw them: its own scanned bytes, earlier ones from
  // the model's reassembled stream
  bool stream_at(const LinkPacket& packet, uint64_t id, const mw::FlowKey& key, uint64_t first, uint64_t start,
                 size_t length, std::vector<uint8_t>& bytes) {
    const std::vector<uint8_t>& frame = frames_[id];
    uint64_t count = packet.start.field(kStScanLen, 14);
    size_t from = size_t(packet.start.field(kStPayOff, 9) + packet.start.field(kStScanOff, 14));
    bytes.assign(length, 0);
    const mw::Flow* flow = model_.flow(key);
    for (size_t i = 0; i < length; i++) {
      uint64_t at = start + i;
      if (at >= first && at < first + count) {
        if (from + (at - first) >= frame.size()) return false;
        bytes[i] = frame[from + size_t(at - first)];
      } else {
        std::vector<uint8_t> one;
        if (!flow || !flow->tcp || !mw::stream_bytes(*flow, at, 1, one)) return false;
        bytes[i] = one[0];
      }
    }
    return true;
  }

  void evaluate(uint64_t id) {
    const std::vector<uint8_t>& frame = frames_[id];
    mw::Outcome out = model_.packet(frame.data(), frame.size(), errors_[id]);
    outcomes_.push_back(out);
    if (!out.held) decided(out);
    take_released();
  }

 public:
  // held segments decided by the model since the last frame or clock step
  void take_released() {
    for (const mw::Outcome& pass : model_.split_passes()) {
      if (pass.has_alert) alerts_.push_back(pass.alert.encode(true));
      split_passes_[pass.packet].push_back(pass);
    }
    for (const mw::Outcome& again : model_.released()) decided(again);
  }

 private:
  void decided(const mw::Outcome& out) {
    if (!out.dropped) {
      expected_[frames_[out.packet]].push_back(out.packet);
      passes_++;
    }
    if (out.has_alert) alerts_.push_back(out.alert.encode(true));
    outcomes_[out.packet] = out;
    order_[out.packet] = decisions_++;
  }

  void check_packet(const LinkPacket& packet, uint64_t id) {
    mw::FlowKey key = key_of(packet.start);
    packets_checked_++;
    const mw::Parsed& parsed = parsed_[id];
    std::string where = "frame " + std::to_string(id) + " of flow " + key.text();
    // a split pass is checked against the model's pass of that frame, and a pass that
    // scans nothing leaves as a plain hold
    bool split = packet.start.field(kStTroSplit, 1) && packet.status == 0;
    mw::Outcome pass;
    std::deque<mw::Outcome>& pending = split_passes_[id];
    if (packet.status == 0 && !split && tb::link::holds(packet.start) && !pending.empty() &&
        !pending.front().scanned)
      pending.pop_front();
    if (split) {
      if (pending.empty()) {
        fail(where + ": a split pass on the link, the model makes none here");
      } else {
        pass = pending.front();
        pending.pop_front();
      }
    }
    const mw::Outcome& out = split ? pass : outcomes_[id];
    if (packet.start.field(kStTcpSeq, 32) != (parsed.key.proto == 6 ? parsed.seq : 0) &&
        !packet.start.field(kStReinj, 1))
      fail(where + ": START carries another frame's sequence number");

    bool scan = packet.start.field(kStTroAct, 3) == uint64_t(kTroScan);
    auto jump = jumps_.find(key);
    if (jump != jumps_.end() && id >= jump->second.first) {
      next_offset_[key] = jump->second.second;
      jumps_.erase(jump);
    }
    auto next = next_offset_.find(key);
    uint64_t near = out.scanned ? out.stream_start : next != next_offset_.end() ? next->second : 0;
    uint64_t first = unwrap(packet.start.field(kStStreamOff, 32), near);
    uint64_t count = packet.start.field(kStScanLen, 14);
    bool good = packet.status == 0;

    // every flow is scanned in sequence order
    if (scan && parsed.key.proto == 6 && count) {
      bool restart = packet.start.field(kStTroDisc, 1) || packet.start.field(kStNewFlow, 1);
      if (!restart && next != next_offset_.end() && first != next->second)
        fail(where + ": scanned from stream offset " + std::to_string(first) + ", the flow's next byte is " +
             std::to_string(next->second));
      if (good) next_offset_[key] = first + count;
    }
    if (good && out.scanned && scan && (first != out.stream_start || count != out.new_bytes))
      fail(where + ": scanned " + std::to_string(count) + " bytes from " + std::to_string(first) + ", the model " +
           std::to_string(out.new_bytes) + " from " + std::to_string(out.stream_start));

    // every reported match has its exact bytes at its stream offset, ends in the new bytes, and
    // events leave in start order
    const auto& contents = model_.rules().contents;
    int64_t previous_start = -1;
    for (const auto& [content, end_bits] : packet.events) {
      uint64_t end = unwrap(end_bits, first);
      events_checked_++;
      auto c = contents.find(content);
      std::string event = where + ": event of content " + std::to_string(content) + " ending at " + std::to_string(end);
      if (c == contents.end()) {
        fail(event + " names no loaded content");
        continue;
      }
      size_t length = c->second.bytes.size();
      if (!scan || end < first || end >= first + count) {
        fail(event + " does not end in the scanned bytes " + std::to_string(first) + " to " +
             std::to_string(first + count - 1));
        continue;
      }
      if (uint64_t(end) + 1 < length) {
        fail(event + " starts before the stream");
        continue;
      }
      int64_t start = int64_t(end) + 1 - int64_t(length);
      if (start < previous_start) fail(event + " leaves after an event that starts later");
      previous_start = std::max(previous_start, start);
      std::vector<uint8_t> bytes;
      if (!stream_at(packet, id, key, first, uint64_t(start), length, bytes))
        fail(event + ": the stream bytes are not known to the model");
      else if (!mw::content_equal(c->second, bytes.data(), length))
        fail(event + ": the stream holds other bytes there");
    }

    // the model's matches of a good frame, none missing and none extra; a held frame is
    // checked at its re-injected START
    if (!good || (tb::link::holds(packet.start) && !split)) return;
    std::multiset<std::pair<uint32_t, uint64_t>> expected, seen;
    for (const mw::Match& m : out.matches) expected.insert({m.content, m.last()});
    for (const auto& [content, end] : packet.events) seen.insert({content, unwrap(end, first)});
    int shown = 0;
    for (const auto& m : expected)
      if (!seen.count(m) && shown++ < 4)
        fail(where + ": content " + std::to_string(m.first) + " ending at " + std::to_string(m.second) +
             " is in the stream and was not reported");
    for (const auto& m : seen)
      if (!expected.count(m) && shown++ < 8)
        fail(where + ": content " + std::to_string(m.first) + " ending at " + std::to_string(m.second) +
             " was reported and the model does not find it there");
    if (expected.size() != seen.size() && !shown)
      fail(where + ": " + std::to_string(seen.size()) + " events, the model finds " + std::to_string(expected.size()));
  }

  // Stream offsets on the link are 32 bits wide and wrap, the model's do not. We take the
  // value nearest to the model's own offset, so flows below 4 GiB compare as before.
  static uint64_t unwrap(uint64_t bits, uint64_t near) {
    uint64_t value = (near & ~uint64_t(0xFFFFFFFF)) | (bits & 0xFFFFFFFF);
    if (value > near && value - near > 0x80000000ull && value >= 0x100000000ull) value -= 0x100000000ull;
    else if (value < near && near - value > 0x80000000ull) value += 0x100000000ull;
    return value;
  }

  static std::string describe(const std::vector<uint8_t>& r) {
    char text[160];
    uint32_t rule = uint32_t(r[40]) | uint32_t(r[41]) << 8 | uint32_t(r[42]) << 16 | uint32_t(r[43]) << 24;
    uint32_t offset = uint32_t(r[48]) | uint32_t(r[49]) << 8 | uint32_t(r[50]) << 16 | uint32_t(r[51]) << 24;
    snprintf(text, sizeof text, "ports %u>%u flags %u length %u rule %u action %u offset %u", r[32] | r[33] << 8,
             r[34] | r[35] << 8, r[37], r[38] | r[39] << 8, rule, r[44], offset);
    return text;
  }

  Bench& bench_;
  mw::Model model_;
  mw::Config config_;
  std::vector<std::vector<uint8_t>> frames_;
  std::vector<bool> errors_;
  std::vector<LinkPacket> link_packets_;
  bool deferred_ = false;
  std::vector<mw::RuleSet> versions_;
  size_t stamps_used_ = 0;
  uint32_t model_epoch_ = 0;
  uint64_t reinjected_stamps_ = 0;
  uint64_t held_across_ = 0;
  std::map<uint64_t, uint64_t> order_;
  uint64_t decisions_ = 0;
  std::vector<mw::Parsed> parsed_;
  std::vector<mw::Outcome> outcomes_;
  std::map<uint64_t, std::deque<mw::Outcome>> split_passes_;
  std::map<mw::FlowKey, std::vector<uint64_t>> per_flow_;
  std::map<mw::FlowKey, size_t> taken_;
  std::map<mw::FlowKey, uint64_t> next_offset_;
  std::map<mw::FlowKey, std::pair<uint64_t, uint64_t>> jumps_;  // first frame after it, offset
  std::map<std::vector<uint8_t>, std::deque<uint64_t>> expected_;
  std::vector<std::array<uint8_t, 64>> alerts_;
  uint64_t passes_ = 0;
  uint64_t events_checked_ = 0;
  uint64_t packets_checked_ = 0;
  bool open_ = false;
  LinkPacket packet_;
};

// one direction of an IPv4 TCP flow with payload given by the test
struct Sender {
  uint32_t src = 0xC0A80001;
  uint32_t dst = 0x0A000001;
  uint16_t sport = 40000;
  uint16_t dport = 80;
  uint32_t seq = 1000;

  std::vector<uint8_t> frame(const std::string& payload, uint8_t flags = 0x18) {
    std::vector<uint8_t> f(54, 0);
    f[0] = 0x02;
    f[5] = 0x01;
    f[6] = 0x02;
    f[11] = 0x02;
    f[12] = 0x08;
    uint8_t* ip = &f[14];
    ip[0] = 0x45;
    size_t total = 40 + payload.size();
    ip[2] = uint8_t(total >> 8);
    ip[3] = uint8_t(total);
    ip[8] = 64;
    ip[9] = 6;
    for (int i = 0; i < 4; i++) {
      ip[12 + i] = uint8_t(src >> (24 - 8 * i));
      ip[16 + i] = uint8_t(dst >> (24 - 8 * i));
    }
    uint32_t sum = 0;
    for (int i = 0; i < 20; i += 2) sum += uint32_t(ip[i] << 8 | ip[i + 1]);
    while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
    ip[10] = uint8_t(~sum >> 8);
    ip[11] = uint8_t(~sum);
    uint8_t* tcp = &f[34];
    tcp[0] = uint8_t(sport >> 8);
    tcp[1] = uint8_t(sport);
    tcp[2] = uint8_t(dport >> 8);
    tcp[3] = uint8_t(dport);
    uint32_t first = (flags & 0x02) ? seq - 1 : seq;
    for (int i = 0; i < 4; i++) tcp[4 + i] = uint8_t(first >> (24 - 8 * i));
    tcp[12] = 0x50;
    tcp[13] = flags;
    tcp[14] = 0xFF;
    tcp[15] = 0xFF;
    f.insert(f.end(), payload.begin(), payload.end());
    if (f.size() < 60) f.resize(60, 0);
    seq += uint32_t(payload.size());
    return f;
  }

  mw_ref::FlowKey ref_key() const {
    mw_ref::FlowKey key;
    key.proto = 6;
    key.sport = sport;
    key.dport = dport;
    key.src = mw_ref::ipv4_mapped(uint8_t(src >> 24), uint8_t(src >> 16), uint8_t(src >> 8), uint8_t(src));
    key.dst = mw_ref::ipv4_mapped(uint8_t(dst >> 24), uint8_t(dst >> 16), uint8_t(dst >> 8), uint8_t(dst));
    return key;
  }
};

// A rule set with one alerting rule per content, all on header rule 1, which takes every
// packet. Header rule 0 puts the flows of source port 41004 in rule group 1.
struct Strings {
  mw::RuleSet rules;

  Strings() {
    mw::HeaderRule closed;
    closed.id = 0;
    closed.group = 1;
    closed.sport_low = closed.sport_high = 41004;
    rules.headers[0] = closed;
    mw::HeaderRule any;
    any.id = 1;
    rules.headers[1] = any;
  }

  void add(uint32_t id, const std::string& text, int anchor_class, bool nocase = false) {
    mw::Content c;
    c.id = id;
    c.bytes.assign(text.begin(), text.end());
    c.anchor_class = anchor_class;
    c.nocase = nocase;
    rules.contents[id] = c;
    mw::Rule rule;
    rule.id = id;
    rule.action = mw::kVerdictPass | mw::kActionAlert;
    rule.header = 1;
    rule.contents = {mw::ContentRef{id}};
    rules.rules[id] = rule;
  }
};

// With table_bus the image goes on mw_csr's table write bus, three cycles an entry, instead of
// through AXI4-Lite. test-top-tableload shows that both leave every RAM word the same.
bool bring_up(Bench& bench, const mwc::Image& image, const tb::DramLayout& layout, uint32_t fail_closed,
              bool table_bus = false) {
  for (const std::string& line : image.refused) bench.failures.add("compiler refused " + line);
  bench.reset(16);
  bench.run(4);
  if (!bench.bring_up(layout, 400000)) return false;
  uint64_t before = bench.cycle();
  auto started = std::chrono::steady_clock::now();
  int bank = int(bench.read(tb::reg::kStatus) >> 2) & 1;
  if (table_bus) tb::load_tables(bench, image.writes, bank);
  else bench.program(image.writes, bank);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  printf("%s %zu table entries in %lu cycles (%.1f s)\n", table_bus ? "loaded on the table bus" : "programmed",
         image.writes.size(), (unsigned long)(bench.cycle() - before), seconds);
  bench.write(tb::reg::kFailMode, fail_closed);
  return true;
}

// Runs until the MAC is idle and every expected frame has left. With deferred outcomes the
// passes are not known yet, so it waits for egress to stay quiet for 4,000 cycles.
void settle(Bench& bench, Checker& checker, uint64_t cycles) {
  uint64_t start = bench.cycle();
  size_t egress = 0;
  uint64_t quiet = 0;
  while (bench.cycle() - start < cycles) {
    bench.run(64);
    if (bench.top()->irq) bench.service_alerts();
    quiet = bench.egress.frames.size() == egress ? quiet + 64 : 0;
    egress = bench.egress.frames.size();
    if (!bench.mac.idle()) continue;
    if (checker.deferred() ? quiet >= 4000 : egress >= checker.passes()) break;
  }
  bench.run(3000);
  bench.service_alerts();

  // gaps that are never closed keep segments held, so they leave by a hold timeout of one
  // short tick on both sides
  if (!checker.deferred() && checker.model().held()) {
    printf("%zu segments held at the end, released by a hold timeout of one tick\n", checker.model().held());
    bench.write(0x0018, 1);
    bench.write(tb::reg::kTickDiv, 64);
    checker.model().config().hold_timeout = 1;
    checker.model().advance(uint64_t(1) << 40);
    checker.take_released();
    settle(bench, checker, cycles);
  }
}

void finish_checks(Bench& bench, Checker& checker) {
  checker.check_link();
  checker.check_egress();
  checker.check_alerts();
  checker.check_counters();
  checker.check_link_complete();
  printf("link: %lu packets and %lu content events checked\n", (unsigned long)checker.packets_checked(),
         (unsigned long)checker.events_checked());
  if (checker.events_checked() == 0) checker.fail("no content event crossed the link, so nothing was checked");
}

int report(Bench& bench, const std::string& name) {
  tb::check_verdict_sum(bench);
  bench.failures.print();
  if (bench.failures.any()) {
    printf("FAIL test-top-%s (%zu findings)\n", name.c_str(), bench.failures.lines.size());
    return 1;
  }
  printf("PASS test-top-%s\n", name.c_str());
  return 0;
}

std::string pattern(size_t length, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::string text;
  for (size_t i = 0; i < length; i++) text += char('a' + rng() % 26);
  return text;
}

// flows whose contexts share one cache set, so that a fifth one evicts the first
std::vector<Sender> same_set(std::mt19937_64& rng, size_t count) {
  std::map<uint32_t, std::vector<Sender>> by_set;
  while (true) {
    Sender s;
    s.src = 0xC0A80000u | uint32_t(rng() & 0xFFFF);
    s.dst = 0x0A000000u | uint32_t(rng() & 0xFFFFFF);
    s.sport = uint16_t(1024 + rng() % 60000);
    s.dport = 443;
    s.seq = uint32_t(rng());
    auto& group = by_set[mw_ref::cache_set(mw_ref::flow_hash1(s.ref_key()))];
    group.push_back(s);
    if (group.size() == count) return group;
  }
}

// Directed corner cases of strings across segments, each flow with its own strings
int test_chains(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  Strings strings;
  std::string three = "three-part-pattern-over-segments";
  std::string last_byte = "abcdefgh";
  std::string wide = "0123456789ABCDEFghijklmn";
  std::string long_jumbo = pattern(1024, 11), long_small = pattern(1024, 12);
  strings.add(1, three, 8);
  strings.add(2, last_byte, 4);
  strings.add(3, wide, 16);
  strings.add(4, long_jumbo, 16);
  strings.add(5, long_small, 8);
  std::string evicted = "saved-by-eviction-resumed-after-the-fetch";
  strings.add(6, evicted, 8);
  const char* five[] = {"mnopqrstuv-one", "nopqrstuv-two", "opqrstuv-three", "pqrstuv-four", "qrstuv-five"};
  for (uint32_t i = 0; i < 5; i++) strings.add(10 + i, five[i], 4);
  std::string twin = "CaseTwin-ACROSS-the-boundary";
  strings.add(20, twin, 4, false);
  strings.add(21, twin, 4, true);
  const char* pairs[][3] = {{"abcD", "abcd", "ABCD"},
                            {"Host:", "host:", "HOST:"},
                            {"Accept", "accepT", "ACCEPT"},
                            {"Cookie:", "CookiE:", "cookie:"}};
  for (uint32_t i = 0; i < 4; i++) {
    strings.add(30 + 3 * i, pairs[i][0], 4);
    strings.add(31 + 3 * i, pairs[i][1], 4);
    strings.add(32 + 3 * i, pairs[i][2], 4, true);
  }

  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  mwc::Options compile_options;
  compile_options.shared_from = kSharedFrom;
  mwc::Image image = mwc::compile(strings.rules, h3, compile_options);
  mw::Config config = content_config();
  config.shared_contents.insert(image.shared.begin(), image.shared.end());
  config.fail_closed_groups = uint16_t(options.fail_closed | 0x2);
  Checker checker(bench, config);
  checker.model().load_rules(image.rules);
  bench.egress.ready_probability = options.ready;
  tb::DramLayout layout;
  try {
    if (!bring_up(bench, image, layout, options.fail_closed | 0x2)) return report(bench, options.test);
    bench.mac.mode = tb::Mac::Mode::kRandomIdle;
    bench.mac.idle_probability = 0.1;
    std::vector<Sender> flows(10);
    for (size_t i = 0; i < flows.size(); i++) {
      flows[i].sport = uint16_t(41000 + i);
      flows[i].seq = uint32_t(bench.rng());
      checker.send(flows[i].frame("", 0x02));
    }

    // a pattern spread over three segments, the middle one a single byte
    checker.send(flows[0].frame("......three-part-patt"));
    checker.send(flows[0].frame("e"));
    checker.send(flows[0].frame("rn-over-segments...."));

    // an anchor in the last byte, then a 1-byte segment; a 16-byte anchor the same way
    checker.send(flows[1].frame("xyzabcd"));
    checker.send(flows[1].frame("e"));
    checker.send(flows[1].frame("fgh...." "0123456789ABCDEF"));
    checker.send(flows[1].frame("g"));
    checker.send(flows[1].frame("hijklmn.."));

    // 1,024 bytes across a jumbo boundary, and across many small segments
    checker.send(flows[2].frame(std::string(8800, '-') + long_jumbo.substr(0, 140)));
    checker.send(flows[2].frame(long_jumbo.substr(140) + std::string(7000, '-')));
    std::string small = "...." + long_small + "....";
    for (size_t at = 0; at < small.size(); at += 37) checker.send(flows[3].frame(small.substr(at, 37)));

    // five chains open at a segment end (one too many) in both fail modes, and four
    checker.send(flows[4].frame("......mnopqrstuv"));
    checker.send(flows[4].frame("-five...-four..."));
    checker.send(flows[8].frame("......mnopqrstuv"));
    checker.send(flows[8].frame("-five...-one...."));
    checker.send(flows[5].frame("......mnopqrstuv"));
    checker.send(flows[5].frame("-one...."));
    checker.send(flows[6].frame("......nopqrstuv"));
    checker.send(flows[6].frame("-four..."));

    // case twins, the folded one found twice
    checker.send(flows[7].frame("..CaseTwin-ACR"));
    checker.send(flows[7].frame("OSS-the-boundary..casetwin-acr"));
    checker.send(flows[7].frame("oss-the-boundary.."));

    // case-sensitive pairs that differ only in case, whole and split at and after the byte
    // where they part
    checker.send(flows[9].frame("..abcD..abcd..ABCD..AbCd..Host:..host:..HOST:..hOst:..Accept..accepT..ACCEPT.."));
    checker.send(flows[9].frame("..accept..Cookie:..CookiE:..COOKIE:..cookie:..abc"));
    checker.send(flows[9].frame("D..Hos"));
    checker.send(flows[9].frame("t:..Cooki"));
    checker.send(flows[9].frame("E:..acce"));
    checker.send(flows[9].frame("pT..abcd"));
    checker.send(flows[9].frame("..host"));
    checker.send(flows[9].frame(":.."));
    settle(bench, checker, 600000);

    // a chain saved by eviction: five flows of one cache set, the first evicted between its
    // segments and fetched again for the second
    std::vector<Sender> set = same_set(bench.rng, 6);
    for (Sender& s : set) checker.send(s.frame("", 0x02));
    checker.send(set[0].frame("....saved-by-evic"));
    settle(bench, checker, 200000);
    for (size_t i = 1; i < set.size(); i++) checker.send(set[i].frame("other-flow-of-the-set"));
    settle(bench, checker, 200000);
    uint64_t evictions = bench.counter(14);
    checker.send(set[0].frame("tion-resumed-after-the-fetch...."));
    settle(bench, checker, 400000);
    if (evictions == 0) checker.fail("no eviction happened before the second segment, so the case was not tested");

    finish_checks(bench, checker);
    printf("RESULT chains_evictions %lu contexts\n", (unsigned long)evictions);
    printf("RESULT chains_chain_overflows %lu events\n", (unsigned long)bench.counter(32));
  } catch (const std::exception& e) {
    checker.fail(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}

// Random traffic from a generator pcap with the tap's checks on every event
int test_stream(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  mw::RuleSet rules = mw::read_rules(options.rules);
  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  mwc::Options compile_options;
  compile_options.shared_from = kSharedFrom;
  mwc::Image image = mwc::compile(rules, h3, compile_options);
  printf("%zu strings, %zu rules, %zu pattern nodes, %zu shared contents\n", image.rules.contents.size(),
         image.rules.rules.size(), image.nodes, image.shared.size());
  mw::Config config = content_config();
  config.shared_contents.insert(image.shared.begin(), image.shared.end());
  config.fail_closed_groups = uint16_t(options.fail_closed);
  Checker checker(bench, config);
  checker.model().load_rules(image.rules);
  bench.egress.ready_probability = options.ready;
  tb::DramLayout layout;
  try {
    bool table_bus = options.test == "fullset";
    if (table_bus)
      printf("RESULT fullset_axil_writes %lu writes (not made, the tables go on the table bus)\n",
             (unsigned long)tb::axil_writes_for(image.writes));
    if (!bring_up(bench, image, layout, options.fail_closed, table_bus)) return report(bench, options.test);
    bench.mac.mode = tb::Mac::Mode::kRandomIdle;
    bench.mac.idle_probability = 0.05;
    std::vector<mw::PcapRecord> records = mw::read_pcap(options.pcap);
    size_t limit = options.frames ? std::min(records.size(), size_t(options.frames)) : records.size();
    for (size_t i = 0; i < limit; i++) checker.send(records[i].frame);
    settle(bench, checker, 2000000);
    finish_checks(bench, checker);
    printf("RESULT %s_frames %lu frames\n", options.test.c_str(), (unsigned long)checker.sent());
    printf("RESULT %s_events %lu events\n", options.test.c_str(), (unsigned long)checker.events_checked());
  } catch (const std::exception& e) {
    checker.fail(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}

// A content shared by 135 rules on one header rule: rule checks taken by its event
constexpr int kRepeats = 24;

int test_shared135(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  Strings strings;
  strings.add(1, "shared-by-135-rules", 8);
  strings.rules.rules.erase(1);
  for (uint32_t i = 0; i < 135; i++) {
    mw::Content c;
    c.id = 100 + i;
    std::string text = std::to_string(1000 + i) + "-companion";
    c.bytes.assign(text.begin(), text.end());
    c.anchor_class = 8;
    strings.rules.contents[c.id] = c;
    mw::Rule rule;
    rule.id = 200 + i;
    rule.header = 1;
    rule.action = mw::kVerdictPass | mw::kActionAlert;
    rule.contents = {mw::ContentRef{1}, mw::ContentRef{100 + i}};
    strings.rules.rules[rule.id] = rule;
  }
  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  uint64_t worst = 0;
  try {
    mwc::Options compile_options;
    compile_options.shared_from = kSharedFrom;
    mwc::Image image = mwc::compile(strings.rules, h3, compile_options);
    mw::Config config = content_config();
    config.shared_contents.insert(image.shared.begin(), image.shared.end());
    if (!config.shared_contents.count(1)) bench.failures.add("the compiler did not make the content shared");
    Checker checker(bench, config);
    checker.model().load_rules(strings.rules);
    tb::DramLayout layout;
    if (!bring_up(bench, image, layout, 0)) return report(bench, options.test);
    bench.mac.mode = tb::Mac::Mode::kBurst;

    // the shared content alone, then after one companion, then after all 135
    Sender flow;
    checker.send(flow.frame("", 0x02));
    settle(bench, checker, 100000);
    // The cost of an event is its index reads, group lines and full checks, one cycle each,
    // from their counters over 24 events of the shared content. The spacing of the events on
    // the link is printed beside it, and is only an upper bound when mw_ver sets the pace.
    auto measure = [&](const std::string& label) {
      std::array<uint64_t, 4> before = {bench.counter(35), bench.counter(82), bench.counter(83), 0};
      uint64_t expected_before = checker.model().counters()[mw::evt::kRulCheck];
      size_t events_before = checker.event_cycles_.size();
      std::string payload;
      for (int i = 0; i < kRepeats; i++) payload += "shared-by-135-rules.";
      checker.send(flow.frame(payload));
      settle(bench, checker, 100000);
      uint64_t checks = bench.counter(35) - before[0];
      uint64_t reads = bench.counter(82) - before[1], lines = bench.counter(83) - before[2];
      uint64_t expected = checker.model().counters()[mw::evt::kRulCheck] - expected_before;
      std::vector<uint64_t> cycles;
      for (size_t i = events_before; i < checker.event_cycles_.size(); i++)
        if (checker.event_cycles_[i].first == 1) cycles.push_back(checker.event_cycles_[i].second);
      if (cycles.size() != size_t(kRepeats)) {
        checker.fail(label + ": " + std::to_string(cycles.size()) + " events of the shared content, expected " +
                     std::to_string(kRepeats));
        return uint64_t(0);
      }
      uint64_t span = cycles.back() - cycles.front();
      uint64_t cost = (checks + reads + lines + kRepeats - 1) / kRepeats;
      printf("%s: per event %.2f full checks (model %.2f), %.2f index reads, %.2f group lines; %d events "
             "%lu cycles apart on the link\n",
             label.c_str(), double(checks) / kRepeats, double(expected) / kRepeats, double(reads) / kRepeats,
             double(lines) / kRepeats, kRepeats, (unsigned long)span);
      if (reads == 0) checker.fail(label + ": no shared index read was counted, so the content was not taken as shared");
      return cost;
    };
    worst = std::max(worst, measure("shared content alone"));
    checker.send(flow.frame("..1077-companion.."));
    settle(bench, checker, 100000);
    worst = std::max(worst, measure("after one companion"));
    finish_checks(bench, checker);
    // a figure measured with refused rules is not the figure of 135 rules
    if (image.refused.empty()) printf("RESULT rul_checks_135 %lu checks\n", (unsigned long)worst);
    else printf("RESULT rul_checks_135 none checks (the compiler refused %zu rules)\n", image.refused.size());
    if (worst > 16) checker.fail("a content shared by 135 rules cost " + std::to_string(worst) + " rule checks, over 16");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
    printf("RESULT rul_checks_135 none checks\n");
  }
  return report(bench, options.test);
}

// Two rule versions over the same strings and rule IDs, so the pools (nodes, lists) are the
// same in both and only banked entries differ: the actions of every rule are swapped between
// drop and pass, and rule 900 needs two contents.
std::vector<mw::RuleSet> swap_versions(std::mt19937_64& rng, std::vector<std::string>& texts) {
  Strings base;
  for (uint32_t id = 1; id <= 40; id++) {
    std::string text = pattern(6 + rng() % 30, rng());
    texts.push_back(text);
    base.add(id, text, text.size() >= 16 && id % 3 == 0 ? 16 : (text.size() >= 8 && id % 3 == 1 ? 8 : 4));
  }
  mw::Rule pair;
  pair.id = 900;
  pair.header = 1;
  pair.action = mw::kVerdictPass | mw::kActionAlert;
  pair.contents = {mw::ContentRef{1}, mw::ContentRef{2}};
  base.rules.rules[900] = pair;
  std::vector<mw::RuleSet> versions(3, base.rules);
  for (auto& [id, rule] : versions[0].rules) rule.action = uint8_t((id % 2 ? mw::kVerdictDrop : mw::kVerdictPass) | mw::kActionAlert);
  for (auto& [id, rule] : versions[1].rules) rule.action = uint8_t((id % 2 ? mw::kVerdictPass : mw::kVerdictDrop) | mw::kActionAlert);
  for (auto& [id, rule] : versions[2].rules) rule.action = uint8_t(mw::kVerdictPass | mw::kActionAlert);
  return versions;
}

// one segment of a flow: filler with strings of the set, one of them cut by the segment end
std::string swap_payload(std::mt19937_64& rng, const std::vector<std::string>& texts, std::string& carry) {
  std::string payload = carry;
  carry.clear();
  size_t target = 40 + rng() % 400;
  while (payload.size() < target) {
    payload += std::string(1 + rng() % 20, '.');
    if (rng() % 3 == 0) payload += texts[rng() % texts.size()];
  }
  if (rng() % 2) {
    const std::string& text = texts[rng() % texts.size()];
    size_t cut = 1 + rng() % (text.size() - 1);
    payload += text.substr(0, cut);
    carry = text.substr(cut);
  }
  return payload;
}

uint32_t swap_status(Bench& bench) { return bench.read(tb::reg::kStatus); }

// Epoch swaps under line-rate traffic: each frame's verdict, alert and events must be those of
// the rule version of its stamp
int test_swap(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  std::vector<std::string> texts;
  std::vector<mw::RuleSet> versions = swap_versions(bench.rng, texts);
  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  std::vector<mwc::Image> images;
  for (const mw::RuleSet& version : versions) images.push_back(mwc::compile(version, h3, mwc::Options()));
  Checker checker(bench, content_config());
  checker.defer(versions);
  tb::DramLayout layout;
  // Software reads the ring only while traffic settles, and the table writes between take
  // about 90,000 cycles, so the ring holds every record of the run.
  bench.ring.size_log2 = 12;
  try {
    if (!bring_up(bench, images[0], layout, 0)) return report(bench, options.test);
    int active = int(swap_status(bench) >> 2) & 1;
    bench.program(images[1].writes, active ^ 1);
    uint64_t swaps_before = bench.counter(88), refused_before = bench.counter(89);

    std::vector<Sender> flows(32);
    std::vector<std::string> carry(flows.size());
    for (size_t i = 0; i < flows.size(); i++) {
      flows[i].sport = uint16_t(42000 + i);
      flows[i].seq = uint32_t(bench.rng());
      checker.send(flows[i].frame("", 0x02));
    }
    auto phase = [&](int segments) {
      for (int n = 0; n < segments; n++) {
        size_t i = bench.rng() % flows.size();
        checker.send(flows[i].frame(swap_payload(bench.rng, texts, carry[i])));
      }
    };
    bench.mac.mode = tb::Mac::Mode::kLineRate;
    phase(400);
    bench.run(1500);

    // first swap in mid-traffic, a second request while it drains is refused
    uint32_t epoch_before = bench.read(tb::reg::kEpoch) & 0xFF;
    bench.write(tb::reg::kControl, 1);
    uint32_t status = swap_status(bench);
    if (!(status & 2)) checker.fail("SWAP_PENDING is not set after the swap with frames of the old epoch in flight");
    if ((bench.read(tb::reg::kEpoch) & 0xFF) != ((epoch_before + 1) & 0xFF)) checker.fail("EPOCH did not increment at the swap");
    bench.write(tb::reg::kControl, 1);
    phase(400);
    uint64_t start = bench.cycle();
    while ((swap_status(bench) & 2) && bench.cycle() - start < 400000) bench.run(32);
    if (swap_status(bench) & 2) checker.fail("SWAP_PENDING did not clear within 400,000 cycles");
    if (!(bench.read(tb::reg::kIrqStatus) & 4)) checker.fail("IRQ_STATUS bit 2 is not set after the swap drained");
    bench.write(tb::reg::kIrqStatus, 4);
    if (((swap_status(bench) >> 2) & 1) != uint32_t(active ^ 1)) checker.fail("ACTIVE_BANK did not change at the swap");

    // the old bank gets the third version while traffic runs, then the second swap
    phase(300);
    bench.program(images[2].writes, active);
    phase(300);
    bench.run(800);
    bench.write(tb::reg::kControl, 1);
    phase(300);
    start = bench.cycle();
    while ((swap_status(bench) & 2) && bench.cycle() - start < 400000) bench.run(32);
    settle(bench, checker, 2000000);

    uint64_t swaps = bench.counter(88) - swaps_before, refused = bench.counter(89) - refused_before;
    if (swaps != 2 || refused != 1)
      checker.fail("CSR_SWAP counted " + std::to_string(swaps) + " and CSR_SWAP_REFUSED " + std::to_string(refused) +
                   ", expected 2 and 1");
    if ((bench.read(tb::reg::kEpoch) & 0xFF) != ((epoch_before + 2) & 0xFF)) checker.fail("EPOCH is not two swaps on");
    finish_checks(bench, checker);
    if (checker.versions_stamped() != 2) checker.fail("the frames show " + std::to_string(checker.versions_stamped()) + " swaps, expected 2");
    printf("RESULT swap_frames %lu frames\n", (unsigned long)checker.sent());
    printf("RESULT swap_refused %lu requests\n", (unsigned long)refused);
  } catch (const std::exception& e) {
    checker.fail(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}

// Reset while a swap drains: the epoch and the pending bit are 0 again, and a swap after the
// new bring-up works
int test_swap_reset(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  std::vector<std::string> texts;
  std::vector<mw::RuleSet> versions = swap_versions(bench.rng, texts);
  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  std::vector<mwc::Image> images;
  for (const mw::RuleSet& version : versions) images.push_back(mwc::compile(version, h3, mwc::Options()));
  tb::DramLayout layout;
  try {
    {
      Checker before(bench, content_config());
      before.defer(versions);
      if (!bring_up(bench, images[0], layout, 0)) return report(bench, options.test);
      bench.program(images[1].writes, (int(swap_status(bench) >> 2) & 1) ^ 1);
      std::vector<Sender> flows(16);
      std::vector<std::string> carry(flows.size());
      for (size_t i = 0; i < flows.size(); i++) {
        flows[i].sport = uint16_t(43000 + i);
        before.send(flows[i].frame("", 0x02));
      }
      bench.mac.mode = tb::Mac::Mode::kLineRate;
      for (int n = 0; n < 600; n++) {
        size_t i = bench.rng() % flows.size();
        before.send(flows[i].frame(swap_payload(bench.rng, texts, carry[i])));
      }
      bench.run(2000);
      bench.write(tb::reg::kControl, 1);
      if (!(swap_status(bench) & 2)) before.fail("SWAP_PENDING is not set with traffic in flight, so the reset did not hit a swap");
      bench.run(50);
      if (!(swap_status(bench) & 2)) before.fail("the swap drained before the reset, so the reset did not come in mid-swap");

      // every input offers a transfer during the reset, among them a write of CONTROL.SWAP
      tb::reset_offering(bench, 20, "reset in mid-swap");
      bench.mac.queue.clear();
      bench.egress.frames.clear();
    }

    // the read of EPOCH is offered in the first cycle after the reset, then a swap with no
    // frame in flight, which must drain by the third cycle after it
    if ((bench.read(tb::reg::kEpoch) & 0xFF) != 0) bench.failures.add("EPOCH is not 0 after a reset in mid-swap");
    if (swap_status(bench) & 2) bench.failures.add("SWAP_PENDING is set after a reset in mid-swap");
    bench.write(tb::reg::kControl, 1);
    if ((bench.read(tb::reg::kEpoch) & 0xFF) != 1) bench.failures.add("a swap just after the reset did not move EPOCH to 1");
    if (swap_status(bench) & 2) bench.failures.add("SWAP_PENDING is still set after a swap with no frame in flight");

    // bring-up again and one clean swap with traffic, from epoch 1
    Checker after(bench, content_config());
    std::vector<mw::RuleSet> again = {versions[0], versions[0], versions[1]};
    after.defer(again);
    if (!bench.bring_up(layout, 400000)) return report(bench, options.test);
    int active = int(swap_status(bench) >> 2) & 1;
    if (active != 1) bench.failures.add("ACTIVE_BANK is not 1 at epoch 1");
    bench.program(images[0].writes, active);
    bench.program(images[1].writes, active ^ 1);
    std::vector<Sender> flows(16);
    std::vector<std::string> carry(flows.size());
    for (size_t i = 0; i < flows.size(); i++) {
      flows[i].sport = uint16_t(44000 + i);
      after.send(flows[i].frame("", 0x02));
    }
    for (int n = 0; n < 300; n++) {
      size_t i = bench.rng() % flows.size();
      after.send(flows[i].frame(swap_payload(bench.rng, texts, carry[i])));
    }
    bench.run(1000);
    bench.write(tb::reg::kControl, 1);
    for (int n = 0; n < 300; n++) {
      size_t i = bench.rng() % flows.size();
      after.send(flows[i].frame(swap_payload(bench.rng, texts, carry[i])));
    }
    settle(bench, after, 2000000);
    finish_checks(bench, after);
    if (after.versions_stamped() != 2)
      after.fail("the frames after the reset show " + std::to_string(after.versions_stamped()) +
                 " epochs after 0, expected 2 (the swap after the reset and the one under traffic)");
  } catch (const std::exception& e) {
    bench.failures.add(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}

#include "test_swap_held.cc"
#include "test_cover.cc"
#include "test_longflow.cc"

}  // namespace

// entry from top_test.cc for the tests of this file; -1 when the name is not one of them
int content_test(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    auto value = [&]() { return i + 1 < argc ? std::string(argv[++i]) : std::string(); };
    if (a == "--test") options.test = value();
    else if (a == "--seed") options.seed = std::stoull(value());
    else if (a == "--rules") options.rules = value();
    else if (a == "--pcap") options.pcap = value();
    else if (a == "--h3") options.h3 = value();
    else if (a == "--watchdog") options.watchdog = std::stoull(value());
    else if (a == "--seconds") options.seconds = std::stod(value());
    else if (a == "--frames") options.frames = std::stoi(value());
    else if (a == "--fail-closed") options.fail_closed = uint32_t(std::stoul(value(), nullptr, 0));
    else if (a == "--ready") options.ready = std::stod(value());
    else if (a == "--no-chains") no_chains = true;
  }
  if (options.test == "tableload")
    return tb::table_load_test(options.seed, options.rules, options.h3, options.watchdog, options.seconds);
  if (options.test == "chains") return test_chains(options);
  if (options.test == "stream" || options.test == "fullset") return test_stream(options);
  if (options.test == "shared135") return test_shared135(options);
  if (options.test == "swap") return test_swap(options);
  if (options.test == "swapreset") return test_swap_reset(options);
  if (options.test == "swap-held") return test_swap_held(options);
  if (options.test == "cover") return test_cover(options);
  if (options.test == "wrap") return test_wrap(options);
  if (options.test == "wrapfix") return test_wrapfix(options);
  if (options.test == "setcap") return test_setcap(options);
  if (options.test == "dr7split") return test_dr7split(options);
  if (options.test == "oneflow") return test_oneflow(options);
  return -1;
}
