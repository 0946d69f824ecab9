// Queue stress scenarios

#include "bmt_queue_scenarios.h"

#include "bmt_pkt_scenarios.h"
#include "bmt_trace_events.h"

#include <algorithm>
#include <iostream>

namespace bmt_tb {

namespace {

constexpr uint64_t kArrivalLimit = 400000;

// Egress held back and released in phases of random length, from
// ";! tx_ready_pattern LOW_MIN LOW_MAX HIGH_MIN HIGH_MAX [HIGH_PCT]"
struct ReadyPattern {
  bool active = false;
  unsigned low_min = 0;
  unsigned low_max = 0;
  unsigned high_min = 0;
  unsigned high_max = 0;
  unsigned high_pct = 100;
  bool low = false;
  uint64_t left = 0;
  uint64_t low_cycles = 0;
  uint64_t phases = 0;

  void load(const Program& program) {
    auto args = program.directive("tx_ready_pattern");
    if (args.empty()) return;
    check(args.size() == 4 || args.size() == 5,
          "testbench: ;! tx_ready_pattern needs LOW_MIN LOW_MAX HIGH_MIN HIGH_MAX [HIGH_PCT]");
    low_min = static_cast<unsigned>(parse_number(args[0]));
    low_max = static_cast<unsigned>(parse_number(args[1]));
    high_min = static_cast<unsigned>(parse_number(args[2]));
    high_max = static_cast<unsigned>(parse_number(args[3]));
    if (args.size() == 5) high_pct = static_cast<unsigned>(parse_number(args[4]));
    check(low_min <= low_max && high_min <= high_max && high_max > 0,
          "testbench: ;! tx_ready_pattern bounds are out of order");
    active = true;
  }

