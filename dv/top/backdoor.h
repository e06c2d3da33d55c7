// Table loads on mw_csr's table write bus, and reads of the RAM models to compare loads
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "bench.h"
#include "compile/mw_compile.h"

namespace tb {

// Cycles from one table write to the next. mw_csr never pulses tbl_valid closer than this,
// because each TBL_COMMAND waits for the previous B response.
constexpr int kTableWriteSpacing = 3;

// Puts every entry on the table bus as a TBL_COMMAND would, with the bus held between pulses
void load_tables(Bench& bench, const std::vector<mwc::TableWrite>& writes, int bank);

// AXI4-Lite writes that Bench::program spends on the same entries
uint64_t axil_writes_for(const std::vector<mwc::TableWrite>& writes);

struct RamContents {
  std::string name;
  int width = 0;
  int depth = 0;
  std::vector<uint32_t> words;  // row r at words[r * row_words()]
  int row_words() const { return (width + 31) / 32; }
};

// RAM wrappers that registered since the last call, that is those of the model built last
void claim_rams();
size_t ram_count();
std::vector<RamContents> read_rams();
// one of them by its hierarchical name, false when no claimed RAM has it
bool read_ram(const std::string& name, RamContents& ram);

// the table-load check: stream set loaded through AXI4-Lite and on the bus, every RAM word compared
int table_load_test(uint64_t seed, const std::string& rules_path, const std::string& h3_path, uint64_t watchdog,
                    double seconds);

}  // namespace tb
