// Host doorbells and register read mux

module bmt_host_regs
  import bmt_pkg::*;
  import bmt_host_pkg::*;
#(
  parameter int unsigned DMEM_BYTES = 262144,
  parameter bit          LOOKASIDE  = 1'b0
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // Register writes
  input  logic                   awr_all_wr_valid,
  input  host_reg_e              awr_all_wr_index,
  input  logic [HOST_DATA_W-1:0] awr_all_wr_data,
  input  logic [HOST_STRB_W-1:0] awr_all_wr_strb,

  // Register reads
  input  host_reg_e              ard_regs_rd_index,
  output logic [HOST_DATA_W-1:0] regs_ard_rd_data,

  // Values held elsewhere
  input  logic [HOST_DATA_W-1:0] runctl_regs_status,
  input  logic [HOST_DATA_W-1:0] runctl_regs_pc,
  input  logic [HOST_DATA_W-1:0] runctl_regs_fault,
  input  logic [HOST_DATA_W-1:0] runctl_regs_bp0,
  input  logic [HOST_DATA_W-1:0] runctl_regs_bp1,
  input  logic [HOST_DATA_W-1:0] runctl_regs_irq_enable,
  input  logic [HOST_DATA_W-1:0] runctl_regs_irq_status,
  input  logic [HOST_DATA_W-1:0] runctl_regs_dbg_sel,
  input  host_ptr_t              awr_regs_wptr,
  input  host_ptr_t              rbuf_regs_rptr,
  input  logic [HOST_DATA_W-1:0] periph_host_reg_rd_data,

  // Doorbells
  input  db_update_t             pipe_host_db_set,
  input  db_update_t             pipe_host_db_clr,
  output logic [XLEN-1:0]        host_pipe_db_h2c,
  output logic                   regs_runctl_db_pending
);

  localparam logic [7:0] DMEM_LOG2 = 8'($clog2(DMEM_BYTES));

  logic [XLEN-1:0]        db_h2c_q;
  logic [XLEN-1:0]        db_c2h_q;
  logic [HOST_DATA_W-1:0] strb_bits;
  logic [XLEN-1:0]        wr_mask;
  logic [XLEN-1:0]        h2c_set;
  logic [XLEN-1:0]        h2c_clear;
  logic [XLEN-1:0]        c2h_set;
  logic [XLEN-1:0]        c2h_clear;
  logic [HOST_DATA_W-1:0] id_value;
  logic                   regs_unused;

  // Doorbell bits written with one; a set wins over a clear in the same cycle
  assign strb_bits = host_strb_mask(awr_all_wr_strb);
  assign wr_mask = awr_all_wr_data[XLEN-1:0] & strb_bits[XLEN-1:0];
  assign h2c_set = (awr_all_wr_valid && (awr_all_wr_index == HREG_DB_H2C)) ? wr_mask : '0;
  assign h2c_clear = pipe_host_db_clr.valid ? pipe_host_db_clr.bits : '0;
  assign c2h_set = pipe_host_db_set.valid ? pipe_host_db_set.bits : '0;
  assign c2h_clear = (awr_all_wr_valid && (awr_all_wr_index == HREG_DB_C2H)) ? wr_mask : '0;

  assign regs_unused = ^{awr_all_wr_data[HOST_DATA_W-1:XLEN], strb_bits[HOST_DATA_W-1:XLEN]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_h2c_q <= '0;
      db_c2h_q <= '0;
    end else begin
      db_h2c_q <= (db_h2c_q & ~h2c_clear) | h2c_set;
      db_c2h_q <= (db_c2h_q & ~c2h_clear) | c2h_set;
    end
  end

  assign host_pipe_db_h2c = db_h2c_q;
  assign regs_runctl_db_pending = db_c2h_q != '0;

  // Build the ID word
  always_comb begin
    id_value = '0;
    id_value[31:0] = ID_MAGIC;
    id_value[ID_LOOKASIDE_BIT] = LOOKASIDE;
    id_value[ID_DMEM_LOG2_LSB+:8] = DMEM_LOG2;
  end

  // Select the register read
  always_comb begin
    regs_ard_rd_data = '0;
    case (ard_regs_rd_index)
      HREG_ID:         regs_ard_rd_data = id_value;
      HREG_STATUS:     regs_ard_rd_data = runctl_regs_status;
      HREG_PC:         regs_ard_rd_data = runctl_regs_pc;
      HREG_FAULT:      regs_ard_rd_data = runctl_regs_fault;
      HREG_BP0:        regs_ard_rd_data = runctl_regs_bp0;
      HREG_BP1:        regs_ard_rd_data = runctl_regs_bp1;
      HREG_IRQ_ENABLE: regs_ard_rd_data = runctl_regs_irq_enable;
      HREG_IRQ_STATUS: regs_ard_rd_data = runctl_regs_irq_status;
      HREG_DB_H2C:     regs_ard_rd_data[XLEN-1:0] = db_h2c_q;
      HREG_DB_C2H:     regs_ard_rd_data[XLEN-1:0] = db_c2h_q;
      HREG_WPTR:       regs_ard_rd_data[PTR_IMEM_BIT:0] = awr_regs_wptr;
      HREG_RPTR:       regs_ard_rd_data[PTR_IMEM_BIT:0] = rbuf_regs_rptr;
      HREG_DBG_SEL:    regs_ard_rd_data = runctl_regs_dbg_sel;
      default:         regs_ard_rd_data = ard_regs_rd_index[4] ? periph_host_reg_rd_data : '0;
    endcase
  end

endmodule
