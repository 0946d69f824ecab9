// Memory slave self-tests

#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "bmt_mem_slave.h"

namespace bmt_tb {

std::string hex(uint64_t value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%0*llx", digits, static_cast<unsigned long long>(value));
  return text;
}

}  // namespace bmt_tb

using namespace bmt_tb;

namespace {

struct Request {
  uint8_t id;
  uint64_t addr;
  uint8_t len;
  uint8_t size = 6;
  uint8_t burst = 1;
};

struct Beat {
  Wide512 data{};
  uint64_t strb = ~0ull;
  bool last = false;
};

// A scripted master: requests and beats wait for their handshake, responses
// are always accepted
struct Master {
  std::deque<Request> reads, writes;
  std::deque<Beat> beats;
  unsigned read_beats = 0, write_responses = 0;
  std::vector<uint8_t> rresp, bresp;
  std::vector<Wide512> rdata;
  std::function<void(DutOutputs&, uint64_t)> tamper;
  bool core_reset = false;
  uint64_t now = 0;

  void cycle(MemSlave& slave) {
    uint64_t cycle = now++;
    DutInputs in{};
    slave.core_reset(core_reset, cycle);
    slave.drive(in);
    DutOutputs out{};
    out.mem_bready = out.mem_rready = true;
    if (!reads.empty()) {
      out.mem_arvalid = true;
      out.mem_arid = reads.front().id;
      out.mem_araddr = reads.front().addr;
      out.mem_arlen = reads.front().len;
      out.mem_arsize = reads.front().size;
      out.mem_arburst = reads.front().burst;
    }
    if (!writes.empty()) {
      out.mem_awvalid = true;
      out.mem_awid = writes.front().id;
      out.mem_awaddr = writes.front().addr;
      out.mem_awlen = writes.front().len;
      out.mem_awsize = writes.front().size;
      out.mem_awburst = writes.front().burst;
    }
    if (!beats.empty()) {
      out.mem_wvalid = true;
      out.mem_wdata = beats.front().data;
      out.mem_wstrb = beats.front().strb;
      out.mem_wlast = beats.front().last;
    }
    if (tamper) tamper(out, cycle);
    slave.update(out, cycle);
    if (out.mem_arvalid && in.mem_arready && !reads.empty()) reads.pop_front();
    if (out.mem_awvalid && in.mem_awready && !writes.empty()) writes.pop_front();
    if (out.mem_wvalid && in.mem_wready && !beats.empty()) beats.pop_front();
    if (in.mem_rvalid) {
      ++read_beats;
      rresp.push_back(in.mem_rresp);
      rdata.push_back(in.mem_rdata);
    }
    if (in.mem_bvalid) {
      ++write_responses;
      bresp.push_back(in.mem_bresp);
    }
  }
};

Beat beat(uint8_t fill, bool last, uint64_t strb = ~0ull) {
  Beat result;
  for (auto& word : result.data) word = 0x01010101u * fill;
  result.strb = strb;
  result.last = last;
  return result;
}

// A slave and its master; run() keeps the first failure and runs no more after it
struct Bench {
  Rng rng;
  MemSlave slave;
  Master master;
  std::string seen;

  explicit Bench(uint64_t seed, const char* profile = "random") : rng(seed), slave(rng) {
    slave.expect_idle = false;
    slave.profile = MemProfile::named(profile);
  }

  const std::string& run(uint64_t cycles = 3000) {
    try {
      for (uint64_t count = 0; count < cycles && seen.empty(); ++count) master.cycle(slave);
    } catch (const TestFailure& failure) {
      seen = failure.what();
    }
    return seen;
  }
};

unsigned failures = 0;

void expect(const std::string& name, bool ok, const std::string& detail) {
  std::printf("%s %s%s%s\n", ok ? "PASS" : "FAIL", name.c_str(), ok ? "" : ": ", ok ? "" : detail.c_str());
  if (!ok) ++failures;
}

void expect_failure(const std::string& name, const std::string& seen, const std::string& fragment) {
  expect(name, seen.find(fragment) != std::string::npos, "expected a failure with '" + fragment + "', got '" + seen + "'");
}

}  // namespace

