// Reference H3 hashing, Bloom images and anchor hit vectors
#pragma once

#include <array>
#include <bitset>
#include <cctype>
#include <cstdint>
#include <fstream>
#include <map>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "mw_ref_search.h"

namespace mw_ref {

constexpr int kAnchorClasses = 3;
constexpr int kBloomHashes = 3;
constexpr int kBloomPartBits = 65536;
constexpr int kBeatBytes = 32;
constexpr int kTailBytes = 15;
constexpr int kWindowMax = 16;
constexpr std::array<int, kAnchorClasses> kWindowBytes = {4, 8, 16};

// Q[c][k][j][b]: class, hash, byte of the window (0 is the first byte), bit of that byte
struct H3Table {
  uint16_t q[kAnchorClasses][kBloomHashes][kWindowMax][8] = {};
};

// Index of one window: XOR of Q over the set bits of the folded bytes
inline uint16_t h3_index(const H3Table& table, int c, int k, const uint8_t* window) {
  uint16_t index = 0;
  for (int j = 0; j < kWindowBytes[c]; ++j) {
    uint8_t byte = fold_byte(window[j]);
    for (int b = 0; b < 8; ++b)
      if ((byte >> b) & 1) index ^= table.q[c][k][j][b];
  }
  return index;
}

struct BloomImage {
  std::vector<bool> part[kAnchorClasses][kBloomHashes];
  BloomImage() {
    for (auto& row : part)
      for (auto& partition : row) partition.assign(kBloomPartBits, false);
  }
};

// Anchor bytes: the first 4, 8 or 16 bytes of the string, by class
inline void add_anchor(BloomImage& image, const H3Table& table, int c, const std::vector<uint8_t>& string) {
  if (int(string.size()) < kWindowBytes[c]) throw std::invalid_argument("anchor shorter than its class");
  for (int k = 0; k < kBloomHashes; ++k) image.part[c][k][h3_index(table, c, k, string.data())] = true;
}

struct Anchor {
  int anchor_class = 0;
  std::vector<uint8_t> bytes;
};

inline BloomImage build_bloom(const H3Table& table, const std::vector<Anchor>& anchors) {
  BloomImage image;
  for (const Anchor& anchor : anchors) add_anchor(image, table, anchor.anchor_class, anchor.bytes);
  return image;
}

inline bool bloom_lookup(const BloomImage& image, const H3Table& table, int c, const uint8_t* window) {
  for (int k = 0; k < kBloomHashes; ++k)
    if (!image.part[c][k][h3_index(table, c, k, window)]) return false;
  return true;
}

// Hits of one beat (1 to 32 bytes); bit 32 * c + p for the class-c window ending at beat byte p.
// A window that would reach before the first byte of history is never a hit.
inline std::bitset<3 * kBeatBytes> hit_vector(const BloomImage& image, const H3Table& table,
                                                const std::vector<uint8_t>& history,
                                                const std::vector<uint8_t>& beat) {
  std::vector<uint8_t> bytes = history;
  bytes.insert(bytes.end(), beat.begin(), beat.end());
  std::bitset<3 * kBeatBytes> hits;
  for (int p = 0; p < int(beat.size()) && p < kBeatBytes; ++p) {
    int last = int(history.size()) + p;
    for (int c = 0; c < kAnchorClasses; ++c) {
      int first = last - kWindowBytes[c] + 1;
      if (first >= 0 && bloom_lookup(image, table, c, &bytes[first])) hits.set(kBeatBytes * c + p);
    }
  }
  return hits;
}

// Table word for ANC_BLOOM {class, hash, word}: data bit i is partition bit 512 * word + i,
// returned as 16 words of 32 bits, word 0 holding data[31:0]
inline std::array<uint32_t, 16> bloom_table_word(const BloomImage& image, int c, int k, int word) {
  std::array<uint32_t, 16> data{};
  for (int i = 0; i < 512; ++i)
    if (image.part[c][k][512 * word + i]) data[i / 32] |= 1u << (i % 32);
  return data;
}

// Localparams of an include file, read at run time so the testbench shares the generated
// constants and not the generator. Values are kept as bit vectors, element 0 the LSB.
struct VhValue {
  std::vector<bool> bits;
  int width = 0;
  bool sized = false;

