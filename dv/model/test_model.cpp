// Reference model self-tests

#include <zlib.h>

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "bmt_model.h"
#include "bmt_model_internal.h"
#include "bmt_model_pktq.h"

using bmt::Bundle;
using bmt::Fault;
using bmt::Model;
using bmt::RegWrite;
using bmt::StepResult;
using bmt::Vec;

namespace {

// Test registry and checks
struct TestCase {
  const char* name;
  void (*body)();
};

std::vector<TestCase>& registry() {
  static std::vector<TestCase> tests;
  return tests;
}

struct Registrar {
  Registrar(const char* name, void (*body)()) { registry().push_back({name, body}); }
};

#define TEST(name)                                  \
  void test_##name();                               \
  const Registrar register_##name(#name, test_##name); \
  void test_##name()

std::string g_failure;
unsigned g_checks = 0;

void record(bool ok, const std::string& what, int line) {
  ++g_checks;
  if (!ok && g_failure.empty()) g_failure = what + " (line " + std::to_string(line) + ")";
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

#define EXPECT(cond) record((cond), #cond, __LINE__)
#define EXPECT_EQ(got, want)                                                                      \
  do {                                                                                            \
    const uint64_t got_value = static_cast<uint64_t>(got);                                        \
    const uint64_t want_value = static_cast<uint64_t>(want);                                      \
    record(got_value == want_value, std::string(#got) + " = " + hex(got_value) + ", expected " +  \
                                        hex(want_value), __LINE__);                               \
  } while (0)

// Syllable encoders, written from the field tables
uint32_t alu(unsigned fn, unsigned rd, unsigned ra, unsigned rb) {
  return (0x01u << 26) | (rd << 21) | (ra << 16) | (rb << 11) | fn;
}
uint32_t imm(unsigned op, unsigned rd, unsigned ra, int32_t value) {
  return (op << 26) | (rd << 21) | (ra << 16) | (static_cast<uint32_t>(value) & 0xFFFFu);
}
uint32_t addi(unsigned rd, unsigned ra, int32_t value) { return imm(0x02, rd, ra, value); }
uint32_t branch(unsigned op, unsigned rs, unsigned rt, int offset, unsigned hint = 0) {
  return (op << 26) | (rs << 21) | (rt << 16) | (hint << 15) | (static_cast<uint32_t>(offset) & 0x7FFFu);
}
uint32_t mask_branch(unsigned op, unsigned mk, int offset) {
  return (op << 26) | (mk << 21) | (static_cast<uint32_t>(offset) & 0x7FFFu);
}
uint32_t jmp(int offset) { return (0x18u << 26) | (static_cast<uint32_t>(offset) & 0x7FFFu); }
uint32_t jal(unsigned rd, int offset) { return (0x19u << 26) | (rd << 21) | (static_cast<uint32_t>(offset) & 0x7FFFu); }
uint32_t jr(unsigned ra) { return (0x1Au << 26) | (ra << 16); }
uint32_t loop(unsigned ra, unsigned end) { return (0x1Cu << 26) | (ra << 16) | end; }
uint32_t loopi(unsigned count, unsigned end) { return (0x1Du << 26) | (count << 12) | end; }
constexpr uint32_t kLbrk = 0x1Eu << 26;
constexpr uint32_t kHalt = 0x20u << 26;
uint32_t dbrd(unsigned rd) { return (0x21u << 26) | (rd << 21); }
uint32_t dbclr(unsigned ra) { return (0x22u << 26) | (ra << 16); }
uint32_t dbset(unsigned ra) { return (0x23u << 26) | (ra << 16); }
uint32_t exset(unsigned mk) { return (0x24u << 26) | (mk << 21); }
uint32_t exget(unsigned rd) { return (0x25u << 26) | (rd << 21); }
uint32_t exsetr(unsigned ra) { return (0x26u << 26) | (ra << 16); }

uint32_t mem(unsigned op, unsigned rd, unsigned ra, int offset) {
  return (op << 26) | (rd << 21) | (ra << 16) | (static_cast<uint32_t>(offset) & 0xFFFFu);
}
uint32_t vmem(unsigned op, unsigned vd, unsigned ra, int offset, unsigned mk) {
  return (op << 26) | (vd << 21) | (ra << 16) | (mk << 13) | (static_cast<uint32_t>(offset) & 0x1FFFu);
}
uint32_t lanes(unsigned op, unsigned vd, unsigned ra, unsigned vb, unsigned mk) {
  return (op << 26) | (vd << 21) | (ra << 16) | (vb << 11) | (mk << 8);
}
constexpr unsigned kLb = 1, kLbu = 2, kLh = 3, kLhu = 4, kLw = 5, kSb = 6, kSh = 7, kSw = 8;
constexpr unsigned kVld = 9, kVst = 10, kVldg = 11, kVsts = 12, kVxtr = 13, kVins = 14;
uint32_t bitfield(unsigned op, unsigned vd, unsigned vb, unsigned pos, unsigned width, unsigned mk) {
  return (op << 26) | (vd << 21) | (vb << 16) | (mk << 13) | ((width & 63u) << 7) | (pos & 127u);
}

uint32_t vec(unsigned op, unsigned vd, unsigned va, unsigned vb, unsigned mk, unsigned size, unsigned fn) {
  return (op << 26) | (vd << 21) | (va << 16) | (vb << 11) | (mk << 8) | (size << 6) | fn;
}
uint32_t mask_op(unsigned md, unsigned ma, unsigned mb, unsigned fn) {
  return (0x0Cu << 26) | (md << 21) | (ma << 16) | (mb << 11) | fn;
}

uint32_t command(unsigned rd, unsigned ra, unsigned rb, unsigned rc, unsigned ctx, unsigned mode, unsigned zero) {
  return (0x01u << 26) | (rd << 21) | (ra << 16) | (rb << 11) | (rc << 6) | (ctx << 4) | (mode << 2) | (zero << 1);
}
uint32_t cctx(unsigned ctx, unsigned field, unsigned ra, unsigned rb) {
  return (0x02u << 26) | (field << 21) | (ra << 16) | (rb << 11) | (ctx << 4);
}
uint32_t vcupd(unsigned vd, unsigned va, unsigned mk) { return (0x03u << 26) | (vd << 21) | (va << 16) | (mk << 8); }
uint32_t vguard(unsigned vd, unsigned ra, unsigned rb, unsigned rc, unsigned ctx, unsigned count) {
  return (0x04u << 26) | (vd << 21) | (ra << 16) | (rb << 11) | (rc << 6) | (ctx << 4) | (count & 15u);
}

Bundle B(uint32_t s0, uint32_t s1 = 0, uint32_t s2 = 0, uint32_t s3 = 0) { return Bundle{s0, s1, s2, s3}; }

// Model with a program loaded at a PC
struct Core {
  Model model;
  explicit Core(uint32_t dmem_bytes = 262144) : model(bmt::Config{dmem_bytes, false}) { model.reset(); }

  void load(const std::vector<Bundle>& program, uint16_t base = 0) {
    for (size_t index = 0; index < program.size(); ++index) model.write_imem(uint16_t(base + index), program[index]);
    model.set_pc(base);
  }

  StepResult one(const Bundle& bundle, uint16_t pc = 0) {
    model.write_imem(pc, bundle);
    model.set_pc(pc);
    return model.step();
  }

  std::vector<StepResult> run(unsigned limit = 10000) {
    std::vector<StepResult> results;
    for (unsigned count = 0; count < limit; ++count) {
      results.push_back(model.step());
      if (results.back().halt || results.back().fault != Fault::kNone) break;
    }
    return results;
  }

  void poke(uint32_t addr, const std::vector<uint8_t>& bytes) { model.write_dmem(addr, bytes.data(), bytes.size()); }
  uint8_t peek(uint32_t addr) const {
    uint8_t byte = 0;
    model.read_dmem(addr, &byte, 1);
    return byte;
  }
  uint32_t peek32(uint32_t addr) const {
    return peek(addr) | (peek(addr + 1) << 8) | (peek(addr + 2) << 16) | (uint32_t(peek(addr + 3)) << 24);
  }
};

Vec bytes_of(const std::function<uint8_t(unsigned)>& byte) {
  Vec value{};
  for (unsigned index = 0; index < bmt::kVecBytes; ++index) value[index] = byte(index);
  return value;
}

uint32_t lane_of(const Vec& value, unsigned lane) {
  return value[4 * lane] | (value[4 * lane + 1] << 8) | (value[4 * lane + 2] << 16) |
         (uint32_t(value[4 * lane + 3]) << 24);
}

void set_lane(Vec& value, unsigned lane, uint32_t word) {
  for (unsigned byte = 0; byte < 4; ++byte) value[4 * lane + byte] = uint8_t(word >> (8 * byte));
}

uint32_t element(const Vec& value, unsigned index, unsigned size) {
  uint32_t result = 0;
  for (unsigned byte = 0; byte < size; ++byte) result |= uint32_t(value[index * size + byte]) << (8 * byte);
  return result;
}

void set_element(Vec& value, unsigned index, unsigned size, uint32_t word) {
  for (unsigned byte = 0; byte < size; ++byte) value[index * size + byte] = uint8_t(word >> (8 * byte));
}

void expect_fault(const StepResult& result, Fault fault, unsigned slot, int line) {
  record(result.fault == fault && result.fault_slot == slot && result.writes.empty() && result.next_pc == result.pc,
         "fault " + std::to_string(int(result.fault)) + " slot " + std::to_string(result.fault_slot) + ", expected " +
             std::to_string(int(fault)) + " slot " + std::to_string(slot),
         line);
}
#define EXPECT_FAULT(result, fault, slot) expect_fault((result), (fault), (slot), __LINE__)

const uint8_t kCheckString[] = "123456789";

// CRC and checksum arithmetic
TEST(crc_bitwise_vs_zlib) {
  std::mt19937 rng(1);
  std::vector<uint8_t> data(2048);
  for (auto& byte : data) byte = uint8_t(rng());
  for (size_t len = 0; len <= data.size(); len += (len < 130 ? 1 : 37)) {
    const uint64_t model = bmt::crc_bitwise(32, 0x04C11DB7, true, 0xFFFFFFFF, 0xFFFFFFFF, data.data(), len);
    const uint64_t reference = crc32(0, data.data(), static_cast<uInt>(len));
    EXPECT_EQ(model, reference);
  }
}

TEST(crc_bitwise_check_values) {
  auto check = [](unsigned width, uint64_t poly, bool reflect, uint64_t init, uint64_t xorout) {
    return bmt::crc_bitwise(width, poly, reflect, init, xorout, kCheckString, 9);
  };
  EXPECT_EQ(check(32, 0x04C11DB7, true, 0xFFFFFFFF, 0xFFFFFFFF), 0xCBF43926);
  EXPECT_EQ(check(32, 0x1EDC6F41, true, 0xFFFFFFFF, 0xFFFFFFFF), 0xE3069283);
  EXPECT_EQ(check(32, 0x04C11DB7, false, 0xFFFFFFFF, 0xFFFFFFFF), 0xFC891918);
  EXPECT_EQ(check(64, 0xAD93D23594C93659, true, ~0ull, ~0ull), 0xAE8B14860A799888);
  EXPECT_EQ(check(64, 0x42F0E1EBA9EA3693, false, 0, 0), 0x6C40DF5F0B497347);
  EXPECT_EQ(check(16, 0x1021, false, 0xFFFF, 0), 0x29B1);
  EXPECT_EQ(check(7, 0x09, false, 0, 0), 0x75);
  EXPECT_EQ(check(5, 0x05, true, 0x1F, 0x1F), 0x19);
}

TEST(inet_checksum_rfc1071) {
  // Section 3 example: the sum is 0xDDF2
  const uint8_t example[] = {0x00, 0x01, 0xF2, 0x03, 0xF4, 0xF5, 0xF6, 0xF7};
  EXPECT_EQ(bmt::inet_checksum(example, 8, 0, false), 0x220D);
  EXPECT_EQ(bmt::inet_checksum(example, 8, 0x00010002, false), 0x220A);
  EXPECT_EQ(bmt::inet_checksum(example, 7, 0, false), 0x2304);
  const uint8_t ipv4[] = {0x45, 0x00, 0x00, 0x73, 0x00, 0x00, 0x40, 0x00, 0x40, 0x11,
                          0x00, 0x00, 0xC0, 0xA8, 0x00, 0x01, 0xC0, 0xA8, 0x00, 0xC7};
  EXPECT_EQ(bmt::inet_checksum(ipv4, sizeof ipv4, 0, false), 0xB861);
  const uint8_t ones[] = {0xFF, 0xFF};
  EXPECT_EQ(bmt::inet_checksum(ones, 2, 0, false), 0x0000);
  EXPECT_EQ(bmt::inet_checksum(ones, 2, 0, true), 0xFFFF);
  EXPECT_EQ(bmt::inet_checksum(ones, 0, 0, false), 0xFFFF);
}

// Reset and register basics
TEST(reset_state) {
  Core core;
  core.model.set_sreg(3, 7);
  core.model.set_exec(0x1234);
  core.model.host_set_db_h2c(0x9);
  core.one(B(dbset(3)));
  core.model.reset();
  EXPECT_EQ(core.model.db_h2c(), 0x9);
  EXPECT_EQ(core.model.db_c2h(), 7);
  EXPECT_EQ(core.model.pc(), 0);
  EXPECT_EQ(core.model.sreg(3), 0);
  EXPECT_EQ(core.model.exec(), 0xFFFF);
  EXPECT_EQ(core.model.mreg(0), ~0ull);
  EXPECT_EQ(core.model.mreg(1), 0);
  EXPECT_EQ(core.model.loop_depth(), 0);
  EXPECT_EQ(core.model.crc_ctx(3, 15), 0);
}

TEST(scalar_alu) {
  Core core;
  core.model.set_sreg(1, 0xFFFFFFF0);
  core.model.set_sreg(2, 0x23);
  const uint32_t expected[14] = {0x13,       0xFFFFFFCD, 0x20,       0xFFFFFFF3, 0xFFFFFFD3, 0xFFFFFF80, 0x1FFFFFFE,
                                 0xFFFFFFFE, 1,          0,          0xFFFFFFF0, 0x23,       0x23,       0xFFFFFFF0};
  for (unsigned fn = 0; fn < 14; ++fn) {
    const StepResult result = core.one(B(alu(fn, 10 + fn, 1, 2)));
    EXPECT_EQ(result.writes.size(), 1);
    EXPECT_EQ(core.model.sreg(10 + fn), expected[fn]);
  }
}

TEST(scalar_immediates) {
  Core core;
  core.model.set_sreg(1, 0x12345678);
  core.model.set_sreg(8, 0x80000000);
  const std::vector<std::pair<uint32_t, uint32_t>> cases = {
      {addi(2, 1, -1), 0x12345677},        {imm(0x03, 2, 1, 0xF0F0), 0x5070},
      {imm(0x04, 2, 1, 0x8000), 0x1234D678}, {imm(0x05, 2, 1, 0xFFFF), 0x1234A987},
      {imm(0x06, 2, 1, 4), 0x23456780},    {imm(0x07, 2, 1, 28), 1},
      {imm(0x08, 2, 8, 31), 0xFFFFFFFF},   {imm(0x09, 2, 8, -1), 1},
      {imm(0x09, 2, 1, 0), 0},             {imm(0x0A, 2, 1, -1), 1},
      {imm(0x0A, 2, 8, 5), 0},             {imm(0x0B, 2, 0, 0xBEEF), 0xBEEF0000},
  };
  for (const auto& [syllable, value] : cases) {
    core.one(B(syllable));
    EXPECT_EQ(core.model.sreg(2), value);
  }
}

TEST(r0_and_m0_writes_discarded) {
  Core core;
  StepResult result = core.one(B(addi(0, 0, 5)));
  EXPECT_EQ(core.model.sreg(0), 0);
  EXPECT(result.writes.empty());
  result = core.one(B(0, 0, vec(0x03, 0, 1, 2, 0, 0, 0)));
  EXPECT(result.writes.empty());
  EXPECT_EQ(core.model.mreg(0), ~0ull);
  result = core.one(B(0, 0, vec(0x0E, 0, 0, 0, 0, 0, 0)));
  EXPECT(result.writes.empty());
}

TEST(read_before_write) {
  Core core;
  core.model.set_sreg(1, 0x11);
  core.model.set_sreg(2, 0x22);
  core.model.set_sreg(3, 0x100);
  core.poke(0x104, {0x44, 0, 0, 0});
  // Slot 0 writes r1 while slot 1 stores it, and slot 1 loads r2 while slot 0 reads it
  core.one(B(addi(1, 2, 1), mem(kSw, 1, 3, 0)));
  EXPECT_EQ(core.peek32(0x100), 0x11);
  EXPECT_EQ(core.model.sreg(1), 0x23);
  core.one(B(alu(0, 4, 2, 2), mem(kLw, 2, 3, 4)));
  EXPECT_EQ(core.model.sreg(4), 0x44);
  EXPECT_EQ(core.model.sreg(2), 0x44);
}

// Branches, jumps and loops
TEST(branches) {
  Core core;
  core.model.set_sreg(1, 5);
  core.model.set_sreg(2, 0xFFFFFFFD);
  struct Case {
    uint32_t syllable;
    bool taken;
  };
  const std::vector<Case> cases = {
      {branch(0x10, 1, 1, 7), true},  {branch(0x10, 1, 2, 7), false}, {branch(0x11, 1, 2, 7), true},
      {branch(0x11, 2, 2, 7), false}, {branch(0x12, 2, 1, 7), true},  {branch(0x12, 1, 2, 7), false},
      {branch(0x13, 1, 2, 7), true},  {branch(0x13, 2, 1, 7), false}, {branch(0x14, 1, 2, 7), true},
      {branch(0x14, 2, 1, 7), false}, {branch(0x15, 2, 1, 7), true},  {branch(0x15, 1, 2, 7), false},
      {branch(0x13, 1, 1, 7, 1), true}, {branch(0x10, 1, 2, 7, 1), false},
  };
  for (const Case& item : cases) {
    const StepResult result = core.one(B(item.syllable), 100);
    EXPECT_EQ(result.next_pc, item.taken ? 107 : 101);
    EXPECT(result.writes.empty());
  }
  EXPECT_EQ(core.one(B(branch(0x10, 0, 0, -100)), 100).next_pc, 0);
  EXPECT_EQ(core.one(B(branch(0x10, 0, 0, -101)), 100).next_pc, 4095);
  EXPECT_EQ(core.one(B(branch(0x10, 0, 0, 0x3FFF)), 100).next_pc, (100 + 0x3FFF) & 0xFFF);
}

TEST(lane_branches) {
  Core core;
  core.model.set_mreg(1, 1ull << 8);
  EXPECT_EQ(core.one(B(mask_branch(0x16, 1, 5)), 10).next_pc, 15);
  core.model.set_exec(0xFFFB);
  EXPECT_EQ(core.one(B(mask_branch(0x16, 1, 5)), 10).next_pc, 11);
  core.model.set_exec(0xFFFF);
  core.model.set_mreg(2, 0x1111111111111111ull);
  EXPECT_EQ(core.one(B(mask_branch(0x17, 2, 5)), 10).next_pc, 15);
  core.model.set_mreg(2, 0x1111111111111111ull & ~(1ull << 20));
  EXPECT_EQ(core.one(B(mask_branch(0x17, 2, 5)), 10).next_pc, 11);
  core.model.set_exec(0xFFDF);
  EXPECT_EQ(core.one(B(mask_branch(0x17, 2, 5)), 10).next_pc, 15);
  core.model.set_exec(0);
  EXPECT_EQ(core.one(B(mask_branch(0x17, 3, 5)), 10).next_pc, 15);
  EXPECT_EQ(core.one(B(mask_branch(0x16, 0, 5)), 10).next_pc, 11);
}

TEST(jumps) {
  Core core;
  EXPECT_EQ(core.one(B(jmp(7)), 20).next_pc, 27);
  StepResult result = core.one(B(jal(31, -2)), 10);
  EXPECT_EQ(result.next_pc, 8);
  EXPECT_EQ(core.model.sreg(31), 11);
  EXPECT_EQ(result.writes.size(), 1);
  result = core.one(B(jal(5, 0)), 4095);
  EXPECT_EQ(core.model.sreg(5), 0);
  core.model.set_sreg(5, 0x12345);
  EXPECT_EQ(core.one(B(jr(5)), 3).next_pc, 0x345);
}

TEST(loop_immediate) {
  Core core;
  core.load({B(loopi(3, 2)), B(addi(1, 1, 1)), B(addi(2, 2, 2)), B(kHalt)});
  std::vector<uint16_t> pcs;
  StepResult first = core.model.step();
  pcs.push_back(first.pc);
  EXPECT_EQ(core.model.loop_depth(), 1);
  EXPECT_EQ(core.model.loop(0).start, 1);
  EXPECT_EQ(core.model.loop(0).end, 2);
  EXPECT_EQ(core.model.loop(0).count, 3);
  for (const StepResult& result : core.run()) pcs.push_back(result.pc);
  EXPECT(pcs == std::vector<uint16_t>({0, 1, 2, 1, 2, 1, 2, 3}));
  EXPECT_EQ(core.model.sreg(1), 3);
  EXPECT_EQ(core.model.sreg(2), 6);
  EXPECT_EQ(core.model.loop_depth(), 0);
}

TEST(loop_register_count) {
  Core core;
  core.model.set_sreg(5, 0);
  StepResult result = core.one(B(loop(5, 2)), 40);
  EXPECT_EQ(result.next_pc, 43);
  EXPECT_EQ(core.model.loop_depth(), 0);
  core.model.set_sreg(5, 0xFFFFFFFF);
  result = core.one(B(loop(5, 2)), 40);
  EXPECT_EQ(result.next_pc, 41);
  EXPECT_EQ(core.model.loop(0).count, 0xFFFFFFFF);
  core.model.reset();
  core.model.set_sreg(5, 1);
  core.load({B(loop(5, 1)), B(addi(1, 1, 1)), B(kHalt)});
  core.run();
  EXPECT_EQ(core.model.sreg(1), 1);
  EXPECT_EQ(core.model.pc(), 3);
}

TEST(loop_nested) {
  Core core;
  core.load({B(loopi(2, 4)), B(loopi(3, 2)), B(addi(1, 1, 1)), B(0), B(addi(2, 2, 1)), B(kHalt)});
  const auto results = core.run();
  EXPECT(results.back().halt);
  EXPECT_EQ(core.model.sreg(1), 6);
  EXPECT_EQ(core.model.sreg(2), 2);
  EXPECT_EQ(core.model.loop_depth(), 0);
  EXPECT_EQ(results.size(), 1 + 2 * (1 + 3 * 2 + 1) + 1);
}

TEST(loop_faults) {
  Core core;
  // A third set-up
  core.load({B(loopi(2, 10)), B(loopi(2, 5)), B(loopi(2, 2))});
  core.model.step();
  core.model.step();
  StepResult result = core.model.step();
  EXPECT_FAULT(result, Fault::kLoop, 0);
  EXPECT_EQ(core.model.loop_depth(), 2);
  EXPECT_EQ(core.model.pc(), 2);
  core.model.set_sreg(4, 0);
  core.load({B(loop(4, 1))}, 2);
  EXPECT_FAULT(core.model.step(), Fault::kLoop, 0);

  // Inner end not before the outer end
  core.model.reset();
  core.load({B(loopi(2, 3)), B(loopi(2, 2))});
  core.model.step();
  EXPECT_FAULT(core.model.step(), Fault::kLoop, 0);
  core.model.reset();
  core.load({B(loopi(2, 3)), B(loopi(2, 1))});
  core.model.step();
  EXPECT_EQ(core.model.step().fault, Fault::kNone);

  // End offset zero
  core.model.reset();
  EXPECT_FAULT(core.one(B(loopi(2, 0))), Fault::kIllegal, 0);
  EXPECT_FAULT(core.one(B(loop(1, 0))), Fault::kIllegal, 0);
}

TEST(loop_end_rules) {
  Core core;
  const std::vector<uint32_t> transfers = {branch(0x10, 0, 0, 1), branch(0x11, 0, 0, 1), mask_branch(0x16, 1, 1),
                                           jmp(1), jal(3, 1), jr(0), loopi(1, 1), loop(0, 1)};
  for (uint32_t syllable : transfers) {
    core.model.reset();
    core.load({B(loopi(2, 1)), B(syllable)});
    core.model.step();
    EXPECT_FAULT(core.model.step(), Fault::kIllegal, 0);
    EXPECT_EQ(core.model.loop(0).count, 2);
  }

  // A branch elsewhere leaves the body with the loop active
  core.model.reset();
  core.load({B(loopi(5, 3)), B(jmp(9)), B(0), B(0)});
  core.model.step();
  EXPECT_EQ(core.model.step().next_pc, 10);
  EXPECT_EQ(core.model.loop_depth(), 1);

  // lbrk pops the innermost loop, also at its end
  core.load({B(kLbrk)}, 10);
  EXPECT_EQ(core.model.step().next_pc, 11);
  EXPECT_EQ(core.model.loop_depth(), 0);
  EXPECT_EQ(core.one(B(kLbrk), 20).next_pc, 21);
  core.model.reset();
  core.load({B(loopi(5, 1)), B(kLbrk), B(kHalt)});
  core.run();
  EXPECT_EQ(core.model.pc(), 3);
  EXPECT_EQ(core.model.loop_depth(), 0);

  // halt at a loop end follows the loop
  core.model.reset();
  core.load({B(loopi(2, 1)), B(kHalt)});
  core.model.step();
  const StepResult result = core.model.step();
  EXPECT(result.halt);
  EXPECT_EQ(result.next_pc, 1);
}

// Control, doorbells and EXEC
TEST(halt) {
  Core core;
  const StepResult result = core.one(B(kHalt), 7);
  EXPECT(result.halt);
  EXPECT_EQ(result.next_pc, 8);
  EXPECT_EQ(core.model.pc(), 8);
}

TEST(doorbells) {
  Core core;
  core.model.host_set_db_h2c(0xF0);
  core.one(B(dbrd(1)));
  EXPECT_EQ(core.model.sreg(1), 0xF0);
  core.model.set_sreg(2, 0x30);
  StepResult result = core.one(B(dbclr(2)));
  EXPECT_EQ(result.db_clr, 0x30);
  EXPECT_EQ(core.model.db_h2c(), 0xC0);
  core.model.set_sreg(3, 5);
  result = core.one(B(dbset(3)));
  EXPECT_EQ(result.db_set, 5);
  EXPECT_EQ(core.model.db_c2h(), 5);
  core.model.host_clear_db_c2h(1);
  EXPECT_EQ(core.model.db_c2h(), 4);
}

TEST(exec_mask) {
  Core core;
  core.model.set_sreg(1, 0xABCD00FF);
  core.one(B(exsetr(1)));
  EXPECT_EQ(core.model.exec(), 0x00FF);
  core.one(B(exget(2)));
  EXPECT_EQ(core.model.sreg(2), 0xFF);
  core.model.set_mreg(1, 0x0101010101010101ull);
  core.one(B(exset(1)));
  EXPECT_EQ(core.model.exec(), 0x5555);
  core.one(B(exset(0)));
  EXPECT_EQ(core.model.exec(), 0xFFFF);

  // The bundle after the EXEC write is the first to use it
  core.model.set_sreg(3, 0x77);
  core.model.set_vreg(4, Vec{});
  core.load({B(exsetr(0), 0, vec(0x05, 4, 3, 0, 0, 0, 0)), B(0, 0, vec(0x05, 5, 3, 0, 0, 0, 0))});
  core.model.step();
  EXPECT_EQ(core.model.vreg(4)[63], 0x77);
  const StepResult result = core.model.step();
  EXPECT_EQ(result.writes.size(), 1);
  EXPECT(core.model.vreg(5) == Vec{});
}

// Divergence stack
uint32_t divergent(unsigned op, unsigned mk, int target, int join, unsigned hint = 0) {
  return (op << 26) | (hint << 24) | (mk << 21) | ((static_cast<uint32_t>(join) & 0x3FFu) << 11) |
         (static_cast<uint32_t>(target) & 0x7FFu);
}
uint32_t dbany(unsigned mk, int target, int join) { return divergent(0x28, mk, target, join); }
uint32_t dball(unsigned mk, int target, int join) { return divergent(0x29, mk, target, join); }
constexpr uint32_t kDpop = 0x2Au << 26;

// Mask register whose lane nibbles are given, lane 0 first
uint64_t nibbles(const std::vector<unsigned>& lanes) {
  uint64_t mask = 0;
  for (unsigned lane = 0; lane < lanes.size(); ++lane) mask |= uint64_t(lanes[lane] & 0xF) << (4 * lane);
  return mask;
}

bool same_entry(const bmt::DivEntry& entry, uint16_t join, uint16_t restore, bool has_path, uint16_t path_pc = 0,
                uint16_t path_exec = 0) {
  return entry == bmt::DivEntry{join, restore, has_path, path_pc, path_exec};
}

TEST(divergent_lane_tests) {
  Core core;
  core.model.set_mreg(1, nibbles({0xF, 0x1, 0x8, 0x0, 0x7, 0xF}));
  core.model.set_exec(0x003F);

  // dbany takes lanes with any nibble bit, dball those with all four
  StepResult result = core.one(B(dbany(1, 10, 20)), 100);
  EXPECT_EQ(result.next_pc, 110);
  EXPECT_EQ(core.model.exec(), 0x0037);
  EXPECT_EQ(core.model.div_depth(), 1);
  EXPECT(same_entry(core.model.div_entry(0), 120, 0x003F, true, 101, 0x0008));
  core.model.reset();
  core.model.set_mreg(1, nibbles({0xF, 0x1, 0x8, 0x0, 0x7, 0xF}));
  core.model.set_exec(0x003F);
  result = core.one(B(dball(1, -10, 20)), 100);
  EXPECT_EQ(result.next_pc, 90);
  EXPECT_EQ(core.model.exec(), 0x0021);
  EXPECT(same_entry(core.model.div_entry(0), 120, 0x003F, true, 101, 0x001E));
  EXPECT(result.writes.empty());
}

TEST(divergent_one_sided) {
  Core core;
  core.model.set_mreg(1, nibbles({0xF, 0xF, 0, 0}));

  // No active lane: execution continues at the join
  core.model.set_exec(0);
  EXPECT_EQ(core.one(B(dbany(1, 5, 9)), 40).next_pc, 49);
  EXPECT_EQ(core.model.div_depth(), 0);
  EXPECT_EQ(core.model.exec(), 0);

  // Every active lane takes it, or none does
  core.model.set_exec(0x0003);
  EXPECT_EQ(core.one(B(dbany(1, 5, 9)), 40).next_pc, 45);
  core.model.set_exec(0x000C);
  EXPECT_EQ(core.one(B(dbany(1, 5, 9)), 40).next_pc, 41);
  EXPECT_EQ(core.model.exec(), 0x000C);

  // Equal targets take every lane
  core.model.set_exec(0x000F);
  EXPECT_EQ(core.one(B(dbany(1, 1, 9)), 40).next_pc, 41);
  EXPECT_EQ(core.model.exec(), 0x000F);
  EXPECT_EQ(core.model.div_depth(), 0);
}

TEST(divergent_if_else_restores_pushed_mask) {
  Core core;
  core.model.set_mreg(2, nibbles({0xF, 0, 0xF, 0, 0xF, 0, 0xF, 0}));
  core.model.set_exec(0x00FF);
  core.model.set_sreg(9, 0x0005);

  // 0: split, 1-2: else path, 3-4: then path with an EXEC write, 5: join
  core.load({B(dbany(2, 3, 5)), B(exget(1)), B(jmp(3)), B(exget(2)), B(exsetr(9)), B(exget(3)), B(kHalt)});
  std::vector<uint16_t> pcs;
  for (const StepResult& step : core.run()) pcs.push_back(step.pc);
  EXPECT((pcs == std::vector<uint16_t>{0, 3, 4, 1, 2, 5, 6}));
  EXPECT_EQ(core.model.sreg(2), 0x0055);
  EXPECT_EQ(core.model.sreg(1), 0x00AA);
  EXPECT_EQ(core.model.sreg(3), 0x00FF);
  EXPECT_EQ(core.model.div_depth(), 0);
}

TEST(divergent_nested_r2_1) {
  // if (a) { if (b) Y else Z } else X, every path joins at R = 9
  Core core;
  core.model.set_mreg(1, nibbles({0xF, 0xF, 0, 0}));
  core.model.set_mreg(2, nibbles({0xF, 0, 0xF, 0}));
  core.model.set_exec(0x000F);
  core.load({B(dbany(1, 3, 7)),             // 0
             B(addi(10, 0, 1)), B(jmp(5)),   // 1-2: X
             B(dbany(2, 3, 4)),              // 3: inner split, join R
             B(addi(11, 0, 1)), B(jmp(2)),   // 4-5: Z
             B(addi(12, 0, 1)),              // 6: Y, falls into R
             B(exget(13)), B(kHalt)});       // 7: R
  std::vector<uint16_t> pcs;
  std::vector<uint16_t> masks;
  for (unsigned count = 0; count < 20; ++count) {
    const StepResult step = core.model.step();
    pcs.push_back(step.pc);
    masks.push_back(core.model.exec());
    if (step.halt || step.fault != Fault::kNone) break;
  }
  EXPECT((pcs == std::vector<uint16_t>{0, 3, 6, 4, 5, 1, 2, 7, 8}));
  std::string seen;
  for (uint16_t mask : masks) seen += hex(mask) + " ";
  record(masks == std::vector<uint16_t>{0x3, 0x1, 0x1, 0x2, 0x2, 0xC, 0xC, 0xF, 0xF}, "EXEC after each bundle: " + seen,
         __LINE__);
  EXPECT_EQ(core.model.sreg(13), 0x000F);
  EXPECT_EQ(core.model.div_depth(), 0);
}

TEST(divergent_parking_dr_12) {
  // Per-lane loop with a divergent back edge: lane i runs i + 1 times
  Core core;
  Vec limits{};
  for (unsigned lane = 0; lane < 16; ++lane) set_lane(limits, lane, lane + 1);
  core.model.set_vreg(2, limits);
  core.model.set_vreg(1, Vec{});
  core.load({B(0, 0, vec(0x02, 1, 1, 1, 0, 2, 0)),   // 0: v1 += 1
             B(0, 0, vec(0x03, 1, 1, 2, 0, 2, 4)),   // 1: m1 = v1 < v2
             B(dball(1, -2, 1)),                     // 2: back edge, join 3
             B(exget(5)), B(kHalt)});
  unsigned deepest = 0;
  unsigned iterations = 0;
  for (unsigned count = 0; count < 200; ++count) {
    const StepResult step = core.model.step();
    deepest = std::max(deepest, core.model.div_depth());
    if (step.pc == 0) ++iterations;
    if (step.halt || step.fault != Fault::kNone) break;
  }
  EXPECT_EQ(iterations, 16);
  EXPECT_EQ(deepest, 1);
  EXPECT_EQ(core.model.sreg(5), 0xFFFF);
  for (unsigned lane = 0; lane < 16; ++lane) EXPECT_EQ(lane_of(core.model.vreg(1), lane), lane + 1);
}

TEST(divergent_park_with_fall_through_join) {
  // A top entry at J = 30 parks the lanes that fall through to it
  Core core;
  core.model.set_mreg(1, nibbles({0xF, 0, 0xF, 0}));
  core.model.set_exec(0x000F);
  core.one(B(dbany(1, 10, 20)), 10);
  EXPECT_EQ(core.model.exec(), 0x0005);
  core.model.set_mreg(2, nibbles({0xF, 0, 0, 0}));
  const StepResult result = core.one(B(dbany(2, 5, 1)), 29);
  EXPECT_EQ(result.next_pc, 34);
  EXPECT_EQ(core.model.exec(), 0x0001);
  EXPECT_EQ(core.model.div_depth(), 1);
  EXPECT(same_entry(core.model.div_entry(0), 30, 0x000F, true, 11, 0x000A));

  // With another join the same shape pushes an entry without a path
  core.one(B(dbany(2, 5, 1)), 49);
  EXPECT_EQ(core.model.div_depth(), 1);
  core.model.set_exec(0x0005);
  core.one(B(dbany(2, 5, 1)), 59);
  EXPECT_EQ(core.model.div_depth(), 2);
  EXPECT(same_entry(core.model.div_entry(0), 60, 0x0005, false));
  EXPECT_EQ(core.model.exec(), 0x0001);
  EXPECT_EQ(core.model.pc(), 64);
}

TEST(divergent_stack_limits) {
  Core core;
  core.model.set_mreg(1, nibbles({0xF, 0}));
  std::vector<Bundle> program;
  for (unsigned level = 0; level < 9; ++level) program.push_back(B(dbany(1, 1 + 100, 200 - level)));
  for (unsigned level = 0; level < 9; ++level) {
    core.model.set_exec(0x0003);
    core.model.write_imem(uint16_t(level), program[level]);
    core.model.set_pc(uint16_t(level));
    const StepResult result = core.model.step();
    if (level < 8) {
      EXPECT_EQ(result.fault, Fault::kNone);
      EXPECT_EQ(core.model.div_depth(), level + 1);
    } else {
      EXPECT_FAULT(result, Fault::kStack, 0);
      EXPECT_EQ(core.model.div_depth(), 8);
      EXPECT_EQ(core.model.exec(), 0x0003);
      EXPECT_EQ(core.model.pc(), 8);
    }
  }

  // Parking at a full stack needs no entry
  core.model.set_exec(0x0003);
  EXPECT_EQ(core.one(B(dbany(1, 5, 1)), 199).fault, Fault::kNone);
  EXPECT_EQ(core.model.div_depth(), 8);

  // dpop of an empty stack, and dpop restoring and dropping the path
  core.model.reset();
  EXPECT_FAULT(core.one(B(kDpop), 7), Fault::kStack, 0);
  core.model.set_mreg(1, nibbles({0xF, 0}));
  core.model.set_exec(0x0003);
  core.one(B(dbany(1, 5, 9)), 0);
  EXPECT_EQ(core.model.exec(), 0x0001);
  const StepResult popped = core.one(B(kDpop), 5);
  EXPECT_EQ(popped.next_pc, 6);
  EXPECT_EQ(core.model.exec(), 0x0003);
  EXPECT_EQ(core.model.div_depth(), 0);
}

TEST(divergent_fault_in_other_slot) {
  Core core;
  core.model.set_mreg(1, nibbles({0xF, 0}));
  core.model.set_exec(0x0003);
  core.model.set_sreg(4, 2);
  const StepResult result = core.one(B(dbany(1, 5, 9), mem(kLw, 3, 4, 0)), 0);
  EXPECT_FAULT(result, Fault::kMisaligned, 1);
  EXPECT_EQ(core.model.div_depth(), 0);
  EXPECT_EQ(core.model.exec(), 0x0003);
  EXPECT_EQ(core.model.pc(), 0);

  // A divergent branch at an active loop end is ILLEGAL
  core.model.reset();
  core.load({B(loopi(2, 1)), B(dbany(1, 5, 9))});
  core.model.step();
  EXPECT_FAULT(core.model.step(), Fault::kIllegal, 0);
  EXPECT_EQ(core.model.div_depth(), 0);
}

TEST(divergent_with_hardware_loops) {
  // An if-else inside a loop body joins at the loop end, then the loop goes back
  Core core;
  core.model.set_mreg(1, nibbles({0xF, 0}));
  core.model.set_exec(0x0003);
  core.load({B(loopi(3, 5)),                    // 0: body 1-5
             B(dbany(1, 3, 4)),                 // 1: join 5
             B(addi(1, 1, 1)), B(jmp(2)),       // 2-3: else path
             B(addi(2, 2, 1)),                  // 4: then path
             B(addi(3, 3, 1)),                  // 5: loop end and join
             B(kHalt)});
  const auto results = core.run();
  EXPECT(results.back().halt);
  EXPECT_EQ(core.model.sreg(1), 3);
  EXPECT_EQ(core.model.sreg(2), 3);
  EXPECT_EQ(core.model.sreg(3), 3);
  EXPECT_EQ(core.model.exec(), 0x0003);
  EXPECT_EQ(core.model.div_depth(), 0);

  // A loop return that arrives at the top entry's join switches paths
  core.model.reset();
  core.model.set_mreg(1, nibbles({0xF, 0}));
  core.model.set_exec(0x0003);
  core.load({B(loopi(2, 3)),                    // 0: body 1-3
             B(addi(7, 7, 1)),                  // 1: loop start and join
             B(dbany(1, 2, -1)),                // 2: T 4, F 3, J 1
             B(addi(8, 8, 1)),                  // 3: loop end
             B(jmp(-1)),                        // 4: taken path to the loop end
             B(kHalt)});
  std::vector<StepResult> steps;
  for (unsigned count = 0; count < 5; ++count) steps.push_back(core.model.step());
  EXPECT_EQ(steps[4].pc, 3);
  EXPECT_EQ(steps[4].next_pc, 1);
  EXPECT_EQ(core.model.issue_pc(), 3);
  steps.push_back(core.model.step());
  EXPECT_EQ(steps[5].pc, 3);
  EXPECT_EQ(steps[5].joins, 1);
  EXPECT_EQ(core.model.exec(), 0x0002);
  EXPECT_EQ(core.model.loop_depth(), 0);
}

TEST(divergent_reset_and_debug_access) {
  Core core;
  core.model.set_mreg(1, nibbles({0xF, 0}));
  core.model.set_exec(0x0003);
  core.one(B(dbany(1, 5, 9)), 0);
  EXPECT_EQ(core.model.div_depth(), 1);
  core.model.reset();
  EXPECT_EQ(core.model.div_depth(), 0);
  EXPECT_EQ(core.model.exec(), 0xFFFF);

  // Entries written while halted take effect before the bundle at their join
  core.model.set_div_depth(2);
  core.model.set_div_entry(1, bmt::DivEntry{50, 0xFFFF, false, 0, 0});
  core.model.set_div_entry(0, bmt::DivEntry{50, 0x00F0, true, 70, 0x0F00});
  core.model.write_imem(50, B(kHalt));
  core.model.write_imem(70, B(jmp(-20)));
  core.model.set_exec(0x000F);
  StepResult result = core.one(B(jmp(10)), 40);
  EXPECT_EQ(result.next_pc, 50);
  EXPECT_EQ(core.model.exec(), 0x000F);
  EXPECT_EQ(core.model.issue_pc(), 70);
  EXPECT_EQ(core.model.pc(), 50);

  // One step at a time, as a halt between steps leaves them
  EXPECT(core.model.reconverge_step());
  EXPECT_EQ(core.model.pc(), 70);
  EXPECT_EQ(core.model.exec(), 0x0F00);
  EXPECT(!core.model.reconverge_step());
  result = core.model.step();
  EXPECT_EQ(result.pc, 70);
  EXPECT_EQ(result.joins, 0);
  EXPECT_EQ(result.next_pc, 50);
  result = core.model.step();
  EXPECT_EQ(result.pc, 50);
  EXPECT_EQ(result.joins, 2);
  EXPECT(result.halt);
  EXPECT_EQ(core.model.exec(), 0xFFFF);
  EXPECT_EQ(core.model.div_depth(), 0);
}

TEST(divergent_depth_writes) {
  Core core;
  core.model.set_div_depth(3);
  for (unsigned level = 0; level < 3; ++level) {
    core.model.set_div_entry(level, bmt::DivEntry{uint16_t(10 + level), uint16_t(level + 1), false, 0, 0});
  }

  // Lowering keeps the entries nearest the top, raising adds empty ones at the bottom
  core.model.set_div_depth(2);
  EXPECT_EQ(core.model.div_depth(), 2);
  EXPECT(same_entry(core.model.div_entry(0), 10, 1, false));
  EXPECT(same_entry(core.model.div_entry(1), 11, 2, false));
  core.model.set_div_depth(4);
  EXPECT(same_entry(core.model.div_entry(0), 10, 1, false));
  EXPECT(same_entry(core.model.div_entry(1), 11, 2, false));
  EXPECT(same_entry(core.model.div_entry(2), 0, 0, false));
  EXPECT(same_entry(core.model.div_entry(3), 0, 0, false));
  core.model.set_div_depth(9);
  EXPECT_EQ(core.model.div_depth(), 4);

  // An index at or above the depth takes no write
  core.model.set_div_entry(5, bmt::DivEntry{99, 99, false, 0, 0});
  EXPECT(same_entry(core.model.div_entry(5), 0, 0, false));
}

TEST(divergent_dpop_at_loop_end) {
  // The taken path pops at the loop end, so every iteration starts with all lanes
  Core core;
  core.model.set_mreg(1, nibbles({0xF, 0, 0xF, 0}));
  core.model.set_exec(0x000F);
  core.load({B(loopi(2, 4)),                    // 0: body 1-4
             B(exget(3)),                       // 1
             B(dbany(1, 2, 20)),                // 2: T 4, join far away
             B(0),                              // 3: not run
             B(kDpop, 0, vec(0x02, 2, 2, 1, 0, 2, 0)),  // 4: loop end
             B(kHalt)});
  const auto results = core.run();
  EXPECT(results.back().halt);
  EXPECT_EQ(results.size(), 8);
  EXPECT_EQ(core.model.sreg(3), 0x000F);
  EXPECT_EQ(core.model.exec(), 0x000F);
  EXPECT_EQ(core.model.div_depth(), 0);
}

// Load-store
TEST(scalar_memory) {
  Core core;
  core.poke(0x100, {0x80, 0x81, 0x82, 0x83});
  core.model.set_sreg(1, 0x104);
  const std::vector<std::pair<uint32_t, uint32_t>> loads = {
      {mem(kLb, 2, 1, -4), 0xFFFFFF80}, {mem(kLbu, 2, 1, -4), 0x80},       {mem(kLh, 2, 1, -2), 0xFFFF8382},
      {mem(kLhu, 2, 1, -4), 0x8180},    {mem(kLw, 2, 1, -4), 0x83828180}, {mem(kLb, 2, 1, -3), 0xFFFFFF81}};
  for (const auto& [syllable, value] : loads) {
    const StepResult result = core.one(B(0, syllable));
    EXPECT_EQ(core.model.sreg(2), value);
    EXPECT_EQ(result.writes.size(), 1);
  }
  core.model.set_sreg(3, 0xA1B2C3D4);
  EXPECT(core.one(B(0, mem(kSw, 3, 1, 4))).writes.empty());
  EXPECT_EQ(core.peek32(0x108), 0xA1B2C3D4);
  core.one(B(0, mem(kSh, 3, 1, 12)));
  EXPECT_EQ(core.peek32(0x110), 0xC3D4);
  core.one(B(0, mem(kSb, 3, 1, 17)));
  EXPECT_EQ(core.peek32(0x114), 0xD400);
}

TEST(memory_faults) {
  Core core(65536);
  core.model.set_sreg(1, 0x101);
  core.model.set_sreg(2, 0x102);
  core.model.set_sreg(3, 65536);
  core.model.set_sreg(4, 0xDEAD);
  EXPECT_FAULT(core.one(B(0, mem(kLh, 5, 1, 0))), Fault::kMisaligned, 1);
  EXPECT_FAULT(core.one(B(0, mem(kSw, 4, 2, 0))), Fault::kMisaligned, 1);
  EXPECT_EQ(core.peek32(0x100), 0);
  EXPECT_EQ(core.one(B(0, mem(kLw, 5, 3, -4))).fault, Fault::kNone);
  EXPECT_FAULT(core.one(B(0, mem(kLw, 5, 3, 0))), Fault::kRange, 1);
  EXPECT_FAULT(core.one(B(0, mem(kSb, 4, 3, 0))), Fault::kRange, 1);
  EXPECT_EQ(core.one(B(0, mem(kSh, 4, 3, -2))).fault, Fault::kNone);
  core.model.set_sreg(6, 0xFFFFFFFC);
  EXPECT_FAULT(core.one(B(0, mem(kLw, 5, 6, 0))), Fault::kRange, 1);

  // Vector bytes beyond the memory are checked only when active
  core.model.set_sreg(7, 65536 - 32);
  core.model.set_mreg(1, 0xFFFFFFFFull);
  EXPECT_EQ(core.one(B(0, vmem(kVld, 1, 7, 0, 1))).fault, Fault::kNone);
  EXPECT_FAULT(core.one(B(0, vmem(kVst, 1, 7, 0, 0))), Fault::kRange, 1);
  core.model.set_exec(0x00FF);
  EXPECT_EQ(core.one(B(0, vmem(kVst, 1, 7, 0, 0))).fault, Fault::kNone);
  core.model.set_exec(0xFFFF);

  // Gather lanes: alignment and range of active lanes only
  Vec offsets{};
  set_lane(offsets, 3, 2);
  set_lane(offsets, 5, 65536);
  core.model.set_vreg(2, offsets);
  core.model.set_sreg(8, 0);
  core.model.set_mreg(2, 1ull << 12);
  EXPECT_FAULT(core.one(B(0, lanes(kVldg, 1, 8, 2, 2))), Fault::kMisaligned, 1);
  core.model.set_mreg(2, 1ull << 20);
  EXPECT_FAULT(core.one(B(0, lanes(kVsts, 1, 8, 2, 2))), Fault::kRange, 1);
  core.model.set_mreg(2, 1ull << 21);
  EXPECT_EQ(core.one(B(0, lanes(kVldg, 1, 8, 2, 2))).fault, Fault::kNone);
  core.model.set_mreg(2, 1ull << 12);
  core.model.set_exec(0xFFF7);
  EXPECT_EQ(core.one(B(0, lanes(kVldg, 1, 8, 2, 2))).fault, Fault::kNone);
}

TEST(vector_load_store) {
  Core core;
  std::vector<uint8_t> block(80);
  for (unsigned index = 0; index < block.size(); ++index) block[index] = uint8_t(0x40 + index);
  core.poke(0x200, block);
  core.model.set_sreg(1, 0x201);
  core.model.set_vreg(3, bytes_of([](unsigned) { return uint8_t(0xEE); }));
  core.model.set_mreg(1, 0x00000000FFFF00FFull);
  core.model.set_exec(0xFFFD);
  const StepResult result = core.one(B(0, vmem(kVld, 3, 1, 2, 1)));
  EXPECT_EQ(result.writes.size(), 1);
  const Vec& loaded = core.model.vreg(3);
  for (unsigned byte = 0; byte < 64; ++byte) {
    const bool active = ((0x00000000FFFF00FFull >> byte) & 1) && byte / 4 != 1;
    EXPECT_EQ(loaded[byte], active ? 0x43 + byte : 0xEE);
  }
  EXPECT(result.writes[0].kind == RegWrite::Kind::kVector && result.writes[0].vec == loaded);

  core.model.set_sreg(2, 0x300);
  core.model.set_vreg(4, bytes_of([](unsigned j) { return uint8_t(j); }));
  core.model.set_mreg(2, 0xF0F0F0F0F0F0F0F0ull);
  core.model.set_exec(0x7FFF);
  core.one(B(0, vmem(kVst, 4, 2, -16, 2)));
  for (unsigned byte = 0; byte < 64; ++byte) {
    const bool active = (byte & 4) && byte < 60;
    EXPECT_EQ(core.peek(0x300 - 16 + byte), active ? byte : 0);
  }
}

TEST(vector_access_without_active_byte) {
  Core core(4096);
  core.model.set_sreg(1, 0x80000000);
  core.model.set_vreg(2, bytes_of([](unsigned j) { return uint8_t(3 * j); }));
  core.model.set_mreg(1, 0);
  const StepResult result = core.one(B(0, vmem(kVld, 2, 1, 0, 1)));
  EXPECT_EQ(result.fault, Fault::kNone);
  EXPECT_EQ(result.writes.size(), 1);
  EXPECT_EQ(result.writes[0].idx, 2);
  EXPECT(result.writes[0].vec == core.model.vreg(2));
  EXPECT_EQ(core.model.vreg(2)[10], 30);
}

TEST(gather_scatter) {
  Core core;
  std::vector<uint8_t> table(64);
  for (unsigned index = 0; index < 64; ++index) table[index] = uint8_t(index);
  core.poke(0x400, table);
  Vec offsets{};
  for (unsigned lane = 0; lane < 16; ++lane) set_lane(offsets, lane, 4 * (15 - lane));
  core.model.set_vreg(1, offsets);
  core.model.set_vreg(2, bytes_of([](unsigned) { return uint8_t(0xAA); }));
  core.model.set_sreg(1, 0x400);
  core.model.set_mreg(1, 0x0FFFFFFFFFFFFFF0ull);
  core.one(B(0, lanes(kVldg, 2, 1, 1, 1)));
  const Vec& gathered = core.model.vreg(2);
  EXPECT_EQ(lane_of(gathered, 0), 0xAAAAAAAA);
  EXPECT_EQ(lane_of(gathered, 1), 0x3B3A3938);
  EXPECT_EQ(lane_of(gathered, 14), 0x07060504);
  EXPECT_EQ(lane_of(gathered, 15), 0xAAAAAAAA);

  // The highest active lane wins a shared word
  Vec same{};
  Vec data{};
  for (unsigned lane = 0; lane < 16; ++lane) set_lane(data, lane, 0x1000 + lane);
  core.model.set_vreg(3, same);
  core.model.set_vreg(4, data);
  core.model.set_sreg(2, 0x500);
  core.model.set_mreg(2, 0x0000111111111111ull);
  EXPECT(core.one(B(0, lanes(kVsts, 4, 2, 3, 2))).writes.empty());
  EXPECT_EQ(core.peek32(0x500), 0x100B);
}


// Field extract and insert, against a bit-by-bit reading of the network-order rule
bool network_bit(const Core& core, uint32_t addr, unsigned bit) {
  return (core.peek(addr + bit / 8) >> (7 - bit % 8)) & 1u;
}

uint32_t expected_field(const Core& core, uint32_t base, unsigned pos, unsigned width) {
  uint32_t value = 0;
  for (unsigned index = 0; index < width; ++index) {
    value = (value << 1) | (network_bit(core, base + pos / 8, pos % 8 + index) ? 1u : 0u);
  }
  return value;
}

TEST(field_header_examples) {
  Core core;
  const std::vector<uint8_t> ipv4 = {0x46, 0xB8, 0x00, 0x54, 0x12, 0x34, 0x40, 0x00, 0x3F, 0x11, 0xAB, 0xCD};
  core.poke(0x1000, ipv4);
  core.poke(0x2000, {0x81, 0x00, 0xA5, 0x6B, 0x08, 0x00});
  Vec base{};
  for (unsigned lane = 0; lane < 16; ++lane) set_lane(base, lane, 0x1000);
  set_lane(base, 5, 0x2000 + 2);
  core.model.set_vreg(1, base);
  core.one(B(0, bitfield(kVxtr, 2, 1, 4, 4, 0)));
  EXPECT_EQ(lane_of(core.model.vreg(2), 0), 6);
  core.one(B(0, bitfield(kVxtr, 3, 1, 64, 8, 0)));
  EXPECT_EQ(lane_of(core.model.vreg(3), 0), 0x3F);
  core.one(B(0, bitfield(kVxtr, 4, 1, 8, 6, 0)));
  EXPECT_EQ(lane_of(core.model.vreg(4), 15), 0x2E);
  core.one(B(0, bitfield(kVxtr, 5, 1, 4, 12, 0)));
  EXPECT_EQ(lane_of(core.model.vreg(5), 5), 0x56B);
  EXPECT_EQ(lane_of(core.model.vreg(5), 4), 0x6B8);
  core.one(B(0, bitfield(kVxtr, 6, 1, 0, 32, 0)));
  EXPECT_EQ(lane_of(core.model.vreg(6), 1), 0x46B80054);
}

TEST(field_extract_every_width_and_offset) {
  Core core(65536);
  std::mt19937 rng(21);
  std::vector<uint8_t> bytes(256);
  for (auto& byte : bytes) byte = uint8_t(rng());
  core.poke(0x3000, bytes);
  Vec base{};
  for (unsigned lane = 0; lane < 16; ++lane) set_lane(base, lane, 0x3000 + 13 * lane + (rng() % 40));
  core.model.set_vreg(1, base);
  unsigned cases = 0;
  for (unsigned width = 1; width <= 32; ++width) {
    for (unsigned pos = 0; pos < 128; ++pos) {
      const StepResult result = core.one(B(0, bitfield(kVxtr, 2, 1, pos, width, 0)));
      EXPECT_EQ(result.fault, Fault::kNone);
      EXPECT_EQ(result.writes.size(), 1);
      for (unsigned lane = 0; lane < 16; ++lane) {
        EXPECT_EQ(lane_of(core.model.vreg(2), lane), expected_field(core, lane_of(base, lane), pos, width));
        ++cases;
      }
    }
  }
  EXPECT_EQ(cases, 32 * 128 * 16);
}

TEST(field_insert_every_width_and_offset) {
  Core core(65536);
  std::mt19937 rng(22);
  for (unsigned width = 1; width <= 32; ++width) {
    for (unsigned pos = 0; pos < 128; ++pos) {
      std::vector<uint8_t> bytes(64);
      for (auto& byte : bytes) byte = uint8_t(rng());
      core.poke(0x4000, bytes);
      const uint32_t addr = 0x4000 + 8 + rng() % 20;
      const uint32_t value = rng();
      Vec base{};
      Vec data{};
      set_lane(base, 7, addr);
      set_lane(data, 7, value);
      core.model.set_vreg(1, base);
      core.model.set_vreg(2, data);
      core.model.set_mreg(1, 1ull << 28);
      EXPECT(core.one(B(0, bitfield(kVins, 2, 1, pos, width, 1))).writes.empty());
      const uint32_t first = (addr - 0x4000) * 8 + pos;
      for (unsigned bit = 0; bit < 64 * 8; ++bit) {
        const bool inside = bit >= first && bit < first + width;
        const bool want = inside ? (value >> (width - 1 - (bit - first))) & 1u : (bytes[bit / 8] >> (7 - bit % 8)) & 1u;
        if (network_bit(core, 0x4000, bit) != want) {
          EXPECT_EQ(bit, ~0u);
          return;
        }
      }
      EXPECT_EQ(expected_field(core, addr, pos, width), width == 32 ? value : value & ((1u << width) - 1));
    }
  }
}

TEST(field_masks_and_exec) {
  Core core;
  std::vector<uint8_t> bytes(64);
  for (unsigned index = 0; index < 64; ++index) bytes[index] = uint8_t(0xA0 + index);
  core.poke(0x500, bytes);
  Vec base{};
  Vec data{};
  for (unsigned lane = 0; lane < 16; ++lane) {
    set_lane(base, lane, 0x500 + 4 * lane);
    set_lane(data, lane, 0x1 + lane);
  }
  core.model.set_vreg(1, base);
  core.model.set_vreg(2, data);
  core.model.set_vreg(3, bytes_of([](unsigned) { return uint8_t(0x77); }));
  core.model.set_mreg(1, 0x0000000F0F0F00F0ull);
  core.model.set_exec(0xFFEF);
  core.one(B(0, bitfield(kVxtr, 3, 1, 0, 16, 1)));
  for (unsigned lane = 0; lane < 16; ++lane) {
    const bool active = lane == 1 || lane == 6 || lane == 8;
    EXPECT_EQ(lane_of(core.model.vreg(3), lane), active ? expected_field(core, 0x500 + 4 * lane, 0, 16) : 0x77777777u);
  }
  core.one(B(0, bitfield(kVins, 2, 1, 4, 4, 1)));
  for (unsigned lane = 0; lane < 16; ++lane) {
    const bool active = lane == 1 || lane == 6 || lane == 8;
    EXPECT_EQ(core.peek(0x500 + 4 * lane), active ? ((0xA0 + 4 * lane) & 0xF0) | (lane + 1) : 0xA0 + 4 * lane);
  }
}

TEST(field_insert_overlap_highest_lane_wins) {
  // Lanes 2 and 9 write bits 4 to 19 at 0x600, lane 12 bits 12 to 27
  Core core;
  core.poke(0x600, {0xFF, 0xFF, 0xFF, 0xFF, 0xFF});
  Vec base{};
  Vec data{};
  set_lane(base, 2, 0x600);
  set_lane(base, 9, 0x600);
  set_lane(base, 12, 0x601);
  set_lane(data, 2, 0);
  set_lane(data, 9, 0xA5A);
  set_lane(data, 12, 0x1);
  core.model.set_vreg(1, base);
  core.model.set_vreg(2, data);
  core.model.set_mreg(1, (1ull << 8) | (1ull << 36) | (1ull << 48));
  core.one(B(0, bitfield(kVins, 2, 1, 4, 16, 1)));
  EXPECT_EQ(core.peek(0x600), 0xF0);
  EXPECT_EQ(core.peek(0x601), 0xA0);
  EXPECT_EQ(core.peek(0x602), 0x00);
  EXPECT_EQ(core.peek(0x603), 0x1F);
  EXPECT_EQ(core.peek(0x604), 0xFF);

  // Random overlapping lanes against a bit array written lane by lane
  std::mt19937 rng(23);
  for (unsigned round = 0; round < 400; ++round) {
    std::vector<uint8_t> bytes(24);
    for (auto& byte : bytes) byte = uint8_t(rng());
    core.poke(0x700, bytes);
    std::vector<bool> bits(24 * 8);
    for (unsigned bit = 0; bit < bits.size(); ++bit) bits[bit] = (bytes[bit / 8] >> (7 - bit % 8)) & 1u;
    const unsigned pos = rng() % 128;
    const unsigned width = 1 + rng() % 32;
    const uint64_t mk = (uint64_t(rng()) << 32) | rng();
    for (unsigned lane = 0; lane < 16; ++lane) {
      set_lane(base, lane, 0x700 + rng() % 4);
      set_lane(data, lane, rng());
    }
    for (unsigned lane = 0; lane < 16; ++lane) {
      if (!((mk >> (4 * lane)) & 1u)) continue;
      const unsigned first = (lane_of(base, lane) - 0x700) * 8 + pos;
      for (unsigned index = 0; index < width; ++index) bits[first + index] = (lane_of(data, lane) >> (width - 1 - index)) & 1u;
    }
    core.model.set_vreg(1, base);
    core.model.set_vreg(2, data);
    core.model.set_mreg(5, mk);
    core.one(B(0, bitfield(kVins, 2, 1, pos, width, 5)));
    bool same = true;
    for (unsigned bit = 0; bit < bits.size(); ++bit) same = same && network_bit(core, 0x700, bit) == bits[bit];
    EXPECT(same);
  }
}

TEST(field_insert_merge_r2_5) {
  // DSCP then ECN of one traffic-class byte in consecutive bundles
  Core core;
  core.poke(0xA00, {0x45, 0x00, 0x00, 0x54});
  Vec base{};
  Vec dscp{};
  Vec ecn{};
  for (unsigned lane = 0; lane < 16; ++lane) {
    set_lane(base, lane, 0xA00);
    set_lane(dscp, lane, 46);
    set_lane(ecn, lane, 2);
  }
  core.model.set_vreg(1, base);
  core.model.set_vreg(2, dscp);
  core.model.set_vreg(3, ecn);
  core.model.set_mreg(1, 1);
  core.load({B(0, bitfield(kVins, 2, 1, 8, 6, 1)), B(0, bitfield(kVins, 3, 1, 14, 2, 1)),
             B(0, bitfield(kVxtr, 4, 1, 8, 8, 1)), B(0x20u << 26)});
  core.run();
  EXPECT_EQ(core.peek(0xA01), (46 << 2) | 2);
  EXPECT_EQ(core.peek(0xA00), 0x45);
  EXPECT_EQ(core.peek(0xA02), 0x00);
  EXPECT_EQ(lane_of(core.model.vreg(4), 0), (46 << 2) | 2);
}

TEST(field_faults) {
  Core core(65536);
  Vec base{};
  set_lane(base, 4, 65536 - 5);
  set_lane(base, 6, 70000);
  core.model.set_vreg(1, base);
  core.model.set_vreg(2, bytes_of([](unsigned) { return uint8_t(0x5A); }));
  for (unsigned width : {0u, 33u, 40u, 63u}) {
    EXPECT_FAULT(core.one(B(0, bitfield(kVxtr, 2, 1, 0, width, 0))), Fault::kIllegal, 1);
    EXPECT_FAULT(core.one(B(0, bitfield(kVins, 2, 1, 0, width, 0))), Fault::kIllegal, 1);
  }

  // Lane 4 reaches the last byte with 32 bits at bit 8, and one byte past it at bit 9
  core.model.set_mreg(1, 1ull << 16);
  EXPECT_EQ(core.one(B(0, bitfield(kVxtr, 3, 1, 8, 32, 1))).fault, Fault::kNone);
  EXPECT_FAULT(core.one(B(0, bitfield(kVxtr, 3, 1, 9, 32, 1))), Fault::kRange, 1);
  EXPECT_FAULT(core.one(B(0, bitfield(kVins, 2, 1, 40, 1, 1))), Fault::kRange, 1);
  EXPECT_EQ(core.one(B(0, bitfield(kVins, 2, 1, 39, 1, 1))).fault, Fault::kNone);

  // Inactive lanes are not checked, by mask or by EXEC
  core.model.set_mreg(2, 1ull << 24);
  EXPECT_FAULT(core.one(B(0, bitfield(kVxtr, 3, 1, 0, 1, 2))), Fault::kRange, 1);
  core.model.set_exec(0xFFBF);
  EXPECT_EQ(core.one(B(0, bitfield(kVxtr, 3, 1, 0, 1, 2))).fault, Fault::kNone);
  core.model.set_exec(0xFFFF);
  core.model.set_mreg(2, 0);
  EXPECT_EQ(core.one(B(0, bitfield(kVins, 2, 1, 0, 8, 2))).fault, Fault::kNone);

  // ILLEGAL comes ahead of CONFLICT and RANGE; vxtr writes vd, vins writes nothing
  EXPECT_FAULT(core.one(B(0, bitfield(kVxtr, 3, 1, 0, 0, 0), vec(0x01, 3, 1, 2, 0, 0, 0))), Fault::kIllegal, 1);
  EXPECT_FAULT(core.one(B(0, bitfield(kVxtr, 3, 1, 0, 8, 2), vec(0x01, 3, 1, 2, 0, 0, 0))), Fault::kConflict, 1);
  EXPECT_EQ(core.one(B(0, bitfield(kVins, 3, 1, 0, 8, 2), vec(0x01, 3, 1, 2, 0, 0, 0))).fault, Fault::kNone);
  EXPECT_FAULT(core.one(B(0, bitfield(kVxtr, 3, 1, 0, 8, 0), vec(0x01, 4, 1, 2, 0, 0, 0))), Fault::kRange, 1);
}

// Vector ALU
TEST(vector_alu_functions) {
  Core core;
  struct Expect {
    unsigned size;
    uint32_t a;
    uint32_t b;
    uint32_t results[13];
  };
  const Expect table[] = {
      {1, 0xF0, 0x03, {0xF3, 0xED, 0x00, 0xF3, 0xF3, 0xF0, 0x80, 0x1E, 0xFE, 0xF0, 0x03, 0x03, 0xF0}},
      {2, 0x8001, 0x0011, {0x8012, 0x7FF0, 0x0001, 0x8011, 0x8010, 0x8000, 0x0002, 0x4000, 0xC000, 0x8001, 0x0011,
                           0x0011, 0x8001}},
      {4, 0x80000000, 0x21, {0x80000021, 0x7FFFFFDF, 0, 0x80000021, 0x80000021, 0x80000000, 0, 0x40000000,
                             0xC0000000, 0x80000000, 0x21, 0x21, 0x80000000}},
  };
  for (const Expect& item : table) {
    const unsigned size_code = item.size == 1 ? 0 : item.size == 2 ? 1 : 2;
    Vec a = bytes_of([](unsigned) { return uint8_t(0); });
    Vec b = a;
    set_element(a, 0, item.size, item.a);
    set_element(b, 0, item.size, item.b);
    set_element(a, 1, item.size, (1ull << (8 * item.size)) - 1);
    set_element(b, 1, item.size, 1);
    core.model.set_vreg(1, a);
    core.model.set_vreg(2, b);
    for (unsigned fn = 0; fn < 13; ++fn) {
      core.model.set_vreg(3, bytes_of([](unsigned) { return uint8_t(0x5A); }));
      core.one(B(0, 0, vec(0x01, 3, 1, 2, 0, size_code, fn)));
      const Vec& out = core.model.vreg(3);
      EXPECT_EQ(element(out, 0, item.size), item.results[fn]);
      EXPECT_EQ(out[63], 0);
    }
    // Carry stays within the element
    core.one(B(0, 0, vec(0x01, 3, 1, 2, 0, size_code, 0)));
    EXPECT_EQ(element(core.model.vreg(3), 1, item.size), 0);
    EXPECT_EQ(element(core.model.vreg(3), 2, item.size), 0);
  }

  // Immediate form: vb replaced by the 5-bit field
  core.model.set_vreg(1, bytes_of([](unsigned) { return uint8_t(0xF0); }));
  core.one(B(0, 0, vec(0x02, 3, 1, 31, 0, 0, 0)));
  EXPECT_EQ(core.model.vreg(3)[5], 0x0F);
  core.one(B(0, 0, vec(0x02, 3, 1, 4, 0, 1, 7)));
  EXPECT_EQ(element(core.model.vreg(3), 3, 2), 0x0F0F);
}

TEST(vector_masking) {
  Core core;
  core.model.set_vreg(1, bytes_of([](unsigned) { return uint8_t(1); }));
  core.model.set_vreg(2, bytes_of([](unsigned) { return uint8_t(2); }));
  core.model.set_vreg(3, bytes_of([](unsigned) { return uint8_t(9); }));
  // 16-bit elements: only bit 2e of the mask counts
  core.model.set_mreg(1, 0xAAAAAAAAAAAAAAA5ull);
  core.model.set_exec(0xBFFF);
  const StepResult result = core.one(B(0, 0, vec(0x01, 3, 1, 2, 1, 1, 0)));
  const Vec& out = core.model.vreg(3);
  EXPECT_EQ(element(out, 0, 2), 0x0303);
  EXPECT_EQ(element(out, 1, 2), 0x0303);
  EXPECT_EQ(element(out, 2, 2), 0x0909);
  EXPECT_EQ(element(out, 28, 2), 0x0909);
  EXPECT_EQ(result.writes.size(), 1);
  EXPECT(result.writes[0].vec == out);
}

TEST(vector_compare) {
  Core core;
  Vec a{};
  Vec b{};
  set_element(a, 0, 2, 0x8000);
  set_element(b, 0, 2, 0x0001);
  set_element(a, 1, 2, 0x1234);
  set_element(b, 1, 2, 0x1234);
  core.model.set_vreg(1, a);
  core.model.set_vreg(2, b);
  const uint64_t expected[6][2] = {{0, 1}, {1, 0}, {1, 0}, {1, 1}, {0, 0}, {0, 1}};
  for (unsigned fn = 0; fn < 6; ++fn) {
    core.model.set_mreg(5, 0xF0F0F0F0F0F0F0F0ull);
    core.model.set_exec(0x7FFF);
    const StepResult result = core.one(B(0, 0, vec(0x03, 5, 1, 2, 0, 1, fn)));
    const uint64_t mask = core.model.mreg(5);
    EXPECT_EQ(mask & 0x3, expected[fn][0] ? 0x3 : 0);
    EXPECT_EQ((mask >> 2) & 0x3, expected[fn][1] ? 0x3 : 0);
    EXPECT_EQ((mask >> 4) & 0xFFFFFFFFFFFFFFull, expected[fn][1] ? 0xFFFFFFFFFFFFFFull : 0);
    EXPECT_EQ(mask >> 60, 0xF);
    EXPECT(result.writes.size() == 1 && result.writes[0].kind == RegWrite::Kind::kMask && result.writes[0].mask == mask);
  }
}

TEST(vector_permute) {
  Core core;
  core.model.set_vreg(1, bytes_of([](unsigned j) { return uint8_t(j + 100); }));
  core.model.set_vreg(2, bytes_of([](unsigned j) { return uint8_t(127 - j); }));

  // vsel picks by mask bit within lanes set in EXEC
  core.model.set_vreg(3, bytes_of([](unsigned) { return uint8_t(0x33); }));
  core.model.set_mreg(1, 0xFFull);
  core.model.set_exec(0x7FFF);
  core.one(B(0, 0, vec(0x04, 3, 1, 2, 1, 0, 0)));
  EXPECT_EQ(core.model.vreg(3)[7], 107);
  EXPECT_EQ(core.model.vreg(3)[8], 119);
  EXPECT_EQ(core.model.vreg(3)[60], 0x33);
  core.model.set_exec(0xFFFF);

  // vbcst
  core.model.set_vreg(3, bytes_of([](unsigned) { return uint8_t(0x33); }));
  core.model.set_sreg(4, 0x12345678);
  core.model.set_exec(0xFFFE);
  core.one(B(0, 0, vec(0x05, 3, 4, 0, 0, 1, 0)));
  EXPECT_EQ(lane_of(core.model.vreg(3), 0), 0x33333333);
  EXPECT_EQ(lane_of(core.model.vreg(3), 1), 0x56785678);
  core.model.set_exec(0xFFFF);

  // vshuf by 8 and 32 bits
  core.one(B(0, 0, vec(0x06, 3, 1, 2, 0, 0, 0)));
  EXPECT_EQ(core.model.vreg(3)[0], 100 + 63);
  EXPECT_EQ(core.model.vreg(3)[63], 100);
  Vec index{};
  for (unsigned lane = 0; lane < 16; ++lane) set_lane(index, lane, 17);
  core.model.set_vreg(5, index);
  core.one(B(0, 0, vec(0x06, 3, 1, 5, 0, 2, 0)));
  EXPECT_EQ(lane_of(core.model.vreg(3), 9), lane_of(core.model.vreg(1), 1));

  // viota
  core.model.set_vreg(3, Vec{});
  core.model.set_exec(0xFFFE);
  core.one(B(0, 0, vec(0x0A, 3, 0, 0, 0, 1, 0)));
  EXPECT_EQ(element(core.model.vreg(3), 1, 2), 0);
  EXPECT_EQ(element(core.model.vreg(3), 2, 2), 2);
  EXPECT_EQ(element(core.model.vreg(3), 31, 2), 31);
  core.model.set_exec(0xFFFF);

  // vext reads any lane, unmasked
  core.model.set_exec(0);
  core.one(B(0, 0, vec(0x0B, 6, 1, 0, 0, 0, 7)));
  EXPECT_EQ(core.model.sreg(6), lane_of(core.model.vreg(1), 7));
  core.model.set_exec(0xFFFF);
}

TEST(vector_compress) {
  Core core;
  Vec source{};
  for (unsigned lane = 0; lane < 16; ++lane) set_lane(source, lane, 0x100 + lane);
  core.model.set_vreg(1, source);
  core.model.set_vreg(2, bytes_of([](unsigned) { return uint8_t(0x77); }));
  core.model.set_mreg(1, (1ull << 4) | (1ull << 12) | (1ull << 20) | (1ull << 24));
  core.model.set_exec(uint16_t(~((1u << 6) | (1u << 14))));
  core.one(B(0, 0, vec(0x07, 2, 1, 0, 1, 2, 0)));
  const Vec& out = core.model.vreg(2);
  EXPECT_EQ(lane_of(out, 0), 0x101);
  EXPECT_EQ(lane_of(out, 1), 0x103);
  EXPECT_EQ(lane_of(out, 2), 0x105);
  EXPECT_EQ(lane_of(out, 3), 0);
  EXPECT_EQ(lane_of(out, 13), 0);
  EXPECT_EQ(lane_of(out, 14), 0x77777777);
}

TEST(vector_funnel_shift) {
  Core core;
  core.model.set_vreg(1, bytes_of([](unsigned j) { return uint8_t(j); }));
  core.model.set_vreg(2, bytes_of([](unsigned j) { return uint8_t(64 + j); }));
  core.model.set_sreg(9, 70);
  core.one(B(0, 0, (0x08u << 26) | (3u << 21) | (1u << 16) | (2u << 11) | 9));
  for (unsigned byte = 0; byte < 64; ++byte) EXPECT_EQ(core.model.vreg(3)[byte], byte + 6);
  core.model.set_mreg(1, ~1ull);
  core.one(B(0, 0, vec(0x09, 3, 1, 2, 1, 0, 63)));
  EXPECT_EQ(core.model.vreg(3)[0], 6);
  EXPECT_EQ(core.model.vreg(3)[1], 64);
  EXPECT_EQ(core.model.vreg(3)[63], 126);
}

TEST(mask_registers) {
  Core core;
  core.model.set_mreg(1, 0xF0F0F0F0F0F0F0F0ull);
  core.model.set_mreg(2, 0xFF00FF00FF00FF00ull);
  core.model.set_exec(0xFFFE);
  const uint64_t results[5] = {0xF000F000F000F000ull, 0xFFF0FFF0FFF0FFF0ull, 0x0FF00FF00FF00FF0ull,
                               0x00F000F000F000F0ull, 0x0F0F0F0F0F0F0F0Full};
  for (unsigned fn = 0; fn < 5; ++fn) {
    core.model.set_mreg(3, 0x5);
    core.one(B(0, 0, mask_op(3, 1, 2, fn)));
    EXPECT_EQ(core.model.mreg(3), (results[fn] & ~0xFull) | 0x5);
  }
  core.model.set_exec(0xFFFF);
  core.one(B(0, 0, mask_op(3, 1, 0, 0)));
  EXPECT_EQ(core.model.mreg(3), 0xF0F0F0F0F0F0F0F0ull);

  // msetl and mgetl
  core.model.set_sreg(1, 0xFFFFA5A5);
  core.model.set_mreg(4, 0);
  core.model.set_exec(0x7FFF);
  core.one(B(0, 0, (0x0Du << 26) | (4u << 21) | (1u << 16)));
  EXPECT_EQ(core.model.mreg(4), 0x00F00F0FF0F00F0Full);
  core.model.set_mreg(5, 0x1000000000000011ull);
  core.one(B(0, 0, (0x0Eu << 26) | (7u << 21) | (5u << 16)));
  EXPECT_EQ(core.model.sreg(7), 0x8003);
}

// CRC unit
void load_context(Core& core, unsigned ctx, unsigned width, bool reflect, uint64_t poly, uint64_t init,
                  uint64_t xorout) {
  const uint64_t fields[4] = {width | (reflect ? 0x100u : 0u), poly, init, xorout};
  for (unsigned index = 0; index < 4; ++index) {
    core.model.set_sreg(20, uint32_t(fields[index]));
    core.model.set_sreg(21, uint32_t(fields[index] >> 32));
    core.one(B(0, 0, 0, cctx(ctx, index, 20, 21)));
  }
}

TEST(crc_context_write) {
  Core core;
  core.model.set_sreg(1, 0x89ABCDEF);
  core.model.set_sreg(2, 0x01234567);
  const StepResult result = core.one(B(0, 0, 0, cctx(2, 13, 1, 2)));
  EXPECT(result.writes.empty());
  EXPECT_EQ(core.model.crc_ctx(2, 13), 0x0123456789ABCDEFull);
  EXPECT_EQ(core.model.crc_ctx(2, 12), 0);
}

TEST(crc_commands) {
  Core core;
  core.poke(0x200, std::vector<uint8_t>(kCheckString, kCheckString + 9));
  load_context(core, 1, 32, true, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF);
  load_context(core, 2, 64, true, 0xAD93D23594C93659ull, ~0ull, ~0ull);
  core.model.set_sreg(1, 0x200);
  core.model.set_sreg(2, 9);

  StepResult result = core.one(B(0, 0, 0, command(4, 1, 2, 0, 1, 1, 0)));
  EXPECT_EQ(core.model.sreg(4), 0xCBF43926);
  EXPECT_EQ(result.writes.size(), 1);

  core.model.set_sreg(7, 0x5555);
  result = core.one(B(0, 0, 0, command(6, 1, 2, 0, 2, 1, 0)));
  EXPECT_EQ(core.model.sreg(6), 0x0A799888);
  EXPECT_EQ(core.model.sreg(7), 0xAE8B1486);
  EXPECT(result.writes.size() == 2 && result.writes[0].idx == 6 && result.writes[1].idx == 7);

  // Checksum of "123456789": words 0x3132 0x3334 0x3536 0x3738 0x3900
  const uint32_t sum = 0x3132 + 0x3334 + 0x3536 + 0x3738 + 0x3900;
  const uint32_t folded = (sum & 0xFFFF) + (sum >> 16);
  core.model.set_sreg(3, 0);
  result = core.one(B(0, 0, 0, command(8, 1, 2, 3, 1, 3, 0)));
  EXPECT_EQ(core.model.sreg(8), 0xCBF43926);
  EXPECT_EQ(core.model.sreg(9), ~folded & 0xFFFF);
  EXPECT_EQ(result.writes.size(), 2);
  core.model.set_sreg(3, 0x00010001);
  core.one(B(0, 0, 0, command(10, 1, 2, 3, 0, 2, 0)));
  EXPECT_EQ(core.model.sreg(10), ~(folded + 2) & 0xFFFF);

  // Zero option
  core.poke(0x300, {0xFF, 0xFF});
  core.model.set_sreg(11, 0x300);
  core.model.set_sreg(12, 2);
  core.one(B(0, 0, 0, command(13, 11, 12, 0, 0, 2, 0)));
  EXPECT_EQ(core.model.sreg(13), 0);
  core.one(B(0, 0, 0, command(13, 11, 12, 0, 0, 2, 1)));
  EXPECT_EQ(core.model.sreg(13), 0xFFFF);

  // Length zero: initial register through the output step
  core.model.set_sreg(14, 0);
  core.one(B(0, 0, 0, command(15, 1, 14, 0, 1, 1, 0)));
  EXPECT_EQ(core.model.sreg(15), 0);
}

TEST(crc_sees_store_in_bundle) {
  Core core;
  core.poke(0x200, std::vector<uint8_t>(kCheckString, kCheckString + 9));
  load_context(core, 0, 32, true, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF);
  core.model.set_sreg(1, 0x200);
  core.model.set_sreg(2, 9);
  core.model.set_sreg(3, '0');
  core.one(B(0, mem(kSb, 3, 1, 0), 0, command(4, 1, 2, 0, 0, 1, 0)));
  const uint8_t changed[] = "023456789";
  EXPECT_EQ(core.model.sreg(4), crc32(0, changed, 9));
}

TEST(command_faults) {
  Core core(65536);
  load_context(core, 0, 32, true, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF);
  load_context(core, 1, 64, false, 0x42F0E1EBA9EA3693ull, 0, 0);
  core.model.set_sreg(1, 0);
  core.model.set_sreg(2, 65536);
  core.model.set_sreg(3, 100);
  core.model.set_sreg(4, 65535);
  core.model.set_sreg(5, 2);
  EXPECT_FAULT(core.one(B(0, 0, 0, command(6, 1, 2, 0, 0, 2, 0))), Fault::kCommand, 3);
  EXPECT_FAULT(core.one(B(0, 0, 0, command(6, 1, 3, 0, 1, 3, 0))), Fault::kCommand, 3);
  EXPECT_FAULT(core.one(B(0, 0, 0, command(31, 1, 3, 0, 1, 1, 0))), Fault::kCommand, 3);
  EXPECT_FAULT(core.one(B(0, 0, 0, command(31, 1, 3, 0, 0, 3, 0))), Fault::kCommand, 3);
  EXPECT_EQ(core.one(B(0, 0, 0, command(31, 1, 3, 0, 0, 1, 0))).fault, Fault::kNone);
  EXPECT_EQ(core.one(B(0, 0, 0, command(31, 1, 3, 0, 1, 2, 0))).fault, Fault::kNone);
  EXPECT_FAULT(core.one(B(0, 0, 0, command(6, 5, 4, 0, 0, 1, 0))), Fault::kRange, 3);
  EXPECT_EQ(core.one(B(0, 0, 0, command(6, 1, 4, 0, 0, 1, 0))).fault, Fault::kNone);
  core.model.set_sreg(5, 1);
  EXPECT_EQ(core.one(B(0, 0, 0, command(6, 5, 4, 0, 0, 1, 0))).fault, Fault::kNone);
  core.model.set_sreg(7, 65536);
  core.model.set_sreg(8, 0);
  EXPECT_EQ(core.one(B(0, 0, 0, command(6, 7, 8, 0, 0, 2, 0))).fault, Fault::kNone);
  EXPECT_FAULT(core.one(B(0, 0, 0, command(6, 1, 3, 0, 0, 0, 0))), Fault::kIllegal, 3);
}

TEST(vcupd_rfc1624) {
  Core core;
  Vec checksums{};
  Vec fields{};
  set_lane(checksums, 0, 0xABCDDD2F);
  set_lane(fields, 0, 0x32855555);
  set_lane(checksums, 1, 0x00001234);
  set_lane(fields, 1, 0x56785678);
  set_lane(checksums, 2, 0x0000DD2F);
  set_lane(fields, 2, 0x32855555);
  set_lane(checksums, 3, 0x0000DD2F);
  set_lane(fields, 3, 0x32855555);
  core.model.set_vreg(1, checksums);
  core.model.set_vreg(2, fields);
  core.model.set_mreg(1, ~(1ull << 8));
  core.model.set_exec(0xFFF7);
  const StepResult result = core.one(B(0, 0, 0, vcupd(1, 2, 1)));
  const Vec& out = core.model.vreg(1);
  EXPECT_EQ(lane_of(out, 0), 0xABCD0000);
  EXPECT_EQ(lane_of(out, 1), 0x00001234);
  EXPECT_EQ(lane_of(out, 2), 0x0000DD2F);
  EXPECT_EQ(lane_of(out, 3), 0x0000DD2F);
  EXPECT_EQ(result.writes.size(), 1);
}

// Guards
// Independent CRC for the guard checks: a reflected CRC shifts right on the
// reversed polynomial, any other shifts left with its register at bit 63
uint64_t reverse_bits(uint64_t value, unsigned width) {
  uint64_t result = 0;
  for (unsigned bit = 0; bit < width; ++bit) result |= ((value >> bit) & 1u) << (width - 1 - bit);
  return result;
}

uint64_t crc_reference(unsigned width, uint64_t poly, bool reflect, uint64_t init, uint64_t xorout,
                       const uint8_t* data, size_t len) {
  const uint64_t mask = width == 64 ? ~0ull : (1ull << width) - 1;
  if (reflect) {
    const uint64_t reversed = reverse_bits(poly & mask, width);
    uint64_t reg = reverse_bits(init & mask, width);
    for (size_t index = 0; index < len; ++index) {
      reg ^= data[index];
      for (unsigned step = 0; step < 8; ++step) reg = (reg & 1u) ? (reg >> 1) ^ reversed : reg >> 1;
    }
    return (reg ^ xorout) & mask;
  }
  const uint64_t top_poly = (poly & mask) << (64 - width);
  uint64_t reg = (init & mask) << (64 - width);
  for (size_t index = 0; index < len; ++index) {
    reg ^= uint64_t{data[index]} << 56;
    for (unsigned step = 0; step < 8; ++step) reg = (reg >> 63) ? (reg << 1) ^ top_poly : reg << 1;
  }
  return ((reg >> (64 - width)) ^ xorout) & mask;
}

struct CrcParams {
  unsigned width;
  uint64_t poly;
  bool reflect;
  uint64_t init;
  uint64_t xorout;
};

const CrcParams kNvme = {64, 0xAD93D23594C93659ull, true, ~0ull, ~0ull};
const CrcParams kCrc32c = {32, 0x1EDC6F41, true, 0xFFFFFFFF, 0xFFFFFFFF};
const CrcParams kT10Dif = {16, 0x8BB7, false, 0, 0};

void load_params(Core& core, unsigned ctx, const CrcParams& params) {
  load_context(core, ctx, params.width, params.reflect, params.poly, params.init, params.xorout);
}

// Expected guard register: CRC k big-endian in the first ceil(w/8) bytes of element k
Vec guard_expected(const std::vector<uint64_t>& crcs, unsigned width) {
  const unsigned bytes = (width + 7) / 8;
  Vec value{};
  for (size_t block = 0; block < crcs.size(); ++block) {
    for (unsigned byte = 0; byte < bytes; ++byte) value[8 * block + byte] = uint8_t(crcs[block] >> (8 * (bytes - 1 - byte)));
  }
  return value;
}

std::string vec_difference(const Vec& got, const Vec& want) {
  for (unsigned byte = 0; byte < bmt::kVecBytes; ++byte) {
    if (got[byte] != want[byte]) {
      return "byte " + std::to_string(byte) + " = " + hex(got[byte]) + ", expected " + hex(want[byte]);
    }
  }
  return "";
}
#define EXPECT_VEC(got, want)                                       \
  do {                                                              \
    const std::string difference = vec_difference((got), (want));   \
    record(difference.empty(), std::string(#got) + ": " + difference, __LINE__); \
  } while (0)

TEST(guard_reference_crc_check_values) {
  auto check = [](const CrcParams& params) {
    return crc_reference(params.width, params.poly, params.reflect, params.init, params.xorout, kCheckString, 9);
  };
  EXPECT_EQ(check(kNvme), 0xAE8B14860A799888ull);
  EXPECT_EQ(check(kCrc32c), 0xE3069283);
  EXPECT_EQ(check(kT10Dif), 0xD0DB);
  EXPECT_EQ(check({32, 0x04C11DB7, true, 0xFFFFFFFF, 0xFFFFFFFF}), 0xCBF43926);
  EXPECT_EQ(check({64, 0x42F0E1EBA9EA3693ull, false, 0, 0}), 0x6C40DF5F0B497347ull);
  EXPECT_EQ(check({16, 0x1021, false, 0xFFFF, 0}), 0x29B1);
  EXPECT_EQ(check({8, 0x07, false, 0, 0}), 0xF4);
  EXPECT_EQ(check({5, 0x05, true, 0x1F, 0x1F}), 0x19);
}

TEST(guard_check_values) {
  Core core;
  load_params(core, 0, kNvme);
  load_params(core, 1, kCrc32c);
  load_params(core, 2, kT10Dif);
  for (unsigned block = 0; block < 3; ++block) {
    core.poke(0x1000 + 0x210 * block, std::vector<uint8_t>(kCheckString, kCheckString + 9));
  }
  core.model.set_sreg(1, 0x1000);
  core.model.set_sreg(2, 9);
  core.model.set_sreg(3, 0x210);
  const Vec ones = bytes_of([](unsigned) { return 0xFF; });

  // Three blocks, element 3 and above cleared
  core.model.set_vreg(5, ones);
  StepResult result = core.one(B(0, 0, 0, vguard(5, 1, 2, 3, 0, 3)));
  Vec want{};
  const uint8_t nvme[] = {0xAE, 0x8B, 0x14, 0x86, 0x0A, 0x79, 0x98, 0x88};
  for (unsigned block = 0; block < 3; ++block) std::memcpy(&want[8 * block], nvme, 8);
  EXPECT_VEC(core.model.vreg(5), want);
  EXPECT(result.fault == Fault::kNone && result.writes.size() == 1);
  EXPECT(result.writes[0].kind == RegWrite::Kind::kVector && result.writes[0].idx == 5);

  core.model.set_vreg(6, ones);
  core.one(B(0, 0, 0, vguard(6, 1, 2, 3, 1, 2)));
  want = Vec{};
  const uint8_t crc32c[] = {0xE3, 0x06, 0x92, 0x83};
  for (unsigned block = 0; block < 2; ++block) std::memcpy(&want[8 * block], crc32c, 4);
  EXPECT_VEC(core.model.vreg(6), want);

  core.model.set_vreg(7, ones);
  core.one(B(0, 0, 0, vguard(7, 1, 2, 3, 2, 1)));
  want = Vec{};
  want[0] = 0xD0;
  want[1] = 0xDB;
  EXPECT_VEC(core.model.vreg(7), want);

  // Each block is its own message, as back-to-back ccrc commands would compute
  core.one(B(0, 0, 0, command(10, 1, 2, 0, 0, 1, 0)));
  EXPECT_EQ((uint64_t{core.model.sreg(11)} << 32) | core.model.sreg(10), 0xAE8B14860A799888ull);
}

TEST(guard_every_count_against_reference) {
  constexpr uint32_t kFilled = 0x20000;
  Core core;
  std::mt19937 rng(23);
  std::vector<uint8_t> memory(kFilled);
  for (auto& byte : memory) byte = uint8_t(rng());
  core.poke(0, memory);

  // Catalogue CRCs and random ones of odd widths, so that every byte count 1 to 8 is placed
  std::vector<CrcParams> params = {kNvme, kCrc32c, kT10Dif, {5, 0x05, true, 0x1F, 0x1F}, {8, 0x07, false, 0, 0},
                                   {64, 0x42F0E1EBA9EA3693ull, false, 0, 0}};
  for (unsigned width : {1u, 12u, 17u, 24u, 31u, 40u, 48u, 57u, 63u}) {
    const uint64_t mask = width == 64 ? ~0ull : (1ull << width) - 1;
    const uint64_t random = (uint64_t(rng()) << 32) | rng();
    params.push_back({width, (random | 1u) & mask, width % 2 == 1, random >> 7 & mask, random >> 3 & mask});
  }
  const std::vector<uint32_t> sizes = {1, 2, 7, 9, 63, 64, 65, 127, 128, 512, 513, 520, 4096};
  const std::vector<uint32_t> gaps = {0, 1, 8, 16, 63, 64, 65};

  unsigned rounds = 0;
  for (unsigned round = 0; round < 480; ++round) {
    const CrcParams& crc = params[round % params.size()];
    const unsigned ctx = round % 4;
    load_params(core, ctx, crc);
    const unsigned count = 1 + round % 8;
    const uint32_t size = round % 5 == 4 ? 1 + rng() % 3000 : sizes[rng() % sizes.size()];
    const uint32_t distance = size + (round % 3 == 2 ? rng() % 300 : gaps[rng() % gaps.size()]);
    const uint32_t span = (count - 1) * distance + size;
    const uint32_t start = rng() % (kFilled - span + 1);
    core.model.set_sreg(7, start);
    core.model.set_sreg(8, size);
    core.model.set_sreg(9, distance);
    const unsigned vd = rng() % 32;
    core.model.set_vreg(vd, bytes_of([&](unsigned) { return uint8_t(rng()); }));

    const StepResult result = core.one(B(0, 0, 0, vguard(vd, 7, 8, 9, ctx, count)));
    std::vector<uint64_t> crcs;
    for (unsigned block = 0; block < count; ++block) {
      crcs.push_back(crc_reference(crc.width, crc.poly, crc.reflect, crc.init, crc.xorout,
                                   memory.data() + start + block * distance, size));
    }
    EXPECT(result.fault == Fault::kNone && result.writes.size() == 1 && result.writes[0].idx == vd);
    EXPECT_VEC(core.model.vreg(vd), guard_expected(crcs, crc.width));
    ++rounds;
  }
  EXPECT_EQ(rounds, 480);
}

TEST(guard_faults_at_every_bound) {
  constexpr uint32_t kDmem = 262144;
  Core core(kDmem);
  load_params(core, 0, kCrc32c);
  load_context(core, 1, 0, false, 1, 0, 0);
  load_context(core, 2, 65, false, 1, 0, 0);
  load_params(core, 3, kNvme);
  auto guard = [&](uint32_t start, uint32_t size, uint32_t distance, unsigned count, unsigned ctx = 0) {
    core.model.set_sreg(1, start);
    core.model.set_sreg(2, size);
    core.model.set_sreg(3, distance);
    core.model.set_vreg(4, Vec{});
    return core.one(B(0, 0, 0, vguard(4, 1, 2, 3, ctx, count)));
  };
  auto fine = [](const StepResult& result) { return result.fault == Fault::kNone && result.writes.size() == 1; };

  // Block count
  EXPECT_FAULT(guard(0x100, 512, 528, 0), Fault::kCommand, 3);
  for (unsigned count = 9; count < 16; ++count) EXPECT_FAULT(guard(0x100, 512, 528, count), Fault::kCommand, 3);
  for (unsigned count = 1; count <= 8; ++count) EXPECT(fine(guard(0x100, 512, 528, count)));

  // Block size
  EXPECT_FAULT(guard(0x100, 0, 528, 1), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0x100, 0, 0, 1), Fault::kCommand, 3);
  EXPECT(fine(guard(0x100, 65535, 65535, 1)));
  EXPECT_FAULT(guard(0x100, 65536, 65536, 1), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0x100, 0xFFFFFFFF, 0xFFFFFFFF, 1), Fault::kCommand, 3);

  // Distance below the size, also for one block
  EXPECT_FAULT(guard(0x100, 512, 511, 2), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0x100, 512, 511, 1), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0x100, 1, 0, 8), Fault::kCommand, 3);
  EXPECT(fine(guard(0x100, 512, 512, 8)));
  EXPECT(fine(guard(0x100, 1, 1, 8)));

  // Context width
  EXPECT_FAULT(guard(0x100, 512, 528, 1, 1), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0x100, 512, 528, 1, 2), Fault::kCommand, 3);
  EXPECT(fine(guard(0x100, 512, 528, 1, 3)));
  load_context(core, 2, 1, false, 1, 0, 0);
  EXPECT(fine(guard(0x100, 512, 528, 1, 2)));

