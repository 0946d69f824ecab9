// Forwarding program on the reference model alone

#include <cstdlib>
#include <fstream>
#include <iostream>
#include <string>
#include <vector>

#include "bmt_fwd_files.h"
#include "bmt_model.h"
#include "bmt_model_pktq.h"

namespace {

// Frames held at once; eight of the largest leave room for the next in the ring
constexpr unsigned kHeldFrames = 8;
constexpr uint64_t kIdleSteps = 20000;

std::vector<bmt::Bundle> read_program(const std::string& path) {
  std::ifstream in(path);
  std::vector<bmt::Bundle> bundles;
  std::string line;
  while (std::getline(in, line)) {
    if (line.size() < 32) continue;
    bmt::Bundle bundle{};
    for (unsigned slot = 0; slot < 4; ++slot) {
      bundle[slot] = static_cast<uint32_t>(std::stoul(line.substr(24 - 8 * slot, 8), nullptr, 16));
    }
    bundles.push_back(bundle);
  }
  return bundles;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 5 && argc != 6) {
    std::cerr << "usage: fwd_model PROGRAM.hex FRAMES EGRESS MAX_STEPS [DOORBELL]\n";
    return 2;
  }
  auto bundles = read_program(argv[1]);
  auto frames = bmt_fwd::read_frames(argv[2]);
  const uint64_t max_steps = std::stoull(argv[4]);
  if (bundles.empty() || frames.empty()) {
    std::cout << "FAIL fwd_model: no program or no frames" << std::endl;
    return 1;
  }

  bmt::Model model(bmt::Config{});
  for (size_t pc = 0; pc < bundles.size(); ++pc) model.write_imem(static_cast<uint16_t>(pc), bundles[pc]);
  model.reset();
  if (argc == 6) model.host_set_db_h2c(static_cast<uint32_t>(std::stoul(argv[5], nullptr, 0)));
  auto& queue = model.packet_queue();

  // Whole frames arrive while few are held; egress frames are taken as soon as they are queued
  std::vector<bmt::EgressFrame> egress;
  size_t next = 0;
  uint64_t last_progress = 0;
  uint64_t step = 0;
  for (; step < max_steps; ++step) {
    while (next < frames.size() && queue.frames_held() < kHeldFrames) {
      std::string refusal = queue.arrive(frames[next], step);
      if (!refusal.empty()) {
        std::cout << "FAIL fwd_model: frame " << next << " refused: " << refusal << std::endl;
        return 1;
      }
      queue.finish(step);
      ++next;
      last_progress = step;
    }
    bmt::StepResult result = model.step();
    if (result.fault != bmt::Fault::kNone || result.halt) {
      std::cout << "FAIL fwd_model: the program stopped at PC " << result.pc << " with fault "
                << static_cast<unsigned>(result.fault) << std::endl;
      return 1;
    }
    while (!queue.egress.empty()) {
      egress.push_back(queue.egress.front());
      queue.egress.pop_front();
      last_progress = step;
    }
    if (queue.descriptors()) queue.sent_through(queue.descriptors() - 1, step);
    if (next == frames.size() && step - last_progress > kIdleSteps) break;
  }

  if (!bmt_fwd::write_egress(argv[3], egress, 0)) {
    std::cout << "FAIL fwd_model: cannot write " << argv[3] << std::endl;
    return 1;
  }
  std::cout << "  figure model: " << frames.size() << " frames offered, " << next << " arrived, " << egress.size()
            << " sent in " << step << " bundles" << std::endl;
  if (next != frames.size()) {
    std::cout << "FAIL fwd_model: only " << next << " of " << frames.size() << " frames arrived" << std::endl;
    return 1;
  }
  std::cout << "PASS fwd_model" << std::endl;
  return 0;
}
