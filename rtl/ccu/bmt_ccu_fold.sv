// Fold of a block by one block distance

module bmt_ccu_fold #(
  parameter int unsigned HALF_W = 64,
  parameter int unsigned NUM_LANES = 4
) (
  input  logic [2*HALF_W*NUM_LANES-1:0] acc,
  input  logic [2*HALF_W*NUM_LANES-1:0] block,
  input  logic [            HALF_W-1:0] k_high,
  input  logic [            HALF_W-1:0] k_low,
  output logic [2*HALF_W*NUM_LANES-1:0] result
);

  localparam int unsigned LANE_W = 2 * HALF_W;
  localparam int unsigned PROD_W = 2 * HALF_W - 1;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [HALF_W-1:0] acc_high;
    logic [HALF_W-1:0] acc_low;
    logic [PROD_W-1:0] prod_high;
    logic [PROD_W-1:0] prod_low;

    assign acc_high = acc[lane*LANE_W+HALF_W+:HALF_W];
    assign acc_low  = acc[lane*LANE_W+:HALF_W];

    bmt_ccu_clmul #(
      .WIDTH(HALF_W)
    ) u_mul_high (
      .a      (acc_high),
      .b      (k_high),
      .product(prod_high)
    );

    bmt_ccu_clmul #(
      .WIDTH(HALF_W)
    ) u_mul_low (
      .a      (acc_low),
      .b      (k_low),
      .product(prod_low)
    );

    // Add both products onto the lane of the next block
    assign result[lane*LANE_W+:LANE_W] = LANE_W'(prod_high ^ prod_low) ^ block[lane*LANE_W+:LANE_W];
  end

endmodule
