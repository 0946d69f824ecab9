// Vector register lane bank

module bmt_vrf_bank
  import bmt_pkg::*;
#(
  parameter  int unsigned NUM_RD     = 7,
  parameter  int unsigned NUM_WR     = 4,
  localparam int unsigned LANE_BYTES = LANE_W / 8
) (
  input logic clk,

  input  logic [NUM_RD-1:0][VREG_IDX_W-1:0] rd_idx,
  output logic [NUM_RD-1:0][    LANE_W-1:0] rd_data,

  input logic [NUM_WR-1:0]                 wr_valid,
  input logic [NUM_WR-1:0][VREG_IDX_W-1:0] wr_idx,
  input logic [NUM_WR-1:0][LANE_BYTES-1:0] wr_byte_en,
  input logic [NUM_WR-1:0][    LANE_W-1:0] wr_data
);

  logic [NUM_VREGS-1:0][LANE_BYTES-1:0][7:0] entry;
  logic [NUM_VREGS-1:0][LANE_BYTES-1:0]      entry_we;
  logic [NUM_VREGS-1:0][LANE_BYTES-1:0][7:0] entry_wdata;

  // Select write data per entry byte
  // Write ports never hit the same entry in one cycle, so the order of the
  // port loop only matters for an illegal program and is not a priority.
  always_comb begin
    entry_we    = '0;
    entry_wdata = '0;
    for (int unsigned r = 0; r < NUM_VREGS; r++) begin
      for (int unsigned b = 0; b < LANE_BYTES; b++) begin
        for (int unsigned w = 0; w < NUM_WR; w++) begin
          if (wr_valid[w] && (wr_idx[w] == VREG_IDX_W'(r)) && wr_byte_en[w][b]) begin
            entry_we[r][b]    = 1'b1;
            entry_wdata[r][b] = wr_data[w][8*b+:8];
          end
        end
      end
    end
  end

  // Store enabled bytes
  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < NUM_VREGS; r++) begin
      for (int unsigned b = 0; b < LANE_BYTES; b++) begin
        if (entry_we[r][b]) begin
          entry[r][b] <= entry_wdata[r][b];
        end
      end
    end
  end

  // Read every port
  always_comb begin
    for (int unsigned p = 0; p < NUM_RD; p++) begin
      rd_data[p] = entry[rd_idx[p]];
    end
  end

endmodule
