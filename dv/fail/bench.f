-MAKEFLAGS OPT_FAST=-O0
-MAKEFLAGS VM_PARALLEL_BUILDS=0
--unroll-count 8
--output-split 5000
--output-split-cfuncs 5000
-f rtl/mm_common.f
-f rtl/mm_gtd.f
-f rtl/mm_blk.f
-f rtl/mm_fail.f
dv/checkers/mm_fifo_chk.sv
dv/checkers/mm_skid_chk.sv
dv/checkers/mm_rr_arb_chk.sv
dv/checkers/mm_credit_chk.sv
dv/checkers/mm_prio_enc_chk.sv
dv/checkers/mm_ram_1p_chk.sv
dv/checkers/mm_ram_1r1w_chk.sv
dv/checkers/mm_burst_fill_chk.sv
dv/checkers/mm_mshr_queue_chk.sv
dv/checkers/mm_common_bind.sv
dv/checkers/mm_gtd_chk.sv
dv/checkers/mm_gtd_fence_chk.sv
dv/checkers/mm_gtd_bind.sv
dv/checkers/mm_blk_chk.sv
dv/checkers/mm_blk_delta_chk.sv
dv/checkers/mm_blk_pool_chk.sv
dv/checkers/mm_blk_pblock_chk.sv
dv/checkers/mm_blk_format_chk.sv
dv/checkers/mm_blk_count_chk.sv
dv/checkers/mm_blk_bucket_chk.sv
dv/checkers/mm_blk_wear_chk.sv
dv/checkers/mm_blk_epoch_chk.sv
dv/checkers/mm_blk_erase_chk.sv
dv/checkers/mm_blk_bind.sv
dv/checkers/mm_fail_chk.sv
dv/checkers/mm_fail_bind.sv
dv/checkers/mm_fail_cover.sv
dv/checkers/mm_fail_cover_bind.sv
+incdir+dv/gtd_blk
dv/gtd_blk/tb_gtd_blk_dram.sv
dv/gtd_blk/tb_gtd_blk_harness.sv
dv/fail/tb_fail.sv
