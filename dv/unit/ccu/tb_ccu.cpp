// CRC unit testbench harness

#include <algorithm>
#include <array>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vbmt_ccu.h"
#include "bmt_model.h"
#include "verilated.h"

namespace {

constexpr int kDmemBytes = 262144;
constexpr int kRingBase = kDmemBytes / 2;
constexpr int kBlock = 64;
constexpr int kOpCcmd = 1;
constexpr int kOpCctx = 2;
constexpr int kOpVcupd = 3;
constexpr int kOpVguard = 4;
constexpr int kOpReset = 100;
constexpr int kOpDrain = 101;
constexpr int kGuardElements = 8;
constexpr int kElementBytes = 8;
constexpr int kVectorBytes = kGuardElements * kElementBytes;
constexpr int kFaultCommand = 7;

// Field positions of the packed ports, least significant bit first
constexpr int kUopSeq = 0, kUopExec = 8, kUopMask = 24, kUopCount = 88, kUopField = 92, kUopZero = 97,
              kUopMode = 98, kUopCtx = 100, kUopOpndC = 102, kUopOpndB = 134, kUopOpndA = 166, kUopDst = 198,
              kUopOp = 203, kUopValid = 209, kUopBits = 210;
constexpr int kReqTag = 0, kReqAddr = 852;
constexpr int kRspData = 0, kRspTag = 512, kRspValid = 516;
constexpr int kSregData = 0, kSregIdx = 32, kSregValid = 37, kSregW = 38;
constexpr int kVregData = 0, kVregByteEn = 512, kVregIdx = 576, kVregValid = 581;
constexpr int kRangeHi = 0, kRangeLo = 19, kRangeSeq = 37, kRangeValid = 45, kRangeW = 46;
constexpr int kRingFreeEnd = 0, kRingWrPtr = 18, kRingActive = 36;

template <typename T>
uint32_t word_of(const T& value, int index) {
  if constexpr (std::is_integral_v<T>) {
    return index == 0 ? static_cast<uint32_t>(value) : (index == 1 ? static_cast<uint32_t>(uint64_t(value) >> 32) : 0);
  } else {
    return value[index];
  }
}

template <typename T>
void set_word(T& value, int index, uint32_t word) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t v = value;
    if (index == 0) v = (v & ~0xFFFFFFFFull) | word;
    if (index == 1) v = (v & 0xFFFFFFFFull) | (uint64_t(word) << 32);
    value = static_cast<T>(v);
  } else {
    value[index] = word;
  }
}

template <typename T>
uint64_t get_bits(const T& value, int lsb, int width) {
  uint64_t result = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    result |= uint64_t((word_of(value, bit / 32) >> (bit % 32)) & 1) << i;
  }
  return result;
}

template <typename T>
void set_bits(T& value, int lsb, int width, uint64_t field) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t word = word_of(value, bit / 32);
    uint32_t mask = 1u << (bit % 32);
    word = ((field >> i) & 1) ? (word | mask) : (word & ~mask);
    set_word(value, bit / 32, word);
  }
}

template <typename T>
void clear_all(T& value, int width) {
  for (int w = 0; w < (width + 31) / 32; w++) set_word(value, w, 0);
}

// Hex string of a 512-bit value into 16 32-bit lanes, lane 0 first
std::vector<uint32_t> parse_wide(const std::string& hex, int words) {
  std::vector<uint32_t> result(words, 0);
  int bit = 0;
  for (int i = int(hex.size()) - 1; i >= 0 && bit < 32 * words; i--, bit += 4) {
    char c = hex[i];
    uint32_t nibble = (c >= '0' && c <= '9') ? c - '0' : (c >= 'a' && c <= 'f') ? c - 'a' + 10 : c - 'A' + 10;
    result[bit / 32] |= nibble << (bit % 32);
  }
  return result;
}

struct CrcParams {
  bool known = false;
  unsigned width = 0;
  uint64_t poly = 0, init = 0, xorout = 0;
  bool reflect = false;
};

// Bitwise CRC of the parametrized model, the testbench's own reference for guards
uint64_t bitwise_crc_step(const CrcParams& crc, uint64_t reg, uint8_t byte) {
  const uint64_t mask = crc.width == 64 ? ~0ull : (1ull << crc.width) - 1;
  const uint64_t top = 1ull << (crc.width - 1);
  for (int step = 0; step < 8; step++) {
    const int bit = crc.reflect ? (byte >> step) & 1 : (byte >> (7 - step)) & 1;
    const bool feedback = ((reg & top) != 0) != (bit != 0);
    reg = (reg << 1) & mask;
    if (feedback) reg ^= crc.poly & mask;
  }
  return reg;
}

uint64_t bitwise_crc_final(const CrcParams& crc, uint64_t reg) {
  const uint64_t mask = crc.width == 64 ? ~0ull : (1ull << crc.width) - 1;
  if (crc.reflect) {
    uint64_t reflected = 0;
    for (unsigned i = 0; i < crc.width; i++) reflected |= ((reg >> i) & 1) << (crc.width - 1 - i);
    reg = reflected;
  }
  return (reg ^ crc.xorout) & mask;
}

uint64_t bitwise_crc(const CrcParams& crc, const uint8_t* data, size_t length) {
  uint64_t reg = crc.init;
  for (size_t i = 0; i < length; i++) reg = bitwise_crc_step(crc, reg, data[i]);
  return bitwise_crc_final(crc, reg);
}

// Place one CRC in its 8-byte element, most significant byte first and zero after the CRC's bytes
void place_guard(std::vector<uint8_t>& vector, int element, uint64_t crc, unsigned width) {
  const int bytes = int((width + 7) / 8);
  for (int j = 0; j < kElementBytes; j++)
    vector[kElementBytes * element + j] = j < bytes ? uint8_t(crc >> (8 * (bytes - 1 - j))) : 0;
}

