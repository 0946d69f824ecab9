// Ports and instance of the build under test

  // Clock and reset
  logic clk;
  logic rst_n;

  // Host port
  logic [HOST_ID_W-1:0] host_awid;
  logic [HOST_ADDR_W-1:0] host_awaddr;
  logic [7:0] host_awlen;
  logic [2:0] host_awsize;
  logic [1:0] host_awburst;
  logic host_awvalid;
  logic host_awready;
  logic [HOST_DATA_W-1:0] host_wdata;
  logic [HOST_DATA_W/8-1:0] host_wstrb;
  logic host_wlast;
  logic host_wvalid;
  logic host_wready;
  logic [HOST_ID_W-1:0] host_bid;
  logic [1:0] host_bresp;
  logic host_bvalid;
  logic host_bready;
  logic [HOST_ID_W-1:0] host_arid;
  logic [HOST_ADDR_W-1:0] host_araddr;
  logic [7:0] host_arlen;
  logic [2:0] host_arsize;
  logic [1:0] host_arburst;
  logic host_arvalid;
  logic host_arready;
  logic [HOST_ID_W-1:0] host_rid;
  logic [HOST_DATA_W-1:0] host_rdata;
  logic [1:0] host_rresp;
  logic host_rlast;
  logic host_rvalid;
  logic host_rready;

  // Memory master; only the job testbench answers its requests
  logic [MEM_ID_W-1:0] mem_awid;
  logic [MEM_ADDR_W-1:0] mem_awaddr;
  logic [7:0] mem_awlen;
  logic [2:0] mem_awsize;
  logic [1:0] mem_awburst;
  logic mem_awvalid;
  logic [MEM_DATA_W-1:0] mem_wdata;
  logic [MEM_DATA_W/8-1:0] mem_wstrb;
  logic mem_wlast;
  logic mem_wvalid;
  logic mem_bready;
  logic [MEM_ID_W-1:0] mem_arid;
  logic [MEM_ADDR_W-1:0] mem_araddr;
  logic [7:0] mem_arlen;
  logic [2:0] mem_arsize;
  logic [1:0] mem_arburst;
  logic mem_arvalid;
  logic mem_rready;
  logic mem_awready;
  logic mem_wready;
  logic [MEM_ID_W-1:0] mem_bid;
  logic [1:0] mem_bresp;
  logic mem_bvalid;
  logic mem_arready;
  logic [MEM_ID_W-1:0] mem_rid;
  logic [MEM_DATA_W-1:0] mem_rdata;
  logic [1:0] mem_rresp;
  logic mem_rlast;
  logic mem_rvalid;
  logic irq;

`ifndef BMT_LOOKASIDE
  // Streams
  logic [STREAM_DATA_W-1:0] rx_tdata;
  logic [STREAM_KEEP_W-1:0] rx_tkeep;
  logic rx_tlast;
  logic [STREAM_USER_W-1:0] rx_tuser;
  logic rx_tvalid;
  logic rx_tready;
  logic [STREAM_DATA_W-1:0] tx_tdata;
  logic [STREAM_KEEP_W-1:0] tx_tkeep;
  logic tx_tlast;
  logic [STREAM_USER_W-1:0] tx_tuser;
  logic tx_tvalid;
  logic tx_tready;
`endif

  // Every valid, ready and the interrupt
`ifdef BMT_LOOKASIDE
  localparam int unsigned CONTROL_W = 11;
  logic [CONTROL_W-1:0] control;
  assign control = {host_awready, host_wready, host_bvalid, host_arready, host_rvalid, mem_awvalid, mem_wvalid,
                    mem_bready, mem_arvalid, mem_rready, irq};
`else
  localparam int unsigned CONTROL_W = 13;
  logic [CONTROL_W-1:0] control;
  assign control = {host_awready, host_wready, host_bvalid, host_arready, host_rvalid, mem_awvalid, mem_wvalid,
                    mem_bready, mem_arvalid, mem_rready, irq, rx_tready, tx_tvalid};
