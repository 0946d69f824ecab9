// Job stream scenarios of the lookaside build

#include "bmt_job_traffic.h"

#include <cstdio>
#include <iostream>
#include <map>

#include "bmt_dma_host.h"
#include "bmt_job_host.h"
#include "bmt_scenarios.h"

namespace bmt_tb {

namespace {

constexpr uint64_t kMaxReadsOutstanding = 32;

std::string fixed2(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.2f", value);
  return text;
}

// ";! job_mix NAME=VALUE ..." over the defaults
void read_mix(const Program& program, JobMix* mix) {
  std::map<std::string, unsigned*> fields = {
      {"drop", &mix->drop_pct},           {"double", &mix->double_pct},
      {"wrong_generation", &mix->wrong_generation_pct}, {"malformed", &mix->malformed_pct},
      {"desc_error", &mix->desc_error_pct}, {"read_error", &mix->read_error_pct},
      {"write_error", &mix->write_error_pct}, {"overflow", &mix->overflow_pct},
      {"long", &mix->long_pct},           {"short", &mix->short_pct},
      {"delay", &mix->host_delay},        {"batch", &mix->batch_max},
      {"irq", &mix->irq_pct},             {"jq", &mix->jq_log2},
      {"cq", &mix->cq_log2},              {"buffers", &mix->buffers}};
  for (const auto& word : program.directive("job_mix")) {
    const auto equals = word.find('=');
    check(equals != std::string::npos, "testbench: ;! job_mix takes NAME=VALUE, not " + word);
    const std::string name = word.substr(0, equals);
    const uint64_t value = parse_number(word.substr(equals + 1));
    if (name == "length") {
      mix->fixed_length = static_cast<uint32_t>(value);
      continue;
    }
    auto found = fields.find(name);
    check(found != fields.end(), "testbench: ;! job_mix has no field " + name);
    *found->second = static_cast<unsigned>(value);
  }
}

// The forwarding program's jobs: IPv4 frames, a few with a TTL that drops them
JobMix forward_mix() {
  JobMix mix;
  mix.ipv4 = true;
  mix.drop_pct = 5;
  mix.read_error_pct = 1;
  mix.write_error_pct = 1;
  mix.desc_error_pct = 1;
  mix.malformed_pct = 1;
  mix.overflow_pct = 3;
  return mix;
}

// Host memory that the program's DMA reads and writes, against the model, where nothing was reset
void compare_program_host(Testbench& tb, const Program& program) {
  uint64_t compared = 0;
  for (auto it = program.directives.equal_range("host"); it.first != it.second; ++it.first) {
    const uint64_t first = parse_number(it.first->second[0]);
    const uint64_t len = parse_number(it.first->second[1]);
    for (uint64_t addr = first; addr < first + len; ++addr) {
      if (!tb.model.host_defined(addr)) continue;
      const uint8_t seen = tb.mem.read_byte(addr);
      const uint8_t expect = tb.model.read_host(addr);
      check(seen == expect, "host memory at " + hex(addr) + ": design wrote " + hex(seen, 2) + ", model " + hex(expect, 2));
      ++compared;
    }
  }
  if (compared) std::cout << "  program host memory: " << compared << " bytes match the model" << std::endl;
}

class StreamRun {
 public:
  StreamRun(Testbench& tb, const Program& program, const JobMix& mix) : tb_(tb), program_(program), stream_(tb, mix) {
    job_beats().clear();
    tb.on_tick = [this] { stream_.take_beats(); };
  }
  ~StreamRun() { tb_.on_tick = nullptr; }

  JobStream& stream() { return stream_; }

  void start() {
    stream_.start();
    tb_.run();
  }

  // Traffic until the host has submitted jobs in all, or the stop condition holds
  template <typename Stop>
  void until(uint64_t cycles_at_most, Stop stop, const std::string& what) {
    const uint64_t limit = tb_.cycle() + cycles_at_most;
    while (!stop()) {
      check(tb_.cycle() < limit, "job stream: " + what + " not reached within " + std::to_string(cycles_at_most) + " cycles");
      check(tb_.running(), "the program stopped while jobs were streaming (model PC " + std::to_string(tb_.model.pc()) + ")");
      stream_.step();
      tb_.tick();
    }
  }

