// Job DMA unit testbench

#include <zlib.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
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
#include "Vbmt_job_unit.h"
#include "bmt_regs.h"
#include "verilated.h"

namespace {

#ifndef JOB_DMEM_BYTES
#define JOB_DMEM_BYTES 65536
#endif
constexpr uint32_t kMemBytes = JOB_DMEM_BYTES;
constexpr uint32_t kRingBase = kMemBytes / 2;
constexpr uint32_t kRingEnd = kMemBytes;
constexpr uint32_t kFrameMax = 9216;
constexpr int kBeat = 64;
constexpr int kLanes = 16;
constexpr int kSlots = 64;
constexpr uint64_t kWatchdog = 20000;
constexpr int kErrorStop = 500;

// Host memory layout of the tests
constexpr uint64_t kJqBase = 0x0000000100000000ull;
constexpr uint64_t kCqBase = 0x0000000100200000ull;
constexpr uint64_t kPktBase = 0x0000000200000000ull;
constexpr uint64_t kResBase = 0x0000000300000000ull;
constexpr uint64_t kBufStride = 16384;

// Queue instruction codes and end kinds
constexpr int kRxPop = 0;
constexpr int kRxStat = 1;
constexpr int kRxMeta = 2;
constexpr int kTxSeg = 3;
constexpr int kTxMeta = 4;
constexpr int kTxPush = 5;
constexpr int kEndLength = 0;
constexpr int kEndLessFcs = 1;
constexpr int kEndFrame = 2;
constexpr int kEndNone = 3;

// Field positions of the packed port structures
constexpr int kCmdWordB = 0;
constexpr int kCmdWordA = 512;
constexpr int kCmdLaneEn = 1024;
constexpr int kCmdTag = 1040;
constexpr int kCmdSeq = 1044;
constexpr int kCmdHigh = 1052;
constexpr int kCmdOp = 1053;
constexpr int kRspData = 0;
constexpr int kRspTag = 512;
constexpr int kRspValid = 516;
constexpr int kReqTag = 0;
constexpr int kReqStrb = 516;
constexpr int kReqAddr = 852;
constexpr int kReqWrite = 870;
constexpr int kLdmRspRdata = 0;
constexpr int kLdmRspTag = 512;
constexpr int kLdmRspValid = 516;
constexpr int kRingWr = 18;
constexpr int kRingActive = 36;

// AXI responses
constexpr int kOkay = 0;
constexpr int kSlvErr = 2;
constexpr int kDecErr = 3;

int failures = 0;
std::string name_suffix;

// Thrown to end a test early, with the reason
struct TestStop {
  const char* why;
};

uint32_t crc32_of(const uint8_t* data, size_t len) {
  return static_cast<uint32_t>(crc32(0L, data, static_cast<uInt>(len)));
}

uint32_t skew_of(int fid) { return 64 * ((fid >> 3) & 1) + 8 * (fid & 7); }

unsigned reg_index(uint32_t offset) { return (offset - BMT_REG_JQ_BASE) / 8; }

// Contents of host memory never written: a fixed function of the address
uint8_t host_init(uint64_t addr) {
  uint64_t x = addr * 0x9E3779B97F4A7C15ull;
  x ^= x >> 29;
  return static_cast<uint8_t>(x ^ (x >> 41));
}

// Sparse host memory in 4 KB pages
class HostMemory {
 public:
  uint8_t read(uint64_t addr) {
    return page(addr)[addr & 4095];
  }
  void write(uint64_t addr, uint8_t value) { page(addr)[addr & 4095] = value; }
  void write_bytes(uint64_t addr, const std::vector<uint8_t>& bytes) {
    for (size_t i = 0; i < bytes.size(); i++) {
      write(addr + i, bytes[i]);
    }
  }
  uint64_t read64(uint64_t addr) {
    uint64_t value = 0;
    for (int i = 0; i < 8; i++) {
      value |= static_cast<uint64_t>(read(addr + i)) << (8 * i);
    }
    return value;
  }
  void write64(uint64_t addr, uint64_t value) {
    for (int i = 0; i < 8; i++) {
      write(addr + i, static_cast<uint8_t>(value >> (8 * i)));
    }
  }
  void clear() { pages_.clear(); }

 private:
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
  std::vector<uint8_t>& page(uint64_t addr) {
    const uint64_t base = addr & ~4095ull;
    auto it = pages_.find(base);
    if (it == pages_.end()) {
      std::vector<uint8_t> fresh(4096);
      for (int i = 0; i < 4096; i++) {
        fresh[i] = host_init(base + i);
      }
      it = pages_.emplace(base, std::move(fresh)).first;
    }
    return it->second;
  }
};

struct Range {
  uint64_t lo;
  uint64_t hi;
  int resp;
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
  bool reorder = false;  // across IDs; one ID keeps its order
  bool hold_ar = false;  // ready held low
  bool hold_aw = false;
  bool hold_w = false;
};

// Which address channel and which register a core reset test aims at
enum class Stage { kPort, kInner };

// A request seen on the port or in a register ahead of the arbiter
struct Request {
  bool valid = false;
  int id = -1;
  uint64_t addr = 0;
};

constexpr uint64_t kTableBase = 0x0000000400000000ull;

// One job as the test submits it, with what the job DMA must do with it
struct Job {
  uint16_t index = 0;
  uint64_t pkt_addr = 0;
  uint64_t res_addr = 0;
  uint32_t pkt_len = 0;
  uint32_t res_size = 0;
  uint64_t meta = 0;  // bits 63:16
  uint64_t desc_extra = 0;  // ignored bits written into the descriptor
  std::vector<uint8_t> packet;
  bool malformed = false;
  bool desc_error = false;
  bool read_error = false;
  bool write_error = false;

  // Filled in as the job runs
  int serial = -1;        // frame order since the last reset
  int slot = -1;
  uint32_t start = 0;     // frame start in data memory
  bool popped = false;
  bool sent = false;      // a result the job takes has been queued
  bool released = false;  // a release through the job's frame has been queued
  bool no_result = false; // released before any result: ends with NO_RESULT
  int tag = -1;           // slot and generation from the frame metadata
  std::vector<uint8_t> result;
  uint64_t egress_meta = 0;
  bool completed = false;
  bool dropped = false;   // completion dropped because the ring was full
  uint64_t submit_cycle = 0;
  uint64_t done_cycle = 0;

  bool runs() const { return !malformed && !desc_error; }
};

struct PendingRead {
  uint64_t due = 0;
  int tag = 0;
  uint8_t data[kBeat] = {};
};

struct Command {
  int op = 0;
  bool high = false;
  uint16_t lanes = 0;
  uint32_t word_a[kLanes] = {};
  uint32_t word_b[kLanes] = {};
  std::function<void(const uint32_t*)> done;
};

struct ReadBurst {
  int id = 0;
  uint64_t addr = 0;
  int beats = 0;
  int done = 0;
  uint64_t due = 0;
};

struct WriteBurst {
  int id = 0;
  uint64_t addr = 0;
  int beats = 0;
  int done = 0;
  int resp = kOkay;
  uint64_t due = 0;
};

struct WriteBeat {
  uint8_t data[kBeat];
  uint64_t strb;
  bool last;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(static_cast<int>(seed));
    ctx_->fatalOnError(false);
    dut_ = std::make_unique<Vbmt_job_unit>(ctx_.get());
    dmem_.assign(kMemBytes, 0);
    frame_at_.assign(kMemBytes, -1);
    for (uint32_t a = 0; a < kMemBytes; a++) {
      dmem_[a] = static_cast<uint8_t>(rng_());
    }
    block_reset(8);
  }

  ~Bench() { dut_->final(); }

  SlaveConfig slave;
  double egr_ready_p = 1.0;
  int dmem_latency = 5;
  bool host_consumes = true;  // the host reads completions and moves CQ_HEAD
  std::vector<Range> read_errors;
  std::vector<Range> write_errors;

