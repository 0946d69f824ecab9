// Queue stress scenarios

#pragma once

#include <string>

#include "bmt_testbench.h"

namespace bmt_tb {

// False when the name is not a queue stress scenario
bool run_queue_scenario(Testbench& tb, const std::string& name, const Program& program);

}  // namespace bmt_tb
