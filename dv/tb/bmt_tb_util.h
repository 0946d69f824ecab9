// Testbench common helpers

#pragma once

#include <cstdint>
#include <random>
#include <stdexcept>
#include <string>

namespace bmt_tb {

// Raised to end a test at its first failure
class TestFailure : public std::runtime_error {
 public:
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

[[noreturn]] inline void fail(const std::string& reason) { throw TestFailure(reason); }

inline void check(bool condition, const std::string& reason) {
  if (!condition) fail(reason);
}

std::string hex(uint64_t value, int digits = 0);

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint32_t below(uint32_t bound) { return bound ? static_cast<uint32_t>(engine_() % bound) : 0; }
  bool percent(unsigned pct) { return below(100) < pct; }

 private:
  std::mt19937_64 engine_;
};

}  // namespace bmt_tb
