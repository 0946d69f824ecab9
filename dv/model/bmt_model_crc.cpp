// CRC and checksum arithmetic

#include "bmt_model.h"
#include "bmt_model_internal.h"

namespace bmt {

namespace {

uint64_t width_mask(unsigned width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

uint64_t reflect_bits(uint64_t value, unsigned width) {
  uint64_t result = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    result = (result << 1) | ((value >> bit) & 1u);
  }
  return result;
}

}  // namespace

uint64_t crc_bitwise(unsigned width, uint64_t poly, bool reflect, uint64_t init, uint64_t xorout,
                     const uint8_t* data, size_t len) {
  if (width == 0 || width > 64) return 0;
  const uint64_t mask = width_mask(width);
  const uint64_t top = uint64_t{1} << (width - 1);
  uint64_t reg = init & mask;

  // Shift the message in, most significant bit first unless reflected
  for (size_t index = 0; index < len; ++index) {
    for (unsigned step = 0; step < 8; ++step) {
      const unsigned bit = reflect ? (data[index] >> step) & 1u : (data[index] >> (7 - step)) & 1u;
      const bool feedback = ((reg & top) != 0) != (bit != 0);
      reg = (reg << 1) & mask;
      if (feedback) reg ^= poly & mask;
    }
  }

  if (reflect) reg = reflect_bits(reg, width);
  return (reg ^ xorout) & mask;
}

uint32_t ones_complement_add(uint32_t a, uint32_t b) {
  uint32_t sum = a + b;
  while (sum >> 16) sum = (sum & 0xFFFFu) + (sum >> 16);
  return sum;
}

uint16_t inet_checksum(const uint8_t* data, size_t len, uint32_t seed, bool zero_ffff) {
  uint32_t sum = ones_complement_add(seed >> 16, seed & 0xFFFFu);

  // Add big-endian words, the odd byte padded with zero
  for (size_t index = 0; index + 1 < len; index += 2) {
    sum = ones_complement_add(sum, (uint32_t{data[index]} << 8) | data[index + 1]);
  }
  if (len & 1u) sum = ones_complement_add(sum, uint32_t{data[len - 1]} << 8);

  uint16_t result = static_cast<uint16_t>(~sum & 0xFFFFu);
  if (zero_ffff && result == 0) result = 0xFFFF;
  return result;
}

uint16_t checksum_update(uint16_t checksum, uint16_t old_field, uint16_t new_field) {
  uint32_t sum = ones_complement_add(static_cast<uint16_t>(~checksum), static_cast<uint16_t>(~old_field));
  sum = ones_complement_add(sum, new_field);
  return static_cast<uint16_t>(~sum & 0xFFFFu);
}

}  // namespace bmt
