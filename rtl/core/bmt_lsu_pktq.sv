// Packet queue commands of the load-store unit

module bmt_lsu_pktq
  import bmt_pkg::*;
  import bmt_lsu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Command from EX1, written whenever EX1 holds one and kept on commit
  input logic        write_ex1,
  input logic        push_ex1,
  input lsu_pktq_t   entry_ex1,

  // Packet port
  output logic      cmd_valid,
  input  logic      cmd_ready,
  output pktq_cmd_t cmd,
  input  pktq_rsp_t rsp,

  // Answer to the register file, taken when the write port is free
  output logic              wr_valid,
  input  logic              wr_ready,
  output logic [       4:0] wr_dst,
  output logic [VBYTES-1:0] wr_byte_en,
  output logic [  VLEN-1:0] wr_data,

  output logic [LSU_PKTQ_CNT_W-1:0] count,
  output logic                      oldest_valid,
  output logic [         SEQ_W-1:0] oldest_seq,
  output logic                      busy
);

  localparam int unsigned ENTRY_W = $bits(lsu_pktq_t);
  localparam int unsigned COLUMNS = 2;
  localparam int unsigned COLUMN_W = (ENTRY_W + COLUMNS - 1) / COLUMNS;
  localparam int unsigned LAST_W = ENTRY_W - (COLUMNS - 1) * COLUMN_W;

  logic      [LSU_PKTQ_PTR_W-1:0] head_ptr_q;
  logic      [LSU_PKTQ_PTR_W-1:0] tail_ptr_q;
  logic      [LSU_PKTQ_CNT_W-1:0] count_q;
  logic                           read;
  logic      [LSU_PKTQ_PTR_W-1:0] read_ptr;
  logic      [       ENTRY_W-1:0] ram_wr_data;
  logic      [       ENTRY_W-1:0] ram_rd_data;
  logic                           head_written;
  logic                           bypass_q;
  lsu_pktq_t                      bypass_entry_q;
  lsu_pktq_t                      head;
  logic                           head_valid;
  logic                           head_rx;
  logic                           take;

  logic      [     LDM_TAG_W-1:0] tag_q;
  logic                           rx_open_q;
  logic      [     LDM_TAG_W-1:0] rx_tag_q;
  logic      [               4:0] rx_dst_q;
  logic      [     NUM_LANES-1:0] rx_lane_q;
  logic                           rx_answer;
  logic      [        VBYTES-1:0] rx_byte_en;

  logic                           hold_valid_q;
  logic      [               4:0] hold_dst_q;
  logic      [        VBYTES-1:0] hold_byte_en_q;
  logic      [          VLEN-1:0] hold_data_q;

  // Write the tail in EX1 before the commit is known, and read the head of the next cycle
  assign read = (count_q > LSU_PKTQ_CNT_W'(1)) || ((count_q == LSU_PKTQ_CNT_W'(1)) && !take);
  assign read_ptr = head_ptr_q + LSU_PKTQ_PTR_W'(take);

  // Split the entry into two columns, because synthesis refuses a flop
  // memory of more than 4,096 bits and the wrapper keeps four words as flops.
  assign ram_wr_data = entry_ex1;

  for (genvar c = 0; c < COLUMNS; c++) begin : g_column
    localparam int unsigned WIDTH = (c == COLUMNS - 1) ? LAST_W : COLUMN_W;

    bmt_ram_1r1w #(
      .DEPTH (LSU_PKTQ_DEPTH),
      .WIDTH (WIDTH)
    ) u_ram (
      .clk     (clk),
      .wr_en   (write_ex1),
      .wr_addr (tail_ptr_q),
      .wr_data (ram_wr_data[c*COLUMN_W+:WIDTH]),
      .rd_en   (read),
      .rd_addr (read_ptr),
      .rd_data (ram_rd_data[c*COLUMN_W+:WIDTH])
    );
  end

  // Bypass the RAM for one cycle when the next head is pushed now, because a
  // read in the cycle of its write returns the old word. The read of the
  // following cycle sees the write.
  assign head_written = push_ex1 && ((count_q == '0) || ((count_q == LSU_PKTQ_CNT_W'(1)) && take));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= head_written;
    end
  end

  always_ff @(posedge clk) begin
    if (write_ex1) begin
      bypass_entry_q <= entry_ex1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr_q <= '0;
      tail_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_ex1) begin
        tail_ptr_q <= tail_ptr_q + LSU_PKTQ_PTR_W'(1);
      end
      if (take) begin
        head_ptr_q <= head_ptr_q + LSU_PKTQ_PTR_W'(1);
      end
      if (push_ex1 != take) begin
        count_q <= push_ex1 ? count_q + LSU_PKTQ_CNT_W'(1) : count_q - LSU_PKTQ_CNT_W'(1);
      end
    end
  end

  assign count = count_q;
  assign head = bypass_q ? bypass_entry_q : lsu_pktq_t'(ram_rd_data);
  assign head_valid = count_q != '0;
  assign head_rx = head.op inside {PKTQ_RXPOP, PKTQ_RXSTAT, PKTQ_RXMETA};

  // Hand the head to the port. A command that writes a register waits until
  // the previous answer has left the hold register, so that an answer never
  // finds the hold register full.
  assign cmd_valid = head_valid && (!head_rx || (!rx_open_q && !hold_valid_q));
  assign take = cmd_valid && cmd_ready;

  always_comb begin
    cmd = '0;
    cmd.op = head.op;
    cmd.high = head.high;
    cmd.seq = head.seq;
    cmd.tag = tag_q;
    cmd.lane_en = head.lane_en;
    cmd.word_a = head.word_a;
    cmd.word_b = head.word_b;
  end

  // Number the commands so that the answer of a register write is known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      rx_open_q <= 1'b0;
    end else begin
      if (take) begin
        tag_q <= tag_q + LDM_TAG_W'(1);
      end
      if ((take && head_rx) || rx_answer) begin
        rx_open_q <= take && head_rx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && head_rx) begin
      rx_tag_q  <= tag_q;
      rx_dst_q  <= head.dst;
      rx_lane_q <= head.lane_en;
    end
  end

  assign rx_answer = rsp.valid && rx_open_q && (rsp.tag == rx_tag_q);

  for (genvar i = 0; i < NUM_LANES; i++) begin : g_byte_en
    assign rx_byte_en[4*i+:4] = {4{rx_lane_q[i]}};
  end

  // Write the answer at once, or hold it while a load has the write port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (rx_answer || (hold_valid_q && wr_ready)) begin
      hold_valid_q <= rx_answer && !wr_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_answer && !wr_ready) begin
      hold_dst_q     <= rx_dst_q;
      hold_byte_en_q <= rx_byte_en;
      hold_data_q    <= rsp.data;
    end
  end

  assign wr_valid   = hold_valid_q || rx_answer;
  assign wr_dst     = hold_valid_q ? hold_dst_q : rx_dst_q;
  assign wr_byte_en = hold_valid_q ? hold_byte_en_q : rx_byte_en;
  assign wr_data    = hold_valid_q ? hold_data_q : rsp.data;

  // Oldest command not yet at the port, for the age guard
  assign oldest_valid = head_valid;
  assign oldest_seq = head.seq;

  assign busy = head_valid || rx_open_q || hold_valid_q;

endmodule
