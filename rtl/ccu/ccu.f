rtl/ccu/bmt_ccu_pkg.sv
rtl/ccu/bmt_ccu_clmul.sv
rtl/ccu/bmt_ccu_fold.sv
rtl/ccu/bmt_ccu_csum_tree.sv
rtl/ccu/bmt_ccu_ctx.sv
rtl/ccu/bmt_ccu_cmdq.sv
rtl/ccu/bmt_ccu_reader.sv
rtl/ccu/bmt_ccu_prep.sv
rtl/ccu/bmt_ccu_accum.sv
rtl/ccu/bmt_ccu_reduce.sv
rtl/ccu/bmt_ccu_guard.sv
rtl/ccu/bmt_ccu_incr.sv
rtl/ccu/bmt_ccu.sv
