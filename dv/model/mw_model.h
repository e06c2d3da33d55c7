// Transaction-level reference model of Milkweed-DPI
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

namespace mw {

// IPv4 addresses are held IPv4-mapped (::ffff:a.b.c.d), byte 0 first on the wire
using Address = std::array<uint8_t, 16>;

struct FlowKey {
  Address src{};
  Address dst{};
  uint16_t sport = 0;
  uint16_t dport = 0;
  uint8_t proto = 0;

  bool operator<(const FlowKey& other) const;
  bool operator==(const FlowKey& other) const;
  std::string text() const;
};

// parse status, as the PSTAT codes
enum class ParseStatus { kOk, kNonFlow, kError, kHeaderTooLong };

// frame status at END, as the FSTAT codes
enum class FrameStatus { kGood, kMacError, kTruncated, kOversize, kRunt };

struct Parsed {
  ParseStatus status = ParseStatus::kError;
  bool truncated = false;  // IP length beyond the frame
  int ip_version = 0;      // 0 when no IP header was read
  int vlan_count = 0;
  bool fragment = false;
  FlowKey key;
  uint32_t seq = 0;
  uint32_t ack = 0;
  uint8_t tcp_flags = 0;
  size_t payload_offset = 0;
  size_t payload_length = 0;
};

// TCP flag bits
constexpr uint8_t kFin = 0x01;
constexpr uint8_t kSyn = 0x02;
constexpr uint8_t kRst = 0x04;
constexpr uint8_t kPsh = 0x08;
constexpr uint8_t kAck = 0x10;

struct Config;
Parsed parse_frame(const uint8_t* frame, size_t length, const Config& config);

// rule set

struct Content {
  uint32_t id = 0;
  std::vector<uint8_t> bytes;
  bool nocase = false;
  int anchor_class = 4;  // 4, 8 or 16
};

struct HeaderRule {
  uint32_t id = 0;
  int group = 0;  // rule group, selects the fail mode
  Address src{};
  int src_len = 0;
  Address dst{};
  int dst_len = 0;
  uint16_t sport_low = 0;
  uint16_t sport_high = 65535;
  uint16_t dport_low = 0;
  uint16_t dport_high = 65535;
  int proto = -1;  // any
  uint8_t flags = 0;
  uint8_t flags_mask = 0;
};

constexpr int64_t kUnset = -1;

struct ContentRef {
  uint32_t content = 0;
  int64_t offset = kUnset;
  int64_t depth = kUnset;
  int64_t distance = kUnset;
  int64_t within = kUnset;
  bool positional() const;
};

// action bits as in RUL_RULE: verdict in 1:0, alert, mirror
constexpr uint8_t kVerdictMask = 0x3;
constexpr uint8_t kVerdictPass = 0x0;
constexpr uint8_t kVerdictDrop = 0x1;
constexpr uint8_t kVerdictBlock = 0x2;
constexpr uint8_t kActionAlert = 0x4;
constexpr uint8_t kActionMirror = 0x8;
uint8_t combine_actions(uint8_t a, uint8_t b);
// The header-only action mask (bit 0 drop, bit 1 block flow, alert, mirror) as an action: block
// when bit 1 is set, else drop when bit 0 is set
uint8_t header_only_action(uint8_t mask);

// A rule without contents is a header-only action on its header rule. Its drop and block codes
// are bits 0 and 1 of the header rule's action masks, so two such rules may set both.
struct Rule {
  uint32_t id = 0;
  uint8_t action = 0;
  uint32_t header = 0;
  std::vector<ContentRef> contents;
};

struct RuleSet {
  std::map<uint32_t, Content> contents;
  std::map<uint32_t, HeaderRule> headers;
  std::map<uint32_t, Rule> rules;
};

// reads the text format written by dv/gen/mwrules.py, throws std::runtime_error
RuleSet read_rules(const std::string& path);
uint8_t parse_action(const std::string& text);

// registers and the choices the specification leaves open
struct Config {
  size_t min_frame_bytes = 60;
  size_t max_frame_bytes = 9216;
  size_t max_header_bytes = 256;
  bool parse_error_drop = false;    // PARSE_ACTION
  uint16_t fail_closed_groups = 0;  // FAIL_MODE
  size_t header_list_size = 16;
  size_t set_entries = 32;
  size_t tail_bytes = 15;
  int empty_list_group = 0;             // rule group of a flow with no header rule
  bool pending_chains = false;          // strings found across any segment boundary
  bool tail_anchors = false;            // anchors inside the carried tail are looked up again
  bool apply_modifiers = false;         // offset, depth, distance and within checked
  bool within_from_distance = false;    // within counts from previous end plus distance
  bool drop_sequence_scans = true;      // a segment covering the drop sequence is still scanned
  bool blocked_scans = true;            // packets of a blocked flow are scanned and may alert
  bool discontinuity_clears_set = true; // fail open drops the matched set with the tail
  bool keep_modes = true;               // set inserts follow each content's keep mode
  bool serial_offsets = true;           // distance and within in serial 32-bit arithmetic
  bool alert_prefers_content = true;    // a content rule is named before a header-only rule
  size_t chains_per_flow = 4;           // pending chains kept at a segment end
  std::set<uint32_t> shared_contents;   // contents compiled as shared
  bool address_wire_order = true;       // alert record addresses in wire byte order

