// Ingress driver and egress monitor of the packet port

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "bmt_model.h"
#include "bmt_model_pktq.h"
#include "bmt_tb_pins.h"
#include "bmt_tb_util.h"

namespace bmt_tb {

// A frame seen on egress, with how it ended
struct SeenFrame {
  bmt::EgressFrame frame;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  bool closed_by_reset = false;  // ended by the one-byte error beat after a core reset
};

class StreamPeers {
 public:
  explicit StreamPeers(Rng& rng) : rng_(rng) {}

  // The model is told of every frame ingress takes, and egress is compared with its frames
  bmt::Model* model = nullptr;
  // Cycle of the oldest trace event the lockstep checker still holds
  std::function<uint64_t()> checker_held_from;

  void drive(DutInputs& in);
  void update(const DutOutputs& out, uint64_t cycle);
  // Core reset edges as the core reports them; cycle is the first cycle of the new state
  void core_reset(bool active, uint64_t cycle);
  // rst_n: both peers are reset with the block, and the frame in progress is dropped
  void peer_reset();

  // Ingress driver
  void offer(const bmt::IngressFrame& frame, unsigned gap = 0);
  double rx_interval = 0.0;    // cycles from one first beat offered to the next; 0 offers as soon as possible
  unsigned rx_valid_pct = 100;  // chance that the next beat inside a frame is offered in a cycle
  unsigned rx_beat_gap = 0;     // idle cycles before each beat after the first of a frame
  bool rx_idle() const { return pending_.empty(); }
  size_t rx_offered() const { return offered_; }
  size_t rx_taken() const { return first_cycles_.size(); }  // first beats taken
  size_t rx_finished() const { return finished_; }          // last beats taken
  const std::vector<uint64_t>& rx_first_cycles() const { return first_cycles_; }
  const std::vector<uint64_t>& rx_last_cycles() const { return last_cycles_; }
  uint64_t rx_tready_low = 0;  // cycles with a beat offered and rx_tready low
  unsigned rx_beats_at_reset_end = 0;  // first beats on the bus in the first cycle after a core reset

  // Egress monitor
  unsigned tready_pct = 70;  // chance of tx_tready in a cycle; 100 holds it high
  const std::vector<SeenFrame>& tx_frames() const { return seen_; }
  size_t tx_matched() const { return matched_; }
  size_t tx_expected_left() const { return expected_.size(); }
  bool tx_busy() const { return !expected_.empty() || open_; }
  void tx_clear() { seen_.clear(); }
  // Every frame of the model sent, and no frame without a descriptor
  void final_check();

 private:
  struct Pending {
    bmt::IngressFrame frame;
    unsigned gap = 0;
  };

  void ingress_taken(uint64_t cycle);
  void egress_beat(const DutOutputs& out, uint64_t cycle);
  void frame_done(SeenFrame seen, bool one_byte_close, uint64_t cycle);
  void match(uint64_t cycle);
  void pull_expected();
  void check_room(uint64_t cycle, bool final);

  Rng& rng_;
  DutInputs driven_{};
  bool rst_n_ = false;
  uint64_t cycle_ = 0;

  // Ingress
  std::deque<Pending> pending_;
  size_t offered_ = 0;
  size_t finished_ = 0;
  unsigned beat_ = 0;          // next beat of the frame at the head
  bool presented_ = false;     // the head's beat is on the bus and must stay
  bool lost_ = false;          // the head frame was cut by a core reset
  bool in_core_reset_ = false;
  bool reset_by_host_ = false;  // the core reset began with rst_n high
  double due_ = 0.0;           // earliest cycle for the next first beat
  uint64_t last_end_ = 0;
  uint64_t last_beat_ = 0;     // cycle in which the last ingress beat was taken
  std::vector<uint64_t> first_cycles_;
  std::vector<uint64_t> last_cycles_;
  std::deque<std::pair<size_t, uint64_t>> doubtful_;  // frames taken without room in the model's view, and when
  uint64_t reset_end_ = ~0ull;  // first cycle after the last core reset
  uint64_t low_inside_ = ~0ull;  // cycle of rx_tready low inside a frame, not yet explained by a reset
  bool offered_at_reset_end_ = false;

  // Egress
  std::deque<bmt::EgressFrame> expected_;
  std::deque<SeenFrame> unmatched_;
  std::vector<SeenFrame> seen_;
  size_t matched_ = 0;
  bool open_ = false;
  SeenFrame current_;
  unsigned beats_ = 0;
  bool held_ = false;          // a beat was valid and not taken in the last cycle
  DutOutputs last_out_{};
  bool cut_ = false;           // the open frame was cut by a core reset
  bool cut_known_ = false;
  bmt::EgressFrame cut_expected_;
};

}  // namespace bmt_tb
