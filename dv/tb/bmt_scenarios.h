// Top-level test scenarios

#pragma once

#include <string>

#include "bmt_testbench.h"

namespace bmt_tb {

bool run_scenario(Testbench& tb, const std::string& name, const Program& program);

}  // namespace bmt_tb
