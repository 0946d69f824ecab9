// Behaviour shared by the register file models

module bmt_regfile_model #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              rclk,
  input  logic              wclk,
  input  logic              ren_in,
  input  logic [ADDR_W-1:0] raddr_in,
  output logic [WIDTH-1:0]  rdata_out,
  input  logic              wen_in,
  input  logic [ADDR_W-1:0] waddr_in,
  input  logic [WIDTH-1:0]  wdata_in,
  input  logic [WIDTH-1:0]  wmask_in
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Drive unknown data except in the cycle after a read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
