// Memory requests of the host buffers

module bmt_host_mport
  import bmt_pkg::*;
  import bmt_host_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  input  logic                   runctl_all_core_rst_clear,

  // Posted writes
  input  logic                   wbuf_mport_valid,
  output logic                   mport_wbuf_ready,
  input  host_wentry_t           wbuf_mport_entry,
  output logic [1:0]             mport_wbuf_retire,

  // Prefetches
  input  logic                   rbuf_mport_valid,
  output logic                   mport_rbuf_ready,
  input  host_ptr_t              rbuf_mport_ptr,
  input  logic [RBUF_IDX_W-1:0]  rbuf_mport_slot,
  output logic                   mport_rbuf_ldm_valid,
  output logic [RBUF_IDX_W-1:0]  mport_rbuf_ldm_slot,
  output logic [HOST_DATA_W-1:0] mport_rbuf_ldm_data,
  output logic                   mport_rbuf_imem_valid,
  output logic [RBUF_IDX_W-1:0]  mport_rbuf_imem_slot,
  output logic [HOST_DATA_W-1:0] mport_rbuf_imem_data,
  output logic                   mport_all_imem_idle,

  // Data memory window slot
  output logic                   host_ldm_req_valid,
  input  logic                   ldm_host_req_ready,
  output ldm_req_t               host_ldm_req,
  input  ldm_rsp_t               ldm_host_rsp,

  // Instruction memory
  output imem_req_t              host_pipe_imem_req,
  input  logic                   pipe_host_imem_ready,
  input  logic                   pipe_host_imem_rvalid,
  input  logic [63:0]            pipe_host_imem_rdata
);

  // Tag bit that marks a write
  localparam int unsigned TAG_WRITE_BIT = LDM_TAG_W - 1;

  logic                  clear;
  logic                  ldm_free;
  logic                  imem_free;
  logic                  drain_ldm;
  logic                  drain_imem;
  logic                  fetch_ldm;
  logic                  fetch_imem;
  logic                  ldm_load;
  logic                  imem_load;
  logic                  ldm_rsp_write;
  logic                  imem_write_done;

  logic                   ldm_valid_q;
  logic                   ldm_write_q;
  logic [DMEM_ADDR_W-1:0] ldm_addr_q;
  logic [HOST_STRB_W-1:0] ldm_strb_q;
  logic [HOST_DATA_W-1:0] ldm_wdata_q;
  logic [LDM_TAG_W-1:0]   ldm_tag_q;
  logic                   imem_valid_q;
  logic                   imem_write_q;
  logic [IMEM_HALF_W-1:0] imem_addr_q;
  logic [HOST_STRB_W-1:0] imem_strb_q;
  logic [HOST_DATA_W-1:0] imem_wdata_q;
  logic [RBUF_IDX_W-1:0]  imem_slot_q;
  logic                   imem_read_accept;
  logic                   imem_return_valid_q;
  logic [RBUF_IDX_W-1:0]  imem_return_slot_q;

  assign clear = runctl_all_core_rst_clear;
  assign ldm_free = !ldm_valid_q || ldm_host_req_ready;
  assign imem_free = !imem_valid_q || pipe_host_imem_ready;

  // Drain first; prefetch only once every posted write has gone
  assign drain_ldm = wbuf_mport_valid && !wbuf_mport_entry.ptr.imem && ldm_free && !clear;
  assign drain_imem = wbuf_mport_valid && wbuf_mport_entry.ptr.imem && imem_free && !clear;
  assign mport_wbuf_ready = drain_ldm || drain_imem;
  assign fetch_ldm = rbuf_mport_valid && !rbuf_mport_ptr.imem && !wbuf_mport_valid
                     && ldm_free && !clear;
  assign fetch_imem = rbuf_mport_valid && rbuf_mport_ptr.imem && !wbuf_mport_valid
                      && imem_free && !clear;
  assign mport_rbuf_ready = fetch_ldm || fetch_imem;
  assign ldm_load = drain_ldm || fetch_ldm;
  assign imem_load = drain_imem || fetch_imem;

  // Data memory request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldm_valid_q <= 1'b0;
      ldm_write_q <= 1'b0;
      ldm_addr_q  <= '0;
      ldm_strb_q  <= '0;
      ldm_tag_q   <= '0;
    end else if (clear) begin
      ldm_valid_q <= 1'b0;
    end else if (ldm_free) begin
      ldm_valid_q <= ldm_load;
      if (ldm_load) begin
        ldm_write_q <= drain_ldm;
        if (drain_ldm) begin
          ldm_addr_q <= wbuf_mport_entry.ptr.addr[DMEM_ADDR_W-1:0];
          ldm_strb_q <= wbuf_mport_entry.strb;
          ldm_tag_q  <= LDM_TAG_W'(1) << TAG_WRITE_BIT;
        end else begin
          ldm_addr_q <= rbuf_mport_ptr.addr[DMEM_ADDR_W-1:0];
          ldm_strb_q <= '1;
          ldm_tag_q  <= LDM_TAG_W'(rbuf_mport_slot);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_ldm) begin
      ldm_wdata_q <= wbuf_mport_entry.data;
    end
  end

  always_comb begin
    host_ldm_req = '0;
    host_ldm_req.kind = LDM_BLOCK;
    host_ldm_req.write = ldm_write_q;
    host_ldm_req.addr = ldm_addr_q;
    host_ldm_req.strb[HOST_STRB_W-1:0] = ldm_strb_q;
    host_ldm_req.wdata[HOST_DATA_W-1:0] = ldm_write_q ? ldm_wdata_q : '0;
    host_ldm_req.tag = ldm_tag_q;
  end
  assign host_ldm_req_valid = ldm_valid_q;

  // Route data memory responses
  assign ldm_rsp_write = ldm_host_rsp.valid && ldm_host_rsp.tag[TAG_WRITE_BIT];
  assign mport_rbuf_ldm_valid = ldm_host_rsp.valid && !ldm_host_rsp.tag[TAG_WRITE_BIT];
  assign mport_rbuf_ldm_slot = ldm_host_rsp.tag[RBUF_IDX_W-1:0];
  assign mport_rbuf_ldm_data = ldm_host_rsp.rdata[HOST_DATA_W-1:0];

  // Instruction memory request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      imem_valid_q <= 1'b0;
      imem_write_q <= 1'b0;
      imem_addr_q  <= '0;
      imem_strb_q  <= '0;
      imem_slot_q  <= '0;
    end else if (clear) begin
      imem_valid_q <= 1'b0;
    end else if (imem_free) begin
      imem_valid_q <= imem_load;
      if (imem_load) begin
        imem_write_q <= drain_imem;
        if (drain_imem) begin
          imem_addr_q <= wbuf_mport_entry.ptr.addr[IMEM_HALF_W+2:3];
          imem_strb_q <= wbuf_mport_entry.strb;
        end else begin
          imem_addr_q <= rbuf_mport_ptr.addr[IMEM_HALF_W+2:3];
          imem_strb_q <= '1;
          imem_slot_q <= rbuf_mport_slot;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_imem) begin
      imem_wdata_q <= wbuf_mport_entry.data;
    end
  end

  assign host_pipe_imem_req.valid = imem_valid_q;
  assign host_pipe_imem_req.write = imem_write_q;
  assign host_pipe_imem_req.addr = imem_addr_q;
  assign host_pipe_imem_req.strb = imem_strb_q;
  assign host_pipe_imem_req.wdata = imem_write_q ? imem_wdata_q : '0;

  // Hold the slot of the instruction memory read in flight. The pipe returns a
  // read in the cycle after it takes it, so one register is enough, and it may
  // take the next slot in the cycle that its own read returns.
  assign imem_read_accept = imem_valid_q && !imem_write_q && pipe_host_imem_ready && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      imem_return_valid_q <= 1'b0;
    end else begin
      imem_return_valid_q <= imem_read_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (imem_read_accept) begin
      imem_return_slot_q <= imem_slot_q;
    end
  end

  assign mport_rbuf_imem_valid = pipe_host_imem_rvalid && imem_return_valid_q && !clear;
  assign mport_rbuf_imem_slot = imem_return_slot_q;
  assign mport_rbuf_imem_data = pipe_host_imem_rdata;
  assign mport_all_imem_idle = !imem_valid_q && !imem_return_valid_q;

  // Performed writes leave the posted-write buffer
  assign imem_write_done = imem_valid_q && imem_write_q && pipe_host_imem_ready;
  assign mport_wbuf_retire = 2'(ldm_rsp_write) + 2'(imem_write_done);

endmodule
