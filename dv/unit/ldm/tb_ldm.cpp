// Data memory arbiter unit testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "../bmt_wide_bits.h"
#include "Vbmt_ldm.h"
#include "verilated.h"

namespace {

constexpr int kRequesters = 6;
constexpr int kLsu = 0;
constexpr int kCcu = 1;
constexpr int kEgress = 2;
constexpr int kDma = 3;
constexpr int kHost = 4;
constexpr int kDmaFill = 5;
const char* const kRequesterName[kRequesters] = {"lsu", "crc", "egress", "dma", "host", "dma_fill"};

constexpr int kLanes = 16;
constexpr int kBlockBytes = 64;
constexpr int kSubBanks = 32;
constexpr int kTags = 16;

// Field positions of the packed request and response structures
constexpr int kReqBits = 991;
constexpr int kReqTag = 0;
constexpr int kReqWdata = 4;
constexpr int kReqStrb = 516;
constexpr int kReqLaneWord = 580;
constexpr int kReqLaneEn = 836;
constexpr int kReqAddr = 852;
constexpr int kReqWrite = 870;
constexpr int kReqKind = 871;
constexpr int kReqFieldShift = 872;
constexpr int kReqFieldNext = 968;
constexpr int kReqFieldWidth = 984;
constexpr int kReqFieldValid = 990;
constexpr int kRspBits = 517;
constexpr int kRspRdata = 0;
constexpr int kRspTag = 512;
constexpr int kRspValid = 516;

#ifndef LDM_DMEM_BYTES
#define LDM_DMEM_BYTES 65536
#endif
constexpr uint32_t kMemBytes = LDM_DMEM_BYTES;
constexpr uint32_t kMemWords = kMemBytes / 4;

// Bound from the arbiter rules: three lane slots of at most 32 merges of three cycles, thirteen block
// slots of at most 17 accesses, and one retire cycle each
constexpr int kStarveBound = 3 * (3 * 32 + 1) + 13 * 18;

// Acceptance to response of a lone access with no conflict
constexpr int kBaseLatency = 6;

// Response bound: the starvation bound and 9 cycles
constexpr int kResponseBound = kStarveBound + 9;

struct Request {
  int requester = 0;
  bool lanes = false;
  bool write = false;
  uint32_t addr = 0;
  uint16_t lane_en = 0;
  uint16_t lane_word[kLanes] = {};
  bool strb[kBlockBytes] = {};
  uint8_t wdata[kBlockBytes] = {};
  int tag = 0;
  uint8_t expect[kBlockBytes] = {};
  bool check[kBlockBytes] = {};
  uint64_t accept_cycle = 0;
  // Field extract or insert: lane i's field starts at bit field_bit of byte lane_addr[i]
  bool field = false;
  int field_bit = 0;
  int field_width = 0;
  uint32_t lane_addr[kLanes] = {};
  // A request with on_time set must be accepted in cycle planned, the first cycle it is presented
  uint64_t planned = 0;
  bool on_time = false;
  // Bytes that may also read as alt, when an ingress write of them falls in the free order
  bool has_alt[kBlockBytes] = {};
  uint8_t alt[kBlockBytes] = {};
};

bool lane_on(const Request& req, int lane) { return (req.lane_en >> lane) & 1; }

// Bytes a field covers, from its first byte
int field_bytes(const Request& req) { return (req.field_bit + req.field_width + 7) / 8; }

// Value a field lane inserts, little-endian in its lane of wdata
uint32_t lane_value(const Request& req, int lane) {
  uint32_t v = 0;
  for (int b = 0; b < 4; b++) {
    v |= static_cast<uint32_t>(req.wdata[lane * 4 + b]) << (8 * b);
  }
  return v;
}

// Interface encoding of a field lane: next word needed, and right shift of the two words in network order
bool field_next(const Request& req, int lane) {
  return (req.lane_addr[lane] % 4) * 8 + req.field_bit + req.field_width > 32;
}
int field_shift(const Request& req, int lane) {
  return 64 - static_cast<int>((req.lane_addr[lane] % 4) * 8) - req.field_bit - req.field_width;
}

// Set lane words from the field byte addresses
void place_field(Request& req) {
  for (int lane = 0; lane < kLanes; lane++) {
    req.lane_word[lane] = static_cast<uint16_t>(req.lane_addr[lane] / 4);
  }
}

// Byte addresses a request touches
std::vector<uint32_t> touched_bytes(const Request& req) {
  std::vector<uint32_t> bytes;
  if (req.field) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (lane_on(req, lane)) {
        for (int b = 0; b < field_bytes(req); b++) {
          bytes.push_back((req.lane_addr[lane] + b) % kMemBytes);
        }
      }
    }
  } else if (req.lanes) {
    for (int lane = 0; lane < kLanes; lane++) {
      if ((req.lane_en >> lane) & 1) {
        for (int b = 0; b < 4; b++) {
          bytes.push_back((req.lane_word[lane] % kMemWords) * 4 + b);
        }
      }
    }
  } else {
    const bool read_all = !req.write && std::none_of(std::begin(req.strb), std::end(req.strb), [](bool b) { return b; });
    for (int j = 0; j < kBlockBytes; j++) {
      if (req.strb[j] || read_all) {
        bytes.push_back((req.addr + j) % kMemBytes);
      }
    }
  }
  return bytes;
}

// Plain byte-array memory, applied in window-entry order
struct Model {
  std::vector<uint8_t> mem = std::vector<uint8_t>(kMemBytes, 0);
  std::vector<bool> known = std::vector<bool>(kMemBytes, true);

  // Bit k of a field, counted from its first bit: byte and mask, most significant bit first
  static void field_bit_at(const Request& req, int lane, int k, uint32_t& addr, uint8_t& mask) {
    const int pos = req.field_bit + k;
    addr = (req.lane_addr[lane] + pos / 8) % kMemBytes;
    mask = static_cast<uint8_t>(0x80 >> (pos % 8));
  }

  // Lanes of an insert are applied from the lowest up, so the highest lane wins a shared bit
  void apply_field(Request& req) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (!lane_on(req, lane)) {
        continue;
      }
      const int w = req.field_width;
      if (req.write) {
        const uint32_t v = lane_value(req, lane);
        for (int k = 0; k < w; k++) {
          uint32_t a;
          uint8_t m;
          field_bit_at(req, lane, k, a, m);
          const bool one = (v >> (w - 1 - k)) & 1;
          mem[a] = static_cast<uint8_t>(one ? (mem[a] | m) : (mem[a] & ~m));
        }
      } else {
        uint32_t value = 0;
        bool known_all = true;
        for (int k = 0; k < w; k++) {
          uint32_t a;
          uint8_t m;
          field_bit_at(req, lane, k, a, m);
          value = (value << 1) | ((mem[a] & m) ? 1u : 0u);
          known_all = known_all && known[a];
        }
        for (int b = 0; b < 4; b++) {
          req.expect[lane * 4 + b] = static_cast<uint8_t>(value >> (8 * b));
          req.check[lane * 4 + b] = known_all;
        }
      }
    }
  }

  void apply(Request& req) {
    std::fill(std::begin(req.expect), std::end(req.expect), 0);
    std::fill(std::begin(req.check), std::end(req.check), true);
    if (req.field) {
      apply_field(req);
    } else if (req.lanes) {
      for (int lane = 0; lane < kLanes; lane++) {
        if (!((req.lane_en >> lane) & 1)) {
          continue;
        }
        const uint32_t base = (req.lane_word[lane] % kMemWords) * 4;
        for (int b = 0; b < 4; b++) {
          const int j = lane * 4 + b;
          if (req.write) {
            if (req.strb[j]) {
              mem[base + b] = req.wdata[j];
              known[base + b] = true;
            }
          } else {
            req.expect[j] = mem[base + b];
            req.check[j] = known[base + b];
          }
        }
      }
    } else {
      // A block read without strobes reads all 64 bytes
      const bool read_all = !req.write && std::none_of(std::begin(req.strb), std::end(req.strb), [](bool b) { return b; });
      for (int j = 0; j < kBlockBytes; j++) {
        if (!req.strb[j] && !read_all) {
          continue;
        }
        const uint32_t a = (req.addr + j) % kMemBytes;
        if (req.write) {
          mem[a] = req.wdata[j];
          known[a] = true;
        } else {
          req.expect[j] = mem[a];
          req.check[j] = known[a];
        }
      }
    }
  }
};

struct Ingress {
  uint32_t addr = 0;
  bool strb[kBlockBytes] = {};
  uint8_t data[kBlockBytes] = {};
};

struct Stats {
  uint64_t accepted[kRequesters] = {};
  uint64_t responses = 0;
  uint64_t ingress = 0;
  uint64_t errors = 0;
  uint64_t alt_responses = 0;
  int max_latency = 0;
  std::string first_error;
};

