// Classic pcap reader
#include <cstdio>
#include <stdexcept>

#include "mw_model.h"

namespace mw {

namespace {

uint32_t word(const uint8_t* p, bool swap) {
  uint32_t v = p[0] | (p[1] << 8) | (p[2] << 16) | (uint32_t(p[3]) << 24);
  if (swap) v = __builtin_bswap32(v);
  return v;
}

}  // namespace

std::vector<PcapRecord> read_pcap(const std::string& path) {
  FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) throw std::runtime_error("cannot open " + path);
  std::vector<uint8_t> data;
  uint8_t chunk[65536];
  size_t got;
  while ((got = std::fread(chunk, 1, sizeof chunk, file)) > 0) data.insert(data.end(), chunk, chunk + got);
  std::fclose(file);

  if (data.size() < 24) throw std::runtime_error(path + ": no pcap header");
  uint32_t magic = word(data.data(), false);
  bool swap = false;
  bool nano = false;
  if (magic == 0xA1B2C3D4 || magic == 0xA1B23C4D) {
    nano = magic == 0xA1B23C4D;
  } else if (magic == 0xD4C3B2A1 || magic == 0x4D3CB2A1) {
    swap = true;
    nano = magic == 0x4D3CB2A1;
  } else {
    throw std::runtime_error(path + ": not a classic pcap file");
  }
  if (word(data.data() + 20, swap) != 1) throw std::runtime_error(path + ": link type is not Ethernet");

  std::vector<PcapRecord> records;
  size_t position = 24;
  while (position + 16 <= data.size()) {
    const uint8_t* header = data.data() + position;
    uint64_t seconds = word(header, swap);
    uint64_t fraction = word(header + 4, swap);
    uint32_t captured = word(header + 8, swap);
    uint32_t original = word(header + 12, swap);
    position += 16;
    if (position + captured > data.size()) throw std::runtime_error(path + ": truncated record");
    if (captured != original) throw std::runtime_error(path + ": record shorter than its frame");
    PcapRecord record;
    record.time_ns = seconds * 1000000000ull + (nano ? fraction : fraction * 1000);
    record.frame.assign(data.begin() + position, data.begin() + position + captured);
    records.push_back(std::move(record));
    position += captured;
  }
  if (position != data.size()) throw std::runtime_error(path + ": trailing bytes");
  return records;
}

}  // namespace mw
