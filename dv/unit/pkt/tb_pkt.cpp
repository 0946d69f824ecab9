// Packet port unit testbench

#include <zlib.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "../bmt_wide_bits.h"
#include "Vbmt_pkt_port.h"
#include "verilated.h"

namespace {

#ifndef PKT_DMEM_BYTES
#define PKT_DMEM_BYTES 65536
#endif
constexpr uint32_t kMemBytes = PKT_DMEM_BYTES;
constexpr uint32_t kRingBase = kMemBytes / 2;
constexpr uint32_t kRingEnd = kMemBytes;
constexpr uint32_t kFrameMax = 9216;
constexpr int kBeat = 64;
constexpr int kLanes = 16;
constexpr int kRxqDepth = 64;
constexpr int kTxqDepth = 32;

// Queue instruction codes
constexpr int kRxPop = 0;
constexpr int kRxStat = 1;
constexpr int kRxMeta = 2;
constexpr int kTxSeg = 3;
constexpr int kTxMeta = 4;
constexpr int kTxPush = 5;

// End kinds of the ring segment
constexpr int kEndLength = 0;
constexpr int kEndLessFcs = 1;
constexpr int kEndFrame = 2;
constexpr int kEndNone = 3;

// Field positions of the packed port structures
constexpr int kCmdWordB = 0;
constexpr int kCmdWordA = 512;
constexpr int kCmdLaneEn = 1024;
constexpr int kCmdTag = 1040;
constexpr int kCmdSeq = 1044;
constexpr int kCmdHigh = 1052;
constexpr int kCmdOp = 1053;
constexpr int kRspData = 0;
constexpr int kRspTag = 512;
constexpr int kRspValid = 516;
constexpr int kOrderPerformSeq = 0;
constexpr int kOrderPerformValid = 8;
constexpr int kOrderEnterSeq = 9;
constexpr int kOrderEnterValid = 17;
constexpr int kReqTag = 0;
constexpr int kReqStrb = 516;
constexpr int kReqAddr = 852;
constexpr int kReqWrite = 870;
constexpr int kReqKind = 871;
constexpr int kLdmRspRdata = 0;
constexpr int kLdmRspTag = 512;
constexpr int kLdmRspValid = 516;
constexpr int kRingFree = 0;
constexpr int kRingWr = 18;
constexpr int kRingActive = 36;

int failures = 0;
std::string name_suffix;

uint32_t fcs_of(const uint8_t* data, size_t len) {
  return static_cast<uint32_t>(crc32(0L, data, static_cast<uInt>(len)));
}

uint32_t skew_of(int fid) { return 64 * ((fid >> 3) & 1) + 8 * (fid & 7); }

// One frame as offered on the ingress stream
struct WireFrame {
  std::string cls;
  uint64_t meta = 0;
  std::vector<uint8_t> bytes;
  bool upstream_err = false;
};

std::vector<WireFrame> load_frames(const std::string& path) {
  std::vector<WireFrame> frames;
  std::ifstream in(path);
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    WireFrame f;
    std::string meta, hex;
    fields >> f.cls >> meta >> hex;
    if (hex.empty()) {
      continue;
    }
    f.meta = std::stoull(meta, nullptr, 16);
    for (size_t i = 0; i + 1 < hex.size(); i += 2) {
      f.bytes.push_back(static_cast<uint8_t>(std::stoul(hex.substr(i, 2), nullptr, 16)));
    }
    frames.push_back(f);
  }
  return frames;
}

std::vector<WireFrame> g_frames;

std::vector<WireFrame> frames_of(const std::string& cls) {
  std::vector<WireFrame> out;
  for (const auto& f : g_frames) {
    if (f.cls == cls) {
      out.push_back(f);
    }
  }
  return out;
}

// Frame as ingress has taken it, by order since the last reset
struct RxFrame {
  WireFrame wire;
  std::vector<uint8_t> ref;  // bytes kept in the ring, with the test's rewrites
  uint32_t start = 0;
  uint32_t accepted = 0;     // wire bytes taken so far
  bool done = false;
  bool bad = false;
  bool truncated = false;
  int fid = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

// A tx descriptor as pushed, with what egress must send for it
struct TxDesc {
  int serial = -1;  // rx frame it names
  uint32_t seg1_addr = 0;
  int end_kind = kEndLessFcs;
  uint32_t seg1_len = 0;
  bool fcs = true;
  bool release = true;
  bool meta_staged = false;
  uint64_t meta = 0;
  bool seg2 = false;
  bool seg2_first = false;
  uint32_t seg2_addr = 0;
  uint32_t seg2_len = 0;
  int seq = 0;
};

struct OutFrame {
  std::vector<uint8_t> bytes;
  uint64_t first_user = 0;
  bool error = false;
  int beats = 0;
  int last_keep = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

struct Command {
  int op = 0;
  bool high = false;
  uint16_t lanes = 0;
  uint32_t word_a[kLanes] = {};
  uint32_t word_b[kLanes] = {};
  int seq = 0;
  std::function<void(const uint32_t*)> done;
};

struct PendingRead {
  uint64_t due = 0;
  int tag = 0;
  uint8_t data[kBeat] = {};
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(static_cast<int>(seed));
    ctx_->fatalOnError(false);
    dut_ = std::make_unique<Vbmt_pkt_port>(ctx_.get());
    mem_.assign(kMemBytes, 0);
    frame_at_.assign(kMemBytes, -1);
    for (uint32_t a = 0; a < kMemBytes; a++) {
      mem_[a] = static_cast<uint8_t>(rng_());
    }
    block_reset(8);
  }

