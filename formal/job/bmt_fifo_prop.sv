// FIFO keeps every entry once and in order

module bmt_fifo_prop #(
  parameter int unsigned WIDTH = 4,
  parameter int unsigned DEPTH = 4,
  parameter bit          RAM   = 1'b0
) (
  input logic             clk,
  input logic             rst_n,
  input logic             flush,
  input logic             in_valid,
  input logic [WIDTH-1:0] in_data,
  input logic             out_ready,
  input logic             pick
);

  // The RAM FIFO's head register holds one entry beyond the RAM's depth
  localparam int unsigned CAPACITY = RAM ? DEPTH + 1 : DEPTH;
  localparam int unsigned COUNT_W = $clog2(CAPACITY) + 1;

  logic               in_ready;
  logic               out_valid;
  logic [WIDTH-1:0]   out_data;
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_q;
  logic               tracking_q;
  logic [WIDTH-1:0]   tracked_data_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               initialized_q;

  initial initialized_q = 1'b0;

  if (RAM) begin : g_ram
    bmt_fifo_ram #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH)
    ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   (in_data),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data)
    );
  end else begin : g_flops
    bmt_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH)
    ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   (in_data),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data)
    );
  end

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end
  end

  // Count entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Follow one push chosen by the solver to its pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      tracked_data_q <= '0;
      ahead_q <= '0;
    end else if (flush) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (pop) begin
        tracking_q <= ahead_q != '0;
        ahead_q <= ahead_q - COUNT_W'(1);
      end
    end else if (push && pick) begin
      tracking_q <= 1'b1;
      tracked_data_q <= in_data;
      ahead_q <= count_q - COUNT_W'(pop);
    end
  end

  // Check flags against the count and the tracked entry at its pop
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      assert (count_q <= COUNT_W'(CAPACITY));
      assert (out_valid == (count_q != '0));
      assert (in_ready == (count_q != COUNT_W'(CAPACITY)));
      if (tracking_q) begin
        assert (ahead_q < count_q);
      end
      if (tracking_q && ahead_q == '0 && !flush) begin
        assert (out_valid && out_data == tracked_data_q);
      end
    end
  end

endmodule
