// Job DMA and interrupt scenarios

#include "bmt_job_scenarios.h"

#include <algorithm>
#include <iostream>
#include <map>
#include <memory>

#include "bmt_dma_host.h"
#include "bmt_job_beats.h"
#include "bmt_job_host.h"
#include "bmt_model_job.h"
#include "bmt_model_pktq.h"
#include "bmt_reset_scenarios.h"
#include "bmt_scenarios.h"
#include "bmt_window_scenarios.h"

namespace bmt_tb {

namespace {

using namespace jobreg;

// Host memory of the tests
constexpr uint64_t kRingBase = 0x0000004000000000ull;
constexpr uint64_t kCplBase = 0x0000004000100000ull;
constexpr uint64_t kPacketBase = 0x0000004100000000ull;
constexpr uint64_t kResultBase = 0x0000004200000000ull;

// The host side of the job rings: descriptors into host memory, registers, completions checked
class JobHost {
 public:
  explicit JobHost(Testbench& tb)
      : tb_(tb),
        model_([&tb](uint64_t addr) { return tb.mem.read_byte(addr); },
               [&tb](uint64_t addr, bool write) { return write ? tb.mem.write_response(addr) : tb.mem.read_response(addr); }) {
    tb.mem.expect_idle = false;
    tb.model.packet_queue().record_releases = true;
    for (unsigned id = kIdResult; id <= kIdPacket; ++id) tb.mem.shared_ids |= 1ull << id;
  }

  void setup(unsigned jq_log2, unsigned cq_log2) {
    jq_log2_ = jq_log2;
    tb_.reg_write(kJqBase, kRingBase);
    tb_.reg_write(kJqSize, jq_log2);
    tb_.reg_write(kCqBase, kCplBase);
    tb_.reg_write(kCqSize, cq_log2);
    tb_.reg_write(kJobCtrl, kEnable);
    model_.configure(kRingBase, jq_log2, kCplBase, cq_log2);
  }

  // A descriptor at the next ring index; kind 0 runs, 1 is malformed, 2 fails its descriptor read,
  // 3 runs with an error response on the first beat of its packet
  void add(unsigned kind, uint32_t length, const std::vector<uint8_t>* contents = nullptr) {
    const uint64_t entry = kRingBase + 64ull * (next_ & ((1u << jq_log2_) - 1));
    const uint64_t serial = serial_++;
    uint64_t packet = kPacketBase + serial * 0x4000;
    if (kind == 1) packet += 8 * (1 + tb_.rng.below(7));
    write_host64(tb_.mem, entry, packet);
    write_host64(tb_.mem, entry + 8, kResultBase + serial * 0x4000);
    write_host64(tb_.mem, entry + 16, length | (uint64_t(length + 64) << 16));
    write_host64(tb_.mem, entry + 24, tb_.rng.next() & ~0xFFFFull);
    std::vector<uint8_t> bytes(length);
    for (auto& byte : bytes) byte = static_cast<uint8_t>(tb_.rng.next());
    if (contents) bytes = *contents;
    tb_.mem.fill(packet, bytes);
    if (kind == 2) tb_.mem.error_ranges.push_back({entry, entry + 63, kMemSlverr, true, false});
    if (kind == 3) tb_.mem.error_ranges.push_back({packet, packet + 63, kMemDecerr, true, false});
    ++next_;
  }

  void submit() {
    tb_.reg_write(kJqProd, next_);
    model_.producer(next_);
  }

  // The producer index write presented in this cycle, not waited for
  void submit_now() {
    model_.producer(next_);
    write_now(tb_, kJqProd, next_);
  }

  // Polls CQ_TAIL until count entries have arrived, and checks each against the model
  void expect_completions(uint16_t count, uint64_t limit = 20000) {
    const uint64_t stop = tb_.cycle() + limit;
    while (static_cast<uint16_t>(tb_.reg_read(kCqTail) - seen_) < count) {
      check(tb_.cycle() < stop, "job completions: " + std::to_string(static_cast<uint16_t>(tb_.reg_read(kCqTail) - seen_)) +
                                    " of " + std::to_string(count) + " arrived within " + std::to_string(limit) +
                                    " cycles");
      tb_.tick(8);
    }
    for (uint16_t k = 0; k < count; ++k, ++seen_) {
      bmt::JobCompletion seen = model_.read_completion(seen_);
      bmt::JobEnd end;
      check(model_.take_end(seen.index, &end), "completion " + std::to_string(seen_) + " names job " +
                                                   std::to_string(seen.index) + ", which the model has not ended");
      bmt::JobCompletion expected = end.completion;
      expected.phase = model_.phase_of(seen_);
      std::string difference = bmt::JobModel::compare(seen, expected);
      check(difference.empty(), difference);
    }
    tb_.reg_write(kCqHead, seen_);
  }

  // The job DMA handed a frame's first or last beat to its port: the model's
  // packet queue takes the job's packet as the frame, with the tag the design chose
  std::string beat(const JobBeat& beat, uint64_t cycle) {
    if (beat.first) {
      const size_t number = model_.frames_taken();
      std::string error = model_.take_frame(beat.user, cycle);
      if (!error.empty()) return error;
      const bmt::JobRecord& job = *model_.frame_job(number);
      bmt::IngressFrame frame;
      frame.bytes = model_.packet_bytes(job);
      frame.meta = job.meta | (beat.user & bmt::JobModel::kTagMask);
      frame.error = job.read_error;
      std::string refusal = tb_.model.packet_queue().arrive(frame, cycle);
      if (!refusal.empty()) return refusal;
    }
    if (beat.last) tb_.model.packet_queue().finish(cycle);
    return "";
  }
  size_t frames_seen() const { return model_.frames_taken(); }

