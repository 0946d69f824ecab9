// Divergence stack

#include "bmt_model_internal.h"

namespace bmt {

namespace {

constexpr uint16_t kPcMask = kImemBundles - 1;
constexpr unsigned kOpDball = 0x29;

// Lanes of exec whose four mask bits pass the any-lane or all-lane test
uint16_t taking_lanes(uint32_t syllable, uint16_t exec, uint64_t mk) {
  const bool all = field(syllable, 31, 26) == kOpDball;
  uint16_t lanes = 0;
  for (unsigned lane = 0; lane < kNumLanes; ++lane) {
    const unsigned bits = static_cast<unsigned>((mk >> (4 * lane)) & 0xF);
    const bool takes = all ? bits == 0xF : bits != 0;
    if (takes && exec_bit(exec, lane)) lanes |= uint16_t(1u << lane);
  }
  return lanes;
}

}  // namespace

DivergentOutcome divergent_branch(const DivergenceStack& stack, uint32_t syllable, uint16_t pc, uint16_t exec,
                                  uint64_t mk) {
  const uint16_t target = (pc + sign_extend(field(syllable, 10, 0), 11)) & kPcMask;
  const uint16_t fall = (pc + 1) & kPcMask;
  const uint16_t join = (pc + sign_extend(field(syllable, 20, 11), 10)) & kPcMask;
  const uint16_t taken = taking_lanes(syllable, exec, mk);
  const uint16_t staying = exec & ~taken;

  DivergentOutcome out;
  out.stack = stack;
  out.exec = exec;

  // No active lane, one-sided splits and equal targets leave the stack alone
  if (exec == 0) {
    out.next_pc = join;
    return out;
  }
  if (staying == 0 || target == fall) {
    out.next_pc = target;
    return out;
  }
  if (taken == 0) {
    out.next_pc = fall;
    return out;
  }

  // One target is the join: park at a matching top entry or push without a path
  if (target == join || fall == join) {
    const uint16_t to_join = target == join ? taken : staying;
    const uint16_t others = target == join ? staying : taken;
    out.next_pc = target == join ? fall : target;
    out.exec = others;
    if (stack.depth > 0 && stack.entries[stack.depth - 1].join == join) {
      out.stack.entries[stack.depth - 1].restore |= to_join;
      return out;
    }
    if (stack.depth == kDivDepth) {
      out.overflow = true;
      return out;
    }
    out.stack.entries[out.stack.depth++] = DivEntry{join, exec, false, 0, 0};
    return out;
  }

  // Both paths to run: taken lanes first, the fall-through path waits in the entry
  if (stack.depth == kDivDepth) {
    out.overflow = true;
    return out;
  }
  out.stack.entries[out.stack.depth++] = DivEntry{join, exec, true, fall, staying};
  out.next_pc = target;
  out.exec = taken;
  return out;
}

unsigned reconverge(DivergenceStack& stack, uint16_t& pc, uint16_t& exec, unsigned limit) {
  unsigned count = 0;
  while (count < limit && stack.depth > 0 && stack.entries[stack.depth - 1].join == pc) {
    DivEntry& top = stack.entries[stack.depth - 1];
    ++count;
    if (top.has_path) {
      exec = top.path_exec;
      pc = top.path_pc;
      top.has_path = false;
      top.path_pc = 0;
      top.path_exec = 0;
    } else {
      exec = top.restore;
      top = DivEntry{};
      --stack.depth;
    }
  }
  return count;
}

}  // namespace bmt
