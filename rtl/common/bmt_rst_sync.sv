// Reset synchronizer

module bmt_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_n,
  output logic sync_rst_n
);

  logic [STAGES-1:0] sync_q;

  // Assert at once, release after STAGES edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  // Gate with the raw reset so the output is asserted from time zero, before any clock edge
  assign sync_rst_n = sync_q[STAGES-1] & rst_n;

endmodule
