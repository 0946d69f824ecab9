// Packet port invariants

module bmt_pkt_chk
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144,
  parameter int unsigned RING_BYTES = 131072
) (
  input logic clk,
  input logic rst_n,
  input logic core_rst_n,
  input logic core_up_q,

  // Streams
  input logic [STREAM_DATA_W-1:0] rx_tdata,
  input logic [STREAM_KEEP_W-1:0] rx_tkeep,
  input logic                     rx_tlast,
  input logic [STREAM_USER_W-1:0] rx_tuser,
  input logic                     rx_tvalid,
  input logic                     rx_tready,
  input logic [STREAM_DATA_W-1:0] tx_tdata,
  input logic [STREAM_KEEP_W-1:0] tx_tkeep,
  input logic                     tx_tlast,
  input logic [STREAM_USER_W-1:0] tx_tuser,
  input logic                     tx_tvalid,
  input logic                     tx_tready,

  // Queue instructions and memory
  input logic                          lsu_pkt_cmd_valid,
  input logic                          pkt_lsu_cmd_ready,
  input pktq_cmd_t                     lsu_pkt_cmd,
  input pktq_rsp_t                     pkt_lsu_rsp,
  input logic                          cmd_go,
  input logic                          pkt_ldm_ing_valid,
  input logic        [DMEM_ADDR_W-1:0] pkt_ldm_ing_addr,
  input logic                          pkt_ldm_egr_valid,
  input logic                          ldm_pkt_egr_ready,
  input ldm_req_t                      pkt_ldm_egr_req,
  input ring_state_t                   pkt_core_ring,

  // Internal state
  input rx_progress_t                       ing_all_progress,
  input logic                               ing_track_ready,
  input logic                               rxq_ing_held,
  input logic         [    PKT_TXQ_IDX_W:0] txq_port_free,
  input logic         [      PKT_FID_W-1:0] rxq_alloc,
  input logic         [      PKT_FID_W-1:0] rxq_pop,
  input logic         [      PKT_FID_W-1:0] rxq_release,
  input logic         [      PKT_FID_W-1:0] ing_fid,
  input logic         [  PKT_CHUNK_IDX_W:0] chunk_count,
  input logic         [PKT_RELEASE_IDX_W:0] release_count,
  input logic                               asm_rd_pop,
  input chunk_info_t                        rd_asm_info,
  input logic                               asm_tail,
  input logic         [        PKT_CNT_W:0] asm_fill
);

  localparam int unsigned RING_BASE = DMEM_BYTES - RING_BYTES;
  localparam int unsigned ADDR_W = DMEM_ADDR_W + 1;
  localparam int unsigned TAIL_CYCLES = 16;
  localparam int unsigned TAIL_W = $clog2(TAIL_CYCLES) + 1;

  logic [PKT_FID_W-1:0] held;
  logic [PKT_FID_W-1:0] handed;

  logic                 tail_take;
  logic                 tail_sent;
  logic [          2:0] tail_frames_q;
  logic [   TAIL_W-1:0] tail_wait_q;

  assign held   = rxq_alloc - rxq_release;
  assign handed = rxq_pop - rxq_release;

  // Egress stream holds its beat until taken
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      tx_tdata
  ) && $stable(
      tx_tkeep
  ) && $stable(
      tx_tlast
  ) && $stable(
      tx_tuser
  ))
  else $error("bmt_pkt_chk: egress beat changed while not taken");

  // Egress beats are full before tlast, and never empty
  a_tx_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_tvalid |-> (tx_tkeep != '0) && (tx_tlast || (tx_tkeep == '1)))
  else $error("bmt_pkt_chk: egress tkeep 0x%h with tlast %b", tx_tkeep, tx_tlast);

  // The upstream holds its beat too; the port relies on it
  a_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_tvalid && !rx_tready |=> rx_tvalid && $stable(
      rx_tdata
  ) && $stable(
      rx_tkeep
  ) && $stable(
      rx_tlast
  ) && $stable(
      rx_tuser
  ))
  else $error("bmt_pkt_chk: ingress beat changed while not taken");

  a_rx_keep :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tvalid && !rx_tlast |-> rx_tkeep == '1)
  else $error("bmt_pkt_chk: ingress beat before tlast is not full");

  // No transfer while the logic behind a port is in reset
  a_rx_reset :
  assert property (@(posedge clk) !core_rst_n |-> !rx_tready)
  else $error("bmt_pkt_chk: ingress ready during the core reset");

  // Ingress is ready throughout a frame once its first beat is taken
  a_rx_in_frame :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    ing_all_progress.open |-> ing_track_ready)
  else $error("bmt_pkt_chk: ingress not ready inside a frame");

  // Memory requests hold until taken
  a_egr_stable :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    pkt_ldm_egr_valid && !ldm_pkt_egr_ready |=> pkt_ldm_egr_valid && $stable(
      pkt_ldm_egr_req
  ))
  else $error("bmt_pkt_chk: egress read changed while not taken");

  a_egr_read :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    pkt_ldm_egr_valid |-> !pkt_ldm_egr_req.write && (pkt_ldm_egr_req.kind == LDM_BLOCK))
  else $error("bmt_pkt_chk: egress request is not a block read");

  // Queue instructions are answered in the cycle after they act
  a_cmd_answer :
  assert property (@(posedge clk) disable iff (!core_rst_n) cmd_go |=> pkt_lsu_rsp.valid)
  else $error("bmt_pkt_chk: queue instruction not answered");

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    lsu_pkt_cmd_valid && !pkt_lsu_cmd_ready && core_up_q |=> lsu_pkt_cmd_valid && $stable(
      lsu_pkt_cmd
  ))
  else $error("bmt_pkt_chk: queue instruction changed while not taken");

  // Ring writes stay in the ring, word aligned
  a_ring_write :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    pkt_ldm_ing_valid |-> (ADDR_W'(pkt_ldm_ing_addr) >= ADDR_W'(RING_BASE))
                          && (ADDR_W'(pkt_ldm_ing_addr) + ADDR_W'(STREAM_KEEP_W) <= ADDR_W'(DMEM_BYTES))
                          && (pkt_ldm_ing_addr[1:0] == 2'b00))
  else $error("bmt_pkt_chk: ring write at 0x%h", pkt_ldm_ing_addr);

  // Ring pointers stay in the ring, and the write pointer only grows inside a frame
  a_ring_pointers :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    (ADDR_W'(pkt_core_ring.wr_ptr) >= ADDR_W'(RING_BASE))
    && (!rxq_ing_held || (ADDR_W'(pkt_core_ring.free_end) >= ADDR_W'(RING_BASE))))
  else $error("bmt_pkt_chk: ring pointer below the ring base");

  a_write_grows :
  assert property (@(posedge clk) disable iff (!core_rst_n) ing_all_progress.open && $past(
      ing_all_progress.open
  ) |-> ing_all_progress.wr_end >= $past(
      ing_all_progress.wr_end
  ))
  else $error("bmt_pkt_chk: write pointer moved back inside a frame");

  a_ring_empty :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    !rxq_ing_held |-> pkt_core_ring.free_end == pkt_core_ring.wr_ptr)
  else $error("bmt_pkt_chk: unwritten ring bytes with no frame held");

  // Queue levels: released, handed out and arrived frames stay in order
  a_rxq_level :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    (held <= PKT_FID_W'(PKT_RXQ_DEPTH)) && (handed <= held))
  else $error("bmt_pkt_chk: rx queue pointers out of order");

  a_rxq_alloc :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    rxq_alloc == ing_fid + PKT_FID_W'(ing_all_progress.open))
  else $error("bmt_pkt_chk: rx queue and ingress disagree on the frame number");

  a_txq_level :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    txq_port_free <= (PKT_TXQ_IDX_W + 1)'(PKT_TXQ_DEPTH))
  else $error("bmt_pkt_chk: tx queue over full");

  a_chunk_level :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    (chunk_count <= (PKT_CHUNK_IDX_W + 1)'(PKT_CHUNKS))
    && (release_count <= (PKT_RELEASE_IDX_W + 1)'(PKT_RELEASES)))
  else $error("bmt_pkt_chk: egress buffers over full");

  // Count the ready cycles from the take of a frame's last chunk to its tlast
  // beat, which must leave within a bound
  assign tail_take = asm_rd_pop && rd_asm_info.last;
  assign tail_sent = tx_tvalid && tx_tready && tx_tlast && (tail_frames_q != '0);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tail_frames_q <= '0;
      tail_wait_q   <= '0;
    end else begin
      tail_frames_q <= tail_frames_q + 3'(tail_take) - 3'(tail_sent);
      if (tail_sent || (tail_frames_q == '0)) begin
        tail_wait_q <= '0;
      end else if (tx_tready && (tail_wait_q != TAIL_W'(TAIL_CYCLES))) begin
        tail_wait_q <= tail_wait_q + 1'b1;
      end
    end
  end

  a_egr_frame_ends :
  assert property (@(posedge clk) disable iff (!core_rst_n) tail_wait_q != TAIL_W'(TAIL_CYCLES))
  else $error("bmt_pkt_chk: egress frame left open after its last chunk");

  // A frame's last chunk leaves bytes for its tlast beat
  a_egr_tail_bytes :
  assert property (@(posedge clk) disable iff (!core_rst_n) asm_tail |-> asm_fill != '0)
  else $error("bmt_pkt_chk: egress frame ends with no byte left for its tlast beat");

endmodule
