// Memory master arbiter invariants

module bmt_arb_chk
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    core_rst_n,

  // Grants
  input logic                    ar_grant_job,
  input logic                    ar_grant_dma,
  input logic                    aw_grant_job,
  input logic                    aw_grant_dma,
  input logic [MEM_ID_W-1:0]     job_arb_arid,
  input logic [MEM_ID_W-1:0]     dma_arb_arid,
  input logic [MEM_ID_W-1:0]     job_arb_awid,
  input logic [MEM_ID_W-1:0]     dma_arb_awid,
  input logic [6:0]              reads,

  // Memory master
  input logic                    mem_arvalid,
  input logic                    mem_arready,
  input logic [MEM_ID_W-1:0]     mem_arid,
  input logic [MEM_ADDR_W-1:0]   mem_araddr,
  input logic [7:0]              mem_arlen,
  input logic                    mem_awvalid,
  input logic                    mem_awready,
  input logic [MEM_ID_W-1:0]     mem_awid,
  input logic [MEM_ADDR_W-1:0]   mem_awaddr,
  input logic [7:0]              mem_awlen,
  input logic [MEM_DATA_W-1:0]   mem_wdata,
  input logic [MEM_DATA_W/8-1:0] mem_wstrb,
  input logic                    mem_wlast,
  input logic                    mem_wvalid,
  input logic                    mem_wready,
  input logic                    mem_rready,
  input logic                    mem_bready,

  // Write data sources
  input logic                    route_valid,
  input logic                    route_job,
  input logic                    dma_arb_wlast,
  input logic                    job_arb_wlast
);

  // Requests and write data are held until taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_arvalid && !mem_arready |=> mem_arvalid && $stable(
      mem_arid
  ) && $stable(
      mem_araddr
  ) && $stable(
      mem_arlen
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_awvalid && !mem_awready |=> mem_awvalid && $stable(
      mem_awid
  ) && $stable(
      mem_awaddr
  ) && $stable(
      mem_awlen
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_wvalid && !mem_wready |=> mem_wvalid && $stable(
      mem_wdata
  ) && $stable(
      mem_wstrb
  ) && $stable(
      mem_wlast
  ));

  // At most 32 reads of both are outstanding
  a_reads :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= 7'd32);

  // The two requesters keep to their own IDs, and one grant at a time
  a_ar_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ar_grant_job |-> job_arb_arid >= JOB_ID_FIRST) and (ar_grant_dma |-> dma_arb_arid < JOB_ID_FIRST));
  a_aw_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
    (aw_grant_job |-> job_arb_awid >= JOB_ID_FIRST) and (aw_grant_dma |-> dma_arb_awid < JOB_ID_FIRST));
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ar_grant_job && ar_grant_dma) && !(aw_grant_job && aw_grant_dma));

  // The burst length and the source agree on the last beat
  a_dma_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_wvalid && route_valid && !route_job |-> mem_wlast == dma_arb_wlast);
  a_job_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_wvalid && route_valid && route_job |-> mem_wlast == job_arb_wlast);

  // No grant in a core reset, so the register of the port loads nothing new
  a_core_reset_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    !core_rst_n |-> !ar_grant_job && !ar_grant_dma && !aw_grant_job && !aw_grant_dma);

  // Nothing is taken or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !mem_arvalid && !mem_awvalid && !mem_wvalid && !mem_rready && !mem_bready);

endmodule
