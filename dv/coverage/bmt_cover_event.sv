// Cover event probe

module bmt_cover_event (
    input logic clk,
    input logic rst_n,
    input logic hit
);

  cp_hit :
  cover property (@(posedge clk) disable iff (!rst_n) hit);

endmodule
