// Lockstep checker against the reference model

#include "bmt_lockstep.h"

#include <sstream>

#include "bmt_model_pktq.h"
#include "bmt_tb_util.h"

namespace bmt_tb {

namespace {

const char* const kFaultNames[] = {"NONE", "ILLEGAL", "CONFLICT", "RANGE",
                                   "MISALIGNED", "LOOP", "STACK", "COMMAND"};
const char* const kPortNames[] = {"slot 0", "load-store", "vector ALU", "CRC result 0",
                                  "CRC result 1"};
constexpr unsigned kOpDbrd = 0x21;
// Checker cycles from a commit event back to the earliest cycle its queue command can act in
constexpr uint64_t kRxCommitMargin = 3;

std::string vec_text(const bmt::Vec& vec, uint64_t valid) {
  std::ostringstream text;
  for (int byte = 63; byte >= 0; --byte) {
    if (valid >> byte & 1) {
      static const char digits[] = "0123456789abcdef";
      text << digits[vec[byte] >> 4] << digits[vec[byte] & 15];
    } else {
      text << "..";
    }
    if (byte % 4 == 0 && byte) text << '_';
  }
  return text.str();
}

}  // namespace

std::string fault_name(unsigned cause) { return cause < 8 ? kFaultNames[cause] : "cause" + std::to_string(cause); }

unsigned fault_code(const std::string& name) {
  for (unsigned code = 0; code < 8; ++code) {
    if (name == kFaultNames[code]) return code;
  }
  fail("testbench: unknown fault name " + name);
}

Lockstep::Lockstep(bmt::Model& model) : model_(model) { clear_shadows(); }

void Lockstep::clear_shadows() {
  for (auto& queue : sreg_queue_) queue.clear();
  for (auto& queue : vreg_queue_) queue.clear();
  for (auto& queue : mreg_queue_) queue.clear();
  sreg_shadow_.fill(0);
  mreg_shadow_.fill(0);
  vreg_known_.fill(0);
  backlog_.clear();
}

std::string Lockstep::where() const {
  return " (cycle " + std::to_string(cycle_) + ", " + std::to_string(commits) + " bundles committed)";
}

void Lockstep::consume(std::vector<TraceEvent>& events, uint64_t cycle) {
  cycle_ = cycle;

  // Take resets first, then commits and faults, then register writes
  std::vector<TraceEvent> ordered;
  for (auto& event : events) {
    if (event.kind == TraceEvent::Kind::kCoreReset) ordered.push_back(event);
  }
  for (auto& event : events) {
    if (event.kind == TraceEvent::Kind::kCommit || event.kind == TraceEvent::Kind::kFault ||
        event.kind == TraceEvent::Kind::kRunEvent) {
      ordered.push_back(event);
    }
  }
  for (auto& event : events) {
    if (event.kind == TraceEvent::Kind::kSreg || event.kind == TraceEvent::Kind::kVreg ||
        event.kind == TraceEvent::Kind::kMreg) {
      ordered.push_back(event);
    }
  }
  events.clear();

  for (auto& event : ordered) {
    if (event.kind == TraceEvent::Kind::kCoreReset) {
      in_reset_ = event.a != 0;
      if (in_reset_) {
        // Work in flight is dropped by the reset, and so are its results
        ++core_resets;
        model_.reset();
        clear_shadows();
        h2c_pending_ = 0;
        h2c_answered_ = 0;
      }
      continue;
    }
    event.cycle = cycle;
    backlog_.push_back(event);
  }

  while (!backlog_.empty()) {
    if (!try_process(backlog_.front())) break;
    backlog_.pop_front();
  }

  // A bundle read at issue may commit a few cycles after the host write
  // was answered, so the model takes answered bits only after a margin.
  constexpr uint64_t kDoorbellMargin = 16;
  if (h2c_answered_ && cycle_ > h2c_answered_cycle_ + kDoorbellMargin) {
    uint32_t fresh = h2c_answered_ & h2c_pending_;
    if (fresh) model_.host_set_db_h2c(fresh);
    h2c_pending_ &= ~h2c_answered_;
    h2c_answered_ = 0;
  }
}

// A dbrd whose result depends on a host doorbell write still in flight is
// held until its register write shows which value the design read.
bool Lockstep::dbrd_blocked(size_t position) {
  if (h2c_pending_ == 0) return false;
  bmt::Bundle bundle = model_.read_imem(model_.issue_pc());
  uint32_t syllable = bundle[0];
  if ((syllable >> 26) != kOpDbrd) return false;
  unsigned rd = (syllable >> 21) & 31;
  if (rd == 0) return false;

  size_t earlier = sreg_queue_[rd].size();
  for (size_t index = position + 1; index < backlog_.size(); ++index) {
    const TraceEvent& event = backlog_[index];
    if (event.kind != TraceEvent::Kind::kSreg || event.b != rd) continue;
    if (earlier > 0) {
      --earlier;
      continue;
    }
    uint32_t seen = event.c & h2c_pending_;
    if (seen) {
      model_.host_set_db_h2c(seen);
      h2c_pending_ &= ~seen;
    }
    return false;
  }
  return true;
}

// An rx queue instruction answers from the frames that had arrived when the
// port performed it, somewhere between its commit and its register write.
// The commit is held until that write shows, and the model is given the
// window and the design's answer; it checks the answer against the arrival
// and release times inside the window, and takes it where both are allowed.
bool Lockstep::rx_blocked(size_t position) {
  uint32_t syllable = model_.read_imem(model_.issue_pc())[1];
  if (!bmt::PacketQueue::writes_vd(syllable >> 26)) return false;
  unsigned vd = (syllable >> 21) & 31;

  size_t earlier = vreg_queue_[vd].size();
  for (size_t index = position + 1; index < backlog_.size(); ++index) {
    const TraceEvent& event = backlog_[index];
    if (event.kind != TraceEvent::Kind::kVreg || event.b != vd) continue;
    if (earlier > 0) {
      --earlier;
      continue;
    }
    bmt::RxWindow window;
    window.valid = true;
    window.earliest = backlog_[position].cycle > kRxCommitMargin ? backlog_[position].cycle - kRxCommitMargin : 0;
    window.latest = event.cycle - 1;
    window.design = vreg_shadow_[vd];
    for (unsigned byte = 0; byte < 64; ++byte) {
      if (event.mask >> byte & 1) window.design[byte] = event.vec[byte];
    }
    model_.packet_queue().set_window(window);
    return false;
  }
  return true;
}

bool Lockstep::try_process(const TraceEvent& event) {
  switch (event.kind) {
    case TraceEvent::Kind::kCommit:
      if (dbrd_blocked(0) || rx_blocked(0)) return false;
      on_commit(event);
      break;
    case TraceEvent::Kind::kFault:
      on_fault(event);
      break;
    case TraceEvent::Kind::kRunEvent:
      run_events |= event.a;
      last_run_event = event.a;
      break;
    case TraceEvent::Kind::kSreg:
      on_sreg(event);
      break;
    case TraceEvent::Kind::kVreg:
      on_vreg(event);
      break;
    case TraceEvent::Kind::kMreg:
      on_mreg(event);
      break;
    default:
      break;
  }
  return true;
}

bmt::StepResult Lockstep::step_model() {
  bmt::StepResult result = model_.step();
  last_step = result;
  ++bundles_since_clear;
  return result;
}

void Lockstep::on_commit(const TraceEvent& event) {
  uint16_t model_pc = model_.issue_pc();
  check(event.a == model_pc, "commit: design committed PC " + std::to_string(event.a) +
                                 ", model is at PC " + std::to_string(model_pc) + where());
  bmt::StepResult result = step_model();
  std::string& note = model_.packet_queue().note;
  if (!note.empty()) {
    std::string text = note;
    note.clear();
    fail("packet port at PC " + std::to_string(event.a) + ": " + text + where());
  }
  check(result.fault == bmt::Fault::kNone,
        "commit: design committed PC " + std::to_string(event.a) + ", model faults there with " +
            fault_name(static_cast<unsigned>(result.fault)) + " in slot " +
            std::to_string(result.fault_slot) + where());
  check(event.b == result.next_pc, "commit: PC " + std::to_string(event.a) + " next PC design " +
                                       std::to_string(event.b) + ", model " +
                                       std::to_string(result.next_pc) + where());
  check((event.d != 0) == result.halt, "commit: PC " + std::to_string(event.a) + " halt flag design " +
                                           std::to_string(event.d) + ", model " +
                                           std::to_string(result.halt) + where());
  ++commits;
  recent_.push_back(result.pc);
  if (recent_.size() > 8) recent_.pop_front();
  last_commit_cycle = cycle_;
  last_halt = result.halt;
  last_fault = false;
  push_writes(result);
}

void Lockstep::on_fault(const TraceEvent& event) {
  uint16_t model_pc = model_.issue_pc();
  std::string seen = fault_name(event.a) + " in slot " + std::to_string(event.b) + " at PC " +
                     std::to_string(event.c);
  check(event.c == model_pc, "fault: design reports " + seen + ", model is at PC " +
                                 std::to_string(model_pc) + where());
  bmt::StepResult result = step_model();
  check(result.fault != bmt::Fault::kNone,
        "fault: design reports " + seen + ", model executes the bundle without a fault" + where());
  check(static_cast<unsigned>(result.fault) == event.a && result.fault_slot == event.b,
        "fault: design reports " + seen + ", model " + fault_name(static_cast<unsigned>(result.fault)) +
            " in slot " + std::to_string(result.fault_slot) + where());
  check(result.writes.empty(), "fault: model reports register writes for a faulting bundle");
  ++faults;
  last_commit_cycle = cycle_;
  last_fault = true;
  last_halt = false;
}

void Lockstep::push_writes(const bmt::StepResult& result) {
  for (const auto& write : result.writes) {
    Expect expect;
    expect.pc = result.pc;
    switch (write.kind) {
      case bmt::RegWrite::Kind::kScalar:
        if (write.idx == 0) break;
        expect.scalar = write.scalar;
        sreg_queue_.at(write.idx).push_back(expect);
        break;
      case bmt::RegWrite::Kind::kVector:
        expect.vec = write.vec;
        vreg_queue_.at(write.idx).push_back(expect);
        break;
      case bmt::RegWrite::Kind::kMask:
        if (write.idx == 0) break;
        expect.mask = write.mask;
        mreg_queue_.at(write.idx).push_back(expect);
        break;
    }
  }
}

void Lockstep::on_sreg(const TraceEvent& event) {
  unsigned idx = event.b;
  if (idx == 0) return;
  std::string port = event.a < 5 ? kPortNames[event.a] : "port?";
  auto& queue = sreg_queue_.at(idx);
  check(!queue.empty(), "r" + std::to_string(idx) + ": " + port + " wrote " + hex(event.c, 8) +
                            " with no write expected" + where());
  const Expect& expect = queue.front();
  sreg_shadow_[idx] = event.c;
  check(event.c == expect.scalar, "r" + std::to_string(idx) + ": " + port + " wrote " +
                                      hex(event.c, 8) + ", model expects " + hex(expect.scalar, 8) +
                                      " from the bundle at PC " + std::to_string(expect.pc) + where());
  queue.pop_front();
  ++writes_checked;
}

void Lockstep::on_vreg(const TraceEvent& event) {
  unsigned idx = event.b;
  std::string port = event.a < 5 ? kPortNames[event.a] : "port?";
  auto& queue = vreg_queue_.at(idx);
  check(!queue.empty(), "v" + std::to_string(idx) + ": " + port + " wrote with no write expected" + where());
  const Expect& expect = queue.front();
  auto& shadow = vreg_shadow_[idx];
  for (unsigned byte = 0; byte < 64; ++byte) {
    if (event.mask >> byte & 1) shadow[byte] = event.vec[byte];
  }
  vreg_known_[idx] |= event.mask;

  // Compare every byte the design has written since reset
  uint64_t known = vreg_known_[idx];
  uint64_t differ = 0;
  for (unsigned byte = 0; byte < 64; ++byte) {
    if ((known >> byte & 1) && shadow[byte] != expect.vec[byte]) differ |= 1ull << byte;
  }
  check(differ == 0, "v" + std::to_string(idx) + ": " + port + " write from the bundle at PC " +
                         std::to_string(expect.pc) + " leaves\n  design " + vec_text(shadow, known) +
                         "\n  model  " + vec_text(expect.vec, ~0ull) + "\n  differing bytes " +
                         hex(differ, 16) + where());
  queue.pop_front();
  ++writes_checked;
}

void Lockstep::on_mreg(const TraceEvent& event) {
  unsigned idx = event.b & 7;
  if (idx == 0) return;
  auto& queue = mreg_queue_.at(idx);
  check(!queue.empty(), "m" + std::to_string(idx) + ": written with no write expected" + where());
  const Expect& expect = queue.front();
  auto& shadow = mreg_shadow_[idx];
  shadow = (shadow & ~event.mask) | (event.mdata & event.mask);
  check(shadow == expect.mask, "m" + std::to_string(idx) + ": design " + hex(shadow, 16) +
                                   ", model expects " + hex(expect.mask, 16) +
                                   " from the bundle at PC " + std::to_string(expect.pc) + where());
  queue.pop_front();
  ++writes_checked;
}

std::string Lockstep::recent_pcs() const {
  std::string text;
  for (uint16_t pc : recent_) text += " " + std::to_string(pc);
  return text.empty() ? " (none)" : text;
}

std::string Lockstep::undrained() const {
  std::ostringstream text;
  for (unsigned idx = 0; idx < 32; ++idx) {
    if (!sreg_queue_[idx].empty()) {
      text << " r" << idx << " (" << sreg_queue_[idx].size() << " from PC " << sreg_queue_[idx].front().pc << ")";
    }
    if (!vreg_queue_[idx].empty()) {
      text << " v" << idx << " (" << vreg_queue_[idx].size() << " from PC " << vreg_queue_[idx].front().pc << ")";
    }
  }
  for (unsigned idx = 0; idx < 8; ++idx) {
    if (!mreg_queue_[idx].empty()) {
      text << " m" << idx << " (" << mreg_queue_[idx].size() << " from PC " << mreg_queue_[idx].front().pc << ")";
    }
  }
  if (!backlog_.empty()) text << " and " << backlog_.size() << " trace events held";
  return text.str();
}

}  // namespace bmt_tb
