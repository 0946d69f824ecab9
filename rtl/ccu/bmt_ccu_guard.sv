// Guard vector collector

module bmt_ccu_guard
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                            red_guard_due_r5,
  input logic                            red_guard_valid_r7,
  input logic        [CCU_ELEMENT_W-1:0] red_guard_element_r7,
  input logic                            red_guard_last_r7,
  input logic        [   VREG_IDX_W-1:0] red_guard_dst_r7,
  input logic        [  CCU_WIDTH_W-1:0] red_guard_width_r7,
  input logic        [    CCU_CRC_W-1:0] red_guard_crc_r7,

  output logic                  guard_pipe_vwr_due,
  output logic                  guard_vrf_wr_valid,
  output logic [VREG_IDX_W-1:0] guard_vrf_wr_idx,
  output logic [      VLEN-1:0] guard_vrf_wr_data,
  output logic                  guard_all_busy
);

  localparam int unsigned W = CCU_CRC_W;
  localparam int unsigned ELEMENT_BYTES = W / 8;
  localparam int unsigned SHIFT_W = $clog2(ELEMENT_BYTES);

  logic [      SHIFT_W:0]          crc_bytes;
  logic [      SHIFT_W-1:0]        byte_shift;
  logic [            W-1:0]        crc_placed;
  logic [            W-1:0]        element_value;
  logic                            element_clear;

  logic [CCU_GUARD_MAX-1:0][W-1:0] element_q;
  logic                            collect_q;
  logic                            due_q;
  logic                            write_valid_q;
  logic [   VREG_IDX_W-1:0]        write_idx_q;

  // Zero-extend the CRC to whole bytes at the top of the element
  assign crc_bytes  = (SHIFT_W + 1)'((red_guard_width_r7 + CCU_WIDTH_W'(7)) >> 3);
  assign byte_shift = SHIFT_W'((SHIFT_W + 1)'(ELEMENT_BYTES) - crc_bytes);
  assign crc_placed = red_guard_crc_r7 << (8 * byte_shift);

  // Store it big-endian, most significant byte first in memory order
  for (genvar i = 0; i < ELEMENT_BYTES; i++) begin : g_swap
    assign element_value[8*i+:8] = crc_placed[W-8-8*i+:8];
  end

  // Collect one element per block and clear the rest with element 0
  assign element_clear = red_guard_valid_r7 && (red_guard_element_r7 == '0);

  for (genvar k = 0; k < CCU_GUARD_MAX; k++) begin : g_element
    logic         element_here;
    logic         element_load;
    logic [W-1:0] element_next;

    assign element_here = red_guard_valid_r7 && (red_guard_element_r7 == CCU_ELEMENT_W'(k));

    // Give the load one enable and a value defined in both cases, so that
    // synthesis reads no select whose remaining case is unknown
    assign element_load = element_here || element_clear;
    assign element_next = element_here ? element_value : '0;

    always_ff @(posedge clk) begin
      if (element_load) begin
        element_q[k] <= element_next;
      end
    end
  end

  // Track a command between its first result and its write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_q <= 1'b0;
    end else if (red_guard_valid_r7) begin
      collect_q <= !red_guard_last_r7;
    end
  end

  // Announce the write two cycles ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= 1'b0;
    end else begin
      due_q <= red_guard_due_r5;
    end
  end

  // Write the whole register after the last block's result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= red_guard_valid_r7 && red_guard_last_r7;
    end
  end

  always_ff @(posedge clk) begin
    if (red_guard_valid_r7 && red_guard_last_r7) begin
      write_idx_q <= red_guard_dst_r7;
    end
  end

  assign guard_pipe_vwr_due = due_q;
  assign guard_vrf_wr_valid = write_valid_q;
  assign guard_vrf_wr_idx   = write_idx_q;
  assign guard_vrf_wr_data  = element_q;
  assign guard_all_busy     = collect_q || due_q || write_valid_q;

endmodule
