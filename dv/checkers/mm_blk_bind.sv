// Attaches the block unit checkers.
bind mm_blk mm_blk_chk #(
    .SUPERBLOCKS(SUPERBLOCKS)
) u_mm_blk_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .alloc_blk_take_valid      (alloc_blk_take_valid),
    .alloc_blk_take_ready      (alloc_blk_take_ready),
    .alloc_blk_take            (alloc_blk_take),
    .blk_alloc_grant_valid     (blk_alloc_grant_valid),
    .sched_blk_pblock_req_valid(sched_blk_pblock_req_valid),
    .sched_blk_pblock_req_ready(sched_blk_pblock_req_ready),
    .sched_blk_pblock_req      (sched_blk_pblock_req),
    .blk_sched_pblock_rsp_valid(blk_sched_pblock_rsp_valid),
    .blk_sched_free_count      (blk_sched_free_count),
    .blk_dram_ar_valid         (blk_dram_ar_valid),
    .blk_dram_ar_ready         (blk_dram_ar_ready),
    .blk_dram_ar               (blk_dram_ar),
    .dram_blk_r_valid          (dram_blk_r_valid),
    .blk_dram_aw_valid         (blk_dram_aw_valid),
    .blk_dram_aw_ready         (blk_dram_aw_ready),
    .blk_dram_aw               (blk_dram_aw),
    .blk_dram_w_valid          (blk_dram_w_valid),
    .blk_dram_w_ready          (blk_dram_w_ready),
    .blk_dram_w                (blk_dram_w),
    .blk_csr_format_done       (blk_csr_format_done),
    .blk_csr_init_done         (blk_csr_init_done)
);

bind mm_blk_delta mm_blk_delta_chk #(
    .LINES (LINES),
    .LINE_W(LINE_W)
) u_mm_blk_delta_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .xlt_blk_delta_valid(xlt_blk_delta_valid),
    .xlt_fifo_ready     (xlt_fifo_ready),
    .gtd_blk_delta_valid(gtd_blk_delta_valid),
    .gtd_fifo_ready     (gtd_fifo_ready),
    .sb_count_underflow (sb_count_underflow),
    .sb_count_overflow  (sb_count_overflow),
    .block_count_bad    (block_count_bad),
    .line_valid         (line_valid_q),
    .line               (line_q),
    .line_state         (line_state_q),
    .r_line             (r_line),
    .r_id               (r.id),
    .b_line             (b_line),
    .b_id               (b.id)
);

bind mm_blk_pool mm_blk_pool_chk u_mm_blk_pool_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .alloc_blk_close_valid(alloc_blk_close_valid),
    .close_fifo_ready     (close_fifo_ready),
    .close_not_open       (close_not_open),
    .close_out_of_range   (close_out_of_range),
    .grant_fire           (grant_fire),
    .grant_stream         (grant_stream),
    .take_pending         (take_pending_q),
    .pop_write            (state_q == POOL_WRITE),
    .free_count           (free_count_q),
    .free_critical        (free_critical),
    .pool_empty           (pool_empty)
);

bind mm_blk_pblock mm_blk_pblock_chk u_mm_blk_pblock_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_blk_remap_valid(csr_blk_remap_valid),
    .remap_fifo_ready   (remap_fifo_ready),
    .fetch_push         (remapped_s1),
    .fetch_ready        (fetch_ready),
    .fast_response      (fast_s1),
    .dram_response      (dram_out)
);