  // Knobs
  double rx_idle = 0.0;
  int rx_beat_gap = 0;
  double rx_frame_period = 0.0;
  bool mem_one_in_two = false;
  double tx_ready_p = 1.0;
  double mem_ready_p = 1.0;
  int mem_latency = 5;
  bool strict_dr01 = true;
  bool order_enter_hold = false;
  bool order_perform_hold = false;
  // An access older than every descriptor of the test (sequence 0) is not yet performed
  bool order_perform_first = false;
  bool nothing_released = false;
  // Frames up to this one are known to be released: their releasing frame has left
  int released_upto = -1;

  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_ + static_cast<int>(ctx_->errorCount()); }
  std::vector<RxFrame>& rx() { return rx_; }
  std::vector<OutFrame>& out() { return out_; }
  std::deque<TxDesc>& tx_expect() { return tx_expect_; }
  std::vector<uint8_t>& mem() { return mem_; }

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    if (errors_ < 12) {
      char buf[512];
      va_list args;
      va_start(args, fmt);
      std::vsnprintf(buf, sizeof buf, fmt, args);
      va_end(args);
      std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), buf);
    }
    errors_++;
  }

  void offer(const WireFrame& f) { rx_offer_.push_back(f); }
  size_t offered_left() const { return rx_offer_.size(); }
  bool rx_idle_now() const { return rx_offer_.empty() && !rx_open_; }

  void command(Command c) { cmds_.push_back(std::move(c)); }
  bool commands_idle() const { return cmds_.empty() && !rsp_wait_; }
  size_t commands_left() const { return cmds_.size(); }

  // Both resets low, as a block reset with all peers reset
  void block_reset(int cycles) {
    // Drive the resets high first so that their falling edge is seen
    clear_inputs();
    dut_->rst_n = 1;
    dut_->core_rst_n = 1;
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->core_rst_n = 0;
    dut_->eval();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 1;
      dut_->eval();
      dut_->clk = 0;
      dut_->eval();
      cycle_++;
    }
    rx_open_ = false;
    rx_beat_ = 0;
    rx_offer_.clear();
    out_open_ = false;
    forget_core_state();
    dut_->rst_n = 1;
    dut_->core_rst_n = 1;
    core_up_cycle_ = cycle_;
  }

  // Core reset alone while the stream peers keep running
  void core_reset_start() {
    dut_->core_rst_n = 0;
    core_in_reset_ = true;
    forget_core_state();
  }
  void core_reset_end() {
    dut_->core_rst_n = 1;
    core_in_reset_ = false;
    core_up_cycle_ = cycle_;
  }

  // Writes by the test standing in for the program, in place or in scratch
  void program_write(uint32_t addr, const std::vector<uint8_t>& bytes) {
    for (size_t i = 0; i < bytes.size(); i++) {
      mem_[(addr + i) % kMemBytes] = bytes[i];
    }
  }

  void push_tx(const TxDesc& d) { tx_expect_.push_back(d); }

  int expected_fid(int serial) const { return serial & 0xFF; }

  void step() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    observe();
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }

  // Run until a condition holds or the cycle watchdog fires
  bool run_until(const std::function<bool()>& cond, uint64_t limit, const char* what) {
    const uint64_t stop = cycle_ + limit;
    while (!cond()) {
      if (cycle_ >= stop) {
        error("watchdog: %s not reached within %llu cycles", what, static_cast<unsigned long long>(limit));
        return false;
      }
      step();
    }
    return true;
  }

  bool tready_seen_low = false;
  uint64_t min_frame_interval = ~0ull;
  uint64_t last_first_beat_ = 0;
  uint64_t tready_low_cycles = 0;

  // Egress beats seen back to back while a frame is sent
  uint64_t tx_beats = 0;
  uint64_t tx_busy_cycles = 0;

  // Ring state as last seen
  uint32_t ring_wr = 0;
  uint32_t ring_free = 0;
  // Cycles in which the port reported the hold: write pointer at the free end between frames
  uint64_t ring_hold_cycles = 0;

  std::vector<int> release_order;

 private:
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vbmt_pkt_port> dut_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool core_in_reset_ = false;

  std::vector<uint8_t> mem_;
  std::vector<int> frame_at_;
  bool trace_ = std::getenv("PKT_TRACE") != nullptr;
  uint64_t core_up_cycle_ = 0;

  // Ingress driver
  std::deque<WireFrame> rx_offer_;
  bool rx_open_ = false;
  bool rx_valid_ = false;
  int rx_beat_ = 0;
  bool rx_dropping_ = false;  // tail of a frame cut by a core reset
  uint64_t rx_next_cycle_ = 0;
  double rx_period_base_ = 0.0;
  double rx_frames_started_ = 0.0;
  uint64_t mem_last_accept_ = ~0ull;
  std::vector<RxFrame> rx_;
  uint32_t prev_end_ = kRingBase;
  uint32_t next_start_ = kRingBase;

  // Egress capture
  bool out_open_ = false;
  OutFrame cur_out_;
  std::vector<OutFrame> out_;
  std::deque<TxDesc> tx_expect_;
  bool out_closing_expected_ = false;

  // Data memory reads
  std::deque<PendingRead> reads_;
  bool mem_ready_ = true;

  // Commands
  std::deque<Command> cmds_;
  bool rsp_wait_ = false;
  uint64_t rsp_taken_cycle_ = 0;
  Command rsp_cmd_;
  int cmd_tag_ = 0;

  void clear_inputs() {
    dut_->rx_tvalid = 0;
    dut_->rx_tlast = 0;
    dut_->rx_tkeep = 0;
    dut_->rx_tuser = 0;
    for (int w = 0; w < 16; w++) {
      dut_->rx_tdata[w] = 0;
    }
    dut_->tx_tready = 0;
    dut_->lsu_pkt_cmd_valid = 0;
    for (int w = 0; w < 33; w++) {
      dut_->lsu_pkt_cmd[w] = 0;
    }
    dut_->core_pkt_order = 0;
    dut_->ldm_pkt_egr_ready = 0;
    for (int w = 0; w < 17; w++) {
      dut_->ldm_pkt_egr_rsp[w] = 0;
    }
  }

  // A reset of the core loses the queues, the ring bookkeeping and any read in flight
  void forget_core_state() {
    rx_.clear();
    released_upto = -1;
    prev_end_ = kRingBase;
    next_start_ = kRingBase;
    std::fill(frame_at_.begin(), frame_at_.end(), -1);
    tx_expect_.clear();
    reads_.clear();
    cmds_.clear();
    rsp_wait_ = false;
    if (rx_open_) {
      rx_dropping_ = true;
    }
    if (out_open_ || (dut_->tx_tvalid && !dut_->tx_tlast)) {
      out_closing_expected_ = true;
    }
  }

  uint32_t place_after(uint32_t end, int fid) {
    const uint32_t word_end = (end + 3) & ~3u;
    const uint32_t base = (word_end + 127) & ~127u;
    if (base + skew_of(fid) + kFrameMax > kRingEnd) {
      return kRingBase + skew_of(fid);
    }
    return base + skew_of(fid);
  }

  void drive() {
    // Ingress beat
    if (!rx_valid_ && !rx_offer_.empty()) {
      const bool paced = rx_frame_period > 0.0 && !rx_open_
                       && static_cast<double>(cycle_) < rx_period_base_ + rx_frame_period * rx_frames_started_;
      const bool idle = (!rx_open_ && (std::uniform_real_distribution<double>(0, 1)(rng_) < rx_idle))
                      || (cycle_ < rx_next_cycle_) || paced;
      rx_valid_ = !idle;
    }
    if (rx_valid_) {
      const WireFrame& f = rx_offer_.front();
      const size_t off = static_cast<size_t>(rx_beat_) * kBeat;
      const size_t n = std::min<size_t>(kBeat, f.bytes.size() - off);
      const bool last = off + n >= f.bytes.size();
      uint32_t words[16] = {};
      for (size_t j = 0; j < n; j++) {
        words[j / 4] |= static_cast<uint32_t>(f.bytes[off + j]) << (8 * (j % 4));
      }
      for (int w = 0; w < 16; w++) {
        dut_->rx_tdata[w] = words[w];
      }
      dut_->rx_tkeep = (n == 64) ? ~0ull : ((1ull << n) - 1);
      dut_->rx_tlast = last;
      uint64_t user = 0;
      if (rx_beat_ == 0) {
        user = f.meta;
      }
      if (last) {
        user = (rx_beat_ == 0) ? ((f.meta & ~1ull) | (f.upstream_err ? 1 : 0)) : (f.upstream_err ? 1 : 0);
      }
      dut_->rx_tuser = user;
      dut_->rx_tvalid = 1;
    } else {
      dut_->rx_tvalid = 0;
    }

    // Egress ready
    dut_->tx_tready = std::uniform_real_distribution<double>(0, 1)(rng_) < tx_ready_p;

    // Data memory: ready, and the next response when due
    mem_ready_ = std::uniform_real_distribution<double>(0, 1)(rng_) < mem_ready_p;
    if (mem_one_in_two && mem_last_accept_ + 1 == cycle_) {
      mem_ready_ = false;
    }
    dut_->ldm_pkt_egr_ready = mem_ready_;
    for (int w = 0; w < 17; w++) {
      dut_->ldm_pkt_egr_rsp[w] = 0;
    }
    if (!reads_.empty() && reads_.front().due <= cycle_) {
      const PendingRead& r = reads_.front();
      for (int j = 0; j < kBeat; j++) {
        put_bits(dut_->ldm_pkt_egr_rsp, kLdmRspRdata + 8 * j, 8, r.data[j]);
      }
      put_bits(dut_->ldm_pkt_egr_rsp, kLdmRspTag, 4, r.tag);
      put_bits(dut_->ldm_pkt_egr_rsp, kLdmRspValid, 1, 1);
      reads_.pop_front();
    }

    // Order of the core's accesses
    uint32_t order = 0;
    const int oldest = tx_expect_.empty() ? 0 : tx_expect_.front().seq;
    if (order_enter_hold) {
      order |= 1u << kOrderEnterValid;
      order |= static_cast<uint32_t>((oldest - 1) & 0xFF) << kOrderEnterSeq;
    }
    if (order_perform_hold) {
      order |= 1u << kOrderPerformValid;
      order |= static_cast<uint32_t>((oldest - 1) & 0xFF) << kOrderPerformSeq;
    }
    if (order_perform_first) {
      order |= 1u << kOrderPerformValid;
      order &= ~(0xFFu << kOrderPerformSeq);
    }
    dut_->core_pkt_order = order;

    // Queue instruction
    if (!cmds_.empty() && !rsp_wait_) {
      const Command& c = cmds_.front();
      for (int w = 0; w < 33; w++) {
        dut_->lsu_pkt_cmd[w] = 0;
      }
      for (int i = 0; i < kLanes; i++) {
        put_bits(dut_->lsu_pkt_cmd, kCmdWordA + 32 * i, 32, c.word_a[i]);
        put_bits(dut_->lsu_pkt_cmd, kCmdWordB + 32 * i, 32, c.word_b[i]);
      }
      put_bits(dut_->lsu_pkt_cmd, kCmdLaneEn, 16, c.lanes);
      put_bits(dut_->lsu_pkt_cmd, kCmdTag, 4, cmd_tag_);
      put_bits(dut_->lsu_pkt_cmd, kCmdSeq, 8, c.seq & 0xFF);
      put_bits(dut_->lsu_pkt_cmd, kCmdHigh, 1, c.high);
      put_bits(dut_->lsu_pkt_cmd, kCmdOp, 3, c.op);
      dut_->lsu_pkt_cmd_valid = 1;
    } else {
      dut_->lsu_pkt_cmd_valid = 0;
    }
  }

  bool room_for(uint32_t start, const std::vector<int>& held) const {
    for (int s : held) {
      const uint32_t lo = rx_[s].start;
      const uint32_t hi = rx_[s].start + ((static_cast<uint32_t>(rx_[s].ref.size()) + 3) & ~3u);
      const uint32_t hi_now = rx_[s].done ? hi : rx_[s].start + kFrameMax;
      if (start < hi_now && lo < start + kFrameMax) {
        return false;
      }
    }
    return true;
  }

  void observe() {
    observe_ring();
    observe_ingress_write();
    observe_rx();
    observe_mem();
    observe_tx();
    observe_cmd();
  }

  void observe_ring() {
    const uint64_t ring = dut_->pkt_core_ring;
    const bool active = (ring >> kRingActive) & 1;
    ring_wr = static_cast<uint32_t>((ring >> kRingWr) & 0x3FFFF);
    ring_free = static_cast<uint32_t>((ring >> kRingFree) & 0x3FFFF);
    if (!active || core_in_reset_) {
      return;
    }
    // Write pointer: the end of the beats written of an open frame, else the
    // next start, or the free end while ingress holds off the next frame
    uint32_t expect = next_start_;
    bool between = true;
    if (!rx_.empty() && !rx_.back().done) {
      const RxFrame& f = rx_.back();
      const uint32_t beats = std::min<uint32_t>((f.accepted + kBeat - 1) / kBeat, kFrameMax / kBeat);
      expect = f.start + kBeat * beats;
      between = false;
    }
    if ((ring_wr % kMemBytes) == (expect % kMemBytes)) {
      return;
    }
    if (between && ring_wr == ring_free) {
      ring_hold_cycles++;
      return;
    }
    error("ring write pointer 0x%05x, expected 0x%05x%s", ring_wr, expect,
          between ? " or the free end while ingress holds" : "");
  }

  void observe_ingress_write() {
    if (!dut_->pkt_ldm_ing_valid) {
      return;
    }
    const uint32_t addr = dut_->pkt_ldm_ing_addr;
    const uint64_t strb = dut_->pkt_ldm_ing_strb;
    if (trace_) {
      std::printf("    %llu: ingress write 0x%05x\n", static_cast<unsigned long long>(cycle_), addr);
    }
    if (addr % 4 != 0 || addr < kRingBase || addr + kBeat > kRingEnd) {
      error("ingress write at 0x%05x outside the ring or unaligned", addr);
      return;
    }
    for (int j = 0; j < kBeat; j++) {
      if ((strb >> j) & 1) {
        mem_[addr + j] = static_cast<uint8_t>(dut_->pkt_ldm_ing_data[j / 4] >> (8 * (j % 4)));
      }
    }
    for (int w = 0; w < 16; w++) {
      const uint64_t word_strb = (strb >> (4 * w)) & 0xF;
      if (word_strb != 0 && word_strb != 0xF) {
        error("ingress write strobes a part of a word");
      }
    }
  }

  void observe_rx() {
    if (!dut_->rx_tvalid) {
      return;
    }
    const bool ready = dut_->rx_tready;
    // Ready is low in the first cycle after a reset ends, which is not backpressure
    if (!ready && !core_in_reset_ && cycle_ > core_up_cycle_ + 1) {
      if (trace_ && !tready_seen_low) {
        std::printf("    %llu: tready low, %zu frames taken, ring free 0x%05x wr 0x%05x\n",
                    static_cast<unsigned long long>(cycle_), rx_.size(), ring_free, ring_wr);
      }
      tready_seen_low = true;
      tready_low_cycles++;
    }
    if (rx_open_ && !ready && !core_in_reset_ && !rx_dropping_ && cycle_ > core_up_cycle_ + 1) {
      error("tready low inside a frame");
    }
    // Frames whose releasing descriptor has finished are surely released, so
    // with room even when every later frame is held, tready must be high
    if (!nothing_released && !ready && !rx_open_ && !core_in_reset_ && cycle_ > core_up_cycle_ + 1) {
      std::vector<int> held;
      for (size_t k = static_cast<size_t>(released_upto + 1); k < rx_.size(); k++) {
        held.push_back(static_cast<int>(k));
      }
      if (room_for(next_start_, held) && held.size() < static_cast<size_t>(kRxqDepth)) {
        error("tready low before frame %zu at 0x%05x with room in the ring and the queue", rx_.size(),
              next_start_);
      }
    }
    // With nothing released every frame taken is held, so the room is known exactly
    if (nothing_released && !rx_open_ && !core_in_reset_ && cycle_ > core_up_cycle_ + 1) {
      std::vector<int> held;
      for (size_t k = 0; k < rx_.size(); k++) {
        held.push_back(static_cast<int>(k));
      }
      const bool room = room_for(next_start_, held) && rx_.size() < static_cast<size_t>(kRxqDepth);
      if (room != ready) {
        error("tready %d before frame %zu at 0x%05x, but the ring %s room", ready, rx_.size(), next_start_,
              room ? "has" : "lacks");
      }
    }
    if (!ready) {
      return;
    }
    WireFrame& f = rx_offer_.front();
    const size_t off = static_cast<size_t>(rx_beat_) * kBeat;
    const size_t n = std::min<size_t>(kBeat, f.bytes.size() - off);
    const bool last = off + n >= f.bytes.size();
    if (rx_beat_ == 0 && !rx_dropping_) {
      RxFrame r;
      r.wire = f;
      r.fid = expected_fid(static_cast<int>(rx_.size()));
      r.start = next_start_;
      r.first_cycle = cycle_;
      rx_.push_back(r);
    }
    if (!rx_dropping_) {
      RxFrame& r = rx_.back();
      for (size_t j = 0; j < n; j++) {
        if (off + j < kFrameMax) {
          r.ref.push_back(f.bytes[off + j]);
          frame_at_[r.start + off + j] = static_cast<int>(rx_.size() - 1);
        }
      }
      r.accepted = static_cast<uint32_t>(off + n);
      if (last) {
        r.done = true;
        r.last_cycle = cycle_;
        r.truncated = f.bytes.size() > kFrameMax;
        const bool fcs_ok = f.bytes.size() >= 4
            && fcs_of(f.bytes.data(), f.bytes.size() - 4)
                   == (static_cast<uint32_t>(f.bytes[f.bytes.size() - 4]) | (f.bytes[f.bytes.size() - 3] << 8)
                       | (f.bytes[f.bytes.size() - 2] << 16) | (static_cast<uint32_t>(f.bytes[f.bytes.size() - 1]) << 24));
        r.bad = !fcs_ok || f.upstream_err || r.truncated;
        prev_end_ = r.start + static_cast<uint32_t>(r.ref.size());
        next_start_ = place_after(prev_end_, expected_fid(static_cast<int>(rx_.size())));
      }
    }
    if (rx_beat_ == 0) {
      if (rx_frames_started_ == 0.0) {
        rx_period_base_ = static_cast<double>(cycle_);
      }
      rx_frames_started_ += 1.0;
      if (last_first_beat_ != 0) {
        min_frame_interval = std::min<uint64_t>(min_frame_interval, cycle_ - last_first_beat_);
      }
      last_first_beat_ = cycle_;
    }
    rx_open_ = !last;
    rx_beat_ = last ? 0 : rx_beat_ + 1;
    rx_valid_ = false;
    rx_next_cycle_ = cycle_ + 1 + static_cast<uint64_t>(rx_beat_gap);
    if (last) {
      rx_dropping_ = false;
      rx_offer_.pop_front();
    }
  }

  void observe_mem() {
    if (!dut_->pkt_ldm_egr_valid || !mem_ready_) {
      return;
    }
    mem_last_accept_ = cycle_;
    if (order_enter_hold) {
      error("egress read issued while an older load-store request is outside the window");
    }
    const auto& req = dut_->pkt_ldm_egr_req;
    const uint32_t addr = static_cast<uint32_t>(get_bits(req, kReqAddr, 18));
    const uint64_t strb = get_bits(req, kReqStrb, 64);
    if (get_bits(req, kReqWrite, 1) || get_bits(req, kReqKind, 1)) {
      error("egress request is not a block read");
    }
    if (trace_) {
      std::printf("    %llu: egress read 0x%05x strb %016llx\n", static_cast<unsigned long long>(cycle_), addr,
                  static_cast<unsigned long long>(strb));
    }
    PendingRead r;
    r.due = cycle_ + static_cast<uint64_t>(mem_latency);
    r.tag = static_cast<int>(get_bits(req, kReqTag, 4));
    for (int j = 0; j < kBeat; j++) {
      if ((strb >> j) & 1) {
        const uint32_t a = (addr + j) % kMemBytes;
        r.data[j] = mem_[a];
        check_read_byte(a);
      }
    }
    reads_.push_back(r);
  }

  // A ring byte may be read only once its frame has written it, and until
  // tlast only when it is at least 4 bytes behind the bytes taken
  void check_read_byte(uint32_t a) {
    if (a < kRingBase) {
      return;
    }
    const int s = frame_at_[a];
    if (s < 0) {
      error("egress read of ring byte 0x%05x that no frame has written", a);
      return;
    }
    const RxFrame& f = rx_[s];
    const uint32_t pos = a - f.start;
    if (!f.done) {
      const uint32_t limit = strict_dr01 ? (f.accepted >= 4 ? f.accepted - 4 : 0) : f.accepted;
      if (pos >= limit) {
        error("egress read of byte %u of open frame %d with %u bytes taken", pos, s, f.accepted);
      }
    }
  }

  void observe_tx() {
    if (dut_->tx_tvalid) {
      tx_busy_cycles += out_open_ ? 1 : 0;
    }
    if (!(dut_->tx_tvalid && dut_->tx_tready)) {
      return;
    }
    tx_beats++;
    const uint64_t keep = dut_->tx_tkeep;
    int n = 0;
    while (n < 64 && ((keep >> n) & 1)) {
      n++;
    }
    if (n < 64 && (keep >> n) != 0) {
      error("egress tkeep 0x%016llx is not contiguous", static_cast<unsigned long long>(keep));
    }
    if (n == 0) {
      error("egress beat keeps no byte%s", dut_->tx_tlast ? ", with tlast" : "");
    }
    if (!out_open_) {
      cur_out_ = OutFrame();
      cur_out_.first_user = dut_->tx_tuser;
      cur_out_.first_cycle = cycle_;
      out_open_ = true;
    }
    for (int j = 0; j < n; j++) {
      cur_out_.bytes.push_back(static_cast<uint8_t>(dut_->tx_tdata[j / 4] >> (8 * (j % 4))));
    }
    cur_out_.beats++;
    if (!dut_->tx_tlast && n != 64) {
      error("egress beat before tlast has %d bytes", n);
    }
    if (dut_->tx_tlast) {
      cur_out_.error = dut_->tx_tuser & 1;
      cur_out_.last_keep = n;
      cur_out_.last_cycle = cycle_;
      out_open_ = false;
      if (out_closing_expected_) {
        out_closing_expected_ = false;
        if (n != 1 || !cur_out_.error) {
          error("frame cut by a core reset was not closed by a one-byte error beat");
        }
        return;
      }
      out_.push_back(cur_out_);
    }
  }

  void observe_cmd() {
    // An instruction is answered after it acts; a push may wait for room first
    if (rsp_wait_ && get_bits(dut_->pkt_lsu_rsp, kRspValid, 1)) {
      if (static_cast<int>(get_bits(dut_->pkt_lsu_rsp, kRspTag, 4)) != cmd_tag_) {
        error("queue instruction answered with the wrong tag");
      }
      uint32_t data[kLanes];
      for (int i = 0; i < kLanes; i++) {
        data[i] = static_cast<uint32_t>(get_bits(dut_->pkt_lsu_rsp, kRspData + 32 * i, 32));
      }
      rsp_wait_ = false;
      cmd_tag_ = (cmd_tag_ + 1) & 0xF;
      if (rsp_cmd_.done) {
        rsp_cmd_.done(data);
      }
    } else if (rsp_wait_ && rsp_cmd_.op != kTxPush && cycle_ > rsp_taken_cycle_ + 2) {
      error("queue instruction not answered two cycles after it was taken");
      rsp_wait_ = false;
    } else if (get_bits(dut_->pkt_lsu_rsp, kRspValid, 1)) {
      error("queue instruction answered with none outstanding");
    }
    if (dut_->lsu_pkt_cmd_valid && dut_->pkt_lsu_cmd_ready) {
      rsp_cmd_ = cmds_.front();
      cmds_.pop_front();
      rsp_wait_ = true;
      rsp_taken_cycle_ = cycle_;
    }
  }

 public:
  void mark_core_up() { core_up_cycle_ = cycle_; }
  bool out_open() const { return out_open_; }
  const OutFrame& open_frame() const { return cur_out_; }
  bool rx_open() const { return rx_open_; }
  Vbmt_pkt_port* dut() { return dut_.get(); }
};

