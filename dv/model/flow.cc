// Held segments, re-injection, hold timeouts and aging on the model's clock
#include <algorithm>

#include "mw_model.h"

namespace mw {

struct HeldSegments {
  struct Segment {
    uint64_t packet = 0;
    uint64_t offset = 0;   // stream offset of the first byte
    uint64_t end = 0;
    uint64_t arrival = 0;  // tick
    uint64_t order = 0;    // arrival order, breaks ties between copies of one offset
    std::vector<uint8_t> frame;
  };
  std::map<FlowKey, std::vector<Segment>> flows;
  std::map<FlowKey, uint64_t> last_tick;  // tick of the flow's last good frame
  size_t total = 0;
  size_t holding = 0;  // flows with a held segment
  uint64_t now = 0;
  uint64_t next_packet = 0;
  uint64_t next_order = 0;
  std::vector<Outcome> released;
};

namespace {

bool good_frame(const Parsed& parsed, size_t length, bool mac_error, const Config& config) {
  return !mac_error && length >= config.min_frame_bytes && length <= config.max_frame_bytes && !parsed.truncated;
}

// stream offset of a segment's first payload byte against the flow's next, as mw_tro places it
int64_t place(const Flow& flow, const Parsed& parsed) {
  uint32_t first = parsed.seq + ((parsed.tcp_flags & kSyn) ? 1 : 0);
  int32_t difference = int32_t(first - (flow.base_seq + uint32_t(flow.next)));
  return int64_t(flow.next) + difference;
}

}  // namespace

std::vector<Outcome> Model::released() {
  if (!held_) return {};
  std::vector<Outcome> list;
  list.swap(held_->released);
  return list;
}

size_t Model::held() const { return held_ ? held_->total : 0; }

Outcome Model::packet(const uint8_t* frame, size_t length, bool mac_error) {
  if (!held_) held_ = std::make_shared<HeldSegments>();
  HeldSegments& h = *held_;
  const Config& c = config();
  uint64_t index = h.next_packet++;
  Parsed parsed = parse_frame(frame, length, c);
  bool good = good_frame(parsed, length, mac_error, c);
  bool tcp_flow = parsed.status == ParseStatus::kOk && parsed.key.proto == 6;

  // A segment beyond next that lies wholly inside a held one is an old copy. Otherwise it is
  // held while it ends inside the window and the flow and the pool have room, and failing
  // that it takes its group's fail mode. A segment at next is scanned only up to a held
  // segment that starts inside its new bytes and ends beyond them, so the held copy wins.
  const Flow* known = tcp_flow ? flow(parsed.key) : nullptr;
  bool inside = false;
  uint64_t held_start = UINT64_MAX;
  if (c.hold_segments && good && known && known->synced && parsed.payload_length > 0) {
    int64_t offset = place(*known, parsed);
    int64_t end = offset + int64_t(parsed.payload_length);
    int64_t next = int64_t(known->next);
    std::vector<HeldSegments::Segment>& list = h.flows[parsed.key];
    for (const auto& held : list) {
      if (offset > next && int64_t(held.offset) <= offset && end <= int64_t(held.end)) inside = true;
      if (offset <= next && int64_t(held.offset) > next && int64_t(held.offset) < end && int64_t(held.end) > end)
        held_start = std::min(held_start, held.offset);
    }
    bool room = list.size() < c.hold_per_flow && (!list.empty() || h.holding < c.hold_flows);
    if (offset > next && !inside && uint64_t(end - next) < c.hold_window && room) {
      HeldSegments::Segment segment;
      segment.packet = index;
      segment.offset = uint64_t(offset);
      segment.end = uint64_t(end);
      segment.arrival = h.now;
      segment.order = h.next_order++;
      segment.frame.assign(frame, frame + length);
      if (list.empty()) h.holding++;
      list.push_back(segment);
      h.total++;
      h.last_tick[parsed.key] = h.now;
      count_hold(parsed);
      Outcome out;
      out.packet = index;
      out.frame_length = uint32_t(length);
      out.has_flow = true;
      out.held = true;
      return out;
    }
  }

  Outcome out = decide(frame, length, mac_error, inside, held_start);
  out.packet = index;
  if (tcp_flow && (good || !h.last_tick.count(parsed.key))) h.last_tick[parsed.key] = h.now;

  // A drain re-injects every held segment of the flow, lowest offset first, and a copy that
  // arrived earlier goes first (first copy wins). One that still lies beyond next is held again.
  auto it = tcp_flow ? h.flows.find(parsed.key) : h.flows.end();
  const Flow* current = tcp_flow ? flow(parsed.key) : nullptr;
  bool drains = it != h.flows.end() && current &&
                std::any_of(it->second.begin(), it->second.end(),
                            [&](const auto& held) { return held.offset <= current->next; });
  if (drains) {
    std::vector<HeldSegments::Segment> list;
    list.swap(it->second);
    std::stable_sort(list.begin(), list.end(), [](const auto& a, const auto& b) {
      return a.offset != b.offset ? a.offset < b.offset : a.order < b.order;
    });
    h.total -= list.size();
    h.holding--;
    for (HeldSegments::Segment& segment : list) {
      current = flow(parsed.key);
      if (current && current->synced && segment.offset > current->next) {
        if (it->second.empty()) h.holding++;
        segment.arrival = h.now;
        it->second.push_back(segment);
        h.total++;
        count_hold(parse_frame(segment.frame.data(), segment.frame.size(), c));
        continue;
      }
      Outcome again = decide(segment.frame.data(), segment.frame.size(), false);
      again.packet = segment.packet;
      again.reinjected = true;
      h.released.push_back(again);
    }
  }
  return out;
}

void Model::advance(uint64_t tick) {
  if (!held_) held_ = std::make_shared<HeldSegments>();
  HeldSegments& h = *held_;
  const Config& c = config();
  h.now = tick;

  // hold timeout: every held segment of the flow is decided in sequence order, and those
  // beyond next take the fail mode
  for (auto& [key, list] : h.flows) {
    if (list.empty() || c.hold_timeout == 0) continue;
    uint64_t oldest = list.front().arrival;
    for (const auto& segment : list) oldest = std::min(oldest, segment.arrival);
    if (tick - oldest < c.hold_timeout) continue;
    std::stable_sort(list.begin(), list.end(), [](const auto& a, const auto& b) {
      return a.offset != b.offset ? a.offset < b.offset : a.order < b.order;
    });
    for (const auto& segment : list) {
      Outcome out = decide(segment.frame.data(), segment.frame.size(), false);
      out.packet = segment.packet;
      out.reinjected = true;
      h.released.push_back(out);
    }
    h.total -= list.size();
    h.holding--;
    list.clear();

    // the re-injected frames are packets of the flow, so their good ENDs restart its idle time
    h.last_tick[key] = tick;
  }

  // aging: a flow idle past its timeout that holds no segment leaves the table
  std::vector<FlowKey> idle;
  for (const Flow* f : flows()) {
    auto held = h.flows.find(f->key);
    if (held != h.flows.end() && !held->second.empty()) continue;
    uint64_t timeout = (f->fin || f->rst) ? c.close_timeout : c.idle_timeout;
    auto last = h.last_tick.find(f->key);
    if (timeout == 0 || last == h.last_tick.end() || tick - last->second < timeout) continue;
    idle.push_back(f->key);
  }
  for (const FlowKey& key : idle) {
    forget(key);
    h.last_tick.erase(key);
    h.flows.erase(key);
  }
}

}  // namespace mw
