// Packet port scenarios

#pragma once

#include <string>
#include <vector>

#include "bmt_testbench.h"

namespace bmt_tb {

// Frames of ";! frame LENGTH [meta=VALUE] [error] [badfcs] [gap=CYCLES] [count=N] [fill=random|ramp|zero]"
std::vector<std::pair<bmt::IngressFrame, unsigned>> program_frames(Testbench& tb, const Program& program);

void scenario_packet(Testbench& tb, const Program& program);
void scenario_packet_halts(Testbench& tb, const Program& program);
void scenario_packet_core_reset(Testbench& tb, const Program& program);
void scenario_packet_block_reset(Testbench& tb, const Program& program);
// Queue instructions as the first bundles after a core reset
void scenario_packet_reset_run(Testbench& tb, const Program& program);
// A run to a halt, a core reset with the core halted, then a second run
void scenario_packet_halt_reset(Testbench& tb, const Program& program);
// A release right behind a command that reads the frame it frees, with the
// variant of ";! release_variant" that the test seed picks
void scenario_packet_release(Testbench& tb, const Program& program);

}  // namespace bmt_tb
