// Held segments, re-injection, hold timeouts and aging on the model's clock
#include <algorithm>
#include <iterator>

#include "mw_model.h"

namespace mw {

struct HeldSegments {
  struct Segment {
    uint64_t packet = 0;
    uint64_t offset = 0;   // stream offset of the first byte
    uint64_t start = 0;    // first byte still held for decisions, past offset once cut
    uint64_t end = 0;
    uint64_t arrival = 0;  // tick
    uint64_t order = 0;    // arrival order, breaks ties between copies of one offset
    bool owed = false;     // next passed it while no drain entry was free
    bool last = false;     // a split frame, last in the drain that its own pass starts
    bool copy = false;     // comes back with ST_TRO_COPY
    bool tail = false;     // a tail hold, whose entry holds no bytes
    bool kept = false;     // one of its passes was decided, so it keeps that pass's version
    std::shared_ptr<const RuleVersion> version;
    std::vector<uint8_t> frame;
    bool holds() const { return !owed && !tail; }
  };
  std::map<FlowKey, std::vector<Segment>> flows;
  std::map<FlowKey, uint64_t> last_tick;  // tick of the flow's last good frame
  size_t total = 0;
  size_t holding = 0;  // flows with a held segment
  uint64_t now = 0;
  uint64_t next_packet = 0;
  uint64_t next_order = 0;
  bool drains_taken = false;
  uint64_t holds = 0;         // holds made, of MAC and of re-injected frames (TRO_HELD)
  uint64_t reinjections = 0;  // frames read back from the held region (TRO_REINJ)
  uint64_t timeouts = 0;      // TRO_HOLD_TIMEOUT
  uint64_t held_drops = 0;    // TRO_HELD_DROP
  uint64_t lost = 0;          // TRO_HELD_ERR
  std::multiset<std::pair<FlowKey, uint32_t>> losses;  // by flow and TCP sequence number
  std::function<bool(const uint8_t*, size_t)> lost_hook;
  std::vector<Outcome> lost_frames;
  std::map<FlowKey, std::map<uint64_t, FirstByte>> first;
  std::vector<Outcome> released;
  std::vector<Outcome> passes;  // split passes, which decide no frame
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

void keep_first(std::map<uint64_t, FirstByte>& bytes, int64_t offset, const uint8_t* payload, size_t length,
                uint64_t packet) {
  for (size_t i = 0; i < length; i++)
    if (offset + int64_t(i) >= 0) bytes.emplace(uint64_t(offset + int64_t(i)), FirstByte{payload[i], packet});
}

using Segments = std::vector<HeldSegments::Segment>;

// end of the held bytes from start on, following entries that join end to start
uint64_t chain_end(const Segments& list, uint64_t start) {
  uint64_t reach = start;
  for (bool grew = true; grew;) {
    grew = false;
    for (const auto& held : list)
      if (held.holds() && held.start <= reach && held.end > reach) {
        reach = held.end;
        grew = true;
      }
  }
  return reach;
}

// start of the held run that reaches end from an entry starting in [first, end), or end
uint64_t run_start(const Segments& list, uint64_t first, uint64_t end) {
  uint64_t start = end;
  for (const auto& held : list)
    if (held.holds() && held.start >= first && held.start < end && chain_end(list, held.start) >= end)
      start = std::min(start, held.start);
  return start;
}

// the first byte of a segment at offset that no held entry holds, as its entry would start
uint64_t hold_start(const Segments& list, uint64_t offset) {
  uint64_t start = offset;
  for (const auto& held : list)
    if (held.holds() && held.start <= offset && held.end > start) start = std::max(start, held.end);
  return start;
}

// a held entry that is not owed starts at next
bool entry_at(const Segments& list, uint64_t next) {
  return std::any_of(list.begin(), list.end(), [&](const auto& held) { return held.holds() && held.start == next; });
}

// Held entries against a segment [offset, end) with next. New bytes that all lie in held entries
// are a copy. The new bytes of a segment at or before next that reach a held run are a tail, and
// entries before that run leave it a split or the fail mode. A gap that cannot be held takes the
// fail mode and is scanned from after the entries it starts inside or covers to its end.
HeldCut held_cut(const Segments& list, int64_t offset, int64_t end, int64_t next, bool can_hold) {
  HeldCut cut;
  if (end <= next) return cut;
  if (offset <= next) {
    uint64_t begin = uint64_t(next), stop = run_start(list, begin, uint64_t(end));
    uint64_t before = 0;
    bool entries_before = false;
    for (const auto& held : list)
      if (held.holds() && held.start >= begin && held.start < stop) {
        entries_before = true;
        before = std::max(before, held.end);
      }
    cut.run = stop;
    if (entries_before) {
      cut.kind = HeldCut::Kind::kFailMode;
      cut.from = before;
      cut.to = uint64_t(end);
    } else if (stop == begin) {
      cut.kind = HeldCut::Kind::kCopy;
    } else if (stop < uint64_t(end)) {
      cut.kind = HeldCut::Kind::kTail;
      cut.to = uint64_t(end);
    }
    return cut;
  }

  if (chain_end(list, uint64_t(offset)) >= uint64_t(end)) {
    cut.kind = HeldCut::Kind::kCopy;
    return cut;
  }
  if (can_hold) return cut;
  if (entry_at(list, uint64_t(next))) {
    cut.kind = HeldCut::Kind::kWait;
    return cut;
  }
  uint64_t stop = run_start(list, uint64_t(offset) + 1, uint64_t(end));
  uint64_t from = hold_start(list, uint64_t(offset));
  for (const auto& held : list)
    if (held.holds() && held.start > uint64_t(offset) && held.end <= uint64_t(end) && held.start < stop)
      from = std::max(from, held.end);
  cut.kind = from < stop ? HeldCut::Kind::kFailMode : HeldCut::Kind::kCopy;
  cut.from = from;
  cut.to = uint64_t(end);
  cut.run = stop;
  return cut;
}

// A scan through held bytes (fail open through a held run, or a split without a free entry)
// makes the scanning frame's copy of them the one that counts
void take_scanned(std::map<uint64_t, FirstByte>& bytes, const Segments& list, int64_t offset, const uint8_t* payload,
                  const Outcome& out, uint64_t packet) {
  if (!out.scanned || !out.new_bytes) return;
  uint64_t first = out.stream_start, last = out.stream_start + out.new_bytes;
  for (const auto& held : list) {
    if (!held.holds()) continue;
    for (uint64_t at = std::max(first, held.start); at < std::min(last, held.end); at++)
      bytes[at] = FirstByte{payload[at - uint64_t(offset)], packet};
  }
}

}  // namespace

std::vector<Outcome> Model::released() {
  if (!held_) return {};
  std::vector<Outcome> list;
  list.swap(held_->released);
  return list;
}

std::vector<Outcome> Model::split_passes() {
  if (!held_) return {};
  std::vector<Outcome> list;
  list.swap(held_->passes);
  return list;
}

std::vector<Outcome> Model::lost() {
  if (!held_) return {};
  std::vector<Outcome> list;
  list.swap(held_->lost_frames);
  return list;
}

void Model::lose_held(const FlowKey& key, uint32_t tcp_seq) {
  if (!held_) held_ = std::make_shared<HeldSegments>();
  held_->losses.insert({key, tcp_seq});
}

void Model::on_reinject(std::function<bool(const uint8_t* frame, size_t length)> lost) {
  if (!held_) held_ = std::make_shared<HeldSegments>();
  held_->lost_hook = std::move(lost);
}

// A frame read back from the held region with an error response is dropped by the re-injection
// engine. Its bytes from next on never reached a scan, so the first copy that counts for them
// is the sender's resend.
bool Model::lost_at_reinjection(const FlowKey& key, const std::vector<uint8_t>& frame, uint64_t packet, bool copy,
                                const RuleVersion* version) {
  HeldSegments& h = *held_;
  Parsed parsed = parse_frame(frame.data(), frame.size(), config());
  auto mark = h.losses.find({key, parsed.seq});
  if (mark != h.losses.end()) {
    h.losses.erase(mark);
  } else if (!h.lost_hook || !h.lost_hook(frame.data(), frame.size())) {
    return false;
  }
  h.lost++;
  count_lost();
  Outcome out;
  out.packet = packet;
  out.frame_length = uint32_t(frame.size());
  out.has_flow = true;
  out.reinjected = true;
  out.copy = copy;
  out.kept = version != nullptr;
  out.epoch = version ? version_epoch(*version) : 0;
  out.lost = true;
  h.lost_frames.push_back(out);

  const Flow* current = flow(key);
  auto first = h.first.find(key);
  if (current && first != h.first.end())
    for (auto at = first->second.lower_bound(current->next); at != first->second.end();)
      at = at->second.packet == packet ? first->second.erase(at) : std::next(at);
  return true;
}

size_t Model::held() const { return held_ ? held_->total : 0; }
uint64_t Model::holds_made() const { return held_ ? held_->holds : 0; }
uint64_t Model::reinjections() const { return held_ ? held_->reinjections : 0; }
uint64_t Model::hold_timeouts() const { return held_ ? held_->timeouts : 0; }
uint64_t Model::held_drops() const { return held_ ? held_->held_drops : 0; }
uint64_t Model::held_lost() const { return held_ ? held_->lost : 0; }

const std::map<uint64_t, FirstByte>* Model::first_copy(const FlowKey& key) const {
  if (!held_) return nullptr;
  auto it = held_->first.find(key);
  return it == held_->first.end() ? nullptr : &it->second;
}

Outcome Model::packet(const uint8_t* frame, size_t length, bool mac_error) {
  if (!held_) held_ = std::make_shared<HeldSegments>();
  HeldSegments& h = *held_;
  const Config& c = config();
  uint64_t index = h.next_packet++;
  Parsed parsed = parse_frame(frame, length, c);
  bool good = good_frame(parsed, length, mac_error, c);
  bool tcp_flow = parsed.status == ParseStatus::kOk && parsed.key.proto == 6;
  const uint8_t* payload = frame + parsed.payload_offset;

  // A segment beyond next is held while it ends inside the window, no held entry starts
  // inside it, and the flow and the pool have room. Its entry starts after the entries it
  // starts inside, so held entries never overlap. Every other segment is decided against the
  // held entries, which keep their bytes against later copies (held_cut).
  const Flow* known = tcp_flow ? flow(parsed.key) : nullptr;
  bool placed_first = false;
  int64_t placed = 0;
  if (c.track_first_copy && good && known && known->synced && parsed.payload_length > 0) {
    placed = place(*known, parsed);
    keep_first(h.first[parsed.key], placed, payload, parsed.payload_length, index);
    placed_first = true;
  }
  HeldCut cut;
  Outcome out;
  bool kept = false;        // held, or a split pass or tail hold
  std::shared_ptr<const RuleVersion> job;  // of the drain that a kept pass starts
  Segments entries;         // held entries at the decision, for the first-copy map
  if (c.hold_segments && good && known && known->synced && parsed.payload_length > 0) {
    int64_t offset = place(*known, parsed);
    int64_t end = offset + int64_t(parsed.payload_length);
    int64_t next = int64_t(known->next);
    Segments& list = h.flows[parsed.key];
    if (placed_first) entries = list;
    bool overlapped = false;
    for (const auto& held : list)
      if (held.holds() && int64_t(held.start) > offset && int64_t(held.start) < end) overlapped = true;
    bool room = list.size() < c.hold_per_flow && (!list.empty() || h.holding < c.hold_flows);
    bool can_hold = offset > next && !overlapped && uint64_t(end - next) < c.hold_window && room;
    cut = held_cut(list, offset, end, next, can_hold);
    if (offset <= next && (cut.kind == HeldCut::Kind::kFailMode || cut.kind == HeldCut::Kind::kTail)) {
      kept = split(parsed.key, frame, length, index, h.next_order, offset, cut, false, !h.drains_taken, out);
      if (kept) h.next_order++;
      if (kept && list.back().kept) job = list.back().version;
    }
    if (can_hold && cut.kind == HeldCut::Kind::kNone) {
      HeldSegments::Segment segment;
      segment.packet = index;
      segment.offset = uint64_t(offset);
      segment.start = hold_start(list, uint64_t(offset));
      segment.end = uint64_t(end);
      segment.arrival = h.now;
      segment.order = h.next_order++;
      segment.frame.assign(frame, frame + length);
      if (list.empty()) h.holding++;
      list.push_back(segment);
      h.total++;
      h.holds++;
      count_hold(parsed);
      out.packet = index;
      out.frame_length = uint32_t(length);
      out.has_flow = true;
      out.held = true;
      kept = true;
    }
  }

  if (!kept) {
    out = decide(frame, length, mac_error, cut);
    out.packet = index;
  }
  if (placed_first) take_scanned(h.first[parsed.key], entries, placed, payload, out, index);
  if (c.track_first_copy && good && tcp_flow && !placed_first && parsed.payload_length > 0) {
    const Flow* opened = flow(parsed.key);
    if (opened && opened->synced)
      keep_first(h.first[parsed.key], place(*opened, parsed), payload, parsed.payload_length, index);
  }
  if (tcp_flow && (good || !h.last_tick.count(parsed.key))) h.last_tick[parsed.key] = h.now;

  // A drain re-injects every held segment of the flow, lowest offset first, and a copy that
  // arrived earlier goes first (first copy wins). One that still lies beyond next is held again.
  // Only a good END asks for a drain.
  auto it = tcp_flow && good ? h.flows.find(parsed.key) : h.flows.end();
  const Flow* current = tcp_flow ? flow(parsed.key) : nullptr;
  if (it != h.flows.end() && current && !it->second.empty()) {
    Segments& list = it->second;
    // a fail-open skip drains every held entry, and those still beyond next are held again
    bool due = std::any_of(list.begin(), list.end(),
                           [&](const auto& held) { return held.holds() && held.start <= current->next; });
    if (out.discontinuity) due = true;
    bool owed = std::any_of(list.begin(), list.end(), [](const auto& held) { return held.owed; });
    if (due && h.drains_taken) {
      // No free drain entry. The entries next has passed wholly are owed, one that next lies
      // inside is cut down to its bytes from next on, and one that next has reached waits.
      for (auto& held : list) {
        held.last = false;
        if (held.owed) continue;
        if (held.end <= current->next) held.owed = true;
        else held.start = std::max(held.start, current->next);
      }
    } else if ((due || owed) && !h.drains_taken) {
      drain(parsed.key, !due, job);
    }
  }
  return out;
}

// Owed segments go first and come back behind next. With nothing else due the drain takes
// them alone, and the other segments stay held as they are. Every frame of a drain that a kept
// pass starts or extends is decided under that pass's rule version, the others under the one
// selected at their re-injection.
void Model::drain(const FlowKey& key, bool owed_alone, std::shared_ptr<const RuleVersion> job) {
  HeldSegments& h = *held_;
  const Config& c = config();
  Segments& held = h.flows[key];
  Segments list, kept;
  uint64_t first_hold = UINT64_MAX;
  for (const auto& segment : held) first_hold = std::min(first_hold, segment.arrival);
  for (auto& segment : held) (owed_alone && !segment.owed ? kept : list).push_back(segment);

  // the segments left behind keep the flow's first-hold tick, and so its timeout
  for (auto& segment : kept) segment.arrival = first_hold;
  held.swap(kept);
  std::stable_sort(list.begin(), list.end(), [](const auto& a, const auto& b) {
    if (a.owed != b.owed) return a.owed;
    if (a.owed) return a.offset != b.offset ? a.offset < b.offset : a.order < b.order;
    if (a.last != b.last) return b.last;
    return a.start != b.start ? a.start < b.start : a.order < b.order;
  });
  h.total -= list.size();
  if (held.empty()) h.holding--;
  for (HeldSegments::Segment& segment : list) {
    segment.last = false;
    std::shared_ptr<const RuleVersion> version = job ? job : segment.kept ? segment.version : nullptr;
    if (lost_at_reinjection(key, segment.frame, segment.packet, segment.copy, version.get())) continue;
    h.reinjections++;
    const Flow* current = flow(key);
    if (current && current->synced && segment.offset > current->next) {
      if (held.empty()) h.holding++;
      segment.arrival = h.now;
      segment.owed = false;
      segment.start = hold_start(held, segment.offset);
      held.push_back(segment);
      h.total++;
      h.holds++;
      keep_version(version);
      count_hold(parse_frame(segment.frame.data(), segment.frame.size(), c));
      keep_version(nullptr);
      continue;
    }

    // A split or tail-hold frame meets the entries held again ahead of it, and may be kept
    // again. It extends its own drain, so it never waits for a drain entry.
    HeldCut cut;
    Parsed parsed = parse_frame(segment.frame.data(), segment.frame.size(), c);
    Segments entries;
    if (current && current->synced) {
      int64_t end = int64_t(segment.offset) + int64_t(parsed.payload_length);
      if (parsed.payload_length) cut = held_cut(held, int64_t(segment.offset), end, int64_t(current->next), false);
      cut.copy = segment.copy;
      Outcome pass;
      keep_version(version);
      bool kept = (cut.kind == HeldCut::Kind::kFailMode || cut.kind == HeldCut::Kind::kTail) &&
                  split(key, segment.frame.data(), segment.frame.size(), segment.packet, segment.order,
                        int64_t(segment.offset), cut, true, true, pass);
      keep_version(nullptr);
      if (kept) continue;
      if (c.track_first_copy) entries = held;
    }
    keep_version(version);
    Outcome again = decide(segment.frame.data(), segment.frame.size(), false, cut);
    keep_version(nullptr);
    again.packet = segment.packet;
    again.reinjected = true;
    again.copy = segment.copy;
    if (c.track_first_copy && h.first.count(key))
      take_scanned(h.first[key], entries, int64_t(segment.offset), segment.frame.data() + parsed.payload_offset, again,
                   segment.packet);
    h.released.push_back(again);
  }

  // a frame kept again by a split pass or tail hold extends the drain
  const Flow* current = flow(key);
  std::shared_ptr<const RuleVersion> extension;
  for (const auto& segment : held)
    if (segment.last && segment.kept) extension = segment.version;
  if (current && std::any_of(held.begin(), held.end(), [&](const auto& segment) {
        return (segment.holds() && segment.start <= current->next) || segment.last;
      }))
    drain(key, false, extension);
}

// Pass 1 of a split resend or a tail hold, for a segment at or over next whose new bytes hold
// entries before a held run (a split) or only the run (a tail). Pass 1 scans up to the nearest
// entry and holds the frame, for a split as an entry from the farthest end of the entries
// before the run up to the run, and for a tail hold with an entry that holds no bytes. With the
// nearest entry at next nothing is scanned and the frame is a plain hold. Each of them needs
// its drain to start at its END and takes the wait rule otherwise. Without a free entry a
// plain hold takes the wait rule too, and a split or tail hold lets the frame win: it is
// scanned from next to its end and the entries it covers come back as old data. Returns false
// with cut changed when the frame is not held.
bool Model::split(const FlowKey& key, const uint8_t* frame, size_t length, uint64_t packet, uint64_t order,
                  int64_t offset, HeldCut& cut, bool reinjected, bool drain_free, Outcome& out) {
  HeldSegments& h = *held_;
  const Config& c = config();
  Segments& list = h.flows[key];
  const Flow* current = flow(key);
  uint64_t next = current->next, nearest = cut.run;
  for (const auto& held : list)
    if (held.holds() && held.start >= next && held.start < cut.run) nearest = std::min(nearest, held.start);
  bool room = list.size() < c.hold_per_flow;
  bool tail = cut.kind == HeldCut::Kind::kTail;
  if (!room) {
    cut.kind = nearest == next ? HeldCut::Kind::kWait : HeldCut::Kind::kWins;
    return false;
  }
  if (!drain_free) {
    cut.kind = HeldCut::Kind::kWait;
    return false;
  }

  HeldCut pass;
  pass.kind = HeldCut::Kind::kSplit;
  pass.to = nearest;
  pass.copy = cut.copy;
  out = decide(frame, length, false, pass);
  out.packet = packet;
  out.held = true;
  out.split = true;
  out.reinjected = reinjected;
  out.copy = cut.copy;
  h.passes.push_back(out);

  HeldSegments::Segment segment;
  segment.packet = packet;
  segment.offset = uint64_t(offset);
  segment.start = tail ? cut.run : cut.from;
  segment.end = cut.run;
  segment.arrival = h.now;
  segment.order = order;
  segment.last = true;
  segment.copy = nearest > next || cut.copy;
  segment.tail = tail;
  segment.kept = segment.copy;
  segment.version = version();
  segment.frame.assign(frame, frame + length);
  if (list.empty()) h.holding++;
  list.push_back(segment);
  h.total++;
  h.holds++;
  return true;
}

void Model::drains_taken(bool taken) {
  if (!held_) held_ = std::make_shared<HeldSegments>();
  held_->drains_taken = taken;
}

void Model::advance(uint64_t tick) {
  if (!held_) held_ = std::make_shared<HeldSegments>();
  HeldSegments& h = *held_;
  const Config& c = config();
  h.now = tick;

  // Hold timeout: owed segments come back first as old data, then the others by distance from
  // next. A copy beyond next takes the fail mode. Under fail open every other copy that is
  // scanned counts as out of order and fail open too, and only the first one scanned carries
  // the discontinuity. A flow that holds only owed segments drains them with no fail mode, and
  // so does a fail-open flow whose nearest segment that is not owed lies at next. There a copy
  // still beyond next when it comes back is held again and waits for a timeout of its own.
  // Under fail closed each re-injected copy dropped at its decision counts TRO_HELD_DROP.
  // With every drain entry taken the FLUSH changes nothing and the flow waits for a later pass.
  // The model's drains take no time, so a FLUSH never meets a running drain of its flow, and
  // the outcome is that of the FLUSH that the design asks for again after the drain.
  for (auto& [key, list] : h.flows) {
    if (list.empty() || c.hold_timeout == 0 || h.drains_taken) continue;
    uint64_t oldest = list.front().arrival;
    for (const auto& segment : list) oldest = std::min(oldest, segment.arrival);
    if (tick - oldest < c.hold_timeout) continue;
    h.last_tick[key] = tick;
    const Flow* known = flow(key);
    bool open = known && !((c.fail_closed_groups >> known->group) & 1);
    uint64_t nearest = UINT64_MAX;
    for (const auto& segment : list)
      if (!segment.owed) nearest = std::min(nearest, segment.start);
    if (nearest == UINT64_MAX || (open && known && nearest <= known->next)) {
      drain(key, nearest == UINT64_MAX);
      continue;
    }
    h.timeouts++;
    std::stable_sort(list.begin(), list.end(), [](const auto& a, const auto& b) {
      if (a.owed != b.owed) return a.owed;
      if (a.owed) return a.offset != b.offset ? a.offset < b.offset : a.order < b.order;
      return a.start != b.start ? a.start < b.start : a.order < b.order;
    });
    bool first = true;
    h.total -= list.size();
    h.holding--;
    for (const auto& segment : list) {
      std::shared_ptr<const RuleVersion> version = segment.kept ? segment.version : nullptr;
      if (lost_at_reinjection(key, segment.frame, segment.packet, segment.copy, version.get())) continue;
      h.reinjections++;
      int copy = open && !segment.owed ? (first ? 1 : 2) : 0;
      keep_version(version);
      Outcome out = decide(segment.frame.data(), segment.frame.size(), false, HeldCut(), copy);
      keep_version(nullptr);
      if (copy && out.scanned && out.new_bytes) first = false;
      if (!open && out.dropped && out.reason == Reason::kFail) h.held_drops++;
      out.packet = segment.packet;
      out.reinjected = true;
      h.released.push_back(out);
    }
    list.clear();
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
