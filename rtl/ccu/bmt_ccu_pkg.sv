// CRC unit internal types

package bmt_ccu_pkg;
  import bmt_pkg::*;

  // Sizes
  localparam int unsigned CCU_CMDQ_DEPTH = 4;
  localparam int unsigned CCU_CMDQ_IDX_W = 2;
  localparam int unsigned CCU_ROB_DEPTH = 2 ** LDM_TAG_W;
  localparam int unsigned CCU_BLOCK_BYTES = VBYTES;
  localparam int unsigned CCU_BLOCK_W = VLEN;
  localparam int unsigned CCU_FILL_W = 7;
  localparam int unsigned CCU_LEN_W = 16;
  localparam int unsigned CCU_MAX_LEN = 65535;
  localparam int unsigned CCU_CRC_W = 64;
  localparam int unsigned CCU_LANE_W = 2 * CCU_CRC_W;
  localparam int unsigned CCU_NUM_LANES = CCU_BLOCK_W / CCU_LANE_W;
  localparam int unsigned CCU_NUM_K = 12;
  localparam int unsigned CCU_WIDTH_W = 7;
  localparam int unsigned CCU_CSUM_W = 16;
  localparam int unsigned CCU_CSUM_ACC_W = 32;
  localparam int unsigned CCU_CSUM_WORDS = CCU_BLOCK_BYTES / 2;
  localparam int unsigned CCU_CSUM_TREE_W = CCU_CSUM_W + 5;
  localparam int unsigned CCU_FIELD_W = 4;
  localparam int unsigned CCU_CTX_IDX_W = 2;
  localparam int unsigned CCU_CTX_USE_W = 5;
  localparam int unsigned CCU_GUARD_MAX = 8;
  localparam int unsigned CCU_ELEMENT_W = 3;
  localparam int unsigned CCU_COUNT_W = 4;

  // Context field numbers
  localparam logic [CCU_FIELD_W-1:0] CCU_FIELD_CONFIG = 4'd0;
  localparam logic [CCU_FIELD_W-1:0] CCU_FIELD_K0 = 4'd4;

  // Constant indices within K0 to K11
  localparam int unsigned K_FOLD_HIGH = 0;
  localparam int unsigned K_FOLD_LOW = 1;
  localparam int unsigned K_LANE3_HIGH = 2;
  localparam int unsigned K_LANE3_LOW = 3;
  localparam int unsigned K_LANE2_HIGH = 4;
  localparam int unsigned K_LANE2_LOW = 5;
  localparam int unsigned K_LANE1_HIGH = 6;
  localparam int unsigned K_LANE1_LOW = 7;
  localparam int unsigned K_BARRETT_MU = 8;
  localparam int unsigned K_BARRETT_POLY = 9;
  localparam int unsigned K_INIT = 10;
  localparam int unsigned K_XOROUT = 11;

  typedef struct packed {
    logic [CCU_WIDTH_W-1:0] width;
    logic                   reflect;
  } ccu_config_t;

  typedef logic [CCU_NUM_K-1:0][CCU_CRC_W-1:0] ccu_kset_t;

  // Command facts that travel with every block and into the reducer. A guard
  // command returns one result per logical block, numbered by element.
  typedef struct packed {
    logic [CCU_CTX_IDX_W-1:0] ctx;
    ccu_mode_e                mode;
    logic [4:0]               dst;
    logic                     zero_ffff;
    logic [XLEN-1:0]          seed;
    logic                     short_len;
    logic [2:0]               len_low;
    logic                     guard;
    logic [CCU_ELEMENT_W-1:0] element;
    logic                     cmd_last;
  } ccu_info_t;

  // Command queue entry as the reader sees it
  typedef struct packed {
    ccu_info_t                info;
    logic [SEQ_W-1:0]         seq;
    logic [DMEM_ADDR_W-1:0]   lo;
    logic [CCU_LEN_W:0]       len;
    logic [DMEM_ADDR_W-1:0]   distance;
    logic [CCU_ELEMENT_W-1:0] element_last;
  } ccu_cmd_t;

  // Block descriptor in the reorder buffer
  typedef struct packed {
    ccu_info_t             info;
    logic                  first;
    logic                  last;
    logic [CCU_FILL_W-1:0] fill;
  } ccu_blk_meta_t;

  // Reducer payload besides the CRC value
  typedef struct packed {
    ccu_info_t                 info;
    logic [CCU_CSUM_ACC_W-1:0] csum;
  } ccu_red_tag_t;

endpackage
