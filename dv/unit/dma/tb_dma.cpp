// DMA unit testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "../bmt_wide_bits.h"
#include "Vbmt_dma.h"
#include "verilated.h"

namespace {

#ifndef DMA_DMEM_BYTES
#define DMA_DMEM_BYTES 65536
#endif
constexpr uint32_t kDmemBytes = DMA_DMEM_BYTES;
// Test names carry the size when it is not the layout size, and the register file build its own suffix
#ifdef DMA_MACROS
const std::string kSizeSuffix = (kDmemBytes == 65536 ? "" : "_" + std::to_string(kDmemBytes / 1024) + "k") + "_macros";
#else
const std::string kSizeSuffix = kDmemBytes == 65536 ? "" : "_" + std::to_string(kDmemBytes / 1024) + "k";
#endif
constexpr int kLanes = 16;
constexpr int kTags = 8;
constexpr int kBeat = 64;
constexpr int kBurstBytes = 1024;
constexpr int kEntry = 64;
constexpr int kLdmLatency = 5;
constexpr int kLdmPorts = 2;
constexpr int kWatchdog = 20000;
constexpr uint64_t kCycleLimit = 4000000;

// Thrown at the first error, so a test stops where it failed
struct Abort {
  std::string what;
};

// Ops as the specification numbers them
enum Op { kBlockRead = 0, kBlockWrite = 1, kTableRead = 2, kTableWrite = 3 };
enum Fault { kNoFault = 0, kRange = 3, kCommand = 7 };

// Field positions of the packed structures
constexpr int kUopSeq = 0;
constexpr int kUopExec = 8;
constexpr int kUopMask = 24;
constexpr int kUopLen = 88;
constexpr int kUopDmem = 120;
constexpr int kUopHost = 152;
constexpr int kUopTag = 216;
constexpr int kUopOp = 219;
constexpr int kUopValid = 221;
constexpr int kReqTag = 0;
constexpr int kReqWdata = 4;
constexpr int kReqStrb = 516;
constexpr int kReqAddr = 852;
constexpr int kReqWrite = 870;
constexpr int kRspRdata = 0;
constexpr int kRspTag = 512;
constexpr int kRspValid = 516;
constexpr int kRangeBits = 46;

template <typename W>
uint8_t get_byte(const W& wide, int lsb) {
  return static_cast<uint8_t>(get_bits(wide, lsb, 8));
}

// Contents of host memory never written: a fixed function of the address
uint8_t host_init(uint64_t addr) {
  uint64_t x = addr * 0x9E3779B97F4A7C15ull;
  x ^= x >> 29;
  return static_cast<uint8_t>(x ^ (x >> 41));
}

struct Range {
  uint64_t lo;
  uint64_t hi;
};

bool overlap(const Range& a, const Range& b) { return a.lo < b.hi && b.lo < a.hi; }

// One contiguous piece of a command: a block, or one table entry
struct Segment {
  uint64_t host;
  uint32_t dmem;
  uint32_t len;
};

struct Burst;

struct Command {
  int id = 0;
  int tag = 0;
  int op = 0;
  uint64_t host = 0;
  uint32_t dmem = 0;
  uint32_t len = 0;
  uint64_t mask = ~0ull;
  uint16_t exec = 0xFFFF;
  uint32_t lane_off[kLanes] = {};
  uint32_t lane_dmem[kLanes] = {};
  int expect_fault = kNoFault;
  std::vector<Segment> segs;
  std::vector<uint8_t> expect;     // per segment byte
  std::vector<bool> defined;       // false where an error response leaves the byte undefined
  std::vector<uint8_t> old_dmem;   // destination before the command, for dropped read beats
  int expect_status = 0;
  int bursts_left = 0;
  bool done = false;
  bool dropped = false;
  uint64_t commit_cycle = 0;
  uint64_t done_cycle = 0;
  uint64_t first_addr_cycle = 0;
  uint64_t last_addr_cycle = 0;
  int addr_count = 0;

