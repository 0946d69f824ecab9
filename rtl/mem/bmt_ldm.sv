// Local data memory with its bank arbiter

module bmt_ldm
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144
) (
  input  logic                            clk,
  input  logic                            rst_n,

  input  logic [LDM_NUM_REQ-1:0]          all_ldm_req_valid,
  output logic [LDM_NUM_REQ-1:0]          ldm_all_req_ready,
  input  ldm_req_t [LDM_NUM_REQ-1:0]      all_ldm_req,
  output ldm_rsp_t [LDM_NUM_REQ-1:0]      ldm_all_rsp,

  // Ingress ring writes, outside the window and never refused
  input  logic                            periph_ldm_ing_valid,
  input  logic [DMEM_ADDR_W-1:0]          periph_ldm_ing_addr,
  input  logic [VBYTES-1:0]               periph_ldm_ing_strb,
  input  logic [VLEN-1:0]                 periph_ldm_ing_data,

  output logic                            ldm_busy
);

  localparam int unsigned SB_DEPTH = DMEM_BYTES / (DMEM_SUBBANKS * WORD_BYTES);
  localparam int unsigned SB_ROW_W = $clog2(SB_DEPTH);

  // Decoded requests
  ldm_entry_t  [  LDM_NUM_REQ-1:0]                              decode_window_entry;

  // Ingress in sub-bank order
  logic        [  DMEM_WORD_W-1:0]                              ing_word;
  logic                                                         ing_offset_unused;
  ldm_word_t   [DMEM_SUBBANKS-1:0]                              ing_strb_words;
  logic        [DMEM_SUBBANKS-1:0]                              ing_take;
  logic        [DMEM_SUBBANKS-1:0]                              ing_window_take_q;
  logic        [  DMEM_WORD_W-1:0]                              ing_word_q;
  logic        [       VBYTES-1:0]                              ing_strb_q;
  logic        [         VLEN-1:0]                              ing_data_q;
  ldm_word_t   [DMEM_SUBBANKS-1:0]                              ing_grant_words;
  ldm_word_t   [DMEM_SUBBANKS-1:0]                              ing_issue_words_q;

  // Window to the issue stage, sub-banks and return network
  ldm_grant_t  [DMEM_SUBBANKS-1:0]                              window_issue_grant_q;
  ldm_word_t   [ WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]           window_issue_words;
  logic        [ WINDOW_SLOTS-1:0]                              window_issue_write;
  ldm_word_t   [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0]           window_issue_lane_words;
  logic        [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0][LANE_W-1:0] window_issue_merge_bits;
  logic        [DMEM_SUBBANKS-1:0]                              issue_ram_en_q;
  ldm_sb_req_t [DMEM_SUBBANKS-1:0]                              issue_ram_word_q;
  logic        [ WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]           window_return_block_cap;
  logic        [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0]           window_return_lane_cap;
  logic        [   LANE_SLOTS-1:0][LANE_ACCESSES-1:0][SB_W-1:0] window_return_lane_sb;
  logic        [ WINDOW_SLOTS-1:0]                              window_return_done;
  ldm_meta_t   [ WINDOW_SLOTS-1:0]                              window_return_meta;
  logic        [ WINDOW_SLOTS-1:0]                              window_slot_valid_q;
  logic        [DMEM_SUBBANKS-1:0][       LANE_W-1:0]           ram_return_rdata;
  logic                                                         return_busy;
  logic                                                         ram_busy;

  // Decode each requester ahead of the window
  for (genvar req = 0; req < LDM_NUM_REQ; req++) begin : g_decode
    bmt_ldm_decode #(
      .LANES(REQ_FIRST_SLOT[req] < LANE_SLOTS)
    ) u_decode (
      .req  (all_ldm_req[req]),
      .entry(decode_window_entry[req])
    );
  end

  // Find the sub-banks of an ingress write from its strobes
  assign ing_word = periph_ldm_ing_addr[DMEM_ADDR_W-1:2];
  assign ing_offset_unused = ^periph_ldm_ing_addr[1:0];
  assign ing_strb_words = place_words('0, {{WORD_BYTES{1'b0}}, periph_ldm_ing_strb}, ing_word);

  always_comb begin
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      ing_take[sb] = periph_ldm_ing_valid && (|ing_strb_words[sb].be);
    end
  end

  // Register ingress; it takes its sub-banks in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_window_take_q <= '0;
    end else begin
      ing_window_take_q <= ing_take;
    end
  end

  always_ff @(posedge clk) begin
    if (periph_ldm_ing_valid) begin
      ing_word_q <= ing_word;
      ing_strb_q <= periph_ldm_ing_strb;
      ing_data_q <= periph_ldm_ing_data;
    end
  end

  // Place the granted ingress words and hold them for the issue stage
  assign ing_grant_words = place_words(
      {{LANE_W{1'b0}}, ing_data_q}, {{WORD_BYTES{1'b0}}, ing_strb_q}, ing_word_q
  );

  always_ff @(posedge clk) begin
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      if (ing_window_take_q[sb]) begin
        ing_issue_words_q[sb] <= ing_grant_words[sb];
      end
    end
  end

  bmt_ldm_window u_window (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .all_window_valid       (all_ldm_req_valid),
    .window_all_ready       (ldm_all_req_ready),
    .decode_window_entry    (decode_window_entry),
    .ingress_window_take    (ing_window_take_q),
    .window_issue_grant_q   (window_issue_grant_q),
    .window_issue_words     (window_issue_words),
    .window_issue_write     (window_issue_write),
    .window_issue_lane_words(window_issue_lane_words),
    .window_issue_merge_bits(window_issue_merge_bits),
    .window_return_block_cap(window_return_block_cap),
    .window_return_lane_cap (window_return_lane_cap),
    .window_return_lane_sb  (window_return_lane_sb),
    .window_return_done     (window_return_done),
    .window_return_meta     (window_return_meta),
    .window_slot_valid_q    (window_slot_valid_q)
  );

  bmt_ldm_issue u_issue (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .window_issue_grant_q   (window_issue_grant_q),
    .window_issue_words     (window_issue_words),
    .window_issue_write     (window_issue_write),
    .window_issue_lane_words(window_issue_lane_words),
    .window_issue_merge_bits(window_issue_merge_bits),
    .ingress_issue_words_q  (ing_issue_words_q),
    .ram_issue_rdata        (ram_return_rdata),
    .issue_ram_en_q         (issue_ram_en_q),
    .issue_ram_word_q       (issue_ram_word_q)
  );

  // Sub-bank RAMs
  for (genvar sb = 0; sb < DMEM_SUBBANKS; sb++) begin : g_subbank
    bmt_ram_sp #(
      .DEPTH (SB_DEPTH),
      .WIDTH (LANE_W),
      .BYTE_W(8)
    ) u_ram (
      .clk  (clk),
      .en   (issue_ram_en_q[sb]),
      .we   (issue_ram_word_q[sb].we),
      .addr (issue_ram_word_q[sb].row[SB_ROW_W-1:0]),
      .be   (issue_ram_word_q[sb].be),
      .wdata(issue_ram_word_q[sb].wdata),
      .rdata(ram_return_rdata[sb])
    );
  end

  bmt_ldm_return u_return (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .window_return_block_cap(window_return_block_cap),
    .window_return_lane_cap (window_return_lane_cap),
    .window_return_lane_sb  (window_return_lane_sb),
    .window_return_done     (window_return_done),
    .window_return_meta     (window_return_meta),
    .ram_return_rdata       (ram_return_rdata),
    .ldm_all_rsp            (ldm_all_rsp),
    .return_busy            (return_busy)
  );

  // Busy while any request or write is in flight
  always_comb begin
    ram_busy = (|ing_window_take_q) || (|issue_ram_en_q);
    for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
      ram_busy |= window_issue_grant_q[sb].en;
    end
  end

  assign ldm_busy = (|window_slot_valid_q) || return_busy || ram_busy;

endmodule
