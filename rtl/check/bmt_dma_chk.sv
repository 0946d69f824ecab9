// Assertions of the DMA and its memory master

module bmt_dma_chk
  import bmt_pkg::*;
  import bmt_dma_pkg::*;
#(
  parameter bit DROP_HELD = 1'b0
) (
  input logic clk,
  input logic rst_n,
  input logic core_rst_n,

  // Memory master
  input logic [    MEM_ID_W-1:0] mem_awid,
  input logic [  MEM_ADDR_W-1:0] mem_awaddr,
  input logic [             7:0] mem_awlen,
  input logic [             2:0] mem_awsize,
  input logic [             1:0] mem_awburst,
  input logic                    mem_awvalid,
  input logic                    mem_awready,
  input logic [  MEM_DATA_W-1:0] mem_wdata,
  input logic [MEM_DATA_W/8-1:0] mem_wstrb,
  input logic                    mem_wlast,
  input logic                    mem_wvalid,
  input logic                    mem_wready,
  input logic [    MEM_ID_W-1:0] mem_bid,
  input logic                    mem_bvalid,
  input logic                    mem_bready,
  input logic [    MEM_ID_W-1:0] mem_arid,
  input logic [  MEM_ADDR_W-1:0] mem_araddr,
  input logic [             7:0] mem_arlen,
  input logic [             2:0] mem_arsize,
  input logic [             1:0] mem_arburst,
  input logic                    mem_arvalid,
  input logic                    mem_arready,
  input logic [    MEM_ID_W-1:0] mem_rid,
  input logic                    mem_rlast,
  input logic                    mem_rvalid,
  input logic                    mem_rready,

  // Port state
  input logic flush,
  input logic ar_load,
  input logic aw_load,
  input logic w_load,
  input logic drain,
  input logic core_live,

  // Commands and the data memory port
  input logic                      push_ex1,
  input logic      [DMA_TAG_W-1:0] push_tag,
  input logic      [ DMA_TAGS-1:0] active,
  input dma_done_t                 dma_pipe_done,
  input logic                      dma_ldm_req_valid,
  input logic                      ldm_dma_req_ready,
  input ldm_req_t                  dma_ldm_req,
  input logic                      dma_ldm_fill_valid,
  input logic                      ldm_dma_fill_ready,
  input ldm_req_t                  dma_ldm_fill_req
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned PAGE_BYTES = 4096;

  logic [ DMA_RD_IDS-1:0]      rd_out_q;
  logic [ DMA_RD_IDS-1:0][7:0] rd_len_q;
  logic [ DMA_RD_IDS-1:0][7:0] rd_beats_q;
  logic [ DMA_WR_IDS-1:0]      wr_out_q;
  logic [QUEUE_DEPTH-1:0][7:0] awq_q;
  logic [      QUEUE_W:0]      awq_wr_q;
  logic [      QUEUE_W:0]      awq_rd_q;
  logic [            7:0]      wbeats_q;
  logic [            7:0]      w_expect_len;
  logic                        w_expect_valid;
  logic [      QUEUE_W:0]      awq_count;
  logic                        awq_ahead;
  logic                        awq_held;
  logic                        ar_take;
  logic                        aw_take;
  logic                        w_take;
  logic                        r_take;
  logic                        b_take;
  logic [DMA_RD_ID_W-1:0]      rid;
  logic [DMA_WR_ID_W-1:0]      bidx;
  logic [   DMA_TAGS-1:0]      active_prev_q;

  assign ar_take = mem_arvalid && mem_arready;
  assign aw_take = mem_awvalid && mem_awready;
  assign w_take = mem_wvalid && mem_wready;
  assign r_take = mem_rvalid && mem_rready;
  assign b_take = mem_bvalid && mem_bready;
  assign rid = mem_rid[DMA_RD_ID_W-1:0];
  assign bidx = DMA_WR_ID_W'(mem_bid - MEM_ID_W'(DMA_WR_ID_BASE));

  // Track read IDs and their beats
  for (genvar id = 0; id < DMA_RD_IDS; id++) begin : g_rd
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_out_q[id]   <= 1'b0;
        rd_len_q[id]   <= '0;
        rd_beats_q[id] <= '0;
      end else begin
        if (ar_take && (mem_arid == MEM_ID_W'(id))) begin
          rd_out_q[id]   <= 1'b1;
          rd_len_q[id]   <= mem_arlen;
          rd_beats_q[id] <= '0;
        end else if (r_take && (mem_rid == MEM_ID_W'(id))) begin
          rd_beats_q[id] <= rd_beats_q[id] + 1'b1;
          if (mem_rlast) begin
            rd_out_q[id] <= 1'b0;
          end
        end
      end
    end
  end

  // Track write IDs and the beats owed to each write address
  for (genvar id = 0; id < DMA_WR_IDS; id++) begin : g_wr
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_out_q[id] <= 1'b0;
      end else if (aw_take && (mem_awid == MEM_ID_W'(DMA_WR_ID_BASE + id))) begin
        wr_out_q[id] <= 1'b1;
      end else if (b_take && (bidx == DMA_WR_ID_W'(id))) begin
        wr_out_q[id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awq_wr_q <= '0;
    end else if (aw_take) begin
      awq_wr_q <= awq_wr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      awq_q[awq_wr_q[QUEUE_W-1:0]] <= mem_awlen;
    end
  end

  // Data may run ahead of its address handshake, so the pending address counts too. A
  // whole burst may even end before its address is taken, and the read pointer then
  // runs one entry ahead until the address arrives; no data can follow before that.
  assign awq_count      = awq_wr_q - awq_rd_q;
  assign awq_ahead      = awq_count[QUEUE_W];
  assign awq_held       = (awq_count != '0) && !awq_ahead;
  assign w_expect_valid = awq_held || (mem_awvalid && !awq_ahead);
  assign w_expect_len   = awq_held ? awq_q[awq_rd_q[QUEUE_W-1:0]] : mem_awlen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awq_rd_q <= '0;
      wbeats_q <= '0;
    end else if (w_take) begin
      wbeats_q <= mem_wlast ? '0 : wbeats_q + 1'b1;
      if (mem_wlast) begin
        awq_rd_q <= awq_rd_q + 1'b1;
      end
    end
  end

  // Stable payload while valid and not ready; behind the arbiter a core reset drops the request
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_arvalid && !mem_arready |=> (DROP_HELD && !core_live) || mem_arvalid
        && $stable(
      {mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst}
  ))
  else $error("bmt_dma_chk: read address changed or dropped before arready");

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_awvalid && !mem_awready |=> (DROP_HELD && !core_live) || mem_awvalid
        && $stable(
      {mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst}
  ))
  else $error("bmt_dma_chk: write address changed or dropped before awready");

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_wvalid && !mem_wready |=> mem_wvalid && $stable(
      {mem_wdata, mem_wstrb, mem_wlast}
  ))
  else $error("bmt_dma_chk: write data changed or dropped before wready");

  // Burst shape: INCR of 64-byte beats, at most 16 beats, inside one 1 KB block and so one 4 KB page
  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_arvalid |-> (mem_arsize == DMA_AXSIZE) && (mem_arburst == DMA_BURST_INCR)
        && (mem_araddr[DMA_OFF_W-1:0] == '0) && (mem_arlen < 8'(DMA_BURST_BEATS))
        && ((13'(mem_araddr[11:0]) + ((13'(mem_arlen) + 13'd1) * 13'd64)) <= 13'(PAGE_BYTES))
        && ((11'(mem_araddr[9:0]) + ((11'(mem_arlen) + 11'd1) * 11'd64)) <= 11'(DMA_BURST_BYTES)))
  else $error("bmt_dma_chk: read burst of illegal shape at 0x%h, arlen %0d", mem_araddr, mem_arlen);

  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_awvalid |-> (mem_awsize == DMA_AXSIZE) && (mem_awburst == DMA_BURST_INCR)
        && (mem_awaddr[DMA_OFF_W-1:0] == '0) && (mem_awlen < 8'(DMA_BURST_BEATS))
        && ((13'(mem_awaddr[11:0]) + ((13'(mem_awlen) + 13'd1) * 13'd64)) <= 13'(PAGE_BYTES))
        && ((11'(mem_awaddr[9:0]) + ((11'(mem_awlen) + 11'd1) * 11'd64)) <= 11'(DMA_BURST_BYTES)))
  else
    $error("bmt_dma_chk: write burst of illegal shape at 0x%h, awlen %0d", mem_awaddr, mem_awlen);

  // IDs: reads 0 to 31, writes 32 to 39, none reissued while outstanding
  ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_take |-> (mem_arid < MEM_ID_W'(DMA_RD_IDS)) && !rd_out_q[DMA_RD_ID_W'(mem_arid)])
  else $error("bmt_dma_chk: read ID %0d reissued or out of range", mem_arid);

  aw_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_take |-> (mem_awid >= MEM_ID_W'(DMA_WR_ID_BASE))
        && (mem_awid < MEM_ID_W'(DMA_WR_ID_BASE + DMA_WR_IDS))
        && !wr_out_q[DMA_WR_ID_W'(mem_awid - MEM_ID_W'(DMA_WR_ID_BASE))])
  else $error("bmt_dma_chk: write ID %0d reissued or out of range", mem_awid);

  // Response counts
  r_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take |-> (mem_rid < MEM_ID_W'(DMA_RD_IDS)) && rd_out_q[rid])
  else $error("bmt_dma_chk: read data for ID %0d, which has no read outstanding", mem_rid);

  r_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take |-> (mem_rlast == (rd_beats_q[rid] == rd_len_q[rid])))
  else
    $error(
        "bmt_dma_chk: rlast of ID %0d after %0d beats of arlen %0d",
        mem_rid,
        rd_beats_q[rid] + 1,
        rd_len_q[rid]
    );

  b_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_take |-> (mem_bid >= MEM_ID_W'(DMA_WR_ID_BASE))
        && (mem_bid < MEM_ID_W'(DMA_WR_ID_BASE + DMA_WR_IDS)) && wr_out_q[bidx])
  else $error("bmt_dma_chk: write response for ID %0d, which has no write outstanding", mem_bid);

  w_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_take |-> w_expect_valid && (mem_wlast == (wbeats_q == w_expect_len)))
  else
    $error(
        "bmt_dma_chk: wlast after %0d beats, the write address has awlen %0d",
        wbeats_q + 1,
        w_expect_len
    );

  // Behind the arbiter, no request is offered in a core reset
  held_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    DROP_HELD && !core_live |-> !mem_arvalid && !mem_awvalid)
  else $error("bmt_dma_chk: a request was offered to the arbiter in a core reset");

  // Nothing new while draining, and zero strobes for beats owed across a core reset
  no_issue_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) (ar_load || aw_load) |-> !flush && core_live)
  else $error("bmt_dma_chk: a request was issued while draining after a core reset");

  drain_zero_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) w_load && drain |=> (mem_wstrb == '0))
  else $error("bmt_dma_chk: a write beat owed across a core reset has strobes set");

  // Nothing driven in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_quiet :
      assert (!mem_arvalid && !mem_awvalid && !mem_wvalid && !mem_rready && !mem_bready)
      else $error("bmt_dma_chk: the memory master is active in reset");
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      active_prev_q <= '0;
    end else begin
      active_prev_q <= active;
    end
  end

  // Commands: a tag is reissued only after it completed, and completes only when active
  tag_free :
  assert property (@(posedge clk) disable iff (!core_rst_n) push_ex1 |-> !active[push_tag])
  else $error("bmt_dma_chk: a command on pending tag %0d", push_tag);

  done_active :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    dma_pipe_done.valid |-> !active[dma_pipe_done.tag] && active_prev_q[dma_pipe_done.tag])
  else $error("bmt_dma_chk: completion of tag %0d, which was not active", dma_pipe_done.tag);

  // Data memory request held until taken
  ldm_stable :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    dma_ldm_req_valid && !ldm_dma_req_ready |=> dma_ldm_req_valid && $stable(
      dma_ldm_req
  ))
  else $error("bmt_dma_chk: data memory request changed before it was taken");

  ldm_fill_stable :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    dma_ldm_fill_valid && !ldm_dma_fill_ready |=> dma_ldm_fill_valid && $stable(
      dma_ldm_fill_req
  ))
  else $error("bmt_dma_chk: data memory write changed before it was taken");

  // Reads on the first port and writes on the second
  ldm_port_kind :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    (!dma_ldm_req_valid || !dma_ldm_req.write) && (!dma_ldm_fill_valid || dma_ldm_fill_req.write))
  else $error("bmt_dma_chk: data memory request on the wrong port");

