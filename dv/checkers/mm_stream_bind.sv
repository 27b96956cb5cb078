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
    .gc_blk_erased_valid   (gc_blk_erased_valid),
    .gc_blk_erased_ready   (gc_blk_erased_ready),
    .gc_blk_erased         (gc_blk_erased)
);
