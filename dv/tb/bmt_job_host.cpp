// Host of the job rings under continuous traffic

#include "bmt_job_host.h"

#include <algorithm>
#include <sstream>

namespace bmt_tb {

namespace {

// Host memory of the stream tests
constexpr uint64_t kRingBase = 0x0000005000000000ull;
constexpr uint64_t kCplBase = 0x0000005000100000ull;
constexpr uint64_t kPacketBase = 0x0000005100000000ull;
constexpr uint64_t kResultBase = 0x0000005200000000ull;
constexpr uint64_t kBufferBytes = 0x4000;
constexpr uint64_t kBlockBytes = 1024;
constexpr uint8_t kUnwritten = 0xC3;
constexpr uint64_t kEntryPatience = 6000;
constexpr uint64_t kStallCycles = 20000;

bool same_range(const MemErrorRange& a, const MemErrorRange& b) {
  return a.first == b.first && a.last == b.last && a.reads == b.reads && a.writes == b.writes;
}

}  // namespace

void write_host64(MemSlave& mem, uint64_t addr, uint64_t value) {
  std::vector<uint8_t> bytes(8);
  for (unsigned byte = 0; byte < 8; ++byte) bytes[byte] = static_cast<uint8_t>(value >> (8 * byte));
  mem.fill(addr, bytes);
}

std::vector<uint8_t> ipv4_frame(Rng& rng, uint32_t length, uint8_t ttl) {
  std::vector<uint8_t> frame(length);
  for (auto& byte : frame) byte = static_cast<uint8_t>(rng.next());
  frame[12] = 0x08;
  frame[13] = 0x00;
  const uint32_t total = std::min<uint32_t>(length - 14 - 4, 0xFFFF);
  const uint8_t header[12] = {0x45, 0, uint8_t(total >> 8), uint8_t(total), 0x12, 0x34, 0, 0, ttl, 17, 0, 0};
  std::copy(header, header + 12, frame.begin() + 14);
  uint32_t sum = 0;
  for (unsigned at = 14; at < 34; at += 2) sum += uint32_t(frame[at]) << 8 | frame[at + 1];
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  frame[24] = static_cast<uint8_t>(~sum >> 8);
  frame[25] = static_cast<uint8_t>(~sum);
  const uint32_t fcs = bmt::ethernet_crc(frame.data(), length - 4);
  for (unsigned byte = 0; byte < 4; ++byte) frame[length - 4 + byte] = static_cast<uint8_t>(fcs >> (8 * byte));
  return frame;
}

void feed_job_model(bmt::PacketQueue& queue, bmt::JobModel& jobs) {
  while (!queue.egress.empty() || !queue.releases.empty()) {
    const bool result_first =
        !queue.egress.empty() && (queue.releases.empty() || queue.egress.front().descriptor <= queue.releases.front().descriptor);
    if (result_first) {
      const bmt::EgressFrame& frame = queue.egress.front();
      jobs.result(frame.bytes, frame.meta, frame.error);
      queue.egress.pop_front();
    } else {
      jobs.release(queue.releases.front().frame);
      queue.releases.pop_front();
    }
  }
}

JobStream::JobStream(Testbench& tb, const JobMix& mix)
    : tb_(tb),
      mix_(mix),
      model_([&tb](uint64_t addr) { return tb.mem.read_byte(addr); },
             [&tb](uint64_t addr, bool write) { return write ? tb.mem.write_response(addr) : tb.mem.read_response(addr); }) {
  tb.mem.expect_idle = false;
  for (uint8_t id = jobreg::kIdResult; id <= jobreg::kIdPacket; ++id) tb.mem.shared_ids |= 1ull << id;
  tb.model.packet_queue().record_releases = true;
  tb.model.packet_queue().frames_carry_fcs = false;
  tb.streams.model = nullptr;
  for (unsigned buffer = 0; buffer < mix.buffers; ++buffer) free_buffers_.push_back(mix.buffers - 1 - buffer);
}

void JobStream::note(const std::string& error) {
  if (first_error.empty()) first_error = error + " at cycle " + std::to_string(tb_.cycle());
}

// Set-up with blocking accesses, before the traffic or after a reset
void JobStream::start() {
  const uint64_t cq_bytes = uint64_t(bmt::JobModel::kCplBytes) << mix_.cq_log2;
  tb_.mem.fill(kCplBase, std::vector<uint8_t>(cq_bytes, 0));
  tb_.reg_write(jobreg::kJqBase, kRingBase);
  tb_.reg_write(jobreg::kJqSize, mix_.jq_log2);
  tb_.reg_write(jobreg::kCqBase, kCplBase);
  tb_.reg_write(jobreg::kCqSize, mix_.cq_log2);
  tb_.reg_write(reg::kIrqEnable, jobreg::kCauseJobDone);
  tb_.reg_write(jobreg::kJobCtrl, jobreg::kEnable);
  model_.configure(kRingBase, mix_.jq_log2, kCplBase, mix_.cq_log2);
  last_progress_ = tb_.cycle();
}

void JobStream::take_beats() {
  auto& beats = job_beats();
  while (!beats.empty()) {
    const JobBeat beat = beats.front();
    beats.pop_front();
    if (beat.first) {
      const size_t number = model_.frames_taken();
      std::string error = model_.take_frame(beat.user, tb_.cycle() - 1);
      if (!error.empty()) {
        note(error);
        continue;
      }
      const bmt::JobRecord& job = *model_.frame_job(number);
      bmt::IngressFrame frame;
      frame.bytes = model_.packet_bytes(job);
      frame.meta = job.meta | (beat.user & bmt::JobModel::kTagMask);
      frame.error = job.read_error;
      error = tb_.model.packet_queue().arrive(frame, tb_.cycle() - 1);
      if (!error.empty()) note(error);
    }
    if (beat.last) tb_.model.packet_queue().finish(tb_.cycle() - 1);
  }
  feed_job_model(tb_.model.packet_queue(), model_);
  std::string overlap = model_.slot_overlap(tb_.cycle(), 2000);
  if (!overlap.empty()) note(overlap);
}

// Random bytes, or an IPv4 frame whose TTL of 0 or 1 makes the forwarding program drop it
std::vector<uint8_t> JobStream::packet(uint32_t length, bool drop) {
  if (mix_.ipv4) {
    const uint8_t ttl = drop ? static_cast<uint8_t>(tb_.rng.below(2)) : static_cast<uint8_t>(2 + tb_.rng.below(254));
    return ipv4_frame(tb_.rng, length, ttl);
  }
  std::vector<uint8_t> bytes(length);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(tb_.rng.next());
  return bytes;
}

bool JobStream::ring_entry_blocked(uint64_t entry) const {
  for (const auto& range : tb_.mem.error_ranges) {
    if (range.reads && range.first <= entry + 63 && range.last >= entry) return true;
  }
  return false;
}

void JobStream::remove_ranges(const HostJob& job) {
  auto& ranges = tb_.mem.error_ranges;
  for (const auto& mine : job.ranges) {
    auto found = std::find_if(ranges.begin(), ranges.end(), [&](const MemErrorRange& range) { return same_range(range, mine); });
    if (found != ranges.end()) ranges.erase(found);
  }
}

// Descriptors and packets written to host memory, then the producer index
void JobStream::submit_batch() {
  const uint32_t entries = 1u << mix_.jq_log2;
  const uint32_t cq_entries = 1u << mix_.cq_log2;
  unsigned count = 1 + tb_.rng.below(mix_.batch_max);
  const uint16_t first = next_;
  while (count-- > 0 && counts.submitted < target_) {
    const uint16_t in_ring = static_cast<uint16_t>(next_ - cons_seen_);
    const uint16_t unread = static_cast<uint16_t>(next_ - head_written_);
    if (in_ring >= entries || unread >= cq_entries || free_buffers_.empty()) break;
    const uint64_t entry = kRingBase + 64ull * (next_ & (entries - 1));
    if (ring_entry_blocked(entry)) break;

    HostJob host;
    host.buffer = free_buffers_.back();
    free_buffers_.pop_back();
    uint32_t length = mix_.fixed_length;
    if (length == 0) {
      const unsigned pick = tb_.rng.below(100);
      const uint32_t low = mix_.min_length;
      if (pick < mix_.short_pct) {
        length = low + tb_.rng.below(257 - low);
      } else if (pick < 100 - mix_.long_pct) {
        length = 257 + tb_.rng.below(1600 - 256);
      } else {
        length = tb_.rng.percent(20) ? mix_.max_length : 1601 + tb_.rng.below(mix_.max_length - 1600);
      }
    }
    uint64_t meta = tb_.rng.next() & ~0x7FFFFull;
    const bool drop = tb_.rng.percent(mix_.drop_pct);
    if (drop && !mix_.ipv4) meta |= kAskDrop;
    if (tb_.rng.percent(mix_.double_pct)) meta |= kAskDouble;
    if (tb_.rng.percent(mix_.wrong_generation_pct)) meta |= kAskWrongGeneration;
    const uint64_t packet_addr = kPacketBase + kBufferBytes * host.buffer;
    const uint64_t result_addr = kResultBase + kBufferBytes * host.buffer;
    uint32_t size = length + 64;
    if (tb_.rng.percent(mix_.overflow_pct)) size = tb_.rng.below(length);
    host.alloc = std::min<uint32_t>(size + 256, static_cast<uint32_t>(kBufferBytes));

    // A malformed job has an unaligned address or a length out of range
    uint64_t packet_field = packet_addr;
    uint64_t result_field = result_addr;
    uint32_t length_field = length;
    if (tb_.rng.percent(mix_.malformed_pct)) {
      switch (tb_.rng.below(4)) {
        case 0: packet_field += 8 * (1 + tb_.rng.below(7)); break;
        case 1: result_field += 1 + tb_.rng.below(63); break;
        case 2: length_field = 0; break;
        default: length_field = bmt::JobModel::kMaxPacket + 1 + tb_.rng.below(100); break;
      }
    }
    write_host64(tb_.mem, entry, packet_field);
    write_host64(tb_.mem, entry + 8, result_field);
    write_host64(tb_.mem, entry + 16, length_field | uint64_t(size) << 16);
    write_host64(tb_.mem, entry + 24, meta | (tb_.rng.next() & 0xFFFF));
    tb_.mem.fill(packet_addr, packet(length, drop));
    tb_.mem.fill(result_addr, std::vector<uint8_t>(host.alloc, kUnwritten));

    // Error responses, each kept until the job's completion has been taken
    if (tb_.rng.percent(mix_.desc_error_pct)) {
      host.ranges.push_back({entry, entry + 63, tb_.rng.percent(50) ? kMemSlverr : kMemDecerr, true, false});
    } else if (tb_.rng.percent(mix_.read_error_pct)) {
      const uint64_t beat = packet_addr + 64ull * tb_.rng.below((length + 63) / 64);
      host.ranges.push_back({beat, beat + 63, tb_.rng.percent(50) ? kMemSlverr : kMemDecerr, true, false});
    }
    if (tb_.rng.percent(mix_.write_error_pct)) {
      const uint64_t block = result_addr + kBlockBytes * tb_.rng.below((length + kBlockBytes - 1) / kBlockBytes);
      host.ranges.push_back({block, block + kBlockBytes - 1, kMemSlverr, false, true});
    }
    for (const auto& range : host.ranges) tb_.mem.error_ranges.push_back(range);
    jobs_[next_] = host;
    counts.shortest = std::min(counts.shortest, length);
    counts.longest = std::max(counts.longest, length);
    counts.bytes_in += length;
    ++counts.submitted;
    ++next_;
  }
  if (next_ == first) return;

  // The model reads the descriptors now; the design reads them after the doorbell
  model_.producer(next_);
  if (descriptor_reads_open() > 0) ++counts.producer_writes_reading;
  ++counts.producer_writes;
  prod_txn_ = tb_.host.write(jobreg::kJqProd, {next_}, {0xFF});
}

unsigned JobStream::descriptor_reads_open() const { return tb_.mem.bursts_open(jobreg::kIdDescriptor, false); }
unsigned JobStream::result_writes_open() const { return tb_.mem.bursts_open(jobreg::kIdResult, true); }

bool JobStream::drained() const {
  return counts.submitted >= target_ && jobs_.empty() && !prod_txn_ && !cons_txn_ && !head_txn_ && !take_txn_ &&
         head_written_ == head_;
}

void JobStream::step() {
  // Producer side: read JQ_CONS when the ring looks full, write JQ_PROD after each batch
  if (prod_txn_ && prod_txn_->done) {
    if (!prod_txn_->all_okay()) note("JQ_PROD write got SLVERR");
    prod_txn_.reset();
    submit_wait_ = tb_.rng.below(mix_.host_delay + 1);
  }
  if (cons_txn_ && cons_txn_->done) {
    const uint16_t cons = static_cast<uint16_t>(cons_txn_->rdata[0]);
    if (static_cast<uint16_t>(cons - cons_seen_) > static_cast<uint16_t>(next_ - cons_seen_)) {
      note("JQ_CONS reads " + std::to_string(cons) + ", behind " + std::to_string(cons_seen_) + " or past JQ_PROD " +
           std::to_string(next_));
    }
    cons_seen_ = cons;
    cons_txn_.reset();
  }
  if (submit_wait_ > 0) {
    --submit_wait_;
  } else if (!held_ && !prod_txn_ && counts.submitted < target_) {
    if (static_cast<uint16_t>(next_ - cons_seen_) + mix_.batch_max > (1u << mix_.jq_log2) && !cons_txn_) {
      cons_txn_ = tb_.host.read(jobreg::kJqCons, 1);
    }
    submit_batch();
    if (!prod_txn_) submit_wait_ = 1 + tb_.rng.below(mix_.host_delay + 1);
  }

  take_completions();

  if (tb_.cycle() > last_progress_ + kStallCycles) {
    fail("job stream: no completion taken for " + std::to_string(kStallCycles) + " cycles, " +
         std::to_string(jobs_.size()) + " jobs outstanding, JQ_PROD " + std::to_string(next_) + ", CQ head " +
         std::to_string(head_) + ", " + std::to_string(model_.jobs().size()) + " jobs read by the model, " +
         std::to_string(model_.in_flight()) + " in flight there, " + std::to_string(model_.ends_due()) +
         " ends due, JQ_CONS " + std::to_string(tb_.reg_read(jobreg::kJqCons)) + ", CQ_TAIL " +
         std::to_string(tb_.reg_read(jobreg::kCqTail)) + ", JOB_STATUS " + hex(tb_.reg_read(jobreg::kJobStatus), 5) +
         "; " + tb_.mem.stats());
  }
  if (!first_error.empty()) fail(first_error);
}

// One completion entry: the model's expected end, the result buffer, the bytes past the result
bool JobStream::consume(uint16_t index, bool on_irq) {
  const bmt::JobCompletion seen = model_.read_completion(index);
  if (seen.phase != model_.phase_of(index)) return false;
  bmt::JobEnd end;
  if (!model_.take_end(seen.index, &end)) {
    // The model ends a job when the program's descriptor commits, which can trail the entry
    if (entry_waiting_since_ == 0) entry_waiting_since_ = tb_.cycle();
    if (tb_.cycle() > entry_waiting_since_ + kEntryPatience) {
      fail("completion " + std::to_string(index) + " names job " + std::to_string(seen.index) + " (status " +
           hex(seen.status, 2) + "), which the model has not ended");
    }
    return false;
  }
  entry_waiting_since_ = 0;
  bmt::JobCompletion expected = end.completion;
  expected.phase = model_.phase_of(index);
  const std::string difference = bmt::JobModel::compare(seen, expected);
  check(difference.empty(), "completion entry " + std::to_string(index) + ": " + difference);
  auto found = jobs_.find(seen.index);
  check(found != jobs_.end(), "completion for job " + std::to_string(seen.index) + ", which the host has no record of");
  const HostJob& host = found->second;

  // Result bytes, except in blocks that answered the writes with an error, and nothing written past them
  const uint64_t result_addr = kResultBase + kBufferBytes * host.buffer;
  const auto bytes = tb_.mem.read(result_addr, host.alloc);
  for (uint32_t at = 0; at < host.alloc; ++at) {
    const bool kept = at < end.written.size();
    if (kept && tb_.mem.write_response(result_addr + at) != kMemOkay) continue;
    const uint8_t want = kept ? end.written[at] : kUnwritten;
    check(bytes[at] == want, "result buffer of job " + std::to_string(seen.index) + " at byte " + std::to_string(at) +
                                 " holds " + hex(bytes[at], 2) + ", expected " + hex(want, 2) + " (" +
                                 std::to_string(end.written.size()) + " result bytes)");
  }

  const uint8_t status = seen.status;
  if (status & bmt::JobModel::kNoResult) ++counts.no_result;
  if (!(status & (bmt::JobModel::kNoResult | bmt::JobModel::kDescError | bmt::JobModel::kMalformed))) ++counts.with_result;
  if (status & bmt::JobModel::kDescError) ++counts.desc_error, desc_error_seen_ = true;
  if (status & bmt::JobModel::kMalformed) ++counts.malformed, malformed_seen_ = true;
  if (status & bmt::JobModel::kReadError) ++counts.read_error, read_error_seen_ = true;
  if (status & bmt::JobModel::kWriteError) ++counts.write_error, write_error_seen_ = true;
  if (status & bmt::JobModel::kOverflow) ++counts.overflow;
  counts.bytes_out += seen.bytes;
  ++counts.completed;
  ++(on_irq ? counts.taken_on_irq : counts.taken_by_poll);
  completion_cycles.push_back(tb_.cycle());
  remove_ranges(host);
  free_buffers_.push_back(host.buffer);
  jobs_.erase(found);
  last_progress_ = tb_.cycle();
  return true;
}

void JobStream::write_head() {
  if (head_txn_ || head_written_ == head_) return;
  head_written_ = head_;
  head_txn_ = tb_.host.write(jobreg::kCqHead, {head_}, {0xFF});
}

// Rounds of taking completions: on the interrupt (clear the cause, read CQ_TAIL, take up to it)
// or by polling the phase bit of the next entry, each after a random host delay
void JobStream::take_completions() {
  if (head_txn_ && head_txn_->done) {
    if (!head_txn_->all_okay()) note("CQ_HEAD write got SLVERR");
    head_txn_.reset();
  }
  if (take_wait_ > 0) {
    --take_wait_;
    return;
  }
  if (held_ && (take_ == Take::kIdle || take_ == Take::kIrqWait || take_ == Take::kPoll)) return;
  switch (take_) {
    case Take::kIdle:
      if (tb_.rng.percent(mix_.irq_pct)) {
        take_ = Take::kIrqWait;
        ++counts.irq_rounds;
      } else {
        take_ = Take::kPoll;
        ++counts.poll_rounds;
      }
      break;
    case Take::kIrqWait:
      if (jobs_.empty()) {
        take_ = Take::kIdle;
        break;
      }
      if (!tb_.out.irq) break;
      take_txn_ = tb_.host.write(reg::kIrqStatus, {jobreg::kCauseJobDone}, {0xFF});
      take_ = Take::kIrqClear;
      break;
    case Take::kIrqClear:
      if (!take_txn_->done) break;
      if (!take_txn_->all_okay()) note("IRQ_STATUS write got SLVERR");
      take_txn_ = tb_.host.read(jobreg::kCqTail, 1);
      take_ = Take::kIrqTail;
      break;
    case Take::kIrqTail: {
      if (!take_txn_->done) break;
      const uint16_t tail = static_cast<uint16_t>(take_txn_->rdata[0]);
      take_txn_.reset();
      // Polling can take an entry once its bytes are written, before CQ_TAIL counts it
      const uint32_t entries = 1u << mix_.cq_log2;
      const bool ahead = static_cast<uint16_t>(tail - head_) <= entries;
      const bool behind = static_cast<uint16_t>(head_ - tail) <= entries;
      if (!ahead && !behind) {
        note("CQ_TAIL reads " + std::to_string(tail) + " with the host at " + std::to_string(head_));
      }
      tail_seen_ = ahead ? tail : head_;
      take_ = Take::kDrain;
      break;
    }
    case Take::kDrain:
      // Every entry up to the tail read must carry the phase of its pass
      while (head_ != tail_seen_) {
        if (!consume(head_, true)) {
          if (entry_waiting_since_ == 0) {
            note("completion entry " + std::to_string(head_) + " below CQ_TAIL " + std::to_string(tail_seen_) +
                 " has phase " + std::to_string(model_.read_completion(head_).phase));
          }
          return;
        }
        ++head_;
      }
      write_head();
      take_ = Take::kIdle;
      take_wait_ = tb_.rng.below(mix_.host_delay + 1);
      break;
    case Take::kPoll: {
      unsigned taken = 0;
      const unsigned most = 1 + tb_.rng.below(16);
      while (taken < most && consume(head_, false)) {
        ++head_;
        ++taken;
      }
      if (taken == 0) {
        take_wait_ = tb_.rng.below(8);
        break;
      }
      write_head();
      take_ = Take::kIdle;
      take_wait_ = tb_.rng.below(mix_.host_delay + 1);
      break;
    }
  }
}

// Jobs in flight are dropped by the reset, with their completions, and the rings start from zero
void JobStream::restart_after_reset(bool block) {
  if (block) {
    desc_error_seen_ = malformed_seen_ = read_error_seen_ = write_error_seen_ = false;
    counts.cq_write_errors_before_block_reset += counts.cq_write_errors;
    counts.cq_write_errors = 0;
    strays_base_ = model_.strays();
  }
  counts.dropped_by_reset += jobs_.size();
  counts.submitted -= jobs_.size();
  for (const auto& job : jobs_) {
    remove_ranges(job.second);
    free_buffers_.push_back(job.second.buffer);
  }
  jobs_.clear();
  tb_.mem.expect_idle = false;
  model_.reset();
  job_beats().clear();
  next_ = cons_seen_ = head_ = head_written_ = tail_seen_ = 0;
  prod_txn_.reset();
  cons_txn_.reset();
  head_txn_.reset();
  take_txn_.reset();
  take_ = Take::kIdle;
  take_wait_ = submit_wait_ = 0;
  entry_waiting_since_ = 0;
  start();
}

void JobStream::completion_write_error() {
  const uint64_t stop = tb_.cycle() + 200000;
  while (!drained()) {
    check(tb_.cycle() < stop, "job stream: jobs still outstanding before the completion write error");
    step();
    tb_.tick();
  }
  // CQ_TAIL can trail entries already taken by polling; wait until it reaches the host
  while (tb_.reg_read(jobreg::kCqTail) != head_) {
    check(tb_.cycle() < stop, "CQ_TAIL never reached the host's " + std::to_string(head_));
  }
  const uint64_t entry = model_.completion_addr(head_);
  const MemErrorRange range{entry & ~(kBlockBytes - 1), (entry & ~(kBlockBytes - 1)) + kBlockBytes - 1, kMemSlverr,
                            false, true};
  tb_.mem.error_ranges.push_back(range);
  const bmt::JobCompletion before = model_.read_completion(head_);
  const uint64_t saved_target = target_;
  target_ = counts.submitted + 1;
  const uint16_t job = next_;
  submit_wait_ = 0;
  while (counts.submitted < target_ || prod_txn_) {
    check(tb_.cycle() < stop, "job stream: the job of the completion write error was not submitted");
    step();
    tb_.tick();
  }
  while (tb_.reg_read(jobreg::kCqTail) == head_) {
    check(tb_.cycle() < stop, "CQ_TAIL did not move after a completion write with an error response");
  }
  const bmt::JobCompletion after = model_.read_completion(head_);
  check(after.phase == before.phase && after.meta == before.meta,
        "the completion entry whose write got an error response was written");

  // Mark the lost entry as taken, so that its stale phase is not read as new on the next pass
  const uint64_t word = tb_.mem.read_byte(entry + 15);
  tb_.mem.write_byte(entry + 15, static_cast<uint8_t>((word & 0x7F) | (model_.phase_of(head_) ? 0x80 : 0)));
  const uint64_t sticky = tb_.reg_read(jobreg::kJobStatus);
  check(sticky & jobreg::kCqWriteError, "JOB_STATUS " + hex(sticky, 2) + " lacks CQ_WRITE_ERROR after a failed completion write");

  // The lost entry still ends the job in the model
  bmt::JobEnd end;
  const uint64_t wait_model = tb_.cycle() + kEntryPatience;
  while (!model_.take_end(job, &end)) {
    check(tb_.cycle() < wait_model, "job " + std::to_string(job) + " ended in the design but not in the model");
    tb_.tick();
  }
  auto found = jobs_.find(job);
  remove_ranges(found->second);
  free_buffers_.push_back(found->second.buffer);
  jobs_.erase(found);
  ++counts.completed;
  ++counts.cq_write_errors;
  auto& ranges = tb_.mem.error_ranges;
  ranges.erase(std::find_if(ranges.begin(), ranges.end(), [&](const MemErrorRange& other) { return same_range(other, range); }));
  ++head_;
  write_head();
  target_ = saved_target;
  last_progress_ = tb_.cycle();
}

uint64_t JobStream::expected_sticky() const {
  uint64_t sticky = 0;
  if (desc_error_seen_) sticky |= jobreg::kDescError;
  if (malformed_seen_) sticky |= jobreg::kMalformed;
  if (read_error_seen_) sticky |= jobreg::kReadError;
  if (write_error_seen_) sticky |= jobreg::kWriteError;
  if (counts.cq_write_errors) sticky |= jobreg::kCqWriteError;
  if (model_.strays() > strays_base_) sticky |= jobreg::kStray;
  return sticky;
}

void JobStream::final_checks() {
  check(model_.in_flight() == 0, std::to_string(model_.in_flight()) + " jobs still in flight in the model at the end");
  check(model_.ends_due() == 0, std::to_string(model_.ends_due()) + " jobs ended in the model without a completion");
  const uint64_t sticky = tb_.reg_read(jobreg::kJobStatus) & jobreg::kStickyMask;
  check(sticky == expected_sticky(), "JOB_STATUS sticky bits " + hex(sticky, 2) + ", expected " +
                                         hex(expected_sticky(), 2) +
                                         (model_.strays() ? " (model strays, last: " + model_.last_stray() + ")" : ""));
  const uint64_t causes = tb_.reg_read(reg::kIrqStatus);
  check(((causes & jobreg::kCauseDmaError) != 0) == (sticky != 0 || tb_.model.dma_error_raised()),
        "IRQ_STATUS " + hex(causes, 2) + " DMA error cause with JOB_STATUS " + hex(sticky, 2));
}

void JobStream::cover_checks() const {
  auto need = [](bool hit, const std::string& what) { check(hit, "cover point not reached: " + what); };
  const uint64_t jobs = counts.completed + counts.dropped_by_reset;
  need(jobs >= 2ull << mix_.jq_log2, "the job ring wrapped twice");
  need(counts.completed >= 2ull << mix_.cq_log2, "the completion ring wrapped twice");
  need(counts.producer_writes_reading > 0, "a producer index write while descriptor reads were outstanding");
  if (mix_.irq_pct > 0) need(counts.taken_on_irq > 0, "a completion taken on the interrupt");
  if (mix_.irq_pct < 100) need(counts.taken_by_poll > 0, "a completion taken by polling the phase bit");
  if (mix_.fixed_length == 0) {
    need(counts.shortest <= 80 && counts.longest == mix_.max_length, "jobs of 64 to 80 bytes and of 9,216 bytes");
  }
  if (mix_.drop_pct) need(counts.no_result > 0, "a job ended with NO_RESULT");
  if (mix_.double_pct || mix_.wrong_generation_pct) need(model_.strays() > 0, "a stray result");
  if (mix_.desc_error_pct) need(counts.desc_error > 0, "an error response on a descriptor read");
  if (mix_.malformed_pct) need(counts.malformed > 0, "a malformed descriptor");
  if (mix_.read_error_pct) need(counts.read_error > 0, "an error response on a packet read");
  if (mix_.write_error_pct) need(counts.write_error > 0, "an error response on a result write");
  if (mix_.overflow_pct) need(counts.overflow > 0, "a result longer than its buffer");
}

std::string JobStream::summary() const {
  std::ostringstream text;
  text << counts.completed << " jobs completed (" << counts.with_result << " with a result, " << counts.no_result
       << " NO_RESULT, " << counts.desc_error << " DESC_ERROR, " << counts.malformed << " MALFORMED, "
       << counts.read_error << " READ_ERROR, " << counts.write_error << " WRITE_ERROR, " << counts.overflow
       << " OVERFLOW, " << counts.cq_write_errors << " lost to a completion write error), " << counts.dropped_by_reset
       << " dropped by resets, " << model_.strays() << " stray results; " << counts.taken_on_irq << " taken on the interrupt in "
       << counts.irq_rounds << " rounds, " << counts.taken_by_poll << " by polling in " << counts.poll_rounds
       << " rounds; " << counts.producer_writes << " producer writes, " << counts.producer_writes_reading
       << " while descriptor reads were outstanding; " << counts.bytes_in << " bytes in, " << counts.bytes_out
       << " out; jobs of " << counts.shortest << " to " << counts.longest << " bytes";
  return text.str();
}

}  // namespace bmt_tb
