// Vector and mask register files

module bmt_vrf
  import bmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Six vector reads: slot 1 (0, 1), slot 2 (2, 3), slot 3 (4, 5)
  input  logic [5:0][VREG_IDX_W-1:0] pipe_vrf_rd_idx,
  output logic [5:0][      VLEN-1:0] vrf_all_rd_data,

  // Six mask reads: slot 0, slot 1, slot 2 mk, ma, mb, slot 3
  input  logic [5:0][MREG_IDX_W-1:0] pipe_vrf_mrd_idx,
  output logic [5:0][    VBYTES-1:0] vrf_pipe_mrd_data,

  input vreg_wr_t lsu_vrf_wr,
  input vreg_wr_t valu_vrf_wr,
  input vreg_wr_t ccu_vrf_wr,
  input mreg_wr_t valu_vrf_mwr,

  input  dbg_req_t        pipe_vrf_dbg,
  output logic     [63:0] vrf_pipe_dbg_rdata
);

  localparam int unsigned LANE_BYTES = LANE_W / 8;
  localparam int unsigned NUM_RD_PORTS = 6;
  localparam int unsigned BANK_RD = NUM_RD_PORTS + 1;
  localparam int unsigned BANK_WR = 4;
  localparam int unsigned DBG_RD_PORT = NUM_RD_PORTS;
  localparam int unsigned WR_LSU = 0;
  localparam int unsigned WR_VALU = 1;
  localparam int unsigned WR_CCU = 2;
  localparam int unsigned WR_DBG = 3;
  localparam int unsigned DBG_W = 64;
  localparam int unsigned DBG_WORDS = VLEN / DBG_W;
  localparam int unsigned LANES_PER_DBG_WORD = DBG_W / LANE_W;

  logic                              dbg_vector_wr;
  logic                              dbg_mask_wr;
  logic [MREG_IDX_W-1:0]             dbg_mask_idx;
  logic [ NUM_LANES-1:0][LANE_W-1:0] lane_dbg_rdata;
  logic [ DBG_WORDS-1:0][ DBG_W-1:0] dbg_vector_words;

  // Decode debug writes
  assign dbg_vector_wr = pipe_vrf_dbg.valid && pipe_vrf_dbg.write && (pipe_vrf_dbg.cls == DBG_VECTOR);
  assign dbg_mask_wr   = pipe_vrf_dbg.valid && pipe_vrf_dbg.write && (pipe_vrf_dbg.cls == DBG_MASK);
  assign dbg_mask_idx  = pipe_vrf_dbg.idx[MREG_IDX_W-1:0];

  // Build the lane banks
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [BANK_RD-1:0][VREG_IDX_W-1:0] bank_rd_idx;
    logic [BANK_RD-1:0][    LANE_W-1:0] bank_rd_data;
    logic [BANK_WR-1:0]                 bank_wr_valid;
    logic [BANK_WR-1:0][VREG_IDX_W-1:0] bank_wr_idx;
    logic [BANK_WR-1:0][LANE_BYTES-1:0] bank_wr_byte_en;
    logic [BANK_WR-1:0][    LANE_W-1:0] bank_wr_data;

    // Route read ports
    for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_rd
      assign bank_rd_idx[p]                          = pipe_vrf_rd_idx[p];
      assign vrf_all_rd_data[p][LANE_W*lane+:LANE_W] = bank_rd_data[p];
    end
    assign bank_rd_idx[DBG_RD_PORT] = pipe_vrf_dbg.idx;
    assign lane_dbg_rdata[lane]     = bank_rd_data[DBG_RD_PORT];

    // Route write ports
    always_comb begin
      bank_wr_valid[WR_LSU]    = lsu_vrf_wr.valid;
      bank_wr_idx[WR_LSU]      = lsu_vrf_wr.idx;
      bank_wr_byte_en[WR_LSU]  = lsu_vrf_wr.byte_en[LANE_BYTES*lane+:LANE_BYTES];
      bank_wr_data[WR_LSU]     = lsu_vrf_wr.data[LANE_W*lane+:LANE_W];

      bank_wr_valid[WR_VALU]   = valu_vrf_wr.valid;
      bank_wr_idx[WR_VALU]     = valu_vrf_wr.idx;
      bank_wr_byte_en[WR_VALU] = valu_vrf_wr.byte_en[LANE_BYTES*lane+:LANE_BYTES];
      bank_wr_data[WR_VALU]    = valu_vrf_wr.data[LANE_W*lane+:LANE_W];

      bank_wr_valid[WR_CCU]    = ccu_vrf_wr.valid;
      bank_wr_idx[WR_CCU]      = ccu_vrf_wr.idx;
      bank_wr_byte_en[WR_CCU]  = ccu_vrf_wr.byte_en[LANE_BYTES*lane+:LANE_BYTES];
      bank_wr_data[WR_CCU]     = ccu_vrf_wr.data[LANE_W*lane+:LANE_W];

      bank_wr_valid[WR_DBG]    = dbg_vector_wr && (pipe_vrf_dbg.word == 3'(lane / LANES_PER_DBG_WORD));
      bank_wr_idx[WR_DBG]      = pipe_vrf_dbg.idx;
      bank_wr_byte_en[WR_DBG]  = '1;
      bank_wr_data[WR_DBG]     = pipe_vrf_dbg.wdata[LANE_W*(lane%LANES_PER_DBG_WORD)+:LANE_W];
    end

    bmt_vrf_bank #(
      .NUM_RD(BANK_RD),
      .NUM_WR(BANK_WR)
    ) u_bank (
      .clk       (clk),
      .rd_idx    (bank_rd_idx),
      .rd_data   (bank_rd_data),
      .wr_valid  (bank_wr_valid),
      .wr_idx    (bank_wr_idx),
      .wr_byte_en(bank_wr_byte_en),
      .wr_data   (bank_wr_data)
    );
  end

  // Group debug lanes into words
  assign dbg_vector_words = lane_dbg_rdata;

  // Hold the mask registers
  // m0 has no storage: it reads as all ones and its writes are dropped.
  logic [NUM_MREGS-1:1][VBYTES-1:0] mreg;
  logic [NUM_MREGS-1:1]             mreg_we;
  logic [NUM_MREGS-1:1][VBYTES-1:0] mreg_wdata;
  logic [NUM_MREGS-1:0][VBYTES-1:0] mreg_value;

  // Merge mask writes
  always_comb begin
    for (int unsigned m = 1; m < NUM_MREGS; m++) begin
      mreg_we[m]    = 1'b0;
      mreg_wdata[m] = mreg[m];
      if (valu_vrf_mwr.valid && (valu_vrf_mwr.idx == MREG_IDX_W'(m))) begin
        mreg_we[m]    = 1'b1;
        mreg_wdata[m] = (mreg[m] & ~valu_vrf_mwr.bit_en) | (valu_vrf_mwr.data & valu_vrf_mwr.bit_en);
      end
      if (dbg_mask_wr && (dbg_mask_idx == MREG_IDX_W'(m))) begin
        mreg_we[m]    = 1'b1;
        mreg_wdata[m] = pipe_vrf_dbg.wdata;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mreg <= '0;
    end else begin
      for (int unsigned m = 1; m < NUM_MREGS; m++) begin
        if (mreg_we[m]) begin
          mreg[m] <= mreg_wdata[m];
        end
      end
    end
  end

  // Read the mask registers
  always_comb begin
    mreg_value[0] = '1;
    for (int unsigned m = 1; m < NUM_MREGS; m++) begin
      mreg_value[m] = mreg[m];
    end
    for (int unsigned p = 0; p < NUM_RD_PORTS; p++) begin
      vrf_pipe_mrd_data[p] = mreg_value[pipe_vrf_mrd_idx[p]];
    end
  end

  // Select the debug read data
  always_comb begin
    case (pipe_vrf_dbg.cls)
      DBG_VECTOR: vrf_pipe_dbg_rdata = dbg_vector_words[pipe_vrf_dbg.word];
      DBG_MASK:   vrf_pipe_dbg_rdata = mreg_value[dbg_mask_idx];
      default:    vrf_pipe_dbg_rdata = '0;
    endcase
  end

endmodule
