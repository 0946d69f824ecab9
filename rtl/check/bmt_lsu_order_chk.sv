// Unperformed access tracker checker

module bmt_lsu_order_chk
  import bmt_pkg::*;
#(
  parameter int unsigned FLIGHT_DEPTH = 32,
  parameter int unsigned FLIGHT_PTR_W = 5
) (
  input logic clk,
  input logic rst_n,

  input logic                    ccu_order_req_take,
  input logic                    ccu_order_rsp_valid,
  input logic [FLIGHT_PTR_W-1:0] rsp_slot,
  input logic [FLIGHT_DEPTH-1:0] flight_busy_q,
  input logic [  FLIGHT_PTR_W:0] wr_ptr_q,
  input logic [  FLIGHT_PTR_W:0] rd_ptr_q,
  input logic                    lsu_order_valid,
  input logic                    dma_order_valid,
  input logic [       SEQ_W-1:0] dma_order_seq,
  input logic                    order_perform_valid,
  input logic [       SEQ_W-1:0] order_perform_seq
);

  logic [FLIGHT_PTR_W:0] held;
  logic [           7:0] open_q;

  assign held = wr_ptr_q - rd_ptr_q;

  // Block reads accepted and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 8'(ccu_order_req_take) - 8'(ccu_order_rsp_valid);
    end
  end

  // Slots stay within the ring, and a read is accepted only into a free slot
  a_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) held <= (FLIGHT_PTR_W + 1)'(FLIGHT_DEPTH));
  a_flight_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    ccu_order_req_take |-> (held < (FLIGHT_PTR_W + 1)'(FLIGHT_DEPTH))
                           && !flight_busy_q[wr_ptr_q[FLIGHT_PTR_W-1:0]]);

  // An answer belongs to a read in flight
  a_answer_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    ccu_order_rsp_valid |-> (open_q != '0) && flight_busy_q[rsp_slot]);

  // A busy slot lies between the pointers
  a_busy_held :
  assert property (@(posedge clk) disable iff (!rst_n) (open_q != '0) |-> (held != '0));

  // An open access is reported one cycle later
  a_perform_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    lsu_order_valid || (open_q != '0) |=> order_perform_valid);

  // A DMA read age is reported one cycle later, as old or older
  a_dma_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_order_valid |=> order_perform_valid && !seq_older(
      $past(dma_order_seq), order_perform_seq
  ));

endmodule
