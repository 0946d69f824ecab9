// Top-level testbench

#include "bmt_testbench.h"

#include "bmt_dma_host.h"

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <iostream>
#include <iterator>
#include <sstream>

namespace bmt_tb {

std::string hex(uint64_t value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%0*llx", digits, static_cast<unsigned long long>(value));
  return text;
}

uint64_t parse_number(const std::string& text) {
  try {
    size_t used = 0;
    uint64_t value = std::stoull(text, &used, 0);
    if (used == text.size()) return value;
  } catch (const std::exception&) {
  }
  fail("testbench: cannot read '" + text + "' as a number");
}

std::vector<std::string> Program::directive(const std::string& name) const {
  auto it = directives.find(name);
  return it == directives.end() ? std::vector<std::string>{} : it->second;
}

uint64_t Program::number(const std::string& name, uint64_t fallback) const {
  auto words = directive(name);
  return words.empty() ? fallback : parse_number(words[0]);
}

// Read bundle hex lines and ";!" directives of the source
Program load_program_files(const std::string& hex_path, const std::string& source_path) {
  Program program;
  if (!hex_path.empty()) {
    std::ifstream hex_file(hex_path);
    check(hex_file.good(), "cannot open program " + hex_path);
    std::string line;
    while (std::getline(hex_file, line)) {
      line.erase(std::remove_if(line.begin(), line.end(), ::isspace), line.end());
      if (line.empty()) continue;
      check(line.size() == 32, "program " + hex_path + ": bundle line is not 32 hex digits: " + line);
      bmt::Bundle bundle{};
      for (unsigned slot = 0; slot < 4; ++slot) {
        bundle[slot] = static_cast<uint32_t>(std::stoul(line.substr(24 - 8 * slot, 8), nullptr, 16));
      }
      program.bundles.push_back(bundle);
    }
    check(!program.bundles.empty(), "program " + hex_path + " holds no bundle");
  }
  if (source_path.empty()) return program;

  std::ifstream source(source_path);
  check(source.good(), "cannot open source " + source_path);
  std::string line;
  while (std::getline(source, line)) {
    auto start = line.find_first_not_of(" \t");
    if (start == std::string::npos || line.compare(start, 2, ";!") != 0) continue;
    std::istringstream words(line.substr(start + 2));
    std::string name;
    words >> name;
    std::vector<std::string> args;
    std::string word;
    while (words >> word) args.push_back(word);
    if (name == "data" || name == "check") {
      check(args.size() >= 2, source_path + ": ;! " + name + " needs an address and a length");
      Program::Region region;
      region.addr = static_cast<uint32_t>(parse_number(args[0]));
      region.len = static_cast<uint32_t>(parse_number(args[1]));
      region.fill = args.size() > 2 ? args[2] : "random";
      (name == "data" ? program.data : program.checks).push_back(region);
    } else if (name == "expect") {
      check(!args.empty(), source_path + ": ;! expect needs halt or fault");
      program.expect = args[0];
      if (args[0] == "fault") {
        check(args.size() == 3, source_path + ": ;! expect fault needs a cause and a slot");
        program.expect_cause = fault_code(args[1]);
        program.expect_slot = static_cast<unsigned>(parse_number(args[2]));
      } else {
        check(args[0] == "halt" || args[0] == "none", source_path + ": unknown expectation " + args[0]);
      }
    }
    program.directives.emplace(name, args);
  }
  return program;
}

std::vector<uint64_t> bytes_to_words(const std::vector<uint8_t>& bytes) {
  std::vector<uint64_t> words((bytes.size() + 7) / 8);
  for (size_t index = 0; index < bytes.size(); ++index) {
    words[index / 8] |= uint64_t(bytes[index]) << (8 * (index % 8));
  }
  return words;
}

std::vector<uint8_t> words_to_bytes(const std::vector<uint64_t>& words) {
  std::vector<uint8_t> bytes(8 * words.size());
  for (size_t index = 0; index < bytes.size(); ++index) {
    bytes[index] = static_cast<uint8_t>(words[index / 8] >> (8 * (index % 8)));
  }
  return bytes;
}

// Bundle p goes to bytes 16p to 16p+15 with syllable 0 lowest
std::vector<uint64_t> bundle_words(const std::vector<bmt::Bundle>& bundles) {
  std::vector<uint64_t> words;
  for (const auto& bundle : bundles) {
    words.push_back(uint64_t(bundle[0]) | uint64_t(bundle[1]) << 32);
    words.push_back(uint64_t(bundle[2]) | uint64_t(bundle[3]) << 32);
  }
  return words;
}

namespace {

bmt::Config model_config() {
  bmt::Config config;
  config.dmem_bytes = kDmemBytes;
  config.lookaside = kLookasideBuild;
  return config;
}

Backpressure backpressure_level(unsigned level) {
  Backpressure bp;
  if (level == 0) {
    bp.valid_gap_pct = 0;
    bp.ready_pct = 100;
  } else if (level == 1) {
    bp.valid_gap_pct = 20;
    bp.max_gap = 3;
    bp.ready_pct = 70;
  } else {
    bp.valid_gap_pct = 50;
    bp.max_gap = 8;
    bp.ready_pct = 30;
  }
  return bp;
}

}  // namespace

Testbench::Testbench(const Options& opts)
    : model(model_config()),
      lockstep(model),
      rng(opts.seed * 0x9E3779B97F4A7C15ull + 1),
      host(rng),
      mem(rng),
      streams(rng),
      options(opts),
      watchdog(opts.watchdog) {
  sim_.reset(new SimAdapter({}, static_cast<uint32_t>(opts.seed)));
  host.backpressure = backpressure_level(opts.backpressure);
  model.set_dma_response([this](uint64_t addr, bool write) {
    return write ? mem.write_response(addr) : mem.read_response(addr);
  });
  streams.model = &model;
  streams.checker_held_from = [this] { return lockstep.held_from(); };
  trace_events().clear();
}

Testbench::~Testbench() {
  if (sim_) sim_->finish();
}

void Testbench::set_rst_n(bool level) {
  if (!level) {
    host.reset();
    mem.reset();
    if (rst_n_) streams.peer_reset();
    running_ = false;
  }
  if (level && !rst_n_) since_release_ = 0;
  rst_n_ = level;
}

void Testbench::block_reset(unsigned cycles) {
  set_rst_n(false);
  tick(cycles);
  set_rst_n(true);
  tick(4);
}

// No ready and no valid while rst_n is low and for two cycles after
void Testbench::check_quiet() {
  std::string when = " during reset at cycle " + std::to_string(cycle_);
  check(!out.host_awready && !out.host_wready && !out.host_arready, "host ready high" + when);
  check(!out.host_bvalid && !out.host_rvalid, "host bvalid or rvalid high" + when);
  check(!out.mem_awvalid && !out.mem_wvalid && !out.mem_arvalid, "memory master valid high" + when);
  check(!out.rx_tready && !out.tx_tvalid, "stream ready or valid high" + when);
}

void Testbench::tick(unsigned cycles) {
  for (unsigned count = 0; count < cycles; ++count) {
    in_.rst_n = rst_n_;
    if (rst_n_) {
      host.drive(in_);
    } else {
      in_.host_awvalid = in_.host_wvalid = in_.host_arvalid = false;
      in_.host_bready = in_.host_rready = false;
    }
    mem.drive(in_);
    streams.drive(in_);
    sim_->drive(in_);
    sim_->settle();
    sim_->sample(out);
    mem.core_reset(core_reset_level(), cycle_);

    // Hold the outputs quiet from the first cycle of reset, before any clock edge
    bool power_up = cycle_ < kPowerUpCycles;
    bool quiet = !rst_n_ || since_release_ < 2;
    if (quiet) check_quiet();
    if (rst_n_) host.update(out, cycle_);
    mem.update(out, cycle_);
    streams.update(out, cycle_);

    sim_->rise();
    ++cycle_;
    if (rst_n_ && since_release_ < 1000) ++since_release_;

    std::string message;
    if (sim_->take_error(message) && first_error.empty()) {
      first_error = message + " at cycle " + std::to_string(cycle_);
      std::cout << "  " << first_error << ", last committed PCs" << lockstep.recent_pcs() << std::endl;
    }
    if (power_up) {
      check(!rst_n_, "testbench: rst_n released during power-up");
      trace_events().clear();
    }
    note_measures(trace_events());
    if (on_tick) on_tick();
    lockstep.consume(trace_events(), cycle_);
    for (const auto& transfer : model.take_dma_transfers()) mem.expect_transfer(transfer.write, transfer.host, transfer.len);
    if (lockstep.in_core_reset() != core_reset_seen_) {
      core_reset_seen_ = lockstep.in_core_reset();
      streams.core_reset(core_reset_seen_, cycle_ - 1);
    }

    // End a run on halt, fault, breakpoint or step
    if (lockstep.last_run_event &
        (kRunHaltInstr | kRunFault | kRunBpHit | kRunStepDone)) {
      running_ = false;
    }
    lockstep.last_run_event = 0;

    if (running_ && cycle_ - lockstep.last_commit_cycle > watchdog) {
      fail("watchdog: no bundle committed for " + std::to_string(watchdog) +
           " cycles while running (model PC " + std::to_string(model.pc()) + ")");
    }
    check(cycle_ < options.max_cycles, "cycle limit of " + std::to_string(options.max_cycles) + " reached");
  }
}

void Testbench::wait(const TxnPtr& txn, const std::string& what, uint64_t limit) {
  uint64_t start = cycle_;
  while (!txn->done) {
    check(cycle_ - start < limit, "host " + what + " not answered within " + std::to_string(limit) + " cycles");
    tick();
  }
}

uint64_t Testbench::reg_read(uint16_t addr, uint8_t* resp) {
  auto txn = host.read(addr, 1, kBurstIncr);
  wait(txn, "read of " + hex(addr, 4));
  if (resp) {
    *resp = txn->resp[0];
  } else {
    check(txn->resp[0] == kRespOkay, "host read of " + hex(addr, 4) + " got response " + std::to_string(txn->resp[0]));
  }
  return txn->rdata[0];
}

void Testbench::reg_write(uint16_t addr, uint64_t value, uint8_t strb, uint8_t* resp) {
  if (addr == reg::kDbH2c) lockstep.host_h2c_issued(static_cast<uint32_t>(value));
  auto txn = host.write(addr, {value}, {strb}, kBurstIncr);
  wait(txn, "write of " + hex(addr, 4));
  if (resp) {
    *resp = txn->resp[0];
  } else {
    check(txn->resp[0] == kRespOkay, "host write of " + hex(addr, 4) + " got response " + std::to_string(txn->resp[0]));
  }
  if (addr == reg::kDbH2c) lockstep.host_h2c_answered(static_cast<uint32_t>(value));
  if (addr == reg::kDbC2h) model.host_clear_db_c2h(static_cast<uint32_t>(value));
}

void Testbench::expect_reg(uint16_t addr, uint64_t mask, uint64_t value, const std::string& what) {
  uint64_t seen = reg_read(addr);
  check((seen & mask) == (value & mask), what + ": register " + hex(addr, 4) + " reads " + hex(seen, 16) +
                                             ", expected " + hex(value & mask, 16) + " under mask " + hex(mask, 16));
}

// Split words into random INCR and FIXED bursts anywhere in the aperture
std::vector<TxnPtr> Testbench::aperture_write_start(const std::vector<uint64_t>& words,
                                                    const std::vector<uint8_t>* strobes) {
  std::vector<TxnPtr> txns;
  size_t done = 0;
  while (done < words.size()) {
    size_t beats = std::min<size_t>(words.size() - done, 1 + rng.below(64));
    bool fixed = rng.percent(30);
    uint16_t span = fixed ? 8 : static_cast<uint16_t>(8 * beats);
    uint16_t addr = reg::kAperture + 8 * rng.below((reg::kApertureEnd - reg::kAperture - span) / 8 + 1);
    std::vector<uint64_t> data(words.begin() + done, words.begin() + done + beats);
    std::vector<uint8_t> strb(beats, 0xFF);
    if (strobes) std::copy(strobes->begin() + done, strobes->begin() + done + beats, strb.begin());
    txns.push_back(host.write(addr, data, strb, fixed ? kBurstFixed : kBurstIncr));
    done += beats;
  }
  return txns;
}

void Testbench::aperture_write(uint64_t ptr, const std::vector<uint64_t>& words,
                               const std::vector<uint8_t>* strobes) {
  reg_write(reg::kWptr, ptr);
  for (auto& txn : aperture_write_start(words, strobes)) {
    wait(txn, "aperture write");
    check(txn->all_okay(), "aperture write at pointer " + hex(ptr) + " got SLVERR");
  }
}

std::vector<uint64_t> Testbench::aperture_read(uint64_t ptr, size_t count, bool set_pointer) {
  if (set_pointer) reg_write(reg::kRptr, ptr);
  std::vector<TxnPtr> txns;
  size_t done = 0;
  while (done < count) {
    size_t beats = std::min<size_t>(count - done, 1 + rng.below(64));
    bool fixed = rng.percent(30);
    uint16_t span = fixed ? 8 : static_cast<uint16_t>(8 * beats);
    uint16_t addr = reg::kAperture + 8 * rng.below((reg::kApertureEnd - reg::kAperture - span) / 8 + 1);
    txns.push_back(host.read(addr, static_cast<unsigned>(beats), fixed ? kBurstFixed : kBurstIncr));
    done += beats;
  }
  std::vector<uint64_t> words;
  for (auto& txn : txns) {
    wait(txn, "aperture read");
    check(txn->all_okay(), "aperture read at pointer " + hex(ptr) + " got SLVERR");
    words.insert(words.end(), txn->rdata.begin(), txn->rdata.end());
  }
  return words;
}

void Testbench::load_imem(const std::vector<bmt::Bundle>& bundles, uint16_t base) {
  for (size_t index = 0; index < bundles.size(); ++index) {
    model.write_imem(static_cast<uint16_t>(base + index), bundles[index]);
  }
  aperture_write(kImemSelect | (16ull * base), bundle_words(bundles));
}

void Testbench::load_dmem(uint32_t addr, const std::vector<uint8_t>& bytes) {
  check(addr % 8 == 0 && bytes.size() % 8 == 0, "testbench: data regions must be 8-byte aligned");
  model.write_dmem(addr, bytes.data(), bytes.size());
  aperture_write(addr, bytes_to_words(bytes));
}

std::vector<uint8_t> Testbench::fill_bytes(const Program::Region& region) {
  if (region.fill.rfind("file:", 0) == 0) return file_bytes(region);
  if (region.fill.rfind("words:", 0) == 0) return word_bytes(region);
  std::vector<uint8_t> bytes(region.len);
  for (size_t index = 0; index < bytes.size(); ++index) {
    if (region.fill == "zero") {
      bytes[index] = 0;
    } else if (region.fill == "ramp") {
      bytes[index] = static_cast<uint8_t>(region.addr + index);
    } else if (region.fill == "random") {
      bytes[index] = static_cast<uint8_t>(rng.next());
    } else {
      fail("testbench: unknown fill " + region.fill);
    }
  }
  return bytes;
}

// Little-endian 32-bit words from "words:W0,W1,...", zero after the last
std::vector<uint8_t> Testbench::word_bytes(const Program::Region& region) {
  std::vector<uint8_t> bytes(region.len);
  std::istringstream list(region.fill.substr(6));
  std::string item;
  for (size_t offset = 0; std::getline(list, item, ','); offset += 4) {
    check(offset + 4 <= bytes.size(), "testbench: more words than the region at " + hex(region.addr) + " holds");
    uint64_t word = parse_number(item);
    check(word <= 0xFFFFFFFFull, "testbench: " + item + " is not a 32-bit word");
    for (unsigned byte = 0; byte < 4; ++byte) bytes[offset + byte] = static_cast<uint8_t>(word >> (8 * byte));
  }
  return bytes;
}

// Bytes of a data region from a file named relative to the test source
std::vector<uint8_t> Testbench::file_bytes(const Program::Region& region) {
  std::string path = region.fill.substr(5);
  auto slash = options.source.find_last_of('/');
  if (!path.empty() && path[0] != '/' && slash != std::string::npos) {
    path = options.source.substr(0, slash + 1) + path;
  }
  std::ifstream file(path, std::ios::binary);
  check(file.good(), "testbench: cannot open data file " + path);
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  check(bytes.size() == region.len, "testbench: data file " + path + " holds " + std::to_string(bytes.size()) +
                                        " bytes, the region at " + hex(region.addr) + " is " +
                                        std::to_string(region.len));
  return bytes;
}

void Testbench::arm_measures(const Program& program) {
  measures_.clear();
  for (auto it = program.directives.equal_range("measure"); it.first != it.second; ++it.first) {
    const auto& args = it.first->second;
    check(args.size() == 3, "testbench: ;! measure needs a name, a start PC and an end PC");
    Measure measure;
    measure.name = args[0];
    measure.start_pc = static_cast<uint16_t>(parse_number(args[1]));
    measure.end_pc = static_cast<uint16_t>(parse_number(args[2]));
    for (auto bound = program.directives.equal_range("measure_max"); bound.first != bound.second; ++bound.first) {
      const auto& limit = bound.first->second;
      check(limit.size() == 2, "testbench: ;! measure_max needs a name and a cycle count");
      if (limit[0] == measure.name) measure.max_cycles = parse_number(limit[1]);
    }
    measures_.push_back(measure);
  }
}

// Print a count each time the end PC commits after the start PC
void Testbench::note_measures(const std::vector<TraceEvent>& events) {
  if (measures_.empty()) return;
  for (const auto& event : events) {
    if (event.kind != TraceEvent::Kind::kCommit) continue;
    for (auto& measure : measures_) {
      if (event.a == measure.start_pc) {
        measure.started = true;
        measure.start_cycle = cycle_;
      } else if (event.a == measure.end_pc && measure.started) {
        measure.started = false;
        uint64_t cycles = cycle_ - measure.start_cycle;
        std::cout << "  measure " << measure.name << ": " << cycles << " cycles from PC " << measure.start_pc
                  << " to PC " << measure.end_pc << std::endl;
        check(measure.max_cycles == 0 || cycles <= measure.max_cycles,
              "measure " + measure.name + ": " + std::to_string(cycles) + " cycles, at most " +
                  std::to_string(measure.max_cycles) + " allowed");
      }
    }
  }
}

void Testbench::setup(const Program& program) {
  model_program_ = program.bundles;
  expect_reg(reg::kStatus, status::kHalted, status::kHalted, "after reset the core is halted");
  load_imem(program.bundles);
  for (const auto& region : program.data) load_dmem(region.addr, fill_bytes(region));
  setup_host_memory(*this, program);
  arm_measures(program);
  reg_write(reg::kPc, 0);
}

void Testbench::run() {
  lockstep.bundles_since_clear = 0;
  lockstep.last_commit_cycle = cycle_;
  reg_write(reg::kCtrl, ctrl::kRun);
  running_ = true;
}

void Testbench::step() {
  lockstep.last_commit_cycle = cycle_;
  reg_write(reg::kCtrl, ctrl::kStep);
}

void Testbench::halt() {
  reg_write(reg::kCtrl, ctrl::kHalt);
  running_ = false;
}

// Poll STATUS until the core is halted with no work in flight
uint64_t Testbench::wait_halted(uint64_t limit) {
  uint64_t start = cycle_;
  while (true) {
    uint64_t value = reg_read(reg::kStatus);
    if ((value & status::kHalted) && !(value & status::kBusy)) {
      running_ = false;
      return value;
    }
    check(cycle_ - start < limit, "core did not halt within " + std::to_string(limit) + " cycles (STATUS " +
                                      hex(value, 2) + ", model PC " + std::to_string(model.pc()) + ")");
  }
}

void Testbench::compare_dmem(uint32_t addr, uint32_t len) {
  uint32_t first = addr & ~7u;
  uint32_t last = (addr + len + 7) & ~7u;
  auto words = aperture_read(first, (last - first) / 8);
  auto seen = words_to_bytes(words);
  std::vector<uint8_t> expect(last - first);
  model.read_dmem(first, expect.data(), expect.size());
  for (uint32_t offset = addr - first; offset < addr - first + len; ++offset) {
    check(seen[offset] == expect[offset], "data memory at " + hex(first + offset) + ": design " +
                                              hex(seen[offset], 2) + ", model " + hex(expect[offset], 2));
  }
}

// Aperture read data against the model's memory
void Testbench::expect_model_bytes(const std::vector<uint64_t>& words, uint32_t addr, const std::string& what) {
  auto seen = words_to_bytes(words);
  std::vector<uint8_t> expect(seen.size());
  model.read_dmem(addr, expect.data(), expect.size());
  for (size_t offset = 0; offset < seen.size(); ++offset) {
    check(seen[offset] == expect[offset], what + " at " + hex(addr + offset) + ": " + hex(seen[offset], 2) +
                                              ", expected " + hex(expect[offset], 2));
  }
}

// Read every register through debug access and compare with the model
void Testbench::compare_debug_state() {
  for (unsigned idx = 1; idx < 32; ++idx) {
    reg_write(reg::kDbgSel, 0 | idx << 8);
    uint64_t seen = reg_read(reg::kDbgData);
    check((seen & 0xFFFFFFFF) == model.sreg(idx), "debug read r" + std::to_string(idx) + ": design " +
                                                      hex(seen, 8) + ", model " + hex(model.sreg(idx), 8));
  }
  for (unsigned idx = 1; idx < 8; ++idx) {
    reg_write(reg::kDbgSel, 2 | idx << 8);
    uint64_t seen = reg_read(reg::kDbgData);
    check(seen == model.mreg(idx), "debug read m" + std::to_string(idx) + ": design " + hex(seen, 16) +
                                       ", model " + hex(model.mreg(idx), 16));
  }
  reg_write(reg::kDbgSel, 3);
  uint64_t exec = reg_read(reg::kDbgData);
  check((exec & 0xFFFF) == model.exec(), "debug read EXEC: design " + hex(exec, 4) + ", model " + hex(model.exec(), 4));
  reg_write(reg::kDbgSel, 4 | 2 << 8);
  uint64_t depth = reg_read(reg::kDbgData);
  check(depth == model.loop_depth(), "debug read loop depth: design " + std::to_string(depth) + ", model " +
                                         std::to_string(model.loop_depth()));
  for (unsigned level = 0; level < model.loop_depth(); ++level) {
    reg_write(reg::kDbgSel, 4 | level << 8);
    uint64_t seen = reg_read(reg::kDbgData);
    bmt::LoopEntry entry = model.loop(level);
    uint64_t expect = entry.start | uint64_t(entry.end) << 16 | uint64_t(entry.count) << 32;
    check(seen == expect, "debug read loop " + std::to_string(level) + ": design " + hex(seen, 16) +
                              ", model " + hex(expect, 16));
  }
  reg_write(reg::kDbgSel, 5);
  uint64_t pc = reg_read(reg::kDbgData);
  check((pc & 0xFFF) == model.pc(), "debug read PC: design " + std::to_string(pc) + ", model " +
                                        std::to_string(model.pc()));  if (uses_divergence(model_program_)) compare_divergence("debug state");
}

uint64_t div_entry_word(const bmt::DivEntry& entry) {
  uint64_t word = entry.join | uint64_t(entry.restore) << 32;
  if (entry.has_path) word |= 1u << 15 | uint64_t(entry.path_pc) << 16 | uint64_t(entry.path_exec) << 48;
  return word;
}

bmt::DivEntry div_entry_of(uint64_t word) {
  bmt::DivEntry entry;
  entry.join = word & 0xFFF;
  entry.has_path = (word >> 15) & 1;
  entry.path_pc = (word >> 16) & 0xFFF;
  entry.path_exec = static_cast<uint16_t>(word >> 48);
  entry.restore = static_cast<uint16_t>(word >> 32);
  return entry;
}

bool uses_divergence(const std::vector<bmt::Bundle>& bundles) {
  return std::any_of(bundles.begin(), bundles.end(), [](const bmt::Bundle& bundle) {
    unsigned op = bundle[0] >> 26;
    return op >= 0x28 && op <= 0x2A;
  });
}

uint64_t Testbench::read_div(unsigned index) {
  reg_write(reg::kDbgSel, kDbgDivergence | index << 8);
  return reg_read(reg::kDbgData);
}

void Testbench::write_div(unsigned index, uint64_t value) {
  reg_write(reg::kDbgSel, kDbgDivergence | index << 8);
  reg_write(reg::kDbgData, value);
}

// Second-path fields of an entry without a second path are not compared,
// because the specification leaves what they read after a switch open
void Testbench::compare_divergence(const std::string& when) {
  uint64_t depth = read_div(kDivDepthIndex);
  check(depth == model.div_depth(), when + ": divergence stack depth " + std::to_string(depth) + ", model " +
                                        std::to_string(model.div_depth()));
  for (unsigned level = 0; level < bmt::kDivDepth; ++level) {
    uint64_t seen = read_div(level);
    uint64_t expect = div_entry_word(model.div_entry(level));
    uint64_t care = (seen >> 15 & 1) ? ~0ull : 0x0000FFFF0000FFFFull;
    check((seen & care) == expect, when + ": divergence stack entry " + std::to_string(level) + " reads " +
                                       hex(seen, 16) + ", model " + hex(expect, 16));
  }
}

void Testbench::sync_reconvergence(const std::string& when) {
  if (!uses_divergence(model_program_) && model.div_depth() == 0) return;
  uint64_t pc = reg_read(reg::kPc) & 0xFFF;
  reg_write(reg::kDbgSel, 3);
  uint64_t exec = reg_read(reg::kDbgData) & 0xFFFF;
  uint64_t depth = read_div(kDivDepthIndex);
  for (unsigned steps = 0;; ++steps) {
    if (pc == model.pc() && exec == model.exec() && depth == model.div_depth()) {
      if (steps) std::cout << "  " << when << ": the design had taken " << steps << " reconvergence steps\n";
      return;
    }
    check(model.reconverge_step(), when + ": design halted at PC " + std::to_string(pc) + " with EXEC " +
                                       hex(exec, 4) + " and depth " + std::to_string(depth) +
                                       ", which no reconvergence step of the model reaches");
  }
}

// End of a program: halted, nothing pending, same state as the model
void Testbench::finish(const Program& program, const std::string& expect_override) {
  const std::string& expect = expect_override.empty() ? program.expect : expect_override;
  uint64_t value = wait_halted();
  tick(4);
  wait_egress();
  std::string pending = lockstep.undrained();
  check(pending.empty(), "register writes expected but never seen:" + pending);

  uint64_t pc = reg_read(reg::kPc) & 0xFFF;
  check(pc == model.pc(), "halted at PC " + std::to_string(pc) + ", model at PC " + std::to_string(model.pc()));

  bool faulted = (value & status::kFaulted) != 0;
  check(faulted == lockstep.last_fault, std::string("STATUS.FAULTED is ") + (faulted ? "set" : "clear") +
                                            " but the model " + (lockstep.last_fault ? "faulted" : "did not fault"));
  if (faulted) {
    uint64_t fault = reg_read(reg::kFault);
    const auto& step = lockstep.last_step;
    uint64_t expect = (1ull << 31) | uint64_t(step.fault_slot) << 24 |
                      uint64_t(static_cast<unsigned>(step.fault)) << 16 | step.pc;
    check((fault & 0x830F0FFF) == expect, "FAULT reads " + hex(fault, 8) + ", expected " + hex(expect, 8));
  }
  if (expect == "halt") {
    check(lockstep.last_halt, "program expected to end on halt, it ended at PC " + std::to_string(model.pc()));
  } else if (expect == "fault") {
    check(lockstep.last_fault, "program expected to fault, it did not");
    check(static_cast<unsigned>(lockstep.last_step.fault) == program.expect_cause &&
              lockstep.last_step.fault_slot == program.expect_slot,
          "program expected " + fault_name(program.expect_cause) + " in slot " +
              std::to_string(program.expect_slot) + ", model faulted with " +
              fault_name(static_cast<unsigned>(lockstep.last_step.fault)) + " in slot " +
              std::to_string(lockstep.last_step.fault_slot));
  }

  uint64_t c2h = reg_read(reg::kDbC2h);
  check((c2h & 0xFFFFFFFF) == model.db_c2h(), "DB_C2H reads " + hex(c2h, 8) + ", model " + hex(model.db_c2h(), 8));
  check_irq(lockstep.last_halt, faulted);
  for (const auto& region : program.checks) compare_dmem(region.addr, region.len);
  check_shared_lanes(*this, program);
  finish_host_memory(*this, program);
  if (uses_divergence(program.bundles)) {
    reg_write(reg::kDbgSel, 3);
    uint64_t exec = reg_read(reg::kDbgData);
    check((exec & 0xFFFF) == model.exec(), "debug read EXEC at the end: design " + hex(exec, 4) + ", model " +
                                               hex(model.exec(), 4));
    compare_divergence("end of program");
  }
}

// Let egress send every frame the model expects, then check the stream peers
void Testbench::wait_egress(uint64_t limit) {
  uint64_t start = cycle_;
  while (streams.tx_busy() && cycle_ - start < limit) tick();
  streams.final_check();
}

// Interrupt causes of the run that ended, then the pin, then clearing
void Testbench::check_irq(bool halted_by_instr, bool faulted) {
  uint64_t causes = reg_read(reg::kIrqStatus);
  if (halted_by_instr) check(causes & 8, "IRQ_STATUS " + hex(causes, 2) + " lacks the halt cause after a halt bundle");
  if (faulted) check(causes & 2, "IRQ_STATUS " + hex(causes, 2) + " lacks the fault cause after a fault");
  bool doorbell = model.db_c2h() != 0;
  check(((causes >> 4) & 1) == model.dma_error_raised(), "IRQ_STATUS " + hex(causes, 2) + " DMA error bit, model " +
                                                             (model.dma_error_raised() ? "raised" : "did not raise") +
                                                             " the cause");
  model.clear_dma_error();
  check(((causes & 1) != 0) == doorbell, "IRQ_STATUS doorbell bit " + std::to_string(causes & 1) +
                                              " with DB_C2H " + hex(model.db_c2h(), 8));

  reg_write(reg::kIrqEnable, 0);
  tick(2);
  check(!out.irq, "irq high with IRQ_ENABLE zero");
  reg_write(reg::kIrqEnable, 0x3F);
  tick(2);
  check(out.irq == ((causes & 0x3F) != 0), "irq is " + std::to_string(out.irq) + " with IRQ_STATUS " + hex(causes, 2));
  reg_write(reg::kIrqStatus, 0x3E);
  uint64_t after = reg_read(reg::kIrqStatus);
  check((after & 0x3E) == 0, "IRQ_STATUS " + hex(after, 2) + " after writing ones to bits 5:1");
  tick(2);
  check(out.irq == doorbell, "irq is " + std::to_string(out.irq) + " after clearing, doorbell level " + std::to_string(doorbell));
  reg_write(reg::kIrqEnable, 0);
}

}  // namespace bmt_tb
