// Host of the job rings under continuous traffic

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "bmt_job_beats.h"
#include "bmt_model_job.h"
#include "bmt_model_pktq.h"
#include "bmt_testbench.h"

namespace bmt_tb {

// Job registers
namespace jobreg {
constexpr uint16_t kJqBase = 0x0080;
constexpr uint16_t kJqSize = 0x0088;
constexpr uint16_t kJqProd = 0x0090;
constexpr uint16_t kJqCons = 0x0098;
constexpr uint16_t kCqBase = 0x00A0;
constexpr uint16_t kCqSize = 0x00A8;
constexpr uint16_t kCqHead = 0x00B0;
constexpr uint16_t kCqTail = 0x00B8;
constexpr uint16_t kJobCtrl = 0x00C0;
constexpr uint16_t kJobStatus = 0x00C8;
constexpr uint64_t kEnable = 1;
constexpr uint64_t kStickyMask = 0x7F;
constexpr uint64_t kDescError = 1u << 0;
constexpr uint64_t kMalformed = 1u << 1;
constexpr uint64_t kReadError = 1u << 2;
constexpr uint64_t kWriteError = 1u << 3;
constexpr uint64_t kCqFull = 1u << 4;
constexpr uint64_t kCqWriteError = 1u << 5;
constexpr uint64_t kStray = 1u << 6;
constexpr uint64_t kBusy = 1ull << 16;
constexpr uint64_t kCauseDmaError = 1u << 4;
constexpr uint64_t kCauseJobDone = 1u << 5;
constexpr uint8_t kIdResult = 40;
constexpr uint8_t kIdCompletion = 41;
constexpr uint8_t kIdDescriptor = 42;
constexpr uint8_t kIdPacket = 43;
}  // namespace jobreg

// Metadata bits 18:16 of a job ask the stream programs for a drop, a second
// result, or a first result under the wrong generation
constexpr uint64_t kAskDrop = 1ull << 16;
constexpr uint64_t kAskDouble = 1ull << 17;
constexpr uint64_t kAskWrongGeneration = 1ull << 18;

// Little-endian 64-bit value into host memory
void write_host64(MemSlave& mem, uint64_t addr, uint64_t value);
// An Ethernet frame with an IPv4 header (valid header checksum), a random payload and its FCS
std::vector<uint8_t> ipv4_frame(Rng& rng, uint32_t length, uint8_t ttl);

// Hands the packet queue model's result frames and releases to the job model, in the
// order their descriptors were queued, a result ahead of a release by the same descriptor
void feed_job_model(bmt::PacketQueue& queue, bmt::JobModel& jobs);

// Job mix and host behaviour, in percent of jobs unless named otherwise
struct JobMix {
  unsigned jq_log2 = 7;
  unsigned cq_log2 = 7;
  uint32_t min_length = 64;
  uint32_t max_length = 9216;
  unsigned long_pct = 8;  // lengths of 1,601 to 9,216 bytes, the rest up to 1,600
  unsigned short_pct = 60;  // lengths up to 256 bytes
  uint32_t fixed_length = 0;  // every job this long when not zero
  bool ipv4 = false;          // Ethernet frames with an IPv4 header, dropped by their TTL
  unsigned drop_pct = 0;
  unsigned double_pct = 0;
  unsigned wrong_generation_pct = 0;
  unsigned malformed_pct = 0;
  unsigned desc_error_pct = 0;
  unsigned read_error_pct = 0;
  unsigned write_error_pct = 0;
  unsigned overflow_pct = 0;
  unsigned host_delay = 40;  // most cycles between two host steps
  unsigned batch_max = 16;   // descriptors per producer index write
  unsigned irq_pct = 50;     // completion rounds taken on the interrupt, the others by polling the phase bit
  unsigned buffers = 384;    // packet and result buffer pairs, each 16 KB
};

// Counts printed at the end of a run
struct JobCounts {
  uint64_t submitted = 0;
  uint64_t completed = 0;
  uint64_t with_result = 0;
  uint64_t no_result = 0;
  uint64_t desc_error = 0;
  uint64_t malformed = 0;
  uint64_t read_error = 0;
  uint64_t write_error = 0;
  uint64_t overflow = 0;
  uint64_t dropped_by_reset = 0;
  uint64_t producer_writes = 0;
  uint64_t producer_writes_reading = 0;  // while descriptor reads were outstanding
  uint64_t irq_rounds = 0;
  uint64_t poll_rounds = 0;
  uint64_t taken_on_irq = 0;
  uint64_t taken_by_poll = 0;
  uint64_t cq_write_errors = 0;
  uint64_t cq_write_errors_before_block_reset = 0;
  uint64_t bytes_in = 0;
  uint64_t bytes_out = 0;
  uint32_t shortest = 0xFFFFFFFF;
  uint32_t longest = 0;
};

class JobStream {
 public:
  JobStream(Testbench& tb, const JobMix& mix);

