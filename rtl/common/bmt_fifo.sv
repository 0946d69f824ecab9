// Small flop FIFO

module bmt_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 2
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

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [IDX_W:0]              wr_ptr_q;
  logic [IDX_W:0]              rd_ptr_q;
  logic [IDX_W:0]              count;
  logic                        push;
  logic                        pop;

  // Occupancy from wrapping pointers
  assign count = wr_ptr_q - rd_ptr_q;
  assign in_ready = count != (IDX_W + 1)'(DEPTH);
  assign out_valid = count != '0;
  assign out_data = entry_q[rd_ptr_q[IDX_W-1:0]];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // Store entries
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[wr_ptr_q[IDX_W-1:0]] <= in_data;
    end
  end

endmodule