class Bench {
 public:
  Bench() : context_(new VerilatedContext), top_(new Vbmt_ldm(context_.get())) {
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    // Start with the reset high for one step, so that its assertion is a falling edge
    top_->clk = 0;
    top_->rst_n = 1;
    idle_inputs();
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) {
      clock();
    }
    top_->rst_n = 1;
    clock();
  }

  ~Bench() { top_->final(); }

  Model model;
  Stats stats;
  uint64_t cycle = 0;
  std::mt19937_64 rng{1};

  // Per-port state
  bool presenting[kRequesters] = {};
  Request current[kRequesters];
  std::map<int, Request> outstanding[kRequesters];
  int next_tag[kRequesters] = {};
  std::deque<Ingress> ingress_recent;

  // Present every ingress write, also over outstanding reads, which may then see either order
  bool ingress_meets_reads = false;

  // Names the case under test in error messages
  std::string label;

  // Generators set by each test
  std::function<bool(int, Request&)> generate;
  std::function<bool(Ingress&)> generate_ingress;
  std::function<void(const Request&, int)> on_response;

  int assertion_errors() const { return context_->errorCount(); }
  bool busy() const { return top_->ldm_busy; }

  void error(const std::string& message) {
    const std::string text = label.empty() ? message : label + ": " + message;
    stats.errors++;
    if (stats.first_error.empty()) {
      stats.first_error = text;
    }
    if (stats.errors <= 5) {
      std::printf("  error at cycle %llu: %s\n", static_cast<unsigned long long>(cycle), text.c_str());
    }
  }

  size_t total_outstanding() const {
    size_t n = 0;
    for (int k = 0; k < kRequesters; k++) {
      n += outstanding[k].size();
    }
    return n;
  }

  bool overlaps_outstanding(uint32_t lo, uint32_t bytes) const {
    for (int k = 0; k < kRequesters; k++) {
      for (const auto& entry : outstanding[k]) {
        for (uint32_t a : touched_bytes(entry.second)) {
          if (((a + kMemBytes - lo) % kMemBytes) < bytes) {
            return true;
          }
        }
      }
    }
    return false;
  }

  // Mark the bytes of outstanding reads that an ingress write presented now may or may not reach.
  // A request accepted before the ingress write may be performed in either order with it.
  void ingress_meets(const Ingress& ing) {
    std::map<uint32_t, uint8_t> written;
    for (int j = 0; j < kBlockBytes; j++) {
      if (ing.strb[j]) {
        written[(ing.addr + j) % kMemBytes] = ing.data[j];
      }
    }
    for (int k = 0; k < kRequesters; k++) {
      for (auto& entry : outstanding[k]) {
        Request& req = entry.second;
        bool meets = false;
        for (uint32_t a : touched_bytes(req)) {
          meets = meets || written.count(a) != 0;
        }
        if (!meets) {
          continue;
        }
        if (req.write || req.field) {
          error(std::string("ingress meets an outstanding ") + (req.write ? "write" : "field read") + " of " +
                kRequesterName[k] + ", whose outcome the testbench does not model");
          continue;
        }
        const bool read_all = !req.lanes && std::none_of(std::begin(req.strb), std::end(req.strb), [](bool b) { return b; });
        for (int j = 0; j < kBlockBytes; j++) {
          uint32_t a;
          if (req.lanes) {
            if (!lane_on(req, j / 4)) {
              continue;
            }
            a = (req.lane_word[j / 4] % kMemWords) * 4 + j % 4;
          } else {
            if (!req.strb[j] && !read_all) {
              continue;
            }
            a = (req.addr + j) % kMemBytes;
          }
          auto it = written.find(a);
          if (it != written.end()) {
            req.has_alt[j] = true;
            req.alt[j] = it->second;
          }
        }
      }
    }
  }

  // Cycle watchdog: a port that presents a request for this long without acceptance stops the test
  static constexpr int kStallLimit = 20000;
  int stall_cycles = 0;
  bool stalled = false;

  // One clock cycle: drive, sample the handshakes, apply accepted requests, clock, collect responses
  void step(bool allow_new = true) {
    allow_new = allow_new && !stalled;
    for (int k = 0; k < kRequesters; k++) {
      if (!presenting[k] && allow_new && generate && outstanding[k].size() < kTags) {
        Request req;
        req.requester = k;
        if (generate(k, req)) {
          int tag = next_tag[k];
          while (outstanding[k].count(tag)) {
            tag = (tag + 1) % kTags;
          }
          req.tag = tag;
          next_tag[k] = (tag + 1) % kTags;
          current[k] = req;
          presenting[k] = true;
        }
      }
    }
    drive_requests();

    Ingress ing;
    bool ing_valid = false;
    if (allow_new && generate_ingress && generate_ingress(ing)) {
      uint32_t span = kBlockBytes;
      if (ingress_meets_reads) {
        ingress_meets(ing);
        ing_valid = true;
      } else if (!overlaps_outstanding(ing.addr, span)) {
        ing_valid = true;
      }
    }
    drive_ingress(ing_valid, ing);

    top_->clk = 0;
    top_->eval();
    const uint32_t ready = top_->ldm_all_req_ready;

    // Ingress of this cycle is performed before requests accepted in this cycle
    if (ing_valid) {
      for (int j = 0; j < kBlockBytes; j++) {
        if (ing.strb[j]) {
          const uint32_t a = (ing.addr + j) % kMemBytes;
          model.mem[a] = ing.data[j];
          model.known[a] = true;
        }
      }
      stats.ingress++;
      ingress_recent.push_back(ing);
      if (ingress_recent.size() > 3) {
        ingress_recent.pop_front();
      }
    } else {
      ingress_recent.push_back(Ingress{});
      if (ingress_recent.size() > 3) {
        ingress_recent.pop_front();
      }
    }
    for (int k = 0; k < kRequesters; k++) {
      if (presenting[k] && ((ready >> k) & 1)) {
        Request req = current[k];
        req.accept_cycle = cycle;
        if (req.on_time && cycle != req.planned) {
          error(std::string(kRequesterName[k]) + " request accepted in cycle " + std::to_string(cycle) +
                ", planned for " + std::to_string(req.planned));
        }
        model.apply(req);
        outstanding[k][req.tag] = req;
        stats.accepted[k]++;
        presenting[k] = false;
        stall_cycles = 0;
      }
    }
    if (any_presenting() && ++stall_cycles > kStallLimit) {
      error("watchdog: no request accepted for 20,000 cycles");
      stalled = true;
      for (int k = 0; k < kRequesters; k++) {
        presenting[k] = false;
      }
    }

    top_->clk = 1;
    top_->eval();
    cycle++;
    collect_responses();
  }

  bool drain(int limit = 2000) {
    for (int i = 0; i < limit; i++) {
      if (total_outstanding() == 0 && !any_presenting()) {
        for (int j = 0; j < 8; j++) {
          step(false);
        }
        if (busy()) {
          error("busy stays set with nothing outstanding");
        }
        return true;
      }
      step(false);
    }
    error("outstanding requests never answered");
    return false;
  }

  bool any_presenting() const {
    for (int k = 0; k < kRequesters; k++) {
      if (presenting[k]) {
        return true;
      }
    }
    return false;
  }

  // Core reset in mid-traffic: forget requests in flight and the bytes they may have written
  void reset_pulse(int cycles) {
    for (int k = 0; k < kRequesters; k++) {
      for (auto& entry : outstanding[k]) {
        if (entry.second.write) {
          for (uint32_t a : touched_bytes(entry.second)) {
            model.known[a] = false;
          }
        }
      }
      outstanding[k].clear();
      presenting[k] = false;
    }
    for (const Ingress& ing : ingress_recent) {
      for (int j = 0; j < kBlockBytes; j++) {
        if (ing.strb[j]) {
          model.known[(ing.addr + j) % kMemBytes] = false;
        }
      }
    }
    top_->rst_n = 0;
    idle_inputs();
    top_->eval();
    for (int i = 0; i < cycles; i++) {
      clock();
      if (top_->ldm_all_req_ready != 0) {
        error("ready high during reset");
      }
    }
    top_->rst_n = 1;
    clock();
  }

  // Read the whole memory back through the CRC port and compare with the model
  void check_memory() {
    auto saved = generate;
    auto saved_ing = generate_ingress;
    auto saved_rsp = on_response;
    uint32_t next = 0;
    generate = [&](int k, Request& req) {
      if (k != kCcu || next >= kMemBytes) {
        return false;
      }
      req.addr = next;
      std::fill(std::begin(req.strb), std::end(req.strb), true);
      next += kBlockBytes;
      return true;
    };
    generate_ingress = nullptr;
    on_response = nullptr;
    const uint64_t before = stats.errors;
    while (next < kMemBytes && !stalled) {
      step(true);
    }
    drain();
    if (stats.errors != before) {
      std::printf("  final memory differs from the model\n");
    }
    generate = saved;
    generate_ingress = saved_ing;
    on_response = saved_rsp;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbmt_ldm> top_;

  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    cycle++;
    collect_responses();
  }

  void idle_inputs() {
    top_->all_ldm_req_valid = 0;
    top_->periph_ldm_ing_valid = 0;
  }

  void drive_requests() {
    uint32_t valid = 0;
    for (int k = 0; k < kRequesters; k++) {
      if (!presenting[k]) {
        continue;
      }
      valid |= 1u << k;
      const Request& req = current[k];
      const int base = k * kReqBits;
      auto& wide = top_->all_ldm_req;
      put_bits(wide, base + kReqTag, 4, req.tag);
      for (int j = 0; j < kBlockBytes; j++) {
        put_bits(wide, base + kReqWdata + 8 * j, 8, req.wdata[j]);
        put_bits(wide, base + kReqStrb + j, 1, req.strb[j]);
      }
      for (int lane = 0; lane < kLanes; lane++) {
        put_bits(wide, base + kReqLaneWord + 16 * lane, 16, req.lane_word[lane]);
      }
      put_bits(wide, base + kReqLaneEn, 16, req.lane_en);
      put_bits(wide, base + kReqAddr, 18, req.addr);
      put_bits(wide, base + kReqWrite, 1, req.write);
      put_bits(wide, base + kReqKind, 1, req.lanes);
      uint32_t next = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        const bool on = req.field && lane_on(req, lane);
        next |= static_cast<uint32_t>(on && field_next(req, lane)) << lane;
        put_bits(wide, base + kReqFieldShift + 6 * lane, 6, req.field ? field_shift(req, lane) : 0);
      }
      put_bits(wide, base + kReqFieldNext, 16, next);
      put_bits(wide, base + kReqFieldWidth, 6, req.field ? req.field_width : 0);
      put_bits(wide, base + kReqFieldValid, 1, req.field);
    }
    top_->all_ldm_req_valid = valid;
  }

  void drive_ingress(bool valid, const Ingress& ing) {
    top_->periph_ldm_ing_valid = valid;
    top_->periph_ldm_ing_addr = ing.addr;
    uint64_t strb = 0;
    for (int j = 0; j < kBlockBytes; j++) {
      strb |= static_cast<uint64_t>(ing.strb[j]) << j;
      put_bits(top_->periph_ldm_ing_data, 8 * j, 8, ing.data[j]);
    }
    top_->periph_ldm_ing_strb = strb;
  }

  void collect_responses() {
    const auto& wide = top_->ldm_all_rsp;
    for (int k = 0; k < kRequesters; k++) {
      const int base = k * kRspBits;
      if (!get_bits(wide, base + kRspValid, 1)) {
        continue;
      }
      const int tag = static_cast<int>(get_bits(wide, base + kRspTag, 4));
      auto it = outstanding[k].find(tag);
      if (it == outstanding[k].end()) {
        error(std::string("response with unknown tag to ") + kRequesterName[k]);
        continue;
      }
      const Request& req = it->second;
      bool took_alt = false;
      for (int j = 0; j < kBlockBytes; j++) {
        const uint8_t got = static_cast<uint8_t>(get_bits(wide, base + kRspRdata + 8 * j, 8));
        if (req.check[j] && got != req.expect[j] && req.has_alt[j] && got == req.alt[j]) {
          took_alt = true;
        } else if (req.check[j] && got != req.expect[j]) {
          char text[160];
          std::snprintf(text, sizeof(text), "%s %s %s addr 0x%x byte %d: got 0x%02x, expected 0x%02x",
                        kRequesterName[k], req.field ? "field" : (req.lanes ? "lanes" : "block"),
                        req.write ? "write" : "read", req.field ? req.lane_addr[j / 4] : req.addr, j, got,
                        req.expect[j]);
          error(text);
          break;
        }
      }
      stats.alt_responses += took_alt ? 1 : 0;
      const int latency = static_cast<int>(cycle - req.accept_cycle);
      stats.max_latency = std::max(stats.max_latency, latency);
      stats.responses++;
      if (on_response) {
        on_response(req, latency);
      }
      outstanding[k].erase(it);
    }
  }
};

