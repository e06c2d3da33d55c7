// Rule-set compiler: header classifier, Bloom, verifier and rule tables

#include "mw_compile.h"

#include <algorithm>
#include <map>
#include <set>
#include <sstream>

#include "../../common/bits.h"
#include "../../model/ref/mw_ref_crc.h"

namespace mwc {

namespace {

using u128 = unsigned __int128;

constexpr int kListRules = 16;
constexpr int kRuleContents = 8;
constexpr int kChildren = 8;
constexpr int kFragment = 32;
constexpr uint32_t kNodePool = 49152;
constexpr uint32_t kListPool = 32768;
constexpr uint32_t kModBlocks = 4096;
constexpr uint32_t kGroupLines = 8192;
constexpr int kWays = 4;
constexpr size_t kCompanions = 15;
constexpr int64_t kModFieldMax = 65535;
constexpr int kBounds = 512;
constexpr int kIntervals = 513;

uint8_t fold(uint8_t byte) { return (byte >= 'A' && byte <= 'Z') ? uint8_t(byte + 32) : byte; }

u128 address_value(const mw::Address& address) {
  u128 value = 0;
  for (uint8_t byte : address) value = (value << 8) | byte;
  return value;
}

void put_wide(std::array<uint32_t, 16>& data, int lsb, u128 value, int width) {
  mw_bits::put(data, lsb, std::min(width, 64), uint64_t(value));
  if (width > 64) mw_bits::put(data, lsb + 64, width - 64, uint64_t(value >> 64));
}

struct Node {
  uint32_t address = 0;
  std::vector<uint8_t> bytes;
  int kind = 0;
  uint32_t parent = 0;
  bool root = false;
  bool case_sensitive = false;
  bool select = false;  // no bytes, picks its child by the byte at its position
  bool end = false;
  uint32_t content = 0;
  int wide_bits = -1;  // children in 2^wide_bits select nodes from wide_base on
  uint32_t wide_base = 0;
  std::vector<std::pair<uint8_t, uint32_t>> children;
};

struct Entry {
  std::vector<uint8_t> anchor;  // folded
  std::vector<uint32_t> contents;
};

// Prefix tree of the strings behind one index entry. A node compares folded bytes unless
// every string through it is case-sensitive, and it stores the raw bytes of a
// case-sensitive string through it, because a case-sensitive node checks the raw match of
// its whole path. A case-sensitive string ending on a case-insensitive node goes into a
// select node behind it (its case twin). More than 8 children go into select nodes.
//
// Two case-sensitive strings whose raw bytes differ only in case part at that byte through
// a wide node of k = 6, whose select takes the raw byte, so the two cases of a letter land
// in different select nodes. A case-insensitive string through it is placed under both.
// When they part at the first byte the root is a select node of its own.
class TreeBuilder {
 public:
  explicit TreeBuilder(const mw::RuleSet& rules) : rules_(rules) {}

  bool build(const std::vector<uint32_t>& ids, uint32_t first_address, std::vector<Node>& nodes, std::string& why) {
    next_ = first_address;
    nodes_.clear();
    bool ok = grow(ids, 0, 0, true, why);
    nodes = nodes_;
    return ok;
  }

 private:
  const mw::Content& content(uint32_t id) const { return rules_.contents.at(id); }
  size_t length(uint32_t id) const { return content(id).bytes.size(); }

  bool take(uint32_t count, uint32_t& address, std::string& why) {
    address = next_;
    next_ += count;
    if (next_ > kNodePool) {
      why = "pattern memory full";
      return false;
    }
    return true;
  }

  // case-sensitive strings with one folded byte in two cases at one position
  bool case_differs(const std::vector<uint32_t>& ids, size_t at) const {
    std::map<uint8_t, uint8_t> raw;
    for (uint32_t id : ids) {
      if (content(id).nocase) continue;
      uint8_t b = content(id).bytes[at];
      auto [it, added] = raw.emplace(fold(b), b);
      if (!added && it->second != b) return true;
    }
    return false;
  }

