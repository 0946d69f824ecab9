// Register scoreboard

module bmt_scoreboard
  import bmt_pkg::*;
  import bmt_pipe_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,

  // Bundle in ID
  // Only the register fields of the decode are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  id_dec_t              issue_sb_dec_id,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                 issue_sb_issue_id,
  input  logic [NUM_SREGS-1:0] issue_sb_bypass_id,
  output logic                 sb_issue_hazard_id,
  output logic [NUM_SREGS-1:0] sb_issue_set_sreg_id,
  output logic [NUM_VREGS-1:0] sb_issue_set_vreg_id,
  output logic [NUM_MREGS-1:0] sb_issue_set_mreg_id,

  // Bits of a killed bundle in EX1
  input  logic [NUM_SREGS-1:0] issue_sb_kill_sreg_ex1,
  input  logic [NUM_VREGS-1:0] issue_sb_kill_vreg_ex1,
  input  logic [NUM_MREGS-1:0] issue_sb_kill_mreg_ex1,
  input  logic [DMA_TAGS-1:0]  issue_sb_kill_tag_ex1,

  // Register writes, of which only valid and index matter here
  /* verilator lint_off UNUSEDSIGNAL */
  input  sreg_wr_t             scalar_sb_wr_ex1,
  input  sreg_wr_t             lsu_pipe_sreg_wr,
  input  sreg_wr_t             valu_pipe_sreg_wr,
  input  sreg_wr_t [1:0]       ccu_pipe_sreg_wr,
  input  vreg_wr_t             lsu_vrf_wr,
  input  vreg_wr_t             valu_vrf_wr,
  input  vreg_wr_t             ccu_vrf_wr,
  input  mreg_wr_t             valu_vrf_mwr,
  input  sreg_wr_t             issue_sb_dmwait_wr_ex1,
  /* verilator lint_on UNUSEDSIGNAL */

  // DMA tag completions and the status that dmwait returns
  input  dma_done_t            dma_pipe_done,
  output logic [DMA_STATUS_W-1:0] sb_issue_tag_status_id,

  output logic [NUM_SREGS-1:0] sb_all_sreg_q,
  output logic [NUM_VREGS-1:0] sb_all_vreg_q,
  output logic [NUM_MREGS-1:0] sb_all_mreg_q,
  output logic [DMA_TAGS-1:0]  sb_all_tag_q
);

  logic [NUM_SREGS-1:0] src_sreg;
  logic [NUM_SREGS-1:0] src_sreg_nobypass;
  logic [NUM_VREGS-1:0] src_vreg;
  logic [NUM_MREGS-1:0] src_mreg;
  logic [NUM_SREGS-1:0] clr_sreg;
  logic [NUM_VREGS-1:0] clr_vreg;
  logic [NUM_MREGS-1:0] clr_mreg;
  logic [NUM_SREGS-1:0] pending_sreg_bypassed;
  logic [DMA_TAGS-1:0]  set_tag;
  logic [DMA_TAGS-1:0]  clr_tag;
  logic                 tag_hazard_id;
  logic [DMA_TAGS-1:0][DMA_STATUS_W-1:0] tag_status_q;

  // Sources and destinations as register masks
  always_comb begin
    src_sreg = '0;
    src_sreg_nobypass = '0;
    src_vreg = '0;
    src_mreg = '0;
    sb_issue_set_sreg_id = '0;
    sb_issue_set_vreg_id = '0;
    sb_issue_set_mreg_id = '0;
    for (int port = 0; port < NUM_SRD; port++) begin
      if (issue_sb_dec_id.srd_used[port]) begin
        if (issue_sb_dec_id.srd_bypass[port]) begin
          src_sreg[issue_sb_dec_id.srd_idx[port]] = 1'b1;
        end else begin
          src_sreg_nobypass[issue_sb_dec_id.srd_idx[port]] = 1'b1;
        end
      end
    end
    for (int port = 0; port < NUM_VRD; port++) begin
      if (issue_sb_dec_id.vrd_used[port]) begin
        src_vreg[issue_sb_dec_id.vrd_idx[port]] = 1'b1;
      end
    end
    for (int port = 0; port < NUM_MRD; port++) begin
      if (issue_sb_dec_id.mrd_used[port]) begin
        src_mreg[issue_sb_dec_id.mrd_idx[port]] = 1'b1;
      end
    end
    for (int port = 0; port < NUM_SWR; port++) begin
      if (issue_sb_dec_id.swr_used[port]) begin
        sb_issue_set_sreg_id[issue_sb_dec_id.swr_idx[port]] = 1'b1;
      end
    end
    for (int port = 0; port < 3; port++) begin
      if (issue_sb_dec_id.vwr_used[port]) begin
        sb_issue_set_vreg_id[issue_sb_dec_id.vwr_idx[port]] = 1'b1;
      end
    end
    if (issue_sb_dec_id.mwr_used) begin
      sb_issue_set_mreg_id[issue_sb_dec_id.mwr_idx] = 1'b1;
    end
    sb_issue_set_sreg_id[0] = 1'b0;
    sb_issue_set_mreg_id[0] = 1'b0;
  end

  // A DMA command waits for its tag as for a destination, dmwait as for a source
  assign tag_hazard_id = (issue_sb_dec_id.s1_dma || issue_sb_dec_id.s1_dmwait)
      && sb_all_tag_q[issue_sb_dec_id.s1_tag];

  // Check sources and destinations against pending bits
  assign pending_sreg_bypassed = sb_all_sreg_q & ~issue_sb_bypass_id;
  assign sb_issue_hazard_id = |(src_sreg_nobypass & sb_all_sreg_q)
      || |((src_sreg | sb_issue_set_sreg_id) & pending_sreg_bypassed)
      || |((src_vreg | sb_issue_set_vreg_id) & sb_all_vreg_q)
      || |((src_mreg | sb_issue_set_mreg_id) & sb_all_mreg_q)
      || tag_hazard_id;

  // Collect clears from every write port
  always_comb begin
    clr_sreg = issue_sb_kill_sreg_ex1;
    clr_vreg = issue_sb_kill_vreg_ex1;
    clr_mreg = issue_sb_kill_mreg_ex1;
    if (scalar_sb_wr_ex1.valid) begin
      clr_sreg[scalar_sb_wr_ex1.idx] = 1'b1;
    end
    if (lsu_pipe_sreg_wr.valid) begin
      clr_sreg[lsu_pipe_sreg_wr.idx] = 1'b1;
    end
    if (valu_pipe_sreg_wr.valid) begin
      clr_sreg[valu_pipe_sreg_wr.idx] = 1'b1;
    end
    for (int port = 0; port < 2; port++) begin
      if (ccu_pipe_sreg_wr[port].valid) begin
        clr_sreg[ccu_pipe_sreg_wr[port].idx] = 1'b1;
      end
    end
    if (lsu_vrf_wr.valid) begin
      clr_vreg[lsu_vrf_wr.idx] = 1'b1;
    end
    if (valu_vrf_wr.valid) begin
      clr_vreg[valu_vrf_wr.idx] = 1'b1;
    end
    if (ccu_vrf_wr.valid) begin
      clr_vreg[ccu_vrf_wr.idx] = 1'b1;
    end
    if (valu_vrf_mwr.valid) begin
      clr_mreg[valu_vrf_mwr.idx] = 1'b1;
    end
    if (issue_sb_dmwait_wr_ex1.valid) begin
      clr_sreg[issue_sb_dmwait_wr_ex1.idx] = 1'b1;
    end
  end

  // Update pending bits, a set wins over a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_all_sreg_q <= '0;
      sb_all_vreg_q <= '0;
      sb_all_mreg_q <= '0;
    end else begin
      sb_all_sreg_q <= (sb_all_sreg_q & ~clr_sreg) | (issue_sb_issue_id ? sb_issue_set_sreg_id : '0);
      sb_all_vreg_q <= (sb_all_vreg_q & ~clr_vreg) | (issue_sb_issue_id ? sb_issue_set_vreg_id : '0);
      sb_all_mreg_q <= (sb_all_mreg_q & ~clr_mreg) | (issue_sb_issue_id ? sb_issue_set_mreg_id : '0);
    end
  end

  // Update tag bits: set by an issuing command, cleared by its kill or its completion
  always_comb begin
    set_tag = '0;
    clr_tag = issue_sb_kill_tag_ex1;
    if (issue_sb_issue_id && issue_sb_dec_id.s1_dma) begin
      set_tag[issue_sb_dec_id.s1_tag] = 1'b1;
    end
    if (dma_pipe_done.valid) begin
      clr_tag[dma_pipe_done.tag] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_all_tag_q <= '0;
    end else if ((set_tag | clr_tag) != '0) begin
      sb_all_tag_q <= (sb_all_tag_q & ~clr_tag) | set_tag;
    end
  end

  // Keep the status of each tag's last completion
  for (genvar tag = 0; tag < DMA_TAGS; tag++) begin : g_tag_status
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_status_q[tag] <= '0;
      end else if (dma_pipe_done.valid && (dma_pipe_done.tag == DMA_TAG_W'(tag))) begin
        tag_status_q[tag] <= dma_pipe_done.status;
      end
    end
  end

  assign sb_issue_tag_status_id = tag_status_q[issue_sb_dec_id.s1_tag];

endmodule
