// Queue-instruction queue invariants

module bmt_lsu_pktq_chk
  import bmt_pkg::*;
  import bmt_lsu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Writes and pushes from EX1
  input logic      write_ex1,
  input logic      push_ex1,
  input lsu_pktq_t entry_ex1,

  // Pointers, reads and the head
  input logic      [LSU_PKTQ_PTR_W-1:0] head_ptr_q,
  input logic      [LSU_PKTQ_PTR_W-1:0] tail_ptr_q,
  input logic      [LSU_PKTQ_CNT_W-1:0] count_q,
  input logic                           read,
  input logic      [LSU_PKTQ_PTR_W-1:0] read_ptr,
  input logic                           bypass_q,
  input lsu_pktq_t                      head,
  input logic                           head_valid,
  input logic                           take
);

  lsu_pktq_t [LSU_PKTQ_DEPTH-1:0] shadow_q;
  logic                           read_q;
  logic      [LSU_PKTQ_PTR_W-1:0] read_ptr_q;

  // Keep every entry in flops, written at the tail as EX1 presents it
  always_ff @(posedge clk) begin
    if (write_ex1) begin
      shadow_q[tail_ptr_q] <= entry_ex1;
    end
  end

  // Remember last cycle's read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  always_ff @(posedge clk) begin
    read_ptr_q <= read_ptr;
  end

  // The port sees the entry pushed at the head
  a_pktq_head_entry :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head == shadow_q[head_ptr_q])
  else $error("bmt_lsu_pktq_chk: head differs from entry %0d", head_ptr_q);

  a_pktq_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !take |=> head_valid && $stable(
      head
  ))
  else $error("bmt_lsu_pktq_chk: head changed before it was taken");

  // RAM data is used only in the cycle after it was read
  a_pktq_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !bypass_q |-> read_q && (read_ptr_q == head_ptr_q))
  else $error("bmt_lsu_pktq_chk: head entry %0d was not read in the cycle before", head_ptr_q);

  a_pktq_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_q |-> $past(push_ex1))
  else $error("bmt_lsu_pktq_chk: bypass without a push");

  // EX1 writes only a free entry, and the pointers agree with the count
  a_pktq_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_ex1 |-> count_q < LSU_PKTQ_CNT_W'(LSU_PKTQ_DEPTH))
  else $error("bmt_lsu_pktq_chk: EX1 writes entry %0d of a full queue", tail_ptr_q);

  a_pktq_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count_q <= LSU_PKTQ_CNT_W'(LSU_PKTQ_DEPTH))
    && ((tail_ptr_q - head_ptr_q) == count_q[LSU_PKTQ_PTR_W-1:0]))
  else $error("bmt_lsu_pktq_chk: count %0d, head %0d, tail %0d", count_q, head_ptr_q, tail_ptr_q);

endmodule