  // End of the last block at DMEM_BYTES and one past it
  EXPECT(fine(guard(kDmem - 512 - 7 * 528, 512, 528, 8)));
  EXPECT_FAULT(guard(kDmem - 512 - 7 * 528 + 1, 512, 528, 8), Fault::kRange, 3);
  EXPECT(fine(guard(kDmem - 9, 9, 4096, 1)));
  EXPECT_FAULT(guard(kDmem - 8, 9, 4096, 1), Fault::kRange, 3);
  EXPECT(fine(guard(4, 65535, 65535, 4)));
  EXPECT_FAULT(guard(5, 65535, 65535, 4), Fault::kRange, 3);
  EXPECT_FAULT(guard(kDmem, 1, 1, 1), Fault::kRange, 3);

  // Ends that wrap 32 or 33 bits must still be RANGE
  EXPECT_FAULT(guard(0, 16, 0x49249249, 8), Fault::kRange, 3);
  EXPECT_FAULT(guard(0, 16, 0x49249249, 8, 3), Fault::kRange, 3);
  EXPECT_FAULT(guard(0xFFFFFFFF, 1, 1, 1), Fault::kRange, 3);
  EXPECT_FAULT(guard(0xFFFFFFF0, 16, 16, 2), Fault::kRange, 3);
  EXPECT_FAULT(guard(0x100, 65535, 0xFFFFFFFF, 8), Fault::kRange, 3);
  EXPECT_FAULT(guard(0, 512, 0x80000000, 2), Fault::kRange, 3);

