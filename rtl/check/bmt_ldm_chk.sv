// Data memory port invariants

module bmt_ldm_chk
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
#(
  parameter int unsigned RSP_BOUND = LANE_SLOTS * (3 * LANE_ACCESSES + 1)
      + (WINDOW_SLOTS - LANE_SLOTS) * (BLOCK_WORDS + 1) + 8
) (
  input logic                            clk,
  input logic                            rst_n,
  input logic        [  LDM_NUM_REQ-1:0] all_ldm_req_valid,
  input logic        [  LDM_NUM_REQ-1:0] ldm_all_req_ready,
  input ldm_req_t    [  LDM_NUM_REQ-1:0] all_ldm_req,
  input ldm_rsp_t    [  LDM_NUM_REQ-1:0] ldm_all_rsp,
  input ldm_entry_t  [  LDM_NUM_REQ-1:0] decode_window_entry,
  input logic                            periph_ldm_ing_valid,
  input logic        [DMEM_SUBBANKS-1:0] ing_take,
  input logic        [DMEM_SUBBANKS-1:0] ing_window_take_q,
  input ldm_word_t   [DMEM_SUBBANKS-1:0] ing_grant_words,
  input ldm_grant_t  [DMEM_SUBBANKS-1:0] window_issue_grant_q,
  input logic        [DMEM_SUBBANKS-1:0] issue_ram_en_q,
  input ldm_sb_req_t [DMEM_SUBBANKS-1:0] issue_ram_word_q,
  input logic                            ldm_busy
);

  localparam int unsigned TAGS = 1 << LDM_TAG_W;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned AGE_W = $clog2(RSP_BOUND + 2);

  logic [LDM_NUM_REQ-1:0]                           accept;
  logic [LDM_NUM_REQ-1:0][   TAGS-1:0][COUNT_W-1:0] owed_q;
  logic [LDM_NUM_REQ-1:0][COUNT_W-1:0]              outstanding_q;
  logic [LDM_NUM_REQ-1:0][  AGE_W-1:0]              rsp_wait_q;
  logic [LDM_NUM_REQ-1:0][LANE_ACCESSES-1:0]        pend_first;
  logic [LDM_NUM_REQ-1:0][DMEM_SUBBANKS-1:0]        pend_sb;

  assign accept = all_ldm_req_valid & ldm_all_req_ready;

  // Derive the first pending access of each sub-bank and the pending
  // sub-banks of every decoded request
  always_comb begin
    pend_sb = '0;
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
        pend_first[req][access] = decode_window_entry[req].lane_pend[access];
        for (int unsigned other = 0; other < LANE_ACCESSES; other++) begin
          if (decode_window_entry[req].lane_pend[other] && decode_window_entry[req].lane_prior[access][other]) begin
            pend_first[req][access] = 1'b0;
          end
        end
        if (decode_window_entry[req].lane_pend[access]) begin
          pend_sb[req] |= decode_window_entry[req].lane_hot[access];
        end
      end
    end
  end

  // Count responses owed per requester and tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      outstanding_q <= '0;
      rsp_wait_q <= '0;
    end else begin
      for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
        for (int unsigned tag = 0; tag < TAGS; tag++) begin
          owed_q[req][tag] <= owed_q[req][tag]
              + COUNT_W'(accept[req] && all_ldm_req[req].tag == LDM_TAG_W'(tag))
              - COUNT_W'(ldm_all_rsp[req].valid && ldm_all_rsp[req].tag == LDM_TAG_W'(tag));
        end
        outstanding_q[req] <= outstanding_q[req] + COUNT_W'(accept[req]) - COUNT_W'(ldm_all_rsp[req].valid);
        if (ldm_all_rsp[req].valid || outstanding_q[req] == '0) begin
          rsp_wait_q[req] <= '0;
        end else if (!(|ing_window_take_q) && rsp_wait_q[req] <= AGE_W'(RSP_BOUND)) begin
          rsp_wait_q[req] <= rsp_wait_q[req] + 1'b1;
        end
      end
    end
  end

  for (genvar req = 0; req < LDM_NUM_REQ; req++) begin : g_req
    a_request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      (all_ldm_req_valid[req] && !ldm_all_req_ready[req]) |=> (all_ldm_req_valid[req] && $stable(
        all_ldm_req[req]
    )))
    else $error("requester %0d changed a request before it was taken", req);

    a_rsp_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
      ldm_all_rsp[req].valid |-> owed_q[req][ldm_all_rsp[req].tag] != '0)
    else
      $error(
          "requester %0d got a response with tag %0d that it was not owed",
          req,
          ldm_all_rsp[req].tag
      );

    a_rsp_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_wait_q[req] <= AGE_W'(RSP_BOUND))
    else $error("requester %0d waited more than %0d cycles for a response", req, RSP_BOUND);

    a_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      (outstanding_q[req] > COUNT_W'(ldm_all_rsp[req].valid)) |-> ldm_busy)
    else $error("requests of requester %0d outstanding while not busy", req);

    if (REQ_FIRST_SLOT[req] < LANE_SLOTS) begin : g_lanes
      // The decoder takes both from the lane enables, which must agree
      a_decode_first :
      assert property (@(posedge clk) disable iff (!rst_n)
        all_ldm_req_valid[req] |-> decode_window_entry[req].lane_first == pend_first[req])
      else
        $error(
            "requester %0d decoded first accesses %h, pending first %h",
            req,
            decode_window_entry[req].lane_first,
            pend_first[req]
        );

      a_decode_cand :
      assert property (@(posedge clk) disable iff (!rst_n)
        all_ldm_req_valid[req] |-> decode_window_entry[req].lane_cand == pend_sb[req])
      else
        $error(
            "requester %0d decoded sub-banks %h, pending %h",
            req,
            decode_window_entry[req].lane_cand,
            pend_sb[req]
        );

      for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
        // Write nothing for a lane that is off
        a_no_inactive_write :
        assert property (@(posedge clk) disable iff (!rst_n)
          all_ldm_req_valid[req] && all_ldm_req[req].kind == LDM_LANES && all_ldm_req[req].write
          && !all_ldm_req[req].lane_en[lane]
          |-> !decode_window_entry[req].lane_pend[lane]
              && !decode_window_entry[req].lane_pend[NUM_LANES+lane])
        else $error("requester %0d writes for inactive lane %0d", req, lane);

        // Give a field lane that reaches the next word an access to it
        a_two_word_lane :
        assert property (@(posedge clk) disable iff (!rst_n)
          all_ldm_req_valid[req] && all_ldm_req[req].kind == LDM_LANES && all_ldm_req[req].field.valid
          && all_ldm_req[req].lane_en[lane] && all_ldm_req[req].field.lane_next[lane]
          |-> (all_ldm_req[req].write ? decode_window_entry[req].lane_pend[NUM_LANES+lane]
                                      : decode_window_entry[req].lane_same[NUM_LANES+lane][NUM_LANES+lane]))
        else $error("requester %0d lost the second word of lane %0d", req, lane);
      end
    end

    if (!REQ_WRITES[req]) begin : g_read_only
      a_read_only :
      assert property (@(posedge clk) disable iff (!rst_n)
        all_ldm_req_valid[req] |-> !all_ldm_req[req].write)
      else $error("requester %0d sent a write, and its window slots keep no write data", req);
    end

    if (REQ_FIRST_SLOT[req] >= LANE_SLOTS) begin : g_block_only
      a_block_only :
      assert property (@(posedge clk) disable iff (!rst_n)
        all_ldm_req_valid[req] |-> all_ldm_req[req].kind == LDM_BLOCK)
      else $error("requester %0d sent a lane request", req);
    end
  end

  // Ingress is never refused, takes its sub-banks one cycle later and is
  // issued in the cycle after its grant
  for (genvar sb = 0; sb < DMEM_SUBBANKS; sb++) begin : g_sb
    a_ingress_taken :
    assert property (@(posedge clk) disable iff (!rst_n) ing_take[sb] |=> ing_window_take_q[sb])
    else $error("ingress word for sub-bank %0d was dropped", sb);

    a_ingress_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      ing_window_take_q[sb] |=> window_issue_grant_q[sb].en && window_issue_grant_q[sb].ingress
          ##1 (issue_ram_en_q[sb] && issue_ram_word_q[sb].we
          && issue_ram_word_q[sb].row == $past(
        ing_grant_words[sb].row, 2
    ) && issue_ram_word_q[sb].wdata == $past(
        ing_grant_words[sb].wdata, 2
    ) && issue_ram_word_q[sb].be == $past(
        ing_grant_words[sb].be, 2
    )))
    else $error("ingress write to sub-bank %0d was not performed", sb);
  end

  a_ingress_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (|ing_take) |-> periph_ldm_ing_valid)
  else $error("ingress sub-banks taken without a write");

endmodule
