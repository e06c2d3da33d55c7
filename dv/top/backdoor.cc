// Table loads on mw_csr's table write bus, and reads of the RAM models to compare loads
#include "backdoor.h"

#include <chrono>
#include <cstdio>
#include <map>

#include "../model/mw_model.h"
#include "Vmw_top__Dpi.h"
#include "Vmw_top___024root.h"
#include "svdpi.h"

namespace {

struct Registration {
  svScope scope = nullptr;
  std::string name;
  int width = 0;
  int depth = 0;
};

std::vector<Registration> registered;
std::vector<Registration> claimed;

}  // namespace

// every mw_ram_1rw and mw_ram_1r1w array calls this once, from its initial block
extern "C" void mw_ram_register(int width, int depth) {
  svScope scope = svGetScope();
  registered.push_back(Registration{scope, svGetNameFromScope(scope), width, depth});
}

namespace tb {

void load_tables(Bench& bench, const std::vector<mwc::TableWrite>& writes, int bank) {
  // Assertions are off for the load, because mw_csr's checker ties every tbl_valid pulse to
  // an AXI4-Lite B response and a pulse from the harness has none.
  VerilatedContext* context = bench.top()->contextp();
  bool asserting = context->assertOn();
  context->assertOn(false);
  Vmw_top___024root* root = bench.top()->rootp;
  root->mw_top__DOT__csr_tbl_valid__VforceEn = 1;
  root->mw_top__DOT__csr_tbl_id__VforceEn = 0x3F;
  root->mw_top__DOT__csr_tbl_bank__VforceEn = 1;
  root->mw_top__DOT__csr_tbl_addr__VforceEn = 0xFFFFFF;
  for (int i = 0; i < 16; i++) root->mw_top__DOT__csr_tbl_data__VforceEn[i] = 0xFFFFFFFFu;
  root->mw_top__DOT__csr_tbl_valid__VforceVal = 0;

  for (const mwc::TableWrite& w : writes) {
    root->mw_top__DOT__csr_tbl_id__VforceVal = w.table;
    root->mw_top__DOT__csr_tbl_bank__VforceVal = uint8_t(bank & 1);
    root->mw_top__DOT__csr_tbl_addr__VforceVal = w.address & 0xFFFFFF;
    for (int i = 0; i < 16; i++) root->mw_top__DOT__csr_tbl_data__VforceVal[i] = w.data[size_t(i)];
    root->mw_top__DOT__csr_tbl_valid__VforceVal = 1;
    bench.step();
    root->mw_top__DOT__csr_tbl_valid__VforceVal = 0;
    bench.run(kTableWriteSpacing - 1);
  }

  // the bus goes back to mw_csr's registers only after the last entry has been taken
  root->mw_top__DOT__csr_tbl_valid__VforceEn = 0;
  root->mw_top__DOT__csr_tbl_id__VforceEn = 0;
  root->mw_top__DOT__csr_tbl_bank__VforceEn = 0;
  root->mw_top__DOT__csr_tbl_addr__VforceEn = 0;
  for (int i = 0; i < 16; i++) root->mw_top__DOT__csr_tbl_data__VforceEn[i] = 0;
  bench.run(kTableWriteSpacing);
  context->assertOn(asserting);
}

uint64_t axil_writes_for(const std::vector<mwc::TableWrite>& writes) {
  uint64_t count = 0;
  bool first = true;
  uint32_t table = 0;
  std::array<uint32_t, 16> data{};
  for (const mwc::TableWrite& w : writes) {
    if (first || w.table != table) count++;
    for (int i = 0; i < 16; i++)
      if (first || w.data[size_t(i)] != data[size_t(i)]) count++;
    count += 2;
    first = false;
    table = w.table;
    data = w.data;
  }
  return count;
}

void claim_rams() {
  claimed = registered;
  registered.clear();
}

size_t ram_count() { return claimed.size(); }

namespace {

RamContents peek_ram(const Registration& r) {
  RamContents ram;
  ram.name = r.name;
  ram.width = r.width;
  ram.depth = r.depth;
  int row = ram.row_words();
  ram.words.resize(size_t(row) * size_t(r.depth));
  svSetScope(r.scope);
  for (int address = 0; address < r.depth; address++)
    for (int word = 0; word < row; word++)
      ram.words[size_t(address) * size_t(row) + size_t(word)] = uint32_t(mw_ram_peek(address, word));
  return ram;
}

}  // namespace

std::vector<RamContents> read_rams() {
  std::vector<RamContents> rams;
  for (const Registration& r : claimed) rams.push_back(peek_ram(r));
  return rams;
}

bool read_ram(const std::string& name, RamContents& ram) {
  for (const Registration& r : claimed)
    if (r.name == name) {
      ram = peek_ram(r);
      return true;
    }
  return false;
}

namespace {

// rows of one RAM that differ between two reads of it
std::vector<int> differing_rows(const RamContents& a, const RamContents& b) {
  std::vector<int> rows;
  int row = a.row_words();
  for (int address = 0; address < a.depth; address++)
    for (int word = 0; word < row; word++)
      if (a.words[size_t(address) * size_t(row) + size_t(word)] != b.words[size_t(address) * size_t(row) + size_t(word)]) {
        rows.push_back(address);
        break;
      }
  return rows;
}

struct Load {
  std::vector<RamContents> before;
  std::vector<RamContents> after;
  uint64_t cycles = 0;
  double seconds = 0;
};

// One model from reset to loaded tables, through AXI4-Lite or on the bus
bool load_once(uint64_t seed, uint64_t watchdog, double seconds, const mwc::Image& image, bool bus, Load& load,
               Failures& failures) {
  claim_rams();
  Bench bench(seed, watchdog, seconds);
  claim_rams();
  const char* how = bus ? "table bus" : "AXI4-Lite";
  if (ram_count() == 0) {
    failures.add(std::string(how) + ": no RAM wrapper registered, so there is nothing to compare");
    return false;
  }
  try {
    bench.reset(16);
    bench.run(4);
    DramLayout layout;
    if (!bench.bring_up(layout, 400000)) {
      for (const std::string& line : bench.failures.lines) failures.add(std::string(how) + ": " + line);
      return false;
    }
    int bank = int(bench.read(reg::kStatus) >> 2) & 1;
    bench.run(64);
    load.before = read_rams();
    uint64_t start = bench.cycle();
    auto started = std::chrono::steady_clock::now();
    if (bus) load_tables(bench, image.writes, bank);
    else bench.program(image.writes, bank);
    load.cycles = bench.cycle() - start;
    load.seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    bench.run(64);
    load.after = read_rams();
  } catch (const std::exception& e) {
    failures.add(std::string(how) + ": stopped: " + e.what());
  }
  for (const std::string& line : bench.failures.lines) failures.add(std::string(how) + ": " + line);
  return !bench.failures.any();
}

}  // namespace

int table_load_test(uint64_t seed, const std::string& rules_path, const std::string& h3_path, uint64_t watchdog,
                    double seconds) {
  Failures failures;
  mw::RuleSet rules = mw::read_rules(rules_path);
  mwc::Options options;
  options.shared_from = 17;
  mwc::Image image = mwc::compile(rules, mw_ref::read_h3_table(h3_path), options);
  for (const std::string& line : image.refused) failures.add("compiler refused " + line);
  std::map<int, size_t> per_table;
  for (const mwc::TableWrite& w : image.writes) per_table[w.table]++;
  printf("%zu entries in %zu tables:", image.writes.size(), per_table.size());
  for (const auto& [table, count] : per_table) printf(" 0x%02x %zu", table, count);
  printf("\n");
  if (per_table.size() != 14) failures.add("the image does not write all 14 tables");

  Load front, bus;
  bool ran = load_once(seed, watchdog, seconds, image, false, front, failures) &&
             load_once(seed, watchdog, seconds, image, true, bus, failures);
  if (ran && front.after.size() != bus.after.size()) {
    failures.add("the two models registered different RAM sets");
    ran = false;
  }

  if (ran) {
    size_t words = 0, written_rows = 0, written_rams = 0, mismatched_rams = 0;
    std::map<std::string, std::pair<size_t, size_t>> per_unit;  // rows written each way
    for (size_t i = 0; i < bus.after.size(); i++) {
      const RamContents& a = front.after[i];
      const RamContents& b = bus.after[i];
      words += a.words.size();
      if (a.name != b.name || a.width != b.width || a.depth != b.depth) {
        failures.add("RAM " + std::to_string(i) + " is " + a.name + " in one model and " + b.name + " in the other");
        continue;
      }
      if (!differing_rows(front.before[i], bus.before[i]).empty())
        failures.add(a.name + ": contents before the load differ between the two models");
      std::vector<int> written = differing_rows(front.before[i], a);
      std::vector<int> bus_written = differing_rows(bus.before[i], b);
      if (!written.empty() || !bus_written.empty()) {
        written_rams++;
        written_rows += std::max(written.size(), bus_written.size());
        std::string unit = a.name.substr(0, a.name.find('.', a.name.find(".u_") + 1));
        per_unit[unit].first += written.size();
        per_unit[unit].second += bus_written.size();
      }
      std::vector<int> bad = differing_rows(a, b);
      if (!bad.empty()) {
        mismatched_rams++;
        char text[160];
        snprintf(text, sizeof text, "%s: %zu rows differ after the loads, first at row %d", a.name.c_str(),
                 bad.size(), bad[0]);
        failures.add(text);
      }
    }
    for (const auto& [unit, rows] : per_unit)
      printf("  %s: %zu rows written through AXI4-Lite, %zu on the bus\n", unit.c_str(), rows.first, rows.second);
    printf("%zu RAMs, %zu words compared, %zu rows in %zu RAMs written by the loads, %zu RAMs differ\n",
           bus.after.size(), words, written_rows, written_rams, mismatched_rams);
    if (written_rows == 0) failures.add("neither load changed a RAM word, so the comparison shows nothing");

    uint64_t axil = axil_writes_for(image.writes);
    printf("RESULT tableload_entries %zu entries\n", image.writes.size());
    printf("RESULT tableload_axil_writes %lu writes\n", (unsigned long)axil);
    printf("RESULT tableload_axil_cycles %lu cycles\n", (unsigned long)front.cycles);
    printf("RESULT tableload_axil_cycles_per_write %.2f cycles\n", double(front.cycles) / double(axil));
    printf("RESULT tableload_axil_rate %.0f cycles/s\n", double(front.cycles) / front.seconds);
    printf("RESULT tableload_bus_cycles %lu cycles\n", (unsigned long)bus.cycles);
    printf("RESULT tableload_bus_rate %.0f cycles/s\n", double(bus.cycles) / bus.seconds);
  }

  failures.print();
  if (failures.any() || !ran) {
    printf("FAIL test-top-tableload (%zu findings)\n", failures.lines.size());
    return 1;
  }
  printf("PASS test-top-tableload\n");
  return 0;
}

}  // namespace tb