  // COMMAND comes before RANGE
  EXPECT_FAULT(guard(0xFFFFFFFF, 512, 528, 9), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0xFFFFFFFF, 512, 528, 0), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0xFFFFFFFF, 0, 528, 1), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0xFFFFFFFF, 65536, 65536, 1), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0xFFFFFFFF, 512, 511, 2), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0xFFFFFFFF, 512, 528, 1, 1), Fault::kCommand, 3);
  EXPECT_FAULT(guard(0, 16, 0x49249249, 9), Fault::kCommand, 3);
  EXPECT(core.model.vreg(4) == Vec{});
}

TEST(guard_bundle_rules) {
  Core core;
  load_params(core, 0, kNvme);
  std::mt19937 rng(29);
  std::vector<uint8_t> data(0x400);
  for (auto& byte : data) byte = uint8_t(rng());
  core.poke(0x400, data);
  core.model.set_sreg(1, 0x400);
  core.model.set_sreg(2, 64);
  core.model.set_sreg(3, 80);
  const uint32_t guard = vguard(6, 1, 2, 3, 0, 2);

  // CONFLICT with a vector destination of slot 1 or slot 2 only
  EXPECT_FAULT(core.one(B(0, vmem(kVld, 6, 1, 0, 0), 0, guard)), Fault::kConflict, 1);
  EXPECT_FAULT(core.one(B(0, lanes(kVldg, 6, 1, 2, 0), 0, guard)), Fault::kConflict, 1);
  EXPECT_FAULT(core.one(B(0, bitfield(kVxtr, 6, 1, 0, 8, 0), 0, guard)), Fault::kConflict, 1);
  EXPECT_FAULT(core.one(B(0, 0, vec(0x01, 6, 1, 2, 0, 2, 0), guard)), Fault::kConflict, 2);
  EXPECT_FAULT(core.one(B(0, 0, vec(0x0A, 6, 0, 0, 0, 2, 0), guard)), Fault::kConflict, 2);
  EXPECT_EQ(core.one(B(0, vmem(kVld, 7, 1, 0, 0), vec(0x01, 8, 1, 2, 0, 2, 0), guard)).fault, Fault::kNone);
  EXPECT_EQ(core.one(B(addi(6, 0, 1), vmem(kVst, 6, 1, 0x200, 0), vec(0x03, 6, 1, 2, 0, 2, 0), guard)).fault,
            Fault::kNone);
  EXPECT_EQ(core.one(B(0, 0, vec(0x0B, 6, 1, 0, 0, 0, 0), guard)).fault, Fault::kNone);

  // Slot order: the lowest faulting slot wins, CONFLICT ahead of the guard's own checks
  core.model.set_sreg(9, 0x101);
  EXPECT_FAULT(core.one(B(0, mem(kLh, 10, 9, 0), 0, vguard(6, 1, 2, 3, 0, 0))), Fault::kMisaligned, 1);
  EXPECT_FAULT(core.one(B(0, 0, 0x0Fu << 26, vguard(6, 1, 2, 3, 0, 9))), Fault::kIllegal, 2);
  EXPECT_FAULT(core.one(B(0, 0, vec(0x01, 6, 1, 2, 0, 2, 0), vguard(6, 1, 2, 3, 0, 0))), Fault::kConflict, 2);
  EXPECT_FAULT(core.one(B(alu(14, 5, 0, 0), 0, 0, vguard(6, 1, 2, 3, 0, 0))), Fault::kIllegal, 0);

  // Operands are read before any slot of the bundle writes
  const uint64_t first = crc_reference(64, kNvme.poly, true, ~0ull, ~0ull, data.data(), 64);
  core.one(B(addi(1, 0, 0x500), 0, 0, vguard(8, 1, 2, 3, 0, 1)));
  EXPECT_EQ(core.model.sreg(1), 0x500);
  EXPECT_VEC(core.model.vreg(8), guard_expected({first}, 64));
  core.model.set_sreg(1, 0x400);

  // A slot-1 store of the same bundle is seen, as a ccrc sees it
  core.model.set_sreg(9, 0xA5);
  core.one(B(0, mem(kSb, 9, 1, 80 + 5), 0, vguard(8, 1, 2, 3, 0, 2)));
  data[80 + 5] = 0xA5;
  const uint64_t second = crc_reference(64, kNvme.poly, true, ~0ull, ~0ull, data.data() + 80, 64);
  EXPECT_VEC(core.model.vreg(8), guard_expected({first, second}, 64));
  core.model.set_vreg(10, bytes_of([](unsigned byte) { return uint8_t(3 * byte); }));
  core.one(B(0, vmem(kVst, 10, 1, 0, 0), 0, vguard(8, 1, 2, 3, 0, 2)));
  for (unsigned byte = 0; byte < 64; ++byte) data[byte] = uint8_t(3 * byte);
  const uint64_t stored = crc_reference(64, kNvme.poly, true, ~0ull, ~0ull, data.data(), 64);
  EXPECT_VEC(core.model.vreg(8), guard_expected({stored, second}, 64));

  // A faulting guard leaves the whole bundle uncommitted
  const Vec before = core.model.vreg(8);
  core.model.set_sreg(11, 0x3FFFF);
  const StepResult bad = core.one(B(addi(12, 0, 7), mem(kSb, 9, 1, 0x300), 0, vguard(8, 11, 2, 3, 0, 2)), 40);
  EXPECT_FAULT(bad, Fault::kRange, 3);
  EXPECT_EQ(core.model.pc(), 40);
  EXPECT_EQ(core.model.sreg(12), 0);
  EXPECT_EQ(core.peek(0x700), data[0x300]);
  EXPECT(core.model.vreg(8) == before);
}

