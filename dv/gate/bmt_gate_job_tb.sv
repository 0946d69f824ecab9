// Job stream on the lookaside netlist

module bmt_gate_job_tb;

  import bmt_pkg::*;

  localparam string LABEL = "gate job";
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned MAX_BUNDLES = 512;
  localparam int unsigned MAX_LINES = 2048;
  localparam int unsigned MAX_RANGES = 64;
  localparam int unsigned MAX_ENDS = 256;
  localparam int unsigned MAX_ROUNDS = 8;
  localparam int unsigned PRINTED_ERRORS = 20;
  localparam int unsigned IDLE_CYCLES = 200;
  localparam int unsigned POLL_LIMIT = 100;
  localparam int unsigned POLL_GAP = 16;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_SHIFT = 6;
  localparam int unsigned LINE_W = 8 * LINE_BYTES;
  localparam int unsigned IMAGE_W = 8 + 64 + LINE_W;
  localparam int unsigned RANGE_W = 8 + 8 + 64 + 64 + 8;
  localparam int unsigned END_W = 8 + 16 + 8 + 16 + 64 + 8;
  localparam int unsigned RESULT_W = 8 + 64 + LINE_W + LINE_BYTES;
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned BOUNDARY_BYTES = 1024;
  localparam int unsigned MAX_READS = 32;
  localparam int unsigned SLOTS = 64;
  localparam int unsigned GENERATIONS = 4;
  localparam int unsigned CPL_BYTES = 16;

  // Job registers and bits
  localparam logic [15:0] REG_JQ_BASE = 16'h0080;
  localparam logic [15:0] REG_JQ_SIZE = 16'h0088;
  localparam logic [15:0] REG_JQ_PROD = 16'h0090;
  localparam logic [15:0] REG_JQ_CONS = 16'h0098;
  localparam logic [15:0] REG_CQ_BASE = 16'h00A0;
  localparam logic [15:0] REG_CQ_SIZE = 16'h00A8;
  localparam logic [15:0] REG_CQ_HEAD = 16'h00B0;
  localparam logic [15:0] REG_CQ_TAIL = 16'h00B8;
  localparam logic [15:0] REG_JOB_CTRL = 16'h00C0;
  localparam logic [15:0] REG_JOB_STATUS = 16'h00C8;
  localparam logic [63:0] JOB_ENABLE = 64'h1;
  localparam logic [63:0] JOB_STICKY = 64'h7F;
  localparam logic [63:0] JOB_BUSY = 64'h1_0000;
  localparam logic [63:0] CAUSE_DMA_ERROR = 64'h10;
  localparam logic [63:0] CAUSE_JOB_DONE = 64'h20;
  localparam logic [7:0] STATUS_CARRIED = 8'h0F;
  localparam logic [7:0] STATUS_NO_RESULT = 8'h40;
  localparam logic [63:0] TAG_MASK = 64'hFF00;

  // Memory IDs of the job DMA
  localparam int unsigned ID_RESULT = 40;
  localparam int unsigned ID_COMPLETION = 41;
  localparam int unsigned ID_DESCRIPTOR = 42;
  localparam int unsigned ID_PACKET = 43;

  `include "bmt_gate_dut.svh"
  `include "bmt_gate_host.svh"

  // Test files and settings
  logic [127:0] program_mem[MAX_BUNDLES];
  logic [IMAGE_W-1:0] image_mem[MAX_LINES];
  logic [RANGE_W-1:0] range_mem[MAX_RANGES];
  logic [END_W-1:0] end_mem[MAX_ENDS];
  logic [RESULT_W-1:0] result_mem[MAX_LINES];
  string path;
  int unsigned bundles;
  int unsigned image_lines;
  int unsigned range_lines;
  int unsigned end_lines;
  int unsigned result_lines;
  int unsigned rounds;
  int unsigned max_cycles;
  int unsigned ready_percent;
  int unsigned read_latency;
  int unsigned write_latency;
  logic [63:0] jq_base;
  logic [63:0] cq_base;
  int unsigned jq_log2;
  int unsigned cq_log2;

  // Host memory in 64-byte lines, and the error ranges of the running round
  logic [LINE_W-1:0] memory[longint unsigned];
  int unsigned memory_round;

  // Bursts at the memory
  typedef struct {
    logic [MEM_ID_W-1:0] id;
    longint unsigned line;
    int unsigned beats;
    int unsigned done;
    int unsigned due;
    logic [1:0] resp;
  } burst_t;
  burst_t read_bursts[$];
  burst_t write_bursts[$];
  burst_t write_responses[$];
  logic [LINE_W-1:0] write_data[$];
  logic [LINE_BYTES-1:0] write_strobes[$];
  logic write_lasts[$];

  // Progress
  int unsigned errors;
  int unsigned cycle;
  int unsigned read_beats;
  int unsigned written_beats;
  int unsigned most_reads;
  bit checking;
  logic [63:0] sticky_expected;

  `include "bmt_gate_program.svh"

  // Count an error, and say what it was for the first few
  function automatic void fail(string text);
    errors++;
    if (errors <= PRINTED_ERRORS) $error("gate job: cycle %0d: %s", cycle, text);
  endfunction

  // Stop at once on a missing plusarg
  function automatic void require(bit found, string name);
    if (!found) $fatal(1, "gate job: plusarg +%s=... missing", name);
  endfunction

  // Response of a line in the running round, OKAY outside every error range
  function automatic logic [1:0] line_response(longint unsigned line, bit write);
    logic [7:0] round;
    logic [7:0] kind;
    logic [63:0] first;
    logic [63:0] last;
    logic [7:0] resp;
    for (int unsigned index = 0; index < range_lines; index++) begin
      {round, kind, first, last, resp} = range_mem[index];
      if (round == memory_round && kind == 8'(write) && line >= (first >> LINE_SHIFT) && line <= (last >> LINE_SHIFT))
      begin
        return resp[1:0];
      end
    end
    return 2'b00;
  endfunction

  // A burst must keep the rules of the memory master and use the job DMA's IDs
  function automatic bit burst_legal(string channel, logic [MEM_ID_W-1:0] id, logic [MEM_ADDR_W-1:0] addr,
                                     logic [7:0] len, logic [2:0] size, logic [1:0] burst, bit write);
    longint unsigned start;
    if ($isunknown({id, addr, len, size, burst})) begin
      fail($sformatf("%s request with unknown bits: ID %h address %h length %h", channel, id, addr, len));
      return 1'b0;
    end
    start = 64'(addr);
    if (write ? !(id inside {ID_RESULT, ID_COMPLETION}) : !(id inside {ID_DESCRIPTOR, ID_PACKET})) begin
      fail($sformatf("%s request with ID %0d, which is no job DMA ID for it", channel, id));
    end
    if (size != 3'd6 || burst != 2'b01 || start % LINE_BYTES != 0 || len >= MAX_BURST_BEATS ||
        start % BOUNDARY_BYTES + (len + 1) * LINE_BYTES > BOUNDARY_BYTES) begin
      fail($sformatf("%s burst at %h of %0d beats, size %0d, type %0d breaks the burst rules", channel, start,
                     len + 1, size, burst));
    end
    return 1'b1;
  endfunction

  // Take the requests and beats of the cycle on the memory master
  task automatic memory_sample();
    burst_t burst;
    if (mem_arvalid === 1'b1 && mem_arready) begin
      if (burst_legal("read", mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst, 1'b0)) begin
        burst = '{mem_arid, 64'(mem_araddr) >> LINE_SHIFT, mem_arlen + 1, 0, cycle + read_latency, 2'b00};
        read_bursts.push_back(burst);
        if (read_bursts.size() > most_reads) most_reads = read_bursts.size();
        if (read_bursts.size() > MAX_READS) fail($sformatf("%0d reads outstanding", read_bursts.size()));
      end
    end
    if (mem_rvalid && mem_rready === 1'b1) begin
      read_bursts[0].done++;
      read_beats++;
      if (read_bursts[0].done == read_bursts[0].beats) void'(read_bursts.pop_front());
    end
    if (mem_awvalid === 1'b1 && mem_awready) begin
      if (burst_legal("write", mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst, 1'b1)) begin
        burst = '{mem_awid, 64'(mem_awaddr) >> LINE_SHIFT, mem_awlen + 1, 0, 0, 2'b00};
        write_bursts.push_back(burst);
      end
    end
    if (mem_wvalid === 1'b1 && mem_wready) begin
      write_data.push_back(mem_wdata);
      write_strobes.push_back(mem_wstrb);
      write_lasts.push_back(mem_wlast);
    end
    if (mem_bvalid && mem_bready === 1'b1) void'(write_responses.pop_front());
    write_beats();
  endtask

  // Write data follows the order of the write addresses; a line in an error range keeps its bytes
  task automatic write_beats();
    longint unsigned line;
    logic [1:0] resp;
    while (write_bursts.size() > 0 && write_data.size() > 0) begin
      line = write_bursts[0].line + write_bursts[0].done;
      resp = line_response(line, 1'b1);
      if ($isunknown(write_strobes[0]) || $isunknown(write_lasts[0])) begin
        fail($sformatf("write beat to line %h with unknown strobes or last", line << LINE_SHIFT));
      end else if (write_lasts[0] !== (write_bursts[0].done + 1 == write_bursts[0].beats)) begin
        fail($sformatf("write beat %0d of %0d to %h has wlast %b", write_bursts[0].done + 1,
                       write_bursts[0].beats, write_bursts[0].line << LINE_SHIFT, write_lasts[0]));
      end else if (resp == 2'b00 && write_strobes[0] != '0) begin
        if (!memory.exists(line)) memory[line] = 'x;
        for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
          if (!write_strobes[0][byte_index]) continue;
          if ($isunknown(write_data[0][8*byte_index+:8])) begin
            fail($sformatf("write beat to %h has unknown byte %0d", line << LINE_SHIFT, byte_index));
          end
          memory[line][8*byte_index+:8] = write_data[0][8*byte_index+:8];
        end
      end
      if (resp != 2'b00) write_bursts[0].resp = resp;
      written_beats++;
      write_bursts[0].done++;
      void'(write_data.pop_front());
      void'(write_strobes.pop_front());
      void'(write_lasts.pop_front());
      if (write_bursts[0].done == write_bursts[0].beats) begin
        write_bursts[0].due = cycle + write_latency;
        write_responses.push_back(write_bursts[0]);
        void'(write_bursts.pop_front());
      end
    end
  endtask

  // Drive the memory's readies, read beats and write responses for the next cycle
  task automatic memory_drive();
    longint unsigned line;
    mem_arready = $urandom_range(99) < ready_percent;
    mem_awready = $urandom_range(99) < ready_percent;
    mem_wready = $urandom_range(99) < ready_percent;
    mem_rvalid = 1'b0;
    mem_bvalid = 1'b0;
    if (read_bursts.size() > 0 && read_bursts[0].due <= cycle) begin
      line = read_bursts[0].line + read_bursts[0].done;
      mem_rvalid = 1'b1;
      mem_rid = read_bursts[0].id;
      mem_rlast = read_bursts[0].done + 1 == read_bursts[0].beats;
      mem_rresp = line_response(line, 1'b0);
      if (memory.exists(line)) begin
        mem_rdata = memory[line];
      end else begin
        fail($sformatf("read of %h, which holds no descriptor or packet", line << LINE_SHIFT));
        mem_rdata = 'x;
      end
    end
    if (write_responses.size() > 0 && write_responses[0].due <= cycle) begin
      mem_bvalid = 1'b1;
      mem_bid = write_responses[0].id;
      mem_bresp = write_responses[0].resp;
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      cycle++;
      if ($isunknown(control)) fail($sformatf("control output unknown: %b", control));
      memory_sample();
      if (cycle > max_cycles) begin
        fail($sformatf("watchdog: %0d cycles, %0d read and %0d written beats", cycle, read_beats, written_beats));
        finish_run();
      end
    end
  end

  always @(posedge clk) begin
    #0.2;
    if (checking) memory_drive();
  end

  // Read a register and compare the bits under a mask
  task automatic expect_register(input logic [15:0] addr, input logic [63:0] mask, input logic [63:0] want,
                                 input string name);
    logic [63:0] data;
    host_read(addr, data);
    if ((data & mask) !== (want & mask)) fail($sformatf("%s reads %h, expected %h", name, data & mask, want & mask));
  endtask

  // Reset the core: the ring indices and ENABLE cleared, the bases and sticky bits kept
  task automatic job_core_reset();
    core_reset();
    expect_register(REG_JQ_PROD, 64'hFFFF, '0, "JQ_PROD after the core reset");
    expect_register(REG_JQ_CONS, 64'hFFFF, '0, "JQ_CONS after the core reset");
    expect_register(REG_CQ_HEAD, 64'hFFFF, '0, "CQ_HEAD after the core reset");
    expect_register(REG_CQ_TAIL, 64'hFFFF, '0, "CQ_TAIL after the core reset");
    expect_register(REG_JOB_CTRL, JOB_ENABLE, '0, "JOB_CTRL after the core reset");
    expect_register(REG_JQ_BASE, ~64'h3F, jq_base, "JQ_BASE after the core reset");
    expect_register(REG_CQ_BASE, ~64'h3F, cq_base, "CQ_BASE after the core reset");
    expect_register(REG_JOB_STATUS, JOB_STICKY, sticky_expected, "JOB_STATUS sticky bits after the core reset");
  endtask

  // Put the round's descriptors, packets, result buffers and cleared completion ring into host memory
  function automatic void load_round(int unsigned round);
    logic [7:0] number;
    logic [63:0] addr;
    logic [LINE_W-1:0] data;
    int unsigned count = 0;
    for (int unsigned index = 0; index < image_lines; index++) begin
      {number, addr, data} = image_mem[index];
      if (number != round) continue;
      memory[addr>>LINE_SHIFT] = data;
      count++;
    end
    memory_round = round;
    $display("gate job: round %0d: %0d lines of host memory written", round, count);
  endfunction

  // Jobs of a round, from its ends
  function automatic int unsigned round_jobs(int unsigned round);
    int unsigned count = 0;
    for (int unsigned index = 0; index < end_lines; index++) count += end_mem[index][END_W-1-:8] == round;
    return count;
  endfunction

  // Wait until every job of the round has its completion entry
  task automatic wait_completions(int unsigned jobs);
    logic [63:0] data;
    int unsigned polls = 0;
    do begin
      repeat (POLL_GAP) next_cycle();
      host_read(REG_CQ_TAIL, data);
      polls++;
    end while (data[15:0] !== 16'(jobs) && cycle < max_cycles);
    $display("gate job: CQ_TAIL reads %0d of %0d at cycle %0d, after %0d polls", data[15:0], jobs, cycle, polls);
  endtask

  // Read 8 bytes of host memory
  function automatic logic [63:0] host_word(longint unsigned addr);
    if (!memory.exists(addr >> LINE_SHIFT)) return 'x;
    return memory[addr>>LINE_SHIFT][8*(addr%LINE_BYTES)+:64];
  endfunction

  // Every completion entry against the model's end of its job, then the generations of the slots
  task automatic check_completions(int unsigned round, int unsigned jobs);
    logic [63:0] meta;
    logic [63:0] word;
    longint unsigned entry;
    logic [7:0] number;
    logic [15:0] index;
    logic [7:0] status;
    logic [15:0] bytes;
    logic [63:0] meta_expected;
    logic [7:0] has_tag;
    logic [63:0] mask;
    bit seen[int unsigned];
    logic [7:0] tags[int unsigned];
    for (int unsigned position = 0; position < jobs; position++) begin
      entry = cq_base + CPL_BYTES * (position % (1 << cq_log2));
      meta = host_word(entry);
      word = host_word(entry + 8);
      if ($isunknown({meta, word})) begin
        fail($sformatf("completion entry %0d has unknown bits: %h %h", position, meta, word));
        continue;
      end
      if (word[63] !== !((position >> cq_log2) & 1)) fail($sformatf("completion entry %0d has phase %b", position, word[63]));
      if (word[15:0] >= jobs || seen.exists(word[15:0])) begin
        fail($sformatf("completion entry %0d names job %0d, which is not in the round or has ended", position,
                       word[15:0]));
        continue;
      end
      seen[word[15:0]] = 1'b1;
      for (int unsigned line = 0; line < end_lines; line++) begin
        {number, index, status, bytes, meta_expected, has_tag} = end_mem[line];
        if (number != round || index != word[15:0]) continue;
        mask = has_tag[0] ? ~TAG_MASK : '1;
        if (word[39:32] !== status || word[31:16] !== bytes || (meta & mask) !== meta_expected) begin
          fail($sformatf({"completion of job %0d: metadata %h, %0d bytes, status %h; ",
                          "the model: metadata %h, %0d bytes, status %h"}, index, meta & mask, word[31:16],
                         word[39:32], meta_expected, bytes, status));
        end
        if (has_tag[0]) tags[index] = meta[15:8];
        sticky_expected |= 64'(status & STATUS_CARRIED);
      end
    end

    // The next entry of the ring must still be clear
    if (jobs < (1 << cq_log2) && host_word(cq_base + CPL_BYTES * jobs + 8) !== '0) begin
      fail($sformatf("completion entry %0d written beyond the %0d jobs", jobs, jobs));
    end
    check_generations(round, jobs, tags);
  endtask

  // A job that takes a slot moves its generation on by one. Released jobs show no tag, so each
  // may have taken any slot in between; the first job of a slot after rst_n or a core reset has
  // generation 1.
  function automatic void check_generations(int unsigned round, int unsigned jobs, logic [7:0] tags[int unsigned]);
    int unsigned released = 0;
    int unsigned released_at[int unsigned];
    int unsigned generation_at[int unsigned];
    int unsigned slot;
    int unsigned generation;
    int unsigned step;
    int unsigned hidden;
    string seen = "";
    for (int unsigned index = 0; index < jobs; index++) begin
      if (!tags.exists(index)) begin
        released += job_released(round, index);
        continue;
      end
      slot = tags[index] % SLOTS;
      generation = tags[index] / SLOTS;
      seen = {seen, $sformatf(" %0d:%0d/%0d", index, slot, generation)};
      if (released_at.exists(slot)) begin
        step = (generation + GENERATIONS - generation_at[slot]) % GENERATIONS;
        hidden = released - released_at[slot];
        if (hidden < GENERATIONS - 1 && (step == 0 || step > hidden + 1)) begin
          fail($sformatf("job %0d took slot %0d with generation %0d after generation %0d, with %0d released between",
                         index, slot, generation, generation_at[slot], hidden));
        end
      end else if (released < GENERATIONS - 1 && (generation + GENERATIONS - 1) % GENERATIONS > released)
      begin
        fail($sformatf("job %0d took slot %0d first with generation %0d", index, slot, generation));
      end
      released_at[slot] = released;
      generation_at[slot] = generation;
    end
    $display("gate job: round %0d: job:slot/generation of the results%s, %0d released", round, seen, released);
  endfunction

  // The model released the job's frame without a result
  function automatic bit job_released(int unsigned round, int unsigned job);
    for (int unsigned line = 0; line < end_lines; line++) begin
      if (end_mem[line][END_W-1-:8] == round && end_mem[line][END_W-9-:16] == job) begin
        return (end_mem[line][END_W-25-:8] & STATUS_NO_RESULT) != 0;
      end
    end
    return 1'b0;
  endfunction

  // Every line of every result buffer: the model's result, and the bytes before it elsewhere
  function automatic void check_results(int unsigned round);
    logic [7:0] number;
    logic [63:0] addr;
    logic [LINE_W-1:0] data;
    logic [LINE_BYTES-1:0] mask;
    int unsigned count = 0;
    for (int unsigned index = 0; index < result_lines; index++) begin
      {number, addr, data, mask} = result_mem[index];
      if (number != round) continue;
      count++;
      for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        if (mask[byte_index] && memory[addr>>LINE_SHIFT][8*byte_index+:8] !== data[8*byte_index+:8]) begin
          fail($sformatf("result buffer byte at %h is %h, expected %h", addr + byte_index,
                         memory[addr>>LINE_SHIFT][8*byte_index+:8], data[8*byte_index+:8]));
          break;
        end
      end
    end
    $display("gate job: round %0d: %0d result buffer lines compared", round, count);
  endfunction

  // One round: submit the jobs, wait for their completions, check them and halt the program
  task automatic run_round(int unsigned round);
    int unsigned jobs;
    jobs = round_jobs(round);
    load_round(round);
    reg_write(REG_JOB_CTRL, JOB_ENABLE);
    reg_write(REG_CTRL, CTRL_RUN);
    reg_write(REG_JQ_PROD, 64'(jobs));
    $display("gate job: round %0d: %0d jobs submitted at cycle %0d", round, jobs, cycle);
    wait_completions(jobs);
    repeat (IDLE_CYCLES) next_cycle();
    expect_register(REG_CQ_TAIL, 64'hFFFF, 64'(jobs), "CQ_TAIL after the last completion");
    expect_register(REG_JQ_CONS, 64'hFFFF, 64'(jobs), "JQ_CONS after the last completion");
    check_completions(round, jobs);
    check_results(round);
    reg_write(REG_CQ_HEAD, 64'(jobs));
    expect_register(REG_JOB_STATUS, JOB_STICKY | JOB_BUSY, sticky_expected, "JOB_STATUS");
    expect_register(REG_IRQ_STATUS, CAUSE_DMA_ERROR | CAUSE_JOB_DONE,
                    CAUSE_JOB_DONE | (sticky_expected != 0 ? CAUSE_DMA_ERROR : '0), "IRQ_STATUS");
    $display("gate job: round %0d: %0d completions checked, %0d read and %0d written beats, at most %0d reads open",
             round, jobs, read_beats, written_beats, most_reads);
    stop_program();
  endtask

  // Print the verdict and stop
  function automatic void finish_run();
    if (errors == 0) begin
      $display("PASS gate job: %0d rounds of jobs, every completion and result as the model's, %0d cycles", rounds,
               cycle);
      $finish;
    end else begin
      $display("FAIL gate job: %0d errors", errors);
      $fatal(1, "gate job: failed");
    end
  endfunction

  // Path and line count of one test file
  task automatic file_plusargs(input string name, input int unsigned limit, output int unsigned count);
    require($value$plusargs({name, "=%s"}, path), name);
    require($value$plusargs({name, "_lines=%d"}, count), {name, "_lines"});
    if (count == 0 || count > limit) $fatal(1, "gate job: %0d lines of %s, 1 to %0d allowed", count, name, limit);
  endtask

  // Read the test files and settings; the last line of each is marked, so that a short file leaves it unknown
  task automatic read_files();
    file_plusargs("image", MAX_LINES, image_lines);
    image_mem[image_lines-1] = 'x;
    $readmemh(path, image_mem, 0, image_lines - 1);
    if ($isunknown(image_mem[image_lines-1])) $fatal(1, "gate job: %s is short", path);
    file_plusargs("errors", MAX_RANGES, range_lines);
    range_mem[range_lines-1] = 'x;
    $readmemh(path, range_mem, 0, range_lines - 1);
    if ($isunknown(range_mem[range_lines-1])) $fatal(1, "gate job: %s is short", path);
    file_plusargs("ends", MAX_ENDS, end_lines);
    end_mem[end_lines-1] = 'x;
    $readmemh(path, end_mem, 0, end_lines - 1);
    if ($isunknown(end_mem[end_lines-1])) $fatal(1, "gate job: %s is short", path);
    file_plusargs("results", MAX_LINES, result_lines);
    result_mem[result_lines-1] = 'x;
    $readmemh(path, result_mem, 0, result_lines - 1);
    if ($isunknown(result_mem[result_lines-1])) $fatal(1, "gate job: %s is short", path);
    file_plusargs("program", MAX_BUNDLES, bundles);
    program_mem[bundles-1] = 'x;
    $readmemh(path, program_mem, 0, bundles - 1);
    if ($isunknown(program_mem[bundles-1])) $fatal(1, "gate job: %s is short", path);

    require($value$plusargs("rounds=%d", rounds), "rounds");
    require($value$plusargs("jq_base=%h", jq_base), "jq_base");
    require($value$plusargs("jq_log2=%d", jq_log2), "jq_log2");
    require($value$plusargs("cq_base=%h", cq_base), "cq_base");
    require($value$plusargs("cq_log2=%d", cq_log2), "cq_log2");
    if (rounds == 0 || rounds > MAX_ROUNDS) $fatal(1, "gate job: %0d rounds", rounds);
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 8000 * rounds;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 80;
    if (!$value$plusargs("read_latency=%d", read_latency)) read_latency = 20;
    if (!$value$plusargs("write_latency=%d", write_latency)) write_latency = 10;
  endtask

  // Reset, load the program, then run the rounds with a core reset between them
  initial begin
    errors = 0;
    cycle = 0;
    read_beats = 0;
    written_beats = 0;
    most_reads = 0;
    memory_round = 0;
    sticky_expected = '0;
    checking = 1'b0;
    idle_inputs();
    host_awid = 4'd6;
    host_arid = 4'd7;
    read_files();

    // Start with rst_n high for one step, so that its fall is an edge, then hold it low
    rst_n = 1'b1;
    #1step rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    checking = 1'b1;
    $display("gate job: reset released; %0d bundles, %0d rounds, %0d jobs in all", bundles, rounds, end_lines);
    repeat (4) next_cycle();

    // Load the program and set up the rings once; a core reset keeps the bases and sizes
    check_identity();
    load_program();
    reg_write(REG_PC, 64'd0);
    reg_write(REG_JQ_BASE, jq_base);
    reg_write(REG_JQ_SIZE, 64'(jq_log2));
    reg_write(REG_CQ_BASE, cq_base);
    reg_write(REG_CQ_SIZE, 64'(cq_log2));
    for (int unsigned round = 0; round < rounds; round++) begin
      if (round > 0) job_core_reset();
      run_round(round);
    end
    finish_run();
  end

endmodule
