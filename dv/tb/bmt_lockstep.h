// Lockstep checker against the reference model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "bmt_model.h"
#include "bmt_trace_events.h"

namespace bmt_tb {

class Lockstep {
 public:
  explicit Lockstep(bmt::Model& model);

  // Takes the events of one clock edge; throws TestFailure on a mismatch
  void consume(std::vector<TraceEvent>& events, uint64_t cycle);

  // Host-to-core doorbell bits written by the host, not yet known to the model
  void host_h2c_issued(uint32_t bits) { h2c_pending_ |= bits; }
  void host_h2c_answered(uint32_t bits) { h2c_answered_ |= bits & h2c_pending_; h2c_answered_cycle_ = cycle_; }

  // Empty when every expected register write has been seen
  std::string undrained() const;
  void clear_shadows();
  void set_mask_shadow(unsigned idx, uint64_t value) { mreg_shadow_.at(idx & 7) = value; }
  void forget_vector(unsigned idx) { vreg_known_.at(idx) = 0; }

  bool in_core_reset() const { return in_reset_; }
  uint64_t held_from() const { return backlog_.empty() ? ~0ull : backlog_.front().cycle; }
  std::string recent_pcs() const;
  uint64_t commits = 0;
  uint64_t faults = 0;
  uint64_t writes_checked = 0;
  uint64_t last_commit_cycle = 0;
  uint64_t core_resets = 0;
  uint32_t run_events = 0;       // OR of run-event bits since the last clear
  uint32_t last_run_event = 0;
  bool last_halt = false;        // the last committed bundle was a halt
  bool last_fault = false;       // the last model step faulted
  bmt::StepResult last_step;
  unsigned bundles_since_clear = 0;

 private:
  struct Expect {
    uint32_t scalar = 0;
    bmt::Vec vec{};
    uint64_t mask = 0;
    uint16_t pc = 0;
  };

  bool try_process(const TraceEvent& event);
  void on_commit(const TraceEvent& event);
  void on_fault(const TraceEvent& event);
  void on_sreg(const TraceEvent& event);
  void on_vreg(const TraceEvent& event);
  void on_mreg(const TraceEvent& event);
  bmt::StepResult step_model();
  void push_writes(const bmt::StepResult& result);
  bool dbrd_blocked(size_t position);
  bool rx_blocked(size_t position);
  std::string where() const;

  bmt::Model& model_;
  std::deque<TraceEvent> backlog_;
  std::deque<uint16_t> recent_;
  std::array<std::deque<Expect>, 32> sreg_queue_;
  std::array<std::deque<Expect>, 32> vreg_queue_;
  std::array<std::deque<Expect>, 8> mreg_queue_;
  std::array<uint32_t, 32> sreg_shadow_{};
  std::array<bmt::Vec, 32> vreg_shadow_{};
  std::array<uint64_t, 32> vreg_known_{};
  std::array<uint64_t, 8> mreg_shadow_{};
  uint32_t h2c_pending_ = 0;
  uint32_t h2c_answered_ = 0;
  uint64_t h2c_answered_cycle_ = 0;
  bool in_reset_ = false;
  uint64_t cycle_ = 0;
};

std::string fault_name(unsigned cause);
unsigned fault_code(const std::string& name);

}  // namespace bmt_tb
