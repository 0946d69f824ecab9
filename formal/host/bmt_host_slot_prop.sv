// Instruction read slot of the host master port

module bmt_host_slot_prop
  import bmt_pkg::*;
  import bmt_host_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   runctl_all_core_rst_clear,
  input logic                   wbuf_mport_valid,
  input host_wentry_t           wbuf_mport_entry,
  input logic                   rbuf_mport_valid,
  input host_ptr_t              rbuf_mport_ptr,
  input logic [RBUF_IDX_W-1:0]  rbuf_mport_slot,
  input logic                   ldm_host_req_ready,
  input ldm_rsp_t               ldm_host_rsp,
  input logic                   pipe_free,
  input logic                   pipe_reset_kill,
  input logic [63:0]            pipe_host_imem_rdata
);

  // Port outputs
  logic                   mport_wbuf_ready;
  logic [1:0]             mport_wbuf_retire;
  logic                   mport_rbuf_ready;
  logic                   mport_rbuf_ldm_valid;
  logic [RBUF_IDX_W-1:0]  mport_rbuf_ldm_slot;
  logic [HOST_DATA_W-1:0] mport_rbuf_ldm_data;
  logic                   mport_rbuf_imem_valid;
  logic [RBUF_IDX_W-1:0]  mport_rbuf_imem_slot;
  logic [HOST_DATA_W-1:0] mport_rbuf_imem_data;
  logic                   mport_all_imem_idle;
  logic                   host_ldm_req_valid;
  ldm_req_t               host_ldm_req;
  imem_req_t              host_pipe_imem_req;

  // Pipe model
  logic                   pipe_host_imem_ready;
  logic                   pipe_take_read;
  logic                   pipe_host_imem_rvalid;

  // Slots as the harness sees them
  logic [RBUF_IDX_W-1:0]  request_slot_q;
  logic [RBUF_IDX_W-1:0]  return_slot_q;
  logic                   clear_q;
  logic                   initialized_q;

  initial initialized_q = 1'b0;

  bmt_host_mport u_mport (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .runctl_all_core_rst_clear (runctl_all_core_rst_clear),
    .wbuf_mport_valid          (wbuf_mport_valid),
    .mport_wbuf_ready          (mport_wbuf_ready),
    .wbuf_mport_entry          (wbuf_mport_entry),
    .mport_wbuf_retire         (mport_wbuf_retire),
    .rbuf_mport_valid          (rbuf_mport_valid),
    .mport_rbuf_ready          (mport_rbuf_ready),
    .rbuf_mport_ptr            (rbuf_mport_ptr),
    .rbuf_mport_slot           (rbuf_mport_slot),
    .mport_rbuf_ldm_valid      (mport_rbuf_ldm_valid),
    .mport_rbuf_ldm_slot       (mport_rbuf_ldm_slot),
    .mport_rbuf_ldm_data       (mport_rbuf_ldm_data),
    .mport_rbuf_imem_valid     (mport_rbuf_imem_valid),
    .mport_rbuf_imem_slot      (mport_rbuf_imem_slot),
    .mport_rbuf_imem_data      (mport_rbuf_imem_data),
    .mport_all_imem_idle       (mport_all_imem_idle),
    .host_ldm_req_valid        (host_ldm_req_valid),
    .ldm_host_req_ready        (ldm_host_req_ready),
    .host_ldm_req              (host_ldm_req),
    .ldm_host_rsp              (ldm_host_rsp),
    .host_pipe_imem_req        (host_pipe_imem_req),
    .pipe_host_imem_ready      (pipe_host_imem_ready),
    .pipe_host_imem_rvalid     (pipe_host_imem_rvalid),
    .pipe_host_imem_rdata      (pipe_host_imem_rdata)
  );

  // Take a request whenever the pipe is halted, and return a read in the next
  // cycle, as the fetch stage does. A core reset may kill the return of a read
  // taken in a cycle of the clear, or let it through.
  assign pipe_host_imem_ready = host_pipe_imem_req.valid && pipe_free;
  assign pipe_take_read = pipe_host_imem_ready && !host_pipe_imem_req.write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_host_imem_rvalid <= 1'b0;
    end else begin
      pipe_host_imem_rvalid <= pipe_take_read && !(runctl_all_core_rst_clear && pipe_reset_kill);
    end
  end

  // Follow the slot from the prefetch request to the pipe and back
  always_ff @(posedge clk) begin
    if (rbuf_mport_valid && mport_rbuf_ready && rbuf_mport_ptr.imem) begin
      request_slot_q <= rbuf_mport_slot;
    end
    if (pipe_take_read) begin
      return_slot_q <= request_slot_q;
    end
    clear_q <= runctl_all_core_rst_clear;
    initialized_q <= 1'b1;
  end

  // Start from reset and keep rst_n high after it
  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  always_comb begin
    if (initialized_q && rst_n) begin
      // At most one read in flight: a slot is taken only while none is held or in the
      // cycle that the held one returns
      assert (!(u_mport.imem_read_accept && u_mport.imem_return_valid_q) || pipe_host_imem_rvalid);

      // Every return outside a core reset finds its slot, and hands back the slot of
      // the read that the pipe took in the cycle before
      if (pipe_host_imem_rvalid && !clear_q) begin
        assert (u_mport.imem_return_valid_q);
      end
      if (mport_rbuf_imem_valid) begin
        assert (mport_rbuf_imem_slot == return_slot_q);
        assert (pipe_host_imem_rvalid);
      end

      // Slot registers against the harness's copies, which closes the induction
      if (host_pipe_imem_req.valid && !host_pipe_imem_req.write) begin
        assert (u_mport.imem_slot_q == request_slot_q);
      end
      if (u_mport.imem_return_valid_q) begin
        assert (u_mport.imem_return_slot_q == return_slot_q);
        assert (pipe_host_imem_rvalid);
      end
    end
  end

  // Reach a slot taken in the cycle its predecessor returns
  always_comb begin
    if (initialized_q && rst_n) begin
      cover (u_mport.imem_read_accept && u_mport.imem_return_valid_q);
    end
  end

endmodule