// Descriptor words
uint32_t tx_word_a(const TxDesc& d, int fid) {
  return (d.seg1_addr & 0x3FFFF) | (static_cast<uint32_t>(fid & 0xFF) << 18)
       | (static_cast<uint32_t>(d.end_kind) << 26) | (d.fcs ? 1u << 28 : 0) | (d.release ? 1u << 29 : 0)
       | (d.meta_staged ? 1u << 30 : 0) | (d.seg2 ? 1u << 31 : 0);
}

uint32_t tx_word_b(const TxDesc& d) { return (d.seg1_len & 0x3FFF) | (d.seg2_first ? 1u << 14 : 0); }

// What egress must send for a descriptor, from the test's own copy of the frames
std::vector<uint8_t> expected_frame(Bench& b, const TxDesc& d, bool& bad, bool& send) {
  std::vector<uint8_t> ring;
  bad = false;
  const RxFrame* f = d.serial >= 0 ? &b.rx()[d.serial] : nullptr;
  if (d.end_kind != kEndNone && f) {
    const uint32_t off = d.seg1_addr - f->start;
    uint32_t end = 0;
    if (d.end_kind == kEndLength) {
      end = off + d.seg1_len;
    } else if (d.end_kind == kEndLessFcs) {
      end = static_cast<uint32_t>(f->ref.size()) - 4;
    } else {
      end = static_cast<uint32_t>(f->ref.size());
    }
    for (uint32_t p = off; p < end; p++) {
      ring.push_back(f->ref[p]);
    }
    bad = f->bad;
  }
  std::vector<uint8_t> scratch;
  if (d.seg2) {
    for (uint32_t p = 0; p < d.seg2_len; p++) {
      scratch.push_back(b.mem()[d.seg2_addr + p]);
    }
  }
  std::vector<uint8_t> out = d.seg2_first ? scratch : ring;
  const auto& tail = d.seg2_first ? ring : scratch;
  out.insert(out.end(), tail.begin(), tail.end());
  send = !out.empty();
  if (send && d.fcs) {
    uint32_t fcs = fcs_of(out.data(), out.size());
    if (bad) {
      fcs = ~fcs;
    }
    for (int k = 0; k < 4; k++) {
      out.push_back(static_cast<uint8_t>(fcs >> (8 * k)));
    }
  }
  return out;
}

