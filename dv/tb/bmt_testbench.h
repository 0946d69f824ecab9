// Top-level testbench

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bmt_host_driver.h"
#include "bmt_lockstep.h"
#include "bmt_mem_slave.h"
#include "bmt_model.h"
#include "bmt_sim_adapter.h"
#include "bmt_stream_peers.h"

namespace bmt_tb {

// Host register offsets
namespace reg {
constexpr uint16_t kId = 0x0000;
constexpr uint16_t kCtrl = 0x0008;
constexpr uint16_t kStatus = 0x0010;
constexpr uint16_t kPc = 0x0018;
constexpr uint16_t kFault = 0x0020;
constexpr uint16_t kBp0 = 0x0028;
constexpr uint16_t kBp1 = 0x0030;
constexpr uint16_t kIrqEnable = 0x0038;
constexpr uint16_t kIrqStatus = 0x0040;
constexpr uint16_t kDbH2c = 0x0048;
constexpr uint16_t kDbC2h = 0x0050;
constexpr uint16_t kWptr = 0x0058;
constexpr uint16_t kRptr = 0x0060;
constexpr uint16_t kDbgSel = 0x0068;
constexpr uint16_t kDbgData = 0x0070;
constexpr uint16_t kAperture = 0x1000;
constexpr uint16_t kApertureEnd = 0x2000;
}  // namespace reg

namespace ctrl {
constexpr uint64_t kRun = 1u << 0;
constexpr uint64_t kHalt = 1u << 1;
constexpr uint64_t kStep = 1u << 2;
constexpr uint64_t kCoreReset = 1u << 3;
}  // namespace ctrl

namespace status {
constexpr uint64_t kHalted = 1u << 0;
constexpr uint64_t kBusy = 1u << 1;
constexpr uint64_t kFaulted = 1u << 2;
constexpr uint64_t kBpHit = 1u << 3;
constexpr uint64_t kCoreReset = 1u << 4;
constexpr uint64_t kWbufEmpty = 1u << 5;
}  // namespace status

constexpr uint64_t kImemSelect = 1ull << 32;
constexpr unsigned kDbgDivergence = 6;
constexpr unsigned kDivDepthIndex = 8;

uint64_t div_entry_word(const bmt::DivEntry& entry);
bmt::DivEntry div_entry_of(uint64_t word);
bool uses_divergence(const std::vector<bmt::Bundle>& bundles);
constexpr uint32_t kDmemBytes = 262144;
#ifdef BMT_LOOKASIDE
constexpr bool kLookasideBuild = true;
#else
constexpr bool kLookasideBuild = false;
#endif
constexpr uint64_t kPowerUpCycles = 2;

struct Options {
  std::string test = "top";
  std::string scenario = "program";
  std::string program_hex;
  std::string source;
  uint64_t seed = 1;
  unsigned backpressure = 1;
  uint64_t max_cycles = 2000000;
  uint64_t watchdog = 4000;
  bool verbose = false;
};

// A test program with the directives of its source
struct Program {
  struct Region {
    uint32_t addr = 0;
    uint32_t len = 0;
    std::string fill;
  };
  std::vector<bmt::Bundle> bundles;
  std::vector<Region> data;
  std::vector<Region> checks;
  std::string expect = "halt";
  unsigned expect_cause = 0;
  unsigned expect_slot = 0;
  std::multimap<std::string, std::vector<std::string>> directives;

  std::vector<std::string> directive(const std::string& name) const;
  uint64_t number(const std::string& name, uint64_t fallback) const;
};

Program load_program_files(const std::string& hex_path, const std::string& source_path);
uint64_t parse_number(const std::string& text);

// Little-endian packing of aperture beats
std::vector<uint64_t> bytes_to_words(const std::vector<uint8_t>& bytes);
std::vector<uint8_t> words_to_bytes(const std::vector<uint64_t>& words);
std::vector<uint64_t> bundle_words(const std::vector<bmt::Bundle>& bundles);

class Testbench {
 public:
  explicit Testbench(const Options& options);
  ~Testbench();

