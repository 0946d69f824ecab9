// Beats the job DMA hands to its packet port, as the probe reports them

#pragma once

#include <cstdint>
#include <deque>

namespace bmt_tb {

struct JobBeat {
  bool first;
  bool last;
  uint64_t user;
};

std::deque<JobBeat>& job_beats();

}  // namespace bmt_tb
