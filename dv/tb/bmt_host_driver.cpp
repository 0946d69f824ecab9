// Host AXI4 master driver

#include "bmt_host_driver.h"

#include <algorithm>

namespace bmt_tb {

bool HostTxn::all_okay() const {
  return std::all_of(resp.begin(), resp.end(), [](uint8_t r) { return r == kRespOkay; });
}

uint8_t HostDriver::pick_id(int id) { return id >= 0 ? static_cast<uint8_t>(id & 15) : rng_.below(16); }

TxnPtr HostDriver::write(uint16_t addr, const std::vector<uint64_t>& data,
                         const std::vector<uint8_t>& strb, uint8_t burst, int id) {
  check(!data.empty() && data.size() <= 256 && strb.size() == data.size(),
        "testbench: bad host write request");
  auto txn = std::make_shared<HostTxn>();
  txn->write = true;
  txn->id = pick_id(id);
  txn->addr = addr;
  txn->len = static_cast<uint8_t>(data.size() - 1);
  txn->burst = burst;
  txn->wdata = data;
  txn->wstrb = strb;
  txn->start_cycle = cycle_;
  aw_queue_.push_back(txn);
  w_queue_.push_back(txn);
  return txn;
}

TxnPtr HostDriver::read(uint16_t addr, unsigned beats, uint8_t burst, int id) {
  check(beats >= 1 && beats <= 256, "testbench: bad host read request");
  auto txn = std::make_shared<HostTxn>();
  txn->id = pick_id(id);
  txn->addr = addr;
  txn->len = static_cast<uint8_t>(beats - 1);
  txn->burst = burst;
  txn->start_cycle = cycle_;
  ar_queue_.push_back(txn);
  return txn;
}

// Hold a valid once raised, otherwise wait out a random gap first
void HostDriver::advance(Channel& channel, bool has_item) {
  if (channel.valid || !has_item) return;
  if (channel.fresh) {
    channel.fresh = false;
    channel.gap = rng_.percent(backpressure.valid_gap_pct) ? 1 + rng_.below(backpressure.max_gap) : 0;
  }
  if (channel.gap > 0) {
    --channel.gap;
    return;
  }
  channel.valid = true;
}

void HostDriver::drive(DutInputs& in) {
  advance(aw_, !aw_queue_.empty());
  advance(w_, !w_queue_.empty() && !hold_w);
  advance(ar_, !ar_queue_.empty());

  in.host_awvalid = aw_.valid;
  if (aw_.valid) {
    const auto& txn = *aw_queue_.front();
    in.host_awid = txn.id;
    in.host_awaddr = txn.addr;
    in.host_awlen = txn.len;
    in.host_awsize = txn.size;
    in.host_awburst = txn.burst;
  }
  in.host_wvalid = w_.valid;
  if (w_.valid) {
    const auto& txn = *w_queue_.front();
    in.host_wdata = txn.wdata[txn.beats_sent];
    in.host_wstrb = txn.wstrb[txn.beats_sent];
    in.host_wlast = txn.beats_sent == txn.len;
  }
  in.host_arvalid = ar_.valid;
  if (ar_.valid) {
    const auto& txn = *ar_queue_.front();
    in.host_arid = txn.id;
    in.host_araddr = txn.addr;
    in.host_arlen = txn.len;
    in.host_arsize = txn.size;
    in.host_arburst = txn.burst;
  }

  // Keep ready up while a response is stalled only by chance
  bready_ = rng_.percent(backpressure.ready_pct);
  rready_ = rng_.percent(backpressure.ready_pct);
  in.host_bready = bready_;
  in.host_rready = rready_;
}

void HostDriver::update(const DutOutputs& out, uint64_t cycle) {
  cycle_ = cycle;

  // Check that responses hold while stalled
  if (b_stalled_) {
    check(out.host_bvalid, "host B: bvalid dropped before bready");
    check(out.host_bid == last_.host_bid && out.host_bresp == last_.host_bresp,
          "host B: bid or bresp changed while stalled");
  }
  if (r_stalled_) {
    check(out.host_rvalid, "host R: rvalid dropped before rready");
    check(out.host_rid == last_.host_rid && out.host_rdata == last_.host_rdata &&
              out.host_rresp == last_.host_rresp && out.host_rlast == last_.host_rlast,
          "host R: payload changed while stalled");
  }
  b_stalled_ = out.host_bvalid && !bready_;
  r_stalled_ = out.host_rvalid && !rready_;
  last_ = out;

  // Take address and data handshakes
  if (aw_.valid && out.host_awready) {
    auto txn = aw_queue_.front();
    aw_queue_.pop_front();
    txn->addr_done = true;
    txn->addr_cycle = cycle;
    writes_open_.push_back(txn);
    aw_ = Channel{};
  }
  if (w_.valid && !out.host_wready) ++wready_low_cycles;
  if (w_.valid && out.host_wready) {
    auto txn = w_queue_.front();
    if (++txn->beats_sent == txn->beats()) w_queue_.pop_front();
    w_ = Channel{};
  }
  if (ar_.valid && out.host_arready) {
    auto txn = ar_queue_.front();
    ar_queue_.pop_front();
    txn->addr_done = true;
    txn->addr_cycle = cycle;
    reads_open_.push_back(txn);
    ar_ = Channel{};
  }

  // Match write responses, in order per ID
  if (out.host_bvalid && bready_) {
    auto it = std::find_if(writes_open_.begin(), writes_open_.end(),
                           [&](const TxnPtr& t) { return t->id == out.host_bid; });
    check(it != writes_open_.end(), "host B: response with id " + std::to_string(out.host_bid) +
                                        " and no open write");
    auto txn = *it;
    check(txn->beats_sent == txn->beats(),
          "host B: response before the last write beat (id " + std::to_string(txn->id) + ")");
    txn->resp.push_back(out.host_bresp);
    txn->done = true;
    txn->end_cycle = cycle;
    writes_open_.erase(it);
  }

  // Match read beats, in order per ID
  for (auto& txn : reads_open_) {
    if (txn->addr_done && !txn->done && cycle > txn->addr_cycle && !out.host_rvalid) {
      ++rvalid_wait_cycles;
      break;
    }
  }
  if (out.host_rvalid && rready_) {
    auto it = std::find_if(reads_open_.begin(), reads_open_.end(),
                           [&](const TxnPtr& t) { return t->id == out.host_rid; });
    check(it != reads_open_.end(), "host R: beat with id " + std::to_string(out.host_rid) +
                                       " and no open read");
    auto txn = *it;
    txn->rdata.push_back(out.host_rdata);
    txn->resp.push_back(out.host_rresp);
    bool last = txn->rdata.size() == txn->beats();
    check(out.host_rlast == last, "host R: rlast " + std::to_string(out.host_rlast) + " on beat " +
                                      std::to_string(txn->rdata.size()) + " of " +
                                      std::to_string(txn->beats()));
    if (last) {
      txn->done = true;
      txn->end_cycle = cycle;
      reads_open_.erase(it);
    }
  }
}

void HostDriver::reset() {
  for (auto* queue : {&aw_queue_, &w_queue_, &ar_queue_, &writes_open_, &reads_open_}) {
    for (auto& txn : *queue) txn->end_cycle = cycle_;
    queue->clear();
  }
  aw_ = w_ = ar_ = Channel{};
  b_stalled_ = r_stalled_ = false;
}

bool HostDriver::idle() const {
  return aw_queue_.empty() && w_queue_.empty() && ar_queue_.empty() && writes_open_.empty() &&
         reads_open_.empty();
}

}  // namespace bmt_tb
