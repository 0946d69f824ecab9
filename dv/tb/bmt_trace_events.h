// Trace events from the core probe

#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace bmt_tb {

struct TraceEvent {
  enum class Kind : uint8_t { kCoreReset, kCommit, kFault, kRunEvent, kSreg, kVreg, kMreg };
  Kind kind;
  uint32_t a = 0;  // reset: active, commit: pc, fault: cause, write: port
  uint32_t b = 0;  // commit: next_pc, fault: slot, write: idx
  uint32_t c = 0;  // commit: seq, fault: pc, sreg: data
  uint32_t d = 0;  // commit: halt
  uint64_t mask = 0;  // vreg byte enables, mreg bit enables
  uint64_t mdata = 0;  // mreg data
  std::array<uint8_t, 64> vec{};
  uint64_t cycle = 0;  // testbench cycle in which the checker took the event
};

// Events collected during one clock edge
std::vector<TraceEvent>& trace_events();

// Core reset level of the current cycle, valid once the inputs have settled
bool core_reset_level();

// Run-event bits as packed in the probe
constexpr uint32_t kRunStepDone = 1u << 0;
constexpr uint32_t kRunBpIdx = 1u << 1;
constexpr uint32_t kRunBpHit = 1u << 2;
constexpr uint32_t kRunFault = 1u << 3;
constexpr uint32_t kRunHaltInstr = 1u << 4;

}  // namespace bmt_tb
