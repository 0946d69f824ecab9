// Local data memory with its bank arbiter

module bmt_ldm
  import bmt_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input  logic                            clk,
  input  logic                            rst_n,

  input  logic [LDM_NUM_REQ-1:0]          all_ldm_req_valid,
  output logic [LDM_NUM_REQ-1:0]          ldm_all_req_ready,
  input  ldm_req_t [LDM_NUM_REQ-1:0]      all_ldm_req,
  output ldm_rsp_t [LDM_NUM_REQ-1:0]      ldm_all_rsp,

  // Ingress ring writes, outside the window and never refused
  input  logic                            periph_ldm_ing_valid,
  input  logic [DMEM_ADDR_W-1:0]          periph_ldm_ing_addr,
  input  logic [VBYTES-1:0]               periph_ldm_ing_strb,
  input  logic [VLEN-1:0]                 periph_ldm_ing_data,

  output logic                            ldm_busy
);

endmodule
