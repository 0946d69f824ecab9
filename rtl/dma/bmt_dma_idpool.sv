// Outstanding AXI IDs, one per burst

module bmt_dma_idpool #(
  parameter int unsigned IDS  = 32,
  parameter int unsigned ID_W = 5
) (
  input  logic            clk,
  input  logic            rst_n,
  input  logic            alloc_valid,
  input  logic [ID_W-1:0] alloc_id,
  input  logic            free_valid,
  input  logic [ID_W-1:0] free_id,
  input  logic            drop_valid,
  input  logic [ID_W-1:0] drop_id,
  output logic            pool_avail,
  output logic [ID_W-1:0] pool_free_id,
  output logic            pool_empty
);

  logic [IDS-1:0] out_q;

  // Offer the lowest free ID
  always_comb begin
    pool_free_id = '0;
    for (int id = IDS - 1; id >= 0; id--) begin
      if (!out_q[id]) begin
        pool_free_id = ID_W'(id);
      end
    end
  end

  assign pool_avail = out_q != '1;
  assign pool_empty = out_q == '0;

  for (genvar id = 0; id < IDS; id++) begin : g_id
    logic set_here;
    logic clear_here;

    assign set_here   = alloc_valid && (alloc_id == ID_W'(id));
    assign clear_here = (free_valid && (free_id == ID_W'(id))) || (drop_valid && (drop_id == ID_W'(id)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_q[id] <= 1'b0;
      end else if (set_here || clear_here) begin
        out_q[id] <= set_here;
      end
    end
  end

endmodule