  uint64_t to_u64() const {
    uint64_t value = 0;
    for (int i = 0; i < 64 && i < int(bits.size()); ++i)
      if (bits[i]) value |= uint64_t(1) << i;
    return value;
  }
  static VhValue from_u64(uint64_t value, int width = 64, bool sized = false) {
    VhValue result;
    result.width = width;
    result.sized = sized;
    result.bits.assign(width, false);
    for (int i = 0; i < width && i < 64; ++i) result.bits[i] = ((value >> i) & 1) != 0;
    return result;
  }
  void resize(int new_width) {
    bits.resize(new_width, false);
    width = new_width;
  }
};

using VhParams = std::map<std::string, VhValue>;

namespace vh_detail {

inline std::string strip_comments(const std::string& text) {
  std::string out;
  for (size_t i = 0; i < text.size();) {
    if (text.compare(i, 2, "//") == 0) {
      while (i < text.size() && text[i] != '\n') ++i;
    } else if (text.compare(i, 2, "/*") == 0) {
      size_t close = text.find("*/", i + 2);
      i = close == std::string::npos ? text.size() : close + 2;
      out.push_back(' ');
    } else {
      out.push_back(text[i++]);
    }
  }
  return out;
}

class ExpressionParser {
 public:
  ExpressionParser(const std::string& text, const VhParams& params) : text_(text), params_(params) {}

  VhValue parse() {
    VhValue value = sum();
    skip_space();
    if (at_ < text_.size()) fail("unexpected text");
    return value;
  }

 private:
  [[noreturn]] void fail(const std::string& what) const {
    throw std::runtime_error("localparam expression: " + what + " in '" + text_ + "'");
  }

  void skip_space() {
    while (at_ < text_.size() && std::isspace(static_cast<unsigned char>(text_[at_]))) ++at_;
  }

  bool take(char c) {
    skip_space();
    if (at_ < text_.size() && text_[at_] == c) {
      ++at_;
      return true;
    }
    return false;
  }

  VhValue sum() {
    VhValue value = product();
    for (;;) {
      if (take('+'))
        value = VhValue::from_u64(value.to_u64() + product().to_u64());
      else if (take('-'))
        value = VhValue::from_u64(value.to_u64() - product().to_u64());
      else
        return value;
    }
  }

  VhValue product() {
    VhValue value = primary();
    for (;;) {
      if (take('*')) {
        value = VhValue::from_u64(value.to_u64() * primary().to_u64());
      } else if (take('/')) {
        uint64_t divisor = primary().to_u64();
        if (divisor == 0) fail("division by zero");
        value = VhValue::from_u64(value.to_u64() / divisor);
      } else {
        return value;
      }
    }
  }

  // Concatenation {a, b} (a is the high part) or replication {n{a}}
  VhValue concatenation() {
    std::vector<VhValue> parts;
    do {
      VhValue part = sum();
      if (take('{')) {
        VhValue inner = concatenation();
        for (uint64_t n = 0; n < part.to_u64(); ++n) parts.push_back(inner);
        continue;
      }
      if (!part.sized) fail("unsized value in a concatenation");
      parts.push_back(part);
    } while (take(','));
    if (!take('}')) fail("missing }");
    VhValue value;
    value.sized = true;
    for (auto part = parts.rbegin(); part != parts.rend(); ++part)
      value.bits.insert(value.bits.end(), part->bits.begin(), part->bits.end());
    value.width = int(value.bits.size());
    return value;
  }

  VhValue primary() {
    skip_space();
    if (take('(')) {
      VhValue value = sum();
      if (!take(')')) fail("missing )");
      return value;
    }
    if (take('{')) return concatenation();
    if (at_ < text_.size() && (std::isalpha(static_cast<unsigned char>(text_[at_])) || text_[at_] == '_')) {
      size_t start = at_;
      while (at_ < text_.size() && (std::isalnum(static_cast<unsigned char>(text_[at_])) || text_[at_] == '_')) ++at_;
      auto found = params_.find(text_.substr(start, at_ - start));
      if (found == params_.end()) fail("unknown name " + text_.substr(start, at_ - start));
      return found->second;
    }
    return literal();
  }

