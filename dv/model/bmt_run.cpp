// Reference model runner

#include <cctype>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "bmt_model.h"

namespace {

const char* const kFaultNames[] = {"NONE", "ILLEGAL", "CONFLICT", "RANGE", "MISALIGNED", "LOOP", "STACK", "COMMAND"};

void usage() {
  std::fprintf(stderr,
               "usage: bmt_run PROGRAM.hex [options]\n"
               "  --dmem FILE          data memory image: hex bytes, '@addr' sets the address\n"
               "  --dmem-bytes N       data memory size (default 262144)\n"
               "  --max-steps N        stop after N bundles (default 1000000)\n"
               "  --pc N               start PC (default 0)\n"
               "  --db-h2c BITS        host-to-core doorbell bits set before the run\n"
               "  --dump ADDR:LEN      print data memory bytes after the run\n"
               "  --quiet              print only the final line\n"
               "exit status: 0 halt, 1 fault, 2 step limit, 3 bad input\n");
}

bool parse_number(const std::string& text, uint64_t* value) {
  char* end = nullptr;
  *value = std::strtoull(text.c_str(), &end, 0);
  return !text.empty() && end && *end == '\0';
}

// Read one bundle per line, 32 hex digits, syllable 3 first
bool load_program(const std::string& path, bmt::Model& model) {
  std::ifstream input(path);
  if (!input) {
    std::fprintf(stderr, "%s: cannot open\n", path.c_str());
    return false;
  }
  std::string line;
  unsigned pc = 0;
  unsigned number = 0;
  while (std::getline(input, line)) {
    ++number;
    while (!line.empty() && std::isspace(static_cast<unsigned char>(line.back()))) line.pop_back();
    if (line.empty()) continue;
    if (line.size() != 32 || line.find_first_not_of("0123456789abcdefABCDEF") != std::string::npos) {
      std::fprintf(stderr, "%s:%u: expected 32 hex digits\n", path.c_str(), number);
      return false;
    }
    if (pc >= bmt::kImemBundles) {
      std::fprintf(stderr, "%s:%u: more than %u bundles\n", path.c_str(), number, bmt::kImemBundles);
      return false;
    }
    bmt::Bundle bundle{};
    for (unsigned slot = 0; slot < 4; ++slot) {
      bundle[slot] = static_cast<uint32_t>(std::strtoul(line.substr(8 * (3 - slot), 8).c_str(), nullptr, 16));
    }
    model.write_imem(static_cast<uint16_t>(pc++), bundle);
  }
  return true;
}

bool load_dmem(const std::string& path, bmt::Model& model, uint32_t dmem_bytes) {
  std::ifstream input(path);
  if (!input) {
    std::fprintf(stderr, "%s: cannot open\n", path.c_str());
    return false;
  }
  std::string token;
  uint64_t addr = 0;
  while (input >> token) {
    if (token.rfind("//", 0) == 0) {
      std::getline(input, token);
      continue;
    }
    uint64_t value = 0;
    const bool is_addr = token[0] == '@';
    if (!parse_number("0x" + token.substr(is_addr ? 1 : 0), &value) || (!is_addr && value > 0xFF)) {
      std::fprintf(stderr, "%s: cannot read '%s'\n", path.c_str(), token.c_str());
      return false;
    }
    if (is_addr) {
      addr = value;
      continue;
    }
    if (addr >= dmem_bytes) {
      std::fprintf(stderr, "%s: byte at 0x%llx is outside data memory\n", path.c_str(),
                   static_cast<unsigned long long>(addr));
      return false;
    }
    const uint8_t byte = static_cast<uint8_t>(value);
    model.write_dmem(static_cast<uint32_t>(addr++), &byte, 1);
  }
  return true;
}

std::string describe(const bmt::RegWrite& write) {
  char text[160];
  switch (write.kind) {
    case bmt::RegWrite::Kind::kScalar:
      std::snprintf(text, sizeof text, " r%u=%08x", write.idx, write.scalar);
      return text;
    case bmt::RegWrite::Kind::kMask:
      std::snprintf(text, sizeof text, " m%u=%016llx", write.idx, static_cast<unsigned long long>(write.mask));
      return text;
    case bmt::RegWrite::Kind::kVector: {
      std::string out = " v" + std::to_string(write.idx) + "=";
      for (unsigned byte = bmt::kVecBytes; byte-- > 0;) {
        std::snprintf(text, sizeof text, "%02x", write.vec[byte]);
        out += text;
      }
      return out;
    }
  }
  return "";
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    usage();
    return 3;
  }
  std::string program = argv[1];
  std::string dmem_path;
  std::vector<std::pair<uint64_t, uint64_t>> dumps;
  uint64_t max_steps = 1000000;
  uint64_t start_pc = 0;
  uint64_t doorbell = 0;
  bmt::Config config;
  bool quiet = false;

