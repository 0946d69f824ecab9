// Memory master arbiter of the lookaside build

module bmt_mem_arb
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    core_rst_n,

  // Table DMA
  input  logic [MEM_ID_W-1:0]     dma_arb_awid,
  input  logic [MEM_ADDR_W-1:0]   dma_arb_awaddr,
  input  logic [7:0]              dma_arb_awlen,
  input  logic [2:0]              dma_arb_awsize,
  input  logic [1:0]              dma_arb_awburst,
  input  logic                    dma_arb_awvalid,
  output logic                    arb_dma_awready,
  input  logic [MEM_DATA_W-1:0]   dma_arb_wdata,
  input  logic [MEM_DATA_W/8-1:0] dma_arb_wstrb,
  input  logic                    dma_arb_wlast,
  input  logic                    dma_arb_wvalid,
  output logic                    arb_dma_wready,
  output logic [MEM_ID_W-1:0]     arb_dma_bid,
  output logic [1:0]              arb_dma_bresp,
  output logic                    arb_dma_bvalid,
  input  logic                    dma_arb_bready,
  input  logic [MEM_ID_W-1:0]     dma_arb_arid,
  input  logic [MEM_ADDR_W-1:0]   dma_arb_araddr,
  input  logic [7:0]              dma_arb_arlen,
  input  logic [2:0]              dma_arb_arsize,
  input  logic [1:0]              dma_arb_arburst,
  input  logic                    dma_arb_arvalid,
  output logic                    arb_dma_arready,
  output logic [MEM_ID_W-1:0]     arb_dma_rid,
  output logic [1:0]              arb_dma_rresp,
  output logic                    arb_dma_rlast,
  output logic                    arb_dma_rvalid,
  input  logic                    dma_arb_rready,

  // Job DMA
  input  logic                    job_arb_arvalid,
  output logic                    arb_job_arready,
  input  logic [MEM_ID_W-1:0]     job_arb_arid,
  input  logic [MEM_ADDR_W-1:0]   job_arb_araddr,
  input  logic [7:0]              job_arb_arlen,
  output logic                    arb_job_rvalid,
  input  logic                    job_arb_rready,
  input  logic                    job_arb_awvalid,
  output logic                    arb_job_awready,
  input  logic [MEM_ID_W-1:0]     job_arb_awid,
  input  logic [MEM_ADDR_W-1:0]   job_arb_awaddr,
  input  logic [7:0]              job_arb_awlen,
  input  logic [MEM_DATA_W-1:0]   job_arb_wdata,
  input  logic [MEM_DATA_W/8-1:0] job_arb_wstrb,
  input  logic                    job_arb_wlast,
  input  logic                    job_arb_wvalid,
  output logic                    arb_job_wready,
  output logic                    arb_job_bvalid,
  input  logic                    job_arb_bready,

  // Memory master
  output logic [MEM_ID_W-1:0]     mem_awid,
  output logic [MEM_ADDR_W-1:0]   mem_awaddr,
  output logic [7:0]              mem_awlen,
  output logic [2:0]              mem_awsize,
  output logic [1:0]              mem_awburst,
  output logic                    mem_awvalid,
  input  logic                    mem_awready,
  output logic [MEM_DATA_W-1:0]   mem_wdata,
  output logic [MEM_DATA_W/8-1:0] mem_wstrb,
  output logic                    mem_wlast,
  output logic                    mem_wvalid,
  input  logic                    mem_wready,
  input  logic [MEM_ID_W-1:0]     mem_bid,
  input  logic [1:0]              mem_bresp,
  input  logic                    mem_bvalid,
  output logic                    mem_bready,
  output logic [MEM_ID_W-1:0]     mem_arid,
  output logic [MEM_ADDR_W-1:0]   mem_araddr,
  output logic [7:0]              mem_arlen,
  output logic [2:0]              mem_arsize,
  output logic [1:0]              mem_arburst,
  output logic                    mem_arvalid,
  input  logic                    mem_arready,
  input  logic [MEM_ID_W-1:0]     mem_rid,
  input  logic [1:0]              mem_rresp,
  input  logic                    mem_rlast,
  input  logic                    mem_rvalid,
  output logic                    mem_rready
);

  localparam int unsigned READS_MAX = 32;
  localparam int unsigned OUT_W = 7;
  localparam int unsigned WRITES_W = 8;
  localparam int unsigned WROUTE_DEPTH = 16;

  typedef struct packed {
    logic       job;
    logic [7:0] len;
  } wroute_t;

  // Address grants
  logic                  ar_valid;
  logic                  aw_valid;
  logic                  ar_room;
  logic                  aw_room;
  logic                  drain_q;
  logic                  drain;
  logic                  drained;
  logic                  ar_grant_job;
  logic                  ar_grant_dma;
  logic                  aw_grant_job;
  logic                  aw_grant_dma;

  // Write data order
  logic                  wroute_ready;
  logic                  wroute_valid;
  wroute_t               wroute_in;
  wroute_t               wroute_head;
  logic                  wroute_pop;
  logic [7:0]            w_count_q;
  logic                  w_last;
  logic                  w_take;

  // Responses and counts
  logic                  r_job;
  logic                  b_job;
  logic                  r_done;
  logic [OUT_W-1:0]      reads_q;
  logic [WRITES_W-1:0]   writes_q;
  logic                  b_done;
  logic                  arb_unused;
  logic                  up_q;
  logic                  ready_enable;

  // Keep the response channels closed in reset and for the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  assign ready_enable = up_q;

  assign arb_unused = dma_arb_wlast ^ job_arb_wlast;

  // Grant nothing from the first cycle of a core reset until every request on the port is answered
  assign drained = (reads_q == '0) && (writes_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (!core_rst_n || drained) begin
      drain_q <= !core_rst_n;
    end
  end

  assign drain = drain_q || !core_rst_n;

  // Grant reads while fewer than 32 are outstanding
  assign ar_room = (reads_q < OUT_W'(READS_MAX)) && !drain;

  bmt_mem_arb_req u_ar (
    .clk           (clk),
    .rst_n         (rst_n),
    .room          (ar_room),
    .dma_arb_valid (dma_arb_arvalid),
    .arb_dma_ready (arb_dma_arready),
    .dma_arb_id    (dma_arb_arid),
    .dma_arb_addr  (dma_arb_araddr),
    .dma_arb_len   (dma_arb_arlen),
    .dma_arb_size  (dma_arb_arsize),
    .dma_arb_burst (dma_arb_arburst),
    .job_arb_valid (job_arb_arvalid),
    .arb_job_ready (ar_grant_job),
    .job_arb_id    (job_arb_arid),
    .job_arb_addr  (job_arb_araddr),
    .job_arb_len   (job_arb_arlen),
    .arb_mem_valid (ar_valid),
    .mem_arb_ready (mem_arready),
    .arb_mem_id    (mem_arid),
    .arb_mem_addr  (mem_araddr),
    .arb_mem_len   (mem_arlen),
    .arb_mem_size  (mem_arsize),
    .arb_mem_burst (mem_arburst)
  );

  assign arb_job_arready = ar_grant_job;
  assign mem_arvalid = ar_valid;
  assign ar_grant_dma = arb_dma_arready;

  // Grant write addresses while the data order has room
  assign aw_room = wroute_ready && !drain;

  bmt_mem_arb_req u_aw (
    .clk           (clk),
    .rst_n         (rst_n),
    .room          (aw_room),
    .dma_arb_valid (dma_arb_awvalid),
    .arb_dma_ready (arb_dma_awready),
    .dma_arb_id    (dma_arb_awid),
    .dma_arb_addr  (dma_arb_awaddr),
    .dma_arb_len   (dma_arb_awlen),
    .dma_arb_size  (dma_arb_awsize),
    .dma_arb_burst (dma_arb_awburst),
    .job_arb_valid (job_arb_awvalid),
    .arb_job_ready (aw_grant_job),
    .job_arb_id    (job_arb_awid),
    .job_arb_addr  (job_arb_awaddr),
    .job_arb_len   (job_arb_awlen),
    .arb_mem_valid (aw_valid),
    .mem_arb_ready (mem_awready),
    .arb_mem_id    (mem_awid),
    .arb_mem_addr  (mem_awaddr),
    .arb_mem_len   (mem_awlen),
    .arb_mem_size  (mem_awsize),
    .arb_mem_burst (mem_awburst)
  );

  assign arb_job_awready = aw_grant_job;
  assign mem_awvalid = aw_valid;
  assign aw_grant_dma = arb_dma_awready;

  assign wroute_in.job = aw_grant_job;
  assign wroute_in.len = aw_grant_job ? job_arb_awlen : dma_arb_awlen;

  bmt_fifo #(
    .WIDTH ($bits(wroute_t)),
    .DEPTH (WROUTE_DEPTH)
  ) u_wroute_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (aw_grant_job || aw_grant_dma),
    .in_ready  (wroute_ready),
    .in_data   (wroute_in),
    .out_valid (wroute_valid),
    .out_ready (wroute_pop),
    .out_data  (wroute_head)
  );

  // Send write data in address order
  assign w_last = w_count_q == wroute_head.len;

  always_comb begin
    mem_wdata = dma_arb_wdata;
    mem_wstrb = dma_arb_wstrb;
    mem_wvalid = wroute_valid && dma_arb_wvalid;
    if (wroute_head.job) begin
      mem_wdata = job_arb_wdata;
      mem_wstrb = job_arb_wstrb;
      mem_wvalid = wroute_valid && job_arb_wvalid;
    end
  end

  assign mem_wlast = w_last;
  assign arb_dma_wready = wroute_valid && !wroute_head.job && mem_wready;
  assign arb_job_wready = wroute_valid && wroute_head.job && mem_wready;
  assign w_take = mem_wvalid && mem_wready;
  assign wroute_pop = w_take && w_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count_q <= '0;
    end else if (w_take) begin
      w_count_q <= w_last ? '0 : w_count_q + 1'b1;
    end
  end

  // Route responses by ID
  assign r_job = mem_rid >= JOB_ID_FIRST;
  assign b_job = mem_bid >= JOB_ID_FIRST;

  assign arb_dma_rid = mem_rid;
  assign arb_dma_rresp = mem_rresp;
  assign arb_dma_rlast = mem_rlast;
  assign arb_dma_rvalid = mem_rvalid && !r_job;
  assign arb_job_rvalid = mem_rvalid && r_job;
  assign mem_rready = ready_enable && (r_job ? job_arb_rready : dma_arb_rready);

  assign arb_dma_bid = mem_bid;
  assign arb_dma_bresp = mem_bresp;
  assign arb_dma_bvalid = mem_bvalid && !b_job;
  assign arb_job_bvalid = mem_bvalid && b_job;
  assign mem_bready = ready_enable && (b_job ? job_arb_bready : dma_arb_bready);

  // Count requests from their grant until their answers
  assign r_done = mem_rvalid && mem_rready && mem_rlast;
  assign b_done = mem_bvalid && mem_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
      writes_q <= '0;
    end else begin
      reads_q <= reads_q + OUT_W'(ar_grant_job || ar_grant_dma) - OUT_W'(r_done);
      writes_q <= writes_q + WRITES_W'(aw_grant_job || aw_grant_dma) - WRITES_W'(b_done);
    end
  end

endmodule
