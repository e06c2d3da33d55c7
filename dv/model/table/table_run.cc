// Flow table fill run: two candidate buckets of four ways and a 256-flow stash
#include <array>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../ref/mw_ref_crc.h"

namespace {

constexpr int kWays = 4;
constexpr int kStashEntries = 256;
constexpr int kHashBytes = mw_ref::kHashInputBits / 8;

// Byte-wise CRC, MSB first, no reflection. The reference is bit-serial and too slow for 4M
// keys, so every run compares its first keys with mw_ref::flow_hashes.
struct CrcTable {
  std::array<uint32_t, 256> entry{};
  explicit CrcTable(uint32_t poly) {
    for (uint32_t i = 0; i < 256; ++i) {
      uint32_t crc = i << 24;
      for (int b = 0; b < 8; ++b) crc = (crc & 0x80000000u) ? (crc << 1) ^ poly : crc << 1;
      entry[i] = crc;
    }
  }
  uint32_t run(const std::array<uint8_t, kHashBytes>& bytes) const {
    uint32_t crc = mw_ref::kCrcInit;
    for (uint8_t byte : bytes) crc = (crc << 8) ^ entry[(crc >> 24) ^ byte];
    return crc;
  }
};

const CrcTable crc32c_table(mw_ref::kPolyCrc32c);
const CrcTable crc32_table(mw_ref::kPolyCrc32);

// {7'b0, ipv6, proto, dport, sport, dst, src} as 38 bytes, most significant first
std::array<uint8_t, kHashBytes> hash_input(const mw_ref::FlowKey& key) {
  std::array<uint8_t, kHashBytes> bytes{};
  bytes[0] = key.ipv6 ? 1 : 0;
  bytes[1] = key.proto;
  bytes[2] = uint8_t(key.dport >> 8);
  bytes[3] = uint8_t(key.dport);
  bytes[4] = uint8_t(key.sport >> 8);
  bytes[5] = uint8_t(key.sport);
  for (int i = 0; i < 16; ++i) bytes[6 + i] = key.dst[i];
  for (int i = 0; i < 16; ++i) bytes[22 + i] = key.src[i];
  return bytes;
}

// splitmix64 finalizer, a bijection, so distinct counters give distinct keys
uint64_t mix(uint64_t x) {
  x ^= x >> 30;
  x *= 0xBF58476D1CE4E5B9ull;
  x ^= x >> 27;
  x *= 0x94D049BB133111EBull;
  x ^= x >> 31;
  return x;
}

// One IPv6 key in four, TCP or UDP. The mixed counter fills IPv4 source address and both
// ports, or the low 64 bits of the IPv6 source address.
mw_ref::FlowKey make_key(uint64_t counter, std::mt19937_64& rng) {
  mw_ref::FlowKey key;
  uint64_t unique = mix(counter);
  uint64_t random = rng();
  key.ipv6 = (random & 3) == 0;
  key.proto = ((random >> 2) % 5) == 0 ? 17 : 6;
  if (!key.ipv6) {
    key.src = mw_ref::ipv4_mapped(uint8_t(unique >> 56), uint8_t(unique >> 48), uint8_t(unique >> 40),
                                  uint8_t(unique >> 32));
    key.sport = uint16_t(unique >> 16);
    key.dport = uint16_t(unique);
    uint64_t dst = rng();
    key.dst = mw_ref::ipv4_mapped(uint8_t(dst >> 24), uint8_t(dst >> 16), uint8_t(dst >> 8), uint8_t(dst));
  } else {
    uint64_t high = rng();
    for (int i = 0; i < 8; ++i) key.src[i] = uint8_t(high >> (56 - 8 * i));
    for (int i = 0; i < 8; ++i) key.src[8 + i] = uint8_t(unique >> (56 - 8 * i));
    uint64_t dst_high = rng();
    uint64_t dst_low = rng();
    for (int i = 0; i < 8; ++i) key.dst[i] = uint8_t(dst_high >> (56 - 8 * i));
    for (int i = 0; i < 8; ++i) key.dst[8 + i] = uint8_t(dst_low >> (56 - 8 * i));
    uint64_t ports = rng();
    key.sport = uint16_t(ports);
    key.dport = uint16_t(ports >> 16);
  }
  return key;
}

struct Hashes {
  uint32_t hash1;
  uint32_t hash2;
};

struct Result {
  uint64_t flows = 0;
  uint64_t buckets = 0;
  uint64_t stash_used = 0;
  uint64_t table_full = 0;
  int max_fill = 0;
  std::array<uint64_t, kWays + 1> fill_count{};
  uint64_t max_offered = 0;
};

Result fill_table(const std::vector<Hashes>& hashes, int buckets_log2, bool two_choice) {
  Result result;
  result.flows = hashes.size();
  result.buckets = uint64_t(1) << buckets_log2;
  std::vector<uint8_t> fill(result.buckets, 0);
  std::vector<uint32_t> offered(result.buckets, 0);

  for (const Hashes& flow : hashes) {
    uint32_t a = mw_ref::bucket_a(flow.hash1, buckets_log2);
    uint32_t b = mw_ref::bucket_b(flow.hash2, buckets_log2);
    uint32_t chosen = (two_choice && fill[b] < fill[a]) ? b : a;
    ++offered[chosen];
    if (fill[chosen] < kWays)
      ++fill[chosen];
    else if (result.stash_used < kStashEntries)
      ++result.stash_used;
    else
      ++result.table_full;
  }

  for (uint64_t i = 0; i < result.buckets; ++i) {
    ++result.fill_count[fill[i]];
    if (fill[i] > result.max_fill) result.max_fill = fill[i];
    if (offered[i] > result.max_offered) result.max_offered = offered[i];
  }
  return result;
}

std::string with_commas(uint64_t value) {
  std::string digits = std::to_string(value);
  for (int i = int(digits.size()) - 3; i > 0; i -= 3) digits.insert(size_t(i), ",");
  return digits;
}

// Keys and hashes of one run; returns false when a checked hash differs from the reference
bool make_flows(uint64_t flows, uint64_t seed, uint64_t reference_checks, std::vector<Hashes>& hashes) {
  std::mt19937_64 rng(seed);
  hashes.clear();
  hashes.reserve(flows);
  bool ok = true;
  for (uint64_t i = 0; i < flows; ++i) {
    mw_ref::FlowKey key = make_key(seed * 0x9E3779B97F4A7C15ull + i, rng);
    std::array<uint8_t, kHashBytes> input = hash_input(key);
    Hashes flow{crc32c_table.run(input), crc32_table.run(input)};
    if (i < reference_checks) {
      mw_ref::FlowHashes expected = mw_ref::flow_hashes(key, 21);
      if (expected.hash1 != flow.hash1 || expected.hash2 != flow.hash2) {
        if (ok)
          std::printf("hash mismatch at flow %llu: hash1 %08x expected %08x, hash2 %08x expected %08x\n",
                      static_cast<unsigned long long>(i), flow.hash1, expected.hash1, flow.hash2, expected.hash2);
        ok = false;
      }
    }
    hashes.push_back(flow);
  }
  return ok;
}

void print_result(const char* name, const Result& result) {
  double load = double(result.flows) / double(result.buckets * kWays);
  std::printf("%-22s flows %9s  buckets %9s  load %.3f  stash used %3llu/%d  table full %7s  max fill %d"
              "  max offered %llu  buckets with 0-4 flows %llu %llu %llu %llu %llu\n",
              name, with_commas(result.flows).c_str(), with_commas(result.buckets).c_str(), load,
              static_cast<unsigned long long>(result.stash_used), kStashEntries,
              with_commas(result.table_full).c_str(), result.max_fill,
              static_cast<unsigned long long>(result.max_offered),
              static_cast<unsigned long long>(result.fill_count[0]),
              static_cast<unsigned long long>(result.fill_count[1]),
              static_cast<unsigned long long>(result.fill_count[2]),
              static_cast<unsigned long long>(result.fill_count[3]),
              static_cast<unsigned long long>(result.fill_count[4]));
}

// Fill to the given count, then each new flow first removes the oldest one, as aging would
// with equal lifetimes. With move-back, a way freed in a bucket takes the oldest stash flow
// that has the bucket as a candidate. A new flow goes to the emptier of its buckets (A on a
// tie), then to a free stash entry, and with both buckets and the stash full, with
// relocation, one resident of line A, then of line B, in way order, moves to the first free
// way of its other bucket and the new flow takes its way. A resident whose other bucket is one
// of the new flow's is passed over. mw_flw also keeps a resident that is cached, holds
// segments or set lines, has a write-back outstanding, or whose other bucket another handler
// holds, which this run does not model, so its table-full count is a lower bound.
struct ChurnResult {
  uint64_t replaced = 0;
  uint64_t stash_inserts = 0;
  uint64_t stash_used = 0;
  uint64_t max_stash = 0;
  uint64_t moved_back = 0;
  uint64_t relocated = 0;
  uint64_t table_full = 0;
};

ChurnResult churn_table(const std::vector<Hashes>& hashes, uint64_t live, int buckets_log2, bool move_back,
                        bool relocate) {
  constexpr int64_t kInStash = -1;
  constexpr int64_t kRejected = -2;
  constexpr int64_t kEmpty = -1;
  const uint64_t buckets = uint64_t(1) << buckets_log2;
  std::vector<uint8_t> fill(buckets, 0);
  std::vector<int64_t> ways(buckets * kWays, kEmpty);  // flow in each way
  std::vector<int64_t> where(hashes.size(), kRejected);  // way index, or stash or rejected
  std::vector<uint64_t> stash;  // flows in the stash, oldest first
  ChurnResult result;

  auto bucket_a = [&](uint64_t flow) { return mw_ref::bucket_a(hashes[flow].hash1, buckets_log2); };
  auto bucket_b = [&](uint64_t flow) { return mw_ref::bucket_b(hashes[flow].hash2, buckets_log2); };
  auto enter = [&](uint64_t way, uint64_t flow) {
    ++fill[way / kWays];
    ways[way] = int64_t(flow);
    where[flow] = int64_t(way);
  };
  auto leave = [&](uint64_t way) {
    --fill[way / kWays];
    ways[way] = kEmpty;
  };
  auto first_free = [&](uint32_t bucket) -> int64_t {
    for (int w = 0; w < kWays; ++w)
      if (ways[uint64_t(bucket) * kWays + uint64_t(w)] == kEmpty) return int64_t(bucket) * kWays + w;
    return -1;
  };
  auto try_relocate = [&](uint64_t flow, uint32_t a, uint32_t b) {
    for (uint32_t bucket : {a, b}) {
      for (int w = 0; w < kWays; ++w) {
        uint64_t way = uint64_t(bucket) * kWays + uint64_t(w);
        uint64_t resident = uint64_t(ways[way]);
        uint32_t ra = bucket_a(resident), rb = bucket_b(resident);
        uint32_t other = ra == bucket ? rb : ra;
        if (other == a || other == b) continue;
        int64_t target = first_free(other);
        if (target < 0) continue;
        leave(way);
        enter(uint64_t(target), resident);
        enter(way, flow);
        ++result.relocated;
        return true;
      }
      if (a == b) break;
    }
    return false;
  };

  for (uint64_t i = 0; i < hashes.size(); ++i) {
    if (i == live) {
      std::printf("churn: filled %s flows, stash used %zu, table full %llu\n", with_commas(live).c_str(),
                  stash.size(), static_cast<unsigned long long>(result.table_full));
      result.stash_inserts = 0;
      result.table_full = 0;
      result.relocated = 0;
    }

    // oldest flow leaves, and its way may take a stash flow back
    if (i >= live) {
      uint64_t old = i - live;
      if (where[old] == kInStash) {
        for (size_t e = 0; e < stash.size(); ++e)
          if (stash[e] == old) {
            stash.erase(stash.begin() + long(e));
            break;
          }
      } else if (where[old] >= 0) {
        uint64_t freed = uint64_t(where[old]);
        uint32_t bucket = uint32_t(freed / kWays);
        leave(freed);
        if (move_back) {
          for (size_t e = 0; e < stash.size(); ++e) {
            uint64_t flow = stash[e];
            if (bucket_a(flow) == bucket || bucket_b(flow) == bucket) {
              enter(freed, flow);
              stash.erase(stash.begin() + long(e));
              ++result.moved_back;
              break;
            }
          }
        }
      }
    }

    uint32_t a = bucket_a(i);
    uint32_t b = bucket_b(i);
    uint32_t chosen = fill[b] < fill[a] ? b : a;
    if (fill[chosen] < kWays) {
      enter(uint64_t(first_free(chosen)), i);
    } else if (stash.size() < kStashEntries) {
      stash.push_back(i);
      ++result.stash_inserts;
      where[i] = kInStash;
      if (stash.size() > result.max_stash) result.max_stash = stash.size();
    } else if (!relocate || !try_relocate(i, a, b)) {
      ++result.table_full;
    }
  }

  std::array<uint64_t, kWays + 1> fill_count{};
  for (uint8_t count : fill) ++fill_count[count];
  result.replaced = hashes.size() > live ? hashes.size() - live : 0;
  result.stash_used = stash.size();
  std::printf("churn%s%s: %s replacements, stash inserts %llu, moved back %llu, relocated %llu, stash used %llu "
              "(max %llu), table full %s (%.3f%%), buckets with 0-4 flows %llu %llu %llu %llu %llu\n",
              move_back ? " with move-back" : "", relocate ? " and relocation" : "",
              with_commas(result.replaced).c_str(), static_cast<unsigned long long>(result.stash_inserts),
              static_cast<unsigned long long>(result.moved_back), static_cast<unsigned long long>(result.relocated),
              static_cast<unsigned long long>(result.stash_used), static_cast<unsigned long long>(result.max_stash),
              with_commas(result.table_full).c_str(),
              result.replaced ? 100.0 * double(result.table_full) / double(result.replaced) : 0.0,
              static_cast<unsigned long long>(fill_count[0]), static_cast<unsigned long long>(fill_count[1]),
              static_cast<unsigned long long>(fill_count[2]), static_cast<unsigned long long>(fill_count[3]),
              static_cast<unsigned long long>(fill_count[4]));
  return result;
}

}  // namespace