// Bundle rules and fault priority
// A TTL decrement changes the TTL and protocol word by -0x100 whatever the word, so
// the update with the words 0x0100 and 0x0000 must give the same checksum
TEST(checksum_update_ttl_difference) {
  unsigned mismatches = 0;
  for (uint32_t checksum = 0; checksum < 0x10000; ++checksum) {
    const uint16_t expected = bmt::checksum_update(uint16_t(checksum), 0x0100, 0x0000);
    for (uint32_t ttl = 2; ttl < 256; ++ttl) {
      for (uint32_t proto : {0u, 1u, 6u, 17u, 41u, 255u}) {
        const uint16_t word = uint16_t(ttl << 8 | proto);
        if (bmt::checksum_update(uint16_t(checksum), word, uint16_t(word - 0x100)) != expected) ++mismatches;
      }
    }
  }
  EXPECT_EQ(mismatches, 0);
}

TEST(conflicts) {
  Core core;
  load_context(core, 0, 32, true, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF);
  load_context(core, 1, 64, true, 0xAD93D23594C93659ull, ~0ull, ~0ull);
  core.model.set_sreg(1, 0x100);
  core.model.set_sreg(2, 4);
  EXPECT_FAULT(core.one(B(addi(5, 0, 1), mem(kLw, 5, 1, 0))), Fault::kConflict, 0);
  EXPECT_FAULT(core.one(B(0, mem(kLw, 5, 1, 0), vec(0x0B, 5, 1, 0, 0, 0, 0))), Fault::kConflict, 1);
  EXPECT_FAULT(core.one(B(0, mem(kLw, 5, 1, 0), 0, command(5, 1, 2, 0, 0, 2, 0))), Fault::kConflict, 1);
  EXPECT_FAULT(core.one(B(addi(5, 0, 1), 0, 0, command(4, 1, 2, 0, 1, 1, 0))), Fault::kConflict, 0);
  EXPECT_EQ(core.one(B(addi(5, 0, 1), 0, 0, command(4, 1, 2, 0, 0, 1, 0))).fault, Fault::kNone);
  EXPECT_FAULT(core.one(B(0, 0, vec(0x0E, 5, 0, 0, 0, 0, 0), command(4, 1, 2, 0, 0, 3, 0))), Fault::kConflict, 2);
  EXPECT_EQ(core.one(B(addi(0, 0, 1), mem(kLw, 0, 1, 0), vec(0x0B, 0, 1, 0, 0, 0, 0))).fault, Fault::kNone);
  EXPECT_FAULT(core.one(B(0, vmem(kVld, 3, 1, 0, 0), vec(0x01, 3, 1, 2, 0, 0, 0))), Fault::kConflict, 1);
  EXPECT_FAULT(core.one(B(0, 0, vec(0x01, 3, 1, 2, 0, 0, 0), vcupd(3, 1, 0))), Fault::kConflict, 2);
  EXPECT_EQ(core.one(B(0, vmem(kVld, 3, 1, 0, 0), 0, vcupd(4, 3, 0))).fault, Fault::kNone);
}

