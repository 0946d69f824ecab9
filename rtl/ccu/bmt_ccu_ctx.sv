// CRC context registers and their use counts

module bmt_ccu_ctx
  import bmt_pkg::*;
  import bmt_ccu_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                     ex1_ctx_wr_valid,
  input logic [CCU_CTX_IDX_W-1:0] ex1_ctx_wr_idx,
  input logic [  CCU_FIELD_W-1:0] ex1_ctx_wr_field,
  input logic [    CCU_CRC_W-1:0] ex1_ctx_wr_data,

  input logic                     ex1_ctx_use_valid,
  input logic [CCU_CTX_IDX_W-1:0] ex1_ctx_use_idx,
  input logic                     ex1_ctx_inc_valid,
  input logic                     out_ctx_dec_valid,
  input logic [CCU_CTX_IDX_W-1:0] out_ctx_dec_idx,

  output ccu_config_t [NUM_CRC_CTX-1:0] ctx_all_config,
  output ccu_kset_t   [NUM_CRC_CTX-1:0] ctx_all_kset,
  output logic        [NUM_CRC_CTX-1:0] ctx_pipe_inuse,
  output logic        [NUM_CRC_CTX-1:0] ctx_pipe_wide
);

  localparam int unsigned NARROW_MAX = 32;

  logic [NUM_CRC_CTX-1:0][CCU_CTX_USE_W-1:0] use_count_q;

  for (genvar c = 0; c < NUM_CRC_CTX; c++) begin : g_ctx
    logic                 config_wr;
    logic [CCU_NUM_K-1:0] k_wr;
    logic                 use_inc;
    logic                 use_dec;

    assign config_wr = ex1_ctx_wr_valid && (ex1_ctx_wr_idx == CCU_CTX_IDX_W'(c))
                       && (ex1_ctx_wr_field == CCU_FIELD_CONFIG);

    // Store the configuration bits of field 0
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_all_config[c] <= '0;
      end else if (config_wr) begin
        ctx_all_config[c].width   <= ex1_ctx_wr_data[CCU_WIDTH_W-1:0];
        ctx_all_config[c].reflect <= ex1_ctx_wr_data[8];
      end
    end

    // Store K0 to K11 from fields 4 to 15
    for (genvar k = 0; k < CCU_NUM_K; k++) begin : g_k
      assign k_wr[k] = ex1_ctx_wr_valid && (ex1_ctx_wr_idx == CCU_CTX_IDX_W'(c))
                       && (ex1_ctx_wr_field == CCU_FIELD_W'(k + CCU_FIELD_K0));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_all_kset[c][k] <= '0;
        end else if (k_wr[k]) begin
          ctx_all_kset[c][k] <= ex1_ctx_wr_data;
        end
      end
    end

    // Count committed commands until their results are written
    assign use_inc = ex1_ctx_inc_valid && (ex1_ctx_use_idx == CCU_CTX_IDX_W'(c));
    assign use_dec = out_ctx_dec_valid && (out_ctx_dec_idx == CCU_CTX_IDX_W'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        use_count_q[c] <= '0;
      end else if (use_inc != use_dec) begin
        use_count_q[c] <= use_inc ? use_count_q[c] + 1'b1 : use_count_q[c] - 1'b1;
      end
    end

    // A command in EX1 counts before it commits
    assign ctx_pipe_inuse[c] = (use_count_q[c] != '0)
                               || (ex1_ctx_use_valid && (ex1_ctx_use_idx == CCU_CTX_IDX_W'(c)));
    assign ctx_pipe_wide[c] = ctx_all_config[c].width > CCU_WIDTH_W'(NARROW_MAX);
  end

endmodule
