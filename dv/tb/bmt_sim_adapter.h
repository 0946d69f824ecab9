// Simulator adapter interface

#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "bmt_tb_pins.h"

namespace bmt_tb {

// Wraps the compiled design. One clock cycle is: drive(), settle(), sample(),
// rise(). Handshakes are taken from the values sampled before the rising edge.
class SimAdapter {
 public:
  SimAdapter(const std::vector<std::string>& plusargs, uint32_t seed);
  ~SimAdapter();

  void drive(const DutInputs& inputs);
  void settle();
  void sample(DutOutputs& outputs);
  void rise();

  // An assertion or $error fired in the design since the last call
  bool take_error(std::string& message);
  void finish();

 private:
  void release_reset_syncs();

  struct Impl;
  std::unique_ptr<Impl> impl_;
};

}  // namespace bmt_tb
