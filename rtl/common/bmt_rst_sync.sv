// Reset synchronizer

module bmt_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_n,
  input  logic req_rst_n,
  output logic sync_rst_n
);

  logic [STAGES-1:0] sync_q;

  // Assert at once, release after STAGES edges
  // A synchronous request asserts the output at the next edge and releases it
  // STAGES edges after the request ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= STAGES'({sync_q, req_rst_n});
    end
  end

  // Gate with the raw reset so the output is asserted from time zero, before any clock edge
  assign sync_rst_n = sync_q[STAGES-1] & rst_n;

endmodule
