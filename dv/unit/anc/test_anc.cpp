// mw_anc unit test: packet buffer model, Bloom images and an H3 reference in C++
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <regex>
#include <sstream>
#include <string>
#include <vector>

#include "../../common/bits.h"
#include "../../model/ref/mw_ref_bloom.h"
#include "Vmw_anc.h"
#include "verilated.h"

namespace {

// Test sizes
constexpr int kSlots = 64;
constexpr int kCells = 4096;
constexpr int kCellBytes = 256;
constexpr uint64_t kWatchdog = 20000;

std::mt19937_64 rng(0x616e63ull);
unsigned errors = 0;
uint64_t cycle = 0;
std::unique_ptr<Vmw_anc> top;
std::map<std::string, int> P;

uint64_t rnd(uint64_t n) { return n ? rng() % n : 0; }
bool chance(unsigned percent) { return rnd(100) < percent; }

void fail(const std::string &what) {
  if (errors < 30) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  errors++;
}

using mw_bits::get;
using mw_bits::put;

// Localparams of the include files, read as text
void read_params(const std::string &path) {
  std::ifstream in(path);
  if (!in) {
    std::printf("FAIL test-anc: cannot read %s\n", path.c_str());
    std::exit(1);
  }
  std::regex re("localparam\\s+(?:integer\\s+|\\[[^\\]]*\\]\\s*)?(\\w+)\\s*=\\s*(?:\\d+'[dh])?([0-9a-fA-F]+);");
  std::string line;
  while (std::getline(in, line)) {
    std::smatch m;
    if (std::regex_search(line, m, re)) {
      bool hex = line.find("'h") != std::string::npos;
      P[m[1]] = (int)std::stol(m[2], nullptr, hex ? 16 : 10);
    }
  }
}
int par(const char *name) {
  auto it = P.find(name);
  if (it == P.end()) {
    std::printf("FAIL test-anc: localparam %s not found\n", name);
    std::exit(1);
  }
  return it->second;
}

// H3 table and the reference hash
uint16_t h3q[3][3][16][8];
const int kWindow[3] = {4, 8, 16};

void read_h3(const std::string &path) {
  std::ifstream in(path);
  std::stringstream ss;
  ss << in.rdbuf();
  std::string text = ss.str();
  std::vector<uint16_t> values;
  size_t pos = 0;
  while ((pos = text.find("16'h", pos)) != std::string::npos) {
    values.push_back((uint16_t)std::stoul(text.substr(pos + 4, 4), nullptr, 16));
    pos += 8;
  }
  if (values.size() != 3 * 3 * 16 * 8) {
    std::printf("FAIL test-anc: H3 table has %zu entries\n", values.size());
    std::exit(1);
  }
  std::reverse(values.begin(), values.end());
  for (int c = 0; c < 3; c++)
    for (int k = 0; k < 3; k++)
      for (int j = 0; j < 16; j++)
        for (int b = 0; b < 8; b++) h3q[c][k][j][b] = values[((c * 3 + k) * 16 + j) * 8 + b];
}

uint8_t fold(uint8_t x) { return (x >= 'A' && x <= 'Z') ? (uint8_t)(x + 32) : x; }

uint16_t h3(int c, int k, const uint8_t *window) {
  uint16_t h = 0;
  for (int j = 0; j < kWindow[c]; j++) {
    uint8_t x = fold(window[j]);
    for (int b = 0; b < 8; b++)
      if ((x >> b) & 1) h ^= h3q[c][k][j][b];
  }
  return h;
}

// Bloom images, one 64-Kbit partition per class and hash
std::vector<uint64_t> bloom[3][3];
std::vector<std::vector<uint8_t>> anchors[3];

bool bloom_bit(int c, int k, uint16_t i) { return (bloom[c][k][i / 64] >> (i % 64)) & 1; }
// Expected hits come from the reference functions, on an image kept equal to ours
mw_ref::H3Table ref_h3;
mw_ref::BloomImage ref_image;

void sync_ref_image() {
  for (int c = 0; c < 3; c++)
    for (int k = 0; k < 3; k++)
      for (int i = 0; i < 65536; i++) ref_image.part[c][k][i] = bloom_bit(c, k, (uint16_t)i);
}

bool bloom_hit(int c, const uint8_t *window) {
  for (int k = 0; k < 3; k++)
    if (!bloom_bit(c, k, h3(c, k, window))) return false;
  return true;
}

void build_bloom(unsigned density_percent[3]) {
  for (int c = 0; c < 3; c++) {
    anchors[c].clear();
    for (int k = 0; k < 3; k++) bloom[c][k].assign(1024, 0);
    for (int a = 0; a < 40; a++) {
      std::vector<uint8_t> s(kWindow[c]);
      for (auto &x : s) x = chance(80) ? (uint8_t)('a' + rnd(26)) : (uint8_t)rnd(256);
      anchors[c].push_back(s);
      for (int k = 0; k < 3; k++) {
        uint16_t i = h3(c, k, s.data());
        bloom[c][k][i / 64] |= 1ull << (i % 64);
      }
    }
    for (int k = 0; k < 3; k++)
      for (auto &w : bloom[c][k])
        for (int b = 0; b < 64; b++)
          if (rnd(1000) < density_percent[c] * 10) w |= 1ull << b;
  }
}

// Packet buffer model
struct Frame {
  std::vector<uint8_t> bytes;  // bytes that arrive (actual length)
  std::vector<int> cells;
  size_t written = 0;
};

std::array<std::array<uint8_t, kCellBytes>, kCells> cell_mem;
std::array<int, kCells> cell_next;
std::array<bool, kCells> cell_used;
std::array<bool, kCells> link_ok;  // written together with the cell, once the frame goes on
std::deque<int> free_cells;

struct Response {
  uint64_t due;
  int next;
  std::array<uint8_t, kCellBytes> data;
};
std::deque<Response> responses;

// Records and packets
struct Record {
  int type = 0;
  int slot = 0;
  int flow = 0;
  int tag = 0;
  std::array<uint32_t, 32> data{};
};

struct Packet {
  bool scan = false;
  bool slot_valid = false;
  bool drop_tail = false;
  int slot = 0;
  int pay_off = 0;
  int scan_off = 0;
  int scan_len = 0;
  int status = 0;
  uint32_t stream_off = 0;
  std::shared_ptr<Frame> frame;
  size_t header_need = 0;
  unsigned end_delay = 0;
  uint64_t done_at = 0;  // cycle the frame was complete
};

enum Kind { kStart, kEnd, kToken };
struct Pending {
  Kind kind;
  Record rec;
  std::shared_ptr<Packet> pkt;
};

std::deque<std::shared_ptr<Packet>> write_queue;  // frames not yet complete, in order
std::deque<Pending> input_queue;                   // records not yet offered
bool offering = false;
int next_slot = -1;
int last_added_slot = -1;
bool force_offer = false;
Pending offered;

// Expected output
struct Expect {
  Record rec;
  std::shared_ptr<Packet> pkt;   // set on a scanned START
  std::vector<uint8_t> stream;   // tail then scanned bytes
  size_t tail = 0;
  bool evict = false;
  std::vector<uint8_t> evict_tail;
  bool free_frame = false;
};
std::deque<Expect> expect_queue;
std::vector<uint8_t> model_tail[kSlots];
uint32_t flow_offset[kSlots];

// Output checker state
enum OutState { kIdle, kPacket, kAfter };
OutState out_state = kIdle;
Expect open_packet;
size_t open_done = 0;
uint64_t beats_out = 0;
uint64_t hit_beats = 0;
uint64_t hit_bits = 0;
uint64_t packets_out = 0;
uint64_t last_progress = 0;
uint64_t latency_max = 0;
uint64_t latency_sum = 0;
uint64_t latency_count = 0;
bool measure_latency = false;

void last_beat_out(const Packet &p) {
  if (!measure_latency || !p.scan || !p.done_at) return;
  uint64_t lat = cycle - p.done_at;
  latency_max = std::max(latency_max, lat);
  latency_sum += lat;
  latency_count++;
}

// Coverage of the cases the test is meant to reach
struct Stats {
  uint64_t tail_beats = 0;
  uint64_t full_tails = 0;
  uint64_t evict_tails = 0;
  uint64_t empty_scans = 0;
  uint64_t cut_scans = 0;
  uint64_t deep_starts = 0;
  uint64_t same_slot = 0;
  uint64_t aligned = 0;
  uint64_t bad_ends = 0;
  uint64_t evict_after_packet = 0;
  uint64_t start_after_fill = 0;
} stats;
int last_record_slot = -1;
int last_record_type = -1;
int last_scan_slot = -1;

// Knobs of the current phase
unsigned up_percent = 100;
unsigned dn_percent = 100;
unsigned pbf_ready_percent = 100;
unsigned pbf_lat_min = 2;
unsigned pbf_lat_max = 2;
unsigned write_rate_min = 64;
unsigned write_rate_max = 64;
unsigned writer_gap_max = 3;
bool cell_writes = false;
unsigned writer_gap = 0;
int done_handle = -1;
uint32_t done_len = 0;

// Record builders
Record start_record(const Packet &p, int tro_act, int flw_stat, bool newflow, bool disc, bool epoch_chg) {
  Record r;
  r.type = par("REC_START");
  r.slot = p.slot;
  r.flow = (int)rnd(1ull << par("REC_FLOW_W"));
  r.tag = 0;
  for (auto &w : r.data) w = (uint32_t)rng();
  put(r.data.data(), par("ST_HANDLE_LSB"), par("ST_HANDLE_W"), p.frame->cells[0]);
  put(r.data.data(), par("ST_PAY_OFF_LSB"), par("ST_PAY_OFF_W"), p.pay_off);
  put(r.data.data(), par("ST_FLW_STAT_LSB"), par("ST_FLW_STAT_W"), flw_stat);
  put(r.data.data(), par("ST_TRO_ACT_LSB"), par("ST_TRO_ACT_W"), tro_act);
  put(r.data.data(), par("ST_TRO_DISC_LSB"), 1, disc);
  put(r.data.data(), par("ST_SCAN_OFF_LSB"), 14, p.scan_off);
  put(r.data.data(), par("ST_SCAN_LEN_LSB"), 14, p.scan_len);
  put(r.data.data(), par("ST_STREAM_OFF_LSB"), 32, p.stream_off);
  put(r.data.data(), par("ST_NEWFLOW_LSB"), 1, newflow);
  put(r.data.data(), par("ST_EPOCH_CHG_LSB"), 1, epoch_chg);
  return r;
}

Record end_record(const Packet &p) {
  Record r;
  r.type = par("REC_END");
  r.slot = p.slot;
  r.flow = (int)rnd(1ull << par("REC_FLOW_W"));
  for (auto &w : r.data) w = (uint32_t)rng();
  put(r.data.data(), par("EN_STATUS_LSB"), par("EN_STATUS_W"), p.status);
  put(r.data.data(), par("EN_FRAME_LEN_LSB"), 14, p.frame->bytes.size());
  return r;
}

Record token_record(int type, int slot) {
  Record r;
  r.type = type;
  r.slot = slot;
  r.flow = (int)rnd(1ull << par("REC_FLOW_W"));
  r.tag = (int)rnd(256);
  for (auto &w : r.data) w = (uint32_t)rng();
  return r;
}

// Payload bytes with planted anchors in random case
std::vector<uint8_t> payload(size_t n) {
  std::vector<uint8_t> v;
  while (v.size() < n) {
    if (chance(3)) {
      int c = (int)rnd(3);
      const auto &a = anchors[c][rnd(anchors[c].size())];
      for (uint8_t x : a) v.push_back((chance(50) && x >= 'a' && x <= 'z') ? (uint8_t)(x - 32) : x);
    } else if (chance(50)) {
      v.push_back((uint8_t)('a' + rnd(26)));
    } else {
      v.push_back((uint8_t)rnd(256));
    }
  }
  v.resize(n);
  return v;
}

bool alloc_frame(Frame &f) {
  size_t ncell = (f.bytes.size() + kCellBytes - 1) / kCellBytes;
  if (ncell == 0) ncell = 1;
  if (free_cells.size() < ncell) return false;
  for (size_t i = 0; i < ncell; i++) {
    int c = free_cells.front();
    free_cells.pop_front();
    f.cells.push_back(c);
    cell_used[c] = true;
    link_ok[c] = false;
    for (auto &b : cell_mem[c]) b = (uint8_t)rng();  // stale bytes of an older frame
  }
  for (size_t i = 0; i < ncell; i++) cell_next[f.cells[i]] = (i + 1 < ncell) ? f.cells[i + 1] : (int)rnd(kCells);
  return true;
}

void free_frame(Frame &f) {
  for (int c : f.cells) {
    cell_used[c] = false;
    free_cells.push_back(c);
  }
  f.cells.clear();
}

// Packet options
struct Shape {
  int payload_min = 0;
  int payload_max = 200;
  bool random_kinds = true;
  bool jumbo = false;
};

// Adds one packet (START, END) and maybe tokens to the queues; false if the buffer is full
bool add_packet(const Shape &shape) {
  auto p = std::make_shared<Packet>();
  auto f = std::make_shared<Frame>();
  p->frame = f;
  p->slot = (next_slot >= 0 && chance(50)) ? next_slot : (int)rnd(16);
  next_slot = -1;
  p->pay_off = 14 + (int)rnd(shape.random_kinds ? 300 : 100);
  int pay = shape.payload_min + (int)rnd(shape.payload_max - shape.payload_min + 1);
  if (shape.jumbo && chance(30)) pay = 8000 + (int)rnd(900);
  int frame_len = std::min(p->pay_off + pay, 9216);
  pay = frame_len - p->pay_off;
  p->scan_off = 0;
  if (shape.random_kinds && pay > 0 && chance(15)) p->scan_off = (int)rnd(pay + 1);
  p->scan_len = pay - p->scan_off;
  if (shape.random_kinds && p->scan_len > 0 && chance(5)) p->scan_len = (int)rnd(p->scan_len);
  int actual = frame_len;
  p->status = par("FSTAT_GOOD");
  int tro_act = par("TRO_SCAN");
  int flw_stat = par("FLW_HIT");
  bool newflow = false, disc = false, epoch = false;
  if (shape.random_kinds) {
    unsigned r = (unsigned)rnd(100);
    if (r < 6) {
      p->status = par("FSTAT_TRUNC");
      actual = (int)rnd(frame_len + 1);
      if (actual < 1) actual = 1;
    } else if (r < 10) {
      p->status = par("FSTAT_MAC_ERR");
    } else if (r < 13) {
      p->status = par("FSTAT_RUNT");
    }
    unsigned s = (unsigned)rnd(100);
    if (s < 5) tro_act = par("TRO_NOSCAN");
    else if (s < 8) tro_act = par("TRO_DROP");
    unsigned g = (unsigned)rnd(100);
    if (g < 5) flw_stat = par("FLW_NONE");
    else if (g < 8) flw_stat = par("FLW_FULL");
    else if (g < 14) flw_stat = par("FLW_FILLED");
    disc = chance(8);
    epoch = chance(8);
    newflow = chance(4);
  }
  if (newflow) flw_stat = par("FLW_NEW");
  f->bytes.resize(actual);
  for (int i = 0; i < actual; i++) f->bytes[i] = (uint8_t)rnd(256);
  auto body = payload(std::max(0, actual - p->pay_off));
  for (size_t i = 0; i < body.size(); i++) f->bytes[p->pay_off + i] = body[i];
  if (!alloc_frame(*f)) return false;

  p->scan = (tro_act == par("TRO_SCAN")) && (flw_stat != par("FLW_NONE"));
  p->slot_valid = flw_stat == par("FLW_HIT") || flw_stat == par("FLW_FILLED") || flw_stat == par("FLW_NEW");
  p->drop_tail = disc || newflow || !p->slot_valid;
  p->stream_off = disc ? (uint32_t)rng() : flow_offset[p->slot];
  flow_offset[p->slot] = p->stream_off + p->scan_len;
  p->header_need = std::min((size_t)actual, (size_t)p->pay_off + rnd(64));
  p->end_delay = shape.random_kinds ? (unsigned)rnd(12) : 0;

  Pending s{kStart, start_record(*p, tro_act, flw_stat, newflow, disc, epoch), p};
  Pending e{kEnd, end_record(*p), p};
  input_queue.push_back(s);
  input_queue.push_back(e);
  write_queue.push_back(p);
  last_added_slot = p->slot;
  return true;
}

void add_token(int type, int slot) {
  Pending t{kToken, token_record(type, slot), nullptr};
  if (type == par("REC_FILL")) {
    int cnt = (int)rnd(16);
    put(t.rec.data.data(), par("CX_TAIL_CNT_LSB"), par("CX_TAIL_CNT_W"), cnt);
  }
  input_queue.push_back(t);
}

void add_tokens() {
  unsigned r = (unsigned)rnd(100);
  // Often the slot of the packet just added, so that forwarding is exercised
  int slot = chance(50) && last_added_slot >= 0 ? last_added_slot : (int)rnd(16);
  next_slot = slot;
  if (r < 4) {
    add_token(par("REC_EVICT"), slot);
    add_token(par("REC_FILL"), slot);
  } else if (r < 7) {
    add_token(par("REC_FLUSH"), slot);
  } else if (r < 9) {
    add_token(par("REC_EVICT"), slot);
  }
}

// Model update when the DUT takes a record, in stream order
void record_taken(const Pending &in) {
  if (in.rec.slot == last_record_slot) {
    if (in.rec.type == par("REC_EVICT") && last_record_type == par("REC_END")) stats.evict_after_packet++;
    if (in.kind == kStart && in.pkt->scan && last_record_type == par("REC_FILL")) stats.start_after_fill++;
  }
  last_record_slot = in.rec.slot;
  last_record_type = in.rec.type;
  Expect e;
  e.rec = in.rec;
  e.pkt = in.pkt;
  if (in.kind == kStart && in.pkt->scan) {
    const Packet &p = *in.pkt;
    std::vector<uint8_t> tail;
    if (!p.drop_tail) tail = model_tail[p.slot];
    e.stream = tail;
    e.tail = tail.size();
    size_t first = p.pay_off + p.scan_off;
    size_t stop = std::min(first + p.scan_len, p.frame->bytes.size());
    for (size_t i = first; i < stop; i++) e.stream.push_back(p.frame->bytes[i]);
    if (stop <= first) stats.empty_scans++;
    if (stop < first + p.scan_len) stats.cut_scans++;
    if (first >= 256) stats.deep_starts++;
    if (first % 32 == 0) stats.aligned++;
    if (p.slot == last_scan_slot) stats.same_slot++;
    if (p.status != par("FSTAT_GOOD")) stats.bad_ends++;
    last_scan_slot = p.slot;
    if (p.status == par("FSTAT_GOOD") && p.slot_valid) {
      size_t n = std::min<size_t>(15, e.stream.size());
      model_tail[p.slot].assign(e.stream.end() - n, e.stream.end());
    }
  } else if (in.kind == kEnd) {
    e.free_frame = true;
  } else if (in.kind == kToken) {
    if (in.rec.type == par("REC_FILL")) {
      int cnt = (int)get(in.rec.data.data(), par("CX_TAIL_CNT_LSB"), 4);
      model_tail[in.rec.slot].clear();
      for (int i = 0; i < cnt; i++)
        model_tail[in.rec.slot].push_back((uint8_t)get(in.rec.data.data(), par("CX_TAIL_LSB") + 8 * i, 8));
    } else if (in.rec.type == par("REC_EVICT")) {
      e.evict = true;
      e.evict_tail = model_tail[in.rec.slot];
    }
  }
  expect_queue.push_back(e);
}

// Output checks
void check_record(const Expect &e) {
  char buf[200];
  if (top->dn_type != e.rec.type || top->dn_slot != e.rec.slot || top->dn_flow != (uint32_t)e.rec.flow ||
      top->dn_tag != e.rec.tag) {
    std::snprintf(buf, sizeof buf, "record fields: expected type %d slot %d flow %d tag %d, seen %d %d %d %d",
                  e.rec.type, e.rec.slot, e.rec.flow, e.rec.tag, top->dn_type, top->dn_slot, top->dn_flow,
                  top->dn_tag);
    fail(buf);
    return;
  }
  std::array<uint32_t, 32> want = e.rec.data;
  std::array<uint32_t, 32> seen;
  for (int i = 0; i < 32; i++) seen[i] = top->dn_data[i];
  if (e.evict) {
    int cnt_lsb = par("CX_TAIL_CNT_LSB"), tail_lsb = par("CX_TAIL_LSB");
    int cnt = (int)get(seen.data(), cnt_lsb, 4);
    if (cnt != (int)e.evict_tail.size()) {
      std::snprintf(buf, sizeof buf, "EVICT slot %d tail count: expected %zu seen %d", e.rec.slot,
                    e.evict_tail.size(), cnt);
      fail(buf);
    }
    if (cnt) stats.evict_tails++;
    for (int i = 0; i < cnt && i < (int)e.evict_tail.size(); i++)
      if (get(seen.data(), tail_lsb + 8 * i, 8) != e.evict_tail[i]) fail("EVICT tail byte");
    // Only the tail slice may differ
    put(want.data(), cnt_lsb, 4, 0);
    put(seen.data(), cnt_lsb, 4, 0);
    for (int i = 0; i < 15; i++) {
      put(want.data(), tail_lsb + 8 * i, 8, 0);
      put(seen.data(), tail_lsb + 8 * i, 8, 0);
    }
  }
  if (want != seen) {
    std::snprintf(buf, sizeof buf, "record data of type %d slot %d changed", e.rec.type, e.rec.slot);
    fail(buf);
  }
}

void check_tail_beat(const Expect &e) {
  const uint32_t *lane = top->dn_lane.data();
  char buf[200];
  size_t cnt = get(lane, par("PL_COUNT_LSB"), par("PL_COUNT_W"));
  uint32_t off = (uint32_t)get(lane, par("PL_OFF_LSB"), 32);
  if (!get(lane, par("PL_TAIL_LSB"), 1) || get(lane, par("PL_LAST_LSB"), 1)) fail("tail beat flags");
  if (cnt != e.tail) {
    std::snprintf(buf, sizeof buf, "tail count of slot %d: expected %zu seen %zu", e.pkt->slot, e.tail, cnt);
    fail(buf);
    return;
  }
  if (off != e.pkt->stream_off - (uint32_t)e.tail) fail("tail beat offset");
  for (size_t i = 0; i < cnt; i++)
    if (get(lane, 8 * i, 8) != e.stream[i]) fail("tail beat byte");
  if (get(lane, par("PL_HITS_LSB"), 32) || get(lane, par("PL_HITS_LSB") + 32, 64)) fail("hits in tail beat");
  if (cnt) stats.tail_beats++;
  if (cnt == 15) stats.full_tails++;
}

void check_data_beat(bool with_end) {
  const uint32_t *lane = top->dn_lane.data();
  const Expect &e = open_packet;
  char buf[240];
  size_t cnt = get(lane, par("PL_COUNT_LSB"), par("PL_COUNT_W"));
  uint32_t off = (uint32_t)get(lane, par("PL_OFF_LSB"), 32);
  bool last = get(lane, par("PL_LAST_LSB"), 1);
  size_t total = e.stream.size() - e.tail;
  size_t left = total - open_done;
  if (get(lane, par("PL_TAIL_LSB"), 1)) fail("second tail beat");
  size_t want_cnt = std::min<size_t>(32, left);
  bool want_last = (left <= 32);
  if (cnt != want_cnt || last != want_last) {
    std::snprintf(buf, sizeof buf, "data beat of slot %d at %zu/%zu: count %zu last %d, expected %zu %d",
                  e.pkt->slot, open_done, total, cnt, last, want_cnt, want_last);
    fail(buf);
  }
  if (off != e.pkt->stream_off + (uint32_t)open_done) fail("data beat offset");
  size_t n = std::min(cnt, left);
  size_t base = e.tail + open_done;
  for (size_t i = 0; i < n; i++) {
    if (get(lane, 8 * i, 8) != e.stream[base + i]) {
      std::snprintf(buf, sizeof buf, "payload byte %zu of slot %d: expected %02x seen %02x", open_done + i,
                    e.pkt->slot, e.stream[base + i], (unsigned)get(lane, 8 * i, 8));
      fail(buf);
      break;
    }
  }
  // Hits from the windows ending in this beat: the reference, and every fourth beat our
  // own H3 as a cross-check of the reference
  size_t from = base > 15 ? base - 15 : 0;
  std::vector<uint8_t> history(e.stream.begin() + from, e.stream.begin() + base);
  std::vector<uint8_t> bytes(e.stream.begin() + base, e.stream.begin() + base + n);
  std::bitset<96> ref_hits = mw_ref::hit_vector(ref_image, ref_h3, history, bytes);
  bool cross = (beats_out % 4) == 0;
  for (int c = 0; c < 3; c++) {
    for (int p = 0; p < 32; p++) {
      bool want = ref_hits[32 * c + p];
      size_t end = base + p;
      if (cross) {
        bool own = false;
        if ((size_t)p < n && end + 1 >= (size_t)kWindow[c]) own = bloom_hit(c, &e.stream[end + 1 - kWindow[c]]);
        if (own != want) fail("reference and testbench H3 disagree");
      }
      bool seen = get(lane, par("PL_HITS_LSB") + 32 * c + p, 1);
      if (want != seen) {
        std::snprintf(buf, sizeof buf, "hit class %d position %d (stream byte %zu): expected %d seen %d", c, p,
                      open_done + p, want, seen);
        fail(buf);
      }
      if (seen) hit_bits++;
    }
  }
  if (get(lane, par("PL_HITS_LSB"), 32) || get(lane, par("PL_HITS_LSB") + 32, 64)) hit_beats++;
  open_done += n;
  (void)with_end;
}

uint64_t debug_from = 0, debug_to = 0;

bool last_beat_data = false;

void output_beat() {
  bool ctl = top->dn_ctl_valid, lane = top->dn_lane_valid;
  last_beat_data = lane && !get(top->dn_lane.data(), par("PL_TAIL_LSB"), 1);
  if (cycle >= debug_from && cycle < debug_to)
    std::printf("  debug %llu: ctl %d type %d lane %d count %d tail %d last %d\n", (unsigned long long)cycle, ctl,
                top->dn_type, lane, (int)get(top->dn_lane.data(), par("PL_COUNT_LSB"), 6),
                (int)get(top->dn_lane.data(), par("PL_TAIL_LSB"), 1), (int)get(top->dn_lane.data(), par("PL_LAST_LSB"), 1));
  beats_out++;
  last_progress = cycle;
  if (ctl && lane && top->dn_type != par("REC_START") && top->dn_type != par("REC_END"))
    fail("token shares a beat with a lane beat");
  switch (out_state) {
    case kIdle: {
      if (!ctl) {
        fail("lane beat outside a packet");
        return;
      }
      if (expect_queue.empty()) {
        fail("record with none expected");
        return;
      }
      Expect e = expect_queue.front();
      expect_queue.pop_front();
      check_record(e);
      if (e.free_frame) {
        free_frame(*e.pkt->frame);
        packets_out++;
      }
      if (e.pkt && e.rec.type == par("REC_START") && e.pkt->scan) {
        if (!lane) {
          fail("scanned START without its tail beat");
          return;
        }
        check_tail_beat(e);
        open_packet = e;
        open_done = 0;
        out_state = kPacket;
      } else if (lane) {
        fail("lane beat with an unscanned record");
      }
      break;
    }
    case kPacket: {
      if (!lane) {
        fail("record inside a scanned packet");
        return;
      }
      check_data_beat(ctl);
      bool last = get(top->dn_lane.data(), par("PL_LAST_LSB"), 1);
      if (last) last_beat_out(*open_packet.pkt);
      if (ctl) {
        if (!last || expect_queue.empty() || top->dn_type != par("REC_END")) {
          fail("END with a beat that is not the last");
          return;
        }
        Expect e = expect_queue.front();
        expect_queue.pop_front();
        check_record(e);
        free_frame(*e.pkt->frame);
        packets_out++;
        out_state = kIdle;
      } else if (last) {
        out_state = kAfter;
      }
      break;
    }
    case kAfter: {
      if (!ctl || lane || top->dn_type != par("REC_END") || expect_queue.empty()) {
        fail("END expected after the last beat");
        return;
      }
      Expect e = expect_queue.front();
      expect_queue.pop_front();
      check_record(e);
      free_frame(*e.pkt->frame);
      packets_out++;
      out_state = kIdle;
      break;
    }
  }
}

// Table writes, queued one a cycle
struct TableWrite {
  int addr;
  std::array<uint32_t, 16> data;
};
std::deque<TableWrite> table_queue;

void queue_bloom_word(int c, int k, int w) {
  TableWrite t;
  t.addr = (c << 9) | (k << 7) | w;
  for (int i = 0; i < 16; i++) t.data[i] = (uint32_t)(bloom[c][k][w * 8 + i / 2] >> (32 * (i % 2)));
  if (t.data != mw_ref::bloom_table_word(ref_image, c, k, w)) fail("table word differs from the reference");
  table_queue.push_back(t);
}
void queue_bloom_all() {
  for (int c = 0; c < 3; c++)
    for (int k = 0; k < 3; k++)
      for (int w = 0; w < 128; w++) queue_bloom_word(c, k, w);
}

// One clock cycle: drive, settle, sample, edge
bool in_reset = false;
bool evt_hit_next = false;
bool evt_stall_next = false;

void drive_inputs() {
  // Records, held until taken
  if (!offering && !input_queue.empty() && !in_reset) {
    Pending &head = input_queue.front();
    bool ok = true;
    if (head.kind == kStart) ok = head.pkt->frame->written >= head.pkt->header_need;
    if (head.kind == kEnd) ok = head.pkt->done_at && cycle >= head.pkt->done_at + head.pkt->end_delay;
    if (ok && (force_offer || chance(up_percent))) {
      force_offer = false;
      offered = head;
      input_queue.pop_front();
      offering = true;
    }
  }
  top->up_valid = offering;
  if (offering) {
    top->up_type = offered.rec.type;
    top->up_slot = offered.rec.slot;
    top->up_flow = offered.rec.flow;
    top->up_tag = offered.rec.tag;
    for (int i = 0; i < 32; i++) top->up_data[i] = offered.rec.data[i];
  } else {
    top->up_type = (uint8_t)rnd(8);
    for (int i = 0; i < 32; i++) top->up_data[i] = (uint32_t)rng();
  }
  top->dn_ready = chance(dn_percent);

  // Frame writer progress. After its last cell, a frame's handle and length
  // stay up with cur_active low until the next frame starts.
  if (!write_queue.empty() && writer_gap == 0) {
    auto &p = write_queue.front();
    top->pbf_cur_active = 1;
    top->pbf_cur_handle = p->frame->cells[0];
    // The packet buffer publishes whole cells only
    size_t shown = p->frame->written;
    if (cell_writes) shown -= shown % kCellBytes;
    top->pbf_cur_bytes = (uint32_t)shown;
  } else if (done_handle >= 0) {
    top->pbf_cur_active = 0;
    top->pbf_cur_handle = done_handle;
    top->pbf_cur_bytes = done_len;
  } else {
    top->pbf_cur_active = 0;
    top->pbf_cur_handle = 0;
    top->pbf_cur_bytes = 0;
  }

  // Cell read responses
  top->pbf_req_ready = chance(pbf_ready_percent);
  if (!responses.empty() && responses.front().due <= cycle) {
    const Response &r = responses.front();
    top->pbf_rsp_valid = 1;
    for (int i = 0; i < 64; i++) {
      uint32_t w = 0;
      for (int b = 0; b < 4; b++) w |= (uint32_t)r.data[4 * i + b] << (8 * b);
      top->pbf_rsp_data[i] = w;
    }
    top->pbf_rsp_next = r.next;
  } else {
    top->pbf_rsp_valid = 0;
  }

  // Table writes
  if (!table_queue.empty()) {
    top->tbl_valid = 1;
    top->tbl_id = par("TBL_ANC_BLOOM");
    top->tbl_bank = (uint8_t)rnd(2);
    top->tbl_addr = table_queue.front().addr;
    for (int i = 0; i < 16; i++) top->tbl_data[i] = table_queue.front().data[i];
  } else {
    top->tbl_valid = chance(5);
    top->tbl_id = chance(50) ? par("TBL_VER_INDEX") : par("TBL_ANC_BLOOM");
    top->tbl_addr = 0x800 | (uint32_t)rnd(1 << 12);  // never a Bloom address
    if (top->tbl_id != par("TBL_ANC_BLOOM")) top->tbl_addr = (uint32_t)rnd(1 << 11);
  }
}

void sample_and_clock() {
  bool up_fire = top->up_valid && top->up_ready;
  bool dn_fire = top->dn_valid && top->dn_ready;
  bool req_fire = top->pbf_req_valid && top->pbf_req_ready;
  bool rsp_fire = top->pbf_rsp_valid;
  bool tbl_fire = top->tbl_valid && !table_queue.empty();

  if (in_reset && (top->up_ready || top->dn_valid || top->pbf_req_valid)) fail("port active in reset");

  // Event pulses follow the beat one cycle later
  if (!in_reset && ((top->evt & 1) != evt_hit_next || ((top->evt >> 1) & 1) != evt_stall_next)) {
    char buf[120];
    std::snprintf(buf, sizeof buf, "events: expected hit %d stall %d, seen %d", evt_hit_next, evt_stall_next,
                  top->evt);
    fail(buf);
  }
  evt_hit_next = dn_fire && top->dn_lane_valid &&
                 (get(top->dn_lane.data(), par("PL_HITS_LSB"), 32) || get(top->dn_lane.data(), par("PL_HITS_LSB") + 32, 64));
  evt_stall_next = top->dn_valid && !top->dn_ready;
  if (in_reset) evt_hit_next = evt_stall_next = false;
  if (up_fire) {
    record_taken(offered);
    offering = false;
  }
  if (dn_fire) output_beat();
  if (req_fire) {
    int cell = top->pbf_req_cell;
    if (!cell_used[cell]) fail("read of a free cell");
    unsigned lat = pbf_lat_min + (unsigned)rnd(pbf_lat_max - pbf_lat_min + 1);
    uint64_t due = cycle + lat;
    if (!responses.empty() && responses.back().due >= due) due = responses.back().due + 1;
    int next = link_ok[cell] ? cell_next[cell] : (int)rnd(kCells);
    responses.push_back(Response{due, next, cell_mem[cell]});
  }
  if (rsp_fire) responses.pop_front();
  if (tbl_fire) table_queue.pop_front();

  // Frame writer: bytes land in the cell RAM
  if (writer_gap > 0) {
    writer_gap--;
  } else if (!write_queue.empty()) {
    auto p = write_queue.front();
    Frame &f = *p->frame;
    size_t n = write_rate_min + rnd(write_rate_max - write_rate_min + 1);
    size_t stop = std::min(f.bytes.size(), f.written + n);
    for (size_t i = f.written; i < stop; i++) cell_mem[f.cells[i / kCellBytes]][i % kCellBytes] = f.bytes[i];
    f.written = stop;
    for (size_t i = 0; (i + 1) * kCellBytes <= f.written && (i + 1) * kCellBytes < f.bytes.size(); i++)
      link_ok[f.cells[i]] = true;
    if (f.written == f.bytes.size()) {
      p->done_at = cycle + 1;
      done_handle = f.cells[0];
      done_len = (uint32_t)f.bytes.size();
      writer_gap = (unsigned)rnd(writer_gap_max + 1);
      write_queue.pop_front();
    }
  }

  top->clk = 1;
  top->eval();
  top->clk = 0;
  top->eval();
  cycle++;
}

void step() {
  drive_inputs();
  top->eval();
  sample_and_clock();
}

// Clear the environment, as after a reset of the whole block
void reset_env() {
  input_queue.clear();
  write_queue.clear();
  expect_queue.clear();
  responses.clear();
  table_queue.clear();
  offering = false;
  out_state = kIdle;
  writer_gap = 0;
  done_handle = -1;
  free_cells.clear();
  std::vector<int> order(kCells);
  for (int i = 0; i < kCells; i++) order[i] = i;
  std::shuffle(order.begin(), order.end(), rng);
  for (int c : order) free_cells.push_back(c);
  cell_used.fill(false);
  for (int s = 0; s < kSlots; s++) model_tail[s].clear();
}

void reset_dut(unsigned cycles) {
  top->rst_n = 0;
  in_reset = true;
  for (unsigned i = 0; i < cycles; i++) step();
  in_reset = false;
  top->rst_n = 1;
  reset_env();
}

// Every slot in use gets a FILL
void fill_slots() {
  for (int s = 0; s < 16; s++) add_token(par("REC_FILL"), s);
}

bool drained() {
  return input_queue.empty() && !offering && expect_queue.empty() && out_state == kIdle && write_queue.empty() &&
         responses.empty() && table_queue.empty();
}

bool run_until_drained(const char *phase, uint64_t limit) {
  uint64_t start = cycle;
  last_progress = cycle;
  while (!drained()) {
    step();
    if (cycle - last_progress > kWatchdog || cycle - start > limit) {
      std::printf("ERROR %s: watchdog at cycle %llu (%zu records expected, %zu not sent)\n", phase,
                  (unsigned long long)cycle, expect_queue.size(), input_queue.size());
      errors++;
      return false;
    }
  }
  return true;
}

// Random traffic with a fixed number of packets
void random_phase(const char *name, unsigned packets, const Shape &shape, uint64_t reset_after) {
  unsigned added = 0;
  uint64_t start = cycle;
  last_progress = cycle;
  bool reset_done = false;
  while (added < packets || !drained()) {
    while (added < packets && input_queue.size() < 24) {
      if (!add_packet(shape)) break;
      add_tokens();
      added++;
    }
    step();
    if (reset_after && !reset_done && cycle - start >= reset_after) {
      reset_done = true;
      std::printf("  %s: reset at cycle %llu with %zu records in flight\n", name, (unsigned long long)cycle,
                  expect_queue.size());
      reset_dut(3);
      // First cycle after reset: a record and a table write are offered at once
      fill_slots();
      force_offer = true;
      int w = (int)rnd(128);
      for (int b = 0; b < 8; b++) bloom[0][0][w * 8 + b] = ~0ull;
      for (int i = 0; i < 512; i++) ref_image.part[0][0][512 * w + i] = true;
      queue_bloom_word(0, 0, w);
      last_progress = cycle;
    }
    if (cycle - last_progress > kWatchdog) {
      std::printf("ERROR %s: watchdog at cycle %llu (%zu records expected)\n", name, (unsigned long long)cycle,
                  expect_queue.size());
      errors++;
      return;
    }
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const char *root = std::getenv("MW_ROOT") ? std::getenv("MW_ROOT") : ".";
  read_params(std::string(root) + "/rtl/include/mw_stream.vh");
  read_params(std::string(root) + "/rtl/include/mw_ctx.vh");
  read_params(std::string(root) + "/rtl/include/mw_tbl.vh");
  read_h3(std::string(root) + "/rtl/anc/mw_anc_h3.vh");
  ref_h3 = mw_ref::read_h3_table(std::string(root) + "/rtl/anc/mw_anc_h3.vh");
  for (int c = 0; c < 3; c++)
    for (int k = 0; k < 3; k++)
      for (int j = 0; j < kWindow[c]; j++)
        for (int b = 0; b < 8; b++)
          if (ref_h3.q[c][k][j][b] != h3q[c][k][j][b]) {
            std::printf("FAIL test-anc: H3 tables of the reference and the testbench differ\n");
            return 1;
          }
  if (std::getenv("ANC_DEBUG")) {
    debug_from = std::strtoull(std::getenv("ANC_DEBUG"), nullptr, 10);
    debug_to = debug_from + 40;
  }
  unsigned seed = 1;
  bool rate = true;
  unsigned scale = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = (unsigned)std::atoi(argv[i] + 6);
    // With fewer than 32 replicas a beat takes several cycles, so the line-rate runs are skipped
    if (!std::strcmp(argv[i], "+no_rate")) rate = false;
    if (!std::strcmp(argv[i], "+short")) scale = 2;
  }
  rng.seed(0x616e63ull + seed);

  top = std::make_unique<Vmw_anc>();
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  reset_dut(4);

  // Bloom images: sparse anchors in class 2, denser filters in classes 0 and 1
  unsigned density[3] = {12, 6, 0};
  build_bloom(density);
  sync_ref_image();
  queue_bloom_all();
  fill_slots();
  run_until_drained("load", 5000);

  // Directed: line rate with small packets, frames already written
  if (rate) {
    up_percent = 100;
    dn_percent = 100;
    pbf_ready_percent = 100;
    pbf_lat_min = pbf_lat_max = 3;
    write_rate_min = write_rate_max = 4096;
    writer_gap_max = 0;
    Shape shape;
    shape.payload_min = 1;
    shape.payload_max = 120;
    shape.random_kinds = false;
    // One transfer for START and tail, one per data beat with END on the last,
    // one per token
    uint64_t want_cycles = 0;
    for (int i = 0; i < 120; i++) {
      add_packet(shape);
      int n = write_queue.back()->scan_len;
      want_cycles += 1 + std::max(1, (n + 31) / 32);
      if (chance(15)) {
        add_token(par("REC_FLUSH"), (int)rnd(16));
        want_cycles++;
      }
      if (chance(10)) {
        add_token(par("REC_EVICT"), last_added_slot);
        add_token(par("REC_FILL"), last_added_slot);
        want_cycles += 2;
      }
    }
    // Frames first, records held back, so the run starts with everything in place
    up_percent = 0;
    while (!write_queue.empty()) step();
    up_percent = 100;
    // Counted from the first data beat, after the pipeline has filled
    uint64_t first = 0, last = 0, busy = 0;
    uint64_t start = cycle;
    while (!drained() && cycle - start < 5000) {
      uint64_t before = beats_out;
      step();
      if (beats_out > before && (first || last_beat_data)) {
        if (!first) first = cycle;
        if (last && cycle != last + 1)
          std::printf("  no beat in cycles %llu to %llu\n", (unsigned long long)last + 1, (unsigned long long)cycle - 1);
        last = cycle;
        busy++;
      }
    }
    uint64_t idle = first ? (last - first + 1) - busy : 0;
    want_cycles--;
    std::printf("  line rate, 120 packets of 1-120 bytes and tokens: %llu transfers, %llu idle cycles\n",
                (unsigned long long)busy, (unsigned long long)idle);
    if (idle > 0) fail("bubble between back-to-back packets");
    if (busy != want_cycles) {
      char buf[120];
      std::snprintf(buf, sizeof buf, "line rate: %llu output cycles, expected %llu", (unsigned long long)busy,
                    (unsigned long long)want_cycles);
      fail(buf);
    }
  }
  if (rate) {
    Shape shape;
    shape.payload_min = 1400;
    shape.payload_max = 1460;
    shape.random_kinds = false;
    uint64_t want_cycles = 0;
    for (int i = 0; i < 12; i++) {
      add_packet(shape);
      want_cycles += 1 + (write_queue.back()->scan_len + 31) / 32;
    }
    // Frames first, records held back, so the run starts with everything in place
    up_percent = 0;
    while (!write_queue.empty()) step();
    up_percent = 100;
    // Counted from the first data beat, after the pipeline has filled
    uint64_t first = 0, last = 0, busy = 0;
    uint64_t start = cycle;
    while (!drained() && cycle - start < 5000) {
      uint64_t before = beats_out;
      step();
      if (beats_out > before && (first || last_beat_data)) {
        if (!first) first = cycle;
        if (last && cycle != last + 1)
          std::printf("  no beat in cycles %llu to %llu\n", (unsigned long long)last + 1, (unsigned long long)cycle - 1);
        last = cycle;
        busy++;
      }
    }
    uint64_t idle = first ? (last - first + 1) - busy : 0;
    want_cycles--;
    std::printf("  line rate, 12 packets of 1400-1460 bytes: %llu transfers, %llu idle cycles\n",
                (unsigned long long)busy, (unsigned long long)idle);
    if (idle > 0 || busy != want_cycles) fail("bubble in long packets");
  }

  // Latency of a lone packet: frame written at line rate in whole cells, from
  // its last byte in the cell RAM to its last beat leaving
  if (rate) {
    up_percent = dn_percent = pbf_ready_percent = 100;
    pbf_lat_min = pbf_lat_max = 2;
    write_rate_min = write_rate_max = 32;
    writer_gap_max = 0;
    cell_writes = true;
    measure_latency = true;
    const int sizes[] = {6, 100, 198, 500, 1460, 4000, 8942};
    for (int size : sizes) {
      Shape shape;
      shape.payload_min = shape.payload_max = size;
      shape.random_kinds = false;
      add_packet(shape);
      run_until_drained("latency", 5000);
    }
    std::printf("  lone packets of 6 to 8942 bytes: last byte to last beat out, mean %.1f max %llu cycles\n",
                (double)latency_sum / std::max<uint64_t>(1, latency_count), (unsigned long long)latency_max);
    if (latency_count != 7) fail("latency run incomplete");
    measure_latency = false;
    cell_writes = false;
  }

  // Random traffic, cut-through, with backpressure and errors
  struct Knobs {
    const char *name;
    unsigned up, dn, pbf, lat_min, lat_max, wmin, wmax, packets;
    uint64_t reset_after;
    bool cells;
  } phases[] = {
      {"cut-through, no backpressure", 100, 100, 100, 2, 4, 16, 64, 300, 0, false},
      {"cut-through, whole cells", 100, 100, 100, 2, 2, 32, 64, 300, 0, true},
      {"backpressure 50%", 90, 50, 70, 1, 6, 8, 64, 300, 0, false},
      {"backpressure 20%, reset", 80, 20, 50, 2, 5, 32, 64, 300, 1500, true},
      {"slow writer", 100, 90, 90, 3, 3, 1, 40, 200, 0, false},
      {"bursty, reset", 60, 70, 80, 1, 4, 64, 128, 300, 700, false},
  };
  for (auto &k : phases) {
    up_percent = k.up;
    dn_percent = k.dn;
    pbf_ready_percent = k.pbf;
    pbf_lat_min = k.lat_min;
    pbf_lat_max = k.lat_max;
    write_rate_min = k.wmin;
    write_rate_max = k.wmax;
    writer_gap_max = 3;
    cell_writes = k.cells;
    Shape shape;
    shape.payload_max = 600;
    shape.jumbo = true;
    uint64_t before = packets_out;
    random_phase(k.name, k.packets / scale, shape, k.reset_after / scale);
    std::printf("  %s: %llu packets out, cycle %llu\n", k.name, (unsigned long long)(packets_out - before),
                (unsigned long long)cycle);

    if (errors) break;
  }

  // New Bloom images while idle, then traffic again
  if (!errors) {
    unsigned density2[3] = {5, 40, 20};
    build_bloom(density2);
    sync_ref_image();
    queue_bloom_all();
    cell_writes = false;
    run_until_drained("reload", 5000);
    Shape shape;
    shape.payload_max = 300;
    dn_percent = 70;
    random_phase("after reload", 200 / scale, shape, 0);
  }

  top->final();
  top.reset();
  std::printf("  %llu beats, %llu beats with hits, %llu hit bits, %llu packets\n", (unsigned long long)beats_out,
              (unsigned long long)hit_beats, (unsigned long long)hit_bits, (unsigned long long)packets_out);
  std::printf("  tails %llu (full %llu), EVICT tails %llu, empty scans %llu, cut scans %llu, starts past cell 0 %llu,\n"
              "  aligned starts %llu, same slot back to back %llu, bad ENDs %llu, EVICT after its packet %llu,\n"
              "  START after its FILL %llu\n",
              (unsigned long long)stats.tail_beats, (unsigned long long)stats.full_tails,
              (unsigned long long)stats.evict_tails, (unsigned long long)stats.empty_scans,
              (unsigned long long)stats.cut_scans, (unsigned long long)stats.deep_starts,
              (unsigned long long)stats.aligned, (unsigned long long)stats.same_slot,
              (unsigned long long)stats.bad_ends, (unsigned long long)stats.evict_after_packet,
              (unsigned long long)stats.start_after_fill);
  const uint64_t *need[] = {&stats.tail_beats, &stats.full_tails, &stats.evict_tails, &stats.empty_scans,
                            &stats.cut_scans, &stats.deep_starts, &stats.aligned, &stats.same_slot, &stats.bad_ends,
                            &stats.evict_after_packet, &stats.start_after_fill};
  for (auto n : need)
    if (*n == 0) fail("a case the test must reach was not reached");
  const char *name = rate ? "test-anc" : "test-anc-phased";
  if (errors) {
    std::printf("FAIL %s: %u errors\n", name, errors);
    return 1;
  }
  std::printf("PASS %s\n", name);
  return 0;
}
