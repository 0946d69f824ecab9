// Reorder buffer data in a RAM

module bmt_rob_ram #(
  parameter int unsigned DEPTH = 16,
  parameter int unsigned WIDTH = 512,
  localparam int unsigned IDX_W = $clog2(DEPTH)
) (
  input logic clk,
  input logic rst_n,

  input logic             fill_valid,
  input logic [IDX_W-1:0] fill_idx,
  input logic [WIDTH-1:0] fill_data,

  input  logic [DEPTH-1:0] entry_filled,
  input  logic [IDX_W-1:0] head_idx,
  input  logic             head_pop,
  output logic [WIDTH-1:0] head_data
);

  if ((DEPTH < 2) || ((2 ** IDX_W) != DEPTH)) begin : g_depth_check
    $error("bmt_rob_ram: DEPTH must be a power of two of at least 2");
  end

  logic [IDX_W-1:0] head_idx_next;
  logic             fill_at_head;
  logic             fill_at_next;
  logic [IDX_W-1:0] next_idx;
  logic             read;
  logic             capture;
  logic             bypass_q;
  logic [WIDTH-1:0] bypass_data_q;
  logic [WIDTH-1:0] ram_rd_data;

  // Read the next head a cycle ahead of its pop. An entry already filled is read
  // when the head moves onto it. A fill of the next head meets the read of its
  // own word, which returns the old word, so the fill data is kept instead.
  assign head_idx_next = head_idx + 1'b1;
  assign fill_at_head = fill_valid && (fill_idx == head_idx);
  assign fill_at_next = fill_valid && (fill_idx == head_idx_next);

  // Apply the pop last, because it can follow a write channel's late ready
  assign next_idx = head_pop ? head_idx_next : head_idx;
  assign read = head_pop && entry_filled[head_idx_next];
  assign capture = head_pop ? fill_at_next : fill_at_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else if (capture || read) begin
      bypass_q <= capture;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      bypass_data_q <= fill_data;
    end
  end

  // Write every fill, read the head
  bmt_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk    (clk),
    .wr_en  (fill_valid),
    .wr_addr(fill_idx),
    .wr_data(fill_data),
    .rd_en  (read),
    .rd_addr(next_idx),
    .rd_data(ram_rd_data)
  );

  assign head_data = bypass_q ? bypass_data_q : ram_rd_data;

endmodule
