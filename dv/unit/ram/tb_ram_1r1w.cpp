// One-read one-write RAM wrapper testbench

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbmt_ram_1r1w.h"
#include "verilated.h"

#ifndef RAM_DEPTH
#define RAM_DEPTH 16
#endif
#ifndef RAM_WIDTH
#define RAM_WIDTH 512
#endif

namespace {

constexpr int kDepth = RAM_DEPTH;
constexpr int kWidth = RAM_WIDTH;
constexpr int kWords32 = (kWidth + 31) / 32;
constexpr int kCycles = 200000;
constexpr int kMinEach = 1000;

using Word = std::vector<uint32_t>;

// Move a word between the model and a port of any width
template <typename T>
void put_word(T& port, const Word& word) {
  if constexpr (sizeof(T) <= 8) {
    uint64_t value = word[0];
    if (kWords32 > 1) {
      value |= static_cast<uint64_t>(word[1]) << 32;
    }
    port = static_cast<T>(value);
  } else {
    for (int i = 0; i < kWords32; i++) {
      port[i] = word[i];
    }
  }
}

template <typename T>
Word get_word(const T& port) {
  Word word(kWords32, 0);
  if constexpr (sizeof(T) <= 8) {
    const uint64_t value = static_cast<uint64_t>(port);
    word[0] = static_cast<uint32_t>(value);
    if (kWords32 > 1) {
      word[1] = static_cast<uint32_t>(value >> 32);
    }
  } else {
    for (int i = 0; i < kWords32; i++) {
      word[i] = port[i];
    }
  }
  return word;
}

Word random_word(std::mt19937_64& rng) {
  Word word(kWords32);
  for (auto& part : word) {
    part = static_cast<uint32_t>(rng());
  }
  if (kWidth % 32 != 0) {
    word[kWords32 - 1] &= (1u << (kWidth % 32)) - 1;
  }
  return word;
}

std::string hex(const Word& word) {
  std::string text;
  char part[16];
  for (int i = kWords32 - 1; i >= 0; i--) {
    std::snprintf(part, sizeof(part), "%08x", word[i]);
    text += part;
  }
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  std::string name = std::string("ram_1r1w_") + std::to_string(kDepth) + "x" + std::to_string(kWidth);
  uint64_t seed = 41;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) {
      seed = std::stoull(arg.substr(6));
    } else if (arg[0] != '+') {
      name += "_" + arg;
    }
  }
  std::printf("test %s: random writes, reads and idle cycles against a word array, seed %llu\n", name.c_str(),
              static_cast<unsigned long long>(seed));

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vbmt_ram_1r1w>(context.get());
  std::mt19937_64 rng(seed);
  std::vector<Word> model(kDepth);
  Word expect;
  bool expect_valid = false;
  bool read_before = false;
  int errors = 0;
  long checked = 0;
  long checked_hold = 0;
  long checked_after_read = 0;
  long checked_same_word = 0;
  bool same_word_before = false;

  auto clock = [&]() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
  };

  // Write every word once, so that every read sees known data
  top->rd_en = 0;
  for (int address = 0; address < kDepth; address++) {
    model[address] = random_word(rng);
    top->wr_en = 1;
    top->wr_addr = address;
    put_word(top->wr_data, model[address]);
    clock();
  }
  std::printf("  %d words written\n", kDepth);

  // Random traffic in phases: busy, reads with writes to the same word, and idle runs
  int idle_left = 0;
  for (int cycle = 0; cycle < kCycles; cycle++) {
    // Check the read data left by the last read
    if (expect_valid) {
      const Word got = get_word(top->rd_data);
      if (got != expect) {
        if (errors++ < 5) {
          std::printf("  cycle %d: got %s, expected %s\n", cycle, hex(got).c_str(), hex(expect).c_str());
        }
      }
      checked++;
      if (read_before) {
        checked_after_read++;
      } else {
        checked_hold++;
      }
      if (same_word_before) {
        checked_same_word++;
      }
    }

    // Pick this cycle's write and read
    bool write = false;
    bool read = false;
    int wr_address = static_cast<int>(rng() % kDepth);
    int rd_address = static_cast<int>(rng() % kDepth);
    if (idle_left > 0) {
      idle_left--;
    } else {
      const int draw = static_cast<int>(rng() % 100);
      if (draw < 3) {
        idle_left = 1 + static_cast<int>(rng() % 12);
      } else if (draw < 25) {
        write = true;
        read = true;
        rd_address = wr_address;
      } else {
        write = (rng() % 2) != 0;
        read = (rng() % 2) != 0;
      }
    }
    const Word data = random_word(rng);
    top->wr_en = write;
    top->wr_addr = wr_address;
    put_word(top->wr_data, data);
    top->rd_en = read;
    top->rd_addr = rd_address;

    // A read returns the word before this cycle's write
    if (read) {
      expect = model[rd_address];
      expect_valid = true;
    }
    read_before = read;
    same_word_before = read && write && (rd_address == wr_address);
    if (write) {
      model[wr_address] = data;
    }
    clock();
  }
  top->final();

  std::printf("  %ld cycles checked: %ld right after a read, %ld holding, %ld after a read of the word written\n",
              checked, checked_after_read, checked_hold, checked_same_word);
  std::string reason;
  if (errors > 0) {
    reason = std::to_string(errors) + " mismatches";
  } else if (checked_after_read < kMinEach || checked_hold < kMinEach || checked_same_word < kMinEach) {
    reason = "too few cycles of some kind checked";
  }
  if (reason.empty()) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  std::printf("FAIL %s: %s\n", name.c_str(), reason.c_str());
  return 1;
}