  HostMemory host;
  std::vector<Job> jobs;         // by submission, index into the job ring since the last reset
  std::vector<int> frame_jobs;   // job of each frame, by frame order
  int completions = 0;
  int cq_seen_tail = 0;
  int strays = 0;                      // result frames queued that no job takes
  std::vector<int> slot_jobs = std::vector<int>(kSlots, 0);  // jobs seen in each slot
  uint32_t jq_log2 = 4;
  uint32_t cq_log2 = 4;
  uint64_t done_events = 0;
  uint64_t err_events = 0;
  int max_reads_out = 0;
  int reads_out = 0;
  uint64_t zero_strobe_beats = 0;
  uint64_t first_submit_cycle = 0;
  uint64_t last_done_cycle = 0;

  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_ + static_cast<int>(ctx_->errorCount()); }
  std::mt19937& rng() { return rng_; }
  std::vector<uint8_t>& dmem() { return dmem_; }

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    if (errors_ < 12) {
      char buf[512];
      va_list args;
      va_start(args, fmt);
      std::vsnprintf(buf, sizeof buf, fmt, args);
      va_end(args);
      std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), buf);
    }
    errors_++;
  }

  int percent() { return static_cast<int>(rng_() % 100); }
  int range(int lo, int hi) { return lo + static_cast<int>(rng_() % static_cast<uint32_t>(hi - lo + 1)); }

  // Both resets low, with the memory slave reset alongside
  void block_reset(int cycles) {
    clear_inputs();
    dut_->rst_n = 1;
    dut_->core_rst_n = 1;
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->core_rst_n = 0;
    dut_->eval();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 1;
      dut_->eval();
      dut_->clk = 0;
      dut_->eval();
      cycle_++;
    }
    ar_.clear();
    aw_.clear();
    w_.clear();
    b_.clear();
    r_valid_ = false;
    b_valid_ = false;
    reads_out = 0;
    quiet_ = false;
    ar_held_prev_ = false;
    aw_held_prev_ = false;
    forget_core_state();
    dut_->rst_n = 1;
    dut_->core_rst_n = 1;
    up_cycle_ = cycle_;
  }

  // Core reset alone for 16 cycles, with the memory slave running on; a slave that holds
  // its ready low lets go after the given number of cycles of the reset
  void core_reset(int hold_cycles = 0) {
    if (trace_) {
      std::printf("    %llu: core reset\n", static_cast<unsigned long long>(cycle_));
    }
    dut_->core_rst_n = 0;
    in_core_reset_ = true;
    reset_start_ = true;
    forget_core_state();
    for (int i = 0; i < 16; i++) {
      if (i == hold_cycles) {
        slave.hold_ar = false;
        slave.hold_aw = false;
        slave.hold_w = false;
      }
      step();
    }
    dut_->core_rst_n = 1;
    in_core_reset_ = false;
    up_cycle_ = cycle_;
  }

  // Host register access through the unit's register port
  void reg_write(uint32_t offset, uint64_t value, uint8_t strb = 0xFF) {
    dut_->host_job_reg_wr_valid = 1;
    dut_->host_job_reg_wr_index = reg_index(offset);
    dut_->host_job_reg_wr_data = value;
    dut_->host_job_reg_wr_strb = strb;
    step_alone();
    dut_->host_job_reg_wr_valid = 0;
  }

  // Reads are sampled before the edge of a cycle in which the index is held
  uint64_t reg_read(uint32_t offset) {
    dut_->host_job_reg_rd_index = reg_index(offset);
    step_alone();
    dut_->host_job_reg_rd_index = reg_index(offset);
    dut_->clk = 0;
    dut_->eval();
    return dut_->job_host_reg_rd_data;
  }

  // Rings at fixed bases, the job DMA enabled
  void setup_rings(uint32_t jq_log2_entries, uint32_t cq_log2_entries) {
    jq_log2 = jq_log2_entries;
    cq_log2 = cq_log2_entries;
    reg_write(BMT_REG_JQ_BASE, kJqBase);
    reg_write(BMT_REG_JQ_SIZE, jq_log2);
    reg_write(BMT_REG_CQ_BASE, kCqBase);
    reg_write(BMT_REG_CQ_SIZE, cq_log2);
    reg_write(BMT_REG_JOB_CTRL, BMT_JOB_CTRL_ENABLE);
  }

  // A job with a random packet, written to host memory; not yet visible
  Job& add_job(uint32_t len, uint32_t res_size) {
    Job j;
    j.index = static_cast<uint16_t>(jobs.size());
    const uint64_t serial = total_jobs_++;
    j.pkt_addr = kPktBase + serial * kBufStride;
    j.res_addr = kResBase + serial * kBufStride;
    j.pkt_len = len;
    j.res_size = res_size;
    j.meta = (static_cast<uint64_t>(rng_()) << 32 | rng_()) & BMT_JOB_META_MASK;
    j.desc_extra = static_cast<uint64_t>(rng_()) << 32 | rng_();
    j.packet.resize(len > kFrameMax ? 0 : len);
    for (auto& byte : j.packet) {
      byte = static_cast<uint8_t>(rng_());
    }
    jobs.push_back(j);
    return jobs.back();
  }

  // Descriptors of jobs first to last go to the job ring
  void write_descriptors(size_t first, size_t last) {
    for (size_t k = first; k < last; k++) {
      Job& j = jobs[k];
      const uint64_t entry = kJqBase + 64ull * (j.index & ((1u << jq_log2) - 1));
      host.write64(entry + BMT_JOB_DESC_PKT_ADDR, j.pkt_addr);
      host.write64(entry + BMT_JOB_DESC_RES_ADDR, j.res_addr);
      // Bits outside the fields carry noise that the job DMA must ignore
      const uint64_t lengths = (static_cast<uint64_t>(j.pkt_len) & 0x3FFF) |
                               (static_cast<uint64_t>(j.res_size & 0x3FFF) << 16) |
                               (j.desc_extra & 0xFFFFFFFFC000C000ull);
      host.write64(entry + BMT_JOB_DESC_LENGTHS, lengths);
      host.write64(entry + BMT_JOB_DESC_META, j.meta | (j.desc_extra & 0xFFFF));
      for (int b = 32; b < 64; b += 8) {
        host.write64(entry + b, j.desc_extra ^ (0x0101010101010101ull * b));
      }
      host.write_bytes(j.pkt_addr, j.packet);
      j.malformed = j.pkt_len == 0 || j.pkt_len > kFrameMax || (j.pkt_addr & 63) || (j.res_addr & 63);
    }
  }

  void submit(size_t count) {
    const size_t first = submitted_;
    write_descriptors(first, first + count);
    submitted_ += count;
    for (size_t k = first; k < submitted_; k++) {
      jobs[k].submit_cycle = cycle_;
    }
    if (first_submit_cycle == 0) {
      first_submit_cycle = cycle_;
    }
    reg_write(BMT_REG_JQ_PROD, submitted_ & 0xFFFF);
  }
  size_t submitted() const { return submitted_; }

  void command(Command c) { cmds_.push_back(std::move(c)); }
  bool commands_idle() const { return cmds_.empty() && !rsp_wait_; }

  // Frame bookkeeping
  struct Frame {
    int job = -1;
    uint32_t start = 0;
    uint32_t len = 0;
    uint32_t written = 0;
  };
  std::vector<Frame> frames;

  // Program writes into data memory, standing in for stores older than a push
  void program_write(uint32_t addr, uint8_t value) { dmem_[addr % kMemBytes] = value; }

  // Called once a cycle, outside register accesses, to run the program and the host
  std::function<void()> on_cycle;

  // A livelock keeps memory traffic going, so the quiet-cycle watchdog never fires
  void set_cycle_limit(uint64_t cycles) { cycle_limit_ = cycles; }

  void step() {
    if (cycle_limit_ != 0 && cycle_ >= cycle_limit_) {
      error("cycle limit of %llu cycles reached", static_cast<unsigned long long>(cycle_limit_));
      diagnose();
      cycle_limit_ = 0;
      throw TestStop{"at the cycle limit"};
    }
    // A failing assertion reports every cycle, so stop before the log grows without need
    if (errors() >= kErrorStop && !stopped_) {
      stopped_ = true;
      throw TestStop{"after too many errors"};
    }
    if (on_cycle && !in_hook_) {
      in_hook_ = true;
      on_cycle();
      in_hook_ = false;
    }
    drive();
    dut_->clk = 0;
    dut_->eval();
    ctx_->timeInc(1);
    observe();
    dut_->clk = 1;
    dut_->eval();
    ctx_->timeInc(1);
    cycle_++;
  }

  // State of the slave and the rings when a test stops
  void diagnose() {
    int reads = 0;
    for (auto& [id, queue] : ar_) {
      reads += static_cast<int>(queue.size());
    }
    int responses = 0;
    for (auto& [id, queue] : b_) {
      responses += static_cast<int>(queue.size());
    }
    std::printf("    slave: %d read bursts, %zu write bursts without all data, %zu data beats ahead, %d responses due\n",
                reads, aw_.size(), w_.size(), responses);
    std::printf("    %zu jobs submitted, %zu frames taken, %d completions;", submitted_, frames.size(), completions);
    for (uint32_t reg = BMT_REG_JQ_PROD; reg <= BMT_REG_JOB_STATUS; reg += 8) {
      dut_->host_job_reg_rd_index = reg_index(reg);
      dut_->eval();
      std::printf(" 0x%02x=0x%llx", reg, static_cast<unsigned long long>(dut_->job_host_reg_rd_data));
    }
    std::printf("\n    ring write pointer 0x%05x, egress reads due %zu, commands queued %zu, answer awaited %d (op %d)\n",
                static_cast<unsigned>((dut_->job_core_ring >> kRingWr) & 0x3FFFF), reads_.size(), cmds_.size(),
                rsp_wait_, rsp_cmd_.op);
  }

  // A cycle of a register access, in which the program and the host make no other access
  void step_alone() {
    const bool saved = in_hook_;
    in_hook_ = true;
    step();
    in_hook_ = saved;
  }

  bool run_until(const std::function<bool()>& cond, uint64_t limit, const char* what) {
    uint64_t last_progress = progress_;
    uint64_t quiet = 0;
    const uint64_t stop = cycle_ + limit;
    while (!cond()) {
      if (cycle_ >= stop) {
        error("%s not reached within %llu cycles", what, static_cast<unsigned long long>(limit));
        return false;
      }
      step();
      if (progress_ != last_progress) {
        last_progress = progress_;
        quiet = 0;
      } else if (++quiet > kWatchdog) {
        error("watchdog: no memory transfer or completion for %llu cycles waiting for %s",
              static_cast<unsigned long long>(kWatchdog), what);
        diagnose();
        return false;
      }
    }
    return true;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) {
      step();
    }
  }

  // Every job submitted has its completion, or was dropped on purpose
  bool all_complete() const {
    for (size_t k = 0; k < submitted_; k++) {
      if (!jobs[k].completed && !jobs[k].dropped) {
        return false;
      }
    }
    return true;
  }

  bool slave_idle() const {
    auto empty = [](const auto& kv) { return kv.second.empty(); };
    return std::all_of(ar_.begin(), ar_.end(), empty) && aw_.empty() && w_.empty() &&
           std::all_of(b_.begin(), b_.end(), empty) && !r_valid_ && !b_valid_;
  }

  int jobs_in_reset_drop = 0;

  // Table DMA requests from its core side, 64-byte beats in the table region
  bool table_traffic = false;
  void table_read(uint64_t addr, int beats) { tdma_reads_.push_back({addr, beats}); }
  void table_write(uint64_t addr, int beats) { tdma_writes_.push_back({addr, beats}); }
  int table_reads_done = 0;
  int table_writes_done = 0;

  // Requests on the port and in the registers ahead of the arbiter
  Request port_ar() const { return {dut_->job_mem_arvalid != 0, dut_->job_mem_arid, dut_->job_mem_araddr}; }
  Request port_aw() const { return {dut_->job_mem_awvalid != 0, dut_->job_mem_awid, dut_->job_mem_awaddr}; }
  Request inner_ar(bool table) const {
    if (table) {
      return {dut_->probe_tdma_ar_valid != 0, -1, dut_->probe_tdma_ar_addr};
    }
    return {dut_->probe_job_ar_valid != 0, dut_->probe_job_ar_id, dut_->probe_job_ar_addr};
  }
  Request inner_aw(bool table) const {
    if (table) {
      return {dut_->probe_tdma_aw_valid != 0, -1, dut_->probe_tdma_aw_addr};
    }
    return {dut_->probe_job_aw_valid != 0, dut_->probe_job_aw_id, dut_->probe_job_aw_addr};
  }

  // Requests taken by the slave since the last core reset started, and beats with strobes
  std::vector<Request> ar_since_reset;
  std::vector<Request> aw_since_reset;
  int strobed_beats_since_reset = 0;
  bool w_valid_at_reset = false;
  bool port_quiet() const { return !quiet_; }
  int new_requests_in_reset = 0;
  std::map<int, int> ar_taken;  // by ID
  std::map<int, int> aw_taken;

 private:
  struct TableBurst {
    uint64_t addr;
    int beats;
  };
  std::deque<TableBurst> tdma_reads_;
  std::deque<TableBurst> tdma_writes_;
  int tdma_w_left_ = 0;  // beats the core side still sends, over every write address taken
  bool reset_start_ = false;
  bool quiet_ = false;
  bool ar_held_prev_ = false;
  bool aw_held_prev_ = false;

  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vbmt_job_unit> dut_;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_ = 0;
  bool stopped_ = false;
  uint64_t up_cycle_ = 0;
  uint64_t progress_ = 0;
  int errors_ = 0;
  bool in_core_reset_ = false;
  bool in_hook_ = false;
  bool trace_ = std::getenv("JOB_TRACE") != nullptr;
  uint64_t total_jobs_ = 0;
  size_t submitted_ = 0;

  std::vector<uint8_t> dmem_;
  std::vector<int> frame_at_;
  uint32_t next_start_ = kRingBase;

  // Memory slave
  std::map<int, std::deque<ReadBurst>> ar_;
  std::deque<WriteBurst> aw_;
  std::deque<WriteBeat> w_;
  std::map<int, std::deque<WriteBurst>> b_;
  bool r_valid_ = false;
  int r_id_ = 0;
  bool b_valid_ = false;
  int b_id_ = 0;
  bool arready_ = false, awready_ = false, wready_ = false;
  uint64_t ar_held_ = 0, aw_held_ = 0;
  bool ar_was_valid_ = false, aw_was_valid_ = false, w_was_valid_ = false;
  uint64_t ar_last_addr_ = 0, aw_last_addr_ = 0;

  // Data memory egress port
  std::deque<PendingRead> reads_;
  bool egr_ready_ = true;

  // Queue instructions
  std::deque<Command> cmds_;
  bool rsp_wait_ = false;
  uint64_t rsp_taken_cycle_ = 0;
  Command rsp_cmd_;
  int cmd_tag_ = 0;

  void clear_inputs() {
    dut_->host_job_reg_wr_valid = 0;
    dut_->host_job_reg_wr_index = 0;
    dut_->host_job_reg_wr_data = 0;
    dut_->host_job_reg_wr_strb = 0;
    dut_->host_job_reg_rd_index = 0;
    dut_->lsu_pkt_cmd_valid = 0;
    for (int w = 0; w < 33; w++) {
      dut_->lsu_pkt_cmd[w] = 0;
    }
    dut_->core_pkt_order = 0;
    dut_->ldm_job_egr_ready = 0;
    for (int w = 0; w < 17; w++) {
      dut_->ldm_job_egr_rsp[w] = 0;
    }
    dut_->mem_job_arready = 0;
    dut_->mem_job_rvalid = 0;
    dut_->mem_job_rid = 0;
    for (int w = 0; w < 16; w++) {
      dut_->mem_job_rdata[w] = 0;
    }
    dut_->mem_job_rresp = 0;
    dut_->mem_job_rlast = 0;
    dut_->mem_job_awready = 0;
    dut_->mem_job_wready = 0;
    dut_->mem_job_bvalid = 0;
    dut_->mem_job_bid = 0;
    dut_->mem_job_bresp = 0;
    dut_->tdma_ar_valid = 0;
    dut_->tdma_ar_id = 0;
    dut_->tdma_ar_addr = 0;
    dut_->tdma_ar_len = 0;
    dut_->tdma_aw_valid = 0;
    dut_->tdma_aw_id = 0;
    dut_->tdma_aw_addr = 0;
    dut_->tdma_aw_len = 0;
    dut_->tdma_w_valid = 0;
    for (int w = 0; w < 16; w++) {
      dut_->tdma_w_data[w] = 0;
    }
    dut_->tdma_w_strb = 0;
  }

  // A reset of the core drops every job in flight and restarts the rings at zero
  void forget_core_state() {
    for (auto& j : jobs) {
      if (!j.completed) {
        j.dropped = true;
        jobs_in_reset_drop++;
      }
    }
    jobs.clear();
    submitted_ = 0;
    frames.clear();
    frame_jobs.clear();
    std::fill(slot_jobs.begin(), slot_jobs.end(), 0);
    completions = 0;
    cq_seen_tail = 0;
    next_start_ = kRingBase;
    std::fill(frame_at_.begin(), frame_at_.end(), -1);
    reads_.clear();
    cmds_.clear();
    rsp_wait_ = false;
    tdma_reads_.clear();
    tdma_writes_.clear();
    tdma_w_left_ = 0;
  }

  uint32_t place_after(uint32_t end, int fid) const {
    const uint32_t word_end = (end + 3) & ~3u;
    const uint32_t base = (word_end + 127) & ~127u;
    if (base + skew_of(fid) + kFrameMax > kRingEnd) {
      return kRingBase + skew_of(fid);
    }
    return base + skew_of(fid);
  }

  int error_resp(const std::vector<Range>& ranges, uint64_t lo, uint64_t hi) const {
    for (const auto& r : ranges) {
      if (lo < r.hi && r.lo < hi) {
        return r.resp;
      }
    }
    return kOkay;
  }

  // An ID whose oldest burst is due: the oldest of them, or any one when reordering
  template <typename Queues>
  bool pick_id(Queues& queues, int& chosen) {
    std::vector<int> ready_ids;
    uint64_t oldest = ~0ull;
    for (auto& [id, queue] : queues) {
      if (!queue.empty() && queue.front().due <= cycle_) {
        ready_ids.push_back(id);
        if (queue.front().due < oldest) {
          oldest = queue.front().due;
          chosen = id;
        }
      }
    }
    if (ready_ids.empty()) {
      return false;
    }
    if (slave.reorder) {
      chosen = ready_ids[rng_() % ready_ids.size()];
    }
    return true;
  }

  void drive() {
    // First cycle after a reset: the slave is ready, so a request there is taken at once
    const bool fresh = cycle_ <= up_cycle_ + 1;
    arready_ = !slave.hold_ar && (fresh || percent() < slave.ar_ready);
    awready_ = !slave.hold_aw && (fresh || percent() < slave.aw_ready);
    wready_ = !slave.hold_w && (fresh || percent() < slave.w_ready);
    drive_table();
    dut_->mem_job_arready = arready_;
    dut_->mem_job_awready = awready_;
    dut_->mem_job_wready = wready_;

    // Read beat: any ID whose oldest burst is due, oldest first or at random
    if (!r_valid_ && percent() < slave.r_valid) {
      r_valid_ = pick_id(ar_, r_id_);
    }
    dut_->mem_job_rvalid = r_valid_;
    if (r_valid_) {
      const ReadBurst& burst = ar_[r_id_].front();
      const uint64_t base = burst.addr + 64ull * burst.done;
      for (int w = 0; w < 16; w++) {
        uint32_t value = 0;
        for (int k = 0; k < 4; k++) {
          value |= static_cast<uint32_t>(host.read(base + 4 * w + k)) << (8 * k);
        }
        dut_->mem_job_rdata[w] = value;
      }
      dut_->mem_job_rid = r_id_;
      dut_->mem_job_rlast = burst.done + 1 == burst.beats;
      dut_->mem_job_rresp = error_resp(read_errors, base, base + 64);
    }

    // Write response: per ID in order, across IDs oldest first or at random
    if (!b_valid_ && percent() < slave.b_valid) {
      b_valid_ = pick_id(b_, b_id_);
    }
    dut_->mem_job_bvalid = b_valid_;
    dut_->mem_job_bid = b_valid_ ? b_id_ : 0;
    dut_->mem_job_bresp = b_valid_ ? b_[b_id_].front().resp : 0;

    // Data memory egress port
    egr_ready_ = std::uniform_real_distribution<double>(0, 1)(rng_) < egr_ready_p;
    dut_->ldm_job_egr_ready = egr_ready_;
    for (int w = 0; w < 17; w++) {
      dut_->ldm_job_egr_rsp[w] = 0;
    }
    if (!reads_.empty() && reads_.front().due <= cycle_) {
      const PendingRead& r = reads_.front();
      for (int j = 0; j < kBeat; j++) {
        put_bits(dut_->ldm_job_egr_rsp, kLdmRspRdata + 8 * j, 8, r.data[j]);
      }
      put_bits(dut_->ldm_job_egr_rsp, kLdmRspTag, 4, r.tag);
      put_bits(dut_->ldm_job_egr_rsp, kLdmRspValid, 1, 1);
      reads_.pop_front();
    }

    // Every older access of the program has been performed
    dut_->core_pkt_order = 0;

    // Queue instruction
    if (!cmds_.empty() && !rsp_wait_ && !in_core_reset_) {
      const Command& c = cmds_.front();
      for (int w = 0; w < 33; w++) {
        dut_->lsu_pkt_cmd[w] = 0;
      }
      for (int i = 0; i < kLanes; i++) {
        put_bits(dut_->lsu_pkt_cmd, kCmdWordA + 32 * i, 32, c.word_a[i]);
        put_bits(dut_->lsu_pkt_cmd, kCmdWordB + 32 * i, 32, c.word_b[i]);
      }
      put_bits(dut_->lsu_pkt_cmd, kCmdLaneEn, 16, c.lanes);
      put_bits(dut_->lsu_pkt_cmd, kCmdTag, 4, cmd_tag_);
      put_bits(dut_->lsu_pkt_cmd, kCmdSeq, 8, 0);
      put_bits(dut_->lsu_pkt_cmd, kCmdHigh, 1, c.high);
      put_bits(dut_->lsu_pkt_cmd, kCmdOp, 3, c.op);
      dut_->lsu_pkt_cmd_valid = 1;
    } else {
      dut_->lsu_pkt_cmd_valid = 0;
    }
  }

  // The table DMA's core side: requests with the lowest free ID, and write data in order
  void drive_table() {
    const bool live = !in_core_reset_;
    dut_->tdma_ar_valid = live && !tdma_reads_.empty() && dut_->tdma_rd_id_avail;
    if (!tdma_reads_.empty()) {
      dut_->tdma_ar_id = dut_->tdma_rd_id_free;
      dut_->tdma_ar_addr = tdma_reads_.front().addr;
      dut_->tdma_ar_len = tdma_reads_.front().beats - 1;
    }
    dut_->tdma_aw_valid = live && !tdma_writes_.empty() && dut_->tdma_wr_id_avail;
    if (!tdma_writes_.empty()) {
      dut_->tdma_aw_id = dut_->tdma_wr_id_free;
      dut_->tdma_aw_addr = tdma_writes_.front().addr;
      dut_->tdma_aw_len = tdma_writes_.front().beats - 1;
    }
    dut_->tdma_w_valid = live && tdma_w_left_ > 0;
    for (int w = 0; w < 16; w++) {
      dut_->tdma_w_data[w] = 0x7AB10000u + static_cast<uint32_t>(w);
    }
    dut_->tdma_w_strb = ~0ull;
  }

  // Core side handshakes of the table DMA, sampled before the edge
  void observe_table() {
    if (dut_->tdma_ar_valid && dut_->tdma_ar_ready) {
      tdma_reads_.pop_front();
    }
    if (dut_->tdma_aw_valid && dut_->tdma_aw_ready) {
      tdma_w_left_ += tdma_writes_.front().beats;
      tdma_writes_.pop_front();
    }
    if (dut_->tdma_w_valid && dut_->tdma_w_ready) {
      tdma_w_left_--;
    }
  }

  // From the first cycle of a core reset until every request taken before it is answered, the
  // port raises no request; only one valid in the cycle before and not taken may be valid
  void observe_reset_rule() {
    const bool arvalid = dut_->job_mem_arvalid;
    const bool awvalid = dut_->job_mem_awvalid;
    if (quiet_ && arvalid && !ar_held_prev_) {
      error("new read request ID %d at 0x%llx raised after the core reset started", dut_->job_mem_arid,
            static_cast<unsigned long long>(dut_->job_mem_araddr));
      new_requests_in_reset++;
    }
    if (quiet_ && awvalid && !aw_held_prev_) {
      error("new write request ID %d at 0x%llx raised after the core reset started", dut_->job_mem_awid,
            static_cast<unsigned long long>(dut_->job_mem_awaddr));
      new_requests_in_reset++;
    }
    if (reset_start_) {
      reset_start_ = false;
      quiet_ = true;
      ar_since_reset.clear();
      aw_since_reset.clear();
      strobed_beats_since_reset = 0;
      w_valid_at_reset = dut_->job_mem_wvalid;
    } else if (quiet_ && reads_out == 0 && aw_.empty() && w_.empty() && !r_valid_ && !b_valid_ && !arvalid &&
               !awvalid && std::all_of(b_.begin(), b_.end(), [](const auto& kv) { return kv.second.empty(); })) {
      quiet_ = false;
    }
    ar_held_prev_ = arvalid && !arready_;
    aw_held_prev_ = awvalid && !awready_;
  }

  void observe() {
    observe_reset_rule();
    observe_table();
    if (dut_->job_host_done) {
      done_events++;
    }
    if (dut_->job_host_err) {
      err_events++;
    }
    observe_read_address();
    observe_read_data();
    observe_write_address();
    observe_write_data();
    observe_write_response();
    observe_ring_write();
    observe_egress_read();
    observe_cmd();
    observe_completions();
  }

  // Request checks common to both address channels
  bool check_burst(const char* what, uint64_t addr, int beats, int id, int id_lo, int id_hi) {
    bool ok = true;
    if (id < id_lo || id > id_hi) {
      error("%s with ID %d, outside %d to %d", what, id, id_lo, id_hi);
      ok = false;
    }
    if (addr & 63) {
      error("%s at 0x%llx is not 64-byte aligned", what, static_cast<unsigned long long>(addr));
      ok = false;
    }
    if (beats < 1 || beats > 16) {
      error("%s of %d beats", what, beats);
      ok = false;
    }
    if ((addr >> 10) != ((addr + 64ull * beats - 1) >> 10)) {
      error("%s at 0x%llx of %d beats crosses a 1 KB boundary", what, static_cast<unsigned long long>(addr), beats);
      ok = false;
    }
    return ok;
  }

  void observe_read_address() {
    if (dut_->job_mem_arvalid && ar_was_valid_ && dut_->job_mem_araddr != ar_last_addr_) {
      error("read address changed while arvalid was held");
    }
    ar_was_valid_ = dut_->job_mem_arvalid && !arready_;
    ar_last_addr_ = dut_->job_mem_araddr;
    if (!(dut_->job_mem_arvalid && arready_)) {
      return;
    }
    if (in_core_reset_) {
      // A request held over the reset is still taken
    }
    ReadBurst burst;
    burst.id = dut_->job_mem_arid;
    burst.addr = dut_->job_mem_araddr;
    burst.beats = dut_->job_mem_arlen + 1;
    burst.due = cycle_ + static_cast<uint64_t>(range(slave.lat_min, slave.lat_max));
    check_burst("read burst", burst.addr, burst.beats, burst.id, table_traffic ? 0 : BMT_JOB_ID_DESCRIPTOR,
                BMT_JOB_ID_PACKET);
    if (burst.id < static_cast<int>(BMT_JOB_ID_RESULT) && (burst.id >= 32 || burst.addr < kTableBase)) {
      error("table read ID %d at 0x%llx outside the table IDs or region", burst.id,
            static_cast<unsigned long long>(burst.addr));
    }
    ar_since_reset.push_back({true, burst.id, burst.addr});
    ar_taken[burst.id]++;
    if (trace_) {
      std::printf("    %llu: AR id %d addr 0x%llx beats %d\n", static_cast<unsigned long long>(cycle_), burst.id,
                  static_cast<unsigned long long>(burst.addr), burst.beats);
    }
    ar_[burst.id].push_back(burst);
    reads_out++;
    max_reads_out = std::max(max_reads_out, reads_out);
    progress_++;
  }

  void observe_read_data() {
    if (!r_valid_) {
      return;
    }
    if (!dut_->job_mem_rready) {
      error("rready low with read data valid");
      return;
    }
    ReadBurst& burst = ar_[r_id_].front();
    if (trace_) {
      std::printf("    %llu: R id %d addr 0x%llx beat %d\n", static_cast<unsigned long long>(cycle_), r_id_,
                  static_cast<unsigned long long>(burst.addr), burst.done);
    }
    burst.done++;
    r_valid_ = false;
    progress_++;
    if (burst.done == burst.beats) {
      if (r_id_ < 32) {
        table_reads_done++;
      }
      ar_[r_id_].pop_front();
      reads_out--;
    }
  }

  void observe_write_address() {
    if (dut_->job_mem_awvalid && aw_was_valid_ && dut_->job_mem_awaddr != aw_last_addr_) {
      error("write address changed while awvalid was held");
    }
    aw_was_valid_ = dut_->job_mem_awvalid && !awready_;
    aw_last_addr_ = dut_->job_mem_awaddr;
    if (!(dut_->job_mem_awvalid && awready_)) {
      return;
    }
    WriteBurst burst;
    burst.id = dut_->job_mem_awid;
    burst.addr = dut_->job_mem_awaddr;
    burst.beats = dut_->job_mem_awlen + 1;
    check_burst("write burst", burst.addr, burst.beats, burst.id, table_traffic ? 32 : BMT_JOB_ID_RESULT,
                BMT_JOB_ID_COMPLETION);
    aw_since_reset.push_back({true, burst.id, burst.addr});
    aw_taken[burst.id]++;
    burst.resp = error_resp(write_errors, burst.addr, burst.addr + 64ull * burst.beats);
    if (trace_) {
      std::printf("    %llu: AW id %d addr 0x%llx beats %d\n", static_cast<unsigned long long>(cycle_), burst.id,
                  static_cast<unsigned long long>(burst.addr), burst.beats);
    }
    aw_.push_back(burst);
    progress_++;
    apply_writes();
  }

  void observe_write_data() {
    if (!(dut_->job_mem_wvalid && wready_)) {
      return;
    }
    WriteBeat beat;
    for (int j = 0; j < kBeat; j++) {
      beat.data[j] = static_cast<uint8_t>(dut_->job_mem_wdata[j / 4] >> (8 * (j % 4)));
    }
    beat.strb = dut_->job_mem_wstrb;
    beat.last = dut_->job_mem_wlast;
    if (beat.strb != 0) {
      strobed_beats_since_reset++;
    }
    w_.push_back(beat);
    progress_++;
    apply_writes();
  }

  // Beats go to the write bursts in the order of their addresses
  void apply_writes() {
    while (!aw_.empty() && !w_.empty()) {
      WriteBurst& burst = aw_.front();
      const WriteBeat& beat = w_.front();
      const uint64_t base = burst.addr + 64ull * burst.done;
      const bool last = burst.done + 1 == burst.beats;
      if (beat.last != last) {
        error("wlast %d on beat %d of a %d-beat burst at 0x%llx", beat.last, burst.done, burst.beats,
              static_cast<unsigned long long>(burst.addr));
      }
      if (beat.strb == 0) {
        zero_strobe_beats++;
      }
      for (int j = 0; j < kBeat; j++) {
        if ((beat.strb >> j) & 1) {
          check_write_byte(base + j, burst.id);
          host.write(base + j, beat.data[j]);
        }
      }
      w_.pop_front();
      burst.done++;
      if (last) {
        burst.due = cycle_ + static_cast<uint64_t>(range(slave.lat_min, slave.lat_max));
        b_[burst.id].push_back(burst);
        aw_.pop_front();
      }
    }
  }

  // A write lands in a result buffer within its size, or in a completion ring entry
  void check_write_byte(uint64_t addr, int id) {
    if (id < static_cast<int>(BMT_JOB_ID_RESULT)) {
      if (addr < kTableBase || addr >= kTableBase + (1ull << 32)) {
        error("table write at 0x%llx outside the table region", static_cast<unsigned long long>(addr));
      }
      return;
    }
    if (id == static_cast<int>(BMT_JOB_ID_COMPLETION)) {
      const uint64_t cq_bytes = 16ull << cq_log2;
      if (addr < kCqBase || addr >= kCqBase + cq_bytes) {
        error("completion write at 0x%llx outside the completion ring", static_cast<unsigned long long>(addr));
      }
      return;
    }
    if (addr < kResBase) {
      error("result write at 0x%llx below the result buffers", static_cast<unsigned long long>(addr));
      return;
    }
    const uint64_t serial = (addr - kResBase) / kBufStride;
    const uint64_t offset = (addr - kResBase) % kBufStride;
    uint32_t size = ~0u;
    for (const auto& j : jobs) {
      if (j.res_addr == kResBase + serial * kBufStride) {
        size = j.res_size;
      }
    }
    if (size != ~0u && offset >= size) {
      error("result write at byte %llu of a %u-byte buffer", static_cast<unsigned long long>(offset), size);
    }
  }

  void observe_write_response() {
    if (!b_valid_) {
      return;
    }
    if (!dut_->job_mem_bready) {
      error("bready low with a write response valid");
      return;
    }
    if (trace_) {
      std::printf("    %llu: B id %d addr 0x%llx\n", static_cast<unsigned long long>(cycle_), b_id_,
                  static_cast<unsigned long long>(b_[b_id_].front().addr));
    }
    if (b_id_ < static_cast<int>(BMT_JOB_ID_RESULT)) {
      table_writes_done++;
    }
    b_[b_id_].pop_front();
    b_valid_ = false;
    progress_++;
  }

  void observe_ring_write() {
    if (!dut_->job_ldm_ing_valid) {
      return;
    }
    progress_++;
    const uint32_t addr = dut_->job_ldm_ing_addr;
    const uint64_t strb = dut_->job_ldm_ing_strb;
    if (addr % 4 != 0 || addr < kRingBase || addr + kBeat > kRingEnd) {
      error("ring write at 0x%05x outside the ring or unaligned", addr);
      return;
    }
    for (int j = 0; j < kBeat; j++) {
      if ((strb >> j) & 1) {
        dmem_[addr + j] = static_cast<uint8_t>(dut_->job_ldm_ing_data[j / 4] >> (8 * (j % 4)));
      }
    }
  }

  void observe_egress_read() {
    if (!dut_->job_ldm_egr_valid || !egr_ready_) {
      return;
    }
    const auto& req = dut_->job_ldm_egr_req;
    const uint32_t addr = static_cast<uint32_t>(get_bits(req, kReqAddr, 18));
    const uint64_t strb = get_bits(req, kReqStrb, 64);
    if (get_bits(req, kReqWrite, 1)) {
      error("egress request is a write");
    }
    PendingRead r;
    r.due = cycle_ + static_cast<uint64_t>(dmem_latency);
    r.tag = static_cast<int>(get_bits(req, kReqTag, 4));
    for (int j = 0; j < kBeat; j++) {
      if ((strb >> j) & 1) {
        const uint32_t a = (addr + j) % kMemBytes;
        r.data[j] = dmem_[a];
        if (a >= kRingBase && frame_at_[a] < 0) {
          error("egress read of ring byte 0x%05x that no frame holds", a);
        }
      }
    }
    reads_.push_back(r);
    progress_++;
  }

  void observe_cmd() {
    if (rsp_wait_ && get_bits(dut_->pkt_lsu_rsp, kRspValid, 1)) {
      if (static_cast<int>(get_bits(dut_->pkt_lsu_rsp, kRspTag, 4)) != cmd_tag_) {
        error("queue instruction answered with the wrong tag");
      }
      uint32_t data[kLanes];
      for (int i = 0; i < kLanes; i++) {
        data[i] = static_cast<uint32_t>(get_bits(dut_->pkt_lsu_rsp, kRspData + 32 * i, 32));
      }
      rsp_wait_ = false;
      cmd_tag_ = (cmd_tag_ + 1) & 0xF;
      if (rsp_cmd_.done) {
        rsp_cmd_.done(data);
      }
    } else if (rsp_wait_ && rsp_cmd_.op != kTxPush && cycle_ > rsp_taken_cycle_ + 2) {
      error("queue instruction not answered two cycles after it was taken");
      rsp_wait_ = false;
    } else if (get_bits(dut_->pkt_lsu_rsp, kRspValid, 1) && !in_core_reset_) {
      error("queue instruction answered with none outstanding");
    }
    if (dut_->lsu_pkt_cmd_valid && dut_->pkt_lsu_cmd_ready) {
      rsp_cmd_ = cmds_.front();
      cmds_.pop_front();
      rsp_wait_ = true;
      rsp_taken_cycle_ = cycle_;
    }
  }

 public:
  // A frame whose rx word the program popped: check its place and note its job
  int take_frame(uint32_t rx_word) {
    const int serial = static_cast<int>(frames.size());
    const uint32_t start = rx_word & 0x3FFFF;
    const int fid = static_cast<int>((rx_word >> 18) & 0xFF);
    if (fid != (serial & 0xFF)) {
      error("frame %d popped with frame number %d", serial, fid);
    }
    // Jobs become frames in job ring order, skipping those that do not run
    int job = -1;
    for (size_t k = 0; k < jobs.size(); k++) {
      if (jobs[k].runs() && jobs[k].serial < 0) {
        job = static_cast<int>(k);
        break;
      }
    }
    if (job < 0) {
      error("frame %d popped with no job left to run", serial);
      return -1;
    }
    if (start != next_start_) {
      error("frame %d of job %d at 0x%05x, placement gives 0x%05x", serial, job, start, next_start_);
    }
    Frame f;
    f.job = job;
    f.start = start;
    f.len = jobs[job].pkt_len;
    frames.push_back(f);
    frame_jobs.push_back(job);
    jobs[job].serial = serial;
    jobs[job].start = start;
    jobs[job].popped = true;
    for (uint32_t p = 0; p < f.len && start + p < kMemBytes; p++) {
      frame_at_[start + p] = serial;
    }
    next_start_ = place_after(start + f.len, (serial + 1) & 0xFF);
    return job;
  }

  // Completions up to CQ_TAIL, checked against the jobs they name
  void observe_completions() {
    if (in_core_reset_ || cycle_ <= up_cycle_ + 2) {
      return;
    }
    dut_->host_job_reg_rd_index = reg_index(BMT_REG_CQ_TAIL);
    dut_->eval();
    const int tail = static_cast<int>(dut_->job_host_reg_rd_data & 0xFFFF);
    while (cq_seen_tail != tail) {
      check_completion(cq_seen_tail);
      cq_seen_tail = (cq_seen_tail + 1) & 0xFFFF;
      progress_++;
    }
    if (host_consumes && completions_consumed_ != cq_seen_tail) {
      completions_consumed_ = cq_seen_tail;
      pending_head_ = true;
    }
  }

  void check_completion(int index) {
    const uint64_t entry = kCqBase + 16ull * (static_cast<uint32_t>(index) & ((1u << cq_log2) - 1));
    const uint64_t meta = host.read64(entry);
    const uint64_t word = host.read64(entry + 8);
    const int job_index = static_cast<int>(word & 0xFFFF);
    const uint32_t bytes = static_cast<uint32_t>((word >> 16) & 0xFFFF);
    const uint32_t status = static_cast<uint32_t>((word >> 32) & 0xFF);
    const bool phase = (word >> 63) & 1;
    const bool phase_expect = !((static_cast<uint32_t>(index) >> cq_log2) & 1);
    completions++;
    if (error_resp(write_errors, entry, entry + 16) != kOkay) {
      return;
    }
    if (phase != phase_expect) {
      error("completion %d has phase %d", index, phase);
    }
    if (job_index >= static_cast<int>(jobs.size())) {
      error("completion %d names job %d, only %zu submitted", index, job_index, jobs.size());
      return;
    }
    Job& j = jobs[job_index];
    if (j.completed) {
      error("completion %d names job %d a second time", index, job_index);
      return;
    }
    j.completed = true;
    j.done_cycle = cycle_;
    last_done_cycle = cycle_;

    uint32_t status_expect = 0;
    uint64_t meta_expect = 0;
    uint32_t bytes_expect = 0;
    if (j.desc_error) {
      status_expect = BMT_JOB_CPL_DESC_ERROR;
    } else if (j.malformed) {
      status_expect = BMT_JOB_CPL_MALFORMED;
    } else if (j.no_result) {
      status_expect = BMT_JOB_CPL_NO_RESULT | (j.read_error ? BMT_JOB_CPL_READ_ERROR : 0);
      for (uint32_t p = 0; p < std::min<uint32_t>(j.res_size, 128); p++) {
        if (host.read(j.res_addr + p) != host_init(j.res_addr + p)) {
          error("job %d ended without a result, but result byte %u was written", job_index, p);
          break;
        }
      }
    } else {
      if (!j.sent) {
        error("completion %d for job %d before its result or a release was queued", index, job_index);
        return;
      }
      meta_expect = j.egress_meta;
      bytes_expect = std::min<uint32_t>(static_cast<uint32_t>(j.result.size()), j.res_size);
      status_expect = (j.read_error ? BMT_JOB_CPL_READ_ERROR | BMT_JOB_CPL_FLAGGED : 0) |
                      (j.write_error ? BMT_JOB_CPL_WRITE_ERROR : 0) |
                      (j.result.size() > j.res_size ? BMT_JOB_CPL_OVERFLOW : 0);
      // Result bytes, except those of bursts that got an error response
      for (uint32_t p = 0; p < bytes_expect; p++) {
        const uint64_t a = j.res_addr + p;
        if (error_resp(write_errors, a & ~63ull, (a & ~63ull) + 64) != kOkay) {
          continue;
        }
        if (host.read(a) != j.result[p]) {
          error("job %d result byte %u is 0x%02x, expected 0x%02x", job_index, p, host.read(a), j.result[p]);
          break;
        }
      }
      for (uint32_t p = bytes_expect; p < std::min<uint32_t>(j.res_size, bytes_expect + 128); p++) {
        if (host.read(j.res_addr + p) != host_init(j.res_addr + p)) {
          error("job %d result byte %u beyond the %u bytes sent was written", job_index, p, bytes_expect);
          break;
        }
      }
    }
    if (meta != meta_expect || bytes != bytes_expect || status != status_expect) {
      error("completion %d of job %d: metadata 0x%016llx, %u bytes, status 0x%02x; expected 0x%016llx, %u, 0x%02x",
            index, job_index, static_cast<unsigned long long>(meta), bytes, status,
            static_cast<unsigned long long>(meta_expect), bytes_expect, status_expect);
    }
  }

  // The host moves CQ_HEAD between other register accesses
  void host_tick() {
    if (pending_head_) {
      pending_head_ = false;
      reg_write(BMT_REG_CQ_HEAD, static_cast<uint64_t>(completions_consumed_));
    }
  }

  // Outcome of a result frame in descriptor order: the job takes it, or it is a stray
  bool queue_result(Job& j, bool tag_matches) {
    if (!tag_matches || j.sent || j.released) {
      strays++;
      return false;
    }
    j.sent = true;
    return true;
  }

  // A release through frame serial ends every older job still without a result
  void queue_release(int serial) {
    for (const auto& f : frames) {
      Job& j = jobs[f.job];
      if (j.serial <= serial && !j.released) {
        j.released = true;
        j.no_result = !j.sent;
      }
    }
  }

  int ring_write_pointer() const { return static_cast<int>((dut_->job_core_ring >> kRingWr) & 0x3FFFF); }
  bool ring_active() const { return (dut_->job_core_ring >> kRingActive) & 1; }
  void restart_completion_count(int tail) {
    cq_seen_tail = tail;
    completions_consumed_ = tail;
  }

 private:
  int completions_consumed_ = 0;
  bool pending_head_ = false;
};

