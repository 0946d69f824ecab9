// Forwarding program on the inline netlist

module bmt_gate_fwd_tb;

  import bmt_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned MAX_BUNDLES = 512;
  localparam int unsigned MAX_BEATS = 1024;
  localparam int unsigned PRINTED_ERRORS = 20;
  localparam int unsigned IDLE_CYCLES = 200;
  localparam int unsigned POLL_LIMIT = 100;
  localparam int unsigned BEAT_W = STREAM_DATA_W + STREAM_KEEP_W + 1 + STREAM_USER_W;
  localparam int unsigned EXPECT_W = BEAT_W + STREAM_USER_W;
  localparam string LABEL = "gate fwd";

  `include "bmt_gate_dut.svh"
  `include "bmt_gate_host.svh"

  // Test files and settings
  logic [127:0] program_mem[MAX_BUNDLES];
  logic [BEAT_W-1:0] rx_mem[MAX_BEATS];
  logic [EXPECT_W-1:0] tx_mem[MAX_BEATS];
  string program_path;
  string rx_path;
  string tx_path;
  int unsigned bundles;
  int unsigned rx_beats;
  int unsigned rx_frames;
  int unsigned tx_beats;
  int unsigned tx_frames;
  int unsigned rounds;
  int unsigned max_cycles;
  int unsigned stall_cycles;
  int unsigned ready_percent;

  // Progress
  int unsigned errors;
  int unsigned cycle;
  int unsigned last_progress;
  int unsigned started_rounds;
  int unsigned rx_index;
  int unsigned rx_frames_sent;
  int unsigned tx_index;
  int unsigned tx_frames_seen;
  int unsigned tready_low_cycles;
  bit running;
  bit checking;

  `include "bmt_gate_program.svh"

  // Count an error, and say what it was for the first few
  function automatic void fail(string text);
    errors++;
    if (errors <= PRINTED_ERRORS) $error("gate fwd: cycle %0d: %s", cycle, text);
  endfunction

  // Stop at once on a missing plusarg
  function automatic void require(bit found, string name);
    if (!found) $fatal(1, "gate fwd: plusarg +%s=... missing", name);
  endfunction

  // Run one round of frames through the program and wait for its egress
  task automatic run_round(input int unsigned round);
    reg_write(REG_CTRL, CTRL_RUN);
    last_progress = cycle;
    running = 1'b1;
    started_rounds = round + 1;
    $display("gate fwd: round %0d started at cycle %0d", round, cycle);
    wait (tx_index >= (round + 1) * tx_beats && rx_index >= (round + 1) * rx_beats);
    $display("gate fwd: round %0d: %0d egress frames in %0d beats so far, by cycle %0d, rx_tready low in %0d offered cycles",
             round, tx_frames_seen, tx_index, cycle, tready_low_cycles);
    repeat (IDLE_CYCLES) next_cycle();
    stop_program();
  endtask

  // Offer the ingress beats back to back, once a round
  initial begin
    int unsigned round;
    int unsigned beat;
    rx_index = 0;
    rx_frames_sent = 0;
    round = 0;
    forever begin
      wait (started_rounds > round);
      next_cycle();
      beat = 0;
      while (beat < rx_beats) begin
        {rx_tuser, rx_tlast, rx_tkeep, rx_tdata} = rx_mem[beat];
        rx_tvalid = 1'b1;
        @(negedge clk);
        if (rx_tready === 1'b1) begin
          beat++;
          rx_index++;
          last_progress = cycle;
          if (rx_tlast) rx_frames_sent++;
        end
        next_cycle();
      end
      rx_tvalid = 1'b0;
      $display("gate fwd: round %0d: %0d frames in %0d beats taken so far, by cycle %0d", round, rx_frames_sent,
               rx_index, cycle);
      round++;
    end
  end

  // Hold egress ready in most cycles
  always @(posedge clk) begin
    #0.2 tx_tready = running && ($urandom_range(99) < ready_percent);
  end

  // Compare every egress beat in order with the expected one of its round
  always @(negedge clk) begin
    logic [STREAM_USER_W-1:0] user_mask;
    logic [STREAM_USER_W-1:0] user;
    logic last;
    logic [STREAM_KEEP_W-1:0] keep;
    logic [STREAM_DATA_W-1:0] data;
    if (checking && tx_tvalid === 1'b1 && tx_tready) begin
      if (tx_index >= started_rounds * tx_beats) begin
        fail($sformatf("egress beat %0d beyond the %0d expected", tx_index, started_rounds * tx_beats));
      end else begin
        {user_mask, user, last, keep, data} = tx_mem[tx_index%tx_beats];
        if ($isunknown({tx_tkeep, tx_tlast, tx_tuser & user_mask})) begin
          fail($sformatf("egress beat %0d has unknown keep, last or user bits", tx_index));
        end
        if (tx_tkeep !== keep || tx_tlast !== last || (tx_tuser & user_mask) !== user) begin
          fail($sformatf("egress beat %0d: keep %h last %b user %h, expected keep %h last %b user %h", tx_index,
                         tx_tkeep, tx_tlast, tx_tuser & user_mask, keep, last, user));
        end
        for (int unsigned byte_index = 0; byte_index < STREAM_KEEP_W; byte_index++) begin
          if (keep[byte_index] && tx_tdata[8*byte_index+:8] !== data[8*byte_index+:8]) begin
            fail($sformatf("egress beat %0d byte %0d is %h, expected %h", tx_index, byte_index,
                           tx_tdata[8*byte_index+:8], data[8*byte_index+:8]));
            break;
          end
        end
        if (last) tx_frames_seen++;
      end
      tx_index++;
      last_progress = cycle;
    end
  end

  // Check the control outputs and the memory master in every cycle
  always @(negedge clk) begin
    if (checking) begin
      cycle++;
      if ($isunknown(control)) fail($sformatf("control output unknown: %b", control));
      if (mem_arvalid !== 1'b0 || mem_awvalid !== 1'b0 || mem_wvalid !== 1'b0) begin
        fail("request on the memory master, which the program never uses");
      end
      if (running && rx_tvalid && rx_tready !== 1'b1) tready_low_cycles++;
    end
  end

  // End the run on the cycle limit or when nothing moves for too long
  always @(negedge clk) begin
    if (checking && (cycle > max_cycles || (running && cycle - last_progress > stall_cycles))) begin
      fail($sformatf("watchdog: %0d ingress and %0d egress beats after %0d cycles", rx_index, tx_index, cycle));
      finish_run();
    end
  end

  // Print the verdict and stop
  function automatic void finish_run();
    if (errors == 0) begin
      $display("PASS gate fwd: %0d rounds of %0d frames in and %0d out as expected, %0d cycles", rounds, rx_frames,
               tx_frames, cycle);
      $finish;
    end else begin
      $display("FAIL gate fwd: %0d errors", errors);
      $fatal(1, "gate fwd: failed");
    end
  endfunction

  // Read the test files and settings
  task automatic read_files();
    require($value$plusargs("program=%s", program_path), "program");
    require($value$plusargs("bundles=%d", bundles), "bundles");
    require($value$plusargs("rx=%s", rx_path), "rx");
    require($value$plusargs("rx_beats=%d", rx_beats), "rx_beats");
    require($value$plusargs("rx_frames=%d", rx_frames), "rx_frames");
    require($value$plusargs("tx=%s", tx_path), "tx");
    require($value$plusargs("tx_beats=%d", tx_beats), "tx_beats");
    require($value$plusargs("tx_frames=%d", tx_frames), "tx_frames");
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000 * rounds;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 3000;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 80;
    if (bundles == 0 || bundles > MAX_BUNDLES || rx_beats == 0 || rx_beats > MAX_BEATS || tx_beats == 0 ||
        tx_beats > MAX_BEATS || rounds == 0) begin
      $fatal(1, "gate fwd: %0d bundles, %0d ingress and %0d egress beats or %0d rounds out of range", bundles,
             rx_beats, tx_beats, rounds);
    end

    // Mark each last line, so that a short file leaves it unknown
    program_mem[bundles-1] = 'x;
    rx_mem[rx_beats-1] = 'x;
    tx_mem[tx_beats-1] = 'x;
    $readmemh(program_path, program_mem, 0, bundles - 1);
    $readmemh(rx_path, rx_mem, 0, rx_beats - 1);
    $readmemh(tx_path, tx_mem, 0, tx_beats - 1);
    if ($isunknown(program_mem[bundles-1]) || $isunknown(rx_mem[rx_beats-1]) || $isunknown(tx_mem[tx_beats-1]))
    begin
      $fatal(1, "gate fwd: a test file is shorter than its count");
    end
  endtask

  // Reset, load and run the program, then run it again after each core reset
  initial begin
    errors = 0;
    cycle = 0;
    last_progress = 0;
    started_rounds = 0;
    tx_index = 0;
    tx_frames_seen = 0;
    tready_low_cycles = 0;
    running = 1'b0;
    checking = 1'b0;
    idle_inputs();
    host_awid = 4'd3;
    host_arid = 4'd5;
    read_files();

    // Hold reset with the clock running, then release it. The reset starts high
    // for one step, so that its assertion is a falling edge.
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    checking = 1'b1;
    $display("gate fwd: reset released; %0d bundles, %0d frames in %0d beats, %0d expected out in %0d beats, %0d rounds",
             bundles, rx_frames, rx_beats, tx_frames, tx_beats, rounds);
    repeat (4) next_cycle();

    // Load the program, then run the rounds
    check_identity();
    load_program();
    reg_write(REG_PC, 64'd0);
    for (int unsigned round = 0; round < rounds; round++) begin
      if (round > 0) core_reset();
      run_round(round);
    end

    if (tx_index != rounds * tx_beats || tx_frames_seen != rounds * tx_frames) begin
      fail($sformatf("%0d egress beats and %0d frames, expected %0d and %0d", tx_index, tx_frames_seen,
                     rounds * tx_beats, rounds * tx_frames));
    end
    finish_run();
  end

endmodule
