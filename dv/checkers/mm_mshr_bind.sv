// Attaches the miss handler checker.
bind mm_mshr mm_mshr_chk #(
    .CACHE_SLOTS(CACHE_SLOTS)
) u_mm_mshr_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .mshr_xlt_op_valid         (mshr_xlt_op_valid),
    .mshr_xlt_op_ready         (mshr_xlt_op_ready),
    .mshr_xlt_op               (mshr_xlt_op),
    .xlt_mshr_miss_valid       (xlt_mshr_miss_valid),
    .xlt_mshr_miss             (xlt_mshr_miss),
    .xlt_mshr_free_pop         (xlt_mshr_free_pop),
    .mshr_xlt_free_count       (mshr_xlt_free_count),
    .mshr_gtd_lookup_valid     (mshr_gtd_lookup_valid),
    .mshr_gtd_lookup_ready     (mshr_gtd_lookup_ready),
    .mshr_gtd_lookup           (mshr_gtd_lookup),
    .gtd_mshr_loc_valid        (gtd_mshr_loc_valid),
    .gtd_mshr_loc              (gtd_mshr_loc),
    .sched_mshr_read_done_valid(sched_mshr_read_done_valid),
    .mshr_blk_epoch_dec        (mshr_blk_epoch_dec),
    .mshr_sched_read_valid     (mshr_sched_read_valid),
    .mshr_sched_read_ready     (mshr_sched_read_ready),
    .mshr_sched_read           (mshr_sched_read),
    .mshr_alloc_wb_valid       (mshr_alloc_wb_valid),
    .mshr_alloc_wb_ready       (mshr_alloc_wb_ready),
    .mshr_alloc_wb             (mshr_alloc_wb),
    .gtd_mshr_wb_done_valid    (gtd_mshr_wb_done_valid),
    .gtd_mshr_wb_done          (gtd_mshr_wb_done),
    .mshr_dram_aw_valid        (mshr_dram_aw_valid),
    .mshr_dram_aw_ready        (mshr_dram_aw_ready),
    .mshr_dram_aw              (mshr_dram_aw),
    .mshr_dram_w_valid         (mshr_dram_w_valid),
    .mshr_dram_w_ready         (mshr_dram_w_ready),
    .mshr_dram_w               (mshr_dram_w),
    .walk_miss                 (u_waiters.walk_miss_q),
    .replay_accept             (u_waiters.replay_accept),
    .replay_done               (u_waiters.miss_replay_done),
    .replay_miss               (done_q.miss),
    .replaying                 (done_state_q == DONE_START || done_state_q == DONE_REPLAY),
    .node_insert               (xlt_mshr_miss_valid),
    .node_available            (u_waiters.u_free.out_valid)
);

bind mm_mshr_queue mm_mshr_queue_chk #(
    .WIDTH(WIDTH)
) u_mm_mshr_queue_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind mm_mshr_flush mm_mshr_flush_chk #(
    .SETS         (SETS),
    .SET_W        (SET_W),
    .COUNT_W      (COUNT_W),
    .OUTSTANDING_W(OUTSTANDING_W)
) u_mm_mshr_flush_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ckpt_mshr_flush_valid     (ckpt_mshr_flush_valid),
    .ckpt_mshr_flush_ready     (ckpt_mshr_flush_ready),
    .mshr_ckpt_flush_done_valid(mshr_ckpt_flush_done_valid),
    .visit_valid               (visit_valid),
    .visit_accept              (visit_accept),
    .revisit_valid             (revisit_valid),
    .visit_set                 (visit_set),
    .event_valid_q             (event_valid_q),
    .cleared                   (cleared),
    .push                      (push),
    .visit_arrived             (visit_arrived),
    .pending_q                 (pending_q),
    .outstanding_q             (outstanding_q),
    .queued_count_q            (queued_count_q)
);
