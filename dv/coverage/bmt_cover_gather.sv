// Gather bank cover probe

module bmt_cover_gather
  import bmt_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     req_valid,
    input logic     req_ready,
    input ldm_req_t req
);

  localparam int unsigned BANK_W = $clog2(DMEM_BANKS);

  logic one_bank;
  logic one_sub_bank;

  // Compare the bank and sub-bank of every lane with lane 0
  always_comb begin
    one_bank = 1'b1;
    one_sub_bank = 1'b1;
    for (int lane = 1; lane < NUM_LANES; lane++) begin
      if (req.lane_word[lane][BANK_W-1:0] != req.lane_word[0][BANK_W-1:0]) begin
        one_bank = 1'b0;
      end
      if (req.lane_word[lane][BANK_W:0] != req.lane_word[0][BANK_W:0]) begin
        one_sub_bank = 1'b0;
      end
    end
  end

  // Count gathers of 16 lanes accepted by the data memory
  cp_one_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready && (req.kind == LDM_LANES) && !req.write && !req.field.valid
      && (req.lane_en == '1) && one_bank);
  cp_one_sub_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready && (req.kind == LDM_LANES) && !req.write && !req.field.valid
      && (req.lane_en == '1) && one_sub_bank);

endmodule