  // Clock and resets
  void tick(unsigned cycles = 1);
  void set_rst_n(bool level);
  void block_reset(unsigned cycles = 8);
  uint64_t cycle() const { return cycle_; }

  // Host accesses
  void wait(const TxnPtr& txn, const std::string& what, uint64_t limit = 20000);
  uint64_t reg_read(uint16_t addr, uint8_t* resp = nullptr);
  void reg_write(uint16_t addr, uint64_t value, uint8_t strb = 0xFF, uint8_t* resp = nullptr);
  void expect_reg(uint16_t addr, uint64_t mask, uint64_t value, const std::string& what);
  std::vector<TxnPtr> aperture_write_start(const std::vector<uint64_t>& words,
                                           const std::vector<uint8_t>* strobes = nullptr);
  void aperture_write(uint64_t ptr, const std::vector<uint64_t>& words,
                      const std::vector<uint8_t>* strobes = nullptr);
  std::vector<uint64_t> aperture_read(uint64_t ptr, size_t count, bool set_pointer = true);

  // Program and data set-up, in the design and the model alike
  void load_imem(const std::vector<bmt::Bundle>& bundles, uint16_t base = 0);
  void load_dmem(uint32_t addr, const std::vector<uint8_t>& bytes);
  void setup(const Program& program);
  std::vector<uint8_t> fill_bytes(const Program::Region& region);
  std::vector<uint8_t> file_bytes(const Program::Region& region);
  std::vector<uint8_t> word_bytes(const Program::Region& region);

  // Cycles between commits of two PCs, from ";! measure NAME START_PC END_PC",
  // and a bound on them from ";! measure_max NAME CYCLES"
  void arm_measures(const Program& program);
  void note_measures(const std::vector<TraceEvent>& events);

  // Run control
  void run();
  void step();
  void halt();
  uint64_t wait_halted(uint64_t limit = 200000);
  void finish(const Program& program, const std::string& expect_override = "");
  void wait_egress(uint64_t limit = 200000);
  void check_irq(bool halted_by_instr, bool faulted);
  void compare_dmem(uint32_t addr, uint32_t len);
  void expect_model_bytes(const std::vector<uint64_t>& words, uint32_t addr, const std::string& what);
  void compare_debug_state();

  // Divergence stack through debug access, index 0 the top entry and 8 the depth
  uint64_t read_div(unsigned index);
  void write_div(unsigned index, uint64_t value);
  void compare_divergence(const std::string& when);
  // Take the model's pending reconvergence steps that the halted design has taken
  void sync_reconvergence(const std::string& when);
  bool running() const { return running_; }
  void set_running(bool running) { running_ = running; }

  bmt::Model model;
  Lockstep lockstep;
  Rng rng;
  HostDriver host;
  MemSlave mem;
  StreamPeers streams;
  Options options;
  DutOutputs out;
  uint64_t watchdog;
  std::string first_error;  // first design assertion, reported with the result
  // Figures with result lines of their own, by name, each with its miss or empty
  std::map<std::string, std::string> figures;
  std::function<void()> on_tick;  // after each clock edge, before the checker takes its events

 private:
  struct Measure {
    std::string name;
    uint16_t start_pc = 0;
    uint16_t end_pc = 0;
    bool started = false;
    uint64_t start_cycle = 0;
    uint64_t max_cycles = 0;
  };

  void check_quiet();
  std::vector<Measure> measures_;
  std::vector<bmt::Bundle> model_program_;

  std::unique_ptr<SimAdapter> sim_;
  DutInputs in_;
  bool rst_n_ = false;
  unsigned since_release_ = 0;
  uint64_t cycle_ = 0;
  bool running_ = false;
  bool core_reset_seen_ = false;
};

}  // namespace bmt_tb
