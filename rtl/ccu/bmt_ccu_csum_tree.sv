// Carry-save tree over the checksum words of a block

module bmt_ccu_csum_tree #(
  parameter int unsigned NUM_WORDS = 32,
  parameter int unsigned WORD_W = 16,
  parameter int unsigned SUM_W = 21
) (
  input  logic [NUM_WORDS-1:0][WORD_W-1:0] words,
  output logic [    SUM_W-1:0]             sum,
  output logic [    SUM_W-1:0]             carry
);

  // Operand count after each 3:2 level
  function automatic int unsigned count_after(input int unsigned levels);
    int unsigned n;
    n = NUM_WORDS;
    for (int unsigned l = 0; l < levels; l++) begin
      n = 2 * (n / 3) + (n % 3);
    end
    return n;
  endfunction

  function automatic int unsigned level_count();
    int unsigned l;
    l = 0;
    while (count_after(
        l
    ) > 2) begin
      l++;
    end
    return l;
  endfunction

  localparam int unsigned LEVELS = level_count();

  logic [LEVELS:0][NUM_WORDS-1:0][SUM_W-1:0] operand;

  // Compress three operands into two per group, level by level
  always_comb begin
    operand = '0;
    for (int unsigned i = 0; i < NUM_WORDS; i++) begin
      operand[0][i] = SUM_W'(words[i]);
    end
    for (int unsigned l = 0; l < LEVELS; l++) begin
      for (int unsigned g = 0; g < count_after(l) / 3; g++) begin
        operand[l+1][2*g] = operand[l][3*g] ^ operand[l][3*g+1] ^ operand[l][3*g+2];
        operand[l+1][2*g+1] = ((operand[l][3*g] & operand[l][3*g+1])
                               | (operand[l][3*g] & operand[l][3*g+2])
                               | (operand[l][3*g+1] & operand[l][3*g+2])) << 1;
      end
      for (int unsigned r = 0; r < count_after(l) % 3; r++) begin
        operand[l+1][2*(count_after(l)/3)+r] = operand[l][3*(count_after(l)/3)+r];
      end
    end
  end

  assign sum   = operand[LEVELS][0];
  assign carry = operand[LEVELS][1];

endmodule
