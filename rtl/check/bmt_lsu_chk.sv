// Load-store unit checker

module bmt_lsu_chk
  import bmt_pkg::*;
  import bmt_lsu_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input logic clk,
  input logic rst_n,

  input lsu_uop_t             pipe_lsu_uop,
  input logic                 pipe_all_commit,
  input logic                 lsu_pipe_ready,
  input fault_t               lsu_pipe_fault,
  input logic                 lsu_pipe_store_pending,
  input sreg_wr_t             lsu_pipe_sreg_wr,
  input vreg_wr_t             lsu_vrf_wr,
  input logic                 lsu_ldm_req_valid,
  input logic                 ldm_lsu_req_ready,
  input ldm_req_t             lsu_ldm_req,
  input ldm_rsp_t             ldm_lsu_rsp,
  input logic                 lsu_ccu_pending_valid,
  input logic     [SEQ_W-1:0] lsu_ccu_pending_seq,
  input logic                 lsu_busy,
  input logic                 lsu_pkt_cmd_valid,
  input logic                 pkt_lsu_cmd_ready,
  input pktq_cmd_t            lsu_pkt_cmd,
  input pktq_rsp_t            pkt_lsu_rsp,

  input lsu_uop_t                          uop_ex1,
  input logic                              access_ex1,
  input logic                              push_ex1,
  input lsu_entry_t                        entry_ex1,
  input logic        [LSU_QUEUE_CNT_W-1:0] queue_count,
  input logic                              queue_payload_read,
  input logic        [LSU_QUEUE_PTR_W-1:0] queue_payload_read_ptr,
  input logic        [LSU_QUEUE_PTR_W-1:0] queue_tail_ptr,
  input logic                              queue_payload_from_ram,
  input logic        [LSU_QUEUE_PTR_W-1:0] queue_head_ptr,
  input logic        [LSU_QUEUE_DEPTH-1:0] queue_head_sel,
  input logic        [LSU_QUEUE_DEPTH-1:0] queue_advance_sel,
  input logic                              queue_pop,
  input logic        [   LSU_NUM_TAGS-1:0] tag_busy,
  input ring_state_t                       periph_lsu_ring,
  input logic                              queue_issue,
  input lsu_entry_t                        queue_head,
  input logic                              queue_ring_hit,
  input logic                              queue_in_ring,
  input logic                              pktq_push_ex1,
  input lsu_pktq_t                         pktq_entry_ex1,
  input logic        [ LSU_PKTQ_CNT_W-1:0] pktq_count,
  input logic                              pktq_take
);

  localparam int unsigned ADDR_BITS = $clog2(DMEM_BYTES);
  localparam int unsigned RING_BITS = ADDR_BITS - 1;

  localparam int unsigned ORDER_DEPTH = 32;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);

  logic                              commit_ex1;
  logic                              load_commit;
  logic                              request_commit;
  logic                              request_taken;
  logic [  NUM_SREGS-1:0]            sreg_owed_q;
  logic [  NUM_VREGS-1:0]            vreg_owed_q;
  logic [ORDER_DEPTH-1:0][SEQ_W-1:0] order_seq_q;
  logic [ORDER_PTR_W-1:0]            order_head_q;
  logic [ORDER_PTR_W-1:0]            order_tail_q;
  logic [  ORDER_PTR_W:0]            order_count_q;
  logic                              commit_seen_q;
  logic [      SEQ_W-1:0]            commit_seq_q;
  logic [      SEQ_W-2:0]            commit_age_q;

  lsu_entry_t [LSU_QUEUE_DEPTH-1:0]     shadow_entry_q;
  logic       [LSU_QUEUE_PTR_W-1:0]     shadow_head_q;
  logic       [LSU_QUEUE_PTR_W-1:0]     shadow_tail_q;

  logic                              issue_unwritten;
  ring_state_t                       ring_prev_q;
  logic                              head_ring_hit;
  logic                              head_in_ring;

  logic                              pktq_rx_commit;
  logic                              pkt_cmd_take;
  logic [                       2:0] pkt_open_q;
  logic [             LDM_TAG_W-1:0] pkt_expect_tag_q;

  // A byte of the ring that ingress has not yet written, by the current pointers
  function automatic logic ring_unwritten(input ring_state_t ring,
                                          input logic [DMEM_ADDR_W:0] addr);
    logic [RING_BITS-1:0] offset;
    logic [RING_BITS-1:0] write_off;
    logic [RING_BITS-1:0] free_off;
    offset = addr[RING_BITS-1:0];
    write_off = ring.wr_ptr[RING_BITS-1:0];
    free_off = ring.free_end[RING_BITS-1:0];
    return ring.active && addr[RING_BITS] && (addr < (DMEM_ADDR_W + 1)'(DMEM_BYTES))
        && (RING_BITS'(offset - write_off) < RING_BITS'(free_off - write_off));
  endfunction

  // Check every byte of the request the queue issues against the live ring state
  always_comb begin
    issue_unwritten = 1'b0;
    for (int j = 0; j < VBYTES; j++) begin
      if (queue_head.kind == LDM_BLOCK && queue_head.ring_strb[j]) begin
        issue_unwritten |= ring_unwritten(
            periph_lsu_ring, (DMEM_ADDR_W + 1)'(queue_head.addr) + (DMEM_ADDR_W + 1)'(j));
      end
    end
    for (int i = 0; i < NUM_LANES; i++) begin
      for (int b = 0; b < 8; b++) begin
        if (queue_head.kind == LDM_LANES && queue_head.lane_en[i] && (b < 4 || queue_head.field.lane_next[i])) begin
          issue_unwritten |= ring_unwritten(
              periph_lsu_ring,
              (DMEM_ADDR_W + 1)'({queue_head.lane_word[i], 2'b00}) + (DMEM_ADDR_W + 1)'(b)
          );
        end
      end
    end
  end

  // Check the head against the ring state of the cycle before, as the queue's
  // registered ring flags must have done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_prev_q <= '0;
    end else begin
      ring_prev_q <= periph_lsu_ring;
    end
  end

  bmt_lsu_ring #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_head_ring (
    .entry     (queue_head),
    .ring      (ring_prev_q),
    .ring_hit  (head_ring_hit),
    .ring_touch(head_in_ring)
  );

  assign commit_ex1 = uop_ex1.valid && pipe_all_commit;
  assign load_commit = commit_ex1 && access_ex1 && entry_ex1.load;
  assign request_commit = push_ex1 && !entry_ex1.empty;
  assign request_taken = lsu_ldm_req_valid && ldm_lsu_req_ready;
  assign pktq_rx_commit = pktq_push_ex1
                        && (pktq_entry_ex1.op inside {PKTQ_RXPOP, PKTQ_RXSTAT, PKTQ_RXMETA});
  assign pkt_cmd_take = lsu_pkt_cmd_valid && pkt_lsu_cmd_ready;

  // Queue commands taken by the port and not yet answered, answered in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_open_q <= '0;
      pkt_expect_tag_q <= '0;
    end else begin
      pkt_open_q <= pkt_open_q + 3'(pkt_cmd_take) - 3'(pkt_lsu_rsp.valid);
      if (pkt_lsu_rsp.valid) begin
        pkt_expect_tag_q <= pkt_expect_tag_q + LDM_TAG_W'(1);
      end
    end
  end

  // Registers owed a write event by committed loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sreg_owed_q <= '0;
      vreg_owed_q <= '0;
    end else begin
      for (int r = 0; r < NUM_SREGS; r++) begin
        if (lsu_pipe_sreg_wr.valid && (lsu_pipe_sreg_wr.idx == SREG_IDX_W'(r))) begin
          sreg_owed_q[r] <= 1'b0;
        end
        if (load_commit && entry_ex1.scalar && (entry_ex1.dst == SREG_IDX_W'(r))) begin
          sreg_owed_q[r] <= 1'b1;
        end
      end
      for (int r = 0; r < NUM_VREGS; r++) begin
        if (lsu_vrf_wr.valid && (lsu_vrf_wr.idx == VREG_IDX_W'(r))) begin
          vreg_owed_q[r] <= 1'b0;
        end
        if ((load_commit && !entry_ex1.scalar && (entry_ex1.dst == VREG_IDX_W'(r)))
            || (pktq_rx_commit && (pktq_entry_ex1.dst == VREG_IDX_W'(r)))) begin
          vreg_owed_q[r] <= 1'b1;
        end
      end
    end
  end

  // Committed requests in program order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (request_commit) begin
        order_tail_q <= order_tail_q + ORDER_PTR_W'(1);
      end
      if (request_taken) begin
        order_head_q <= order_head_q + ORDER_PTR_W'(1);
      end
      order_count_q <= order_count_q + (ORDER_PTR_W + 1)'(request_commit)
                     - (ORDER_PTR_W + 1)'(request_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (request_commit) begin
      order_seq_q[order_tail_q] <= entry_ex1.seq;
    end
  end

  // Compare sequence numbers only within half their range. A bundle issues
  // at most once per cycle, so two commits fewer than 2**(SEQ_W-1) cycles
  // apart are also that close in sequence and the wrap-aware compare holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_seen_q <= 1'b0;
      commit_seq_q  <= '0;
      commit_age_q  <= '0;
    end else if (commit_ex1 && access_ex1) begin
      commit_seen_q <= 1'b1;
      commit_seq_q  <= uop_ex1.seq;
      commit_age_q  <= '0;
    end else if (commit_age_q != '1) begin
      commit_age_q <= commit_age_q + 1'b1;
    end
  end

  // Keep whole queue entries in flops, on pointers of their own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
    end else begin
      if (push_ex1) begin
        shadow_tail_q <= shadow_tail_q + LSU_QUEUE_PTR_W'(1);
      end
      if (queue_pop) begin
        shadow_head_q <= shadow_head_q + LSU_QUEUE_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (access_ex1) begin
      shadow_entry_q[shadow_tail_q] <= entry_ex1;
    end
  end

  // Check the head, with its payload read ahead, against the entry written
  // for it. The payload RAM must be used only in the cycle after a read, and
  // must never read the slot that is written in the same cycle.
  a_queue_head_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_count != '0) |-> queue_head == shadow_entry_q[shadow_head_q])
  else $error("load-store queue head differs from the entry written for it");
  a_queue_payload_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) queue_payload_from_ram |-> $past(
      queue_payload_read
  ));
  a_queue_payload_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_ex1 && queue_payload_read |-> queue_payload_read_ptr != queue_tail_ptr);

  // The one-hot selects follow the head pointer
  a_queue_head_sel :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_head_sel == LSU_QUEUE_DEPTH'(1) << queue_head_ptr);
  a_queue_advance_sel :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_advance_sel == LSU_QUEUE_DEPTH'(1) << (queue_head_ptr + LSU_QUEUE_PTR_W'(1)));

  // Queue bounds
  a_queue_room_for_ex1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    uop_ex1.valid |-> queue_count < LSU_QUEUE_CNT_W'(LSU_QUEUE_DEPTH));
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_ex1 && !queue_pop |-> queue_count < LSU_QUEUE_CNT_W'(LSU_QUEUE_DEPTH));
  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count != '0);
  a_issue_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_lsu_uop.valid |-> lsu_pipe_ready);

  // Data memory handshake
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsu_ldm_req_valid && !ldm_lsu_req_ready |=> lsu_ldm_req_valid && $stable(
      lsu_ldm_req
  ));
  a_request_tag_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsu_ldm_req_valid |-> tag_busy[lsu_ldm_req.tag]);
  a_response_tag_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldm_lsu_rsp.valid |-> tag_busy[ldm_lsu_rsp.tag]
                          && !(lsu_ldm_req_valid && (lsu_ldm_req.tag == ldm_lsu_rsp.tag)));

  // Program-order entry, and no request without a committed access
  a_request_committed :
  assert property (@(posedge clk) disable iff (!rst_n) request_taken |-> order_count_q != '0);
  a_request_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_taken |-> lsu_ccu_pending_valid && (lsu_ccu_pending_seq == order_seq_q[order_head_q]));
  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_ex1 && access_ex1 && commit_seen_q && (commit_age_q != '1) |-> seq_older(
      commit_seq_q, uop_ex1.seq
  ));
  a_pending_while_request :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_ldm_req_valid |-> lsu_ccu_pending_valid);

  // One write event per load
  a_sreg_write_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsu_pipe_sreg_wr.valid |-> sreg_owed_q[lsu_pipe_sreg_wr.idx]);
  a_vreg_write_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsu_vrf_wr.valid |-> vreg_owed_q[lsu_vrf_wr.idx]);
  a_sreg_single_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_commit && entry_ex1.scalar |-> !sreg_owed_q[entry_ex1.dst]
                                        || (lsu_pipe_sreg_wr.valid && lsu_pipe_sreg_wr.idx == entry_ex1.dst));
  a_vreg_single_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_commit && !entry_ex1.scalar |-> !vreg_owed_q[entry_ex1.dst]
                                         || (lsu_vrf_wr.valid && lsu_vrf_wr.idx == entry_ex1.dst));
  a_idle_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    !lsu_busy |-> (sreg_owed_q == '0) && (vreg_owed_q == '0) && (order_count_q == '0));

  // Ring bytes are read or written only once ingress has written them
  a_ring_written :
  assert property (@(posedge clk) disable iff (!rst_n) queue_issue |-> !issue_unwritten)
  else $error("load-store request issued to ring bytes not yet written");
  a_ring_flags_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_count != '0) |-> (queue_ring_hit == head_ring_hit) && (queue_in_ring == head_in_ring))
  else $error("ring flags of the queue head differ from its check against the last ring state");

  // Packet queue handshake: a command is held until taken, and every answer
  // belongs to the oldest command taken and not yet answered
  a_pkt_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsu_pkt_cmd_valid && !pkt_lsu_cmd_ready |=> lsu_pkt_cmd_valid && $stable(
      lsu_pkt_cmd
  ));
  a_pkt_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_lsu_rsp.valid |-> (pkt_open_q != '0) && (pkt_lsu_rsp.tag == pkt_expect_tag_q));
  a_pkt_open_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_open_q <= 3'd2);
  a_pktq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    pktq_push_ex1 && !pktq_take |-> pktq_count < LSU_PKTQ_CNT_W'(LSU_PKTQ_DEPTH));
  a_pktq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pktq_take |-> pktq_count != '0);
  a_pkt_no_command_on_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    pktq_push_ex1 |-> pipe_all_commit && !lsu_pipe_fault.valid);

  // Faults and store tracking
  a_fault_in_ex1 :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_pipe_fault.valid |-> uop_ex1.valid);
  a_no_commit_on_fault :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_pipe_fault.valid |-> !pipe_all_commit);
  a_store_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsu_ldm_req_valid && lsu_ldm_req.write |-> lsu_pipe_store_pending);

endmodule