// A result form that a test chooses for a job
struct Recipe {
  int end_kind = kEndFrame;
  uint32_t offset = 0;
  uint32_t length = 0;  // ring segment length for end kind 0
  bool fcs = false;
  bool segment = false;  // add the staged segment
  bool segment_first = false;
  uint32_t segment_addr = 0;
  uint32_t segment_len = 0;
};

// The core's side: takes frames, checks them, and sends one result per job
class Program {
 public:
  Program(Bench& b, uint32_t seed) : b_(b), rng_(seed) {}

  bool random_lanes = false;
  bool rewrite = true;        // change bytes in place before the push
  bool vary_results = true;   // end kinds, offsets, FCS and staged metadata
  bool reverse_batches = false;
  int max_batch = 16;
  bool hold_results = false;  // keep checked frames without sending their results
  bool release_batches = true;  // release through the newest frame of each batch
  int drop_percent = 0;         // jobs left without a result
  int second_percent = 0;       // jobs that get a second result
  int late_percent = 0;         // results queued after the release of their frame
  int wrong_gen_percent = 0;    // results whose tag names another generation
  std::function<bool(const Job&)> drop_job;  // jobs left without a result, chosen by the test
  std::function<void(Job&)> on_frame;
  std::function<Recipe(const Job&)> recipe;  // result forms chosen by the test, in place of vary_results

