// Frame files of the forwarding tests

#pragma once

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <string>
#include <vector>

#include "bmt_model_pktq.h"

namespace bmt_fwd {

// One frame a line: metadata, upstream error flag, bytes with FCS, in hex
inline std::vector<bmt::IngressFrame> read_frames(const std::string& path) {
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

// Egress frames after a line naming the first ingress frame they answer
inline bool write_egress(const std::string& path, const std::vector<bmt::EgressFrame>& frames, size_t from) {
  static const char* digits = "0123456789abcdef";
  std::ofstream out(path);
  out << "from " << from << "\n";
  for (const auto& frame : frames) {
    char meta[17];
    std::snprintf(meta, sizeof meta, "%016llx", static_cast<unsigned long long>(frame.meta));
    out << meta << " " << (frame.error ? 1 : 0) << " ";
    for (uint8_t byte : frame.bytes) out << digits[byte >> 4] << digits[byte & 15];
    out << "\n";
  }
  return out.good();
}

}  // namespace bmt_fwd
