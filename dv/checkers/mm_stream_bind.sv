// Attaches the superblock ownership checker to the top level.
bind mm_top mm_stream_chk #(
    .SUPERBLOCKS(SUPERBLOCKS)
) u_mm_stream_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .blk_alloc_grant_valid (blk_alloc_grant_valid),
    .blk_alloc_grant       (blk_alloc_grant),
    .alloc_blk_close_valid (alloc_blk_close_valid),
    .alloc_blk_close       (alloc_blk_close),
    .alloc_sched_prog_valid(alloc_sched_prog_valid),
    .alloc_sched_prog_ready(alloc_sched_prog_ready),
    .alloc_sched_prog      (alloc_sched_prog),
    .blk_ckpt_grant_valid  (blk_ckpt_grant_valid),
    .blk_ckpt_grant        (blk_ckpt_grant),
    .ckpt_blk_release_valid(ckpt_blk_release_valid),
    .ckpt_blk_release_ready(ckpt_blk_release_ready),
    .ckpt_blk_release      (ckpt_blk_release),
    .gc_blk_erased_valid   (gc_blk_erased_valid),
    .gc_blk_erased_ready   (gc_blk_erased_ready),
    .gc_blk_erased         (gc_blk_erased),
    .fail_blk_summary_valid(fail_blk_summary_valid),
    .fail_blk_summary      (fail_blk_summary),
    .load_sweep            (u_blk.load_sweep_start),
    .format_sweep          (u_blk.pool_sweep_start),
    .load_valid            (u_blk.pool_load_valid && u_blk.pool_load_ready),
    .load_sb               (sb_t'(u_blk.pool_load_sb)),
    .load_info             (u_blk.pool_load_info)
);
