// DMA commands of the reference model

#include <map>
#include <unordered_set>

#include "bmt_model.h"
#include "bmt_model_internal.h"

namespace bmt {

namespace {

enum DmaOp : unsigned {
  kDmrd = 0x18,
  kDmwr = 0x19,
  kDmtrd = 0x1A,
  kDmtwr = 0x1B,
  kDmwait = 0x1C,
};

constexpr uint32_t kMaxBlockLength = 65535;
constexpr unsigned kEntryBytes = 64;
constexpr uint64_t kBeatBytes = 64;
constexpr uint64_t kBlockBytes = 1024;
constexpr uint64_t kPageBytes = 4096;
constexpr uint8_t kRespSlverr = 2;
constexpr uint8_t kRespDecerr = 3;
constexpr unsigned kNumTags = 8;

bool lane_active(const DmaOperands& in, unsigned lane) {
  return mask_bit(in.mk, 4 * lane) && exec_bit(in.exec, lane);
}

uint8_t status_bits(uint8_t resp) {
  if (resp == kRespSlverr) return 1;
  if (resp == kRespDecerr) return 2;
  return 0;
}

}  // namespace

// Host memory, tag status and the responses the memory gives
struct DmaState {
  std::map<uint64_t, std::array<uint8_t, kPageBytes>> pages;
  std::unordered_set<uint64_t> undefined;
  std::array<uint8_t, kNumTags> status{};
  bool error_raised = false;
  Model::DmaResponse response;
  std::vector<Model::DmaTransfer> transfers;

  uint8_t read(uint64_t addr) const {
    auto it = pages.find(addr & ~(kPageBytes - 1));
    return it == pages.end() ? 0 : it->second[addr & (kPageBytes - 1)];
  }

  void write(uint64_t addr, uint8_t value) {
    auto it = pages.find(addr & ~(kPageBytes - 1));
    if (it == pages.end()) it = pages.emplace(addr & ~(kPageBytes - 1), std::array<uint8_t, kPageBytes>{}).first;
    it->second[addr & (kPageBytes - 1)] = value;
    undefined.erase(addr);
  }

  uint8_t read_resp(uint64_t addr) const { return response ? response(addr & ~(kBeatBytes - 1), false) : 0; }
  uint8_t write_resp(uint64_t addr) const { return response ? response(addr & ~(kBlockBytes - 1), true) : 0; }

  // Host to data memory; a byte whose beat gets an error keeps its old value
  uint8_t copy_in(uint64_t host, uint32_t local, uint32_t len, std::vector<uint8_t>* dmem) {
    if (len) transfers.push_back({false, host, len});
    uint8_t status = 0;
    for (uint32_t index = 0; index < len; ++index) {
      uint8_t resp = read_resp(host + index);
      status |= status_bits(resp);
      if (status_bits(resp) == 0) (*dmem)[local + index] = read(host + index);
    }
    return status;
  }

  // Data memory to host; the bytes of a burst that gets an error are undefined
  uint8_t copy_out(uint64_t host, uint32_t local, uint32_t len, const std::vector<uint8_t>& dmem) {
    if (len) transfers.push_back({true, host, len});
    uint8_t status = 0;
    for (uint32_t index = 0; index < len; ++index) {
      uint8_t resp = write_resp(host + index);
      status |= status_bits(resp);
      write(host + index, dmem[local + index]);
      if (status_bits(resp) != 0) undefined.insert(host + index);
    }
    return status;
  }
};

std::shared_ptr<DmaState> dma_create() { return std::make_shared<DmaState>(); }

// The core reset drops every command and clears the tags
void dma_reset(DmaState& dma) { dma.status.fill(0); }

bool dma_opcode(unsigned op) { return op >= kDmrd && op <= kDmwait; }
bool dma_writes_rd(unsigned op) { return op == kDmwait; }

// COMMAND before RANGE; inactive lanes are not checked
Fault dma_check(const DmaOperands& in, uint32_t dmem_bytes) {
  const unsigned op = field(in.syllable, 31, 26);
  if (op == kDmwait) return Fault::kNone;
  const unsigned __int128 top = static_cast<unsigned __int128>(1) << 64;
  if (field(in.syllable, 20, 16) == kNumSregs - 1) return Fault::kCommand;
  if (op == kDmrd || op == kDmwr) {
    if (in.rc > kMaxBlockLength) return Fault::kCommand;
    if (static_cast<unsigned __int128>(in.host) + in.rc > top) return Fault::kCommand;
    if (uint64_t{in.rb} + in.rc > dmem_bytes) return Fault::kRange;
    return Fault::kNone;
  }
  for (unsigned lane = 0; lane < kNumLanes; ++lane) {
    if (!lane_active(in, lane)) continue;
    if (static_cast<unsigned __int128>(in.host) + get_lane(in.va, lane) + kEntryBytes > top) return Fault::kCommand;
  }
  for (unsigned lane = 0; lane < kNumLanes; ++lane) {
    if (!lane_active(in, lane)) continue;
    if (uint64_t{get_lane(in.vb, lane)} + kEntryBytes > dmem_bytes) return Fault::kRange;
  }
  return Fault::kNone;
}

void dma_execute(DmaState& dma, const DmaOperands& in, std::vector<uint8_t>* dmem, std::vector<RegWrite>* writes) {
  const unsigned op = field(in.syllable, 31, 26);
  const unsigned tag = field(in.syllable, 2, 0);
  if (op == kDmwait) {
    const unsigned rd = field(in.syllable, 25, 21);
    if (rd != 0) writes->push_back(scalar_write(rd, dma.status[tag]));
    return;
  }

  // Lanes go in ascending order, so of two lanes that share a destination
  // byte the higher one is modelled; tests keep lane destinations apart
  uint8_t status = 0;
  if (op == kDmrd) {
    status = dma.copy_in(in.host, in.rb, in.rc, dmem);
  } else if (op == kDmwr) {
    status = dma.copy_out(in.host, in.rb, in.rc, *dmem);
  } else {
    for (unsigned lane = 0; lane < kNumLanes; ++lane) {
      if (!lane_active(in, lane)) continue;
      const uint64_t host = in.host + get_lane(in.va, lane);
      const uint32_t local = get_lane(in.vb, lane);
      status |= op == kDmtrd ? dma.copy_in(host, local, kEntryBytes, dmem)
                             : dma.copy_out(host, local, kEntryBytes, *dmem);
    }
  }
  dma.status[tag] = status;
  if (status != 0) dma.error_raised = true;
}

// Model access
void Model::set_dma_response(DmaResponse response) { dma_->response = std::move(response); }

void Model::write_host(uint64_t addr, const uint8_t* data, size_t len) {
  for (size_t index = 0; index < len; ++index) dma_->write(addr + index, data[index]);
}

uint8_t Model::read_host(uint64_t addr) const { return dma_->read(addr); }
bool Model::host_defined(uint64_t addr) const { return dma_->undefined.count(addr) == 0; }

std::vector<uint64_t> Model::host_pages() const {
  std::vector<uint64_t> bases;
  for (const auto& page : dma_->pages) bases.push_back(page.first);
  return bases;
}

uint8_t Model::dma_status(unsigned tag) const { return dma_->status.at(tag); }
bool Model::dma_error_raised() const { return dma_->error_raised; }
void Model::clear_dma_error() { dma_->error_raised = false; }

std::vector<Model::DmaTransfer> Model::take_dma_transfers() {
  std::vector<DmaTransfer> taken;
  taken.swap(dma_->transfers);
  return taken;
}

}  // namespace bmt
