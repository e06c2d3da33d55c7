// mw_prs unit test: frames built here, results from the reference parser
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "../../common/bits.h"
#include "Vmw_prs_tb.h"
#include "mw_ref_parse.h"
#include "verilated.h"

namespace {

using Bytes = std::vector<uint8_t>;

constexpr uint64_t kCycleLimit = 3000000;
constexpr int kFrameBytesMax = 9216;
constexpr int kParkEntries = 64;
constexpr double kLineBytesPerCycle = 31.25;

// Record field positions of mw_stream.vh
constexpr int kStHandle = 0, kStCells = 12, kStReinj = 18, kStEpoch = 19, kStPstat = 27, kStFlowpkt = 30;
constexpr int kStIpValid = 31;
constexpr int kStKey = 32, kStFrameLen = 336, kStPayOff = 352, kStPayLen = 361, kStHash1 = 384, kStHash2 = 416;
constexpr int kStTcpSeq = 448, kStTcpFlags = 480;
constexpr int kEnHandle = 0, kEnCells = 12, kEnStatus = 18, kEnFrameLen = 21;
constexpr int kRecStart = 0, kRecEnd = 1;
// FSTAT_LOST has no code in the reference parser, which sees MAC frames only
constexpr int kFstatLost = 5;
constexpr int kFstatCount = 6;

// Event bits of mw_csr_map.vh
enum { kEvtFrame, kEvtMacErr, kEvtTrunc, kEvtOversize, kEvtRunt, kEvtParseErr, kEvtHdrLong, kEvtNonflow, kEvtCount };
const char *kEvtNames[kEvtCount] = {"FRAME", "MAC_ERR", "TRUNC", "OVERSIZE", "RUNT", "PARSE_ERR", "HDR_LONG", "NONFLOW"};

std::mt19937 rng(0x70727331u);
// Kept bits of re-injected frames come from their own stream, so the other stimulus is
// the same whether or not they are driven
std::mt19937 kept_rng(0x6b657074u);
std::mt19937 lost_rng(0x6c6f7374u);
unsigned errors = 0;
uint64_t cycle = 0;
std::string phase = "setup";

bool chance(unsigned percent) { return rng() % 100 < percent; }
int pick(int low, int high) { return low + static_cast<int>(rng() % static_cast<unsigned>(high - low + 1)); }

void fail(const std::string &what) {
  if (errors < 30) std::printf("ERROR cycle %llu [%s] %s\n", (unsigned long long)cycle, phase.c_str(), what.c_str());
  errors++;
}

// ---------------------------------------------------------------------------
// Frame builders
// ---------------------------------------------------------------------------

void put16(Bytes &bytes, int value) {
  bytes.push_back(static_cast<uint8_t>(value >> 8));
  bytes.push_back(static_cast<uint8_t>(value));
}

void put32(Bytes &bytes, uint32_t value) {
  put16(bytes, static_cast<int>(value >> 16));
  put16(bytes, static_cast<int>(value & 0xFFFF));
}

Bytes random_bytes(int count) {
  Bytes bytes;
  for (int i = 0; i < count; ++i) bytes.push_back(static_cast<uint8_t>(rng()));
  return bytes;
}

Bytes cat(std::initializer_list<Bytes> parts) {
  Bytes all;
  for (const Bytes &part : parts) all.insert(all.end(), part.begin(), part.end());
  return all;
}

Bytes ethernet(int vlans, int ethertype) {
  Bytes frame = {0x02, 0x00, 0x5E, 0x00, 0x00, 0x01};
  Bytes source = random_bytes(6);
  frame.insert(frame.end(), source.begin(), source.end());
  for (int i = 0; i < vlans; ++i) {
    put16(frame, chance(50) ? 0x8100 : 0x88A8);
    put16(frame, pick(0, 0xFFFF));
  }
  put16(frame, ethertype);
  return frame;
}

Bytes ethernet_tags(const std::vector<int> &tags, int ethertype) {
  Bytes frame = {0x02, 0, 0, 0, 0, 1, 0x02, 0, 0, 0, 0, 2};
  for (int tpid : tags) {
    put16(frame, tpid);
    put16(frame, 0x0064);
  }
  put16(frame, ethertype);
  return frame;
}

Bytes ipv4(int proto, int option_bytes, int l4_and_payload, int fragment = 0, int total = -1) {
  Bytes header;
  header.push_back(static_cast<uint8_t>(0x40 | ((20 + option_bytes) / 4)));
  header.push_back(static_cast<uint8_t>(rng()));
  put16(header, total >= 0 ? total : 20 + option_bytes + l4_and_payload);
  put16(header, pick(0, 0xFFFF));
  put16(header, fragment);
  header.push_back(64);
  header.push_back(static_cast<uint8_t>(proto));
  put16(header, pick(0, 0xFFFF));
  Bytes addresses = random_bytes(8);
  header.insert(header.end(), addresses.begin(), addresses.end());
  Bytes options = random_bytes(option_bytes);
  header.insert(header.end(), options.begin(), options.end());
  return header;
}

Bytes ipv6(int next, int after_fixed) {
  Bytes header = {0x60, static_cast<uint8_t>(rng() & 0x0F), 0, 0};
  put16(header, after_fixed);
  header.push_back(static_cast<uint8_t>(next));
  header.push_back(64);
  Bytes addresses = random_bytes(32);
  header.insert(header.end(), addresses.begin(), addresses.end());
  return header;
}

Bytes extension(int next, int length_units) {
  Bytes header = {static_cast<uint8_t>(next), static_cast<uint8_t>(length_units)};
  Bytes rest = random_bytes((length_units + 1) * 8 - 2);
  header.insert(header.end(), rest.begin(), rest.end());
  return header;
}

Bytes tcp(int option_bytes, int flags = -1) {
  Bytes header;
  put16(header, pick(0, 0xFFFF));
  put16(header, pick(0, 0xFFFF));
  put32(header, static_cast<uint32_t>(rng()));
  put32(header, static_cast<uint32_t>(rng()));
  header.push_back(static_cast<uint8_t>((((20 + option_bytes) / 4) << 4) | (rng() & 0x0F)));
  header.push_back(static_cast<uint8_t>(flags >= 0 ? flags : static_cast<int>(rng() & 0xFF)));
  put16(header, pick(0, 0xFFFF));
  put32(header, static_cast<uint32_t>(rng()));
  Bytes options = random_bytes(option_bytes);
  header.insert(header.end(), options.begin(), options.end());
  return header;
}

Bytes udp(int payload) {
  Bytes header;
  put16(header, pick(0, 0xFFFF));
  put16(header, pick(0, 0xFFFF));
  put16(header, 8 + payload);
  put16(header, pick(0, 0xFFFF));
  return header;
}

void pad60(Bytes &frame) {
  if (frame.size() < 60) frame.resize(60, 0);
}

struct Frame {
  Bytes bytes;
  bool mac_error = false;
  bool reinj = false;
  // rij_kept and rij_epoch while the frame is on rij_*, chosen at random unless preset
  bool kept = false;
  int kept_epoch = 0;
  bool kept_preset = false;
  // rij_lost on the last beat
  bool lost = false;
  unsigned handle = 0;
  uint64_t accept_cycle = 0;
  uint64_t first_write_cycle = 0;
  size_t written = 0;
  bool write_done = false;
  bool start_seen = false;
};

using FramePtr = std::shared_ptr<Frame>;

FramePtr make_frame(Bytes bytes, bool mac_error = false) {
  auto frame = std::make_shared<Frame>();
  frame->bytes = std::move(bytes);
  frame->mac_error = mac_error;
  return frame;
}

FramePtr kept_frame(FramePtr frame, bool kept, int epoch) {
  frame->kept = kept;
  frame->kept_epoch = epoch & 0xFF;
  frame->kept_preset = true;
  return frame;
}

int random_payload() {
  int roll = pick(0, 99);
  if (roll < 55) return pick(0, 64);
  if (roll < 80) return pick(65, 600);
  if (roll < 93) return pick(601, 2000);
  return pick(2001, 9100);
}

int random_vlans() {
  int roll = pick(0, 99);
  return roll < 60 ? 0 : (roll < 85 ? 1 : 2);
}

// IPv6 extension chain of the given count, ending in next
Bytes extension_chain(int count, int next, int max_units) {
  static const int kinds[] = {0, 43, 60};
  std::vector<int> types;
  for (int i = 0; i < count; ++i) types.push_back(kinds[rng() % 3]);
  Bytes chain;
  for (int i = 0; i < count; ++i) {
    Bytes header = extension(i + 1 < count ? types[i + 1] : next, pick(0, max_units));
    chain.insert(chain.end(), header.begin(), header.end());
  }
  return chain;
}

Bytes random_ipv6(int vlans, int payload, int ext_count, int last, int max_units) {
  static const int kinds[] = {0, 43, 60};
  Bytes l4;
  if (last == 6) {
    l4 = cat({tcp(4 * pick(0, 10)), random_bytes(payload)});
  } else if (last == 17) {
    l4 = cat({udp(payload), random_bytes(payload)});
  } else {
    l4 = random_bytes(payload + 8);
  }
  int first = ext_count > 0 ? kinds[rng() % 3] : last;
  Bytes chain;
  if (ext_count > 0) {
    // The first header's type is in the fixed header, the rest chain through
    std::vector<int> types = {first};
    for (int i = 1; i < ext_count; ++i) types.push_back(kinds[rng() % 3]);
    for (int i = 0; i < ext_count; ++i) {
      Bytes header = extension(i + 1 < ext_count ? types[i + 1] : last, pick(0, max_units));
      chain.insert(chain.end(), header.begin(), header.end());
    }
  }
  return cat({ethernet(vlans, 0x86DD), ipv6(first, static_cast<int>(chain.size() + l4.size())), chain, l4});
}

Bytes random_body() {
  int vlans = random_vlans();
  int payload = random_payload();
  int kind = pick(0, 99);
  if (kind < 30) {
    Bytes l4 = cat({tcp(4 * pick(0, 10)), random_bytes(payload)});
    return cat({ethernet(vlans, 0x0800), ipv4(6, 4 * pick(0, 10), static_cast<int>(l4.size())), l4});
  }
  if (kind < 42) {
    Bytes l4 = cat({udp(payload), random_bytes(payload)});
    return cat({ethernet(vlans, 0x0800), ipv4(17, 4 * pick(0, 10), static_cast<int>(l4.size())), l4});
  }
  if (kind < 57) return random_ipv6(vlans, payload, pick(0, 3), chance(70) ? 6 : 17, 4);
  if (kind < 62) {
    // Chains past three headers, fragment headers, long headers
    int roll = pick(0, 2);
    if (roll == 0) return random_ipv6(vlans, payload, 4, 6, 2);
    if (roll == 1) return random_ipv6(vlans, payload, pick(0, 2), 44, 2);
    return random_ipv6(vlans, payload, pick(1, 3), chance(50) ? 6 : 17, 30);
  }
  if (kind < 68) {
    // IPv4 fragments and other protocols
    Bytes l4 = cat({tcp(0), random_bytes(payload)});
    int fragment = chance(50) ? (chance(50) ? 0x2000 : pick(1, 0x1FFF)) : 0x4000;
    int proto = chance(60) ? 6 : pick(0, 255);
    return cat({ethernet(vlans, 0x0800), ipv4(proto, 0, static_cast<int>(l4.size()), fragment), l4});
  }
  if (kind < 73) {
    // Not IP
    static const int types[] = {0x0806, 0x88CC, 0x8100, 0x0842};
    if (chance(30)) return cat({ethernet_tags({0x88A8, 0x8100, 0x8100}, 0x0800), random_bytes(payload + 40)});
    return cat({ethernet(vlans, types[rng() % 4]), random_bytes(payload + 46)});
  }
  if (kind < 88) {
    // Malformed headers
    Bytes l4 = cat({tcp(0), random_bytes(payload)});
    Bytes frame = cat({ethernet(vlans, chance(50) ? 0x0800 : 0x86DD), ipv4(6, 0, static_cast<int>(l4.size())), l4});
    int l3 = 14 + 4 * vlans;
    switch (pick(0, 4)) {
      case 0:
        frame[l3] = static_cast<uint8_t>((pick(0, 15) << 4) | (frame[l3] & 0x0F));
        break;
      case 1:
        frame[l3] = static_cast<uint8_t>(0x40 | pick(0, 4));
        break;
      case 2:
        frame[l3 + 20 + 12] = static_cast<uint8_t>(pick(0, 4) << 4);
        break;
      case 3:
        frame[l3 + 2] = 0;
        frame[l3 + 3] = static_cast<uint8_t>(pick(0, 39));
        break;
      default:
        frame[l3 + 2] = static_cast<uint8_t>(rng());
        frame[l3 + 3] = static_cast<uint8_t>(rng());
        break;
    }
    return frame;
  }
  // Random bytes, sometimes with an IP ethertype
  Bytes frame = random_bytes(pick(1, 300));
  if (frame.size() >= 14 && chance(60)) {
    int type = chance(50) ? 0x0800 : 0x86DD;
    frame[12] = static_cast<uint8_t>(type >> 8);
    frame[13] = static_cast<uint8_t>(type);
    if (frame.size() > 14) frame[14] = static_cast<uint8_t>(type == 0x0800 ? 0x45 : 0x60);
  }
  return frame;
}

// Random frame with padding and the frame errors
FramePtr random_frame(bool errors_allowed) {
  Bytes bytes = random_body();
  if (chance(90)) pad60(bytes);
  bool mac_error = false;
  if (errors_allowed) {
    int roll = pick(0, 99);
    if (roll < 5 && bytes.size() > 1) {
      bytes.resize(pick(1, static_cast<int>(bytes.size()) - 1));
    } else if (roll < 9) {
      Bytes junk = random_bytes(pick(1, 300));
      bytes.insert(bytes.end(), junk.begin(), junk.end());
    } else if (roll < 11 && bytes.size() > 1) {
      bytes.resize(pick(1, std::min(59, static_cast<int>(bytes.size()))));
    } else if (roll < 13) {
      Bytes junk = random_bytes(std::max(1, pick(kFrameBytesMax + 1, 11000) - static_cast<int>(bytes.size())));
      bytes.insert(bytes.end(), junk.begin(), junk.end());
    }
    mac_error = chance(3);
  }
  if (bytes.size() > 11000) bytes.resize(11000);
  return make_frame(bytes, mac_error);
}

FramePtr tcp4_frame(int length) {
  int payload = std::max(0, length - 54);
  Bytes l4 = cat({tcp(0, 0x10), random_bytes(payload)});
  Bytes bytes = cat({ethernet(0, 0x0800), ipv4(6, 0, static_cast<int>(l4.size())), l4});
  return make_frame(bytes);
}

// Cases worked through one by one, each header check and each frame status
std::vector<FramePtr> directed_frames() {
  std::vector<FramePtr> frames;
  auto add = [&](Bytes bytes, bool mac_error = false) {
    frames.push_back(make_frame(std::move(bytes), mac_error));
  };
  {
    Bytes l4 = cat({tcp(12, 0x18), random_bytes(100)});
    add(cat({ethernet_tags({0x88A8, 0x8100}, 0x0800), ipv4(6, 8, static_cast<int>(l4.size())), l4}));
  }
  {
    Bytes l4 = cat({udp(2), random_bytes(2)});
    Bytes frame = cat({ethernet(0, 0x0800), ipv4(17, 0, static_cast<int>(l4.size())), l4});
    add(frame);
    pad60(frame);
    add(frame);
  }
  {
    Bytes l4 = cat({tcp(0), random_bytes(40)});
    add(cat({ethernet(0, 0x0800), ipv4(6, 0, static_cast<int>(l4.size()), 0x2000), l4}));
    add(cat({ethernet(0, 0x0800), ipv4(6, 0, static_cast<int>(l4.size()), 0x0010), l4}));
    add(cat({ethernet(0, 0x0800), ipv4(6, 0, static_cast<int>(l4.size()), 0x4000), l4}));
    add(cat({ethernet(1, 0x0800), ipv4(1, 0, 40), random_bytes(40)}));
  }
  add(cat({ethernet(0, 0x0806), random_bytes(46)}));
  add(cat({ethernet_tags({0x88A8, 0x8100, 0x8100}, 0x0800), random_bytes(60)}));
  add(random_bytes(13));
  add(cat({ethernet_tags({0x8100}, 0x0800)}));
  add(cat({ethernet(0, 0x0800), random_bytes(19)}));
  add(cat({ethernet(0, 0x86DD), ipv4(6, 0, 40), random_bytes(40)}));
  {
    Bytes frame = cat({ethernet(0, 0x0800), ipv4(6, 0, 40), random_bytes(40)});
    frame[14] = 0x44;
    add(frame);
    Bytes bad_offset = cat({ethernet(0, 0x0800), ipv4(6, 0, 40), tcp(0), random_bytes(20)});
    bad_offset[34 + 12] = 0x40;
    add(bad_offset);
    add(cat({ethernet(0, 0x0800), ipv4(6, 0, 10), tcp(0), random_bytes(20)}));
    add(cat({ethernet(0, 0x0800), ipv4(17, 0, 4), udp(0), random_bytes(20)}));
  }
  {
    Bytes l4 = cat({tcp(0), random_bytes(100)});
    Bytes frame = cat({ethernet(0, 0x0800), ipv4(6, 0, static_cast<int>(l4.size())), l4});
    frame.resize(frame.size() - 1);
    add(frame);
    Bytes jumbo_l4 = cat({tcp(0), random_bytes(kFrameBytesMax - 54)});
    Bytes jumbo = cat({ethernet(0, 0x0800), ipv4(6, 0, static_cast<int>(jumbo_l4.size())), jumbo_l4});
    add(jumbo);
    jumbo.push_back(0);
    add(jumbo);
    add(jumbo, true);
    Bytes long_oversize = jumbo;
    long_oversize.resize(10000, 0x5A);
    add(long_oversize);
  }
  {
    Bytes l4 = cat({tcp(0, 0x02), random_bytes(10)});
    Bytes chain = cat({extension(43, 1), extension(60, 0), extension(6, 2)});
    add(cat({ethernet(1, 0x86DD), ipv6(0, static_cast<int>(chain.size() + l4.size())), chain, l4}));
    Bytes four = cat({extension(43, 0), extension(60, 0), extension(60, 0), extension(6, 0)});
    add(cat({ethernet(0, 0x86DD), ipv6(0, static_cast<int>(four.size() + l4.size())), four, l4}));
    Bytes fragment = cat({extension(44, 0), Bytes{6, 0, 0, 1, 0, 0, 0, 1}});
    add(cat({ethernet(0, 0x86DD), ipv6(60, static_cast<int>(fragment.size() + l4.size())), fragment, l4}));
    Bytes udp_l4 = cat({udp(30), random_bytes(30)});
    Bytes two = cat({extension(60, 3), extension(17, 1)});
    add(cat({ethernet(2, 0x86DD), ipv6(0, static_cast<int>(two.size() + udp_l4.size())), two, udp_l4}));
  }
  {
    Bytes l4 = cat({tcp(0, 0x10), random_bytes(10)});
    Bytes exact = extension(6, 22);
    add(cat({ethernet(0, 0x86DD), ipv6(0, static_cast<int>(exact.size() + l4.size())), exact, l4}));
    Bytes fits = extension(6, 21);
    add(cat({ethernet(0, 0x86DD), ipv6(0, static_cast<int>(fits.size() + l4.size())), fits, l4}));
    Bytes l4_options = cat({tcp(12, 0x10), random_bytes(10)});
    add(cat({ethernet(0, 0x86DD), ipv6(0, static_cast<int>(fits.size() + l4_options.size())), fits, l4_options}));
    Bytes long_ext = extension(6, 40);
    add(cat({ethernet(0, 0x86DD), ipv6(0, static_cast<int>(long_ext.size() + l4.size())), long_ext, l4}));
    // UDP header ending exactly at byte 256, and one byte past it
    Bytes udp_l4 = cat({udp(4), random_bytes(4)});
    Bytes udp_fit = cat({extension(60, 21), extension(17, 0)});
    Bytes udp_fit_frame =
        cat({ethernet(0, 0x86DD), ipv6(0, static_cast<int>(udp_fit.size() + udp_l4.size())), udp_fit, udp_l4});
    add(udp_fit_frame);
    Bytes udp_far = cat({extension(60, 22), extension(17, 0)});
    add(cat({ethernet(0, 0x86DD), ipv6(0, static_cast<int>(udp_far.size() + udp_l4.size())), udp_far, udp_l4}));
    // Extension chain past the end of a short frame and past the IP length
    Bytes cut = cat({ethernet(0, 0x86DD), ipv6(0, 200), extension(6, 10)});
    cut.resize(80);
    add(cut);
    add(cat({ethernet(0, 0x86DD), ipv6(0, 8), extension(6, 2), tcp(0)}));
  }
  for (int length : {59, 60, 63, 64, 65, 127, 128, 129, 192, 255, 256, 257, 320}) add(tcp4_frame(length)->bytes);
  add(tcp4_frame(200)->bytes, true);
  add(Bytes{0xAB});
  return frames;
}

// ---------------------------------------------------------------------------
// Expected results
// ---------------------------------------------------------------------------

int read16(const Bytes &frame, int offset) { return (frame[offset] << 8) | frame[offset + 1]; }

// L3 offset plus IP length, once the fixed IP header is there with its version
bool ip_end_of(const Bytes &frame, int &ip_end) {
  const int length = static_cast<int>(frame.size());
  if (length < 14) return false;
  int offset = 12;
  int type = read16(frame, offset);
  for (int tags = 0; tags < 2 && (type == 0x8100 || type == 0x88A8); ++tags) {
    if (offset + 6 > length) return false;
    offset += 4;
    type = read16(frame, offset);
  }
  int l3 = offset + 2;
  if (type == 0x0800 && l3 + 20 <= length && (frame[l3] >> 4) == 4) {
    ip_end = l3 + read16(frame, l3 + 2);
    return true;
  }
  if (type == 0x86DD && l3 + 40 <= length && (frame[l3] >> 4) == 6) {
    ip_end = l3 + 40 + read16(frame, l3 + 4);
    return true;
  }
  return false;
}

int expected_cells(const Frame &frame) {
  int ip_end = 0;
  if (frame.bytes.size() <= 64) return 1;
  if (!ip_end_of(frame.bytes, ip_end)) return 36;
  return std::min(36, (ip_end + 255) / 256);
}

int expected_frame_len(const Frame &frame) {
  int ip_end = 0;
  if (!ip_end_of(frame.bytes, ip_end)) return 0;
  return std::min(ip_end, 0xFFFF);
}

int expected_pstat(const mw_ref::ParseResult &result) { return result.pstat; }

struct Record {
  uint32_t word[32];
};

void set_bits(Record &record, int lsb, int width, uint64_t value) { mw_bits::put(record.word, lsb, width, value); }

uint64_t get_bits(const Record &record, int lsb, int width) { return mw_bits::get(record.word, lsb, width); }

struct Field {
  const char *name;
  int lsb;
  int width;
};

const Field kStartFields[] = {
    {"handle", kStHandle, 12},      {"cells", kStCells, 6},          {"reinj", kStReinj, 1},
    {"epoch", kStEpoch, 8},         {"pstat", kStPstat, 3},          {"flowpkt", kStFlowpkt, 1},
    {"ip_valid", kStIpValid, 1},
    {"src_ip[63:0]", 32, 64},       {"src_ip[127:64]", 96, 64},      {"dst_ip[63:0]", 160, 64},
    {"dst_ip[127:64]", 224, 64},    {"sport", 288, 16},              {"dport", 304, 16},
    {"proto", 320, 8},              {"ipv6", 328, 1},                {"frame_len", kStFrameLen, 16},
    {"pay_off", kStPayOff, 9},      {"pay_len", kStPayLen, 17},      {"hash1", kStHash1, 32},
    {"hash2", kStHash2, 32},        {"tcp_seq", kStTcpSeq, 32},      {"tcp_flags", kStTcpFlags, 8},
};

const Field kEndFields[] = {
    {"handle", kEnHandle, 12},
    {"cells", kEnCells, 6},
    {"status", kEnStatus, 3},
    {"frame_len", kEnFrameLen, 14},
};

std::string frame_summary(const Frame &frame) {
  char text[160];
  std::snprintf(text, sizeof(text), "frame of %zu bytes%s%s, bytes 12-15 %02x%02x %02x%02x", frame.bytes.size(),
                frame.reinj ? (frame.lost ? " re-injected lost" : " re-injected") : "",
                frame.mac_error ? " MAC error" : "",
                frame.bytes.size() > 12 ? frame.bytes[12] : 0, frame.bytes.size() > 13 ? frame.bytes[13] : 0,
                frame.bytes.size() > 14 ? frame.bytes[14] : 0, frame.bytes.size() > 15 ? frame.bytes[15] : 0);
  return text;
}

void compare_record(const char *kind, const Frame &frame, const Record &expected, const Record &seen,
                    const Field *fields, size_t count) {
  bool same = std::memcmp(expected.word, seen.word, sizeof(expected.word)) == 0;
  if (same) return;
  std::string text = std::string(kind) + " of " + frame_summary(frame) + ":";
  bool named = false;
  for (size_t i = 0; i < count; ++i) {
    uint64_t want = get_bits(expected, fields[i].lsb, fields[i].width);
    uint64_t got = get_bits(seen, fields[i].lsb, fields[i].width);
    if (want != got) {
      char part[120];
      std::snprintf(part, sizeof(part), " %s expected 0x%llx seen 0x%llx", fields[i].name, (unsigned long long)want,
                    (unsigned long long)got);
      text += part;
      named = true;
    }
  }
  if (!named) text += " bits outside the fields are set";
  fail(text);
}

// ---------------------------------------------------------------------------
// Harness state
// ---------------------------------------------------------------------------

std::unique_ptr<Vmw_prs_tb> top;

struct Source {
  bool reinj = false;
  std::deque<FramePtr> todo;
  std::deque<FramePtr> sent;  // first beat accepted, not yet reserved
  FramePtr current;
  size_t beat = 0;
  bool presenting = false;
  unsigned gap_percent = 20;
  bool paced = false;  // frames start at line rate, beats back to back
  double next_start = 0;
  uint64_t stalled = 0;  // cycles with valid high and ready low while counted
  uint64_t accepted_frames = 0;

