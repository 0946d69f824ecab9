// Forwarding program on the reference model alone

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <string>
#include <vector>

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

std::vector<bmt::IngressFrame> read_frames(const std::string& path) {
  std::ifstream in(path);
  std::vector<bmt::IngressFrame> frames;
  std::string meta, error, data;
  while (in >> meta >> error >> data) {
    bmt::IngressFrame frame;
    frame.meta = std::stoull(meta, nullptr, 16);
    frame.error = error == "1";
    for (size_t index = 0; index + 1 < data.size(); index += 2) {
      frame.bytes.push_back(static_cast<uint8_t>(std::stoul(data.substr(index, 2), nullptr, 16)));
    }
    frames.push_back(std::move(frame));
  }
  return frames;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 5) {
    std::cerr << "usage: fwd_model PROGRAM.hex FRAMES EGRESS MAX_STEPS\n";
    return 2;
  }
  auto bundles = read_program(argv[1]);
  auto frames = read_frames(argv[2]);
  const uint64_t max_steps = std::stoull(argv[4]);
  if (bundles.empty() || frames.empty()) {
    std::cout << "FAIL fwd_model: no program or no frames" << std::endl;
    return 1;
  }

  bmt::Model model(bmt::Config{});
  for (size_t pc = 0; pc < bundles.size(); ++pc) model.write_imem(static_cast<uint16_t>(pc), bundles[pc]);
  model.reset();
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

  std::ofstream out(argv[3]);
  out << "from 0\n";
  for (const auto& frame : egress) {
    char meta[17];
    std::snprintf(meta, sizeof meta, "%016llx", static_cast<unsigned long long>(frame.meta));
    out << meta << " " << (frame.error ? 1 : 0) << " ";
    static const char* digits = "0123456789abcdef";
    for (uint8_t byte : frame.bytes) out << digits[byte >> 4] << digits[byte & 15];
    out << "\n";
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