// table_run [--seed N] [--churn FLOWS [--compare] [--no-relocate]]
int main(int argc, char** argv) {
  uint64_t base_seed = 0;
  uint64_t churn_flows = 0;
  bool compare = false;
  bool relocate = true;
  for (int i = 1; i < argc; ++i) {
    std::string option = argv[i];
    if (option == "--seed" && i + 1 < argc)
      base_seed = std::stoull(argv[++i]);
    else if (option == "--churn" && i + 1 < argc)
      churn_flows = std::stoull(argv[++i]);
    else if (option == "--compare")
      compare = true;
    else if (option == "--no-relocate")
      relocate = false;
  }
  auto start = std::chrono::steady_clock::now();
  bool ok = true;
  std::vector<Hashes> hashes;

  // replacement run at 4M with move-back, which must see no table-full event
  if (churn_flows > 0) {
    uint64_t live = uint64_t(1) << 22;
    bool hashes_ok = make_flows(live + churn_flows, base_seed * 16 + 4, 32768, hashes);
    if (compare) {
      churn_table(hashes, live, 21, false, false);
      if (relocate) churn_table(hashes, live, 21, true, false);
    }
    ChurnResult result = churn_table(hashes, live, 21, true, relocate);
    std::printf("RESULT churn_table_full_4M %llu flows\n", static_cast<unsigned long long>(result.table_full));
    std::printf("RESULT churn_relocated_4M %llu flows\n", static_cast<unsigned long long>(result.relocated));
    std::printf("run time %.1f s\n", std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count());
    bool pass = hashes_ok && result.table_full == 0;
    std::printf("%s test-churn\n", pass ? "PASS" : "FAIL");
    return pass ? 0 : 1;
  }

  // two choices at the three sizes
  struct Run {
    const char* name;
    uint64_t flows;
    int buckets_log2;
    uint64_t seed;
  };
  const Run runs[] = {
      {"two-choice 4M n=21", uint64_t(1) << 22, 21, 1},
      {"two-choice 1M n=19", uint64_t(1) << 20, 19, 2},
      {"two-choice 1K n=9", uint64_t(1) << 10, 9, 3},
  };
  uint64_t full_4m = 0;
  Result one_choice;
  for (const Run& run : runs) {
    if (!make_flows(run.flows, base_seed * 16 + run.seed, 32768, hashes)) ok = false;
    Result result = fill_table(hashes, run.buckets_log2, true);
    print_result(run.name, result);
    if (result.table_full != 0) ok = false;
    if (run.flows == (uint64_t(1) << 22)) {
      full_4m = result.table_full;
      one_choice = fill_table(hashes, run.buckets_log2, false);
    }
  }

  // one choice on the same 4M keys, for comparison
  print_result("one-choice 4M n=21", one_choice);
  std::printf("one-choice flows without a way %.2f%%\n",
              100.0 * double(one_choice.table_full + one_choice.stash_used) / double(one_choice.flows));

  std::printf("RESULT dr3_table_full_4M %llu flows\n", static_cast<unsigned long long>(full_4m));
  std::printf("run time %.1f s\n", std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count());
  std::printf("%s test-dr3\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
