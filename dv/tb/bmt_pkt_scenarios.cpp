// Packet port scenarios

#include "bmt_pkt_scenarios.h"

#include "bmt_scenarios.h"
#include "bmt_trace_events.h"

#include <iostream>

namespace bmt_tb {

namespace {

constexpr uint64_t kArrivalLimit = 200000;

bmt::IngressFrame make_frame(Testbench& tb, const std::vector<std::string>& args) {
  check(!args.empty(), "testbench: ;! frame needs a length");
  const size_t length = parse_number(args[0]);
  check(length >= 1, "testbench: ;! frame length must be at least 1");
  bmt::IngressFrame frame;
  std::string fill = "random";
  bool bad_fcs = false;
  for (size_t index = 1; index < args.size(); ++index) {
    const std::string& word = args[index];
    if (word.rfind("meta=", 0) == 0) {
      frame.meta = parse_number(word.substr(5));
    } else if (word == "error") {
      frame.error = true;
    } else if (word == "badfcs") {
      bad_fcs = true;
    } else if (word.rfind("fill=", 0) == 0) {
      fill = word.substr(5);
    } else {
      check(word.rfind("gap=", 0) == 0 || word.rfind("count=", 0) == 0, "testbench: unknown ;! frame option " + word);
    }
  }

  // Payload, then the FCS as zlib computes it, least significant byte first
  const size_t body = length > 4 ? length - 4 : 0;
  for (size_t index = 0; index < body; ++index) {
    if (fill == "ramp") {
      frame.bytes.push_back(static_cast<uint8_t>(index));
    } else if (fill == "zero") {
      frame.bytes.push_back(0);
    } else {
      check(fill == "random", "testbench: unknown ;! frame fill " + fill);
      frame.bytes.push_back(static_cast<uint8_t>(tb.rng.next()));
    }
  }
  uint32_t fcs = bmt::ethernet_crc(frame.bytes.data(), frame.bytes.size());
  if (bad_fcs) fcs ^= 0x00010000;
  for (unsigned byte = 0; byte < 4 && frame.bytes.size() < length; ++byte) {
    frame.bytes.push_back(static_cast<uint8_t>(fcs >> (8 * byte)));
  }
  return frame;
}

// Stream settings of the source
void configure(Testbench& tb, const Program& program) {
  tb.streams.tready_pct = static_cast<unsigned>(program.number("tx_ready_pct", 100));
  tb.streams.rx_valid_pct = static_cast<unsigned>(program.number("rx_valid_pct", 100));
  tb.streams.rx_beat_gap = static_cast<unsigned>(program.number("rx_beat_gap", 0));
  auto interval = program.directive("rx_interval");
  tb.streams.rx_interval = interval.empty() ? 0.0 : std::stod(interval[0]);
}

void offer_all(Testbench& tb, const std::vector<std::pair<bmt::IngressFrame, unsigned>>& frames) {
  for (const auto& frame : frames) tb.streams.offer(frame.first, frame.second);
}

// Tick until every offered frame is taken whole
void wait_arrival(Testbench& tb, const std::string& when) {
  uint64_t start = tb.cycle();
  while (!tb.streams.rx_idle()) {
    check(tb.cycle() - start < kArrivalLimit, "ingress did not take every frame " + when + ": " +
                                                  std::to_string(tb.streams.rx_finished()) + " of " +
                                                  std::to_string(tb.streams.rx_offered()) + " taken whole");
    tb.tick();
  }
}

// ";! expect_sreg REG VALUE": a register the lockstep held equal to the
// design's, checked against a value the specification fixes
void expect_sregs(Testbench& tb, const Program& program) {
  for (auto it = program.directives.equal_range("expect_sreg"); it.first != it.second; ++it.first) {
    const auto& args = it.first->second;
    check(args.size() == 2, "testbench: ;! expect_sreg needs a register number and a value");
    const unsigned reg = static_cast<unsigned>(parse_number(args[0]));
    const uint32_t value = static_cast<uint32_t>(parse_number(args[1]));
    check(tb.model.sreg(reg) == value, "r" + std::to_string(reg) + " ends as " + hex(tb.model.sreg(reg), 8) +
                                            ", expected " + hex(value, 8));
  }
}

// ";! expect_cut_through N": at least N frames began on egress before their
// tlast on ingress (frame i in and out, no reset)
void expect_cut_through(Testbench& tb, const Program& program) {
  auto args = program.directive("expect_cut_through");
  if (args.empty()) return;
  const auto& seen = tb.streams.tx_frames();
  const auto& lasts = tb.streams.rx_last_cycles();
  unsigned early = 0;
  for (size_t index = 0; index < seen.size() && index < lasts.size(); ++index) {
    if (seen[index].first_cycle < lasts[index]) ++early;
  }
  std::cout << "  cut-through: " << early << " of " << seen.size() << " frames began on egress before their tlast"
            << std::endl;
  check(early >= parse_number(args[0]), "only " + std::to_string(early) + " frames left cut-through, expected " + args[0]);
}

void report(Testbench& tb) {
  std::cout << "  frames: " << tb.streams.rx_offered() << " offered, " << tb.streams.rx_taken()
            << " first beats taken, " << tb.streams.rx_tready_low << " cycles with rx_tready low, "
            << tb.streams.tx_matched() << " egress frames matched the model" << std::endl;
}

// Tick until the given cycles have passed since ingress took the first beat of a frame
void wait_into_frame(Testbench& tb, size_t frame, uint64_t offset) {
  uint64_t start = tb.cycle();
  while (tb.streams.rx_taken() <= frame || tb.cycle() - tb.streams.rx_first_cycles()[frame] < offset) {
    check(tb.cycle() - start < kArrivalLimit, "ingress never reached frame " + std::to_string(frame));
    tb.tick();
  }
}

// Frames and reset points (";! reset_at FRAME CYCLES") of a reset test. The
// frames are offered in batches that end one frame past the next reset point,
// so that frames are left for the program after every reset.
struct ResetPlan {
  std::vector<std::pair<bmt::IngressFrame, unsigned>> frames;
  std::vector<std::pair<size_t, uint64_t>> points;
  size_t offered = 0;

