// Permute byte crossbar, EX2

module bmt_valu_xbar
  import bmt_pkg::*;
#(
  localparam int unsigned BYTE_IDX_W = $clog2(VBYTES)
) (
  input  logic [VBYTES-1:0][           7:0] src,
  input  logic [VBYTES-1:0][BYTE_IDX_W-1:0] idx,
  input  logic [VBYTES-1:0]                 hit,
  input  logic                              dest_mode,
  output logic [VBYTES-1:0][           7:0] dst
);

  // Hold bytes and selects as arrays of words
  // A simulator then indexes them directly in its loops instead of cutting
  // one byte out of a 512-bit vector for every term.
  logic [       7:0] src_byte  [VBYTES];
  logic [VBYTES-1:0] idx_onehot[VBYTES];
  logic [VBYTES-1:0] route     [VBYTES];
  logic [       7:0] dst_byte  [VBYTES];

  // Decode every index
  always_comb begin
    for (int unsigned x = 0; x < VBYTES; x++) begin
      src_byte[x]   = src[x];
      idx_onehot[x] = VBYTES'(1) << idx[x];
    end
  end

  // Route source byte b to destination byte d
  // In destination mode idx names the source of each destination byte. In
  // source mode idx names the destination of each hit source byte, and a
  // destination that no source reaches reads zero.
  always_comb begin
    for (int unsigned d = 0; d < VBYTES; d++) begin
      for (int unsigned b = 0; b < VBYTES; b++) begin
        route[d][b] = dest_mode ? idx_onehot[d][b] : (hit[b] & idx_onehot[b][d]);
      end
    end
  end

  // Gather the routed bytes
  always_comb begin
    for (int unsigned d = 0; d < VBYTES; d++) begin
      dst_byte[d] = '0;
      for (int unsigned b = 0; b < VBYTES; b++) begin
        dst_byte[d] = dst_byte[d] | (src_byte[b] & {8{route[d][b]}});
      end
      dst[d] = dst_byte[d];
    end
  end

endmodule
