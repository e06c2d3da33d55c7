// mw_ver unit test: own table compiler, lane-beat driver, brute-force expected matches
#include <algorithm>
#include <cctype>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "../../common/bits.h"
#include "Vmw_ver.h"
#include "mw_ref_bloom.h"
#include "mw_ref_crc.h"
#include "mw_ref_search.h"
#include "verilated.h"

namespace {

// Field positions, read from the include files
mw_ref::VhParams vh;
int P(const char* name) {
  auto it = vh.find(name);
  if (it == vh.end()) {
    std::printf("FAIL test-ver: localparam %s not found\n", name);
    std::exit(1);
  }
  return int(it->second.to_u64());
}

std::mt19937_64 rng(0x5eed0001);
unsigned errors = 0;
uint64_t cycle = 0;

uint64_t rnd(uint64_t n) { return n ? rng() % n : 0; }
bool chance(unsigned percent) { return rnd(100) < percent; }

void error(const std::string& what) {
  if (errors < 30) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  errors++;
}

// Bit vector of 32-bit words
struct Bits {
  std::vector<uint32_t> w;
  explicit Bits(int bits = 0) : w((bits + 31) / 32, 0) {}
  void set(int lsb, int width, uint64_t value) { mw_bits::put(w, lsb, width, value); }
  uint64_t get(int lsb, int width) const { return mw_bits::get(w, lsb, width); }
  bool operator==(const Bits& o) const { return w == o.w; }
};

uint8_t fold(uint8_t b) { return mw_ref::fold_byte(b); }

// ---------------------------------------------------------------------------
// Table compiler: anchor class, CRC index, prefix tree of fragments

struct String {
  std::vector<uint8_t> bytes;
  bool cs = false;
  uint32_t id = 0;
  int cls = -1;  // placed class, -1 if rejected
  int force_cls = -1;
  bool broken = false;  // table entry corrupted on purpose, never reported
  size_t live_limit = SIZE_MAX;  // a walk past this many bytes dies on the corrupted node
  // qualifier: 1 to 3 bytes starting dist to dist + window - 1 bytes after the last byte
  std::vector<uint8_t> qual;
  bool qual_cs = false;
  uint32_t qual_dist = 0, qual_window = 0;
};

const int kLen[3] = {4, 8, 16};

struct Trie {
  struct Node {
    std::map<uint8_t, int> next;  // folded byte -> node
    int edge_ci = 0;              // strings of each mode through the edge into this node
    int edge_cs = 0;
    int raw = -1;                 // raw byte of the edge fixed by a case-sensitive string
    uint8_t any_raw = 0;
    int end[2] = {-1, -1};   // content ending here, case-insensitive and case-sensitive
    int qual[2] = {-1, -1};
  };
  std::vector<Node> n{Node()};
};

struct Key {
  int cls;
  std::vector<uint8_t> anchor;
  bool operator<(const Key& o) const { return std::tie(cls, anchor) < std::tie(o.cls, o.anchor); }
};

struct Tables {
  std::map<Key, Trie> trees;
  std::map<std::pair<int, uint32_t>, Key> slot_owner;  // (class, index) -> key
  std::vector<Bits> nodes;                              // pattern memory image
  std::vector<Bits> quals;                              // qualifier table image
  std::vector<std::pair<uint32_t, uint64_t>> index[2];  // bank: (addr, data)
};

uint32_t anchor_crc(const std::vector<uint8_t>& folded) { return mw_ref::crc32c_bytes(folded); }

std::vector<uint8_t> folded_prefix(const std::vector<uint8_t>& s, size_t n) {
  std::vector<uint8_t> out;
  for (size_t i = 0; i < n; ++i) out.push_back(fold(s[i]));
  return out;
}

// Checks the compiler's case rules along the path; returns false on a conflict. A node may
// hold one string of each case flag (twins) and any number of children.
bool fits(const Trie& t, const String& s) {
  int node = 0;
  for (size_t d = 0; d < s.bytes.size(); ++d) {
    auto it = t.n[node].next.find(fold(s.bytes[d]));
    if (it == t.n[node].next.end()) return true;  // new branch from here
    node = it->second;
    const auto& x = t.n[node];
    if (s.cs && x.raw >= 0 && x.raw != s.bytes[d]) return false;
  }
  return t.n[node].end[s.cs ? 1 : 0] < 0;
}

void insert(Trie& t, const String& s) {
  int node = 0;
  for (size_t d = 0; d < s.bytes.size(); ++d) {
    uint8_t f = fold(s.bytes[d]);
    auto it = t.n[node].next.find(f);
    int child;
    if (it == t.n[node].next.end()) {
      child = int(t.n.size());
      t.n.push_back(Trie::Node());
      t.n[node].next[f] = child;
    } else {
      child = it->second;
    }
    auto& x = t.n[child];
    if (s.cs) {
      x.edge_cs++;
      x.raw = s.bytes[d];
    } else {
      x.edge_ci++;
    }
    x.any_raw = s.bytes[d];
    node = child;
  }
  t.n[node].end[s.cs ? 1 : 0] = int(s.id);
}

int add_qualifier(Tables& tb, const String& s) {
  Bits q(P("VQ_W"));
  for (size_t i = 0; i < s.qual.size(); ++i) q.set(P("VQ_BYTES_LSB") + 8 * int(i), 8, s.qual[i]);
  q.set(P("VQ_LEN_LSB"), 2, s.qual.size());
  q.set(P("VQ_CASE_LSB"), 1, s.qual_cs);
  q.set(P("VQ_DIST_LSB"), P("VQ_DIST_W"), s.qual_dist);
  q.set(P("VQ_WINDOW_LSB"), P("VQ_WINDOW_W"), s.qual_window);
  tb.quals.push_back(q);
  return int(tb.quals.size()) - 1;
}

// Places each string in a class whose index slot is free or already holds its anchor
void place(Tables& tb, std::vector<String>& strings) {
  for (auto& s : strings) {
    std::vector<int> classes;
    for (int c = 0; c < 3; ++c)
      if (int(s.bytes.size()) >= kLen[c] && (s.force_cls < 0 || s.force_cls == c)) classes.push_back(c);
    std::shuffle(classes.begin(), classes.end(), rng);
    // an anchor already in use comes first, so strings with a common start share a tree
    std::stable_partition(classes.begin(), classes.end(), [&](int c) {
      return tb.trees.count(Key{c, folded_prefix(s.bytes, kLen[c])}) > 0;
    });
    s.cls = -1;
    for (int c : classes) {
      Key key{c, folded_prefix(s.bytes, kLen[c])};
      uint32_t crc = anchor_crc(key.anchor);
      auto slot = std::make_pair(c, crc & 0x7FFF);
      auto owner = tb.slot_owner.find(slot);
      if (owner != tb.slot_owner.end() && !(owner->second.anchor == key.anchor)) continue;
      Trie& t = tb.trees[key];
      if (!fits(t, s)) continue;
      insert(t, s);
      if (!s.qual.empty()) {
        int node = 0;
        for (uint8_t byte : s.bytes) node = t.n[node].next[fold(byte)];
        t.n[node].qual[s.cs ? 1 : 0] = add_qualifier(tb, s);
      }
      tb.slot_owner[slot] = key;
      s.cls = c;
      break;
    }
  }
}

struct Emit {
  int vn_bytes, vn_len, vn_kind, vn_pred, vn_case, vn_end, vn_content, vn_cnt, vn_child, vn_child_w, vn_w, vn_qv, vn_q,
      vn_select, vn_wide, vn_wide_bits;
};

int emit_node(const Trie& t, int start_edge, int parent_addr, bool root, Tables& tb, const Emit& e);

void set_end(Bits& b, const Emit& e, int id, int qual) {
  b.set(e.vn_end, 1, 1);
  b.set(e.vn_content, 14, uint32_t(id));
  if (qual >= 0) {
    b.set(e.vn_qv, 1, 1);
    b.set(e.vn_q, 14, uint32_t(qual));
  }
}

// Children of the node at addr: listed in it, or in 2^k select nodes when more than 8
void emit_children(const Trie& t, int addr, const std::vector<std::pair<uint8_t, int>>& kids, Tables& tb,
                   const Emit& e) {
  if (kids.size() <= 8) {
    std::vector<uint32_t> child_addr;
    for (auto& k : kids) child_addr.push_back(uint32_t(emit_node(t, k.second, addr, false, tb, e)));
    Bits& b = tb.nodes[size_t(addr)];
    b.set(e.vn_cnt, 4, kids.size());
    for (size_t i = 0; i < kids.size(); ++i)
      b.set(e.vn_child + e.vn_child_w * int(i), e.vn_child_w, uint64_t(kids[i].first) | (uint64_t(child_addr[i]) << 8));
    return;
  }
  int bits = 1;
  for (;; ++bits) {
    std::map<int, int> per;
    bool ok = true;
    for (auto& k : kids) ok = ok && ++per[k.first & ((1 << bits) - 1)] <= 8;
    if (ok) break;
  }
  int base = int(tb.nodes.size());
  for (int j = 0; j < (1 << bits); ++j) {
    Bits sel(e.vn_w);
    sel.set(e.vn_select, 1, 1);
    sel.set(e.vn_kind, 2, 2);
    sel.set(e.vn_pred, 8, uint32_t(addr) & 0xFF);
    tb.nodes.push_back(sel);
  }
  tb.nodes[size_t(addr)].set(e.vn_wide, 1, 1);
  tb.nodes[size_t(addr)].set(e.vn_wide_bits, 3, uint32_t(bits));
  tb.nodes[size_t(addr)].set(e.vn_child + 8, 16, uint32_t(base));
  for (int j = 0; j < (1 << bits); ++j) {
    std::vector<std::pair<uint8_t, int>> part;
    for (auto& k : kids)
      if ((k.first & ((1 << bits) - 1)) == j) part.push_back(k);
    emit_children(t, base + j, part, tb, e);
  }
}

// Cuts a trie into fragments: breaks at ends, branches, case changes and 32 bytes. A
// case-sensitive string that ends on a case-insensitive node goes into a select node behind
// it (its twin), which also takes the node's children.
int emit_node(const Trie& t, int start_edge, int parent_addr, bool root, Tables& tb, const Emit& e) {
  std::vector<int> path{start_edge};
  bool mode_cs = t.n[start_edge].edge_ci == 0;
  for (;;) {
    const auto& x = t.n[path.back()];
    if (x.end[0] >= 0 || x.end[1] >= 0 || x.next.size() != 1 || path.size() == 32) break;
    int nxt = x.next.begin()->second;
    if ((t.n[nxt].edge_ci == 0) != mode_cs) break;
    path.push_back(nxt);
  }
  int addr = int(tb.nodes.size());
  tb.nodes.push_back(Bits(e.vn_w));
  const auto& last = t.n[path.back()];
  std::vector<std::pair<uint8_t, int>> kids(last.next.begin(), last.next.end());
  bool twin = !mode_cs && last.end[1] >= 0;
  {
    Bits& b = tb.nodes[size_t(addr)];
    for (size_t i = 0; i < path.size(); ++i) {
      const auto& x = t.n[path[i]];
      uint8_t raw = x.raw >= 0 ? uint8_t(x.raw) : x.any_raw;
      b.set(e.vn_bytes + 8 * int(i), 8, raw);
    }
    b.set(e.vn_len, 6, path.size());
    bool inner = !kids.empty() || twin;
    int kind = root ? (inner ? 1 : 0) : (inner ? 2 : 3);
    b.set(e.vn_kind, 2, kind);
    b.set(e.vn_pred, 8, root ? 0 : (parent_addr & 0xFF));
    b.set(e.vn_case, 1, mode_cs);
    int own = mode_cs ? 1 : 0;
    if (last.end[own] >= 0) set_end(b, e, last.end[own], last.qual[own]);
  }
  if (twin) {
    int sel = int(tb.nodes.size());
    Bits tw(e.vn_w);
    tw.set(e.vn_select, 1, 1);
    tw.set(e.vn_kind, 2, kids.empty() ? 3 : 2);
    tw.set(e.vn_pred, 8, uint32_t(addr) & 0xFF);
    tw.set(e.vn_case, 1, 1);
    set_end(tw, e, last.end[1], last.qual[1]);
    tb.nodes.push_back(tw);
    tb.nodes[size_t(addr)].set(e.vn_wide, 1, 1);
    tb.nodes[size_t(addr)].set(e.vn_child + 8, 16, uint32_t(sel));
    emit_children(t, sel, kids, tb, e);
  } else {
    emit_children(t, addr, kids, tb, e);
  }
  return addr;
}

void emit_all(Tables& tb, double bank1_share) {
  Emit e{P("VN_BYTES_LSB"), P("VN_LEN_LSB"), P("VN_KIND_LSB"),      P("VN_PRED_LSB"), P("VN_CASE_LSB"), P("VN_END_LSB"),
         P("VN_CONTENT_LSB"), P("VN_CHILD_CNT_LSB"), P("VN_CHILD_LSB"), P("VN_CHILD_W"), P("VN_W"),
         P("VN_QUAL_VALID_LSB"), P("VN_QUAL_LSB"), P("VN_SELECT_LSB"), P("VN_WIDE_LSB"), P("VN_WIDE_BITS_LSB")};
  for (auto& [key, trie] : tb.trees) {
    const auto& top = trie.n[0];
    if (top.next.size() != 1) {
      error("compiler: a tree with more than one first byte");
      continue;
    }
    int root = emit_node(trie, top.next.begin()->second, 0, true, tb, e);
    uint32_t crc = anchor_crc(key.anchor);
    uint64_t entry = 1u | (uint64_t((crc >> 15) & 0xFFFF) << P("VX_CHECK_LSB")) | (uint64_t(root) << P("VX_ROOT_LSB"));
    uint32_t addr = (uint32_t(key.cls) << 15) | (crc & 0x7FFF);
    tb.index[0].push_back({addr, entry});
    if ((crc >> 7) % 1000 < bank1_share * 1000) tb.index[1].push_back({addr, entry});
  }
}

void build(Tables& tb, std::vector<String>& strings, double bank1_share) {
  place(tb, strings);
  emit_all(tb, bank1_share);
}

bool key_in_bank(const Tables& tb, int bank, const String& s) {
  if (s.cls < 0) return false;
  uint32_t crc = anchor_crc(folded_prefix(s.bytes, kLen[s.cls]));
  uint32_t addr = (uint32_t(s.cls) << 15) | (crc & 0x7FFF);
  static std::set<uint32_t> loaded[2];
  static size_t loaded_size[2] = {SIZE_MAX, SIZE_MAX};
  if (loaded_size[bank] != tb.index[bank].size()) {
    loaded[bank].clear();
    for (auto& x : tb.index[bank]) loaded[bank].insert(x.first);
    loaded_size[bank] = tb.index[bank].size();
  }
  return loaded[bank].count(addr) > 0;
}

// ---------------------------------------------------------------------------
// Stimulus

struct Beat {
  bool ctl = false;
  int type = 0;
  uint32_t slot = 0, flow = 0, tag = 0;
  Bits data{1024};
  bool lane = false;
  Bits lane_bits{392};
};

struct Event {
  uint32_t content;
  uint32_t end;
  bool operator<(const Event& o) const { return std::tie(end, content) < std::tie(o.end, o.content); }
  bool operator==(const Event& o) const { return end == o.end && content == o.content; }
};

struct Expected {
  bool ctl_check = true;
  Beat rec;
  std::vector<Event> events;  // for END: events of the packet
  std::vector<uint32_t> starts_len;
  int cut = -1;  // END cut flag, -1 when not checked
  int ovf = -1;  // END chain overflow flag, -1 when not checked
  int evict_count = -1;  // EVICT of a flow slot: chain count, slice otherwise unchecked
  std::string name;
};

// Open candidate at a segment end: start offset and anchor class
using Chain = std::pair<uint32_t, int>;

struct Flow {
  uint32_t offset = 0;
  std::vector<uint8_t> tail;
  std::vector<uint8_t> hist;  // stream bytes from hist_off on, for strings begun earlier
  uint32_t hist_off = 0;
  std::vector<Chain> chains;  // saved chains, lowest start first
  bool fresh_next = true;     // next packet starts the flow (ST_NEWFLOW)
  bool udp = false;
  int epoch = 0;
};

int REC_START, REC_END, REC_FILL, REC_EVICT, REC_FLUSH;
int PL_COUNT, PL_OFF, PL_HITS, PL_TAIL, PL_LAST;
int ST_EPOCH, EN_CUT, EN_OVF, CHAIN_LSB, CHAIN_W;
bool next_disc = false, next_epoch_chg = false, next_bad = false;
std::map<uint32_t, Bits> evicted;
std::map<Key, std::vector<const String*>> by_key;  // placed strings by class and folded anchor  // slot -> chain slice seen in its last EVICT
uint64_t chains_expected = 0, chain_events_expected = 0, overflows_expected = 0;

std::vector<String> strings;
std::map<uint32_t, const String*> by_id;
Tables tables;
std::deque<Beat> drive;
std::deque<Expected> expect_queue;
std::map<uint32_t, Bits> chain_shadow;  // slot -> chain slice
std::vector<Flow> flows(16);
bool combine_beats = false;
uint64_t last_accept_cycle = 0, last_end_cycle = 0;
uint64_t qualifier_passed = 0, qualifier_suppressed = 0;
uint64_t packets_sent = 0, events_expected_total = 0;

Bits random_bits(int n) {
  Bits b(n);
  for (auto& x : b.w) x = uint32_t(rng());
  if (n % 32) b.w.back() &= (1u << (n % 32)) - 1;
  return b;
}

// Qualifier occurrence in the segment, starts from last + dist on
bool qualifier_found(const String& s, const std::vector<uint8_t>& bytes, size_t last) {
  mw_ref::SearchString q{s.qual, s.qual_cs, 0};
  for (uint32_t k = 0; k < s.qual_window; ++k)
    if (mw_ref::match_at(q, bytes, last + s.qual_dist + k)) return true;
  return false;
}

// One packet: tail + payload, true anchor hits plus random false hits
// Walk of candidate (start, class) alive after p compared bytes: some string of its tree is
// longer than p and matches its first p bytes with its own case rule
bool walk_open(const std::vector<uint8_t>& all, size_t at, int cls, size_t p, int epoch_bit) {
  size_t L = size_t(kLen[cls]);
  if (at + L > all.size()) return false;
  std::vector<uint8_t> anchor = folded_prefix(std::vector<uint8_t>(all.begin() + at, all.begin() + at + L), L);
  auto it = by_key.find(Key{cls, anchor});
  if (it == by_key.end()) return false;
  for (const String* s : it->second) {
    if (s->bytes.size() <= p || p > s->live_limit || !key_in_bank(tables, epoch_bit, *s)) continue;
    mw_ref::SearchString q{std::vector<uint8_t>(s->bytes.begin(), s->bytes.begin() + p), s->cs, 0};
    if (mw_ref::match_at(q, all, at)) return true;
  }
  return false;
}

void add_packet(int flow_index, const std::vector<uint8_t>& payload, int epoch_bit, const std::string& name,
                unsigned false_hit_permille, int expect_cut = -1, bool reset_tail = false) {
  (void)expect_cut;
  Flow& f = flows[flow_index];
  bool newflow = reset_tail || f.fresh_next;
  bool disc = next_disc, bad = next_bad;
  bool epoch_chg = next_epoch_chg || (!newflow && epoch_bit != f.epoch);
  next_disc = next_epoch_chg = next_bad = false;
  f.fresh_next = false;
  f.epoch = epoch_bit;
  bool carry = !f.udp && !payload.empty();
  if (newflow || disc || f.udp) f.tail.clear();
  if (newflow || disc || epoch_chg || f.udp) {
    f.chains.clear();
    f.hist = f.tail;
    f.hist_off = f.offset - uint32_t(f.tail.size());
  }
  std::vector<uint8_t> bytes = f.tail;
  bytes.insert(bytes.end(), payload.begin(), payload.end());
  uint32_t tail_off = f.offset - uint32_t(f.tail.size());
  uint32_t scan_off = f.offset;

  Beat start;
  start.ctl = true;
  start.type = REC_START;
  start.slot = uint32_t(flow_index);
  start.flow = uint32_t(rnd(1 << 22));
  start.data = random_bits(1024);
  start.data.set(ST_EPOCH, 8, epoch_bit | (rnd(128) << 1));
  start.data.set(P("ST_TRO_ACT_LSB"), P("ST_TRO_ACT_W"), P("TRO_SCAN"));
  start.data.set(P("ST_FLW_STAT_LSB"), P("ST_FLW_STAT_W"), newflow ? P("FLW_NEW") : P("FLW_HIT"));
  start.data.set(P("ST_PROTO_LSB"), 8, f.udp ? 17 : 6);
  start.data.set(P("ST_TRO_DISC_LSB"), 1, disc || f.udp);
  start.data.set(P("ST_NEWFLOW_LSB"), 1, newflow);
  start.data.set(P("ST_EPOCH_CHG_LSB"), 1, epoch_chg);
  start.data.set(P("ST_SCAN_LEN_LSB"), P("LEN_W"), payload.size());
  start.data.set(P("ST_STREAM_OFF_LSB"), 32, scan_off);

  Expected xs;
  xs.rec = start;
  xs.name = name;
  expect_queue.push_back(xs);

  // lane beats
  std::vector<Beat> lanes;
  auto make_lane = [&](size_t from, size_t count, bool tail, bool last) {
    Beat b;
    b.lane = true;
    for (size_t i = 0; i < count; ++i) b.lane_bits.set(8 * int(i), 8, bytes[from + i]);
    b.lane_bits.set(PL_COUNT, 6, count);
    b.lane_bits.set(PL_OFF, 32, tail_off + uint32_t(from));
    b.lane_bits.set(PL_TAIL, 1, tail);
    b.lane_bits.set(PL_LAST, 1, last);
    if (!tail) {
      for (size_t p = 0; p < count; ++p) {
        size_t end = from + p;
        for (int c = 0; c < 3; ++c) {
          if (end + 1 < size_t(kLen[c])) continue;
          size_t first = end + 1 - kLen[c];
          bool hit = rnd(1000) < false_hit_permille;
          if (!hit) {
            std::vector<uint8_t> window = folded_prefix(std::vector<uint8_t>(bytes.begin() + first, bytes.begin() + end + 1), kLen[c]);
            hit = tables.trees.count(Key{c, window}) > 0;
          }
          if (hit) b.lane_bits.set(PL_HITS + 32 * c + int(p), 1, 1);
        }
      }
    }
    lanes.push_back(b);
  };
  bool send_tail = !f.tail.empty() || combine_beats || chance(50);
  if (send_tail) make_lane(0, f.tail.size(), true, payload.empty());
  for (size_t at = 0; at < payload.size(); at += 32) {
    size_t n = std::min<size_t>(32, payload.size() - at);
    make_lane(f.tail.size() + at, n, false, at + n == payload.size());
  }

  // START may carry the first lane beat, END the last one
  size_t li = 0;
  if (!lanes.empty() && (combine_beats || chance(50))) {
    start.lane = true;
    start.lane_bits = lanes[0].lane_bits;
    li = 1;
  }
  drive.push_back(start);
  Beat end;
  end.ctl = true;
  end.type = REC_END;
  end.slot = start.slot;
  end.flow = start.flow;
  end.data = random_bits(1024);
  end.data.set(P("EN_STATUS_LSB"), P("EN_STATUS_W"), bad ? 1 + rnd(4) : P("FSTAT_GOOD"));
  size_t stop = lanes.size();
  bool end_with_lane = stop > li && (combine_beats || chance(50));
  if (end_with_lane) stop--;
  for (; li < stop; ++li) drive.push_back(lanes[li]);
  if (end_with_lane) {
    end.lane = true;
    end.lane_bits = lanes.back().lane_bits;
  }
  drive.push_back(end);

  // expected events: brute force over the loaded strings of the packet's epoch
  std::vector<mw_ref::SearchString> search;
  for (auto& s : strings)
    if (s.cls >= 0 && !s.broken && key_in_bank(tables, epoch_bit, s)) search.push_back({s.bytes, s.cs, s.id});
  Expected xe;
  xe.rec = end;
  xe.rec.lane = false;
  xe.name = name;
  std::vector<uint8_t> all = f.hist;
  all.insert(all.end(), payload.begin(), payload.end());
  uint32_t seg_end = scan_off + uint32_t(payload.size());
  for (const auto& m : mw_ref::search_all(search, all, f.hist_off)) {
    const String* s = by_id[m.content_id];
    if (s->broken) continue;
    uint32_t start_off = uint32_t(m.start);
    uint32_t anchor_end = start_off + uint32_t(kLen[s->cls]) - 1;
    if (int32_t(uint32_t(m.end) - scan_off) < 0) continue;  // reported with an earlier segment
    if (int32_t(anchor_end - scan_off) < 0) {
      // anchor scanned with an earlier segment: found only through a saved chain
      if (!carry || !std::count(f.chains.begin(), f.chains.end(), Chain{start_off, s->cls})) continue;
      chain_events_expected++;
    } else if (int32_t(start_off - tail_off) < 0) {
      continue;  // starts before the tail mw_anc put in front
    }
    if (!s->qual.empty()) {
      if (!qualifier_found(*s, bytes, size_t(m.end - tail_off))) {
        qualifier_suppressed++;
        continue;
      }
      qualifier_passed++;
    }
    xe.events.push_back({m.content_id, uint32_t(m.end)});
  }
  // candidates open at the segment end, in queue order
  std::vector<Chain> open;
  if (!payload.empty()) {
    std::vector<Chain> tried;
    if (carry) tried = f.chains;
    for (uint32_t st = tail_off; st != seg_end; ++st)
      for (int c = 0; c < 3; ++c) {
        uint32_t aend = st + uint32_t(kLen[c]) - 1;
        if (int32_t(aend - scan_off) >= 0 && int32_t(aend - seg_end) < 0) tried.push_back({st, c});
      }
    std::sort(tried.begin(), tried.end());
    for (const Chain& t : tried)
      if (walk_open(all, size_t(t.first - f.hist_off), t.second, size_t(seg_end - t.first), epoch_bit)) open.push_back(t);
  }
  xe.cut = (!carry && !open.empty()) ? 1 : 0;
  xe.ovf = (carry && open.size() > 4) ? 1 : 0;
  events_expected_total += xe.events.size();
  expect_queue.push_back(xe);

  if (!bad) {
    if (carry) {
      if (open.size() > 4) {
        open.resize(4);
        overflows_expected++;
      }
      f.chains = open;
      chains_expected += open.size();
    } else if (f.udp) {
      f.chains.clear();
    }
    f.offset += uint32_t(payload.size());
    f.tail.assign(bytes.end() - std::min<size_t>(15, bytes.size()), bytes.end());
    f.hist = all;
    f.hist_off = seg_end - uint32_t(all.size());
    if (f.hist.size() > 1100) {
      f.hist.erase(f.hist.begin(), f.hist.end() - 1100);
      f.hist_off = seg_end - 1100;
    }
  }
  packets_sent++;
}

void add_token(int type) {
  Beat b;
  b.ctl = true;
  b.type = type;
  b.slot = uint32_t(16 + rnd(16));
  b.flow = uint32_t(rnd(1 << 22));
  b.tag = uint32_t(rnd(256));
  b.data = random_bits(1024);
  Expected x;
  x.rec = b;
  x.name = "token";
  if (type == REC_FILL) {
    Bits slice(CHAIN_W);
    for (int i = 0; i < CHAIN_W; ++i) slice.set(i, 1, b.data.get(CHAIN_LSB + i, 1));
    chain_shadow[b.slot] = slice;
  } else if (type == REC_EVICT && chain_shadow.count(b.slot)) {
    const Bits& slice = chain_shadow[b.slot];
    for (int i = 0; i < CHAIN_W; ++i) x.rec.data.set(CHAIN_LSB + i, 1, slice.get(i, 1));
  } else if (type == REC_EVICT) {
    x.ctl_check = false;  // slot never filled, slice undefined
  }
  drive.push_back(b);
  expect_queue.push_back(x);
}

// Eviction of a flow's slot, and its FILL with the slice the EVICT carried (run between)
void add_evict(int flow_index) {
  Beat b;
  b.ctl = true;
  b.type = REC_EVICT;
  b.slot = uint32_t(flow_index);
  b.flow = uint32_t(rnd(1 << 22));
  b.data = random_bits(1024);
  Expected x;
  x.rec = b;
  x.name = "flow evict";
  x.evict_count = int(flows[flow_index].chains.size());
  drive.push_back(b);
  expect_queue.push_back(x);
}

void add_fill(int flow_index) {
  Beat b;
  b.ctl = true;
  b.type = REC_FILL;
  b.slot = uint32_t(flow_index);
  b.flow = uint32_t(rnd(1 << 22));
  b.data = random_bits(1024);
  // The slot's EVICT must have left the unit before its FILL is sent back
  auto it = evicted.find(b.slot);
  if (it == evicted.end()) {
    error("fill of slot " + std::to_string(b.slot) + " without an evicted chain slice");
    return;
  }
  const Bits& slice = it->second;
  for (int i = 0; i < CHAIN_W; ++i) b.data.set(CHAIN_LSB + i, 1, slice.get(i, 1));
  Expected x;
  x.rec = b;
  x.name = "flow fill";
  drive.push_back(b);
  expect_queue.push_back(x);
}

std::vector<uint8_t> random_payload(size_t n, const std::vector<String>& pool, unsigned insert_percent) {
  static const char alphabet[] = "abcdeABCDE/-. 0123";
  std::vector<uint8_t> out;
  while (out.size() < n) {
    if (!pool.empty() && chance(insert_percent)) {
      const String& s = pool[rnd(pool.size())];
      for (uint8_t b : s.bytes) {
        uint8_t v = b;
        if (std::isalpha(v) && chance(s.cs ? 3 : 30)) v ^= 0x20;
        out.push_back(v);
      }
    } else {
      out.push_back(uint8_t(alphabet[rnd(sizeof(alphabet) - 1)]));
    }
  }
  out.resize(n);
  return out;
}

// ---------------------------------------------------------------------------
// Simulation

std::unique_ptr<Vmw_ver> dut;

void set_wide(uint32_t* dst, const Bits& b) {
  for (size_t i = 0; i < b.w.size(); ++i) dst[i] = b.w[i];
}

Bits get_wide(const uint32_t* src, int bits) {
  Bits b(bits);
  for (size_t i = 0; i < b.w.size(); ++i) b.w[i] = src[i];
  if (bits % 32) b.w.back() &= (1u << (bits % 32)) - 1;
  return b;
}

void tick() {
  dut->clk = 0;
  dut->eval();
  dut->clk = 1;
  dut->eval();
  cycle++;
}

void write_tables() {
  auto write = [&](int id, int bank, uint32_t addr, const Bits& data) {
    dut->tbl_valid = 1;
    dut->tbl_id = uint8_t(id);
    dut->tbl_bank = uint8_t(bank);
    dut->tbl_addr = addr;
    Bits d(512);
    for (size_t i = 0; i < data.w.size() && i < d.w.size(); ++i) d.w[i] = data.w[i];
    set_wide(dut->tbl_data.data(), d);
    tick();
  };
  for (size_t a = 0; a < tables.nodes.size(); ++a) write(P("TBL_VER_NODE"), 0, uint32_t(a), tables.nodes[a]);
  for (size_t a = 0; a < tables.quals.size(); ++a) write(P("TBL_VER_QUAL"), 0, uint32_t(a), tables.quals[a]);
  for (int bank = 0; bank < 2; ++bank)
    for (auto& x : tables.index[bank]) {
      Bits d(64);
      d.w[0] = uint32_t(x.second);
      d.w[1] = uint32_t(x.second >> 32);
      write(P("TBL_VER_INDEX"), bank, x.first, d);
    }
  dut->tbl_valid = 0;
}

// Output checking
struct Monitor {
  bool open = false;
  std::vector<Event> seen;
  std::vector<uint32_t> seen_start;
  uint64_t events = 0, records = 0, last_progress = 0;
  uint64_t evt_counts[7] = {0, 0, 0, 0, 0, 0, 0};

