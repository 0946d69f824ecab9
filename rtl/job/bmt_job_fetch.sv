// Job descriptor and packet reads

module bmt_job_fetch
  import bmt_pkg::*;
  import bmt_job_pkg::*;
(
  input  logic                       clk,
  input  logic                       core_rst_n,

  // Ring settings
  input  logic [JOB_BEAT_ADDR_W-1:0] regs_all_jq_base,
  input  logic [JOB_SIZE_W-1:0]      regs_all_jq_size,
  input  logic [JOB_IDX_W-1:0]       regs_fetch_jq_prod,
  input  logic                       regs_fetch_enable,
  output logic [JOB_IDX_W-1:0]       fetch_regs_jq_cons,

  // Read address
  output logic                       job_mem_arvalid,
  input  logic                       mem_job_arready,
  output logic [MEM_ID_W-1:0]        job_mem_arid,
  output logic [MEM_ADDR_W-1:0]      job_mem_araddr,
  output logic [7:0]                 job_mem_arlen,

  // Read data
  input  logic                       mem_job_rvalid,
  input  logic [MEM_ID_W-1:0]        mem_job_rid,
  input  logic [MEM_DATA_W-1:0]      mem_job_rdata,
  input  logic [1:0]                 mem_job_rresp,

  // Slots
  input  logic                       slots_fetch_free_valid,
  input  logic [JOB_SLOT_W-1:0]      slots_fetch_free_slot,
  input  logic [JOB_GEN_W-1:0]       slots_fetch_free_gen,
  input  logic                       order_fetch_ready,
  output logic                       fetch_slots_alloc,
  output job_slot_t                  fetch_slots_entry,

  // Frames for the feeder and the packet buffer credit it returns
  output logic                       fetch_feed_valid,
  input  logic                       feed_fetch_ready,
  output job_frame_t                 fetch_feed_frame,
  input  logic                       feed_fetch_beat_pop,

  // Jobs that do not run
  output logic                       fetch_result_skip_valid,
  input  logic                       result_fetch_skip_ready,
  output job_cpl_t                   fetch_result_skip,

  output logic                       fetch_all_busy
);

  localparam int unsigned DESC_CNT_W = JOB_DESC_CNT_W;
  localparam int unsigned PKT_CNT_W = JOB_PKT_CNT_W;
  localparam int unsigned GEN_LEFT_W = 8;

  // Descriptor reads
  logic [JOB_IDX_W-1:0]       fetch_idx_q;
  logic [JOB_IDX_W-1:0]       cons_idx_q;
  logic [DESC_CNT_W-1:0]      desc_reserved_q;
  logic [16:0]                ring_entries;
  logic [JOB_IDX_W-1:0]       ring_mask;
  logic [JOB_IDX_W-1:0]       posted;
  logic [JOB_IDX_W-1:0]       avail;
  logic [JOB_IDX_W-1:0]       ring_pos;
  logic [16:0]                to_end;
  logic [JOB_BEAT_ADDR_W-1:0] desc_beat;
  logic [4:0]                 to_boundary;
  logic [DESC_CNT_W-1:0]      desc_free;
  logic [4:0]                 desc_len;
  logic                       desc_want;
  logic                       desc_issue;

  // Descriptor buffer
  logic                       desc_push;
  job_desc_t                  desc_in;
  logic                       desc_in_ready;
  logic                       desc_valid;
  logic                       desc_pop;
  job_desc_t                  desc_head;

  // Launch
  logic [JOB_IDX_W-1:0]       launch_idx_q;
  logic                       head_bad;
  logic                       launch_ok;
  logic                       launch_good;
  logic                       launch_skip;

  // Packet bursts
  logic                       gen_active_q;
  logic [JOB_BEAT_ADDR_W-1:0] gen_beat_q;
  logic [GEN_LEFT_W-1:0]      gen_left_q;
  logic [PKT_CNT_W-1:0]       pkt_reserved_q;
  logic [4:0]                 gen_to_boundary;
  logic [GEN_LEFT_W-1:0]      gen_burst;
  logic [PKT_CNT_W-1:0]       pkt_free;
  logic                       pkt_want;
  logic                       pkt_issue;
  logic                       gen_last;
  logic [GEN_LEFT_W-1:0]      head_beats;

  logic                       fetch_unused;

  // Read address register
  logic                       ar_load;
  logic                       pick_pkt;
  logic                       prefer_pkt_q;
  logic                       ar_valid_q;
  logic [MEM_ID_W-1:0]        ar_id_q;
  logic [JOB_BEAT_ADDR_W-1:0] ar_beat_q;
  logic [3:0]                 ar_len_q;

  // Count the jobs the host has posted
  assign ring_entries = 17'd1 << regs_all_jq_size;
  assign ring_mask = JOB_IDX_W'(ring_entries - 17'd1);
  assign posted = regs_fetch_jq_prod - cons_idx_q;
  assign avail = regs_fetch_jq_prod - fetch_idx_q;
  assign ring_pos = fetch_idx_q & ring_mask;
  assign to_end = ring_entries - {1'b0, ring_pos};
  assign desc_beat = regs_all_jq_base + JOB_BEAT_ADDR_W'(ring_pos);
  assign to_boundary = 5'd16 - {1'b0, desc_beat[3:0]};
  assign desc_free = DESC_CNT_W'(JOB_DESC_ROOM) - desc_reserved_q;

  // Size a descriptor burst by the jobs posted, the ring end, the 1 KB boundary and room
  always_comb begin
    desc_len = job_sat16({1'b0, avail});
    if (job_sat16(to_end) < desc_len) begin
      desc_len = job_sat16(to_end);
    end
    if (to_boundary < desc_len) begin
      desc_len = to_boundary;
    end
    if (desc_free < DESC_CNT_W'(desc_len)) begin
      desc_len = 5'(desc_free);
    end
  end

  assign desc_want = regs_fetch_enable && (avail != '0) && (avail <= posted)
                     && ({1'b0, posted} <= ring_entries) && (desc_len != '0);

  // Size a packet burst by the 1 KB boundary and wait for room for all of it
  assign gen_to_boundary = 5'd16 - {1'b0, gen_beat_q[3:0]};
  assign gen_burst = (gen_left_q < GEN_LEFT_W'(gen_to_boundary)) ? gen_left_q
                                                                  : GEN_LEFT_W'(gen_to_boundary);
  assign pkt_free = PKT_CNT_W'(JOB_PKT_ROOM) - pkt_reserved_q;
  assign pkt_want = gen_active_q && (9'(gen_burst) <= 9'(pkt_free));

  // Alternate between the two kinds of read when both wait
  assign ar_load = !ar_valid_q || mem_job_arready;
  assign pick_pkt = pkt_want && (!desc_want || prefer_pkt_q);
  assign pkt_issue = ar_load && pick_pkt;
  assign desc_issue = ar_load && desc_want && !pick_pkt;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_beat_q <= '0;
      ar_len_q <= '0;
      prefer_pkt_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= pkt_issue || desc_issue;
      if (pkt_issue) begin
        ar_id_q <= JOB_ID_PKT;
        ar_beat_q <= gen_beat_q;
        ar_len_q <= 4'(gen_burst - 1'b1);
        prefer_pkt_q <= 1'b0;
      end else if (desc_issue) begin
        ar_id_q <= JOB_ID_DESC;
        ar_beat_q <= desc_beat;
        ar_len_q <= 4'(desc_len - 1'b1);
        prefer_pkt_q <= 1'b1;
      end
    end
  end

  assign job_mem_arvalid = ar_valid_q;
  assign job_mem_arid = ar_id_q;
  assign job_mem_araddr = {ar_beat_q, 6'd0};
  assign job_mem_arlen = {4'd0, ar_len_q};

  // Advance the descriptor indices and credits
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fetch_idx_q <= '0;
      cons_idx_q <= '0;
      desc_reserved_q <= '0;
    end else begin
      if (desc_issue) begin
        fetch_idx_q <= fetch_idx_q + JOB_IDX_W'(desc_len);
      end
      if (desc_push) begin
        cons_idx_q <= cons_idx_q + 1'b1;
      end
      desc_reserved_q <= desc_reserved_q + (desc_issue ? DESC_CNT_W'(desc_len) : '0)
                         - DESC_CNT_W'(desc_pop);
    end
  end

  assign fetch_regs_jq_cons = cons_idx_q;

  // Take descriptor beats
  assign desc_push = mem_job_rvalid && (mem_job_rid == JOB_ID_DESC);
  assign desc_in.pkt_addr = mem_job_rdata[63:0];
  assign desc_in.res_addr = mem_job_rdata[127:64];
  assign desc_in.pkt_len = mem_job_rdata[128+:JOB_LEN_W];
  assign desc_in.res_size = mem_job_rdata[144+:JOB_LEN_W];
  assign desc_in.meta = mem_job_rdata[192+:STREAM_USER_W];
  assign desc_in.error = mem_job_rresp[1];

  bmt_fifo_ram #(
    .WIDTH ($bits(job_desc_t)),
    .DEPTH (JOB_DESC_DEPTH)
  ) u_desc_fifo (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .flush     (1'b0),
    .in_valid  (desc_push),
    .in_ready  (desc_in_ready),
    .in_data   (desc_in),
    .out_valid (desc_valid),
    .out_ready (desc_pop),
    .out_data  (desc_head)
  );

  // Check the head descriptor
  assign head_bad = desc_head.error || (desc_head.pkt_len == '0)
                    || (desc_head.pkt_len > JOB_LEN_W'(JOB_PKT_MAX))
                    || (desc_head.pkt_addr[5:0] != '0) || (desc_head.res_addr[5:0] != '0);
  assign head_beats = GEN_LEFT_W'((desc_head.pkt_len + JOB_LEN_W'(63)) >> JOB_BEAT_SHIFT);

  // Launch a job once the burst generator is free for it
  assign gen_last = pkt_issue && (gen_burst == gen_left_q);
  assign launch_ok = !gen_active_q || gen_last;
  assign launch_good = desc_valid && !head_bad && launch_ok && slots_fetch_free_valid
                       && feed_fetch_ready && order_fetch_ready;
  assign launch_skip = desc_valid && head_bad && result_fetch_skip_ready;
  assign desc_pop = launch_good || launch_skip;

  assign fetch_slots_alloc = launch_good;
  assign fetch_slots_entry.res_beat = desc_head.res_addr[MEM_ADDR_W-1:JOB_BEAT_SHIFT];
  assign fetch_slots_entry.res_size = desc_head.res_size;
  assign fetch_slots_entry.index = launch_idx_q;

  assign fetch_feed_valid = launch_good;
  assign fetch_feed_frame.len = desc_head.pkt_len;
  assign fetch_feed_frame.meta = {desc_head.meta[STREAM_USER_W-1:JOB_META_KEEP_LSB],
                                  slots_fetch_free_gen, slots_fetch_free_slot, 8'd0};
  assign fetch_feed_frame.slot = slots_fetch_free_slot;

  assign fetch_result_skip_valid = desc_valid && head_bad;
  assign fetch_result_skip.meta = '0;
  assign fetch_result_skip.index = launch_idx_q;
  assign fetch_result_skip.length = '0;
  always_comb begin
    fetch_result_skip.status = '0;
    fetch_result_skip.status[CPL_DESC_ERROR] = desc_head.error;
    fetch_result_skip.status[CPL_MALFORMED] = !desc_head.error;
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      launch_idx_q <= '0;
    end else if (desc_pop) begin
      launch_idx_q <= launch_idx_q + 1'b1;
    end
  end

  // Walk the packet in bursts
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      gen_active_q <= 1'b0;
      gen_beat_q <= '0;
      gen_left_q <= '0;
    end else if (launch_good) begin
      gen_active_q <= 1'b1;
      gen_beat_q <= desc_head.pkt_addr[MEM_ADDR_W-1:JOB_BEAT_SHIFT];
      gen_left_q <= head_beats;
    end else if (pkt_issue) begin
      gen_active_q <= !gen_last;
      gen_beat_q <= gen_beat_q + JOB_BEAT_ADDR_W'(gen_burst);
      gen_left_q <= gen_left_q - gen_burst;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pkt_reserved_q <= '0;
    end else begin
      pkt_reserved_q <= pkt_reserved_q + (pkt_issue ? PKT_CNT_W'(gen_burst) : '0)
                        - PKT_CNT_W'(feed_fetch_beat_pop);
    end
  end

  // Room is reserved before every descriptor read, so the buffer is never full here
  assign fetch_unused = ^{mem_job_rdata, mem_job_rresp, desc_in_ready};

  assign fetch_all_busy = ar_valid_q || gen_active_q || (desc_reserved_q != '0)
                          || (pkt_reserved_q != '0);

endmodule