  // The probe's beats of the cycle into the models, keeping the first error
  void take_beats() {
    while (!job_beats().empty()) {
      std::string error = beat(job_beats().front(), tb_.cycle() - 1);
      job_beats().pop_front();
      if (feed_error.empty() && !error.empty()) feed_error = error + " at cycle " + std::to_string(tb_.cycle());
    }
  }

  // Frames counted so far, taken before a producer write
  struct FrameMark {
    size_t seen;
    size_t arrived;
  };
  FrameMark frame_mark() const { return {frames_seen(), tb_.model.packet_queue().frames_arrived()}; }

  // Every frame of count more jobs in the ring
  void wait_frames(unsigned count, const FrameMark& from) {
    const uint64_t stop = tb_.cycle() + 40000;
    while (frames_seen() < from.seen + count || tb_.model.packet_queue().frames_arrived() < from.arrived + count) {
      check(tb_.cycle() < stop, std::to_string(frames_seen() - from.seen) + " of " + std::to_string(count) +
                                    " job frames arrived");
      check(feed_error.empty(), feed_error);
      tb_.tick();
    }
  }

  std::string feed_error;

  // Completions of jobs that ran, against the results the model expects, and the result buffers
  void expect_results(uint16_t count, uint64_t limit = 40000) {
    const uint64_t stop = tb_.cycle() + limit;
    while (static_cast<uint16_t>(tb_.reg_read(kCqTail) - seen_) < count) {
      check(tb_.cycle() < stop, "job completions: " + std::to_string(static_cast<uint16_t>(tb_.reg_read(kCqTail) - seen_)) +
                                    " of " + std::to_string(count) + " arrived");
      tb_.tick(8);
    }
    // The model makes a job's egress frame when the program's push commits, before the result is written
    feed_job_model(tb_.model.packet_queue(), model_);
    for (uint16_t k = 0; k < count; ++k) take_result_entry();
    check(model_.strays() == 0, "the model dropped a stray result: " + model_.last_stray());
    tb_.reg_write(kCqHead, seen_);
  }

  // The next completion entry and its result buffer against the model's end of its job
  void take_result_entry() {
    const bmt::JobCompletion seen = model_.read_completion(seen_);
    bmt::JobEnd end;
    check(model_.take_end(seen.index, &end), "completion " + std::to_string(seen_) + " names job " +
                                                 std::to_string(seen.index) + ", which has no end in the model");
    bmt::JobCompletion expected = end.completion;
    expected.phase = model_.phase_of(seen_);
    std::string difference = bmt::JobModel::compare(seen, expected);
    check(difference.empty(), difference);
    const auto written = tb_.mem.read(end.address, end.written.size());
    check(written == end.written, "result buffer of job " + std::to_string(seen.index) +
                                      " differs from the model's egress frame");
    ++seen_;
  }

  // The completion ring was left full while every job ended: the entries that fit arrive,
  // the others are dropped with CQ_FULL set and CQ_TAIL held, every result is still written,
  // and once CQ_HEAD moves the ring takes entries again with the next phase
  void expect_results_past_full(uint64_t limit = 40000) {
    const uint16_t room = static_cast<uint16_t>(1u << model_.cq_log2());
    const uint16_t total = next_;
    check(total > room, "testbench: the completion ring holds every job, so it cannot fill");
    const uint64_t stop = tb_.cycle() + limit;
    while ((tb_.reg_read(kJobStatus) & kBusy) || static_cast<uint16_t>(tb_.reg_read(kCqTail) - seen_) < room) {
      check(tb_.cycle() < stop, "jobs still in flight or completion ring not full after " + std::to_string(limit) +
                                    " cycles: CQ_TAIL " + std::to_string(tb_.reg_read(kCqTail)));
      tb_.tick(8);
    }
    tb_.tick(200);
    const uint16_t tail = static_cast<uint16_t>(tb_.reg_read(kCqTail));
    check(tail == static_cast<uint16_t>(seen_ + room), "CQ_TAIL reads " + std::to_string(tail) + " with " +
                                                           std::to_string(room) + " entries unread from " +
                                                           std::to_string(seen_));
    const uint64_t sticky = tb_.reg_read(kJobStatus) & kStickyMask;
    check(sticky & kCqFull, "JOB_STATUS " + hex(sticky, 2) + " lacks CQ_FULL after dropped completions");
    check(tb_.reg_read(reg::kIrqStatus) & kCauseDmaError, "a dropped completion did not raise the DMA error cause");

    // Entries in the ring, then the ends the ring had no room for
    feed_job_model(tb_.model.packet_queue(), model_);
    const uint16_t first = seen_;
    for (uint16_t k = 0; k < room; ++k) take_result_entry();
    unsigned dropped = 0;
    for (uint16_t index = 0; index < total; ++index) {
      bmt::JobEnd end;
      if (!model_.take_end(index, &end)) continue;
      ++dropped;
      check(tb_.mem.read(end.address, end.written.size()) == end.written,
            "result buffer of job " + std::to_string(index) + ", whose completion was dropped, differs from the model");
    }
    check(dropped == static_cast<unsigned>(total - room), std::to_string(dropped) + " completions dropped, expected " +
                                                              std::to_string(total - room));
    check(model_.ends_due() == 0, "jobs ended twice or outside the ring");
    check(model_.strays() == 0, "the model dropped a stray result: " + model_.last_stray());

    // The ring's first entry again holds the first pass's phase
    check(model_.read_completion(first).phase == model_.phase_of(first), "an entry was written past the full ring");
    std::cout << "  completion ring of " << room << " entries: " << room << " taken, " << dropped << " dropped"
              << std::endl;

    // The ring takes entries again once CQ_HEAD moves
    tb_.reg_write(kCqHead, seen_);
    tb_.reg_write(kJobStatus, kStickyMask);
    tb_.reg_write(reg::kIrqStatus, kCauseDmaError | kCauseJobDone);
    add(1, 64);
    add(1, 128);
    submit();
    expect_completions(2);
    const uint64_t after = tb_.reg_read(kJobStatus) & kStickyMask;
    check(after == kMalformed, "JOB_STATUS " + hex(after, 2) + " after two malformed jobs into a ring with room");
    tb_.reg_write(kJobStatus, kStickyMask);
    tb_.reg_write(reg::kIrqStatus, kCauseDmaError);
  }

