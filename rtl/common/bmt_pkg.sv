// Shared types of the core

package bmt_pkg;

  // Architectural widths
  localparam int unsigned XLEN = 32;
  localparam int unsigned NUM_SREGS = 32;
  localparam int unsigned SREG_IDX_W = 5;
  localparam int unsigned NUM_VREGS = 32;
  localparam int unsigned VREG_IDX_W = 5;
  localparam int unsigned VLEN = 512;
  localparam int unsigned VBYTES = VLEN / 8;
  localparam int unsigned NUM_LANES = 16;
  localparam int unsigned LANE_W = 32;
  localparam int unsigned NUM_MREGS = 8;
  localparam int unsigned MREG_IDX_W = 3;

  // Bundles and instruction memory
  localparam int unsigned SYL_W = 32;
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned BUNDLE_W = SYL_W * NUM_SLOTS;
  localparam int unsigned IMEM_DEPTH = 4096;
  localparam int unsigned PC_W = 12;
  localparam int unsigned LOOP_DEPTH = 2;

  // Data memory
  localparam int unsigned DMEM_ADDR_W = 18;
  localparam int unsigned DMEM_WORD_W = DMEM_ADDR_W - 2;
  localparam int unsigned DMEM_BANKS = 16;
  localparam int unsigned DMEM_SUBBANKS = 2 * DMEM_BANKS;
  localparam int unsigned LDM_TAG_W = 4;

  // Bundle sequence numbers for age compares (wrap-aware)
  localparam int unsigned SEQ_W = 8;

  // Host port
  localparam int unsigned HOST_ADDR_W = 16;
  localparam int unsigned HOST_DATA_W = 64;
  localparam int unsigned HOST_ID_W = 4;

  // Memory master
  localparam int unsigned MEM_ADDR_W = 64;
  localparam int unsigned MEM_DATA_W = 512;
  localparam int unsigned MEM_ID_W = 6;

  // Streams
  localparam int unsigned STREAM_DATA_W = 512;
  localparam int unsigned STREAM_KEEP_W = STREAM_DATA_W / 8;
  localparam int unsigned STREAM_USER_W = 64;

  // CRC contexts
  localparam int unsigned NUM_CRC_CTX = 4;
  localparam int unsigned CRC_CTX_FIELDS = 16;

  // Slot 0 opcodes
  typedef enum logic [5:0] {
    OP0_NOP    = 6'h00,
    OP0_ALU    = 6'h01,
    OP0_ADDI   = 6'h02,
    OP0_ANDI   = 6'h03,
    OP0_ORI    = 6'h04,
    OP0_XORI   = 6'h05,
    OP0_SLLI   = 6'h06,
    OP0_SRLI   = 6'h07,
    OP0_SRAI   = 6'h08,
    OP0_SLTI   = 6'h09,
    OP0_SLTIU  = 6'h0A,
    OP0_LUI    = 6'h0B,
    OP0_BEQ    = 6'h10,
    OP0_BNE    = 6'h11,
    OP0_BLT    = 6'h12,
    OP0_BGE    = 6'h13,
    OP0_BLTU   = 6'h14,
    OP0_BGEU   = 6'h15,
    OP0_BANY   = 6'h16,
    OP0_BALL   = 6'h17,
    OP0_JMP    = 6'h18,
    OP0_JAL    = 6'h19,
    OP0_JR     = 6'h1A,
    OP0_LOOP   = 6'h1C,
    OP0_LOOPI  = 6'h1D,
    OP0_LBRK   = 6'h1E,
    OP0_HALT   = 6'h20,
    OP0_DBRD   = 6'h21,
    OP0_DBCLR  = 6'h22,
    OP0_DBSET  = 6'h23,
    OP0_EXSET  = 6'h24,
    OP0_EXGET  = 6'h25,
    OP0_EXSETR = 6'h26,
    OP0_DBANY  = 6'h28,
    OP0_DBALL  = 6'h29,
    OP0_DPOP   = 6'h2A
  } op0_e;

  // Scalar ALU functions (OP0_ALU)
  typedef enum logic [3:0] {
    ALU_ADD  = 4'd0,
    ALU_SUB  = 4'd1,
    ALU_AND  = 4'd2,
    ALU_OR   = 4'd3,
    ALU_XOR  = 4'd4,
    ALU_SLL  = 4'd5,
    ALU_SRL  = 4'd6,
    ALU_SRA  = 4'd7,
    ALU_SLT  = 4'd8,
    ALU_SLTU = 4'd9,
    ALU_MIN  = 4'd10,
    ALU_MAX  = 4'd11,
    ALU_MINU = 4'd12,
    ALU_MAXU = 4'd13
  } alu_fn_e;

  // Slot 1 opcodes
  typedef enum logic [5:0] {
    OP1_NOP  = 6'h00,
    OP1_LB   = 6'h01,
    OP1_LBU  = 6'h02,
    OP1_LH   = 6'h03,
    OP1_LHU  = 6'h04,
    OP1_LW   = 6'h05,
    OP1_SB   = 6'h06,
    OP1_SH   = 6'h07,
    OP1_SW   = 6'h08,
    OP1_VLD  = 6'h09,
    OP1_VST  = 6'h0A,
    OP1_VLDG = 6'h0B,
    OP1_VSTS = 6'h0C,
    OP1_VXTR = 6'h0D,
    OP1_VINS = 6'h0E
  } op1_e;

  // Slot 2 opcodes
  typedef enum logic [5:0] {
    OP2_NOP   = 6'h00,
    OP2_VOP   = 6'h01,
    OP2_VOPI  = 6'h02,
    OP2_VCMP  = 6'h03,
    OP2_VSEL  = 6'h04,
    OP2_VBCST = 6'h05,
    OP2_VSHUF = 6'h06,
    OP2_VCOMP = 6'h07,
    OP2_VFSH  = 6'h08,
    OP2_VFSHI = 6'h09,
    OP2_VIOTA = 6'h0A,
    OP2_VEXT  = 6'h0B,
    OP2_MLOG  = 6'h0C,
    OP2_MSETL = 6'h0D,
    OP2_MGETL = 6'h0E
  } op2_e;

  // Vector element functions (OP2_VOP, OP2_VOPI)
  typedef enum logic [5:0] {
    VFN_ADD  = 6'd0,
    VFN_SUB  = 6'd1,
    VFN_AND  = 6'd2,
    VFN_OR   = 6'd3,
    VFN_XOR  = 6'd4,
    VFN_ANDN = 6'd5,
    VFN_SLL  = 6'd6,
    VFN_SRL  = 6'd7,
    VFN_SRA  = 6'd8,
    VFN_MIN  = 6'd9,
    VFN_MAX  = 6'd10,
    VFN_MINU = 6'd11,
    VFN_MAXU = 6'd12
  } vfn_e;

  // Vector compare functions (OP2_VCMP)
  typedef enum logic [5:0] {
    VCMP_EQ  = 6'd0,
    VCMP_NE  = 6'd1,
    VCMP_LT  = 6'd2,
    VCMP_LE  = 6'd3,
    VCMP_LTU = 6'd4,
    VCMP_LEU = 6'd5
  } vcmp_fn_e;

  // Mask logic functions (OP2_MLOG)
  typedef enum logic [5:0] {
    MFN_AND  = 6'd0,
    MFN_OR   = 6'd1,
    MFN_XOR  = 6'd2,
    MFN_ANDN = 6'd3,
    MFN_NOT  = 6'd4
  } mfn_e;

  typedef enum logic [1:0] {
    ESZ_8  = 2'd0,
    ESZ_16 = 2'd1,
    ESZ_32 = 2'd2
  } esz_e;

  // Slot 3 opcodes
  typedef enum logic [5:0] {
    OP3_NOP    = 6'h00,
    OP3_CCMD   = 6'h01,
    OP3_CCTX   = 6'h02,
    OP3_VCUPD  = 6'h03,
    OP3_VGUARD = 6'h04
  } op3_e;

  typedef enum logic [1:0] {
    CMODE_NONE = 2'd0,
    CMODE_CRC  = 2'd1,
    CMODE_CSUM = 2'd2,
    CMODE_BOTH = 2'd3
  } ccu_mode_e;

  // Fault causes, as recorded in the fault register
  typedef enum logic [3:0] {
    FAULT_NONE       = 4'd0,
    FAULT_ILLEGAL    = 4'd1,
    FAULT_CONFLICT   = 4'd2,
    FAULT_RANGE      = 4'd3,
    FAULT_MISALIGNED = 4'd4,
    FAULT_LOOP       = 4'd5,
    FAULT_STACK      = 4'd6,
    FAULT_COMMAND    = 4'd7
  } fault_cause_e;

  typedef struct packed {
    logic         valid;
    fault_cause_e cause;
  } fault_t;

  // Syllable fields
  typedef struct packed {
    logic [5:0]  op;
    logic [4:0]  rd;
    logic [4:0]  ra;
    logic [4:0]  rb;
    logic [10:0] low;
  } syl_t;

  typedef struct packed {
    syl_t syl3;
    syl_t syl2;
    syl_t syl1;
    syl_t syl0;
  } bundle_t;

  // Register write ports
  typedef struct packed {
    logic                  valid;
    logic [SREG_IDX_W-1:0] idx;
    logic [XLEN-1:0]       data;
  } sreg_wr_t;

  typedef struct packed {
    logic                  valid;
    logic [VREG_IDX_W-1:0] idx;
    logic [VBYTES-1:0]     byte_en;
    logic [VLEN-1:0]       data;
  } vreg_wr_t;

  typedef struct packed {
    logic                  valid;
    logic [MREG_IDX_W-1:0] idx;
    logic [VBYTES-1:0]     bit_en;
    logic [VBYTES-1:0]     data;
  } mreg_wr_t;

  // Slot 1 micro-op, presented in ID and registered by the load-store unit
  typedef struct packed {
    logic                  valid;
    op1_e                  op;
    logic [4:0]            dst;
    logic [XLEN-1:0]       base;
    logic [XLEN-1:0]       offset;
    logic [XLEN-1:0]       store_data;
    logic [VBYTES-1:0]     mask;
    logic [NUM_LANES-1:0]  exec;
    logic [SEQ_W-1:0]      seq;
  } lsu_uop_t;

  // Slot 2 micro-op
  typedef struct packed {
    logic                  valid;
    op2_e                  op;
    logic [5:0]            fn;
    esz_e                  size;
    logic [4:0]            dst;
    logic [XLEN-1:0]       scalar;
    logic [5:0]            imm;
    logic [VBYTES-1:0]     mask;
    logic [VBYTES-1:0]     mask_a;
    logic [VBYTES-1:0]     mask_b;
    logic [NUM_LANES-1:0]  exec;
  } valu_uop_t;

  // Slot 3 micro-op
  typedef struct packed {
    logic                  valid;
    op3_e                  op;
    logic [4:0]            dst;
    logic [XLEN-1:0]       opnd_a;
    logic [XLEN-1:0]       opnd_b;
    logic [XLEN-1:0]       opnd_c;
    logic [1:0]            ctx;
    ccu_mode_e             mode;
    logic                  zero_ffff;
    logic [4:0]            field;
    logic [3:0]            count;
    logic [VBYTES-1:0]     mask;
    logic [NUM_LANES-1:0]  exec;
    logic [SEQ_W-1:0]      seq;
  } ccu_uop_t;

  // Data memory requests
  typedef enum logic {
    LDM_BLOCK = 1'b0,
    LDM_LANES = 1'b1
  } ldm_kind_e;

  // Field extract or insert carried by a lane request
  localparam int unsigned FIELD_WIDTH_W = 6;
  localparam int unsigned FIELD_SHIFT_W = 6;

  typedef struct packed {
    logic                                    valid;
    logic [FIELD_WIDTH_W-1:0]                width;
    logic [NUM_LANES-1:0]                    lane_next;
    logic [NUM_LANES-1:0][FIELD_SHIFT_W-1:0] lane_shift;
  } ldm_field_t;

  typedef struct packed {
    ldm_field_t                             field;
    ldm_kind_e                              kind;
    logic                                   write;
    logic [DMEM_ADDR_W-1:0]                 addr;
    logic [NUM_LANES-1:0]                   lane_en;
    logic [NUM_LANES-1:0][DMEM_WORD_W-1:0]  lane_word;
    logic [VBYTES-1:0]                      strb;
    logic [VLEN-1:0]                        wdata;
    logic [LDM_TAG_W-1:0]                   tag;
  } ldm_req_t;

  typedef struct packed {
    logic                  valid;
    logic [LDM_TAG_W-1:0]  tag;
    logic [VLEN-1:0]       rdata;
  } ldm_rsp_t;

  // Ingress ring progress, seen by the load-store unit and the CRC reader
  typedef struct packed {
    logic                   active;
    logic [DMEM_ADDR_W-1:0] wr_ptr;
    logic [DMEM_ADDR_W-1:0] free_end;
  } ring_state_t;

  // Unread part of an engine's source range
  typedef struct packed {
    logic                   valid;
    logic [SEQ_W-1:0]       seq;
    logic [DMEM_ADDR_W-1:0] lo;
    logic [DMEM_ADDR_W:0]   hi;
  } engine_range_t;

  // Host debug access to architectural state
  typedef enum logic [2:0] {
    DBG_SCALAR = 3'd0,
    DBG_VECTOR = 3'd1,
    DBG_MASK   = 3'd2,
    DBG_EXEC   = 3'd3,
    DBG_LOOP   = 3'd4,
    DBG_PC     = 3'd5,
    DBG_STACK  = 3'd6
  } dbg_class_e;

  typedef struct packed {
    logic        valid;
    logic        write;
    dbg_class_e  cls;
    logic [4:0]  idx;
    logic [2:0]  word;
    logic [63:0] wdata;
  } dbg_req_t;

  typedef struct packed {
    logic        done;
    logic [63:0] rdata;
  } dbg_rsp_t;

  // Host access to instruction memory (64-bit halves of bundles)
  typedef struct packed {
    logic              valid;
    logic              write;
    logic [PC_W:0]     addr;
    logic [7:0]        strb;
    logic [63:0]       wdata;
  } imem_req_t;

  // Commit record for run control and the testbench
  typedef struct packed {
    logic              valid;
    logic [PC_W-1:0]   pc;
    logic [PC_W-1:0]   next_pc;
    logic [SEQ_W-1:0]  seq;
    logic              halt;
  } commit_t;

  typedef struct packed {
    logic              valid;
    fault_cause_e      cause;
    logic [1:0]        slot;
    logic [PC_W-1:0]   pc;
  } fault_rec_t;

  // Run-control events reported by the pipeline, one-cycle pulses
  typedef struct packed {
    logic halt_instr;
    logic fault;
    logic bp_hit;
    logic bp_idx;
    logic step_done;
  } run_event_t;

  // Doorbell update from the core
  typedef struct packed {
    logic            valid;
    logic [XLEN-1:0] bits;
  } db_update_t;

  // Data memory requesters in the arbiter window
  localparam int unsigned LDM_REQ_LSU = 0;
  localparam int unsigned LDM_REQ_CCU = 1;
  localparam int unsigned LDM_REQ_EGRESS = 2;
  localparam int unsigned LDM_REQ_DMA = 3;
  localparam int unsigned LDM_REQ_HOST = 4;
  localparam int unsigned LDM_REQ_DMA_FILL = 5;
  localparam int unsigned LDM_NUM_REQ = 6;

  // DMA commands from slot 1
  localparam int unsigned DMA_TAGS = 8;
  localparam int unsigned DMA_TAG_W = 3;
  localparam int unsigned DMA_MAX_LEN = 65535;
  localparam int unsigned DMA_STATUS_W = 2;

  // Slot-1 DMA opcodes; the low two bits of a command give its dma_op_e
  localparam logic [5:0] OP1_DMRD = 6'h18;
  localparam logic [5:0] OP1_DMWR = 6'h19;
  localparam logic [5:0] OP1_DMTRD = 6'h1A;
  localparam logic [5:0] OP1_DMTWR = 6'h1B;
  localparam logic [5:0] OP1_DMWAIT = 6'h1C;

  typedef enum logic [1:0] {
    DMA_BLOCK_READ  = 2'd0,
    DMA_BLOCK_WRITE = 2'd1,
    DMA_TABLE_READ  = 2'd2,
    DMA_TABLE_WRITE = 2'd3
  } dma_op_e;

  typedef struct packed {
    logic                  valid;
    dma_op_e               op;
    logic [DMA_TAG_W-1:0]  tag;
    logic [MEM_ADDR_W-1:0] host_addr;
    logic [XLEN-1:0]       dmem_addr;
    logic [XLEN-1:0]       len;
    logic [VBYTES-1:0]     mask;
    logic [NUM_LANES-1:0]  exec;
    logic [SEQ_W-1:0]      seq;
  } dma_uop_t;

  // Status bit 0 is SLVERR seen, bit 1 DECERR seen
  typedef struct packed {
    logic                    valid;
    logic [DMA_TAG_W-1:0]    tag;
    logic [DMA_STATUS_W-1:0] status;
  } dma_done_t;

  // Core reset length in cycles
  localparam int unsigned CORE_RESET_CYCLES = 16;

  // Wrap-aware sequence compare: a is older than b
  function automatic logic seq_older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  // Age of the oldest of a set of accesses, and the older of two such ages
  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;
  } age_t;

  function automatic age_t age_older(input age_t a, input age_t b);
    if (!a.valid) begin
      return b;
    end
    if (!b.valid) begin
      return a;
    end
    return seq_older(b.seq, a.seq) ? b : a;
  endfunction

  // Packet port queue instructions, load-store unit to packet port
  localparam logic [5:0] OP1_RXPOP = 6'h10;
  localparam logic [5:0] OP1_RXSTAT = 6'h11;
  localparam logic [5:0] OP1_RXMETA = 6'h12;
  localparam logic [5:0] OP1_TXSEG = 6'h13;
  localparam logic [5:0] OP1_TXMETA = 6'h14;
  localparam logic [5:0] OP1_TXPUSH = 6'h15;

  typedef enum logic [2:0] {
    PKTQ_RXPOP  = 3'd0,
    PKTQ_RXSTAT = 3'd1,
    PKTQ_RXMETA = 3'd2,
    PKTQ_TXSEG  = 3'd3,
    PKTQ_TXMETA = 3'd4,
    PKTQ_TXPUSH = 3'd5
  } pktq_op_e;

  typedef struct packed {
    pktq_op_e                         op;
    logic                             high;
    logic [SEQ_W-1:0]                 seq;
    logic [LDM_TAG_W-1:0]             tag;
    logic [NUM_LANES-1:0]             lane_en;
    logic [NUM_LANES-1:0][LANE_W-1:0] word_a;
    logic [NUM_LANES-1:0][LANE_W-1:0] word_b;
  } pktq_cmd_t;

  typedef struct packed {
    logic                             valid;
    logic [LDM_TAG_W-1:0]             tag;
    logic [NUM_LANES-1:0][LANE_W-1:0] data;
  } pktq_rsp_t;

  // Age of the core's outstanding accesses, for egress reads and ring release
  typedef struct packed {
    logic             enter_valid;
    logic [SEQ_W-1:0] enter_seq;
    logic             perform_valid;
    logic [SEQ_W-1:0] perform_seq;
  } pkt_order_t;

endpackage
