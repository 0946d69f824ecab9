// Host AXI4 master driver

#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "bmt_tb_pins.h"
#include "bmt_tb_util.h"

namespace bmt_tb {

constexpr uint8_t kBurstFixed = 0;
constexpr uint8_t kBurstIncr = 1;
constexpr uint8_t kBurstWrap = 2;
constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespSlvErr = 2;

struct HostTxn {
  bool write = false;
  uint8_t id = 0;
  uint16_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 3;
  uint8_t burst = kBurstIncr;
  std::vector<uint64_t> wdata;
  std::vector<uint8_t> wstrb;

  std::vector<uint64_t> rdata;
  std::vector<uint8_t> resp;
  bool addr_done = false;
  unsigned beats_sent = 0;
  bool done = false;
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
  uint64_t addr_cycle = 0;

  unsigned beats() const { return len + 1u; }
  bool all_okay() const;
};

using TxnPtr = std::shared_ptr<HostTxn>;

// Random delay before each valid and random ready on the response channels
struct Backpressure {
  unsigned valid_gap_pct = 30;
  unsigned max_gap = 4;
  unsigned ready_pct = 60;
};

class HostDriver {
 public:
  explicit HostDriver(Rng& rng) : rng_(rng) {}

  TxnPtr write(uint16_t addr, const std::vector<uint64_t>& data, const std::vector<uint8_t>& strb,
               uint8_t burst = kBurstIncr, int id = -1);
  TxnPtr read(uint16_t addr, unsigned beats, uint8_t burst = kBurstIncr, int id = -1);

  void drive(DutInputs& in);
  void update(const DutOutputs& out, uint64_t cycle);
  void reset();
  bool idle() const;

  Backpressure backpressure;
  bool hold_w = false;  // keep write data back, to open bursts
  uint64_t wready_low_cycles = 0;
  uint64_t rvalid_wait_cycles = 0;

 private:
  struct Channel {
    unsigned gap = 0;
    bool valid = false;
    bool fresh = true;
  };
  void advance(Channel& channel, bool has_item);
  uint8_t pick_id(int id);

  Rng& rng_;
  uint64_t cycle_ = 0;
  std::deque<TxnPtr> aw_queue_;
  std::deque<TxnPtr> w_queue_;
  std::deque<TxnPtr> ar_queue_;
  std::deque<TxnPtr> writes_open_;
  std::deque<TxnPtr> reads_open_;
  Channel aw_, w_, ar_;
  bool bready_ = false;
  bool rready_ = false;
  bool b_stalled_ = false;
  bool r_stalled_ = false;
  DutOutputs last_{};
};

}  // namespace bmt_tb