  bool idle() const { return todo.empty() && !current; }

  static unsigned kept_percent;
  static bool lost_noise;

  void clear() {
    todo.clear();
    sent.clear();
    current.reset();
    beat = 0;
    presenting = false;
  }

  void drive(CData &valid, VlWide<16> &data, QData &keep, CData &last, CData *user, CData *kept = nullptr,
             CData *kept_epoch = nullptr, CData *lost = nullptr) {
    if (!presenting) {
      if (!current && !todo.empty() && (!paced || double(cycle) >= next_start)) {
        current = todo.front();
        todo.pop_front();
        beat = 0;
        if (reinj && !current->kept_preset) {
          current->kept = kept_rng() % 100 < kept_percent;
          current->kept_epoch = static_cast<int>(kept_rng() & 0xFF);
        }
        if (paced) {
          next_start = std::max(next_start, double(cycle)) +
                       (double(current->bytes.size()) + 24.0) / kLineBytesPerCycle;
        }
      }
      if (current) presenting = paced || !chance(gap_percent);
    }
    valid = presenting;
    size_t length = current ? current->bytes.size() : 0;
    size_t first = beat * 64;
    for (int w = 0; w < 16; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 4; ++b) {
        size_t index = first + w * 4 + b;
        uint8_t value = (current && index < length) ? current->bytes[index] : static_cast<uint8_t>(rng());
        word |= uint32_t(value) << (8 * b);
      }
      data[w] = word;
    }
    size_t count = current ? std::min<size_t>(64, length - first) : 0;
    keep = count == 64 ? ~uint64_t(0) : ((uint64_t(1) << count) - 1);
    bool is_last = current && first + 64 >= length;
    last = is_last;
    // tuser counts on the last beat only, so other beats carry noise
    if (user) *user = is_last ? current->mac_error : chance(30);
    // The kept bits hold still over a frame and are noise between frames
    if (kept) *kept = current ? current->kept : kept_rng() & 1;
    if (kept_epoch) *kept_epoch = static_cast<CData>(current ? current->kept_epoch : kept_rng());
    // rij_lost also counts on the last beat only. With lost_noise it is high between
    // frames, while MAC frames pass, and random on the other beats.
    if (lost) {
      if (is_last) {
        *lost = current->lost;
      } else {
        *lost = lost_noise && (!current || lost_rng() % 4 == 0);
      }
    }
  }