  bool grow(const std::vector<uint32_t>& ids, size_t depth, uint32_t parent, bool root, std::string& why) {
    if (root && case_differs(ids, depth)) return select_root(ids, depth, why);
    size_t end = depth + kFragment;
    for (uint32_t id : ids) end = std::min(end, length(id));
    for (size_t at = depth; at < end; at++) {
      bool agree = true;
      for (uint32_t id : ids) agree = agree && fold(content(id).bytes[at]) == fold(content(ids[0]).bytes[at]);
      if (!agree || (at > depth && case_differs(ids, at))) {
        end = at;
        break;
      }
    }

    Node node;
    if (!take(1, node.address, why)) return false;
    node.root = root;
    node.parent = parent;
    node.case_sensitive = true;
    for (uint32_t id : ids) node.case_sensitive = node.case_sensitive && !content(id).nocase;
    for (size_t at = depth; at < end; at++) {
      int raw = -1;
      for (uint32_t id : ids) {
        if (content(id).nocase) continue;
        uint8_t b = content(id).bytes[at];
        if (raw >= 0 && raw != b) {
          why = "case-sensitive strings differ only in case at one tree position";
          return false;
        }
        raw = b;
      }
      node.bytes.push_back(raw >= 0 ? uint8_t(raw) : fold(content(ids[0]).bytes[at]));
    }

    // strings ending here, one of each case flag
    int ends[2] = {-1, -1};
    std::vector<uint32_t> rest;
    for (uint32_t id : ids) {
      if (length(id) != end) {
        rest.push_back(id);
        continue;
      }
      int flag = content(id).nocase ? 0 : 1;
      if (ends[flag] >= 0) {
        why = "contents " + std::to_string(ends[flag]) + " and " + std::to_string(id) + " end at one node";
        return false;
      }
      ends[flag] = int(id);
    }
    int own = node.case_sensitive ? 1 : 0;
    if (ends[own] >= 0) {
      node.end = true;
      node.content = uint32_t(ends[own]);
    }
    bool twin = !node.case_sensitive && ends[1] >= 0;
    size_t slot = nodes_.size();
    nodes_.push_back(node);
    uint32_t holder = node.address;
    size_t holder_slot = slot;
    if (twin) {
      Node tw;
      if (!take(1, tw.address, why)) return false;
      tw.select = true;
      tw.case_sensitive = true;
      tw.parent = node.address;
      tw.end = true;
      tw.content = uint32_t(ends[1]);
      nodes_[slot].wide_bits = 0;
      nodes_[slot].wide_base = tw.address;
      holder = tw.address;
      holder_slot = nodes_.size();
      nodes_.push_back(tw);
    }
    if (!children(rest, end, holder, holder_slot, why)) return false;
    Node& self = nodes_[slot];
    bool inner = !self.children.empty() || self.wide_bits >= 0;
    self.kind = root ? (inner ? 1 : 0) : (inner ? 2 : 3);
    if (twin) {
      Node& tw = nodes_[holder_slot];
      tw.kind = (tw.children.empty() && tw.wide_bits < 0) ? 3 : 2;
    }
    return true;
  }

  // a root without bytes, parting the strings at their first byte
  bool select_root(const std::vector<uint32_t>& ids, size_t depth, std::string& why) {
    Node node;
    if (!take(1, node.address, why)) return false;
    node.root = true;
    node.select = true;
    node.kind = 1;
    size_t slot = nodes_.size();
    nodes_.push_back(node);
    return children(ids, depth, node.address, slot, why);
  }

  // Case split: 64 select nodes by the raw byte's low 6 bits. A case-sensitive string goes
  // under its own byte, a case-insensitive one under both cases of a letter.
  bool case_split(const std::vector<uint32_t>& ids, size_t depth, uint32_t address, size_t slot, std::string& why) {
    constexpr int kCaseBits = 6;
    return select_row(kCaseBits, depth, address, slot, why, [&](uint32_t j) {
      std::vector<uint32_t> part;
      for (uint32_t id : ids) {
        uint8_t b = content(id).bytes[depth];
        uint8_t low = fold(b);
        bool upper = low >= 'a' && low <= 'z';
        bool in = content(id).nocase ? ((low & 0x3F) == j || (upper && ((low ^ 0x20) & 0x3F) == j)) : (b & 0x3F) == j;
        if (in) part.push_back(id);
      }
      return part;
    });
  }

