+incdir+dv/top
dv/top/coverage_top.vlt
-f rtl/mm_top.f
dv/checkers/mm_alloc_chk.sv
dv/checkers/mm_blk_chk.sv
dv/checkers/mm_blk_delta_chk.sv
dv/checkers/mm_blk_pblock_chk.sv
dv/checkers/mm_blk_format_chk.sv
dv/checkers/mm_blk_pool_chk.sv
dv/checkers/mm_blk_count_chk.sv
dv/checkers/mm_blk_bucket_chk.sv
dv/checkers/mm_blk_wear_chk.sv
dv/checkers/mm_blk_epoch_chk.sv
dv/checkers/mm_blk_erase_chk.sv
dv/checkers/mm_cmd_chk.sv
dv/checkers/mm_cmd_queue_chk.sv
dv/checkers/mm_credit_chk.sv
dv/checkers/mm_csr_chk.sv
dv/checkers/mm_fifo_chk.sv
dv/checkers/mm_gtd_chk.sv
dv/checkers/mm_mshr_chk.sv
dv/checkers/mm_mshr_flush_chk.sv
dv/checkers/mm_mshr_queue_chk.sv
dv/checkers/mm_prio_enc_chk.sv
dv/checkers/mm_ram_1p_chk.sv
dv/checkers/mm_ram_1r1w_chk.sv
dv/checkers/mm_burst_fill_chk.sv
dv/checkers/mm_rr_arb_chk.sv
dv/checkers/mm_sched_chk.sv
dv/checkers/mm_skid_chk.sv
dv/checkers/mm_xlt_chk.sv
dv/checkers/mm_fail_chk.sv
dv/checkers/mm_ckpt_chk.sv
dv/checkers/mm_ckpt_writeback_chk.sv
dv/checkers/mm_alloc_bind.sv
dv/checkers/mm_blk_bind.sv
dv/checkers/mm_cmd_bind.sv
dv/checkers/mm_common_bind.sv
dv/checkers/mm_csr_bind.sv
dv/checkers/mm_gtd_fence_chk.sv
dv/checkers/mm_gtd_bind.sv
dv/checkers/mm_mshr_bind.sv
dv/checkers/mm_mshr_cover.sv
dv/checkers/mm_mshr_cover_bind.sv
dv/checkers/mm_sched_bind.sv
dv/checkers/mm_xlt_bind.sv
dv/checkers/mm_xlt_cover.sv
dv/checkers/mm_xlt_cover_bind.sv
dv/checkers/mm_fail_bind.sv
dv/checkers/mm_fail_cover.sv
dv/checkers/mm_fail_cover_bind.sv
dv/checkers/mm_ckpt_bind.sv
dv/checkers/mm_top_chk.sv
dv/checkers/mm_top_bind.sv
dv/checkers/mm_top_cover.sv
dv/checkers/mm_top_cover_bind.sv
dv/checkers/mm_stream_chk.sv
dv/checkers/mm_stream_bind.sv
dv/top/tb_top_pkg.sv
dv/top/tb_top_journal_pkg.sv
dv/top/tb_top_gc_model.sv
dv/top/tb_top_dram.sv
dv/top/tb_top_flash.sv
dv/top/tb_top_frontend.sv
dv/top/tb_top_image_monitor.sv
dv/top/tb_top.sv
dv/checkers/mm_gc_chk.sv
dv/checkers/mm_gc_move_chk.sv
dv/checkers/mm_gc_lane_chk.sv
dv/checkers/mm_gc_scan_chk.sv
dv/checkers/mm_gc_bind.sv
dv/checkers/mm_gc_cover.sv
dv/checkers/mm_gc_cover_bind.sv
dv/checkers/mm_rebuild_jread_chk.sv
dv/checkers/mm_rebuild_journal_chk.sv
dv/checkers/mm_rebuild_token_chk.sv
dv/checkers/mm_rebuild_apply_chk.sv
dv/checkers/mm_rebuild_chk.sv
dv/checkers/mm_rebuild_bind.sv
