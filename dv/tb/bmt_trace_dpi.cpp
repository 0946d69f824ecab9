// DPI entry points of the trace probe

#include <cstdint>

#include "bmt_trace_events.h"
#include "svdpi.h"

namespace bmt_tb {

std::vector<TraceEvent>& trace_events() {
  static std::vector<TraceEvent> events;
  return events;
}

namespace {
bool core_reset_active = false;
}  // namespace

bool core_reset_level() { return core_reset_active; }

}  // namespace bmt_tb

using bmt_tb::TraceEvent;
using bmt_tb::trace_events;

extern "C" {

void bmt_tb_core_reset(svBit active) {
  TraceEvent event{TraceEvent::Kind::kCoreReset};
  event.a = active;
  trace_events().push_back(event);
}

void bmt_tb_core_reset_level(svBit active) { bmt_tb::core_reset_active = active; }

void bmt_tb_commit(unsigned int pc, unsigned int next_pc, unsigned int seq, svBit halt) {
  TraceEvent event{TraceEvent::Kind::kCommit};
  event.a = pc;
  event.b = next_pc;
  event.c = seq;
  event.d = halt;
  trace_events().push_back(event);
}

void bmt_tb_fault(unsigned int cause, unsigned int slot, unsigned int pc) {
  TraceEvent event{TraceEvent::Kind::kFault};
  event.a = cause;
  event.b = slot;
  event.c = pc;
  trace_events().push_back(event);
}

void bmt_tb_run_event(unsigned int bits) {
  TraceEvent event{TraceEvent::Kind::kRunEvent};
  event.a = bits;
  trace_events().push_back(event);
}

void bmt_tb_sreg_write(unsigned int port, unsigned int idx, unsigned int data) {
  TraceEvent event{TraceEvent::Kind::kSreg};
  event.a = port;
  event.b = idx;
  event.c = data;
  trace_events().push_back(event);
}

void bmt_tb_vreg_write(unsigned int port, unsigned int idx, unsigned long long byte_en,
                       const svBitVecVal* data) {
  TraceEvent event{TraceEvent::Kind::kVreg};
  event.a = port;
  event.b = idx;
  event.mask = byte_en;
  for (unsigned byte = 0; byte < 64; ++byte) {
    event.vec[byte] = static_cast<uint8_t>(data[byte / 4] >> (8 * (byte % 4)));
  }
  trace_events().push_back(event);
}

void bmt_tb_mreg_write(unsigned int idx, unsigned long long bit_en, unsigned long long data) {
  TraceEvent event{TraceEvent::Kind::kMreg};
  event.b = idx;
  event.mask = bit_en;
  event.mdata = data;
  trace_events().push_back(event);
}
}
