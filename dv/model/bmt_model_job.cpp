// Reference model of the job DMA

#include "bmt_model_job.h"

#include <algorithm>
#include <sstream>

namespace bmt {

void JobModel::configure(uint64_t jq_base, unsigned jq_log2, uint64_t cq_base, unsigned cq_log2) {
  jq_base_ = jq_base;
  jq_log2_ = jq_log2;
  cq_base_ = cq_base;
  cq_log2_ = cq_log2;
}

void JobModel::reset() {
  fetched_ = 0;
  jobs_.clear();
}

uint64_t JobModel::read64(uint64_t addr) const {
  uint64_t value = 0;
  for (unsigned byte = 0; byte < 8; ++byte) value |= uint64_t(read_(addr + byte)) << (8 * byte);
  return value;
}

// A producer index more than the ring size ahead of the last descriptor read is an empty ring
void JobModel::producer(uint16_t prod) {
  const uint32_t entries = 1u << jq_log2_;
  if (static_cast<uint16_t>(prod - fetched_) > entries) return;
  while (fetched_ != prod) {
    JobRecord job;
    job.index = fetched_;
    const uint64_t entry = jq_base_ + uint64_t(kDescBytes) * (fetched_ & (entries - 1));
    job.desc_error = response_(entry, false) != 0;
    job.packet = read64(entry);
    job.result = read64(entry + 8);
    const uint64_t lengths = read64(entry + 16);
    job.length = lengths & 0x3FFF;
    job.size = (lengths >> 16) & 0x3FFF;
    job.meta = read64(entry + 24) & ~0xFFFFull;
    job.malformed = !job.desc_error && (job.length == 0 || job.length > kMaxPacket || (job.packet & 63) ||
                                        (job.result & 63));
    if (job.runs()) {
      for (uint64_t beat = job.packet; beat < job.packet + job.length; beat += 64) {
        if (response_(beat, false) != 0) job.read_error = true;
      }
    }
    jobs_.push_back(job);
    ++fetched_;
  }
}

std::vector<const JobRecord*> JobModel::frames() const {
  std::vector<const JobRecord*> running;
  for (const auto& job : jobs_) {
    if (job.runs()) running.push_back(&job);
  }
  return running;
}

std::vector<uint8_t> JobModel::packet_bytes(const JobRecord& job) const {
  std::vector<uint8_t> bytes(job.length);
  for (uint32_t at = 0; at < job.length; ++at) bytes[at] = read_(job.packet + at);
  return bytes;
}

// The result is cut at the buffer size; a write block with an error response leaves its bytes undefined
std::string JobModel::result(const JobRecord& job, const std::vector<uint8_t>& bytes, uint64_t meta, bool flagged,
                             JobCompletion* completion, std::vector<uint8_t>* written) const {
  if (!job.runs()) return "job " + std::to_string(job.index) + " did not reach the program but has a result";
  const uint32_t kept = std::min<uint32_t>(static_cast<uint32_t>(bytes.size()), job.size);
  written->assign(bytes.begin(), bytes.begin() + kept);
  completion->meta = meta;
  completion->index = job.index;
  completion->bytes = static_cast<uint16_t>(kept);
  uint8_t status = 0;
  if (job.read_error) status |= kReadError;
  if (bytes.size() > job.size) status |= kOverflow;
  if (flagged) status |= kFlagged;
  for (uint64_t beat = job.result; beat < job.result + kept; beat += 64) {
    if (response_(beat, true) != 0) status |= kWriteError;
  }
  completion->status = status;
  return "";
}

JobCompletion JobModel::not_run(const JobRecord& job) const {
  JobCompletion completion;
  completion.index = job.index;
  completion.status = job.desc_error ? kDescError : kMalformed;
  return completion;
}

uint64_t JobModel::completion_addr(uint16_t index) const {
  return cq_base_ + uint64_t(kCplBytes) * (index & ((1u << cq_log2_) - 1));
}

JobCompletion JobModel::read_completion(uint16_t index) const {
  const uint64_t entry = completion_addr(index);
  const uint64_t word = read64(entry + 8);
  JobCompletion completion;
  completion.meta = read64(entry);
  completion.index = word & 0xFFFF;
  completion.bytes = (word >> 16) & 0xFFFF;
  completion.status = (word >> 32) & 0xFF;
  completion.phase = (word >> 63) & 1;
  return completion;
}

std::string JobModel::compare(const JobCompletion& seen, const JobCompletion& expected) {
  if (seen.meta == expected.meta && seen.index == expected.index && seen.bytes == expected.bytes &&
      seen.status == expected.status && seen.phase == expected.phase) {
    return "";
  }
  std::ostringstream text;
  text << std::hex << "completion of job " << expected.index << ": metadata 0x" << seen.meta << ", job " << seen.index
       << ", 0x" << seen.bytes << " bytes, status 0x" << unsigned(seen.status) << ", phase " << seen.phase
       << "; expected 0x" << expected.meta << ", job " << expected.index << ", 0x" << expected.bytes
       << " bytes, status 0x" << unsigned(expected.status) << ", phase " << expected.phase;
  return text.str();
}

}  // namespace bmt
