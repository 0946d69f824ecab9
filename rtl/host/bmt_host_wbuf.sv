// Posted-write buffer

module bmt_host_wbuf
  import bmt_pkg::*;
  import bmt_host_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,

  // Stored aperture writes
  input  logic         awr_wbuf_valid,
  output logic         wbuf_awr_ready,
  input  host_wentry_t awr_wbuf_entry,

  // Drain toward the memories
  output logic         wbuf_mport_valid,
  input  logic         mport_wbuf_ready,
  output host_wentry_t wbuf_mport_entry,
  input  logic [1:0]   mport_wbuf_retire,

  output logic         wbuf_all_empty
);

  localparam int unsigned IDX_W = $clog2(WBUF_DEPTH);

  // Entries stay until performed, so the three pointers bound what is in flight
  host_wentry_t [WBUF_DEPTH-1:0] entry_q;
  logic [IDX_W:0]                enq_ptr_q;
  logic [IDX_W:0]                send_ptr_q;
  logic [IDX_W:0]                ret_ptr_q;
  logic [IDX_W:0]                count;
  logic                          push;
  logic                          send;

  assign count = enq_ptr_q - ret_ptr_q;
  assign wbuf_awr_ready = count != (IDX_W + 1)'(WBUF_DEPTH);
  assign wbuf_all_empty = count == '0;
  assign wbuf_mport_valid = send_ptr_q != enq_ptr_q;
  assign wbuf_mport_entry = entry_q[send_ptr_q[IDX_W-1:0]];
  assign push = awr_wbuf_valid && wbuf_awr_ready;
  assign send = wbuf_mport_valid && mport_wbuf_ready;

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_ptr_q  <= '0;
      send_ptr_q <= '0;
      ret_ptr_q  <= '0;
    end else begin
      if (push) begin
        enq_ptr_q <= enq_ptr_q + 1'b1;
      end
      if (send) begin
        send_ptr_q <= send_ptr_q + 1'b1;
      end
      if (mport_wbuf_retire != '0) begin
        ret_ptr_q <= ret_ptr_q + (IDX_W + 1)'(mport_wbuf_retire);
      end
    end
  end

  // Store entries
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[enq_ptr_q[IDX_W-1:0]] <= awr_wbuf_entry;
    end
  end

endmodule
