-f rtl/mm_common.f
-f rtl/mm_cmd.f
-f rtl/mm_xlt.f
-f rtl/mm_mshr.f
-f rtl/mm_gtd.f
-f rtl/mm_alloc.f
-f rtl/mm_blk.f
-f rtl/mm_sched.f
-f rtl/mm_gc.f
-f rtl/mm_ckpt.f
-f rtl/mm_fail.f
-f rtl/mm_csr.f
-f rtl/mm_rebuild.f
rtl/mm_top.sv
