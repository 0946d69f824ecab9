// CRC unit testbench harness

#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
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
};

struct Command {
  int index;
  uint8_t seq;
  uint64_t start, length;
  int blocks;
  int accepted = 0;
  int presented = 0;
  const Op* op;
};

struct Pending {
  uint64_t due;
  int tag;
  std::vector<uint8_t> data;
};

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
  void check_unread();
  void check_model();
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
  uint8_t ex1_seq_ = 0;

  std::deque<Command> commands_;
  std::deque<const Op*> expect_results_;
  std::deque<const Op*> expect_vector_;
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

  // Evidence that a test reached its condition
  uint64_t ready_low_cycles_ = 0, reordered_ = 0;

  // Rate and latency measurement
  uint64_t first_issue_ = 0, last_result_ = 0, total_bytes_ = 0;
  std::map<const Op*, uint64_t> issue_cycle_;
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> latency_by_length_;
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
    }
  }
  rng_.seed(std::hash<std::string>{}(name_) & 0xFFFFFFFF);
}

void Bench::drive_idle_uop() { clear_all(dut_->pipe_ccu_uop, kUopBits); }

bool Bench::try_issue(const Op& op) {
  if (op.kind == kOpCcmd && !dut_->ccu_pipe_ready) return false;
  if (op.kind == kOpCctx && ((dut_->ccu_pipe_ctx_inuse >> op.ctx) & 1)) return false;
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
      uint64_t want_lo = c->start + uint64_t(kBlock) * c->accepted;
      if (lo != want_lo || hi != c->start + c->length) {
        char text[160];
        std::snprintf(text, sizeof text, "unread range [%llx, %llx) of seq %d, expected [%llx, %llx)",
                      (unsigned long long)lo, (unsigned long long)hi, seq, (unsigned long long)want_lo,
                      (unsigned long long)(c->start + c->length));
        fail(text);
      }
      break;
    }
    if (!found) fail("unread range reported for no unread command");
  }
  for (size_t i = 0; i < stream_.size(); i++)
    if (!matched[i] && stream_[i]->accepted < stream_[i]->blocks) fail("unread command missing from the ranges");
}