  // 16'hABCD, 'hFF, 8'b1010_0101, 12'd99, 99
  VhValue literal() {
    skip_space();
    size_t start = at_;
    while (at_ < text_.size() && (std::isdigit(static_cast<unsigned char>(text_[at_])) || text_[at_] == '_')) ++at_;
    std::string size_text = text_.substr(start, at_ - start);
    skip_space();
    if (at_ >= text_.size() || text_[at_] != '\'') {
      if (size_text.empty()) fail("expected a number");
      return VhValue::from_u64(std::stoull(remove_underscores(size_text)));
    }
    ++at_;
    if (at_ < text_.size() && (text_[at_] == 's' || text_[at_] == 'S')) ++at_;
    if (at_ >= text_.size()) fail("missing base");
    char base = char(std::tolower(static_cast<unsigned char>(text_[at_++])));
    skip_space();
    start = at_;
    while (at_ < text_.size() && (std::isxdigit(static_cast<unsigned char>(text_[at_])) || text_[at_] == '_')) ++at_;
    std::string digits = remove_underscores(text_.substr(start, at_ - start));
    if (digits.empty()) fail("missing digits");
    VhValue value;
    if (base == 'd') {
      value = VhValue::from_u64(std::stoull(digits));
    } else {
      int digit_bits = base == 'h' ? 4 : base == 'o' ? 3 : base == 'b' ? 1 : 0;
      if (digit_bits == 0) fail("unknown base");
      for (auto digit = digits.rbegin(); digit != digits.rend(); ++digit) {
        int number = std::isdigit(static_cast<unsigned char>(*digit))
                         ? *digit - '0'
                         : std::tolower(static_cast<unsigned char>(*digit)) - 'a' + 10;
        if (number >= (1 << digit_bits)) fail("digit out of range");
        for (int b = 0; b < digit_bits; ++b) value.bits.push_back(((number >> b) & 1) != 0);
      }
      value.width = int(value.bits.size());
    }
    if (!size_text.empty()) {
      value.resize(std::stoi(remove_underscores(size_text)));
      value.sized = true;
    }
    return value;
  }

  static std::string remove_underscores(const std::string& text) {
    std::string out;
    for (char c : text)
      if (c != '_') out.push_back(c);
    return out;
  }