  void check_record(const Beat& out) {
    if (expect_queue.empty()) {
      error("record with nothing expected");
      return;
    }
    Expected x = expect_queue.front();
    expect_queue.pop_front();
    if (out.type != x.rec.type || out.slot != x.rec.slot || out.flow != x.rec.flow || out.tag != x.rec.tag) {
      error("record header mismatch in " + x.name + ": type " + std::to_string(out.type) + " expected " +
            std::to_string(x.rec.type));
      return;
    }
    Bits got = out.data, want = x.rec.data;
    if (x.evict_count >= 0) {
      Bits slice(CHAIN_W);
      for (int i = 0; i < CHAIN_W; ++i) slice.set(i, 1, got.get(CHAIN_LSB + i, 1));
      evicted[out.slot] = slice;
      if (int(slice.get(0, P("CX_CHAIN_CNT_W"))) != x.evict_count)
        error("EVICT chain count " + std::to_string(slice.get(0, P("CX_CHAIN_CNT_W"))) + " expected " +
              std::to_string(x.evict_count));
      for (int i = 0; i < CHAIN_W; ++i) got.set(CHAIN_LSB + i, 1, 0), want.set(CHAIN_LSB + i, 1, 0);
    }
    if (x.rec.type == REC_END) {
      if (x.ovf >= 0 && int(got.get(EN_OVF, 1)) != x.ovf)
        error("END chain overflow flag " + std::to_string(got.get(EN_OVF, 1)) + " in " + x.name);
      if (x.cut >= 0 && int(got.get(EN_CUT, 1)) != x.cut)
        error("END cut flag " + std::to_string(got.get(EN_CUT, 1)) + " in " + x.name);
      got.set(EN_OVF, 1, 0);
      got.set(EN_CUT, 1, 0);
      want.set(EN_OVF, 1, 0);
      want.set(EN_CUT, 1, 0);
    }
    if (x.ctl_check && !(got == want)) error("record data changed in " + x.name);
    if (x.rec.type == REC_START) {
      if (open) error("START inside a packet");
      open = true;
      seen.clear();
      seen_start.clear();
    }
    if (x.rec.type == REC_END) {
      last_end_cycle = cycle;
      if (!open) error("END outside a packet");
      open = false;
      std::vector<Event> want_ev = x.events, got_ev = seen;
      std::sort(want_ev.begin(), want_ev.end());
      std::sort(got_ev.begin(), got_ev.end());
      if (want_ev != got_ev) {
        error("events of " + x.name + ": expected " + std::to_string(want_ev.size()) + " seen " +
              std::to_string(got_ev.size()));
        for (auto& g : got_ev)
          if (!std::count(want_ev.begin(), want_ev.end(), g)) {
            const String* z = by_id[g.content];
            std::printf("   unexpected %u@%u: length %zu, qualifier length %zu case %d dist %u window %u\n", g.content, g.end,
                        z->bytes.size(), z->qual.size(), z->qual_cs, z->qual_dist, z->qual_window);
          }
        for (size_t i = 0; i < std::max(want_ev.size(), got_ev.size()) && i < 12; ++i) {
          std::printf("   expected %s   seen %s\n",
                      i < want_ev.size() ? (std::to_string(want_ev[i].content) + "@" + std::to_string(want_ev[i].end)).c_str() : "-",
                      i < got_ev.size() ? (std::to_string(got_ev[i].content) + "@" + std::to_string(got_ev[i].end)).c_str() : "-");
        }
      }
      // order: start offset, then anchor class, then end offset
      for (size_t i = 1; i < seen.size(); ++i) {
        auto rank = [&](size_t k) {
          return std::make_tuple(seen_start[k] - seen_start[0], by_id[seen[k].content]->cls, seen[k].end - seen_start[0]);
        };
        if (rank(i) < rank(i - 1)) {
          error("events out of order in " + x.name);
          break;
        }
      }
    }
  }