  void tick() {
    if (!b_.commands_idle()) {
      return;
    }
    if (!waiting_.empty()) {
      poll_status();
      return;
    }
    if (!ready_.empty() && !hold_results) {
      send_batch();
      return;
    }
    pop();
  }

  bool idle() const { return waiting_.empty() && ready_.empty() && b_.commands_idle(); }
  size_t held() const { return ready_.size(); }
  void reset() {
    waiting_.clear();
    ready_.clear();
  }

 private:
  Bench& b_;
  std::mt19937 rng_;
  std::vector<int> waiting_;  // jobs popped whose last byte has not arrived
  std::vector<int> ready_;    // jobs ready for their result

  void pop() {
    Command c;
    c.op = kRxPop;
    c.lanes = random_lanes ? static_cast<uint16_t>(rng_() | 1) : 0xFFFF;
    if (max_batch < kLanes) {
      c.lanes &= static_cast<uint16_t>((1u << max_batch) - 1);
    }
    const uint16_t lanes = c.lanes;
    c.done = [this, lanes](const uint32_t* data) {
      for (int i = 0; i < kLanes; i++) {
        if (!((lanes >> i) & 1)) {
          if (data[i] != 0) {
            b_.error("rxpop lane %d is off but answered 0x%08x", i, data[i]);
          }
          continue;
        }
        if (!(data[i] >> 31)) {
          continue;
        }
        const int job = b_.take_frame(data[i]);
        if (job >= 0) {
          waiting_.push_back(job);
        }
      }
    };
    b_.command(c);
  }

