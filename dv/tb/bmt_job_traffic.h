// Job stream scenarios of the lookaside build

#pragma once

#include "bmt_testbench.h"

namespace bmt_tb {

// A program that takes jobs without end, fed by the host while completions are taken,
// in lockstep with the model; ";! jobs N" and ";! job_mix NAME=VALUE ..." set the traffic
void scenario_job_stream(Testbench& tb, const Program& program);
// The forwarding program on IPv4 jobs, dropped by their TTL
void scenario_job_stream_fwd(Testbench& tb, const Program& program);
// Core resets and rst_n at random points of the stream, the flow checked to the end after each
void scenario_job_stream_resets(Testbench& tb, const Program& program);
void scenario_job_stream_fwd_resets(Testbench& tb, const Program& program);
// Cycles per job of 128-byte and 1,500-byte jobs through the forwarding program with a 100-cycle memory
void scenario_job_stream_rate(Testbench& tb, const Program& program);

}  // namespace bmt_tb
