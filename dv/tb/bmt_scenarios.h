// Top-level test scenarios

#pragma once

#include <string>

#include "bmt_testbench.h"

namespace bmt_tb {

bool run_scenario(Testbench& tb, const std::string& name, const Program& program);

// CTRL.CORE_RESET and wait through the reset, returning in its first cycle after
void core_reset_wait(Testbench& tb);

// CTRL.CORE_RESET, wait through the reset, then RUN in the first cycle after it
void core_reset_then_run(Testbench& tb);

}  // namespace bmt_tb
