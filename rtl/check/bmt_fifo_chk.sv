// FIFO against a reference queue

module bmt_fifo_chk #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 2
) (
  input logic             clk,
  input logic             rst_n,
  input logic             flush,
  input logic             in_valid,
  input logic             in_ready,
  input logic [WIDTH-1:0] in_data,
  input logic             out_valid,
  input logic             out_ready,
  input logic [WIDTH-1:0] out_data
);

  localparam int unsigned INDEX_W = $clog2(DEPTH) + 1;

  logic [DEPTH-1:0][WIDTH-1:0] model_q;
  logic [INDEX_W-1:0]          count_q;
  logic                        push;
  logic                        pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Shift the reference queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + INDEX_W'(push) - INDEX_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!flush) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (pop && index + 1 < DEPTH) begin
          model_q[index] <= model_q[index+1];
        end
      end
      if (push) begin
        model_q[count_q-INDEX_W'(pop)] <= in_data;
      end
    end
  end

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid == (count_q != '0)) && (in_ready == (count_q != INDEX_W'(DEPTH))))
  else $error("FIFO flags disagree with %0d entries", count_q);

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model_q[0])
  else $error("FIFO head %h differs from the oldest entry %h", out_data, model_q[0]);

endmodule
