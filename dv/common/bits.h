// Bit fields of wide vectors held as 32-bit words, bit b in word b / 32
#pragma once

#include <cstdint>

namespace mw_bits {

// Words is anything indexed by word number: a plain array, std::array, std::vector or a
// Verilator wide signal. Fields are at most 64 bits wide.
template <typename Words>
uint64_t get(const Words& words, int lsb, int width) {
  uint64_t value = 0;
  for (int done = 0; done < width;) {
    int bit = lsb + done;
    int shift = bit % 32;
    int take = width - done < 32 - shift ? width - done : 32 - shift;
    uint64_t chunk = (uint64_t(uint32_t(words[bit / 32])) >> shift) & ((uint64_t(1) << take) - 1);
    value |= chunk << done;
    done += take;
  }
  return value;
}

template <typename Words>
void put(Words&& words, int lsb, int width, uint64_t value) {
  for (int done = 0; done < width;) {
    int bit = lsb + done;
    int shift = bit % 32;
    int take = width - done < 32 - shift ? width - done : 32 - shift;
    uint32_t mask = uint32_t(((uint64_t(1) << take) - 1) << shift);
    uint32_t chunk = uint32_t((value >> done) << shift) & mask;
    words[bit / 32] = (uint32_t(words[bit / 32]) & ~mask) | chunk;
    done += take;
  }
}

// As put, but bits at or above word_count words are dropped
template <typename Words>
void put_within(Words&& words, int word_count, int lsb, int width, uint64_t value) {
  int room = 32 * word_count - lsb;
  if (room > 0) put(words, lsb, width < room ? width : room, value);
}

template <typename Words>
bool bit(const Words& words, int index) {
  return (uint32_t(words[index / 32]) >> (index % 32)) & 1;
}

}  // namespace mw_bits
