// Memory master arbiter keeps IDs unique, 32 reads at most and the port quiet after a core reset

module bmt_mem_arb_prop
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  core_rst_n,
  input logic [MEM_ID_W-1:0]   dma_arb_awid,
  input logic [7:0]            dma_arb_awlen,
  input logic                  dma_arb_awvalid,
  input logic                  dma_arb_wlast,
  input logic                  dma_arb_wvalid,
  input logic                  dma_arb_bready,
  input logic [MEM_ID_W-1:0]   dma_arb_arid,
  input logic [7:0]            dma_arb_arlen,
  input logic                  dma_arb_arvalid,
  input logic                  dma_arb_rready,
  input logic                  job_arb_arvalid,
  input logic [MEM_ID_W-1:0]   job_arb_arid,
  input logic [7:0]            job_arb_arlen,
  input logic                  job_arb_rready,
  input logic                  job_arb_awvalid,
  input logic [MEM_ID_W-1:0]   job_arb_awid,
  input logic [7:0]            job_arb_awlen,
  input logic                  job_arb_wlast,
  input logic                  job_arb_wvalid,
  input logic                  job_arb_bready,
  input logic                  mem_awready,
  input logic                  mem_wready,
  input logic [MEM_ID_W-1:0]   mem_bid,
  input logic                  mem_bvalid,
  input logic                  mem_arready,
  input logic [MEM_ID_W-1:0]   mem_rid,
  input logic                  mem_rlast,
  input logic                  mem_rvalid
);

  localparam int unsigned IDS = 2 ** MEM_ID_W;
  localparam int unsigned READS_MAX = 32;

  logic                    dma_awready;
  logic                    dma_wready;
  logic [MEM_ID_W-1:0]     dma_bid;
  logic [1:0]              dma_bresp;
  logic                    dma_bvalid;
  logic                    dma_arready;
  logic [MEM_ID_W-1:0]     dma_rid;
  logic [1:0]              dma_rresp;
  logic                    dma_rlast;
  logic                    dma_rvalid;
  logic                    job_arready;
  logic                    job_rvalid;
  logic                    job_awready;
  logic                    job_wready;
  logic                    job_bvalid;
  logic [MEM_ID_W-1:0]     mem_awid;
  logic [MEM_ADDR_W-1:0]   mem_awaddr;
  logic [7:0]              mem_awlen;
  logic [2:0]              mem_awsize;
  logic [1:0]              mem_awburst;
  logic                    mem_awvalid;
  logic [MEM_DATA_W-1:0]   mem_wdata;
  logic [MEM_DATA_W/8-1:0] mem_wstrb;
  logic                    mem_wlast;
  logic                    mem_wvalid;
  logic                    mem_bready;
  logic [MEM_ID_W-1:0]     mem_arid;
  logic [MEM_ADDR_W-1:0]   mem_araddr;
  logic [7:0]              mem_arlen;
  logic [2:0]              mem_arsize;
  logic [1:0]              mem_arburst;
  logic                    mem_arvalid;
  logic                    mem_rready;

  logic [IDS-1:0]          asked_reads_q;
  logic [IDS-1:0]          asked_writes_q;
  logic [IDS-1:0]          open_reads_q;
  logic [IDS-1:0]          open_writes_q;
  logic [6:0]              reads_q;
  logic                    quiet_q;
  logic                    ar_held_q;
  logic                    aw_held_q;
  logic                    ar_take;
  logic                    aw_take;
  logic                    r_done;
  logic                    b_take;
  logic                    initialized_q;

  initial initialized_q = 1'b0;

  bmt_mem_arb u_arb (
    .clk             (clk),
    .rst_n           (rst_n),
    .core_rst_n      (core_rst_n),
    .dma_arb_awid    (dma_arb_awid),
    .dma_arb_awaddr  ('0),
    .dma_arb_awlen   (dma_arb_awlen),
    .dma_arb_awsize  (3'd6),
    .dma_arb_awburst (2'b01),
    .dma_arb_awvalid (dma_arb_awvalid),
    .arb_dma_awready (dma_awready),
    .dma_arb_wdata   ('0),
    .dma_arb_wstrb   ('0),
    .dma_arb_wlast   (dma_arb_wlast),
    .dma_arb_wvalid  (dma_arb_wvalid),
    .arb_dma_wready  (dma_wready),
    .arb_dma_bid     (dma_bid),
    .arb_dma_bresp   (dma_bresp),
    .arb_dma_bvalid  (dma_bvalid),
    .dma_arb_bready  (dma_arb_bready),
    .dma_arb_arid    (dma_arb_arid),
    .dma_arb_araddr  ('0),
    .dma_arb_arlen   (dma_arb_arlen),
    .dma_arb_arsize  (3'd6),
    .dma_arb_arburst (2'b01),
    .dma_arb_arvalid (dma_arb_arvalid),
    .arb_dma_arready (dma_arready),
    .arb_dma_rid     (dma_rid),
    .arb_dma_rresp   (dma_rresp),
    .arb_dma_rlast   (dma_rlast),
    .arb_dma_rvalid  (dma_rvalid),
    .dma_arb_rready  (dma_arb_rready),
    .job_arb_arvalid (job_arb_arvalid),
    .arb_job_arready (job_arready),
    .job_arb_arid    (job_arb_arid),
    .job_arb_araddr  ('0),
    .job_arb_arlen   (job_arb_arlen),
    .arb_job_rvalid  (job_rvalid),
    .job_arb_rready  (job_arb_rready),
    .job_arb_awvalid (job_arb_awvalid),
    .arb_job_awready (job_awready),
    .job_arb_awid    (job_arb_awid),
    .job_arb_awaddr  ('0),
    .job_arb_awlen   (job_arb_awlen),
    .job_arb_wdata   ('0),
    .job_arb_wstrb   ('0),
    .job_arb_wlast   (job_arb_wlast),
    .job_arb_wvalid  (job_arb_wvalid),
    .arb_job_wready  (job_wready),
    .arb_job_bvalid  (job_bvalid),
    .job_arb_bready  (job_arb_bready),
    .mem_awid        (mem_awid),
    .mem_awaddr      (mem_awaddr),
    .mem_awlen       (mem_awlen),
    .mem_awsize      (mem_awsize),
    .mem_awburst     (mem_awburst),
    .mem_awvalid     (mem_awvalid),
    .mem_awready     (mem_awready),
    .mem_wdata       (mem_wdata),
    .mem_wstrb       (mem_wstrb),
    .mem_wlast       (mem_wlast),
    .mem_wvalid      (mem_wvalid),
    .mem_wready      (mem_wready),
    .mem_bid         (mem_bid),
    .mem_bresp       (2'b00),
    .mem_bvalid      (mem_bvalid),
    .mem_bready      (mem_bready),
    .mem_arid        (mem_arid),
    .mem_araddr      (mem_araddr),
    .mem_arlen       (mem_arlen),
    .mem_arsize      (mem_arsize),
    .mem_arburst     (mem_arburst),
    .mem_arvalid     (mem_arvalid),
    .mem_arready     (mem_arready),
    .mem_rid         (mem_rid),
    .mem_rresp       (2'b00),
    .mem_rlast       (mem_rlast),
    .mem_rvalid      (mem_rvalid),
    .mem_rready      (mem_rready)
  );

  assign ar_take = mem_arvalid && mem_arready;
  assign aw_take = mem_awvalid && mem_awready;
  assign r_done = mem_rvalid && mem_rready && mem_rlast;
  assign b_take = mem_bvalid && mem_bready;

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end
  end

  // Each requester keeps to its own IDs and reuses none of them while it is open
  always_comb begin
    if (dma_arb_arvalid) begin
      assume (dma_arb_arid < 6'd32 && !asked_reads_q[dma_arb_arid]);
    end
    if (dma_arb_awvalid) begin
      assume (dma_arb_awid >= 6'd32 && dma_arb_awid < JOB_ID_FIRST && !asked_writes_q[dma_arb_awid]);
    end
    if (job_arb_arvalid) begin
      assume (job_arb_arid >= JOB_ID_FIRST && !asked_reads_q[job_arb_arid]);
    end
    if (job_arb_awvalid) begin
      assume (job_arb_awid >= JOB_ID_FIRST && !asked_writes_q[job_arb_awid]);
    end
  end

  // Answer only open bursts, as the memory slave does
  always_comb begin
    if (mem_rvalid) begin
      assume (open_reads_q[mem_rid]);
    end
    if (mem_bvalid) begin
      assume (open_writes_q[mem_bid]);
    end
  end

  // Follow IDs from the requester's grant and from the memory's handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_reads_q <= '0;
      asked_writes_q <= '0;
      open_reads_q <= '0;
      open_writes_q <= '0;
      reads_q <= '0;
    end else begin
      if (r_done) begin
        asked_reads_q[mem_rid] <= 1'b0;
        open_reads_q[mem_rid] <= 1'b0;
      end
      if (b_take) begin
        asked_writes_q[mem_bid] <= 1'b0;
        open_writes_q[mem_bid] <= 1'b0;
      end
      if (dma_arb_arvalid && dma_arready) begin
        asked_reads_q[dma_arb_arid] <= 1'b1;
      end
      if (job_arb_arvalid && job_arready) begin
        asked_reads_q[job_arb_arid] <= 1'b1;
      end
      if (dma_arb_awvalid && dma_awready) begin
        asked_writes_q[dma_arb_awid] <= 1'b1;
      end
      if (job_arb_awvalid && job_awready) begin
        asked_writes_q[job_arb_awid] <= 1'b1;
      end
      if (ar_take) begin
        open_reads_q[mem_arid] <= 1'b1;
      end
      if (aw_take) begin
        open_writes_q[mem_awid] <= 1'b1;
      end
      reads_q <= reads_q + 7'(ar_take) - 7'(r_done);
    end
  end

  // Follow the core reset until the port has answered every request seen before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 1'b0;
      ar_held_q <= 1'b0;
      aw_held_q <= 1'b0;
    end else begin
      if (!core_rst_n) begin
        quiet_q <= 1'b1;
      end else if ((open_reads_q == '0) && (open_writes_q == '0) && !mem_arvalid && !mem_awvalid) begin
        quiet_q <= 1'b0;
      end
      ar_held_q <= mem_arvalid && !mem_arready;
      aw_held_q <= mem_awvalid && !mem_awready;
    end
  end

  // Raise no request on the port after the first cycle of a core reset until then
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n && quiet_q) begin
      assert (!mem_arvalid || ar_held_q);
      assert (!mem_awvalid || aw_held_q);
    end
  end

  // Raise no open ID, and hold 32 reads at most, the one waiting on AR included
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      if (mem_arvalid) begin
        assert (!open_reads_q[mem_arid]);
      end
      if (mem_awvalid) begin
        assert (!open_writes_q[mem_awid]);
      end
      assert (reads_q + 7'(mem_arvalid) <= 7'(READS_MAX));
    end
  end

  // Match what the requesters were granted with what the memory holds and the address
  // registers. These strengthen the induction; the last one names the arbiter's count.
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      assert (asked_reads_q == (open_reads_q | (mem_arvalid ? (IDS'(1) << mem_arid) : '0)));
      assert (asked_writes_q == (open_writes_q | (mem_awvalid ? (IDS'(1) << mem_awid) : '0)));
      assert (reads_q == 7'($countones(open_reads_q)));
      assert (u_arb.reads_q == reads_q + 7'(mem_arvalid));
      assert (u_arb.writes_q == 8'($countones(open_writes_q)) + 8'(mem_awvalid));
      assert (u_arb.drain_q == quiet_q);
    end
  end

endmodule