  void handshake(bool fired, bool count_stall, bool ready) {
    if (presenting && !ready && count_stall) stalled++;
    if (!fired) return;
    if (beat == 0) {
      current->accept_cycle = cycle;
      current->reinj = reinj;
      sent.push_back(current);
      accepted_frames++;
    }
    presenting = false;
    if ((beat + 1) * 64 >= current->bytes.size()) {
      current.reset();
      beat = 0;
    } else {
      beat++;
    }
  }
};

unsigned Source::kept_percent = 50;
bool Source::lost_noise = false;
Source mac;
Source rij;

// Packet buffer model: reservations with random delay, beats checked against the frame
struct Buffer {
  std::deque<FramePtr> reserved;
  bool unstarted = false;
  unsigned next_handle = 0x5A0;
  unsigned rsv_percent = 60;
  unsigned wr_percent = 70;
  uint64_t mac_reservations = 0;
  uint64_t reinj_reservations = 0;
  void clear() {
    reserved.clear();
    unstarted = false;
  }
};

Buffer buffer;
std::deque<FramePtr> records;
bool expect_end = false;
unsigned dn_percent = 70;
// mw_flw's side of the park credits: one owed for every MAC START that has left
int credits_owed = 0;
unsigned credit_percent = 100;
int credit_allow = -1;  // credits that may still be returned, -1 for any
std::vector<std::pair<uint64_t, int>> epoch_history = {{0, 0}};
int epoch_value = 0;
uint64_t pstat_checked[4] = {};
enum { kCoverVlan0, kCoverVlan1, kCoverVlan2, kCoverIpv4Plain, kCoverIpv4Options, kCoverExt0, kCoverExt1, kCoverExt2,
       kCoverExt3, kCoverTcp, kCoverUdp, kCoverCount };
