// Memory master IDs of the table DMA stay unique while outstanding

module bmt_dma_axi_prop
  import bmt_pkg::*;
  import bmt_dma_pkg::*;
(
  input logic                      clk,
  input logic                      rst_n,
  input logic                      core_axi_live,
  input logic                      rd_axi_ar_valid,
  input logic [   DMA_RD_ID_W-1:0] rd_axi_ar_id,
  input logic [    MEM_ADDR_W-1:0] rd_axi_ar_addr,
  input logic [    DMA_ALEN_W-1:0] rd_axi_ar_len,
  input logic                      rd_axi_r_ready,
  input logic                      wr_axi_aw_valid,
  input logic [   DMA_WR_ID_W-1:0] wr_axi_aw_id,
  input logic [    MEM_ADDR_W-1:0] wr_axi_aw_addr,
  input logic [    DMA_ALEN_W-1:0] wr_axi_aw_len,
  input logic                      wr_axi_w_valid,
  input logic                      mem_awready,
  input logic                      mem_wready,
  input logic [      MEM_ID_W-1:0] mem_bid,
  input logic [               1:0] mem_bresp,
  input logic                      mem_bvalid,
  input logic                      mem_arready,
  input logic [      MEM_ID_W-1:0] mem_rid,
  input logic [               1:0] mem_rresp,
  input logic                      mem_rlast,
  input logic                      mem_rvalid
);

  logic                      ar_ready;
  logic                      rd_id_avail;
  logic [   DMA_RD_ID_W-1:0] rd_id_free;
  logic                      rd_r_valid;
  logic [   DMA_RD_ID_W-1:0] rd_r_id;
  logic [    MEM_DATA_W-1:0] rd_r_data;
  logic [               1:0] rd_r_resp;
  logic                      aw_ready;
  logic                      wr_id_avail;
  logic [   DMA_WR_ID_W-1:0] wr_id_free;
  logic                      w_ready;
  logic                      wr_b_valid;
  logic [   DMA_WR_ID_W-1:0] wr_b_id;
  logic [               1:0] wr_b_resp;
  logic                      flush;
  logic [      MEM_ID_W-1:0] mem_awid;
  logic [    MEM_ADDR_W-1:0] mem_awaddr;
  logic [               7:0] mem_awlen;
  logic [               2:0] mem_awsize;
  logic [               1:0] mem_awburst;
  logic                      mem_awvalid;
  logic [    MEM_DATA_W-1:0] mem_wdata;
  logic [  MEM_DATA_W/8-1:0] mem_wstrb;
  logic                      mem_wlast;
  logic                      mem_wvalid;
  logic                      mem_bready;
  logic [      MEM_ID_W-1:0] mem_arid;
  logic [    MEM_ADDR_W-1:0] mem_araddr;
  logic [               7:0] mem_arlen;
  logic [               2:0] mem_arsize;
  logic [               1:0] mem_arburst;
  logic                      mem_arvalid;
  logic                      mem_rready;

  logic [    DMA_RD_IDS-1:0] reads_open_q;
  logic [    DMA_WR_IDS-1:0] writes_open_q;
  logic                      ar_take;
  logic                      aw_take;
  logic                      r_done;
  logic                      b_take;
  logic [   DMA_WR_ID_W-1:0] b_index;
  logic [   DMA_WR_ID_W-1:0] aw_index;
  logic                      initialized_q;

  initial initialized_q = 1'b0;

  bmt_dma_axi u_axi (
    .clk             (clk),
    .rst_n           (rst_n),
    .core_axi_live   (core_axi_live),
    .rd_axi_ar_valid (rd_axi_ar_valid),
    .rd_axi_ar_id    (rd_axi_ar_id),
    .rd_axi_ar_addr  (rd_axi_ar_addr),
    .rd_axi_ar_len   (rd_axi_ar_len),
    .axi_rd_ar_ready (ar_ready),
    .axi_rd_id_avail (rd_id_avail),
    .axi_rd_id_free  (rd_id_free),
    .axi_rd_r_valid  (rd_r_valid),
    .axi_rd_r_id     (rd_r_id),
    .axi_rd_r_data   (rd_r_data),
    .axi_rd_r_resp   (rd_r_resp),
    .rd_axi_r_ready  (rd_axi_r_ready),
    .wr_axi_aw_valid (wr_axi_aw_valid),
    .wr_axi_aw_id    (wr_axi_aw_id),
    .wr_axi_aw_addr  (wr_axi_aw_addr),
    .wr_axi_aw_len   (wr_axi_aw_len),
    .axi_wr_aw_ready (aw_ready),
    .axi_wr_id_avail (wr_id_avail),
    .axi_wr_id_free  (wr_id_free),
    .wr_axi_w_valid  (wr_axi_w_valid),
    .wr_axi_w_data   ('0),
    .wr_axi_w_strb   ('0),
    .axi_wr_w_ready  (w_ready),
    .axi_wr_b_valid  (wr_b_valid),
    .axi_wr_b_id     (wr_b_id),
    .axi_wr_b_resp   (wr_b_resp),
    .axi_all_flush   (flush),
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
    .mem_bresp       (mem_bresp),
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
    .mem_rdata       ('0),
    .mem_rresp       (mem_rresp),
    .mem_rlast       (mem_rlast),
    .mem_rvalid      (mem_rvalid),
    .mem_rready      (mem_rready)
  );

  assign ar_take = mem_arvalid && mem_arready;
  assign aw_take = mem_awvalid && mem_awready;
  assign r_done = mem_rvalid && mem_rready && mem_rlast;
  assign b_take = mem_bvalid && mem_bready;
  assign b_index = DMA_WR_ID_W'(mem_bid - MEM_ID_W'(DMA_WR_ID_BASE));
  assign aw_index = DMA_WR_ID_W'(mem_awid - MEM_ID_W'(DMA_WR_ID_BASE));

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end
  end

  // Request with the offered ID, as the read and write paths do
  always_comb begin
    if (rd_axi_ar_valid) begin
      assume (rd_id_avail && rd_axi_ar_id == rd_id_free);
    end
    if (wr_axi_aw_valid) begin
      assume (wr_id_avail && wr_axi_aw_id == wr_id_free);
    end
  end

  // Answer only open bursts, as the memory slave does
  always_comb begin
    if (mem_rvalid) begin
      assume (mem_rid < MEM_ID_W'(DMA_RD_IDS) && reads_open_q[mem_rid[DMA_RD_ID_W-1:0]]);
    end
    if (mem_bvalid) begin
      assume (mem_bid >= MEM_ID_W'(DMA_WR_ID_BASE)
              && mem_bid < MEM_ID_W'(DMA_WR_ID_BASE + DMA_WR_IDS)
              && writes_open_q[b_index]);
    end
  end

  // Follow the open bursts of the memory side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q <= '0;
      writes_open_q <= '0;
    end else begin
      if (r_done) begin
        reads_open_q[mem_rid[DMA_RD_ID_W-1:0]] <= 1'b0;
      end
      if (ar_take) begin
        reads_open_q[mem_arid[DMA_RD_ID_W-1:0]] <= 1'b1;
      end
      if (b_take) begin
        writes_open_q[b_index] <= 1'b0;
      end
      if (aw_take) begin
        writes_open_q[aw_index] <= 1'b1;
      end
    end
  end

  // Raise no ID that is still open
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      if (mem_arvalid) begin
        assert (mem_arid < MEM_ID_W'(DMA_RD_IDS));
        assert (!reads_open_q[mem_arid[DMA_RD_ID_W-1:0]]);
      end
      if (mem_awvalid) begin
        assert (mem_awid >= MEM_ID_W'(DMA_WR_ID_BASE)
                && mem_awid < MEM_ID_W'(DMA_WR_ID_BASE + DMA_WR_IDS));
        assert (!writes_open_q[aw_index]);
      end
    end
  end

  // Match the ID pools with the open bursts and the one waiting on each address channel.
  // These strengthen the induction and name the pool flops.
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      assert (u_axi.u_rd_ids.out_q == (reads_open_q
              | (mem_arvalid ? (DMA_RD_IDS'(1) << mem_arid[DMA_RD_ID_W-1:0]) : '0)));
      assert (u_axi.u_wr_ids.out_q == (writes_open_q
              | (mem_awvalid ? (DMA_WR_IDS'(1) << aw_index) : '0)));
    end
  end

endmodule
