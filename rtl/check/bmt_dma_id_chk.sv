// Outstanding IDs and data memory tags of the table DMA

module bmt_dma_id_chk #(
  parameter int unsigned IDS  = 32,
  parameter int unsigned ID_W = 5
) (
  input logic            clk,
  input logic            rst_n,
  input logic            alloc_valid,
  input logic [ID_W-1:0] alloc_id,
  input logic            free_valid,
  input logic [ID_W-1:0] free_id,
  input logic            drop_valid,
  input logic [ID_W-1:0] drop_id,
  input logic            pool_avail,
  input logic [ID_W-1:0] pool_free_id,
  input logic            pool_empty
);

  logic [IDS-1:0] open_q;

  // Follow every ID from its allocation to its release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (free_valid) begin
        open_q[free_id] <= 1'b0;
      end
      if (drop_valid) begin
        open_q[drop_id] <= 1'b0;
      end
      if (alloc_valid) begin
        open_q[alloc_id] <= 1'b1;
      end
    end
  end

  a_id_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !open_q[alloc_id])
  else $error("ID %0d allocated while outstanding", alloc_id);

  a_id_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> open_q[free_id] || (alloc_valid && alloc_id == free_id))
  else $error("ID %0d released while not outstanding", free_id);

  a_id_dropped_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop_valid |-> open_q[drop_id] && !alloc_valid && !(free_valid && free_id == drop_id))
  else $error("ID %0d dropped while not outstanding", drop_id);

  a_id_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pool_avail == !(&open_q)) && (pool_empty == (open_q == '0)) && (!pool_avail || !open_q[pool_free_id]))
  else $error("pool offers ID %0d with outstanding set %h", pool_free_id, open_q);

endmodule