  // held segments and aging (flow.cc), times in ticks of the model's clock, 0 is never
  bool hold_segments = false;
  size_t hold_per_flow = 4;
  size_t hold_flows = 16384;  // flows holding segments at once
  uint64_t hold_window = 65536;  // a held segment ends less than this beyond next
  uint64_t hold_timeout = 0;
  uint64_t idle_timeout = 0;
  uint64_t close_timeout = 0;
  bool track_first_copy = false;  // keep the first copy of every stream byte (flow.cc)
};

// drop reasons, one per VDT_DROP counter
enum class Reason { kNone, kFrame, kBlocked, kFail, kTcp, kRule, kParse };
const char* reason_name(Reason reason);

// event counter indices, as EVT_* in the register map
namespace evt {
enum : int {
  kPrsFrame = 0, kPrsMacErr = 1, kPrsTrunc = 2, kPrsOversize = 3, kPrsRunt = 4, kPrsParseErr = 5,
  kPrsHdrLong = 6, kPrsNonFlow = 7, kHclHdrOvf = 8, kHclHoMatch = 9, kFlwNew = 12,
  kTroInOrder = 18, kTroRetrans = 19, kTroAnomaly = 20, kTroOoo = 21, kTroFailOpen = 22,
  kTroFailClosed = 23, kTroRst = 24, kTroDropSeq = 25, kVerMatch = 30, kVerChainOvf = 32, kRulEvent = 34,
  kRulCheck = 35, kRulMatch = 36, kRulSetOvf = 37, kVdtPass = 38, kVdtDropRule = 39,
  kVdtDropBlocked = 40, kVdtDropFrame = 41, kVdtDropParse = 42, kVdtDropFail = 43,
  kVdtAlert = 44, kVdtMirror = 45, kVdtDropTcp = 54, kTroHeldErr = 60, kTroHeldCopy = 63, kCount = 64
};
}
// counters the model predicts exactly from the frames alone
bool counter_modelled(int index);
const char* counter_name(int index);

struct Match {
  uint32_t content = 0;
  uint64_t start = 0;  // stream offset of the first byte
  uint32_t length = 0;
  uint64_t last() const { return start + length - 1; }  // the event's end offset
};

struct AlertRecord {
  FlowKey key;
  bool ipv6 = false;
  bool header_only = false;
  bool parse_error = false;
  uint16_t packet_length = 0;
  uint32_t rule = 0;  // header rule ID when header_only
  uint8_t action = 0;
  uint32_t stream_offset = 0;
  // 64 bytes as written to the ring, timestamp bytes zero
  std::array<uint8_t, 64> encode(bool address_wire_order = true) const;
};

// what happens to one frame
struct Outcome {
  uint64_t packet = 0;  // input index, from 0
  uint32_t frame_length = 0;
  bool dropped = false;
  Reason reason = Reason::kNone;
  uint8_t actions = 0;              // rule and header-only actions combined
  uint8_t header_only_actions = 0;  // OR of the matching header rules' action masks
  bool has_flow = false;
  bool scanned = false;
  bool discontinuity = false;
  uint64_t stream_start = 0;  // stream offset of the first scanned byte
  uint32_t new_bytes = 0;     // bytes scanned
  std::vector<Match> matches; // content events, in the order mw_rul takes them
  std::vector<uint32_t> rules;        // content rules matched, in check order
  std::vector<uint32_t> header_only;  // header rules whose actions applied
  bool has_alert = false;
  AlertRecord alert;
  bool held = false;        // waits in the held pool, its outcome comes from released()
  bool reinjected = false;  // a held segment decided at its re-injection
  bool split = false;       // a pass of a split resend or tail hold, scanned up to a held entry and held
  bool copy = false;        // the re-injected copy of a split or tail-hold frame (ST_TRO_COPY), the kept frame
  bool held_copy = false;   // dropped by mw_tro, its new bytes all lie in held entries
  bool carried_mirror = false;  // a mirror verdict of an earlier pass of the frame
  uint32_t epoch = 0;       // epoch of the rule version the frame was decided under, or kept in
  bool kept = false;        // re-injected in a kept job, under the kept pass's epoch (rij_kept)
  bool lost = false;        // a held frame lost at its re-injection, from lost()
  bool mirror() const { return (actions & kActionMirror) || carried_mirror; }
};

struct SetEntry {
  uint32_t content = 0;
  uint64_t start = 0;
  uint64_t last = 0;
};

// one contiguous piece of a flow's scanned stream
struct Run {
  uint64_t start = 0;
  std::vector<uint8_t> bytes;
  uint64_t end() const { return start + bytes.size(); }
};

// a string left open at a segment end, by its start and anchor class (case twins share one)
struct ChainKey {
  uint64_t start = 0;
  int anchor_class = 4;
  bool operator<(const ChainKey& other) const;
  bool operator==(const ChainKey& other) const;
};

// contents by anchor class and folded anchor, for the pending-chain search
struct AnchorIndex {
  std::map<std::pair<int, std::string>, std::vector<uint32_t>> by_anchor;
  size_t longest = 0;
  void build(const RuleSet& rules);
};

struct Flow {
  FlowKey key;
  bool tcp = false;
  bool synced = false;
  uint32_t base_seq = 0;  // sequence number of stream offset 0
  uint64_t next = 0;      // next expected stream offset
  bool anomaly = false;
  bool fin = false;
  bool rst = false;
  bool blocked = false;
  bool drop_valid = false;
  uint64_t drop_offset = 0;
  uint32_t epoch = 0;
  bool header_overflow = false;
  bool listed = true;  // false after a bad first frame inserted the flow
  std::vector<uint32_t> header_list;
  int group = 0;
  std::vector<SetEntry> set;
  std::vector<Run> runs;       // TCP stream, or every datagram of a UDP flow from offset 0
  std::vector<Match> matches;  // every content event, in order
  std::vector<ChainKey> chains;  // pending chains after the last scanned segment
  bool wrapped = false;  // the stream has passed 4 GiB
  bool high = false;     // the last scanned byte lies in the upper half of the 32-bit offsets
  // mw_vdt's carry of a kept split frame, from its passes to its copy's last pass
  bool carry_mirror = false;
  bool carry_drop = false;  // a pass dropped by rule
  bool carry_fail = false;  // set or chain overflow under fail closed
};

// How the matched-content set keeps the occurrences of one content, derived from the rules
// that use the set: those with two or more contents or with modifiers
enum class Keep { kNone, kFirst, kLast, kEvery };
struct KeepMode {
  Keep keep = Keep::kNone;
  bool header_valid = false;  // every such rule has this header ID
  uint32_t header = 0;
  bool limit_valid = false;   // an occurrence ending beyond the limit can never pass
  uint64_t limit = 0;
};
std::map<uint32_t, KeepMode> keep_modes(const RuleSet& rules);

// Pending chains of a scanned segment (bytes base to the run's end are new): drops the matches
// that would need a chain the flow no longer has, then replaces the flow's chains with those open
// at the new end, in start order. Returns the number of open chains found before the limit.
size_t pending_chains(const RuleSet& rules, const AnchorIndex& index, Flow& flow, const Run& run, size_t base,
                      std::vector<Match>& found, size_t limit);
struct HeldSegments;
struct RuleVersion;

// What a flow's held entries make of a segment's decision (flow.cc). A copy has all its new
// bytes in held entries and is dropped unscanned. A tail reaches a held run with new bytes
// before it and is held as a tail hold. A gap that cannot be held takes the fail mode, which
// drops it when its group fails closed and otherwise scans from `from` to the segment end. A
// split over entries before the run is found as the fail mode too and turned into a split
// pass, or into the frame winning (scanned from next to its end as an overlap) when no entry
// is free. A wait drops a segment that cannot be held or whose drain cannot start. A split
// scans from next up to the first held entry (to) and holds the frame, whose verdict comes
// from its copy's last pass.
struct HeldCut {
  enum class Kind { kNone, kCopy, kTail, kFailMode, kWait, kSplit, kWins };
  Kind kind = Kind::kNone;
  uint64_t from = 0;
  uint64_t to = 0;
  uint64_t run = 0;   // start of the held run that reaches the segment end, or the end
  bool copy = false;  // the START carries ST_TRO_COPY
};

// the first copy of a stream byte that arrived in a good frame, and the frame's input index
struct FirstByte {
  uint8_t value = 0;
  uint64_t packet = 0;
};

class Model {
 public:
  explicit Model(const Config& config = Config());
  ~Model();

