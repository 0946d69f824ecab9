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
  output logic                    mem_rready,

  output logic                    arb_all_job_drain
);

  localparam int unsigned READS_MAX = 32;
  localparam int unsigned OUT_W = 7;
  localparam int unsigned WROUTE_DEPTH = 16;
  localparam logic [2:0] BEAT_SIZE = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic       job;
    logic [7:0] len;
  } wroute_t;

  // Read address
  logic                  ar_load;
  logic                  ar_room;
  logic                  ar_grant_job;
  logic                  ar_grant_dma;
  logic                  ar_prefer_job_q;
  logic                  ar_valid_q;
  logic [MEM_ID_W-1:0]   ar_id_q;
  logic [MEM_ADDR_W-1:0] ar_addr_q;
  logic [7:0]            ar_len_q;
  logic [2:0]            ar_size_q;
  logic [1:0]            ar_burst_q;

  // Write address
  logic                  aw_load;
  logic                  aw_grant_job;
  logic                  aw_grant_dma;
  logic                  aw_prefer_job_q;
  logic                  aw_valid_q;
  logic [MEM_ID_W-1:0]   aw_id_q;
  logic [MEM_ADDR_W-1:0] aw_addr_q;
  logic [7:0]            aw_len_q;
  logic [2:0]            aw_size_q;
  logic [1:0]            aw_burst_q;

  // Write data order
  logic                  wroute_ready;
  logic                  wroute_valid;
  wroute_t               wroute_in;
  wroute_t               wroute_head;
  logic                  wroute_pop;
  logic [7:0]            w_count_q;
  logic                  w_orphan;
  logic                  w_last;
  logic                  w_take;

  // Responses and counts
  logic                  r_job;
  logic                  b_job;
  logic                  r_done;
  logic                  r_done_job;
  logic                  b_done_job;
  logic [OUT_W-1:0]      reads_q;
  logic [OUT_W-1:0]      job_reads_q;
  logic [OUT_W-1:0]      job_writes_q;
  logic                  drain_q;
  logic                  drain;
  logic                  arb_unused;

  // Hold job requests from the core reset until every earlier job request is answered
  assign drain = drain_q || !core_rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (!core_rst_n) begin
      drain_q <= 1'b1;
    end else if ((job_reads_q == '0) && (job_writes_q == '0)) begin
      drain_q <= 1'b0;
    end
  end

  assign arb_all_job_drain = drain;
  assign arb_unused = dma_arb_wlast ^ job_arb_wlast;

  // Grant reads in turn while fewer than 32 are outstanding
  assign ar_load = !ar_valid_q || mem_arready;
  assign ar_room = reads_q < OUT_W'(READS_MAX);
  assign ar_grant_job = ar_load && ar_room && job_arb_arvalid && !drain
                        && (!dma_arb_arvalid || ar_prefer_job_q);
  assign ar_grant_dma = ar_load && ar_room && dma_arb_arvalid && !ar_grant_job;
  assign arb_job_arready = ar_grant_job;
  assign arb_dma_arready = ar_grant_dma;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      ar_size_q <= BEAT_SIZE;
      ar_burst_q <= BURST_INCR;
      ar_prefer_job_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= ar_grant_job || ar_grant_dma;
      if (ar_grant_job) begin
        ar_id_q <= job_arb_arid;
        ar_addr_q <= job_arb_araddr;
        ar_len_q <= job_arb_arlen;
        ar_size_q <= BEAT_SIZE;
        ar_burst_q <= BURST_INCR;
        ar_prefer_job_q <= 1'b0;
      end else if (ar_grant_dma) begin
        ar_id_q <= dma_arb_arid;
        ar_addr_q <= dma_arb_araddr;
        ar_len_q <= dma_arb_arlen;
        ar_size_q <= dma_arb_arsize;
        ar_burst_q <= dma_arb_arburst;
        ar_prefer_job_q <= 1'b1;
      end
    end
  end

  assign mem_arvalid = ar_valid_q;
  assign mem_arid = ar_id_q;
  assign mem_araddr = ar_addr_q;
  assign mem_arlen = ar_len_q;
  assign mem_arsize = ar_size_q;
  assign mem_arburst = ar_burst_q;

  // Grant write addresses in turn and note the order of their data
  assign aw_load = !aw_valid_q || mem_awready;
  assign aw_grant_job = aw_load && wroute_ready && job_arb_awvalid && !drain
                        && (!dma_arb_awvalid || aw_prefer_job_q);
  assign aw_grant_dma = aw_load && wroute_ready && dma_arb_awvalid && !aw_grant_job;
  assign arb_job_awready = aw_grant_job;
  assign arb_dma_awready = aw_grant_dma;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
      aw_size_q <= BEAT_SIZE;
      aw_burst_q <= BURST_INCR;
      aw_prefer_job_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= aw_grant_job || aw_grant_dma;
      if (aw_grant_job) begin
        aw_id_q <= job_arb_awid;
        aw_addr_q <= job_arb_awaddr;
        aw_len_q <= job_arb_awlen;
        aw_size_q <= BEAT_SIZE;
        aw_burst_q <= BURST_INCR;
        aw_prefer_job_q <= 1'b0;
      end else if (aw_grant_dma) begin
        aw_id_q <= dma_arb_awid;
        aw_addr_q <= dma_arb_awaddr;
        aw_len_q <= dma_arb_awlen;
        aw_size_q <= dma_arb_awsize;
        aw_burst_q <= dma_arb_awburst;
        aw_prefer_job_q <= 1'b1;
      end
    end
  end

  assign mem_awvalid = aw_valid_q;
  assign mem_awid = aw_id_q;
  assign mem_awaddr = aw_addr_q;
  assign mem_awlen = aw_len_q;
  assign mem_awsize = aw_size_q;
  assign mem_awburst = aw_burst_q;

  assign wroute_in.job = aw_grant_job;
  assign wroute_in.len = aw_grant_job ? job_arb_awlen : dma_arb_awlen;

  bmt_host_fifo #(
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

  // Send write data in address order. A job burst open at a core reset is finished
  // here with zero strobes, because the job DMA has lost its data.
  assign w_orphan = wroute_head.job && drain;
  assign w_last = w_count_q == wroute_head.len;

  always_comb begin
    mem_wdata = dma_arb_wdata;
    mem_wstrb = dma_arb_wstrb;
    mem_wvalid = wroute_valid && dma_arb_wvalid;
    if (w_orphan) begin
      mem_wdata = '0;
      mem_wstrb = '0;
      mem_wvalid = wroute_valid;
    end else if (wroute_head.job) begin
      mem_wdata = job_arb_wdata;
      mem_wstrb = job_arb_wstrb;
      mem_wvalid = wroute_valid && job_arb_wvalid;
    end
  end

  assign mem_wlast = w_last;
  assign arb_dma_wready = wroute_valid && !wroute_head.job && mem_wready;
  assign arb_job_wready = wroute_valid && wroute_head.job && !w_orphan && mem_wready;
  assign w_take = mem_wvalid && mem_wready;
  assign wroute_pop = w_take && w_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count_q <= '0;
    end else if (w_take) begin
      w_count_q <= w_last ? '0 : w_count_q + 1'b1;
    end
  end

  // Route responses by ID; job responses due from before a core reset are dropped here
  assign r_job = mem_rid >= JOB_ID_FIRST;
  assign b_job = mem_bid >= JOB_ID_FIRST;

  assign arb_dma_rid = mem_rid;
  assign arb_dma_rresp = mem_rresp;
  assign arb_dma_rlast = mem_rlast;
  assign arb_dma_rvalid = mem_rvalid && !r_job;
  assign arb_job_rvalid = mem_rvalid && r_job && !drain;
  assign mem_rready = r_job ? (drain || job_arb_rready) : dma_arb_rready;

  assign arb_dma_bid = mem_bid;
  assign arb_dma_bresp = mem_bresp;
  assign arb_dma_bvalid = mem_bvalid && !b_job;
  assign arb_job_bvalid = mem_bvalid && b_job && !drain;
  assign mem_bready = b_job ? (drain || job_arb_bready) : dma_arb_bready;

  // Count outstanding bursts
  assign r_done = mem_rvalid && mem_rready && mem_rlast;
  assign r_done_job = r_done && r_job;
  assign b_done_job = mem_bvalid && mem_bready && b_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
      job_reads_q <= '0;
      job_writes_q <= '0;
    end else begin
      reads_q <= reads_q + OUT_W'(ar_grant_job || ar_grant_dma) - OUT_W'(r_done);
      job_reads_q <= job_reads_q + OUT_W'(ar_grant_job) - OUT_W'(r_done_job);
      job_writes_q <= job_writes_q + OUT_W'(aw_grant_job) - OUT_W'(b_done_job);
    end
  end

endmodule