  void offer_through(Testbench& tb, size_t last) {
    for (; offered <= last && offered < frames.size(); ++offered) {
      tb.streams.offer(frames[offered].first, frames[offered].second);
    }
  }
};

ResetPlan start_with_resets(Testbench& tb, const Program& program) {
  ResetPlan plan;
  for (auto it = program.directives.equal_range("reset_at"); it.first != it.second; ++it.first) {
    const auto& args = it.first->second;
    check(args.size() == 2, "testbench: ;! reset_at needs a frame index and a cycle offset into it");
    plan.points.emplace_back(parse_number(args[0]), parse_number(args[1]));
  }
  check(!plan.points.empty(), "testbench: a reset scenario needs ;! reset_at");
  tb.block_reset();
  configure(tb, program);
  plan.frames = program_frames(tb, program);
  tb.setup(program);
  tb.run();
  return plan;
}

// Host write of CTRL.CORE_RESET, then wait for the reset to end
void core_reset(Testbench& tb) {
  uint64_t start = tb.cycle();
  uint64_t resets = tb.lockstep.core_resets;
  auto write = tb.host.write(reg::kCtrl, {ctrl::kCoreReset}, {0xFF});
  tb.wait(write, "CTRL.CORE_RESET write");
  tb.set_running(false);
  while (tb.lockstep.core_resets == resets || tb.lockstep.in_core_reset()) {
    check(tb.cycle() - start < kArrivalLimit, "the core reset did not end");
    tb.tick();
  }
  std::cout << "  core reset ended at cycle " << tb.cycle() << " with " << tb.streams.rx_taken()
            << " first beats taken" << std::endl;
}

}  // namespace

std::vector<std::pair<bmt::IngressFrame, unsigned>> program_frames(Testbench& tb, const Program& program) {
  std::vector<std::pair<bmt::IngressFrame, unsigned>> frames;
  std::vector<std::vector<std::string>> lines;
  for (auto it = program.directives.equal_range("frame"); it.first != it.second; ++it.first) {
    lines.push_back(it.first->second);
  }
  for (const auto& args : lines) {
    unsigned gap = 0;
    uint64_t count = 1;
    for (const auto& word : args) {
      if (word.rfind("gap=", 0) == 0) gap = static_cast<unsigned>(parse_number(word.substr(4)));
      if (word.rfind("count=", 0) == 0) count = parse_number(word.substr(6));
    }
    for (uint64_t index = 0; index < count; ++index) frames.emplace_back(make_frame(tb, args), gap);
  }

  // Random frames from the test seed: lengths, metadata, and a share of bad and overlong ones
  auto random = program.directive("frames_random");
  if (!random.empty()) {
    check(random.size() >= 3, "testbench: ;! frames_random needs a count, a shortest and a longest length");
    const uint64_t count = parse_number(random[0]);
    const uint32_t shortest = static_cast<uint32_t>(parse_number(random[1]));
    const uint32_t longest = static_cast<uint32_t>(parse_number(random[2]));
    unsigned bad_pct = 0;
    unsigned long_pct = 0;
    for (size_t index = 3; index < random.size(); ++index) {
      if (random[index].rfind("bad=", 0) == 0) bad_pct = static_cast<unsigned>(parse_number(random[index].substr(4)));
      if (random[index].rfind("long=", 0) == 0) long_pct = static_cast<unsigned>(parse_number(random[index].substr(5)));
    }
    for (uint64_t index = 0; index < count; ++index) {
      const uint32_t length = tb.rng.percent(long_pct) ? 9100 + tb.rng.below(201) : shortest + tb.rng.below(longest - shortest + 1);
      std::vector<std::string> args = {std::to_string(length), "meta=" + std::to_string(tb.rng.next())};
      if (tb.rng.percent(bad_pct)) args.push_back(tb.rng.percent(50) ? "badfcs" : "error");
      frames.emplace_back(make_frame(tb, args), 0);
    }
  }
  return frames;
}

// Frames offered before the run and taken whole (";! rx_start before"), or
// offered while the program runs
void start_packet(Testbench& tb, const Program& program) {
  tb.block_reset();
  configure(tb, program);
  auto frames = program_frames(tb, program);
  tb.setup(program);
  auto when = program.directive("rx_start");
  bool before = !when.empty() && when[0] == "before";
  if (before) {
    offer_all(tb, frames);
    wait_arrival(tb, "before the run");
  }
  tb.run();
  if (!before) offer_all(tb, frames);
}

void scenario_packet(Testbench& tb, const Program& program) {
  start_packet(tb, program);
  tb.finish(program);
  check(tb.streams.rx_idle(), "the program ended before ingress took every frame");
  expect_sregs(tb, program);
  expect_cut_through(tb, program);
  report(tb);
}

// Core reset with the core halted, RUN presented in the first cycle after it,
// so that the program's first bundle, a queue instruction, comes as early as
// the host can start the core; frames are offered from the release on
void scenario_packet_reset_run(Testbench& tb, const Program& program) {
  tb.block_reset();
  configure(tb, program);
  auto frames = program_frames(tb, program);
  tb.setup(program);

  // Note the release and the first commit after it
  uint64_t release = 0;
  uint64_t first_commit = 0;
  bool was_in_reset = false;
  const uint64_t commits = tb.lockstep.commits;
  tb.on_tick = [&] {
    if (was_in_reset && !tb.lockstep.in_core_reset()) release = tb.cycle();
    was_in_reset = tb.lockstep.in_core_reset();
    if (first_commit == 0 && release != 0 && tb.lockstep.commits != commits) first_commit = tb.cycle();
  };
  core_reset_then_run(tb);
  offer_all(tb, frames);
  tb.finish(program);
  tb.on_tick = nullptr;
  check(release != 0 && first_commit != 0, "the core reset end or the first commit after it was not seen");
  std::cout << "  core reset ended at cycle " << release << ", the first bundle committed " << first_commit - release
            << " cycles later" << std::endl;
  check(tb.streams.rx_idle(), "the program ended before ingress took every frame");
  expect_sregs(tb, program);
  report(tb);
}

// The program runs to a halt on the frames before ";! frames_before_reset N",
// then a core reset comes with the core halted, RUN follows in the first cycle
// after it, and the program runs again from PC 0 on the frames after them
void scenario_packet_halt_reset(Testbench& tb, const Program& program) {
  tb.block_reset();
  configure(tb, program);
  auto frames = program_frames(tb, program);
  const size_t before = program.number("frames_before_reset", 0);
  check(before <= frames.size(), "testbench: ;! frames_before_reset names more frames than the source has");
  tb.setup(program);

  // Run on the first frames, then let egress send what the run queued
  for (size_t index = 0; index < before; ++index) tb.streams.offer(frames[index].first, frames[index].second);
  wait_arrival(tb, "before the first run");
  tb.run();
  tb.wait_halted();
  tb.tick(4);
  check(tb.lockstep.last_halt, "the first run did not end on a halt bundle");
  const uint64_t start = tb.cycle();
  while (tb.streams.tx_busy()) {
    check(tb.cycle() - start < kArrivalLimit, "egress did not send the frames of the first run");
    tb.tick();
  }
  std::string pending = tb.lockstep.undrained();
  check(pending.empty(), "register writes expected but never seen before the core reset:" + pending);
  std::cout << "  first run halted, " << tb.streams.tx_matched() << " egress frames matched the model" << std::endl;

  // Core reset, RUN right after it, then the remaining frames
  core_reset_then_run(tb);
  for (size_t index = before; index < frames.size(); ++index) {
    tb.streams.offer(frames[index].first, frames[index].second);
  }
  tb.finish(program);
  check(tb.streams.rx_idle(), "the program ended before ingress took every frame");
  report(tb);
}

// Host halts at random points while frames arrive and leave: each stop
// compares the whole register state through debug access, then the program
// runs on from where it stopped
void scenario_packet_halts(Testbench& tb, const Program& program) {
  start_packet(tb, program);
  const uint64_t halts = program.number("halts", 8);
  unsigned stops = 0;
  for (uint64_t index = 0; index < halts && tb.running(); ++index) {
    tb.tick(50 + tb.rng.below(400));
    if (!tb.running()) break;
    tb.halt();
    tb.wait_halted();
    tb.tick(4);
    std::string pending = tb.lockstep.undrained();
    check(pending.empty(), "register writes expected but never seen at a halt:" + pending);
    tb.compare_debug_state();
    ++stops;
    if (tb.lockstep.last_halt) break;
    tb.run();
  }
  std::cout << "  halted and resumed " << stops << " times" << std::endl;
  check(stops > 0, "the program ended before the first halt");
  tb.finish(program);
  check(tb.streams.rx_idle(), "the program ended before ingress took every frame");
  report(tb);
}

// Core resets in the middle of a frame with egress held back, and between
// frames while egress sends; after each the program runs again on the frames
// that follow, which are numbered from 0, and one first beat waits on the bus
// through a reset
void scenario_packet_core_reset(Testbench& tb, const Program& program) {
  ResetPlan plan = start_with_resets(tb, program);
  const unsigned ready = tb.streams.tready_pct;
  for (size_t index = 0; index < plan.points.size(); ++index) {
    const auto& point = plan.points[index];
    plan.offer_through(tb, point.first + 1);
    wait_into_frame(tb, point.first, point.second);

    // Hold egress back across the first reset, so that a beat waits on the bus through it
    if (index == 0) tb.streams.tready_pct = 0;
    core_reset(tb);
    tb.streams.tready_pct = ready;
    tb.expect_reg(reg::kStatus, status::kCoreReset | status::kHalted, status::kHalted, "after the core reset");
    tb.reg_write(reg::kPc, 0);
    tb.run();
  }
  plan.offer_through(tb, plan.frames.size());
  tb.finish(program);
  check(tb.streams.rx_beats_at_reset_end > 0, "no first beat was on the bus in the first cycle after a core reset");
  check(tb.streams.rx_idle(), "the program ended before ingress took every frame");
  report(tb);
}

// rst_n with the stream peers in the middle of a frame and between frames;
// the block then takes the next frame as frame 0 and the program runs again
void scenario_packet_block_reset(Testbench& tb, const Program& program) {
  ResetPlan plan = start_with_resets(tb, program);
  for (const auto& point : plan.points) {
    plan.offer_through(tb, point.first + 1);
    wait_into_frame(tb, point.first, point.second);
    const size_t taken = tb.streams.rx_taken();
    tb.set_rst_n(false);
    tb.tick(8);
    tb.model.reset();
    tb.lockstep.clear_shadows();
    tb.set_rst_n(true);
    const uint64_t release = tb.cycle();

    // The next frame is offered from the first cycle after the release
    auto id = tb.host.read(reg::kId, 1);
    tb.wait(id, "ID read from the first cycle after rst_n");
    check((id->rdata[0] & 0xFFFFFFFF) == 0x424D5444, "ID read after rst_n returns " + hex(id->rdata[0], 16));
    tb.setup(program);
    check(tb.streams.rx_taken() > taken, "ingress took no frame after rst_n");
    std::cout << "  rst_n released at cycle " << release << "; the next first beat was taken "
              << tb.streams.rx_first_cycles()[taken] - release << " cycles later" << std::endl;
    tb.run();
  }
  plan.offer_through(tb, plan.frames.size());
  tb.finish(program);
  check(tb.streams.rx_idle(), "the program ended before ingress took every frame");
  report(tb);
}


namespace {

constexpr unsigned kOpVld = 0x09;
constexpr unsigned kOpTxpush = 0x15;
constexpr unsigned kOpDmwr = 0x19;
constexpr unsigned kOpCcrc = 0x01;

// One line of ";! release_variant gap=G older=yes|no offer=before|CYCLES"
struct ReleaseVariant {
  unsigned gap = 0;
  bool older = false;
  bool offer_before = true;
  uint64_t offer_delay = 0;
  std::string text;
};

ReleaseVariant pick_release_variant(const Program& program, uint64_t seed) {
  std::vector<std::vector<std::string>> lines;
  for (auto it = program.directives.equal_range("release_variant"); it.first != it.second; ++it.first) {
    lines.push_back(it.first->second);
  }
  check(!lines.empty(), "testbench: the packet_release scenario needs ;! release_variant lines");
  check(seed >= 1 && seed <= lines.size(), "testbench: seed " + std::to_string(seed) + " picks no ;! release_variant (1 to " +
                                               std::to_string(lines.size()) + ")");
  ReleaseVariant variant;
  for (const auto& word : lines[seed - 1]) {
    variant.text += (variant.text.empty() ? "" : " ") + word;
    if (word.rfind("gap=", 0) == 0) {
      variant.gap = static_cast<unsigned>(parse_number(word.substr(4)));
      check(variant.gap <= 3, "testbench: ;! release_variant gap is 0 to 3");
    } else if (word == "older=yes" || word == "older=no") {
      variant.older = word == "older=yes";
    } else if (word == "offer=before") {
      variant.offer_before = true;
    } else {
      check(word.rfind("offer=", 0) == 0, "testbench: unknown ;! release_variant word " + word);
      variant.offer_before = false;
      variant.offer_delay = parse_number(word.substr(6));
    }
  }
  return variant;
}

// A slot-1 vld or dmwr, or a slot-3 CRC command
bool reads_for_release(const bmt::Bundle& bundle) {
  const unsigned op = bundle[1] >> 26;
  return op == kOpVld || op == kOpDmwr || (bundle[3] >> 26) == kOpCcrc;
}

}  // namespace

// The variant goes to the program as the word at ";! release_select ADDR"
// (bits 1:0 the gap in bundles, bit 2 an older access that waits for the
// slow frame). Frames from ";! release_hold FRAME" on are offered with the
// rest or a number of cycles after the first txpush commits. In the older
// variant the beats of ";! slow_frame FRAME GAP" come GAP idle cycles apart.
// ";! write_stall CYCLES" holds AWREADY and WREADY low from the run until
// that many cycles after the txpush.
void scenario_packet_release(Testbench& tb, const Program& program) {
  const ReleaseVariant variant = pick_release_variant(program, tb.options.seed);
  const auto select = program.directive("release_select");
  check(!select.empty(), "testbench: the packet_release scenario needs ;! release_select");
  const size_t hold = program.number("release_hold", 0);
  check(hold > 0, "testbench: the packet_release scenario needs ;! release_hold");
  const auto slow = program.directive("slow_frame");
  check(slow.empty() || slow.size() == 2, "testbench: ;! slow_frame needs a frame index and a gap");
  const auto stall = program.directive("write_stall");
  std::cout << "  variant " << tb.options.seed << ": " << variant.text << std::endl;

  tb.block_reset();
  configure(tb, program);
  auto frames = program_frames(tb, program);
  check(hold < frames.size(), "testbench: ;! release_hold names no frame");
  tb.setup(program);

  // Variant word for the program, in the design and the model alike
  const uint32_t word = variant.gap | (variant.older ? 4u : 0u);
  std::vector<uint8_t> bytes(8, 0);
  for (unsigned byte = 0; byte < 4; ++byte) bytes[byte] = static_cast<uint8_t>(word >> (8 * byte));
  tb.load_dmem(static_cast<uint32_t>(parse_number(select[0])), bytes);

  // Hold writes at the memory
  const MemProfile profile = tb.mem.profile;
  bool stalled = !stall.empty();
  if (stalled) tb.mem.profile.awready_pct = tb.mem.profile.wready_pct = 0;
  uint64_t stall_cycles = 0;

  uint64_t command_cycle = 0;
  uint64_t command_pc = 0;
  uint64_t release_cycle = 0;
  uint64_t release_pc = 0;
  uint64_t offer_cycle = 0;
  bool offered = false;
  const unsigned base_beat_gap = tb.streams.rx_beat_gap;
  tb.on_tick = [&] {
    // Commits of the command and of the releasing txpush
    for (const auto& event : trace_events()) {
      if (event.kind != TraceEvent::Kind::kCommit || release_cycle != 0) continue;
      check(event.a < program.bundles.size(), "commit of PC " + std::to_string(event.a) + " outside the program");
      const bmt::Bundle& bundle = program.bundles[event.a];
      if ((bundle[1] >> 26) == kOpTxpush) {
        release_cycle = tb.cycle();
        release_pc = event.a;
      } else if (reads_for_release(bundle)) {
        command_cycle = tb.cycle();
        command_pc = event.a;
      }
    }

    // Offer the held frames
    if (!offered && release_cycle != 0 && tb.cycle() >= release_cycle + variant.offer_delay) {
      for (size_t index = hold; index < frames.size(); ++index) tb.streams.offer(frames[index].first, frames[index].second);
      offered = true;
      offer_cycle = tb.cycle();
    }

    // Release the memory's writes
    if (stalled) {
      ++stall_cycles;
      if (release_cycle != 0 && tb.cycle() >= release_cycle + parse_number(stall[0])) {
        tb.mem.profile = profile;
        stalled = false;
      }
    }

    // Slow beats of one frame, in the older variant
    if (variant.older && !slow.empty()) {
      const size_t frame = parse_number(slow[0]);
      const bool inside = tb.streams.rx_taken() > frame && tb.streams.rx_finished() <= frame;
      tb.streams.rx_beat_gap = inside ? static_cast<unsigned>(parse_number(slow[1])) : base_beat_gap;
    }
  };

  tb.run();
  if (variant.offer_before) {
    offer_all(tb, frames);
    offered = true;
  } else {
    for (size_t index = 0; index < hold; ++index) tb.streams.offer(frames[index].first, frames[index].second);
  }
  tb.finish(program);
  tb.on_tick = nullptr;

  // Where the run put the release
  check(release_cycle != 0, "no txpush committed");
  check(command_cycle != 0, "no vld, dmwr or CRC command committed before the txpush");
  std::cout << "  command at PC " << command_pc << ", txpush at PC " << release_pc << " "
            << release_cycle - command_cycle << " cycles later" << std::endl;
  check(release_cycle - command_cycle == variant.gap + 1,
        "the txpush committed " + std::to_string(release_cycle - command_cycle) + " cycles after the command, the variant needs " +
            std::to_string(variant.gap + 1));
  const auto& firsts = tb.streams.rx_first_cycles();
  check(firsts.size() > hold, "frame " + std::to_string(hold) + " never took its first beat");
  if (!variant.offer_before) {
    std::cout << "  frame " << hold << " offered " << offer_cycle - release_cycle << " cycles after the txpush" << std::endl;
  }
  std::cout << "  frame " << hold << " first beat " << firsts[hold] - release_cycle << " cycles after the txpush";
  if (!stall.empty()) std::cout << ", writes held off for the first " << stall_cycles << " cycles of the run";
  std::cout << std::endl;

  // A frame offered with the rest must have waited for the space the txpush frees
  if (variant.offer_before) {
    check(tb.streams.rx_tready_low > 0, "frame " + std::to_string(hold) + " never waited for ring space");
  }
  check(tb.streams.rx_idle(), "the program ended before ingress took every frame");
  expect_sregs(tb, program);
  report(tb);
}

}  // namespace bmt_tb
