// Core reset sweeps at the memory master

#pragma once

#include <cstdint>
#include <functional>
#include <set>
#include <string>

#include "bmt_testbench.h"

namespace bmt_tb {

// Core resets started at every cycle offset of a window from the start of a
// transfer (the anchor). The first point writes CTRL.CORE_RESET when the
// anchor is seen, which measures the cycles from the trigger to the anchor and
// from the write to the reset; each later point writes it ahead by that much.
class ResetSweep {
 public:
  ResetSweep(Testbench& tb, const std::string& name, int first, int last);

  // Starts the transfer with a host access presented in this cycle, returns that cycle
  std::function<uint64_t()> begin;
  // Polled after every clock edge, true in the cycle the transfer is seen to start
  std::function<bool()> anchored;
  // Called a few cycles into the core reset, to let the memory take requests again
  std::function<void()> release;
  // Called in the first cycle after the core reset: an access then, and a normal transfer checked against the model
  std::function<void()> after;

  // Every offset of the window, each reached once
  void run();

  // Resets that found a request held valid at the port, and requests outstanding
  unsigned held() const { return held_; }
  unsigned drained() const { return drained_; }

 private:
  struct Point {
    bool anchor_seen = false;
    int64_t offset = 0;
  };

  Point point(bool calibrate, int64_t lead);

  Testbench& tb_;
  std::string name_;
  int first_;
  int last_;
  int64_t anchor_after_ = 0;  // cycles from the trigger to the anchor
  int64_t reset_after_ = 0;   // cycles from the CTRL.CORE_RESET write to the reset
  uint64_t anchor_ = 0;
  bool anchor_seen_ = false;
  bool armed_ = false;  // anchor looked for, from the trigger to the reset
  std::set<int64_t> covered_;
  std::set<int64_t> unreachable_;  // offsets that need the reset written before the trigger
  unsigned points_ = 0;
  unsigned held_ = 0;
  unsigned drained_ = 0;
};

// The sweep with ready held low found a request held at the port, and the slow one requests to drain
void check_sweeps(const ResetSweep& held, const ResetSweep& slow);

// A host write presented in the current cycle, whatever the backpressure
TxnPtr write_now(Testbench& tb, uint16_t addr, uint64_t value);
// RUN presented in the current cycle, with the watchdog counting from it
TxnPtr run_now(Testbench& tb);

// Request and data ready in a fifth of the cycles and a short latency, so that requests back up
MemProfile slow_ready();

// Table DMA command of the program cut by core resets swept over the cycles after it commits
void scenario_dma_reset_sweep(Testbench& tb, const Program& program);

}  // namespace bmt_tb
