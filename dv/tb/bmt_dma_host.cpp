// Host memory set-up and checks of DMA tests

#include "bmt_dma_host.h"

#include <algorithm>
#include <cstdio>
#include <iostream>
#include <set>

#include "bmt_scenarios.h"
#include "bmt_testbench.h"

namespace bmt_tb {

namespace {

constexpr unsigned kDmaFirstOp = 0x18;
constexpr unsigned kDmaLastOp = 0x1C;

std::string fixed3(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.3f", value);
  return text;
}

uint8_t response_code(const std::string& name) {
  if (name == "slverr") return kMemSlverr;
  if (name == "decerr") return kMemDecerr;
  fail("testbench: ;! mem_error takes slverr or decerr, not " + name);
}

}  // namespace

bool uses_dma(const std::vector<bmt::Bundle>& bundles) {
  return std::any_of(bundles.begin(), bundles.end(), [](const bmt::Bundle& bundle) {
    unsigned op = bundle[1] >> 26;
    return op >= kDmaFirstOp && op <= kDmaLastOp;
  });
}

void setup_host_memory(Testbench& tb, const Program& program) {
  MemSlave& mem = tb.mem;
  mem.expect_idle = !uses_dma(program.bundles);
  mem.check_order = !mem.expect_idle;

  // Slave behaviour
  auto profile = program.directive("mem_profile");
  if (!profile.empty()) mem.profile = MemProfile::named(profile[0]);
  mem.error_rate_ppm = static_cast<unsigned>(program.number("mem_error_rate", 0));
  mem.error_seed = tb.options.seed;
  mem.error_ranges.clear();
  for (auto it = program.directives.equal_range("mem_error"); it.first != it.second; ++it.first) {
    const auto& args = it.first->second;
    check(args.size() >= 3, "testbench: ;! mem_error needs an address, a length and slverr or decerr");
    MemErrorRange range;
    range.first = parse_number(args[0]);
    range.last = range.first + parse_number(args[1]) - 1;
    range.resp = response_code(args[2]);
    if (args.size() > 3) {
      check(args[3] == "read" || args[3] == "write", "testbench: ;! mem_error direction is read or write");
      range.reads = args[3] == "read";
      range.writes = args[3] == "write";
    }
    mem.error_ranges.push_back(range);
  }

  // Host memory, the same bytes in the slave and the model
  for (auto it = program.directives.equal_range("host"); it.first != it.second; ++it.first) {
    const auto& args = it.first->second;
    check(args.size() >= 2, "testbench: ;! host needs an address and a length");
    uint64_t addr = parse_number(args[0]);
    uint64_t len = parse_number(args[1]);
    std::string fill = args.size() > 2 ? args[2] : "random";
    std::vector<uint8_t> bytes(len);
    for (uint64_t index = 0; index < len; ++index) {
      if (fill == "random") {
        bytes[index] = static_cast<uint8_t>(tb.rng.next());
      } else if (fill == "ramp") {
        bytes[index] = static_cast<uint8_t>(addr + index);
      } else {
        check(fill == "zero", "testbench: unknown host fill " + fill);
      }
    }
    mem.fill(addr, bytes);
    tb.model.write_host(addr, bytes.data(), bytes.size());
  }
}

// ";! check_lanes ADDR LEN COPY STRIDE DEST...": lane i of a table read wrote
// its 64 bytes at DEST i, and another command of the program placed the same
// host bytes at COPY + i * STRIDE, apart from every other lane. The model
// keeps the highest lane on a shared byte, while the instruction set lets
// either lane win, so a shared byte only has to hold the byte of one of the
// lanes over it, taken from the model's copies. Every other byte of the
// region must equal the model.
void check_shared_lanes(Testbench& tb, const Program& program) {
  constexpr uint32_t kLaneBytes = 64;
  for (auto it = program.directives.equal_range("check_lanes"); it.first != it.second; ++it.first) {
    const auto& args = it.first->second;
    check(args.size() >= 5 && args.size() <= 20,
          "testbench: ;! check_lanes needs a region, a copy base, a copy stride and 1 to 16 lane destinations");
    const uint32_t addr = static_cast<uint32_t>(parse_number(args[0]));
    const uint32_t len = static_cast<uint32_t>(parse_number(args[1]));
    const uint32_t copy = static_cast<uint32_t>(parse_number(args[2]));
    const uint32_t stride = static_cast<uint32_t>(parse_number(args[3]));
    std::vector<uint32_t> dests;
    for (size_t index = 4; index < args.size(); ++index) {
      dests.push_back(static_cast<uint32_t>(parse_number(args[index])));
      check(dests.back() >= addr && dests.back() + kLaneBytes <= addr + len,
            "testbench: ;! check_lanes destination " + args[index] + " lies outside its region");
    }

    // Read the region from the design
    const uint32_t first = addr & ~7u;
    const uint32_t last = (addr + len + 7) & ~7u;
    const auto seen = words_to_bytes(tb.aperture_read(first, (last - first) / 8));
    std::vector<uint8_t> expect(last - first);
    tb.model.read_dmem(first, expect.data(), expect.size());

    unsigned shared = 0;
    unsigned highest = 0;
    unsigned lower = 0;
    for (uint32_t byte_addr = addr; byte_addr < addr + len; ++byte_addr) {
      const uint8_t value = seen[byte_addr - first];
      std::vector<unsigned> lanes;
      for (unsigned lane = 0; lane < dests.size(); ++lane) {
        if (byte_addr >= dests[lane] && byte_addr < dests[lane] + kLaneBytes) lanes.push_back(lane);
      }
      if (lanes.size() < 2) {
        check(value == expect[byte_addr - first], "data memory at " + hex(byte_addr) + ": design " + hex(value, 2) +
                                                      ", model " + hex(expect[byte_addr - first], 2));
        continue;
      }

      // Match the byte against the copy of each lane over it
      ++shared;
      std::string choices;
      bool found = false;
      std::vector<uint8_t> candidates;
      for (unsigned lane : lanes) {
        uint8_t candidate = 0;
        tb.model.read_dmem(copy + lane * stride + (byte_addr - dests[lane]), &candidate, 1);
        candidates.push_back(candidate);
        found = found || candidate == value;
        choices += " lane " + std::to_string(lane) + " " + hex(candidate, 2);
      }
      check(found, "data memory at " + hex(byte_addr) + ", shared by " + std::to_string(lanes.size()) +
                       " lanes: design " + hex(value, 2) + ", the lanes hold" + choices);

      // Count the bytes that show which lane won
      const bool is_highest = value == candidates.back();
      const bool is_lower = std::find(candidates.begin(), candidates.end() - 1, value) != candidates.end() - 1;
      if (is_highest && !is_lower) ++highest;
      if (is_lower && !is_highest) ++lower;
    }
    check(shared > 0, "testbench: ;! check_lanes at " + hex(addr) + " names no byte that two lanes share");
    std::cout << "  shared lane bytes at " << hex(addr) << ": " << shared << " bytes, " << highest
              << " hold the highest lane's byte only, " << lower << " a lower lane's only" << std::endl;
  }
}

void finish_host_memory(Testbench& tb, const Program& program) {
  MemSlave& mem = tb.mem;
  if (!uses_dma(program.bundles)) return;
  check(mem.quiet(), "memory slave: requests still outstanding after the program ended (" + mem.stats() + ")");
  std::string pending = mem.order_pending();
  check(pending.empty(), "memory master: requests and commands do not match at the end:" + pending);

  // Every byte either side holds, except those of write bursts that got an error
  std::set<uint64_t> pages;
  for (uint64_t base : mem.pages()) pages.insert(base);
  for (uint64_t base : tb.model.host_pages()) pages.insert(base);
  uint64_t compared = 0;
  for (uint64_t base : pages) {
    for (uint64_t addr = base; addr < base + MemSlave::kPageBytes; ++addr) {
      if (!tb.model.host_defined(addr)) continue;
      uint8_t seen = mem.read_byte(addr);
      uint8_t expect = tb.model.read_host(addr);
      check(seen == expect, "host memory at " + hex(addr) + ": design wrote " + hex(seen, 2) + ", model " +
                                hex(expect, 2) + " (" + mem.who_wrote(addr) + ")");
      ++compared;
    }
  }
  std::cout << "  host memory: " << compared << " bytes in " << pages.size() << " pages match the model\n";
  std::cout << "  memory slave: " << mem.stats() << "\n";

  // Figures the source asks for
  uint64_t want_outstanding = program.number("expect_reads_outstanding", 0);
  check(mem.max_reads_outstanding >= want_outstanding,
        "largest number of reads outstanding " + std::to_string(mem.max_reads_outstanding) + ", at least " +
            std::to_string(want_outstanding) + " expected");

  // Give a beat rate miss a result line of its own, so that a listed miss excuses no other check
  std::string rate_miss;
  for (auto it = program.directives.equal_range("expect_beat_rate"); it.first != it.second; ++it.first) {
    const auto& args = it.first->second;
    check(args.size() == 2 && (args[0] == "read" || args[0] == "write"),
          "testbench: ;! expect_beat_rate needs read or write and a rate");
    bool read = args[0] == "read";
    uint64_t beats = read ? mem.read_beats : mem.write_beats;
    uint64_t span = read ? mem.last_read_beat - mem.first_read_beat + 1 : mem.last_write_beat - mem.first_write_beat + 1;
    double rate = beats ? double(beats) / double(span) : 0.0;
    std::cout << "  " << args[0] << " beats per cycle: " << fixed3(rate) << " (" << beats << " beats in " << span
              << " cycles)\n";
    if (rate < std::stod(args[1])) {
      if (!rate_miss.empty()) rate_miss += "; ";
      rate_miss += args[0] + " beats per cycle " + fixed3(rate) + ", target " + args[1];
    }
  }
  if (program.directives.count("expect_beat_rate")) tb.figures["rate"] = rate_miss;

  // ";! expect_first_beat_before_last_read FRAME": ingress took the frame's first
  // beat before the last read beat of the memory master arrived
  auto before_read = program.directive("expect_first_beat_before_last_read");
  if (!before_read.empty()) {
    const size_t frame = parse_number(before_read[0]);
    const auto& firsts = tb.streams.rx_first_cycles();
    check(frame < firsts.size(), "frame " + before_read[0] + " never took its first beat");
    check(mem.read_beats != 0, "no read beat seen");
    std::cout << "  frame " << frame << " first beat at cycle " << firsts[frame] << ", last read beat at cycle "
              << mem.last_read_beat << "\n";
    check(firsts[frame] < mem.last_read_beat,
          "frame " + before_read[0] + " took its first beat after the last read beat");
  }
  auto span_bound = program.directive("expect_read_span");
  if (!span_bound.empty()) {
    const auto& cycles = mem.read_request_cycles;
    check(!cycles.empty(), "no read request seen");
    uint64_t span = cycles.back() - cycles.front() + 1;
    std::cout << "  read request span: " << cycles.size() << " requests in " << span << " cycles, last read beat "
              << mem.last_read_beat - cycles.front() << " cycles after the first request\n";
    check(span <= parse_number(span_bound[0]), "read requests spread over " + std::to_string(span) +
                                                   " cycles, at most " + span_bound[0] + " expected");
  }
}

// Open bursts when a reset comes, from a run of the program
static void run_until_bursts_open(Testbench& tb, const Program& program, const std::string& which) {
  tb.run();
  tb.tick(static_cast<unsigned>(program.number("reset_after", 300)));
  const MemSlave& mem = tb.mem;
  check(!mem.quiet(), "testbench: no burst is open when the " + which + " comes; make reset_after smaller");
  std::cout << "  " << which << " at model PC " << tb.model.pc() << " with " << mem.reads_outstanding
            << " reads outstanding\n";
}

// Present a host access in the first cycle after a reset ends
static TxnPtr first_cycle_write(Testbench& tb, uint16_t addr, uint64_t value) {
  auto saved = tb.host.backpressure;
  tb.host.backpressure.valid_gap_pct = 0;
  auto txn = tb.host.write(addr, {value}, {0xFF});
  tb.host.backpressure = saved;
  return txn;
}

void scenario_dma_resets(Testbench& tb, const Program& program) {
  tb.block_reset();
  tb.setup(program);

  // Core reset with bursts open, then RUN in the first cycle after it
  run_until_bursts_open(tb, program, "core reset");
  uint64_t drains = tb.mem.core_reset_drains;
  core_reset_then_run(tb);
  tb.finish(program);
  check(tb.mem.core_reset_drains > drains, "the core reset found no request outstanding at the memory");
  std::cout << "  after the core reset: " << tb.mem.zero_strobe_beats << " write beats with zero strobes\n";

  // rst_n with bursts open; the slave is reset with the block
  tb.reg_write(reg::kPc, 0);
  tb.model.set_pc(0);
  run_until_bursts_open(tb, program, "rst_n");
  tb.set_rst_n(false);
  tb.tick(6);
  tb.set_rst_n(true);
  auto first = first_cycle_write(tb, reg::kBp1, 0x10123);
  tb.wait(first, "BP1 write right after rst_n");
  check(first->all_okay(), "BP1 write in the first cycle after rst_n got SLVERR");
  tb.expect_reg(reg::kBp1, 0x10FFF, 0x10123, "BP1 written in the first cycle after rst_n");
  tb.reg_write(reg::kBp1, 0);
  check(tb.mem.quiet(), "memory slave not idle after rst_n");

  // The block runs the program again from a fresh load
  tb.model.reset();
  tb.lockstep.clear_shadows();
  tb.setup(program);
  tb.run();
  tb.finish(program);
}

}  // namespace bmt_tb
