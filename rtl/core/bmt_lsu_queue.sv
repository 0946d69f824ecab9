// Load-store request queue and data memory issue

module bmt_lsu_queue
  import bmt_pkg::*;
  import bmt_lsu_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input logic clk,
  input logic rst_n,

  // Entry from EX1, written whenever EX1 holds an access and kept on commit
  input logic       write_ex1,
  input logic       push_ex1,
  input lsu_entry_t entry_ex1,

  // Ordering against ingress and the CRC reader
  input ring_state_t         ring,
  input engine_range_t [3:0] unread,
  input engine_range_t [DMA_TAGS-1:0] dma_unread,

  // Data memory request
  output logic     req_valid,
  input  logic     req_ready,
  output ldm_req_t req,

  // Tag release by the data memory response
  input logic                 rsp_valid,
  input logic [LDM_TAG_W-1:0] rsp_tag,

  // Tag record for write-back, and loads that need no access
  output logic                          alloc_valid,
  output logic          [LDM_TAG_W-1:0] alloc_tag,
  output lsu_tag_info_t                 alloc_info,
  output logic                          local_valid,
  output logic          [          4:0] local_dst,

  output logic [LSU_QUEUE_CNT_W-1:0] count,
  output logic                       pending_valid,
  output logic [          SEQ_W-1:0] pending_seq,
  output logic                       perform_valid,
  output logic [          SEQ_W-1:0] perform_seq,
  output logic                       busy
);

  // Entry fields read by the issue decision and the next-head checks
  typedef struct packed {
    ldm_kind_e                             kind;
    logic                                  write;
    logic                                  empty;
    logic [SEQ_W-1:0]                      seq;
    logic [DMEM_ADDR_W-1:0]                addr;
    logic [LSU_SPAN_W-1:0]                 span_lo;
    logic [LSU_SPAN_W-1:0]                 span_hi;
    logic [NUM_LANES-1:0]                  lane_en;
    logic [NUM_LANES-1:0][DMEM_WORD_W-1:0] lane_word;
    logic [NUM_LANES-1:0]                  lane_next;
    logic [VBYTES-1:0]                     ring_strb;
  } queue_ctrl_t;

  // Entry fields read only once the head leaves
  typedef struct packed {
    logic                                    load;
    logic                                    scalar;
    op1_e                                    op;
    logic [4:0]                              dst;
    logic                                    field_valid;
    logic [FIELD_WIDTH_W-1:0]                field_width;
    logic [NUM_LANES-1:0][FIELD_SHIFT_W-1:0] lane_shift;
    logic [VBYTES-1:0]                       strb;
    logic [VLEN-1:0]                         wdata;
  } queue_payload_t;

  localparam int unsigned CTRL_W = $bits(queue_ctrl_t);
  localparam int unsigned PAYLOAD_W = $bits(queue_payload_t);

  // Split an entry into its two parts
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic queue_ctrl_t entry_ctrl(input lsu_entry_t entry);
    queue_ctrl_t ctrl;
    ctrl.kind = entry.kind;
    ctrl.write = entry.write;
    ctrl.empty = entry.empty;
    ctrl.seq = entry.seq;
    ctrl.addr = entry.addr;
    ctrl.span_lo = entry.span_lo;
    ctrl.span_hi = entry.span_hi;
    ctrl.lane_en = entry.lane_en;
    ctrl.lane_word = entry.lane_word;
    ctrl.lane_next = entry.field.lane_next;
    ctrl.ring_strb = entry.ring_strb;
    return ctrl;
  endfunction

  function automatic queue_payload_t entry_payload(input lsu_entry_t entry);
    queue_payload_t payload;
    payload.load = entry.load;
    payload.scalar = entry.scalar;
    payload.op = entry.op;
    payload.dst = entry.dst;
    payload.field_valid = entry.field.valid;
    payload.field_width = entry.field.width;
    payload.lane_shift = entry.field.lane_shift;
    payload.strb = entry.strb;
    payload.wdata = entry.wdata;
    return payload;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Join the two parts into a whole entry
  function automatic lsu_entry_t entry_join(input queue_ctrl_t ctrl, input queue_payload_t payload);
    lsu_entry_t entry;
    entry.kind = ctrl.kind;
    entry.write = ctrl.write;
    entry.load = payload.load;
    entry.scalar = payload.scalar;
    entry.empty = ctrl.empty;
    entry.op = payload.op;
    entry.dst = payload.dst;
    entry.seq = ctrl.seq;
    entry.addr = ctrl.addr;
    entry.span_lo = ctrl.span_lo;
    entry.span_hi = ctrl.span_hi;
    entry.lane_en = ctrl.lane_en;
    entry.lane_word = ctrl.lane_word;
    entry.field.valid = payload.field_valid;
    entry.field.width = payload.field_width;
    entry.field.lane_next = ctrl.lane_next;
    entry.field.lane_shift = payload.lane_shift;
    entry.strb = payload.strb;
    entry.ring_strb = ctrl.ring_strb;
    entry.wdata = payload.wdata;
    return entry;
  endfunction

  queue_ctrl_t    [LSU_QUEUE_DEPTH-1:0]                ctrl_q;
  queue_ctrl_t                                         ctrl_ex1;
  queue_ctrl_t                                         head_ctrl;
  logic           [LSU_QUEUE_PTR_W-1:0]                head_ptr_q;
  logic           [LSU_QUEUE_DEPTH-1:0]                head_sel_q;
  logic           [LSU_QUEUE_DEPTH-1:0]                advance_sel_q;
  logic           [         CTRL_W-1:0]                head_ctrl_bits;
  logic           [         CTRL_W-1:0]                advance_ctrl_bits;
  logic           [LSU_QUEUE_PTR_W-1:0]                tail_ptr_q;
  logic           [LSU_QUEUE_CNT_W-1:0]                count_q;
  lsu_entry_t                                          head;
  logic                                                head_valid;

  queue_payload_t                                      payload_ex1;
  queue_payload_t                                      payload_ram;
  queue_payload_t                                      payload_side_q;
  queue_payload_t                                      head_payload;
  logic                                                payload_read;
  logic           [LSU_QUEUE_PTR_W-1:0]                payload_read_ptr;
  logic                                                payload_side_load;
  logic                                                payload_ram_stay_q;
  logic                                                payload_ram_advance_q;
  logic                                                payload_from_ram;

  logic                                                ring_active_q;
  logic           [    DMEM_ADDR_W-1:0]                ring_free_end_q;
  logic                                                ring_moved;
  lsu_entry_t                                          head_check_entry;
  lsu_entry_t                                          next_check_entry;
  lsu_entry_t                                          ex1_check_entry;
  logic                                                head_hit;
  logic                                                head_touch;
  logic                                                next_hit;
  logic                                                next_touch;
  logic                                                ex1_hit;
  logic                                                ex1_touch;
  logic                                                head_hit_q;
  logic                                                head_touch_q;
  logic                                                next_hit_q;
  logic                                                next_touch_q;
  logic                                                ex1_hit_q;
  logic                                                ex1_touch_q;
  logic                                                head_valid_q;
  logic                                                many_q;
  logic                                                stay_hit;
  logic                                                stay_touch;
  logic                                                advance_hit;
  logic                                                advance_touch;
  logic                                                popped_q;
  logic                                                head_ring_hit;
  logic                                                head_in_ring;

  logic                                                unread_hit;
  logic                                                dma_unread_hit;

  logic                                                head_wait;
  logic                                                tag_free;
  logic           [      LDM_TAG_W-1:0]                free_tag;
  logic                                                out_free;
  logic                                                issue;
  logic                                                load_out;
  logic                                                retire_local;
  logic                                                pop;

  logic                                                out_valid_q;
  ldm_req_t                                            out_req_q;
  logic           [          SEQ_W-1:0]                out_seq_q;
  logic           [   LSU_NUM_TAGS-1:0]                tag_busy_q;
  logic           [   LSU_NUM_TAGS-1:0]                tag_set;
  logic           [   LSU_NUM_TAGS-1:0]                tag_clear;
  logic           [      LDM_TAG_W:0]                  alloc_ptr_q;
  logic           [      LDM_TAG_W:0]                  retire_ptr_q;
  logic                                                tag_held;
  logic                                                tag_retire;
  logic           [   LSU_NUM_TAGS-1:0][SEQ_W-1:0]     tag_seq_q;

  assign ctrl_ex1 = entry_ctrl(entry_ex1);
  assign payload_ex1 = entry_payload(entry_ex1);

  // Store the checked fields in flops, written at the tail in EX1 before the
  // commit is known
  always_ff @(posedge clk) begin
    for (int k = 0; k < LSU_QUEUE_DEPTH; k++) begin
      if (write_ex1 && (tail_ptr_q == LSU_QUEUE_PTR_W'(k))) begin
        ctrl_q[k] <= ctrl_ex1;
      end
    end
  end

  assign pop = issue | retire_local;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr_q <= '0;
      tail_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_ex1) begin
        tail_ptr_q <= tail_ptr_q + LSU_QUEUE_PTR_W'(1);
      end
      if (pop) begin
        head_ptr_q <= head_ptr_q + LSU_QUEUE_PTR_W'(1);
      end
      if (push_ex1 != pop) begin
        count_q <= push_ex1 ? count_q + LSU_QUEUE_CNT_W'(1) : count_q - LSU_QUEUE_CNT_W'(1);
      end
    end
  end

  // Keep one-hot copies of the head pointer and of the slot behind it, so
  // that the wide selects below start from flops rather than from a decoder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_sel_q <= LSU_QUEUE_DEPTH'(1);
      advance_sel_q <= LSU_QUEUE_DEPTH'(2);
    end else if (pop) begin
      head_sel_q <= {head_sel_q[LSU_QUEUE_DEPTH-2:0], head_sel_q[LSU_QUEUE_DEPTH-1]};
      advance_sel_q <= {advance_sel_q[LSU_QUEUE_DEPTH-2:0], advance_sel_q[LSU_QUEUE_DEPTH-1]};
    end
  end

  // Select the stored fields of the head and of the entry behind it
  always_comb begin
    head_ctrl_bits = '0;
    advance_ctrl_bits = '0;
    for (int k = 0; k < LSU_QUEUE_DEPTH; k++) begin
      head_ctrl_bits |= {CTRL_W{head_sel_q[k]}} & ctrl_q[k];
      advance_ctrl_bits |= {CTRL_W{advance_sel_q[k]}} & ctrl_q[k];
    end
  end

  assign count = count_q;
  assign head_ctrl = queue_ctrl_t'(head_ctrl_bits);
  assign head_valid = count_q != '0;

  // Store the payload in the RAM, at the same tail slot
  bmt_ram_1r1w #(
    .DEPTH(LSU_QUEUE_DEPTH),
    .WIDTH(PAYLOAD_W)
  ) u_payload_ram (
    .clk    (clk),
    .wr_en  (write_ex1),
    .wr_addr(tail_ptr_q),
    .wr_data(payload_ex1),
    .rd_en  (payload_read),
    .rd_addr(payload_read_ptr),
    .rd_data(payload_ram)
  );

  // Read the next head's payload ahead without waiting for the pop. The RAM
  // reads the entry that is already stored, which is the head itself while it
  // is the only entry and the entry behind it otherwise. The side register
  // takes the other one: the entry written in EX1, or the present head. The
  // RAM never reads the tail slot, so a read never meets the write of its word.
  assign payload_read = count_q != '0;
  assign payload_read_ptr = (count_q == LSU_QUEUE_CNT_W'(1)) ? head_ptr_q : head_ptr_q + LSU_QUEUE_PTR_W'(1);
  assign payload_side_load = write_ex1 || (count_q > LSU_QUEUE_CNT_W'(1));

  always_ff @(posedge clk) begin
    if (payload_side_load) begin
      payload_side_q <= (count_q > LSU_QUEUE_CNT_W'(1)) ? head_payload : payload_ex1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_ram_stay_q <= 1'b0;
      payload_ram_advance_q <= 1'b0;
    end else begin
      payload_ram_stay_q <= count_q == LSU_QUEUE_CNT_W'(1);
      payload_ram_advance_q <= count_q > LSU_QUEUE_CNT_W'(1);
    end
  end

  // Choose by the last pop only after the flops, as the ring flags do, to
  // keep the pop off the wide payload. Either choice uses the RAM only in the
  // cycle after its read.
  assign payload_from_ram = popped_q ? payload_ram_advance_q : payload_ram_stay_q;
  assign head_payload = payload_from_ram ? payload_ram : payload_side_q;
  assign head = entry_join(head_ctrl, head_payload);

  // Check the next head against the ring a cycle ahead and register the
  // result, to keep the pointer compares off the issue decision. The next head
  // is the entry behind the head when the head leaves and the head otherwise,
  // and the entry written in EX1 when that one is the queue's only entry.
  // Each candidate has its own check, and the queue count picks among the
  // registered results, so the count's fanout stays off the compares.
  assign head_check_entry = entry_join(head_ctrl, '0);
  assign next_check_entry = entry_join(queue_ctrl_t'(advance_ctrl_bits), '0);
  assign ex1_check_entry = entry_join(ctrl_ex1, '0);

  bmt_lsu_ring #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_head_ring (
    .entry     (head_check_entry),
    .ring      (ring),
    .ring_hit  (head_hit),
    .ring_touch(head_touch)
  );

  bmt_lsu_ring #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_next_ring (
    .entry     (next_check_entry),
    .ring      (ring),
    .ring_hit  (next_hit),
    .ring_touch(next_touch)
  );

  bmt_lsu_ring #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_ex1_ring (
    .entry     (ex1_check_entry),
    .ring      (ring),
    .ring_hit  (ex1_hit),
    .ring_touch(ex1_touch)
  );

  // Keep every result and choose by the count and the last pop only in the
  // next cycle. Choosing before the flops let synthesis share one compare
  // between the entries, which put the choice ahead of the compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_hit_q <= 1'b0;
      head_touch_q <= 1'b0;
      next_hit_q <= 1'b0;
      next_touch_q <= 1'b0;
      ex1_hit_q <= 1'b0;
      ex1_touch_q <= 1'b0;
      head_valid_q <= 1'b0;
      many_q <= 1'b0;
      popped_q <= 1'b0;
      ring_active_q <= 1'b0;
      ring_free_end_q <= '0;
    end else begin
      head_hit_q <= head_hit;
      head_touch_q <= head_touch;
      next_hit_q <= next_hit;
      next_touch_q <= next_touch;
      ex1_hit_q <= ex1_hit;
      ex1_touch_q <= ex1_touch;
      head_valid_q <= head_valid;
      many_q <= count_q > LSU_QUEUE_CNT_W'(1);
      popped_q <= pop;
      ring_active_q <= ring.active;
      ring_free_end_q <= ring.free_end;
    end
  end

  // The ring flags of the head therefore hold the ring state of the cycle
  // before. A late write pointer only makes the unwritten region look larger,
  // but a late free end or enable would make it look smaller, so a request to
  // ring bytes waits in any cycle in which either of those moves.
  assign stay_hit = head_valid_q ? head_hit_q : ex1_hit_q;
  assign stay_touch = head_valid_q ? head_touch_q : ex1_touch_q;
  assign advance_hit = many_q ? next_hit_q : ex1_hit_q;
  assign advance_touch = many_q ? next_touch_q : ex1_touch_q;
  assign head_ring_hit = popped_q ? advance_hit : stay_hit;
  assign head_in_ring = popped_q ? advance_touch : stay_touch;
  assign ring_moved = (ring.active != ring_active_q) || (ring.free_end != ring_free_end_q);

  // Unread ranges of older CRC commands, against stores only
  bmt_lsu_unread #(
    .NUM_RANGES(4)
  ) u_ccu_unread (
    .head      (head),
    .unread    (unread),
    .unread_hit(unread_hit)
  );

  // Unread sources of older DMA write commands, against stores only
  bmt_lsu_unread #(
    .NUM_RANGES(DMA_TAGS)
  ) u_dma_unread (
    .head      (head),
    .unread    (dma_unread),
    .unread_hit(dma_unread_hit)
  );

  assign head_wait = head_ring_hit | (ring_moved & head_in_ring) | unread_hit | dma_unread_hit;

  // Hand out tags in issue order and retire them in the same order, so that
  // the oldest access not yet performed is the one at the retire pointer.
  // A tag answered early stays held until the older ones are answered.
  assign free_tag = alloc_ptr_q[LDM_TAG_W-1:0];
  assign tag_held = alloc_ptr_q != retire_ptr_q;
  assign tag_free = (alloc_ptr_q[LDM_TAG_W-1:0] != retire_ptr_q[LDM_TAG_W-1:0])
                  || (alloc_ptr_q[LDM_TAG_W] == retire_ptr_q[LDM_TAG_W]);
  assign tag_retire = tag_held && !tag_busy_q[retire_ptr_q[LDM_TAG_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q  <= '0;
      retire_ptr_q <= '0;
    end else begin
      if (issue) begin
        alloc_ptr_q <= alloc_ptr_q + (LDM_TAG_W + 1)'(1);
      end
      if (tag_retire) begin
        retire_ptr_q <= retire_ptr_q + (LDM_TAG_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < LSU_NUM_TAGS; t++) begin
      if (issue && (free_tag == LDM_TAG_W'(t))) begin
        tag_seq_q[t] <= head.seq;
      end
    end
  end

  // Move the head to the output register, or retire an empty load on the spot.
  // An empty load yields to a response so that the two never share a write port.
  assign out_free = !out_valid_q || req_ready;
  assign issue = head_valid && !head.empty && !head_wait && tag_free && out_free;
  assign retire_local = head_valid && head.empty && !rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= issue;
    end
  end

  // Load the request data whenever the output register is free, so that only
  // the valid bit and the tag state wait for the late ordering checks.
  assign load_out = head_valid && out_free;

  always_ff @(posedge clk) begin
    if (load_out) begin
      out_req_q.kind <= head.kind;
      out_req_q.write <= head.write;
      out_req_q.addr <= head.addr;
      out_req_q.lane_en <= head.lane_en;
      out_req_q.lane_word <= head.lane_word;
      out_req_q.field <= head.field;
      out_req_q.strb <= head.strb;
      out_req_q.wdata <= head.wdata;
      out_req_q.tag <= free_tag;
      out_seq_q <= head.seq;
    end
  end

  assign req_valid = out_valid_q;
  assign req = out_req_q;

  // Tags in use from issue to response
  always_comb begin
    tag_set   = '0;
    tag_clear = '0;
    if (issue) begin
      tag_set[free_tag] = 1'b1;
    end
    if (rsp_valid) begin
      tag_clear[rsp_tag] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else if (issue || rsp_valid) begin
      tag_busy_q <= (tag_busy_q & ~tag_clear) | tag_set;
    end
  end

  // Write-back record and local retire
  assign alloc_valid = load_out && tag_free;
  assign alloc_tag = free_tag;
  assign alloc_info.write = head.write;
  assign alloc_info.load = head.load;
  assign alloc_info.scalar = head.scalar;
  assign alloc_info.op = head.op;
  assign alloc_info.dst = head.dst;
  assign alloc_info.byte_en = head.strb;
  assign local_valid = retire_local;
  assign local_dst = head.dst;

  // Oldest request not yet taken by the data memory
  assign pending_valid = out_valid_q || head_valid;
  assign pending_seq = out_valid_q ? out_seq_q : head.seq;

  // Oldest access not yet performed
  assign perform_valid = tag_held || head_valid;
  assign perform_seq = tag_held ? tag_seq_q[retire_ptr_q[LDM_TAG_W-1:0]] : head.seq;

  assign busy = head_valid || out_valid_q || (tag_busy_q != '0);

endmodule
