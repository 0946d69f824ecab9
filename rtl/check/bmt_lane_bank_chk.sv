// Vector register bank byte-enable checker

// The checker reads the bank's storage, and its properties need no reset
// verilator lint_off UNUSEDSIGNAL

module bmt_lane_bank_chk
  import bmt_pkg::*;
#(
  parameter int unsigned NUM_WR = 4
) (
  input  logic                                 clk,
  input  logic [NUM_WR-1:0]                    wr_valid,
  input  logic [NUM_WR-1:0][VREG_IDX_W-1:0]    wr_idx,
  input  logic [NUM_WR-1:0][3:0]               wr_byte_en,
  input  logic [NUM_WR-1:0][LANE_W-1:0]        wr_data,
  input  logic [NUM_VREGS-1:0][3:0][7:0]       entry
);

  logic [NUM_VREGS-1:0][3:0][7:0] enabled_bits;
  logic [NUM_VREGS-1:0][3:0][7:0] enabled_data;
  logic                           started_q;

  // The bank has no reset, so the checker starts from its first clock edge
  initial started_q = 1'b0;

  // Find the bytes that the write ports enable, from the ports alone
  always_comb begin
    enabled_bits = '0;
    enabled_data = '0;
    for (int port = 0; port < NUM_WR; port++) begin
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        if (wr_valid[port] && wr_byte_en[port][byte_index]) begin
          enabled_bits[wr_idx[port]][byte_index] = 8'hFF;
          enabled_data[wr_idx[port]][byte_index] = wr_data[port][8*byte_index+:8];
        end
      end
    end
  end

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  // A byte changes only under its enable, and then takes the write data
  a_keep_disabled :
  assert property (@(posedge clk) started_q |-> ((entry ^ $past(
      entry
  )) & ~$past(
      enabled_bits
  )) == '0);

  a_take_enabled :
  assert property (@(posedge clk) started_q |-> ((entry ^ $past(
      enabled_data
  )) & $past(
      enabled_bits
  )) == '0);

endmodule

bind bmt_vrf_bank bmt_lane_bank_chk #(
  .NUM_WR(NUM_WR)
) u_lane_bank_chk (
  .clk        (clk),
  .wr_valid   (wr_valid),
  .wr_idx     (wr_idx),
  .wr_byte_en (wr_byte_en),
  .wr_data    (wr_data),
  .entry      (entry)
);
