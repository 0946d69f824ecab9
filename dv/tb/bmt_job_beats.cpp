// DPI entry point of the job frame probe

#include "bmt_job_beats.h"

#include "svdpi.h"

namespace bmt_tb {

std::deque<JobBeat>& job_beats() {
  static std::deque<JobBeat> beats;
  return beats;
}

}  // namespace bmt_tb

extern "C" void bmt_tb_job_beat(svBit first, svBit last, unsigned long long user) {
  bmt_tb::job_beats().push_back({first != 0, last != 0, user});
}