endmodule

bind bmt_dma bmt_dma_chk #(
  .DROP_HELD(LOOKASIDE)
) u_dma_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .core_rst_n       (core_rst_n),
  .mem_awid         (mem_awid),
  .mem_awaddr       (mem_awaddr),
  .mem_awlen        (mem_awlen),
  .mem_awsize       (mem_awsize),
  .mem_awburst      (mem_awburst),
  .mem_awvalid      (mem_awvalid),
  .mem_awready      (mem_awready),
  .mem_wdata        (mem_wdata),
  .mem_wstrb        (mem_wstrb),
  .mem_wlast        (mem_wlast),
  .mem_wvalid       (mem_wvalid),
  .mem_wready       (mem_wready),
  .mem_bid          (mem_bid),
  .mem_bvalid       (mem_bvalid),
  .mem_bready       (mem_bready),
  .mem_arid         (mem_arid),
  .mem_araddr       (mem_araddr),
  .mem_arlen        (mem_arlen),
  .mem_arsize       (mem_arsize),
  .mem_arburst      (mem_arburst),
  .mem_arvalid      (mem_arvalid),
  .mem_arready      (mem_arready),
  .mem_rid          (mem_rid),
  .mem_rlast        (mem_rlast),
  .mem_rvalid       (mem_rvalid),
  .mem_rready       (mem_rready),
  .flush            (u_axi.flush_q),
  .ar_load          (u_axi.ar_load),
  .aw_load          (u_axi.aw_load),
  .w_load           (u_axi.w_load),
  .drain            (u_axi.drain),
  .core_live        (u_axi.core_axi_live),
  .push_ex1         (push_ex1),
  .push_tag         (uop_ex1.tag),
  .active           (u_cmd.active_q),
  .dma_pipe_done    (dma_pipe_done),
  .dma_ldm_req_valid(dma_ldm_req_valid),
  .ldm_dma_req_ready(ldm_dma_req_ready),
  .dma_ldm_req      (dma_ldm_req),
  .dma_ldm_fill_valid(dma_ldm_fill_valid),
  .ldm_dma_fill_ready(ldm_dma_fill_ready),
  .dma_ldm_fill_req (dma_ldm_fill_req)
);
