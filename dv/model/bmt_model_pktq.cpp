// Reference model of the packet port

#include "bmt_model_pktq.h"

#include <zlib.h>

#include <algorithm>
#include <cstdio>
#include <limits>

#include "bmt_model_internal.h"

namespace bmt {

namespace {

constexpr uint32_t kCrcResidue = 0x2144DF1C;  // zlib CRC-32 of a frame with a good FCS
constexpr uint64_t kReleaseMargin = 64;
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

enum QueueOp : unsigned {
  kRxPop = 0x10,
  kRxStat = 0x11,
  kRxMeta = 0x12,
  kTxSeg = 0x13,
  kTxMeta = 0x14,
  kTxPush = 0x15,
};

// Field positions of the queue words
constexpr uint32_t kAddressMask = 0x3FFFF;
constexpr unsigned kNumberShift = 18;
constexpr uint32_t kValid = 1u << 31;

std::string word_text(uint32_t word) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", word);
  return text;
}

}  // namespace

uint32_t ethernet_crc(const uint8_t* data, size_t len) {
  return static_cast<uint32_t>(crc32(crc32(0L, Z_NULL, 0), data, static_cast<uInt>(len)));
}

PacketQueue::PacketQueue(std::vector<uint8_t>* dmem, uint32_t ring_base) : dmem_(dmem), ring_base_(ring_base) {
  staged_segment_.assign(kNumLanes, 0);
  staged_meta_.assign(kNumLanes, 0);
  reset();
}

// Keep the staged words, which no reset clears
void PacketQueue::reset() {
  records_.clear();
  held_from_ = 0;
  unsent_from_ = 0;
  egress.clear();
  releases.clear();
  popped_ = 0;
  descriptors_ = 0;
  window_ = RxWindow{};
  note.clear();
}

uint32_t PacketQueue::skew(unsigned number) const { return 64 * ((number / 8) % 2) + 8 * (number % 8); }

// Placement of the next frame: a 128-byte boundary past the last one plus the skew, never wrapping
uint32_t PacketQueue::next_start() const {
  const unsigned number = records_.size() & 0xFF;
  if (records_.empty()) return ring_base_;
  const Record& last = records_.back();
  const uint64_t end = uint64_t{last.start} + last.length;
  const uint64_t start = ((end + 127) & ~uint64_t{127}) + skew(number);
  if (start + kMaxFrameBytes > dmem_->size()) return ring_base_ + skew(number);
  return static_cast<uint32_t>(start);
}

unsigned PacketQueue::frames_held() const { return static_cast<unsigned>(records_.size() - held_from_); }

std::string PacketQueue::arrive(const IngressFrame& frame, uint64_t cycle) {
  Record record;
  record.number = static_cast<uint8_t>(records_.size());
  record.start = next_start();
  record.length = static_cast<uint32_t>(std::min<size_t>(frame.bytes.size(), kMaxFrameBytes));
  record.truncated = frame.bytes.size() > kMaxFrameBytes;
  record.fcs_bad = frames_carry_fcs && ethernet_crc(frame.bytes.data(), frame.bytes.size()) != kCrcResidue;
  record.upstream = frame.error;
  record.meta = frame.bytes.size() <= 64 ? frame.meta & ~uint64_t{1} : frame.meta;
  record.first_cycle = cycle;

  // Write the kept bytes, and the rest of their last word as the stream drove it (zero)
  const uint32_t written = (record.length + 3) & ~3u;
  for (uint32_t offset = 0; offset < written; ++offset) {
    const uint8_t value = offset < record.length ? frame.bytes[offset] : 0;
    (*dmem_)[(record.start + offset) % dmem_->size()] = value;
  }
  records_.push_back(record);
  return refusal(records_.size() - 1);
}

// Room the design must have seen for a frame when it took its first beat,
// judged with the model's releases so far
std::string PacketQueue::refusal(size_t frame) const {
  if (frame >= records_.size() || frame < held_from_) return "";
  const Record& record = records_[frame];
  if (frame - held_from_ >= kRxQueueFrames) return "the rx queue already held 64 frames";
  for (size_t index = held_from_; index < frame; ++index) {
    const Record& held = records_[index];
    const uint32_t held_end = held.start + (held.last ? held.length : kMaxFrameBytes);
    if (held.start < record.start + kMaxFrameBytes && record.start < held_end) {
      return "its 9,216 bytes from " + std::to_string(record.start) + " overlap frame " +
             std::to_string(held.number) + " at " + std::to_string(held.start) + ", not yet released";
    }
  }
  return "";
}

