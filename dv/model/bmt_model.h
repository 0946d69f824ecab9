// Instruction-level reference model

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

namespace bmt {

constexpr unsigned kNumSregs = 32;
constexpr unsigned kNumVregs = 32;
constexpr unsigned kNumMregs = 8;
constexpr unsigned kVecBytes = 64;
constexpr unsigned kNumLanes = 16;
constexpr unsigned kImemBundles = 4096;
constexpr unsigned kNumCrcCtx = 4;
constexpr unsigned kCrcCtxFields = 16;
constexpr unsigned kDivDepth = 8;

using Vec = std::array<uint8_t, kVecBytes>;
using Bundle = std::array<uint32_t, 4>;

enum class Fault : uint8_t {
  kNone = 0,
  kIllegal = 1,
  kConflict = 2,
  kRange = 3,
  kMisaligned = 4,
  kLoop = 5,
  kStack = 6,
  kCommand = 7,
};

// One architectural register write of a committed bundle. Vector and mask
// writes carry the whole new register value; masked-off bytes hold their old
// value. Every instruction that names a destination produces exactly one
// write per destination register, even when no byte changes.
struct RegWrite {
  enum class Kind : uint8_t { kScalar, kVector, kMask };
  Kind kind;
  uint8_t idx;
  uint32_t scalar;  // kScalar
  Vec vec;          // kVector
  uint64_t mask;    // kMask
};

struct StepResult {
  uint16_t pc = 0;        // PC of the bundle executed
  uint16_t next_pc = 0;   // PC after it (the faulting PC on a fault)
  unsigned joins = 0;     // path switches and pops taken before the bundle issued
  Fault fault = Fault::kNone;
  uint8_t fault_slot = 0;
  bool halt = false;      // a halt syllable completed
  std::vector<RegWrite> writes;
  uint32_t db_set = 0;    // core-to-host doorbell bits set by the bundle
  uint32_t db_clr = 0;    // host-to-core doorbell bits cleared by the bundle
};

struct LoopEntry {
  uint16_t start = 0;
  uint16_t end = 0;
  uint32_t count = 0;
};

// Divergence stack entry
struct DivEntry {
  uint16_t join = 0;       // reconvergence PC
  uint16_t restore = 0;    // EXEC restored at the join
  bool has_path = false;   // a second path is still to run
  uint16_t path_pc = 0;
  uint16_t path_exec = 0;

  bool operator==(const DivEntry& other) const {
    return join == other.join && restore == other.restore && has_path == other.has_path &&
           (!has_path || (path_pc == other.path_pc && path_exec == other.path_exec));
  }
};

struct DmaState;
class PacketQueue;

struct Config {
  uint32_t dmem_bytes = 262144;
  bool lookaside = false;
};

class Model {
 public:
  explicit Model(const Config& config);

  // Both resets: architectural state as after reset, memories kept
  void reset();

  void write_imem(uint16_t pc, const Bundle& bundle);
  Bundle read_imem(uint16_t pc) const;
  void write_dmem(uint32_t addr, const uint8_t* data, size_t len);
  void read_dmem(uint32_t addr, uint8_t* data, size_t len) const;

  // Takes the path switches and pops due at pc(), then executes the bundle
  // there and advances; a fault leaves the state as the switches and pops left it
  StepResult step();

  // PC of the bundle that issues next, after the switches and pops due at pc()
  uint16_t issue_pc() const;

  // Takes one switch or pop due at pc(); false when none is due
  bool reconverge_step();

  uint16_t pc() const;
  void set_pc(uint16_t pc);
  uint32_t sreg(unsigned idx) const;
  void set_sreg(unsigned idx, uint32_t value);
  const Vec& vreg(unsigned idx) const;
  void set_vreg(unsigned idx, const Vec& value);
  uint64_t mreg(unsigned idx) const;
  void set_mreg(unsigned idx, uint64_t value);
  uint16_t exec() const;
  void set_exec(uint16_t value);
  unsigned loop_depth() const;
  LoopEntry loop(unsigned level) const;  // 0 = innermost
  uint64_t crc_ctx(unsigned ctx, unsigned field) const;
  unsigned div_depth() const;
  DivEntry div_entry(unsigned level) const;  // 0 = top
  void set_div_depth(unsigned depth);
  void set_div_entry(unsigned level, const DivEntry& entry);

  // Doorbells: the host sets db_h2c bits; the core sets db_c2h bits
  uint32_t db_h2c() const;
  void host_set_db_h2c(uint32_t bits);
  uint32_t db_c2h() const;
  void host_clear_db_c2h(uint32_t bits);

  // DMA commands: host memory, the injected responses (0 OKAY, 2 SLVERR,
  // 3 DECERR, for a read beat or the 1 KB block of a write) and tag status
  using DmaResponse = std::function<uint8_t(uint64_t addr, bool write)>;
  void set_dma_response(DmaResponse response);
  void write_host(uint64_t addr, const uint8_t* data, size_t len);
  uint8_t read_host(uint64_t addr) const;
  bool host_defined(uint64_t addr) const;
  std::vector<uint64_t> host_pages() const;
  uint8_t dma_status(unsigned tag) const;
  bool dma_error_raised() const;
  void clear_dma_error();

  // Host ranges moved by the DMA commands since the last call, in issue
  // order and lane order; write is data memory to host
  struct DmaTransfer {
    bool write;
    uint64_t host;
    uint32_t len;
  };
  std::vector<DmaTransfer> take_dma_transfers();
  // Packet port state behind the queue instructions
  PacketQueue& packet_queue() { return *packet_; }

 private:
  struct State;
  std::vector<uint8_t> dmem_;
  std::vector<Bundle> imem_;
  Config config_;
  // Implementation state follows in the implementation's own members
 public:
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

 private:
  State* state_;
  std::shared_ptr<DmaState> dma_;
  PacketQueue* packet_;
};

// Reference CRC over a byte string, bit by bit, in the parametrized model
uint64_t crc_bitwise(unsigned width, uint64_t poly, bool reflect, uint64_t init,
                     uint64_t xorout, const uint8_t* data, size_t len);

// Internet checksum as the checksum command defines it
uint16_t inet_checksum(const uint8_t* data, size_t len, uint32_t seed, bool zero_ffff);

}  // namespace bmt