  // Status and metadata of the frames taken, once their last byte has arrived
  void poll_status() {
    Command c;
    c.op = kRxStat;
    std::vector<int> batch(waiting_.begin(), waiting_.begin() + std::min<size_t>(kLanes, waiting_.size()));
    for (size_t i = 0; i < batch.size(); i++) {
      c.lanes |= 1u << i;
      c.word_a[i] = rx_word(b_.jobs[batch[i]]);
    }
    c.done = [this, batch](const uint32_t* data) {
      std::vector<int> done;
      for (size_t i = 0; i < batch.size(); i++) {
        Job& j = b_.jobs[batch[i]];
        const uint32_t st = data[i];
        if (!(st >> 31)) {
          continue;
        }
        const uint32_t len = st & 0x3FFF;
        const bool fcs_bad = (st >> 14) & 1;
        const bool upstream = (st >> 15) & 1;
        const bool truncated = (st >> 16) & 1;
        const int fid = static_cast<int>((st >> 18) & 0xFF);
        if (len != j.pkt_len || fcs_bad || truncated || upstream != j.read_error || fid != (j.serial & 0xFF)) {
          b_.error("job %d frame status 0x%08x: length %u (expected %u), upstream %d (expected %d)", j.index, st, len,
                   j.pkt_len, upstream, j.read_error);
        }
        done.push_back(batch[i]);
      }
      for (int job : done) {
        waiting_.erase(std::find(waiting_.begin(), waiting_.end(), job));
      }
      if (!done.empty()) {
        fetch_meta(done);
      }
    };
    b_.command(c);
  }

  void fetch_meta(const std::vector<int>& batch) {
    for (int high = 0; high < 2; high++) {
      Command c;
      c.op = kRxMeta;
      c.high = high;
      for (size_t i = 0; i < batch.size(); i++) {
        c.lanes |= 1u << i;
        c.word_a[i] = rx_word(b_.jobs[batch[i]]);
      }
      c.done = [this, batch, high](const uint32_t* data) {
        for (size_t i = 0; i < batch.size(); i++) {
          Job& j = b_.jobs[batch[i]];
          if (high == 0) {
            j.egress_meta = data[i];
            continue;
          }
          const uint64_t meta = j.egress_meta | static_cast<uint64_t>(data[i]) << 32;
          j.egress_meta = meta;
          check_frame(j, meta);
          ready_.push_back(batch[i]);
        }
      };
      b_.command(c);
    }
  }

  uint32_t rx_word(const Job& j) const {
    return (j.start & 0x3FFFF) | (static_cast<uint32_t>(j.serial & 0xFF) << 18) | (1u << 31);
  }

  // The frame carries the job's metadata and slot, and its bytes are the packet's
  void check_frame(Job& j, uint64_t meta) {
    const int tag = static_cast<int>((meta & BMT_JOB_TAG_MASK) >> BMT_JOB_SLOT_SHIFT);
    const int slot = static_cast<int>((meta & BMT_JOB_SLOT_MASK) >> BMT_JOB_SLOT_SHIFT);
    const int gen = static_cast<int>((meta & BMT_JOB_GEN_MASK) >> BMT_JOB_GEN_SHIFT);
    // The generation counts the jobs that have taken the slot since the reset, this one included
    const int gen_expect = ++b_.slot_jobs[slot] & 3;
    if ((meta & BMT_JOB_META_MASK) != j.meta || (meta & 0xFF) != 0 || gen != gen_expect) {
      b_.error("job %d frame metadata 0x%016llx, descriptor gives 0x%016llx and generation %d", j.index,
               static_cast<unsigned long long>(meta), static_cast<unsigned long long>(j.meta), gen_expect);
    }
    for (const auto& other : b_.jobs) {
      if (&other != &j && other.popped && !other.sent && !other.released && other.slot == slot) {
        b_.error("job %d has slot %d, which job %d still holds", j.index, slot, other.index);
      }
    }
    j.slot = slot;
    j.tag = tag;
    for (uint32_t p = 0; p < j.pkt_len; p++) {
      if (b_.dmem()[j.start + p] != j.packet[p]) {
        b_.error("job %d frame byte %u is 0x%02x, packet byte is 0x%02x", j.index, p, b_.dmem()[j.start + p],
                 j.packet[p]);
        break;
      }
    }
    if (on_frame) {
      on_frame(j);
    }
  }

  // One result per job, a batch at a time, releasing through the newest frame. The outcome
  // of every descriptor is entered in the order the descriptors are queued.
  void send_batch() {
    std::vector<int> batch(ready_.begin(), ready_.begin() + std::min<size_t>(kLanes, ready_.size()));
    ready_.erase(ready_.begin(), ready_.begin() + static_cast<long>(batch.size()));
    if (reverse_batches) {
      std::reverse(batch.begin(), batch.end());
    }
    int newest = 0;
    for (size_t i = 0; i < batch.size(); i++) {
      if (b_.jobs[batch[i]].serial > b_.jobs[batch[newest]].serial) {
        newest = static_cast<int>(i);
      }
    }
    std::vector<bool> drop(batch.size(), false);
    for (size_t i = 0; i < batch.size(); i++) {
      const Job& j = b_.jobs[batch[i]];
      drop[i] = (drop_job && drop_job(j)) || (drop_percent > 0 && static_cast<int>(rng_() % 100) < drop_percent);
    }
    const bool extras = drop_percent || second_percent || late_percent || wrong_gen_percent || drop_job;
    // The newest frame's result releases the batch, or a descriptor of its own does
    const bool own_release = release_batches && (reverse_batches || drop[newest] || (extras && rng_() % 2));

    // Results under another generation, which no job takes
    for (size_t i = 0; i < batch.size(); i++) {
      if (wrong_gen_percent > 0 && static_cast<int>(rng_() % 100) < wrong_gen_percent) {
        extra_result(b_.jobs[batch[i]], true);
      }
    }

    Command segment;
    segment.op = kTxSeg;
    Command meta;
    meta.op = kTxMeta;
    Command push;
    push.op = kTxPush;
    for (size_t i = 0; i < batch.size(); i++) {
      if (drop[i]) {
        continue;
      }
      Job& j = b_.jobs[batch[i]];
      uint32_t offset = 0;
      int end_kind = kEndFrame;
      uint32_t length = 0;
      bool fcs = false;
      bool staged = false;
      const Recipe form = recipe ? recipe(j) : Recipe();
      if (recipe) {
        offset = form.offset;
        end_kind = form.end_kind;
        length = form.length;
        fcs = form.fcs;
      } else if (vary_results) {
        const int pick = static_cast<int>(rng_() % 4);
        if (pick == 1 && j.pkt_len > 8) {
          end_kind = kEndLessFcs;
        } else if (pick == 2) {
          offset = static_cast<uint32_t>(rng_() % std::min<uint32_t>(j.pkt_len, 20));
          end_kind = kEndLength;
          length = 1 + static_cast<uint32_t>(rng_() % (j.pkt_len - offset));
        } else if (pick == 3 && j.pkt_len > 14) {
          offset = static_cast<uint32_t>(rng_() % 14);
        }
        fcs = rng_() % 2;
        staged = rng_() % 3 == 0;
      }
      if (rewrite) {
        // Rewrite a few header bytes in place, as the program would
        for (uint32_t p = 0; p < std::min<uint32_t>(4, j.pkt_len); p++) {
          b_.program_write(j.start + p, static_cast<uint8_t>(rng_()));
        }
      }
      uint32_t end = j.pkt_len;
      if (end_kind == kEndLessFcs) {
        end = j.pkt_len - 4;
      } else if (end_kind == kEndLength) {
        end = offset + length;
      }
      std::vector<uint8_t> result(b_.dmem().begin() + j.start + offset, b_.dmem().begin() + j.start + end);
      if (form.segment) {
        // Join the staged bytes ahead of the ring bytes or behind them
        const auto first = b_.dmem().begin() + form.segment_addr;
        const std::vector<uint8_t> bytes(first, first + form.segment_len);
        result.insert(form.segment_first ? result.begin() : result.end(), bytes.begin(), bytes.end());
        segment.lanes |= 1u << i;
        segment.word_a[i] = (form.segment_addr & 0x3FFFF) | (form.segment_len << 18);
      }
      if (fcs) {
        uint32_t value = crc32_of(result.data(), result.size());
        if (j.read_error) {
          value = ~value;
        }
        for (int k = 0; k < 4; k++) {
          result.push_back(static_cast<uint8_t>(value >> (8 * k)));
        }
      }
      uint64_t egress_meta = j.egress_meta;
      if (staged) {
        const uint64_t value = ((static_cast<uint64_t>(rng_()) << 32 | rng_()) & BMT_JOB_META_MASK) |
                               static_cast<uint64_t>(j.tag) << BMT_JOB_SLOT_SHIFT;
        meta.lanes |= 1u << i;
        meta.word_a[i] = static_cast<uint32_t>(value);
        meta.word_b[i] = static_cast<uint32_t>(value >> 32);
        egress_meta = value;
      }
      push.lanes |= 1u << i;
      // In order, the newest frame's descriptor is the last and releases the batch
      const bool release = release_batches && !own_release && static_cast<int>(i) == newest;
      push.word_a[i] = ((j.start + offset) & 0x3FFFF) | (static_cast<uint32_t>(j.serial & 0xFF) << 18) |
                       (static_cast<uint32_t>(end_kind) << 26) | (fcs ? 1u << 28 : 0) | (release ? 1u << 29 : 0) |
                       (staged ? 1u << 30 : 0) | (form.segment ? 1u << 31 : 0);
      push.word_b[i] = (length & 0x3FFF) | (form.segment_first ? 1u << 14 : 0);
      if (b_.queue_result(j, true)) {
        j.result = result;
        j.egress_meta = egress_meta;
      }
      if (release) {
        b_.queue_release(j.serial);
      }
    }
    if (segment.lanes) {
      b_.command(segment);
    }
    if (meta.lanes) {
      b_.command(meta);
    }
    if (push.lanes) {
      b_.command(push);
    }

    // Second results of some jobs
    for (size_t i = 0; i < batch.size(); i++) {
      if (!drop[i] && second_percent > 0 && static_cast<int>(rng_() % 100) < second_percent) {
        extra_result(b_.jobs[batch[i]], false);
      }
    }

    // A descriptor that sends nothing releases through the newest frame
    if (own_release) {
      const Job& j = b_.jobs[batch[newest]];
      Command release;
      release.op = kTxPush;
      release.lanes = 1;
      release.word_a[0] = (j.start & 0x3FFFF) | (static_cast<uint32_t>(j.serial & 0xFF) << 18) |
                          (static_cast<uint32_t>(kEndNone) << 26) | (1u << 29);
      b_.command(release);
      b_.queue_release(j.serial);
    }

    // Results queued after the release of their frames
    for (size_t i = 0; i < batch.size(); i++) {
      if (release_batches && late_percent > 0 && static_cast<int>(rng_() % 100) < late_percent) {
        extra_result(b_.jobs[batch[i]], false);
      }
    }
  }

