// Reference model of the job DMA

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

namespace bmt {

// Completion entry as the job DMA writes it
struct JobCompletion {
  uint64_t meta = 0;
  uint16_t index = 0;
  uint16_t bytes = 0;
  uint8_t status = 0;
  bool phase = false;
};

// One job read from the job ring, at the level of jobs, results and completions
struct JobRecord {
  uint16_t index = 0;
  uint64_t packet = 0;
  uint64_t result = 0;
  uint32_t length = 0;
  uint32_t size = 0;
  uint64_t meta = 0;  // bits 63:16 of the descriptor's metadata
  bool desc_error = false;
  bool malformed = false;
  bool read_error = false;
  bool runs() const { return !desc_error && !malformed; }
};

// How a job is expected to end: its completion entry and the bytes of its result buffer
struct JobEnd {
  JobCompletion completion;
  std::vector<uint8_t> written;
  uint64_t address = 0;
  uint32_t size = 0;  // result buffer size of the descriptor
};

class JobModel {
 public:
  // Host memory and the memory's response to a read beat or a write block
  using HostRead = std::function<uint8_t(uint64_t addr)>;
  using Response = std::function<uint8_t(uint64_t addr, bool write)>;
  JobModel(HostRead read, Response response) : read_(std::move(read)), response_(std::move(response)) {
    generation_.fill(-1);
  }

  static constexpr unsigned kDescBytes = 64;
  static constexpr unsigned kCplBytes = 16;
  static constexpr uint32_t kMaxPacket = 9216;
  static constexpr unsigned kSlots = 64;
  static constexpr unsigned kGenerations = 4;
  static constexpr unsigned kTagShift = 8;
  static constexpr uint64_t kTagMask = 0xFFull << kTagShift;

  // Status bits of a completion
  static constexpr uint8_t kDescError = 1u << 0;
  static constexpr uint8_t kMalformed = 1u << 1;
  static constexpr uint8_t kReadError = 1u << 2;
  static constexpr uint8_t kWriteError = 1u << 3;
  static constexpr uint8_t kOverflow = 1u << 4;
  static constexpr uint8_t kFlagged = 1u << 5;
  static constexpr uint8_t kNoResult = 1u << 6;

  void configure(uint64_t jq_base, unsigned jq_log2, uint64_t cq_base, unsigned cq_log2);
  // A core reset or rst_n: indices back to zero, jobs in flight dropped without a completion
  void reset();

  // The host wrote JQ_PROD; the descriptors up to it are read now, from host memory as it is.
  // A job that does not reach the program is due to end at once.
  void producer(uint16_t prod);
  const std::vector<JobRecord>& jobs() const { return jobs_; }
  uint16_t fetched() const { return fetched_; }

  // The next frame of a job that runs was handed to the program with this metadata.
  // Returns why the metadata or tag is wrong, or an empty string.
  std::string take_frame(uint64_t meta, uint64_t cycle);
  size_t frames_taken() const { return frames_.size(); }
  const JobRecord* frame_job(size_t frame) const;
  std::vector<uint8_t> packet_bytes(const JobRecord& job) const;

  // The program's tx descriptors, in the order they were queued: a result frame with its
  // egress metadata, and the release of a frame counted from the last reset
  void result(const std::vector<uint8_t>& bytes, uint64_t meta, bool flagged);
  void release(size_t frame);
  uint64_t strays() const { return strays_; }
  std::string last_stray() const { return last_stray_; }

  // A slot taken again before the model ended its job, left unresolved for more than
  // margin cycles; empty when there is none
  std::string slot_overlap(uint64_t cycle, uint64_t margin) const;

  // Ends due and not yet taken by the host, keyed by job index
  bool take_end(uint16_t index, JobEnd* end);
  size_t ends_due() const { return due_.size(); }
  // Jobs that reached the program and have not ended
  size_t in_flight() const;
  uint64_t results() const { return results_; }
  uint64_t no_results() const { return no_results_; }

  // Completion entry at a ring index, read back from host memory
  JobCompletion read_completion(uint16_t index) const;
  uint64_t completion_addr(uint16_t index) const;
  bool phase_of(uint16_t index) const { return !((index >> cq_log2_) & 1); }
  unsigned cq_log2() const { return cq_log2_; }
  unsigned jq_log2() const { return jq_log2_; }

  // Checks an entry against the expected one, field by field
  static std::string compare(const JobCompletion& seen, const JobCompletion& expected);

 private:
  struct Frame {
    size_t job = 0;  // index into jobs_
    unsigned slot = 0;
    unsigned generation = 0;
    bool ended = false;
    uint64_t cycle = 0;
  };
  struct Overlap {
    size_t older = 0;
    size_t newer = 0;
    uint64_t cycle = 0;
  };

  uint64_t read64(uint64_t addr) const;
  void end_with_result(Frame& frame, const std::vector<uint8_t>& bytes, uint64_t meta, bool flagged);
  void stray(const std::string& why);

  HostRead read_;
  Response response_;
  uint64_t jq_base_ = 0;
  unsigned jq_log2_ = 0;
  uint64_t cq_base_ = 0;
  unsigned cq_log2_ = 0;
  uint16_t fetched_ = 0;
  std::vector<JobRecord> jobs_;
  std::vector<size_t> running_;  // indices into jobs_ of the jobs that run, in frame order
  std::vector<Frame> frames_;
  std::array<std::vector<size_t>, kSlots> open_;  // frames of each slot that have not ended
  std::array<int, kSlots> generation_;          // last generation of each slot, -1 before its first job
  std::vector<Overlap> overlaps_;
  std::map<uint16_t, JobEnd> due_;
  uint64_t strays_ = 0;
  std::string last_stray_;
  uint64_t results_ = 0;
  uint64_t no_results_ = 0;
};

}  // namespace bmt