TEST(fault_priority) {
  Core core;
  core.model.set_sreg(1, 0x101);
  core.model.set_sreg(2, 300000);
  // Lowest slot first
  EXPECT_FAULT(core.one(B(alu(14, 5, 0, 0), mem(kLh, 6, 1, 0))), Fault::kIllegal, 0);
  EXPECT_FAULT(core.one(B(0, mem(kLh, 6, 1, 0), vec(0x01, 1, 1, 1, 0, 3, 0))), Fault::kMisaligned, 1);
  EXPECT_FAULT(core.one(B(0, 0, vec(0x01, 1, 1, 1, 0, 3, 0), command(4, 1, 2, 0, 0, 0, 0))), Fault::kIllegal, 2);
  // Within a slot: ILLEGAL, then CONFLICT, then the slot's checks
  EXPECT_FAULT(core.one(B(alu(15, 5, 0, 0), mem(kLw, 5, 1, 0))), Fault::kIllegal, 0);
  EXPECT_FAULT(core.one(B(0, mem(kLw, 5, 1, 0), 0, command(5, 1, 2, 0, 0, 2, 0))), Fault::kConflict, 1);
  core.model.set_sreg(3, 70000);
  EXPECT_FAULT(core.one(B(0, 0, 0, command(5, 1, 3, 0, 0, 2, 0))), Fault::kCommand, 3);
  // Misalignment is reported ahead of the range check
  core.model.set_sreg(4, 262143);
  EXPECT_FAULT(core.one(B(0, mem(kLh, 6, 4, 0))), Fault::kMisaligned, 1);
}

