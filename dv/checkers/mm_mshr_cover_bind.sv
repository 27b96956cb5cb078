// Attaches the cover points of the miss handler.
bind mm_mshr mm_mshr_cover u_mm_mshr_cover (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .mshr_xlt_op_valid         (mshr_xlt_op_valid),
    .mshr_xlt_op_ready         (mshr_xlt_op_ready),
    .mshr_xlt_op               (mshr_xlt_op),
    .gtd_mshr_loc_valid        (gtd_mshr_loc_valid),
    .gtd_mshr_loc              (gtd_mshr_loc),
    .mshr_sched_read_valid     (mshr_sched_read_valid),
    .mshr_sched_read_ready     (mshr_sched_read_ready),
    .mshr_sched_read           (mshr_sched_read),
    .sched_mshr_read_done_valid(sched_mshr_read_done_valid),
    .sched_mshr_read_done      (sched_mshr_read_done),
    .mshr_alloc_wb_valid       (mshr_alloc_wb_valid),
    .mshr_alloc_wb_ready       (mshr_alloc_wb_ready),
    .gtd_mshr_wb_done_valid    (gtd_mshr_wb_done_valid),
    .ckpt_mshr_flush_valid     (ckpt_mshr_flush_valid),
    .ckpt_mshr_flush_ready     (ckpt_mshr_flush_ready),
    .mshr_ckpt_flush_done_valid(mshr_ckpt_flush_done_valid),
    .ckpt_mshr_reserve         (ckpt_mshr_reserve)
);
