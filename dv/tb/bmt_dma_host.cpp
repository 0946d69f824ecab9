// Host memory set-up and checks of DMA tests

#include "bmt_dma_host.h"

#include <algorithm>
#include <cstdio>
#include <iostream>
#include <set>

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

void finish_host_memory(Testbench& tb, const Program& program) {
  MemSlave& mem = tb.mem;
  if (!uses_dma(program.bundles)) return;
  check(mem.quiet(), "memory slave: requests still outstanding after the program ended (" + mem.stats() + ")");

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
                                hex(expect, 2));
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
    check(rate >= std::stod(args[1]), args[0] + " beats per cycle " + fixed3(rate) + ", target " + args[1]);
  }
  auto span_bound = program.directive("expect_read_span");
  if (!span_bound.empty()) {
    const auto& cycles = mem.read_request_cycles;
    check(!cycles.empty(), "no read request seen");
    uint64_t span = cycles.back() - cycles.front() + 1;
    std::cout << "  read request span: " << cycles.size() << " requests in " << span << " cycles\n";
    check(span <= parse_number(span_bound[0]), "read requests spread over " + std::to_string(span) +
                                                   " cycles, at most " + span_bound[0] + " expected");
  }
}

}  // namespace bmt_tb
