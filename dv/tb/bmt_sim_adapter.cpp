// Simulator adapter for the verilated design

#include "bmt_sim_adapter.h"

#include <unistd.h>

#include <chrono>
#include <cstdlib>
#include <stdexcept>
#include <string>

#include "verilated.h"
// The second simulator has no scope table, and reaches the public variables through VPI
#ifdef BMT_TB_VPI
#include "verilated_vpi.h"
#else
#include "verilated_syms.h"
#endif
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifdef BMT_LOOKASIDE
#include "Vbmt_dsp_lookaside.h"
using DutTop = Vbmt_dsp_lookaside;
#else
#include "Vbmt_dsp_inline.h"
using DutTop = Vbmt_dsp_inline;
#endif

namespace bmt_tb {

struct SimAdapter::Impl {
  VerilatedContext context;
  std::unique_ptr<DutTop> top;
  bool error_seen = false;
};

SimAdapter::SimAdapter(const std::vector<std::string>& plusargs, uint32_t seed)
    : impl_(new Impl) {
  // Random initial state from a fixed seed
  std::vector<std::string> args = {"bmt_tb", "+verilator+rand+reset+2",
                                   "+verilator+seed+" + std::to_string(seed)};
  args.insert(args.end(), plusargs.begin(), plusargs.end());
  std::vector<const char*> argv;
  for (const auto& arg : args) argv.push_back(arg.c_str());
  impl_->context.commandArgs(static_cast<int>(argv.size()), argv.data());
  impl_->context.fatalOnError(false);
  impl_->top.reset(new DutTop(&impl_->context, "top"));
  release_reset_syncs();

  // Start with rst_n high so that the first drive gives a falling edge
  impl_->top->clk = 0;
  impl_->top->rst_n = 1;
  impl_->top->eval();
}

// Start every reset synchronizer released, so that its output falls with rst_n.
// The simulator acts on edges only, so a synchronizer that powers up asserted
// would leave the flops behind it at their random value until the first clock.
#ifdef BMT_TB_VPI
static void set_reset_sync(vpiHandle var, const std::string& path, unsigned& found) {
  const int bits = vpi_get(vpiSize, var);
  if (bits < 1 || bits > 8) throw std::runtime_error("testbench: unexpected sync_q in " + path);
  s_vpi_value value;
  value.format = vpiIntVal;
  value.value.integer = (1 << bits) - 1;
  vpi_put_value(var, &value, nullptr, vpiNoDelay);

  // Read back, so that a write the simulator ignores is seen
  s_vpi_value check;
  check.format = vpiIntVal;
  vpi_get_value(var, &check);
  if (check.value.integer != value.value.integer) {
    throw std::runtime_error("testbench: sync_q in " + path + " did not take its release value");
  }
  ++found;
}

static void find_reset_syncs(vpiHandle module, unsigned& found) {
  const char* type = vpi_get_str(vpiDefName, module);
  if (type && std::string(type) == "bmt_rst_sync") {
    const std::string path = vpi_get_str(vpiFullName, module);
    vpiHandle vars = vpi_iterate(vpiReg, module);
    while (vpiHandle var = vars ? vpi_scan(vars) : nullptr) {
      if (std::string(vpi_get_str(vpiName, var)) == "sync_q") set_reset_sync(var, path, found);
    }
  }
  vpiHandle children = vpi_iterate(vpiModule, module);
  while (vpiHandle child = children ? vpi_scan(children) : nullptr) find_reset_syncs(child, found);
}

void SimAdapter::release_reset_syncs() {
  unsigned found = 0;
  vpiHandle tops = vpi_iterate(vpiModule, nullptr);
  while (vpiHandle top = tops ? vpi_scan(tops) : nullptr) find_reset_syncs(top, found);
  if (found < 2) throw std::runtime_error("testbench: reset synchronizers not found, " + std::to_string(found) + " seen");
}
#else
void SimAdapter::release_reset_syncs() {
  unsigned found = 0;
  for (const auto& scope : *impl_->context.scopeNameMap()) {
    VerilatedVar* var = scope.second->varFind("sync_q");
    if (!var) continue;
    if (var->vltype() != VLVT_UINT8 || var->entBits() > 8) {
      throw std::runtime_error(std::string("testbench: unexpected sync_q in ") + scope.first);
    }
    *static_cast<CData*>(var->datap()) = static_cast<CData>((1u << var->entBits()) - 1);
    ++found;
  }
  if (found < 2) throw std::runtime_error("testbench: reset synchronizers not found, " + std::to_string(found) + " seen");
}
#endif

SimAdapter::~SimAdapter() = default;

template <typename Wide>
static void copy_wide(Wide& dst, const Wide512& src) {
  for (unsigned i = 0; i < src.size(); ++i) dst[i] = src[i];
}

void SimAdapter::drive(const DutInputs& in) {
  auto* top = impl_->top.get();
  top->rst_n = in.rst_n;
  top->host_awid = in.host_awid;
  top->host_awaddr = in.host_awaddr;
  top->host_awlen = in.host_awlen;
  top->host_awsize = in.host_awsize;
  top->host_awburst = in.host_awburst;
  top->host_awvalid = in.host_awvalid;
  top->host_wdata = in.host_wdata;
  top->host_wstrb = in.host_wstrb;
  top->host_wlast = in.host_wlast;
  top->host_wvalid = in.host_wvalid;
  top->host_bready = in.host_bready;
  top->host_arid = in.host_arid;
  top->host_araddr = in.host_araddr;
  top->host_arlen = in.host_arlen;
  top->host_arsize = in.host_arsize;
  top->host_arburst = in.host_arburst;
  top->host_arvalid = in.host_arvalid;
  top->host_rready = in.host_rready;

  top->mem_awready = in.mem_awready;
  top->mem_wready = in.mem_wready;
  top->mem_bid = in.mem_bid;
  top->mem_bresp = in.mem_bresp;
  top->mem_bvalid = in.mem_bvalid;
  top->mem_arready = in.mem_arready;
  top->mem_rid = in.mem_rid;
  copy_wide(top->mem_rdata, in.mem_rdata);
  top->mem_rresp = in.mem_rresp;
  top->mem_rlast = in.mem_rlast;
  top->mem_rvalid = in.mem_rvalid;

#ifndef BMT_LOOKASIDE
  copy_wide(top->rx_tdata, in.rx_tdata);
  top->rx_tkeep = in.rx_tkeep;
  top->rx_tlast = in.rx_tlast;
  top->rx_tuser = in.rx_tuser;
  top->rx_tvalid = in.rx_tvalid;
  top->tx_tready = in.tx_tready;
#endif
}

void SimAdapter::settle() {
  impl_->top->clk = 0;
  impl_->top->eval();
  impl_->context.timeInc(1);
}

void SimAdapter::sample(DutOutputs& out) {
  auto* top = impl_->top.get();
  out.host_awready = top->host_awready;
  out.host_wready = top->host_wready;
  out.host_bid = top->host_bid;
  out.host_bresp = top->host_bresp;
  out.host_bvalid = top->host_bvalid;
  out.host_arready = top->host_arready;
  out.host_rid = top->host_rid;
  out.host_rdata = top->host_rdata;
  out.host_rresp = top->host_rresp;
  out.host_rlast = top->host_rlast;
  out.host_rvalid = top->host_rvalid;

  out.mem_awid = top->mem_awid;
  out.mem_awaddr = top->mem_awaddr;
  out.mem_awlen = top->mem_awlen;
  out.mem_awsize = top->mem_awsize;
  out.mem_awburst = top->mem_awburst;
  out.mem_awvalid = top->mem_awvalid;
  for (unsigned i = 0; i < out.mem_wdata.size(); ++i) out.mem_wdata[i] = top->mem_wdata[i];
  out.mem_wstrb = top->mem_wstrb;
  out.mem_wlast = top->mem_wlast;
  out.mem_wvalid = top->mem_wvalid;
  out.mem_bready = top->mem_bready;
  out.mem_arid = top->mem_arid;
  out.mem_araddr = top->mem_araddr;
  out.mem_arlen = top->mem_arlen;
  out.mem_arsize = top->mem_arsize;
  out.mem_arburst = top->mem_arburst;
  out.mem_arvalid = top->mem_arvalid;
  out.mem_rready = top->mem_rready;

#ifndef BMT_LOOKASIDE
  out.rx_tready = top->rx_tready;
  for (unsigned i = 0; i < out.tx_tdata.size(); ++i) out.tx_tdata[i] = top->tx_tdata[i];
  out.tx_tkeep = top->tx_tkeep;
  out.tx_tuser = top->tx_tuser;
  out.tx_tvalid = top->tx_tvalid;
  out.tx_tlast = top->tx_tlast;
#endif
  out.irq = top->irq;
}

void SimAdapter::rise() {
  impl_->top->clk = 1;
  impl_->top->eval();
  impl_->context.timeInc(1);
}

// Report the first error once, and let simulation go on so that the
// lockstep checker can show what the design did next
bool SimAdapter::take_error(std::string& message) {
  if (impl_->context.gotError() && !impl_->error_seen) {
    impl_->error_seen = true;
    impl_->context.gotFinish(false);
    message = "design assertion or $error fired (see the log)";
    return true;
  }
  return false;
}

void SimAdapter::finish() {
  impl_->top->final();
#if VM_COVERAGE
  // Write the counts of this run to a file of its own in BMT_COVERAGE_DIR
  const char* folder = std::getenv("BMT_COVERAGE_DIR");
  if (folder == nullptr || *folder == '\0') return;
#ifdef BMT_LOOKASIDE
  const std::string build = "lookaside";
#else
  const std::string build = "inline";
#endif
  auto stamp = std::chrono::steady_clock::now().time_since_epoch().count();
  const std::string stem =
      std::string(folder) + "/" + build + "/runs/" + std::to_string(getpid()) + "-" + std::to_string(stamp);
  auto* coverage = impl_->context.coveragep();
  coverage->write(stem + ".dat");

  // Write the cover points again, one per instance, because the first file
  // sums the instances of a probe that is bound into several modules
  coverage->clearNonMatch("v_user/");
  coverage->forcePerInstance(true);
  coverage->write(stem + ".cover.dat");
#endif
}

}  // namespace bmt_tb
