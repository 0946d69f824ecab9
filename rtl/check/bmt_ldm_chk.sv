// Data memory port invariants

module bmt_ldm_chk
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
#(
  // The starvation bound and 9 cycles from the last grant to the response
  parameter int unsigned RSP_BOUND = LANE_SLOTS * (3 * LANE_ACCESSES + 1)
      + (WINDOW_SLOTS - LANE_SLOTS) * (BLOCK_WORDS + 1) + 9
) (
  input logic                            clk,
  input logic                            rst_n,
  input logic        [  LDM_NUM_REQ-1:0] all_ldm_req_valid,
  input logic        [  LDM_NUM_REQ-1:0] ldm_all_req_ready,
  input ldm_req_t    [  LDM_NUM_REQ-1:0] all_ldm_req,
  input ldm_rsp_t    [  LDM_NUM_REQ-1:0] ldm_all_rsp,
  input ldm_entry_t  [  LDM_NUM_REQ-1:0] decode_window_entry,
  input logic                            periph_ldm_ing_valid,
  input logic        [  DMEM_ADDR_W-1:0] periph_ldm_ing_addr,
  input logic        [       VBYTES-1:0] periph_ldm_ing_strb,
  input logic        [         VLEN-1:0] periph_ldm_ing_data,
  input logic        [DMEM_SUBBANKS-1:0] ing_take,
  input logic        [DMEM_SUBBANKS-1:0] ing_window_take_q,
  input ldm_word_t   [DMEM_SUBBANKS-1:0] ing_grant_words,
  input ldm_grant_t  [DMEM_SUBBANKS-1:0] window_issue_grant_q,
  input logic        [DMEM_SUBBANKS-1:0] issue_ram_en_q,
  input ldm_sb_req_t [DMEM_SUBBANKS-1:0] issue_ram_word_q,
  input logic        [DMEM_SUBBANKS-1:0][LANE_W-1:0] ram_return_rdata,
  input logic                            ldm_busy,

  // Allocations, pending accesses and grants inside the window
  input logic [WINDOW_SLOTS-1:0]                    window_slot_alloc,
  input logic [WINDOW_SLOTS-1:0][LANE_ACCESSES-1:0] window_lane_pend_q,
  input logic [WINDOW_SLOTS-1:0][LANE_ACCESSES-1:0] window_merge_pend_q,
  input logic [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0] window_block_grant,
  input logic [  LANE_SLOTS-1:0][LANE_ACCESSES-1:0] window_lane_grant,
  input logic [WINDOW_SLOTS-1:0]                    window_return_done,

  // First stage of the return network
  input ldm_meta_t [WINDOW_SLOTS-1:0]                              return_meta_q,
  input logic      [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]           return_block_cap_q,
  input logic      [  LANE_SLOTS-1:0][LANE_ACCESSES-1:0]           return_lane_cap_q,
  input logic      [  LANE_SLOTS-1:0][LANE_ACCESSES-1:0][SB_W-1:0] return_lane_sb_q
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

  // Access that a grant must bring to the RAM input register
  typedef struct packed {
    logic                  en;
    logic                  we;
    logic                  merge_read;
    ldm_word_t             word;
    logic [LANE_W-1:0]     keep;
  } issue_expect_t;

  // Fields that a window slot keeps of a request; a block slot keeps write
  // data only for a requester that writes
  function automatic ldm_meta_t slot_fields(input ldm_meta_t meta, input int unsigned req,
                                            input bit lanes);
    ldm_meta_t fields;
    fields = meta;
    if (!lanes) begin
      fields = '0;
      fields.write = REQ_WRITES[req] && meta.write;
      fields.kind = LDM_BLOCK;
      fields.tag = meta.tag;
      fields.rotate = meta.rotate;
      fields.offset = meta.offset;
      fields.rsp_mask = meta.rsp_mask;
    end
    return fields;
  endfunction

  // Copies of every request taken at allocation
  ldm_meta_t     [ WINDOW_SLOTS-1:0]                                      copy_meta_q;
  ldm_word_t     [ WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]                   copy_words_q;
  logic          [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0]                   copy_merge_q;
  logic          [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0][      LANE_W-1:0] copy_bits_q;
  logic          [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0][        SB_W-1:0] copy_sb_q;
  logic          [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0][LANE_ACCESSES-1:0] copy_same_q;

  // Ingress beat, merge reads and expected accesses of the issue stage
  logic          [  DMEM_ADDR_W-1:0]                                      ing_addr_q;
  logic          [       VBYTES-1:0]                                      ing_strb_q;
  logic          [         VLEN-1:0]                                      ing_data_q;
  ldm_word_t     [DMEM_SUBBANKS-1:0]                                      ing_placed;
  logic          [ WINDOW_SLOTS-1:0][LANE_ACCESSES-1:0]                   merge_pend_past_q;
  issue_expect_t [DMEM_SUBBANKS-1:0]                                      grant_expect;
  issue_expect_t [DMEM_SUBBANKS-1:0]                                      grant_expect_q;
  issue_expect_t [DMEM_SUBBANKS-1:0]                                      issue_expect;
  issue_expect_t [DMEM_SUBBANKS-1:0]                                      issue_expect_q;
  logic          [DMEM_SUBBANKS-1:0][              2:0]                   merge_read_q;
  logic          [DMEM_SUBBANKS-1:0][       LANE_W-1:0]                   held_data_q;
  logic          [DMEM_SUBBANKS-1:0][       LANE_W-1:0]                   held_data;
  logic          [              2:0]                                      ing_flight_q;
  logic          [DMEM_SUBBANKS-1:0]                                      issue_flight;

  // Return fields expected from the grants of the last cycle
  logic          [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0]                   lane_cap_expect;
  logic          [ WINDOW_SLOTS-1:0]                                      return_done_q;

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

  // Copy each request as its slot takes it
  always_ff @(posedge clk) begin
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      for (int unsigned index = 0; index < REQ_NUM_SLOTS[req]; index++) begin
        if (window_slot_alloc[REQ_FIRST_SLOT[req]+index]) begin
          copy_meta_q[REQ_FIRST_SLOT[req]+index] <= slot_fields(
              decode_window_entry[req].meta, req, REQ_FIRST_SLOT[req] < LANE_SLOTS
          );
          copy_words_q[REQ_FIRST_SLOT[req]+index] <= decode_window_entry[req].words;
        end
      end
    end
    for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
      if (window_slot_alloc[slot]) begin
        copy_merge_q[slot] <= decode_window_entry[LDM_REQ_LSU].lane_merge;
        copy_bits_q[slot]  <= decode_window_entry[LDM_REQ_LSU].merge_bits;
        copy_sb_q[slot]    <= decode_window_entry[LDM_REQ_LSU].lane_sb;
        copy_same_q[slot]  <= decode_window_entry[LDM_REQ_LSU].lane_same;
      end
    end
  end

  // Keep the ingress beat and place it in its sub-banks
  always_ff @(posedge clk) begin
    if (periph_ldm_ing_valid) begin
      ing_addr_q <= periph_ldm_ing_addr;
      ing_strb_q <= periph_ldm_ing_strb;
      ing_data_q <= periph_ldm_ing_data;
    end
  end

  assign ing_placed = place_words(
      {{LANE_W{1'b0}}, ing_data_q}, {{WORD_BYTES{1'b0}}, ing_strb_q}, ing_addr_q[DMEM_ADDR_W-1:2]
  );

  // Find the access of each grant from the copies. A merge write may be
  // granted once its read was granted two cycles before.
  always_comb begin
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      grant_expect[sb] = '0;
      if (ing_window_take_q[sb]) begin
        grant_expect[sb].en = 1'b1;
        grant_expect[sb].we = 1'b1;
        grant_expect[sb].word = ing_placed[sb];
      end
      for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
        if (window_block_grant[slot][sb]) begin
          grant_expect[sb].en |= 1'b1;
          grant_expect[sb].we |= copy_meta_q[slot].write;
          grant_expect[sb].word |= copy_words_q[slot][sb];
        end
      end
      for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
        for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
          if (window_lane_grant[slot][access] && copy_sb_q[slot][access] == SB_W'(sb)
              && (window_lane_pend_q[slot][access]
                  || (window_merge_pend_q[slot][access] && merge_pend_past_q[slot][access]))) begin
            grant_expect[sb].en |= 1'b1;
            grant_expect[sb].merge_read |= window_lane_pend_q[slot][access] && copy_merge_q[slot][access];
            grant_expect[sb].we |= copy_meta_q[slot].write
                && !(window_lane_pend_q[slot][access] && copy_merge_q[slot][access]);
            grant_expect[sb].word |= copy_words_q[slot][access];
            if (window_merge_pend_q[slot][access]) begin
              grant_expect[sb].keep |= ~copy_bits_q[slot][access];
            end
          end
        end
      end
    end
  end

  // Follow each merge read to its data at the RAM output, which the wrapper
  // holds until the next read
  always_comb begin
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      held_data[sb]  = merge_read_q[sb][2] ? ram_return_rdata[sb] : held_data_q[sb];
      issue_expect[sb] = grant_expect_q[sb];
      issue_expect[sb].word.wdata |= held_data[sb] & grant_expect_q[sb].keep;
      issue_flight[sb] = grant_expect_q[sb].en || issue_expect_q[sb].en;
    end
  end

  // Carry the expected accesses to the RAM input registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_pend_past_q <= '0;
      grant_expect_q <= '0;
      issue_expect_q <= '0;
      merge_read_q <= '0;
      ing_flight_q <= '0;
      return_done_q <= '0;
    end else begin
      merge_pend_past_q <= window_merge_pend_q;
      grant_expect_q <= grant_expect;
      issue_expect_q <= issue_expect;
      ing_flight_q <= {ing_flight_q[1:0], |ing_take};
      return_done_q <= window_return_done;
      for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
        merge_read_q[sb] <= {merge_read_q[sb][1:0], grant_expect[sb].merge_read};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      if (merge_read_q[sb][2]) begin
        held_data_q[sb] <= ram_return_rdata[sb];
      end
    end
  end

  // Derive the lanes whose words the return network captures from the grants
  always_comb begin
    lane_cap_expect = '0;
    for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
      for (int unsigned leader = 0; leader < LANE_ACCESSES; leader++) begin
        if (window_lane_grant[slot][leader] && !copy_meta_q[slot].write) begin
          lane_cap_expect[slot] |= copy_same_q[slot][leader];
        end
      end
    end
  end

  // Issue each granted access with its own request's word, and a merge
  // write with the read data of its own merge read
  for (genvar sb = 0; sb < DMEM_SUBBANKS; sb++) begin : g_issue
    a_issue_word_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_ram_en_q[sb] == issue_expect_q[sb].en
      && (!issue_expect_q[sb].en || (issue_ram_word_q[sb].we == issue_expect_q[sb].we
          && issue_ram_word_q[sb].row == issue_expect_q[sb].word.row
          && (!issue_expect_q[sb].we || (issue_ram_word_q[sb].be == issue_expect_q[sb].word.be
              && issue_ram_word_q[sb].wdata == issue_expect_q[sb].word.wdata)))))
    else
      $error(
          "sub-bank %0d issued en %0d we %0d row %h data %h, the grant gives en %0d we %0d row %h data %h",
          sb,
          issue_ram_en_q[sb],
          issue_ram_word_q[sb].we,
          issue_ram_word_q[sb].row,
          issue_ram_word_q[sb].wdata,
          issue_expect_q[sb].en,
          issue_expect_q[sb].we,
          issue_expect_q[sb].word.row,
          issue_expect_q[sb].word.wdata
      );
  end

  // Take everything the return network needs from the slot by the issue
  // stage, so that a slot taken again cannot lend its new request's fields
  for (genvar slot = 0; slot < WINDOW_SLOTS; slot++) begin : g_return
    a_return_fields_at_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!return_done_q[slot] || return_meta_q[slot] == $past(
        copy_meta_q[slot]
    )) && return_block_cap_q[slot] == $past(
        copy_meta_q[slot].write ? '0 : window_block_grant[slot]
    ))
    else $error("return network took fields of slot %0d that are not its request's", slot);

    if (slot < LANE_SLOTS) begin : g_lanes
      for (genvar access = 0; access < LANE_ACCESSES; access ++) begin : g_access
        a_return_lane_at_grant :
        assert property (@(posedge clk) disable iff (!rst_n)
          return_lane_cap_q[slot][access] == $past(
            lane_cap_expect[slot][access]
        ) && (!return_lane_cap_q[slot][access] || return_lane_sb_q[slot][access] == $past(
            copy_sb_q[slot][access]
        )))
        else
          $error(
              "return network took lane access %0d of slot %0d with other fields than its request's",
              access,
              slot
          );
      end
    end
  end

  // Stay busy while an ingress write or a granted access is on its way to the RAM
  a_busy_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((|ing_flight_q) || (|issue_flight)) |-> ldm_busy)
  else $error("an access was on its way to the RAM while not busy");

endmodule
