// Host register writes and prefetched reads against earlier aperture writes

module bmt_host_order_prop
  import bmt_pkg::*;
  import bmt_host_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic [HOST_ID_W-1:0]   host_awid,
  input logic [HOST_ADDR_W-1:0] host_awaddr,
  input logic [7:0]             host_awlen,
  input logic [1:0]             host_awburst,
  input logic                   host_awvalid,
  input logic [HOST_DATA_W-1:0] host_wdata,
  input logic [HOST_STRB_W-1:0] host_wstrb,
  input logic                   host_wvalid,
  input logic                   host_bready,
  input logic                   runctl_all_running,
  input logic                   runctl_all_core_rst_active,
  input logic                   runctl_all_core_rst_clear,
  input logic                   runctl_all_dbg_idle,
  input logic                   runctl_awr_dbg_done,
  input logic                   runctl_awr_dbg_error,
  input logic                   pipe_host_db_set_valid,
  input logic                   mport_wbuf_ready,
  input logic [1:0]             mport_wbuf_retire,
  input logic                   mport_rbuf_ready,
  input logic                   fill_valid,
  input logic [RBUF_IDX_W-1:0]  fill_slot,
  input logic [HOST_DATA_W-1:0] fill_data,
  input logic                   ard_rbuf_ready,
  input host_ptr_t              watch_ptr,
  input logic [HOST_DATA_W-1:0] watch_init
);

  localparam int unsigned COUNT_W = $clog2(WBUF_DEPTH) + 2;
  localparam int unsigned WBUF_IDX_W = $clog2(WBUF_DEPTH);

  // Write side outputs
  logic                   host_awready;
  logic                   host_wready;
  logic [HOST_ID_W-1:0]   host_bid;
  logic [1:0]             host_bresp;
  logic                   host_bvalid;
  logic                   reg_wr_valid;
  host_reg_e              reg_wr_index;
  logic [HOST_DATA_W-1:0] reg_wr_data;
  logic [HOST_STRB_W-1:0] reg_wr_strb;
  logic                   dbg_pending;
  logic                   wbuf_push_valid;
  logic                   wbuf_push_ready;
  host_wentry_t           wbuf_push_entry;
  host_ptr_t              wptr;
  logic                   dbg_start;
  logic [HOST_DATA_W-1:0] dbg_wdata;
  logic [HOST_STRB_W-1:0] dbg_strb;

  // Buffer outputs
  logic                   send_valid;
  host_wentry_t           send_entry;
  logic                   wbuf_empty;
  host_ptr_t              rptr;
  logic                   fetch_valid;
  host_ptr_t              fetch_ptr;
  logic [RBUF_IDX_W-1:0]  fetch_slot;
  logic                   read_valid;
  logic [HOST_DATA_W-1:0] read_data;
  logic                   read_error;

  // Memory port model and followed word
  host_ptr_t              watch_q;
  logic [HOST_DATA_W-1:0] memory_word_q;
  logic [HOST_DATA_W-1:0] host_word_q;
  logic [COUNT_W-1:0]     accepted_q;
  logic [COUNT_W-1:0]     sent_q;
  logic [WBUF_DEPTH-1:0]                  sent_hit_q;
  logic [WBUF_DEPTH-1:0][HOST_STRB_W-1:0] sent_strb_q;
  logic [WBUF_DEPTH-1:0][HOST_DATA_W-1:0] sent_data_q;
  logic [WBUF_IDX_W-1:0]  sent_head_q;
  logic [WBUF_IDX_W-1:0]  sent_tail_q;
  logic [RBUF_DEPTH-1:0]                  fetch_open_q;
  logic [RBUF_DEPTH-1:0]                  fetch_hit_q;
  logic [RBUF_DEPTH-1:0][HOST_DATA_W-1:0] fetch_word_q;
  logic                   send;
  logic                   push;
  logic [HOST_DATA_W-1:0] retired_word;
  logic                   initialized_q;

  initial initialized_q = 1'b0;

  bmt_host_axi_wr u_axi_wr (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .host_ready_enable          (1'b1),
    .host_awid                  (host_awid),
    .host_awaddr                (host_awaddr),
    .host_awlen                 (host_awlen),
    .host_awburst               (host_awburst),
    .host_awvalid               (host_awvalid),
    .host_awready               (host_awready),
    .host_wdata                 (host_wdata),
    .host_wstrb                 (host_wstrb),
    .host_wvalid                (host_wvalid),
    .host_wready                (host_wready),
    .host_bid                   (host_bid),
    .host_bresp                 (host_bresp),
    .host_bvalid                (host_bvalid),
    .host_bready                (host_bready),
    .runctl_all_running         (runctl_all_running),
    .runctl_all_core_rst_active (runctl_all_core_rst_active),
    .wbuf_all_empty             (wbuf_empty),
    .runctl_all_dbg_idle        (runctl_all_dbg_idle),
    .awr_all_wr_valid           (reg_wr_valid),
    .awr_all_wr_index           (reg_wr_index),
    .awr_all_wr_data            (reg_wr_data),
    .awr_all_wr_strb            (reg_wr_strb),
    .awr_all_dbg_pending        (dbg_pending),
    .awr_wbuf_valid             (wbuf_push_valid),
    .wbuf_awr_ready             (wbuf_push_ready),
    .awr_wbuf_entry             (wbuf_push_entry),
    .awr_regs_wptr              (wptr),
    .awr_runctl_dbg_start       (dbg_start),
    .awr_runctl_dbg_wdata       (dbg_wdata),
    .awr_runctl_dbg_strb        (dbg_strb),
    .runctl_awr_dbg_done        (runctl_awr_dbg_done),
    .runctl_awr_dbg_error       (runctl_awr_dbg_error)
  );

  bmt_host_wbuf u_wbuf (
    .clk               (clk),
    .rst_n             (rst_n),
    .awr_wbuf_valid    (wbuf_push_valid),
    .wbuf_awr_ready    (wbuf_push_ready),
    .awr_wbuf_entry    (wbuf_push_entry),
    .wbuf_mport_valid  (send_valid),
    .mport_wbuf_ready  (mport_wbuf_ready),
    .wbuf_mport_entry  (send_entry),
    .mport_wbuf_retire (mport_wbuf_retire),
    .wbuf_all_empty    (wbuf_empty)
  );

  bmt_host_rbuf u_rbuf (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .runctl_all_core_rst_clear (runctl_all_core_rst_clear),
    .runctl_all_running        (runctl_all_running),
    .pipe_host_db_set_valid    (pipe_host_db_set_valid),
    .wbuf_all_empty            (wbuf_empty),
    .awr_all_wr_valid          (reg_wr_valid),
    .awr_all_wr_index          (reg_wr_index),
    .awr_all_wr_data           (reg_wr_data),
    .awr_all_wr_strb           (reg_wr_strb),
    .rbuf_regs_rptr            (rptr),
    .awr_wbuf_valid            (wbuf_push_valid && wbuf_push_ready),
    .awr_wbuf_ptr              (wbuf_push_entry.ptr),
    .rbuf_mport_valid          (fetch_valid),
    .mport_rbuf_ready          (mport_rbuf_ready),
    .rbuf_mport_ptr            (fetch_ptr),
    .rbuf_mport_slot           (fetch_slot),
    .mport_rbuf_ldm_valid      (fill_valid),
    .mport_rbuf_ldm_slot       (fill_slot),
    .mport_rbuf_ldm_data       (fill_data),
    .mport_rbuf_imem_valid     (1'b0),
    .mport_rbuf_imem_slot      ('0),
    .mport_rbuf_imem_data      ('0),
    .rbuf_ard_valid            (read_valid),
    .ard_rbuf_ready            (ard_rbuf_ready),
    .rbuf_ard_data             (read_data),
    .rbuf_ard_error            (read_error)
  );

  assign push = wbuf_push_valid && wbuf_push_ready;
  assign send = send_valid && mport_wbuf_ready;

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  // Start from reset and keep rst_n high after it, because the memory word outlives a
  // block reset while the posted writes do not. Hold the followed word's address.
  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (watch_ptr == watch_q);
    end
  end

  // Retire sent writes in order, two a cycle at most, and fill only requested slots
  always_comb begin
    assume (mport_wbuf_retire != 2'd3);
    assume (COUNT_W'(mport_wbuf_retire) <= sent_q);
    if (fill_valid) begin
      assume (fetch_open_q[fill_slot]);
      if (fetch_hit_q[fill_slot]) begin
        assume (fill_data == fetch_word_q[fill_slot]);
      end
    end
  end

  // Perform each write at its retirement, the latest point the memory port allows
  always_comb begin
    retired_word = memory_word_q;
    if (mport_wbuf_retire != '0 && sent_hit_q[sent_head_q]) begin
      retired_word = host_merge(retired_word, sent_data_q[sent_head_q], sent_strb_q[sent_head_q]);
    end
    if (mport_wbuf_retire == 2'd2 && sent_hit_q[WBUF_IDX_W'(sent_head_q + 1'b1)]) begin
      retired_word = host_merge(retired_word, sent_data_q[WBUF_IDX_W'(sent_head_q + 1'b1)],
                                sent_strb_q[WBUF_IDX_W'(sent_head_q + 1'b1)]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      sent_q <= '0;
      sent_head_q <= '0;
      sent_tail_q <= '0;
      sent_hit_q <= '0;
      fetch_open_q <= '0;
      fetch_hit_q <= '0;
    end else begin
      accepted_q <= accepted_q + COUNT_W'(push) - COUNT_W'(mport_wbuf_retire);
      sent_q <= sent_q + COUNT_W'(send) - COUNT_W'(mport_wbuf_retire);
      sent_head_q <= sent_head_q + WBUF_IDX_W'(mport_wbuf_retire);
      if (send) begin
        sent_tail_q <= sent_tail_q + 1'b1;
        sent_hit_q[sent_tail_q] <= send_entry.ptr == watch_ptr;
      end
      if (fill_valid) begin
        fetch_open_q[fill_slot] <= 1'b0;
      end
      // A core reset lasts long enough to drop every read in flight in the data memory
      if (runctl_all_core_rst_clear) begin
        fetch_open_q <= '0;
      end else if (fetch_valid && mport_rbuf_ready) begin
        fetch_open_q[fetch_slot] <= 1'b1;
        fetch_hit_q[fetch_slot] <= fetch_ptr == watch_ptr;
        fetch_word_q[fetch_slot] <= memory_word_q;
      end
    end
  end

  // Follow the word in memory and as the host wrote it
  always_ff @(posedge clk) begin
    watch_q <= watch_ptr;
    if (!initialized_q) begin
      memory_word_q <= watch_init;
      host_word_q <= watch_init;
    end else begin
      memory_word_q <= retired_word;
      if (push && wbuf_push_entry.ptr == watch_ptr) begin
        host_word_q <= host_merge(host_word_q, wbuf_push_entry.data, wbuf_push_entry.strb);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      sent_strb_q[sent_tail_q] <= send_entry.strb;
      sent_data_q[sent_tail_q] <= send_entry.data;
    end
  end

  // A register write finds every earlier aperture write performed, and a read of the
  // followed word returns the host's latest write to it
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      if (reg_wr_valid) begin
        assert (accepted_q == '0);
      end
      if (read_valid && ard_rbuf_ready && !read_error && rptr == watch_ptr) begin
        assert (read_data == host_word_q);
      end
    end
  end

  // Show that the depth reaches a register write behind an aperture write and a
  // prefetched read of a written word
  always_ff @(posedge clk) begin
    if (initialized_q && rst_n) begin
      cover (reg_wr_valid && accepted_q == '0 && memory_word_q != watch_init);
      cover (read_valid && ard_rbuf_ready && !read_error && rptr == watch_ptr
             && host_word_q != watch_init);
    end
  end

endmodule