TEST(fault_is_precise) {
  Core core;
  core.model.set_sreg(1, 0x100);
  core.model.set_sreg(2, 0x55);
  core.model.set_sreg(3, 0xFFFFFFF0);
  core.model.host_set_db_h2c(0xFF);
  core.load({B(loopi(3, 4))});
  core.model.step();
  const Bundle bundle = B(exsetr(0), mem(kSw, 2, 1, 0), vec(0x0A, 7, 0, 0, 0, 0, 0), cctx(0, 2, 2, 2));
  core.load({bundle, B(0, mem(kSw, 2, 3, 0))}, 1);
  core.model.step();
  const StepResult result = core.model.step();
  EXPECT_FAULT(result, Fault::kRange, 1);
  EXPECT_EQ(core.model.pc(), 2);
  EXPECT_EQ(core.model.exec(), 0);
  EXPECT_EQ(core.model.crc_ctx(0, 2), 0x5500000055ull);
  EXPECT_EQ(core.model.loop(0).count, 3);

  // A faulting bundle changes nothing
  core.model.set_exec(0xFFFF);
  core.model.set_sreg(4, 0x1001);
  const Bundle faulting = B(dbclr(4), mem(kSw, 2, 1, 8), vec(0x0A, 8, 0, 0, 0, 0, 0), cctx(1, 2, 2, 2));
  const StepResult bad = core.one(B(faulting[0], faulting[1], faulting[2], command(4, 3, 3, 0, 0, 2, 0)), 50);
  EXPECT_FAULT(bad, Fault::kCommand, 3);
  EXPECT_EQ(core.model.pc(), 50);
  EXPECT_EQ(core.peek32(0x108), 0);
  EXPECT_EQ(core.model.crc_ctx(1, 2), 0);
  EXPECT_EQ(core.model.db_h2c(), 0xFF);
  EXPECT_EQ(bad.db_clr, 0);
  EXPECT(core.model.vreg(8) == Vec{});
}

