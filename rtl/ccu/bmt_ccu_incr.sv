// Incremental checksum update of sixteen lanes

module bmt_ccu_incr
  import bmt_pkg::*;
(
  input  logic [     VLEN-1:0] checksum,
  input  logic [     VLEN-1:0] field,
  input  logic [NUM_LANES-1:0] lane_active,
  output logic [     VLEN-1:0] result,
  output logic [   VBYTES-1:0] byte_en
);

  localparam int unsigned HALF_W = LANE_W / 2;

  for (genvar i = 0; i < NUM_LANES; i++) begin : g_lane
    logic [HALF_W-1:0] old_sum;
    logic [HALF_W-1:0] old_field;
    logic [HALF_W-1:0] new_field;
    logic [HALF_W-1:0] old_sum_inv;
    logic [HALF_W-1:0] old_field_inv;
    logic [HALF_W+1:0] raw_sum;
    logic [  HALF_W:0] fold_once;
    logic [HALF_W-1:0] fold_twice;

    assign old_sum = checksum[i*LANE_W+:HALF_W];
    assign old_field = field[i*LANE_W+:HALF_W];
    assign new_field = field[i*LANE_W+HALF_W+:HALF_W];

    // Add ~HC, ~m and m' with end-around carry, then complement
    assign old_sum_inv = ~old_sum;
    assign old_field_inv = ~old_field;
    assign raw_sum       = (HALF_W + 2)'(old_sum_inv) + (HALF_W + 2)'(old_field_inv)
                           + (HALF_W + 2)'(new_field);
    assign fold_once = (HALF_W + 1)'(raw_sum[HALF_W-1:0]) + (HALF_W + 1)'(raw_sum[HALF_W+1:HALF_W]);
    assign fold_twice = fold_once[HALF_W-1:0] + HALF_W'(fold_once[HALF_W]);

    assign result[i*LANE_W+:HALF_W] = ~fold_twice;
    assign result[i*LANE_W+HALF_W+:HALF_W] = checksum[i*LANE_W+HALF_W+:HALF_W];
    assign byte_en[i*4+:4] = {2'b00, {2{lane_active[i]}}};
  end

endmodule
