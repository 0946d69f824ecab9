// Reference model of the job DMA

#pragma once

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

class JobModel {
 public:
  // Host memory and the memory's response to a read beat or a write block
  using HostRead = std::function<uint8_t(uint64_t addr)>;
  using Response = std::function<uint8_t(uint64_t addr, bool write)>;
  JobModel(HostRead read, Response response) : read_(std::move(read)), response_(std::move(response)) {}

  static constexpr unsigned kDescBytes = 64;
  static constexpr unsigned kCplBytes = 16;
  static constexpr uint32_t kMaxPacket = 9216;

  // Status bits of a completion
  static constexpr uint8_t kDescError = 1u << 0;
  static constexpr uint8_t kMalformed = 1u << 1;
  static constexpr uint8_t kReadError = 1u << 2;
  static constexpr uint8_t kWriteError = 1u << 3;
  static constexpr uint8_t kOverflow = 1u << 4;
  static constexpr uint8_t kFlagged = 1u << 5;

  void configure(uint64_t jq_base, unsigned jq_log2, uint64_t cq_base, unsigned cq_log2);
  // A core reset: indices back to zero, jobs dropped
  void reset();

  // The host wrote JQ_PROD; the descriptors up to it are read now, from host memory as it is
  void producer(uint16_t prod);
  const std::vector<JobRecord>& jobs() const { return jobs_; }

  // Jobs that reach the program, in frame order
  std::vector<const JobRecord*> frames() const;
  std::vector<uint8_t> packet_bytes(const JobRecord& job) const;

  // A result frame of a running job: its bytes, egress metadata and error flag. Returns the
  // expected completion and the bytes the result buffer must hold, or an error text.
  std::string result(const JobRecord& job, const std::vector<uint8_t>& bytes, uint64_t meta, bool flagged,
                     JobCompletion* completion, std::vector<uint8_t>* written) const;

  // The completion of a job that does not reach the program
  JobCompletion not_run(const JobRecord& job) const;

  // Completion entry at a ring index, read back from host memory
  JobCompletion read_completion(uint16_t index) const;
  uint64_t completion_addr(uint16_t index) const;
  bool phase_of(uint16_t index) const { return !((index >> cq_log2_) & 1); }

  // Checks an entry against the expected one, field by field
  static std::string compare(const JobCompletion& seen, const JobCompletion& expected);

 private:
  uint64_t read64(uint64_t addr) const;

  HostRead read_;
  Response response_;
  uint64_t jq_base_ = 0;
  unsigned jq_log2_ = 0;
  uint64_t cq_base_ = 0;
  unsigned cq_log2_ = 0;
  uint16_t fetched_ = 0;
  std::vector<JobRecord> jobs_;
};

}  // namespace bmt
