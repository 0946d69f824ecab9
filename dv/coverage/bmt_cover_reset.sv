// Reset cover probe

module bmt_cover_reset (
    input logic clk,
    input logic reset_n,
    input logic busy,
    input logic access
);

  logic reset_n_q;
  logic busy_q;
  logic armed_q;
  logic first_cycle;

  // Start from known values instead of taking a reset, because the probe
  // keeps its state across the reset that it watches
  initial begin
    reset_n_q = 1'b0;
    busy_q = 1'b0;
    armed_q = 1'b0;
  end

  assign first_cycle = reset_n && !reset_n_q;

  // Arm on a reset that hits traffic, disarm after its first cycle. A plain
  // always block, because these flops also have initial values.
  always @(posedge clk) begin
    reset_n_q <= reset_n;
    busy_q <= busy && reset_n;
    if (reset_n_q && !reset_n) begin
      armed_q <= busy_q;
    end else if (first_cycle) begin
      armed_q <= 1'b0;
    end
  end

  cp_hit :
  cover property (@(posedge clk) first_cycle && armed_q && access);

endmodule
