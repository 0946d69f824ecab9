// Prefetching read buffer

module bmt_host_rbuf
  import bmt_pkg::*;
  import bmt_host_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input  logic                   clk,
  input  logic                   rst_n,

  input  logic                   runctl_all_core_rst_clear,
  input  logic                   runctl_all_running,
  input  logic                   pipe_host_db_set_valid,
  input  logic                   wbuf_all_empty,

  // Register writes
  input  logic                   awr_all_wr_valid,
  input  host_reg_e              awr_all_wr_index,
  input  logic [HOST_DATA_W-1:0] awr_all_wr_data,
  input  logic [HOST_STRB_W-1:0] awr_all_wr_strb,
  output host_ptr_t              rbuf_regs_rptr,

  // Stored aperture writes
  input  logic                   awr_wbuf_valid,
  input  host_ptr_t              awr_wbuf_ptr,

  // Prefetch requests
  output logic                   rbuf_mport_valid,
  input  logic                   mport_rbuf_ready,
  output host_ptr_t              rbuf_mport_ptr,
  output logic [RBUF_IDX_W-1:0]  rbuf_mport_slot,

  // Read data from the memories
  input  logic                   mport_rbuf_ldm_valid,
  input  logic [RBUF_IDX_W-1:0]  mport_rbuf_ldm_slot,
  input  logic [HOST_DATA_W-1:0] mport_rbuf_ldm_data,
  input  logic                   mport_rbuf_imem_valid,
  input  logic [RBUF_IDX_W-1:0]  mport_rbuf_imem_slot,
  input  logic [HOST_DATA_W-1:0] mport_rbuf_imem_data,

  // Host read beats
  output logic                   rbuf_ard_valid,
  input  logic                   ard_rbuf_ready,
  output logic [HOST_DATA_W-1:0] rbuf_ard_data,
  output logic                   rbuf_ard_error
);

  localparam int unsigned CNT_W = RBUF_IDX_W + 1;

  // Slot state
  logic [RBUF_DEPTH-1:0]                  valid_q;
  logic [RBUF_DEPTH-1:0]                  pend_q;
  logic [RBUF_DEPTH-1:0]                  drop_q;
  logic [RBUF_DEPTH-1:0]                  error_q;
  host_ptr_t [RBUF_DEPTH-1:0]             slot_ptr_q;
  logic [RBUF_DEPTH-1:0][HOST_DATA_W-1:0] data_q;
  logic [RBUF_IDX_W-1:0]                  head_q;
  logic [RBUF_IDX_W-1:0]                  tail_q;
  logic [CNT_W-1:0]                       count_q;
  host_ptr_t                              rptr_q;
  host_ptr_t                              fetch_ptr_q;
  logic                                   running_q;
  logic                                   armed_q;

  logic                   fetch_error;
  logic                   fetch_try;
  logic                   alloc_error;
  logic                   alloc;
  logic                   pop;
  logic                   rptr_write;
  host_ptr_t              rptr_written;
  logic [HOST_DATA_W-1:0] rptr_merged;
  logic [RBUF_DEPTH-1:0]  overlap_slot;
  logic                   overlap;
  logic                   run_change;
  logic                   flush;
  logic                   clear;
  host_ptr_t              rptr_next;
  logic [RBUF_IDX_W-1:0]  head_next;
  logic [RBUF_DEPTH-1:0]  alloc_slot;
  logic [RBUF_DEPTH-1:0]  fill_slot;
  logic [RBUF_DEPTH-1:0]  pop_slot;
  logic [RBUF_DEPTH-1:0]  pend_kept;

  // Check the next prefetch address
  always_comb begin
    if (fetch_ptr_q.imem) begin
      fetch_error = runctl_all_running || (fetch_ptr_q.addr >= PTR_ADDR_W'(IMEM_BYTES));
    end else begin
      fetch_error = fetch_ptr_q.addr >= PTR_ADDR_W'(DMEM_BYTES);
    end
  end

  // Allocate the tail slot; an out-of-range address fills it with an error at once.
  // Prefetching waits for a pointer load or a first read after either reset, so that
  // the host's own traffic does not show as BUSY when nobody reads.
  assign clear = runctl_all_core_rst_clear;
  assign fetch_try = armed_q && wbuf_all_empty && !clear && (count_q != CNT_W'(RBUF_DEPTH))
                     && !pend_q[tail_q];
  assign alloc_error = fetch_try && fetch_error;
  assign rbuf_mport_valid = fetch_try && !fetch_error;
  assign rbuf_mport_ptr = fetch_ptr_q;
  assign rbuf_mport_slot = tail_q;
  assign alloc = alloc_error || (rbuf_mport_valid && mport_rbuf_ready);

  // Serve the head slot
  assign rbuf_ard_valid = (count_q != '0) && valid_q[head_q];
  assign rbuf_ard_data = error_q[head_q] ? '0 : data_q[head_q];
  assign rbuf_ard_error = error_q[head_q];
  assign pop = rbuf_ard_valid && ard_rbuf_ready;

  // Load RPTR from a register write
  assign rptr_write = awr_all_wr_valid && (awr_all_wr_index == HREG_RPTR);
  assign rptr_merged = host_merge({31'd0, rptr_q}, awr_all_wr_data, awr_all_wr_strb);
  assign rptr_written.imem = rptr_merged[PTR_IMEM_BIT];
  assign rptr_written.addr = {rptr_merged[PTR_ADDR_W-1:3], 3'd0};

  // Find a stored write over a prefetched or requested word
  always_comb begin
    for (int s = 0; s < RBUF_DEPTH; s++) begin
      overlap_slot[s] = (valid_q[s] || (pend_q[s] && !drop_q[s]))
                        && (slot_ptr_q[s] == awr_wbuf_ptr);
    end
  end
  // Compare against the word that may be requested in this cycle as well. The try is
  // used rather than the grant to keep the memory's ready out of this path.
  assign overlap = awr_wbuf_valid
                   && ((|overlap_slot) || (fetch_try && (fetch_ptr_q == awr_wbuf_ptr)));

  // Discard on a doorbell from the core, a pointer load, an overlapping write, or
  // instruction memory opening or closing to the host
  assign run_change = (runctl_all_running != running_q) && rptr_q.imem;
  assign flush = clear || rptr_write || pipe_host_db_set_valid || overlap || run_change;

  always_comb begin
    if (rptr_write) begin
      rptr_next = rptr_written;
    end else if (pop && !error_q[head_q]) begin
      rptr_next = host_ptr_next(rptr_q);
    end else begin
      rptr_next = rptr_q;
    end
  end

  assign head_next = pop ? head_q + 1'b1 : head_q;

  // Per-slot events
  always_comb begin
    for (int s = 0; s < RBUF_DEPTH; s++) begin
      alloc_slot[s] = alloc && (tail_q == RBUF_IDX_W'(s));
      fill_slot[s] = (mport_rbuf_ldm_valid && (mport_rbuf_ldm_slot == RBUF_IDX_W'(s)))
                     || (mport_rbuf_imem_valid && (mport_rbuf_imem_slot == RBUF_IDX_W'(s)));
      pop_slot[s] = pop && (head_q == RBUF_IDX_W'(s));
      pend_kept[s] = (pend_q[s] && !fill_slot[s]) || (alloc_slot[s] && !alloc_error);
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      rptr_q <= '0;
      fetch_ptr_q <= '0;
      running_q <= 1'b0;
      armed_q <= 1'b0;
    end else begin
      running_q <= runctl_all_running;
      armed_q <= !clear && (armed_q || rptr_write || ard_rbuf_ready);
      rptr_q <= rptr_next;
      head_q <= head_next;
      if (flush) begin
        tail_q <= head_next;
        count_q <= '0;
        fetch_ptr_q <= rptr_next;
      end else begin
        if (alloc) begin
          tail_q <= tail_q + 1'b1;
        end
        count_q <= count_q + CNT_W'(alloc) - CNT_W'(pop);
        if (alloc && !alloc_error) begin
          fetch_ptr_q <= host_ptr_next(fetch_ptr_q);
        end
      end
    end
  end

  // Slot flags; responses in flight at a flush are marked to be dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      pend_q  <= '0;
      drop_q  <= '0;
      error_q <= '0;
    end else begin
      for (int s = 0; s < RBUF_DEPTH; s++) begin
        if (alloc_slot[s]) begin
          error_q[s] <= alloc_error;
        end
        if (clear) begin
          valid_q[s] <= 1'b0;
          pend_q[s]  <= 1'b0;
          drop_q[s]  <= 1'b0;
        end else begin
          pend_q[s] <= pend_kept[s];
          if (flush) begin
            valid_q[s] <= 1'b0;
            drop_q[s]  <= pend_kept[s];
          end else begin
            valid_q[s] <= (valid_q[s] && !pop_slot[s]) || (fill_slot[s] && !drop_q[s])
                          || (alloc_slot[s] && alloc_error);
            drop_q[s] <= drop_q[s] && !fill_slot[s];
          end
        end
      end
    end
  end

  // Slot payload
  always_ff @(posedge clk) begin
    for (int s = 0; s < RBUF_DEPTH; s++) begin
      if (alloc_slot[s]) begin
        slot_ptr_q[s] <= fetch_ptr_q;
      end
      if (mport_rbuf_ldm_valid && (mport_rbuf_ldm_slot == RBUF_IDX_W'(s))) begin
        data_q[s] <= mport_rbuf_ldm_data;
      end else if (mport_rbuf_imem_valid && (mport_rbuf_imem_slot == RBUF_IDX_W'(s))) begin
        data_q[s] <= mport_rbuf_imem_data;
      end
    end
  end

  assign rbuf_regs_rptr = rptr_q;

endmodule
