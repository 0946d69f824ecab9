// DMA memory master port, kept through a core reset

module bmt_dma_axi
  import bmt_pkg::*;
  import bmt_dma_pkg::*;
#(
  // The memory master arbiter of the lookaside build sits behind this port
  parameter bit DROP_HELD = 1'b0
) (
  input logic clk,
  input logic rst_n,
  input logic core_axi_live,

  // Read path of the core side
  input  logic                   rd_axi_ar_valid,
  input  logic [DMA_RD_ID_W-1:0] rd_axi_ar_id,
  input  logic [ MEM_ADDR_W-1:0] rd_axi_ar_addr,
  input  logic [ DMA_ALEN_W-1:0] rd_axi_ar_len,
  output logic                   axi_rd_ar_ready,
  output logic                   axi_rd_id_avail,
  output logic [DMA_RD_ID_W-1:0] axi_rd_id_free,
  output logic                   axi_rd_r_valid,
  output logic [DMA_RD_ID_W-1:0] axi_rd_r_id,
  output logic [ MEM_DATA_W-1:0] axi_rd_r_data,
  output logic [            1:0] axi_rd_r_resp,
  input  logic                   rd_axi_r_ready,

  // Write path of the core side
  input  logic                      wr_axi_aw_valid,
  input  logic [   DMA_WR_ID_W-1:0] wr_axi_aw_id,
  input  logic [    MEM_ADDR_W-1:0] wr_axi_aw_addr,
  input  logic [    DMA_ALEN_W-1:0] wr_axi_aw_len,
  output logic                      axi_wr_aw_ready,
  output logic                      axi_wr_id_avail,
  output logic [   DMA_WR_ID_W-1:0] axi_wr_id_free,
  input  logic                      wr_axi_w_valid,
  input  logic [    MEM_DATA_W-1:0] wr_axi_w_data,
  input  logic [DMA_BEAT_BYTES-1:0] wr_axi_w_strb,
  output logic                      axi_wr_w_ready,
  output logic                      axi_wr_b_valid,
  output logic [   DMA_WR_ID_W-1:0] axi_wr_b_id,
  output logic [               1:0] axi_wr_b_resp,

  output logic axi_all_flush,

  // Memory master
  output logic [    MEM_ID_W-1:0] mem_awid,
  output logic [  MEM_ADDR_W-1:0] mem_awaddr,
  output logic [             7:0] mem_awlen,
  output logic [             2:0] mem_awsize,
  output logic [             1:0] mem_awburst,
  output logic                    mem_awvalid,
  input  logic                    mem_awready,
  output logic [  MEM_DATA_W-1:0] mem_wdata,
  output logic [MEM_DATA_W/8-1:0] mem_wstrb,
  output logic                    mem_wlast,
  output logic                    mem_wvalid,
  input  logic                    mem_wready,
  input  logic [    MEM_ID_W-1:0] mem_bid,
  input  logic [             1:0] mem_bresp,
  input  logic                    mem_bvalid,
  output logic                    mem_bready,
  output logic [    MEM_ID_W-1:0] mem_arid,
  output logic [  MEM_ADDR_W-1:0] mem_araddr,
  output logic [             7:0] mem_arlen,
  output logic [             2:0] mem_arsize,
  output logic [             1:0] mem_arburst,
  output logic                    mem_arvalid,
  input  logic                    mem_arready,
  input  logic [    MEM_ID_W-1:0] mem_rid,
  input  logic [  MEM_DATA_W-1:0] mem_rdata,
  input  logic [             1:0] mem_rresp,
  input  logic                    mem_rlast,
  input  logic                    mem_rvalid,
  output logic                    mem_rready
);

  logic                   live;
  logic                   flush_q;
  logic                   drain;
  logic                   open;
  logic                   drained;
  logic                   rd_idle;
  logic                   wr_idle;
  logic                   ar_load;
  logic                   aw_load;
  logic                   w_load;
  logic                   ar_drop;
  logic                   aw_drop;
  logic                   r_take;
  logic                   r_done;
  logic                   b_take;
  logic [DMA_WR_ID_W-1:0] b_idx;
  logic                   axi_unused;

  // Hold, drain and answer requests through a core reset as every master of the memory does
  bmt_axi_drain #(
    .WLEN_DEPTH(DMA_WR_IDS),
    .OUT_W     (DMA_RD_ID_W + 2),
    .DROP_HELD (DROP_HELD)
  ) u_drain (
    .clk              (clk),
    .rst_n            (rst_n),
    .core_live        (core_axi_live),
    .core_axi_ar_valid(rd_axi_ar_valid),
    .axi_core_ar_ready(axi_rd_ar_ready),
    .core_axi_ar_id   (MEM_ID_W'(rd_axi_ar_id)),
    .core_axi_ar_addr (rd_axi_ar_addr),
    .core_axi_ar_len  (8'(rd_axi_ar_len)),
    .core_axi_aw_valid(wr_axi_aw_valid),
    .axi_core_aw_ready(axi_wr_aw_ready),
    .core_axi_aw_id   (MEM_ID_W'(DMA_WR_ID_BASE) + MEM_ID_W'(wr_axi_aw_id)),
    .core_axi_aw_addr (wr_axi_aw_addr),
    .core_axi_aw_len  (8'(wr_axi_aw_len)),
    .core_axi_w_valid (wr_axi_w_valid),
    .axi_core_w_ready (axi_wr_w_ready),
    .core_axi_w_data  (wr_axi_w_data),
    .core_axi_w_strb  (wr_axi_w_strb),
    .mem_axi_r_done   (r_done && (mem_rid < MEM_ID_W'(DMA_RD_IDS))),
    .mem_axi_b_done   (b_take),
    .mem_arvalid      (mem_arvalid),
    .mem_arready      (mem_arready),
    .mem_arid         (mem_arid),
    .mem_araddr       (mem_araddr),
    .mem_arlen        (mem_arlen),
    .mem_awvalid      (mem_awvalid),
    .mem_awready      (mem_awready),
    .mem_awid         (mem_awid),
    .mem_awaddr       (mem_awaddr),
    .mem_awlen        (mem_awlen),
    .mem_wvalid       (mem_wvalid),
    .mem_wready       (mem_wready),
    .mem_wdata        (mem_wdata),
    .mem_wstrb        (mem_wstrb),
    .mem_wlast        (mem_wlast),
    .axi_all_live     (live),
    .axi_all_drain_q  (flush_q),
    .axi_all_drain    (drain),
    .axi_all_open     (open),
    .axi_all_ar_load  (ar_load),
    .axi_all_aw_load  (aw_load),
    .axi_all_w_load   (w_load),
    .axi_all_ar_drop  (ar_drop),
    .axi_all_aw_drop  (aw_drop)
  );

  // Count as busy only while a transfer issued before the core reset is still open
  assign drained = rd_idle && wr_idle && !mem_wvalid;
  assign axi_all_flush = flush_q && !drained;

  // Allocate the lowest free read ID
  bmt_dma_idpool #(
    .IDS (DMA_RD_IDS),
    .ID_W(DMA_RD_ID_W)
  ) u_rd_ids (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc_valid (ar_load),
    .alloc_id    (rd_axi_ar_id),
    .free_valid  (r_done && (mem_rid < MEM_ID_W'(DMA_RD_IDS))),
    .free_id     (mem_rid[DMA_RD_ID_W-1:0]),
    .drop_valid  (ar_drop),
    .drop_id     (mem_arid[DMA_RD_ID_W-1:0]),
    .pool_avail  (axi_rd_id_avail),
    .pool_free_id(axi_rd_id_free),
    .pool_empty  (rd_idle)
  );

  // Read data: pass to the core side, or drop while draining
  assign mem_rready = live && (drain || rd_axi_r_ready);
  assign r_take = mem_rvalid && mem_rready;
  assign r_done = r_take && mem_rlast;

  assign axi_rd_r_valid = mem_rvalid && open;
  assign axi_rd_r_id = mem_rid[DMA_RD_ID_W-1:0];
  assign axi_rd_r_data = mem_rdata;
  assign axi_rd_r_resp = mem_rresp;

  // Allocate the lowest free write ID
  bmt_dma_idpool #(
    .IDS (DMA_WR_IDS),
    .ID_W(DMA_WR_ID_W)
  ) u_wr_ids (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc_valid (aw_load),
    .alloc_id    (wr_axi_aw_id),
    .free_valid  (b_take),
    .free_id     (b_idx),
    .drop_valid  (aw_drop),
    .drop_id     (DMA_WR_ID_W'(mem_awid - MEM_ID_W'(DMA_WR_ID_BASE))),
    .pool_avail  (axi_wr_id_avail),
    .pool_free_id(axi_wr_id_free),
    .pool_empty  (wr_idle)
  );

  // Write responses
  assign mem_bready = live;
  assign b_take = mem_bvalid && mem_bready;
  assign b_idx = DMA_WR_ID_W'(mem_bid - MEM_ID_W'(DMA_WR_ID_BASE));
  assign axi_wr_b_valid = mem_bvalid && open;
  assign axi_wr_b_id = b_idx;
  assign axi_wr_b_resp = mem_bresp;

  assign mem_arsize = DMA_AXSIZE;
  assign mem_arburst = DMA_BURST_INCR;
  assign mem_awsize = DMA_AXSIZE;
  assign mem_awburst = DMA_BURST_INCR;
  assign axi_unused = w_load;

endmodule
