// Vector lane arithmetic and compare

module bmt_valu_arith
  import bmt_pkg::*;
  import bmt_valu_pkg::*;
#(
  localparam int unsigned LANE_BYTES = LANE_W / 8,
  localparam int unsigned SHAMT_W    = $clog2(LANE_W)
) (
  input  logic             [    LANE_W-1:0]              opnd_a,
  input  logic             [    LANE_W-1:0]              opnd_b,
  input  logic             [LANE_BYTES-1:0][SHAMT_W-1:0] shift_amount,
  input  valu_arith_ctrl_t [LANE_BYTES-1:0]              ctrl,
  output logic             [    LANE_W-1:0]              result,
  output logic             [LANE_BYTES-1:0]              cond
);

  logic [LANE_BYTES-1:0]      subtract;
  logic [LANE_BYTES-2:0]      join_next;
  logic [    LANE_W-1:0]      addend_b;
  logic [LANE_BYTES-1:0][8:0] sum_carry_zero;
  logic [LANE_BYTES-1:0][8:0] sum_carry_one;
  logic [LANE_BYTES-1:0][7:0] sum_bytes;
  logic [LANE_BYTES-1:0]      byte_carry;
  logic [LANE_BYTES-1:0]      byte_equal;
  logic [LANE_BYTES-1:0]      elem_carry;
  logic [LANE_BYTES-1:0]      elem_sign_a;
  logic [LANE_BYTES-1:0]      elem_sign_b;
  logic [LANE_BYTES-1:0]      elem_equal;
  logic [LANE_BYTES-1:0]      elem_less;
  logic [LANE_BYTES-1:0]      elem_less_unsigned;
  logic [    LANE_W-1:0]      shift_left_8;
  logic [    LANE_W-1:0]      shift_right_8;
  logic [    LANE_W-1:0]      shift_arith_8;
  logic [    LANE_W-1:0]      shift_left_16;
  logic [    LANE_W-1:0]      shift_right_16;
  logic [    LANE_W-1:0]      shift_arith_16;
  logic [    LANE_W-1:0]      shift_left_32;
  logic [    LANE_W-1:0]      shift_right_32;
  logic [    LANE_W-1:0]      shift_arith_32;
  logic [LANE_BYTES-1:0][7:0] shift_left;
  logic [LANE_BYTES-1:0][7:0] shift_right;
  logic [LANE_BYTES-1:0][7:0] shift_arith;
  logic [LANE_BYTES-1:0][7:0] byte_a;
  logic [LANE_BYTES-1:0][7:0] byte_b;
  logic [LANE_BYTES-1:0][7:0] byte_min;
  logic [LANE_BYTES-1:0][7:0] byte_max;
  logic [LANE_BYTES-1:0][7:0] byte_min_unsigned;
  logic [LANE_BYTES-1:0][7:0] byte_max_unsigned;

  assign byte_a = opnd_a;
  assign byte_b = opnd_b;

  // Take the decoded subtract and element joins, each byte from its own copy
  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      subtract[k] = ctrl[k].subtract;
    end
    for (int unsigned k = 0; k < LANE_BYTES - 1; k++) begin
      join_next[k] = ctrl[k].join_next;
    end
  end

  // Drop the join above the top byte, which ends the lane
  logic unused_join;
  assign unused_join = ctrl[LANE_BYTES-1].join_next;

  // Add every byte for a carry-in of zero and of one
  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      addend_b[8*k+:8]  = opnd_b[8*k+:8] ^ {8{subtract[k]}};
      sum_carry_zero[k] = 9'(byte_a[k]) + 9'(addend_b[8*k+:8]);
      sum_carry_one[k]  = 9'(byte_a[k]) + 9'(addend_b[8*k+:8]) + 9'd1;
    end
  end

  // Select each byte by the carry from below
  // A joined boundary passes the carry of the byte below. Any other boundary
  // starts an element, whose carry-in is the +1 of a subtract.
  always_comb begin
    logic carry;
    carry = subtract[0];
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      if (k != 0) begin
        if (!join_next[k-1]) begin
          carry = subtract[k];
        end
      end
      {carry, sum_bytes[k]} = carry ? sum_carry_one[k] : sum_carry_zero[k];
      byte_carry[k] = carry;
    end
  end

  // Compare the bytes
  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      byte_equal[k] = (byte_a[k] == byte_b[k]);
    end
  end

  // Spread element flags over the bytes of each element
  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      if (ctrl[k].size_8) begin
        elem_carry[k]  = byte_carry[k];
        elem_sign_a[k] = byte_a[k][7];
        elem_sign_b[k] = byte_b[k][7];
        elem_equal[k]  = byte_equal[k];
      end else if (ctrl[k].size_16) begin
        elem_carry[k]  = byte_carry[k|1];
        elem_sign_a[k] = byte_a[k|1][7];
        elem_sign_b[k] = byte_b[k|1][7];
        elem_equal[k]  = byte_equal[k|1] & byte_equal[k&~1];
      end else begin
        elem_carry[k]  = byte_carry[LANE_BYTES-1];
        elem_sign_a[k] = byte_a[LANE_BYTES-1][7];
        elem_sign_b[k] = byte_b[LANE_BYTES-1][7];
        elem_equal[k]  = &byte_equal;
      end
      elem_less_unsigned[k] = ~elem_carry[k];
      elem_less[k]          = (elem_sign_a[k] ^ elem_sign_b[k]) ? elem_sign_a[k] : ~elem_carry[k];
    end
  end

  // Shift every element by its amount modulo the width
  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      shift_left_8[8*k+:8]  = byte_a[k] << shift_amount[k][2:0];
      shift_right_8[8*k+:8] = byte_a[k] >> shift_amount[k][2:0];
      shift_arith_8[8*k+:8] = $signed(byte_a[k]) >>> shift_amount[k][2:0];
    end
    for (int unsigned h = 0; h < LANE_BYTES / 2; h++) begin
      shift_left_16[16*h+:16]  = opnd_a[16*h+:16] << shift_amount[2*h][3:0];
      shift_right_16[16*h+:16] = opnd_a[16*h+:16] >> shift_amount[2*h][3:0];
      shift_arith_16[16*h+:16] = $signed(opnd_a[16*h+:16]) >>> shift_amount[2*h][3:0];
    end
    shift_left_32  = opnd_a << shift_amount[0];
    shift_right_32 = opnd_a >> shift_amount[0];
    shift_arith_32 = $signed(opnd_a) >>> shift_amount[0];
  end

  // Pick the shift of the element size for every byte
  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      if (ctrl[k].size_8) begin
        shift_left[k]  = shift_left_8[8*k+:8];
        shift_right[k] = shift_right_8[8*k+:8];
        shift_arith[k] = shift_arith_8[8*k+:8];
      end else if (ctrl[k].size_16) begin
        shift_left[k]  = shift_left_16[8*k+:8];
        shift_right[k] = shift_right_16[8*k+:8];
        shift_arith[k] = shift_arith_16[8*k+:8];
      end else begin
        shift_left[k]  = shift_left_32[8*k+:8];
        shift_right[k] = shift_right_32[8*k+:8];
        shift_arith[k] = shift_arith_32[8*k+:8];
      end
    end
  end

  // Pick minimum and maximum per element
  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      byte_min[k]          = elem_less[k] ? byte_a[k] : byte_b[k];
      byte_max[k]          = elem_less[k] ? byte_b[k] : byte_a[k];
      byte_min_unsigned[k] = elem_less_unsigned[k] ? byte_a[k] : byte_b[k];
      byte_max_unsigned[k] = elem_less_unsigned[k] ? byte_b[k] : byte_a[k];
    end
  end

  // Select the element result and the compare of every byte
  // The function selects are one-hot, so an AND-OR replaces the case on fn.
  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      result[8*k+:8] = ({8{ctrl[k].fn_sum}} & sum_bytes[k])
                     | ({8{ctrl[k].fn_and}} & (byte_a[k] & byte_b[k]))
                     | ({8{ctrl[k].fn_or}} & (byte_a[k] | byte_b[k]))
                     | ({8{ctrl[k].fn_xor}} & (byte_a[k] ^ byte_b[k]))
                     | ({8{ctrl[k].fn_andn}} & (byte_a[k] & ~byte_b[k]))
                     | ({8{ctrl[k].fn_sll}} & shift_left[k])
                     | ({8{ctrl[k].fn_srl}} & shift_right[k])
                     | ({8{ctrl[k].fn_sra}} & shift_arith[k])
                     | ({8{ctrl[k].fn_min}} & byte_min[k])
                     | ({8{ctrl[k].fn_max}} & byte_max[k])
                     | ({8{ctrl[k].fn_minu}} & byte_min_unsigned[k])
                     | ({8{ctrl[k].fn_maxu}} & byte_max_unsigned[k]);
      cond[k] = (ctrl[k].cmp_equal & elem_equal[k])
              | (ctrl[k].cmp_not_equal & ~elem_equal[k])
              | (ctrl[k].cmp_less & elem_less[k])
              | (ctrl[k].cmp_less_unsigned & elem_less_unsigned[k]);
    end
  end

endmodule