// The test's program: takes visible frames in batches and queues descriptors
class Program {
 public:
  Program(Bench& b, uint32_t seed) : b_(b), rng_(seed) {}

  // Choice of descriptor per frame
  std::function<TxDesc(int serial)> make;
  int popped = 0;
  bool random_lanes = false;
  int seq = 1;
  std::vector<TxDesc> pushed;
  int completed = 0;  // descriptors whose output was checked
  int dropped = 0;

  void tick() {
    if (!b_.commands_idle()) {
      return;
    }
    if (!pending_.empty()) {
      issue_push();
      return;
    }
    // Take up to 16 frames, one per active lane
    uint16_t lanes = 0xFFFF;
    if (random_lanes) {
      lanes = static_cast<uint16_t>(rng_());
      if (lanes == 0) {
        lanes = 1;
      }
    }
    Command c;
    c.op = kRxPop;
    c.lanes = lanes;
    c.done = [this, lanes](const uint32_t* data) {
      int rank = 0;
      for (int i = 0; i < kLanes; i++) {
        const bool valid = data[i] >> 31;
        if (!((lanes >> i) & 1)) {
          if (data[i] != 0) {
            b_.error("RXPOP wrote lane %d, which is off", i);
          }
          continue;
        }
        if (!valid) {
          continue;
        }
        const int serial = popped + rank;
        rank++;
        if (serial >= static_cast<int>(b_.rx().size())) {
          b_.error("RXPOP returned a frame whose first beat was not taken");
          continue;
        }
        const RxFrame& f = b_.rx()[serial];
        const uint32_t start = data[i] & 0x3FFFF;
        const int fid = (data[i] >> 18) & 0xFF;
        if (start != f.start || fid != f.fid) {
          b_.error("RXPOP lane %d: frame %d at 0x%05x, expected %d at 0x%05x", i, fid, start, f.fid, f.start);
        }
        pending_.push_back(serial);
      }
      // Lanes beyond the frames visible get nothing, and active lanes fill in order
      popped += rank;
    };
    b_.command(c);
  }

  void issue_push() {
    const int batch = std::min<int>(static_cast<int>(pending_.size()), 16);
    Command stage;
    stage.op = kTxSeg;
    Command meta;
    meta.op = kTxMeta;
    Command push;
    push.op = kTxPush;
    bool need_seg = false;
    bool need_meta = false;
    // Spread the descriptors over random lanes, kept in lane order
    std::vector<int> lanes(kLanes);
    for (int i = 0; i < kLanes; i++) {
      lanes[i] = i;
    }
    if (random_lanes) {
      std::shuffle(lanes.begin(), lanes.end(), rng_);
      std::sort(lanes.begin(), lanes.begin() + batch);
    }
    for (int k = 0; k < batch; k++) {
      const int lane = lanes[k];
      const int serial = pending_.front();
      pending_.pop_front();
      TxDesc d = make(serial);
      d.serial = d.end_kind == kEndNone && !d.release ? -1 : serial;
      d.seq = seq;
      const int fid = b_.rx()[serial].fid;
      push.lanes |= static_cast<uint16_t>(1u << lane);
      push.word_a[lane] = tx_word_a(d, fid);
      push.word_b[lane] = tx_word_b(d);
      if (d.seg2) {
        need_seg = true;
        stage.lanes |= static_cast<uint16_t>(1u << lane);
        stage.word_a[lane] = (d.seg2_addr & 0x3FFFF) | (d.seg2_len << 18);
      }
      if (d.meta_staged) {
        need_meta = true;
        meta.lanes |= static_cast<uint16_t>(1u << lane);
        meta.word_a[lane] = static_cast<uint32_t>(d.meta);
        meta.word_b[lane] = static_cast<uint32_t>(d.meta >> 32);
      }
      d.serial = serial;
      b_.push_tx(d);
      pushed.push_back(d);
    }
    push.seq = seq;
    seq = (seq + 1) & 0xFF;
    if (need_seg) {
      b_.command(stage);
    }
    if (need_meta) {
      b_.command(meta);
    }
    b_.command(push);
  }

  // Match finished egress frames with the descriptors in order
  void check_outputs() {
    auto& out = b_.out();
    while (!b_.tx_expect().empty()) {
      TxDesc d = b_.tx_expect().front();
      bool bad = false;
      bool send = false;
      const RxFrame& f = b_.rx()[d.serial];
      if (!f.done) {
        return;
      }
      const std::vector<uint8_t> want = expected_frame(b_, d, bad, send);
      if (!send) {
        b_.tx_expect().pop_front();
        dropped++;
        continue;
      }
      if (out.empty()) {
        return;
      }
      const OutFrame got = out.front();
      out.erase(out.begin());
      b_.tx_expect().pop_front();
      completed++;
      if (d.release) {
        b_.released_upto = std::max(b_.released_upto, d.serial);
      }
      // Ingress reads metadata bit 0 as zero on a frame of one beat
      const uint64_t rx_meta = f.wire.bytes.size() <= static_cast<size_t>(kBeat) ? (f.wire.meta & ~1ull) : f.wire.meta;
      const uint64_t want_meta = d.meta_staged ? d.meta : rx_meta;
      const bool one_beat = got.beats == 1;
      const uint64_t meta_mask = one_beat ? ~1ull : ~0ull;
      if (got.bytes != want) {
        size_t at = 0;
        while (at < got.bytes.size() && at < want.size() && got.bytes[at] == want[at]) {
          at++;
        }
        b_.error("egress frame for rx frame %d: %zu bytes, expected %zu, first difference at byte %zu",
                 d.serial, got.bytes.size(), want.size(), at);
        if (std::getenv("PKT_DUMP")) {
          for (size_t k = at; k < std::min<size_t>(at + 8, std::min(got.bytes.size(), want.size())); k++) {
            std::printf("    byte %zu: got %02x want %02x\n", k, got.bytes[k], want[k]);
          }
        }
      }
      if (((got.first_user ^ (want_meta & ~(one_beat ? 1ull : 0))) & meta_mask) != 0) {
        b_.error("egress metadata for rx frame %d: 0x%016llx, expected 0x%016llx", d.serial,
                 static_cast<unsigned long long>(got.first_user), static_cast<unsigned long long>(want_meta));
      }
      if (got.error != bad) {
        b_.error("egress error flag for rx frame %d is %d, expected %d", d.serial, got.error, bad);
      }
    }
  }

