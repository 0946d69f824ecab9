// Unperformed access tracker checker

module bmt_lsu_order_chk
  import bmt_pkg::*;
#(
  parameter int unsigned FLIGHT_DEPTH = 32,
  parameter int unsigned FLIGHT_PTR_W = 5
) (
  input logic clk,
  input logic rst_n,

  input engine_range_t [             3:0]             ccu_order_unread,
  input logic                                         ccu_order_req_take,
  input logic                                         ccu_order_rsp_valid,
  input logic          [FLIGHT_PTR_W-1:0]             rsp_slot,
  input logic          [FLIGHT_DEPTH-1:0]             flight_busy_q,
  input logic          [FLIGHT_DEPTH-1:0][SEQ_W-1:0] flight_seq_q,
  input logic          [  FLIGHT_PTR_W:0]             wr_ptr_q,
  input logic          [  FLIGHT_PTR_W:0]             rd_ptr_q,
  input logic                                         lsu_order_valid,
  input logic                                         dma_order_valid,
  input logic          [       SEQ_W-1:0]             dma_order_seq,
  input logic                                         order_perform_valid,
  input logic          [       SEQ_W-1:0]             order_perform_seq
);

  logic [FLIGHT_PTR_W:0]                   held;
  logic [           7:0]                   open_q;
  logic                                    request_age_valid;
  logic [       SEQ_W-1:0]                 request_age_seq;
  logic [  FLIGHT_PTR_W:0]                 take_count_q;
  logic [FLIGHT_DEPTH-1:0][SEQ_W-1:0]      record_seq_q;
  logic [FLIGHT_PTR_W-1:0]                 slot_offset;
  logic [FLIGHT_DEPTH-1:0]                 slot_in_flight;
  logic [       SEQ_W-1:0]                 head_record_seq;

  assign held = wr_ptr_q - rd_ptr_q;

  // Block reads accepted and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 8'(ccu_order_req_take) - 8'(ccu_order_rsp_valid);
    end
  end

  // Find the oldest command with bytes left to read
  always_comb begin
    request_age_valid = 1'b0;
    request_age_seq   = '0;
    for (int c = 0; c < 4; c++) begin
      if (ccu_order_unread[c].valid && (!request_age_valid || seq_older(
              ccu_order_unread[c].seq, request_age_seq
          ))) begin
        request_age_valid = 1'b1;
        request_age_seq   = ccu_order_unread[c].seq;
      end
    end
  end

  // Count block reads in request order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_count_q <= '0;
    end else if (ccu_order_req_take) begin
      take_count_q <= take_count_q + (FLIGHT_PTR_W + 1)'(1);
    end
  end

  // Record the age each read was given when requested
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_seq_q <= '0;
    end else if (ccu_order_req_take) begin
      record_seq_q[take_count_q[FLIGHT_PTR_W-1:0]] <= request_age_seq;
    end
  end

  // Mark the slots between the retire and request pointers
  always_comb begin
    for (int k = 0; k < FLIGHT_DEPTH; k++) begin
      slot_offset       = FLIGHT_PTR_W'(k) - rd_ptr_q[FLIGHT_PTR_W-1:0];
      slot_in_flight[k] = {1'b0, slot_offset} < held;
    end
  end

  assign head_record_seq = record_seq_q[rd_ptr_q[FLIGHT_PTR_W-1:0]];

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

  // A block read belongs to a command that still has bytes to read
  a_read_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) ccu_order_req_take |-> request_age_valid);

  // Reads take slots in request order
  a_read_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr_q == take_count_q);

  // Every read in flight keeps the age it was given at its request
  for (genvar k = 0; k < FLIGHT_DEPTH; k++) begin : g_slot
    a_flight_age :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_in_flight[k] |-> (flight_seq_q[k] == record_seq_q[k]));
  end

  // The oldest read in flight is reported one cycle later, as old or older
  a_flight_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    (held != '0) |=> order_perform_valid && !seq_older(
      $past(head_record_seq), order_perform_seq
  ));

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
