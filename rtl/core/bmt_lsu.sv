// Load-store unit, slot 1

module bmt_lsu
  import bmt_pkg::*;
  import bmt_lsu_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input logic clk,
  input logic rst_n,

  input  lsu_uop_t            pipe_lsu_uop,
  input  logic     [VLEN-1:0] vrf_lsu_vs,
  input  logic     [VLEN-1:0] vrf_lsu_vb,
  input  logic                pipe_all_commit,
  output logic                lsu_pipe_ready,
  output fault_t              lsu_pipe_fault,
  output logic                lsu_pipe_store_pending,

  output sreg_wr_t lsu_pipe_sreg_wr,
  output vreg_wr_t lsu_vrf_wr,

  output logic     lsu_ldm_req_valid,
  input  logic     ldm_lsu_req_ready,
  output ldm_req_t lsu_ldm_req,
  input  ldm_rsp_t ldm_lsu_rsp,

  // Ordering against the CRC reader
  output logic                      lsu_ccu_pending_valid,
  output logic          [SEQ_W-1:0] lsu_ccu_pending_seq,
  input  engine_range_t [      3:0] ccu_lsu_unread,
  input  engine_range_t [DMA_TAGS-1:0] dma_lsu_unread,
  input  ring_state_t               periph_lsu_ring,

  // Packet queue instructions
  output logic                  lsu_pkt_cmd_valid,
  input  logic                  pkt_lsu_cmd_ready,
  output pktq_cmd_t             lsu_pkt_cmd,
  input  pktq_rsp_t             pkt_lsu_rsp,
  output logic                  lsu_guard_pkt_valid,
  output logic      [SEQ_W-1:0] lsu_guard_pkt_seq,

  // Oldest access not yet performed
  output logic             lsu_core_perform_valid,
  output logic [SEQ_W-1:0] lsu_core_perform_seq,

  output logic lsu_busy
);

  localparam int unsigned UOP_PAYLOAD_W = $bits(lsu_uop_t) - 1;

  logic                                valid_ex1;
  logic          [  UOP_PAYLOAD_W-1:0] payload_ex1;
  lsu_uop_t                            uop_ex1;
  logic          [           VLEN-1:0] vs_ex1;
  logic          [           VLEN-1:0] vb_ex1;
  fault_t                              fault_ex1;
  logic                                access_ex1;
  logic                                store_ex1;
  logic                                enqueue_ex1;
  lsu_entry_t                          entry_ex1;
  logic                                push_ex1;

  logic          [LSU_QUEUE_CNT_W-1:0] queue_count;
  logic                                queue_busy;
  logic                                alloc_valid;
  logic          [      LDM_TAG_W-1:0] alloc_tag;
  lsu_tag_info_t                       alloc_info;
  logic                                local_valid;
  logic          [                4:0] local_dst;

  logic                                store_done;
  logic                                return_busy;
  logic          [LSU_STORE_CNT_W-1:0] store_count_q;

  logic                                pktq_ex1;
  lsu_pktq_t                           pktq_entry_ex1;
  logic                                pktq_push_ex1;
  logic          [ LSU_PKTQ_CNT_W-1:0] pktq_count;
  logic                                pktq_wr_valid;
  logic                                pktq_wr_ready;
  logic          [                4:0] pktq_wr_dst;
  logic          [         VBYTES-1:0] pktq_wr_byte_en;
  logic          [           VLEN-1:0] pktq_wr_data;
  logic                                pktq_busy;

  // Capture the issuing uop and its vector operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_ex1 <= 1'b0;
    end else begin
      valid_ex1 <= pipe_lsu_uop.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_lsu_uop.valid) begin
      payload_ex1 <= pipe_lsu_uop[UOP_PAYLOAD_W-1:0];
      vs_ex1 <= vrf_lsu_vs;
      vb_ex1 <= vrf_lsu_vb;
    end
  end

  assign uop_ex1 = {valid_ex1, payload_ex1};

  // Address generation and checks in EX1
  bmt_lsu_agen #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_agen (
    .uop_ex1    (uop_ex1),
    .vs_ex1     (vs_ex1),
    .vb_ex1     (vb_ex1),
    .fault_ex1  (fault_ex1),
    .access_ex1 (access_ex1),
    .store_ex1  (store_ex1),
    .enqueue_ex1(enqueue_ex1),
    .entry_ex1  (entry_ex1)
  );

  assign lsu_pipe_fault = fault_ex1;
  assign push_ex1 = enqueue_ex1 & pipe_all_commit;

  // Room for the uop in EX1 and the one issuing now, in both queues
  assign lsu_pipe_ready = ((LSU_QUEUE_CNT_W'(valid_ex1) + queue_count) < LSU_QUEUE_CNT_W'(LSU_QUEUE_DEPTH))
                        && ((LSU_PKTQ_CNT_W'(valid_ex1) + pktq_count) < LSU_PKTQ_CNT_W'(LSU_PKTQ_DEPTH));

  // Packet queue instruction in EX1, one frame per active lane
  assign pktq_ex1 = valid_ex1 && (6'(uop_ex1.op) >= OP1_RXPOP) && (6'(uop_ex1.op) <= OP1_TXPUSH);
  assign pktq_push_ex1 = pktq_ex1 && pipe_all_commit;

  always_comb begin
    pktq_entry_ex1.op = pktq_op_e'(uop_ex1.op[2:0]);
    pktq_entry_ex1.high = (6'(uop_ex1.op) == OP1_RXMETA) && uop_ex1.offset[0];
    pktq_entry_ex1.seq = uop_ex1.seq;
    pktq_entry_ex1.dst = uop_ex1.dst;
    for (int i = 0; i < NUM_LANES; i++) begin
      pktq_entry_ex1.lane_en[i] = uop_ex1.mask[4*i] && uop_ex1.exec[i];
    end
    pktq_entry_ex1.word_a = vs_ex1;
    pktq_entry_ex1.word_b = vb_ex1;
  end

  bmt_lsu_pktq u_pktq (
    .clk         (clk),
    .rst_n       (rst_n),
    .write_ex1   (pktq_ex1),
    .push_ex1    (pktq_push_ex1),
    .entry_ex1   (pktq_entry_ex1),
    .cmd_valid   (lsu_pkt_cmd_valid),
    .cmd_ready   (pkt_lsu_cmd_ready),
    .cmd         (lsu_pkt_cmd),
    .rsp         (pkt_lsu_rsp),
    .wr_valid    (pktq_wr_valid),
    .wr_ready    (pktq_wr_ready),
    .wr_dst      (pktq_wr_dst),
    .wr_byte_en  (pktq_wr_byte_en),
    .wr_data     (pktq_wr_data),
    .count       (pktq_count),
    .oldest_valid(lsu_guard_pkt_valid),
    .oldest_seq  (lsu_guard_pkt_seq),
    .busy        (pktq_busy)
  );

  bmt_lsu_queue #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_queue (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_ex1    (access_ex1),
    .push_ex1     (push_ex1),
    .entry_ex1    (entry_ex1),
    .ring         (periph_lsu_ring),
    .unread       (ccu_lsu_unread),
    .dma_unread   (dma_lsu_unread),
    .req_valid    (lsu_ldm_req_valid),
    .req_ready    (ldm_lsu_req_ready),
    .req          (lsu_ldm_req),
    .rsp_valid    (ldm_lsu_rsp.valid),
    .rsp_tag      (ldm_lsu_rsp.tag),
    .alloc_valid  (alloc_valid),
    .alloc_tag    (alloc_tag),
    .alloc_info   (alloc_info),
    .local_valid  (local_valid),
    .local_dst    (local_dst),
    .count        (queue_count),
    .pending_valid(lsu_ccu_pending_valid),
    .pending_seq  (lsu_ccu_pending_seq),
    .perform_valid(lsu_core_perform_valid),
    .perform_seq  (lsu_core_perform_seq),
    .busy         (queue_busy)
  );

  bmt_lsu_return u_return (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_tag  (alloc_tag),
    .alloc_info (alloc_info),
    .local_valid(local_valid),
    .local_dst  (local_dst),
    .rsp        (ldm_lsu_rsp),
    .pktq_valid  (pktq_wr_valid),
    .pktq_ready  (pktq_wr_ready),
    .pktq_dst    (pktq_wr_dst),
    .pktq_byte_en(pktq_wr_byte_en),
    .pktq_data   (pktq_wr_data),
    .store_done (store_done),
    .sreg_wr    (lsu_pipe_sreg_wr),
    .vrf_wr     (lsu_vrf_wr),
    .busy       (return_busy)
  );

  // Committed stores not yet performed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_count_q <= '0;
    end else if ((push_ex1 && entry_ex1.write) != store_done) begin
      store_count_q <= store_done ? store_count_q - LSU_STORE_CNT_W'(1)
                                  : store_count_q + LSU_STORE_CNT_W'(1);
    end
  end

  assign lsu_pipe_store_pending = (store_count_q != '0) || store_ex1;
  assign lsu_busy = valid_ex1 || queue_busy || return_busy || pktq_busy;


endmodule