  void run_to_end(uint64_t cycles_at_most) {
    until(cycles_at_most, [this] { return stream_.drained(); }, "the end of the stream");
  }

  // The host halts the program, which compares its state, then the job checks
  void finish(bool compare_host, bool cover = true) {
    tb_.halt();
    tb_.wait_halted(20000);
    tb_.tick(4);
    std::string pending = tb_.lockstep.undrained();
    check(pending.empty(), "register writes expected but never seen:" + pending);
    tb_.compare_debug_state();
    stream_.final_checks();
    if (compare_host) compare_program_host(tb_, program_);
    const MemSlave& mem = tb_.mem;
    std::cout << "  " << stream_.summary() << std::endl;
    std::cout << "  reads outstanding: at most " << mem.max_reads_outstanding << " in all, at most "
              << mem.max_reads_outstanding_mixed << " while the table DMA and the job DMA both had reads outstanding; "
              << mem.stats() << std::endl;
    check(mem.max_reads_outstanding <= kMaxReadsOutstanding,
          std::to_string(mem.max_reads_outstanding) + " reads outstanding, at most 32 allowed");
    if (!cover) return;
    stream_.cover_checks();
    if (uses_dma(program_.bundles)) {
      check(mem.max_reads_outstanding_mixed > 0, "cover point not reached: table DMA and job DMA reads outstanding at once");
    }
  }

  // A core reset: the host's accesses end first, then JQ_PROD is written in the first cycle after it
  void core_reset() {
    stream_.hold(true);
    until(20000, [this] { return stream_.quiet(); }, "a quiet host before the core reset");
    core_reset_wait(tb_);
    auto saved = tb_.host.backpressure;
    tb_.host.backpressure.valid_gap_pct = 0;
    auto first = tb_.host.write(jobreg::kJqProd, {0}, {0xFF});
    tb_.host.backpressure = saved;
    tb_.wait(first, "JQ_PROD write in the first cycle after the core reset");
    check(first->all_okay(), "JQ_PROD write in the first cycle after the core reset got SLVERR");
    for (uint16_t addr : {jobreg::kJqCons, jobreg::kCqTail, jobreg::kJobCtrl}) {
      check(tb_.reg_read(addr) == 0, "job register " + hex(addr, 4) + " not zero after a core reset");
    }
    stream_.hold(false);
    stream_.restart_after_reset(false);
    tb_.reg_write(reg::kPc, 0);
    tb_.run();
  }

  // rst_n with the memory slave reset alongside; an ID read in the first cycle after it
  void block_reset() {
    tb_.set_rst_n(false);
    tb_.tick(8);
    tb_.model.reset();
    tb_.lockstep.clear_shadows();
    tb_.set_rst_n(true);
    auto saved = tb_.host.backpressure;
    tb_.host.backpressure.valid_gap_pct = 0;
    auto id = tb_.host.read(reg::kId, 1);
    tb_.host.backpressure = saved;
    tb_.wait(id, "ID read in the first cycle after rst_n");
    check((id->rdata[0] & 0xFFFFFFFF) == 0x424D5444, "ID read after rst_n returns " + hex(id->rdata[0], 16));
    check(tb_.reg_read(jobreg::kJobStatus) == 0, "JOB_STATUS not zero after rst_n");
    tb_.setup(program_);
    stream_.hold(false);
    stream_.restart_after_reset(true);
    tb_.run();
  }

