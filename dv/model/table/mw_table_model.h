// Bucket directory, stash and context cache of the flow table, for misses served one at a time
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "../ref/mw_ref_crc.h"

namespace mw_table {

constexpr int kWays = 4;

struct Way {
  int flow = -1;  // the caller's flow number, -1 when free
  uint32_t fingerprint = 0;
  uint32_t set = 0;
  bool records_other = false;
  uint32_t other = 0;
};

struct Placement {
  enum class Kind { kBucket, kStash, kRelocated, kFull };
  Kind kind = Kind::kFull;
  uint32_t bucket = 0;
  int way = -1;
  int moved = -1;  // resident moved by a relocation
  uint32_t moved_to = 0;
  int moved_way = -1;
};

// Placement follows the specification of mw_flw: the bucket with fewer valid ways (A on a tie)
// in its first free way, then the stash, then one relocation. A resident can move when it
// records another bucket that is neither A nor B, that bucket has a free way, and the resident
// is not cached. Held segments and set lines also keep a resident in place, and the caller
// must send none to flows it wants to move.
class FlowTable {
 public:
  FlowTable(int buckets_log2, int stash_entries, uint32_t slots)
      : buckets_log2_(buckets_log2),
        stash_entries_(stash_entries),
        lines_(size_t(1) << buckets_log2),
        sets_(std::max<uint32_t>(1, slots / kWays)) {}

  const std::array<Way, kWays>& line(uint32_t bucket) const { return lines_[bucket]; }
  int buckets_log2() const { return buckets_log2_; }
  size_t stashed() const { return stash_.size(); }
  const std::vector<int>& stash() const { return stash_; }
  bool in_stash(int flow) const { return std::find(stash_.begin(), stash_.end(), flow) != stash_.end(); }

  int valid(uint32_t bucket) const {
    int count = 0;
    for (const Way& way : lines_[bucket]) count += way.flow >= 0;
    return count;
  }

  // the bucket and way of a flow in the directory, way -1 when it has none
  std::pair<uint32_t, int> where(int flow) const {
    auto it = hashes_.find(flow);
    if (it == hashes_.end()) return {0, -1};
    for (uint32_t bucket : {it->second.bucket_a, it->second.bucket_b})
      for (int w = 0; w < kWays; w++)
        if (lines_[bucket][size_t(w)].flow == flow) return {bucket, w};
    return {0, -1};
  }

  Placement insert(int flow, const mw_ref::FlowHashes& hashes, bool apply) {
    Placement place;
    uint32_t a = hashes.bucket_a, b = hashes.bucket_b;
    uint32_t chosen = valid(b) < valid(a) ? b : a;
    if (valid(chosen) < kWays) {
      place.kind = Placement::Kind::kBucket;
      place.bucket = chosen;
      place.way = first_free(chosen);
    } else if (int(stash_.size()) < stash_entries_) {
      place.kind = Placement::Kind::kStash;
    } else {
      std::vector<uint32_t> tried = {a};
      if (b != a) tried.push_back(b);
      for (uint32_t x : tried) {
        for (int w = 0; w < kWays && place.kind == Placement::Kind::kFull; w++) {
          const Way& resident = lines_[x][size_t(w)];
          if (!resident.records_other || resident.other == a || resident.other == b) continue;
          if (valid(resident.other) == kWays || cached(resident.flow)) continue;
          place.kind = Placement::Kind::kRelocated;
          place.bucket = x;
          place.way = w;
          place.moved = resident.flow;
          place.moved_to = resident.other;
          place.moved_way = first_free(resident.other);
        }
        if (place.kind != Placement::Kind::kFull) break;
      }
    }
    if (!apply || place.kind == Placement::Kind::kFull) return place;

    hashes_[flow] = hashes;
    if (place.kind == Placement::Kind::kStash) {
      stash_.push_back(flow);
      return place;
    }
    if (place.kind == Placement::Kind::kRelocated) {
      Way moved = lines_[place.bucket][size_t(place.way)];
      moved.other = place.bucket;
      lines_[place.moved_to][size_t(place.moved_way)] = moved;
    }
    lines_[place.bucket][size_t(place.way)] = way_of(flow, place.bucket);
    return place;
  }

  // a stash flow moved back into a cleared way of one of its buckets
  bool move_back(int flow, uint32_t bucket, int way) {
    auto it = std::find(stash_.begin(), stash_.end(), flow);
    if (it == stash_.end() || lines_[bucket][size_t(way)].flow >= 0) return false;
    const mw_ref::FlowHashes& h = hashes_[flow];
    if (h.bucket_a != bucket && h.bucket_b != bucket) return false;
    stash_.erase(it);
    lines_[bucket][size_t(way)] = way_of(flow, bucket);
    return true;
  }

  // an aging visit clears the flow from its way and from the cache
  void remove(int flow) {
    auto [bucket, way] = where(flow);
    if (way >= 0) lines_[bucket][size_t(way)] = Way();
    for (auto& [set, order] : cache_) order.erase(std::remove(order.begin(), order.end(), flow), order.end());
  }

  // a packet of the flow looked up with nothing else in flight: the cache keeps the four most
  // recently used flows of each set
  void touch(int flow, uint32_t set) {
    std::vector<int>& order = cache_[set % sets_];
    order.erase(std::remove(order.begin(), order.end(), flow), order.end());
    order.push_back(flow);
    if (order.size() > size_t(kWays)) order.erase(order.begin());
  }

  bool cached(int flow) const {
    for (const auto& [set, order] : cache_)
      if (std::find(order.begin(), order.end(), flow) != order.end()) return true;
    return false;
  }

 private:
  int first_free(uint32_t bucket) const {
    for (int w = 0; w < kWays; w++)
      if (lines_[bucket][size_t(w)].flow < 0) return w;
    return -1;
  }

  Way way_of(int flow, uint32_t bucket) const {
    const mw_ref::FlowHashes& h = hashes_.at(flow);
    Way way;
    way.flow = flow;
    way.fingerprint = h.fingerprint;
    way.set = h.set;
    way.records_other = h.bucket_a != h.bucket_b;
    way.other = h.bucket_a == bucket ? h.bucket_b : h.bucket_a;
    return way;
  }

  int buckets_log2_;
  int stash_entries_;
  std::vector<std::array<Way, kWays>> lines_;
  uint32_t sets_;
  std::vector<int> stash_;
  std::map<int, mw_ref::FlowHashes> hashes_;
  std::map<uint32_t, std::vector<int>> cache_;
};

}  // namespace mw_table