  bool is_write() const { return op & 1; }
  bool is_table() const { return op & 2; }
  uint16_t active_lanes() const {
    uint16_t lanes = 0;
    for (int i = 0; i < kLanes; i++) {
      if (((exec >> i) & 1) && ((mask >> (4 * i)) & 1)) {
        lanes |= 1u << i;
      }
    }
    return lanes;
  }
};

// Expected burst, derived from the specification's cut rule
struct Burst {
  Command* cmd = nullptr;
  uint64_t addr = 0;   // first byte
  uint32_t dmem = 0;
  uint32_t bytes = 0;
  size_t seg_base = 0;  // index of its first byte in the command's byte list
  int beats() const { return static_cast<int>(((addr % kBeat) + bytes + kBeat - 1) / kBeat); }
  uint64_t beat_addr() const { return addr & ~static_cast<uint64_t>(kBeat - 1); }
};

// Slave behaviour
struct SlaveConfig {
  int ar_ready = 100;  // percent
  int aw_ready = 100;
  int w_ready = 100;
  int r_valid = 100;
  int b_valid = 100;
  int lat_min = 4;
  int lat_max = 4;
  int slverr = 0;      // per mille, per read beat and per write burst
  int decerr = 0;
  bool hold_ar = false;  // ready held low
  bool hold_aw = false;
  bool hold_w = false;
};

struct LdmConfig {
  int ready = 100;     // percent
  int slots = 0;       // window slots of the port, each taking a request every two cycles; 0 for no limit
};

// The register file build starts from random flop and RAM contents
VerilatedContext* new_context() {
  auto* context = new VerilatedContext;
#ifdef DMA_MACROS
  context->randReset(2);
#endif
  return context;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : context_(new_context()), top_(new Vbmt_dma(context_.get())), rng_(seed) {
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    dmem_.assign(kDmemBytes, 0);
    for (uint32_t a = 0; a < kDmemBytes; a++) {
      dmem_[a] = static_cast<uint8_t>(rng_());
    }
    // Start with both resets high for one step, so that their assertion is a falling edge
    top_->clk = 0;
    top_->rst_n = 1;
    top_->core_rst_n = 1;
    idle_inputs();
    top_->eval();
    top_->rst_n = 0;
    top_->core_rst_n = 0;
    top_->eval();
    for (int i = 0; i < 3; i++) {
      tick();
    }
    top_->rst_n = 1;
    top_->core_rst_n = 1;
    tick();
  }

  ~Bench() { top_->final(); }

  SlaveConfig slave;
  LdmConfig ldm;
  uint64_t cycle = 0;
  int max_reads_out = 0;
  std::string first_error;
  int errors = 0;
  bool lsu_pending = false;
  uint8_t lsu_pending_seq = 0;
  uint64_t ldm_requests = 0;
  uint64_t irq_pulses = 0;
  uint64_t zero_strobe_beats = 0;
  uint64_t drained_read_beats = 0;
  uint64_t first_r_cycle = 0;
  uint64_t last_r_cycle = 0;
  uint64_t r_beats = 0;
  uint64_t first_w_cycle = 0;
  uint64_t last_w_cycle = 0;
  uint64_t w_beats = 0;
  std::vector<std::unique_ptr<Command>> commands;

  std::mt19937_64& rng() { return rng_; }
  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(int percent) { return rand_int(0, 99) < percent; }

  void error(const std::string& what) {
    errors++;
    if (first_error.empty()) {
      first_error = "cycle " + std::to_string(cycle) + ": " + what;
      std::printf("  error: %s\n", first_error.c_str());
    }
    throw Abort{first_error};
  }

  bool tag_busy(int tag) const { return tag_cmd_[tag] != nullptr; }
  int free_tag() {
    std::vector<int> free;
    for (int t = 0; t < kTags; t++) {
      if (!tag_busy(t)) {
        free.push_back(t);
      }
    }
    return free.empty() ? -1 : free[rand_int(0, static_cast<int>(free.size()) - 1)];
  }
  int in_flight() const {
    int n = 0;
    for (int t = 0; t < kTags; t++) {
      n += tag_busy(t);
    }
    return n;
  }

  uint8_t host_byte(uint64_t addr) const {
    auto it = host_.find(addr);
    return it == host_.end() ? host_init(addr) : it->second;
  }
  uint8_t dmem_byte(uint32_t addr) const { return dmem_[addr % kDmemBytes]; }
  void set_dmem(uint32_t addr, uint8_t value) { dmem_[addr % kDmemBytes] = value; }

  // Ranges a command touches, for keeping concurrent commands apart
  static std::vector<Range> dmem_ranges(const Command& c) {
    std::vector<Range> r;
    for (const auto& s : c.segs) {
      r.push_back({s.dmem, static_cast<uint64_t>(s.dmem) + s.len});
    }
    return r;
  }
  static std::vector<Range> host_ranges(const Command& c) {
    std::vector<Range> r;
    for (const auto& s : c.segs) {
      r.push_back({s.host, s.host + s.len});
    }
    return r;
  }

  bool conflicts(const Command& c) const {
    const auto d = dmem_ranges(c);
    const auto h = host_ranges(c);
    for (int t = 0; t < kTags; t++) {
      const Command* o = tag_cmd_[t];
      if (o == nullptr) {
        continue;
      }
      for (const auto& a : d) {
        for (const auto& b : dmem_ranges(*o)) {
          if (overlap(a, b)) {
            return true;
          }
        }
      }
      if (c.is_write() || o->is_write()) {
        for (const auto& a : h) {
          for (const auto& b : host_ranges(*o)) {
            if (overlap(a, b)) {
              return true;
            }
          }
        }
      }
    }
    return false;
  }

  // Segments and expected fault, from the specification
  static void plan(Command& c) {
    c.segs.clear();
    const unsigned __int128 top = static_cast<unsigned __int128>(1) << 64;
    if (c.is_table()) {
      bool cmd_fault = false;
      bool range_fault = false;
      const uint16_t lanes = c.active_lanes();
      for (int i = 0; i < kLanes; i++) {
        if (!((lanes >> i) & 1)) {
          continue;
        }
        const unsigned __int128 end = static_cast<unsigned __int128>(c.host) + c.lane_off[i] + kEntry;
        cmd_fault |= end > top;
        range_fault |= static_cast<uint64_t>(c.lane_dmem[i]) + kEntry > kDmemBytes;
        c.segs.push_back({c.host + c.lane_off[i], c.lane_dmem[i] % kDmemBytes, kEntry});
      }
      c.expect_fault = cmd_fault ? kCommand : range_fault ? kRange : kNoFault;
    } else {
      const unsigned __int128 end = static_cast<unsigned __int128>(c.host) + c.len;
      const bool cmd_fault = c.len > 65535 || end > top;
      const bool range_fault = static_cast<uint64_t>(c.dmem) + c.len > kDmemBytes;
      c.expect_fault = cmd_fault ? kCommand : range_fault ? kRange : kNoFault;
      if (c.len > 0) {
        c.segs.push_back({c.host, c.dmem % kDmemBytes, c.len});
      }
    }
  }

  // Cut every segment at 1 KB boundaries from its start upwards
  static std::vector<Burst> cut(Command& c) {
    std::vector<Burst> bursts;
    size_t base = 0;
    for (const auto& s : c.segs) {
      uint64_t cur = s.host;
      uint32_t dmem = s.dmem;
      uint32_t left = s.len;
      size_t at = base;
      while (left > 0) {
        const uint32_t room = kBurstBytes - static_cast<uint32_t>(cur % kBurstBytes);
        const uint32_t bytes = std::min(left, room);
        Burst b;
        b.cmd = &c;
        b.addr = cur;
        b.dmem = dmem;
        b.bytes = bytes;
        b.seg_base = at;
        bursts.push_back(b);
        cur += bytes;
        dmem = (dmem + bytes) % kDmemBytes;
        left -= bytes;
        at += bytes;
      }
      base += s.len;
    }
    return bursts;
  }

  // Present a command in ID, check EX1, and commit it unless it faults
  Command* issue(Command proto, bool check_fault = true) {
    commands.push_back(std::make_unique<Command>(proto));
    Command* c = commands.back().get();
    c->id = static_cast<int>(commands.size()) - 1;
    plan(*c);
    put_bits(top_->pipe_dma_uop, kUopValid, 1, 1);
    put_bits(top_->pipe_dma_uop, kUopOp, 2, c->op);
    put_bits(top_->pipe_dma_uop, kUopTag, 3, c->tag);
    put_bits(top_->pipe_dma_uop, kUopHost, 64, c->host);
    put_bits(top_->pipe_dma_uop, kUopDmem, 32, c->dmem);
    put_bits(top_->pipe_dma_uop, kUopLen, 32, c->len);
    put_bits(top_->pipe_dma_uop, kUopMask, 64, c->mask);
    put_bits(top_->pipe_dma_uop, kUopExec, 16, c->exec);
    put_bits(top_->pipe_dma_uop, kUopSeq, 8, seq_);
    for (int i = 0; i < kLanes; i++) {
      put_bits(top_->vrf_dma_va, 32 * i, 32, c->lane_off[i]);
      put_bits(top_->vrf_dma_vb, 32 * i, 32, c->lane_dmem[i]);
    }
    issue_seq_ = seq_;
    seq_++;
    tick();
    put_bits(top_->pipe_dma_uop, kUopValid, 1, 0);
    // EX1: the fault is known in this cycle
    top_->eval();
    const int fault_valid = (top_->dma_pipe_fault >> 4) & 1;
    const int fault_cause = top_->dma_pipe_fault & 0xF;
    const int seen = fault_valid ? fault_cause : kNoFault;
    if (check_fault && seen != c->expect_fault) {
      error("command " + std::to_string(c->id) + " (op " + std::to_string(c->op) + "): fault " +
            std::to_string(seen) + ", expected " + std::to_string(c->expect_fault));
    }
    if (c->expect_fault != kNoFault) {
      c->done = true;
      tick();
      return c;
    }
    top_->pipe_all_commit = 1;
    commit(*c);
    tick();
    top_->pipe_all_commit = 0;
    return c;
  }

  uint8_t last_seq() const { return issue_seq_; }

  void tick() {
    drive();
    top_->clk = 0;
    top_->eval();
    observe();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    cycle++;
    if (cycle > kCycleLimit) {
      error("cycle limit of " + std::to_string(kCycleLimit) + " reached");
    }
    // Every checker failure fails the test
    if (context_->errorCount() != assertion_errors_) {
      assertion_errors_ = context_->errorCount();
      error("checker assertion failed");
    }
  }

  bool run_until(const std::function<bool()>& cond, int limit = kWatchdog) {
    int quiet = 0;
    if (errors > 0) {
      return false;
    }
    while (!cond()) {
      const uint64_t before = progress_;
      tick();
      quiet = (progress_ == before) ? quiet + 1 : 0;
      if (quiet > limit) {
        error("no progress for " + std::to_string(limit) + " cycles");
        return false;
      }
    }
    return true;
  }

  bool drain_all() {
    return run_until([this] { return in_flight() == 0 && ar_.empty() && aw_.empty() && b_.empty(); });
  }

  // Core reset with the slave's ready held low for its first cycles
  void core_reset_held(int cycles, int hold_cycles) {
    hold_release_ = hold_cycles;
    core_reset(cycles);
  }

  // Core reset for the given number of cycles; commands in flight are dropped
  void core_reset(int cycles) {
    top_->core_rst_n = 0;
    pre_reset_reads_ = reads_out_;
    pre_reset_writes_ = writes_out_;
    held_ar_ = top_->mem_arvalid;
    held_aw_ = top_->mem_awvalid;
    held_w_ = top_->mem_wvalid;
    for (int t = 0; t < kTags; t++) {
      if (tag_cmd_[t] != nullptr) {
        tag_cmd_[t]->dropped = true;
        tag_cmd_[t]->done = true;
        tag_cmd_[t] = nullptr;
      }
    }
    expect_rd_.clear();
    expect_wr_.clear();
    ldm_rsp_[0].clear();
    ldm_rsp_[1].clear();
    for (auto& ar : ar_) {
      ar.dropped = true;
    }
    for (auto& aw : aw_) {
      aw.dropped = true;
    }
    for (auto& resp : b_) {
      resp.dropped = true;
    }
    for (int i = 0; i < cycles; i++) {
      if (i == hold_release_) {
        slave.hold_ar = slave.hold_aw = slave.hold_w = false;
      }
      tick();
    }
    hold_release_ = 0;
    top_->core_rst_n = 1;
  }

  // Block reset with the slave reset beside it
  void block_reset(int cycles) {
    top_->rst_n = 0;
    top_->core_rst_n = 0;
    for (int t = 0; t < kTags; t++) {
      if (tag_cmd_[t] != nullptr) {
        tag_cmd_[t]->dropped = true;
        tag_cmd_[t]->done = true;
        tag_cmd_[t] = nullptr;
      }
    }
    expect_rd_.clear();
    expect_wr_.clear();
    ldm_rsp_[0].clear();
    ldm_rsp_[1].clear();
    ar_.clear();
    aw_.clear();
    b_.clear();
    r_cur_ = -1;
    b_cur_ = -1;
    held_ar_ = held_aw_ = held_w_ = false;
    reads_out_ = 0;
    writes_out_ = 0;
    pre_reset_reads_ = 0;
    pre_reset_writes_ = 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) {
      tick();
    }
    top_->rst_n = 1;
    top_->core_rst_n = 1;
  }

