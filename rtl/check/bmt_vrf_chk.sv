// Vector register file checker

// Checkers look at whole port structs and use only some fields, and their
// reset disables properties that the design resets asynchronously
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET

module bmt_vrf_chk
  import bmt_pkg::*;
(
  input logic                           clk,
  input logic                           rst_n,
  input logic     [5:0][MREG_IDX_W-1:0] pipe_vrf_mrd_idx,
  input logic     [5:0][    VBYTES-1:0] vrf_pipe_mrd_data,
  input vreg_wr_t                       lsu_vrf_wr,
  input vreg_wr_t                       valu_vrf_wr,
  input vreg_wr_t                       ccu_vrf_wr,
  input mreg_wr_t                       valu_vrf_mwr,
  input dbg_req_t                       pipe_vrf_dbg
);

  logic dbg_vector_wr;
  logic dbg_mask_wr;

  assign dbg_vector_wr = pipe_vrf_dbg.valid && pipe_vrf_dbg.write && (pipe_vrf_dbg.cls == DBG_VECTOR);
  assign dbg_mask_wr   = pipe_vrf_dbg.valid && pipe_vrf_dbg.write && (pipe_vrf_dbg.cls == DBG_MASK);

  function automatic logic same_vreg(input vreg_wr_t x, input vreg_wr_t y);
    return x.valid && y.valid && (x.idx == y.idx);
  endfunction

  function automatic logic dbg_hits_vreg(input logic dbg_wr, input logic [4:0] dbg_idx,
                                         input vreg_wr_t port);
    return dbg_wr && port.valid && (port.idx == dbg_idx);
  endfunction

  // Write ports hit distinct registers
  a_lsu_valu_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !same_vreg(lsu_vrf_wr, valu_vrf_wr))
  else $error("load-store and vector ALU write v%0d in one cycle", lsu_vrf_wr.idx);

  a_lsu_ccu_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !same_vreg(lsu_vrf_wr, ccu_vrf_wr))
  else $error("load-store and checksum unit write v%0d in one cycle", lsu_vrf_wr.idx);

  a_valu_ccu_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !same_vreg(valu_vrf_wr, ccu_vrf_wr))
  else $error("vector ALU and checksum unit write v%0d in one cycle", valu_vrf_wr.idx);

  // Debug writes avoid registers being written by a port
  a_dbg_lsu_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !dbg_hits_vreg(
      dbg_vector_wr, pipe_vrf_dbg.idx, lsu_vrf_wr
  ))
  else $error("debug and load-store write v%0d in one cycle", pipe_vrf_dbg.idx);

  a_dbg_valu_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !dbg_hits_vreg(
      dbg_vector_wr, pipe_vrf_dbg.idx, valu_vrf_wr
  ))
  else $error("debug and vector ALU write v%0d in one cycle", pipe_vrf_dbg.idx);

  a_dbg_ccu_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !dbg_hits_vreg(
      dbg_vector_wr, pipe_vrf_dbg.idx, ccu_vrf_wr
  ))
  else $error("debug and checksum unit write v%0d in one cycle", pipe_vrf_dbg.idx);

  a_dbg_mask_distinct :
  assert property (
    @(posedge clk) disable iff (!rst_n)
      !(dbg_mask_wr && valu_vrf_mwr.valid
        && (valu_vrf_mwr.idx == pipe_vrf_dbg.idx[MREG_IDX_W-1:0]))
  )
  else $error("debug and vector ALU write m%0d in one cycle", valu_vrf_mwr.idx);

  // Write ports carry a known index
  a_lsu_idx_known :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_vrf_wr.valid |-> !$isunknown(
      lsu_vrf_wr.idx
  ))
  else $error("load-store vector write with an unknown index");

  a_valu_idx_known :
  assert property (@(posedge clk) disable iff (!rst_n) valu_vrf_wr.valid |-> !$isunknown(
      valu_vrf_wr.idx
  ))
  else $error("vector ALU vector write with an unknown index");

  a_ccu_idx_known :
  assert property (@(posedge clk) disable iff (!rst_n) ccu_vrf_wr.valid |-> !$isunknown(
      ccu_vrf_wr.idx
  ))
  else $error("checksum unit vector write with an unknown index");

  a_mask_idx_known :
  assert property (@(posedge clk) disable iff (!rst_n) valu_vrf_mwr.valid |-> !$isunknown(
      valu_vrf_mwr.idx
  ))
  else $error("vector ALU mask write with an unknown index");

  // Check that m0 reads as all ones
  for (genvar p = 0; p < 6; p++) begin : g_mask_read
    a_m0_ones :
    assert property (
      @(posedge clk) disable iff (!rst_n)
        (pipe_vrf_mrd_idx[p] == '0) |-> (vrf_pipe_mrd_data[p] == '1)
    )
    else $error("mask read port %0d returns m0 as %h", p, vrf_pipe_mrd_data[p]);
  end

endmodule
