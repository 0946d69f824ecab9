// Core reset sweeps at the memory master

#include "bmt_reset_scenarios.h"

#include <iostream>
#include <vector>

#include "bmt_trace_events.h"

namespace bmt_tb {

namespace {

constexpr unsigned kDmaFirstOp = 0x18;
constexpr unsigned kDmaLastTransferOp = 0x1B;
constexpr uint64_t kPointLimit = 20000;
// The memory takes requests again this many cycles into the core reset
constexpr unsigned kReleaseAfter = 3;

int first_dma_pc(const std::vector<bmt::Bundle>& bundles) {
  for (size_t pc = 0; pc < bundles.size(); ++pc) {
    const unsigned op = bundles[pc][1] >> 26;
    if (op >= kDmaFirstOp && op <= kDmaLastTransferOp) return static_cast<int>(pc);
  }
  return -1;
}

}  // namespace

TxnPtr write_now(Testbench& tb, uint16_t addr, uint64_t value) {
  auto saved = tb.host.backpressure;
  tb.host.backpressure.valid_gap_pct = 0;
  auto txn = tb.host.write(addr, {value}, {0xFF});
  tb.host.backpressure = saved;
  return txn;
}

TxnPtr run_now(Testbench& tb) {
  tb.lockstep.bundles_since_clear = 0;
  tb.lockstep.last_commit_cycle = tb.cycle();
  tb.set_running(true);
  return write_now(tb, reg::kCtrl, ctrl::kRun);
}

MemProfile slow_ready() {
  MemProfile profile;
  profile.awready_pct = profile.wready_pct = profile.arready_pct = 20;
  profile.latency_min = 10;
  profile.latency_max = 40;
  return profile;
}

ResetSweep::ResetSweep(Testbench& tb, const std::string& name, int first, int last)
    : tb_(tb), name_(name), first_(first), last_(last) {}

ResetSweep::Point ResetSweep::point(bool calibrate, int64_t lead) {
  const uint64_t holds = tb_.mem.core_reset_holds;
  const uint64_t drains = tb_.mem.core_reset_drains;
  anchor_seen_ = false;
  armed_ = true;
  const uint64_t trigger = begin();
  const uint64_t limit = trigger + kPointLimit;

  // Write CTRL.CORE_RESET at the anchor, or lead cycles after the trigger
  TxnPtr reset;
  uint64_t written = 0;
  while (!core_reset_level()) {
    const bool due = calibrate ? anchor_seen_ : tb_.cycle() >= trigger + static_cast<uint64_t>(lead);
    if (!reset && due) {
      reset = write_now(tb_, reg::kCtrl, ctrl::kCoreReset);
      written = tb_.cycle();
    }
    check(tb_.cycle() < limit, name_ + ": the core reset did not start within " + std::to_string(kPointLimit) +
                                   " cycles of the trigger");
    tb_.tick();
  }
  const uint64_t start = tb_.cycle();
  armed_ = false;
  tb_.set_running(false);
  check(reset != nullptr, name_ + ": the core reset started at cycle " + std::to_string(start) +
                              " before CTRL.CORE_RESET was written");

  if (calibrate) {
    check(anchor_seen_, name_ + ": the transfer did not start before the calibration reset");
    anchor_after_ = static_cast<int64_t>(anchor_ - trigger);
    reset_after_ = static_cast<int64_t>(start - written);
  }
  Point result;
  result.anchor_seen = anchor_seen_;
  const int64_t anchor = anchor_seen_ ? static_cast<int64_t>(anchor_) : static_cast<int64_t>(trigger) + anchor_after_;
  result.offset = static_cast<int64_t>(start) - anchor;
  std::cout << "    offset " << result.offset << (anchor_seen_ ? "" : " (before the transfer reached its start)")
            << ": core reset at cycle " << start << ", " << tb_.mem.reads_outstanding << " reads outstanding"
            << std::endl;

  // The slave takes the reset in its first cycle, which the next clock ends
  tb_.tick(kReleaseAfter);
  check(core_reset_level(), name_ + ": the core reset lasted fewer than " + std::to_string(kReleaseAfter) + " cycles");
  const bool held = tb_.mem.core_reset_holds > holds;
  const bool drained = tb_.mem.core_reset_drains > drains;
  ++points_;
  held_ += held;
  drained_ += drained;
  if (held || drained) {
    std::cout << "      " << (held ? "a request held valid at the port" : "") << (held && drained ? ", " : "")
              << (drained ? "requests to drain" : "") << std::endl;
  }

  // Let the memory answer again, then wait for the release
  release();
  while (core_reset_level()) {
    check(tb_.cycle() < limit, name_ + ": the core reset did not end");
    tb_.tick();
  }
  check(reset->done && reset->all_okay(), name_ + ": CTRL.CORE_RESET write not answered OKAY by the end of the reset");
  after();
  return result;
}

void ResetSweep::run() {
  auto previous = tb_.on_tick;
  tb_.on_tick = [this, previous] {
    if (previous) previous();
    if (armed_ && !anchor_seen_ && anchored()) {
      anchor_seen_ = true;
      anchor_ = tb_.cycle() - 1;
    }
  };
  std::cout << "  sweep " << name_ << ": core reset from " << first_ << " to " << last_
            << " cycles after the transfer starts" << std::endl;

  // Calibrate on a reset written at the anchor
  const Point calibration = point(true, 0);
  covered_.insert(calibration.offset);
  std::cout << "    the transfer starts " << anchor_after_ << " cycles after the trigger, the core reset "
            << reset_after_ << " cycles after its write" << std::endl;

  // Steer each point by the offset the last try reached
  for (int target = first_; target <= last_; ++target) {
    int64_t correction = 0;
    for (unsigned attempt = 0; attempt < 3 && !covered_.count(target); ++attempt) {
      const int64_t lead = anchor_after_ + target - reset_after_ + correction;
      if (lead < 1) {
        unreachable_.insert(target);
        break;
      }
      const Point result = point(false, lead);
      covered_.insert(result.offset);
      correction += target - result.offset;
    }
  }
  tb_.on_tick = previous;

  // Offsets that need the reset written before the trigger are left out
  std::string missing;
  std::string left_out;
  for (int target = first_; target <= last_; ++target) {
    if (unreachable_.count(target)) {
      left_out += " " + std::to_string(target);
    } else if (!covered_.count(target)) {
      missing += " " + std::to_string(target);
    }
  }
  if (!left_out.empty()) {
    std::cout << "  sweep " << name_ << ": offsets" << left_out
              << " not tried, they need CTRL.CORE_RESET written before the trigger" << std::endl;
  }
  std::cout << "  sweep " << name_ << ": " << points_ << " core resets, " << held_
            << " with a request held valid at the port, " << drained_ << " with requests to drain" << std::endl;
  check(missing.empty(), name_ + ": no core reset started at offsets" + missing);
}

void check_sweeps(const ResetSweep& held, const ResetSweep& slow) {
  check(held.held() > 0, "no core reset found a request held valid at the port with ready held low");
  check(slow.drained() > 0, "no core reset found requests outstanding at the memory with slow ready");
}

void scenario_dma_reset_sweep(Testbench& tb, const Program& program) {
  tb.block_reset();
  tb.setup(program);
  const int dma_pc = first_dma_pc(program.bundles);
  check(dma_pc >= 0, "testbench: the dma_reset_sweep scenario needs a table DMA transfer command");
  const auto window = program.directive("sweep");
  const int first = window.size() == 2 ? static_cast<int>(parse_number(window[0])) : 0;
  const int last = window.size() == 2 ? static_cast<int>(parse_number(window[1])) : 24;
  tb.host.backpressure = Backpressure{0, 0, 100};

  // Requests held at the port, then requests taken now and then
  ResetSweep held(tb, "ready held low", first, last);
  ResetSweep slow(tb, "slow ready", first, last);
  for (bool stall : {true, false}) {
    ResetSweep& sweep = stall ? held : slow;
    sweep.begin = [&tb, stall] {
      tb.mem.profile = slow_ready();
      tb.mem.stall = stall;
      const uint64_t trigger = tb.cycle();
      run_now(tb);
      return trigger;
    };
    sweep.anchored = [dma_pc] {
      for (const auto& event : trace_events()) {
        if (event.kind == TraceEvent::Kind::kCommit && event.a == static_cast<uint32_t>(dma_pc)) return true;
      }
      return false;
    };
    sweep.release = [&tb] {
      tb.mem.stall = false;
      tb.mem.profile = MemProfile::named("random");
    };
    sweep.after = [&tb, &program] {
      // RUN in the first cycle after the reset, then the program to its end
      auto run = run_now(tb);
      tb.wait(run, "RUN in the first cycle after the core reset");
      check(run->all_okay(), "RUN in the first cycle after the core reset got SLVERR");
      tb.finish(program);
      tb.reg_write(reg::kPc, 0);
      tb.model.set_pc(0);
    };
    sweep.run();
  }
  check_sweeps(held, slow);
  std::cout << "  memory slave: " << tb.mem.stats() << std::endl;
}

}  // namespace bmt_tb
