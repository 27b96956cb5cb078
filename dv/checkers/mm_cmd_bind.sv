// Attaches the mm_cmd checkers.
bind mm_cmd mm_cmd_chk u_mm_cmd_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .s_cmd_tvalid             (s_cmd_tvalid),
    .s_cmd_tready             (s_cmd_tready),
    .s_cmd_tdata              (s_cmd_tdata),
    .m_cpl_tvalid             (m_cpl_tvalid),
    .m_cpl_tready             (m_cpl_tready),
    .m_cpl_tdata              (m_cpl_tdata),
    .cmd_xlt_req_valid        (cmd_xlt_req_valid),
    .cmd_xlt_req_ready        (cmd_xlt_req_ready),
    .cmd_xlt_req              (cmd_xlt_req),
    .xlt_cmd_rsp_valid        (xlt_cmd_rsp_valid),
    .xlt_cmd_rsp              (xlt_cmd_rsp),
    .cmd_xlt_wbdone_valid     (cmd_xlt_wbdone_valid),
    .cmd_xlt_wbdone_slot      (cmd_xlt_wbdone_slot),
    .xlt_cmd_release_valid    (xlt_cmd_release_valid),
    .xlt_cmd_release_ready    (xlt_cmd_release_ready),
    .xlt_cmd_release_slot     (xlt_cmd_release_slot),
    .cmd_sched_read_valid     (cmd_sched_read_valid),
    .cmd_sched_read_ready     (cmd_sched_read_ready),
    .cmd_sched_read           (cmd_sched_read),
    .sched_cmd_read_done_valid(sched_cmd_read_done_valid),
    .cmd_blk_epoch_dec        (cmd_blk_epoch_dec),
    .cmd_alloc_page_valid     (cmd_alloc_page_valid),
    .alloc_cmd_credit         (alloc_cmd_credit),
    .csr_all_ready            (csr_all_ready),
    .cmd_csr_init_done        (cmd_csr_init_done),
    .op_write_valid           (op_write_valid),
    .op_write_id              (op_write_id),
    .op_free_valid            (op_free_valid),
    .op_free_id               (op_free_id),
    .tag_free_valid           (tag_free_valid),
    .tag_free                 (tag_free),
    .busy_q                   (busy_q),
    .done_out_push            (u_done.out_push),
    .done_out_in_ready        (u_done.out_in_ready)
);

bind mm_cmd_queue mm_cmd_queue_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mm_cmd_queue_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_valid (first_valid),
    .second_valid(second_valid),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .count       (count)
);
