// Host port requests of the gate-level testbenches

  // Registers of the host map
  localparam logic [HOST_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [HOST_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [HOST_ADDR_W-1:0] REG_STATUS = 16'h0010;
  localparam logic [HOST_ADDR_W-1:0] REG_PC = 16'h0018;
  localparam logic [HOST_ADDR_W-1:0] REG_FAULT = 16'h0020;
  localparam logic [HOST_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0040;
  localparam logic [HOST_ADDR_W-1:0] REG_WPTR = 16'h0058;
  localparam logic [HOST_ADDR_W-1:0] REG_RPTR = 16'h0060;
  localparam logic [HOST_ADDR_W-1:0] APERTURE = 16'h1000;
  localparam logic [HOST_ADDR_W-1:0] REG_BP0 = 16'h0028;
  localparam logic [63:0] ID_MASK = 64'h0000_FF01_FFFF_FFFF;
`ifdef BMT_LOOKASIDE
  localparam logic [63:0] ID_VALUE = 64'h0000_1201_424D_5444;
`else
  localparam logic [63:0] ID_VALUE = 64'h0000_1200_424D_5444;
`endif
  localparam logic [63:0] CTRL_RUN = 64'h1;
  localparam logic [63:0] CTRL_HALT = 64'h2;
  localparam logic [63:0] IMEM_SELECT = 64'h1_0000_0000;
  localparam int unsigned STATUS_HALTED = 0;
  localparam int unsigned STATUS_BUSY = 1;
  localparam int unsigned STATUS_FAULTED = 2;
  localparam int unsigned FAULT_VALID = 31;
  localparam int unsigned BURST_BEATS = 64;

  // Wait for the drive point of the next cycle, after every output has settled
  task automatic next_cycle();
    @(posedge clk);
    #0.2;
  endtask

  // Write one register, with every strobe set
  task automatic reg_write(input logic [HOST_ADDR_W-1:0] addr, input logic [63:0] data);
    bit address_taken;
    bit data_taken;
    host_awaddr = addr;
    host_awlen = 8'd0;
    host_awvalid = 1'b1;
    host_wdata = data;
    host_wstrb = '1;
    host_wlast = 1'b1;
    host_wvalid = 1'b1;
    address_taken = 1'b0;
    data_taken = 1'b0;
    while (!(address_taken && data_taken)) begin
      @(negedge clk);
      address_taken |= host_awvalid && host_awready === 1'b1;
      data_taken |= host_wvalid && host_wready === 1'b1;
      next_cycle();
      if (address_taken) host_awvalid = 1'b0;
      if (data_taken) host_wvalid = 1'b0;
    end
    wait_write_response(addr);
  endtask

  // Take the write response, which must be OKAY with the request's ID
  task automatic wait_write_response(input logic [HOST_ADDR_W-1:0] addr);
    do @(negedge clk); while (host_bvalid !== 1'b1);
    if (host_bresp !== 2'b00 || host_bid !== host_awid) begin
      fail($sformatf("write to 0x%04x answered with response %b ID %0d", addr, host_bresp, host_bid
           ));
    end
    next_cycle();
  endtask

  // Write a burst of words to the data aperture at WPTR
  task automatic aperture_write(input logic [63:0] words[$]);
    int unsigned sent;
    int unsigned beats;
    int unsigned beat;
    bit address_taken;
    sent = 0;
    while (sent < words.size()) begin
      beats = words.size() - sent < BURST_BEATS ? words.size() - sent : BURST_BEATS;
      host_awaddr = APERTURE;
      host_awlen = 8'(beats - 1);
      host_awvalid = 1'b1;
      address_taken = 1'b0;
      beat = 0;
      while (beat < beats || !address_taken) begin
        host_wvalid = beat < beats;
        host_wdata = beat < beats ? words[sent+beat] : '0;
        host_wstrb = '1;
        host_wlast = beat == beats - 1;
        @(negedge clk);
        if (host_awvalid && host_awready === 1'b1) address_taken = 1'b1;
        if (host_wvalid && host_wready === 1'b1) beat++;
        next_cycle();
        if (address_taken) host_awvalid = 1'b0;
      end
      host_wvalid = 1'b0;
      wait_write_response(APERTURE);
      sent += beats;
    end
  endtask

  // Read one 8-byte word from a register or the aperture
  task automatic host_read(input logic [HOST_ADDR_W-1:0] addr, output logic [63:0] data);
    bit address_taken;
    host_araddr = addr;
    host_arlen = 8'd0;
    host_arvalid = 1'b1;
    do begin
      @(negedge clk);
      address_taken = host_arready === 1'b1;
      next_cycle();
    end while (!address_taken);
    host_arvalid = 1'b0;
    do @(negedge clk); while (host_rvalid !== 1'b1);
    data = host_rdata;
    if (host_rresp !== 2'b00 || host_rid !== host_arid || host_rlast !== 1'b1) begin
      fail($sformatf(
           "read of 0x%04x answered with response %b ID %0d last %b",
           addr,
           host_rresp,
           host_rid,
           host_rlast
           ));
    end
    if ($isunknown(data)) fail($sformatf("read of 0x%04x returned unknown bits %h", addr, data));
    next_cycle();
  endtask

  // Read the identity and the state after reset
  task automatic check_identity();
    logic [63:0] data;
    host_read(REG_ID, data);
    if ((data & ID_MASK) !== ID_VALUE) fail($sformatf("ID reads %h", data));
    host_read(REG_STATUS, data);
    if (data[STATUS_HALTED] !== 1'b1)
      fail($sformatf("STATUS reads %h after reset, not halted", data));
  endtask