// Catalogue check values and the placement examples of the guard command
std::string check_guard_helpers() {
  struct Check {
    const char* name;
    CrcParams crc;
    uint64_t value;
  };
  const Check checks[] = {
      {"CRC-64/NVME", {true, 64, 0xAD93D23594C93659ull, ~0ull, ~0ull, true}, 0xAE8B14860A799888ull},
      {"CRC-32C", {true, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, true}, 0xE3069283},
      {"CRC-16/T10-DIF", {true, 16, 0x8BB7, 0, 0, false}, 0xD0DB},
      {"CRC-32", {true, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, true}, 0xCBF43926},
  };
  const uint8_t text[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  for (const Check& check : checks) {
    const uint64_t got = bitwise_crc(check.crc, text, sizeof text);
    if (got != check.value) {
      char message[120];
      std::snprintf(message, sizeof message, "bitwise %s gives %llx, not its check value %llx", check.name,
                    (unsigned long long)got, (unsigned long long)check.value);
      return message;
    }
  }
  std::vector<uint8_t> vector(kVectorBytes, 0xEE);
  place_guard(vector, 0, 0x1122334455667788ull, 64);
  place_guard(vector, 1, 0xD0DB, 16);
  place_guard(vector, 7, 0xE3069283, 32);
  const uint8_t want[3][8] = {{0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77, 0x88},
                              {0xD0, 0xDB, 0, 0, 0, 0, 0, 0},
                              {0xE3, 0x06, 0x92, 0x83, 0, 0, 0, 0}};
  const int elements[3] = {0, 1, 7};
  for (int e = 0; e < 3; e++)
    for (int j = 0; j < kElementBytes; j++)
      if (vector[kElementBytes * elements[e] + j] != want[e][j]) return "guard placement differs from its examples";
  return "";
}

struct Op {
  int kind = 0;
  int mode = 0, dst = 0, ctx = 0, zero = 0, fault = 0, commit = 1, field = 0;
  uint64_t start = 0, length = 0, seed = 0, value = 0;
  int ev0 = 0, ev1 = 0;
  uint32_t data0 = 0, data1 = 0;
  uint32_t exec = 0;
  uint64_t mask = 0;
  std::vector<uint32_t> vd, va, expect_data;
  uint64_t expect_byte_en = 0;
  CrcParams crc;

  // Guard command: start, length hold A and S
  int count = 0, width = 0;
  uint64_t distance = 0;
  std::vector<uint64_t> crcs;
  std::vector<uint8_t> guard;

  // Core reset and its trigger
  std::string stage;
  int block = 0, delay = 0, hold = 0;
};

struct Beat {
  uint64_t addr, end;
  int block;
};

// A queued command with its block reads in order, each with the end of the bytes it covers
struct Command {
  int index;
  uint8_t seq;
  std::vector<Beat> beats;
  uint64_t hi;
  int blocks;
  int accepted = 0;
  int presented = 0;
  int delivered = 0;
  bool written = false;
  bool ring_wait = false;
  const Op* op;
};

struct Pending {
  uint64_t due;
  int tag;
  int command;
  std::vector<uint8_t> data;
};

// Results in issue order: scalar results of ccmd and guard writes
struct Completion {
  const Op* op;
  int command;
  bool guard;
  int ctx;
};

struct VectorUpdate {
  const Op* op;
  uint64_t cycle;
};

bool uses_context(const Op& op) { return op.kind == kOpVguard || (op.kind == kOpCcmd && (op.mode & 1)); }

class Bench {
 public:
  Bench(VerilatedContext* context, const std::string& dir, const std::string& name)
      : context_(context), name_(name), rng_(12345) {
    dut_ = std::make_unique<Vbmt_ccu>(context_);
    load(dir);
  }

  int run();

 private:
  void load(const std::string& dir);
  void fail(const std::string& reason) {
    if (errors_ == 0) first_error_ = reason;
    errors_++;
    if (errors_ < 6) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, reason.c_str());
  }
  void tick();
  void drive_idle_uop();
  bool try_issue(const Op& op);
  void memory_inputs();
  void ring_inputs();
  void lsu_inputs();
  void check_outputs();
  bool ring_unwritten(uint64_t addr, uint64_t end) const;
  void check_unread();
  void check_model();
  void check_guards();
  void check_context_use(uint8_t inuse);
  void check_quiet(const char* when);
  bool scalar_write();
  bool guard_write();
  void core_reset(const Op& op);
  void reset_trigger();
  bool idle() const;
  bool chance(int permille) { return int(rng_() % 1000) < permille; }

  VerilatedContext* context_;
  std::unique_ptr<Vbmt_ccu> dut_;
  std::string name_;
  std::mt19937_64 rng_;
  std::map<std::string, long> knobs_;
  std::vector<Op> ops_;
  std::vector<uint8_t> memory_, shadow_;
  bool has_shadow_ = false;

  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::string first_error_;
  uint8_t seq_ = 0;

  // EX1 of the uop presented in the previous cycle
  const Op* ex1_op_ = nullptr;
  const Op* ex1_now_ = nullptr;
  uint8_t ex1_seq_ = 0;

  std::deque<Command> commands_;
  std::deque<Completion> completions_;
  std::deque<VectorUpdate> expect_vector_;
  std::array<int, 4> ctx_use_{};
  std::array<bool, 4> released_{};
  size_t request_command_ = 0;
  std::deque<Command*> stream_;
  std::vector<Pending> pending_;
  std::map<int, bool> tag_busy_;
  bool prev_req_waiting_ = false;
  std::deque<std::pair<uint8_t, uint64_t>> lsu_pending_;
  uint64_t last_lsu_release_ = 0;

  // Ring state
  bool ring_on_ = false;
  uint64_t ring_wr_ = 0, ring_free_end_ = 0, ring_step_ = 0, ring_period_ = 1;

  // Guard write notice of this cycle and the two before, bit 0 this cycle
  uint64_t due_bits_ = 0;
  std::vector<uint64_t> guard_writes_;
  std::set<uint64_t> vcupd_writes_;
  uint64_t vcupd_holds_ = 0;

  // Core reset waiting for its stage, and the cycle after one
  const Op* reset_target_ = nullptr;
  size_t reset_op_ = 0;
  int reset_seen_ = 0;
  bool reset_armed_ = false;
  bool after_reset_ = false;
  uint64_t resets_ = 0;

  // Evidence that a test reached its condition
  uint64_t ready_low_cycles_ = 0, reordered_ = 0, ring_mid_ = 0, guard_commits_ = 0, faults_ = 0;

  // Rate and latency measurement
  uint64_t first_issue_ = 0, last_result_ = 0, total_bytes_ = 0;
  std::map<const Op*, uint64_t> issue_cycle_;
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> latency_by_length_;
  uint64_t guard_latency_min_ = ~0ull, guard_latency_max_ = 0;
  bool issued_any_ = false;
};