  // Parse the options
  for (int index = 2; index < argc; ++index) {
    const std::string option = argv[index];
    const bool has_value = index + 1 < argc;
    uint64_t value = 0;
    if (option == "--quiet") {
      quiet = true;
    } else if (option == "--dmem" && has_value) {
      dmem_path = argv[++index];
    } else if (option == "--dump" && has_value) {
      const std::string range = argv[++index];
      const auto colon = range.find(':');
      uint64_t addr = 0;
      uint64_t len = 0;
      if (colon == std::string::npos || !parse_number(range.substr(0, colon), &addr) ||
          !parse_number(range.substr(colon + 1), &len)) {
        std::fprintf(stderr, "--dump takes ADDR:LEN\n");
        return 3;
      }
      dumps.emplace_back(addr, len);
    } else if (has_value && parse_number(argv[index + 1], &value) &&
               (option == "--dmem-bytes" || option == "--max-steps" || option == "--pc" || option == "--db-h2c")) {
      ++index;
      if (option == "--dmem-bytes") config.dmem_bytes = static_cast<uint32_t>(value);
      if (option == "--max-steps") max_steps = value;
      if (option == "--pc") start_pc = value;
      if (option == "--db-h2c") doorbell = value;
    } else {
      usage();
      return 3;
    }
  }

  bmt::Model model(config);
  model.reset();
  if (!load_program(program, model)) return 3;
  if (!dmem_path.empty() && !load_dmem(dmem_path, model, config.dmem_bytes)) return 3;
  model.set_pc(static_cast<uint16_t>(start_pc));
  model.host_set_db_h2c(static_cast<uint32_t>(doorbell));

  // Run to a halt, a fault or the step limit
  int status = 2;
  uint64_t step = 0;
  for (; step < max_steps; ++step) {
    const uint16_t exec_before = model.exec();
    const unsigned depth_before = model.div_depth();
    const bmt::StepResult result = model.step();
    if (result.fault != bmt::Fault::kNone) {
      std::printf("%llu pc %03x fault %s slot %u\n", static_cast<unsigned long long>(step), result.pc,
                  kFaultNames[static_cast<unsigned>(result.fault)], result.fault_slot);
      status = 1;
      break;
    }
    if (!quiet) {
      std::string line;
      for (const auto& write : result.writes) line += describe(write);
      char doorbells[64] = "";
      if (result.db_set || result.db_clr) std::snprintf(doorbells, sizeof doorbells, " dbset=%08x dbclr=%08x",
                                                        result.db_set, result.db_clr);
      char lanes[64] = "";
      if (model.exec() != exec_before || model.div_depth() != depth_before) {
        std::snprintf(lanes, sizeof lanes, " exec=%04x depth=%u", model.exec(), model.div_depth());
      }
      std::printf("%llu pc %03x next %03x%s%s%s\n", static_cast<unsigned long long>(step), result.pc, result.next_pc,
                  line.c_str(), doorbells, lanes);
    }
    if (result.halt) {
      std::printf("halted after %llu bundles, pc %03x\n", static_cast<unsigned long long>(step + 1), result.next_pc);
      status = 0;
      ++step;
      break;
    }
  }
  if (status == 2) std::printf("%llu step limit reached at pc %03x\n", static_cast<unsigned long long>(step), model.pc());

  // Print the requested memory
  for (const auto& [addr, len] : dumps) {
    for (uint64_t offset = 0; offset < len; ++offset) {
      if (addr + offset >= config.dmem_bytes) break;
      uint8_t byte = 0;
      model.read_dmem(static_cast<uint32_t>(addr + offset), &byte, 1);
      if (offset % 16 == 0) std::printf("%s%08llx:", offset ? "\n" : "", static_cast<unsigned long long>(addr + offset));
      std::printf(" %02x", byte);
    }
    std::printf("\n");
  }
  return status;
}
