// Write length FIFO of the job DMA stays within the write order FIFO

module bmt_job_wlen_prop
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic                       core_rst_n,

  // Egress stream, slots, release order and skipped jobs as the result writer sees them
  input logic [  STREAM_DATA_W-1:0] pkt_result_tdata,
  input logic [  STREAM_KEEP_W-1:0] pkt_result_tkeep,
  input logic                       pkt_result_tlast,
  input logic [  STREAM_USER_W-1:0] pkt_result_tuser,
  input logic                       pkt_result_tvalid,
  input logic                       slots_result_valid,
  input job_slot_t                  slots_result_entry,
  input logic                       slots_result_err,
  input logic                       order_result_hold,
  input logic                       order_result_cpl_valid,
  input job_cpl_t                   order_result_cpl,
  input logic                       fetch_result_skip_valid,
  input job_cpl_t                   fetch_result_skip,
  input logic [JOB_BEAT_ADDR_W-1:0] regs_all_cq_base,
  input logic [     JOB_SIZE_W-1:0] regs_all_cq_size,
  input logic [      JOB_IDX_W-1:0] regs_result_cq_head,

  // Memory side of the drain
  input logic                       mem_awready,
  input logic                       mem_wready,
  input logic                       mem_bvalid,
  input logic [       MEM_ID_W-1:0] mem_bid,
  input logic [                1:0] mem_bresp
);

  localparam int unsigned WORDER_CNT_W = $clog2(JOB_WORDER_DEPTH) + 1;
  localparam int unsigned OPEN_W = 6;

  // Result writer outputs
  logic                       result_pkt_tready;
  logic [     JOB_SLOT_W-1:0] result_slots_slot;
  logic [      JOB_GEN_W-1:0] result_slots_gen;
  logic                       result_slots_claim;
  logic                       result_slots_free;
  logic                       result_order_first;
  logic                       result_order_cpl_ready;
  logic                       result_fetch_skip_ready;
  logic [      JOB_IDX_W-1:0] result_regs_cq_tail;
  logic                       result_host_done;
  logic [        JST_NUM-1:0] result_regs_sticky_set;
  logic                       result_all_busy;
  logic                       unit_awvalid;
  logic                       unit_awready;
  logic [       MEM_ID_W-1:0] unit_awid;
  logic [     MEM_ADDR_W-1:0] unit_awaddr;
  logic [                7:0] unit_awlen;
  logic [     MEM_DATA_W-1:0] unit_wdata;
  logic [ MEM_DATA_W/8-1:0] unit_wstrb;
  logic                       unit_wlast;
  logic                       unit_wvalid;
  logic                       unit_wready;

  // Drain outputs
  logic                       unit_arready;
  logic                       mem_arvalid;
  logic [       MEM_ID_W-1:0] mem_arid;
  logic [     MEM_ADDR_W-1:0] mem_araddr;
  logic [                7:0] mem_arlen;
  logic                       mem_awvalid;
  logic [       MEM_ID_W-1:0] mem_awid;
  logic [     MEM_ADDR_W-1:0] mem_awaddr;
  logic [                7:0] mem_awlen;
  logic                       mem_wvalid;
  logic [     MEM_DATA_W-1:0] mem_wdata;
  logic [ MEM_DATA_W/8-1:0] mem_wstrb;
  logic                       mem_wlast;
  logic                       drain_live;
  logic                       drain_flush;
  logic                       drain_active;
  logic                       drain_open;
  logic                       drain_ar_load;
  logic                       drain_aw_load;
  logic                       drain_w_load;
  logic                       drain_ar_drop;
  logic                       drain_aw_drop;

  logic [         OPEN_W-1:0] granted_q;
  logic [   WORDER_CNT_W-1:0] wlen_count;
  logic [   WORDER_CNT_W-1:0] worder_count;
  logic                       initialized_q;

  initial initialized_q = 1'b0;

  bmt_job_result u_result (
    .clk                     (clk),
    .core_rst_n              (core_rst_n),
    .pkt_result_tdata        (pkt_result_tdata),
    .pkt_result_tkeep        (pkt_result_tkeep),
    .pkt_result_tlast        (pkt_result_tlast),
    .pkt_result_tuser        (pkt_result_tuser),
    .pkt_result_tvalid       (pkt_result_tvalid),
    .result_pkt_tready       (result_pkt_tready),
    .result_slots_slot       (result_slots_slot),
    .result_slots_gen        (result_slots_gen),
    .slots_result_valid      (slots_result_valid),
    .slots_result_entry      (slots_result_entry),
    .slots_result_err        (slots_result_err),
    .result_slots_claim      (result_slots_claim),
    .result_slots_free       (result_slots_free),
    .result_order_first      (result_order_first),
    .order_result_hold       (order_result_hold),
    .order_result_cpl_valid  (order_result_cpl_valid),
    .result_order_cpl_ready  (result_order_cpl_ready),
    .order_result_cpl        (order_result_cpl),
    .fetch_result_skip_valid (fetch_result_skip_valid),
    .result_fetch_skip_ready (result_fetch_skip_ready),
    .fetch_result_skip       (fetch_result_skip),
    .regs_all_cq_base        (regs_all_cq_base),
    .regs_all_cq_size        (regs_all_cq_size),
    .regs_result_cq_head     (regs_result_cq_head),
    .result_regs_cq_tail     (result_regs_cq_tail),
    .result_host_done        (result_host_done),
    .result_regs_sticky_set  (result_regs_sticky_set),
    .job_mem_awvalid         (unit_awvalid),
    .mem_job_awready         (unit_awready),
    .job_mem_awid            (unit_awid),
    .job_mem_awaddr          (unit_awaddr),
    .job_mem_awlen           (unit_awlen),
    .job_mem_wdata           (unit_wdata),
    .job_mem_wstrb           (unit_wstrb),
    .job_mem_wlast           (unit_wlast),
    .job_mem_wvalid          (unit_wvalid),
    .mem_job_wready          (unit_wready),
    .mem_job_bvalid          (mem_bvalid && drain_open),
    .mem_job_bid             (mem_bid),
    .mem_job_bresp           (mem_bresp),
    .result_all_busy         (result_all_busy)
  );

  // The drain as the job DMA sets it up, with no reads
  bmt_axi_drain #(
    .WLEN_DEPTH (JOB_WORDER_DEPTH),
    .OUT_W      (7),
    .W_FLOP     (1'b0),
    .DROP_HELD  (1'b1)
  ) u_drain (
    .clk               (clk),
    .rst_n             (rst_n),
    .core_live         (core_rst_n),
    .core_axi_ar_valid (1'b0),
    .axi_core_ar_ready (unit_arready),
    .core_axi_ar_id    ('0),
    .core_axi_ar_addr  ('0),
    .core_axi_ar_len   ('0),
    .core_axi_aw_valid (unit_awvalid),
    .axi_core_aw_ready (unit_awready),
    .core_axi_aw_id    (unit_awid),
    .core_axi_aw_addr  (unit_awaddr),
    .core_axi_aw_len   (unit_awlen),
    .core_axi_w_valid  (unit_wvalid),
    .axi_core_w_ready  (unit_wready),
    .core_axi_w_data   (unit_wdata),
    .core_axi_w_strb   (unit_wstrb),
    .mem_axi_r_done    (1'b0),
    .mem_axi_b_done    (mem_bvalid),
    .mem_arvalid       (mem_arvalid),
    .mem_arready       (1'b0),
    .mem_arid          (mem_arid),
    .mem_araddr        (mem_araddr),
    .mem_arlen         (mem_arlen),
    .mem_awvalid       (mem_awvalid),
    .mem_awready       (mem_awready),
    .mem_awid          (mem_awid),
    .mem_awaddr        (mem_awaddr),
    .mem_awlen         (mem_awlen),
    .mem_wvalid        (mem_wvalid),
    .mem_wready        (mem_wready),
    .mem_wdata         (mem_wdata),
    .mem_wstrb         (mem_wstrb),
    .mem_wlast         (mem_wlast),
    .axi_all_live      (drain_live),
    .axi_all_drain_q   (drain_flush),
    .axi_all_drain     (drain_active),
    .axi_all_open      (drain_open),
    .axi_all_ar_load   (drain_ar_load),
    .axi_all_aw_load   (drain_aw_load),
    .axi_all_w_load    (drain_w_load),
    .axi_all_ar_drop   (drain_ar_drop),
    .axi_all_aw_drop   (drain_aw_drop)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  // Count the bursts that the arbiter has granted and whose data is still due
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      granted_q <= granted_q + OPEN_W'(mem_awvalid && mem_awready)
                   - OPEN_W'(mem_wvalid && mem_wready && mem_wlast);
    end
  end

  // Reset the core with the unit, and take write data only of a granted burst, as the
  // arbiter routes the data by the order of its grants
  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!core_rst_n);
    end
    if (mem_wready) begin
      assume (granted_q != '0);
    end
  end

  assign wlen_count = u_drain.u_wlen_fifo.count;
  assign worder_count = u_result.u_worder_fifo.count;

  // Outside a drain every length has its write order entry, and the address held in the
  // result writer has one more
  always_comb begin
    if (initialized_q && rst_n) begin
      assert (wlen_count <= WORDER_CNT_W'(JOB_WORDER_DEPTH));
      if (core_rst_n && !drain_active) begin
        assert ((wlen_count + WORDER_CNT_W'(unit_awvalid)) == worder_count);
        if (unit_awvalid) begin
          assert (u_drain.wlen_ready);
        end
      end
    end
  end

  // Strengthen the induction: the lengths match entry by entry and so do the beat counts,
  // the address held in the result writer is its newest entry, a drain holds at most that
  // address on the result side, and the granted bursts are the lengths not held or dropped
  always_comb begin
    if (initialized_q && rst_n) begin
      assert (u_drain.g_drop.wlen_count_q == wlen_count);
      assert (granted_q == OPEN_W'(wlen_count) - OPEN_W'(u_drain.awvalid_q)
                           - OPEN_W'(u_drain.g_drop.wdead_q));
      if (u_drain.awvalid_q) begin
        assert (wlen_count != '0);
      end
      if (!u_drain.live_q) begin
        assert ((wlen_count == '0) && !u_drain.awvalid_q && !u_drain.g_drop.wdead_q);
      end
      if (u_drain.g_drop.wdead_q) begin
        assert (drain_active && !u_drain.awvalid_q && (wlen_count != '0));
      end
      if ((granted_q == '0) || (u_drain.g_drop.wdead_q && (wlen_count == WORDER_CNT_W'(1)))) begin
        assert (u_drain.wbeat_q == '0);
      end
      if ((wlen_count != '0) && !u_drain.g_drop.wdead_q) begin
        assert (u_drain.wbeat_q <= u_drain.wlen_head);
      end
      if (core_rst_n) begin
        if (worder_count == '0) begin
          assert (u_result.w_count_q == '0);
        end else begin
          assert (u_result.w_count_q <= u_result.worder_head.len);
          if (u_result.worder_head.cpl) begin
            assert (u_result.w_count_q == '0);
          end
        end
        if (unit_awvalid) begin
          assert (worder_count != '0);
          assert (u_result.u_worder_fifo.entry_q[u_result.u_worder_fifo.wr_ptr_q[3:0]-1'b1][3:0]
                  == u_result.aw_len_q);
        end
        if (drain_active) begin
          assert (worder_count == WORDER_CNT_W'(unit_awvalid));
          assert (u_result.w_count_q == '0);
        end else begin
          assert (u_drain.wbeat_q == {4'd0, u_result.w_count_q});
        end
      end
    end
  end

  for (genvar k = 0; k < JOB_WORDER_DEPTH; k++) begin : g_entry
    logic [7:0] wlen_entry;
    logic [4:0] worder_entry;
    logic [3:0] worder_len;

    assign wlen_entry = u_drain.u_wlen_fifo.entry_q[u_drain.u_wlen_fifo.rd_ptr_q[3:0]+4'(k)];
    assign worder_entry = u_result.u_worder_fifo.entry_q[u_result.u_worder_fifo.rd_ptr_q[3:0]+4'(k)];
    assign worder_len = worder_entry[3:0];

    // A completion write is one beat, and no burst is longer than 16
    always_comb begin
      if (initialized_q && rst_n && (WORDER_CNT_W'(k) < wlen_count)) begin
        assert (wlen_entry[7:4] == '0);
      end
    end

    always_comb begin
      if (initialized_q && core_rst_n && (WORDER_CNT_W'(k) < worder_count) && worder_entry[4]) begin
        assert (worder_len == '0);
      end
    end

    always_comb begin
      if (initialized_q && rst_n && core_rst_n && !drain_active
          && (WORDER_CNT_W'(k) < wlen_count)) begin
        assert (wlen_entry == {4'd0, worder_len});
      end
    end
  end

endmodule
