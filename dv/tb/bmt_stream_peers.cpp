// Ingress driver and egress monitor of the packet port

#include "bmt_stream_peers.h"

#include <algorithm>
#include <cmath>
#include <iostream>

namespace bmt_tb {

namespace {

constexpr unsigned kBeatBytes = 64;
constexpr uint64_t kAllKept = ~0ull;
constexpr uint64_t kNoCycle = ~0ull;

uint8_t beat_byte(const Wide512& data, unsigned index) {
  return static_cast<uint8_t>(data[index / 4] >> (8 * (index % 4)));
}

uint64_t keep_of(unsigned bytes) { return bytes >= kBeatBytes ? kAllKept : (1ull << bytes) - 1; }

unsigned kept_bytes(uint64_t keep) {
  unsigned count = 0;
  while (count < kBeatBytes && (keep >> count & 1)) ++count;
  return count;
}

bool same_beat(const DutOutputs& a, const DutOutputs& b) {
  return a.tx_tdata == b.tx_tdata && a.tx_tkeep == b.tx_tkeep && a.tx_tlast == b.tx_tlast && a.tx_tuser == b.tx_tuser;
}

std::string frame_text(const bmt::EgressFrame& frame) {
  return std::to_string(frame.bytes.size()) + " bytes, metadata " + hex(frame.meta, 16) + ", error " +
         std::to_string(frame.error);
}

}  // namespace

void StreamPeers::offer(const bmt::IngressFrame& frame, unsigned gap) {
  check(!frame.bytes.empty(), "testbench: an ingress frame needs at least one byte");
  pending_.push_back({frame, gap});
  ++offered_;
}

void StreamPeers::drive(DutInputs& in) {
  rst_n_ = in.rst_n;
  in.rx_tvalid = false;
  in.rx_tlast = false;
  in.rx_tkeep = 0;
  in.rx_tuser = 0;
  in.rx_tdata = Wide512{};
  in.tx_tready = rst_n_ && (tready_pct >= 100 || rng_.percent(tready_pct));
  if (!rst_n_ || pending_.empty()) {
    driven_ = in;
    return;
  }

  // Hold a beat until it is taken; start a frame at its due cycle
  const uint64_t now = cycle_ + 1;
  bool offer_beat = presented_;
  if (!offer_beat && beat_ == 0) {
    if (rx_interval > 0.0 && due_ + rx_interval < static_cast<double>(now)) due_ = static_cast<double>(now);
    const double due = std::max(due_, static_cast<double>(last_end_ + pending_.front().gap));
    offer_beat = static_cast<double>(now) >= due;
  } else if (!offer_beat && now > last_beat_ + rx_beat_gap) {
    offer_beat = rx_valid_pct >= 100 || rng_.percent(rx_valid_pct);
  }
  if (offer_beat) {
    const auto& frame = pending_.front().frame;
    const size_t from = size_t{beat_} * kBeatBytes;
    const unsigned bytes = static_cast<unsigned>(std::min<size_t>(kBeatBytes, frame.bytes.size() - from));
    const bool last = from + bytes == frame.bytes.size();
    for (unsigned index = 0; index < bytes; ++index) {
      in.rx_tdata[index / 4] |= uint32_t{frame.bytes[from + index]} << (8 * (index % 4));
    }
    in.rx_tvalid = true;
    in.rx_tkeep = keep_of(bytes);
    in.rx_tlast = last;
    if (beat_ == 0 && last) {
      in.rx_tuser = (frame.meta & ~1ull) | (frame.error ? 1 : 0);
    } else if (beat_ == 0) {
      in.rx_tuser = frame.meta;
    } else if (last) {
      in.rx_tuser = frame.error ? 1 : 0;
    }
    presented_ = true;
  }
  driven_ = in;
}

void StreamPeers::update(const DutOutputs& out, uint64_t cycle) {
  cycle_ = cycle;
  if (!rst_n_) {
    last_out_ = out;
    held_ = false;
    return;
  }

  // Ingress handshake, and tready held high inside a frame. The core reset
  // is reported a cycle late, so a low tready waits a cycle for that report.
  check(low_inside_ == kNoCycle, "ingress: rx_tready low at cycle " + std::to_string(low_inside_) +
                                     " inside a frame, at beat " + std::to_string(beat_));
  if (driven_.rx_tvalid) {
    if (out.rx_tready) {
      ingress_taken(cycle);
    } else {
      ++rx_tready_low;
      if (beat_ > 0 && !in_core_reset_) low_inside_ = cycle;
      check(!(offered_at_reset_end_ && cycle == reset_end_ + 1),
            "ingress: a beat offered since the first cycle after the core reset was not taken in the next cycle (" +
                std::to_string(cycle) + ")");
    }
  }
  offered_at_reset_end_ = offered_at_reset_end_ && cycle <= reset_end_;

  egress_beat(out, cycle);
  pull_expected();
  match(cycle);
  check_room(cycle, false);
}

// The design releases after the releasing txpush commits, but the checker
// can hold that commit behind an rx answer, so a first beat taken without room
// in the model's view is judged once the checker has taken every event up to
// the cycle after the beat
void StreamPeers::check_room(uint64_t cycle, bool final) {
  while (!doubtful_.empty() && model) {
    const auto& taken = doubtful_.front();
    const bool settled = cycle >= taken.second + 2 && (!checker_held_from || checker_held_from() > taken.second + 1);
    if (!final && !settled) return;
    std::string refusal = model->packet_queue().refusal(taken.first);
    check(refusal.empty(), "ingress: the first beat of frame " + std::to_string(taken.first) +
                               " since the reset was taken at cycle " + std::to_string(taken.second) + " although " +
                               refusal + " (judged at cycle " + std::to_string(cycle) + ")");
    doubtful_.pop_front();
  }
}

void StreamPeers::ingress_taken(uint64_t cycle) {
  const auto& frame = pending_.front().frame;
  presented_ = false;
  last_beat_ = cycle;
  if (beat_ == 0) {
    first_cycles_.push_back(cycle);
    lost_ = in_core_reset_;

    // Keep the fractional schedule while frames are taken on time
    if (rx_interval > 0.0) {
      due_ = static_cast<double>(cycle) <= std::ceil(due_) ? due_ + rx_interval : static_cast<double>(cycle) + rx_interval;
    }
    if (!lost_ && model && !model->packet_queue().arrive(frame, cycle).empty()) {
      doubtful_.push_back({model->packet_queue().frames_arrived() - 1, cycle});
    }
  }
  ++beat_;
  if (size_t{beat_} * kBeatBytes >= frame.bytes.size()) {
    if (!lost_ && model) model->packet_queue().finish(cycle);
    last_cycles_.push_back(cycle);
    ++finished_;
    last_end_ = cycle + 1;
    beat_ = 0;
    lost_ = false;
    pending_.pop_front();
  }
}

void StreamPeers::egress_beat(const DutOutputs& out, uint64_t cycle) {
  // A beat not taken stays on the bus unchanged
  if (held_) {
    check(out.tx_tvalid, "egress: tx_tvalid fell at cycle " + std::to_string(cycle) + " before the beat was taken");
    check(same_beat(out, last_out_), "egress: the beat changed at cycle " + std::to_string(cycle) +
                                         " while tx_tready was low");
  }
  held_ = out.tx_tvalid && !driven_.tx_tready;
  last_out_ = out;
  if (!out.tx_tvalid || !driven_.tx_tready) return;

  // Keep contiguous from byte 0, and full before the last beat
  const unsigned bytes = kept_bytes(out.tx_tkeep);
  check(bytes > 0 && out.tx_tkeep == keep_of(bytes),
        "egress: tkeep " + hex(out.tx_tkeep, 16) + " at cycle " + std::to_string(cycle) + " is not contiguous from byte 0");
  check(out.tx_tlast || bytes == kBeatBytes,
        "egress: tkeep " + hex(out.tx_tkeep, 16) + " is not full on a beat before tlast at cycle " + std::to_string(cycle));
  if (!open_) {
    open_ = true;
    beats_ = 0;
    current_ = SeenFrame{};
    current_.first_cycle = cycle;
    current_.frame.meta = out.tx_tuser;
  }
  for (unsigned index = 0; index < bytes; ++index) current_.frame.bytes.push_back(beat_byte(out.tx_tdata, index));
  ++beats_;
  if (!out.tx_tlast) return;

  open_ = false;
  current_.last_cycle = cycle;
  current_.frame.error = out.tx_tuser & 1;
  if (beats_ == 1) current_.frame.meta &= ~1ull;
  const bool one_byte_close = beats_ > 1 && bytes == 1 && beat_byte(out.tx_tdata, 0) == 0 && (out.tx_tuser & 1);
  frame_done(current_, one_byte_close, cycle);
}

void StreamPeers::frame_done(SeenFrame seen, bool one_byte_close, uint64_t cycle) {
  if (!cut_) {
    seen_.push_back(seen);
    unmatched_.push_back(seen);
    return;
  }

  // A frame cut by a core reset is sent whole, or closed by a one-byte error beat
  cut_ = false;
  const auto& sent = seen.frame;
  bool whole = cut_known_ && sent.bytes == cut_expected_.bytes && sent.error == cut_expected_.error;
  if (!whole) {
    check(one_byte_close, "egress: the frame open at the core reset ended at cycle " + std::to_string(cycle) +
                              " without the one-byte error beat (" + frame_text(sent) + ")");
    if (cut_known_) {
      const size_t prefix = sent.bytes.size() - 1;
      check(prefix <= cut_expected_.bytes.size() &&
                std::equal(sent.bytes.begin(), sent.bytes.begin() + prefix, cut_expected_.bytes.begin()),
            "egress: the frame cut by the core reset does not begin with the bytes of the model's frame");
    }
    seen.closed_by_reset = true;
  }
  if (model && cut_known_) model->packet_queue().sent_through(cut_expected_.descriptor, cycle);
  seen_.push_back(seen);
  std::cout << "  egress: the frame open at the core reset " << (whole ? "was sent whole" : "was closed by an error beat")
            << " at cycle " << cycle << std::endl;
}

void StreamPeers::pull_expected() {
  if (!model) return;
  auto& egress = model->packet_queue().egress;
  while (!egress.empty()) {
    expected_.push_back(egress.front());
    egress.pop_front();
  }
}

void StreamPeers::match(uint64_t cycle) {
  while (!unmatched_.empty() && !expected_.empty()) {
    const bmt::EgressFrame& sent = unmatched_.front().frame;
    const bmt::EgressFrame& want = expected_.front();
    const std::string which = "egress frame " + std::to_string(matched_) + " (descriptor " +
                              std::to_string(want.descriptor) + ", frame " + std::to_string(want.frame) + ")";
    check(sent.bytes.size() == want.bytes.size(),
          which + ": " + frame_text(sent) + ", model " + frame_text(want));
    auto differ = std::mismatch(sent.bytes.begin(), sent.bytes.end(), want.bytes.begin());
    check(differ.first == sent.bytes.end(),
          which + ": byte " + std::to_string(differ.first - sent.bytes.begin()) + " is " +
              hex(differ.first == sent.bytes.end() ? 0 : *differ.first, 2) + ", model " +
              hex(differ.second == want.bytes.end() ? 0 : *differ.second, 2));
    const uint64_t meta_care = unmatched_.front().first_cycle == unmatched_.front().last_cycle ? ~1ull : ~0ull;
    check((sent.meta & meta_care) == (want.meta & meta_care),
          which + ": metadata " + hex(sent.meta, 16) + ", model " + hex(want.meta & meta_care, 16));
    check(sent.error == want.error, which + ": error flag " + std::to_string(sent.error) + ", model " +
                                        std::to_string(want.error));
    if (model) model->packet_queue().sent_through(want.descriptor, cycle);
    ++matched_;
    unmatched_.pop_front();
    expected_.pop_front();
  }
}

void StreamPeers::core_reset(bool active, uint64_t cycle) {
  in_core_reset_ = active;
  if (active) reset_by_host_ = rst_n_;
  if (!active && reset_by_host_) {
    reset_end_ = cycle;
    check(first_cycles_.empty() || first_cycles_.back() != cycle,
          "ingress: a first beat was taken in the first cycle after the core reset (" + std::to_string(cycle) + ")");
    offered_at_reset_end_ = presented_ && beat_ == 0;
    if (offered_at_reset_end_) {
      ++rx_beats_at_reset_end;
      std::cout << "  ingress: a first beat was offered in the first cycle after the core reset (" << cycle << ")"
                << std::endl;
    }
  }
  if (!active) return;

  // Ingress: the frame in progress is lost, and its remaining beats are dropped
  if (beat_ > 0) lost_ = true;
  doubtful_.clear();
  low_inside_ = kNoCycle;

  // Egress: queued descriptors are dropped, and an open or held frame is closed
  pull_expected();
  cut_ = open_ || held_;
  cut_known_ = cut_ && !expected_.empty();
  if (cut_known_) cut_expected_ = expected_.front();
  expected_.clear();
  check(unmatched_.empty(), "egress: " + std::to_string(unmatched_.size()) +
                                " frames were sent with no descriptor before the core reset");
}

void StreamPeers::peer_reset() {
  if (beat_ > 0) {
    pending_.pop_front();
    ++finished_;
  }
  beat_ = 0;
  presented_ = false;
  lost_ = false;
  doubtful_.clear();
  low_inside_ = kNoCycle;
  due_ = 0.0;
  expected_.clear();
  unmatched_.clear();
  open_ = false;
  held_ = false;
  cut_ = false;
  if (model) model->packet_queue().egress.clear();
}

void StreamPeers::final_check() {
  check_room(cycle_, true);
  pull_expected();
  check(!open_, "egress: a frame is still open at the end of the test");
  check(unmatched_.empty(), "egress: " + std::to_string(unmatched_.size()) + " frames were sent with no descriptor (first: " +
                                (unmatched_.empty() ? std::string() : frame_text(unmatched_.front().frame)) + ")");
  check(expected_.empty(), "egress: " + std::to_string(expected_.size()) + " frames of the model were never sent (first: " +
                               (expected_.empty() ? std::string() : frame_text(expected_.front())) + ")");
}

}  // namespace bmt_tb
