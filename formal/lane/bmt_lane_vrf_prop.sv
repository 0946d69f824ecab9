// A vector register byte changes only under its write enable

module bmt_lane_vrf_prop
  import bmt_pkg::*;
#(
  parameter int unsigned NUM_WR = 4
) (
  input  logic                                  clk,
  input  logic [NUM_WR-1:0]                     wr_valid,
  input  logic [NUM_WR-1:0][VREG_IDX_W-1:0]     wr_idx,
  input  logic [NUM_WR-1:0][3:0]                wr_byte_en,
  input  logic [NUM_WR-1:0][LANE_W-1:0]         wr_data,
  input  logic [VREG_IDX_W-1:0]                 watch_idx_in,
  input  logic [1:0]                            watch_byte_in
);

  logic [VREG_IDX_W-1:0] watch_idx;
  logic [1:0]            watch_byte;

  logic [0:0][VREG_IDX_W-1:0] rd_idx;
  logic [0:0][LANE_W-1:0]     rd_data;
  logic [7:0]                 watched;
  logic [7:0]                 watched_q;
  logic                       hit;
  logic                       hit_q;
  logic [7:0]                 hit_data;
  logic [7:0]                 hit_data_q;
  logic                       started_q;
  logic                       checking_q;

  // The proof starts from the first cycle only
  initial started_q = 1'b0;
  initial checking_q = 1'b0;

  assign rd_idx[0] = watch_idx;

  bmt_vrf_bank #(
    .NUM_RD (1),
    .NUM_WR (NUM_WR)
  ) u_bank (
    .clk        (clk),
    .rd_idx     (rd_idx),
    .rd_data    (rd_data),
    .wr_valid   (wr_valid),
    .wr_idx     (wr_idx),
    .wr_byte_en (wr_byte_en),
    .wr_data    (wr_data)
  );

  // Ports never write one register in the same cycle
  always_comb begin
    for (int first = 0; first < NUM_WR; first++) begin
      for (int second = first + 1; second < NUM_WR; second++) begin
        assume (!(wr_valid[first] && wr_valid[second] && wr_idx[first] == wr_idx[second]));
      end
    end
  end

  // Find a write of the watched byte
  assign watched = rd_data[0][8*watch_byte+:8];
  always_comb begin
    hit = 1'b0;
    hit_data = '0;
    for (int port = 0; port < NUM_WR; port++) begin
      if (wr_valid[port] && wr_idx[port] == watch_idx && wr_byte_en[port][watch_byte]) begin
        hit = 1'b1;
        hit_data = wr_data[port][8*watch_byte+:8];
      end
    end
  end

  // Watch one free register byte, chosen in the first cycle
  always_ff @(posedge clk) begin
    if (!started_q) begin
      watch_idx <= watch_idx_in;
      watch_byte <= watch_byte_in;
    end
  end

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    checking_q <= started_q;
    watched_q <= watched;
    hit_q <= hit;
    hit_data_q <= hit_data;
  end

  // Keep the byte unless it was enabled, and take the data when it was
  always_ff @(posedge clk) begin
    if (checking_q) begin
      if (hit_q) begin
        assert (watched == hit_data_q);
      end else begin
        assert (watched == watched_q);
      end
    end
  end

endmodule