  int reads_outstanding() const { return reads_out_; }
  uint8_t next_seq() const { return seq_; }

  // Unread source range reported for a tag
  bool unread_valid(int tag) const { return get_bits(top_->dma_lsu_unread, kRangeBits * tag + 45, 1); }
  uint32_t unread_lo(int tag) const {
    return static_cast<uint32_t>(get_bits(top_->dma_lsu_unread, kRangeBits * tag + 19, 18));
  }
  uint32_t unread_hi(int tag) const {
    return static_cast<uint32_t>(get_bits(top_->dma_lsu_unread, kRangeBits * tag, 19));
  }
  int pre_reset_outstanding() const { return pre_reset_reads_ + pre_reset_writes_; }
  bool port_quiet() const { return !quiet_; }
  bool port_ar_valid() const { return top_->mem_arvalid != 0; }
  bool port_aw_valid() const { return top_->mem_awvalid != 0; }
  uint64_t held_port_cycles = 0;  // cycles a request from before the reset waited on the port in it

  // From the first cycle of a core reset until every request from before it is answered, only a
  // request valid and not taken in the cycle before may be valid on the port
  void observe_reset_rule() {
    if (!top_->rst_n) {
      quiet_ = false;
      return;
    }
    if (quiet_ && top_->mem_arvalid && !ar_prev_held_) {
      error("new read request ID " + std::to_string(top_->mem_arid) + " raised after the core reset started");
    }
    if (quiet_ && top_->mem_awvalid && !aw_prev_held_) {
      error("new write request ID " + std::to_string(top_->mem_awid) + " raised after the core reset started");
    }
    if (!top_->core_rst_n && prev_core_rst_n_) {
      quiet_ = true;
    } else if (quiet_ && pre_reset_outstanding() == 0 && !top_->mem_arvalid && !top_->mem_awvalid) {
      quiet_ = false;
    }
    if (quiet_ && ((top_->mem_arvalid && !arready_) || (top_->mem_awvalid && !awready_))) {
      held_port_cycles++;
    }
    ar_prev_held_ = top_->mem_arvalid && !arready_;
    aw_prev_held_ = top_->mem_awvalid && !awready_;
  }
  int open_reads() const { return reads_out_; }
  int open_writes() const { return writes_out_; }
  int open_write_data() const { return static_cast<int>(aw_.size()); }
  uint64_t progress() const { return progress_; }

 private:
  struct ReadBurst {
    int id;
    uint64_t addr;
    int beats;
    int sent = 0;
    uint64_t ready_at;
    Burst expect;
    bool dropped = false;
  };
  struct WriteBurst {
    int id;
    uint64_t addr;
    int beats;
    int got = 0;
    int resp = 0;
    Burst expect;
    bool dropped = false;
  };
  struct WriteResp {
    int id;
    int resp;
    uint64_t ready_at;
    bool dropped;
  };
  struct LdmRsp {
    int tag;
    uint64_t at;
    uint8_t data[kBeat];
  };

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbmt_dma> top_;
  std::mt19937_64 rng_;
  std::vector<uint8_t> dmem_;
  std::unordered_map<uint64_t, uint8_t> host_;
  Command* tag_cmd_[kTags] = {};
  std::deque<Burst> expect_rd_;
  std::deque<Burst> expect_wr_;
  std::deque<ReadBurst> ar_;        // accepted, not finished
  std::deque<WriteBurst> aw_;       // accepted, data not complete
  std::deque<WriteResp> b_;
  std::deque<LdmRsp> ldm_rsp_[kLdmPorts];
  int r_cur_ = -1;
  int r_resp_ = 0;
  int b_cur_ = -1;
  bool arready_ = false;
  bool awready_ = false;
  bool wready_ = false;
  bool ldm_ready_[kLdmPorts] = {};
  std::deque<uint64_t> ldm_accepts_[kLdmPorts];
  int reads_out_ = 0;
  int writes_out_ = 0;
  int pre_reset_reads_ = 0;
  int pre_reset_writes_ = 0;
  uint8_t seq_ = 1;
  uint8_t issue_seq_ = 0;
  uint64_t progress_ = 0;
  bool prev_rst_n_ = false;
  bool prev_core_rst_n_ = false;
  int assertion_errors_ = 0;
  bool held_ar_ = false;
  bool held_aw_ = false;
  bool held_w_ = false;
  bool quiet_ = false;
  int hold_release_ = 0;
  bool ar_prev_held_ = false;
  bool aw_prev_held_ = false;

  void idle_inputs() {
    top_->pipe_all_commit = 0;
    top_->mem_awready = 0;
    top_->mem_wready = 0;
    top_->mem_bvalid = 0;
    top_->mem_arready = 0;
    top_->mem_rvalid = 0;
    top_->ldm_dma_req_ready = 0;
    top_->ldm_dma_fill_ready = 0;
    top_->lsu_dma_pending_valid = 0;
    top_->lsu_dma_pending_seq = 0;
    // Ring inactive: no byte waits for ingress
    top_->periph_dma_ring = 0;
    for (int i = 0; i < 7; i++) {
      top_->pipe_dma_uop[i] = 0;
    }
    for (int i = 0; i < 17; i++) {
      top_->ldm_dma_rsp[i] = 0;
      top_->ldm_dma_fill_rsp[i] = 0;
    }
  }

  // Model the committed command: expected bursts and bytes
  void commit(Command& c) {
    c.commit_cycle = cycle;
    tag_cmd_[c.tag] = &c;
    std::vector<Burst> bursts = cut(c);
    c.bursts_left = static_cast<int>(bursts.size());
    for (const auto& s : c.segs) {
      for (uint32_t k = 0; k < s.len; k++) {
        if (c.is_write()) {
          c.expect.push_back(dmem_byte(s.dmem + k));
        } else {
          c.expect.push_back(host_byte(s.host + k));
          c.old_dmem.push_back(dmem_byte(s.dmem + k));
        }
        c.defined.push_back(true);
      }
    }
    for (auto& b : bursts) {
      (c.is_write() ? expect_wr_ : expect_rd_).push_back(b);
    }
  }

  // Check a command's result when its tag completes
  void complete(Command& c, int status) {
    c.done = true;
    c.done_cycle = cycle;
    if (c.bursts_left != 0) {
      error("command " + std::to_string(c.id) + " completed with " + std::to_string(c.bursts_left) +
            " bursts not issued");
    }
    if (status != c.expect_status) {
      error("command " + std::to_string(c.id) + " status " + std::to_string(status) + ", expected " +
            std::to_string(c.expect_status));
    }
    size_t at = 0;
    for (const auto& s : c.segs) {
      for (uint32_t k = 0; k < s.len; k++, at++) {
        if (c.is_write()) {
          const uint8_t seen = host_byte(s.host + k);
          if (c.defined[at] && seen != c.expect[at]) {
            error("command " + std::to_string(c.id) + " host byte 0x" + hex(s.host + k) + " = " +
                  std::to_string(seen) + ", expected " + std::to_string(c.expect[at]));
            return;
          }
        } else {
          const uint8_t seen = dmem_byte(s.dmem + k);
          const uint8_t want = c.defined[at] ? c.expect[at] : c.old_dmem[at];
          if (seen != want) {
            error("command " + std::to_string(c.id) + " data memory byte 0x" + hex(s.dmem + k) + " = " +
                  std::to_string(seen) + ", expected " + std::to_string(want));
            return;
          }
        }
      }
    }
  }

  static std::string hex(uint64_t v) {
    char buf[32];
    std::snprintf(buf, sizeof buf, "%llx", static_cast<unsigned long long>(v));
    return buf;
  }

  int pick_resp() {
    const int r = rand_int(0, 999);
    if (r < slave.slverr) {
      return 2;
    }
    if (r < slave.slverr + slave.decerr) {
      return 3;
    }
    return 0;
  }

