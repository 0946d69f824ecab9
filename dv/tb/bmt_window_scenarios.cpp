// Data memory window scenarios

#include "bmt_window_scenarios.h"

#include <algorithm>
#include <iostream>

#include "bmt_pkt_scenarios.h"

namespace bmt_tb {

HostWrites::HostWrites(Testbench& tb, const Program& program) : tb_(tb) {
  auto args = program.directive("host_writes");
  if (args.empty()) return;
  check(args.size() == 2, "testbench: ;! host_writes needs an address and a length");
  addr_ = static_cast<uint32_t>(parse_number(args[0]));
  length_ = static_cast<uint32_t>(parse_number(args[1]));
  check(addr_ % 8 == 0 && length_ % 8 == 0 && length_ != 0 && addr_ + length_ <= kDmemBytes,
        "testbench: ;! host_writes needs an 8-byte aligned range inside data memory");
}

// Point WPTR at the range, then write it once the pointer write is answered
void HostWrites::start_round() {
  if (rounds_ == 0) {
    saved_ = tb_.host.backpressure;
    tb_.host.backpressure.valid_gap_pct = 0;
  }
  open_.push_back(tb_.host.write(reg::kWptr, {addr_}, {0xFF}));
  pointer_open_ = true;
  ++rounds_;
}

void HostWrites::tick() {
  if (!active()) return;
  bool done = std::all_of(open_.begin(), open_.end(), [](const TxnPtr& txn) { return txn->done; });
  if (!done) return;
  for (const auto& txn : open_) {
    check(txn->all_okay(), "host write of data memory in round " + std::to_string(rounds_) + " got SLVERR");
  }
  open_.clear();
  if (pointer_open_) {
    pointer_open_ = false;
    std::vector<uint8_t> bytes(length_);
    for (auto& byte : bytes) byte = static_cast<uint8_t>(tb_.rng.next());
    tb_.model.write_dmem(addr_, bytes.data(), bytes.size());
    open_ = tb_.aperture_write_start(bytes_to_words(bytes));
  } else if (tb_.running()) {
    start_round();
  }
}

void HostWrites::drain() {
  if (!active()) return;
  while (!open_.empty()) {
    for (const auto& txn : open_) tb_.wait(txn, "write of data memory");
    tick();
  }
  if (rounds_ != 0) tb_.host.backpressure = saved_;
  std::cout << "  host writes: " << rounds_ << " rounds of " << length_ << " bytes at " << hex(addr_) << std::endl;
}

namespace {

// Frames from ";! frame" lines offered while the program runs, with host
// writes of data memory beside them; egress is always ready
void scenario_window_fill(Testbench& tb, const Program& program) {
  check(!kLookasideBuild, "the window fill scenario needs the stream ports of the inline build");
  tb.block_reset();
  tb.streams.tready_pct = 100;
  tb.streams.rx_valid_pct = static_cast<unsigned>(program.number("rx_valid_pct", 100));
  auto frames = program_frames(tb, program);
  tb.setup(program);

  HostWrites writes(tb, program);
  tb.on_tick = [&] { writes.tick(); };
  tb.run();
  for (const auto& frame : frames) tb.streams.offer(frame.first, frame.second);

  // Stop the host writes at the halt, then check the run
  while (tb.running()) tb.tick();
  writes.drain();
  tb.on_tick = nullptr;
  tb.finish(program);
  check(tb.streams.rx_idle(), "the program ended before ingress took every frame");
  std::cout << "  frames: " << tb.streams.rx_offered() << " offered, " << tb.streams.tx_matched()
            << " egress frames matched the model, halted at cycle " << tb.cycle() << std::endl;
}

}  // namespace

bool run_window_scenario(Testbench& tb, const std::string& name, const Program& program) {
  if (name != "window_fill") return false;
  scenario_window_fill(tb, program);
  return true;
}

}  // namespace bmt_tb
