// Program load, halt and core reset of the gate-level program runs

  localparam logic [63:0] CTRL_CORE_RESET = 64'h8;
  localparam logic [63:0] STATUS_HALTED_BIT = 64'h01;
  localparam logic [63:0] STATUS_BUSY_BIT = 64'h02;
  localparam logic [63:0] STATUS_CORE_RESET_BIT = 64'h10;
  localparam logic [63:0] STATUS_HALTED_IDLE = STATUS_HALTED_BIT | STATUS_BUSY_BIT;
  localparam logic [63:0] STATUS_RESET_DONE = STATUS_HALTED_BIT | STATUS_CORE_RESET_BIT;

  // Split the bundles into aperture words, syllable 0 in the low word
  function automatic void program_words(output logic [63:0] words[$]);
    words = {};
    for (int unsigned index = 0; index < bundles; index++) begin
      words.push_back(program_mem[index][63:0]);
      words.push_back(program_mem[index][127:64]);
    end
  endfunction

  // Load the program into instruction memory and read it back
  task automatic load_program();
    logic [63:0] words[$];
    logic [63:0] data;
    program_words(words);
    reg_write(REG_WPTR, IMEM_SELECT);
    aperture_write(words);
    reg_write(REG_RPTR, IMEM_SELECT);
    foreach (words[index]) begin
      host_read(APERTURE, data);
      if (data !== words[index]) begin
        fail($sformatf("instruction memory word %0d reads %h, written %h", index, data, words[index]));
      end
    end
    $display("%s: loaded %0d bundles and read them back at cycle %0d", LABEL, bundles, cycle);
  endtask

  // Poll STATUS until the masked bits read as wanted, or give up after POLL_LIMIT reads
  task automatic wait_status(input logic [63:0] mask, input logic [63:0] want, output logic [63:0] data);
    int unsigned polls = 0;
    do begin
      host_read(REG_STATUS, data);
      polls++;
    end while ((data & mask) !== want && polls < POLL_LIMIT);
  endtask

  // Halt the program and check that it never faulted
  task automatic stop_program();
    logic [63:0] data;
    reg_write(REG_CTRL, CTRL_HALT);
    wait_status(STATUS_HALTED_IDLE, STATUS_HALTED_BIT, data);
    if ((data & STATUS_HALTED_IDLE) !== STATUS_HALTED_BIT || data[STATUS_FAULTED] !== 1'b0) begin
      fail($sformatf("STATUS reads %h after the halt", data));
    end
    host_read(REG_FAULT, data);
    if (data[FAULT_VALID] !== 1'b0) fail($sformatf("FAULT reads %h", data));
    host_read(REG_PC, data);
    $display("%s: halted at cycle %0d at PC %0d", LABEL, cycle, data[11:0]);
  endtask

  // Reset the core, which must come back halted at PC 0
  task automatic core_reset();
    logic [63:0] data;
    reg_write(REG_CTRL, CTRL_CORE_RESET);
    wait_status(STATUS_RESET_DONE, STATUS_HALTED_BIT, data);
    if ((data & STATUS_RESET_DONE) !== STATUS_HALTED_BIT) fail($sformatf("STATUS reads %h after the core reset", data));
    host_read(REG_PC, data);
    if (data[11:0] !== 12'd0) fail($sformatf("PC reads %0d after the core reset", data[11:0]));
    $display("%s: core reset done at cycle %0d", LABEL, cycle);
  endtask
