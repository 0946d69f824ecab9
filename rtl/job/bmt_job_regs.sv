// Job DMA registers

module bmt_job_regs
  import bmt_pkg::*;
  import bmt_host_pkg::*;
  import bmt_job_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       core_rst_n,

  // Host register access
  input  logic                       host_job_reg_wr_valid,
  input  logic [JOB_REG_IDX_W-1:0]   host_job_reg_wr_index,
  input  logic [HOST_DATA_W-1:0]     host_job_reg_wr_data,
  input  logic [HOST_DATA_W/8-1:0]   host_job_reg_wr_strb,
  input  logic [JOB_REG_IDX_W-1:0]   host_job_reg_rd_index,
  output logic [HOST_DATA_W-1:0]     job_host_reg_rd_data,

  // Ring settings
  output logic [JOB_BEAT_ADDR_W-1:0] regs_all_jq_base,
  output logic [JOB_SIZE_W-1:0]      regs_all_jq_size,
  output logic [JOB_IDX_W-1:0]       regs_fetch_jq_prod,
  output logic                       regs_fetch_enable,
  output logic [JOB_BEAT_ADDR_W-1:0] regs_all_cq_base,
  output logic [JOB_SIZE_W-1:0]      regs_all_cq_size,
  output logic [JOB_IDX_W-1:0]       regs_result_cq_head,

  // State of the units
  input  logic [JOB_IDX_W-1:0]       fetch_regs_jq_cons,
  input  logic [JOB_IDX_W-1:0]       result_regs_cq_tail,
  input  logic                       all_regs_busy,
  input  logic [JST_NUM-1:0]         all_regs_sticky_set,
  output logic                       job_host_err
);

  logic [JOB_BEAT_ADDR_W-1:0] jq_base_q;
  logic [JOB_SIZE_W-1:0]      jq_size_q;
  logic [JOB_BEAT_ADDR_W-1:0] cq_base_q;
  logic [JOB_SIZE_W-1:0]      cq_size_q;
  logic [JOB_IDX_W-1:0]       jq_prod_q;
  logic [JOB_IDX_W-1:0]       cq_head_q;
  logic                       enable_q;
  logic [JST_NUM-1:0]         sticky_q;
  logic                       err_q;
  logic [HOST_DATA_W-1:0]     wr_mask;
  logic [HOST_DATA_W-1:0]     rd_value [JOB_NUM_REGS];
  logic [JST_NUM-1:0]         sticky_clear;
  job_reg_e                   wr_index;

  assign wr_index = job_reg_e'(host_job_reg_wr_index);
  assign wr_mask = host_strb_mask(host_job_reg_wr_strb);

  function automatic logic [HOST_DATA_W-1:0] merge(input logic [HOST_DATA_W-1:0] old_value,
                                                   input logic [HOST_DATA_W-1:0] new_value,
                                                   input logic [HOST_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Ring bases and sizes, kept through the core reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jq_base_q <= '0;
      jq_size_q <= '0;
      cq_base_q <= '0;
      cq_size_q <= '0;
    end else if (host_job_reg_wr_valid) begin
      case (wr_index)
        JREG_JQ_BASE: begin
          jq_base_q <= merge({jq_base_q, 6'd0}, host_job_reg_wr_data,
                             wr_mask) [HOST_DATA_W-1:JOB_BEAT_SHIFT];
        end
        JREG_JQ_SIZE: begin
          jq_size_q <= merge({60'd0, jq_size_q}, host_job_reg_wr_data, wr_mask) [JOB_SIZE_W-1:0];
        end
        JREG_CQ_BASE: begin
          cq_base_q <= merge({cq_base_q, 6'd0}, host_job_reg_wr_data,
                             wr_mask) [HOST_DATA_W-1:JOB_BEAT_SHIFT];
        end
        JREG_CQ_SIZE: begin
          cq_size_q <= merge({60'd0, cq_size_q}, host_job_reg_wr_data, wr_mask) [JOB_SIZE_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  // Indices and enable, cleared by the core reset
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      jq_prod_q <= '0;
      cq_head_q <= '0;
      enable_q <= 1'b0;
    end else if (host_job_reg_wr_valid) begin
      case (wr_index)
        JREG_JQ_PROD: begin
          jq_prod_q <= merge({48'd0, jq_prod_q}, host_job_reg_wr_data, wr_mask) [JOB_IDX_W-1:0];
        end
        JREG_CQ_HEAD: begin
          cq_head_q <= merge({48'd0, cq_head_q}, host_job_reg_wr_data, wr_mask) [JOB_IDX_W-1:0];
        end
        JREG_JOB_CTRL: begin
          if (host_job_reg_wr_strb[0]) begin
            enable_q <= host_job_reg_wr_data[0];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Sticky error bits, a set wins over a clear
  assign sticky_clear = (host_job_reg_wr_valid && (wr_index == JREG_JOB_STATUS)
                         && host_job_reg_wr_strb[0]) ? host_job_reg_wr_data[JST_NUM-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q <= '0;
      err_q <= 1'b0;
    end else begin
      sticky_q <= (sticky_q & ~sticky_clear) | all_regs_sticky_set;
      err_q <= |all_regs_sticky_set;
    end
  end

  assign job_host_err = err_q;

  // Select the register read
  always_comb begin
    for (int r = 0; r < JOB_NUM_REGS; r++) begin
      rd_value[r] = '0;
    end
    rd_value[JREG_JQ_BASE] = {jq_base_q, 6'd0};
    rd_value[JREG_JQ_SIZE][JOB_SIZE_W-1:0] = jq_size_q;
    rd_value[JREG_JQ_PROD][JOB_IDX_W-1:0] = jq_prod_q;
    rd_value[JREG_JQ_CONS][JOB_IDX_W-1:0] = fetch_regs_jq_cons;
    rd_value[JREG_CQ_BASE] = {cq_base_q, 6'd0};
    rd_value[JREG_CQ_SIZE][JOB_SIZE_W-1:0] = cq_size_q;
    rd_value[JREG_CQ_HEAD][JOB_IDX_W-1:0] = cq_head_q;
    rd_value[JREG_CQ_TAIL][JOB_IDX_W-1:0] = result_regs_cq_tail;
    rd_value[JREG_JOB_CTRL][0] = enable_q;
    rd_value[JREG_JOB_STATUS][JST_NUM-1:0] = sticky_q;
    rd_value[JREG_JOB_STATUS][JST_BUSY] = all_regs_busy;
  end

  assign job_host_reg_rd_data = rd_value[host_job_reg_rd_index];

  assign regs_all_jq_base = jq_base_q;
  assign regs_all_jq_size = jq_size_q;
  assign regs_fetch_jq_prod = jq_prod_q;
  assign regs_fetch_enable = enable_q;
  assign regs_all_cq_base = cq_base_q;
  assign regs_all_cq_size = cq_size_q;
  assign regs_result_cq_head = cq_head_q;

endmodule
