// Reference model of the packet port

#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "bmt_model.h"

namespace bmt {

constexpr unsigned kRxQueueFrames = 64;
constexpr unsigned kTxQueueDescriptors = 32;
constexpr uint32_t kMaxFrameBytes = 9216;

// A frame as the ingress stream offers it, FCS included
struct IngressFrame {
  std::vector<uint8_t> bytes;
  uint64_t meta = 0;
  bool error = false;
};

// A frame as egress must send it
struct EgressFrame {
  std::vector<uint8_t> bytes;
  uint64_t meta = 0;
  bool error = false;
  uint64_t descriptor = 0;  // count of descriptors queued before it since reset
  uint8_t frame = 0;        // frame N of its descriptor
};

// Cycles between which the design performed the next rx instruction, and
// the value it wrote. Arrival and release times inside the window decide
// nothing by themselves, so the model takes the design's answer where the
// specification allows more than one.
struct RxWindow {
  bool valid = false;
  uint64_t earliest = 0;
  uint64_t latest = 0;
  Vec design{};
};

class PacketQueue {
 public:
  PacketQueue(std::vector<uint8_t>* dmem, uint32_t ring_base);

  void reset();

  static bool known(unsigned op) { return op >= 0x10 && op <= 0x15; }
  static bool writes_vd(unsigned op) { return op >= 0x10 && op <= 0x12; }

  // Ingress: the first beat of the next frame was taken in cycle. The whole
  // frame goes into data memory now, which is safe because the design makes
  // every core access to unwritten ring bytes wait. Returns an empty string,
  // or why the design should not have taken the beat.
  std::string arrive(const IngressFrame& frame, uint64_t cycle);
  // Why frame (counted from the last reset) should not have been taken, as far as the model's releases show
  std::string refusal(size_t frame) const;
  // Ingress: tlast of the newest frame was taken in cycle
  void finish(uint64_t cycle);
  uint32_t next_start() const;
  unsigned frames_arrived() const { return static_cast<unsigned>(records_.size()); }
  unsigned frames_held() const;

  // Egress frames in descriptor order, taken by the egress monitor
  std::deque<EgressFrame> egress;
  // Frames released, counted from the last reset, with the descriptor that released each,
  // kept only when record_releases is set
  bool record_releases = false;
  struct Release {
    size_t frame = 0;
    uint64_t descriptor = 0;
  };
  std::deque<Release> releases;
  // Egress monitor: every frame of descriptors up to this one has been sent
  void sent_through(uint64_t descriptor, uint64_t cycle);
  uint64_t descriptors() const { return descriptors_; }

  void set_window(const RxWindow& window) { window_ = window; }
  // What the model chose for the last rx instruction, and any inconsistency
  std::string note;

  // Job packets of the lookaside build carry no FCS, so FCS_BAD is never set
  bool frames_carry_fcs = true;

  void execute(uint32_t syllable, const Vec& va, const Vec& vb, uint64_t mk, uint16_t exec, Vec* vd);

 private:
  struct Record {
    uint8_t number = 0;
    uint32_t start = 0;
    uint32_t length = 0;
    uint64_t meta = 0;
    bool fcs_bad = false;
    bool upstream = false;
    bool truncated = false;
    uint64_t first_cycle = 0;
    bool last = false;
    uint64_t last_cycle = 0;
    bool released = false;
    uint64_t release_descriptor = 0;
    bool release_sent = false;
    uint64_t release_sent_cycle = 0;
    bool bad() const { return fcs_bad || upstream || truncated; }
  };

  uint32_t skew(unsigned number) const;
  const Record* find(uint32_t word) const;
  bool release_certain(const Record& record) const;
  uint32_t status_word(const Record& record, uint64_t when) const;
  uint32_t meta_word(const Record& record, uint64_t when, bool high) const;
  void pop(const std::vector<unsigned>& lanes, Vec* vd);
  void lookup(uint32_t syllable, const Vec& va, const std::vector<unsigned>& lanes, Vec* vd);
  void push(uint32_t word_a, uint32_t word_b, unsigned lane);
  std::vector<uint8_t> read(uint32_t addr, uint32_t len) const;

  std::vector<uint8_t>* dmem_;
  uint32_t ring_base_;
  std::vector<Record> records_;
  size_t held_from_ = 0;    // records before it are released, in frame order
  size_t unsent_from_ = 0;  // released records from it on wait for egress of their releasing descriptor
  unsigned popped_ = 0;
  uint64_t descriptors_ = 0;
  std::vector<uint32_t> staged_segment_;
  std::vector<uint64_t> staged_meta_;
  RxWindow window_;
};

// CRC-32 of Ethernet, as zlib computes it
uint32_t ethernet_crc(const uint8_t* data, size_t len);

}  // namespace bmt
