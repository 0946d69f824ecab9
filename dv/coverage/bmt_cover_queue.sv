// Queue fill cover probe

module bmt_cover_queue (
    input logic clk,
    input logic rst_n,
    input logic full,
    input logic empty
);

  logic empty_q;

  // Remember the previous fill state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q <= 1'b1;
    end else begin
      empty_q <= empty;
    end
  end

  // Count cycles at full depth, and each return to empty from a filled state
  cp_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);
  cp_empty :
  cover property (@(posedge clk) disable iff (!rst_n) !empty_q && empty);

endmodule
