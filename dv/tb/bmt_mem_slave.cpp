// Memory master peer

#include "bmt_mem_slave.h"

#include <algorithm>
#include <cstdio>

namespace bmt_tb {

namespace {

constexpr unsigned kBeatBytes = 64;
constexpr uint64_t kBlockBytes = 1024;
constexpr unsigned kMaxBeats = 16;
constexpr unsigned kReadIds = 32;
constexpr unsigned kWriteIdFirst = 32;
constexpr unsigned kWriteIds = 8;
constexpr unsigned kSizeBeat = 6;
constexpr unsigned kBurstIncr = 1;
uint64_t mix(uint64_t value) {
  value ^= value >> 33;
  value *= 0xFF51AFD7ED558CCDull;
  value ^= value >> 33;
  value *= 0xC4CEB9FE1A85EC53ull;
  value ^= value >> 33;
  return value;
}

bool contiguous(uint64_t strb) {
  if (strb == 0) return false;
  uint64_t low = strb & (~strb + 1);
  uint64_t run = strb + low;
  return (run & strb) == 0;
}

std::string at(uint64_t cycle) { return " at cycle " + std::to_string(cycle); }

}  // namespace

MemProfile MemProfile::named(const std::string& name) {
  MemProfile profile;
  if (name == "fast") {
    profile.awready_pct = profile.wready_pct = profile.arready_pct = 100;
    profile.rvalid_pct = profile.bvalid_pct = 100;
    profile.latency_min = profile.latency_max = 24;
  } else if (name == "slow") {
    profile.awready_pct = profile.wready_pct = profile.arready_pct = 30;
    profile.rvalid_pct = profile.bvalid_pct = 40;
    profile.latency_min = 20;
    profile.latency_max = 300;
  } else if (name == "deep") {
    // Ready requests and a long latency keep many reads outstanding
    profile.awready_pct = profile.wready_pct = profile.arready_pct = 100;
    profile.rvalid_pct = 90;
    profile.bvalid_pct = 90;
    profile.latency_min = 150;
    profile.latency_max = 400;
  } else {
    check(name == "random", "memory slave: unknown profile " + name);
  }
  return profile;
}

// Byte store
uint8_t MemSlave::read_byte(uint64_t addr) const {
  auto it = store_.find(addr & ~(kPageBytes - 1));
  return it == store_.end() ? 0 : it->second[addr & (kPageBytes - 1)];
}

void MemSlave::write_byte(uint64_t addr, uint8_t value) {
  auto it = store_.find(addr & ~(kPageBytes - 1));
  if (it == store_.end()) {
    it = store_.emplace(addr & ~(kPageBytes - 1), std::array<uint8_t, kPageBytes>{}).first;
  }
  it->second[addr & (kPageBytes - 1)] = value;
}

void MemSlave::fill(uint64_t addr, const std::vector<uint8_t>& bytes) {
  for (size_t index = 0; index < bytes.size(); ++index) write_byte(addr + index, bytes[index]);
}

std::vector<uint8_t> MemSlave::read(uint64_t addr, size_t len) const {
  std::vector<uint8_t> bytes(len);
  for (size_t index = 0; index < len; ++index) bytes[index] = read_byte(addr + index);
  return bytes;
}

std::vector<uint64_t> MemSlave::pages() const {
  std::vector<uint64_t> bases;
  for (const auto& page : store_) bases.push_back(page.first);
  return bases;
}

// Injected responses: the worst range that overlaps the unit, or the rate
uint8_t MemSlave::response(uint64_t unit, uint64_t bytes, bool write) const {
  uint8_t resp = kMemOkay;
  uint64_t last = unit + bytes - 1;
  for (const auto& range : error_ranges) {
    bool applies = write ? range.writes : range.reads;
    if (applies && unit <= range.last && last >= range.first) resp = std::max(resp, range.resp);
  }
  if (error_rate_ppm) {
    uint64_t hash = mix(error_seed * 0x9E3779B97F4A7C15ull ^ (unit / bytes) ^ uint64_t{write} << 63);
    if (hash % 1000000 < error_rate_ppm) resp = std::max(resp, (hash >> 40 & 1) ? kMemDecerr : kMemSlverr);
  }
  return resp;
}

uint8_t MemSlave::read_response(uint64_t beat_addr) const {
  return response(beat_addr & ~uint64_t{kBeatBytes - 1}, kBeatBytes, false);
}

uint8_t MemSlave::write_response(uint64_t addr) const {
  return response(addr & ~(kBlockBytes - 1), kBlockBytes, true);
}

// Request order
void MemSlave::expect_transfer(bool write, uint64_t host, uint64_t len) {
  if (!check_order || len == 0) return;
  uint64_t first = host & ~uint64_t{kBeatBytes - 1};
  uint64_t last = (host + len - 1) & ~uint64_t{kBeatBytes - 1};
  plan_[write].push_back(Span{first, last});
  if (write) write_ranges_.push_back({Span{host, host + len - 1}, cycle_});
  match_order(write);
}

std::string MemSlave::who_wrote(uint64_t addr) const {
  std::string text;
  for (const auto& range : write_ranges_) {
    if (addr >= range.first.next && addr <= range.first.last) {
      text += " model range " + hex(range.first.next) + " to " + hex(range.first.last) + " at cycle " +
              std::to_string(range.second) + ";";
    }
  }
  for (const auto& request : write_requests_) {
    uint64_t last = request.addr + uint64_t{kBeatBytes} * request.beats - 1;
    if (addr >= request.addr && addr <= last) {
      text += " write burst at " + hex(request.addr) + " with " + std::to_string(request.beats) + " beats at cycle " +
              std::to_string(request.cycle) + ";";
    }
  }
  return text.empty() ? " no range or burst covers it" : text;
}

void MemSlave::match_order(bool write) {
  auto& plan = plan_[write];
  auto& seen = seen_[write];
  while (!plan.empty() && !seen.empty()) {
    Span& span = plan.front();
    const Seen& request = seen.front();
    uint64_t request_last = request.addr + uint64_t{kBeatBytes} * (request.beats - 1);
    std::string what = std::string("memory master: ") + (write ? "write" : "read") + " request at " +
                       hex(request.addr) + " with " + std::to_string(request.beats) + " beats" + at(request.cycle);
    check(request.addr == span.next, what + ", the next beat of the commands in order is " + hex(span.next));
    check(request_last <= span.last, what + " runs past the range it belongs to, which ends with the beat at " +
                                         hex(span.last));
    if (request_last == span.last) {
      plan.pop_front();
    } else {
      span.next = request_last + kBeatBytes;
    }
    seen.pop_front();
  }
}

std::string MemSlave::order_pending() const {
  std::string text;
  for (bool write : {false, true}) {
    const char* kind = write ? "write" : "read";
    if (!plan_[write].empty()) {
      text += " " + std::to_string(plan_[write].size()) + " " + kind + " ranges never requested, the first from " +
              hex(plan_[write].front().next);
    }
    if (!seen_[write].empty()) {
      text += " " + std::to_string(seen_[write].size()) + " " + kind + " requests of no command, the first at " +
              hex(seen_[write].front().addr);
    }
  }
  return text;
}

unsigned MemSlave::latency() {
  return profile.latency_min + rng_.below(profile.latency_max - profile.latency_min + 1);
}

bool MemSlave::quiet() const {
  return reads_.empty() && aw_.empty() && early_w_.empty() && responses_.empty() && !rvalid_ && !bvalid_;
}

unsigned MemSlave::bursts_open(uint8_t id, bool write) const {
  unsigned open = 0;
  if (write) {
    for (const auto& burst : aw_) open += burst.id == id;
  } else {
    for (const auto& burst : reads_) open += burst.id == id;
  }
  return open;
}

unsigned MemSlave::pre_reset_left() const {
  unsigned left = 0;
  for (const auto& burst : reads_) left += burst.before_reset;
  for (const auto& burst : aw_) left += burst.before_reset;
  for (const auto& burst : responses_) left += burst.before_reset;
  return left;
}

std::string MemSlave::stats() const {
  auto rate = [](uint64_t beats, uint64_t first, uint64_t last) {
    char text[32];
    std::snprintf(text, sizeof text, "%.3f", beats ? double(beats) / double(last - first + 1) : 0.0);
    return std::string(text);
  };
  return std::to_string(read_bursts) + " read bursts, " + std::to_string(write_bursts) + " write bursts, " +
         std::to_string(read_beats) + " read beats at " + rate(read_beats, first_read_beat, last_read_beat) +
         " per cycle, " + std::to_string(write_beats) + " write beats at " +
         rate(write_beats, first_write_beat, last_write_beat) + " per cycle, " + std::to_string(error_responses) +
         " error responses, largest number of reads outstanding " + std::to_string(max_reads_outstanding) +
         ", of writes " + std::to_string(max_writes_outstanding);
}

void MemSlave::drive(DutInputs& in) {
  awready_ = !stall && rng_.percent(profile.awready_pct);
  wready_ = !stall && rng_.percent(profile.wready_pct);
  arready_ = !stall && rng_.percent(profile.arready_pct);
  in.mem_awready = awready_;
  in.mem_wready = wready_;
  in.mem_arready = arready_;

  // Pick a due write response, in any order across IDs and in order within one
  if (!bvalid_ && rng_.percent(profile.bvalid_pct)) {
    std::vector<size_t> due;
    uint64_t older = 0;
    for (size_t index = 0; index < responses_.size(); ++index) {
      uint64_t id_bit = 1ull << responses_[index].id;
      if (responses_[index].due <= cycle_ && !(older & id_bit)) due.push_back(index);
      older |= id_bit;
    }
    if (!due.empty()) {
      b_index_ = due[rng_.below(static_cast<uint32_t>(due.size()))];
      bvalid_ = true;
    }
  }
  in.mem_bvalid = bvalid_;
  in.mem_bid = bvalid_ ? responses_[b_index_].id : 0;
  in.mem_bresp = bvalid_ ? responses_[b_index_].resp : 0;

  // Pick the next read beat: any due burst when interleaving, else the open one first
  if (!rvalid_ && rng_.percent(profile.rvalid_pct)) {
    std::vector<size_t> due;
    uint64_t older = 0;
    for (size_t index = 0; index < reads_.size(); ++index) {
      uint64_t id_bit = 1ull << reads_[index].id;
      bool behind = older & id_bit;
      older |= id_bit;
      if (reads_[index].due > cycle_ || behind) continue;
      if (!profile.interleave && reads_[index].id == r_burst_id_) {
        due.assign(1, index);
        break;
      }
      due.push_back(index);
    }
    if (!due.empty()) {
      size_t index = due[rng_.below(static_cast<uint32_t>(due.size()))];
      const ReadBurst& burst = reads_[index];
      uint64_t base = burst.addr + uint64_t{kBeatBytes} * burst.done;
      r_beat_.index = index;
      r_beat_.resp = read_response(base);
      r_beat_.last = burst.done + 1 == burst.beats;
      for (unsigned word = 0; word < 16; ++word) {
        uint32_t value = 0;
        for (unsigned byte = 0; byte < 4; ++byte) value |= uint32_t{read_byte(base + 4 * word + byte)} << (8 * byte);
        r_beat_.data[word] = value;
      }
      r_burst_id_ = burst.id;
      rvalid_ = true;
    }
  }
  in.mem_rvalid = rvalid_;
  in.mem_rid = rvalid_ ? reads_[r_beat_.index].id : 0;
  in.mem_rdata = rvalid_ ? r_beat_.data : Wide512{};
  in.mem_rresp = rvalid_ ? r_beat_.resp : 0;
  in.mem_rlast = rvalid_ && r_beat_.last;
}

// Valid held and payload stable until the handshake
void MemSlave::check_stable(const DutOutputs& out, uint64_t cycle) {
  if (!have_last_) return;
  if (last_.mem_awvalid && !last_awready_) {
    check(out.mem_awvalid && out.mem_awid == last_.mem_awid && out.mem_awaddr == last_.mem_awaddr &&
              out.mem_awlen == last_.mem_awlen && out.mem_awsize == last_.mem_awsize &&
              out.mem_awburst == last_.mem_awburst,
          "memory master: write address dropped or changed before mem_awready" + at(cycle));
  }
  if (last_.mem_arvalid && !last_arready_) {
    check(out.mem_arvalid && out.mem_arid == last_.mem_arid && out.mem_araddr == last_.mem_araddr &&
              out.mem_arlen == last_.mem_arlen && out.mem_arsize == last_.mem_arsize &&
              out.mem_arburst == last_.mem_arburst,
          "memory master: read address dropped or changed before mem_arready" + at(cycle));
  }
  if (last_.mem_wvalid && !last_wready_) {
    check(out.mem_wvalid && out.mem_wdata == last_.mem_wdata && out.mem_wstrb == last_.mem_wstrb &&
              out.mem_wlast == last_.mem_wlast,
          "memory master: write beat dropped or changed before mem_wready (wvalid " + std::to_string(out.mem_wvalid) +
              ", wstrb " + hex(last_.mem_wstrb, 16) + " then " + hex(out.mem_wstrb, 16) + ", wlast " +
              std::to_string(last_.mem_wlast) + " then " + std::to_string(out.mem_wlast) + ", data " +
              (out.mem_wdata == last_.mem_wdata ? "same" : "changed") +
              (aw_.empty() ? std::string(", no write address taken for it")
                           : ", burst ID " + std::to_string(aw_.front().id) + " at " + hex(aw_.front().addr) + " beat " +
                                 std::to_string(aw_.front().done) + " of " + std::to_string(aw_.front().beats)) +
              ")" + at(cycle));
  }
}

void MemSlave::check_request(uint8_t id, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst, bool write,
                             uint64_t cycle) {
  std::string what = std::string("memory master: ") + (write ? "write" : "read") + " request ID " +
                     std::to_string(id) + " at " + hex(addr) + " with " + std::to_string(len + 1u) + " beats";
  check(size == kSizeBeat, what + " has size " + std::to_string(size) + ", 64-byte beats expected" + at(cycle));
  check(burst == kBurstIncr, what + " has burst type " + std::to_string(burst) + ", INCR expected" + at(cycle));
  check(addr % kBeatBytes == 0, what + " is not 64-byte aligned" + at(cycle));
  check(len < kMaxBeats, what + " is longer than 16 beats" + at(cycle));
  check(addr % kBlockBytes + (len + 1u) * uint64_t{kBeatBytes} <= kBlockBytes,
        what + " crosses a 1 KB boundary" + at(cycle));
  if (shared_ids >> id & 1) return;
  if (write) {
    check(id >= kWriteIdFirst && id < kWriteIdFirst + kWriteIds, what + ": write IDs are 32 to 39" + at(cycle));
    check(!(write_ids_ >> id & 1), what + " reuses an ID still outstanding" + at(cycle));
  } else {
    check(id < kReadIds, what + ": read IDs are 0 to 31" + at(cycle));
    check(!(read_ids_ >> id & 1), what + " reuses an ID still outstanding" + at(cycle));
  }
}

void MemSlave::write_burst_beat(WriteBurst& burst, const WriteBeat& beat, uint64_t cycle) {
  std::string what = "memory master: write ID " + std::to_string(burst.id) + " beat " + std::to_string(burst.done) +
                     " of " + std::to_string(burst.beats);
  check(beat.last == (burst.done + 1 == burst.beats), what + " has mem_wlast " + std::to_string(beat.last) + at(cycle));
  if (burst.before_reset && beat.drain) {
    check(beat.strb == 0, what + " first presented " + std::to_string(beat.first - core_reset_cycle_) +
                              " cycles into the core reset, which started at cycle " +
                              std::to_string(core_reset_cycle_) + ", has wstrb " + hex(beat.strb, 16) +
                              ", zero expected" + at(cycle));
  } else if (beat.strb != 0) {
    check(contiguous(beat.strb), what + " has wstrb " + hex(beat.strb, 16) + ", not one run of bytes" + at(cycle));
  } else {
    check(in_core_reset_ || draining_, what + " has wstrb zero outside a core reset" + at(cycle));
  }
  if (beat.strb == 0) ++zero_strobe_beats;
  uint64_t base = burst.addr + uint64_t{kBeatBytes} * burst.done;
  if (burst.resp == kMemOkay) {
    for (unsigned byte = 0; byte < kBeatBytes; ++byte) {
      if (beat.strb >> byte & 1) write_byte(base + byte, static_cast<uint8_t>(beat.data[byte / 4] >> (8 * (byte % 4))));
    }
  }
  if (++burst.done == burst.beats) {
    burst.due = cycle + latency();
    responses_.push_back(burst);
  }
}

void MemSlave::accept_write_beat(const WriteBeat& beat, uint64_t cycle) {
  ++write_beats;
  if (first_write_beat == 0) first_write_beat = cycle;
  last_write_beat = cycle;
  if (aw_.empty()) {
    early_w_.push_back(beat);
    return;
  }
  write_burst_beat(aw_.front(), beat, cycle);
  if (aw_.front().done == aw_.front().beats) aw_.pop_front();
}

void MemSlave::update(const DutOutputs& out, uint64_t cycle) {
  if (expect_idle) {
    check(!out.mem_awvalid, "memory master: mem_awvalid" + at(cycle) + " (address " + hex(out.mem_awaddr) +
                                "), no request is expected");
    check(!out.mem_arvalid, "memory master: mem_arvalid" + at(cycle) + " (address " + hex(out.mem_araddr) +
                                "), no request is expected");
    check(!out.mem_wvalid, "memory master: mem_wvalid" + at(cycle) + ", no request is expected");
  }
  check_stable(out, cycle);
  bool after_reset = in_core_reset_ || draining_;

  // A request raised after the first cycle of the core reset, until the
  // requests from before it are answered, breaks the drain rule. The register
  // that drives the port may take one in the cycle before the reset, so it can
  // rise in the first cycle and counts as a request from before the reset.
  bool first_reset_cycle = in_core_reset_ && cycle == core_reset_cycle_;
  if (after_reset && !first_reset_cycle) {
    bool new_aw = out.mem_awvalid && !(last_.mem_awvalid && !last_awready_);
    bool new_ar = out.mem_arvalid && !(last_.mem_arvalid && !last_arready_);
    if (new_aw || new_ar) {
      fail(std::string("memory master: new ") + (new_aw ? "write" : "read") + " request ID " +
           std::to_string(new_aw ? out.mem_awid : out.mem_arid) + " at " + hex(new_aw ? out.mem_awaddr : out.mem_araddr) +
           " raised " +
           (in_core_reset_ ? "during the core reset" : "before every request from before the core reset was answered") +
           " (" + std::to_string(pre_reset_left()) + " left, the core reset started at cycle " +
           std::to_string(core_reset_cycle_) + ")" + at(cycle));
    }
  }

  // Requests
  if (out.mem_awvalid && awready_) {
    check_request(out.mem_awid, out.mem_awaddr, out.mem_awlen, out.mem_awsize, out.mem_awburst, true, cycle);
    WriteBurst burst{out.mem_awid, out.mem_awaddr, out.mem_awlen + 1u};
    burst.resp = write_response(out.mem_awaddr);
    burst.before_reset = after_reset;
    draining_ = draining_ || after_reset;
    bool shared = shared_ids >> out.mem_awid & 1;
    write_requests_.push_back(Seen{out.mem_awaddr, out.mem_awlen + 1u, cycle});
    if (check_order && !after_reset && !shared) {
      seen_[1].push_back(Seen{out.mem_awaddr, out.mem_awlen + 1u, cycle});
      match_order(true);
    }
    if (!shared) write_ids_ |= 1ull << out.mem_awid;
    ++writes_outstanding_;
    max_writes_outstanding = std::max(max_writes_outstanding, writes_outstanding_);
    ++requests;
    ++write_bursts;
    aw_.push_back(burst);
    while (!early_w_.empty() && !aw_.empty()) {
      WriteBeat beat = early_w_.front();
      early_w_.pop_front();
      write_burst_beat(aw_.front(), beat, cycle);
      if (aw_.front().done == aw_.front().beats) aw_.pop_front();
    }
  }
  if (out.mem_arvalid && arready_) {
    check_request(out.mem_arid, out.mem_araddr, out.mem_arlen, out.mem_arsize, out.mem_arburst, false, cycle);
    ReadBurst burst{out.mem_arid, out.mem_araddr, out.mem_arlen + 1u};
    burst.due = cycle + latency();
    burst.before_reset = after_reset;
    draining_ = draining_ || after_reset;
    bool shared = shared_ids >> out.mem_arid & 1;
    if (check_order && !after_reset && !shared) {
      seen_[0].push_back(Seen{out.mem_araddr, out.mem_arlen + 1u, cycle});
      match_order(false);
    }
    if (!shared) read_ids_ |= 1ull << out.mem_arid;
    ++requests;
    ++read_bursts;
    ++reads_outstanding;
    if (shared) ++shared_reads_outstanding;
    max_reads_outstanding = std::max(max_reads_outstanding, reads_outstanding);
    if (shared_reads_outstanding != 0 && shared_reads_outstanding != reads_outstanding) {
      max_reads_outstanding_mixed = std::max(max_reads_outstanding_mixed, reads_outstanding);
    }
    read_request_cycles.push_back(cycle);
    reads_.push_back(burst);
  }
  if (out.mem_wvalid && !(last_.mem_wvalid && !last_wready_)) w_first_ = cycle;
  if (out.mem_wvalid && wready_) {
    bool drain = after_reset && w_first_ > core_reset_cycle_;
    accept_write_beat(WriteBeat{out.mem_wdata, out.mem_wstrb, out.mem_wlast, drain, w_first_}, cycle);
    check(early_w_.size() <= 64, "memory master: more than 64 write beats ahead of their address (mem_awvalid " +
                                     std::to_string(out.mem_awvalid) + ", " + std::to_string(pre_reset_left()) +
                                     " requests from before the last core reset open)" + at(cycle));
  }

  // Responses
  if (bvalid_ && out.mem_bready) {
    const WriteBurst& burst = responses_[b_index_];
    write_ids_ &= ~(1ull << burst.id);
    --writes_outstanding_;
    if (burst.resp != kMemOkay) ++error_responses;
    responses_.erase(responses_.begin() + static_cast<long>(b_index_));
    bvalid_ = false;
  }
  if (rvalid_ && out.mem_rready) {
    ReadBurst& burst = reads_[r_beat_.index];
    ++read_beats;
    if (first_read_beat == 0) first_read_beat = cycle;
    last_read_beat = cycle;
    if (r_beat_.resp != kMemOkay) ++error_responses;
    if (++burst.done == burst.beats) {
      read_ids_ &= ~(1ull << burst.id);
      --reads_outstanding;
      if (shared_ids >> burst.id & 1) --shared_reads_outstanding;
      r_burst_id_ = -1;
      reads_.erase(reads_.begin() + static_cast<long>(r_beat_.index));
    }
    rvalid_ = false;
  }
  if (draining_ && pre_reset_left() == 0) draining_ = false;

  last_ = out;
  last_awready_ = awready_;
  last_wready_ = wready_;
  last_arready_ = arready_;
  have_last_ = true;
  cycle_ = cycle + 1;
}

void MemSlave::core_reset(bool active, uint64_t cycle) {
  if (active && !in_core_reset_) {
    core_reset_cycle_ = cycle;
    bool held = have_last_ && ((last_.mem_arvalid && !last_arready_) || (last_.mem_awvalid && !last_awready_));
    if (held) ++core_reset_holds;
    for (auto& burst : reads_) burst.before_reset = true;
    for (auto& burst : aw_) burst.before_reset = true;
    for (auto& burst : responses_) burst.before_reset = true;
    draining_ = pre_reset_left() > 0;
    if (draining_) ++core_reset_drains;
    for (auto& plan : plan_) plan.clear();
    for (auto& seen : seen_) seen.clear();
  }
  in_core_reset_ = active;
}

void MemSlave::reset() {
  reads_.clear();
  aw_.clear();
  early_w_.clear();
  responses_.clear();
  writes_outstanding_ = 0;
  reads_outstanding = 0;
  shared_reads_outstanding = 0;
  read_ids_ = write_ids_ = 0;
  bvalid_ = rvalid_ = false;
  r_burst_id_ = -1;
  have_last_ = false;
  last_ = DutOutputs{};
  draining_ = false;
  in_core_reset_ = false;
  for (auto& plan : plan_) plan.clear();
  for (auto& seen : seen_) seen.clear();
}

}  // namespace bmt_tb