// Random request shapes
struct Shapes {
  std::mt19937_64& rng;
  uint32_t region_lo;
  uint32_t region_bytes;
  double write_share = 0.5;
  double lane_share = 0.5;
  double dup_share = 0.3;
  double field_share = 0.4;

  uint32_t uniform(uint32_t n) { return static_cast<uint32_t>(rng() % n); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }
  uint32_t address() { return (region_lo + uniform(region_bytes)) % kMemBytes; }

  void fill_data(Request& req) {
    for (int j = 0; j < kBlockBytes; j++) {
      req.wdata[j] = static_cast<uint8_t>(rng());
    }
  }

  void block(Request& req, bool write, int kind_of_strobe) {
    req.lanes = false;
    req.write = write;
    req.addr = address();
    fill_data(req);
    switch (kind_of_strobe) {
      case 0:
        std::fill(std::begin(req.strb), std::end(req.strb), true);
        break;
      case 1: {
        const int len = 1 + static_cast<int>(uniform(kBlockBytes));
        for (int j = 0; j < kBlockBytes; j++) {
          req.strb[j] = j < len;
        }
        break;
      }
      case 2:
        for (int j = 0; j < kBlockBytes; j++) {
          req.strb[j] = chance(0.5);
        }
        break;
      case 4:
        std::fill(std::begin(req.strb), std::end(req.strb), false);
        break;
      default: {
        const int len = 1 << uniform(3);
        for (int j = 0; j < kBlockBytes; j++) {
          req.strb[j] = j < len;
        }
        break;
      }
    }
  }

  void lanes(Request& req, bool write) {
    req.lanes = true;
    req.write = write;
    req.addr = 0;
    fill_data(req);
    req.lane_en = chance(0.5) ? 0xffff : static_cast<uint16_t>(rng());
    for (int lane = 0; lane < kLanes; lane++) {
      if (lane > 0 && chance(dup_share)) {
        req.lane_word[lane] = req.lane_word[uniform(lane)];
      } else {
        req.lane_word[lane] = static_cast<uint16_t>(address() / 4);
      }
      for (int b = 0; b < 4; b++) {
        req.strb[lane * 4 + b] = write ? chance(0.8) : chance(0.5);
      }
    }
  }

  // A field request; some lanes start near another lane's field to share and overlap words
  void field(Request& req, bool write) {
    req.lanes = true;
    req.field = true;
    req.write = write;
    req.addr = 0;
    fill_data(req);
    req.field_width = 1 + static_cast<int>(uniform(32));
    req.field_bit = static_cast<int>(uniform(8));
    req.lane_en = chance(0.5) ? 0xffff : static_cast<uint16_t>(rng());
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t a;
      if (lane > 0 && chance(dup_share)) {
        a = req.lane_addr[uniform(lane)] + uniform(9);
        a = a >= 4 ? a - 4 : a;
      } else {
        a = address();
      }
      if (a > kMemBytes - 5) {
        a = kMemBytes - 5 - uniform(64);
      }
      req.lane_addr[lane] = a;
      for (int b = 0; b < 4; b++) {
        req.strb[lane * 4 + b] = lane_on(req, lane);
      }
    }
    place_field(req);
  }

  void host(Request& req) {
    req.lanes = false;
    req.write = chance(write_share);
    req.addr = address() & ~7u;
    fill_data(req);
    for (int j = 0; j < kBlockBytes; j++) {
      req.strb[j] = j < 8 && chance(0.9);
    }
  }

  void any(int k, Request& req) {
    switch (k) {
      case kLsu:
        if (chance(lane_share) && chance(field_share)) {
          field(req, chance(write_share));
        } else if (chance(lane_share)) {
          lanes(req, chance(write_share));
        } else {
          block(req, chance(write_share), static_cast<int>(uniform(5)));
        }
        break;
      case kCcu:
        block(req, false, chance(0.5) ? 0 : 4);
        break;
      case kEgress:
        block(req, false, 1);
        break;
      case kDma:
        block(req, false, 0);
        break;
      case kDmaFill:
        block(req, true, chance(0.5) ? 0 : 1);
        break;
      default:
        host(req);
        break;
    }
  }

  void ingress(Ingress& ing) {
    ing.addr = address() & ~3u;
    for (int j = 0; j < kBlockBytes; j++) {
      ing.strb[j] = true;
      ing.data[j] = static_cast<uint8_t>(rng());
    }
    if (chance(0.2)) {
      const int len = 4 * (1 + static_cast<int>(uniform(16)));
      for (int j = 0; j < kBlockBytes; j++) {
        ing.strb[j] = j < len;
      }
    }
  }
};

// Sub-bank load of a lone request: cycles it needs in the window
int subbank_load(const Request& req) {
  int load[kSubBanks] = {};
  if (req.field) {
    // Distinct words for a read; for an insert one access per word, three when a byte is partly written
    std::vector<uint32_t> seen;
    for (int lane = 0; lane < kLanes; lane++) {
      if (!lane_on(req, lane)) {
        continue;
      }
      const uint32_t first = req.lane_addr[lane] / 4;
      const int words = field_next(req, lane) ? 2 : 1;
      for (int k = 0; k < words; k++) {
        const uint32_t word = (first + k) % kMemWords;
        if (req.write) {
          bool partial = false;
          for (int b = 0; b < 4; b++) {
            int bits = 0;
            const int64_t rel = static_cast<int64_t>(word) * 4 + b - static_cast<int64_t>(req.lane_addr[lane]);
            const int lo = static_cast<int>(rel * 8) - req.field_bit;
            for (int bit = 0; bit < 8; bit++) {
              bits += (lo + bit >= 0 && lo + bit < req.field_width) ? 1 : 0;
            }
            partial = partial || (bits != 0 && bits != 8);
          }
          load[word % kSubBanks] += partial ? 3 : 1;
        } else if (std::find(seen.begin(), seen.end(), word) == seen.end()) {
          seen.push_back(word);
          load[word % kSubBanks]++;
        }
      }
    }
  } else if (req.lanes) {
    std::vector<uint32_t> seen;
    for (int lane = 0; lane < kLanes; lane++) {
      if (!((req.lane_en >> lane) & 1)) {
        continue;
      }
      const uint32_t word = req.lane_word[lane] % kMemWords;
      if (req.write) {
        bool any = false;
        for (int b = 0; b < 4; b++) {
          any = any || req.strb[lane * 4 + b];
        }
        if (any) {
          load[word % kSubBanks]++;
        }
      } else if (std::find(seen.begin(), seen.end(), word) == seen.end()) {
        seen.push_back(word);
        load[word % kSubBanks]++;
      }
    }
  } else {
    for (uint32_t a : touched_bytes(req)) {
      load[(a / 4) % kSubBanks] = 1;
    }
  }
  return std::max(1, *std::max_element(std::begin(load), std::end(load)));
}

int failures = 0;
std::string name_suffix;

void report(const std::string& name, bool pass, const std::string& reason) {
  if (pass) {
    std::printf("PASS %s%s\n", name.c_str(), name_suffix.c_str());
  } else {
    failures++;
    std::printf("FAIL %s%s: %s\n", name.c_str(), name_suffix.c_str(), reason.c_str());
  }
  std::fflush(stdout);
}

// Common verdict: scoreboard, assertions, drain
void verdict(const std::string& name, Bench& bench, int assertions_before, bool extra_ok, const std::string& extra) {
  const int assertions = bench.assertion_errors() - assertions_before;
  if (bench.stats.errors != 0) {
    report(name, false, bench.stats.first_error);
  } else if (assertions != 0) {
    report(name, false, std::to_string(assertions) + " assertion failures");
  } else if (!extra_ok) {
    report(name, false, extra);
  } else {
    report(name, true, "");
  }
}

void run_mix(const std::string& name, uint64_t seed, uint32_t region_lo, uint32_t region_bytes, int cycles,
             double ingress_rate, bool bursty) {
  std::printf("test %s: %d cycles, region 0x%x+%u, ingress %.2f\n", name.c_str(), cycles, region_lo,
              region_bytes, ingress_rate);
  Bench bench;
  bench.rng.seed(seed);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, region_lo, region_bytes};
  double rate[kRequesters];
  for (int k = 0; k < kRequesters; k++) {
    rate[k] = 0.2 + 0.8 * shapes.chance(0.5);
  }
  int burst_left[kRequesters] = {};
  bool burst_on[kRequesters] = {};
  bench.generate = [&](int k, Request& req) {
    if (bursty) {
      if (burst_left[k] == 0) {
        burst_on[k] = !burst_on[k];
        burst_left[k] = 1 + static_cast<int>(shapes.uniform(20));
      }
      burst_left[k]--;
      if (!burst_on[k]) {
        return false;
      }
    } else if (!shapes.chance(rate[k])) {
      return false;
    }
    shapes.any(k, req);
    return true;
  };
  bench.generate_ingress = [&](Ingress& ing) {
    if (!shapes.chance(ingress_rate)) {
      return false;
    }
    shapes.ingress(ing);
    return true;
  };
  for (int i = 0; i < cycles; i++) {
    bench.step();
    if (i % 10000 == 9999) {
      std::printf("  %d cycles, %llu responses\n", i + 1, static_cast<unsigned long long>(bench.stats.responses));
      std::fflush(stdout);
    }
  }
  bench.drain();
  bench.check_memory();
  uint64_t total = 0;
  for (int k = 0; k < kRequesters; k++) {
    total += bench.stats.accepted[k];
  }
  std::printf("  %llu requests, %llu ingress writes, max latency %d\n", static_cast<unsigned long long>(total),
              static_cast<unsigned long long>(bench.stats.ingress), bench.stats.max_latency);
  bool every_port = true;
  for (int k = 0; k < kRequesters; k++) {
    every_port = every_port && bench.stats.accepted[k] > 0;
  }
  verdict(name, bench, assertions, every_port, "a port never got a request through");
}