  // Start each phase with a length drawn from its bounds
  void tick(Testbench& tb) {
    if (!active) return;
    if (left == 0) {
      low = !low;
      ++phases;
      left = low ? low_min + tb.rng.below(low_max - low_min + 1) : high_min + tb.rng.below(high_max - high_min + 1);
    }
    --left;
    tb.streams.tready_pct = low ? 0 : high_pct;
    if (low) ++low_cycles;
  }
};

// ";! expect_span NAME START_PC END_PC MIN_CYCLES": the commits from START_PC
// to END_PC took at least MIN_CYCLES at least once, which shows that a queue
// behind slot 1 held issue
struct Span {
  std::string name;
  uint32_t start_pc = 0;
  uint32_t end_pc = 0;
  uint64_t min_cycles = 0;
  bool started = false;
  uint64_t start_cycle = 0;
  uint64_t passes = 0;
  uint64_t shortest = ~0ull;
  uint64_t longest = 0;
};

std::vector<Span> load_spans(const Program& program) {
  std::vector<Span> spans;
  for (auto it = program.directives.equal_range("expect_span"); it.first != it.second; ++it.first) {
    const auto& args = it.first->second;
    check(args.size() == 4, "testbench: ;! expect_span needs a name, a start PC, an end PC and a cycle count");
    Span span;
    span.name = args[0];
    span.start_pc = static_cast<uint32_t>(parse_number(args[1]));
    span.end_pc = static_cast<uint32_t>(parse_number(args[2]));
    span.min_cycles = parse_number(args[3]);
    spans.push_back(span);
  }
  return spans;
}

void note_spans(std::vector<Span>& spans, uint64_t cycle) {
  for (const auto& event : trace_events()) {
    if (event.kind != TraceEvent::Kind::kCommit) continue;
    for (auto& span : spans) {
      if (event.a == span.start_pc) {
        span.started = true;
        span.start_cycle = cycle;
      } else if (event.a == span.end_pc && span.started) {
        span.started = false;
        const uint64_t cycles = cycle - span.start_cycle;
        ++span.passes;
        span.shortest = std::min(span.shortest, cycles);
        span.longest = std::max(span.longest, cycles);
      }
    }
  }
}

void configure_streams(Testbench& tb, const Program& program) {
  tb.streams.tready_pct = static_cast<unsigned>(program.number("tx_ready_pct", 100));
  tb.streams.rx_valid_pct = static_cast<unsigned>(program.number("rx_valid_pct", 100));
  tb.streams.rx_beat_gap = static_cast<unsigned>(program.number("rx_beat_gap", 0));
  auto interval = program.directive("rx_interval");
  tb.streams.rx_interval = interval.empty() ? 0.0 : std::stod(interval[0]);
}

// ";! expect_word ADDR VALUE": a 32-bit little-endian word of data memory
// after the run, against a value computed outside the testbench (zlib)
void expect_words(Testbench& tb, const Program& program) {
  for (auto it = program.directives.equal_range("expect_word"); it.first != it.second; ++it.first) {
    const auto& args = it.first->second;
    check(args.size() == 2, "testbench: ;! expect_word needs an address and a value");
    const uint32_t addr = static_cast<uint32_t>(parse_number(args[0]));
    const uint32_t value = static_cast<uint32_t>(parse_number(args[1]));
    check(addr % 4 == 0, "testbench: ;! expect_word address must be a multiple of 4");
    const auto words = tb.aperture_read(addr & ~7u, 1);
    const uint32_t seen = static_cast<uint32_t>(words[0] >> (8 * (addr & 4)));
    check(seen == value, "data memory word at " + hex(addr) + " reads " + hex(seen, 8) + ", expected " + hex(value, 8));
    std::cout << "  word at " << hex(addr) << " is " << hex(seen, 8) << " as expected" << std::endl;
  }
}

// Frames from ";! frame" lines, taken before the run with ";! rx_start
// before", otherwise offered while the program runs
void scenario_queue_stress(Testbench& tb, const Program& program) {
  tb.block_reset();
  configure_streams(tb, program);
  auto frames = program_frames(tb, program);
  tb.setup(program);

  ReadyPattern pattern;
  pattern.load(program);
  auto spans = load_spans(program);
  uint64_t backlog = 0;
  tb.on_tick = [&] {
    pattern.tick(tb);
    note_spans(spans, tb.cycle());
    const uint64_t queued = tb.model.packet_queue().descriptors();
    const uint64_t sent = tb.streams.tx_matched();
    if (queued > sent) backlog = std::max(backlog, queued - sent);
  };

  // Offer the frames
  auto when = program.directive("rx_start");
  const bool before = !when.empty() && when[0] == "before";
  if (before) {
    for (const auto& frame : frames) tb.streams.offer(frame.first, frame.second);
    uint64_t start = tb.cycle();
    while (!tb.streams.rx_idle()) {
      check(tb.cycle() - start < kArrivalLimit, "ingress did not take every frame before the run");
      tb.tick();
    }
  }
  tb.run();
  if (!before) {
    for (const auto& frame : frames) tb.streams.offer(frame.first, frame.second);
  }
  tb.finish(program);
  tb.on_tick = nullptr;
  check(tb.streams.rx_idle(), "the program ended before ingress took every frame");

  // Progress and the figures the source asks for
  std::cout << "  frames: " << tb.streams.rx_offered() << " offered, " << tb.model.packet_queue().descriptors()
            << " descriptors queued, " << tb.streams.tx_matched() << " egress frames matched the model" << std::endl;
  if (pattern.active) {
    std::cout << "  egress held back in " << pattern.low_cycles << " cycles over " << pattern.phases << " phases"
              << std::endl;
  }
  std::cout << "  largest descriptor backlog (queued at commit, not yet sent): " << backlog << std::endl;
  for (const auto& span : spans) {
    std::cout << "  span " << span.name << ": " << span.passes << " passes, " << (span.passes ? span.shortest : 0)
              << " to " << span.longest << " cycles" << std::endl;
    check(span.passes > 0, "span " + span.name + " never ran from its start PC to its end PC");
    check(span.longest >= span.min_cycles, "span " + span.name + " took at most " + std::to_string(span.longest) +
                                               " cycles, at least " + std::to_string(span.min_cycles) +
                                               " expected once");
  }
  expect_words(tb, program);
}

}  // namespace

bool run_queue_scenario(Testbench& tb, const std::string& name, const Program& program) {
  if (name != "queue_stress") return false;
  scenario_queue_stress(tb, program);
  return true;
}

}  // namespace bmt_tb
