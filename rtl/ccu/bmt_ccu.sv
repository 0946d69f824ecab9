// CRC and checksum unit, slot 3

module bmt_ccu
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input logic clk,
  input logic rst_n,

  input  ccu_uop_t                   pipe_ccu_uop,
  input  logic     [       VLEN-1:0] vrf_ccu_vd,
  input  logic     [       VLEN-1:0] vrf_ccu_va,
  input  logic                       pipe_all_commit,
  output logic                       ccu_pipe_ready,
  output logic     [NUM_CRC_CTX-1:0] ccu_pipe_ctx_inuse,
  output logic     [NUM_CRC_CTX-1:0] ccu_pipe_ctx_wide,
  output logic                       ccu_pipe_vwr_due,
  output fault_t                     ccu_pipe_fault,

  output sreg_wr_t [1:0] ccu_pipe_sreg_wr,
  output vreg_wr_t       ccu_vrf_wr,

  output logic     ccu_ldm_req_valid,
  input  logic     ldm_ccu_req_ready,
  output ldm_req_t ccu_ldm_req,
  input  ldm_rsp_t ldm_ccu_rsp,

  input  logic                      lsu_ccu_pending_valid,
  input  logic          [SEQ_W-1:0] lsu_ccu_pending_seq,
  output engine_range_t [      3:0] ccu_lsu_unread,
  input  ring_state_t               periph_ccu_ring,

  output logic ccu_busy
);

  localparam int unsigned LOW_W = $clog2(DMEM_BYTES) + 1;
  localparam int unsigned SUM_W = LOW_W + 4;
  localparam logic [SUM_W-1:0] END_LIMIT = SUM_W'(DMEM_BYTES);

  if ((2 ** $clog2(DMEM_BYTES)) != DMEM_BYTES) begin : g_size_check
    $error("bmt_ccu: DMEM_BYTES must be a power of two for the range check");
  end

  // Carries out of every bit of a + b + carry_in by a parallel prefix
  function automatic logic [XLEN-1:0] prefix_carries(
      input logic [XLEN-1:0] a, input logic [XLEN-1:0] b, input logic carry_in);
    logic [XLEN-1:0] generate_bits;
    logic [XLEN-1:0] propagate_bits;
    generate_bits  = a & b;
    propagate_bits = a | b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int unsigned span = 1; span < XLEN; span = span * 2) begin
      for (int unsigned i = XLEN - 1; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return generate_bits;
  endfunction

  // EX1 operands
  ccu_uop_t                            uop_ex1;
  logic          [           VLEN-1:0] vd_ex1;
  logic          [           VLEN-1:0] va_ex1;
  logic                                cmd_ex1;
  logic                                cmd_crc_ex1;
  logic                                guard_ex1;
  logic                                queue_ex1;
  logic                                crc_ex1;
  logic                                len_bad_ex1;
  logic                                count_bad_ex1;
  logic                                guard_bad_ex1;
  logic                                range_bad_ex1;
  logic                                width_bad_ex1;
  logic          [  CCU_ELEMENT_W-1:0] element_last_ex1;
  logic          [          LOW_W-1:0] start_low_ex1;
  logic          [          LOW_W-1:0] size_low_ex1;
  logic          [          LOW_W-1:0] distance_low_ex1;
  logic                                high_bad_ex1;
  logic          [  CCU_ELEMENT_W-1:0][SUM_W-1:0] stride_ex1;
  logic          [          SUM_W-1:0] csa_sum_ex1;
  logic          [          SUM_W-1:0] csa_carry_ex1;
  logic          [          SUM_W-1:0] end_carries_ex1;
  logic          [          LOW_W-1:0] end_ex1;
  logic                                end_below_ex1;
  logic          [          SUM_W-1:0] limit_carries_ex1;
  logic                                end_at_limit_ex1;
  logic          [           XLEN-1:0] distance_carries_ex1;
  logic                                push_ex1;
  ccu_cmd_t                            cmd_entry_ex1;
  logic                                ctx_wr_ex1;
  logic                                vcupd_ex1;
  logic          [      NUM_LANES-1:0] lane_active_ex1;
  logic          [           VLEN-1:0] incr_result_ex1;
  logic          [         VBYTES-1:0] incr_byte_en_ex1;
  logic                                vcupd_valid_ex2;
  logic          [     VREG_IDX_W-1:0] vcupd_idx_ex2;
  logic          [         VBYTES-1:0] vcupd_byte_en_ex2;
  logic          [           VLEN-1:0] vcupd_data_ex2;

  // Unit wiring
  ccu_cmd_t      [ CCU_CMDQ_DEPTH-1:0] cmdq_rd_entry;
  logic          [   CCU_CMDQ_IDX_W:0] cmdq_rd_wr_ptr;
  logic          [   CCU_CMDQ_IDX_W:0] cmdq_all_count;
  logic          [ CCU_CMDQ_DEPTH-1:0] cmdq_all_valid;
  logic                                rd_cmdq_advance;
  logic          [ CCU_CMDQ_IDX_W-1:0] rd_cmdq_advance_idx;
  logic                                rd_cmdq_advance_block;
  logic          [    DMEM_ADDR_W-1:0] rd_cmdq_next_start;
  logic                                rd_cmdq_release;
  logic          [ CCU_CMDQ_IDX_W-1:0] rd_cmdq_release_idx;
  logic                                rd_cmdq_null_release;
  logic          [ CCU_CMDQ_IDX_W-1:0] rd_cmdq_null_idx;
  logic                                rd_prep_valid_d1;
  logic          [    CCU_BLOCK_W-1:0] rd_prep_data_d1;
  ccu_blk_meta_t                       rd_prep_meta_d1;
  logic                                rd_all_busy;
  ccu_config_t   [    NUM_CRC_CTX-1:0] ctx_all_config;
  logic          [    NUM_CRC_CTX-1:0] ctx_prep_reflect;
  ccu_kset_t     [    NUM_CRC_CTX-1:0] ctx_all_kset;
  logic                                prep_acc_valid_d2;
  logic          [    CCU_BLOCK_W-1:0] prep_acc_poly_d2;
  logic          [      CCU_CRC_W-1:0] prep_acc_k_high_d2;
  logic          [      CCU_CRC_W-1:0] prep_acc_k_low_d2;
  ccu_blk_meta_t                       prep_acc_meta_d2;
  logic          [CCU_CSUM_TREE_W-1:0] prep_acc_csum_sum_d2;
  logic          [CCU_CSUM_TREE_W-1:0] prep_acc_csum_carry_d2;
  logic                                acc_red_valid_r1;
  logic          [    CCU_BLOCK_W-1:0] acc_red_high_r1;
  logic          [    CCU_BLOCK_W-1:0] acc_red_low_r1;
  logic          [     CCU_FILL_W-2:0] acc_red_shift_r1;
  ccu_red_tag_t                        acc_red_tag_r1;
  logic                                acc_all_busy;
  logic                                red_ctx_done_valid;
  logic          [  CCU_CTX_IDX_W-1:0] red_ctx_done_idx;
  logic                                red_guard_due_r5;
  logic                                red_guard_valid_r7;
  logic          [  CCU_ELEMENT_W-1:0] red_guard_element_r7;
  logic                                red_guard_last_r7;
  logic          [     VREG_IDX_W-1:0] red_guard_dst_r7;
  logic          [    CCU_WIDTH_W-1:0] red_guard_width_r7;
  logic          [      CCU_CRC_W-1:0] red_guard_crc_r7;
  logic                                red_all_busy;
  logic                                guard_vrf_wr_valid;
  logic          [     VREG_IDX_W-1:0] guard_vrf_wr_idx;
  logic          [           VLEN-1:0] guard_vrf_wr_data;
  logic                                guard_all_busy;

  // Capture the issuing micro-op and its vector operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uop_ex1          <= '0;
      element_last_ex1 <= '0;
    end else begin
      uop_ex1          <= pipe_ccu_uop;
      element_last_ex1 <= (pipe_ccu_uop.op == OP3_VGUARD)
                          ? CCU_ELEMENT_W'(pipe_ccu_uop.count - 1'b1) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_ccu_uop.valid && (pipe_ccu_uop.op == OP3_VCUPD)) begin
      vd_ex1 <= vrf_ccu_vd;
      va_ex1 <= vrf_ccu_va;
    end
  end

  // Decode the queued commands
  assign cmd_ex1     = uop_ex1.valid && (uop_ex1.op == OP3_CCMD);
  assign cmd_crc_ex1 = cmd_ex1 && uop_ex1.mode[0];
  assign guard_ex1   = uop_ex1.valid && (uop_ex1.op == OP3_VGUARD);
  assign queue_ex1   = cmd_ex1 || guard_ex1;
  assign crc_ex1     = cmd_crc_ex1 || guard_ex1;

  // Check the length, or the guard command's count, size and distance
  assign len_bad_ex1      = uop_ex1.opnd_b > CCU_MAX_LEN;
  assign count_bad_ex1    = (uop_ex1.count == '0)
                            || (uop_ex1.count > CCU_COUNT_W'(CCU_GUARD_MAX));
  assign distance_carries_ex1 = prefix_carries(uop_ex1.opnd_c, ~uop_ex1.opnd_b, 1'b1);
  assign guard_bad_ex1    = count_bad_ex1 || (uop_ex1.opnd_b == '0)
                            || !distance_carries_ex1[XLEN-1];

  // A term of twice DMEM_BYTES or more is out of range on its own, so only the
  // low bits of start, size and up to seven distances are added. The result
  // equals the check of the end formed on 36 bits.
  assign start_low_ex1    = uop_ex1.opnd_a[LOW_W-1:0];
  assign size_low_ex1     = uop_ex1.opnd_b[LOW_W-1:0];
  assign distance_low_ex1 = uop_ex1.opnd_c[LOW_W-1:0];
  assign high_bad_ex1     = (uop_ex1.opnd_a[XLEN-1:LOW_W] != '0)
                            || (uop_ex1.opnd_b[XLEN-1:LOW_W] != '0)
                            || ((element_last_ex1 != '0) && (uop_ex1.opnd_c[XLEN-1:LOW_W] != '0));

  // Take one, two and four distances by the bits of N - 1
  for (genvar b = 0; b < CCU_ELEMENT_W; b++) begin : g_stride
    assign stride_ex1[b] = element_last_ex1[b] ? (SUM_W'(distance_low_ex1) << b) : '0;
  end

  // Add five terms in carry-save form, then once
  always_comb begin
    csa_sum_ex1   = SUM_W'(start_low_ex1) ^ SUM_W'(size_low_ex1) ^ stride_ex1[0];
    csa_carry_ex1 = ((SUM_W'(start_low_ex1) & SUM_W'(size_low_ex1))
                     | (SUM_W'(start_low_ex1) & stride_ex1[0])
                     | (SUM_W'(size_low_ex1) & stride_ex1[0])) << 1;
    for (int unsigned b = 1; b < CCU_ELEMENT_W; b++) begin
      {csa_sum_ex1, csa_carry_ex1} = {
        csa_sum_ex1 ^ csa_carry_ex1 ^ stride_ex1[b],
        ((csa_sum_ex1 & csa_carry_ex1) | (csa_sum_ex1 & stride_ex1[b])
         | (csa_carry_ex1 & stride_ex1[b])) << 1
      };
    end
  end

  // Add the two rows once by a parallel prefix for the unread range's end. A
  // plain add mapped to a ripple chain that missed the clock on the fault output.
  assign end_carries_ex1 = SUM_W'(prefix_carries(XLEN'(csa_sum_ex1), XLEN'(csa_carry_ex1), 1'b0));
  assign end_ex1         = LOW_W'(csa_sum_ex1 ^ csa_carry_ex1 ^ (end_carries_ex1 << 1));

  // Check the end against DMEM_BYTES beside the sum, not behind it. The end is
  // below the limit when no row reaches its bit and no carry enters it, and
  // equals the limit when every sum bit matches the carry that the limit needs.
  assign end_below_ex1     = (csa_sum_ex1[SUM_W-1:LOW_W-1] == '0)
                             && (csa_carry_ex1[SUM_W-1:LOW_W-1] == '0)
                             && !end_carries_ex1[LOW_W-2];
  assign limit_carries_ex1 = (END_LIMIT & csa_sum_ex1 & csa_carry_ex1)
                             | (~END_LIMIT & (csa_sum_ex1 | csa_carry_ex1));
  assign end_at_limit_ex1  = (csa_sum_ex1 ^ csa_carry_ex1 ^ END_LIMIT) == (limit_carries_ex1 << 1);
  assign range_bad_ex1     = high_bad_ex1 || !(end_below_ex1 || end_at_limit_ex1);

  // Refuse a CRC on a context whose width is not 1 to 64
  assign width_bad_ex1 = crc_ex1
      && ((ctx_all_config[uop_ex1.ctx].width == '0)
      || (ctx_all_config[uop_ex1.ctx].width > CCU_WIDTH_W'(64)));

  always_comb begin
    ccu_pipe_fault = '{valid: 1'b0, cause: FAULT_NONE};
    if ((queue_ex1 && len_bad_ex1) || (guard_ex1 && guard_bad_ex1) || width_bad_ex1) begin
      ccu_pipe_fault = '{valid: 1'b1, cause: FAULT_COMMAND};
    end else if (queue_ex1 && range_bad_ex1) begin
      ccu_pipe_fault = '{valid: 1'b1, cause: FAULT_RANGE};
    end
  end

  // Queue a committed command
  assign push_ex1 = queue_ex1 && pipe_all_commit;

  always_comb begin
    cmd_entry_ex1                = '0;
    cmd_entry_ex1.info.ctx       = uop_ex1.ctx;
    cmd_entry_ex1.info.mode      = guard_ex1 ? CMODE_CRC : uop_ex1.mode;
    cmd_entry_ex1.info.dst       = uop_ex1.dst;
    cmd_entry_ex1.info.zero_ffff = uop_ex1.zero_ffff && !guard_ex1;
    cmd_entry_ex1.info.seed      = guard_ex1 ? '0 : uop_ex1.opnd_c;
    cmd_entry_ex1.info.short_len = uop_ex1.opnd_b < (CCU_CRC_W / 8);
    cmd_entry_ex1.info.len_low   = uop_ex1.opnd_b[2:0];
    cmd_entry_ex1.info.guard     = guard_ex1;
    cmd_entry_ex1.info.cmd_last  = 1'b1;
    cmd_entry_ex1.seq            = uop_ex1.seq;
    cmd_entry_ex1.lo             = uop_ex1.opnd_a[DMEM_ADDR_W-1:0];
    cmd_entry_ex1.len            = uop_ex1.opnd_b[CCU_LEN_W:0];
    cmd_entry_ex1.distance       = uop_ex1.opnd_c[DMEM_ADDR_W-1:0];
    cmd_entry_ex1.element_last   = element_last_ex1;
  end

  // Leave room for the command in EX1 and the one issuing now
  assign ccu_pipe_ready = (cmdq_all_count + (CCU_CMDQ_IDX_W + 1)'(queue_ex1))
                          < (CCU_CMDQ_IDX_W + 1)'(CCU_CMDQ_DEPTH);

  bmt_ccu_cmdq u_cmdq (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ex1_cmdq_push        (push_ex1),
    .ex1_cmdq_cmd         (cmd_entry_ex1),
    .ex1_cmdq_end         ((DMEM_ADDR_W + 1)'(end_ex1)),
    .rd_cmdq_advance      (rd_cmdq_advance),
    .rd_cmdq_advance_idx  (rd_cmdq_advance_idx),
    .rd_cmdq_advance_block(rd_cmdq_advance_block),
    .rd_cmdq_next_start   (rd_cmdq_next_start),
    .rd_cmdq_release      (rd_cmdq_release),
    .rd_cmdq_release_idx  (rd_cmdq_release_idx),
    .rd_cmdq_null_release (rd_cmdq_null_release),
    .rd_cmdq_null_idx     (rd_cmdq_null_idx),
    .cmdq_rd_entry        (cmdq_rd_entry),
    .cmdq_rd_wr_ptr       (cmdq_rd_wr_ptr),
    .cmdq_all_count       (cmdq_all_count),
    .cmdq_all_valid       (cmdq_all_valid),
    .cmdq_lsu_unread      (ccu_lsu_unread)
  );

  bmt_ccu_reader #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_reader (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmdq_rd_entry        (cmdq_rd_entry),
    .cmdq_rd_wr_ptr       (cmdq_rd_wr_ptr),
    .rd_cmdq_advance      (rd_cmdq_advance),
    .rd_cmdq_advance_idx  (rd_cmdq_advance_idx),
    .rd_cmdq_advance_block(rd_cmdq_advance_block),
    .rd_cmdq_next_start   (rd_cmdq_next_start),
    .rd_cmdq_release      (rd_cmdq_release),
    .rd_cmdq_release_idx  (rd_cmdq_release_idx),
    .rd_cmdq_null_release (rd_cmdq_null_release),
    .rd_cmdq_null_idx     (rd_cmdq_null_idx),
    .ccu_ldm_req_valid    (ccu_ldm_req_valid),
    .ldm_ccu_req_ready    (ldm_ccu_req_ready),
    .ccu_ldm_req          (ccu_ldm_req),
    .ldm_ccu_rsp          (ldm_ccu_rsp),
    .lsu_ccu_pending_valid(lsu_ccu_pending_valid),
    .lsu_ccu_pending_seq  (lsu_ccu_pending_seq),
    .periph_ccu_ring      (periph_ccu_ring),
    .rd_prep_valid_d1     (rd_prep_valid_d1),
    .rd_prep_data_d1      (rd_prep_data_d1),
    .rd_prep_meta_d1      (rd_prep_meta_d1),
    .rd_all_busy          (rd_all_busy)
  );

  // Contexts
  assign ctx_wr_ex1 = uop_ex1.valid && (uop_ex1.op == OP3_CCTX) && pipe_all_commit;

  bmt_ccu_ctx u_ctx (
    .clk              (clk),
    .rst_n            (rst_n),
    .ex1_ctx_wr_valid (ctx_wr_ex1),
    .ex1_ctx_wr_idx   (uop_ex1.ctx),
    .ex1_ctx_wr_field (uop_ex1.field[CCU_FIELD_W-1:0]),
    .ex1_ctx_wr_data  ({uop_ex1.opnd_b, uop_ex1.opnd_a}),
    .ex1_ctx_use_valid(crc_ex1),
    .ex1_ctx_use_idx  (uop_ex1.ctx),
    .ex1_ctx_inc_valid(crc_ex1 && pipe_all_commit),
    .out_ctx_dec_valid(red_ctx_done_valid),
    .out_ctx_dec_idx  (red_ctx_done_idx),
    .ctx_all_config   (ctx_all_config),
    .ctx_all_kset     (ctx_all_kset),
    .ctx_pipe_inuse   (ccu_pipe_ctx_inuse),
    .ctx_pipe_wide    (ccu_pipe_ctx_wide)
  );

  for (genvar c = 0; c < NUM_CRC_CTX; c++) begin : g_reflect
    assign ctx_prep_reflect[c] = ctx_all_config[c].reflect;
  end

  bmt_ccu_prep u_prep (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rd_prep_valid_d1      (rd_prep_valid_d1),
    .rd_prep_data_d1       (rd_prep_data_d1),
    .rd_prep_meta_d1       (rd_prep_meta_d1),
    .ctx_prep_reflect      (ctx_prep_reflect),
    .ctx_all_kset          (ctx_all_kset),
    .prep_acc_valid_d2     (prep_acc_valid_d2),
    .prep_acc_poly_d2      (prep_acc_poly_d2),
    .prep_acc_k_high_d2    (prep_acc_k_high_d2),
    .prep_acc_k_low_d2     (prep_acc_k_low_d2),
    .prep_acc_meta_d2      (prep_acc_meta_d2),
    .prep_acc_csum_sum_d2  (prep_acc_csum_sum_d2),
    .prep_acc_csum_carry_d2(prep_acc_csum_carry_d2)
  );

  bmt_ccu_accum u_accum (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .prep_acc_valid_d2     (prep_acc_valid_d2),
    .prep_acc_poly_d2      (prep_acc_poly_d2),
    .prep_acc_k_high_d2    (prep_acc_k_high_d2),
    .prep_acc_k_low_d2     (prep_acc_k_low_d2),
    .prep_acc_meta_d2      (prep_acc_meta_d2),
    .prep_acc_csum_sum_d2  (prep_acc_csum_sum_d2),
    .prep_acc_csum_carry_d2(prep_acc_csum_carry_d2),
    .acc_red_valid_r1      (acc_red_valid_r1),
    .acc_red_high_r1       (acc_red_high_r1),
    .acc_red_low_r1        (acc_red_low_r1),
    .acc_red_shift_r1      (acc_red_shift_r1),
    .acc_red_tag_r1        (acc_red_tag_r1),
    .acc_all_busy          (acc_all_busy)
  );

  bmt_ccu_reduce u_reduce (
    .clk                 (clk),
    .rst_n               (rst_n),
    .acc_red_valid_r1    (acc_red_valid_r1),
    .acc_red_high_r1     (acc_red_high_r1),
    .acc_red_low_r1      (acc_red_low_r1),
    .acc_red_shift_r1    (acc_red_shift_r1),
    .acc_red_tag_r1      (acc_red_tag_r1),
    .ctx_all_config      (ctx_all_config),
    .ctx_all_kset        (ctx_all_kset),
    .red_pipe_sreg_wr    (ccu_pipe_sreg_wr),
    .red_ctx_done_valid  (red_ctx_done_valid),
    .red_ctx_done_idx    (red_ctx_done_idx),
    .red_guard_due_r5    (red_guard_due_r5),
    .red_guard_valid_r7  (red_guard_valid_r7),
    .red_guard_element_r7(red_guard_element_r7),
    .red_guard_last_r7   (red_guard_last_r7),
    .red_guard_dst_r7    (red_guard_dst_r7),
    .red_guard_width_r7  (red_guard_width_r7),
    .red_guard_crc_r7    (red_guard_crc_r7),
    .red_all_busy        (red_all_busy)
  );

  bmt_ccu_guard u_guard (
    .clk                 (clk),
    .rst_n               (rst_n),
    .red_guard_due_r5    (red_guard_due_r5),
    .red_guard_valid_r7  (red_guard_valid_r7),
    .red_guard_element_r7(red_guard_element_r7),
    .red_guard_last_r7   (red_guard_last_r7),
    .red_guard_dst_r7    (red_guard_dst_r7),
    .red_guard_width_r7  (red_guard_width_r7),
    .red_guard_crc_r7    (red_guard_crc_r7),
    .guard_pipe_vwr_due  (ccu_pipe_vwr_due),
    .guard_vrf_wr_valid  (guard_vrf_wr_valid),
    .guard_vrf_wr_idx    (guard_vrf_wr_idx),
    .guard_vrf_wr_data   (guard_vrf_wr_data),
    .guard_all_busy      (guard_all_busy)
  );

  // Update sixteen checksums and write them in the next cycle
  assign vcupd_ex1 = uop_ex1.valid && (uop_ex1.op == OP3_VCUPD) && pipe_all_commit;

  for (genvar i = 0; i < NUM_LANES; i++) begin : g_lane_active
    assign lane_active_ex1[i] = uop_ex1.exec[i] && uop_ex1.mask[4*i];
  end

  bmt_ccu_incr u_incr (
    .checksum   (vd_ex1),
    .field      (va_ex1),
    .lane_active(lane_active_ex1),
    .result     (incr_result_ex1),
    .byte_en    (incr_byte_en_ex1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vcupd_valid_ex2 <= 1'b0;
    end else begin
      vcupd_valid_ex2 <= vcupd_ex1;
    end
  end

  always_ff @(posedge clk) begin
    if (vcupd_ex1) begin
      vcupd_idx_ex2     <= uop_ex1.dst;
      vcupd_byte_en_ex2 <= incr_byte_en_ex1;
      vcupd_data_ex2    <= incr_result_ex1;
    end
  end

  // Share the write port with the guard collector, which never waits. The
  // pipeline holds a vcupd in ID while a guard write is due, so the two never meet.
  always_comb begin
    if (guard_vrf_wr_valid) begin
      ccu_vrf_wr = '{valid: 1'b1, idx: guard_vrf_wr_idx, byte_en: '1, data: guard_vrf_wr_data};
    end else begin
      ccu_vrf_wr = '{
          valid: vcupd_valid_ex2,
          idx: vcupd_idx_ex2,
          byte_en: vcupd_byte_en_ex2,
          data: vcupd_data_ex2
      };
    end
  end

  assign ccu_busy = uop_ex1.valid || (cmdq_all_valid != '0) || rd_all_busy || acc_all_busy
                    || red_all_busy || guard_all_busy || ccu_pipe_sreg_wr[0].valid
                    || ccu_vrf_wr.valid;

endmodule
