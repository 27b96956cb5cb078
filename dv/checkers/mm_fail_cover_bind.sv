// Attaches the cover points of mm_fail.
bind mm_fail mm_fail_cover u_mm_fail_cover (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .alloc_fail_prog_valid    (alloc_fail_prog_valid),
    .alloc_fail_prog          (alloc_fail_prog),
    .fail_alloc_answer_valid  (fail_alloc_answer_valid),
    .fail_alloc_answer        (fail_alloc_answer),
    .gc_fail_erase_valid      (gc_fail_erase_valid),
    .blk_fail_remap_done_valid(blk_fail_remap_done_valid),
    .blk_fail_remap_done      (blk_fail_remap_done),
    .fail_blk_retire_valid    (fail_blk_retire_valid),
    .fail_blk_summary_valid   (fail_blk_summary_valid),
    .blk_fail_factory_valid   (blk_fail_factory_valid),
    .blk_fail_retired_valid   (blk_fail_retired_valid),
    .fail_csr_stat            (fail_csr_stat)
);
