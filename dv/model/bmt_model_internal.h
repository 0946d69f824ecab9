// Reference model internals

#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "bmt_model.h"

namespace bmt {

// Syllable fields
inline unsigned field(uint32_t syllable, unsigned high, unsigned low) {
  return (syllable >> low) & ((1u << (high - low + 1)) - 1);
}

inline uint32_t sign_extend(uint32_t value, unsigned bits) {
  const uint32_t sign = 1u << (bits - 1);
  value &= (bits == 32) ? ~0u : ((1u << bits) - 1);
  return (value ^ sign) - sign;
}

inline bool mask_bit(uint64_t mask, unsigned bit) { return (mask >> bit) & 1u; }
inline bool exec_bit(uint16_t exec, unsigned lane) { return (exec >> lane) & 1u; }

// Element access in a vector register, little-endian, size in bytes
uint32_t get_element(const Vec& vec, unsigned element, unsigned size);
void set_element(Vec& vec, unsigned element, unsigned size, uint32_t value);
uint32_t get_lane(const Vec& vec, unsigned lane);
void set_lane(Vec& vec, unsigned lane, uint32_t value);

// Register writes as a step reports them
inline RegWrite scalar_write(unsigned idx, uint32_t value) {
  RegWrite write{};
  write.kind = RegWrite::Kind::kScalar;
  write.idx = static_cast<uint8_t>(idx);
  write.scalar = value;
  return write;
}

inline RegWrite vector_write(unsigned idx, const Vec& value) {
  RegWrite write{};
  write.kind = RegWrite::Kind::kVector;
  write.idx = static_cast<uint8_t>(idx);
  write.vec = value;
  return write;
}

inline RegWrite mask_write(unsigned idx, uint64_t value) {
  RegWrite write{};
  write.kind = RegWrite::Kind::kMask;
  write.idx = static_cast<uint8_t>(idx);
  write.mask = value;
  return write;
}

// Register values a slot-2 syllable reads
struct VectorOperands {
  uint32_t syllable;
  Vec vd;
  Vec va;
  Vec vb;
  uint64_t md;
  uint64_t ma;
  uint64_t mb;
  uint64_t mk;
  uint32_t ra;
  uint32_t rc;
  uint16_t exec;
};

// Slot-2 decode: true when the syllable is a known instruction
bool vector_legal(uint32_t syllable);

// Executes a legal slot-2 syllable and returns its single register write, or
// false when it writes r0 or m0
bool vector_execute(const VectorOperands& in, RegWrite* write);

// Field extract and insert: the width check, the RANGE check of the active
// lanes, and the operations on data memory
bool field_width_legal(uint32_t syllable);
bool field_in_range(uint32_t syllable, const Vec& base, uint64_t mk, uint16_t exec, uint32_t dmem_bytes);
void field_extract(uint32_t syllable, const Vec& base, uint64_t mk, uint16_t exec, const std::vector<uint8_t>& dmem,
                   Vec* vd);
void field_insert(uint32_t syllable, const Vec& base, const Vec& vs, uint64_t mk, uint16_t exec,
                  std::vector<uint8_t>* dmem);

// One's complement sum of 16-bit words with end-around carry
uint32_t ones_complement_add(uint32_t a, uint32_t b);

// Incremental checksum update of one 16-bit checksum
uint16_t checksum_update(uint16_t checksum, uint16_t old_field, uint16_t new_field);

// Divergence stack, entries[depth - 1] on top
struct DivergenceStack {
  std::array<DivEntry, kDivDepth> entries{};
  unsigned depth = 0;
};

// Outcome of a divergent branch; overflow means it needs a ninth entry
struct DivergentOutcome {
  bool overflow = false;
  uint16_t next_pc = 0;
  uint16_t exec = 0;
  DivergenceStack stack;
};

DivergentOutcome divergent_branch(const DivergenceStack& stack, uint32_t syllable, uint16_t pc, uint16_t exec,
                                  uint64_t mk);

// Path switches and pops due at pc, at most limit of them; returns how many were taken
unsigned reconverge(DivergenceStack& stack, uint16_t& pc, uint16_t& exec, unsigned limit = kDivDepth * 2);

// DMA commands of slot 1: legality, the faults at issue, and the effect on
// both memories, performed whole when the command issues
struct DmaOperands {
  uint32_t syllable;
  uint64_t host;
  uint32_t rb;
  uint32_t rc;
  Vec va;
  Vec vb;
  uint64_t mk;
  uint16_t exec;
};
bool dma_opcode(unsigned op);
bool dma_writes_rd(unsigned op);
std::shared_ptr<DmaState> dma_create();
void dma_reset(DmaState& dma);
Fault dma_check(const DmaOperands& in, uint32_t dmem_bytes);
void dma_execute(DmaState& dma, const DmaOperands& in, std::vector<uint8_t>* dmem, std::vector<RegWrite>* writes);

}  // namespace bmt