  bool idle() const { return pending_.empty(); }

 private:
  Bench& b_;
  std::mt19937 rng_;
  std::deque<int> pending_;
};

void report(const std::string& name, Bench& b, bool extra_ok = true, const std::string& note = "") {
  const std::string full = name + name_suffix;
  if (b.errors() == 0 && extra_ok) {
    std::printf("PASS %s%s%s\n", full.c_str(), note.empty() ? "" : ": ", note.c_str());
  } else {
    std::printf("FAIL %s: %d errors%s%s\n", full.c_str(), b.errors(), note.empty() ? "" : ", ", note.c_str());
    failures++;
  }
  std::fflush(stdout);
}

TxDesc forward_in_place(Bench& b, int serial) {
  TxDesc d;
  d.seg1_addr = b.rx()[serial].start;
  d.end_kind = kEndLessFcs;
  return d;
}

// Cycle of the first egress beat of each frame sent, in order
std::vector<uint64_t> first_out_;

// Forward every frame of a list and check every output
void run_forward(Bench& b, Program& p, const std::vector<WireFrame>& frames, uint64_t limit, const char* what) {
  for (const auto& f : frames) {
    b.offer(f);
  }
  const size_t total = frames.size();
  first_out_.clear();
  b.run_until(
      [&] {
        p.tick();
        if (b.out_open() && first_out_.size() < static_cast<size_t>(p.completed + p.dropped) + b.out().size() + 1) {
          first_out_.push_back(b.cycle());
        }
        p.check_outputs();
        return static_cast<size_t>(p.completed + p.dropped) >= total;
      },
      limit, what);
  b.run_until([&] { return !b.out_open() && b.commands_idle(); }, 2000, "egress and commands idle");
  p.check_outputs();
  if (!b.out().empty()) {
    b.error("%zu egress frames without a descriptor", b.out().size());
  }
}

// Placement with the 128-byte skew, no wrap, descriptors, status and metadata
void test_placement(const char* name, uint32_t seed) {
  Bench b(seed);
  Program p(b, seed + 1);
  p.make = [&](int s) { return forward_in_place(b, s); };
  p.random_lanes = true;
  auto frames = frames_of("mix");
  frames.resize(std::min<size_t>(frames.size(), 200));
  run_forward(b, p, frames, 400000, "placement frames forwarded");
  // Every frame sits at its placement and no frame runs past the ring end
  int wraps = 0;
  for (size_t s = 0; s < b.rx().size(); s++) {
    const RxFrame& f = b.rx()[s];
    if (f.start + f.ref.size() > kRingEnd) {
      b.error("frame %zu runs past the ring end", s);
    }
    if (s > 0 && f.start < b.rx()[s - 1].start) {
      wraps++;
    }
  }
  report(name, b, wraps > 0 || kMemBytes > 65536, "ring wrapped " + std::to_string(wraps) + " times");
}

// Drop and release frames from serial first to last with one descriptor each
void drop_frames(Bench& b, int first, int last, int seq) {
  Command c;
  c.op = kTxPush;
  c.seq = seq;
  for (int k = first; k <= last;) {
    c.lanes = 0;
    for (int lane = 0; lane < kLanes && k <= last; lane++, k++) {
      TxDesc d;
      d.end_kind = kEndNone;
      d.release = true;
      d.serial = k;
      d.seq = seq;
      c.lanes |= static_cast<uint16_t>(1u << lane);
      c.word_a[lane] = tx_word_a(d, b.rx()[k].fid);
      c.word_b[lane] = 0;
    }
    b.command(c);
  }
}

// Status, length and metadata of good, bad-FCS, upstream-error and overlong frames
void test_status(const char* name, uint32_t seed) {
  Bench b(seed);
  std::vector<WireFrame> frames;
  auto mix = frames_of("mix");
  for (int i = 0; i < 12; i++) {
    WireFrame f = mix[i];
    if (i % 4 == 1) {
      f.bytes[f.bytes.size() - 1 - (i % 3)] ^= 0x40;
    }
    if (i % 4 == 2) {
      f.upstream_err = true;
    }
    frames.push_back(f);
  }
  for (const auto& f : frames_of("over")) {
    frames.push_back(f);
  }
  for (const auto& f : frames_of("jumbo")) {
    frames.push_back(f);
  }
  // Frames ending one byte into a beat, and one frame of a single beat
  for (const auto& f : mix) {
    if (f.bytes.size() % kBeat == 1 && frames.size() < 30) {
      frames.push_back(f);
    }
  }
  WireFrame one = mix[0];
  one.bytes.resize(60);
  const uint32_t fcs = fcs_of(one.bytes.data(), 60);
  for (int k = 0; k < 4; k++) {
    one.bytes.push_back(static_cast<uint8_t>(fcs >> (8 * k)));
  }
  frames.push_back(one);

  // Offer a group that fits the ring, read every frame's record, then drop the group
  int checked = 0;
  int seq = 1;
  size_t next = 0;
  int popped = 0;
  while (next < frames.size() && b.errors() == 0) {
    uint32_t bytes = 0;
    const size_t group_start = b.rx().size();
    while (next < frames.size() && bytes + frames[next].bytes.size() + 256 < (kRingEnd - kRingBase) / 2
           && b.rx().size() + (next - group_start) < group_start + kLanes) {
      bytes += static_cast<uint32_t>(frames[next].bytes.size()) + 256;
      b.offer(frames[next++]);
    }
    b.run_until([&] { return b.rx_idle_now(); }, 40000, "frames taken");
    for (int k = 0; k < 4; k++) {
      b.step();
    }
    const int n = static_cast<int>(b.rx().size() - group_start);
    const size_t base = group_start;
    Command pop;
    pop.op = kRxPop;
    pop.lanes = 0xFFFF;
    pop.done = [&, base, n](const uint32_t* data) {
      for (int i = 0; i < kLanes; i++) {
        const bool valid = data[i] >> 31;
        if (valid != (i < n)) {
          b.error("RXPOP lane %d valid %d with %d frames visible", i, valid, n);
        } else if (valid && (data[i] & 0x3FFFF) != b.rx()[base + i].start) {
          b.error("RXPOP lane %d start 0x%05x, expected 0x%05x", i, data[i] & 0x3FFFF, b.rx()[base + i].start);
        }
      }
    };
    Command stat;
    stat.op = kRxStat;
    Command lo;
    lo.op = kRxMeta;
    Command hi;
    hi.op = kRxMeta;
    hi.high = true;
    for (int i = 0; i < n; i++) {
      const uint32_t w = static_cast<uint32_t>(b.rx()[base + i].fid) << 18;
      stat.lanes |= static_cast<uint16_t>(1u << i);
      stat.word_a[i] = w;
      lo.word_a[i] = w;
      hi.word_a[i] = w;
    }
    lo.lanes = hi.lanes = stat.lanes;
    stat.done = [&, base, n](const uint32_t* data) {
      for (int i = 0; i < n; i++) {
        const RxFrame& f = b.rx()[base + i];
        const uint32_t len = data[i] & 0x3FFF;
        const bool fcs_bad = (data[i] >> 14) & 1;
        const bool upstream = (data[i] >> 15) & 1;
        const bool trunc = (data[i] >> 16) & 1;
        const bool done = data[i] >> 31;
        const bool want_fcs_bad = f.bad && !f.wire.upstream_err && !f.truncated;
        if (!done || len != f.ref.size() || upstream != f.wire.upstream_err || trunc != f.truncated
            || (!f.truncated && fcs_bad != want_fcs_bad)) {
          b.error("RXSTAT frame %zu: 0x%08x, expected length %zu fcs_bad %d upstream %d truncated %d", base + i,
                  data[i], f.ref.size(), want_fcs_bad, f.wire.upstream_err, f.truncated);
        }
        checked++;
      }
    };
    lo.done = [&, base, n](const uint32_t* data) {
      for (int i = 0; i < n; i++) {
        const RxFrame& f = b.rx()[base + i];
        const uint64_t want = f.wire.bytes.size() <= kBeat ? (f.wire.meta & ~1ull) : f.wire.meta;
        if (data[i] != static_cast<uint32_t>(want)) {
          b.error("RXMETA low of frame %zu", base + i);
        }
      }
    };
    hi.done = [&, base, n](const uint32_t* data) {
      for (int i = 0; i < n; i++) {
        if (data[i] != static_cast<uint32_t>(b.rx()[base + i].wire.meta >> 32)) {
          b.error("RXMETA high of frame %zu", base + i);
        }
      }
    };
    b.command(pop);
    b.command(stat);
    b.command(lo);
    b.command(hi);
    b.run_until([&] { return b.commands_idle(); }, 1000, "status read");
    popped += n;
    // The ring content of every frame is what arrived, up to the largest frame
    for (size_t k = base; k < b.rx().size(); k++) {
      const RxFrame& f = b.rx()[k];
      for (size_t j = 0; j < f.ref.size(); j++) {
        if (b.mem()[f.start + j] != f.ref[j]) {
          b.error("ring byte %zu of frame %zu differs", j, k);
          break;
        }
      }
    }
    drop_frames(b, static_cast<int>(base), static_cast<int>(b.rx().size()) - 1, seq++);
    b.run_until([&] { return b.commands_idle() && b.ring_free == b.ring_wr; }, 4000, "group released");
  }
  report(name, b, checked == static_cast<int>(frames.size()),
         std::to_string(checked) + " of " + std::to_string(frames.size()) + " frames");
}

