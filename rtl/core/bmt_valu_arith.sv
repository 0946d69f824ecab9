// Vector lane arithmetic and compare

module bmt_valu_arith
  import bmt_pkg::*;
#(
  localparam int unsigned LANE_BYTES = LANE_W / 8,
  localparam int unsigned SUM_W      = LANE_W + LANE_BYTES
) (
  input  logic [    LANE_W-1:0] opnd_a,
  input  logic [    LANE_W-1:0] opnd_b,
  input  esz_e                  size,
  input  logic [           5:0] fn,
  input  logic                  compare,
  output logic [    LANE_W-1:0] result,
  output logic [LANE_BYTES-1:0] cond
);

  logic                       subtract;
  logic [LANE_BYTES-2:0]      join_next;
  logic [    LANE_W-1:0]      addend_b;
  logic [     SUM_W-1:0]      sum_a;
  logic [     SUM_W-1:0]      sum_b;
  logic [     SUM_W-1:0]      sum;
  logic [LANE_BYTES-1:0][7:0] sum_bytes;
  logic [LANE_BYTES-1:0]      byte_carry;
  logic [LANE_BYTES-1:0]      byte_equal;
  logic [LANE_BYTES-1:0]      elem_carry;
  logic [LANE_BYTES-1:0]      elem_sign_a;
  logic [LANE_BYTES-1:0]      elem_sign_b;
  logic [LANE_BYTES-1:0]      elem_equal;
  logic [LANE_BYTES-1:0]      elem_less;
  logic [LANE_BYTES-1:0]      elem_less_unsigned;
  logic [    LANE_W-1:0]      shift_left;
  logic [    LANE_W-1:0]      shift_right;
  logic [    LANE_W-1:0]      shift_arith;
  logic [LANE_BYTES-1:0][7:0] byte_a;
  logic [LANE_BYTES-1:0][7:0] byte_b;
  logic [LANE_BYTES-1:0][7:0] byte_min;
  logic [LANE_BYTES-1:0][7:0] byte_max;
  logic [LANE_BYTES-1:0][7:0] byte_min_unsigned;
  logic [LANE_BYTES-1:0][7:0] byte_max_unsigned;

  assign byte_a   = opnd_a;
  assign byte_b   = opnd_b;

  // Decide which functions subtract
  assign subtract = compare || (fn inside {VFN_SUB, VFN_MIN, VFN_MAX, VFN_MINU, VFN_MAXU});

  // Join bytes into elements
  always_comb begin
    join_next[0] = (size != ESZ_8);
    join_next[1] = (size == ESZ_32);
    join_next[2] = (size != ESZ_8);
  end

  // Build the partitioned adder operands
  // A guard bit sits above every byte. Guards of 1 and 0 pass the carry into
  // the next byte of the same element, 0 and 0 stop it for an add, and 1 and 1
  // inject the +1 of a subtract into the next element. The guard's sum bit is
  // the carry out of the byte below whenever the boundary is not joined.
  assign addend_b = subtract ? ~opnd_b : opnd_b;

  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      sum_a[9*k+:8] = opnd_a[8*k+:8];
      sum_b[9*k+:8] = addend_b[8*k+:8];
      if (k < LANE_BYTES - 1) begin
        sum_a[9*k+8] = join_next[k] | subtract;
        sum_b[9*k+8] = ~join_next[k] & subtract;
      end else begin
        sum_a[9*k+8] = 1'b0;
        sum_b[9*k+8] = 1'b0;
      end
    end
  end

  assign sum = sum_a + sum_b + SUM_W'(subtract);

  // Split the sum into bytes and carries
  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      sum_bytes[k]  = sum[9*k+:8];
      byte_carry[k] = sum[9*k+8];
      byte_equal[k] = (byte_a[k] == byte_b[k]);
    end
  end

  // Spread element flags over the bytes of each element
  always_comb begin
    for (int unsigned k = 0; k < LANE_BYTES; k++) begin
      case (size)
        ESZ_8: begin
          elem_carry[k]  = byte_carry[k];
          elem_sign_a[k] = byte_a[k][7];
          elem_sign_b[k] = byte_b[k][7];
          elem_equal[k]  = byte_equal[k];
        end
        ESZ_16: begin
          elem_carry[k]  = byte_carry[k|1];
          elem_sign_a[k] = byte_a[k|1][7];
          elem_sign_b[k] = byte_b[k|1][7];
          elem_equal[k]  = byte_equal[k|1] & byte_equal[k&~1];
        end
        default: begin
          elem_carry[k]  = byte_carry[LANE_BYTES-1];
          elem_sign_a[k] = byte_a[LANE_BYTES-1][7];
          elem_sign_b[k] = byte_b[LANE_BYTES-1][7];
          elem_equal[k]  = &byte_equal;
        end
      endcase
      elem_less_unsigned[k] = ~elem_carry[k];
      elem_less[k]          = (elem_sign_a[k] ^ elem_sign_b[k]) ? elem_sign_a[k] : ~elem_carry[k];
    end
  end

  // Shift every element by its amount modulo the width
  always_comb begin
    case (size)
      ESZ_8: begin
        for (int unsigned k = 0; k < LANE_BYTES; k++) begin
          shift_left[8*k+:8]  = byte_a[k] << byte_b[k][2:0];
          shift_right[8*k+:8] = byte_a[k] >> byte_b[k][2:0];
          shift_arith[8*k+:8] = $signed(byte_a[k]) >>> byte_b[k][2:0];
        end
      end
      ESZ_16: begin
        for (int unsigned h = 0; h < LANE_BYTES / 2; h++) begin
          shift_left[16*h+:16]  = opnd_a[16*h+:16] << opnd_b[16*h+:4];
          shift_right[16*h+:16] = opnd_a[16*h+:16] >> opnd_b[16*h+:4];
          shift_arith[16*h+:16] = $signed(opnd_a[16*h+:16]) >>> opnd_b[16*h+:4];
        end
      end
      default: begin
        shift_left  = opnd_a << opnd_b[4:0];
        shift_right = opnd_a >> opnd_b[4:0];
        shift_arith = $signed(opnd_a) >>> opnd_b[4:0];
      end
    endcase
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

  // Select the element result
  always_comb begin
    case (fn)
      VFN_ADD, VFN_SUB: result = sum_bytes;
      VFN_AND:          result = opnd_a & opnd_b;
      VFN_OR:           result = opnd_a | opnd_b;
      VFN_XOR:          result = opnd_a ^ opnd_b;
      VFN_ANDN:         result = opnd_a & ~opnd_b;
      VFN_SLL:          result = shift_left;
      VFN_SRL:          result = shift_right;
      VFN_SRA:          result = shift_arith;
      VFN_MIN:          result = byte_min;
      VFN_MAX:          result = byte_max;
      VFN_MINU:         result = byte_min_unsigned;
      VFN_MAXU:         result = byte_max_unsigned;
      default:          result = '0;
    endcase
  end

  // Evaluate the compare function
  always_comb begin
    case (fn)
      VCMP_EQ:  cond = elem_equal;
      VCMP_NE:  cond = ~elem_equal;
      VCMP_LT:  cond = elem_less;
      VCMP_LE:  cond = elem_less | elem_equal;
      VCMP_LTU: cond = elem_less_unsigned;
      VCMP_LEU: cond = elem_less_unsigned | elem_equal;
      default:  cond = '0;
    endcase
  end

endmodule