 public:
  // A result from scratch memory with staged metadata, which reads no ring byte
  void extra_result(Job& j, bool other_gen) {
    const uint32_t length = 1 + static_cast<uint32_t>(rng_() % 200);
    const uint32_t addr = 0x1000 + static_cast<uint32_t>(rng_() % 0x4000);
    const int tag = other_gen ? j.tag ^ (1 + static_cast<int>(rng_() % 3)) << 6 : j.tag;
    const uint64_t value = ((static_cast<uint64_t>(rng_()) << 32 | rng_()) & BMT_JOB_META_MASK) |
                           static_cast<uint64_t>(tag) << BMT_JOB_SLOT_SHIFT;
    Command seg;
    seg.op = kTxSeg;
    seg.lanes = 1;
    seg.word_a[0] = addr | (length << 18);
    Command meta;
    meta.op = kTxMeta;
    meta.lanes = 1;
    meta.word_a[0] = static_cast<uint32_t>(value);
    meta.word_b[0] = static_cast<uint32_t>(value >> 32);
    Command push;
    push.op = kTxPush;
    push.lanes = 1;
    push.word_a[0] = (static_cast<uint32_t>(kEndNone) << 26) | (1u << 30) | (1u << 31);
    b_.command(seg);
    b_.command(meta);
    b_.command(push);
    if (b_.queue_result(j, !other_gen)) {
      j.result.assign(b_.dmem().begin() + addr, b_.dmem().begin() + addr + length);
      j.egress_meta = value;
    }
  }

  // A descriptor that sends nothing and releases through the frame of job j
  void release_through(const Job& j) {
    Command release;
    release.op = kTxPush;
    release.lanes = 1;
    release.word_a[0] = (j.start & 0x3FFFF) | (static_cast<uint32_t>(j.serial & 0xFF) << 18) |
                        (static_cast<uint32_t>(kEndNone) << 26) | (1u << 29);
    b_.command(release);
    b_.queue_release(j.serial);
  }
};

// One test: a bench, a program and the checks at its end
struct Test {
  const char* name;
  std::function<void(Bench&, Program&)> body;
};

bool run_jobs(Bench& b, uint64_t limit, const char* what) {
  return b.run_until([&] { return b.all_complete(); }, limit, what);
}

// The ring and status registers once every job has completed
void expect_quiet(Bench& b, uint32_t sticky) {
  b.idle(50);
  const uint64_t cons = b.reg_read(BMT_REG_JQ_CONS) & 0xFFFF;
  if (cons != (b.submitted() & 0xFFFF)) {
    b.error("JQ_CONS reads %llu with %zu jobs submitted", static_cast<unsigned long long>(cons), b.submitted());
  }
  const uint64_t status = b.reg_read(BMT_REG_JOB_STATUS);
  if ((status & BMT_JOB_STATUS_STICKY) != sticky) {
    b.error("JOB_STATUS sticky bits 0x%02llx, expected 0x%02x", static_cast<unsigned long long>(status & 0x7F), sticky);
  }
  if (status & BMT_JOB_STATUS_BUSY) {
    b.error("JOB_STATUS.BUSY set with every job complete");
  }
  if ((sticky != 0) != (b.err_events != 0)) {
    b.error("error cause raised %llu times, sticky bits 0x%02x", static_cast<unsigned long long>(b.err_events), sticky);
  }
  if ((b.completions != 0) != (b.done_events != 0)) {
    b.error("job completion cause raised %llu times for %d completions",
            static_cast<unsigned long long>(b.done_events), b.completions);
  }
}

uint32_t random_len(std::mt19937& rng, uint32_t lo, uint32_t hi) { return lo + rng() % (hi - lo + 1); }

// Groups of jobs submitted while earlier ones are in flight, never more than the ring holds
void submit_groups(Bench& b, int jobs, uint32_t max_len) {
  int left = jobs;
  const int entries = 1 << b.jq_log2;
  while (left > 0) {
    int room = 0;
    b.run_until(
        [&] {
          room = entries - static_cast<int>((b.submitted() - b.reg_read(BMT_REG_JQ_CONS)) & 0xFFFF);
          return room > 0;
        },
        400000, "room in the job ring");
    const int n = std::min({left, 1 + static_cast<int>(b.rng()() % 24), room});
    for (int k = 0; k < n; k++) {
      const uint32_t len = (b.rng()() % 4 == 0) ? random_len(b.rng(), 1, max_len) : random_len(b.rng(), 1, 600);
      b.add_job(len, static_cast<uint32_t>(len + 4 + b.rng()() % 64));
    }
    b.submit(static_cast<size_t>(n));
    left -= n;
    b.idle(static_cast<int>(b.rng()() % 200));
  }
}

using TestBody = std::function<void(Bench&, Program&)>;

void test_basic(Bench& b, Program& p) {
  p.vary_results = false;
  b.setup_rings(3, 3);
  for (int k = 0; k < 6; k++) {
    b.add_job(random_len(b.rng(), 60, 300), 512);
  }
  b.submit(6);
  run_jobs(b, 100000, "six jobs");
  expect_quiet(b, 0);
}

// Results whose second segment is empty, behind results of 60 and 100 bytes:
// packets of 64 and 128 bytes sent whole ahead of an empty staged segment, or
// staged segments of 64 and 128 bytes ahead of a ring segment of end kind 0
// and length 0, without and with an FCS. A plain result follows in the same
// batch, and two more jobs must complete after them.
void empty_results(Bench& b, Program& p, bool staged_first) {
  const uint32_t lengths[] = {60, 100, 64, 128, 64, 128, 300};
  const bool fcs[] = {false, true, false, true, true, false, true};
  const int count = static_cast<int>(sizeof lengths / sizeof lengths[0]);
  p.vary_results = false;
  p.rewrite = false;
  p.recipe = [&](const Job& j) {
    Recipe r;
    const int k = j.index;
    r.fcs = k < count ? fcs[k] : false;
    if (k >= count - 1) {
      return r;
    }
    r.segment = true;
    r.segment_first = staged_first;
    if (staged_first) {
      r.end_kind = kEndLength;
      r.segment_addr = 0x101 + 0x100 * static_cast<uint32_t>(k);
      r.segment_len = lengths[k];
    } else {
      r.segment_addr = 0x6000;
    }
    return r;
  };
  b.setup_rings(4, 4);
  for (int k = 0; k < count; k++) {
    b.add_job(lengths[k], 512);
  }
  b.submit(static_cast<size_t>(count));
  if (!run_jobs(b, 60000, "the jobs with empty second segments")) {
    int done = 0;
    while (done < count && b.jobs[static_cast<size_t>(done)].completed) {
      done++;
    }
    std::printf("  jobs completed in ring order: %d of %d (control results: %d of 2)\n", done, count,
                std::min(done, 2));
    return;
  }
  b.add_job(200, 512);
  b.add_job(64, 512);
  b.submit(2);
  run_jobs(b, 40000, "two jobs after them");
  expect_quiet(b, 0);
}

void test_empty_second(Bench& b, Program& p) { empty_results(b, p, false); }
void test_empty_first(Bench& b, Program& p) { empty_results(b, p, true); }

void test_random(Bench& b, Program&) {
  b.setup_rings(5, 6);
  submit_groups(b, 160, 9216);
  run_jobs(b, 2000000, "random jobs");
  expect_quiet(b, 0);
}

// Random latency 4 to 200 cycles, reordering across IDs, backpressure everywhere
void test_stress(Bench& b, Program& p) {
  b.slave = {55, 55, 55, 65, 65, 4, 200, true};
  b.egr_ready_p = 0.6;
  p.random_lanes = true;
  p.reverse_batches = true;
  b.setup_rings(4, 5);
  submit_groups(b, 160, 9216);
  run_jobs(b, 4000000, "random jobs under stress");
  expect_quiet(b, 0);
  std::printf("  at most %d read bursts outstanding\n", b.max_reads_out);
}

// Job rate with a fixed memory latency and the program answering at once
void rate(Bench& b, Program& p, uint32_t len, int count, int latency) {
  p.vary_results = false;
  p.rewrite = false;
  b.slave.lat_min = b.slave.lat_max = latency;
  b.setup_rings(8, 8);
  for (int k = 0; k < count; k++) {
    b.add_job(len, len);
  }
  b.submit(static_cast<size_t>(count));
  const uint64_t start = b.cycle();
  run_jobs(b, 4000000, "rate jobs");
  // Steady state: from the completion of the first quarter to the last
  std::vector<uint64_t> done;
  for (const auto& j : b.jobs) {
    done.push_back(j.done_cycle);
  }
  std::sort(done.begin(), done.end());
  const int from = count / 4;
  const double cycles = static_cast<double>(done.back() - done[from]) / (count - 1 - from);
  const double gbps = len * 8.0 * 0.4 / cycles;
  std::printf("  job rate, %u-byte jobs, %d-cycle memory latency: %.2f cycles per job (%.1f Gb/s of packet "
              "bytes at 400 MHz), first completion %llu cycles after the doorbell, %d read bursts outstanding "
              "at most\n",
              len, latency, cycles, gbps, static_cast<unsigned long long>(done.front() - start), b.max_reads_out);
  expect_quiet(b, 0);
}

void test_rate_128(Bench& b, Program& p) { rate(b, p, 128, 256, 100); }
void test_rate_1500(Bench& b, Program& p) { rate(b, p, 1500, 128, 100); }

// Packet length 0 and above 9,216 and unaligned addresses, between good jobs
void test_malformed(Bench& b, Program&) {
  b.setup_rings(4, 4);
  for (int k = 0; k < 12; k++) {
    Job& j = b.add_job(random_len(b.rng(), 40, 400), 512);
    switch (k % 6) {
      case 1: j.pkt_len = 0; break;
      case 3: j.pkt_len = 9217; break;
      case 4: j.pkt_addr += 8; break;
      case 5: j.res_addr += 32; break;
      default: break;
    }
  }
  b.submit(12);
  run_jobs(b, 200000, "malformed jobs");
  expect_quiet(b, BMT_JOB_STATUS_MALFORMED);
}

// Error responses on the beats of some descriptors, then good jobs in the same ring entries
void test_desc_error(Bench& b, Program&) {
  b.setup_rings(4, 5);
  auto fail_entry = [&](Job& j, int resp) {
    j.desc_error = true;
    const uint64_t entry = kJqBase + 64ull * (j.index & 15);
    b.read_errors.push_back({entry, entry + 64, resp});
  };
  for (int k = 0; k < 12; k++) {
    Job& j = b.add_job(random_len(b.rng(), 40, 400), 512);
    if (k == 2 || k == 8) {
      fail_entry(j, kSlvErr);
    } else if (k == 7) {
      fail_entry(j, kDecErr);
    }
  }
  b.submit(12);
  run_jobs(b, 200000, "jobs with descriptor errors");
  b.read_errors.clear();
  for (int k = 12; k < 20; k++) {
    Job& j = b.add_job(random_len(b.rng(), 40, 400), 512);
    if (k == 14) {
      fail_entry(j, kSlvErr);
    }
  }
  b.submit(8);
  if (std::getenv("JOB_TRACE")) {
    b.idle(50);
    for (uint32_t reg = BMT_REG_JQ_BASE; reg <= BMT_REG_JOB_STATUS; reg += 8) {
      std::printf("    register 0x%02x reads 0x%llx\n", reg, static_cast<unsigned long long>(b.reg_read(reg)));
    }
  }
  run_jobs(b, 200000, "jobs after descriptor errors");
  expect_quiet(b, BMT_JOB_STATUS_DESC_ERROR);
}

