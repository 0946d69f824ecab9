// Egress reader and ring release

module bmt_pkt_egr_rd
  import bmt_pkg::*;
  import bmt_pkt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Head of the tx queue
  input  logic     txq_egr_valid,
  input  tx_desc_t txq_egr_desc,
  output logic     egr_txq_pop,

  // Frame state
  output logic         [PKT_FID_W-1:0] egr_rxq_fid,
  input  rx_lookup_t                   rxq_egr_lookup,
  output logic         [PKT_FID_W-1:0] rel_rxq_fid,
  input  logic                         rxq_rel_present,
  input  logic                         rxq_rel_done,
  output logic                         rel_rxq_release,
  input  rx_progress_t                 ing_egr_progress,
  input  pkt_order_t                   core_egr_order,

  // Data memory reads
  output logic     egr_ldm_valid,
  input  logic     ldm_egr_ready,
  output ldm_req_t egr_ldm_req,
  input  ldm_rsp_t ldm_egr_rsp,

  // Chunks to the assembler
  output logic                   rd_asm_valid,
  output chunk_info_t            rd_asm_info,
  output logic        [VLEN-1:0] rd_asm_data,
  output logic                   rd_asm_more,
  input  logic                   asm_rd_pop,

  // Oldest descriptor whose age is still compared
  output logic             rd_age_valid,
  output logic [SEQ_W-1:0] rd_age_seq,

  // Oldest queued release and the egress frames through its descriptor
  output logic                 rd_rel_pending,
  output logic [PKT_FID_W-1:0] rd_rel_frames,

  output logic rd_busy
);

  localparam int unsigned ADDR_W = DMEM_ADDR_W + 2;
  localparam int unsigned PEND_W = PKT_CHUNK_IDX_W + 2;

  // Descriptor being read
  logic                                                act_q;
  logic         [        PKT_FID_W-1:0]                fid_q;
  logic         [            SEQ_W-1:0]                seq_q;
  logic                                                fcs_q;
  logic                                                release_q;
  logic                                                uses_frame_q;
  logic                                                meta_staged_q;
  logic         [                 63:0]                meta_q;
  logic         [                  1:0]                seg_valid_q;
  logic         [                  1:0]                seg_ring_q;
  seg_end_e     [                  1:0]                seg_end_q;
  logic         [           ADDR_W-1:0]                second_addr_q;
  logic                                                second_bytes_q;
  logic         [                  1:0][   ADDR_W-1:0] seg_limit_q;
  logic                                                seg_idx_q;
  logic         [           ADDR_W-1:0]                cur_q;
  logic                                                sent_any_q;

  // Frame state, one cycle old, which only delays reads
  rx_lookup_t                                          frame_q;
  rx_progress_t                                        progress_q;

  // Current segment
  logic                                                frame_done;
  logic                                                frame_open;
  logic         [           ADDR_W-1:0]                frame_end;
  logic                                                end_known;
  logic         [           ADDR_W-1:0]                seg_end;
  logic         [           ADDR_W-1:0]                remaining;
  logic                                                seg_over;
  logic                                                last_seg;
  logic         [        PKT_CNT_W-1:0]                count;
  logic                                                final_read;
  logic         [           VBYTES-1:0]                read_strb;
  logic                                                short_read;
  logic         [           ADDR_W-1:0]                cur_full;
  logic         [           ADDR_W-1:0]                cur_next;
  logic         [           ADDR_W-1:0]                written_limit;
  logic                                                written_ok;
  logic                                                order_ok;
  logic                                                status_ok;
  logic                                                chunk_room;
  logic                                                req_free;
  logic                                                issue;
  logic                                                marker;
  logic                                                seg_step;
  logic                                                finish;
  logic                                                start;
  logic                                                seg_more;
  logic                                                more_q;

  // Request register
  logic                                                req_valid_q;
  ldm_req_t                                            req_q;
  logic         [        LDM_TAG_W-1:0]                tag_q;

  // Chunk buffer in request order
  chunk_info_t  [       PKT_CHUNKS-1:0]                chunk_info_q;
  logic         [       PKT_CHUNKS-1:0][     VLEN-1:0] chunk_data_q;
  logic         [       PKT_CHUNKS-1:0]                chunk_filled_q;
  logic         [  PKT_CHUNK_IDX_W-1:0]                chunk_head_q;
  logic         [  PKT_CHUNK_IDX_W-1:0]                chunk_tail_q;
  logic         [    PKT_CHUNK_IDX_W:0]                chunk_count_q;
  logic                                                chunk_push;
  chunk_info_t                                         chunk_new;
  logic         [  PKT_CHUNK_IDX_W-1:0]                fill_idx;
  logic         [       PKT_CHUNKS-1:0]                chunk_wait_q;
  logic         [  PKT_CHUNK_IDX_W-1:0]                scan_q;
  logic         [    PKT_CHUNK_IDX_W:0]                unscanned_q;
  logic                                                scan_step;

  // Release queue
  logic         [     PKT_RELEASES-1:0][PKT_FID_W-1:0] rel_fid_q;
  logic         [     PKT_RELEASES-1:0][    SEQ_W-1:0] rel_seq_q;
  logic         [     PKT_RELEASES-1:0][   PEND_W-1:0] rel_mark_q;
  logic         [     PKT_RELEASES-1:0]                rel_read_q;
  logic         [PKT_RELEASE_IDX_W-1:0]                rel_head_q;
  logic         [PKT_RELEASE_IDX_W-1:0]                rel_tail_q;
  logic         [  PKT_RELEASE_IDX_W:0]                rel_count_q;
  logic                                                rel_push;
  logic                                                rel_pop;
  logic                                                rel_room;
  logic         [           PEND_W-1:0]                issued_q;
  logic         [           PEND_W-1:0]                answered_q;
  logic         [     PKT_RELEASES-1:0]                rel_answered;
  logic         [     PKT_RELEASES-1:0]                rel_done_q;
  logic                                                rsp_take;
  logic         [        PKT_FID_W-1:0]                frames_q;
  logic         [        PKT_FID_W-1:0]                frames_next;
  logic         [     PKT_RELEASES-1:0][PKT_FID_W-1:0] rel_frames_q;

  // Take the head descriptor and order its segments. An inserted segment
  // from scratch memory may go ahead of the ring segment or behind it.
  assign start = !act_q && txq_egr_valid;
  assign egr_txq_pop = start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q <= 1'b0;
    end else if (start) begin
      act_q <= 1'b1;
    end else if (finish) begin
      act_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      logic ring_valid;
      logic ring_second;
      ring_valid  = txq_egr_desc.seg1_end != SEG_END_NONE;
      ring_second = txq_egr_desc.seg2 && txq_egr_desc.seg2_first;
      fid_q <= txq_egr_desc.fid;
      seq_q <= txq_egr_desc.seq;
      fcs_q <= txq_egr_desc.fcs;
      release_q <= txq_egr_desc.release_ring;
      uses_frame_q <= ring_valid;
      meta_staged_q <= txq_egr_desc.meta_staged;
      meta_q <= txq_egr_desc.meta;
      seg_valid_q[ring_second] <= ring_valid;
      seg_ring_q[ring_second] <= 1'b1;
      seg_end_q[ring_second] <= txq_egr_desc.seg1_end;
      seg_limit_q[ring_second] <= ADDR_W'(txq_egr_desc.seg1_addr) + ADDR_W'(txq_egr_desc.seg1_len);
      seg_valid_q[!ring_second] <= txq_egr_desc.seg2;
      seg_ring_q[!ring_second] <= 1'b0;
      seg_end_q[!ring_second] <= SEG_END_LENGTH;
      second_addr_q <= ring_second ? ADDR_W'(txq_egr_desc.seg1_addr) : ADDR_W'(txq_egr_desc.seg2_addr);
      second_bytes_q <= !ring_second && txq_egr_desc.seg2 && (txq_egr_desc.seg2_len != '0);
      seg_limit_q[!ring_second] <= ADDR_W'(txq_egr_desc.seg2_addr) + ADDR_W'(txq_egr_desc.seg2_len);
    end
  end

  // Look up the frame of the head descriptor, then of the active one
  assign egr_rxq_fid = act_q ? fid_q : txq_egr_desc.fid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q    <= '0;
      progress_q <= '0;
    end else begin
      frame_q    <= rxq_egr_lookup;
      progress_q <= ing_egr_progress;
    end
  end

  // Where the current segment ends, once known
  assign frame_done = frame_q.present && frame_q.frame.done;
  assign frame_open = frame_q.present && progress_q.open && (progress_q.fid == fid_q);
  assign frame_end  = ADDR_W'(frame_q.frame.start) + ADDR_W'(frame_q.frame.length);
  assign end_known  = (seg_end_q[seg_idx_q] == SEG_END_LENGTH) || frame_done;

  always_comb begin
    unique case (seg_end_q[seg_idx_q])
      SEG_END_LESS_FCS: seg_end = frame_end - ADDR_W'(PKT_FCS_BYTES);
      SEG_END_FRAME:    seg_end = frame_end;
      default:          seg_end = seg_limit_q[seg_idx_q];
    endcase
  end

  assign remaining = seg_end - cur_q;
  assign seg_over = !seg_valid_q[seg_idx_q] || (end_known && ($signed(remaining) <= 0));
  assign last_seg = seg_idx_q || !seg_valid_q[1];
  // A short block ends at the segment end, so the next address and the written
  // check select between results computed beside the length compare
  assign short_read = end_known && (remaining < ADDR_W'(PKT_BEAT_BYTES));
  assign count = short_read ? PKT_CNT_W'(remaining) : PKT_CNT_W'(PKT_BEAT_BYTES);
  assign cur_full = cur_q + ADDR_W'(PKT_BEAT_BYTES);
  assign cur_next = short_read ? seg_end : cur_full;
  // Strobe byte j when the segment has more than j bytes left, compared on
  // the remaining length directly rather than through the count
  always_comb begin
    for (int unsigned j = 0; j < PKT_BEAT_BYTES; j++) begin
      read_strb[j] = !end_known || (remaining[ADDR_W-2:6] != '0) || (remaining[5:0] > 6'(j));
    end
  end

  assign final_read = last_seg && end_known && (remaining <= ADDR_W'(PKT_BEAT_BYTES));

  // Read ring bytes only once written. Until tlast, a segment that ends at the
  // frame's end less its FCS stays 4 bytes behind the write pointer, so that
  // no FCS byte of the received frame is sent as payload.
  assign written_limit = ADDR_W'(progress_q.wr_end)
                       - ((seg_end_q[seg_idx_q] == SEG_END_LESS_FCS) ? ADDR_W'(PKT_FCS_BYTES) : '0);
  assign written_ok = !seg_ring_q[seg_idx_q] || frame_done
                    || (frame_open && (short_read ? (seg_end <= written_limit) : (cur_full <= written_limit)));

  // Egress reads wait until every older load-store request is in the memory window
  assign order_ok = !(core_egr_order.enter_valid && seq_older(core_egr_order.enter_seq, seq_q));

  // The last chunk waits for the frame's status
  assign status_ok = !uses_frame_q || frame_done;

  assign chunk_room = chunk_count_q != (PKT_CHUNK_IDX_W + 1)'(PKT_CHUNKS);
  assign req_free = !req_valid_q || ldm_egr_ready;
  assign rel_room = rel_count_q != (PKT_RELEASE_IDX_W + 1)'(PKT_RELEASES);

  // Issue a read, close the descriptor with an empty last chunk, or step on
  always_comb begin
    issue = 1'b0;
    marker = 1'b0;
    seg_step = 1'b0;
    finish = 1'b0;
    if (act_q) begin
      if (!seg_over) begin
        issue = written_ok && order_ok && chunk_room && req_free && (!final_read || status_ok)
              && (!final_read || !release_q || rel_room);
        seg_step = issue && final_read;
      end else if (!last_seg) begin
        seg_step = 1'b1;
      end else if (status_ok && (!release_q || rel_room)) begin
        marker   = sent_any_q;
        seg_step = !sent_any_q || chunk_room;
      end
      finish = seg_step && last_seg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_idx_q  <= 1'b0;
      cur_q      <= '0;
      sent_any_q <= 1'b0;
    end else if (start) begin
      seg_idx_q <= 1'b0;
      cur_q      <= (txq_egr_desc.seg2 && txq_egr_desc.seg2_first) ? ADDR_W'(txq_egr_desc.seg2_addr)
                                                                    : ADDR_W'(txq_egr_desc.seg1_addr);
      sent_any_q <= 1'b0;
    end else if (seg_step && !last_seg) begin
      seg_idx_q <= 1'b1;
      cur_q     <= second_addr_q;
      if (issue) begin
        sent_any_q <= 1'b1;
      end
    end else if (issue) begin
      cur_q      <= cur_next;
      sent_any_q <= 1'b1;
    end
  end

  // Chunk record of a read or of the closing marker
  assign chunk_push = issue || (marker && seg_step);
  assign chunk_new.need_data = issue;
  assign chunk_new.count = issue ? count : '0;
  assign chunk_new.first = !sent_any_q && issue;
  assign chunk_new.last = final_read || marker;
  assign chunk_new.bad = uses_frame_q && (frame_q.frame.status != '0);
  assign chunk_new.fcs = fcs_q;
  assign chunk_new.meta = meta_staged_q ? meta_q : frame_q.meta;
  assign chunk_new.tag = tag_q;

  // Request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      tag_q       <= '0;
    end else begin
      if (req_free) begin
        req_valid_q <= issue;
      end
      if (issue) begin
        tag_q <= tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_q.field     <= '0;
      req_q.kind      <= LDM_BLOCK;
      req_q.write     <= 1'b0;
      req_q.addr      <= cur_q[DMEM_ADDR_W-1:0];
      req_q.lane_en   <= '0;
      req_q.lane_word <= '0;
      req_q.strb      <= read_strb;
      req_q.wdata     <= '0;
      req_q.tag       <= tag_q;
    end
  end

  assign egr_ldm_valid = req_valid_q;
  assign egr_ldm_req   = req_q;

  // Chunk waiting for the answered tag. Reads in several window slots may be
  // answered out of order, and the tags of the chunks in the buffer differ.
  always_comb begin
    fill_idx = '0;
    for (int unsigned k = 0; k < PKT_CHUNKS; k++) begin
      if (chunk_wait_q[k] && (chunk_info_q[k].tag == ldm_egr_rsp.tag)) begin
        fill_idx = PKT_CHUNK_IDX_W'(k);
      end
    end
  end

  assign rsp_take = ldm_egr_rsp.valid;

  always_ff @(posedge clk) begin
    if (chunk_push) begin
      chunk_info_q[chunk_tail_q] <= chunk_new;
    end
    if (rsp_take) begin
      chunk_data_q[fill_idx] <= ldm_egr_rsp.rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_filled_q <= '0;
      chunk_wait_q   <= '0;
      chunk_head_q   <= '0;
      chunk_tail_q   <= '0;
      chunk_count_q  <= '0;
    end else begin
      for (int unsigned k = 0; k < PKT_CHUNKS; k++) begin
        if (chunk_push && (chunk_tail_q == PKT_CHUNK_IDX_W'(k))) begin
          chunk_filled_q[k] <= 1'b0;
          chunk_wait_q[k]   <= chunk_new.need_data;
        end else if (rsp_take && (fill_idx == PKT_CHUNK_IDX_W'(k))) begin
          chunk_filled_q[k] <= 1'b1;
          chunk_wait_q[k]   <= 1'b0;
        end
      end
      if (chunk_push) begin
        chunk_tail_q <= chunk_tail_q + 1'b1;
      end
      if (asm_rd_pop) begin
        chunk_head_q <= chunk_head_q + 1'b1;
      end
      chunk_count_q <= chunk_count_q + (PKT_CHUNK_IDX_W + 1)'(chunk_push)
                     - (PKT_CHUNK_IDX_W + 1)'(asm_rd_pop);
    end
  end

  assign rd_asm_valid = (chunk_count_q != '0)
                      && (!chunk_info_q[chunk_head_q].need_data || chunk_filled_q[chunk_head_q]);
  assign rd_asm_info = chunk_info_q[chunk_head_q];
  assign rd_asm_data = chunk_data_q[chunk_head_q];

  // Tell the assembler whether its open frame has bytes still to come, so
  // that it never sends a full beat whose frame then ends with no byte left.
  // A ring segment whose end is not yet known has more bytes once ingress has
  // written past the read pointer. The flag is one cycle old, which is safe
  // because it is used only while no chunk is buffered, and a read issued in
  // that cycle leaves its chunk in the buffer.
  assign seg_more = !seg_over && (end_known || (frame_open && (cur_q < written_limit)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      more_q <= 1'b0;
    end else begin
      more_q <= act_q && (seg_more || (!last_seg && second_bytes_q));
    end
  end

  assign rd_asm_more = (chunk_count_q != '0) ? chunk_info_q[chunk_head_q].need_data : more_q;

  // Count reads answered in request order: a scan pointer steps over the
  // chunks in buffer order once their data is in
  assign scan_step = (unscanned_q != '0) && !chunk_wait_q[scan_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q      <= '0;
      unscanned_q <= '0;
    end else begin
      if (scan_step) begin
        scan_q <= scan_q + 1'b1;
      end
      unscanned_q <= unscanned_q + (PKT_CHUNK_IDX_W + 1)'(chunk_push)
                   - (PKT_CHUNK_IDX_W + 1)'(scan_step);
    end
  end

  // Count reads issued and answered. A release records the issue count that
  // its last read reaches, so that no adder sits behind the issue decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q   <= '0;
      answered_q <= '0;
    end else begin
      if (issue) begin
        issued_q <= issued_q + 1'b1;
      end
      if (scan_step && chunk_info_q[scan_q].need_data) begin
        answered_q <= answered_q + 1'b1;
      end
    end
  end

  // Release the ring through the descriptor's frame once its reads are
  // answered, the frame is complete, and every older core access is performed
  assign rel_push = finish && release_q;
  assign rel_rxq_fid = rel_fid_q[rel_head_q];
  // Latch each entry's completion when the answer count reaches its mark,
  // before the counter can wrap past it while the release waits
  always_comb begin
    for (int unsigned k = 0; k < PKT_RELEASES; k++) begin
      logic [PEND_W-1:0] distance;
      distance = answered_q - rel_mark_q[k] - PEND_W'(rel_read_q[k]);
      rel_answered[k] = rel_done_q[k] || !distance[PEND_W-1];
    end
  end

  assign rel_pop = (rel_count_q != '0) && rel_answered[rel_head_q]
                 && (!rxq_rel_present || rxq_rel_done)
                 && !(core_egr_order.perform_valid
                      && seq_older(
      core_egr_order.perform_seq, rel_seq_q[rel_head_q]
  ));
  assign rel_rxq_release = rel_pop;

  // Count egress frames, so that each release records the frames queued through its descriptor
  assign frames_next = frames_q + PKT_FID_W'(chunk_push && chunk_new.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= '0;
    end else begin
      frames_q <= frames_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rel_push) begin
      rel_frames_q[rel_tail_q] <= frames_next;
      rel_fid_q[rel_tail_q]  <= fid_q;
      rel_seq_q[rel_tail_q]  <= seq_q;
      rel_mark_q[rel_tail_q] <= issued_q;
      rel_read_q[rel_tail_q] <= issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_head_q  <= '0;
      rel_done_q  <= '0;
      rel_tail_q  <= '0;
      rel_count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < PKT_RELEASES; k++) begin
        if (rel_push && (rel_tail_q == PKT_RELEASE_IDX_W'(k))) begin
          rel_done_q[k] <= 1'b0;
        end else begin
          rel_done_q[k] <= rel_answered[k];
        end
      end
      if (rel_push) begin
        rel_tail_q <= rel_tail_q + 1'b1;
      end
      if (rel_pop) begin
        rel_head_q <= rel_head_q + 1'b1;
      end
      rel_count_q <= rel_count_q + (PKT_RELEASE_IDX_W + 1)'(rel_push)
                   - (PKT_RELEASE_IDX_W + 1)'(rel_pop);
    end
  end

  assign rd_rel_pending = rel_count_q != '0;
  assign rd_rel_frames  = rel_frames_q[rel_head_q];

  assign rd_age_valid = (rel_count_q != '0) || act_q;
  assign rd_age_seq = (rel_count_q != '0) ? rel_seq_q[rel_head_q] : seq_q;

  assign rd_busy = act_q || req_valid_q || (chunk_count_q != '0) || (rel_count_q != '0)
                 || (issued_q != answered_q);

endmodule
