// Reorder buffer RAM against a reference array

module bmt_rob_ram_chk #(
  parameter int unsigned DEPTH = 16,
  parameter int unsigned WIDTH = 512,
  localparam int unsigned IDX_W = $clog2(DEPTH)
) (
  input logic             clk,
  input logic             rst_n,
  input logic             fill_valid,
  input logic [IDX_W-1:0] fill_idx,
  input logic [WIDTH-1:0] fill_data,
  input logic [DEPTH-1:0] entry_filled,
  input logic [IDX_W-1:0] head_idx,
  input logic             head_pop,
  input logic [WIDTH-1:0] head_data,
  input logic             read,
  input logic             capture
);

  logic [DEPTH-1:0][WIDTH-1:0] model_q;
  logic [DEPTH-1:0]            written_q;

  // Keep every fill until its entry is popped
  for (genvar t = 0; t < DEPTH; t++) begin : g_model
    logic fill_here;
    logic pop_here;

    assign fill_here = fill_valid && (fill_idx == IDX_W'(t));
    assign pop_here  = head_pop && (head_idx == IDX_W'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q[t] <= 1'b0;
      end else if (fill_here || pop_here) begin
        written_q[t] <= fill_here;
      end
    end

    always_ff @(posedge clk) begin
      if (fill_here) begin
        model_q[t] <= fill_data;
      end
    end
  end

  a_rob_head_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_filled[head_idx] && written_q[head_idx] |-> head_data == model_q[head_idx])
  else $error("reorder buffer head %0d holds data other than its fill", head_idx);

  a_rob_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid |-> !entry_filled[fill_idx] && !written_q[fill_idx])
  else $error("reorder buffer entry %0d filled twice", fill_idx);

  a_rob_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> entry_filled[head_idx])
  else $error("reorder buffer head %0d popped before its fill", head_idx);

  a_rob_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && capture))
  else $error("reorder buffer head both read and bypassed");

endmodule