`endif

`ifdef BMT_LOOKASIDE
  bmt_dsp_lookaside u_dut (
`else
  bmt_dsp_inline u_dut (
`endif
    .clk          (clk),
    .rst_n        (rst_n),
    .host_awid    (host_awid),
    .host_awaddr  (host_awaddr),
    .host_awlen   (host_awlen),
    .host_awsize  (host_awsize),
    .host_awburst (host_awburst),
    .host_awvalid (host_awvalid),
    .host_awready (host_awready),
    .host_wdata   (host_wdata),
    .host_wstrb   (host_wstrb),
    .host_wlast   (host_wlast),
    .host_wvalid  (host_wvalid),
    .host_wready  (host_wready),
    .host_bid     (host_bid),
    .host_bresp   (host_bresp),
    .host_bvalid  (host_bvalid),
    .host_bready  (host_bready),
    .host_arid    (host_arid),
    .host_araddr  (host_araddr),
    .host_arlen   (host_arlen),
    .host_arsize  (host_arsize),
    .host_arburst (host_arburst),
    .host_arvalid (host_arvalid),
    .host_arready (host_arready),
    .host_rid     (host_rid),
    .host_rdata   (host_rdata),
    .host_rresp   (host_rresp),
    .host_rlast   (host_rlast),
    .host_rvalid  (host_rvalid),
    .host_rready  (host_rready),
    .mem_awid     (mem_awid),
    .mem_awaddr   (mem_awaddr),
    .mem_awlen    (mem_awlen),
    .mem_awsize   (mem_awsize),
    .mem_awburst  (mem_awburst),
    .mem_awvalid  (mem_awvalid),
    .mem_awready  (mem_awready),
    .mem_wdata    (mem_wdata),
    .mem_wstrb    (mem_wstrb),
    .mem_wlast    (mem_wlast),
    .mem_wvalid   (mem_wvalid),
    .mem_wready   (mem_wready),
    .mem_bid      (mem_bid),
    .mem_bresp    (mem_bresp),
    .mem_bvalid   (mem_bvalid),
    .mem_bready   (mem_bready),
    .mem_arid     (mem_arid),
    .mem_araddr   (mem_araddr),
    .mem_arlen    (mem_arlen),
    .mem_arsize   (mem_arsize),
    .mem_arburst  (mem_arburst),
    .mem_arvalid  (mem_arvalid),
    .mem_arready  (mem_arready),
    .mem_rid      (mem_rid),
    .mem_rdata    (mem_rdata),
    .mem_rresp    (mem_rresp),
    .mem_rlast    (mem_rlast),
    .mem_rvalid   (mem_rvalid),
    .mem_rready   (mem_rready),
`ifndef BMT_LOOKASIDE
    .rx_tdata     (rx_tdata),
    .rx_tkeep     (rx_tkeep),
    .rx_tlast     (rx_tlast),
    .rx_tuser     (rx_tuser),
    .rx_tvalid    (rx_tvalid),
    .rx_tready    (rx_tready),
    .tx_tdata     (tx_tdata),
    .tx_tkeep     (tx_tkeep),
    .tx_tlast     (tx_tlast),
    .tx_tuser     (tx_tuser),
    .tx_tvalid    (tx_tvalid),
    .tx_tready    (tx_tready),
`endif
    .irq          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Set every input idle: no request, every ready set
  task automatic idle_inputs();
    {host_awid, host_awaddr, host_awlen, host_awvalid} = '0;
    {host_wdata, host_wstrb, host_wlast, host_wvalid} = '0;
    {host_arid, host_araddr, host_arlen, host_arvalid} = '0;
    host_awsize = 3'd3;
    host_arsize = 3'd3;
    host_awburst = 2'b01;
    host_arburst = 2'b01;
    host_bready = 1'b1;
    host_rready = 1'b1;
    {mem_awready, mem_wready, mem_arready} = '1;
    {mem_bid, mem_bresp, mem_bvalid} = '0;
    {mem_rid, mem_rdata, mem_rresp, mem_rlast, mem_rvalid} = '0;
`ifndef BMT_LOOKASIDE
    {rx_tdata, rx_tkeep, rx_tlast, rx_tuser, rx_tvalid} = '0;
    tx_tready = 1'b1;
`endif
  endtask
