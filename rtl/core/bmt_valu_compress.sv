// Compress destination positions

module bmt_valu_compress
  import bmt_pkg::*;
#(
  localparam int unsigned BYTE_IDX_W = $clog2(VBYTES),
  localparam int unsigned COUNT_W    = BYTE_IDX_W + 1
) (
  input  esz_e                              size,
  input  logic [VBYTES-1:0]                 take,
  output logic [VBYTES-1:0][BYTE_IDX_W-1:0] dest_idx,
  output logic [VBYTES-1:0]                 dest_hit
);

  logic [BYTE_IDX_W:0][ VBYTES-1:0][COUNT_W-1:0] count;
  logic [  VBYTES-1:0][COUNT_W-1:0]              count_below;

  // Count taken bases at and below every byte
  // A log-depth prefix keeps the count inside EX1. Level k holds sums over
  // 2^k bytes, so its upper bits are constant zero and trim away.
  for (genvar b = 0; b < VBYTES; b++) begin : g_leaf
    assign count[0][b] = COUNT_W'(take[b]);
  end

  for (genvar k = 0; k < BYTE_IDX_W; k++) begin : g_level
    for (genvar b = 0; b < VBYTES; b++) begin : g_byte
      if (b >= (1 << k)) begin : g_add
        assign count[k+1][b] = count[k][b] + count[k][b-(1<<k)];
      end else begin : g_pass
        assign count[k+1][b] = count[k][b];
      end
    end
  end

  // Count taken bases below every byte
  always_comb begin
    count_below[0] = '0;
    for (int unsigned b = 1; b < VBYTES; b++) begin
      count_below[b] = count[BYTE_IDX_W][b-1];
    end
  end

  // Place every byte of a taken element
  always_comb begin
    for (int unsigned b = 0; b < VBYTES; b++) begin
      case (size)
        ESZ_8: begin
          dest_idx[b] = count_below[b][BYTE_IDX_W-1:0];
          dest_hit[b] = take[b];
        end
        ESZ_16: begin
          dest_idx[b] = {count_below[b&~1][BYTE_IDX_W-2:0], 1'(b)};
          dest_hit[b] = take[b&~1];
        end
        default: begin
          dest_idx[b] = {count_below[b&~3][BYTE_IDX_W-3:0], 2'(b)};
          dest_hit[b] = take[b&~3];
        end
      endcase
    end
  end

endmodule