const char *kCoverNames[kCoverCount] = {"0 VLAN", "1 VLAN", "2 VLAN", "IPv4", "IPv4 options", "IPv6 0 ext",
                                        "IPv6 1 ext", "IPv6 2 ext", "IPv6 3 ext", "TCP", "UDP"};
uint64_t cover[kCoverCount] = {};
uint64_t latency_short = UINT64_MAX;
uint64_t latency_long = UINT64_MAX;
uint64_t fstat_checked[kFstatCount] = {};
uint64_t evt_seen[kEvtCount] = {};
uint64_t evt_expected[kEvtCount] = {};
uint64_t stamps = 0;
uint64_t reservations = 0;
// Frames reserved with rij_kept, and the epoch of the cycle before each stamp pulse
uint64_t kept_reservations = 0;
std::deque<int> stamp_epochs;
int epoch_driven = 0;
uint64_t kept_checked = 0, stamped_reinj_checked = 0;
unsigned epoch_period = 0;  // epoch steps every this many cycles, 0 for off
uint64_t starts_done = 0;
uint64_t ends_done = 0;
std::vector<uint64_t> start_cycles;
bool epoch_walk = true;
bool init_done = true;
bool check_first_cycle = false;

bool epoch_allowed(const Frame &frame, int value) {
  for (size_t i = 0; i < epoch_history.size(); ++i) {
    uint64_t from = epoch_history[i].first;
    uint64_t to = i + 1 < epoch_history.size() ? epoch_history[i + 1].first : UINT64_MAX;
    if (epoch_history[i].second == value && from <= frame.first_write_cycle && to > frame.accept_cycle) return true;
  }
  return false;
}

