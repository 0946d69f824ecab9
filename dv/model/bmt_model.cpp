// Instruction-level reference model

#include "bmt_model.h"

#include <algorithm>
#include <cstring>

#include "bmt_model_internal.h"
#include "bmt_model_pktq.h"

namespace bmt {

namespace {

constexpr uint16_t kPcMask = kImemBundles - 1;
constexpr unsigned kLoopDepth = 2;
constexpr uint32_t kMaxCommandLength = 65535;
constexpr unsigned kMaxGuardBlocks = 8;
constexpr unsigned kGuardElementBytes = 8;

enum Op0 : unsigned {
  kAlu = 0x01,
  kAddi = 0x02,
  kAndi = 0x03,
  kOri = 0x04,
  kXori = 0x05,
  kSlli = 0x06,
  kSrli = 0x07,
  kSrai = 0x08,
  kSlti = 0x09,
  kSltiu = 0x0A,
  kLui = 0x0B,
  kBeq = 0x10,
  kBne = 0x11,
  kBlt = 0x12,
  kBge = 0x13,
  kBltu = 0x14,
  kBgeu = 0x15,
  kBany = 0x16,
  kBall = 0x17,
  kJmp = 0x18,
  kJal = 0x19,
  kJr = 0x1A,
  kLoop = 0x1C,
  kLoopImm = 0x1D,
  kLbrk = 0x1E,
  kHalt = 0x20,
  kDbrd = 0x21,
  kDbclr = 0x22,
  kDbset = 0x23,
  kExset = 0x24,
  kExget = 0x25,
  kExsetr = 0x26,
  kDbany = 0x28,
  kDball = 0x29,
  kDpop = 0x2A,
};

enum Op1 : unsigned {
  kLb = 0x01,
  kLbu = 0x02,
  kLh = 0x03,
  kLhu = 0x04,
  kLw = 0x05,
  kSb = 0x06,
  kSh = 0x07,
  kSw = 0x08,
  kVld = 0x09,
  kVst = 0x0A,
  kVldg = 0x0B,
  kVsts = 0x0C,
  kVxtr = 0x0D,
  kVins = 0x0E,
};

enum Op3 : unsigned {
  kCommand = 0x01,
  kContext = 0x02,
  kVcupd = 0x03,
  kGuard = 0x04,
};

enum Mode : unsigned {
  kModeCrc = 1,
  kModeChecksum = 2,
  kModeBoth = 3,
};

constexpr unsigned kNumAluFunctions = 14;

struct Dest {
  RegWrite::Kind kind;
  unsigned idx;
};

struct SlotInfo {
  bool illegal = false;
  std::vector<Dest> dests;
};

bool is_control_transfer(unsigned op) {
  return (op >= kBeq && op <= kJr) || op == kLoop || op == kLoopImm || op == kDbany || op == kDball;
}

bool slot0_known(unsigned op) {
  return (op >= kAlu && op <= kLui) || (op >= kBeq && op <= kJr) || (op >= kLoop && op <= kLbrk) ||
         (op >= kHalt && op <= kExsetr) || (op >= kDbany && op <= kDpop);
}

bool writes_rd0(unsigned op) {
  return (op >= kAlu && op <= kLui) || op == kJal || op == kDbrd || op == kExget;
}

uint32_t alu(unsigned fn, uint32_t a, uint32_t b) {
  const auto sa = static_cast<int32_t>(a);
  const auto sb = static_cast<int32_t>(b);
  const unsigned shift = b & 31u;
  switch (fn) {
    case 0: return a + b;
    case 1: return a - b;
    case 2: return a & b;
    case 3: return a | b;
    case 4: return a ^ b;
    case 5: return a << shift;
    case 6: return a >> shift;
    case 7: return static_cast<uint32_t>(sa >> shift);
    case 8: return sa < sb ? 1u : 0u;
    case 9: return a < b ? 1u : 0u;
    case 10: return static_cast<uint32_t>(std::min(sa, sb));
    case 11: return static_cast<uint32_t>(std::max(sa, sb));
    case 12: return std::min(a, b);
    default: return std::max(a, b);
  }
}

}  // namespace

struct Model::State {
  uint16_t pc = 0;
  std::array<uint32_t, kNumSregs> sregs{};
  std::array<Vec, kNumVregs> vregs{};
  std::array<uint64_t, kNumMregs> mregs{};
  uint16_t exec = 0xFFFF;
  unsigned loop_depth = 0;
  std::array<LoopEntry, kLoopDepth> loops{};  // 0 = innermost
  std::array<std::array<uint64_t, kCrcCtxFields>, kNumCrcCtx> contexts{};
  uint32_t db_h2c = 0;
  uint32_t db_c2h = 0;
  DivergenceStack divergence;

