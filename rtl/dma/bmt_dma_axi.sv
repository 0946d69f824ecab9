// DMA memory master port, kept through a core reset

module bmt_dma_axi
  import bmt_pkg::*;
  import bmt_dma_pkg::*;
(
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

  localparam int unsigned LENQ_W = $clog2(DMA_WR_IDS);

  logic                                      live_q;
  logic                                      flush_q;
  logic                                      drain;
  logic                                      open;
  logic                                      drained;

  // Read side
  logic                                      rd_idle;
  logic                                      arvalid_q;
  logic [   DMA_RD_ID_W-1:0]                 arid_q;
  logic [    MEM_ADDR_W-1:0]                 araddr_q;
  logic [    DMA_ALEN_W-1:0]                 arlen_q;
  logic                                      ar_load;
  logic                                      r_take;
  logic                                      r_done;

  // Write side
  logic                                      wr_idle;
  logic                                      awvalid_q;
  logic [   DMA_WR_ID_W-1:0]                 awid_q;
  logic [    MEM_ADDR_W-1:0]                 awaddr_q;
  logic [    DMA_ALEN_W-1:0]                 awlen_q;
  logic                                      aw_load;
  logic [    DMA_WR_IDS-1:0][DMA_ALEN_W-1:0] lenq_q;
  logic [          LENQ_W:0]                 lenq_wr_q;
  logic [          LENQ_W:0]                 lenq_rd_q;
  logic                                      lenq_valid;
  logic [    DMA_ALEN_W-1:0]                 lenq_head;
  logic [    DMA_ALEN_W-1:0]                 wbeat_q;
  logic                                      wvalid_q;
  logic [    MEM_DATA_W-1:0]                 wdata_q;
  logic [DMA_BEAT_BYTES-1:0]                 wstrb_q;
  logic                                      wlast_q;
  logic                                      w_free;
  logic                                      w_load;
  logic                                      w_load_last;
  logic                                      b_take;
  logic [   DMA_WR_ID_W-1:0]                 b_idx;

  // Take no transfer in the cycle after reset, and gate with the raw reset before any edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Drain what was issued before a core reset, and issue nothing new meanwhile
  assign drained = rd_idle && wr_idle && !lenq_valid && !wvalid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else if (!core_axi_live || drained) begin
      flush_q <= !core_axi_live;
    end
  end

  assign drain = flush_q || !core_axi_live;
  assign open = live_q && rst_n && !drain;
  // Count as busy only while a transfer issued before the core reset is still open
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
      .pool_avail  (axi_rd_id_avail),
      .pool_free_id(axi_rd_id_free),
      .pool_empty  (rd_idle)
  );
  assign axi_rd_ar_ready = open && (!arvalid_q || mem_arready);
  assign ar_load = rd_axi_ar_valid && axi_rd_ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (ar_load || mem_arready) begin
      arvalid_q <= ar_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arid_q   <= '0;
      araddr_q <= '0;
      arlen_q  <= '0;
    end else if (ar_load) begin
      arid_q   <= rd_axi_ar_id;
      araddr_q <= rd_axi_ar_addr;
      arlen_q  <= rd_axi_ar_len;
    end
  end

  // Read data: pass to the core side, or drop while draining
  assign mem_rready = live_q && rst_n && (drain || rd_axi_r_ready);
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
      .pool_avail  (axi_wr_id_avail),
      .pool_free_id(axi_wr_id_free),
      .pool_empty  (wr_idle)
  );
  assign axi_wr_aw_ready = open && (!awvalid_q || mem_awready);
  assign aw_load = wr_axi_aw_valid && axi_wr_aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (aw_load || mem_awready) begin
      awvalid_q <= aw_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awid_q   <= '0;
      awaddr_q <= '0;
      awlen_q  <= '0;
    end else if (aw_load) begin
      awid_q   <= wr_axi_aw_id;
      awaddr_q <= wr_axi_aw_addr;
      awlen_q  <= wr_axi_aw_len;
    end
  end

  // Write responses
  assign mem_bready = live_q && rst_n;
  assign b_take = mem_bvalid && mem_bready;
  assign b_idx = DMA_WR_ID_W'(mem_bid - MEM_ID_W'(DMA_WR_ID_BASE));
  assign axi_wr_b_valid = mem_bvalid && open;
  assign axi_wr_b_id = b_idx;
  assign axi_wr_b_resp = mem_bresp;

  // Beats owed to issued write addresses, in order
  assign lenq_valid = lenq_wr_q != lenq_rd_q;
  assign lenq_head = lenq_q[lenq_rd_q[LENQ_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lenq_wr_q <= '0;
    end else if (aw_load) begin
      lenq_wr_q <= lenq_wr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      lenq_q[lenq_wr_q[LENQ_W-1:0]] <= wr_axi_aw_len;
    end
  end

  // Send the core's beats, or zero-strobe beats for every owed beat while draining
  assign w_free = !wvalid_q || mem_wready;
  assign axi_wr_w_ready = open && lenq_valid && w_free;
  assign w_load = live_q && rst_n && lenq_valid && w_free && (drain || wr_axi_w_valid);
  assign w_load_last = w_load && (wbeat_q == lenq_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lenq_rd_q <= '0;
      wbeat_q   <= '0;
    end else if (w_load) begin
      lenq_rd_q <= w_load_last ? lenq_rd_q + 1'b1 : lenq_rd_q;
      wbeat_q   <= w_load_last ? '0 : wbeat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
    end else if (w_load || mem_wready) begin
      wvalid_q <= w_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdata_q <= '0;
      wstrb_q <= '0;
      wlast_q <= 1'b0;
    end else if (w_load) begin
      wdata_q <= drain ? '0 : wr_axi_w_data;
      wstrb_q <= drain ? '0 : wr_axi_w_strb;
      wlast_q <= w_load_last;
    end
  end

  // Drive the master from flops
  assign mem_arvalid = arvalid_q && rst_n;
  assign mem_arid = MEM_ID_W'(arid_q);
  assign mem_araddr = araddr_q;
  assign mem_arlen = 8'(arlen_q);
  assign mem_arsize = DMA_AXSIZE;
  assign mem_arburst = DMA_BURST_INCR;
  assign mem_awvalid = awvalid_q && rst_n;
  assign mem_awid = MEM_ID_W'(DMA_WR_ID_BASE) + MEM_ID_W'(awid_q);
  assign mem_awaddr = awaddr_q;
  assign mem_awlen = 8'(awlen_q);
  assign mem_awsize = DMA_AXSIZE;
  assign mem_awburst = DMA_BURST_INCR;
  assign mem_wvalid = wvalid_q && rst_n;
  assign mem_wdata = wdata_q;
  assign mem_wstrb = wstrb_q;
  assign mem_wlast = wlast_q;

endmodule
