// Reset check of a synthesized build

module bmt_gate_reset_tb;

  import bmt_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 200;
  localparam int unsigned RELEASE_CYCLES = 2;
  localparam int unsigned MAX_CYCLES = 1000;
  localparam int unsigned PRINTED_CYCLES = 8;
  localparam logic [63:0] BP_WRITTEN = 64'h0000_0000_0001_0ABC;
  localparam logic [63:0] BP_MASK = 64'h0000_0000_0001_0FFF;

`include "bmt_gate_dut.svh"
`include "bmt_gate_host.svh"

  // Data outputs, which no reset sets
`ifdef BMT_LOOKASIDE
  logic [HOST_DATA_W+2*MEM_ADDR_W+MEM_DATA_W-1:0] data_outputs;
  assign data_outputs = {host_rdata, mem_awaddr, mem_wdata, mem_araddr};
`else
  logic [HOST_DATA_W+2*MEM_ADDR_W+MEM_DATA_W+STREAM_DATA_W+STREAM_USER_W-1:0] data_outputs;
  assign data_outputs = {host_rdata, mem_awaddr, mem_wdata, mem_araddr, tx_tdata, tx_tuser};
`endif

  int unsigned cycle;
  int unsigned errors;
  int unsigned unknown_cycles;
  int unsigned raised_cycles;
  bit in_reset;
  bit released;

  // Count an error and say what it was
  function automatic void fail(string text);
    errors++;
    $error("gate reset: %s", text);
  endfunction

  // Count the unknown bits of the data outputs
  function automatic int unsigned unknown_bits();
    int unsigned count = 0;
    foreach (data_outputs[index]) count += $isunknown(data_outputs[index]);
    return count;
  endfunction

  // Check the control outputs in every cycle: low in reset and its release, known after.
  // The clock's first step from unknown to low at time zero is not a cycle.
  always @(negedge clk) begin
    string phase;
    if ($realtime > 0 && (in_reset || released)) begin
      phase = in_reset ? "in reset" : "after release";
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (unknown_cycles <= PRINTED_CYCLES) begin
          fail($sformatf("control output unknown %s cycle %0d: %b", phase, cycle, control));
        end
      end else if ((in_reset || cycle < RELEASE_CYCLES) && control != '0) begin
        raised_cycles++;
        if (raised_cycles <= PRINTED_CYCLES) begin
          fail($sformatf("ready or valid output high %s cycle %0d: %b", phase, cycle, control));
        end
      end
      cycle++;
      if (released && cycle > MAX_CYCLES) begin
        fail($sformatf("watchdog: the register accesses did not end within %0d cycles", MAX_CYCLES));
        finish_run();
      end
    end
  end

  // Print the verdict and stop
  function automatic void finish_run();
    if (errors == 0 && unknown_cycles == 0 && raised_cycles == 0) begin
      $display("PASS gate reset: every control output low in reset and known for %0d cycles after, last %b",
               cycle, control);
      $finish;
    end else begin
      $display("FAIL gate reset: %0d errors, %0d cycles with an unknown and %0d with a raised control output",
               errors, unknown_cycles, raised_cycles);
      $fatal(1, "gate reset: failed");
    end
  endfunction

  // Hold reset with the clock running, release it, watch the idle outputs, then read the registers
  initial begin
    logic [63:0] data;
    idle_inputs();
    host_awid = 4'd1;
    host_arid = 4'd2;
    errors = 0;
    unknown_cycles = 0;
    raised_cycles = 0;
    cycle = 0;
    released = 1'b0;
    // Start with the reset high for one step, so that its assertion is a falling edge
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    in_reset = 1'b1;
    $display("gate reset: holding reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    in_reset = 1'b0;
    cycle = 0;
    released = 1'b1;
    $display("gate reset: released, checking %0d idle cycles", CHECK_CYCLES);
    while (cycle < CHECK_CYCLES) @(posedge clk);
    if (unknown_bits() == 0) begin
      $display("gate reset: no data output bit is unknown, so the start state may not have been unknown");
    end else begin
      $display("gate reset: %0d of %0d data output bits unknown after the release", unknown_bits(),
               $bits(data_outputs));
    end

    // Read the identity and status, and write and read a breakpoint register
    #0.2;
    check_identity();
    reg_write(REG_BP0, BP_WRITTEN);
    host_read(REG_BP0, data);
    if ((data & BP_MASK) !== BP_WRITTEN) fail($sformatf("BP0 reads %h, written %h", data, BP_WRITTEN));
    $display("gate reset: ID, STATUS and BP0 read by cycle %0d", cycle);
    repeat (4) next_cycle();

    finish_run();
  end

endmodule
