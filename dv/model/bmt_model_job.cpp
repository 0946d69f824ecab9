// Reference model of the job DMA

#include "bmt_model_job.h"

#include <algorithm>
#include <sstream>

namespace bmt {

namespace {

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

}  // namespace

void JobModel::configure(uint64_t jq_base, unsigned jq_log2, uint64_t cq_base, unsigned cq_log2) {
  jq_base_ = jq_base;
  jq_log2_ = jq_log2;
  cq_base_ = cq_base;
  cq_log2_ = cq_log2;
}

// The specification does not say whether a reset clears the slot generations, so the
// first job of a slot after a reset may carry any generation
void JobModel::reset() {
  fetched_ = 0;
  jobs_.clear();
  running_.clear();
  frames_.clear();
  for (auto& open : open_) open.clear();
  generation_.fill(-1);
  overlaps_.clear();
  due_.clear();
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
      running_.push_back(jobs_.size());
    } else {
      JobEnd end;
      end.completion.index = job.index;
      end.completion.status = job.desc_error ? kDescError : kMalformed;
      due_[job.index] = end;
    }
    jobs_.push_back(job);
    ++fetched_;
  }
}

const JobRecord* JobModel::frame_job(size_t frame) const {
  return frame < running_.size() ? &jobs_[running_[frame]] : nullptr;
}

std::vector<uint8_t> JobModel::packet_bytes(const JobRecord& job) const {
  std::vector<uint8_t> bytes(job.length);
  for (uint32_t at = 0; at < job.length; ++at) bytes[at] = read_(job.packet + at);
  return bytes;
}

// Frames follow job ring order; bit 0 of the metadata is the probe's own and is ignored
std::string JobModel::take_frame(uint64_t meta, uint64_t cycle) {
  const size_t number = frames_.size();
  const JobRecord* job = frame_job(number);
  if (!job) return "frame " + std::to_string(number) + " has no job that runs";
  if ((meta & ~(kTagMask | 1)) != job->meta) {
    return "frame of job " + std::to_string(job->index) + " has metadata " + hex(meta) + ", descriptor " +
           hex(job->meta);
  }
  Frame frame;
  frame.job = running_[number];
  frame.slot = (meta >> kTagShift) & (kSlots - 1);
  frame.generation = (meta >> (kTagShift + 6)) & (kGenerations - 1);
  frame.cycle = cycle;

  // Each job that takes a slot moves its generation on by one
  const int last = generation_[frame.slot];
  if (last >= 0 && frame.generation != (static_cast<unsigned>(last) + 1) % kGenerations) {
    return "job " + std::to_string(job->index) + " took slot " + std::to_string(frame.slot) + " with generation " +
           std::to_string(frame.generation) + " after generation " + std::to_string(last);
  }
  generation_[frame.slot] = static_cast<int>(frame.generation);

  // The model ends a job when the program's descriptor commits, which can come a little
  // after the design frees the slot, so an overlap is only noted here
  for (size_t older : open_[frame.slot]) overlaps_.push_back({older, number, cycle});
  open_[frame.slot].push_back(number);
  frames_.push_back(frame);
  return "";
}

std::string JobModel::slot_overlap(uint64_t cycle, uint64_t margin) const {
  for (const auto& overlap : overlaps_) {
    if (frames_[overlap.older].ended || cycle < overlap.cycle + margin) continue;
    const Frame& older = frames_[overlap.older];
    return "slot " + std::to_string(older.slot) + " taken by job " +
           std::to_string(jobs_[frames_[overlap.newer].job].index) + " at cycle " + std::to_string(overlap.cycle) +
           " while job " + std::to_string(jobs_[older.job].index) + " still held it";
  }
  return "";
}

void JobModel::stray(const std::string& why) {
  ++strays_;
  last_stray_ = why;
}

// A result frame goes to the job in flight whose tag it carries; a second result, a result
// after the release and a result for a free slot or another generation are dropped as strays
void JobModel::result(const std::vector<uint8_t>& bytes, uint64_t meta, bool flagged) {
  const unsigned slot = (meta >> kTagShift) & (kSlots - 1);
  const unsigned generation = (meta >> (kTagShift + 6)) & (kGenerations - 1);
  auto& open = open_[slot];
  for (auto it = open.begin(); it != open.end(); ++it) {
    Frame& frame = frames_[*it];
    if (frame.generation != generation) continue;
    open.erase(it);
    end_with_result(frame, bytes, meta, flagged);
    return;
  }
  stray("result with metadata " + hex(meta) + " names slot " + std::to_string(slot) + " generation " +
        std::to_string(generation) + ", which holds no job waiting for a result");
}

// The result is cut at the buffer size; a write block with an error response leaves its bytes undefined
void JobModel::end_with_result(Frame& frame, const std::vector<uint8_t>& bytes, uint64_t meta, bool flagged) {
  const JobRecord& job = jobs_[frame.job];
  frame.ended = true;
  JobEnd end;
  const uint32_t kept = std::min<uint32_t>(static_cast<uint32_t>(bytes.size()), job.size);
  end.written.assign(bytes.begin(), bytes.begin() + kept);
  end.address = job.result;
  end.size = job.size;
  end.completion.meta = meta;
  end.completion.index = job.index;
  end.completion.bytes = static_cast<uint16_t>(kept);
  uint8_t status = 0;
  if (job.read_error) status |= kReadError;
  if (bytes.size() > job.size) status |= kOverflow;
  if (flagged) status |= kFlagged;
  for (uint64_t beat = job.result; beat < job.result + kept; beat += 64) {
    if (response_(beat, true) != 0) status |= kWriteError;
  }
  end.completion.status = status;
  due_[job.index] = end;
  ++results_;
}

// A release ends a job that has no result yet with NO_RESULT. The status bits that describe
// the packet read still hold, so a failed packet read adds READ_ERROR.
void JobModel::release(size_t number) {
  if (number >= frames_.size()) return;
  Frame& frame = frames_[number];
  if (frame.ended) return;
  frame.ended = true;
  auto& open = open_[frame.slot];
  open.erase(std::remove(open.begin(), open.end(), number), open.end());
  const JobRecord& job = jobs_[frame.job];
  JobEnd end;
  end.address = job.result;
  end.size = job.size;
  end.completion.index = job.index;
  end.completion.status = kNoResult | (job.read_error ? kReadError : 0);
  due_[job.index] = end;
  ++no_results_;
}

bool JobModel::take_end(uint16_t index, JobEnd* end) {
  auto found = due_.find(index);
  if (found == due_.end()) return false;
  *end = found->second;
  due_.erase(found);
  return true;
}

size_t JobModel::in_flight() const {
  size_t count = 0;
  for (const auto& open : open_) count += open.size();
  return count + (running_.size() - frames_.size());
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
