// Forwarding traffic scenarios

#include "bmt_fwd_scenarios.h"

#include "bmt_fwd_files.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <iostream>

namespace bmt_tb {

namespace {

struct FwdConfig {
  std::string frames_path;
  std::string egress_path;
  double interval = 0.0;  // cycles between first beats offered, 0 for back to back
  unsigned ready_pct = 100;
  size_t expect = 0;      // egress frames expected when nothing is reset
  bool tready_target = false;
  bool digest = false;    // the host asks the program for its lane-0 digest
  uint64_t stall_limit = 200000;
};

std::string env(const char* name, const std::string& fallback = "") {
  const char* value = std::getenv(name);
  return value ? std::string(value) : fallback;
}

FwdConfig read_config() {
  FwdConfig config;
  config.frames_path = env("BMT_FWD_FRAMES");
  config.egress_path = env("BMT_FWD_EGRESS");
  check(!config.frames_path.empty() && !config.egress_path.empty(),
        "testbench: BMT_FWD_FRAMES and BMT_FWD_EGRESS must name the frame files");
  config.interval = std::stod(env("BMT_FWD_INTERVAL", "0"));
  config.ready_pct = static_cast<unsigned>(std::stoul(env("BMT_FWD_READY", "100")));
  config.expect = std::stoul(env("BMT_FWD_EXPECT", "0"));
  config.tready_target = env("BMT_FWD_TREADY_TARGET", "0") == "1";
  config.digest = env("BMT_FWD_DIGEST", "0") == "1";
  return config;
}

std::vector<bmt::IngressFrame> read_frames(const std::string& path) {
  auto frames = bmt_fwd::read_frames(path);
  check(!frames.empty(), "testbench: no frame in " + path);
  return frames;
}

void write_egress(const std::string& path, const std::vector<bmt::EgressFrame>& frames, size_t from) {
  check(bmt_fwd::write_egress(path, frames, from), "testbench: cannot write " + path);
}

// Stream peer access
std::vector<bmt::EgressFrame> egress_frames(Testbench& tb) {
  std::vector<bmt::EgressFrame> frames;
  for (const auto& seen : tb.streams.tx_frames()) {
    if (!seen.closed_by_reset) frames.push_back(seen.frame);
  }
  return frames;
}

size_t egress_count(Testbench& tb) {
  size_t count = 0;
  for (const auto& seen : tb.streams.tx_frames()) count += seen.closed_by_reset ? 0 : 1;
  return count;
}

void offer(Testbench& tb, const std::vector<bmt::IngressFrame>& frames, double interval) {
  tb.streams.rx_interval = interval;
  for (const auto& frame : frames) tb.streams.offer(frame);
}

// Offer the frames, run until egress has sent the expected count, and
// report the ingress figures
struct TrafficResult {
  uint64_t offered_cycles = 0;
  uint64_t tready_low = 0;
  double mean_interval = 0.0;
  uint64_t min_interval = 0;
};

// Mean cycles between the first beats of consecutive egress frames, and the share of cycles with tx_tvalid
std::string egress_figures(Testbench& tb) {
  const auto& seen = tb.streams.tx_frames();
  if (seen.size() < 2) return "fewer than two egress frames";
  double span = static_cast<double>(seen.back().first_cycle - seen.front().first_cycle);
  uint64_t beats = 0;
  for (size_t index = 0; index + 1 < seen.size(); ++index) beats += (seen[index].frame.bytes.size() + 63) / 64;
  char text[160];
  std::snprintf(text, sizeof text, "egress frame interval: mean %.3f cycles, %.3f beats per cycle", span / (seen.size() - 1),
                static_cast<double>(beats) / span);
  return text;
}

void print_figures(const std::string& name, const TrafficResult& result, size_t frames, const FwdConfig& config) {
  std::cout << "  figure " << name << ": " << frames << " frames offered one every " << config.interval
            << " cycles with egress ready " << config.ready_pct << " %; rx_tready "
            << (result.tready_low ? "fell in " + std::to_string(result.tready_low) + " cycles" : std::string("never fell"))
            << "; frame interval taken: mean " << result.mean_interval << ", smallest " << result.min_interval
            << " cycles" << std::endl;
}

// Wait until egress holds count frames, with a bound on cycles without progress
void run_until_egress(Testbench& tb, size_t count, uint64_t stall_limit) {
  uint64_t last_progress = tb.cycle();
  size_t seen = egress_count(tb);
  while (egress_count(tb) < count || !tb.streams.rx_idle() || tb.streams.tx_busy()) {
    tb.tick();
    if (egress_count(tb) != seen) {
      seen = egress_count(tb);
      last_progress = tb.cycle();
    }
    check(tb.cycle() - last_progress < stall_limit,
          "no egress frame for " + std::to_string(stall_limit) + " cycles: " + std::to_string(seen) + " of " +
              std::to_string(count) + " sent, " + std::to_string(tb.streams.rx_taken()) + " first beats and " +
              std::to_string(tb.streams.rx_finished()) + " last beats taken, " +
              std::to_string(tb.streams.tx_expected_left()) + " model frames not yet sent, model PC " +
              std::to_string(tb.model.pc()) + ", last commit at cycle " + std::to_string(tb.lockstep.last_commit_cycle));
  }
  tb.tick(400);
  check(egress_count(tb) == count, "egress sent " + std::to_string(egress_count(tb)) +
                                               " frames, expected " + std::to_string(count));
}

// Halt the forwarding loop and compare the state with the model
void stop(Testbench& tb) {
  tb.halt();
  tb.wait_halted(20000);
  tb.tick(4);
  std::string pending = tb.lockstep.undrained();
  check(pending.empty(), "register writes expected but never seen:" + pending);
  tb.compare_debug_state();
  tb.streams.final_check();
}

TrafficResult ingress_result(Testbench& tb) {
  TrafficResult result;
  const auto& firsts = tb.streams.rx_first_cycles();
  result.tready_low = tb.streams.rx_tready_low;
  if (firsts.size() >= 2) {
    result.mean_interval = static_cast<double>(firsts.back() - firsts.front()) / static_cast<double>(firsts.size() - 1);
    result.min_interval = ~0ull;
    for (size_t index = 1; index < firsts.size(); ++index) {
      result.min_interval = std::min<uint64_t>(result.min_interval, firsts[index] - firsts[index - 1]);
    }
  }
  return result;
}

// Load the program and start it with egress ready in the given share of cycles
void start_forwarding(Testbench& tb, const Program& program, const FwdConfig& config, unsigned ready_pct) {
  tb.block_reset();
  tb.setup(program);
  tb.streams.tready_pct = ready_pct;
  if (config.digest) tb.reg_write(reg::kDbH2c, 1);
  tb.run();
}

void scenario_fwd_traffic(Testbench& tb, const Program& program) {
  FwdConfig config = read_config();
  auto frames = read_frames(config.frames_path);
  start_forwarding(tb, program, config, config.ready_pct);
  offer(tb, frames, config.interval);
  run_until_egress(tb, config.expect, config.stall_limit);
  stop(tb);
  write_egress(config.egress_path, egress_frames(tb), 0);
  auto result = ingress_result(tb);
  print_figures("traffic", result, frames.size(), config);
  std::cout << "  figure egress: " << egress_figures(tb) << std::endl;
  if (config.tready_target) check(result.tready_low == 0, "rx_tready fell at line rate with egress always ready");
}

// Frames of up to 9,216 bytes with egress held until the ring is full
void scenario_fwd_ring_full(Testbench& tb, const Program& program) {
  FwdConfig config = read_config();
  auto frames = read_frames(config.frames_path);
  // A txpush waits for room in the tx queue while egress is held, so the core stalls on purpose
  tb.watchdog = 1000000;
  start_forwarding(tb, program, config, 0);
  offer(tb, frames, 0.0);
  uint64_t start = tb.cycle();
  while (tb.streams.rx_tready_low < 2000) {
    tb.tick();
    check(tb.cycle() - start < 400000, "the ring never filled with egress held");
  }
  size_t held = tb.streams.rx_taken();
  std::cout << "  figure ring_full: ingress held after " << held << " frames had their first beat taken, "
            << tb.cycle() - start << " cycles after the first was offered" << std::endl;
  check(held < frames.size(), "every frame was taken with egress held; the ring never filled");
  tb.streams.tready_pct = config.ready_pct;
  run_until_egress(tb, config.expect, config.stall_limit);
  stop(tb);
  write_egress(config.egress_path, egress_frames(tb), 0);
}

// A core reset, then rst_n with the peers, each in mid-traffic, with a
// transfer on every port in the first cycle after each reset ends
void scenario_fwd_resets(Testbench& tb, const Program& program) {
  FwdConfig config = read_config();
  auto frames = read_frames(config.frames_path);
  start_forwarding(tb, program, config, config.ready_pct);
  offer(tb, frames, config.interval);
  size_t third = frames.size() / 3;
  while (tb.streams.rx_taken() < third) tb.tick();

  // Core reset in mid-traffic; ingress keeps offering back to back across it
  tb.streams.rx_interval = 0.0;
  uint64_t resets = tb.lockstep.core_resets;
  auto reset = tb.host.write(reg::kCtrl, {ctrl::kCoreReset}, {0xFF});
  tb.wait(reset, "CTRL.CORE_RESET write in mid-traffic");
  tb.set_running(false);
  check(tb.lockstep.core_resets > resets || tb.lockstep.in_core_reset(), "the core reset did not start");
  auto saved = tb.host.backpressure;
  tb.host.backpressure.valid_gap_pct = 0;
  tb.streams.tready_pct = 100;
  while (tb.lockstep.in_core_reset()) tb.tick();
  auto id_read = tb.host.read(reg::kId, 1);
  tb.tick();
  tb.wait(id_read, "ID read in the first cycle after the core reset");
  check((id_read->rdata[0] & 0xFFFFFFFF) == 0x424D5444, "ID read after the core reset returns " + hex(id_read->rdata[0]));
  tb.host.backpressure = saved;
  tb.streams.tready_pct = config.ready_pct;
  tb.wait_halted(2000);
  tb.tick(200);
  size_t core_from = tb.streams.rx_taken();
  tb.streams.tx_clear();
  tb.streams.rx_interval = config.interval;
  tb.run();
  while (tb.streams.rx_taken() < 2 * third) tb.tick();
  size_t after_core = tb.streams.tx_frames().size();
  std::cout << "  figure core_reset: frames from " << core_from << " offered after the core reset, " << after_core
            << " sent so far" << std::endl;
  check(after_core > 0, "no frame was forwarded after the core reset");

  // rst_n with every peer reset in mid-traffic
  tb.streams.rx_interval = 0.0;
  tb.set_rst_n(false);
  size_t block_from = tb.streams.rx_finished();
  tb.tick(6);
  tb.model.reset();
  tb.lockstep.clear_shadows();
  tb.host.backpressure.valid_gap_pct = 0;
  tb.streams.tready_pct = 100;
  tb.set_rst_n(true);
  auto id_after = tb.host.read(reg::kId, 1);
  tb.wait(id_after, "ID read in the first cycle after rst_n");
  check((id_after->rdata[0] & 0xFFFFFFFF) == 0x424D5444, "ID read after rst_n returns " + hex(id_after->rdata[0]));
  tb.host.backpressure = saved;
  tb.streams.tready_pct = config.ready_pct;
  tb.streams.tx_clear();
  tb.setup(program);
  tb.streams.rx_interval = config.interval;
  tb.run();

  // Frames offered after rst_n must all leave
  // The line-rate frames are never dropped, so every one of them leaves
  size_t expect = frames.size() - block_from;
  run_until_egress(tb, expect, config.stall_limit);
  stop(tb);
  write_egress(config.egress_path, egress_frames(tb), block_from);
  print_figures("resets", ingress_result(tb), frames.size(), config);
}

}  // namespace

bool run_fwd_scenario(Testbench& tb, const std::string& name, const Program& program) {
  if (name == "fwd_traffic") {
    scenario_fwd_traffic(tb, program);
  } else if (name == "fwd_ring_full") {
    scenario_fwd_ring_full(tb, program);
  } else if (name == "fwd_resets") {
    scenario_fwd_resets(tb, program);
  } else {
    return false;
  }
  return true;
}

}  // namespace bmt_tb