  uint32_t sreg(unsigned idx) const { return idx == 0 ? 0 : sregs[idx]; }
  uint64_t mreg(unsigned idx) const { return idx == 0 ? ~uint64_t{0} : mregs[idx]; }
};

// Construction and reset
Model::Model(const Config& config)
    : dmem_(config.dmem_bytes, 0),
      imem_(kImemBundles, Bundle{}),
      config_(config),
      state_(new State),
      dma_(dma_create()),
      packet_(new PacketQueue(&dmem_, config.dmem_bytes / 2)) {}

Model::~Model() {
  delete state_;
  delete packet_;
}

// Keep the doorbells, which belong to the host port and survive the core reset
void Model::reset() {
  const uint32_t db_h2c = state_->db_h2c;
  const uint32_t db_c2h = state_->db_c2h;
  *state_ = State{};
  state_->db_h2c = db_h2c;
  state_->db_c2h = db_c2h;
  dma_reset(*dma_);
  packet_->reset();
}

// Memories
void Model::write_imem(uint16_t pc, const Bundle& bundle) { imem_[pc & kPcMask] = bundle; }
Bundle Model::read_imem(uint16_t pc) const { return imem_[pc & kPcMask]; }

void Model::write_dmem(uint32_t addr, const uint8_t* data, size_t len) {
  for (size_t index = 0; index < len; ++index) dmem_.at(addr + index) = data[index];
}

void Model::read_dmem(uint32_t addr, uint8_t* data, size_t len) const {
  for (size_t index = 0; index < len; ++index) data[index] = dmem_.at(addr + index);
}

// State access
uint16_t Model::pc() const { return state_->pc; }
void Model::set_pc(uint16_t pc) { state_->pc = pc & kPcMask; }
uint32_t Model::sreg(unsigned idx) const { return state_->sreg(idx); }
void Model::set_sreg(unsigned idx, uint32_t value) {
  if (idx != 0) state_->sregs.at(idx) = value;
}
const Vec& Model::vreg(unsigned idx) const { return state_->vregs.at(idx); }
void Model::set_vreg(unsigned idx, const Vec& value) { state_->vregs.at(idx) = value; }
uint64_t Model::mreg(unsigned idx) const { return state_->mreg(idx); }
void Model::set_mreg(unsigned idx, uint64_t value) {
  if (idx != 0) state_->mregs.at(idx) = value;
}
uint16_t Model::exec() const { return state_->exec; }
void Model::set_exec(uint16_t value) { state_->exec = value; }
unsigned Model::loop_depth() const { return state_->loop_depth; }
LoopEntry Model::loop(unsigned level) const {
  return level < state_->loop_depth ? state_->loops[level] : LoopEntry{};
}
uint64_t Model::crc_ctx(unsigned ctx, unsigned field_index) const { return state_->contexts.at(ctx).at(field_index); }
unsigned Model::div_depth() const { return state_->divergence.depth; }
DivEntry Model::div_entry(unsigned level) const {
  const DivergenceStack& stack = state_->divergence;
  return level < stack.depth ? stack.entries[stack.depth - 1 - level] : DivEntry{};
}
uint16_t Model::issue_pc() const {
  DivergenceStack stack = state_->divergence;
  uint16_t pc = state_->pc;
  uint16_t exec = state_->exec;
  reconverge(stack, pc, exec);
  return pc;
}
bool Model::reconverge_step() { return reconverge(state_->divergence, state_->pc, state_->exec, 1) != 0; }
// Entries keep their index from the top, so a lower depth drops bottom entries
// and a higher one adds empty entries at the bottom
void Model::set_div_depth(unsigned depth) {
  if (depth > kDivDepth) return;
  DivergenceStack& stack = state_->divergence;
  DivergenceStack resized;
  resized.depth = depth;
  for (unsigned level = 0; level < std::min(depth, stack.depth); ++level) {
    resized.entries[depth - 1 - level] = stack.entries[stack.depth - 1 - level];
  }
  stack = resized;
}
void Model::set_div_entry(unsigned level, const DivEntry& entry) {
  DivergenceStack& stack = state_->divergence;
  if (level < stack.depth) stack.entries[stack.depth - 1 - level] = entry;
}

uint32_t Model::db_h2c() const { return state_->db_h2c; }
void Model::host_set_db_h2c(uint32_t bits) { state_->db_h2c |= bits; }
uint32_t Model::db_c2h() const { return state_->db_c2h; }
void Model::host_clear_db_c2h(uint32_t bits) { state_->db_c2h &= ~bits; }

// Bundle execution
namespace {

// Number of results a CRC command writes, from the context width
unsigned command_results(unsigned mode, unsigned width) {
  if (mode == kModeBoth) return 2;
  if (mode == kModeCrc && width > 32) return 2;
  return 1;
}

}  // namespace

StepResult Model::step() {
  State& s = *state_;
  StepResult result;
  result.joins = reconverge(s.divergence, s.pc, s.exec);
  const uint16_t pc = s.pc;
  const Bundle bundle = imem_[pc];
  result.pc = pc;
  result.next_pc = pc;

  const uint32_t syl0 = bundle[0];
  const uint32_t syl1 = bundle[1];
  const uint32_t syl2 = bundle[2];
  const uint32_t syl3 = bundle[3];
  const unsigned op0 = field(syl0, 31, 26);
  const unsigned op1 = field(syl1, 31, 26);
  const unsigned op2 = field(syl2, 31, 26);
  const unsigned op3 = field(syl3, 31, 26);
  const bool at_loop_end = s.loop_depth > 0 && s.loops[0].end == pc;

  // Decode legality and destinations of every slot
  std::array<SlotInfo, 4> slots;
  {
    SlotInfo& info = slots[0];
    info.illegal = op0 != 0 && !slot0_known(op0);
    if (op0 == kAlu && field(syl0, 3, 0) >= kNumAluFunctions) info.illegal = true;
    if ((op0 == kLoop || op0 == kLoopImm) && field(syl0, 11, 0) == 0) info.illegal = true;
    if (at_loop_end && is_control_transfer(op0)) info.illegal = true;
    if (!info.illegal && writes_rd0(op0)) info.dests.push_back({RegWrite::Kind::kScalar, field(syl0, 25, 21)});
  }
  {
    SlotInfo& info = slots[1];
    const bool field_op = op1 == kVxtr || op1 == kVins;
    info.illegal = op1 > kVins || (field_op && !field_width_legal(syl1));
    if (op1 >= kLb && op1 <= kLw) info.dests.push_back({RegWrite::Kind::kScalar, field(syl1, 25, 21)});
    if (dma_opcode(op1)) info.illegal = false;
    if (dma_writes_rd(op1)) info.dests.push_back({RegWrite::Kind::kScalar, field(syl1, 25, 21)});
    const bool vector_dest = op1 == kVld || op1 == kVldg || (op1 == kVxtr && !info.illegal);
    if (vector_dest) info.dests.push_back({RegWrite::Kind::kVector, field(syl1, 25, 21)});
    if (PacketQueue::known(op1)) info.illegal = false;
    if (PacketQueue::writes_vd(op1)) info.dests.push_back({RegWrite::Kind::kVector, field(syl1, 25, 21)});
  }
  {
    SlotInfo& info = slots[2];
    info.illegal = !vector_legal(syl2);
    if (!info.illegal && op2 != 0) {
      if (op2 == 0x03 || op2 == 0x0C || op2 == 0x0D) {
        info.dests.push_back({RegWrite::Kind::kMask, field(syl2, 23, 21)});
      } else if (op2 == 0x0B || op2 == 0x0E) {
        info.dests.push_back({RegWrite::Kind::kScalar, field(syl2, 25, 21)});
      } else {
        info.dests.push_back({RegWrite::Kind::kVector, field(syl2, 25, 21)});
      }
    }
  }
  const unsigned ctx = field(syl3, 5, 4);
  const unsigned mode = field(syl3, 3, 2);
  const uint64_t config_field = s.contexts[ctx][0];
  const unsigned crc_width = static_cast<unsigned>(config_field & 0x7F);
  const bool crc_reflect = (config_field >> 8) & 1u;
  const unsigned rd3 = field(syl3, 25, 21);
  {
    SlotInfo& info = slots[3];
    info.illegal = op3 > kGuard || (op3 == kCommand && mode == 0);
    if (!info.illegal && op3 == kCommand) {
      info.dests.push_back({RegWrite::Kind::kScalar, rd3});
      if (command_results(mode, crc_width) == 2 && rd3 + 1 < kNumSregs) {
        info.dests.push_back({RegWrite::Kind::kScalar, rd3 + 1});
      }
    }
    if (op3 == kVcupd || op3 == kGuard) info.dests.push_back({RegWrite::Kind::kVector, rd3});
  }

  // Drop writes to r0 and m0, which never conflict
  for (auto& info : slots) {
    auto discarded = [](const Dest& dest) { return dest.kind != RegWrite::Kind::kVector && dest.idx == 0; };
    info.dests.erase(std::remove_if(info.dests.begin(), info.dests.end(), discarded), info.dests.end());
  }

  // Slot-specific checks, made on the state before the bundle
  auto conflict = [&](unsigned slot) {
    for (unsigned other = slot + 1; other < 4; ++other) {
      for (const Dest& mine : slots[slot].dests) {
        for (const Dest& theirs : slots[other].dests) {
          if (mine.kind == theirs.kind && mine.idx == theirs.idx) return true;
        }
      }
    }
    return false;
  };

  auto slot0_check = [&]() -> Fault {
    if (op0 == kDpop) return s.divergence.depth == 0 ? Fault::kStack : Fault::kNone;
    if (op0 == kDbany || op0 == kDball) {
      return divergent_branch(s.divergence, syl0, pc, s.exec, s.mreg(field(syl0, 23, 21))).overflow ? Fault::kStack
                                                                                                  : Fault::kNone;
    }
    if (op0 != kLoop && op0 != kLoopImm) return Fault::kNone;
    const uint16_t new_end = (pc + field(syl0, 11, 0)) & kPcMask;
    if (s.loop_depth >= kLoopDepth) return Fault::kLoop;
    if (s.loop_depth > 0 && new_end >= s.loops[0].end) return Fault::kLoop;
    return Fault::kNone;
  };

  const uint32_t base1 = s.sreg(field(syl1, 20, 16));
  const bool field1 = op1 == kVxtr || op1 == kVins;
  const uint64_t mask1 = s.mreg(op1 == kVld || op1 == kVst || field1 ? field(syl1, 15, 13) : field(syl1, 10, 8));
  const Vec& index1 = s.vregs[field(syl1, 15, 11)];
  const Vec& field_base1 = s.vregs[field(syl1, 20, 16)];
  auto byte_in_range = [&](uint32_t addr) { return addr < config_.dmem_bytes; };

  // Operands of a DMA command
  DmaOperands dma_in{};
  if (dma_opcode(op1)) {
    const unsigned host_reg = field(syl1, 20, 16);
    dma_in.syllable = syl1;
    dma_in.host = uint64_t{s.sreg(host_reg)} | (host_reg + 1 < kNumSregs ? uint64_t{s.sreg(host_reg + 1)} << 32 : 0);
    dma_in.rb = s.sreg(field(syl1, 15, 11));
    dma_in.rc = s.sreg(field(syl1, 10, 6));
    dma_in.va = s.vregs[field(syl1, 15, 11)];
    dma_in.vb = s.vregs[field(syl1, 10, 6)];
    dma_in.mk = s.mreg(field(syl1, 5, 3));
    dma_in.exec = s.exec;
  }

  auto slot1_check = [&]() -> Fault {
    if (dma_opcode(op1)) return dma_check(dma_in, config_.dmem_bytes);
    if (op1 >= kLb && op1 <= kSw) {
      const uint32_t addr = base1 + sign_extend(field(syl1, 15, 0), 16);
      const unsigned size = (op1 == kLw || op1 == kSw) ? 4 : (op1 == kLh || op1 == kLhu || op1 == kSh) ? 2 : 1;
      if (addr % size != 0) return Fault::kMisaligned;
      for (unsigned byte = 0; byte < size; ++byte) {
        if (!byte_in_range(addr + byte)) return Fault::kRange;
      }
    } else if (op1 == kVld || op1 == kVst) {
      const uint32_t addr = base1 + sign_extend(field(syl1, 12, 0), 13);
      for (unsigned byte = 0; byte < kVecBytes; ++byte) {
        if (mask_bit(mask1, byte) && exec_bit(s.exec, byte / 4) && !byte_in_range(addr + byte)) return Fault::kRange;
      }
    } else if (op1 == kVldg || op1 == kVsts) {
      Fault fault = Fault::kNone;
      for (unsigned lane = 0; lane < kNumLanes; ++lane) {
        if (!mask_bit(mask1, 4 * lane) || !exec_bit(s.exec, lane)) continue;
        const uint32_t addr = base1 + get_lane(index1, lane);
        if (addr % 4 != 0) return Fault::kMisaligned;
        for (unsigned byte = 0; byte < 4; ++byte) {
          if (!byte_in_range(addr + byte)) fault = Fault::kRange;
        }
      }
      return fault;
    } else if (field1) {
      if (!field_in_range(syl1, field_base1, mask1, s.exec, config_.dmem_bytes)) return Fault::kRange;
    }
    return Fault::kNone;
  };

  const uint32_t start3 = s.sreg(field(syl3, 20, 16));
  const uint32_t length3 = s.sreg(field(syl3, 15, 11));
  const uint32_t distance3 = s.sreg(field(syl3, 10, 6));
  const unsigned blocks3 = field(syl3, 3, 0);
  auto guard_check = [&]() -> Fault {
    if (blocks3 == 0 || blocks3 > kMaxGuardBlocks) return Fault::kCommand;
    if (length3 == 0 || length3 > kMaxCommandLength || distance3 < length3) return Fault::kCommand;
    if (crc_width == 0 || crc_width > 64) return Fault::kCommand;

    // Form the end of the last block on 64 bits, where it cannot wrap
    const uint64_t end = uint64_t{start3} + uint64_t{blocks3 - 1} * distance3 + length3;
    return end > config_.dmem_bytes ? Fault::kRange : Fault::kNone;
  };
  auto slot3_check = [&]() -> Fault {
    if (op3 == kGuard) return guard_check();
    if (op3 != kCommand) return Fault::kNone;
    const bool uses_crc = mode == kModeCrc || mode == kModeBoth;
    if (length3 > kMaxCommandLength) return Fault::kCommand;
    if (uses_crc && (crc_width == 0 || crc_width > 64)) return Fault::kCommand;
    if (mode == kModeBoth && crc_width > 32) return Fault::kCommand;
    if (command_results(mode, crc_width) == 2 && rd3 + 1 >= kNumSregs) return Fault::kCommand;
    if (uint64_t{start3} + length3 > config_.dmem_bytes) return Fault::kRange;
    return Fault::kNone;
  };

  // Record the fault of the lowest faulting slot
  for (unsigned slot = 0; slot < 4; ++slot) {
    Fault fault = Fault::kNone;
    if (slots[slot].illegal) {
      fault = Fault::kIllegal;
    } else if (conflict(slot)) {
      fault = Fault::kConflict;
    } else if (slot == 0) {
      fault = slot0_check();
    } else if (slot == 1) {
      fault = slot1_check();
    } else if (slot == 3) {
      fault = slot3_check();
    }
    if (fault != Fault::kNone) {
      result.fault = fault;
      result.fault_slot = static_cast<uint8_t>(slot);
      return result;
    }
  }

  // Slot 0: scalar ALU, control and lanes
  std::vector<RegWrite>& writes = result.writes;
  uint16_t next_pc = (pc + 1) & kPcMask;
  bool popped_by_break = false;
  auto loop_stack = s.loops;
  unsigned loop_depth = s.loop_depth;
  uint16_t exec_next = s.exec;
  DivergenceStack divergence = s.divergence;
  {
    const unsigned rd = field(syl0, 25, 21);
    const uint32_t a = s.sreg(field(syl0, 20, 16));
    const uint32_t b = s.sreg(field(syl0, 15, 11));
    const uint32_t rs = s.sreg(rd);
    const uint32_t imm = field(syl0, 15, 0);
    const uint32_t simm = sign_extend(imm, 16);
    const uint16_t target = (pc + sign_extend(field(syl0, 14, 0), 15)) & kPcMask;
    const uint64_t mk = s.mreg(field(syl0, 23, 21));
    bool has_value = true;
    uint32_t value = 0;
    bool taken = false;

    auto any_lane = [&]() {
      for (unsigned lane = 0; lane < kNumLanes; ++lane) {
        if (exec_bit(s.exec, lane) && mask_bit(mk, 4 * lane)) return true;
      }
      return false;
    };
    auto all_lanes = [&]() {
      for (unsigned lane = 0; lane < kNumLanes; ++lane) {
        if (exec_bit(s.exec, lane) && !mask_bit(mk, 4 * lane)) return false;
      }
      return true;
    };

    switch (op0) {
      case kAlu: value = alu(field(syl0, 3, 0), a, b); break;
      case kAddi: value = a + simm; break;
      case kAndi: value = a & imm; break;
      case kOri: value = a | imm; break;
      case kXori: value = a ^ imm; break;
      case kSlli: value = a << field(syl0, 4, 0); break;
      case kSrli: value = a >> field(syl0, 4, 0); break;
      case kSrai: value = static_cast<uint32_t>(static_cast<int32_t>(a) >> field(syl0, 4, 0)); break;
      case kSlti: value = static_cast<int32_t>(a) < static_cast<int32_t>(simm) ? 1 : 0; break;
      case kSltiu: value = a < simm ? 1 : 0; break;
      case kLui: value = imm << 16; break;
      case kJal: value = (pc + 1) & kPcMask; break;
      case kDbrd: value = s.db_h2c; break;
      case kExget: value = s.exec; break;
      default: has_value = false; break;
    }
    if (has_value && rd != 0) writes.push_back(scalar_write(rd, value));

    switch (op0) {
      case kBeq: taken = rs == a; break;
      case kBne: taken = rs != a; break;
      case kBlt: taken = static_cast<int32_t>(rs) < static_cast<int32_t>(a); break;
      case kBge: taken = static_cast<int32_t>(rs) >= static_cast<int32_t>(a); break;
      case kBltu: taken = rs < a; break;
      case kBgeu: taken = rs >= a; break;
      case kBany: taken = any_lane(); break;
      case kBall: taken = all_lanes(); break;
      case kJmp:
      case kJal: taken = true; break;
      case kJr: next_pc = a & kPcMask; break;
      case kLoop:
      case kLoopImm: {
        const uint32_t count = op0 == kLoop ? a : field(syl0, 25, 12);
        const unsigned end_offset = field(syl0, 11, 0);
        if (count == 0) {
          next_pc = (pc + end_offset + 1) & kPcMask;
        } else {
          loop_stack[1] = loop_stack[0];
          loop_stack[0] = LoopEntry{static_cast<uint16_t>(next_pc), static_cast<uint16_t>((pc + end_offset) & kPcMask),
                                    count};
          ++loop_depth;
        }
        break;
      }
      case kLbrk:
        if (loop_depth > 0) {
          loop_stack[0] = loop_stack[1];
          loop_stack[1] = LoopEntry{};
          --loop_depth;
          popped_by_break = at_loop_end;
        }
        break;
      case kHalt: result.halt = true; break;
      case kDbclr: result.db_clr = a; break;
      case kDbset: result.db_set = a; break;
      case kExset: {
        exec_next = 0;
        for (unsigned lane = 0; lane < kNumLanes; ++lane) exec_next |= uint16_t(mask_bit(mk, 4 * lane) << lane);
        break;
      }
      case kExsetr: exec_next = static_cast<uint16_t>(a); break;
      case kDbany:
      case kDball: {
        const DivergentOutcome outcome = divergent_branch(divergence, syl0, pc, s.exec, mk);
        divergence = outcome.stack;
        exec_next = outcome.exec;
        next_pc = outcome.next_pc;
        break;
      }
      case kDpop:
        exec_next = divergence.entries[divergence.depth - 1].restore;
        divergence.entries[--divergence.depth] = DivEntry{};
        break;
      default: break;
    }
    if (taken) next_pc = target;

    // Close the innermost loop's iteration at its end bundle
    if (at_loop_end && !popped_by_break) {
      if (loop_stack[0].count > 1) {
        --loop_stack[0].count;
        next_pc = loop_stack[0].start;
      } else {
        loop_stack[0] = loop_stack[1];
        loop_stack[1] = LoopEntry{};
        --loop_depth;
      }
    }
  }

  // Slot 1: load-store, performed before the slot-3 command reads memory
  {
    const unsigned rd = field(syl1, 25, 21);
    const uint32_t data = s.sreg(rd);
    if (op1 >= kLb && op1 <= kSw) {
      const uint32_t addr = base1 + sign_extend(field(syl1, 15, 0), 16);
      uint32_t word = 0;
      switch (op1) {
        case kLb: word = sign_extend(dmem_[addr], 8); break;
        case kLbu: word = dmem_[addr]; break;
        case kLh: word = sign_extend(dmem_[addr] | (dmem_[addr + 1] << 8), 16); break;
        case kLhu: word = dmem_[addr] | (dmem_[addr + 1] << 8); break;
        case kLw:
          for (unsigned byte = 0; byte < 4; ++byte) word |= uint32_t{dmem_[addr + byte]} << (8 * byte);
          break;
        default: {
          const unsigned size = op1 == kSb ? 1 : op1 == kSh ? 2 : 4;
          for (unsigned byte = 0; byte < size; ++byte) dmem_[addr + byte] = static_cast<uint8_t>(data >> (8 * byte));
          break;
        }
      }
      if (op1 <= kLw && rd != 0) writes.push_back(scalar_write(rd, word));
    } else if (op1 == kVld || op1 == kVst) {
      const uint32_t addr = base1 + sign_extend(field(syl1, 12, 0), 13);
      Vec value = s.vregs[rd];
      for (unsigned byte = 0; byte < kVecBytes; ++byte) {
        if (!mask_bit(mask1, byte) || !exec_bit(s.exec, byte / 4)) continue;
        const uint32_t location = addr + byte;
        if (op1 == kVld) {
          value[byte] = dmem_[location];
        } else {
          dmem_[location] = value[byte];
        }
      }
      if (op1 == kVld) writes.push_back(vector_write(rd, value));
    } else if (op1 == kVldg || op1 == kVsts) {
      Vec value = s.vregs[rd];
      for (unsigned lane = 0; lane < kNumLanes; ++lane) {
        if (!mask_bit(mask1, 4 * lane) || !exec_bit(s.exec, lane)) continue;
        const uint32_t addr = base1 + get_lane(index1, lane);
        for (unsigned byte = 0; byte < 4; ++byte) {
          if (op1 == kVldg) {
            value[4 * lane + byte] = dmem_[addr + byte];
          } else {
            dmem_[addr + byte] = value[4 * lane + byte];
          }
        }
      }
      if (op1 == kVldg) writes.push_back(vector_write(rd, value));
    } else if (op1 == kVxtr) {
      Vec value = s.vregs[rd];
      field_extract(syl1, field_base1, mask1, s.exec, dmem_, &value);
      writes.push_back(vector_write(rd, value));
    } else if (op1 == kVins) {
      field_insert(syl1, field_base1, s.vregs[rd], mask1, s.exec, &dmem_);
    } else if (dma_opcode(op1)) {
      dma_execute(*dma_, dma_in, &dmem_, &writes);
    }
  }

  // Slot 1: packet queue
  if (PacketQueue::known(op1)) {
    Vec value = s.vregs[field(syl1, 25, 21)];
    packet_->execute(syl1, s.vregs[field(syl1, 20, 16)], s.vregs[field(syl1, 15, 11)], mask1, s.exec, &value);
    if (PacketQueue::writes_vd(op1)) writes.push_back(vector_write(field(syl1, 25, 21), value));
  }

  // Slot 2: vector ALU and permute
  if (op2 != 0) {
    VectorOperands in{};
    in.syllable = syl2;
    in.vd = s.vregs[field(syl2, 25, 21)];
    in.va = s.vregs[field(syl2, 20, 16)];
    in.vb = s.vregs[field(syl2, 15, 11)];
    in.md = s.mreg(field(syl2, 23, 21));
    in.ma = s.mreg(field(syl2, 18, 16));
    in.mb = s.mreg(field(syl2, 13, 11));
    in.mk = s.mreg(field(syl2, 10, 8));
    in.ra = s.sreg(field(syl2, 20, 16));
    in.rc = s.sreg(field(syl2, 4, 0));
    in.exec = s.exec;
    RegWrite write{};
    if (vector_execute(in, &write)) writes.push_back(write);
  }

  // Slot 3: CRC, checksum, context, incremental update and guards
  bool context_write = false;
  uint64_t context_value = 0;
  if (op3 == kCommand) {
    const uint8_t* region = dmem_.data() + start3;
    const bool zero = field(syl3, 1, 1) != 0;
    const uint32_t seed = s.sreg(field(syl3, 10, 6));
    uint64_t crc = 0;
    if (mode != kModeChecksum) {
      crc = crc_bitwise(crc_width, s.contexts[ctx][1], crc_reflect, s.contexts[ctx][2], s.contexts[ctx][3], region,
                        length3);
    }
    const uint32_t checksum = mode != kModeCrc ? inet_checksum(region, length3, seed, zero) : 0;
    uint32_t first = 0;
    uint32_t second = 0;
    if (mode == kModeCrc) {
      first = static_cast<uint32_t>(crc);
      second = static_cast<uint32_t>(crc >> 32);
    } else if (mode == kModeChecksum) {
      first = checksum;
    } else {
      first = static_cast<uint32_t>(crc);
      second = checksum;
    }
    if (rd3 != 0) writes.push_back(scalar_write(rd3, first));
    if (command_results(mode, crc_width) == 2) writes.push_back(scalar_write(rd3 + 1, second));
  } else if (op3 == kContext) {
    context_write = true;
    context_value = (uint64_t{s.sreg(field(syl3, 15, 11))} << 32) | s.sreg(field(syl3, 20, 16));
  } else if (op3 == kVcupd) {
    const Vec& fields = s.vregs[field(syl3, 20, 16)];
    const uint64_t mk = s.mreg(field(syl3, 10, 8));
    Vec value = s.vregs[rd3];
    for (unsigned lane = 0; lane < kNumLanes; ++lane) {
      if (!exec_bit(s.exec, lane) || !mask_bit(mk, 4 * lane)) continue;
      const uint32_t old_lane = get_lane(value, lane);
      const uint32_t change = get_lane(fields, lane);
      const uint16_t updated = checksum_update(static_cast<uint16_t>(old_lane), static_cast<uint16_t>(change),
                                               static_cast<uint16_t>(change >> 16));
      set_lane(value, lane, (old_lane & 0xFFFF0000u) | updated);
    }
    writes.push_back(vector_write(rd3, value));
  } else if (op3 == kGuard) {
    // Place each block CRC big-endian in the first bytes of its element
    const unsigned crc_bytes = (crc_width + 7) / 8;
    Vec value{};
    for (unsigned block = 0; block < blocks3; ++block) {
      const uint8_t* data = dmem_.data() + start3 + uint64_t{block} * distance3;
      const uint64_t crc = crc_bitwise(crc_width, s.contexts[ctx][1], crc_reflect, s.contexts[ctx][2],
                                       s.contexts[ctx][3], data, length3);
      for (unsigned byte = 0; byte < crc_bytes; ++byte) {
        value[kGuardElementBytes * block + byte] = static_cast<uint8_t>(crc >> (8 * (crc_bytes - 1 - byte)));
      }
    }
    writes.push_back(vector_write(rd3, value));
  }

  // Commit registers and the rest of the state
  for (const RegWrite& write : writes) {
    switch (write.kind) {
      case RegWrite::Kind::kScalar: s.sregs[write.idx] = write.scalar; break;
      case RegWrite::Kind::kVector: s.vregs[write.idx] = write.vec; break;
      case RegWrite::Kind::kMask: s.mregs[write.idx] = write.mask; break;
    }
  }
  if (context_write) s.contexts[ctx][field(syl3, 24, 21)] = context_value;
  s.exec = exec_next;
  s.loops = loop_stack;
  s.loop_depth = loop_depth;
  s.db_h2c &= ~result.db_clr;
  s.db_c2h |= result.db_set;
  s.divergence = divergence;
  s.pc = next_pc;
  result.next_pc = next_pc;
  return result;
}

}  // namespace bmt
