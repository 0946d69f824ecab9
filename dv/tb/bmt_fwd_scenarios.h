// Forwarding traffic scenarios

#pragma once

#include <string>

#include "bmt_testbench.h"

namespace bmt_tb {

// False when the name is not a forwarding scenario
bool run_fwd_scenario(Testbench& tb, const std::string& name, const Program& program);

}  // namespace bmt_tb