  // 2^bits select nodes behind the node in slot, select node j taking the strings pick(j)
  template <typename Pick>
  bool select_row(int bits, size_t depth, uint32_t address, size_t slot, std::string& why, Pick pick) {
    uint32_t base = 0;
    if (!take(1u << bits, base, why)) return false;
    nodes_[slot].wide_bits = bits;
    nodes_[slot].wide_base = base;
    for (uint32_t j = 0; j < (1u << bits); j++) {
      Node sel;
      sel.address = base + j;
      sel.select = true;
      sel.kind = 2;
      sel.parent = address;
      size_t sel_slot = nodes_.size();
      nodes_.push_back(sel);
      if (!children(pick(j), depth, sel.address, sel_slot, why)) return false;
    }
    return true;
  }

  // children of the node in slot, listed in it or spread over select nodes by low bits
  bool children(const std::vector<uint32_t>& ids, size_t depth, uint32_t address, size_t slot, std::string& why) {
    if (case_differs(ids, depth)) return case_split(ids, depth, address, slot, why);
    std::map<uint8_t, std::vector<uint32_t>> groups;
    for (uint32_t id : ids) groups[fold(content(id).bytes[depth])].push_back(id);
    if (groups.size() <= size_t(kChildren)) {
      for (auto& [key, members] : groups) {
        uint32_t child = next_;
        if (!grow(members, depth, address, false, why)) return false;
        nodes_[slot].children.push_back({key, child});
      }
      return true;
    }
    int bits = 1;
    for (;; bits++) {
      std::map<int, int> per;
      bool ok = true;
      for (auto& group : groups) ok = ok && ++per[group.first & ((1 << bits) - 1)] <= kChildren;
      if (ok) break;
    }
    return select_row(bits, depth, address, slot, why, [&](uint32_t j) {
      std::vector<uint32_t> part;
      for (auto& [key, members] : groups)
        if ((key & ((1u << bits) - 1)) == j) part.insert(part.end(), members.begin(), members.end());
      return part;
    });
  }

