// Data memory issue stage

module bmt_ldm_issue
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
#(
  // Window size; the formal proof builds a small window
  parameter int unsigned NUM_WINDOW_SLOTS = WINDOW_SLOTS,
  parameter int unsigned NUM_LANE_SLOTS   = LANE_SLOTS,
  parameter int unsigned NUM_SUBBANKS     = DMEM_SUBBANKS,
  parameter int unsigned NUM_ACCESSES     = LANE_ACCESSES
) (
  input logic clk,
  input logic rst_n,

  // Grants of the last cycle, one per sub-bank
  input ldm_grant_t [NUM_SUBBANKS-1:0] window_issue_grant_q,

  // Words held by the window slots
  input ldm_word_t [NUM_WINDOW_SLOTS-1:0][NUM_SUBBANKS-1:0]             window_issue_words,
  input logic      [NUM_WINDOW_SLOTS-1:0]                               window_issue_write,
  input ldm_word_t [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0]             window_issue_lane_words,
  input logic      [  NUM_LANE_SLOTS-1:0][NUM_ACCESSES-1:0][LANE_W-1:0] window_issue_merge_bits,

  // Ingress words of the granted write
  input ldm_word_t [NUM_SUBBANKS-1:0] ingress_issue_words_q,

  // Read data held at each column, for the write of a merge
  input logic [NUM_SUBBANKS-1:0][LANE_W-1:0] ram_issue_rdata,

  // RAM input registers, one per column
  output logic        [NUM_SUBBANKS-1:0] issue_ram_en_q,
  output ldm_sb_req_t [NUM_SUBBANKS-1:0] issue_ram_word_q
);

  ldm_word_t   [NUM_SUBBANKS-1:0]             issue_word;
  logic        [NUM_SUBBANKS-1:0]             issue_write;
  logic        [NUM_SUBBANKS-1:0][LANE_W-1:0] issue_keep;
  ldm_sb_req_t [NUM_SUBBANKS-1:0]             issue_req;

  // Select the granted word of each sub-bank from the slot flops
  always_comb begin
    for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
      issue_word[sb]  = '0;
      issue_write[sb] = 1'b0;
      issue_keep[sb]  = '0;
      if (window_issue_grant_q[sb].ingress) begin
        issue_word[sb]  = ingress_issue_words_q[sb];
        issue_write[sb] = 1'b1;
      end else begin
        for (int unsigned slot = 0; slot < NUM_WINDOW_SLOTS; slot++) begin
          if (window_issue_grant_q[sb].slot == WINDOW_SLOT_W'(slot)) begin
            issue_write[sb] |= window_issue_write[slot];
            if (!window_issue_grant_q[sb].lane) begin
              issue_word[sb] |= window_issue_words[slot][sb];
            end
          end
        end
        for (int unsigned slot = 0; slot < NUM_LANE_SLOTS; slot++) begin
          for (int unsigned access = 0; access < NUM_ACCESSES; access ++) begin
            if (window_issue_grant_q[sb].lane && window_issue_grant_q[sb].slot == WINDOW_SLOT_W'(slot)
                && window_issue_grant_q[sb].access == ACCESS_W'(access)) begin
              issue_word[sb] |= window_issue_lane_words[slot][access];
              if (window_issue_grant_q[sb].merge_write) begin
                issue_keep[sb] |= ~window_issue_merge_bits[slot][access];
              end
            end
          end
        end

        // Read the word of a merge before its write
        if (window_issue_grant_q[sb].merge_read) begin
          issue_write[sb] = 1'b0;
        end
      end
    end
  end

  // Merge the held read data beside the column, last
  always_comb begin
    for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
      issue_req[sb].en = window_issue_grant_q[sb].en;
      issue_req[sb].we = issue_write[sb];
      issue_req[sb].row = issue_word[sb].row;
      issue_req[sb].be = issue_word[sb].be;
      issue_req[sb].wdata = issue_word[sb].wdata | (ram_issue_rdata[sb] & issue_keep[sb]);
    end
  end

  // Register each access beside its column
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ram_en_q <= '0;
    end else begin
      for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
        issue_ram_en_q[sb] <= issue_req[sb].en;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned sb = 0; sb < NUM_SUBBANKS; sb++) begin
      if (issue_req[sb].en) begin
        issue_ram_word_q[sb] <= issue_req[sb];
      end
    end
  end

endmodule