  // a new rule version, taken by frames given after this call
  void load_rules(const RuleSet& rules);
  const RuleSet& rules() const;
  // Selects the rule version of one epoch stamp, built once per epoch, for frames stamped out of
  // step with the order they are given in. A flow whose stored epoch differs from the selected
  // one drops its set and chains as at a swap.
  void use_version(const RuleSet& rules, uint32_t epoch);
  // called with the frame at each decision, before the rules are read, so that a held frame
  // decided at its re-injection can select the version of its new stamp
  void on_decide(std::function<void(const uint8_t* frame, size_t length)> hook);
  // True while the hook is called for a frame of a kept job, the drain that a kept pass starts
  // or extends (pass 1 of a split resend or tail hold, or a copy split or held again). The model
  // decides every frame of the job, held frames ahead of the copy included, under the rule
  // version and epoch of that pass, whatever the hook selects, and sets Outcome::kept. Frames
  // of other drains take the version selected at their re-injection.
  bool deciding_kept() const;

  // one ingress frame, without FCS
  Outcome packet(const uint8_t* frame, size_t length, bool mac_error = false);
  // a good frame of a flow the model does not know, whose flow lookup ended in a DRAM error
  // response (FLW_DRAM_ERR), so that it has no slot and its flow is not inserted
  Outcome packet_without_context(const uint8_t* frame, size_t length);