  const std::string& text_;
  const VhParams& params_;
  size_t at_ = 0;
};

inline VhValue evaluate(const std::string& text, const VhParams& params) {
  return ExpressionParser(text, params).parse();
}

// Splits at commas outside braces and brackets
inline std::vector<std::string> split_top(const std::string& text) {
  std::vector<std::string> parts(1);
  int depth = 0;
  for (char c : text) {
    if (c == '{' || c == '[' || c == '(') ++depth;
    if (c == '}' || c == ']' || c == ')') --depth;
    if (c == ',' && depth == 0)
      parts.emplace_back();
    else
      parts.back().push_back(c);
  }
  return parts;
}

inline std::string trim(const std::string& text) {
  size_t first = text.find_first_not_of(" \t\r\n");
  if (first == std::string::npos) return "";
  size_t last = text.find_last_not_of(" \t\r\n");
  return text.substr(first, last - first + 1);
}

}  // namespace vh_detail

// Every localparam of the file, in order; a declared range or integer type sets the width
inline VhParams read_vh_localparams(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open " + path);
  std::stringstream buffer;
  buffer << file.rdbuf();
  std::string text = vh_detail::strip_comments(buffer.str());
  VhParams params;
  size_t at = 0;
  while ((at = text.find("localparam", at)) != std::string::npos) {
    bool word_start = at == 0 || !(std::isalnum(static_cast<unsigned char>(text[at - 1])) || text[at - 1] == '_');
    size_t end = text.find(';', at);
    if (end == std::string::npos) throw std::runtime_error("localparam without ; in " + path);
    std::string statement = vh_detail::trim(text.substr(at + 10, end - at - 10));
    at = end + 1;
    if (!word_start) continue;

    // type and range
    int width = -1;
    for (;;) {
      if (statement.compare(0, 7, "integer") == 0 && !std::isalnum(static_cast<unsigned char>(statement[7]))) {
        width = 32;
        statement = vh_detail::trim(statement.substr(7));
      } else if (statement.compare(0, 6, "signed") == 0 && !std::isalnum(static_cast<unsigned char>(statement[6]))) {
        statement = vh_detail::trim(statement.substr(6));
      } else if (!statement.empty() && statement[0] == '[') {
        size_t close = statement.find(']');
        size_t colon = statement.find(':');
        if (close == std::string::npos || colon == std::string::npos || colon > close)
          throw std::runtime_error("bad range in " + path);
        int64_t msb = int64_t(vh_detail::evaluate(statement.substr(1, colon - 1), params).to_u64());
        int64_t lsb = int64_t(vh_detail::evaluate(statement.substr(colon + 1, close - colon - 1), params).to_u64());
        width = int((msb > lsb ? msb - lsb : lsb - msb) + 1);
        statement = vh_detail::trim(statement.substr(close + 1));
      } else {
        break;
      }
    }

    for (const std::string& part : vh_detail::split_top(statement)) {
      size_t equals = part.find('=');
      if (equals == std::string::npos) throw std::runtime_error("localparam without value in " + path);
      std::string name = vh_detail::trim(part.substr(0, equals));
      VhValue value = vh_detail::evaluate(part.substr(equals + 1), params);
      if (width > 0) {
        value.resize(width);
        value.sized = true;
      }
      params[name] = value;
    }
  }
  return params;
}

// The H3 constants from the localparams. Accepted layouts, tried in this order:
//   one vector <name> with Q[c][k][j][b] at bits [16 * (((c * 3 + k) * 16 + j) * 8 + b) +: 16]
//   one vector per class and hash named <name>_C<c>_K<k>, Q at bits [16 * (j * 8 + b) +: 16]
//   one constant per entry named <name>_C<c>_K<k>_J<j>_B<b>
// Entries for bytes beyond a class's window may be left out.
inline H3Table h3_from_params(const VhParams& params, const std::string& name = "ANC_H3_Q") {
  H3Table table;
  auto entry = [](const VhValue& value, int lsb) {
    uint16_t q = 0;
    for (int i = 0; i < 16; ++i)
      if (lsb + i < int(value.bits.size()) && value.bits[lsb + i]) q |= uint16_t(1u << i);
    return q;
  };
  auto whole = params.find(name);
  if (whole != params.end()) {
    for (int c = 0; c < kAnchorClasses; ++c)
      for (int k = 0; k < kBloomHashes; ++k)
        for (int j = 0; j < kWindowBytes[c]; ++j)
          for (int b = 0; b < 8; ++b)
            table.q[c][k][j][b] = entry(whole->second, 16 * (((c * 3 + k) * 16 + j) * 8 + b));
    return table;
  }
  for (int c = 0; c < kAnchorClasses; ++c) {
    for (int k = 0; k < kBloomHashes; ++k) {
      std::string row_name = name + "_C" + std::to_string(c) + "_K" + std::to_string(k);
      auto row = params.find(row_name);
      for (int j = 0; j < kWindowBytes[c]; ++j) {
        for (int b = 0; b < 8; ++b) {
          if (row != params.end()) {
            table.q[c][k][j][b] = entry(row->second, 16 * (j * 8 + b));
            continue;
          }
          std::string entry_name = row_name + "_J" + std::to_string(j) + "_B" + std::to_string(b);
          auto single = params.find(entry_name);
          if (single == params.end()) throw std::runtime_error("H3 constant " + entry_name + " not found");
          table.q[c][k][j][b] = uint16_t(single->second.to_u64());
        }
      }
    }
  }
  return table;
}

inline H3Table read_h3_table(const std::string& path, const std::string& name = "ANC_H3_Q") {
  return h3_from_params(read_vh_localparams(path), name);
}

}  // namespace mw_ref