// An error response on one beat of some packets
void test_read_error(Bench& b, Program&) {
  b.setup_rings(4, 4);
  for (int k = 0; k < 10; k++) {
    Job& j = b.add_job(random_len(b.rng(), 64, 3000), 4096);
    if (k % 3 == 1) {
      j.read_error = true;
      const uint64_t beat = j.pkt_addr + 64ull * (b.rng()() % ((j.pkt_len + 63) / 64));
      b.read_errors.push_back({beat, beat + 64, k == 4 ? kDecErr : kSlvErr});
    }
  }
  b.submit(10);
  run_jobs(b, 300000, "jobs with packet read errors");
  expect_quiet(b, BMT_JOB_STATUS_READ_ERROR);
}

// An error response on a result write, and results longer than their buffers
void test_write_error(Bench& b, Program& p) {
  p.vary_results = false;
  b.setup_rings(4, 4);
  for (int k = 0; k < 10; k++) {
    const uint32_t len = random_len(b.rng(), 200, 2000);
    Job& j = b.add_job(len, k % 4 == 3 ? len / 2 : len);
    if (k % 3 == 0) {
      j.write_error = true;
      const uint64_t beat = j.res_addr + 64ull * (b.rng()() % (std::min(j.res_size, len) / 64));
      b.write_errors.push_back({beat, beat + 64, kSlvErr});
    }
  }
  b.submit(10);
  run_jobs(b, 300000, "jobs with result write errors");
  expect_quiet(b, BMT_JOB_STATUS_WRITE_ERROR);
}

// Four completion entries and a host that does not read them
void test_cq_full(Bench& b, Program& p) {
  p.vary_results = false;
  b.host_consumes = false;
  b.setup_rings(4, 2);
  for (int k = 0; k < 7; k++) {
    b.add_job(random_len(b.rng(), 60, 300), 512);
  }
  b.submit(7);
  b.run_until([&] { return b.completions == 4; }, 100000, "four completions");
  b.run_until([&] { return !(b.reg_read(BMT_REG_JOB_STATUS) & BMT_JOB_STATUS_BUSY); }, 100000, "job DMA idle");
  b.idle(100);
  if (b.completions != 4) {
    b.error("%d completions posted to a ring of four", b.completions);
  }
  const uint64_t tail = b.reg_read(BMT_REG_CQ_TAIL) & 0xFFFF;
  if (tail != 4) {
    b.error("CQ_TAIL reads %llu with the ring full", static_cast<unsigned long long>(tail));
  }
  int dropped = 0;
  for (auto& j : b.jobs) {
    if (!j.completed) {
      j.dropped = true;
      dropped++;
    }
  }
  if (dropped != 3) {
    b.error("%d jobs without a completion, 3 expected", dropped);
  }
  if (!(b.reg_read(BMT_REG_JOB_STATUS) & BMT_JOB_STATUS_CQ_FULL)) {
    b.error("JOB_STATUS.CQ_FULL clear after dropped completions");
  }
  // Room again: the next jobs complete, with the phase of the second pass
  b.host_consumes = true;
  b.reg_write(BMT_REG_CQ_HEAD, 4);
  b.restart_completion_count(4);
  for (int k = 0; k < 3; k++) {
    b.add_job(random_len(b.rng(), 60, 300), 512);
  }
  b.submit(3);
  run_jobs(b, 100000, "jobs after the ring had room");
  expect_quiet(b, BMT_JOB_STATUS_CQ_FULL);
}

// An error response on a completion write still advances CQ_TAIL
void test_cq_write_error(Bench& b, Program& p) {
  p.vary_results = false;
  b.setup_rings(3, 3);
  b.write_errors.push_back({kCqBase + 16 * 2, kCqBase + 16 * 3, kSlvErr});
  for (int k = 0; k < 6; k++) {
    b.add_job(random_len(b.rng(), 60, 300), 512);
  }
  b.submit(6);
  b.run_until([&] { return b.completions == 6; }, 100000, "six completions");
  // The entry that failed is not readable, so its job is taken as done
  for (auto& j : b.jobs) {
    if (!j.completed) {
      j.dropped = true;
    }
  }
  expect_quiet(b, BMT_JOB_STATUS_CQ_WR_ERROR);
}

// Producer index written in steps while jobs run, once behind the consumer, and with ENABLE clear
void test_prod_in_flight(Bench& b, Program&) {
  b.slave.lat_min = 20;
  b.slave.lat_max = 60;
  b.setup_rings(4, 5);
  for (int k = 0; k < 40; k++) {
    b.add_job(random_len(b.rng(), 100, 1500), 2048);
  }
  for (int round = 0; round < 10; round++) {
    b.submit(2);
    b.idle(static_cast<int>(b.rng()() % 30));
  }
  // A producer index behind the consumer index starts nothing
  b.run_until([&] { return (b.reg_read(BMT_REG_JQ_CONS) & 0xFFFF) == 20; }, 100000, "twenty descriptors read");
  b.reg_write(BMT_REG_JQ_PROD, 17);
  b.idle(300);
  if ((b.reg_read(BMT_REG_JQ_CONS) & 0xFFFF) != 20) {
    b.error("JQ_CONS moved after a producer index behind it");
  }
  // With ENABLE clear, no descriptor is read
  b.reg_write(BMT_REG_JOB_CTRL, 0);
  b.submit(10);
  b.idle(300);
  if ((b.reg_read(BMT_REG_JQ_CONS) & 0xFFFF) != 20) {
    b.error("JQ_CONS moved with ENABLE clear");
  }
  b.reg_write(BMT_REG_JOB_CTRL, BMT_JOB_CTRL_ENABLE);
  for (int round = 0; round < 5; round++) {
    b.idle(static_cast<int>(b.rng()() % 40));
    b.submit(2);
  }
  run_jobs(b, 400000, "jobs submitted in steps");
  expect_quiet(b, 0);
}

// Core reset with jobs in flight, then jobs submitted in the first cycle after it
void test_core_reset(Bench& b, Program& p) {
  b.slave = {80, 80, 80, 80, 80, 10, 80, true};
  b.setup_rings(5, 5);
  for (int round = 0; round < 3; round++) {
    for (int k = 0; k < 24; k++) {
      b.add_job(random_len(b.rng(), 64, 2000), 2048);
    }
    b.submit(24);
    const int wait = 300 + static_cast<int>(b.rng()() % 1500);
    b.idle(wait);
    b.core_reset();
    p.reset();
    // First cycle after the reset: a producer index write
    b.reg_write(BMT_REG_JQ_PROD, 0);
    const uint64_t ctrl = b.reg_read(BMT_REG_JOB_CTRL);
    const uint64_t base = b.reg_read(BMT_REG_JQ_BASE);
    const uint64_t size = b.reg_read(BMT_REG_CQ_SIZE);
    for (uint32_t reg : {BMT_REG_JQ_PROD, BMT_REG_JQ_CONS, BMT_REG_CQ_HEAD, BMT_REG_CQ_TAIL}) {
      if (b.reg_read(reg) & 0xFFFF) {
        b.error("index register 0x%02x not zero after a core reset", reg);
      }
    }
    if ((ctrl & BMT_JOB_CTRL_ENABLE) || base != kJqBase || size != 5) {
      b.error("after a core reset JOB_CTRL 0x%llx, JQ_BASE 0x%llx, CQ_SIZE %llu", static_cast<unsigned long long>(ctrl),
              static_cast<unsigned long long>(base), static_cast<unsigned long long>(size));
    }
    b.restart_completion_count(0);
    b.reg_write(BMT_REG_JOB_CTRL, BMT_JOB_CTRL_ENABLE);
    for (int k = 0; k < 16; k++) {
      b.add_job(random_len(b.rng(), 64, 1500), 2048);
    }
    b.submit(16);
    run_jobs(b, 400000, "jobs after a core reset");
  }
  std::printf("  %d jobs dropped by the resets, %llu write beats with no strobe\n", b.jobs_in_reset_drop,
              static_cast<unsigned long long>(b.zero_strobe_beats));
  expect_quiet(b, 0);
}

// rst_n with jobs in flight and the memory reset with it
void test_rst_n(Bench& b, Program& p) {
  b.slave = {80, 80, 80, 80, 80, 10, 80, true};
  for (int round = 0; round < 3; round++) {
    b.setup_rings(5, 5);
    for (int k = 0; k < 24; k++) {
      b.add_job(random_len(b.rng(), 64, 2000), 2048);
    }
    b.submit(24);
    b.idle(300 + static_cast<int>(b.rng()() % 1500));
    b.block_reset(4);
    p.reset();
    b.restart_completion_count(0);
    // First cycle after the reset: a base write, then the rings from their reset values
    b.setup_rings(5, 5);
    for (int k = 0; k < 16; k++) {
      b.add_job(random_len(b.rng(), 64, 1500), 2048);
    }
    b.submit(16);
    run_jobs(b, 400000, "jobs after rst_n");
  }
  expect_quiet(b, 0);
}

// JOB_STATUS.BUSY while the program holds the results of jobs, and once they complete
void test_busy(Bench& b, Program& p) {
  p.vary_results = false;
  p.hold_results = true;
  b.setup_rings(3, 3);
  for (int k = 0; k < 3; k++) {
    b.add_job(random_len(b.rng(), 60, 700), 1024);
  }
  b.submit(3);
  b.run_until([&] { return p.held() == 3; }, 50000, "three frames checked");

  // Let every read and ring write finish, so only the held jobs are in flight
  b.idle(2000);
  if (b.completions != 0) {
    b.error("%d completions posted before any result was sent", b.completions);
  }
  for (int read = 0; read < 4; read++) {
    if (!(b.reg_read(BMT_REG_JOB_STATUS) & BMT_JOB_STATUS_BUSY)) {
      b.error("JOB_STATUS.BUSY clear with three jobs waiting for their results");
      break;
    }
    b.idle(100);
  }

  // Send the results, then BUSY clears once every completion is posted
  p.hold_results = false;
  run_jobs(b, 50000, "three held jobs");
  b.run_until([&] { return !(b.reg_read(BMT_REG_JOB_STATUS) & BMT_JOB_STATUS_BUSY); }, 1000,
              "JOB_STATUS.BUSY clear after the last completion");
  expect_quiet(b, 0);
}

// Expected sticky bits of a run with stray results
uint32_t stray_sticky(const Bench& b) { return b.strays > 0 ? BMT_JOB_STATUS_STRAY : 0; }

// Every slot free and nothing in flight once every job has ended
void expect_slots_free(Bench& b) {
  if (b.reg_read(BMT_REG_JOB_STATUS) & BMT_JOB_STATUS_BUSY) {
    b.error("JOB_STATUS.BUSY set after every job ended");
  }
  int ended_without = 0;
  for (const auto& j : b.jobs) {
    ended_without += j.no_result ? 1 : 0;
  }
  std::printf("  %zu jobs, %d ended without a result, %d stray results queued\n", b.jobs.size(), ended_without,
              b.strays);
}

// Drops mixed with results, second results, late results and results of other generations
void mix_drops(Program& p, int drop_percent) {
  p.drop_percent = drop_percent;
  p.second_percent = 5;
  p.late_percent = 5;
  p.wrong_gen_percent = 3;
  p.random_lanes = true;
}

// Thousands of jobs, a quarter of them dropped
void test_drop_random(Bench& b, Program& p) {
  mix_drops(p, 25);
  b.setup_rings(6, 7);
  submit_groups(b, 3000, 1500);
  run_jobs(b, 3000000, "jobs with drops");
  expect_quiet(b, stray_sticky(b));
  expect_slots_free(b);
}

// The same mix under memory stress, with batches sent in reverse order
void test_drop_stress(Bench& b, Program& p) {
  b.slave = {55, 55, 55, 65, 65, 4, 200, true};
  b.egr_ready_p = 0.6;
  mix_drops(p, 30);
  p.reverse_batches = true;
  b.setup_rings(5, 6);
  submit_groups(b, 600, 9216);
  run_jobs(b, 3000000, "jobs with drops under stress");
  expect_quiet(b, stray_sticky(b));
  expect_slots_free(b);
}

// Every job dropped: far more than the 64 slots
void test_drop_all(Bench& b, Program& p) {
  p.drop_job = [](const Job&) { return true; };
  b.setup_rings(5, 6);
  submit_groups(b, 300, 600);
  run_jobs(b, 600000, "dropped jobs");
  expect_quiet(b, 0);
  expect_slots_free(b);
}

