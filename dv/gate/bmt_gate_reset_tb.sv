// Reset check of a synthesized build

module bmt_gate_reset_tb;

  import bmt_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 200;
  localparam int unsigned RELEASE_CYCLES = 2;

`include "bmt_gate_dut.svh"

  // Data outputs, which no reset sets
`ifdef BMT_LOOKASIDE
  logic [HOST_DATA_W+2*MEM_ADDR_W+MEM_DATA_W-1:0] data_outputs;
  assign data_outputs = {host_rdata, mem_awaddr, mem_wdata, mem_araddr};
`else
  logic [HOST_DATA_W+2*MEM_ADDR_W+MEM_DATA_W+STREAM_DATA_W+STREAM_USER_W-1:0] data_outputs;
  assign data_outputs = {host_rdata, mem_awaddr, mem_wdata, mem_araddr, tx_tdata, tx_tuser};
`endif

  int unsigned cycle;
  int unsigned unknown_cycles;
  int unsigned raised_cycles;

  // Count the unknown bits of the data outputs, which no reset sets
  function automatic int unsigned unknown_bits();
    int unsigned count = 0;
    foreach (data_outputs[index]) count += $isunknown(data_outputs[index]);
    return count;
  endfunction

  // Count an unknown or raised output and say which
  function automatic void check_control(string phase, int unsigned index, bit in_reset);
    if ($isunknown(control)) begin
      unknown_cycles++;
      $error("gate reset: control output unknown %s cycle %0d: %b", phase, index, control);
    end else if (in_reset && control != '0) begin
      raised_cycles++;
      $error("gate reset: ready or valid output high %s cycle %0d: %b", phase, index, control);
    end
  endfunction

  // Hold reset with the clock running, release it, then watch the outputs
  initial begin
    idle_inputs();
    rst_n = 1'b0;
    unknown_cycles = 0;
    raised_cycles = 0;
    $display("gate reset: holding reset for %0d cycles", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_control("in reset", cycle, 1'b1);
    end
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    $display("gate reset: released, checking %0d cycles", CHECK_CYCLES);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_control("after release", cycle, cycle < RELEASE_CYCLES);
    end
    if (unknown_bits() == 0) begin
      $display("gate reset: no data output bit is unknown, so the start state may not have been unknown");
    end else begin
      $display("gate reset: %0d of %0d data output bits unknown after the release", unknown_bits(),
               $bits(data_outputs));
    end
    if (unknown_cycles == 0 && raised_cycles == 0) begin
      $display("PASS gate reset: every control output low in reset and known for %0d cycles after, last %b",
               CHECK_CYCLES, control);
      $finish;
    end
    $display("FAIL gate reset: %0d cycles with an unknown and %0d with a raised control output", unknown_cycles,
             raised_cycles);
    $fatal(1, "gate reset: failed");
  end

endmodule
