// RAM wrapper testbench

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbmt_ram_sp.h"
#include "verilated.h"

#ifndef RAM_DEPTH
#define RAM_DEPTH 512
#endif
#ifndef RAM_WIDTH
#define RAM_WIDTH 32
#endif

namespace {

constexpr int kDepth = RAM_DEPTH;
constexpr int kBytes = RAM_WIDTH / 8;

// Byte j of a port of any width
template <typename T>
uint8_t get_byte(const T& value, int j) {
  if constexpr (sizeof(T) <= 8) {
    return static_cast<uint8_t>(static_cast<uint64_t>(value) >> (8 * j));
  } else {
    return static_cast<uint8_t>(value[j / 4] >> (8 * (j % 4)));
  }
}

template <typename T>
void set_byte(T& value, int j, uint8_t byte) {
  if constexpr (sizeof(T) <= 8) {
    const uint64_t mask = 0xffull << (8 * j);
    value = static_cast<T>((static_cast<uint64_t>(value) & ~mask) | (static_cast<uint64_t>(byte) << (8 * j)));
  } else {
    value[j / 4] = (value[j / 4] & ~(0xffu << (8 * (j % 4)))) | (static_cast<uint32_t>(byte) << (8 * (j % 4)));
  }
}

template <typename T>
void set_bit(T& value, int j, bool bit) {
  if constexpr (sizeof(T) <= 8) {
    const uint64_t mask = 1ull << j;
    value = static_cast<T>(bit ? (static_cast<uint64_t>(value) | mask) : (static_cast<uint64_t>(value) & ~mask));
  } else {
    value[j / 32] = bit ? (value[j / 32] | (1u << (j % 32))) : (value[j / 32] & ~(1u << (j % 32)));
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const std::string name = std::string("ram_sp_") + std::to_string(kDepth) + "x" + std::to_string(RAM_WIDTH) +
                           (argc > 1 ? std::string("_") + argv[1] : std::string());
  std::printf("test %s: random reads, byte-masked writes and idle cycles against a byte array\n", name.c_str());
  auto context = std::make_unique<VerilatedContext>();
  auto top = std::make_unique<Vbmt_ram_sp>(context.get());
  std::mt19937_64 rng(29);
  std::vector<uint8_t> model(static_cast<size_t>(kDepth) * kBytes);
  std::vector<uint8_t> expect(kBytes, 0);
  bool expect_valid = false;
  int errors = 0;
  int reads_checked = 0;

  auto clock = [&]() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
  };

  // Fill every row once so that reads see known data
  for (int row = 0; row < kDepth; row++) {
    top->en = 1;
    top->we = 1;
    top->addr = row;
    for (int j = 0; j < kBytes; j++) {
      const uint8_t byte = static_cast<uint8_t>(rng());
      set_byte(top->wdata, j, byte);
      set_bit(top->be, j, true);
      model[static_cast<size_t>(row) * kBytes + j] = byte;
    }
    clock();
  }

  for (int cycle = 0; cycle < 200000; cycle++) {
    const int kind = static_cast<int>(rng() % 4);
    const int row = static_cast<int>(rng() % kDepth);
    top->en = kind != 0;
    top->we = kind == 2;
    top->addr = row;
    for (int j = 0; j < kBytes; j++) {
      set_byte(top->wdata, j, static_cast<uint8_t>(rng()));
      set_bit(top->be, j, (rng() & 1) != 0);
    }
    // Read data of the last read holds through idle and write cycles
    if (expect_valid) {
      for (int j = 0; j < kBytes; j++) {
        if (get_byte(top->rdata, j) != expect[j]) {
          if (errors++ < 5) {
            std::printf("  cycle %d byte %d: got 0x%02x, expected 0x%02x\n", cycle, j, get_byte(top->rdata, j),
                        expect[j]);
          }
          break;
        }
      }
      reads_checked++;
    }
    if (kind == 1 || kind == 3) {
      for (int j = 0; j < kBytes; j++) {
        expect[j] = model[static_cast<size_t>(row) * kBytes + j];
      }
      expect_valid = true;
    } else if (kind == 2) {
      for (int j = 0; j < kBytes; j++) {
        if ((static_cast<uint64_t>(top->be) >> j) & 1) {
          model[static_cast<size_t>(row) * kBytes + j] = get_byte(top->wdata, j);
        }
      }
    }
    clock();
  }
  top->final();
  std::printf("  %d cycles with read data checked\n", reads_checked);
  if (errors == 0 && reads_checked > 0) {
    std::printf("PASS %s\n", name.c_str());
  } else {
    std::printf("FAIL %s: %d mismatches\n", name.c_str(), errors);
  }
  return errors == 0 && reads_checked > 0 ? 0 : 1;
}
