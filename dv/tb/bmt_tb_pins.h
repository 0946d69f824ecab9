// Top-level pin values

#pragma once

#include <array>
#include <cstdint>

namespace bmt_tb {

using Wide512 = std::array<uint32_t, 16>;

// Values the testbench drives
struct DutInputs {
  bool rst_n = false;

  uint8_t host_awid = 0;
  uint16_t host_awaddr = 0;
  uint8_t host_awlen = 0;
  uint8_t host_awsize = 3;
  uint8_t host_awburst = 1;
  bool host_awvalid = false;
  uint64_t host_wdata = 0;
  uint8_t host_wstrb = 0;
  bool host_wlast = false;
  bool host_wvalid = false;
  bool host_bready = false;
  uint8_t host_arid = 0;
  uint16_t host_araddr = 0;
  uint8_t host_arlen = 0;
  uint8_t host_arsize = 3;
  uint8_t host_arburst = 1;
  bool host_arvalid = false;
  bool host_rready = false;

  bool mem_awready = false;
  bool mem_wready = false;
  uint8_t mem_bid = 0;
  uint8_t mem_bresp = 0;
  bool mem_bvalid = false;
  bool mem_arready = false;
  uint8_t mem_rid = 0;
  Wide512 mem_rdata{};
  uint8_t mem_rresp = 0;
  bool mem_rlast = false;
  bool mem_rvalid = false;

  Wide512 rx_tdata{};
  uint64_t rx_tkeep = 0;
  bool rx_tlast = false;
  uint64_t rx_tuser = 0;
  bool rx_tvalid = false;

  bool tx_tready = false;
};

// Values the design drives
struct DutOutputs {
  bool host_awready = false;
  bool host_wready = false;
  uint8_t host_bid = 0;
  uint8_t host_bresp = 0;
  bool host_bvalid = false;
  bool host_arready = false;
  uint8_t host_rid = 0;
  uint64_t host_rdata = 0;
  uint8_t host_rresp = 0;
  bool host_rlast = false;
  bool host_rvalid = false;

  uint8_t mem_awid = 0;
  uint64_t mem_awaddr = 0;
  uint8_t mem_awlen = 0;
  uint8_t mem_awsize = 0;
  uint8_t mem_awburst = 0;
  bool mem_awvalid = false;
  Wide512 mem_wdata{};
  uint64_t mem_wstrb = 0;
  bool mem_wlast = false;
  bool mem_wvalid = false;
  bool mem_bready = false;
  uint8_t mem_arid = 0;
  uint64_t mem_araddr = 0;
  uint8_t mem_arlen = 0;
  uint8_t mem_arsize = 0;
  uint8_t mem_arburst = 0;
  bool mem_arvalid = false;
  bool mem_rready = false;

  bool rx_tready = false;
  Wide512 tx_tdata{};
  uint64_t tx_tkeep = 0;
  uint64_t tx_tuser = 0;
  bool tx_tvalid = false;
  bool tx_tlast = false;

  bool irq = false;
};

}  // namespace bmt_tb
