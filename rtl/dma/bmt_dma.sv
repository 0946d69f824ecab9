// Table and block DMA on the memory master

module bmt_dma
  import bmt_pkg::*;
  import bmt_dma_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144,
  parameter bit          LOOKASIDE  = 1'b0
) (
  input logic clk,
  input logic rst_n,
  input logic core_rst_n,

  // Commands from slot 1
  input  dma_uop_t             pipe_dma_uop,
  input  logic      [VLEN-1:0] vrf_dma_va,
  input  logic      [VLEN-1:0] vrf_dma_vb,
  input  logic                 pipe_all_commit,
  output logic                 dma_pipe_ready,
  output fault_t               dma_pipe_fault,
  output dma_done_t            dma_pipe_done,
  output logic                 dma_host_err,

  // Data memory window ports: reads of the write path, writes of the read path
  output logic     dma_ldm_req_valid,
  input  logic     ldm_dma_req_ready,
  output ldm_req_t dma_ldm_req,
  input  ldm_rsp_t ldm_dma_rsp,
  output logic     dma_ldm_fill_valid,
  input  logic     ldm_dma_fill_ready,
  output ldm_req_t dma_ldm_fill_req,
  // A write response carries no data
  /* verilator lint_off UNUSEDSIGNAL */
  input  ldm_rsp_t ldm_dma_fill_rsp,
  /* verilator lint_on UNUSEDSIGNAL */

  // Order against the load-store unit
  input  logic                         lsu_dma_pending_valid,
  input  logic          [   SEQ_W-1:0] lsu_dma_pending_seq,
  output engine_range_t [DMA_TAGS-1:0] dma_lsu_unread,

  // Ingress ring, and the age of the oldest data memory read for ring release
  input  ring_state_t             periph_dma_ring,
  output logic                    dma_order_valid,
  output logic        [SEQ_W-1:0] dma_order_seq,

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
  output logic                    mem_rready,

  output logic dma_busy
);

  localparam int unsigned HOST_END_W = MEM_ADDR_W + 2;
  localparam int unsigned DMEM_END_W = XLEN + 1;
  localparam logic [DMEM_ADDR_W-1:0] RING_BASE = DMEM_ADDR_W'(DMEM_BYTES / 2);
  localparam logic [DMEM_ADDR_W-1:0] RING_MASK = RING_BASE - 1'b1;
  localparam int unsigned SPAN_GROUPS = 4;
  localparam int unsigned SPAN_GROUP_LANES = NUM_LANES / SPAN_GROUPS;

  // EX1 stage
  dma_uop_t                                                          uop_ex1;
  logic       [     NUM_LANES-1:0][     LANE_W-1:0]                  va_ex1;
  logic       [     NUM_LANES-1:0][     LANE_W-1:0]                  vb_ex1;
  logic                                                              table_ex1;
  logic       [     NUM_LANES-1:0]                                   lane_active_ex1;
  logic                                                              len_bad_ex1;
  logic                                                              host_bad_ex1;
  logic                                                              dmem_bad_ex1;
  logic       [     NUM_LANES-1:0]                                   lane_host_bad_ex1;
  logic       [     NUM_LANES-1:0]                                   lane_dmem_bad_ex1;
  logic       [    HOST_END_W-1:0]                                   host_end_ex1;
  logic       [    DMEM_END_W-1:0]                                   dmem_end_ex1;
  logic                                                              push_ex1;
  dma_cmd_t                                                          cmd_ex1;
  logic       [     NUM_LANES-1:0][       XLEN-1:0]                  lane_offset_ex1;
  logic       [     NUM_LANES-1:0][DMEM_ADDR_W-1:0]                  lane_dmem_ex1;
  logic       [   DMEM_ADDR_W-1:0]                                   src_lo_ex1;
  logic       [     DMEM_ADDR_W:0]                                   src_hi_ex1;
  logic       [     NUM_LANES-1:0][DMEM_ADDR_W-1:0]                  lane_lo_in_ex1;
  logic       [     NUM_LANES-1:0][DMEM_ADDR_W-1:0]                  lane_hi_in_ex1;
  logic       [   SPAN_GROUPS-1:0][DMEM_ADDR_W-1:0]                  span_lo_ex1;
  logic       [   SPAN_GROUPS-1:0][DMEM_ADDR_W-1:0]                  span_hi_ex1;

  // EX2 stage: source span of a table write
  logic                                                              span_valid_q;
  logic       [     DMA_TAG_W-1:0]                                   span_tag_q;
  logic       [   SPAN_GROUPS-1:0][DMEM_ADDR_W-1:0]                  span_lo_q;
  logic       [   SPAN_GROUPS-1:0][DMEM_ADDR_W-1:0]                  span_hi_q;
  logic       [   DMEM_ADDR_W-1:0]                                   span_lo_ex2;
  logic       [     DMEM_ADDR_W:0]                                   span_hi_ex2;

  // Command table and walkers
  logic                                                              cmd_rdwalk_valid;
  logic       [     DMA_TAG_W-1:0]                                   cmd_rdwalk_tag;
  logic                                                              rdwalk_cmd_pop;
  logic                                                              cmd_wrwalk_valid;
  logic       [     DMA_TAG_W-1:0]                                   cmd_wrwalk_tag;
  logic                                                              wrwalk_cmd_pop;
  dma_cmd_t   [      DMA_TAGS-1:0]                                   cmd_all_cmd;
  logic       [      DMA_TAGS-1:0][  NUM_LANES-1:0][       XLEN-1:0] cmd_all_lane_offset;
  logic       [      DMA_TAGS-1:0][  NUM_LANES-1:0][DMEM_ADDR_W-1:0] cmd_all_lane_dmem;
  logic       [      DMA_TAGS-1:0]                                   cmd_all_ordered;
  logic                                                              cmd_busy;
  logic                                                              walk_rd_valid;
  dma_burst_t                                                        walk_rd_burst;
  logic                                                              rd_walk_ready;
  logic                                                              walk_wr_valid;
  dma_burst_t                                                        walk_wr_burst;
  logic                                                              wr_walk_ready;
  logic                                                              rdwalk_busy;
  logic                                                              wrwalk_busy;

  // Engine events
  logic                                                              rd_cmd_inc_valid;
  logic       [     DMA_TAG_W-1:0]                                   rd_cmd_inc_tag;
  logic       [     DMA_INC_W-1:0]                                   rd_cmd_inc_beats;
  logic                                                              rd_cmd_issued_valid;
  logic       [     DMA_TAG_W-1:0]                                   rd_cmd_issued_tag;
  logic                                                              rd_cmd_dec_valid;
  logic       [     DMA_TAG_W-1:0]                                   rd_cmd_dec_tag;
  logic                                                              rd_cmd_skip_valid;
  logic       [     DMA_TAG_W-1:0]                                   rd_cmd_skip_tag;
  logic                                                              rd_cmd_err_valid;
  logic       [     DMA_TAG_W-1:0]                                   rd_cmd_err_tag;
  logic       [  DMA_STATUS_W-1:0]                                   rd_cmd_err_status;
  logic                                                              wr_cmd_inc_valid;
  logic       [     DMA_TAG_W-1:0]                                   wr_cmd_inc_tag;
  logic                                                              wr_cmd_issued_valid;
  logic       [     DMA_TAG_W-1:0]                                   wr_cmd_issued_tag;
  logic                                                              wr_cmd_dec_valid;
  logic       [     DMA_TAG_W-1:0]                                   wr_cmd_dec_tag;
  logic                                                              wr_cmd_err_valid;
  logic       [     DMA_TAG_W-1:0]                                   wr_cmd_err_tag;
  logic       [  DMA_STATUS_W-1:0]                                   wr_cmd_err_status;
  logic                                                              wr_cmd_read_valid;
  logic       [     DMA_TAG_W-1:0]                                   wr_cmd_read_tag;
  logic       [   DMEM_ADDR_W-1:0]                                   wr_cmd_read_lo;
  logic       [      DMA_TAGS-1:0]                                   wr_cmd_reading;

  // Ingress ring
  logic       [   DMEM_ADDR_W-1:0]                                   ring_length;
  dma_ring_t                                                         ring_view_q;
  logic                                                              rd_busy;
  logic                                                              wr_busy;

  // Data memory port
  logic                                                              rd_ldm_valid;
  ldm_req_t                                                          rd_ldm_req;
  logic                                                              ldm_rd_ready;
  logic                                                              wr_ldm_valid;
  ldm_req_t                                                          wr_ldm_req;
  logic                                                              ldm_wr_ready;
  logic                                                              wr_req_valid_q;
  ldm_req_t                                                          wr_req_q;
  logic                                                              rd_req_valid_q;
  ldm_req_t                                                          rd_req_q;

  // Port
  logic                                                              rd_axi_ar_valid;
  logic       [   DMA_RD_ID_W-1:0]                                   rd_axi_ar_id;
  logic       [    MEM_ADDR_W-1:0]                                   rd_axi_ar_addr;
  logic       [    DMA_ALEN_W-1:0]                                   rd_axi_ar_len;
  logic                                                              axi_rd_ar_ready;
  logic                                                              axi_rd_id_avail;
  logic       [   DMA_RD_ID_W-1:0]                                   axi_rd_id_free;
  logic                                                              axi_rd_r_valid;
  logic       [   DMA_RD_ID_W-1:0]                                   axi_rd_r_id;
  logic       [    MEM_DATA_W-1:0]                                   axi_rd_r_data;
  logic       [               1:0]                                   axi_rd_r_resp;
  logic                                                              rin_ready;
  logic                                                              rd_rin_ready;
  logic                                                              rin_valid_q;
  logic       [   DMA_RD_ID_W-1:0]                                   rin_id_q;
  logic       [    MEM_DATA_W-1:0]                                   rin_data_q;
  logic       [               1:0]                                   rin_resp_q;
  logic                                                              rin_last_q;
  logic                                                              rd_id_avail;
  logic                                                              wr_axi_aw_valid;
  logic       [   DMA_WR_ID_W-1:0]                                   wr_axi_aw_id;
  logic       [    MEM_ADDR_W-1:0]                                   wr_axi_aw_addr;
  logic       [    DMA_ALEN_W-1:0]                                   wr_axi_aw_len;
  logic                                                              axi_wr_aw_ready;
  logic                                                              axi_wr_id_avail;
  logic       [   DMA_WR_ID_W-1:0]                                   axi_wr_id_free;
  logic                                                              wr_axi_w_valid;
  logic       [    MEM_DATA_W-1:0]                                   wr_axi_w_data;
  logic       [DMA_BEAT_BYTES-1:0]                                   wr_axi_w_strb;
  logic                                                              axi_wr_w_ready;
  logic                                                              axi_wr_b_valid;
  logic       [   DMA_WR_ID_W-1:0]                                   axi_wr_b_id;
  logic       [               1:0]                                   axi_wr_b_resp;
  logic                                                              axi_all_flush;
  logic                                                              core_live_q;

  // Smallest or largest of a group of four, pairwise in two levels
  function automatic logic [DMEM_ADDR_W-1:0] group_pick(
      input logic [SPAN_GROUP_LANES-1:0][DMEM_ADDR_W-1:0] values, input logic largest);
    logic [SPAN_GROUP_LANES-1:0][DMEM_ADDR_W-1:0] stage;
    stage = values;
    for (int width = SPAN_GROUP_LANES >> 1; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        stage[i] = ((stage[2*i+1] > stage[2*i]) == largest) ? stage[2*i+1] : stage[2*i];
      end
    end
    return stage[0];
  endfunction

  // Capture the command and its lane operands
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      uop_ex1 <= '0;
    end else begin
      uop_ex1 <= pipe_dma_uop;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_dma_uop.valid && pipe_dma_uop.op[1]) begin
      va_ex1 <= vrf_dma_va;
      vb_ex1 <= vrf_dma_vb;
    end
  end

  // Check length, host range and data memory range
  assign table_ex1 = uop_ex1.op[1];
  assign len_bad_ex1 = uop_ex1.len > XLEN'(DMA_MAX_LEN);
  assign host_end_ex1 = HOST_END_W'(uop_ex1.host_addr) + HOST_END_W'(uop_ex1.len);
  assign host_bad_ex1 = host_end_ex1 > (HOST_END_W'(1) << MEM_ADDR_W);
  assign dmem_end_ex1 = DMEM_END_W'(uop_ex1.dmem_addr) + DMEM_END_W'(uop_ex1.len);
  assign dmem_bad_ex1 = dmem_end_ex1 > DMEM_END_W'(DMEM_BYTES);

  for (genvar i = 0; i < NUM_LANES; i++) begin : g_lane
    logic [HOST_END_W-1:0] lane_host_end;
    logic [DMEM_END_W-1:0] lane_dmem_end;

    assign lane_active_ex1[i] = uop_ex1.exec[i] && uop_ex1.mask[4*i];
    assign lane_host_end = HOST_END_W'(uop_ex1.host_addr) + HOST_END_W'(va_ex1[i])
                         + HOST_END_W'(DMA_ENTRY_BYTES);
    assign lane_dmem_end = DMEM_END_W'(vb_ex1[i]) + DMEM_END_W'(DMA_ENTRY_BYTES);
    assign lane_host_bad_ex1[i] = lane_active_ex1[i]
                                && (lane_host_end > (HOST_END_W'(1) << MEM_ADDR_W));
    assign lane_dmem_bad_ex1[i] = lane_active_ex1[i] && (lane_dmem_end > DMEM_END_W'(DMEM_BYTES));
    assign lane_offset_ex1[i] = va_ex1[i];
    assign lane_dmem_ex1[i] = vb_ex1[i][DMEM_ADDR_W-1:0];
  end

  always_comb begin
    dma_pipe_fault = '{valid: 1'b0, cause: FAULT_NONE};
    if (uop_ex1.valid) begin
      if (table_ex1 ? (lane_host_bad_ex1 != '0) : (len_bad_ex1 || host_bad_ex1)) begin
        dma_pipe_fault = '{valid: 1'b1, cause: FAULT_COMMAND};
      end else if (table_ex1 ? (lane_dmem_bad_ex1 != '0) : dmem_bad_ex1) begin
        dma_pipe_fault = '{valid: 1'b1, cause: FAULT_RANGE};
      end
    end
  end

  // Bound the source of a write command for younger stores. A table command
  // takes the whole of data memory when it is queued, and its lane span one
  // cycle later, because the compare tree over 16 lanes does not fit in EX1.
  always_comb begin
    for (int i = 0; i < NUM_LANES; i++) begin
      lane_lo_in_ex1[i] = lane_active_ex1[i] ? lane_dmem_ex1[i] : '1;
      lane_hi_in_ex1[i] = lane_active_ex1[i] ? lane_dmem_ex1[i] : '0;
    end
  end

  always_comb begin
    if (!table_ex1) begin
      src_lo_ex1 = uop_ex1.dmem_addr[DMEM_ADDR_W-1:0];
      src_hi_ex1 = (DMEM_ADDR_W + 1)'(dmem_end_ex1);
    end else if (lane_active_ex1 == '0) begin
      src_lo_ex1 = '0;
      src_hi_ex1 = '0;
    end else begin
      src_lo_ex1 = '0;
      src_hi_ex1 = (DMEM_ADDR_W + 1)'(DMEM_BYTES);
    end
  end

  // Reduce each group of lanes in EX1
  for (genvar g = 0; g < SPAN_GROUPS; g++) begin : g_span
    assign span_lo_ex1[g] = group_pick(lane_lo_in_ex1[SPAN_GROUP_LANES*g+:SPAN_GROUP_LANES], 1'b0);
    assign span_hi_ex1[g] = group_pick(lane_hi_in_ex1[SPAN_GROUP_LANES*g+:SPAN_GROUP_LANES], 1'b1);
  end

  // Queue a committed command under its tag
  assign push_ex1 = uop_ex1.valid && pipe_all_commit;

  // Finish the span of a table write with active lanes in EX2
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      span_valid_q <= 1'b0;
    end else begin
      span_valid_q <= push_ex1 && (uop_ex1.op == DMA_TABLE_WRITE) && (lane_active_ex1 != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (push_ex1 && (uop_ex1.op == DMA_TABLE_WRITE)) begin
      span_tag_q <= uop_ex1.tag;
      span_lo_q  <= span_lo_ex1;
      span_hi_q  <= span_hi_ex1;
    end
  end

  assign span_lo_ex2 = group_pick(span_lo_q, 1'b0);
  assign span_hi_ex2 = (DMEM_ADDR_W + 1)'(group_pick(
      span_hi_q, 1'b1
  )) + (DMEM_ADDR_W + 1)'(DMA_ENTRY_BYTES);

  always_comb begin
    cmd_ex1 = '0;
    cmd_ex1.op = uop_ex1.op;
    cmd_ex1.host_addr = uop_ex1.host_addr;
    cmd_ex1.dmem_addr = uop_ex1.dmem_addr[DMEM_ADDR_W-1:0];
    cmd_ex1.len = uop_ex1.len[DMA_LEN_W-1:0];
    cmd_ex1.lane_en = table_ex1 ? lane_active_ex1 : '0;
  end

  // The queues hold one entry per tag, and the scoreboard never reissues a pending tag
  assign dma_pipe_ready = 1'b1;

  bmt_dma_cmd u_cmd (
    .clk                  (clk),
    .rst_n                (core_rst_n),
    .ex1_cmd_push         (push_ex1),
    .ex1_cmd_tag          (uop_ex1.tag),
    .ex1_cmd_cmd          (cmd_ex1),
    .ex1_cmd_seq          (uop_ex1.seq),
    .ex1_cmd_lane_offset  (lane_offset_ex1),
    .ex1_cmd_lane_dmem    (lane_dmem_ex1),
    .ex1_cmd_src_lo       (src_lo_ex1),
    .ex1_cmd_src_hi       (src_hi_ex1),
    .ex2_cmd_span_valid   (span_valid_q),
    .ex2_cmd_span_tag     (span_tag_q),
    .ex2_cmd_span_lo      (span_lo_ex2),
    .ex2_cmd_span_hi      (span_hi_ex2),
    .cmd_rdwalk_valid     (cmd_rdwalk_valid),
    .cmd_rdwalk_tag       (cmd_rdwalk_tag),
    .rdwalk_cmd_pop       (rdwalk_cmd_pop),
    .cmd_wrwalk_valid     (cmd_wrwalk_valid),
    .cmd_wrwalk_tag       (cmd_wrwalk_tag),
    .wrwalk_cmd_pop       (wrwalk_cmd_pop),
    .cmd_all_cmd          (cmd_all_cmd),
    .cmd_all_lane_offset  (cmd_all_lane_offset),
    .cmd_all_lane_dmem    (cmd_all_lane_dmem),
    .lsu_dma_pending_valid(lsu_dma_pending_valid),
    .lsu_dma_pending_seq  (lsu_dma_pending_seq),
    .cmd_all_ordered      (cmd_all_ordered),
    .rd_cmd_inc_valid     (rd_cmd_inc_valid),
    .rd_cmd_inc_tag       (rd_cmd_inc_tag),
    .rd_cmd_inc_beats     (rd_cmd_inc_beats),
    .rd_cmd_issued_valid  (rd_cmd_issued_valid),
    .rd_cmd_issued_tag    (rd_cmd_issued_tag),
    .rd_cmd_dec_valid     (rd_cmd_dec_valid),
    .rd_cmd_dec_tag       (rd_cmd_dec_tag),
    .rd_cmd_skip_valid    (rd_cmd_skip_valid),
    .rd_cmd_skip_tag      (rd_cmd_skip_tag),
    .rd_cmd_err_valid     (rd_cmd_err_valid),
    .rd_cmd_err_tag       (rd_cmd_err_tag),
    .rd_cmd_err_status    (rd_cmd_err_status),
    .wr_cmd_inc_valid     (wr_cmd_inc_valid),
    .wr_cmd_inc_tag       (wr_cmd_inc_tag),
    .wr_cmd_issued_valid  (wr_cmd_issued_valid),
    .wr_cmd_issued_tag    (wr_cmd_issued_tag),
    .wr_cmd_dec_valid     (wr_cmd_dec_valid),
    .wr_cmd_dec_tag       (wr_cmd_dec_tag),
    .wr_cmd_err_valid     (wr_cmd_err_valid),
    .wr_cmd_err_tag       (wr_cmd_err_tag),
    .wr_cmd_err_status    (wr_cmd_err_status),
    .wr_cmd_read_valid    (wr_cmd_read_valid),
    .wr_cmd_read_tag      (wr_cmd_read_tag),
    .wr_cmd_read_lo       (wr_cmd_read_lo),
    .wr_cmd_reading       (wr_cmd_reading),
    .cmd_pipe_done        (dma_pipe_done),
    .cmd_host_err         (dma_host_err),
    .cmd_lsu_unread       (dma_lsu_unread),
    .cmd_busy             (cmd_busy),
    .cmd_order_valid      (dma_order_valid),
    .cmd_order_seq        (dma_order_seq)
  );

  bmt_dma_walk u_rdwalk (
    .clk                 (clk),
    .rst_n               (core_rst_n),
    .queue_walk_valid    (cmd_rdwalk_valid),
    .queue_walk_tag      (cmd_rdwalk_tag),
    .walk_queue_pop      (rdwalk_cmd_pop),
    .cmd_walk_cmd        (cmd_all_cmd[cmd_rdwalk_tag]),
    .cmd_walk_lane_offset(cmd_all_lane_offset[cmd_rdwalk_tag]),
    .cmd_walk_lane_dmem  (cmd_all_lane_dmem[cmd_rdwalk_tag]),
    .walk_eng_valid      (walk_rd_valid),
    .walk_eng_burst      (walk_rd_burst),
    .eng_walk_ready      (rd_walk_ready),
    .walk_busy           (rdwalk_busy)
  );

  bmt_dma_walk u_wrwalk (
    .clk                 (clk),
    .rst_n               (core_rst_n),
    .queue_walk_valid    (cmd_wrwalk_valid),
    .queue_walk_tag      (cmd_wrwalk_tag),
    .walk_queue_pop      (wrwalk_cmd_pop),
    .cmd_walk_cmd        (cmd_all_cmd[cmd_wrwalk_tag]),
    .cmd_walk_lane_offset(cmd_all_lane_offset[cmd_wrwalk_tag]),
    .cmd_walk_lane_dmem  (cmd_all_lane_dmem[cmd_wrwalk_tag]),
    .walk_eng_valid      (walk_wr_valid),
    .walk_eng_burst      (walk_wr_burst),
    .eng_walk_ready      (wr_walk_ready),
    .walk_busy           (wrwalk_busy)
  );

  // Register read data before its ID lookup. The port frees an ID with its last
  // beat, so that ID is not handed out again while the beat waits here.
  assign rin_ready = !rin_valid_q || rd_rin_ready;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rin_valid_q <= 1'b0;
    end else if (rin_ready) begin
      rin_valid_q <= axi_rd_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rin_ready && axi_rd_r_valid) begin
      rin_id_q   <= axi_rd_r_id;
      rin_data_q <= axi_rd_r_data;
      rin_resp_q <= axi_rd_r_resp;
      rin_last_q <= mem_rlast;
    end
  end

  assign rd_id_avail = axi_rd_id_avail
                     && !(rin_valid_q && rin_last_q && (axi_rd_id_free == rin_id_q));

  // Register the ring view for both paths. A view one cycle late shows the
  // bytes that ingress has just written as unwritten, which only delays a beat,
  // and the space that a release has just freed as written. No legal command
  // reaches released space, and the release of a frame waits for every older
  // read of it, so the late free end needs no hold.
  assign ring_length = (periph_dma_ring.free_end - periph_dma_ring.wr_ptr) & RING_MASK;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ring_view_q <= '{none: 1'b1, default: '0};
    end else begin
      ring_view_q.none <= !periph_dma_ring.active || (ring_length == '0);
      ring_view_q.base_unwritten <= ((RING_BASE - periph_dma_ring.wr_ptr) & RING_MASK) < ring_length;
      ring_view_q.wr_ptr <= periph_dma_ring.wr_ptr;
      ring_view_q.length <= ring_length;
    end
  end

  bmt_dma_rd #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_rd (
    .clk                (clk),
    .rst_n              (core_rst_n),
    .walk_rd_valid      (walk_rd_valid),
    .walk_rd_burst      (walk_rd_burst),
    .rd_walk_ready      (rd_walk_ready),
    .axi_rd_id_avail    (rd_id_avail),
    .axi_rd_id_free     (axi_rd_id_free),
    .axi_rd_ar_ready    (axi_rd_ar_ready),
    .rd_axi_ar_valid    (rd_axi_ar_valid),
    .rd_axi_ar_id       (rd_axi_ar_id),
    .rd_axi_ar_addr     (rd_axi_ar_addr),
    .rd_axi_ar_len      (rd_axi_ar_len),
    .axi_rd_r_valid     (rin_valid_q),
    .axi_rd_r_id        (rin_id_q),
    .axi_rd_r_data      (rin_data_q),
    .axi_rd_r_resp      (rin_resp_q),
    .rd_axi_r_ready     (rd_rin_ready),
    .cmd_rd_ordered     (cmd_all_ordered),
    .rd_cmd_inc_valid   (rd_cmd_inc_valid),
    .rd_cmd_inc_tag     (rd_cmd_inc_tag),
    .rd_cmd_inc_beats   (rd_cmd_inc_beats),
    .rd_cmd_issued_valid(rd_cmd_issued_valid),
    .rd_cmd_issued_tag  (rd_cmd_issued_tag),
    .rd_cmd_dec_valid   (rd_cmd_dec_valid),
    .rd_cmd_dec_tag     (rd_cmd_dec_tag),
    .rd_cmd_skip_valid  (rd_cmd_skip_valid),
    .rd_cmd_skip_tag    (rd_cmd_skip_tag),
    .rd_cmd_err_valid   (rd_cmd_err_valid),
    .rd_cmd_err_tag     (rd_cmd_err_tag),
    .rd_cmd_err_status  (rd_cmd_err_status),
    .rd_ldm_valid       (rd_ldm_valid),
    .rd_ldm_req         (rd_ldm_req),
    .ldm_rd_ready       (ldm_rd_ready),
    .ldm_rd_rsp_valid   (ldm_dma_fill_rsp.valid),
    .ldm_rd_rsp_idx     (ldm_dma_fill_rsp.tag[DMA_LDM_IDX_W-1:0]),
    .ring_rd_view       (ring_view_q),
    .rd_busy            (rd_busy)
  );

  bmt_dma_wr #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_wr (
    .clk                (clk),
    .rst_n              (core_rst_n),
    .walk_wr_valid      (walk_wr_valid),
    .walk_wr_burst      (walk_wr_burst),
    .wr_walk_ready      (wr_walk_ready),
    .axi_wr_id_avail    (axi_wr_id_avail),
    .axi_wr_id_free     (axi_wr_id_free),
    .axi_wr_aw_ready    (axi_wr_aw_ready),
    .wr_axi_aw_valid    (wr_axi_aw_valid),
    .wr_axi_aw_id       (wr_axi_aw_id),
    .wr_axi_aw_addr     (wr_axi_aw_addr),
    .wr_axi_aw_len      (wr_axi_aw_len),
    .wr_axi_w_valid     (wr_axi_w_valid),
    .wr_axi_w_data      (wr_axi_w_data),
    .wr_axi_w_strb      (wr_axi_w_strb),
    .axi_wr_w_ready     (axi_wr_w_ready),
    .axi_wr_b_valid     (axi_wr_b_valid),
    .axi_wr_b_id        (axi_wr_b_id),
    .axi_wr_b_resp      (axi_wr_b_resp),
    .cmd_wr_ordered     (cmd_all_ordered),
    .wr_cmd_inc_valid   (wr_cmd_inc_valid),
    .wr_cmd_inc_tag     (wr_cmd_inc_tag),
    .wr_cmd_issued_valid(wr_cmd_issued_valid),
    .wr_cmd_issued_tag  (wr_cmd_issued_tag),
    .wr_cmd_dec_valid   (wr_cmd_dec_valid),
    .wr_cmd_dec_tag     (wr_cmd_dec_tag),
    .wr_cmd_err_valid   (wr_cmd_err_valid),
    .wr_cmd_err_tag     (wr_cmd_err_tag),
    .wr_cmd_err_status  (wr_cmd_err_status),
    .wr_cmd_read_valid  (wr_cmd_read_valid),
    .wr_cmd_read_tag    (wr_cmd_read_tag),
    .wr_cmd_read_lo     (wr_cmd_read_lo),
    .wr_cmd_reading     (wr_cmd_reading),
    .ring_wr_view       (ring_view_q),
    .wr_ldm_valid       (wr_ldm_valid),
    .wr_ldm_req         (wr_ldm_req),
    .ldm_wr_ready       (ldm_wr_ready),
    .ldm_wr_rsp_valid   (ldm_dma_rsp.valid),
    .ldm_wr_rsp_idx     (ldm_dma_rsp.tag[DMA_LDM_IDX_W-1:0]),
    .ldm_wr_rsp_data    (ldm_dma_rsp.rdata),
    .wr_busy            (wr_busy)
  );

  // Register each path's request toward its own window port
  assign ldm_wr_ready = !wr_req_valid_q || ldm_dma_req_ready;
  assign ldm_rd_ready = !rd_req_valid_q || ldm_dma_fill_ready;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wr_req_valid_q <= 1'b0;
      rd_req_valid_q <= 1'b0;
    end else begin
      if (ldm_wr_ready) begin
        wr_req_valid_q <= wr_ldm_valid;
      end
      if (ldm_rd_ready) begin
        rd_req_valid_q <= rd_ldm_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_ldm_valid && ldm_wr_ready) begin
      wr_req_q <= wr_ldm_req;
    end
    if (rd_ldm_valid && ldm_rd_ready) begin
      rd_req_q <= rd_ldm_req;
    end
  end

  assign dma_ldm_req_valid = wr_req_valid_q;
  assign dma_ldm_req = wr_req_q;
  assign dma_ldm_fill_valid = rd_req_valid_q;
  assign dma_ldm_fill_req = rd_req_q;

  // Tell the port that the core side is out of reset, one cycle after its release
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_live_q <= 1'b0;
    end else begin
      core_live_q <= 1'b1;
    end
  end

  bmt_dma_axi #(
    .DROP_HELD(LOOKASIDE)
  ) u_axi (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_axi_live  (core_live_q),
    .rd_axi_ar_valid(rd_axi_ar_valid),
    .rd_axi_ar_id   (rd_axi_ar_id),
    .rd_axi_ar_addr (rd_axi_ar_addr),
    .rd_axi_ar_len  (rd_axi_ar_len),
    .axi_rd_ar_ready(axi_rd_ar_ready),
    .axi_rd_id_avail(axi_rd_id_avail),
    .axi_rd_id_free (axi_rd_id_free),
    .axi_rd_r_valid (axi_rd_r_valid),
    .axi_rd_r_id    (axi_rd_r_id),
    .axi_rd_r_data  (axi_rd_r_data),
    .axi_rd_r_resp  (axi_rd_r_resp),
    .rd_axi_r_ready (rin_ready),
    .wr_axi_aw_valid(wr_axi_aw_valid),
    .wr_axi_aw_id   (wr_axi_aw_id),
    .wr_axi_aw_addr (wr_axi_aw_addr),
    .wr_axi_aw_len  (wr_axi_aw_len),
    .axi_wr_aw_ready(axi_wr_aw_ready),
    .axi_wr_id_avail(axi_wr_id_avail),
    .axi_wr_id_free (axi_wr_id_free),
    .wr_axi_w_valid (wr_axi_w_valid),
    .wr_axi_w_data  (wr_axi_w_data),
    .wr_axi_w_strb  (wr_axi_w_strb),
    .axi_wr_w_ready (axi_wr_w_ready),
    .axi_wr_b_valid (axi_wr_b_valid),
    .axi_wr_b_id    (axi_wr_b_id),
    .axi_wr_b_resp  (axi_wr_b_resp),
    .axi_all_flush  (axi_all_flush),
    .mem_awid       (mem_awid),
    .mem_awaddr     (mem_awaddr),
    .mem_awlen      (mem_awlen),
    .mem_awsize     (mem_awsize),
    .mem_awburst    (mem_awburst),
    .mem_awvalid    (mem_awvalid),
    .mem_awready    (mem_awready),
    .mem_wdata      (mem_wdata),
    .mem_wstrb      (mem_wstrb),
    .mem_wlast      (mem_wlast),
    .mem_wvalid     (mem_wvalid),
    .mem_wready     (mem_wready),
    .mem_bid        (mem_bid),
    .mem_bresp      (mem_bresp),
    .mem_bvalid     (mem_bvalid),
    .mem_bready     (mem_bready),
    .mem_arid       (mem_arid),
    .mem_araddr     (mem_araddr),
    .mem_arlen      (mem_arlen),
    .mem_arsize     (mem_arsize),
    .mem_arburst    (mem_arburst),
    .mem_arvalid    (mem_arvalid),
    .mem_arready    (mem_arready),
    .mem_rid        (mem_rid),
    .mem_rdata      (mem_rdata),
    .mem_rresp      (mem_rresp),
    .mem_rlast      (mem_rlast),
    .mem_rvalid     (mem_rvalid),
    .mem_rready     (mem_rready)
  );

  assign dma_busy = uop_ex1.valid || rin_valid_q || cmd_busy || rdwalk_busy || wrwalk_busy || rd_busy || wr_busy
                  || wr_req_valid_q || rd_req_valid_q || axi_all_flush;

endmodule