  // Inputs for this cycle, from state registered at the last edge
  void drive() {
    const bool in_reset = !top_->rst_n;
    arready_ = !in_reset && !slave.hold_ar && chance(slave.ar_ready);
    awready_ = !in_reset && !slave.hold_aw && chance(slave.aw_ready);
    wready_ = !in_reset && !slave.hold_w && !aw_.empty() && chance(slave.w_ready);
    top_->mem_arready = arready_;
    top_->mem_awready = awready_;
    top_->mem_wready = wready_;

    // Read data: keep a presented beat until taken, else pick any ready burst
    if (r_cur_ < 0 && !in_reset && chance(slave.r_valid)) {
      std::vector<int> ready;
      for (size_t i = 0; i < ar_.size(); i++) {
        if (ar_[i].ready_at <= cycle) {
          ready.push_back(static_cast<int>(i));
        }
      }
      if (!ready.empty()) {
        r_cur_ = ready[rand_int(0, static_cast<int>(ready.size()) - 1)];
        r_resp_ = pick_resp();
      }
    }
    top_->mem_rvalid = r_cur_ >= 0;
    if (r_cur_ >= 0) {
      const ReadBurst& rb = ar_[r_cur_];
      const uint64_t beat = rb.addr + static_cast<uint64_t>(rb.sent) * kBeat;
      for (int j = 0; j < kBeat; j++) {
        put_bits(top_->mem_rdata, 8 * j, 8, host_byte(beat + j));
      }
      top_->mem_rid = rb.id;
      top_->mem_rlast = rb.sent + 1 == rb.beats;
      top_->mem_rresp = r_resp_;
    }

    // Write responses in any order
    if (b_cur_ < 0 && !in_reset && chance(slave.b_valid)) {
      std::vector<int> ready;
      for (size_t i = 0; i < b_.size(); i++) {
        if (b_[i].ready_at <= cycle) {
          ready.push_back(static_cast<int>(i));
        }
      }
      if (!ready.empty()) {
        b_cur_ = ready[rand_int(0, static_cast<int>(ready.size()) - 1)];
      }
    }
    top_->mem_bvalid = b_cur_ >= 0;
    if (b_cur_ >= 0) {
      top_->mem_bid = b_[b_cur_].id;
      top_->mem_bresp = b_[b_cur_].resp;
    }

    // Data memory ports: ready low in reset and the cycle after, and while every window slot turns over
    const bool core_live = top_->core_rst_n && prev_core_rst_n_;
    for (int port = 0; port < kLdmPorts; port++) {
      int slots_turning = 0;
      for (uint64_t accepted : ldm_accepts_[port]) {
        slots_turning += accepted + 1 == cycle;
      }
      ldm_ready_[port] = core_live && chance(ldm.ready) && !(ldm.slots > 0 && slots_turning >= ldm.slots);
    }
    top_->ldm_dma_req_ready = ldm_ready_[0];
    top_->ldm_dma_fill_ready = ldm_ready_[1];
    drive_ldm_rsp(top_->ldm_dma_rsp, ldm_rsp_[0]);
    drive_ldm_rsp(top_->ldm_dma_fill_rsp, ldm_rsp_[1]);
    top_->lsu_dma_pending_valid = lsu_pending;
    top_->lsu_dma_pending_seq = lsu_pending_seq;
  }

  // Handshakes of this cycle
  void observe() {
    observe_reset_rule();
    prev_core_rst_n_ = top_->core_rst_n;
    if (!top_->rst_n) {
      if (top_->mem_arvalid || top_->mem_awvalid || top_->mem_wvalid || top_->mem_rready || top_->mem_bready) {
        error("memory master active during rst_n");
      }
      return;
    }
    for (auto& queue : ldm_rsp_) {
      if (!queue.empty() && queue.front().at <= cycle) {
        queue.pop_front();
      }
    }

    if (top_->dma_host_err) {
      irq_pulses++;
    }

    // Completion
    const int done = top_->dma_pipe_done;
    if (done & 0x20) {
      const int tag = (done >> 2) & 7;
      Command* c = tag_cmd_[tag];
      progress_++;
      if (c == nullptr) {
        error("completion of idle tag " + std::to_string(tag));
      } else {
        tag_cmd_[tag] = nullptr;
        complete(*c, done & 3);
        if (((top_->dma_host_err != 0) != ((done & 3) != 0))) {
          error("DMA error interrupt pulse does not match the status of tag " + std::to_string(tag));
        }
      }
    }

    // Read address
    if (top_->mem_arvalid && arready_) {
      progress_++;
      ReadBurst rb;
      rb.id = top_->mem_arid;
      rb.addr = top_->mem_araddr;
      rb.beats = top_->mem_arlen + 1;
      rb.ready_at = cycle + rand_int(slave.lat_min, slave.lat_max);
      const bool held = held_ar_;
      held_ar_ = false;
      if (held) {
        pre_reset_reads_++;
      } else if (pre_reset_outstanding() > 0) {
        error("read address issued before the responses of requests made before the core reset were drained");
      }
      for (const auto& other : ar_) {
        if (other.id == rb.id) {
          error("read ID " + std::to_string(rb.id) + " reused while outstanding");
        }
      }
      if (held || expect_rd_.empty()) {
        if (!held) {
          error("unexpected read burst at 0x" + hex(rb.addr));
        }
        rb.dropped = true;
      } else {
        rb.expect = expect_rd_.front();
        expect_rd_.pop_front();
        Command* c = rb.expect.cmd;
        if (rb.addr != rb.expect.beat_addr() || rb.beats != rb.expect.beats()) {
          error("read burst 0x" + hex(rb.addr) + " of " + std::to_string(rb.beats) + " beats, expected 0x" +
                hex(rb.expect.beat_addr()) + " of " + std::to_string(rb.expect.beats()));
        }
        c->bursts_left--;
        if (c->addr_count++ == 0) {
          c->first_addr_cycle = cycle;
        }
        c->last_addr_cycle = cycle;
      }
      ar_.push_back(rb);
      reads_out_++;
      max_reads_out = std::max(max_reads_out, reads_out_);
    }

    // Read data
    if (r_cur_ >= 0 && top_->mem_rready) {
      progress_++;
      ReadBurst& rb = ar_[r_cur_];
      const uint64_t beat = rb.addr + static_cast<uint64_t>(rb.sent) * kBeat;
      if (!rb.dropped && r_resp_ != 0) {
        Command* c = rb.expect.cmd;
        c->expect_status |= (r_resp_ == 2) ? 1 : 2;
        for (uint32_t k = 0; k < rb.expect.bytes; k++) {
          const uint64_t h = rb.expect.addr + k;
          if (h >= beat && h < beat + kBeat) {
            c->defined[rb.expect.seg_base + k] = false;
          }
        }
      }
      if (rb.dropped) {
        drained_read_beats++;
      }
      if (first_r_cycle == 0) {
        first_r_cycle = cycle;
      }
      last_r_cycle = cycle;
      r_beats++;
      rb.sent++;
      if (rb.sent == rb.beats) {
        if (rb.dropped && pre_reset_reads_ > 0) {
          pre_reset_reads_--;
        }
        ar_.erase(ar_.begin() + r_cur_);
        reads_out_--;
      }
      r_cur_ = -1;
    }

    // Write address
    if (top_->mem_awvalid && awready_) {
      progress_++;
      WriteBurst wb;
      wb.id = top_->mem_awid;
      wb.addr = top_->mem_awaddr;
      wb.beats = top_->mem_awlen + 1;
      wb.resp = pick_resp();
      const bool held = held_aw_;
      held_aw_ = false;
      if (held) {
        pre_reset_writes_++;
      } else if (pre_reset_outstanding() > 0) {
        error("write address issued before the responses of requests made before the core reset were drained");
      }
      if (held || expect_wr_.empty()) {
        wb.dropped = true;
        if (!held) {
          error("unexpected write burst at 0x" + hex(wb.addr));
        }
      } else {
        wb.expect = expect_wr_.front();
        expect_wr_.pop_front();
        Command* c = wb.expect.cmd;
        if (wb.addr != wb.expect.beat_addr() || wb.beats != wb.expect.beats()) {
          error("write burst 0x" + hex(wb.addr) + " of " + std::to_string(wb.beats) + " beats, expected 0x" +
                hex(wb.expect.beat_addr()) + " of " + std::to_string(wb.expect.beats()));
        }
        c->bursts_left--;
        if (c->addr_count++ == 0) {
          c->first_addr_cycle = cycle;
        }
        c->last_addr_cycle = cycle;
        if (wb.resp != 0) {
          c->expect_status |= (wb.resp == 2) ? 1 : 2;
          for (uint32_t k = 0; k < wb.expect.bytes; k++) {
            c->defined[wb.expect.seg_base + k] = false;
          }
        }
      }
      aw_.push_back(wb);
      writes_out_++;
    }

    // Write data, in address order
    if (top_->mem_wvalid && wready_) {
      progress_++;
      WriteBurst& wb = aw_.front();
      const uint64_t beat = wb.addr + static_cast<uint64_t>(wb.got) * kBeat;
      const uint64_t strb = top_->mem_wstrb;
      // Only a beat already presented when the core reset came may keep its strobes
      if (wb.dropped && strb != 0 && !held_w_) {
        error("write beat of a dropped burst has strobes set");
      }
      held_w_ = false;
      if (wb.dropped && strb == 0) {
        zero_strobe_beats++;
      }
      if (wb.resp == 0) {
        for (int j = 0; j < kBeat; j++) {
          if ((strb >> j) & 1) {
            host_[beat + j] = get_byte(top_->mem_wdata, 8 * j);
          }
        }
      }
      if (!wb.dropped) {
        // Strobes must cover exactly the burst's bytes in this beat
        uint64_t want = 0;
        for (int j = 0; j < kBeat; j++) {
          const uint64_t h = beat + j;
          if (h >= wb.expect.addr && h < wb.expect.addr + wb.expect.bytes) {
            want |= 1ull << j;
          }
        }
        if (strb != want) {
          error("write beat at 0x" + hex(beat) + " strobes 0x" + hex(strb) + ", expected 0x" + hex(want));
        }
      }
      if (first_w_cycle == 0) {
        first_w_cycle = cycle;
      }
      last_w_cycle = cycle;
      w_beats++;
      wb.got++;
      if (top_->mem_wlast != (wb.got == wb.beats)) {
        error("wlast on beat " + std::to_string(wb.got) + " of a " + std::to_string(wb.beats) + "-beat burst");
      }
      if (wb.got == wb.beats) {
        b_.push_back({wb.id, wb.resp, cycle + rand_int(slave.lat_min, slave.lat_max), wb.dropped});
        aw_.pop_front();
      }
    }

    // Write response
    if (b_cur_ >= 0 && top_->mem_bready) {
      progress_++;
      if (b_[b_cur_].dropped && pre_reset_writes_ > 0) {
        pre_reset_writes_--;
      }
      b_.erase(b_.begin() + b_cur_);
      writes_out_--;
      b_cur_ = -1;
    }

    // Data memory ports: reads of the write path, then writes of the read path
    if (top_->dma_ldm_req_valid && ldm_ready_[0]) {
      accept_ldm(top_->dma_ldm_req, 0, false);
    }
    if (top_->dma_ldm_fill_valid && ldm_ready_[1]) {
      accept_ldm(top_->dma_ldm_fill_req, 1, true);
    }
  }

