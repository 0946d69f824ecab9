// Fold accumulator and checksum accumulator

module bmt_ccu_accum
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                                prep_acc_valid_d2,
  input logic          [    CCU_BLOCK_W-1:0] prep_acc_poly_d2,
  input logic          [      CCU_CRC_W-1:0] prep_acc_k_high_d2,
  input logic          [      CCU_CRC_W-1:0] prep_acc_k_low_d2,
  input ccu_blk_meta_t                       prep_acc_meta_d2,
  input logic          [CCU_CSUM_TREE_W-1:0] prep_acc_csum_sum_d2,
  input logic          [CCU_CSUM_TREE_W-1:0] prep_acc_csum_carry_d2,

  output logic                           acc_red_valid_r1,
  output logic         [CCU_BLOCK_W-1:0] acc_red_high_r1,
  output logic         [CCU_BLOCK_W-1:0] acc_red_low_r1,
  output logic         [ CCU_FILL_W-2:0] acc_red_shift_r1,
  output ccu_red_tag_t                   acc_red_tag_r1,

  output logic acc_all_busy
);

  localparam int unsigned SHIFT_W = CCU_FILL_W - 1;

  logic [   CCU_BLOCK_W-1:0] acc_q;
  logic [   CCU_BLOCK_W-1:0] acc_feed;
  logic [   CCU_BLOCK_W-1:0] acc_next;
  logic                      block_whole;
  logic                      emit;

  logic [CCU_CSUM_ACC_W-1:0] csum_q;
  logic [CCU_CSUM_ACC_W-1:0] csum_feed;
  logic [CCU_CSUM_ACC_W-1:0] csum_half_sum;
  logic [CCU_CSUM_ACC_W-1:0] csum_half_carry;
  logic [CCU_CSUM_ACC_W-1:0] csum_next;

  // Start every command from a zero accumulator
  assign acc_feed = prep_acc_meta_d2.first ? '0 : acc_q;

  bmt_ccu_fold #(
    .HALF_W   (CCU_CRC_W),
    .NUM_LANES(CCU_NUM_LANES)
  ) u_fold (
    .acc   (acc_feed),
    .block (prep_acc_poly_d2),
    .k_high(prep_acc_k_high_d2),
    .k_low (prep_acc_k_low_d2),
    .result(acc_next)
  );

  // Feed the accumulator back in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (prep_acc_valid_d2) begin
      acc_q <= acc_next;
    end
  end

  // Add the block's carry-save pair to the running sum
  assign csum_feed = prep_acc_meta_d2.first ? '0 : csum_q;
  assign csum_half_sum   = csum_feed ^ CCU_CSUM_ACC_W'(prep_acc_csum_sum_d2)
                           ^ CCU_CSUM_ACC_W'(prep_acc_csum_carry_d2);
  assign csum_half_carry = ((csum_feed & CCU_CSUM_ACC_W'(prep_acc_csum_sum_d2))
                            | (csum_feed & CCU_CSUM_ACC_W'(prep_acc_csum_carry_d2))
                            | (CCU_CSUM_ACC_W'(prep_acc_csum_sum_d2)
                               & CCU_CSUM_ACC_W'(prep_acc_csum_carry_d2))) << 1;
  assign csum_next = csum_half_sum + csum_half_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csum_q <= '0;
    end else if (prep_acc_valid_d2) begin
      csum_q <= csum_next;
    end
  end

  // Hand the last block of a command to the reducer
  assign block_whole = (prep_acc_meta_d2.fill == CCU_FILL_W'(CCU_BLOCK_BYTES))
                       || (prep_acc_meta_d2.fill == '0);
  assign emit = prep_acc_valid_d2 && prep_acc_meta_d2.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_red_valid_r1 <= 1'b0;
    end else begin
      acc_red_valid_r1 <= emit;
    end
  end

  // A partial tail leaves the accumulator unfolded for the reducer's shift
  always_ff @(posedge clk) begin
    if (emit) begin
      acc_red_high_r1 <= block_whole ? '0 : acc_feed;
      acc_red_low_r1 <= block_whole ? acc_next : prep_acc_poly_d2;
      acc_red_shift_r1 <= block_whole ? '0
                          : SHIFT_W'(CCU_FILL_W'(CCU_BLOCK_BYTES) - prep_acc_meta_d2.fill);
      acc_red_tag_r1 <= '{info: prep_acc_meta_d2.info, csum: csum_next};
    end
  end

  assign acc_all_busy = prep_acc_valid_d2 || acc_red_valid_r1;

endmodule
