// Host port checker

module bmt_host_chk
  import bmt_pkg::*;
  import bmt_host_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // AXI slave
  input  logic [HOST_ID_W-1:0]   host_awid,
  input  logic [HOST_ADDR_W-1:0] host_awaddr,
  input  logic [7:0]             host_awlen,
  input  logic [2:0]             host_awsize,
  input  logic [1:0]             host_awburst,
  input  logic                   host_awvalid,
  input  logic                   host_awready,
  input  logic [HOST_DATA_W-1:0] host_wdata,
  input  logic [HOST_STRB_W-1:0] host_wstrb,
  input  logic                   host_wlast,
  input  logic                   host_wvalid,
  input  logic                   host_wready,
  input  logic [HOST_ID_W-1:0]   host_bid,
  input  logic [1:0]             host_bresp,
  input  logic                   host_bvalid,
  input  logic                   host_bready,
  input  logic [HOST_ID_W-1:0]   host_arid,
  input  logic [HOST_ADDR_W-1:0] host_araddr,
  input  logic [7:0]             host_arlen,
  input  logic [2:0]             host_arsize,
  input  logic [1:0]             host_arburst,
  input  logic                   host_arvalid,
  input  logic                   host_arready,
  input  logic [HOST_ID_W-1:0]   host_rid,
  input  logic [HOST_DATA_W-1:0] host_rdata,
  input  logic [1:0]             host_rresp,
  input  logic                   host_rlast,
  input  logic                   host_rvalid,
  input  logic                   host_rready,

  // Toward the core
  input  logic                   host_core_rst_n,
  input  logic                   host_ldm_req_valid,
  input  logic                   ldm_host_req_ready,
  input  ldm_req_t               host_ldm_req,
  input  logic                   ldm_rsp_valid,
  input  imem_req_t              host_pipe_imem_req,
  input  logic                   pipe_host_imem_ready,
  input  logic                   pipe_host_imem_rvalid,
  input  logic                   host_pipe_start,
  input  logic                   host_pipe_step,
  input  logic                   host_pipe_stop,
  input  logic                   host_pipe_pc_load,
  input  dbg_req_t               host_pipe_dbg,
  input  logic                   dbg_done,
  input  logic                   irq,

  // Internal state
  input  logic                   core_rst_clear,
  input  logic                   reg_wr_valid,
  input  logic                   wbuf_empty,
  input  logic                   wbuf_push,
  input  logic                   wbuf_push_ready,
  input  logic [3:0]             wbuf_count,
  input  logic [3:0]             wbuf_inflight,
  input  logic [1:0]             wbuf_retire,
  input  logic                   prefetch_issue,
  input  logic [3:0]             rbuf_count,
  input  logic [RBUF_DEPTH-1:0]  rbuf_pend,
  input  logic                   rbuf_ldm_fill,
  input  logic [RBUF_IDX_W-1:0]  rbuf_ldm_slot,
  input  logic                   rbuf_imem_fill,
  input  logic [RBUF_IDX_W-1:0]  rbuf_imem_slot,
  input  logic                   rbuf_head_match,
  input  logic                   b_push,
  input  logic                   b_push_ready,
  input  logic                   slot_push,
  input  logic                   slot_held,
  input  logic                   dbg_start_wr,
  input  logic                   dbg_start_rd,
  input  logic                   dbg_idle,
  input  logic [NUM_IRQ-1:0]     irq_status,
  input  logic [NUM_IRQ-1:0]     irq_enable
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_IDX_W = 4;
  localparam int unsigned COUNT_W = 16;

  // Bursts in flight, kept by the checker from the address channels
  logic [QUEUE_DEPTH-1:0][7:0]           aw_len_q;
  logic [QUEUE_DEPTH-1:0][HOST_ID_W-1:0] aw_id_q;
  logic [QUEUE_IDX_W:0]                  aw_wr_q;
  logic [QUEUE_IDX_W:0]                  aw_data_q;
  logic [QUEUE_IDX_W:0]                  aw_resp_q;
  logic [7:0]                            w_beat_q;
  logic [QUEUE_DEPTH-1:0][7:0]           ar_len_q;
  logic [QUEUE_DEPTH-1:0][HOST_ID_W-1:0] ar_id_q;
  logic [QUEUE_IDX_W:0]                  ar_wr_q;
  logic [QUEUE_IDX_W:0]                  ar_rd_q;
  logic [7:0]                            r_beat_q;

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  logic w_last_expected;
  logic r_last_expected;

  // Requests toward the core still owed a response
  logic [COUNT_W-1:0] ldm_owed_q;
  logic [COUNT_W-1:0] imem_owed_q;
  logic [COUNT_W-1:0] rst_low_q;
  logic               rst_from_block_q;

  assign aw_hs = host_awvalid && host_awready;
  assign w_hs = host_wvalid && host_wready;
  assign b_hs = host_bvalid && host_bready;
  assign ar_hs = host_arvalid && host_arready;
  assign r_hs = host_rvalid && host_rready;
  assign w_last_expected = (aw_data_q != aw_wr_q)
                           && (w_beat_q == aw_len_q[aw_data_q[QUEUE_IDX_W-1:0]]);
  assign r_last_expected = (ar_rd_q != ar_wr_q) && (r_beat_q == ar_len_q[ar_rd_q[QUEUE_IDX_W-1:0]]);

  // Track bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wr_q   <= '0;
      aw_data_q <= '0;
      aw_resp_q <= '0;
      w_beat_q  <= '0;
      ar_wr_q   <= '0;
      ar_rd_q   <= '0;
      r_beat_q  <= '0;
    end else begin
      if (aw_hs) begin
        aw_len_q[aw_wr_q[QUEUE_IDX_W-1:0]] <= host_awlen;
        aw_id_q[aw_wr_q[QUEUE_IDX_W-1:0]] <= host_awid;
        aw_wr_q <= aw_wr_q + 1'b1;
      end
      if (w_hs) begin
        if (w_last_expected) begin
          w_beat_q  <= '0;
          aw_data_q <= aw_data_q + 1'b1;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
      if (b_hs) begin
        aw_resp_q <= aw_resp_q + 1'b1;
      end
      if (ar_hs) begin
        ar_len_q[ar_wr_q[QUEUE_IDX_W-1:0]] <= host_arlen;
        ar_id_q[ar_wr_q[QUEUE_IDX_W-1:0]] <= host_arid;
        ar_wr_q <= ar_wr_q + 1'b1;
      end
      if (r_hs) begin
        if (r_last_expected) begin
          r_beat_q <= '0;
          ar_rd_q  <= ar_rd_q + 1'b1;
        end else begin
          r_beat_q <= r_beat_q + 1'b1;
        end
      end
    end
  end

  // Count requests owed a response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldm_owed_q  <= '0;
      imem_owed_q <= '0;
    end else if (core_rst_clear) begin
      ldm_owed_q  <= '0;
      imem_owed_q <= '0;
    end else begin
      ldm_owed_q <= ldm_owed_q + COUNT_W'(host_ldm_req_valid && ldm_host_req_ready)
                    - COUNT_W'(ldm_rsp_valid);
      imem_owed_q <= imem_owed_q
                     + COUNT_W'(host_pipe_imem_req.valid && !host_pipe_imem_req.write
                                && pipe_host_imem_ready)
                     - COUNT_W'(pipe_host_imem_rvalid);
    end
  end

  // Measure the core reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_low_q <= '0;
      rst_from_block_q <= 1'b1;
    end else if (!host_core_rst_n) begin
      rst_low_q <= rst_low_q + 1'b1;
    end else begin
      rst_low_q <= '0;
      rst_from_block_q <= 1'b0;
    end
  end

  // Nothing moves during the block reset; the reset is sampled as data here on purpose
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !host_awready && !host_wready && !host_arready && !host_bvalid && !host_rvalid)
  else $error("host: AXI transfer possible during reset");
  /* verilator lint_on SYNCASYNCNET */

  // AXI valid held until ready, payload stable
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_awvalid && !host_awready |=> host_awvalid
      && $stable(
      {host_awid, host_awaddr, host_awlen, host_awsize, host_awburst}
  ))
  else $error("host: AW dropped or changed before awready");
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_wvalid && !host_wready |=> host_wvalid && $stable(
      {host_wdata, host_wstrb, host_wlast}
  ))
  else $error("host: W dropped or changed before wready");
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_bvalid && !host_bready |=> host_bvalid && $stable(
      {host_bid, host_bresp}
  ))
  else $error("host: B dropped or changed before bready");
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_arvalid && !host_arready |=> host_arvalid
      && $stable(
      {host_arid, host_araddr, host_arlen, host_arsize, host_arburst}
  ))
  else $error("host: AR dropped or changed before arready");
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_rvalid && !host_rready |=> host_rvalid
      && $stable(
      {host_rid, host_rdata, host_rresp, host_rlast}
  ))
  else $error("host: R dropped or changed before rready");

  // One response per burst, last flags where the lengths put them
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> aw_data_q != aw_wr_q)
  else $error("host: W beat taken ahead of its address");
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> host_wlast == w_last_expected)
  else $error("host: wlast does not match awlen");
  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) host_bvalid |-> aw_resp_q != aw_data_q)
  else $error("host: write response before the last beat");
  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_bvalid |-> host_bid == aw_id_q[aw_resp_q[QUEUE_IDX_W-1:0]])
  else $error("host: write response ID out of order");
  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_bvalid |-> host_bresp == AXI_RESP_OKAY || host_bresp == AXI_RESP_SLVERR)
  else $error("host: write response code");
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) host_rvalid |-> ar_rd_q != ar_wr_q)
  else $error("host: read data without a burst");
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_rvalid |-> host_rlast == r_last_expected)
  else $error("host: rlast does not match arlen");
  a_r_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_rvalid |-> host_rid == ar_id_q[ar_rd_q[QUEUE_IDX_W-1:0]])
  else $error("host: read ID out of order");
  a_r_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_rvalid && host_rresp == AXI_RESP_SLVERR |-> host_rdata == '0)
  else $error("host: failed read returns data");

  // Data memory slot handshake
  a_ldm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_ldm_req_valid && !ldm_host_req_ready && !core_rst_clear
      |=> host_ldm_req_valid && $stable(
      host_ldm_req
  ))
  else $error("host: data memory request dropped or changed before ready");
  a_ldm_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldm_rsp_valid && !core_rst_clear |-> ldm_owed_q != '0)
  else $error("host: data memory response without a request");
  a_ldm_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_ldm_req_valid |-> host_ldm_req.kind == LDM_BLOCK && host_ldm_req.addr[2:0] == '0
      && host_ldm_req.strb[VBYTES-1:HOST_STRB_W] == '0)
  else $error("host: data memory request not an aligned 8-byte block");

  // Instruction memory handshake
  a_imem_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_pipe_imem_req.valid && !pipe_host_imem_ready && !core_rst_clear
      |=> host_pipe_imem_req.valid && $stable(
      host_pipe_imem_req
  ))
  else $error("host: instruction memory request dropped or changed before ready");
  a_imem_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_host_imem_rvalid && !core_rst_clear |-> imem_owed_q != '0)
  else $error("host: instruction memory data without a read");

  // Debug handshake
  a_dbg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_pipe_dbg.valid && !dbg_done && !core_rst_clear |=> host_pipe_dbg.valid && $stable(
      host_pipe_dbg
  ))
  else $error("host: debug request dropped or changed before done");
  a_dbg_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_pipe_dbg.valid && dbg_done |=> !host_pipe_dbg.valid)
  else $error("host: debug request kept after done");
  a_dbg_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dbg_start_wr || dbg_start_rd) |-> !(dbg_start_wr && dbg_start_rd) && dbg_idle)
  else $error("host: debug access started while another is open");

  // Run and step reach a pipeline with no instruction memory or debug request open
  a_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_pipe_start || host_pipe_step |-> !host_pipe_imem_req.valid && !host_pipe_dbg.valid)
  else $error("host: run or step while a request to the pipeline is open");

  // Core reset: its length and a quiet core port while it lasts
  a_core_rst_len :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      host_core_rst_n
  ) && !rst_from_block_q |-> rst_low_q == COUNT_W'(CORE_RESET_CYCLES))
  else $error("host: core reset not %0d cycles long", CORE_RESET_CYCLES);
  a_core_rst_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !host_core_rst_n |-> !host_ldm_req_valid && !host_pipe_imem_req.valid && !host_pipe_dbg.valid
      && !host_pipe_start && !host_pipe_step && !host_pipe_stop && !host_pipe_pc_load)
  else $error("host: request toward the core during the core reset");
  a_core_rst_wbuf :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(host_core_rst_n) |-> wbuf_empty)
  else $error("host: core reset with posted writes in flight");

  // Ordering of register writes behind posted writes
  a_reg_after_wbuf :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_valid |-> wbuf_empty)
  else $error("host: register write acts ahead of posted writes");
  a_prefetch_after_wbuf :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_issue |-> wbuf_empty)
  else $error("host: prefetch issued while posted writes are pending");

  // Buffers neither overflow nor underflow
  a_wbuf_push :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_push |-> wbuf_push_ready)
  else $error("host: posted-write buffer overflow");
  a_wbuf_count :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_count <= 4'(WBUF_DEPTH))
  else $error("host: posted-write buffer count out of range");
  a_wbuf_retire :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(wbuf_retire) <= wbuf_inflight)
  else $error("host: posted write retired without being sent");
  a_rbuf_count :
  assert property (@(posedge clk) disable iff (!rst_n) rbuf_count <= 4'(RBUF_DEPTH))
  else $error("host: read buffer count out of range");
  a_rbuf_ldm_fill :
  assert property (@(posedge clk) disable iff (!rst_n || core_rst_clear)
    rbuf_ldm_fill |-> rbuf_pend[rbuf_ldm_slot])
  else $error("host: read data for a slot with no request");
  a_rbuf_imem_fill :
  assert property (@(posedge clk) disable iff (!rst_n || core_rst_clear)
    rbuf_imem_fill |-> rbuf_pend[rbuf_imem_slot])
  else $error("host: instruction data for a slot with no request");
  a_rbuf_fill_two :
  assert property (@(posedge clk) disable iff (!rst_n || core_rst_clear)
    rbuf_ldm_fill && rbuf_imem_fill |-> rbuf_ldm_slot != rbuf_imem_slot)
  else $error("host: two fills of one slot");
  a_rbuf_head :
  assert property (@(posedge clk) disable iff (!rst_n) rbuf_count != '0 |-> rbuf_head_match)
  else $error("host: read buffer head is not at RPTR");
  a_b_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) b_push |-> b_push_ready)
  else $error("host: write response queue overflow");

  // One instruction memory read in flight at most, as the host formal task proves
  a_slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n) slot_push && slot_held |-> pipe_host_imem_rvalid)
  else $error("host: instruction read slot taken while another read is in flight");
  a_slot_return :
  assert property (@(posedge clk) disable iff (!rst_n || core_rst_clear)
    pipe_host_imem_rvalid |-> slot_held)
  else $error("host: instruction read returned with no slot held");

  // Return each instruction memory read in the next cycle, which the formal task assumes
  a_imem_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || core_rst_clear)
    pipe_host_imem_rvalid == $past(
      host_pipe_imem_req.valid && !host_pipe_imem_req.write && pipe_host_imem_ready
  ))
  else $error("host: instruction read not returned in the next cycle");

  // Interrupt from a flop
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(irq_status & irq_enable)))
  else $error("host: irq does not follow the enabled causes");

endmodule
