// Fold step against the bitwise CRC, at a small size

module bmt_ccu_fold_prop #(
    parameter int unsigned HALF_W = 8,
    parameter int unsigned NUM_LANES = 2
) (
    input logic [2*HALF_W*NUM_LANES-1:0] acc,
    input logic [2*HALF_W*NUM_LANES-1:0] block,
    input logic [            HALF_W-1:0] poly
);

  localparam int unsigned BLOCK_W = 2 * HALF_W * NUM_LANES;

  logic [ HALF_W-1:0] k_high;
  logic [ HALF_W-1:0] k_low;
  logic [BLOCK_W-1:0] result;
  logic [ HALF_W-1:0] crc_two_blocks;
  logic [ HALF_W-1:0] crc_folded;

  // x^power modulo x^HALF_W + poly, by repeated multiplication by x
  function automatic logic [HALF_W-1:0] xpow(input int unsigned power, input logic [HALF_W-1:0] p);
    logic [HALF_W-1:0] value;
    logic              carry;
    value = HALF_W'(1);
    for (int unsigned i = 0; i < power; i++) begin
      carry = value[HALF_W-1];
      value = value << 1;
      if (carry) begin
        value = value ^ p;
      end
    end
    return value;
  endfunction

  // Shift-register CRC of a message, most significant bit first
  function automatic logic [HALF_W-1:0] bitwise_crc(input logic [2*BLOCK_W-1:0] message,
                                                    input logic [HALF_W-1:0] p);
    logic [HALF_W-1:0] register;
    logic              feedback;
    register = '0;
    for (int i = 2 * BLOCK_W - 1; i >= 0; i--) begin
      feedback = register[HALF_W-1] ^ message[i];
      register = register << 1;
      if (feedback) begin
        register = register ^ p;
      end
    end
    return register;
  endfunction

  assign k_high = xpow(BLOCK_W + HALF_W, poly);
  assign k_low  = xpow(BLOCK_W, poly);

  bmt_ccu_fold #(
      .HALF_W   (HALF_W),
      .NUM_LANES(NUM_LANES)
  ) u_fold (
      .acc   (acc),
      .block (block),
      .k_high(k_high),
      .k_low (k_low),
      .result(result)
  );

  assign crc_two_blocks = bitwise_crc({acc, block}, poly);
  assign crc_folded     = bitwise_crc({{BLOCK_W{1'b0}}, result}, poly);

  always_comb begin
    fold_equals_bitwise : assert (crc_folded == crc_two_blocks);
  end

endmodule