void Bench::load(const std::string& dir) {
  std::ifstream mem(dir + "/" + name_ + ".mem", std::ios::binary);
  memory_.assign(std::istreambuf_iterator<char>(mem), std::istreambuf_iterator<char>());
  if (memory_.size() != kDmemBytes) {
    std::printf("FAIL %s: memory image missing\n", name_.c_str());
    std::exit(1);
  }
  std::ifstream sh(dir + "/" + name_ + ".shadow", std::ios::binary);
  if (sh) {
    shadow_.assign(std::istreambuf_iterator<char>(sh), std::istreambuf_iterator<char>());
    has_shadow_ = shadow_.size() == kDmemBytes;
  }
  std::ifstream in(dir + "/" + name_ + ".txt");
  std::string line;
  CrcParams params[4];
  while (std::getline(in, line)) {
    std::istringstream s(line);
    std::string word;
    s >> word;
    if (word == "knobs") {
      std::string kv;
      while (s >> kv) {
        auto eq = kv.find('=');
        knobs_[kv.substr(0, eq)] = std::stol(kv.substr(eq + 1));
      }
    } else if (word == "ring") {
      s >> ring_wr_ >> ring_free_end_ >> ring_step_ >> ring_period_;
      ring_on_ = true;
    } else if (word == "crc") {
      int ctx = -1, reflect = 0;
      CrcParams crc;
      std::string poly, init, xorout;
      s >> ctx >> crc.width >> poly >> reflect >> init >> xorout;
      if (!s || ctx < 0 || ctx > 3) {
        std::printf("FAIL %s: unreadable line: %s\n", name_.c_str(), line.c_str());
        std::exit(1);
      }
      crc.poly = std::stoull(poly, nullptr, 16);
      crc.reflect = reflect != 0;
      crc.init = std::stoull(init, nullptr, 16);
      crc.xorout = std::stoull(xorout, nullptr, 16);
      crc.known = true;
      params[ctx] = crc;
    } else if (word == "ctx") {
      Op op;
      op.kind = kOpCctx;
      std::string value;
      s >> op.ctx >> op.field >> value;
      op.value = std::stoull(value, nullptr, 16);
      ops_.push_back(op);
    } else if (word == "cmd") {
      Op op;
      op.kind = kOpCcmd;
      std::string seed, d0, d1;
      s >> op.mode >> op.dst >> op.start >> op.length >> seed >> op.ctx >> op.zero >> op.fault >> op.commit >> op.ev0 >>
          d0 >> op.ev1 >> d1;
      op.seed = std::stoull(seed, nullptr, 16);
      op.data0 = std::stoul(d0, nullptr, 16);
      op.data1 = std::stoul(d1, nullptr, 16);
      op.crc = params[op.ctx & 3];
      ops_.push_back(op);
    } else if (word == "vcupd") {
      Op op;
      op.kind = kOpVcupd;
      std::string exec, mask, vd, va, data, byte_en;
      s >> op.dst >> exec >> mask >> vd >> va >> data >> byte_en;
      op.exec = std::stoul(exec, nullptr, 16);
      op.mask = std::stoull(mask, nullptr, 16);
      op.vd = parse_wide(vd, 16);
      op.va = parse_wide(va, 16);
      op.expect_data = parse_wide(data, 16);
      op.expect_byte_en = std::stoull(byte_en, nullptr, 16);
      ops_.push_back(op);
    } else if (word == "guard") {
      Op op;
      op.kind = kOpVguard;
      s >> op.dst >> op.ctx >> op.count >> op.start >> op.length >> op.distance >> op.fault >> op.commit >> op.width;
      if (!s || op.ctx < 0 || op.ctx > 3) {
        std::printf("FAIL %s: unreadable line: %s\n", name_.c_str(), line.c_str());
        std::exit(1);
      }
      std::string value;
      while (s >> value) op.crcs.push_back(std::stoull(value, nullptr, 16));
      const size_t want = op.fault == 0 && op.commit ? size_t(op.count) : 0;
      if (op.crcs.size() != want) {
        std::printf("FAIL %s: guard line with %zu CRCs for count %d: %s\n", name_.c_str(), op.crcs.size(), op.count,
                    line.c_str());
        std::exit(1);
      }
      op.crc = params[op.ctx];
      ops_.push_back(op);
    } else if (word == "reset") {
      Op op;
      op.kind = kOpReset;
      s >> op.stage >> op.block >> op.delay >> op.hold;
      if (!s || (op.stage != "queue" && op.stage != "read" && op.stage != "reduce" && op.stage != "due")) {
        std::printf("FAIL %s: unreadable line: %s\n", name_.c_str(), line.c_str());
        std::exit(1);
      }
      for (auto& p : params) p = CrcParams();
      ops_.push_back(op);
    } else if (word == "drain") {
      Op op;
      op.kind = kOpDrain;
      ops_.push_back(op);
    } else if (!word.empty()) {
      std::printf("FAIL %s: unknown line: %s\n", name_.c_str(), line.c_str());
      std::exit(1);
    }
  }
  rng_.seed(std::hash<std::string>{}(name_) & 0xFFFFFFFF);
}

void Bench::drive_idle_uop() { clear_all(dut_->pipe_ccu_uop, kUopBits); }

bool Bench::try_issue(const Op& op) {
  if ((op.kind == kOpCcmd || op.kind == kOpVguard) && !dut_->ccu_pipe_ready) return false;
  if (op.kind == kOpCctx && ((dut_->ccu_pipe_ctx_inuse >> op.ctx) & 1)) return false;

  // Hold a command behind a context write of its context in EX1, and a vcupd in a cycle of guard notice
  if (uses_context(op) && ex1_now_ && ex1_now_->kind == kOpCctx && ex1_now_->ctx == op.ctx) return false;
  if (op.kind == kOpVcupd && (due_bits_ & 1)) {
    vcupd_holds_++;
    return false;
  }
  auto& u = dut_->pipe_ccu_uop;
  clear_all(u, kUopBits);
  set_bits(u, kUopValid, 1, 1);
  set_bits(u, kUopOp, 6, op.kind);
  set_bits(u, kUopDst, 5, op.dst);
  set_bits(u, kUopCtx, 2, op.ctx);
  set_bits(u, kUopSeq, 8, seq_);
  if (op.kind == kOpCcmd) {
    set_bits(u, kUopOpndA, 32, op.start);
    set_bits(u, kUopOpndB, 32, op.length);
    set_bits(u, kUopOpndC, 32, op.seed);
    set_bits(u, kUopMode, 2, op.mode);
    set_bits(u, kUopZero, 1, op.zero);
  } else if (op.kind == kOpCctx) {
    set_bits(u, kUopOpndA, 32, op.value & 0xFFFFFFFF);
    set_bits(u, kUopOpndB, 32, op.value >> 32);
    set_bits(u, kUopField, 5, op.field);
  } else if (op.kind == kOpVguard) {
    // Mode and option take the count's bits as the syllable places them; exec and mask are noise
    set_bits(u, kUopOpndA, 32, op.start);
    set_bits(u, kUopOpndB, 32, op.length);
    set_bits(u, kUopOpndC, 32, op.distance);
    set_bits(u, kUopCount, 4, op.count);
    set_bits(u, kUopMode, 2, (op.count >> 2) & 3);
    set_bits(u, kUopZero, 1, (op.count >> 1) & 1);
    set_bits(u, kUopExec, 16, rng_());
    set_bits(u, kUopMask, 64, rng_());
  } else {
    set_bits(u, kUopExec, 16, op.exec);
    set_bits(u, kUopMask, 64, op.mask);
    for (int w = 0; w < 16; w++) {
      dut_->vrf_ccu_vd[w] = op.vd[w];
      dut_->vrf_ccu_va[w] = op.va[w];
    }
  }
  return true;
}

