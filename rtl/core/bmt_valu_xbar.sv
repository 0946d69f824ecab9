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

  logic [VBYTES-1:0][7:0] gathered;
  logic [VBYTES-1:0][7:0] scattered;

  // Gather in destination mode, where idx names the source of each destination byte
  always_comb begin
    for (int unsigned d = 0; d < VBYTES; d++) begin
      gathered[d] = src[idx[d]];
    end
  end

  // Scatter in source mode, where idx names the destination of each hit source byte
  // Indexes of hit bytes differ, so the OR merges nothing, and a destination
  // that no source reaches reads zero.
  always_comb begin
    scattered = '0;
    for (int unsigned b = 0; b < VBYTES; b++) begin
      scattered[idx[b]] = scattered[idx[b]] | (src[b] & {8{hit[b]}});
    end
  end

  assign dst = dest_mode ? gathered : scattered;

endmodule
