// Field extract and insert

#include <cstdint>
#include <vector>

#include "bmt_model_internal.h"

namespace bmt {

namespace {

constexpr unsigned kMaxFieldWidth = 32;

struct FieldPlace {
  uint32_t addr;    // first touched byte
  unsigned bytes;   // touched bytes, 1 to 5
  unsigned shift;   // bits below the field in the big-endian value of the touched bytes
  uint64_t ones;    // w ones
};

unsigned field_width(uint32_t syllable) { return field(syllable, 12, 7); }

FieldPlace place(uint32_t syllable, uint32_t lane_base) {
  const unsigned pos = field(syllable, 6, 0);
  const unsigned width = field_width(syllable);
  const unsigned first_bit = pos & 7u;
  FieldPlace where{};
  where.addr = lane_base + (pos >> 3);
  where.bytes = (first_bit + width + 7) / 8;
  where.shift = 8 * where.bytes - first_bit - width;
  where.ones = (uint64_t{1} << width) - 1;
  return where;
}

bool lane_active(uint64_t mk, uint16_t exec, unsigned lane) { return mask_bit(mk, 4 * lane) && exec_bit(exec, lane); }

// Touched bytes as one big-endian number, first byte most significant
uint64_t read_bytes(const std::vector<uint8_t>& dmem, const FieldPlace& where) {
  uint64_t value = 0;
  for (unsigned byte = 0; byte < where.bytes; ++byte) value = (value << 8) | dmem[where.addr + byte];
  return value;
}

void write_bytes(std::vector<uint8_t>& dmem, const FieldPlace& where, uint64_t value) {
  for (unsigned byte = 0; byte < where.bytes; ++byte) {
    dmem[where.addr + byte] = static_cast<uint8_t>(value >> (8 * (where.bytes - 1 - byte)));
  }
}

}  // namespace

bool field_width_legal(uint32_t syllable) {
  const unsigned width = field_width(syllable);
  return width >= 1 && width <= kMaxFieldWidth;
}

bool field_in_range(uint32_t syllable, const Vec& base, uint64_t mk, uint16_t exec, uint32_t dmem_bytes) {
  for (unsigned lane = 0; lane < kNumLanes; ++lane) {
    if (!lane_active(mk, exec, lane)) continue;
    const FieldPlace where = place(syllable, get_lane(base, lane));
    if (uint64_t{where.addr} + where.bytes > dmem_bytes) return false;
  }
  return true;
}

void field_extract(uint32_t syllable, const Vec& base, uint64_t mk, uint16_t exec, const std::vector<uint8_t>& dmem,
                   Vec* vd) {
  for (unsigned lane = 0; lane < kNumLanes; ++lane) {
    if (!lane_active(mk, exec, lane)) continue;
    const FieldPlace where = place(syllable, get_lane(base, lane));
    const uint64_t value = (read_bytes(dmem, where) >> where.shift) & where.ones;
    set_lane(*vd, lane, static_cast<uint32_t>(value));
  }
}

// Lanes are applied from lane 0 upwards, so the highest lane wins a shared bit
void field_insert(uint32_t syllable, const Vec& base, const Vec& vs, uint64_t mk, uint16_t exec,
                  std::vector<uint8_t>* dmem) {
  for (unsigned lane = 0; lane < kNumLanes; ++lane) {
    if (!lane_active(mk, exec, lane)) continue;
    const FieldPlace where = place(syllable, get_lane(base, lane));
    const uint64_t bits = (uint64_t{get_lane(vs, lane)} & where.ones) << where.shift;
    const uint64_t old_value = read_bytes(*dmem, where);
    write_bytes(*dmem, where, (old_value & ~(where.ones << where.shift)) | bits);
  }
}

}  // namespace bmt