  void sample() {
    for (int i = 0; i < 7; ++i)
      if ((dut->evt >> i) & 1) evt_counts[i]++;
    if (!(dut->dn_valid && dut->dn_ready)) return;
    last_progress = cycle;
    Beat out;
    out.ctl = dut->dn_ctl_valid;
    out.lane = dut->dn_lane_valid;
    if (out.lane) {
      uint64_t lane = dut->dn_lane;
      Event e{uint32_t(lane & 0x3FFF), uint32_t(lane >> 14)};
      bool token = out.ctl && dut->dn_type != REC_START && dut->dn_type != REC_END;
      if (token) error("lane beat with a token");
      if (out.ctl && dut->dn_type == REC_START) {
        // lane after the START in the same beat
        out.type = dut->dn_type;
        out.slot = dut->dn_slot;
        out.flow = dut->dn_flow;
        out.tag = dut->dn_tag;
        out.data = get_wide(dut->dn_data.data(), 1024);
        check_record(out);
        out.ctl = false;
      }
      if (!open) error("event outside a packet");
      auto it = by_id.find(e.content);
      if (it == by_id.end()) {
        error("event with unknown content " + std::to_string(e.content));
      } else {
        seen.push_back(e);
        seen_start.push_back(e.end - uint32_t(it->second->bytes.size()) + 1);
      }
      events++;
    }
    if (out.ctl) {
      out.type = dut->dn_type;
      out.slot = dut->dn_slot;
      out.flow = dut->dn_flow;
      out.tag = dut->dn_tag;
      out.data = get_wide(dut->dn_data.data(), 1024);
      check_record(out);
      records++;
    }
  }
} mon;

unsigned up_gap_percent = 10, dn_stall_percent = 20;

// Runs until the driver and the expectations are drained
bool run(uint64_t limit, uint64_t reset_at = 0) {
  uint64_t start = cycle;
  bool first = true;  // the first beat is offered at once, also right after a reset
  mon.last_progress = cycle;
  bool holding = false;
  Beat cur;
  while (!drive.empty() || holding || !expect_queue.empty()) {
    if (cycle - mon.last_progress > 20000 || cycle - start > limit) {
      error("watchdog: no output progress, " + std::to_string(expect_queue.size()) + " records outstanding, " +
            std::to_string(drive.size()) + " beats not sent" +
            (expect_queue.empty() ? std::string() : ", next " + expect_queue.front().name));
      return false;
    }
    if (reset_at && cycle - start == reset_at) {
      // reset in mid-traffic: drop what is in flight, restart on a packet boundary
      dut->rst_n = 0;
      dut->up_valid = 0;
      for (int i = 0; i < 3; ++i) tick();
      dut->rst_n = 1;
      holding = false;
      expect_queue.clear();
      drive.clear();
      mon.open = false;
      for (auto& f : flows) {
        f.tail.clear();
        f.hist.clear();
        f.hist_off = f.offset;
        f.chains.clear();
        f.fresh_next = true;
      }
      return true;
    }
    if (!holding && !drive.empty() && (first || !chance(up_gap_percent))) {
      first = false;
      cur = drive.front();
      drive.pop_front();
      holding = true;
    }
    dut->up_valid = holding;
    dut->up_ctl_valid = holding && cur.ctl;
    dut->up_type = uint8_t(cur.type);
    dut->up_slot = uint16_t(cur.slot);
    dut->up_flow = cur.flow;
    dut->up_tag = uint8_t(cur.tag);
    set_wide(dut->up_data.data(), cur.data);
    dut->up_lane_valid = holding && cur.lane;
    set_wide(dut->up_lane.data(), cur.lane_bits);
    dut->dn_ready = !chance(dn_stall_percent);
    dut->clk = 0;
    dut->eval();
    bool accepted = dut->up_valid && dut->up_ready;
    mon.sample();
    dut->clk = 1;
    dut->eval();
    cycle++;
    if (accepted) {
      holding = false;
      last_accept_cycle = cycle;
    }
  }
  dut->up_valid = 0;
  return true;
}

}  // namespace