  template <typename W>
  void drive_ldm_rsp(W& pins, const std::deque<LdmRsp>& queue) {
    put_bits(pins, kRspValid, 1, 0);
    if (!queue.empty() && queue.front().at <= cycle) {
      const LdmRsp& rsp = queue.front();
      put_bits(pins, kRspValid, 1, 1);
      put_bits(pins, kRspTag, 4, rsp.tag);
      for (int j = 0; j < kBeat; j++) {
        put_bits(pins, kRspRdata + 8 * j, 8, rsp.data[j]);
      }
    }
  }

  template <typename W>
  void accept_ldm(const W& req, int port, bool expect_write) {
    progress_++;
    ldm_requests++;
    ldm_accepts_[port].push_back(cycle);
    while (ldm_accepts_[port].size() > 4) {
      ldm_accepts_[port].pop_front();
    }
    const uint32_t addr = static_cast<uint32_t>(get_bits(req, kReqAddr, 18));
    const bool write = get_bits(req, kReqWrite, 1);
    const uint64_t strb = get_bits(req, kReqStrb, 64);
    if (write != expect_write) {
      error(std::string("data memory ") + (write ? "write" : "read") + " on the port of the other path");
    }
    LdmRsp rsp;
    rsp.tag = static_cast<int>(get_bits(req, kReqTag, 4));
    rsp.at = cycle + kLdmLatency;
    for (int j = 0; j < kBeat; j++) {
      rsp.data[j] = 0;
      const bool on = strb == 0 || ((strb >> j) & 1);
      if (write && ((strb >> j) & 1)) {
        set_dmem(addr + j, get_byte(req, kReqWdata + 8 * j));
      } else if (!write && on) {
        rsp.data[j] = dmem_byte(addr + j);
      }
    }
    ldm_rsp_[port].push_back(rsp);
  }
};

// Random command generation
struct Gen {
  Bench& b;
  uint64_t host_base = 0x0000123400000000ull;
  uint64_t host_span = 1u << 20;
  uint32_t dmem_span = kDmemBytes;
  int max_len = 4096;
  int table_percent = 40;
  int write_percent = 50;
  int fault_percent = 0;

  Command make(int tag) {
    Command c;
    c.tag = tag;
    const bool table = b.chance(table_percent);
    const bool write = b.chance(write_percent);
    c.op = (table ? 2 : 0) | (write ? 1 : 0);
    c.host = host_base + static_cast<uint64_t>(b.rand_int(0, static_cast<int>(host_span) - 1));
    if (table) {
      c.exec = static_cast<uint16_t>(b.chance(70) ? 0xFFFF : b.rng()());
      c.mask = b.chance(70) ? ~0ull : b.rng()();
      const bool one_page = b.chance(50);
      for (int i = 0; i < kLanes; i++) {
        c.lane_off[i] = one_page ? static_cast<uint32_t>(b.rand_int(0, 4096 - kEntry))
                                 : static_cast<uint32_t>(b.rand_int(0, static_cast<int>(host_span) - 1));
        c.lane_dmem[i] = static_cast<uint32_t>(b.rand_int(0, static_cast<int>(dmem_span) - kEntry));
      }
    } else {
      c.len = static_cast<uint32_t>(b.rand_int(0, max_len));
      c.dmem = static_cast<uint32_t>(b.rand_int(0, static_cast<int>(dmem_span - std::min<uint32_t>(c.len, dmem_span))));
    }
    if (b.chance(fault_percent)) {
      switch (b.rand_int(0, 3)) {
        case 0: c.len = 65536 + b.rand_int(0, 100); c.op &= 1; break;
        case 1: c.dmem = kDmemBytes - b.rand_int(0, 63); c.len = 64 + b.rand_int(0, 63); c.op &= 1; break;
        case 2: c.host = ~0ull - b.rand_int(0, 200); c.len = 300; c.op &= 1; c.dmem = 0; break;
        default: c.op |= 2; c.lane_dmem[b.rand_int(0, 15)] = kDmemBytes - 10; c.exec = 0xFFFF; c.mask = ~0ull; break;
      }
    }
    return c;
  }

  // Lanes of one table command must not overlap on the side they write
  static bool self_overlap(const Command& c) {
    std::vector<Range> r;
    for (const auto& s : c.segs) {
      r.push_back(c.is_write() ? Range{s.host, s.host + s.len} : Range{s.dmem, static_cast<uint64_t>(s.dmem) + s.len});
    }
    for (size_t i = 0; i < r.size(); i++) {
      for (size_t j = i + 1; j < r.size(); j++) {
        if (overlap(r[i], r[j])) {
          return true;
        }
      }
    }
    return false;
  }

  bool try_make(int tag, Command& out) {
    for (int attempt = 0; attempt < 50; attempt++) {
      Command c = make(tag);
      Bench::plan(c);
      if (c.expect_fault == kNoFault && (b.conflicts(c) || self_overlap(c))) {
        continue;
      }
      out = c;
      return true;
    }
    return false;
  }
};

class Test {
 public:
  Test(const std::string& name, uint64_t seed) : name_(name + kSizeSuffix), bench_(seed) {
    std::printf("test %s\n", name_.c_str());
    std::fflush(stdout);
  }
  Bench& bench() { return bench_; }
  void fail(const std::string& why) { bench_.error(why); }
  bool finish() {
    for (const auto& c : bench_.commands) {
      if (!c->done && !c->dropped) {
        bench_.error("command " + std::to_string(c->id) + " never completed");
        break;
      }
    }
    std::printf("  ended at cycle %llu\n", static_cast<unsigned long long>(bench_.cycle));
    if (bench_.errors == 0) {
      std::printf("PASS %s\n", name_.c_str());
      return true;
    }
    std::printf("FAIL %s: %s\n", name_.c_str(), bench_.first_error.c_str());
    return false;
  }

 private:
  std::string name_;
  Bench bench_;
};

// Issue one command and wait for it
void run_one(Bench& b, Command c) {
  c.tag = b.free_tag();
  Command* done = b.issue(c);
  b.run_until([done] { return done->done; });
}

// Same readiness on every slave channel
void set_ready(Bench& b, int percent) {
  b.slave.ar_ready = b.slave.aw_ready = b.slave.w_ready = b.slave.r_valid = b.slave.b_valid = percent;
}

// Issue one random command when a tag is free, or let a cycle pass
bool feed(Bench& b, Gen& gen, int percent = 100) {
  const int tag = b.free_tag();
  Command c;
  if (tag >= 0 && b.chance(percent) && gen.try_make(tag, c)) {
    b.issue(c);
    return true;
  }
  b.tick();
  return false;
}