// Ingress backpressure only for lack of room, against the test's own ring model
void test_room(const char* name, uint32_t seed, bool small) {
  Bench b(seed);
  auto frames = small ? frames_of("small") : frames_of("jumbo");
  std::vector<WireFrame> offered;
  const size_t count = small ? kRxqDepth + 8 : 16;
  for (size_t i = 0; i < count; i++) {
    offered.push_back(frames[i % frames.size()]);
  }
  for (const auto& f : offered) {
    b.offer(f);
  }
  // Nothing is released: the frames taken must be exactly those that fit
  b.nothing_released = true;
  size_t seen = 0;
  uint64_t still = 0;
  b.run_until(
      [&] {
        if (b.rx().size() != seen) {
          seen = b.rx().size();
          still = 0;
        }
        return b.offered_left() == 0 || ++still > 3000;
      },
      60000 + 400 * count, "ingress stall");
  const size_t taken = b.rx().size();
  // Expected number from the placement rule and the queue depth
  size_t expect = 0;
  {
    uint32_t start = kRingBase;
    uint32_t oldest = kRingBase;
    bool wrapped = false;
    for (size_t i = 0; i < count; i++) {
      if (i >= static_cast<size_t>(kRxqDepth)) {
        break;
      }
      const uint32_t s = start;
      if (wrapped && s + kFrameMax > oldest) {
        break;
      }
      expect++;
      const uint32_t len = static_cast<uint32_t>(std::min<size_t>(offered[i].bytes.size(), kFrameMax));
      const uint32_t end = (((s + len + 3) & ~3u) + 127) & ~127u;
      const int fid = static_cast<int>(i + 1);
      uint32_t next = end + skew_of(fid);
      if (next + kFrameMax > kRingEnd) {
        next = kRingBase + skew_of(fid);
        wrapped = true;
      }
      start = next;
    }
  }
  for (int k = 0; k < 20; k++) {
    b.step();
  }
  // Stalled for room: the port reports no unwritten byte
  if (b.ring_wr != b.ring_free || b.ring_hold_cycles == 0) {
    b.error("ingress holds before frame %zu but the ring state shows write pointer 0x%05x, free end 0x%05x",
            b.rx().size(), b.ring_wr, b.ring_free);
  }
  b.nothing_released = false;
  if (b.rx().size() != expect) {
    b.error("ingress took %zu frames, expected %zu before the ring or queue is full", b.rx().size(), expect);
  }
  if (b.rx_open()) {
    b.error("ingress stopped inside a frame");
  }
  // Release everything with drop descriptors, and the rest must follow
  Program p(b, seed + 3);
  p.make = [&](int s) {
    TxDesc d;
    d.seg1_addr = b.rx()[s].start;
    d.end_kind = kEndNone;
    d.release = true;
    return d;
  };
  b.run_until(
      [&] {
        p.tick();
        p.check_outputs();
        return b.rx().size() == count && b.rx_idle_now() && p.popped == static_cast<int>(count)
               && b.ring_free == b.ring_wr;
      },
      200000, "frames after release");
  report(name, b, b.tready_seen_low,
         "took " + std::to_string(taken) + " frames before tready fell, " + std::to_string(count) + " in all");
}

// Forwarding with random backpressure, random memory stalls and random descriptor forms
void test_forward_random(const char* name, uint32_t seed, double tx_p, double mem_p, bool mixed_forms) {
  Bench b(seed);
  b.tx_ready_p = tx_p;
  b.mem_ready_p = mem_p;
  b.rx_idle = 0.3;
  b.mem_latency = 5;
  Program p(b, seed + 5);
  p.random_lanes = true;
  std::mt19937 rng(seed + 9);
  p.make = [&](int s) {
    RxFrame& f = b.rx()[s];
    TxDesc d = forward_in_place(b, s);
    if (!mixed_forms) {
      return d;
    }
    const int form = static_cast<int>(rng() % 8);
    const uint32_t len = static_cast<uint32_t>(f.wire.bytes.size());
    // Rewrite a header byte in place, which the frame's reference copy follows
    if (f.ref.size() > 30 && form != 6) {
      const uint32_t at = 14 + rng() % 12;
      const uint8_t v = static_cast<uint8_t>(rng());
      if (f.accepted > at) {
        b.program_write(f.start + at, {v});
        f.ref[at] = v;
      }
    }
    if (form == 1) {
      // Strip a few leading bytes
      d.seg1_addr = f.start + 1 + rng() % 17;
    } else if (form == 2 || form == 3) {
      // Insert a header from scratch memory, ahead or behind
      d.seg2 = true;
      d.seg2_first = form == 2;
      d.seg2_len = 1 + rng() % 150;
      d.seg2_addr = 0x100 + rng() % 2000;
      d.seg1_addr = f.start + rng() % 20;
    } else if (form == 4 && len > 70) {
      d.end_kind = kEndLength;
      d.seg1_len = 1 + rng() % std::min<uint32_t>(len - 8, 300);
      d.seg1_addr = f.start + rng() % 5;
    } else if (form == 5) {
      d.meta_staged = true;
      d.meta = (static_cast<uint64_t>(rng()) << 32) | rng();
      d.end_kind = kEndFrame;
      d.fcs = false;
    } else if (form == 6) {
      d.end_kind = kEndNone;
    } else if (form == 7) {
      d.end_kind = kEndNone;
      d.seg2 = true;
      d.seg2_len = 1 + rng() % 130;
      d.seg2_addr = 0x2000 + rng() % 2000;
    }
    return d;
  };
  auto frames = frames_of("mix");
  std::vector<WireFrame> list;
  for (int i = 0; i < 1200; i++) {
    WireFrame f = frames[(i * 7 + static_cast<int>(seed)) % frames.size()];
    if (i % 11 == 3) {
      f.bytes[rng() % f.bytes.size()] ^= 0x01;
    }
    if (i % 13 == 5) {
      f.upstream_err = true;
    }
    list.push_back(f);
  }
  run_forward(b, p, list, 4000000, "frames forwarded");
  report(name, b, p.completed > 0,
         std::to_string(p.completed) + " frames sent, " + std::to_string(p.dropped) + " dropped, tready low " +
             std::to_string(b.tready_low_cycles) + " cycles");
}

// Error frames forwarded: bad FCS, upstream error and overlong frames leave stomped
void test_stomp(const char* name, uint32_t seed) {
  Bench b(seed);
  b.tx_ready_p = 0.8;
  Program p(b, seed + 11);
  p.make = [&](int s) { return forward_in_place(b, s); };
  std::vector<WireFrame> list;
  auto mix = frames_of("mix");
  auto over = frames_of("over");
  for (int i = 0; i < 12; i++) {
    WireFrame f = mix[i + 40];
    if (i % 3 == 0) {
      f.bytes[f.bytes.size() - 2] ^= 0x80;
    } else if (i % 3 == 1) {
      f.upstream_err = true;
    }
    list.push_back(f);
    if (i % 4 == 0) {
      list.push_back(over[(i / 4) % over.size()]);
    }
  }
  run_forward(b, p, list, 200000, "error frames forwarded");
  int stomped = 0;
  for (const auto& f : b.rx()) {
    stomped += f.bad ? 1 : 0;
  }
  report(name, b, p.completed == static_cast<int>(list.size()) && stomped >= 11,
         std::to_string(stomped) + " of " + std::to_string(p.completed) + " frames stomped");
}

// Cut-through with a slow upstream: reads stay 4 bytes behind the write pointer until tlast
void test_dr01(const char* name, uint32_t seed) {
  Bench b(seed);
  b.strict_dr01 = true;
  Program p(b, seed + 2);
  p.make = [&](int s) { return forward_in_place(b, s); };
  std::vector<WireFrame> list;
  for (const auto& f : frames_of("mix")) {
    const size_t r = f.bytes.size() % kBeat;
    if (r >= 1 && r <= 5) {
      list.push_back(f);
    }
  }
  list.resize(std::min<size_t>(list.size(), 40));
  // Every beat waits a few cycles, so descriptors are queued long before tlast
  b.rx_beat_gap = 3;
  for (const auto& f : list) {
    b.offer(f);
  }
  run_forward(b, p, list, 400000, "cut-through frames");
  // Count frames whose output started before their tlast was taken
  int early = 0;
  for (size_t k = 0; k < b.rx().size() && k < first_out_.size(); k++) {
    if (first_out_[k] < b.rx()[k].last_cycle) {
      early++;
    }
  }
  report(name, b, p.completed == static_cast<int>(list.size()) && early > 0,
         std::to_string(p.completed) + " frames, " + std::to_string(early) + " started before their tlast");
}

// Egress streams one beat per cycle with an always-ready memory, FCS appended.
// Each frame is in the ring before its descriptor, so ingress does not pace egress.
void test_rate(const char* name, uint32_t seed) {
  Bench b(seed);
  b.mem_latency = 5;
  Program p(b, seed + 4);
  p.make = [&](int s) { return forward_in_place(b, s); };
  auto list = frames_of("jumbo");
  std::vector<OutFrame> sent;
  for (const auto& f : list) {
    b.offer(f);
    b.run_until([&] { return b.rx_idle_now(); }, 2000, "frame taken");
    const int before = p.completed;
    b.run_until(
        [&] {
          p.tick();
          for (const auto& o : b.out()) {
            sent.push_back(o);
          }
          p.check_outputs();
          return p.completed > before;
        },
        4000, "frame forwarded");
  }
  // Beats of each frame against the cycles from its first to its last beat
  double worst = 1.0;
  for (const auto& o : sent) {
    const double rate = static_cast<double>(o.beats) / static_cast<double>(o.last_cycle - o.first_cycle + 1);
    worst = std::min(worst, rate);
  }
  char note[160];
  std::snprintf(note, sizeof note, "%zu frames, slowest %.3f beats per cycle", sent.size(), worst);
  report(name, b, sent.size() == list.size() && worst >= 0.999, note);
}

