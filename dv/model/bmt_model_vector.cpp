// Vector ALU, permute and mask syllables

#include "bmt_model.h"
#include "bmt_model_internal.h"

namespace bmt {

namespace {

enum VectorOp : unsigned {
  kVop = 0x01,
  kVopImm = 0x02,
  kVcmp = 0x03,
  kVsel = 0x04,
  kVbcst = 0x05,
  kVshuf = 0x06,
  kVcomp = 0x07,
  kVfsh = 0x08,
  kVfshImm = 0x09,
  kViota = 0x0A,
  kVext = 0x0B,
  kMlog = 0x0C,
  kMsetl = 0x0D,
  kMgetl = 0x0E,
};

constexpr unsigned kNumVectorFunctions = 13;
constexpr unsigned kNumCompareFunctions = 6;
constexpr unsigned kNumMaskFunctions = 5;

bool uses_size(unsigned op) {
  return op == kVop || op == kVopImm || op == kVcmp || op == kVbcst || op == kVshuf || op == kVcomp ||
         op == kViota;
}

int64_t to_signed(uint32_t value, unsigned bits) { return static_cast<int32_t>(sign_extend(value, bits)); }

uint32_t element_function(unsigned fn, uint32_t a, uint32_t b, unsigned bits) {
  const uint32_t mask = bits == 32 ? ~0u : (1u << bits) - 1;
  const unsigned shift = b % bits;
  switch (fn) {
    case 0: return (a + b) & mask;
    case 1: return (a - b) & mask;
    case 2: return a & b;
    case 3: return a | b;
    case 4: return a ^ b;
    case 5: return a & ~b & mask;
    case 6: return (a << shift) & mask;
    case 7: return a >> shift;
    case 8: return static_cast<uint32_t>(to_signed(a, bits) >> shift) & mask;
    case 9: return to_signed(a, bits) < to_signed(b, bits) ? a : b;
    case 10: return to_signed(a, bits) > to_signed(b, bits) ? a : b;
    case 11: return a < b ? a : b;
    default: return a > b ? a : b;
  }
}

bool compare_function(unsigned fn, uint32_t a, uint32_t b, unsigned bits) {
  switch (fn) {
    case 0: return a == b;
    case 1: return a != b;
    case 2: return to_signed(a, bits) < to_signed(b, bits);
    case 3: return to_signed(a, bits) <= to_signed(b, bits);
    case 4: return a < b;
    default: return a <= b;
  }
}

bool mask_function(unsigned fn, bool a, bool b) {
  switch (fn) {
    case 0: return a && b;
    case 1: return a || b;
    case 2: return a != b;
    case 3: return a && !b;
    default: return !a;
  }
}

}  // namespace

uint32_t get_element(const Vec& vec, unsigned element, unsigned size) {
  uint32_t value = 0;
  for (unsigned byte = 0; byte < size; ++byte) value |= uint32_t{vec[element * size + byte]} << (8 * byte);
  return value;
}

void set_element(Vec& vec, unsigned element, unsigned size, uint32_t value) {
  for (unsigned byte = 0; byte < size; ++byte) vec[element * size + byte] = static_cast<uint8_t>(value >> (8 * byte));
}

uint32_t get_lane(const Vec& vec, unsigned lane) { return get_element(vec, lane, 4); }
void set_lane(Vec& vec, unsigned lane, uint32_t value) { set_element(vec, lane, 4, value); }

bool vector_legal(uint32_t syllable) {
  const unsigned op = field(syllable, 31, 26);
  const unsigned fn = field(syllable, 5, 0);
  if (op == 0) return true;
  if (op > kMgetl) return false;
  if (uses_size(op) && field(syllable, 7, 6) == 3) return false;
  if ((op == kVop || op == kVopImm) && fn >= kNumVectorFunctions) return false;
  if (op == kVcmp && fn >= kNumCompareFunctions) return false;
  if (op == kMlog && fn >= kNumMaskFunctions) return false;
  return true;
}

bool vector_execute(const VectorOperands& in, RegWrite* write) {
  const uint32_t syllable = in.syllable;
  const unsigned op = field(syllable, 31, 26);
  const unsigned vd = field(syllable, 25, 21);
  const unsigned md = field(syllable, 23, 21);
  const unsigned fn = field(syllable, 5, 0);
  const unsigned size = 1u << field(syllable, 7, 6);
  const unsigned bits = 8 * size;
  const unsigned elements = kVecBytes / size;

  // Element e is active when its first byte's mask bit and its lane are set
  auto active = [&](unsigned element) {
    const unsigned byte = element * size;
    return mask_bit(in.mk, byte) && exec_bit(in.exec, byte / 4);
  };
  auto byte_active = [&](unsigned byte) { return mask_bit(in.mk, byte) && exec_bit(in.exec, byte / 4); };

  Vec result = in.vd;
  switch (op) {
    case kVop:
    case kVopImm: {
      const uint32_t immediate = field(syllable, 15, 11);
      for (unsigned e = 0; e < elements; ++e) {
        if (!active(e)) continue;
        const uint32_t b = op == kVopImm ? immediate : get_element(in.vb, e, size);
        set_element(result, e, size, element_function(fn, get_element(in.va, e, size), b, bits));
      }
      *write = vector_write(vd, result);
      return true;
    }
    case kVcmp: {
      uint64_t mask = in.md;
      for (unsigned e = 0; e < elements; ++e) {
        if (!active(e)) continue;
        const bool hit = compare_function(fn, get_element(in.va, e, size), get_element(in.vb, e, size), bits);
        const uint64_t element_bits = ((uint64_t{1} << size) - 1) << (e * size);
        mask = hit ? (mask | element_bits) : (mask & ~element_bits);
      }
      if (md == 0) return false;
      *write = mask_write(md, mask);
      return true;
    }
    case kVsel:
      for (unsigned byte = 0; byte < kVecBytes; ++byte) {
        if (exec_bit(in.exec, byte / 4)) result[byte] = mask_bit(in.mk, byte) ? in.va[byte] : in.vb[byte];
      }
      *write = vector_write(vd, result);
      return true;
    case kVbcst:
      for (unsigned e = 0; e < elements; ++e) {
        if (active(e)) set_element(result, e, size, in.ra);
      }
      *write = vector_write(vd, result);
      return true;
    case kVshuf:
      for (unsigned e = 0; e < elements; ++e) {
        if (active(e)) set_element(result, e, size, get_element(in.va, get_element(in.vb, e, size) % elements, size));
      }
      *write = vector_write(vd, result);
      return true;
    case kVcomp: {
      uint32_t collected[kVecBytes] = {};
      unsigned count = 0;
      for (unsigned e = 0; e < elements; ++e) {
        if (active(e)) collected[count++] = get_element(in.va, e, size);
      }
      for (unsigned e = 0; e < elements; ++e) {
        if (exec_bit(in.exec, e * size / 4)) set_element(result, e, size, e < count ? collected[e] : 0);
      }
      *write = vector_write(vd, result);
      return true;
    }
    case kVfsh:
    case kVfshImm: {
      const unsigned shift = (op == kVfsh ? in.rc : fn) & 63u;
      for (unsigned byte = 0; byte < kVecBytes; ++byte) {
        if (!byte_active(byte)) continue;
        const unsigned source = byte + shift;
        result[byte] = source < kVecBytes ? in.va[source] : in.vb[source - kVecBytes];
      }
      *write = vector_write(vd, result);
      return true;
    }
    case kViota:
      for (unsigned e = 0; e < elements; ++e) {
        if (active(e)) set_element(result, e, size, e);
      }
      *write = vector_write(vd, result);
      return true;
    case kVext:
      if (vd == 0) return false;
      *write = scalar_write(vd, get_lane(in.va, field(syllable, 3, 0)));
      return true;
    case kMlog: {
      uint64_t mask = in.md;
      for (unsigned bit = 0; bit < kVecBytes; ++bit) {
        if (!exec_bit(in.exec, bit / 4)) continue;
        const uint64_t one = uint64_t{1} << bit;
        mask = mask_function(fn, mask_bit(in.ma, bit), mask_bit(in.mb, bit)) ? (mask | one) : (mask & ~one);
      }
      if (md == 0) return false;
      *write = mask_write(md, mask);
      return true;
    }
    case kMsetl: {
      uint64_t mask = in.md;
      for (unsigned lane = 0; lane < kNumLanes; ++lane) {
        if (!exec_bit(in.exec, lane)) continue;
        const uint64_t lane_bits = uint64_t{0xF} << (4 * lane);
        mask = ((in.ra >> lane) & 1u) ? (mask | lane_bits) : (mask & ~lane_bits);
      }
      if (md == 0) return false;
      *write = mask_write(md, mask);
      return true;
    }
    case kMgetl: {
      uint32_t value = 0;
      for (unsigned lane = 0; lane < kNumLanes; ++lane) value |= uint32_t{mask_bit(in.ma, 4 * lane)} << lane;
      if (vd == 0) return false;
      *write = scalar_write(vd, value);
      return true;
    }
    default:
      return false;
  }
}

}  // namespace bmt