bool test_block_align(bool write) {
  Test t(write ? "dma_block_write_align" : "dma_block_read_align", write ? 11 : 12);
  Bench& b = t.bench();
  b.slave.lat_min = 2;
  b.slave.lat_max = 30;
  set_ready(b, 70);
  b.ldm.ready = 80;
  const int host_offs[] = {0, 1, 5, 32, 63};
  const int dmem_offs[] = {0, 1, 3, 62};
  const int lens[] = {0, 1, 3, 63, 64, 65, 130, 1023, 1025};
  int n = 0;
  for (int ho : host_offs) {
    for (int dof : dmem_offs) {
      for (int len : lens) {
        Command c;
        c.op = write ? kBlockWrite : kBlockRead;
        c.host = 0x0000004500010000ull + 0x1000ull * (n % 7) + ho;
        c.dmem = 0x2000u + 0x80u * (n % 9) + dof;
        c.len = len;
        run_one(b, c);
        n++;
      }
    }
  }
  std::printf("  %d commands\n", n);
  return t.finish();
}

bool test_page_cross() {
  Test t("dma_4k_crossings", 13);
  Bench& b = t.bench();
  b.slave.lat_min = 1;
  b.slave.lat_max = 60;
  set_ready(b, 60);
  int n = 0;
  for (int op = 0; op < 2; op++) {
    for (int before : {1, 2, 63, 64, 65, 1000}) {
      for (int len : {2, 128, 4096, 5000}) {
        Command c;
        c.op = op;
        c.host = 0x00000000ABCD0000ull + 0x1000ull * 3 - before;
        c.dmem = static_cast<uint32_t>(0x100 + 7 * n) % 0x4000;
        c.len = len;
        run_one(b, c);
        n++;
      }
    }
    // The longest block, across many pages
    Command c;
    c.op = op;
    c.host = 0x0000000100000fffull;
    c.dmem = 0;
    c.len = std::min<uint32_t>(65535, kDmemBytes - 1);
    run_one(b, c);
    n++;
  }
  std::printf("  %d commands\n", n);
  return t.finish();
}

bool test_table(bool write) {
  Test t(write ? "dma_table_write" : "dma_table_read", write ? 14 : 15);
  Bench& b = t.bench();
  b.slave.lat_min = 1;
  b.slave.lat_max = 40;
  set_ready(b, 75);
  int n = 0;
  for (int pattern = 0; pattern < 24; pattern++) {
    Command c;
    c.op = write ? kTableWrite : kTableRead;
    c.host = 0x0000007700000000ull + static_cast<uint64_t>(pattern) * 0x100000;
    for (int i = 0; i < kLanes; i++) {
      switch (pattern % 6) {
        case 0: c.lane_off[i] = 64 * i; break;                         // one page, aligned
        case 1: c.lane_off[i] = 64 * i + 1 + 3 * i; break;             // one page, every alignment
        case 2: c.lane_off[i] = 4096 * i + 13 * i; break;               // 16 pages
        case 3: c.lane_off[i] = 4096 * (i + 1) - 1 - 2 * i; break;      // across 4 KB boundaries
        case 4: c.lane_off[i] = 1024 * (i + 1) - 32; break;             // across 1 KB boundaries
        default: c.lane_off[i] = static_cast<uint32_t>(b.rand_int(0, 1 << 20)); break;
      }
      c.lane_dmem[i] = 0x1000 + 97 * i + 200 * i + (pattern % 4);
    }
    if (pattern >= 12) {
      c.exec = static_cast<uint16_t>(b.rng()());
      c.mask = b.rng()();
    }
    if (pattern == 23) {
      c.exec = 0;
    }
    if (write && pattern % 6 == 5) {
      continue;
    }
    run_one(b, c);
    n++;
  }
  std::printf("  %d commands\n", n);
  return t.finish();
}

bool test_faults() {
  Test t("dma_faults", 16);
  Bench& b = t.bench();
  std::vector<Command> cases;
  auto block = [](int op, uint64_t host, uint32_t dmem, uint32_t len) {
    Command c;
    c.op = op;
    c.host = host;
    c.dmem = dmem;
    c.len = len;
    return c;
  };
  cases.push_back(block(kBlockRead, 0x1000, 0, 65536));                    // COMMAND: length
  cases.push_back(block(kBlockWrite, ~0ull - 10, 0, 12));                   // COMMAND: host wraps
  cases.push_back(block(kBlockRead, ~0ull - 10, 0, 11));                    // ends exactly at the top
  cases.push_back(block(kBlockRead, 0x1000, kDmemBytes - 8, 9));            // RANGE
  cases.push_back(block(kBlockWrite, 0x1000, kDmemBytes - 8, 8));           // fits
  cases.push_back(block(kBlockRead, ~0ull, kDmemBytes, 65536));             // COMMAND before RANGE
  Command lane;
  lane.op = kTableRead;
  lane.host = 0x2000;
  for (int i = 0; i < kLanes; i++) {
    lane.lane_dmem[i] = 64 * i;
    lane.lane_off[i] = 64 * i;
  }
  Command range_lane = lane;
  range_lane.lane_dmem[9] = kDmemBytes - 63;
  cases.push_back(range_lane);                                               // RANGE on a lane
  Command masked = range_lane;
  masked.exec = static_cast<uint16_t>(~(1u << 9));
  cases.push_back(masked);                                                   // inactive lane not checked
  Command masked_mk = range_lane;
  masked_mk.mask = ~(1ull << 36);
  cases.push_back(masked_mk);                                                // lane off by its mask bit
  Command host_lane = lane;
  host_lane.op = kTableWrite;
  host_lane.host = ~0ull - 200;
  host_lane.lane_off[3] = 150;
  cases.push_back(host_lane);                                                // COMMAND on a lane
  int faults = 0;
  for (auto& c : cases) {
    const uint64_t reqs = b.ldm_requests;
    c.tag = b.free_tag();
    Command* issued = b.issue(c);
    if (issued->expect_fault != kNoFault) {
      faults++;
      for (int i = 0; i < 50; i++) {
        b.tick();
      }
      if (b.ldm_requests != reqs || b.reads_outstanding() != 0) {
        t.fail("a faulted command moved data");
      }
    } else {
      b.run_until([issued] { return issued->done; });
    }
  }
  std::printf("  %zu commands, %d faults expected\n", cases.size(), faults);
  return t.finish();
}

bool test_errors() {
  Test t("dma_error_responses", 17);
  Bench& b = t.bench();
  b.slave.lat_min = 1;
  b.slave.lat_max = 50;
  b.slave.slverr = 60;
  b.slave.decerr = 60;
  set_ready(b, 80);
  Gen gen{b};
  gen.max_len = 3000;
  int issued = 0;
  int with_error = 0;
  while (issued < 300) {
    issued += feed(b, gen);
  }
  b.drain_all();
  for (const auto& c : b.commands) {
    with_error += c->expect_status != 0;
  }
  std::printf("  %d commands, %d with an error status, %llu interrupt pulses\n", issued, with_error,
              static_cast<unsigned long long>(b.irq_pulses));
  if (with_error == 0 || b.irq_pulses != static_cast<uint64_t>(with_error)) {
    t.fail("interrupt pulses do not match the commands with an error status");
  }
  return t.finish();
}

bool test_tags() {
  Test t("dma_tag_completion", 18);
  Bench& b = t.bench();
  b.slave.lat_min = 1;
  b.slave.lat_max = 300;
  // All eight tags at once, short and long commands, completing out of order
  for (int round = 0; round < 20; round++) {
    for (int tag = 0; tag < kTags; tag++) {
      Command c;
      c.tag = tag;
      c.op = (tag + round) % 4;
      c.host = 0x0000000900000000ull + 0x10000ull * tag + 7 * round;
      c.dmem = 0x1000u * static_cast<uint32_t>(tag) % kDmemBytes + round;
      c.len = (tag % 2) ? 17 : 3000;
      for (int i = 0; i < kLanes; i++) {
        c.lane_off[i] = 0x100 * i + round;
        c.lane_dmem[i] = c.dmem + 0x80 * (i % 8);
      }
      if (c.op & 2) {
        c.exec = 0x00FF;
      }
      b.issue(c);
    }
    b.run_until([&b] { return b.in_flight() == 0; });
  }
  std::printf("  %zu commands\n", b.commands.size());
  return t.finish();
}