// Release in frame order, only after older core accesses are performed
void test_release_order(const char* name, uint32_t seed) {
  Bench b(seed);
  Program p(b, seed + 6);
  p.make = [&](int s) { return forward_in_place(b, s); };
  auto small = frames_of("small");
  for (int i = 0; i < 8; i++) {
    b.offer(small[i]);
  }
  b.run_until([&] { return b.rx().size() == 8 && b.rx_idle_now(); }, 5000, "frames taken");
  // Hold the engine order: no egress read may be issued
  b.order_enter_hold = true;
  b.run_until(
      [&] {
        if (p.pushed.size() == 8 && b.commands_idle()) {
          return true;
        }
        p.tick();
        return false;
      },
      5000, "descriptors queued");
  for (int k = 0; k < 200; k++) {
    b.step();
  }
  if (!b.out().empty()) {
    b.error("egress sent while an older load-store request was outside the window");
  }
  b.order_enter_hold = false;
  // Hold the performed order: frames go out, but no ring space is released
  b.order_perform_hold = true;
  const uint32_t first_start = b.rx()[0].start;
  for (int k = 0; k < 400; k++) {
    b.step();
  }
  const size_t sent_held = b.out().size();
  if (b.ring_free != first_start) {
    b.error("ring released to 0x%05x while an older access is outstanding", b.ring_free);
  }
  b.order_perform_hold = false;
  b.order_perform_first = true;
  for (int k = 0; k < 100; k++) {
    b.step();
  }
  if (b.ring_free != first_start) {
    b.error("ring released while an access older than every descriptor is outstanding");
  }
  b.order_perform_first = false;
  // Released in frame order: the free end steps through the frame starts, then meets the write pointer
  std::vector<uint32_t> seen;
  b.run_until(
      [&] {
        if (seen.empty() || seen.back() != b.ring_free) {
          seen.push_back(b.ring_free);
        }
        p.check_outputs();
        return b.ring_free == b.ring_wr && p.completed == 8;
      },
      4000, "ring released");
  size_t frame = 0;
  for (uint32_t free_end : seen) {
    while (frame < b.rx().size() && b.rx()[frame].start != free_end) {
      frame++;
    }
    if (frame == b.rx().size() && free_end != b.ring_wr) {
      b.error("free end 0x%05x is not the start of a later frame", free_end);
    }
  }
  // Hold releases while many reads of non-releasing descriptors pass them
  Program q(b, seed + 12);
  q.popped = 8;
  q.make = [&](int s) {
    TxDesc d = forward_in_place(b, s);
    d.release = s < 12;
    return d;
  };
  // Twenty reads pass the last held release, enough to wrap a 5-bit count past its mark
  for (int i = 8; i < 22; i++) {
    b.offer(small[i]);
  }
  b.order_perform_first = true;
  b.run_until(
      [&] {
        q.tick();
        q.check_outputs();
        return q.completed == 14;
      },
      20000, "frames sent behind held releases");
  const uint32_t held_start = b.rx()[8].start;
  if (b.ring_free != held_start) {
    b.error("ring released to 0x%05x while an older access is outstanding", b.ring_free);
  }
  b.order_perform_first = false;
  b.run_until([&] { return b.ring_free == b.rx()[12].start; }, 2000, "held releases taking effect");
  report(name, b, p.completed == 8 && sent_held >= 4 && q.completed == 14,
         std::to_string(sent_held) + " frames sent while release waited, " + std::to_string(p.completed + q.completed) +
             " in all");
}

// 128-byte frames at Ethernet line rate through the forwarding path, memory taking one egress read every two cycles
void test_line_rate(const char* name, uint32_t seed) {
  Bench b(seed);
  b.rx_frame_period = 148.0 * 8.0 / 250.0;  // 148 bytes of wire time at 100 Gb/s, in 2.5 ns cycles
  b.mem_one_in_two = true;
  Program p(b, seed + 10);
  p.make = [&](int s) { return forward_in_place(b, s); };
  auto small = frames_of("small");
  run_forward(b, p, small, 100000, "line-rate frames");
  char note[160];
  std::snprintf(note, sizeof note, "%zu frames, tready %s, smallest frame interval %llu cycles", small.size(),
                b.tready_seen_low ? "fell" : "never fell", static_cast<unsigned long long>(b.min_frame_interval));
  report(name, b, !b.tready_seen_low, note);
}

// Core reset and block reset in mid-frame, with a transfer in the first cycle after each
void test_resets(const char* name, uint32_t seed, bool block, int rounds) {
  Bench b(seed);
  b.tx_ready_p = 0.5;
  auto jumbo = frames_of("jumbo");
  auto mix = frames_of("mix");
  int after_ok = 0;
  for (int round = 0; round < rounds && b.errors() == 0; round++) {
    Program p(b, seed + 7 + round);
    p.make = [&](int s) { return forward_in_place(b, s); };
    p.popped = static_cast<int>(b.rx().size());
    const int base = p.popped;
    b.offer(jumbo[round % jumbo.size()]);
    b.offer(jumbo[(round + 1) % jumbo.size()]);
    // Let egress start the first frame and ingress be inside the second
    b.run_until(
        [&] {
          p.tick();
          return b.rx().size() == static_cast<size_t>(base) + 2 && b.rx_open() && b.out_open();
        },
        20000, "both streams in mid-frame");
    if (block) {
      b.block_reset(4);
    } else {
      b.core_reset_start();
      for (int k = 0; k < 16; k++) {
        b.step();
      }
      b.core_reset_end();
    }
    // Offer a new frame and a queue instruction in the first cycle after the reset
    Program q(b, seed + 8 + round);
    q.make = [&](int s) { return forward_in_place(b, s); };
    std::vector<WireFrame> after;
    for (int k = 0; k < 20; k++) {
      after.push_back(mix[(round * 20 + k) % mix.size()]);
    }
    b.out().clear();
    run_forward(b, q, after, 100000, "frames after the reset");
    if (b.rx().empty() || b.rx()[0].start != kRingBase) {
      b.error("first frame after the reset is not at the ring base");
    }
    after_ok += q.completed;
  }
  report(name, b, after_ok == 20 * rounds,
         std::to_string(rounds) + " resets, " + std::to_string(after_ok) + " frames after them");
}

// Descriptors of staged segments alone, pushed in batches of 0 to 16 lanes
// while egress readiness and segment lengths change by phase, so that the tx
// queue runs empty, nearly empty, full and around its end
void test_txq_stream(const char* name, uint32_t seed) {
  Bench b(seed);
  std::mt19937 rng(seed + 13);
  b.offer(frames_of("small")[0]);
  b.run_until([&] { return b.rx_idle_now() && !b.rx().empty() && b.rx()[0].done; }, 4000, "frame taken");
  if (b.errors() != 0) {
    report(name, b);
    return;
  }
  const int fid = b.rx()[0].fid;
  Program p(b, seed + 1);
  struct Phase {
    double tx_ready;
    uint32_t len_min;
    uint32_t len_max;
    int lanes_max;
  };
  const Phase phases[] = {{1.0, 1, 40, 2}, {0.05, 1, 60, 16}, {1.0, 1, 60, 16}, {0.3, 100, 600, 16},
                          {1.0, 1, 20, 1}, {0.6, 1, 200, 4}};
  const int per_phase = 600;
  int queued = 0;
  int pushes = 0;
  int seq = 1;
  const int total = per_phase * static_cast<int>(sizeof phases / sizeof phases[0]);
  while (queued < total && b.errors() == 0) {
    const Phase& ph = phases[queued / per_phase];
    b.tx_ready_p = ph.tx_ready;
    // Queue the next batch while the previous one is still at the port
    if (b.commands_left() < 3) {
      Command stage;
      stage.op = kTxSeg;
      Command meta;
      meta.op = kTxMeta;
      Command push;
      push.op = kTxPush;
      push.seq = seq;
      const int count = std::min<int>(static_cast<int>(rng() % (ph.lanes_max + 1)), total - queued);
      std::vector<int> lanes(kLanes);
      for (int i = 0; i < kLanes; i++) {
        lanes[i] = i;
      }
      std::shuffle(lanes.begin(), lanes.end(), rng);
      std::sort(lanes.begin(), lanes.begin() + count);
      for (int k = 0; k < count; k++) {
        const int lane = lanes[k];
        TxDesc d;
        d.serial = 0;
        d.end_kind = kEndNone;
        d.release = false;
        d.fcs = rng() % 2 == 0;
        d.seg2 = true;
        d.seg2_first = rng() % 2 == 0;
        d.seg2_len = ph.len_min + rng() % (ph.len_max - ph.len_min + 1);
        d.seg2_addr = 0x100 + rng() % 8000;
        d.meta_staged = true;
        d.meta = (static_cast<uint64_t>(rng()) << 32) | rng();
        d.seq = seq;
        push.lanes |= static_cast<uint16_t>(1u << lane);
        push.word_a[lane] = tx_word_a(d, fid);
        push.word_b[lane] = tx_word_b(d);
        stage.lanes |= static_cast<uint16_t>(1u << lane);
        stage.word_a[lane] = (d.seg2_addr & 0x3FFFF) | (d.seg2_len << 18);
        meta.lanes |= static_cast<uint16_t>(1u << lane);
        meta.word_a[lane] = static_cast<uint32_t>(d.meta);
        meta.word_b[lane] = static_cast<uint32_t>(d.meta >> 32);
        b.push_tx(d);
      }
      seq = (seq + 1) & 0xFF;
      b.command(stage);
      b.command(meta);
      b.command(push);
      queued += count;
      pushes++;
    }
    b.step();
    p.check_outputs();
  }
  b.tx_ready_p = 1.0;
  b.run_until(
      [&] {
        p.check_outputs();
        return b.tx_expect().empty() && b.commands_idle() && !b.out_open();
      },
      400000, "staged descriptors sent");
  if (!b.out().empty()) {
    b.error("%zu egress frames without a descriptor", b.out().size());
  }
  report(name, b, p.completed == total,
         std::to_string(p.completed) + " of " + std::to_string(total) + " descriptors sent in " +
             std::to_string(pushes) + " pushes");
}

