// Memory master IDs and reads outstanding

module bmt_mem_id_chk
  import bmt_pkg::*;
#(
  parameter int unsigned READ_ID_FIRST  = 0,
  parameter int unsigned READ_ID_END    = 2 ** MEM_ID_W,
  parameter int unsigned WRITE_ID_FIRST = 0,
  parameter int unsigned WRITE_ID_END   = 2 ** MEM_ID_W,
  parameter int unsigned READS_MAX      = 32,
  // IDs from here up may be shared by bursts in flight, whose responses keep their order
  parameter int unsigned SHARED_ID_FIRST = 2 ** MEM_ID_W
) (
  input logic                clk,
  input logic                rst_n,
  input logic                core_live,
  input logic [MEM_ID_W-1:0] mem_awid,
  input logic                mem_awvalid,
  input logic                mem_awready,
  input logic [MEM_ID_W-1:0] mem_bid,
  input logic                mem_bvalid,
  input logic                mem_bready,
  input logic [MEM_ID_W-1:0] mem_arid,
  input logic                mem_arvalid,
  input logic                mem_arready,
  input logic [MEM_ID_W-1:0] mem_rid,
  input logic                mem_rlast,
  input logic                mem_rvalid,
  input logic                mem_rready
);

  localparam int unsigned IDS = 2 ** MEM_ID_W;

  logic [IDS-1:0] reads_open_q;
  logic [IDS-1:0] writes_open_q;
  logic [6:0]     reads_q;
  logic [7:0]     writes_q;
  logic           ar_take;
  logic           aw_take;
  logic           r_done;
  logic           b_take;
  logic           quiet_q;
  logic           ar_held_q;
  logic           aw_held_q;

  assign ar_take = mem_arvalid && mem_arready;
  assign aw_take = mem_awvalid && mem_awready;
  assign r_done = mem_rvalid && mem_rready && mem_rlast;
  assign b_take = mem_bvalid && mem_bready;

  // Follow open bursts from the address handshake to the last response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q <= '0;
      writes_open_q <= '0;
      reads_q <= '0;
    end else begin
      if (r_done) begin
        reads_open_q[mem_rid] <= 1'b0;
      end
      if (ar_take) begin
        reads_open_q[mem_arid] <= 1'b1;
      end
      if (mem_bvalid && mem_bready) begin
        writes_open_q[mem_bid] <= 1'b0;
      end
      if (mem_awvalid && mem_awready) begin
        writes_open_q[mem_awid] <= 1'b1;
      end
      reads_q <= reads_q + 7'(ar_take) - 7'(r_done);
    end
  end

  // From the first cycle of a core reset until every request seen before it is answered,
  // only a request that is still waiting from the cycle before may be valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
      quiet_q <= 1'b0;
      ar_held_q <= 1'b0;
      aw_held_q <= 1'b0;
    end else begin
      writes_q <= writes_q + 8'(aw_take) - 8'(b_take);
      if (!core_live) begin
        quiet_q <= 1'b1;
      end else if ((reads_q == '0) && (writes_q == '0) && !mem_arvalid && !mem_awvalid) begin
        quiet_q <= 1'b0;
      end
      ar_held_q <= mem_arvalid && !mem_arready;
      aw_held_q <= mem_awvalid && !mem_awready;
    end
  end

  a_reset_no_new_read :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q && mem_arvalid |-> ar_held_q)
  else
    $error("read ID %0d raised after a core reset started, with %0d reads open", mem_arid, reads_q);

  a_reset_no_new_write :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q && mem_awvalid |-> aw_held_q)
  else
    $error(
        "write ID %0d raised after a core reset started, with %0d writes open", mem_awid, writes_q
    );

  // Compare each ID with its range by one unsigned difference, so that a range
  // starting at zero needs no constant compare
  a_read_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_arvalid |-> (32'(mem_arid) - READ_ID_FIRST) < (READ_ID_END - READ_ID_FIRST)
                    && (32'(mem_arid) >= SHARED_ID_FIRST || !reads_open_q[mem_arid]))
  else $error("read ID %0d raised outside its range or while outstanding", mem_arid);

  a_write_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_awvalid |-> (32'(mem_awid) - WRITE_ID_FIRST) < (WRITE_ID_END - WRITE_ID_FIRST)
                    && (32'(mem_awid) >= SHARED_ID_FIRST || !writes_open_q[mem_awid]))
  else $error("write ID %0d raised outside its range or while outstanding", mem_awid);

  // The read waiting on AR counts, so that its handshake cannot pass the limit
  a_reads_max :
  assert property (@(posedge clk) disable iff (!rst_n) reads_q + 7'(mem_arvalid) <= 7'(READS_MAX))
  else $error("%0d reads outstanding with AR valid %0d", reads_q, mem_arvalid);

endmodule
