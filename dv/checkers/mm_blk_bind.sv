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
    .dram_blk_r_last           (dram_blk_r.last),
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
    .block_count_bad    (block_count_bad),
    .line_valid         (line_valid_q),
    .line               (line_q),
    .line_state         (line_state_q),
    .r_line             (r_line),
    .r_id               (r.id),
    .b_line             (b_line),
    .b_id               (b.id),
    .guard_violation    (op_pop && guard_valid && op_head.block[BLOCK_W-1-:SB_W] == guard_sb)
);

bind mm_blk_pool mm_blk_pool_chk u_mm_blk_pool_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .alloc_blk_close_valid(alloc_blk_close_valid),
    .close_fifo_ready     (close_fifo_ready),
    .close_not_open       (close_not_open),
    .close_out_of_range   (close_out_of_range),
    .mark_not_closed      (mark_not_closed),
    .release_not_victim   (release_not_victim),
    .grant_fire           (grant_fire),
    .grant_stream         (grant_stream),
    .take_pending         (take_pending_q),
    .pop_write            (state_q == POOL_WRITE),
    .free_count           (usable_count),
    .free_critical        (free_critical),
    .pool_empty           (pool_empty),
    .pool_count           (free_count_q),
    .floor                (FLOOR),
    .floor_held           (floor_held_q),
    .rebuild              (rebuild),
    .format_waiting       (format_waiting),
    .sweeping             (sweep_start || state_q == POOL_SWEEP),
    .pop_map_rebuild      (pop_stream_q == STREAM_MAP && pop_reason_q == POP_GRANT && rebuild),
    .map_take_waiting     (take_pending_q[STREAM_MAP] && !reserve_valid_q[1]),
    .reserves_full        (reserve_valid_q[0] && reserve_valid_q[1])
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

bind mm_blk_count mm_blk_count_chk u_mm_blk_count_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .count_underflow   (count_underflow),
    .count_overflow    (count_overflow),
    .close_not_free    (close_not_free),
    .victim_not_closed (victim_not_closed),
    .erase_not_victim  (erase_not_victim),
    .clear_out_of_range(clear_out_of_range),
    .held_issue        (issue && pick_hold && op.kind != OP_VICTIM)
);

bind mm_blk_bucket mm_blk_bucket_chk #(
    .SUPERBLOCKS(SUPERBLOCKS),
    .SB_W       (SB_W)
) u_mm_blk_bucket_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sweep_start        (sweep_start),
    .event_valid        (event_valid),
    .event_fifo_ready   (event_fifo_ready),
    .unlink_not_member  (unlink_not_member),
    .victim_req_valid   (gc_blk_victim_req_valid),
    .victim_req_ready   (gc_blk_victim_req_ready),
    .victim_req         (gc_blk_victim_req),
    .victim_answer      (blk_gc_victim_valid),
    .unlink_write       (state_q == BUCKET_UNLINK_WRITE),
    .link_write         (state_q == BUCKET_LINK_WRITE),
    .erase_unlink_write (state_q == BUCKET_ERASE_WRITE),
    .erase_link         (state_q == BUCKET_LINK_WRITE && link_q && !map_q),
    .sb                 (sb_q),
    .map                (map_q),
    .from               (from_q),
    .to                 (to_q),
    .unlink_head        (unlink_head),
    .unlink_tail        (unlink_tail),
    .unlink_prev        (unlink_prev),
    .unlink_next        (unlink_next),
    .link_nonempty      (link_nonempty),
    .link_tail          (ends_rd_data.tail),
    .erase_link_bucket  (erase_bucket_q),
    .erase_unlink_bucket(erase_prev_rd_data.bucket),
    .valid_nonempty     (valid_nonempty_q),
    .close_issue        (close_issue),
    .closes_open        (closes_open_q),
    .closes_ahead       (closes_ahead_q)
);

bind mm_blk_epoch mm_blk_epoch_chk u_mm_blk_epoch_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .underflow   (underflow),
    .overflow    (overflow),
    .fence_valid (gc_blk_fence_valid),
    .fence_ready (gc_blk_fence_ready),
    .fence       (gc_blk_fence),
    .fence_active(fence_active_q),
    .fence_done  (blk_gc_fence_done_valid)
);

bind mm_blk_format mm_blk_format_chk #(
    .SUPERBLOCKS (SUPERBLOCKS),
    .BUFFER_BEATS(BUFFER_BEATS)
) u_mm_blk_format_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .table_beat_valid(table_r_valid),
    .table_beat_ready(table_buffer_ready),
    .reserved        (table_reserved_q),
    .walk_index      (walk_index_q),
    .walk_count      (table_count_q),
    .remap_valid     (remap_valid),
    .remap_ready     (remap_ready),
    .spare_valid     (factory_valid),
    .spare           (factory.spare)
);

bind mm_blk_erase mm_blk_erase_chk u_mm_blk_erase_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .gc_blk_erased_valid(gc_blk_erased_valid),
    .gc_blk_erased_ready(gc_blk_erased_ready),
    .fail_busy          (fail_busy),
    .fail_remap_valid   (fail_remap_valid),
    .fail_remap_ready   (fail_remap_ready),
    .remap_done_valid   (remap_done_valid),
    .remap_active       (remap_active),
    .remap_entry_valid  (remap_entry_valid),
    .remap_write        (remap_write),
    .retire_valid       (retire_valid),
    .retired_valid      (retired_valid),
    .retired_ack        (retired_ack),
    .retire_clear       (retire_clear),
    .release_valid      (release_valid),
    .bitmap_valid       (bitmap_valid),
    .bitmap_ready       (bitmap_ready),
    .bitmap             (bitmap),
    .aw_valid           (aw_valid),
    .w_valid            (w_valid),
    .guard_valid        (guard_valid)
);

bind mm_blk_wear mm_blk_wear_chk #(
    .SB_W    (SB_W),
    .BUCKETS (BUCKETS),
    .BUCKET_W(BUCKET_W)
) u_mm_blk_wear_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .fill_valid   (fill_valid),
    .fill_bucket  (fill_bucket),
    .fill_erase   (fill_erase),
    .empty_valid  (empty_valid),
    .head_valid   (head_valid),
    .head_bucket  (head_bucket),
    .head_sb      (head_sb),
    .tail_valid   (tail_valid),
    .tail_bucket  (tail_bucket),
    .tail_sb      (tail_sb),
    .lookup_valid (lookup_valid),
    .lookup_bucket(lookup_bucket),
    .lookup_head  (lookup_head),
    .lookup_tail  (lookup_tail),
    .nonempty     (nonempty_q),
    .lowest_comb  (lowest_comb),
    .highest_comb (highest_comb),
    .any          (any),
    .lowest_erase (lowest_erase),
    .highest_erase(highest_erase)
);
