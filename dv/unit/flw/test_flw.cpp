// mw_flw unit testbench: DRAM model, downstream model with an EVICT responder, scoreboards
//
// The bucket table reference (RefTable) is a scoreboard of flow placement, written apart
// from the RTL structure; the block as a whole is checked against the model in dv/model.

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../common/bits.h"
#include "../../model/ref/mw_ref_crc.h"
#include "Vmw_flw.h"
#include "verilated.h"

namespace {

// Sizes the test is built with (see unit.mk)
#ifndef FLW_SLOTS
#define FLW_SLOTS 32
#endif
#ifndef FLW_STASH
#define FLW_STASH 4
#endif
#ifndef FLW_PARK
#define FLW_PARK 16
#endif
constexpr int kSlots = FLW_SLOTS;
constexpr int kStash = FLW_STASH;
constexpr int kParkEntries = FLW_PARK;
constexpr int kRbufBeats = 64;
constexpr int kBurst = 12;

// Record types and START/END fields
constexpr int kStart = 0, kEnd = 1, kFill = 2, kEvict = 3, kFlush = 4;
constexpr int kFlushHoldTimeout = 0;
constexpr int kHandleLsb = 0, kEpochLsb = 19, kPstatLsb = 27, kFlowPktLsb = 30, kKeyLsb = 32;
constexpr int kKeyW = 297, kHash1Lsb = 384, kHash2Lsb = 416, kFlwStatLsb = 712;
constexpr int kNewFlowLsb = 785, kEpochChgLsb = 786, kEnStatusLsb = 18;
constexpr int kFlwHit = 0, kFlwFilled = 1, kFlwNew = 2, kFlwFull = 3, kFlwDramErr = 4,
              kFlwNone = 5;

// Context fields
constexpr int kCxHeldValid = 631;
constexpr int kCxValid = 297, kCxEpoch = 298, kCxRgroup = 306, kCxCount = 532, kCxSetCnt = 1004;

constexpr uint64_t kDirBase = 0x100000, kCtxBase = 0x200000, kSetBase = 0x400000;
constexpr uint64_t kStashBase = 0x800000;

using Words = std::vector<uint32_t>;

using mw_bits::get;
using mw_bits::put;

void copy_bits(uint32_t* dst, int dlsb, const uint32_t* src, int slsb, int width) {
  for (int i = 0; i < width; i++) put(dst, dlsb + i, 1, get(src, slsb + i, 1));
}

bool same_bits(const uint32_t* a, int alsb, const uint32_t* b, int blsb, int width) {
  for (int i = 0; i < width; i++)
    if (get(a, alsb + i, 1) != get(b, blsb + i, 1)) return false;
  return true;
}

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

struct Flow {
  Words key = Words(10, 0);
  uint32_t hash1 = 0, hash2 = 0, fingerprint = 0, set = 0;
  int bucket_a = 0, bucket_b = 0;
  // reference state
  bool in_table = false;
  int index = -1;
  uint32_t count = 0;
  int epoch = 0;
  int set_count = 0;
  int rgroup = 0;  // a static field of another unit, changed only with ev_static_dirty
  uint32_t next_in = 0, next_out = 0;
  uint64_t active_tick = 0;  // tick of its last good END or FILL
};

// Independent bucket table: two candidate buckets, insert into the emptier, first free way,
// then the stash, whose entries take the flow indices just above the table
struct RefTable {
  int buckets = 0;
  std::vector<std::array<int, 4>> way;
  std::vector<int> stash;
  std::vector<int> stash_entry;
  void clear(int b) {
    buckets = b;
    way.assign(b, {-1, -1, -1, -1});
    stash.clear();
    stash_entry.clear();
  }
  int used(int b) const {
    int n = 0;
    for (int w = 0; w < 4; w++) n += (way[b][w] >= 0);
    return n;
  }
  bool full(const Flow& f) const {
    return used(f.bucket_a) == 4 && used(f.bucket_b) == 4 && (int)stash.size() == kStash;
  }
  // Stash entries are taken in the order handlers reach their insert, which FILLs need not
  // follow, so any free entry is accepted for a flow whose two buckets are full
  int insert(int id, const Flow& f, int seen) {
    if (used(f.bucket_a) == 4 && used(f.bucket_b) == 4) {
      if ((int)stash.size() == kStash) return -1;
      int entry = seen - buckets * 4;
      if (entry < 0 || entry >= kStash) return -1;
      for (int other : stash_entry)
        if (other == entry) return -1;
      stash.push_back(id);
      stash_entry.push_back(entry);
      return seen;
    }
    int b = (used(f.bucket_b) < used(f.bucket_a)) ? f.bucket_b : f.bucket_a;
    for (int w = 0; w < 4; w++) {
      if (way[b][w] < 0) {
        way[b][w] = id;
        return b * 4 + w;
      }
    }
    return -1;
  }
};

struct Packet {
  int flow = -1;  // -1: not a flow packet
  uint32_t seq = 0;
  int epoch = 0;
  bool good = true;
  uint64_t taken_at = 0;      // cycle its START was taken
  bool missing = false;       // its flow was not cached when it was taken, or was evicted since
  bool during_drain = false;  // taken between its flow's DRAIN_MARK and DRAIN_END
  Words start = Words(32, 0);
  Words end = Words(32, 0);
};

struct ReadReq {
  uint64_t addr;
  int beats;
  int tag;
  uint64_t ready_at;
  uint64_t write_seq;  // writes issued before this read
  bool err;
  uint64_t issued = 0;
  int sent = 0;
  std::vector<std::array<uint32_t, 16>> data;
};

struct WriteReq {
  uint64_t addr;
  int beats;
  int tag;
  uint64_t seq;
  uint64_t issued = 0;
  int got = 0;
  std::vector<std::array<uint32_t, 16>> data;
  uint64_t done_at = 0;
  bool performed = false;
  std::vector<int> moved_back;  // stash flows whose entry is free at this write's B
};

struct EvEntry {
  uint64_t ready_at;
  int flow_index;
  int slot;
  Words ctx;
  bool static_dirty;
};

struct Slot {
  bool valid = false;
  int flow = -1;
  int index = -1;
  bool first = false;
  bool first_new = false;
  Words ctx = Words(32, 0);
};

struct Config {
  std::string name;
  uint32_t seed;
  int buckets_log2;
  int flows;
  int packets;
  int backpressure;    // percent of cycles dn_ready is low
  int read_errors;     // per mille of reads with an error response
  uint64_t reset_at;   // 0: none
  bool single_flow;
  bool line_rate;      // back-to-back hits, no gaps, no backpressure; measures the rate
  int mem_stall = 15;  // percent of cycles a DRAM request channel is not ready
  int latency = 60;    // read latency spread above 1 cycle
  int b_delay = 0;     // fixed extra delay of every B response
  int wb_b_delay = 0;  // further delay of write-back B responses only
  bool fixed_latency = false;  // every read due exactly `latency` cycles after it is taken
  bool insert_burst = false;   // scripted new-flow burst behind waiting re-fetches
  bool fill_park = false;      // every park credit must be in use at some point
  int drains = 0;              // percent of good ENDs with a slot that start a drain
  int flushes = 0;             // mean cycles between FLUSH requests, 0 for none
  int aging = 0;               // buckets visited per tick, 0 for no aging
  bool relocate = false;       // no flow has set lines, and relocations must replace table-full
  int idle_ticks = 8;          // idle timeout of aging, ticks of 64 cycles
  bool gen_wrap = false;       // scripted: one handler recycled until its generation wraps
  bool mark_release = false;   // scripted: a drain would start while an ended one releases
};

class Bench {
 public:
  explicit Bench(const Config& c) : cfg(c), rng(c.seed) {
    ctx = std::make_unique<VerilatedContext>();
    ctx->randReset(2);
    ctx->randSeed((int)c.seed);
    top = std::make_unique<Vmw_flw>(ctx.get());
  }

  int run();

 private:
  Config cfg;
  std::mt19937 rng;
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vmw_flw> top;
  uint64_t now = 0;
  int errors = 0;

  std::vector<Flow> flows;
  RefTable ref;
  std::map<int, Packet> inflight;  // by handle
  int next_handle = 0;
  int injected = 0, delivered = 0, fills = 0, evicts = 0, fulls = 0, dram_errs = 0;
  int news = 0, hits = 0, filled = 0, stg_checked = 0;
  std::map<std::string, int> flow_by_key;

  // driver
  int drv_state = 0;  // 0 idle, 1 START offered, 2 gap, 3 END offered
  int credits = 0;    // park credits held on the mw_prs side
  // mw_tro's side of the decision channel: one DRAIN_PASS per START that left with a slot,
  // sent some cycles after its END, and the STARTs per slot still without one
  struct Message {
    uint64_t ready_at;
    int kind;  // 0 PASS, 1 MARK, 2 END
    int slot;
    int flow;
  };
  std::deque<Message> passq;
  std::vector<int> slot_inflight = std::vector<int>(kSlots, 0);
  uint64_t pass_last = 0;
  // Drains: the flow draining in each slot (-1 for none), when each drain ends, and counts
  std::vector<int> slot_draining = std::vector<int>(kSlots, -1);
  std::multimap<uint64_t, int> drain_ends;
  std::map<int, uint64_t> drain_marked_at;  // by flow
  int drains_started = 0, drain_held = 0;
  // marks whose handler mw_flw has not reported free yet, and drains that waited for that
  int marks_out = 0, drains_waited = 0;
  // cycles from a DRAIN_MARK on the port to its decision in the lookup when it waits for
  // nothing but the packets and operations ahead of it
  static constexpr uint64_t kMarkSettle = 40;
  // drains at a time, as mw_tro's drain entries allow; unit.mk holds back as many handlers
  static constexpr int kDrainEntries = 1;
  int least_credits = 1 << 30;
  bool credits_loaded = false;
  int drv_gap = 0;
  int drv_handle = -1;
  int epoch_now = 0;