  const mw::RuleSet& rules_;
  uint32_t next_ = 0;
  std::vector<Node> nodes_;
};

TableWrite node_write(const Node& node) {
  TableWrite w;
  w.table = kVerNode;
  w.address = node.address;
  for (size_t k = 0; k < node.bytes.size(); k++) w.data[k / 4] |= uint32_t(node.bytes[k]) << (8 * (k % 4));
  set_bits(w.data, 256, 6, node.bytes.size());
  set_bits(w.data, 262, 2, uint64_t(node.kind));
  set_bits(w.data, 264, 8, node.root ? 0 : (node.parent & 0xFF));
  set_bits(w.data, 272, 1, node.case_sensitive ? 1 : 0);
  set_bits(w.data, 273, 1, node.end ? 1 : 0);
  set_bits(w.data, 274, 14, node.end ? node.content : 0);
  if (node.wide_bits >= 0) {
    set_bits(w.data, 500, 1, 1);
    set_bits(w.data, 501, 3, uint64_t(node.wide_bits));
    set_bits(w.data, 300, 16, node.wide_base);
  } else {
    set_bits(w.data, 288, 4, node.children.size());
    for (size_t i = 0; i < node.children.size(); i++)
      set_bits(w.data, 292 + 24 * int(i), 24, uint64_t(node.children[i].first) | (uint64_t(node.children[i].second) << 8));
  }
  set_bits(w.data, 499, 1, node.select ? 1 : 0);
  return w;
}

std::vector<uint8_t> folded_anchor(const mw::Content& content, int anchor_class) {
  std::vector<uint8_t> anchor;
  for (int i = 0; i < anchor_class; i++) anchor.push_back(fold(content.bytes[size_t(i)]));
  return anchor;
}

// header classifier: elementary intervals per partition and field
struct Range {
  u128 low = 0;
  u128 high = 0;
};

Range field_range(const mw::HeaderRule& h, int field) {
  auto prefix = [](const mw::Address& address, int length) {
    u128 value = address_value(address);
    u128 mask = length == 0 ? u128(0) : (~u128(0)) << (128 - length);
    if (length >= 128) mask = ~u128(0);
    return Range{value & mask, (value & mask) | ~mask};
  };
  switch (field) {
    case 0: return prefix(h.src, h.src_len);
    case 1: return prefix(h.dst, h.dst_len);
    case 2: return Range{h.sport_low, h.sport_high};
    default: return Range{h.dport_low, h.dport_high};
  }
}

bool stride_accepts(const mw::HeaderRule& h, int stride, int nibble) {
  if (stride < 2) {
    if (h.proto < 0) return true;
    return ((h.proto >> (4 * stride)) & 0xF) == nibble;
  }
  int shift = 4 * (stride - 2);
  int mask = (h.flags_mask >> shift) & 0xF;
  int value = (h.flags >> shift) & 0xF;
  return ((nibble ^ value) & mask) == 0;
}

// Which occurrences the matched set keeps for a content, from the rules that use the set
// (two or more contents, or modifiers). A position pulls late when a later occurrence serves
// every check an earlier one does, and early in the opposite case.
enum Keep : uint8_t { kKeepFirst = 0, kKeepEvery = 1, kKeepLast = 2, kKeepNone = 3 };
constexpr int64_t kLimitMax = (int64_t(1) << 17) - 1;

struct KeepFields {
  bool used = false;
  bool late = false;
  bool early = false;
  bool header_valid = true;
  int64_t header = -1;
  bool limit_valid = true;
  int64_t limit = -1;
};

std::vector<KeepFields> keep_fields(const mw::RuleSet& rules) {
  std::vector<KeepFields> keep(16384);
  for (const auto& [id, r] : rules.rules) {
    bool modified = false;
    for (const mw::ContentRef& ref : r.contents) modified = modified || ref.positional();
    if (r.contents.size() < 2 && !modified) continue;
    for (size_t i = 0; i < r.contents.size(); i++) {
      const mw::ContentRef& ref = r.contents[i];
      KeepFields& k = keep[ref.content];
      k.used = true;
      if (k.header >= 0 && k.header != int64_t(r.header)) k.header_valid = false;
      k.header = r.header;

      // Own bounds, then the next content's relative bounds on this one
      const mw::ContentRef* next = i + 1 < r.contents.size() ? &r.contents[i + 1] : nullptr;
      k.late = k.late || ref.offset != mw::kUnset || ref.distance != mw::kUnset ||
               (next && next->within != mw::kUnset);
      k.early = k.early || ref.depth != mw::kUnset || ref.within != mw::kUnset ||
                (next && next->distance != mw::kUnset);

      // Last end offset this position accepts, when it has one
      int64_t bound = -1;
      bool bounded = false;
      if (ref.depth != mw::kUnset) {
        bound = (ref.offset != mw::kUnset ? ref.offset : 0) + ref.depth - 1;
        bounded = true;
      }
      if (i == 0 && ref.within != mw::kUnset) {
        bound = bounded ? std::min(bound, ref.within - 1) : ref.within - 1;
        bounded = true;
      }
      if (!bounded) k.limit_valid = false;
      k.limit = std::max(k.limit, std::max<int64_t>(bound, 0));
    }
  }
  return keep;
}

void put_keep(TableWrite& content, const KeepFields& k) {
  Keep mode = !k.used ? kKeepNone : !k.late ? kKeepFirst : !k.early ? kKeepLast : kKeepEvery;
  set_bits(content.data, 22, 2, mode);
  if (!k.used) return;
  if (k.header_valid) {
    set_bits(content.data, 24, 1, 1);
    set_bits(content.data, 25, 12, uint64_t(k.header));
  }
  if (k.limit_valid && k.limit <= kLimitMax) {
    set_bits(content.data, 37, 1, 1);
    set_bits(content.data, 38, 17, uint64_t(k.limit));
  }
}

}  // namespace

void set_bits(std::array<uint32_t, 16>& data, int lsb, int width, uint64_t value) {
  mw_bits::put(data, lsb, width, value);
}

int class_index(int anchor_class) { return anchor_class == 4 ? 0 : anchor_class == 8 ? 1 : 2; }

Image compile(const mw::RuleSet& input, const mw_ref::H3Table& h3, const Options& options) {
  Image image;
  mw::RuleSet rules = input;

  // limits of the table formats
  for (auto it = rules.contents.begin(); it != rules.contents.end();) {
    const mw::Content& c = it->second;
    std::string why;
    if (c.id >= 16384) why = "content ID beyond 16,383";
    else if (c.bytes.size() < 4) why = "qualifier strings are not compiled";
    else if (c.bytes.size() > 1024) why = "longer than 1,024 bytes";
    else if (c.bytes.size() < size_t(c.anchor_class)) why = "shorter than its anchor";
    if (!why.empty()) {
      image.refused.push_back("content " + std::to_string(c.id) + ": " + why);
      it = rules.contents.erase(it);
    } else {
      ++it;
    }
  }

  // index entries: anchors keyed by class and CRC index, longer strings moved on a clash
  std::map<std::pair<int, uint32_t>, Entry> entries;
  std::map<std::pair<int, uint32_t>, uint32_t> checks;
  auto try_place = [&](const mw::Content& c, int anchor_class) {
    std::vector<uint8_t> anchor = folded_anchor(c, anchor_class);
    uint32_t crc = mw_ref::crc32c_bytes(anchor);
    auto key = std::make_pair(class_index(anchor_class), crc & 0x7FFF);
    auto found = entries.find(key);
    if (found == entries.end()) {
      Entry entry;
      entry.anchor = anchor;
      entry.contents.push_back(c.id);
      std::vector<Node> nodes;
      std::string why;
      TreeBuilder builder(rules);
      if (!builder.build(entry.contents, 1, nodes, why)) return false;
      entries[key] = entry;
      return true;
    }
    Entry& entry = found->second;
    if (entry.anchor != anchor) return false;
    std::vector<uint32_t> trial = entry.contents;
    trial.push_back(c.id);
    std::vector<Node> nodes;
    std::string why;
    TreeBuilder builder(rules);
    if (!builder.build(trial, 1, nodes, why)) return false;
    entry.contents = trial;
    return true;
  };
  if (options.verifier) {
    for (auto it = rules.contents.begin(); it != rules.contents.end();) {
      mw::Content& c = it->second;
      bool placed = try_place(c, c.anchor_class);
      if (!placed && c.bytes.size() >= 16) {
        for (int other : {16, 8, 4}) {
          if (other == c.anchor_class) continue;
          if (try_place(c, other)) {
            c.anchor_class = other;
            placed = true;
            break;
          }
        }
      }
      if (!placed) {
        image.refused.push_back("content " + std::to_string(c.id) + ": no index entry or tree position");
        it = rules.contents.erase(it);
      } else {
        ++it;
      }
    }
  }

  // index and pattern memories
  if (options.verifier) {
    uint32_t next_node = 1;
    for (const auto& [key, entry] : entries) {
      std::vector<uint32_t> ids;
      for (uint32_t id : entry.contents)
        if (rules.contents.count(id)) ids.push_back(id);
      if (ids.empty()) continue;
      std::vector<Node> nodes;
      std::string why;
      TreeBuilder builder(rules);
      if (!builder.build(ids, next_node, nodes, why)) {
        for (uint32_t id : ids) {
          image.refused.push_back("content " + std::to_string(id) + ": " + why);
          rules.contents.erase(id);
        }
        continue;
      }
      uint32_t crc = mw_ref::crc32c_bytes(entry.anchor);
      TableWrite index;
      index.table = kVerIndex;
      index.address = uint32_t(key.first) << 15 | (crc & 0x7FFF);
      set_bits(index.data, 0, 1, 1);
      set_bits(index.data, 1, 16, (crc >> 15) & 0xFFFF);
      set_bits(index.data, 17, 16, nodes.front().address);
      image.writes.push_back(index);
      for (const Node& node : nodes) image.writes.push_back(node_write(node));
      next_node += uint32_t(nodes.size());
      image.nodes += nodes.size();
    }
  }

  // rules: contents present, at most 8, modifiers that fit their 16-bit fields
  std::map<uint32_t, std::vector<uint32_t>> lists;
  for (auto it = rules.rules.begin(); it != rules.rules.end();) {
    const mw::Rule& r = it->second;
    std::string why;
    if (r.id >= 32768) why = "rule ID beyond 32,767";
    else if (r.header >= 4096) why = "header ID beyond 4,095";
    else if (r.contents.size() > size_t(kRuleContents)) why = "more than 8 contents";
    for (const mw::ContentRef& ref : r.contents) {
      if (why.empty() && !rules.contents.count(ref.content)) why = "content " + std::to_string(ref.content) + " refused";
      for (int64_t value : {ref.offset, ref.depth, ref.distance, ref.within})
        if (why.empty() && value != mw::kUnset && (value < 0 || value > kModFieldMax))
          why = "modifier beyond 16 bits";
    }
    if (why.empty()) {
      std::set<uint32_t> named;
      for (const mw::ContentRef& ref : r.contents) named.insert(ref.content);
      for (uint32_t cid : named) lists[cid].push_back(r.id);
    }
    if (!why.empty()) {
      image.refused.push_back("rule " + std::to_string(r.id) + ": " + why);
      it = rules.rules.erase(it);
    } else {
      ++it;
    }
  }

  // Bloom partitions, every word
  if (options.bloom) {
    mw_ref::BloomImage bloom;
    for (const auto& [id, c] : rules.contents) mw_ref::add_anchor(bloom, h3, class_index(c.anchor_class), c.bytes);
    for (int c = 0; c < 3; c++)
      for (int k = 0; k < 3; k++)
        for (int word = 0; word < 128; word++) {
          TableWrite w;
          w.table = kAncBloom;
          w.address = uint32_t(c << 9 | k << 7 | word);
          w.data = mw_ref::bloom_table_word(bloom, c, k, word);
          image.writes.push_back(w);
        }
  }

  // content lists and rules
  if (options.rule_tables) {
    std::vector<KeepFields> keep = keep_fields(rules);

    // Shared contents: group lines per (content, header ID) of up to 16 rules and 15
    // companions, and the shared index. A content whose pairs do not fit the index buckets
    // keeps its plain list.
    uint32_t next_list = 0;
    uint32_t next_line = 0;
    std::set<uint32_t> shared;
    std::map<uint32_t, std::vector<std::pair<uint32_t, uint32_t>>> buckets;  // key, first line
    if (options.shared_from > 0) {
      for (const auto& [cid, list] : lists) {
        if (list.size() < options.shared_from) continue;
        std::map<uint32_t, std::vector<uint32_t>> by_header;
        for (uint32_t id : list) by_header[rules.rules.at(id).header].push_back(id);
        bool fits = true;
        for (const auto& [header, members] : by_header) {
          uint32_t bucket = (cid + 3 * header) % options.shared_buckets;
          fits = fits && buckets[bucket].size() + 1 <= size_t(kWays);
        }
        if (!fits) continue;

        // Pack each header rule's members into lines, then keep the plain list if the pools
        // cannot take them
        std::vector<std::pair<uint32_t, std::vector<std::pair<std::vector<uint32_t>, std::set<uint32_t>>>>> packed;
        size_t needed = 0;
        for (const auto& [header, members] : by_header) {
          std::vector<std::pair<std::vector<uint32_t>, std::set<uint32_t>>> lines(1);
          for (uint32_t id : members) {
            std::set<uint32_t> others;
            for (const mw::ContentRef& ref : rules.rules.at(id).contents)
              if (ref.content != cid) others.insert(ref.content);
            std::set<uint32_t> merged = lines.back().second;
            merged.insert(others.begin(), others.end());
            if (lines.back().first.size() == size_t(kListRules) || merged.size() > kCompanions) {
              lines.emplace_back();
              merged = others;
            }
            lines.back().first.push_back(id);
            lines.back().second = merged;
          }
          needed += lines.size();
          packed.push_back({header, lines});
        }
        if (next_line + needed > kGroupLines || next_list + needed > kListPool) continue;
        shared.insert(cid);
        image.shared.push_back(cid);

        for (const auto& [header, lines] : packed) {
          uint32_t first = next_line;
          buckets[(cid + 3 * header) % options.shared_buckets].push_back({cid | header << 14, first});
          for (size_t l = 0; l < lines.size(); l++) {
            const std::vector<uint32_t>& members = lines[l].first;
            std::vector<uint32_t> dict(lines[l].second.begin(), lines[l].second.end());
            TableWrite entry;
            entry.table = kRulList;
            entry.address = next_list;
            for (size_t i = 0; i < members.size(); i++) set_bits(entry.data, 15 * int(i), 15, members[i]);
            image.writes.push_back(entry);
            TableWrite line;
            line.table = kRulGroup;
            line.address = next_line;
            set_bits(line.data, 0, 16, next_list);
            set_bits(line.data, 16, 5, members.size());
            set_bits(line.data, 21, 4, dict.size());
            if (l + 1 < lines.size()) {
              set_bits(line.data, 25, 1, 1);
              set_bits(line.data, 26, 13, next_line + 1);
            }
            for (size_t j = 0; j < dict.size(); j++) set_bits(line.data, 39 + 14 * int(j), 14, dict[j]);
            for (size_t i = 0; i < members.size(); i++)
              for (const mw::ContentRef& ref : rules.rules.at(members[i]).contents)
                for (size_t j = 0; j < dict.size(); j++)
                  if (ref.content == dict[j]) set_bits(line.data, 249 + 15 * int(i) + int(j), 1, 1);
            image.writes.push_back(line);
            next_list++;
            next_line++;
          }
        }
      }
      for (uint32_t bucket = 0; bucket < options.shared_buckets; bucket++) {
        TableWrite index;
        index.table = kRulShared;
        index.address = bucket;
        const auto& ways = buckets[bucket];
        for (size_t k = 0; k < ways.size(); k++) {
          set_bits(index.data, 40 * int(k), 1, 1);
          set_bits(index.data, 40 * int(k) + 1, 14, ways[k].first & 0x3FFF);
          set_bits(index.data, 40 * int(k) + 15, 12, ways[k].first >> 14);
          set_bits(index.data, 40 * int(k) + 27, 13, ways[k].second);
        }
        image.writes.push_back(index);
      }
    }
    image.group_lines = next_line;

    // Lists in chained entries of 16, each naming the address and length of the next
    for (const auto& [cid, c] : rules.contents) {
      const std::vector<uint32_t>& list = lists[cid];
      TableWrite content;
      content.table = kRulContent;
      content.address = cid;
      if (shared.count(cid)) {
        set_bits(content.data, 21, 1, 1);
        put_keep(content, keep[cid]);
        image.writes.push_back(content);
        continue;
      }
      uint32_t list_address = next_list;
      size_t entries = (list.size() + kListRules - 1) / kListRules;
      if (next_list + entries > kListPool) throw std::runtime_error("rule list pool full");
      for (size_t e = 0; e < entries; e++) {
        TableWrite entry;
        entry.table = kRulList;
        entry.address = uint32_t(list_address + e);
        size_t first = e * kListRules;
        size_t count = std::min(list.size() - first, size_t(kListRules));
        for (size_t i = 0; i < count; i++) set_bits(entry.data, 15 * int(i), 15, list[first + i]);
        if (e + 1 < entries) {
          set_bits(entry.data, 240, 1, 1);
          set_bits(entry.data, 241, 16, list_address + e + 1);
          set_bits(entry.data, 257, 5, std::min(list.size() - first - kListRules, size_t(kListRules)));
        }
        image.writes.push_back(entry);
      }
      next_list += uint32_t(entries);
      set_bits(content.data, 0, 16, entries ? list_address : 0);
      set_bits(content.data, 16, 5, std::min(list.size(), size_t(kListRules)));
      put_keep(content, keep[cid]);
      image.writes.push_back(content);
    }
    image.lists = next_list;

    // Rules, and a block of eight modifier entries for a rule with modifiers
    uint32_t next_block = 0;
    for (const auto& [id, r] : rules.rules) {
      if (r.contents.empty()) continue;
      TableWrite rule;
      rule.table = kRulRule;
      rule.address = id;
      set_bits(rule.data, 0, 4, r.action);
      set_bits(rule.data, 4, 12, r.header);
      set_bits(rule.data, 16, 4, r.contents.size());
      for (size_t i = 0; i < r.contents.size(); i++) set_bits(rule.data, 20 + 14 * int(i), 14, r.contents[i].content);
      bool modified = false;
      for (const mw::ContentRef& ref : r.contents) modified = modified || ref.positional();
      if (modified) {
        if (next_block >= kModBlocks) throw std::runtime_error("modifier pool full");
        set_bits(rule.data, 132, 1, 1);
        set_bits(rule.data, 133, 16, next_block);
        for (size_t i = 0; i < 8; i++) {
          TableWrite mod;
          mod.table = kRulMod;
          mod.address = uint32_t(next_block * 8 + i);
          if (i < r.contents.size()) {
            const mw::ContentRef& ref = r.contents[i];
            const int64_t fields[4] = {ref.offset, ref.depth, ref.distance, ref.within};
            for (int f = 0; f < 4; f++) {
              if (fields[f] == mw::kUnset) continue;
              set_bits(mod.data, 16 * f, 16, uint64_t(fields[f]));
              set_bits(mod.data, 64 + f, 1, 1);
            }
            set_bits(mod.data, 68, 11, rules.contents.at(ref.content).bytes.size());
          }
          image.writes.push_back(mod);
        }
        next_block++;
      }
      image.writes.push_back(rule);
    }
  }

  // header classifier
  if (options.header_tables) {
    std::map<uint32_t, uint8_t> header_actions;
    for (const auto& [id, r] : rules.rules)
      if (r.contents.empty()) header_actions[r.header] |= r.action;
    std::vector<std::vector<const mw::HeaderRule*>> partitions(16);
    for (const auto& [id, h] : rules.headers) {
      if (id >= 4096) {
        image.refused.push_back("header " + std::to_string(id) + ": ID beyond 4,095");
        continue;
      }
      partitions[id / 256].push_back(&h);
    }
    for (int p = 0; p < 16; p++) {
      const auto& members = partitions[p];
      // strides reject every packet in a partition without rules
      for (int stride = 0; stride < 4; stride++)
        for (int nibble = 0; nibble < 16; nibble++) {
          TableWrite w;
          w.table = kHclStride;
          w.address = uint32_t(p << 6 | stride << 4 | nibble);
          for (const mw::HeaderRule* h : members)
            if (stride_accepts(*h, stride, nibble)) set_bits(w.data, int(h->id % 256), 1, 1);
          image.writes.push_back(w);
        }
      if (members.empty()) continue;
      for (int field = 0; field < 4; field++) {
        u128 top = field < 2 ? ~u128(0) : u128(0xFFFF);
        std::set<u128> cuts;
        for (const mw::HeaderRule* h : members) {
          Range r = field_range(*h, field);
          if (r.low > 0) cuts.insert(r.low);
          if (r.high < top) cuts.insert(r.high + 1);
        }
        if (cuts.size() > size_t(kBounds)) {
          image.refused.push_back("header partition " + std::to_string(p) + ": more than 512 boundaries");
          cuts.clear();
        }
        std::vector<u128> bounds(cuts.begin(), cuts.end());
        size_t real = bounds.size();
        for (int i = 0; i < kBounds; i++) {
          TableWrite w;
          w.table = kHclBound;
          w.address = uint32_t(p << 11 | field << 9 | i);
          put_wide(w.data, 0, size_t(i) < real ? bounds[size_t(i)] : ~u128(0), 128);
          image.writes.push_back(w);
        }
        // intervals past the last boundary repeat the last vector, so the padding is harmless
        for (int i = 0; i < kIntervals; i++) {
          size_t at = std::min(size_t(i), real);
          u128 start = at == 0 ? u128(0) : bounds[at - 1];
          TableWrite w;
          w.table = kHclVector;
          w.address = uint32_t(p << 12 | field << 10 | i);
          for (const mw::HeaderRule* h : members) {
            Range r = field_range(*h, field);
            if (r.low <= start && start <= r.high) set_bits(w.data, int(h->id % 256), 1, 1);
          }
          image.writes.push_back(w);
        }
      }
    }
    for (const auto& [id, h] : rules.headers) {
      if (id >= 4096) continue;
      TableWrite w;
      w.table = kHclGroup;
      w.address = id;
      set_bits(w.data, 0, 4, uint64_t(h.group));
      image.writes.push_back(w);
    }
    for (int action = 0; action < 4; action++)
      for (int word = 0; word < 8; word++) {
        TableWrite w;
        w.table = kHclAction;
        w.address = uint32_t(action << 3 | word);
        for (const auto& [hid, bits] : header_actions) {
          if (hid / 512 != uint32_t(word)) continue;
          bool on = (bits >> action) & 1;
          if (on) set_bits(w.data, int(hid % 512), 1, 1);
        }
        image.writes.push_back(w);
      }
  }
  image.rules = rules;
  for (size_t& count : image.anchors) count = 0;
  for (const auto& [id, c] : rules.contents) image.anchors[class_index(c.anchor_class)]++;
  return image;
}

}  // namespace mwc
