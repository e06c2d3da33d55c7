// Rule-set compiler: semantic rules to the table images software writes
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "../../model/mw_model.h"
#include "../../model/ref/mw_ref_bloom.h"

namespace mwc {

// table identifiers, as TBL_* in mw_tbl.vh
enum Table : uint8_t {
  kHclBound = 0x01,
  kHclVector = 0x02,
  kHclStride = 0x03,
  kHclAction = 0x04,
  kHclGroup = 0x05,
  kAncBloom = 0x10,
  kVerIndex = 0x18,
  kVerNode = 0x19,
  kVerQual = 0x1A,
  kRulContent = 0x20,
  kRulList = 0x21,
  kRulRule = 0x22,
  kRulMod = 0x23,
  kRulShared = 0x24,
  kRulGroup = 0x25,
};

// one entry write, data word i holding bits 32i+31 to 32i
struct TableWrite {
  uint8_t table = 0;
  uint32_t address = 0;
  std::array<uint32_t, 16> data{};
};

struct Options {
  bool bloom = true;          // every ANC_BLOOM word, so random RAM contents are overwritten
  bool header_tables = true;  // HCL tables of every group
  bool verifier = true;
  bool rule_tables = true;
  size_t shared_from = 0;  // a content named by at least this many rules is shared, 0 shares none
};

struct Image {
  std::vector<TableWrite> writes;
  mw::RuleSet rules;               // what was compiled, without the refused parts
  std::vector<std::string> refused;  // one line per refused content or rule
  size_t nodes = 0;
  size_t lists = 0;
  size_t group_lines = 0;
  std::vector<uint32_t> shared;  // contents compiled as shared
  size_t anchors[3] = {0, 0, 0};
};

Image compile(const mw::RuleSet& rules, const mw_ref::H3Table& h3, const Options& options = Options());

// bits of a wide entry
void set_bits(std::array<uint32_t, 16>& data, int lsb, int width, uint64_t value);
int class_index(int anchor_class);

}  // namespace mwc