void test_smoke() {
  std::printf("test ldm_smoke: directed writes and reads\n");
  Bench bench;
  const int assertions = bench.assertion_errors();
  std::vector<Request> script;
  Request w;
  w.requester = kDmaFill;
  w.write = true;
  w.addr = 0x103;
  for (int j = 0; j < kBlockBytes; j++) {
    w.strb[j] = true;
    w.wdata[j] = static_cast<uint8_t>(0x40 + j);
  }
  Request r = w;
  r.requester = kCcu;
  r.write = false;
  Request g;
  g.requester = kLsu;
  g.lanes = true;
  g.write = false;
  g.lane_en = 0xffff;
  for (int lane = 0; lane < kLanes; lane++) {
    g.lane_word[lane] = static_cast<uint16_t>(0x40 + (lane * 5) % 17);
  }
  std::deque<Request> queue[kRequesters];
  queue[kDmaFill].push_back(w);
  int phase = 0;
  bench.generate = [&](int k, Request& req) {
    if (queue[k].empty()) {
      return false;
    }
    req = queue[k].front();
    queue[k].pop_front();
    return true;
  };
  auto send_all = [&]() {
    for (int i = 0; i < 20; i++) {
      bench.step();
    }
    bench.drain();
  };
  send_all();
  queue[kCcu].push_back(r);
  queue[kLsu].push_back(g);
  send_all();
  phase = bench.stats.responses == 3 ? 1 : 0;
  verdict("ldm_smoke", bench, assertions, phase == 1, "expected three responses");
}

// Lone requests, one at a time, with their latency compared against the sub-bank load
struct LoneRunner {
  Bench& bench;
  Request pending;
  bool have = false;
  int latency = -1;
  int base = -1;
  bool ok = true;
  std::string reason;

  explicit LoneRunner(Bench& b) : bench(b) {
    bench.generate = [this](int k, Request& req) {
      if (k != pending.requester || !have) {
        return false;
      }
      req = pending;
      have = false;
      return true;
    };
    bench.on_response = [this](const Request&, int cycles) { latency = cycles; };
  }

  int run_one(const Request& req) {
    pending = req;
    have = true;
    latency = -1;
    while ((have && !bench.stalled) || bench.any_presenting()) {
      bench.step();
    }
    bench.drain();
    return latency;
  }

  // Base latency of a conflict-free block, which must be the specified one
  void measure_base() {
    Request block;
    block.requester = kCcu;
    std::fill(std::begin(block.strb), std::end(block.strb), true);
    block.addr = 0x2001;
    const int got = run_one(block);
    base = kBaseLatency;
    std::printf("  block read latency %d cycles from acceptance to response, specified %d\n", got, kBaseLatency);
    if (got != kBaseLatency) {
      ok = false;
      reason = "block read latency " + std::to_string(got) + ", specified " + std::to_string(kBaseLatency);
    }
  }

  void expect(const std::string& what, const Request& req, int load, bool print = false) {
    const int got = run_one(req);
    if (print) {
      std::printf("  %s: %d cycles, sub-bank load %d\n", what.c_str(), got, load);
    }
    if (got != base + load - 1) {
      ok = false;
      if (reason.empty()) {
        reason = what + ": latency " + std::to_string(got) + ", expected " + std::to_string(base + load - 1);
      }
    }
  }
};

void test_lane_conflicts() {
  std::printf("test ldm_lane_conflicts: lone requests, latency against sub-bank load\n");
  Bench bench;
  bench.rng.seed(7);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, 0, kMemBytes};
  LoneRunner runner(bench);
  runner.measure_base();
  auto expect = [&](const char* what, const Request& req, int load) { runner.expect(what, req, load); };

  // All 16 lanes in one sub-bank, distinct words
  Request gather;
  gather.requester = kLsu;
  gather.lanes = true;
  gather.lane_en = 0xffff;
  for (int lane = 0; lane < kLanes; lane++) {
    gather.lane_word[lane] = static_cast<uint16_t>(5 + 32 * lane * 3);
  }
  expect("16 lanes in one sub-bank", gather, 16);
  Request scatter = gather;
  scatter.write = true;
  for (int j = 0; j < kBlockBytes; j++) {
    scatter.strb[j] = true;
    scatter.wdata[j] = static_cast<uint8_t>(j * 3 + 1);
  }
  expect("16 lane writes in one sub-bank", scatter, 16);

  // One word named by every lane: one read access, sixteen ordered writes
  Request same = gather;
  for (int lane = 0; lane < kLanes; lane++) {
    same.lane_word[lane] = 77;
  }
  expect("16 lanes reading one word", same, 1);
  Request same_write = same;
  same_write.write = true;
  for (int j = 0; j < kBlockBytes; j++) {
    same_write.strb[j] = shapes.chance(0.4);
    same_write.wdata[j] = static_cast<uint8_t>(shapes.rng());
  }
  expect("16 lanes writing one word", same_write, subbank_load(same_write));
  expect("read back of one word", same, 1);

  // Lone block reads and writes of every requester
  for (int k = 0; k < kRequesters; k++) {
    for (bool write : {false, true}) {
      if (write && k != kLsu && k != kHost && k != kDmaFill) {
        continue;
      }
      const std::string what = std::string("lone block ") + (write ? "write" : "read") + " of " + kRequesterName[k];
      for (int i = 0; i < 20; i++) {
        Request req;
        req.requester = k;
        if (k == kHost) {
          shapes.host(req);
          req.write = write;
        } else {
          shapes.block(req, write, static_cast<int>(shapes.uniform(write ? 4 : 5)));
        }
        runner.expect(what, req, 1, i == 0);
      }
    }
  }

  // Random lone gathers and scatters
  for (int i = 0; i < 400; i++) {
    Request req;
    req.requester = kLsu;
    shapes.lanes(req, shapes.chance(0.5));
    expect("random lone lane request", req, subbank_load(req));
  }
  for (int i = 0; i < 200; i++) {
    Request req;
    req.requester = kDmaFill;
    shapes.block(req, shapes.chance(0.5), static_cast<int>(shapes.uniform(5)));
    expect("random lone block", req, 1);
  }
  verdict("ldm_lane_conflicts", bench, assertions, runner.ok, runner.reason);
}

void test_starvation() {
  std::printf("test ldm_starvation: every port always valid, 1 KB region\n");
  Bench bench;
  bench.rng.seed(11);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, 0x800, 1024};
  shapes.dup_share = 0.0;
  bench.generate = [&](int k, Request& req) {
    shapes.any(k, req);
    return true;
  };
  for (int i = 0; i < 20000; i++) {
    bench.step();
  }
  bench.drain();
  const int bound = kResponseBound;
  std::printf("  max latency %d cycles, bound %d\n", bench.stats.max_latency, bound);
  verdict("ldm_starvation", bench, assertions, bench.stats.max_latency <= bound,
          "latency " + std::to_string(bench.stats.max_latency) + " over bound " + std::to_string(bound));
}

void test_reset() {
  std::printf("test ldm_reset_mid_traffic: core reset three times under load\n");
  Bench bench;
  bench.rng.seed(13);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, 0x1000, 4096};
  bench.generate = [&](int k, Request& req) {
    if (!shapes.chance(0.7)) {
      return false;
    }
    shapes.any(k, req);
    return true;
  };
  bench.generate_ingress = [&](Ingress& ing) {
    if (!shapes.chance(0.2)) {
      return false;
    }
    shapes.ingress(ing);
    return true;
  };
  bool ok = true;
  std::string reason;
  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < 3000 + 17 * round; i++) {
      bench.step();
    }
    if (!bench.busy()) {
      ok = false;
      reason = "not busy in mid-traffic";
    }
    bench.reset_pulse(3);
    if (bench.busy()) {
      ok = false;
      reason = "busy right after reset";
    }
  }

  // Present a lone ingress write 1 to 6 cycles ahead of a reset. The reset loses one presented in
  // the three cycles before it, so the model forgets those, and the later memory check needs the others.
  auto saved = bench.generate;
  auto saved_ingress = bench.generate_ingress;
  bench.generate = nullptr;
  for (int ahead = 1; ahead <= 6; ahead++) {
    bench.drain();
    Ingress ing;
    ing.addr = 0x8000 + kBlockBytes * ahead;
    for (int j = 0; j < kBlockBytes; j++) {
      ing.strb[j] = true;
      ing.data[j] = static_cast<uint8_t>(shapes.rng());
    }
    bool sent = false;
    bench.generate_ingress = [&](Ingress& out) {
      out = ing;
      const bool first = !sent;
      sent = true;
      return first;
    };
    for (int i = 0; i < ahead; i++) {
      bench.step();
    }
    bench.reset_pulse(3);
  }
  std::printf("  lone ingress writes 1 to 6 cycles ahead of a reset\n");
  bench.generate = saved;
  bench.generate_ingress = saved_ingress;

  for (int i = 0; i < 3000; i++) {
    bench.step();
  }
  bench.drain();
  bench.check_memory();
  verdict("ldm_reset_mid_traffic", bench, assertions, ok, reason);
}

// Issue count requests back to back on one port and return the cycles per accepted request
double back_to_back(Bench& bench, int requester, int count, const std::function<void(Request&)>& make) {
  int issued = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  bench.generate = [&](int k, Request& req) {
    if (k != requester || issued >= count) {
      return false;
    }
    make(req);
    issued++;
    return true;
  };
  while ((issued < count && !bench.stalled) || bench.any_presenting()) {
    const uint64_t before = bench.stats.accepted[requester];
    bench.step();
    if (bench.stats.accepted[requester] != before) {
      if (before == 0) {
        first = bench.cycle;
      }
      last = bench.cycle;
    }
  }
  bench.drain();
  return static_cast<double>(last - first) / (count - 1);
}

