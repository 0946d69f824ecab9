// DMA write path: data memory reads into write bursts

module bmt_dma_wr
  import bmt_pkg::*;
  import bmt_dma_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input logic clk,
  input logic rst_n,

  // Bursts from the walker
  input  logic       walk_wr_valid,
  input  dma_burst_t walk_wr_burst,
  output logic       wr_walk_ready,

  // Write address, data and response at the port
  input  logic                      axi_wr_id_avail,
  input  logic [   DMA_WR_ID_W-1:0] axi_wr_id_free,
  input  logic                      axi_wr_aw_ready,
  output logic                      wr_axi_aw_valid,
  output logic [   DMA_WR_ID_W-1:0] wr_axi_aw_id,
  output logic [    MEM_ADDR_W-1:0] wr_axi_aw_addr,
  output logic [    DMA_ALEN_W-1:0] wr_axi_aw_len,
  output logic                      wr_axi_w_valid,
  output logic [    MEM_DATA_W-1:0] wr_axi_w_data,
  output logic [DMA_BEAT_BYTES-1:0] wr_axi_w_strb,
  input  logic                      axi_wr_w_ready,
  input  logic                      axi_wr_b_valid,
  input  logic [   DMA_WR_ID_W-1:0] axi_wr_b_id,
  input  logic [               1:0] axi_wr_b_resp,

  // Tag accounting
  input  logic [    DMA_TAGS-1:0] cmd_wr_ordered,
  output logic                    wr_cmd_inc_valid,
  output logic [   DMA_TAG_W-1:0] wr_cmd_inc_tag,
  output logic                    wr_cmd_issued_valid,
  output logic [   DMA_TAG_W-1:0] wr_cmd_issued_tag,
  output logic                    wr_cmd_dec_valid,
  output logic [   DMA_TAG_W-1:0] wr_cmd_dec_tag,
  output logic                    wr_cmd_err_valid,
  output logic [   DMA_TAG_W-1:0] wr_cmd_err_tag,
  output logic [DMA_STATUS_W-1:0] wr_cmd_err_status,
  output logic                    wr_cmd_read_valid,
  output logic [   DMA_TAG_W-1:0] wr_cmd_read_tag,
  output logic [ DMEM_ADDR_W-1:0] wr_cmd_read_lo,
  output logic [    DMA_TAGS-1:0] wr_cmd_reading,

  // Ingress ring bytes not yet written
  input dma_ring_t ring_wr_view,

  // Data memory reads
  output logic                         wr_ldm_valid,
  output ldm_req_t                     wr_ldm_req,
  input  logic                         ldm_wr_ready,
  input  logic                         ldm_wr_rsp_valid,
  input  logic     [DMA_LDM_IDX_W-1:0] ldm_wr_rsp_idx,
  input  logic     [   MEM_DATA_W-1:0] ldm_wr_rsp_data,

  output logic wr_busy
);

  localparam int unsigned QUEUE_W = $clog2(DMA_WR_IDS);

  // Address issue and the bursts waiting for their data
  logic                                           burst_take;
  logic                                           aw_issue;
  logic       [   DMA_WR_IDS-1:0][ DMA_TAG_W-1:0] id_tag_q;
  dma_ctx_t   [   DMA_WR_IDS-1:0]                 queue_q;
  logic       [        QUEUE_W:0]                 queue_wr_q;
  logic       [        QUEUE_W:0]                 queue_rd_q;
  logic                                           queue_valid;
  logic                                           queue_room;
  dma_ctx_t                                       head;

  // Beat reads
  logic       [ DMA_NBYTES_W-1:0]                 head_nbytes;
  logic                                           head_last;
  logic                                           read_valid;
  logic                                           read_take;
  logic                                           ring_wait;

  // Reorder buffer, indexed by data memory tag
  logic       [  DMA_LDM_IDX_W:0]                 rob_wr_q;
  logic       [  DMA_LDM_IDX_W:0]                 rob_rd_q;
  logic       [DMA_LDM_SLOTS-1:0]                 rob_valid_q;
  logic       [   MEM_DATA_W-1:0]                 rob_head_data;
  dma_wbeat_t [DMA_LDM_SLOTS-1:0]                 rob_beat_q;
  logic                                           rob_room;
  dma_wbeat_t                                     rob_head;
  logic                                           w_take;

  // Tags with data memory reads not yet answered
  logic       [   DMA_WR_IDS-1:0]                 queue_live;
  logic       [DMA_LDM_SLOTS-1:0]                 rob_wait_q;
  logic       [DMA_LDM_SLOTS-1:0][ DMA_TAG_W-1:0] rob_tag_q;

  // Issue a burst when the port has a free ID
  assign queue_valid = queue_wr_q != queue_rd_q;
  assign queue_room = (queue_wr_q - queue_rd_q) < (QUEUE_W + 1)'(DMA_WR_IDS);
  assign wr_walk_ready = walk_wr_burst.empty || (axi_wr_aw_ready && axi_wr_id_avail && queue_room);
  assign burst_take = walk_wr_valid && wr_walk_ready;
  assign aw_issue = burst_take && !walk_wr_burst.empty;

  assign wr_axi_aw_valid = aw_issue;
  assign wr_axi_aw_id = axi_wr_id_free;
  assign wr_axi_aw_addr = {walk_wr_burst.host_addr[MEM_ADDR_W-1:DMA_OFF_W], {DMA_OFF_W{1'b0}}};
  assign wr_axi_aw_len = walk_wr_burst.beats_m1;

  assign wr_cmd_inc_valid = aw_issue;
  assign wr_cmd_inc_tag = walk_wr_burst.tag;
  assign wr_cmd_issued_valid = burst_take && walk_wr_burst.cmd_last;
  assign wr_cmd_issued_tag = walk_wr_burst.tag;

  for (genvar id = 0; id < DMA_WR_IDS; id++) begin : g_id
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        id_tag_q[id] <= '0;
      end else if (aw_issue && (axi_wr_id_free == DMA_WR_ID_W'(id))) begin
        id_tag_q[id] <= walk_wr_burst.tag;
      end
    end
  end

  // Queue the burst for its data memory reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
    end else if (aw_issue) begin
      queue_wr_q <= queue_wr_q + 1'b1;
    end
  end

  assign head = queue_q[queue_rd_q[QUEUE_W-1:0]];
  assign head_nbytes = beat_bytes(head.offset, head.left);
  assign head_last = head.left == DMA_BBYTES_W'(head_nbytes);

  for (genvar e = 0; e < DMA_WR_IDS; e++) begin : g_queue
    logic push_here;
    logic advance_here;

    assign push_here = aw_issue && (queue_wr_q[QUEUE_W-1:0] == QUEUE_W'(e));
    assign advance_here = read_take && (queue_rd_q[QUEUE_W-1:0] == QUEUE_W'(e));

    always_ff @(posedge clk) begin
      if (push_here) begin
        queue_q[e].tag <= walk_wr_burst.tag;
        queue_q[e].dmem_addr <= walk_wr_burst.dmem_addr;
        queue_q[e].offset <= walk_wr_burst.host_addr[DMA_OFF_W-1:0];
        queue_q[e].left <= walk_wr_burst.bytes;
      end else if (advance_here) begin
        queue_q[e].dmem_addr <= queue_q[e].dmem_addr + DMEM_ADDR_W'(head_nbytes);
        queue_q[e].offset <= '0;
        queue_q[e].left <= queue_q[e].left - DMA_BBYTES_W'(head_nbytes);
      end
    end
  end

  // Read each beat's bytes once the command is ordered behind older stores and
  // ingress has written every ring byte of the beat
  assign ring_wait = dma_ring_hit(
      ring_wr_view, head.dmem_addr, head_nbytes, DMEM_ADDR_W'(DMEM_BYTES / 2)
  );
  assign rob_room = (rob_wr_q - rob_rd_q) < (DMA_LDM_IDX_W + 1)'(DMA_LDM_SLOTS);
  assign read_valid = queue_valid && cmd_wr_ordered[head.tag] && rob_room && !ring_wait;
  assign read_take = read_valid && ldm_wr_ready;

  assign wr_ldm_valid = read_valid;

  always_comb begin
    wr_ldm_req = '0;
    wr_ldm_req.kind = LDM_BLOCK;
    wr_ldm_req.write = 1'b0;
    wr_ldm_req.addr = head.dmem_addr;
    wr_ldm_req.strb = low_strobes(head_nbytes);
    wr_ldm_req.tag = rob_wr_q[DMA_LDM_IDX_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_rd_q <= '0;
    end else if (read_take && head_last) begin
      queue_rd_q <= queue_rd_q + 1'b1;
    end
  end

  assign wr_cmd_read_valid = read_take;
  assign wr_cmd_read_tag = head.tag;
  assign wr_cmd_read_lo = head.dmem_addr + DMEM_ADDR_W'(head_nbytes);

  // Keep beats in order until the W channel takes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_wr_q <= '0;
    end else if (read_take) begin
      rob_wr_q <= rob_wr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      rob_beat_q[rob_wr_q[DMA_LDM_IDX_W-1:0]] <= '{offset: head.offset, nbytes: head_nbytes};
      rob_tag_q[rob_wr_q[DMA_LDM_IDX_W-1:0]]  <= head.tag;
    end
  end

  for (genvar s = 0; s < DMA_LDM_SLOTS; s++) begin : g_rob
    logic fill_here;
    logic pop_here;

    assign fill_here = ldm_wr_rsp_valid && (ldm_wr_rsp_idx == DMA_LDM_IDX_W'(s));
    assign pop_here  = w_take && (rob_rd_q[DMA_LDM_IDX_W-1:0] == DMA_LDM_IDX_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rob_valid_q[s] <= 1'b0;
      end else if (fill_here || pop_here) begin
        rob_valid_q[s] <= fill_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rob_wait_q[s] <= 1'b0;
      end else if (fill_here) begin
        rob_wait_q[s] <= 1'b0;
      end else if (read_take && (rob_wr_q[DMA_LDM_IDX_W-1:0] == DMA_LDM_IDX_W'(s))) begin
        rob_wait_q[s] <= 1'b1;
      end
    end
  end

  // Keep the beat data in a RAM, its head read a cycle ahead
  bmt_rob_ram #(
    .DEPTH(DMA_LDM_SLOTS),
    .WIDTH(MEM_DATA_W)
  ) u_rob_ram (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_valid  (ldm_wr_rsp_valid),
    .fill_idx    (ldm_wr_rsp_idx),
    .fill_data   (ldm_wr_rsp_data),
    .entry_filled(rob_valid_q),
    .head_idx    (rob_rd_q[DMA_LDM_IDX_W-1:0]),
    .head_pop    (w_take),
    .head_data   (rob_head_data)
  );

  // Place the bytes at their host offset within the beat
  assign rob_head = rob_beat_q[rob_rd_q[DMA_LDM_IDX_W-1:0]];
  assign wr_axi_w_valid = rob_valid_q[rob_rd_q[DMA_LDM_IDX_W-1:0]];
  assign wr_axi_w_data = rob_head_data << (8 * rob_head.offset);
  assign wr_axi_w_strb = low_strobes(rob_head.nbytes) << rob_head.offset;
  assign w_take = wr_axi_w_valid && axi_wr_w_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_rd_q <= '0;
    end else if (w_take) begin
      rob_rd_q <= rob_rd_q + 1'b1;
    end
  end

  // Report the tags whose bursts wait here or whose reads are not yet answered
  for (genvar e = 0; e < DMA_WR_IDS; e++) begin : g_live
    logic [QUEUE_W-1:0] from_head;

    assign from_head = QUEUE_W'(e) - queue_rd_q[QUEUE_W-1:0];
    assign queue_live[e] = (QUEUE_W + 1)'(from_head) < (queue_wr_q - queue_rd_q);
  end

  always_comb begin
    wr_cmd_reading = '0;
    for (int e = 0; e < DMA_WR_IDS; e++) begin
      if (queue_live[e]) begin
        wr_cmd_reading[queue_q[e].tag] = 1'b1;
      end
    end
    for (int s = 0; s < DMA_LDM_SLOTS; s++) begin
      if (rob_wait_q[s]) begin
        wr_cmd_reading[rob_tag_q[s]] = 1'b1;
      end
    end
  end

  // Write responses
  assign wr_cmd_dec_valid = axi_wr_b_valid;
  assign wr_cmd_dec_tag = id_tag_q[axi_wr_b_id];
  assign wr_cmd_err_valid = axi_wr_b_valid && axi_wr_b_resp[1];
  assign wr_cmd_err_tag = id_tag_q[axi_wr_b_id];
  assign wr_cmd_err_status = {axi_wr_b_resp == DMA_RESP_DECERR, axi_wr_b_resp == DMA_RESP_SLVERR};

  assign wr_busy = walk_wr_valid || queue_valid || (rob_wr_q != rob_rd_q);

endmodule