int main() {
  std::printf("Running memory slave self-tests\n");

  // Write then read back, with data ahead of its address and random timing
  {
    Bench bench(5);
    Master& master = bench.master;
    master.beats = {beat(0x11, false), beat(0x22, true, 0x00000000FFFF0000ull)};
    bench.run(40);
    master.writes = {Request{32, 0x1000040, 1}};
    bench.run();
    master.reads = {Request{3, 0x1000040, 1}};
    bench.run();
    const MemSlave& slave = bench.slave;
    bool data = master.rdata.size() == 2 && master.rdata[0][0] == 0x11111111u && master.rdata[1][4] == 0x22222222u &&
                master.rdata[1][0] == 0 && slave.read_byte(0x1000080 + 16) == 0x22 && slave.read_byte(0x1000080) == 0;
    expect("slave_round_trip", bench.seen.empty() && data && master.write_responses == 1 && slave.quiet(),
           bench.seen + " " + slave.stats());
  }

  // Master rule violations, one at a time
  struct Bad {
    const char* name;
    std::deque<Request> reads;
    std::deque<Request> writes;
    std::deque<Beat> beats;
    const char* profile;
    const char* fragment;
  };
  const std::vector<Bad> bad = {
      {"slave_rejects_misaligned", {{1, 0x1010, 0}}, {}, {}, "random", "not 64-byte aligned"},
      {"slave_rejects_1k_crossing", {{1, 0x3C0, 1}}, {}, {}, "random", "crosses a 1 KB boundary"},
      {"slave_rejects_long_burst", {{1, 0x0, 16}}, {}, {}, "random", "longer than 16 beats"},
      {"slave_rejects_size", {{1, 0x0, 0, 5}}, {}, {}, "random", "has size 5"},
      {"slave_rejects_wrap", {{1, 0x0, 0, 6, 2}}, {}, {}, "random", "INCR expected"},
      {"slave_rejects_read_id", {{32, 0x0, 0}}, {}, {}, "random", "read IDs are 0 to 31"},
      {"slave_rejects_write_id", {}, {{31, 0x0, 0}}, {beat(1, true)}, "random", "write IDs are 32 to 39"},
      {"slave_rejects_id_reuse", {{7, 0x0, 0}, {7, 0x40, 0}}, {}, {}, "slow", "reuses an ID"},
      {"slave_rejects_wlast", {}, {{33, 0x0, 1}}, {beat(1, true), beat(2, true)}, "random", "mem_wlast"},
      {"slave_rejects_strobe_gap", {}, {{33, 0x0, 0}}, {beat(1, true, 0xF0F)}, "random", "not one run"},
      {"slave_rejects_zero_strobe", {}, {{33, 0x0, 0}}, {beat(1, true, 0)}, "random",
       "wstrb zero outside a core reset"},
  };
  for (const auto& item : bad) {
    Bench bench(3, item.profile);
    bench.master.reads = item.reads;
    bench.master.writes = item.writes;
    bench.master.beats = item.beats;
    expect_failure(item.name, bench.run(), item.fragment);
  }

  // Payload changed before the handshake
  {
    Bench bench(4);
    bench.slave.profile.arready_pct = 0;
    bench.master.reads = {Request{1, 0x0, 0}};
    bench.master.tamper = [](DutOutputs& out, uint64_t cycle) {
      if (cycle == 3) out.mem_araddr = 0x40;
    };
    expect_failure("slave_rejects_unstable_request", bench.run(10), "changed before mem_arready");
  }

  // Any request when none may come
  {
    Bench bench(4);
    bench.slave.expect_idle = true;
    bench.master.reads = {Request{1, 0x0, 0}};
    expect_failure("slave_rejects_unexpected_request", bench.run(10), "no request is expected");
  }

  // Core reset: a new request during the drain, data after the reset, and a good drain
  {
    Bench bench(6, "deep");
    bench.master.reads = {Request{1, 0x0, 15}};
    bench.run(10);
    bench.master.core_reset = true;
    bench.run(20);
    bench.master.core_reset = false;
    bench.master.reads = {Request{2, 0x400, 0}};
    expect_failure("slave_rejects_request_during_drain", bench.run(60), "before every request from before the core reset");
  }
  for (bool good : {false, true}) {
    Bench bench(6, "fast");
    Master& master = bench.master;
    master.writes = {Request{34, 0x0, 3}};
    master.beats = {beat(1, false)};
    bench.run(5);
    master.core_reset = true;
    bench.run(5);
    master.beats = {beat(0, false, 0), beat(0, false, 0), good ? beat(0, true, 0) : beat(2, true)};
    bench.run(40);
    master.core_reset = false;
    master.reads = {Request{2, 0x400, 0}};
    bench.run(100);
    const MemSlave& slave = bench.slave;
    if (good) {
      expect("slave_takes_core_reset_drain", bench.seen.empty() && slave.quiet() && slave.zero_strobe_beats == 3 &&
                                                  slave.core_reset_drains == 1 && master.read_beats == 1,
             bench.seen + " " + slave.stats());
    } else {
      expect_failure("slave_rejects_data_after_core_reset", bench.seen, "zero expected");
    }
  }

  // Core reset without allowance: a request or a data beat may rise in the
  // reset's first cycle, from the register that took it the cycle before, and
  // one that rises later is new
  for (bool late : {false, true}) {
    Bench bench(6, "fast");
    bench.run(5);
    bench.master.core_reset = true;
    if (late) bench.run(1);
    bench.master.reads = {Request{2, 0x400, 0}};
    if (late) {
      expect_failure("slave_rejects_request_in_second_reset_cycle", bench.run(5), "raised during the core reset");
    } else {
      bench.run(40);
      bench.master.core_reset = false;
      bench.run(40);
      expect("slave_takes_request_in_first_reset_cycle",
             bench.seen.empty() && bench.slave.quiet() && bench.master.read_beats == 1,
             bench.seen + " " + bench.slave.stats());
    }
  }
  {
    Bench bench(6, "fast");
    Master& master = bench.master;
    MemSlave& slave = bench.slave;
    slave.stall = true;
    master.reads = {Request{1, 0x0, 3}};
    bench.run(5);
    master.core_reset = true;
    bench.run(3);
    slave.stall = false;
    bench.run(10);
    master.core_reset = false;
    bench.run(100);
    master.reads = {Request{2, 0x400, 0}};
    bench.run(100);
    expect("slave_takes_request_held_across_reset",
           bench.seen.empty() && slave.quiet() && slave.core_reset_holds == 1 && master.read_beats == 5,
           bench.seen + " " + slave.stats());
  }
  for (int when : {0, 1, 2}) {
    // 0: held from before the reset, 1: rises in its first cycle, 2: rises in its second
    Bench bench(6, "fast");
    Master& master = bench.master;
    master.writes = {Request{34, 0x0, 1}};
    bench.slave.stall = when == 0;
    if (when == 0) master.beats = {beat(7, false), beat(0, true, 0)};
    bench.run(5);
    master.core_reset = true;
    if (when == 2) bench.run(1);
    if (when != 0) master.beats = {beat(7, false), beat(0, true, 0)};
    bench.run(3);
    bench.slave.stall = false;
    bench.run(100);
    if (when == 2) {
      expect_failure("slave_rejects_data_in_second_reset_cycle", bench.seen, "zero expected");
    } else {
      expect(when == 0 ? "slave_takes_beat_held_across_reset" : "slave_takes_beat_in_first_reset_cycle",
             bench.seen.empty() && bench.slave.read_byte(0x3F) == 7 && master.write_responses == 1,
             bench.seen + " " + bench.slave.stats());
    }
  }

  {
    Bench bench(6, "fast");
    Master& master = bench.master;
    master.writes = {Request{34, 0x0, 1}};
    bench.run(5);
    master.core_reset = true;
    bench.slave.stall = true;
    bench.run(1);
    master.beats = {beat(7, false), beat(0, true, 0)};
    bench.run(3);
    bench.slave.stall = false;
    expect_failure("slave_rejects_data_rising_in_reset_then_held", bench.run(100), "zero expected");
  }

  // Shared IDs: several bursts outstanding, answered in order within the ID
  {
    Bench bench(9);
    bench.slave.shared_ids = 1ull << 40 | 1ull << 41;
    bool ordered = true;
    for (unsigned round = 0; round < 20; ++round) {
      bench.slave.fill(0x4000, std::vector<uint8_t>(64, 0xA0));
      bench.slave.fill(0x4040, std::vector<uint8_t>(64, 0xB0));
      bench.master.rdata.clear();
      bench.master.bresp.clear();
      bench.master.reads = {Request{40, 0x4000, 0}, Request{40, 0x4040, 0}};
      bench.master.writes = {Request{41, 0x8000, 0}, Request{41, 0x0, 0}};
      bench.master.beats = {beat(1, true), beat(2, true)};
      bench.slave.error_ranges = {MemErrorRange{0x8000, 0x8000, kMemDecerr, false, true}};
      bench.run(800);
      ordered = ordered && bench.master.rdata.size() == 2 && bench.master.rdata[0][0] == 0xA0A0A0A0u &&
                bench.master.rdata[1][0] == 0xB0B0B0B0u && bench.master.bresp.size() == 2 &&
                bench.master.bresp[0] == kMemDecerr && bench.master.bresp[1] == kMemOkay;
    }
    expect("slave_keeps_order_within_shared_id", bench.seen.empty() && ordered, bench.seen);
  }

  // Request order against the ranges of the commands
  for (bool good : {true, false}) {
    Bench bench(8, "fast");
    bench.slave.check_order = true;
    bench.slave.expect_transfer(false, 0x1010, 0x500);
    bench.slave.expect_transfer(false, 0x8000, 0x40);
    if (good) {
      bench.master.reads = {Request{1, 0x1000, 15}, Request{2, 0x1400, 4}, Request{3, 0x8000, 0}};
      bench.run(200);
      std::string pending = bench.slave.order_pending();
      expect("slave_takes_request_order", bench.seen.empty() && pending.empty(), bench.seen + pending);
    } else {
      bench.master.reads = {Request{1, 0x1000, 15}, Request{3, 0x8000, 0}, Request{2, 0x1400, 4}};
      expect_failure("slave_rejects_request_order", bench.run(200), "the next beat of the commands in order");
    }
  }

  // Injected responses and the count of reads outstanding
  {
    Bench bench(7, "deep");
    MemSlave& slave = bench.slave;
    slave.error_ranges.push_back(MemErrorRange{0x1041, 0x1041, kMemSlverr, true, false});
    slave.error_ranges.push_back(MemErrorRange{0x2000, 0x2000, kMemDecerr, false, true});
    bool map = slave.read_response(0x1040) == kMemSlverr && slave.read_response(0x1000) == kMemOkay &&
               slave.write_response(0x1040) == kMemOkay && slave.write_response(0x23C0) == kMemDecerr &&
               slave.write_response(0x2400) == kMemOkay;
    Master& master = bench.master;
    for (uint8_t id = 0; id < 32; ++id) master.reads.push_back(Request{id, 0x1040 + 0x400ull * id, 0});
    master.writes = {Request{35, 0x2040, 0}};
    master.beats = {beat(9, true)};
    bench.run(1500);
    unsigned slverr = 0;
    for (uint8_t resp : master.rresp) slverr += resp == kMemSlverr;
    bool responses = slverr == 1 && master.bresp.size() == 1 && master.bresp[0] == kMemDecerr &&
                     slave.read_byte(0x2040) == 0;
    expect("slave_error_map", map && responses && bench.seen.empty(), bench.seen + " " + slave.stats());
    expect("slave_counts_reads_outstanding", slave.max_reads_outstanding == 32,
           std::to_string(slave.max_reads_outstanding));
    slave.error_rate_ppm = 500000;
    unsigned marked = 0;
    for (uint64_t beat_addr = 0; beat_addr < 64 * 1000; beat_addr += 64) marked += slave.read_response(beat_addr) != 0;
    expect("slave_error_rate", marked > 400 && marked < 600, std::to_string(marked) + " of 1000 beats marked");
  }

  std::printf("memory slave: %u failed\n", failures);
  return failures ? 1 : 0;
}