void test_gather_rate() {
  std::printf("test ldm_gather_rate: back-to-back 16-lane gathers to random words\n");
  Bench bench;
  bench.rng.seed(17);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, 0, kMemBytes};
  constexpr int kGathers = 4000;
  const double per_gather = back_to_back(bench, kLsu, kGathers, [&](Request& req) {
    req.lanes = true;
    req.lane_en = 0xffff;
    for (int lane = 0; lane < kLanes; lane++) {
      req.lane_word[lane] = static_cast<uint16_t>(shapes.uniform(kMemWords));
    }
  });
  std::printf("  %.3f cycles per gather (requirement at most 3, architecture budget about 1.4)\n", per_gather);
  verdict("ldm_gather_rate", bench, assertions, per_gather <= 3.0,
          "average " + std::to_string(per_gather) + " cycles per gather");
}

void test_stream_rate(int requester, const char* name, bool write = false) {
  std::printf("test %s: back-to-back 64-byte %s at random offsets\n", name, write ? "writes" : "reads");
  Bench bench;
  bench.rng.seed(19);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, 0, kMemBytes};
  constexpr int kBlocks = 4000;
  const double per_block =
      back_to_back(bench, requester, kBlocks, [&](Request& req) { shapes.block(req, write, 0); });
  std::printf("  %.3f cycles per block\n", per_block);
  verdict(name, bench, assertions, per_block <= 1.0, "average " + std::to_string(per_block) + " cycles per block");
}

// Block reads on the DMA port and block writes on its fill port at once, as a block write
// and a block read of the DMA run together; reports each port's rate
double dma_both_rate(uint64_t seed, bool aligned) {
  Bench bench;
  bench.rng.seed(seed);
  Shapes shapes{bench.rng, 0, kMemBytes};
  constexpr int kBlocks = 4000;
  int issued[kRequesters] = {};
  uint64_t first[kRequesters] = {};
  uint64_t last[kRequesters] = {};
  uint32_t next[kRequesters] = {0, 0, 0, 0, 0, kMemBytes / 2};
  bench.generate = [&](int k, Request& req) {
    if ((k != kDma && k != kDmaFill) || issued[k] >= kBlocks) {
      return false;
    }
    shapes.block(req, k == kDmaFill, 0);
    if (aligned) {
      req.addr = next[k];
      next[k] = (next[k] + kBlockBytes) % kMemBytes;
    }
    issued[k]++;
    return true;
  };
  while (((issued[kDma] < kBlocks || issued[kDmaFill] < kBlocks) && !bench.stalled) || bench.any_presenting()) {
    uint64_t before[kRequesters];
    for (int k = 0; k < kRequesters; k++) {
      before[k] = bench.stats.accepted[k];
    }
    bench.step();
    for (int k : {kDma, kDmaFill}) {
      if (bench.stats.accepted[k] != before[k]) {
        if (before[k] == 0) {
          first[k] = bench.cycle;
        }
        last[k] = bench.cycle;
      }
    }
  }
  bench.drain();
  bench.check_memory();
  const double reads = static_cast<double>(last[kDma] - first[kDma]) / (kBlocks - 1);
  const double writes = static_cast<double>(last[kDmaFill] - first[kDmaFill]) / (kBlocks - 1);
  std::printf("  %s: %.3f cycles per read block, %.3f cycles per write block\n",
              aligned ? "64-byte aligned streams" : "random offsets", reads, writes);
  // An error or a failed assertion makes the rate fail the test
  const bool clean = bench.stats.errors == 0 && bench.assertion_errors() == 0;
  if (!clean) {
    std::printf("  errors: %s\n", bench.stats.first_error.c_str());
  }
  return std::max(reads, writes) + (clean ? 0.0 : 1000.0);
}

void test_dma_both_rate() {
  std::printf("test ldm_dma_both_rate: DMA block reads and block writes on their two ports at once\n");
  Bench bench;
  const int assertions = bench.assertion_errors();
  const double aligned = dma_both_rate(31, true);
  const double random = dma_both_rate(37, false);
  std::printf("  largest %.3f cycles per block aligned, %.3f at random offsets\n", aligned, random);
  verdict("ldm_dma_both_rate", bench, assertions, aligned <= 1.05,
          "aligned streams at " + std::to_string(aligned) + " cycles per block");
}

void test_ingress_stream() {
  std::printf("test ldm_ingress_stream: a ring write every cycle beside window traffic\n");
  Bench bench;
  bench.rng.seed(23);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, 0, kMemBytes / 2 - 2 * kBlockBytes};
  uint32_t ring = 0;
  bench.generate = [&](int k, Request& req) {
    if (!shapes.chance(0.6)) {
      return false;
    }
    shapes.any(k, req);
    return true;
  };
  bench.generate_ingress = [&](Ingress& ing) {
    ing.addr = kMemBytes / 2 + ring;
    for (int j = 0; j < kBlockBytes; j++) {
      ing.strb[j] = true;
      ing.data[j] = static_cast<uint8_t>(shapes.rng());
    }
    ring = (ring + kBlockBytes + 4 * shapes.uniform(2)) % (kMemBytes / 2 - kBlockBytes);
    return true;
  };
  for (int i = 0; i < 20000; i++) {
    bench.step();
  }
  bench.drain();
  bench.check_memory();
  const bool all_taken = bench.stats.ingress == 20000;
  std::printf("  %llu ingress writes\n", static_cast<unsigned long long>(bench.stats.ingress));
  verdict("ldm_ingress_stream", bench, assertions, all_taken, "an ingress write was skipped by the testbench");
}


// Ring placement of frame k, as ingress lays out 16 consecutive frames
uint32_t ring_frame(uint32_t first, int k) {
  return first + 128 * k + 64 * ((k / 8) % 2) + 8 * (k % 8);
}

// Send a script of requests per requester, one new request per port and cycle
struct Script {
  std::deque<Request> queue[kRequesters];

  void attach(Bench& bench) {
    bench.generate = [this](int k, Request& req) {
      if (queue[k].empty()) {
        return false;
      }
      req = queue[k].front();
      queue[k].pop_front();
      return true;
    };
  }

  bool empty() const {
    for (const auto& q : queue) {
      if (!q.empty()) {
        return false;
      }
    }
    return true;
  }

  void run(Bench& bench) {
    while ((!empty() && !bench.stalled) || bench.any_presenting()) {
      bench.step();
    }
    bench.drain();
  }
};

// Fill a region with random data through the DMA fill port
void fill_random(Bench& bench, Shapes& shapes, uint32_t lo, uint32_t bytes) {
  Script script;
  script.attach(bench);
  for (uint32_t a = lo; a < lo + bytes; a += kBlockBytes) {
    Request fill;
    fill.requester = kDmaFill;
    fill.write = true;
    fill.addr = a;
    std::fill(std::begin(fill.strb), std::end(fill.strb), true);
    shapes.fill_data(fill);
    script.queue[kDmaFill].push_back(fill);
  }
  script.run(bench);
  bench.generate = nullptr;
}

Request block_request(int requester, bool write, uint32_t addr, bool all_strobes) {
  Request req;
  req.requester = requester;
  req.write = write;
  req.addr = addr % kMemBytes;
  std::fill(std::begin(req.strb), std::end(req.strb), all_strobes);
  return req;
}

Request field_request(bool write, int width, int bit, uint16_t lane_en) {
  Request req;
  req.requester = kLsu;
  req.lanes = true;
  req.field = true;
  req.write = write;
  req.field_width = width;
  req.field_bit = bit;
  req.lane_en = lane_en;
  return req;
}

void test_field_sweep() {
  std::printf("test ldm_field_sweep: every width 1 to 32 at every bit offset 0 to 7 and byte offset 0 to 3\n");
  Bench bench;
  bench.rng.seed(29);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, 0, kMemBytes};

  // Fill the area first so that every unchanged bit is checked against known data
  fill_random(bench, shapes, 0x4000, 64 * 40);
  Script script;
  script.attach(bench);

  // Lane i uses byte offset i mod 4 and crosses a sub-bank boundary for i >= 12
  const uint64_t responses_before = bench.stats.responses;
  int pairs = 0;
  for (int width = 1; width <= 32; width++) {
    for (int bit = 0; bit < 8; bit++) {
      Request ins = field_request(true, width, bit, 0xffff);
      shapes.fill_data(ins);
      for (int lane = 0; lane < kLanes; lane++) {
        const uint32_t word = lane < 12 ? 3 * lane : 31 + 32 * (lane - 11);
        ins.lane_addr[lane] = 0x4000 + 4 * word + lane % 4;
        for (int b = 0; b < 4; b++) {
          ins.strb[lane * 4 + b] = true;
        }
      }
      place_field(ins);
      Request ext = ins;
      ext.write = false;
      script.queue[kLsu].push_back(ins);
      script.queue[kLsu].push_back(ext);
      pairs++;
    }
  }
  script.run(bench);
  const uint64_t answered = bench.stats.responses - responses_before;
  bench.check_memory();
  std::printf("  %d insert and extract pairs, %llu responses\n", pairs, static_cast<unsigned long long>(answered));
  verdict("ldm_field_sweep", bench, assertions, answered == 2u * pairs, "a field request was not answered");
}

void test_field_latency() {
  std::printf("test ldm_field_latency: lone field requests, latency against sub-bank load\n");
  Bench bench;
  bench.rng.seed(31);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, 0, kMemBytes};
  LoneRunner runner(bench);
  runner.measure_base();
  auto expect = [&](const std::string& what, const Request& req, int load) { runner.expect(what, req, load, true); };

  // Two-word fields at the same offset of 16 frames at ring placement take distinct sub-banks
  for (uint32_t offset : {14u, 22u, 26u, 30u, 34u, 46u}) {
    Request req = field_request(false, 32, 4, 0xffff);
    for (int lane = 0; lane < kLanes; lane++) {
      req.lane_addr[lane] = ring_frame(0x6000, lane) + offset;
    }
    place_field(req);
    const std::string name = "ring placement, offset " + std::to_string(offset);
    expect(name, req, 1);
    req.write = true;
    shapes.fill_data(req);
    expect(name + ", insert", req, subbank_load(req));
  }

  // Every lane on the same two words: one read of each
  Request same = field_request(false, 29, 5, 0xffff);
  for (int lane = 0; lane < kLanes; lane++) {
    same.lane_addr[lane] = 0x3102 + lane % 2;
  }
  place_field(same);
  expect("16 lanes on two words", same, 1);

  // Lanes in pairs on shared words, and a lane's second word shared with the next lane's first
  Request pairs = field_request(false, 12, 3, 0xffff);
  for (int lane = 0; lane < kLanes; lane++) {
    pairs.lane_addr[lane] = 0x3200 + 4 * (lane / 2) * 3 + (lane % 2) * 3;
  }
  place_field(pairs);
  expect("lane pairs sharing words", pairs, subbank_load(pairs));

  // Random lone extracts and inserts
  for (int i = 0; i < 300; i++) {
    Request req;
    req.requester = kLsu;
    shapes.field(req, shapes.chance(0.5));
    runner.expect("random lone field request", req, subbank_load(req));
  }
  verdict("ldm_field_latency", bench, assertions, runner.ok, runner.reason);
}

