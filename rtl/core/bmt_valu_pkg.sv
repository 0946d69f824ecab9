// Vector ALU controls

package bmt_valu_pkg;

  import bmt_pkg::*;

  // Controls of the lane arithmetic
  typedef struct packed {
    logic size_8;
    logic size_16;
    logic join_next;
    logic subtract;
    logic fn_sum;
    logic fn_and;
    logic fn_or;
    logic fn_xor;
    logic fn_andn;
    logic fn_sll;
    logic fn_srl;
    logic fn_sra;
    logic fn_min;
    logic fn_max;
    logic fn_minu;
    logic fn_maxu;
    logic cmp_equal;
    logic cmp_not_equal;
    logic cmp_less;
    logic cmp_less_unsigned;
  } valu_arith_ctrl_t;

  // Controls that every byte reads in EX1
  typedef struct packed {
    valu_arith_ctrl_t arith;
    logic             use_imm;
    logic             res_arith;
    logic             res_select;
    logic             res_bcast;
    logic             res_xbar;
    logic             res_iota;
    logic             en_elem;
    logic             en_exec;
    logic             en_byte;
  } valu_byte_ctrl_t;

  // Controls of the mask and scalar results, which land in the low lanes
  typedef struct packed {
    logic res_cond;
    logic res_mlog;
    logic res_msetl;
    logic res_extract;
    logic res_mgetl;
    logic mfn_and;
    logic mfn_or;
    logic mfn_xor;
    logic mfn_andn;
    logic mfn_not;
  } valu_mask_ctrl_t;

  // Decode the controls of one byte of a micro-op
  // The join names the boundary above the byte, so the top byte of a lane has none.
  function automatic valu_byte_ctrl_t valu_byte_decode(
      input op2_e op, input logic [5:0] fn, input esz_e size, input int unsigned lane_byte);
    valu_byte_ctrl_t ctrl;
    ctrl.arith.size_8  = (size == ESZ_8);
    ctrl.arith.size_16 = (size == ESZ_16);
    case (lane_byte)
      0, 2:    ctrl.arith.join_next = (size != ESZ_8);
      1:       ctrl.arith.join_next = (size == ESZ_32);
      default: ctrl.arith.join_next = 1'b0;
    endcase
    ctrl.arith.subtract = (op == OP2_VCMP)
        || (fn inside {VFN_SUB, VFN_MIN, VFN_MAX, VFN_MINU, VFN_MAXU});
    ctrl.arith.fn_sum = (fn inside {VFN_ADD, VFN_SUB});
    ctrl.arith.fn_and = (fn == VFN_AND);
    ctrl.arith.fn_or = (fn == VFN_OR);
    ctrl.arith.fn_xor = (fn == VFN_XOR);
    ctrl.arith.fn_andn = (fn == VFN_ANDN);
    ctrl.arith.fn_sll = (fn == VFN_SLL);
    ctrl.arith.fn_srl = (fn == VFN_SRL);
    ctrl.arith.fn_sra = (fn == VFN_SRA);
    ctrl.arith.fn_min = (fn == VFN_MIN);
    ctrl.arith.fn_max = (fn == VFN_MAX);
    ctrl.arith.fn_minu = (fn == VFN_MINU);
    ctrl.arith.fn_maxu = (fn == VFN_MAXU);
    ctrl.arith.cmp_equal = (fn inside {VCMP_EQ, VCMP_LE, VCMP_LEU});
    ctrl.arith.cmp_not_equal = (fn == VCMP_NE);
    ctrl.arith.cmp_less = (fn inside {VCMP_LT, VCMP_LE});
    ctrl.arith.cmp_less_unsigned = (fn inside {VCMP_LTU, VCMP_LEU});
    ctrl.use_imm = (op == OP2_VOPI);
    ctrl.res_arith = (op inside {OP2_VOP, OP2_VOPI});
    ctrl.res_select = (op == OP2_VSEL);
    ctrl.res_bcast = (op == OP2_VBCST);
    ctrl.res_xbar = (op inside {OP2_VSHUF, OP2_VCOMP, OP2_VFSH, OP2_VFSHI});
    ctrl.res_iota = (op == OP2_VIOTA);
    ctrl.en_elem = (op inside {OP2_VOP, OP2_VOPI, OP2_VCMP, OP2_VBCST, OP2_VSHUF, OP2_VIOTA});
    ctrl.en_exec = (op inside {OP2_VSEL, OP2_VCOMP, OP2_MLOG, OP2_MSETL});
    ctrl.en_byte = (op inside {OP2_VFSH, OP2_VFSHI});
    return ctrl;
  endfunction

  // Decode the mask and scalar result controls of a micro-op
  function automatic valu_mask_ctrl_t valu_mask_decode(input op2_e op, input logic [5:0] fn);
    valu_mask_ctrl_t ctrl;
    ctrl.res_cond    = (op == OP2_VCMP);
    ctrl.res_mlog    = (op == OP2_MLOG);
    ctrl.res_msetl   = (op == OP2_MSETL);
    ctrl.res_extract = (op == OP2_VEXT);
    ctrl.res_mgetl   = (op == OP2_MGETL);
    ctrl.mfn_and     = (fn == MFN_AND);
    ctrl.mfn_or      = (fn == MFN_OR);
    ctrl.mfn_xor     = (fn == MFN_XOR);
    ctrl.mfn_andn    = (fn == MFN_ANDN);
    ctrl.mfn_not     = (fn == MFN_NOT);
    return ctrl;
  endfunction

endpackage