bool test_order() {
  Test t("dma_order_lsu", 19);
  Bench& b = t.bench();
  b.slave.lat_min = 3;
  b.slave.lat_max = 3;
  for (int op : {kBlockRead, kBlockWrite, kTableRead, kTableWrite}) {
    // An older load-store access is pending: no data memory access until it enters the window
    Command c;
    c.op = op;
    c.host = 0x5000;
    c.dmem = 0x300;
    c.len = 700;
    for (int i = 0; i < kLanes; i++) {
      c.lane_off[i] = 0x40 * i;
      c.lane_dmem[i] = 0x1000 + 0x40 * i;
    }
    c.tag = b.free_tag();
    const uint64_t reqs = b.ldm_requests;
    // The pending access is one bundle older than the command
    b.lsu_pending = true;
    b.lsu_pending_seq = static_cast<uint8_t>(b.next_seq() - 1);
    Command* issued = b.issue(c);
    for (int i = 0; i < 300; i++) {
      b.tick();
    }
    if (b.ldm_requests != reqs) {
      t.fail("data memory accessed before an older load-store access entered the window");
    }
    if (issued->done) {
      t.fail("command completed while ordered behind an older access");
    }
    // A younger pending access does not hold it back
    b.lsu_pending_seq = static_cast<uint8_t>(b.last_seq() + 5);
    b.run_until([issued] { return issued->done; });
    b.lsu_pending = false;
  }
  return t.finish();
}

bool test_unread() {
  Test t("dma_unread_range", 20);
  Bench& b = t.bench();
  b.slave.lat_min = 5;
  b.slave.lat_max = 5;
  b.slave.w_ready = 30;
  Command c;
  c.op = kBlockWrite;
  c.host = 0x9000;
  c.dmem = 0x1234;
  c.len = 5000;
  c.tag = 5;
  Command* issued = b.issue(c);
  // The reported range must start at the command's start, shrink only upwards and end at its end
  uint32_t last_lo = c.dmem;
  bool seen_valid = false;
  while (!issued->done) {
    b.tick();
    const bool valid = b.unread_valid(5);
    if (valid) {
      seen_valid = true;
      const uint32_t lo = b.unread_lo(5);
      const uint32_t hi = b.unread_hi(5);
      if (hi != c.dmem + c.len || lo < last_lo || lo > hi) {
        t.fail("unread range [" + std::to_string(lo) + ", " + std::to_string(hi) + ") after lower bound " +
               std::to_string(last_lo));
        break;
      }
      last_lo = lo;
    }
    if (b.cycle > 100000) {
      break;
    }
  }
  if (!seen_valid || b.unread_valid(5)) {
    t.fail("unread range not reported while the source was read, or kept after completion");
  }

  // A table write reports the span of its active lanes until it completes
  for (int round = 0; round < 20; round++) {
    Command w;
    w.op = kTableWrite;
    w.host = 0x0000000800000000ull + 0x10000ull * round;
    w.exec = static_cast<uint16_t>(b.rng()() | 1);
    w.mask = b.rng()();
    uint32_t lo = ~0u;
    uint32_t hi = 0;
    for (int i = 0; i < kLanes; i++) {
      w.lane_off[i] = 0x100 * i;
      w.lane_dmem[i] = static_cast<uint32_t>(b.rand_int(0, kDmemBytes - kEntry));
    }
    const uint16_t lanes = w.active_lanes();
    for (int i = 0; i < kLanes; i++) {
      if ((lanes >> i) & 1) {
        lo = std::min(lo, w.lane_dmem[i]);
        hi = std::max(hi, w.lane_dmem[i] + kEntry);
      }
    }
    w.tag = 2;
    Command* table = b.issue(w);
    // The cycle of the push may report a wider range, never a narrower one
    if (lanes != 0 && !table->done && (!b.unread_valid(2) || b.unread_lo(2) > lo || b.unread_hi(2) < hi)) {
      t.fail("table write first reports [" + std::to_string(b.unread_lo(2)) + ", " +
             std::to_string(b.unread_hi(2)) + "), narrower than its active lanes' span [" + std::to_string(lo) +
             ", " + std::to_string(hi) + ")");
    }
    b.tick();
    if (lanes != 0 && !table->done &&
        (!b.unread_valid(2) || b.unread_lo(2) != lo || b.unread_hi(2) != hi)) {
      t.fail("table write reports [" + std::to_string(b.unread_lo(2)) + ", " + std::to_string(b.unread_hi(2)) +
             "), its active lanes span [" + std::to_string(lo) + ", " + std::to_string(hi) + ")");
    }
    b.run_until([table] { return table->done; });
  }
  return t.finish();
}

bool test_random(const char* name, uint64_t seed, int count, int lat_max, int ready, bool require_32,
                 int slots = 0) {
  Test t(name, seed);
  Bench& b = t.bench();
  b.slave.lat_min = 1;
  b.slave.lat_max = lat_max;
  set_ready(b, ready);
  b.slave.slverr = 5;
  b.slave.decerr = 5;
  b.ldm.ready = std::max(ready, 60);
  b.ldm.slots = slots;
  Gen gen{b};
  gen.fault_percent = 3;
  gen.max_len = 2500;
  int issued = 0;
  while (issued < count) {
    issued += feed(b, gen, 70);
    if (b.errors > 0) {
      break;
    }
  }
  b.drain_all();
  std::printf("  %d commands, largest number of reads outstanding %d\n", issued, b.max_reads_out);
  if (require_32 && b.max_reads_out < 32) {
    t.fail("reads outstanding reached only " + std::to_string(b.max_reads_out) + ", the specification allows 32");
  }
  return t.finish();
}

bool test_rate_block(int slots) {
  Test t(slots > 0 ? "dma_rate_block_window" : "dma_rate_block", 21);
  Bench& b = t.bench();
  b.slave.lat_min = 20;
  b.slave.lat_max = 20;
  b.ldm.slots = slots;
  const uint32_t len = std::min<uint32_t>(65535, kDmemBytes - 64);
  double rate[2] = {};
  for (int op = 0; op < 2; op++) {
    b.first_r_cycle = b.last_r_cycle = b.r_beats = 0;
    b.first_w_cycle = b.last_w_cycle = b.w_beats = 0;
    Command c;
    c.op = op;
    c.host = 0x0000000200000000ull;
    c.dmem = 0;
    c.len = len;
    run_one(b, c);
    if (op == 0) {
      rate[op] = static_cast<double>(b.r_beats) / static_cast<double>(b.last_r_cycle - b.first_r_cycle + 1);
    } else {
      rate[op] = static_cast<double>(b.w_beats) / static_cast<double>(b.last_w_cycle - b.first_w_cycle + 1);
    }
  }
  std::printf("  block read %.3f beats per cycle, block write %.3f beats per cycle (%u bytes, %s data memory port)\n",
              rate[0], rate[1], len, slots > 0 ? "three-slot" : "always-ready");
  if (rate[0] < 0.98 || rate[1] < 0.98) {
    t.fail("block transfers below one beat per cycle");
  }
  return t.finish();
}

// A block read and a block write at once, each on its own data memory port of three slots
bool test_rate_block_both() {
  Test t("dma_rate_block_both", 23);
  Bench& b = t.bench();
  b.slave.lat_min = 20;
  b.slave.lat_max = 20;
  b.ldm.slots = 3;
  const uint32_t len = std::min<uint32_t>(32768, kDmemBytes / 2);
  b.first_r_cycle = b.last_r_cycle = b.r_beats = 0;
  b.first_w_cycle = b.last_w_cycle = b.w_beats = 0;
  Command rd;
  rd.op = 0;
  rd.host = 0x0000000300000000ull;
  rd.dmem = 0;
  rd.len = len;
  rd.tag = b.free_tag();
  Command* rd_done = b.issue(rd);
  Command wr;
  wr.op = 1;
  wr.host = 0x0000000400000000ull;
  wr.dmem = kDmemBytes / 2;
  wr.len = len;
  wr.tag = b.free_tag();
  Command* wr_done = b.issue(wr);
  b.run_until([rd_done, wr_done] { return rd_done->done && wr_done->done; });
  const double read_rate = static_cast<double>(b.r_beats) / static_cast<double>(b.last_r_cycle - b.first_r_cycle + 1);
  const double write_rate = static_cast<double>(b.w_beats) / static_cast<double>(b.last_w_cycle - b.first_w_cycle + 1);
  std::printf("  block read %.3f beats per cycle and block write %.3f beats per cycle at once (%u bytes each)\n",
              read_rate, write_rate, len);
  if (read_rate < 0.98 || write_rate < 0.98) {
    t.fail("block transfers at once below one beat per cycle each");
  }
  return t.finish();
}