void test_field_race() {
  std::printf("test ldm_field_race: inserts racing younger inserts, loads and stores on the same words\n");
  Bench bench;
  bench.rng.seed(37);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, 0x5000, 2048};
  Script script;
  script.attach(bench);
  int rounds = 0;
  int sent = 0;
  for (int round = 0; round < 300; round++) {
    const uint32_t byte = shapes.address();
    const uint16_t lanes = round % 3 == 0 ? 0x0001 : static_cast<uint16_t>(shapes.rng() | 1);

    // DSCP then ECN of one traffic-class byte in consecutive cycles
    Request dscp = field_request(true, 6, 0, lanes);
    Request ecn = field_request(true, 2, 6, lanes);
    shapes.fill_data(dscp);
    shapes.fill_data(ecn);
    for (int lane = 0; lane < kLanes; lane++) {
      dscp.lane_addr[lane] = (byte + 64 * lane) % kMemBytes;
      ecn.lane_addr[lane] = dscp.lane_addr[lane];
    }
    place_field(dscp);
    place_field(ecn);
    script.queue[kLsu].push_back(dscp);
    script.queue[kLsu].push_back(ecn);

    // A younger extract, block load, scatter and wide insert on the same words
    Request ext = field_request(false, 16, 0, lanes);
    for (int lane = 0; lane < kLanes; lane++) {
      ext.lane_addr[lane] = dscp.lane_addr[lane];
    }
    place_field(ext);
    Request load;
    load.requester = kLsu;
    load.addr = byte & ~3u;
    std::fill(std::begin(load.strb), std::end(load.strb), true);
    Request scatter;
    scatter.requester = kLsu;
    scatter.lanes = true;
    scatter.write = true;
    scatter.lane_en = lanes;
    shapes.fill_data(scatter);
    for (int lane = 0; lane < kLanes; lane++) {
      scatter.lane_word[lane] = static_cast<uint16_t>((dscp.lane_addr[lane] / 4 + (round & 1)) % kMemWords);
      for (int b = 0; b < 4; b++) {
        scatter.strb[lane * 4 + b] = shapes.chance(0.3);
      }
    }
    Request wide = field_request(true, 1 + static_cast<int>(shapes.uniform(32)),
                                 static_cast<int>(shapes.uniform(8)), lanes);
    shapes.fill_data(wide);
    for (int lane = 0; lane < kLanes; lane++) {
      wide.lane_addr[lane] = dscp.lane_addr[lane] + shapes.uniform(3);
    }
    place_field(wide);
    script.queue[kLsu].push_back(ext);
    script.queue[kLsu].push_back(load);
    script.queue[kLsu].push_back(scatter);
    script.queue[kLsu].push_back(wide);
    script.queue[kLsu].push_back(ext);

    // Another requester writes and reads the same words meanwhile
    Request host;
    host.requester = kHost;
    host.write = shapes.chance(0.5);
    host.addr = byte & ~7u;
    shapes.fill_data(host);
    for (int j = 0; j < 8; j++) {
      host.strb[j] = shapes.chance(0.6);
    }
    script.queue[kHost].push_back(host);
    sent += 8;
    rounds++;
    if (round % 10 == 9) {
      script.run(bench);
    }
  }
  script.run(bench);
  const uint64_t answered = bench.stats.responses;
  bench.check_memory();
  std::printf("  %d rounds, %llu responses\n", rounds, static_cast<unsigned long long>(answered));
  verdict("ldm_field_race", bench, assertions, answered == static_cast<uint64_t>(sent),
          "a request was not answered");
}

void test_field_rate() {
  std::printf("test ldm_field_rate: back-to-back 16-lane extracts of one field of 16 frames at ring placement\n");
  Bench bench;
  bench.rng.seed(41);
  const int assertions = bench.assertion_errors();
  Shapes shapes{bench.rng, 0, kMemBytes};
  constexpr int kExtracts = 4000;
  const double per_extract = back_to_back(bench, kLsu, kExtracts, [&](Request& req) {
    req = field_request(false, 1 + static_cast<int>(shapes.uniform(32)), static_cast<int>(shapes.uniform(8)), 0xffff);
    const uint32_t batch = 2048 * shapes.uniform(kMemBytes / 2048 - 1);
    const uint32_t offset = shapes.uniform(60);
    for (int lane = 0; lane < kLanes; lane++) {
      req.lane_addr[lane] = ring_frame(batch, lane) + offset;
    }
    place_field(req);
  });
  std::printf("  %.3f cycles per extract\n", per_extract);
  verdict("ldm_field_rate", bench, assertions, per_extract <= 1.0,
          "average " + std::to_string(per_extract) + " cycles per extract");
}

// Present requests and ingress writes in planned cycles
struct Timed {
  std::deque<Request> queue[kRequesters];
  std::deque<std::pair<uint64_t, Ingress>> ingress;
  int ingress_planned = 0;

  void attach(Bench& bench) {
    bench.generate = [this, &bench](int k, Request& req) {
      if (queue[k].empty() || queue[k].front().planned > bench.cycle) {
        return false;
      }
      req = queue[k].front();
      queue[k].pop_front();
      return true;
    };
    bench.generate_ingress = [this, &bench](Ingress& ing) {
      if (ingress.empty() || ingress.front().first > bench.cycle) {
        return false;
      }
      if (ingress.front().first != bench.cycle) {
        bench.error("ingress write presented after its planned cycle");
      }
      ing = ingress.front().second;
      ingress.pop_front();
      return true;
    };
  }

  // Keep each queue in planned order
  void add(Request req, uint64_t at, bool on_time = true) {
    req.planned = at;
    req.on_time = on_time;
    auto& q = queue[req.requester];
    auto it = std::upper_bound(q.begin(), q.end(), at, [](uint64_t c, const Request& r) { return c < r.planned; });
    q.insert(it, req);
  }

  void add_ingress(const Ingress& ing, uint64_t at) {
    auto it = std::upper_bound(ingress.begin(), ingress.end(), at,
                               [](uint64_t c, const std::pair<uint64_t, Ingress>& e) { return c < e.first; });
    ingress.insert(it, {at, ing});
    ingress_planned++;
  }

  bool empty() const {
    for (const auto& q : queue) {
      if (!q.empty()) {
        return false;
      }
    }
    return ingress.empty();
  }

  void run(Bench& bench) {
    while ((!empty() && !bench.stalled) || bench.any_presenting()) {
      bench.step();
    }
    bench.drain();
  }
};

void test_merge_distance() {
  std::printf("test ldm_merge_distance: a merging insert and another access to its words at distances -8 to 8\n");
  Bench bench;
  bench.rng.seed(43);
  const int assertions = bench.assertion_errors();
  constexpr uint32_t kRegion = 0x2000;
  constexpr uint32_t kRegionBytes = 0x2000;
  Shapes shapes{bench.rng, kRegion, kRegionBytes};
  fill_random(bench, shapes, kRegion, kRegionBytes);
  bench.ingress_meets_reads = true;
  Timed timed;
  timed.attach(bench);

  enum Kind { kLsuLoad, kCrcLoad, kScatter, kExtract, kInsert, kFillWrite, kHostWrite, kIngressWrite, kKinds };
  const char* const kind_name[kKinds] = {"lsu load",       "crc load",   "scatter",      "extract", "insert",
                                         "dma fill write", "host write", "ingress write"};
  constexpr int kRepeats = 5;
  int rounds = 0;
  uint64_t responses = 0;
  for (int repeat = 0; repeat < kRepeats; repeat++) {
    for (int distance = -8; distance <= 8; distance++) {
      for (int kind = 0; kind < kKinds; kind++) {
        // One load-store request per cycle, so another load-store request cannot share the insert's cycle
        const bool lsu_kind = kind == kLsuLoad || kind == kScatter || kind == kExtract || kind == kInsert;
        if (lsu_kind && distance == 0) {
          continue;
        }
        char name[96];
        std::snprintf(name, sizeof(name), "merge and %s at distance %d, repeat %d", kind_name[kind], distance, repeat);
        bench.label = name;

        // Insert with a partly covered first byte in one 64-byte block, some lanes on one word
        const uint32_t block = kRegion + 4 * shapes.uniform((kRegionBytes - kBlockBytes) / 4);
        const int lanes = 1 + static_cast<int>(shapes.uniform(4));
        Request insert = field_request(true, 1 + static_cast<int>(shapes.uniform(24)),
                                       1 + static_cast<int>(shapes.uniform(7)), static_cast<uint16_t>((1u << lanes) - 1));
        shapes.fill_data(insert);
        for (int lane = 0; lane < lanes; lane++) {
          if (lane > 0 && shapes.chance(0.4)) {
            insert.lane_addr[lane] = std::max(block, insert.lane_addr[lane - 1] - 1) + shapes.uniform(3);
          } else {
            insert.lane_addr[lane] = block + shapes.uniform(kBlockBytes - 8);
          }
          for (int b = 0; b < 4; b++) {
            insert.strb[lane * 4 + b] = true;
          }
        }
        place_field(insert);

        // The other access, on the insert's words
        const uint64_t at = bench.cycle + 12;
        const uint64_t other_at = at + distance;
        Request other;
        switch (kind) {
          case kLsuLoad:
          case kCrcLoad:
            other = block_request(kind == kLsuLoad ? kLsu : kCcu, false, block, true);
            break;
          case kScatter:
            other.requester = kLsu;
            other.lanes = true;
            other.write = true;
            other.lane_en = insert.lane_en;
            shapes.fill_data(other);
            for (int lane = 0; lane < lanes; lane++) {
              other.lane_word[lane] = static_cast<uint16_t>(insert.lane_addr[lane] / 4 + shapes.uniform(2));
              for (int b = 0; b < 4; b++) {
                other.strb[lane * 4 + b] = shapes.chance(0.5);
              }
            }
            break;
          case kExtract:
            other = field_request(false, 1 + static_cast<int>(shapes.uniform(32)), static_cast<int>(shapes.uniform(8)),
                                  insert.lane_en);
            std::copy(std::begin(insert.lane_addr), std::end(insert.lane_addr), std::begin(other.lane_addr));
            place_field(other);
            break;
          case kInsert:
            other = field_request(true, 1 + static_cast<int>(shapes.uniform(32)), static_cast<int>(shapes.uniform(8)),
                                  insert.lane_en);
            shapes.fill_data(other);
            for (int lane = 0; lane < lanes; lane++) {
              other.lane_addr[lane] = insert.lane_addr[lane] + shapes.uniform(3);
              for (int b = 0; b < 4; b++) {
                other.strb[lane * 4 + b] = true;
              }
            }
            place_field(other);
            break;
          case kFillWrite:
            other = block_request(kDmaFill, true, block, false);
            shapes.fill_data(other);
            for (int j = 0; j < kBlockBytes; j++) {
              other.strb[j] = shapes.chance(0.5);
            }
            break;
          case kHostWrite:
            other = block_request(kHost, true, insert.lane_addr[0] & ~7u, false);
            shapes.fill_data(other);
            for (int j = 0; j < 8; j++) {
              other.strb[j] = shapes.chance(0.6);
            }
            break;
          default:
            break;
        }
        timed.add(insert, at);
        if (kind == kIngressWrite) {
          // Ahead of the insert the ingress write may cover its bytes; behind it, ring use keeps
          // ingress off bytes that an outstanding request touches, so it writes only the others
          Ingress ing;
          ing.addr = block;
          const std::vector<uint32_t> field = touched_bytes(insert);
          for (int j = 0; j < kBlockBytes; j++) {
            const bool taken = std::find(field.begin(), field.end(), block + j) != field.end();
            ing.strb[j] = distance <= 0 || (!taken && shapes.chance(0.8));
            ing.data[j] = static_cast<uint8_t>(shapes.rng());
          }
          timed.add_ingress(ing, other_at);
        } else {
          timed.add(other, other_at);
        }

        // Read the words back once both are done
        timed.add(block_request(kCcu, false, block, true), at + 24, false);
        if (kind != kExtract) {
          Request extract = insert;
          extract.write = false;
          timed.add(extract, at + 25, false);
        }
        timed.run(bench);
        rounds++;
      }
    }
    std::printf("  repeat %d: %d rounds, %llu responses, %llu ingress writes\n", repeat, rounds,
                static_cast<unsigned long long>(bench.stats.responses),
                static_cast<unsigned long long>(bench.stats.ingress));
    std::fflush(stdout);
  }
  bench.label.clear();
  responses = bench.stats.responses;
  bench.check_memory();
  const bool all_ingress = bench.stats.ingress == static_cast<uint64_t>(timed.ingress_planned);
  std::printf("  %d rounds, %llu responses\n", rounds, static_cast<unsigned long long>(responses));
  verdict("ldm_merge_distance", bench, assertions, all_ingress, "an ingress write was not presented");
}

