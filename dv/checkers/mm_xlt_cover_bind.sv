// Attaches the cover points of the translation pipeline.
bind mm_xlt mm_xlt_cover u_mm_xlt_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cmd_xlt_req_valid      (cmd_xlt_req_valid),
    .xlt_cmd_rsp_valid      (xlt_cmd_rsp_valid),
    .xlt_cmd_rsp            (xlt_cmd_rsp),
    .xlt_alloc_rsp_valid    (xlt_alloc_rsp_valid),
    .xlt_alloc_rsp          (xlt_alloc_rsp),
    .xlt_gc_rsp_valid       (xlt_gc_rsp_valid),
    .xlt_gc_rsp             (xlt_gc_rsp),
    .xlt_mshr_miss_valid    (xlt_mshr_miss_valid),
    .xlt_mshr_miss          (xlt_mshr_miss),
    .xlt_mshr_wb_valid      (xlt_mshr_wb_valid),
    .xlt_mshr_unpark_valid  (xlt_mshr_unpark_valid),
    .mshr_xlt_free_count    (mshr_xlt_free_count),
    .alloc_xlt_release_valid(alloc_xlt_release_valid),
    .alloc_xlt_release_ready(alloc_xlt_release_ready)
);
