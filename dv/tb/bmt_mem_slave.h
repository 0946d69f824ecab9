// Memory master peer

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "bmt_tb_pins.h"
#include "bmt_tb_util.h"

namespace bmt_tb {

// Response codes of the memory master port
constexpr uint8_t kMemOkay = 0;
constexpr uint8_t kMemSlverr = 2;
constexpr uint8_t kMemDecerr = 3;

// Channel behaviour of the memory slave
struct MemProfile {
  unsigned awready_pct = 70;
  unsigned wready_pct = 70;
  unsigned arready_pct = 70;
  unsigned rvalid_pct = 80;   // chance to present a beat when one is due
  unsigned bvalid_pct = 80;
  unsigned latency_min = 4;   // cycles from request to first response
  unsigned latency_max = 60;
  bool interleave = true;     // beats of different read IDs interleaved

  static MemProfile named(const std::string& name);
};

// An address range that answers with an error response
struct MemErrorRange {
  uint64_t first = 0;
  uint64_t last = 0;  // inclusive
  uint8_t resp = kMemSlverr;
  bool reads = true;
  bool writes = true;
};

// Host memory behind the memory master port: a sparse byte store with
// random latency, reordering, interleaving and backpressure, injected
// error responses, and checks of the master's rules.
//
// Error responses are a pure function of the address, so a reference model
// can predict them. A read beat takes the response of its 64-byte beat. A
// write burst takes the response of its 1 KB block, because a burst never
// crosses one and its beats therefore always share one response.
class MemSlave {
 public:
  explicit MemSlave(Rng& rng) : rng_(rng) {}

  void drive(DutInputs& in);
  void update(const DutOutputs& out, uint64_t cycle);

  // rst_n: channel state is dropped, memory contents are kept
  void reset();

  // Core reset level of the design in this cycle, given before update(). After
  // the first cycle of the reset no new request may rise until every request
  // from before it is answered.
  void core_reset(bool active, uint64_t cycle);

  // Byte store; unwritten bytes read as zero
  uint8_t read_byte(uint64_t addr) const;
  void write_byte(uint64_t addr, uint8_t value);
  void fill(uint64_t addr, const std::vector<uint8_t>& bytes);
  std::vector<uint8_t> read(uint64_t addr, size_t len) const;
  std::vector<uint64_t> pages() const;  // base addresses of 4 KB pages ever written
  static constexpr uint64_t kPageBytes = 4096;

  // Injected responses
  uint8_t read_response(uint64_t beat_addr) const;
  uint8_t write_response(uint64_t addr) const;
  std::vector<MemErrorRange> error_ranges;
  unsigned error_rate_ppm = 0;  // per read beat and per write block
  uint64_t error_seed = 1;

  // Request order: with check_order set, the requests must cut the expected
  // host ranges into bursts from each range's start upwards, ranges in the
  // order given, reads and writes apart. A core reset drops the ranges.
  bool check_order = false;
  void expect_transfer(bool write, uint64_t host, uint64_t len);
  std::string order_pending() const;  // empty when every range was requested

  // The expected ranges and the write bursts that cover a host address
  std::string who_wrote(uint64_t addr) const;

  // True when no request is outstanding and no write data is pending
  bool quiet() const;
  // Read bursts of an ID with beats still to return, or write bursts of an ID with beats still to come
  unsigned bursts_open(uint8_t id, bool write) const;
  std::string stats() const;

  // IDs outside the table DMA's (job DMA in the lookaside build) may have
  // several bursts outstanding; responses keep their order within an ID
  uint64_t shared_ids = 0;

  bool expect_idle = true;  // no request may come
  bool stall = false;        // every request and write data ready held low
  MemProfile profile;

  // Counts
  uint64_t requests = 0;
  uint64_t read_bursts = 0;
  uint64_t write_bursts = 0;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  uint64_t zero_strobe_beats = 0;
  uint64_t error_responses = 0;
  unsigned reads_outstanding = 0;
  unsigned max_reads_outstanding = 0;
  unsigned shared_reads_outstanding = 0;      // of the shared IDs alone
  unsigned max_reads_outstanding_mixed = 0;   // largest total while both kinds of ID have reads outstanding
  unsigned max_writes_outstanding = 0;
  uint64_t first_read_beat = 0, last_read_beat = 0;
  uint64_t first_write_beat = 0, last_write_beat = 0;
  std::vector<uint64_t> read_request_cycles;  // acceptance cycle of every read burst
  uint64_t core_reset_drains = 0;              // core resets that found requests outstanding
  uint64_t core_reset_holds = 0;               // core resets that found a request held valid at the port

 private:
  struct ReadBurst {
    uint8_t id;
    uint64_t addr;
    unsigned beats;
    unsigned done = 0;
    uint64_t due = 0;
    bool before_reset = false;
  };
  struct WriteBurst {
    uint8_t id;
    uint64_t addr;
    unsigned beats;
    unsigned done = 0;
    uint8_t resp = kMemOkay;
    uint64_t due = 0;
    bool before_reset = false;
  };
  struct WriteBeat {
    Wide512 data;
    uint64_t strb;
    bool last;
    bool drain;      // first presented after the first cycle of the core reset
    uint64_t first;  // cycle first presented
  };
  struct Beat {
    size_t index = 0;
    Wide512 data{};
    uint8_t resp = kMemOkay;
    bool last = false;
  };

  void check_stable(const DutOutputs& out, uint64_t cycle);
  void check_request(uint8_t id, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst, bool write,
                     uint64_t cycle);
  void accept_write_beat(const WriteBeat& beat, uint64_t cycle);
  void write_burst_beat(WriteBurst& burst, const WriteBeat& beat, uint64_t cycle);
  struct Span {
    uint64_t next;  // next beat address expected
    uint64_t last;  // last beat address of the range
  };
  struct Seen {
    uint64_t addr;
    unsigned beats;
    uint64_t cycle;
  };
  void match_order(bool write);
  std::array<std::deque<Span>, 2> plan_;
  std::array<std::deque<Seen>, 2> seen_;
  std::vector<std::pair<Span, uint64_t>> write_ranges_;  // with the cycle they were expected
  std::vector<Seen> write_requests_;

  unsigned latency();
  uint8_t response(uint64_t unit, uint64_t bytes, bool write) const;
  unsigned pre_reset_left() const;

  Rng& rng_;
  std::map<uint64_t, std::array<uint8_t, kPageBytes>> store_;
  std::vector<ReadBurst> reads_;
  std::deque<WriteBurst> aw_;           // addresses waiting for their data, in order
  std::deque<WriteBeat> early_w_;       // data ahead of its address
  std::vector<WriteBurst> responses_;   // complete bursts waiting for their response
  unsigned writes_outstanding_ = 0;
  uint64_t read_ids_ = 0;               // bit per read ID outstanding
  uint64_t write_ids_ = 0;              // bit per write ID outstanding

  Beat r_beat_;
  bool rvalid_ = false;
  int r_burst_id_ = -1;                  // burst being sent when not interleaving
  size_t b_index_ = 0;
  bool bvalid_ = false;
  bool awready_ = false, wready_ = false, arready_ = false;

  // Previous cycle's outputs for the stability checks
  DutOutputs last_{};
  bool last_awready_ = false, last_wready_ = false, last_arready_ = false;
  bool have_last_ = false;

  // Core reset tracking
  bool in_core_reset_ = false;
  uint64_t core_reset_cycle_ = 0;
  uint64_t w_first_ = 0;  // cycle the write beat on the port was first presented
  bool draining_ = false;
  uint64_t cycle_ = 0;
};

}  // namespace bmt_tb