// Short requests of every kind that a port sends
struct Reuse {
  Shapes& shapes;

  // A gather whose lanes fall in a few sub-banks, so that lane slots finish at different times
  void crowded_lanes(Request& req, bool write) {
    shapes.lanes(req, write);
    const int banks = 1 + static_cast<int>(shapes.uniform(6));
    uint32_t bank[6];
    for (int i = 0; i < banks; i++) {
      bank[i] = shapes.uniform(kSubBanks);
    }
    const uint32_t rows = shapes.region_bytes / 4 / kSubBanks;
    const uint32_t first = shapes.region_lo / 4;
    for (int lane = 0; lane < kLanes; lane++) {
      req.lane_word[lane] = static_cast<uint16_t>(first + kSubBanks * shapes.uniform(rows) + bank[shapes.uniform(banks)]);
      if (!write) {
        continue;
      }
      for (int b = 0; b < 4; b++) {
        req.strb[lane * 4 + b] = shapes.chance(0.5);
      }
    }
    req.lane_en = static_cast<uint16_t>(shapes.rng() >> 5) | 1;
  }

  void make(int k, Request& req) {
    if (k == kLsu) {
      const uint32_t pick = shapes.uniform(6);
      if (pick == 0 || pick == 1) {
        shapes.block(req, pick == 1, 3);
      } else if (pick == 2 || pick == 3) {
        crowded_lanes(req, pick == 3);
      } else {
        shapes.field(req, pick == 5);
        req.lane_en &= static_cast<uint16_t>(shapes.rng());
        req.lane_en |= 1;
      }
    } else if (k == kHost) {
      shapes.host(req);
    } else if (k == kDmaFill) {
      shapes.block(req, true, static_cast<int>(shapes.uniform(3)));
    } else {
      shapes.block(req, false, k == kEgress ? 1 : 0);
    }
  }
};

void test_slot_reuse() {
  std::printf("test ldm_slot_reuse: back-to-back short requests with distinct tags on every port\n");
  Bench bench;
  bench.rng.seed(47);
  const int assertions = bench.assertion_errors();
  constexpr uint32_t kRegion = 0x1000;
  constexpr uint32_t kRegionBytes = 0x1000;
  Shapes shapes{bench.rng, kRegion, kRegionBytes};
  fill_random(bench, shapes, kRegion, kRegionBytes);
  Reuse reuse{shapes};
  bool ok = true;
  std::string reason;

  // Each port alone, valid in every cycle
  constexpr int kPerPort = 1500;
  for (int port = 0; port < kRequesters; port++) {
    bench.label = std::string("port ") + kRequesterName[port] + " alone";
    int issued = 0;
    bench.generate = [&](int k, Request& req) {
      if (k != port || issued >= kPerPort) {
        return false;
      }
      reuse.make(k, req);
      issued++;
      return true;
    };
    const uint64_t accepted_before = bench.stats.accepted[port];
    const uint64_t responses_before = bench.stats.responses;
    uint64_t first = 0;
    uint64_t last = 0;
    while ((issued < kPerPort && !bench.stalled) || bench.any_presenting()) {
      const uint64_t before = bench.stats.accepted[port];
      bench.step();
      if (bench.stats.accepted[port] != before) {
        first = before == accepted_before ? bench.cycle : first;
        last = bench.cycle;
      }
    }
    bench.drain();
    const uint64_t accepted = bench.stats.accepted[port] - accepted_before;
    const uint64_t answered = bench.stats.responses - responses_before;
    const double per_request = static_cast<double>(last - first) / static_cast<double>(accepted - 1);
    std::printf("  %s alone: %llu requests, %llu responses, %.3f cycles per request\n", kRequesterName[port],
                static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(answered), per_request);
    std::fflush(stdout);

    // Block streams with no conflict take one request per cycle, or one every 2 on the egress and host ports
    const bool stream = port != kLsu;
    const double limit = port == kEgress || port == kHost ? 2.0 : 1.0;
    if ((accepted != answered || (stream && per_request > limit)) && ok) {
      ok = false;
      reason = std::string(kRequesterName[port]) + " alone: " + std::to_string(answered) + " of " +
               std::to_string(accepted) + " answered, " + std::to_string(per_request) + " cycles per request";
    }
  }

  // Hold two slots of a block port behind a long insert on one sub-bank, so that a stream of blocks
  // elsewhere has one slot, which retires at its grant and takes the next block in the next cycle
  for (int port : {kLsu, kCcu, kEgress, kDma, kDmaFill}) {
    bench.label = std::string("port ") + kRequesterName[port] + " on one free slot";
    const uint32_t bank = shapes.uniform(kSubBanks);
    const uint32_t rows = kRegionBytes / 4 / kSubBanks;
    Script script;
    script.attach(bench);
    Request insert = field_request(true, 4, 2, 0xffff);
    shapes.fill_data(insert);
    for (int lane = 0; lane < kLanes; lane++) {
      insert.lane_addr[lane] = 4 * (kRegion / 4 + kSubBanks * ((lane * 5) % rows) + bank);
      for (int b = 0; b < 4; b++) {
        insert.strb[lane * 4 + b] = true;
      }
    }
    place_field(insert);
    script.queue[kLsu].push_back(insert);
    constexpr int kHeld = 2;
    constexpr int kStream = 16;
    for (int i = port == kLsu ? 1 : 0; i < kHeld + kStream; i++) {
      Request req;
      req.requester = port;
      if (port != kLsu) {
        reuse.make(port, req);
      } else if (i >= kHeld && i % 2 == 1) {
        // Load-store stream: blocks, and gathers or scatters of one word in each of 16 sub-banks past the insert's
        shapes.lanes(req, shapes.chance(0.5));
        for (int lane = 0; lane < kLanes; lane++) {
          req.lane_word[lane] =
              static_cast<uint16_t>(kRegion / 4 + kSubBanks * shapes.uniform(rows) + (bank + 1 + lane) % kSubBanks);
        }
        script.queue[port].push_back(req);
        continue;
      } else {
        shapes.block(req, shapes.chance(0.5), 0);
      }
      // Held blocks start on the insert's sub-bank, stream blocks cover 17 sub-banks past it
      const uint32_t first = i < kHeld ? bank : bank + 1 + shapes.uniform(kSubBanks - 17);
      req.addr = 4 * (kRegion / 4 + kSubBanks * shapes.uniform(rows - 1) + first % kSubBanks) + shapes.uniform(4);
      if (i < kHeld) {
        std::fill(std::begin(req.strb), std::end(req.strb), true);
      }
      script.queue[port].push_back(req);
    }
    std::vector<uint64_t> accepted_at;
    uint64_t held_done = UINT64_MAX;
    bench.on_response = [&](const Request& req, int latency) {
      if (req.requester == port && accepted_at.size() >= kHeld && req.accept_cycle < accepted_at[kHeld - 1]) {
        held_done = std::min(held_done, req.accept_cycle + latency);
      }
    };
    while ((!script.empty() && !bench.stalled) || bench.any_presenting()) {
      const uint64_t before = bench.stats.accepted[port];
      bench.step();
      if (bench.stats.accepted[port] != before) {
        accepted_at.push_back(bench.cycle);
      }
    }
    bench.drain();
    bench.on_response = nullptr;

    // Both held requests must still be in the window when the stream ends
    const uint64_t stream_end = accepted_at.back();
    const double per_request =
        static_cast<double>(stream_end - accepted_at[kHeld]) / static_cast<double>(kStream - 1);
    std::printf("  %s on one free slot: %.3f cycles per request, held requests answered from %lld cycles after the stream\n",
                kRequesterName[port], per_request, static_cast<long long>(held_done - stream_end));
    if ((accepted_at.size() != kHeld + kStream || held_done <= stream_end || per_request > 2.0) && ok) {
      ok = false;
      reason = std::string(kRequesterName[port]) + " on one free slot: " + std::to_string(per_request) +
               " cycles per request, held blocks done " + std::to_string(held_done) + ", stream done " +
               std::to_string(stream_end);
    }
  }

  // Every port at once
  bench.label = "every port";
  const uint64_t accepted_before = std::accumulate(std::begin(bench.stats.accepted), std::end(bench.stats.accepted), 0ull);
  const uint64_t responses_before = bench.stats.responses;
  bench.generate = [&](int k, Request& req) {
    reuse.make(k, req);
    return true;
  };
  for (int i = 0; i < 4000; i++) {
    bench.step();
  }
  bench.drain();
  const uint64_t accepted =
      std::accumulate(std::begin(bench.stats.accepted), std::end(bench.stats.accepted), 0ull) - accepted_before;
  const uint64_t answered = bench.stats.responses - responses_before;
  std::printf("  every port: %llu requests, %llu responses\n", static_cast<unsigned long long>(accepted),
              static_cast<unsigned long long>(answered));
  if (accepted != answered && ok) {
    ok = false;
    reason = "every port: " + std::to_string(answered) + " of " + std::to_string(accepted) + " answered";
  }
  bench.label.clear();
  bench.check_memory();
  verdict("ldm_slot_reuse", bench, assertions, ok, reason);
}

