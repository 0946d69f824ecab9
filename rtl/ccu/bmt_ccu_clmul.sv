// Carry-less multiplier

module bmt_ccu_clmul #(
  parameter int unsigned WIDTH = 64
) (
  input  logic [  WIDTH-1:0] a,
  input  logic [  WIDTH-1:0] b,
  output logic [2*WIDTH-2:0] product
);

  localparam int unsigned PAD_W = 3 * WIDTH - 2;

  logic [PAD_W-1:0] b_padded;

  // Lay b out reversed between zeros, so that one slice per output bit lines
  // up b[i-j] under a[j]
  always_comb begin
    b_padded = '0;
    for (int unsigned k = 0; k < WIDTH; k++) begin
      b_padded[2*WIDTH-2-k] = b[k];
    end
  end

  // XOR-reduce the partial products of each output bit as a balanced tree
  always_comb begin
    for (int unsigned i = 0; i < 2 * WIDTH - 1; i++) begin
      product[i] = ^(a & b_padded[2*WIDTH-2-i+:WIDTH]);
    end
  end

endmodule
