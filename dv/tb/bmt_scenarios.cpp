// Top-level test scenarios

#include "bmt_scenarios.h"

#include "bmt_dma_host.h"
#include "bmt_fwd_scenarios.h"
#include "bmt_job_scenarios.h"
#include "bmt_job_traffic.h"
#include "bmt_pkt_scenarios.h"
#include "bmt_queue_scenarios.h"
#include "bmt_reset_scenarios.h"
#include "bmt_window_scenarios.h"

#include <algorithm>
#include <functional>
#include <iostream>
#include <map>

namespace bmt_tb {

namespace {

void start(Testbench& tb, const Program& program) {
  tb.block_reset();
  tb.setup(program);
}

// Resume at a given PC after a fault or halt, when the source asks for it
void resume_if_asked(Testbench& tb, const Program& program) {
  auto resume = program.directive("resume");
  if (resume.empty()) return;
  tb.reg_write(reg::kPc, parse_number(resume[0]));
  tb.model.set_pc(static_cast<uint16_t>(parse_number(resume[0])));
  tb.run();
  tb.expect_reg(reg::kFault, 1ull << 31, 0, "RUN clears FAULT.valid");
  tb.finish(program, "halt");
}

void scenario_program(Testbench& tb, const Program& program) {
  start(tb, program);
  tb.run();
  tb.finish(program);
  resume_if_asked(tb, program);
}

// Single-step to the end: every STEP commits one bundle and halts again
void scenario_step(Testbench& tb, const Program& program) {
  start(tb, program);
  unsigned limit = static_cast<unsigned>(program.number("steps", 5000));
  for (unsigned count = 0; count < limit; ++count) {
    uint64_t commits = tb.lockstep.commits + tb.lockstep.faults;
    uint16_t pc = tb.model.pc();
    tb.step();
    uint64_t value = tb.wait_halted();
    tb.tick(2);
    uint64_t done = tb.lockstep.commits + tb.lockstep.faults - commits;
    check(done == 1, "STEP at PC " + std::to_string(pc) + " ran " + std::to_string(done) + " bundles");
    uint64_t design_pc = tb.reg_read(reg::kPc) & 0xFFF;
    check(design_pc == tb.model.pc(), "after STEP the design is at PC " + std::to_string(design_pc) +
                                          ", model at " + std::to_string(tb.model.pc()));

    // A step stops before the reconvergence steps at the next PC
    if (uses_divergence(program.bundles)) {
      tb.reg_write(reg::kDbgSel, 3);
      uint64_t exec = tb.reg_read(reg::kDbgData) & 0xFFFF;
      uint64_t depth = tb.read_div(kDivDepthIndex);
      check(exec == tb.model.exec() && depth == tb.model.div_depth(),
            "after STEP at PC " + std::to_string(pc) + " the design has EXEC " + hex(exec, 4) + " and depth " +
                std::to_string(depth) + ", model " + hex(tb.model.exec(), 4) + " and " +
                std::to_string(tb.model.div_depth()));
    }
    if (!tb.lockstep.last_halt && !tb.lockstep.last_fault) {
      uint64_t causes = tb.reg_read(reg::kIrqStatus);
      check(causes & 8, "IRQ_STATUS lacks the halt cause after a STEP ended");
      tb.reg_write(reg::kIrqStatus, 8);
    }
    if (tb.lockstep.last_halt || tb.lockstep.last_fault) {
      check(((value & status::kFaulted) != 0) == tb.lockstep.last_fault, "STATUS.FAULTED after STEP");
      break;
    }
  }
  tb.finish(program);
}

// Whole state at a stop inside divergent code, and the depth bound a test sets
void check_stopped_state(Testbench& tb, const Program& program, const std::string& when) {
  tb.compare_debug_state();
  unsigned max_depth = static_cast<unsigned>(program.number("max_depth", bmt::kDivDepth));
  unsigned min_depth = static_cast<unsigned>(program.number("min_depth", 0));
  check(tb.model.div_depth() <= max_depth && tb.model.div_depth() >= min_depth,
        when + ": stack depth " + std::to_string(tb.model.div_depth()) + ", " + std::to_string(min_depth) + " to " +
            std::to_string(max_depth) + " expected");
}

// Breakpoints: halt before the PC, then RUN executes it and goes on
void scenario_breakpoint(Testbench& tb, const Program& program) {
  start(tb, program);
  std::vector<std::pair<unsigned, uint16_t>> points;
  for (auto it = program.directives.equal_range("bp"); it.first != it.second; ++it.first) {
    const auto& args = it.first->second;
    check(args.size() == 2, "testbench: ;! bp needs an index and a PC");
    unsigned index = static_cast<unsigned>(parse_number(args[0]));
    uint16_t pc = static_cast<uint16_t>(parse_number(args[1]));
    points.emplace_back(index, pc);
    tb.reg_write(index ? reg::kBp1 : reg::kBp0, pc | 1u << 16);
    tb.expect_reg(index ? reg::kBp1 : reg::kBp0, 0x10FFF, pc | 1u << 16, "breakpoint register reads back");
  }
  check(!points.empty(), "testbench: breakpoint scenario without ;! bp");
  unsigned hits_wanted = static_cast<unsigned>(program.number("bp_hits", 3));
  unsigned hits = 0;
  for (unsigned round = 0; round < 200; ++round) {
    tb.run();
    uint64_t value = tb.wait_halted();
    tb.tick(2);
    if (tb.lockstep.last_halt || tb.lockstep.last_fault) break;
    tb.sync_reconvergence("breakpoint halt");
    uint16_t pc = tb.model.pc();
    auto match = std::find_if(points.begin(), points.end(), [&](auto& p) { return p.second == pc; });
    check(match != points.end(), "core halted at PC " + std::to_string(pc) + " with no breakpoint there");
    check(value & status::kBpHit, "STATUS.BP_HIT clear after a breakpoint halt (STATUS " + hex(value, 2) + ")");
    check(((value >> 6) & 3) == match->first, "STATUS reports breakpoint " + std::to_string((value >> 6) & 3) +
                                                   ", PC " + std::to_string(pc) + " is breakpoint " +
                                                   std::to_string(match->first));
    uint64_t design_pc = tb.reg_read(reg::kPc) & 0xFFF;
    check(design_pc == pc, "breakpoint halt: design PC " + std::to_string(design_pc) + ", model PC " + std::to_string(pc));
    uint64_t causes = tb.reg_read(reg::kIrqStatus);
    check(causes & 4, "IRQ_STATUS lacks the breakpoint cause");
    if (hits == 0) check_each_cause(tb, causes, "at a breakpoint");
    tb.reg_write(reg::kIrqStatus, 4);
    if (uses_divergence(program.bundles)) check_stopped_state(tb, program, "breakpoint at PC " + std::to_string(pc));
    if (++hits == hits_wanted) {
      tb.reg_write(reg::kBp0, 0);
      tb.reg_write(reg::kBp1, 0);
    }
  }
  check(hits >= std::min<unsigned>(hits_wanted, 1), "no breakpoint was hit");
  tb.finish(program);
}

// After CTRL.HALT was answered issue has stopped, the results land and the PC agrees
void settle_after_halt(Testbench& tb, uint64_t commits, uint64_t halt_cycle) {
  tb.wait_halted();
  tb.tick(4);
  // A bundle issued as the halt took effect still commits at the end of EX1,
  // one stage later, so one commit in the next two cycles is allowed.
  uint64_t late = tb.lockstep.commits - commits;
  check(late == 0 || (late == 1 && tb.lockstep.last_commit_cycle <= halt_cycle + 2), std::to_string(late) +
                                            " bundles committed after CTRL.HALT was answered, the last at cycle " +
                                            std::to_string(tb.lockstep.last_commit_cycle) + ", halt answered at cycle " +
                                            std::to_string(halt_cycle));
  std::string undrained = tb.lockstep.undrained();
  check(undrained.empty(), "results still missing once BUSY cleared:" + undrained);
  tb.sync_reconvergence("host halt");
  uint64_t pc = tb.reg_read(reg::kPc) & 0xFFF;
  check(pc == tb.model.pc(), "halted at PC " + std::to_string(pc) + ", model at " + std::to_string(tb.model.pc()));
}

// Halt while long work is in flight: HALTED at once, BUSY until the results land
void scenario_halt_busy(Testbench& tb, const Program& program) {
  start(tb, program);
  tb.run();
  uint64_t delay = program.number("halt_after", 40);
  tb.tick(static_cast<unsigned>(delay));
  tb.halt();
  uint64_t halt_cycle = tb.cycle();
  uint64_t commits = tb.lockstep.commits;
  uint64_t value = tb.reg_read(reg::kStatus);
  check(value & status::kHalted, "STATUS.HALTED clear right after CTRL.HALT (STATUS " + hex(value, 2) + ")");
  check(value & status::kBusy, "STATUS.BUSY clear right after CTRL.HALT with work in flight (STATUS " + hex(value, 2) + ")");

  // Debug read of a register whose result is still pending
  auto pending = program.directive("pending");
  if (!pending.empty()) {
    unsigned idx = static_cast<unsigned>(parse_number(pending[0]));
    tb.reg_write(reg::kDbgSel, 0 | idx << 8);
    uint64_t seen = tb.reg_read(reg::kDbgData);
    check((seen & 0xFFFFFFFF) == tb.model.sreg(idx), "debug read of pending r" + std::to_string(idx) + ": design " +
                                                         hex(seen, 8) + ", model " + hex(tb.model.sreg(idx), 8));
  }
  settle_after_halt(tb, commits, halt_cycle);
  tb.run();
  tb.finish(program);
}

// Halt at random moments and resume until the program ends
void scenario_halt_resume(Testbench& tb, const Program& program) {
  start(tb, program);
  for (unsigned round = 0; round < 1000; ++round) {
    tb.run();
    tb.tick(5 + tb.rng.below(60));
    tb.halt();
    uint64_t halt_cycle = tb.cycle();
    uint64_t commits = tb.lockstep.commits;
    uint64_t value = tb.reg_read(reg::kStatus);
    check(value & status::kHalted, "STATUS.HALTED clear right after CTRL.HALT (STATUS " + hex(value, 2) + ")");
    settle_after_halt(tb, commits, halt_cycle);
    if (tb.lockstep.last_halt || tb.lockstep.last_fault) break;
  }
  tb.finish(program);
}

// Debug access: compare all state, write registers, resume and use them
void scenario_debug(Testbench& tb, const Program& program) {
  start(tb, program);

  // Instruction memory reads back as loaded
  auto image = tb.aperture_read(kImemSelect, 2 * program.bundles.size());
  auto loaded = bundle_words(program.bundles);
  for (size_t index = 0; index < loaded.size(); ++index) {
    check(image[index] == loaded[index], "instruction memory word " + std::to_string(index) + " reads " +
                                             hex(image[index], 16) + ", loaded " + hex(loaded[index], 16));
  }
  tb.run();
  tb.finish(program);
  tb.compare_debug_state();

  // Writes through debug access, mirrored into the model
  for (unsigned idx = 1; idx < 32; idx += 3) {
    uint32_t value = static_cast<uint32_t>(tb.rng.next());
    tb.reg_write(reg::kDbgSel, 0 | idx << 8);
    tb.reg_write(reg::kDbgData, value);
    tb.model.set_sreg(idx, value);
  }
  for (unsigned idx = 1; idx < 8; idx += 2) {
    uint64_t value = tb.rng.next();
    tb.reg_write(reg::kDbgSel, 2 | idx << 8);
    tb.reg_write(reg::kDbgData, value);
    tb.model.set_mreg(idx, value);
    tb.lockstep.set_mask_shadow(idx, value);
  }
  for (unsigned idx = 0; idx < 32; idx += 5) {
    bmt::Vec vec = tb.model.vreg(idx);
    for (unsigned word = 0; word < 8; ++word) {
      uint64_t value = tb.rng.next();
      tb.reg_write(reg::kDbgSel, 1 | idx << 8 | word << 16);
      tb.reg_write(reg::kDbgData, value);
      for (unsigned byte = 0; byte < 8; ++byte) vec[8 * word + byte] = static_cast<uint8_t>(value >> (8 * byte));
    }
    tb.model.set_vreg(idx, vec);
    tb.lockstep.forget_vector(idx);
    for (unsigned word = 0; word < 8; ++word) {
      tb.reg_write(reg::kDbgSel, 1 | idx << 8 | word << 16);
      uint64_t seen = tb.reg_read(reg::kDbgData);
      uint64_t expect = 0;
      for (unsigned byte = 0; byte < 8; ++byte) expect |= uint64_t(vec[8 * word + byte]) << (8 * byte);
      check(seen == expect, "debug read back v" + std::to_string(idx) + " word " + std::to_string(word) + ": " +
                                hex(seen, 16) + ", written " + hex(expect, 16));
    }
  }
  uint16_t exec = static_cast<uint16_t>(tb.rng.next() | 1);
  tb.reg_write(reg::kDbgSel, 3);
  tb.reg_write(reg::kDbgData, exec);
  tb.model.set_exec(exec);
  tb.compare_debug_state();

  // Debug data access while running gets SLVERR
  auto resume = program.directive("resume");
  check(!resume.empty(), "testbench: debug scenario needs ;! resume");
  uint16_t pc = static_cast<uint16_t>(parse_number(resume[0]));
  tb.reg_write(reg::kDbgSel, 5);
  tb.reg_write(reg::kDbgData, pc);
  tb.model.set_pc(pc);
  tb.run();
  uint8_t resp = 0;
  tb.reg_read(reg::kDbgData, &resp);
  bool still_running = !(tb.reg_read(reg::kStatus) & status::kHalted);
  if (still_running) check(resp == kRespSlvErr, "DBG_DATA read while running answered OKAY");
  tb.finish(program, "halt");
}

// Mask class with an index above 7 while halted: SLVERR, a read of zero, and no change
void scenario_debug_mask_range(Testbench& tb, const Program& program) {
  start(tb, program);
  tb.run();
  tb.finish(program);
  tb.compare_debug_state();
  unsigned refused = 0;
  for (unsigned index : {8u, 9u, 15u, 16u, 31u}) {
    const uint64_t value = tb.rng.next() | 1;
    tb.reg_write(reg::kDbgSel, 2 | index << 8);
    uint8_t resp = 0;
    const uint64_t seen = tb.reg_read(reg::kDbgData, &resp);
    check(resp == kRespSlvErr && seen == 0, "DBG_DATA read of mask index " + std::to_string(index) + " answered " +
                                                std::to_string(resp) + " with " + hex(seen, 16) +
                                                ", SLVERR with zero expected");
    tb.reg_write(reg::kDbgData, value, 0xFF, &resp);
    check(resp == kRespSlvErr, "DBG_DATA write of mask index " + std::to_string(index) + " answered " +
                                   std::to_string(resp) + ", SLVERR expected");
    const uint64_t again = tb.reg_read(reg::kDbgData, &resp);
    check(resp == kRespSlvErr && again == 0, "DBG_DATA read of mask index " + std::to_string(index) +
                                                 " after the refused write answered " + std::to_string(resp) +
                                                 " with " + hex(again, 16));
    refused += 2;
  }

  // Masks 0 to 7 still answer OKAY and are unchanged by the refused writes
  for (unsigned index = 0; index < 8; ++index) {
    tb.reg_write(reg::kDbgSel, 2 | index << 8);
    uint8_t resp = 0;
    tb.reg_read(reg::kDbgData, &resp);
    check(resp == 0, "DBG_DATA read of mask index " + std::to_string(index) + " answered " + std::to_string(resp));
  }
  tb.compare_debug_state();
  std::cout << "  " << refused << " mask accesses above index 7 answered SLVERR" << std::endl;
}

// Several halt bundles: compare the whole state at each and resume
void scenario_halts(Testbench& tb, const Program& program) {
  start(tb, program);
  unsigned halts = static_cast<unsigned>(program.number("halts", 2));
  for (unsigned round = 1; round < halts; ++round) {
    tb.run();
    tb.wait_halted();
    tb.tick(4);
    check(tb.lockstep.last_halt, "halt " + std::to_string(round) + " of " + std::to_string(halts) +
                                     ": the core stopped without a halt bundle at PC " + std::to_string(tb.model.pc()));
    std::string pending = tb.lockstep.undrained();
    check(pending.empty(), "register writes expected but never seen:" + pending);
    check_stopped_state(tb, program, "halt " + std::to_string(round));
    std::cout << "  halt " << round << " at PC " << tb.model.pc() << ", stack depth " << tb.model.div_depth()
              << ", EXEC " << hex(tb.model.exec(), 4) << "\n";
  }
  tb.run();
  tb.finish(program);
}

// Read and write the divergence stack while halted inside divergent code
void scenario_div_debug(Testbench& tb, const Program& program) {
  start(tb, program);
  tb.run();
  tb.wait_halted();
  tb.tick(4);
  check(tb.lockstep.last_halt, "the program did not stop on its first halt");
  check(tb.model.div_depth() >= 2, "testbench: the first halt must be at stack depth 2 or more");
  tb.compare_debug_state();

  // Indices past the depth read zero and ignore writes, index 9 and up too
  unsigned depth = tb.model.div_depth();
  tb.write_div(depth, 0x1234567800008123ull);
  check(tb.read_div(depth) == 0, "a write to stack index " + std::to_string(depth) + " at depth " +
                                     std::to_string(depth) + " was kept");
  tb.write_div(9, ~0ull);
  check(tb.read_div(9) == 0, "stack index 9 does not read zero");
  tb.write_div(kDivDepthIndex, 9);
  tb.compare_divergence("after a depth write of 9");

  // Raise the depth by one, lower it again, and rewrite every field
  tb.write_div(kDivDepthIndex, depth + 1);
  tb.model.set_div_depth(depth + 1);
  tb.compare_divergence("after raising the depth");
  tb.write_div(kDivDepthIndex, depth);
  tb.model.set_div_depth(depth);
  tb.compare_divergence("after lowering the depth");
  for (unsigned level = 0; level < depth; ++level) {
    bmt::DivEntry entry = tb.model.div_entry(level);
    uint64_t word = div_entry_word(entry) ^ (0x5A5Aull << 32) ^ 0x0000000000000ABCull;
    tb.write_div(level, word | 0x7000);
    check((tb.read_div(level) & ~0x7000ull) == (word & ~(entry.has_path ? 0ull : 0xFFFF0FFF0000ull)),
          "stack entry " + std::to_string(level) + " does not read back as written");
    tb.write_div(level, div_entry_word(entry));
  }

  // Give the top entry a restore mask of lanes 0 to 7 and resume with it
  bmt::DivEntry top = tb.model.div_entry(0);
  top.restore = 0x00FF;
  tb.write_div(0, div_entry_word(top));
  tb.model.set_div_entry(0, top);
  tb.compare_debug_state();
  tb.run();
  tb.finish(program);
}

// Core reset in the middle of divergent code, then RUN in the first cycle after it
void scenario_core_reset_div(Testbench& tb, const Program& program) {
  start(tb, program);
  tb.run();
  tb.tick(static_cast<unsigned>(program.number("reset_after", 120)));
  check(tb.model.div_depth() > 0 || tb.model.issue_pc() != 0, "testbench: the reset lands before divergent code");
  std::cout << "  core reset at model PC " << tb.model.pc() << ", stack depth " << tb.model.div_depth() << "\n";
  core_reset_then_run(tb);
  tb.finish(program);
  tb.compare_debug_state();
}

// Doorbells both ways, and an aperture read after dbset sees the stores
void scenario_doorbell(Testbench& tb, const Program& program) {
  start(tb, program);
  check(!program.checks.empty(), "testbench: doorbell scenario needs ;! check");
  const auto& region = program.checks.front();
  tb.reg_write(reg::kIrqEnable, 1);
  tb.reg_write(reg::kRptr, region.addr);
  tb.tick(40);
  tb.run();
  unsigned rounds = static_cast<unsigned>(program.number("rounds", 2));
  for (unsigned round = 0; round < rounds; ++round) {
    tb.tick(30 + tb.rng.below(60));
    tb.reg_write(reg::kDbH2c, 1u << round);
    uint64_t start_cycle = tb.cycle();
    uint64_t c2h = 0;
    while (((c2h = tb.reg_read(reg::kDbC2h)) & (1u << round)) == 0) {
      check(tb.cycle() - start_cycle < 20000, "DB_C2H bit " + std::to_string(round) + " never set");
    }
    tb.tick(2);
    check(tb.out.irq, "irq low with DB_C2H " + hex(c2h, 8) + " and the doorbell cause enabled");
    check(tb.model.db_c2h() & (1u << round), "model has not set DB_C2H bit " + std::to_string(round) +
                                                 " when the design has");

    // The read buffer was filled before the stores, dbset discarded it
    uint32_t words = region.len / 8;
    uint32_t addr = region.addr + round * region.len;
    auto data = tb.aperture_read(addr, words, round != 0);
    tb.expect_model_bytes(data, addr, "aperture read after dbset");
    tb.reg_write(reg::kDbC2h, 1u << round);
    tb.tick(2);
    c2h = tb.reg_read(reg::kDbC2h);
    check((c2h & (1u << round)) == 0, "DB_C2H bit stays set after writing one");
  }
  tb.finish(program);
}

// Posted aperture writes, then RUN and a doorbell, all without waiting
void scenario_dr05(Testbench& tb, const Program& program) {
  tb.block_reset();
  tb.expect_reg(reg::kStatus, status::kHalted, status::kHalted, "after reset the core is halted");

  // Put a different program in place first
  std::vector<bmt::Bundle> stale(program.bundles.size(), bmt::Bundle{0x20u << 26, 0, 0, 0});
  tb.aperture_write(kImemSelect, bundle_words(stale));
  for (const auto& region : program.data) {
    std::vector<uint64_t> zeros(region.len / 8, 0);
    tb.aperture_write(region.addr, zeros);
  }

  // Queue everything back to back
  std::vector<TxnPtr> txns;
  txns.push_back(tb.host.write(reg::kWptr, {kImemSelect}, {0xFF}));
  for (size_t index = 0; index < program.bundles.size(); ++index) {
    tb.model.write_imem(static_cast<uint16_t>(index), program.bundles[index]);
  }
  for (auto& txn : tb.aperture_write_start(bundle_words(program.bundles))) txns.push_back(txn);
  for (const auto& region : program.data) {
    auto bytes = tb.fill_bytes(region);
    tb.model.write_dmem(region.addr, bytes.data(), bytes.size());
    txns.push_back(tb.host.write(reg::kWptr, {region.addr}, {0xFF}));
    for (auto& txn : tb.aperture_write_start(bytes_to_words(bytes))) txns.push_back(txn);
  }
  txns.push_back(tb.host.write(reg::kPc, {0}, {0xFF}));
  txns.push_back(tb.host.write(reg::kCtrl, {ctrl::kRun}, {0xFF}));
  for (auto& txn : txns) {
    tb.wait(txn, "posted write");
    check(txn->all_okay(), "posted write to " + hex(txn->addr, 4) + " got SLVERR");
  }
  tb.lockstep.last_commit_cycle = tb.cycle();
  tb.set_running(true);
  tb.finish(program);
}

// Register map: ID, read-only and write-only behaviour, strobes, bursts
void scenario_host_regs(Testbench& tb, const Program&) {
  tb.block_reset();
  uint64_t id = tb.reg_read(reg::kId);
  check((id & 0xFFFFFFFF) == 0x424D5444, "ID bits 31:0 read " + hex(id & 0xFFFFFFFF, 8));
  check(((id >> 32) & 1) == kLookasideBuild, std::string("ID bit 32 reads ") + std::to_string((id >> 32) & 1) +
                                                 " on the " + (kLookasideBuild ? "lookaside" : "inline") + " build");
  check(((id >> 40) & 0xFF) == 18, "ID bits 47:40 read " + std::to_string((id >> 40) & 0xFF) + ", log2 of 262144 is 18");
  tb.expect_reg(reg::kCtrl, ~0ull, 0, "CTRL reads zero");
  uint64_t value = tb.reg_read(reg::kStatus);
  check(value & status::kHalted, "STATUS.HALTED clear after reset");
  tb.expect_reg(reg::kPc, 0xFFF, 0, "PC after reset");
  tb.expect_reg(reg::kFault, 1ull << 31, 0, "FAULT.valid after reset");
  tb.expect_reg(reg::kDbH2c, 0xFFFFFFFF, 0, "DB_H2C after reset");
  tb.expect_reg(reg::kDbC2h, 0xFFFFFFFF, 0, "DB_C2H after reset");

  // Read-write fields hold what is written
  struct Field { uint16_t addr; uint64_t mask; };
  const Field fields[] = {{reg::kPc, 0xFFF}, {reg::kBp0, 0x10FFF}, {reg::kBp1, 0x10FFF},
                          {reg::kIrqEnable, 0x3F}, {reg::kWptr, 0x1FFFFFFF8ull},
                          {reg::kRptr, 0x1FFFFFFF8ull}, {reg::kDbgSel, 0x71F07}};
  for (const auto& field : fields) {
    for (unsigned round = 0; round < 4; ++round) {
      uint64_t written = tb.rng.next() & field.mask;
      if (field.addr == reg::kWptr || field.addr == reg::kRptr) written &= 0xFFFF8ull;
      if (field.addr == reg::kDbgSel) written = (written & ~7ull) | tb.rng.below(6);
      tb.reg_write(field.addr, written);
      tb.expect_reg(field.addr, field.mask, written, "read back of " + hex(field.addr, 4));
    }
  }

  // Strobes update only their bytes
  tb.reg_write(reg::kBp0, 0x00000ABC);
  tb.reg_write(reg::kBp0, 0x00010123, 0x04);
  tb.expect_reg(reg::kBp0, 0x10FFF, 0x10ABC, "BP0 after a write of byte 2 only");
  tb.reg_write(reg::kBp0, 0x00000456, 0x01);
  tb.expect_reg(reg::kBp0, 0x10FFF, 0x10A56, "BP0 after a write of byte 0 only");

  // An INCR burst over registers advances by 8 per beat
  auto write = tb.host.write(reg::kBp0, {0x00123, 0x10456, 0x15}, {0xFF, 0xFF, 0xFF}, kBurstIncr);
  tb.wait(write, "register burst write");
  check(write->all_okay(), "register burst write got SLVERR");
  auto read = tb.host.read(reg::kBp0, 3, kBurstIncr);
  tb.wait(read, "register burst read");
  check(read->all_okay(), "register burst read got SLVERR");
  check((read->rdata[0] & 0x10FFF) == 0x00123 && (read->rdata[1] & 0x10FFF) == 0x10456 &&
            (read->rdata[2] & 0x3F) == 0x15,
        "register burst read returns " + hex(read->rdata[0]) + " " + hex(read->rdata[1]) + " " + hex(read->rdata[2]));

  // Doorbells: host sets H2C by writing one; C2H is cleared by writing one
  tb.reg_write(reg::kDbH2c, 0x5);
  tb.reg_write(reg::kDbH2c, 0x100);
  tb.expect_reg(reg::kDbH2c, 0xFFFFFFFF, 0x105, "DB_H2C sets bits by writing one");
  tb.reg_write(reg::kDbC2h, 0xFFFFFFFF);
  tb.expect_reg(reg::kDbC2h, 0xFFFFFFFF, 0, "DB_C2H with no core doorbell");
  tb.reg_write(reg::kBp0, 0);
  tb.reg_write(reg::kBp1, 0);
  tb.reg_write(reg::kIrqEnable, 0);

  // Nothing is in flight after reset
  check(!(value & (status::kBusy | status::kFaulted | status::kBpHit | status::kCoreReset)),
        "STATUS after reset reads " + hex(value, 2));
}

void expect_slverr(Testbench& tb, const TxnPtr& txn, const std::string& what) {
  tb.wait(txn, what);
  for (size_t beat = 0; beat < txn->resp.size(); ++beat) {
    check(txn->resp[beat] == kRespSlvErr, what + ": beat " + std::to_string(beat) + " answered " +
                                              std::to_string(txn->resp[beat]) + ", SLVERR expected");
    if (!txn->write) check(txn->rdata[beat] == 0, what + ": SLVERR read returned " + hex(txn->rdata[beat]));
  }
}

// Errors: WRAP bursts, holes, read-only registers, pointers out of range,
// instruction memory and debug data while running
void scenario_host_slverr(Testbench& tb, const Program& program) {
  start(tb, program);
  expect_slverr(tb, tb.host.write(reg::kAperture, {1, 2, 3, 4}, {0xFF, 0xFF, 0xFF, 0xFF}, kBurstWrap), "WRAP write");
  expect_slverr(tb, tb.host.read(reg::kAperture, 4, kBurstWrap), "WRAP read");
  expect_slverr(tb, tb.host.read(reg::kBp0, 2, kBurstWrap), "WRAP register read");
  for (uint16_t hole : {uint16_t(0x0078), uint16_t(0x0100), uint16_t(0x0FF8), uint16_t(0x2000), uint16_t(0xFFF8)}) {
    expect_slverr(tb, tb.host.read(hole, 1), "read of unmapped " + hex(hole, 4));
    expect_slverr(tb, tb.host.write(hole, {~0ull}, {0xFF}), "write of unmapped " + hex(hole, 4));
  }
  uint64_t id = tb.reg_read(reg::kId);
  for (uint16_t addr : {reg::kId, reg::kStatus, reg::kFault}) {
    expect_slverr(tb, tb.host.write(addr, {0x5A5A5A5A5A5A5A5Aull}, {0xFF}), "write of read-only " + hex(addr, 4));
  }
  tb.expect_reg(reg::kId, ~0ull, id, "ID unchanged after a write");

  // Data pointer at DMEM_BYTES
  tb.reg_write(reg::kWptr, kDmemBytes);
  expect_slverr(tb, tb.host.write(reg::kAperture, {0x1111}, {0xFF}), "aperture write at DMEM_BYTES");
  tb.reg_write(reg::kRptr, kDmemBytes);
  tb.tick(20);
  expect_slverr(tb, tb.host.read(reg::kAperture, 1), "aperture read at DMEM_BYTES");
  tb.reg_write(reg::kWptr, 0x7FFFFFF8);
  expect_slverr(tb, tb.host.write(reg::kAperture, {0x2222}, {0xFF}), "aperture write far beyond DMEM_BYTES");

  // Instruction memory and debug data while running
  tb.run();
  tb.tick(10);
  tb.reg_write(reg::kWptr, kImemSelect);
  expect_slverr(tb, tb.host.write(reg::kAperture, {0xDEAD}, {0xFF}), "instruction memory write while running");
  tb.reg_write(reg::kRptr, kImemSelect);
  tb.tick(20);
  expect_slverr(tb, tb.host.read(reg::kAperture, 1), "instruction memory read while running");
  expect_slverr(tb, tb.host.read(reg::kDbgData, 1), "DBG_DATA read while running");
  expect_slverr(tb, tb.host.write(reg::kDbgData, {0}, {0xFF}), "DBG_DATA write while running");
  tb.reg_write(reg::kDbH2c, 1);
  tb.finish(program);

  // Instruction memory was not changed by the refused write
  auto words = tb.aperture_read(kImemSelect, 2);
  auto expect = bundle_words({tb.model.read_imem(0)});
  check(words == expect, "bundle 0 changed by a refused write: " + hex(words[0], 16) + " " + hex(words[1], 16));
}

// Aperture traffic under backpressure against a byte reference
void scenario_host_aperture(Testbench& tb, const Program&) {
  tb.block_reset();
  const uint32_t base = 0x8000;
  const uint32_t size = 0x2000;
  std::vector<uint8_t> init(size);
  for (auto& byte : init) byte = static_cast<uint8_t>(tb.rng.next());
  tb.load_dmem(base, init);
  tb.compare_dmem(base, size);

  for (unsigned round = 0; round < 24; ++round) {
    uint32_t words = 1 + tb.rng.below(200);
    uint32_t addr = base + 8 * tb.rng.below((size / 8) - words);

    // Fill the read buffer with the old bytes, then write the same bytes
    tb.reg_write(reg::kRptr, addr);
    tb.tick(tb.rng.below(30));
    std::vector<uint64_t> data(words);
    std::vector<uint8_t> strobes(words);
    for (uint32_t index = 0; index < words; ++index) {
      data[index] = tb.rng.next();
      strobes[index] = tb.rng.percent(70) ? 0xFF : static_cast<uint8_t>(tb.rng.next());
      for (unsigned byte = 0; byte < 8; ++byte) {
        if (strobes[index] >> byte & 1) {
          uint8_t value = static_cast<uint8_t>(data[index] >> (8 * byte));
          tb.model.write_dmem(addr + 8 * index + byte, &value, 1);
        }
      }
    }
    tb.aperture_write(addr, data, &strobes);

    // Read after write returns the written data
    auto seen = tb.aperture_read(addr, words, false);
    tb.expect_model_bytes(seen, addr, "read after write (round " + std::to_string(round) + ")");
  }
  tb.compare_dmem(base, size);

  // Both pointers move on their own, with interleaved bursts
  tb.reg_write(reg::kWptr, base);
  tb.reg_write(reg::kRptr, base + size / 2);
  auto writes = tb.aperture_write_start(std::vector<uint64_t>(64, 0x0123456789ABCDEFull));
  auto read = tb.host.read(reg::kAperture, 64, kBurstIncr);
  for (auto& txn : writes) tb.wait(txn, "interleaved write");
  tb.wait(read, "interleaved read");
  tb.expect_model_bytes(read->rdata, base + size / 2, "interleaved read");
  auto pattern = words_to_bytes(std::vector<uint64_t>(64, 0x0123456789ABCDEFull));
  tb.model.write_dmem(base, pattern.data(), pattern.size());
  tb.compare_dmem(base, size);
  tb.expect_reg(reg::kStatus, status::kWbufEmpty, status::kWbufEmpty, "STATUS.WBUF_EMPTY once writes are done");
  std::cout << "  write-data stall cycles " << tb.host.wready_low_cycles << ", read-data wait cycles "
            << tb.host.rvalid_wait_cycles << "\n";
}

// Instruction memory read back through the aperture with the host always ready, so
// that the read buffer prefetches from instruction memory in back-to-back cycles
void scenario_host_imem_stream(Testbench& tb, const Program&) {
  tb.block_reset();
  const size_t count = 512;
  const uint16_t base = static_cast<uint16_t>(tb.rng.below(4096 - count));
  std::vector<bmt::Bundle> bundles(count);
  for (auto& bundle : bundles) {
    for (auto& syllable : bundle) syllable = static_cast<uint32_t>(tb.rng.next());
  }
  std::cout << "  writing " << count << " bundles at bundle " << base << "\n";
  tb.load_imem(bundles, base);

  auto saved = tb.host.backpressure;
  tb.host.backpressure.valid_gap_pct = 0;
  tb.host.backpressure.ready_pct = 100;
  uint64_t start = tb.cycle();
  auto seen = tb.aperture_read(kImemSelect | (16ull * base), 2 * count);
  uint64_t cycles = tb.cycle() - start;
  tb.host.backpressure = saved;

  // Compare every word with the model's instruction memory
  check(seen.size() == 2 * count, "instruction memory read returned " + std::to_string(seen.size()) + " words");
  for (size_t index = 0; index < count; ++index) {
    auto expect = bundle_words({tb.model.read_imem(static_cast<uint16_t>(base + index))});
    for (size_t half = 0; half < 2; ++half) {
      check(seen[2 * index + half] == expect[half],
            "instruction memory word " + std::to_string(2 * (base + index) + half) + " reads " +
                hex(seen[2 * index + half], 16) + ", model " + hex(expect[half], 16));
    }
  }
  std::cout << "  read " << 2 * count << " words in " << cycles << " cycles, read-data wait cycles "
            << tb.host.rvalid_wait_cycles << "\n";
}

// rst_n alone in mid-program and in mid-burst, then an access in the first cycle
void first_access_after_block_reset(Testbench& tb) {
  auto saved = tb.host.backpressure;
  tb.host.backpressure.valid_gap_pct = 0;
  tb.set_rst_n(true);
  auto read = tb.host.read(reg::kId, 1);
  auto write = tb.host.write(reg::kBp1, {0x10777}, {0xFF});
  tb.host.backpressure = saved;
  tb.wait(read, "ID read right after reset");
  tb.wait(write, "BP1 write right after reset");
  check(read->all_okay() && (read->rdata[0] & 0xFFFFFFFF) == 0x424D5444,
        "ID read in the first cycle after reset returns " + hex(read->rdata[0]));
  check(write->all_okay(), "BP1 write in the first cycle after reset got SLVERR");
  tb.expect_reg(reg::kBp1, 0x10FFF, 0x10777, "BP1 written in the first cycle after reset");
  tb.reg_write(reg::kBp1, 0);
}

void scenario_block_reset(Testbench& tb, const Program& program) {
  start(tb, program);
  tb.run();
  tb.tick(static_cast<unsigned>(program.number("reset_after", 200)));
  tb.set_rst_n(false);
  tb.tick(6);
  first_access_after_block_reset(tb);
  check(tb.lockstep.core_resets >= 1, "the core reset net did not follow rst_n");
  tb.expect_reg(reg::kStatus, status::kHalted | status::kBusy | status::kFaulted, status::kHalted,
                "STATUS after rst_n in mid-program");

  // Mid-burst: a long aperture write cut by rst_n
  tb.reg_write(reg::kWptr, 0x20000);
  tb.host.write(reg::kAperture, std::vector<uint64_t>(200, 0x5555), std::vector<uint8_t>(200, 0xFF));
  tb.host.read(reg::kAperture, 100);
  tb.tick(30 + tb.rng.below(40));
  tb.set_rst_n(false);
  tb.tick(4);
  first_access_after_block_reset(tb);

  // The block works again: load and run the program from the start
  tb.model.reset();
  tb.lockstep.clear_shadows();
  tb.setup(program);
  tb.run();
  tb.finish(program);
}

// CTRL.CORE_RESET in mid-program and in mid-burst
void scenario_core_reset(Testbench& tb, const Program& program) {
  start(tb, program);
  tb.run();
  tb.tick(static_cast<unsigned>(program.number("reset_after", 200)));
  uint64_t resets = tb.lockstep.core_resets;

  // Queue the reset, then bursts that must wait behind it
  auto reset = tb.host.write(reg::kCtrl, {ctrl::kCoreReset}, {0xFF});
  tb.wait(reset, "CTRL.CORE_RESET write");
  tb.set_running(false);

  // Nothing is in flight while the core is held in reset
  uint64_t during = tb.reg_read(reg::kStatus);
  check(during & status::kCoreReset, "STATUS.CORE_RESET not set just after the core reset was written");
  check(!(during & status::kBusy), "STATUS.BUSY set during the core reset with no aperture access queued");
  const uint32_t scratch = 0x30000;
  std::vector<uint64_t> words(96);
  for (auto& word : words) word = tb.rng.next();
  uint64_t stalls = tb.host.wready_low_cycles;
  auto wptr = tb.host.write(reg::kWptr, {scratch}, {0xFF});
  auto bursts = tb.aperture_write_start(words);
  uint64_t seen_reset = 0;
  for (unsigned poll = 0; poll < 3; ++poll) seen_reset |= tb.reg_read(reg::kStatus);
  check(seen_reset & status::kCoreReset, "STATUS.CORE_RESET never read as set during the core reset");
  tb.wait(wptr, "WPTR write during the core reset");
  for (auto& txn : bursts) {
    tb.wait(txn, "aperture write across the core reset");
    check(txn->all_okay(), "aperture write across the core reset got SLVERR");
  }
  // Eight posted entries cannot hold 96 beats while the reset holds the memory
  check(tb.host.wready_low_cycles > stalls, "wready never went low with the write buffer full during the core reset");
  auto bytes = words_to_bytes(words);
  tb.model.write_dmem(scratch, bytes.data(), bytes.size());

  check(tb.lockstep.core_resets > resets, "the core reset net never fell after CTRL.CORE_RESET");
  uint64_t value = tb.wait_halted(2000);
  check(!(value & status::kCoreReset), "STATUS.CORE_RESET still set");
  tb.expect_reg(reg::kPc, 0xFFF, 0, "PC after the core reset");
  tb.compare_dmem(scratch, static_cast<uint32_t>(bytes.size()));
  tb.compare_debug_state();

  // Mid-burst: a reset while a long read burst is returning data
  tb.reg_write(reg::kRptr, scratch);
  auto long_read = tb.host.read(reg::kAperture, static_cast<unsigned>(words.size()));
  tb.tick(12);
  auto reset2 = tb.host.write(reg::kCtrl, {ctrl::kCoreReset}, {0xFF});
  tb.wait(reset2, "second core reset");
  std::vector<uint64_t> more(16);
  for (auto& word : more) word = tb.rng.next();
  auto wptr2 = tb.host.write(reg::kWptr, {scratch + 0x1000}, {0xFF});
  auto more_write = tb.host.write(reg::kAperture, more, std::vector<uint8_t>(more.size(), 0xFF));
  tb.wait(long_read, "read burst across the core reset");
  check(long_read->all_okay(), "read burst across the core reset got SLVERR");
  for (size_t beat = 0; beat < words.size(); ++beat) {
    check(long_read->rdata[beat] == words[beat], "read burst across the core reset, beat " + std::to_string(beat) +
                                                     ": " + hex(long_read->rdata[beat], 16) + ", written " + hex(words[beat], 16));
  }
  tb.wait(wptr2, "WPTR write after the second core reset");
  tb.wait(more_write, "aperture write queued during the core reset");
  check(more_write->all_okay(), "aperture write queued during the core reset got SLVERR");
  auto more_bytes = words_to_bytes(more);
  tb.model.write_dmem(scratch + 0x1000, more_bytes.data(), more_bytes.size());

  // Read back what was written while the core reset lasted
  auto saved = tb.host.backpressure;
  tb.host.backpressure.valid_gap_pct = 0;
  auto rptr = tb.host.write(reg::kRptr, {scratch + 0x1000}, {0xFF});
  tb.wait(rptr, "RPTR write after the core reset");
  auto read = tb.host.read(reg::kAperture, 16);
  tb.host.backpressure = saved;
  tb.wait(read, "aperture read queued during the core reset");
  for (unsigned beat = 0; beat < 16; ++beat) {
    std::string older = read->rdata[beat] == words[beat] ? " (the data of the first burst)" : "";
    check(read->rdata[beat] == more[beat], "aperture read after the core reset, beat " + std::to_string(beat) + ": " +
                                              hex(read->rdata[beat], 16) + ", written " + hex(more[beat], 16) + older);
  }
  tb.wait_halted(2000);
  tb.compare_dmem(scratch + 0x1000, static_cast<uint32_t>(more_bytes.size()));

  // The core runs the program again from PC 0
  tb.run();
  tb.finish(program);
}

// Outputs are quiet from the first cycle of rst_n, before any clock edge
void scenario_power_up(Testbench& tb, const Program&) {
  tb.block_reset();
  tb.expect_reg(reg::kStatus, status::kHalted, status::kHalted, "after reset the core is halted");
}

}  // namespace

bool run_scenario(Testbench& tb, const std::string& name, const Program& program) {
  static const std::map<std::string, std::function<void(Testbench&, const Program&)>> table = {
      {"program", scenario_program},       {"step", scenario_step},
      {"breakpoint", scenario_breakpoint}, {"halt_busy", scenario_halt_busy},
      {"debug", scenario_debug},           {"doorbell", scenario_doorbell},
      {"dr05", scenario_dr05},             {"host_regs", scenario_host_regs},
      {"host_slverr", scenario_host_slverr}, {"host_aperture", scenario_host_aperture},
      {"host_imem_stream", scenario_host_imem_stream},
      {"block_reset", scenario_block_reset}, {"core_reset", scenario_core_reset},
      {"power_up", scenario_power_up},     {"halt_resume", scenario_halt_resume},
      {"halts", scenario_halts},           {"div_debug", scenario_div_debug},
      {"core_reset_div", scenario_core_reset_div},
      {"debug_mask_range", scenario_debug_mask_range},
      {"job_dma_both", scenario_job_dma_both},
      {"packet_reset_run", scenario_packet_reset_run},
      {"packet_halt_reset", scenario_packet_halt_reset},
      {"packet_release", scenario_packet_release},
      {"dma_resets", scenario_dma_resets},
      {"dma_reset_sweep", scenario_dma_reset_sweep},
      {"job_reset_sweep_descriptor", scenario_job_reset_sweep_descriptor},
      {"job_reset_sweep_packet", scenario_job_reset_sweep_packet},
      {"job_reset_sweep_result", scenario_job_reset_sweep_result},
      {"job_reset_sweep_completion", scenario_job_reset_sweep_completion},
      {"job_regs", scenario_job_regs},        {"job_host", scenario_job_host},
      {"irq_each", scenario_irq_each},        {"job_program", scenario_job_program},
      {"job_program_errors", scenario_job_program_errors}, {"job_forward", scenario_job_forward},
      {"job_backlog", scenario_job_backlog},
      {"packet", scenario_packet},         {"packet_core_reset", scenario_packet_core_reset},
      {"packet_block_reset", scenario_packet_block_reset}, {"packet_halts", scenario_packet_halts},
      {"job_stream", scenario_job_stream},    {"job_stream_fwd", scenario_job_stream_fwd},
      {"job_stream_resets", scenario_job_stream_resets},
      {"job_stream_fwd_resets", scenario_job_stream_fwd_resets},
      {"job_stream_rate", scenario_job_stream_rate},
  };
  if (run_fwd_scenario(tb, name, program)) return true;
  if (run_queue_scenario(tb, name, program)) return true;
  if (run_window_scenario(tb, name, program)) return true;
  auto it = table.find(name);
  check(it != table.end(), "testbench: unknown scenario " + name);
  it->second(tb, program);
  return true;
}

void core_reset_wait(Testbench& tb) {
  auto reset = tb.host.write(reg::kCtrl, {ctrl::kCoreReset}, {0xFF});
  tb.wait(reset, "CTRL.CORE_RESET write");
  tb.set_running(false);
  uint64_t limit = tb.cycle() + 200;
  while (!tb.lockstep.in_core_reset()) {
    check(tb.cycle() < limit, "the core reset never started");
    tb.tick();
  }
  while (tb.lockstep.in_core_reset()) {
    check(tb.cycle() < limit, "the core reset never ended");
    tb.tick();
  }
}

void core_reset_then_run(Testbench& tb) {
  core_reset_wait(tb);

  // RUN presented in the first cycle after the release
  auto saved = tb.host.backpressure;
  tb.host.backpressure.valid_gap_pct = 0;
  auto run = tb.host.write(reg::kCtrl, {ctrl::kRun}, {0xFF});
  tb.host.backpressure = saved;
  tb.lockstep.last_commit_cycle = tb.cycle();
  tb.set_running(true);
  tb.wait(run, "RUN right after the core reset");
  check(run->all_okay(), "RUN right after the core reset got SLVERR");
}

}  // namespace bmt_tb
