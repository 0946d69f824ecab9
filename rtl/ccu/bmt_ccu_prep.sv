// Block preparation for the fold and the checksum

module bmt_ccu_prep
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                            rd_prep_valid_d1,
  input logic          [CCU_BLOCK_W-1:0] rd_prep_data_d1,
  input ccu_blk_meta_t                   rd_prep_meta_d1,
  input logic          [NUM_CRC_CTX-1:0] ctx_prep_reflect,
  input ccu_kset_t     [NUM_CRC_CTX-1:0] ctx_all_kset,

  output logic                                prep_acc_valid_d2,
  output logic          [    CCU_BLOCK_W-1:0] prep_acc_poly_d2,
  output logic          [      CCU_CRC_W-1:0] prep_acc_k_high_d2,
  output logic          [      CCU_CRC_W-1:0] prep_acc_k_low_d2,
  output ccu_blk_meta_t                       prep_acc_meta_d2,
  output logic          [CCU_CSUM_TREE_W-1:0] prep_acc_csum_sum_d2,
  output logic          [CCU_CSUM_TREE_W-1:0] prep_acc_csum_carry_d2
);

  localparam int unsigned INIT_BYTES = CCU_CRC_W / 8;

  logic                                            reflect;
  ccu_kset_t                                       kset;
  logic      [CCU_BLOCK_BYTES-1:0][           7:0] data_byte;
  logic      [CCU_BLOCK_BYTES-1:0]                 byte_valid;
  logic      [CCU_BLOCK_BYTES-1:0][           7:0] masked_byte;
  logic      [CCU_BLOCK_BYTES-1:0][           7:0] crc_byte;
  logic      [CCU_BLOCK_BYTES-1:0][           7:0] reversed_byte;
  logic      [    CCU_BLOCK_W-1:0]                 poly;
  logic      [ CCU_CSUM_WORDS-1:0][CCU_CSUM_W-1:0] csum_word;
  logic      [CCU_CSUM_TREE_W-1:0]                 csum_sum;
  logic      [CCU_CSUM_TREE_W-1:0]                 csum_carry;

  assign reflect   = ctx_prep_reflect[rd_prep_meta_d1.info.ctx];
  assign kset      = ctx_all_kset[rd_prep_meta_d1.info.ctx];
  assign data_byte = rd_prep_data_d1;

  // Mask every byte before any step reads it, so that the block settles in one pass
  always_comb begin
    for (int unsigned j = 0; j < CCU_BLOCK_BYTES; j++) begin
      // Zero the bytes past the region
      byte_valid[j] = CCU_FILL_W'(j) < rd_prep_meta_d1.fill;
      masked_byte[j] = byte_valid[j] ? data_byte[j] : 8'h00;
      for (int unsigned b = 0; b < 8; b++) begin
        reversed_byte[j][b] = masked_byte[j][7-b];
      end
    end

    for (int unsigned j = 0; j < CCU_BLOCK_BYTES; j++) begin
      // Reflect the input bits, then add the initial accumulator
      crc_byte[j] = reflect ? reversed_byte[j] : masked_byte[j];
      if (rd_prep_meta_d1.first && (j < INIT_BYTES) && byte_valid[j]) begin
        crc_byte[j] = crc_byte[j] ^ kset[K_INIT][CCU_CRC_W-1-8*j-:8];
      end

      // Place byte 0 at the top of the block polynomial
      poly[CCU_BLOCK_W-1-8*j-:8] = crc_byte[j];
    end

    // Form big-endian words counted from the region start
    for (int unsigned w = 0; w < CCU_CSUM_WORDS; w++) begin
      csum_word[w] = {masked_byte[2*w], masked_byte[2*w+1]};
    end
  end

  bmt_ccu_csum_tree #(
    .NUM_WORDS(CCU_CSUM_WORDS),
    .WORD_W   (CCU_CSUM_W),
    .SUM_W    (CCU_CSUM_TREE_W)
  ) u_csum_tree (
    .words(csum_word),
    .sum  (csum_sum),
    .carry(csum_carry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_acc_valid_d2 <= 1'b0;
    end else begin
      prep_acc_valid_d2 <= rd_prep_valid_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_prep_valid_d1) begin
      prep_acc_poly_d2       <= poly;
      prep_acc_k_high_d2     <= kset[K_FOLD_HIGH];
      prep_acc_k_low_d2      <= kset[K_FOLD_LOW];
      prep_acc_meta_d2       <= rd_prep_meta_d1;
      prep_acc_csum_sum_d2   <= csum_sum;
      prep_acc_csum_carry_d2 <= csum_carry;
    end
  end

endmodule