// Full set: 16,384 strings with the generator's length mix, each placed as it is made (a
// string the compiler refuses is made again), loaded and searched for in random traffic
constexpr size_t kFullSet = 16384;
constexpr size_t kPatternPool = 49152;

void run_fullset() {
  static const char text[] = "abcdefghijklmnopqrstuvwxyz/.-_ =:0123456789ABCDEFGHIJKLMNOPQRSTUVWXYZ";
  size_t remade = 0;
  while (strings.size() < kFullSet) {
    uint64_t r = rnd(100);
    size_t n = r < 33 ? 4 + rnd(4) : (r < 83 ? 8 + rnd(33) : (r < 98 ? 41 + rnd(160) : 201 + rnd(824)));
    String x;
    bool binary = chance(30);
    for (size_t i = 0; i < n; ++i) x.bytes.push_back(binary ? uint8_t(rnd(256)) : uint8_t(text[rnd(sizeof(text) - 1)]));
    x.cs = chance(75);
    x.id = uint32_t(strings.size() + 1);
    std::vector<String> one{x};
    place(tables, one);
    if (one[0].cls < 0) {
      remade++;
      continue;
    }
    strings.push_back(one[0]);
  }
  emit_all(tables, 0.0);
  for (auto& x : strings) {
    by_id[x.id] = &x;
    by_key[Key{x.cls, folded_prefix(x.bytes, kLen[x.cls])}].push_back(&x);
  }
  size_t per_class[3] = {0, 0, 0};
  for (auto& [key, trie] : tables.trees) per_class[key.cls]++;
  std::printf("full set: %zu strings, %zu made again after a refusal, anchors %zu/%zu/%zu, %zu nodes of %zu\n",
              strings.size(), remade, per_class[0], per_class[1], per_class[2], tables.nodes.size(), kPatternPool);
  if (tables.nodes.size() > kPatternPool) {
    error("full set needs more nodes than the pattern memory holds");
    return;
  }

  dut = std::make_unique<Vmw_ver>();
  dut->rst_n = 0;
  dut->dn_ready = 1;
  for (int i = 0; i < 4; ++i) tick();
  dut->rst_n = 1;
  write_tables();
  std::vector<String> pool;
  for (int i = 0; i < 3000; ++i) pool.push_back(strings[rnd(strings.size())]);
  for (int k = 0; k < 40; ++k) {
    int flow = int(rnd(4));
    size_t len = chance(30) ? 1 + rnd(20) : 200 + rnd(1300);
    add_packet(flow, random_payload(len, pool, 6), 0, "full set", 3);
  }
  run(4000000);
  std::printf("full set: packets %llu, events seen %llu, expected %llu, chains saved %llu\n",
              (unsigned long long)packets_sent, (unsigned long long)mon.events,
              (unsigned long long)events_expected_total, (unsigned long long)mon.evt_counts[4]);
  if (mon.events == 0) error("full set: no events");
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  bool fullset = false;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strcmp(argv[i], "+fullset") == 0) fullset = true;
  }
  rng.seed(0x5eed0000 + seed);
  std::printf("seed %llu\n", (unsigned long long)seed);
  for (const char* f : {"rtl/include/mw_stream.vh", "rtl/include/mw_tbl.vh", "rtl/include/mw_ctx.vh"}) {
    auto part = mw_ref::read_vh_localparams(f);
    vh.insert(part.begin(), part.end());
  }
  REC_START = P("REC_START");
  REC_END = P("REC_END");
  REC_FILL = P("REC_FILL");
  REC_EVICT = P("REC_EVICT");
  REC_FLUSH = P("REC_FLUSH");
  PL_COUNT = P("PL_COUNT_LSB");
  PL_OFF = P("PL_OFF_LSB");
  PL_HITS = P("PL_HITS_LSB");
  PL_TAIL = P("PL_TAIL_LSB");
  PL_LAST = P("PL_LAST_LSB");
  ST_EPOCH = P("ST_EPOCH_LSB");
  EN_CUT = P("EN_VER_CUT_LSB");
  EN_OVF = P("EN_VER_CHAIN_OVF_LSB");
  CHAIN_LSB = P("CX_CHAIN_CNT_LSB");
  CHAIN_W = P("CX_CHAINS_LSB") + P("CX_CHAIN_N") * P("CX_CHAIN_W") - CHAIN_LSB;
  if (fullset) {
    run_fullset();
    dut->final();
    dut.reset();
    if (errors) {
      std::printf("FAIL test-ver full set seed %llu (%u errors)\n", (unsigned long long)seed, errors);
      return 1;
    }
    std::printf("PASS test-ver full set seed %llu\n", (unsigned long long)seed);
    return 0;
  }

  // string set: directed strings first, then random ones
  auto add = [&](const std::string& text, bool cs) {
    String s;
    s.bytes.assign(text.begin(), text.end());
    s.cs = cs;
    s.id = uint32_t(strings.size() + 1);
    strings.push_back(s);
  };
  add(std::string(100, 'A'), false);             // DR-6
  for (const char* t : {"/cgi-bin/phf", "/cgi-bin/wrap", "/cgi-bin/test-cgi", "/cgi-bin/php", "/cgi-bin/nph-test-cgi"})
    add(t, false);                               // DR-7
  add("user-agent", false);                      // case pairs
  add("User-Agent: Mozilla", true);
  add("password", false);
  add("PASSWORD", true);
  add("Host", true);
  add("GET /index", true);
  add("get /index.html", false);
  add("attack!", false);  // with a qualifier, below
  strings.back().qual = {'x', '='};
  strings.back().qual_dist = 2;
  strings.back().qual_window = 5;
  add("qualme!!", false);  // 3-byte qualifier over 32 positions, two window reads
  strings.back().qual = {'a', 'b', 'c'};
  strings.back().qual_dist = 1;
  strings.back().qual_window = 32;
  add("xyabcdefghijklmnopq", true);  // start order across beats: class 16 before class 4
  strings.back().force_cls = 2;
  add("abcd", true);
  strings.back().force_cls = 0;
  add("glue: wrong predecessor tag in the second fragment", false);
  strings.back().force_cls = 2;
  add("glue: root of kind middle", false);
  strings.back().force_cls = 1;
  // case twins of 4 to 7 bytes, both in one tree
  for (const char* t : {"Twin", "TwinS", "TwinSx", "TwinSxy"}) {
    add(t, true);
    strings.back().force_cls = 0;
    std::string lower(t);
    for (auto& ch : lower) ch = char(std::tolower(ch));
    add(lower, false);
    strings.back().force_cls = 0;
  }
  // wide nodes: 9 children, and 230 children (every folded byte value)
  for (const char* c = "abcde0123"; *c; ++c) {
    add(std::string("nine") + *c + "-", false);
    strings.back().force_cls = 0;
  }
  for (int v = 0; v < 256; ++v) {
    if (v >= 'A' && v <= 'Z') continue;
    std::string t = "fan/";
    t.push_back(char(v));
    t += v % 3 ? "x" : "yz";
    add(t, v % 5 == 0);
    strings.back().force_cls = 0;
  }
  add("L1024", true);  // 1,024-byte string for the latency figure, bytes set below
  for (int i = 0; i < 1019; ++i) strings.back().bytes.push_back(uint8_t("fghijkmnrstuvwyz"[i % 16]));
  const int directed_count = int(strings.size());
  static const char alphabet[] = "abcdeABCDE/-. 0123";
  while (strings.size() < 700) {
    size_t n = 4 + (chance(70) ? rnd(12) : (chance(80) ? rnd(60) : rnd(1021)));
    std::string t;
    for (size_t i = 0; i < n; ++i) t.push_back(alphabet[rnd(sizeof(alphabet) - 1)]);
    add(t, chance(30));
    if (chance(20)) {
      String& x = strings.back();
      size_t qn = chance(50) ? 1 : (chance(60) ? 2 : 3);
      for (size_t i = 0; i < qn; ++i) x.qual.push_back(uint8_t(alphabet[rnd(sizeof(alphabet) - 1)]));
      x.qual_cs = chance(50);
      x.qual_dist = uint32_t(chance(70) ? rnd(40) : (chance(80) ? rnd(300) : rnd(2048)));
      x.qual_window = uint32_t(1 + rnd(32));
    }
  }
  build(tables, strings, 0.5);
  // table errors: the glue logic must refuse these paths
  for (auto& s : strings) {
    if (s.cls < 0) continue;
    std::string text(s.bytes.begin(), s.bytes.end());
    bool bad_tag = text == "glue: wrong predecessor tag in the second fragment";
    bool bad_kind = text == "glue: root of kind middle";
    if (!bad_tag && !bad_kind) continue;
    uint32_t crc = anchor_crc(folded_prefix(s.bytes, kLen[s.cls]));
    uint32_t addr = (uint32_t(s.cls) << 15) | (crc & 0x7FFF);
    for (auto& x : tables.index[0]) {
      if (x.first != addr) continue;
      int root = int(x.second >> P("VX_ROOT_LSB"));
      Bits& r = tables.nodes[root];
      if (bad_kind) {
        r.set(P("VN_KIND_LSB"), 2, 2);
        s.live_limit = 0;
      } else {
        s.live_limit = size_t(r.get(P("VN_LEN_LSB"), 6));
        int child = int(r.get(P("VN_CHILD_LSB") + 8, 16));
        Bits& c = tables.nodes[child];
        c.set(P("VN_PRED_LSB"), 8, (c.get(P("VN_PRED_LSB"), 8) + 1) & 0xFF);
      }
      s.broken = true;
    }
    if (!s.broken) error("table error case not set up");
  }
  size_t rejected = 0;
  for (auto& s : strings) {
    if (s.cls < 0) rejected++;
    by_id[s.id] = &s;
    if (s.cls >= 0) by_key[Key{s.cls, folded_prefix(s.bytes, kLen[s.cls])}].push_back(&s);
  }
  std::printf("strings %zu, placed %zu, rejected by the compiler limits %zu, nodes %zu\n", strings.size(),
              strings.size() - rejected, rejected, tables.nodes.size());
  for (int i = 0; i < directed_count; ++i)
    if (strings[i].cls < 0) error("directed string " + std::to_string(i + 1) + " not placed");
  size_t wide_nodes = 0, twin_nodes = 0, select_nodes = 0;
  for (auto& b : tables.nodes) {
    if (b.get(P("VN_SELECT_LSB"), 1)) select_nodes++;
    if (b.get(P("VN_SELECT_LSB"), 1) && b.get(P("VN_END_LSB"), 1)) twin_nodes++;
    if (b.get(P("VN_WIDE_LSB"), 1) && b.get(P("VN_WIDE_BITS_LSB"), 3)) wide_nodes++;
  }
  std::printf("wide nodes %zu, select nodes %zu, of them case twins %zu\n", wide_nodes, select_nodes, twin_nodes);
  if (wide_nodes < 2 || twin_nodes < 4) error("wide nodes or case twins missing from the tables");

  dut = std::make_unique<Vmw_ver>();
  dut->rst_n = 0;
  dut->up_valid = 1;  // offered during reset, must not be taken
  dut->dn_ready = 1;
  for (int i = 0; i < 4; ++i) {
    tick();
    if (dut->up_ready) error("up_ready during reset");
  }
  dut->rst_n = 1;
  dut->up_valid = 0;
  write_tables();

  std::vector<String> placed;
  for (auto& s : strings)
    if (s.cls >= 0) placed.push_back(s);
  std::vector<String> directed(placed.begin(), placed.begin() + directed_count);

  // directed: first access right after a reset
  dut->rst_n = 0;
  tick();
  dut->rst_n = 1;
  add_packet(0, random_payload(40, directed, 30), 0, "first after reset", 0);
  run(100000);

  // DR-6: 'A' x 100 against 1,000 'A' bytes, every match reported
  add_packet(1, std::vector<uint8_t>(1000, 'A'), 0, "DR-6 run of A", 0, 1, true);
  add_packet(1, std::vector<uint8_t>(1000, 'a'), 0, "DR-6 run of a", 0, 1);
  run(200000);

  // DR-7: five /cgi-bin/ strings, whole and split after the prefix
  {
    std::string req = "GET /cgi-bin/phf /cgi-bin/wrap /cgi-bin/test-cgi /cgi-bin/php /cgi-bin/nph-test-cgi x";
    add_packet(2, std::vector<uint8_t>(req.begin(), req.end()), 0, "DR-7 whole", 0, 0, true);
    std::string a = "GET /cgi-bin/", b = "phf HTTP/1.0";
    add_packet(3, std::vector<uint8_t>(a.begin(), a.end()), 0, "DR-7 split first", 0, 1, true);
    add_packet(3, std::vector<uint8_t>(b.begin(), b.end()), 0, "DR-7 split second", 0, 0);
    run(100000);
    // the request as 1-byte segments: every string crosses a boundary
    for (size_t i = 0; i < req.size(); ++i)
      add_packet(6, std::vector<uint8_t>(1, uint8_t(req[i])), 0, "DR-7 1-byte segments", 0, -1, i == 0);
    run(100000);
  }

  // case-sensitive and case-insensitive pairs
  {
    std::string t = "USER-AGENT: mozilla User-Agent: Mozilla user-agent: MOZILLA password PASSWORD Password "
                    "host HOST Host GET /index.html get /INDEX.HTML GET /INDEX";
    add_packet(4, std::vector<uint8_t>(t.begin(), t.end()), 0, "case pairs", 0, -1, true);
    run(100000);
  }

  // qualifier bound to "attack!": "x=" must start 2 to 6 bytes after its last byte
  {
    std::string t = "attack! x= attack!    x= attack!x= Attack!  X= attack!      x=";
    add_packet(7, std::vector<uint8_t>(t.begin(), t.end()), 0, "qualifier", 0, -1, true);
    std::string v = "qualme!!" + std::string(31, '.') + "abc qualme!!" + std::string(32, '.') + "abc";
    add_packet(9, std::vector<uint8_t>(v.begin(), v.end()), 0, "qualifier at the window's last start", 0, -1, true);
    std::string w = std::string(26, '.') + "xyabcdefghijklmnopq..";
    add_packet(11, std::vector<uint8_t>(w.begin(), w.end()), 0, "start order across beats", 0, -1, true);
    std::string g = "glue: wrong predecessor tag in the second fragment, glue: root of kind middle";
    add_packet(12, std::vector<uint8_t>(g.begin(), g.end()), 0, "table errors", 0, -1, true);
    std::string u = "attack!  x";
    add_packet(8, std::vector<uint8_t>(u.begin(), u.end()), 0, "qualifier past the end", 0, -1, true);
    run(100000);
  }

  // latency: a 1,024-byte string ending in the last beat, from that beat to the END
  {
    up_gap_percent = 0;
    dn_stall_percent = 0;
    const String& big = strings[directed_count - 1];
    std::vector<uint8_t> payload(big.bytes);
    add_packet(10, payload, 0, "1,024-byte string", 0, 0, true);
    uint64_t last_beat = 0, end_out = 0;
    size_t beats = drive.size();
    uint64_t begin = cycle;
    run(100000);
    (void)beats;
    last_beat = last_accept_cycle;
    end_out = last_end_cycle;
    std::printf("latency: 1,024-byte string, last input beat to END %llu cycles (%llu cycles in all)\n",
                (unsigned long long)(end_out - last_beat), (unsigned long long)(cycle - begin));
    if (end_out - last_beat > 64) error("1,024-byte string latency over 64 cycles");
    up_gap_percent = 10;
    dn_stall_percent = 20;
  }

  // a long segment whose only hits are in its first beat, then 6,000 bytes without one
  {
    std::string t = "attack! x= " + std::string(6000, 'z') + " attack! x=";
    add_packet(13, std::vector<uint8_t>(t.begin(), t.end()), 0, "long segment, hits at both ends", 0, -1, true);
    run(100000);
  }

  // a string cut by the segment end
  {
    std::string t = "xx /cgi-bin/nph-te";
    add_packet(5, std::vector<uint8_t>(t.begin(), t.end()), 0, "cut at end", 0, 1, true);
    run(100000);
  }

  // case twins and wide nodes, whole and split after every byte
  {
    std::string t = "Twin twin TWIN TwinSxy twinsxy TwinSx twinS nine0- ninee- NINEA- ";
    for (int v = 0; v < 256; v += 7) {
      t += "fan/";
      t.push_back(char(v));
      t += v % 3 ? "x " : "yz ";
    }
    add_packet(13, std::vector<uint8_t>(t.begin(), t.end()), 0, "case twins and wide nodes", 0, -1, true);
    run(200000);
    for (size_t cut = 1; cut < 40; ++cut) {
      add_packet(13, std::vector<uint8_t>(t.begin(), t.begin() + cut), 0, "twins and wide nodes split", 0, -1, true);
      add_packet(13, std::vector<uint8_t>(t.begin() + cut, t.end()), 0, "twins and wide nodes, second part", 0);
    }
    run(400000);
  }

  // pending chains: strings across 2 and 3 segments, 1-byte middle segments
  {
    std::string t = "xx /cgi-bin/test-cgi and /cgi-bin/nph-test-cgi yy";
    for (size_t cut1 = 5; cut1 < 30; cut1 += 3) {
      size_t cut2 = cut1 + 1;
      add_packet(14, std::vector<uint8_t>(t.begin(), t.begin() + cut1), 0, "three segments, first", 0, -1, true);
      add_packet(14, std::vector<uint8_t>(t.begin() + cut1, t.begin() + cut2), 0, "three segments, 1-byte middle", 0);
      add_packet(14, std::vector<uint8_t>(t.begin() + cut2, t.end()), 0, "three segments, last", 0);
    }
    run(200000);
    // anchor in the last byte, then a 1-byte segment
    std::string u = "...User-Agent: Mozilla/5.0 password";
    for (size_t cut = 4; cut + 2 < u.size(); ++cut) {
      add_packet(15, std::vector<uint8_t>(u.begin(), u.begin() + cut), 0, "anchor in the last byte", 0, -1, true);
      add_packet(15, std::vector<uint8_t>(u.begin() + cut, u.begin() + cut + 1), 0, "1-byte segment after it", 0);
      add_packet(15, std::vector<uint8_t>(u.begin() + cut + 1, u.end()), 0, "rest after the 1-byte segment", 0);
    }
    run(400000);
  }

  // a 1,024-byte string across a jumbo boundary and across many small segments
  {
    const String& big = strings[directed_count - 1];
    std::vector<uint8_t> jumbo = random_payload(9000 - 600, {}, 0);
    jumbo.insert(jumbo.end(), big.bytes.begin(), big.bytes.begin() + 600);
    add_packet(10, jumbo, 0, "jumbo ending inside the 1,024-byte string", 0, -1, true);
    add_packet(10, std::vector<uint8_t>(big.bytes.begin() + 600, big.bytes.end()), 0, "rest of the 1,024-byte string", 0);
    run(400000);
    for (int round = 0; round < 3; ++round) {
      std::vector<uint8_t> text = random_payload(20, {}, 0);
      text.insert(text.end(), big.bytes.begin(), big.bytes.end());
      size_t at = 0;
      bool first_segment = true;
      while (at < text.size()) {
        size_t n = std::min(text.size() - at, size_t(round == 0 ? 1 + rnd(3) : 1 + rnd(120)));
        add_packet(10, std::vector<uint8_t>(text.begin() + at, text.begin() + at + n), 0, "1,024-byte string in small segments",
                   0, -1, first_segment);
        first_segment = false;
        at += n;
      }
      run(2000000);
    }
  }

  // more than 4 open chains: fail open keeps the first 4
  {
    add_packet(1, std::vector<uint8_t>(150, 'a'), 0, "many open chains", 0, -1, true);
    add_packet(1, std::vector<uint8_t>(120, 'A'), 0, "first 4 chains resumed", 0);
    std::string t = "xx /cgi-bin/nph-test-cgi /cgi-bin/test-cgi /cgi-bin/php /cgi-bin/wrap /cgi-bin/phf";
    std::vector<uint8_t> v(t.begin(), t.end());
    add_packet(2, std::vector<uint8_t>(v.begin(), v.begin() + 29), 0, "five chains, first", 0, -1, true);
    add_packet(2, std::vector<uint8_t>(v.begin() + 29, v.end()), 0, "five chains, second", 0);
    run(400000);
  }

  // eviction of the slot between segments, chains put back by FILL
  {
    std::string t = "xx /cgi-bin/test-cgi and GET /index.html and password yy";
    for (size_t cut : {size_t(8), size_t(14), size_t(30), size_t(50)}) {
      add_packet(3, std::vector<uint8_t>(t.begin(), t.begin() + cut), 0, "before eviction", 0, -1, true);
      add_evict(3);
      run(200000);
      add_fill(3);
      add_packet(3, std::vector<uint8_t>(t.begin() + cut, t.end()), 0, "after the fill", 0);
      run(200000);
    }
    // an EVICT right behind the flow's packet waits for its chains
    add_packet(3, std::vector<uint8_t>(t.begin(), t.begin() + 10), 0, "evict behind the packet", 0, -1, true);
    add_evict(3);
    run(200000);
    add_fill(3);
    add_packet(3, std::vector<uint8_t>(t.begin() + 10, t.end()), 0, "after the second fill", 0);
    run(200000);
  }

  // discontinuity, epoch change, bad END and UDP
  {
    std::string t = "xx /cgi-bin/test-cgi and GET /index.html yy";
    std::vector<uint8_t> a(t.begin(), t.begin() + 12), b(t.begin() + 12, t.end());
    add_packet(4, a, 0, "before a discontinuity", 0, -1, true);
    next_disc = true;
    add_packet(4, b, 0, "discontinuity", 0);
    add_packet(4, a, 0, "before an epoch change", 0);
    next_epoch_chg = true;
    add_packet(4, b, 0, "epoch change", 0);
    add_packet(4, a, 0, "before a bad END", 0);
    next_bad = true;
    add_packet(4, random_payload(30, {}, 0), 0, "bad END", 0);
    add_packet(4, b, 0, "after the bad END", 0);
    run(200000);
    flows[5].udp = true;
    add_packet(5, a, 0, "UDP cut", 0, -1, true);
    add_packet(5, b, 0, "UDP next", 0);
    run(200000);
    flows[5].udp = false;
  }

  // random traffic on fixed seeds, with backpressure, false hits, tokens and both epochs
  for (int round = 0; round < 4; ++round) {
    up_gap_percent = round == 0 ? 0 : 5 + 10 * round;
    dn_stall_percent = round == 0 ? 0 : 10 + 15 * round;
    for (int k = 0; k < 150; ++k) {
      int r = int(rnd(100));
      if (r < 8) {
        add_token(chance(50) ? REC_FILL : (chance(70) ? REC_EVICT : REC_FLUSH));
        continue;
      }
      size_t len = chance(20) ? rnd(4) : (chance(70) ? rnd(300) : rnd(3000));
      int flow = int(rnd(16));
      int epoch = chance(95) ? flows[flow].epoch : 1 - flows[flow].epoch;
      next_disc = chance(3);
      next_bad = chance(3);
      flows[flow].udp = flow == 15;
      add_packet(flow, random_payload(len, placed, 8), epoch, "random " + std::to_string(round), 20);
    }
    if (!run(2000000)) break;
    for (int k = 0; k < 4; ++k) add_evict(int(rnd(15)));
    if (!run(200000)) break;
    for (auto& [slot, slice] : evicted)
      if (slot < 16) add_fill(int(slot));
    evicted.clear();
    if (!run(200000)) break;
  }

  if (mon.evt_counts[0] != mon.events) error("evt match count differs from events seen");

  // throughput: small packets and full-size segments, no stalls on either side, strings
  // without long runs of one byte
  {
    std::vector<String> plain(placed.begin() + directed_count, placed.end());
    up_gap_percent = 0;
    dn_stall_percent = 0;
    combine_beats = true;
    enum Flows { kRandom, kInTurn, kOne };
    struct Case {
      const char* name;
      size_t bytes;
      unsigned insert;
      unsigned false_permille;
      Flows flows;
      bool whole_string;
    };
    // Flows in turn means no packet finds an older one of its flow in flight, as with many
    // flows at the top. One flow means every packet finds the one before it. A whole string
    // is one of 4 to 6 bytes at the start of the packet.
    std::vector<String> short_plain;
    for (const String& x : plain)
      if (x.bytes.size() <= 6 && x.qual.empty() && !x.broken && x.cls >= 0) short_plain.push_back(x);
    if (short_plain.empty()) error("no string of 4 to 6 bytes for the whole-string cases");
    for (const Case& k : {Case{"6-byte packets", 6, 0, 0, kRandom, false},
                          Case{"6-byte packets with hits", 6, 0, 30, kRandom, false},
                          Case{"1,460-byte packets, 1 false hit in 1,000 windows", 1460, 0, 1, kRandom, false},
                          Case{"1,460-byte packets, a string every 50 bytes", 1460, 2, 3, kRandom, false},
                          Case{"6-byte packets, a string in each, flows in turn", 6, 0, 30, kInTurn, true},
                          Case{"6-byte packets without hits, one flow", 6, 0, 0, kOne, false},
                          Case{"6-byte packets, a string in each, one flow", 6, 0, 0, kOne, true}}) {
      uint64_t begin = cycle;
      size_t beats = drive.size();
      for (int n = 0; n < 200; ++n) {
        int flow = k.flows == kInTurn ? n % 16 : 0;
        if (k.whole_string) {
          std::vector<uint8_t> payload = short_plain[rnd(short_plain.size())].bytes;
          std::vector<uint8_t> filler = random_payload(k.bytes - payload.size(), plain, 0);
          payload.insert(payload.end(), filler.begin(), filler.end());
          add_packet(flow, payload, 0, k.name, k.false_permille);
        } else if (k.flows == kOne) {
          add_packet(flow, random_payload(k.bytes, plain, k.insert), 0, k.name, k.false_permille);
        } else {
          add_packet(int(rnd(16)), random_payload(k.bytes, plain, k.insert), 0, k.name, k.false_permille);
        }
      }
      beats = drive.size() - beats;
      run(2000000);
      std::printf("throughput %s: %.2f cycles per packet, %zu input beats in %llu cycles\n", k.name,
                  double(cycle - begin) / 200, beats, (unsigned long long)(cycle - begin));
    }
    combine_beats = false;
  }

  // reset in mid-traffic, then traffic again
  for (int k = 0; k < 40; ++k) add_packet(int(rnd(16)), random_payload(rnd(800), placed, 8), 0, "before reset", 20);
  run(2000000, 300);
  for (int k = 0; k < 40; ++k) add_packet(int(rnd(16)), random_payload(rnd(800), placed, 8), 0, "after reset", 20);
  run(2000000);

  // reset with the queue full (a run of 'A'), then a packet offered in the first cycle
  add_packet(1, std::vector<uint8_t>(2000, 'A'), 0, "reset with a full queue", 0, -1, true);
  run(2000000, 40 + rnd(40));
  add_packet(2, random_payload(300, directed, 30), 0, "first after the second reset", 0, -1, true);
  add_packet(1, std::vector<uint8_t>(1000, 'A'), 0, "DR-6 after the second reset", 0, 1, true);
  run(2000000);

  std::printf("cycles %llu, packets %llu, events seen %llu (expected %llu before the reset cut), records %llu\n",
              (unsigned long long)cycle, (unsigned long long)packets_sent, (unsigned long long)mon.events,
              (unsigned long long)events_expected_total, (unsigned long long)mon.records);
  std::printf("strings with a qualifier: %llu matches reported, %llu without their qualifier\n",
              (unsigned long long)qualifier_passed, (unsigned long long)qualifier_suppressed);
  std::printf("evt counts: match %llu, false %llu, overflow %llu, cut %llu, chain saved %llu, resumed %llu, dropped %llu\n",
              (unsigned long long)mon.evt_counts[0], (unsigned long long)mon.evt_counts[1],
              (unsigned long long)mon.evt_counts[2], (unsigned long long)mon.evt_counts[3],
              (unsigned long long)mon.evt_counts[4], (unsigned long long)mon.evt_counts[5],
              (unsigned long long)mon.evt_counts[6]);
  std::printf("chains expected saved %llu (before the reset cut), events through chains %llu, overflows %llu\n",
              (unsigned long long)chains_expected, (unsigned long long)chain_events_expected,
              (unsigned long long)overflows_expected);
  if (chain_events_expected == 0 || overflows_expected == 0) error("no chain events or overflows exercised");
  dut->final();
  dut.reset();
  if (errors) {
    std::printf("FAIL test-ver seed %llu (%u errors)\n", (unsigned long long)seed, errors);
    return 1;
  }
  std::printf("PASS test-ver seed %llu\n", (unsigned long long)seed);
  return 0;
}
