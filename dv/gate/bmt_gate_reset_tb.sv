// Reset check of a synthesized build

module bmt_gate_reset_tb;

  import bmt_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 200;

  logic                          clk;
  logic                          rst_n;
  logic                          host_awready;
  logic                          host_wready;
  logic [HOST_ID_W-1:0]          host_bid;
  logic [1:0]                    host_bresp;
  logic                          host_bvalid;
  logic                          host_arready;
  logic [HOST_ID_W-1:0]          host_rid;
  logic [HOST_DATA_W-1:0]        host_rdata;
  logic [1:0]                    host_rresp;
  logic                          host_rlast;
  logic                          host_rvalid;
  logic [MEM_ID_W-1:0]           mem_awid;
  logic [MEM_ADDR_W-1:0]         mem_awaddr;
  logic [7:0]                    mem_awlen;
  logic [2:0]                    mem_awsize;
  logic [1:0]                    mem_awburst;
  logic                          mem_awvalid;
  logic [MEM_DATA_W-1:0]         mem_wdata;
  logic [MEM_DATA_W/8-1:0]       mem_wstrb;
  logic                          mem_wlast;
  logic                          mem_wvalid;
  logic                          mem_bready;
  logic [MEM_ID_W-1:0]           mem_arid;
  logic [MEM_ADDR_W-1:0]         mem_araddr;
  logic [7:0]                    mem_arlen;
  logic [2:0]                    mem_arsize;
  logic [1:0]                    mem_arburst;
  logic                          mem_arvalid;
  logic                          mem_rready;
  logic                          irq;
`ifndef BMT_LOOKASIDE
  logic                          rx_tready;
  logic [STREAM_DATA_W-1:0]      tx_tdata;
  logic [STREAM_KEEP_W-1:0]      tx_tkeep;
  logic                          tx_tlast;
  logic [STREAM_USER_W-1:0]      tx_tuser;
  logic                          tx_tvalid;
`endif

`ifdef BMT_LOOKASIDE
  logic [10:0] control;
`else
  logic [12:0] control;
`endif
  int unsigned cycle;
  int unsigned unknown_cycles;

  // Idle inputs: no request, every ready set
`ifdef BMT_LOOKASIDE
  bmt_dsp_lookaside u_dut (
`else
  bmt_dsp_inline u_dut (
`endif
    .clk          (clk),
    .rst_n        (rst_n),
    .host_awid    ('0),
    .host_awaddr  ('0),
    .host_awlen   ('0),
    .host_awsize  ('0),
    .host_awburst ('0),
    .host_awvalid (1'b0),
    .host_awready (host_awready),
    .host_wdata   ('0),
    .host_wstrb   ('0),
    .host_wlast   (1'b0),
    .host_wvalid  (1'b0),
    .host_wready  (host_wready),
    .host_bid     (host_bid),
    .host_bresp   (host_bresp),
    .host_bvalid  (host_bvalid),
    .host_bready  (1'b1),
    .host_arid    ('0),
    .host_araddr  ('0),
    .host_arlen   ('0),
    .host_arsize  ('0),
    .host_arburst ('0),
    .host_arvalid (1'b0),
    .host_arready (host_arready),
    .host_rid     (host_rid),
    .host_rdata   (host_rdata),
    .host_rresp   (host_rresp),
    .host_rlast   (host_rlast),
    .host_rvalid  (host_rvalid),
    .host_rready  (1'b1),
    .mem_awid     (mem_awid),
    .mem_awaddr   (mem_awaddr),
    .mem_awlen    (mem_awlen),
    .mem_awsize   (mem_awsize),
    .mem_awburst  (mem_awburst),
    .mem_awvalid  (mem_awvalid),
    .mem_awready  (1'b1),
    .mem_wdata    (mem_wdata),
    .mem_wstrb    (mem_wstrb),
    .mem_wlast    (mem_wlast),
    .mem_wvalid   (mem_wvalid),
    .mem_wready   (1'b1),
    .mem_bid      ('0),
    .mem_bresp    ('0),
    .mem_bvalid   (1'b0),
    .mem_bready   (mem_bready),
    .mem_arid     (mem_arid),
    .mem_araddr   (mem_araddr),
    .mem_arlen    (mem_arlen),
    .mem_arsize   (mem_arsize),
    .mem_arburst  (mem_arburst),
    .mem_arvalid  (mem_arvalid),
    .mem_arready  (1'b1),
    .mem_rid      ('0),
    .mem_rdata    ('0),
    .mem_rresp    ('0),
    .mem_rlast    (1'b0),
    .mem_rvalid   (1'b0),
    .mem_rready   (mem_rready),
`ifndef BMT_LOOKASIDE
    .rx_tdata     ('0),
    .rx_tkeep     ('0),
    .rx_tlast     (1'b0),
    .rx_tuser     ('0),
    .rx_tvalid    (1'b0),
    .rx_tready    (rx_tready),
    .tx_tdata     (tx_tdata),
    .tx_tkeep     (tx_tkeep),
    .tx_tlast     (tx_tlast),
    .tx_tuser     (tx_tuser),
    .tx_tvalid    (tx_tvalid),
    .tx_tready    (1'b1),
`endif
    .irq          (irq)
  );

  // Gather every valid, ready and the interrupt
`ifdef BMT_LOOKASIDE
  assign control = {host_awready, host_wready, host_bvalid, host_arready, host_rvalid,
                    mem_awvalid, mem_wvalid, mem_bready, mem_arvalid, mem_rready, irq};
`else
  assign control = {host_awready, host_wready, host_bvalid, host_arready, host_rvalid,
                    mem_awvalid, mem_wvalid, mem_bready, mem_arvalid, mem_rready, irq,
                    rx_tready, tx_tvalid};
`endif

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Hold reset with the clock running, release it, then watch the outputs
  initial begin
    rst_n = 1'b0;
    unknown_cycles = 0;
    $display("gate reset: holding reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    $display("gate reset: released, checking %0d cycles", CHECK_CYCLES);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        $error("gate reset: control output unknown %0d cycles after release: %b", cycle, control);
      end
    end
    if (unknown_cycles == 0) begin
      $display("gate reset: every control output known for %0d cycles, last %b", CHECK_CYCLES, control);
    end
    $finish;
  end

endmodule