void Bench::memory_inputs() {
  dut_->ldm_ccu_req_ready = !chance(knobs_["stall"]);
  clear_all(dut_->ldm_ccu_rsp, 517);
  // Send one due response, picked at random among those due
  std::vector<size_t> due;
  for (size_t i = 0; i < pending_.size(); i++)
    if (pending_[i].due <= cycle_) due.push_back(i);
  if (!due.empty()) {
    size_t pick = due[rng_() % due.size()];
    if (pick != 0) reordered_++;
    Pending p = pending_[pick];
    pending_.erase(pending_.begin() + pick);
    set_bits(dut_->ldm_ccu_rsp, kRspValid, 1, 1);
    set_bits(dut_->ldm_ccu_rsp, kRspTag, 4, p.tag);
    for (int j = 0; j < kBlock; j++) set_bits(dut_->ldm_ccu_rsp, kRspData + 8 * j, 8, p.data[j]);
    tag_busy_[p.tag] = false;
    commands_[p.command].delivered++;
  }
}

void Bench::ring_inputs() {
  clear_all(dut_->periph_ccu_ring, 37);
  if (!ring_on_) return;
  if (cycle_ % ring_period_ == 0 && ring_wr_ != ring_free_end_) {
    for (uint64_t a = ring_wr_; a < ring_wr_ + ring_step_; a++) memory_[a] = shadow_[a];
    ring_wr_ += ring_step_;
    if (ring_wr_ >= kDmemBytes) ring_wr_ = kRingBase;
  }
  set_bits(dut_->periph_ccu_ring, kRingActive, 1, 1);
  set_bits(dut_->periph_ccu_ring, kRingWrPtr, 18, ring_wr_);
  set_bits(dut_->periph_ccu_ring, kRingFreeEnd, 18, ring_free_end_);
}

void Bench::lsu_inputs() {
  while (!lsu_pending_.empty() && lsu_pending_.front().second <= cycle_) lsu_pending_.pop_front();
  dut_->lsu_ccu_pending_valid = !lsu_pending_.empty();
  dut_->lsu_ccu_pending_seq = lsu_pending_.empty() ? 0 : lsu_pending_.front().first;
}

bool seq_older(uint8_t a, uint8_t b) {
  uint8_t diff = uint8_t(b - a);
  return diff != 0 && !(diff & 0x80);
}

