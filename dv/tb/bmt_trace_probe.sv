// Core trace probe

module bmt_trace_probe
  import bmt_pkg::*;
(
  input logic       clk,
  input logic       core_rst_n,
  input commit_t    pipe_trace_commit,
  input fault_rec_t pipe_host_fault,
  input run_event_t pipe_host_event,
  input sreg_wr_t   pipe_trace_sreg_wr,
  input sreg_wr_t   pipe_trace_dmwait_wr,
  input sreg_wr_t   lsu_pipe_sreg_wr,
  input sreg_wr_t   valu_pipe_sreg_wr,
  input sreg_wr_t   ccu_pipe_sreg_wr_0,
  input sreg_wr_t   ccu_pipe_sreg_wr_1,
  input vreg_wr_t   lsu_vrf_wr,
  input vreg_wr_t   valu_vrf_wr,
  input vreg_wr_t   ccu_vrf_wr,
  input mreg_wr_t   valu_vrf_mwr
);

  // Testbench entry points
  import "DPI-C" function void bmt_tb_core_reset(input bit active);
  import "DPI-C" function void bmt_tb_core_reset_level(input bit active);
  import "DPI-C" function void bmt_tb_commit(
    input int unsigned pc,
    input int unsigned next_pc,
    input int unsigned seq,
    input bit          halt
  );
  import "DPI-C" function void bmt_tb_fault(
    input int unsigned cause,
    input int unsigned slot,
    input int unsigned pc
  );
  import "DPI-C" function void bmt_tb_run_event(input int unsigned bits);
  import "DPI-C" function void bmt_tb_sreg_write(
    input int unsigned port,
    input int unsigned idx,
    input int unsigned data
  );
  import "DPI-C" function void bmt_tb_vreg_write(
    input int unsigned     port,
    input int unsigned     idx,
    input longint unsigned byte_en,
    input bit [VLEN-1:0]   data
  );
  import "DPI-C" function void bmt_tb_mreg_write(
    input int unsigned     idx,
    input longint unsigned bit_en,
    input longint unsigned data
  );

  localparam int unsigned PortSlot0 = 0;
  localparam int unsigned PortLsu = 1;
  localparam int unsigned PortValu = 2;
  localparam int unsigned PortCcu0 = 3;
  localparam int unsigned PortCcu1 = 4;

  logic core_rst_n_q;

  // Pass on the reset level as soon as the net settles
  // The edge report below reaches the testbench only after the clock edge,
  // a cycle late for the rules of the memory master.
  always_comb begin
    bmt_tb_core_reset_level(!core_rst_n);
  end

  // Report core reset edges
  always_ff @(posedge clk) begin
    core_rst_n_q <= core_rst_n;
    if (core_rst_n != core_rst_n_q) begin
      bmt_tb_core_reset(!core_rst_n);
    end
  end

  // Report commits, faults and run events
  always_ff @(posedge clk) begin
    if (core_rst_n) begin
      if (pipe_trace_commit.valid) begin
        bmt_tb_commit(32'(pipe_trace_commit.pc), 32'(pipe_trace_commit.next_pc),
                      32'(pipe_trace_commit.seq), pipe_trace_commit.halt);
      end
      if (pipe_host_fault.valid) begin
        bmt_tb_fault(32'(pipe_host_fault.cause), 32'(pipe_host_fault.slot),
                     32'(pipe_host_fault.pc));
      end
      if (pipe_host_event != '0) begin
        bmt_tb_run_event(32'(pipe_host_event));
      end
    end
  end

  // Report register writes
  always_ff @(posedge clk) begin
    if (core_rst_n) begin
      if (pipe_trace_sreg_wr.valid) begin
        bmt_tb_sreg_write(PortSlot0, 32'(pipe_trace_sreg_wr.idx), pipe_trace_sreg_wr.data);
      end
      if (lsu_pipe_sreg_wr.valid) begin
        bmt_tb_sreg_write(PortLsu, 32'(lsu_pipe_sreg_wr.idx), lsu_pipe_sreg_wr.data);
      end
      if (pipe_trace_dmwait_wr.valid) begin
        bmt_tb_sreg_write(PortLsu, 32'(pipe_trace_dmwait_wr.idx), pipe_trace_dmwait_wr.data);
      end
      if (valu_pipe_sreg_wr.valid) begin
        bmt_tb_sreg_write(PortValu, 32'(valu_pipe_sreg_wr.idx), valu_pipe_sreg_wr.data);
      end
      if (ccu_pipe_sreg_wr_0.valid) begin
        bmt_tb_sreg_write(PortCcu0, 32'(ccu_pipe_sreg_wr_0.idx), ccu_pipe_sreg_wr_0.data);
      end
      if (ccu_pipe_sreg_wr_1.valid) begin
        bmt_tb_sreg_write(PortCcu1, 32'(ccu_pipe_sreg_wr_1.idx), ccu_pipe_sreg_wr_1.data);
      end
      if (lsu_vrf_wr.valid) begin
        bmt_tb_vreg_write(PortLsu, 32'(lsu_vrf_wr.idx), lsu_vrf_wr.byte_en, lsu_vrf_wr.data);
      end
      if (valu_vrf_wr.valid) begin
        bmt_tb_vreg_write(PortValu, 32'(valu_vrf_wr.idx), valu_vrf_wr.byte_en, valu_vrf_wr.data);
      end
      if (ccu_vrf_wr.valid) begin
        bmt_tb_vreg_write(PortCcu0, 32'(ccu_vrf_wr.idx), ccu_vrf_wr.byte_en, ccu_vrf_wr.data);
      end
      if (valu_vrf_mwr.valid) begin
        bmt_tb_mreg_write(32'(valu_vrf_mwr.idx), valu_vrf_mwr.bit_en, valu_vrf_mwr.data);
      end
    end
  end

endmodule