// A wire frame of the given length cut from a longer one, with zlib's FCS
WireFrame sized_frame(const WireFrame& from, size_t total) {
  WireFrame f = from;
  f.bytes.resize(total - 4);
  const uint32_t fcs = fcs_of(f.bytes.data(), f.bytes.size());
  for (int k = 0; k < 4; k++) {
    f.bytes.push_back(static_cast<uint8_t>(fcs >> (8 * k)));
  }
  return f;
}

// One descriptor form whose second segment holds no byte
struct EmptyCase {
  const char* name;
  bool staged_first;  // else the ring segment holds the bytes and the staged one is empty
  uint32_t bytes;     // bytes of the segment that is not empty
  bool fcs;
  int end_kind;
};

// Frame length, ring segment start and length of a case with the given bytes
struct EmptyLayout {
  uint32_t frame_len;
  uint32_t ring_offset;
  uint32_t ring_len;
};

EmptyLayout empty_layout(const EmptyCase& c, uint32_t bytes) {
  if (!c.staged_first) {
    // The ring segment holds every byte: less the FCS, the whole frame, or a length
    if (c.end_kind == kEndLessFcs) {
      return {bytes + 4, 0, 0};
    }
    if (c.end_kind == kEndFrame) {
      return {bytes, 0, 0};
    }
    return {bytes + 40, 0, bytes};
  }
  // The ring segment starts where it ends
  const uint32_t frame_len = bytes + 4;
  if (c.end_kind == kEndLessFcs) {
    return {frame_len, frame_len - 4, 0};
  }
  if (c.end_kind == kEndFrame) {
    return {frame_len, frame_len, 0};
  }
  return {frame_len, 0, 0};
}

// A control of 60 or 100 bytes, the case, and a frame sent with end kind 1
// behind it, queued by one push of three lanes with egress always ready
void test_empty_segment(const EmptyCase& c, uint32_t seed) {
  Bench b(seed);
  Program p(b, seed + 1);
  const uint32_t control = c.bytes == 64 ? 60 : 100;
  auto mix = frames_of("mix");
  std::vector<WireFrame> wire;
  for (const auto& f : mix) {
    if (f.bytes.size() >= 400 && wire.size() < 3) {
      wire.push_back(f);
    }
  }
  const EmptyLayout layouts[2] = {empty_layout(c, control), empty_layout(c, c.bytes)};
  b.offer(sized_frame(wire[0], layouts[0].frame_len));
  b.offer(sized_frame(wire[1], layouts[1].frame_len));
  b.offer(sized_frame(wire[2], 300));
  b.run_until([&] { return b.rx_idle_now() && b.rx().size() == 3 && b.rx()[2].done; }, 4000, "frames taken");
  if (b.errors() != 0) {
    report(c.name, b);
    return;
  }

  // Stage the segments and push the three descriptors at once
  Command stage;
  stage.op = kTxSeg;
  stage.lanes = 0x3;
  Command push;
  push.op = kTxPush;
  push.lanes = 0x7;
  push.seq = 1;
  std::vector<uint32_t> sizes;
  for (int k = 0; k < 3; k++) {
    TxDesc d = forward_in_place(b, k);
    d.seq = 1;
    d.serial = k;
    if (k < 2) {
      const uint32_t bytes = k == 0 ? control : c.bytes;
      d.end_kind = c.end_kind;
      d.seg1_addr = b.rx()[k].start + layouts[k].ring_offset;
      d.seg1_len = layouts[k].ring_len;
      d.fcs = c.fcs;
      d.seg2 = true;
      d.seg2_first = c.staged_first;
      d.seg2_addr = c.staged_first ? 0x101 + 0x100 * static_cast<uint32_t>(k) : 0x6000;
      d.seg2_len = c.staged_first ? bytes : 0;
      sizes.push_back(bytes + (c.fcs ? 4 : 0));
      stage.word_a[k] = (d.seg2_addr & 0x3FFFF) | (d.seg2_len << 18);
    } else {
      sizes.push_back(300);
    }
    push.word_a[k] = tx_word_a(d, b.rx()[k].fid);
    push.word_b[k] = tx_word_b(d);
    b.push_tx(d);
  }
  b.command(stage);
  b.command(push);

  // Every frame out, compared with the descriptor; beats and the last tkeep from the length
  std::vector<OutFrame> sent;
  b.run_until(
      [&] {
        for (const auto& o : b.out()) {
          sent.push_back(o);
        }
        p.check_outputs();
        return p.completed == 3;
      },
      4000, "the three frames sent");
  for (size_t k = 0; k < sent.size() && k < sizes.size(); k++) {
    const int beats = static_cast<int>((sizes[k] + kBeat - 1) / kBeat);
    const int last_keep = static_cast<int>(sizes[k]) - kBeat * (beats - 1);
    if (sent[k].beats != beats || sent[k].last_keep != last_keep) {
      b.error("frame %zu left in %d beats with %d bytes in the last, expected %d beats and %d", k, sent[k].beats,
              sent[k].last_keep, beats, last_keep);
    }
  }
  b.run_until([&] { return !b.out_open() && b.commands_idle() && b.ring_free == b.ring_wr; }, 2000,
              "egress idle and the ring released");
  if (!b.out().empty()) {
    b.error("%zu egress frames without a descriptor", b.out().size());
  }
  const char* outcome[] = {"not sent", "sent"};
  char note[240];
  int used = std::snprintf(note, sizeof note, "control of %u bytes %s, case %s, frame behind %s", control,
                           outcome[sent.size() > 0], outcome[sent.size() > 1], outcome[sent.size() > 2]);
  if (b.out_open()) {
    std::snprintf(note + used, sizeof note - static_cast<size_t>(used), ", egress open with %zu bytes and no tlast",
                  b.open_frame().bytes.size());
  }
  report(c.name, b, sent.size() == 3, note);
}

const EmptyCase kEmptyCases[] = {
    {"pkt_empty_second_64", false, 64, false, kEndLessFcs},
    {"pkt_empty_second_64_fcs", false, 64, true, kEndLessFcs},
    {"pkt_empty_second_128", false, 128, false, kEndLessFcs},
    {"pkt_empty_second_128_fcs", false, 128, true, kEndLessFcs},
    {"pkt_empty_second_64_kind2_fcs", false, 64, true, kEndFrame},
    {"pkt_empty_second_128_kind0", false, 128, false, kEndLength},
    {"pkt_empty_first_64", true, 64, false, kEndLength},
    {"pkt_empty_first_64_fcs", true, 64, true, kEndLength},
    {"pkt_empty_first_128", true, 128, false, kEndLength},
    {"pkt_empty_first_128_fcs", true, 128, true, kEndLength},
    {"pkt_empty_first_64_kind1", true, 64, false, kEndLessFcs},
    {"pkt_empty_first_128_kind2_fcs", true, 128, true, kEndFrame},
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 2) {
    std::printf("usage: %s FRAMES [TEST] [SUFFIX]\n", argv[0]);
    return 2;
  }
  g_frames = load_frames(argv[1]);
  if (g_frames.empty()) {
    std::printf("FAIL pkt_frames: no frames in %s\n", argv[1]);
    return 1;
  }
  const std::string only = argc > 2 ? argv[2] : "";
  if (argc > 3) {
    name_suffix = std::string("_") + argv[3];
  }
  auto want = [&](const char* n) { return only.empty() || only == "all" || only == n; };
  std::printf("pkt: %zu frames loaded, data memory %u bytes\n", g_frames.size(), kMemBytes);
  if (want("placement")) {
    test_placement("pkt_placement", 11);
  }
  if (want("status")) {
    test_status("pkt_status", 12);
  }
  if (want("room")) {
    test_room("pkt_room_ring", 13, false);
    test_room("pkt_room_queue", 14, true);
  }
  if (want("forward")) {
    test_forward_random("pkt_forward", 15, 1.0, 1.0, false);
    test_forward_random("pkt_forward_backpressure", 16, 0.4, 0.5, false);
    test_forward_random("pkt_segments", 17, 0.7, 0.7, true);
    test_forward_random("pkt_segments_seed25", 25, 0.5, 0.9, true);
    test_forward_random("pkt_segments_seed26", 26, 0.95, 0.3, true);
  }
  if (want("stomp")) {
    test_stomp("pkt_stomp", 24);
  }
  if (want("dr01")) {
    test_dr01("pkt_dr01_cut_through", 18);
  }
  if (want("rate")) {
    test_rate("pkt_fcs_rate", 19);
  }
  if (want("release")) {
    test_release_order("pkt_release_order", 20);
  }
  if (want("linerate")) {
    test_line_rate("pkt_line_rate", 23);
  }
  if (want("txq")) {
    test_txq_stream("pkt_txq_stream", 27);
    test_txq_stream("pkt_txq_stream_seed28", 28);
  }
  if (want("reset")) {
    test_resets("pkt_core_reset", 21, false, 6);
    test_resets("pkt_block_reset", 22, true, 3);
  }
  if (want("empty")) {
    uint32_t seed = 40;
    for (const auto& c : kEmptyCases) {
      test_empty_segment(c, seed++);
    }
  }
  std::printf("pkt unit testbench: %d failed\n", failures);
  return failures == 0 ? 0 : 1;
}