 private:
  Testbench& tb_;
  const Program& program_;
  JobStream stream_;
};

void run_stream(Testbench& tb, const Program& program, JobMix mix) {
  check(kLookasideBuild, "the job stream scenarios need the lookaside build");
  tb.block_reset();
  tb.setup(program);
  read_mix(program, &mix);
  StreamRun run(tb, program, mix);
  const uint64_t jobs = program.number("jobs", 10000);
  auto& stream = run.stream();
  run.start();

  // A completion write with an error response at a third and at two thirds of the jobs
  for (unsigned third = 1; third <= 2; ++third) {
    stream.set_target(jobs * third / 3);
    run.run_to_end(400 * jobs + 200000);
    stream.completion_write_error();
  }
  stream.set_target(jobs);
  run.run_to_end(400 * jobs + 200000);
  std::cout << "  " << tb.cycle() << " cycles, " << fixed2(double(tb.cycle()) / double(stream.counts.completed))
            << " cycles per job" << std::endl;
  run.finish(true);
}

// Resets at random points: each waits a random time, then for its condition
void run_resets(Testbench& tb, const Program& program, JobMix mix) {
  check(kLookasideBuild, "the job stream scenarios need the lookaside build");
  tb.block_reset();
  tb.setup(program);
  read_mix(program, &mix);
  StreamRun run(tb, program, mix);
  auto& stream = run.stream();
  const uint64_t jobs = program.number("reset_jobs", 2000);
  stream.set_target(jobs);
  run.start();

  struct Point {
    bool block;
    bool result_open;  // else descriptor reads open
  };
  const Point points[] = {{false, false}, {false, true}, {true, false}, {true, true}, {false, true}};
  for (const auto& point : points) {
    const uint64_t after = 500 + tb.rng.below(4000);
    const uint64_t from = tb.cycle();
    run.until(after + 100000, [&] {
      if (tb.cycle() < from + after) return false;
      return point.result_open ? stream.result_writes_open() > 0 : stream.descriptor_reads_open() > 0;
    }, point.result_open ? "a result write burst open" : "a descriptor read open");
    const unsigned descriptors = stream.descriptor_reads_open();
    const unsigned results = stream.result_writes_open();
    const size_t in_flight = stream.model().in_flight();
    std::cout << "  " << (point.block ? "rst_n" : "core reset") << " at cycle " << tb.cycle() << " with " << in_flight
              << " jobs in flight, " << descriptors << " descriptor reads and " << results
              << " result write bursts open, " << stream.counts.completed << " jobs completed" << std::endl;
    if (point.block) {
      run.block_reset();
    } else {
      run.core_reset();
    }
  }
  run.run_to_end(400 * jobs + 200000);
  check(tb.mem.core_reset_drains > 0, "no core reset found a request of the job DMA outstanding");
  run.finish(false);
}

}  // namespace

void scenario_job_stream(Testbench& tb, const Program& program) { run_stream(tb, program, JobMix{}); }
void scenario_job_stream_fwd(Testbench& tb, const Program& program) { run_stream(tb, program, forward_mix()); }
void scenario_job_stream_resets(Testbench& tb, const Program& program) { run_resets(tb, program, JobMix{}); }
void scenario_job_stream_fwd_resets(Testbench& tb, const Program& program) { run_resets(tb, program, forward_mix()); }

// Steady state from the completion of the first quarter of each size to its last job
void scenario_job_stream_rate(Testbench& tb, const Program& program) {
  check(kLookasideBuild, "the job stream scenarios need the lookaside build");
  tb.block_reset();
  tb.setup(program);
  MemProfile& profile = tb.mem.profile;
  profile.awready_pct = profile.wready_pct = profile.arready_pct = 100;
  profile.rvalid_pct = profile.bvalid_pct = 100;
  profile.latency_min = profile.latency_max = 100;
  JobMix mix;
  mix.ipv4 = true;
  mix.host_delay = 0;
  mix.irq_pct = 0;
  mix.jq_log2 = 8;
  mix.cq_log2 = 8;
  StreamRun run(tb, program, mix);
  auto& stream = run.stream();
  run.start();
  struct Size {
    uint32_t bytes;
    uint64_t jobs;
  };
  for (const Size size : {Size{128, 1024}, Size{1500, 256}}) {
    stream.mix().fixed_length = size.bytes;
    const size_t before = stream.completion_cycles.size();
    stream.set_target(stream.counts.submitted + size.jobs);
    run.run_to_end(200 * size.bytes * size.jobs + 100000);
    const auto& cycles = stream.completion_cycles;
    const uint64_t first = cycles[before + size.jobs / 4 - 1];
    const uint64_t last = cycles[before + size.jobs - 1];
    const double per_job = double(last - first) / double(size.jobs - size.jobs / 4);
    const double gbps = 8.0 * size.bytes * 0.4 / per_job;
    std::cout << "  job rate, " << size.bytes << "-byte jobs through the forwarding program, 100-cycle memory: "
              << fixed2(per_job) << " cycles per job (" << fixed2(gbps) << " Gb/s at 400 MHz)" << std::endl;
  }
  run.finish(false, false);
}

}  // namespace bmt_tb