TEST(illegal_encodings) {
  Core core;
  const std::vector<uint32_t> slot0 = {0x0Cu << 26, 0x0Fu << 26, 0x1Bu << 26, 0x1Fu << 26, 0x27u << 26,
                                       0x3Fu << 26, alu(14, 1, 1, 1), alu(15, 1, 1, 1)};
  for (uint32_t syllable : slot0) EXPECT_FAULT(core.one(B(syllable)), Fault::kIllegal, 0);
  for (unsigned op = 0x2B; op <= 0x2F; ++op) EXPECT_FAULT(core.one(B(op << 26)), Fault::kIllegal, 0);
  EXPECT_EQ(core.one(B(0x035C8437u & 0x03FFFFFFu)).fault, Fault::kNone);
  for (unsigned op = 0x0D; op < 0x40; ++op) {
    if ((op < 0x18 || op > 0x1C) && !bmt::PacketQueue::known(op)) EXPECT_FAULT(core.one(B(0, op << 26)), Fault::kIllegal, 1);
  }
  const std::vector<uint32_t> slot2 = {0x0Fu << 26,
                                       0x3Fu << 26,
                                       vec(0x01, 1, 1, 1, 0, 0, 13),
                                       vec(0x02, 1, 1, 1, 0, 0, 63),
                                       vec(0x03, 1, 1, 1, 0, 0, 6),
                                       mask_op(1, 1, 1, 5),
                                       vec(0x01, 1, 1, 1, 0, 3, 0),
                                       vec(0x02, 1, 1, 1, 0, 3, 0),
                                       vec(0x03, 1, 1, 1, 0, 3, 0),
                                       vec(0x05, 1, 1, 1, 0, 3, 0),
                                       vec(0x06, 1, 1, 1, 0, 3, 0),
                                       vec(0x07, 1, 1, 1, 0, 3, 0),
                                       vec(0x0A, 1, 1, 1, 0, 3, 0)};
  for (uint32_t syllable : slot2) EXPECT_FAULT(core.one(B(0, 0, syllable)), Fault::kIllegal, 2);
  EXPECT_EQ(core.one(B(0, 0, vec(0x04, 1, 1, 1, 0, 3, 0))).fault, Fault::kNone);
  EXPECT_EQ(core.one(B(0, 0, vec(0x09, 1, 1, 1, 0, 3, 0))).fault, Fault::kNone);
  for (unsigned op = 0x05; op < 0x40; ++op) EXPECT_FAULT(core.one(B(0, 0, 0, op << 26)), Fault::kIllegal, 3);
  EXPECT_FAULT(core.one(B(0, 0, 0, 0x04u << 26)), Fault::kCommand, 3);
  EXPECT_EQ(core.one(B(0, 0, 0, 0)).fault, Fault::kNone);
}

// Properties over random bundles: precise faults and exact write lists
struct Snapshot {
  std::vector<uint32_t> sregs;
  std::vector<Vec> vregs;
  std::vector<uint64_t> mregs;
  std::vector<uint64_t> contexts;
  std::vector<uint8_t> dmem;
  uint16_t exec = 0;
  unsigned loop_depth = 0;
  std::vector<uint32_t> loops;
  uint32_t db_h2c = 0;
  uint32_t db_c2h = 0;
  uint16_t pc = 0;

  explicit Snapshot(const Model& model, uint32_t dmem_bytes) {
    for (unsigned idx = 0; idx < 32; ++idx) sregs.push_back(model.sreg(idx));
    for (unsigned idx = 0; idx < 32; ++idx) vregs.push_back(model.vreg(idx));
    for (unsigned idx = 0; idx < 8; ++idx) mregs.push_back(model.mreg(idx));
    for (unsigned ctx = 0; ctx < 4; ++ctx) {
      for (unsigned index = 0; index < 16; ++index) contexts.push_back(model.crc_ctx(ctx, index));
    }
    dmem.resize(dmem_bytes);
    model.read_dmem(0, dmem.data(), dmem_bytes);
    exec = model.exec();
    loop_depth = model.loop_depth();
    for (unsigned level = 0; level < 2; ++level) {
      const bmt::LoopEntry entry = model.loop(level);
      loops.insert(loops.end(), {entry.start, entry.end, entry.count});
    }
    db_h2c = model.db_h2c();
    db_c2h = model.db_c2h();
    pc = model.pc();
  }

  bool operator==(const Snapshot& other) const {
    return sregs == other.sregs && vregs == other.vregs && mregs == other.mregs && contexts == other.contexts &&
           dmem == other.dmem && exec == other.exec && loop_depth == other.loop_depth && loops == other.loops &&
           db_h2c == other.db_h2c && db_c2h == other.db_c2h && pc == other.pc;
  }
};

TEST(random_bundle_properties) {
  constexpr uint32_t kSmallMemory = 4096;
  Core core(kSmallMemory);
  std::mt19937 rng(11);
  auto small_op = [&](unsigned limit) { return unsigned(rng() % limit); };
  unsigned faults = 0;
  unsigned commits = 0;
  for (unsigned round = 0; round < 3000; ++round) {
    // Seed registers so that addresses often fall inside the small memory
    if (round % 50 == 0) {
      core.model.reset();
      for (unsigned idx = 1; idx < 32; ++idx) core.model.set_sreg(idx, rng() % 3 ? rng() % kSmallMemory : rng());
      for (unsigned idx = 0; idx < 32; ++idx) {
        Vec value{};
        for (unsigned lane = 0; lane < 16; ++lane) set_lane(value, lane, rng() % 2 ? rng() % 256 * 4 : rng());
        core.model.set_vreg(idx, value);
      }
      for (unsigned idx = 1; idx < 8; ++idx) core.model.set_mreg(idx, (uint64_t(rng()) << 32) | rng());
      for (unsigned ctx = 0; ctx < 4; ++ctx) {
        core.model.set_sreg(20, ctx == 0 ? 0x120 : ctx == 1 ? 0x140 : rng() % 80);
        core.model.set_sreg(21, 0);
        core.one(B(0, 0, 0, cctx(ctx, 0, 20, 21)));
      }
      core.model.set_exec(uint16_t(rng() % 4 ? 0xFFFF : rng()));
    }
    Bundle bundle{};
    for (unsigned slot = 0; slot < 4; ++slot) {
      if (rng() % 3 == 0) continue;
      const unsigned op = slot == 0 ? small_op(0x27) : slot == 1 ? small_op(0x10) : slot == 2 ? small_op(0x10)
                                                                                                : small_op(5);
      bundle[slot] = (op << 26) | (rng() & 0x03FFFFFFu);
    }
    const uint16_t pc = uint16_t(rng() % 4096);
    core.model.write_imem(pc, bundle);
    core.model.set_pc(pc);
    const Snapshot before(core.model, kSmallMemory);
    const StepResult result = core.model.step();
    const Snapshot after(core.model, kSmallMemory);
    if (result.fault != Fault::kNone) {
      ++faults;
      EXPECT(before == after);
      EXPECT(result.writes.empty() && result.next_pc == pc && !result.halt && result.db_set == 0);
      continue;
    }
    ++commits;
    EXPECT_EQ(after.pc, result.next_pc);

    // Every reported write landed, once, and nothing else changed
    Snapshot expected = before;
    std::vector<std::string> seen;
    for (const RegWrite& write : result.writes) {
      const std::string key = std::to_string(int(write.kind)) + ":" + std::to_string(write.idx);
      EXPECT(std::find(seen.begin(), seen.end(), key) == seen.end());
      seen.push_back(key);
      if (write.kind == RegWrite::Kind::kScalar) {
        EXPECT(write.idx != 0);
        expected.sregs[write.idx] = write.scalar;
      } else if (write.kind == RegWrite::Kind::kVector) {
        expected.vregs[write.idx] = write.vec;
      } else {
        EXPECT(write.idx != 0);
        expected.mregs[write.idx] = write.mask;
      }
    }
    EXPECT(expected.sregs == after.sregs && expected.vregs == after.vregs && expected.mregs == after.mregs);
    const unsigned op1 = bundle[1] >> 26;
    const bool stores = op1 == kSb || op1 == kSh || op1 == kSw || op1 == kVst || op1 == kVsts || op1 == kVins;
    if (!stores) EXPECT(before.dmem == after.dmem);
    if ((bundle[3] >> 26) != 0x02) EXPECT(before.contexts == after.contexts);
    if (core.model.loop_depth() > 0) core.model.reset();
  }
  EXPECT(faults > 300 && commits > 300);
}


// Packet port: frames with a good FCS, queue syllables and the egress frames they make
bmt::IngressFrame good_frame(size_t length, uint8_t seed, uint64_t meta = 0) {
  bmt::IngressFrame frame;
  for (size_t index = 0; index + 4 < length; ++index) {
    frame.bytes.push_back(static_cast<uint8_t>(seed + 7 * index));
  }
  const uint32_t fcs = static_cast<uint32_t>(crc32(0, frame.bytes.data(), static_cast<uInt>(frame.bytes.size())));
  for (unsigned byte = 0; byte < 4; ++byte) frame.bytes.push_back(static_cast<uint8_t>(fcs >> (8 * byte)));
  frame.meta = meta;
  return frame;
}

uint32_t queue(unsigned op, unsigned vd, unsigned va, unsigned vb, unsigned mk, unsigned half = 0) {
  return (op << 26) | (vd << 21) | (va << 16) | (vb << 11) | (mk << 8) | half;
}

uint32_t lane_of(const Model& model, unsigned vreg, unsigned lane) { return bmt::get_lane(model.vreg(vreg), lane); }

TEST(packet_placement) {
  Core core;
  auto& port = core.model.packet_queue();
  constexpr uint32_t kBase = 131072;

  // Skew 64 x ((k / 8) mod 2) + 8 x (k mod 8) past a 128-byte boundary
  const size_t lengths[] = {60, 129, 64, 65, 1518, 61, 200, 128, 9216, 100};
  uint32_t expect = kBase;
  for (unsigned k = 0; k < 10; ++k) {
    EXPECT_EQ(port.next_start(), expect);
    EXPECT(port.arrive(good_frame(lengths[k], uint8_t(k)), 10 + k).empty());
    port.finish(10 + k);
    const uint32_t end = expect + uint32_t(lengths[k]);
    expect = ((end + 127) & ~127u) + 64 * (((k + 1) / 8) % 2) + 8 * ((k + 1) % 8);
  }

  // Every word holding a kept byte is written, the rest of the last word as zero
  const bmt::IngressFrame second = good_frame(129, 1);
  const uint32_t start1 = kBase + 128 + 8;
  EXPECT_EQ(core.peek(kBase + 1), 7);
  EXPECT_EQ(core.peek(start1 + 128), second.bytes[128]);
  EXPECT_EQ(core.peek(start1 + 129) | core.peek(start1 + 130) | core.peek(start1 + 131), 0);

  // No wrap: a start with fewer than 9,216 bytes to the end goes to the base plus skew
  Core wrap;
  auto& ring = wrap.model.packet_queue();
  unsigned k = 0;
  uint32_t previous = 0;
  while (k < 40 && ring.next_start() >= previous) {
    previous = ring.next_start();
    EXPECT(ring.arrive(good_frame(9000, uint8_t(k)), k).empty());
    ring.finish(k);
    ++k;
  }
  EXPECT(k > 8 && k < 40);
  EXPECT(((previous + 9000 + 127) & ~127u) + 64 * ((k / 8) % 2) + 8 * (k % 8) + 9216 > 262144);
  EXPECT_EQ(ring.next_start(), kBase + 64 * ((k / 8) % 2) + 8 * (k % 8));

  // Refused while the ring space is held: the frame at the base is not released
  EXPECT(!ring.arrive(good_frame(60, 1), 100).empty());
}

TEST(packet_status_and_rx) {
  Core core;
  auto& port = core.model.packet_queue();
  bmt::IngressFrame bad = good_frame(100, 3, 0x1122334455667788ull);
  bad.bytes[10] ^= 1;
  bmt::IngressFrame upstream = good_frame(64, 4, 0xFFull);
  upstream.error = true;
  bmt::IngressFrame longest = good_frame(9300, 5);
  port.arrive(bad, 1);
  port.finish(2);
  port.arrive(upstream, 3);
  port.finish(3);
  port.arrive(longest, 4);

  // rxpop with three frames and four active lanes, lane 2 masked off
  core.model.set_mreg(1, 0x0000000000001011ull | (1ull << 12));
  core.one(B(0, queue(0x10, 2, 0, 0, 1)));
  EXPECT_EQ(lane_of(core.model, 2, 0), 0x80000000u | 131072u);
  EXPECT_EQ(lane_of(core.model, 2, 1), 0x80000000u | (1u << 18) | (131072u + 128 + 8));
  EXPECT_EQ(lane_of(core.model, 2, 3), 0x80000000u | (2u << 18) | (131072u + 256 + 16));
  core.model.set_mreg(2, 0x1);
  core.one(B(0, queue(0x10, 3, 0, 0, 2)));
  EXPECT_EQ(lane_of(core.model, 3, 0), 0u);

  // Status words: length, FCS_BAD, UPSTREAM, TRUNCATED, number, tlast
  core.one(B(0, queue(0x11, 4, 2, 0, 0)));
  EXPECT_EQ(lane_of(core.model, 4, 0), 0x80000000u | 100 | (1u << 14));
  EXPECT_EQ(lane_of(core.model, 4, 1), 0x80000000u | (1u << 18) | 64 | (1u << 15));
  EXPECT_EQ(lane_of(core.model, 4, 3), (2u << 18));
  port.finish(5);
  core.one(B(0, queue(0x11, 4, 2, 0, 0)));
  EXPECT_EQ(lane_of(core.model, 4, 3), 0x80000000u | (2u << 18) | 9216 | (1u << 16));

  // Metadata halves; bit 0 reads as zero for a one-beat frame
  core.one(B(0, queue(0x12, 5, 2, 0, 0, 1)));
  EXPECT_EQ(lane_of(core.model, 5, 0), 0x11223344u);
  core.one(B(0, queue(0x12, 5, 2, 0, 0, 0)));
  EXPECT_EQ(lane_of(core.model, 5, 0), 0x55667788u);
  EXPECT_EQ(lane_of(core.model, 5, 1), 0xFEu);
}

