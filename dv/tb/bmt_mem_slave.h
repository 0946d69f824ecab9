// Memory master peer

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <string>

#include "bmt_tb_pins.h"
#include "bmt_tb_util.h"

namespace bmt_tb {

// Host memory behind the memory master port. In this release the design
// must issue no request, so every request is also reported as an error.
class MemSlave {
 public:
  explicit MemSlave(Rng& rng) : rng_(rng) {}

  void drive(DutInputs& in);
  void update(const DutOutputs& out, uint64_t cycle);
  void reset();

  bool expect_idle = true;
  unsigned ready_pct = 50;
  uint64_t requests = 0;

 private:
  struct Burst {
    uint8_t id;
    uint64_t addr;
    unsigned beats;
    unsigned done = 0;
  };
  Rng& rng_;
  std::deque<Burst> aw_, ar_, b_;
  std::map<uint64_t, uint8_t> bytes_;
  bool awready_ = false, wready_ = false, arready_ = false;
  bool bvalid_ = false, rvalid_ = false;
  DutInputs driven_{};
};

}  // namespace bmt_tb