  // outcomes of held segments decided since the last call, in the order mw_tro decides them
  std::vector<Outcome> released();
  // Passes of split resends made since the last call, in decision order, the first pass
  // (also returned by packet) included. Each scans and may alert, and none decides its frame.
  std::vector<Outcome> split_passes();
  // the model's clock: hold timeouts and then aging at this tick
  void advance(uint64_t tick);
  size_t held() const;
  // holds made (re-injected frames held again included) and frames re-injected, since the start
  uint64_t holds_made() const;
  uint64_t reinjections() const;
  // hold timeouts that took the fail mode (TRO_HOLD_TIMEOUT) and re-injected frames of
  // fail-closed timeouts dropped at their decision (TRO_HELD_DROP)
  uint64_t hold_timeouts() const;
  uint64_t held_drops() const;
  // Held frames lost to DRAM error responses (on a hold-move write or a re-injection read).
  // lose_held marks the next re-injection of a held frame of the flow with this TCP sequence
  // number, held now or later. The copy of a split resend or tail hold is held and re-injected
  // within the packet() call of the resend, so its mark must be made before. The predicate of
  // on_reinject is asked at every re-injection that no mark takes, true for a lost frame. A
  // lost frame is never decided or held again: released() gives no outcome for it, TRO_HELD_ERR
  // counts it and TRO_REINJ does not, and the flow goes on from its first byte.
  void lose_held(const FlowKey& key, uint32_t tcp_seq);
  void on_reinject(std::function<bool(const uint8_t* frame, size_t length)> lost);
  // Frames lost since the last call, in the order mw_tro would have decided them. A lost frame
  // of a kept job has kept and its epoch, and the kept frame itself (held_lost_valid) has copy.
  std::vector<Outcome> lost();
  // frames lost since the start, so holds_made() - reinjections() - held_lost() == held()
  uint64_t held_lost() const;
  // With track_first_copy, the bytes of a flow's stream by stream offset as they first arrived,
  // whatever was held, trimmed or scanned. It is what first copy wins must scan. Held bytes
  // that a later frame scans (fail open through a held run, or a split resend or tail hold
  // without a free entry) take that frame's copy.
  const std::map<uint64_t, FirstByte>* first_copy(const FlowKey& key) const;
  // counts a hold the model did not make, of a segment held while its flow's drain waited for
  // a drain entry (the counts of the hold alone, the segment's decision stays as it was)
  void count_late_hold(const uint8_t* frame, size_t length);
  // The model has no timing, so a test that has made sure every drain entry of the design is
  // taken says so here. Until it is lifted, a drain that a frame or a hold timeout would start
  // is owed instead, as in mw_tro when no drain entry is free.
  void drains_taken(bool taken);