// Compare every expected CRC of the file with the reference model over the bytes the unit will read
void Bench::check_model() {
  const auto begin = std::chrono::steady_clock::now();
  const std::vector<uint8_t>& bytes = has_shadow_ ? shadow_ : memory_;
  size_t checked = 0;
  for (const Op& op : ops_) {
    if (op.kind != kOpCcmd || !(op.mode & 1) || op.fault || !op.commit || !op.ev0) continue;
    if (!op.crc.known) {
      fail("CRC command on a context with no CRC parameters in the test file");
      continue;
    }
    if (op.start + op.length > bytes.size()) {
      fail("CRC command reads past the memory image");
      continue;
    }

    // The unit writes the high half of a CRC wider than 32 bits to the second register
    const uint64_t model = bmt::crc_bitwise(op.crc.width, op.crc.poly, op.crc.reflect, op.crc.init, op.crc.xorout,
                                            bytes.data() + op.start, op.length);
    const bool pair = op.mode == 1 && op.crc.width > 32;
    const uint64_t expected = pair ? (uint64_t(op.data1) << 32 | op.data0) : op.data0;
    if (expected != (pair ? model : model & 0xFFFFFFFF) || (pair && !op.ev1)) {
      char text[200];
      std::snprintf(text, sizeof text, "expected CRC %llx of start %llu length %llu ctx %d differs from the model's %llx",
                    (unsigned long long)expected, (unsigned long long)op.start, (unsigned long long)op.length, op.ctx,
                    (unsigned long long)model);
      fail(text);
    }
    checked++;
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("  model: %zu expected CRCs compared with the reference model in %.2f s\n", checked, seconds);
  check_guards();
}

// Recompute every guard CRC with the testbench's bitwise CRC and place the results
void Bench::check_guards() {
  const auto begin = std::chrono::steady_clock::now();
  const std::string helpers = check_guard_helpers();
  if (!helpers.empty()) fail(helpers);
  const std::vector<uint8_t>& bytes = has_shadow_ ? shadow_ : memory_;

  // Share one pass over the bytes among the blocks that start at the same address
  std::map<std::pair<uint64_t, std::string>, std::vector<uint64_t>> prefixes;
  auto key_of = [](const CrcParams& crc) {
    return std::to_string(crc.width) + " " + std::to_string(crc.poly) + " " + std::to_string(crc.reflect) + " " +
           std::to_string(crc.init) + " " + std::to_string(crc.xorout);
  };
  std::map<std::pair<uint64_t, std::string>, std::pair<uint64_t, CrcParams>> longest;
  for (Op& op : ops_) {
    if (op.kind != kOpVguard || op.crcs.empty()) continue;
    if (!op.crc.known || op.crc.width != unsigned(op.width)) {
      fail("guard command on a context whose CRC parameters the test file does not give");
      op.crcs.clear();
      continue;
    }
    for (int k = 0; k < op.count; k++) {
      const uint64_t start = op.start + k * op.distance;
      auto& entry = longest[{start, key_of(op.crc)}];
      entry.first = std::max(entry.first, op.length);
      entry.second = op.crc;
    }
  }
  for (auto& [key, entry] : longest) {
    const uint64_t start = key.first;
    const CrcParams& crc = entry.second;
    if (start + entry.first > bytes.size()) {
      fail("guard block reads past the memory image");
      continue;
    }
    std::vector<uint64_t>& values = prefixes[key];
    values.resize(entry.first + 1);
    uint64_t reg = crc.init;
    values[0] = bitwise_crc_final(crc, reg);
    for (uint64_t i = 0; i < entry.first; i++) {
      reg = bitwise_crc_step(crc, reg, bytes[start + i]);
      values[i + 1] = bitwise_crc_final(crc, reg);
    }
  }

  size_t checked = 0;
  for (Op& op : ops_) {
    if (op.kind != kOpVguard || op.crcs.empty()) continue;
    op.guard.assign(kVectorBytes, 0);
    for (int k = 0; k < op.count; k++) {
      const uint64_t start = op.start + k * op.distance;
      const uint64_t model = prefixes[{start, key_of(op.crc)}][op.length];
      if (model != op.crcs[k]) {
        char text[200];
        std::snprintf(text, sizeof text, "expected guard %llx of block %d at %llu size %llu differs from the bitwise %llx",
                      (unsigned long long)op.crcs[k], k, (unsigned long long)start, (unsigned long long)op.length,
                      (unsigned long long)model);
        fail(text);
      }
      place_guard(op.guard, k, model, op.crc.width);
      checked++;
    }
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  if (checked) std::printf("  model: %zu guard CRCs compared with the bitwise CRC in %.2f s\n", checked, seconds);
}

void Bench::check_unread() {
  std::vector<bool> matched(stream_.size(), false);
  for (int k = 0; k < 4; k++) {
    int base = k * kRangeW;
    if (!get_bits(dut_->ccu_lsu_unread, base + kRangeValid, 1)) continue;
    uint8_t seq = get_bits(dut_->ccu_lsu_unread, base + kRangeSeq, 8);
    uint64_t lo = get_bits(dut_->ccu_lsu_unread, base + kRangeLo, 18);
    uint64_t hi = get_bits(dut_->ccu_lsu_unread, base + kRangeHi, 19);
    bool found = false;
    for (size_t i = 0; i < stream_.size(); i++) {
      Command* c = stream_[i];
      if (c->seq != seq || c->accepted >= c->blocks || matched[i]) continue;
      found = matched[i] = true;
      // The range runs from the first beat not yet accepted to the end of the last block
      uint64_t want_lo = c->beats[c->accepted].addr;
      if (lo != want_lo || hi != c->hi) {
        char text[200];
        std::snprintf(text, sizeof text, "unread range [%llx, %llx) of seq %d, expected [%llx, %llx)%s",
                      (unsigned long long)lo, (unsigned long long)hi, seq, (unsigned long long)want_lo,
                      (unsigned long long)c->hi, lo > want_lo || hi < c->hi ? ", releasing bytes not yet read" : "");
        fail(text);
      }
      break;
    }
    if (!found) fail("unread range reported for no unread command");
  }
  for (size_t i = 0; i < stream_.size(); i++)
    if (!matched[i] && stream_[i]->accepted < stream_[i]->blocks) fail("unread command missing from the ranges");
}

// Whether bytes [addr, end) reach ring bytes not yet written
bool Bench::ring_unwritten(uint64_t addr, uint64_t end) const {
  uint64_t ring_size = kDmemBytes - kRingBase;
  uint64_t unwritten = (ring_free_end_ - ring_wr_ + ring_size) % ring_size;
  for (uint64_t a = std::max<uint64_t>(addr, kRingBase); a < end; a++)
    if ((a - ring_wr_ + ring_size) % ring_size < unwritten) return true;
  return false;
}

void Bench::check_outputs() {
  while (request_command_ < commands_.size() && commands_[request_command_].presented >= commands_[request_command_].blocks)
    request_command_++;

  // Note a guard command whose next block after the first waits for ingress
  if (ring_on_ && request_command_ < commands_.size()) {
    Command& c = commands_[request_command_];
    if (c.presented < c.blocks && !c.ring_wait && c.beats[c.presented].block > 0) {
      const Beat& beat = c.beats[c.presented];
      if (ring_unwritten(beat.addr, std::min<uint64_t>(beat.addr + kBlock, beat.end))) {
        c.ring_wait = true;
        ring_mid_++;
      }
    }
  }

  // Block requests, first presentation and acceptance
  if (dut_->ccu_ldm_req_valid) {
    uint64_t addr = get_bits(dut_->ccu_ldm_req, kReqAddr, 18);
    int tag = get_bits(dut_->ccu_ldm_req, kReqTag, 4);
    if (request_command_ >= commands_.size()) {
      fail("block request with no command");
    } else {
      Command& c = commands_[request_command_];
      const Beat& beat = c.beats[c.presented];
      if (!prev_req_waiting_) {
        if (addr != beat.addr) {
          char text[160];
          std::snprintf(text, sizeof text, "block request at %llx, expected %llx (beat %d of seq %d)",
                        (unsigned long long)addr, (unsigned long long)beat.addr, c.presented, c.seq);
          fail(text);
        }
        for (auto& entry : lsu_pending_)
          if (!seq_older(c.seq, entry.first)) fail("block read before an older load-store access entered the window");
        if (ring_on_ && ring_unwritten(addr, std::min<uint64_t>(addr + kBlock, beat.end)))
          fail("block read reaches ring bytes not yet written");
        if (tag_busy_[tag]) fail("block request reuses an outstanding tag");
      }
      if (dut_->ldm_ccu_req_ready) {
        Pending p;
        long lat_min = knobs_["lat_min"], lat_max = knobs_["lat_max"];
        p.due = cycle_ + lat_min + (lat_max > lat_min ? rng_() % (lat_max - lat_min + 1) : 0);
        p.tag = tag;
        p.command = c.index;
        p.data.resize(kBlock);
        for (int j = 0; j < kBlock; j++) p.data[j] = addr + j < kDmemBytes ? memory_[addr + j] : 0xEE;
        pending_.push_back(p);
        tag_busy_[tag] = true;
        c.presented++;
        c.accepted++;
      }
    }
  }
  prev_req_waiting_ = dut_->ccu_ldm_req_valid && !dut_->ldm_ccu_req_ready;

  // Scalar results and guard writes leave in issue order; both may come in one cycle
  bool scalar = get_bits(dut_->ccu_pipe_sreg_wr, kSregValid, 1);
  bool second = get_bits(dut_->ccu_pipe_sreg_wr, kSregW + kSregValid, 1);
  if (second && !scalar) fail("second result register written alone");

  // A write two cycles after a notice is a guard write, and a write on a vcupd's cycle is the vcupd's
  bool vector = get_bits(dut_->ccu_vrf_wr, kVregValid, 1);
  bool noticed = (due_bits_ >> 2) & 1;
  bool update = !expect_vector_.empty() && expect_vector_.front().cycle == cycle_;
  if (noticed && update) fail("guard write notice two cycles before a vcupd write");
  bool guard = vector && !update;
  if (guard && !noticed) fail("guard write without its notice two cycles before");
  if (noticed && !update && !vector) fail("guard write notice with no write two cycles later");

  if (!completions_.empty() && completions_.front().guard) {
    if (guard) guard = !guard_write();
    if (scalar) scalar = !scalar_write();
  } else {
    if (scalar) scalar = !scalar_write();
    if (guard) guard = !guard_write();
  }
  if (scalar) fail("result written with no command outstanding");
  if (guard) fail("vector write with neither a vcupd nor a guard command outstanding");

  // Vector updates, written in the cycle after EX1
  if (update) {
    const Op* op = expect_vector_.front().op;
    expect_vector_.pop_front();
    if (!vector) {
      fail("vcupd write missing in the cycle after its EX1");
    } else {
      vcupd_writes_.insert(cycle_);
      uint64_t byte_en = get_bits(dut_->ccu_vrf_wr, kVregByteEn, 64);
      if (get_bits(dut_->ccu_vrf_wr, kVregIdx, 5) != uint64_t(op->dst) || byte_en != op->expect_byte_en)
        fail("vector update register or byte enables differ");
      for (int lane = 0; lane < 16; lane++) {
        uint32_t got = get_bits(dut_->ccu_vrf_wr, kVregData + 32 * lane, 32);
        bool enabled = (byte_en >> (4 * lane)) & 1;
        if (enabled && (got & 0xFFFF) != (op->expect_data[lane] & 0xFFFF)) {
          char text[120];
          std::snprintf(text, sizeof text, "vcupd lane %d: %04x, expected %04x", lane, got & 0xFFFF,
                        op->expect_data[lane] & 0xFFFF);
          fail(text);
        }
      }
    }
  }
}

// Takes the scalar result of the oldest command, or returns false when the oldest is a guard
bool Bench::scalar_write() {
  if (completions_.empty() || completions_.front().guard) {
    if (completions_.empty()) return false;
    fail("scalar result ahead of an older guard write");
    return true;
  }
  const Completion done = completions_.front();
  const Op* op = done.op;
  completions_.pop_front();
  if (done.ctx >= 0) {
    ctx_use_[done.ctx]--;
    released_[done.ctx] = true;
  }
  commands_[done.command].written = true;
  bool second = get_bits(dut_->ccu_pipe_sreg_wr, kSregW + kSregValid, 1);
  uint32_t idx0 = get_bits(dut_->ccu_pipe_sreg_wr, kSregIdx, 5);
  uint32_t data0 = get_bits(dut_->ccu_pipe_sreg_wr, kSregData, 32);
  uint32_t idx1 = get_bits(dut_->ccu_pipe_sreg_wr, kSregW + kSregIdx, 5);
  uint32_t data1 = get_bits(dut_->ccu_pipe_sreg_wr, kSregW + kSregData, 32);
  if (idx0 != uint32_t(op->dst) || data0 != op->data0 || second != bool(op->ev1) ||
      (second && (idx1 != uint32_t(op->dst + 1) || data1 != op->data1))) {
    char text[200];
    std::snprintf(text, sizeof text,
                  "result of mode %d start %llu length %llu ctx %d: r%u=%08x%s r%u=%08x, expected r%d=%08x %s%08x",
                  op->mode, (unsigned long long)op->start, (unsigned long long)op->length, op->ctx, idx0, data0,
                  second ? "" : " (no second)", idx1, data1, op->dst, op->data0, op->ev1 ? "and " : "no second ",
                  op->data1);
    fail(text);
  }
  last_result_ = cycle_;
  uint64_t latency = cycle_ - issue_cycle_[op];
  auto it = latency_by_length_.find(op->length);
  if (it == latency_by_length_.end()) {
    latency_by_length_[op->length] = {latency, latency};
  } else {
    it->second.first = std::min(it->second.first, latency);
    it->second.second = std::max(it->second.second, latency);
  }
  return true;
}

// Takes the guard write of the oldest command, or returns false when the oldest has a scalar result
bool Bench::guard_write() {
  if (completions_.empty() || !completions_.front().guard) {
    if (completions_.empty()) return false;
    fail("guard write ahead of an older scalar result");
    return true;
  }
  const Completion done = completions_.front();
  const Op* op = done.op;
  completions_.pop_front();
  ctx_use_[done.ctx]--;
  released_[done.ctx] = true;
  commands_[done.command].written = true;
  guard_writes_.push_back(cycle_);

  // The whole register, every byte enabled
  uint64_t byte_en = get_bits(dut_->ccu_vrf_wr, kVregByteEn, 64);
  uint32_t idx = get_bits(dut_->ccu_vrf_wr, kVregIdx, 5);
  char text[240];
  if (idx != uint32_t(op->dst) || byte_en != ~0ull) {
    std::snprintf(text, sizeof text, "guard write to v%u with byte enables %016llx, expected v%d and all 64", idx,
                  (unsigned long long)byte_en, op->dst);
    fail(text);
  }
  for (int element = 0; element < kGuardElements; element++) {
    uint64_t got = 0, want = 0;
    for (int j = 0; j < kElementBytes; j++) {
      const int byte = kElementBytes * element + j;
      got = got << 8 | get_bits(dut_->ccu_vrf_wr, kVregData + 8 * byte, 8);
      want = want << 8 | op->guard[byte];
    }
    if (got != want) {
      std::snprintf(text, sizeof text,
                    "guard of ctx %d (width %d) count %d start %llu size %llu distance %llu: element %d bytes "
                    "%016llx, expected %016llx",
                    op->ctx, op->width, op->count, (unsigned long long)op->start, (unsigned long long)op->length,
                    (unsigned long long)op->distance, element, (unsigned long long)got, (unsigned long long)want);
      fail(text);
      break;
    }
  }
  last_result_ = cycle_;
  const uint64_t latency = cycle_ - issue_cycle_[op];
  guard_latency_min_ = std::min(guard_latency_min_, latency);
  guard_latency_max_ = std::max(guard_latency_max_, latency);
  return true;
}

// A context is in use from EX1 until the result write of every committed command that uses it
void Bench::check_context_use(uint8_t inuse) {
  for (int c = 0; c < 4; c++) {
    const bool bit = (inuse >> c) & 1;
    const bool ex1 = ex1_now_ && uses_context(*ex1_now_) && ex1_now_->ctx == c;
    const bool committed = ctx_use_[c] > 0;
    const bool must = committed || (ex1 && ex1_now_->fault == 0 && ex1_now_->commit);
    const bool allowed = must || ex1 || released_[c];
    if (must && !bit) fail("context " + std::to_string(c) + " not in use while a command uses it");
    if (bit && !allowed) fail("context " + std::to_string(c) + " in use with no command on it");
  }
}

// Nothing leaves the unit during a core reset
void Bench::check_quiet(const char* when) {
  bool quiet = !dut_->ccu_ldm_req_valid && !get_bits(dut_->ccu_pipe_sreg_wr, kSregValid, 1) &&
               !get_bits(dut_->ccu_pipe_sreg_wr, kSregW + kSregValid, 1) &&
               !get_bits(dut_->ccu_vrf_wr, kVregValid, 1) && !dut_->ccu_pipe_vwr_due &&
               !get_bits(dut_->ccu_pipe_fault, 4, 1) && !dut_->ccu_pipe_ctx_inuse;
  for (int k = 0; k < 4; k++) quiet &= !get_bits(dut_->ccu_lsu_unread, k * kRangeW + kRangeValid, 1);
  if (!quiet) fail(std::string("output active ") + when);
}

bool Bench::idle() const {
  return completions_.empty() && expect_vector_.empty() && stream_.empty() && pending_.empty() && !ex1_op_ &&
         !dut_->ccu_busy;
}

// Assert the core reset for the op's cycles and drop every command, response and notice
void Bench::core_reset(const Op& op) {
  drive_idle_uop();
  dut_->pipe_all_commit = 0;
  clear_all(dut_->ldm_ccu_rsp, 517);
  dut_->rst_n = 0;
  dut_->eval();
  for (int i = 0; i < op.hold; i++) {
    check_quiet("during the core reset");
    tick();
  }
  check_quiet("during the core reset");

  commands_.clear();
  stream_.clear();
  request_command_ = 0;
  pending_.clear();
  tag_busy_.clear();
  completions_.clear();
  expect_vector_.clear();
  ctx_use_.fill(0);
  released_.fill(false);
  lsu_pending_.clear();
  ex1_op_ = nullptr;
  due_bits_ = 0;
  prev_req_waiting_ = false;
  reset_target_ = nullptr;
  reset_seen_ = 0;
  reset_armed_ = false;
  resets_++;

  dut_->rst_n = 1;
  dut_->eval();
  after_reset_ = true;
}

// Arm the core reset once the guard command ahead of it has spent the op's delay at its stage
void Bench::reset_trigger() {
  const Op& op = ops_[reset_op_];
  const Command* target = nullptr;
  for (auto it = commands_.rbegin(); it != commands_.rend(); ++it)
    if (it->op == reset_target_) {
      target = &*it;
      break;
    }
  if (!target) return;
  if (target->written) {
    fail("guard command written before its core reset stage " + op.stage);
    reset_armed_ = true;
    return;
  }
  const int per_block = target->blocks / std::max(1, reset_target_->count);
  bool at_stage = false;
  if (op.stage == "queue") {
    at_stage = target->accepted == 0;
  } else if (op.stage == "read") {
    at_stage = target->accepted > op.block * per_block && target->accepted < (op.block + 1) * per_block;
  } else if (op.stage == "reduce") {
    at_stage = target->delivered == target->blocks && !(due_bits_ & 1);
  } else {
    at_stage = (due_bits_ & 1) && !completions_.empty() && completions_.front().op == reset_target_;
  }
  if (at_stage) {
    if (reset_seen_++ >= op.delay) reset_armed_ = true;
  } else if (reset_seen_ > 0) {
    fail("guard command left core reset stage " + op.stage + " before the reset");
    reset_armed_ = true;
  }
}

void Bench::tick() {
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  cycle_++;
}

int Bench::run() {
  int start_errors = context_->errorCount();
  check_model();

  // Start with the reset high for one step, so that its assertion is a falling edge
  dut_->rst_n = 1;
  dut_->clk = 0;
  drive_idle_uop();
  dut_->pipe_all_commit = 0;
  dut_->eval();
  dut_->rst_n = 0;
  dut_->eval();
  for (int i = 0; i < 4; i++) tick();
  dut_->rst_n = 1;
  dut_->eval();

  size_t next = 0;
  uint64_t idle_since = 0;
  long watchdog = knobs_["watchdog"];
  constexpr uint64_t kStallCycles = 20000;
  size_t last_progress = ~size_t(0);
  uint64_t progress_cycle = 0;
  long rate = knobs_["rate"];
  while (true) {
    if (reset_armed_) {
      core_reset(ops_[reset_op_]);
      next = reset_op_ + 1;
    }
    ring_inputs();
    lsu_inputs();
    memory_inputs();
    dut_->eval();
    check_unread();
    if (!dut_->ccu_pipe_ready) ready_low_cycles_++;
    due_bits_ = (due_bits_ << 1) | (dut_->ccu_pipe_vwr_due & 1);
    const uint8_t inuse = dut_->ccu_pipe_ctx_inuse;
    released_.fill(false);

    if (!dut_->ccu_busy && (!completions_.empty() || !stream_.empty() || !expect_vector_.empty()))
      fail("unit not busy with a command or vcupd in flight");

    // The first cycle after a core reset finds the unit empty and ready
    if (after_reset_ && (!dut_->ccu_pipe_ready || dut_->ccu_busy || inuse || dut_->ccu_pipe_vwr_due))
      fail("unit not empty and ready in the first cycle after a core reset");

    // EX1: faults and commit
    dut_->pipe_all_commit = 1;
    if (ex1_op_) {
      const Op* op = ex1_op_;
      if (op->kind == kOpCcmd || op->kind == kOpVguard) {
        bool valid = get_bits(dut_->ccu_pipe_fault, 4, 1);
        int cause = get_bits(dut_->ccu_pipe_fault, 0, 4);
        if ((valid ? cause : 0) != op->fault) {
          char text[200];
          std::snprintf(text, sizeof text, "fault %d of %s start %llu length %llu count %d distance %llu, expected %d",
                        valid ? cause : 0, op->kind == kOpVguard ? "vguard" : "ccmd", (unsigned long long)op->start,
                        (unsigned long long)op->length, op->count, (unsigned long long)op->distance, op->fault);
          fail(text);
        }
        // Kill the bundle on either fault, so that a missed fault does not start a command out of range
        faults_ += valid;
        bool commit = !valid && op->fault == 0 && op->commit;
        dut_->pipe_all_commit = commit;
        if (commit) {
          Command c{int(commands_.size()), ex1_seq_};
          if (op->kind == kOpCcmd) {
            for (uint64_t offset = 0; offset < op->length; offset += kBlock)
              c.beats.push_back({op->start + offset, op->start + op->length, 0});
            c.hi = op->start + op->length;
            total_bytes_ += op->length;
          } else {
            // Each block is read from its own start
            for (int k = 0; k < op->count; k++) {
              const uint64_t block = op->start + k * op->distance;
              for (uint64_t offset = 0; offset < op->length; offset += kBlock)
                c.beats.push_back({block + offset, block + op->length, k});
            }
            c.hi = op->start + (op->count - 1) * op->distance + op->length;
            total_bytes_ += op->count * op->length;
            guard_commits_++;
          }
          c.blocks = int(c.beats.size());
          c.op = op;
          commands_.push_back(c);
          if (c.blocks) stream_.push_back(&commands_.back());
          if (op->kind == kOpVguard || op->ev0) {
            const int ctx = uses_context(*op) ? op->ctx : -1;
            completions_.push_back({op, c.index, op->kind == kOpVguard, ctx});
            if (ctx >= 0) ctx_use_[ctx]++;
          }
        }
      } else if (op->kind == kOpVcupd) {
        expect_vector_.push_back({op, cycle_ + 1});
      }
    } else if (get_bits(dut_->ccu_pipe_fault, 4, 1)) {
      fail("fault with no command in EX1");
    }

    // ID: present the next uop when the unit can take it
    bool ex1_busy = ex1_op_ != nullptr;
    ex1_now_ = ex1_op_;
    ex1_op_ = nullptr;
    drive_idle_uop();
    if (next < ops_.size() && ops_[next].kind == kOpDrain && idle()) next++;
    if (next < ops_.size() && ops_[next].kind == kOpReset && !reset_target_) {
      reset_op_ = next;
      for (size_t i = next; i-- > 0;)
        if (ops_[i].kind == kOpVguard) {
          reset_target_ = &ops_[i];
          break;
        }
      if (!reset_target_) fail("core reset with no guard command ahead of it");
    }
    bool serial_wait = knobs_["serial"] && (!completions_.empty() || ex1_busy || dut_->ccu_busy);
    bool bench_op = next < ops_.size() && (ops_[next].kind == kOpDrain || ops_[next].kind == kOpReset);
    if (next < ops_.size() && !bench_op && !serial_wait && (after_reset_ || !chance(knobs_["gap"]))) {
      if (try_issue(ops_[next])) {
        ex1_op_ = &ops_[next];
        ex1_seq_ = seq_;
        issue_cycle_[ex1_op_] = cycle_;
        if (ops_[next].kind == kOpCcmd || ops_[next].kind == kOpVguard) {
          if (!issued_any_) first_issue_ = cycle_;
          issued_any_ = true;
          if (knobs_["lsu"] && chance(500)) {
            uint64_t release = std::max<uint64_t>(last_lsu_release_, cycle_ + 1 + rng_() % 25);
            last_lsu_release_ = release;
            lsu_pending_.push_back({seq_, release});
          }
        }
        seq_++;
        next++;
      } else if (after_reset_) {
        fail("first access after a core reset held in ID");
      }
    }
    after_reset_ = false;
    dut_->eval();
    if ((dut_->ccu_pipe_vwr_due & 1) != (due_bits_ & 1)) fail("guard write notice follows the micro-op or the commit");
    check_outputs();
    check_context_use(inuse);
    while (!stream_.empty() && stream_.front()->accepted >= stream_.front()->blocks) stream_.pop_front();
    if (reset_target_ && !reset_armed_) reset_trigger();

    if (next >= ops_.size() && !ex1_op_ && completions_.empty() && expect_vector_.empty() && !dut_->ccu_busy) {
      if (idle_since == 0) idle_since = cycle_;
      if (cycle_ - idle_since > 20) break;
    } else {
      idle_since = 0;
    }
    if (long(cycle_) > watchdog) {
      fail("cycle watchdog expired");
      break;
    }

    // Fail early when nothing moves for a long time
    size_t progress = next + completions_.size() + expect_vector_.size() + stream_.size() + pending_.size();
    if (progress != last_progress) {
      last_progress = progress;
      progress_cycle = cycle_;
    } else if (cycle_ - progress_cycle > kStallCycles) {
      fail("progress watchdog expired");
      break;
    }
    tick();
  }
  for (auto& c : commands_)
    if (c.accepted != c.blocks) fail("command read a different number of blocks");
  if (!pending_.empty()) fail("responses left undelivered");

  if (knobs_["expect_full"] && ready_low_cycles_ == 0) fail("the command queue never filled");
  if (knobs_["lat_max"] > knobs_["lat_min"] && reordered_ == 0) fail("no response was returned out of order");
  if (knobs_["expect_ring_mid"] && ring_mid_ == 0) fail("no guard command waited for ingress after its first block");
  int assertion_errors = context_->errorCount() - start_errors;
  if (assertion_errors) fail(std::to_string(assertion_errors) + " assertion failures");

  // Updates written on every cycle from three before to three after a guard write, the one on it held
  if (knobs_["expect_meet"]) {
    std::string tally;
    bool every = vcupd_holds_ > 0;
    for (int offset = -3; offset <= 3; offset++) {
      if (offset == 0) continue;
      uint64_t meets = 0;
      for (uint64_t write : guard_writes_) meets += vcupd_writes_.count(write + offset);
      every &= meets > 0;
      tally += " " + std::to_string(offset) + ":" + std::to_string(meets);
    }
    std::printf("  vcupd writes by cycle from a guard write%s, %llu vcupd held in ID by a notice\n", tally.c_str(),
                (unsigned long long)vcupd_holds_);
    if (!every) fail("vcupd did not meet a guard write at every cycle from three before to three after");
  }

  std::string verdict;
  if (rate && last_result_ < first_issue_) {
    fail("no result written in a rate test");
  } else if (rate) {
    double cycles = double(last_result_ - first_issue_ + 1);
    double got = total_bytes_ / cycles;
    long length = commands_.empty() ? 0 : long(commands_.front().op->length);
    uint64_t blocks = 0;
    for (auto& c : commands_) blocks += c.blocks;
    double block_bound = blocks ? double(total_bytes_) / double(blocks) : 0.0;
    bool mixed = false;
    for (auto& c : commands_) mixed |= long(c.op->length) != length;
    long target = knobs_["target"];
    std::printf("  rate: length %s, %zu commands, %.0f cycles, %.2f bytes per cycle (block bound %.2f%s)\n",
                mixed ? "mixed" : std::to_string(length).c_str(),
                commands_.size(), cycles, got, block_bound,
                target ? (", target " + std::to_string(target)).c_str() : "");

    // Guard runs report their rate against the target of 60 without failing at the unit
    if (rate == 2) {
      std::printf("  rate: guard runs of %d blocks, %.2f bytes of block data per cycle against the target of 60, "
                  "%.2f of one beat per cycle (informative), %llu to %llu cycles from issue to guard write\n",
                  commands_.empty() ? 0 : commands_.front().op->count, got, got / block_bound,
                  (unsigned long long)guard_latency_min_, (unsigned long long)guard_latency_max_);
    } else {
      if (target && got < target) fail("below the target rate");
      if (got < 0.97 * block_bound) fail("more than 3 percent below one block per cycle");
    }
  }
  if (knobs_["serial"]) {
    for (auto& [length, range] : latency_by_length_)
      std::printf("  latency: length %llu, %llu to %llu cycles from issue to result write\n",
                  (unsigned long long)length, (unsigned long long)range.first, (unsigned long long)range.second);
  }
  uint64_t read_blocks = 0;
  for (auto& c : commands_) read_blocks += c.blocks;
  std::printf("  %zu commands, %llu blocks in %llu cycles\n", commands_.size(), (unsigned long long)read_blocks,
              (unsigned long long)cycle_);
  if (guard_commits_ || resets_ || faults_)
    std::printf("  %llu guard commands, %llu faults, %llu core resets, %llu waiting for ingress after their first block\n",
                (unsigned long long)guard_commits_, (unsigned long long)faults_, (unsigned long long)resets_,
                (unsigned long long)ring_mid_);
  if (errors_ == 0) {
    std::printf("PASS %s\n", name_.c_str());
  } else {
    std::printf("FAIL %s: %s\n", name_.c_str(), first_error_.c_str());
  }
  std::fflush(stdout);
  dut_->final();
  return errors_ == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3) {
    std::printf("usage: %s TEST_DIR TEST...\n", argv[0]);
    return 2;
  }
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->errorLimit(1000000);
  context->commandArgs(1, argv);
#ifdef CCU_MACROS
  // Start the register file build from random flop and RAM contents
  context->randReset(2);
#endif
  int failed = 0;
  for (int i = 2; i < argc; i++) {
    std::printf("run: %s\n", argv[i]);
    std::fflush(stdout);
    Bench bench(context.get(), argv[1], argv[i]);
    failed |= bench.run();
  }
  return failed;
}