  // downstream
  std::vector<Slot> slots = std::vector<Slot>(kSlots);
  bool dn_open = false;
  int cur_handle = -1, cur_status = 0, cur_slot = 0;
  std::deque<EvEntry> evq;
  // Staged lines taken downstream: (cycle due, handler), as mw_rul reports them
  std::deque<std::pair<uint64_t, int>> stage_done;
  std::map<int, std::vector<std::pair<int, std::array<uint32_t, 16>>>> stg;

  // DRAM
  std::map<uint64_t, std::array<uint32_t, 16>> mem;
  std::deque<ReadReq> reads;  // accepted, not finished
  std::deque<WriteReq> writes;
  std::deque<std::pair<std::array<uint32_t, 16>, bool>> wbeats;
  uint64_t write_seq = 0;
  int credit = kRbufBeats;
  std::map<int, int> ctx_fetch;  // flow index -> reads in flight

  // mw_tro's side of the FLUSH channel: one request at a time, held until taken, then
  // answered by exactly one FLUSH record
  bool flush_offered = false, flush_taken = false;
  int flush_index = 0;
  uint64_t flush_next_at = 0;
  int flush_cases[4] = {0, 0, 0, 0};  // cached, not cached, bucket of a miss, after reset
  int flush_answered = 0;
  void pick_flush();

  // Aging: ways cleared in the DRAM directory leave the bucket table, and each must belong to
  // a flow that has been idle for the idle timeout
  int aged = 0, moved = 0, relocated = 0;
  uint64_t stash_full_until = 0;  // last cycle the stash was full

  // What keeps a resident in place during a relocation, as seen from outside: the DRAM
  // accesses that name a bucket (a handler or visit that holds it), the packets of flows that
  // missed, held FLUSH requests, the last cycle a bucket was full, and the last cycle a flow
  // index had an EVICT or write-back outstanding or a read error
  struct Hold {
    uint64_t from, to;
    int tag;               // -1 for a hold without a DRAM tag
    uint64_t next_read;    // first read of the tag after the hold, 0 for none yet
  };
  std::vector<std::deque<Hold>> bucket_hold;
  std::vector<uint64_t> bucket_full_at, dir_read_at, dir_error_at;
  std::vector<int> dir_read_tag;
  std::map<int, uint64_t> index_busy_at;
  std::map<int, int> writeback_due;  // EVICTs of a flow index whose write-back is still to come
  uint64_t flush_from = 0;
  int bucket_of(uint64_t addr) const {
    if (addr >= kDirBase && addr < kDirBase + 64 * (uint64_t)ref.buckets) return (int)((addr - kDirBase) / 64);
    if (addr >= kCtxBase && addr < kSetBase && ((addr - kCtxBase) >> 7) < 4 * (uint64_t)ref.buckets)
      return (int)((addr - kCtxBase) >> 9);
    return -1;
  }
  void hold_bucket(int b, uint64_t from, uint64_t to, int tag) {
    if (b < 0) return;
    auto& q = bucket_hold[b];
    // accesses of one handler to a bucket close together are one hold
    for (auto it = q.rbegin(); tag >= 0 && it != q.rend(); ++it)
      if (it->tag == tag && it->to + 300 >= from) {
        it->to = std::max(it->to, to);
        it->next_read = 0;
        return;
      }
    q.push_back({from, to, tag, 0});
    while (!q.empty() && q.front().to + 20000 < now) q.pop_front();
  }
  void clear_way(int b, int w) {
    if (ref.used(b) == 4) bucket_full_at[b] = now;
    writeback_due.erase(b * 4 + w);
    ref.way[b][w] = -1;
  }
  bool held_by_other(int b, uint64_t from, int own_tag, int own_flow);
  bool full_allowed(const Packet& p);
  uint64_t tick_now() const { return now >> 6; }
  void sync_bucket(int b, WriteReq& w);
  void age_way(int b, int w);

  uint64_t last_progress = 0;
  int stash_found = 0;
  int wb_both = 0, wb_volatile = 0;
  std::array<int, 8> evt_count{};

  int fetch_index(uint64_t addr) {
    if (addr >= kCtxBase && addr < kSetBase) return (int)((addr - kCtxBase) >> 7);
    if (addr >= kStashBase) return (4 << cfg.buckets_log2) + (int)((addr - kStashBase) >> 7);
    return -1;
  }
  uint64_t rate_from = 0, rate_to = 0;
  uint64_t reset_release = 0;
  bool was_init = false;

  bool rnd(int percent) { return (int)(rng() % 100) < percent; }

  void fail(const char* what, long a = 0, long b = 0) {
    if (errors < 20) std::printf("  [%s] cycle %lu: %s (%ld, %ld)\n", cfg.name.c_str(),
                                 (unsigned long)now, what, a, b);
    errors++;
  }

  std::string key_str(const uint32_t* w, int lsb) {
    std::string s;
    for (int i = 0; i < kKeyW; i += 32) {
      char buf[12];
      std::snprintf(buf, sizeof buf, "%08x", (unsigned)get(w, lsb + i, std::min(32, kKeyW - i)));
      s += buf;
    }
    return s;
  }

  std::array<uint32_t, 16> line_init(uint64_t addr) {
    std::array<uint32_t, 16> l{};
    for (int i = 0; i < 16; i++) l[i] = (uint32_t)mix(addr * 16 + i + 0x5bd1e995);
    return l;
  }
  std::array<uint32_t, 16>& line(uint64_t addr) {
    auto it = mem.find(addr);
    if (it == mem.end()) it = mem.emplace(addr, line_init(addr)).first;
    return it->second;
  }

  void make_flows();
  void check_directory();
  void reset_models();
  void tick();
  void drive_inputs();
  void sample_outputs();
  void on_record();
  void dram_step();
  void new_packet(Packet& p, int forced_flow = -1);

  // New-flow burst: flows of two cache sets first, re-fetches of the two evicted ones, then
  // a burst of unrelated new flows, timed from its first START in to its last START out
  std::vector<int> warm_flows, burst_flows, evicted_flows;
  size_t warm_sent = 0, refetch_sent = 0, burst_sent = 0;
  uint64_t refetch_at = 0, burst_start = 0, burst_end = 0;
  std::map<int, bool> burst_handles;
  std::vector<int> refetch_handles;
  int burst_out = 0;
  bool refetch_waited = true;
  void plan_burst();
  int burst_next();

  // Generation wrap: flow 0 misses alone, so handler 0 names its way, then kWrapRounds new
  // flows of other cache sets miss one at a time and each recycles handler 0. The last of
  // them is still waiting for DRAM when flow 0 sends again, and that packet must leave as a
  // hit, before the last flow's FILL.
  static constexpr int kWrapRounds = 16;
  std::vector<int> wrap_flows;
  size_t wrap_sent = 0;
  uint64_t wrap_idle_at = 0;
  int wrap_probe = -1;
  bool wrap_fill_seen = false;
  bool wrap_probe_out = false;
  bool wrap_probe_late = false;
  void plan_wrap();
  int wrap_next();

