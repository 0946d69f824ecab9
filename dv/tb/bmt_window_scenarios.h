// Data memory window scenarios

#pragma once

#include <string>
#include <vector>

#include "bmt_testbench.h"

namespace bmt_tb {

// Host writes of data memory while the program runs, from ";! host_writes ADDR LEN".
// Each round writes LEN random bytes from ADDR through the aperture and into the
// model, and a new round starts once the last one is answered, until the run ends.
// The host sends its beats back to back meanwhile.
class HostWrites {
 public:
  HostWrites(Testbench& tb, const Program& program);

  bool active() const { return length_ != 0; }
  // Called every cycle after the clock; starts the next round while the core runs
  void tick();
  // Waits until every write of the rounds is answered, and checks the responses
  void drain();
  uint64_t rounds() const { return rounds_; }

 private:
  void start_round();

  Testbench& tb_;
  uint32_t addr_ = 0;
  uint32_t length_ = 0;
  uint64_t rounds_ = 0;
  std::vector<TxnPtr> open_;
  bool pointer_open_ = false;
  Backpressure saved_;
};

// False when the name is not a window scenario
bool run_window_scenario(Testbench& tb, const std::string& name, const Program& program);

}  // namespace bmt_tb