void check_start(Frame &frame, const Record &seen) {
  mw_ref::ParseResult result = mw_ref::parse_frame(frame.bytes, frame.mac_error);
  Record expected = {};
  int pstat = expected_pstat(result);
  int epoch_seen = static_cast<int>(get_bits(seen, kStEpoch, 8));
  int epoch_expected = epoch_seen;
  if (frame.reinj && frame.kept) {
    // A kept frame carries its own stamp and takes no epoch here
    epoch_expected = frame.kept_epoch;
    kept_checked++;
  } else {
    if (!epoch_allowed(frame, epoch_seen)) fail("START epoch " + std::to_string(epoch_seen) + " not current at the first beat");
    if (stamp_epochs.empty()) {
      fail("START of a stamped frame with no stamp pulse before it, " + frame_summary(frame));
    } else {
      epoch_expected = stamp_epochs.front();
      stamp_epochs.pop_front();
    }
    if (frame.reinj) stamped_reinj_checked++;
  }
  set_bits(expected, kStHandle, 12, frame.handle);
  set_bits(expected, kStCells, 6, expected_cells(frame));
  set_bits(expected, kStReinj, 1, frame.reinj);
  set_bits(expected, kStEpoch, 8, epoch_expected);
  set_bits(expected, kStPstat, 3, pstat);
  set_bits(expected, kStFlowpkt, 1, result.flowpkt);
  int ip_end = 0;
  set_bits(expected, kStIpValid, 1, ip_end_of(frame.bytes, ip_end));
  std::vector<bool> key = mw_ref::key_bits(result.key);
  for (int i = 0; i < mw_ref::kKeyBits; ++i) set_bits(expected, kStKey + i, 1, key[i]);
  set_bits(expected, kStFrameLen, 16, expected_frame_len(frame));
  set_bits(expected, kStPayOff, 9, result.payload_offset);
  set_bits(expected, kStPayLen, 17, result.payload_length);
  set_bits(expected, kStHash1, 32, result.hash1);
  set_bits(expected, kStHash2, 32, result.hash2);
  set_bits(expected, kStTcpSeq, 32, result.tcp_seq);
  set_bits(expected, kStTcpFlags, 8, result.tcp_flags);
  compare_record("START", frame, expected, seen, kStartFields, sizeof(kStartFields) / sizeof(kStartFields[0]));
  pstat_checked[pstat & 3]++;
  if (pstat == mw_ref::kPstatOk) {
    cover[kCoverVlan0 + result.vlans]++;
    if (result.key.ipv6) {
      cover[kCoverExt0 + result.ext_headers]++;
    } else {
      cover[(frame.bytes[result.l3_offset] & 0x0F) > 5 ? kCoverIpv4Options : kCoverIpv4Plain]++;
    }
    cover[result.key.proto == 6 ? kCoverTcp : kCoverUdp]++;
  }
  // First beat accepted to START on dn, frames of one beat and of more than four
  uint64_t latency = cycle - frame.accept_cycle;
  if (frame.bytes.size() <= 64) latency_short = std::min(latency_short, latency);
  if (frame.bytes.size() > 256) latency_long = std::min(latency_long, latency);
  if (!frame.reinj) {
    if (pstat == mw_ref::kPstatParseErr) evt_expected[kEvtParseErr]++;
    if (pstat == mw_ref::kPstatHdrLong) evt_expected[kEvtHdrLong]++;
    if (pstat == mw_ref::kPstatNonflow) evt_expected[kEvtNonflow]++;
  }
}

void check_end(Frame &frame, const Record &seen) {
  mw_ref::ParseResult result = mw_ref::parse_frame(frame.bytes, frame.mac_error);
  Record expected = {};
  int length = static_cast<int>(frame.bytes.size());
  set_bits(expected, kEnHandle, 12, frame.handle);
  set_bits(expected, kEnCells, 6, (std::min(length, kFrameBytesMax) + 255) / 256);
  int status = frame.reinj && frame.lost ? kFstatLost : result.fstat;
  set_bits(expected, kEnStatus, 3, status);
  set_bits(expected, kEnFrameLen, 14, std::min(length, 0x3FFF));
  compare_record("END", frame, expected, seen, kEndFields, sizeof(kEndFields) / sizeof(kEndFields[0]));
  fstat_checked[status % kFstatCount]++;
  if (!frame.write_done) fail("END before the last beat was written for " + frame_summary(frame));
  if (!frame.reinj) {
    evt_expected[kEvtFrame]++;
    if (result.fstat == mw_ref::kFstatMacErr) evt_expected[kEvtMacErr]++;
    if (result.fstat == mw_ref::kFstatTrunc) evt_expected[kEvtTrunc]++;
    if (result.fstat == mw_ref::kFstatOversize) evt_expected[kEvtOversize]++;
    if (result.fstat == mw_ref::kFstatRunt) evt_expected[kEvtRunt]++;
  }
}

// ---------------------------------------------------------------------------
// One clock cycle
// ---------------------------------------------------------------------------

void step(bool count_stalls = false) {
  Vmw_prs_tb &dut = *top;
  dut.clk = 0;

  // Inputs for this cycle
  if ((epoch_walk && chance(1) && chance(20)) || (epoch_period && cycle % epoch_period == 0)) {
    epoch_value = (epoch_value + 1) & 0xFF;
    epoch_history.push_back({cycle, epoch_value});
  }
  dut.epoch = static_cast<uint8_t>(epoch_value);
  dut.init_done = init_done;
  dut.park_credit = credits_owed > 0 && credit_allow != 0 && chance(credit_percent);
  // Room in the packet buffer for a MAC frame, off now and then
  dut.pbf_mac_room = phase != "random" || (cycle % 512) >= 40;
  mac.drive(dut.s_axis_tvalid, dut.s_axis_tdata, dut.s_axis_tkeep, dut.s_axis_tlast, &dut.s_axis_tuser);
  rij.drive(dut.rij_valid, dut.rij_data, dut.rij_keep, dut.rij_last, nullptr, &dut.rij_kept, &dut.rij_epoch,
            &dut.rij_lost);
  dut.rsv_ready = !buffer.unstarted && chance(buffer.rsv_percent);
  dut.rsv_handle = static_cast<uint16_t>(buffer.next_handle & 0xFFF);
  dut.wr_ready = chance(buffer.wr_percent);
  dut.dn_ready = chance(dn_percent);
  dut.eval();

  // Valid outputs must not follow their readies within the cycle
  if (cycle % 8 == 3) {
    CData rsv_valid = dut.rsv_valid, wr_valid = dut.wr_valid, dn_valid = dut.dn_valid;
    CData rsv_ready = dut.rsv_ready, wr_ready = dut.wr_ready, dn_ready = dut.dn_ready;
    dut.rsv_ready = !rsv_ready;
    dut.wr_ready = !wr_ready;
    dut.dn_ready = !dn_ready;
    dut.eval();
    if (dut.rsv_valid != rsv_valid || dut.wr_valid != wr_valid || dut.dn_valid != dn_valid) {
      fail("a valid output changed with its ready in the same cycle");
    }
    dut.rsv_ready = rsv_ready;
    dut.wr_ready = wr_ready;
    dut.dn_ready = dn_ready;
    dut.eval();
  }

  // Handshakes seen before the edge
  bool mac_fire = dut.s_axis_tvalid && dut.s_axis_tready;
  bool rij_fire = dut.rij_valid && dut.rij_ready;
  bool rsv_fire = dut.rsv_valid && dut.rsv_ready;
  bool wr_fire = dut.wr_valid && dut.wr_ready;
  bool dn_fire = dut.dn_valid && dut.dn_ready;

  if (dut.s_axis_tready && !init_done) fail("s_axis_tready high before init_done");
  if (check_first_cycle && (dut.s_axis_tready || dut.rij_ready)) fail("ready high in the first cycle after reset");
  check_first_cycle = false;
  if (dut.rij_ready && !init_done) fail("rij_ready high before init_done");

  mac.handshake(mac_fire, count_stalls && init_done, dut.s_axis_tready);
  rij.handshake(rij_fire, false, dut.rij_ready);

  if (rsv_fire) {
    Source &source = dut.rsv_reinj ? rij : mac;
    if (source.sent.empty()) {
      fail(std::string("reservation with no frame waiting, reinj ") + (dut.rsv_reinj ? "1" : "0"));
    } else {
      FramePtr frame = source.sent.front();
      source.sent.pop_front();
      if (frame->reinj && frame->kept) kept_reservations++;
      frame->handle = buffer.next_handle & 0xFFF;
      int cells = expected_cells(*frame);
      if (dut.rsv_cells != cells) {
        fail("rsv_cells expected " + std::to_string(cells) + " seen " + std::to_string(dut.rsv_cells) + " for " +
             frame_summary(*frame));
      }
      buffer.reserved.push_back(frame);
      records.push_back(frame);
      buffer.unstarted = true;
      buffer.next_handle++;
      reservations++;
      (dut.rsv_reinj ? buffer.reinj_reservations : buffer.mac_reservations)++;
    }
  }

  if (wr_fire) {
    if (buffer.reserved.empty()) {
      fail("frame beat with no reservation");
    } else {
      Frame &frame = *buffer.reserved.front();
      size_t stored = std::min<size_t>(frame.bytes.size(), kFrameBytesMax);
      size_t count = std::min<size_t>(64, stored - frame.written);
      if (frame.written == 0) {
        buffer.unstarted = false;
        frame.first_write_cycle = cycle;
      }
      if (dut.wr_bytes != count) {
        fail("wr_bytes expected " + std::to_string(count) + " seen " + std::to_string(dut.wr_bytes) + " at byte " +
             std::to_string(frame.written) + " of " + frame_summary(frame));
      }
      for (size_t i = 0; i < count; ++i) {
        uint8_t value = static_cast<uint8_t>(dut.wr_data[i / 4] >> (8 * (i % 4)));
        if (value != frame.bytes[frame.written + i]) {
          fail("wr_data byte " + std::to_string(frame.written + i) + " of " + frame_summary(frame));
          break;
        }
      }
      frame.written += count;
      bool last = frame.written >= stored;
      if (dut.wr_last != last) fail("wr_last wrong at byte " + std::to_string(frame.written) + " of " + frame_summary(frame));
      if (dut.wr_last) {
        frame.write_done = true;
        buffer.reserved.pop_front();
      }
    }
  }

  if (dut.park_credit) {
    credits_owed--;
    if (credit_allow > 0) credit_allow--;
  }
  if (dn_fire) {
    if (dut.dn_slot != 0 || dut.dn_flow != 0 || dut.dn_tag != 0) fail("slot, flow or tag not zero");
    Record seen;
    for (int w = 0; w < 32; ++w) seen.word[w] = dut.dn_data[w];
    int type = dut.dn_type;
    if (type != (expect_end ? kRecEnd : kRecStart)) fail("record type " + std::to_string(type) + " out of order");
    if (records.empty()) {
      fail("record with no frame reserved");
    } else if (!expect_end) {
      check_start(*records.front(), seen);
      if (!records.front()->reinj) credits_owed++;
      records.front()->start_seen = true;
      starts_done++;
      start_cycles.push_back(cycle);
    } else {
      check_end(*records.front(), seen);
      records.pop_front();
      ends_done++;
    }
    expect_end = !expect_end;
  }

  for (int i = 0; i < kEvtCount; ++i) {
    if ((dut.evt >> i) & 1) evt_seen[i]++;
  }
  // A stamp takes the epoch of the cycle before it
  if (dut.stamp) {
    stamps++;
    stamp_epochs.push_back(epoch_driven);
  }
  epoch_driven = epoch_value;

  dut.clk = 1;
  dut.eval();
  cycle++;
}

