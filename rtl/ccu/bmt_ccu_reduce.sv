// CRC reduction pipeline and result write

module bmt_ccu_reduce
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                           acc_red_valid_r1,
  input logic         [CCU_BLOCK_W-1:0] acc_red_high_r1,
  input logic         [CCU_BLOCK_W-1:0] acc_red_low_r1,
  input logic         [ CCU_FILL_W-2:0] acc_red_shift_r1,
  input ccu_red_tag_t                   acc_red_tag_r1,
  input ccu_config_t  [NUM_CRC_CTX-1:0] ctx_all_config,
  input ccu_kset_t    [NUM_CRC_CTX-1:0] ctx_all_kset,

  output sreg_wr_t [              1:0] red_pipe_sreg_wr,
  output logic                         red_ctx_done_valid,
  output logic     [CCU_CTX_IDX_W-1:0] red_ctx_done_idx,

  output logic                            red_guard_due_r5,
  output logic                            red_guard_valid_r7,
  output logic        [CCU_ELEMENT_W-1:0] red_guard_element_r7,
  output logic                            red_guard_last_r7,
  output logic        [   VREG_IDX_W-1:0] red_guard_dst_r7,
  output logic        [  CCU_WIDTH_W-1:0] red_guard_width_r7,
  output logic        [    CCU_CRC_W-1:0] red_guard_crc_r7,

  output logic red_all_busy
);

  localparam int unsigned W = CCU_CRC_W;
  localparam int unsigned PROD_W = 2 * W - 1;
  localparam int unsigned RED_LANE_W = CCU_LANE_W;
  localparam int unsigned NARROW_MAX = 32;
  localparam int unsigned LANE_K[6] = '{
      K_LANE1_LOW,
      K_LANE1_HIGH,
      K_LANE2_LOW,
      K_LANE2_HIGH,
      K_LANE3_LOW,
      K_LANE3_HIGH
  };

  // Stage valids, shifted tail in bit 0
  localparam int unsigned STAGES = 6;
  logic         [       STAGES-1:0]             stage_valid_q;

  // Shifted tail
  logic                                         shift_valid_r2;
  logic         [  CCU_BLOCK_W-1:0]             shift_high_r2;
  logic         [  CCU_BLOCK_W-1:0]             shift_low_r2;
  ccu_red_tag_t                                 shift_tag_r2;
  logic         [2*CCU_BLOCK_W-1:0]             joined;

  // Tail folded
  logic                                         tail_valid_r3;
  logic         [  CCU_BLOCK_W-1:0]             tail_acc_r3;
  ccu_red_tag_t                                 tail_tag_r3;
  logic         [  CCU_BLOCK_W-1:0]             tail_acc;
  ccu_kset_t                                    kset_r2;

  // Lanes folded to 128 bits
  logic                                         lane_valid_r4;
  logic         [   RED_LANE_W-1:0]             lane_sum_r4;
  ccu_red_tag_t                                 lane_tag_r4;
  ccu_kset_t                                    kset_r3;
  logic         [              5:0][PROD_W-1:0] lane_prod;
  logic         [   RED_LANE_W-1:0]             lane_sum;

  // Product by x^64
  logic                                         wide_valid_r5;
  logic         [   RED_LANE_W-1:0]             wide_r5;
  ccu_red_tag_t                                 wide_tag_r5;
  ccu_kset_t                                    kset_r4;
  logic         [       PROD_W-1:0]             wide_prod;

  // Barrett quotient
  logic                                         quot_valid_r6;
  logic         [            W-1:0]             quot_r6;
  logic         [            W-1:0]             quot_low_r6;
  ccu_red_tag_t                                 quot_tag_r6;
  ccu_kset_t                                    kset_r5;
  // Only the high half of this product is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       PROD_W-1:0]             quot_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  // Remainder in the internal domain
  logic                                         rem_valid_r7;
  logic         [            W-1:0]             rem_r7;
  ccu_red_tag_t                                 rem_tag_r7;
  ccu_kset_t                                    kset_r6;
  // Only the low half of this product is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       PROD_W-1:0]             rem_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [            W-1:0]             init_short;

  // Output stage
  ccu_config_t                                  cfg_r7;
  logic         [            W-1:0]             rem_reversed;
  logic         [            W-1:0]             crc_value;
  logic         [            W-1:0]             width_mask;
  logic         [   CCU_CSUM_W-1:0]             csum_value;
  sreg_wr_t     [              1:0]             result_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], acc_red_valid_r1};
    end
  end

  assign shift_valid_r2 = stage_valid_q[0];
  assign tail_valid_r3 = stage_valid_q[1];
  assign lane_valid_r4 = stage_valid_q[2];
  assign wide_valid_r5 = stage_valid_q[3];
  assign quot_valid_r6 = stage_valid_q[4];
  assign rem_valid_r7 = stage_valid_q[5];

  // Join the accumulator and the tail bytes and shift them together
  assign joined = {acc_red_high_r1, acc_red_low_r1} >> (8 * acc_red_shift_r1);

  always_ff @(posedge clk) begin
    if (acc_red_valid_r1) begin
      shift_high_r2 <= joined[2*CCU_BLOCK_W-1:CCU_BLOCK_W];
      shift_low_r2 <= joined[CCU_BLOCK_W-1:0];
      shift_tag_r2 <= acc_red_tag_r1;
      // Add both seed halves to the sum
      shift_tag_r2.csum      <= acc_red_tag_r1.csum
                                + CCU_CSUM_ACC_W'(acc_red_tag_r1.info.seed[XLEN-1:CCU_CSUM_W])
                                + CCU_CSUM_ACC_W'(acc_red_tag_r1.info.seed[CCU_CSUM_W-1:0]);
    end
  end

  // Fold the bits shifted out of the accumulator once more
  assign kset_r2 = ctx_all_kset[shift_tag_r2.info.ctx];

  bmt_ccu_fold #(
    .HALF_W   (W),
    .NUM_LANES(CCU_NUM_LANES)
  ) u_tail_fold (
    .acc   (shift_high_r2),
    .block (shift_low_r2),
    .k_high(kset_r2[K_FOLD_HIGH]),
    .k_low (kset_r2[K_FOLD_LOW]),
    .result(tail_acc)
  );

  always_ff @(posedge clk) begin
    if (shift_valid_r2) begin
      tail_acc_r3 <= tail_acc;
      tail_tag_r3 <= shift_tag_r2;
      // Fold the sum to 17 bits
      tail_tag_r3.csum <= CCU_CSUM_ACC_W'(shift_tag_r2.csum[CCU_CSUM_W-1:0])
                          + CCU_CSUM_ACC_W'(shift_tag_r2.csum[CCU_CSUM_ACC_W-1:CCU_CSUM_W]);
    end
  end

  // Fold lanes 3, 2 and 1 onto lane 0
  assign kset_r3 = ctx_all_kset[tail_tag_r3.info.ctx];

  for (genvar p = 0; p < 6; p++) begin : g_lane_mul
    bmt_ccu_clmul #(
      .WIDTH(W)
    ) u_mul (
      .a      (tail_acc_r3[RED_LANE_W+p*W+:W]),
      .b      (kset_r3[LANE_K[p]]),
      .product(lane_prod[p])
    );
  end

  always_comb begin
    lane_sum = tail_acc_r3[RED_LANE_W-1:0];
    for (int unsigned p = 0; p < 6; p++) begin
      lane_sum = lane_sum ^ RED_LANE_W'(lane_prod[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (tail_valid_r3) begin
      lane_sum_r4 <= lane_sum;
      lane_tag_r4 <= tail_tag_r3;
      // Add the end-around carry
      lane_tag_r4.csum <= CCU_CSUM_ACC_W'(tail_tag_r3.csum[CCU_CSUM_W-1:0])
                          + CCU_CSUM_ACC_W'(tail_tag_r3.csum[CCU_CSUM_W]);
    end
  end

  // Multiply by x^64, moving the high half by x^128
  assign kset_r4 = ctx_all_kset[lane_tag_r4.info.ctx];

  bmt_ccu_clmul #(
    .WIDTH(W)
  ) u_wide_mul (
    .a      (lane_sum_r4[RED_LANE_W-1:W]),
    .b      (kset_r4[K_LANE1_LOW]),
    .product(wide_prod)
  );

  always_ff @(posedge clk) begin
    if (lane_valid_r4) begin
      wide_r5     <= RED_LANE_W'(wide_prod) ^ {lane_sum_r4[W-1:0], W'(0)};
      wide_tag_r5 <= lane_tag_r4;
    end
  end

  // Barrett quotient of the high half
  assign kset_r5 = ctx_all_kset[wide_tag_r5.info.ctx];

  bmt_ccu_clmul #(
    .WIDTH(W)
  ) u_quot_mul (
    .a      (wide_r5[RED_LANE_W-1:W]),
    .b      (kset_r5[K_BARRETT_MU]),
    .product(quot_prod)
  );

  always_ff @(posedge clk) begin
    if (wide_valid_r5) begin
      quot_r6     <= wide_r5[RED_LANE_W-1:W] ^ W'(quot_prod[PROD_W-1:W]);
      quot_low_r6 <= wide_r5[W-1:0];
      quot_tag_r6 <= wide_tag_r5;
    end
  end

  // Subtract the quotient times the polynomial, then the short-message part of INIT
  assign kset_r6 = ctx_all_kset[quot_tag_r6.info.ctx];

  bmt_ccu_clmul #(
    .WIDTH(W)
  ) u_rem_mul (
    .a      (quot_r6),
    .b      (kset_r6[K_BARRETT_POLY]),
    .product(rem_prod)
  );

  assign init_short = quot_tag_r6.info.short_len
                      ? (kset_r6[K_INIT] << (8 * quot_tag_r6.info.len_low))
                      : '0;

  always_ff @(posedge clk) begin
    if (quot_valid_r6) begin
      rem_r7     <= quot_low_r6 ^ rem_prod[W-1:0] ^ init_short ^ kset_r6[K_XOROUT];
      rem_tag_r7 <= quot_tag_r6;
    end
  end

  // Align the CRC for output and finish the checksum
  assign cfg_r7 = ctx_all_config[rem_tag_r7.info.ctx];
  for (genvar b = 0; b < W; b++) begin : g_reverse
    assign rem_reversed[b] = rem_r7[W-1-b];
  end

  assign crc_value = cfg_r7.reflect ? rem_reversed : (rem_r7 >> (6'(W) - cfg_r7.width[5:0]));

  always_comb begin
    csum_value = ~rem_tag_r7.csum[CCU_CSUM_W-1:0];
    if (rem_tag_r7.info.zero_ffff && (csum_value == '0)) begin
      csum_value = '1;
    end
  end

  // Write rd, and rd+1 for a wide CRC or for both results
  always_comb begin
    result_wr          = '0;
    result_wr[0].valid = rem_valid_r7 && !rem_tag_r7.info.guard;
    result_wr[0].idx   = rem_tag_r7.info.dst;
    result_wr[1].idx   = rem_tag_r7.info.dst + 1'b1;
    case (rem_tag_r7.info.mode)
      CMODE_CSUM: begin
        result_wr[0].data = XLEN'(csum_value);
      end
      CMODE_BOTH: begin
        result_wr[0].data  = crc_value[XLEN-1:0];
        result_wr[1].valid = result_wr[0].valid;
        result_wr[1].data  = XLEN'(csum_value);
      end
      default: begin
        result_wr[0].data  = crc_value[XLEN-1:0];
        result_wr[1].valid = result_wr[0].valid && (cfg_r7.width > CCU_WIDTH_W'(NARROW_MAX));
        result_wr[1].data  = crc_value[W-1:XLEN];
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_pipe_sreg_wr   <= '0;
      red_ctx_done_valid <= 1'b0;
      red_ctx_done_idx   <= '0;
    end else begin
      red_pipe_sreg_wr   <= result_wr;
      red_ctx_done_valid <= rem_valid_r7 && rem_tag_r7.info.mode[0] && rem_tag_r7.info.cmd_last;
      red_ctx_done_idx   <= rem_tag_r7.info.ctx;
    end
  end

  // Hand guard results to the collector, and warn it three cycles before a
  // write. The CRC is masked to its width, because constants that do not match
  // the width can leave bits above it, and an element must be zero-extended.
  assign width_mask           = ~({W{1'b1}} << cfg_r7.width);
  assign red_guard_due_r5     = wide_valid_r5 && wide_tag_r5.info.guard
                                && wide_tag_r5.info.cmd_last;
  assign red_guard_valid_r7   = rem_valid_r7 && rem_tag_r7.info.guard;
  assign red_guard_element_r7 = rem_tag_r7.info.element;
  assign red_guard_last_r7    = rem_tag_r7.info.cmd_last;
  assign red_guard_dst_r7     = rem_tag_r7.info.dst;
  assign red_guard_width_r7   = cfg_r7.width;
  assign red_guard_crc_r7     = crc_value & width_mask;

  assign red_all_busy = acc_red_valid_r1 || (stage_valid_q != '0);

endmodule