void PacketQueue::finish(uint64_t cycle) {
  if (records_.empty() || records_.back().last) return;
  records_.back().last = true;
  records_.back().last_cycle = cycle;
}

void PacketQueue::sent_through(uint64_t descriptor, uint64_t cycle) {
  for (; unsent_from_ < held_from_ && records_[unsent_from_].release_descriptor <= descriptor; ++unsent_from_) {
    records_[unsent_from_].release_sent = true;
    records_[unsent_from_].release_sent_cycle = cycle;
  }
}

// Most recent frame with the number of an rx word
const PacketQueue::Record* PacketQueue::find(uint32_t word) const {
  const uint8_t number = static_cast<uint8_t>(word >> kNumberShift);
  for (auto it = records_.rbegin(); it != records_.rend(); ++it) {
    if (it->number == number) return &*it;
  }
  return nullptr;
}

// The design releases later than the model, once egress has read the frame
// and older accesses are performed; a margin after the releasing descriptor
// was seen whole on egress makes the release certain
bool PacketQueue::release_certain(const Record& record) const {
  return record.released && record.release_sent && record.last &&
         window_.earliest > record.release_sent_cycle + kReleaseMargin;
}

uint32_t PacketQueue::status_word(const Record& record, uint64_t when) const {
  if (record.first_cycle >= when) return 0;
  uint32_t word = uint32_t{record.number} << kNumberShift;
  if (record.last && record.last_cycle < when) {
    word |= record.length | uint32_t{record.fcs_bad} << 14 | uint32_t{record.upstream} << 15 |
            uint32_t{record.truncated} << 16 | kValid;
  }
  return word;
}

uint32_t PacketQueue::meta_word(const Record& record, uint64_t when, bool high) const {
  if (record.first_cycle >= when) return 0;
  return static_cast<uint32_t>(high ? record.meta >> 32 : record.meta);
}

void PacketQueue::pop(const std::vector<unsigned>& lanes, Vec* vd) {
  const unsigned arrived = frames_arrived();
  auto seen_by = [&](uint64_t when) {
    unsigned count = popped_;
    while (count < arrived && records_[count].first_cycle < when) ++count;
    return std::max(count, popped_) - popped_;
  };
  const unsigned wanted = static_cast<unsigned>(lanes.size());
  unsigned fewest = std::min(wanted, window_.valid ? seen_by(window_.earliest) : arrived - popped_);
  unsigned most = std::min(wanted, window_.valid ? seen_by(window_.latest) : arrived - popped_);

  // Take the count the design popped when its timing allows it
  unsigned count = most;
  if (window_.valid) {
    unsigned design = 0;
    for (unsigned lane : lanes) design += (get_lane(window_.design, lane) & kValid) ? 1 : 0;
    if (design >= fewest && design <= most) {
      count = design;
    } else {
      note = "rxpop: the design popped " + std::to_string(design) + " frames, its timing allows " +
             std::to_string(fewest) + " to " + std::to_string(most);
    }
  }
  for (unsigned index = 0; index < wanted; ++index) {
    uint32_t word = 0;
    if (index < count) {
      const Record& record = records_[popped_ + index];
      word = record.start | uint32_t{record.number} << kNumberShift | kValid;
    }
    set_lane(*vd, lanes[index], word);
  }
  popped_ += count;
}

void PacketQueue::lookup(uint32_t syllable, const Vec& va, const std::vector<unsigned>& lanes, Vec* vd) {
  const bool meta = field(syllable, 31, 26) == kRxMeta;
  const bool high = field(syllable, 0, 0) != 0;
  const uint64_t earliest = window_.valid ? window_.earliest : kNever;
  const uint64_t latest = window_.valid ? window_.latest : kNever;
  for (unsigned lane : lanes) {
    const Record* record = find(get_lane(va, lane));
    std::vector<uint32_t> allowed;
    if (record) {
      auto value = [&](uint64_t when) { return meta ? meta_word(*record, when, high) : status_word(*record, when); };
      if (record->released && release_certain(*record)) {
        allowed = {0};
      } else {
        allowed = {value(latest), value(earliest)};
        if (record->released) allowed.push_back(0);
      }
    } else {
      allowed = {0};
    }

    uint32_t word = allowed.front();
    if (window_.valid) {
      const uint32_t design = get_lane(window_.design, lane);
      if (std::find(allowed.begin(), allowed.end(), design) != allowed.end()) {
        word = design;
      } else if (note.empty()) {
        note = std::string(meta ? "rxmeta" : "rxstat") + ": lane " + std::to_string(lane) + " the design read " +
               word_text(design) + ", the model allows " + word_text(allowed.front());
      }
    }
    set_lane(*vd, lane, word);
  }
}

