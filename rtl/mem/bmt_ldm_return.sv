// Read return network and responses

module bmt_ldm_return
  import bmt_pkg::*;
  import bmt_ldm_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Grants and completions from the window
  input logic      [WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]           window_return_block_cap,
  input logic      [  LANE_SLOTS-1:0][LANE_ACCESSES-1:0]           window_return_lane_cap,
  input logic      [  LANE_SLOTS-1:0][LANE_ACCESSES-1:0][SB_W-1:0] window_return_lane_sb,
  input logic      [WINDOW_SLOTS-1:0]                              window_return_done,
  input ldm_meta_t [WINDOW_SLOTS-1:0]                              window_return_meta,

  // Sub-bank read data, three cycles after the grant
  input logic [DMEM_SUBBANKS-1:0][LANE_W-1:0] ram_return_rdata,

  output ldm_rsp_t [LDM_NUM_REQ-1:0] ldm_all_rsp,
  output logic                       return_busy
);

  localparam int unsigned STREAM_BYTES = BLOCK_WORDS * WORD_BYTES;
  localparam int unsigned CAP_STAGES = 3;
  localparam int unsigned DONE_STAGES = 4;

  // Capture pipeline
  logic      [  CAP_STAGES-1:0][  WINDOW_SLOTS-1:0][DMEM_SUBBANKS-1:0]           block_cap_q;
  logic      [  CAP_STAGES-1:0][    LANE_SLOTS-1:0][LANE_ACCESSES-1:0]           lane_cap_q;
  logic      [  CAP_STAGES-1:0][    LANE_SLOTS-1:0][LANE_ACCESSES-1:0][SB_W-1:0] lane_sb_q;
  logic      [WINDOW_SLOTS-1:0][ DMEM_SUBBANKS-1:0][       LANE_W-1:0]           buffer_q;

  // Completion pipeline
  logic      [ DONE_STAGES-1:0][  WINDOW_SLOTS-1:0]                              done_q;
  ldm_meta_t [ DONE_STAGES-1:0][  WINDOW_SLOTS-1:0]                              meta_q;

  // Response assembly
  logic      [ LDM_NUM_REQ-1:0]                                                  req_send;
  logic      [ LDM_NUM_REQ-1:0][ WINDOW_SLOT_W-1:0]                              req_slot;
  ldm_meta_t [ LDM_NUM_REQ-1:0]                                                  req_meta;
  logic      [ LDM_NUM_REQ-1:0][ DMEM_SUBBANKS-1:0][       LANE_W-1:0]           req_words;
  logic      [ LDM_NUM_REQ-1:0][ DMEM_SUBBANKS-1:0][       LANE_W-1:0]           req_rotated;
  logic      [ LDM_NUM_REQ-1:0]                                                  rsp_valid_q;
  logic      [ LDM_NUM_REQ-1:0][     LDM_TAG_W-1:0]                              rsp_tag_q;
  logic      [ LDM_NUM_REQ-1:0][          VLEN-1:0]                              rsp_rdata_q;
  logic      [ LDM_NUM_REQ-1:0][STREAM_BYTES*8-1:0]                              req_stream;
  logic      [ LDM_NUM_REQ-1:0][          VLEN-1:0]                              req_block;
  logic      [ LDM_NUM_REQ-1:0][          VLEN-1:0]                              req_rdata;
  logic      [ LDM_NUM_REQ-1:0][          VLEN-1:0]                              req_byte_mask;
  logic      [ LDM_NUM_REQ-1:0][          VLEN-1:0]                              req_fields;
  logic      [ LDM_NUM_REQ-1:0][        LANE_W-1:0]                              req_width_ones;
  logic      [ LDM_NUM_REQ-1:0][     NUM_LANES-1:0][      2*LANE_W-1:0]          req_pair;

  // Delay grants to the cycle their data arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_cap_q <= '0;
      lane_cap_q  <= '0;
    end else begin
      block_cap_q <= {block_cap_q[CAP_STAGES-2:0], window_return_block_cap};
      lane_cap_q  <= {lane_cap_q[CAP_STAGES-2:0], window_return_lane_cap};
    end
  end

  always_ff @(posedge clk) begin
    lane_sb_q <= {lane_sb_q[CAP_STAGES-2:0], window_return_lane_sb};
  end

  // Capture returning words; block words by sub-bank, lane words by lane
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
      for (int unsigned sb = 0; sb < DMEM_SUBBANKS; sb++) begin
        if (block_cap_q[CAP_STAGES-1][slot][sb]) begin
          buffer_q[slot][sb] <= ram_return_rdata[sb];
        end
      end
    end
    for (int unsigned slot = 0; slot < LANE_SLOTS; slot++) begin
      for (int unsigned access = 0; access < LANE_ACCESSES; access ++) begin
        if (lane_cap_q[CAP_STAGES-1][slot][access]) begin
          buffer_q[slot][access] <= ram_return_rdata[lane_sb_q[CAP_STAGES-1][slot][access]];
        end
      end
    end
  end

  // Follow completions until every word is in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      done_q <= {done_q[DONE_STAGES-2:0], window_return_done};
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
      if (window_return_done[slot]) begin
        meta_q[0][slot] <= window_return_meta[slot];
      end
      for (int unsigned stage = 1; stage < DONE_STAGES; stage++) begin
        if (done_q[stage-1][slot]) begin
          meta_q[stage][slot] <= meta_q[stage-1][slot];
        end
      end
    end
  end

  // Send the finished slot of each requester; the window retires at most one per cycle
  always_comb begin
    req_send = '0;
    req_slot = '0;
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      for (int unsigned index = 0; index < REQ_NUM_SLOTS[req]; index++) begin
        if (done_q[DONE_STAGES-1][REQ_FIRST_SLOT[req]+index]) begin
          req_send[req] = 1'b1;
          req_slot[req] = WINDOW_SLOT_W'(REQ_FIRST_SLOT[req] + index);
        end
      end
    end
  end

  // Select the slot of each requester
  always_comb begin
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      req_meta[req]  = meta_q[DONE_STAGES-1][REQ_FIRST_SLOT[req]];
      req_words[req] = buffer_q[REQ_FIRST_SLOT[req]];
      for (int unsigned index = 1; index < REQ_NUM_SLOTS[req]; index++) begin
        if (req_slot[req] == WINDOW_SLOT_W'(REQ_FIRST_SLOT[req] + index)) begin
          req_meta[req]  = meta_q[DONE_STAGES-1][REQ_FIRST_SLOT[req]+index];
          req_words[req] = buffer_q[REQ_FIRST_SLOT[req]+index];
        end
      end
    end
  end

  // Rotate block words back to address order and drop the byte offset
  always_comb begin
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      req_rotated[req] = rotate_data_down(req_words[req], req_meta[req].rotate);
      for (int unsigned word = 0; word < BLOCK_WORDS; word++) begin
        req_stream[req][word*LANE_W+:LANE_W] = req_rotated[req][word];
      end
      req_block[req] = VLEN'(req_stream[req] >> (8 * req_meta[req].offset));
    end
  end

  // Align each extracted field from its lane's two words in network order
  always_comb begin
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      req_width_ones[req] = (req_meta[req].width >= FIELD_WIDTH_W'(LANE_W)) ? '1
          : ~({LANE_W{1'b1}} << req_meta[req].width);
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        req_pair[req][lane] = {swap_bytes(req_words[req][lane]), swap_bytes(req_words[req][NUM_LANES+lane])}
            >> req_meta[req].shift[lane];
        req_fields[req][lane*LANE_W+:LANE_W] = req_pair[req][lane][LANE_W-1:0] & req_width_ones[req];
      end
    end
  end

  // Clear bytes that were not read
  always_comb begin
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      for (int unsigned byte_index = 0; byte_index < VBYTES; byte_index++) begin
        req_byte_mask[req][byte_index*8+:8] = {8{req_meta[req].rsp_mask[byte_index]}};
      end
      if (req_meta[req].field) begin
        req_rdata[req] = req_fields[req] & req_byte_mask[req];
      end else if (req_meta[req].kind == LDM_LANES) begin
        req_rdata[req] = req_words[req][NUM_LANES-1:0] & req_byte_mask[req];
      end else begin
        req_rdata[req] = req_block[req] & req_byte_mask[req];
      end
    end
  end

  // Register the responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= req_send;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      if (req_send[req]) begin
        rsp_tag_q[req]   <= req_meta[req].tag;
        rsp_rdata_q[req] <= req_rdata[req];
      end
    end
  end

  always_comb begin
    for (int unsigned req = 0; req < LDM_NUM_REQ; req++) begin
      ldm_all_rsp[req].valid = rsp_valid_q[req];
      ldm_all_rsp[req].tag   = rsp_tag_q[req];
      ldm_all_rsp[req].rdata = rsp_rdata_q[req];
    end
  end

  assign return_busy = |done_q;

endmodule