void Bench::check_outputs() {
  // Block requests, first presentation and acceptance
  if (dut_->ccu_ldm_req_valid) {
    uint64_t addr = get_bits(dut_->ccu_ldm_req, kReqAddr, 18);
    int tag = get_bits(dut_->ccu_ldm_req, kReqTag, 4);
    while (request_command_ < commands_.size() && commands_[request_command_].presented >= commands_[request_command_].blocks)
      request_command_++;
    if (request_command_ >= commands_.size()) {
      fail("block request with no command");
    } else {
      Command& c = commands_[request_command_];
      uint64_t want = c.start + uint64_t(kBlock) * c.presented;
      if (!prev_req_waiting_) {
        if (addr != want) fail("block request at an unexpected address");
        for (auto& entry : lsu_pending_)
          if (!seq_older(c.seq, entry.first)) fail("block read before an older load-store access entered the window");
        if (ring_on_) {
          uint64_t end = std::min<uint64_t>(addr + kBlock, c.start + c.length);
          uint64_t ring_size = kDmemBytes - kRingBase;
          uint64_t unwritten = (ring_free_end_ - ring_wr_ + ring_size) % ring_size;
          for (uint64_t a = std::max<uint64_t>(addr, kRingBase); a < end; a++)
            if ((a - ring_wr_ + ring_size) % ring_size < unwritten) {
              fail("block read reaches ring bytes not yet written");
              break;
            }
        }
        if (tag_busy_[tag]) fail("block request reuses an outstanding tag");
      }
      if (dut_->ldm_ccu_req_ready) {
        Pending p;
        long lat_min = knobs_["lat_min"], lat_max = knobs_["lat_max"];
        p.due = cycle_ + lat_min + (lat_max > lat_min ? rng_() % (lat_max - lat_min + 1) : 0);
        p.tag = tag;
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

  // Scalar results, both registers in one cycle
  bool w0 = get_bits(dut_->ccu_pipe_sreg_wr, kSregValid, 1);
  bool w1 = get_bits(dut_->ccu_pipe_sreg_wr, kSregW + kSregValid, 1);
  if (w1 && !w0) fail("second result register written alone");
  if (w0) {
    if (expect_results_.empty()) {
      fail("result written with no command outstanding");
    } else {
      const Op* op = expect_results_.front();
      expect_results_.pop_front();
      uint32_t idx0 = get_bits(dut_->ccu_pipe_sreg_wr, kSregIdx, 5);
      uint32_t data0 = get_bits(dut_->ccu_pipe_sreg_wr, kSregData, 32);
      uint32_t idx1 = get_bits(dut_->ccu_pipe_sreg_wr, kSregW + kSregIdx, 5);
      uint32_t data1 = get_bits(dut_->ccu_pipe_sreg_wr, kSregW + kSregData, 32);
      char text[200];
      if (idx0 != uint32_t(op->dst) || data0 != op->data0 || w1 != bool(op->ev1) ||
          (w1 && (idx1 != uint32_t(op->dst + 1) || data1 != op->data1))) {
        std::snprintf(text, sizeof text,
                      "result of mode %d start %llu length %llu ctx %d: r%u=%08x%s r%u=%08x, expected r%d=%08x %s%08x",
                      op->mode, (unsigned long long)op->start, (unsigned long long)op->length, op->ctx, idx0, data0,
                      w1 ? "" : " (no second)", idx1, data1, op->dst, op->data0, op->ev1 ? "and " : "no second ",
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
    }
  }

  // Vector results
  if (get_bits(dut_->ccu_vrf_wr, kVregValid, 1)) {
    if (expect_vector_.empty()) {
      fail("vector write with no update outstanding");
    } else {
      const Op* op = expect_vector_.front();
      expect_vector_.pop_front();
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
  bool rate = knobs_["rate"] != 0;
  while (true) {
    ring_inputs();
    lsu_inputs();
    memory_inputs();
    dut_->eval();
    check_unread();
    if (!dut_->ccu_pipe_ready) ready_low_cycles_++;

    // EX1: faults and commit
    dut_->pipe_all_commit = 1;
    if (ex1_op_) {
      const Op* op = ex1_op_;
      if (op->kind == kOpCcmd) {
        bool valid = get_bits(dut_->ccu_pipe_fault, 4, 1);
        int cause = get_bits(dut_->ccu_pipe_fault, 0, 4);
        if ((valid ? cause : 0) != op->fault) fail("fault report differs");
        bool commit = !valid && op->commit;
        dut_->pipe_all_commit = commit;
        if (commit) {
          Command c{int(commands_.size()), ex1_seq_, op->start, op->length, int((op->length + 63) / 64)};
          c.op = op;
          commands_.push_back(c);
          stream_.push_back(&commands_.back());
          if (op->ev0) expect_results_.push_back(op);
          total_bytes_ += op->length;
        }
      } else if (op->kind == kOpVcupd) {
        expect_vector_.push_back(op);
      }
    } else if (get_bits(dut_->ccu_pipe_fault, 4, 1)) {
      fail("fault with no command in EX1");
    }

    // ID: present the next uop when the unit can take it
    bool ex1_busy = ex1_op_ != nullptr;
    ex1_op_ = nullptr;
    drive_idle_uop();
    bool serial_wait = knobs_["serial"] && (!expect_results_.empty() || ex1_busy || dut_->ccu_busy);
    if (next < ops_.size() && !serial_wait && !chance(knobs_["gap"])) {
      if (try_issue(ops_[next])) {
        ex1_op_ = &ops_[next];
        ex1_seq_ = seq_;
        issue_cycle_[ex1_op_] = cycle_;
        if (ops_[next].kind == kOpCcmd) {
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
      }
    }
    dut_->eval();
    check_outputs();
    while (!stream_.empty() && stream_.front()->accepted >= stream_.front()->blocks) stream_.pop_front();

    if (next >= ops_.size() && !ex1_op_ && expect_results_.empty() && expect_vector_.empty() && !dut_->ccu_busy) {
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
    size_t progress = next + expect_results_.size() + expect_vector_.size() + stream_.size() + pending_.size();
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
  int assertion_errors = context_->errorCount() - start_errors;
  if (assertion_errors) fail(std::to_string(assertion_errors) + " assertion failures");

  std::string verdict;
  if (rate) {
    double cycles = double(last_result_ - first_issue_ + 1);
    double got = total_bytes_ / cycles;
    long length = commands_.empty() ? 0 : long(commands_.front().length);
    uint64_t blocks = 0;
    for (auto& c : commands_) blocks += c.blocks;
    double block_bound = blocks ? double(total_bytes_) / double(blocks) : 0.0;
    bool mixed = false;
    for (auto& c : commands_) mixed |= long(c.length) != length;
    long target = knobs_["target"];
    std::printf("  rate: length %s, %zu commands, %.0f cycles, %.2f bytes per cycle (block bound %.2f%s)\n",
                mixed ? "mixed" : std::to_string(length).c_str(),
                commands_.size(), cycles, got, block_bound,
                target ? (", target " + std::to_string(target)).c_str() : "");
    if (target && got < target) fail("below the target rate");
    if (got < 0.97 * block_bound) fail("more than 3 percent below one block per cycle");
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