  const Flow* flow(const FlowKey& key) const;
  // Starts a synced TCP flow that has scanned nothing at stream offset `offset`, as a context
  // with its base sequence number moved back would. False when the flow is not in that state.
  bool move_stream(const FlowKey& key, uint64_t offset);
  // Moves the next byte of a synced TCP flow forward to stream offset `offset`, keeping its set
  // and wrap bits, as a context whose base sequence number is moved back between two packets
  // would. False when the flow is not synced or the offset lies behind its next byte.
  bool jump_stream(const FlowKey& key, uint64_t offset);
  std::vector<const Flow*> flows() const;
  const std::array<uint64_t, evt::kCount>& counters() const;
  Config& config();

  // a match event as mw_ver reports it (content and the offset of its last byte) holds in the
  // flow's scanned stream, or in its latest datagram for UDP
  bool match_holds(const FlowKey& key, uint32_t content, uint64_t last) const;

  // header rules matching a parsed frame, ascending (with or without TCP flags)
  std::vector<uint32_t> header_matches(const Parsed& parsed, bool with_flags) const;

 private:
  Outcome decide(const uint8_t* frame, size_t length, bool mac_error, const HeldCut& cut = HeldCut(),
                 int timeout_copy = 0);
  bool forget(const FlowKey& key);
  void classify(const Parsed& parsed, Outcome& out);
  void count_hold(const Parsed& parsed);
  void drain(const FlowKey& key, bool owed_alone, std::shared_ptr<const RuleVersion> job = nullptr);
  bool split(const FlowKey& key, const uint8_t* frame, size_t length, uint64_t packet, uint64_t order, int64_t offset,
             HeldCut& cut, bool reinjected, bool drain_free, Outcome& out);
  bool lost_at_reinjection(const FlowKey& key, const std::vector<uint8_t>& frame, uint64_t packet, bool copy,
                           const RuleVersion* version);
  void count_lost();
  // the rule version decisions take now, and the one the frames of a kept job take until cleared
  std::shared_ptr<const RuleVersion> version() const;
  void keep_version(std::shared_ptr<const RuleVersion> version);
  static uint32_t version_epoch(const RuleVersion& version);
  struct State;
  std::unique_ptr<State> state_;
  std::shared_ptr<HeldSegments> held_;
};

// invariant helpers: bytes of a flow's stream (false where not scanned), and a
// content compared with bytes under its case rule
bool stream_bytes(const Flow& flow, uint64_t start, size_t length, std::vector<uint8_t>& bytes);
bool content_equal(const Content& content, const uint8_t* bytes, size_t length);

// classic pcap, either byte order, micro- or nanosecond
struct PcapRecord {
  uint64_t time_ns = 0;
  std::vector<uint8_t> frame;
};
std::vector<PcapRecord> read_pcap(const std::string& path);

}  // namespace mw
