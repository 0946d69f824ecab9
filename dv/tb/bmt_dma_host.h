// Host memory set-up and checks of DMA tests

#pragma once

#include <vector>

#include "bmt_model.h"

namespace bmt_tb {

class Testbench;
struct Program;

bool uses_dma(const std::vector<bmt::Bundle>& bundles);

// Host memory regions, slave profile and injected errors from the source
void setup_host_memory(Testbench& tb, const Program& program);

// Host memory against the model, the slave's figures and their bounds
void finish_host_memory(Testbench& tb, const Program& program);

// Data memory written by table read lanes whose destinations overlap
void check_shared_lanes(Testbench& tb, const Program& program);

// Core reset and rst_n, each with bursts open, each followed by a host
// access in the first cycle after it
void scenario_dma_resets(Testbench& tb, const Program& program);

}  // namespace bmt_tb
