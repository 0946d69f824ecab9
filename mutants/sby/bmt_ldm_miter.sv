// Data memory against its mutant copy, with the submodules as black boxes

module bmt_ldm_miter
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic     [LDM_NUM_REQ-1:0] all_ldm_req_valid,
  input ldm_req_t [LDM_NUM_REQ-1:0] all_ldm_req,
  input logic                       periph_ldm_ing_valid,
  input logic     [DMEM_ADDR_W-1:0] periph_ldm_ing_addr,
  input logic     [     VBYTES-1:0] periph_ldm_ing_strb,
  input logic     [       VLEN-1:0] periph_ldm_ing_data
);

  logic     [LDM_NUM_REQ-1:0] gold_ready;
  logic     [LDM_NUM_REQ-1:0] gate_ready;
  ldm_rsp_t [LDM_NUM_REQ-1:0] gold_rsp;
  ldm_rsp_t [LDM_NUM_REQ-1:0] gate_rsp;
  logic                       gold_busy;
  logic                       gate_busy;
  logic                       initialized_q;

  initial initialized_q = 1'b0;

  bmt_ldm #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_gold (
    .clk                 (clk),
    .rst_n               (rst_n),
    .all_ldm_req_valid   (all_ldm_req_valid),
    .ldm_all_req_ready   (gold_ready),
    .all_ldm_req         (all_ldm_req),
    .ldm_all_rsp         (gold_rsp),
    .periph_ldm_ing_valid(periph_ldm_ing_valid),
    .periph_ldm_ing_addr (periph_ldm_ing_addr),
    .periph_ldm_ing_strb (periph_ldm_ing_strb),
    .periph_ldm_ing_data (periph_ldm_ing_data),
    .ldm_busy            (gold_busy)
  );

  bmt_ldm_mutant #(
    .DMEM_BYTES(DMEM_BYTES)
  ) u_gate (
    .clk                 (clk),
    .rst_n               (rst_n),
    .all_ldm_req_valid   (all_ldm_req_valid),
    .ldm_all_req_ready   (gate_ready),
    .all_ldm_req         (all_ldm_req),
    .ldm_all_rsp         (gate_rsp),
    .periph_ldm_ing_valid(periph_ldm_ing_valid),
    .periph_ldm_ing_addr (periph_ldm_ing_addr),
    .periph_ldm_ing_strb (periph_ldm_ing_strb),
    .periph_ldm_ing_data (periph_ldm_ing_data),
    .ldm_busy            (gate_busy)
  );

  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
  end

  // Start from reset, with both copies powered up alike; the ingress beat
  // and issue words have no reset
  always_comb begin
    if (!initialized_q) begin
      assume (!rst_n);
      assume (u_gold.ing_window_take_q == u_gate.ing_window_take_q);
      assume (u_gold.ing_word_q == u_gate.ing_word_q);
      assume (u_gold.ing_strb_q == u_gate.ing_strb_q);
      assume (u_gold.ing_data_q == u_gate.ing_data_q);
      assume (u_gold.ing_issue_words_q == u_gate.ing_issue_words_q);
    end
  end

  // Give every black box the same inputs in both copies. The submodules are
  // the same in both, so their outputs agree too. A take of a sub-bank comes
  // with a byte strobe of the registered beat there.
  always_ff @(posedge clk) begin
    if (initialized_q) begin
      assert (u_gold.ing_window_take_q == u_gate.ing_window_take_q);
      assert (u_gold.ing_word_q == u_gate.ing_word_q);
      assert (u_gold.ing_strb_q == u_gate.ing_strb_q);
      assert (u_gold.ing_data_q == u_gate.ing_data_q);
      assert (u_gold.ing_issue_words_q == u_gate.ing_issue_words_q);
      for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
        if (u_gold.ing_window_take_q[sb]) begin
          assert (u_gold.ing_grant_words[sb].be != '0);
        end
      end
    end
  end

endmodule
