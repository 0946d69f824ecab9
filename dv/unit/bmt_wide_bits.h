// Bit fields of wide Verilated ports
#pragma once

#include <cstdint>

template <typename W>
void put_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1) {
      wide[bit >> 5] |= mask;
    } else {
      wide[bit >> 5] &= ~mask;
    }
  }
}

template <typename W>
uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((wide[bit >> 5] >> (bit & 31)) & 1) << i;
  }
  return value;
}