  // Jobs dropped by a reset: the indices start again from zero
  void restart() {
    next_ = 0;
    seen_ = 0;
    model_.reset();
    tb_.mem.error_ranges.clear();
  }

  const bmt::JobModel& model() const { return model_; }

 private:
  Testbench& tb_;
  bmt::JobModel model_;
  unsigned jq_log2_ = 4;
  uint16_t next_ = 0;
  uint16_t seen_ = 0;
  uint64_t serial_ = 0;
};

}  // namespace

void check_each_cause(Testbench& tb, uint64_t causes, const std::string& when) {
  for (unsigned cause = 0; cause < 6; ++cause) {
    tb.reg_write(reg::kIrqEnable, 1ull << cause);
    tb.tick(2);
    check(tb.out.irq == ((causes >> cause) & 1), when + ": irq is " + std::to_string(tb.out.irq) +
                                                   " with only the enable of cause " + std::to_string(cause) +
                                                   " and IRQ_STATUS " + hex(causes, 2));
    tb.reg_write(reg::kIrqEnable, 0x3F & ~(1ull << cause));
    tb.tick(2);
    check(tb.out.irq == ((causes & 0x3F & ~(1ull << cause)) != 0),
          when + ": irq is " + std::to_string(tb.out.irq) + " with every enable but that of cause " +
              std::to_string(cause) + " and IRQ_STATUS " + hex(causes, 2));
  }
  tb.reg_write(reg::kIrqEnable, 0);
}

void scenario_job_regs(Testbench& tb, const Program&) {
  tb.block_reset();
  struct Field {
    uint16_t addr;
    uint64_t mask;
  };
  const Field fields[] = {{kJqBase, ~0x3Full}, {kJqSize, 0xF},  {kJqProd, 0xFFFF}, {kCqBase, ~0x3Full},
                          {kCqSize, 0xF},      {kCqHead, 0xFFFF}, {kJobCtrl, 0x1}};
  for (const auto& field : fields) {
    uint8_t resp = 0;
    const uint64_t written = tb.rng.next() & field.mask & (field.addr == kJobCtrl ? 0 : ~0ull);
    tb.reg_write(field.addr, written, 0xFF, &resp);
    const uint64_t read = tb.reg_read(field.addr, &resp);
    if (kLookasideBuild) {
      check(resp == 0, "job register " + hex(field.addr, 4) + " answered " + std::to_string(resp));
      check((read & field.mask) == written, "job register " + hex(field.addr, 4) + " reads " + hex(read) +
                                                " after writing " + hex(written));
    } else {
      check(resp == kRespSlvErr && read == 0, "job register " + hex(field.addr, 4) + " in the inline build answered " +
                                                  std::to_string(resp) + " with " + hex(read));
    }
  }
  for (uint16_t addr : {kJqCons, kCqTail}) {
    uint8_t resp = 0;
    tb.reg_write(addr, 0x1234, 0xFF, &resp);
    check(resp == kRespSlvErr, "write to read-only " + hex(addr, 4) + " answered " + std::to_string(resp));
    const uint64_t read = tb.reg_read(addr, &resp);
    check(read == 0, "read-only " + hex(addr, 4) + " reads " + hex(read) + " with no job");
    check(resp == (kLookasideBuild ? 0 : kRespSlvErr), "read of " + hex(addr, 4) + " answered " + std::to_string(resp));
  }
  uint8_t resp = 0;
  const uint64_t status = tb.reg_read(kJobStatus, &resp);
  check(status == 0, "JOB_STATUS reads " + hex(status) + " after reset");
}

void scenario_job_host(Testbench& tb, const Program&) {
  check(kLookasideBuild, "the job scenario needs the lookaside build");
  tb.block_reset();
  // Even seeds answer slowly, with latencies up to 300 cycles
  tb.mem.profile = MemProfile::named(tb.options.seed % 2 ? "random" : "slow");
  JobHost jobs(tb);
  jobs.setup(4, 3);

  // Malformed jobs and a failed descriptor with every interrupt enable off
  tb.reg_write(reg::kIrqEnable, 0);
  for (unsigned k = 0; k < 6; ++k) jobs.add(k % 3 == 2 ? 2 : 1, 64 + 37 * k);
  jobs.submit();
  jobs.expect_completions(6);
  tb.tick(20);
  check(!tb.out.irq, "irq high with every enable off");
  uint64_t causes = tb.reg_read(reg::kIrqStatus);
  check((causes & (kCauseDmaError | kCauseJobDone)) == (kCauseDmaError | kCauseJobDone),
        "IRQ_STATUS " + hex(causes, 2) + " lacks the DMA error or job completion cause");
  const uint64_t sticky = tb.reg_read(kJobStatus) & kStickyMask;
  check(sticky == (kDescError | kMalformed), "JOB_STATUS sticky bits " + hex(sticky, 2));
  check_each_cause(tb, causes, "after malformed jobs");

  // Each cause cleared alone
  tb.reg_write(reg::kIrqEnable, kCauseDmaError | kCauseJobDone);
  tb.reg_write(reg::kIrqStatus, kCauseJobDone);
  tb.tick(2);
  check(tb.out.irq, "irq low with the DMA error cause still set");
  tb.reg_write(reg::kIrqStatus, kCauseDmaError);
  tb.reg_write(kJobStatus, kStickyMask);
  tb.tick(2);
  check(!tb.out.irq, "irq high after clearing both job causes");
  check((tb.reg_read(kJobStatus) & kStickyMask) == 0, "JOB_STATUS sticky bits stay after writing ones");

  // Jobs that reach the program stay in flight, since no program takes them
  for (unsigned k = 0; k < 5; ++k) jobs.add(0, 100 + 300 * k);
  jobs.submit();
  tb.tick(400);
  check(tb.reg_read(kJobStatus) & kBusy, "JOB_STATUS.BUSY clear with jobs in flight");

  // Core reset with jobs in flight, then a producer index write in the first cycle after it
  core_reset_wait(tb);
  auto saved = tb.host.backpressure;
  tb.host.backpressure.valid_gap_pct = 0;
  auto first = tb.host.write(kJqProd, {0}, {0xFF});
  tb.host.backpressure = saved;
  tb.wait(first, "JQ_PROD write in the first cycle after the core reset");
  check(first->all_okay(), "JQ_PROD write right after the core reset got SLVERR");
  for (uint16_t addr : {kJqProd, kJqCons, kCqHead, kCqTail, kJobCtrl}) {
    check(tb.reg_read(addr) == 0, "register " + hex(addr, 4) + " not zero after a core reset");
  }
  check(tb.reg_read(kJqBase) == kRingBase, "JQ_BASE changed by a core reset");
  jobs.restart();
  jobs.setup(4, 3);
  for (unsigned k = 0; k < 4; ++k) jobs.add(1 + k % 2, 80);
  jobs.submit();
  jobs.expect_completions(4);

  // rst_n with jobs in flight, the memory slave reset with it, then the rings again
  for (unsigned k = 0; k < 5; ++k) jobs.add(0, 500 + 400 * k);
  jobs.submit();
  tb.tick(60);
  tb.block_reset();
  jobs.restart();
  jobs.setup(4, 3);
  for (unsigned k = 0; k < 4; ++k) jobs.add(1 + k % 2, 80);
  jobs.submit();
  jobs.expect_completions(4);
  std::cout << "  " << tb.mem.stats() << std::endl;
}

namespace {

// ";! mem_ready_pct AW W AR", ";! mem_resp_pct R B" and ";! mem_latency MIN MAX"
// change the memory's channel behaviour from the profile of the seed
void apply_memory_directives(Testbench& tb, const Program& program) {
  const auto ready = program.directive("mem_ready_pct");
  if (!ready.empty()) {
    check(ready.size() == 3, "testbench: ;! mem_ready_pct needs AW, W and AR");
    tb.mem.profile.awready_pct = static_cast<unsigned>(parse_number(ready[0]));
    tb.mem.profile.wready_pct = static_cast<unsigned>(parse_number(ready[1]));
    tb.mem.profile.arready_pct = static_cast<unsigned>(parse_number(ready[2]));
  }
  const auto resp = program.directive("mem_resp_pct");
  if (!resp.empty()) {
    check(resp.size() == 2, "testbench: ;! mem_resp_pct needs R and B");
    tb.mem.profile.rvalid_pct = static_cast<unsigned>(parse_number(resp[0]));
    tb.mem.profile.bvalid_pct = static_cast<unsigned>(parse_number(resp[1]));
  }
  const auto latency = program.directive("mem_latency");
  if (!latency.empty()) {
    check(latency.size() == 2, "testbench: ;! mem_latency needs MIN and MAX");
    tb.mem.profile.latency_min = static_cast<unsigned>(parse_number(latency[0]));
    tb.mem.profile.latency_max = static_cast<unsigned>(parse_number(latency[1]));
  }
}

// Design and model loaded with the program, frames taken without an FCS
void load_job_program(Testbench& tb, const Program& program) {
  tb.block_reset();
  tb.setup(program);
  tb.model.packet_queue().frames_carry_fcs = false;
  tb.streams.model = nullptr;
  job_beats().clear();
}

// A program without end halted by the host, and its state compared with the model
void halt_and_compare(Testbench& tb) {
  tb.halt();
  tb.wait_halted(20000);
  tb.tick(4);
  std::string pending = tb.lockstep.undrained();
  check(pending.empty(), "register writes expected but never seen:" + pending);
  tb.compare_debug_state();
}

void run_job_program(Testbench& tb, const Program& program, bool errors, bool forward = false) {
  check(kLookasideBuild, "the job program scenario needs the lookaside build");
  load_job_program(tb, program);
  JobHost jobs(tb);
  HostWrites writes(tb, program);
  tb.on_tick = [&] {
    jobs.take_beats();
    writes.tick();
  };
  // Odd seeds take the random memory profile, even seeds the slow one; with
  // errors, every fifth job fails a packet beat and a job that does not run follows every sixth
  tb.mem.profile = MemProfile::named(tb.options.seed % 2 ? "random" : "slow");
  apply_memory_directives(tb, program);
  // ";! job_lengths L0 L1 ..." gives every job its length, in ring order
  const auto exact = program.directive("job_lengths");
  const unsigned count = exact.empty() ? static_cast<unsigned>(program.number("jobs", 16)) : static_cast<unsigned>(exact.size());
  const auto lengths = program.directive("job_length");
  check(lengths.empty() || lengths.size() == 2, "testbench: ;! job_length needs the shortest and longest length");
  check(lengths.empty() || exact.empty(), "testbench: ;! job_length and ;! job_lengths exclude each other");
  const uint32_t shortest = lengths.empty() ? 1 : static_cast<uint32_t>(parse_number(lengths[0]));
  const uint32_t longest = lengths.empty() ? 1500 : static_cast<uint32_t>(parse_number(lengths[1]));
  const unsigned cq_log2 = static_cast<unsigned>(program.number("cq_log2", 5));
  unsigned extra = 0;
  jobs.setup(count > 32 ? 7 : 5, cq_log2);
  for (unsigned k = 0; k < count; ++k) {
    if (forward) {
      const std::vector<uint8_t> frame = ipv4_frame(tb.rng, 64 + static_cast<uint32_t>(tb.rng.below(1437)), 64);
      jobs.add(0, static_cast<uint32_t>(frame.size()), &frame);
      continue;
    }
    const uint32_t length = exact.empty() ? shortest + static_cast<uint32_t>(tb.rng.below(longest - shortest + 1))
                                          : static_cast<uint32_t>(parse_number(exact[k]));
    jobs.add(errors && k % 5 == 4 ? 3 : 0, length);
    if (errors && k % 6 == 5) {
      jobs.add(1 + extra % 2, 100);
      ++extra;
    }
  }
  const auto mark = jobs.frame_mark();

  // Every frame in the ring before the program pops them, unless ";! job_start early"
  // runs the program first, so that it meets each frame at its first beat
  const auto start = program.directive("job_start");
  check(start.empty() || start[0] == "early", "testbench: ;! job_start takes early");
  if (start.empty()) {
    jobs.submit();
    jobs.wait_frames(count, mark);
    tb.tick(200);
    tb.run();
  } else {
    tb.run();
    jobs.submit();
  }
  // The forwarding program runs until the host halts it, once every result is in
  if (!forward) tb.wait_halted();
  writes.drain();
  if (count + extra > (1u << cq_log2)) {
    jobs.expect_results_past_full();
  } else {
    jobs.expect_results(static_cast<uint16_t>(count + extra));
  }
  if (forward) halt_and_compare(tb);
  check(jobs.feed_error.empty(), jobs.feed_error);

  // Job errors raise the DMA error cause, which the table DMA model does not know, so clear it here
  const uint64_t sticky = tb.reg_read(kJobStatus) & kStickyMask;
  const uint64_t sticky_expected = errors ? (kDescError | kMalformed | kReadError) : 0;
  check(sticky == sticky_expected, "JOB_STATUS sticky bits " + hex(sticky, 2) + ", expected " + hex(sticky_expected, 2));
  const uint64_t causes = tb.reg_read(reg::kIrqStatus);
  check(((causes & kCauseDmaError) != 0) == errors, "IRQ_STATUS " + hex(causes, 2) + " after jobs " +
                                                        (errors ? "with" : "without") + " errors");
  check(causes & kCauseJobDone, "IRQ_STATUS " + hex(causes, 2) + " lacks the job completion cause");
  tb.reg_write(kJobStatus, kStickyMask);
  tb.reg_write(reg::kIrqStatus, kCauseDmaError);

  // The job model has checked the job DMA's pages, so the table DMA's check at the end takes them as written
  const auto program_pages = tb.model.host_pages();
  for (uint64_t base : uses_dma(program.bundles) ? tb.mem.pages() : std::vector<uint64_t>{}) {
    if (std::find(program_pages.begin(), program_pages.end(), base) != program_pages.end()) continue;
    const auto bytes = tb.mem.read(base, MemSlave::kPageBytes);
    tb.model.write_host(base, bytes.data(), bytes.size());
  }
  if (!forward) tb.finish(program);
  tb.on_tick = nullptr;
  std::cout << "  " << count << " jobs sent back, " << tb.mem.stats() << std::endl;
}

}  // namespace

void scenario_job_program(Testbench& tb, const Program& program) { run_job_program(tb, program, false); }
void scenario_job_program_errors(Testbench& tb, const Program& program) { run_job_program(tb, program, true); }
void scenario_job_forward(Testbench& tb, const Program& program) { run_job_program(tb, program, false, true); }

// Jobs posted beyond what the ring and the job DMA hold while the program waits, then sent
// back while the memory holds its write responses and later its write data, and malformed
// jobs while it holds write addresses, every result and completion checked against the job model
void scenario_job_backlog(Testbench& tb, const Program& program) {
  check(kLookasideBuild, "the job backlog scenario needs the lookaside build");
  load_job_program(tb, program);
  JobHost jobs(tb);
  tb.on_tick = [&] { jobs.take_beats(); };
  tb.mem.profile = MemProfile::named("fast");
  const unsigned count = static_cast<unsigned>(program.number("jobs", 100));
  const uint32_t length = static_cast<uint32_t>(program.number("job_length", 4097));
  const unsigned short_count = static_cast<unsigned>(program.number("short_jobs", 24));
  const unsigned malformed_count = static_cast<unsigned>(program.number("malformed_jobs", 40));
  const uint64_t hold = static_cast<uint64_t>(program.number("hold_cycles", 3000));
  jobs.setup(8, 8);

  // Post every job and wait until no frame enters for a while: the ring has no room for a
  // largest frame, the packet buffer holds the next job and the descriptor buffer the jobs after it
  for (unsigned k = 0; k < count; ++k) jobs.add(0, length);
  jobs.submit();
  size_t entered = 0;
  const uint64_t stop = tb.cycle() + 40000;
  do {
    entered = jobs.frames_seen();
    tb.tick(1000);
    check(tb.cycle() < stop, "frames still entering the ring after 40000 cycles");
    check(jobs.feed_error.empty(), jobs.feed_error);
  } while (jobs.frames_seen() != entered);
  std::cout << "  " << entered << " of " << count << " jobs entered the ring before the program ran" << std::endl;
  check(entered + 34 < count, "testbench: too few jobs wait outside the ring to fill the descriptor buffer");

  // Send the jobs back with no write response for a while
  tb.mem.profile.bvalid_pct = 0;
  tb.run();
  tb.tick(hold);
  const unsigned held_writes = tb.mem.max_writes_outstanding;
  std::cout << "  write responses held for " << hold << " cycles: " << held_writes << " write bursts outstanding"
            << std::endl;
  check(held_writes > 32, "only " + std::to_string(held_writes) + " write bursts waited for their responses");
  tb.mem.profile.bvalid_pct = 100;
  jobs.expect_results(static_cast<uint16_t>(count), 400000);

  // Short jobs with no write data taken for a while, so that only write addresses pile up
  tb.mem.profile.wready_pct = 0;
  for (unsigned k = 0; k < short_count; ++k) jobs.add(0, 1 + static_cast<uint32_t>(tb.rng.below(64)));
  jobs.submit();
  tb.tick(hold);
  std::cout << "  write data held for " << hold << " cycles" << std::endl;
  tb.mem.profile.wready_pct = 100;
  jobs.expect_results(static_cast<uint16_t>(short_count), 100000);

  // Malformed jobs with no write address taken for a while, so that their completions wait
  // in the completion queue until it is full
  tb.mem.profile.awready_pct = 0;
  for (unsigned k = 0; k < malformed_count; ++k) jobs.add(1, 64);
  jobs.submit();
  tb.tick(hold);
  std::cout << "  write addresses held for " << hold << " cycles with " << malformed_count << " malformed jobs"
            << std::endl;
  tb.mem.profile.awready_pct = 100;
  jobs.expect_completions(static_cast<uint16_t>(malformed_count));

  halt_and_compare(tb);
  check(jobs.feed_error.empty(), jobs.feed_error);
  const uint64_t sticky = tb.reg_read(kJobStatus) & kStickyMask;
  check(sticky == kMalformed, "JOB_STATUS sticky bits " + hex(sticky, 2) + ", expected MALFORMED alone");
  const uint64_t causes = tb.reg_read(reg::kIrqStatus);
  check((causes & (kCauseDmaError | kCauseJobDone)) == (kCauseDmaError | kCauseJobDone),
        "IRQ_STATUS " + hex(causes, 2) + " lacks the DMA error or job completion cause");
  tb.reg_write(kJobStatus, kStickyMask);
  tb.reg_write(reg::kIrqStatus, kCauseDmaError);
  tb.on_tick = nullptr;
  std::cout << "  " << count + short_count << " jobs sent back, " << malformed_count << " malformed, "
            << tb.mem.stats() << std::endl;
}

void scenario_irq_each(Testbench& tb, const Program& program) {
  tb.block_reset();
  tb.setup(program);

  // ";! irq_masked CAUSE": the cause's event comes with every enable off, and
  // the program stops on a breakpoint (";! bp INDEX PC") before its last halt
  auto masked = program.directive("irq_masked");
  if (masked.empty()) {
    tb.run();
    tb.wait_halted();
    const uint64_t causes = tb.reg_read(reg::kIrqStatus);
    check_each_cause(tb, causes, "after the program");
    tb.finish(program);
    return;
  }
  const unsigned cause = static_cast<unsigned>(parse_number(masked[0]));
  check(cause < 6, "testbench: ;! irq_masked needs a cause from 0 to 5");
  auto point = program.directive("bp");
  check(point.size() == 2, "testbench: ;! irq_masked needs ;! bp INDEX PC");
  const unsigned bp_index = static_cast<unsigned>(parse_number(point[0]));
  const uint16_t bp_pc = static_cast<uint16_t>(parse_number(point[1]));
  tb.reg_write(bp_index ? reg::kBp1 : reg::kBp0, bp_pc | 1u << 16);
  tb.reg_write(reg::kIrqEnable, 0);
  uint64_t irq_cycles = 0;
  tb.on_tick = [&] { irq_cycles += tb.out.irq ? 1 : 0; };

  // Job completion: malformed jobs, which complete without reaching the program
  std::unique_ptr<JobHost> jobs;
  if (cause == 5) {
    check(kLookasideBuild, "the job completion cause needs the lookaside build");
    jobs = std::make_unique<JobHost>(tb);
    jobs->setup(4, 3);
    jobs->add(1, 64);
    jobs->add(1, 200);
    jobs->submit();
  }
  tb.run();
  const uint64_t value = tb.wait_halted();
  if (jobs) jobs->expect_completions(2);
  tb.tick(4);
  tb.on_tick = nullptr;
  check(irq_cycles == 0, "irq was high for " + std::to_string(irq_cycles) + " cycles with every enable off");
  check(!tb.lockstep.last_halt && !tb.lockstep.last_fault && tb.model.pc() == bp_pc && (value & status::kBpHit),
        "the program did not stop on the breakpoint at PC " + std::to_string(bp_pc) + " (model PC " +
            std::to_string(tb.model.pc()) + ", STATUS " + hex(value, 2) + ")");

  // Causes the model and the stop set, and none other
  uint64_t expected = 1u << 2;
  if (tb.model.db_c2h() != 0) expected |= 1u << 0;
  if (tb.model.dma_error_raised()) expected |= 1u << 4;
  if (jobs) expected |= kCauseDmaError | kCauseJobDone;
  const uint64_t causes = tb.reg_read(reg::kIrqStatus) & 0x3F;
  check(causes == expected, "IRQ_STATUS reads " + hex(causes, 2) + " at the breakpoint, expected " + hex(expected, 2));
  check(causes >> cause & 1, "IRQ_STATUS " + hex(causes, 2) + " lacks cause " + std::to_string(cause));
  check_each_cause(tb, causes, "at the breakpoint");

  // Write one to the cause alone: only its bit clears, and bit 0 ignores the write
  tb.reg_write(reg::kIrqEnable, 1ull << cause);
  tb.reg_write(reg::kIrqStatus, 1ull << cause);
  tb.tick(2);
  uint64_t after = tb.reg_read(reg::kIrqStatus) & 0x3F;
  const uint64_t left = cause == 0 ? causes : causes & ~(1ull << cause);
  check(after == left, "IRQ_STATUS reads " + hex(after, 2) + " after writing one to bit " + std::to_string(cause) +
                           " of " + hex(causes, 2) + ", expected " + hex(left, 2));
  check(tb.out.irq == ((left >> cause) & 1), "irq is " + std::to_string(tb.out.irq) + " with the enable of cause " +
                                                 std::to_string(cause) + " alone and IRQ_STATUS " + hex(after, 2));
  if (cause == 0) {
    tb.reg_write(reg::kDbC2h, tb.reg_read(reg::kDbC2h));
    tb.tick(2);
    after = tb.reg_read(reg::kIrqStatus) & 0x3F;
    check(!(after & 1) && !tb.out.irq, "IRQ_STATUS reads " + hex(after, 2) + " and irq is " +
                                           std::to_string(tb.out.irq) + " after clearing DB_C2H");
  }
  if (cause == 4) tb.model.clear_dma_error();
  if (jobs) tb.reg_write(kJobStatus, kStickyMask);
  tb.reg_write(reg::kIrqEnable, 0);
  tb.reg_write(reg::kIrqStatus, 0x3E);

  // Resume past the breakpoint to the last halt
  tb.reg_write(bp_index ? reg::kBp1 : reg::kBp0, 0);
  tb.run();
  tb.finish(program);
}

// Table DMA reads of a program and job DMA reads at once against a slow
// memory: the reads outstanding of both never pass 32
void scenario_job_dma_both(Testbench& tb, const Program& program) {
  check(kLookasideBuild, "the job DMA scenario needs the lookaside build");
  tb.block_reset();
  tb.setup(program);
  tb.streams.model = nullptr;
  job_beats().clear();
  JobHost jobs(tb);
  jobs.setup(6, 6);
  const unsigned count = static_cast<unsigned>(program.number("jobs", 40));
  for (unsigned k = 0; k < count; ++k) jobs.add(0, 1024 + static_cast<uint32_t>(tb.rng.below(1024)));
  jobs.submit();

  // Give the model the job rings and packets too, which nothing writes here
  const auto program_pages = tb.model.host_pages();
  for (uint64_t base : tb.mem.pages()) {
    if (std::find(program_pages.begin(), program_pages.end(), base) != program_pages.end()) continue;
    const auto bytes = tb.mem.read(base, MemSlave::kPageBytes);
    tb.model.write_host(base, bytes.data(), bytes.size());
  }
  tb.on_tick = [&] { job_beats().clear(); };
  tb.run();

  // Every job is read into the ring and stays there, since the program takes none
  tb.wait_halted();
  const uint64_t stop = tb.cycle() + 100000;
  while (!tb.mem.quiet()) {
    check(tb.cycle() < stop, "memory requests still outstanding long after the program ended: " + tb.mem.stats());
    tb.tick();
  }
  tb.finish(program);
  tb.on_tick = nullptr;
  const MemSlave& mem = tb.mem;
  std::cout << "  reads outstanding: at most " << mem.max_reads_outstanding << " in all, at most "
            << mem.max_reads_outstanding_mixed << " while both the table DMA and the job DMA had reads outstanding; "
            << mem.stats() << std::endl;
  check(mem.max_reads_outstanding <= 32, std::to_string(mem.max_reads_outstanding) + " reads outstanding, at most 32 allowed");
  check(mem.max_reads_outstanding_mixed > 0, "the table DMA and the job DMA never had reads outstanding at once");
}

namespace {

// Requesters of the job DMA at the memory master, by their fixed IDs
struct JobRequester {
  const char* name;
  uint8_t id;
  bool write;
  bool first;  // no transfer of the job DMA comes before it, so the memory can be slowed from the trigger
};

const JobRequester kJobRequesters[] = {
    {"descriptor", kIdDescriptor, false, true},
    {"packet", kIdPacket, false, false},
    {"result", kIdResult, true, false},
    {"completion", kIdCompletion, true, false},
};

// Core resets swept over the start of one requester's transfers. Descriptor and
// packet reads start from the JQ_PROD write, result and completion writes from
// RUN once every frame is in the ring. The memory answers at a fixed pace until
// the transfer starts, so that every point starts it in the same cycle, and
// from then on, or from the trigger for descriptor reads, holds ready low or slow.
void run_job_reset_sweep(Testbench& tb, const Program& program, const JobRequester& requester) {
  check(kLookasideBuild, "the job reset sweep needs the lookaside build");
  tb.block_reset();
  tb.setup(program);
  tb.model.packet_queue().frames_carry_fcs = false;
  tb.streams.model = nullptr;
  tb.host.backpressure = Backpressure{0, 0, 100};
  JobHost jobs(tb);
  job_beats().clear();
  tb.on_tick = [&] { jobs.take_beats(); };

  const unsigned count = static_cast<unsigned>(program.number("jobs", 16));
  const uint32_t length = static_cast<uint32_t>(program.number("job_length", 300));
  const auto window = program.directive("sweep");
  const int first = window.size() == 2 ? static_cast<int>(parse_number(window[0])) : -4;
  const int last = window.size() == 2 ? static_cast<int>(parse_number(window[1])) : 24;
  MemProfile steady = MemProfile::named("fast");
  steady.latency_min = steady.latency_max = 40;
  steady.interleave = false;

  // Jobs into the rings, which a core reset has emptied when fresh is set
  bool fresh = true;
  auto queue_jobs = [&] {
    if (fresh) {
      jobs.restart();
      jobs.setup(5, 5);
      fresh = false;
    }
    for (unsigned k = 0; k < count; ++k) jobs.add(0, length + 24 * k);
  };

  ResetSweep held(tb, std::string(requester.name) + " transfers, ready held low", first, last);
  ResetSweep slow(tb, std::string(requester.name) + " transfers, slow ready", first, last);
  for (bool stall : {true, false}) {
    ResetSweep& sweep = stall ? held : slow;
    sweep.begin = [&] {
      tb.mem.stall = false;
      tb.mem.profile = steady;
      queue_jobs();
      if (requester.first) {
        tb.mem.stall = stall;
        if (!stall) tb.mem.profile = slow_ready();
      }
      if (!requester.write) {
        const uint64_t trigger = tb.cycle();
        jobs.submit_now();
        return trigger;
      }
      const auto mark = jobs.frame_mark();
      jobs.submit();
      jobs.wait_frames(count, mark);
      tb.tick(50);
      const uint64_t trigger = tb.cycle();
      run_now(tb);
      return trigger;
    };
    // From the first request of the requester on, the memory holds its ready low or slow
    sweep.anchored = [&] {
      const DutOutputs& out = tb.out;
      const bool seen = requester.write ? out.mem_awvalid && out.mem_awid == requester.id
                                        : out.mem_arvalid && out.mem_arid == requester.id;
      if (seen && stall) tb.mem.stall = true;
      if (seen && !stall) tb.mem.profile = slow_ready();
      return seen;
    };
    sweep.release = [&] {
      tb.mem.stall = false;
      tb.mem.profile = MemProfile::named("random");
    };
    sweep.after = [&] {
      // JQ_PROD in the first cycle after the reset
      auto prod = write_now(tb, kJqProd, 0);
      tb.wait(prod, "JQ_PROD write in the first cycle after the core reset");
      check(prod->all_okay(), "JQ_PROD write in the first cycle after the core reset got SLVERR");
      for (uint16_t addr : {kJqCons, kCqTail, kJobCtrl}) {
        check(tb.reg_read(addr) == 0, "job register " + hex(addr, 4) + " not zero after a core reset");
      }

      // The jobs again through the program, results and completions against the model
      tb.mem.profile = MemProfile::named("random");
      fresh = true;
      queue_jobs();
      const auto mark = jobs.frame_mark();
      jobs.submit();
      jobs.wait_frames(count, mark);
      tb.tick(50);
      tb.run();
      tb.wait_halted();
      jobs.expect_results(static_cast<uint16_t>(count));
      check(jobs.feed_error.empty(), jobs.feed_error);
      tb.reg_write(kJobStatus, kStickyMask);
      tb.reg_write(reg::kIrqStatus, 0x3E);
      tb.reg_write(reg::kPc, 0);
      tb.model.set_pc(0);
    };
    sweep.run();
  }
  check_sweeps(held, slow);
  tb.on_tick = nullptr;
  std::cout << "  memory slave: " << tb.mem.stats() << std::endl;
}

}  // namespace

void scenario_job_reset_sweep_descriptor(Testbench& tb, const Program& program) {
  run_job_reset_sweep(tb, program, kJobRequesters[0]);
}
void scenario_job_reset_sweep_packet(Testbench& tb, const Program& program) {
  run_job_reset_sweep(tb, program, kJobRequesters[1]);
}
void scenario_job_reset_sweep_result(Testbench& tb, const Program& program) {
  run_job_reset_sweep(tb, program, kJobRequesters[2]);
}
void scenario_job_reset_sweep_completion(Testbench& tb, const Program& program) {
  run_job_reset_sweep(tb, program, kJobRequesters[3]);
}

}  // namespace bmt_tb