TEST(packet_egress) {
  Core core;
  auto& port = core.model.packet_queue();
  port.arrive(good_frame(200, 9, 0xABCDull), 1);
  port.finish(2);
  bmt::IngressFrame bad = good_frame(80, 10);
  bad.error = true;
  port.arrive(bad, 3);
  port.finish(4);
  const uint32_t start0 = 131072;
  const uint32_t start1 = 131072 + 256 + 8;
  std::vector<uint8_t> header = {0xDE, 0xAD, 0xBE, 0xEF, 0x01};
  core.poke(0x100, header);

  // Lane 0: end kind 1 from byte 14, staged header first, FCS appended, release
  // Lane 1: frame 1 whole (kind 2) with staged metadata, no FCS
  // Lane 2: kind 0, 10 bytes of frame 0, staged segment second, FCS of a good frame
  // Lane 3: kind 3 without a segment, a drop
  Vec a{}, b{}, seg{}, meta_lo{}, meta_hi{};
  bmt::set_lane(seg, 0, 0x100 | (5u << 18));
  bmt::set_lane(seg, 2, 0x100 | (2u << 18));
  bmt::set_lane(meta_lo, 1, 0x12345678);
  bmt::set_lane(meta_hi, 1, 0x9ABCDEF0);
  bmt::set_lane(a, 0, (start0 + 14) | (0u << 18) | (1u << 26) | (1u << 28) | (1u << 31));
  bmt::set_lane(b, 0, 1u << 14);
  bmt::set_lane(a, 1, start1 | (1u << 18) | (2u << 26) | (1u << 30));
  bmt::set_lane(a, 2, start0 | (0u << 18) | (0u << 26) | (1u << 28) | (1u << 31));
  bmt::set_lane(b, 2, 10);
  bmt::set_lane(a, 3, (1u << 18) | (3u << 26) | (1u << 29));
  core.model.set_vreg(1, seg);
  core.model.set_vreg(2, meta_lo);
  core.model.set_vreg(3, meta_hi);
  core.model.set_vreg(4, a);
  core.model.set_vreg(5, b);
  core.one(B(0, queue(0x13, 0, 1, 0, 0)));
  core.one(B(0, queue(0x14, 0, 2, 3, 0)));
  core.model.set_mreg(1, 0x1111);
  core.one(B(0, queue(0x15, 0, 4, 5, 1)));

  EXPECT_EQ(port.egress.size(), 3);
  if (port.egress.size() != 3) return;
  std::vector<uint8_t> ring(200);
  core.model.read_dmem(start0, ring.data(), ring.size());
  std::vector<uint8_t> first = header;
  first.insert(first.end(), ring.begin() + 14, ring.end() - 4);
  const uint32_t fcs = static_cast<uint32_t>(crc32(0, first.data(), static_cast<uInt>(first.size())));
  for (unsigned byte = 0; byte < 4; ++byte) first.push_back(static_cast<uint8_t>(fcs >> (8 * byte)));
  EXPECT(port.egress[0].bytes == first);
  EXPECT_EQ(port.egress[0].meta, 0xABCD);
  EXPECT(!port.egress[0].error);

  EXPECT_EQ(port.egress[1].bytes.size(), 80);
  EXPECT_EQ(port.egress[1].meta, 0x9ABCDEF012345678ull);
  EXPECT(port.egress[1].error);

  std::vector<uint8_t> third(ring.begin(), ring.begin() + 10);
  third.push_back(0xDE);
  third.push_back(0xAD);
  const uint32_t third_fcs = static_cast<uint32_t>(crc32(0, third.data(), static_cast<uInt>(third.size())));
  EXPECT_EQ(port.egress[2].bytes.size(), 16);
  EXPECT_EQ(port.egress[2].bytes[12] | port.egress[2].bytes[13] << 8 | port.egress[2].bytes[14] << 16 |
                uint32_t(port.egress[2].bytes[15]) << 24,
            third_fcs);

  // The drop released frames 0 and 1; a status read returns zero once that is certain
  EXPECT_EQ(port.frames_held(), 0);

  // A bad frame's appended FCS is inverted
  const uint32_t start2 = port.next_start();
  port.arrive(bad, 10);
  port.finish(11);
  Vec a2{};
  bmt::set_lane(a2, 0, start2 | (2u << 18) | (2u << 26) | (1u << 28));
  core.model.set_vreg(6, a2);
  core.model.set_mreg(2, 0x1);
  core.one(B(0, queue(0x15, 0, 6, 5, 2)));
  EXPECT_EQ(port.egress.size(), 4);
  if (port.egress.size() != 4) return;
  const auto& sent = port.egress[3].bytes;
  EXPECT_EQ(sent.size(), 84);
  const uint32_t body = static_cast<uint32_t>(crc32(0, sent.data(), static_cast<uInt>(sent.size() - 4)));
  const uint32_t appended = sent[sent.size() - 4] | sent[sent.size() - 3] << 8 | sent[sent.size() - 2] << 16 |
                            uint32_t(sent[sent.size() - 1]) << 24;
  EXPECT_EQ(appended, ~body);
  EXPECT(port.egress[3].error);
}


// An empty second segment: the other segment alone, with zlib's FCS when asked
TEST(packet_egress_empty_segment) {
  Core core;
  auto& port = core.model.packet_queue();
  const size_t lengths[] = {68, 132, 64, 128};
  uint32_t starts[4];
  for (unsigned k = 0; k < 4; ++k) {
    starts[k] = port.next_start();
    port.arrive(good_frame(lengths[k], uint8_t(20 + k), 0x100 * (k + 1)), 1 + k);
    port.finish(1 + k);
  }
  std::vector<uint8_t> staged(128);
  for (unsigned index = 0; index < staged.size(); ++index) staged[index] = static_cast<uint8_t>(3 * index + 1);
  core.poke(0x201, staged);

  // Lanes 0 and 1: end kind 1 with an empty staged segment second, FCS on lane 1
  // Lanes 2 and 3: staged segments of 64 and 128 bytes first, ring end kind 0 of length 0, FCS on lane 2
  Vec a{}, b{}, seg{};
  for (unsigned lane = 0; lane < 4; ++lane) {
    const bool fcs = lane == 1 || lane == 2;
    const uint32_t kind = lane < 2 ? 1u : 0u;
    bmt::set_lane(a, lane, starts[lane] | (lane << 18) | (kind << 26) | (fcs ? 1u << 28 : 0) | (1u << 29) | (1u << 31));
    bmt::set_lane(b, lane, lane < 2 ? 0 : 1u << 14);
    bmt::set_lane(seg, lane, lane < 2 ? 0x6000 : 0x201 | (uint32_t(lengths[lane]) << 18));
  }
  core.model.set_vreg(1, seg);
  core.model.set_vreg(4, a);
  core.model.set_vreg(5, b);
  core.model.set_mreg(1, 0x1111);
  core.one(B(0, queue(0x13, 0, 1, 0, 1)));
  core.one(B(0, queue(0x15, 0, 4, 5, 1)));

  EXPECT_EQ(port.egress.size(), 4);
  if (port.egress.size() != 4) return;
  for (unsigned lane = 0; lane < 4; ++lane) {
    std::vector<uint8_t> expect;
    if (lane < 2) {
      expect.resize(lengths[lane] - 4);
      core.model.read_dmem(starts[lane], expect.data(), expect.size());
    } else {
      expect.assign(staged.begin(), staged.begin() + static_cast<long>(lengths[lane]));
    }
    if (lane == 1 || lane == 2) {
      const uint32_t fcs = static_cast<uint32_t>(crc32(0, expect.data(), static_cast<uInt>(expect.size())));
      for (unsigned byte = 0; byte < 4; ++byte) expect.push_back(static_cast<uint8_t>(fcs >> (8 * byte)));
    }
    EXPECT(port.egress[lane].bytes == expect);
    EXPECT_EQ(port.egress[lane].meta, 0x100u * (lane + 1));
    EXPECT(!port.egress[lane].error);
  }
  EXPECT_EQ(port.frames_held(), 0);
}

// The rx window: answers allowed by the arrival times inside it pass, others leave a note
TEST(packet_window) {
  Core core;
  auto& port = core.model.packet_queue();
  for (unsigned k = 0; k < 3; ++k) {
    port.arrive(good_frame(100, uint8_t(k)), 10 * (k + 1));
    port.finish(10 * (k + 1) + 1);
  }
  auto popped = [&](unsigned frames, uint64_t earliest, uint64_t latest) {
    bmt::RxWindow window;
    window.valid = true;
    window.earliest = earliest;
    window.latest = latest;
    for (unsigned lane = 0; lane < frames; ++lane) bmt::set_lane(window.design, lane, 0x80000000u);
    port.set_window(window);
    port.note.clear();
    core.model.set_pc(0);
    core.model.write_imem(0, B(0, queue(0x10, 1, 0, 0, 0)));
    core.model.step();
    return port.note.empty();
  };

  // Frames taken at 10, 20 and 30: a window from 15 to 25 allows one or two,
  // and of the one left, two cannot be popped (the model then pops what is left)
  EXPECT(popped(2, 15, 25));
  EXPECT_EQ(lane_of(core.model, 1, 1), 0x80000000u | (1u << 18) | (131072u + 128 + 8));
  EXPECT(!popped(2, 35, 40));
  EXPECT(popped(0, 35, 40));

  // A frame taken before the window's start must be popped
  port.arrive(good_frame(100, 3), 50);
  EXPECT(!popped(0, 60, 70));

  // Status inside the window: before or after tlast passes, a made-up word fails
  bmt::RxWindow window;
  window.valid = true;
  window.earliest = 5;
  window.latest = 15;
  Vec named{};
  bmt::set_lane(named, 0, 0x80000000u | 131072u);
  core.model.set_vreg(2, named);
  for (uint32_t answer : {0x00000000u, 0x80000000u | 100u, 0x80000000u | 99u}) {
    bmt::set_lane(window.design, 0, answer);
    port.set_window(window);
    port.note.clear();
    core.model.set_pc(0);
    core.model.write_imem(0, B(0, queue(0x11, 3, 2, 0, 1)));
    core.model.set_mreg(1, 0x1);
    core.model.step();
    EXPECT_EQ(port.note.empty(), answer != (0x80000000u | 99u));
  }
}

}  // namespace

// DMA commands: effects at issue, statuses from injected responses, faults
uint32_t dma_block(unsigned op, unsigned tag, unsigned ra, unsigned rb, unsigned rc) {
  return (op << 26) | (ra << 16) | (rb << 11) | (rc << 6) | tag;
}
uint32_t dma_table(unsigned op, unsigned tag, unsigned ra, unsigned va, unsigned vb, unsigned mk) {
  return (op << 26) | (ra << 16) | (va << 11) | (vb << 6) | (mk << 3) | tag;
}
uint32_t dmwait(unsigned rd, unsigned tag) { return (0x1Cu << 26) | (rd << 21) | tag; }

TEST(dma_block_commands) {
  Core core;
  std::vector<uint8_t> host(300);
  for (size_t index = 0; index < host.size(); ++index) host[index] = uint8_t(index * 7 + 1);
  core.model.write_host(0x1FFFFFFF0ull, host.data(), host.size());
  core.model.set_sreg(2, 0xFFFFFFF0u);
  core.model.set_sreg(3, 1);
  core.model.set_sreg(4, 0x1003);
  core.model.set_sreg(5, 300);
  StepResult read = core.one(B(0, dma_block(0x18, 3, 2, 4, 5)));
  EXPECT_EQ(read.fault, Fault::kNone);
  EXPECT(read.writes.empty());
  EXPECT_EQ(core.peek(0x1003), 1);
  EXPECT_EQ(core.peek(0x1003 + 299), uint8_t(299 * 7 + 1));
  EXPECT_EQ(core.peek(0x1003 + 300), 0);
  core.model.set_sreg(2, 0x40);
  core.model.set_sreg(3, 0x20);
  StepResult write = core.one(B(0, dma_block(0x19, 4, 2, 4, 5)));
  EXPECT_EQ(write.fault, Fault::kNone);
  EXPECT_EQ(core.model.read_host(0x2000000040ull), 1);
  EXPECT_EQ(core.model.read_host(0x2000000040ull + 299), uint8_t(299 * 7 + 1));
  EXPECT_EQ(core.model.read_host(0x2000000040ull + 300), 0);
  StepResult wait = core.one(B(0, dmwait(9, 4)));
  EXPECT_EQ(wait.writes.size(), 1);
  EXPECT_EQ(wait.writes[0].idx, 9);
  EXPECT_EQ(wait.writes[0].scalar, 0);
  EXPECT_EQ(core.one(B(0, dmwait(0, 4))).writes.size(), 0);
  StepResult conflict = core.one(B(alu(0, 9, 1, 1), dmwait(9, 4)));
  EXPECT_FAULT(conflict, Fault::kConflict, 0);
}

TEST(dma_error_responses) {
  Core core;
  core.model.set_dma_response([](uint64_t addr, bool write) -> uint8_t {
    if (!write && addr == 0x100000040ull) return 2;
    if (!write && addr == 0x100000080ull) return 3;
    if (write && addr == 0x300000400ull) return 3;
    return 0;
  });
  std::vector<uint8_t> host(256, 0xAB);
  core.model.write_host(0x100000000ull, host.data(), host.size());
  core.poke(0x2000, std::vector<uint8_t>(256, 0x11));
  core.model.set_sreg(2, 0);
  core.model.set_sreg(3, 1);
  core.model.set_sreg(4, 0x2000);
  core.model.set_sreg(5, 0x60);
  core.one(B(0, dma_block(0x18, 1, 2, 4, 5)));
  EXPECT_EQ(core.peek(0x203F), 0xAB);
  EXPECT_EQ(core.peek(0x2040), 0x11);
  EXPECT_EQ(core.peek(0x205F), 0x11);
  EXPECT_EQ(core.one(B(0, dmwait(6, 1))).writes[0].scalar, 1);
  EXPECT(core.model.dma_error_raised());
  core.model.clear_dma_error();
  core.model.set_sreg(5, 0xC0);
  core.one(B(0, dma_block(0x18, 1, 2, 4, 5)));
  EXPECT_EQ(core.one(B(0, dmwait(6, 1))).writes[0].scalar, 3);
  core.model.set_sreg(2, 0x3F0);
  core.model.set_sreg(3, 3);
  core.model.set_sreg(5, 0x20);
  core.one(B(0, dma_block(0x19, 2, 2, 4, 5)));
  EXPECT_EQ(core.one(B(0, dmwait(6, 2))).writes[0].scalar, 2);
  EXPECT(core.model.host_defined(0x3000003FFull));
  EXPECT(!core.model.host_defined(0x300000400ull));
  core.model.set_sreg(5, 0x10);
  core.one(B(0, dma_block(0x19, 2, 2, 4, 5)));
  EXPECT_EQ(core.one(B(0, dmwait(6, 2))).writes[0].scalar, 0);
  core.model.reset();
  EXPECT_EQ(core.model.dma_status(1), 0);
  EXPECT_EQ(core.model.read_host(0x100000000ull), 0xAB);
}

TEST(dma_table_lanes) {
  Core core;
  std::vector<uint8_t> host(0x10000);
  for (size_t index = 0; index < host.size(); ++index) host[index] = uint8_t(index ^ (index >> 8));
  core.model.write_host(0x500000000ull, host.data(), host.size());
  Vec offsets{};
  Vec locals{};
  for (unsigned lane = 0; lane < 16; ++lane) {
    bmt::set_lane(offsets, lane, lane * 4096 + 4040 + lane);
    bmt::set_lane(locals, lane, 0x8000 + lane * 128 + 1);
  }
  core.model.set_vreg(1, offsets);
  core.model.set_vreg(2, locals);
  core.model.set_sreg(2, 0);
  core.model.set_sreg(3, 5);
  core.model.set_mreg(1, 0x0F0F0F0F0F0F0F0Full);
  core.model.set_exec(0x7FFF);
  EXPECT_EQ(core.one(B(0, dma_table(0x1A, 0, 2, 1, 2, 1))).fault, Fault::kNone);
  for (unsigned lane = 0; lane < 16; ++lane) {
    bool active = lane % 2 == 0 && lane != 15;
    uint32_t source = lane * 4096 + 4040 + lane;
    EXPECT_EQ(core.peek(0x8000 + lane * 128 + 1), active ? host[source] : 0);
    EXPECT_EQ(core.peek(0x8000 + lane * 128 + 64), active ? host[source + 63] : 0);
  }
  core.model.set_exec(0xFFFF);
  for (unsigned lane = 0; lane < 16; ++lane) bmt::set_lane(offsets, lane, lane * 64);
  core.model.set_vreg(1, offsets);
  bmt::set_lane(locals, 15, 0x40000 - 63);
  core.model.set_vreg(2, locals);
  EXPECT_FAULT(core.one(B(0, dma_table(0x1B, 0, 2, 1, 2, 0))), Fault::kRange, 1);
  bmt::set_lane(locals, 15, 0x40000 - 64);
  core.model.set_vreg(2, locals);
  EXPECT_EQ(core.one(B(0, dma_table(0x1B, 0, 2, 1, 2, 0))).fault, Fault::kNone);
  EXPECT_EQ(core.model.read_host(0x500000000ull + 15 * 64), core.peek(0x40000 - 64));
}

TEST(dma_faults) {
  Core core;
  const uint32_t read = dma_block(0x18, 0, 2, 4, 5);
  core.model.set_sreg(2, 0xFFFFFF00u);
  core.model.set_sreg(3, 0xFFFFFFFFu);
  core.model.set_sreg(4, 0x100);
  core.model.set_sreg(5, 256);
  EXPECT_EQ(core.one(B(0, read)).fault, Fault::kNone);
  core.model.set_sreg(5, 257);
  EXPECT_FAULT(core.one(B(0, read)), Fault::kCommand, 1);
  core.model.set_sreg(2, 0);
  core.model.set_sreg(5, 65536);
  EXPECT_FAULT(core.one(B(0, read)), Fault::kCommand, 1);
  core.model.set_sreg(5, 65535);
  core.model.set_sreg(4, 0x40000 - 65535);
  EXPECT_EQ(core.one(B(0, read)).fault, Fault::kNone);
  core.model.set_sreg(4, 0x40000 - 65534);
  EXPECT_FAULT(core.one(B(0, read)), Fault::kRange, 1);
  core.model.set_sreg(5, 0x20000);
  EXPECT_FAULT(core.one(B(0, read)), Fault::kCommand, 1);
  EXPECT_FAULT(core.one(B(0, dma_block(0x19, 0, 31, 4, 0))), Fault::kCommand, 1);
  EXPECT_FAULT(core.one(B(0, dma_table(0x1A, 0, 31, 1, 2, 0))), Fault::kCommand, 1);
  EXPECT_EQ(core.one(B(0, dmwait(1, 0))).fault, Fault::kNone);

  // One lane past the top of the host space, then masked off
  Vec offsets{};
  Vec locals{};
  bmt::set_lane(offsets, 9, 0xC1);
  bmt::set_lane(locals, 4, 0x3FFFF);
  core.model.set_vreg(1, offsets);
  core.model.set_vreg(2, locals);
  core.model.set_sreg(2, 0xFFFFFF00u);
  EXPECT_FAULT(core.one(B(0, dma_table(0x1A, 0, 2, 1, 2, 0))), Fault::kCommand, 1);
  core.model.set_mreg(3, ~(uint64_t{1} << 36));
  EXPECT_FAULT(core.one(B(0, dma_table(0x1A, 0, 2, 1, 2, 3))), Fault::kRange, 1);
  core.model.set_mreg(3, ~((uint64_t{1} << 36) | (uint64_t{1} << 16)));
  EXPECT_EQ(core.one(B(0, dma_table(0x1A, 0, 2, 1, 2, 3))).fault, Fault::kNone);
  for (unsigned op = 0x1D; op <= 0x1F; ++op) EXPECT_FAULT(core.one(B(0, op << 26)), Fault::kIllegal, 1);
}

int main() {
  std::printf("Running %zu model self-tests\n", registry().size());
  unsigned failed = 0;
  for (const TestCase& test : registry()) {
    g_failure.clear();
    g_checks = 0;
    try {
      test.body();
    } catch (const std::exception& error) {
      if (g_failure.empty()) g_failure = std::string("exception: ") + error.what();
    }
    if (g_failure.empty() && g_checks == 0) g_failure = "no check was made";
    if (g_failure.empty()) {
      std::printf("PASS %s\n", test.name);
    } else {
      std::printf("FAIL %s: %s\n", test.name, g_failure.c_str());
      ++failed;
    }
    std::fflush(stdout);
  }
  std::printf("model: %zu passed, %u failed\n", registry().size() - failed, failed);
  return 0;
}