void test_ingress_meet() {
  std::printf("test ldm_ingress_meet: a gather, an insert and a block request meeting an ingress write on one sub-bank\n");
  Bench bench;
  bench.rng.seed(53);
  const int assertions = bench.assertion_errors();
  constexpr uint32_t kRegion = 0x4000;
  constexpr uint32_t kRegionBytes = 0x2000;
  constexpr uint32_t kRows = kRegionBytes / 4 / kSubBanks;
  Shapes shapes{bench.rng, kRegion, kRegionBytes};
  fill_random(bench, shapes, kRegion, kRegionBytes);
  bool ok = true;
  std::string reason;

  // Busy must cover a lone ingress write in the three cycles it takes to reach the RAM
  for (int round = 0; round < 4; round++) {
    bool sent = false;
    bench.generate_ingress = [&](Ingress& ing) {
      shapes.ingress(ing);
      const bool first = !sent;
      sent = true;
      return first;
    };
    int busy_cycles = 0;
    for (int i = 0; i < 3; i++) {
      bench.step();
      busy_cycles += bench.busy() ? 1 : 0;
    }
    bench.generate_ingress = nullptr;
    bench.drain();
    if (busy_cycles != 3 && ok) {
      ok = false;
      reason = "busy in " + std::to_string(busy_cycles) + " of the 3 cycles after a lone ingress write";
    }
  }

  bench.ingress_meets_reads = true;
  Timed timed;
  timed.attach(bench);

  enum Kind { kGather, kInsert, kBlockRead, kBlockWrite, kKinds };
  const char* const kind_name[kKinds] = {"gather", "insert", "block read", "block write"};
  const int readers[] = {kLsu, kCcu, kEgress, kDma, kHost};
  const int writers[] = {kLsu, kHost, kDmaFill};
  constexpr int kRepeats = 10;
  int rounds = 0;
  int early_reads[4] = {};
  int early_new[4] = {};
  for (int repeat = 0; repeat < kRepeats; repeat++) {
    for (int distance = -4; distance <= 4; distance++) {
      for (int kind = 0; kind < kKinds; kind++) {
        // Word met by ingress, and three other words of its sub-bank
        const uint32_t bank = shapes.uniform(kSubBanks);
        uint32_t word[4];
        for (int i = 0; i < 4; i++) {
          do {
            word[i] = kRegion / 4 + kSubBanks * (1 + shapes.uniform(kRows - 2)) + bank;
          } while (std::find(word, word + i, word[i]) != word + i);
        }
        const uint32_t met = word[0];
        Ingress ing;
        ing.addr = met * 4;
        for (int j = 0; j < kBlockBytes; j++) {
          ing.data[j] = static_cast<uint8_t>(shapes.rng());
          ing.strb[j] = j < 4;
        }

        Request req;
        int requester = kLsu;
        if (kind == kGather) {
          // Four lanes in the met sub-bank, the met word at a random place among them, the rest anywhere
          req.lanes = true;
          req.lane_en = static_cast<uint16_t>(shapes.rng()) | 0x000f;
          for (int lane = 0; lane < kLanes; lane++) {
            req.lane_word[lane] = static_cast<uint16_t>(shapes.address() / 4);
          }
          for (int lane = 0; lane < 4; lane++) {
            req.lane_word[lane] = static_cast<uint16_t>(word[lane]);
          }
          std::swap(req.lane_word[0], req.lane_word[shapes.uniform(4)]);
        } else if (kind == kInsert) {
          // A merge on the met word, and on other words of its sub-bank; a field of at most two bytes
          // leaves bytes for an earlier ingress write, which ring use keeps off the insert's bytes
          const int width = 1 + static_cast<int>(shapes.uniform(9));
          const int bit = 1 + static_cast<int>(shapes.uniform(7));
          const int bytes = (bit + width + 7) / 8;
          req = field_request(true, width, bit, 0x000f);
          shapes.fill_data(req);
          for (int lane = 0; lane < 4; lane++) {
            req.lane_addr[lane] = word[lane] * 4 + shapes.uniform(5 - bytes);
            for (int b = 0; b < 4; b++) {
              req.strb[lane * 4 + b] = true;
            }
          }
          std::swap(req.lane_addr[0], req.lane_addr[shapes.uniform(4)]);
          place_field(req);
          if (distance < 0) {
            const std::vector<uint32_t> field = touched_bytes(req);
            for (int j = 0; j < 4; j++) {
              ing.strb[j] = std::find(field.begin(), field.end(), met * 4 + j) == field.end();
            }
          }
        } else if (kind == kBlockRead) {
          requester = readers[shapes.uniform(5)];
          if (requester == kHost) {
            req = block_request(kHost, false, (met * 4) & ~7u, false);
            std::fill(req.strb, req.strb + 8, true);
          } else {
            req = block_request(requester, false, met * 4 - shapes.uniform(kBlockBytes - 3), true);
          }
        } else {
          // An earlier ingress write and the block write share the met word but no byte
          requester = writers[shapes.uniform(3)];
          const uint32_t addr = requester == kHost ? (met * 4) & ~7u : met * 4 - shapes.uniform(kBlockBytes - 3);
          req = block_request(requester, true, addr, false);
          shapes.fill_data(req);
          const int span = requester == kHost ? 8 : kBlockBytes;
          for (int j = 0; j < span; j++) {
            req.strb[j] = shapes.chance(0.5);
          }
          const uint32_t offset = met * 4 - addr;
          const uint32_t split = 1 + shapes.uniform(3);
          for (uint32_t b = 0; b < 4; b++) {
            req.strb[offset + b] = distance >= 0 || b < split;
            ing.strb[b] = distance >= 0 || b >= split;
          }
        }
        req.requester = requester;

        char name[96];
        std::snprintf(name, sizeof(name), "%s of %s at %+d from ingress, repeat %d", kind_name[kind],
                      kRequesterName[requester], distance, repeat);
        bench.label = name;
        const uint64_t at = bench.cycle + 10;
        timed.add_ingress(ing, at);
        timed.add(req, at + distance);
        timed.add(block_request(kCcu, false, met * 4, true), at + 16, false);
        const uint64_t new_before = bench.stats.alt_responses;
        timed.run(bench);
        rounds++;
        if (distance < 0 && !req.write) {
          early_reads[distance + 4]++;
          early_new[distance + 4] += static_cast<int>(bench.stats.alt_responses - new_before);
        }
      }
    }
    std::printf("  repeat %d: %d rounds, %llu responses\n", repeat, rounds,
                static_cast<unsigned long long>(bench.stats.responses));
    std::fflush(stdout);
  }
  bench.label.clear();
  for (int distance = -4; distance < 0; distance++) {
    std::printf("  reads accepted %d cycles ahead of the ingress write: %d of %d saw its bytes\n", -distance,
                early_new[distance + 4], early_reads[distance + 4]);
  }
  bench.check_memory();
  if (bench.stats.ingress != static_cast<uint64_t>(timed.ingress_planned) + 4 && ok) {
    ok = false;
    reason = "an ingress write was not presented";
  }
  verdict("ldm_ingress_meet", bench, assertions, ok, reason);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string only = argc > 1 ? argv[1] : "";
  if (argc > 2) {
    name_suffix = std::string("_") + argv[2];
  }
  auto want = [&](const char* name) { return only.empty() || only == name; };
  if (want("smoke")) {
    test_smoke();
  }
  if (want("mix")) {
    run_mix("ldm_random_mix", 101, 0, kMemBytes, 40000, 0.15, false);
    run_mix("ldm_random_idle", 102, 0x3000, 8192, 30000, 0.1, true);
    run_mix("ldm_hotspot_order", 103, 0x1f80, 256, 30000, 0.1, false);
  }
  if (want("conflicts")) {
    test_lane_conflicts();
  }
  if (want("starvation")) {
    test_starvation();
  }
  if (want("reset")) {
    test_reset();
  }
  if (want("rate")) {
    test_gather_rate();
    test_stream_rate(kCcu, "ldm_crc_stream_rate");
    test_stream_rate(kLsu, "ldm_lsu_stream_rate");
    test_stream_rate(kDma, "ldm_dma_read_stream_rate");
    test_stream_rate(kDmaFill, "ldm_dma_write_stream_rate", true);
    test_dma_both_rate();
  }
  if (want("ingress")) {
    test_ingress_stream();
  }
  if (want("field")) {
    test_field_sweep();
    test_field_latency();
    test_field_race();
    test_field_rate();
  }
  if (want("pipeline")) {
    test_merge_distance();
    test_slot_reuse();
    test_ingress_meet();
  }
  std::printf("ldm unit testbench: %d failed\n", failures);
  return failures == 0 ? 0 : 1;
}