  // Rings set up and enabled; the completion ring is cleared first
  void start();
  // One host step, called every cycle before the clock
  void step();
  // Probe beats of the cycle, called from the testbench's tick hook
  void take_beats();

  // Jobs to submit in all, counted across resets
  void set_target(uint64_t jobs) { target_ = jobs; }
  // While held the host issues no new access and takes no completion, and its open accesses end
  void hold(bool held) { held_ = held; }
  bool quiet() const { return !prod_txn_ && !cons_txn_ && !head_txn_ && !take_txn_; }
  JobMix& mix() { return mix_; }
  bool submitted_all() const { return counts.submitted >= target_; }
  // Every submitted job since the last reset has its completion taken, and no host access is open
  bool drained() const;

  // The core or block was reset: jobs in flight are dropped and the host starts again;
  // rst_n also clears the sticky bits
  void restart_after_reset(bool block);

  // A completion write that gets an error response: with nothing else in flight, one job
  // whose completion ring block answers SLVERR, CQ_TAIL moving on and CQ_WRITE_ERROR set
  void completion_write_error();

  // Open transfers of the job DMA at the memory, for the reset points
  unsigned descriptor_reads_open() const;
  unsigned result_writes_open() const;

  // Sticky bits the run must have set, from the model
  uint64_t expected_sticky() const;
  // Checks at the end: nothing in flight, no end left, sticky bits
  void final_checks();
  // Every kind of event that the mix asks for happened at least once
  void cover_checks() const;
  std::string summary() const;

  // Cycles at which each completion was taken, for the rate figure
  std::vector<uint64_t> completion_cycles;

  bmt::JobModel& model() { return model_; }
  JobCounts counts;
  std::string first_error;

 private:
  struct HostJob {
    unsigned buffer = 0;
    uint32_t alloc = 0;  // result bytes checked for stray writes
    std::vector<MemErrorRange> ranges;
  };
  enum class Take { kIdle, kIrqWait, kIrqClear, kIrqTail, kDrain, kPoll };

  void submit_batch();
  std::vector<uint8_t> packet(uint32_t length, bool drop);
  void take_completions();
  bool consume(uint16_t entry, bool on_irq);
  void write_head();
  void remove_ranges(const HostJob& job);
  bool ring_entry_blocked(uint64_t entry) const;
  void note(const std::string& error);

  Testbench& tb_;
  JobMix mix_;
  bmt::JobModel model_;
  uint64_t target_ = 0;

  // Job ring
  uint16_t next_ = 0;
  uint16_t cons_seen_ = 0;
  TxnPtr prod_txn_;
  TxnPtr cons_txn_;
  unsigned submit_wait_ = 0;
  std::vector<unsigned> free_buffers_;
  std::map<uint16_t, HostJob> jobs_;

  // Completion ring
  uint16_t head_ = 0;
  uint16_t head_written_ = 0;
  uint16_t tail_seen_ = 0;
  TxnPtr head_txn_;
  TxnPtr take_txn_;
  Take take_ = Take::kIdle;
  unsigned take_wait_ = 0;
  uint64_t entry_waiting_since_ = 0;
  uint64_t last_progress_ = 0;
  bool desc_error_seen_ = false;
  bool malformed_seen_ = false;
  bool read_error_seen_ = false;
  bool write_error_seen_ = false;
  uint64_t strays_base_ = 0;
  bool held_ = false;
};

}  // namespace bmt_tb
