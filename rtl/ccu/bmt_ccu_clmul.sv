// Carry-less multiplier

module bmt_ccu_clmul #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [  WIDTH-1:0] a,
    input  logic [  WIDTH-1:0] b,
    output logic [2*WIDTH-2:0] product
);

  localparam int unsigned PROD_W = 2 * WIDTH - 1;

  // Sum the shifted partial products
  always_comb begin
    product = '0;
    for (int unsigned j = 0; j < WIDTH; j++) begin
      product = product ^ (({PROD_W{b[j]}} & PROD_W'(a)) << j);
    end
  end

endmodule