// A job neither answered nor released: the jobs behind it complete, and it ends at the next
// younger release with NO_RESULT
void test_unanswered(Bench& b, Program& p) {
  p.vary_results = false;
  p.release_batches = false;
  p.drop_job = [](const Job& j) { return j.index == 0; };
  b.setup_rings(6, 6);
  for (int k = 0; k < 40; k++) {
    b.add_job(random_len(b.rng(), 60, 300), 512);
  }
  b.submit(40);
  b.run_until(
      [&] {
        for (size_t k = 1; k < b.jobs.size(); k++) {
          if (!b.jobs[k].completed) {
            return false;
          }
        }
        return true;
      },
      100000, "the 39 jobs behind the unanswered one");
  b.idle(2000);
  if (b.jobs[0].completed) {
    b.error("the unanswered job completed before any release");
  }
  if (!(b.reg_read(BMT_REG_JOB_STATUS) & BMT_JOB_STATUS_BUSY)) {
    b.error("JOB_STATUS.BUSY clear with the unanswered job in flight");
  }
  p.release_through(b.jobs[39]);
  b.run_until([&] { return b.jobs[0].completed; }, 20000, "the unanswered job's completion");
  if (!b.jobs[0].no_result) {
    b.error("the unanswered job was not taken as released");
  }
  // Jobs run on as usual afterwards
  p.release_batches = true;
  for (int k = 0; k < 40; k++) {
    b.add_job(random_len(b.rng(), 60, 300), 512);
  }
  b.submit(40);
  run_jobs(b, 100000, "jobs after the release");
  expect_quiet(b, 0);
  expect_slots_free(b);
}

// Requests of one requester back up with the port's ready low, so that one of them is held in
// the named register when a core reset starts. The request on the port is taken and answered,
// the one in the register ahead of the arbiter is dropped, nothing new rises on the port until
// every request taken before the reset is answered, and the unit runs on afterwards.
struct ResetAim {
  const char* what;
  bool write;
  bool table;
  int id;  // job ID, or -1 for the table DMA
  Stage stage;
};

bool is_target(const Request& r, const ResetAim& aim, bool inner) {
  if (!r.valid) {
    return false;
  }
  if (aim.table) {
    return inner || (aim.write ? (r.id >= 32 && r.id < 40) : r.id < 32);
  }
  return r.id == aim.id;
}

void reset_with_held(Bench& b, Program& p, const ResetAim& aim) {
  p.vary_results = false;
  b.table_traffic = aim.table;
  b.slave = {50, 50, 100, 100, 100, 8, 8, false};
  b.setup_rings(6, 6);
  if (aim.table) {
    for (int k = 0; k < 24; k++) {
      if (aim.write) {
        b.table_write(kTableBase + 1024ull * k, 4);
      } else {
        b.table_read(kTableBase + 1024ull * k, 4);
      }
    }
  } else {
    const bool small = aim.id == static_cast<int>(BMT_JOB_ID_COMPLETION) ||
                       aim.id == static_cast<int>(BMT_JOB_ID_DESCRIPTOR);
    for (int k = 0; k < 40; k++) {
      b.add_job(small ? random_len(b.rng(), 60, 120) : random_len(b.rng(), 1100, 1500), 2048);
    }
    b.submit(40);
  }

  // Hold the channel's ready low once the aimed register holds a request of the requester,
  // with another request on the port when the aim is the register ahead of the arbiter
  auto aimed = [&] {
    const Request port = aim.write ? b.port_aw() : b.port_ar();
    const Request inner = aim.write ? b.inner_aw(aim.table) : b.inner_ar(aim.table);
    if (aim.stage == Stage::kPort) {
      return is_target(port, aim, false);
    }
    return port.valid && is_target(inner, aim, true);
  };
  b.run_until(
      [&] {
        if (!aimed()) {
          return false;
        }
        if (aim.write) {
          b.slave.hold_aw = true;
          b.slave.hold_w = true;
        } else {
          b.slave.hold_ar = true;
        }
        return true;
      },
      200000, aim.what);
  b.idle(4);
  if (!aimed()) {
    b.error("%s: the aimed register does not hold the request with the port's ready low", aim.what);
    return;
  }
  const Request port = aim.write ? b.port_aw() : b.port_ar();
  const Request inner = aim.write ? b.inner_aw(aim.table) : b.inner_ar(aim.table);
  std::printf("  port holds ID %d at 0x%llx, register ahead of the arbiter %s 0x%llx\n", port.id,
              static_cast<unsigned long long>(port.addr), inner.valid ? "holds" : "is empty at",
              static_cast<unsigned long long>(inner.addr));

  // Keep the port's ready low for the first three cycles of the reset
  b.core_reset(3);
  p.reset();
  b.run_until([&] { return b.port_quiet(); }, 20000, "every request from before the core reset answered");

  // Check that the request on the port was taken once, and nothing else on either channel
  const auto& taken = aim.write ? b.aw_since_reset : b.ar_since_reset;
  const auto& other = aim.write ? b.ar_since_reset : b.aw_since_reset;
  int held_taken = 0;
  for (const auto& r : taken) {
    if (r.id == port.id && r.addr == port.addr) {
      held_taken++;
    } else {
      b.error("%s: request ID %d at 0x%llx taken after the core reset started", aim.what, r.id,
              static_cast<unsigned long long>(r.addr));
    }
    if (inner.valid && r.addr == inner.addr && (aim.table || r.id == inner.id)) {
      b.error("%s: the request held ahead of the arbiter reached the port", aim.what);
    }
  }
  if (held_taken != 1) {
    b.error("%s: the request held on the port was taken %d times after the core reset", aim.what, held_taken);
  }
  if (other.size() > 1) {
    b.error("%s: %zu requests taken on the other address channel after the core reset", aim.what, other.size());
  }

  // Expect no strobe on the beats owed across the reset, but for one already valid on the port
  if (b.strobed_beats_since_reset > (b.w_valid_at_reset ? 1 : 0)) {
    b.error("%s: %d write beats with strobes after the core reset started", aim.what, b.strobed_beats_since_reset);
  }
  if (!b.slave_idle()) {
    b.error("%s: the slave holds requests or beats after the drain", aim.what);
  }

  // Run new traffic, which waits for ever if a dropped request is still counted
  if (aim.table) {
    const int reads = b.table_reads_done;
    const int writes = b.table_writes_done;
    b.table_read(kTableBase + 0x100000, 2);
    b.table_write(kTableBase + 0x100400, 2);
    b.run_until([&] { return b.table_reads_done > reads && b.table_writes_done > writes; }, 20000,
                "table transfers after the core reset");
  } else {
    b.restart_completion_count(0);
    b.reg_write(BMT_REG_JOB_CTRL, BMT_JOB_CTRL_ENABLE);
    for (int k = 0; k < 4; k++) {
      b.add_job(random_len(b.rng(), 64, 1500), 2048);
    }
    b.submit(4);
    run_jobs(b, 100000, "jobs after the core reset");
  }
}

void test_reset_desc_port(Bench& b, Program& p) {
  reset_with_held(b, p, {"descriptor read on the port", false, false, BMT_JOB_ID_DESCRIPTOR, Stage::kPort});
}
void test_reset_desc_inner(Bench& b, Program& p) {
  reset_with_held(b, p, {"descriptor read ahead of the arbiter", false, false, BMT_JOB_ID_DESCRIPTOR, Stage::kInner});
}
void test_reset_pkt_port(Bench& b, Program& p) {
  reset_with_held(b, p, {"packet read on the port", false, false, BMT_JOB_ID_PACKET, Stage::kPort});
}
void test_reset_pkt_inner(Bench& b, Program& p) {
  reset_with_held(b, p, {"packet read ahead of the arbiter", false, false, BMT_JOB_ID_PACKET, Stage::kInner});
}
void test_reset_result_port(Bench& b, Program& p) {
  reset_with_held(b, p, {"result write on the port", true, false, BMT_JOB_ID_RESULT, Stage::kPort});
}
void test_reset_result_inner(Bench& b, Program& p) {
  reset_with_held(b, p, {"result write ahead of the arbiter", true, false, BMT_JOB_ID_RESULT, Stage::kInner});
}
void test_reset_cpl_port(Bench& b, Program& p) {
  reset_with_held(b, p, {"completion write on the port", true, false, BMT_JOB_ID_COMPLETION, Stage::kPort});
}
void test_reset_cpl_inner(Bench& b, Program& p) {
  reset_with_held(b, p, {"completion write ahead of the arbiter", true, false, BMT_JOB_ID_COMPLETION, Stage::kInner});
}
void test_reset_table_rd_port(Bench& b, Program& p) {
  reset_with_held(b, p, {"table read on the port", false, true, -1, Stage::kPort});
}
void test_reset_table_rd_inner(Bench& b, Program& p) {
  reset_with_held(b, p, {"table read ahead of the arbiter", false, true, -1, Stage::kInner});
}
void test_reset_table_wr_port(Bench& b, Program& p) {
  reset_with_held(b, p, {"table write on the port", true, true, -1, Stage::kPort});
}
void test_reset_table_wr_inner(Bench& b, Program& p) {
  reset_with_held(b, p, {"table write ahead of the arbiter", true, true, -1, Stage::kInner});
}

struct TestCase {
  const char* name;
  TestBody body;
  uint64_t cycle_limit;
};

// A test fails once it runs past its cycle limit, which is at least its longest wait
const TestCase kTests[] = {
    {"job_basic", test_basic, 100000},
    {"job_random", test_random, 2000000},
    {"job_stress", test_stress, 4000000},
    {"job_rate_128", test_rate_128, 4000000},
    {"job_rate_1500", test_rate_1500, 4000000},
    {"job_malformed", test_malformed, 200000},
    {"job_desc_error", test_desc_error, 400000},
    {"job_read_error", test_read_error, 300000},
    {"job_write_error", test_write_error, 300000},
    {"job_cq_full", test_cq_full, 300000},
    {"job_cq_write_error", test_cq_write_error, 100000},
    {"job_prod_in_flight", test_prod_in_flight, 400000},
    {"job_core_reset", test_core_reset, 1200000},
    {"job_rst_n", test_rst_n, 1200000},
    {"job_busy", test_busy, 100000},
    {"job_drop_random", test_drop_random, 3000000},
    {"job_drop_stress", test_drop_stress, 3000000},
    {"job_drop_all", test_drop_all, 600000},
    {"job_unanswered", test_unanswered, 300000},
    {"job_reset_desc_port", test_reset_desc_port, 400000},
    {"job_reset_desc_inner", test_reset_desc_inner, 400000},
    {"job_reset_pkt_port", test_reset_pkt_port, 400000},
    {"job_reset_pkt_inner", test_reset_pkt_inner, 400000},
    {"job_reset_result_port", test_reset_result_port, 400000},
    {"job_reset_result_inner", test_reset_result_inner, 400000},
    {"job_reset_cpl_port", test_reset_cpl_port, 400000},
    {"job_reset_cpl_inner", test_reset_cpl_inner, 400000},
    {"job_reset_table_rd_port", test_reset_table_rd_port, 200000},
    {"job_reset_table_rd_inner", test_reset_table_rd_inner, 200000},
    {"job_reset_table_wr_port", test_reset_table_wr_port, 200000},
    {"job_reset_table_wr_inner", test_reset_table_wr_inner, 200000},
    {"job_empty_second", test_empty_second, 200000},
    {"job_empty_first", test_empty_first, 200000},
};

}  // namespace

int main(int argc, char** argv) {
  std::set<std::string> only;
  for (int i = 1; i < argc; i++) {
    if (std::string(argv[i]) == "+macros") {
      name_suffix = "_macros";
    } else if (std::string(argv[i]) == "+alone") {
      name_suffix = "_alone";
    } else if (argv[i][0] != '+' && std::string(argv[i]) != "all") {
      only.insert(argv[i]);
    }
  }
  uint32_t seed = 1;
  int passed = 0;
  for (const auto& test : kTests) {
    seed++;
    if (!only.empty() && !only.count(test.name)) {
      continue;
    }
    const std::string name = std::string("job.") + test.name + name_suffix;
    std::printf("%s: running\n", name.c_str());
    std::fflush(stdout);
    Bench bench(seed * 7919);
    Program program(bench, seed * 104729);
    bench.on_cycle = [&] {
      program.tick();
      bench.host_tick();
    };
    bench.set_cycle_limit(test.cycle_limit);
    try {
      test.body(bench, program);
    } catch (const TestStop& stop) {
      std::printf("  stopped %s\n", stop.why);
    }
    bench.on_cycle = nullptr;
    bench.set_cycle_limit(0);
    if (bench.errors() == 0) {
      std::printf("  %llu cycles, %d completions\nPASS %s\n", static_cast<unsigned long long>(bench.cycle()),
                  bench.completions, name.c_str());
      passed++;
    } else {
      std::printf("FAIL %s: %d errors\n", name.c_str(), bench.errors());
      failures++;
    }
    std::fflush(stdout);
  }
  std::printf("job: %d passed, %d failed\n", passed, failures);
  return failures ? 1 : 0;
}
