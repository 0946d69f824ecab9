// Single-port RAM wrapper

module bmt_ram_sp #(
  parameter int unsigned DEPTH  = 2048,
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned BYTE_W = 8,
  localparam int unsigned ADDR_W = $clog2(DEPTH),
  localparam int unsigned BE_W   = WIDTH / BYTE_W
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [BE_W-1:0]   be,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

endmodule
