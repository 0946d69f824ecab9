// FIFO in a one-read one-write RAM

module bmt_fifo_ram #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 32
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             flush,
  input  logic             in_valid,
  output logic             in_ready,
  input  logic [WIDTH-1:0] in_data,
  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data
);

  localparam int unsigned IDX_W = $clog2(DEPTH);

  logic [IDX_W:0]   wr_ptr_q;
  logic [IDX_W:0]   rd_ptr_q;
  logic [IDX_W:0]   count;
  logic             ram_empty_q;
  logic             ram_full_q;
  logic             ram_empty_next;
  logic             ram_full_next;
  logic             out_valid_q;
  logic             bypass_q;
  logic [WIDTH-1:0] bypass_data_q;
  logic [WIDTH-1:0] ram_rd_data;
  logic             push;
  logic             head_free;
  logic             bypass;
  logic             write;
  logic             read;

  // The head is read ahead out of the RAM, so the FIFO holds one more entry than the RAM.
  // An entry for an empty FIFO goes straight to the head, which keeps the latency of a flop FIFO.
  assign in_ready = !ram_full_q;
  assign push = in_valid && in_ready;
  assign head_free = !out_valid_q || out_ready;
  assign bypass = push && ram_empty_q && head_free;
  assign write = push && !bypass;
  assign read = !ram_empty_q && head_free;
  assign out_valid = out_valid_q;
  assign out_data = bypass_q ? bypass_data_q : ram_rd_data;

  // Register the empty and full flags of the next count, so that the pointer
  // subtraction stays off the paths of in_ready and of the late handshakes.
  assign count = wr_ptr_q - rd_ptr_q;
  assign ram_empty_next = (ram_empty_q && !write) || ((count == (IDX_W + 1)'(1)) && read && !write);
  assign ram_full_next = (ram_full_q && !read) || ((count == (IDX_W + 1)'(DEPTH - 1)) && write && !read);

  // Advance pointers and the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_empty_q <= 1'b1;
      ram_full_q <= 1'b0;
      out_valid_q <= 1'b0;
      bypass_q <= 1'b0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_empty_q <= 1'b1;
      ram_full_q <= 1'b0;
      out_valid_q <= 1'b0;
      bypass_q <= 1'b0;
    end else begin
      ram_empty_q <= ram_empty_next;
      ram_full_q <= ram_full_next;
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (read || bypass) begin
        bypass_q <= bypass;
      end
      out_valid_q <= read || bypass || (out_valid_q && !out_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      bypass_data_q <= in_data;
    end
  end

  // A read never meets the write of its own entry, which was counted a cycle before
  bmt_ram_1r1w #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
  ) u_ram (
    .clk     (clk),
    .wr_en   (write),
    .wr_addr (wr_ptr_q[IDX_W-1:0]),
    .wr_data (in_data),
    .rd_en   (read),
    .rd_addr (rd_ptr_q[IDX_W-1:0]),
    .rd_data (ram_rd_data)
  );

endmodule
