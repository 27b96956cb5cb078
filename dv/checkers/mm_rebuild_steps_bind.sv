// Attaches the checks of the token swaps and the recount of the rebuild.
bind mm_rebuild_count mm_rebuild_count_chk #(
    .LOOKUPS(LOOKUPS)
) u_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .busy                 (busy),
    .done                 (done),
    .start                (start),
    .rebuild_xlt_req_valid(rebuild_xlt_req_valid),
    .rebuild_xlt_req_ready(rebuild_xlt_req_ready),
    .rebuild_xlt_req      (rebuild_xlt_req),
    .xlt_rebuild_rsp_valid(xlt_rebuild_rsp_valid),
    .lookup_flight        (32'(lookup_flight_q)),
    .rebuild_dram_ar_valid(rebuild_dram_ar_valid),
    .rebuild_dram_ar_ready(rebuild_dram_ar_ready),
    .rebuild_dram_ar      (rebuild_dram_ar),
    .rebuild_dram_aw_valid(rebuild_dram_aw_valid),
    .rebuild_dram_aw_ready(rebuild_dram_aw_ready),
    .rebuild_dram_aw      (rebuild_dram_aw),
    .rebuild_dram_w_valid (rebuild_dram_w_valid),
    .rebuild_dram_w_ready (rebuild_dram_w_ready),
    .rebuild_dram_w       (rebuild_dram_w),
    .dir_push             (dram_rebuild_r_valid && state_directory),
    .dir_fifo_in_ready    (dir_fifo_in_ready),
    .line_push            (dram_rebuild_r_valid && state_write),
    .line_fifo_in_ready   (line_fifo_in_ready)
);
