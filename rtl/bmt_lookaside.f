-f rtl/common/common.f
-f rtl/mem/ldm.f
-f rtl/core/pipe.f
-f rtl/core/vector.f
-f rtl/core/lsu.f
-f rtl/ccu/ccu.f
-f rtl/dma/dma.f
-f rtl/host/host.f
-f rtl/pkt/pkt.f
-f rtl/job/job.f
rtl/top/bmt_core.sv
rtl/top/bmt_dsp_lookaside.sv