std::vector<uint8_t> PacketQueue::read(uint32_t addr, uint32_t len) const {
  std::vector<uint8_t> bytes(len);
  for (uint32_t offset = 0; offset < len; ++offset) bytes[offset] = (*dmem_)[(addr + offset) % dmem_->size()];
  return bytes;
}

// One tx descriptor: ring and staged segments joined, metadata, FCS, release
void PacketQueue::push(uint32_t word_a, uint32_t word_b, unsigned lane) {
  const uint64_t descriptor = descriptors_++;
  const uint8_t number = static_cast<uint8_t>(word_a >> kNumberShift);
  const unsigned end_kind = field(word_a, 27, 26);
  const bool append_fcs = field(word_a, 28, 28) != 0;
  const bool release = field(word_a, 29, 29) != 0;
  const bool staged_meta = field(word_a, 30, 30) != 0;
  const bool add_segment = field(word_a, 31, 31) != 0;
  const bool staged_first = field(word_b, 14, 14) != 0;

  Record* record = nullptr;
  for (auto it = records_.rbegin(); it != records_.rend() && !record; ++it) {
    if (it->number == number) record = &*it;
  }
  if (!record && note.empty()) note = "txpush names frame " + std::to_string(number) + ", which has not arrived";
  if (record && record->released && note.empty()) {
    note = "txpush names frame " + std::to_string(number) + ", which an older descriptor released";
  }

  // Ring segment
  const uint32_t ring_start = word_a & kAddressMask;
  uint32_t ring_length = 0;
  if (end_kind == 0) {
    ring_length = field(word_b, 13, 0);
  } else if (end_kind != 3 && record) {
    const uint32_t end = record->start + record->length - (end_kind == 1 ? 4 : 0);
    ring_length = end > ring_start ? end - ring_start : 0;
  }
  std::vector<uint8_t> ring = read(ring_start, ring_length);

  // Staged segment
  std::vector<uint8_t> staged;
  if (add_segment) {
    const uint32_t segment = staged_segment_[lane];
    staged = read(segment & kAddressMask, segment >> 18);
  }

  EgressFrame frame;
  frame.descriptor = descriptor;
  frame.frame = number;
  frame.bytes = staged_first ? staged : ring;
  const std::vector<uint8_t>& second = staged_first ? ring : staged;
  frame.bytes.insert(frame.bytes.end(), second.begin(), second.end());
  frame.meta = staged_meta ? staged_meta_[lane] : (record ? record->meta : 0);
  // A descriptor without a ring segment sends no byte of frame N and leaves as good
  frame.error = record && record->bad() && end_kind != 3;
  if (append_fcs && !frame.bytes.empty()) {
    uint32_t fcs = ethernet_crc(frame.bytes.data(), frame.bytes.size());
    if (frame.error) fcs = ~fcs;
    for (unsigned byte = 0; byte < 4; ++byte) frame.bytes.push_back(static_cast<uint8_t>(fcs >> (8 * byte)));
  }
  if (!frame.bytes.empty()) egress.push_back(frame);

  // Release through frame N, oldest first
  if (release && record && !record->released) {
    while (held_from_ < records_.size()) {
      Record& held = records_[held_from_++];
      held.released = true;
      held.release_descriptor = descriptor;
      if (record_releases) releases.push_back({held_from_ - 1, descriptor});
      if (&held == record) break;
    }
  }
}

void PacketQueue::execute(uint32_t syllable, const Vec& va, const Vec& vb, uint64_t mk, uint16_t exec, Vec* vd) {
  std::vector<unsigned> lanes;
  for (unsigned lane = 0; lane < kNumLanes; ++lane) {
    if (exec_bit(exec, lane) && mask_bit(mk, 4 * lane)) lanes.push_back(lane);
  }
  switch (field(syllable, 31, 26)) {
    case kRxPop: pop(lanes, vd); break;
    case kRxStat:
    case kRxMeta: lookup(syllable, va, lanes, vd); break;
    case kTxSeg:
      for (unsigned lane : lanes) staged_segment_[lane] = get_lane(va, lane);
      break;
    case kTxMeta:
      for (unsigned lane : lanes) staged_meta_[lane] = uint64_t{get_lane(vb, lane)} << 32 | get_lane(va, lane);
      break;
    case kTxPush:
      for (unsigned lane : lanes) push(get_lane(va, lane), get_lane(vb, lane), lane);
      break;
    default: break;
  }
  window_ = RxWindow{};
}

}  // namespace bmt