void apply_reset(int cycles) {
  Vmw_prs_tb &dut = *top;
  credits_owed = 0;
  dut.park_credit = 0;
  // Falling edge, so the asynchronous reset also acts at time zero
  dut.rst_n = 1;
  dut.clk = 0;
  dut.eval();
  dut.rst_n = 0;
  dut.eval();
  for (int i = 0; i < cycles; ++i) {
    dut.s_axis_tvalid = chance(50);
    dut.rij_valid = chance(50);
    dut.clk = 0;
    dut.eval();
    if (dut.s_axis_tready || dut.rij_ready || dut.rsv_valid || dut.wr_valid || dut.dn_valid) {
      fail("ready or valid high in reset");
    }
    dut.clk = 1;
    dut.eval();
    cycle++;
  }
  // Everything inside the block is lost
  mac.clear();
  rij.clear();
  buffer.clear();
  records.clear();
  expect_end = false;
  std::fill(evt_seen, evt_seen + kEvtCount, 0);
  std::fill(evt_expected, evt_expected + kEvtCount, 0);
  stamps = 0;
  reservations = 0;
  kept_reservations = 0;
  stamp_epochs.clear();
  epoch_driven = epoch_value;
  dut.clk = 0;
  dut.rst_n = 1;
  dut.eval();
}

// Send what a source holds, with a watchdog
void send_all(Source &source, uint64_t limit) {
  uint64_t start = cycle;
  while (!source.idle()) {
    step(true);
    if (cycle - start > limit) {
      fail("watchdog: source did not finish sending");
      return;
    }
  }
}

bool quiet() { return mac.idle() && rij.idle() && mac.sent.empty() && rij.sent.empty() && records.empty(); }

// Run until every frame sent has both records, then compare the counters
void drain(uint64_t limit) {
  uint64_t start = cycle;
  while (!quiet()) {
    step();
    if (cycle - start > limit || cycle > kCycleLimit) {
      fail("watchdog: traffic did not drain, " + std::to_string(records.size()) + " frames without records, " +
           std::to_string(mac.todo.size() + rij.todo.size()) + " not sent");
      return;
    }
  }
  for (int i = 0; i < 20; ++i) step();
  for (int i = 0; i < kEvtCount; ++i) {
    if (evt_seen[i] != evt_expected[i]) {
      fail(std::string("event ") + kEvtNames[i] + " expected " + std::to_string(evt_expected[i]) + " seen " +
           std::to_string(evt_seen[i]));
    }
  }
  if (stamps != reservations - kept_reservations) {
    fail("stamp pulses " + std::to_string(stamps) + " for " + std::to_string(reservations) + " frames, " +
         std::to_string(kept_reservations) + " of them kept");
  }
  if (!stamp_epochs.empty()) fail(std::to_string(stamp_epochs.size()) + " stamp pulses left over with no frame");
  stamp_epochs.clear();
  std::fill(evt_seen, evt_seen + kEvtCount, 0);
  std::fill(evt_expected, evt_expected + kEvtCount, 0);
  stamps = 0;
  reservations = 0;
  kept_reservations = 0;
}

void set_flow(unsigned rsv, unsigned wr, unsigned dn, unsigned mac_gap, unsigned rij_gap) {
  buffer.rsv_percent = rsv;
  buffer.wr_percent = wr;
  dn_percent = dn;
  mac.gap_percent = mac_gap;
  rij.gap_percent = rij_gap;
}

