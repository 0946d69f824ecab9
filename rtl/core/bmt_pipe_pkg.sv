// Pipeline types

package bmt_pipe_pkg;

  import bmt_pkg::*;

  localparam int unsigned NUM_SRD = 10;
  localparam int unsigned NUM_SWR = 5;
  localparam int unsigned NUM_VRD = 6;
  localparam int unsigned NUM_MRD = 6;
  localparam int unsigned LOOP_CNT_W = XLEN;
  localparam int unsigned LOOPI_CNT_W = 14;
  localparam logic [NUM_SREGS-1:0] SREG_ONE_HOT0 = 1;

  // Scalar read ports in ID
  localparam int unsigned SRD_S0_A = 0;
  localparam int unsigned SRD_S0_B = 1;
  localparam int unsigned SRD_S1_BASE = 2;
  localparam int unsigned SRD_S1_DATA = 3;
  localparam int unsigned SRD_S2 = 4;
  localparam int unsigned SRD_S3_A = 5;
  localparam int unsigned SRD_S3_B = 6;
  localparam int unsigned SRD_S3_C = 7;
  localparam int unsigned SRD_S1_HIGH = 8;
  localparam int unsigned SRD_S1_LEN = 9;

  // Scalar destinations of a bundle
  localparam int unsigned SWR_S0 = 0;
  localparam int unsigned SWR_S1 = 1;
  localparam int unsigned SWR_S2 = 2;
  localparam int unsigned SWR_S3 = 3;
  localparam int unsigned SWR_S3_HI = 4;
  localparam int unsigned SWR_SLOT[NUM_SWR] = '{0, 1, 2, 3, 3};

  // Mask read ports
  localparam int unsigned MRD_S0 = 0;
  localparam int unsigned MRD_S1 = 1;
  localparam int unsigned MRD_S2_K = 2;
  localparam int unsigned MRD_S2_A = 3;
  localparam int unsigned MRD_S2_B = 4;
  localparam int unsigned MRD_S3 = 5;

  // Slot-0 control class
  typedef enum logic [3:0] {
    CTL_NONE   = 4'd0,
    CTL_BCOND  = 4'd1,
    CTL_BMASK  = 4'd2,
    CTL_JUMP   = 4'd3,
    CTL_JR     = 4'd4,
    CTL_LOOP   = 4'd5,
    CTL_LOOPI  = 4'd6,
    CTL_LBRK   = 4'd7,
    CTL_HALT   = 4'd8,
    CTL_DIV    = 4'd9,
    CTL_DPOP   = 4'd10
  } ctl_e;

  // Slot-0 EX1 result source
  typedef enum logic [1:0] {
    RES_ALU   = 2'd0,
    RES_DBRD  = 2'd1,
    RES_NONE  = 2'd2
  } res_e;

  // Divergence stack
  localparam int unsigned DIV_DEPTH = 8;
  localparam int unsigned DIV_DEPTH_W = 4;
  localparam int unsigned DIV_DBG_DEPTH_IDX = 8;

  typedef struct packed {
    logic [PC_W-1:0]      join_pc;
    logic [NUM_LANES-1:0] restore;
    logic                 second;
    logic [PC_W-1:0]      second_pc;
    logic [NUM_LANES-1:0] second_mask;
  } div_entry_t;

  typedef div_entry_t [DIV_DEPTH-1:0] div_stack_t;

  typedef enum logic [2:0] {
    DIV_NONE   = 3'd0,
    DIV_PUSH   = 3'd1,
    DIV_PARK   = 3'd2,
    DIV_SWITCH = 3'd3,
    DIV_POP    = 3'd4
  } div_op_e;

  typedef struct packed {
    logic [PC_W-1:0]       start;
    logic [PC_W-1:0]       last;
    logic [LOOP_CNT_W-1:0] count;
  } loop_entry_t;

  typedef struct packed {
    logic [1:0]  depth;
    loop_entry_t inner;
    loop_entry_t outer;
  } loop_state_t;

  // Decoded bundle in ID
  typedef struct packed {
    logic [NUM_SLOTS-1:0]                   illegal;
    logic [NUM_SLOTS-1:0]                   active;
    logic [NUM_SRD-1:0]                     srd_used;
    logic [NUM_SRD-1:0]                     srd_bypass;
    logic [NUM_SRD-1:0][SREG_IDX_W-1:0]     srd_idx;
    logic [NUM_SWR-1:0]                     swr_used;
    logic [NUM_SWR-1:0][SREG_IDX_W-1:0]     swr_idx;
    logic [NUM_VRD-1:0]                     vrd_used;
    logic [NUM_VRD-1:0][VREG_IDX_W-1:0]     vrd_idx;
    logic [2:0]                             vwr_used;
    logic [2:0][VREG_IDX_W-1:0]             vwr_idx;
    logic [NUM_MRD-1:0]                     mrd_used;
    logic [NUM_MRD-1:0][MREG_IDX_W-1:0]     mrd_idx;
    logic                                   mwr_used;
    logic [MREG_IDX_W-1:0]                  mwr_idx;
    ctl_e                                   s0_ctl;
    logic [2:0]                             s0_cond;
    logic                                   s0_hint;
    logic [LOOPI_CNT_W-1:0]                 s0_loopi_count;
    alu_fn_e                                s0_fn;
    logic                                   s0_use_imm;
    logic [XLEN-1:0]                        s0_imm;
    logic                                   s0_zero_a;
    res_e                                   s0_res;
    logic                                   s0_jal;
    logic                                   s0_exget;
    logic                                   s0_exset;
    logic                                   s0_exsetr;
    logic                                   s0_dbset;
    logic                                   s0_dbclr;
    logic                                   s0_div_all;
    logic                                   s0_div_t_is_f;
    logic                                   s0_div_t_is_j;
    logic                                   s0_div_f_is_j;
    logic                                   s1_store;
    logic [XLEN-1:0]                        s1_offset;
    logic                                   s1_lanes;
    logic                                   s3_ccmd;
    logic                                   s3_cctx;
    logic                                   s3_vcupd;
    logic                                   s3_vguard;
    logic [1:0]                             s3_ctx;
    logic                                   s3_crc;
    logic                                   s3_both;
    logic                                   s1_dma;
    logic                                   s1_dmwait;
    logic [DMA_TAG_W-1:0]                   s1_tag;
  } id_dec_t;

  // Bundle held in EX1
  typedef struct packed {
    logic                          killed;
    logic [PC_W-1:0]               pc;
    logic [PC_W-1:0]               next_pc;
    logic [SEQ_W-1:0]              seq;
    logic                          step;
    logic                          halt;
    fault_t [NUM_SLOTS-1:0]        slot_fault;
    logic                          has_s1;
    logic                          has_s3;
    logic                          has_store;
    logic                          cctx;
    logic [1:0]                    cctx_ctx;
    logic                          s0_wr;
    logic [SREG_IDX_W-1:0]         s0_rd;
    res_e                          s0_res;
    alu_fn_e                       s0_fn;
    logic [XLEN-1:0]               s0_opa;
    logic [XLEN-1:0]               s0_opb;
    logic                          exec_wr;
    logic [NUM_LANES-1:0]          exec_value;
    logic                          db_set;
    logic                          db_clr;
    logic                          reconv;
    div_op_e                       div_op;
    div_entry_t                    div_entry;
    loop_state_t                   loop_after;
    logic [NUM_SREGS-1:0]          sb_sreg;
    logic [NUM_VREGS-1:0]          sb_vreg;
    logic [NUM_MREGS-1:0]          sb_mreg;
    logic                          has_dma;
    logic                          dmwait_wr;
    logic [SREG_IDX_W-1:0]         dmwait_rd;
    logic [DMA_STATUS_W-1:0]       dmwait_status;
    logic [DMA_TAGS-1:0]           sb_tag;
  } ex1_t;

endpackage