bool test_rate_table() {
  Test t("dma_rate_table", 22);
  Bench& b = t.bench();
  b.slave.lat_min = 40;
  b.slave.lat_max = 40;
  uint64_t worst_issue = 0;
  uint64_t worst_done = 0;
  for (int pattern = 0; pattern < 2; pattern++) {
    Command c;
    c.op = kTableRead;
    c.host = 0x0000000300000000ull;
    for (int i = 0; i < kLanes; i++) {
      c.lane_off[i] = pattern ? 4096 * i + 5 : 64 * i;
      c.lane_dmem[i] = 0x800 + 0x40 * i + 3 * pattern;
    }
    c.tag = 0;
    Command* issued = b.issue(c);
    b.run_until([issued] { return issued->done; });
    const uint64_t issue = issued->last_addr_cycle - issued->commit_cycle + 1;
    const uint64_t span = issued->last_addr_cycle - issued->first_addr_cycle + 1;
    const uint64_t done = issued->done_cycle - issued->commit_cycle;
    std::printf("  16-lane table read, %s: lane requests issued over %llu cycles, the last %llu cycles after commit, "
                "complete %llu cycles after commit with a 40-cycle memory\n",
                pattern ? "16 pages, unaligned" : "one page, aligned", static_cast<unsigned long long>(span),
                static_cast<unsigned long long>(issue), static_cast<unsigned long long>(done));
    worst_issue = std::max(worst_issue, span);
    worst_done = std::max(worst_done, done);
  }
  // One lane request per cycle
  if (worst_issue > kLanes) {
    t.fail("table read lane requests took more than 16 cycles to issue");
  }
  return t.finish();
}

bool test_core_reset() {
  Test t("dma_core_reset_traffic", 23);
  Bench& b = t.bench();
  b.slave.lat_min = 5;
  b.slave.lat_max = 120;
  b.slave.ar_ready = b.slave.aw_ready = b.slave.r_valid = b.slave.b_valid = 80;
  b.slave.w_ready = 50;
  Gen gen{b};
  gen.max_len = 3000;
  int total_open = 0;
  int total_data = 0;
  for (int round = 0; round < 6; round++) {
    for (int i = 0; i < 60; i++) {
      feed(b, gen);
    }
    const int reads = b.open_reads();
    const int writes = b.open_writes();
    const int data = b.open_write_data();
    total_open += reads + writes;
    total_data += data;
    b.core_reset(16);
    // A command in the first cycle after the reset ends
    Command c;
    c.op = round % 4;
    c.host = 0x0000000600000000ull + round * 0x3000 + 9;
    c.dmem = 0x40u * static_cast<uint32_t>(round) + 1;
    c.len = 777;
    for (int i = 0; i < kLanes; i++) {
      c.lane_off[i] = 0x81 * i;
      c.lane_dmem[i] = 0x4000 + 0x41 * i;
    }
    c.tag = 0;
    Command* first = b.issue(c);
    b.run_until([first] { return first->done; });
    std::printf("  round %d: %d reads and %d writes open at the reset, %d of the writes still owed data\n", round,
                reads, writes, data);
  }
  b.drain_all();
  std::printf("  %llu write beats sent with zero strobes and %llu read beats drained across the resets\n",
              static_cast<unsigned long long>(b.zero_strobe_beats),
              static_cast<unsigned long long>(b.drained_read_beats));
  if (total_open == 0 || total_data == 0) {
    t.fail("no round had bursts open at the core reset");
  }
  if (b.zero_strobe_beats == 0 || b.drained_read_beats == 0) {
    t.fail("no write beat was completed with zero strobes, or no read beat drained, across the resets");
  }
  return t.finish();
}

// A table command backs up behind the port's ready, held low, so that one burst waits on the
// port and the next ones wait behind it when a core reset starts. The burst on the port is
// taken and answered, with its write beats, nothing new rises until it is, and a command
// after the reset completes.
bool test_reset_held(bool write) {
  Test t(write ? "dma_reset_held_table_write" : "dma_reset_held_table_read", write ? 25 : 26);
  Bench& b = t.bench();
  b.slave.lat_min = b.slave.lat_max = 8;
  Command c;
  c.op = write ? kTableWrite : kTableRead;
  c.host = 0x0000007800000000ull;
  // Each lane crosses a beat boundary, so a write burst still owes a beat at the reset
  for (int i = 0; i < kLanes; i++) {
    c.lane_off[i] = 4096 * i + 96;
    c.lane_dmem[i] = 0x2000 + 0x40 * i;
  }
  b.slave.hold_ar = b.slave.hold_aw = b.slave.hold_w = true;
  c.tag = b.free_tag();
  b.issue(c);
  for (int i = 0; i < 40; i++) {
    b.tick();
  }
  if (!(write ? b.port_aw_valid() : b.port_ar_valid())) {
    t.fail("no burst waits on the port with its ready low");
    return t.finish();
  }
  const uint64_t zero_before = b.zero_strobe_beats;
  b.core_reset_held(16, 3);
  b.run_until([&] { return b.port_quiet(); });
  if (b.held_port_cycles < 3) {
    t.fail("the burst from before the reset did not wait on the port in the reset");
  }
  if (write && b.zero_strobe_beats == zero_before) {
    t.fail("the write burst on the port got no beat with zero strobes");
  }

  // Run a command after the reset, which waits for ever if a dropped request is still counted
  Command after;
  after.op = write ? kTableRead : kTableWrite;
  after.host = 0x0000007900000000ull;
  for (int i = 0; i < kLanes; i++) {
    after.lane_off[i] = 64 * i;
    after.lane_dmem[i] = 0x3000 + 0x40 * i;
  }
  run_one(b, after);
  b.drain_all();
  return t.finish();
}

bool test_block_reset() {
  Test t("dma_rst_n_traffic", 24);
  Bench& b = t.bench();
  b.slave.lat_min = 5;
  b.slave.lat_max = 100;
  set_ready(b, 70);
  Gen gen{b};
  gen.max_len = 3000;
  int total_open = 0;
  for (int round = 0; round < 4; round++) {
    for (int i = 0; i < 80; i++) {
      feed(b, gen);
    }
    std::printf("  round %d: %d reads and %d writes open at rst_n\n", round, b.open_reads(), b.open_writes());
    total_open += b.open_reads() + b.open_writes();
    b.block_reset(4);
    Command c;
    c.op = (round + 1) % 4;
    c.host = 0x0000000700000000ull + round * 0x5000 + 33;
    c.dmem = 0x100u * static_cast<uint32_t>(round) + 2;
    c.len = 1500;
    for (int i = 0; i < kLanes; i++) {
      c.lane_off[i] = 0x1001 * i;
      c.lane_dmem[i] = 0x6000 + 0x43 * i;
    }
    c.tag = 3;
    Command* first = b.issue(c);
    b.run_until([first] { return first->done; });
  }
  b.drain_all();
  if (total_open == 0) {
    t.fail("no round had bursts open at rst_n");
  }
  return t.finish();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const std::vector<std::pair<std::string, std::function<bool()>>> tests = {
      {"dma_block_read_align", [] { return test_block_align(false); }},
      {"dma_block_write_align", [] { return test_block_align(true); }},
      {"dma_4k_crossings", test_page_cross},
      {"dma_table_read", [] { return test_table(false); }},
      {"dma_table_write", [] { return test_table(true); }},
      {"dma_faults", test_faults},
      {"dma_error_responses", test_errors},
      {"dma_tag_completion", test_tags},
      {"dma_order_lsu", test_order},
      {"dma_unread_range", test_unread},
      {"dma_random_1", [] { return test_random("dma_random_1", 101, 3000, 40, 90, false); }},
      {"dma_random_2", [] { return test_random("dma_random_2", 102, 3000, 200, 60, false); }},
      {"dma_random_3", [] { return test_random("dma_random_3", 103, 3000, 400, 95, true); }},
      {"dma_random_window", [] { return test_random("dma_random_window", 104, 3000, 100, 80, false, 3); }},
      {"dma_rate_block", [] { return test_rate_block(0); }},
      {"dma_rate_block_window", [] { return test_rate_block(3); }},
      {"dma_rate_block_both", test_rate_block_both},
      {"dma_rate_table", test_rate_table},
      {"dma_core_reset_traffic", test_core_reset},
      {"dma_rst_n_traffic", test_block_reset},
      {"dma_reset_held_table_read", [] { return test_reset_held(false); }},
      {"dma_reset_held_table_write", [] { return test_reset_held(true); }},
  };
  std::set<std::string> wanted;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] != '+') {
      wanted.insert(argv[i]);
    }
  }
  int failed = 0;
  int run = 0;
  for (const auto& [name, fn] : tests) {
    if (!wanted.empty() && wanted.count(name) == 0) {
      continue;
    }
    run++;
    try {
      failed += fn() ? 0 : 1;
    } catch (const Abort& abort) {
      std::printf("FAIL %s%s: %s\n", name.c_str(), kSizeSuffix.c_str(), abort.what.c_str());
      failed++;
    }
  }
  std::printf("dma: %d tests, %d failed\n", run, failed);
  return failed ? 1 : 0;
}
