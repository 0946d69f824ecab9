// Top-level testbench entry

#include <cstdlib>
#include <cstring>
#include <iostream>
#include <map>
#include <string>

#include "bmt_scenarios.h"
#include "bmt_testbench.h"

using namespace bmt_tb;

namespace {

void usage() {
  std::cerr << "usage: bmt_tb --test NAME [--scenario NAME] [--program FILE.hex] [--source FILE.s]\n"
               "              [--seed N] [--backpressure 0|1|2] [--max-cycles N] [--watchdog N]\n";
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  bool scenario_given = false;
  for (int index = 1; index < argc; ++index) {
    std::string arg = argv[index];
    auto value = [&]() -> std::string {
      if (index + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return argv[++index];
    };
    if (arg == "--test") {
      options.test = value();
    } else if (arg == "--scenario") {
      options.scenario = value();
      scenario_given = true;
    } else if (arg == "--program") {
      options.program_hex = value();
    } else if (arg == "--source") {
      options.source = value();
    } else if (arg == "--seed") {
      options.seed = std::stoull(value(), nullptr, 0);
    } else if (arg == "--backpressure") {
      options.backpressure = static_cast<unsigned>(std::stoul(value()));
    } else if (arg == "--max-cycles") {
      options.max_cycles = std::stoull(value(), nullptr, 0);
    } else if (arg == "--watchdog") {
      options.watchdog = std::stoull(value(), nullptr, 0);
    } else if (arg.rfind("+", 0) == 0) {
      continue;
    } else {
      usage();
      return 2;
    }
  }

  std::string result;
  std::map<std::string, std::string> figures;
  uint64_t cycles = 0;
  try {
    Program program = load_program_files(options.program_hex, options.source);
    if (program.directives.count("expect_beat_rate")) figures["rate"] = "not measured, the test failed before it";
    if (!scenario_given) {
      auto scenario = program.directive("scenario");
      if (!scenario.empty()) options.scenario = scenario[0];
    }
    auto backpressure = program.directive("backpressure");
    if (!backpressure.empty()) options.backpressure = static_cast<unsigned>(parse_number(backpressure[0]));
    options.watchdog = program.number("watchdog", options.watchdog);
    options.max_cycles = program.number("max_cycles", options.max_cycles);

    std::cout << "test " << options.test << ": scenario " << options.scenario << ", seed " << options.seed
              << ", " << program.bundles.size() << " bundles" << std::endl;
    Testbench tb(options);
    try {
      run_scenario(tb, options.scenario, program);
    } catch (const TestFailure& failure) {
      result = failure.what();
    }
    for (const auto& [name, miss] : tb.figures) figures[name] = miss;
    cycles = tb.cycle();
    if (!tb.first_error.empty()) {
      result = result.empty() ? tb.first_error : tb.first_error + ", then " + result;
    }
    std::cout << "  " << tb.lockstep.commits << " bundles committed, " << tb.lockstep.faults << " faults, "
              << tb.lockstep.writes_checked << " register writes checked, " << cycles << " cycles" << std::endl;
  } catch (const TestFailure& failure) {
    result = failure.what();
  } catch (const std::exception& error) {
    result = std::string("testbench error: ") + error.what();
  }

  // Print a line per figure, then the test's own line last
  bool figure_failed = false;
  for (const auto& [name, miss] : figures) {
    if (miss.empty()) {
      std::cout << "PASS " << options.test << "." << name << std::endl;
    } else {
      std::cout << "FAIL " << options.test << "." << name << ": " << miss << std::endl;
      figure_failed = true;
    }
  }

  // Keep the reason on one line
  for (auto& ch : result) {
    if (ch == '\n') ch = ' ';
  }
  if (result.empty()) {
    std::cout << "PASS " << options.test << std::endl;
    return figure_failed ? 1 : 0;
  }
  std::cout << "FAIL " << options.test << ": " << result << std::endl;
  return 1;
}
