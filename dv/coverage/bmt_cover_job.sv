// Job DMA cover probe

module bmt_cover_job
  import bmt_job_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cpl_push,
    input logic [CPL_STATUS_W-1:0] cpl_status
);

  // Completion outcomes other than success
  cp_desc_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_push && cpl_status[CPL_DESC_ERROR]);
  cp_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_push && cpl_status[CPL_MALFORMED]);
  cp_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_push && cpl_status[CPL_READ_ERROR]);
  cp_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_push && cpl_status[CPL_WRITE_ERROR]);
  cp_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_push && cpl_status[CPL_OVERFLOW]);

endmodule