void report_phase(const char *name, uint64_t from, uint64_t frames) {
  std::printf("  %-28s %6llu frames %8llu cycles, errors so far %u\n", name, (unsigned long long)frames,
              (unsigned long long)(cycle - from), errors);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  // Fixed seed by default; +seed=N picks another one for exploration
  const char *seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg && std::strlen(seed_arg) > 6) rng.seed(static_cast<uint32_t>(std::strtoul(seed_arg + 6, nullptr, 0)));
  top = std::make_unique<Vmw_prs_tb>();
  mac.reinj = false;
  rij.reinj = true;

  // Reset, then traffic offered while init_done is low
  phase = "init";
  uint64_t from = cycle;
  init_done = false;
  apply_reset(5);
  for (int i = 0; i < 5; ++i) mac.todo.push_back(random_frame(false));
  for (int i = 0; i < 40; ++i) step();
  if (mac.accepted_frames != 0) fail("frame accepted before init_done");
  init_done = true;
  drain(20000);
  report_phase("init", from, 5);

  // Directed frames, one source at a time, then both
  phase = "directed";
  from = cycle;
  set_flow(60, 70, 70, 20, 20);
  std::vector<FramePtr> cases = directed_frames();
  for (const FramePtr &frame : cases) mac.todo.push_back(frame);
  drain(200000);
  for (const FramePtr &frame : directed_frames()) {
    if (!frame->mac_error) rij.todo.push_back(frame);
  }
  drain(200000);
  report_phase("directed", from, cases.size() * 2);

  // Random traffic on both sources with backpressure everywhere
  phase = "random";
  from = cycle;
  uint64_t random_frames = 0;
  for (int round = 0; round < 6; ++round) {
    set_flow(pick(20, 100), pick(30, 100), pick(20, 100), pick(0, 60), pick(0, 80));
    credit_percent = chance(70) ? 100 : pick(1, 20);
    for (int i = 0; i < 400; ++i) {
      if (chance(80)) {
        mac.todo.push_back(random_frame(true));
      } else {
        rij.todo.push_back(random_frame(false));
      }
      random_frames++;
    }
    if (credit_percent < 100) {
      for (int i = 0; i < 3000; ++i) {
        step();
        if (chance(1)) credit_percent = pick(0, 30);
      }
      credit_percent = 100;
    }
    drain(600000);
  }
  report_phase("random", from, random_frames);

  // Reset in mid-traffic, then an access in the first cycle after it
  phase = "reset";
  from = cycle;
  uint64_t reset_frames = 0;
  for (int round = 0; round < 3; ++round) {
    set_flow(70, 80, 70, 10, 30);
    for (int i = 0; i < 60; ++i) {
      mac.todo.push_back(random_frame(true));
      if (chance(30)) rij.todo.push_back(random_frame(false));
    }
    for (int i = pick(50, 400); i > 0; --i) step();
    apply_reset(pick(1, 4));
    init_done = round != 1;
    FramePtr first = tcp4_frame(pick(60, 300));
    FramePtr second = tcp4_frame(pick(60, 300));
    mac.todo.push_back(first);
    rij.todo.push_back(second);
    mac.gap_percent = 0;
    rij.gap_percent = 0;
    Vmw_prs_tb &dut = *top;
    check_first_cycle = true;
    step();
    if (dut.s_axis_tvalid != 1 || dut.rij_valid != 1) fail("first-cycle access not presented");
    if (!mac.sent.empty() || !rij.sent.empty()) fail("a beat was accepted in the first cycle after reset");
    if (round == 1) {
      for (int i = 0; i < 30; ++i) step();
      init_done = true;
    }
    for (int i = 0; i < 40; ++i) {
      mac.todo.push_back(random_frame(true));
      if (chance(30)) rij.todo.push_back(random_frame(false));
    }
    reset_frames += 42;
    drain(300000);
  }
  report_phase("reset", from, reset_frames);

  // Park credits: MAC frames wait without one while re-injected frames pass
  phase = "park";
  from = cycle;
  set_flow(100, 100, 100, 0, 0);
  for (int i = 0; i < 200 && credits_owed > 0; ++i) step();
  if (credits_owed != 0) fail("park credits still owed before the park phase");
  credit_allow = 0;
  uint64_t mac_before = buffer.mac_reservations;
  uint64_t rij_before = buffer.reinj_reservations;
  for (int i = 0; i < kParkEntries + 14; ++i) mac.todo.push_back(tcp4_frame(pick(60, 400)));
  for (int i = 0; i < 20; ++i) rij.todo.push_back(tcp4_frame(pick(60, 1500)));
  for (int i = 0; i < 4000; ++i) step();
  if (buffer.mac_reservations - mac_before != kParkEntries) {
    fail("expected " + std::to_string(kParkEntries) + " MAC frames admitted on as many credits, seen " +
         std::to_string(buffer.mac_reservations - mac_before));
  }
  if (buffer.reinj_reservations - rij_before != 20) fail("re-injected frames did not pass the waiting MAC frames");
  // Three credits back with the output stalled
  dn_percent = 0;
  credit_allow = 3;
  for (int i = 0; i < 2000; ++i) step();
  if (buffer.mac_reservations - mac_before != kParkEntries + 3) {
    fail("expected 3 more MAC frames admitted on 3 returned credits, seen " +
         std::to_string(buffer.mac_reservations - mac_before - kParkEntries));
  }
  dn_percent = 100;
  credit_allow = -1;
  drain(100000);
  report_phase("park", from, 50);

  // Kept epochs: one frame at a time with the epoch stepped between frames, so each
  // frame's stamp count and START epoch stand alone
  phase = "kept one by one";
  from = cycle;
  set_flow(100, 100, 100, 0, 0);
  epoch_walk = false;
  struct KeptCase {
    bool reinj, kept;
    int epoch_offset;  // rij_epoch against the current epoch
    int length;
  };
  const KeptCase kept_cases[] = {
      {true, true, 100, 60},    {true, false, 50, 60},   {false, false, 0, 60},    {true, true, 0, 300},
      {true, true, 255, 9216},  {true, false, 1, 1514},  {false, false, 0, 1514},  {true, true, 1, 64},
      {true, true, 128, 65},    {true, false, 0, 257},   {false, false, 0, 9216},  {true, true, 77, 1514},
  };
  uint64_t kept_before = kept_checked, kept_cases_count = 0;
  for (const KeptCase &item : kept_cases) {
    if (item.reinj && item.kept) kept_cases_count++;
    epoch_value = (epoch_value + 1) & 0xFF;
    epoch_history.push_back({cycle, epoch_value});
    for (int i = 0; i < 4; ++i) step();
    uint64_t stamps_before = stamps;
    FramePtr frame = kept_frame(tcp4_frame(item.length), item.kept, epoch_value + item.epoch_offset);
    (item.reinj ? rij : mac).todo.push_back(frame);
    while (!quiet() && cycle < kCycleLimit) step();
    for (int i = 0; i < 20; ++i) step();
    uint64_t expected = item.reinj && item.kept ? 0 : 1;
    if (stamps - stamps_before != expected) {
      fail(std::string(item.reinj ? (item.kept ? "kept re-injected" : "re-injected") : "MAC") + " frame of " +
           std::to_string(item.length) + " bytes raised " + std::to_string(stamps - stamps_before) + " stamps, expected " +
           std::to_string(expected));
    }
    drain(10000);
  }
  if (kept_checked - kept_before != kept_cases_count) {
    fail("kept frames checked one by one " + std::to_string(kept_checked - kept_before) + ", expected " +
         std::to_string(kept_cases_count));
  }
  report_phase("kept one by one", from, sizeof(kept_cases) / sizeof(kept_cases[0]));

  // Kept and stamped re-injected frames mixed with MAC frames, the kept bits changing from
  // one frame to the next, and the epoch stepping every 37 cycles and then every cycle
  const unsigned periods[] = {37, 1};
  for (unsigned period : periods) {
    phase = "kept mixed, epoch every " + std::to_string(period);
    from = cycle;
    epoch_period = period;
    uint64_t mixed_kept = kept_checked, mixed_stamped = stamped_reinj_checked;
    for (int round = 0; round < 3; ++round) {
      if (round == 0) {
        set_flow(100, 100, 100, 0, 0);
      } else {
        set_flow(pick(30, 100), pick(30, 100), pick(30, 100), pick(0, 40), pick(0, 40));
      }
      for (int i = 0; i < 120; ++i) {
        if (chance(40)) {
          mac.todo.push_back(tcp4_frame(pick(60, 600)));
        } else {
          bool kept = (i % 3) != 0 ? chance(70) : chance(30);
          rij.todo.push_back(kept_frame(chance(80) ? tcp4_frame(pick(60, 600)) : random_frame(false), kept,
                                        static_cast<int>(kept_rng())));
        }
      }
      drain(200000);
    }
    epoch_period = 0;
    if (kept_checked == mixed_kept || stamped_reinj_checked == mixed_stamped) {
      fail("mixed phase checked no kept or no stamped re-injected frame");
    }
    report_phase(phase.c_str(), from, 360);
  }

  // Line rate: 60-byte frames back to back at 64 bytes a cycle
  phase = "line rate burst";
  from = cycle;
  set_flow(100, 100, 100, 0, 0);
  epoch_walk = false;
  mac.stalled = 0;
  start_cycles.clear();
  for (int i = 0; i < 400; ++i) mac.todo.push_back(tcp4_frame(60));
  send_all(mac, 20000);
  drain(50000);
  if (mac.stalled != 0) fail("s_axis_tready low for " + std::to_string(mac.stalled) + " cycles in a 60-byte burst");
  double start_spacing = start_cycles.size() > 101
                             ? double(start_cycles[start_cycles.size() - 1] - start_cycles[100]) /
                                   double(start_cycles.size() - 101)
                             : 0.0;
  std::printf("  60-byte burst: tready low %llu cycles, START every %.3f cycles in steady state\n",
              (unsigned long long)mac.stalled, start_spacing);
  if (start_spacing > 2.0 + 1e-9 || start_spacing == 0.0) fail("START rate below one every 2 cycles");
  report_phase("line rate burst", from, 400);

  // Line rate with a 9,216-byte re-injected frame holding the mux
  const int mac_sizes[][2] = {{60, 60}, {1514, 1514}, {60, 1514}};
  for (const auto &size : mac_sizes) {
    phase = "line rate " + std::to_string(size[0]) + "-" + std::to_string(size[1]);
    from = cycle;
    mac.paced = true;
    mac.next_start = double(cycle);
    mac.stalled = 0;
    for (int i = 0; i < 6; ++i) rij.todo.push_back(tcp4_frame(kFrameBytesMax));
    for (int i = 0; i < 1200; ++i) mac.todo.push_back(tcp4_frame(pick(size[0], size[1])));
    send_all(mac, 200000);
    drain(100000);
    mac.paced = false;
    std::printf("  MAC %d-%d bytes at line rate with 9,216-byte re-injected frames: tready low %llu cycles\n",
                size[0], size[1], (unsigned long long)mac.stalled);
    if (mac.stalled != 0) fail("s_axis_tready low at line rate");
    report_phase(phase.c_str(), from, 1206);
  }

  // Lost frames one at a time, with rij_lost high between frames and while MAC frames
  // pass, so each frame's END, stamps and event pulses stand alone
  phase = "lost one by one";
  from = cycle;
  Source::lost_noise = true;
  enum { kWhole, kRunt, kCut, kLong };
  struct LostCase {
    bool reinj, lost, mac_error, kept;
    int shape;
    int length;
    bool stall;  // dn_ready low for a while, then rarely high
  };
  const LostCase lost_cases[] = {
      {true, true, false, false, kWhole, 60, false},    {true, false, false, false, kWhole, 60, false},
      {true, true, false, false, kWhole, 1514, false},  {true, true, false, true, kWhole, 300, false},
      {true, false, false, true, kWhole, 300, false},   {false, false, true, false, kWhole, 200, false},
      {false, false, false, false, kWhole, 200, false}, {false, false, true, false, kRunt, 40, false},
      {true, true, false, false, kRunt, 40, false},     {true, false, false, false, kRunt, 40, false},
      {true, true, false, false, kRunt, 1, false},      {true, true, false, false, kCut, 150, false},
      {true, false, false, false, kCut, 150, false},    {true, true, false, false, kLong, 9217, false},
      {true, false, false, false, kLong, 9217, false},  {true, true, false, false, kLong, 10000, false},
      {true, true, false, false, kWhole, 9216, false},  {true, true, false, false, kWhole, 64, false},
      {true, true, false, false, kWhole, 65, false},    {true, true, false, false, kWhole, 400, true},
      {true, true, false, true, kLong, 10000, true},    {true, true, false, false, kRunt, 30, true},
      {true, false, false, false, kWhole, 400, true},   {false, false, true, false, kWhole, 400, true},
  };
  uint64_t lost_before = fstat_checked[kFstatLost], lost_expected = 0;
  for (const LostCase &item : lost_cases) {
    epoch_value = (epoch_value + 1) & 0xFF;
    epoch_history.push_back({cycle, epoch_value});
    for (int i = 0; i < 4; ++i) step();

    Bytes bytes;
    switch (item.shape) {
      case kRunt:
        bytes = tcp4_frame(60)->bytes;
        bytes.resize(item.length);
        break;
      case kCut:
        bytes = tcp4_frame(item.length + 100)->bytes;
        bytes.resize(item.length);
        break;
      case kLong:
        bytes = tcp4_frame(kFrameBytesMax)->bytes;
        bytes.resize(item.length, 0x5A);
        break;
      default:
        bytes = tcp4_frame(item.length)->bytes;
        break;
    }
    FramePtr frame = kept_frame(make_frame(bytes, item.mac_error), item.kept, epoch_value + 3);
    frame->lost = item.lost;
    if (item.reinj && item.lost) lost_expected++;

    uint64_t stamps_before = stamps, events_before = 0;
    for (int i = 0; i < kEvtCount; ++i) events_before += evt_seen[i];
    set_flow(item.stall ? 30 : 100, item.stall ? 30 : 100, item.stall ? 0 : 100, 0, 0);
    (item.reinj ? rij : mac).todo.push_back(frame);
    if (item.stall) {
      for (int i = 0; i < 300; ++i) step();
      dn_percent = 10;
    }
    while (!quiet() && cycle < kCycleLimit) step();
    for (int i = 0; i < 20; ++i) step();

    std::string name = std::string(item.reinj ? (item.lost ? "lost re-injected" : "re-injected") : "MAC") +
                       " frame of " + std::to_string(bytes.size()) + " bytes";
    uint64_t stamps_expected = item.reinj && item.kept ? 0 : 1;
    if (stamps - stamps_before != stamps_expected) {
      fail(name + " raised " + std::to_string(stamps - stamps_before) + " stamps, expected " +
           std::to_string(stamps_expected));
    }
    uint64_t events = 0;
    for (int i = 0; i < kEvtCount; ++i) events += evt_seen[i];
    if (item.reinj && events != events_before) {
      fail(name + " pulsed " + std::to_string(events - events_before) + " PRS events, expected none");
    }
    drain(10000);
  }
  if (fstat_checked[kFstatLost] - lost_before != lost_expected) {
    fail("lost ENDs checked one by one " + std::to_string(fstat_checked[kFstatLost] - lost_before) + ", expected " +
         std::to_string(lost_expected));
  }
  report_phase("lost one by one", from, sizeof(lost_cases) / sizeof(lost_cases[0]));

  // Lost, kept and plain re-injected frames of every shape mixed with MAC frames that
  // carry errors, with backpressure on every port
  phase = "lost mixed";
  from = cycle;
  uint64_t mixed_lost = fstat_checked[kFstatLost];
  for (int round = 0; round < 4; ++round) {
    set_flow(pick(20, 100), pick(30, 100), pick(10, 50), pick(0, 40), pick(0, 40));
    for (int i = 0; i < 200; ++i) {
      FramePtr frame = random_frame(true);
      if (chance(50)) {
        mac.todo.push_back(frame);
      } else {
        // rij_* has no tuser, so only the length errors are kept
        frame->mac_error = false;
        frame->lost = chance(40);
        rij.todo.push_back(frame);
      }
    }
    drain(400000);
  }
  Source::lost_noise = false;
  if (fstat_checked[kFstatLost] == mixed_lost) fail("mixed phase checked no lost frame");
  report_phase("lost mixed", from, 800);

  std::printf("  START checked: OK %llu, NONFLOW %llu, PARSE_ERR %llu, HDR_LONG %llu\n",
              (unsigned long long)pstat_checked[0], (unsigned long long)pstat_checked[1],
              (unsigned long long)pstat_checked[2], (unsigned long long)pstat_checked[3]);
  std::printf("  END checked: GOOD %llu, MAC_ERR %llu, TRUNC %llu, OVERSIZE %llu, RUNT %llu, LOST %llu\n",
              (unsigned long long)fstat_checked[0], (unsigned long long)fstat_checked[1],
              (unsigned long long)fstat_checked[2], (unsigned long long)fstat_checked[3],
              (unsigned long long)fstat_checked[4], (unsigned long long)fstat_checked[5]);
  std::printf("  cover:");
  for (int i = 0; i < kCoverCount; ++i) {
    std::printf(" %s %llu%s", kCoverNames[i], (unsigned long long)cover[i], i + 1 < kCoverCount ? "," : "\n");
    if (cover[i] == 0) fail(std::string("cover point not reached: ") + kCoverNames[i]);
  }
  for (int i = 0; i < 4; ++i) {
    if (pstat_checked[i] == 0) fail("a parse status was never checked");
  }
  for (int i = 0; i < kFstatCount; ++i) {
    if (fstat_checked[i] == 0) fail("a frame status was never checked");
  }
  std::printf("  re-injected START epochs checked: kept %llu, stamped %llu\n", (unsigned long long)kept_checked,
              (unsigned long long)stamped_reinj_checked);
  std::printf("  least latency, first beat on s_axis to START: %llu cycles (one beat), %llu cycles (over 256 bytes)\n",
              (unsigned long long)latency_short, (unsigned long long)latency_long);
  top->final();
  top.reset();
  if (errors == 0) {
    std::printf("PASS test-prs (%llu cycles)\n", (unsigned long long)cycle);
    return 0;
  }
  std::printf("FAIL test-prs: %u errors\n", errors);
  return 1;
}