  // Drain release: flows A and B are cached, seven new flows of other sets take every
  // handler that misses may take and keep it until their directory write's late B, and A
  // drains with eight packets on its list. Right after A's DRAIN_END, while those packets
  // are still being released, B sends packets whose good ENDs would start a drain of B.
  int release_a = 0, release_b = -1, release_step = 0, release_count = 0;
  std::vector<int> release_misses;
  uint64_t release_at = 0;
  bool release_a_marked = false;
  void plan_release();
  int release_next();
};

void Bench::plan_release() {
  for (int id = 1; id < cfg.flows && release_b < 0; id++)
    if (flows[id].set != flows[release_a].set) release_b = id;
  for (int id = 1; id < cfg.flows && release_misses.size() < 7; id++)
    if (id != release_b && flows[id].set != flows[release_a].set && flows[id].set != flows[release_b].set)
      release_misses.push_back(id);
  if (release_b < 0 || release_misses.size() < 7) fail("release flows not found", (long)release_misses.size());
}

// Flow of the next START, -1 to hold
int Bench::release_next() {
  switch (release_step) {
    case 0:
      release_step = 1;
      return release_a;
    case 1:
      release_step = 2;
      return release_b;
    case 2:
      if (!(inflight.empty() && writes.empty() && reads.empty())) {
        release_at = now;
        return -1;
      }
      if (now < release_at + 100) return -1;
      release_step = 3;
      [[fallthrough]];
    case 3:
      if (release_count == 7) return -1;
      if (++release_count == 7) {
        release_step = 4;
        release_at = now;
      }
      return release_misses[release_count - 1];
    case 4:
      if (now < release_at + 200) return -1;
      release_step = 5;
      release_count = 0;
      return release_a;
    case 5:
      // the eight packets follow once the mark has been applied
      if (!drain_marked_at.count(release_a) || now < drain_marked_at[release_a] + 60) return -1;
      if (++release_count == 8) release_step = 6;
      return release_a;
    case 6:
      if (drain_marked_at.count(release_a)) return -1;
      release_step = 7;
      [[fallthrough]];
    default:
      return release_b;
  }
}

void Bench::plan_wrap() {
  wrap_flows.push_back(0);
  for (int id = 1; id < cfg.flows && (int)wrap_flows.size() <= kWrapRounds; id++)
    if (flows[id].set != flows[0].set) wrap_flows.push_back(id);
  if ((int)wrap_flows.size() <= kWrapRounds) fail("wrap flows not found", (long)wrap_flows.size());
}

// Flow of the next START, -1 to hold. Each miss but the last goes in only once the unit has
// been idle for 400 cycles, so its handler is freed before the next one is taken.
int Bench::wrap_next() {
  if (wrap_sent < wrap_flows.size()) {
    if (!(inflight.empty() && writes.empty() && reads.empty())) {
      wrap_idle_at = now;
      return -1;
    }
    if (now < wrap_idle_at + 400) return -1;
    return wrap_flows[wrap_sent++];
  }
  if (wrap_sent == wrap_flows.size()) {
    wrap_sent++;
    wrap_probe = next_handle & 0xfff;
    return 0;
  }
  return -1;
}

void Bench::make_flows() {
  flows.clear();
  flow_by_key.clear();
  for (int i = 0; i < cfg.flows; i++) {
    Flow f;
    mw_ref::FlowKey k;
    k.ipv6 = rnd(30);
    if (k.ipv6) {
      for (auto& b : k.src) b = (uint8_t)rng();
      for (auto& b : k.dst) b = (uint8_t)rng();
    } else {
      k.src = mw_ref::ipv4_mapped((uint8_t)rng(), (uint8_t)rng(), (uint8_t)rng(), (uint8_t)rng());
      k.dst = mw_ref::ipv4_mapped((uint8_t)rng(), (uint8_t)rng(), (uint8_t)rng(), (uint8_t)rng());
    }
    k.sport = (uint16_t)rng();
    k.dport = (uint16_t)rng();
    k.proto = rnd(70) ? 6 : 17;
    std::vector<uint32_t> words = mw_ref::key_words(k);
    for (size_t w = 0; w < words.size(); w++) f.key[w] = words[w];
    mw_ref::FlowHashes h = mw_ref::flow_hashes(k, cfg.buckets_log2, kSlots);
    f.hash1 = h.hash1;
    f.hash2 = h.hash2;
    f.fingerprint = h.fingerprint;
    f.set = h.set;
    f.bucket_a = (int)h.bucket_a;
    f.bucket_b = (int)h.bucket_b;
    // With aging, half the flows have no matched-set lines, so that stash flows can move back
    f.set_count = cfg.relocate || (cfg.aging > 0 && (i % 2) == 0) ? 0 : (int)(mix(i + 77) % 33);
    flow_by_key[key_str(f.key.data(), 0)] = i;
    flows.push_back(f);
  }
  ref.clear(1 << cfg.buckets_log2);
  bucket_hold.assign(ref.buckets, {});
  bucket_full_at.assign(ref.buckets, 0);
  dir_read_at.assign(ref.buckets, 0);
  dir_error_at.assign(ref.buckets, 0);
  dir_read_tag.assign(ref.buckets, -1);
  index_busy_at.clear();
  writeback_due.clear();
}

// The directory in DRAM against the bucket table: way valid, fingerprint and cache set of
// every flow in the table, and the overflow mark of every stashed flow's first bucket
void Bench::check_directory() {
  for (int b = 0; b < ref.buckets; b++) {
    auto& l = line(kDirBase + 64 * (uint64_t)b);
    for (int w = 0; w < 4; w++) {
      int id = ref.way[b][w];
      bool valid = get(l.data(), w * 44, 1);
      if (id < 0) {
        if (valid) fail("directory way valid without a flow", b * 4 + w);
        continue;
      }
      if (!valid || get(l.data(), w * 44 + 1, 32) != flows[id].fingerprint ||
          get(l.data(), w * 44 + 33, 11) != flows[id].set)
        fail("directory way content", b * 4 + w, id);
    }
  }
  for (int id : ref.stash)
    if (!get(line(kDirBase + 64 * (uint64_t)flows[id].bucket_a).data(), 176, 1))
      fail("stashed flow without an overflow mark", id);
}

void Bench::sync_bucket(int b, WriteReq& req) {
  auto& l = line(kDirBase + 64 * (uint64_t)b);
  // A free way that turns valid with the fingerprint of a table flow from its other bucket is
  // that flow relocated, at its new flow index. Its old way is free for the new flow.
  for (int w = 0; w < 4; w++) {
    if (ref.way[b][w] >= 0 || !get(l.data(), w * 44, 1)) continue;
    for (int id = 0; id < (int)flows.size(); id++) {
      Flow& f = flows[id];
      if (!f.in_table || f.index < 0 || f.index / 4 == b || f.index >= ref.buckets * 4) continue;
      if ((f.bucket_a != b && f.bucket_b != b) || get(l.data(), w * 44 + 1, 32) != f.fingerprint)
        continue;
      for (auto& sl : slots)
        if (sl.valid && sl.flow == id) fail("relocated flow cached", id);
      if (f.set_count != 0) fail("relocated flow with set lines", id);
      if (get(l.data(), 177 + w * 22, 22) != (uint32_t)(f.index / 4))
        fail("relocated flow without its other bucket", id, f.index / 4);
      if (std::getenv("FLW_DEBUG"))
        std::printf("    %lu relocated flow %d from %d to %d\n", (unsigned long)now, id, f.index, b * 4 + w);
      clear_way(f.index / 4, f.index % 4);
      ref.way[b][w] = id;
      f.index = b * 4 + w;
      relocated++;
      break;
    }
  }
  if (cfg.aging == 0) return;
  for (int w = 0; w < 4; w++) {
    int id = ref.way[b][w];
    // A way whose fingerprint changed lost its flow and took another, a stash flow moved back
    if (id >= 0 && get(l.data(), w * 44, 1) &&
        get(l.data(), w * 44 + 1, 32) != flows[id].fingerprint) {
      age_way(b, w);
      id = -1;
    }
    // A way that turns valid with the fingerprint of a stash flow of this bucket is that flow
    // moved back, at its new flow index
    if (id < 0 && get(l.data(), w * 44, 1)) {
      for (size_t k = 0; k < ref.stash.size(); k++) {
        Flow& f = flows[ref.stash[k]];
        if ((f.bucket_a != b && f.bucket_b != b) || get(l.data(), w * 44 + 1, 32) != f.fingerprint)
          continue;
        for (auto& sl : slots)
          if (sl.valid && sl.flow == ref.stash[k]) fail("stash flow moved back while cached", ref.stash[k]);
        ref.way[b][w] = ref.stash[k];
        if (std::getenv("FLW_DEBUG"))
          std::printf("    %lu moved back flow %d from %d to %d\n", (unsigned long)now, ref.stash[k], f.index,
                      b * 4 + w);
        f.index = b * 4 + w;
        req.moved_back.push_back(ref.stash[k]);
        moved++;
        break;
      }
      continue;
    }
    if (id < 0 || get(l.data(), w * 44, 1)) continue;
    age_way(b, w);
  }
}

// Another handler, visit or FLUSH held bucket b at some cycle from `from` on
bool Bench::held_by_other(int b, uint64_t from, int own_tag, int own_flow) {
  for (auto& h : bucket_hold[b]) {
    if (h.tag == own_tag) continue;
    if (h.to + 16 >= from) return true;
    // A visit keeps its bucket after its last access while its AGE operations run and while
    // aged EVICTs wait for their contexts, and none of that shows at a port. So a hold is
    // taken to last until its tag's next read, for up to 1,000 cycles.
    if (h.tag >= 0 && (h.next_read == 0 || h.next_read >= from) && h.to + 1000 >= from) return true;
  }
  for (auto& r : reads)
    if (bucket_of(r.addr) == b && r.tag != own_tag) return true;
  for (auto& w : writes)
    if (bucket_of(w.addr) == b && w.tag != own_tag &&
        !(fetch_index(w.addr) >= 0 && writeback_due[fetch_index(w.addr)] > 0))
      return true;
  for (auto& kv : inflight) {
    const Packet& q = kv.second;
    if (q.flow >= 0 && q.flow != own_flow && q.missing &&
        (flows[q.flow].bucket_a == b || flows[q.flow].bucket_b == b))
      return true;
  }
  return flush_taken && (flush_index >= 4 * ref.buckets || flush_index / 4 == b);
}

// A table-full outcome is allowed only when every resident of lines A and B, tried in way
// order after the handler read its lines, stayed in place for a reason the relocation rules
// give: its other bucket is A or B or not recorded, or at some cycle of the try window that
// bucket was full, unreadable or held by someone else, or the resident was cached, had an
// EVICT or write-back outstanding, or its state beat in DRAM shows held segments or set lines
bool Bench::full_allowed(const Packet& p) {
  const Flow& f = flows[p.flow];
  uint64_t from = std::max(dir_read_at[f.bucket_a], dir_read_at[f.bucket_b]);
  int own_tag = dir_read_tag[f.bucket_a];
  std::vector<int> lines = {f.bucket_a};
  if (f.bucket_b != f.bucket_a) lines.push_back(f.bucket_b);
  for (int x : lines) {
    auto& l = line(kDirBase + 64 * (uint64_t)x);
    for (int w = 0; w < 4; w++) {
      int id = ref.way[x][w];
      if (id < 0) continue;
      int o = (int)get(l.data(), 177 + w * 22, 22);
      int ix = x * 4 + w;
      bool cached = false;
      for (auto& sl : slots) cached |= sl.valid && sl.flow == id;
      bool busy = index_busy_at.count(ix) && index_busy_at[ix] >= from;
      for (auto& e : evq) busy |= e.flow_index == ix;
      for (auto& wr : writes) busy |= fetch_index(wr.addr) == ix;
      auto& state = line(kCtxBase + 128 * (uint64_t)ix + 64);
      const char* stays = !get(l.data(), 265 + w, 1) || o >= ref.buckets ? "no other bucket"
                          : o == f.bucket_a || o == f.bucket_b           ? "other bucket is A or B"
                          : ref.used(o) == 4 || bucket_full_at[o] >= from ? "other bucket full"
                          : dir_error_at[o] >= from                       ? "read error"
                          : cached                                        ? "cached"
                          : busy                                          ? "write-back"
                          : get(state.data(), kCxHeldValid - 512, 1) || get(state.data(), kCxSetCnt - 512, 6)
                              ? "held segments or set lines"
                          : held_by_other(o, from, own_tag, p.flow) ? "other bucket held"
                                                                    : nullptr;
      if (std::getenv("FLW_DEBUG"))
        std::printf("    %lu table full: flow %d at %d to %d stays (%s), window from %lu\n", (unsigned long)now,
                    id, ix, o, stays ? stays : "could move", (unsigned long)from);
      if (stays) continue;
      return false;
    }
  }
  return true;
}

void Bench::age_way(int b, int w) {
  int id = ref.way[b][w];
  Flow& f = flows[id];
  if (tick_now() < f.active_tick + cfg.idle_ticks - 1)
    fail("flow aged before its idle timeout", id, (long)(tick_now() - f.active_tick));
  for (size_t k = 0; k < slots.size(); k++)
    if (slots[k].valid && slots[k].flow == id)
      fail("aged flow still cached", id, (long)(b * 4 + w) * 100 + (long)k);
  if (std::getenv("FLW_DEBUG")) std::printf("    %lu aged flow %d at %d\n", (unsigned long)now, id, b * 4 + w);
  clear_way(b, w);
  f.in_table = false;
  f.index = -1;
  aged++;
}

// Five flows in each of two cache sets, so each set evicts one, and burst flows spread over
// the other sets (at most four each, so the burst evicts nothing). Every picked flow has
// buckets of its own, so no miss of the burst waits for another handler's buckets.
void Bench::plan_burst() {
  std::map<int, bool> bucket_used;
  std::array<int, 64> in_set{};
  auto take = [&](int id) {
    const Flow& f = flows[id];
    if (bucket_used[f.bucket_a] || bucket_used[f.bucket_b]) return false;
    bucket_used[f.bucket_a] = true;
    bucket_used[f.bucket_b] = true;
    return true;
  };
  std::array<int, 2> warm_set = {(int)flows[0].set, -1};
  for (int id = 1; id < cfg.flows && warm_set[1] < 0; id++)
    if ((int)flows[id].set != warm_set[0]) warm_set[1] = (int)flows[id].set;
  std::array<std::vector<int>, 2> warm_of;
  for (int id = 0; id < cfg.flows; id++)
    for (int k = 0; k < 2; k++)
      if ((int)flows[id].set == warm_set[k] && warm_of[k].size() < 5 && take(id))
        warm_of[k].push_back(id);
  for (int w = 0; w < 5; w++)
    for (int k = 0; k < 2; k++)
      if (w < (int)warm_of[k].size()) warm_flows.push_back(warm_of[k][w]);
  for (int id = 0; id < cfg.flows && (int)burst_flows.size() < kBurst; id++) {
    int set = (int)flows[id].set;
    if (set == warm_set[0] || set == warm_set[1] || in_set[set] == 4) continue;
    if (flows[id].bucket_a == flows[id].bucket_b) continue;
    if (take(id)) {
      burst_flows.push_back(id);
      in_set[set]++;
    }
  }
  if (warm_flows.size() < 10 || (int)burst_flows.size() < kBurst)
    fail("burst flows not found", (long)warm_flows.size(), (long)burst_flows.size());
}

// Flow of the next START, -1 to hold. The fifth flow of each warm set goes in once the first
// eight have left and their directory B responses are in. A directory write queued behind a
// held write-back B of its tag would otherwise keep its handler, and the ways of its set,
// busy. The re-fetches go out once both EVICTs are seen, so their write-backs are pending,
// and the burst follows two read latencies later, when both re-fetch handlers are past their
// directory reads and wait at the context read.
int Bench::burst_next() {
  if (warm_sent == 8 && !(inflight.empty() && writes.empty())) {
    refetch_at = now;
    return -1;
  }
  if (warm_sent == 8 && now < refetch_at + 100) return -1;
  if (warm_sent < warm_flows.size()) return warm_flows[warm_sent++];
  if (refetch_sent < 2) {
    if (evicted_flows.size() < 2 || (refetch_sent == 0 && !inflight.empty())) return -1;
    refetch_handles.push_back(next_handle & 0xfff);
    refetch_at = now;
    return evicted_flows[refetch_sent++];
  }
  if (burst_sent < burst_flows.size()) {
    if (now < refetch_at + 2 * (uint64_t)cfg.latency + 100) return -1;
    burst_handles[next_handle & 0xfff] = true;
    return burst_flows[burst_sent++];
  }
  return -1;
}

// Everything inside the block is lost at a reset; DRAM keeps its contents
void Bench::reset_models() {
  inflight.clear();
  for (auto& f : flows) {
    f.in_table = false;
    f.index = -1;
    f.count = 0;
    f.epoch = 0;
    f.rgroup = 0;
    f.next_out = f.next_in;
  }
  ref.clear(1 << cfg.buckets_log2);
  drv_state = 0;
  passq.clear();
  slot_inflight.assign(kSlots, 0);
  pass_last = 0;
  slot_draining.assign(kSlots, -1);
  drain_ends.clear();
  drain_marked_at.clear();
  marks_out = 0;
  credits = 0;
  credits_loaded = false;
  slots.assign(kSlots, Slot());
  dn_open = false;
  cur_handle = -1;
  evq.clear();
  stage_done.clear();
  stg.clear();
  reads.clear();
  writes.clear();
  wbeats.clear();
  credit = kRbufBeats;
  ctx_fetch.clear();
  flush_offered = false;
  flush_taken = false;
}

void Bench::new_packet(Packet& p, int forced_flow) {
  bool nonflow = forced_flow < 0 && !cfg.single_flow && !cfg.line_rate && rnd(5);
  if (rnd(1)) epoch_now ^= 1;
  p.epoch = epoch_now;
  p.good = cfg.single_flow || cfg.mark_release || !rnd(6);
  int h = next_handle++ & 0xfff;
  put(p.start.data(), kHandleLsb, 12, h);
  put(p.start.data(), kEpochLsb, 8, p.epoch);
  put(p.end.data(), kHandleLsb, 12, h);
  put(p.end.data(), kEnStatusLsb, 3, p.good ? 0 : 1);
  if (nonflow) {
    p.flow = -1;
    put(p.start.data(), kPstatLsb, 3, 1);
    put(p.start.data(), kFlowPktLsb, 1, 0);
    put(p.start.data(), kKeyLsb, 32, rng());
  } else {
    int id;
    if (forced_flow >= 0) id = forced_flow;
    else if (cfg.single_flow) id = 0;
    else if (cfg.relocate) {
      // a window of live flows slides over all of them, so old flows go idle and age out
      int window = cfg.flows / 8;
      id = (int)((long)injected * (cfg.flows - window) / cfg.packets) + (int)(rng() % window);
    } else if (rnd(40)) id = (int)(rng() % std::min(4, cfg.flows));
    else id = (int)(rng() % cfg.flows);
    Flow& f = flows[id];
    p.flow = id;
    p.seq = f.next_in++;
    put(p.start.data(), kPstatLsb, 3, 0);
    put(p.start.data(), kFlowPktLsb, 1, 1);
    copy_bits(p.start.data(), kKeyLsb, f.key.data(), 0, kKeyW);
    put(p.start.data(), kHash1Lsb, 32, f.hash1);
    put(p.start.data(), kHash2Lsb, 32, f.hash2);
  }
  drv_handle = h;
  inflight[h] = p;
  injected++;
}

// The cases of a FLUSH request, chosen from the model: a cached flow, a flow in the table but
// not cached, and a flow whose bucket is a candidate of a miss still in progress
void Bench::pick_flush() {
  std::vector<int> cached, uncached, contended;
  std::vector<bool> has_slot(flows.size(), false);
  for (auto& sl : slots)
    if (sl.valid) has_slot[sl.flow] = true;
  std::vector<bool> missing_bucket(1 << cfg.buckets_log2, false);
  for (auto& kv : inflight) {
    int m = kv.second.flow;
    if (m >= 0 && !has_slot[m]) {
      missing_bucket[flows[m].bucket_a] = true;
      missing_bucket[flows[m].bucket_b] = true;
    }
  }
  int table_flows = 4 << cfg.buckets_log2;
  for (size_t k = 0; k < flows.size(); k++) {
    const Flow& f = flows[k];
    if (!f.in_table || f.index >= table_flows) continue;
    if (missing_bucket[f.index >> 2]) contended.push_back((int)k);
    else if (has_slot[k]) cached.push_back((int)k);
    else uncached.push_back((int)k);
  }
  std::vector<int>* pool[3] = {&cached, &uncached, &contended};
  int c = (int)(rng() % 3);
  for (int t = 0; t < 3 && pool[c]->empty(); t++) c = (c + 1) % 3;
  if (pool[c]->empty()) return;
  int id = (*pool[c])[rng() % pool[c]->size()];
  flush_index = flows[id].index;
  flush_cases[c]++;
  flush_offered = true;
}

void Bench::drive_inputs() {
  // FLUSH requests, only while packets still flow
  if (cfg.flushes > 0 && top->rst_n && !flush_offered && !flush_taken && top->init_done &&
      injected < cfg.packets && now >= flush_next_at)
    pick_flush();
  top->flush_valid = flush_offered && top->rst_n;
  top->flush_flow = (uint32_t)flush_index;
  top->flush_kind = kFlushHoldTimeout;

  // decision channel
  top->drain_valid = 0;
  top->drain_kind = 0;
  top->drain_slot = 0;
  // a drain ends some cycles after its mark, in order behind the messages before it
  while (!drain_ends.empty() && drain_ends.begin()->first <= now) {
    int slot = drain_ends.begin()->second;
    pass_last = std::max(pass_last, now);
    passq.push_back({pass_last, 2, slot, slot_draining[slot]});
    drain_ends.erase(drain_ends.begin());
  }
  if (top->rst_n && !passq.empty() && passq.front().ready_at <= now) {
    const Message& m = passq.front();
    top->drain_valid = 1;
    top->drain_kind = m.kind;
    top->drain_slot = m.slot;
    top->drain_flow = m.flow >= 0 ? flows[m.flow].index : 0;
    if (m.kind == 0) slot_inflight[m.slot]--;
    if (m.kind == 1) drain_marked_at[m.flow] = now;
    if (m.kind == 2) {
      drain_marked_at.erase(m.flow);
      slot_draining[m.slot] = -1;
    }
    passq.pop_front();
  }

  // upstream records
  top->up_valid = 0;
  if (!top->rst_n) {
    top->ev_valid = 0;
    top->mem_rd_ready = 0;
    top->mem_wr_ready = 0;
    top->mem_wdat_ready = 0;
    top->dn_ready = 0;
    return;
  }
  bool stop = injected >= cfg.packets;
  if (drv_state == 0 && !stop && cfg.insert_burst) {
    int id = burst_next();
    if (id >= 0) {
      Packet p;
      new_packet(p, id);
      drv_state = 1;
    }
  } else if (drv_state == 0 && !stop && cfg.mark_release && credits > 0) {
    int id = release_next();
    if (id >= 0) {
      Packet p;
      new_packet(p, id);
      drv_state = 1;
    }
  } else if (drv_state == 0 && !stop && cfg.gen_wrap) {
    int id = wrap_next();
    if (id >= 0) {
      Packet p;
      new_packet(p, id);
      drv_state = 1;
    }
  } else if (drv_state == 0 && !stop) {
    bool credit_ok = credits > 0;
    // a START is offered in the first cycle after every reset
    if (credit_ok && (cfg.line_rate || now == reset_release || !rnd(20))) {
      Packet p;
      new_packet(p);
      drv_state = 1;
    }
  }
  if (drv_state == 2) {
    if (drv_gap > 0) drv_gap--;
    else drv_state = 3;
  }
  if (drv_state == 1 || drv_state == 3) {
    const Packet& p = inflight[drv_handle];
    const Words& w = (drv_state == 1) ? p.start : p.end;
    top->up_valid = 1;
    top->up_type = (drv_state == 1) ? kStart : kEnd;
    for (int i = 0; i < 32; i++) top->up_data[i] = w[i];
  }
  top->up_slot = 0;
  top->up_flow = 0;
  top->up_tag = 0;

  // downstream backpressure
  top->dn_ready = cfg.line_rate || !rnd(cfg.backpressure);

  // staged lines taken by the FILL downstream, in FILL order
  top->stage_done_valid = 0;
  if (!stage_done.empty() && stage_done.front().first <= now) {
    top->stage_done_valid = 1;
    top->stage_done_handler = stage_done.front().second;
    stage_done.pop_front();
  }

  // evicted contexts
  top->ev_valid = 0;
  if (!evq.empty() && evq.front().ready_at <= now) {
    const EvEntry& e = evq.front();
    top->ev_valid = 1;
    top->ev_slot = e.slot;
    top->ev_flow = e.flow_index;
    top->ev_static_dirty = e.static_dirty;
    for (int i = 0; i < 32; i++) top->ev_ctx[i] = e.ctx[i];
  }

  // DRAM request readiness (credit covers the whole read)
  top->mem_rd_ready = !rnd(cfg.mem_stall) && credit >= 4;
  top->mem_wr_ready = !rnd(cfg.mem_stall);
  top->mem_wdat_ready = !rnd(cfg.mem_stall);
}

void Bench::dram_step() {
  top->mem_rdat_valid = 0;
  top->mem_b_valid = 0;
  if (!top->rst_n) return;
  // Read data: one beat per cycle from any tag whose head read is due and not behind a write
  top->mem_rdat_valid = 0;
  top->mem_rdat_last = 0;
  top->mem_rdat_err = 0;
  std::vector<size_t> candidates;
  std::map<int, bool> tag_seen;
  for (size_t i = 0; i < reads.size(); i++) {
    ReadReq& r = reads[i];
    if (tag_seen[r.tag]) continue;
    tag_seen[r.tag] = true;
    if (r.ready_at > now) continue;
    bool blocked = false;
    for (auto& w : writes) {
      if (w.seq < r.write_seq && w.addr < r.addr + 64 * r.beats && r.addr < w.addr + 64 * w.beats)
        blocked = true;
    }
    if (!blocked) candidates.push_back(i);
  }
  if (!candidates.empty() && !rnd(10)) {
    size_t i = candidates[rng() % candidates.size()];
    ReadReq& r = reads[i];
    if (r.sent == 0) {
      for (int b = 0; b < r.beats; b++) r.data.push_back(line(r.addr + 64 * b));
    }
    top->mem_rdat_valid = 1;
    top->mem_rdat_tag = r.tag;
    top->mem_rdat_err = r.err;
    for (int k = 0; k < 16; k++) top->mem_rdat_data[k] = r.data[r.sent][k];
    r.sent++;
    top->mem_rdat_last = (r.sent == r.beats);
    if (r.sent == r.beats) {
      if (fetch_index(r.addr) >= 0) ctx_fetch[fetch_index(r.addr)]--;
      int rb = bucket_of(r.addr);
      hold_bucket(rb, r.issued, now, r.tag);
      if (rb >= 0 && r.addr < kCtxBase) {
        dir_read_at[rb] = now;
        dir_read_tag[rb] = r.tag;
        if (r.err) dir_error_at[rb] = now;
      }
      if (r.err && fetch_index(r.addr) >= 0) index_busy_at[fetch_index(r.addr)] = now;
      reads.erase(reads.begin() + i);
    }
  }

  // Writes: performed after their data, then B per tag in issue order
  for (auto& w : writes) {
    if (w.got == w.beats && !w.performed && w.done_at <= now) {
      for (int b = 0; b < w.beats; b++) line(w.addr + 64 * b) = w.data[b];
      w.performed = true;
      if (w.addr >= kDirBase && w.addr < kDirBase + 64 * (uint64_t)ref.buckets)
        sync_bucket((int)((w.addr - kDirBase) / 64), w);
      w.done_at = now + 1 + rng() % 30 + cfg.b_delay;
      if (fetch_index(w.addr) >= 0) w.done_at += cfg.wb_b_delay;
    }
  }
  top->mem_b_valid = 0;
  top->mem_b_err = 0;
  std::map<int, bool> btag;
  for (size_t i = 0; i < writes.size(); i++) {
    WriteReq& w = writes[i];
    if (btag[w.tag]) continue;
    btag[w.tag] = true;
    if (w.performed && w.done_at <= now && !rnd(30)) {
      top->mem_b_valid = 1;
      top->mem_b_tag = w.tag;
      int wi = fetch_index(w.addr);
      if (wi >= 0 && writeback_due[wi] > 0) {
        writeback_due[wi]--;
      } else {
        hold_bucket(bucket_of(w.addr), w.issued, now, w.tag);
      }
      if (wi >= 0) index_busy_at[wi] = now;
      // the stash entry of a flow moved back is free from the B response of its line
      for (int id : w.moved_back)
        for (size_t k = 0; k < ref.stash.size(); k++)
          if (ref.stash[k] == id) {
            if (ref.stash.size() == (size_t)kStash) stash_full_until = now;
            ref.stash.erase(ref.stash.begin() + (long)k);
            ref.stash_entry.erase(ref.stash_entry.begin() + (long)k);
            break;
          }
      writes.erase(writes.begin() + i);
      break;
    }
  }
}

void Bench::sample_outputs() {
  // Outputs mean nothing while the block is in reset
  if (!top->rst_n) return;

  // Handlers of drain marks reported free
  marks_out -= (int)top->drain_free_count;
  if (marks_out < 0) {
    fail("handler free reported for no mark", marks_out);
    marks_out = 0;
  }

  // Park credits: all of them once the block is up, one per START, one back per return
  if (top->park_credit) {
    if (!credits_loaded) fail("park credit returned before init done");
    credits++;
  }
  if (top->init_done && !credits_loaded) {
    credits_loaded = true;
    credits = kParkEntries;
  }

  // Upstream handshake
  if (top->up_valid && top->up_ready) {
    last_progress = now;
    if (drv_state == 1) {
      drv_state = 2;
      credits--;
      if (credits < 0) fail("START offered without a park credit");
      Packet& taken = inflight[drv_handle];
      taken.taken_at = now;
      taken.missing = taken.flow >= 0;
      for (auto& sl : slots)
        if (sl.valid && sl.flow == taken.flow) taken.missing = false;
      taken.during_drain = taken.flow >= 0 && drain_marked_at.count(taken.flow);
      least_credits = std::min(least_credits, credits);
      drv_gap = (cfg.line_rate || rnd(70)) ? 0 : (int)(rng() % 12);
      if (cfg.line_rate) drv_state = 3;
      if (injected == 200) rate_from = now;
      if (injected == cfg.packets) rate_to = now;
      if (burst_handles.count(drv_handle) && burst_start == 0) {
        burst_start = now;
        for (int r : refetch_handles)
          if (!inflight.count(r)) refetch_waited = false;
      }
    } else {
      drv_state = 0;
    }
  }

  // DRAM read request
  if (top->mem_rd_valid && top->mem_rd_ready) {
    ReadReq r;
    r.addr = top->mem_rd_addr;
    r.beats = top->mem_rd_len + 1;
    r.tag = top->mem_rd_tag;
    r.ready_at = cfg.fixed_latency ? now + cfg.latency : now + 1 + rng() % cfg.latency;
    r.write_seq = write_seq;
    r.err = (int)(rng() % 1000) < cfg.read_errors;
    r.issued = now;
    for (auto& q : bucket_hold)
      for (auto& h : q)
        if (h.tag == r.tag && h.next_read == 0) h.next_read = now;
    credit -= r.beats;
    int fi = fetch_index(r.addr);
    if (fi >= 0 && ++ctx_fetch[fi] > 1) fail("two context fetches of one flow in flight", fi);
    if (r.addr % 64 != 0) fail("unaligned read", (long)r.addr);
    reads.push_back(r);
  }
  if (top->mem_rdat_free) credit++;
  if (credit > kRbufBeats) fail("read credit returned twice");

  // DRAM write request and data
  for (int b = 0; b < 8; b++) evt_count[b] += (top->evt >> b) & 1;
  if (top->mem_wr_valid && top->mem_wr_ready) {
    WriteReq w;
    w.addr = top->mem_wr_addr;
    w.beats = top->mem_wr_len + 1;
    if (w.addr >= kCtxBase && w.addr < kSetBase && w.beats == 2) wb_both++;
    if (w.addr >= kCtxBase && w.addr < kSetBase && w.beats == 1) wb_volatile++;
    w.tag = top->mem_wr_tag;
    w.seq = write_seq++;
    w.issued = now;
    writes.push_back(w);
  }
  if (top->mem_wdat_valid && top->mem_wdat_ready) {
    std::array<uint32_t, 16> d;
    for (int k = 0; k < 16; k++) d[k] = top->mem_wdat_data[k];
    wbeats.push_back({d, (bool)top->mem_wdat_last});
  }
  while (!wbeats.empty()) {
    WriteReq* target = nullptr;
    for (auto& w : writes)
      if (w.got < w.beats) {
        target = &w;
        break;
      }
    if (!target) break;
    target->data.push_back(wbeats.front().first);
    target->got++;
    if ((target->got == target->beats) != wbeats.front().second) fail("wdat_last misplaced");
    if (target->got == target->beats) target->done_at = now + rng() % 20;
    wbeats.pop_front();
  }
  if (wbeats.size() > 2) fail("write data far ahead of its request");

  // Evicted context taken
  if (top->ev_valid && top->ev_ready) evq.pop_front();

  // Set lines for the staging buffer
  if (top->stg_valid) {
    std::array<uint32_t, 16> d;
    for (int k = 0; k < 16; k++) d[k] = top->stg_data[k];
    stg[top->stg_handler].push_back({top->stg_line, d});
  }

  // FLUSH request taken
  if (top->flush_valid && top->flush_ready) {
    if (!top->init_done) fail("FLUSH request taken before init done");
    flush_offered = false;
    flush_taken = true;
    flush_from = now;
    last_progress = now;
  }

  // Records out
  if (top->dn_valid && top->dn_ready) {
    last_progress = now;
    on_record();
  }
}

void Bench::on_record() {
  int type = top->dn_type;
  int slot = top->dn_slot;
  int findex = top->dn_flow;
  Words d(32);
  for (int i = 0; i < 32; i++) d[i] = top->dn_data[i];
  if (std::getenv("FLW_DEBUG"))
    std::printf("    %lu rec %d slot %d flow %d tag %d handle %d stat %d\n", (unsigned long)now,
                type, slot, findex, (int)top->dn_tag, (int)get(d.data(), 0, 12),
                (int)get(d.data(), kFlwStatLsb, 3));

  if (type == kFill || type == kEvict || type == kFlush) {
    if (dn_open) fail("token inside a packet", type);
    if (slot >= kSlots) {
      fail("token slot out of range", slot);
      return;
    }
  }

  // A FLUSH answers the request in service: the flow's slot if the table holds the flow,
  // which by then must be cached, otherwise slot 0 with lookup status NONE
  if (type == kFlush) {
    if (!flush_taken) {
      fail("FLUSH record without a request", findex);
      return;
    }
    flush_taken = false;
    for (int fb = 0; fb < ref.buckets; fb++)
      if (flush_index >= 4 * ref.buckets || flush_index / 4 == fb) hold_bucket(fb, flush_from, now, -1);
    flush_answered++;
    flush_next_at = now + 1 + rng() % (2 * cfg.flushes);
    if (findex != flush_index) fail("FLUSH record for another flow", findex, flush_index);
    if ((int)get(d.data(), 0, 2) != kFlushHoldTimeout) fail("FLUSH kind", findex);
    int id = -1;
    for (size_t k = 0; k < flows.size(); k++)
      if (flows[k].in_table && flows[k].index == flush_index) id = (int)k;
    if (id < 0) {
      if (slot != 0 || (int)get(d.data(), kFlwStatLsb, 3) != kFlwNone)
        fail("FLUSH of a flow outside the table", slot, flush_index);
    } else if (!slots[slot].valid || slots[slot].flow != id) {
      fail("FLUSH slot does not hold the flow", slot, id);
    }
    // mw_tro decides a FLUSH of a cached flow like a START and sends its DRAIN_PASS
    if ((int)get(d.data(), kFlwStatLsb, 3) != kFlwNone) {
      pass_last = std::max(pass_last, now + 1 + rng() % 120);
      passq.push_back({pass_last, 0, slot, -1});
      slot_inflight[slot]++;
    }
    return;
  }

  if (type == kFill) {
    fills++;
    Slot& s = slots[slot];
    if (s.valid) fail("FILL to an occupied slot", slot);
    auto it = flow_by_key.find(key_str(d.data(), 0));
    if (it == flow_by_key.end()) {
      fail("FILL of an unknown key", slot);
      return;
    }
    int id = it->second;
    Flow& f = flows[id];
    if (cfg.gen_wrap && !wrap_flows.empty() && id == wrap_flows.back() && wrap_probe >= 0)
      wrap_fill_seen = true;
    for (auto& o : slots)
      if (o.valid && o.flow == id) fail("flow cached twice", id);
    if (!get(d.data(), kCxValid, 1)) fail("FILL context not valid", id);
    if (f.in_table) {
      filled++;
      if (f.index >= (4 << cfg.buckets_log2)) stash_found++;
      if (findex != f.index) fail("FILL of a known flow at another index", findex, f.index);
      if (get(d.data(), kCxCount, 32) != f.count)
        fail("FILL carries a stale context", (long)get(d.data(), kCxCount, 32), f.count);
      if ((int)get(d.data(), kCxEpoch, 8) != f.epoch) fail("FILL epoch", id);
      if ((int)get(d.data(), kCxRgroup, 4) != f.rgroup)
        fail("FILL static field lost", (long)get(d.data(), kCxRgroup, 4), f.rgroup);
      int set_count = (int)get(d.data(), kCxSetCnt, 6);
      int lines = set_count >= 32 ? 4 : (set_count + 7) / 8;
      int tag = top->dn_tag;
      auto& got = stg[tag];
      if (lines > 0) {
        if ((int)got.size() < lines) {
          fail("set lines missing before FILL", lines, (long)got.size());
        } else {
          for (int l = 0; l < lines; l++) {
            auto& e = got[got.size() - lines + l];
            auto want = line(kSetBase + (uint64_t)f.index * 256 + 64 * l);
            if (e.first != l || e.second != want) fail("set line content", l, f.index);
          }
          stg_checked++;
        }
        stage_done.push_back({now + 5 + rng() % 200, tag});
      }
      got.clear();
      s.first_new = false;
    } else {
      news++;
      if (ref.full(f)) fail("FILL of a new flow with both buckets full", id);
      int ix = ref.insert(id, f, findex);
      if (findex != ix) fail("new flow placed at another index", findex, ix);
      f.in_table = true;
      f.index = ix;
      f.count = 0;
      f.rgroup = 0;
      // the allocating packet is the oldest one of the flow still inside
      int ep = -1;
      for (auto& kv : inflight)
        if (kv.second.flow == id && kv.second.seq == f.next_out) ep = kv.second.epoch;
      if (ep < 0) fail("new flow without a waiting packet", id);
      f.epoch = ep;
      if ((int)get(d.data(), kCxEpoch, 8) != ep) fail("new flow epoch", id);
      if (get(d.data(), kCxCount, 32) != 0) fail("new flow context not clear", id);
      s.first_new = true;
      stg[top->dn_tag].clear();
    }
    if ((uint32_t)slot >> 2 != f.set) fail("FILL slot outside the flow's cache set", slot, id);
    s.valid = true;
    s.flow = id;
    s.index = f.index;
    s.first = true;
    s.ctx = d;
    f.active_tick = tick_now();
    return;
  }

  if (type == kEvict) {
    evicts++;
    if (slot_inflight[slot] != 0) fail("EVICT of a slot with a START before its DRAIN_PASS", slot);
    if (slot_draining[slot] >= 0) fail("EVICT of a draining flow", slot);
    Slot& s = slots[slot];
    if (!s.valid) {
      fail("EVICT of an empty slot", slot);
      return;
    }
    Flow& f = flows[s.flow];
    if (cfg.insert_burst) evicted_flows.push_back(s.flow);
    if (findex != s.index) fail("EVICT flow index", findex, s.index);
    index_busy_at[findex] = now;
    writeback_due[findex]++;
    // packets of the flow still inside now miss
    for (auto& kv : inflight)
      if (kv.second.flow == s.flow) kv.second.missing = true;
    if (!same_bits(d.data(), 0, f.key.data(), 0, kKeyW)) fail("EVICT key", slot);
    if ((int)get(d.data(), kCxEpoch, 8) != f.epoch) fail("EVICT epoch", s.flow);
    EvEntry e;
    e.ready_at = now + 8 + rng() % 40;
    e.flow_index = findex;
    e.slot = slot;
    e.ctx = s.ctx;
    copy_bits(e.ctx.data(), 0, d.data(), 0, 298 + 8);
    copy_bits(e.ctx.data(), 512, d.data(), 512, 16);
    put(e.ctx.data(), kCxSetCnt, 6, f.set_count);
    e.static_dirty = rnd(30);
    if (e.static_dirty) {
      f.rgroup = (int)(rng() & 15);
      put(e.ctx.data(), kCxRgroup, 4, f.rgroup);
    }
    evq.push_back(e);
    s.valid = false;
    return;
  }

  if (type == kStart) {
    if (dn_open) fail("START inside a packet");
    dn_open = true;
    int h = (int)get(d.data(), kHandleLsb, 12);
    auto it = inflight.find(h);
    if (it == inflight.end()) {
      fail("START of an unknown or repeated packet", h);
      cur_handle = -1;
      return;
    }
    Packet& p = it->second;
    if (burst_handles.count(h) && ++burst_out == (int)burst_flows.size()) burst_end = now;
    if (cfg.gen_wrap && h == wrap_probe) {
      wrap_probe_out = true;
      wrap_probe_late = wrap_fill_seen;
      if (wrap_probe_late) fail("hit parked on a recycled handler", p.flow);
    }
    for (int i = 0; i < 32; i++) {
      uint32_t m = 0xffffffffu;
      if (i == kFlwStatLsb / 32) m &= ~(7u << (kFlwStatLsb % 32));
      if (i == kNewFlowLsb / 32) m &= ~(3u << (kNewFlowLsb % 32));
      if ((d[i] & m) != (p.start[i] & m)) {
        fail("START fields changed", i);
        break;
      }
    }
    int st = (int)get(d.data(), kFlwStatLsb, 3);
    bool nf = get(d.data(), kNewFlowLsb, 1);
    bool chg = get(d.data(), kEpochChgLsb, 1);
    cur_handle = h;
    cur_status = st;
    cur_slot = slot;
    if (p.flow < 0) {
      if (st != kFlwNone) fail("non-flow packet with a flow status", st);
      return;
    }
    Flow& f = flows[p.flow];
    if (p.seq != f.next_out) fail("flow order", (long)p.seq, (long)f.next_out);
    if (p.during_drain && !drain_marked_at.count(p.flow)) drain_held++;
    // A MAC packet taken well after its flow's DRAIN_MARK must park until the DRAIN_END. One
    // that leaves during the drain was looked up while the mark still waited for a handler.
    if (p.during_drain && drain_marked_at.count(p.flow) &&
        p.taken_at > drain_marked_at[p.flow] + kMarkSettle) {
      fail("packet passed a waiting drain mark", p.flow, (long)(p.taken_at - drain_marked_at[p.flow]));
    }
    f.next_out = p.seq + 1;
    if (st == kFlwHit || st == kFlwNew || st == kFlwFilled) {
      Slot& s = slots[slot];
      if (!s.valid || s.flow != p.flow) {
        fail("packet sent with another flow's slot", slot, p.flow);
        return;
      }
      if (findex != f.index) fail("START flow index", findex, f.index);
      int want = s.first ? (s.first_new ? kFlwNew : kFlwFilled) : kFlwHit;
      if (st != want) fail("lookup status", st, want);
      if (nf != (st == kFlwNew)) fail("NEWFLOW flag", st);
      if (chg != (f.epoch != p.epoch)) fail("EPOCH_CHG flag", p.epoch, f.epoch);
      s.first = false;
      hits += (st == kFlwHit);
      slot_inflight[slot]++;
    } else if (st == kFlwFull) {
      fulls++;
      if (f.in_table) fail("table-full outcome for a flow in the table", p.flow);
      // a stash entry freed by a move-back after the handler's decision is no free way for it
      bool stash_was_full = ref.stash.size() == (size_t)kStash || stash_full_until >= p.taken_at;
      if (ref.used(f.bucket_a) < 4 || ref.used(f.bucket_b) < 4 || !stash_was_full)
        fail("table-full outcome with a free way", p.flow);
      else if (!full_allowed(p))
        fail("table-full outcome with a resident that could move", p.flow);
    } else if (st == kFlwDramErr) {
      dram_errs++;
      if (cfg.read_errors == 0) fail("DRAM error outcome without an error", p.flow);
    } else {
      fail("flow packet with status NONE", p.flow);
    }
    return;
  }

  if (type == kEnd) {
    if (!dn_open) fail("END outside a packet");
    dn_open = false;
    int h = (int)get(d.data(), kHandleLsb, 12);
    if (h != cur_handle) {
      fail("END of another packet", h, cur_handle);
      return;
    }
    Packet& p = inflight[h];
    for (int i = 0; i < 2; i++)
      if (d[i] != p.end[i]) fail("END fields changed", i);
    bool has_slot = (cur_status == kFlwHit || cur_status == kFlwNew || cur_status == kFlwFilled);
    if (has_slot && slot != cur_slot) fail("END slot differs from START", slot, cur_slot);
    if (has_slot) {
      // the script's messages follow their END within a few cycles, as mw_tro's do
      pass_last = std::max(pass_last, now + 1 + rng() % (cfg.mark_release ? 4 : 120));
      // a good END may start a drain of its flow, marked ahead of the END's DRAIN_PASS
      int draining_now = 0;
      for (int f : slot_draining) draining_now += (f >= 0);
      // As mw_tro does, a drain also waits until every earlier mark's handler is free, since
      // an ended drain's handler may still be releasing its list
      bool drain_want = p.good && cfg.drains > 0 && slot_draining[cur_slot] < 0 &&
                        draining_now < kDrainEntries && (int)(rng() % 100) < cfg.drains;
      // The script drains A at its packet after the misses, and B at any good END after that
      if (cfg.mark_release) {
        bool a_now = p.flow == release_a && release_step == 5 && !release_a_marked;
        bool b_now = p.flow == release_b && release_step >= 7;
        drain_want = drain_want && (a_now || b_now);
        if (drain_want && a_now) release_a_marked = true;
      }
      if (drain_want && marks_out >= kDrainEntries) drains_waited++;
      if (drain_want && marks_out < kDrainEntries) {
        marks_out++;
        slot_draining[cur_slot] = p.flow;
        passq.push_back({pass_last, 1, cur_slot, p.flow});
        drain_ends.insert({pass_last + (cfg.mark_release && p.flow == release_a ? 300 : 100 + rng() % 500), cur_slot});
        drains_started++;
      }
      passq.push_back({pass_last, 0, cur_slot, -1});
    }
    if (has_slot && p.good) {
      Flow& f = flows[p.flow];
      Slot& s = slots[slot];
      put(s.ctx.data(), kCxCount, 32, get(s.ctx.data(), kCxCount, 32) + 1);
      f.count++;
      f.epoch = p.epoch;
      f.active_tick = tick_now();
    }
    if (p.missing && p.flow >= 0) {
      hold_bucket(flows[p.flow].bucket_a, p.taken_at, now, -1);
      hold_bucket(flows[p.flow].bucket_b, p.taken_at, now, -1);
    }
    inflight.erase(h);
    delivered++;
    return;
  }
  fail("unexpected record type", type);
}

void Bench::tick() {
  top->clk = 0;
  top->eval();
  drive_inputs();
  dram_step();
  top->eval();
  sample_outputs();
  top->clk = 1;
  top->eval();
  now++;
}

int Bench::run() {
  make_flows();
  if (cfg.insert_burst) plan_burst();
  if (cfg.gen_wrap) plan_wrap();
  if (cfg.mark_release) plan_release();
  top->dir_base = kDirBase;
  top->ctx_base = kCtxBase;
  top->set_base = kSetBase;
  top->stash_base = kStashBase;
  top->buckets_log2 = cfg.buckets_log2;
  top->tick = 0;
  top->idle_timeout = cfg.aging > 0 ? cfg.idle_ticks : 1000;
  top->close_timeout = 100;
  top->aging_rate = cfg.aging;
  top->drain_valid = 0;
  top->drain_kind = 0;
  top->drain_slot = 0;
  top->drain_flow = 0;
  top->flush_valid = 0;
  top->flush_flow = 0;
  top->flush_kind = 0;
  top->flow_start = 0;
  // With FLUSH requests, the first one is offered from the first cycle after reset. The
  // table is empty then, so it is answered with no slot.
  if (cfg.flushes > 0) {
    flush_offered = true;
    flush_index = 4 * (1 << cfg.buckets_log2) - 3;
    flush_cases[3]++;
  }

  // Reset, with a START offered from the first cycle after it
  top->rst_n = 0;
  for (int i = 0; i < 4; i++) tick();
  top->rst_n = 1;
  reset_release = now;
  uint64_t start_at = now + 30;
  bool reset_done = (cfg.reset_at == 0);
  uint64_t limit = 1000000;
  bool started = false;
  int watchdog = 20000;

  while (now < limit) {
    top->tick = (uint16_t)(now >> 6);
    top->flow_start = (now == start_at);
    if (!top->init_done) {
      if (top->up_ready) fail("record taken before init done");
      last_progress = now;
    } else {
      started = true;
      // the directory sweep is complete: every line written to zero and acknowledged
      if (!was_init) {
        was_init = true;
        if (!writes.empty()) fail("init done before the last sweep B", (long)writes.size());
        for (int b = 0; b < (1 << cfg.buckets_log2); b++) {
          auto& l = line(kDirBase + 64 * (uint64_t)b);
          for (int k = 0; k < 16; k++)
            if (l[k] != 0) {
              fail("directory line not cleared", b);
              break;
            }
        }
      }
    }
    // With drains, the reset waits up to 20,000 cycles for a cycle with a drain in progress
    int draining = 0;
    for (int f : slot_draining) draining += (f >= 0);
    bool reset_wait = cfg.drains > 0 && draining == 0 && now < cfg.reset_at + 20000;
    if (!reset_done && now >= cfg.reset_at && !reset_wait) {
      reset_done = true;
      if (cfg.drains > 0) {
        std::printf("  [%s] %d flows draining at the reset\n", cfg.name.c_str(), draining);
        if (draining == 0) fail("no drain in progress at the reset");
      }
      top->rst_n = 0;
      for (int i = 0; i < 3; i++) tick();
      reset_models();
      top->rst_n = 1;
      reset_release = now;
      was_init = false;
      start_at = now + 20;
      std::printf("  [%s] reset at cycle %lu\n", cfg.name.c_str(), (unsigned long)now);
      continue;
    }
    tick();
    if (started && injected >= cfg.packets && inflight.empty() && evq.empty() && reads.empty() &&
        writes.empty() && !flush_offered && !flush_taken)
      break;
    if (now - last_progress > (uint64_t)watchdog) {
      fail("watchdog: no progress", (long)inflight.size(), (long)reads.size());
      if (std::getenv("FLW_DEBUG")) {
        for (auto& kv : inflight)
          std::printf("    stuck handle %d flow %d seq %u in_table %d\n", kv.first, kv.second.flow,
                      kv.second.seq, kv.second.flow >= 0 ? (int)flows[kv.second.flow].in_table : -1);
        std::printf("    ev %zu writes %zu up_valid %d up_ready %d init %d\n", evq.size(),
                    writes.size(), (int)top->up_valid, (int)top->up_ready, (int)top->init_done);
      }
      break;
    }
  }
  if (now >= limit) fail("cycle limit reached", (long)inflight.size());
  if (inflight.empty() && writes.empty()) check_directory();
  if (!inflight.empty()) fail("packets never left", (long)inflight.size());
  if (inflight.empty() && credits_loaded && credits != kParkEntries)
    fail("park credits not all returned", credits, kParkEntries);

  std::printf(
      "  [%s] cycles %lu packets %d delivered %d fills %d (new %d, found %d) evicts %d "
      "hits %d full %d dram_err %d set-line checks %d stash %d (found %d) errors %d\n",
      cfg.name.c_str(), (unsigned long)now, injected, delivered, fills, news, filled, evicts,
      hits, fulls, dram_errs, stg_checked, (int)ref.stash.size(), stash_found, errors);
  std::printf("  [%s] write-backs both beats %d volatile only %d; events hit %d miss %d new %d "
              "full %d evict %d park %d dram_err %d stash %d\n",
              cfg.name.c_str(), wb_both, wb_volatile, evt_count[0], evt_count[1], evt_count[2],
              evt_count[3], evt_count[4], evt_count[5], evt_count[6], evt_count[7]);
  if (cfg.reset_at == 0 && evt_count[4] != evicts) fail("EVICT events", evt_count[4], evicts);
  if (cfg.reset_at == 0 && evt_count[2] != news) fail("new-flow events", evt_count[2], news);
  if (cfg.single_flow && (news != 1 || hits + 1 != delivered)) fail("single flow outcome");
  if (cfg.fill_park && least_credits != 0) fail("park buffer never full", least_credits);
  if (cfg.drains > 0) {
    std::printf("  [%s] drains %d, packets taken during a drain and sent after it %d, drains that "
                "waited for a mark's handler %d\n",
                cfg.name.c_str(), drains_started, drain_held, drains_waited);
    if (drains_started == 0 || drain_held == 0) fail("no packet held by a drain", drains_started);
    if (cfg.mark_release && drains_waited == 0) fail("no drain waited for a handler");
  }
  if (cfg.flows > kSlots && evicts == 0) fail("no eviction exercised");
  std::printf("  [%s] flows relocated %d\n", cfg.name.c_str(), relocated);
  if (cfg.relocate && relocated == 0) fail("no flow relocated");
  if (cfg.aging > 0) {
    std::printf("  [%s] flows aged %d, stash flows moved back %d\n", cfg.name.c_str(), aged, moved);
    if (aged == 0 && !cfg.line_rate) fail("no flow aged");
#ifndef FLW_FULL_SIZE
    // at the full size every flow of these runs stays cached, so none can move back
    if (cfg.name == "move-back" && moved == 0) fail("no stash flow moved back");
#endif
  }
  if (cfg.flushes > 0) {
    std::printf("  [%s] FLUSH requests cached %d, not cached %d, bucket of a miss %d, after reset "
                "%d; answered %d\n",
                cfg.name.c_str(), flush_cases[0], flush_cases[1], flush_cases[2], flush_cases[3],
                flush_answered);
    if (flush_offered || flush_taken) fail("FLUSH request not answered", flush_index);
    for (int c = 0; c < 4; c++)
      if (flush_cases[c] == 0) fail("FLUSH case not exercised", c);
  }
  // Misses overlap: the miss target needs about 41 in flight, and no new flow waits for another
  // flow's write-back. We ask for at least two misses in flight on average, so the burst must
  // take at most half of kBurst read latencies (the time of the misses one after another).
  if (cfg.insert_burst) {
    uint64_t bound = (uint64_t)kBurst * cfg.latency / 2;
    std::printf("  [%s] %d new flows in %lu cycles (bound %lu)\n", cfg.name.c_str(), kBurst,
                (unsigned long)(burst_end - burst_start), (unsigned long)bound);
    if (burst_start == 0 || burst_end == 0) fail("burst not completed");
    else if (burst_end - burst_start > bound)
      fail("new-flow burst too slow", (long)(burst_end - burst_start), (long)bound);
    if (evicted_flows.size() < 2 || refetch_handles.size() < 2 || !refetch_waited)
      fail("re-fetches not waiting for their write-backs when the burst began");
  }
  if (cfg.gen_wrap) {
    std::printf("  [%s] %d handler recycles, probe %s the last miss's FILL\n", cfg.name.c_str(),
                (int)wrap_flows.size() - 1, wrap_probe_late ? "after" : "before");
    if (!wrap_probe_out) fail("wrap probe packet not delivered");
  }
  if (cfg.line_rate) {
    double rate = (double)(rate_to - rate_from) / (cfg.packets - 200);
    std::printf("  [%s] %.3f cycles per packet after warm-up\n", cfg.name.c_str(), rate);
    // With aging on, the pipeline must still take a packet within the 2.69 cycles of 64-byte
    // line rate
    if (cfg.aging == 0 && rate > 2.01) fail("lookup slower than one packet every 2 cycles");
    if (cfg.aging > 0 && rate > 2.69) fail("lookup slower than 64-byte line rate with aging on");
  }
  top->final();
  return errors;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
#ifdef FLW_FULL_SIZE
  // Smoke runs of the default sizes
  std::vector<Config> runs = {
      {"full-one-flow", 3, 10, 1, 40, 0, 0, 0, true, false},
      {"full-random", 21, 6, 300, 3000, 20, 10, 5000, false, false},
      {"full-plain", 22, 6, 300, 3000, 20, 0, 0, false, false},
      {"full-errors", 23, 6, 300, 3000, 20, 10, 0, false, false},
      {"full-reset", 24, 6, 300, 3000, 20, 0, 5000, false, false},
      {"full-evict", 25, 12, 9000, 40000, 10, 0, 0, false, false},
  };
#else
  std::vector<Config> runs = {
      {"one-flow", 1, 3, 1, 40, 0, 0, 0, true, false},
      {"line-rate", 2, 3, 4, 3000, 0, 0, 0, false, true},
      // The same with every bucket visited each tick, so that AGE operations share the pipeline
      {"line-rate-aging", 38, 3, 4, 3000, 0, 0, 0, false, true, 15, 60, 0, 0, false, false, false, 0, 0,
       8},
      {"random-a", 11, 3, 40, 3000, 20, 0, 0, false, false},
      {"random-b", 12, 3, 24, 3000, 40, 0, 0, false, false},
      {"table-full", 13, 1, 20, 2000, 20, 0, 0, false, false},
      {"read-errors", 14, 3, 30, 2000, 20, 15, 0, false, false},
      {"reset", 15, 3, 30, 3000, 20, 0, 9000, false, false},
      {"reset-in-sweep", 16, 8, 40, 1500, 20, 0, 200, false, false},
      {"errors-reset", 17, 6, 30, 3000, 20, 10, 5000, false, false},
      {"slow-requests", 18, 3, 40, 2000, 20, 0, 0, false, false, 70, 6},
      // Many new and evicted flows against 400 ns reads: every handler busy, the park buffer
      // full, and misses waiting on the wait list
      {"wait-list", 26, 6, 200, 3000, 5, 0, 0, false, false, 15, 160, 0, 0, false, false, true},
      // Drains start at one good END in ten and end 100 to 600 cycles later, on few flows so
      // that their packets arrive during the drain, with evictions around them
      {"drains", 27, 3, 12, 3000, 20, 0, 0, false, false, 15, 60, 0, 0, false, false, false, 10},
      {"drains-reset", 28, 3, 40, 3000, 20, 0, 6000, false, false, 15, 60, 0, 0, false, false, false, 10},
      // Drains while every handler that misses may take is busy: many new and evicted flows
      // against 400 ns reads, so that a mark finds only the handlers held back for marks
      {"drains-busy", 36, 6, 200, 3000, 5, 0, 0, false, false, 15, 160, 0, 0, false, false, false, 10},
      // A drain of flow A releases eight packets under 90% output backpressure right after its
      // DRAIN_END, with every other handler kept by a B response 4,000 cycles late, while the
      // good ENDs of flow B would start the next drain
      {"drains-release", 37, 3, 24, 42, 90, 0, 0, false, false, 15, 60, 4000, 0, false, false, false,
       100, 0, 0, false, 8, false, true},
      // B responses 2,000 cycles late and reads of about 160 cycles (400 ns): re-fetches
      // wait for write-backs and misses wait for directory writes
      {"slow-b", 19, 3, 24, 1200, 10, 0, 0, false, false, 15, 160, 2000},
      // Reads of exactly 160 cycles (400 ns). Two re-fetches wait about 4,000 cycles for
      // their write-backs' B while twelve new flows arrive back to back.
      {"insert-burst", 20, 8, 300, 10 + 2 + kBurst, 0, 0, 0, false, false, 15, 160, 0,
       4000, true, true},
      // Handler 0 recycled 16 times while a way still names it, then that way's flow hits
      // while the 17th miss on handler 0 waits for a read of exactly 160 cycles
      {"gen-wrap", 35, 3, 32, 18, 0, 0, 0, false, false, 0, 160, 0, 0, true, false, false, 0, 0,
       0, false, 8, true},
  };
#endif
  // Aging of flows idle for 8 ticks of 64 cycles, two buckets a tick, with a reset in
  // mid-traffic in the second run
  runs.push_back({"aging", 31, 3, 40, 3000, 20, 0, 0, false, false, 15, 60, 0, 0, false, false,
                  false, 0, 0, 2});
  runs.push_back({"aging-reset", 32, 4, 60, 3000, 20, 0, 9000, false, false, 15, 60, 0, 0, false,
                  false, false, 0, 0, 4});
  // A table of 8 buckets and a cache of 32 slots for 64 flows, so that the stash stays full
  // and its flows leave the cache, and flows move back
  runs.push_back({"move-back", 33, 3, 64, 3000, 20, 0, 0, false, false, 15, 60, 0, 0, false,
                  false, false, 0, 0, 1});
  // Relocation, kept apart in test-flw-relocate: 480 flows, none with set lines, pass
  // through a table of 16 buckets in a sliding window of 60 and age out after 40 ticks, so
  // that the stash fills and residents of full buckets relocate
  if (std::getenv("FLW_RELOCATE")) {
    runs = {{"relocate", 34, 4, 480, 4000, 20, 0, 0, false, false, 15, 60, 0, 0, false, false,
             false, 0, 0, 4, true, 40}};
  }
  // FLUSH runs, kept apart in test-flw-flush. flush-slow-b has as many flows as slots, so
  // that set conflicts leave flows of the table uncached for the not-cached case.
  if (std::getenv("FLW_FLUSH")) {
    runs = {
        {"flush", 29, 3, 40, 3000, 20, 0, 0, false, false, 15, 60, 0, 0, false, false, false, 0,
         150},
        {"flush-slow-b", 30, 3, 32, 1500, 10, 0, 0, false, false, 15, 160, 2000, 0, false, false,
         false, 0, 300},
    };
  }
  int failed = 0;
  const char* only = std::getenv("FLW_RUN");
  const char* offset = std::getenv("FLW_SEED_OFFSET");
  for (auto& c : runs) {
    if (offset) c.seed += (uint32_t)std::atoi(offset);
    if (only && c.name != only) continue;
    Bench b(c);
    int e = b.run();
    if (e) failed++;
  }
  if (failed) {
    std::printf("FAIL test-flw (%d of %zu runs)\n", failed, runs.size());
    return 1;
  }
  std::printf("PASS test-flw (%zu runs)\n", runs.size());
  return 0;
}
