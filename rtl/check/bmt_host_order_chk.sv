// Host register writes and prefetched reads against earlier aperture writes

module bmt_host_order_chk
  import bmt_pkg::*;
  import bmt_host_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  reg_wr_valid,
  input logic                  wbuf_push,
  input host_ptr_t             wbuf_push_ptr,
  input logic [1:0]            wbuf_retire,
  input logic                  fetch_issue,
  input host_ptr_t             fetch_ptr,
  input logic [RBUF_IDX_W-1:0] fetch_slot,
  input logic                  read_take,
  input logic                  read_error,
  input host_ptr_t             read_ptr,
  input logic [RBUF_IDX_W-1:0] read_slot
);

  logic [4:0]                          pending_q;
  logic [RBUF_DEPTH-1:0][PTR_ADDR_W:0] issue_ptr_q;
  logic [RBUF_DEPTH-1:0]               stale_q;

  // Count aperture writes accepted and not yet performed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + 5'(wbuf_push) - 5'(wbuf_retire);
    end
  end

  // Mark a prefetched word stale when the host writes it after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ptr_q <= '0;
      stale_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < RBUF_DEPTH; slot++) begin
        if (fetch_issue && fetch_slot == RBUF_IDX_W'(slot)) begin
          issue_ptr_q[slot] <= fetch_ptr;
          stale_q[slot] <= wbuf_push && wbuf_push_ptr == fetch_ptr;
        end else if (wbuf_push && wbuf_push_ptr == issue_ptr_q[slot]) begin
          stale_q[slot] <= 1'b1;
        end
      end
    end
  end

  // DR-05 of the design review
  a_reg_after_aperture :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_valid |-> pending_q == '0)
  else $error("register write with %0d aperture writes not performed", pending_q);

  a_read_word_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_take && !read_error |-> issue_ptr_q[read_slot] == read_ptr)
  else $error("read beat of %h returns a word fetched for %h", read_ptr, issue_ptr_q[read_slot]);

  a_read_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_take && !read_error |-> !stale_q[read_slot])
  else
    $error("read beat of %h returns a word fetched before a later aperture write to it", read_ptr);

endmodule
