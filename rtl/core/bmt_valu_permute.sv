// Permute crossbar set-up, EX1

module bmt_valu_permute
  import bmt_pkg::*;
#(
  localparam int unsigned BYTE_IDX_W = $clog2(VBYTES)
) (
  input  op2_e                                  op,
  input  esz_e                                  size,
  input  logic [    VBYTES-1:0][           7:0] va,
  input  logic [    VBYTES-1:0][           7:0] vb,
  input  logic [BYTE_IDX_W-1:0]                 funnel_amount,
  input  logic [    VBYTES-1:0]                 take,
  output logic [    VBYTES-1:0][           7:0] xbar_src,
  output logic [    VBYTES-1:0][BYTE_IDX_W-1:0] xbar_idx,
  output logic [    VBYTES-1:0]                 xbar_hit,
  output logic                                  xbar_dest_mode
);

  logic [VBYTES-1:0][BYTE_IDX_W-1:0] shuffle_idx;
  logic [VBYTES-1:0][BYTE_IDX_W-1:0] funnel_idx;
  logic [VBYTES-1:0][           7:0] funnel_src;
  logic [VBYTES-1:0][BYTE_IDX_W-1:0] compress_idx;
  logic [VBYTES-1:0]                 compress_hit;

  // Find the source of every shuffle destination byte
  always_comb begin
    for (int unsigned d = 0; d < VBYTES; d++) begin
      case (size)
        ESZ_8:   shuffle_idx[d] = vb[d][BYTE_IDX_W-1:0];
        ESZ_16:  shuffle_idx[d] = {vb[d&~1][BYTE_IDX_W-2:0], 1'(d)};
        default: shuffle_idx[d] = {vb[d&~3][BYTE_IDX_W-3:0], 2'(d)};
      endcase
    end
  end

  // Fold the funnel shift into a rotate
  // Byte b of the 128-byte pair is used only when b lies in va at or above the
  // amount, or in vb below it, so one 64-byte source rotated by the amount
  // gives every destination byte.
  always_comb begin
    for (int unsigned b = 0; b < VBYTES; b++) begin
      funnel_src[b] = (BYTE_IDX_W'(b) >= funnel_amount) ? va[b] : vb[b];
      funnel_idx[b] = BYTE_IDX_W'(b) + funnel_amount;
    end
  end

  bmt_valu_compress u_compress (
    .size    (size),
    .take    (take),
    .dest_idx(compress_idx),
    .dest_hit(compress_hit)
  );

  // Choose the crossbar set-up
  always_comb begin
    xbar_src       = va;
    xbar_idx       = shuffle_idx;
    xbar_hit       = '1;
    xbar_dest_mode = 1'b1;
    case (op)
      OP2_VCOMP: begin
        xbar_idx       = compress_idx;
        xbar_hit       = compress_hit;
        xbar_dest_mode = 1'b0;
      end
      OP2_VFSH, OP2_VFSHI: begin
        xbar_src = funnel_src;
        xbar_idx = funnel_idx;
      end
      default: ;
    endcase
  end

endmodule
