// Memory master peer

#include "bmt_mem_slave.h"

namespace bmt_tb {

void MemSlave::drive(DutInputs& in) {
  awready_ = rng_.percent(ready_pct);
  wready_ = rng_.percent(ready_pct);
  arready_ = rng_.percent(ready_pct);
  in.mem_awready = awready_;
  in.mem_wready = wready_;
  in.mem_arready = arready_;

  // Present the oldest write response
  if (!bvalid_ && !b_.empty() && rng_.percent(ready_pct)) bvalid_ = true;
  in.mem_bvalid = bvalid_;
  in.mem_bid = bvalid_ ? b_.front().id : 0;
  in.mem_bresp = 0;

  // Present the next read beat
  if (!rvalid_ && !ar_.empty() && rng_.percent(ready_pct)) rvalid_ = true;
  in.mem_rvalid = rvalid_;
  if (rvalid_) {
    const Burst& burst = ar_.front();
    uint64_t base = burst.addr + 64ull * burst.done;
    for (unsigned word = 0; word < 16; ++word) {
      uint32_t value = 0;
      for (unsigned byte = 0; byte < 4; ++byte) {
        auto it = bytes_.find(base + 4 * word + byte);
        value |= uint32_t(it == bytes_.end() ? 0 : it->second) << (8 * byte);
      }
      in.mem_rdata[word] = value;
    }
    in.mem_rid = burst.id;
    in.mem_rlast = burst.done + 1 == burst.beats;
    in.mem_rresp = 0;
  }
  driven_ = in;
}

void MemSlave::update(const DutOutputs& out, uint64_t cycle) {
  if (expect_idle) {
    check(!out.mem_awvalid, "memory master: mem_awvalid at cycle " + std::to_string(cycle) +
                                " (address " + hex(out.mem_awaddr) + "), no request is expected");
    check(!out.mem_arvalid, "memory master: mem_arvalid at cycle " + std::to_string(cycle) +
                                " (address " + hex(out.mem_araddr) + "), no request is expected");
    check(!out.mem_wvalid,
          "memory master: mem_wvalid at cycle " + std::to_string(cycle) + ", no request is expected");
  }

  // Accept requests
  if (out.mem_awvalid && awready_) {
    aw_.push_back(Burst{out.mem_awid, out.mem_awaddr, out.mem_awlen + 1u});
    ++requests;
  }
  if (out.mem_wvalid && wready_) {
    check(!aw_.empty(), "memory master: write data ahead of its address is not modelled");
    Burst& burst = aw_.front();
    uint64_t base = burst.addr + 64ull * burst.done;
    for (unsigned byte = 0; byte < 64; ++byte) {
      if (out.mem_wstrb >> byte & 1) {
        bytes_[base + byte] = static_cast<uint8_t>(out.mem_wdata[byte / 4] >> (8 * (byte % 4)));
      }
    }
    burst.done++;
    if (burst.done == burst.beats) {
      b_.push_back(burst);
      aw_.pop_front();
    }
  }
  if (out.mem_arvalid && arready_) {
    ar_.push_back(Burst{out.mem_arid, out.mem_araddr, out.mem_arlen + 1u});
    ++requests;
  }

  // Retire responses
  if (bvalid_ && out.mem_bready) {
    b_.pop_front();
    bvalid_ = false;
  }
  if (rvalid_ && out.mem_rready) {
    if (++ar_.front().done == ar_.front().beats) ar_.pop_front();
    rvalid_ = false;
  }
}

void MemSlave::reset() {
  aw_.clear();
  ar_.clear();
  b_.clear();
  bvalid_ = rvalid_ = false;
}

}  // namespace bmt_tb
